// Column-streaming clusterer

module hsl_clusterer
  import hsl_pkg::*;
#(
    parameter int unsigned Bus = 0,
    parameter int unsigned NumBanks = NumSlots,
    localparam int unsigned RawWidth = 2 * ColWidth + 2 * RowWidth + TimeWidth + TotSumWidth + 1 +
                                     1 + RowWidth + 1 + RowWidth,
    localparam int unsigned RunWidth = 3 * RowWidth + TimeWidth + 1
) (
    input  logic                       clk_i,
    input  logic       [          2:0] rst_tmr_ni,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  timed_hit_t                 hit_i,
    input  logic                       last_i,
    input  logic       [TimeWidth-1:0] toa_window_i,
    input  logic                       emit_ready_i,
    output logic                       emit_valid_o,
    output logic       [ RawWidth-1:0] emit_o,
    output logic                       emit_wide_o,
    output logic       [SlotWidth-1:0] emit_tag_o,
    output logic       [ RowWidth-1:0] emit_frag_o,
    output logic       [ RowWidth-1:0] emit_last_frag_o,
    output logic                       done_o,
    output logic       [SlotWidth-1:0] done_tag_o,
    output logic                       overflow_o,
    output logic       [SlotWidth-1:0] overflow_tag_o,
    output logic                       run_valid_o,
    output logic       [ RunWidth-1:0] run_o,
    output logic       [SlotWidth-1:0] run_tag_o,
    input  logic                       run_ready_i,
    output logic                       last_run_valid_o,
    output logic       [ RunWidth-1:0] last_run_o,
    output logic       [SlotWidth-1:0] last_run_tag_o,
    input  logic                       last_run_ready_i,
    output logic                       seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumEntries = OpenClusterEntries + 2;
  localparam int unsigned LabelWidth = $clog2(NumEntries);
  localparam int unsigned LastLocalCol = ColsPerBus - 1;
  localparam int unsigned KeyWidth = LocalColWidth + 1 + RowWidth + 1;
  localparam int unsigned NumNeighbours = 4;
  localparam int unsigned FragWidth = RowWidth;
  localparam bit HasFirst = (Bus != 0);
  localparam bit HasLast = (Bus != BusesPerLayer - 1);
  localparam logic [ColWidth-1:0] BusFirstCol = ColWidth'(Bus * ColsPerBus);
  localparam int unsigned GroupWidth = $clog2(NumEntries) + 1;
  localparam int unsigned BankWidth = $clog2(NumBanks);

  typedef logic [LabelWidth-1:0] label_t;
  typedef logic [KeyWidth-1:0] key_t;

  // Raw cluster record; the first and last column fields feed the boundary merger
  typedef struct packed {
    logic [ColWidth-1:0]    col_min;
    logic [ColWidth-1:0]    col_max;
    logic [RowWidth-1:0]    row_min;
    logic [RowWidth-1:0]    row_max;
    logic [TimeWidth-1:0]   time_min;
    logic [TotSumWidth-1:0] tot_sum;
    logic                   overflow;
    logic                   in_first;
    logic [RowWidth-1:0]    first_row_max;
    logic                   in_last;
    logic [RowWidth-1:0]    last_row_max;
  } raw_t;

  typedef struct packed {
    logic [RowWidth-1:0]  first;
    logic [RowWidth-1:0]  last;
    logic [TimeWidth-1:0] time_min;
    logic                 eoc;
    logic [FragWidth-1:0] frag;
  } run_t;

  typedef struct packed {
    logic                     valid;
    logic [LocalColWidth-1:0] col;
    logic [TimeWidth-1:0]     time_rel;
    label_t                   label;
  } line_entry_t;

  typedef struct packed {
    logic                 present;
    logic                 final_label;
    logic [TimeWidth-1:0] time_rel;
    logic [FragWidth-1:0] label;
  } first_entry_t;

  // Count of ones, saturated at three
  function automatic logic [1:0] ones_sat3(input logic [NumEntries-1:0] bits);
    logic [1:0] count;
    count = '0;
    for (int index = 0; index < NumEntries; index++) begin
      if (bits[index] && count != 2'd3) count = count + 2'd1;
    end
    return count;
  endfunction

  function automatic label_t first_set(input logic [NumEntries-1:0] bits);
    label_t index_out;
    index_out = '0;
    for (int index = NumEntries - 1; index >= 0; index--) begin
      if (bits[index]) index_out = label_t'(index);
    end
    return index_out;
  endfunction

  function automatic logic [TimeWidth-1:0] min_time(input logic [TimeWidth-1:0] a,
                                                    input logic [TimeWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  typedef logic [TotSumWidth-1:0] tot_t;

  function automatic tot_t add_sat(input tot_t a, input tot_t b);
    logic [TotSumWidth:0] total;
    total = {1'b0, a} + {1'b0, b};
    return total[TotSumWidth] ? '1 : total[TotSumWidth-1:0];
  endfunction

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

  // Merges and closes of one hit. A slot label marked inset has become the previous hit's
  // survivor, so a stored label is compared with the raw slot label or with that survivor.
  typedef struct packed {
    logic [NumNeighbours-1:0]                 absorbed;
    logic [NumNeighbours-1:0]                 inset;
    logic [NumNeighbours-1:0][LabelWidth-1:0] raw;
    label_t                                   previous;
    label_t                                   survivor;
  } relabel_t;

  function automatic logic merged_away(input logic [NumNeighbours-1:0] absorbed_slots,
                                       input logic [NumNeighbours-1:0] inset_slots,
                                       input logic [NumNeighbours-1:0][LabelWidth-1:0] raw_labels,
                                       input label_t previous, input label_t label);
    logic is_previous;
    logic result;
    is_previous = (label == previous);
    result = 1'b0;
    for (int k = 0; k < NumNeighbours; k++) begin
      if (absorbed_slots[k] && (inset_slots[k] ? is_previous : label == raw_labels[k])) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // Control state, triplicated
  typedef struct packed {
    logic [SlotWidth-1:0]  in_tag;
    logic [SlotWidth-1:0]  emit_tag;
    logic [NumSlots-1:0]   ended;
    logic [SlotWidth-1:0]  scan_tag;
    logic [NumSlots-1:0]   column_done;
    logic                  column_passed;
    logic                  scan_started;
    logic                  scan_loading;
    logic                  scan_ending;
    logic [GroupWidth-1:0] issue_group;
    logic [GroupWidth-1:0] emit_group;
  } ctrl_t;

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  logic  ctrl_seu;

  hsl_tmr_reg #(
      .Width($bits(ctrl_t))
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_seu)
  );

  // Input stage
  logic                       p0_valid_q;
  logic                       p0_last_q;
  timed_hit_t                 p0_hit_q;
  logic       [TimeWidth-1:0] p0_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q  <= 1'b0;
      p0_last_q   <= 1'b0;
      p0_hit_q    <= '0;
      p0_window_q <= '0;
    end else begin
      p0_valid_q  <= valid_i;
      p0_last_q   <= last_i;
      p0_hit_q    <= hit_i;
      p0_window_q <= toa_window_i;
    end
  end

  // Window bounds and position keys
  typedef struct packed {
    logic                     valid;
    logic                     last;
    logic [LocalColWidth-1:0] x;
    logic [LocalColWidth-1:0] x_minus;
    logic [RowWidth-1:0]      y;
    logic [RowWidth-1:0]      y_minus;
    logic [RowWidth-1:0]      y_plus;
    logic                     has_minus;
    logic                     has_plus;
    logic [TimeWidth-1:0]     time_rel;
    logic [TotWidth-1:0]      tot;
    logic [TimeWidth-1:0]     low;
    logic [TimeWidth-1:0]     high;
    key_t                     pos_key;
    key_t                     close_key;
  } p1_t;

  p1_t p1_q;
  p1_t p1_d;
  logic [TimeWidth:0] low_diff;
  logic [TimeWidth:0] high_sum;

  assign low_diff = {1'b0, p0_hit_q.time_rel} - {1'b0, p0_window_q};
  assign high_sum = {1'b0, p0_hit_q.time_rel} + {1'b0, p0_window_q};

  always_comb begin
    logic [LocalColWidth-1:0] local_col;
    local_col = p0_hit_q.col[LocalColWidth-1:0];
    p1_d.valid = p0_valid_q;
    p1_d.last = p0_last_q;
    p1_d.x = local_col;
    p1_d.x_minus = local_col - 1'b1;
    p1_d.y = p0_hit_q.row;
    p1_d.y_minus = p0_hit_q.row - 1'b1;
    p1_d.y_plus = p0_hit_q.row + 1'b1;
    p1_d.has_minus = (p0_hit_q.row != '0);
    p1_d.has_plus = (p0_hit_q.row != '1);
    p1_d.time_rel = p0_hit_q.time_rel;
    p1_d.tot = p0_hit_q.tot;
    p1_d.low = low_diff[TimeWidth] ? '0 : low_diff[TimeWidth-1:0];
    p1_d.high = high_sum[TimeWidth] ? '1 : high_sum[TimeWidth-1:0];
    p1_d.pos_key = {1'b0, local_col, 1'b0, p0_hit_q.row};
    if (local_col == LocalColWidth'(LastLocalCol)) begin
      p1_d.close_key = {1'b0, local_col, {1'b0, p0_hit_q.row} + 1'b1};
    end else begin
      p1_d.close_key = {{1'b0, local_col} + 1'b1, {1'b0, p0_hit_q.row} + 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
    end else begin
      p1_q <= p1_d;
    end
  end

  // Storage
  line_entry_t  [   NumRows-1:0]                 line_q;
  line_entry_t                                   over_q;
  logic         [  RowWidth-1:0]                 over_row_q;
  first_entry_t [  NumBanks-1:0][   NumRows-1:0] first_q;

  logic         [NumEntries-1:0]                 open_q;
  logic         [NumEntries-1:0]                 wait_q;
  logic         [NumEntries-1:0][ SlotWidth-1:0] tag_q;
  logic         [NumEntries-1:0][GroupWidth-1:0] group_q;
  key_t         [NumEntries-1:0]                 key_q;
  raw_t         [NumEntries-1:0]                 rec_q;
  tot_t         [NumEntries-1:0]                 tot_q;

  // Record-update stage registers, also the forwarding source for the next hit
  typedef struct packed {
    logic                                     valid;
    logic                                     overflow;
    label_t                                   label;
    logic [NumNeighbours-1:0]                 absorbed;
    logic [NumNeighbours-1:0][LabelWidth-1:0] labels;
    logic [NumNeighbours-1:0]                 member;
    logic [LocalColWidth-1:0]                 x;
    logic [RowWidth-1:0]                      y;
    logic [TimeWidth-1:0]                     time_rel;
    logic [TotWidth-1:0]                      tot;
    key_t                                     close_key;
  } p3_t;

  p3_t p3_q;
  p3_t p3_d;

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

  t2_t t2_q;
  t3_t t3_q;

  // Neighbour read
  typedef struct packed {
    logic                                     valid;
    logic                                     last;
    logic [LocalColWidth-1:0]                 x;
    logic [RowWidth-1:0]                      y;
    logic [TimeWidth-1:0]                     time_rel;
    logic [TotWidth-1:0]                      tot;
    key_t                                     close_key;
    logic [NumNeighbours-1:0]                 nb_valid;
    logic [NumNeighbours-1:0]                 nb_forward;
    logic [NumNeighbours-1:0][LabelWidth-1:0] nb_label;
  } p2_t;

  p2_t p2_q;
  p2_t p2_d;
  logic [NumEntries-1:0] key_written;
  logic [NumEntries-1:0] key_passed_q;

  function automatic logic in_window(input logic [TimeWidth-1:0] value,
                                     input logic [TimeWidth-1:0] low,
                                     input logic [TimeWidth-1:0] high);
    return (value >= low) && (value <= high);
  endfunction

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

    row_minus = line_q[p1_q.y_minus];
    row_same = line_q[p1_q.y];
    row_plus = line_q[p1_q.y_plus];
    has_prev = (p1_q.x != '0);

    // Column and window tests of every source side by side
    minus_prev = row_minus.valid && row_minus.col == p1_q.x_minus;
    minus_here = row_minus.valid && row_minus.col == p1_q.x;
    same_prev = row_same.valid && row_same.col == p1_q.x_minus;
    plus_prev = row_plus.valid && row_plus.col == p1_q.x_minus;
    over_prev = over_q.valid && over_row_q == p1_q.y_minus && over_q.col == p1_q.x_minus;
    minus_in = in_window(row_minus.time_rel, p1_q.low, p1_q.high);
    same_in = in_window(row_same.time_rel, p1_q.low, p1_q.high);
    plus_in = in_window(row_plus.time_rel, p1_q.low, p1_q.high);
    over_in = in_window(over_q.time_rel, p1_q.low, p1_q.high);
    fwd_in = in_window(p2_q.time_rel, p1_q.low, p1_q.high);

    // Neighbours 0 to 2 in the previous column, 3 just above in this column
    cand_valid = '0;
    cand_in = '0;
    cand_label = '0;
    if (has_prev && p1_q.has_minus) begin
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
    if (has_prev && p1_q.has_plus && plus_prev) begin
      cand_valid[2] = 1'b1;
      cand_in[2] = plus_in;
      cand_label[2] = row_plus.label;
    end
    if (p1_q.has_minus && minus_here) begin
      cand_valid[3] = 1'b1;
      cand_in[3] = minus_in;
      cand_label[3] = row_minus.label;
    end

    // Forward the hit now being labelled
    fwd_ok = p2_q.valid && !p2_q.last;
    fwd_at[0] = fwd_ok && has_prev && p1_q.has_minus && p2_q.x == p1_q.x_minus &&
                p2_q.y == p1_q.y_minus;
    fwd_at[1] = fwd_ok && has_prev && p2_q.x == p1_q.x_minus && p2_q.y == p1_q.y;
    fwd_at[2] = fwd_ok && has_prev && p1_q.has_plus && p2_q.x == p1_q.x_minus &&
                p2_q.y == p1_q.y_plus;
    fwd_at[3] = fwd_ok && p1_q.has_minus && p2_q.x == p1_q.x && p2_q.y == p1_q.y_minus;

    p2_d.valid = p1_q.valid;
    p2_d.last = p1_q.last;
    p2_d.x = p1_q.x;
    p2_d.y = p1_q.y;
    p2_d.time_rel = p1_q.time_rel;
    p2_d.tot = p1_q.tot;
    p2_d.close_key = p1_q.close_key;
    for (int k = 0; k < NumNeighbours; k++) begin
      if (fwd_at[k]) begin
        p2_d.nb_valid[k]   = fwd_in;
        p2_d.nb_forward[k] = fwd_in;
        p2_d.nb_label[k]   = '0;
      end else begin
        p2_d.nb_valid[k]   = cand_valid[k] && cand_in[k];
        p2_d.nb_forward[k] = 1'b0;
        p2_d.nb_label[k]   = cand_label[k];
      end
      // A crossing end in the labelling stage clears the line buffer behind this read
      if (p2_q.last) begin
        p2_d.nb_valid[k]   = 1'b0;
        p2_d.nb_forward[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_q <= '0;
    end else begin
      p2_q <= p2_d;
    end
  end

  // Labelling. The stored labels are one hit old, so each is tested against the previous hit's
  // labels in the same compare level as the slot-to-slot tests, and the rest is selection.
  logic     [NumNeighbours-1:0]                    inset;
  logic     [NumNeighbours-1:0][NumNeighbours-1:0] same_raw;
  logic     [NumNeighbours-1:0][NumNeighbours-1:0] same;
  logic     [NumNeighbours-1:0]                    nb_valid;
  logic     [NumNeighbours-1:0][   LabelWidth-1:0] nb_label;
  logic     [NumNeighbours-1:0]                    first_slot;
  logic                                            hit;
  logic                                            any_neighbour;
  label_t                                          survivor;
  logic     [NumNeighbours-1:0]                    absorbed;
  logic     [NumNeighbours-1:0]                    member;
  logic     [   NumEntries-1:0]                    close_vec;
  logic     [   NumEntries-1:0]                    free_vec;
  logic                                            table_full;
  logic                                            overflow;
  label_t                                          alloc_label;
  label_t                                          new_label;
  logic                                            in_last_col;
  logic                                            at_last_col;
  logic                                            in_first_col;
  relabel_t                                        change;

  assign hit = p2_q.valid;
  assign at_last_col = (p2_q.x == LocalColWidth'(LastLocalCol));
  assign in_last_col = HasLast && at_last_col;
  assign in_first_col = HasFirst && (p2_q.x == '0);
  assign close_vec = hit ? (open_q & key_passed_q) : '0;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      logic absorbed_before;
      absorbed_before = 1'b0;
      for (int j = 0; j < NumNeighbours; j++) begin
        if (p3_q.absorbed[j] && p3_q.labels[j] == p2_q.nb_label[k]) absorbed_before = 1'b1;
        same_raw[j][k] = (p2_q.nb_label[j] == p2_q.nb_label[k]);
      end
      inset[k] = p2_q.nb_forward[k] || absorbed_before || (p2_q.nb_label[k] == p3_q.label);
    end
  end

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) begin
      logic base_valid;
      nb_label[k] = inset[k] ? p3_q.label : p2_q.nb_label[k];
      if (p2_q.nb_forward[k]) begin
        base_valid = p3_q.valid && !p3_q.overflow;
      end else begin
        base_valid = p2_q.nb_valid[k];
      end
      nb_valid[k] = hit && base_valid;
      for (int j = 0; j < NumNeighbours; j++) begin
        same[j][k] = (inset[j] && inset[k]) || (!inset[j] && !inset[k] && same_raw[j][k]);
      end
    end
  end

  always_comb begin
    any_neighbour = |nb_valid;
    for (int k = 0; k < NumNeighbours; k++) begin
      first_slot[k] = nb_valid[k];
      for (int j = 0; j < k; j++) begin
        if (nb_valid[j]) first_slot[k] = 1'b0;
      end
    end
    survivor = '0;
    for (int k = 0; k < NumNeighbours; k++) begin
      logic joins_first;
      logic seen_before;
      if (first_slot[k]) survivor = nb_label[k];
      joins_first = 1'b0;
      seen_before = 1'b0;
      for (int j = 0; j < NumNeighbours; j++) begin
        if (first_slot[j] && same[j][k]) joins_first = 1'b1;
        if (j < k && nb_valid[j] && same[j][k]) seen_before = 1'b1;
      end
      absorbed[k] = nb_valid[k] && !joins_first;
      member[k]   = nb_valid[k] && !seen_before;
    end
  end

  assign free_vec = ~(open_q | wait_q);
  assign table_full = (ones_sat3(~(open_q & ~close_vec)) < 2'd3);
  assign overflow = hit && !any_neighbour && table_full;
  assign alloc_label = first_set(free_vec);
  assign new_label = any_neighbour ? survivor : alloc_label;
  assign key_written = (hit && !overflow) ? (NumEntries'(1) << new_label) : '0;

  // Merges and closes of this hit, applied to every stored label
  always_comb begin
    change.absorbed = absorbed;
    change.inset = inset;
    change.raw = p2_q.nb_label;
    change.previous = p3_q.label;
    change.survivor = new_label;
  end

  always_comb begin
    p3_d = '0;
    p3_d.valid = hit;
    p3_d.overflow = overflow;
    p3_d.label = new_label;
    p3_d.absorbed = absorbed;
    p3_d.labels = nb_label;
    p3_d.member = member;
    p3_d.x = p2_q.x;
    p3_d.y = p2_q.y;
    p3_d.time_rel = p2_q.time_rel;
    p3_d.tot = p2_q.tot;
    p3_d.close_key = p2_q.close_key;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_q <= '0;
    end else begin
      p3_q <= p3_d;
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
      stored_passed[entry] = (key_q[entry] < p1_q.pos_key);
    end
    record_writes  = p3_q.valid && !p3_q.overflow;
    record_written = record_writes ? (NumEntries'(1) << p3_q.label) : '0;

    // Key written by the record stage now
    record_passed  = (p3_q.close_key < p1_q.pos_key);
    if (p3_q.x == LocalColWidth'(LastLocalCol)) begin
      for (int k = 0; k < NumNeighbours; k++) begin
        if (p3_q.member[k] && !stored_passed[p3_q.labels[k]]) record_passed = 1'b0;
      end
    end
    if (!record_writes) record_passed = stored_passed[p3_q.label];

    // Key written by the record stage in the next cycle
    label_passed = (p2_q.close_key < p1_q.pos_key);
    if (at_last_col) begin
      for (int k = 0; k < NumNeighbours; k++) begin
        if (nb_valid[k] && !(inset[k] ? record_passed : stored_passed[p2_q.nb_label[k]])) begin
          label_passed = 1'b0;
        end
      end
    end

    for (int entry = 0; entry < NumEntries; entry++) begin
      if (key_written[entry]) begin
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

  // Emission select, oldest close group first
  logic   [NumEntries-1:0] emit_candidates;
  logic   [NumEntries-1:0] tag_waiting;
  logic   [NumEntries-1:0] group_waiting;
  logic                    select;
  logic                    group_last;
  label_t                  select_label;
  logic   [NumEntries-1:0] now_waiting;
  logic   [NumEntries-1:0] now_flushed;
  logic                    group_issue;
  logic                    flush_issue;
  logic   [GroupWidth-1:0] flush_group;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      tag_waiting[entry] = wait_q[entry] && tag_q[entry] == ctrl_q.emit_tag;
      group_waiting[entry] = wait_q[entry] && group_q[entry] == ctrl_q.emit_group;
      emit_candidates[entry] = tag_waiting[entry] && group_waiting[entry];
    end
  end

  assign select = (|emit_candidates) && emit_ready_i;
  assign select_label = first_set(emit_candidates);
  assign group_last = select && ones_sat3(emit_candidates) == 2'd1;

  // Table state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      wait_q  <= '0;
      tag_q   <= '0;
      group_q <= '0;
    end else begin
      logic [NumEntries-1:0] open_next;
      logic [NumEntries-1:0] wait_next;
      open_next = open_q;
      wait_next = wait_q;
      if (select) wait_next[select_label] = 1'b0;
      if (hit) begin
        open_next = open_next & ~close_vec;
        wait_next = wait_next | close_vec;
        for (int k = 0; k < NumNeighbours; k++) begin
          if (absorbed[k]) open_next[nb_label[k]] = 1'b0;
        end
        if (overflow) begin
          wait_next[alloc_label] = 1'b1;
          tag_q[alloc_label] <= ctrl_q.in_tag;
        end else begin
          open_next[new_label] = 1'b1;
          tag_q[new_label] <= ctrl_q.in_tag;
        end
      end
      if (p2_q.last) begin
        wait_next = wait_next | open_next;
        open_next = '0;
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (now_waiting[entry]) group_q[entry] <= ctrl_q.issue_group;
        if (now_flushed[entry]) group_q[entry] <= flush_group;
      end
      open_q <= open_next;
      wait_q <= wait_next;
    end
  end

  // The closes at a hit form one close group, and the crossing-end flush that comes with the hit
  // forms the next, so that the hit's closes leave first
  always_comb begin
    now_waiting = '0;
    now_flushed = '0;
    if (hit) begin
      now_waiting = close_vec;
      if (overflow) now_waiting[alloc_label] = 1'b1;
    end
    if (p2_q.last) begin
      now_flushed = open_q & ~close_vec;
      if (hit && !overflow) now_flushed[new_label] = 1'b1;
      for (int k = 0; k < NumNeighbours; k++) begin
        if (absorbed[k]) now_flushed[nb_label[k]] = 1'b0;
      end
    end
  end

  assign group_issue = |now_waiting;
  assign flush_issue = |now_flushed;
  assign flush_group = ctrl_q.issue_group + GroupWidth'(group_issue);

  // Line buffer with relabel on merge
  function automatic line_entry_t relabel(input line_entry_t entry, input relabel_t update);
    line_entry_t result;
    result = entry;
    if (merged_away(update.absorbed, update.inset, update.raw, update.previous, entry.label)) begin
      result.label = update.survivor;
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      over_q <= '0;
      over_row_q <= '0;
    end else if (p2_q.last) begin
      for (int row = 0; row < NumRows; row++) line_q[row].valid <= 1'b0;
      over_q.valid <= 1'b0;
    end else begin
      for (int row = 0; row < NumRows; row++) begin
        line_q[row] <= relabel(line_q[row], change);
      end
      over_q <= relabel(over_q, change);
      if (hit) begin
        line_q[p2_q.y] <= '{
            valid: !overflow,
            col: p2_q.x,
            time_rel: p2_q.time_rel,
            label: new_label
        };
        over_q <= relabel(line_q[p2_q.y], change);
        over_row_q <= p2_q.y;
      end
    end
  end

  // Record update. Every pair of operands is compared at once, so a minimum or maximum over the
  // hit and its four neighbours costs one compare.
  raw_t merged_record;
  logic rec_unused;

  always_comb begin
    raw_t [NumNeighbours-1:0] other;
    fold_t col_values;
    fold_t row_values;
    fold_t time_values;
    fold_t first_values;
    logic [NumFold-1:0] part;
    logic [NumFold-1:0] first_part;
    logic [ColWidth-1:0] hit_col;
    logic hit_first;
    logic hit_last;

    hit_col = BusFirstCol | ColWidth'(p3_q.x);
    hit_first = !p3_q.overflow && p3_q.x == '0;
    hit_last = !p3_q.overflow && HasLast && p3_q.x == LocalColWidth'(LastLocalCol);
    rec_unused = 1'b0;
    part = {p3_q.member, 1'b1};
    first_part = {NumNeighbours'(0), hit_first};
    col_values = '0;
    row_values = '0;
    time_values = '0;
    first_values = '0;
    col_values[0] = FoldWidth'(hit_col);
    row_values[0] = FoldWidth'(p3_q.y);
    time_values[0] = FoldWidth'(p3_q.time_rel);
    first_values[0] = FoldWidth'(p3_q.y);
    for (int k = 0; k < NumNeighbours; k++) begin
      other[k] = rec_q[p3_q.labels[k]];
      rec_unused = rec_unused ^ (^other[k]);
      col_values[k+1] = FoldWidth'(other[k].col_min);
      row_values[k+1] = FoldWidth'(other[k].row_min);
      time_values[k+1] = FoldWidth'(other[k].time_min);
      first_values[k+1] = FoldWidth'(other[k].first_row_max);
      first_part[k+1] = p3_q.member[k] && other[k].in_first;
    end

    merged_record = '0;
    merged_record.col_min = ColWidth'(pick_value(col_values, pick(col_values, part, 1'b0)));
    merged_record.col_max = hit_col;
    merged_record.row_min = RowWidth'(pick_value(row_values, pick(row_values, part, 1'b0)));
    merged_record.time_min = TimeWidth'(pick_value(time_values, pick(time_values, part, 1'b0)));
    merged_record.tot_sum = TotSumWidth'(p3_q.tot);
    merged_record.overflow = p3_q.overflow;
    merged_record.in_first = |first_part;
    merged_record.first_row_max =
        RowWidth'(pick_value(first_values, pick(first_values, first_part, 1'b1)));
    for (int k = 0; k < NumNeighbours; k++) row_values[k+1] = FoldWidth'(other[k].row_max);
    merged_record.row_max = RowWidth'(pick_value(row_values, pick(row_values, part, 1'b1)));

    // Every later hit of a cluster that reached the last column is in that column too
    merged_record.in_last = hit_last;
    merged_record.last_row_max = hit_last ? p3_q.y : '0;
  end

  always_ff @(posedge clk_i) begin
    if (p3_q.valid) begin
      rec_q[p3_q.label] <= merged_record;
    end
  end

  // Close key of the surviving entry. In the last column the key row is the largest over the hit
  // and its members, because a member can still reach further down through the column before.
  key_t folded_key;
  logic member_key_off_column;

  always_comb begin
    fold_t key_rows;
    key_rows = '0;
    member_key_off_column = 1'b0;
    key_rows[0] = FoldWidth'(p3_q.close_key[RowWidth:0]);
    for (int k = 0; k < NumNeighbours; k++) begin
      key_rows[k+1] = FoldWidth'(key_q[p3_q.labels[k]][RowWidth:0]);
      if (p3_q.member[k] && key_q[p3_q.labels[k]][KeyWidth-1:RowWidth+1] !=
          p3_q.close_key[KeyWidth-1:RowWidth+1]) begin
        member_key_off_column = 1'b1;
      end
    end
    folded_key = p3_q.close_key;
    if (p3_q.x == LocalColWidth'(LastLocalCol)) begin
      folded_key[RowWidth:0] = (RowWidth + 1)
          '(pick_value(key_rows, pick(key_rows, {p3_q.member, 1'b1}, 1'b1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else if (p3_q.valid && !p3_q.overflow) begin
      key_q[p3_q.label] <= folded_key;
    end
  end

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
      t2_moves[j] = p3_q.absorbed[j] && p3_q.labels[j] == t2_q.target;
      if (t2_moves[j]) t2_moved = 1'b1;
    end
  end

  // Find now whether the survivor of the labelling hit absorbs the operand that reaches the last
  // add in the next cycle, so that the add needs no compare
  always_comb begin
    logic is_previous;
    is_previous = (t2_q.target == p3_q.label);
    t3_redirect = 1'b0;
    for (int k = 0; k < NumNeighbours; k++) begin
      logic target_here;
      if (t2_moved) begin
        target_here = inset[k];
      end else if (inset[k]) begin
        target_here = is_previous;
      end else begin
        target_here = (t2_q.target == p2_q.nb_label[k]);
      end
      if (absorbed[k] && target_here) t3_redirect = 1'b1;
    end
  end

  assign t3_target = t3_q.redirect ? p3_q.label : t3_q.target;

  logic [NumNeighbours-1:0] t3_hits_absorbed;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) t3_hits_absorbed[k] = (p3_q.labels[k] == t3_target);
  end

  tot_t [NumNeighbours-1:1] absorbed_tot;

  always_comb begin
    for (int k = 1; k < NumNeighbours; k++) begin
      absorbed_tot[k] = (p3_q.absorbed[k] && p3_q.member[k]) ? tot_q[p3_q.labels[k]] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q <= '0;
      t3_q <= '0;
    end else begin
      t2_q.valid <= p3_q.valid && !p3_q.overflow;
      t2_q.target <= p3_q.label;
      t2_q.first <= add_sat(TotSumWidth'(p3_q.tot), absorbed_tot[1]);
      t2_q.second <= add_sat(absorbed_tot[2], absorbed_tot[3]);
      t3_q.valid <= t2_q.valid;
      t3_q.target <= t2_moved ? p3_q.label : t2_q.target;
      t3_q.total <= add_sat(t2_q.first, t2_q.second);
      t3_q.redirect <= t3_redirect;
    end
  end

  // Emission pipeline
  logic                   e1_valid_q;
  label_t                 e1_label_q;
  logic   [SlotWidth-1:0] e1_tag_q;
  raw_t                   e1_record;
  logic   [  FragWidth:0] frag_counter_q;
  logic   [  FragWidth:0] last_frag_counter_q;

  typedef struct packed {
    logic                 valid;
    raw_t                 record;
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
    raw_t                 record;
    logic [SlotWidth-1:0] tag;
    logic [FragWidth-1:0] frag;
    logic [FragWidth-1:0] last_frag;
    logic [ColWidth:0]    col_limit;
    logic [RowWidth:0]    row_limit;
  } e3_t;

  e2_t  e2_q;
  e3_t  e3_q;
  tot_t e2_tot;

  assign e1_record = rec_q[e1_label_q];
  assign e1_bypass = t2_q.valid && t2_q.target == e1_label_q;
  assign e2_tot = add_sat(tot_q[e2_q.label], (e2_q.bypass && t3_q.valid) ? t3_q.total : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_q <= '0;
    end else begin
      if (t3_q.valid) tot_q[t3_target] <= add_sat(tot_q[t3_target], t3_q.total);
      for (int k = 0; k < NumNeighbours; k++) begin
        if (p3_q.absorbed[k]) tot_q[p3_q.labels[k]] <= '0;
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
      frag_counter_q <= '0;
      last_frag_counter_q <= '0;
    end else begin
      e1_valid_q <= select;
      e1_label_q <= select_label;
      e1_tag_q <= ctrl_q.emit_tag;
      e2_q.valid <= e1_valid_q;
      e2_q.record <= e1_record;
      e2_q.label <= e1_label_q;
      e2_q.bypass <= e1_bypass;
      e2_q.tag <= e1_tag_q;
      e2_q.frag <= frag_counter_q[FragWidth-1:0];
      e2_q.last_frag <= last_frag_counter_q[FragWidth-1:0];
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
      if (done_o) begin
        frag_counter_q <= '0;
      end else if (e1_valid_q && e1_record.in_first && !e1_record.overflow) begin
        frag_counter_q <= frag_counter_q + 1'b1;
      end
      if (done_o) begin
        last_frag_counter_q <= '0;
      end else if (e1_valid_q && e1_record.in_last && !e1_record.overflow) begin
        last_frag_counter_q <= last_frag_counter_q + 1'b1;
      end
    end
  end

  assign emit_valid_o = e3_q.valid;
  assign emit_o = e3_q.record;
  assign emit_tag_o = e3_q.tag;
  assign emit_frag_o = e3_q.frag;
  assign emit_last_frag_o = e3_q.last_frag;
  assign emit_wide_o = ({1'b0, e3_q.record.col_max} >= e3_q.col_limit) ||
                       ({1'b0, e3_q.record.row_max} >= e3_q.row_limit);

  // First-column rows of each crossing, relabelled until their fragment leaves
  logic scan_active;
  logic scan_clear;
  logic [SlotWidth-1:0] scan_bank;
  logic [BankWidth-1:0] in_index;
  logic [BankWidth-1:0] e1_index;
  logic [BankWidth-1:0] scan_index;

  assign in_index   = ctrl_q.in_tag[BankWidth-1:0];
  assign e1_index   = e1_tag_q[BankWidth-1:0];
  assign scan_index = ctrl_q.scan_tag[BankWidth-1:0];

  if (HasFirst) begin : g_first
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          for (int row = 0; row < NumRows; row++) first_q[bank][row] <= '0;
        end
      end else begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          for (int row = 0; row < NumRows; row++) begin
            first_entry_t entry;
            logic finalize;
            entry = first_q[bank][row];
            // An absorbed label is still open, so it is never the label that leaves
            finalize = !entry.final_label && e1_valid_q && bank == int'(e1_index) &&
                       entry.label == FragWidth'(e1_label_q);
            if (!entry.final_label && bank == int'(in_index) &&
                entry.label[FragWidth-1:LabelWidth] == '0 &&
                merged_away(
                    change.absorbed,
                    change.inset,
                    change.raw,
                    change.previous,
                    entry.label[LabelWidth-1:0]
                )) begin
              entry.label = FragWidth'(survivor);
            end
            if (finalize) begin
              entry.label = frag_counter_q[FragWidth-1:0];
              entry.final_label = 1'b1;
            end
            if (scan_clear && bank == int'(scan_index)) begin
              entry.present = 1'b0;
            end
            first_q[bank][row] <= entry;
          end
        end
        if (hit && in_first_col && !overflow) begin
          first_q[in_index][p2_q.y] <= '{
              present: 1'b1,
              final_label: 1'b0,
              time_rel: p2_q.time_rel,
              label: FragWidth'(new_label)
          };
        end
      end
    end
  end else begin : g_no_first
    always_comb begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int row = 0; row < NumRows; row++) first_q[bank][row] = '0;
      end
    end
  end

  // Crossing sequencing
  logic emit_done;

  assign emit_done = ctrl_q.ended[ctrl_q.emit_tag] && !(|tag_waiting) && !e1_valid_q &&
                     !e2_q.valid && !e3_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      done_tag_o <= '0;
    end else begin
      done_o <= emit_done;
      done_tag_o <= ctrl_q.emit_tag;
    end
  end

  assign overflow_o = overflow;
  assign overflow_tag_o = ctrl_q.in_tag;

  // First-column run scan, row by row once the column is complete and each row's fragment has left
  typedef struct packed {
    logic                 valid;
    run_t                 run;
    logic [SlotWidth-1:0] tag;
  } run_out_t;

  run_out_t                     run_q;
  logic         [ RowWidth-1:0] scan_row_q;
  logic         [ RowWidth-1:0] scan_next_q;
  logic         [ RowWidth-1:0] scan_first_q;
  logic         [TimeWidth-1:0] scan_time_q;
  logic                         scan_free;
  logic         [  NumRows-1:0] bank_present;
  logic                         next_found;
  logic         [ RowWidth-1:0] next_row;
  logic                         continues;
  first_entry_t                 entry_here;
  first_entry_t                 entry_next;
  first_entry_t                 entry_found;
  logic                         scan_seek;
  logic                         scan_load;
  logic                         scan_extend;
  logic                         scan_break;
  logic                         scan_close;

  assign scan_bank   = ctrl_q.scan_tag;
  assign scan_active = HasFirst && ctrl_q.column_done[ctrl_q.scan_tag];
  assign scan_free   = !run_q.valid || run_ready_i;

  always_comb begin
    logic searching;
    searching = !ctrl_q.scan_started && !ctrl_q.scan_loading;
    for (int row = 0; row < NumRows; row++) begin
      bank_present[row] = first_q[scan_index][row].present &&
                          (searching || RowWidth'(row) > scan_row_q);
    end
    next_found = 1'b0;
    next_row   = '0;
    for (int row = NumRows - 1; row >= 0; row--) begin
      if (bank_present[row]) begin
        next_found = 1'b1;
        next_row   = RowWidth'(row);
      end
    end
    entry_here = first_q[scan_index][scan_row_q];
    entry_next = first_q[scan_index][scan_next_q];
    entry_found = first_q[scan_index][next_row];
    // A row whose fragment is still open belongs to another fragment than the closed one above it
    continues = (scan_row_q != '1) && entry_next.present && entry_next.final_label &&
                entry_next.label == entry_here.label;
  end

  // Scan actions of this cycle
  always_comb begin
    scan_seek   = 1'b0;
    scan_load   = 1'b0;
    scan_extend = 1'b0;
    scan_break  = 1'b0;
    scan_close  = 1'b0;
    if (scan_active) begin
      if (ctrl_q.scan_ending) begin
        scan_close = scan_free;
      end else if (ctrl_q.scan_loading) begin
        scan_load = entry_here.final_label;
      end else if (!ctrl_q.scan_started) begin
        scan_seek = 1'b1;
      end else if (continues) begin
        scan_extend = 1'b1;
      end else begin
        scan_break = scan_free;
      end
    end
  end

  assign scan_clear = scan_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      scan_row_q <= '0;
      scan_next_q <= RowWidth'(1);
      scan_first_q <= '0;
      scan_time_q <= '0;
    end else begin
      if (run_q.valid && run_ready_i) run_q.valid <= 1'b0;
      if (scan_close) begin
        run_q.valid <= 1'b1;
        run_q.run   <= '{first: '0, last: '0, time_min: '0, eoc: 1'b1, frag: '0};
        run_q.tag   <= scan_bank;
      end
      if (scan_break) begin
        run_q.valid <= 1'b1;
        run_q.run <= '{
            first: scan_first_q,
            last: scan_row_q,
            time_min: scan_time_q,
            eoc: 1'b0,
            frag: entry_here.label
        };
        run_q.tag <= scan_bank;
      end
      if ((scan_seek || scan_break) && next_found) begin
        scan_row_q   <= next_row;
        scan_next_q  <= next_row + 1'b1;
        scan_first_q <= next_row;
        scan_time_q  <= entry_found.time_rel;
      end
      if (scan_load) begin
        scan_first_q <= scan_row_q;
        scan_time_q  <= entry_here.time_rel;
      end
      if (scan_extend) begin
        scan_row_q  <= scan_next_q;
        scan_next_q <= scan_next_q + 1'b1;
        scan_time_q <= min_time(scan_time_q, entry_next.time_rel);
      end
    end
  end

  assign run_valid_o = run_q.valid;
  assign run_o = run_q.run;
  assign run_tag_o = run_q.tag;

  // Next control state
  always_comb begin
    ctrl_d = ctrl_q;
    // Mark the first column complete once per crossing, at its first later hit or at its end
    if (!ctrl_q.column_passed && (p2_q.last || (hit && p2_q.x != '0))) begin
      ctrl_d.column_done[ctrl_q.in_tag] = 1'b1;
      ctrl_d.column_passed = 1'b1;
    end
    if (p2_q.last) begin
      ctrl_d.ended[ctrl_q.in_tag] = 1'b1;
      ctrl_d.column_passed = 1'b0;
      ctrl_d.in_tag = ctrl_q.in_tag + 1'b1;
    end
    ctrl_d.issue_group = ctrl_q.issue_group + GroupWidth'(group_issue) + GroupWidth'(flush_issue);
    if (group_last) ctrl_d.emit_group = ctrl_q.emit_group + 1'b1;
    if (emit_done) begin
      ctrl_d.ended[ctrl_q.emit_tag] = 1'b0;
      ctrl_d.emit_tag = ctrl_q.emit_tag + 1'b1;
    end
    if (scan_close) begin
      ctrl_d.column_done[ctrl_q.scan_tag] = 1'b0;
      ctrl_d.scan_tag = ctrl_q.scan_tag + 1'b1;
      ctrl_d.scan_ending = 1'b0;
    end
    if (scan_load) begin
      ctrl_d.scan_loading = 1'b0;
      ctrl_d.scan_started = 1'b1;
    end
    if (scan_seek || scan_break) begin
      ctrl_d.scan_ending  = !next_found;
      ctrl_d.scan_started = next_found && entry_found.final_label;
      ctrl_d.scan_loading = next_found && !entry_found.final_label;
    end
    if (!HasFirst) begin
      ctrl_d.column_done = '0;
      ctrl_d.column_passed = 1'b0;
      ctrl_d.scan_tag = '0;
      ctrl_d.scan_started = 1'b0;
      ctrl_d.scan_loading = 1'b0;
      ctrl_d.scan_ending = 1'b0;
    end
  end

  // Last-column rows of each crossing, relabelled until their fragment leaves, and their run scan.
  // A row is written when its hit is labelled, so every row above a present row has been swept and
  // the scan can walk the column while the bus still streams it.
  typedef struct packed {
    logic [SlotWidth-1:0] scan_tag;
    logic [RowWidth:0]    floor;
    logic                 loading;
    logic                 running;
    logic                 ending;
  } last_ctrl_t;

  logic last_seu;

  if (HasLast) begin : g_last
    first_entry_t [ NumBanks-1:0][NumRows-1:0] rows_q;
    last_ctrl_t                                last_ctrl_q;
    last_ctrl_t                                last_ctrl_d;
    run_out_t                                  last_run_q;
    logic         [ RowWidth-1:0]              last_row_q;
    logic         [ RowWidth-1:0]              last_next_q;
    logic         [ RowWidth-1:0]              last_first_q;
    logic         [TimeWidth-1:0]              last_time_q;
    logic         [BankWidth-1:0]              last_index;
    logic         [  NumRows-1:0]              eligible;
    logic                                      found;
    logic         [ RowWidth-1:0]              found_row;
    logic                                      last_continues;
    logic                                      last_free;
    logic                                      all_swept;
    first_entry_t                              here;
    first_entry_t                              below;
    first_entry_t                              found_entry;
    logic                                      last_seek;
    logic                                      last_load;
    logic                                      last_extend;
    logic                                      last_break;
    logic                                      last_close;

    hsl_tmr_reg #(
        .Width($bits(last_ctrl_t))
    ) u_last_ctrl (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (1'b1),
        .d_i       (last_ctrl_d),
        .q_o       (last_ctrl_q),
        .mismatch_o(last_seu)
    );

    assign last_index = last_ctrl_q.scan_tag[BankWidth-1:0];
    assign all_swept  = (last_ctrl_q.scan_tag != ctrl_q.in_tag);
    assign last_free  = !last_run_q.valid || last_run_ready_i;

    // Rows: write, relabel, finalize and clear
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          for (int row = 0; row < NumRows; row++) rows_q[bank][row] <= '0;
        end
      end else begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          for (int row = 0; row < NumRows; row++) begin
            first_entry_t entry;
            logic finalize;
            entry = rows_q[bank][row];
            finalize = !entry.final_label && e1_valid_q && bank == int'(e1_index) &&
                       entry.label == FragWidth'(e1_label_q);
            if (!entry.final_label && bank == int'(in_index) &&
                entry.label[FragWidth-1:LabelWidth] == '0 &&
                merged_away(
                    change.absorbed,
                    change.inset,
                    change.raw,
                    change.previous,
                    entry.label[LabelWidth-1:0]
                )) begin
              entry.label = FragWidth'(survivor);
            end
            if (finalize) begin
              entry.label = last_frag_counter_q[FragWidth-1:0];
              entry.final_label = 1'b1;
            end
            if (last_close && bank == int'(last_index)) begin
              entry.present = 1'b0;
            end
            rows_q[bank][row] <= entry;
          end
        end
        if (hit && in_last_col && !overflow) begin
          rows_q[in_index][p2_q.y] <= '{
              present: 1'b1,
              final_label: 1'b0,
              time_rel: p2_q.time_rel,
              label: FragWidth'(new_label)
          };
        end
      end
    end

    // Next present row at or below the floor
    always_comb begin
      for (int row = 0; row < NumRows; row++) begin
        eligible[row] = rows_q[last_index][row].present &&
                        (RowWidth + 1)'(row) >= last_ctrl_q.floor;
      end
      found = 1'b0;
      found_row = '0;
      for (int row = NumRows - 1; row >= 0; row--) begin
        if (eligible[row]) begin
          found = 1'b1;
          found_row = RowWidth'(row);
        end
      end
      here = rows_q[last_index][last_row_q];
      below = rows_q[last_index][last_next_q];
      found_entry = rows_q[last_index][found_row];
      last_continues = (last_row_q != '1) && below.present && below.final_label &&
                       below.label == here.label;
    end

    // Scan actions of this cycle
    always_comb begin
      last_seek   = 1'b0;
      last_load   = 1'b0;
      last_extend = 1'b0;
      last_break  = 1'b0;
      last_close  = 1'b0;
      if (last_ctrl_q.ending) begin
        last_close = last_free;
      end else if (last_ctrl_q.loading) begin
        last_load = here.final_label;
      end else if (!last_ctrl_q.running) begin
        last_seek = 1'b1;
      end else if (last_continues) begin
        last_extend = 1'b1;
      end else begin
        last_break = last_free;
      end
    end

    always_comb begin
      last_ctrl_d = last_ctrl_q;
      if (last_seek || last_break) begin
        last_ctrl_d.running = found && found_entry.final_label;
        last_ctrl_d.loading = found && !found_entry.final_label;
        // The column ends only once the crossing has left the input
        last_ctrl_d.ending  = !found && all_swept;
        if (found) last_ctrl_d.floor = {1'b0, found_row} + 1'b1;
      end
      if (last_load) begin
        last_ctrl_d.loading = 1'b0;
        last_ctrl_d.running = 1'b1;
      end
      if (last_extend) last_ctrl_d.floor = {1'b0, last_next_q} + 1'b1;
      if (last_close) begin
        last_ctrl_d.ending = 1'b0;
        last_ctrl_d.floor = '0;
        last_ctrl_d.scan_tag = last_ctrl_q.scan_tag + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_run_q   <= '0;
        last_row_q   <= '0;
        last_next_q  <= RowWidth'(1);
        last_first_q <= '0;
        last_time_q  <= '0;
      end else begin
        if (last_run_q.valid && last_run_ready_i) last_run_q.valid <= 1'b0;
        if (last_close) begin
          last_run_q.valid <= 1'b1;
          last_run_q.run   <= '{first: '0, last: '0, time_min: '0, eoc: 1'b1, frag: '0};
          last_run_q.tag   <= last_ctrl_q.scan_tag;
        end
        if (last_break) begin
          last_run_q.valid <= 1'b1;
          last_run_q.run <= '{
              first: last_first_q,
              last: last_row_q,
              time_min: last_time_q,
              eoc: 1'b0,
              frag: here.label
          };
          last_run_q.tag <= last_ctrl_q.scan_tag;
        end
        if ((last_seek || last_break) && found) begin
          last_row_q   <= found_row;
          last_next_q  <= found_row + 1'b1;
          last_first_q <= found_row;
          last_time_q  <= found_entry.time_rel;
        end
        if (last_load) begin
          last_first_q <= last_row_q;
          last_time_q  <= here.time_rel;
        end
        if (last_extend) begin
          last_row_q  <= last_next_q;
          last_next_q <= last_next_q + 1'b1;
          last_time_q <= min_time(last_time_q, below.time_rel);
        end
      end
    end

    assign last_run_valid_o = last_run_q.valid;
    assign last_run_o = last_run_q.run;
    assign last_run_tag_o = last_run_q.tag;

    logic last_unused;
    assign last_unused = ^{here, found_entry};

    `HSL_ASSERT_NEVER(LastColumnBankBusy,
                      hit && in_last_col && !overflow && 32'(SlotWidth'(ctrl_q.in_tag - last_ctrl_q.scan_tag)) >= NumBanks,
                      clk_i, rst_ni)
    `HSL_ASSERT_NEVER(LastRunRowStillOpen, last_break && !here.final_label, clk_i, rst_ni)
    `HSL_ASSERT_KNOWN(LastRunKnown, last_run_valid_o, clk_i, rst_ni)
  end else begin : g_no_last
    logic no_last_unused;
    assign no_last_unused = ^{last_run_ready_i, in_last_col};
    assign last_seu = 1'b0;
    assign last_run_valid_o = 1'b0;
    assign last_run_o = '0;
    assign last_run_tag_o = '0;
  end

  assign seu_o = ctrl_seu || last_seu;

  // A hit never touches a cluster that closes at its position
  logic [NumNeighbours-1:0] nb_closing;

  always_comb begin
    for (int k = 0; k < NumNeighbours; k++) nb_closing[k] = close_vec[nb_label[k]];
  end

  // Fields read only by other units
  logic unused;
  assign unused = ^{rec_unused, entry_here, entry_next, entry_found, scan_clear, in_index, e1_index};

  // Assertions
  `HSL_ASSERT_NEVER(AllocWithoutFree, hit && !any_neighbour && !(|free_vec), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(NeighbourClosing, hit && (nb_valid & nb_closing) != '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(MemberKeyOffColumn,
                    p3_q.valid && p3_q.x == LocalColWidth'(LastLocalCol) && member_key_off_column,
                    clk_i, rst_ni)
  `HSL_ASSERT_NEVER(
      FirstColumnBankBusy,
      hit && in_first_col && !overflow && 32'(SlotWidth'(ctrl_q.in_tag - ctrl_q.scan_tag)) >= NumBanks,
      clk_i, rst_ni)
  `HSL_ASSERT_NEVER(NewCrossingOverPending, p2_q.last && ctrl_q.ended[ctrl_q.in_tag], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(OpenAndWaiting, (open_q & wait_q) != '0, clk_i, rst_ni)
  `HSL_ASSERT(OpenWithinLimit, ones_sat3(~open_q) >= 2'd2, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(EmptyGroupInLine, !(|group_waiting) && ctrl_q.emit_group != ctrl_q.issue_group,
                    clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RunRowStillOpen, scan_break && !entry_here.final_label, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(EmitKnown, {emit_valid_o, done_o, run_valid_o, overflow_o}, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FirstSlotAbsorbed, p3_q.absorbed[0], clk_i, rst_ni)
  `HSL_ASSERT_NEVER(SumIntoAbsorbed, t3_q.valid && (p3_q.absorbed & t3_hits_absorbed) != '0, clk_i,
                    rst_ni)
  `HSL_ASSERT_NEVER(SumAfterRead,
                    e2_q.valid && t3_q.valid && t3_target == e2_q.label && !e2_q.bypass, clk_i,
                    rst_ni)

endmodule
