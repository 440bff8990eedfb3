// Crossing slot deadlines

module hsl_slot_deadline
  import hsl_pkg::*;
#(
    parameter int unsigned Cycles = FrameCutCycles
) (
    input  logic                       clk_i,
    input  logic        [         2:0] rst_tmr_ni,
    input  logic                       rst_ni,
    input  front_slot_t                slot_i,
    output logic        [NumSlots-1:0] expired_o,
    output logic                       seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned TimerWidth = $clog2(Cycles + 1);
  localparam int unsigned LatestBack = 2;
  localparam int unsigned PreviousBack = 3;

  // A slot's crossing expires Cycles cycles after the start two crossings later. Two timers are
  // kept, from the latest start and from the one before it, because a start can follow the
  // previous one by a single cycle. The first two starts after reset expire slots 2 and 3, which
  // hold no crossing yet, and the starts that take those slots clear the bits before any crossing of
  // theirs can be correlated or pass a stub.
  typedef struct packed {
    logic [SlotWidth-1:0]  latest;
    logic [TimerWidth-1:0] since_latest;
    logic [TimerWidth-1:0] since_previous;
    logic [NumSlots-1:0]   expired;
  } deadline_t;

  localparam deadline_t StateReset = '{
      latest: SlotWidth'(NumSlots - 1),
      since_latest: TimerWidth'(Cycles),
      since_previous: TimerWidth'(Cycles),
      expired: '0
  };

  deadline_t state_q;
  deadline_t state_d;

  function automatic logic [TimerWidth-1:0] step(input logic [TimerWidth-1:0] count);
    return (count == TimerWidth'(Cycles)) ? count : count + 1'b1;
  endfunction

  hsl_tmr_reg #(
      .Width     ($bits(deadline_t)),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(seu_o)
  );

  always_comb begin
    state_d = state_q;

    // Expire the crossings two and three starts back
    if (state_q.since_latest == TimerWidth'(Cycles - 1)) begin
      state_d.expired[state_q.latest-SlotWidth'(LatestBack)] = 1'b1;
    end
    if (state_q.since_previous == TimerWidth'(Cycles - 1)) begin
      state_d.expired[state_q.latest-SlotWidth'(PreviousBack)] = 1'b1;
    end

    // Restart at a start, which frees its slot
    if (slot_i.first) begin
      state_d.latest = slot_i.index;
      state_d.since_latest = '0;
      state_d.since_previous = step(state_q.since_latest);
      state_d.expired[slot_i.index] = 1'b0;
    end else begin
      state_d.since_latest = step(state_q.since_latest);
      state_d.since_previous = step(state_q.since_previous);
    end
  end

  assign expired_o = state_q.expired;

  // Only starts matter
  logic unused_slot;
  assign unused_slot = ^{slot_i.open, slot_i.last};

  `HSL_ASSERT_INIT(DeadlineBeforeReuse, Cycles < 640)
  `HSL_ASSERT(StartsInTurn, slot_i.first |-> slot_i.index == state_q.latest + 1'b1, clk_i, rst_ni)
  `HSL_ASSERT(ExpiredBeforeReuse, slot_i.first |-> state_q.since_previous == TimerWidth'(Cycles),
              clk_i, rst_ni)

endmodule
