// Edge-column row store

module hsl_cluster_edge_rows
  import hsl_pkg::*;
#(
    parameter int unsigned NumBanks = NumSlots,
    parameter int unsigned LabelWidth = 7,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned BankWidth = $clog2(NumBanks),
    localparam int unsigned FragWidth = RowWidth,
    localparam int unsigned EntryWidth = 2 + TimeWidth + FragWidth
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic [NumNeighbours-1:0]                                 absorbed_i,
    input  logic [NumNeighbours-1:0]                                 inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0]                 raw_labels_i,
    input  logic [   LabelWidth-1:0]                                 previous_i,
    input  logic [   LabelWidth-1:0]                                 survivor_i,
    input  logic [    BankWidth-1:0]                                 in_bank_i,
    input  logic                                                     write_i,
    input  logic [     RowWidth-1:0]                                 write_row_i,
    input  logic [    TimeWidth-1:0]                                 write_time_i,
    input  logic [   LabelWidth-1:0]                                 write_label_i,
    input  logic                                                     finalize_i,
    input  logic [    BankWidth-1:0]                                 finalize_bank_i,
    input  logic [   LabelWidth-1:0]                                 finalize_label_i,
    input  logic [    FragWidth-1:0]                                 frag_i,
    input  logic                                                     clear_i,
    input  logic [    BankWidth-1:0]                                 clear_bank_i,
    output logic [     NumBanks-1:0][   NumRows-1:0][EntryWidth-1:0] rows_o
);

  `include "hsl_assert.svh"

  typedef struct packed {
    logic                 present;
    logic                 final_label;
    logic [TimeWidth-1:0] time_rel;
    logic [FragWidth-1:0] label;
  } entry_t;

  function automatic logic merged_away(input logic [LabelWidth-1:0] label);
    logic is_previous;
    logic result;
    is_previous = (label == previous_i);
    result = 1'b0;
    for (int k = 0; k < NumNeighbours; k++) begin
      if (absorbed_i[k] && (inset_i[k] ? is_previous : label == raw_labels_i[k])) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  entry_t [NumBanks-1:0][NumRows-1:0] rows_q;

  // Write, relabel, finalize and clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int row = 0; row < NumRows; row++) rows_q[bank][row] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int row = 0; row < NumRows; row++) begin
          entry_t entry;
          logic   finalize;
          entry = rows_q[bank][row];
          // An absorbed label is still open, so it is never the label that leaves
          finalize = !entry.final_label && finalize_i && bank == int'(finalize_bank_i) &&
                     entry.label == FragWidth'(finalize_label_i);
          if (!entry.final_label && bank == int'(in_bank_i) &&
              entry.label[FragWidth-1:LabelWidth] == '0 &&
              merged_away(
                  entry.label[LabelWidth-1:0]
              )) begin
            entry.label = FragWidth'(survivor_i);
          end
          if (finalize) begin
            entry.label = frag_i;
            entry.final_label = 1'b1;
          end
          if (clear_i && bank == int'(clear_bank_i)) begin
            entry.present = 1'b0;
          end
          rows_q[bank][row] <= entry;
        end
      end
      if (write_i) begin
        rows_q[in_bank_i][write_row_i] <= '{
            present: 1'b1,
            final_label: 1'b0,
            time_rel: write_time_i,
            label: FragWidth'(write_label_i)
        };
      end
    end
  end

  assign rows_o = rows_q;

  `HSL_ASSERT_KNOWN(WriteKnown, write_i, clk_i, rst_ni)

endmodule
