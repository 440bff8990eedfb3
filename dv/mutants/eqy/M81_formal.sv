// Crossing end record of the sequencer against its M81 mutant

module m81_formal
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input logic                                                                 clk,
    input cfg_back_t    [  NumSlots-1:0]                                        cfg_back,
    input store_marks_t [ NumLayers-1:0][        NumRegions-1:0][          1:0] marks,
    input logic         [ NumLayers-1:0][CrossingCountWidth-1:0]                done_count,
    input logic         [ NumLayers-1:0]                                        claim,
    input logic         [ NumLayers-1:0][          NumSlots-1:0][SlotWidth-1:0] done_slot,
    input logic         [           1:0][   StoreTotalWidth-1:0]                bottom_total,
    input logic         [ NumLayers-1:0]                                        store_mismatch,
    input logic         [NumRegions-1:0]                                        top_read_valid,
    input store_data_t  [NumRegions-1:0]                                        top_read_data,
    input logic         [ NumLayers-1:0][        NumRegions-1:0]                read_single,
    input logic         [ NumLayers-1:0][        NumRegions-1:0]                read_double,
    input logic         [NumRegions-1:0]                                        top_req,
    input top_source_e  [NumRegions-1:0]                                        top_source,
    input logic         [NumRegions-1:0][    StoreAddrWidth-1:0]                top_addr,
    input logic         [NumRegions-1:0]                                        copy_single,
    input logic         [NumRegions-1:0]                                        copy_double,
    input logic         [NumRegions-1:0][                   1:0]                cand_valid,
    input logic         [NumRegions-1:0]                                        lane_done,
    input logic         [NumRegions-1:0][   StoreCountWidth-1:0]                lane_remaining,
    input logic         [NumRegions-1:0][                   1:0]                lane_drop,
    input logic         [NumRegions-1:0]                                        lane_mismatch,
    input logic                                                                 end_ready
);

  // Reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Original and mutant on the same inputs
  logic        gold_end_valid;
  logic        gate_end_valid;
  back_stats_t gold_end;
  back_stats_t gate_end;

  hsl_correlation_ctrl u_gold (
      .clk_i           (clk),
      .rst_tmr_ni      ({3{rst_n}}),
      .rst_ni          (rst_n),
      .cfg_back_i      (cfg_back),
      .slot_i          ('0),
      .marks_i         (marks),
      .done_count_i    (done_count),
      .claim_i         (claim),
      .done_slot_i     (done_slot),
      .bottom_total_i  (bottom_total),
      .store_mismatch_i(store_mismatch),
      .read_buffer_o   (),
      .top_read_req_o  (),
      .top_read_addr_o (),
      .top_read_valid_i(top_read_valid),
      .top_read_data_i (top_read_data),
      .read_single_i   (read_single),
      .read_double_i   (read_double),
      .lane_cfg_o      (),
      .bottom_marks_o  (),
      .left_marks_o    (),
      .own_marks_o     (),
      .right_marks_o   (),
      .start_o         (),
      .abort_o         (),
      .read_hold_o     (),
      .top_req_i       (top_req),
      .top_source_i    (top_source),
      .top_addr_i      (top_addr),
      .top_valid_o     (),
      .top_empty_o     (),
      .top_data_o      (),
      .copy_single_i   (copy_single),
      .copy_double_i   (copy_double),
      .cand_valid_i    (cand_valid),
      .lane_done_i     (lane_done),
      .lane_remaining_i(lane_remaining),
      .lane_drop_i     (lane_drop),
      .lane_mismatch_i (lane_mismatch),
      .cand_slot_o     (),
      .end_valid_o     (gold_end_valid),
      .end_o           (gold_end),
      .end_ready_i     (end_ready),
      .store_single_o  (),
      .store_double_o  (),
      .seu_o           ()
  );

  hsl_correlation_ctrl_gate u_gate (
      .clk_i           (clk),
      .rst_tmr_ni      ({3{rst_n}}),
      .rst_ni          (rst_n),
      .cfg_back_i      (cfg_back),
      .slot_i          ('0),
      .marks_i         (marks),
      .done_count_i    (done_count),
      .claim_i         (claim),
      .done_slot_i     (done_slot),
      .bottom_total_i  (bottom_total),
      .store_mismatch_i(store_mismatch),
      .read_buffer_o   (),
      .top_read_req_o  (),
      .top_read_addr_o (),
      .top_read_valid_i(top_read_valid),
      .top_read_data_i (top_read_data),
      .read_single_i   (read_single),
      .read_double_i   (read_double),
      .lane_cfg_o      (),
      .bottom_marks_o  (),
      .left_marks_o    (),
      .own_marks_o     (),
      .right_marks_o   (),
      .start_o         (),
      .abort_o         (),
      .read_hold_o     (),
      .top_req_i       (top_req),
      .top_source_i    (top_source),
      .top_addr_i      (top_addr),
      .top_valid_o     (),
      .top_empty_o     (),
      .top_data_o      (),
      .copy_single_i   (copy_single),
      .copy_double_i   (copy_double),
      .cand_valid_i    (cand_valid),
      .lane_done_i     (lane_done),
      .lane_remaining_i(lane_remaining),
      .lane_drop_i     (lane_drop),
      .lane_mismatch_i (lane_mismatch),
      .cand_slot_o     (),
      .end_valid_o     (gate_end_valid),
      .end_o           (gate_end),
      .end_ready_i     (end_ready),
      .store_single_o  (),
      .store_double_o  (),
      .seu_o           ()
  );

  // Assume the properties of the checker that the top-level testbench binds to the sequencer, which
  // its assertion macros state in simulation
  always_comb begin
    if (started) begin
      assume (u_gold.u_end_record_check.bottom_in_window);
      assume (u_gold.u_end_record_check.bottom_in_step);
      assume (u_gold.u_end_record_check.lanes_held);
    end
  end

  // Bottom total that the waiting record reads when it follows the lanes
  logic [StoreTotalWidth-1:0] held_total;

  always_comb begin
    held_total = '0;
    for (int region = 0; region < NumRegions; region++) begin
      held_total += StoreTotalWidth'(u_gold.u_end_record_check.remaining_q[4][region]);
    end
  end

  // Record without the unprocessed count
  back_stats_t gold_rest;
  back_stats_t gate_rest;
  seq_ctrl_t   seq;

  assign seq = u_gold.seq_q;

  always_comb begin
    gold_rest = u_gold.end_q;
    gate_rest = u_gate.end_q;
    gold_rest.bottoms_unprocessed = '0;
    gate_rest.bottoms_unprocessed = '0;
  end

  // Compare the record whenever it is offered. The fault guards one write of the record register,
  // which reaches no output but end_o, and the table reads end_o only while end_valid_o is high.
  // The mutant does show its count at end_o in the drain cycles, so end_o is not compared there.
  always_comb begin
    if (started) begin
      EndValidSame : assert (gold_end_valid == gate_end_valid);
      EndSame : assert (!gold_end_valid || (gold_end == gate_end));

      // Hold the sequencer, the kept totals and the rest of the record equal in both
      SequencerSame : assert (u_gold.seq_q == u_gate.seq_q);
      TotalsSame : assert (u_gold.final_total_q == u_gate.final_total_q);
      RestSame : assert (gold_rest == gate_rest);
      CountSameOutsideDrain :
      assert ((seq.state == SeqDrain) ||
              (u_gold.end_q.bottoms_unprocessed == u_gate.end_q.bottoms_unprocessed));

      // The checker counts the crossing of the sequencer, and the bottom layer has finished it
      // from the launch until the record is taken
      CheckerInStep : assert (u_gold.u_end_record_check.crossing_q == seq.crossing);
      BottomPast :
      assert (((seq.state != SeqLaunch) && (seq.state != SeqRun) &&
               (seq.state != SeqDrain) && (seq.state != SeqEnd)) ||
              (done_count[LayerBottom] != seq.crossing));

      // The offered record holds the total that its source keeps while it waits
      HeldFromLanes :
      assert ((seq.state != SeqEnd) || seq.skipped ||
              (u_gold.end_q.bottoms_unprocessed == CountWidth'(held_total)));
      HeldFromStore :
      assert ((seq.state != SeqEnd) || !seq.skipped ||
              (u_gold.end_q.bottoms_unprocessed ==
               CountWidth'(u_gold.final_total_q[seq.crossing[1:0]])));
    end
  end

endmodule
