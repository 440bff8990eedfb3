// Crossing control test

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  logic          [          2:0]                    rst_tmr_n;
  logic                                             rst_n;
  logic          [          7:0]                    fast_cmd;
  logic          [NumLayers-1:0][BusesPerLayer-1:0] hit_valid;
  logic                                             run;
  cfg_front_t                                       cfg_front;
  cfg_back_t                                        cfg_back;
  watchdog_cfg_t                                    watchdog_cfg;
  logic                                             swap_request;
  front_slot_t                                      slot;
  crossing_tag_t [ NumSlots-1:0]                    tags;
  cfg_front_t                                       cfg_front_out;
  cfg_back_t     [ NumSlots-1:0]                    cfg_back_out;
  logic                                             window_idle;
  logic                                             swap_pending;
  logic                                             bank_select;
  logic                                             fcmd_invalid;
  logic                                             watchdog_inserted;
  logic                                             late_start;
  logic                                             id_mismatch;
  logic                                             swap_ignored;
  logic                                             seu;

  hsl_crossing_ctrl dut (
      .clk_i              (clk),
      .rst_tmr_ni         (rst_tmr_n),
      .rst_ni             (rst_n),
      .fast_cmd_i         (fast_cmd),
      .hit_valid_i        (hit_valid),
      .run_i              (run),
      .cfg_front_i        (cfg_front),
      .cfg_back_i         (cfg_back),
      .watchdog_cfg_i     (watchdog_cfg),
      .swap_request_i     (swap_request),
      .slot_o             (slot),
      .trigger_o          (),
      .resync_o           (),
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

  localparam logic [2:0] TypeStart = 3'b011;
  localparam logic [2:0] TypeResync = 3'b101;
  localparam logic [2:0] TypeCal = 3'b110;
  localparam logic [2:0] TypeSwap = 3'b111;

  typedef struct packed {
    logic fcmd_invalid;
    logic inserted;
    logic late;
    logic id_mismatch;
    logic swap_ignored;
  } events_t;

  int          now;
  front_slot_t slot_log   [int];
  cfg_front_t  cfg_log    [int];
  events_t     event_log  [int];
  int          event_count[5];

  // Checks
  function automatic void check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("tb: ERROR at cycle %0d: %s", now, what);
    end
  endfunction

  function automatic logic [7:0] command(input logic [2:0] kind, input logic [3:0] payload);
    return {kind, payload, ^{kind, payload}};
  endfunction

  // Advance one cycle; the slot of a pin cycle appears two cycles later
  task automatic step();
    @(posedge clk);
    #1;
    slot_log[now-1] = slot;
    cfg_log[now-1]  = cfg_front_out;
    event_log[now]  = '{fcmd_invalid, watchdog_inserted, late_start, id_mismatch, swap_ignored};
    if (fcmd_invalid) event_count[0]++;
    if (watchdog_inserted) event_count[1]++;
    if (late_start) event_count[2]++;
    if (id_mismatch) event_count[3]++;
    if (swap_ignored) event_count[4]++;
    now++;
    fast_cmd = '0;
    swap_request = 1'b0;
    hit_valid = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic send(input logic [7:0] word);
    fast_cmd = word;
    step();
  endtask

  task automatic start(input logic [3:0] id, output int cycle);
    cycle = now;
    send(command(TypeStart, id));
  endtask

  // Expect one window from first to last with the given slot
  task automatic expect_window(input int first, input int last, input int index, input string name);
    for (int cycle = first; cycle <= last; cycle++) begin
      check(slot_log.exists(cycle), $sformatf("%s: no slot logged for cycle %0d", name, cycle));
      check(slot_log[cycle].open, $sformatf("%s: cycle %0d not open", name, cycle));
      check(slot_log[cycle].first == (cycle == first), $sformatf(
            "%s: first wrong at %0d", name, cycle));
      check(slot_log[cycle].last == (cycle == last), $sformatf("%s: last wrong at %0d", name, cycle
            ));
      check(slot_log[cycle].index == SlotWidth'(index), $sformatf(
            "%s: index %0d at %0d, expected %0d", name, slot_log[cycle].index, cycle, index));
    end
  endtask

  task automatic expect_closed(input int cycle, input string name);
    check(!slot_log[cycle].open, $sformatf("%s: cycle %0d open", name, cycle));
  endtask

  function automatic bit tag_is(input int index, input int number, input bit inserted,
                                input bit late, input bit mismatch, input bit resync,
                                input bit calibration);
    crossing_tag_t tag;
    tag = tags[index];
    if (tag.number == 16'(number) && tag.inserted == inserted && tag.late == late &&
        tag.id_mismatch == mismatch && tag.resync == resync && tag.calibration == calibration) begin
      return 1'b1;
    end
    $display("tb: tag %0d is number %0d inserted %0d late %0d mismatch %0d resync %0d cal %0d",
             index, tag.number, tag.inserted, tag.late, tag.id_mismatch, tag.resync,
             tag.calibration);
    return 1'b0;
  endfunction

  `include "hsl_unit_reset.svh"

  int s0, s1, s2, s3, s4, inserted_at;
  int idx;
  int expected_events[5];

  initial begin
    now = 0;
    errors = 0;
    fast_cmd = '0;
    hit_valid = '0;
    run = 1'b0;
    swap_request = 1'b0;
    cfg_front = '{window_length: 10'd10, idle_close: 8'd0, hit_cap: 10'd512, automask: '0};
    cfg_back = '0;
    watchdog_cfg = '{enable: 1'b0, period: 16'd960, tolerance: 8'd16, guard: 8'd32};
    expected_events = '{default: 0};
    reset();

    $display("tb: not running, commands ignored and swap at once");
    check(window_idle, "idle after reset");
    send(command(TypeStart, 4'd0));
    send(8'h01);
    idle(4);
    for (int cycle = 0; cycle < now - 2; cycle++)
    check(!slot_log[cycle].open, "window while not running");
    check(event_count[0] == 0, "invalid word counted while not running");
    check(bank_select == 1'b0, "bank after reset");
    swap_request = 1'b1;
    step();
    check(bank_select == 1'b1 && !swap_pending, "swap at once while not running");
    swap_request = 1'b1;
    step();
    check(bank_select == 1'b0, "second swap at once while not running");

    $display("tb: window length");
    run = 1'b1;
    idle(2);
    cfg_back = '{stub_limit: 11'd77, default: '0};
    start(4'd0, s0);
    cfg_back = '{stub_limit: 11'd99, default: '0};
    idle(20);
    expect_window(s0, s0 + 9, 0, "length 10");
    expect_closed(s0 + 10, "length 10");
    check(tag_is(0, 0, 0, 0, 0, 0, 0), "tag of crossing 0");
    check(cfg_back_out[0].stub_limit == 11'd77, "back set of slot 0 taken at start");
    check(cfg_log[s0].window_length == 10'd10, "front set aligned with first slot");
    check(window_idle == 1'b0, "not idle 10 cycles after window");
    idle(10);
    check(window_idle == 1'b1, "idle 20 cycles after window");

    $display("tb: window length zero is one, over 512 is 512");
    cfg_front.window_length = 10'd0;
    start(4'd1, s1);
    cfg_front.window_length = 10'd1000;
    idle(5);
    expect_window(s1, s1, 1, "length 0");
    expect_closed(s1 + 1, "length 0");
    check(cfg_log[s1].window_length == 10'd1, "front set clamps zero to one");
    start(4'd2, s2);
    idle(520);
    expect_window(s2, s2 + 511, 2, "length 1000");
    expect_closed(s2 + 512, "length 1000");
    check(cfg_log[s2].window_length == 10'd512, "front set clamps to 512");

    $display("tb: next start closes the window");
    cfg_front.window_length = 10'd512;
    start(4'd3, s0);
    idle(99);
    start(4'd4, s1);
    idle(600);
    expect_window(s0, s1 - 1, 3, "closed by start");
    expect_window(s1, s1 + 511, 0, "after closing start");
    check(tag_is(3, 3, 0, 0, 0, 0, 0) && tag_is(0, 4, 0, 0, 0, 0, 0), "tags of slots 3 and 0");

    $display("tb: idle close counts from the first hit");
    cfg_front.idle_close = 8'd3;
    start(4'd5, s0);
    idle(19);
    hit_valid[1][7] = 1'b1;
    step();
    idle(3);
    hit_valid[0][0] = 1'b1;
    step();
    idle(10);
    expect_window(s0, s0 + 23, 1, "idle close");
    expect_closed(s0 + 24, "idle close");
    idle(640);

    $display("tb: idle close restarts on each hit");
    start(4'd6, s0);
    hit_valid[0][3] = 1'b1;
    step();
    idle(1);
    hit_valid[0][4] = 1'b1;
    step();
    idle(10);
    expect_window(s0, s0 + 6, 2, "idle close restart");
    cfg_front.idle_close = 8'd0;
    idle(640);

    $display("tb: resync closes the window and clears the number");
    start(4'd7, s0);
    idle(4);
    send(command(TypeResync, 4'd0));
    idle(10);
    expect_window(s0, s0 + 4, 3, "resync");
    expect_closed(s0 + 5, "resync");
    check(tag_is(3, 7, 0, 0, 0, 1, 0), "resync flag");
    idle(640);
    start(4'd0, s1);
    idle(5);
    check(tag_is(0, 0, 0, 0, 0, 0, 0), "number after resync");
    idle(640);

    $display("tb: id mismatch takes the payload");
    start(4'd5, s0);
    expected_events[3]++;
    idle(5);
    check(event_log[s0].id_mismatch, "id mismatch pulse");
    check(tag_is(1, 5, 0, 0, 1, 0, 0), "mismatched number");
    idle(640);
    start(4'd6, s1);
    idle(5);
    check(tag_is(2, 6, 0, 0, 0, 0, 0), "number continues after mismatch");
    idle(640);

    $display("tb: calibration flag on the next crossing");
    send(command(TypeCal, 4'd0));
    idle(3);
    start(4'd7, s0);
    idle(640);
    start(4'd8, s1);
    idle(5);
    check(tag_is(3, 7, 0, 0, 0, 0, 1) && tag_is(0, 8, 0, 0, 0, 0, 0), "calibration flags");
    idle(640);

    $display("tb: invalid fast commands");
    send(8'h61 ^ 8'h00);
    send(8'h20);
    send(command(3'b001, 4'd0));
    send(command(TypeResync, 4'd1));
    send(8'h01);
    expected_events[0] += 5;
    idle(2);
    check(event_count[0] == expected_events[0], "invalid commands counted");
    check(!slot_log[now-3].open, "invalid start opened nothing");

    $display("tb: swap attaches to the next start");
    check(bank_select == 1'b0, "bank before swap");
    swap_request = 1'b1;
    step();
    check(swap_pending && bank_select == 1'b0, "swap pending while running");
    send(command(TypeSwap, 4'd0));
    expected_events[4]++;
    check(event_log[now-1].swap_ignored, "second request ignored");
    start(4'd9, s0);
    idle(2);
    check(!swap_pending && bank_select == 1'b1 && tags[1].bank_select == 1'b1, "swap at start");
    idle(640);
    swap_request = 1'b1;
    start(4'd10, s1);
    idle(2);
    check(!swap_pending && bank_select == 1'b0 && tags[2].bank_select == 1'b0, "swap with start");
    check(tags[1].bank_select == 1'b1, "older tag keeps its bank");
    idle(640);

    $display("tb: clearing run closes the window");
    start(4'd11, s0);
    idle(6);
    run = 1'b0;
    idle(4);
    expect_window(s0, s0 + 6, 3, "run cleared");
    expect_closed(s0 + 7, "run cleared");
    run = 1'b1;
    idle(640);

    $display("tb: watchdog inserts a start");
    watchdog_cfg = '{enable: 1'b1, period: 16'd100, tolerance: 8'd5, guard: 8'd10};
    cfg_front.window_length = 10'd50;
    start(4'd12, s0);
    idle(160);
    inserted_at = s0 + 106;
    expected_events[1]++;
    check(event_log[inserted_at].inserted, "insertion pulse");
    expect_window(s0, s0 + 49, 0, "real before insert");
    expect_window(inserted_at, inserted_at + 49, 1, "inserted");
    check(tag_is(1, 13, 1, 0, 0, 0, 0), "inserted tag");

    $display("tb: a late start replaces the inserted one");
    idle(inserted_at + 106 - now);
    inserted_at = inserted_at + 106;
    expected_events[1]++;
    idle(3);
    start(4'd14, s1);
    expected_events[2]++;
    idle(60);
    check(event_log[inserted_at].inserted && event_log[s1].late, "insert then late pulses");
    expect_window(inserted_at, s1 + 49, 2, "late restart");
    check(tag_is(2, 14, 1, 1, 0, 0, 0), "late tag");

    $display("tb: late start with another id");
    idle(s1 + 106 - now);
    inserted_at = s1 + 106;
    expected_events[1]++;
    idle(10);
    start(4'd3, s2);
    expected_events[2]++;
    expected_events[3]++;
    idle(60);
    check(inserted_at + 10 == s2, "late start on the last guard cycle");
    expect_window(inserted_at, s2 + 49, 3, "late at guard end");
    check(tag_is(3, 16'h0003, 1, 1, 1, 0, 0), "late mismatch tag");

    $display("tb: a start after the guard opens a new crossing");
    idle(s2 + 106 - now);
    inserted_at = s2 + 106;
    expected_events[1]++;
    idle(11);
    start(4'd5, s3);
    idle(60);
    check(s3 == inserted_at + 11, "start one cycle after the guard");
    expect_window(inserted_at, s3 - 1, 0, "inserted closed by start");
    expect_window(s3, s3 + 49, 1, "new after guard");
    check(tag_is(0, 4, 1, 0, 0, 0, 0) && tag_is(1, 5, 0, 0, 0, 0, 0), "tags after guard");

    $display("tb: idle count waits for the guard");
    cfg_front.idle_close = 8'd2;
    idle(s3 + 106 - now);
    inserted_at = s3 + 106;
    expected_events[1]++;
    hit_valid[1][0] = 1'b1;
    step();
    idle(30);
    expect_window(inserted_at, inserted_at + 12, 2, "idle after guard");
    cfg_front.idle_close = 8'd0;

    $display("tb: resync disarms the watchdog");
    send(command(TypeResync, 4'd0));
    idle(400);
    for (int cycle = now - 398; cycle < now - 2; cycle++)
    check(!slot_log[cycle].open, "window after resync");
    watchdog_cfg.enable = 1'b0;

    $display("tb: an inserted start closes an open window");
    watchdog_cfg = '{enable: 1'b1, period: 16'd20, tolerance: 8'd0, guard: 8'd0};
    start(4'd0, s0);
    idle(30);
    watchdog_cfg.enable = 1'b0;
    idle(60);
    expected_events[1]++;
    check(event_log[s0+21].inserted, "insertion inside the window");
    expect_window(s0, s0 + 20, 3, "closed by insertion");
    expect_window(s0 + 21, s0 + 70, 0, "inserted inside the window");
    check(tag_is(3, 0, 0, 0, 0, 0, 0) && tag_is(0, 1, 1, 0, 0, 0, 0), "tags around the insertion");

    $display("tb: reset in mid-window and a start in the first cycle after it");
    start(4'd2, s0);
    idle(5);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    #1;
    check(slot.open == 1'b0 && window_idle && bank_select == 1'b0, "outputs in reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    rst_tmr_n = '1;
    slot_log.delete();
    start(4'd0, s4);
    idle(55);
    expect_window(s4, s4 + 49, 0, "first cycle after reset");
    check(tag_is(0, 0, 0, 0, 0, 0, 0), "tag after reset");

    for (int kind = 0; kind < 5; kind++) begin
      check(event_count[kind] == expected_events[kind], $sformatf(
            "event %0d counted %0d, expected %0d", kind, event_count[kind], expected_events[kind]));
    end
    check(!seu, "no voter mismatch");

    finish_test(errors);
  end

endmodule
