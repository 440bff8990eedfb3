// Swap at a crossing boundary, acceptance table checks

module swap_table_check
  import hsl_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input crossing_tag_t [  NumSlots-1:0]                          tags_i,
    input logic          [ SlotWidth-1:0]                          cand_slot_i,
    input logic                                                    crossing_open,
    input logic          [ SlotWidth-1:0]                          crossing_slot,
    input logic                                                    active_bank,
    input logic          [NumRegions-1:0][NumTableCopies-1:0][1:0] lookup_req,
    input logic          [NumRegions-1:0][NumTableCopies-1:0][1:0] maint_req
);

  `include "hsl_assert.svh"

  logic [1:0] lookup_banks;
  logic       lookup_bank;

  always_comb begin
    lookup_banks = '0;
    for (int region = 0; region < NumRegions; region++) begin
      for (int copy = 0; copy < NumTableCopies; copy++) begin
        lookup_banks |= lookup_req[region][copy];
      end
    end
  end

  assign lookup_bank = tags_i[cand_slot_i].bank_select;

  `HSL_ASSERT(LookupInCrossingBank,
              lookup_banks != '0 |-> lookup_banks == (lookup_bank ? 2'b10 : 2'b01), clk_i, rst_ni)
  `HSL_ASSERT(ActiveFollowsCrossing,
              crossing_open |-> active_bank == tags_i[crossing_slot].bank_select, clk_i, rst_ni)
  `HSL_ASSERT(ActiveHeldInCrossing, crossing_open && $past(crossing_open) |-> $stable(active_bank),
              clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LookupAvoidsMaint, (lookup_req & maint_req) != '0, clk_i, rst_ni)

endmodule

bind hsl_table swap_table_check u_swap_table_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tags_i(tags_i),
    .cand_slot_i(cand_slot_i),
    .crossing_open(u_ctrl.bank_q.crossing_open),
    .crossing_slot(u_ctrl.bank_q.crossing_slot),
    .active_bank(u_ctrl.bank_q.active_bank),
    .lookup_req({
      g_lane[7].u_lane.lookup_req,
      g_lane[6].u_lane.lookup_req,
      g_lane[5].u_lane.lookup_req,
      g_lane[4].u_lane.lookup_req,
      g_lane[3].u_lane.lookup_req,
      g_lane[2].u_lane.lookup_req,
      g_lane[1].u_lane.lookup_req,
      g_lane[0].u_lane.lookup_req
    }),
    .maint_req(maint_req)
);
