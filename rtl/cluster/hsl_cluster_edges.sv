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
    input  logic [     NumSlots-1:0]                     column_done_i,
    input  logic [     RowWidth-1:0]                     write_row_i,
    input  logic [    TimeWidth-1:0]                     write_time_i,
    input  logic                                         write_first_i,
    input  logic [FirstFragWidth-1:0]                    first_number_i,
    input  logic [NumNeighbours-1:0]                     first_link_i,
    input  logic [NumNeighbours-1:0][FirstFragWidth-1:0] first_link_from_i,
    input  logic                                         first_seal_i,
    input  logic                                         write_last_i,
    input  logic [ LastFragWidth-1:0]                    last_number_i,
    input  logic [NumNeighbours-1:0]                     last_link_i,
    input  logic [NumNeighbours-1:0][ LastFragWidth-1:0] last_link_from_i,
    input  logic                                         last_seal_i,
    input  logic                                         leave_i,
    input  logic [    SlotWidth-1:0]                     leave_tag_i,
    input  logic                                         leave_first_i,
    input  logic [FirstFragWidth-1:0]                    leave_first_number_i,
    input  logic                                         leave_last_i,
    input  logic [ LastFragWidth-1:0]                    leave_last_number_i,
    output logic                                         close_o,
    output logic [    SlotWidth-1:0]                     close_tag_o,
    output logic                                         run_valid_o,
    output logic [     RunWidth-1:0]                     run_o,
    output logic [    SlotWidth-1:0]                     run_tag_o,
    input  logic                                         run_ready_i,
    output logic                                         last_run_valid_o,
    output logic [     RunWidth-1:0]                     last_run_o,
    output logic [    SlotWidth-1:0]                     last_run_tag_o,
    input  logic                                         last_run_ready_i,
    output logic [              1:0]                     store_single_o,
    output logic [              1:0]                     store_double_o,
    output logic [              1:0][SlotWidth-1:0]      store_double_tag_o,
    output logic                                         seu_o
);

  `include "hsl_assert.svh"

  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);

  logic [BankWidth-1:0] in_index;
  logic [BankWidth-1:0] leave_index;
  logic                 first_seu;
  logic                 last_seu;

  assign in_index    = in_tag_i[BankWidth-1:0];
  assign leave_index = leave_tag_i[BankWidth-1:0];

  // First column: rows written once the record stage labels them, streamed once the column is complete
  if (HasFirst) begin : g_first
    logic [BankWidth-1:0]      stream_bank;
    logic                      stream_sealed;
    logic                      stream_clear;
    logic                      head_valid;
    logic [RowWidth-1:0]       head_row;
    logic [RowWidth-1:0]       head_last;
    logic [TimeWidth-1:0]      head_time;
    logic [FirstFragWidth-1:0] head_number;
    logic                      pop;
    logic [RowWidth:0]         bound;
    logic                      done;
    logic [FirstFragWidth-1:0] head_step;
    logic [FirstFragWidth-1:0] hold_number;
    logic [FirstFragWidth-1:0] hold_step;
    logic [FirstFragWidth-1:0] step;
    logic [FirstFragWidth-1:0] root;
    logic                      root_final;
    logic                      compress;
    logic [FirstFragWidth-1:0] compress_number;
    logic [FirstFragWidth-1:0] compress_root;
    logic                      scan_seu;
    logic                      store_seu;
    logic                      link_current;
    logic                      leave_current;

    // Drop the links and leaves of a crossing whose scan has closed. Only a double error in the store
    // closes a scan before every fragment of its crossing has left, and such late events would mark the
    // bank for the crossing that takes it next.
    assign link_current  = (SlotWidth'(close_tag_o - in_tag_i) != SlotWidth'(1));
    assign leave_current = (SlotWidth'(close_tag_o - leave_tag_i) != SlotWidth'(1));

    hsl_cluster_edge_store #(
        .NumBanks   (NumBanks),
        .NumberWidth(FirstFragWidth)
    ) u_rows (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .write_i        (write_first_i),
        .write_bank_i   (in_index),
        .write_row_i    (write_row_i),
        .write_time_i   (write_time_i),
        .write_number_i (first_number_i),
        .seal_i         (first_seal_i),
        .stream_bank_i  (stream_bank),
        .stream_sealed_i(stream_sealed),
        .stream_clear_i (stream_clear),
        .head_valid_o   (head_valid),
        .head_row_o     (head_row),
        .head_last_o    (head_last),
        .head_time_o    (head_time),
        .head_number_o  (head_number),
        .pop_i          (pop),
        .bound_o        (bound),
        .done_o         (done),
        .single_o       (store_single_o[0]),
        .double_o       (store_double_o[0]),
        .seu_o          (store_seu)
    );

    hsl_cluster_edge_links #(
        .NumBanks  (NumBanks),
        .NumNumbers(FirstFragments),
        .NumLinks  (NumNeighbours)
    ) u_links (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .link_i           (first_link_i & {NumNeighbours{link_current}}),
        .link_bank_i      (in_index),
        .link_from_i      (first_link_from_i),
        .link_to_i        (first_number_i),
        .leave_i          (leave_i && leave_first_i && leave_current),
        .leave_bank_i     (leave_index),
        .leave_number_i   (leave_first_number_i),
        .compress_i       (compress),
        .compress_number_i(compress_number),
        .compress_root_i  (compress_root),
        .clear_i          (stream_clear),
        .query_bank_i     (stream_bank),
        .head_number_i    (head_number),
        .head_step_o      (head_step),
        .hold_number_i    (hold_number),
        .hold_step_o      (hold_step),
        .step_i           (step),
        .root_o           (root),
        .final_o          (root_final)
    );

    hsl_cluster_edge_scan #(
        .NumBanks   (NumBanks),
        .NumberWidth(FirstFragWidth),
        .FirstColumn(1'b1)
    ) u_scan (
        .clk_i            (clk_i),
        .rst_tmr_ni       (rst_tmr_ni),
        .rst_ni           (rst_ni),
        .column_done_i    (column_done_i),
        .in_tag_i         (in_tag_i),
        .stream_bank_o    (stream_bank),
        .stream_sealed_o  (stream_sealed),
        .stream_clear_o   (stream_clear),
        .head_valid_i     (head_valid),
        .head_row_i       (head_row),
        .head_last_i      (head_last),
        .head_time_i      (head_time),
        .head_number_i    (head_number),
        .pop_o            (pop),
        .bound_i          (bound),
        .done_i           (done),
        .head_step_i      (head_step),
        .hold_number_o    (hold_number),
        .hold_step_i      (hold_step),
        .step_o           (step),
        .root_i           (root),
        .final_i          (root_final),
        .compress_o       (compress),
        .compress_number_o(compress_number),
        .compress_root_o  (compress_root),
        .close_o          (close_o),
        .close_tag_o      (close_tag_o),
        .run_valid_o      (run_valid_o),
        .run_o            (run_o),
        .run_tag_o        (run_tag_o),
        .run_ready_i      (run_ready_i),
        .seu_o            (scan_seu)
    );

    assign store_double_tag_o[0] = close_tag_o;
    assign first_seu = scan_seu || store_seu;

    `HSL_ASSERT_NEVER(FirstColumnBankBusy,
                      write_first_i && 32'(SlotWidth'(in_tag_i - close_tag_o)) >= NumBanks, clk_i,
                      rst_ni)
  end else begin : g_no_first
    logic no_first_unused;
    assign no_first_unused = ^{first_link_i, first_link_from_i, first_number_i, leave_first_i,
                               leave_first_number_i, write_first_i, first_seal_i, run_ready_i,
                               column_done_i};
    assign first_seu = 1'b0;
    assign close_o = 1'b0;
    assign close_tag_o = '0;
    assign run_valid_o = 1'b0;
    assign run_o = '0;
    assign run_tag_o = '0;
    assign store_single_o[0] = 1'b0;
    assign store_double_o[0] = 1'b0;
    assign store_double_tag_o[0] = '0;
  end

  // Last column: streamed while the bus sweeps it, rows in hit order
  if (HasLast) begin : g_last
    logic [BankWidth-1:0]     stream_bank;
    logic                     stream_sealed;
    logic                     stream_clear;
    logic                     head_valid;
    logic [RowWidth-1:0]      head_row;
    logic [RowWidth-1:0]      head_last;
    logic [TimeWidth-1:0]     head_time;
    logic [LastFragWidth-1:0] head_number;
    logic                     pop;
    logic [RowWidth:0]        bound;
    logic                     done;
    logic [LastFragWidth-1:0] head_step;
    logic [LastFragWidth-1:0] hold_number;
    logic [LastFragWidth-1:0] hold_step;
    logic [LastFragWidth-1:0] step;
    logic [LastFragWidth-1:0] root;
    logic                     root_final;
    logic                     compress;
    logic [LastFragWidth-1:0] compress_number;
    logic [LastFragWidth-1:0] compress_root;
    logic                     scan_seu;
    logic                     store_seu;
    logic                     last_close;
    logic [SlotWidth-1:0]     last_close_tag;
    logic                     link_current;
    logic                     leave_current;

    // Drop the late links and leaves of a closed crossing, as in the first column
    assign link_current  = (SlotWidth'(last_close_tag - in_tag_i) != SlotWidth'(1));
    assign leave_current = (SlotWidth'(last_close_tag - leave_tag_i) != SlotWidth'(1));

    hsl_cluster_edge_store #(
        .NumBanks   (NumBanks),
        .NumberWidth(LastFragWidth)
    ) u_rows (
        .clk_i          (clk_i),
        .rst_tmr_ni     (rst_tmr_ni),
        .rst_ni         (rst_ni),
        .write_i        (write_last_i),
        .write_bank_i   (in_index),
        .write_row_i    (write_row_i),
        .write_time_i   (write_time_i),
        .write_number_i (last_number_i),
        .seal_i         (last_seal_i),
        .stream_bank_i  (stream_bank),
        .stream_sealed_i(stream_sealed),
        .stream_clear_i (stream_clear),
        .head_valid_o   (head_valid),
        .head_row_o     (head_row),
        .head_last_o    (head_last),
        .head_time_o    (head_time),
        .head_number_o  (head_number),
        .pop_i          (pop),
        .bound_o        (bound),
        .done_o         (done),
        .single_o       (store_single_o[1]),
        .double_o       (store_double_o[1]),
        .seu_o          (store_seu)
    );

    hsl_cluster_edge_links #(
        .NumBanks  (NumBanks),
        .NumNumbers(LastFragments),
        .NumLinks  (NumNeighbours)
    ) u_links (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .link_i           (last_link_i & {NumNeighbours{link_current}}),
        .link_bank_i      (in_index),
        .link_from_i      (last_link_from_i),
        .link_to_i        (last_number_i),
        .leave_i          (leave_i && leave_last_i && leave_current),
        .leave_bank_i     (leave_index),
        .leave_number_i   (leave_last_number_i),
        .compress_i       (compress),
        .compress_number_i(compress_number),
        .compress_root_i  (compress_root),
        .clear_i          (stream_clear),
        .query_bank_i     (stream_bank),
        .head_number_i    (head_number),
        .head_step_o      (head_step),
        .hold_number_i    (hold_number),
        .hold_step_o      (hold_step),
        .step_i           (step),
        .root_o           (root),
        .final_o          (root_final)
    );

    hsl_cluster_edge_scan #(
        .NumBanks   (NumBanks),
        .NumberWidth(LastFragWidth),
        .FirstColumn(1'b0)
    ) u_scan (
        .clk_i            (clk_i),
        .rst_tmr_ni       (rst_tmr_ni),
        .rst_ni           (rst_ni),
        .column_done_i    (column_done_i),
        .in_tag_i         (in_tag_i),
        .stream_bank_o    (stream_bank),
        .stream_sealed_o  (stream_sealed),
        .stream_clear_o   (stream_clear),
        .head_valid_i     (head_valid),
        .head_row_i       (head_row),
        .head_last_i      (head_last),
        .head_time_i      (head_time),
        .head_number_i    (head_number),
        .pop_o            (pop),
        .bound_i          (bound),
        .done_i           (done),
        .head_step_i      (head_step),
        .hold_number_o    (hold_number),
        .hold_step_i      (hold_step),
        .step_o           (step),
        .root_i           (root),
        .final_i          (root_final),
        .compress_o       (compress),
        .compress_number_o(compress_number),
        .compress_root_o  (compress_root),
        .close_o          (last_close),
        .close_tag_o      (last_close_tag),
        .run_valid_o      (last_run_valid_o),
        .run_o            (last_run_o),
        .run_tag_o        (last_run_tag_o),
        .run_ready_i      (last_run_ready_i),
        .seu_o            (scan_seu)
    );

    assign store_double_tag_o[1] = last_close_tag;
    assign last_seu = scan_seu || store_seu;

    // The last-column scan clears its own bank, so its close is not needed outside
    logic last_unused;
    assign last_unused = last_close;

    `HSL_ASSERT_NEVER(LastColumnBankBusy,
                      write_last_i && 32'(SlotWidth'(in_tag_i - last_close_tag)) >= NumBanks,
                      clk_i, rst_ni)
  end else begin : g_no_last
    logic no_last_unused;
    assign no_last_unused = ^{last_run_ready_i, write_last_i, last_number_i, last_link_i,
                              last_link_from_i, leave_last_i, leave_last_number_i, last_seal_i};
    assign last_seu = 1'b0;
    assign last_run_valid_o = 1'b0;
    assign last_run_o = '0;
    assign last_run_tag_o = '0;
    assign store_single_o[1] = 1'b0;
    assign store_double_o[1] = 1'b0;
    assign store_double_tag_o[1] = '0;
  end

  assign seu_o = first_seu || last_seu;

endmodule
