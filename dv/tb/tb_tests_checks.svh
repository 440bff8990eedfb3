// Histogram, readback and SECDED counting cases, included in module tb

  localparam int HistLayer0First = 96;
  localparam int HistLayer1First = 512 + 352;
  localparam int HistColumns = 64;

  // Clean hits in columns 96 to 159 of layer 0 and 352 to 415 of layer 1, a few pairs elsewhere
  function automatic int hist_column_crossing(input int variant, input int spread = 300);
    int handle;
    handle = hm_xing_new();
    hm_gen_clear();
    for (int col = 0; col < HistColumns; col++) begin
      for (int hit = 0; hit <= (col + variant) % 3; hit++) begin
        hm_gen_pixel(0, 96 + col, (col * 5 + hit * 83 + variant * 7) % 256, 150, 5);
        hm_gen_pixel(1, 352 + col, (col * 11 + hit * 71 + variant * 3) % 256, 150, 5);
      end
    end
    hm_gen_pairs(8, 200, 300, 0);
    void'(gen_keep(handle, 0, 0, 0, 0, 0, 0, spread));
    return handle;
  endfunction

  task automatic hist_read_columns(input string label);
    hist_read_bins(HistLayer0First, HistColumns, {label, ", layer 0"});
    hist_read_bins(HistLayer1First, HistColumns, {label, ", layer 1"});
  endtask

  // Wait for the frames and for the last counted crossing to reach the bins
  task automatic hist_settle();
    drain();
    hist_wait_idle();
  endtask

  task automatic hist_check_state(input string label);
    reg_check_model(RegHistCount, {"HIST_COUNT ", label});
    reg_check_model(RegHistStatus, {"HIST_STATUS ", label});
  endtask

  // Reset in mid-crossing clears the bins and HIST_COUNT; counting then starts from zero
  task automatic test_hist_reset();
    int handle;
    xing_opts_t opts;

    options_to_model();
    bring_up();
    reg_write(RegHistCrossings, 5);
    reg_write(RegHistControl, HistControlEnable);
    for (int index = 0; index < 2; index++) run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    hist_check_state("after two counted crossings");
    hist_read_columns("before reset");

    // The hits end before the reset, because hits after its release count as out of window
    $display("tb: reset inside the window of a counted crossing");
    handle = hist_column_crossing(2, 200);
    opts = xing_defaults(640);
    opts.model = 1'b0;
    fork
      run_crossing(handle, opts);
      begin
        repeat (230) @(posedge clk);
        #(2.1ns) rst_n = 1'b0;
        $display("tb: reset asserted at cycle %0d", cycle);
        model_running = 1'b0;
        hm_model_reset(int'(TimeWalkEnable));
        repeat (12) @(posedge clk);
        #(3.3ns) rst_n = 1'b1;
        @(posedge clk);
        reset_release_cycle = cycle;
        i2c_start_now = 1'b1;
        reg_check(RegHistCount, 0, "HIST_COUNT in the first cycle after reset");
      end
    join
    hm_xing_discard(handle, 0);
    reg_check_model(RegHistControl, "HIST_CONTROL after reset");
    reg_check_model(RegHistCrossings, "HIST_CROSSINGS after reset");
    hist_check_state("after reset");
    hist_read_columns("after reset");

    $display("tb: counting after reset starts from zero");
    wait_status_bit(StatusInitDone, 1'b1);
    load_table(table_bends);
    set_control(1'b0, 1'b0, 1'b1);
    set_control(1'b1, 1'b0);
    wait_status_bit(StatusRunning, 1'b1);
    reg_write(RegHistControl, HistControlEnable);
    run_crossing(hist_column_crossing(3), xing_defaults(640));
    hist_freeze();
    hist_read_columns("one crossing after reset");
    check_reject_counters();
  endtask

  // CONTROL.clear_counters, between crossings and inside a counted one, leaves bins and HIST_COUNT
  task automatic test_hist_clear_counters();
    int handle;

    options_to_model();
    bring_up();
    reg_write(RegHistControl, HistControlEnable);
    for (int index = 0; index < 2; index++) run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    reg_check_model(RegCntFrames, "CNT_FRAMES before the clear");

    $display("tb: counter clear between crossings");
    set_control(1'b1, 1'b0, 1'b0, 1'b1);
    reg_check_model(RegCntFrames, "CNT_FRAMES after the clear");
    hist_check_state("after the counter clear");
    hist_read_columns("after the counter clear");

    // The crossing has no reject, so the clear takes nothing from the counters the model keeps.
    // The write's last byte ends about 1,100 cycles after it begins, inside the window.
    $display("tb: counter clear while a counted crossing is being received");
    handle = hist_column_crossing(2, 500);
    fork
      begin
        set_control(1'b1, 1'b0, 1'b0, 1'b1);
        $display("tb: counters cleared at cycle %0d, crossing started at cycle %0d", cycle,
                 last_start_cycle);
      end
      begin
        idle_cycles(700);
        run_crossing(handle, xing_defaults(640));
      end
    join
    hist_settle();
    hist_check_state("after a clear inside a counted crossing");
    reg_check_model(RegCntFrames, "CNT_FRAMES");
    hist_read_columns("after a clear inside a counted crossing");
    check_reject_counters();
  endtask

  // HIST_STATUS.done follows HIST_COUNT and HIST_CROSSINGS as a level
  task automatic test_hist_done_level();
    options_to_model();
    bring_up();
    reg_write(RegHistCrossings, 2);
    reg_write(RegHistControl, HistControlEnable);
    hist_check_state("before counting");
    for (int index = 0; index < 3; index++) run_crossing(hist_column_crossing(index), xing_defaults(640));
    hist_settle();
    hist_check_state("with the limit of 2 reached after 3 crossings");

    $display("tb: limit lowered below the count, done stays set");
    reg_write(RegHistCrossings, 1);
    hist_check_state("with the limit lowered to 1");

    $display("tb: limit raised above the count, done clears and counting resumes");
    reg_write(RegHistCrossings, 4);
    hist_check_state("with the limit raised to 4");
    run_crossing(hist_column_crossing(3), xing_defaults(640));
    hist_settle();
    hist_check_state("after one more crossing");
    for (int index = 0; index < 2; index++) run_crossing(hist_column_crossing(4 + index), xing_defaults(640));
    hist_settle();
    hist_check_state("with the limit of 4 reached");
    hist_read_columns("limit of 4");

    $display("tb: no limit, done clears");
    reg_write(RegHistCrossings, 0);
    hist_check_state("without a limit");
    run_crossing(hist_column_crossing(6), xing_defaults(640));
    hist_settle();
    hist_check_state("one crossing without a limit");

    $display("tb: done does not depend on the enable");
    reg_write(RegHistCrossings, 3);
    hist_freeze();
    reg_write(RegHistControl, HistControlClear);
    hist_check_state("after a histogram clear with a limit of 3");
    hist_read_columns("after a histogram clear");
    check_reject_counters();
  endtask

  task automatic run_checks_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "hist_reset": test_hist_reset();
      "hist_clear_counters": test_hist_clear_counters();
      "hist_done_level": test_hist_done_level();
      default: found = 1'b0;
    endcase
  endtask
