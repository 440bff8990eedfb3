// Reset release stage

module hsl_reset_stage (
    input  logic       clk_i,
    input  logic [2:0] rst_tmr_ni,
    output logic [2:0] rst_tmr_no,
    output logic       rst_no
);

  `include "hsl_assert.svh"

  (* keep *) logic stage0_q;
  (* keep *) logic stage1_q;
  (* keep *) logic stage2_q;

  // Assert with each copy, release one edge later
  always_ff @(posedge clk_i or negedge rst_tmr_ni[0]) begin
    if (!rst_tmr_ni[0]) begin
      stage0_q <= 1'b0;
    end else begin
      stage0_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_tmr_ni[1]) begin
    if (!rst_tmr_ni[1]) begin
      stage1_q <= 1'b0;
    end else begin
      stage1_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_tmr_ni[2]) begin
    if (!rst_tmr_ni[2]) begin
      stage2_q <= 1'b0;
    end else begin
      stage2_q <= 1'b1;
    end
  end

  assign rst_tmr_no = {stage2_q, stage1_q, stage0_q};

  // Reset the untriplicated logic from the majority, so one upset in a stage resets nothing
  assign rst_no = (stage0_q & stage1_q) | (stage1_q & stage2_q) | (stage0_q & stage2_q);

  `HSL_ASSERT(ReleaseFollows, $past(rst_tmr_ni) == 3'b111 |-> rst_tmr_no == 3'b111, clk_i, &rst_tmr_ni)

endmodule
