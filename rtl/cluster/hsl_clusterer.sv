// Column-streaming clusterer

module hsl_clusterer
  import hsl_pkg::*;
#(
    parameter int unsigned Bus = 0,
    parameter int unsigned NumBanks = NumSlots,
    localparam int unsigned RawWidth = $bits(cluster_raw_t),
    localparam int unsigned RunWidth = $bits(cluster_run_t)
) (
    input  logic                       clk_i,
    input  logic       [          2:0] rst_tmr_ni,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  timed_hit_t                 hit_i,
    input  logic                       last_i,
    input  logic       [TimeWidth-1:0] toa_window_i,
    input  logic                       emit_ready_i,
    output logic                       emit_valid_o,
    output logic       [ RawWidth-1:0] emit_o,
    output logic                       emit_wide_o,
    output logic       [SlotWidth-1:0] emit_tag_o,
    output logic       [ RowWidth-1:0] emit_frag_o,
    output logic       [ RowWidth-1:0] emit_last_frag_o,
    output logic                       done_o,
    output logic       [SlotWidth-1:0] done_tag_o,
    output logic                       overflow_o,
    output logic       [SlotWidth-1:0] overflow_tag_o,
    output logic                       run_valid_o,
    output logic       [ RunWidth-1:0] run_o,
    output logic       [SlotWidth-1:0] run_tag_o,
    input  logic                       run_ready_i,
    output logic                       last_run_valid_o,
    output logic       [ RunWidth-1:0] last_run_o,
    output logic       [SlotWidth-1:0] last_run_tag_o,
    input  logic                       last_run_ready_i,
    output logic       [          1:0] edge_single_o,
    output logic       [          1:0] edge_double_o,
    output logic       [          1:0][SlotWidth-1:0] edge_double_tag_o,
    output logic                       seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumEntries = OpenClusterEntries + 2;
  localparam int unsigned LabelWidth = $clog2(NumEntries);
  localparam int unsigned LastLocalCol = ColsPerBus - 1;
  localparam int unsigned KeyWidth = ClusterKeyWidth;
  localparam int unsigned NumNeighbours = 4;
  localparam int unsigned FragWidth = RowWidth;
  localparam bit HasFirst = (Bus != 0);
  localparam int unsigned GroupWidth = $clog2(NumEntries) + 1;
  localparam int unsigned DoneStages = 4;

  typedef logic [LabelWidth-1:0] label_t;
  typedef logic [KeyWidth-1:0] key_t;

  // Control state, triplicated
  typedef struct packed {
    logic [SlotWidth-1:0]                 in_tag;
    logic [SlotWidth-1:0]                 record_tag;
    logic [SlotWidth-1:0]                 emit_tag;
    logic [NumSlots-1:0]                  ended;
    logic [NumSlots-1:0]                  column_done;
    logic                                 column_passed;
    logic [GroupWidth-1:0]                issue_group;
    logic [GroupWidth-1:0]                emit_group;
    logic [DoneStages-1:0]                done_stage;
    logic [DoneStages-1:0][SlotWidth-1:0] done_stage_tag;
    logic                                 read_started;
    logic [LocalColWidth-1:0]             read_col;
    logic                                 written_started;
    logic [LocalColWidth-1:0]             written_col;
  } ctrl_t;

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  logic  ctrl_seu;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_seu)
  );

  // Input stage, window bounds and position keys
  cluster_window_t p1_q;

  hsl_cluster_window u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .hit_i      (hit_i),
      .last_i     (last_i),
      .window_i   (toa_window_i),
      .window_o   (p1_q)
  );

  // Record-update stage registers, also the forwarding source for the next hit
  typedef struct packed {
    logic                                     valid;
    logic                                     last;
    logic                                     overflow;
    label_t                                   label;
    logic [NumNeighbours-1:0]                 absorbed;
    logic [NumNeighbours-1:0][LabelWidth-1:0] labels;
    logic [NumNeighbours-1:0]                 member;
    logic [LocalColWidth-1:0]                 x;
    logic [RowWidth-1:0]                      y;
    logic [TimeWidth-1:0]                     time_rel;
    logic [TotWidth-1:0]                      tot;
    key_t                                     close_key;
  } p3_t;

  p3_t p3_q;
  p3_t p3_d;

  // Neighbour read
  typedef struct packed {
    logic                                     valid;
    logic                                     last;
    logic [LocalColWidth-1:0]                 x;
    logic [RowWidth-1:0]                      y;
    logic [TimeWidth-1:0]                     time_rel;
    logic [TotWidth-1:0]                      tot;
    key_t                                     close_key;
    logic                                     same_column;
    logic                                     next_column;
    logic [NumNeighbours-1:0]                 neighbour_valid;
    logic [NumNeighbours-1:0]                 neighbour_forward;
    logic [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label;
  } p2_t;

  // Row read stage
  typedef struct packed {
    logic                                     valid;
    logic                                     last;
    logic [LocalColWidth-1:0]                 x;
    logic [RowWidth-1:0]                      y;
    logic [TimeWidth-1:0]                     time_rel;
    logic [TotWidth-1:0]                      tot;
    key_t                                     pos_key;
    key_t                                     close_key;
    logic                                     same_column;
    logic                                     next_column;
    logic [NumNeighbours-1:0]                 stored_valid;
    logic [NumNeighbours-1:0][LabelWidth-1:0] stored_label;
    logic [NumNeighbours-1:0]                 ahead;
    logic [NumNeighbours-1:0]                 written;
  } read_t;

  p2_t                                        p2_q;
  p2_t                                        p2_d;
  logic   [   NumEntries-1:0]                 key_written;
  logic   [   NumEntries-1:0]                 key_passed_q;

  logic   [NumNeighbours-1:0]                 inset;
  logic   [NumNeighbours-1:0]                 absorbed;
  logic                                       hit;
  logic                                       overflow;
  label_t                                     new_label;
  read_t                                      read_q;
  read_t                                      read_d;
  logic                                       any_neighbour;
  logic   [NumNeighbours-1:0]                 stored_valid;
  logic   [NumNeighbours-1:0][LabelWidth-1:0] stored_label;
  logic   [NumNeighbours-1:0]                 read_ahead;
  logic   [NumNeighbours-1:0]                 read_written;
  logic   [NumNeighbours-1:0][LabelWidth-1:0] root_label;

  hsl_cluster_line_buffer #(
      .LabelWidth   (LabelWidth),
      .NumNeighbours(NumNeighbours)
  ) u_line_buffer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .x_i                 (p1_q.x),
      .x_minus_i           (p1_q.x_minus),
      .y_i                 (p1_q.y),
      .y_minus_i           (p1_q.y_minus),
      .y_plus_i            (p1_q.y_plus),
      .has_minus_i         (p1_q.has_minus),
      .has_plus_i          (p1_q.has_plus),
      .low_i               (p1_q.low),
      .high_i              (p1_q.high),
      .written_started_i   (ctrl_q.written_started),
      .written_col_i       (ctrl_q.written_col),
      .ahead_valid_i       (read_q.valid),
      .ahead_last_i        (read_q.last),
      .ahead_x_i           (read_q.x),
      .ahead_y_i           (read_q.y),
      .ahead_time_i        (read_q.time_rel),
      .write_valid_i       (hit),
      .write_last_i        (p2_q.last),
      .write_same_column_i (p2_q.same_column),
      .write_next_column_i (p2_q.next_column),
      .write_x_i           (p2_q.x),
      .write_y_i           (p2_q.y),
      .write_time_i        (p2_q.time_rel),
      .write_overflow_i    (overflow),
      .write_label_i       (new_label),
      .stored_valid_o      (stored_valid),
      .stored_label_o      (stored_label),
      .ahead_o             (read_ahead),
      .written_o           (read_written)
  );

  // Row read stage
  always_comb begin
    read_d.valid = p1_q.valid;
    read_d.last = p1_q.last;
    read_d.x = p1_q.x;
    read_d.y = p1_q.y;
    read_d.time_rel = p1_q.time_rel;
    read_d.tot = p1_q.tot;
    read_d.pos_key = p1_q.pos_key;
    read_d.close_key = p1_q.close_key;
    read_d.same_column = ctrl_q.read_started && p1_q.x == ctrl_q.read_col;
    read_d.next_column = ctrl_q.read_started && p1_q.x != '0 && p1_q.x_minus == ctrl_q.read_col;
    read_d.stored_valid = stored_valid;
    read_d.stored_label = stored_label;
    read_d.ahead = read_ahead;
    read_d.written = read_written;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= read_d;
    end
  end

  // Translate stage. A slot written by the hit two ahead takes that hit's label from the record
  // stage, since its row was not yet written when this hit read the rows.
  hsl_cluster_roots #(
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_roots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stored_label_i(read_q.stored_label),
      .root_label_o  (root_label),
      .hit_i         (hit && !overflow),
      .open_i        (!any_neighbour),
      .label_i       (new_label),
      .absorbed_i    (absorbed),
      .inset_i       (inset),
      .raw_labels_i  (p2_q.neighbour_label),
      .previous_i    (p3_q.label)
  );

  always_comb begin
    p2_d.valid = read_q.valid;
    p2_d.last = read_q.last;
    p2_d.x = read_q.x;
    p2_d.y = read_q.y;
    p2_d.time_rel = read_q.time_rel;
    p2_d.tot = read_q.tot;
    p2_d.close_key = read_q.close_key;
    p2_d.same_column = read_q.same_column;
    p2_d.next_column = read_q.next_column;
    for (int k = 0; k < NumNeighbours; k++) begin
      p2_d.neighbour_valid[k] = read_q.ahead[k] || read_q.stored_valid[k] ||
                                (read_q.written[k] && !p3_q.overflow);
      p2_d.neighbour_forward[k] = read_q.ahead[k];
      if (read_q.ahead[k]) begin
        p2_d.neighbour_label[k] = '0;
      end else if (read_q.written[k]) begin
        p2_d.neighbour_label[k] = p3_q.label;
      end else begin
        p2_d.neighbour_label[k] = root_label[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
    end else begin
      p2_q <= p2_d;
    end
  end

  // Labelling
  logic   [NumNeighbours-1:0]                 neighbour_valid;
  logic   [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label;
  label_t                                     survivor;
  logic   [NumNeighbours-1:0]                 member;
  logic   [   NumEntries-1:0]                 close_vec;
  logic                                       at_last_col;

  assign hit = p2_q.valid;
  assign at_last_col = (p2_q.x == LocalColWidth'(LastLocalCol));

  hsl_cluster_labeller #(
      .LabelWidth   (LabelWidth),
      .NumNeighbours(NumNeighbours)
  ) u_labeller (
      .hit_i               (hit),
      .neighbour_valid_i   (p2_q.neighbour_valid),
      .neighbour_forward_i (p2_q.neighbour_forward),
      .neighbour_label_i   (p2_q.neighbour_label),
      .previous_valid_i    (p3_q.valid),
      .previous_overflow_i (p3_q.overflow),
      .previous_label_i    (p3_q.label),
      .previous_absorbed_i (p3_q.absorbed),
      .previous_labels_i   (p3_q.labels),
      .inset_o             (inset),
      .neighbour_valid_o   (neighbour_valid),
      .neighbour_label_o   (neighbour_label),
      .any_neighbour_o     (any_neighbour),
      .survivor_o          (survivor),
      .absorbed_o          (absorbed),
      .member_o            (member)
  );

  // Open table, free entries and emission select
  logic [NumEntries-1:0] taken;
  logic                  select;
  label_t                select_label;
  logic                  tag_waiting;
  logic                  tag_last;
  logic [GroupWidth-1:0] issue_group;
  logic [GroupWidth-1:0] emit_group;

  hsl_cluster_table #(
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hit_i            (hit),
      .last_i           (p2_q.last),
      .same_column_i    (p2_q.same_column),
      .next_column_i    (p2_q.next_column),
      .any_neighbour_i  (any_neighbour),
      .survivor_i       (survivor),
      .absorbed_i       (absorbed),
      .neighbour_label_i(neighbour_label),
      .key_passed_i     (key_passed_q),
      .in_tag_i         (ctrl_q.in_tag),
      .emit_tag_i       (ctrl_q.emit_tag),
      .issue_group_i    (ctrl_q.issue_group),
      .emit_group_i     (ctrl_q.emit_group),
      .emit_ready_i     (emit_ready_i),
      .overflow_o       (overflow),
      .new_label_o      (new_label),
      .key_written_o    (key_written),
      .close_o          (close_vec),
      .taken_o          (taken),
      .select_o         (select),
      .select_label_o   (select_label),
      .tag_waiting_o    (tag_waiting),
      .tag_last_o       (tag_last),
      .issue_group_o    (issue_group),
      .emit_group_o     (emit_group)
  );


  always_comb begin
    p3_d = '0;
    p3_d.valid = hit;
    p3_d.last = p2_q.last;
    p3_d.overflow = overflow;
    p3_d.label = new_label;
    p3_d.absorbed = absorbed;
    p3_d.labels = neighbour_label;
    p3_d.member = member;
    p3_d.x = p2_q.x;
    p3_d.y = p2_q.y;
    p3_d.time_rel = p2_q.time_rel;
    p3_d.tot = p2_q.tot;
    p3_d.close_key = p2_q.close_key;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_q <= '0;
    end else begin
      p3_q <= p3_d;
    end
  end

  // Close keys
  hsl_cluster_close_keys #(
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_close_keys (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pos_key_i         (read_q.pos_key),
      .label_key_i       (p2_q.close_key),
      .label_last_col_i  (at_last_col),
      .label_neighbour_valid_i  (neighbour_valid),
      .label_inset_i     (inset),
      .label_raw_labels_i(p2_q.neighbour_label),
      .key_written_i     (key_written),
      .record_valid_i    (p3_q.valid),
      .record_overflow_i (p3_q.overflow),
      .record_label_i    (p3_q.label),
      .record_x_i        (p3_q.x),
      .record_member_i   (p3_q.member),
      .record_labels_i   (p3_q.labels),
      .record_key_i      (p3_q.close_key),
      .key_passed_o      (key_passed_q)
  );

  // Records
  logic   [RawWidth-1:0] e1_record;
  label_t                e1_label;

  hsl_cluster_records #(
      .Bus          (Bus),
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_records (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .record_valid_i   (p3_q.valid),
      .record_overflow_i(p3_q.overflow),
      .record_label_i   (p3_q.label),
      .record_x_i       (p3_q.x),
      .record_y_i       (p3_q.y),
      .record_time_i    (p3_q.time_rel),
      .record_tot_i     (p3_q.tot),
      .record_member_i  (p3_q.member),
      .record_labels_i  (p3_q.labels),
      .read_label_i     (e1_label),
      .read_record_o    (e1_record)
  );

  // Fragment numbers
  logic                                           number_seu;
  logic                                           first_write;
  logic [FirstFragWidth-1:0]                      first_number;
  logic [ NumNeighbours-1:0]                      first_link;
  logic [ NumNeighbours-1:0][FirstFragWidth-1:0]  first_link_from;
  logic                                           last_write;
  logic [ LastFragWidth-1:0]                      last_number;
  logic [ NumNeighbours-1:0]                      last_link;
  logic [ NumNeighbours-1:0][ LastFragWidth-1:0]  last_link_from;
  logic                                           e1_first_valid;
  logic [FirstFragWidth-1:0]                      e1_first;
  logic                                           e1_last_valid;
  logic [ LastFragWidth-1:0]                      e1_last;

  hsl_cluster_numbers #(
      .Bus          (Bus),
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_numbers (
      .clk_i             (clk_i),
      .rst_tmr_ni        (rst_tmr_ni),
      .rst_ni            (rst_ni),
      .record_valid_i    (p3_q.valid),
      .record_overflow_i (p3_q.overflow),
      .record_last_i     (p3_q.last),
      .record_label_i    (p3_q.label),
      .record_x_i        (p3_q.x),
      .record_member_i   (p3_q.member),
      .record_labels_i   (p3_q.labels),
      .first_write_o     (first_write),
      .first_number_o    (first_number),
      .first_link_o      (first_link),
      .first_link_from_o (first_link_from),
      .last_write_o      (last_write),
      .last_number_o     (last_number),
      .last_link_o       (last_link),
      .last_link_from_o  (last_link_from),
      .read_label_i      (e1_label),
      .read_first_valid_o(e1_first_valid),
      .read_first_o      (e1_first),
      .read_last_valid_o (e1_last_valid),
      .read_last_o       (e1_last),
      .seu_o             (number_seu)
  );

  // ToT sums and emission
  logic                 e1_valid;
  logic [SlotWidth-1:0] e1_tag;
  logic                 emit_busy;

  hsl_cluster_emitter #(
      .NumEntries   (NumEntries),
      .NumNeighbours(NumNeighbours)
  ) u_emitter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .label_absorbed_i  (absorbed),
      .label_inset_i     (inset),
      .label_raw_labels_i(p2_q.neighbour_label),
      .record_valid_i    (p3_q.valid),
      .record_overflow_i (p3_q.overflow),
      .record_label_i    (p3_q.label),
      .record_tot_i      (p3_q.tot),
      .record_absorbed_i (p3_q.absorbed),
      .record_member_i   (p3_q.member),
      .record_labels_i   (p3_q.labels),
      .select_i          (select),
      .select_label_i    (select_label),
      .select_tag_i      (ctrl_q.emit_tag),
      .read_label_o      (e1_label),
      .read_record_i     (e1_record),
      .read_frag_i       (FragWidth'(e1_first)),
      .read_last_frag_i  (FragWidth'(e1_last)),
      .read_valid_o      (e1_valid),
      .read_tag_o        (e1_tag),
      .busy_o            (emit_busy),
      .emit_valid_o      (emit_valid_o),
      .emit_o            (emit_o),
      .emit_wide_o       (emit_wide_o),
      .emit_tag_o        (emit_tag_o),
      .emit_frag_o       (emit_frag_o),
      .emit_last_frag_o  (emit_last_frag_o)
  );

  logic                 scan_clear;
  logic [SlotWidth-1:0] scan_clear_tag;
  logic                 first_seal;

  // Crossing sequencing
  logic                 emit_advance;
  logic                 done_direct;
  logic                 done_staged;

  // Move on in the cycle that takes the last waiting entry, so that the next crossing's entries leave
  // without a gap. Its done then follows that entry through the emission stages.
  assign emit_advance = ctrl_q.ended[ctrl_q.emit_tag] && (!tag_waiting || tag_last);
  assign done_direct  = emit_advance && !select && !emit_busy && !(|ctrl_q.done_stage);
  assign done_staged  = emit_advance && !done_direct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      done_tag_o <= '0;
    end else begin
      done_o <= done_direct || ctrl_q.done_stage[DoneStages-1];
      done_tag_o <= done_direct ? ctrl_q.emit_tag : ctrl_q.done_stage_tag[DoneStages-1];
    end
  end

  // Report table-full hits one cycle late from flops. The free count over the open table is too
  // deep to reach the port within its budget, and the layer's count settles long after.
  logic                 overflow_q;
  logic [SlotWidth-1:0] overflow_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      overflow_tag_q <= '0;
    end else begin
      overflow_q <= overflow;
      overflow_tag_q <= ctrl_q.in_tag;
    end
  end

  assign overflow_o = overflow_q;
  assign overflow_tag_o = overflow_tag_q;

  // Edge columns
  logic edges_seu;

  // The first column is complete, and its rows are sealed, once the record stage has a hit past it
  // or the crossing end
  assign first_seal = !ctrl_q.column_passed && (p3_q.last || (p3_q.valid && p3_q.x != '0));

  hsl_cluster_edges #(
      .Bus          (Bus),
      .NumBanks     (NumBanks),
      .NumNeighbours(NumNeighbours)
  ) u_edges (
      .clk_i               (clk_i),
      .rst_tmr_ni          (rst_tmr_ni),
      .rst_ni              (rst_ni),
      .in_tag_i            (ctrl_q.record_tag),
      .column_done_i       (ctrl_q.column_done),
      .write_row_i         (p3_q.y),
      .write_time_i        (p3_q.time_rel),
      .write_first_i       (first_write),
      .first_number_i      (first_number),
      .first_link_i        (first_link),
      .first_link_from_i   (first_link_from),
      .first_seal_i        (first_seal),
      .write_last_i        (last_write),
      .last_number_i       (last_number),
      .last_link_i         (last_link),
      .last_link_from_i    (last_link_from),
      .last_seal_i         (p3_q.last),
      .leave_i             (e1_valid),
      .leave_tag_i         (e1_tag),
      .leave_first_i       (e1_first_valid),
      .leave_first_number_i(e1_first),
      .leave_last_i        (e1_last_valid),
      .leave_last_number_i (e1_last),
      .close_o             (scan_clear),
      .close_tag_o         (scan_clear_tag),
      .run_valid_o         (run_valid_o),
      .run_o               (run_o),
      .run_tag_o           (run_tag_o),
      .run_ready_i         (run_ready_i),
      .last_run_valid_o    (last_run_valid_o),
      .last_run_o          (last_run_o),
      .last_run_tag_o      (last_run_tag_o),
      .last_run_ready_i    (last_run_ready_i),
      .store_single_o      (edge_single_o),
      .store_double_o      (edge_double_o),
      .store_double_tag_o  (edge_double_tag_o),
      .seu_o               (edges_seu)
  );

  // Next control state
  always_comb begin
    ctrl_d = ctrl_q;
    // Column of the last hit read in this crossing
    if (p1_q.valid) begin
      ctrl_d.read_started = 1'b1;
      ctrl_d.read_col = p1_q.x;
    end
    if (p1_q.last) ctrl_d.read_started = 1'b0;
    // Column of the last hit written
    if (hit) begin
      ctrl_d.written_started = 1'b1;
      ctrl_d.written_col = p2_q.x;
    end
    if (p2_q.last) ctrl_d.written_started = 1'b0;
    // Edge rows are written in the record stage, one stage after the label stage, under its tag
    ctrl_d.record_tag = ctrl_q.in_tag;
    // Mark the first column complete once per crossing, once its last row is written
    if (first_seal) begin
      ctrl_d.column_done[ctrl_q.record_tag] = 1'b1;
      ctrl_d.column_passed = 1'b1;
    end
    if (p3_q.last) ctrl_d.column_passed = 1'b0;
    if (p2_q.last) begin
      ctrl_d.ended[ctrl_q.in_tag] = 1'b1;
      ctrl_d.in_tag = ctrl_q.in_tag + 1'b1;
    end
    ctrl_d.issue_group = issue_group;
    ctrl_d.emit_group = emit_group;
    if (emit_advance) begin
      ctrl_d.ended[ctrl_q.emit_tag] = 1'b0;
      ctrl_d.emit_tag = ctrl_q.emit_tag + 1'b1;
    end
    // Shift the done of a crossing along its last emitted entry
    ctrl_d.done_stage = {ctrl_q.done_stage[DoneStages-2:0], done_staged};
    ctrl_d.done_stage_tag = {ctrl_q.done_stage_tag[DoneStages-2:0], ctrl_q.emit_tag};
    if (scan_clear) ctrl_d.column_done[scan_clear_tag] = 1'b0;
    if (!HasFirst) begin
      ctrl_d.column_done = '0;
      ctrl_d.column_passed = 1'b0;
    end
  end

  assign seu_o = ctrl_seu || edges_seu || number_seu;

  // A hit never touches a cluster that closes at its position
  logic [NumNeighbours-1:0] neighbour_closing;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      neighbour_closing[k] = 1'b0;
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (neighbour_label[k] == LabelWidth'(entry)) neighbour_closing[k] = close_vec[entry];
      end
    end
  end

  // A stored label that the read stage found must name an open or absorbed entry
  logic [NumNeighbours-1:0] stored_free;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      stored_free[k] = 1'b1;
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (read_q.stored_label[k] == LabelWidth'(entry)) stored_free[k] = !taken[entry];
      end
    end
  end

  // Assertions
  `HSL_ASSERT(NewLabelInRange, !hit || 32'(new_label) < NumEntries, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(DoneBothWays, done_direct && ctrl_q.done_stage[DoneStages-1], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(NeighbourClosing, hit && (neighbour_valid & neighbour_closing) != '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(NewCrossingOverPending, p2_q.last && ctrl_q.ended[ctrl_q.in_tag], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(StoredLabelFree, read_q.valid && (read_q.stored_valid & stored_free) != '0,
                    clk_i, rst_ni)
  `HSL_ASSERT(SurvivorInRange, !hit || !any_neighbour || 32'(survivor) < NumEntries, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(EmitKnown, {emit_valid_o, done_o, run_valid_o, overflow_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FirstSlotAbsorbed, p3_q.absorbed[0], clk_i, rst_ni)

endmodule
