// Cluster layer smoke test

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  typedef struct {
    int region;
    int col_half;
    int row_half;
    int width_class;
    int time_min;
    int tot_sum;
    int wide;
    int overflow;
    int edge_flag;
  } expect_t;

  typedef struct {
    int col;
    int row;
    int time_rel;
    int tot;
  } pixel_t;

  `include "hsl_cluster_layer_dut.svh"

  pixel_t bus_hits[BusesPerLayer][$];
  pixel_t follow_hits[BusesPerLayer][$];
  expect_t expected[$];
  expect_t seen[$];
  cluster_stats_t last_stats;
  int crossing_index;
  int cycle;

  assign rst_tmr_n = {3{rst_n}};

  // Collect every cluster that leaves
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (cluster_valid[region]) begin
          seen.push_back('{region, int'(cluster[region].col_half), int'(cluster[region].row_half),
                         int'(cluster[region].width_class), int'(cluster[region].time_min),
                         int'(cluster[region].tot_sum), int'(cluster[region].wide),
                         int'(cluster[region].overflow), int'(cluster_edge[region])});
        end
      end
      if (stats_valid) last_stats = stats;
      if (seu) begin
        $error("tb: voter mismatch without an upset");
        errors++;
      end
    end
  end

  function automatic void add_hit(int col, int row, int time_rel, int tot);
    bus_hits[col/ColsPerBus].push_back('{col, row, time_rel, tot});
  endfunction

  function automatic void add_gap(int bus, int cycles);
    repeat (cycles) bus_hits[bus].push_back('{-1, 0, 0, 0});
  endfunction

  function automatic void expect_cluster(int region, int col_half, int row_half, int width_class,
                                         int time_min, int tot_sum, int wide, int overflow,
                                         int edge_flag);
    expected.push_back('{region, col_half, row_half, width_class, time_min, tot_sum, wide, overflow,
                       edge_flag});
  endfunction

  // Drive the queued hits, one per bus per cycle, and the crossing end in the cycle after them
  task automatic drive_crossing(int index);
    int busy;
    do begin
      busy = 0;
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        if (bus_hits[bus].size() > 0 && bus_hits[bus][0].col < 0) begin
          void'(bus_hits[bus].pop_front());
          valid[bus] <= 1'b0;
          busy = 1;
        end else if (bus_hits[bus].size() > 0) begin
          pixel_t pixel = bus_hits[bus].pop_front();
          valid[bus] <= 1'b1;
          hit[bus] <= '{
              col: ColWidth'(pixel.col),
              row: RowWidth'(pixel.row),
              time_rel: TimeWidth'(pixel.time_rel),
              tot: TotWidth'(pixel.tot)
          };
          busy = 1;
        end else begin
          valid[bus] <= 1'b0;
        end
      end
      if (!busy) begin
        last <= 1'b1;
        slot <= SlotWidth'(index);
      end
      @(posedge clk);
    end while (busy);
    valid <= '0;
    last  <= 1'b0;
  endtask

  task automatic wait_done(string name, int index);
    int timeout;
    timeout = 0;
    while (!done && timeout < 2000) begin
      @(posedge clk);
      timeout++;
    end
    if (!done) begin
      $error("tb: %s did not finish", name);
      errors++;
    end else if (done_slot != SlotWidth'(index)) begin
      $error("tb: %s done for slot %0d", name, done_slot);
      errors++;
    end
    @(posedge clk);
  endtask

  // Compare the clusters seen with the expected ones as multisets
  function automatic void compare_clusters(string name);
    foreach (expected[index]) begin
      int found = -1;
      foreach (seen[other]) if (found < 0 && seen[other] == expected[index]) found = other;
      if (found < 0) begin
        $error("tb: %s missing cluster region %0d col_half %0d row_half %0d", name,
               expected[index].region, expected[index].col_half, expected[index].row_half);
        errors++;
      end else begin
        seen.delete(found);
      end
    end
    foreach (seen[index]) begin
      $error("tb: %s unexpected cluster region %0d col_half %0d row_half %0d tot %0d", name,
             seen[index].region, seen[index].col_half, seen[index].row_half, seen[index].tot_sum);
      errors++;
    end
  endfunction

  // Run the queued crossing and compare what leaves with the expected clusters
  task automatic run_crossing(string name, int merged, int table_full_count);
    int wide_count;
    seen.delete();
    drive_crossing(crossing_index);
    wait_done(name, crossing_index);
    @(posedge clk);
    wide_count = 0;
    foreach (expected[index]) wide_count += expected[index].wide;
    compare_clusters(name);
    if (int'(last_stats.clusters) != expected.size() ||
        int'(last_stats.fragments_merged) != merged || int'(last_stats.wide_clusters) != wide_count ||
        int'(last_stats.table_full_clusters) != table_full_count) begin
      $error("tb: %s stats clusters %0d merged %0d wide %0d table full %0d", name,
             last_stats.clusters, last_stats.fragments_merged, last_stats.wide_clusters,
             last_stats.table_full_clusters);
      errors++;
    end
    $display("tb: %s finished with %0d clusters", name, expected.size());
    expected.delete();
    crossing_index++;
  endtask

  // Two crossings, the second starting in the cycle after the first one's end
  task automatic run_back_to_back(string name);
    seen.delete();
    drive_crossing(crossing_index);
    foreach (follow_hits[bus]) begin
      bus_hits[bus] = follow_hits[bus];
      follow_hits[bus].delete();
    end
    drive_crossing(crossing_index + 1);
    wait_done(name, crossing_index);
    wait_done(name, crossing_index + 1);
    @(posedge clk);
    compare_clusters(name);
    $display("tb: %s finished with %0d clusters", name, expected.size());
    expected.delete();
    crossing_index += 2;
  endtask

  initial begin
    valid = '0;
    hit   = '0;
    last  = 1'b0;
    slot  = '0;
    #1 rst_n = 1'b0;
    for (int index = 0; index < NumSlots; index++) begin
      cfg_back[index] = '0;
      cfg_back[index].toa_window = TimeWidth'(4);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Isolated hits
    add_hit(140, 50, 10, 5);
    add_hit(300, 0, 200, 31);
    expect_cluster(2, 280, 100, 0, 10, 5, 0, 0, 0);
    expect_cluster(4, 600, 0, 0, 200, 31, 0, 0, 0);
    run_crossing("isolated", 0, 0);

    // A 2x2 cluster
    add_hit(200, 10, 20, 3);
    add_hit(200, 11, 21, 4);
    add_hit(201, 10, 22, 5);
    add_hit(201, 11, 20, 6);
    expect_cluster(3, 401, 21, 1, 20, 18, 0, 0, 0);
    run_crossing("two_by_two", 0, 0);

    // Clusters across the boundary between bus 1 and bus 2
    add_hit(127, 30, 5, 7);
    add_hit(127, 40, 9, 1);
    add_hit(128, 30, 6, 8);
    add_hit(128, 40, 9, 2);
    add_hit(129, 40, 9, 3);
    expect_cluster(1, 255, 60, 1, 5, 15, 0, 0, 0);
    expect_cluster(2, 256, 80, 2, 9, 6, 0, 0, 1);
    run_crossing("bus_boundary", 2, 0);

    // 128 isolated hits in one column: 64 open, the rest overflow
    for (int row = 0; row < NumRows; row += 2) begin
      add_hit(260, row, 7, 1);
      expect_cluster(4, 520, 2 * row, 0, 7, 1, 0, row >= 128, 0);
    end
    run_crossing("column_128_isolated", 0, 64);

    // A fully hot column
    for (int row = 0; row < NumRows; row++) add_hit(330, row, 40, 1);
    expect_cluster(5, 660, 255, 0, 40, 255, 1, 0, 0);
    run_crossing("hot_column", 0, 0);

    // In-time touching hits of the last column: the cluster stays open past (63, 80)
    for (int row = 80; row <= 83; row++) add_hit(62, row, 40, 1);
    add_hit(63, 80, 40, 2);
    add_hit(63, 83, 40, 3);
    expect_cluster(0, 125, 163, 1, 40, 9, 0, 0, 0);
    run_crossing("last_column_touch", 0, 0);

    // Left fragments with two runs: one merges through its second run, one is split by another
    // fragment's run in between
    for (int row = 90; row <= 93; row++) add_hit(62, row, 10, 1);
    add_hit(62, 101, 10, 1);
    add_hit(62, 102, 10, 1);
    add_hit(63, 90, 10, 1);
    add_hit(63, 93, 10, 1);
    add_hit(63, 100, 10, 1);
    add_hit(63, 101, 100, 2);
    add_hit(63, 102, 100, 2);
    add_hit(63, 103, 10, 1);
    add_hit(64, 93, 10, 4);
    add_hit(64, 103, 10, 4);
    expect_cluster(0, 126, 183, 2, 10, 10, 0, 0, 0);
    expect_cluster(0, 126, 203, 0, 100, 4, 0, 0, 0);
    expect_cluster(0, 126, 203, 2, 10, 8, 0, 0, 0);
    run_crossing("left_two_runs", 2, 0);

    // Three last-column clusters that close at one later hit
    add_hit(62, 3, 200, 1);
    add_hit(62, 4, 100, 1);
    add_hit(62, 5, 0, 1);
    add_hit(63, 2, 200, 1);
    add_hit(63, 3, 100, 1);
    add_hit(63, 4, 0, 1);
    add_hit(63, 10, 50, 1);
    expect_cluster(0, 125, 5, 1, 200, 2, 0, 0, 0);
    expect_cluster(0, 125, 7, 1, 100, 2, 0, 0, 0);
    expect_cluster(0, 125, 9, 1, 0, 2, 0, 0, 0);
    expect_cluster(0, 126, 20, 0, 50, 1, 0, 0, 0);
    run_crossing("three_last_closes", 0, 0);

    // A row two columns back never looks current, even after its cluster's entry was reused
    add_hit(5, 10, 10, 1);
    for (int row = 100; row <= 108; row += 2) add_hit(7, row, 10, 2);
    add_hit(8, 10, 10, 3);
    expect_cluster(0, 10, 20, 0, 10, 1, 0, 0, 0);
    for (int row = 100; row <= 108; row += 2) expect_cluster(0, 14, 2 * row, 0, 10, 2, 0, 0, 0);
    expect_cluster(0, 16, 20, 0, 10, 3, 0, 0, 0);
    run_crossing("stale_row", 0, 0);

    // A column start still on its way to the write side leaves a row of three columns back in the
    // previous column's plane
    add_hit(4, 10, 10, 1);
    add_hit(4, 100, 10, 2);
    add_hit(4, 102, 10, 3);
    add_hit(6, 50, 10, 4);
    add_hit(7, 10, 10, 5);
    expect_cluster(0, 8, 20, 0, 10, 1, 0, 0, 0);
    expect_cluster(0, 8, 200, 0, 10, 2, 0, 0, 0);
    expect_cluster(0, 8, 204, 0, 10, 3, 0, 0, 0);
    expect_cluster(0, 12, 100, 0, 10, 4, 0, 0, 0);
    expect_cluster(0, 14, 20, 0, 10, 5, 0, 0, 0);
    run_crossing("pending_column_start", 0, 0);

    // After a skipped column the replaced row is not the previous column's, even when the next hit
    // reads it after the write
    add_hit(2, 10, 10, 1);
    add_hit(5, 10, 10, 2);
    add_gap(0, 4);
    add_hit(5, 11, 10, 3);
    expect_cluster(0, 4, 20, 0, 10, 1, 0, 0, 0);
    expect_cluster(0, 10, 21, 0, 10, 5, 0, 0, 0);
    run_crossing("replaced_row_after_skip", 0, 0);

    // Rows that still carry an absorbed label join the survivor, one, two and more hits later
    add_hit(20, 0, 10, 1);
    add_hit(20, 2, 10, 2);
    add_hit(21, 1, 10, 3);
    add_hit(21, 3, 10, 4);
    add_hit(22, 2, 10, 5);
    add_hit(22, 3, 10, 6);
    add_hit(23, 3, 10, 7);
    expect_cluster(0, 43, 3, 3, 10, 28, 0, 0, 0);
    run_crossing("absorbed_rows", 0, 0);

    // 63 of 64 open clusters close at one hit and leave from their entries
    for (int row = 0; row < NumRows; row += 4) add_hit(270, row, 10, 1);
    add_hit(271, 0, 10, 2);
    add_hit(271, 255, 10, 3);
    for (int row = 4; row < NumRows; row += 4) expect_cluster(4, 540, 2 * row, 0, 10, 1, 0, 0, 0);
    expect_cluster(4, 541, 0, 1, 10, 3, 0, 0, 0);
    expect_cluster(4, 542, 510, 0, 10, 3, 0, 0, 0);
    run_crossing("table_closes_at_once", 0, 0);

    // A crossing that starts right behind the previous one's end finds nothing of it in the line
    // buffer
    add_hit(150, 20, 10, 1);
    add_hit(150, 21, 10, 2);
    follow_hits[2].push_back('{151, 21, 10, 4});
    follow_hits[2].push_back('{151, 22, 10, 8});
    expect_cluster(2, 300, 41, 0, 10, 3, 0, 0, 0);
    expect_cluster(2, 302, 43, 0, 10, 12, 0, 0, 0);
    run_back_to_back("back_to_back");

    finish_test(errors);
  end

endmodule
