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
    // Column of the last hit written in this crossing
    input  logic                                     written_started_i,
    input  logic [LocalColWidth-1:0]                 written_col_i,
    // Hit one ahead, in the translate stage
    input  logic                                     ahead_valid_i,
    input  logic                                     ahead_last_i,
    input  logic [LocalColWidth-1:0]                 ahead_x_i,
    input  logic [     RowWidth-1:0]                 ahead_y_i,
    input  logic [    TimeWidth-1:0]                 ahead_time_i,
    // Hit two ahead, in the label stage, which writes its row
    input  logic                                     write_valid_i,
    input  logic                                     write_last_i,
    input  logic                                     write_same_column_i,
    input  logic                                     write_next_column_i,
    input  logic [LocalColWidth-1:0]                 write_x_i,
    input  logic [     RowWidth-1:0]                 write_y_i,
    input  logic [    TimeWidth-1:0]                 write_time_i,
    input  logic                                     write_overflow_i,
    input  logic [   LabelWidth-1:0]                 write_label_i,
    // Neighbour slots of the hit being read
    output logic [NumNeighbours-1:0]                 stored_valid_o,
    output logic [NumNeighbours-1:0][LabelWidth-1:0] stored_label_o,
    output logic [NumNeighbours-1:0]                 ahead_o,
    output logic [NumNeighbours-1:0]                 written_o
);

  `include "hsl_assert.svh"

  typedef logic [LabelWidth-1:0] label_t;

  typedef struct packed {
    logic                 parity;
    logic [TimeWidth-1:0] time_rel;
    label_t               label;
  } line_entry_t;

  typedef struct packed {
    logic                     valid;
    logic [LocalColWidth-1:0] writer_col;
    logic [RowWidth-1:0]      row;
    logic [TimeWidth-1:0]     time_rel;
    label_t                   label;
  } replaced_t;

  function automatic logic in_window(input logic [TimeWidth-1:0] value,
                                     input logic [TimeWidth-1:0] low,
                                     input logic [TimeWidth-1:0] high);
    return (value >= low) && (value <= high);
  endfunction

  // Rows, one valid plane per column parity, and the row that the last write replaced
  line_entry_t [NumRows-1:0] line_q;
  logic [1:0][NumRows-1:0] plane_q;
  replaced_t over_q;

  // Neighbour read
  always_comb begin
    line_entry_t row_minus;
    line_entry_t row_same;
    line_entry_t row_plus;
    logic prev_parity;
    logic here_parity;
    logic prev_trusted;
    logic here_trusted;
    logic has_prev;
    logic rows_current;
    logic ahead_ok;
    logic write_ok;
    logic minus_prev;
    logic minus_here;
    logic same_prev;
    logic plus_prev;
    logic over_prev;
    logic minus_in;
    logic same_in;
    logic plus_in;
    logic over_in;
    logic ahead_in;
    logic write_in;
    logic [NumNeighbours-1:0] row_valid;
    logic [NumNeighbours-1:0] row_in;
    logic [NumNeighbours-1:0][LabelWidth-1:0] row_label;
    logic [NumNeighbours-1:0] ahead_at;
    logic [NumNeighbours-1:0] write_at;

    row_minus = line_q[y_minus_i];
    row_same = line_q[y_i];
    row_plus = line_q[y_plus_i];
    has_prev = (x_i != '0);
    here_parity = x_i[0];
    prev_parity = x_minus_i[0];

    // A plane is cleared on the write side when its column starts, which can lag this read by two
    // hits. Until the last hit written is in this column or the one before, a column start is still
    // pending and the plane of the previous column may hold a row from three columns back.
    prev_trusted = written_started_i && (written_col_i == x_minus_i || written_col_i == x_i);
    here_trusted = written_started_i && written_col_i == x_i;

    // A crossing end ahead of this hit separates it from the rows and from every hit beyond the end
    rows_current = !ahead_last_i && !write_last_i;
    ahead_ok = ahead_valid_i && !ahead_last_i;
    write_ok = write_valid_i && rows_current;

    // Column and window tests of every source side by side
    minus_prev = prev_trusted && plane_q[prev_parity][y_minus_i] && row_minus.parity == prev_parity;
    minus_here = here_trusted && plane_q[here_parity][y_minus_i] && row_minus.parity == here_parity;
    same_prev = prev_trusted && plane_q[prev_parity][y_i] && row_same.parity == prev_parity;
    plus_prev = prev_trusted && plane_q[prev_parity][y_plus_i] && row_plus.parity == prev_parity;
    over_prev = over_q.valid && over_q.row == y_minus_i && over_q.writer_col == x_i;
    minus_in = in_window(row_minus.time_rel, low_i, high_i);
    same_in = in_window(row_same.time_rel, low_i, high_i);
    plus_in = in_window(row_plus.time_rel, low_i, high_i);
    over_in = in_window(over_q.time_rel, low_i, high_i);
    ahead_in = in_window(ahead_time_i, low_i, high_i);
    write_in = in_window(write_time_i, low_i, high_i);

    // Neighbours 0 to 2 in the previous column, 3 just above in this column
    row_valid = '0;
    row_in = '0;
    row_label = '0;
    if (has_prev && has_minus_i) begin
      if (minus_prev) begin
        row_valid[0] = 1'b1;
        row_in[0] = minus_in;
        row_label[0] = row_minus.label;
      end else if (over_prev) begin
        row_valid[0] = 1'b1;
        row_in[0] = over_in;
        row_label[0] = over_q.label;
      end
    end
    if (has_prev && same_prev) begin
      row_valid[1] = 1'b1;
      row_in[1] = same_in;
      row_label[1] = row_same.label;
    end
    if (has_prev && has_plus_i && plus_prev) begin
      row_valid[2] = 1'b1;
      row_in[2] = plus_in;
      row_label[2] = row_plus.label;
    end
    if (has_minus_i && minus_here) begin
      row_valid[3] = 1'b1;
      row_in[3] = minus_in;
      row_label[3] = row_minus.label;
    end

    // Hits whose rows are not written yet
    ahead_at[0] = ahead_ok && has_prev && has_minus_i && ahead_x_i == x_minus_i &&
        ahead_y_i == y_minus_i;
    ahead_at[1] = ahead_ok && has_prev && ahead_x_i == x_minus_i && ahead_y_i == y_i;
    ahead_at[2] = ahead_ok && has_prev && has_plus_i && ahead_x_i == x_minus_i &&
        ahead_y_i == y_plus_i;
    ahead_at[3] = ahead_ok && has_minus_i && ahead_x_i == x_i && ahead_y_i == y_minus_i;
    write_at[0] = write_ok && has_prev && has_minus_i && write_x_i == x_minus_i &&
        write_y_i == y_minus_i;
    write_at[1] = write_ok && has_prev && write_x_i == x_minus_i && write_y_i == y_i;
    write_at[2] = write_ok && has_prev && has_plus_i && write_x_i == x_minus_i &&
        write_y_i == y_plus_i;
    write_at[3] = write_ok && has_minus_i && write_x_i == x_i && write_y_i == y_minus_i;

    for (int k = 0; k < NumNeighbours; k++) begin
      ahead_o[k] = ahead_at[k] && ahead_in;
      written_o[k] = !ahead_at[k] && write_at[k] && write_in;
      stored_valid_o[k] = !ahead_at[k] && !write_at[k] && rows_current && row_valid[k] && row_in[k];
      stored_label_o[k] = row_label[k];
    end
  end

  // The replaced row counts for the next hit of the writer's column only if it held the column
  // before, which a skipped column rules out
  logic write_parity;
  logic replaced_current;

  assign write_parity = write_x_i[0];
  assign replaced_current = (write_same_column_i || write_next_column_i) &&
      plane_q[!write_parity][write_y_i] && line_q[write_y_i].parity == !write_parity;

  // Rows are written once per hit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      over_q <= '0;
    end else if (write_valid_i && !write_last_i) begin
      line_q[write_y_i] <= '{parity: write_parity, time_rel: write_time_i, label: write_label_i};
      over_q <= '{
          valid: replaced_current,
          writer_col: write_x_i,
          row: write_y_i,
          time_rel: line_q[write_y_i].time_rel,
          label: line_q[write_y_i].label
      };
    end else if (write_last_i) begin
      over_q.valid <= 1'b0;
    end
  end

  // Clear a plane when its column starts, both after a skipped column and at the crossing end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_q <= '0;
    end else if (write_last_i) begin
      plane_q <= '0;
    end else if (write_valid_i) begin
      logic [1:0][NumRows-1:0] plane_next;
      plane_next = plane_q;
      if (!write_same_column_i) plane_next[write_parity] = '0;
      if (!write_same_column_i && !write_next_column_i) plane_next[!write_parity] = '0;
      plane_next[write_parity][write_y_i] = !write_overflow_i;
      plane_q <= plane_next;
    end
  end

  `HSL_ASSERT_NEVER(SlotFromTwoSources, (ahead_o & written_o) != '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(AheadWithoutHit, |ahead_o && !ahead_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(WrittenWithoutHit, |written_o && !write_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      WrittenOutsideColumn,
      write_valid_i && written_started_i && write_same_column_i && write_x_i != written_col_i,
      clk_i, rst_ni)

endmodule
