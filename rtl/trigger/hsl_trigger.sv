// Triggered readout buffer

module hsl_trigger
  import hsl_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic            [             2:0]                        rst_tmr_ni,
    input  front_slot_t                                               slot_i,
    input  crossing_tag_t   [    NumSlots-1:0]                        tags_i,
    input  logic            [   NumLayers-1:0][    BusesPerLayer-1:0] received_i,
    input  hit_word_t       [   NumLayers-1:0][    BusesPerLayer-1:0] raw_i,
    // Trigger and resync arrive two cycles after their decode, in the cycle in which a
    // start decoded in the same cycle shows as slot_i.first
    input  logic                                                      trigger_i,
    input  logic                                                      resync_i,
    input  trigger_cfg_t                                              cfg_i,
    output logic                                                      ready_o,
    output raw_segment_t                                              segment_o,
    output logic            [TriggerLanes-1:0][TriggerCountWidth-1:0] counts_o,
    input  logic                                                      start_i,
    input  logic                                                      read_i,
    output raw_word_t                                                 word_o,
    input  logic                                                      sent_i,
    output trigger_status_t                                           status_o,
    output trigger_events_t                                           events_o,
    output logic                                                      seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned LaneIndexWidth = $clog2(TriggerLanes);

  // Release the unit's resets one edge late from flops of its own. The reset ports arrive late in
  // the cycle and cannot reach every flop of this large die before the next edge.
  logic [2:0] rst_tmr_n;
  logic       rst_n;

  hsl_reset_stage u_reset_stage (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .rst_tmr_no(rst_tmr_n),
      .rst_no    (rst_n)
  );

  logic                                                          first;
  logic            [TriggerSlotWidth-1:0]                        write_slot;
  logic                                                          load;
  logic                                                          active;
  logic            [TriggerSlotWidth-1:0]                        send_slot;
  logic            [    TriggerLanes-1:0][TriggerCountWidth-1:0] kept;
  logic            [    TriggerLanes-1:0][TriggerCountWidth-1:0] lane_count;
  logic            [    TriggerLanes-1:0]                        lane_truncated;
  logic            [    TriggerLanes-1:0]                        lane_ready;
  logic            [    TriggerLanes-1:0]                        lane_pop;
  logic            [    TriggerLanes-1:0][  TriggerRamWidth-1:0] lane_head;
  logic            [    TriggerLanes-1:0]                        lane_seu;
  logic            [  LaneIndexWidth-1:0]                        lane;
  logic                                                          taken;
  logic                                                          ctrl_seu;
  trigger_events_t                                               ctrl_events;

  hsl_trigger_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_tmr_ni      (rst_tmr_n),
      .rst_ni          (rst_n),
      .slot_i          (slot_i),
      .tags_i          (tags_i),
      .trigger_i       (trigger_i),
      .resync_i        (resync_i),
      .cfg_i           (cfg_i),
      .first_o         (first),
      .write_slot_o    (write_slot),
      .lane_count_i    (lane_count),
      .lane_truncated_i(lane_truncated),
      .load_o          (load),
      .active_o        (active),
      .send_slot_o     (send_slot),
      .kept_o          (kept),
      .lane_ready_i    (lane_ready),
      .lane_o          (lane),
      .taken_o         (taken),
      .ready_o         (ready_o),
      .segment_o       (segment_o),
      .start_i         (start_i),
      .sent_i          (sent_i),
      .status_o        (status_o),
      .events_o        (ctrl_events),
      .seu_o           (ctrl_seu)
  );

  // Build one ring lane per bus, lane 8 * layer + bus
  for (genvar index = 0; index < TriggerLanes; index++) begin : g_lane
    localparam int unsigned Layer = index / BusesPerLayer;
    localparam int unsigned Bus = index % BusesPerLayer;

    assign lane_pop[index] = read_i && (lane == LaneIndexWidth'(index));

    hsl_trigger_lane u_lane (
        .clk_i       (clk_i),
        .rst_tmr_ni  (rst_tmr_n),
        .rst_ni      (rst_n),
        .first_i     (first),
        .write_slot_i(write_slot),
        .received_i  (received_i[Layer][Bus]),
        .raw_i       (raw_i[Layer][Bus]),
        .count_o     (lane_count[index]),
        .truncated_o (lane_truncated[index]),
        .load_i      (load),
        .active_i    (active),
        .send_slot_i (send_slot),
        .kept_i      (kept[index]),
        .ready_o     (lane_ready[index]),
        .pop_i       (lane_pop[index]),
        .head_o      (lane_head[index]),
        .seu_o       (lane_seu[index])
    );
  end

  assign counts_o = kept;

  // Return each read word two cycles later, taking the head and then decoding it
  logic                             read_q;
  logic      [ TriggerRamWidth-1:0] code_q;
  logic      [TriggerDataWidth-1:0] corrected;
  logic                             single;
  logic                             double;
  raw_word_t                        word_q;
  logic                             single_q;
  logic                             double_q;

  hsl_secded_dec #(
      .DataWidth(TriggerDataWidth)
  ) u_decode (
      .data_i  (code_q[TriggerDataWidth-1:0]),
      .check_i (code_q[TriggerRamWidth-1:TriggerDataWidth]),
      .data_o  (corrected),
      .single_o(single),
      .double_o(double)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_q   <= 1'b0;
      code_q   <= '0;
      word_q   <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      read_q <= read_i;
      if (read_i) begin
        code_q <= lane_head[lane];
      end
      if (read_q) begin
        word_q <= '{word: corrected, single_error: single, double_error: double};
      end
      single_q <= read_q && single;
      double_q <= read_q && double;
    end
  end

  assign word_o = word_q;

  always_comb begin
    events_o = ctrl_events;
    events_o.single_error = single_q;
    events_o.double_error = double_q;
  end

  // Register the voter mismatch flag of every triplicated register
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= ctrl_seu || (|lane_seu);
    end
  end

  assign seu_o = seu_q;

`ifndef SYNTHESIS
  // Count the reads left in the taken segment
  logic [RawWordCountWidth-1:0] reads_left_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reads_left_q <= '0;
    end else if (start_i) begin
      reads_left_q <= segment_o.count - RawWordCountWidth'(read_i);
    end else if (read_i) begin
      reads_left_q <= reads_left_q - 1'b1;
    end
  end

  `HSL_ASSERT_NEVER(ReadPastSegment, read_i && !start_i && (reads_left_q == '0), clk_i, rst_n)
  `HSL_ASSERT(SegmentReadInFull, sent_i |-> (reads_left_q == '0), clk_i, rst_n)
`endif

  `HSL_ASSERT(ReadWhileTaken, read_i |-> taken || start_i, clk_i, rst_n)
  `HSL_ASSERT_KNOWN(HandshakeKnown, {start_i, read_i, sent_i, ready_o}, clk_i, rst_n)
  `HSL_ASSERT(WordKnown, read_q |=> !$isunknown(word_o), clk_i, rst_n)
  `HSL_ASSERT_KNOWN(EventsKnown, {events_o, seu_o}, clk_i, rst_n)

endmodule
