// Crossing control

module hsl_crossing_ctrl
  import hsl_pkg::*;
#(
    parameter bit TriggerEnable = 1'b0
) (
    input  logic                                             clk_i,
    input  logic          [          2:0]                    rst_tmr_ni,
    input  logic                                             rst_ni,
    input  logic          [          7:0]                    fast_cmd_i,
    input  logic          [NumLayers-1:0][BusesPerLayer-1:0] hit_valid_i,
    input  logic                                             run_i,
    input  cfg_front_t                                       cfg_front_i,
    input  cfg_back_t                                        cfg_back_i,
    input  watchdog_cfg_t                                    watchdog_cfg_i,
    input  logic                                             swap_request_i,
    output front_slot_t                                      slot_o,
    output logic                                             trigger_o,
    output logic                                             resync_o,
    output crossing_tag_t [ NumSlots-1:0]                    tags_o,
    output cfg_front_t                                       cfg_front_o,
    output cfg_back_t     [ NumSlots-1:0]                    cfg_back_o,
    output logic                                             window_idle_o,
    output logic                                             swap_pending_o,
    output logic                                             bank_select_o,
    output logic                                             fcmd_invalid_o,
    output logic                                             watchdog_inserted_o,
    output logic                                             late_start_o,
    output logic                                             id_mismatch_o,
    output logic                                             swap_ignored_o,
    output logic                                             seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned WdTimerWidth = 17;
  localparam int unsigned GuardWidth = 8;
  localparam int unsigned IdleWidth = 8;
  localparam int unsigned DrainWidth = $clog2(FrontDrainCycles + 1);
  localparam int unsigned NumTmrSeu = 2 * NumSlots + 3;

  typedef struct packed {
    logic                        open;
    logic [SlotWidth-1:0]        index;
    logic [WindowLenWidth-1:0]   remaining;
    logic [IdleWidth-1:0]        idle_left;
    logic [CrossingNumWidth-1:0] counter;
    logic                        wd_armed;
    logic [WdTimerWidth-1:0]     wd_timer;
    logic [WdTimerWidth-1:0]     wd_limit;
    logic [GuardWidth-1:0]       guard;
    logic                        cal_pending;
    logic                        swap_pending;
    logic                        bank_select;
    logic [DrainWidth-1:0]       drain;
    front_slot_t                 stage1;
    front_slot_t                 stage2;
    logic [1:0]                  trigger_stage;
    logic [1:0]                  resync_stage;
    logic                        fcmd_invalid;
    logic                        wd_inserted;
    logic                        late_start;
    logic                        id_mismatch;
    logic                        swap_ignored;
  } ctrl_state_t;

  // The first crossing after reset takes slot 0, and the pipelines start drained
  localparam front_slot_t SlotReset = '{index: SlotWidth'(NumSlots - 1), default: '0};
  localparam ctrl_state_t StateReset = '{
      index: SlotWidth'(NumSlots - 1),
      drain: DrainWidth'(FrontDrainCycles),
      stage1: SlotReset,
      stage2: SlotReset,
      default: '0
  };

  ctrl_state_t                   state_q;
  ctrl_state_t                   state_d;
  crossing_tag_t [ NumSlots-1:0] tags_q;
  crossing_tag_t [ NumSlots-1:0] tags_d;
  logic          [ NumSlots-1:0] tag_write;
  cfg_back_t     [ NumSlots-1:0] cfg_back_q;
  logic          [ NumSlots-1:0] cfg_back_write;
  cfg_front_t                    cfg_front_q;
  cfg_front_t                    cfg_front_taken;
  cfg_front_t                    cfg_front_delay_q;
  logic          [NumTmrSeu-1:0] tmr_mismatch;

  // Decode the fast command
  fcmd_word_t                    command;
  logic                          command_valid;
  logic                          command_active;
  logic                          real_start;
  logic                          resync;
  logic                          calibration;
  logic                          swap_command;
  logic                          trigger;

  assign command = fcmd_word_t'(fast_cmd_i);

  always_comb begin
    case (command.cmd_type)
      FcmdNop, FcmdResync, FcmdCal, FcmdSwap: command_valid = (command.payload == '0);
      FcmdStart: command_valid = 1'b1;
      FcmdTrigger: command_valid = TriggerEnable && (command.payload == '0);
      default: command_valid = 1'b0;
    endcase
    command_valid = command_valid && (command.parity == ^fast_cmd_i[7:1]);
  end

  assign command_active = run_i && command_valid;
  assign real_start = command_active && (command.cmd_type == FcmdStart);
  assign resync = command_active && (command.cmd_type == FcmdResync);
  assign calibration = command_active && (command.cmd_type == FcmdCal);
  assign swap_command = command_active && (command.cmd_type == FcmdSwap);
  assign trigger = command_active && (command.cmd_type == FcmdTrigger);

  // Clamp the front set as it is taken
  always_comb begin
    cfg_front_taken = cfg_front_i;
    if (cfg_front_i.window_length == '0) begin
      cfg_front_taken.window_length = WindowLenWidth'(1);
    end else if (cfg_front_i.window_length > WindowLenWidth'(MaxWindowLength)) begin
      cfg_front_taken.window_length = WindowLenWidth'(MaxWindowLength);
    end
    if (cfg_front_i.hit_cap > WindowLenWidth'(MaxHitCap)) begin
      cfg_front_taken.hit_cap = WindowLenWidth'(MaxHitCap);
    end
  end

  // Sort starts into real, late and inserted
  logic guard_active;
  logic late_start;
  logic new_real_start;
  logic watchdog_expired;
  logic insert_start;
  logic new_start;
  logic restart;

  assign guard_active = (state_q.guard != '0);
  assign late_start = real_start && state_q.open && guard_active;
  assign new_real_start = real_start && !late_start;
  assign watchdog_expired = run_i && state_q.wd_armed && watchdog_cfg_i.enable &&
                            (state_q.wd_timer >= state_q.wd_limit);
  assign insert_start = watchdog_expired && !real_start && !resync;
  assign new_start = new_real_start || insert_start;
  assign restart = new_start || late_start;

  // Place the cycle on the pins in a window
  logic                      any_hit;
  logic                      continuing;
  logic                      in_window;
  logic [     SlotWidth-1:0] index_now;
  logic [WindowLenWidth-1:0] remaining_now;
  logic [     IdleWidth-1:0] idle_close_now;
  logic                      idle_running;
  logic                      length_done;
  logic                      idle_done;
  logic                      close_now;

  assign any_hit = |hit_valid_i;
  assign continuing = state_q.open && run_i && !resync;
  assign in_window = new_start || continuing;
  assign index_now = new_start ? state_q.index + 1'b1 : state_q.index;

  always_comb begin
    if (new_start) begin
      remaining_now = cfg_front_taken.window_length;
    end else if (late_start) begin
      remaining_now = cfg_front_q.window_length;
    end else begin
      remaining_now = state_q.remaining;
    end
  end

  assign idle_close_now = new_start ? cfg_front_i.idle_close : cfg_front_q.idle_close;

  // The idle count of an inserted crossing waits for its guard interval to end
  assign idle_running = !restart && !guard_active && !any_hit && (state_q.idle_left != '0);
  assign length_done = (remaining_now == WindowLenWidth'(1));
  assign idle_done = idle_running && (state_q.idle_left == IdleWidth'(1));
  assign close_now = in_window && (length_done || idle_done);

  // Number the crossing and check its id
  logic [CrossingNumWidth-1:0] number_base;
  logic                        id_mismatch;
  logic [CrossingNumWidth-1:0] number;

  assign number_base = late_start ? tags_q[state_q.index].number : state_q.counter;
  assign id_mismatch = real_start && (command.payload != number_base[CrossingIdWidth-1:0]);
  assign number = id_mismatch ? {number_base[CrossingNumWidth-1:CrossingIdWidth], command.payload}
                              : number_base;

  // Attach swap requests
  logic swap_request;
  logic swap_ignored;
  logic swap_accepted;
  logic swap_now;
  logic bank_now;

  assign swap_request = swap_request_i || swap_command;
  assign swap_ignored = swap_request && state_q.swap_pending;
  assign swap_accepted = swap_request && !state_q.swap_pending;
  assign swap_now = (!run_i && swap_accepted) ||
                    (new_start && (state_q.swap_pending || swap_accepted));
  assign bank_now = state_q.bank_select ^ swap_now;

  // Update the state
  always_comb begin
    state_d = state_q;

    state_d.index = index_now;
    state_d.open = in_window && !close_now;
    state_d.remaining = remaining_now - 1'b1;

    if (!in_window || restart) begin
      state_d.idle_left = '0;
    end
    if (in_window && any_hit) begin
      state_d.idle_left = idle_close_now;
    end else if (idle_running) begin
      state_d.idle_left = state_q.idle_left - 1'b1;
    end

    if (resync) begin
      state_d.counter = '0;
    end else if (restart) begin
      state_d.counter = number + 1'b1;
    end

    // Run the watchdog
    state_d.wd_limit = WdTimerWidth'(watchdog_cfg_i.period) + WdTimerWidth'(watchdog_cfg_i.tolerance);
    if (resync || !run_i) begin
      state_d.wd_armed = 1'b0;
    end else if (real_start) begin
      state_d.wd_armed = 1'b1;
    end
    if (restart || !state_d.wd_armed || !watchdog_cfg_i.enable) begin
      state_d.wd_timer = '0;
    end else if (state_q.wd_timer != '1) begin
      state_d.wd_timer = state_q.wd_timer + 1'b1;
    end

    if (insert_start) begin
      state_d.guard = watchdog_cfg_i.guard;
    end else if (guard_active) begin
      state_d.guard = state_q.guard - 1'b1;
    end
    if (late_start || !state_d.open) begin
      state_d.guard = '0;
    end

    // Hold calibration and swap requests
    if (new_start) begin
      state_d.cal_pending = 1'b0;
    end else if (calibration) begin
      state_d.cal_pending = 1'b1;
    end
    state_d.bank_select = bank_now;
    if (swap_now) begin
      state_d.swap_pending = 1'b0;
    end else if (swap_accepted) begin
      state_d.swap_pending = 1'b1;
    end

    // Count cycles towards drained lanes
    if (in_window) begin
      state_d.drain = '0;
    end else if (state_q.drain != DrainWidth'(FrontDrainCycles)) begin
      state_d.drain = state_q.drain + 1'b1;
    end

    // Slot look-ahead: a cycle is last when the next one does not continue its window
    state_d.stage1 = '{open: in_window, first: new_start, last: 1'b0, index: index_now};
    state_d.stage2 = state_q.stage1;
    state_d.stage2.last = state_q.stage1.open && (!in_window || new_start);

    // Delay trigger and resync to the slot view, as a start in the same cycle
    state_d.trigger_stage = {state_q.trigger_stage[0], trigger};
    state_d.resync_stage = {state_q.resync_stage[0], resync};

    // Register event pulses
    state_d.fcmd_invalid = run_i && !command_valid;
    state_d.wd_inserted = insert_start;
    state_d.late_start = late_start;
    state_d.id_mismatch = id_mismatch;
    state_d.swap_ignored = swap_ignored;
  end

  hsl_tmr_reg #(
      .Width     ($bits(ctrl_state_t)),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(tmr_mismatch[0])
  );

  // Write tags and back sets per slot
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      tags_d[slot] = tags_q[slot];
      tag_write[slot] = 1'b0;
      cfg_back_write[slot] = new_start && (state_q.index == SlotWidth'(slot + NumSlots - 1));
      if (cfg_back_write[slot]) begin
        tags_d[slot] = '{
            number: number,
            bank_select: bank_now,
            calibration: state_q.cal_pending || calibration,
            resync: 1'b0,
            inserted: insert_start,
            late: 1'b0,
            id_mismatch: id_mismatch
        };
        tag_write[slot] = 1'b1;
      end else if (late_start && (state_q.index == SlotWidth'(slot))) begin
        tags_d[slot].number = number;
        tags_d[slot].late = 1'b1;
        tags_d[slot].id_mismatch = tags_q[slot].id_mismatch || id_mismatch;
        tag_write[slot] = 1'b1;
      end else if (resync && state_q.open && (state_q.index == SlotWidth'(slot))) begin
        tags_d[slot].resync = 1'b1;
        tag_write[slot] = 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    hsl_tmr_reg #(
        .Width($bits(crossing_tag_t))
    ) u_tag (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (tag_write[slot]),
        .d_i       (tags_d[slot]),
        .q_o       (tags_q[slot]),
        .mismatch_o(tmr_mismatch[1+slot])
    );

    hsl_tmr_reg #(
        .Width($bits(cfg_back_t))
    ) u_cfg_back (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (cfg_back_write[slot]),
        .d_i       (cfg_back_i),
        .q_o       (cfg_back_q[slot]),
        .mismatch_o(tmr_mismatch[1+NumSlots+slot])
    );
  end

  // Take the front set, then delay it to line up with the slot
  hsl_tmr_reg #(
      .Width($bits(cfg_front_t))
  ) u_cfg_front (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (new_start),
      .d_i       (cfg_front_taken),
      .q_o       (cfg_front_q),
      .mismatch_o(tmr_mismatch[1+2*NumSlots])
  );

  hsl_tmr_reg #(
      .Width($bits(cfg_front_t))
  ) u_cfg_front_delay (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cfg_front_q),
      .q_o       (cfg_front_delay_q),
      .mismatch_o(tmr_mismatch[2+2*NumSlots])
  );

  // Drive outputs
  assign slot_o = state_q.stage2;
  assign trigger_o = state_q.trigger_stage[1];
  assign resync_o = state_q.resync_stage[1];
  assign tags_o = tags_q;
  assign cfg_front_o = cfg_front_delay_q;
  assign cfg_back_o = cfg_back_q;
  assign window_idle_o = (state_q.drain == DrainWidth'(FrontDrainCycles));
  assign swap_pending_o = state_q.swap_pending;
  assign bank_select_o = state_q.bank_select;
  assign fcmd_invalid_o = state_q.fcmd_invalid;
  assign watchdog_inserted_o = state_q.wd_inserted;
  assign late_start_o = state_q.late_start;
  assign id_mismatch_o = state_q.id_mismatch;
  assign swap_ignored_o = state_q.swap_ignored;
  // Register the voter mismatch flag
  // The shortest path from a copy flop to the port is too short for hold at the fast corner and the
  // longest too long for the output budget, so the flag leaves from a flop. CNT_SEU then counts
  // the mismatch one cycle later.
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= |tmr_mismatch;
    end
  end

  assign seu_o = seu_q;

  // Check the slot sequence
  `HSL_ASSERT(FirstIsOpen, slot_o.first |-> slot_o.open, clk_i, rst_ni)
  `HSL_ASSERT(LastIsOpen, slot_o.last |-> slot_o.open, clk_i, rst_ni)
  `HSL_ASSERT(OpenContinuesOrEnds, slot_o.open && !slot_o.last |=> slot_o.open && !slot_o.first,
              clk_i, rst_ni)
  `HSL_ASSERT(ClosedStartsWithFirst, !slot_o.open || slot_o.last |=> !slot_o.open || slot_o.first,
              clk_i, rst_ni)
  `HSL_ASSERT(IndexSteps, slot_o.first |-> slot_o.index == $past(slot_o.index) + 1'b1, clk_i,
              rst_ni)
  `HSL_ASSERT(IdleMeansClosed, window_idle_o |-> !slot_o.open && !state_q.stage1.open, clk_i,
              rst_ni)
  `HSL_ASSERT_KNOWN(SlotKnown, slot_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(EventsKnown, {fcmd_invalid_o, watchdog_inserted_o, late_start_o, id_mismatch_o,
                                  swap_ignored_o, swap_pending_o, bank_select_o}, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(PulsesKnown, {trigger_o, resync_o}, clk_i, rst_ni)
  `HSL_COVER(TriggerWithStart, trigger_o && slot_o.first, clk_i, rst_ni)
  `HSL_COVER(LateStartSeen, late_start, clk_i, rst_ni)
  `HSL_COVER(InsertWhileOpen, insert_start && state_q.open, clk_i, rst_ni)

endmodule
