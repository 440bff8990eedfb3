// Triplicated register test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  localparam int unsigned Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'h5A;
  localparam int unsigned Cycles = 20000;

  logic [2:0]       rst_n;
  logic             en;
  logic [Width-1:0] d;
  logic [Width-1:0] q;
  logic             mismatch;

  // Expected value and the upset applied before the current edge
  logic [Width-1:0] expected;
  logic [2:0]       upset_copy;
  int               upsets;
  int               loads;

  hsl_tmr_reg #(
    .Width     (Width),
    .ResetValue(ResetValue)
  ) u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .en_i      (en),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(mismatch)
  );

  // Voted output follows the loads alone
  VoteUnchanged: assert property (@(posedge clk) q == expected)
  else begin
    errors++;
    $error("vote %h, expected %h", q, expected);
  end

  // An upset shows as a mismatch and is gone one edge later. Upsets are
  // never applied in two cycles in a row.
  UpsetFlagged: assert property (@(posedge clk) (upset_copy != '0) |-> mismatch)
  else begin
    errors++;
    $error("upset in copy mask %b not flagged", upset_copy);
  end

  UpsetCorrected: assert property (@(posedge clk) (upset_copy != '0) |=>
    u_dut.copy0_q == u_dut.copy1_q && u_dut.copy1_q == u_dut.copy2_q)
  else begin
    errors++;
    $error("copies still differ one edge after an upset");
  end

  NoFalseMismatch: assert property (@(posedge clk)
    (upset_copy == '0 && &rst_n && &$past(rst_n)) |-> !mismatch)
  else begin
    errors++;
    $error("mismatch without an upset");
  end

  // Flip bits of one copy; the value stays until the next edge rewrites it
  task automatic upset(input int copy, input logic [Width-1:0] mask);
    case (copy)
      0: begin
        force u_dut.copy0_q = u_dut.copy0_q ^ mask;
        release u_dut.copy0_q;
      end
      1: begin
        force u_dut.copy1_q = u_dut.copy1_q ^ mask;
        release u_dut.copy1_q;
      end
      default: begin
        force u_dut.copy2_q = u_dut.copy2_q ^ mask;
        release u_dut.copy2_q;
      end
    endcase
  endtask

  // Update the model on each edge
  always @(posedge clk) begin
    if (&rst_n && en) begin
      expected <= d;
    end
  end

  initial begin
    errors = 0;
    upsets = 0;
    loads = 0;
    upset_copy = '0;
    en = 1'b0;
    d = '0;

    $display("tb: reset all copies");
    // Make a falling edge even when the simulator starts the reset low
    rst_n = 3'b111;
    #1;
    rst_n = 3'b000;
    expected = ResetValue;
    #1;
    if (q !== ResetValue || u_dut.copy0_q !== ResetValue) begin
      errors++;
      $error("reset value %h, expected %h", q, ResetValue);
    end
    repeat (2) @(negedge clk);
    rst_n = 3'b111;

    $display("tb: load and hold");
    @(negedge clk);
    en = 1'b1;
    d = 8'hC3;
    @(negedge clk);
    en = 1'b0;
    d = 8'h00;
    repeat (3) @(negedge clk);

    $display("tb: reset one copy at a time");
    for (int copy = 0; copy < 3; copy++) begin
      rst_n[copy] = 1'b0;
      #1;
      if (q !== expected || !mismatch) begin
        errors++;
        $error("copy %0d in reset: vote %h mismatch %b", copy, q, mismatch);
      end
      @(negedge clk);
      rst_n[copy] = 1'b1;
      @(negedge clk);
      if (u_dut.copy0_q !== expected || u_dut.copy1_q !== expected ||
          u_dut.copy2_q !== expected) begin
        errors++;
        $error("copy %0d not rewritten after its reset", copy);
      end
    end

    $display("tb: %0d cycles of random loads and single-copy upsets", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      en = (random_range(StreamMain, 3) == 0);
      d = Width'(random_word(StreamMain));
      // Leave a clean cycle after each upset so that the correction is seen
      if (upset_copy != '0) begin
        upset_copy = '0;
      end else if (random_range(StreamMain, 1) == 0) begin
        int copy;
        logic [Width-1:0] mask;
        copy = random_range(StreamMain, 2);
        mask = Width'(random_word(StreamMain)) | Width'(1);
        upset(copy, mask);
        upset_copy[copy] = 1'b1;
        upsets++;
      end
      if (en) begin
        loads++;
      end
    end

    @(negedge clk);
    upset_copy = '0;
    en = 1'b0;
    @(negedge clk);
    $display("tb: %0d loads, %0d upsets", loads, upsets);
    finish_test(errors);
  end

endmodule
