// Triplicated register

module hsl_tmr_reg
  import hsl_pkg::*;
#(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    // A copy without reset must load on every cycle in which its value is used
    parameter bit HasReset = 1'b1
) (
    input  logic             clk_i,
    input  logic [      2:0] rst_ni,
    input  logic             en_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             mismatch_o
);

  `include "hsl_assert.svh"

  (* keep *)logic [Width-1:0] copy0_q;
  (* keep *)logic [Width-1:0] copy1_q;
  (* keep *)logic [Width-1:0] copy2_q;
  logic [Width-1:0] vote;
  logic [Width-1:0] next_d;

  // Vote bitwise
  assign vote = (copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q);
  assign q_o = vote;
  assign mismatch_o = (copy0_q != copy1_q) || (copy1_q != copy2_q);

  // Rewrite every copy from the vote when not loading
  assign next_d = en_i ? d_i : vote;

  if (HasReset) begin : g_reset
    always_ff @(posedge clk_i or negedge rst_ni[0]) begin
      if (!rst_ni[0]) begin
        copy0_q <= ResetValue;
      end else begin
        copy0_q <= next_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni[1]) begin
      if (!rst_ni[1]) begin
        copy1_q <= ResetValue;
      end else begin
        copy1_q <= next_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni[2]) begin
      if (!rst_ni[2]) begin
        copy2_q <= ResetValue;
      end else begin
        copy2_q <= next_d;
      end
    end

    `HSL_ASSERT_KNOWN(VoteKnown, q_o, clk_i, &rst_ni)
  end else begin : g_no_reset
    logic unused_reset;

    always_ff @(posedge clk_i) begin
      copy0_q <= next_d;
    end

    always_ff @(posedge clk_i) begin
      copy1_q <= next_d;
    end

    always_ff @(posedge clk_i) begin
      copy2_q <= next_d;
    end

    assign unused_reset = ^rst_ni;

    // Check the vote from the first known load on, because the copies power up unknown and
    // are written only by their loads
    `HSL_ASSERT(VoteKnown, !$isunknown(next_d) |=> !$isunknown(q_o), clk_i, 1'b1)
  end

endmodule
