// Correlation unit test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  import "DPI-C" function int tbp_generate(
    input int slot,
    input int kind,
    input int seed,
    input int param
  );
  import "DPI-C" function int tbp_cfg(
    input int slot,
    input int field
  );
  import "DPI-C" function int tbp_stream_length(
    input int slot,
    input int layer,
    input int region
  );
  import "DPI-C" function void tbp_cluster(
    input  int slot,
    input  int layer,
    input  int region,
    input  int index,
    output int col_half,
    output int row_half,
    output int width_class,
    output int time_min,
    output int tot_sum,
    output int wide,
    output int overflow,
    output int edge_flag
  );
  import "DPI-C" function void tbp_model_stats(
    input  int slot,
    output int discarded_bottom,
    output int discarded_top,
    output int full_bottom,
    output int full_top,
    output int limited,
    output int window_max,
    output int reach_max,
    output int candidates
  );
  import "DPI-C" function void tbp_dut_add(
    input int slot,
    input int lane,
    input int region,
    input int bend,
    input int dt_bin,
    input int rt_bin,
    input int width_class,
    input int col_half,
    input int row_half
  );
  import "DPI-C" function int tbp_compare(
    input int slot,
    input string name
  );
  import "DPI-C" function void tbp_dump(
    input int slot,
    input string name
  );
  import "DPI-C" function void tbp_set_limited(input int slot);
  import "DPI-C" function void tbp_set_dropped(
    input int slot,
    input int window_dropped
  );

  localparam int unsigned ModelSlots = 8;
  localparam int unsigned EndTimeout = 20000;
  // Cycles a slot's set is held before its crossing's first cluster
  localparam int unsigned SettingsCycles = 3;
  localparam int unsigned ProgressTimeout = 50000;

  // Crossing kinds, as numbered by the C side
  localparam int KindRandom = 0;
  localparam int KindSensorEdge = 1;
  localparam int KindDenseBottom = 2;
  localparam int KindTies = 3;
  localparam int KindRegionOverflow = 4;
  localparam int KindDenseEdge = 5;
  localparam int KindRegionEdges = 6;
  localparam int KindEmpty = 7;
  localparam int KindWorstLane = 8;
  localparam int KindWindowFull = 9;
  localparam int KindBandEdge = 10;
  localparam int KindReachEdge = 11;

  typedef struct {
    string name;
    int    kind;
    int    param;
    int    gap_percent;
    int    ready_percent;
    int    stall_cycles;
    bit    hold_until_next;
    bit    skip_wait;
    int    reset_after;
  } job_t;

  typedef struct {
    string  name;
    int     index;
    int     discarded[2];
    int     full[2];
    int     limited;
    int     window_max;
    int     reach_max;
    int     candidates;
    bit     abort_expected;
    longint done_cycle[2];
    int     ready_percent;
    int     stall_cycles;
  } crossing_t;

  `include "hsl_correlation_dut.svh"

  // Driver side of the cluster inputs, applied on the falling edge
  logic [NumLayers-1:0][NumRegions-1:0] drive_valid = '0;
  cluster_t [NumLayers-1:0][NumRegions-1:0] drive_cluster = '0;
  logic [NumLayers-1:0][NumRegions-1:0] drive_edge = '0;
  logic [NumLayers-1:0] drive_done = '0;
  logic [NumLayers-1:0][SlotWidth-1:0] drive_done_slot = '0;
  logic drive_rst_n = 1'b0;

  int seed;
  longint cycle = 0;
  int prepared = 0;
  int ended = 0;
  int layer_done[NumLayers];
  int store_stats_seen[NumLayers];
  crossing_t crossings[$];
  crossing_t by_index[int];
  int layer_queue[NumLayers][$];
  job_t jobs[$];
  int candidates_total = 0;
  int lane_cycles_max = 0;
  string lane_cycles_max_name = "";
  bit hold_ready = 1'b0;
  int stall_left = 0;
  longint store_double_seen = 0;
  int index_base = 0;
  int reset_epoch = 0;
  int resets = 0;
  int layer_skipped[NumLayers] = '{0, 0};
  longint progress_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    cluster_valid = drive_valid;
    cluster = drive_cluster;
    cluster_edge = drive_edge;
    cluster_done = drive_done;
    cluster_done_slot = drive_done_slot;
    rst_n = drive_rst_n;
    rst_tmr_n = {3{drive_rst_n}};
  end

  // Table stand-in: random backpressure, stalls and a held-off lane set
  always @(posedge clk) begin
    automatic int percent = crossings.size() > 0 ? crossings[0].ready_percent : 100;
    for (int region = 0; region < NumRegions; region++) begin
      cand_ready[region] <= !hold_ready && stall_left == 0 && (int'(random_range(StreamReady, 99)) < percent);
    end
    if (stall_left > 0) stall_left = stall_left - 1;
    end_ready <= (random_range(StreamReady, 3) != 0);
  end

  // Crossings are numbered from the last reset
  function automatic int slot_of(int index);
    return (index - index_base) % NumSlots;
  endfunction

  // Index of the oldest crossing in flight with this slot
  function automatic int crossing_of_slot(logic [SlotWidth-1:0] slot);
    foreach (crossings[position]) begin
      if (slot_of(crossings[position].index) == int'(slot)) return crossings[position].index;
    end
    return -1;
  endfunction

  // Collect candidates, ends and store stats
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown({cand_valid, end_valid, store_stats_valid})) begin
        fail($sformatf("unknown control output at cycle %0d", cycle));
      end
      store_double_seen += store_double;
      for (int region = 0; region < NumRegions; region++) begin
        if (cand_ready[region] && |cand_valid[region]) begin
          automatic int index = crossing_of_slot(cand_slot);
          if (index < 0) begin
            fail($sformatf(
                 "candidate on lane %0d for slot %0d with no crossing in flight at cycle %0d",
                 region,
                 cand_slot,
                 cycle
                 ));
          end else begin
            for (int choice = 0; choice < 2; choice++) begin
              if (cand_valid[region][choice]) begin
                automatic candidate_t seen = cand[region][choice];
                tbp_dut_add(index % ModelSlots, region, int'(seen.addr.region), int'($signed(
                            seen.addr.bend)), int'(seen.addr.dt_bin), int'(seen.addr.rt_bin),
                            int'(seen.addr.width_class), int'(seen.col_half), int'(seen.row_half));
                candidates_total++;
              end
            end
            if (&cand_valid[region] && cand[region][0].col_half == cand[region][1].col_half &&
                cand[region][0].row_half == cand[region][1].row_half) begin
              automatic int bend_first = int'($signed(cand[region][0].addr.bend));
              automatic int bend_second = int'($signed(cand[region][1].addr.bend));
              if ((bend_first < 0 ? -bend_first : bend_first) > (bend_second < 0 ? -bend_second : bend_second)) begin
                fail($sformatf(
                     "lane %0d offers bend %0d before bend %0d for one bottom cluster",
                     region,
                     bend_first,
                     bend_second
                     ));
              end
            end
          end
        end
      end
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (store_stats_valid[layer]) check_store_stats(layer);
      end
      if (end_valid && end_ready) finish_crossing();
    end
  end

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (cycle - progress_cycle > ProgressTimeout) begin
      fail($sformatf(
           "no crossing ended for %0d cycles, %0d of %0d ended", ProgressTimeout, ended, jobs.size()
           ));
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb: no progress");
    end
  end

  function automatic void check_store_stats(int layer);
    int index = store_stats_seen[layer];
    crossing_t expected;
    store_stats_seen[layer]++;
    if (!by_index.exists(index)) begin
      fail($sformatf("layer %0d store stats %0d with no such crossing", layer, index));
      return;
    end
    expected = by_index[index];
    if (store_stats[layer].slot != SlotWidth'(slot_of(
            index
        )) || store_stats[layer].clusters_discarded != CountWidth'(expected.discarded[layer]) ||
            store_stats[layer].store_region_full != CountWidth'(expected.full[layer])) begin
      fail($sformatf(
           "%s layer %0d store stats: expected slot %0d discarded %0d region_full %0d, seen slot %0d discarded %0d region_full %0d",
           expected.name,
           layer,
           slot_of(
               index
           ),
           expected.discarded[layer],
           expected.full[layer],
           store_stats[layer].slot,
           store_stats[layer].clusters_discarded,
           store_stats[layer].store_region_full
           ));
    end
  endfunction

  function automatic void finish_crossing();
    crossing_t current;
    int differences;
    int lane_cycles;
    longint last_done;
    if (crossings.size() == 0) begin
      fail("end record with no crossing in flight");
      return;
    end
    current = crossings.pop_front();
    ended++;
    progress_cycle = cycle;
    last_done = current.done_cycle[0] > current.done_cycle[1] ? current.done_cycle[0] : current.done_cycle[1];
    lane_cycles = int'(cycle - last_done);
    if (end_stats.slot != SlotWidth'(slot_of(current.index))) begin
      fail($sformatf(
           "%s end record for slot %0d, expected %0d",
           current.name,
           end_stats.slot,
           slot_of(
               current.index
           )
           ));
    end
    if (end_stats.store_double != '0) begin
      fail($sformatf(
           "%s end record store_double %0d, expected 0", current.name, end_stats.store_double));
    end
    if (current.abort_expected) begin
      if (end_stats.bottoms_unprocessed == '0) begin
        fail($sformatf("%s aborted with no bottom cluster unprocessed", current.name));
      end
    end else if (end_stats.bottoms_unprocessed != '0) begin
      fail($sformatf(
           "%s end record bottoms_unprocessed %0d, expected 0",
           current.name,
           end_stats.bottoms_unprocessed
           ));
    end
    if (!current.limited && !current.abort_expected && end_stats.window_dropped != '0) begin
      fail($sformatf(
           "%s end record window_dropped %0d with at most %0d tops of one band in any bottom's reach",
           current.name,
           end_stats.window_dropped,
           current.reach_max
           ));
    end
    tbp_set_dropped(current.index % ModelSlots, int'(end_stats.window_dropped));
    differences = tbp_compare(current.index % ModelSlots, current.name);
    if (differences != 0) begin
      fail($sformatf("%s has %0d candidate differences", current.name, differences));
      tbp_dump(current.index % ModelSlots, current.name);
    end
    if (!current.abort_expected && lane_cycles > lane_cycles_max) begin
      lane_cycles_max = lane_cycles;
      lane_cycles_max_name = current.name;
    end
    $display(
        "tb: %s ended: %0d candidates in the model, window %0d (band load %0d), discarded %0d/%0d, region full %0d/%0d, window_dropped %0d, bottoms_unprocessed %0d, %0d cycles after the last done%s",
        current.name, current.candidates, current.window_max, current.reach_max,
        current.discarded[0], current.discarded[1], current.full[0], current.full[1],
        end_stats.window_dropped, end_stats.bottoms_unprocessed, lane_cycles,
        current.limited ? " (capacity limited)" : "");
  endfunction

  function automatic cfg_back_t crossing_cfg(int model_slot);
    cfg_back_t cfg;
    cfg = cfg_back_t'(random_bits(StreamMain, $bits(cfg_back_t)));
    cfg.bend_window = 4'(tbp_cfg(model_slot, 0));
    cfg.row_tolerance = RowHalfWidth'(tbp_cfg(model_slot, 1));
    cfg.dt_min = (TimeWidth + 1)'(tbp_cfg(model_slot, 2));
    cfg.dt_shift = 2'(tbp_cfg(model_slot, 3));
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      cfg.rt_edge[edge_index] = TimeWidth'(tbp_cfg(model_slot, 4 + edge_index));
    end
    for (int region = 0; region < NumRegions; region++) begin
      cfg.region_offset[region] = BendWidth'(tbp_cfg(model_slot, 9 + region));
    end
    cfg.default_decision = 4'(tbp_cfg(model_slot, 17));
    return cfg;
  endfunction

  // Make the crossing's clusters and the model's answer, then hand it to both layers
  task automatic prepare(job_t job);
    int index = prepared;
    int model_slot = index % ModelSlots;
    crossing_t entry;
    if (job.hold_until_next || job.reset_after >= 0) begin
      while (ended < index) @(posedge clk);
    end else if (!job.skip_wait) begin
      while (ended < index - 1) @(posedge clk);
    end
    void'(tbp_generate(model_slot, job.kind, seed + index, job.param));
    entry.name  = $sformatf("%0d:%s", index, job.name);
    entry.index = index;
    tbp_model_stats(model_slot, entry.discarded[0], entry.discarded[1], entry.full[0],
                    entry.full[1], entry.limited, entry.window_max, entry.reach_max,
                    entry.candidates);
    entry.abort_expected = job.hold_until_next;
    entry.done_cycle[0]  = 0;
    entry.done_cycle[1]  = 0;
    entry.ready_percent  = job.ready_percent;
    entry.stall_cycles   = job.stall_cycles;
    if (job.hold_until_next) tbp_set_limited(model_slot);
    // Hold the set for the cycles the stores take to register it before the first cluster
    cfg_back[slot_of(index)] = crossing_cfg(model_slot);
    repeat (SettingsCycles) @(posedge clk);
    crossings.push_back(entry);
    by_index[index] = entry;
    prepared++;
    if (job.hold_until_next) hold_ready = 1'b1;
    for (int layer = 0; layer < NumLayers; layer++) layer_queue[layer].push_back(index);
    if (job.reset_after >= 0) begin
      repeat (job.reset_after) @(posedge clk);
      apply_reset(entry.name);
    end
  endtask

  // Reset in mid-traffic: every crossing in flight is lost, and the next one starts in the first cycle
  // after the release
  task automatic apply_reset(string name);
    $display("tb: reset in crossing %s with %0d crossings in flight at cycle %0d", name,
             crossings.size(), cycle);
    drive_rst_n = 1'b0;
    reset_epoch++;
    drive_valid = '0;
    drive_done  = '0;
    @(negedge clk);
    #1;
    crossings.delete();
    for (int layer = 0; layer < NumLayers; layer++) begin
      layer_skipped[layer] += layer_queue[layer].size();
      layer_queue[layer].delete();
      store_stats_seen[layer] = prepared;
    end
    ended = prepared;
    index_base = prepared;
    hold_ready = 1'b0;
    stall_left = 0;
    resets++;
    repeat (4) @(posedge clk);
    drive_valid = '0;
    drive_done  = '0;
    drive_rst_n = 1'b1;
  endtask

  // Drive one layer's crossings: per region streams, then the done pulse
  task automatic drive_layer(int layer, int total);
    for (int count = 0; count + layer_skipped[layer] < total; count++) begin
      int index;
      int model_slot;
      int length[NumRegions];
      int position[NumRegions];
      int remaining = 0;
      int gap_percent;
      int epoch;
      int pause;
      while (layer_queue[layer].size() == 0 && count + layer_skipped[layer] < total) @(posedge clk);
      if (count + layer_skipped[layer] >= total) break;
      epoch = reset_epoch;
      index = layer_queue[layer].pop_front();
      model_slot = index % ModelSlots;
      gap_percent = jobs[index].gap_percent;
      for (int region = 0; region < NumRegions; region++) begin
        length[region]   = tbp_stream_length(model_slot, layer, region);
        position[region] = 0;
        remaining += length[region];
      end
      while (remaining > 0 && epoch == reset_epoch) begin
        for (int region = 0; region < NumRegions; region++) begin
          int col_half, row_half, width_class, time_min, tot_sum, wide, overflow, edge_flag;
          drive_valid[layer][region] = 1'b0;
          drive_edge[layer][region] = 1'b0;
          drive_cluster[layer][region] = cluster_t'(random_bits(StreamLane + layer, $bits(cluster_t)));
          if (position[region] < length[region] && int'(random_range(StreamLane + layer, 99)) >= gap_percent) begin
            tbp_cluster(model_slot, layer, region, position[region], col_half, row_half,
                        width_class, time_min, tot_sum, wide, overflow, edge_flag);
            drive_valid[layer][region] = 1'b1;
            drive_edge[layer][region] = edge_flag[0];
            drive_cluster[layer][region] = '{
                col_half: ColHalfWidth'(col_half),
                row_half: RowHalfWidth'(row_half),
                width_class: WidthClassWidth'(width_class),
                time_min: TimeWidth'(time_min),
                tot_sum: TotSumWidth'(tot_sum),
                wide: wide[0],
                overflow: overflow[0],
                frag_first: 1'b0,
                frag_last: 1'b0
            };
            position[region]++;
            remaining--;
          end
        end
        @(posedge clk);
        // The first cluster of this crossing takes the held crossing's buffer
        if (jobs[index].skip_wait) hold_ready = 1'b0;
      end
      drive_valid[layer] = '0;
      pause = int'(random_range(StreamLane + layer, 1));
      pause *= int'(random_range(StreamLane + layer, 60));
      repeat (pause) @(posedge clk);
      if (epoch != reset_epoch) begin
        layer_done[layer]++;
        continue;
      end
      drive_done[layer] = 1'b1;
      drive_done_slot[layer] = SlotWidth'(slot_of(index));
      @(posedge clk);
      drive_done[layer] = 1'b0;
      drive_done_slot[layer] = SlotWidth'(random_word(StreamLane + layer));
      foreach (crossings[position]) begin
        if (crossings[position].index == index) begin
          crossings[position].done_cycle[layer] = cycle;
          if (crossings[position].done_cycle[1-layer] != 0 && jobs[index].stall_cycles > 0) begin
            stall_left = jobs[index].stall_cycles;
          end
        end
      end
      layer_done[layer]++;
    end
  endtask

  function automatic job_t make_job(
      string name, int kind, int param, int gap_percent, int ready_percent, int stall_cycles = 0,
      bit hold_until_next = 1'b0, bit skip_wait = 1'b0, int reset_after = -1);
    job_t job;
    job.reset_after = reset_after;
    job.name = name;
    job.kind = kind;
    job.param = param;
    job.gap_percent = gap_percent;
    job.ready_percent = ready_percent;
    job.stall_cycles = stall_cycles;
    job.hold_until_next = hold_until_next;
    job.skip_wait = skip_wait;
    return job;
  endfunction

  initial begin
    int random_crossings;
    longint wait_start;

    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: +seed is not given");
    if (!$value$plusargs("random=%d", random_crossings)) random_crossings = 16;
    $display("tb: correlation test, seed %0d", seed);

    // Give the asynchronous reset a falling edge, so flops leave their random start at once
    rst_tmr_n = '1;
    rst_n = 1'b1;
    #1;
    rst_tmr_n = '0;
    rst_n = 1'b0;
    cluster_valid = '0;
    cluster = '0;
    cluster_edge = '0;
    cluster_done = '0;
    cluster_done_slot = '0;
    for (int slot = 0; slot < NumSlots; slot++) cfg_back[slot] = '0;
    layer_done = '{0, 0};
    store_stats_seen = '{0, 0};
    repeat (5) @(posedge clk);
    drive_rst_n = 1'b1;
    @(posedge clk);

    // Directed crossings
    jobs.push_back(make_job("empty", KindEmpty, 0, 0, 100));
    jobs.push_back(make_job("sensor_edges", KindSensorEdge, 0, 0, 100));
    jobs.push_back(make_job("region_edges", KindRegionEdges, 0, 30, 70));
    jobs.push_back(make_job("dense_bottom_sparse_top", KindDenseBottom, 0, 0, 100));
    jobs.push_back(make_job("ties", KindTies, 0, 0, 60));
    jobs.push_back(make_job("full_fifo_stall", KindRandom, 0, 0, 100, 400));
    jobs.push_back(make_job("region_overflow", KindRegionOverflow, 0, 0, 100));
    jobs.push_back(make_job("dense_edge", KindDenseEdge, 0, 0, 100));
    jobs.push_back(make_job("worst_lane", KindWorstLane, 0, 0, 100));
    jobs.push_back(make_job("window_32_tops", KindWindowFull, 32, 0, 100));
    jobs.push_back(make_job("window_33_tops", KindWindowFull, 33, 0, 100));
    jobs.push_back(make_job("reach_ends_32_tops", KindReachEdge, 32, 0, 100));
    jobs.push_back(make_job("reach_ends_33_tops", KindReachEdge, 33, 0, 100));
    jobs.push_back(make_job("band_edges_tolerance_8", KindBandEdge, 8, 0, 100));
    jobs.push_back(make_job("band_edges_tolerance_1", KindBandEdge, 1, 10, 80));
    jobs.push_back(make_job("band_edges_tolerance_9", KindBandEdge, 9, 0, 100));
    jobs.push_back(make_job("band_edges_tolerance_140", KindBandEdge, 140, 20, 70));
    jobs.push_back(make_job("random_default_cfg", KindRandom, 0, 20, 50));

    // Random crossings with random settings
    for (int index = 0; index < random_crossings; index++) begin
      automatic int gap_percent = int'(random_range(StreamMain, 3)) * 25;
      automatic int ready_percent = int'(random_range(StreamMain, 100, 30));
      jobs.push_back(make_job($sformatf("random_%0d", index), KindRandom, 1, gap_percent,
                              ready_percent));
    end

    // Reset while a crossing is correlated and while one is stored, then traffic from the first cycle
    // after the release
    jobs.push_back(make_job("before_reset", KindRandom, 1, 0, 100));
    jobs.push_back(make_job("reset_in_correlation", KindWorstLane, 0, 0, 100, 0, 1'b0, 1'b0, 400));
    jobs.push_back(make_job("first_cycle_after_reset", KindRegionEdges, 0, 0, 100));
    jobs.push_back(make_job("reset_while_storing", KindRandom, 1, 0, 100, 0, 1'b0, 1'b0, 6));
    jobs.push_back(make_job("after_second_reset", KindTies, 0, 0, 70));

    // Abort: the held crossing loses its buffer to the crossing two later
    jobs.push_back(make_job("aborted_by_new_crossing", KindWorstLane, 0, 0, 100, 0, 1'b1));
    jobs.push_back(make_job("after_abort_1", KindRandom, 1, 0, 100));
    jobs.push_back(make_job("after_abort_2", KindRandom, 1, 0, 100, 0, 1'b0, 1'b1));
    jobs.push_back(make_job("after_abort_3", KindRandom, 1, 10, 80));

    fork
      begin
        foreach (jobs[index]) prepare(jobs[index]);
      end
      drive_layer(0, jobs.size());
      drive_layer(1, jobs.size());
    join

    wait_start = cycle;
    while (ended < jobs.size() && cycle - wait_start < EndTimeout) @(posedge clk);
    repeat (20) @(posedge clk);

    if (ended != jobs.size()) fail($sformatf("%0d crossings sent, %0d ended", jobs.size(), ended));
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (store_stats_seen[layer] != jobs.size()) begin
        fail($sformatf(
             "layer %0d: %0d crossings sent, %0d store stats records",
             layer,
             jobs.size(),
             store_stats_seen[layer]
             ));
      end
    end
    if (resets != 2) fail($sformatf("%0d resets applied, expected 2", resets));
    if (store_double_seen != 0) fail($sformatf("store_double_o counted %0d", store_double_seen));

    $display("tb: figure: %0d candidates accepted in %0d crossings", candidates_total, ended);
    $display("tb: figure: largest correlation time %0d cycles after the later done (%s)",
             lane_cycles_max, lane_cycles_max_name);
    finish_test(errors);
  end

endmodule
