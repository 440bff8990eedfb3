// Correlator capacity and corner-case tests, included in module tb

  // Table with every bend of the regions in region_mask
  task automatic load_table_wide(input int bends, input int region_mask, input bit preload = 1'b0);
    int count;
    count = hm_gen_table_wide(bends, region_mask);
    $display("tb: %s %0d table words, every bend in regions 0x%02h", preload ? "preloading" : "loading",
             count, region_mask);
    if (preload) preload_words(count);
    else load_words(count);
  endtask

  task automatic bring_up_wide(input int region_mask);
    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    load_table_wide(table_bends, region_mask, !table_over_i2c);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    i2c.wait_status_bit(StatusRunning, 1'b1);
  endtask

  // Signed 5-bit region offset as a register value
  function automatic int offset_value(input int offset);
    return offset & 'h1F;
  endfunction

  task automatic set_offsets(input int offsets[8]);
    int words[$];
    foreach (offsets[region]) words.push_back(offset_value(offsets[region]));
    burst_write(RegRegionOffset0, words);
  endtask

  // Pixels of one cluster in one row, first to last column
  function automatic void row_cluster(input int layer, input int first, input int last, input int row,
                                      input int toa);
    for (int col = first; col <= last; col++) hm_gen_pixel(layer, col, row, toa, 6);
  endfunction

  task automatic report_checks(input string name);
    $display("tb: %s: %0d frames checked exactly, %0d checked loosely, %0d frames with window_dropped (%0d tops), largest band load %0d",
             name, hm_exact_frames(), hm_loose_frames(), hm_window_drop_frames(),
             hm_window_drop_total(), hm_band_load_max());
  endtask

  // Full-rate crossings of small clusters, no region over its store capacity
  task automatic test_cluster_rate();
    int crossings;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 3;
    bring_up();
    hm_require_exact(1);
    for (int index = 0; index < crossings; index++) begin
      int handle;
      int signals;
      handle = hm_xing_new();
      hm_gen_clear();
      signals = hm_gen_cluster_fill(512, 60);
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
      $display("tb: crossing %0d: %0d words at full rate, %0d signal pairs of two to four pixels",
               index, hm_xing_total(handle), signals);
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    sb.check_reject_counters();
    report_checks("cluster_rate");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    if (hm_passed_max() > 512) fail($sformatf("%0d stubs passed, over the 512 of the target", hm_passed_max()));
    check_latency(700);
  endtask

  // 256 top and 256 bottom clusters in every region, widest bend window and row tolerance
  task automatic test_even_regions();
    int tolerances[3] = '{8, 511, 511};
    int shifts[3] = '{1, 1, 3};
    int spans[3] = '{8, 16, 16};
    int offsets[8];

    bring_up();
    i2c.reg_write(RegBendWindow, 15);
    hm_require_exact(1);
    for (int index = 0; index < 3; index++) begin
      int handle;
      i2c.reg_write(RegRowTolerance, tolerances[index]);
      offsets = index == 2 ? '{0, 4, -4, 10, -10, 15, -16, 0} : '{0, 0, 0, 0, 0, 0, 0, 0};
      set_offsets(offsets);
      handle = hm_xing_new();
      hm_gen_clear();
      void'(hm_gen_even_grid(4, shifts[index], 40, -4, spans[index]));
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 500));
      $display("tb: crossing %0d: 256 clusters per region and layer, tops %0d rows off, row tolerance %0d",
               index, shifts[index], tolerances[index]);
      hits.run_crossing(handle, xing_defaults(1200));

      // Hold the latency target at a row tolerance of 8 here, and at 511 only when asked
      if (index == 0) begin
        sb.drain();
        check_latency(700);
        hm_latency_clear();
      end
    end
    sb.drain();
    if ($test$plusargs("wide_latency")) begin
      check_latency(700);
    end else begin
      $display("tb: latency at a row tolerance of 511: %0d cycles (checked by even_regions_wide_latency)",
               hm_latency_max());
    end
    report_checks("even_regions");
  endtask

  // Tops crowded into one band of one lane, far past the window capacity
  task automatic test_window_overflow();
    int handle;

    bring_up();
    i2c.reg_write(RegBendWindow, 15);
    $display("tb: 240 tops within the reach of a column of bottoms in region 3");
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 206; col <= 234; col += 2) begin
      for (int row = 80; row <= 110; row += 2) begin
        hm_gen_pixel(1, col, row, col == 220 && row % 4 == 0 ? 40 : 41, 6);
      end
    end
    for (int row = 80; row <= 110; row += 4) hm_gen_pixel(0, 220, row, 40, 6);
    for (int index = 0; index < 40; index++) hm_gen_pixel(0, 20 + index * 8, 200, 40, 6);
    for (int index = 0; index < 40; index++) hm_gen_pixel(1, 20 + index * 8, 200, 40, 6);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: the same crowd at a band boundary with a wide row tolerance");
    i2c.reg_write(RegRowTolerance, 40);
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 206; col <= 234; col += 2) begin
      for (int row = 50; row <= 78; row += 2) begin
        hm_gen_pixel(1, col, row, col == 220 && row % 4 == 0 ? 40 : 41, 6);
      end
    end
    for (int row = 52; row <= 76; row += 4) hm_gen_pixel(0, 220, row, 40, 6);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
    hits.run_crossing(handle, xing_defaults(640));

    $display("tb: normal traffic afterwards");
    i2c.reg_write(RegRowTolerance, 4);
    i2c.reg_write(RegBendWindow, 8);
    run_random(2);
    sb.drain();
    report_checks("window_overflow");
    // Whether a window-limited crossing drops anything is free, and without a drop its frame was exact
    if (hm_window_drop_frames() == 0) $display("tb: no top was dropped, so the crowded frames were checked exactly");
  endtask

  // Clusters merged across a bus boundary whose top lies in the neighbour region
  task automatic test_boundary_neighbour();
    int settings[3][8] = '{'{0, 0, 0, 0, 0, 0, 0, 0}, '{4, -4, 4, -4, 4, -4, 4, -4},
                           '{-4, 4, -4, 4, -4, 4, -4, 4}};

    bring_up();
    hm_require_exact(1);
    for (int pass = 0; pass < 3; pass++) begin
      int handle;
      int offsets[8];
      offsets = settings[pass];
      if (pass > 0) begin
        $display("tb: region offsets of four half-pixels, alternating from %0d", offsets[0]);
        set_offsets(offsets);
      end
      handle = hm_xing_new();
      hm_gen_clear();
      for (int boundary = 1; boundary < 8; boundary++) begin
        int first_col;
        int left;
        int right;
        first_col = boundary * 64;
        // The top moves by the offset of the bottom's region, half-pixels to columns
        left = offsets[boundary-1] / 2;
        right = offsets[boundary] / 2;
        // Two-column bottom in region b - 1, top in region b
        row_cluster(0, first_col - 1, first_col, 10, 40);
        row_cluster(1, first_col + left, first_col + 1 + left, 10, 40);
        // Three-column bottom in region b, top across the boundary in region b - 1
        row_cluster(0, first_col - 1, first_col + 1, 40, 50);
        row_cluster(1, first_col - 2 + right, first_col + right, 40, 50);
        // Four-column bottom in region b - 1, four-column top in region b
        row_cluster(0, first_col - 2, first_col + 1, 70, 60);
        row_cluster(1, first_col - 1 + left, first_col + 2 + left, 70, 60);
        // Two-row bottom on both sides, top one row up in region b
        row_cluster(0, first_col - 1, first_col, 100, 45);
        row_cluster(0, first_col - 1, first_col, 101, 45);
        row_cluster(1, first_col + left, first_col + 1 + left, 101, 45);
        row_cluster(1, first_col + left, first_col + 1 + left, 102, 45);
        // One-pixel bottom in the last column of region b - 1, three-column top centred in region b
        hm_gen_pixel(0, first_col - 1, 130, 70, 6);
        row_cluster(1, first_col - 1 + left, first_col + 1 + left, 130, 70);
        // One-pixel bottom in the first column of region b, top across the boundary in region b - 1
        hm_gen_pixel(0, first_col, 160, 80, 6);
        row_cluster(1, first_col - 2 + right, first_col + right, 160, 80);
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    report_checks("boundary_neighbour");
  endtask

  // Pixel beside a bus boundary: columns -2 and -1 are the last two of the left bus, 0 and 1 the first
  // two of the right bus. The layer is swapped when asked, so that bottoms and tops trade places.
  function automatic void edge_pixel(input int layer, input bit swap, input int first_col, input int col,
                                     input int row, input int toa);
    hm_gen_pixel(swap ? 1 - layer : layer, first_col + col, row, toa, 6);
  endfunction

  // Boundary clusters merged from fragments of several runs, whose best tops lie in the neighbour region
  // among tops of their own region, at both edges of the bend window and across a row band edge
  function automatic int boundary_runs_crossing(input int offsets[8], input bit swap);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int boundary = 1; boundary < 8; boundary++) begin
      int first_col;
      int left;
      int right;
      first_col = boundary * 64;
      left = offsets[boundary-1] / 2;
      right = offsets[boundary] / 2;

      // Two runs a side, the earliest time on the right: bottom centred in region b - 1, tops at bends
      // 6 and 12 in region b and -8 in region b - 1
      edge_pixel(0, swap, first_col, -1, 10, 42);
      edge_pixel(0, swap, first_col, -2, 11, 42);
      edge_pixel(0, swap, first_col, -1, 12, 42);
      edge_pixel(0, swap, first_col, 0, 11, 40);
      edge_pixel(0, swap, first_col, 1, 12, 40);
      edge_pixel(0, swap, first_col, 0, 13, 40);
      edge_pixel(1, swap, first_col, 2 + left, 11, 40);
      edge_pixel(1, swap, first_col, 3 + left, 12, 40);
      edge_pixel(1, swap, first_col, 5 + left, 8, 40);
      edge_pixel(1, swap, first_col, 6 + left, 9, 40);
      edge_pixel(1, swap, first_col, -5 + left, 11, 40);
      edge_pixel(1, swap, first_col, -4 + left, 12, 40);

      // One left run against two right runs and a fourth column: bottom centred in region b, tops at
      // bend -8 in region b - 1 and at 8 and 12 in region b, so the tie at eight goes to the smaller bend
      edge_pixel(0, swap, first_col, -1, 30, 52);
      edge_pixel(0, swap, first_col, -1, 31, 52);
      edge_pixel(0, swap, first_col, 0, 30, 50);
      edge_pixel(0, swap, first_col, 1, 31, 50);
      edge_pixel(0, swap, first_col, 0, 32, 50);
      edge_pixel(0, swap, first_col, 2, 31, 50);
      edge_pixel(1, swap, first_col, -4 + right, 30, 50);
      edge_pixel(1, swap, first_col, -3 + right, 31, 50);
      edge_pixel(1, swap, first_col, 4 + right, 30, 50);
      edge_pixel(1, swap, first_col, 5 + right, 31, 50);
      edge_pixel(1, swap, first_col, 6 + right, 34, 50);
      edge_pixel(1, swap, first_col, 7 + right, 35, 50);

      // Two left runs against two one-run right fragments: the first merges, the second leaves alone in
      // region b, and each bottom has a top in the other's region
      edge_pixel(0, swap, first_col, -1, 50, 45);
      edge_pixel(0, swap, first_col, -2, 51, 45);
      edge_pixel(0, swap, first_col, -1, 52, 45);
      edge_pixel(0, swap, first_col, 0, 51, 45);
      edge_pixel(0, swap, first_col, 0, 53, 45);
      edge_pixel(1, swap, first_col, 2 + left, 50, 45);
      edge_pixel(1, swap, first_col, 3 + left, 51, 45);
      edge_pixel(1, swap, first_col, -4 + right, 53, 45);
      edge_pixel(1, swap, first_col, -3 + right, 54, 45);

      // Top merged through its second runs only, centred in region b - 1, over a four-column bottom line
      // centred in region b
      for (int col = -1; col <= 2; col++) edge_pixel(0, swap, first_col, col, 71, 56);
      edge_pixel(1, swap, first_col, -1, 70, 64);
      edge_pixel(1, swap, first_col, -2, 71, 60);
      edge_pixel(1, swap, first_col, -1, 72, 56);
      edge_pixel(1, swap, first_col, 0, 70, 56);
      edge_pixel(1, swap, first_col, 1, 71, 60);
      edge_pixel(1, swap, first_col, 0, 72, 60);

      // Tops merged across a run of another fragment: the inner pair and the outer pair each give a top
      // in region b - 1, matched by time to one of two bottom lines centred in region b
      edge_pixel(1, swap, first_col, -1, 90, 60);
      edge_pixel(1, swap, first_col, -2, 91, 60);
      edge_pixel(1, swap, first_col, -1, 92, 60);
      edge_pixel(1, swap, first_col, -1, 91, 69);
      edge_pixel(1, swap, first_col, 0, 91, 69);
      edge_pixel(1, swap, first_col, 0, 92, 60);
      for (int col = -1; col <= 2; col++) begin
        edge_pixel(0, swap, first_col, col, 89, 60);
        edge_pixel(0, swap, first_col, col, 91, 69);
      end

      // Both edges of the bend window in the neighbour region: bends 15 and 16 from a bottom of region
      // b - 1, and -15 and -16 from a bottom of region b
      edge_pixel(0, swap, first_col, -1, 111, 70);
      edge_pixel(0, swap, first_col, 0, 111, 70);
      edge_pixel(1, swap, first_col, 7 + left, 110, 70);
      edge_pixel(1, swap, first_col, 7 + left, 112, 70);
      edge_pixel(1, swap, first_col, 8 + left, 112, 70);
      for (int col = -1; col <= 1; col++) edge_pixel(0, swap, first_col, col, 117, 72);
      edge_pixel(1, swap, first_col, -8 + right, 116, 72);
      edge_pixel(1, swap, first_col, -7 + right, 116, 72);
      edge_pixel(1, swap, first_col, -8 + right, 118, 72);

      // Bottom across the edge of row bands 1 and 2, top in region b and band 1
      for (int row = 127; row <= 129; row++) begin
        edge_pixel(0, swap, first_col, -1, row, 75);
        edge_pixel(0, swap, first_col, 0, row, 75);
      end
      edge_pixel(1, swap, first_col, 2 + left, 125, 75);
      edge_pixel(1, swap, first_col, 3 + left, 126, 75);
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
    return handle;
  endfunction

  // The boundary cases above at three offset settings, each with the layers as given and swapped
  task automatic test_boundary_neighbour_runs();
    int settings[3][8] = '{'{0, 0, 0, 0, 0, 0, 0, 0}, '{4, -4, 4, -4, 4, -4, 4, -4},
                           '{-4, 4, -4, 4, -4, 4, -4, 4}};
    int tolerances[3] = '{8, 8, 12};

    bring_up_wide(8'hFF);
    i2c.reg_write(RegBendWindow, 15);
    hm_require_exact(1);
    for (int pass = 0; pass < 3; pass++) begin
      int offsets[8];
      offsets = settings[pass];
      set_offsets(offsets);
      i2c.reg_write(RegRowTolerance, tolerances[pass]);
      for (int swap = 0; swap < 2; swap++) begin
        int handle;
        handle = boundary_runs_crossing(offsets, swap[0]);
        $display("tb: pass %0d%s: region offsets from %0d, row tolerance %0d, %0d words", pass,
                 swap ? ", layers swapped" : "", offsets[0], tolerances[pass], hm_xing_total(handle));
        hits.run_crossing(handle, xing_defaults(640));
      end
    end
    sb.drain();
    report_checks("boundary_neighbour_runs");
  endtask

  // Bend windows past both sensor edges, pushed further out by the region offsets
  task automatic test_sensor_edge();
    int settings[3][2] = '{'{-16, 15}, '{15, -16}, '{0, 0}};

    bring_up_wide(8'h81);
    i2c.reg_write(RegBendWindow, 15);
    i2c.reg_write(RegRowTolerance, 8);
    hm_require_exact(1);
    for (int pass = 0; pass < 3; pass++) begin
      int handle;
      int offsets[8];
      offsets = '{settings[pass][0], 0, 0, 0, 0, 0, 0, settings[pass][1]};
      set_offsets(offsets);
      $display("tb: region offset %0d in region 0 and %0d in region 7", settings[pass][0],
               settings[pass][1]);
      handle = hm_xing_new();
      hm_gen_clear();
      for (int index = 0; index < 14; index++) begin
        int row;
        int toa;
        int top_col;
        row = 4 + 9 * index;
        toa = 30 + index;
        // Bottoms counted in from each sensor edge
        hm_gen_pixel(0, index, row, toa, 6);
        hm_gen_pixel(0, 511 - index, row, toa, 6);
        // Tops on the edge side and the inner side of each bottom, clipped to the sensor
        top_col = index - 1 - index % 5;
        hm_gen_pixel(1, top_col < 0 ? 0 : top_col, row, toa, 6);
        hm_gen_pixel(1, index + index % 6, row + 2, toa, 6);
        top_col = 511 - index + index % 5;
        hm_gen_pixel(1, top_col > 511 ? 511 : top_col, row, toa, 6);
        hm_gen_pixel(1, 511 - index - index % 6, row + 2, toa, 6);
        // Tops at the far edge, within row tolerance, that a wrapped search would reach
        hm_gen_pixel(1, 511 - index % 3, row + 4, toa, 6);
        hm_gen_pixel(1, index % 3, row + 4, toa, 6);
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 400));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    report_checks("sensor_edge");
  endtask

  // Every cluster of both layers at the shared edge of regions 3 and 4, far past the window
  // capacity of lanes 3 and 4, at both row tolerance modes
  task automatic test_dense_edge();
    int tolerances[2] = '{511, 8};

    bring_up();
    i2c.reg_write(RegBendWindow, 15);
    for (int index = 0; index < 2; index++) begin
      int handle;
      i2c.reg_write(RegRowTolerance, tolerances[index]);
      handle = hm_xing_new();
      hm_gen_clear();
      // One-pixel clusters, 256 per region and layer, two columns apart, and offset by two rows
      // across the boundary so that no pair joins
      for (int column = 0; column < 4; column++) begin
        for (int row = 0; row < 64; row++) begin
          for (int layer = 0; layer < 2; layer++) begin
            hm_gen_pixel(layer, 249 + 2 * column, 4 * row, 40, 6);
            hm_gen_pixel(layer, 256 + 2 * column, 4 * row + 2, 40, 6);
          end
        end
      end
      void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 500));
      $display("tb: crossing %0d: 512 clusters per layer at the edge of regions 3 and 4, row tolerance %0d",
               index, tolerances[index]);
      hits.run_crossing(handle, xing_defaults(1200));
    end
    sb.drain();
    report_checks("dense_edge");
    $display("tb: dense_edge: latency from last hit to the end of the trailer: %0d cycles", hm_latency_max());
  endtask

  // RT_EDGE programmed out of order: a bottom takes the highest bin whose lower edge its time has
  // reached, which the stub word carries
  task automatic test_rt_edge_unordered();
    int edges[$][$];
    bring_up();
    hm_require_exact(1);
    edges = '{'{0, 20, 80, 50, 128}, '{0, 70, 30, 100, 128}, '{16, 40, 70, 110, 90}, '{0, 32, 64, 96, 128}};
    foreach (edges[set]) begin
      $display("tb: RT_EDGE0 to 4 = %0d %0d %0d %0d %0d", edges[set][0], edges[set][1], edges[set][2],
               edges[set][3], edges[set][4]);
      burst_write(RegRtEdge0, edges[set]);
      for (int index = 0; index < 3; index++) begin
        int handle;
        handle = gen_crossing(150, 20, 10, 4, 150);
        hits.run_crossing(handle, xing_defaults(640));
      end
    end
    sb.drain();
    sb.check_reject_counters();
    report_checks("rt_edge_unordered");
  endtask

  task automatic run_test_corr(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cluster_rate": test_cluster_rate();
      "even_regions": test_even_regions();
      "window_overflow": test_window_overflow();
      "boundary_neighbour": test_boundary_neighbour();
      "boundary_neighbour_runs": test_boundary_neighbour_runs();
      "sensor_edge": test_sensor_edge();
      "dense_edge": test_dense_edge();
      "rt_edge_unordered": test_rt_edge_unordered();
      default: found = 1'b0;
    endcase
  endtask
