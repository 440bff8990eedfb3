// Open-cluster records

module hsl_cluster_records
  import hsl_pkg::*;
#(
    parameter int unsigned Bus = 0,
    parameter int unsigned NumEntries = OpenClusterEntries + 2,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth = $clog2(NumEntries),
    localparam int unsigned RawWidth = $bits(cluster_raw_t)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Hit in the record stage
    input  logic                                     record_valid_i,
    input  logic                                     record_overflow_i,
    input  logic [   LabelWidth-1:0]                 record_label_i,
    input  logic [LocalColWidth-1:0]                 record_x_i,
    input  logic [     RowWidth-1:0]                 record_y_i,
    input  logic [    TimeWidth-1:0]                 record_time_i,
    input  logic [     TotWidth-1:0]                 record_tot_i,
    input  logic [NumNeighbours-1:0]                 record_member_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] record_labels_i,
    // Emission read
    input  logic [   LabelWidth-1:0]                 read_label_i,
    output logic [     RawWidth-1:0]                 read_record_o
);

  `include "hsl_assert.svh"

  localparam int unsigned LastLocalCol = ColsPerBus - 1;
  localparam bit HasLast = (Bus != BusesPerLayer - 1);
  localparam logic [ColWidth-1:0] BusFirstCol = ColWidth'(Bus * ColsPerBus);

  // Record fold operands: the hit first, then the four neighbour slots
  localparam int unsigned NumFold = NumNeighbours + 1;
  localparam int unsigned FoldWidth = ColWidth;

  typedef logic [NumFold-1:0][FoldWidth-1:0] fold_t;

  // One-hot pick of the smallest or largest taking part, the lower index on a tie
  function automatic logic [NumFold-1:0] pick(input fold_t values, input logic [NumFold-1:0] part,
                                              input logic largest);
    logic [NumFold-1:0] wins;
    wins = part;
    for (int i = 0; i < NumFold; i++) begin
      for (int j = i + 1; j < NumFold; j++) begin
        logic later_better;
        later_better = largest ? (values[j] > values[i]) : (values[j] < values[i]);
        if (part[j] && later_better) wins[i] = 1'b0;
        if (part[i] && !later_better) wins[j] = 1'b0;
      end
    end
    return wins;
  endfunction

  function automatic logic [FoldWidth-1:0] pick_value(input fold_t values,
                                                      input logic [NumFold-1:0] wins);
    logic [FoldWidth-1:0] result;
    result = '0;
    for (int i = 0; i < NumFold; i++) begin
      if (wins[i]) result = result | values[i];
    end
    return result;
  endfunction

  cluster_raw_t [NumEntries-1:0] rec_q;

  // Reads cover exactly the table's entries. Every label names an entry, and one past the end
  // would read zero.
  function automatic cluster_raw_t record_at(input cluster_raw_t [NumEntries-1:0] records,
                                             input logic [LabelWidth-1:0] label);
    cluster_raw_t result;
    result = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = records[entry];
    end
    return result;
  endfunction

  // Record update. Every pair of operands is compared at once, so a minimum or maximum over the
  // hit and its four neighbours costs one compare.
  cluster_raw_t merged_record;
  logic rec_unused;

  always_comb begin
    cluster_raw_t [NumNeighbours-1:0] other;
    fold_t col_values;
    fold_t row_values;
    fold_t time_values;
    fold_t first_values;
    logic [NumFold-1:0] part;
    logic [NumFold-1:0] first_part;
    logic [ColWidth-1:0] hit_col;
    logic hit_first;
    logic hit_last;

    hit_col = BusFirstCol | ColWidth'(record_x_i);
    hit_first = !record_overflow_i && record_x_i == '0;
    hit_last = !record_overflow_i && HasLast && record_x_i == LocalColWidth'(LastLocalCol);
    rec_unused = 1'b0;
    part = {record_member_i, 1'b1};
    first_part = {NumNeighbours'(0), hit_first};
    col_values = '0;
    row_values = '0;
    time_values = '0;
    first_values = '0;
    col_values[0] = FoldWidth'(hit_col);
    row_values[0] = FoldWidth'(record_y_i);
    time_values[0] = FoldWidth'(record_time_i);
    first_values[0] = FoldWidth'(record_y_i);
    for (int k = 0; k < NumNeighbours; k++) begin
      other[k] = record_at(rec_q, record_labels_i[k]);
      rec_unused = rec_unused ^ (^other[k]);
      col_values[k+1] = FoldWidth'(other[k].col_min);
      row_values[k+1] = FoldWidth'(other[k].row_min);
      time_values[k+1] = FoldWidth'(other[k].time_min);
      first_values[k+1] = FoldWidth'(other[k].first_row_max);
      first_part[k+1] = record_member_i[k] && other[k].in_first;
    end

    merged_record = '0;
    merged_record.col_min = ColWidth'(pick_value(col_values, pick(col_values, part, 1'b0)));
    merged_record.col_max = hit_col;
    merged_record.row_min = RowWidth'(pick_value(row_values, pick(row_values, part, 1'b0)));
    merged_record.time_min = TimeWidth'(pick_value(time_values, pick(time_values, part, 1'b0)));
    merged_record.tot_sum = TotSumWidth'(record_tot_i);
    merged_record.overflow = record_overflow_i;
    merged_record.in_first = |first_part;
    merged_record.first_row_max =
        RowWidth'(pick_value(first_values, pick(first_values, first_part, 1'b1)));
    for (int k = 0; k < NumNeighbours; k++) row_values[k+1] = FoldWidth'(other[k].row_max);
    merged_record.row_max = RowWidth'(pick_value(row_values, pick(row_values, part, 1'b1)));

    // Every later hit of a cluster that reached the last column is in that column too
    merged_record.in_last = hit_last;
    merged_record.last_row_max = hit_last ? record_y_i : '0;
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_i) begin
      rec_q[record_label_i] <= merged_record;
    end
  end

  assign read_record_o = record_at(rec_q, read_label_i);

  logic unused;
  assign unused = rec_unused;

  logic labels_in_range;

  always_comb begin
    labels_in_range = (32'(record_label_i) < NumEntries) && (32'(read_label_i) < NumEntries);
    for (int k = 0; k < NumNeighbours; k++) begin
      if (32'(record_labels_i[k]) >= NumEntries) labels_in_range = 1'b0;
    end
  end

  `HSL_ASSERT_KNOWN(RecordWriteKnown, record_valid_i, clk_i, rst_ni)
  `HSL_ASSERT(LabelsInRange, labels_in_range, clk_i, rst_ni)

endmodule
