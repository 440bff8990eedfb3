// Correlation claim timing and store read error counts

module tb;

  `include "abort_bench.svh"

  import corr_probe_pkg::*;

  typedef enum int {
    ErrorNone,
    ErrorSingle,
    ErrorDouble
  } error_e;

  // The claimer's first bottom cluster takes region ClaimRegion of the victim's bottom buffer, and the
  // planted error sits in the victim's bottom word ErrorWord of that region
  localparam int ClaimRegion = 1;
  localparam int ErrorWord = 2;
  localparam int DoneLead = 8;
  localparam int DelayFirst = -6;
  localparam int DelayLast = 30;
  localparam int CalibrationDelay = 200;
  localparam int HoldCheck = 30;

  localparam int VictimCounts[NumRegions] = '{4, 16, 4, 4, 4, 4, 4, 4};
  localparam int ClaimerCounts[NumRegions] = '{0, 4, 0, 0, 0, 0, 0, 0};
  localparam int NoCounts[NumRegions] = '{0, 0, 0, 0, 0, 0, 0, 0};

  typedef struct {
    bit      valid;
    longint  first_read;
    longint  word_read;
  } schedule_t;

  always @(posedge clk) now <= now + 1;

  int store_single_sum = 0;
  int store_double_sum = 0;

  always @(posedge clk) begin
    if (recording) begin
      store_single_sum += int'(store_single);
      store_double_sum += int'(store_double);
    end
  end

  schedule_t calibration;
  int        start_cycle_claims = 0;
  int        displaced[3] = '{0, 0, 0};
  int        double_in_flight = 0;

  // Send one layer's clusters region by region, one per cycle, and find the RAM that each region writes
  task automatic send_serial(crossing_c entry, int layer, output int ram_of[NumRegions]);
    longint first;
    longint last;
    for (int region = 0; region < NumRegions; region++) begin
      ram_of[region] = -1;
      first = now;
      while (entry.sent[layer][region] < entry.clusters[layer][region].size()) begin
        @(negedge clk);
        cluster_valid[layer] = '0;
        cluster_valid[layer][region] = 1'b1;
        cluster[layer][region] = entry.clusters[layer][region][entry.sent[layer][region]];
        entry.sent[layer][region]++;
      end
      @(negedge clk);
      cluster_valid[layer] = '0;
      repeat (5) @(negedge clk);
      last = now;
      foreach (accesses[index]) begin
        if (accesses[index].write && accesses[index].cycle > first && accesses[index].cycle <= last) begin
          if (ram_of[region] >= 0 && ram_of[region] != accesses[index].ram) begin
            fail($sformatf("layer %0d region %0d writes two RAMs", layer, region));
          end
          ram_of[region] = accesses[index].ram;
        end
      end
    end
  endtask

  function automatic string error_name(error_e kind);
    return kind == ErrorNone ? "none" : kind == ErrorSingle ? "single" : "double";
  endfunction

  // One victim, its empty follower and the crossing that claims the victim's buffer. The bottom layer
  // leads: its first claimer cluster comes the given number of cycles after the top layer's last done of
  // the victim, which lets the victim start.
  task automatic run_trial(error_e kind, int delay, output schedule_t schedule);
    crossing_c victim;
    crossing_c follower;
    crossing_c claimer;
    int        bottom_ram[NumRegions];
    int        top_ram[NumRegions];
    bit        victim_ram[int];
    longint    sent_end;
    longint    base;
    longint    claim;
    longint    claim_lane_read;
    int        word_reads;
    int        reads_after;
    int        any_reads;
    int        others_late;
    int        stored;
    int        delivered;
    int        unprocessed;
    int        counted;
    int        dropped;
    bit        later_delivered;
    string     name;

    name = $sformatf("%s_%0d", error_name(kind), delay);
    victim = make_crossing(name, VictimCounts, OutcomeRecorded);
    follower = make_crossing({name, "_empty"}, NoCounts, OutcomeNormal);
    claimer = make_crossing({name, "_claimer"}, ClaimerCounts, OutcomeNormal);
    in_flight.push_back(victim);
    in_flight.push_back(follower);
    in_flight.push_back(claimer);

    accesses.delete();
    recording = 1'b1;
    store_single_sum = 0;
    store_double_sum = 0;
    send_serial(victim, LayerBottom, bottom_ram);
    send_serial(victim, LayerTop, top_ram);
    sent_end = now;
    foreach (accesses[index]) if (accesses[index].write) victim_ram[accesses[index].ram] = 1'b1;
    if (bottom_ram[ClaimRegion] < 0) fail($sformatf("%s: no RAM found for the bottom clusters", victim.name));

    // Plant the error in a word the lane reads early
    if (kind != ErrorNone) begin
      int flips_before;
      flips_before = flips_done;
      flip_addr = ErrorWord;
      flip_mask = kind == ErrorDouble ? 128'h3 : 128'h1;
      flip_ram = bottom_ram[ClaimRegion];
      repeat (2) @(negedge clk);
      if (flips_done != flips_before + 1) fail($sformatf("%s: the error was not planted", victim.name));
    end

    send_done(victim, LayerBottom);
    send_done(follower, LayerBottom);
    repeat (4) @(negedge clk);
    base = now;
    fork
      begin
        repeat (DoneLead) @(negedge clk);
        send_done(victim, LayerTop);
      end
      begin
        repeat (DoneLead + delay) @(negedge clk);
        send_clusters(claimer, LayerBottom, 1);
      end
    join
    repeat (HoldCheck) @(negedge clk);
    send_done(follower, LayerTop);
    fork
      begin
        send_clusters(claimer, LayerBottom);
        send_done(claimer, LayerBottom);
      end
      begin
        send_clusters(claimer, LayerTop);
        send_done(claimer, LayerTop);
      end
    join
    wait_ended(claimer);
    recording = 1'b0;

    // The claim is the first write of the claimer into the victim's bottom RAM of the claimed region
    claim = -1;
    foreach (accesses[index]) begin
      if (claim < 0 && accesses[index].write && accesses[index].cycle > sent_end &&
          accesses[index].ram == bottom_ram[ClaimRegion]) begin
        claim = accesses[index].cycle;
      end
    end
    if (claim < 0) begin
      fail($sformatf("%s: no claim write seen", victim.name));
      return;
    end

    // Reads of the victim's RAMs: none after the claim, and at most one of the planted word
    schedule.valid = 1'b1;
    schedule.first_read = -1;
    schedule.word_read = -1;
    word_reads = 0;
    reads_after = 0;
    any_reads = 0;
    others_late = 0;
    foreach (accesses[index]) begin
      access_t access;
      access = accesses[index];
      if (access.write || !victim_ram.exists(access.ram) || access.cycle <= sent_end) continue;
      if (access.cycle > claim && access.cycle <= claim + HoldCheck) begin
        reads_after++;
        continue;
      end
      if (access.cycle > claim) continue;
      any_reads++;
      if (schedule.first_read < 0) schedule.first_read = access.cycle - base;
      if (access.ram == bottom_ram[ClaimRegion] && access.addr == ErrorWord) begin
        word_reads++;
        schedule.word_read = access.cycle - base;
      end
    end
    claim_lane_read = base + schedule.word_read;
    if ($test$plusargs("show_reads")) begin
      foreach (accesses[index]) begin
        if (accesses[index].cycle > sent_end && accesses[index].cycle <= claim + 2) begin
          $display("tb:   %s RAM %0d word %0d at %0d", accesses[index].write ? "write" : "read", accesses[index].ram,
                   accesses[index].addr, accesses[index].cycle - base);
        end
      end
      foreach (bottom_ram[region]) $display("tb:   bottom RAM of region %0d: %0d", region, bottom_ram[region]);
    end
    foreach (accesses[index]) begin
      access_t access;
      access = accesses[index];
      if (access.write || access.cycle <= sent_end || access.cycle > claim || claim - access.cycle > 3) continue;
      foreach (bottom_ram[region]) begin
        if (access.ram == bottom_ram[region] &&
            !(access.ram == bottom_ram[ClaimRegion] && access.addr == ErrorWord)) begin
          others_late++;
        end
      end
    end

    stored = sum_lanes(victim.stored_bottoms, 0, NumRegions - 1);
    delivered = sum_lanes(victim.delivered, 0, NumRegions - 1);
    unprocessed = int'(victim.end_record.bottoms_unprocessed);
    counted = int'(victim.end_record.store_double);
    $display("tb: %s: claim %0d cycles after the base, %0d reads before it (first at %0d, planted word at %0d), stored %0d, delivered %0d, bottoms_unprocessed %0d, store_double %0d, single events %0d, double events %0d",
             victim.name, claim - base, any_reads, schedule.first_read, schedule.word_read, stored, delivered,
             unprocessed, counted, store_single_sum, store_double_sum);

    if (reads_after != 0) begin
      fail($sformatf("%s: %0d reads of the victim's RAMs within %0d cycles after the claim", victim.name, reads_after,
                     HoldCheck));
    end
    if (word_reads > 1) fail($sformatf("%s: the planted word was read %0d times", victim.name, word_reads));
    if (victim.end_record.window_dropped != '0) fail($sformatf("%s: window_dropped %0d", victim.name,
                                                              victim.end_record.window_dropped));

    // Every read of the planted word counts its error once, and a read that did not reach the RAM none
    case (kind)
      ErrorNone: begin
        if (counted != 0 || store_single_sum != 0 || store_double_sum != 0) begin
          fail($sformatf("%s: errors counted with none planted", victim.name));
        end
      end
      ErrorSingle: begin
        if (store_single_sum != word_reads || store_double_sum != 0 || counted != 0) begin
          fail($sformatf("%s: %0d single and %0d double events, store_double %0d, for %0d reads of a word with a single error",
                         victim.name, store_single_sum, store_double_sum, counted, word_reads));
        end
      end
      default: begin
        if (counted != word_reads || store_double_sum != word_reads || store_single_sum != 0) begin
          fail($sformatf("%s: store_double %0d, %0d double and %0d single events, for %0d reads of a word with a double error",
                         victim.name, counted, store_double_sum, store_single_sum, word_reads));
        end
        if (victim.seen[ClaimRegion][ErrorWord]) begin
          fail($sformatf("%s: the bottom cluster read with a double error was offered", victim.name));
        end
      end
    endcase

    // A dropped bottom counts as processed, one in flight at the abort does not
    later_delivered = 1'b0;
    for (int position = ErrorWord + 1; position < victim.seen[ClaimRegion].size(); position++) begin
      if (victim.seen[ClaimRegion][position]) later_delivered = 1'b1;
    end
    dropped = stored - delivered - unprocessed;
    if (kind == ErrorDouble && word_reads == 1) begin
      if (dropped < 0 || dropped > 1 || (later_delivered && dropped != 1)) begin
        fail($sformatf("%s: %0d stored = %0d delivered + %0d unprocessed + %0d dropped, expected 1 dropped%s",
                       victim.name, stored, delivered, unprocessed, dropped,
                       later_delivered ? "" : " or none"));
      end
    end else if (dropped != 0) begin
      fail($sformatf("%s: %0d stored, %0d delivered, %0d unprocessed", victim.name, stored, delivered, unprocessed));
    end
    if (any_reads == 0 && delivered != 0) begin
      fail($sformatf("%s: %0d bottoms offered with no read before the claim", victim.name, delivered));
    end

    // Note the cases that the review named
    if (delay != CalibrationDelay && calibration.valid) begin
      if (claim - base == calibration.first_read - 3) begin
        start_cycle_claims++;
        $display("tb: %s: claim in the cycle in which the sequencer decides the start", victim.name);
        if (any_reads != 0) fail($sformatf("%s: %0d reads reached the store after a claim at the start",
                                           victim.name, any_reads));
      end
      if (kind != ErrorNone && claim - base == calibration.word_read && word_reads == 0) begin
        displaced[int'(kind)]++;
        $display("tb: %s: the claim write displaced the read of the planted word", victim.name);
      end
      if (kind == ErrorDouble && word_reads == 1 && claim - claim_lane_read <= 6 && others_late > 0) begin
        double_in_flight++;
        $display("tb: %s: abort %0d cycles after the double error read, %0d other bottom reads in flight",
                 victim.name, claim - claim_lane_read, others_late);
      end
    end
  endtask

  initial begin
    schedule_t schedule;
    bench_start("correlation read events test");
    run_normal("warm_up", 10);
    store_errors_planted = 1'b1;

    // Read schedule of an undisturbed victim
    run_trial(ErrorNone, CalibrationDelay, calibration);
    $display("tb: undisturbed victim: first read %0d cycles after the base, planted word read at %0d",
             calibration.first_read, calibration.word_read);
    if (calibration.first_read < 0 || calibration.word_read < 0) fail("the calibration victim read nothing");

    for (int kind = 0; kind < 3; kind++) begin
      for (int delay = DelayFirst; delay <= DelayLast; delay++) run_trial(error_e'(kind), delay, schedule);
    end

    $display("tb: %0d claims in the start cycle, displaced reads %0d single and %0d double, %0d aborts after a double error with reads in flight",
             start_cycle_claims, displaced[ErrorSingle], displaced[ErrorDouble], double_in_flight);
    if (start_cycle_claims == 0) fail("no claim fell in the start cycle");
    if (displaced[ErrorSingle] == 0 || displaced[ErrorDouble] == 0) fail("no claim displaced the read of the planted word");
    if (double_in_flight == 0) fail("no abort met a double error read with other reads in flight");
    store_errors_planted = 1'b0;
    run_normal("after_trials", 20);
    bench_finish();
  end

endmodule
