// Acceptance table

module hsl_table
  import hsl_pkg::*;
(
    input  logic                                clk_i,
    input  logic          [           2:0]      rst_tmr_ni,
    input  logic                                rst_ni,
    input  logic                                run_i,
    input  logic          [NumRegions-1:0][1:0] cand_valid_i,
    input  candidate_t    [NumRegions-1:0][1:0] cand_i,
    output logic          [NumRegions-1:0]      cand_ready_o,
    input  logic          [ SlotWidth-1:0]      cand_slot_i,
    input  logic                                end_valid_i,
    input  back_stats_t                         end_i,
    output logic                                end_ready_o,
    input  crossing_tag_t [  NumSlots-1:0]      tags_i,
    input  logic                                bank_select_i,
    input  logic                                swap_pending_i,
    input  cfg_back_t     [  NumSlots-1:0]      cfg_back_i,
    input  table_access_t                       table_access_i,
    output table_status_t                       table_status_o,
    output logic          [NumRegions-1:0][1:0] stub_valid_o,
    output stub_t         [NumRegions-1:0][1:0] stub_o,
    input  logic          [NumRegions-1:0]      stub_ready_i,
    output logic                                end_valid_o,
    output back_stats_t                         end_o,
    input  logic                                end_ready_i,
    output logic          [           4:0]      table_single_o,
    output logic          [           4:0]      table_double_o,
    output logic          [           4:0]      scrub_single_o,
    output logic          [           4:0]      scrub_double_o,
    output logic                                shadow_write_refused_o,
    output logic                                seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumCopies = NumTableCopies;

  // Lanes
  logic [NumRegions-1:0] lane_enable;
  logic [NumRegions-1:0] lane_room;
  logic end_open;
  logic ctrl_seu;
  logic [NumRegions-1:0] lane_busy;
  logic [NumRegions-1:0] lane_seu;
  logic [NumRegions-1:0][1:0] lane_single;
  logic [NumRegions-1:0][1:0] lane_double;
  logic [NumSlots-1:0] slot_bank;
  logic [NumSlots-1:0][3:0] default_decision;

  // Maintenance ports
  logic [NumRegions-1:0][NumCopies-1:0][NumBanks-1:0] maint_req;
  logic [NumRegions-1:0][NumCopies-1:0][NumBanks-1:0] maint_we;
  logic [NumRegions-1:0][NumCopies-1:0][NumBanks-1:0] maint_repair;
  logic [NumRegions-1:0][NumBanks-1:0][TableMacroAddrWidth-1:0] maint_addr;
  logic [TableRamWidth-1:0] maint_wdata;

  // Scrub and readback words
  logic [NumRegions-1:0] scrub_capture;
  logic scrub_bank;
  logic [NumRegions-1:0] scrub_keep;
  logic [NumRegions-1:0][1:0] scrub_word_single;
  logic [NumRegions-1:0][1:0] scrub_word_double;
  logic [NumRegions-1:0] readback_capture;
  logic readback_bank;
  logic [NumRegions-1:0][NumCopies-1:0][15:0] readback_crc;
  logic [NumRegions-1:0][NumCopies-1:0] readback_single;
  logic [NumRegions-1:0][NumCopies-1:0] readback_double;

  // Form the handshakes and the upset flag where the units meet. The control unit and the lanes
  // each drive their part from registers, so neither has a path from an input to an output.
  for (genvar region = 0; region < NumRegions; region++) begin : g_ready
    assign cand_ready_o[region] = lane_enable[region] && lane_room[region] && !end_valid_i;
  end

  assign end_ready_o = end_open && !(|lane_busy);
  assign seu_o = ctrl_seu || (|lane_seu);

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign slot_bank[slot] = tags_i[slot].bank_select;
    assign default_decision[slot] = cfg_back_i[slot].default_decision;
  end

  hsl_table_ctrl u_ctrl (
      .clk_i                 (clk_i),
      .rst_tmr_ni            (rst_tmr_ni),
      .rst_ni                (rst_ni),
      .run_i                 (run_i),
      .cand_valid_i          (cand_valid_i),
      .cand_ready_i          (cand_ready_o),
      .cand_slot_i           (cand_slot_i),
      .end_valid_i           (end_valid_i),
      .end_i                 (end_i),
      .end_open_o            (end_open),
      .tags_i                (tags_i),
      .bank_select_i         (bank_select_i),
      .swap_pending_i        (swap_pending_i),
      .table_access_i        (table_access_i),
      .table_status_o        (table_status_o),
      .end_valid_o           (end_valid_o),
      .end_o                 (end_o),
      .end_ready_i           (end_ready_i),
      .lane_enable_o         (lane_enable),
      .maint_req_o           (maint_req),
      .maint_we_o            (maint_we),
      .maint_repair_o        (maint_repair),
      .maint_addr_o          (maint_addr),
      .maint_wdata_o         (maint_wdata),
      .scrub_capture_o       (scrub_capture),
      .scrub_bank_o          (scrub_bank),
      .scrub_keep_o          (scrub_keep),
      .scrub_single_i        (scrub_word_single),
      .scrub_double_i        (scrub_word_double),
      .readback_capture_o    (readback_capture),
      .readback_bank_o       (readback_bank),
      .readback_crc_i        (readback_crc),
      .readback_single_i     (readback_single),
      .readback_double_i     (readback_double),
      .lane_busy_i           (lane_busy),
      .lane_single_i         (lane_single),
      .lane_double_i         (lane_double),
      .table_single_o        (table_single_o),
      .table_double_o        (table_double_o),
      .scrub_single_o        (scrub_single_o),
      .scrub_double_o        (scrub_double_o),
      .shadow_write_refused_o(shadow_write_refused_o),
      .seu_o                 (ctrl_seu)
  );

  // Regions of the upper half look up candidate 0 in copy 1
  for (genvar region = 0; region < NumRegions; region++) begin : g_lane
    hsl_table_lane u_lane (
        .clk_i             (clk_i),
        .rst_tmr_ni        (rst_tmr_ni),
        .rst_ni            (rst_ni),
        .first_copy_i      (region >= NumRegions / 2),
        .lookup_enable_i   (lane_enable[region]),
        .end_valid_i       (end_valid_i),
        .cand_valid_i      (cand_valid_i[region]),
        .cand_i            (cand_i[region]),
        .room_o            (lane_room[region]),
        .cand_slot_i       (cand_slot_i),
        .slot_bank_i       (slot_bank),
        .default_decision_i(default_decision),
        .maint_req_i       (maint_req[region]),
        .maint_we_i        (maint_we[region]),
        .maint_repair_i    (maint_repair[region]),
        .maint_addr_i      (maint_addr[region]),
        .maint_wdata_i     (maint_wdata),
        .scrub_capture_i   (scrub_capture[region]),
        .scrub_bank_i      (scrub_bank),
        .scrub_keep_i      (scrub_keep[region]),
        .scrub_single_o    (scrub_word_single[region]),
        .scrub_double_o    (scrub_word_double[region]),
        .readback_capture_i(readback_capture[region]),
        .readback_bank_i   (readback_bank),
        .readback_crc_o    (readback_crc[region]),
        .readback_single_o (readback_single[region]),
        .readback_double_o (readback_double[region]),
        .stub_valid_o      (stub_valid_o[region]),
        .stub_o            (stub_o[region]),
        .stub_ready_i      (stub_ready_i[region]),
        .busy_o            (lane_busy[region]),
        .single_o          (lane_single[region]),
        .double_o          (lane_double[region]),
        .seu_o             (lane_seu[region])
    );

    `HSL_ASSERT(CandRegion,
                (|cand_valid_i[region]) && cand_ready_o[region] |->
                    (cand_i[region][0].addr.region == RegionWidth'(region) || !cand_valid_i[region][0])
                    && (cand_i[region][1].addr.region == RegionWidth'(region) || !cand_valid_i[region][1]),
                clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  logic any_lookup_shadow;

  // A lookup never reaches the bank that maintenance writes
  always_comb begin
    any_lookup_shadow = 1'b0;
    for (int region = 0; region < NumRegions; region++) begin
      if (cand_ready_o[region] && (|cand_valid_i[region])
          && (maint_req[region][0][slot_bank[cand_slot_i]] || maint_req[region][1][slot_bank[cand_slot_i]])) begin
        any_lookup_shadow = 1'b1;
      end
    end
  end
`endif

  `HSL_ASSERT_NEVER(LookupMeetsMaintenance, any_lookup_shadow, clk_i, rst_ni)

endmodule
