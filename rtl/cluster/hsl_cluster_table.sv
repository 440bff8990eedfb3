// Open-cluster table and emission select

module hsl_cluster_table
  import hsl_pkg::*;
#(
    parameter int unsigned NumEntries = OpenClusterEntries + 2,
    parameter int unsigned NumNeighbours = 4,
    localparam int unsigned LabelWidth = $clog2(NumEntries),
    localparam int unsigned GroupWidth = $clog2(NumEntries) + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     hit_i,
    input  logic                                     last_i,
    input  logic                                     same_column_i,
    input  logic                                     next_column_i,
    input  logic                                     any_neighbour_i,
    input  logic [   LabelWidth-1:0]                 survivor_i,
    input  logic [NumNeighbours-1:0]                 absorbed_i,
    input  logic [NumNeighbours-1:0][LabelWidth-1:0] neighbour_label_i,
    input  logic [   NumEntries-1:0]                 key_passed_i,
    input  logic [    SlotWidth-1:0]                 in_tag_i,
    input  logic [    SlotWidth-1:0]                 emit_tag_i,
    input  logic [   GroupWidth-1:0]                 issue_group_i,
    input  logic [   GroupWidth-1:0]                 emit_group_i,
    input  logic                                     emit_ready_i,
    output logic                                     overflow_o,
    output logic [   LabelWidth-1:0]                 new_label_o,
    output logic [   NumEntries-1:0]                 key_written_o,
    output logic [   NumEntries-1:0]                 close_o,
    output logic [   NumEntries-1:0]                 taken_o,
    output logic                                     select_o,
    output logic [   LabelWidth-1:0]                 select_label_o,
    output logic                                     tag_waiting_o,
    output logic                                     tag_last_o,
    output logic [   GroupWidth-1:0]                 issue_group_o,
    output logic [   GroupWidth-1:0]                 emit_group_o
);

  `include "hsl_assert.svh"

  typedef logic [LabelWidth-1:0] label_t;

  localparam int unsigned CountLeaves = 2 ** $clog2(NumEntries);

  // Count of ones, saturated at three, added in a tree of pairs so it stays shallow
  function automatic logic [1:0] ones_sat3(input logic [NumEntries-1:0] bits);
    logic [CountLeaves-1:0][1:0] count;
    count = '0;
    for (int index = 0; index < NumEntries; index++) begin
      count[index] = {1'b0, bits[index]};
    end
    for (int width = CountLeaves / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        logic [2:0] sum;
        sum = count[2*index] + count[2*index+1];
        count[index] = (sum > 3'd3) ? 2'd3 : sum[1:0];
      end
    end
    return count[0];
  endfunction

  // Whether two or more bits are set, found in a tree of pairs without a count
  function automatic logic several_set(input logic [NumEntries-1:0] bits);
    logic [CountLeaves-1:0] any;
    logic [CountLeaves-1:0] many;
    any  = '0;
    many = '0;
    for (int index = 0; index < NumEntries; index++) any[index] = bits[index];
    for (int width = CountLeaves / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        many[index] = many[2*index] || many[2*index+1] || (any[2*index] && any[2*index+1]);
        any[index]  = any[2*index] || any[2*index+1];
      end
    end
    return many[0];
  endfunction

  // Lowest set bit, found in a tree of pairs
  function automatic label_t first_set(input logic [NumEntries-1:0] bits);
    logic   [CountLeaves-1:0] found;
    label_t [CountLeaves-1:0] index_at;
    found = '0;
    for (int index = 0; index < CountLeaves; index++) begin
      index_at[index] = label_t'(index);
      if (index < NumEntries) found[index] = bits[index];
    end
    for (int width = CountLeaves / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        index_at[index] = found[2*index] ? index_at[2*index] : index_at[2*index+1];
        found[index] = found[2*index] || found[2*index+1];
      end
    end
    return found[0] ? index_at[0] : '0;
  endfunction

  // Table entries
  logic   [NumEntries-1:0]                 open_q;
  logic   [NumEntries-1:0]                 wait_q;
  logic   [NumEntries-1:0]                 absorbed_now_q;
  logic   [NumEntries-1:0]                 absorbed_before_q;
  logic   [NumEntries-1:0][ SlotWidth-1:0] tag_q;
  logic   [NumEntries-1:0][GroupWidth-1:0] group_q;

  // Absorbed entries still taken at this hit, from the column step that the read stage found
  logic   [NumEntries-1:0]                 held;
  logic   [NumEntries-1:0]                 absorbed_vec;
  logic   [NumEntries-1:0]                 close_vec;
  logic   [NumEntries-1:0]                 free_vec;
  logic                                    table_full;
  logic                                    overflow;
  label_t                                  alloc_label;
  label_t                                  new_label;

  always_comb begin
    if (same_column_i) begin
      held = absorbed_now_q | absorbed_before_q;
    end else if (next_column_i) begin
      held = absorbed_now_q;
    end else begin
      held = '0;
    end
    absorbed_vec = '0;
    for (int k = 0; k < NumNeighbours; k++) begin
      if (absorbed_i[k]) absorbed_vec[neighbour_label_i[k]] = 1'b1;
    end
  end

  // Count free entries as if the hit closes its passed clusters, so the count starts at registers
  assign close_vec = hit_i ? (open_q & key_passed_i) : '0;
  assign free_vec = ~(open_q | wait_q | held);
  assign table_full = (ones_sat3(~((open_q & ~key_passed_i) | held)) < 2'd3);
  assign overflow = hit_i && !any_neighbour_i && table_full;
  assign alloc_label = first_set(free_vec);
  assign new_label = any_neighbour_i ? survivor_i : alloc_label;

  assign overflow_o = overflow;
  assign new_label_o = new_label;
  assign key_written_o = (hit_i && !overflow) ? (NumEntries'(1) << new_label) : '0;
  assign close_o = close_vec;
  assign taken_o = open_q | absorbed_now_q | absorbed_before_q;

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
      tag_waiting[entry] = wait_q[entry] && tag_q[entry] == emit_tag_i;
      group_waiting[entry] = wait_q[entry] && group_q[entry] == emit_group_i;
      emit_candidates[entry] = tag_waiting[entry] && group_waiting[entry];
    end
  end

  assign select = (|emit_candidates) && emit_ready_i;
  assign select_label = first_set(emit_candidates);
  assign group_last = select && !several_set(emit_candidates);

  assign select_o = select;
  assign select_label_o = select_label;
  assign tag_waiting_o = |tag_waiting;
  assign tag_last_o = select && !several_set(tag_waiting);

  // Absorbed entries of this column and the one before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      absorbed_now_q <= '0;
      absorbed_before_q <= '0;
    end else if (last_i) begin
      absorbed_now_q <= '0;
      absorbed_before_q <= '0;
    end else if (hit_i) begin
      if (same_column_i) begin
        absorbed_now_q <= absorbed_now_q | absorbed_vec;
      end else if (next_column_i) begin
        absorbed_now_q <= absorbed_vec;
        absorbed_before_q <= absorbed_now_q;
      end else begin
        absorbed_now_q <= absorbed_vec;
        absorbed_before_q <= '0;
      end
    end
  end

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
      if (hit_i) begin
        open_next = open_next & ~close_vec;
        wait_next = wait_next | close_vec;
        for (int k = 0; k < NumNeighbours; k++) begin
          if (absorbed_i[k]) open_next[neighbour_label_i[k]] = 1'b0;
        end
        if (overflow) begin
          wait_next[alloc_label] = 1'b1;
          tag_q[alloc_label] <= in_tag_i;
        end else begin
          open_next[new_label] = 1'b1;
          tag_q[new_label] <= in_tag_i;
        end
      end
      if (last_i) begin
        wait_next = wait_next | open_next;
        open_next = '0;
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (now_waiting[entry]) group_q[entry] <= issue_group_i;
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
    if (hit_i) begin
      now_waiting = close_vec;
      if (overflow) now_waiting[alloc_label] = 1'b1;
    end
    if (last_i) begin
      now_flushed = open_q & ~close_vec;
      if (hit_i && !overflow) now_flushed[new_label] = 1'b1;
      for (int k = 0; k < NumNeighbours; k++) begin
        if (absorbed_i[k]) now_flushed[neighbour_label_i[k]] = 1'b0;
      end
    end
  end

  // Group numbers one and two ahead are formed from the register alone, so that the late issue
  // flags only select among them
  logic [GroupWidth-1:0] issue_plus_one;
  logic [GroupWidth-1:0] issue_plus_two;
  logic [GroupWidth-1:0] emit_plus_one;

  assign issue_plus_one = issue_group_i + GroupWidth'(1);
  assign emit_plus_one = emit_group_i + GroupWidth'(1);
  assign issue_plus_two = issue_group_i + GroupWidth'(2);
  assign group_issue = hit_i && ((|(open_q & key_passed_i)) || overflow);
  assign flush_issue = last_i && ((hit_i && !overflow) || (|(open_q & ~close_vec)));
  assign flush_group = group_issue ? issue_plus_one : issue_group_i;

  always_comb begin
    case ({
      group_issue, flush_issue
    })
      2'b11:   issue_group_o = issue_plus_two;
      2'b10:   issue_group_o = issue_plus_one;
      2'b01:   issue_group_o = issue_plus_one;
      default: issue_group_o = issue_group_i;
    endcase
  end

  assign emit_group_o = group_last ? emit_plus_one : emit_group_i;

  // Assertions
  `HSL_ASSERT_NEVER(AllocWithoutFree, hit_i && !any_neighbour_i && !(|free_vec), clk_i, rst_ni)
  `HSL_ASSERT(EmitWhileWaiting, !(|wait_q) || !emit_ready_i || select, clk_i, rst_ni)
  `HSL_ASSERT(TagLastExact, tag_last_o == (select && ones_sat3(tag_waiting) == 2'd1), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(OpenAndWaiting, (open_q & wait_q) != '0, clk_i, rst_ni)
  `HSL_ASSERT(OpenWithinLimit, ones_sat3(~(open_q | absorbed_now_q | absorbed_before_q)) >= 2'd2,
              clk_i, rst_ni)
  `HSL_ASSERT_NEVER(AbsorbedAndOpen,
                    ((absorbed_now_q | absorbed_before_q) & (open_q | wait_q)) != '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(AbsorbedTwice, (absorbed_now_q & absorbed_before_q) != '0, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(EmptyGroupInLine, !(|group_waiting) && emit_group_i != issue_group_i, clk_i,
                    rst_ni)
  `HSL_ASSERT(GroupLastExact, group_last == (select && ones_sat3(emit_candidates) == 2'd1), clk_i,
              rst_ni)
  `HSL_ASSERT(GroupIssueExact, group_issue == (|now_waiting), clk_i, rst_ni)
  `HSL_ASSERT(FlushIssueExact, flush_issue == (|now_flushed), clk_i, rst_ni)
  `HSL_ASSERT(TableFullExact, !hit_i || table_full == (ones_sat3(~((open_q & ~close_vec) | held)
              ) < 2'd3), clk_i, rst_ni)

endmodule
