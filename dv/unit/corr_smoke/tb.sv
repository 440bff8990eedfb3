// Correlation smoke test

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  localparam int unsigned MaxClusters = 300;
  localparam int unsigned BudgetBottoms = 256;
  localparam int unsigned BudgetTops = 192;
  localparam int unsigned BudgetTail = 256;

  `include "hsl_correlation_dut.svh"
  `include "hsl_correlation_driver.svh"

  longint cycle = 0;
  longint done_cycle[NumSlots];
  longint first_cand_cycle[NumSlots];
  longint end_cycle[NumSlots];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic cluster_t make_cluster(input int col_half, input int row_half,
                                            input int time_min, input int width_class,
                                            input bit wide = 1'b0);
    cluster_t result;
    result = '0;
    result.col_half = ColHalfWidth'(col_half);
    result.row_half = RowHalfWidth'(row_half);
    result.time_min = TimeWidth'(time_min);
    result.width_class = WidthClassWidth'(width_class);
    result.tot_sum = 8'd20;
    result.wide = wide;
    return result;
  endfunction

  task automatic add(input int layer, input int col_half, input int row_half, input int time_min,
                     input int width_class, input bit edge_flag = 1'b0, input bit wide = 1'b0);
    entry_t item;
    item.cluster   = make_cluster(col_half, row_half, time_min, width_class, wide);
    item.edge_flag = edge_flag;
    streams[layer][col_half>>7].push_back(item);
  endtask

  function automatic cfg_back_t make_cfg(input int bend_window, input int row_tolerance,
                                         input int dt_min, input int dt_shift);
    cfg_back_t result;
    result = '0;
    result.toa_window = 8'd4;
    result.bend_window = 4'(bend_window);
    result.row_tolerance = RowHalfWidth'(row_tolerance);
    result.dt_min = (TimeWidth + 1)'(dt_min);
    result.dt_shift = 2'(dt_shift);
    result.rt_edge[0] = 8'd0;
    result.rt_edge[1] = 8'd32;
    result.rt_edge[2] = 8'd64;
    result.rt_edge[3] = 8'd96;
    result.rt_edge[4] = 8'd128;
    result.stub_limit = 11'd600;
    return result;
  endfunction

  // Collected candidates per slot and lane
  typedef struct {
    logic [1:0] valid;
    candidate_t first;
    candidate_t second;
  } seen_t;

  seen_t seen[NumSlots][NumRegions][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (cand_ready[region] && (cand_valid[region] != 2'b00)) begin
          seen_t item;
          item.valid  = cand_valid[region];
          item.first  = cand[region][0];
          item.second = cand[region][1];
          seen[cand_slot][region].push_back(item);
          if (first_cand_cycle[cand_slot] == 0) first_cand_cycle[cand_slot] = cycle;
        end
      end
    end
  end

  // End records and store statistics
  back_stats_t  end_seen  [ NumSlots][$];
  store_stats_t stats_seen[NumLayers][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (end_valid && end_ready) begin
        end_seen[end_stats.slot].push_back(end_stats);
        end_cycle[end_stats.slot] = cycle;
        $display(
            "tb: end of slot %0d at cycle %0d: store_double %0d window_dropped %0d unprocessed %0d",
            end_stats.slot, cycle, end_stats.store_double, end_stats.window_dropped,
            end_stats.bottoms_unprocessed);
      end
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (store_stats_valid[layer]) begin
          stats_seen[layer].push_back(store_stats[layer]);
          $display("tb: store stats layer %0d slot %0d: discarded %0d region_full %0d", layer,
                   store_stats[layer].slot, store_stats[layer].clusters_discarded,
                   store_stats[layer].store_region_full);
        end
      end
    end
  end

  function automatic candidate_t expect_cand(input int region, input int bend, input int dt_bin,
                                             input int rt_bin, input int width_class,
                                             input int col_half, input int row_half);
    candidate_t result;
    result.addr.region = RegionWidth'(region);
    result.addr.bend = BendWidth'(bend);
    result.addr.dt_bin = DtBinWidth'(dt_bin);
    result.addr.rt_bin = RtBinWidth'(rt_bin);
    result.addr.width_class = WidthClassWidth'(width_class);
    result.col_half = ColHalfWidth'(col_half);
    result.row_half = RowHalfWidth'(row_half);
    return result;
  endfunction

  task automatic check_one(input int lane, input candidate_t first, input bit has_second,
                           input candidate_t second);
    if (seen[0][lane].size() != 1) begin
      fail($sformatf("lane %0d: %0d candidate pairs, expected 1", lane, seen[0][lane].size()));
      return;
    end
    if (seen[0][lane][0].valid != {has_second, 1'b1}) begin
      fail($sformatf(
           "lane %0d: valid %b, expected %b", lane, seen[0][lane][0].valid, {has_second, 1'b1}));
    end
    if (seen[0][lane][0].first !== first) begin
      fail($sformatf(
           "lane %0d: first candidate %h, expected %h", lane, seen[0][lane][0].first, first));
    end
    if (has_second && (seen[0][lane][0].second !== second)) begin
      fail($sformatf(
           "lane %0d: second candidate %h, expected %h", lane, seen[0][lane][0].second, second));
    end
  endtask

  // Check the directed crossing, held in slot 0
  task automatic check_directed();
    $display("tb: checking crossing 0");
    check_one(0, expect_cand(0, 6, 4, 0, 0, 2, 10), 1'b0, '0);
    check_one(2, expect_cand(2, -3, 4, 0, 1, 300, 100), 1'b1, expect_cand(2, 3, 5, 0, 1, 300, 100));
    check_one(3, expect_cand(3, 7, 4, 2, 0, 505, 150), 1'b0, '0);
    check_one(4, expect_cand(4, -6, 2, 1, 2, 514, 50), 1'b0, '0);
    check_one(7, expect_cand(7, -3, 5, 3, 0, 1016, 300), 1'b0, '0);
    for (int lane = 0; lane < NumRegions; lane++) begin
      if ((lane == 1 || lane == 5 || lane == 6) && seen[0][lane].size() != 0) begin
        fail($sformatf("lane %0d: %0d unexpected candidate pairs", lane, seen[0][lane].size()));
      end
    end
    if (stats_seen[0].size() == 0 || stats_seen[1].size() == 0) begin
      fail("missing store statistics of the directed crossing");
    end else begin
      if (stats_seen[0][0].clusters_discarded != 2 || stats_seen[0][0].store_region_full != 4) begin
        fail("bottom store statistics of crossing 0");
      end
      if (stats_seen[1][0].clusters_discarded != 1 || stats_seen[1][0].store_region_full != 0) begin
        fail("top store statistics of crossing 0");
      end
    end
    if (end_seen[0][0].window_dropped != 0 || end_seen[0][0].bottoms_unprocessed != 0 ||
        end_seen[0][0].store_double != 0) begin
      fail("end record of crossing 0");
    end

  endtask

  // Directed crossing: stubs inside and across regions, sensor edges, a full region, discards
  task automatic build_directed();
    add(0, 2, 10, 5, 0);
    add(1, 0, 12, 5, 0, 1'b1);
    add(1, 4, 301, 100, 0);
    add(0, 300, 100, 10, 1);
    add(1, 297, 100, 10, 0);
    add(1, 303, 102, 11, 0);
    add(1, 330, 100, 10, 0);
    add(1, 350, 100, 131, 0);
    add(1, 360, 400, 130, 0);
    add(1, 390, 200, 10, 0);
    add(1, 400, 200, 10, 0);
    add(0, 505, 150, 70, 0);
    add(1, 508, 52, 38, 0);
    add(1, 512, 151, 70, 0, 1'b1);
    add(0, 514, 50, 40, 2);
    for (int index = 0; index < 260; index++) begin
      add(0, 650 + (index >> 2), (index & 3) * 100 + 20, 20, 0);
    end
    add(0, 800, 20, 20, 3, 1'b0, 1'b1);
    add(0, 810, 20, 200, 0);
    add(0, 1016, 300, 100, 0);
    add(1, 1021, 301, 101, 1);
  endtask

  initial begin
    int budget_cycles;
    int pairs;

    idle_inputs();
    for (int slot = 0; slot < NumSlots; slot++) begin
      first_cand_cycle[slot] = 0;
      cfg_back[slot] = make_cfg(8, 4, -4, 0);
    end
    cfg_back[0].region_offset[0] = 5'b11000;
    cfg_back[0].region_offset[7] = 5'd8;
    cfg_back[1] = make_cfg(2, 511, -4, 0);

    reset_dut();

    // Crossing 0: directed stubs
    $display("tb: crossing 0, directed stubs");
    build_directed();
    send_crossing(0);
    done_cycle[0] = cycle;

    // Crossing 1: the worst lane, with a full neighbour tail band
    $display("tb: crossing 1, %0d bottoms in region 1 behind %0d tail tops", BudgetBottoms,
             BudgetTail);
    for (int index = 0; index < BudgetTail; index++) begin
      add(1, 92 + 2 * (index / 22), (index % 22) * 10, 10, 0);
    end
    for (int index = 0; index < BudgetTops; index++) begin
      add(1, 128 + 2 * (index / 3), (index % 3) * 80, 10, 0);
    end
    for (int index = 0; index < BudgetBottoms; index++) begin
      add(0, 128 + 2 * (index >> 2), (index & 3) * 60, 10, 0);
    end
    send_crossing(1);
    done_cycle[1] = cycle;

    // Wait for both ends
    fork
      begin
        wait (end_seen[0].size() == 1 && end_seen[1].size() == 1);
      end
      begin
        repeat (5000) @(posedge clk);
        fail("time-out waiting for the end records");
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);

    check_directed();

    // Crossing 1 results
    $display("tb: checking crossing 1");
    pairs = 0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      for (int index = 0; index < seen[1][lane].size(); index++) begin
        if (lane != 1) fail($sformatf("crossing 1: candidate on lane %0d", lane));
        if (seen[1][lane][index].valid != 2'b11) fail("crossing 1: bottom with one candidate");
        if (seen[1][lane][index].first.addr.bend != 5'd0)
          fail("crossing 1: best candidate not at bend 0");
        pairs++;
      end
    end
    if (pairs != BudgetBottoms)
      fail($sformatf("crossing 1: %0d candidate pairs, expected %0d", pairs, BudgetBottoms));
    if (end_seen[1][0].window_dropped != 0) fail("crossing 1: window dropped entries");
    budget_cycles = int'(end_cycle[1] - (done_cycle[1] > end_cycle[0] ? done_cycle[1] : end_cycle[0]));
    $display(
        "tb: crossing 1 lane cycles: first candidate %0d, end %0d cycles after its start",
        int'(first_cand_cycle[1] - (done_cycle[1] > end_cycle[0] ? done_cycle[1] : end_cycle[0])),
        budget_cycles);

    // Reset in the middle of a crossing, then repeat the directed crossing at once
    $display("tb: reset while a crossing is written");
    build_directed();
    fork
      begin
        send_crossing(2);
        done_cycle[2] = cycle;
      end
      begin
        repeat (60) @(posedge clk);
      end
    join_any
    disable fork;
    rst_n <= 1'b0;
    rst_tmr_n <= 3'b000;
    cluster_valid <= '0;
    cluster_done <= '0;
    repeat (3) @(posedge clk);
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int region = 0; region < NumRegions; region++) begin
        streams[layer][region].delete();
      end
      stats_seen[layer].delete();
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      end_seen[slot].delete();
      first_cand_cycle[slot] = 0;
      for (int lane = 0; lane < NumRegions; lane++) seen[slot][lane].delete();
    end
    rst_n <= 1'b1;
    rst_tmr_n <= 3'b111;
    $display("tb: directed crossing again from the first cycle after reset");
    build_directed();
    send_crossing(0);
    done_cycle[0] = cycle;
    fork
      begin
        wait (end_seen[0].size() == 1);
      end
      begin
        repeat (3000) @(posedge clk);
        fail("time-out waiting for the end record after reset");
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
    check_directed();

    finish_test(errors);
  end

endmodule
