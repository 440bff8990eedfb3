// Latency at small row tolerances, included in module tb

  localparam int ToleranceFirst = 1;
  localparam int ToleranceLast = 8;
  localparam int ToleranceBendWindow = 15;

  function automatic bit bend_before(input int bend, input int other);
    int size;
    int other_size;
    size = bend < 0 ? -bend : bend;
    other_size = other < 0 ? -other : other;
    return size < other_size || (size == other_size && bend < other);
  endfunction

  // Best two bends of the full-rate pattern at one region offset. A top in the same row as a bottom lies
  // an even number of columns away, so its bend is 4j minus the offset.
  function automatic void best_two_bends(input int offset, output int first, output int second);
    first = 99;
    second = 99;
    for (int step = -8; step <= 8; step++) begin
      int bend;
      bend = 4 * step - offset;
      if (bend < -ToleranceBendWindow || bend > ToleranceBendWindow) continue;
      if (bend_before(bend, first)) begin
        second = first;
        first = bend;
      end else if (bend_before(bend, second)) begin
        second = bend;
      end
    end
  endfunction

  function automatic void add_bend(inout int bends[$], input int bend);
    foreach (bends[index]) if (bends[index] == bend) return;
    bends.push_back(bend);
  endfunction

  // Full-rate crossings at one region offset everywhere, one for each row tolerance, each held to the
  // latency budget with no idle word inside its frame. A top near a band edge enters both bands at these
  // tolerances, so a band can hold more than 32 tops in a bottom's reach. The model then lets the
  // crossing drop counted tops, and checks it exactly otherwise.
  task automatic row_tolerance_run(input string name, input int region, input int offsets[$],
                                   input int tolerances[$], input int spacing, input bit alone);
    int     bends[$];
    int     numbers[$];
    longint starts[$];
    longint last_hits[$];
    bit     exact[$];
    bit     timed[$];
    int     setting_offset[$];
    int     setting_tolerance[$];
    int     worst_latency;
    int     worst_idle;

    // Table of the best two bends at every offset
    foreach (offsets[index]) begin
      int first;
      int second;
      best_two_bends(offsets[index], first, second);
      $display("tb: region offset %0d: best bends %0d and %0d", offsets[index], first, second);
      add_bend(bends, first);
      add_bend(bends, second);
    end
    bring_up_region_bends('{region}, bends);
    i2c.reg_write(RegBendWindow, ToleranceBendWindow);
    deadline_frames_start();

    // One crossing per setting
    foreach (offsets[index]) begin
      int all[8];
      all = '{default: offsets[index]};
      set_offsets(all);
      foreach (tolerances[step]) begin
        if (alone || step == 0) i2c.reg_write(RegRowTolerance, tolerances[step]);
        setting_offset.push_back(offsets[index]);
        setting_tolerance.push_back(tolerances[step]);
        deadline_crossing(full_rate_crossing(), xing_defaults(spacing), DeadlineWindow - 1, numbers, starts,
                          last_hits);
        exact.push_back(1'b0);
        timed.push_back(1'b1);
      end
    end

    // Drain and check every frame
    sb.drain();
    deadline_frames_stop();
    deadline_check(numbers, starts, last_hits, exact, timed, 1'b1);

    // One line per setting
    worst_latency = 0;
    worst_idle = 0;
    foreach (numbers[index]) begin
      longint latency;
      if (index >= deadline_frames.size() || index >= seen_trailers.size()) break;
      latency = deadline_frames[index].end_cycle - last_hits[index];
      $display("tb: offset %0d, row tolerance %0d, region %0d: latency %0d cycles, %0d idle words inside the frame, %0d stubs passed (model %0d), %0d tops dropped",
               setting_offset[index], setting_tolerance[index], region, latency, deadline_frames[index].idle_words,
               seen_trailers[index].field[TrailerPassed], hm_expected_field(numbers[index], TrailerPassed),
               seen_trailers[index].field[FieldWindowDropped]);
      if (latency > worst_latency) worst_latency = int'(latency);
      if (deadline_frames[index].idle_words > worst_idle) worst_idle = deadline_frames[index].idle_words;
    end
    $display("tb: %s: worst latency %0d cycles, most idle words inside one frame %0d", name, worst_latency,
             worst_idle);
    if (hm_passed_max() > DeadlineStubs) begin
      fail($sformatf("%0d stubs passed, over the %0d of the target", hm_passed_max(), DeadlineStubs));
    end
    sb.check_reject_counters();
    report_checks(name);
  endtask

  // Two crossings 640 cycles apart at a row tolerance of 2 and every region offset at -16
  task automatic test_row_tolerance_latency();
    row_tolerance_run("row_tolerance_latency", 3, '{-16}, '{2, 2}, DeadlinePeriod, 1'b0);
  endtask

  // Every row tolerance from 1 to 8 at common region offsets, one crossing at a time. The offsets
  // are six spread over the range, or the run from +offset_first to +offset_last.
  task automatic test_row_tolerance_sweep();
    int region;
    int first_offset;
    int last_offset;
    int offsets[$];
    int tolerances[$];
    if (!$value$plusargs("region=%d", region)) region = 3;
    if ($value$plusargs("offset_first=%d", first_offset)
        && $value$plusargs("offset_last=%d", last_offset)) begin
      for (int offset = first_offset; offset <= last_offset; offset++) offsets.push_back(offset);
    end else begin
      offsets = '{-16, -15, -8, 0, 8, 15};
    end
    for (int tolerance = ToleranceFirst; tolerance <= ToleranceLast; tolerance++) tolerances.push_back(tolerance);
    row_tolerance_run("row_tolerance_sweep", region, offsets, tolerances, DeadlinePeriod, 1'b1);
  endtask

  task automatic run_row_tolerance_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "row_tolerance_latency": test_row_tolerance_latency();
      "row_tolerance_sweep": test_row_tolerance_sweep();
      default: found = 1'b0;
    endcase
  endtask
