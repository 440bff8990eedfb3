// Crossing slot reuse cases, included in module tb

  localparam int SlotPeriod = 640;
  localparam int SlotCount = 4;
  localparam int SlotBacklog = 2;
  localparam int SlotKinds = 5;
  localparam int SlotOverload = 4;

  // Header flag bits of every stub frame by crossing number
  logic [5:0] slot_header_flags[int];
  int         slot_header_seen[int];
  bit         slot_header_watch = 1'b0;

  task automatic watch_slot_headers();
    while (slot_header_watch) begin
      @(negedge clk);
      if (rst_n === 1'b1 && out_ctrl === 1'b1 && out_data[31:28] == 4'h1 && out_data[27:24] == 4'h0) begin
        slot_header_flags[int'(out_data[15:0])] = out_data[21:16];
        if (slot_header_seen.exists(int'(out_data[15:0]))) slot_header_seen[int'(out_data[15:0])]++;
        else slot_header_seen[int'(out_data[15:0])] = 1;
      end
    end
  endtask

  // Two full pairs per column in regions 0 to 3, each bottom with a second top that the table
  // rejects, spread to the end of the window
  function automatic int slot_pairs_crossing(input int index);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 2; col < 254; col++) begin
      for (int pair = 0; pair < 2; pair++) begin
        int row;
        row = (col * 7 + index * 3) % 120 + 128 * pair;
        hm_gen_pixel(0, col, row, 20, 6);
        hm_gen_pixel(1, col, row, 20, 6);
        hm_gen_pixel(1, col, row + 2, 23, 6);
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 510));
    return handle;
  endfunction

  // Two full pairs per column across every region, more than the stub buffer holds
  function automatic int slot_overload_crossing(input int index);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 2; col < 510; col++) begin
      for (int pair = 0; pair < 2; pair++) begin
        int row;
        row = (col * 7 + index * 3) % 120 + 128 * pair;
        hm_gen_pixel(0, col, row, 20, 6);
        hm_gen_pixel(1, col, row, 20, 6);
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 510));
    return handle;
  endfunction

  // Heavy crossing of the given kind: paired columns, full bus rate, full edge columns, edge columns
  // in one-row clusters that overflow the open-cluster tables, or more pairs than the buffer holds
  function automatic int slot_heavy_crossing(input int kind, input int index, output string label);
    case (kind)
      0: begin
        label = "504 pairs in regions 0 to 3";
        return slot_pairs_crossing(index);
      end
      1: begin
        label = "512 hits on every bus";
        return gen_crossing(60, 20, 20, 6, 0, 512, 512);
      end
      2: begin
        label = "one full column a side at every boundary";
        return edge_columns_stubs_crossing();
      end
      3: begin
        label = "edge columns in one-row clusters";
        return split_edge_columns_crossing(2 * (index % 2));
      end
      default: begin
        label = "1,016 pairs in every region";
        return slot_overload_crossing(index);
      end
    endcase
  endfunction

  // Heavy real starts every 642 cycles with WD_PERIOD 640, WD_TOLERANCE 0 and WD_GUARD 0, so the
  // watchdog inserts an empty crossing 641 cycles after each one and the next real start opens a
  // crossing of its own one cycle later. Two crossings then start every 642 cycles and a slot is
  // taken again 1,284 cycles after it was last taken. A real start in the cycle of the insertion
  // after the last crossing of each kind moves the heavy crossings to the other slots. The first
  // overloaded crossings, which come last, are 641 cycles apart with no insertion, so their full
  // frames put the output behind before the late starts begin.
  task automatic test_late_starts_slot_reuse();
    int     rounds;
    int     numbers[$];
    bit     inserted[$];
    longint starts[$];
    int     first;
    int     reuse_min;
    longint behind_max;
    int     behind_number;
    longint lag_max;
    int     retaken_late;
    int     inserted_count;
    int     addrs[$];
    string  names[$];

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    addrs = {RegCntWatchdog, RegCntLateStart, RegCntIdMismatch, RegCntFrames, RegCntClusterTableFull};
    names = {"CNT_WATCHDOG", "CNT_LATE_START", "CNT_ID_MISMATCH", "CNT_FRAMES", "CNT_CLUSTER_TABLE_FULL"};

    bring_up();
    i2c.reg_write(RegStubLimit, 1024);
    i2c.reg_write(RegBendWindow, 1);
    burst_write(RegWdPeriod, '{SlotPeriod, 0, 0});
    set_control(1'b1, 1'b1);
    edge_trailers_start();
    slot_header_flags.delete();
    slot_header_seen.delete();
    slot_header_watch = 1'b1;
    fork
      watch_slot_headers();
    join_none
    first = hm_counter();

    // Run the pattern, each kind for a round of heavy crossings
    for (int kind = 0; kind < SlotKinds; kind++) begin
      int count;

      // Overloaded crossings at 641 cycles build a backlog on the output before the late starts
      count = kind == SlotOverload ? rounds + SlotBacklog : rounds;
      for (int index = 0; index < count; index++) begin
        int         handle;
        string      label;
        xing_opts_t opts;

        // Let a full stub buffer or a cut frame truncate any crossing, because under late starts
        // every slot is taken again 1,284 cycles after it was last taken
        hm_set_buffer_loose(1);
        handle = slot_heavy_crossing(kind, index, label);
        $display("tb: crossing %0d: real start, %s, %0d words", hm_counter(), label, hm_xing_total(handle));
        numbers.push_back(hm_counter());
        inserted.push_back(1'b0);
        hits.run_crossing(handle, xing_defaults(SlotPeriod + 1));
        starts.push_back(last_start_cycle);

        // Let the watchdog insert a start, except after the backlog crossings and the last of each kind
        if (index < count - 1 && !(kind == SlotOverload && index < SlotBacklog)) begin
          $display("tb: crossing %0d: inserted by the watchdog", hm_counter());
          numbers.push_back(hm_counter());
          inserted.push_back(1'b1);
          opts = xing_defaults(1);
          opts.send_start = 1'b0;
          opts.inserted = 1'b1;
          hits.run_crossing(hm_xing_new(), opts);
          starts.push_back(last_start_cycle);
        end else begin
          $display("tb: next real start in the cycle of the insertion");
        end
      end
    end

    // Turn the watchdog off under starts that beat it, then drain
    random_with_write(3, SlotPeriod + 1, RegControl, 1);
    hm_set_buffer_loose(0);
    sb.drain(40000);
    @(negedge clk);
    slot_header_watch = 1'b0;
    edge_trailers_report(1'b0);

    // One stub frame for every crossing, in crossing order, with the inserted flag on the inserted ones
    if (seen_trailers.size() != numbers.size() + 3) begin
      fail($sformatf("%0d stub frames seen, expected %0d", seen_trailers.size(), numbers.size() + 3));
    end
    foreach (seen_trailers[index]) begin
      if (seen_trailers[index].number != first + index) begin
        fail($sformatf("stub frame %0d carries crossing %0d, expected %0d", index, seen_trailers[index].number,
                       first + index));
      end
    end
    foreach (numbers[index]) begin
      if (!slot_header_flags.exists(numbers[index])) begin
        fail($sformatf("no stub frame header for crossing %0d", numbers[index]));
      end else if (slot_header_seen[numbers[index]] != 1) begin
        fail($sformatf("%0d stub frame headers for crossing %0d", slot_header_seen[numbers[index]],
                       numbers[index]));
      end else if (slot_header_flags[numbers[index]][2] != inserted[index] ||
                   slot_header_flags[numbers[index]][1] != 1'b0 ||
                   slot_header_flags[numbers[index]][0] != 1'b0 ||
                   slot_header_flags[numbers[index]][3] != 1'b0) begin
        fail($sformatf("crossing %0d: header flags 0x%02h, expected inserted %0d and no late, resync or id_mismatch",
                       numbers[index], slot_header_flags[numbers[index]], inserted[index]));
      end
    end

    // Measure slot reuse against the last trailer word of the crossing that held the slot
    reuse_min = 0;
    behind_max = 0;
    behind_number = -1;
    lag_max = 0;
    retaken_late = 0;
    inserted_count = 0;
    for (int index = 0; index < numbers.size(); index++) begin
      longint behind;
      if (!edge_end_cycle.exists(numbers[index])) continue;
      if (edge_end_cycle[numbers[index]] - starts[index] > lag_max) lag_max = edge_end_cycle[numbers[index]] - starts[index];
      if (index + SlotCount >= numbers.size()) continue;
      if (reuse_min == 0 || starts[index + SlotCount] - starts[index] < reuse_min) begin
        reuse_min = int'(starts[index + SlotCount] - starts[index]);
      end
      behind = edge_end_cycle[numbers[index]] - starts[index + SlotCount];
      if (behind_number < 0 || behind > behind_max) begin
        behind_max = behind;
        behind_number = numbers[index];
      end
      if (behind >= 0) begin
        retaken_late++;
        $display("tb: crossing %0d: slot taken again by crossing %0d %0d cycles before its last trailer word",
                 numbers[index], numbers[index + SlotCount], behind);
      end
    end
    foreach (inserted[index]) inserted_count += int'(inserted[index]);
    $display("tb: %0d crossings, %0d inserted, shortest slot reuse %0d cycles, start to last trailer word at most %0d cycles",
             numbers.size(), inserted_count, reuse_min, lag_max);
    $display("tb: last trailer word at most %0d cycles %s the slot was taken again (crossing %0d), %0d slots taken again before their trailer left",
             behind_max < 0 ? -behind_max : behind_max, behind_max < 0 ? "before" : "after", behind_number,
             retaken_late);

    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks("late_starts_slot_reuse");
    $display("tb: %0d frames truncated by a full stub buffer", hm_buffer_truncated_frames());
    $display("tb: most stubs passed in one crossing: %0d, latency max %0d cycles", hm_passed_max(), hm_latency_max());
  endtask

  task automatic run_slot_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "late_starts_slot_reuse": test_late_starts_slot_reuse();
      default: found = 1'b0;
    endcase
  endtask
