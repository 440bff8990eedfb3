// Stub packer frame cut test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned MaxCrossings = 64;
  localparam int unsigned TimerCrossings = 10;
  localparam int unsigned ThreeBackCrossings = 14;
  localparam int unsigned DrainCrossings = 5;
  localparam int unsigned MaxStubs = 200;
  localparam int unsigned MinSpacing = 64;
  localparam int unsigned TripleSpan = 640;
  // Cycles from the cut to the earliest sample of the end record: one to skip, one to offer it
  localparam int unsigned CutToEnd = 2;
  // Cycles that take both a stub and an end record, after which a cut frame must have left
  localparam int unsigned LeaveCycles = 8;
  localparam int unsigned Never = 32'h7fff_ffff;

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

  // Reference: stubs in the order offered, and the start and cut edges of each crossing
  stub_t                                         offered           [MaxCrossings] [$];
  int                                            emitted           [MaxCrossings];
  back_stats_t                                   sent_end          [MaxCrossings];
  bit                                            end_pushed        [MaxCrossings];
  bit                                            expect_whole      [MaxCrossings];
  int unsigned                                   start_edge        [MaxCrossings];
  int unsigned                                   cut_edge          [MaxCrossings];
  int unsigned                                   force_delay       [MaxCrossings];
  int unsigned                                   taking_cycles     [MaxCrossings];
  bit                                            late_reported     [MaxCrossings];
  int unsigned                                   head_edge;
  int unsigned                                   cycle;
  int                                            crossing_out;
  int                                            started;
  int                                            cut_crossings;
  int                                            timer_cuts;
  int                                            three_back_cuts;
  int                                            whole_crossings;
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

  // Stubs carry the crossing and a running number, so each is unique
  function automatic stub_t make_stub(input int unsigned crossing, input int unsigned index);
    stub_t value;
    value = stub_t'(random_word(StreamData));
    value.col_half = ColHalfWidth'(index);
    value.row_half = RowHalfWidth'(crossing);
    return value;
  endfunction

  // Earliest edge at which a crossing may be cut, from the starts seen so far
  function automatic int unsigned earlier(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Start a crossing through the slot view and note the edges at which older ones are cut
  task automatic start_crossing(input int crossing);
    @(negedge clk);
    slot.open  <= 1'b1;
    slot.first <= 1'b1;
    slot.index <= SlotWidth'(crossing % NumSlots);
    start_edge[crossing] = cycle + 1;
    if (crossing >= 2) begin
      cut_edge[crossing-2] = earlier(cut_edge[crossing-2], start_edge[crossing] + FrameCutCycles);
    end
    if (crossing >= 3) begin
      cut_edge[crossing-3] = earlier(cut_edge[crossing-3], start_edge[crossing]);
    end
    started = crossing + 1;
    @(negedge clk);
    slot.first <= 1'b0;
  endtask

  // Offer the stubs of one crossing on one lane, one at a time, then its end record
  task automatic feed_crossing(input int crossing);
    int unsigned lane;
    int unsigned count;
    back_stats_t record;
    lane  = crossing % NumRegions;
    count = random_range(StreamMain, MaxStubs, 20);
    for (int index = 0; index < count; index++) begin
      stub_t value;
      if (random_range(StreamMain, 3) == 0) begin
        stub_valid[lane] <= '0;
        repeat (random_range(StreamMain, 4, 1)) @(posedge clk);
      end
      value = make_stub(crossing, index);
      offered[crossing].push_back(value);
      stub_valid[lane] <= 2'b01;
      stub[lane][0] <= value;
      @(negedge clk);
      while (!stub_ready[lane]) @(negedge clk);
      @(posedge clk);
    end
    stub_valid[lane] <= '0;
    record = back_stats_t'(random_bits(StreamMain, $bits(back_stats_t)));
    record.slot = SlotWidth'(crossing % NumSlots);
    sent_end[crossing] = record;
    end_in <= record;
    end_valid <= 1'b1;
    @(negedge clk);
    while (!end_ready) @(negedge clk);
    @(posedge clk);
    end_valid <= 1'b0;
    end_pushed[crossing] = 1'b1;
  endtask

  // Check the output stream crossing by crossing
  always @(posedge clk) begin
    int unsigned edge_now;
    edge_now = cycle + 1;
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (emitted[crossing_out] >= offered[crossing_out].size()) begin
          fail($sformatf("crossing %0d: stub %h past the %0d offered", crossing_out, out_stub,
                         offered[crossing_out].size()));
        end else if (out_stub !== offered[crossing_out][emitted[crossing_out]]) begin
          fail($sformatf("crossing %0d: stub %0d is %h, expected %h", crossing_out,
                         emitted[crossing_out], out_stub,
                         offered[crossing_out][emitted[crossing_out]]));
        end
        emitted[crossing_out]++;
      end

      // A frame that lost stubs must not be closed before its cut
      if (out_end_valid) begin
        int lost;
        lost = offered[crossing_out].size() - emitted[crossing_out];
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
        if (truncated != 0) begin
          cut_crossings++;
          if (crossing_out + 3 < started && cut_edge[crossing_out] == start_edge[crossing_out+3]) begin
            three_back_cuts++;
          end else begin
            timer_cuts++;
          end
        end else begin
          whole_crossings++;
        end
        $display("tb: crossing %0d passed %0d, emitted %0d, truncated %0d, start %0d, cut %0d, end %0d",
                 crossing_out, offered[crossing_out].size(), emitted[crossing_out], truncated,
                 start_edge[crossing_out], cut_edge[crossing_out], edge_now);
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
    int unsigned gap;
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
    head_edge = 0;
    cut_crossings = 0;
    timer_cuts = 0;
    three_back_cuts = 0;
    whole_crossings = 0;
    ready_percent = 0;
    draining = 1'b0;
    for (int index = 0; index < MaxCrossings; index++) begin
      emitted[index] = 0;
      end_pushed[index] = 1'b0;
      expect_whole[index] = 1'b0;
      start_edge[index] = Never;
      cut_edge[index] = Never;
      force_delay[index] = random_range(StreamTiming, 30);
      taking_cycles[index] = 0;
      late_reported[index] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    crossing = 0;

    // Starts 700 cycles apart, so the timer cuts first
    $display("tb: cuts by the timer");
    repeat (TimerCrossings) begin
      start_crossing(crossing);
      crossing++;
      repeat (random_range(StreamTiming, 720, 680) - 1) @(posedge clk);
    end

    // Short and long gaps in turn, so either start may cut first
    $display("tb: cuts at the start three back");
    repeat (ThreeBackCrossings / 2) begin
      gap = random_range(StreamTiming, 120, MinSpacing);
      start_crossing(crossing);
      crossing++;
      repeat (gap - 1) @(posedge clk);
      start_crossing(crossing);
      crossing++;
      repeat (TripleSpan - gap + random_range(StreamTiming, 40) - 1) @(posedge clk);
    end

    // A fast output takes every crossing whole before its cut
    $display("tb: crossings drained before their cut");
    wait (crossing_out >= crossing - 2);
    draining = 1'b1;
    repeat (DrainCrossings) begin
      expect_whole[crossing] = 1'b1;
      start_crossing(crossing);
      crossing++;
      repeat (TripleSpan - 1) @(posedge clk);
    end

    while (crossing_out < crossing) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("tb: %0d crossings, %0d cut (%0d by the timer, %0d three back), %0d whole", crossing,
             cut_crossings, timer_cuts, three_back_cuts, whole_crossings);
    if (timer_cuts == 0 || three_back_cuts == 0 || whole_crossings == 0) begin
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
