// Best-two ranking tree

module hsl_correlator_rank
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
#(
    localparam int unsigned Entries = WindowEntries
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  rank_entry_t [Entries-1:0] entries_i,
    input  bottom_tag_t               tag_i,
    output logic                      valid_o,
    output rank_entry_t               best_o,
    output rank_entry_t               second_o,
    output bottom_tag_t               tag_o,
    output logic                      busy_o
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

  localparam int unsigned Levels = $clog2(Entries);
  localparam int unsigned Pairs = Entries - 1;

  // Level l holds Entries >> (l + 1) pairs starting at Entries - (Entries >> l). The first
  // levels rank each band on its own and the last two merge the bands. The last level is not
  // registered, because the output queue registers it.
  rank_pair_t  [ Pairs-1:0] pair_d;
  rank_pair_t  [ Pairs-2:0] pair_q;
  logic        [Levels-2:0] valid_q;
  bottom_tag_t [Levels-2:0] tag_q;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned LevelPairs = Entries >> (level + 1);
    localparam int unsigned Base = Entries - (Entries >> level);
    localparam int unsigned PreviousBase = (level == 0) ? 0 : Entries - (Entries >> (level - 1));

    for (genvar pair = 0; pair < LevelPairs; pair++) begin : g_pair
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
    pair_q <= pair_d[Pairs-2:0];
  end

  // Valid bits and bottom fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Levels-3:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Levels-3:0], tag_i};
  end

  assign valid_o = valid_q[Levels-2];
  assign best_o = pair_d[Pairs-1].first;
  assign second_o = pair_d[Pairs-1].second;
  assign tag_o = tag_q[Levels-2];
  assign busy_o = |valid_q;

  `HSL_ASSERT_INIT(EntriesPowerOfTwo, Entries >= 8 && (Entries & (Entries - 1)) == 0)
  `HSL_ASSERT(BestFirst, valid_o |-> better_or_equal(best_o.key, second_o.key), clk_i, rst_ni)

endmodule
