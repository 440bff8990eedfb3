// Correlator bottom path

module hsl_correlator_bottom
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    parameter int unsigned QueueDepth = 8
) (
    input  logic                            clk_i,
    input  logic        [              2:0] rst_tmr_ni,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic                            flush_i,
    input  logic                            active_i,
    input  lane_cfg_t                       cfg_i,
    input  logic                            read_i,
    input  logic                            bottom_valid_i,
    input  store_data_t                     bottom_data_i,
    input  logic                            bottom_double_i,
    output logic                            room_o,
    output logic                            bounds_valid_o,
    output logic signed [ColBoundWidth-1:0] reach_high_o,
    input  logic                            pop_i,
    output logic                            empty_o,
    output bottom_t                         head_o,
    output logic                            seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1) + 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // Prepare the bottom bounds
  bottom_t prepare_q;
  bottom_t prepare_d;
  bottom_t bounds_q;
  bottom_t bounds_d;
  logic    prepare_valid_q;
  logic    bounds_valid_q;
  logic    bottom_accept;

  assign bottom_accept = active_i && bottom_valid_i && !bottom_double_i;

  always_comb begin
    prepare_d = '0;
    prepare_d.col_half = bottom_data_i.col_half;
    prepare_d.row_half = bottom_data_i.row_half;
    prepare_d.time_min = bottom_data_i.time_min;
    prepare_d.width_class = bottom_data_i.width_class;
    if (bottom_data_i.time_min >= cfg_i.rt_edge[2]) begin
      prepare_d.rt_bin = 2'd3;
    end else if (bottom_data_i.time_min >= cfg_i.rt_edge[1]) begin
      prepare_d.rt_bin = 2'd2;
    end else if (bottom_data_i.time_min >= cfg_i.rt_edge[0]) begin
      prepare_d.rt_bin = 2'd1;
    end else begin
      prepare_d.rt_bin = 2'd0;
    end
    prepare_d.col_key = $signed({2'b00, bottom_data_i.col_half}) + ColBoundWidth'(cfg_i.offset);
    prepare_d.row_low = $signed({2'b00, bottom_data_i.row_half}) -
        $signed({2'b00, cfg_i.row_tolerance});
    prepare_d.row_high = $signed({2'b00, bottom_data_i.row_half}) +
        $signed({2'b00, cfg_i.row_tolerance});
    prepare_d.time_low = $signed({3'b000, bottom_data_i.time_min}) + TimeBoundWidth'(cfg_i.dt_min);
    prepare_d.time_high = $signed({3'b000, bottom_data_i.time_min}) + TimeBoundWidth'(cfg_i.dt_max);
  end

  // Compare every band from the lowest to the highest row in reach, clipped to the sensor
  always_comb begin
    logic [BandWidth-1:0] low_band;
    logic [BandWidth-1:0] high_band;

    low_band = prepare_q.row_low[RowBoundWidth-1] ? '0 :
                                                    prepare_q.row_low[RowHalfWidth-1-:BandWidth];
    high_band = (prepare_q.row_high[RowBoundWidth-1:RowHalfWidth] != '0) ? '1 :
                                                    prepare_q.row_high[RowHalfWidth-1-:BandWidth];

    bounds_d = prepare_q;
    for (int band = 0; band < NumBands; band++) begin
      bounds_d.bands[band] = (BandWidth'(band) >= low_band) && (BandWidth'(band) <= high_band);
    end
    bounds_d.col_low = prepare_q.col_key - $signed({8'd0, cfg_i.bend_window});
    bounds_d.col_high = prepare_q.col_key + $signed({8'd0, cfg_i.bend_window});
    bounds_d.reach_low = prepare_q.col_key - $signed({7'd0, cfg_i.bend_reach});
    bounds_d.reach_high = prepare_q.col_key + $signed({7'd0, cfg_i.bend_reach});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_valid_q <= 1'b0;
      bounds_valid_q  <= 1'b0;
    end else if (flush_i) begin
      prepare_valid_q <= 1'b0;
      bounds_valid_q  <= 1'b0;
    end else begin
      prepare_valid_q <= bottom_accept;
      bounds_valid_q  <= prepare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prepare_q <= prepare_d;
    bounds_q  <= bounds_d;
  end

  assign bounds_valid_o = bounds_valid_q;
  assign reach_high_o   = bounds_q.reach_high;

  // Bottom queue
  logic                       queue_mismatch;
  logic                       queue_full;
  logic [QueueCountWidth-1:0] queue_count;

  hsl_fifo #(
      .Width($bits(bottom_t)),
      .Depth(QueueDepth)
  ) u_bottom_queue (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .clear_i   (flush_i),
      .push_i    (bounds_valid_q && !flush_i),
      .data_i    (bounds_q),
      .full_o    (queue_full),
      .pop_i     (pop_i),
      .data_o    (head_o),
      .empty_o   (empty_o),
      .count_o   (queue_count),
      .seu_o     (queue_mismatch)
  );

  // Free places for bottom reads: taken by a read, given back when a bottom leaves the queue
  // or its read returns nothing usable
  logic                          bottom_unused;
  logic signed [            2:0] credit_change;
  logic        [CreditWidth-1:0] credit_q;
  logic        [CreditWidth-1:0] credit_d;
  logic                          credit_mismatch;

  assign bottom_unused = bottom_valid_i && bottom_double_i;

  assign credit_change = $signed(3'(pop_i) + 3'(bottom_unused) - 3'(read_i));
  assign credit_d = start_i ? CreditWidth'(QueueDepth) - CreditWidth'(read_i) :
      credit_q + CreditWidth'(credit_change);

  hsl_tmr_reg #(
      .Width(CreditWidth),
      .ResetValue(CreditWidth'(QueueDepth))
  ) u_bottom_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (credit_d),
      .q_o       (credit_q),
      .mismatch_o(credit_mismatch)
  );

  // The credits are full again in the cycle of start_i
  assign room_o = start_i || (credit_q != '0);
  assign seu_o  = queue_mismatch || credit_mismatch;

  // Sink fields that this path does not use
  logic unused_inputs;
  assign unused_inputs = ^{bottom_data_i.tot_sum, bottom_data_i.spare, cfg_i.dt_shift};

  // Assertions
  `HSL_ASSERT_NEVER(BottomQueueOverflow, bounds_valid_q && queue_full && !pop_i, clk_i, rst_ni)
  `HSL_ASSERT(
      BottomCreditBounded,
      (active_i && !start_i) |-> (32'(credit_q) + 32'(queue_count) + 32'(prepare_valid_q) + 32'(bounds_valid_q) <= QueueDepth),
      clk_i, rst_ni)

endmodule
