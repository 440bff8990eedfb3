// Acceptance table under test and its signals, included in module tb after hsl_pkg is imported

  logic                                rst_n;

  logic          [NumRegions-1:0][1:0] cand_valid;
  candidate_t    [NumRegions-1:0][1:0] cand;
  logic          [NumRegions-1:0]      cand_ready;
  logic          [ SlotWidth-1:0]      cand_slot;
  logic                                end_in_valid;
  back_stats_t                         end_in;
  logic                                end_in_ready;
  logic                                run;
  crossing_tag_t [  NumSlots-1:0]      tags;
  logic                                bank_select;
  logic                                swap_pending;
  cfg_back_t     [  NumSlots-1:0]      cfg_back;
  table_access_t                       access;
  table_status_t                       status;

  logic          [NumRegions-1:0][1:0] stub_valid;
  stub_t         [NumRegions-1:0][1:0] stub;
  logic          [NumRegions-1:0]      stub_ready;
  logic                                end_out_valid;
  back_stats_t                         end_out;
  logic                                end_out_ready;
  logic          [           4:0]      table_single;
  logic          [           4:0]      table_double;
  logic          [           4:0]      scrub_single;
  logic          [           4:0]      scrub_double;
  logic                                refused;
  logic                                seu;

  hsl_table u_dut (
      .clk_i                 (clk),
      .rst_tmr_ni            ({3{rst_n}}),
      .rst_ni                (rst_n),
      .run_i                 (run),
      .cand_valid_i          (cand_valid),
      .cand_i                (cand),
      .cand_ready_o          (cand_ready),
      .cand_slot_i           (cand_slot),
      .end_valid_i           (end_in_valid),
      .end_i                 (end_in),
      .end_ready_o           (end_in_ready),
      .tags_i                (tags),
      .bank_select_i         (bank_select),
      .swap_pending_i        (swap_pending),
      .cfg_back_i            (cfg_back),
      .table_access_i        (access),
      .table_status_o        (status),
      .stub_valid_o          (stub_valid),
      .stub_o                (stub),
      .stub_ready_i          (stub_ready),
      .end_valid_o           (end_out_valid),
      .end_o                 (end_out),
      .end_ready_i           (end_out_ready),
      .table_single_o        (table_single),
      .table_double_o        (table_double),
      .scrub_single_o        (scrub_single),
      .scrub_double_o        (scrub_double),
      .shadow_write_refused_o(refused),
      .seu_o                 (seu)
  );
