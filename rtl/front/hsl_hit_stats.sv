// Per-crossing hit accounting

module hsl_hit_stats
  import hsl_pkg::*;
#(
    localparam int unsigned NumRejectCauses = 6,
    localparam int unsigned LaneCountWidth = $clog2(BusesPerLayer + 1),
    localparam int unsigned EventWidth = 3
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic         [  BusesPerLayer-1:0]                      received_i,
    input  logic         [  BusesPerLayer-1:0][NumRejectCauses-1:0] reject_i,
    input  logic                                                    intake_last_i,
    input  logic         [      SlotWidth-1:0]                      intake_slot_i,
    input  logic         [  BusesPerLayer-1:0]                      passed_i,
    input  logic         [  BusesPerLayer-1:0]                      masked_i,
    input  logic         [  BusesPerLayer-1:0]                      lookup_double_i,
    input  logic         [  BusesPerLayer-1:0]                      single_i,
    input  logic         [  BusesPerLayer-1:0]                      double_i,
    input  logic                                                    mask_last_i,
    input  logic         [      SlotWidth-1:0]                      mask_slot_i,
    output front_stats_t                                            stats_o,
    output logic                                                    stats_valid_o,
    output logic         [NumRejectCauses-1:0][ LaneCountWidth-1:0] rejects_o,
    output logic         [     EventWidth-1:0]                      mask_single_o,
    output logic         [     EventWidth-1:0]                      mask_double_o
);

  `include "hsl_assert.svh"

  localparam int unsigned CauseCap = 5;
  localparam int unsigned BacklogWidth = 10;
  localparam logic [EventWidth-1:0] MaxEvents = '1;

  function automatic logic [CountWidth-1:0] add_saturating(input logic [CountWidth-1:0] count,
                                                           input logic [LaneCountWidth-1:0] step);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + (CountWidth + 1)'(step);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Count lanes per cycle
  logic [ LaneCountWidth-1:0]                     received_count_q;
  logic [NumRejectCauses-1:0][LaneCountWidth-1:0] reject_count_q;
  logic [ LaneCountWidth-1:0]                     passed_count_q;
  logic [ LaneCountWidth-1:0]                     masked_count_q;
  logic                                           lookup_double_q;
  logic [ LaneCountWidth-1:0]                     single_count_q;
  logic [ LaneCountWidth-1:0]                     double_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_count_q <= '0;
      reject_count_q   <= '0;
      passed_count_q   <= '0;
      masked_count_q   <= '0;
      lookup_double_q  <= 1'b0;
      single_count_q   <= '0;
      double_count_q   <= '0;
    end else begin
      received_count_q <= LaneCountWidth'(count_ones(OnesInputWidth'(received_i)));
      for (int cause = 0; cause < NumRejectCauses; cause++) begin
        logic [BusesPerLayer-1:0] cause_lanes;
        for (int lane = 0; lane < BusesPerLayer; lane++) begin
          cause_lanes[lane] = reject_i[lane][cause];
        end
        reject_count_q[cause] <= LaneCountWidth'(count_ones(OnesInputWidth'(cause_lanes)));
      end
      passed_count_q  <= LaneCountWidth'(count_ones(OnesInputWidth'(passed_i)));
      masked_count_q  <= LaneCountWidth'(count_ones(OnesInputWidth'(masked_i)));
      lookup_double_q <= |lookup_double_i;
      single_count_q  <= LaneCountWidth'(count_ones(OnesInputWidth'(single_i)));
      double_count_q  <= LaneCountWidth'(count_ones(OnesInputWidth'(double_i)));
    end
  end

  assign rejects_o = reject_count_q;

  typedef struct packed {
    logic [CountWidth-1:0] received;
    logic [CountWidth-1:0] rej_parity;
    logic [CountWidth-1:0] rej_range;
    logic [CountWidth-1:0] rej_duplicate;
    logic [CountWidth-1:0] rej_order;
    logic [CountWidth-1:0] rej_cap;
  } intake_counts_t;

  // Keep intake counts per slot until the mask counts catch up
  intake_counts_t                intake_acc_q;
  intake_counts_t                intake_total;
  intake_counts_t [NumSlots-1:0] intake_done_q;

  always_comb begin
    intake_total.received = add_saturating(intake_acc_q.received, received_count_q);
    intake_total.rej_parity = add_saturating(intake_acc_q.rej_parity, reject_count_q[1]);
    intake_total.rej_range = add_saturating(intake_acc_q.rej_range, reject_count_q[2]);
    intake_total.rej_duplicate = add_saturating(intake_acc_q.rej_duplicate, reject_count_q[3]);
    intake_total.rej_order = add_saturating(intake_acc_q.rej_order, reject_count_q[4]);
    intake_total.rej_cap = add_saturating(intake_acc_q.rej_cap, reject_count_q[CauseCap]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_acc_q  <= '0;
      intake_done_q <= '0;
    end else if (intake_last_i) begin
      intake_acc_q <= '0;
      intake_done_q[intake_slot_i] <= intake_total;
    end else begin
      intake_acc_q <= intake_total;
    end
  end

  // Add mask counts, then send the record
  logic          [CountWidth-1:0] passed_acc_q;
  logic          [CountWidth-1:0] masked_acc_q;
  logic                           double_seen_q;
  logic          [CountWidth-1:0] passed_total;
  logic          [CountWidth-1:0] masked_total;
  logic                           double_seen;
  layer_counts_t                  counts;

  assign passed_total = add_saturating(passed_acc_q, passed_count_q);
  assign masked_total = add_saturating(masked_acc_q, masked_count_q);
  assign double_seen  = double_seen_q || lookup_double_q;

  intake_counts_t intake_counts;

  assign intake_counts = intake_done_q[mask_slot_i];
  assign counts = '{
          received: intake_counts.received,
          clustered: passed_total,
          masked: masked_total,
          rej_parity: intake_counts.rej_parity,
          rej_range: intake_counts.rej_range,
          rej_duplicate: intake_counts.rej_duplicate,
          rej_order: intake_counts.rej_order,
          rej_cap: intake_counts.rej_cap
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_acc_q <= '0;
      masked_acc_q <= '0;
      double_seen_q <= 1'b0;
      stats_valid_o <= 1'b0;
      stats_o <= '0;
    end else begin
      stats_valid_o <= mask_last_i;
      if (mask_last_i) begin
        passed_acc_q <= '0;
        masked_acc_q <= '0;
        double_seen_q <= 1'b0;
        stats_o <= '{
            slot: mask_slot_i,
            counts: counts,
            mask_double: double_seen,
            hit_cap_reached: (counts.rej_cap != '0)
        };
      end else begin
        passed_acc_q  <= passed_total;
        masked_acc_q  <= masked_total;
        double_seen_q <= double_seen;
      end
    end
  end

  // Pass on SRAM error counts at most seven a cycle, keeping the rest
  logic [BacklogWidth-1:0] single_backlog_q;
  logic [BacklogWidth-1:0] double_backlog_q;
  logic [  EventWidth-1:0] single_emit;
  logic [  EventWidth-1:0] double_emit;

  assign single_emit = (single_backlog_q > BacklogWidth'(MaxEvents)) ? MaxEvents
                                                                    : single_backlog_q[EventWidth-1:0];
  assign double_emit = (double_backlog_q > BacklogWidth'(MaxEvents)) ? MaxEvents
                                                                    : double_backlog_q[EventWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_backlog_q <= '0;
      double_backlog_q <= '0;
    end else begin
      single_backlog_q <= single_backlog_q - BacklogWidth'(single_emit) + BacklogWidth'(single_count_q);
      double_backlog_q <= double_backlog_q - BacklogWidth'(double_emit) + BacklogWidth'(double_count_q);
    end
  end

  assign mask_single_o = single_emit;
  assign mask_double_o = double_emit;

  // Check that every received word is clustered, masked or rejected
  logic [CountWidth+2:0] outcome_sum;

  assign outcome_sum = (CountWidth + 3)'(stats_o.counts.clustered) + (CountWidth + 3)'(stats_o.counts.masked) +
                       (CountWidth + 3)'(stats_o.counts.rej_parity) + (CountWidth + 3)'(stats_o.counts.rej_range) +
                       (CountWidth + 3)'(stats_o.counts.rej_duplicate) +
                       (CountWidth + 3)'(stats_o.counts.rej_order) + (CountWidth + 3)'(stats_o.counts.rej_cap);

  `HSL_ASSERT(
      Conservation,
      stats_valid_o && (stats_o.counts.received != '1) |-> outcome_sum == (CountWidth + 3)'(stats_o.counts.received),
      clk_i, rst_ni)
  `HSL_ASSERT(BacklogBounded,
              single_backlog_q < BacklogWidth'(1000) && double_backlog_q < BacklogWidth'(1000),
              clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StatsKnown, {stats_valid_o, rejects_o, mask_single_o, mask_double_o}, clk_i,
                    rst_ni)

endmodule
