// Correlation with a dt window far from zero

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  `include "hsl_correlation_dut.svh"
  `include "hsl_correlation_driver.svh"

  task automatic add(input int layer, input int col_half, input int row_half, input int time_min);
    entry_t item;
    item.cluster = '0;
    item.cluster.col_half = ColHalfWidth'(col_half);
    item.cluster.row_half = RowHalfWidth'(row_half);
    item.cluster.time_min = TimeWidth'(time_min);
    item.cluster.tot_sum = 8'd20;
    item.edge_flag = 1'b0;
    streams[layer][col_half>>7].push_back(item);
  endtask

  function automatic cfg_back_t make_cfg(input int dt_min, input int dt_shift);
    cfg_back_t result;
    result = '0;
    result.toa_window = 8'd4;
    result.bend_window = 4'd8;
    result.row_tolerance = RowHalfWidth'(4);
    result.dt_min = (TimeWidth + 1)'(dt_min);
    result.dt_shift = 2'(dt_shift);
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      result.rt_edge[edge_index] = 8'(32 * edge_index);
    end
    result.stub_limit = 11'd600;
    return result;
  endfunction

  // Collect candidate pairs per slot and lane, and the end records
  typedef struct {
    logic [1:0] valid;
    candidate_t first;
  } seen_t;

  seen_t       seen    [NumSlots][NumRegions] [$];
  back_stats_t end_seen[NumSlots][         $];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (cand_ready[region] && (cand_valid[region] != 2'b00)) begin
          seen_t item;
          item.valid = cand_valid[region];
          item.first = cand[region][0];
          seen[cand_slot][region].push_back(item);
        end
      end
      if (end_valid && end_ready) end_seen[end_stats.slot].push_back(end_stats);
    end
  end

  // Check that a lane gave exactly one pair with one candidate
  task automatic expect_one(input int slot, input int lane, input int bend, input int dt_bin,
                            input int rt_bin, input int col_half, input int row_half);
    candidate_t got;
    if (seen[slot][lane].size() != 1) begin
      fail($sformatf(
           "slot %0d lane %0d: %0d candidate pairs, expected 1", slot, lane, seen[slot][lane].size()
           ));
      return;
    end
    got = seen[slot][lane][0].first;
    if (seen[slot][lane][0].valid != 2'b01) begin
      fail($sformatf(
           "slot %0d lane %0d: valid %b, expected 01", slot, lane, seen[slot][lane][0].valid));
    end
    if (got.addr.region != RegionWidth'(lane) || got.addr.bend != BendWidth'(bend) ||
        got.addr.dt_bin != DtBinWidth'(dt_bin) || got.addr.rt_bin != RtBinWidth'(rt_bin) ||
        got.col_half != ColHalfWidth'(col_half) || got.row_half != RowHalfWidth'(row_half)) begin
      fail($sformatf(
           "slot %0d lane %0d: region %0d bend %0d dt_bin %0d rt_bin %0d at %0d/%0d, expected %0d %0d %0d %0d at %0d/%0d",
           slot,
           lane,
           got.addr.region,
           $signed(
               got.addr.bend
           ),
           got.addr.dt_bin,
           got.addr.rt_bin,
           got.col_half,
           got.row_half,
           lane,
           bend,
           dt_bin,
           rt_bin,
           col_half,
           row_half
           ));
    end
  endtask

  task automatic expect_none(input int slot, input int lane);
    if (seen[slot][lane].size() != 0) begin
      fail($sformatf(
           "slot %0d lane %0d: %0d candidate pairs, expected none",
           slot,
           lane,
           seen[slot][lane].size()
           ));
    end
  endtask

  initial begin
    idle_inputs();
    for (int slot = 0; slot < NumSlots; slot++) cfg_back[slot] = make_cfg(-4, 0);
    cfg_back[0] = make_cfg(-60, 0);
    cfg_back[1] = make_cfg(40, 1);

    reset_dut();

    // Crossing 0: window [-60, -53], a pair inside, a pair at each edge, pairs just outside
    $display("tb: crossing 0, DT_MIN -60, DT_SHIFT 0");
    add(0, 20, 10, 100);
    add(1, 22, 10, 43);
    add(0, 300, 100, 100);
    add(1, 302, 100, 70);
    add(0, 520, 50, 100);
    add(1, 521, 50, 40);
    add(0, 800, 20, 100);
    add(1, 801, 20, 47);
    add(1, 803, 20, 48);
    send_crossing(0);

    // Crossing 1: window [40, 55] in bins of two
    $display("tb: crossing 1, DT_MIN 40, DT_SHIFT 1");
    add(0, 150, 30, 20);
    add(1, 151, 30, 70);
    add(0, 400, 30, 20);
    add(1, 401, 30, 76);
    send_crossing(1);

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

    $display("tb: checking candidates");
    expect_one(0, 0, 2, 3, 3, 20, 10);
    expect_none(0, 2);
    expect_one(0, 4, 1, 0, 3, 520, 50);
    expect_one(0, 6, 1, 7, 3, 800, 20);
    expect_one(1, 1, 1, 5, 0, 150, 30);
    expect_none(1, 3);
    for (int slot = 0; slot < 2; slot++) begin
      if (end_seen[slot].size() == 1 && (end_seen[slot][0].bottoms_unprocessed != 0 ||
                                         end_seen[slot][0].window_dropped != 0)) begin
        fail($sformatf(
             "slot %0d: end record with unprocessed %0d, window_dropped %0d",
             slot,
             end_seen[slot][0].bottoms_unprocessed,
             end_seen[slot][0].window_dropped
             ));
      end
    end

    finish_test(errors);
  end

endmodule
