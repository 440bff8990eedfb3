// Auto-mask of one lane

module hsl_automask
  import hsl_pkg::*;
(
    input  logic                                     clk_i,
    input  logic            [                   2:0] rst_tmr_ni,
    input  logic                                     rst_ni,
    input  logic                                     compare_valid_i,
    input  logic            [AutomaskPixelWidth-1:0] compare_pixel_i,
    input  logic                                     decide_valid_i,
    input  logic            [AutomaskPixelWidth-1:0] decide_pixel_i,
    input  logic                                     decide_passed_i,
    input  logic                                     last_i,
    input  automask_set_t                            set_i,
    input  logic                                     clear_i,
    output logic                                     masked_o,
    output logic                                     entered_o,
    output logic                                     full_o,
    output automask_entry_t [   AutomaskEntries-1:0] entries_o,
    output logic            [AutomaskCandidates-1:0] candidates_o,
    output logic                                     seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned MissedLimit = (1 << AutomaskMissedWidth) - 1;

  typedef struct packed {
    logic [AutomaskEntries-1:0]    entry_match;
    logic [AutomaskCandidates-1:0] candidate_match;
    logic                          after_pointer;
    logic                          same_as_decided;
    logic                          after_decided;
  } compare_t;

  // What the decision stage did in the cycle before, for the hit that follows it
  typedef struct packed {
    logic                         pointer_set;
    logic                         allocated;
    logic [AutomaskSlotWidth-1:0] slot;
    logic                         entry_written;
    logic                         wrapped;
  } previous_t;

  typedef struct packed {
    logic                          valid;
    logic [AutomaskPixelWidth-1:0] pixel;
  } pointer_t;

  automask_entry_t     [   AutomaskEntries-1:0] entry_q;
  automask_entry_t     [   AutomaskEntries-1:0] entry_d;
  automask_candidate_t [AutomaskCandidates-1:0] candidate_q;
  automask_candidate_t [AutomaskCandidates-1:0] candidate_d;
  pointer_t                                     pointer_q;
  pointer_t                                     pointer_d;
  compare_t                                     compare_q;
  compare_t                                     compare_d;
  previous_t                                    previous_q;
  previous_t                                    previous_d;
  logic                [                   4:0] tmr_mismatch;

  // Compare the next hit with every entry, candidate and the pointer
  always_comb begin
    compare_d = '0;
    for (int entry = 0; entry < AutomaskEntries; entry++) begin
      compare_d.entry_match[entry] = entry_q[entry].valid &&
                                     (entry_q[entry].pixel == compare_pixel_i);
    end
    for (int slot = 0; slot < AutomaskCandidates; slot++) begin
      compare_d.candidate_match[slot] = candidate_q[slot].valid &&
                                        (candidate_q[slot].pixel == compare_pixel_i);
    end
    compare_d.after_pointer   = !pointer_q.valid || (compare_pixel_i > pointer_q.pixel);
    compare_d.same_as_decided = (compare_pixel_i == decide_pixel_i);
    compare_d.after_decided   = (compare_pixel_i > decide_pixel_i);
  end

  // Correct the compare for the decision taken in the cycle before
  logic                          same_as_previous;
  logic [   AutomaskEntries-1:0] entry_active;
  logic [   AutomaskEntries-1:0] entry_valid;
  logic [AutomaskCandidates-1:0] candidate_valid;
  logic [AutomaskCandidates-1:0] candidate_hit;
  logic [AutomaskCandidates-1:0] needs_one;
  logic [AutomaskCandidates-1:0] needs_none;
  logic                          entry_hit;
  logic                          eligible;

  assign same_as_previous = compare_q.same_as_decided;

  always_comb begin
    for (int entry = 0; entry < AutomaskEntries; entry++) begin
      entry_active[entry] = entry_q[entry].active;
      entry_valid[entry]  = entry_q[entry].valid;
    end
    for (int slot = 0; slot < AutomaskCandidates; slot++) begin
      candidate_valid[slot] = candidate_q[slot].valid;
      needs_one[slot] = (candidate_q[slot].needed == AutomaskCountWidth'(1));
      needs_none[slot] = (candidate_q[slot].needed == '0);
    end
  end

  assign entry_hit = (|(compare_q.entry_match & entry_active)) ||
                     (same_as_previous && previous_q.entry_written);

  always_comb begin
    candidate_hit = compare_q.candidate_match & candidate_valid;
    if (same_as_previous && previous_q.allocated) begin
      candidate_hit[previous_q.slot] = 1'b1;
    end
  end

  always_comb begin
    if (previous_q.wrapped) begin
      eligible = 1'b1;
    end else if (previous_q.pointer_set) begin
      eligible = compare_q.after_decided;
    end else begin
      eligible = compare_q.after_pointer;
    end
  end

  // Pick the lowest free candidate slot and entry
  logic                         any_free_slot;
  logic [AutomaskSlotWidth-1:0] free_slot;
  logic                         any_free_entry;
  logic [AutomaskSlotWidth-1:0] free_entry;

  always_comb begin
    any_free_slot = 1'b0;
    free_slot = '0;
    for (int slot = AutomaskCandidates - 1; slot >= 0; slot--) begin
      if (!candidate_valid[slot]) begin
        any_free_slot = 1'b1;
        free_slot = AutomaskSlotWidth'(slot);
      end
    end
    any_free_entry = 1'b0;
    free_entry = '0;
    for (int entry = AutomaskEntries - 1; entry >= 0; entry--) begin
      if (!entry_valid[entry]) begin
        any_free_entry = 1'b1;
        free_entry = AutomaskSlotWidth'(entry);
      end
    end
  end

  // Decide the hit
  logic take_part;
  logic mask_hit;
  logic count_hit;
  logic qualify_hit;
  logic allocate;
  logic qualify_new;
  logic write_candidate;
  logic qualify;
  logic write_entry;
  logic end_of_crossing;

  assign take_part = decide_valid_i && decide_passed_i && set_i.enable;
  assign mask_hit = take_part && entry_hit;
  assign count_hit = take_part && !entry_hit && (|candidate_hit);
  assign qualify_hit = count_hit && (|(candidate_hit & needs_one));
  assign allocate = take_part && !entry_hit && !(|candidate_hit) && eligible && any_free_slot;
  assign qualify_new = allocate && (set_i.needed == '0);
  assign write_candidate = allocate && !qualify_new;
  assign qualify = qualify_hit || qualify_new;
  assign write_entry = qualify && any_free_entry;
  assign end_of_crossing = last_i && set_i.enable;

  // Update the candidates, first for the hit, then for the end of the crossing
  automask_candidate_t [AutomaskCandidates-1:0] after_hit;
  logic                                         free_after_hit;

  always_comb begin
    free_after_hit = 1'b0;
    for (int slot = 0; slot < AutomaskCandidates; slot++) begin
      after_hit[slot] = candidate_q[slot];
      if (count_hit && candidate_hit[slot]) begin
        if (needs_one[slot]) begin
          after_hit[slot].valid = 1'b0;
        end else begin
          after_hit[slot].needed = candidate_q[slot].needed - 1'b1;
          after_hit[slot].fired = 1'b1;
          after_hit[slot].repeat_seen = 1'b1;
        end
      end
      if (write_candidate && (free_slot == AutomaskSlotWidth'(slot))) begin
        after_hit[slot] = '{
            valid: 1'b1,
            pixel: decide_pixel_i,
            needed: set_i.needed,
            slack: set_i.slack,
            missed: '0,
            repeat_seen: 1'b0,
            fired: 1'b1
        };
      end
      free_after_hit = free_after_hit || !after_hit[slot].valid;
    end
  end

  always_comb begin
    for (int slot = 0; slot < AutomaskCandidates; slot++) begin
      candidate_d[slot] = after_hit[slot];
      if (end_of_crossing && after_hit[slot].valid) begin
        if (after_hit[slot].fired) begin
          candidate_d[slot].missed = '0;
        end else if (!candidate_q[slot].repeat_seen || (candidate_q[slot].slack == '0) ||
                     (candidate_q[slot].missed == AutomaskMissedWidth'(MissedLimit))) begin
          candidate_d[slot].valid = 1'b0;
        end else begin
          candidate_d[slot].slack  = candidate_q[slot].slack - 1'b1;
          candidate_d[slot].missed = candidate_q[slot].missed + 1'b1;
        end
        candidate_d[slot].fired = 1'b0;
      end
      if (clear_i) begin
        candidate_d[slot].valid = 1'b0;
      end
    end
  end

  // Update the entries; a new entry is pending until its crossing ends
  always_comb begin
    for (int entry = 0; entry < AutomaskEntries; entry++) begin
      entry_d[entry] = entry_q[entry];
      if (write_entry && (free_entry == AutomaskSlotWidth'(entry))) begin
        entry_d[entry] = '{valid: 1'b1, active: 1'b0, pixel: decide_pixel_i};
      end
      if (end_of_crossing && entry_d[entry].valid) begin
        entry_d[entry].active = 1'b1;
      end
      if (clear_i) begin
        entry_d[entry] = '0;
      end
    end
  end

  // Move the pointer past each new candidate, and back to the start when slots are left over
  always_comb begin
    pointer_d = pointer_q;
    if (allocate) begin
      pointer_d = '{valid: 1'b1, pixel: decide_pixel_i};
    end
    if ((end_of_crossing && free_after_hit) || clear_i) begin
      pointer_d = '0;
    end
  end

  assign previous_d = '{
          pointer_set: allocate,
          allocated: write_candidate,
          slot: free_slot,
          entry_written: write_entry,
          wrapped: end_of_crossing && free_after_hit
      };

  // Triplicate the state and the compare results
  hsl_tmr_reg #(
      .Width($bits(entry_q))
  ) u_entries (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (entry_d),
      .q_o       (entry_q),
      .mismatch_o(tmr_mismatch[0])
  );

  hsl_tmr_reg #(
      .Width($bits(candidate_q))
  ) u_candidates (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (candidate_d),
      .q_o       (candidate_q),
      .mismatch_o(tmr_mismatch[1])
  );

  hsl_tmr_reg #(
      .Width($bits(pointer_t))
  ) u_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .mismatch_o(tmr_mismatch[2])
  );

  hsl_tmr_reg #(
      .Width($bits(compare_t))
  ) u_compare (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (compare_d),
      .q_o       (compare_q),
      .mismatch_o(tmr_mismatch[3])
  );

  hsl_tmr_reg #(
      .Width($bits(previous_t))
  ) u_previous (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (previous_d),
      .q_o       (previous_q),
      .mismatch_o(tmr_mismatch[4])
  );

  assign masked_o = mask_hit;
  assign entered_o = write_entry;
  assign full_o = qualify && !any_free_entry;
  assign entries_o = entry_q;
  assign candidates_o = candidate_valid;
  assign seu_o = |tmr_mismatch;

  // Check that no pixel is held twice
  function automatic logic pixel_held_twice(
      input automask_entry_t [AutomaskEntries-1:0] entries,
      input automask_candidate_t [AutomaskCandidates-1:0] candidates);
    logic [AutomaskEntries+AutomaskCandidates-1:0]                         held;
    logic [AutomaskEntries+AutomaskCandidates-1:0][AutomaskPixelWidth-1:0] pixel;
    logic                                                                  twice;
    for (int entry = 0; entry < AutomaskEntries; entry++) begin
      held[entry]  = entries[entry].valid;
      pixel[entry] = entries[entry].pixel;
    end
    for (int slot = 0; slot < AutomaskCandidates; slot++) begin
      held[AutomaskEntries+slot]  = candidates[slot].valid;
      pixel[AutomaskEntries+slot] = candidates[slot].pixel;
    end
    twice = 1'b0;
    for (int first = 0; first < AutomaskEntries + AutomaskCandidates; first++) begin
      for (int second = first + 1; second < AutomaskEntries + AutomaskCandidates; second++) begin
        twice = twice || (held[first] && held[second] && (pixel[first] == pixel[second]));
      end
    end
    return twice;
  endfunction

  `HSL_ASSERT_NEVER(PixelHeldTwice, pixel_held_twice(entry_q, candidate_q), clk_i, rst_ni)
  `HSL_ASSERT(OneCandidateHit, $onehot0(candidate_hit), clk_i, rst_ni)
  `HSL_ASSERT(OneEntryHit, $onehot0(compare_q.entry_match), clk_i, rst_ni)
  `HSL_ASSERT(OneAction, $onehot0({mask_hit, count_hit, allocate}), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(ClearWithHits, clear_i && (compare_valid_i || decide_valid_i), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(CandidateNeedsNothing, |(candidate_valid & needs_none), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(PendingEntryHit, take_part && (|(compare_q.entry_match & ~entry_active)),
                    clk_i, rst_ni)
  `HSL_ASSERT_NEVER(ActiveWhileFree, |(entry_active & ~entry_valid), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {masked_o, entered_o, full_o, candidates_o}, clk_i, rst_ni)
  `HSL_COVER(QualifiedWhileFull, qualify && !any_free_entry, clk_i, rst_ni)
  `HSL_COVER(BypassAllocated, take_part && same_as_previous && previous_q.allocated, clk_i, rst_ni)
  `HSL_COVER(BypassEntry, take_part && same_as_previous && previous_q.entry_written, clk_i, rst_ni)
  `HSL_COVER(PointerWrapped, end_of_crossing && free_after_hit && pointer_q.valid, clk_i, rst_ni)

endmodule
