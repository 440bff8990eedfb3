// Front layer test

module tb #(
    parameter bit TimeWalkEnable = 1'b1
);

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Layer = 0;
  localparam int unsigned Spacing = 640;
  localparam int unsigned NumCauses = 6;
  localparam int unsigned PinToLast = 9;

  logic             [               2:0]                    rst_tmr_n;
  logic                                                     rst_n;
  logic             [               7:0]                    fast_cmd;
  logic             [     NumLayers-1:0][BusesPerLayer-1:0] hit_valid;
  hit_word_t        [ BusesPerLayer-1:0]                    hit_data;
  logic                                                     run;
  cfg_front_t                                               cfg_front;
  watchdog_cfg_t                                            watchdog_cfg;
  front_slot_t                                              slot;
  crossing_tag_t    [      NumSlots-1:0]                    tags;
  cfg_front_t                                               cfg_front_slot;
  cfg_back_t        [      NumSlots-1:0]                    cfg_back_out;
  logic                                                     window_idle;
  logic                                                     swap_pending;
  logic                                                     bank_select;
  logic             [               4:0]                    ctrl_events;
  logic                                                     ctrl_seu;
  mask_access_t                                             mask_access;
  logic                                                     mask_busy;
  logic             [MaskWordPixels-1:0]                    mask_rdata;
  tc_access_t                                               tc_access;
  logic             [               7:0]                    tc_rdata;
  logic             [ BusesPerLayer-1:0]                    valid;
  timed_hit_t       [ BusesPerLayer-1:0]                    hit;
  logic                                                     last;
  logic             [     SlotWidth-1:0]                    out_slot;
  front_stats_t                                             stats;
  logic                                                     stats_valid;
  logic             [               5:0][              3:0] rejects;
  logic             [               2:0]                    mask_single;
  logic             [               2:0]                    mask_double;
  logic                                                     init_done;
  logic                                                     seu;
  automask_access_t                                         automask_access;
  automask_status_t                                         automask_status;
  automask_events_t                                         automask_events;

  hsl_crossing_ctrl u_ctrl (
      .clk_i              (clk),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .fast_cmd_i         (fast_cmd),
      .hit_valid_i        (hit_valid),
      .run_i              (run),
      .cfg_front_i        (cfg_front),
      .cfg_back_i         ('0),
      .watchdog_cfg_i     (watchdog_cfg),
      .swap_request_i     (1'b0),
      .slot_o             (slot),
      .trigger_o          (),
      .resync_o           (),
      .tags_o             (tags),
      .cfg_front_o        (cfg_front_slot),
      .cfg_back_o         (cfg_back_out),
      .window_idle_o      (window_idle),
      .swap_pending_o     (swap_pending),
      .bank_select_o      (bank_select),
      .fcmd_invalid_o     (ctrl_events[0]),
      .watchdog_inserted_o(ctrl_events[1]),
      .late_start_o       (ctrl_events[2]),
      .id_mismatch_o      (ctrl_events[3]),
      .swap_ignored_o     (ctrl_events[4]),
      .seu_o              (ctrl_seu)
  );

  hsl_front_layer #(
      .Layer         (Layer),
      .TimeWalkEnable(TimeWalkEnable)
  ) dut (
      .clk_i              (clk),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .hit_valid_i        (hit_valid[Layer]),
      .hit_data_i         (hit_data),
      .slot_i             (slot),
      .cfg_front_i        (cfg_front_slot),
      .window_idle_i      (window_idle),
      .mask_access_i      (mask_access),
      .mask_busy_o        (mask_busy),
      .mask_rdata_o       (mask_rdata),
      .automask_access_i  (automask_access),
      .automask_status_o  (automask_status),
      .automask_events_o  (automask_events),
      .tc_access_i        (tc_access),
      .tc_rdata_o         (tc_rdata),
      .valid_o            (valid),
      .hit_o              (hit),
      .last_o             (last),
      .slot_o             (out_slot),
      .stats_o            (stats),
      .stats_valid_o      (stats_valid),
      .rejects_o          (rejects),
      .mask_single_o      (mask_single),
      .mask_double_o      (mask_double),
      .init_done_o        (init_done),
      .seu_o              (seu),
      .hist_cfg_i         ('0),
      .hist_count_enable_i(1'b0),
      .hist_rdata_o       (),
      .spy_received_o     (),
      .spy_raw_o          ()
  );

  // Reference state, written from the specification
  logic        [MaskWordPixels-1:0] mask_model     [BusesPerLayer] [MaskWords];
  int                               ram_error      [BusesPerLayer] [MaskWords];
  logic        [               7:0] time_walk_model[           32];
  logic signed [               7:0] offset_model   [           64];

  typedef struct {
    int            slot;
    int            last_cycle;
    timed_hit_t    hits[BusesPerLayer][$];
    layer_counts_t counts;
    bit            mask_double;
  } crossing_t;

  crossing_t  expected_out             [            $];
  crossing_t  expected_stats           [            $];
  hit_word_t  sent                     [BusesPerLayer] [$];
  int         now;
  int         crossings;
  int         slot_next;
  longint     reject_expected          [    NumCauses];
  longint     reject_seen              [    NumCauses];
  longint     single_expected;
  longint     double_expected;
  longint     single_seen;
  longint     double_seen;
  timed_hit_t collected                [BusesPerLayer] [$];
  int         last_seen_cycle;
  int         frames_checked;
  int         seu_cycles;
  int         upsets;
  longint     clustered_total;
  longint     masked_total;

  // Pixels that the auto-mask must mask in the next modelled crossing, worked out by hand
  int         automask_expected        [BusesPerLayer] [$];
  longint     automask_masked_expected;
  longint     automask_masked_seen;
  longint     automask_entered_seen;

  function automatic void check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("tb: ERROR at cycle %0d: %s", now, what);
    end
  endfunction

  function automatic hit_word_t make_word(input int col, input int row, input int toa,
                                          input int tot, input bit bad_parity);
    hit_word_t word;
    word.col = 9'(col);
    word.row = 8'(row);
    word.toa = 8'(toa);
    word.tot = 5'(tot);
    word.spare = 1'(random_range(StreamMain, 0, 1));
    word.parity = 1'b0;
    word.parity = (^word) ^ bad_parity;
    return word;
  endfunction

  // Expected time of a hit
  function automatic logic [TimeWidth-1:0] corrected_time(input hit_t value);
    int time_value;
    time_value = int'(value.toa) - (TimeWalkEnable ? int'(time_walk_model[value.tot]) : 0) -
                 int'(offset_model[value.col>>3]);
    if (time_value < 0) time_value = 0;
    if (time_value > 255) time_value = 255;
    return TimeWidth'(time_value);
  endfunction

  // Reference intake, mask and time correction of one crossing
  function automatic void model_crossing(input int slot_index, input int last_cycle,
                                         input int hit_cap);
    crossing_t crossing;
    crossing.slot = slot_index;
    crossing.last_cycle = last_cycle;
    crossing.counts = '0;
    crossing.mask_double = 1'b0;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      hit_t accepted[$];
      bit has_previous;
      int previous;
      has_previous = 1'b0;
      previous = 0;
      for (int index = 0; index < sent[bus].size(); index++) begin
        hit_word_t word;
        int pixel;
        word  = sent[bus][index];
        pixel = int'({word.col, word.row});
        crossing.counts.received++;
        if (^word) begin
          crossing.counts.rej_parity++;
        end else if (int'(word.col) / ColsPerBus != bus) begin
          crossing.counts.rej_range++;
        end else if (has_previous && pixel == previous) begin
          crossing.counts.rej_duplicate++;
          if (word.toa < accepted[$].toa) accepted[$].toa = word.toa;
          if (word.tot > accepted[$].tot) accepted[$].tot = word.tot;
        end else if (has_previous && pixel < previous) begin
          crossing.counts.rej_order++;
        end else if (accepted.size() >= hit_cap) begin
          crossing.counts.rej_cap++;
        end else begin
          accepted.push_back('{col: word.col, row: word.row, toa: word.toa, tot: word.tot});
          has_previous = 1'b1;
          previous = pixel;
        end
      end
      foreach (accepted[index]) begin
        int address;
        bit masked;
        address = int'({accepted[index].col[5:0], accepted[index].row[7:4]});
        masked  = mask_model[bus][address][accepted[index].row[3:0]];
        if (ram_error[bus][address] == 1) single_expected++;
        if (ram_error[bus][address] == 2) begin
          double_expected++;
          crossing.mask_double = 1'b1;
          masked = 1'b0;
        end
        if (!masked) begin
          int local_pixel;
          local_pixel = int'({accepted[index].col[LocalColWidth-1:0], accepted[index].row});
          foreach (automask_expected[bus][listed]) begin
            if (automask_expected[bus][listed] == local_pixel) masked = 1'b1;
          end
          if (masked) automask_masked_expected++;
        end
        if (masked) begin
          crossing.counts.masked++;
        end else begin
          crossing.counts.clustered++;
          crossing.hits[bus].push_back('{col: accepted[index].col, row: accepted[index].row,
                                       time_rel: corrected_time(accepted[index]),
                                       tot: accepted[index].tot});
        end
      end
      sent[bus].delete();
      automask_expected[bus].delete();
    end
    clustered_total += crossing.counts.clustered;
    masked_total += crossing.counts.masked;
    reject_expected[1] += crossing.counts.rej_parity;
    reject_expected[2] += crossing.counts.rej_range;
    reject_expected[3] += crossing.counts.rej_duplicate;
    reject_expected[4] += crossing.counts.rej_order;
    reject_expected[5] += crossing.counts.rej_cap;
    expected_out.push_back(crossing);
    expected_stats.push_back(crossing);
  endfunction

  // Cycle, with monitors of the outputs
  task automatic step();
    @(posedge clk);
    #1;
    fast_cmd = '0;
    hit_valid = '0;
    hit_data = '0;
    mask_access.req = 1'b0;
    tc_access.we = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int cause = 0; cause < NumCauses; cause++) reject_seen[cause] += rejects[cause];
      if (seu || ctrl_seu) seu_cycles++;
      single_seen += mask_single;
      double_seen += mask_double;
      automask_masked_seen += automask_events.masked;
      automask_entered_seen += automask_events.entered;
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        if (valid[bus]) collected[bus].push_back(hit[bus]);
      end
      if (last) begin
        crossing_t crossing;
        if (expected_out.size() == 0) begin
          check(1'b0, "end marker without a crossing");
        end else begin
          crossing = expected_out.pop_front();
          check(out_slot == SlotWidth'(crossing.slot), $sformatf(
                "end marker slot %0d, expected %0d", out_slot, crossing.slot));
          check(now == crossing.last_cycle + PinToLast, $sformatf(
                "end marker at %0d, last slot at %0d", now, crossing.last_cycle));
          for (int bus = 0; bus < BusesPerLayer; bus++) begin
            check(collected[bus].size() == crossing.hits[bus].size(), $sformatf(
                  "slot %0d bus %0d: %0d hits, expected %0d",
                  crossing.slot,
                  bus,
                  collected[bus].size(),
                  crossing.hits[bus].size()
                  ));
            for (int index = 0; index < crossing.hits[bus].size(); index++) begin
              if (index < collected[bus].size()) begin
                check(collected[bus][index] == crossing.hits[bus][index], $sformatf(
                      "slot %0d bus %0d hit %0d: %h, expected %h",
                      crossing.slot,
                      bus,
                      index,
                      collected[bus][index],
                      crossing.hits[bus][index]
                      ));
              end
            end
            collected[bus].delete();
          end
          frames_checked++;
        end
      end
      if (stats_valid) begin
        crossing_t crossing;
        if (expected_stats.size() == 0) begin
          check(1'b0, "stats without a crossing");
        end else begin
          crossing = expected_stats.pop_front();
          check(stats.slot == SlotWidth'(crossing.slot), "stats slot");
          check(now == crossing.last_cycle + PinToLast, "stats record with the end marker");
          check(stats.counts == crossing.counts, $sformatf(
                "slot %0d counts %p, expected %p", crossing.slot, stats.counts, crossing.counts));
          check(stats.mask_double == crossing.mask_double, "mask_double flag");
          check(stats.hit_cap_reached == (crossing.counts.rej_cap != 0), "hit_cap_reached flag");
        end
      end
    end
    now++;
  end

  // Slow-control accesses
  task automatic mask_write(input int bus, input int address, input logic [15:0] data);
    int limit;
    limit = 0;
    while (dut.lane_busy[bus] && limit < 5000) begin
      step();
      limit++;
    end
    check(!dut.lane_busy[bus], "mask lane never free");
    mask_access = '{
        req: 1'b1,
        we: 1'b1,
        layer: 1'(Layer),
        bus: 3'(bus),
        addr: 10'(address),
        wdata: data
    };
    step();
  endtask

  task automatic wait_mask_idle();
    int limit;
    limit = 0;
    while (mask_busy && limit < 5000) begin
      step();
      limit++;
    end
    check(!mask_busy, "mask access never completed");
  endtask

  task automatic mask_fetch(input int bus, input int address, output logic [15:0] data);
    mask_access = '{
        req: 1'b1,
        we: 1'b0,
        layer: 1'(Layer),
        bus: 3'(bus),
        addr: 10'(address),
        wdata: '0
    };
    step();
    wait_mask_idle();
    data = mask_rdata;
  endtask

  task automatic table_write(input bit is_offset, input int index, input logic [7:0] data);
    tc_access = '{
        we: 1'b1,
        layer: 1'(Layer),
        is_offset: is_offset,
        index: 6'(index),
        wdata: data
    };
    step();
  endtask

  function automatic logic [7:0] command(input logic [2:0] kind, input logic [3:0] payload);
    return {kind, payload, ^{kind, payload}};
  endfunction

  // Generate one bus's words: mostly ordered, with duplicates, order, parity and range faults
  function automatic void generate_words(input int bus, input int count,
                                         output hit_word_t words[$]);
    int col;
    int row;
    col = bus * ColsPerBus + random_range(StreamMain, 0, 6);
    row = random_range(StreamMain, 0, 40);
    words.delete();
    for (int index = 0; index < count; index++) begin
      int kind;
      int toa;
      int tot;
      kind = random_range(StreamMain, 0, 99);
      toa  = random_range(StreamMain, 0, 255);
      tot  = random_range(StreamMain, 0, 31);
      if (kind < 10 && index > 0) begin
        words.push_back(make_word(col, row, toa, tot, 1'b0));
      end else if (kind < 15 && index > 0) begin
        words.push_back(make_word(col, (row > 0) ? row - 1 : 0, toa, tot, 1'b0));
      end else if (kind < 19) begin
        words.push_back(make_word(col, row + 1, toa, tot, 1'b1));
      end else if (kind < 22) begin
        words.push_back(make_word(((bus + 1) % BusesPerLayer) * ColsPerBus + 3, row, toa, tot, 1'b0
                        ));
      end else begin
        row += random_range(StreamMain, 1, 9);
        if (row > 255) begin
          row = random_range(StreamMain, 0, 20);
          col++;
        end
        if (col >= (bus + 1) * ColsPerBus) col = (bus + 1) * ColsPerBus - 1;
        words.push_back(make_word(col, row, toa, tot, 1'b0));
      end
    end
  endfunction

  // One crossing: start, words inside the window, then the model
  task automatic crossing(input int window, input int words_per_bus, input int gap);
    hit_word_t words       [BusesPerLayer][$];
    int        start_cycle;
    int        hit_cap;
    hit_cap = (cfg_front.hit_cap > 512) ? 512 : int'(cfg_front.hit_cap);
    cfg_front.window_length = 10'(window);
    for (int bus = 0; bus < BusesPerLayer; bus++) generate_words(bus, words_per_bus, words[bus]);
    start_cycle = now;
    fast_cmd = command(3'b011, 4'(crossings));
    for (int cycle = 0; cycle < window; cycle++) begin
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        int left;
        left = words[bus].size();
        if (left > 0 && (left >= window - cycle || random_range(StreamMain, 0, 99) < 50)) begin
          hit_valid[Layer][bus] = 1'b1;
          hit_data[bus] = words[bus].pop_front();
          sent[bus].push_back(hit_data[bus]);
        end
      end
      step();
    end
    model_crossing(slot_next, start_cycle + window - 1, hit_cap);
    slot_next = (slot_next + 1) % NumSlots;
    crossings++;
    repeat (gap) step();
  endtask

  // Words between windows are rejected as out of window
  task automatic stray_words(input int count);
    for (int index = 0; index < count; index++) begin
      hit_valid[Layer][index%BusesPerLayer] = 1'b1;
      hit_data[index%BusesPerLayer] =
          make_word((index % BusesPerLayer) * ColsPerBus, 0, 0, 0, 1'b0);
      reject_expected[0]++;
      step();
    end
  endtask

  // Drive one word and keep it for the model
  task automatic drive(input int bus, input int local_col, input int row, input int toa);
    hit_valid[Layer][bus] = 1'b1;
    hit_data[bus] = make_word(bus * ColsPerBus + local_col, row, toa, 3, 1'b0);
    sent[bus].push_back(hit_data[bus]);
  endtask

  // A crossing with one pixel on every bus at a fixed offset, started a fixed time before the next
  task automatic pixel_crossing(input int local_col, input int row, input int offset,
                                input int spacing, input bit expect_masked);
    int start_cycle;
    start_cycle = now;
    fast_cmd = command(3'b011, 4'(crossings));
    for (int cycle = 0; cycle < 512; cycle++) begin
      if (cycle == offset) begin
        for (int bus = 0; bus < BusesPerLayer; bus++) drive(bus, local_col, row, 20);
      end
      step();
    end
    if (expect_masked) begin
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        automask_expected[bus].push_back(int'({6'(local_col), 8'(row)}));
      end
    end
    model_crossing(slot_next, start_cycle + 511, 512);
    slot_next = (slot_next + 1) % NumSlots;
    crossings++;
    repeat (spacing - 512) step();
  endtask

  // Entries and candidate slots in use in the whole layer
  task automatic check_automask_use(input int used, input int candidates);
    check(
        automask_status.used == AutomaskLayerCountWidth'(used) &&
              automask_status.candidates == AutomaskLayerCountWidth'(candidates),
        $sformatf(
        "auto-mask holds %0d entries and %0d candidates, expected %0d and %0d",
        automask_status.used,
        automask_status.candidates,
        used,
        candidates
        ));
  endtask

  task automatic automask_clear();
    int limit;
    automask_access = '{clear: 1'b1, layer: 1'b0, index: '0};
    step();
    automask_access = '0;
    step();
    limit = 0;
    while (automask_status.clear_pending && limit < 1000) begin
      step();
      limit++;
    end
    check(!automask_status.clear_pending, "auto-mask clear never applied");
    repeat (4) step();
    check(automask_status.used == '0 && automask_status.candidates == '0,
          "auto-mask state left after a clear");
  endtask

  `include "hsl_unit_reset.svh"

  task automatic model_reset();
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      for (int address = 0; address < MaskWords; address++) begin
        mask_model[bus][address] = '0;
        ram_error[bus][address]  = 0;
      end
      sent[bus].delete();
      collected[bus].delete();
      automask_expected[bus].delete();
    end
    foreach (time_walk_model[index]) time_walk_model[index] = '0;
    foreach (offset_model[index]) offset_model[index] = '0;
    expected_out.delete();
    expected_stats.delete();
    slot_next = 0;
    crossings = 0;
  endtask

  task automatic wait_init();
    int limit;
    limit = 0;
    while (!init_done && limit < 3000) begin
      step();
      limit++;
    end
    check(init_done, "mask initialisation never finished");
    $display("tb: mask initialised after %0d cycles", limit);
  endtask

  // Flip bits of a stored mask word, behind the decoder's back
  task automatic inject(input int bus, input int address, input int flips);
    logic [21:0] word;
    case (bus)
      0: word = dut.g_lane[0].u_mask.u_ram.mem[address];
      1: word = dut.g_lane[1].u_mask.u_ram.mem[address];
      2: word = dut.g_lane[2].u_mask.u_ram.mem[address];
      default: word = dut.g_lane[3].u_mask.u_ram.mem[address];
    endcase
    word[3] = ~word[3];
    if (flips == 2) word[17] = ~word[17];
    case (bus)
      0: dut.g_lane[0].u_mask.u_ram.mem[address] = word;
      1: dut.g_lane[1].u_mask.u_ram.mem[address] = word;
      2: dut.g_lane[2].u_mask.u_ram.mem[address] = word;
      default: dut.g_lane[3].u_mask.u_ram.mem[address] = word;
    endcase
    ram_error[bus][address] = flips;
  endtask

  // Flip one bit of one copy of a triplicated register, between clock edges
  task automatic upset();
    int which;
    which = random_range(StreamUpset, 0, 6);
    case (which)
      0: begin
        int bit_index = random_range(StreamUpset, 0, $bits(dut.u_marker.copy0_q) - 1);
        dut.u_marker.copy0_q[bit_index] = ~dut.u_marker.copy0_q[bit_index];
      end
      1: begin
        int bit_index = random_range(StreamUpset, 0, $bits(u_ctrl.u_state.copy1_q) - 1);
        u_ctrl.u_state.copy1_q[bit_index] = ~u_ctrl.u_state.copy1_q[bit_index];
      end
      2: begin
        int bit_index = random_range(StreamUpset, 0, 7);
        dut.u_time_corr.g_offset[5].u_entry.copy2_q[bit_index] =
            ~dut.u_time_corr.g_offset[5].u_entry.copy2_q[bit_index];
      end
      3: begin
        int bit_index = random_range(
            StreamUpset, 0, $bits(dut.g_lane[2].u_mask.u_access.copy0_q) - 1
        );
        dut.g_lane[2].u_mask.u_access.copy0_q[bit_index] =
            ~dut.g_lane[2].u_mask.u_access.copy0_q[bit_index];
      end
      4: begin
        int bit_index = random_range(
            StreamUpset, 0, $bits(dut.g_lane[6].u_mask.u_init_count.copy1_q) - 1
        );
        dut.g_lane[6].u_mask.u_init_count.copy1_q[bit_index] =
            ~dut.g_lane[6].u_mask.u_init_count.copy1_q[bit_index];
      end
      5: begin
        int bit_index = random_range(StreamUpset, 0, $bits(u_ctrl.g_slot[1].u_tag.copy0_q) - 1);
        u_ctrl.g_slot[1].u_tag.copy0_q[bit_index] = ~u_ctrl.g_slot[1].u_tag.copy0_q[bit_index];
      end
      default: begin
        int bit_index = random_range(StreamUpset, 0, $bits(u_ctrl.u_cfg_front_delay.copy2_q) - 1);
        u_ctrl.u_cfg_front_delay.copy2_q[bit_index] = ~u_ctrl.u_cfg_front_delay.copy2_q[bit_index];
      end
    endcase
    upsets++;
  endtask

  logic [15:0] fetched;
  int          words;

  initial begin
    now = 0;
    errors = 0;
    frames_checked = 0;
    seu_cycles = 0;
    upsets = 0;
    clustered_total = 0;
    masked_total = 0;
    fast_cmd = '0;
    hit_valid = '0;
    hit_data = '0;
    run = 1'b0;
    mask_access = '0;
    tc_access = '0;
    automask_access = '0;
    automask_masked_expected = 0;
    automask_masked_seen = 0;
    automask_entered_seen = 0;
    cfg_front = '{window_length: 10'd200, idle_close: 8'd0, hit_cap: 10'd512, automask: '0};
    watchdog_cfg = '{enable: 1'b0, period: 16'd960, tolerance: 8'd16, guard: 8'd32};
    reject_expected = '{default: 0};
    reject_seen = '{default: 0};
    single_expected = 0;
    double_expected = 0;
    single_seen = 0;
    double_seen = 0;
    model_reset();
    reset();

    $display("tb: front layer %0d, time-walk table %s", Layer,
             TimeWalkEnable ? "present" : "absent");
    $display("tb: mask write in the first cycle after reset waits for initialisation");
    mask_write(5, 7, 16'h00F0);
    mask_model[5][7] = 16'h00F0;
    check(mask_busy, "busy during initialisation");
    wait_init();
    wait_mask_idle();
    mask_fetch(5, 7, fetched);
    check(fetched == 16'h00F0, $sformatf("fetched %h after initialisation", fetched));
    run = 1'b1;

    $display("tb: plain crossings");
    stray_words(20);
    for (int index = 0; index < 3; index++) crossing(200, 40, Spacing - 200);

    $display("tb: masks and tables between windows");
    for (int address = 0; address < 64; address += 3) begin
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        logic [15:0] data;
        data = 16'(random_word(StreamMain));
        data &= 16'(random_word(StreamMain));
        mask_write(bus, address, data);
        mask_model[bus][address] = data;
      end
    end
    wait_mask_idle();
    for (int index = 0; index < 32; index++) begin
      logic [7:0] value;
      value = 8'(random_range(StreamMain, 0, 40));
      table_write(1'b0, index, value);
      if (TimeWalkEnable) time_walk_model[index] = value;
      step();
    end
    for (int index = 0; index < 64; index++) begin
      logic [7:0] value;
      value = 8'(random_range(StreamMain, 0, 60)) - 8'd30;
      table_write(1'b1, index, value);
      offset_model[index] = value;
      step();
    end
    step();
    for (int index = 0; index < 32; index++) begin
      tc_access = '{we: 1'b0, layer: 1'(Layer), is_offset: 1'b0, index: 6'(index), wdata: '0};
      step();
      check(tc_rdata == (TimeWalkEnable ? time_walk_model[index] : 8'd0), "time-walk read back");
    end
    for (int index = 0; index < 64; index++) begin
      tc_access = '{we: 1'b0, layer: 1'(Layer), is_offset: 1'b1, index: 6'(index), wdata: '0};
      step();
      check(tc_rdata == offset_model[index], "offset read back");
    end
    step();
    for (int index = 0; index < 4; index++) crossing(250, 60, Spacing - 250);

    $display("tb: clamping at both ends");
    table_write(1'b1, 0, 8'sd100);
    offset_model[0] = 8'sd100;
    table_write(1'b1, 1, -8'sd100);
    offset_model[1] = -8'sd100;
    repeat (20) step();
    crossing(100, 30, Spacing - 100);

    $display("tb: mask and table writes during a window apply after it");
    fork
      crossing(300, 50, Spacing - 300);
      begin
        repeat (50) @(posedge clk);
        #2;
        mask_access = '{
            req: 1'b1,
            we: 1'b1,
            layer: 1'(Layer),
            bus: 3'd2,
            addr: 10'd1,
            wdata: 16'hFFFF
        };
        tc_access = '{we: 1'b1, layer: 1'(Layer), is_offset: 1'b1, index: 6'd16, wdata: 8'd50};
        @(posedge clk);
        #2;
        check(mask_busy, "mask write held during the window");
        repeat (200) @(posedge clk);
        check(mask_busy, "mask write still held in the window");
      end
    join
    mask_model[2][1] = 16'hFFFF;
    offset_model[16] = 8'sd50;
    check(!mask_busy, "mask write applied after the window");
    crossing(300, 50, Spacing - 300);

    $display("tb: duplicate merge at window edges and across crossings");
    cfg_front.window_length = 10'd512;
    fast_cmd = command(3'b011, 4'(crossings));
    begin
      int start_cycle;
      hit_word_t script[$];
      start_cycle = now;
      script = '{
          make_word(10, 5, 50, 3, 0),
          make_word(10, 5, 40, 9, 0),
          make_word(10, 9, 30, 4, 0),
          make_word(10, 5, 20, 2, 0),
          make_word(10, 9, 10, 1, 0),
          make_word(10, 9, 60, 20, 0),
          make_word(11, 0, 70, 5, 0)
      };
      for (int cycle = 0; cycle < 100; cycle++) begin
        if (cycle >= 92 && script.size() > 0) begin
          hit_valid[Layer][0] = 1'b1;
          hit_data[0] = script.pop_front();
          sent[0].push_back(hit_data[0]);
        end
        if (cycle == 99) begin
          hit_valid[Layer][1] = 1'b1;
          hit_data[1] = make_word(70, 3, 80, 7, 0);
          sent[1].push_back(hit_data[1]);
          hit_valid[Layer][0] = 1'b1;
          hit_data[0] = make_word(11, 0, 90, 31, 0);
          sent[0].push_back(hit_data[0]);
        end
        step();
      end
      model_crossing(slot_next, start_cycle + 99, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      start_cycle = now;
      fast_cmd = command(3'b011, 4'(crossings));
      hit_valid[Layer][0] = 1'b1;
      hit_data[0] = make_word(11, 0, 1, 2, 0);
      sent[0].push_back(hit_data[0]);
      hit_valid[Layer][1] = 1'b1;
      hit_data[1] = make_word(70, 3, 5, 6, 0);
      sent[1].push_back(hit_data[1]);
      step();
      for (int cycle = 1; cycle < 512; cycle++) step();
      model_crossing(slot_next, start_cycle + 511, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      repeat (200) step();
    end

    $display("tb: hit cap");
    cfg_front.hit_cap = 10'd5;
    crossing(200, 40, Spacing - 200);
    cfg_front.hit_cap = 10'd0;
    crossing(100, 10, Spacing - 100);
    cfg_front.hit_cap = 10'd1000;
    crossing(200, 60, Spacing - 200);
    cfg_front.hit_cap = 10'd512;

    $display("tb: single and double errors in mask words");
    for (int address = 0; address < 64; address += 6) begin
      for (int bus = 0; bus < 4; bus++) begin
        mask_write(bus, address, 16'hFFFF);
        mask_model[bus][address] = 16'hFFFF;
      end
    end
    wait_mask_idle();
    for (int bus = 0; bus < 4; bus++) begin
      for (int address = 0; address < 64; address += 12) inject(bus, address, 1 + (bus % 2));
    end
    crossing(250, 80, Spacing - 250);
    crossing(250, 80, Spacing - 250);
    mask_fetch(0, 0, fetched);
    single_expected++;
    check(fetched == 16'hFFFF, "fetch corrects a single error");
    mask_fetch(1, 0, fetched);
    double_expected++;

    $display("tb: upsets in triplicated registers under traffic");
    seu_cycles = 0;
    fork
      for (int index = 0; index < 4; index++) crossing(300, 80, Spacing - 300);
      begin
        for (int index = 0; index < 60; index++) begin
          repeat (random_range(StreamUpset, 20, 40)) @(posedge clk);
          #3;
          upset();
        end
      end
    join
    check(seu_cycles == upsets, $sformatf("%0d upsets seen in %0d cycles", upsets, seu_cycles));

    // Pixel A (local column 5, row 39) must be masked from the fourth crossing in which it fires
    // with N and T of 3. Pixel B (local column 9, row 12) releases A when it follows it.
    $display("tb: auto-mask set of a hit held from the window's first cycle");
    automask_masked_expected = 0;
    automask_masked_seen = 0;
    automask_entered_seen = 0;
    cfg_front.window_length = 10'd512;
    cfg_front.automask = '{enable: 1'b1, crossings: 10'd3, threshold: 10'd3};
    begin
      int start_cycle;
      start_cycle = now;
      fast_cmd = command(3'b011, 4'(crossings));
      for (int cycle = 0; cycle < 512; cycle++) begin
        for (int bus = 0; bus < BusesPerLayer; bus++) begin
          if (cycle == 0) drive(bus, 5, 39, 20);
          if (cycle == 1 && bus < 4) drive(bus, 9, 12, 20);
        end
        step();
      end
      model_crossing(slot_next, start_cycle + 511, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      repeat (Spacing - 512) step();
    end
    check_automask_use(0, BusesPerLayer + 4);
    pixel_crossing(5, 39, 10, Spacing, 1'b0);
    check_automask_use(0, BusesPerLayer);
    pixel_crossing(5, 39, 10, Spacing, 1'b0);
    check_automask_use(BusesPerLayer, 0);
    check(automask_entered_seen == BusesPerLayer, $sformatf(
          "%0d auto-mask entries written, expected %0d", automask_entered_seen, BusesPerLayer));
    pixel_crossing(5, 39, 10, Spacing, 1'b1);
    check(automask_masked_seen == automask_masked_expected, $sformatf(
          "%0d hits auto-masked, expected %0d", automask_masked_seen, automask_masked_expected));

    // The watchdog inserts a start at S + 641 and a real start follows in the next cycle, so the
    // inserted crossing ends just before the first hits of the real one are decided
    $display("tb: auto-mask end step of an inserted crossing before a real start one cycle later");
    automask_clear();
    automask_masked_expected = 0;
    automask_masked_seen = 0;
    automask_entered_seen = 0;
    watchdog_cfg = '{enable: 1'b1, period: 16'd640, tolerance: 8'd0, guard: 8'd0};
    begin
      int start_cycle;
      start_cycle = now;
      fast_cmd = command(3'b011, 4'(crossings));
      repeat (512) step();
      model_crossing(slot_next, start_cycle + 511, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      repeat (641 - 512) step();
      for (int bus = 0; bus < 4; bus++) drive(bus, 2, 0, 20);
      step();
      model_crossing(slot_next, start_cycle + 641, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      start_cycle = now;
      fast_cmd = command(3'b011, 4'(crossings));
      for (int cycle = 0; cycle < 512; cycle++) begin
        for (int bus = 0; bus < BusesPerLayer; bus++) begin
          if (cycle == ((bus < 4) ? 0 : 5)) drive(bus, 5, 39, 20);
          if (cycle == ((bus < 4) ? 1 : 6)) drive(bus, 9, 12, 20);
        end
        step();
      end
      model_crossing(slot_next, start_cycle + 511, 512);
      slot_next = (slot_next + 1) % NumSlots;
      crossings++;
      repeat (641 - 512) step();
    end
    pixel_crossing(5, 39, 10, 641, 1'b0);
    pixel_crossing(5, 39, 10, 641, 1'b0);
    check(automask_entered_seen == BusesPerLayer, $sformatf(
          "%0d auto-mask entries written, expected %0d", automask_entered_seen, BusesPerLayer));
    fork
      pixel_crossing(5, 39, 10, Spacing, 1'b1);
      begin
        @(posedge clk);
        #2;
        watchdog_cfg.enable = 1'b0;
      end
    join
    check(automask_masked_seen == automask_masked_expected, $sformatf(
          "%0d hits auto-masked, expected %0d", automask_masked_seen, automask_masked_expected));
    cfg_front.automask = '0;
    automask_clear();

    $display("tb: reset in mid-window");
    fast_cmd = command(3'b011, 4'(crossings));
    for (int cycle = 0; cycle < 40; cycle++) begin
      hit_valid[Layer] = '1;
      for (int bus = 0; bus < BusesPerLayer; bus++)
      hit_data[bus] = make_word(bus * 64 + 1, cycle, 9, 9, 0);
      step();
    end
    rst_n = 1'b0;
    rst_tmr_n = '0;
    #1;
    check(!valid && !last && !stats_valid && !init_done, "outputs in reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    rst_tmr_n = '1;
    model_reset();
    single_seen = single_expected;
    double_seen = double_expected;
    for (int cause = 0; cause < NumCauses; cause++) reject_seen[cause] = reject_expected[cause];
    mask_write(3, 100, 16'hFFFF);
    mask_model[3][100] = 16'hFFFF;
    wait_init();
    wait_mask_idle();
    crossing(200, 40, Spacing - 200);
    crossing(200, 40, Spacing - 200);

    repeat (50) step();
    check(expected_out.size() == 0, $sformatf(
          "%0d crossings without end marker", expected_out.size()));
    check(expected_stats.size() == 0, $sformatf("%0d crossings without stats", expected_stats.size()
          ));
    for (int cause = 0; cause < NumCauses; cause++) begin
      check(reject_seen[cause] == reject_expected[cause], $sformatf(
            "cause %0d: %0d rejects counted, expected %0d",
            cause,
            reject_seen[cause],
            reject_expected[cause]
            ));
    end
    check(single_seen == single_expected, $sformatf(
          "%0d single errors counted, expected %0d", single_seen, single_expected));
    check(double_seen == double_expected, $sformatf(
          "%0d double errors counted, expected %0d", double_seen, double_expected));
    check(!seu && !ctrl_seu, "no voter mismatch");
    $display("tb: %0d crossings checked, %0d single and %0d double mask errors", frames_checked,
             single_expected, double_expected);
    $display("tb: %0d hits clustered, %0d masked, rejects by cause %p", clustered_total,
             masked_total, reject_expected);
    finish_test(errors);
  end

endmodule
