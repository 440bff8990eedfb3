// Stub correlator lane

module hsl_correlator_lane
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned Region = 0
) (
    input  logic                               clk_i,
    input  logic         [                2:0] rst_tmr_ni,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic                               abort_i,
    input  lane_cfg_t                          cfg_i,
    input  store_marks_t                       bottom_marks_i,
    input  store_marks_t                       left_marks_i,
    input  store_marks_t                       own_marks_i,
    input  store_marks_t                       right_marks_i,
    output logic                               bottom_req_o,
    output logic         [ StoreAddrWidth-1:0] bottom_addr_o,
    input  logic                               bottom_valid_i,
    input  store_data_t                        bottom_data_i,
    input  logic                               bottom_double_i,
    output logic                               top_req_o,
    output top_source_e                        top_source_o,
    output logic         [ StoreAddrWidth-1:0] top_addr_o,
    input  logic                               top_grant_i,
    input  logic                               top_valid_i,
    input  store_data_t                        top_data_i,
    output logic         [                1:0] cand_valid_o,
    output candidate_t   [                1:0] cand_o,
    input  logic                               cand_ready_i,
    output logic                               done_o,
    output logic         [StoreCountWidth-1:0] remaining_o,
    output logic                               drop_o,
    output logic                               seu_o
);

  `include "hsl_assert.svh"

  localparam logic HasLeft = (Region > 0);
  localparam logic HasRight = (Region < NumRegions - 1);
  localparam top_phase_e FirstPhase = HasLeft ? TopTail : TopOwnEdge;

  localparam int unsigned BottomQueueDepth = 8;
  localparam int unsigned TopQueueDepth = 8;
  localparam int unsigned OutQueueDepth = 16;
  localparam int unsigned EvalDepth = 1 + RankLevels;
  localparam int unsigned WindowIndexWidth = $clog2(CorrelatorWindow);

  localparam int unsigned BottomQueueCountWidth = $clog2(BottomQueueDepth + 1);
  localparam int unsigned TopQueueCountWidth = $clog2(TopQueueDepth + 1);
  localparam int unsigned OutQueueCountWidth = $clog2(OutQueueDepth + 1);

  // Control state
  lane_ctrl_t ctrl_q;
  lane_ctrl_t ctrl_d;
  logic       ctrl_mismatch;
  logic       active;

  assign active = ctrl_q.run && !ctrl_q.aborted && !abort_i;

  // Bottom read pointer: left-edge section, then body
  logic [      StoreCountWidth-1:0] bottom_limit;
  logic                             bottom_at_end;
  logic                             bottom_credit;
  logic [BottomQueueCountWidth-1:0] bottom_queue_count;
  logic                             bottom_req;

  assign bottom_limit  = ctrl_q.bottom_body ? bottom_marks_i.body_count : bottom_marks_i.edge_count;
  assign bottom_at_end = (ctrl_q.bottom_index >= bottom_limit);
  logic [StoreReadLatency-1:0] bottom_inflight_q;
  logic                        prepare_valid_q;
  logic                        bounds_valid_q;
  logic [StoreReadLatency-1:0] top_inflight_q;

  // Count every bottom read that has not yet reached the queue
  assign bottom_credit = (32'(bottom_queue_count) + 32'($countones(
      bottom_inflight_q
  )) + 32'(prepare_valid_q) + 32'(bounds_valid_q) < BottomQueueDepth);
  assign bottom_req = active && (ctrl_q.remaining != '0) && !bottom_at_end && bottom_credit;
  assign bottom_req_o = bottom_req;
  assign bottom_addr_o = ctrl_q.bottom_body ? ctrl_q.bottom_index[StoreAddrWidth-1:0] :
                                              ~ctrl_q.bottom_index[StoreAddrWidth-1:0];

  // Top read pointer: left tail band, own sections, right edge section and head band
  logic       [   StoreCountWidth-1:0] top_limit;
  logic                                top_at_end;
  logic                                top_credit;
  logic       [TopQueueCountWidth-1:0] top_queue_count;
  logic                                top_req;
  top_phase_e                          top_next_phase;

  always_comb begin
    case (ctrl_q.top_phase)
      TopTail: begin
        top_limit = left_marks_i.body_count;
        top_next_phase = TopOwnEdge;
        top_source_o = SourceLeft;
      end
      TopOwnEdge: begin
        top_limit = own_marks_i.edge_count;
        top_next_phase = TopOwnBody;
        top_source_o = SourceOwn;
      end
      TopOwnBody: begin
        top_limit = own_marks_i.body_count;
        top_next_phase = HasRight ? TopRightEdge : TopDone;
        top_source_o = SourceOwn;
      end
      TopRightEdge: begin
        top_limit = right_marks_i.edge_count;
        top_next_phase = TopRightHead;
        top_source_o = SourceRight;
      end
      TopRightHead: begin
        top_limit = right_marks_i.head_end;
        top_next_phase = TopDone;
        top_source_o = SourceRight;
      end
      default: begin
        top_limit = '0;
        top_next_phase = TopDone;
        top_source_o = SourceOwn;
      end
    endcase
  end

  assign top_at_end = (ctrl_q.top_index >= top_limit);
  assign top_credit = (32'(top_queue_count) + 32'($countones(top_inflight_q)) < TopQueueDepth);
  assign top_req = active && (ctrl_q.remaining != '0) && (ctrl_q.top_phase != TopDone) &&
                   !top_at_end && top_credit;
  assign top_req_o = top_req;
  assign top_addr_o = ((ctrl_q.top_phase == TopOwnEdge) || (ctrl_q.top_phase == TopRightEdge)) ?
                      ~ctrl_q.top_index[StoreAddrWidth-1:0] : ctrl_q.top_index[StoreAddrWidth-1:0];

  // Bottoms consumed this cycle
  logic       issue;
  logic       bottom_dropped;
  logic [1:0] consumed;

  assign bottom_dropped = active && bottom_valid_i && bottom_double_i;
  assign consumed = 2'(issue) + 2'(bottom_dropped);

  always_comb begin
    ctrl_d = ctrl_q;
    if (start_i) begin
      ctrl_d.run = 1'b1;
      ctrl_d.aborted = 1'b0;
      ctrl_d.bottom_body = 1'b0;
      ctrl_d.bottom_index = '0;
      ctrl_d.top_phase = FirstPhase;
      ctrl_d.top_index = HasLeft ? left_marks_i.tail_start : '0;
      ctrl_d.remaining = bottom_marks_i.total;
    end else begin
      if (abort_i && ctrl_q.run) begin
        ctrl_d.aborted = 1'b1;
      end

      // Advance the bottom pointer
      if (!ctrl_q.bottom_body && bottom_at_end) begin
        ctrl_d.bottom_body  = 1'b1;
        ctrl_d.bottom_index = '0;
      end else if (bottom_req) begin
        ctrl_d.bottom_index = ctrl_q.bottom_index + 1'b1;
      end

      // Advance the top pointer
      if ((ctrl_q.top_phase != TopDone) && top_at_end) begin
        ctrl_d.top_phase = top_next_phase;
        ctrl_d.top_index = '0;
      end else if (top_req && top_grant_i) begin
        ctrl_d.top_index = ctrl_q.top_index + 1'b1;
      end

      ctrl_d.remaining = ctrl_q.remaining - StoreCountWidth'(consumed);
    end
  end

  hsl_tmr_reg #(
      .Width($bits(lane_ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_mismatch)
  );

  assign seu_o = ctrl_mismatch;
  assign remaining_o = ctrl_q.remaining;

  // Reads in flight
  logic flush;

  assign flush = start_i || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bottom_inflight_q <= '0;
      top_inflight_q <= '0;
    end else begin
      bottom_inflight_q <= {bottom_inflight_q[StoreReadLatency-2:0], bottom_req};
      top_inflight_q <= {top_inflight_q[StoreReadLatency-2:0], top_req && top_grant_i};
    end
  end

  // Prepare the bottom bounds
  bottom_t prepare_q;
  bottom_t prepare_d;
  bottom_t bounds_q;
  bottom_t bounds_d;
  logic    bottom_accept;

  assign bottom_accept = active && bottom_valid_i && !bottom_double_i;

  always_comb begin
    prepare_d = '0;
    prepare_d.col_half = bottom_data_i.col_half;
    prepare_d.row_half = bottom_data_i.row_half;
    prepare_d.time_min = bottom_data_i.time_min;
    prepare_d.width_class = bottom_data_i.width_class;
    if (bottom_data_i.time_min >= cfg_i.rt_edge[2]) begin
      prepare_d.rt_bin = 2'd3;
    end else if (bottom_data_i.time_min >= cfg_i.rt_edge[1]) begin
      prepare_d.rt_bin = 2'd2;
    end else if (bottom_data_i.time_min >= cfg_i.rt_edge[0]) begin
      prepare_d.rt_bin = 2'd1;
    end else begin
      prepare_d.rt_bin = 2'd0;
    end
    prepare_d.col_key = $signed({2'b00, bottom_data_i.col_half}) + ColBoundWidth'(cfg_i.offset);
    prepare_d.row_low = $signed({2'b00, bottom_data_i.row_half}) -
        $signed({2'b00, cfg_i.row_tolerance});
    prepare_d.row_high = $signed({2'b00, bottom_data_i.row_half}) +
        $signed({2'b00, cfg_i.row_tolerance});
    prepare_d.time_low = $signed({3'b000, bottom_data_i.time_min}) + TimeBoundWidth'(cfg_i.dt_min);
    prepare_d.time_high = $signed({3'b000, bottom_data_i.time_min}) + TimeBoundWidth'(cfg_i.dt_max);
  end

  always_comb begin
    bounds_d = prepare_q;
    bounds_d.col_low = prepare_q.col_key - $signed({8'd0, cfg_i.bend_window});
    bounds_d.col_high = prepare_q.col_key + $signed({8'd0, cfg_i.bend_window});
    bounds_d.reach_low = prepare_q.col_key - $signed({7'd0, cfg_i.bend_reach});
    bounds_d.reach_high = prepare_q.col_key + $signed({7'd0, cfg_i.bend_reach});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_valid_q <= 1'b0;
      bounds_valid_q  <= 1'b0;
    end else if (flush) begin
      prepare_valid_q <= 1'b0;
      bounds_valid_q  <= 1'b0;
    end else begin
      prepare_valid_q <= bottom_accept;
      bounds_valid_q  <= prepare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prepare_q <= prepare_d;
    bounds_q  <= bounds_d;
  end

  // Bottom queue and the bottom at the head
  logic    bottom_queue_empty;
  logic    bottom_queue_full;
  bottom_t next_bottom;
  logic    head_load;
  logic    head_valid_q;
  bottom_t head_q;

  hsl_fifo #(
      .Width($bits(bottom_t)),
      .Depth(BottomQueueDepth)
  ) u_bottom_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush),
      .push_i (bounds_valid_q && !flush),
      .data_i (bounds_q),
      .full_o (bottom_queue_full),
      .pop_i  (head_load),
      .data_o (next_bottom),
      .empty_o(bottom_queue_empty),
      .count_o(bottom_queue_count)
  );

  assign head_load = active && (!head_valid_q || issue) && !bottom_queue_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (issue) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= next_bottom;
    end
  end

  // Top queue
  logic top_queue_empty;
  logic top_queue_full;
  top_t top_in;
  top_t top_head;
  logic top_pop;

  assign top_in = '{
          col_half: top_data_i.col_half,
          row_half: top_data_i.row_half,
          time_min: top_data_i.time_min
      };

  hsl_fifo #(
      .Width($bits(top_t)),
      .Depth(TopQueueDepth)
  ) u_top_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush),
      .push_i (top_valid_i && active),
      .data_i (top_in),
      .full_o (top_queue_full),
      .pop_i  (top_pop),
      .data_o (top_head),
      .empty_o(top_queue_empty),
      .count_o(top_queue_count)
  );

  // Window of top clusters
  logic        [CorrelatorWindow-1:0] window_valid_q;
  logic        [CorrelatorWindow-1:0] entry_behind;
  top_t        [CorrelatorWindow-1:0] window_top_q;
  logic        [CorrelatorWindow-1:0] window_free;
  logic                               free_any;
  logic        [WindowIndexWidth-1:0] free_index;
  logic signed [   ColBoundWidth-1:0] evict_below_q;

  // An entry that no later bottom can reach is free in the cycle the bound passes it. The
  // bottom entering the head raises the bound in the same cycle, so that a top can take its
  // place while the previous head is compared; that compare still sees the old contents.
  always_comb begin
    for (int entry = 0; entry < CorrelatorWindow; entry++) begin
      logic signed [ColBoundWidth-1:0] col;
      col = $signed({2'b00, window_top_q[entry].col_half});
      entry_behind[entry] = (col < evict_below_q) || (head_load && (col < next_bottom.reach_low));
    end
  end

  assign window_free = ~window_valid_q | entry_behind;

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int entry = CorrelatorWindow - 1; entry >= 0; entry--) begin
      if (window_free[entry]) begin
        free_any   = 1'b1;
        free_index = WindowIndexWidth'(entry);
      end
    end
  end

  // Decide what the top at the head of the queue and the bottom at the head do
  logic signed [     ColBoundWidth-1:0] top_col;
  logic signed [     ColBoundWidth-1:0] admit_limit_q;
  logic                                 top_within_head;
  logic                                 top_within_limit;
  logic                                 top_behind;
  logic                                 tops_exhausted;
  logic                                 out_room;
  logic                                 admit;
  logic                                 drop;
  logic        [OutQueueCountWidth-1:0] out_queue_count;

  assign top_col = $signed({2'b00, top_head.col_half});
  assign top_within_head = head_valid_q && (top_col <= head_q.reach_high);
  assign top_within_limit = (top_col <= admit_limit_q);
  assign top_behind = (top_col < evict_below_q);
  assign tops_exhausted = (ctrl_q.top_phase == TopDone) && (top_inflight_q == '0) && top_queue_empty;
  assign out_room = (32'(out_queue_count) + EvalDepth < OutQueueDepth);

  // A top may enter for any bottom already read, but only one that the head needs is ever
  // dropped. Tops enter in stream order, so the head's own tops are always in first.
  assign issue = active && head_valid_q && out_room &&
                 (tops_exhausted || (!top_queue_empty && !(top_col <= head_q.reach_high)));
  assign admit = active && !top_queue_empty && !top_behind && top_within_limit && free_any;
  assign drop = active && !top_queue_empty && !top_behind && top_within_head && !free_any && !issue;
  assign top_pop = active && !top_queue_empty && (top_behind || admit || drop);
  assign drop_o = drop;

  // Track the furthest reach of the bottoms read so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_limit_q <= '0;
    end else if (flush) begin
      admit_limit_q <= {1'b1, {(ColBoundWidth - 1) {1'b0}}};
    end else if (bounds_valid_q && (bounds_q.reach_high > admit_limit_q)) begin
      admit_limit_q <= bounds_q.reach_high;
    end
  end

  // Update the window, raising the eviction bound as a bottom reaches the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      evict_below_q  <= '0;
    end else if (flush) begin
      window_valid_q <= '0;
      evict_below_q  <= {1'b1, {(ColBoundWidth - 1) {1'b0}}};
    end else begin
      for (int entry = 0; entry < CorrelatorWindow; entry++) begin
        window_valid_q[entry] <= (admit && (free_index == WindowIndexWidth'(entry))) ||
                                 (window_valid_q[entry] && !entry_behind[entry]);
      end
      if (head_load && (next_bottom.reach_low > evict_below_q)) begin
        evict_below_q <= next_bottom.reach_low;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      window_top_q[free_index] <= top_head;
    end
  end

  // Compare the bottom at the head with every window entry
  rank_entry_t [CorrelatorWindow-1:0] compare_d;
  rank_entry_t [CorrelatorWindow-1:0] compare_q;
  logic                               compare_valid_q;
  bottom_tag_t                        compare_tag_q;

  always_comb begin
    for (int entry = 0; entry < CorrelatorWindow; entry++) begin
      logic signed [ ColBoundWidth-1:0] col;
      logic signed [ RowBoundWidth-1:0] row;
      logic signed [TimeBoundWidth-1:0] time_signed;
      logic        [     TimeWidth-1:0] top_time;
      logic                             in_window;
      logic        [     BendWidth-1:0] bend_up;
      logic        [  BendAbsWidth-1:0] bend_down;
      logic        [     TimeWidth-1:0] dt_up;
      logic        [     TimeWidth-1:0] dt_down;
      logic        [               5:0] dt_offset;

      col = $signed({2'b00, window_top_q[entry].col_half});
      row = $signed({2'b00, window_top_q[entry].row_half});
      top_time = window_top_q[entry].time_min;
      time_signed = $signed({3'b000, top_time});

      in_window = window_valid_q[entry] &&
                  (col >= head_q.col_low) && (col <= head_q.col_high) &&
                  (row >= head_q.row_low) && (row <= head_q.row_high) &&
                  (time_signed >= head_q.time_low) && (time_signed <= head_q.time_high);

      bend_up = BendWidth'(col - head_q.col_key);
      bend_down = BendAbsWidth'(head_q.col_key - col);
      dt_up = top_time - head_q.time_min;
      dt_down = head_q.time_min - top_time;
      dt_offset = 6'(time_signed - head_q.time_low);

      // Give an entry outside the window a fixed key so that stale fields never reach the tree
      if (in_window) begin
        compare_d[entry].key.invalid = 1'b0;
        compare_d[entry].key.bend_positive = (col >= head_q.col_key);
        compare_d[entry].key.bend_abs = (col >= head_q.col_key) ? bend_up[BendAbsWidth-1:0] :
                                                                 bend_down;
        compare_d[entry].key.dt_positive = (top_time >= head_q.time_min);
        compare_d[entry].key.dt_abs = (top_time >= head_q.time_min) ? dt_up : dt_down;
        compare_d[entry].bend = bend_up;
        compare_d[entry].dt_bin = DtBinWidth'(dt_offset >> cfg_i.dt_shift);
      end else begin
        compare_d[entry] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    compare_q <= compare_d;
    compare_tag_q <= '{
        col_half: head_q.col_half,
        row_half: head_q.row_half,
        width_class: head_q.width_class,
        rt_bin: head_q.rt_bin
    };
  end

  // Rank and keep the best two
  logic        rank_valid;
  rank_entry_t rank_best;
  rank_entry_t rank_second;
  bottom_tag_t rank_tag;
  logic        rank_busy;

  hsl_correlator_rank u_rank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (compare_valid_q),
      .entries_i(compare_q),
      .tag_i    (compare_tag_q),
      .valid_o  (rank_valid),
      .best_o   (rank_best),
      .second_o (rank_second),
      .tag_o    (rank_tag),
      .busy_o   (rank_busy)
  );

  // Form the candidates
  function automatic candidate_t make_candidate(input logic [BendWidth-1:0] bend,
                                                input logic [DtBinWidth-1:0] dt_bin,
                                                input bottom_tag_t tag);
    candidate_t cand;
    cand.addr.region = RegionWidth'(Region);
    cand.addr.bend = bend;
    cand.addr.dt_bin = dt_bin;
    cand.addr.rt_bin = tag.rt_bin;
    cand.addr.width_class = tag.width_class;
    cand.col_half = tag.col_half;
    cand.row_half = tag.row_half;
    return cand;
  endfunction

  cand_pair_t out_in;
  cand_pair_t out_head;
  logic       out_push;
  logic       out_pop;
  logic       out_empty;
  logic       out_full;

  assign out_in.second_valid = !rank_second.key.invalid;
  assign out_in.cand[0] = make_candidate(rank_best.bend, rank_best.dt_bin, rank_tag);
  assign out_in.cand[1] = make_candidate(rank_second.bend, rank_second.dt_bin, rank_tag);
  assign out_push = rank_valid && !rank_best.key.invalid;

  hsl_fifo #(
      .Width($bits(cand_pair_t)),
      .Depth(OutQueueDepth)
  ) u_out_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (out_push),
      .data_i (out_in),
      .full_o (out_full),
      .pop_i  (out_pop),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_queue_count)
  );

  assign out_pop = cand_ready_i && !out_empty;
  assign cand_valid_o = out_empty ? 2'b00 : {out_head.second_valid, 1'b1};
  assign cand_o = out_empty ? '0 : out_head.cand;

  // Lane is done once its last candidates are accepted
  assign done_o = ctrl_q.run && (ctrl_q.aborted || (ctrl_q.remaining == '0)) &&
                  !compare_valid_q && !rank_busy && out_empty;

  // Sink fields that this lane does not use
  logic unused_inputs;
  assign unused_inputs = ^{bottom_data_i.tot_sum, bottom_data_i.spare, top_data_i.tot_sum,
                           top_data_i.spare, top_data_i.width_class, bottom_marks_i.head_end,
                           bottom_marks_i.head_closed, bottom_marks_i.tail_start,
                           left_marks_i.total, left_marks_i.edge_count, left_marks_i.head_end,
                           left_marks_i.head_closed, own_marks_i.total, own_marks_i.head_end,
                           own_marks_i.head_closed, own_marks_i.tail_start, right_marks_i.total,
                           right_marks_i.body_count, right_marks_i.head_closed,
                           right_marks_i.tail_start, bottom_queue_full, top_queue_full,
                           rank_best.key.bend_abs, rank_best.key.dt_abs,
                           rank_best.key.bend_positive, rank_best.key.dt_positive,
                           rank_second.key.bend_abs, rank_second.key.dt_abs,
                           rank_second.key.bend_positive, rank_second.key.dt_positive,
                           bottom_marks_i.body_count[0], head_q.reach_low};

  // Assertions
  `HSL_ASSERT_NEVER(BottomQueueOverflow, bounds_valid_q && bottom_queue_full && !head_load, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(TopQueueOverflow, top_valid_i && active && top_queue_full && !top_pop, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(OutQueueOverflow, out_push && out_full, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RemainingUnderflow, (32'(consumed) > 32'(ctrl_q.remaining)) && ctrl_q.run,
                    clk_i, rst_ni)
  `HSL_ASSERT(CandidatesHeld, (|cand_valid_o && !cand_ready_i) |=> (cand_o == $past(cand_o)),
              clk_i, rst_ni)
  `HSL_COVER(WindowDrop, drop, clk_i, rst_ni)
  `HSL_COVER(TwoCandidates, cand_valid_o == 2'b11, clk_i, rst_ni)

endmodule
