// Histogram crossing control

module hsl_histogram_ctrl
  import hsl_pkg::*;
(
    input  logic                clk_i,
    input  logic [         2:0] rst_tmr_ni,
    input  logic                rst_ni,
    input  front_slot_t         slot_i,
    input  hist_cfg_t           cfg_i,
    output logic                count_enable_o,
    output hist_status_t        status_o,
    output logic                seu_o
);

  `include "hsl_assert.svh"

  // Cycles from the end of a crossing until its last bin update
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef struct packed {
    logic                  count_enable;
    logic                  open_counted;
    logic [DrainWidth-1:0] drain;
    logic [CountWidth-1:0] count;
  } state_t;

  state_t state_q;
  state_t state_d;
  logic   limit_reached;
  logic   start;
  logic   counted;

  assign limit_reached = (cfg_i.crossings != '0) && (state_q.count >= cfg_i.crossings);
  assign start = slot_i.open && slot_i.first;
  assign counted = start && cfg_i.enable && !limit_reached;

  // Decide each crossing at its first slot and follow it to its last bin update
  always_comb begin
    state_d = state_q;
    if (start) begin
      state_d.count_enable = counted;
      state_d.open_counted = counted;
    end
    if (state_d.open_counted && slot_i.last) begin
      state_d.open_counted = 1'b0;
      state_d.drain = DrainWidth'(DrainCycles);
    end else if (state_q.drain != '0) begin
      state_d.drain = state_q.drain - 1'b1;
    end
    if (cfg_i.clear) begin
      state_d.count = '0;
    end else if (counted && (state_q.count != '1)) begin
      state_d.count = state_q.count + 1'b1;
    end
  end

  hsl_tmr_reg #(
      .Width($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(seu_o)
  );

  // Register the limit flag for the status port
  // The flag compares the count with the live setting, which left no margin for a path from the
  // settings port to the status port, so it leaves from a flop one cycle late.
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= limit_reached;
    end
  end

  assign count_enable_o = state_q.count_enable;
  assign status_o = '{
          busy: state_q.open_counted || (state_q.drain != '0),
          done: done_q,
          count: state_q.count
      };

  logic unused_inputs;
  assign unused_inputs = ^{slot_i.index, cfg_i.addr};

  `HSL_ASSERT(CountOnlyAtStart, state_q.count != $past(state_q.count) |-> $past(start || cfg_i.clear),
              clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(StatusKnown, {count_enable_o, status_o}, clk_i, rst_ni)

endmodule
