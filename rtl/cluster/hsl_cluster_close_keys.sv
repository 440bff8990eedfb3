// Open-cluster close keys

module hsl_cluster_close_keys
  import hsl_pkg::*;
#(
    parameter int unsigned NumEntries = OpenClusterEntries + 2,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth = $clog2(NumEntries),
    localparam int unsigned KeyWidth = LocalColWidth + 1 + RowWidth + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Position of the hit in the neighbour stage
    input  logic [     KeyWidth-1:0]                 pos_key_i,
    // Hit in the labelling stage
    input  logic [     KeyWidth-1:0]                 label_key_i,
    input  logic                                     label_last_col_i,
    input  logic [NumNeighbours-1:0]                 label_neighbour_valid_i,
    input  logic [NumNeighbours-1:0]                 label_inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] label_raw_labels_i,
    input  logic [   NumEntries-1:0]                 key_written_i,
    // Hit in the record stage
    input  logic                                     record_valid_i,
    input  logic                                     record_overflow_i,
    input  logic [   LabelWidth-1:0]                 record_label_i,
    input  logic [LocalColWidth-1:0]                 record_x_i,
    input  logic [NumNeighbours-1:0]                 record_member_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] record_labels_i,
    input  logic [     KeyWidth-1:0]                 record_key_i,
    // Entries whose key the hit in the neighbour stage has passed
    output logic [   NumEntries-1:0]                 key_passed_o
);

  `include "hsl_assert.svh"

  localparam int unsigned LastLocalCol = ColsPerBus - 1;
  localparam int unsigned NumFold = NumNeighbours + 1;
  localparam int unsigned FoldWidth = ColWidth;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [NumFold-1:0][FoldWidth-1:0] fold_t;

  // One-hot pick of the largest taking part, the lower index on a tie
  function automatic logic [NumFold-1:0] pick_largest(input fold_t values,
                                                      input logic [NumFold-1:0] part);
    logic [NumFold-1:0] wins;
    wins = part;
    for (int i = 0; i < NumFold; i++) begin
      for (int j = i + 1; j < NumFold; j++) begin
        logic later_better;
        later_better = values[j] > values[i];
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

  key_t [NumEntries-1:0] key_q;
  logic [NumEntries-1:0] key_passed_q;

  // Reads cover exactly the table's entries. Every label names an entry, and one past the end
  // would read zero.
  function automatic key_t key_at(input key_t [NumEntries-1:0] keys,
                                  input logic [LabelWidth-1:0] label);
    key_t result;
    result = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = keys[entry];
    end
    return result;
  endfunction

  function automatic logic bit_at(input logic [NumEntries-1:0] bits,
                                  input logic [LabelWidth-1:0] label);
    logic result;
    result = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = bits[entry];
    end
    return result;
  endfunction

  // Close key of the surviving entry. In the last column the key row is the largest over the hit
  // and its members, because a member can still reach further down through the column before.
  key_t folded_key;
  logic member_key_off_column;

  always_comb begin
    fold_t key_rows;
    key_rows = '0;
    member_key_off_column = 1'b0;
    key_rows[0] = FoldWidth'(record_key_i[RowWidth:0]);
    for (int k = 0; k < NumNeighbours; k++) begin
      key_t member_key;
      member_key = key_at(key_q, record_labels_i[k]);
      key_rows[k+1] = FoldWidth'(member_key[RowWidth:0]);
      if (record_member_i[k] &&
          member_key[KeyWidth-1:RowWidth+1] != record_key_i[KeyWidth-1:RowWidth+1]) begin
        member_key_off_column = 1'b1;
      end
    end
    folded_key = record_key_i;
    if (record_x_i == LocalColWidth'(LastLocalCol)) begin
      folded_key[RowWidth:0] = (RowWidth + 1)
          '(pick_value(key_rows, pick_largest(key_rows, {record_member_i, 1'b1})));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else if (record_valid_i && !record_overflow_i) begin
      key_q[record_label_i] <= folded_key;
    end
  end

  // Close keys against the position in the neighbour stage. The keys that the label and record
  // stages are still folding are forwarded as compare results, so no compare follows another.
  logic [NumEntries-1:0] stored_passed;
  logic [NumEntries-1:0] record_written;
  logic                  record_passed;
  logic                  label_passed;
  logic [NumEntries-1:0] key_passed_d;

  always_comb begin
    logic record_writes;
    for (int entry = 0; entry < NumEntries; entry++) begin
      stored_passed[entry] = (key_q[entry] < pos_key_i);
    end
    record_writes  = record_valid_i && !record_overflow_i;
    record_written = record_writes ? (NumEntries'(1) << record_label_i) : '0;

    // Key written by the record stage now
    record_passed  = (record_key_i < pos_key_i);
    if (record_x_i == LocalColWidth'(LastLocalCol)) begin
      for (int k = 0; k < NumNeighbours; k++) begin
        if (record_member_i[k] && !bit_at(stored_passed, record_labels_i[k])) begin
          record_passed = 1'b0;
        end
      end
    end
    if (!record_writes) record_passed = bit_at(stored_passed, record_label_i);

    // Key written by the record stage in the next cycle
    label_passed = (label_key_i < pos_key_i);
    if (label_last_col_i) begin
      for (int k = 0; k < NumNeighbours; k++) begin
        if (label_neighbour_valid_i[k] &&
            !(label_inset_i[k] ? record_passed : bit_at(stored_passed, label_raw_labels_i[k]))) begin
          label_passed = 1'b0;
        end
      end
    end

    for (int entry = 0; entry < NumEntries; entry++) begin
      if (key_written_i[entry]) begin
        key_passed_d[entry] = label_passed;
      end else if (record_written[entry]) begin
        key_passed_d[entry] = record_passed;
      end else begin
        key_passed_d[entry] = stored_passed[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_passed_q <= '0;
    end else begin
      key_passed_q <= key_passed_d;
    end
  end

  assign key_passed_o = key_passed_q;

  logic labels_in_range;

  always_comb begin
    labels_in_range = (32'(record_label_i) < NumEntries);
    for (int k = 0; k < NumNeighbours; k++) begin
      if (32'(label_raw_labels_i[k]) >= NumEntries || 32'(record_labels_i[k]) >= NumEntries) begin
        labels_in_range = 1'b0;
      end
    end
  end

  `HSL_ASSERT(LabelsInRange, labels_in_range, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      MemberKeyOffColumn,
      record_valid_i && record_x_i == LocalColWidth'(LastLocalCol) && member_key_off_column, clk_i,
      rst_ni)

endmodule
