// Best-two ranking tree

module hsl_correlator_rank
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               valid_i,
    input  rank_entry_t [CorrelatorWindow-1:0] entries_i,
    input  bottom_tag_t                        tag_i,
    output logic                               valid_o,
    output rank_entry_t                        best_o,
    output rank_entry_t                        second_o,
    output bottom_tag_t                        tag_o,
    output logic                               busy_o
);

  `include "hsl_assert.svh"

  typedef logic [$bits(rank_key_t)-1:0] key_bits_t;

  function automatic logic better_or_equal(input rank_key_t left, input rank_key_t right);
    return key_bits_t'(left) <= key_bits_t'(right);
  endfunction

  // Order two entries
  function automatic rank_pair_t sort_two(input rank_entry_t left, input rank_entry_t right);
    rank_pair_t pair;
    if (better_or_equal(left.key, right.key)) begin
      pair.first  = left;
      pair.second = right;
    end else begin
      pair.first  = right;
      pair.second = left;
    end
    return pair;
  endfunction

  // Keep the best two of two ordered pairs. The three compares are independent of each other,
  // so they sit side by side in front of the selection.
  function automatic rank_pair_t merge_two(input rank_pair_t left, input rank_pair_t right);
    rank_pair_t pair;
    logic       left_first_wins;
    logic       left_second_wins;
    logic       left_first_keeps;

    left_first_wins  = better_or_equal(left.first.key, right.first.key);
    left_second_wins = better_or_equal(left.second.key, right.first.key);
    left_first_keeps = better_or_equal(left.first.key, right.second.key);

    if (left_first_wins) begin
      pair.first  = left.first;
      pair.second = left_second_wins ? left.second : right.first;
    end else begin
      pair.first  = right.first;
      pair.second = left_first_keeps ? left.first : right.second;
    end
    return pair;
  endfunction

  // Level l holds CorrelatorWindow >> (l + 1) pairs starting at CorrelatorWindow - (CorrelatorWindow >> l)
  rank_pair_t  [ RankPairs-1:0] pair_d;
  rank_pair_t  [ RankPairs-1:0] pair_q;
  logic        [RankLevels-1:0] valid_q;
  bottom_tag_t [RankLevels-1:0] tag_q;

  for (genvar level = 0; level < RankLevels; level++) begin : g_level
    localparam int unsigned Pairs = CorrelatorWindow >> (level + 1);
    localparam int unsigned Base = CorrelatorWindow - (CorrelatorWindow >> level);
    localparam int unsigned PreviousBase =
        (level == 0) ? 0 : CorrelatorWindow - (CorrelatorWindow >> (level - 1));

    for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
      if (level == 0) begin : g_leaf
        assign pair_d[Base+pair] = sort_two(entries_i[2*pair], entries_i[2*pair+1]);
      end else begin : g_merge
        assign pair_d[Base+pair] = merge_two(
            pair_q[PreviousBase+2*pair], pair_q[PreviousBase+2*pair+1]
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= pair_d;
  end

  // Valid bits and bottom fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RankLevels-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[RankLevels-2:0], tag_i};
  end

  // Merge the passes of one bottom cluster over several bands
  rank_pair_t  tree_pair;
  bottom_tag_t tree_tag;
  logic        tree_valid;
  rank_pair_t  carry_q;
  rank_pair_t  merged;

  assign tree_pair = pair_q[RankPairs-1];
  assign tree_tag = tag_q[RankLevels-1];
  assign tree_valid = valid_q[RankLevels-1];
  assign merged = tree_tag.first_pass ? tree_pair : merge_two(carry_q, tree_pair);

  always_ff @(posedge clk_i) begin
    if (tree_valid) begin
      carry_q <= merged;
    end
  end

  assign valid_o = tree_valid && tree_tag.last_pass;
  assign best_o = merged.first;
  assign second_o = merged.second;
  assign tag_o = tree_tag;
  assign busy_o = |valid_q;

  `HSL_ASSERT(BestFirst, valid_o |-> better_or_equal(best_o.key, second_o.key), clk_i, rst_ni)

  // Passes of one bottom cluster are never interleaved with another's. An abort can cut a
  // bottom off after its first pass, which is why the check restarts on clear.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (tree_valid) begin
      open_q <= !tree_tag.last_pass;
    end
  end

  `HSL_ASSERT(PassesInOrder, (tree_valid && !clear_i) |-> (tree_tag.first_pass == !open_q), clk_i,
              rst_ni)

endmodule
