// Edge-column rows and run scans

module hsl_cluster_edges
  import hsl_pkg::*;
#(
    parameter  int unsigned Bus           = 0,
    parameter  int unsigned NumBanks      = NumSlots,
    parameter  int unsigned LabelWidth    = 6,
    parameter  int unsigned NumNeighbours = 4,
    localparam int unsigned BankWidth     = $clog2(NumBanks),
    localparam int unsigned RunWidth      = $bits(cluster_run_t)
) (
    input  logic                                     clk_i,
    input  logic [              2:0]                 rst_tmr_ni,
    input  logic                                     rst_ni,
    input  logic [NumNeighbours-1:0]                 absorbed_i,
    input  logic [NumNeighbours-1:0]                 inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] raw_labels_i,
    input  logic [   LabelWidth-1:0]                 previous_i,
    input  logic [   LabelWidth-1:0]                 survivor_i,
    input  logic [    SlotWidth-1:0]                 in_tag_i,
    input  logic                                     write_first_i,
    input  logic                                     write_last_i,
    input  logic [     RowWidth-1:0]                 write_row_i,
    input  logic [    TimeWidth-1:0]                 write_time_i,
    input  logic [   LabelWidth-1:0]                 write_label_i,
    input  logic                                     finalize_i,
    input  logic [    SlotWidth-1:0]                 finalize_tag_i,
    input  logic [   LabelWidth-1:0]                 finalize_label_i,
    input  logic [     RowWidth-1:0]                 frag_i,
    input  logic [     RowWidth-1:0]                 last_frag_i,
    input  logic [    SlotWidth-1:0]                 scan_tag_i,
    input  logic                                     scan_active_i,
    input  logic                                     scan_started_i,
    input  logic                                     scan_loading_i,
    input  logic                                     scan_ending_i,
    output logic                                     scan_close_o,
    output logic                                     scan_load_o,
    output logic                                     scan_advance_o,
    output logic                                     scan_found_o,
    output logic                                     scan_found_final_o,
    output logic                                     run_valid_o,
    output logic [     RunWidth-1:0]                 run_o,
    output logic [    SlotWidth-1:0]                 run_tag_o,
    input  logic                                     run_ready_i,
    output logic                                     last_run_valid_o,
    output logic [     RunWidth-1:0]                 last_run_o,
    output logic [    SlotWidth-1:0]                 last_run_tag_o,
    input  logic                                     last_run_ready_i,
    output logic                                     seu_o
);

  `include "hsl_assert.svh"

  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);
  localparam int unsigned EdgeEntryWidth = 2 + TimeWidth + RowWidth;

  logic [BankWidth-1:0] in_index;
  logic [BankWidth-1:0] finalize_index;
  logic [BankWidth-1:0] scan_index;
  logic                 first_seu;
  logic                 last_seu;

  assign in_index       = in_tag_i[BankWidth-1:0];
  assign finalize_index = finalize_tag_i[BankWidth-1:0];
  assign scan_index     = scan_tag_i[BankWidth-1:0];

  // First-column rows of each crossing, relabelled until their fragment leaves
  logic [NumBanks-1:0][NumRows-1:0][EdgeEntryWidth-1:0] first_rows;

  if (HasFirst) begin : g_first
    hsl_cluster_edge_rows #(
        .NumBanks     (NumBanks),
        .LabelWidth   (LabelWidth),
        .NumNeighbours(NumNeighbours)
    ) u_rows (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .absorbed_i      (absorbed_i),
        .inset_i         (inset_i),
        .raw_labels_i    (raw_labels_i),
        .previous_i      (previous_i),
        .survivor_i      (survivor_i),
        .in_bank_i       (in_index),
        .write_i         (write_first_i),
        .write_row_i     (write_row_i),
        .write_time_i    (write_time_i),
        .write_label_i   (write_label_i),
        .finalize_i      (finalize_i),
        .finalize_bank_i (finalize_index),
        .finalize_label_i(finalize_label_i),
        .frag_i          (frag_i),
        .clear_i         (scan_close_o),
        .clear_bank_i    (scan_index),
        .rows_o          (first_rows)
    );
  end else begin : g_no_first
    logic no_first_unused;
    assign no_first_unused = ^{frag_i, finalize_index, in_index, scan_index};
    always_comb begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int row = 0; row < NumRows; row++) first_rows[bank][row] = '0;
      end
    end
  end

  // First-column run scan, row by row once the column is complete and each row's fragment has left
  hsl_cluster_first_scan #(
      .NumBanks(NumBanks)
  ) u_first_scan (
      .clk_i        (clk_i),
      .rst_tmr_ni   (rst_tmr_ni),
      .rst_ni       (rst_ni),
      .rows_i       (first_rows),
      .scan_tag_i   (scan_tag_i),
      .active_i     (scan_active_i),
      .started_i    (scan_started_i),
      .loading_i    (scan_loading_i),
      .ending_i     (scan_ending_i),
      .close_o      (scan_close_o),
      .load_o       (scan_load_o),
      .advance_o    (scan_advance_o),
      .found_o      (scan_found_o),
      .found_final_o(scan_found_final_o),
      .run_valid_o  (run_valid_o),
      .run_o        (run_o),
      .run_tag_o    (run_tag_o),
      .run_ready_i  (run_ready_i),
      .seu_o        (first_seu)
  );

  // Last-column rows of each crossing, relabelled until their fragment leaves, and their run scan.
  // A row is written when its hit is labelled, so every row above a present row has been swept and
  // the scan can walk the column while the bus still streams it.
  if (HasLast) begin : g_last
    logic [ NumBanks-1:0][NumRows-1:0][EdgeEntryWidth-1:0] rows;
    logic                                                  last_close;
    logic [BankWidth-1:0]                                  last_index;
    logic [SlotWidth-1:0]                                  last_scan_tag;

    hsl_cluster_edge_rows #(
        .NumBanks     (NumBanks),
        .LabelWidth   (LabelWidth),
        .NumNeighbours(NumNeighbours)
    ) u_rows (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .absorbed_i      (absorbed_i),
        .inset_i         (inset_i),
        .raw_labels_i    (raw_labels_i),
        .previous_i      (previous_i),
        .survivor_i      (survivor_i),
        .in_bank_i       (in_index),
        .write_i         (write_last_i),
        .write_row_i     (write_row_i),
        .write_time_i    (write_time_i),
        .write_label_i   (write_label_i),
        .finalize_i      (finalize_i),
        .finalize_bank_i (finalize_index),
        .finalize_label_i(finalize_label_i),
        .frag_i          (last_frag_i),
        .clear_i         (last_close),
        .clear_bank_i    (last_index),
        .rows_o          (rows)
    );

    hsl_cluster_last_scan #(
        .NumBanks(NumBanks)
    ) u_last_scan (
        .clk_i       (clk_i),
        .rst_tmr_ni  (rst_tmr_ni),
        .rst_ni      (rst_ni),
        .rows_i      (rows),
        .in_tag_i    (in_tag_i),
        .clear_o     (last_close),
        .clear_bank_o(last_index),
        .scan_tag_o  (last_scan_tag),
        .run_valid_o (last_run_valid_o),
        .run_o       (last_run_o),
        .run_tag_o   (last_run_tag_o),
        .run_ready_i (last_run_ready_i),
        .seu_o       (last_seu)
    );

    `HSL_ASSERT_NEVER(LastColumnBankBusy,
                      write_last_i && 32'(SlotWidth'(in_tag_i - last_scan_tag)) >= NumBanks, clk_i,
                      rst_ni)
  end else begin : g_no_last
    logic no_last_unused;
    assign no_last_unused = ^{last_run_ready_i, write_last_i, last_frag_i};
    assign last_seu = 1'b0;
    assign last_run_valid_o = 1'b0;
    assign last_run_o = '0;
    assign last_run_tag_o = '0;
  end

  assign seu_o = first_seu || last_seu;

  // Only the bank bits of the finalize tag select a row array
  logic unused;
  assign unused = ^finalize_tag_i;

  `HSL_ASSERT_NEVER(FirstColumnBankBusy,
                    write_first_i && 32'(SlotWidth'(in_tag_i - scan_tag_i)) >= NumBanks, clk_i,
                    rst_ni)

endmodule
