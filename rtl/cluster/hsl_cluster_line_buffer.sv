// Clusterer line buffer

module hsl_cluster_line_buffer
  import hsl_pkg::*;
#(
    parameter int unsigned LabelWidth = 7,
    parameter int unsigned NumNeighbours = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Position of the hit being read
    input  logic [LocalColWidth-1:0]                 x_i,
    input  logic [LocalColWidth-1:0]                 x_minus_i,
    input  logic [     RowWidth-1:0]                 y_i,
    input  logic [     RowWidth-1:0]                 y_minus_i,
    input  logic [     RowWidth-1:0]                 y_plus_i,
    input  logic                                     has_minus_i,
    input  logic                                     has_plus_i,
    input  logic [    TimeWidth-1:0]                 low_i,
    input  logic [    TimeWidth-1:0]                 high_i,
    // Hit being labelled
    input  logic                                     label_valid_i,
    input  logic                                     label_last_i,
    input  logic [LocalColWidth-1:0]                 label_x_i,
    input  logic [     RowWidth-1:0]                 label_y_i,
    input  logic [    TimeWidth-1:0]                 label_time_i,
    input  logic                                     label_overflow_i,
    input  logic [   LabelWidth-1:0]                 label_i,
    // Merges of the labelled hit
    input  logic [NumNeighbours-1:0]                 absorbed_i,
    input  logic [NumNeighbours-1:0]                 inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] raw_labels_i,
    input  logic [   LabelWidth-1:0]                 previous_i,
    // Neighbour slots of the hit being read
    output logic [NumNeighbours-1:0]                 neighbour_valid_o,
    output logic [NumNeighbours-1:0]                 neighbour_forward_o,
    output logic [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label_o
);

  `include "hsl_assert.svh"

  typedef logic [LabelWidth-1:0] label_t;

  typedef struct packed {
    logic                     valid;
    logic [LocalColWidth-1:0] col;
    logic [TimeWidth-1:0]     time_rel;
    label_t                   label;
  } line_entry_t;

  function automatic logic in_window(input logic [TimeWidth-1:0] value,
                                     input logic [TimeWidth-1:0] low,
                                     input logic [TimeWidth-1:0] high);
    return (value >= low) && (value <= high);
  endfunction

  function automatic line_entry_t relabel(input line_entry_t entry);
    line_entry_t result;
    logic        is_previous;
    result = entry;
    is_previous = (entry.label == previous_i);
    for (int k = 0; k < NumNeighbours; k++) begin
      if (absorbed_i[k] && (inset_i[k] ? is_previous : entry.label == raw_labels_i[k])) begin
        result.label = label_i;
      end
    end
    return result;
  endfunction

  line_entry_t [ NumRows-1:0] line_q;
  line_entry_t                over_q;
  logic        [RowWidth-1:0] over_row_q;

  // Neighbour read
  always_comb begin
    line_entry_t row_minus;
    line_entry_t row_same;
    line_entry_t row_plus;
    logic has_prev;
    logic fwd_ok;
    logic minus_prev;
    logic minus_here;
    logic same_prev;
    logic plus_prev;
    logic over_prev;
    logic minus_in;
    logic same_in;
    logic plus_in;
    logic over_in;
    logic fwd_in;
    logic [NumNeighbours-1:0] cand_valid;
    logic [NumNeighbours-1:0] cand_in;
    logic [NumNeighbours-1:0][LabelWidth-1:0] cand_label;
    logic [NumNeighbours-1:0] fwd_at;

    row_minus = line_q[y_minus_i];
    row_same = line_q[y_i];
    row_plus = line_q[y_plus_i];
    has_prev = (x_i != '0);

    // Column and window tests of every source side by side
    minus_prev = row_minus.valid && row_minus.col == x_minus_i;
    minus_here = row_minus.valid && row_minus.col == x_i;
    same_prev = row_same.valid && row_same.col == x_minus_i;
    plus_prev = row_plus.valid && row_plus.col == x_minus_i;
    over_prev = over_q.valid && over_row_q == y_minus_i && over_q.col == x_minus_i;
    minus_in = in_window(row_minus.time_rel, low_i, high_i);
    same_in = in_window(row_same.time_rel, low_i, high_i);
    plus_in = in_window(row_plus.time_rel, low_i, high_i);
    over_in = in_window(over_q.time_rel, low_i, high_i);
    fwd_in = in_window(label_time_i, low_i, high_i);

    // Neighbours 0 to 2 in the previous column, 3 just above in this column
    cand_valid = '0;
    cand_in = '0;
    cand_label = '0;
    if (has_prev && has_minus_i) begin
      if (minus_prev) begin
        cand_valid[0] = 1'b1;
        cand_in[0] = minus_in;
        cand_label[0] = row_minus.label;
      end else if (over_prev) begin
        cand_valid[0] = 1'b1;
        cand_in[0] = over_in;
        cand_label[0] = over_q.label;
      end
    end
    if (has_prev && same_prev) begin
      cand_valid[1] = 1'b1;
      cand_in[1] = same_in;
      cand_label[1] = row_same.label;
    end
    if (has_prev && has_plus_i && plus_prev) begin
      cand_valid[2] = 1'b1;
      cand_in[2] = plus_in;
      cand_label[2] = row_plus.label;
    end
    if (has_minus_i && minus_here) begin
      cand_valid[3] = 1'b1;
      cand_in[3] = minus_in;
      cand_label[3] = row_minus.label;
    end

    // Forward the hit now being labelled
    fwd_ok = label_valid_i && !label_last_i;
    fwd_at[0] = fwd_ok && has_prev && has_minus_i && label_x_i == x_minus_i &&
                label_y_i == y_minus_i;
    fwd_at[1] = fwd_ok && has_prev && label_x_i == x_minus_i && label_y_i == y_i;
    fwd_at[2] = fwd_ok && has_prev && has_plus_i && label_x_i == x_minus_i && label_y_i == y_plus_i;
    fwd_at[3] = fwd_ok && has_minus_i && label_x_i == x_i && label_y_i == y_minus_i;

    for (int k = 0; k < NumNeighbours; k++) begin
      if (fwd_at[k]) begin
        neighbour_valid_o[k]   = fwd_in;
        neighbour_forward_o[k] = fwd_in;
        neighbour_label_o[k]   = '0;
      end else begin
        neighbour_valid_o[k]   = cand_valid[k] && cand_in[k];
        neighbour_forward_o[k] = 1'b0;
        neighbour_label_o[k]   = cand_label[k];
      end
      // A crossing end in the labelling stage clears the line buffer behind this read
      if (label_last_i) begin
        neighbour_valid_o[k]   = 1'b0;
        neighbour_forward_o[k] = 1'b0;
      end
    end
  end

  // Write and relabel on merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      over_q <= '0;
      over_row_q <= '0;
    end else if (label_last_i) begin
      for (int row = 0; row < NumRows; row++) line_q[row].valid <= 1'b0;
      over_q.valid <= 1'b0;
    end else begin
      for (int row = 0; row < NumRows; row++) begin
        line_q[row] <= relabel(line_q[row]);
      end
      over_q <= relabel(over_q);
      if (label_valid_i) begin
        line_q[label_y_i] <= '{
            valid: !label_overflow_i,
            col: label_x_i,
            time_rel: label_time_i,
            label: label_i
        };
        over_q <= relabel(line_q[label_y_i]);
        over_row_q <= label_y_i;
      end
    end
  end

  `HSL_ASSERT_NEVER(ForwardWithoutHit, |neighbour_forward_o && !label_valid_i, clk_i, rst_ni)

endmodule
