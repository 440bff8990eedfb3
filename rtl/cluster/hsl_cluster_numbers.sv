// Fragment numbers of the open clusters

module hsl_cluster_numbers
  import hsl_pkg::*;
#(
    parameter  int unsigned Bus           = 0,
    parameter  int unsigned NumEntries    = OpenClusterEntries + 2,
    parameter  int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth    = $clog2(NumEntries)
) (
    input  logic                                         clk_i,
    input  logic [              2:0]                     rst_tmr_ni,
    input  logic                                         rst_ni,
    // Hit in the record stage
    input  logic                                         record_valid_i,
    input  logic                                         record_overflow_i,
    input  logic                                         record_last_i,
    input  logic [   LabelWidth-1:0]                     record_label_i,
    input  logic [LocalColWidth-1:0]                     record_x_i,
    input  logic [NumNeighbours-1:0]                     record_member_i,
    input  logic [NumNeighbours-1:0][    LabelWidth-1:0] record_labels_i,
    // Number of the hit's cluster and the numbers it joins
    output logic                                         first_write_o,
    output logic [FirstFragWidth-1:0]                    first_number_o,
    output logic [NumNeighbours-1:0]                     first_link_o,
    output logic [NumNeighbours-1:0][FirstFragWidth-1:0] first_link_from_o,
    output logic                                         last_write_o,
    output logic [ LastFragWidth-1:0]                    last_number_o,
    output logic [NumNeighbours-1:0]                     last_link_o,
    output logic [NumNeighbours-1:0][ LastFragWidth-1:0] last_link_from_o,
    // Emission read
    input  logic [   LabelWidth-1:0]                     read_label_i,
    output logic                                         read_first_valid_o,
    output logic [FirstFragWidth-1:0]                    read_first_o,
    output logic                                         read_last_valid_o,
    output logic [ LastFragWidth-1:0]                    read_last_o,
    output logic                                         seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned LastLocalCol = ColsPerBus - 1;
  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);

  typedef struct packed {
    logic                      first_valid;
    logic [FirstFragWidth-1:0] first;
    logic                      last_valid;
    logic [LastFragWidth-1:0]  last;
  } numbers_t;

  // Numbers issued in this crossing, triplicated
  typedef struct packed {
    logic [FirstFragWidth:0] first;
    logic [LastFragWidth:0]  last;
  } issue_t;

  // One-hot pick of the smallest number taking part, the lower index on a tie
  function automatic logic [NumNeighbours-1:0] pick_min(
      input logic [NumNeighbours-1:0][LastFragWidth-1:0] values, input logic [NumNeighbours-1:0] part);
    logic [NumNeighbours-1:0] wins;
    wins = part;
    for (int i = 0; i < NumNeighbours; i++) begin
      for (int j = i + 1; j < NumNeighbours; j++) begin
        if (part[j] && values[j] < values[i]) wins[i] = 1'b0;
        if (part[i] && !(values[j] < values[i])) wins[j] = 1'b0;
      end
    end
    return wins;
  endfunction

  function automatic logic [LastFragWidth-1:0] pick_value(
      input logic [NumNeighbours-1:0][LastFragWidth-1:0] values, input logic [NumNeighbours-1:0] wins);
    logic [LastFragWidth-1:0] result;
    result = '0;
    for (int i = 0; i < NumNeighbours; i++) begin
      if (wins[i]) result = result | values[i];
    end
    return result;
  endfunction

  // Reads cover exactly the table's entries
  function automatic numbers_t numbers_at(input numbers_t [NumEntries-1:0] table_numbers,
                                          input logic [LabelWidth-1:0] label);
    numbers_t result;
    result = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = table_numbers[entry];
    end
    return result;
  endfunction

  numbers_t [NumEntries-1:0] numbers_q;
  issue_t                    issue_q;
  issue_t                    issue_d;

  hsl_tmr_reg #(
      .Width($bits(issue_t))
  ) u_issue (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (issue_d),
      .q_o       (issue_q),
      .mismatch_o(seu_o)
  );

  // Fold the numbers of the merged clusters. The smallest number of a side survives, and every
  // other number of that side is linked to it.
  numbers_t merged;
  logic     first_issue;
  logic     last_issue;

  always_comb begin
    numbers_t [NumNeighbours-1:0]                    other;
    logic     [NumNeighbours-1:0]                    first_part;
    logic     [NumNeighbours-1:0]                    last_part;
    logic     [NumNeighbours-1:0][LastFragWidth-1:0] first_values;
    logic     [NumNeighbours-1:0][LastFragWidth-1:0] last_values;
    logic                                            hit_first;
    logic                                            hit_last;
    logic                                            counted;

    counted = record_valid_i && !record_overflow_i;
    hit_first = counted && HasFirst && record_x_i == '0;
    hit_last = counted && HasLast && record_x_i == LocalColWidth'(LastLocalCol);
    for (int k = 0; k < NumNeighbours; k++) begin
      other[k] = numbers_at(numbers_q, record_labels_i[k]);
      first_part[k] = counted && record_member_i[k] && other[k].first_valid;
      last_part[k] = counted && record_member_i[k] && other[k].last_valid;
      first_values[k] = LastFragWidth'(other[k].first);
      last_values[k] = other[k].last;
    end

    merged = '0;
    first_issue = hit_first && !(|first_part);
    last_issue = hit_last && !(|last_part);
    merged.first_valid = hit_first || (|first_part);
    merged.last_valid = hit_last || (|last_part);
    merged.first = first_issue ? issue_q.first[FirstFragWidth-1:0] :
        FirstFragWidth'(pick_value(first_values, pick_min(first_values, first_part)));
    merged.last = last_issue ? issue_q.last[LastFragWidth-1:0] :
        pick_value(last_values, pick_min(last_values, last_part));

    for (int k = 0; k < NumNeighbours; k++) begin
      first_link_o[k] = first_part[k] && other[k].first != merged.first;
      first_link_from_o[k] = other[k].first;
      last_link_o[k] = last_part[k] && other[k].last != merged.last;
      last_link_from_o[k] = other[k].last;
    end
    first_write_o  = hit_first;
    first_number_o = merged.first;
    last_write_o   = hit_last;
    last_number_o  = merged.last;
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_i) numbers_q[record_label_i] <= merged;
  end

  // Issue counts, restarted for each crossing
  always_comb begin
    issue_d = issue_q;
    if (first_issue) issue_d.first = issue_q.first + 1'b1;
    if (last_issue) issue_d.last = issue_q.last + 1'b1;
    if (record_last_i) issue_d = '0;
  end

  always_comb begin
    numbers_t entry;
    entry = numbers_at(numbers_q, read_label_i);
    read_first_valid_o = entry.first_valid;
    read_first_o = entry.first;
    read_last_valid_o = entry.last_valid;
    read_last_o = entry.last;
  end

  // The open table bounds the first-column numbers and the rows bound the last-column numbers
  `HSL_ASSERT_NEVER(FirstNumberWrap, first_issue && 32'(issue_q.first) >= FirstFragments, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(LastNumberWrap, last_issue && 32'(issue_q.last) >= LastFragments, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(NumberWriteKnown, record_valid_i, clk_i, rst_ni)

endmodule
