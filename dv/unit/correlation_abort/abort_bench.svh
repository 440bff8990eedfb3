// Correlation abort bench

// Included inside module tb by the abort tests

import hsl_pkg::*;
import hsl_tb_random_pkg::*;

// Stimulus grid: bottoms sit on columns 16 half-pixels apart with 16 rows each, so a top
// within two half-pixels of its own bottom is out of reach of every other bottom
localparam int RowsPerColumn = 16;
localparam int ColumnStep = 16;
localparam int RowStep = 30;
localparam int FirstColumn = 4;
localparam int FirstRow = 16;
localparam int RegionHalfPixels = 128;
localparam int OrderSlack = 6;
localparam int LaneQueueEntries = 16;

localparam int BendWindow = 3;
localparam int RowTolerance = 4;
localparam int DtMin = -4;
localparam int DtShift = 0;
localparam int DtMax = DtMin + (8 << DtShift) - 1;
localparam int RtEdgeStep = 16;

localparam int QuietCycles = 200;
localparam int ReleaseCycles = 20;
localparam int WaitLimit = 20000;
localparam longint RunLimit = 400000;

typedef enum int {
  OutcomeNormal,
  OutcomeAbortUnstarted,
  OutcomeAbortRunning,
  OutcomeAbortFinished,
  OutcomeAbortAny,
  OutcomeRecorded
} outcome_e;

class crossing_c;
  int index;
  string name;
  outcome_e outcome;
  logic [NumRegions-1:0] held_lanes;
  cluster_t clusters[NumLayers][NumRegions][$];
  int sent[NumLayers][NumRegions];
  int discarded[NumLayers];
  int stored_bottoms[NumRegions];
  candidate_t expected[NumRegions][$];
  bit seen[NumRegions][$];
  int delivered[NumRegions];
  bit ended;
  back_stats_t end_record;
endclass

