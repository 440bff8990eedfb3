// Correlation deadline test

module tb;

  `include "abort_bench.svh"

  import corr_probe_pkg::*;

  localparam int TripleSpan = 640;
  // Last edge after the deadline at which a store read may still be sent
  localparam int ReadStop = 1;
  // Cycles from the deadline, or from the release of the held lanes, to the end record
  localparam int EndBound = 40;
  localparam int HeldLong = 1400;

  longint start_edge[int];
  int     sweep_started = 0;

  always @(posedge clk) now <= now + 1;

  function automatic crossing_c random_crossing(string name, int most, outcome_e outcome);
    int counts[NumRegions];
    foreach (counts[region]) counts[region] = int'(random_range(StreamMain, most, 1));
    return make_crossing(name, counts, outcome);
  endfunction

  // Start a crossing a given number of cycles after the one before, but never as the third start
  // within TripleSpan cycles
  task automatic start_slot(crossing_c entry, int gap);
    longint earliest;
    earliest = 0;
    if (start_edge.exists(entry.index - 1)) earliest = start_edge[entry.index-1] + gap;
    if (start_edge.exists(entry.index - 2) && start_edge[entry.index-2] + TripleSpan > earliest) begin
      earliest = start_edge[entry.index-2] + TripleSpan;
    end
    @(negedge clk);
    while (cycle + 1 < earliest) @(negedge clk);
    corr_slot.open = 1'b1;
    corr_slot.first = 1'b1;
    corr_slot.index = SlotWidth'(entry.index % NumSlots);
    start_edge[entry.index] = cycle + 1;
    @(posedge clk);
    #1 corr_slot.first = 1'b0;
  endtask

  // Edge after which the crossing's correlation deadline applies
  function automatic longint deadline_of(crossing_c entry);
    return start_edge[entry.index+2] + CorrelationCutCycles;
  endfunction

  task automatic wait_edge(longint target);
    @(negedge clk);
    while (cycle + 1 < target) @(negedge clk);
  endtask

  // Raise a layer's done so that it is sampled at the given edge
  task automatic done_at(crossing_c entry, int layer, longint target);
    wait_edge(target);
    if (cycle + 1 != target) fail($sformatf("%s stimulus: done at edge %0d, not %0d", entry.name, cycle + 1, target));
    cluster_done[layer] = 1'b1;
    cluster_done_slot[layer] = SlotWidth'(entry.index % NumSlots);
    @(negedge clk);
    cluster_done[layer] = 1'b0;
  endtask

  task automatic wait_end_edge(crossing_c entry, output longint end_edge);
    int waited = 0;
    while (!entry.ended && waited < WaitLimit) begin
      @(posedge clk);
      waited++;
    end
    #1 end_edge = cycle;
    if (!entry.ended) fail($sformatf("%s has no end record after %0d cycles", entry.name, waited));
  endtask

  task automatic run_started(string name, int most, int gap);
    crossing_c entry = normal_crossing(name, most);
    $display("tb: case %s at cycle %0d", entry.name, cycle);
    in_flight.push_back(entry);
    start_slot(entry, gap);
    send_crossing(entry);
    wait_ended(entry);
  endtask

  // Reads of the stores after the deadline and before the end record
  function automatic void check_reads(crossing_c entry, longint deadline, longint end_edge);
    int late_reads = 0;
    longint last_read = -1;
    foreach (accesses[index]) begin
      longint access_edge;
      access_edge = accesses[index].cycle + 1;
      if (accesses[index].write || access_edge >= end_edge) continue;
      if (access_edge > last_read) last_read = access_edge;
      if (access_edge > deadline + ReadStop) late_reads++;
    end
    $display("tb: %s: last store read %0d cycles after the deadline, end record %0d after it",
             entry.name, last_read - deadline, end_edge - deadline);
    if (late_reads != 0) begin
      fail($sformatf("%s: %0d store reads later than %0d cycles after the deadline", entry.name,
                     late_reads, ReadStop));
    end
  endfunction

  // The victim is being compared at its deadline, with lanes held or slow until some cycles after
  // it. Paired, the victim and its follower start one cycle apart and so do the two crossings after
  // them: the victim then expires by the older timer and its follower a cycle later, before it
  // could start.
  task automatic deadline_running(string name, int counts[NumRegions],
                                  logic [NumRegions-1:0] held_lanes, int run_ready,
                                  int release_after, bit paired);
    crossing_c victim = make_crossing(name, counts, OutcomeAbortRunning, held_lanes);
    crossing_c follower;
    crossing_c next;
    crossing_c after;
    longint deadline;
    longint release_edge;
    longint end_edge;
    follower = random_crossing({name, "_follower"}, 20,
                               paired ? OutcomeAbortUnstarted : OutcomeNormal);
    next = normal_crossing({name, "_next"}, 10);
    if (paired) after = normal_crossing({name, "_after"}, 10);
    $display("tb: case %s at cycle %0d", victim.name, cycle);
    hold = held_lanes;
    ready_percent = run_ready;
    in_flight.push_back(victim);
    in_flight.push_back(follower);
    in_flight.push_back(next);
    if (paired) in_flight.push_back(after);
    start_slot(victim, TripleSpan);
    if (paired) start_slot(follower, 1);
    send_crossing(victim);
    if (!paired) start_slot(follower, int'(random_range(StreamTiming, 200, 1)));
    send_crossing(follower);
    accesses.delete();
    recording = 1'b1;
    start_slot(next, 0);
    if (paired) start_slot(after, 1);
    deadline = deadline_of(victim);
    if (victim.ended) fail($sformatf("%s stimulus: ended before its deadline", victim.name));

    wait_edge(deadline + release_after);
    hold = '0;
    ready_percent = 100;
    release_edge = cycle + 1;
    wait_end_edge(victim, end_edge);
    recording = 1'b0;
    check_reads(victim, deadline, end_edge);
    if (end_edge - (release_edge > deadline ? release_edge : deadline) > EndBound) begin
      fail($sformatf("%s: end record %0d cycles after the deadline, released %0d cycles after it",
                     victim.name, end_edge - deadline, release_edge - deadline));
    end

    send_crossing(next);
    if (paired) send_crossing(after);
    wait_ended(paired ? after : next);
  endtask

  // The lagging layer's done of the victim is sampled a given number of edges after its deadline,
  // with its clusters sent before or only after the deadline
  task automatic deadline_unstarted(string name, int counts[NumRegions], int lagging,
                                    bit late_clusters, int offset);
    crossing_c victim = make_crossing(name, counts,
                                      offset >= 0 ? OutcomeAbortUnstarted : OutcomeAbortAny);
    crossing_c follower = normal_crossing({name, "_follower"}, 10);
    crossing_c next = normal_crossing({name, "_next"}, 8);
    longint deadline;
    longint done_edge;
    longint end_edge;
    int reads;
    $display("tb: case %s at cycle %0d, done %0d cycles after the deadline", victim.name, cycle,
             offset);
    hold = '0;
    ready_percent = 100;
    in_flight.push_back(victim);
    in_flight.push_back(follower);
    in_flight.push_back(next);
    start_slot(victim, TripleSpan);
    fork
      begin
        send_clusters(victim, 1 - lagging);
        send_done(victim, 1 - lagging);
        send_clusters(follower, 1 - lagging);
        send_done(follower, 1 - lagging);
      end
      begin
        if (!late_clusters) send_clusters(victim, lagging);
      end
    join
    start_slot(follower, int'(random_range(StreamTiming, 200, 1)));
    start_slot(next, 0);
    deadline = deadline_of(victim);
    accesses.delete();
    recording = 1'b1;
    done_edge = deadline + offset;
    if (late_clusters) begin
      wait_edge(deadline + offset);
      send_clusters(victim, lagging);
      done_edge = cycle + 2;
    end
    done_at(victim, lagging, done_edge);
    wait_end_edge(victim, end_edge);
    recording = 1'b0;
    reads = 0;
    foreach (accesses[index]) begin
      if (!accesses[index].write && accesses[index].cycle + 1 >= done_edge
          && accesses[index].cycle + 1 < end_edge) begin
        reads++;
      end
    end
    $display("tb: %s: %0d store reads after the done, end record %0d cycles after the deadline",
             victim.name, reads, end_edge - deadline);
    if (offset >= 0 && reads != 0) begin
      fail($sformatf("%s: %0d store reads of a crossing done after its deadline", victim.name, reads));
    end
    if (offset < 0 && reads != 0) sweep_started++;
    send_clusters(follower, lagging);
    send_done(follower, lagging);
    send_crossing(next);
    wait_ended(next);
  endtask

  // The victim's lanes are held until shortly before its deadline, or its end record waits for
  // end_ready across it. Either way it is untouched.
  task automatic deadline_missed(string name, int counts[NumRegions], int margin, bit hold_end);
    crossing_c victim = make_crossing(name, counts,
                                      hold_end ? OutcomeAbortFinished : OutcomeNormal, '1);
    crossing_c follower = normal_crossing({name, "_follower"}, 10);
    crossing_c next = normal_crossing({name, "_next"}, 8);
    longint deadline;
    longint end_edge;
    $display("tb: case %s at cycle %0d", victim.name, cycle);
    hold = hold_end ? '0 : '1;
    ready_percent = 100;
    end_hold = hold_end;
    in_flight.push_back(victim);
    in_flight.push_back(follower);
    in_flight.push_back(next);
    start_slot(victim, TripleSpan);
    send_crossing(victim);
    start_slot(follower, int'(random_range(StreamTiming, 200, 1)));
    send_crossing(follower);
    start_slot(next, 0);
    deadline = deadline_of(victim);
    if (hold_end) begin
      wait_delivered(victim, sum_lanes(victim.stored_bottoms, 0, NumRegions - 1));
      wait_edge(deadline + margin);
      if (!end_valid) fail($sformatf("%s stimulus: no end record waiting at the deadline", victim.name));
      end_hold = 1'b0;
    end else begin
      wait_edge(deadline - margin);
      hold = '0;
    end
    wait_end_edge(victim, end_edge);
    if (!hold_end && end_edge >= deadline) begin
      fail($sformatf("%s stimulus: ended %0d cycles after its deadline", victim.name, end_edge - deadline));
    end
    send_crossing(next);
    wait_ended(next);
  endtask

  // Crossing 0 and 1 start one cycle apart, and crossing 0 is compared for far longer than a
  // deadline with no later start, so nothing may expire it
  task automatic held_after_reset(string name);
    crossing_c first = make_crossing(name, '{90, 20, 60, 128, 5, 40, 100, 70}, OutcomeNormal, '1);
    crossing_c second = normal_crossing({name, "_second"}, 12);
    $display("tb: case %s at cycle %0d", first.name, cycle);
    if (first.index != 0) fail($sformatf("%s stimulus: not the first crossing after reset", first.name));
    hold = '1;
    ready_percent = 100;
    in_flight.push_back(first);
    in_flight.push_back(second);
    corr_slot.open = 1'b1;
    corr_slot.first = 1'b1;
    corr_slot.index = '0;
    start_edge[0] = cycle + 1;
    @(negedge clk);
    corr_slot.index = SlotWidth'(1);
    start_edge[1] = cycle + 1;
    @(negedge clk);
    corr_slot.first = 1'b0;
    send_crossing(first);
    send_crossing(second);
    repeat (HeldLong) @(negedge clk);
    if (first.ended) fail($sformatf("%s stimulus: ended while held", first.name));
    hold = '0;
    wait_ended(second);
  endtask

  // Reset while a crossing is compared with its lanes held and the slot of an expired crossing is
  // not yet taken again, then start in the first cycle after it
  task automatic reset_mid_traffic(string name);
    crossing_c running = random_crossing(name, 60, OutcomeRecorded);
    $display("tb: case %s at cycle %0d", running.name, cycle);
    hold = '1;
    in_flight.push_back(running);
    start_slot(running, TripleSpan / 2);
    send_crossing(running);
    repeat (100) @(negedge clk);
    if (running.ended) fail($sformatf("%s stimulus: ended before the reset", running.name));
    $display("tb: reset at cycle %0d", cycle);
    rst_tmr_n = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    in_flight.delete();
    crossings.delete();
    start_edge.delete();
    store_seen = '{0, 0};
    hold = '0;
    end_hold = 1'b0;
    end_pending = 1'b0;
    rst_tmr_n = '1;
    rst_n = 1'b1;
  endtask

  initial begin
    int offset;
    bench_start("correlation deadline test");
    @(negedge clk);

    // No deadline without the starts after reset
    held_after_reset("held_after_reset");
    run_started("warm_up", 20, TripleSpan / 2);
    run_started("warm_up_second", 20, TripleSpan / 2);

    // Running at the deadline
    deadline_running("held_low_lanes", '{100, 80, 120, 64, 12, 0, 20, 7}, 8'h0f, 100, 10, 1'b0);
    reset_mid_traffic("reset_running");
    held_after_reset("held_after_mid_reset");
    deadline_running("held_all_lanes", '{128, 3, 50, 90, 30, 0, 110, 75}, 8'hff, 100, 30, 1'b0);
    deadline_running("held_high_lanes", '{5, 17, 0, 9, 90, 128, 70, 100}, 8'hf0, 100, 0, 1'b0);
    deadline_running("slow_lanes", '{128, 128, 100, 128, 90, 128, 128, 110}, 8'h00, 4, 0, 1'b0);
    deadline_running("paired_starts", '{70, 100, 40, 128, 20, 90, 60, 110}, 8'hff, 100, 12, 1'b1);
    deadline_running("paired_slow", '{128, 60, 128, 90, 128, 30, 128, 128}, 8'h00, 5, 3, 1'b1);

    // Done around the deadline
    for (offset = -8; offset <= 6; offset++) begin
      deadline_unstarted($sformatf("done_%0d", offset), '{40, 10, 0, 25, 5, 60, 33, 1},
                         (offset + 8) % 2, 1'b0, offset);
    end
    deadline_unstarted("late_bottoms", '{12, 70, 3, 0, 44, 9, 128, 20}, LayerBottom, 1'b1, 1);
    deadline_unstarted("late_tops", '{12, 70, 3, 0, 44, 9, 128, 20}, LayerTop, 1'b1, 5);

    // Finished before the deadline
    deadline_missed("released_before", '{60, 20, 90, 40, 128, 10, 70, 100}, 150, 1'b0);
    deadline_missed("end_record_held", '{6, 0, 9, 2, 4, 11, 0, 3}, 20, 1'b1);

    run_started("after_deadlines", 30, TripleSpan / 2);

    $display("tb: %0d of the crossings done before their deadline had started", sweep_started);
    if (sweep_started == 0) fail("no crossing done before its deadline started");
    bench_finish();
  end

endmodule
