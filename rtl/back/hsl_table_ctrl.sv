// Acceptance table bank control and maintenance

module hsl_table_ctrl
  import hsl_pkg::*;
(
    input logic clk_i,
    input logic [2:0] rst_tmr_ni,
    input logic rst_ni,
    input logic run_i,
    input logic [NumRegions-1:0][1:0] cand_valid_i,
    input logic [NumRegions-1:0] cand_ready_i,
    input logic [SlotWidth-1:0] cand_slot_i,
    input logic end_valid_i,
    input back_stats_t end_i,
    output logic end_open_o,
    input crossing_tag_t [NumSlots-1:0] tags_i,
    input logic bank_select_i,
    input logic swap_pending_i,
    input table_access_t table_access_i,
    output table_status_t table_status_o,
    output logic end_valid_o,
    output back_stats_t end_o,
    input logic end_ready_i,
    output logic [NumRegions-1:0] lane_enable_o,
    output logic [NumRegions-1:0][NumTableCopies-1:0][1:0] maint_req_o,
    output logic [NumRegions-1:0][NumTableCopies-1:0][1:0] maint_we_o,
    output logic [NumRegions-1:0][NumTableCopies-1:0][1:0] maint_repair_o,
    output logic [NumRegions-1:0][1:0][TableMacroAddrWidth-1:0] maint_addr_o,
    output logic [TableRamWidth-1:0] maint_wdata_o,
    output logic [NumRegions-1:0] scrub_capture_o,
    output logic scrub_bank_o,
    output logic [NumRegions-1:0] scrub_keep_o,
    input logic [NumRegions-1:0][1:0] scrub_single_i,
    input logic [NumRegions-1:0][1:0] scrub_double_i,
    output logic [NumRegions-1:0] readback_capture_o,
    output logic readback_bank_o,
    input logic [NumRegions-1:0][NumTableCopies-1:0][15:0] readback_crc_i,
    input logic [NumRegions-1:0][NumTableCopies-1:0] readback_single_i,
    input logic [NumRegions-1:0][NumTableCopies-1:0] readback_double_i,
    input logic [NumRegions-1:0] lane_busy_i,
    input logic [NumRegions-1:0][1:0] lane_single_i,
    input logic [NumRegions-1:0][1:0] lane_double_i,
    output logic [4:0] table_single_o,
    output logic [4:0] table_double_o,
    output logic [4:0] scrub_single_o,
    output logic [4:0] scrub_double_o,
    output logic shadow_write_refused_o,
    output logic seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumCopies = NumTableCopies;
  localparam int unsigned MacroWidth = TableMacroAddrWidth;
  localparam int unsigned RamWidth = TableRamWidth;
  localparam int unsigned ScrubPhaseWidth = 4;
  localparam int unsigned ReadbackCountWidth = TableWordAddrWidth + 1;
  localparam int unsigned EventWidth = 5;

  // Bank and crossing state
  typedef struct packed {
    logic                 run_seen;
    logic                 bank_seen;
    logic                 active_bank;
    logic [1:0]           outstanding;
    logic                 crossing_open;
    logic [SlotWidth-1:0] crossing_slot;
  } bank_state_t;

  typedef struct packed {
    logic                  done;
    logic [MacroWidth-1:0] word;
  } init_state_t;

  typedef struct packed {
    logic [ScrubPhaseWidth-1:0] phase;
    logic [MacroWidth-1:0]      word;
  } scrub_state_t;

  typedef struct packed {
    logic                          safe;
    logic                          busy;
    logic [ReadbackCountWidth-1:0] count;
  } readback_state_t;

  // Triplicated control state
  bank_state_t bank_q;
  bank_state_t bank_d;
  init_state_t init_q;
  init_state_t init_d;
  scrub_state_t scrub_q;
  scrub_state_t scrub_d;
  readback_state_t readback_q;
  readback_state_t readback_d;
  logic end_held_q;
  logic end_held_d;
  logic [4:0] mismatch;

  // Lookups
  logic [NumRegions-1:0] lane_fire;
  logic lookup_bank;
  logic any_fire;
  logic lanes_idle;
  logic end_ready;

  // Bank control
  logic toggle;
  logic immediate_swap;
  logic end_fire;
  logic crossing_begin;
  logic begin_bank;
  logic begin_switch;
  logic retire;
  logic bank_change;
  logic shadow_bank;
  logic maintenance_safe;

  // Encoded words
  logic [TableCheckWidth-1:0] zero_check;
  logic [RamWidth-1:0] zero_word;

  // Shadow write
  logic write_refuse;
  logic write_valid_q;
  logic [TableWordAddrWidth-1:0] write_addr_q;
  logic [TableWordBits-1:0] write_data_q;
  logic [TableCheckWidth-1:0] write_check;
  logic refused_q;

  // Scrub pipeline
  logic scrub_read;
  logic [RegionWidth-1:0] scrub_region;
  logic scrub_s1_valid_q;
  logic [RegionWidth-1:0] scrub_s1_region_q;
  logic [MacroWidth-1:0] scrub_s1_word_q;
  logic scrub_s1_bank_q;
  logic scrub_s2_valid_q;
  logic [RegionWidth-1:0] scrub_s2_region_q;
  logic [MacroWidth-1:0] scrub_s2_word_q;
  logic scrub_s2_bank_q;
  logic scrub_upper;
  logic [NumCopies-1:0] scrub_single;
  logic [NumCopies-1:0] scrub_double;
  logic [NumCopies-1:0] repair_valid_q;
  logic [RegionWidth-1:0] repair_region_q;
  logic [MacroWidth-1:0] repair_word_q;
  logic repair_bank_q;
  logic [NumCopies-1:0] repair_fire;
  logic [NumCopies-1:0] scrub_single_q;
  logic [NumCopies-1:0] scrub_double_q;

  // Readback pipeline
  logic readback_ok;
  logic readback_issue;
  logic readback_restart;
  logic [TableWordAddrWidth-1:0] readback_addr;
  logic readback_s1_valid_q;
  logic readback_s1_last_q;
  logic [RegionWidth-1:0] readback_s1_region_q;
  logic readback_s1_bank_q;
  logic readback_s2_valid_q;
  logic readback_s2_last_q;
  logic [RegionWidth-1:0] readback_s2_region_q;
  logic readback_s3_valid_q;
  logic readback_s3_last_q;
  logic [RegionWidth-1:0] readback_s3_region_q;
  logic [NumCopies-1:0][15:0] readback_word_crc;
  logic [NumCopies-1:0] readback_single;
  logic [NumCopies-1:0] readback_double;
  logic [NumCopies-1:0][15:0] readback_crc_q;
  logic readback_single_q;
  logic readback_double_q;

  // Error counts
  logic [EventWidth-1:0] lookup_single_q;
  logic [EventWidth-1:0] lookup_double_q;
  logic [CountWidth-1:0] crossing_double_q;
  back_stats_t end_q;

  // Add with saturation at the counter range
  function automatic logic [CountWidth-1:0] add_sat(input logic [CountWidth-1:0] a,
                                                    input logic [CountWidth-1:0] b);
    logic [CountWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // Shift a CRC-16 state over one table word of zeros
  function automatic logic [15:0] crc_zero_word(input logic [15:0] crc);
    return crc16_word(crc16_word(crc, 32'h0), 32'h0);
  endfunction

  // Encode the zero word written at start-up
  hsl_secded_enc #(
      .DataWidth(TableWordBits)
  ) u_zero_enc (
      .data_i (TableWordBits'(0)),
      .check_o(zero_check)
  );

  assign zero_word = {zero_check, TableWordBits'(0)};

  // Control registers
  hsl_tmr_reg #(
      .Width($bits(bank_state_t))
  ) u_bank_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (bank_d),
      .q_o       (bank_q),
      .mismatch_o(mismatch[0])
  );

  hsl_tmr_reg #(
      .Width($bits(init_state_t))
  ) u_init_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (init_d),
      .q_o       (init_q),
      .mismatch_o(mismatch[1])
  );

  hsl_tmr_reg #(
      .Width($bits(scrub_state_t))
  ) u_scrub_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (scrub_d),
      .q_o       (scrub_q),
      .mismatch_o(mismatch[2])
  );

  hsl_tmr_reg #(
      .Width($bits(readback_state_t))
  ) u_readback_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (readback_d),
      .q_o       (readback_q),
      .mismatch_o(mismatch[3])
  );

  hsl_tmr_reg #(
      .Width(1)
  ) u_end_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (end_held_d),
      .q_o       (end_held_q),
      .mismatch_o(mismatch[4])
  );

  assign seu_o = |mismatch;

  // Step the start-up writer
  always_comb begin
    init_d = init_q;
    if (!init_q.done) begin
      init_d.word = init_q.word + 1'b1;
      init_d.done = (init_q.word == '1);
    end
  end

  // Track lookups in flight
  for (genvar region = 0; region < NumRegions; region++) begin : g_fire
    assign lane_fire[region] = cand_ready_i[region] && (|cand_valid_i[region]);
  end

  assign lookup_bank = tags_i[cand_slot_i].bank_select;
  assign any_fire = |lane_fire;
  assign lanes_idle = !(|lane_busy_i) && (lookup_double_q == '0);

  // Follow the bank of the crossing being looked up
  // Judge a bank change by the run state of the cycle in which crossing control made it, because a
  // crossing can start with a new bank in the last running cycle
  assign toggle = bank_select_i != bank_q.bank_seen;
  assign immediate_swap = toggle && !bank_q.run_seen;
  assign end_fire = end_valid_i && end_ready;
  assign crossing_begin = !bank_q.crossing_open && (any_fire || end_fire);
  assign begin_bank = any_fire ? lookup_bank : tags_i[end_i.slot].bank_select;
  assign begin_switch = crossing_begin && (begin_bank != bank_q.active_bank);
  assign retire = begin_switch && (bank_q.outstanding != '0);

  always_comb begin
    bank_d = bank_q;
    bank_d.bank_seen = bank_select_i;
    bank_d.run_seen = run_i;
    if (immediate_swap) begin
      bank_d.active_bank = bank_select_i;
      bank_d.outstanding = '0;
    end else begin
      if (begin_switch) begin
        bank_d.active_bank = begin_bank;
      end
      if (toggle && !retire && bank_q.outstanding != '1) begin
        bank_d.outstanding = bank_q.outstanding + 1'b1;
      end else if (!toggle && retire) begin
        bank_d.outstanding = bank_q.outstanding - 1'b1;
      end
    end
    if (end_fire) begin
      bank_d.crossing_open = 1'b0;
    end else if (any_fire && !bank_q.crossing_open) begin
      bank_d.crossing_open = 1'b1;
      bank_d.crossing_slot = cand_slot_i;
    end
  end

  assign bank_change = bank_d.active_bank != bank_q.active_bank;
  assign shadow_bank = !bank_q.active_bank;

  // The shadow bank is free only when every started crossing uses the active bank
  assign maintenance_safe = init_q.done && !swap_pending_i && (bank_q.outstanding == '0) && !toggle
      && (bank_select_i == bank_q.active_bank);

  // Refuse or stage a shadow write
  assign write_refuse = !maintenance_safe || readback_q.busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      write_valid_q <= table_access_i.write && !write_refuse;
      refused_q <= table_access_i.write && write_refuse;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_access_i.write) begin
      write_addr_q <= table_access_i.addr;
      write_data_q <= table_access_i.wdata;
    end
  end

  hsl_secded_enc #(
      .DataWidth(TableWordBits)
  ) u_write_enc (
      .data_i (write_data_q),
      .check_o(write_check)
  );

  assign shadow_write_refused_o = refused_q;

  // Reserve one cycle in 16 per region for the scrubber, both copies at once
  assign scrub_region = scrub_q.phase[ScrubPhaseWidth-1:1];
  assign scrub_read = init_q.done && !scrub_q.phase[0];

  always_comb begin
    scrub_d = scrub_q;
    if (init_q.done) begin
      scrub_d.phase = scrub_q.phase + 1'b1;
      if (scrub_q.phase == '1) begin
        scrub_d.word = scrub_q.word + 1'b1;
      end
    end
  end

  // Take the decoded scrub word of the region in the read data stage
  assign scrub_upper = 32'(scrub_s2_region_q) >= NumRegions / 2;

  // Take the scrub flags of the region in the read data stage. A lane gives them by candidate, and
  // the lanes of the upper regions read copy 1 for candidate 0.
  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_scrub_copy
    assign scrub_single[copy] = scrub_single_i[scrub_s2_region_q][1'(copy)^scrub_upper];
    assign scrub_double[copy] = scrub_double_i[scrub_s2_region_q][1'(copy)^scrub_upper];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_s1_valid_q <= 1'b0;
      scrub_s2_valid_q <= 1'b0;
      repair_valid_q   <= '0;
      scrub_single_q   <= '0;
      scrub_double_q   <= '0;
    end else begin
      scrub_s1_valid_q <= scrub_read && !bank_change;
      scrub_s2_valid_q <= scrub_s1_valid_q && !bank_change;
      repair_valid_q   <= (scrub_s2_valid_q && !bank_change) ? scrub_single : '0;
      scrub_single_q   <= scrub_s2_valid_q ? scrub_single : '0;
      scrub_double_q   <= scrub_s2_valid_q ? scrub_double : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_read) begin
      scrub_s1_region_q <= scrub_region;
      scrub_s1_word_q   <= scrub_q.word;
      scrub_s1_bank_q   <= bank_q.active_bank;
    end
    if (scrub_s1_valid_q) begin
      scrub_s2_region_q <= scrub_s1_region_q;
      scrub_s2_word_q   <= scrub_s1_word_q;
      scrub_s2_bank_q   <= scrub_s1_bank_q;
    end
    if (scrub_s2_valid_q) begin
      repair_region_q <= scrub_s2_region_q;
      repair_word_q   <= scrub_s2_word_q;
      repair_bank_q   <= scrub_s2_bank_q;
    end
  end

  // Drop the repair if its bank is no longer active
  assign repair_fire = (repair_bank_q == bank_q.active_bank) ? repair_valid_q : '0;

  assign scrub_single_o = EventWidth'(scrub_single_q[0]) + EventWidth'(scrub_single_q[1]);
  assign scrub_double_o = EventWidth'(scrub_double_q[0]) + EventWidth'(scrub_double_q[1]);

  // Read the shadow bank end to end, restarting whenever it may change. The readback follows the
  // shadow bank's safety one cycle late, which keeps the bank and swap inputs off the RAM requests
  // of the lanes. A read issued in the cycle of a bank change is dropped by the restart that follows
  // it, and a crossing on the new bank looks up no earlier than two cycles after its start.
  assign readback_ok = readback_q.safe && !write_valid_q;
  assign readback_restart = readback_q.busy && !readback_ok;
  assign readback_issue = readback_q.busy && readback_ok && !readback_q.count[TableWordAddrWidth];
  assign readback_addr = readback_q.count[TableWordAddrWidth-1:0];

  always_comb begin
    readback_d = readback_q;
    readback_d.safe = maintenance_safe;
    if (!readback_q.busy) begin
      if (table_access_i.readback_start && init_q.done) begin
        readback_d.busy  = 1'b1;
        readback_d.count = '0;
      end
    end else if (readback_restart) begin
      readback_d.count = '0;
    end else begin
      if (readback_issue) begin
        readback_d.count = readback_q.count + 1'b1;
      end
      // End the pass only while the shadow bank is still safe, because the safety seen by the
      // restart is one cycle old and a bank change in this cycle would otherwise go unseen
      if (readback_s3_valid_q && readback_s3_last_q && maintenance_safe) begin
        readback_d.busy = 1'b0;
      end
    end
  end

  // Take the CRC term and flags that the lane registered after decoding the shadow word
  assign readback_word_crc = readback_crc_i[readback_s3_region_q];
  assign readback_single   = readback_single_i[readback_s3_region_q];
  assign readback_double   = readback_double_i[readback_s3_region_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_s1_valid_q <= 1'b0;
      readback_s2_valid_q <= 1'b0;
      readback_s3_valid_q <= 1'b0;
      readback_single_q <= 1'b0;
      readback_double_q <= 1'b0;
      readback_crc_q <= {NumCopies{CrcInit}};
    end else begin
      readback_s1_valid_q <= readback_issue;
      readback_s2_valid_q <= readback_s1_valid_q && !readback_restart;
      readback_s3_valid_q <= readback_s2_valid_q && !readback_restart;
      if ((!readback_q.busy && readback_d.busy) || readback_restart) begin
        readback_single_q <= 1'b0;
        readback_double_q <= 1'b0;
        readback_crc_q <= {NumCopies{CrcInit}};
      end else if (readback_s3_valid_q) begin
        readback_single_q <= readback_single_q || (|readback_single);
        readback_double_q <= readback_double_q || (|readback_double);
        for (int copy = 0; copy < NumCopies; copy++) begin
          readback_crc_q[copy] <= crc_zero_word(readback_crc_q[copy]) ^ readback_word_crc[copy];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (readback_issue) begin
      readback_s1_last_q   <= (readback_addr == '1);
      readback_s1_region_q <= readback_addr[TableWordAddrWidth-1:MacroWidth];
      readback_s1_bank_q   <= shadow_bank;
    end
    if (readback_s1_valid_q) begin
      readback_s2_last_q   <= readback_s1_last_q;
      readback_s2_region_q <= readback_s1_region_q;
    end
    if (readback_s2_valid_q) begin
      readback_s3_last_q   <= readback_s2_last_q;
      readback_s3_region_q <= readback_s2_region_q;
    end
  end

  // Drive the maintenance side of every RAM port
  always_comb begin
    for (int region = 0; region < NumRegions; region++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        maint_addr_o[region][bank] = '0;
        if (!init_q.done) begin
          maint_addr_o[region][bank] = init_q.word;
        end else if (bank[0] == bank_q.active_bank) begin
          if ((|repair_fire) && repair_region_q == region[RegionWidth-1:0]) begin
            maint_addr_o[region][bank] = repair_word_q;
          end else if (scrub_read && scrub_region == region[RegionWidth-1:0]) begin
            maint_addr_o[region][bank] = scrub_q.word;
          end
        end else begin
          if (write_valid_q && write_addr_q[TableWordAddrWidth-1:MacroWidth] == region[RegionWidth-1:0]) begin
            maint_addr_o[region][bank] = write_addr_q[MacroWidth-1:0];
          end else if (readback_issue
                       && readback_addr[TableWordAddrWidth-1:MacroWidth] == region[RegionWidth-1:0]) begin
            maint_addr_o[region][bank] = readback_addr[MacroWidth-1:0];
          end
        end

        for (int copy = 0; copy < NumCopies; copy++) begin
          maint_req_o[region][copy][bank] = 1'b0;
          maint_we_o[region][copy][bank] = 1'b0;
          maint_repair_o[region][copy][bank] = 1'b0;
          if (!init_q.done) begin
            maint_req_o[region][copy][bank] = 1'b1;
            maint_we_o[region][copy][bank]  = 1'b1;
          end else if (bank[0] == bank_q.active_bank) begin
            if (repair_fire[copy] && repair_region_q == region[RegionWidth-1:0]) begin
              maint_req_o[region][copy][bank] = 1'b1;
              maint_we_o[region][copy][bank] = 1'b1;
              maint_repair_o[region][copy][bank] = 1'b1;
            end else if (scrub_read && scrub_region == region[RegionWidth-1:0]) begin
              maint_req_o[region][copy][bank] = 1'b1;
            end
          end else begin
            if (write_valid_q && write_addr_q[TableWordAddrWidth-1:MacroWidth] == region[RegionWidth-1:0]) begin
              maint_req_o[region][copy][bank] = 1'b1;
              maint_we_o[region][copy][bank]  = 1'b1;
            end else if (readback_issue
                         && readback_addr[TableWordAddrWidth-1:MacroWidth] == region[RegionWidth-1:0]) begin
              maint_req_o[region][copy][bank] = 1'b1;
            end
          end
        end
      end

      // Lanes take lookups when no end record is held and no maintenance slot is theirs. The lane
      // also holds lookups while an end record waits.
      lane_enable_o[region] = init_q.done && !end_held_q
          && !(scrub_read && scrub_region == region[RegionWidth-1:0])
          && !((|repair_valid_q) && repair_region_q == region[RegionWidth-1:0]);

      scrub_capture_o[region] = scrub_s1_valid_q && scrub_s1_region_q == region[RegionWidth-1:0];
      scrub_keep_o[region] = scrub_s2_valid_q && scrub_s2_region_q == region[RegionWidth-1:0];
      readback_capture_o[region] = readback_s1_valid_q
          && readback_s1_region_q == region[RegionWidth-1:0];
    end
  end

  // Write zeros at start-up and the staged shadow word after it
  assign maint_wdata_o = init_q.done ? {write_check, write_data_q} : zero_word;
  assign scrub_bank_o = scrub_s1_bank_q;
  assign readback_bank_o = readback_s1_bank_q;

  // Count lookup errors per cycle and per crossing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_single_q   <= '0;
      lookup_double_q   <= '0;
      crossing_double_q <= '0;
    end else begin
      lookup_single_q <= EventWidth'(count_ones(OnesInputWidth'(lane_single_i)));
      lookup_double_q <= EventWidth'(count_ones(OnesInputWidth'(lane_double_i)));
      if (end_fire) begin
        crossing_double_q <= '0;
      end else begin
        crossing_double_q <= add_sat(crossing_double_q, CountWidth'(lookup_double_q));
      end
    end
  end

  assign table_single_o = lookup_single_q;
  assign table_double_o = lookup_double_q;

  // Pass the end record on once every lookup before it has left. The table ANDs the open state with
  // the idle lanes at its port, so that no lane output reaches end_ready_o through this unit.
  assign end_open_o = init_q.done && !end_held_q && (lookup_double_q == '0);
  assign end_ready = init_q.done && !end_held_q && lanes_idle;

  always_comb begin
    end_held_d = end_held_q;
    if (end_fire) begin
      end_held_d = 1'b1;
    end else if (end_ready_i) begin
      end_held_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_fire) begin
      end_q <= end_i;
      end_q.table_double <= add_sat(end_i.table_double, crossing_double_q);
    end
  end

  assign end_valid_o = end_held_q;
  assign end_o = end_q;

  // Status
  always_comb begin
    table_status_o = '0;
    table_status_o.init_done = init_q.done;
    table_status_o.write_refused = refused_q;
    table_status_o.readback_busy = readback_q.busy;
    table_status_o.readback_crc = readback_crc_q;
    table_status_o.readback_single = readback_single_q;
    table_status_o.readback_double = readback_double_q;
  end

  `HSL_ASSERT(
      OneBankPerCrossing,
      any_fire && bank_q.crossing_open |-> (cand_slot_i == bank_q.crossing_slot) && (lookup_bank == bank_q.active_bank),
      clk_i, rst_ni)
  `HSL_ASSERT(EndOfOpenCrossing,
              end_fire && bank_q.crossing_open |-> end_i.slot == bank_q.crossing_slot, clk_i,
              rst_ni)
  `HSL_ASSERT_NEVER(LookupBeforeInit, any_fire && !init_q.done, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LookupWithEndPending, any_fire && end_valid_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(RepairMeetsScrub, (|repair_valid_q) && scrub_read, clk_i, rst_ni)
  `HSL_ASSERT(EndHeld, end_valid_o && !end_ready_i |=> end_valid_o && $stable(end_o), clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(EndValidKnown, end_valid_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(OpenKnown, end_open_o, clk_i, rst_ni)
  `HSL_COVER(RepairWritten, |repair_fire, clk_i, rst_ni)
  `HSL_COVER(RepairDropped, scrub_s2_valid_q && bank_change && (|scrub_single), clk_i, rst_ni)
  `HSL_COVER(ReadbackRestart, readback_restart, clk_i, rst_ni)

endmodule
