// Cluster layer unit test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  import "DPI-C" function int tbc_generate(
    input int slot,
    input int kind,
    input int seed,
    input int param
  );
  import "DPI-C" function int tbc_nhits(
    input int slot,
    input int bus
  );
  import "DPI-C" function void tbc_hit(
    input  int slot,
    input  int bus,
    input  int index,
    output int col,
    output int row,
    output int time_rel,
    output int tot
  );
  import "DPI-C" function int tbc_model(
    input int slot,
    input int toa_window
  );
  import "DPI-C" function void tbc_model_stats(
    input  int slot,
    output int clusters,
    output int merged,
    output int wide,
    output int table_full,
    output int open_max
  );
  import "DPI-C" function int tbc_model_closed_neighbours(input int slot);
  import "DPI-C" function void tbc_dut_add(
    input int slot,
    input int region,
    input int col_half,
    input int row_half,
    input int width_class,
    input int time_min,
    input int tot_sum,
    input int wide,
    input int overflow,
    input int edge_flag
  );
  import "DPI-C" function int tbc_compare(
    input int slot,
    input string name
  );
  import "DPI-C" function void tbc_dump(
    input int slot,
    input string name
  );
  import "DPI-C" function void tbc_counts(
    input  int slot,
    output int model_clusters,
    output int dut_clusters
  );

  localparam int unsigned ModelSlots = 8;
  localparam int unsigned MaxInFlight = 3;
  localparam int unsigned DoneTimeout = 4000;
  localparam int unsigned ProgressTimeout = 50000;

  // Crossing starts are at least CrossingSpacing cycles apart, and a crossing from its start to last_i
  // spans at most WindowCycles cycles
  localparam int CrossingSpacing = 640;
  localparam int WindowCycles = 512;
  localparam int LeadLate = -1;

  // Crossing kinds, as numbered by the C side
  localparam int KindRandom = 0;
  localparam int KindFullLoad = 1;
  localparam int KindIsolated = 2;
  localparam int KindColumnIsolated = 3;
  localparam int KindHotSame = 4;
  localparam int KindHotAlternate = 5;
  localparam int KindShapes = 6;
  localparam int KindToaPairs = 7;
  localparam int KindFirstLast = 8;
  localparam int KindBoundary = 9;
  localparam int KindReviewCase3 = 10;
  localparam int KindReviewCase3Short = 11;
  localparam int KindMidColumn = 12;
  localparam int KindEmpty = 13;
  localparam int KindBoundaryDense = 14;
  localparam int KindLastColumnSplit = 15;
  localparam int KindShortMerge = 16;
  localparam int KindStaleRows = 17;
  localparam int KindTableCloses = 18;
  localparam int KindMergeChain = 19;
  localparam int KindCombEight = 20;
  localparam int KindHotColumns = 21;
  localparam int KindHotEdgeSplit = 22;
  localparam int KindBothEdges = 23;
  localparam int KindAbsorbedFull = 24;
  localparam int KindMergeLadder = 25;
  localparam int KindBoundaryChains = 26;
  localparam int KindBoundaryRunsRandom = 27;
  localparam int KindEdgeColumnsSplit = 28;
  localparam int KindTableFlush = 29;
  localparam int KindFragmentLinks = 30;
  localparam int KindTableFullLastHit = 31;

  typedef struct {
    string name;
    int    kind;
    int    param;
    int    toa_window;
    int    gap_percent;
    int    tail;
    int    lead;
    int    extra_spacing;
    int    reset_after;
    bit    after_inserted;
    bit    follow;
  } job_t;

  typedef struct {
    string name;
    int    index;
    int    hits;
    longint last_cycle;
    longint first_cycle;
    int    clusters;
    int    merged;
    int    wide;
    int    table_full;
    int    open_max;
    int    lossy;
    int    queue_lossy;
  } pending_t;

  `include "hsl_cluster_layer_dut.svh"

  // Driver side of the inputs, applied on the falling edge
  logic           [BusesPerLayer-1:0] drive_valid = '0;
  timed_hit_t     [BusesPerLayer-1:0] drive_hit = '0;
  logic                               drive_last = 1'b0;
  logic           [    SlotWidth-1:0] drive_slot = '0;
  logic                               drive_rst_n = 1'b0;

  int                                 seed;
  longint                             cycle = 0;
  int                                 crossings_started = 0;
  int                                 crossings_done = 0;
  int                                 stats_seen = 0;
  pending_t                           pending                 [$];
  pending_t                           stats_expected          [$];
  longint                             table_full_seen = 0;
  longint                             table_full_expected = 0;
  int                                 latency_max = 0;
  string                              latency_max_name = "";
  int                                 open_max_full_load = 0;
  int                                 resets = 0;
  int                                 slot_base = 0;
  longint                             progress_cycle = 0;
  longint                             full_load_hits = 0;
  longint                             full_load_cycles = 0;
  longint                             next_start = 0;
  longint                             previous_start = -1;
  longint                             previous_end = -1;
  longint                             start_gap_min = -1;
  longint                             end_gap_min = -1;
  string                              end_gap_min_name = "";
  int                                 length_max = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    valid = drive_valid;
    hit = drive_hit;
    last = drive_last;
    slot = drive_slot;
    rst_n = drive_rst_n;
    rst_tmr_n = {3{drive_rst_n}};
  end

  // Plant errors in the fragment stores: one or two bits of every word are flipped just after its
  // write, so every store read of it sees the error
  int     store_error_bits = 0;
  longint frag_single_seen = 0;
  longint frag_double_seen = 0;
  int     lossy_flagged = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      frag_single_seen += frag_single;
      frag_double_seen += frag_double;
    end
  end

  function automatic logic [127:0] error_mask(int address, int boundary, int side, int width);
    int first_bit;
    logic [127:0] mask;
    first_bit = (address * 7 + boundary * 3 + side) % width;
    mask = 128'(1) << first_bit;
    if (store_error_bits == 2) mask |= 128'(1) << ((first_bit + 1) % width);
    return mask;
  endfunction

  // The directed case lists plant no store errors
`ifdef CLUSTER_STORAGE_CASES
  `define CLUSTER_DIRECTED_ONLY
`endif
`ifdef CLUSTER_MERGE_CASES
  `define CLUSTER_DIRECTED_ONLY
