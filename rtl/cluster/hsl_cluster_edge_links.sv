// Fragment links of one edge column

module hsl_cluster_edge_links
  import hsl_pkg::*;
#(
    parameter  int unsigned NumBanks    = NumSlots,
    parameter  int unsigned NumNumbers  = NumRows,
    parameter  int unsigned NumLinks    = 4,
    localparam int unsigned BankWidth   = $clog2(NumBanks),
    localparam int unsigned NumberWidth = $clog2(NumNumbers)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Numbers joined by a merge
    input  logic [   NumLinks-1:0]                  link_i,
    input  logic [  BankWidth-1:0]                  link_bank_i,
    input  logic [   NumLinks-1:0][NumberWidth-1:0] link_from_i,
    input  logic [NumberWidth-1:0]                  link_to_i,
    // Number of a fragment that leaves
    input  logic                                    leave_i,
    input  logic [  BankWidth-1:0]                  leave_bank_i,
    input  logic [NumberWidth-1:0]                  leave_number_i,
    // Root found by the scan
    input  logic                                    compress_i,
    input  logic [NumberWidth-1:0]                  compress_number_i,
    input  logic [NumberWidth-1:0]                  compress_root_i,
    input  logic                                    clear_i,
    // First step of the numbers at the queue head and in the look-up stage of the scanned bank
    input  logic [  BankWidth-1:0]                  query_bank_i,
    input  logic [NumberWidth-1:0]                  head_number_i,
    output logic [NumberWidth-1:0]                  head_step_o,
    input  logic [NumberWidth-1:0]                  hold_number_i,
    output logic [NumberWidth-1:0]                  hold_step_o,
    // Second step, the root, and whether it has left
    input  logic [NumberWidth-1:0]                  step_i,
    output logic [NumberWidth-1:0]                  root_o,
    output logic                                    final_o
);

  `include "hsl_assert.svh"

  typedef logic [NumberWidth-1:0] number_t;

  number_t [NumBanks-1:0][NumNumbers-1:0] parent_q;
  logic    [NumBanks-1:0][NumNumbers-1:0] linked_q;
  logic    [NumBanks-1:0][NumNumbers-1:0] left_q;

  // Register the links of a merge, so that the write decode starts from flops. A link that lands a
  // cycle late can only hide a number that has not left, which the look-up already waits on.
  typedef struct packed {
    logic [NumLinks-1:0]                  valid;
    logic [BankWidth-1:0]                 bank;
    logic [NumLinks-1:0][NumberWidth-1:0] source;
    number_t                              target;
  } link_t;

  link_t link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
    end else begin
      // Drop a link that meets the clear of its bank, as if it had been written before the clear
      link_q <= '{
          valid: link_i & ~{NumLinks{clear_i && link_bank_i == query_bank_i}},
          bank: link_bank_i,
          source: link_from_i,
          target: link_to_i
      };
    end
  end

  // Links hold no state of their own: the linked mask says which are valid
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumLinks; k++) begin
      if (link_q.valid[k]) parent_q[link_q.bank][link_q.source[k]] <= link_q.target;
    end
    if (compress_i) parent_q[query_bank_i][compress_number_i] <= compress_root_i;
  end

  // Masks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= '0;
      left_q   <= '0;
    end else begin
      for (int k = 0; k < NumLinks; k++) begin
        if (link_q.valid[k]) linked_q[link_q.bank][link_q.source[k]] <= 1'b1;
      end
      if (compress_i) linked_q[query_bank_i][compress_number_i] <= 1'b1;
      if (leave_i) left_q[leave_bank_i][leave_number_i] <= 1'b1;

      // Clear last, so that a late event of the closing crossing leaves no mark in its bank
      if (clear_i) begin
        linked_q[query_bank_i] <= '0;
        left_q[query_bank_i]   <= '0;
      end
    end
  end

  // One step follows the link of a linked number
  function automatic number_t step(input number_t [NumNumbers-1:0] parent,
                                   input logic [NumNumbers-1:0] linked, input number_t number);
    return linked[number] ? parent[number] : number;
  endfunction

  number_t [NumNumbers-1:0] bank_parent;
  logic    [NumNumbers-1:0] bank_linked;
  logic    [NumNumbers-1:0] bank_left;

  assign bank_parent = parent_q[query_bank_i];
  assign bank_linked = linked_q[query_bank_i];
  assign bank_left   = left_q[query_bank_i];

  // Two steps of links reach the root. The scan has written the root into the link of every number
  // whose first row it passed, and a link always points to a smaller number, whose first row lies above.
  assign head_step_o = step(bank_parent, bank_linked, head_number_i);
  assign hold_step_o = step(bank_parent, bank_linked, hold_number_i);
  assign root_o      = step(bank_parent, bank_linked, step_i);
  assign final_o     = bank_left[root_o];

  logic links_down;

  always_comb begin
    links_down = 1'b1;
    for (int k = 0; k < NumLinks; k++) begin
      if (link_i[k] && link_from_i[k] <= link_to_i) links_down = 1'b0;
    end
  end

  `HSL_ASSERT_KNOWN(LinksKnown, {link_i, leave_i, compress_i, clear_i}, clk_i, rst_ni)
  `HSL_ASSERT(LinksDown, links_down, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LinkAfterLeave, (|link_i) && left_q[link_bank_i][link_to_i], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LeaveTwice, leave_i && left_q[leave_bank_i][leave_number_i], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CompressOpen, compress_i && !left_q[query_bank_i][compress_root_i], clk_i,
                    rst_ni)

endmodule
