// Swap at a crossing boundary, crossing control checks

module swap_ctrl_check
  import hsl_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         run_i,
    input logic          [         7:0] fast_cmd_i,
    input logic                         swap_request_i,
    input front_slot_t                  slot_o,
    input crossing_tag_t [NumSlots-1:0] tags_o,
    input logic                         swap_pending_o,
    input logic                         bank_select_o
);

  `include "hsl_assert.svh"

  // Table-swap command with a zero payload and even parity
  localparam logic [7:0] SwapCommand = 8'hE1;

  logic [NumSlots-1:0] tag_bank;

  for (genvar index = 0; index < NumSlots; index++) begin : g_tag_bank
    assign tag_bank[index] = tags_o[index].bank_select;
  end

  `HSL_ASSERT(NoUnrequestedSwap, $changed(bank_select_o) |-> $past
                                 (swap_pending_o || swap_request_i || fast_cmd_i == SwapCommand),
              clk_i, rst_ni)
  `HSL_ASSERT(StartCarriesBank, slot_o.first |-> tags_o[slot_o.index].bank_select == $past
                                (bank_select_o), clk_i, rst_ni)
  `HSL_ASSERT(BankMovesAtStart, $changed(bank_select_o) && $past(run_i || swap_pending_o)
                                |=> slot_o.first, clk_i, rst_ni)
  `HSL_ASSERT(PendingSwapTaken, slot_o.first && $past(swap_pending_o, 2) |-> $past(bank_select_o)
                                != $past(bank_select_o, 2), clk_i, rst_ni)
  `HSL_ASSERT(TagBankAtStart, $changed(tag_bank) |=> slot_o.first && (($past(tag_bank) ^ $past
                              (tag_bank, 2)) == (NumSlots'(1) << slot_o.index)), clk_i, rst_ni)
  `HSL_COVER(SwapTakenAtStart, slot_o.first && $past(swap_pending_o, 2), clk_i, rst_ni)

endmodule

bind hsl_crossing_ctrl swap_ctrl_check u_swap_ctrl_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_i         (run_i),
    .fast_cmd_i    (fast_cmd_i),
    .swap_request_i(swap_request_i),
    .slot_o        (slot_o),
    .tags_o        (tags_o),
    .swap_pending_o(swap_pending_o),
    .bank_select_o (bank_select_o)
);
