// Clusterer input stage and window bounds

module hsl_cluster_window
  import hsl_pkg::*;
#(
    localparam int unsigned LastLocalCol = ColsPerBus - 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  timed_hit_t                     hit_i,
    input  logic                           last_i,
    input  logic       [    TimeWidth-1:0] window_i,
    output cluster_window_t                window_o
);

  `include "hsl_assert.svh"

  // Input stage
  logic                       p0_valid_q;
  logic                       p0_last_q;
  timed_hit_t                 p0_hit_q;
  logic       [TimeWidth-1:0] p0_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q  <= 1'b0;
      p0_last_q   <= 1'b0;
      p0_hit_q    <= '0;
      p0_window_q <= '0;
    end else begin
      p0_valid_q  <= valid_i;
      p0_last_q   <= last_i;
      p0_hit_q    <= hit_i;
      p0_window_q <= window_i;
    end
  end

  // Window bounds and position keys
  cluster_window_t p1_q;
  cluster_window_t p1_d;
  logic [TimeWidth:0] low_diff;
  logic [TimeWidth:0] high_sum;

  assign low_diff = {1'b0, p0_hit_q.time_rel} - {1'b0, p0_window_q};
  assign high_sum = {1'b0, p0_hit_q.time_rel} + {1'b0, p0_window_q};

  always_comb begin
    logic [LocalColWidth-1:0] local_col;
    local_col = p0_hit_q.col[LocalColWidth-1:0];
    p1_d.valid = p0_valid_q;
    p1_d.last = p0_last_q;
    p1_d.x = local_col;
    p1_d.x_minus = local_col - 1'b1;
    p1_d.y = p0_hit_q.row;
    p1_d.y_minus = p0_hit_q.row - 1'b1;
    p1_d.y_plus = p0_hit_q.row + 1'b1;
    p1_d.has_minus = (p0_hit_q.row != '0);
    p1_d.has_plus = (p0_hit_q.row != '1);
    p1_d.time_rel = p0_hit_q.time_rel;
    p1_d.tot = p0_hit_q.tot;
    p1_d.low = low_diff[TimeWidth] ? '0 : low_diff[TimeWidth-1:0];
    p1_d.high = high_sum[TimeWidth] ? '1 : high_sum[TimeWidth-1:0];
    p1_d.pos_key = {1'b0, local_col, 1'b0, p0_hit_q.row};
    if (local_col == LocalColWidth'(LastLocalCol)) begin
      p1_d.close_key = {1'b0, local_col, {1'b0, p0_hit_q.row} + 1'b1};
    end else begin
      p1_d.close_key = {{1'b0, local_col} + 1'b1, {1'b0, p0_hit_q.row} + 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
    end else begin
      p1_q <= p1_d;
    end
  end

  assign window_o = p1_q;

  `HSL_ASSERT_KNOWN(ValidKnown, window_o.valid, clk_i, rst_ni)

endmodule
