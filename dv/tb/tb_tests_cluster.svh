// Clusterer storage cases, included in module tb

  // Column 192 fully hot on both layers from the first cycle, in 64 clusters of four rows with
  // alternating times, or as one wide cluster. Bus 2 sends a pixel every four cycles up to column 190
  // and ends the crossing with rows 250 and 251 of column 191, so the left side of boundary 3 meets
  // the right side's last rows after the last hit.
  function automatic int hot_right_column(input bit wide);
    int handle;
    int offset;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int row = 0; row < 256; row++) begin
        push_hit(handle, layer, row, 192, row, wide || (row / 4) % 2 == 0 ? 20 : 40, 6);
      end
      for (int index = 0; index < 125; index++) begin
        push_hit(handle, layer, 4 * index, 128 + index / 2, (index / 2 * 37) % 120 + 120 * (index % 2), 20,
                 6);
      end
      push_hit(handle, layer, 500, 191, 250, 20, 6);
      push_hit(handle, layer, 501, 191, 251, 20, 6);
    end
    return handle;
  endfunction

  // Trailer latency with a hot right side and late left-side hits at its last rows
  task automatic test_hot_right_column_latency();
    int spacing;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 1200;
    bring_up();
    i2c.reg_write(RegIdleClose, 8);
    hm_require_exact(1);
    $display("tb: hot column 192 in four-row clusters, last hits at rows 250 and 251 of column 191, %0d cycles apart",
             spacing);
    hits.run_crossing(hot_right_column(1'b0), xing_defaults(spacing));
    hits.run_crossing(hot_right_column(1'b0), xing_defaults(spacing));
    $display("tb: the same with column 192 as one wide cluster");
    hits.run_crossing(hot_right_column(1'b1), xing_defaults(spacing));
    hits.run_crossing(hot_right_column(1'b0), xing_defaults(spacing));
    sb.drain();
    sb.check_reject_counters();
    report_checks("hot_right_column_latency");
    check_latency(700);
  endtask

  // Column 256 with times alternating 0 and 40 apart at a ToA window of 10, so every row is its own
  // fragment and the table fills, with a one-pixel partner every fourth row of column 255
  task automatic test_hot_edge_column_split();
    bring_up();
    i2c.reg_write(RegToaWindow, 10);
    for (int index = 0; index < 3; index++) begin
      int handle;
      handle = hm_xing_new();
      hm_gen_clear();
      for (int layer = 0; layer < 2; layer++) begin
        if (index == 1 && layer == 1) continue;
        for (int row = 0; row < 256; row++) hm_gen_pixel(layer, 256, row, row % 2 ? 60 : 20, 6);
        for (int row = index; row < 256; row += 4) hm_gen_pixel(layer, 255, row, index % 2 ? 60 : 20, 6);
      end
      if (index == 1) begin
        for (int row = 0; row < 64; row++) hm_gen_pixel(1, 256, row, row % 2 ? 60 : 20, 6);
      end
      void'(gen_keep(handle, 20, 0, 0, 0, 20, 0, 400));
      $display("tb: crossing %0d: hot column 256 split by time, %0d words", index, hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(640));
    end
    run_random(2);
    sb.drain();
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("hot_edge_column_split");
  endtask

  // Columns of hits one to five columns apart on every bus of both layers, whose rows alternate between
  // two sets one row apart, so every hit sits next to a row stored two or more columns back; then the
  // same crossing again, then hits in columns 1 and 2 next to the rows of the last crossing
  function automatic int stale_rows_crossing(input bit first_columns);
    int gaps[12] = '{2, 3, 1, 2, 4, 1, 2, 2, 5, 1, 3, 2};
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int col;
        int index;
        col = 64 * bus;
        index = 0;
        if (first_columns) begin
          for (int probe = 0; probe < 2; probe++) begin
            hm_gen_pixel(layer, col + 1, 40 + 120 * probe + 1, 20, 6);
            hm_gen_pixel(layer, col + 2, 40 + 120 * probe + 2, 20, 6);
          end
          continue;
        end
        while (col < 64 * bus + 64) begin
          for (int probe = 0; probe < 2; probe++) hm_gen_pixel(layer, col, 40 + 120 * probe + index % 2, 20, 6);
          col += gaps[index % 12];
          index++;
        end
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 300));
    return handle;
  endfunction

  task automatic test_stale_rows_crossings();
    bring_up();
    hm_require_exact(1);
    for (int index = 0; index < 3; index++) begin
      int handle;
      handle = stale_rows_crossing(index == 2);
      $display("tb: crossing %0d: %s, %0d words", index, index == 2 ? "first columns only" : "columns one to five apart",
               hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    sb.check_reject_counters();
    report_checks("stale_rows_crossings");
  endtask

  // The two columns on each side of boundaries 1, 3, 5 and 7 full on both layers, in clusters of four
  // rows with times alternating 20 apart, so every bus sends 512 hits at full rate and both tables of
  // each boundary fill. Shift moves the right side down, so that each right cluster touches two left
  // ones; with one_time set every hit has the same time and every fifth row is empty.
  function automatic int edge_columns_crossing(input int shift, input bit one_time);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int boundary = 1; boundary < 8; boundary += 2) begin
      for (int row = 0; row < 256; row++) begin
        int right;
        int left_toa;
        int right_toa;
        right = row - shift;
        left_toa = one_time ? 30 : (row / 4) % 2 ? 40 : 20;
        right_toa = one_time ? 30 : (right / 4) % 2 ? 40 : 20;
        for (int layer = 0; layer < 2; layer++) begin
          for (int col = -2; col < 0; col++) begin
            if (!one_time || row % 5 != 4) hm_gen_pixel(layer, 64 * boundary + col, row, left_toa, 6);
          end
          for (int col = 0; col < 2; col++) begin
            if (right >= 0 && (!one_time || right % 5 != 4)) begin
              hm_gen_pixel(layer, 64 * boundary + col, row, right_toa, 6);
            end
          end
        end
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
    return handle;
  endfunction

  // Every boundary with a full column of four-row clusters a side on both layers, which gives 448 stubs,
  // and 64 one-pixel pairs in column 20 of bus 0 for 512 in all. Every bus sends 512 hits but bus 7,
  // and the first-column clusters of each bus close at once when its last column starts.
  function automatic int edge_columns_stubs_crossing();
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int layer = 0; layer < 2; layer++) begin
      for (int row = 0; row < 256; row++) begin
        for (int boundary = 1; boundary < 8; boundary++) begin
          hm_gen_pixel(layer, 64 * boundary - 1, row, (row / 4) % 2 ? 40 : 20, 6);
          hm_gen_pixel(layer, 64 * boundary, row, (row / 4) % 2 ? 40 : 20, 6);
        end
        if (row % 4 == 0) hm_gen_pixel(layer, 20, row, 30, 6);
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
    return handle;
  endfunction

  // Trailer latency when every boundary merge pairs a full table of fragments a side, and with 512 stubs
  task automatic test_edge_columns_latency();
    int shifts[3] = '{0, 2, 2};
    bring_up();
    hm_require_exact(1);
    for (int index = 0; index < 4; index++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        int handle;
        if (index < 3) begin
          handle = edge_columns_crossing(shifts[index], index == 2);
          $display("tb: crossing %0d.%0d: edge columns full, right side %0d rows down%s, %0d words", index,
                   repeat_index, shifts[index], index == 2 ? ", one time" : "", hm_xing_total(handle));
        end else begin
          handle = edge_columns_stubs_crossing();
          $display("tb: crossing %0d.%0d: one full column a side at every boundary, %0d words", index,
                   repeat_index, hm_xing_total(handle));
        end
        hits.run_crossing(handle, xing_defaults(640));
      end
    end
    sb.drain();
    sb.check_reject_counters();
    report_checks("edge_columns_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  task automatic run_cluster_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hot_right_column_latency": test_hot_right_column_latency();
      "hot_edge_column_split": test_hot_edge_column_split();
      "stale_rows_crossings": test_stale_rows_crossings();
      "edge_columns_latency": test_edge_columns_latency();
      default: found = 1'b0;
    endcase
  endtask
