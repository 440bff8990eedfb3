// Neighbour label resolution

module hsl_cluster_labeller #(
    parameter int unsigned LabelWidth = 6,
    parameter int unsigned NumNeighbours = 4
) (
    input  logic                                     hit_i,
    input  logic [NumNeighbours-1:0]                 neighbour_valid_i,
    input  logic [NumNeighbours-1:0]                 neighbour_forward_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label_i,
    input  logic                                     previous_valid_i,
    input  logic                                     previous_overflow_i,
    input  logic [   LabelWidth-1:0]                 previous_label_i,
    input  logic [NumNeighbours-1:0]                 previous_absorbed_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] previous_labels_i,
    output logic [NumNeighbours-1:0]                 inset_o,
    output logic [NumNeighbours-1:0]                 neighbour_valid_o,
    output logic [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label_o,
    output logic                                     any_neighbour_o,
    output logic [   LabelWidth-1:0]                 survivor_o,
    output logic [NumNeighbours-1:0]                 absorbed_o,
    output logic [NumNeighbours-1:0]                 member_o
);

  `include "hsl_assert.svh"

  logic [NumNeighbours-1:0][NumNeighbours-1:0] same_raw;
  logic [NumNeighbours-1:0][NumNeighbours-1:0] same;
  logic [NumNeighbours-1:0]                    first_slot;

  // The stored labels are one hit old, so each is tested against the previous hit's labels in the
  // same compare level as the slot-to-slot tests, and the rest is selection.
  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      logic absorbed_before;
      absorbed_before = 1'b0;
      for (int j = 0; j < NumNeighbours; j++) begin
        if (previous_absorbed_i[j] && previous_labels_i[j] == neighbour_label_i[k])
          absorbed_before = 1'b1;
        same_raw[j][k] = (neighbour_label_i[j] == neighbour_label_i[k]);
      end
      inset_o[k] = neighbour_forward_i[k] || absorbed_before ||
                   (neighbour_label_i[k] == previous_label_i);
    end
  end

  // Relabel and validate each neighbour
  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      logic base_valid;
      neighbour_label_o[k] = inset_o[k] ? previous_label_i : neighbour_label_i[k];
      if (neighbour_forward_i[k]) begin
        base_valid = previous_valid_i && !previous_overflow_i;
      end else begin
        base_valid = neighbour_valid_i[k];
      end
      neighbour_valid_o[k] = hit_i && base_valid;
      for (int j = 0; j < NumNeighbours; j++) begin
        same[j][k] = (inset_o[j] && inset_o[k]) || (!inset_o[j] && !inset_o[k] && same_raw[j][k]);
      end
    end
  end

  // Pick the survivor and the absorbed labels
  always_comb begin
    any_neighbour_o = |neighbour_valid_o;
    for (int k = 0; k < NumNeighbours; k++) begin
      first_slot[k] = neighbour_valid_o[k];
      for (int j = 0; j < k; j++) begin
        if (neighbour_valid_o[j]) first_slot[k] = 1'b0;
      end
    end
    survivor_o = '0;
    for (int k = 0; k < NumNeighbours; k++) begin
      logic joins_first;
      logic seen_before;
      if (first_slot[k]) survivor_o = neighbour_label_o[k];
      joins_first = 1'b0;
      seen_before = 1'b0;
      for (int j = 0; j < NumNeighbours; j++) begin
        if (first_slot[j] && same[j][k]) joins_first = 1'b1;
        if (j < k && neighbour_valid_o[j] && same[j][k]) seen_before = 1'b1;
      end
      absorbed_o[k] = neighbour_valid_o[k] && !joins_first;
      member_o[k]   = neighbour_valid_o[k] && !seen_before;
    end
  end

  `HSL_ASSERT_INIT(NeighboursInRange, NumNeighbours >= 1)

endmodule
