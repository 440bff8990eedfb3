// Correlator lane read issue

module hsl_correlator_issue
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned Region = 0,
    parameter int unsigned TopQueueDepth = TopReadCredits,
    parameter int unsigned CopyQueueDepth = 8,
    localparam int unsigned TopQueueCountWidth = $clog2(TopQueueDepth + 1),
    localparam int unsigned CopyQueueCountWidth = $clog2(CopyQueueDepth + 1)
) (
    input  logic                                   clk_i,
    input  logic         [                    2:0] rst_tmr_ni,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  logic                                   abort_i,
    input  store_marks_t                           bottom_marks_i,
    input  store_marks_t                           left_marks_i,
    input  store_marks_t                           own_marks_i,
    input  store_marks_t                           right_marks_i,
    input  logic                                   bottom_room_i,
    input  logic                                   bottom_valid_i,
    input  logic                                   bottom_double_i,
    input  logic                                   head_done_i,
    input  logic                                   top_valid_i,
    input  logic                                   top_empty_i,
    input  logic                                   top_pop_i,
    input  logic         [ TopQueueCountWidth-1:0] top_queue_count_i,
    input  logic                                   copy_valid_i,
    input  logic                                   copy_double_i,
    input  logic                                   copy_pop_i,
    input  logic         [CopyQueueCountWidth-1:0] copy_queue_count_i,
    output logic                                   active_o,
    output logic                                   bottom_read_o,
    output logic                                   bottom_req_o,
    output logic         [     StoreAddrWidth-1:0] bottom_addr_o,
    output logic                                   top_req_o,
    output top_source_e                            top_source_o,
    output logic         [     StoreAddrWidth-1:0] top_addr_o,
    output logic                                   copy_req_o,
    output logic         [ HeadCopyIndexWidth-1:0] copy_index_o,
    output logic                                   tops_issued_o,
    output logic                                   copies_issued_o,
    output logic                                   reads_done_o,
    output logic         [    StoreCountWidth-1:0] remaining_o,
    output logic                                   seu_o
);

  `include "hsl_assert.svh"

  localparam logic HasLeft = (Region > 0);
  localparam logic HasRight = (Region < NumRegions - 1);
  localparam top_phase_e FirstPhase = HasLeft ? TopTail : TopOwnEdge;

  localparam int unsigned TopCreditWidth = $clog2(TopQueueDepth + 1) + 1;
  localparam int unsigned CopyCreditWidth = $clog2(CopyQueueDepth + 1) + 1;
  localparam int unsigned TopOutstandingWidth = $clog2(TopQueueDepth + 1);
  localparam int unsigned CopyOutstandingWidth = $clog2(CopyQueueDepth + 1);

  // Change of a credit count: a read takes a place, and an entry that leaves its queue or a read
  // that returns nothing gives one back
  function automatic logic signed [2:0] credit_change(input logic taken, input logic freed,
                                                      input logic returned);
    return $signed(3'(freed) + 3'(returned) - 3'(taken));
  endfunction

  // Control state
  lane_ctrl_t       ctrl_q;
  lane_ctrl_t       ctrl_d;
  lane_ctrl_t       state;
  logic             ctrl_mismatch;
  logic       [4:0] count_mismatch;
  logic             active;

  // Take the start values in the cycle of start_i, so that the first reads leave in the next cycle
  always_comb begin
    state = ctrl_q;
    if (start_i) begin
      state.run = 1'b1;
      state.aborted = 1'b0;
      state.bottom_body = 1'b0;
      state.bottom_index = '0;
      state.top_phase = FirstPhase;
      state.top_index = HasLeft ? left_marks_i.tail_start : '0;
      state.copy_index = '0;
      state.remaining = bottom_marks_i.total;
    end
  end

  assign active   = state.run && !state.aborted && !abort_i;
  assign active_o = active;

  // Bottom read pointer: left-edge section, then body
  logic [StoreCountWidth-1:0] bottom_limit;
  logic                       bottom_at_end;
  logic                       bottom_req;

  assign bottom_limit = state.bottom_body ? bottom_marks_i.body_count : bottom_marks_i.edge_count;
  assign bottom_at_end = (state.bottom_index >= bottom_limit);
  assign bottom_req = active && (state.remaining != '0) && !bottom_at_end && bottom_room_i;
  assign bottom_read_o = bottom_req;

  // Top read pointer: left tail band, own sections, right edge section and head band
  logic        [    StoreCountWidth-1:0] top_limit;
  logic                                  top_at_end;
  logic        [     TopCreditWidth-1:0] top_credit_q;
  logic        [     TopCreditWidth-1:0] top_credit_d;
  logic signed [                    2:0] top_credit_change;
  logic        [TopOutstandingWidth-1:0] top_outstanding_q;
  logic        [TopOutstandingWidth-1:0] top_outstanding_d;
  logic                                  top_returned;
  logic                                  top_req;
  top_phase_e                            top_next_phase;
  top_source_e                           top_source;

  always_comb begin
    case (state.top_phase)
      TopTail: begin
        top_limit = left_marks_i.body_count;
        top_next_phase = TopOwnEdge;
        top_source = SourceLeft;
      end
      TopOwnEdge: begin
        top_limit = own_marks_i.edge_count;
        top_next_phase = TopOwnBody;
        top_source = SourceOwn;
      end
      TopOwnBody: begin
        top_limit = own_marks_i.body_count;
        top_next_phase = HasRight ? TopRightEdge : TopDone;
        top_source = SourceOwn;
      end
      TopRightEdge: begin
        top_limit = right_marks_i.edge_count;
        top_next_phase = TopRightHead;
        top_source = SourceRight;
      end
      TopRightHead: begin
        top_limit = right_marks_i.head_end;
        top_next_phase = TopDone;
        top_source = SourceRight;
      end
      default: begin
        top_limit = '0;
        top_next_phase = TopDone;
        top_source = SourceOwn;
      end
    endcase
  end

  assign top_at_end = (state.top_index >= top_limit);
  assign top_req = active && (state.remaining != '0) && (state.top_phase != TopDone) &&
                   !top_at_end && (start_i || (top_credit_q != '0));

  // Head copy pointer: the first body words of the own region, beside the SRAM reads
  logic                                   copy_at_end;
  logic        [     CopyCreditWidth-1:0] copy_credit_q;
  logic        [     CopyCreditWidth-1:0] copy_credit_d;
  logic signed [                     2:0] copy_credit_change;
  logic        [CopyOutstandingWidth-1:0] copy_outstanding_q;
  logic        [CopyOutstandingWidth-1:0] copy_outstanding_d;
  logic                                   copy_req;

  assign copy_at_end = (state.copy_index >= own_marks_i.copied);
  assign copy_req = active && (state.remaining != '0) && !copy_at_end &&
                    (start_i || (copy_credit_q != '0));

  // Bottoms finished this cycle
  logic       bottom_dropped;
  logic [1:0] consumed;

  assign bottom_dropped = active && bottom_valid_i && bottom_double_i;
  assign consumed = 2'(head_done_i) + 2'(bottom_dropped);

  always_comb begin
    ctrl_d = state;
    if (abort_i && state.run) begin
      ctrl_d.aborted = 1'b1;
    end

    // Advance the bottom pointer
    if (!state.bottom_body && bottom_at_end) begin
      ctrl_d.bottom_body  = 1'b1;
      ctrl_d.bottom_index = '0;
    end else if (bottom_req) begin
      ctrl_d.bottom_index = state.bottom_index + 1'b1;
    end

    // Advance the top pointer
    // The own body continues after the words that the head copy holds
    if ((state.top_phase != TopDone) && top_at_end) begin
      ctrl_d.top_phase = top_next_phase;
      ctrl_d.top_index = (top_next_phase == TopOwnBody) ? own_marks_i.copied : '0;
    end else if (top_req) begin
      ctrl_d.top_index = state.top_index + 1'b1;
    end

    if (copy_req) begin
      ctrl_d.copy_index = state.copy_index + 1'b1;
    end

    ctrl_d.remaining = state.remaining - StoreCountWidth'(consumed);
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

  assign seu_o = ctrl_mismatch || (|count_mismatch);
  assign remaining_o = ctrl_q.remaining;

  // Register the reads
  lane_reads_t reads_d;
  lane_reads_t reads_q;

  always_comb begin
    reads_d = '0;
    reads_d.bottom = bottom_req;
    reads_d.bottom_addr = state.bottom_body ? state.bottom_index[StoreAddrWidth-1:0] :
                                              ~state.bottom_index[StoreAddrWidth-1:0];
    reads_d.top = top_req;
    reads_d.top_request.source = top_source;
    reads_d.top_request.addr = ((state.top_phase == TopOwnEdge) ||
                                (state.top_phase == TopRightEdge)) ?
                               ~state.top_index[StoreAddrWidth-1:0] :
                               state.top_index[StoreAddrWidth-1:0];
    reads_d.copy = copy_req;
    reads_d.copy_index = state.copy_index[HeadCopyIndexWidth-1:0];
  end

  hsl_tmr_reg #(
      .Width($bits(lane_reads_t))
  ) u_reads (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (reads_d),
      .q_o       (reads_q),
      .mismatch_o(count_mismatch[0])
  );

  assign bottom_req_o = reads_q.bottom;
  assign bottom_addr_o = reads_q.bottom_addr;
  assign top_req_o = reads_q.top;
  assign top_source_o = reads_q.top_request.source;
  assign top_addr_o = reads_q.top_request.addr;
  assign copy_req_o = reads_q.copy;
  assign copy_index_o = reads_q.copy_index;

  // Top read credit. A read that returns nothing (a double error, or a store write that took the
  // port) gives its place back.
  assign top_returned = top_valid_i || top_empty_i;

  assign top_credit_change = credit_change(top_req, top_pop_i, top_empty_i);
  assign top_credit_d = start_i ? TopCreditWidth'(TopQueueDepth) - TopCreditWidth'(top_req) :
      top_credit_q + TopCreditWidth'(top_credit_change);

  hsl_tmr_reg #(
      .Width(TopCreditWidth),
      .ResetValue(TopCreditWidth'(TopQueueDepth))
  ) u_top_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (top_credit_d),
      .q_o       (top_credit_q),
      .mismatch_o(count_mismatch[1])
  );

  // Top reads in flight, counted until their word or empty return comes back
  assign top_outstanding_d = start_i ? TopOutstandingWidth'(top_req) :
      top_outstanding_q + TopOutstandingWidth'(top_req) - TopOutstandingWidth'(top_returned);

  hsl_tmr_reg #(
      .Width(TopOutstandingWidth)
  ) u_top_outstanding (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (top_outstanding_d),
      .q_o       (top_outstanding_q),
      .mismatch_o(count_mismatch[2])
  );

  // Head copy read credit. An entry whose read-back found a double error gives its place back.
  assign copy_credit_change = credit_change(copy_req, copy_pop_i, copy_valid_i && copy_double_i);
  assign copy_credit_d = start_i ? CopyCreditWidth'(CopyQueueDepth) - CopyCreditWidth'(copy_req) :
      copy_credit_q + CopyCreditWidth'(copy_credit_change);

  hsl_tmr_reg #(
      .Width(CopyCreditWidth),
      .ResetValue(CopyCreditWidth'(CopyQueueDepth))
  ) u_copy_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (copy_credit_d),
      .q_o       (copy_credit_q),
      .mismatch_o(count_mismatch[3])
  );

  // Head copy reads in flight
  assign copy_outstanding_d = start_i ? CopyOutstandingWidth'(copy_req) :
      copy_outstanding_q + CopyOutstandingWidth'(copy_req) - CopyOutstandingWidth'(copy_valid_i);

  hsl_tmr_reg #(
      .Width(CopyOutstandingWidth)
  ) u_copy_outstanding (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (copy_outstanding_d),
      .q_o       (copy_outstanding_q),
      .mismatch_o(count_mismatch[4])
  );

  // Report the streams and the crossing's reads that have ended. After an abort the reads in
  // flight are dropped instead, so the lane does not wait for them.
  assign tops_issued_o = (state.top_phase == TopDone) && (top_outstanding_q == '0);
  assign copies_issued_o = copy_at_end && (copy_outstanding_q == '0);
  assign reads_done_o = ctrl_q.run && (ctrl_q.aborted || ((ctrl_q.remaining == '0) &&
                        (top_outstanding_q == '0) && (copy_outstanding_q == '0)));

  // Sink fields that the read issue does not use
  logic unused_inputs;
  assign unused_inputs = ^{bottom_marks_i.head_end, bottom_marks_i.head_closed,
                           bottom_marks_i.tail_start,
                           left_marks_i.total, left_marks_i.edge_count, left_marks_i.head_end,
                           left_marks_i.head_closed, own_marks_i.total, own_marks_i.head_end,
                           own_marks_i.head_closed, own_marks_i.tail_start, right_marks_i.total,
                           right_marks_i.body_count, right_marks_i.head_closed,
                           right_marks_i.tail_start, bottom_marks_i.body_count[0],
                           top_queue_count_i, bottom_marks_i.copied, left_marks_i.copied,
                           right_marks_i.copied, copy_queue_count_i};

  // Assertions
  `HSL_ASSERT_NEVER(RemainingUnderflow, (32'(consumed) > 32'(ctrl_q.remaining)) && ctrl_q.run,
                    clk_i, rst_ni)
  `HSL_ASSERT(
      TopCreditKept,
      (active && !start_i) |-> (32'(top_credit_q) + 32'(top_queue_count_i) + 32'(top_outstanding_q) == TopQueueDepth),
      clk_i, rst_ni)
  `HSL_ASSERT(
      CopyCreditKept,
      (active && !start_i) |-> (32'(copy_credit_q) + 32'(copy_queue_count_i) + 32'(copy_outstanding_q) == CopyQueueDepth),
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(TopReturnBoth, top_valid_i && top_empty_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(TopReturnUnasked, top_returned && active && (top_outstanding_q == '0), clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(CopyReturnUnasked, copy_valid_i && active && (copy_outstanding_q == '0), clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(ReadsAfterAbort,
                    (state.aborted || abort_i) && (reads_d.bottom || reads_d.top || reads_d.copy),
                    clk_i, rst_ni)

endmodule
