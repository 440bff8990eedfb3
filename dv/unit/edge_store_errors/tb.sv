// Edge-column store error unit test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  // Boundary 3: the left column is the last column of bus 2, the right column the first of bus 3
  localparam int Boundary = 3;
  localparam int LeftCol = Boundary * ColsPerBus - 1;
  localparam int RightCol = Boundary * ColsPerBus;
  localparam int RowsPerWord = 4;
  localparam int NumGroups = NumRows / RowsPerWord;
  localparam int CrossingSpacing = 640;
  localparam int DoneTimeout = 2000;
  localparam int HitTime = 20;
  localparam int HitTot = 3;
  localparam int ToaWindow = 4;

  typedef struct {
    int region;
    int col_half;
    int row_half;
    int width_class;
    int time_min;
    int tot_sum;
    int edge_flag;
  } expect_t;

  `include "hsl_cluster_layer_dut.svh"

  assign rst_tmr_n = {3{rst_n}};

  // Errors to plant, by group, in the right (first-column) and left (last-column) store. Each is
  // flipped once, just after its word is written, so that the word's only read sees it.
  logic [NumGroups-1:0][1:0] right_plan = '0;
  logic [NumGroups-1:0][1:0] left_plan = '0;
  int                        planted = 0;

  int right_width;
  int left_width;

  initial begin
    right_width = $bits(dut.g_bus[Boundary].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram.wdata_i);
    left_width = $bits(dut.g_bus[Boundary-1].u_clusterer.u_edges.g_last.u_column.u_rows.u_ram.wdata_i);
  end

  function automatic logic [127:0] error_mask(int bits, int group, int width);
    logic [127:0] mask;
    mask = 128'(1) << ((group * 11 + 5) % width);
    if (bits == 2) mask |= 128'(1) << ((group * 11 + 6) % width);
    return mask;
  endfunction

  logic       right_written = 1'b0;
  logic       left_written = 1'b0;
  int         right_address;
  int         left_address;

  always @(posedge clk) begin
    right_written <= dut.g_bus[Boundary].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram.req_i &&
                     dut.g_bus[Boundary].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram.we_i;
    right_address <= int'(dut.g_bus[Boundary].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram.addr_i);
    left_written <= dut.g_bus[Boundary-1].u_clusterer.u_edges.g_last.u_column.u_rows.u_ram.req_i &&
                    dut.g_bus[Boundary-1].u_clusterer.u_edges.g_last.u_column.u_rows.u_ram.we_i;
    left_address <= int'(dut.g_bus[Boundary-1].u_clusterer.u_edges.g_last.u_column.u_rows.u_ram.addr_i);
  end

  always @(negedge clk) begin
    if (right_written && right_plan[right_address % NumGroups] != 0) begin
      dut.g_bus[Boundary].u_clusterer.u_edges.g_first.u_column.u_rows.u_ram.mem[right_address] ^=
          error_mask(int'(right_plan[right_address % NumGroups]), right_address % NumGroups, right_width);
      right_plan[right_address % NumGroups] = '0;
      planted++;
    end
    if (left_written && left_plan[left_address % NumGroups] != 0) begin
      dut.g_bus[Boundary-1].u_clusterer.u_edges.g_last.u_column.u_rows.u_ram.mem[left_address] ^=
          error_mask(int'(left_plan[left_address % NumGroups]), left_address % NumGroups, left_width);
      left_plan[left_address % NumGroups] = '0;
      planted++;
    end
  end

  // Collected outputs
  expect_t seen[$];
  int      single_seen = 0;
  int      double_seen = 0;
  int      done_seen = 0;
  int      stats_clusters;
  int      stats_merged;
  bit      stats_flag;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (cluster_valid[region]) begin
          seen.push_back('{
              region: region,
              col_half: int'(cluster[region].col_half),
              row_half: int'(cluster[region].row_half),
              width_class: int'(cluster[region].width_class),
              time_min: int'(cluster[region].time_min),
              tot_sum: int'(cluster[region].tot_sum),
              edge_flag: int'(cluster_edge[region])
          });
        end
      end
      single_seen += int'(edge_single);
      double_seen += int'(edge_double);
      if (stats_valid) begin
        stats_clusters = int'(stats.clusters);
        stats_merged = int'(stats.fragments_merged);
        stats_flag = stats.edge_double;
      end
      if (done) done_seen++;
    end
  end

  // Expected clusters of the specification's merge rule
  function automatic expect_t pair_at(int first_row, int last_row, int pixels);
    return '{
        region: Boundary - 1,
        col_half: LeftCol + RightCol,
        row_half: first_row + last_row,
        width_class: 1,
        time_min: HitTime,
        tot_sum: pixels * HitTot,
        edge_flag: 0
    };
  endfunction

  function automatic expect_t lone_left(int row);
    return '{
        region: Boundary - 1,
        col_half: 2 * LeftCol,
        row_half: 2 * row,
        width_class: 0,
        time_min: HitTime,
        tot_sum: HitTot,
        edge_flag: 0
    };
  endfunction

  function automatic expect_t lone_right(int row);
    return '{
        region: Boundary,
        col_half: 2 * RightCol,
        row_half: 2 * row,
        width_class: 0,
        time_min: HitTime,
        tot_sum: HitTot,
        edge_flag: 1
    };
  endfunction

  // Pixels of one crossing, each list in row order
  int left_rows[$];
  int right_rows[$];

  task automatic run_crossing(int index);
    int left_at = 0;
    int right_at = 0;
    slot = SlotWidth'(index % NumSlots);
    while (left_at < left_rows.size() || right_at < right_rows.size()) begin
      @(negedge clk);
      valid = '0;
      hit = '0;
      if (left_at < left_rows.size()) begin
        valid[Boundary-1] = 1'b1;
        hit[Boundary-1] = '{col: ColWidth'(LeftCol), row: RowWidth'(left_rows[left_at]),
                            time_rel: TimeWidth'(HitTime), tot: TotWidth'(HitTot)};
        left_at++;
      end
      if (right_at < right_rows.size()) begin
        valid[Boundary] = 1'b1;
        hit[Boundary] = '{col: ColWidth'(RightCol), row: RowWidth'(right_rows[right_at]),
                          time_rel: TimeWidth'(HitTime), tot: TotWidth'(HitTot)};
        right_at++;
      end
      last = (left_at == left_rows.size() && right_at == right_rows.size());
    end
    @(negedge clk);
    valid = '0;
    last = 1'b0;
  endtask

  // Run one crossing and compare its clusters, counters and flag with the expected ones
  task automatic check_crossing(string name, int index, expect_t expected[$], int singles, int doubles,
                                bit flag);
    int single_before = single_seen;
    int double_before = double_seen;
    int done_before = done_seen;
    int waited = 0;
    seen.delete();
    $display("tb: %s: %0d left and %0d right pixels, %0d errors to plant", name, left_rows.size(),
             right_rows.size(), $countones({right_plan, left_plan}));
    run_crossing(index);
    while (done_seen == done_before && waited < DoneTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (done_seen == done_before) begin
      fail($sformatf("%s: crossing not done within %0d cycles", name, DoneTimeout));
      return;
    end
    repeat (4) @(posedge clk);
    if (right_plan != '0 || left_plan != '0) fail($sformatf("%s: an error was not planted", name));
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d clusters, expected %0d", name, seen.size(), expected.size()));
    end
    foreach (expected[k]) begin
      int found = -1;
      foreach (seen[j]) if (seen[j] == expected[k]) found = j;
      if (found < 0) begin
        fail($sformatf("%s: missing cluster region %0d col_half %0d row_half %0d class %0d tot %0d edge %0d",
                       name, expected[k].region, expected[k].col_half, expected[k].row_half,
                       expected[k].width_class, expected[k].tot_sum, expected[k].edge_flag));
      end else begin
        seen.delete(found);
      end
    end
    foreach (seen[j]) begin
      fail($sformatf("%s: unexpected cluster region %0d col_half %0d row_half %0d class %0d tot %0d", name,
                     seen[j].region, seen[j].col_half, seen[j].row_half, seen[j].width_class,
                     seen[j].tot_sum));
    end
    if (single_seen - single_before != singles) begin
      fail($sformatf("%s: %0d corrected words counted, expected %0d", name, single_seen - single_before,
                     singles));
    end
    if (double_seen - double_before != doubles) begin
      fail($sformatf("%s: %0d double-error words counted, expected %0d", name,
                     double_seen - double_before, doubles));
    end
    if (stats_flag != flag) fail($sformatf("%s: edge_double %0d, expected %0d", name, stats_flag, flag));
    if (stats_clusters != expected.size()) begin
      fail($sformatf("%s: trailer count %0d clusters, expected %0d", name, stats_clusters,
                     expected.size()));
    end
    $display("tb: %s: %0d clusters, %0d corrected, %0d double, flag %0d", name, expected.size(),
             single_seen - single_before, double_seen - double_before, stats_flag);
    // Keep the crossing starts apart
    repeat (CrossingSpacing) @(posedge clk);
  endtask

  initial begin
    expect_t expected[$];
    int index;

    index = 0;
    for (int s = 0; s < NumSlots; s++) begin
      cfg_back[s] = '0;
      cfg_back[s].toa_window = TimeWidth'(ToaWindow);
    end
    // A reset starts with a falling edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Four one-pixel pairs at rows 10, 20, 30 and 40, in groups 2, 5, 7 and 10
    left_rows = '{10, 20, 30, 40};
    right_rows = '{10, 20, 30, 40};

    expected = '{pair_at(10, 10, 2), pair_at(20, 20, 2), pair_at(30, 30, 2), pair_at(40, 40, 2)};
    check_crossing("clean", index++, expected, 0, 0, 1'b0);

    // A single error in every word of both sides is corrected and counted once per word
    foreach (right_rows[k]) right_plan[right_rows[k] / RowsPerWord] = 2'd1;
    foreach (left_rows[k]) left_plan[left_rows[k] / RowsPerWord] = 2'd1;
    check_crossing("single_every_word", index++, expected, 8, 0, 1'b0);

    // A double error in the right word of rows 20 to 23 empties the right column from row 20: the
    // right fragments there are never passed and are dropped, and their partners leave alone
    right_plan[2] = 2'd1;
    right_plan[5] = 2'd2;
    expected = '{pair_at(10, 10, 2), lone_left(20), lone_left(30), lone_left(40)};
    check_crossing("right_double_row_20", index++, expected, 1, 1, 1'b1);

    // The same on the left side at rows 28 to 31
    left_plan[7] = 2'd2;
    expected = '{pair_at(10, 10, 2), pair_at(20, 20, 2), lone_right(30), lone_right(40)};
    check_crossing("left_double_row_28", index++, expected, 0, 1, 1'b1);

    // A double error in the first right word: no right run is left, and the single errors
    // planted in the later right words are never counted
    right_plan[2] = 2'd2;
    right_plan[5] = 2'd1;
    right_plan[7] = 2'd1;
    right_plan[10] = 2'd1;
    expected = '{lone_left(10), lone_left(20), lone_left(30), lone_left(40)};
    check_crossing("right_double_first_word", index++, expected, 0, 1, 1'b1);

    // A right fragment on rows 18 to 21 keeps its run on rows 18 and 19 and merges through it
    left_rows = '{18, 30};
    right_rows = '{18, 19, 20, 21, 30};
    right_plan[5] = 2'd2;
    expected = '{pair_at(18, 21, 5), lone_left(30)};
    check_crossing("merge_above_double", index++, expected, 0, 1, 1'b1);

    // Clean again
    left_rows = '{10, 20, 30, 40};
    right_rows = '{10, 20, 30, 40};
    expected = '{pair_at(10, 10, 2), pair_at(20, 20, 2), pair_at(30, 30, 2), pair_at(40, 40, 2)};
    check_crossing("clean_after_errors", index++, expected, 0, 0, 1'b0);

    if (planted != 16) fail($sformatf("%0d errors planted, expected 16", planted));
    finish_test(errors);
  end

  initial begin
    #2ms;
    time_out();
  end

endmodule
