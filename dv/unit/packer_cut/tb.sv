// Stub packer deadline test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned MaxCrossings = 64;
  localparam int unsigned TimerCrossings = 8;
  localparam int unsigned PairCrossings = 16;
  localparam int unsigned LateCrossings = 16;
  localparam int unsigned DrainCrossings = 5;
  localparam int unsigned MaxStubs = 200;
  localparam int unsigned TripleSpan = 640;
  // Stubs that the packer takes in one cycle before a crossing's correlation deadline
  localparam int unsigned NormalTake = 2;
  // Cycles from the cut to the earliest sample of the end record: one to skip, one to offer it
  localparam int unsigned CutToEnd = 2;
  // Cycles that take both a stub and an end record, after which a cut frame must have left
  localparam int unsigned LeaveCycles = 8;
  localparam int unsigned Never = 32'h7fff_ffff;

  typedef enum int {
    FeedOneLane,
    FeedLanes,
    FeedLate
  } feed_e;

  logic                                          rst_n;

  cfg_back_t   [              NumSlots-1:0]      cfg_back;
  front_slot_t                                   slot;
  logic        [            NumRegions-1:0][1:0] stub_valid;
  stub_t       [            NumRegions-1:0][1:0] stub;
  logic        [            NumRegions-1:0]      stub_ready;
  logic                                          end_valid;
  back_stats_t                                   end_in;
  logic                                          end_ready;
  logic                                          out_valid;
  stub_t                                         out_stub;
  logic                                          out_ready;
  logic                                          out_end_valid;
  back_stats_t                                   out_end;
  logic                                          out_end_ready;
  logic        [                       1:0]      buffer_single;
  logic        [                       1:0]      buffer_double;
  logic                                          seu;

  // Reference: stubs offered, the edge at which each was taken, and the deadlines of each crossing
  stub_t                                         offered           [MaxCrossings] [$];
  int unsigned                                   taken_edge        [MaxCrossings] [MaxStubs];
  bit                                            taken_late        [MaxCrossings] [MaxStubs];
  bit                                            stub_emitted      [MaxCrossings] [MaxStubs];
  int                                            stub_lane         [MaxCrossings] [MaxStubs];
  int                                            lane_emitted      [MaxCrossings] [NumRegions];
  int unsigned                                   emit_edge         [MaxCrossings];
  int                                            emitted           [MaxCrossings];
  int                                            flushed           [MaxCrossings];
  back_stats_t                                   sent_end          [MaxCrossings];
  bit                                            end_pushed        [MaxCrossings];
  bit                                            expect_whole      [MaxCrossings];
  feed_e                                         feed_mode         [MaxCrossings];
  int unsigned                                   start_edge        [MaxCrossings];
  int unsigned                                   late_edge         [MaxCrossings];
  int unsigned                                   cut_edge          [MaxCrossings];
  int unsigned                                   force_delay       [MaxCrossings];
  int unsigned                                   taking_cycles     [MaxCrossings];
  bit                                            late_reported     [MaxCrossings];

  // Lane driver
  int                                            lane_queue        [NumRegions]   [$];
  int                                            offer_index       [NumRegions]   [2];
  logic        [                       1:0]      offer_mask        [NumRegions];
  bit                                            lane_taken        [NumRegions];
  int                                            feeding;

  int unsigned                                   head_edge;
  int unsigned                                   cycle;
  int                                            crossing_out;
  int                                            started;
  int                                            starting;
  int                                            cut_crossings;
  int                                            late_crossings;
  int                                            whole_crossings;
  int                                            paired_starts;
  int                                            wide_flushes;
  int                                            ready_percent;
  bit                                            draining;
  bit                                            force_ready;

  hsl_packer u_dut (
      .clk_i          (clk),
      .rst_tmr_ni     ({3{rst_n}}),
      .rst_ni         (rst_n),
      .cfg_back_i     (cfg_back),
      .slot_i         (slot),
      .stub_valid_i   (stub_valid),
      .stub_i         (stub),
      .stub_ready_o   (stub_ready),
      .end_valid_i    (end_valid),
      .end_i          (end_in),
      .end_ready_o    (end_ready),
      .out_valid_o    (out_valid),
      .out_stub_o     (out_stub),
      .out_ready_i    (out_ready),
      .out_end_valid_o(out_end_valid),
      .out_end_o      (out_end),
      .out_end_ready_i(out_end_ready),
      .buffer_single_o(buffer_single),
      .buffer_double_o(buffer_double),
      .seu_o          (seu)
  );

  // Stubs carry the crossing and their number, so each is unique
  function automatic stub_t make_stub(input int unsigned crossing, input int unsigned index);
    stub_t value;
    value = stub_t'(random_word(StreamData));
    value.col_half = ColHalfWidth'(index);
    value.row_half = RowHalfWidth'(crossing);
    return value;
  endfunction

  // Start a crossing a given number of cycles after the one before, but never as the third start
  // within TripleSpan cycles, and note the deadlines of the crossing two back
  task automatic start_crossing(input int crossing, input int unsigned gap, input feed_e mode);
    int unsigned earliest;
    earliest = 0;
    if (crossing >= 1) earliest = start_edge[crossing-1] + gap;
    if (crossing >= 2 && start_edge[crossing-2] + TripleSpan > earliest) begin
      earliest = start_edge[crossing-2] + TripleSpan;
    end
    @(negedge clk);
    while (cycle + 1 < earliest) @(negedge clk);
    slot.open = 1'b1;
    slot.first = 1'b1;
    slot.index = SlotWidth'(crossing % NumSlots);
    starting = crossing;
    start_edge[crossing] = cycle + 1;
    feed_mode[crossing] = mode;
    if (crossing >= 1 && start_edge[crossing] == start_edge[crossing-1] + 1) paired_starts++;
    if (crossing >= 2) begin
      late_edge[crossing-2] = start_edge[crossing] + CorrelationCutCycles;
      cut_edge[crossing-2]  = start_edge[crossing] + FrameCutCycles;
    end
    started = crossing + 1;
    @(posedge clk);
    #1 slot.first = 1'b0;
  endtask

  // Spread stubs over the lanes, in order within each lane
  task automatic queue_stubs(input int crossing, input int first, input int last, input bit one_lane);
    int lane;
    for (int index = first; index < last; index++) begin
      lane = one_lane ? crossing % NumRegions : int'(random_range(StreamMain, NumRegions - 1));
      stub_lane[crossing][index] = lane;
      lane_queue[lane].push_back(index);
    end
  endtask

  // Offer the queued stubs until every one is taken. A lane offers one stub or a pair, in either
  // position, and holds it until it is taken.
  task automatic drive_lanes(input int crossing, input int unsigned offer_percent, input bit pairs);
    bit busy;
    feeding = crossing;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int lane = 0; lane < NumRegions; lane++) begin
        if (lane_taken[lane]) begin
          offer_mask[lane] = '0;
          lane_taken[lane] = 1'b0;
        end
        if (offer_mask[lane] == '0 && lane_queue[lane].size() != 0
            && random_range(StreamMain, 99) < offer_percent) begin
          stub[lane] = {stub_t'(random_word(StreamData)), stub_t'(random_word(StreamData))};
          case ((pairs && lane_queue[lane].size() >= 2) ? random_range(StreamMain, 2) : random_range(StreamMain, 1))
            0: offer_mask[lane] = 2'b01;
            1: offer_mask[lane] = 2'b10;
            default: offer_mask[lane] = 2'b11;
          endcase
          for (int position = 0; position < 2; position++) begin
            if (offer_mask[lane][position]) begin
              offer_index[lane][position] = lane_queue[lane].pop_front();
              stub[lane][position] = offered[crossing][offer_index[lane][position]];
            end
          end
        end
        stub_valid[lane] = offer_mask[lane];
        if (offer_mask[lane] != '0 || lane_queue[lane].size() != 0) busy = 1'b1;
      end
    end while (busy);
    feeding = -1;
  endtask

  // Offer the stubs of one crossing, then its end record
  task automatic feed_crossing(input int crossing);
    int unsigned count;
    int unsigned head;
    int unsigned target;
    back_stats_t record;
    count = random_range(StreamMain, MaxStubs, 20);
    for (int index = 0; index < count; index++) offered[crossing].push_back(make_stub(crossing, index));
    case (feed_mode[crossing])
      FeedOneLane: begin
        queue_stubs(crossing, 0, count, 1'b1);
        drive_lanes(crossing, 70, 1'b0);
      end
      FeedLanes: begin
        queue_stubs(crossing, 0, count, 1'b0);
        drive_lanes(crossing, 50, 1'b1);
      end
      default: begin
        // Hold back the tail until about the correlation deadline, then offer it on every lane
        head = random_range(StreamMain, count / 2);
        queue_stubs(crossing, 0, head, 1'b0);
        drive_lanes(crossing, 60, 1'b1);
        wait (started > crossing + 2);
        target = late_edge[crossing] + random_range(StreamMain, 10) - 6;
        while (cycle + 1 < target) @(posedge clk);
        queue_stubs(crossing, head, count, 1'b0);
        drive_lanes(crossing, 100, 1'b1);
      end
    endcase
    record = back_stats_t'(random_bits(StreamMain, $bits(back_stats_t)));
    record.slot = SlotWidth'(crossing % NumSlots);
    sent_end[crossing] = record;
    end_in = record;
    end_valid = 1'b1;
    #1;
    while (!end_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 end_valid = 1'b0;
    end_pushed[crossing] = 1'b1;
  endtask

  // Record the stubs taken. From the edge after its correlation deadline every stub offered for
  // the crossing is taken at once.
  always @(posedge clk) begin
    int unsigned edge_now;
    int taken_count;
    edge_now = cycle + 1;
    if (rst_n && feeding >= 0) begin
      taken_count = 0;
      for (int lane = 0; lane < NumRegions; lane++) begin
        if (stub_valid[lane] != '0 && stub_ready[lane]) begin
          for (int position = 0; position < 2; position++) begin
            if (stub_valid[lane][position]) begin
              int index;
              index = offer_index[lane][position];
              taken_edge[feeding][index] = edge_now;
              taken_late[feeding][index] = edge_now > late_edge[feeding];
              if (edge_now > late_edge[feeding]) flushed[feeding]++;
              taken_count++;
            end
          end
          lane_taken[lane] = 1'b1;
        end else if (stub_valid[lane] != '0 && edge_now > late_edge[feeding]) begin
          fail($sformatf("crossing %0d: lane %0d not taken at edge %0d, after the deadline at %0d",
                         feeding, lane, edge_now, late_edge[feeding]));
        end
      end
      if (edge_now <= late_edge[feeding] && taken_count > NormalTake) begin
        fail($sformatf("crossing %0d: %0d stubs taken at edge %0d, before the deadline at %0d",
                       feeding, taken_count, edge_now, late_edge[feeding]));
      end
      if (taken_count > NormalTake) wide_flushes++;
    end
  end

  // Check the output stream crossing by crossing
  always @(posedge clk) begin
    int unsigned edge_now;
    edge_now = cycle + 1;
    if (rst_n) begin
      // A frame must have left before the start that takes its slot again
      if (slot.first && starting >= int'(NumSlots) && crossing_out <= starting - int'(NumSlots)) begin
        fail($sformatf("crossing %0d: frame not out at edge %0d, where crossing %0d takes its slot",
                       crossing_out, edge_now, starting));
      end

      if (out_valid && out_ready) begin
        int index;
        index = int'(out_stub.col_half);
        if (out_stub.row_half != RowHalfWidth'(crossing_out) || index >= offered[crossing_out].size()) begin
          fail($sformatf("crossing %0d: stub %h was not offered for it", crossing_out, out_stub));
        end else if (out_stub !== offered[crossing_out][index]) begin
          fail($sformatf("crossing %0d: stub %0d is %h, expected %h", crossing_out, index, out_stub,
                         offered[crossing_out][index]));
        end else if (stub_emitted[crossing_out][index]) begin
          fail($sformatf("crossing %0d: stub %0d sent twice", crossing_out, index));
        end else if (taken_edge[crossing_out][index] == Never) begin
          fail($sformatf("crossing %0d: stub %0d sent but never taken", crossing_out, index));
        end else if (taken_late[crossing_out][index]) begin
          fail($sformatf("crossing %0d: stub %0d taken at edge %0d after the deadline at %0d was sent",
                         crossing_out, index, taken_edge[crossing_out][index], late_edge[crossing_out]));
        end else if (taken_edge[crossing_out][index] < emit_edge[crossing_out]
                     || index < lane_emitted[crossing_out][stub_lane[crossing_out][index]]) begin
          fail($sformatf("crossing %0d: stub %0d sent out of order", crossing_out, index));
        end else begin
          stub_emitted[crossing_out][index] = 1'b1;
          emit_edge[crossing_out] = taken_edge[crossing_out][index];
          lane_emitted[crossing_out][stub_lane[crossing_out][index]] = index + 1;
        end
        emitted[crossing_out]++;
      end

      // Only the frame deadline lets stubs taken before the correlation deadline go unsent
      if (out_end_valid) begin
        int lost;
        lost = offered[crossing_out].size() - emitted[crossing_out] - flushed[crossing_out];
        if (lost != 0 && (cut_edge[crossing_out] == Never
                          || edge_now < cut_edge[crossing_out] + CutToEnd)) begin
          fail($sformatf("crossing %0d: end record at edge %0d drops %0d stubs, cut edge %0d",
                         crossing_out, edge_now, lost, cut_edge[crossing_out]));
        end
      end

      if (out_end_valid && out_end_ready) begin
        back_stats_t expected;
        int truncated;
        truncated = offered[crossing_out].size() - emitted[crossing_out];
        expected = sent_end[crossing_out];
        expected.stubs_passed = CountWidth'(offered[crossing_out].size());
        expected.stubs_truncated = CountWidth'(truncated);
        expected.stub_buffer_double = 1'b0;
        if (out_end.stubs_passed != expected.stubs_passed) begin
          fail($sformatf("crossing %0d: %0d stubs passed, %0d offered", crossing_out,
                         out_end.stubs_passed, offered[crossing_out].size()));
        end
        if (int'(out_end.stubs_truncated) + emitted[crossing_out] != int'(out_end.stubs_passed)) begin
          fail($sformatf("crossing %0d: emitted %0d plus truncated %0d is not passed %0d",
                         crossing_out, emitted[crossing_out], out_end.stubs_truncated,
                         out_end.stubs_passed));
        end
        if (out_end.stub_buffer_double) begin
          fail($sformatf("crossing %0d: stub_buffer_double set without an error", crossing_out));
        end
        if (out_end !== expected) begin
          fail($sformatf("crossing %0d: end record %h, expected %h", crossing_out, out_end,
                         expected));
        end
        if (expect_whole[crossing_out] && truncated != 0) begin
          fail($sformatf("crossing %0d: %0d stubs lost in a crossing that is never cut",
                         crossing_out, truncated));
        end
        if (flushed[crossing_out] != 0) late_crossings++;
        if (truncated > flushed[crossing_out]) cut_crossings++;
        if (truncated == 0) whole_crossings++;
        $display("tb: crossing %0d passed %0d, emitted %0d, truncated %0d (%0d after the deadline), start %0d, deadline %0d, cut %0d, end %0d",
                 crossing_out, offered[crossing_out].size(), emitted[crossing_out], truncated,
                 flushed[crossing_out], start_edge[crossing_out], late_edge[crossing_out],
                 cut_edge[crossing_out], edge_now);
        crossing_out++;
        head_edge = edge_now;
      end else if (crossing_out < started && end_pushed[crossing_out]
                   && cut_edge[crossing_out] != Never && edge_now > cut_edge[crossing_out]
                   && edge_now > head_edge) begin
        // Once cut and at the head, the frame leaves as soon as the output takes it
        if (out_ready && out_end_ready) taking_cycles[crossing_out]++;
        if (taking_cycles[crossing_out] > LeaveCycles && !late_reported[crossing_out]) begin
          late_reported[crossing_out] = 1'b1;
          fail($sformatf("crossing %0d: end record not out %0d cycles after its cut at %0d",
                         crossing_out, LeaveCycles, cut_edge[crossing_out]));
        end
      end

      if (buffer_single != '0 || buffer_double != '0) begin
        fail("stub buffer error counted without an error");
      end
    end
    cycle <= cycle + 1;
  end

  // Hold the output for long stretches, and take a cut frame after a short delay
  always_comb begin
    force_ready = 1'b0;
    if (crossing_out < started && cut_edge[crossing_out] != Never
        && cycle >= cut_edge[crossing_out] + force_delay[crossing_out]) begin
      force_ready = 1'b1;
    end
  end

  always @(posedge clk) begin
    out_ready <= force_ready || draining || (random_range(StreamReady, 99) < ready_percent);
    out_end_ready <= force_ready || draining || (random_range(StreamReady, 99) < 70);
  end

  initial begin
    int unsigned stretch;
    forever begin
      case (random_range(StreamExtra, 3))
        0, 1: ready_percent = 0;
        2: ready_percent = 5;
        default: ready_percent = 40;
      endcase
      stretch = random_range(StreamExtra, 800, 100);
      repeat (stretch) @(posedge clk);
    end
  end

  // Feed each crossing once it has started
  initial begin
    wait (rst_n === 1'b1);
    for (int crossing = 0; crossing < MaxCrossings; crossing++) begin
      wait (started > crossing);
      repeat (random_range(StreamMain, 20, 4)) @(posedge clk);
      feed_crossing(crossing);
    end
  end

  initial begin
    int crossing;
    // Drop reset after time zero so that the asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cfg_back = '0;
    for (int index = 0; index < NumSlots; index++) cfg_back[index].stub_limit = 11'd1024;
    slot = '0;
    stub_valid = '0;
    stub = '0;
    end_valid = 1'b0;
    end_in = '0;
    errors = 0;
    cycle = 0;
    crossing_out = 0;
    started = 0;
    starting = 0;
    feeding = -1;
    head_edge = 0;
    cut_crossings = 0;
    late_crossings = 0;
    whole_crossings = 0;
    paired_starts = 0;
    wide_flushes = 0;
    ready_percent = 0;
    draining = 1'b0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      offer_mask[lane] = '0;
      lane_taken[lane] = 1'b0;
    end
    for (int index = 0; index < MaxCrossings; index++) begin
      emitted[index] = 0;
      flushed[index] = 0;
      emit_edge[index] = 0;
      end_pushed[index] = 1'b0;
      expect_whole[index] = 1'b0;
      feed_mode[index] = FeedOneLane;
      start_edge[index] = Never;
      late_edge[index] = Never;
      cut_edge[index] = Never;
      force_delay[index] = random_range(StreamTiming, 30);
      taking_cycles[index] = 0;
      late_reported[index] = 1'b0;
      for (int lane = 0; lane < NumRegions; lane++) lane_emitted[index][lane] = 0;
      for (int number = 0; number < MaxStubs; number++) begin
        taken_edge[index][number] = Never;
        taken_late[index][number] = 1'b0;
        stub_emitted[index][number] = 1'b0;
        stub_lane[index][number] = 0;
      end
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    crossing = 0;

    // Starts about 700 cycles apart, with the output held, so frames are cut
    $display("tb: frames cut at the frame deadline");
    repeat (TimerCrossings) begin
      start_crossing(crossing, random_range(StreamTiming, 720, 680),
                     feed_e'(random_range(StreamTiming, 1)));
      crossing++;
    end

    // Pairs of starts, half of them one cycle apart
    $display("tb: paired starts");
    repeat (PairCrossings / 2) begin
      start_crossing(crossing, TripleSpan + random_range(StreamTiming, 40),
                     feed_e'(random_range(StreamTiming, 1)));
      crossing++;
      start_crossing(crossing, random_range(StreamTiming, 1) == 0 ? 1 : random_range(StreamTiming, 120, 2),
                     feed_e'(random_range(StreamTiming, 1)));
      crossing++;
    end

    // Tails offered around the correlation deadline
    $display("tb: stubs after the correlation deadline");
    repeat (LateCrossings / 2) begin
      start_crossing(crossing, TripleSpan + random_range(StreamTiming, 40), FeedLate);
      crossing++;
      start_crossing(crossing, random_range(StreamTiming, 1) == 0 ? 1 : random_range(StreamTiming, 300, 2),
                     FeedLate);
      crossing++;
    end

    // Two more starts give the last tails their deadlines, then the output catches up
    draining = 1'b1;
    repeat (2) begin
      start_crossing(crossing, TripleSpan / 2, FeedLanes);
      crossing++;
    end
    while (crossing_out < crossing) @(posedge clk);

    // A fast output takes every crossing whole long before its deadlines
    $display("tb: crossings drained before their deadlines");
    repeat (DrainCrossings) begin
      expect_whole[crossing] = 1'b1;
      start_crossing(crossing, random_range(StreamTiming, 40) == 0 ? 1 : TripleSpan / 2,
                     feed_e'(random_range(StreamTiming, 1)));
      crossing++;
    end

    while (crossing_out < crossing) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("tb: %0d crossings, %0d paired starts, %0d cut, %0d with stubs after the deadline, %0d whole, %0d cycles took more than %0d stubs",
             crossing, paired_starts, cut_crossings, late_crossings, whole_crossings, wide_flushes,
             NormalTake);
    if (paired_starts == 0 || cut_crossings == 0 || late_crossings == 0 || whole_crossings == 0
        || wide_flushes == 0) begin
      fail("a kind of crossing was not seen");
    end
    if (out_valid || out_end_valid) fail("output still busy after the last crossing");
    if (seu) fail("voter mismatch without upsets");
    finish_test(errors);
  end

  initial begin
    repeat (200000) @(posedge clk);
    time_out();
  end

endmodule
