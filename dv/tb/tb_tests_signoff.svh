// SRAM double flip, store buffer, auto-mask clear and histogram clear cases, included in module tb

  import "DPI-C" function void hm_flip_mode(input int on);
  import "DPI-C" function int hm_flip_note(input int kind, input longint cycle);
  import "DPI-C" function void hm_flip_repaired(input int index, input longint cycle);
  import "DPI-C" function void hm_flip_mask_empty(input int on);
  import "DPI-C" function int hm_flip_frames(input int kind);
  import "DPI-C" function int hm_flip_excused();
  import "DPI-C" function longint hm_flip_field_sum(input int index);

  // Kinds of SRAM, in the order of the model's flip kinds
  localparam int FlipMask = 0;
  localparam int FlipFragment = 1;
  localparam int FlipStore = 2;
  localparam int FlipTable = 3;
  localparam int FlipStubBuffer = 4;
  localparam int FlipQueue = 5;
  localparam int FlipEdge = 6;
  localparam int FlipSpy = 7;
  localparam int FlipKinds = 8;

  localparam int FieldStoreDouble = 23;
  localparam int FieldTableDouble = 29;

  typedef struct {
    int ram;
    int word;
    int first_bit;
    int second_bit;
    int wait_cycles;
    bit on_access;
  } double_flip_t;

  // Cycles to wait for the next access: the stub buffer, the fragment stores, the edge-column stores
  // and the body queues are used in bursts
  localparam int FlipAccessWait = 64;
  localparam int FlipAccessWaitLong = 700;

  // A mask or table word is never rewritten, so its pair is flipped back after two crossings, which
  // keeps most frames under the exact check in a long run
  localparam int FlipRepairDelay = 1300;

  typedef struct {
    int     ram;
    int     word;
    logic [511:0] mask;
    longint due;
    int     note;
  } flip_repair_t;

  function automatic int sram_kind(input string path);
    if (contains(path, "u_mask.")) return FlipMask;
    if (contains(path, "_store.u_ram")) return FlipFragment;
    if (contains(path, "g_store[")) return FlipStore;
    if (contains(path, "u_table.")) return FlipTable;
    if (contains(path, "u_packer.")) return FlipStubBuffer;
    if (contains(path, "u_body_fifo.")) return FlipQueue;
    if (contains(path, "u_edges.")) return FlipEdge;
    if (contains(path, "u_spy.")) return FlipSpy;
    return -1;
  endfunction

  // Random traffic with 24 pixels on each side of every bus boundary in both layers. The first
  // column of a bus leaves the clusterer early and the last column late, so the mergers keep more
  // fragments than their write path holds and read them back from the stores.
  function automatic int flip_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int boundary = 1; boundary < 8; boundary++) begin
      for (int index = 0; index < 24; index++) begin
        int row;
        row = 10 * index + hm_gen_random(6);
        for (int layer = 0; layer < 2; layer++) begin
          hm_gen_pixel(layer, 64 * boundary - 1, row, 40, 6);
          hm_gen_pixel(layer, 64 * boundary, row, 40, 6);
        end
      end
    end
    void'(gen_keep(handle, 60, 15, 15, 4, 120));
    return handle;
  endfunction

  // Two flips in each of many random words of every kind of SRAM, under traffic with the spy on.
  // Every frame must equal the model's, or carry the double-error flag of a kind whose flip could
  // reach its crossing, with only the fields after that stage changed.
  task automatic test_sram_double_flips();
    string        paths[$];
    int           depths[$];
    int           widths[$];
    int           by_kind[FlipKinds][$];
    double_flip_t flips[$];
    bit           used[string];
    flip_repair_t repairs[$];
    int           repaired;
    int           count;
    int           crossings;
    int           planted[FlipKinds];
    int           withdrawn[FlipKinds];
    int           done;
    int           value;
    int           counted[FlipKinds];
    int           detected;
    string        kind_names[FlipKinds] = '{"mask", "fragment store", "cluster store", "table",
                                            "stub buffer", "body queue", "edge store", "spy buffer"};
    int           double_addrs[FlipKinds] = '{RegCntMaskDouble, RegCntFragDouble, RegCntStoreDouble,
                                              RegCntTableDouble, RegCntStubBufferDouble, RegCntQueueDouble,
                                              RegCntEdgeDouble, RegCntSpyDouble};
    int           single_addrs[$] = {RegCntMaskSingle, RegCntFragSingle, RegCntStoreSingle, RegCntTableSingle,
                                     RegCntStubBufferSingle, RegCntQueueSingle, RegCntEdgeSingle, 'h083C,
                                     RegCntScrubSingle};
    string        single_names[$] = {"CNT_MASK_SINGLE", "CNT_FRAG_SINGLE", "CNT_STORE_SINGLE", "CNT_TABLE_SINGLE",
                                     "CNT_STUB_BUFFER_SINGLE", "CNT_QUEUE_SINGLE", "CNT_EDGE_SINGLE",
                                     "CNT_SPY_SINGLE", "CNT_SCRUB_SINGLE"};
    // A flip at the next access may land in any RAM of its kind, so its bits fit the narrowest one
    string        kind_paths[FlipKinds] = '{"u_mask.", "_store.u_ram", "g_store[", "u_table.", "u_packer.",
                                            "u_body_fifo.", "u_edges.", "u_spy."};
    int           access_width[FlipKinds] = '{22, 78, 48, 72, 156, 94, 63, 39};

    if (!$value$plusargs("flips=%d", count)) count = 300;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 10;

    // Sort the RAMs by kind, so that every kind gets an eighth of the flips
    foreach (ram_paths[index]) begin
      int depth;
      int width;
      int kind;
      string path;
      void'($sscanf(ram_paths[index], "%d x %d %s", depth, width, path));
      kind = sram_kind(path);
      if (kind < 0) begin
        fail($sformatf("RAM %s is of no known kind", path));
        continue;
      end
      if (width < access_width[kind]) begin
        fail($sformatf("RAM %s is %0d bits wide, narrower than the %0d bits flipped at an access of its kind",
                       path, width, access_width[kind]));
      end
      by_kind[kind].push_back(paths.size());
      paths.push_back(path);
      depths.push_back(depth);
      widths.push_back(width);
    end
    foreach (by_kind[kind]) begin
      $display("tb: %0d %s RAMs", by_kind[kind].size(), kind_names[kind]);
      if (by_kind[kind].size() == 0) fail($sformatf("no %s RAM registered", kind_names[kind]));
    end

    // Draw every flip before the traffic. Half of the words are among the first 32 of a RAM, where
    // the stores and the spy buffer hold a crossing's words, and half of the flips into those RAMs land
    // in the next word written instead. Flips into the stub buffer land in the next word read.
    while (flips.size() < count) begin
      double_flip_t flip;
      int kind;
      int width;
      kind = hm_gen_random(FlipKinds);
      if (by_kind[kind].size() == 0) break;
      flip.ram = by_kind[kind][hm_gen_random(by_kind[kind].size())];
      flip.word = hm_gen_random(flips.size() % 2 == 0 ? depths[flip.ram] : 32);
      flip.on_access = kind == FlipStubBuffer || (kind != FlipMask && kind != FlipTable && hm_gen_random(2) == 1);
      width = flip.on_access ? access_width[kind] : widths[flip.ram];
      flip.first_bit = hm_gen_random(width);
      // Half of the pairs are neighbouring bits, as in a multiple-cell upset
      if (hm_gen_random(2) == 1) flip.second_bit = (flip.first_bit + 1) % width;
      else flip.second_bit = (flip.first_bit + 1 + hm_gen_random(width - 1)) % width;
      flip.wait_cycles = 8 + hm_gen_random(24);
      flips.push_back(flip);
    end

    options_to_model();
    bring_up();
    i2c.reg_write(RegDefaultDecision, 'hD);
    spy_setup(1'b1, 0, 3, 0);
    hm_spy_allow_double(1);
    hm_flip_mode(1);
    hm_flip_mask_empty(1);
    hm_require_exact(1);
    foreach (planted[kind]) begin
      planted[kind] = 0;
      withdrawn[kind] = 0;
    end
    repaired = 0;
    done = 0;
    fork
      begin
        for (int index = 0; index < crossings; index++) begin
          hits.run_crossing(flip_crossing(), xing_defaults(640));
        end
        done = 1;
      end
      begin
        ram_verbose = 1'b0;
        foreach (flips[index]) begin
          int kind;
          int note;
          longint at;
          logic [511:0] mask;
          if (done) break;
          repeat (flips[index].wait_cycles) @(posedge clk);

          // Flip back the mask and table pairs that are due
          while (repairs.size() > 0 && repairs[0].due <= cycle) begin
            flip_repair_t repair;
            repair = repairs.pop_front();
            ram_error(paths[repair.ram], depths[repair.ram], widths[repair.ram], repair.word, repair.mask);
            if (ram_applied != 1) fail($sformatf("repair of word %0d of %s not applied", repair.word, paths[repair.ram]));
            hm_flip_repaired(repair.note, cycle);
            used.delete({paths[repair.ram], $sformatf(":%0d", repair.word)});
            repaired++;
          end

          kind = sram_kind(paths[flips[index].ram]);
          mask = (512'(1) << flips[index].first_bit) | (512'(1) << flips[index].second_bit);
          if (flips[index].on_access) begin
            // Flip the next word written, which a crossing will read later, or in the stub buffer the
            // next word read for sending, whose stubs may have been rewritten one by one. Every such
            // word was written since the last pair that it could hold, and a request that sees no
            // access in time is withdrawn.
            ram_error(kind_paths[kind], 0, 0, -1, mask, kind == FlipStubBuffer ? RamFlipBeforeRead :
                      RamFlipAfterWrite, 1);
            for (int waited = 0; ram_applied == 0; waited++) begin
              if (waited == (kind == FlipStubBuffer || kind == FlipFragment || kind == FlipQueue ||
                             kind == FlipEdge ?
                             FlipAccessWaitLong : FlipAccessWait)) begin
                break;
              end
              @(negedge clk);
            end
            if (ram_applied == 0) begin
              ram_cancel();
              withdrawn[kind]++;
              continue;
            end
          end else begin
            // A second pair in one word could make a code word, beyond what SECDED detects
            if (used.exists({paths[flips[index].ram], $sformatf(":%0d", flips[index].word)})) continue;
            ram_error(paths[flips[index].ram], depths[flips[index].ram], widths[flips[index].ram],
                      flips[index].word, mask);
          end
          at = cycle;
          if (ram_applied != 1) begin
            fail($sformatf("flip in word %0d of %s reached %0d RAMs", flips[index].word,
                           paths[flips[index].ram], ram_applied));
          end
          used[{ram_last_path, $sformatf(":%0d", ram_last_index)}] = 1'b1;
          note = kind < FlipSpy ? hm_flip_note(kind, at) : -1;
          if (kind == FlipMask || kind == FlipTable) begin
            flip_repair_t repair;
            repair.ram = flips[index].ram;
            repair.word = flips[index].word;
            repair.mask = mask;
            repair.due = at + FlipRepairDelay;
            repair.note = note;
            repairs.push_back(repair);
          end
          planted[kind]++;
          $display("tb: cycle %0d: bits %0d and %0d of word %0d flipped in %s%s", at, flips[index].first_bit,
                   flips[index].second_bit, ram_last_index, ram_last_path,
                   flips[index].on_access ? " at an access" : "");
        end
        ram_verbose = 1'b1;
      end
    join
    spy_drain();
    $display("tb: %0d mask and table pairs flipped back", repaired);

    // Each flagged frame must have advanced the counter of its kind, and the table and store fields
    // count exactly the words that their counters count
    detected = 0;
    foreach (counted[kind]) begin
      int flagged;
      i2c.reg_read(double_addrs[kind], counted[kind]);
      flagged = kind == FlipSpy ? hm_spy_double_segments() : hm_flip_frames(kind);
      detected += counted[kind];
      $display("tb: %s: %0d double flips (%0d withdrawn), %0d frames or segments flagged, double-error counter %0d",
               kind_names[kind], planted[kind], withdrawn[kind], flagged, counted[kind]);
      if (counted[kind] < flagged) begin
        fail($sformatf("%0d %s frames flagged, but the double-error counter counts %0d", flagged,
                       kind_names[kind], counted[kind]));
      end
      if (planted[kind] == 0 && (flagged > 0 || counted[kind] > 0)) begin
        fail($sformatf("%s double errors seen without a flip", kind_names[kind]));
      end
    end
    if (longint'(counted[FlipTable]) != hm_flip_field_sum(FieldTableDouble)) begin
      fail($sformatf("CNT_TABLE_DOUBLE = %0d, the trailers' table_double add up to %0d", counted[FlipTable],
                     hm_flip_field_sum(FieldTableDouble)));
    end
    if (longint'(counted[FlipStore]) != hm_flip_field_sum(FieldStoreDouble)) begin
      fail($sformatf("CNT_STORE_DOUBLE = %0d, the trailers' store_double add up to %0d", counted[FlipStore],
                     hm_flip_field_sum(FieldStoreDouble)));
    end
    // Pairs that fall in two stub codes of a buffer word, or that a read never reaches, count as
    // corrected words or not at all
    foreach (single_addrs[index]) begin
      i2c.reg_read(single_addrs[index], value);
      $display("tb: %s = %0d", single_names[index], value);
    end
    i2c.reg_read(RegCntScrubDouble, value);
    $display("tb: CNT_SCRUB_DOUBLE = %0d", value);
    detected += value;
    $display("tb: %0d frames carried a double-error flag and were checked up to the stage hit",
             hm_flip_excused());
    if (detected == 0) fail("no double flip was detected");
    report_checks("sram_double_flips");
    sb.check_reject_counters();
  endtask

  // A double flip in the store word of a top cluster at the right edge of region 3, read by the lane
  // of region 4 only. The model is told of the flip as the random test tells it, not of its effect,
  // so the frame must equal the model's or carry store_double.
  task automatic test_store_double_uncounted();
    bit bottoms[2][2] = '{'{1'b1, 1'b1}, '{1'b0, 1'b1}};
    int value;

    bring_up();
    i2c.reg_write(RegRowTolerance, 8);
    hits.run_crossing(store_count_crossing(1'b1, 1'b1), xing_defaults(640));
    sb.drain();
    hm_flip_mode(1);
    for (int step = 0; step < 2; step++) begin
      $display("tb: double flip in the top word of region 3, bottoms in region 3 %0d and region 4 %0d",
               bottoms[step][0], bottoms[step][1]);
      ram_error("g_store[1].,g_region[3].", 256, 48, -1, (512'(1) << 6) | (512'(1) << 33), RamFlipAfterWrite, 1);
      fork
        hits.run_crossing(store_count_crossing(bottoms[step][0], bottoms[step][1]), xing_defaults(640));
        begin
          for (int waited = 0; waited < 640 && ram_applied == 0; waited++) @(negedge clk);
          void'(hm_flip_note(FlipStore, cycle));
        end
      join
      sb.drain();
      if (ram_applied != 1) fail("the store flip was not planted");
      i2c.reg_read(RegCntStoreDouble, value);
      $display("tb: CNT_STORE_DOUBLE = %0d", value);
    end
    sb.check_reject_counters();
  endtask

  // Store buffer taken at the end of a crossing without clusters

  // A crossing whose clusters are all out of time, so no layer stores one. A hit every four cycles
  // up to offset 476 keeps the window open against the idle close.
  function automatic int discarded_crossing();
    int handle;
    handle = hm_xing_new();
    for (int index = 0; index < 120; index++) begin
      int bus;
      bus = index % 8;
      for (int layer = 0; layer < 2; layer++) begin
        hm_xing_push(handle, layer * 8 + bus, 4 * index, hm_hit_word(bus * 64 + 4 * (index / 8), 10 + 100 * layer,
                                                                     200, 6));
      end
    end
    return handle;
  endfunction

  // A few in-time pairs, so both layers store clusters
  function automatic int light_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    void'(gen_keep(handle, 12, 0, 0, 0, 0, 0, 200));
    return handle;
  endfunction

  // Crossing A needs over 2,048 cycles in the packer, B stores clusters in the other buffer, and C
  // stores none, so C takes A's buffer when its window closes and stops A's correlation then. C's
  // window closes after 512 cycles, after 64 (a resync) or after its last out-of-time hit. An earlier
  // end must leave more of A's bottoms unprocessed.
  task automatic test_empty_crossing_abort();
    int         unprocessed[3];
    string      labels[3] = '{"empty, 512-cycle window", "empty, closed by a resync after 64 cycles",
                              "out-of-time clusters only, window open for 480 cycles"};
    int         first;

    bring_up_wide(8'hFF);
    i2c.reg_write(RegBendWindow, 15);
    i2c.reg_write(RegRowTolerance, 511);
    i2c.reg_write(RegIdleClose, 8);
    i2c.reg_write(RegStubLimit, AbortStubLimit);
    seen_trailers.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
    join_none

    for (int round = 0; round < 3; round++) begin
      int         handle;
      xing_opts_t opts;
      first = seen_trailers.size();
      $display("tb: round %0d: crossing C %s", round, labels[round]);
      handle = hm_xing_new();
      hm_gen_clear();
      void'(hm_gen_even_grid(4, 1, 40, 0, 1));
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
      hits.run_crossing(handle, xing_defaults(640));
      hits.run_crossing(light_crossing(), xing_defaults(640));
      opts = xing_defaults(640);
      if (round == 1) opts.resync_at = 64;
      hits.run_crossing(round == 2 ? discarded_crossing() : hm_xing_new(), opts);
      sb.drain(40000);
      @(negedge clk);
      if (seen_trailers.size() - first != 3) begin
        fail($sformatf("round %0d: %0d stub frames, expected 3", round, seen_trailers.size() - first));
        unprocessed[round] = 0;
        continue;
      end
      for (int index = first; index < first + 3; index++) begin
        int bottoms;
        int left;
        int passed;
        bottoms = seen_trailers[index].field[17];
        left = seen_trailers[index].field[25];
        passed = seen_trailers[index].field[26];
        $display("tb: frame %0d: %0d bottoms, %0d unprocessed, %0d passed, %0d emitted, flags 0x%04h",
                 seen_trailers[index].number, bottoms, left, passed, seen_trailers[index].field[27],
                 seen_trailers[index].field[30]);
        if (index == first) begin
          unprocessed[round] = left;
          if (left == 0) fail($sformatf("round %0d: crossing A was not aborted", round));
          if (left > bottoms) fail($sformatf("round %0d: more bottoms unprocessed than stored", round));
          if (passed != 2 * (bottoms - left)) begin
            fail($sformatf("round %0d: %0d stubs passed, expected two for each of the %0d compared bottoms",
                           round, passed, bottoms - left));
          end
        end else if (left != 0) begin
          fail($sformatf("round %0d: crossing %0d aborted, although no crossing took its buffer", round,
                         seen_trailers[index].number));
        end
      end
    end
    trailer_capture = 1'b0;

    $display("tb: bottoms of A left unprocessed: %0d, %0d and %0d", unprocessed[0], unprocessed[1],
             unprocessed[2]);
    if (unprocessed[2] >= unprocessed[1]) begin
      fail($sformatf("C with out-of-time clusters only, open for 480 cycles, left %0d bottoms unprocessed, %s %0d",
                     unprocessed[2], "not fewer than the resync after 64 cycles, so it took the buffer early:",
                     unprocessed[1]));
    end
    if (unprocessed[1] <= unprocessed[0]) begin
      fail($sformatf("C closed 448 cycles earlier left %0d bottoms unprocessed, not more than the %0d %s",
                     unprocessed[1], unprocessed[0], "of a full window, so C took no buffer at its end"));
    end

    // Normal traffic afterwards is exact again
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegRowTolerance, 4);
    i2c.reg_write(RegBendWindow, 8);
    hm_require_exact(1);
    run_random(2);
    sb.drain();
    report_checks("empty_crossing_abort");
    sb.check_reject_counters();
  endtask

  // Auto-mask clear whose outcome is free

  localparam int AutomaskProbeCol0 = 90;
  localparam int AutomaskProbeCol1 = 333;

  // One hit on a layer 0 pixel and one on a layer 1 pixel, neither of them an entry
  function automatic int automask_probe_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    hm_gen_pixel(0, AutomaskProbeCol0, 50, 30, 6);
    hm_gen_pixel(1, AutomaskProbeCol1, 60, 30, 6);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 100));
    return handle;
  endfunction

  // A clear written 0 to 7 cycles before a crossing start may apply before or after that crossing.
  // Before it, the probe pixels take a candidate slot each; after it, the clear frees them again.
  // The first trial starts the probe crossing once the model has taken the write, which fixes the
  // write's lead, and the others aim at the distances from 2 to 7 cycles. The model takes a crossing's
  // settings two cycles before its start, so it cannot place a write in those two cycles.
  task automatic test_automask_clear_free();
    int     seen_before;
    int     seen_after;
    int     trials;
    int     targets[6] = '{3, 1, 2, 4, 5, 6};
    longint write_lead;

    if (!$value$plusargs("trials=%d", trials)) trials = 6;
    bring_up();
    automask_setup(1'b1, 2, 2);
    hot_add(0, 70, 40);
    hot_add(1, 300, 100);
    seen_before = 0;
    seen_after = 0;
    write_lead = -1;

    for (int trial = 0; trial < trials; trial++) begin
      int     words[$];
      bit     acked;
      int     undecided;
      int     handle;
      longint write_begin;
      longint written;

      // Two crossings make the hot pixels entries
      am_run(2, 10, 20);
      sb.drain();
      am_check_run(RegAutomaskUsed0, 2, "entries before the clear");

      handle = automask_probe_crossing();
      undecided = hm_am_clear_undecided();
      write_begin = cycle;
      written = -1;
      fork
        i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
        begin
          while (hm_am_clear_pending() == 0) @(posedge clk);
          written = cycle;
        end
        begin
          if (write_lead < 0) wait (written >= 0);
          else repeat (write_lead + targets[trial % 6] - 3) @(posedge clk);
          hits.run_crossing(handle, xing_defaults(640));
        end
      join
      if (write_lead < 0) write_lead = written - write_begin;
      $display("tb: trial %0d: clear taken at cycle %0d, probe crossing started at cycle %0d", trial,
               written, last_start_cycle);
      if (hm_am_clear_undecided() != undecided + 1) begin
        fail($sformatf("trial %0d: the probe crossing did not start where the clear is free", trial));
      end
      sb.drain();

      // Both outcomes free every entry; only a clear applied first leaves the probes in their slots
      i2c.read(RegAutomaskUsed0, 4, words, acked);
      if (!acked || words.size() != 4) begin
        fail("auto-mask counts not read");
      end else begin
        $display("tb: trial %0d: AUTOMASK_USED %0d %0d, AUTOMASK_CANDIDATES %0d %0d", trial, words[0],
                 words[1], words[2], words[3]);
        if (words[0] == 0 && words[1] == 0 && words[2] == 1 && words[3] == 1) begin
          $display("tb: trial %0d: the clear applied before the probe crossing", trial);
          seen_before++;
        end else if (words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0) begin
          $display("tb: trial %0d: the clear applied after the probe crossing", trial);
          seen_after++;
        end else begin
          fail($sformatf("trial %0d: auto-mask counts fit neither allowed outcome of the clear", trial));
        end
      end

      // A second clear while idle brings the model and the design to the same state
      i2c.reg_write(RegAutomaskControl, AutomaskEnable | AutomaskClear);
      hits.idle_cycles(200);
      am_check_run(RegAutomaskControl, 8, "auto-mask registers after the second clear");
    end
    $display("tb: %0d trials saw the clear before the probe crossing, %0d after it", seen_before, seen_after);

    // The hot pixels qualify again and every frame stays equal to the model's
    am_run(3, 10, 20);
    sb.drain();
    am_check_run(RegAutomaskControl, 8, "auto-mask registers at the end");
    am_check_run(RegCntAutomask, 6, "auto-mask counters");
    sb.check_reject_counters();
  endtask

  // Histogram clear during a counted crossing

  typedef struct {
    int layer;
    int col;
    int hits;
    int offset;
  } hist_column_t;

  // Columns of one bus each: a bus adds a column's words when it moves to another column or the
  // window closes, so a column is in the bins after the clear when that happens after the clear
  task automatic test_hist_clear_counted();
    hist_column_t columns[$];
    int           expected[int];
    int           handle;
    int           reads[4][2] = '{'{0, 16}, '{128, 16}, '{512 + 256, 16}, '{512 + 296, 8}};
    longint       started;
    longint       write_begin;
    longint       write_end;
    int           write_cycles;
    int           value;
    int           mismatches;

    // Before the clear: bus 0 (columns 5, 6, 7), bus 2 (130, 131, 132) and layer 1 bus 4 (260, 261).
    // After it: bus 2 moves on to column 140, layer 1 bus 4 to column 300.
    columns = '{'{0, 5, 3, 10}, '{0, 6, 2, 30}, '{0, 7, 4, 50}, '{0, 130, 2, 10}, '{0, 131, 3, 30},
                '{0, 132, 2, 50}, '{0, 140, 3, 450}, '{1, 260, 2, 10}, '{1, 261, 3, 30},
                '{1, 300, 2, 450}};
    foreach (columns[index]) begin
      int bin;
      bin = columns[index].layer * 512 + columns[index].col;
      expected[bin] = 0;
    end
    foreach (columns[index]) begin
      int bin;
      int late;
      bin = columns[index].layer * 512 + columns[index].col;
      late = columns[index].col == 7 || columns[index].col == 132 || columns[index].col == 140 ||
             columns[index].col == 261 || columns[index].col == 300;
      if (late) expected[bin] = columns[index].hits;
    end

    options_to_model();
    bring_up();
    i2c.reg_write(RegHistControl, HistControlEnable);
    hits.run_crossing(hist_column_crossing(0), xing_defaults(640));
    hist_settle();

    // Time one write, so that the clear can be placed in the crossing's quiet middle
    write_begin = cycle;
    i2c.reg_write(RegHistControl, HistControlEnable);
    write_cycles = int'(cycle - write_begin);
    $display("tb: a register write takes %0d cycles", write_cycles);

    handle = hm_xing_new();
    foreach (columns[index]) begin
      for (int hit = 0; hit < columns[index].hits; hit++) begin
        int lane;
        lane = columns[index].layer * 8 + columns[index].col / 64;
        hm_xing_push(handle, lane, columns[index].offset + 4 * hit,
                     hm_hit_word(columns[index].col, 20 + 40 * hit, 60, 5));
      end
    end
    write_begin = cycle;
    fork
      begin
        i2c.reg_write(RegHistControl, HistControlEnable | HistControlClear);
        write_end = cycle;
      end
      begin
        hits.idle_cycles(write_cycles - 250);
        started = cycle + 2;
        hits.run_crossing(handle, xing_defaults(640));
      end
    join
    $display("tb: histogram clear ended %0d cycles after the start of the counted crossing",
             write_end - started);
    if (write_end - started < 150 || write_end - started > 400) begin
      fail("the histogram clear did not fall between the early and the late columns");
    end
    sb.drain();
    hist_wait_idle();

    // HIST_COUNT stays zero for the crossing, and the bins hold the words added after the clear
    i2c.reg_check(RegHistCount, 0, "HIST_COUNT after a clear inside a counted crossing");
    mismatches = 0;
    foreach (reads[group]) begin
      int words[$];
      bit acked;
      i2c.reg_write(RegHistAddr, reads[group][0]);
      i2c.read(RegHistData, reads[group][1], words, acked);
      if (!acked || words.size() != reads[group][1]) fail("histogram read not acknowledged");
      foreach (words[index]) begin
        int bin;
        int want;
        bin = reads[group][0] + index;
        want = expected.exists(bin) ? expected[bin] : 0;
        if (words[index] != want) begin
          mismatches++;
          fail($sformatf("bin %0d (layer %0d column %0d) reads %0d, expected %0d", bin, bin >> 9, bin & 511,
                         words[index], want));
        end
      end
    end
    $display("tb: %0d bins read after the clear, %0d mismatches", 56, mismatches);

    // The next counted crossing is the first one counted
    hits.run_crossing(light_crossing(), xing_defaults(640));
    sb.drain();
    hist_wait_idle();
    i2c.reg_check(RegHistCount, 1, "HIST_COUNT after the next counted crossing");
    i2c.reg_read(RegHistStatus, value);
    if (value != 0) fail($sformatf("HIST_STATUS = 0x%04h, expected 0", value));
    sb.check_reject_counters();
  endtask

  task automatic run_signoff_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "sram_double_flips": test_sram_double_flips();
      "store_double_uncounted": test_store_double_uncounted();
      "empty_crossing_abort": test_empty_crossing_abort();
      "automask_clear_free": test_automask_clear_free();
      "hist_clear_counted": test_hist_clear_counted();
      default: found = 1'b0;
    endcase
  endtask
