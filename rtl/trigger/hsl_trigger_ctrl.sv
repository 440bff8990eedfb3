// Trigger slot and readout control

module hsl_trigger_ctrl
  import hsl_pkg::*;
#(
    localparam int unsigned LaneIndexWidth = $clog2(TriggerLanes)
) (
    input  logic                                                          clk_i,
    input  logic            [                 2:0]                        rst_tmr_ni,
    input  logic                                                          rst_ni,
    input  front_slot_t                                                   slot_i,
    input  crossing_tag_t   [        NumSlots-1:0]                        tags_i,
    input  logic                                                          trigger_i,
    input  logic                                                          resync_i,
    input  trigger_cfg_t                                                  cfg_i,
    output logic                                                          first_o,
    output logic            [TriggerSlotWidth-1:0]                        write_slot_o,
    input  logic            [    TriggerLanes-1:0][TriggerCountWidth-1:0] lane_count_i,
    input  logic            [    TriggerLanes-1:0]                        lane_truncated_i,
    output logic                                                          load_o,
    output logic                                                          active_o,
    output logic            [TriggerSlotWidth-1:0]                        send_slot_o,
    output logic            [    TriggerLanes-1:0][TriggerCountWidth-1:0] kept_o,
    input  logic            [    TriggerLanes-1:0]                        lane_ready_i,
    output logic            [  LaneIndexWidth-1:0]                        lane_o,
    output logic                                                          taken_o,
    output logic                                                          ready_o,
    output raw_segment_t                                                  segment_o,
    input  logic                                                          start_i,
    input  logic                                                          sent_i,
    output trigger_status_t                                               status_o,
    output trigger_events_t                                               events_o,
    output logic                                                          seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned AgeWidth = 3;
  // Ages count crossing starts and stop at one past the largest latency
  localparam logic [AgeWidth-1:0] AgeGone = AgeWidth'(1 << TriggerLatencyWidth);
  localparam int unsigned RoundWidth = RawSegmentIndexWidth;
  localparam int unsigned SegmentShift = $clog2(RawSegmentWords);
  localparam int unsigned SegmentBoundWidth = RoundWidth + 1 + SegmentShift;

  typedef enum logic [1:0] {
    SendIdle,
    SendLoad,
    SendSeek,
    SendRun
  } send_phase_e;

  typedef struct packed {
    front_slot_t                           slot;
    logic                                  freeze;
    logic [TriggerSlotWidth-1:0]           freeze_slot;
    logic [SlotWidth-1:0]                  freeze_index;
    logic [TriggerSlotWidth-1:0]           write_slot;
    logic [TriggerSlots-1:0]               matching;
    logic [TriggerSlots-1:0][AgeWidth-1:0] age;
    send_phase_e                           phase;
    logic [TriggerSlotWidth-1:0]           send_slot;
    logic                                  waiting;
    logic [TriggerSlotWidth-1:0]           wait_slot;
    logic [LaneIndexWidth-1:0]             lane;
    logic [RoundWidth-1:0]                 round;
    logic                                  last;
    logic                                  ready;
    logic                                  taken;
    logic                                  sent;
    logic                                  trigger;
    trigger_cfg_t                          trigger_cfg;
    logic                                  resync;
  } ctrl_state_t;

  // The first crossing after reset is written into slot 0
  localparam ctrl_state_t StateReset = '{
      write_slot: TriggerSlotWidth'(TriggerSlots - 1),
      phase: SendIdle,
      default: '0
  };

  ctrl_state_t                                                                     state_q;
  ctrl_state_t                                                                     state_d;
  logic                                                                            mismatch;
  trigger_events_t                                                                 events;

  // Freeze the kept counts, truncation marks and number of a crossing after its window
  logic            [TriggerSlots-1:0][    TriggerLanes-1:0][TriggerCountWidth-1:0] kept_q;
  logic            [TriggerSlots-1:0][    TriggerLanes-1:0]                        truncated_q;
  logic            [TriggerSlots-1:0][CrossingNumWidth-1:0]                        number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      truncated_q <= '0;
      number_q <= '0;
    end else if (state_q.freeze) begin
      kept_q[state_q.freeze_slot] <= lane_count_i;
      truncated_q[state_q.freeze_slot] <= lane_truncated_i;
      number_q[state_q.freeze_slot] <= tags_i[state_q.freeze_index].number;
    end
  end

  // Lowest lane of a mask, lane 0 when it is empty
  function automatic logic [LaneIndexWidth-1:0] lowest_lane(input logic [TriggerLanes-1:0] mask);
    logic [LaneIndexWidth-1:0] lane;
    lane = '0;
    for (int index = TriggerLanes - 1; index >= 0; index--) begin
      if (mask[index]) begin
        lane = LaneIndexWidth'(index);
      end
    end
    return lane;
  endfunction

  // Find the lanes with a segment in this round and in the next
  logic [     TriggerLanes-1:0][TriggerCountWidth-1:0] kept_send;
  logic [SegmentBoundWidth-1:0]                        round_start;
  logic [SegmentBoundWidth-1:0]                        next_round_start;
  logic [     TriggerLanes-1:0]                        in_round;
  logic [     TriggerLanes-1:0]                        in_next_round;
  logic [     TriggerLanes-1:0]                        later_in_round;
  logic [     TriggerLanes-1:0]                        has_words;
  logic                                                offer_last;
  logic [   LaneIndexWidth-1:0]                        next_lane;
  logic [       RoundWidth-1:0]                        next_round;
  logic [RawWordCountWidth-1:0]                        offer_count;

  assign kept_send = kept_q[state_q.send_slot];
  assign round_start = {1'b0, state_q.round, SegmentShift'(0)};
  assign next_round_start = round_start + SegmentBoundWidth'(RawSegmentWords);

  always_comb begin
    for (int lane = 0; lane < TriggerLanes; lane++) begin
      has_words[lane] = (kept_send[lane] != '0);
      in_round[lane] = SegmentBoundWidth'(kept_send[lane]) > round_start;
      in_next_round[lane] = SegmentBoundWidth'(kept_send[lane]) > next_round_start;
      later_in_round[lane] = in_round[lane] && (LaneIndexWidth'(lane) > state_q.lane);
    end
  end

  assign offer_last = !(|later_in_round) && !(|in_next_round);
  assign next_lane  = (|later_in_round) ? lowest_lane(later_in_round) : lowest_lane(in_next_round);
  assign next_round = (|later_in_round) ? state_q.round : state_q.round + 1'b1;

  // Size the offered segment
  logic offer_full;

  assign offer_full = in_next_round[state_q.lane] ||
                      (in_round[state_q.lane] && (kept_send[state_q.lane][SegmentShift-1:0] == '0));
  assign offer_count = offer_full ? RawWordCountWidth'(RawSegmentWords)
                                  : RawWordCountWidth'(kept_send[state_q.lane][SegmentShift-1:0]);

  // Slots held by the crossing being sent and the one waiting
  function automatic logic [TriggerSlots-1:0] held_slots(
      input send_phase_e phase, input logic [TriggerSlotWidth-1:0] send_slot, input logic waiting,
      input logic [TriggerSlotWidth-1:0] wait_slot);
    logic [TriggerSlots-1:0] held;
    held = '0;
    if (phase != SendIdle) begin
      held[send_slot] = 1'b1;
    end
    if (waiting) begin
      held[wait_slot] = 1'b1;
    end
    return held;
  endfunction

  logic [       TriggerSlots-1:0] held_now;
  logic [       TriggerSlots-1:0] held_before;
  logic [       TriggerSlots-1:0] held_after;
  logic                           named_held;
  logic                           hold;
  logic                           crossing_done;
  logic [   TriggerSlotWidth-1:0] next_write_slot;
  logic [TriggerLatencyWidth-1:0] latency;
  logic [       TriggerSlots-1:0] named;
  logic [   TriggerSlotWidth-1:0] named_slot;

  assign held_now = held_slots(
      state_q.phase, state_q.send_slot, state_q.waiting, state_q.wait_slot
  );
  assign crossing_done = (state_q.phase == SendRun) && state_q.sent && state_q.last;
  assign latency = (state_q.trigger_cfg.latency == '0) ? TriggerLatencyWidth'(1)
                                                       : state_q.trigger_cfg.latency;

  always_comb begin
    state_d = state_q;
    events = '0;

    // Follow the words one cycle behind the slot
    state_d.slot = slot_i;
    state_d.freeze = state_q.slot.last;
    state_d.freeze_slot = state_q.write_slot;
    state_d.freeze_index = state_q.slot.index;
    state_d.last = offer_last;

    // Offer the segment at the lane pointer once its words are queued
    state_d.ready = (state_q.phase == SendRun) && !state_q.taken && !start_i &&
                    lane_ready_i[state_q.lane];

    // Step the readout of the crossing being sent
    case (state_q.phase)
      SendLoad: begin
        state_d.phase = SendSeek;
      end
      SendSeek: begin
        state_d.phase = SendRun;
        state_d.lane  = lowest_lane(has_words);
        state_d.round = '0;
      end
      default: begin
      end
    endcase

    // Act on the end of a segment one cycle late, which keeps the input off the slot logic
    if (start_i) begin
      state_d.taken = 1'b1;
    end
    state_d.sent = state_q.taken && !state_q.sent && sent_i;
    events.segment_sent = state_d.sent;
    if (state_q.sent) begin
      state_d.taken = 1'b0;
      state_d.lane  = next_lane;
      state_d.round = next_round;
    end

    // Release the crossing after its last segment and send the waiting one
    if (crossing_done) begin
      events.served = 1'b1;
      state_d.phase = SendIdle;
      if (state_q.waiting) begin
        state_d.phase = SendLoad;
        state_d.send_slot = state_q.wait_slot;
        state_d.waiting = 1'b0;
      end
    end

    // Take a resync one cycle late, taking every slot out of matching and dropping the waiting
    // crossing
    if (state_q.resync) begin
      state_d.matching = '0;
      if (state_d.waiting) begin
        events.dropped  = 1'b1;
        state_d.waiting = 1'b0;
      end
    end

    // Resolve a trigger one cycle late, so that a start in its own cycle has already moved the
    // write slot and a start in this cycle comes after it
    for (int slot = 0; slot < TriggerSlots; slot++) begin
      named[slot] = state_d.matching[slot] && (state_q.age[slot] == AgeWidth'(latency));
    end
    named_slot = '0;
    for (int slot = TriggerSlots - 1; slot >= 0; slot--) begin
      if (named[slot]) begin
        named_slot = TriggerSlotWidth'(slot);
      end
    end
    held_before = held_slots(state_d.phase, state_d.send_slot, state_d.waiting, state_d.wait_slot);
    named_held = |(named & held_before);
    hold = state_q.trigger && state_q.trigger_cfg.enable && (|named) && !named_held &&
           !state_d.waiting;

    if (state_q.trigger) begin
      events.received = 1'b1;
      if (!state_q.trigger_cfg.enable) begin
        events.refused_off = 1'b1;
      end else if (!(|named)) begin
        events.refused_gone = 1'b1;
      end else if (named_held || state_d.waiting) begin
        events.refused_busy = 1'b1;
      end else if (state_d.phase == SendIdle) begin
        state_d.phase = SendLoad;
        state_d.send_slot = named_slot;
      end else begin
        state_d.waiting   = 1'b1;
        state_d.wait_slot = named_slot;
      end
    end

    state_d.trigger = trigger_i;
    state_d.trigger_cfg = cfg_i;
    state_d.resync = resync_i;

    // Move the write slot at a start to the next slot not held, and age the others
    // Ages are distinct among the slots in matching, so at most one slot is named
    held_after = held_before | (hold ? named : '0);
    next_write_slot = state_q.write_slot + 1'b1;
    for (int step = TriggerSlots - 1; step >= 1; step--) begin
      if (!held_after[state_q.write_slot+TriggerSlotWidth'(step)]) begin
        next_write_slot = state_q.write_slot + TriggerSlotWidth'(step);
      end
    end

    if (slot_i.first) begin
      state_d.write_slot = next_write_slot;
      for (int slot = 0; slot < TriggerSlots; slot++) begin
        if (TriggerSlotWidth'(slot) == next_write_slot) begin
          state_d.age[slot] = '0;
          state_d.matching[slot] = 1'b1;
        end else if (state_q.age[slot] != AgeGone) begin
          state_d.age[slot] = state_q.age[slot] + 1'b1;
        end
      end
    end
  end

  hsl_tmr_reg #(
      .Width     ($bits(ctrl_state_t)),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(mismatch)
  );

  // Describe the segment at the lane pointer
  raw_segment_t segment_q;
  raw_segment_t segment_d;

  always_comb begin
    segment_d = '{
        frame_type: FrameTypeTrigger,
        last: offer_last,
        layer: state_q.lane[LaneIndexWidth-1],
        bus: state_q.lane[LaneWidth-1:0],
        number: number_q[state_q.send_slot],
        segment: state_q.round,
        count: offer_count,
        field: CountWidth'(kept_send[state_q.lane]),
        truncated: truncated_q[state_q.send_slot][state_q.lane],
        count_words: offer_last
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= '0;
      events_o  <= '0;
    end else begin
      segment_q <= segment_d;
      events_o  <= events;
    end
  end

  assign ready_o = state_q.ready;
  assign segment_o = segment_q;

  // Drive the lanes
  assign first_o = state_q.slot.first;
  assign write_slot_o = state_q.write_slot;
  assign load_o = (state_q.phase == SendLoad);
  assign active_o = (state_q.phase == SendSeek) || (state_q.phase == SendRun);
  assign send_slot_o = state_q.send_slot;
  assign kept_o = kept_send;
  assign lane_o = state_q.lane;
  assign taken_o = state_q.taken;

  // Report the held crossings
  always_comb begin
    status_o.held = 2'(state_q.phase != SendIdle) + 2'(state_q.waiting);
    status_o.sending = (state_q.phase != SendIdle);
  end

  assign seu_o = mismatch;

  // Only the number of a crossing tag matters here
  logic unused_tags;
  always_comb begin
    unused_tags = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      unused_tags ^= ^{tags_i[slot].bank_select, tags_i[slot].calibration, tags_i[slot].resync,
                       tags_i[slot].inserted, tags_i[slot].late, tags_i[slot].id_mismatch};
    end
  end

  `HSL_ASSERT_NEVER(WrittenSlotHeld, held_now[state_q.write_slot], clk_i, rst_ni)
  `HSL_ASSERT(AtMostTwoHeld, $countones(held_now) <= 2, clk_i, rst_ni)
  `HSL_ASSERT(
      WaitingBehindSending,
      state_q.waiting |-> (state_q.phase != SendIdle) && (state_q.wait_slot != state_q.send_slot),
      clk_i, rst_ni)
  `HSL_ASSERT(StartWhenReady, start_i |-> ready_o, clk_i, rst_ni)
  `HSL_ASSERT(SentWhenTaken, sent_i |-> state_q.taken && !state_q.sent, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FreezeOfSentSlot,
                    state_q.freeze && active_o && (state_q.freeze_slot == state_q.send_slot),
                    clk_i, rst_ni)
  `HSL_ASSERT(OfferHasWords, (state_q.phase == SendRun) && (|has_words) |-> in_round[state_q.lane],
              clk_i, rst_ni)
  `HSL_ASSERT(OneSlotNamed, $onehot0(named), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(TriggerWithResync, trigger_i && resync_i, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(InputsKnown, {trigger_i, resync_i, start_i, sent_i, slot_i}, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputsKnown, {ready_o, events_o, status_o, load_o, active_o, taken_o}, clk_i,
                    rst_ni)
  `HSL_COVER(TriggerWithStart, trigger_i && slot_i.first, clk_i, rst_ni)
  `HSL_COVER(TriggerBeforeStart, state_q.trigger && slot_i.first, clk_i, rst_ni)
  `HSL_COVER(TwoHeld, $countones(held_now) == 2, clk_i, rst_ni)

endmodule
