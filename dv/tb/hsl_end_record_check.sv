// Sources of the crossing end record

module hsl_end_record_check
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic [ NumLayers-1:0][CrossingCountWidth-1:0] done_count_i,
    input logic [NumRegions-1:0][   StoreCountWidth-1:0] lane_remaining_i,
    input logic                                          end_valid_i,
    input logic                                          end_ready_i
);

  `include "hsl_assert.svh"

  // Count the end records taken, which gives the crossing being sequenced, and keep the port
  // values that the properties look back on
  logic [CrossingCountWidth-1:0]                                      crossing_q;
  logic [CrossingCountWidth-1:0]                                      bottom_done_q;
  logic [                   4:1][NumRegions-1:0][StoreCountWidth-1:0] remaining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q    <= '0;
      bottom_done_q <= '0;
      remaining_q   <= '0;
    end else begin
      if (end_valid_i && end_ready_i) begin
        crossing_q <= crossing_q + 1'b1;
      end
      bottom_done_q  <= done_count_i[LayerBottom];
      remaining_q[1] <= lane_remaining_i;
      for (int past = 2; past <= 4; past++) begin
        remaining_q[past] <= remaining_q[past-1];
      end
    end
  end

  // The bottom total of a crossing is kept in one of four entries, which the bottom layer rewrites
  // only when it finishes the crossing four later. The remaining counts reach the record through
  // three adder stages, and must hold from the cycle after the lanes are done until the record
  // is taken, so that the record would read the same total in every cycle that it waits.
  logic bottom_in_window;
  logic bottom_in_step;
  logic lanes_held;

  assign bottom_in_window = (done_count_i[LayerBottom] - crossing_q) <= CrossingCountWidth'(4);
  assign bottom_in_step = (done_count_i[LayerBottom] - bottom_done_q) <= CrossingCountWidth'(1);
  assign lanes_held = !end_valid_i || end_ready_i || (remaining_q[3] == remaining_q[4]);

  `HSL_ASSERT(BottomWithinFour, bottom_in_window, clk_i, rst_ni)
  `HSL_ASSERT(BottomCountSteps, bottom_in_step, clk_i, rst_ni)
  `HSL_ASSERT(LanesHeldWhileEndWaits, lanes_held, clk_i, rst_ni)
  `HSL_COVER(EndWaits, end_valid_i && !end_ready_i, clk_i, rst_ni)

endmodule

bind hsl_correlation_ctrl hsl_end_record_check u_end_record_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .done_count_i    (done_count_i),
    .lane_remaining_i(lane_remaining_i),
    .end_valid_i     (end_valid_o),
    .end_ready_i     (end_ready_i)
);
