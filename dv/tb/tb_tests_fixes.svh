// Top-level tests of upsets in flow control, configuration writes during traffic and overload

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

  // Long time-correction bursts while crossings run back to back: no write is lost
  task automatic test_time_corr_burst();
    int walk[$];
    int offset[$];
    int seen[$];
    int done;
    bit acked;

    for (int index = 1; index < 32; index++) walk.push_back(index);
    for (int index = 0; index < 16; index++) offset.push_back((index * 5) % 7);
    bring_up();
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
        repeat (300) @(posedge clk);
        $display("tb: 31-word TIMEWALK0 burst starts at cycle %0d", cycle);
        burst_write(RegTimewalk0 + 1, walk);
        $display("tb: 16-word OFFSET1 burst starts at cycle %0d", cycle);
        burst_write(RegOffset0 + 64, offset);
        $display("tb: bursts end at cycle %0d", cycle);
        repeat (2000) @(posedge clk);
        done = 1;
      end
    join
    sb.drain();

    // Read every entry back as applied
    i2c.read(RegTimewalk0 + 1, walk.size(), seen, acked);
    if (!acked) fail("TIMEWALK0 read not acknowledged");
    foreach (walk[index]) begin
      if (seen[index] != walk[index]) begin
        fail($sformatf("TIMEWALK0[%0d] reads %0d, written %0d", index + 1, seen[index], walk[index]));
      end
    end
    i2c.read(RegOffset0 + 64, offset.size(), seen, acked);
    if (!acked) fail("OFFSET1 read not acknowledged");
    foreach (offset[index]) begin
      if (seen[index] != offset[index]) begin
        fail($sformatf("OFFSET1[%0d] reads %0d, written %0d", index, seen[index], offset[index]));
      end
    end
    $display("tb: %0d time-correction entries read back", walk.size() + offset.size());
    run_random(2);
    sb.drain();
  endtask

  // A watchdog limit lowered below the cycles already counted still inserts a start
  task automatic test_watchdog_lowered();
    int handle;
    xing_opts_t opts;

    bring_up();
    i2c.reg_write(RegWdPeriod, 3000);
    i2c.reg_write(RegWdTolerance, 100);
    set_control(1'b1, 1'b1);
    run_random(2, 640);

    // Lower the period about 2,000 cycles after the last start; the insert follows at once
    run_random(1, 1000);
    $display("tb: WD_PERIOD lowered to 640 at cycle %0d", cycle);
    i2c.reg_write(RegWdPeriod, 640);
    handle = gen_crossing(0, 0, 0, 0, 0);
    opts = xing_defaults(660);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(handle, opts);

    // Keep real starts inside the new limit, then disarm during traffic
    run_random(2, 640);
    random_with_write(3, 640, RegControl, 1);
    sb.drain();
    i2c.reg_check_model(RegCntWatchdog, "CNT_WATCHDOG");
  endtask

  // Full stub buffers on every crossing at minimum spacing with every crossing spied, so the output lags
  task automatic test_slot_reuse_overload();
    int crossings;

    if (!$value$plusargs("crossings=%d", crossings)) crossings = 8;
    options_to_model();
    bring_up();
    spy_setup(1'b1, 0, 3, 0);
    i2c.reg_write(RegStubLimit, 1024);
    i2c.reg_write(RegBendWindow, 1);
    hm_set_buffer_loose(1);
    for (int index = 0; index < crossings; index++) begin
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

      // Fill the spied bus to a whole capture
      for (int col = 192; col < 256; col++) begin
        for (int row = 250; row < 256; row++) hm_gen_pixel(0, col, row, 20, 6);
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    spy_drain();
    hm_set_buffer_loose(0);
    $display("tb: %0d overloaded crossings, %0d truncated by a full buffer", crossings,
             hm_buffer_truncated_frames());
    i2c.reg_write(RegStubLimit, 600);
    i2c.reg_write(RegBendWindow, 8);
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
  endtask

  // A crossing whose last 128 cycles fill boundary 4 of both layers with alternating rows, so that its
  // merge runs long after its end, followed at the minimum spacing by a crossing whose bus 4 closes a
  // cluster almost every cycle from its start. The first crossing must complete while those clusters
  // stream into the body queue of bus 4.
  task automatic test_body_queue_backlog();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    bring_up();
    hm_require_exact(1);
    for (int round = 0; round < rounds; round++) begin
      int dense;
      int early;
      // The top layer repeats a sparse part of each pattern, so that some bottoms form stubs while no
      // band of the correlator window overflows
      dense = hm_xing_new();
      for (int index = 0; index < 128; index++) begin
        push_hit(dense, 0, 384 + index, 255, 2 * index, 20, 5);
        if (index % 16 == 0) push_hit(dense, 1, 384 + index, 255, 2 * index, 20, 5);
      end
      for (int index = 0; index < 128; index++) begin
        push_hit(dense, 0, 384 + index, 256, 2 * index, 21, 5);
        if (index % 16 == 8) push_hit(dense, 1, 384 + index, 256, 2 * index, 21, 5);
      end
      early = hm_xing_new();
      for (int column = 0; column < 31; column++) begin
        for (int row = 0; row < 8; row++) begin
          push_hit(early, 0, 8 * column + row, 258 + 2 * column, 2 * row + round, 30, 4);
          if (column % 4 == 1 && row % 4 == 0) begin
            push_hit(early, 1, 8 * column + row, 258 + 2 * column, 2 * row + round, 30, 4);
          end
        end
      end
      $display("tb: round %0d: %0d words with dense boundary columns, then %0d words of small clusters",
               round, hm_xing_total(dense), hm_xing_total(early));
      hits.run_crossing(dense, xing_defaults(640));
      hits.run_crossing(early, xing_defaults(640));
    end
    run_random(1);
    sb.drain();
    sb.check_reject_counters();
    report_checks("body_queue_backlog");
  endtask

  // Body queue words

  localparam int QueueBus = 6;
  localparam int QueueGuard = 255;
  localparam int QueuePlantDelay = 60;
  localparam int QueuePlantWait = 300;
  // SRAM words that the queue must have held at once for the case to count as deep
  localparam int QueueDeepWords = 32;

  // An inserted crossing whose last 128 cycles fill boundary 4 of one layer with alternating rows, so
  // that the merge of that layer runs long after the real start that follows its guard interval. With
  // the bottom layer dense the top layer repeats a sparse part, so that some bottoms form stubs. With
  // the top layer dense the bottom layer stays empty there, because a bottom would see more tops in
  // its reach than a band of the correlator window holds.
  function automatic int queue_dense_crossing(input int layer);
    int handle;
    handle = hm_xing_new();
    for (int index = 0; index < 128; index++) begin
      push_hit(handle, layer, QueueGuard - 127 + index, 255, 2 * index, 20, 5);
      push_hit(handle, layer, QueueGuard - 127 + index, 256, 2 * index, 21, 5);
      if (layer == 0 && index % 16 == 0) push_hit(handle, 1, QueueGuard - 127 + index, 255, 2 * index, 20, 5);
      if (layer == 0 && index % 16 == 8) push_hit(handle, 1, QueueGuard - 127 + index, 256, 2 * index, 21, 5);
    end
    return handle;
  endfunction

  // From its first cycle, bus 6 of one layer closes one-pixel clusters, eight in every second column,
  // that nothing can pair with, while pairs in region 1 give the crossing its stubs
  function automatic int queue_stream_crossing(input int layer, input int shift);
    int handle;
    handle = hm_xing_new();
    for (int column = 0; column < 31; column++) begin
      for (int row = 0; row < 8; row++) begin
        push_hit(handle, layer, 8 * column + row, 64 * QueueBus + 1 + 2 * column, 32 * row + 2 * shift, 30, 4);
      end
    end
    for (int index = 0; index < 4; index++) push_pair(handle, 5 + index, 84, 100 + 20 * index);
    return handle;
  endfunction

  // A real start just after the guard interval of an inserted crossing with a long merge, so the body
  // queue of bus 6 runs deep through its SRAM, and an error planted in a word written there: a single
  // error, a double error in the code word of one cluster, and double errors in both, in the bottom layer
  // and then in the top layer
  task automatic test_body_queue_errors();
    int addrs[$];
    string names[$];
    int layers[4];
    int kinds[4];
    int dropped[4];
    logic [511:0] masks[4];

    addrs = {RegCntQueueSingle, RegCntQueueDouble, RegCntWatchdog};
    names = {"CNT_QUEUE_SINGLE", "CNT_QUEUE_DOUBLE", "CNT_WATCHDOG"};
    layers = '{0, 0, 0, 1};
    kinds = '{1, 2, 2, 2};
    dropped = '{0, 1, 2, 2};
    // A word holds two 47-bit code words, the older cluster in the lower one
    masks = '{512'(1) << 20, (512'(1) << 20) | (512'(1) << 21),
              (512'(1) << 20) | (512'(1) << 21) | (512'(1) << 67) | (512'(1) << 68),
              (512'(1) << 5) | (512'(1) << 40) | (512'(1) << 50) | (512'(1) << 90)};
    bring_up();
    hm_require_exact(1);
    i2c.reg_write(RegWdGuard, QueueGuard);
    set_control(1'b1, 1'b1);
    run_random(1, 960);
    for (int step = 0; step < 4; step++) begin
      xing_opts_t opts;
      string path;
      path = $sformatf("g_layer[%0d].,g_body[%0d].,u_body_fifo.", layers[step], QueueBus);
      $display("tb: step %0d: %s error in a body queue word of layer %0d bus %0d, %0d clusters dropped", step,
               kinds[step] == 1 ? "single" : "double", layers[step], QueueBus, dropped[step]);
      run_random(1, 960 + 16 + 1);
      ram_watch_path = path;
      ram_watch_writes = 0;
      ram_watch_reads = 0;
      ram_watch_peak = 0;
      ->ram_watch_fire;
      opts = xing_defaults(QueueGuard + 1);
      opts.send_start = 1'b0;
      opts.inserted = 1'b1;
      hits.run_crossing(queue_dense_crossing(layers[step]), opts);
      hm_queue_error(layers[step], QueueBus, kinds[step], dropped[step]);
      fork
        hits.run_crossing(queue_stream_crossing(layers[step], step), xing_defaults(640));
        begin
          int start;
          repeat (QueuePlantDelay) @(posedge clk);
          start = cycle;
          ram_error(path, 0, 0, -1, masks[step], RamFlipAfterWrite, 1);
          for (int waited = 0; waited < QueuePlantWait && ram_applied == 0; waited++) @(negedge clk);
          if (ram_applied != 1) begin
            ram_cancel();
            fail($sformatf("no body queue word of bus %0d written within %0d cycles of offset %0d",
                           QueueBus, QueuePlantWait, QueuePlantDelay));
          end else begin
            $display("tb: error planted in word %0d of %s, %0d cycles after the request", ram_last_index,
                     ram_last_path, cycle - start);
          end
        end
      join
      $display("tb: body queue of bus %0d: %0d words written and %0d read, at most %0d held in the SRAM",
               QueueBus, ram_watch_writes, ram_watch_reads, ram_watch_peak);
      if (ram_watch_peak < QueueDeepWords) begin
        fail($sformatf("the body queue held at most %0d SRAM words, fewer than the %0d this case needs",
                       ram_watch_peak, QueueDeepWords));
      end
    end
    ram_watch_path = "";
    ->ram_watch_fire;
    random_with_write(2, 960, RegControl, 1);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks("body_queue_errors");
  endtask

  // Body queue at full depth

  localparam int BacklogColumns = 31;
  localparam int BacklogRows = 16;
  localparam int BacklogToa = 200;
  localparam int BacklogQueueWords = 256;

  // An inserted crossing of 256 cycles whose seven boundaries are dense in one layer. Buses 1 to 6 send
  // their first column in odd rows in the first 128 cycles and their last column in even rows in the
  // last 128, bus 0 its last column and bus 7 its first column in the last 128, with left times of 30
  // and 34, so every left run pairs with the right run below it and each walk takes two steps per
  // left run. With the bottom layer dense the top layer repeats one row in sixteen of each column, so
  // some bottoms form stubs.
  function automatic int backlog_dense_crossing(input int layer);
    int handle;
    handle = hm_xing_new();
    for (int boundary = 1; boundary < 8; boundary++) begin
      int right_offset;
      right_offset = boundary == 7 ? 128 : 0;
      for (int index = 0; index < 128; index++) begin
        push_hit(handle, layer, right_offset + index, 64 * boundary, 2 * index + 1, 30, 5);
        if (layer == 0 && index % 16 == 8) begin
          push_hit(handle, 1, right_offset + index, 64 * boundary, 2 * index + 1, 30, 5);
        end
      end
    end
    for (int boundary = 1; boundary < 8; boundary++) begin
      for (int index = 0; index < 128; index++) begin
        push_hit(handle, layer, 128 + index, 64 * boundary - 1, 2 * index, 30 + ((2 * index) & 4), 5);
        if (layer == 0 && index % 16 == 0) push_hit(handle, 1, 128 + index, 64 * boundary - 1, 2 * index, 30, 5);
      end
    end
    return handle;
  endfunction

  // An inserted crossing in which bus 7 of one layer sends 128 one-pixel fragments in its first column,
  // in odd rows, in its last 128 cycles, with nothing across the boundary
  function automatic int first_column_crossing(input int layer);
    int handle;
    handle = hm_xing_new();
    for (int index = 0; index < 128; index++) push_hit(handle, layer, 128 + index, 448, 2 * index + 1, 30, 5);
    return handle;
  endfunction

  // From its first cycle, one bus of one layer closes 496 one-pixel clusters, 16 in every second
  // column, at a time past RT_EDGE4 so that every one is counted as discarded, while pairs in region 1
  // give the crossing its stubs
  function automatic int backlog_stream_crossing(input int layer, input int bus);
    int handle;
    handle = hm_xing_new();
    for (int column = 0; column < BacklogColumns; column++) begin
      for (int row = 0; row < BacklogRows; row++) begin
        push_hit(handle, layer, BacklogRows * column + row, 64 * bus + 1 + 2 * column,
                 (256 / BacklogRows) * row, BacklogToa, 4);
      end
    end
    for (int index = 0; index < 4; index++) push_pair(handle, 5 + index, 84, 100 + 20 * index);
    return handle;
  endfunction

  // Watch the body queue of one bus from here on
  task automatic backlog_watch(input int layer, input int bus);
    ram_watch_path = $sformatf("g_layer[%0d].,g_body[%0d].,u_body_fifo.", layer, bus);
    ram_watch_writes = 0;
    ram_watch_reads = 0;
    ram_watch_peak = 0;
    ram_watch_overwrites = 0;
    ram_watch_stray_reads = 0;
    ram_watch_order_errors = 0;
    ram_watch_first_write = -1;
    ram_watch_first_read = -1;
    ->ram_watch_fire;
  endtask

  // Check the SRAM accesses of the watched body queue against its room and order, and against the
  // SRAM words that it had to hold at once
  task automatic backlog_check(input int layer, input int bus, input longint stream_start,
                               input int least_words, inout int deepest);
    $display("tb: layer %0d: body queue of bus %0d: %0d words written and %0d read, at most %0d held (%0d clusters)",
             layer, bus, ram_watch_writes, ram_watch_reads, ram_watch_peak, 2 * ram_watch_peak);
    if (ram_watch_first_write >= 0 && ram_watch_first_read >= 0) begin
      $display("tb: layer %0d: first word written %0d cycles and first word read %0d cycles after the real start",
               layer, ram_watch_first_write - stream_start, ram_watch_first_read - stream_start);
    end
    if (ram_watch_peak > deepest) deepest = ram_watch_peak;
    if (ram_watch_peak < least_words) begin
      fail($sformatf("layer %0d: the body queue held at most %0d SRAM words, fewer than the %0d required",
                     layer, ram_watch_peak, least_words));
    end
    if (ram_watch_peak > BacklogQueueWords) begin
      fail($sformatf("layer %0d: the body queue held %0d SRAM words, over its %0d", layer, ram_watch_peak,
                     BacklogQueueWords));
    end
    if (ram_watch_overwrites != 0 || ram_watch_stray_reads != 0 || ram_watch_order_errors != 0) begin
      fail($sformatf("layer %0d: %0d writes over unread words, %0d reads of words not held, %0d writes out of order",
                     layer, ram_watch_overwrites, ram_watch_stray_reads, ram_watch_order_errors));
    end
    if (ram_watch_writes != ram_watch_reads) begin
      fail($sformatf("layer %0d: %0d body queue words written but %0d read", layer, ram_watch_writes,
                     ram_watch_reads));
    end
  endtask

  // A real start just after the guard interval of an inserted crossing, in the bottom and then in the
  // top layer, while one bus of the same layer closes a cluster every cycle from that start. With
  // first_column set the inserted crossing fills the first column of the streaming bus (bus 7),
  // otherwise it carries the longest merge and bus 0, whose region waits for it, streams.
  task automatic run_inserted_backlog(input string name, input bit first_column, input int least_words);
    int addrs[$];
    string names[$];
    int deepest;
    int bus;

    addrs = {RegCntQueueSingle, RegCntQueueDouble, RegCntWatchdog};
    names = {"CNT_QUEUE_SINGLE", "CNT_QUEUE_DOUBLE", "CNT_WATCHDOG"};
    deepest = 0;
    bus = first_column ? 7 : 0;
    bring_up();
    hm_require_exact(1);
    i2c.reg_write(RegWdGuard, QueueGuard);
    set_control(1'b1, 1'b1);
    run_random(1, 960);
    run_random(1, 960 + 16 + 1);
    for (int layer = 0; layer < 2; layer++) begin
      xing_opts_t opts;
      int dense;
      int stream;
      longint stream_start;

      // Send the inserted crossing, then the stream from the real start
      backlog_watch(layer, bus);
      dense = first_column ? first_column_crossing(layer) : backlog_dense_crossing(layer);
      stream = backlog_stream_crossing(layer, bus);
      $display("tb: layer %0d: inserted crossing of %0d words, then %0d words with %0d on bus %0d", layer,
               hm_xing_total(dense), hm_xing_total(stream), hm_xing_lane_count(stream, 8 * layer + bus), bus);
      opts = xing_defaults(QueueGuard + 1);
      opts.send_start = 1'b0;
      opts.inserted = 1'b1;
      hits.run_crossing(dense, opts);
      hits.run_crossing(stream, xing_defaults(640));
      stream_start = last_start_cycle;

      // Check the queue once the next crossing, which the watchdog follows, has been sent
      run_random(1, 960 + 16 + 1);
      backlog_check(layer, bus, stream_start, least_words, deepest);
    end
    ram_watch_path = "";
    ->ram_watch_fire;
    random_with_write(2, 960, RegControl, 1);
    sb.drain();
    check_counters(addrs, names);
    sb.check_reject_counters();
    $display("tb: %s: at most %0d body queue SRAM words held, %0d clusters", name, deepest, 2 * deepest);
    report_checks(name);
  endtask

  // The queue must run deep through its SRAM, and +queue_words can ask for more words
  task automatic test_body_queue_inserted_backlog();
    int least_words;
    if (!$value$plusargs("queue_words=%d", least_words)) least_words = QueueDeepWords;
    run_inserted_backlog("body_queue_inserted_backlog", 1'b0, least_words);
  endtask

  task automatic test_inserted_first_column_stream();
    run_inserted_backlog("inserted_first_column_stream", 1'b1, 0);
  endtask

  task automatic run_fixes_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "seu_flow_control": test_seu_flow_control();
      "seu_every_register": test_seu_every_register();
      "time_corr_burst": test_time_corr_burst();
      "watchdog_lowered": test_watchdog_lowered();
      "slot_reuse_overload": test_slot_reuse_overload();
      "body_queue_backlog": test_body_queue_backlog();
      "body_queue_errors": test_body_queue_errors();
      "body_queue_inserted_backlog": test_body_queue_inserted_backlog();
      "inserted_first_column_stream": test_inserted_first_column_stream();
      default: found = 1'b0;
    endcase
  endtask
