// Latency with crowded boundaries and regions, included in module tb

  localparam int CrowdWindow = 512;
  localparam int CrowdSpacing = 1400;
  localparam int CrowdTot = 6;
  localparam int CrowdStubs = 512;
  localparam int UnevenTableFull = 22;
  localparam int FlagClusterTableFull = 1 << 7;

  // Trailer fields, counted from 0
  localparam int FieldTableFull = 20;
  localparam int FieldRegionFull = 22;
  localparam int FieldFlags = 30;

  // Hits of one bus, one per cycle in column-then-row order, the first at offset first
  function automatic void push_bus(input int handle, input int layer, input int first, input int cols[$],
                                   input int rows[$], input int toas[$]);
    foreach (cols[index]) push_hit(handle, layer, first + index, cols[index], rows[index], toas[index], CrowdTot);
  endfunction

  // Check the built counts of every crossing against the model and the trailers seen
  task automatic crowd_expect(input int numbers[$], input int built[$], input string label);
    int fields[$];
    fields = {FieldClusters1, FieldClusters0, FieldMerged, FieldTableFull, FieldRegionFull, FieldWindowDropped,
              FieldPassed, FieldFlags};
    if (seen_trailers.size() != numbers.size()) begin
      fail($sformatf("%s: %0d frames seen, expected %0d", label, seen_trailers.size(), numbers.size()));
    end
    foreach (numbers[index]) trailer_expect_model(numbers[index], fields, built, label);
  endtask

  // Three-row fragments in rows 4f to 4f + 2 of both edge columns of every boundary, with times
  // alternating 20 and 40 by f, and one-pixel clusters in every fourth row of column 20 with the same
  // times. A neighbour four rows away is within the row tolerance of 8 but 20 out of time, so every
  // bottom passes one stub. Every bus ends in the last cycle of the window, and bus 7, whose first
  // column is its only one, closes its 64 fragments at the window end.
  function automatic int three_row_edges_crossing();
    int handle;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 0; bus < 8; bus++) begin
        int cols[$];
        int rows[$];
        int toas[$];
        int edges[$];

        // Column 20 of bus 0
        if (bus == 0) begin
          for (int group = 0; group < 64; group++) begin
            cols.push_back(20);
            rows.push_back(4 * group);
            toas.push_back(group % 2 ? 40 : 20);
          end
        end

        // Edge columns
        if (bus > 0) edges.push_back(64 * bus);
        if (bus < 7) edges.push_back(64 * bus + 63);
        foreach (edges[side]) begin
          for (int group = 0; group < 64; group++) begin
            for (int line = 0; line < 3; line++) begin
              cols.push_back(edges[side]);
              rows.push_back(4 * group + line);
              toas.push_back(group % 2 ? 40 : 20);
            end
          end
        end
        push_bus(handle, layer, CrowdWindow - cols.size(), cols, rows, toas);
      end
    end
    return handle;
  endfunction

  // Trailer latency with three-row fragments on both sides of every boundary that end in the last cycle
  // of the window, at a bend window of 0 and a row tolerance of 8
  task automatic test_three_row_edges_latency();
    int numbers[$];
    bring_up();
    i2c.reg_write(RegBendWindow, 0);
    i2c.reg_write(RegRowTolerance, 8);
    hm_require_exact(1);
    edge_trailers_start();
    for (int index = 0; index < 2; index++) begin
      int handle;
      numbers.push_back(hm_counter());
      handle = three_row_edges_crossing();
      $display("tb: crossing %0d: three-row fragments at every boundary, every bus ending in window cycle %0d, %0d words",
               numbers[index], CrowdWindow - 1, hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(CrowdSpacing));
    end
    sb.drain();
    edge_trailers_report(1'b0);
    crowd_expect(numbers, '{512, 512, 896, 0, 0, 0, CrowdStubs, 0}, "three-row edge fragments");
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("three_row_edges_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  // Trailer latency of two 512-stub crossings of full edge columns 640 cycles apart, with the window
  // closed by IDLE_CLOSE
  task automatic test_edge_columns_idle_close_latency();
    int numbers[$];
    bring_up();
    i2c.reg_write(RegIdleClose, 8);
    hm_require_exact(1);
    edge_trailers_start();
    for (int index = 0; index < 2; index++) begin
      int handle;
      numbers.push_back(hm_counter());
      handle = edge_columns_stubs_crossing();
      $display("tb: crossing %0d: one full column a side at every boundary, %0d words", numbers[index],
               hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(640));
    end
    sb.drain();
    edge_trailers_report(1'b0);
    crowd_expect(numbers, '{512, 512, 896, 0, 0, 0, CrowdStubs, 0}, "full edge columns, idle close 8");
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("edge_columns_idle_close_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  // Region 2 holds one-pixel tops three rows apart in columns 189 and 187 and in rows 0 to 84 of column
  // 185, 201 in all, so lane 3 takes in a full tail band of the left neighbour. Region 3 holds a bottom
  // and a top in every column from 192 to 255, in rows 64k of even columns and 64k + 32 of odd ones. At
  // a bend window of 2 and a row tolerance of 64 every bottom has its top at bend 0 and a top at bend -2,
  // 2 or both, so it passes two stubs. Every bus sends one hit per cycle from the start.
  // Columns 187 and 189 each hold 86 one-pixel clusters open at once, so 22 of each leave as table-full
  // clusters and set cluster_table_full. They stay tops of region 2 all the same.
  function automatic int uneven_regions_crossing();
    int handle;
    handle = hm_xing_new();
    for (int layer = 0; layer < 2; layer++) begin
      for (int bus = 2; bus < 4; bus++) begin
        int cols[$];
        int rows[$];
        int toas[$];

        // Tail band of region 2
        if (bus == 2 && layer == 1) begin
          for (int col = 185; col <= 189; col += 2) begin
            for (int row = 0; row < (col == 185 ? 85 : 256); row += 3) begin
              cols.push_back(col);
              rows.push_back(row);
              toas.push_back(100);
            end
          end
        end

        // Grid of region 3
        if (bus == 3) begin
          for (int col = 192; col < 256; col++) begin
            for (int band = 0; band < 4; band++) begin
              cols.push_back(col);
              rows.push_back(64 * band + (col % 2 ? 32 : 0));
              toas.push_back(100);
            end
          end
        end
        push_bus(handle, layer, 0, cols, rows, toas);
      end
    end
    return handle;
  endfunction

  // Trailer latency when 512 stubs come from one region whose lane also reads a crowded left neighbour
  task automatic test_uneven_regions_latency();
    int numbers[$];
    bring_up();
    i2c.reg_write(RegBendWindow, 2);
    i2c.reg_write(RegRowTolerance, 64);
    i2c.reg_write(RegIdleClose, 8);
    hm_require_exact(1);
    edge_trailers_start();
    for (int index = 0; index < 2; index++) begin
      int handle;
      numbers.push_back(hm_counter());
      handle = uneven_regions_crossing();
      $display("tb: crossing %0d: 201 tops in the tail of region 2, 256 pairs in region 3, %0d words",
               numbers[index], hm_xing_total(handle));
      hits.run_crossing(handle, xing_defaults(CrowdSpacing));
    end
    sb.drain();
    edge_trailers_report(1'b0);
    crowd_expect(numbers, '{457, 256, 0, 2 * UnevenTableFull, 0, 0, CrowdStubs, FlagClusterTableFull},
                 "uneven regions");
    i2c.reg_check_model(RegCntClusterTableFull, "CNT_CLUSTER_TABLE_FULL");
    sb.check_reject_counters();
    report_checks("uneven_regions_latency");
    $display("tb: most stubs passed in one crossing: %0d", hm_passed_max());
    check_latency(700);
  endtask

  task automatic run_latency_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "three_row_edges_latency": test_three_row_edges_latency();
      "edge_columns_idle_close_latency": test_edge_columns_idle_close_latency();
      "uneven_regions_latency": test_uneven_regions_latency();
      default: found = 1'b0;
    endcase
  endtask
