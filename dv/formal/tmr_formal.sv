// Voter self-correction harness for the triplicated register

module tmr_formal (
  input logic       clk,
  input logic       rst_n,
  input logic       en,
  input logic [3:0] d,
  // Drives the flips that the proof script inserts on the copies' inputs
  input logic [3:0] upset_select
);

  localparam int unsigned Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'h9;

  logic [Width-1:0] q;
  logic             mismatch;
  logic [Width-1:0] expected;
  logic             past_valid = 1'b0;
  logic             upset_past;
  logic [1:0]       wrong_copies;

  hsl_tmr_reg #(
    .Width     (Width),
    .ResetValue(ResetValue)
  ) u_dut (
    .clk_i     (clk),
    .rst_ni    ({3{rst_n}}),
    .en_i      (en),
    .d_i       (d),
    .q_o       (q),
    .mismatch_o(mismatch)
  );

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == past_valid);
  end

  // Expected value from the loads alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= ResetValue;
    end else if (en) begin
      expected <= d;
    end
  end

  // Values 1 to 12 flip one bit of one copy, any other value flips nothing
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    upset_past <= (upset_select >= 4'd1) && (upset_select <= 4'd12);
  end

  assign wrong_copies = 2'(u_dut.copy0_q != expected) + 2'(u_dut.copy1_q != expected) +
                        2'(u_dut.copy2_q != expected);

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      // The vote never shows a flipped copy
      VoteHolds : assert (q == expected);
      // At most one copy is ever wrong
      OneCopyWrong : assert (wrong_copies <= 2'd1);
      // A wrong copy is rewritten one cycle after its flip
      Corrected : assert (upset_past || wrong_copies == 2'd0);
      // A wrong copy is flagged
      Flagged : assert (mismatch == (wrong_copies != 2'd0));
    end
  end

endmodule
