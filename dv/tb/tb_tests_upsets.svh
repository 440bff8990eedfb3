// Upset and SRAM flip test cases, included in module tb

  // Shuffle upset targets from the testbench's own stream
  function automatic void shuffle_upset_targets(ref int targets[$]);
    for (int index = targets.size() - 1; index > 0; index--) begin
      int other;
      int held;
      other = int'(random_range(StreamUpset, index));
      held = targets[index];
      targets[index] = targets[other];
      targets[other] = held;
    end
  endfunction

  // One upset in every triplicated register under traffic, each seen to advance CNT_SEU
  task automatic test_seu_every_register();
    int targets[$];
    int done;
    int seu_count;
    int seen_count;
    int stride;

    if (!$value$plusargs("seu_stride=%d", stride)) stride = 1;
    bring_up();

    // Take every register, or every n-th by rank for a shorter run
    foreach (seu_paths[index]) begin
      if (seu_rank(seu_paths[index]) % stride == 0) targets.push_back(seu_rank(seu_paths[index]));
    end
    $display("tb: %0d of %0d triplicated registers take one upset", targets.size(), seu_registered);
    if (targets.size() == 0) fail("no triplicated register found");

    shuffle_upset_targets(targets);

    // Flip one bit of one copy of each in turn, and read CNT_SEU after each, which must have moved
    i2c.reg_read(RegCntSeu, seen_count);
    done = 0;
    fork
      begin
        while (!done) begin
          int handle;
          handle = gen_crossing(60, 15, 15, 4, 120);
          hits.run_crossing(handle, xing_defaults(640));
        end
      end
      begin
        foreach (targets[index]) begin
          int seen_before;
          repeat (random_range(StreamUpset, 40, 12)) @(posedge clk);
          seen_before = seu_done;
          seu_target = targets[index];
          seu_copy = int'(random_range(StreamUpset, 2));
          seu_bit = int'(random_range(StreamUpset, 1023));
          ->seu_fire;
          while (seu_done == seen_before) @(posedge clk);
          repeat (8) @(posedge clk);
          i2c.reg_read(RegCntSeu, seu_count);
          if (seu_count == seen_count) fail($sformatf("CNT_SEU did not count the upset in %s", seu_last_path));
          seen_count = seu_count;
          if (index % 50 == 49) $display("tb: %0d upsets injected and counted", index + 1);
        end
        done = 1;
      end
    join
    sb.drain();
    $display("tb: CNT_SEU = %0d after %0d upsets", seen_count, targets.size());
    sb.check_reject_counters();
  endtask

  // Upsets in every queue pointer and credit counter under traffic
  task automatic test_seu_flow_control();
    string groups[$] = '{"u_table.g_lane", "u_packer.u_pack.u_word_queue", "u_packer.u_pack.u_end_queue",
                         "u_body_fifo", "u_merger.u_output.u_out_fifo", "u_bottom_credit", "u_top_credit",
                         "u_out_queue"};
    int targets[$];
    string target_paths[$];
    int rounds;
    int done;
    int seu_count;

    if (!$value$plusargs("seu_rounds=%d", rounds)) rounds = 2;
    bring_up();

    // Collect the queue pointers and credits among the triplicated registers, by the rank of
    // their paths, since each simulator registers the injectors in its own order
    foreach (seu_paths[index]) begin
      if (text_contains(seu_paths[index], ".u_pointers.") ||
          text_contains(seu_paths[index], "_credit.")) begin
        targets.push_back(seu_rank(seu_paths[index]));
        target_paths.push_back(seu_paths[index]);
      end
    end
    targets.sort();
    $display("tb: %0d of %0d triplicated registers hold queue pointers or credits", targets.size(),
             seu_registered);
    foreach (groups[group]) begin
      int members = 0;
      foreach (target_paths[index]) begin
        if (text_contains(target_paths[index], groups[group])) members++;
      end
      $display("tb: %0d of them in %s", members, groups[group]);
      if (members == 0) fail($sformatf("no triplicated queue pointer or credit in %s", groups[group]));
    end

    // Flip one bit of one copy of each, in random order, while crossings run back to back
    done = 0;
    fork
      begin
        while (!done) begin
          int handle;
          handle = gen_crossing(60, 15, 15, 4, 120);
          hits.run_crossing(handle, xing_defaults(640));
        end
      end
      begin
        for (int round = 0; round < rounds; round++) begin
          shuffle_upset_targets(targets);
          foreach (targets[index]) begin
            int seen_before;
            repeat (random_range(StreamUpset, 60, 10)) @(posedge clk);
            seen_before = seu_done;
            seu_target = targets[index];
            seu_copy = int'(random_range(StreamUpset, 2));
            seu_bit = int'(random_range(StreamUpset, 1023));
            ->seu_fire;
            while (seu_done == seen_before) @(posedge clk);
          end
          $display("tb: round %0d, %0d upsets injected, last %s", round + 1, targets.size(), seu_last_path);
        end
        done = 1;
      end
    join
    sb.drain();
    i2c.reg_read(RegCntSeu, seu_count);
    $display("tb: CNT_SEU = %0d after %0d upsets", seu_count, rounds * targets.size());
    if (seu_count < rounds * targets.size()) fail("CNT_SEU counted fewer cycles than upsets");
    sb.check_reject_counters();
  endtask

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
    int           skipped_rings;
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

    // Sort the RAMs by kind, so that every kind gets an eighth of the flips. The trigger rings are
    // read only for a triggered crossing, which this test sends none of; trigger_ring_errors plants
    // their errors instead.
    foreach (ram_paths[index]) begin
      int depth;
      int width;
      int kind;
      string path;
      void'($sscanf(ram_paths[index], "%d x %d %s", depth, width, path));
      if (contains(path, "u_trigger.")) begin
        skipped_rings++;
        continue;
      end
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
    $display("tb: %0d trigger ring RAMs left out", skipped_rings);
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

  task automatic run_upset_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "seu_every_register": test_seu_every_register();
      "seu_flow_control": test_seu_flow_control();
      "sram_double_flips": test_sram_double_flips();
      "store_double_uncounted": test_store_double_uncounted();
      default: found = 1'b0;
    endcase
  endtask
