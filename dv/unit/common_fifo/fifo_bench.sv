// FIFO bench for one depth, checked against a queue

module fifo_bench #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Cycles = 20000,
  parameter int          Stream = 0
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  import hsl_tb_random_pkg::*;

  localparam int unsigned Width = 16;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  rst_n;
  logic                  clear;
  logic                  push;
  logic [Width-1:0]      push_data;
  logic                  full;
  logic                  pop;
  logic [Width-1:0]      pop_data;
  logic                  empty;
  logic [CountWidth-1:0] count;
  logic                  seu;

  logic [Width-1:0] model[$];
  int               errors;
  int               pushes;
  int               pops;
  int               full_cycles;

  hsl_fifo #(
    .Width(Width),
    .Depth(Depth)
  ) u_dut (
    .clk_i     (clk_i),
    .rst_tmr_ni({3{rst_n}}),
    .clear_i   (clear),
    .push_i    (push),
    .data_i    (push_data),
    .full_o    (full),
    .pop_i     (pop),
    .data_o    (pop_data),
    .empty_o   (empty),
    .count_o   (count),
    .seu_o     (seu)
  );

  // Compare flags, count and head word with the model before each edge
  always @(posedge clk_i) begin
    if (rst_n && !done_o) begin
      if (count != CountWidth'(model.size()) || empty != (model.size() == 0) ||
          full != (model.size() == Depth)) begin
        errors++;
        $error("depth %0d: count %0d empty %b full %b, model holds %0d", Depth, count, empty, full,
               model.size());
      end else if (!empty && pop_data != model[0]) begin
        errors++;
        $error("depth %0d: head %h, expected %h", Depth, pop_data, model[0]);
      end
      if (full) begin
        full_cycles++;
      end
      if (clear) begin
        model.delete();
      end else begin
        if (pop && !empty) begin
          void'(model.pop_front());
          pops++;
        end
        if (push && !full) begin
          model.push_back(push_data);
          pushes++;
        end
      end
    end
  end

  HeadKnown: assert property (@(posedge clk_i) disable iff (!rst_n) !empty |-> !$isunknown(pop_data))
  else begin
    errors++;
  end

  initial begin
    int bias;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    done_o = 1'b0;
    // Make a falling edge even when the simulator starts the reset low
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    clear = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      // Swing between filling and draining phases
      if (cycle % 200 == 0) begin
        bias = random_range(Stream, 3);
      end
      push = !full && (random_range(Stream, 3) < bias + 1);
      pop = !empty && (random_range(Stream, 3) >= bias);
      push_data = Width'(random_word(Stream));
      clear = (random_range(Stream, 999) == 0);

      // Reset in mid-traffic now and then
      if (random_range(Stream, 4999) == 0) begin
        rst_n = 1'b0;
        model.delete();
        #1;
        if (!empty || count != '0) begin
          errors++;
          $error("depth %0d: not empty in reset", Depth);
        end
        @(negedge clk_i);
        rst_n = 1'b1;
        push = 1'b0;
        pop = 1'b0;
        clear = 1'b0;
      end
    end

    @(negedge clk_i);
    push = 1'b0;
    pop = 1'b0;
    clear = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
    $display("fifo depth %0d: %0d pushes, %0d pops, %0d cycles full", Depth, pushes, pops,
             full_cycles);
    if (pushes < Cycles / 8 || full_cycles == 0) begin
      errors++;
      $error("depth %0d: too little traffic", Depth);
    end
  end

  assign errors_o = errors;

endmodule
