// Edge-column rows and run scans

module hsl_cluster_edges
  import hsl_pkg::*;
#(
    parameter  int unsigned Bus           = 0,
    parameter  int unsigned NumBanks      = NumSlots,
    parameter  int unsigned NumNeighbours = 4,
    localparam int unsigned BankWidth     = $clog2(NumBanks),
    localparam int unsigned RunWidth      = $bits(cluster_run_t)
) (
    input  logic                                         clk_i,
    input  logic [              2:0]                     rst_tmr_ni,
    input  logic                                         rst_ni,
    input  logic [    SlotWidth-1:0]                     in_tag_i,
    input  logic [     RowWidth-1:0]                     write_row_i,
    input  logic [    TimeWidth-1:0]                     write_time_i,
    input  logic                                         write_first_i,
    input  logic [FirstFragWidth-1:0]                    first_number_i,
    input  logic [NumNeighbours-1:0]                     first_link_i,
    input  logic [NumNeighbours-1:0][FirstFragWidth-1:0] first_link_from_i,
    input  logic                                         write_last_i,
    input  logic [ LastFragWidth-1:0]                    last_number_i,
    input  logic [NumNeighbours-1:0]                     last_link_i,
    input  logic [NumNeighbours-1:0][ LastFragWidth-1:0] last_link_from_i,
    input  logic                                         leave_i,
    input  logic [    SlotWidth-1:0]                     leave_tag_i,
    input  logic                                         leave_first_i,
    input  logic [FirstFragWidth-1:0]                    leave_first_number_i,
    input  logic                                         leave_last_i,
    input  logic [ LastFragWidth-1:0]                    leave_last_number_i,
    input  logic [    SlotWidth-1:0]                     scan_tag_i,
    input  logic                                         scan_active_i,
    input  logic                                         scan_started_i,
    input  logic                                         scan_loading_i,
    input  logic                                         scan_ending_i,
    output logic                                         scan_close_o,
    output logic                                         scan_load_o,
    output logic                                         scan_advance_o,
    output logic                                         scan_found_o,
    output logic                                         scan_found_final_o,
    output logic                                         run_valid_o,
    output logic [     RunWidth-1:0]                     run_o,
    output logic [    SlotWidth-1:0]                     run_tag_o,
    input  logic                                         run_ready_i,
    output logic                                         last_run_valid_o,
    output logic [     RunWidth-1:0]                     last_run_o,
    output logic [    SlotWidth-1:0]                     last_run_tag_o,
    input  logic                                         last_run_ready_i,
    output logic                                         seu_o
);

  `include "hsl_assert.svh"

  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);
  localparam int unsigned NumQueries = 3;
  localparam int unsigned FirstEntryWidth = TimeWidth + FirstFragWidth;

  logic [BankWidth-1:0] in_index;
  logic [BankWidth-1:0] leave_index;
  logic [BankWidth-1:0] scan_index;
  logic                 first_seu;
  logic                 last_seu;

  assign in_index    = in_tag_i[BankWidth-1:0];
  assign leave_index = leave_tag_i[BankWidth-1:0];
  assign scan_index  = scan_tag_i[BankWidth-1:0];

  // First-column rows of each crossing
  logic [NumBanks-1:0][NumRows-1:0][FirstEntryWidth-1:0] first_rows;
  logic [NumBanks-1:0][NumRows-1:0]                      first_present;
  logic [BankWidth-1:0]                                  first_query_bank;
  logic [NumQueries-1:0][FirstFragWidth-1:0]             first_query_number;
  logic [NumQueries-1:0][FirstFragWidth-1:0]             first_query_root;
  logic [NumQueries-1:0]                                 first_query_final;
  logic                                                  first_compress;
  logic [FirstFragWidth-1:0]                             first_compress_number;
  logic [FirstFragWidth-1:0]                             first_compress_root;

  if (HasFirst) begin : g_first
    hsl_cluster_edge_rows #(
        .NumBanks  (NumBanks),
        .NumNumbers(FirstFragments),
        .NumLinks  (NumNeighbours),
        .NumQueries(NumQueries)
    ) u_rows (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .write_i          (write_first_i),
        .write_bank_i     (in_index),
        .write_row_i      (write_row_i),
        .write_time_i     (write_time_i),
        .write_number_i   (first_number_i),
        .link_i           (first_link_i),
        .link_from_i      (first_link_from_i),
        .link_to_i        (first_number_i),
        .leave_i          (leave_i && leave_first_i),
        .leave_bank_i     (leave_index),
        .leave_number_i   (leave_first_number_i),
        .compress_i       (first_compress),
        .compress_bank_i  (scan_index),
        .compress_number_i(first_compress_number),
        .compress_root_i  (first_compress_root),
        .clear_i          (scan_close_o),
        .clear_bank_i     (scan_index),
        .query_bank_i     (first_query_bank),
        .query_number_i   (first_query_number),
        .query_root_o     (first_query_root),
        .query_final_o    (first_query_final),
        .rows_o           (first_rows),
        .present_o        (first_present)
    );
  end else begin : g_no_first
    logic no_first_unused;
    assign no_first_unused = ^{first_link_i, first_link_from_i, first_number_i, leave_first_i,
                               leave_first_number_i, first_compress, first_compress_number,
                               first_compress_root, first_query_bank, first_query_number,
                               scan_index};
    assign first_rows = '0;
    assign first_present = '0;
    assign first_query_root = '0;
    assign first_query_final = '0;
  end

  // First-column run scan, row by row once the column is complete and each row's fragment has left
  hsl_cluster_first_scan #(
      .NumBanks   (NumBanks),
      .NumberWidth(FirstFragWidth)
  ) u_first_scan (
      .clk_i            (clk_i),
      .rst_tmr_ni       (rst_tmr_ni),
      .rst_ni           (rst_ni),
      .rows_i           (first_rows),
      .present_i        (first_present),
      .query_bank_o     (first_query_bank),
      .query_number_o   (first_query_number),
      .query_root_i     (first_query_root),
      .query_final_i    (first_query_final),
      .compress_o       (first_compress),
      .compress_number_o(first_compress_number),
      .compress_root_o  (first_compress_root),
      .scan_tag_i       (scan_tag_i),
      .active_i         (scan_active_i),
      .started_i        (scan_started_i),
      .loading_i        (scan_loading_i),
      .ending_i         (scan_ending_i),
      .close_o          (scan_close_o),
      .load_o           (scan_load_o),
      .advance_o        (scan_advance_o),
      .found_o          (scan_found_o),
      .found_final_o    (scan_found_final_o),
      .run_valid_o      (run_valid_o),
      .run_o            (run_o),
      .run_tag_o        (run_tag_o),
      .run_ready_i      (run_ready_i),
      .seu_o            (first_seu)
  );

  // Last-column rows of each crossing and their run scan. A row is written when its hit is
  // recorded, so every row above a present row has been swept and the scan can walk the column
  // while the bus still streams it.
  if (HasLast) begin : g_last
    localparam int unsigned LastEntryWidth = TimeWidth + LastFragWidth;

    logic [ NumBanks-1:0][NumRows-1:0][LastEntryWidth-1:0] rows;
    logic [ NumBanks-1:0][NumRows-1:0]                     present;
    logic                                                  last_close;
    logic [BankWidth-1:0]                                  last_index;
    logic [SlotWidth-1:0]                                  last_scan_tag;
    logic [BankWidth-1:0]                                  query_bank;
    logic [NumQueries-1:0][LastFragWidth-1:0]              query_number;
    logic [NumQueries-1:0][LastFragWidth-1:0]              query_root;
    logic [NumQueries-1:0]                                 query_final;
    logic                                                  compress;
    logic [LastFragWidth-1:0]                              compress_number;
    logic [LastFragWidth-1:0]                              compress_root;

    hsl_cluster_edge_rows #(
        .NumBanks  (NumBanks),
        .NumNumbers(LastFragments),
        .NumLinks  (NumNeighbours),
        .NumQueries(NumQueries)
    ) u_rows (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .write_i          (write_last_i),
        .write_bank_i     (in_index),
        .write_row_i      (write_row_i),
        .write_time_i     (write_time_i),
        .write_number_i   (last_number_i),
        .link_i           (last_link_i),
        .link_from_i      (last_link_from_i),
        .link_to_i        (last_number_i),
        .leave_i          (leave_i && leave_last_i),
        .leave_bank_i     (leave_index),
        .leave_number_i   (leave_last_number_i),
        .compress_i       (compress),
        .compress_bank_i  (last_index),
        .compress_number_i(compress_number),
        .compress_root_i  (compress_root),
        .clear_i          (last_close),
        .clear_bank_i     (last_index),
        .query_bank_i     (query_bank),
        .query_number_i   (query_number),
        .query_root_o     (query_root),
        .query_final_o    (query_final),
        .rows_o           (rows),
        .present_o        (present)
    );

    hsl_cluster_last_scan #(
        .NumBanks   (NumBanks),
        .NumberWidth(LastFragWidth)
    ) u_last_scan (
        .clk_i            (clk_i),
        .rst_tmr_ni       (rst_tmr_ni),
        .rst_ni           (rst_ni),
        .rows_i           (rows),
        .present_i        (present),
        .query_bank_o     (query_bank),
        .query_number_o   (query_number),
        .query_root_i     (query_root),
        .query_final_i    (query_final),
        .compress_o       (compress),
        .compress_number_o(compress_number),
        .compress_root_o  (compress_root),
        .in_tag_i         (in_tag_i),
        .clear_o          (last_close),
        .clear_bank_o     (last_index),
        .scan_tag_o       (last_scan_tag),
        .run_valid_o      (last_run_valid_o),
        .run_o            (last_run_o),
        .run_tag_o        (last_run_tag_o),
        .run_ready_i      (last_run_ready_i),
        .seu_o            (last_seu)
    );

    `HSL_ASSERT_NEVER(LastColumnBankBusy,
                      write_last_i && 32'(SlotWidth'(in_tag_i - last_scan_tag)) >= NumBanks, clk_i,
                      rst_ni)
  end else begin : g_no_last
    logic no_last_unused;
    assign no_last_unused = ^{last_run_ready_i, write_last_i, last_number_i, last_link_i,
                              last_link_from_i, leave_last_i, leave_last_number_i};
    assign last_seu = 1'b0;
    assign last_run_valid_o = 1'b0;
    assign last_run_o = '0;
    assign last_run_tag_o = '0;
  end

  assign seu_o = first_seu || last_seu;

  // Only the bank bits of the leave tag select a bank
  logic unused;
  assign unused = ^leave_tag_i;

  `HSL_ASSERT_NEVER(FirstColumnBankBusy,
                    write_first_i && 32'(SlotWidth'(in_tag_i - scan_tag_i)) >= NumBanks, clk_i,
                    rst_ni)

endmodule
