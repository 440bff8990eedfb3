// Packer conservation checks

module packer_check
  import hsl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic        [NumRegions-1:0][1:0] stub_valid_i,
    input logic        [NumRegions-1:0]      stub_ready_o,
    input logic                              end_valid_i,
    input logic                              end_ready_o,
    input logic                              keep_first,
    input logic                              keep_second,
    input logic        [CountWidth-1:0]      end_truncated,
    input stub_t       [           1:0]      merge_stub_q,
    input logic                              emit,
    input logic                              emit_double,
    input logic                              skip,
    input logic                              out_valid_o,
    input stub_t                             out_stub_o,
    input logic                              out_ready_i,
    input logic                              out_end_valid_o,
    input back_stats_t                       out_end_o,
    input logic                              out_end_ready_i
);

  `include "hsl_assert.svh"

  typedef struct {
    stub_t       stub;
    int unsigned crossing;
  } admitted_t;

  logic        end_fire;
  logic        out_fire;
  logic        out_end_fire;
  int unsigned taken_now;

  assign end_fire = end_valid_i && end_ready_o;
  assign out_fire = out_valid_o && out_ready_i;
  assign out_end_fire = out_end_valid_o && out_end_ready_i;

  always_comb begin
    taken_now = 0;
    for (int lane = 0; lane < NumRegions; lane++) begin
      if (stub_ready_o[lane]) begin
        taken_now += int'(stub_valid_i[lane][0]) + int'(stub_valid_i[lane][1]);
      end
    end
  end

  // Keep the admitted stubs in order, with the crossing they were taken in
  admitted_t   admitted       [$];
  int unsigned passed         [$];
  int unsigned truncated      [$];
  int unsigned admitted_open;
  int unsigned dropped;
  int unsigned head_truncated;
  int unsigned in_crossing;
  int unsigned out_crossing;
  int unsigned taken;
  int unsigned emitted;
  logic        head_valid;
  stub_t       head_stub;
  int unsigned head_crossing;
  int unsigned head_passed;
  logic        passed_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted.delete();
      passed.delete();
      truncated.delete();
      admitted_open <= 0;
      dropped       <= 0;
      in_crossing   <= 0;
      out_crossing  <= 0;
      taken         <= 0;
      emitted       <= 0;
    end else begin
      int unsigned skipped;
      int unsigned held;
      if (out_fire) begin
        void'(admitted.pop_front());
      end
      if (emit && emit_double) begin
        void'(admitted.pop_front());
      end

      // Drop the unsent stubs of the oldest crossing on a cut, behind the one held at the output
      skipped = 0;
      if (skip) begin
        held = (out_valid_o && !out_ready_i) ? 1 : 0;
        while (admitted.size() > held && admitted[held].crossing == out_crossing) begin
          admitted.delete(held);
          skipped++;
        end
      end
      if (keep_first) begin
        admitted.push_back('{stub: merge_stub_q[0], crossing: in_crossing});
      end
      if (keep_second) begin
        admitted.push_back('{stub: merge_stub_q[1], crossing: in_crossing});
      end

      if (end_fire) begin
        passed.push_back(taken + taken_now);
        truncated.push_back(end_truncated);
        admitted_open <= 0;
        taken         <= 0;
        in_crossing   <= in_crossing + 1;
      end else begin
        taken <= taken + taken_now;
        admitted_open <= admitted_open + int'(keep_first) + int'(keep_second);
      end

      if (out_end_fire) begin
        void'(passed.pop_front());
        void'(truncated.pop_front());
        emitted      <= 0;
        dropped      <= 0;
        out_crossing <= out_crossing + 1;
      end else begin
        emitted <= emitted + int'(out_fire);
        dropped <= dropped + int'(emit && emit_double) + skipped;
      end
    end
  end

  // Show the oldest admitted stub and the oldest queued crossing to the assertions
  always_comb begin
    head_valid     = admitted.size() != 0;
    head_stub      = head_valid ? admitted[0].stub : '0;
    head_crossing  = head_valid ? admitted[0].crossing : 0;
    passed_valid   = passed.size() != 0;
    head_passed    = passed_valid ? passed[0] : 0;
    head_truncated = passed_valid ? truncated[0] : 0;
  end

  `HSL_ASSERT_NEVER(TakeOrEnd, end_fire && taken_now != 0, clk_i, rst_ni)
  `HSL_ASSERT(SkipWithEnd, skip |-> passed_valid, clk_i, rst_ni)
  `HSL_ASSERT(OutAdmitted, out_fire |-> head_valid && out_stub_o == head_stub, clk_i, rst_ni)
  `HSL_ASSERT(OutInCrossing, out_fire |-> head_crossing == out_crossing, clk_i, rst_ni)
  `HSL_ASSERT(EndAfterTaken, out_end_valid_o |-> passed_valid, clk_i, rst_ni)
  `HSL_ASSERT(EndInOrder, out_end_valid_o |-> out_end_o.slot == SlotWidth'(out_crossing), clk_i,
              rst_ni)
  `HSL_ASSERT(OutBeforeEnd, out_end_valid_o |-> !head_valid || head_crossing != out_crossing,
              clk_i, rst_ni)
  `HSL_ASSERT(PassedCounted, out_end_valid_o |-> out_end_o.stubs_passed == CountWidth'(head_passed),
              clk_i, rst_ni)
  `HSL_ASSERT(AdmittedCounted, end_fire |-> taken == admitted_open + int'(end_truncated), clk_i,
              rst_ni)
  `HSL_ASSERT(
      TruncatedCarried,
      out_end_valid_o |-> out_end_o.stubs_truncated == CountWidth'(head_truncated + dropped),
      clk_i, rst_ni)
  `HSL_ASSERT(
      Conserved,
      out_end_valid_o |-> CountWidth'(emitted) + out_end_o.stubs_truncated == out_end_o.stubs_passed,
      clk_i, rst_ni)

endmodule

bind hsl_packer packer_check u_packer_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stub_valid_i   (stub_valid_i),
    .stub_ready_o   (stub_ready_o),
    .end_valid_i    (end_valid_i),
    .end_ready_o    (end_ready_o),
    .keep_first     (keep_first),
    .keep_second    (keep_second),
    .end_truncated  (end_entry.stats.stubs_truncated),
    .merge_stub_q   (merge_stub_q),
    .emit           (emit),
    .emit_double    (emit_double),
    .skip           (skip),
    .out_valid_o    (out_valid_o),
    .out_stub_o     (out_stub_o),
    .out_ready_i    (out_ready_i),
    .out_end_valid_o(out_end_valid_o),
    .out_end_o      (out_end_o),
    .out_end_ready_i(out_end_ready_i)
);
