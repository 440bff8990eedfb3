// Walk of a boundary merger

module hsl_boundary_walk
  import hsl_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic              [SlotWidth-1:0] walk_tag_i,
    input  merge_left_item_t                  left_head_i,
    input  logic                              left_empty_i,
    input  logic                              left_head_load_i,
    input  logic                              left_fifo_empty_i,
    input  logic              [ RowWidth-1:0] left_item_frag_i,
    input  logic              [ RowWidth-1:0] left_fifo_frag_i,
    output logic                              left_pop_o,
    input  merge_right_item_t                 right_head_i,
    input  merge_right_item_t                 right_next_i,
    input  logic                              right_empty_i,
    input  logic                              right_has_next_i,
    input  logic              [          1:0] right_flags_i,
    input  logic              [ RowWidth-1:0] right_item_frag_i,
    output logic                              right_item_flag_o,
    output logic                              right_head_set_o,
    output logic                              right_next_set_o,
    output logic              [          1:0] right_pops_o,
    output logic                              walk_done_o,
    input  logic                              out_room_i,
    input  logic                              emit_busy_i,
    output merge_event_t                      event_o,
    output logic                              merged_o
);

  `include "hsl_assert.svh"

  logic              [NumRows-1:0] right_merged_q;
  merge_event_t                    second_q;
  merge_event_t                    event_now;
  merge_event_t                    event_extra;
  logic                            step;
  logic                            left_at_end;
  logic                            left_ready;
  logic              [NumRows-1:0] left_merged_q;
  logic                            left_head_merged;
  logic                            right_ready;
  logic                            right_at_end;
  logic                            skip;
  merge_right_item_t               right_run;
  logic                            right_run_merged;
  logic                            pair;
  logic                            advance_left;
  logic                            advance_right;
  logic              [        1:0] rows_match;
  logic              [        1:0] time_match;
  logic              [        1:0] left_first;
  logic              [        1:0] right_first;
  logic              [        1:0] candidate;
  logic                            pipe_busy;

  assign left_ready   = !left_empty_i && !left_head_i.eoc;
  assign left_at_end  = !left_empty_i && left_head_i.eoc;
  assign right_ready  = !right_empty_i && !right_head_i.eoc;
  assign right_at_end = !right_empty_i && right_head_i.eoc;

  // Compare the left head with the first two right runs in parallel
  merge_right_item_t [1:0] right_option;

  assign right_option = {right_next_i, right_head_i};

  always_comb begin
    for (int option = 0; option < 2; option++) begin
      rows_match[option] = (left_head_i.first <= right_option[option].last_plus) &&
                           (right_option[option].first <= left_head_i.last_plus);
      time_match[option] = (right_option[option].time_min >= left_head_i.low) &&
                           (right_option[option].time_min <= left_head_i.high);
      left_first[option] = (left_head_i.last <= right_option[option].last);
      right_first[option] = (right_option[option].last <= left_head_i.last);
      candidate[option] = rows_match[option] && time_match[option] && !left_head_i.wide &&
                          !right_option[option].wide && !left_head_i.lost &&
                          !right_option[option].lost && !left_head_merged;
    end
  end

  // A right run that can neither pair nor leave and ends before the left run is stepped over in
  // the same cycle, because its step changes nothing but the right pointer
  assign skip = left_ready && right_ready && right_has_next_i && !right_next_i.eoc && !left_first[0] &&
                (!candidate[0] || right_flags_i[0]) && (!right_head_i.last_run || right_flags_i[0]);
  assign right_run = skip ? right_next_i : right_head_i;
  assign right_run_merged = skip ? right_flags_i[1] : right_flags_i[0];
  assign pair = left_ready && right_ready && candidate[skip] && !right_run_merged;

  always_comb begin
    advance_left  = 1'b0;
    advance_right = 1'b0;
    if (left_ready && right_ready) begin
      advance_left  = left_first[skip];
      advance_right = right_first[skip];
    end else if (left_ready && right_at_end) begin
      advance_left = 1'b1;
    end else if (left_at_end && right_ready) begin
      advance_right = 1'b1;
    end
  end

  assign step = out_room_i && !second_q.valid;
  assign walk_done_o = step && left_at_end && right_at_end && !pipe_busy;
  assign left_pop_o = (step && advance_left) || walk_done_o;
  // The end of a walk never meets a skip or a right advance, which both need a ready right run
  assign right_pops_o = {
    step && skip && advance_right, (step && (skip ^ advance_right)) || walk_done_o
  };

  // Form the union with both right runs beside the compares, so that a pair only selects one. The
  // edge-column fields are those of the left run.
  cluster_raw_t [1:0] union_record;

  always_comb begin
    for (int option = 0; option < 2; option++) begin
      logic [TotSumWidth:0] tot_total;
      union_record[option] = left_head_i.record;
      if (right_option[option].record.col_min < left_head_i.record.col_min) begin
        union_record[option].col_min = right_option[option].record.col_min;
      end
      if (right_option[option].record.col_max > left_head_i.record.col_max) begin
        union_record[option].col_max = right_option[option].record.col_max;
      end
      if (right_option[option].record.row_min < left_head_i.record.row_min) begin
        union_record[option].row_min = right_option[option].record.row_min;
      end
      if (right_option[option].record.row_max > left_head_i.record.row_max) begin
        union_record[option].row_max = right_option[option].record.row_max;
      end
      if (right_option[option].record.time_min < left_head_i.record.time_min) begin
        union_record[option].time_min = right_option[option].record.time_min;
      end
      tot_total = {1'b0, left_head_i.record.tot_sum} + {1'b0, right_option[option].record.tot_sum};
      union_record[option].tot_sum = tot_total[TotSumWidth] ? '1 : tot_total[TotSumWidth-1:0];
    end
  end

  always_comb begin
    logic lone_left;
    logic lone_right;
    event_now = '0;
    event_extra = '0;
    event_now.tag = walk_tag_i;
    event_extra.tag = walk_tag_i;
    lone_left = advance_left && left_head_i.last_run && !pair && !left_head_merged &&
                !left_head_i.silent && !left_head_i.lost;
    lone_right = advance_right && right_run.last_run && !pair && !right_run_merged &&
                 !right_run.lost;
    if (pair) begin
      event_now.valid  = 1'b1;
      event_now.record = union_record[skip];
    end else if (lone_left) begin
      event_now.valid  = 1'b1;
      event_now.record = left_head_i.record;
      if (lone_right) begin
        event_extra.valid  = 1'b1;
        event_extra.record = right_run.record;
      end
    end else if (lone_right) begin
      event_now.valid  = 1'b1;
      event_now.record = right_run.record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_merged_q <= '0;
      left_merged_q <= '0;
      second_q <= '0;
    end else begin
      if (second_q.valid && out_room_i) begin
        second_q.valid <= 1'b0;
      end
      if (step) begin
        second_q <= event_extra;
        if (pair) right_merged_q[right_run.frag] <= 1'b1;
        if (pair) left_merged_q[left_head_i.frag] <= 1'b1;

        // A run read with a double error closes its fragment at this boundary, as a merge would
        if (left_ready && left_head_i.lost) left_merged_q[left_head_i.frag] <= 1'b1;
        if (right_ready && right_head_i.lost) right_merged_q[right_head_i.frag] <= 1'b1;
        if (right_ready && right_run.lost) right_merged_q[right_run.frag] <= 1'b1;
      end
      if (walk_done_o) begin
        right_merged_q <= '0;
        left_merged_q  <= '0;
      end
    end
  end

  // Merged flags of the runs the walk can see. Each run takes the flag of its fragment when it
  // enters a queue, and a merge marks every queued run of the fragment in the same cycle, so the
  // walk never looks a fragment up in the merged arrays.
  logic left_set;
  logic left_head_merged_q;
  logic left_load_flag;

  assign left_set = step && (pair || (left_ready && left_head_i.lost));
  assign right_head_set_o = step && ((pair && !skip) || (right_ready && right_head_i.lost));
  assign right_next_set_o = step && skip && (pair || right_next_i.lost);

  assign right_item_flag_o = right_merged_q[right_item_frag_i] ||
                             (right_head_set_o && right_item_frag_i == right_head_i.frag) ||
                             (right_next_set_o && right_item_frag_i == right_next_i.frag);

  assign left_load_flag = left_fifo_empty_i ?
      (left_merged_q[left_item_frag_i] || (left_set && left_item_frag_i == left_head_i.frag)) :
      (left_merged_q[left_fifo_frag_i] || (left_set && left_fifo_frag_i == left_head_i.frag));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_head_merged_q <= 1'b0;
    end else if (walk_done_o) begin
      left_head_merged_q <= 1'b0;
    end else if (left_head_load_i) begin
      left_head_merged_q <= left_load_flag;
    end else if (left_set) begin
      left_head_merged_q <= 1'b1;
    end
  end

  assign left_head_merged = left_head_merged_q;

  assign merged_o = step && pair;

  // Emission
  assign event_o = (second_q.valid && out_room_i) ? second_q : (step ? event_now : '0);
  assign pipe_busy = emit_busy_i || second_q.valid;

  logic unused;
  assign unused = ^{right_run, right_next_i};

  `HSL_ASSERT_NEVER(LeftPastEnd, left_pop_o && left_empty_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(DoneWithRightStep, walk_done_o && step && (skip || advance_right), clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(LeftFlagStale,
                    left_ready && left_head_merged_q != left_merged_q[left_head_i.frag], clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(HeadFlagStale,
                    right_ready && right_flags_i[0] != right_merged_q[right_head_i.frag], clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(
      NextFlagStale,
      right_ready && right_has_next_i && !right_next_i.eoc && right_flags_i[1] != right_merged_q[right_next_i.frag],
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LostRunPairs, step && pair && (left_head_i.lost || right_run.lost), clk_i,
                    rst_ni)

endmodule
