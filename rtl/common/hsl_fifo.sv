// Flop FIFO, first word fall-through

module hsl_fifo #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic [2:0]            rst_tmr_ni,
  input  logic                  clear_i,
  input  logic                  push_i,
  input  logic [Width-1:0]      data_i,
  output logic                  full_o,
  input  logic                  pop_i,
  output logic [Width-1:0]      data_o,
  output logic                  empty_o,
  output logic [CountWidth-1:0] count_o,
  output logic                  seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // Pointers and count sequence the whole queue, so they are triplicated
  typedef struct packed {
    logic [PtrWidth-1:0]   write_ptr;
    logic [PtrWidth-1:0]   read_ptr;
    logic [CountWidth-1:0] count;
  } pointers_t;

  logic [Depth-1:0][Width-1:0] storage_q;
  pointers_t                   pointers_q;
  pointers_t                   pointers_d;
  logic                        do_push;
  logic                        do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop = pop_i && !empty_o;

  // Advance pointers and count
  always_comb begin
    pointers_d = pointers_q;
    if (clear_i) begin
      pointers_d = '0;
    end else begin
      if (do_push) begin
        pointers_d.write_ptr = (pointers_q.write_ptr == PtrWidth'(Depth - 1))
            ? '0 : pointers_q.write_ptr + 1'b1;
      end
      if (do_pop) begin
        pointers_d.read_ptr = (pointers_q.read_ptr == PtrWidth'(Depth - 1))
            ? '0 : pointers_q.read_ptr + 1'b1;
      end
      pointers_d.count = pointers_q.count + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  hsl_tmr_reg #(
    .Width($bits(pointers_t))
  ) u_pointers (
    .clk_i     (clk_i),
    .rst_ni    (rst_tmr_ni),
    .en_i      (1'b1),
    .d_i       (pointers_d),
    .q_o       (pointers_q),
    .mismatch_o(seu_o)
  );

  // Store data
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage_q[pointers_q.write_ptr] <= data_i;
    end
  end

  // Read entries past the depth as zero. A depth that is not a power of two leaves pointer
  // values that reset never reaches, and the netlist proof needs the read defined there too.
  logic [(1 << PtrWidth)-1:0][Width-1:0] read_view;

  assign read_view = $bits(read_view)'(storage_q);
  assign data_o = read_view[pointers_q.read_ptr];
  assign full_o = (pointers_q.count == CountWidth'(Depth));
  assign empty_o = (pointers_q.count == '0);
  assign count_o = pointers_q.count;

  `HSL_ASSERT_NEVER(PushWhenFull, push_i && full_o, clk_i, &rst_tmr_ni)
  `HSL_ASSERT_NEVER(PopWhenEmpty, pop_i && empty_o, clk_i, &rst_tmr_ni)
  `HSL_ASSERT(CountInRange, pointers_q.count <= CountWidth'(Depth), clk_i, &rst_tmr_ni)

endmodule
