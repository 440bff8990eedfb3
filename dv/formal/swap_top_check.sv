// Swap at a crossing boundary, shadow writes against crossings in flight

module swap_top_check
  import hsl_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          start_i,
    input logic          [SlotWidth-1:0] start_slot_i,
    input crossing_tag_t [ NumSlots-1:0] tags_i,
    input logic                          end_fire_i,
    input logic          [SlotWidth-1:0] end_slot_i,
    input logic                          write_i,
    input logic                          active_bank_i
);

  `include "hsl_assert.svh"

  // Mark the slots whose crossings have started and not yet left the table
  logic [NumSlots-1:0] in_flight_q;
  logic [NumSlots-1:0] on_shadow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (start_i && start_slot_i == SlotWidth'(slot)) begin
          in_flight_q[slot] <= 1'b1;
        end else if (end_fire_i && end_slot_i == SlotWidth'(slot)) begin
          in_flight_q[slot] <= 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_shadow
    assign on_shadow[slot] = tags_i[slot].bank_select != active_bank_i;
  end

  // A write lands one cycle after its request, so it is compared with the crossings started before
  // the request
  `HSL_ASSERT(ShadowWriteSafe, write_i |-> ($past(in_flight_q) & on_shadow) == '0, clk_i, rst_ni)
  `HSL_ASSERT(SlotFreeAtStart, start_i |-> !in_flight_q[start_slot_i], clk_i, rst_ni)
  `HSL_COVER(WriteWithCrossingInFlight, write_i && in_flight_q != '0, clk_i, rst_ni)

endmodule

bind hsl_top swap_top_check u_swap_top_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .start_i      (u_crossing_ctrl.new_start),
    .start_slot_i (u_crossing_ctrl.index_now),
    .tags_i       (crossing_tags),
    .end_fire_i   (u_table.u_ctrl.end_fire),
    .end_slot_i   (u_table.u_ctrl.end_i.slot),
    .write_i      (u_table.u_ctrl.write_valid_q),
    .active_bank_i(u_table.u_ctrl.bank_q.active_bank)
);
