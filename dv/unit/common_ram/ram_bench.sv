// Single-port RAM bench for one shape, checked against a model

module ram_bench #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48,
  parameter int unsigned Cycles = 20000,
  parameter int          Stream = 0
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  import hsl_tb_random_pkg::*;

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0]     wdata;
  logic [Width-1:0]     rdata;

  logic [Width-1:0] model[int unsigned];
  int unsigned      written[$];
  logic [Width-1:0] expected;
  logic             check;
  int               errors;
  int               reads;
  int               writes;

  hsl_ram_sp #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i  (clk_i),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  // Read data appears one cycle after the request and holds until the next read
  ReadData: assert property (@(posedge clk_i) check |-> rdata == expected)
  else begin
    errors++;
    $error("%0d x %0d: read %h, expected %h", Depth, Width, rdata, expected);
  end

  always @(posedge clk_i) begin
    if (req && !we) begin
      expected <= model[addr];
      check <= 1'b1;
      reads++;
    end
    if (req && we) begin
      if (!model.exists(addr)) begin
        written.push_back(addr);
      end
      model[addr] = wdata;
      writes++;
    end
  end

  // Draw a word with random bits
  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] word;
    for (int index = 0; index < Width; index += 32) begin
      word = (word << 32) | Width'(random_word(Stream));
    end
    return word;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    writes = 0;
    check = 1'b0;
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill a few words, then mix reads of written words with writes and idles
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      req = (random_range(Stream, 7) != 0);
      we = (model.size() < 8) || (random_range(Stream, 2) == 0);
      wdata = random_data();
      if (we || model.size() == 0) begin
        we = 1'b1;
        addr = AddrWidth'(random_range(Stream, Depth - 1));
      end else begin
        addr = AddrWidth'(written[random_range(Stream, written.size() - 1)]);
      end
    end

    @(negedge clk_i);
    req = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
    $display("ram %0d x %0d: %0d writes, %0d reads", Depth, Width, writes, reads);
  end

  assign errors_o = errors;

endmodule
