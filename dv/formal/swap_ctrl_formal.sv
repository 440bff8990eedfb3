// Swap at a crossing boundary, crossing control

module swap_ctrl_formal
  import hsl_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [          7:0]                    fast_cmd,
    input logic          [NumLayers-1:0][BusesPerLayer-1:0] hit_valid,
    input logic                                             run,
    input cfg_front_t                                       cfg_front,
    input watchdog_cfg_t                                    watchdog_cfg,
    input logic                                             swap_request
);

  // Table-swap command with a zero payload and even parity
  localparam logic [7:0] SwapCommand = 8'hE1;

  front_slot_t                  slot;
  crossing_tag_t [NumSlots-1:0] tags;
  cfg_front_t                   cfg_front_out;
  cfg_back_t     [NumSlots-1:0] cfg_back_out;
  logic                         window_idle;
  logic                         swap_pending;
  logic                         bank_select;
  logic                         fcmd_invalid;
  logic                         watchdog_inserted;
  logic                         late_start;
  logic                         id_mismatch;
  logic                         swap_ignored;
  logic                         seu;

  hsl_crossing_ctrl u_dut (
      .clk_i              (clk),
      .rst_tmr_ni         ({3{rst_n}}),
      .rst_ni             (rst_n),
      .fast_cmd_i         (fast_cmd),
      .hit_valid_i        (hit_valid),
      .run_i              (run),
      .cfg_front_i        (cfg_front),
      .cfg_back_i         ('0),
      .watchdog_cfg_i     (watchdog_cfg),
      .swap_request_i     (swap_request),
      .slot_o             (slot),
      .tags_o             (tags),
      .cfg_front_o        (cfg_front_out),
      .cfg_back_o         (cfg_back_out),
      .window_idle_o      (window_idle),
      .swap_pending_o     (swap_pending),
      .bank_select_o      (bank_select),
      .fcmd_invalid_o     (fcmd_invalid),
      .watchdog_inserted_o(watchdog_inserted),
      .late_start_o       (late_start),
      .id_mismatch_o      (id_mismatch),
      .swap_ignored_o     (swap_ignored),
      .seu_o              (seu)
  );

  // Reset in the first cycle only
  logic [1:0] history = 2'd0;

  always_comb begin
    assume (rst_n == (history != 2'd0));
  end

  // Keep two cycles of the port values
  logic                bank_q1;
  logic                bank_q2;
  logic                pending_q1;
  logic                pending_q2;
  logic                request_q1;
  logic                run_q1;
  logic                moved_q1;
  logic [NumSlots-1:0] tag_bank_q1;
  logic [NumSlots-1:0] tag_moved_q1;
  logic [NumSlots-1:0] tag_bank;
  logic                moved;

  for (genvar index = 0; index < NumSlots; index++) begin : g_tag_bank
    assign tag_bank[index] = tags[index].bank_select;
  end

  assign moved = (bank_select != bank_q1) && (run_q1 || pending_q1);

  always_ff @(posedge clk) begin
    if (history != 2'd3) begin
      history <= history + 2'd1;
    end
    bank_q1      <= bank_select;
    bank_q2      <= bank_q1;
    pending_q1   <= swap_pending;
    pending_q2   <= pending_q1;
    request_q1   <= swap_request || (fast_cmd == SwapCommand);
    run_q1       <= run;
    moved_q1     <= moved;
    tag_bank_q1  <= tag_bank;
    tag_moved_q1 <= tag_bank ^ tag_bank_q1;
  end

  always_ff @(posedge clk) begin
    if (history != 2'd0) begin
      // No bank change without a swap request
      NoUnrequestedSwap : assert ((bank_select == bank_q1) || pending_q1 || request_q1);
      // A starting crossing carries the bank of its start cycle
      StartCarriesBank : assert (!slot.first || (tags[slot.index].bank_select == bank_q1));
    end
    if (history >= 2'd2) begin
      // The bank moves while running or pending only where a crossing starts
      BankMovesAtStart : assert (!moved_q1 || slot.first);
      // A pending swap is taken by the next crossing start
      PendingSwapTaken : assert (!slot.first || !pending_q2 || (bank_q1 != bank_q2));
      // A tag changes its bank only when its slot starts a crossing
      TagBankAtStart :
      assert ((tag_moved_q1 == '0) || (slot.first && (tag_moved_q1 == NumSlots'(1) << slot.index)));
    end
  end

endmodule
