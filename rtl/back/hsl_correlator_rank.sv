// Best-two ranking tree

module hsl_correlator_rank
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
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

  // Keep the best two of two ordered pairs
  function automatic rank_pair_t merge_two(input rank_pair_t left, input rank_pair_t right);
    rank_pair_t pair;
    if (better_or_equal(left.first.key, right.first.key)) begin
      pair.first  = left.first;
      pair.second = better_or_equal(left.second.key, right.first.key) ? left.second : right.first;
    end else begin
      pair.first  = right.first;
      pair.second = better_or_equal(left.first.key, right.second.key) ? left.first : right.second;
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

  assign valid_o = valid_q[RankLevels-1];
  assign best_o = pair_q[RankPairs-1].first;
  assign second_o = pair_q[RankPairs-1].second;
  assign tag_o = tag_q[RankLevels-1];
  assign busy_o = |valid_q;

  `HSL_ASSERT(BestFirst, valid_o |-> better_or_equal(best_o.key, second_o.key), clk_i, rst_ni)

endmodule
