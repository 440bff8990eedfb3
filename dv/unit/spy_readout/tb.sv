// Spy readout test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned SegmentWords = 16;
  localparam int unsigned CaptureWords = 512;
  localparam int unsigned Lanes = NumLayers * BusesPerLayer;

  logic                                            rst_n;

  front_slot_t                                     slot;
  crossing_tag_t [ NumSlots-1:0]                   tags;
  logic          [NumLayers-1:0][BusesPerLayer-1:0] valid_now;
  hit_word_t     [NumLayers-1:0][BusesPerLayer-1:0] word_now;
  logic          [NumLayers-1:0][BusesPerLayer-1:0] received_q;
  hit_word_t     [NumLayers-1:0][BusesPerLayer-1:0] raw_q;
  spy_cfg_t                                        cfg;
  logic                                            request;
  logic                                            grant;
  logic                                            allow_q;
  int unsigned                                     allow_percent;
  logic                                            out_valid;
  logic          [         31:0]                   out_word;
  logic                                            out_ctrl;
  logic                                            out_last;
  spy_status_t                                     status;
  spy_events_t                                     events;
  logic                                            seu;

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

  // The output grants a waiting segment on some cycles only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_q <= 1'b0;
    end else begin
      allow_q <= (random_range(StreamReady, 99) < allow_percent);
    end
  end

  assign grant = request && allow_q;

  // Spy as the only source of the raw segment sender
  logic         [RawSources-1:0] source_ready;
  raw_segment_t [RawSources-1:0] source_segment;
  logic         [RawSources-1:0] source_start;
  logic         [RawSources-1:0] source_read;
  raw_word_t    [RawSources-1:0] source_word;
  logic         [RawSources-1:0] source_sent;
  logic                          spy_seu;
  logic                          sender_seu;

  assign source_ready[RawSourceTrigger] = 1'b0;
  assign source_segment[RawSourceTrigger] = '0;
  assign source_word[RawSourceTrigger] = '0;
  assign seu = spy_seu || sender_seu;

  hsl_spy u_dut (
      .clk_i     (clk),
      .rst_tmr_ni({3{rst_n}}),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .tags_i    (tags),
      .received_i(received_q),
      .raw_i     (raw_q),
      .cfg_i     (cfg),
      .ready_o   (source_ready[RawSourceSpy]),
      .segment_o (source_segment[RawSourceSpy]),
      .start_i   (source_start[RawSourceSpy]),
      .read_i    (source_read[RawSourceSpy]),
      .word_o    (source_word[RawSourceSpy]),
      .sent_i    (source_sent[RawSourceSpy]),
      .status_o  (status),
      .events_o  (events),
      .seu_o     (spy_seu)
  );

  hsl_raw_sender u_sender (
      .clk_i       (clk),
      .rst_tmr_ni  ({3{rst_n}}),
      .rst_ni      (rst_n),
      .ready_i     (source_ready),
      .segment_i   (source_segment),
      .counts_i    ('0),
      .start_o     (source_start),
      .read_o      (source_read),
      .word_i      (source_word),
      .sent_o      (source_sent),
      .request_o   (request),
      .grant_i     (grant),
      .word_valid_o(out_valid),
      .word_o      (out_word),
      .word_ctrl_o (out_ctrl),
      .word_last_o (out_last),
      .seu_o       (sender_seu)
  );

  // Expected captures, written from the specification
  typedef struct {
    int unsigned number;
    bit          layer;
    int unsigned bus;
    logic [31:0] words[$];
    bit          corrupt_double[int];
    bit          nothing_held;
  } capture_t;

  // Sampled crossings wait for the capture decision, then for their segments
  capture_t    captures[int];
  int unsigned pending_decision[$];
  int unsigned captured_queue[$];
  int          segments_seen = 0;
  int          captures_seen = 0;
  int          skips_seen = 0;
  int          count_captured = 0;
  int          count_skipped = 0;
  int          count_dropped = 0;
  int          count_segments = 0;
  int          count_single = 0;
  int          count_double = 0;
  int          expected_dropped = 0;
  int          expected_single = 0;
  int          expected_double = 0;
  int unsigned crossing_number = 0;
  int unsigned slot_index = 0;
  bit          monitor_enable = 1'b1;

  `include "hsl_unit_crc16.svh"

  // Count events as they are reported and follow each capture decision
  always @(posedge clk) begin
    if (rst_n) begin
      if (events.captured || events.skipped) begin
        if (pending_decision.size() == 0) begin
          fail("capture decision without a sampled crossing");
        end else if (events.captured) begin
          captured_queue.push_back(pending_decision.pop_front());
        end else begin
          if (captures[pending_decision[0]].nothing_held) begin
            fail($sformatf("crossing %0d skipped while nothing was held",
                           pending_decision[0]));
          end
          void'(pending_decision.pop_front());
          skips_seen++;
        end
      end
      count_captured += events.captured;
      count_skipped += events.skipped;
      count_dropped += events.dropped;
      count_segments += events.segment_sent;
      count_single += events.single_error;
      count_double += events.double_error;
    end
  end

  // Parse and check the segments
  logic [31:0] segment_words[$];
  bit          segment_ctrl [$];
  int          segment_index = 0;

  task automatic check_segment();
    capture_t    capture;
    logic [31:0] header;
    int          count;
    int          kept;
    int          dropped;
    int          first_word;
    bit          last;
    logic [15:0] crc;
    logic [31:0] body1;
    logic [31:0] body2;
    bit          double_flag;

    header = segment_words[0];
    count = segment_words.size() - 4;
    if (header[31:24] != 8'h11) fail($sformatf("segment header 0x%08x", header));

    // Segments follow the captures in order
    if ((captured_queue.size() == 0) || (captured_queue[0] != header[15:0])) begin
      fail($sformatf("segment of crossing %0d was not expected", header[15:0]));
      return;
    end
    capture = captures[captured_queue[0]];
    kept = (capture.words.size() > CaptureWords) ? CaptureWords : capture.words.size();
    dropped = capture.words.size() - kept;
    first_word = segment_index * SegmentWords;
    last = (kept <= first_word + SegmentWords);

    // Header and trailer words
    if (header[23] != last) fail($sformatf("crossing %0d segment %0d last %0d", capture.number,
                                           segment_index, header[23]));
    if (header[22] != capture.layer || header[21:19] != capture.bus[2:0] || header[18:16] != 0) begin
      fail($sformatf("crossing %0d header bus field 0x%02x", capture.number, header[23:16]));
    end
    if (count != ((last ? kept - first_word : SegmentWords))) begin
      fail($sformatf("crossing %0d segment %0d has %0d words", capture.number, segment_index,
                     count));
      count = 0;
    end
    if (segment_words[count+1] != {4'h2, 12'h000, 16'(capture.number)}) begin
      fail($sformatf("crossing %0d trailer header 0x%08x", capture.number,
                     segment_words[count+1]));
    end
    body1 = segment_words[count+2];
    body2 = segment_words[count+3];
    if (body1 != {3'b000, 5'(segment_index), 3'b000, 5'(count), 16'(dropped)}) begin
      fail($sformatf("crossing %0d segment %0d body 0x%08x", capture.number, segment_index, body1));
    end

    // Control bits: header and trailer header set, the rest clear
    for (int index = 0; index < segment_ctrl.size(); index++) begin
      if (segment_ctrl[index] != ((index == 0) || (index == count + 1))) begin
        fail($sformatf("crossing %0d word %0d control bit", capture.number, index));
      end
    end

    // Hit words, with double errors sent as read
    double_flag = 1'b0;
    for (int index = 0; index < count; index++) begin
      logic [31:0] expected;
      expected = capture.words[first_word+index];
      if (capture.corrupt_double.exists(first_word + index)) begin
        expected = expected ^ 32'h0000_0081;
        double_flag = 1'b1;
      end
      if (segment_words[index+1] != expected) begin
        fail($sformatf("crossing %0d word %0d is 0x%08x, expected 0x%08x", capture.number,
                       first_word + index, segment_words[index+1], expected));
      end
    end
    if (body2[31:16] != {double_flag, dropped != 0, 14'h0000}) begin
      fail($sformatf("crossing %0d segment %0d flags 0x%04x", capture.number, segment_index,
                     body2[31:16]));
    end

    // CRC from the header to the upper half of the last word
    crc = 16'hFFFF;
    for (int index = 0; index < segment_words.size() - 1; index++) begin
      crc = crc_step(crc, segment_words[index], 32);
    end
    crc = crc_step(crc, body2, 16);
    if (body2[15:0] != crc) begin
      fail($sformatf("crossing %0d segment %0d CRC 0x%04x, expected 0x%04x", capture.number,
                     segment_index, body2[15:0], crc));
    end

    segments_seen++;
    if (last) begin
      captures_seen++;
      void'(captured_queue.pop_front());
      segment_index = 0;
    end else begin
      segment_index++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_words.delete();
      segment_ctrl.delete();
    end else if (out_valid && monitor_enable) begin
      segment_words.push_back(out_word);
      segment_ctrl.push_back(out_ctrl);
      if (out_last) begin
        check_segment();
        segment_words.delete();
        segment_ctrl.delete();
      end
    end
  end

  // Every segment of every capture so far has gone
  function automatic bit all_sent();
    return (pending_decision.size() == 0) && (captured_queue.size() == 0)
        && (segment_words.size() == 0) && (status.held == 0);
  endfunction

  // Tag the next slot and start the capture expected from it
  function automatic void open_crossing(int unsigned number, output capture_t capture,
                                        output bit is_sampled);
    tags[slot_index].number = 16'(crossing_number);
    tags[slot_index].late = 1'b0;
    capture.number = number;
    capture.layer = cfg.layer;
    capture.bus = cfg.bus;
    is_sampled = cfg.enable && ((crossing_number % (1 << cfg.ratio)) == 0);
  endfunction

  // Note in the first window cycle whether the spy holds nothing, and queue a sampled capture
  function automatic void note_first_cycle(inout capture_t capture, input bit is_sampled);
    capture.nothing_held = all_sent();
    if (is_sampled) begin
      captures[capture.number] = capture;
      pending_decision.push_back(capture.number);
    end
  endfunction

  // Move on to the next crossing number and slot
  function automatic void close_crossing();
    crossing_number++;
    slot_index = (slot_index + 1) % NumSlots;
  endfunction

  // Drive one crossing: window cycles with words, then a gap without a window
  task automatic run_crossing(int unsigned length, int unsigned gap, int unsigned percent,
                              int unsigned spied_percent, bit change_select_inside);
    capture_t capture;
    bit       is_sampled;

    open_crossing(crossing_number, capture, is_sampled);

    // The next slot is taken once the spy has seen the previous one close
    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk);
      slot = '{open: 1'b1, first: cycle == 0, last: cycle == length - 1, index: 2'(slot_index)};
      for (int lane = 0; lane < Lanes; lane++) begin
        bit          spied;
        int unsigned chance;
        spied = (lane / BusesPerLayer == capture.layer) && (lane % BusesPerLayer == capture.bus);
        chance = spied ? spied_percent : percent;
        valid_now[lane/BusesPerLayer][lane%BusesPerLayer] = (random_range(StreamMain, 99) < chance);
        word_now[lane/BusesPerLayer][lane%BusesPerLayer] = random_word(StreamMain);
        if (spied && valid_now[lane/BusesPerLayer][lane%BusesPerLayer]) begin
          capture.words.push_back(word_now[lane/BusesPerLayer][lane%BusesPerLayer]);
        end
      end
      if (cycle == 0) note_first_cycle(capture, is_sampled);
      if (change_select_inside && cycle == length / 2) begin
        cfg.bus = cfg.bus + 1;
      end
    end
    if (is_sampled) begin
      captures[crossing_number].words = capture.words;
      if (capture.words.size() > CaptureWords) begin
        expected_dropped += capture.words.size() - CaptureWords;
      end
    end

    // Words outside the window are never captured
    for (int cycle = 0; cycle < gap; cycle++) begin
      @(negedge clk);
      slot = '{open: 1'b0, first: 1'b0, last: 1'b0, index: 2'(slot_index)};
      for (int lane = 0; lane < Lanes; lane++) begin
        valid_now[lane/BusesPerLayer][lane%BusesPerLayer] = (random_range(StreamMain, 99) < percent);
        word_now[lane/BusesPerLayer][lane%BusesPerLayer] = random_word(StreamMain);
      end
    end

    close_crossing();
  endtask

  // An inserted crossing whose late real start changes the low bits of its number. The
  // decision follows the number at the start and the segments carry the final number.
  task automatic run_late_crossing(int unsigned length, int unsigned late_cycle,
                                   int unsigned final_number);
    capture_t capture;
    bit       is_sampled;

    open_crossing(final_number, capture, is_sampled);

    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk);
      slot = '{open: 1'b1, first: cycle == 0, last: cycle == length - 1, index: 2'(slot_index)};
      if (cycle == late_cycle) begin
        tags[slot_index].number = 16'(final_number);
        tags[slot_index].late = 1'b1;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        bit spied;
        spied = (lane / BusesPerLayer == capture.layer) && (lane % BusesPerLayer == capture.bus);
        valid_now[lane/BusesPerLayer][lane%BusesPerLayer] = spied || (random_range(StreamMain, 99) < 30);
        word_now[lane/BusesPerLayer][lane%BusesPerLayer] = random_word(StreamMain);
        if (spied) begin
          capture.words.push_back(word_now[lane/BusesPerLayer][lane%BusesPerLayer]);
        end
      end
      if (cycle == 0) note_first_cycle(capture, is_sampled);
    end
    if (is_sampled) begin
      captures[final_number].words = capture.words;
    end

    for (int cycle = 0; cycle < 60; cycle++) begin
      @(negedge clk);
      slot = '{open: 1'b0, first: 1'b0, last: 1'b0, index: 2'(slot_index)};
      valid_now = '0;
    end

    close_crossing();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      slot = '0;
      valid_now = '0;
    end
  endtask

  task automatic drain(int unsigned limit);
    int waited = 0;
    allow_percent = 100;
    while (!all_sent() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!all_sent()) fail("segments still waiting after the drain");
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pending_decision.delete();
    captured_queue.delete();
    segment_index = 0;
    count_captured = 0;
    count_skipped = 0;
    count_dropped = 0;
    count_segments = 0;
    count_single = 0;
    count_double = 0;
    expected_dropped = 0;
    expected_single = 0;
    expected_double = 0;
    segments_seen = 0;
    captures_seen = 0;
    skips_seen = 0;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic check_counts(string label);
    if (count_captured != captures_seen) begin
      fail($sformatf("%s: %0d captures counted, %0d seen", label, count_captured, captures_seen));
    end
    if (count_skipped != skips_seen) begin
      fail($sformatf("%s: %0d skips counted, %0d seen", label, count_skipped, skips_seen));
    end
    if (count_segments != segments_seen) begin
      fail($sformatf("%s: %0d segments counted, %0d seen", label, count_segments, segments_seen));
    end
    if (count_dropped != expected_dropped) begin
      fail($sformatf("%s: %0d words dropped, expected %0d", label, count_dropped,
                     expected_dropped));
    end
    if (count_single != expected_single || count_double != expected_double) begin
      fail($sformatf("%s: %0d single and %0d double errors, expected %0d and %0d", label,
                     count_single, count_double, expected_single, expected_double));
    end
    $display("%s: %0d captures, %0d skips, %0d segments, %0d dropped", label, captures_seen,
             skips_seen, segments_seen, count_dropped);
  endtask

  initial begin
    slot = '0;
    tags = '0;
    valid_now = '0;
    word_now = '0;
    cfg = '0;
    allow_percent = 100;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(5);

    // Sampling ratios with sparse traffic and ample time to send
    for (int ratio = 0; ratio < 4; ratio++) begin
      cfg = '{enable: 1'b1, layer: ratio[0], bus: 3'(ratio * 3), ratio: 4'(ratio)};
      allow_percent = 60;
      for (int crossing = 0; crossing < 9; crossing++) begin
        run_crossing(40 + random_range(StreamMain, 60), 300, 20, 40, 1'b0);
      end
      drain(5000);
      check_counts($sformatf("ratio %0d", ratio));
    end

    // Spy disabled: nothing is sampled
    cfg.enable = 1'b0;
    run_crossing(100, 200, 30, 50, 1'b0);
    drain(1000);
    check_counts("disabled");

    // Short windows: one cycle, and a capture with no word
    cfg = '{enable: 1'b1, layer: 1'b1, bus: 3'd7, ratio: 4'd0};
    run_crossing(1, 60, 50, 100, 1'b0);
    run_crossing(1, 60, 50, 0, 1'b0);
    run_crossing(20, 60, 50, 0, 1'b0);
    drain(1000);
    check_counts("short windows");

    // Late starts in the first two cycles that the spy sees of a window flip the number's low
    // bit, which must not change the sampling decision
    cfg = '{enable: 1'b1, layer: 1'b0, bus: 3'd5, ratio: 4'd1};
    for (int late_cycle = 0; late_cycle < 2; late_cycle++) begin
      if (crossing_number % 2 != 0) run_crossing(10, 60, 20, 50, 1'b0);
      run_late_crossing(30, late_cycle, crossing_number ^ 1);
      run_late_crossing(30, late_cycle, crossing_number ^ 1);
    end
    drain(2000);
    check_counts("late starts");

    // Full load on the spied bus, and a select change inside the window
    cfg = '{enable: 1'b1, layer: 1'b0, bus: 3'd2, ratio: 4'd0};
    run_crossing(512, 128, 100, 100, 1'b1);
    cfg.bus = 3'd2;
    drain(3000);
    check_counts("full load");

    // Back-to-back full crossings at minimum spacing with a busy output
    allow_percent = 50;
    for (int crossing = 0; crossing < 8; crossing++) begin
      run_crossing(512, 128, 100, 100, 1'b0);
    end
    drain(20000);
    check_counts("back to back");
    if (skips_seen == 0) fail("no capture was skipped at full load");

    // A window longer than the buffer half truncates the capture
    allow_percent = 100;
    run_crossing(600, 100, 50, 100, 1'b0);
    run_crossing(530, 100, 50, 100, 1'b0);
    drain(5000);
    check_counts("truncation");

    // Single and double errors in the buffer, made while the output holds the segments
    begin
      allow_percent = 0;
      run_crossing(64, 20, 50, 100, 1'b0);
      repeat (4) @(negedge clk);
      for (int half = 0; half < 2; half++) begin
        if (half == 0) begin
          tb.u_dut.g_half[0].u_ram.mem[3][12] = ~tb.u_dut.g_half[0].u_ram.mem[3][12];
          tb.u_dut.g_half[0].u_ram.mem[20][0] = ~tb.u_dut.g_half[0].u_ram.mem[20][0];
          tb.u_dut.g_half[0].u_ram.mem[20][7] = ~tb.u_dut.g_half[0].u_ram.mem[20][7];
          for (int word = 24; word < 63; word++) begin
            tb.u_dut.g_half[0].u_ram.mem[word][(word*7)%39] =
                ~tb.u_dut.g_half[0].u_ram.mem[word][(word*7)%39];
          end
        end else begin
          tb.u_dut.g_half[1].u_ram.mem[3][12] = ~tb.u_dut.g_half[1].u_ram.mem[3][12];
          tb.u_dut.g_half[1].u_ram.mem[20][0] = ~tb.u_dut.g_half[1].u_ram.mem[20][0];
          tb.u_dut.g_half[1].u_ram.mem[20][7] = ~tb.u_dut.g_half[1].u_ram.mem[20][7];
          for (int word = 24; word < 63; word++) begin
            tb.u_dut.g_half[1].u_ram.mem[word][(word*7)%39] =
                ~tb.u_dut.g_half[1].u_ram.mem[word][(word*7)%39];
          end
        end
      end
      if (captures[crossing_number-1].words.size() > 20) begin
        captures[crossing_number-1].corrupt_double[20] = 1'b1;
        expected_single += 40;
        expected_double++;
      end else begin
        fail("error crossing too short");
      end
      drain(2000);
      check_counts("buffer errors");
    end

    // Reset in the middle of a segment, then clean traffic
    allow_percent = 100;
    run_crossing(200, 10, 50, 100, 1'b0);
    wait (segment_words.size() == 7);
    @(negedge clk);
    apply_reset();
    idle(10);
    for (int crossing = 0; crossing < 3; crossing++) begin
      run_crossing(100, 200, 30, 60, 1'b0);
    end
    drain(3000);
    check_counts("after reset");

    idle(20);
    finish_test(errors);
  end

  // Keep the run bounded
  initial begin
    #20ms;
    time_out();
  end

  logic unused_seu;
  assign unused_seu = seu;

endmodule