logic clk = 1'b0;
`include "hsl_correlation_dut.svh"

int errors = 0;
longint cycle = 0;
int offsets[NumRegions] = '{-1, 0, 1, -1, 0, 1, -1, 0};
crossing_c crossings[$];
crossing_c in_flight[$];
int store_seen[NumLayers] = '{0, 0};
logic [NumRegions-1:0] hold = '0;
int ready_percent = 100;
int ended = 0;
int gap_percent = 0;
bit end_hold = 1'b0;
bit end_pending = 1'b0;
back_stats_t end_offered;
// Set while a test plants store errors and checks their counts itself
bit store_errors_planted = 1'b0;

always #5 clk = ~clk;

always @(posedge clk) cycle <= cycle + 1;

function automatic void fail(string message);
  $display("tb: ERROR at cycle %0d: %s", cycle, message);
  errors++;
endfunction

// Table stand-in: held lanes see cand_ready low, the others a random share of cycles
always @(negedge clk) begin
  for (int region = 0; region < NumRegions; region++) begin
    cand_ready[region] = !hold[region] && (int'(random_range(StreamReady, 99)) < ready_percent);
  end
  end_ready = !end_hold && (random_range(StreamReady, 3) != 0);
end

// Settings shared by every slot
function automatic cfg_back_t make_cfg();
  cfg_back_t cfg;
  cfg = '0;
  cfg.toa_window = TimeWidth'(4);
  cfg.bend_window = 4'(BendWindow);
  cfg.row_tolerance = RowHalfWidth'(RowTolerance);
  cfg.dt_min = (TimeWidth + 1)'(DtMin);
  cfg.dt_shift = 2'(DtShift);
  for (int edge_index = 0; edge_index < 5; edge_index++) begin
    cfg.rt_edge[edge_index] = TimeWidth'(RtEdgeStep * edge_index);
  end
  for (int region = 0; region < NumRegions; region++) begin
    cfg.region_offset[region] = BendWidth'(offsets[region]);
  end
  cfg.default_decision = 4'd0;
  cfg.stub_limit = (ColHalfWidth + 1)'(600);
  return cfg;
endfunction

function automatic bit bottom_kept(cluster_t bottom);
  return !bottom.wide && int'(bottom.time_min) >= 0 && int'(bottom.time_min) < 4 * RtEdgeStep;
endfunction

function automatic bit top_kept(cluster_t top);
  return !top.wide && int'(top.time_min) >= DtMin &&
      int'(top.time_min) <= 4 * RtEdgeStep - 1 + DtMax;
endfunction

function automatic int rt_bin_of(int time_value);
  int bin = 0;
  for (int edge_index = 1; edge_index < 4; edge_index++) begin
    if (RtEdgeStep * edge_index <= time_value) bin = edge_index;
  end
  return bin;
endfunction

// Build a crossing on the grid, one top per bottom, with a few bottoms that the store must discard
function automatic crossing_c make_crossing(string name, int counts[NumRegions], outcome_e outcome,
                                            logic [NumRegions-1:0] held_lanes = '0);
  crossing_c entry = new();
  entry.index = crossings.size();
  entry.name = $sformatf("%0d:%s", entry.index, name);
  entry.outcome = outcome;
  entry.held_lanes = held_lanes;
  entry.ended = 1'b0;
  for (int layer = 0; layer < NumLayers; layer++) entry.discarded[layer] = 0;

  // Place the clusters
  for (int region = 0; region < NumRegions; region++) begin
    for (int layer = 0; layer < NumLayers; layer++) entry.sent[layer][region] = 0;
    entry.stored_bottoms[region] = 0;
    entry.delivered[region] = 0;
    for (int number = 0; number < counts[region]; number++) begin
      cluster_t bottom;
      cluster_t top;
      int column = number / RowsPerColumn;
      int row_slot = number % RowsPerColumn;
      int bend = (number * 3) % 5 - 2;
      int dt = DtMin + (number % 8);
      bottom = '0;
      bottom.col_half = ColHalfWidth'(RegionHalfPixels * region + FirstColumn + ColumnStep * column);
      bottom.row_half = RowHalfWidth'(FirstRow + RowStep * row_slot);
      bottom.width_class = WidthClassWidth'(number % 4);
      bottom.time_min = TimeWidth'(4 + (number * 7) % 56);
      bottom.tot_sum = TotSumWidth'((number * 13) % 256);
      if (number % 37 == 5) begin
        bottom.wide = 1'b1;
        bottom.width_class = WidthClassWidth'(3);
      end
      if (number % 41 == 9) bottom.time_min = TimeWidth'(64 + number % 7);
      top = '0;
      top.col_half = ColHalfWidth'(int'(bottom.col_half) + offsets[region] + bend);
      top.row_half = RowHalfWidth'(int'(bottom.row_half) + number % 3 - 1);
      top.width_class = WidthClassWidth'((number + 1) % 4);
      top.time_min = bottom.time_min < 60 ? TimeWidth'(int'(bottom.time_min) + dt) : TimeWidth'(50);
      top.tot_sum = TotSumWidth'((number * 5) % 256);
      entry.clusters[LayerBottom][region].push_back(bottom);
      entry.clusters[LayerTop][region].push_back(top);
      if (bottom_kept(bottom)) entry.stored_bottoms[region]++;
      else entry.discarded[LayerBottom]++;
      if (!top_kept(top)) entry.discarded[LayerTop]++;
    end
  end

  // Work out each stored bottom's single candidate from the specification's rules
  for (int region = 0; region < NumRegions; region++) begin
    for (int position = 0; position < entry.clusters[LayerBottom][region].size(); position++) begin
      cluster_t bottom = entry.clusters[LayerBottom][region][position];
      int key = int'(bottom.col_half) + offsets[region];
      int pairs = 0;
      int in_reach = 0;
      candidate_t found;
      if (!bottom_kept(bottom)) continue;
      found = '0;
      for (int neighbour = region - 1; neighbour <= region + 1; neighbour++) begin
        if (neighbour < 0 || neighbour >= NumRegions) continue;
        for (
            int top_position = 0;
            top_position < entry.clusters[LayerTop][neighbour].size();
            top_position++
        ) begin
          cluster_t top = entry.clusters[LayerTop][neighbour][top_position];
          int bend = int'(top.col_half) - key;
          int row_difference = int'(top.row_half) - int'(bottom.row_half);
          int dt = int'(top.time_min) - int'(bottom.time_min);
          if (!top_kept(top)) continue;
          if (bend >= -BendWindow - OrderSlack && bend <= BendWindow + OrderSlack) in_reach++;
          if (bend < -BendWindow || bend > BendWindow) continue;
          if (row_difference < -RowTolerance || row_difference > RowTolerance) continue;
          if (dt < DtMin || dt > DtMax) continue;
          pairs++;
          found.addr.region = RegionWidth'(region);
          found.addr.bend = BendWidth'(bend);
          found.addr.dt_bin = DtBinWidth'((dt - DtMin) >> DtShift);
          found.addr.rt_bin = RtBinWidth'(rt_bin_of(int'(bottom.time_min)));
          found.addr.width_class = bottom.width_class;
          found.col_half = bottom.col_half;
          found.row_half = bottom.row_half;
        end
      end
      if (pairs != 1 || in_reach > CorrelatorWindow) begin
        fail($sformatf(
             "%s stimulus: bottom (%0d, %0d) has %0d candidates and %0d tops in reach",
             entry.name,
             bottom.col_half,
             bottom.row_half,
             pairs,
             in_reach
             ));
      end
      entry.expected[region].push_back(found);
      entry.seen[region].push_back(1'b0);
    end
  end
  crossings.push_back(entry);
  return entry;
endfunction

function automatic int sum_lanes(int values[NumRegions], int first, int last);
  int total = 0;
  for (int region = first; region <= last; region++) total += values[region];
  return total;
endfunction

// Candidates belong to the oldest crossing in flight
function automatic void take_candidate(int region);
  crossing_c head;
  int hit = -1;
  if (in_flight.size() == 0) begin
    fail($sformatf("candidate on lane %0d with no crossing in flight", region));
    return;
  end
  head = in_flight[0];
  if (cand_slot != SlotWidth'(head.index % NumSlots)) begin
    fail($sformatf(
         "%s candidate on lane %0d for slot %0d, expected %0d",
         head.name,
         region,
         cand_slot,
         head.index % NumSlots
         ));
  end
  if (head.outcome == OutcomeAbortUnstarted) begin
    fail($sformatf(
         "%s candidate on lane %0d from a crossing aborted before its start", head.name, region));
  end
  if (cand_valid[region] != 2'b01) begin
    fail($sformatf(
         "%s lane %0d offers cand_valid %b for a bottom with one top in reach",
         head.name,
         region,
         cand_valid[region]
         ));
  end
  for (int position = 0; position < head.expected[region].size(); position++) begin
    if (head.expected[region][position].col_half == cand[region][0].col_half &&
        head.expected[region][position].row_half == cand[region][0].row_half) begin
      hit = position;
    end
  end
  if (hit < 0) begin
    fail($sformatf(
         "%s lane %0d candidate for an unknown bottom (%0d, %0d)",
         head.name,
         region,
         cand[region][0].col_half,
         cand[region][0].row_half
         ));
    return;
  end
  if (cand[region][0] != head.expected[region][hit]) begin
    fail($sformatf(
         "%s lane %0d candidate %h, expected %h",
         head.name,
         region,
         cand[region][0],
         head.expected[region][hit]
         ));
  end
  if (head.seen[region][hit]) begin
    fail($sformatf(
         "%s lane %0d bottom (%0d, %0d) offered twice",
         head.name,
         region,
         cand[region][0].col_half,
         cand[region][0].row_half
         ));
  end
  head.seen[region][hit] = 1'b1;
  head.delivered[region]++;
endfunction

function automatic void check_store_stats(int layer);
  crossing_c entry;
  if (store_seen[layer] >= crossings.size()) begin
    fail($sformatf("layer %0d store stats with no crossing sent", layer));
    return;
  end
  entry = crossings[store_seen[layer]];
  store_seen[layer]++;
  if (store_stats[layer].slot != SlotWidth'(entry.index % NumSlots) ||
      store_stats[layer].clusters_discarded != CountWidth'(entry.discarded[layer]) ||
      store_stats[layer].store_region_full != '0) begin
    fail($sformatf(
         "%s layer %0d store stats: slot %0d discarded %0d region full %0d, expected slot %0d discarded %0d region full 0",
         entry.name,
         layer,
         store_stats[layer].slot,
         store_stats[layer].clusters_discarded,
         store_stats[layer].store_region_full,
         entry.index % NumSlots,
         entry.discarded[layer]
         ));
  end
endfunction

// Check the end record against the crossing's outcome
function automatic void take_end();
  crossing_c head;
  int stored;
  int delivered;
  int unprocessed;
  int expected;
  if (in_flight.size() == 0) begin
    fail("end record with no crossing in flight");
    return;
  end
  head = in_flight.pop_front();
  head.ended = 1'b1;
  ended++;
  stored = sum_lanes(head.stored_bottoms, 0, NumRegions - 1);
  delivered = sum_lanes(head.delivered, 0, NumRegions - 1);
  unprocessed = int'(end_stats.bottoms_unprocessed);

  if (end_stats.slot != SlotWidth'(head.index % NumSlots)) begin
    fail(
        $sformatf(
        "%s end record for slot %0d, expected %0d", head.name, end_stats.slot, head.index % NumSlots
        ));
  end

  // The test checks a recorded crossing itself
  if (head.outcome == OutcomeRecorded) begin
    head.end_record = end_stats;
    return;
  end
  if (end_stats.window_dropped != '0 || end_stats.store_double != '0) begin
    fail($sformatf(
         "%s end record window_dropped %0d store_double %0d, expected 0 and 0",
         head.name,
         end_stats.window_dropped,
         end_stats.store_double
         ));
  end

  // A bottom counts as processed once it has been compared. Each stored bottom here has
  // exactly one top in reach, so a compared bottom gives exactly one candidate, and the
  // specification keeps the stubs of compared bottoms after an abort. Every stored bottom is
  // then either delivered as a candidate or counted as unprocessed, with no slack.
  case (head.outcome)
    OutcomeNormal, OutcomeAbortFinished: expected = 0;
    OutcomeAbortUnstarted: expected = stored;
    default: expected = stored - delivered;
  endcase
  if (unprocessed != expected) begin
    fail($sformatf(
         "%s bottoms_unprocessed %0d, expected %0d (%0d stored, %0d delivered)",
         head.name,
         unprocessed,
         expected,
         stored,
         delivered
         ));
  end

  for (int region = 0; region < NumRegions; region++) begin
    int lane_stored = head.stored_bottoms[region];
    int lane_delivered = head.delivered[region];
    case (head.outcome)
      OutcomeNormal, OutcomeAbortFinished: begin
        if (lane_delivered != lane_stored) begin
          fail($sformatf(
               "%s lane %0d delivered %0d of %0d bottoms",
               head.name,
               region,
               lane_delivered,
               lane_stored
               ));
        end
      end
      OutcomeAbortUnstarted: begin
        if (lane_delivered != 0) begin
          fail($sformatf(
               "%s lane %0d delivered %0d bottoms after an abort before the start",
               head.name,
               region,
               lane_delivered
               ));
        end
      end
      default: begin
        if (!head.held_lanes[region] && head.held_lanes != '0 &&
            lane_delivered != lane_stored) begin
          fail($sformatf(
               "%s free lane %0d delivered %0d of %0d bottoms before the abort",
               head.name,
               region,
               lane_delivered,
               lane_stored
               ));
        end
        if (head.held_lanes[region] && lane_stored > LaneQueueEntries &&
            lane_delivered >= lane_stored) begin
          fail($sformatf(
               "%s held lane %0d delivered all %0d bottoms", head.name, region, lane_stored));
        end
      end
    endcase
  end
  if (head.outcome == OutcomeAbortRunning && unprocessed == 0) begin
    fail($sformatf("%s was meant to be aborted in its run, but no bottom is unprocessed", head.name
         ));
  end

  $display(
      "tb: %s ended: %0d stored bottoms, %0d delivered, bottoms_unprocessed %0d (expected %0d)",
      head.name, stored, delivered, unprocessed, expected);
  $display("tb:   lanes 0-3 stored %0d delivered %0d, lanes 4-7 stored %0d delivered %0d",
           sum_lanes(head.stored_bottoms, 0, 3), sum_lanes(head.delivered, 0, 3), sum_lanes(
           head.stored_bottoms, 4, 7), sum_lanes(head.delivered, 4, 7));
endfunction

// Monitor the outputs
always @(posedge clk) begin
  if (rst_n) begin
    if ($isunknown({cand_valid, end_valid, store_stats_valid})) begin
      fail("unknown control output");
    end
    if (store_double != '0 && !store_errors_planted) fail($sformatf("store_double_o %b", store_double));
    for (int region = 0; region < NumRegions; region++) begin
      if (cand_ready[region] && cand_valid[region] != '0) take_candidate(region);
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (store_stats_valid[layer]) check_store_stats(layer);
    end
    if (end_pending && !end_valid) fail("end_valid dropped before end_ready");
    if (end_pending && end_valid && end_stats != end_offered) begin
      fail("end record changed while it waited for end_ready");
    end
    end_pending = end_valid && !end_ready;
    end_offered = end_stats;
    if (end_valid && end_ready) take_end();
  end
end

// Stop a run that hangs
always @(posedge clk) begin
  if (cycle > RunLimit) begin
    fail($sformatf(
         "run limit of %0d cycles reached with %0d crossings in flight", RunLimit, in_flight.size()
         ));
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1, "tb: run limit");
  end
end

// Send a layer's clusters, all of them or at most a given number
task automatic send_clusters(crossing_c entry, int layer, int limit = -1);
  int count = 0;
  bit any;
  do begin
    @(negedge clk);
    any = 1'b0;
    for (int region = 0; region < NumRegions; region++) begin
      cluster_valid[layer][region] = 1'b0;
      cluster[layer][region] = cluster_t'(random_bits(StreamLane + layer, $bits(cluster_t)));
      if (entry.sent[layer][region] < entry.clusters[layer][region].size() &&
          (limit < 0 || count < limit)) begin
        any = 1'b1;
        if (int'(random_range(StreamLane + layer, 99)) >= gap_percent) begin
          cluster_valid[layer][region] = 1'b1;
          cluster[layer][region] = entry.clusters[layer][region][entry.sent[layer][region]];
          entry.sent[layer][region]++;
          count++;
        end
      end
    end
  end while (any);
endtask

task automatic send_done(crossing_c entry, int layer);
  @(negedge clk);
  cluster_done[layer] = 1'b1;
  cluster_done_slot[layer] = SlotWidth'(entry.index % NumSlots);
  @(negedge clk);
  cluster_done[layer] = 1'b0;
  cluster_done_slot[layer] = SlotWidth'(random_word(StreamLane + layer));
endtask

task automatic send_crossing(crossing_c entry);
  fork
    begin
      send_clusters(entry, LayerBottom);
      send_done(entry, LayerBottom);
    end
    begin
      send_clusters(entry, LayerTop);
      send_done(entry, LayerTop);
    end
  join
endtask


// Both layers of the new crossing claim the buffer, the given layer first
task automatic claim(crossing_c entry, int first_layer, int gap);
  $display("tb: %s claims buffer %0d at cycle %0d, layer %0d first, the other %0d cycles later",
           entry.name, entry.index % 2, cycle, first_layer, gap);
  send_clusters(entry, first_layer, 1);
  repeat (gap) @(negedge clk);
  send_clusters(entry, 1 - first_layer, 1);
endtask

task automatic wait_ended(crossing_c entry);
  int waited = 0;
  while (!entry.ended && waited < 4 * WaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (!entry.ended) fail($sformatf("%s has no end record after %0d cycles", entry.name, waited));
endtask

task automatic wait_delivered(crossing_c entry, int total);
  int waited = 0;
  while (sum_lanes(
      entry.delivered, 0, NumRegions - 1
  ) < total && waited < WaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= WaitLimit) fail($sformatf("%s delivered no %0d candidates", entry.name, total));
endtask

// Wait until the free lanes are done and every held lane has a candidate waiting
task automatic wait_settled(crossing_c entry);
  int waited = 0;
  bit settled = 1'b0;
  while (!settled && waited < WaitLimit) begin
    @(posedge clk);
    waited++;
    settled = 1'b1;
    for (int region = 0; region < NumRegions; region++) begin
      if (entry.held_lanes[region]) begin
        if (entry.stored_bottoms[region] > 0 && cand_valid[region] == '0) settled = 1'b0;
      end else if (entry.delivered[region] < entry.stored_bottoms[region]) begin
        settled = 1'b0;
      end
    end
  end
  if (!settled) fail($sformatf("%s lanes did not settle in %0d cycles", entry.name, WaitLimit));
  repeat (QuietCycles) @(posedge clk);
endtask

function automatic crossing_c normal_crossing(string name, int most);
  int counts[NumRegions];
  foreach (counts[region]) counts[region] = int'(random_range(StreamMain, most));
  counts[random_range(StreamMain, NumRegions-1)] = most;
  return make_crossing(name, counts, OutcomeNormal);
endfunction

// Case 1: the lagging layer's done of the victim comes late, so its correlation never starts.
// With late clusters the lagging layer also sends the victim's clusters after the claim.
task automatic abort_unstarted(string name, int counts[NumRegions], int leading,
                               bit late_clusters = 1'b0);
  crossing_c victim = make_crossing(name, counts, OutcomeAbortUnstarted);
  crossing_c follower = normal_crossing({name, "_follower"}, 12);
  crossing_c claimer = normal_crossing({name, "_claimer"}, 12);
  bit claimed = 1'b0;
  $display("tb: case %s at cycle %0d, layer %0d leads", victim.name, cycle, leading);
  in_flight.push_back(victim);
  in_flight.push_back(follower);
  in_flight.push_back(claimer);
  fork
    begin
      send_clusters(victim, leading);
      send_done(victim, leading);
      send_clusters(follower, leading);
      send_done(follower, leading);
      $display("tb: %s claims buffer %0d at cycle %0d", claimer.name, claimer.index % 2, cycle);
      send_clusters(claimer, leading, 1);
      claimed = 1'b1;
      repeat (30) @(negedge clk);
      send_clusters(claimer, leading);
      send_done(claimer, leading);
    end
    begin
      if (!late_clusters) send_clusters(victim, 1 - leading);
      wait (claimed);
      repeat (30) @(negedge clk);
      if (late_clusters) send_clusters(victim, 1 - leading);
      send_done(victim, 1 - leading);
      send_clusters(follower, 1 - leading);
      send_done(follower, 1 - leading);
      send_clusters(claimer, 1 - leading);
      send_done(claimer, 1 - leading);
    end
  join
  wait_ended(claimer);
endtask

// The leading layer runs three crossings ahead, so the second victim is stopped while the
// first still waits for its lagging done
task automatic abort_unstarted_twice(string name, int first_counts[NumRegions],
                                     int second_counts[NumRegions], int leading);
  crossing_c first = make_crossing({name, "_first"}, first_counts, OutcomeAbortUnstarted);
  crossing_c second = make_crossing({name, "_second"}, second_counts, OutcomeAbortUnstarted);
  crossing_c first_claimer = normal_crossing({name, "_first_claimer"}, 12);
  crossing_c second_claimer = normal_crossing({name, "_second_claimer"}, 12);
  bit claimed = 1'b0;
  $display("tb: case %s at cycle %0d, layer %0d leads", first.name, cycle, leading);
  in_flight.push_back(first);
  in_flight.push_back(second);
  in_flight.push_back(first_claimer);
  in_flight.push_back(second_claimer);
  fork
    begin
      send_clusters(first, leading);
      send_done(first, leading);
      send_clusters(second, leading);
      send_done(second, leading);
      send_clusters(first_claimer, leading);
      send_done(first_claimer, leading);
      $display("tb: %s claims buffer %0d at cycle %0d", second_claimer.name,
               second_claimer.index % 2, cycle);
      send_clusters(second_claimer, leading, 1);
      claimed = 1'b1;
      repeat (30) @(negedge clk);
      send_clusters(second_claimer, leading);
      send_done(second_claimer, leading);
    end
    begin
      send_clusters(first, 1 - leading);
      wait (claimed);
      repeat (30) @(negedge clk);
      send_done(first, 1 - leading);
      send_clusters(second, 1 - leading);
      send_done(second, 1 - leading);
      send_clusters(first_claimer, 1 - leading);
      send_done(first_claimer, 1 - leading);
      send_clusters(second_claimer, 1 - leading);
      send_done(second_claimer, 1 - leading);
    end
  join
  wait_ended(second_claimer);
endtask

// Case 2 and the finished case: the victim runs with some lanes held, and the crossing two
// later claims its buffer once the lanes have settled or enough candidates have left
task automatic abort_running(string name, int counts[NumRegions], outcome_e outcome,
                             logic [NumRegions-1:0] held_lanes, int first_layer, int gap,
                             int run_ready = 100, int claim_after = -1);
  crossing_c victim = make_crossing(name, counts, outcome, held_lanes);
  crossing_c follower = normal_crossing({name, "_follower"}, 10);
  crossing_c claimer = normal_crossing({name, "_claimer"}, 10);
  $display("tb: case %s at cycle %0d", victim.name, cycle);
  hold = held_lanes;
  ready_percent = run_ready;
  in_flight.push_back(victim);
  in_flight.push_back(follower);
  in_flight.push_back(claimer);
  send_crossing(victim);
  send_crossing(follower);
  if (claim_after < 0) wait_settled(victim);
  else wait_delivered(victim, claim_after);
  $display("tb: %s has %0d candidates delivered before the claim", victim.name, sum_lanes(
           victim.delivered, 0, NumRegions - 1));
  if (victim.ended) fail($sformatf("%s ended before the claim", victim.name));
  claim(claimer, first_layer, gap);
  repeat (ReleaseCycles) @(posedge clk);
  hold = '0;
  ready_percent = 100;
  send_crossing(claimer);
  wait_ended(claimer);
endtask

// Two aborts in a row: the first victim still drains its held candidates when the crossing
// three later takes the buffer of the second victim, which has not started. A layer's clusters
// belong to the crossing after its last done, so the first claimer is sent whole before the
// second claims.
task automatic abort_chain(string name, int first_counts[NumRegions], outcome_e first_outcome,
                           int second_counts[NumRegions], int first_layer);
  crossing_c first = make_crossing({name, "_first"}, first_counts, first_outcome, '1);
  crossing_c second = make_crossing({name, "_second"}, second_counts, OutcomeAbortUnstarted);
  crossing_c first_claimer = normal_crossing({name, "_first_claimer"}, 10);
  crossing_c second_claimer = normal_crossing({name, "_second_claimer"}, 10);
  $display("tb: case %s at cycle %0d", first.name, cycle);
  hold = '1;
  ready_percent = 100;
  in_flight.push_back(first);
  in_flight.push_back(second);
  in_flight.push_back(first_claimer);
  in_flight.push_back(second_claimer);
  send_crossing(first);
  send_crossing(second);
  wait_settled(first);
  claim(first_claimer, first_layer, 3);
  send_crossing(first_claimer);
  repeat (30) @(negedge clk);
  claim(second_claimer, 1 - first_layer, 5);
  repeat (ReleaseCycles) @(posedge clk);
  if (first.ended) fail($sformatf("%s ended with its candidates held", first.name));
  hold = '0;
  send_crossing(second_claimer);
  wait_ended(second_claimer);
endtask

// Case 1 with an empty follower: the lagging layer claims the same buffer a given number of
// cycles after the victim's late done, while the victim may still be settling or holding its
// end record
task automatic abort_unstarted_quick(string name, int counts[NumRegions], int leading, int delay,
                                     bit hold_end);
  int no_clusters[NumRegions] = '{default: 0};
  crossing_c victim = make_crossing(name, counts, OutcomeAbortUnstarted);
  crossing_c follower = make_crossing({name, "_empty"}, no_clusters, OutcomeNormal);
  crossing_c claimer = normal_crossing({name, "_claimer"}, 12);
  bit claimed = 1'b0;
  hold = '0;
  ready_percent = 100;
  in_flight.push_back(victim);
  in_flight.push_back(follower);
  in_flight.push_back(claimer);
  fork
    begin
      send_clusters(victim, leading);
      send_done(victim, leading);
      send_done(follower, leading);
      send_clusters(claimer, leading, 1);
      claimed = 1'b1;
      send_clusters(claimer, leading);
      send_done(claimer, leading);
    end
    begin
      send_clusters(victim, 1 - leading);
      wait (claimed);
      repeat (30) @(negedge clk);
      end_hold = hold_end;
      send_done(victim, 1 - leading);
      send_done(follower, 1 - leading);
      repeat (delay) @(negedge clk);
      send_clusters(claimer, 1 - leading, 1);
      repeat (ReleaseCycles) @(negedge clk);
      end_hold = 1'b0;
      send_clusters(claimer, 1 - leading);
      send_done(claimer, 1 - leading);
    end
  join
  wait_ended(claimer);
endtask

// The claim comes a given number of cycles after the victim's last done, with an empty
// crossing between them, so it sweeps the start of the victim's correlation
task automatic abort_near_start(string name, int counts[NumRegions], int delay, int first_layer);
  int no_clusters[NumRegions] = '{default: 0};
  crossing_c victim = make_crossing(name, counts, OutcomeAbortAny);
  crossing_c follower = make_crossing({name, "_empty"}, no_clusters, OutcomeNormal);
  crossing_c claimer = normal_crossing({name, "_claimer"}, 6);
  hold = '0;
  ready_percent = 100;
  in_flight.push_back(victim);
  in_flight.push_back(follower);
  in_flight.push_back(claimer);
  send_crossing(victim);
  send_crossing(follower);
  repeat (delay) @(negedge clk);
  claim(claimer, first_layer, 1);
  send_crossing(claimer);
  wait_ended(claimer);
endtask

// The claim comes after every bottom was compared: while the end record settles, or while it
// waits for end_ready. Nothing is unprocessed then.
task automatic abort_after_lanes(string name, int counts[NumRegions], int delay, bit hold_end,
                                 int first_layer);
  crossing_c victim = make_crossing(name, counts, OutcomeAbortFinished);
  crossing_c follower = normal_crossing({name, "_follower"}, 6);
  crossing_c claimer = normal_crossing({name, "_claimer"}, 6);
  int waited = 0;
  hold = '0;
  ready_percent = 100;
  end_hold = hold_end;
  in_flight.push_back(victim);
  in_flight.push_back(follower);
  in_flight.push_back(claimer);
  send_crossing(victim);
  send_crossing(follower);
  wait_delivered(victim, sum_lanes(victim.stored_bottoms, 0, NumRegions - 1));
  if (hold_end) begin
    while (!end_valid && waited < WaitLimit) begin
      @(posedge clk);
      waited++;
    end
  end
  repeat (delay) @(posedge clk);
  $display("tb: case %s: claim %0d cycles after the %s%s", victim.name, delay,
           hold_end ? "end record was offered" : "last candidate",
           victim.ended ? ", after its end record" : "");
  claim(claimer, first_layer, 2);
  repeat (ReleaseCycles) @(posedge clk);
  end_hold = 1'b0;
  send_crossing(claimer);
  wait_ended(claimer);
endtask

task automatic run_normal(string name, int most);
  crossing_c entry = normal_crossing(name, most);
  $display("tb: case %s at cycle %0d", entry.name, cycle);
  in_flight.push_back(entry);
  send_crossing(entry);
  wait_ended(entry);
endtask

// Reset with a falling edge so that every flop leaves its start state
task automatic bench_start(string title);
  $display("tb: %s", title);
  rst_tmr_n = '1;
  rst_n = 1'b1;
  cluster_valid = '0;
  cluster = '0;
  cluster_edge = '0;
  cluster_done = '0;
  cluster_done_slot = '0;
  cand_ready = '0;
  end_ready = 1'b0;
  for (int slot = 0; slot < NumSlots; slot++) cfg_back[slot] = make_cfg();
  #1;
  rst_tmr_n = '0;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_tmr_n = '1;
  rst_n = 1'b1;
  repeat (2) @(posedge clk);
endtask

task automatic bench_finish();
  repeat (50) @(posedge clk);
  if (in_flight.size() != 0) fail($sformatf("%0d crossings still in flight", in_flight.size()));
  for (int layer = 0; layer < NumLayers; layer++) begin
    if (store_seen[layer] != crossings.size()) begin
      fail($sformatf(
           "layer %0d: %0d store stats records for %0d crossings",
           layer,
           store_seen[layer],
           crossings.size()
           ));
    end
  end
  $display("tb: %0d crossings sent, %0d ended", crossings.size(), ended);
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
    $error("tb: %0d errors", errors);
  end
  $finish;
endtask
