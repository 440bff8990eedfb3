// Stub correlator lane

module hsl_correlator_lane
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned Region = 0
) (
    input  logic                                  clk_i,
    input  logic         [                   2:0] rst_tmr_ni,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic                                  abort_i,
    input  lane_cfg_t                             cfg_i,
    input  store_marks_t                          bottom_marks_i,
    input  store_marks_t                          left_marks_i,
    input  store_marks_t                          own_marks_i,
    input  store_marks_t                          right_marks_i,
    output logic                                  bottom_req_o,
    output logic         [    StoreAddrWidth-1:0] bottom_addr_o,
    input  logic                                  bottom_valid_i,
    input  store_data_t                           bottom_data_i,
    input  logic                                  bottom_double_i,
    output logic                                  top_req_o,
    output top_source_e                           top_source_o,
    output logic         [    StoreAddrWidth-1:0] top_addr_o,
    input  logic                                  top_valid_i,
    input  logic                                  top_empty_i,
    input  store_data_t                           top_data_i,
    output logic                                  copy_req_o,
    output logic         [HeadCopyIndexWidth-1:0] copy_index_o,
    input  logic                                  copy_valid_i,
    input  head_copy_t                            copy_data_i,
    output logic                                  copy_single_o,
    output logic                                  copy_double_o,
    output logic         [                   1:0] cand_valid_o,
    output candidate_t   [                   1:0] cand_o,
    input  logic                                  cand_ready_i,
    output logic                                  done_o,
    output logic         [   StoreCountWidth-1:0] remaining_o,
    output logic         [                   1:0] drop_o,
    output logic                                  seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned BottomQueueDepth = 16;
  localparam int unsigned TopQueueDepth = TopReadCredits;
  localparam int unsigned CopyQueueDepth = 8;
  localparam int unsigned OutQueueDepth = 16;
  localparam int unsigned EvalDepth = CompareStages + RankStages;
  localparam int unsigned OutRoomLimit = OutQueueDepth - EvalDepth;
  localparam int unsigned OutQueueCountWidth = $clog2(OutQueueDepth + 1);

  // Read issue: control state, read pointers, credits and reads in flight
  logic                                active;
  logic                                bottom_room;
  logic                                bottom_req;
  logic                                head_done;
  logic                                top_pop;
  logic                                copy_pop;
  logic [ $clog2(TopQueueDepth+1)-1:0] top_queue_count;
  logic [$clog2(CopyQueueDepth+1)-1:0] copy_queue_count;
  logic                                tops_issued;
  logic                                copies_issued;
  logic                                reads_done;
  logic                                issue_mismatch;
  logic [                         3:0] queue_mismatch;

  hsl_correlator_issue #(
      .Region        (Region),
      .TopQueueDepth (TopQueueDepth),
      .CopyQueueDepth(CopyQueueDepth)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_tmr_ni        (rst_tmr_ni),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .abort_i           (abort_i),
      .bottom_marks_i    (bottom_marks_i),
      .left_marks_i      (left_marks_i),
      .own_marks_i       (own_marks_i),
      .right_marks_i     (right_marks_i),
      .bottom_room_i     (bottom_room),
      .bottom_valid_i    (bottom_valid_i),
      .bottom_double_i   (bottom_double_i),
      .head_done_i       (head_done),
      .top_valid_i       (top_valid_i),
      .top_empty_i       (top_empty_i),
      .top_pop_i         (top_pop),
      .top_queue_count_i (top_queue_count),
      .copy_valid_i      (copy_valid_i),
      .copy_double_i     (copy_data_i.double_error),
      .copy_pop_i        (copy_pop),
      .copy_queue_count_i(copy_queue_count),
      .active_o          (active),
      .bottom_read_o     (bottom_req),
      .bottom_req_o      (bottom_req_o),
      .bottom_addr_o     (bottom_addr_o),
      .top_req_o         (top_req_o),
      .top_source_o      (top_source_o),
      .top_addr_o        (top_addr_o),
      .copy_req_o        (copy_req_o),
      .copy_index_o      (copy_index_o),
      .tops_issued_o     (tops_issued),
      .copies_issued_o   (copies_issued),
      .reads_done_o      (reads_done),
      .remaining_o       (remaining_o),
      .seu_o             (issue_mismatch)
  );

  assign seu_o = issue_mismatch || (|queue_mismatch);

  logic flush;

  assign flush = start_i || abort_i;

  // Bottom path: bounds, queue and read credit
  logic                            bounds_valid;
  logic signed [ColBoundWidth-1:0] bounds_reach_high;
  logic                            bottom_queue_empty;
  bottom_t                         next_bottom;
  logic                            head_load;
  logic                            head_valid_q;
  logic                            head_ready_q;
  bottom_t                         head_q;

  hsl_correlator_bottom #(
      .QueueDepth(BottomQueueDepth)
  ) u_bottom (
      .clk_i          (clk_i),
      .rst_tmr_ni     (rst_tmr_ni),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .flush_i        (flush),
      .active_i       (active),
      .cfg_i          (cfg_i),
      .read_i         (bottom_req),
      .bottom_valid_i (bottom_valid_i),
      .bottom_data_i  (bottom_data_i),
      .bottom_double_i(bottom_double_i),
      .room_o         (bottom_room),
      .bounds_valid_o (bounds_valid),
      .reach_high_o   (bounds_reach_high),
      .pop_i          (head_load),
      .empty_o        (bottom_queue_empty),
      .head_o         (next_bottom),
      .seu_o          (queue_mismatch[0])
  );

  // Top queue, with the bands each top enters
  logic       top_queue_empty;
  logic       top_queue_full;
  top_entry_t top_in;
  top_entry_t top_head;

  // A top enters its own band only
  function automatic logic [NumBands-1:0] top_bands(input logic [BandWidth-1:0] band);
    return NumBands'(1) << band;
  endfunction

  always_comb begin
    top_in.top = '{
        col_half: top_data_i.col_half,
        row_half: top_data_i.row_half,
        time_min: top_data_i.time_min
    };
    top_in.bands = top_bands(top_data_i.row_half[RowHalfWidth-1-:BandWidth]);
  end

  hsl_fifo #(
      .Width($bits(top_entry_t)),
      .Depth(TopQueueDepth)
  ) u_top_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (flush),
      .push_i    (top_valid_i && active),
      .data_i    (top_in),
      .full_o    (top_queue_full),
      .pop_i     (top_pop),
      .data_o    (top_head),
      .empty_o   (top_queue_empty),
      .count_o   (top_queue_count),
      .seu_o     (queue_mismatch[1])
  );

  // Head copy queue. An entry whose read-back found a double error is dropped like an SRAM read.
  logic       copy_queue_empty;
  logic       copy_queue_full;
  top_entry_t copy_in;
  top_entry_t copy_head;

  always_comb begin
    copy_in.top = '{
        col_half: copy_data_i.col_half,
        row_half: copy_data_i.row_half,
        time_min: copy_data_i.time_min
    };
    copy_in.bands = top_bands(copy_data_i.row_half[RowHalfWidth-1-:BandWidth]);
  end

  hsl_fifo #(
      .Width($bits(top_entry_t)),
      .Depth(CopyQueueDepth)
  ) u_copy_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (flush),
      .push_i    (copy_valid_i && !copy_data_i.double_error && active),
      .data_i    (copy_in),
      .full_o    (copy_queue_full),
      .pop_i     (copy_pop),
      .data_o    (copy_head),
      .empty_o   (copy_queue_empty),
      .count_o   (copy_queue_count),
      .seu_o     (queue_mismatch[3])
  );

  // Window
  logic                            window_write;
  logic                            copy_write;
  logic signed [ColBoundWidth-1:0] evict_below;
  logic        [     NumBands-1:0] band_free;
  logic        [     NumBands-1:0] band_free_two;
  logic                            window_settled;
  logic        [WindowEntries-1:0] window_valid;
  top_t        [WindowEntries-1:0] window_top;

  // The head copy is the first writer, so it takes the lowest free entry of a band
  hsl_correlator_window u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .write_i       (copy_write),
      .write_bands_i (copy_head.bands),
      .write_top_i   (copy_head.top),
      .second_write_i(window_write),
      .second_bands_i(top_head.bands),
      .second_top_i  (top_head.top),
      .bound_load_i  (head_load),
      .bound_i       (next_bottom.reach_low),
      .evict_below_o (evict_below),
      .free_any_o    (band_free),
      .free_two_o    (band_free_two),
      .settled_o     (window_settled),
      .read_valid_o  (window_valid),
      .read_top_o    (window_top)
  );

  // Decide what the tops at the heads of both queues and the bottom at the head do
  logic signed [     ColBoundWidth-1:0] top_col;
  logic signed [     ColBoundWidth-1:0] copy_col;
  logic signed [     ColBoundWidth-1:0] admit_limit_q;
  logic                                 top_ready;
  logic                                 top_beyond_head;
  logic                                 top_behind;
  logic                                 top_in_limit;
  logic                                 top_in_turn;
  logic                                 top_bands_free;
  logic                                 copy_ready;
  logic                                 copy_beyond_head;
  logic                                 copy_behind;
  logic                                 copy_in_limit;
  logic                                 copy_in_turn;
  logic                                 copy_bands_free;
  logic        [          NumBands-1:0] copy_takes;
  logic        [          NumBands-1:0] top_room;
  logic                                 head_needs_top;
  logic                                 head_needs_copy;
  logic                                 tops_exhausted;
  logic                                 copy_exhausted;
  logic                                 both_streams;
  logic                                 top_passed;
  logic                                 copy_passed;
  logic                                 head_ready;
  logic                                 out_room;
  logic                                 issue;
  logic                                 admit;
  logic                                 drop;
  logic                                 copy_admit;
  logic                                 copy_drop;
  logic        [OutQueueCountWidth-1:0] out_queue_count;

  assign top_col = $signed({2'b00, top_head.top.col_half});
  assign copy_col = $signed({2'b00, copy_head.top.col_half});
  assign top_ready = active && !top_queue_empty;
  assign copy_ready = active && !copy_queue_empty;
  assign top_beyond_head = (top_col > head_q.reach_high);
  assign copy_beyond_head = (copy_col > head_q.reach_high);
  assign top_behind = (top_col < evict_below);
  assign copy_behind = (copy_col < evict_below);
  assign top_in_limit = (top_col <= admit_limit_q);
  assign copy_in_limit = (copy_col <= admit_limit_q);
  assign tops_exhausted = tops_issued && top_queue_empty;
  assign copy_exhausted = copies_issued && copy_queue_empty;
  assign out_room = (out_queue_count < OutQueueCountWidth'(OutRoomLimit));

  // A stream has passed the head once it has ended or its next top lies beyond the head's reach.
  // The head is ready once both have, and it stays ready while the output queue is full, because
  // a later top can be admitted and leave a queue empty.
  assign top_passed = tops_exhausted || (!top_queue_empty && top_beyond_head);
  assign copy_passed = copy_exhausted || (!copy_queue_empty && copy_beyond_head);
  assign head_ready = head_ready_q || (top_passed && copy_passed);
  assign issue = active && head_valid_q && head_ready && out_room;
  assign head_done = issue;
  assign head_load = active && (!head_valid_q || head_done) && !bottom_queue_empty;

  // A top enters for any bottom already read once all its bands have room. While both streams
  // run they are not in one order, so a top enters only when the head reaches it or it lies no
  // further than the other stream's next top. A full band then still holds only tops within six
  // half-pixels of the head's reach. Only a top that the head still needs is ever dropped, and
  // only from a band that is full once the eviction bound has settled.
  assign both_streams = !tops_exhausted && !copy_exhausted;
  assign copy_in_turn = !both_streams || (head_valid_q && !copy_beyond_head) ||
                        (!top_queue_empty && (copy_col <= top_col));
  assign top_in_turn = !both_streams || (head_valid_q && !top_beyond_head) ||
                       (!copy_queue_empty && (top_col <= copy_col));
  assign head_needs_copy = head_valid_q && !head_ready_q && !copy_beyond_head;
  assign head_needs_top = head_valid_q && !head_ready_q && !top_beyond_head;

  assign copy_bands_free = &(band_free | ~copy_head.bands);
  assign copy_admit = copy_ready && !copy_behind && copy_in_limit && copy_in_turn && copy_bands_free;
  assign copy_drop = copy_ready && !copy_behind && head_needs_copy && !copy_bands_free &&
                     window_settled;
  assign copy_pop = copy_ready && (copy_behind || copy_admit || copy_drop);
  assign copy_write = copy_admit || copy_drop;

  // The SRAM stream gets what the head copy leaves of each band
  assign copy_takes = {NumBands{copy_write}} & copy_head.bands & band_free;
  assign top_room = (copy_takes & band_free_two) | (~copy_takes & band_free);
  assign top_bands_free = &(top_room | ~top_head.bands);
  assign admit = top_ready && !top_behind && top_in_limit && top_in_turn && top_bands_free;
  assign drop = top_ready && !top_behind && head_needs_top && !top_bands_free && window_settled;
  assign top_pop = top_ready && (top_behind || admit || drop);
  assign window_write = admit || drop;

  // Register the events for the control
  logic [1:0] drop_q;
  logic       copy_single_q;
  logic       copy_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
      copy_single_q <= 1'b0;
      copy_double_q <= 1'b0;
    end else begin
      drop_q <= {drop, copy_drop};
      copy_single_q <= copy_valid_i && copy_data_i.single_error;
      copy_double_q <= copy_valid_i && copy_data_i.double_error;
    end
  end

  assign drop_o = drop_q;
  assign copy_single_o = copy_single_q;
  assign copy_double_o = copy_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_ready_q <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
      head_ready_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
      head_ready_q <= 1'b0;
    end else if (head_done) begin
      head_valid_q <= 1'b0;
      head_ready_q <= 1'b0;
    end else begin
      head_ready_q <= head_valid_q && head_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= next_bottom;
    end
  end

  // Track the furthest reach of the bottoms read so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_limit_q <= {1'b1, {(ColBoundWidth - 1) {1'b0}}};
    end else if (flush) begin
      admit_limit_q <= {1'b1, {(ColBoundWidth - 1) {1'b0}}};
    end else if (bounds_valid && (bounds_reach_high > admit_limit_q)) begin
      admit_limit_q <= bounds_reach_high;
    end
  end

  // Compare the bottom at the head with every band it reaches
  logic        [WindowEntries-1:0] compare_enable;
  logic                            compare_valid;
  rank_entry_t [WindowEntries-1:0] compare_entries;
  bottom_tag_t                     compare_tag;
  logic                            compare_busy;

  for (genvar band = 0; band < NumBands; band++) begin : g_band_enable
    assign compare_enable[band*CorrelatorWindow+:CorrelatorWindow] =
        window_valid[band*CorrelatorWindow+:CorrelatorWindow] & {CorrelatorWindow{head_q.bands[band]}};
  end

  hsl_correlator_compare u_compare (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (issue),
      .bottom_i     (head_q),
      .entry_valid_i(compare_enable),
      .entry_i      (window_top),
      .dt_shift_i   (cfg_i.dt_shift),
      .valid_o      (compare_valid),
      .entries_o    (compare_entries),
      .tag_o        (compare_tag),
      .busy_o       (compare_busy)
  );

  // Rank and keep the best two
  logic        rank_valid;
  rank_entry_t rank_best;
  rank_entry_t rank_second;
  bottom_tag_t rank_tag;
  logic        rank_busy;

  hsl_correlator_rank u_rank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (compare_valid),
      .entries_i(compare_entries),
      .tag_i    (compare_tag),
      .valid_o  (rank_valid),
      .best_o   (rank_best),
      .second_o (rank_second),
      .tag_o    (rank_tag),
      .busy_o   (rank_busy)
  );

  // Form the candidates
  candidate_t cand_base;

  always_comb begin
    cand_base = '0;
    cand_base.addr.region = RegionWidth'(Region);
    cand_base.addr.rt_bin = rank_tag.rt_bin;
    cand_base.addr.width_class = rank_tag.width_class;
    cand_base.col_half = rank_tag.col_half;
    cand_base.row_half = rank_tag.row_half;
  end

  cand_pair_t out_in;
  cand_pair_t out_head;
  logic       out_push;
  logic       out_pop;
  logic       out_empty;
  logic       out_full;

  assign out_in.second_valid = !rank_second.key.invalid;
  always_comb begin
    out_in.cand = {cand_base, cand_base};
    out_in.cand[0].addr.bend = rank_best.bend;
    out_in.cand[0].addr.dt_bin = rank_best.dt_bin;
    out_in.cand[1].addr.bend = rank_second.bend;
    out_in.cand[1].addr.dt_bin = rank_second.dt_bin;
  end
  assign out_push = rank_valid && !rank_best.key.invalid;

  hsl_fifo #(
      .Width($bits(cand_pair_t)),
      .Depth(OutQueueDepth)
  ) u_out_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (1'b0),
      .push_i    (out_push),
      .data_i    (out_in),
      .full_o    (out_full),
      .pop_i     (out_pop),
      .data_o    (out_head),
      .empty_o   (out_empty),
      .count_o   (out_queue_count),
      .seu_o     (queue_mismatch[2])
  );

  assign out_pop = cand_ready_i && !out_empty;
  assign cand_valid_o = out_empty ? 2'b00 : {out_head.second_valid, 1'b1};
  assign cand_o = out_empty ? '0 : out_head.cand;

  // Lane is done once its reads have ended and its last candidates are accepted
  assign done_o = reads_done && !compare_busy && !rank_busy && out_empty;

  // Sink fields that this lane does not use
  logic unused_inputs;
  assign unused_inputs = ^{top_data_i.tot_sum, top_data_i.spare, top_data_i.width_class,
                           top_queue_full,
                           rank_best.key.bend_abs, rank_best.key.dt_abs,
                           rank_best.key.bend_positive, rank_best.key.dt_positive,
                           rank_second.key.bend_abs, rank_second.key.dt_abs,
                           rank_second.key.bend_positive, rank_second.key.dt_positive,
                           head_q.reach_low, copy_queue_full};

  // Assertions
  `HSL_ASSERT_NEVER(TopQueueOverflow, top_valid_i && active && top_queue_full && !top_pop, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(OutQueueOverflow, out_push && out_full, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CopyQueueOverflow, copy_valid_i && active && copy_queue_full && !copy_pop,
                    clk_i, rst_ni)
  `HSL_ASSERT(DropBehindHead, drop |-> ((evict_below >= head_q.reach_low) && !top_beyond_head),
              clk_i, rst_ni)
  `HSL_ASSERT(CopyDropBehindHead,
              copy_drop |-> ((evict_below >= head_q.reach_low) && !copy_beyond_head), clk_i, rst_ni)
  `HSL_COVER(WindowDrop, drop, clk_i, rst_ni)
  `HSL_COVER(CopyDrop, copy_drop, clk_i, rst_ni)
  `HSL_COVER(TwoTopsAdmitted, copy_admit && admit, clk_i, rst_ni)
  `HSL_COVER(SeveralBands, issue && !$onehot(head_q.bands), clk_i, rst_ni)
  `HSL_COVER(EveryBand, issue && (&head_q.bands), clk_i, rst_ni)
  `HSL_ASSERT(BandReached, head_valid_q |-> (head_q.bands != '0), clk_i, rst_ni)
  `HSL_COVER(TwoCandidates, cand_valid_o == 2'b11, clk_i, rst_ni)

endmodule
