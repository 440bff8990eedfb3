// Last-column run scan

module hsl_cluster_last_scan
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks   = NumSlots,
    localparam int unsigned BankWidth  = $clog2(NumBanks),
    parameter  int unsigned NumberWidth = LastFragWidth,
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
    input  logic [SlotWidth-1:0]                              in_tag_i,
    output logic                                              clear_o,
    output logic [BankWidth-1:0]                              clear_bank_o,
    output logic [SlotWidth-1:0]                              scan_tag_o,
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
  localparam int unsigned QueryBelow = 1;
  localparam int unsigned QueryFound = 2;

  // Control state, triplicated
  typedef struct packed {
    logic [SlotWidth-1:0] scan_tag;
    logic [RowWidth:0]    floor;
    logic                 loading;
    logic                 running;
    logic                 ending;
    logic                 run_valid;
    logic [RowWidth-1:0]  row;
    logic [RowWidth-1:0]  next;
    logic [RowWidth-1:0]  first;
  } last_ctrl_t;

  localparam last_ctrl_t LastCtrlReset = '{next: RowWidth'(1), default: '0};

  function automatic logic [TimeWidth-1:0] min_time(input logic [TimeWidth-1:0] a,
                                                    input logic [TimeWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  entry_t       [ NumBanks-1:0][NumRows-1:0] rows;
  last_ctrl_t                                last_ctrl_q;
  last_ctrl_t                                last_ctrl_d;
  cluster_run_t                              last_run_q;
  logic         [SlotWidth-1:0]              last_tag_q;
  logic         [TimeWidth-1:0]              last_time_q;
  logic         [BankWidth-1:0]              last_index;
  logic                                      found;
  logic         [ RowWidth-1:0]              found_row;
  logic         [   RowWidth:0]              found_next;
  logic                                      last_continues;
  logic                                      last_free;
  logic                                      all_swept;
  entry_t                                    here;
  entry_t                                    below;
  entry_t                                    found_entry;
  logic                                      below_present;
  number_t                                   here_root;
  number_t                                   below_root;
  number_t                                   found_root;
  logic                                      here_final;
  logic                                      below_final;
  logic                                      found_final;
  logic                                      last_seek;
  logic                                      last_load;
  logic                                      last_extend;
  logic                                      last_break;
  logic                                      last_close;

  assign rows = rows_i;

  hsl_tmr_reg #(
      .Width     ($bits(last_ctrl_t)),
      .ResetValue(LastCtrlReset)
  ) u_last_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (last_ctrl_d),
      .q_o       (last_ctrl_q),
      .mismatch_o(seu_o)
  );

  assign last_index = last_ctrl_q.scan_tag[BankWidth-1:0];
  assign all_swept  = (last_ctrl_q.scan_tag != in_tag_i);
  assign last_free  = !last_ctrl_q.run_valid || run_ready_i;

  // Find the next present row at or below the floor in every bank, then pick the bank.
  // Selecting the bank after the search keeps the wide bank select off the head of the path.
  logic   [NumBanks-1:0]               bank_found;
  logic   [NumBanks-1:0][RowWidth-1:0] bank_row;
  logic   [NumBanks-1:0][  RowWidth:0] bank_next_row;
  entry_t [NumBanks-1:0]               bank_here;
  entry_t [NumBanks-1:0]               bank_below;
  entry_t [NumBanks-1:0]               bank_entry;

  logic   [NumBanks-1:0][ NumRows-1:0] bank_present;
  logic   [NumBanks-1:0]               bank_below_present;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < NumRows; row++) begin
        bank_present[bank][row] = present_i[bank][row] &&
                                  (RowWidth + 1)'(row) >= last_ctrl_q.floor;
      end
      bank_here[bank]  = rows[bank][last_ctrl_q.row];
      bank_below[bank] = rows[bank][last_ctrl_q.next];
      bank_below_present[bank] = present_i[bank][last_ctrl_q.next];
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
    found = bank_found[last_index];
    found_row = bank_row[last_index];
    found_next = bank_next_row[last_index];
    here = bank_here[last_index];
    below = bank_below[last_index];
    found_entry = bank_entry[last_index];
    below_present = bank_below_present[last_index];
  end

  // Roots of the rows in view
  assign query_bank_o = last_index;
  assign query_number_o[QueryHere] = here.number;
  assign query_number_o[QueryBelow] = below.number;
  assign query_number_o[QueryFound] = found_entry.number;
  assign here_root = query_root_i[QueryHere];
  assign below_root = query_root_i[QueryBelow];
  assign found_root = query_root_i[QueryFound];
  assign here_final = query_final_i[QueryHere];
  assign below_final = query_final_i[QueryBelow];
  assign found_final = query_final_i[QueryFound];

  assign last_continues = (last_ctrl_q.row != '1) && below_present && below_final &&
                          below_root == here_root;

  // Scan actions of this cycle
  always_comb begin
    last_seek   = 1'b0;
    last_load   = 1'b0;
    last_extend = 1'b0;
    last_break  = 1'b0;
    last_close  = 1'b0;
    if (last_ctrl_q.ending) begin
      last_close = last_free;
    end else if (last_ctrl_q.loading) begin
      last_load = here_final;
    end else if (!last_ctrl_q.running) begin
      last_seek = 1'b1;
    end else if (last_continues) begin
      last_extend = 1'b1;
    end else begin
      last_break = last_free;
    end
  end

  // Next control state
  always_comb begin
    last_ctrl_d = last_ctrl_q;
    if (last_ctrl_q.run_valid && run_ready_i) last_ctrl_d.run_valid = 1'b0;
    if (last_close || last_break) last_ctrl_d.run_valid = 1'b1;
    if (last_seek || last_break) begin
      last_ctrl_d.running = found && found_final;
      last_ctrl_d.loading = found && !found_final;
      // The column ends only once the crossing has left the input
      last_ctrl_d.ending  = !found && all_swept;
      if (found) begin
        last_ctrl_d.floor = found_next;
        last_ctrl_d.row   = found_row;
        last_ctrl_d.next  = found_next[RowWidth-1:0];
        last_ctrl_d.first = found_row;
      end
    end
    if (last_load) begin
      last_ctrl_d.loading = 1'b0;
      last_ctrl_d.running = 1'b1;
      last_ctrl_d.first   = last_ctrl_q.row;
    end
    if (last_extend) begin
      last_ctrl_d.floor = {1'b0, last_ctrl_q.next} + 1'b1;
      last_ctrl_d.row   = last_ctrl_q.next;
      last_ctrl_d.next  = last_ctrl_q.next + 1'b1;
    end
    if (last_close) begin
      last_ctrl_d.ending = 1'b0;
      last_ctrl_d.floor = '0;
      last_ctrl_d.scan_tag = last_ctrl_q.scan_tag + 1'b1;
    end
  end

  // Run word and earliest time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_run_q  <= '0;
      last_tag_q  <= '0;
      last_time_q <= '0;
    end else begin
      if (last_close) begin
        last_run_q <= '{first: '0, last: '0, time_min: '0, eoc: 1'b1, frag: '0};
        last_tag_q <= last_ctrl_q.scan_tag;
      end
      if (last_break) begin
        last_run_q <= '{
            first: last_ctrl_q.first,
            last: last_ctrl_q.row,
            time_min: last_time_q,
            eoc: 1'b0,
            frag: RowWidth'(here_root)
        };
        last_tag_q <= last_ctrl_q.scan_tag;
      end
      if ((last_seek || last_break) && found) last_time_q <= found_entry.time_rel;
      if (last_load) last_time_q <= here.time_rel;
      if (last_extend) last_time_q <= min_time(last_time_q, below.time_rel);
    end
  end

  // Give each row that the scan enters the root of its fragment
  always_comb begin
    compress_o = 1'b0;
    compress_number_o = found_entry.number;
    compress_root_o = found_root;
    if (last_load) begin
      compress_o = 1'b1;
      compress_number_o = here.number;
      compress_root_o = here_root;
    end else if (last_extend) begin
      compress_o = 1'b1;
      compress_number_o = below.number;
      compress_root_o = below_root;
    end else if ((last_seek || last_break) && found && found_final) begin
      compress_o = 1'b1;
    end
  end

  assign clear_o = last_close;
  assign clear_bank_o = last_index;
  assign scan_tag_o = last_ctrl_q.scan_tag;
  assign run_valid_o = last_ctrl_q.run_valid;
  assign run_o = last_run_q;
  assign run_tag_o = last_tag_q;

  logic unused;
  assign unused = ^{here, found_entry};

  `HSL_ASSERT_NEVER(LastRunRowStillOpen, last_break && !here_final, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(LastRunKnown, run_valid_o, clk_i, rst_ni)

endmodule
