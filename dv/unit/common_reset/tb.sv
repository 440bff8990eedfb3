// Reset synchronizer and synchronizer test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  localparam int unsigned Trials = 200;

  logic       rst_async_n;
  logic [2:0] rst_tmr_n;
  logic       rst_n;
  logic [3:0] sync_d;
  logic [3:0] sync_q;
  logic [3:0] sync_expected[3];

  hsl_reset_sync u_reset_sync (
    .clk_i     (clk),
    .rst_ni    (rst_async_n),
    .rst_tmr_no(rst_tmr_n),
    .rst_no    (rst_n)
  );

  hsl_sync #(
    .Width     (4),
    .ResetValue(4'hA)
  ) u_sync (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (sync_d),
    .q_o   (sync_q)
  );

  // The synchronized value lags the input by two edges
  always @(posedge clk) begin
    sync_expected[2] <= sync_expected[1];
    sync_expected[1] <= sync_expected[0];
    sync_expected[0] <= sync_d;
  end

  SyncLatency: assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && $past(rst_n, 2) |-> sync_q == sync_expected[1])
  else begin
    errors++;
    $error("synchronized %h, expected %h", sync_q, sync_expected[1]);
  end

  MajorityReset: assert property (@(posedge clk)
    rst_n == ((rst_tmr_n[0] & rst_tmr_n[1]) | (rst_tmr_n[1] & rst_tmr_n[2]) | (rst_tmr_n[0] & rst_tmr_n[2])))
  else begin
    errors++;
    $error("majority reset wrong for %b", rst_tmr_n);
  end

  // Check that reset applies before any edge and releases after exactly two
  task automatic reset_pulse(input int offset);
    #(offset);
    rst_async_n = 1'b0;
    #1;
    if (rst_tmr_n !== 3'b000 || rst_n !== 1'b0 || sync_q !== 4'hA) begin
      errors++;
      $error("reset not applied at once: %b %b %h", rst_tmr_n, rst_n, sync_q);
    end
    repeat (random_range(StreamMain, 3, 1)) @(posedge clk);
    #(random_range(StreamMain, 8, 1));
    rst_async_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_tmr_n !== 3'b000 || rst_n !== 1'b0) begin
      errors++;
      $error("reset released after one edge");
    end
    @(posedge clk);
    #1;
    if (rst_tmr_n !== 3'b111 || rst_n !== 1'b1) begin
      errors++;
      $error("reset not released after two edges: %b", rst_tmr_n);
    end
  endtask

  initial begin
    errors = 0;
    sync_d = '0;
    // Make a falling edge even when the simulator starts the reset low
    rst_async_n = 1'b1;
    #1;
    rst_async_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_async_n = 1'b1;
    repeat (3) @(posedge clk);

    $display("tb: %0d reset pulses at random phases", Trials);
    for (int trial = 0; trial < Trials; trial++) begin
      reset_pulse(random_range(StreamMain, 30, 1));
      repeat (random_range(StreamMain, 10, 4)) begin
        @(negedge clk);
        sync_d = 4'(random_word(StreamMain));
      end
    end

    $display("tb: upset in one reset chain");
    for (int chain = 0; chain < 3; chain++) begin
      @(negedge clk);
      case (chain)
        0: begin
          force u_reset_sync.chain0_q = '0;
          release u_reset_sync.chain0_q;
        end
        1: begin
          force u_reset_sync.chain1_q = '0;
          release u_reset_sync.chain1_q;
        end
        default: begin
          force u_reset_sync.chain2_q = '0;
          release u_reset_sync.chain2_q;
        end
      endcase
      #1;
      if (rst_n !== 1'b1 || $countones(rst_tmr_n) != 2) begin
        errors++;
        $error("upset in chain %0d reached the majority reset: %b", chain, rst_tmr_n);
      end
      repeat (3) @(negedge clk);
      if (rst_tmr_n !== 3'b111) begin
        errors++;
        $error("chain %0d did not recover: %b", chain, rst_tmr_n);
      end
    end

    finish_test(errors);
  end

endmodule
