// Triggered readout test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Lanes = TriggerLanes;
  localparam int unsigned SlotWords = TriggerSlotWords;
  localparam int unsigned SegmentWords = RawSegmentWords;

  logic                                               rst_n;
  front_slot_t                                        slot;
  crossing_tag_t   [     NumSlots-1:0]                tags;
  logic            [    NumLayers-1:0][BusesPerLayer-1:0] valid_now;
  hit_word_t       [    NumLayers-1:0][BusesPerLayer-1:0] word_now;
  logic            [    NumLayers-1:0][BusesPerLayer-1:0] received_q;
  hit_word_t       [    NumLayers-1:0][BusesPerLayer-1:0] raw_q;
  logic                                               trigger;
  logic                                               resync;
  trigger_cfg_t                                       cfg;
  logic                                               ready;
  raw_segment_t                                       segment;
  logic            [ TriggerLanes-1:0][TriggerCountWidth-1:0] counts;
  logic                                               start;
  logic                                               read;
  raw_word_t                                          word;
  logic                                               sent;
  trigger_status_t                                    status;
  trigger_events_t                                    events;
  logic                                               seu;

  // Intake outputs trail the front slot by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_q <= '0;
      raw_q <= '0;
    end else begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int bus = 0; bus < BusesPerLayer; bus++) begin
          received_q[layer][bus] <= valid_now[layer][bus] && slot.open;
          raw_q[layer][bus] <= word_now[layer][bus];
        end
      end
    end
  end

  hsl_trigger u_dut (
      .clk_i     (clk),
      .rst_tmr_ni({3{rst_n}}),
      .slot_i    (slot),
      .tags_i    (tags),
      .received_i(received_q),
      .raw_i     (raw_q),
      .trigger_i (trigger),
      .resync_i  (resync),
      .cfg_i     (cfg),
      .ready_o   (ready),
      .segment_o (segment),
      .counts_o  (counts),
      .start_i   (start),
      .read_i    (read),
      .word_o    (word),
      .sent_i    (sent),
      .status_o  (status),
      .events_o  (events),
      .seu_o     (seu)
  );

  // One crossing as the ring should hold it
  class crossing_c;
    int unsigned number;
    int          serial;
    int          ring_slot;
    logic [31:0] words      [Lanes][$];
    bit          single_at  [int];
    logic [31:0] double_mask[int];

    function int unsigned kept(int lane);
      return (words[lane].size() > SlotWords) ? SlotWords : words[lane].size();
    endfunction
  endclass

  typedef struct {
    crossing_c   crossing;
    int          lane;
    int          index;
    int          count;
    int unsigned kept;
    bit          truncated;
    bit          last;
  } expected_segment_t;

  // Model state
  crossing_c         by_serial       [int];
  int                ring_owner      [TriggerSlots];
  bit                held            [TriggerSlots];
  int                write_slot;
  int                next_serial;
  int                latest_serial;
  int                starts_since;
  crossing_c         sending;
  crossing_c         waiting;
  expected_segment_t segments_left   [$];
  int unsigned       crossing_number;
  int unsigned       tag_index;

  // Expected and seen events
  int                expected_count  [9];
  int                seen_count      [9];
  string             event_name      [9] = '{
      "received",
      "served",
      "refused_off",
      "refused_gone",
      "refused_busy",
      "dropped",
      "segment_sent",
      "single_error",
      "double_error"
  };
  localparam int EvReceived = 0;
  localparam int EvServed = 1;
  localparam int EvOff = 2;
  localparam int EvGone = 3;
  localparam int EvBusy = 4;
  localparam int EvDropped = 5;
  localparam int EvSegment = 6;
  localparam int EvSingle = 7;
  localparam int EvDouble = 8;

  // Stimulus flags seen by the sender in the same cycle
  bit                trigger_now;
  bit                resync_now;
  bit                sender_pause;
  int unsigned       sender_gap_percent;
  int unsigned       sender_delay_max;
  int                segments_started;
  int                crossings_served;
  int                cycles_since_sent;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_count[EvReceived] += events.received;
      seen_count[EvServed] += events.served;
      seen_count[EvOff] += events.refused_off;
      seen_count[EvGone] += events.refused_gone;
      seen_count[EvBusy] += events.refused_busy;
      seen_count[EvDropped] += events.dropped;
      seen_count[EvSegment] += events.segment_sent;
      seen_count[EvSingle] += events.single_error;
      seen_count[EvDouble] += events.double_error;
    end
  end

  // Build the rounds of a crossing that starts sending
  function automatic void make_sending(crossing_c crossing);
    int max_kept = 0;
    sending = crossing;
    segments_left.delete();
    for (int lane = 0; lane < Lanes; lane++) begin
      if (crossing.kept(lane) > max_kept) max_kept = crossing.kept(lane);
    end
    if (max_kept == 0) begin
      segments_left.push_back('{crossing, 0, 0, 0, 0, 1'b0, 1'b1});
      return;
    end
    for (int round = 0; round * SegmentWords < max_kept; round++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        int kept;
        kept = crossing.kept(lane);
        if (kept > round * SegmentWords) begin
          int count;
          count = kept - round * SegmentWords;
          if (count > SegmentWords) count = SegmentWords;
          segments_left.push_back('{crossing, lane, round, count, kept,
                                    crossing.words[lane].size() > SlotWords, 1'b0});
        end
      end
    end
    segments_left[segments_left.size()-1].last = 1'b1;
  endfunction

  function automatic int held_count();
    int total = 0;
    foreach (held[ring_slot]) total += held[ring_slot];
    return total;
  endfunction

  // A counted crossing start moves the write slot past held slots
  function automatic void model_start(crossing_c crossing);
    int next;
    next = write_slot;
    do next = (next + 1) % TriggerSlots; while (held[next]);
    write_slot = next;
    crossing.serial = next_serial++;
    crossing.ring_slot = next;
    ring_owner[next] = crossing.serial;
    by_serial[crossing.serial] = crossing;
    latest_serial = crossing.serial;
    starts_since++;
  endfunction

  // Resolve a trigger by the first rule that applies; return the outcome event
  function automatic int model_trigger();
    int        latency;
    int        named;
    crossing_c crossing;
    expected_count[EvReceived]++;
    if (!cfg.enable) begin
      expected_count[EvOff]++;
      return EvOff;
    end
    latency = (cfg.latency == 0) ? 1 : int'(cfg.latency);
    named = latest_serial - latency;
    if (starts_since <= latency || ring_owner[by_serial[named].ring_slot] != named) begin
      expected_count[EvGone]++;
      return EvGone;
    end
    crossing = by_serial[named];
    if (held[crossing.ring_slot] || held_count() == 2) begin
      expected_count[EvBusy]++;
      return EvBusy;
    end
    held[crossing.ring_slot] = 1'b1;
    if (sending == null) make_sending(crossing);
    else waiting = crossing;
    return EvServed;
  endfunction

  function automatic void model_resync();
    starts_since = 0;
    if (waiting != null) begin
      held[waiting.ring_slot] = 1'b0;
      waiting = null;
      expected_count[EvDropped]++;
    end
  endfunction

  function automatic void model_sent(bit last);
    expected_count[EvSegment]++;
    if (last) begin
      expected_count[EvServed]++;
      crossings_served++;
      held[sending.ring_slot] = 1'b0;
      sending = null;
      if (waiting != null) begin
        make_sending(waiting);
        waiting = null;
      end
    end
  endfunction

  function automatic void model_reset();
    for (int ring_slot = 0; ring_slot < TriggerSlots; ring_slot++) begin
      ring_owner[ring_slot] = -1;
      held[ring_slot] = 1'b0;
    end
    write_slot = TriggerSlots - 1;
    starts_since = 0;
    latest_serial = -1;
    sending = null;
    waiting = null;
    segments_left.delete();
    for (int index = 0; index < 9; index++) begin
      expected_count[index] = 0;
      seen_count[index] = 0;
    end
  endfunction

  // Sender model: start, reads with gaps, words two cycles after each read, then sent
  typedef enum int {
    SenderIdle,
    SenderDelay,
    SenderRead,
    SenderWords,
    SenderTail
  } sender_state_e;

  sender_state_e     sender_state;
  expected_segment_t current;
  int                sender_wait;
  int                reads_left;
  int                words_seen;
  logic        [1:0] read_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[0], read};
      if (read_pipe[1]) check_word();
    end
  end

  task automatic check_word();
    int          index;
    int          key;
    logic [31:0] expected;
    bit          single;
    bit          double;
    if (words_seen >= current.count) begin
      fail("word returned without a read");
      return;
    end
    index = current.index * SegmentWords + words_seen;
    key = current.lane * SlotWords + index;
    expected = current.crossing.words[current.lane][index];
    single = current.crossing.single_at.exists(key);
    double = current.crossing.double_mask.exists(key);
    if (double) expected = expected ^ current.crossing.double_mask[key];
    if (word.word !== expected || word.single_error !== single || word.double_error !== double) begin
      fail($sformatf("crossing %0d lane %0d word %0d is 0x%08x s%0b d%0b, expected 0x%08x s%0b d%0b",
                     current.crossing.number, current.lane, index, word.word, word.single_error,
                     word.double_error, expected, single, double));
    end
    expected_count[EvSingle] += single;
    expected_count[EvDouble] += double;
    words_seen++;
  endtask

  task automatic check_descriptor();
    expected_segment_t expected;
    if (segments_left.size() == 0) begin
      fail($sformatf("segment of lane %0d offered with nothing to send",
                     8 * segment.layer + segment.bus));
      current = '{null, 0, 0, 0, 0, 1'b0, 1'b0};
      return;
    end
    expected = segments_left.pop_front();
    current = expected;
    if (segment.frame_type !== FrameTypeTrigger || segment.last !== expected.last
        || {segment.layer, segment.bus} !== 4'(expected.lane)
        || segment.number !== 16'(expected.crossing.number)
        || segment.segment !== 5'(expected.index) || segment.count !== 5'(expected.count)
        || segment.field !== 16'(expected.kept) || segment.truncated !== expected.truncated
        || segment.count_words !== expected.last) begin
      fail($sformatf({"segment type %0d last %0b lane %0d number %0d segment %0d count %0d kept %0d",
                      " truncated %0b count words %0b, expected last %0b lane %0d number %0d",
                      " segment %0d count %0d kept %0d truncated %0b"}, segment.frame_type,
                     segment.last, 8 * segment.layer + segment.bus, segment.number,
                     segment.segment, segment.count, segment.field, segment.truncated,
                     segment.count_words, expected.last, expected.lane,
                     expected.crossing.number, expected.index, expected.count, expected.kept,
                     expected.truncated));
    end
    segments_started++;
  endtask

  task automatic check_counts_words();
    for (int lane = 0; lane < Lanes; lane++) begin
      if (counts[lane] !== TriggerCountWidth'(current.crossing.kept(lane))) begin
        fail($sformatf("crossing %0d count word of lane %0d is %0d, expected %0d",
                       current.crossing.number, lane, counts[lane], current.crossing.kept(lane)));
      end
    end
  endtask

  // The sender acts after the stimulus in each cycle, so it can keep sent away from a
  // trigger or resync, whose order against the release is not specified
  always begin
    @(negedge clk);
    #1;
    start = 1'b0;
    read = 1'b0;
    sent = 1'b0;
    cycles_since_sent++;
    if (!rst_n) begin
      sender_state = SenderIdle;
      sender_wait = 2;
    end else begin
      case (sender_state)
        SenderIdle: begin
          if (sender_wait > 0) sender_wait--;
          else if (ready && !sender_pause) begin
            sender_wait = random_range(StreamReady, sender_delay_max);
            sender_state = SenderDelay;
          end
        end
        SenderDelay: begin
          if (!ready) begin
            fail("ready withdrawn before the start");
            sender_state = SenderIdle;
          end else if (sender_wait > 0) begin
            sender_wait--;
          end else if (!sender_pause) begin
            start = 1'b1;
            check_descriptor();
            reads_left = current.count;
            words_seen = 0;
            sender_state = SenderRead;
          end
        end
        SenderRead: begin
          if (reads_left == 0) begin
            sender_state = SenderWords;
          end else if (random_range(StreamReady, 99) >= sender_gap_percent) begin
            read = 1'b1;
            reads_left--;
            if (reads_left == 0) sender_state = SenderWords;
          end
        end
        SenderWords: begin
          if (words_seen == current.count) begin
            if (current.last && current.crossing != null) check_counts_words();
            sender_wait = random_range(StreamReady, sender_delay_max, 1);
            sender_state = SenderTail;
          end
        end
        SenderTail: begin
          if (sender_wait > 0) begin
            sender_wait--;
          end else if (!trigger_now && !resync_now) begin
            sent = 1'b1;
            cycles_since_sent = 0;
            if (current.crossing != null) model_sent(current.last);
            sender_wait = 2 + random_range(StreamReady, sender_delay_max);
            sender_state = SenderIdle;
          end
        end
        default: sender_state = SenderIdle;
      endcase
    end
  end

  // Plant errors in a stored word of a crossing: one flipped bit corrects, two are sent as read
  `define HSL_FLIP(LANE) \
      LANE: tb.u_dut.g_lane[LANE].u_lane.u_ram.mem[address][bit_index] = \
          ~tb.u_dut.g_lane[LANE].u_lane.u_ram.mem[address][bit_index];

  task automatic flip_bit(int lane, int address, int bit_index);
    case (lane)
      `HSL_FLIP(0)
      `HSL_FLIP(1)
      `HSL_FLIP(2)
      `HSL_FLIP(3)
      `HSL_FLIP(4)
      `HSL_FLIP(5)
      `HSL_FLIP(6)
      `HSL_FLIP(7)
      `HSL_FLIP(8)
      `HSL_FLIP(9)
      `HSL_FLIP(10)
      `HSL_FLIP(11)
      `HSL_FLIP(12)
      `HSL_FLIP(13)
      `HSL_FLIP(14)
      `HSL_FLIP(15)
      default: fail("no such lane");
    endcase
  endtask

  task automatic plant(crossing_c crossing, int lane, int index, int first_bit, int second_bit = -1);
    int address;
    int key;
    address = crossing.ring_slot * SlotWords + index;
    key = lane * SlotWords + index;
    flip_bit(lane, address, first_bit);
    if (second_bit < 0) begin
      crossing.single_at[key] = 1'b1;
    end else begin
      logic [31:0] mask = '0;
      flip_bit(lane, address, second_bit);
      if (first_bit < 32) mask[first_bit] = 1'b1;
      if (second_bit < 32) mask[second_bit] = 1'b1;
      crossing.double_mask[key] = mask;
    end
  endtask

  // Drive one cycle; a start, trigger and resync in it reach the model in that order
  task automatic drive_cycle(bit open, bit first, bit last, bit do_trigger, bit do_resync,
                             crossing_c crossing, int unsigned percent, ref bit hot[Lanes]);
    @(negedge clk);
    slot = '{open: open, first: first, last: last, index: 2'(tag_index)};
    trigger = do_trigger;
    resync = do_resync;
    trigger_now = do_trigger;
    resync_now = do_resync;
    for (int lane = 0; lane < Lanes; lane++) begin
      bit valid;
      // No word in the last window cycle, so the test holds whichever edge of slot_i the
      // unit aligns received_i to
      valid = open && !last && (hot[lane] || random_range(StreamMain, 99) < percent);
      if (!open) valid = random_range(StreamMain, 99) < percent;
      valid_now[lane/BusesPerLayer][lane%BusesPerLayer] = valid;
      word_now[lane/BusesPerLayer][lane%BusesPerLayer] = random_word(StreamData);
      if (open && valid && crossing != null) begin
        crossing.words[lane].push_back(word_now[lane/BusesPerLayer][lane%BusesPerLayer]);
      end
    end
    if (first) model_start(crossing);
    if (do_trigger) void'(model_trigger());
    if (do_resync) model_resync();
  endtask

  bit no_hot[Lanes];
  bit all_hot[Lanes];

  task automatic idle(int cycles, bit do_trigger = 1'b0, bit do_resync = 1'b0);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      drive_cycle(1'b0, 1'b0, 1'b0, do_trigger && cycle == 0, do_resync && cycle == 0, null, 0,
                  no_hot);
    end
  endtask

  // One crossing: a window of length cycles and a gap, with a trigger at trigger_cycle
  // counted from the start (-1 for none) and a resync at resync_cycle
  task automatic run_crossing(int length, int gap, int unsigned percent, ref bit hot[Lanes],
                              input int trigger_cycle = -1, input int resync_cycle = -1,
                              input bit inserted = 1'b0, output crossing_c crossing);
    crossing = new();
    crossing.number = crossing_number;
    tag_index = (tag_index + 1) % NumSlots;
    tags[tag_index] = '0;
    tags[tag_index].number = 16'(crossing_number);
    tags[tag_index].inserted = inserted;
    crossing_number = (crossing_number + 1 + random_range(StreamMain, 2)) % 65536;
    for (int cycle = 0; cycle < length + gap; cycle++) begin
      drive_cycle(cycle < length, cycle == 0, cycle == length - 1, cycle == trigger_cycle,
                  cycle == resync_cycle, crossing, percent, hot);
    end
  endtask

  crossing_c dummy;

  task automatic crossing_simple(int length, int gap, int unsigned percent,
                                 int trigger_cycle = -1);
    run_crossing(length, gap, percent, no_hot, trigger_cycle, -1, trigger_cycle == 0, dummy);
  endtask

  function automatic bit all_sent();
    return sending == null && waiting == null && sender_state == SenderIdle;
  endfunction

  task automatic drain(int limit);
    int waited = 0;
    while (!all_sent() && waited < limit) begin
      idle(1);
      waited++;
    end
    if (!all_sent()) fail($sformatf("segments still waiting after %0d cycles", limit));
    idle(12);
  endtask

  // Compare the events and the status with the model
  task automatic check_state(string label);
    // Let the events of the last segment sent reach the counts
    for (int waited = 0; waited < 200 && cycles_since_sent < 6; waited++) idle(1);
    for (int index = 0; index < 9; index++) begin
      if (seen_count[index] != expected_count[index]) begin
        fail($sformatf("%s: %0d %s events, expected %0d", label, seen_count[index],
                       event_name[index], expected_count[index]));
      end
    end
    if (status.held !== 2'(held_count()) || status.sending !== (sending != null)) begin
      fail($sformatf("%s: status held %0d sending %0b, expected %0d and %0b", label, status.held,
                     status.sending, held_count(), sending != null));
    end
    $display("%s: %0d triggers, %0d served, %0d off, %0d gone, %0d busy, %0d dropped, %0d segments",
             label, expected_count[EvReceived], expected_count[EvServed], expected_count[EvOff],
             expected_count[EvGone], expected_count[EvBusy], expected_count[EvDropped],
             expected_count[EvSegment]);
  endtask

  task automatic trigger_now_check(string label, int expected_event);
    int outcome;
    @(negedge clk);
    slot = '{open: 1'b0, first: 1'b0, last: 1'b0, index: 2'(tag_index)};
    valid_now = '0;
    trigger = 1'b1;
    trigger_now = 1'b1;
    resync = 1'b0;
    resync_now = 1'b0;
    outcome = model_trigger();
    if (outcome != expected_event) begin
      fail($sformatf("%s: bench model resolves to %s", label, event_name[outcome]));
    end
    idle(8);
    check_state(label);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    slot = '0;
    valid_now = '0;
    trigger = 1'b0;
    resync = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Random traffic over many crossings
  task automatic random_traffic(int crossings, string label);
    for (int index = 0; index < crossings; index++) begin
      int        length;
      int        gap;
      int        trigger_cycle;
      int        resync_cycle;
      int unsigned percent;
      bit        hot[Lanes];
      crossing_c crossing;
      length = random_range(StreamTiming, 120, 1);
      gap = random_range(StreamTiming, 300, 2);
      percent = random_range(StreamTiming, 40);
      foreach (hot[lane]) hot[lane] = random_range(StreamTiming, 99) < 3;
      trigger_cycle = (random_range(StreamTiming, 99) < 60) ? random_range(StreamTiming,
                                                                           length + gap - 1) : -1;
      resync_cycle = (random_range(StreamTiming, 99) < 4) ? random_range(StreamTiming,
                                                                         length + gap - 1, 1) : -1;
      if (resync_cycle == trigger_cycle) resync_cycle = -1;
      // Change the settings only with no trigger within four cycles, because the unit may take
      // them up to the decode cycle of a trigger, two cycles before trigger_i
      begin
        trigger_cfg_t next_cfg;
        next_cfg.latency = (random_range(StreamTiming, 99) < 10)
            ? 2'(random_range(StreamTiming, 3)) : cfg.latency;
        next_cfg.enable = random_range(StreamTiming, 99) < 95;
        if (next_cfg != cfg) begin
          idle(4);
          cfg = next_cfg;
          idle(4);
        end
      end
      sender_gap_percent = random_range(StreamReady, 50);
      sender_delay_max = random_range(StreamReady, 8);
      run_crossing(length, gap, percent, hot, trigger_cycle, resync_cycle, trigger_cycle == 0,
                   crossing);
    end
    cfg.enable = 1'b1;
    sender_delay_max = 2;
    drain(200000);
    check_state(label);
  endtask

  crossing_c kept_crossing[$];

  initial begin
    crossing_c crossing;
    foreach (all_hot[lane]) begin
      all_hot[lane] = 1'b1;
      no_hot[lane] = 1'b0;
    end
    slot = '0;
    tags = '0;
    valid_now = '0;
    word_now = '0;
    trigger = 1'b0;
    resync = 1'b0;
    cfg = '{enable: 1'b0, latency: 2'd1};
    sender_pause = 1'b0;
    sender_gap_percent = 0;
    sender_delay_max = 3;
    segments_started = 0;
    crossings_served = 0;
    crossing_number = random_range(StreamMain, 1000);
    tag_index = NumSlots - 1;
    next_serial = 0;
    model_reset();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(5);

    // Refused while disabled, and gone with no crossing yet
    $display("refusals");
    trigger_now_check("disabled", EvOff);
    cfg.enable = 1'b1;
    idle(4);
    trigger_now_check("no crossing", EvGone);
    crossing_simple(40, 20, 30);
    trigger_now_check("one crossing", EvGone);

    // Every latency, the trigger in a gap
    for (int latency = 0; latency < 4; latency++) begin
      $display("latency %0d", latency);
      cfg.latency = 2'(latency);
      for (int index = 0; index < 4; index++) crossing_simple(30 + 20 * index, 30, 40);
      trigger_now_check($sformatf("latency %0d", latency), EvServed);
      drain(20000);
      check_state($sformatf("latency %0d sent", latency));
    end

    // Every latency, the trigger in the cycle of an inserted start
    for (int latency = 1; latency < 4; latency++) begin
      $display("latency %0d with a start", latency);
      cfg.latency = 2'(latency);
      for (int index = 0; index < 3; index++) crossing_simple(50, 30, 40);
      crossing_simple(50, 30, 40, 0);
      drain(20000);
      check_state($sformatf("latency %0d start cycle", latency));
    end

    // Triggers in consecutive crossings: two held, a third refused, the same crossing twice
    $display("consecutive triggers");
    cfg.latency = 2'd1;
    sender_pause = 1'b1;
    crossing_simple(60, 30, 50);
    crossing_simple(60, 30, 50, 40);
    crossing_simple(60, 30, 50, 40);
    idle(10);
    check_state("two held");
    trigger_now_check("held again", EvBusy);
    crossing_simple(60, 30, 50);
    trigger_now_check("third", EvBusy);
    cfg.latency = 2'd2;
    crossing_simple(60, 30, 50);
    crossing_simple(60, 30, 50, 0);
    idle(8);
    check_state("slot taken by the start");
    sender_pause = 1'b0;
    drain(40000);
    check_state("consecutive sent");

    // Resync with one crossing being sent and one waiting
    $display("resync");
    cfg.latency = 2'd1;
    for (int index = 0; index < 2; index++) crossing_simple(100, 30, 60);
    trigger_now_check("resync first", EvServed);
    crossing_simple(100, 30, 60);
    trigger_now_check("resync second", EvServed);
    wait (segments_started > 0);
    sender_pause = 1'b1;
    idle(3);
    idle(1, 1'b0, 1'b1);
    idle(8);
    check_state("after resync");
    trigger_now_check("after resync", EvGone);
    crossing_simple(30, 30, 40);
    trigger_now_check("one start after resync", EvGone);
    crossing_simple(30, 30, 40);
    trigger_now_check("two starts after resync", EvServed);
    sender_pause = 1'b0;
    drain(40000);
    check_state("resync sent");

    // Crossings with no word and with more than 512 words on a bus
    $display("empty and truncated crossings");
    cfg.latency = 2'd1;
    crossing_simple(50, 30, 0);
    crossing_simple(20, 30, 0);
    trigger_now_check("empty", EvServed);
    drain(5000);
    begin
      bit hot[Lanes];
      foreach (hot[lane]) hot[lane] = (lane == 3) || (lane == 12);
      run_crossing(600, 40, 5, hot, -1, -1, 1'b0, crossing);
      crossing_simple(10, 30, 0);
      trigger_now_check("truncated", EvServed);
    end
    drain(20000);
    check_state("empty and truncated sent");

    // Single and double errors planted before the trigger
    $display("ring errors");
    sender_gap_percent = 30;
    run_crossing(80, 30, 60, no_hot, -1, -1, 1'b0, crossing);
    crossing_simple(10, 30, 0);
    for (int lane = 0; lane < Lanes; lane++) begin
      int size;
      size = crossing.words[lane].size();
      if (size > 4) begin
        plant(crossing, lane, 0, (lane * 5) % 39);
        plant(crossing, lane, 2, lane, 20 + lane);
        plant(crossing, lane, size - 1, 32 + (lane % 7));
        plant(crossing, lane, size - 2, 33, 38);
      end
    end
    trigger_now_check("errors", EvServed);
    drain(20000);
    check_state("errors sent");

    // Reset in mid-readout, then a start in the first cycle after it
    $display("reset");
    sender_gap_percent = 20;
    for (int index = 0; index < 2; index++) crossing_simple(200, 20, 70);
    trigger_now_check("before reset", EvServed);
    wait (segments_started > 0);
    repeat (random_range(StreamMain, 60, 5)) @(negedge clk);
    apply_reset();
    tag_index = NumSlots - 1;
    crossing_simple(40, 20, 50);
    crossing_simple(40, 20, 50);
    trigger_now_check("after reset", EvServed);
    drain(20000);
    check_state("after reset sent");

    // Random traffic
    $display("random traffic");
    cfg.enable = 1'b1;
    random_traffic(150, "random");

    idle(20);
    finish_test(errors);
  end

  // Keep the run bounded
  initial begin
    #50ms;
    time_out();
  end

  logic unused_seu;
  assign unused_seu = seu;

endmodule
