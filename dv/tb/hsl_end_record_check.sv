// Sources of the crossing end record

module hsl_end_record_check
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic [NumLayers-1:0][CrossingCountWidth-1:0] done_count_i,
    input logic [NumRegions-1:0][  StoreCountWidth-1:0] lane_remaining_i,
    input logic                                          end_valid_i,
    input logic                                          end_ready_i
);

  `include "hsl_assert.svh"

  // Count the end records taken, which is the crossing being sequenced
  logic [CrossingCountWidth-1:0] crossing_q;
  logic [CrossingCountWidth-1:0] bottom_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q <= '0;
    end else if (end_valid_i && end_ready_i) begin
      crossing_q <= crossing_q + 1'b1;
    end
  end

  assign bottom_ahead = done_count_i[LayerBottom] - crossing_q;

  // The bottom total of a crossing is kept in one of four entries, which the bottom layer rewrites
  // only when it finishes the crossing four later
  `HSL_ASSERT(BottomWithinFour, bottom_ahead <= CrossingCountWidth'(4), clk_i, rst_ni)
  `HSL_ASSERT(BottomCountSteps,
              (done_count_i[LayerBottom] - $past(done_count_i[LayerBottom])) <= CrossingCountWidth'(1),
              clk_i, rst_ni)

  // The remaining counts reach the record through three adder stages. They must hold from the
  // cycle after the lanes are done until the record is taken, so the record would read the same
  // total in any cycle that it waits.
  `HSL_ASSERT(LanesHeldWhileEndWaits,
              (end_valid_i && !end_ready_i) |->
              ($past(lane_remaining_i, 3) == $past(lane_remaining_i, 4)),
              clk_i, rst_ni)
  `HSL_COVER(EndWaits, end_valid_i && !end_ready_i, clk_i, rst_ni)
  `HSL_COVER(BottomFourAhead, bottom_ahead == CrossingCountWidth'(4), clk_i, rst_ni)

endmodule

bind hsl_correlation_ctrl hsl_end_record_check u_end_record_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .done_count_i    (done_count_i),
    .lane_remaining_i(lane_remaining_i),
    .end_valid_i     (end_valid_o),
    .end_ready_i     (end_ready_i)
);
