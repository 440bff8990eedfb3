// Surviving label of every table entry

module hsl_cluster_roots #(
    parameter int unsigned NumEntries = 66,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth = $clog2(NumEntries)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Stored labels of the hit in the translate stage
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] stored_label_i,
    output logic [NumNeighbours-1:0][LabelWidth-1:0] root_label_o,
    // Hit in the label stage
    input  logic                                     hit_i,
    input  logic                                     open_i,
    input  logic [   LabelWidth-1:0]                 label_i,
    input  logic [NumNeighbours-1:0]                 absorbed_i,
    input  logic [NumNeighbours-1:0]                 inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] raw_labels_i,
    input  logic [   LabelWidth-1:0]                 previous_i
);

  `include "hsl_assert.svh"

  typedef logic [LabelWidth-1:0] label_t;

  label_t [NumEntries-1:0] root_q;

  // Reads cover exactly the table's entries, and one past the end reads zero
  function automatic label_t root_at(input label_t [NumEntries-1:0] roots, input label_t label);
    label_t result;
    result = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = roots[entry];
    end
    return result;
  endfunction

  // Translate
  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      root_label_o[k] = root_at(root_q, stored_label_i[k]);
    end
  end

  // Repoint every entry of an absorbed cluster to the survivor. The labels of the label stage are
  // one hit old, so an inset slot names the previous hit's survivor and its compare is shared.
  logic [NumEntries-1:0] repoint;
  logic [NumEntries-1:0] opened;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      logic is_previous;
      is_previous = (root_q[entry] == previous_i);
      repoint[entry] = 1'b0;
      for (int k = 0; k < NumNeighbours; k++) begin
        if (absorbed_i[k] && (inset_i[k] ? is_previous : root_q[entry] == raw_labels_i[k])) begin
          repoint[entry] = 1'b1;
        end
      end
      opened[entry] = open_i && label_i == LabelWidth'(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else if (hit_i) begin
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (opened[entry] || repoint[entry]) root_q[entry] <= label_i;
      end
    end
  end

  logic labels_in_range;

  always_comb begin
    labels_in_range = (32'(label_i) < NumEntries) && (32'(previous_i) < NumEntries);
    for (int k = 0; k < NumNeighbours; k++) begin
      if (32'(stored_label_i[k]) >= NumEntries || 32'(root_label_o[k]) >= NumEntries ||
          32'(raw_labels_i[k]) >= NumEntries) begin
        labels_in_range = 1'b0;
      end
    end
  end

  `HSL_ASSERT(LabelsInRange, labels_in_range, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(OpenRepointed, hit_i && open_i && (repoint & opened) != '0, clk_i, rst_ni)

endmodule
