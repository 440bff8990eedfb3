// Flop FIFO, first word fall-through

module hsl_fifo #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic                  push_i,
  input  logic [Width-1:0]      data_i,
  output logic                  full_o,
  input  logic                  pop_i,
  output logic [Width-1:0]      data_o,
  output logic                  empty_o,
  output logic [CountWidth-1:0] count_o
);

  `include "hsl_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Depth-1:0][Width-1:0] storage_q;
  logic [PtrWidth-1:0]         write_ptr_q;
  logic [PtrWidth-1:0]         read_ptr_q;
  logic [CountWidth-1:0]       count_q;
  logic                        do_push;
  logic                        do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop = pop_i && !empty_o;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == PtrWidth'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == PtrWidth'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o = storage_q[read_ptr_q];
  assign full_o = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `HSL_ASSERT_NEVER(PushWhenFull, push_i && full_o, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PopWhenEmpty, pop_i && empty_o, clk_i, rst_ni)
  `HSL_ASSERT(CountInRange, count_q <= CountWidth'(Depth), clk_i, rst_ni)

endmodule
