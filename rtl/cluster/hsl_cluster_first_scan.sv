// First-column run scan

module hsl_cluster_first_scan
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks   = NumSlots,
    localparam int unsigned BankWidth  = $clog2(NumBanks),
    parameter  int unsigned NumberWidth = FirstFragWidth,
    localparam int unsigned EntryWidth = TimeWidth + NumberWidth,
    localparam int unsigned RunWidth   = $bits(cluster_run_t)
) (
    input  logic                                              clk_i,
    input  logic [          2:0]                              rst_tmr_ni,
    input  logic                                              rst_ni,
    input  logic [ NumBanks-1:0][NumRows-1:0][EntryWidth-1:0] rows_i,
    input  logic [ NumBanks-1:0][NumRows-1:0]                 present_i,
    output logic [BankWidth-1:0]                              query_bank_o,
    output logic [          2:0][NumberWidth-1:0]             query_number_o,
    input  logic [          2:0][NumberWidth-1:0]             query_root_i,
    input  logic [          2:0]                              query_final_i,
    output logic                                              compress_o,
    output logic [NumberWidth-1:0]                            compress_number_o,
    output logic [NumberWidth-1:0]                            compress_root_o,
    input  logic [SlotWidth-1:0]                              scan_tag_i,
    input  logic                                              active_i,
    input  logic                                              started_i,
    input  logic                                              loading_i,
    input  logic                                              ending_i,
    output logic                                              close_o,
    output logic                                              load_o,
    output logic                                              advance_o,
    output logic                                              found_o,
    output logic                                              found_final_o,
    output logic                                              run_valid_o,
    output logic [ RunWidth-1:0]                              run_o,
    output logic [SlotWidth-1:0]                              run_tag_o,
    input  logic                                              run_ready_i,
    output logic                                              seu_o
);

  `include "hsl_assert.svh"

  typedef logic [NumberWidth-1:0] number_t;

  typedef struct packed {
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } entry_t;

  // Query ports of the stored numbers
  localparam int unsigned QueryHere = 0;
  localparam int unsigned QueryNext = 1;
  localparam int unsigned QueryFound = 2;

  // Scan position, triplicated
  typedef struct packed {
    logic                run_valid;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] next;
    logic [RowWidth-1:0] first;
  } scan_ctrl_t;

  localparam scan_ctrl_t ScanCtrlReset = '{next: RowWidth'(1), default: '0};

  function automatic logic [TimeWidth-1:0] min_time(input logic [TimeWidth-1:0] a,
                                                    input logic [TimeWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  entry_t       [ NumBanks-1:0][NumRows-1:0] rows;
  scan_ctrl_t                                scan_ctrl_q;
  scan_ctrl_t                                scan_ctrl_d;
  cluster_run_t                              run_q;
  logic         [SlotWidth-1:0]              run_tag_q;
  logic         [TimeWidth-1:0]              scan_time_q;
  logic         [BankWidth-1:0]              scan_index;
  logic                                      scan_free;
  logic                                      next_found;
  logic         [ RowWidth-1:0]              next_row;
  logic         [   RowWidth:0]              next_row_plus;
  logic                                      continues;
  entry_t                                    entry_here;
  entry_t                                    entry_next;
  entry_t                                    entry_found;
  logic                                      next_present;
  number_t                                   here_root;
  number_t                                   next_root;
  number_t                                   found_root;
  logic                                      here_final;
  logic                                      next_final;
  logic                                      found_final;
  logic                                      scan_seek;
  logic                                      scan_load;
  logic                                      scan_extend;
  logic                                      scan_break;
  logic                                      scan_close;

  hsl_tmr_reg #(
      .Width     ($bits(scan_ctrl_t)),
      .ResetValue(ScanCtrlReset)
  ) u_scan_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (scan_ctrl_d),
      .q_o       (scan_ctrl_q),
      .mismatch_o(seu_o)
  );

  assign rows       = rows_i;
  assign scan_index = scan_tag_i[BankWidth-1:0];
  assign scan_free  = !scan_ctrl_q.run_valid || run_ready_i;

  // Find the next present row below the scan position in every bank, then pick the bank.
  // Selecting the bank after the search keeps the wide bank select off the head of the path.
  logic   [NumBanks-1:0]               bank_found;
  logic   [NumBanks-1:0][RowWidth-1:0] bank_row;
  logic   [NumBanks-1:0][  RowWidth:0] bank_next_row;
  entry_t [NumBanks-1:0]               bank_here;
  entry_t [NumBanks-1:0]               bank_next;
  entry_t [NumBanks-1:0]               bank_entry;

  logic   [NumBanks-1:0][ NumRows-1:0] bank_present;
  logic   [NumBanks-1:0]               bank_next_present;

  always_comb begin
    logic searching;
    searching = !started_i && !loading_i;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < NumRows; row++) begin
        bank_present[bank][row] = present_i[bank][row] &&
                                  (searching || RowWidth'(row) > scan_ctrl_q.row);
      end
      bank_here[bank] = rows[bank][scan_ctrl_q.row];
      bank_next[bank] = rows[bank][scan_ctrl_q.next];
      bank_next_present[bank] = present_i[bank][scan_ctrl_q.next];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_pick
    hsl_cluster_row_pick #(
        .EntryWidth($bits(entry_t))
    ) u_pick (
        .present_i(bank_present[bank]),
        .entries_i(rows_i[bank]),
        .found_o  (bank_found[bank]),
        .row_o    (bank_row[bank]),
        .next_o   (bank_next_row[bank]),
        .entry_o  (bank_entry[bank])
    );
  end

  always_comb begin
    next_found = bank_found[scan_index];
    next_row = bank_row[scan_index];
    next_row_plus = bank_next_row[scan_index];
    entry_here = bank_here[scan_index];
    entry_next = bank_next[scan_index];
    entry_found = bank_entry[scan_index];
    next_present = bank_next_present[scan_index];
  end

  // Roots of the rows in view
  assign query_bank_o = scan_index;
  assign query_number_o[QueryHere] = entry_here.number;
  assign query_number_o[QueryNext] = entry_next.number;
  assign query_number_o[QueryFound] = entry_found.number;
  assign here_root = query_root_i[QueryHere];
  assign next_root = query_root_i[QueryNext];
  assign found_root = query_root_i[QueryFound];
  assign here_final = query_final_i[QueryHere];
  assign next_final = query_final_i[QueryNext];
  assign found_final = query_final_i[QueryFound];

  // A row whose fragment is still open belongs to another fragment than the closed one above it
  assign continues = (scan_ctrl_q.row != '1) && next_present && next_final &&
                     next_root == here_root;

  // Scan actions of this cycle
  always_comb begin
    scan_seek   = 1'b0;
    scan_load   = 1'b0;
    scan_extend = 1'b0;
    scan_break  = 1'b0;
    scan_close  = 1'b0;
    if (active_i) begin
      if (ending_i) begin
        scan_close = scan_free;
      end else if (loading_i) begin
        scan_load = here_final;
      end else if (!started_i) begin
        scan_seek = 1'b1;
      end else if (continues) begin
        scan_extend = 1'b1;
      end else begin
        scan_break = scan_free;
      end
    end
  end

  // Next scan position
  always_comb begin
    scan_ctrl_d = scan_ctrl_q;
    if (scan_ctrl_q.run_valid && run_ready_i) scan_ctrl_d.run_valid = 1'b0;
    if (scan_close || scan_break) scan_ctrl_d.run_valid = 1'b1;
    if ((scan_seek || scan_break) && next_found) begin
      scan_ctrl_d.row   = next_row;
      scan_ctrl_d.next  = next_row_plus[RowWidth-1:0];
      scan_ctrl_d.first = next_row;
    end
    if (scan_load) scan_ctrl_d.first = scan_ctrl_q.row;
    if (scan_extend) begin
      scan_ctrl_d.row  = scan_ctrl_q.next;
      scan_ctrl_d.next = scan_ctrl_q.next + 1'b1;
    end
  end

  // Run word and earliest time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      run_tag_q   <= '0;
      scan_time_q <= '0;
    end else begin
      if (scan_close) begin
        run_q     <= '{first: '0, last: '0, time_min: '0, eoc: 1'b1, frag: '0};
        run_tag_q <= scan_tag_i;
      end
      if (scan_break) begin
        run_q <= '{
            first: scan_ctrl_q.first,
            last: scan_ctrl_q.row,
            time_min: scan_time_q,
            eoc: 1'b0,
            frag: RowWidth'(here_root)
        };
        run_tag_q <= scan_tag_i;
      end
      if ((scan_seek || scan_break) && next_found) scan_time_q <= entry_found.time_rel;
      if (scan_load) scan_time_q <= entry_here.time_rel;
      if (scan_extend) scan_time_q <= min_time(scan_time_q, entry_next.time_rel);
    end
  end

  assign close_o = scan_close;
  assign load_o = scan_load;
  assign advance_o = scan_seek || scan_break;
  assign found_o = next_found;
  assign found_final_o = found_final;

  // Give each row that the scan enters the root of its fragment
  always_comb begin
    compress_o = 1'b0;
    compress_number_o = entry_found.number;
    compress_root_o = found_root;
    if (scan_load) begin
      compress_o = 1'b1;
      compress_number_o = entry_here.number;
      compress_root_o = here_root;
    end else if (scan_extend) begin
      compress_o = 1'b1;
      compress_number_o = entry_next.number;
      compress_root_o = next_root;
    end else if ((scan_seek || scan_break) && next_found && found_final) begin
      compress_o = 1'b1;
    end
  end
  assign run_valid_o = scan_ctrl_q.run_valid;
  assign run_o = run_q;
  assign run_tag_o = run_tag_q;

  logic unused;
  assign unused = ^{entry_here, entry_next, entry_found, next_row_plus[RowWidth]};

  `HSL_ASSERT_NEVER(RunRowStillOpen, scan_break && !here_final, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(RunKnown, run_valid_o, clk_i, rst_ni)

endmodule
