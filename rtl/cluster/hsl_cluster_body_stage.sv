// Body cluster record of one bus

module hsl_cluster_body_stage
  import hsl_pkg::*;
#(
    parameter int unsigned Width = ColHalfWidth + RowHalfWidth + WidthClassWidth + TimeWidth + TotSumWidth + 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic                         edge_i,
    input  cluster_raw_t                 raw_i,
    input  logic         [SlotWidth-1:0] tag_i,
    input  logic                         done_i,
    input  logic         [SlotWidth-1:0] done_tag_i,
    output logic                         stage_valid_o,
    output logic         [SlotWidth-1:0] stage_tag_o,
    output logic                         push_o,
    output logic         [    Width-1:0] word_o,
    output logic         [SlotWidth-1:0] push_tag_o,
    output logic                         done_o,
    output logic         [SlotWidth-1:0] done_tag_o
);

  `include "hsl_assert.svh"

  // Sums and differences of the cluster bounds
  typedef struct packed {
    logic                    valid;
    logic                    done;
    logic [SlotWidth-1:0]    done_tag;
    logic                    edge_flag;
    logic [SlotWidth-1:0]    tag;
    logic [ColHalfWidth-1:0] col_half;
    logic [RowHalfWidth-1:0] row_half;
    logic [ColWidth-1:0]     col_span;
    logic [RowWidth-1:0]     row_span;
    logic [TimeWidth-1:0]    time_min;
    logic [TotSumWidth-1:0]  tot_sum;
    logic                    overflow;
  } finish_t;

  // Body queue entry: the cluster record without its fragment flags, which are zero here
  typedef struct packed {
    logic [ColHalfWidth-1:0]    col_half;
    logic [RowHalfWidth-1:0]    row_half;
    logic [WidthClassWidth-1:0] width_class;
    logic [TimeWidth-1:0]       time_min;
    logic [TotSumWidth-1:0]     tot_sum;
    logic                       wide;
    logic                       overflow;
    logic                       edge_flag;
  } body_entry_t;

  finish_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      push_o <= 1'b0;
      word_o <= '0;
      push_tag_o <= '0;
      done_o <= 1'b0;
      done_tag_o <= '0;
    end else begin
      body_entry_t finished;

      // Stage the sums and spans
      stage_q.valid <= valid_i;
      stage_q.done <= done_i;
      stage_q.done_tag <= done_tag_i;
      stage_q.edge_flag <= edge_i;
      stage_q.tag <= tag_i;
      stage_q.col_half <= ColHalfWidth'(raw_i.col_min) + ColHalfWidth'(raw_i.col_max);
      stage_q.row_half <= RowHalfWidth'(raw_i.row_min) + RowHalfWidth'(raw_i.row_max);
      stage_q.col_span <= raw_i.col_max - raw_i.col_min;
      stage_q.row_span <= raw_i.row_max - raw_i.row_min;
      stage_q.time_min <= raw_i.time_min;
      stage_q.tot_sum <= raw_i.tot_sum;
      stage_q.overflow <= raw_i.overflow;

      // Classify the width and form the queue entry
      finished = '0;
      finished.col_half = stage_q.col_half;
      finished.row_half = stage_q.row_half;
      finished.width_class = (stage_q.col_span > ColWidth'(3)) ? 2'd3 : stage_q.col_span[1:0];
      finished.time_min = stage_q.time_min;
      finished.tot_sum = stage_q.tot_sum;
      finished.wide = (stage_q.col_span > ColWidth'(3)) || (stage_q.row_span > RowWidth'(3));
      finished.overflow = stage_q.overflow;
      finished.edge_flag = stage_q.edge_flag;
      push_o <= stage_q.valid;
      word_o <= finished;
      push_tag_o <= stage_q.tag;
      done_o <= stage_q.done;
      done_tag_o <= stage_q.done_tag;
    end
  end

  assign stage_valid_o = stage_q.valid;
  assign stage_tag_o   = stage_q.tag;

  // The fragment fields of the raw record are not needed for a body cluster
  logic unused;
  assign unused = ^raw_i;

  `HSL_ASSERT_INIT(WordWidth, Width == $bits(body_entry_t))
  `HSL_ASSERT_KNOWN(PushKnown, {push_o, done_o}, clk_i, rst_ni)

endmodule
