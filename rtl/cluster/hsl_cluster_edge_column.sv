// Rows, links and run scan of one edge column

module hsl_cluster_edge_column
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks      = NumSlots,
    parameter  int unsigned NumNumbers    = LastFragments,
    parameter  int unsigned NumNeighbours = 4,
    parameter  bit          FirstColumn   = 1'b1,
    localparam int unsigned BankWidth     = $clog2(NumBanks),
    localparam int unsigned NumberWidth   = $clog2(NumNumbers),
    localparam int unsigned RunWidth      = $bits(cluster_run_t)
) (
    input  logic                                      clk_i,
    input  logic [              2:0]                  rst_tmr_ni,
    input  logic                                      rst_ni,
    input  logic [    SlotWidth-1:0]                  in_tag_i,
    input  logic [     NumSlots-1:0]                  column_done_i,
    input  logic                                      write_i,
    input  logic [     RowWidth-1:0]                  write_row_i,
    input  logic [    TimeWidth-1:0]                  write_time_i,
    input  logic [  NumberWidth-1:0]                  number_i,
    input  logic [NumNeighbours-1:0]                  link_i,
    input  logic [NumNeighbours-1:0][NumberWidth-1:0] link_from_i,
    input  logic                                      seal_i,
    input  logic                                      leave_i,
    input  logic [    SlotWidth-1:0]                  leave_tag_i,
    input  logic [  NumberWidth-1:0]                  leave_number_i,
    output logic                                      close_o,
    output logic [    SlotWidth-1:0]                  close_tag_o,
    output logic                                      run_valid_o,
    output logic [     RunWidth-1:0]                  run_o,
    output logic [    SlotWidth-1:0]                  run_tag_o,
    input  logic                                      run_ready_i,
    output logic                                      single_o,
    output logic                                      double_o,
    output logic                                      seu_o
);

  `include "hsl_assert.svh"

  typedef logic [NumberWidth-1:0] number_t;

  logic    [BankWidth-1:0] in_index;
  logic    [BankWidth-1:0] leave_index;
  logic    [BankWidth-1:0] stream_bank;
  logic                    stream_sealed;
  logic                    stream_clear;
  logic                    head_valid;
  logic    [ RowWidth-1:0] head_row;
  logic    [ RowWidth-1:0] head_last;
  logic    [TimeWidth-1:0] head_time;
  number_t                 head_number;
  logic                    pop;
  logic    [   RowWidth:0] bound;
  logic                    done;
  number_t                 head_step;
  number_t                 hold_number;
  number_t                 hold_step;
  number_t                 step;
  number_t                 root;
  logic                    root_final;
  logic                    compress;
  number_t                 compress_number;
  number_t                 compress_root;
  logic                    scan_seu;
  logic                    store_seu;
  logic                    link_current;
  logic                    leave_current;

  assign in_index    = in_tag_i[BankWidth-1:0];
  assign leave_index = leave_tag_i[BankWidth-1:0];

  // Drop the links and leaves of a crossing whose scan has closed. Only a double error in the store
  // closes a scan before every fragment of its crossing has left, and such late events would mark the
  // bank for the crossing that takes it next.
  assign link_current  = (SlotWidth'(close_tag_o - in_tag_i) != SlotWidth'(1));
  assign leave_current = (SlotWidth'(close_tag_o - leave_tag_i) != SlotWidth'(1));

  // Read both columns from the first row written
  hsl_cluster_edge_store #(
      .NumBanks   (NumBanks),
      .NumberWidth(NumberWidth)
  ) u_rows (
      .clk_i          (clk_i),
      .rst_tmr_ni     (rst_tmr_ni),
      .rst_ni         (rst_ni),
      .write_i        (write_i),
      .write_bank_i   (in_index),
      .write_row_i    (write_row_i),
      .write_time_i   (write_time_i),
      .write_number_i (number_i),
      .seal_i         (seal_i),
      .stream_bank_i  (stream_bank),
      .stream_start_i (1'b1),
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
      .single_o       (single_o),
      .double_o       (double_o),
      .seu_o          (store_seu)
  );

  hsl_cluster_edge_links #(
      .NumBanks  (NumBanks),
      .NumNumbers(NumNumbers),
      .NumLinks  (NumNeighbours)
  ) u_links (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_i           (link_i & {NumNeighbours{link_current}}),
      .link_bank_i      (in_index),
      .link_from_i      (link_from_i),
      .link_to_i        (number_i),
      .leave_i          (leave_i && leave_current),
      .leave_bank_i     (leave_index),
      .leave_number_i   (leave_number_i),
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
      .NumberWidth(NumberWidth),
      .FirstColumn(FirstColumn)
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

  assign seu_o = scan_seu || store_seu;

`ifndef SYNTHESIS
  // Count the crossings from the scanned one to the written one beyond the width of a tag, since
  // a bank per slot makes the tag difference wrap exactly where a bank is reused
  logic [SlotWidth-1:0] in_tag_q;
  logic [  SlotWidth:0] ahead_q;
  logic [  SlotWidth:0] ahead;

  assign ahead = ahead_q + (SlotWidth + 1)'(in_tag_i != in_tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tag_q <= '0;
      ahead_q  <= '0;
    end else begin
      in_tag_q <= in_tag_i;
      ahead_q  <= ahead - (SlotWidth + 1)'(close_o);
    end
  end
`endif

  `HSL_ASSERT_NEVER(ColumnBankBusy, write_i && 32'(ahead) >= NumBanks, clk_i, rst_ni)

endmodule
