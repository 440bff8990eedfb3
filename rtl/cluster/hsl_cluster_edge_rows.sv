// Edge-column rows and fragment links

module hsl_cluster_edge_rows
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks    = NumSlots,
    parameter  int unsigned NumNumbers  = NumRows,
    parameter  int unsigned NumLinks    = 4,
    parameter  int unsigned NumQueries  = 3,
    localparam int unsigned BankWidth   = $clog2(NumBanks),
    localparam int unsigned NumberWidth = $clog2(NumNumbers),
    localparam int unsigned EntryWidth  = TimeWidth + NumberWidth
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Row of a hit, written once
    input  logic                                                   write_i,
    input  logic [ BankWidth-1:0]                                  write_bank_i,
    input  logic [  RowWidth-1:0]                                  write_row_i,
    input  logic [ TimeWidth-1:0]                                  write_time_i,
    input  logic [NumberWidth-1:0]                                 write_number_i,
    // Numbers joined by a merge
    input  logic [  NumLinks-1:0]                                  link_i,
    input  logic [  NumLinks-1:0][NumberWidth-1:0]                 link_from_i,
    input  logic [NumberWidth-1:0]                                 link_to_i,
    // Number of a fragment that leaves
    input  logic                                                   leave_i,
    input  logic [ BankWidth-1:0]                                  leave_bank_i,
    input  logic [NumberWidth-1:0]                                 leave_number_i,
    // Root found by the scan
    input  logic                                                   compress_i,
    input  logic [ BankWidth-1:0]                                  compress_bank_i,
    input  logic [NumberWidth-1:0]                                 compress_number_i,
    input  logic [NumberWidth-1:0]                                 compress_root_i,
    input  logic                                                   clear_i,
    input  logic [ BankWidth-1:0]                                  clear_bank_i,
    // Root and final flag of a stored number
    input  logic [ BankWidth-1:0]                                  query_bank_i,
    input  logic [NumQueries-1:0][NumberWidth-1:0]                 query_number_i,
    output logic [NumQueries-1:0][NumberWidth-1:0]                 query_root_o,
    output logic [NumQueries-1:0]                                  query_final_o,
    output logic [  NumBanks-1:0][    NumRows-1:0][EntryWidth-1:0] rows_o,
    output logic [  NumBanks-1:0][    NumRows-1:0]                 present_o
);

  `include "hsl_assert.svh"

  typedef logic [NumberWidth-1:0] number_t;

  typedef struct packed {
    logic [TimeWidth-1:0] time_rel;
    number_t              number;
  } entry_t;

  entry_t  [NumBanks-1:0][   NumRows-1:0] rows_q;
  logic    [NumBanks-1:0][   NumRows-1:0] present_q;
  number_t [NumBanks-1:0][NumNumbers-1:0] parent_q;
  logic    [NumBanks-1:0][NumNumbers-1:0] linked_q;
  logic    [NumBanks-1:0][NumNumbers-1:0] left_q;

  // Rows and links hold no state of their own: the present and linked masks say which are valid
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      rows_q[write_bank_i][write_row_i] <= '{time_rel: write_time_i, number: write_number_i};
    end
    for (int k = 0; k < NumLinks; k++) begin
      if (link_i[k]) parent_q[write_bank_i][link_from_i[k]] <= link_to_i;
    end
    if (compress_i) parent_q[compress_bank_i][compress_number_i] <= compress_root_i;
  end

  // Masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      linked_q  <= '0;
      left_q    <= '0;
    end else begin
      if (clear_i) begin
        present_q[clear_bank_i] <= '0;
        linked_q[clear_bank_i]  <= '0;
        left_q[clear_bank_i]    <= '0;
      end
      if (write_i) present_q[write_bank_i][write_row_i] <= 1'b1;
      for (int k = 0; k < NumLinks; k++) begin
        if (link_i[k]) linked_q[write_bank_i][link_from_i[k]] <= 1'b1;
      end
      if (compress_i) linked_q[compress_bank_i][compress_number_i] <= 1'b1;
      if (leave_i) left_q[leave_bank_i][leave_number_i] <= 1'b1;
    end
  end

  // Two steps of links reach the root. The scan has rewritten every number that it passed with
  // its root, and a link always points to a smaller number, whose first row lies above.
  function automatic number_t step(input logic [BankWidth-1:0] bank, input number_t number);
    return linked_q[bank][number] ? parent_q[bank][number] : number;
  endfunction

  always_comb begin
    for (int query = 0; query < NumQueries; query++) begin
      query_root_o[query]  = step(query_bank_i, step(query_bank_i, query_number_i[query]));
      query_final_o[query] = left_q[query_bank_i][query_root_o[query]];
    end
  end

  assign rows_o    = rows_q;
  assign present_o = present_q;

  logic links_down;

  always_comb begin
    links_down = 1'b1;
    for (int k = 0; k < NumLinks; k++) begin
      if (link_i[k] && link_from_i[k] <= link_to_i) links_down = 1'b0;
    end
  end

  `HSL_ASSERT_KNOWN(WriteKnown, {write_i, link_i, leave_i, compress_i, clear_i}, clk_i, rst_ni)
  `HSL_ASSERT(LinksDown, links_down, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LinkAfterLeave, (|link_i) && left_q[write_bank_i][link_to_i], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LeaveTwice, leave_i && left_q[leave_bank_i][leave_number_i], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CompressOpen, compress_i && !left_q[compress_bank_i][compress_root_i], clk_i,
                    rst_ni)

endmodule
