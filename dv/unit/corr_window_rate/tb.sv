// Correlator lane rate on an even grid at the band edges

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  // A lane with a full window must compare one bottom per cycle, so the candidate pairs of its 256
  // bottoms leave within this many cycles of its first one when the table always accepts
  localparam int unsigned GridColumns = 512;
  localparam int unsigned BottomsPerLane = 256;
  localparam int unsigned RateSpan = BottomsPerLane + 8;
  localparam int unsigned GridTime = 100;
  localparam int unsigned BendWindow = 15;
  localparam int DtMin = -4;

  `include "hsl_correlation_dut.svh"
  `include "hsl_correlation_driver.svh"

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Two-row cluster of column col: rows 64k and 64k + 1 in even columns, 64k + 32 and 64k + 33
  // in odd ones, so every top of an even column lies on the lower edge of its band
  function automatic cluster_t grid_cluster(input int col, input int band);
    cluster_t result;
    result = '0;
    result.col_half = ColHalfWidth'(2 * col);
    result.row_half = RowHalfWidth'(128 * band + ((col % 2) != 0 ? 65 : 1));
    result.time_min = TimeWidth'(GridTime);
    result.width_class = '0;
    result.tot_sum = 8'd10;
    return result;
  endfunction

  // Push the clusters of one layer in closing order, in which the top cluster of a column closes
  // after the first one of the next column
  task automatic add_grid(input int layer);
    entry_t item;
    item.edge_flag = 1'b0;
    for (int col = 0; col < GridColumns; col++) begin
      int region;
      region = col / (GridColumns / NumRegions);
      if ((col % (GridColumns / NumRegions)) == 0) begin
        item.cluster = grid_cluster(col, 0);
        streams[layer][region].push_back(item);
      end
      for (int band = 1; band < 3; band++) begin
        item.cluster = grid_cluster(col, band);
        streams[layer][region].push_back(item);
      end
      if (((col + 1) % (GridColumns / NumRegions)) != 0) begin
        item.cluster = grid_cluster(col + 1, 0);
        streams[layer][region].push_back(item);
      end
      item.cluster = grid_cluster(col, 3);
      streams[layer][region].push_back(item);
    end
  endtask

  function automatic cfg_back_t make_cfg(input int offset, input int row_tolerance);
    cfg_back_t result;
    result = '0;
    result.toa_window = 8'd4;
    result.bend_window = 4'(BendWindow);
    result.row_tolerance = RowHalfWidth'(row_tolerance);
    result.dt_min = (TimeWidth + 1)'(DtMin);
    result.dt_shift = 2'd0;
    result.rt_edge[0] = 8'd0;
    result.rt_edge[1] = 8'd32;
    result.rt_edge[2] = 8'd64;
    result.rt_edge[3] = 8'd96;
    result.rt_edge[4] = 8'd128;
    result.stub_limit = 11'd600;
    for (int region = 0; region < NumRegions; region++) begin
      result.region_offset[region] = BendWidth'(offset);
    end
    return result;
  endfunction

  // Best two bends of a bottom: tops of the same rows lie 4m half-pixels away, ranked by
  // magnitude, then by the smaller bend
  function automatic void expected_bends(input int col_half, input int offset, output int count,
                                         output int best, output int second);
    count  = 0;
    best   = 0;
    second = 0;
    for (int magnitude = 0; magnitude <= int'(BendWindow); magnitude++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        int bend;
        int top_col_half;
        bend = sign * magnitude;
        if ((magnitude == 0) && (sign > 0)) continue;
        top_col_half = col_half + offset + bend;
        if ((top_col_half % 4) != (col_half % 4)) continue;
        if ((top_col_half < 0) || (top_col_half >= 2 * GridColumns)) continue;
        if (count == 0) best = bend;
        else if (count == 1) second = bend;
        count++;
      end
    end
  endfunction

  // Candidate pairs of the running crossing
  int     pairs        [NumRegions];
  longint first_pair   [NumRegions];
  longint last_pair    [NumRegions];
  int     check_offset;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (cand_ready[region] && (cand_valid[region] != 2'b00)) begin
          int count;
          int best;
          int second;
          expected_bends(int'(cand[region][0].col_half), check_offset, count, best, second);
          if (pairs[region] == 0) first_pair[region] = cycle;
          last_pair[region] = cycle;
          pairs[region]++;
          if ($signed(cand[region][0].addr.bend) != best) begin
            fail($sformatf(
                 "lane %0d bottom at %0d: best bend %0d, expected %0d",
                 region,
                 cand[region][0].col_half,
                 $signed(
                     cand[region][0].addr.bend
                 ),
                 best
                 ));
          end
          if ((count > 1) != cand_valid[region][1]) begin
            fail($sformatf(
                 "lane %0d bottom at %0d: second candidate %b, expected %0d candidates",
                 region,
                 cand[region][0].col_half,
                 cand_valid[region][1],
                 count
                 ));
          end else if ((count > 1) && ($signed(cand[region][1].addr.bend) != second)) begin
            fail($sformatf(
                 "lane %0d bottom at %0d: second bend %0d, expected %0d",
                 region,
                 cand[region][0].col_half,
                 $signed(
                     cand[region][1].addr.bend
                 ),
                 second
                 ));
          end
        end
      end
    end
  end

  back_stats_t end_seen[$];

  always @(posedge clk) begin
    if (rst_n && end_valid && end_ready) end_seen.push_back(end_stats);
  end

  // One crossing of the grid at one region offset and row tolerance
  task automatic run_grid(input int crossing, input int offset, input int row_tolerance);
    int slot;
    int slowest;
    slot = crossing % NumSlots;
    cfg_back[slot] = make_cfg(offset, row_tolerance);
    check_offset = offset;
    for (int region = 0; region < NumRegions; region++) pairs[region] = 0;
    end_seen.delete();
    repeat (4) @(posedge clk);
    add_grid(1);
    add_grid(0);
    send_crossing(slot);
    fork
      wait (end_seen.size() == 1);
      begin
        repeat (3000) @(posedge clk);
        fail($sformatf("crossing %0d: time-out waiting for the end record", crossing));
      end
    join_any
    disable fork;

    // Check the pairs, the drops and the rate of every lane
    slowest = 0;
    if ((end_seen.size() == 1) && (end_seen[0].window_dropped != 0)) begin
      fail($sformatf(
           "offset %0d, row tolerance %0d: %0d tops dropped",
           offset,
           row_tolerance,
           end_seen[0].window_dropped
           ));
    end
    for (int region = 0; region < NumRegions; region++) begin
      int span;
      int expected;

      // Count the bottoms that have a candidate, four in each column
      expected = 0;
      for (int col = 0; col < GridColumns / NumRegions; col++) begin
        int count;
        int best;
        int second;
        expected_bends(2 * (region * (GridColumns / NumRegions) + col), offset, count, best,
                       second);
        if (count > 0) expected += 4;
      end

      span = int'(last_pair[region] - first_pair[region]) + 1;
      if (pairs[region] != expected) begin
        fail($sformatf(
             "offset %0d, row tolerance %0d: lane %0d gave %0d pairs, expected %0d",
             offset,
             row_tolerance,
             region,
             pairs[region],
             expected
             ));
      end else if (span > RateSpan) begin
        fail($sformatf(
             "offset %0d, row tolerance %0d: lane %0d took %0d cycles for %0d pairs",
             offset,
             row_tolerance,
             region,
             span,
             pairs[region]
             ));
      end
      if (span > slowest) slowest = span;
    end
    $display("tb: offset %0d, row tolerance %0d: slowest lane %0d cycles from first to last pair",
             offset, row_tolerance, slowest);
  endtask

  initial begin
    int crossing;
    int tolerances[4] = '{1, 2, 5, 8};

    idle_inputs();
    for (int slot = 0; slot < NumSlots; slot++) cfg_back[slot] = make_cfg(0, 1);
    reset_dut();

    crossing = 0;
    for (int offset = -16; offset <= 15; offset++) begin
      foreach (tolerances[index]) begin
        run_grid(crossing, offset, tolerances[index]);
        crossing++;
      end
    end
    finish_test(errors);
  end

endmodule
