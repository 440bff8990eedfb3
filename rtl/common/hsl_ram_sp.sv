// Single-port RAM wrapper

module hsl_ram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "hsl_assert.svh"

`ifdef HSL_RAM_MACROS
  hsl_ram_sp_macro #(
    .Depth(Depth),
    .Width(Width)
  ) u_macro (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (addr_i),
    .wdata_i(wdata_i),
    .rdata_o(rdata_o)
  );
`else
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Behavioural array, read data one cycle after the request
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Track written words so that a read of a never-written word is caught
  logic [Depth-1:0] written_q = '0;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      written_q[addr_i] <= 1'b1;
    end
  end

  // Skip the first clock edge. A register whose asynchronous reset net starts low from a random
  // initial value sees no falling edge in simulation, so it keeps its random value until that
  // edge, where silicon would hold it in reset, and a read there is an artifact.
  logic first_edge_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_edge_q <= 1'b0;
  end

  ReadAfterWrite: assert property (@(posedge clk_i) (!first_edge_q && req_i && !we_i) |-> written_q[addr_i])
    else $error("%m: read of a word never written, address %0d", addr_i);
  KnownRequest: assert property (@(posedge clk_i) !$isunknown(req_i))
    else $error("%m: unknown request");
`endif
`endif

endmodule