`endif
`ifdef CLUSTER_TABLE_FULL_END_CASES
  `define CLUSTER_DIRECTED_ONLY
`endif

`ifndef CLUSTER_DIRECTED_ONLY
  for (genvar boundary = 1; boundary < BusesPerLayer; boundary++) begin : g_plant
    // Take the store widths at run time, because Verilator refuses a hierarchical
    // reference in a parameter
    int left_width;
    int right_width;
    initial begin
      left_width  = $bits(dut.g_merger[boundary].u_merger.u_left_store.u_ram.wdata_i);
      right_width = $bits(dut.g_merger[boundary].u_merger.u_right_store.u_ram.wdata_i);
    end
    logic       left_written = 1'b0;
    logic       right_written = 1'b0;
    int         left_address;
    int         right_address;

    always @(posedge clk) begin
      left_written <= (store_error_bits != 0) &&
                      dut.g_merger[boundary].u_merger.u_left_store.u_ram.req_i &&
                      dut.g_merger[boundary].u_merger.u_left_store.u_ram.we_i;
      left_address <= int'(dut.g_merger[boundary].u_merger.u_left_store.u_ram.addr_i);
      right_written <= (store_error_bits != 0) &&
                       dut.g_merger[boundary].u_merger.u_right_store.u_ram.req_i &&
                       dut.g_merger[boundary].u_merger.u_right_store.u_ram.we_i;
      right_address <= int'(dut.g_merger[boundary].u_merger.u_right_store.u_ram.addr_i);
    end

    always @(negedge clk) begin
      if (left_written) begin
        dut.g_merger[boundary].u_merger.u_left_store.u_ram.mem[left_address] ^=
            error_mask(left_address, boundary, 0, left_width);
      end
      if (right_written) begin
        dut.g_merger[boundary].u_merger.u_right_store.u_ram.mem[right_address] ^=
            error_mask(right_address, boundary, 1, right_width);
      end
    end
  end

`endif

  // Plant double errors in both clusters of every body queue word just after its write, so that
  // every cluster that passes through the SRAM is read with a double error
  int     queue_error_bits = 0;
  longint queue_single_seen = 0;
  longint queue_double_seen = 0;
  int     queue_flagged = 0;
  int     queue_lost = 0;
  logic   queue_stats_flag[$];
  int     queue_stats_clusters[$];

  always @(posedge clk) begin
    if (rst_n) begin
      queue_single_seen += queue_single;
      queue_double_seen += queue_double;
    end
  end

