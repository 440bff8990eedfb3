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

  // Times of one row of both edge columns of a boundary in one-row clusters. In-time rows are every
  // fourth row from phase in rows 0 to 63 and every eighth row below them, from phase on the left side
  // and from phase + 4 on the right, so no in-time rows of the two sides lie within the row tolerance.
  // The other rows alternate between two times that the stores discard, so no two rows of a column
  // join. The right side repeats the left side's times in rows 0 to 63. At boundary 1 the left side
  // keeps every eighth row in time throughout, so that band 0 of region 0 stays within the window.
  function automatic void split_edge_times(input int boundary, input int phase, input int row,
                                           inout int left_toa, inout int right_toa);
    bit left_in_time;
    bit right_in_time;
    left_in_time = row % (row < 64 && boundary > 1 ? 4 : 8) == phase;
    right_in_time = row < 64 ? row % 4 == phase : row % 8 == (phase + 4) % 8;
    left_toa = left_in_time ? 20 : left_toa == 200 ? 220 : 200;
    right_toa = right_in_time ? 20 : right_toa == 200 ? 220 : 200;
  endfunction

  // Both edge columns of every boundary full on both layers in one-row clusters. Rows 0 to 63 of the
  // right side take all 64 entries of its open-cluster table and rows 64 to 255 leave as overflow
  // clusters. Bus 0 also sends 64 clusters in column 62 at rows 128 to 254, which hold its table while
  // column 63 streams, so rows 0 to 129 and row 131 of column 63 overflow too and the right side of
  // boundary 1 finds no left run there.
  function automatic int split_edge_columns_crossing(input int phase);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int layer = 0; layer < 2; layer++) begin
      for (int row = 128; row < 256; row += 2) hm_gen_pixel(layer, 62, row, 240, 6);
      for (int boundary = 1; boundary < 8; boundary++) begin
        int left_toa;
        int right_toa;
        left_toa = 0;
        right_toa = 0;
        for (int row = 0; row < 256; row++) begin
          split_edge_times(boundary, phase, row, left_toa, right_toa);
          hm_gen_pixel(layer, 64 * boundary - 1, row, left_toa, 6);
          hm_gen_pixel(layer, 64 * boundary, row, right_toa, 6);
        end
      end
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, 512));
    return handle;
  endfunction

  // Cycles of the header and of the last trailer word of every stub frame, by crossing number
  longint edge_header_cycle[int];
  longint edge_end_cycle[int];

  task automatic watch_frame_ends();
    int number;
    int body;
    bit in_frame;
    in_frame = 1'b0;
    body = -1;
    while (trailer_capture) begin
      @(negedge clk);
      if (rst_n !== 1'b1 || (out_ctrl === 1'b1 && out_data === IdleWord)) continue;
      if (out_ctrl === 1'b1 && out_data[31:28] == 4'h1) begin
        in_frame = out_data[27:24] == 4'h0;
        number = int'(out_data[15:0]);
        if (in_frame) edge_header_cycle[number] = cycle;
        body = -1;
      end else if (out_ctrl === 1'b1 && out_data[31:28] == 4'h2 && in_frame) begin
        body = 0;
      end else if (out_ctrl === 1'b0 && body >= 0) begin
        body++;
        if (body == 16) begin
          edge_end_cycle[number] = cycle;
          in_frame = 1'b0;
          body = -1;
        end
      end
    end
  endtask

  // Start keeping the trailers of every stub frame
  task automatic edge_trailers_start();
    seen_trailers.delete();
    edge_header_cycle.delete();
    edge_end_cycle.delete();
    trailer_capture = 1'b1;
    fork
      capture_trailers();
      watch_frame_ends();
    join_none
  endtask

  // Print the boundary counts of every kept trailer; with overflow set, a frame without an overflow
  // cluster fails, because the crossing was built to fill the tables
  task automatic edge_trailers_report(input bit overflow);
    trailer_capture = 1'b0;
    foreach (seen_trailers[index]) begin
      int number;
      number = seen_trailers[index].number;
      $display("tb: frame %0d: %0d stubs, %0d passed, %0d truncated, clusters %0d top %0d bottom, %0d merged, %0d overflow, header to last word %0d cycles",
               number, seen_trailers[index].stubs, seen_trailers[index].field[26], seen_trailers[index].field[28],
               seen_trailers[index].field[16], seen_trailers[index].field[17], seen_trailers[index].field[18],
               seen_trailers[index].field[20], edge_end_cycle.exists(number) && edge_header_cycle.exists(number) ?
               edge_end_cycle[number] - edge_header_cycle[number] : -1);
      if (overflow && seen_trailers[index].field[20] == 0) begin
        fail($sformatf("frame %0d: no overflow cluster counted", seen_trailers[index].number));
      end
    end
  endtask

  // Trailer latency when both edge columns of every boundary overflow the open-cluster tables
  task automatic test_edge_columns_overflow_latency();
    int phases[4] = '{0, 0, 2, 2};
    bring_up();
    hm_require_exact(1);
    edge_trailers_start();
    foreach (phases[index]) begin
      int handle;
      handle = split_edge_columns_crossing(phases[index]);
      $display("tb: crossing %0d: edge columns in one-row clusters, rows %0d mod 4 in time, %0d words", index,
               phases[index], hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(1200));
    end
    sb.drain();
    edge_trailers_report(1'b1);
    if (seen_trailers.size() != $size(phases)) begin
      fail($sformatf("%0d frames seen, expected %0d", seen_trailers.size(), $size(phases)));
    end
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("edge_columns_overflow_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  // Pairs of crossings with both edge columns of every boundary full, the second starting 640 cycles
  // after the first, each pair from an idle block
  task automatic test_edge_columns_back_to_back();
    string labels[2] = '{"one full column a side at every boundary", "edge columns in one-row clusters"};
    bit    split[3][2] = '{'{1'b0, 1'b0}, '{1'b1, 1'b0}, '{1'b0, 1'b1}};
    bring_up();
    hm_require_exact(1);
    edge_trailers_start();
    foreach (split[pair]) begin
      for (int index = 0; index < 2; index++) begin
        int handle;
        handle = split[pair][index] ? split_edge_columns_crossing(0) : edge_columns_stubs_crossing();
        $display("tb: pair %0d crossing %0d: %s, %0d words", pair, index, labels[split[pair][index]],
                 hm_xing_total(handle));
        hits.run_crossing(handle, xing_defaults(640));
      end
      sb.drain();
      $display("tb: pair %0d done, latency max so far %0d cycles", pair, hm_latency_max());
    end
    edge_trailers_report(1'b0);
    if (seen_trailers.size() != 2 * $size(split)) begin
      fail($sformatf("%0d frames seen, expected %0d", seen_trailers.size(), 2 * $size(split)));
    end
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("edge_columns_back_to_back");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  // One crossing of edge columns at densities drawn per boundary and side: each row group of four, or
  // each row in split mode, is present with a chance of level in four. Four-row groups alternate between
  // times 20 apart and the right side is moved down by a drawn shift. Split mode takes the times of
  // split_edge_columns_crossing. Both layers get the same hits, and the busiest bus sends at full rate.
  function automatic int edge_density_crossing(input int index);
    int    handle;
    int    bus_hits[2][8];
    int    busiest;
    string levels;
    handle = hm_xing_new();
    hm_gen_clear();
    bus_hits = '{default: 0};
    levels = "";
    for (int boundary = 1; boundary < 8; boundary++) begin
      int left_level;
      int right_level;
      int shift;
      bit split_mode;
      int left_toa;
      int right_toa;
      left_level = hm_gen_random(5);
      right_level = hm_gen_random(5);
      shift = hm_gen_random(4);
      split_mode = hm_gen_random(4) == 0;
      levels = {levels, $sformatf(" %0d%s%0d", left_level, split_mode ? "s" : "/", right_level)};
      left_toa = 0;
      right_toa = 0;
      for (int row = 0; row < 256; row++) begin
        int left_row;
        int right_row;
        int draw;
        if (split_mode) begin
          left_row = row;
          right_row = row;
          split_edge_times(boundary, 0, row, left_toa, right_toa);
        end else begin
          if (row % 4 != 0) continue;
          left_row = row;
          right_row = row + shift;
          left_toa = (row / 4) % 2 ? 40 : 20;
          right_toa = left_toa;
        end
        draw = hm_gen_random(4);
        if (draw < left_level) begin
          for (int layer = 0; layer < 2; layer++) begin
            for (int line = 0; line < (split_mode ? 1 : 4); line++) begin
              hm_gen_pixel(layer, 64 * boundary - 1, left_row + line, left_toa, 6);
              bus_hits[layer][boundary-1]++;
            end
          end
        end
        draw = hm_gen_random(4);
        if (draw < right_level) begin
          for (int layer = 0; layer < 2; layer++) begin
            for (int line = 0; line < (split_mode ? 1 : 4); line++) begin
              if (right_row + line > 255) continue;
              hm_gen_pixel(layer, 64 * boundary, right_row + line, right_toa, 6);
              bus_hits[layer][boundary]++;
            end
          end
        end
      end
    end

    // Keep one pair in the body of bus 0 when every side came out empty, so the crossing has a last hit
    busiest = 0;
    foreach (bus_hits[layer, bus]) busiest = bus_hits[layer][bus] > busiest ? bus_hits[layer][bus] : busiest;
    if (busiest == 0) begin
      for (int layer = 0; layer < 2; layer++) hm_gen_pixel(layer, 20, 100, 30, 6);
      busiest = 1;
    end
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, busiest));
    $display("tb: crossing %0d: levels left/right by boundary (s for one-row clusters):%s, busiest bus %0d words, %0d words",
             index, levels, busiest, hm_xing_total(handle));
    return handle;
  endfunction

  // Trailer latency over crossings of random edge-column density at the minimum spacing. To replay one
  // crossing, the crossings before +first are drawn and dropped, and +spacing sets the distance of the
  // starts.
  task automatic test_edge_density_random_latency();
    int crossings;
    int first;
    int spacing;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 20;
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 640;
    bring_up();
    i2c.reg_write(RegIdleClose, 8);
    hm_require_exact(1);
    edge_trailers_start();
    for (int index = 0; index < crossings; index++) begin
      int handle;
      handle = edge_density_crossing(index);
      if (index < first) hm_xing_discard(handle, 0);
      else hits.run_crossing(handle, xing_defaults(spacing));
    end
    sb.drain();
    edge_trailers_report(1'b0);
    if (seen_trailers.size() != crossings - first) begin
      fail($sformatf("%0d frames seen, expected %0d", seen_trailers.size(), crossings - first));
    end
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("edge_density_random_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  // Boundary columns of two crossings one cycle after an inserted start

  localparam int BankPeriod = 640;
  localparam int BankWindow = 512;
  localparam int BankRegion = 3;
  localparam int BankDtBin = 4;
  localparam int BankEarlyToa = 100;
  localparam int BankLateToa = 90;
  localparam int BankTot = 5;
  localparam int BankSmallToa = 60;

  // Trailer fields, counted from 0
  localparam int FieldClusters1 = 16;
  localparam int FieldClusters0 = 17;
  localparam int FieldMerged = 18;
  localparam int FieldWindowDropped = 24;
  localparam int FieldPassed = 26;
  localparam int FieldEmitted = 27;

  // One table word that accepts every entry of one region at bend 0 and the dt bin of dt 0
  task automatic write_region_word(input int region);
    int words[$];
    logic [63:0] value;
    bit acked;
    for (int entry = 0; entry < 16; entry++) value[4*entry+:4] = 4'(8 | (entry & 7));
    words = {(region << 8) | BankDtBin};
    for (int half = 0; half < 4; half++) words.push_back(int'(value[16*half+:16]));
    i2c.write(RegTableAddr, words, acked);
    if (!acked) fail("table write not acknowledged");
  endtask

  // Both layers alike: the last column of buses 0 to 6 in every second row and the first column of
  // buses 1 to 7 in every fourth row, one hit per cycle. Early, every bus ends in the last cycle of the
  // window; otherwise every bus starts in the first cycle, and bus 7 sends its last column too.
  function automatic int bank_boundary_crossing(input int toa, input bit early);
    int handle;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int cols[$];
        int rows[$];
        int first;
        if (bus > 0) begin
          for (int row = 0; row < 256; row += 4) begin
            cols.push_back(64 * bus);
            rows.push_back(row);
          end
        end
        if (bus < 7 || !early) begin
          for (int row = 0; row < 256; row += 2) begin
            cols.push_back(64 * bus + 63);
            rows.push_back(row);
          end
        end
        first = early ? BankWindow - cols.size() : 0;
        foreach (cols[index]) push_hit(handle, layer, first + index, cols[index], rows[index], toa, BankTot);
      end
    end
    return handle;
  endfunction

  // Two square clusters on each bus and a two-pixel cluster across each boundary, both layers alike
  function automatic int bank_small_crossing();
    int handle;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int offset;
        offset = 10;
        if (bus > 0) begin
          push_hit(handle, layer, offset, 64 * bus, 100, BankSmallToa, BankTot);
          offset += 4;
        end
        for (int square = 0; square < 2; square++) begin
          for (int col = 0; col < 2; col++) begin
            for (int row = 0; row < 2; row++) begin
              push_hit(handle, layer, offset, 64 * bus + 20 + 20 * square + col, 50 + 100 * square + row,
                       BankSmallToa, BankTot);
              offset += 4;
            end
          end
        end
        if (bus < 7) push_hit(handle, layer, offset, 64 * bus + 63, 100, BankSmallToa, BankTot);
      end
    end
    return handle;
  endfunction

  // Crossing P ends its hits in the last cycle of its window, the watchdog inserts a start 641 cycles
  // after P, and R starts one cycle later, past a guard of 0, with boundary columns from its first
  // cycle. Two crossings with a few clusters follow, each in the cycle of the watchdog's insertion.
  task automatic bank_round(output int early_number, output int late_number);
    xing_opts_t opts;
    int handle;

    early_number = hm_counter();
    handle = bank_boundary_crossing(BankEarlyToa, 1'b1);
    $display("tb: crossing %0d: %0d words in both edge columns of every boundary, ending in the last window cycle",
             early_number, hm_xing_total(handle));
    hits.run_crossing(handle, xing_defaults(BankPeriod + 1));

    $display("tb: crossing %0d: inserted by the watchdog", hm_counter());
    opts = xing_defaults(1);
    opts.send_start = 1'b0;
    opts.inserted = 1'b1;
    hits.run_crossing(hm_xing_new(), opts);

    late_number = hm_counter();
    handle = bank_boundary_crossing(BankLateToa, 1'b0);
    $display("tb: crossing %0d: real start one cycle after the inserted one, %0d words in the edge columns from its first cycle",
             late_number, hm_xing_total(handle));
    hits.run_crossing(handle, xing_defaults(BankPeriod + 1));

    for (int index = 0; index < 2; index++) hits.run_crossing(bank_small_crossing(), xing_defaults(BankPeriod + 1));
  endtask

  // Default settings first, whose band loads of 34 leave window drops free, then the same with a
  // ROW_TOLERANCE of 0, which keeps each band at its 32 entries, so nothing may be dropped
  task automatic test_inserted_start_boundary_banks();
    int addrs[$];
    string names[$];
    int early_number[2];
    int late_number[2];
    int merged;

    addrs = {RegCntWatchdog, RegCntLateStart, RegCntIdMismatch, RegCntEdgeSingle, RegCntEdgeDouble,
             RegCntFragSingle, RegCntFragDouble};
    names = {"CNT_WATCHDOG", "CNT_LATE_START", "CNT_ID_MISMATCH", "CNT_EDGE_SINGLE", "CNT_EDGE_DOUBLE",
             "CNT_FRAG_SINGLE", "CNT_FRAG_DOUBLE"};
    // Every first-column run pairs with the last-column run of the same row, in both layers
    merged = 2 * 7 * 64;

    apply_reset();
    i2c.wait_status_bit(StatusInitDone, 1'b1);
    write_region_word(BankRegion);
    set_control(1'b0, 1'b0, 1'b1);
    burst_write(RegWdPeriod, '{BankPeriod, 0, 0});
    set_control(1'b1, 1'b1);
    i2c.wait_status_bit(StatusRunning, 1'b1);
    trailers_keep(1'b1);

    $display("tb: round 0: default ROW_TOLERANCE");
    bank_round(early_number[0], late_number[0]);
    random_with_write(3, BankPeriod + 1, RegRowTolerance, 0);
    $display("tb: round 1: ROW_TOLERANCE 0");
    bank_round(early_number[1], late_number[1]);
    random_with_write(3, BankPeriod + 1, RegControl, 1);
    sb.drain();

    // The early crossing's correlation may be cut when the real start takes its store buffer, so only its
    // merges are fixed. Only the crossings of round 1 are clear of the window limit.
    for (int round = 0; round < 2; round++) begin
      int fields[$];
      int built[$];
      fields = {FieldClusters1, FieldClusters0, FieldMerged};
      built = {896, 896, merged};
      trailer_expect_model(early_number[round], fields, built, $sformatf("round %0d early crossing", round));
      built = {1024, 1024, merged};
      if (round == 1) begin
        fields = {fields, FieldWindowDropped, FieldPassed, FieldEmitted};
        built = {built, 0, 128, 128};
      end
      trailer_expect_model(late_number[round], fields, built, $sformatf("round %0d real start after the inserted one", round));
    end
    foreach (seen_trailers[index]) begin
      if (seen_trailers[index].number == late_number[0] || seen_trailers[index].number == late_number[1]) begin
        $display("tb: frame %0d of the real start after the inserted one: window_dropped %0d, %0d stubs passed (model %0d)",
                 seen_trailers[index].number, seen_trailers[index].field[FieldWindowDropped],
                 seen_trailers[index].field[FieldPassed],
                 hm_expected_field(seen_trailers[index].number, FieldPassed));
      end
    end
    trailers_keep(1'b0);
    check_counters(addrs, names);
    sb.check_reject_counters();
    report_checks("inserted_start_boundary_banks");
  endtask

  task automatic run_cluster_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hot_right_column_latency": test_hot_right_column_latency();
      "hot_edge_column_split": test_hot_edge_column_split();
      "stale_rows_crossings": test_stale_rows_crossings();
      "edge_columns_latency": test_edge_columns_latency();
      "edge_columns_overflow_latency": test_edge_columns_overflow_latency();
      "edge_columns_back_to_back": test_edge_columns_back_to_back();
      "edge_density_random_latency": test_edge_density_random_latency();
      "inserted_start_boundary_banks": test_inserted_start_boundary_banks();
      default: found = 1'b0;
    endcase
  endtask
