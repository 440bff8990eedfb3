// I2C line glitch filter

module hsl_i2c_filter
  import hsl_pkg::*;
#(
    localparam int unsigned MinPulse = 4
) (
    input  logic       clk_i,
    input  logic [2:0] rst_tmr_ni,
    input  logic       line_i,
    output logic       level_o,
    output logic       rise_o,
    output logic       fall_o,
    output logic       seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned StableWidth = $clog2(MinPulse);
  localparam logic [StableWidth-1:0] StableLast = StableWidth'(MinPulse - 1);

  typedef struct packed {
    logic                   level;
    logic [StableWidth-1:0] count;
  } filter_state_t;

  localparam filter_state_t ResetState = '{level: 1'b1, count: '0};

  filter_state_t state_q;
  filter_state_t state_d;
  logic          differs;
  logic          accept;

  assign differs = line_i != state_q.level;
  assign accept  = differs && (state_q.count == StableLast);

  // Count cycles at the new level
  always_comb begin
    state_d = state_q;
    if (!differs) begin
      state_d.count = '0;
    end else if (accept) begin
      state_d.level = line_i;
      state_d.count = '0;
    end else begin
      state_d.count = state_q.count + 1'b1;
    end
  end

  hsl_tmr_reg #(
      .Width     ($bits(filter_state_t)),
      .ResetValue(ResetState)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(seu_o)
  );

  assign level_o = state_q.level;
  assign rise_o  = accept && line_i;
  assign fall_o  = accept && !line_i;

  `HSL_ASSERT_INIT(PulseAtLeastTwo, MinPulse >= 2)
  `HSL_ASSERT(LevelFollowsEdge, (rise_o || fall_o) |=> (level_o == $past(line_i)), clk_i,
              &rst_tmr_ni)
  `HSL_ASSERT(StableBeforeEdge, rise_o |-> $past(line_i, MinPulse - 1), clk_i, &rst_tmr_ni)

endmodule