`ifndef CLUSTER_STORAGE_CASES
  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_queue_plant
    int         queue_width;
    logic       queue_written = 1'b0;
    logic [8:0] queue_address;

    initial queue_width = $bits(dut.g_body[bus].u_body_fifo.u_ram.wdata_i);

    always @(posedge clk) begin
      queue_written <= (queue_error_bits != 0) && dut.g_body[bus].u_body_fifo.u_ram.req_i &&
                       dut.g_body[bus].u_body_fifo.u_ram.we_i;
      queue_address <= 9'(dut.g_body[bus].u_body_fifo.u_ram.addr_i);
    end

    // Flip two bits in each half of the word, one code word per cluster
    always @(negedge clk) begin
      if (queue_written) begin
        dut.g_body[bus].u_body_fifo.u_ram.mem[queue_address] ^=
            (128'(3) << (int'(queue_address) % (queue_width / 2 - 1))) |
            (128'(3) << (queue_width / 2 + (bus + int'(queue_address)) % (queue_width / 2 - 1)));
      end
    end
  end
`endif

  // Collect clusters, stats and done pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown({cluster_valid, done, stats_valid})) begin
        fail($sformatf("unknown control output at cycle %0d", cycle));
      end
      table_full_seen += table_full;
      for (int region = 0; region < NumRegions; region++) begin
        if (cluster_valid[region]) begin
          if (pending.size() == 0) begin
            fail($sformatf("cluster in region %0d with no crossing in flight", region));
          end else begin
            tbc_dut_add(pending[0].index % ModelSlots, region, int'(cluster[region].col_half),
                        int'(cluster[region].row_half), int'(cluster[region].width_class),
                        int'(cluster[region].time_min), int'(cluster[region].tot_sum),
                        int'(cluster[region].wide), int'(cluster[region].overflow),
                        int'(cluster_edge[region]));
          end
        end
      end
      if (stats_valid) check_stats();
      if (done) finish_crossing();
    end
  end

  // Crossing slots are used in turn from slot 0 after reset
  function automatic int slot_of(int index);
    return (index - slot_base) % NumSlots;
  endfunction

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (cycle - progress_cycle > ProgressTimeout) begin
      fail($sformatf("no crossing done for %0d cycles", ProgressTimeout));
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb: no progress");
    end
  end

  function automatic void check_stats();
    pending_t expected;
    if (stats_expected.size() == 0) begin
      fail("stats with no crossing in flight");
      return;
    end
    expected = stats_expected.pop_front();
    stats_seen++;
    if (stats.queue_double && !expected.queue_lossy) begin
      fail($sformatf("%s stats: queue_double set without body queue errors", expected.name));
    end
    if (expected.queue_lossy) begin
      if (stats.slot != SlotWidth'(slot_of(expected.index)) ||
          stats.fragments_merged != CountWidth'(expected.merged) ||
          stats.table_full_clusters != CountWidth'(expected.table_full) || stats.fragment_double) begin
        fail($sformatf(
             "%s stats: expected slot %0d merged %0d table_full %0d, seen slot %0d merged %0d table_full %0d fragment_double %0d",
             expected.name, slot_of(expected.index), expected.merged, expected.table_full, stats.slot,
             stats.fragments_merged, stats.table_full_clusters, stats.fragment_double));
      end
      if (stats.wide_clusters > CountWidth'(expected.wide)) begin
        fail($sformatf("%s stats: %0d wide clusters, more than the %0d without losses", expected.name,
                       stats.wide_clusters, expected.wide));
      end
      queue_stats_flag.push_back(stats.queue_double);
      queue_stats_clusters.push_back(int'(stats.clusters));
      return;
    end
    if (stats.fragment_double && !expected.lossy) begin
      fail($sformatf("%s stats: fragment_double set without double errors", expected.name));
    end
    if (expected.lossy) begin
      if (!stats.fragment_double) fail($sformatf("%s stats: fragment_double not set", expected.name));
      if (stats.slot != SlotWidth'(slot_of(expected.index))) begin
        fail($sformatf("%s stats: slot %0d, expected %0d", expected.name, stats.slot,
                       slot_of(expected.index)));
      end
      if (stats.clusters > CountWidth'(expected.clusters)) begin
        fail($sformatf("%s stats: %0d clusters, more than the %0d without losses", expected.name,
                       stats.clusters, expected.clusters));
      end
      lossy_flagged++;
      return;
    end
    if (stats.slot != SlotWidth'(slot_of(
            expected.index
        )) || stats.clusters != CountWidth'(expected.clusters) || stats.fragments_merged !=
            CountWidth'(expected.merged) || stats.wide_clusters != CountWidth'(expected.wide) ||
            stats.table_full_clusters != CountWidth'(expected.table_full)) begin
      fail($sformatf(
           "%s stats: expected slot %0d clusters %0d merged %0d wide %0d table_full %0d, seen slot %0d clusters %0d merged %0d wide %0d table_full %0d",
           expected.name,
           slot_of(
               expected.index
           ),
           expected.clusters,
           expected.merged,
           expected.wide,
           expected.table_full,
           stats.slot,
           stats.clusters,
           stats.fragments_merged,
           stats.wide_clusters,
           stats.table_full_clusters
           ));
    end
  endfunction

  function automatic void finish_crossing();
    pending_t current;
    int differences;
    int latency;
    if (pending.size() == 0) begin
      fail("done with no crossing in flight");
      return;
    end
    current = pending.pop_front();
    crossings_done++;
    progress_cycle = cycle;
    if (done_slot != SlotWidth'(slot_of(current.index))) begin
      fail($sformatf(
           "%s done for slot %0d, expected %0d", current.name, done_slot, slot_of(current.index)));
    end
    latency = int'(cycle - current.last_cycle);
    if (latency > latency_max) begin
      latency_max = latency;
      latency_max_name = current.name;
    end
    differences = tbc_compare(current.index % ModelSlots, current.name);
    if (current.queue_lossy) begin
      check_queue_losses(current, differences);
    end else if (current.lossy) begin
      $display("tb: %s lost fragments to double errors: %0d cluster differences", current.name,
               differences);
    end else if (differences != 0) begin
      fail($sformatf("%s has %0d cluster differences", current.name, differences));
      tbc_dump(current.index % ModelSlots, current.name);
    end
    $display(
        "tb: %s done: %0d hits, %0d clusters, %0d merged, %0d wide, %0d table full, done %0d cycles after last",
        current.name, current.hits, current.clusters, current.merged, current.wide,
        current.table_full, latency);
  endfunction

  // A cluster read from the body queue with a double error is dropped, flags its crossing and is in no
  // count, so the clusters seen must be the model's less the ones dropped, with nothing changed
  function automatic void check_queue_losses(pending_t current, int differences);
    int model_clusters;
    int dut_clusters;
    int missing;
    logic flagged;
    int counted;
    tbc_counts(current.index % ModelSlots, model_clusters, dut_clusters);
    missing = model_clusters - dut_clusters;
    if (queue_stats_flag.size() == 0) begin
      fail($sformatf("%s done before its stats", current.name));
      return;
    end
    flagged = queue_stats_flag.pop_front();
    counted = queue_stats_clusters.pop_front();
    if (missing < 0 || differences != missing) begin
      fail($sformatf("%s: %0d differences for %0d clusters missing, so clusters were changed or added",
                     current.name, differences, missing));
      tbc_dump(current.index % ModelSlots, current.name);
    end
    if (flagged != (missing > 0)) begin
      fail($sformatf("%s stats: queue_double %0d with %0d clusters dropped", current.name, flagged,
                     missing));
    end
    if (counted != current.clusters - missing) begin
      fail($sformatf("%s stats: %0d clusters counted, expected %0d less the %0d dropped", current.name,
                     counted, current.clusters, missing));
    end
    if (flagged) queue_flagged++;
    queue_lost += missing;
    $display("tb: %s dropped %0d of %0d clusters read with double errors from the body queues",
             current.name, missing, model_clusters);
  endfunction

  function automatic cfg_back_t random_cfg(int toa_window);
    cfg_back_t cfg;
    cfg = cfg_back_t'(random_bits(StreamMain, $bits(cfg_back_t)));
    cfg.toa_window = TimeWidth'(toa_window);
    return cfg;
  endfunction

  // Drive one crossing on the eight buses, then last_i
  task automatic drive(job_t job);
    int index = crossings_started;
    int model_slot = index % ModelSlots;
    int count[BusesPerLayer];
    int position[BusesPerLayer];
    int total;
    int remaining;
    int clusters, merged, wide, table_full_count, open_max;
    pending_t entry;
    string name;

    int lead;
    int longest;
    longint start;
    longint finish;

    name = $sformatf("%0d:%s", index, job.name);
    // A real start may follow an inserted one in the next cycle, and a following crossing starts
    // in the cycle after the crossing end before it
    if (job.after_inserted) next_start = previous_start + 1;
    if (job.follow) next_start = cycle;
    while (cycle < next_start || crossings_started - crossings_done >= MaxInFlight) @(posedge clk);

    // Space the crossing starts
    start = cycle;
    if (job.after_inserted && start - previous_start != 1) begin
      fail($sformatf("%s starts %0d cycles after the inserted crossing, expected 1", name,
                     start - previous_start));
    end
    if (job.follow && start != previous_end) begin
      fail($sformatf("%s starts %0d cycles after the crossing end before it, expected 0", name,
                     start - previous_end));
    end
    if (previous_start >= 0 && !job.after_inserted && !job.follow) begin
      if (start - previous_start < CrossingSpacing) begin
        fail($sformatf(
             "%s starts %0d cycles after the previous crossing", name, start - previous_start));
      end
      if (start_gap_min < 0 || start - previous_start < start_gap_min) begin
        start_gap_min = start - previous_start;
      end
    end
    previous_start = start;
    next_start = start + CrossingSpacing + job.extra_spacing;

    total = tbc_generate(model_slot, job.kind, seed + index, job.param);
    void'(tbc_model(model_slot, job.toa_window));
    tbc_model_stats(model_slot, clusters, merged, wide, table_full_count, open_max);

    // Check the model against the close rule before it sets any expectation
    if (tbc_model_closed_neighbours(model_slot) != 0) begin
      fail($sformatf(
           "%s: model linked %0d hits to closed clusters",
           name,
           tbc_model_closed_neighbours(
               model_slot
           )
           ));
    end
    if (job.kind == KindLastColumnSplit && clusters != 1) begin
      fail($sformatf("%s: model gives %0d clusters, expected 1", name, clusters));
    end
    if (job.kind == KindTableFullLastHit && table_full_count != 65) begin
      fail($sformatf("%s: model gives %0d table-full clusters, expected 65", name, table_full_count));
    end
    entry = '{
        name,
        index,
        total,
        0,
        cycle,
        clusters,
        merged,
        wide,
        table_full_count,
        open_max,
        store_error_bits == 2,
        queue_error_bits == 2
    };
    table_full_expected += table_full_count;
    if (job.kind == KindFullLoad && open_max > open_max_full_load) open_max_full_load = open_max;

    cfg_back[slot_of(index)] = random_cfg(job.toa_window);
    pending.push_back(entry);
    stats_expected.push_back(entry);
    crossings_started++;

    remaining = 0;
    longest   = 0;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      count[bus] = tbc_nhits(model_slot, bus);
      position[bus] = 0;
      remaining += count[bus];
      if (count[bus] > longest) longest = count[bus];
    end

    // Idle cycles before the first hit; a late crossing ends in the last cycle of its window
    lead = job.lead;
    if (lead == LeadLate) lead = WindowCycles - longest - job.tail;
    if (lead < 0) lead = 0;
    for (int idle = 0; idle < lead; idle++) begin
      drive_valid = '0;
      drive_hit   = timed_hit_t'(random_word(StreamMain));
      drive_last  = 1'b0;
      drive_slot  = SlotWidth'(random_word(StreamMain));
      @(posedge clk);
    end

    // Hits at full rate or with bubbles; last_i may share the final hit's cycle
    entry.first_cycle = cycle;
    for (int driven = 0; 1; driven++) begin
      int tail;
      int cycles_left;
      cycles_left = WindowCycles - job.tail - int'(cycle - start);
      if (driven == job.reset_after) begin
        apply_reset(name);
        return;
      end
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        int col, row, time_rel, tot;
        drive_valid[bus] = 1'b0;
        drive_hit[bus]   = timed_hit_t'(random_word(StreamMain));
        // Drop the bubble when the bus needs every cycle left in the window
        if (position[bus] < count[bus] && (count[bus] - position[bus] >= cycles_left ||
                                           int'(random_range(StreamMain,
                99
            )) >= job.gap_percent)) begin
          tbc_hit(model_slot, bus, position[bus], col, row, time_rel, tot);
          drive_valid[bus] = 1'b1;
          drive_hit[bus] = '{
              col: ColWidth'(col),
              row: RowWidth'(row),
              time_rel: TimeWidth'(time_rel),
              tot: TotWidth'(tot)
          };
          position[bus]++;
          remaining--;
        end
      end
      tail = (remaining == 0) ? job.tail : -1;
      if (remaining == 0 && tail == 0) begin
        drive_last = 1'b1;
        drive_slot = SlotWidth'(slot_of(index));
      end else begin
        drive_last = 1'b0;
        drive_slot = SlotWidth'(random_word(StreamMain));
      end
      @(posedge clk);
      if (remaining == 0) begin
        for (int wait_cycle = 0; wait_cycle < job.tail; wait_cycle++) begin
          drive_valid = '0;
          drive_last  = (wait_cycle == job.tail - 1);
          drive_slot  = SlotWidth'(slot_of(index));
          @(posedge clk);
        end
        break;
      end
    end
    drive_valid = '0;
    drive_last  = 1'b0;
    foreach (pending[k]) if (pending[k].index == index) pending[k].last_cycle = cycle;

    // Measure the window and the distance between crossing ends
    finish = cycle;
    if (finish - start > WindowCycles) begin
      fail($sformatf("%s spans %0d cycles, longer than a window", name, finish - start));
    end
    if (int'(finish - start) > length_max) length_max = int'(finish - start);
    if (previous_end >= 0 && (end_gap_min < 0 || finish - previous_end < end_gap_min)) begin
      end_gap_min = finish - previous_end;
      end_gap_min_name = name;
    end
    previous_end = finish;
    if (job.kind == KindFullLoad) begin
      full_load_hits += total;
      full_load_cycles += cycle - entry.first_cycle;
    end
  endtask

  // Reset in mid-traffic: every crossing in flight is lost, and the next one starts in the first cycle
  // after the release
  task automatic apply_reset(string name);
    longint completed = table_full_expected;
    foreach (pending[k]) completed -= pending[k].table_full;
    if (table_full_seen < completed || table_full_seen > table_full_expected) begin
      fail($sformatf(
           "table_full_o counted %0d before reset, expected %0d to %0d",
           table_full_seen,
           completed,
           table_full_expected
           ));
    end
    $display("tb: reset in crossing %s with %0d crossings in flight", name, pending.size());
    drive_valid = '0;
    drive_last  = 1'b0;
    drive_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    pending.delete();
    stats_expected.delete();
    crossings_done = crossings_started;
    stats_seen = crossings_started;
    slot_base = crossings_started;
    table_full_seen = 0;
    table_full_expected = 0;
    resets++;
    next_start = cycle;
    previous_start = -1;
    previous_end = -1;
    drive_rst_n = 1'b1;
  endtask

  // Wait until every crossing in flight is done
  task automatic drain();
    longint wait_start;
    wait_start = cycle;
    while (crossings_done < crossings_started && cycle - wait_start < DoneTimeout) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  function automatic job_t make_job(string name, int kind, int param, int toa_window,
                                    int gap_percent, int tail, int lead = 0, int extra_spacing = 0,
                                    int reset_after = -1, bit after_inserted = 1'b0,
                                    bit follow = 1'b0);
    job_t job;
    job.reset_after = reset_after;
    job.after_inserted = after_inserted;
    job.follow = follow;
    job.name = name;
    job.kind = kind;
    job.param = param;
    job.toa_window = toa_window;
    job.gap_percent = gap_percent;
    job.tail = tail;
    job.lead = lead;
    job.extra_spacing = extra_spacing;
    return job;
  endfunction

  // A real start in the cycle after an inserted one, which came 641 cycles after a late crossing
  // with dense boundary columns. The real crossing takes the slot two after the dense one and
  // writes its boundary rows and fragments while the dense crossing is still being walked. The
  // three crossings are sent four times, so that the dense one takes every slot.
  function automatic void push_inserted(ref job_t jobs[$]);
    for (int index = 0; index < 4; index++) begin
      jobs.push_back(make_job($sformatf("boundary_dense_before_inserted_%0d", index), KindBoundaryDense,
                              1, 4, 0, 0, LeadLate, 1));
      jobs.push_back(make_job($sformatf("inserted_%0d", index), KindEmpty, 0, 4, 0, 0));
      jobs.push_back(make_job($sformatf("boundary_dense_after_inserted_%0d", index),
                              KindBoundaryDense, 2, 4, 0, 0, 0, 0, -1, 1'b1));
    end
    jobs.push_back(make_job("shapes_after_inserted", KindShapes, 0, 4, 0, 0));
  endfunction

  initial begin
    job_t jobs[$];
    int random_crossings;
    int full_load_crossings;

    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: +seed is not given");
    if (!$value$plusargs("random=%d", random_crossings)) random_crossings = 24;
    if (!$value$plusargs("full=%d", full_load_crossings)) full_load_crossings = 3;
    $display("tb: cluster layer test, seed %0d", seed);

    // Give the asynchronous reset a falling edge, so flops leave their random start at once
    rst_tmr_n = '1;
    rst_n = 1'b1;
    #1;
    rst_tmr_n = '0;
    rst_n = 1'b0;
    valid = '0;
    hit = '0;
    last = 1'b0;
    slot = '0;
    for (int index = 0; index < NumSlots; index++) cfg_back[index] = random_cfg(4);
    repeat (5) @(posedge clk);
    drive_rst_n = 1'b1;
    @(posedge clk);

`ifdef CLUSTER_STORAGE_CASES
    // Line-buffer rows and labels of the plain-storage clusterer
    jobs.push_back(make_job("stale_rows_two_columns_back", KindStaleRows, 0, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_next_crossing", KindStaleRows, 0, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_first_columns_after_last", KindStaleRows, 1, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_bubbles", KindStaleRows, 0, 4, 50, 3));
    jobs.push_back(make_job("table_closes_in_one_cycle", KindTableCloses, 10, 4, 0, 0));
    jobs.push_back(make_job("table_closes_in_first_columns", KindTableCloses, 0, 4, 0, 0));
    jobs.push_back(make_job("table_closes_into_last_column", KindTableCloses, 62, 4, 0, 0));
    jobs.push_back(make_job("merge_chain_through_one_hit", KindMergeChain, 0, 4, 0, 0));
    jobs.push_back(make_job("comb_merges_eight_clusters", KindCombEight, 0, 4, 0, 0));
    jobs.push_back(make_job("columns_of_256_hits", KindHotColumns, 0, 4, 0, 0));
    jobs.push_back(make_job("hot_edge_column_split_by_time", KindHotEdgeSplit, 0, 10, 0, 0));
    jobs.push_back(make_job("hot_edge_column_split_odd_rows", KindHotEdgeSplit, 1, 10, 0, 0));
    jobs.push_back(make_job("cluster_on_both_bus_edges", KindBothEdges, 0, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_after_edges", KindStaleRows, 1, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_skipped_columns", KindStaleRows, 2, 4, 0, 0));
    jobs.push_back(make_job("stale_rows_skipped_columns_bubbles", KindStaleRows, 2, 4, 60, 1));
    jobs.push_back(make_job("absorbed_entries_fill_table", KindAbsorbedFull, 10, 4, 0, 0));
    jobs.push_back(make_job("absorbed_entries_to_last_column", KindAbsorbedFull, 60, 4, 0, 0));
    jobs.push_back(make_job("absorbed_entries_in_last_column", KindAbsorbedFull, 61, 4, 0, 0));
    jobs.push_back(make_job("absorbed_entries_bubbles", KindAbsorbedFull, 10, 4, 50, 2));
    jobs.push_back(make_job("fragment_links", KindFragmentLinks, 0, 6, 0, 0));
    jobs.push_back(make_job("fragment_links_bubbles", KindFragmentLinks, 0, 6, 40, 2));
    foreach (jobs[index]) drive(jobs[index]);
    drain();
`elsif CLUSTER_TABLE_FULL_END_CASES
    // Table-full hits that end a crossing, in a last column, with the next crossing's first hit in
    // the cycle after
    jobs.push_back(make_job("table_full_last_hit_bus_1_last_column", KindTableFullLastHit, 126, 4, 0,
                            0));
    jobs.push_back(make_job("next_crossing_across_the_boundary", KindTableFullLastHit, 128, 4, 0, 0,
                            0, 0, -1, 1'b0, 1'b1));
    jobs.push_back(make_job("table_full_last_hit_bus_0_last_column", KindTableFullLastHit, 62, 4, 0,
                            0));
    jobs.push_back(make_job("next_crossing_on_the_same_bus", KindTableFullLastHit, 0, 4, 0, 0, 0, 0,
                            -1, 1'b0, 1'b1));
    jobs.push_back(make_job("table_full_last_hit_end_a_cycle_later", KindTableFullLastHit, 254, 4, 0,
                            1));
    jobs.push_back(make_job("next_crossing_after_the_end_cycle", KindTableFullLastHit, 256, 4, 0, 0, 0,
                            0, -1, 1'b0, 1'b1));
    foreach (jobs[index]) drive(jobs[index]);
    drain();
`elsif CLUSTER_MERGE_CASES
    // Merge chains in one bus and across the bus boundaries
    jobs.push_back(make_job("three_way_merges_back_to_back", KindMergeLadder, 21, 4, 0, 0));
    jobs.push_back(make_job("three_way_merges_narrow_bands", KindMergeLadder, 4, 4, 0, 0));
    jobs.push_back(make_job("two_way_merges_every_row", KindMergeLadder, 121, 4, 0, 0));
    jobs.push_back(make_job("two_way_merges_narrow_bands", KindMergeLadder, 104, 4, 0, 0));
    jobs.push_back(make_job("three_way_merges_bubbles", KindMergeLadder, 4, 4, 50, 2));
    jobs.push_back(make_job("boundary_run_chains", KindBoundaryChains, 0, 4, 0, 0));
    jobs.push_back(make_job("boundary_run_chains_rotated", KindBoundaryChains, 13, 4, 0, 0));
    jobs.push_back(make_job("boundary_run_chains_bubbles", KindBoundaryChains, 22, 4, 60, 3));
    jobs.push_back(make_job("boundary_run_chains_full_table", KindBoundaryChains, 305, 4, 0, 0));
    jobs.push_back(make_job("boundary_run_chains_late", KindBoundaryChains, 7, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("boundary_runs_random_sparse", KindBoundaryRunsRandom, 30, 4, 0, 0));
    jobs.push_back(make_job("boundary_runs_random_dense", KindBoundaryRunsRandom, 145, 4, 0, 0));
    jobs.push_back(make_job("boundary_runs_random_full_table", KindBoundaryRunsRandom, 260, 4, 0, 0));
    jobs.push_back(make_job("boundary_runs_random_window_2", KindBoundaryRunsRandom, 345, 2, 0, 0));
    jobs.push_back(make_job("boundary_runs_random_window_6", KindBoundaryRunsRandom, 445, 6, 30, 1));
    jobs.push_back(make_job("edge_columns_full_tables_pairs", KindEdgeColumnsSplit, 0, 4, 0, 0));
    jobs.push_back(make_job("edge_columns_full_tables_offset", KindEdgeColumnsSplit, 2, 4, 0, 0));
    jobs.push_back(make_job("edge_columns_one_time_chain", KindEdgeColumnsSplit, 12, 4, 0, 0));
    jobs.push_back(make_job("edge_columns_one_column_a_side", KindEdgeColumnsSplit, 100, 4, 0, 0));
    jobs.push_back(make_job("table_flushed_at_crossing_end", KindTableFlush, 4, 4, 0, 0));
    jobs.push_back(make_job("first_column_table_flushed", KindTableFlush, 1, 4, 0, 0));
    jobs.push_back(make_job("first_column_table_closed_at_once", KindTableFlush, 3, 4, 0, 0));

    // Random boundary runs on this seed
    for (int index = 0; index < 8; index++) begin
      automatic int fill = int'(random_range(StreamMain, 60, 20));
      automatic int toa = int'(random_range(StreamMain, 8, 1));
      automatic int gap_percent = int'(random_range(StreamMain, 2)) * 30;
      automatic int tail = int'(random_range(StreamMain, 2));
      automatic int lead = int'(random_range(StreamMain, 1)) ? LeadLate : 0;
      jobs.push_back(make_job($sformatf("boundary_runs_random_%0d", index), KindBoundaryRunsRandom,
                              100 * (index + 5) + fill, toa, gap_percent, tail, lead));
    end
    foreach (jobs[index]) drive(jobs[index]);
    drain();
`else
    // Directed crossings
    jobs.push_back(make_job("empty", KindEmpty, 0, 4, 0, 0));
    jobs.push_back(make_job("isolated", KindIsolated, 0, 4, 0, 0));
    jobs.push_back(make_job("column_128_isolated", KindColumnIsolated, 130, 4, 0, 0));
    jobs.push_back(make_job("column_128_isolated_last_col", KindColumnIsolated, 190, 4, 0, 0));
    jobs.push_back(make_job("hot_column_same_time", KindHotSame, 200, 4, 0, 0));
    jobs.push_back(make_job("hot_column_alternate", KindHotAlternate, 300, 4, 0, 0));
    jobs.push_back(make_job("hot_column_alternate_gated_off", KindHotAlternate, 300, 255, 0, 0));
    jobs.push_back(make_job("merge_shapes", KindShapes, 0, 4, 0, 0));
    jobs.push_back(make_job("merge_shapes_bubbles", KindShapes, 0, 4, 50, 3));
    jobs.push_back(make_job("toa_window_4", KindToaPairs, 0, 4, 0, 0));
    jobs.push_back(make_job("toa_window_0", KindToaPairs, 0, 0, 0, 0));
    jobs.push_back(make_job("toa_gating_off", KindToaPairs, 0, 255, 0, 0));
    jobs.push_back(make_job("first_last_columns", KindFirstLast, 0, 4, 0, 0));
    jobs.push_back(make_job("bus_boundary", KindBoundary, 0, 4, 0, 0));
    jobs.push_back(make_job("bus_boundary_bubbles", KindBoundary, 0, 4, 70, 5));
    jobs.push_back(make_job("review_case3", KindReviewCase3, 0, 4, 0, 0));
    jobs.push_back(make_job("review_case3_51_rows", KindReviewCase3Short, 0, 4, 0, 0));

    // A long crossing ending late in its window, then a short one at the next allowed start, so the
    // second ends while the first is still being clustered
    jobs.push_back(make_job("boundary_dense_late", KindBoundaryDense, 0, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("last_column_split", KindLastColumnSplit, 0, 4, 0, 0));
    jobs.push_back(make_job("mid_column_end_late", KindMidColumn, 0, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("short_after_mid_column", KindMidColumn, 0, 4, 0, 0));
    jobs.push_back(make_job("random_late", KindRandom, 400, 4, 10, 0, LeadLate));
    jobs.push_back(make_job("short_random_after_late", KindRandom, 400, 4, 0, 0));
    jobs.push_back(make_job("full_window", KindFullLoad, 0, 4, 0, 0));
    jobs.push_back(make_job("short_merge_after_full_window", KindShortMerge, 0, 4, 0, 0));
    jobs.push_back(make_job("boundary_dense_late_2", KindBoundaryDense, 0, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("short_merge_after_dense", KindShortMerge, 0, 4, 0, 0));

    // Inserted starts ahead of the random crossings, so that these are drawn with other indices
`ifdef CLUSTER_INSERTED_FIRST
    push_inserted(jobs);
`endif

    // Random crossings on this seed
    for (int index = 0; index < random_crossings; index++) begin
      automatic int toa_choice = int'(random_range(StreamMain, 9));
      automatic int toa = (toa_choice == 9) ? 255 : toa_choice;
      automatic int lead_choice = int'(random_range(StreamMain, 2));
      automatic int lead = (lead_choice == 2) ? LeadLate : lead_choice * int'(random_range(StreamMain, 200));
      automatic int param = int'(random_range(StreamMain, 1200, 50));
      automatic int gap_percent = int'(random_range(StreamMain, 3)) * 20;
      automatic int tail = int'(random_range(StreamMain, 3));
      automatic int spaced = int'(random_range(StreamMain, 1));
      automatic int extra_spacing = spaced * int'(random_range(StreamMain, 40));
      jobs.push_back(make_job($sformatf("random_%0d", index), KindRandom, param, toa, gap_percent,
                              tail, lead, extra_spacing));
    end

    // Reset while crossings are in flight, then traffic from the first cycle after the release
    jobs.push_back(make_job("before_reset", KindRandom, 600, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("reset_mid_crossing", KindFullLoad, 0, 4, 0, 0, 0, 0, 10));
    jobs.push_back(make_job("first_cycle_after_reset", KindBoundary, 0, 4, 0, 0));
    jobs.push_back(make_job("after_reset_random", KindRandom, 800, 4, 20, 1));
    jobs.push_back(make_job("reset_in_merge", KindBoundaryDense, 0, 4, 0, 0, LeadLate));
    jobs.push_back(make_job("reset_hits", KindRandom, 800, 4, 0, 0, 0, 0, 3));
    jobs.push_back(make_job("after_second_reset", KindShapes, 0, 4, 0, 0));

    // Full load: 512 hits on every bus at full rate
    for (int index = 0; index < full_load_crossings; index++) begin
      jobs.push_back(make_job($sformatf("full_load_%0d", index), KindFullLoad, 0, 4, 0, 0));
    end

    foreach (jobs[index]) drive(jobs[index]);
    drain();

    // Fragment store errors: single errors must change nothing, double errors drop fragments and
    // flag their crossing
    if (frag_single_seen != 0 || frag_double_seen != 0) begin
      fail($sformatf("fragment store errors before any were planted: %0d single, %0d double",
                     frag_single_seen, frag_double_seen));
    end
    $display("tb: single errors in every fragment store word");
    store_error_bits = 1;
    drive(make_job("store_single_boundary", KindBoundary, 0, 4, 0, 0));
    drive(make_job("store_single_shapes", KindShapes, 0, 4, 30, 2));
    drive(make_job("store_single_random", KindRandom, 800, 4, 0, 0, LeadLate));
    drive(make_job("store_single_dense", KindBoundaryDense, 0, 4, 0, 0));
    drain();
    if (frag_single_seen == 0) fail("no corrected fragment store read counted");
    if (frag_double_seen != 0) fail($sformatf("%0d double errors counted", frag_double_seen));
    $display("tb: figure: %0d corrected fragment store reads", frag_single_seen);

    $display("tb: double errors in every fragment store word");
    store_error_bits = 2;
    frag_single_seen = 0;
    drive(make_job("store_double_boundary", KindBoundary, 0, 4, 0, 0));
    drive(make_job("store_double_dense", KindBoundaryDense, 0, 4, 0, 0));
    drain();
    store_error_bits = 0;
    if (frag_double_seen == 0) fail("no fragment store double error counted");
    if (frag_single_seen != 0) fail($sformatf("%0d single errors counted", frag_single_seen));
    if (lossy_flagged == 0) fail("no crossing flagged fragment_double");
    $display("tb: figure: %0d fragment store reads with a double error, %0d crossings flagged",
             frag_double_seen, lossy_flagged);
    drive(make_job("store_clean_after_errors", KindShapes, 0, 4, 0, 0));
    drain();

    // Body queue double errors. A late dense boundary crossing is done about 200 cycles after its
    // last hit, so the body clusters of the full-load crossing after it wait in the SRAM.
    if (queue_single_seen != 0 || queue_double_seen != 0) begin
      fail($sformatf("body queue errors before any were planted: %0d single, %0d double",
                     queue_single_seen, queue_double_seen));
    end
    $display("tb: double errors in both clusters of every body queue word");
    queue_error_bits = 2;
    for (int index = 0; index < 2; index++) begin
      drive(make_job($sformatf("queue_double_dense_late_%0d", index), KindBoundaryDense, 0, 4, 0, 0,
                     LeadLate));
      drive(make_job($sformatf("queue_double_full_load_%0d", index), KindFullLoad, 0, 4, 0, 0));
    end
    drain();
    queue_error_bits = 0;
    if (queue_double_seen == 0) fail("no body queue double error counted");
    if (queue_single_seen != 0) fail($sformatf("%0d body queue single errors counted", queue_single_seen));
    if (queue_flagged == 0) fail("no crossing flagged queue_double");
    $display("tb: figure: %0d body queue reads with a double error, %0d clusters dropped, %0d crossings flagged",
             queue_double_seen, queue_lost, queue_flagged);
    drive(make_job("queue_clean_after_errors", KindShapes, 0, 4, 0, 0));
    drain();
    if (resets != 2) fail($sformatf("%0d resets applied, expected 2", resets));

    $display("tb: real starts in the cycle after an inserted start");
    jobs.delete();
    push_inserted(jobs);
    foreach (jobs[index]) drive(jobs[index]);
    drain();
`endif

    if (crossings_done != crossings_started) begin
      fail($sformatf("%0d crossings started, %0d done", crossings_started, crossings_done));
    end
    if (stats_seen != crossings_started) begin
      fail($sformatf("%0d crossings started, %0d stats records", crossings_started, stats_seen));
    end
    if (table_full_seen != table_full_expected) begin
      fail($sformatf("table_full_o counted %0d, expected %0d", table_full_seen, table_full_expected
           ));
    end

    $display("tb: figure: largest done latency %0d cycles after last_i (%s)", latency_max,
             latency_max_name);
    if (full_load_cycles > 0) begin
      $display("tb: figure: full load %0d hits in %0d cycles, %0.2f hits per cycle per layer",
               full_load_hits, full_load_cycles, real'(full_load_hits) / real'(full_load_cycles));
    end
    $display("tb: figure: most open-cluster table entries taken in the model under full load %0d",
             open_max_full_load);
    $display("tb: figure: closest crossing starts %0d cycles apart, longest crossing %0d cycles",
             start_gap_min, length_max);
    $display("tb: figure: closest crossing ends %0d cycles apart (%s)", end_gap_min,
             end_gap_min_name);
    finish_test(errors);
  end

endmodule
