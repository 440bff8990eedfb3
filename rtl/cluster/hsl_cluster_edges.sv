// Edge-column rows and run scans

module hsl_cluster_edges
  import hsl_pkg::*;
#(
    parameter  int unsigned Bus           = 0,
    parameter  int unsigned NumBanks      = NumSlots,
    parameter  int unsigned NumNeighbours = 4,
    localparam int unsigned RunWidth      = $bits(cluster_run_t)
) (
    input  logic                                          clk_i,
    input  logic [               2:0]                     rst_tmr_ni,
    input  logic                                          rst_ni,
    input  logic [     SlotWidth-1:0]                     in_tag_i,
    input  logic [      NumSlots-1:0]                     column_done_i,
    input  logic [      RowWidth-1:0]                     write_row_i,
    input  logic [     TimeWidth-1:0]                     write_time_i,
    input  logic                                          write_first_i,
    input  logic [FirstFragWidth-1:0]                     first_number_i,
    input  logic [ NumNeighbours-1:0]                     first_link_i,
    input  logic [ NumNeighbours-1:0][FirstFragWidth-1:0] first_link_from_i,
    input  logic                                          first_seal_i,
    input  logic                                          write_last_i,
    input  logic [ LastFragWidth-1:0]                     last_number_i,
    input  logic [ NumNeighbours-1:0]                     last_link_i,
    input  logic [ NumNeighbours-1:0][ LastFragWidth-1:0] last_link_from_i,
    input  logic                                          last_seal_i,
    input  logic                                          leave_i,
    input  logic [     SlotWidth-1:0]                     leave_tag_i,
    input  logic                                          leave_first_i,
    input  logic [FirstFragWidth-1:0]                     leave_first_number_i,
    input  logic                                          leave_last_i,
    input  logic [ LastFragWidth-1:0]                     leave_last_number_i,
    output logic                                          close_o,
    output logic [     SlotWidth-1:0]                     close_tag_o,
    output logic                                          run_valid_o,
    output logic [      RunWidth-1:0]                     run_o,
    output logic [     SlotWidth-1:0]                     run_tag_o,
    input  logic                                          run_ready_i,
    output logic                                          last_run_valid_o,
    output logic [      RunWidth-1:0]                     last_run_o,
    output logic [     SlotWidth-1:0]                     last_run_tag_o,
    input  logic                                          last_run_ready_i,
    output logic [               1:0]                     store_single_o,
    output logic [               1:0]                     store_double_o,
    output logic [               1:0][     SlotWidth-1:0] store_double_tag_o,
    output logic                                          seu_o
);

  `include "hsl_assert.svh"

  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);

  logic first_seu;
  logic last_seu;

  // First column: rows written once the record stage labels them, read while they are written
  if (HasFirst) begin : g_first
    hsl_cluster_edge_column #(
        .NumBanks     (NumBanks),
        .NumNumbers   (FirstFragments),
        .NumNeighbours(NumNeighbours),
        .FirstColumn  (1'b1)
    ) u_column (
        .clk_i         (clk_i),
        .rst_tmr_ni    (rst_tmr_ni),
        .rst_ni        (rst_ni),
        .in_tag_i      (in_tag_i),
        .column_done_i (column_done_i),
        .write_i       (write_first_i),
        .write_row_i   (write_row_i),
        .write_time_i  (write_time_i),
        .number_i      (first_number_i),
        .link_i        (first_link_i),
        .link_from_i   (first_link_from_i),
        .seal_i        (first_seal_i),
        .leave_i       (leave_i && leave_first_i),
        .leave_tag_i   (leave_tag_i),
        .leave_number_i(leave_first_number_i),
        .close_o       (close_o),
        .close_tag_o   (close_tag_o),
        .run_valid_o   (run_valid_o),
        .run_o         (run_o),
        .run_tag_o     (run_tag_o),
        .run_ready_i   (run_ready_i),
        .single_o      (store_single_o[0]),
        .double_o      (store_double_o[0]),
        .seu_o         (first_seu)
    );

    assign store_double_tag_o[0] = close_tag_o;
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

  // Last column: read while the bus sweeps it, rows in hit order
  if (HasLast) begin : g_last
    logic                 last_close;
    logic [SlotWidth-1:0] last_close_tag;

    hsl_cluster_edge_column #(
        .NumBanks     (NumBanks),
        .NumNumbers   (LastFragments),
        .NumNeighbours(NumNeighbours),
        .FirstColumn  (1'b0)
    ) u_column (
        .clk_i         (clk_i),
        .rst_tmr_ni    (rst_tmr_ni),
        .rst_ni        (rst_ni),
        .in_tag_i      (in_tag_i),
        .column_done_i (column_done_i),
        .write_i       (write_last_i),
        .write_row_i   (write_row_i),
        .write_time_i  (write_time_i),
        .number_i      (last_number_i),
        .link_i        (last_link_i),
        .link_from_i   (last_link_from_i),
        .seal_i        (last_seal_i),
        .leave_i       (leave_i && leave_last_i),
        .leave_tag_i   (leave_tag_i),
        .leave_number_i(leave_last_number_i),
        .close_o       (last_close),
        .close_tag_o   (last_close_tag),
        .run_valid_o   (last_run_valid_o),
        .run_o         (last_run_o),
        .run_tag_o     (last_run_tag_o),
        .run_ready_i   (last_run_ready_i),
        .single_o      (store_single_o[1]),
        .double_o      (store_double_o[1]),
        .seu_o         (last_seu)
    );

    assign store_double_tag_o[1] = last_close_tag;

    // The last-column scan clears its own bank, so its close is not needed outside
    logic last_unused;
    assign last_unused = last_close;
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
