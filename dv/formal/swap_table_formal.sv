// Swap at a crossing boundary, acceptance table

module swap_table_formal
  import hsl_pkg::*;
#(
    // Regions that receive candidates
    parameter logic [NumRegions-1:0] CandRegions = '1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                run,
    input logic                                start,
    input logic                                swap_request,
    input logic          [NumRegions-1:0][1:0] cand_valid,
    input logic                                end_valid,
    input cfg_back_t     [  NumSlots-1:0]      cfg_back,
    input table_access_t                       table_access,
    input logic          [NumRegions-1:0]      stub_ready,
    input logic                                end_ready
);

  localparam int unsigned FlightWidth = $clog2(NumSlots + 1);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned LookupDelay = 2;

  // Crossing sequence seen by the table
  logic                                 bank_q;
  logic                                 pending_q;
  logic          [   NumSlots-1:0]      tag_bank_q;
  logic          [  SlotWidth-1:0]      start_slot_q;
  logic          [  SlotWidth-1:0]      look_slot_q;
  logic          [FlightWidth-1:0]      in_flight_q;
  logic          [FlightWidth-1:0]      ready_q;
  logic          [LookupDelay-1:0]      start_delay_q;
  logic                                 crossing_start;
  logic                                 request;
  logic                                 accepted;
  logic                                 swap_now;
  logic                                 running;

  // Table ports
  logic          [ NumRegions-1:0][1:0] cand_valid_in;
  candidate_t    [ NumRegions-1:0][1:0] cand;
  logic          [ NumRegions-1:0]      cand_ready;
  logic                                 end_valid_in;
  back_stats_t                          end_in;
  logic                                 table_end_ready;
  crossing_tag_t [   NumSlots-1:0]      tags;
  table_status_t                        table_status;
  logic          [ NumRegions-1:0][1:0] stub_valid;
  stub_t         [ NumRegions-1:0][1:0] stub;
  logic                                 end_valid_out;
  back_stats_t                          end_out;
  logic          [            4:0]      table_single;
  logic          [            4:0]      table_double;
  logic          [            4:0]      scrub_single;
  logic          [            4:0]      scrub_double;
  logic                                 write_refused;
  logic                                 seu;

  // Start crossings only while running, after start-up, and never on a slot still in the table
  assign running = run && table_status.init_done;
  assign crossing_start = start && running && (in_flight_q != FlightWidth'(NumSlots));

  // Swap while stopped only when no crossing is left in the table
  assign request = swap_request && (running || (in_flight_q == '0));
  assign accepted = request && !pending_q;
  assign swap_now = (!running && accepted) || (crossing_start && (pending_q || accepted));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q        <= 1'b0;
      pending_q     <= 1'b0;
      tag_bank_q    <= '0;
      start_slot_q  <= '0;
      look_slot_q   <= '0;
      in_flight_q   <= '0;
      ready_q       <= '0;
      start_delay_q <= '0;
    end else begin
      bank_q <= bank_q ^ swap_now;
      if (swap_now) begin
        pending_q <= 1'b0;
      end else if (accepted) begin
        pending_q <= 1'b1;
      end
      if (crossing_start) begin
        tag_bank_q[start_slot_q] <= bank_q ^ swap_now;
        start_slot_q <= start_slot_q + 1'b1;
      end
      if (end_valid_in && table_end_ready) begin
        look_slot_q <= look_slot_q + 1'b1;
      end
      in_flight_q <= in_flight_q + FlightWidth'(crossing_start)
          - FlightWidth'(end_valid_in && table_end_ready);
      start_delay_q <= {start_delay_q[LookupDelay-2:0], crossing_start};
      ready_q <= ready_q + FlightWidth'(start_delay_q[LookupDelay-1])
          - FlightWidth'(end_valid_in && table_end_ready);
    end
  end

  // Tie the candidate fields, which only select table data that is free here
  assign cand = '0;

  // Offer candidates and end records of the oldest crossing, from two cycles after its start
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      tags[slot] = '0;
      tags[slot].bank_select = tag_bank_q[slot];
    end
    for (int region = 0; region < NumRegions; region++) begin
      cand_valid_in[region] = (ready_q != '0 && CandRegions[region]) ? cand_valid[region] : '0;
    end
    end_valid_in = end_valid && (ready_q != '0);
    end_in = '0;
    end_in.slot = look_slot_q;
  end

  hsl_table u_dut (
      .clk_i                 (clk),
      .rst_tmr_ni            ({3{rst_n}}),
      .rst_ni                (rst_n),
      .run_i                 (running),
      .cand_valid_i          (cand_valid_in),
      .cand_i                (cand),
      .cand_ready_o          (cand_ready),
      .cand_slot_i           (look_slot_q),
      .end_valid_i           (end_valid_in),
      .end_i                 (end_in),
      .end_ready_o           (table_end_ready),
      .tags_i                (tags),
      .bank_select_i         (bank_q),
      .swap_pending_i        (pending_q),
      .cfg_back_i            (cfg_back),
      .table_access_i        (table_access),
      .table_status_o        (table_status),
      .stub_valid_o          (stub_valid),
      .stub_o                (stub),
      .stub_ready_i          (stub_ready),
      .end_valid_o           (end_valid_out),
      .end_o                 (end_out),
      .end_ready_i           (end_ready),
      .table_single_o        (table_single),
      .table_double_o        (table_double),
      .scrub_single_o        (scrub_single),
      .scrub_double_o        (scrub_double),
      .shadow_write_refused_o(write_refused),
      .seu_o                 (seu)
  );

  // Reset in the first cycle only
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    assume (rst_n == past_valid);
  end

  // Collect the banks that lookups and maintenance reach in this cycle
  logic [NumRegions-1:0][NumTableCopies-1:0][NumBanks-1:0] lookup_reach;
  logic [NumRegions-1:0][NumTableCopies-1:0][NumBanks-1:0] maint_reach;

  for (genvar region = 0; region < NumRegions; region++) begin : g_reach
    assign lookup_reach[region] = u_dut.g_lane[region].u_lane.lookup_req;
    assign maint_reach[region]  = u_dut.g_lane[region].u_lane.maint_req_i;
  end

  logic [NumBanks-1:0] lookup_banks;
  logic                crossing_bank;
  logic                open_q;
  logic                shadow_bank;
  logic [NumSlots-1:0] flight_mask;
  logic [NumSlots-1:0] flight_mask_q;
  logic                flight_on_shadow;

  always_comb begin
    lookup_banks = '0;
    for (int region = 0; region < NumRegions; region++) begin
      for (int copy = 0; copy < NumTableCopies; copy++) begin
        lookup_banks |= lookup_reach[region][copy];
      end
    end
  end

  assign crossing_bank = tag_bank_q[look_slot_q];

  // Mark the slots whose crossings have started and not left the table
  always_comb begin
    flight_mask = '0;
    for (int offset = 0; offset < NumSlots; offset++) begin
      if (FlightWidth'(offset) < in_flight_q) begin
        flight_mask[look_slot_q+SlotWidth'(offset)] = 1'b1;
      end
    end
  end

  assign shadow_bank = !u_dut.u_ctrl.bank_q.active_bank;
  // A write takes effect one cycle after its request, so compare with the crossings started before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_mask_q <= '0;
    end else begin
      flight_mask_q <= flight_mask;
    end
  end

  assign flight_on_shadow = |(flight_mask_q & (shadow_bank ? tag_bank_q : ~tag_bank_q));

  // Follow the crossing between its first lookup and its end record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (end_valid_in && table_end_ready) begin
      open_q <= 1'b0;
    end else if (lookup_banks != '0) begin
      open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // The active bank stays with an open crossing until its end record
      ActiveFollowsCrossing : assert (!open_q || (u_dut.u_ctrl.bank_q.active_bank == crossing_bank));
      // A shadow write never reaches the bank of a crossing started before its request
      ShadowWriteSafe : assert (!u_dut.u_ctrl.write_valid_q || !flight_on_shadow);
      // Every lookup reads the bank of its crossing
      LookupInCrossingBank : assert ((lookup_banks & (crossing_bank ? 2'b01 : 2'b10)) == '0);
      // A lookup never shares a RAM port with maintenance
      LookupAvoidsMaint : assert ((lookup_reach & maint_reach) == '0);
    end
  end

endmodule
