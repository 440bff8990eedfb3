// Cluster ToT sums and emission

module hsl_cluster_emitter
  import hsl_pkg::*;
#(
    parameter int unsigned NumEntries = OpenClusterEntries + 2,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth = $clog2(NumEntries),
    localparam int unsigned FragWidth = RowWidth,
    localparam int unsigned RawWidth = $bits(cluster_raw_t)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Hit in the labelling stage
    input  logic [NumNeighbours-1:0]                 label_absorbed_i,
    input  logic [NumNeighbours-1:0]                 label_inset_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] label_raw_labels_i,
    // Hit in the record stage
    input  logic                                     record_valid_i,
    input  logic                                     record_overflow_i,
    input  logic [   LabelWidth-1:0]                 record_label_i,
    input  logic [     TotWidth-1:0]                 record_tot_i,
    input  logic [NumNeighbours-1:0]                 record_absorbed_i,
    input  logic [NumNeighbours-1:0]                 record_member_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] record_labels_i,
    // Entry selected for emission
    input  logic                                     select_i,
    input  logic [   LabelWidth-1:0]                 select_label_i,
    input  logic [    SlotWidth-1:0]                 select_tag_i,
    output logic [   LabelWidth-1:0]                 read_label_o,
    input  logic [     RawWidth-1:0]                 read_record_i,
    input  logic [    FragWidth-1:0]                 read_frag_i,
    input  logic [    FragWidth-1:0]                 read_last_frag_i,
    // Record read stage, seen by the edge-column rows
    output logic                                     read_valid_o,
    output logic [    SlotWidth-1:0]                 read_tag_o,
    output logic                                     busy_o,
    // Emitted cluster
    output logic                                     emit_valid_o,
    output logic [     RawWidth-1:0]                 emit_o,
    output logic                                     emit_wide_o,
    output logic [    SlotWidth-1:0]                 emit_tag_o,
    output logic [    FragWidth-1:0]                 emit_frag_o,
    output logic [    FragWidth-1:0]                 emit_last_frag_o
);

  `include "hsl_assert.svh"

  typedef logic [LabelWidth-1:0] label_t;
  typedef logic [TotSumWidth-1:0] tot_t;

  function automatic tot_t add_sat(input tot_t a, input tot_t b);
    logic [TotSumWidth:0] total;
    total = {1'b0, a} + {1'b0, b};
    return total[TotSumWidth] ? '1 : total[TotSumWidth-1:0];
  endfunction

  // ToT sum pipeline: two adds of the absorbed sums, then an add into the survivor's entry
  typedef struct packed {
    logic   valid;
    label_t target;
    tot_t   first;
    tot_t   second;
  } t2_t;

  typedef struct packed {
    logic   valid;
    label_t target;
    tot_t   total;
    logic   redirect;
  } t3_t;

  tot_t   [   NumEntries-1:0] tot_q;
  t2_t                        t2_q;
  t3_t                        t3_q;

  // ToT sums. An absorbed entry is read and cleared as its merge passes, and an operand still on
  // its way to an absorbed entry is sent to the survivor instead.
  logic   [NumNeighbours-1:0] t2_moves;
  logic                       t2_moved;
  logic                       t3_redirect;
  label_t                     t3_target;
  logic                       e1_bypass;

  always_comb begin
    t2_moved = 1'b0;
    for (int j = 0; j < NumNeighbours; j++) begin
      t2_moves[j] = record_absorbed_i[j] && record_labels_i[j] == t2_q.target;
      if (t2_moves[j]) t2_moved = 1'b1;
    end
  end

  // Find now whether the survivor of the labelling hit absorbs the operand that reaches the last
  // add in the next cycle, so that the add needs no compare
  always_comb begin
    logic is_previous;
    is_previous = (t2_q.target == record_label_i);
    t3_redirect = 1'b0;
    for (int k = 0; k < NumNeighbours; k++) begin
      logic target_here;
      if (t2_moved) begin
        target_here = label_inset_i[k];
      end else if (label_inset_i[k]) begin
        target_here = is_previous;
      end else begin
        target_here = (t2_q.target == label_raw_labels_i[k]);
      end
      if (label_absorbed_i[k] && target_here) t3_redirect = 1'b1;
    end
  end

  assign t3_target = t3_q.redirect ? record_label_i : t3_q.target;

  logic [NumNeighbours-1:0] t3_hits_absorbed;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      t3_hits_absorbed[k] = (record_labels_i[k] == t3_target);
    end
  end

  // Reads cover exactly the table's entries. Every label names an entry, and one past the end
  // would read zero.
  function automatic tot_t tot_at(input tot_t [NumEntries-1:0] sums, input label_t label);
    tot_t result;
    result = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (label == LabelWidth'(entry)) result = sums[entry];
    end
    return result;
  endfunction

  tot_t [NumNeighbours-1:1] absorbed_tot;

  always_comb begin
    for (int k = 1; k < NumNeighbours; k++) begin
      absorbed_tot[k] = (record_absorbed_i[k] && record_member_i[k]) ?
          tot_at(tot_q, record_labels_i[k]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q <= '0;
      t3_q <= '0;
    end else begin
      t2_q.valid <= record_valid_i && !record_overflow_i;
      t2_q.target <= record_label_i;
      t2_q.first <= add_sat(TotSumWidth'(record_tot_i), absorbed_tot[1]);
      t2_q.second <= add_sat(absorbed_tot[2], absorbed_tot[3]);
      t3_q.valid <= t2_q.valid;
      t3_q.target <= t2_moved ? record_label_i : t2_q.target;
      t3_q.total <= add_sat(t2_q.first, t2_q.second);
      t3_q.redirect <= t3_redirect;
    end
  end

  // Emission pipeline
  logic                         e1_valid_q;
  label_t                       e1_label_q;
  logic         [SlotWidth-1:0] e1_tag_q;
  cluster_raw_t                 e1_record;

  typedef struct packed {
    logic                 valid;
    cluster_raw_t         record;
    label_t               label;
    logic                 bypass;
    logic [SlotWidth-1:0] tag;
    logic [FragWidth-1:0] frag;
    logic [FragWidth-1:0] last_frag;
    logic [ColWidth:0]    col_limit;
    logic [RowWidth:0]    row_limit;
  } e2_t;

  typedef struct packed {
    logic                 valid;
    cluster_raw_t         record;
    logic [SlotWidth-1:0] tag;
    logic [FragWidth-1:0] frag;
    logic [FragWidth-1:0] last_frag;
    logic [ColWidth:0]    col_limit;
    logic [RowWidth:0]    row_limit;
  } e3_t;

  e2_t  e2_q;
  e3_t  e3_q;
  tot_t e2_tot;

  assign read_label_o = e1_label_q;
  assign e1_record = read_record_i;
  assign e1_bypass = t2_q.valid && t2_q.target == e1_label_q;
  assign e2_tot = add_sat(tot_at(tot_q, e2_q.label), (e2_q.bypass && t3_q.valid) ? t3_q.total : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_q <= '0;
    end else begin
      if (t3_q.valid) tot_q[t3_target] <= add_sat(tot_at(tot_q, t3_target), t3_q.total);
      for (int k = 0; k < NumNeighbours; k++) begin
        if (record_absorbed_i[k]) tot_q[record_labels_i[k]] <= '0;
      end
      if (e2_q.valid) tot_q[e2_q.label] <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_label_q <= '0;
      e1_tag_q <= '0;
      e2_q <= '0;
      e3_q <= '0;
    end else begin
      e1_valid_q <= select_i;
      e1_label_q <= select_label_i;
      e1_tag_q <= select_tag_i;
      e2_q.valid <= e1_valid_q;
      e2_q.record <= e1_record;
      e2_q.label <= e1_label_q;
      e2_q.bypass <= e1_bypass;
      e2_q.tag <= e1_tag_q;
      e2_q.frag <= read_frag_i;
      e2_q.last_frag <= read_last_frag_i;
      e2_q.col_limit <= {1'b0, e1_record.col_min} + (ColWidth + 1)'(4);
      e2_q.row_limit <= {1'b0, e1_record.row_min} + (RowWidth + 1)'(4);
      e3_q.valid <= e2_q.valid;
      e3_q.record <= e2_q.record;
      if (!e2_q.record.overflow) e3_q.record.tot_sum <= e2_tot;
      e3_q.tag <= e2_q.tag;
      e3_q.frag <= e2_q.frag;
      e3_q.last_frag <= e2_q.last_frag;
      e3_q.col_limit <= e2_q.col_limit;
      e3_q.row_limit <= e2_q.row_limit;
    end
  end

  assign read_valid_o = e1_valid_q;
  assign read_tag_o = e1_tag_q;
  assign busy_o = e1_valid_q || e2_q.valid || e3_q.valid;

  assign emit_valid_o = e3_q.valid;
  assign emit_o = e3_q.record;
  assign emit_tag_o = e3_q.tag;
  assign emit_frag_o = e3_q.frag;
  assign emit_last_frag_o = e3_q.last_frag;
  assign emit_wide_o = ({1'b0, e3_q.record.col_max} >= e3_q.col_limit) ||
                       ({1'b0, e3_q.record.row_max} >= e3_q.row_limit);

  logic labels_in_range;

  always_comb begin
    labels_in_range = (32'(record_label_i) < NumEntries) && (32'(select_label_i) < NumEntries);
    for (int k = 0; k < NumNeighbours; k++) begin
      if (32'(record_labels_i[k]) >= NumEntries || 32'(label_raw_labels_i[k]) >= NumEntries) begin
        labels_in_range = 1'b0;
      end
    end
  end

  `HSL_ASSERT(LabelsInRange, labels_in_range, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(SumIntoAbsorbed, t3_q.valid && (record_absorbed_i & t3_hits_absorbed) != '0,
                    clk_i, rst_ni)
  `HSL_ASSERT_NEVER(SumAfterRead,
                    e2_q.valid && t3_q.valid && t3_target == e2_q.label && !e2_q.bypass, clk_i,
                    rst_ni)

endmodule
