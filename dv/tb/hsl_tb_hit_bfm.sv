// Hit-bus driver and crossing sequencer

`timescale 1ns / 1ps

interface hsl_tb_hit_bfm #(
  parameter int unsigned NumLayers = 2,
  parameter int unsigned BusesPerLayer = 8
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  hsl_tb_fcmd_bfm                                       fcmd,
  output logic [NumLayers-1:0][BusesPerLayer-1:0]       hit_valid_o,
  output logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] hit_data_o
);

  import hsl_tb_pkg::*;
  import hsl_tb_random_pkg::*;

  localparam int unsigned NumLanes = NumLayers * BusesPerLayer;

  // Triggered in the first cycle of every driven crossing
  event xing_started;

  task automatic idle();
    hit_valid_o <= '0;
    hit_data_o <= '0;
  endtask

  // Drive one crossing cycle by cycle and hand it to the model
  task automatic drive_crossing(input int handle, input xing_opts_t opts);
    int count[NumLanes];
    int index[NumLanes];
    int number;
    int payload;
    bit closed;
    logic [NumLayers-1:0][BusesPerLayer-1:0]       valid_next;
    logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] data_next;
    closed = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      count[lane] = hm_xing_lane_count(handle, lane);
      index[lane] = 0;
    end
    payload = opts.payload >= 0 ? opts.payload : (opts.model ? (hm_counter() & 15) : 0);
    if (opts.send_start && opts.cal_at == 0) fail("calibration and crossing start in one cycle");
    for (int offset = 0; offset < opts.cycles; offset++) begin
      logic [7:0] command;
      @(posedge clk_i);
      command = fcmd_word(FcmdNop, 4'd0);
      if (offset == 0) begin
        last_start_cycle = cycle + 2;
        next_start_cycle = opts.follows ? cycle + 2 + opts.cycles : -1;
        if (opts.send_start) command = fcmd_word(FcmdStart, 4'(payload));
        ->xing_started;

        // A calibration in the cycle of an inserted start belongs to the inserted crossing, so the
        // model must see it before the start
        if (opts.model && opts.cal_at == 0) hm_fcmd_calibration();
        if (opts.model && (opts.send_start || opts.inserted)) begin
          number = hm_xing_start(handle, cycle + 2, payload, int'(opts.inserted));
        end
      end
      if (offset == opts.late_at) begin
        command = fcmd_word(FcmdStart, 4'(opts.late_payload));
        if (opts.model) hm_xing_late(handle, opts.late_payload, offset);
        last_start_cycle = cycle + 2;
      end
      if (offset == opts.resync_at) begin
        command = fcmd_word(FcmdResync, 4'd0);
        if (opts.model) hm_fcmd_resync();
      end
      if (offset == opts.swap_at) begin
        command = fcmd_word(FcmdSwap, 4'd0);
        if (opts.model) hm_swap_request(1);
      end
      if (offset == opts.swap2_at) begin
        command = fcmd_word(FcmdSwap, 4'd0);
        if (opts.model) hm_swap_request(1);
      end
      if (offset == opts.cal_at) begin
        command = fcmd_word(FcmdCal, 4'd0);
        if (opts.model && offset != 0) hm_fcmd_calibration();
      end
      if (offset == opts.invalid_at) begin
        command = opts.invalid_word;
        if (opts.model) hm_fcmd_invalid();
      end
      // Resolve a trigger after a start in the same offset, as the design resolves it after the slot move
      if (offset == opts.trigger_at || offset == opts.trigger2_at) begin
        command = fcmd_word(FcmdTrigger, 4'd0);
        if (opts.model) trigger_outcomes.push_back(hm_trig_command(cycle + 2, int'(model_running)));
      end
      fcmd.drive(command);

      // Close the model's crossing early, since its frame can leave before this loop ends
      if (opts.model && !closed && offset >= opts.late_at) begin
        hm_xing_close(handle, opts.resync_at >= 0 ? opts.resync_at : opts.cycles,
                      int'(opts.resync_at >= 0));
        closed = 1'b1;
      end

      for (int lane = 0; lane < NumLanes; lane++) begin
        if (index[lane] < count[lane] &&
            hm_xing_lane_offset(handle, lane, index[lane]) == offset) begin
          valid_next[lane/BusesPerLayer][lane%BusesPerLayer] = 1'b1;
          data_next[lane/BusesPerLayer][lane%BusesPerLayer] =
              hm_xing_lane_word(handle, lane, index[lane]);
          index[lane]++;
        end else begin
          valid_next[lane/BusesPerLayer][lane%BusesPerLayer] = 1'b0;
          data_next[lane/BusesPerLayer][lane%BusesPerLayer] = random_word(StreamData);
        end
      end
      hit_valid_o <= valid_next;
      hit_data_o <= data_next;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (index[lane] != count[lane]) fail($sformatf("lane %0d: %0d words not sent", lane,
                                                     count[lane] - index[lane]));
    end

    kick();
  endtask

  // One process drives every crossing
  bit         pending = 1'b0;
  int         request_handle;
  xing_opts_t request_opts;

  initial begin : server
    forever begin
      wait (pending);
      drive_crossing(request_handle, request_opts);
      pending = 1'b0;
    end
  end

  task automatic run_crossing(input int handle, input xing_opts_t opts);
    request_handle = handle;
    request_opts = opts;
    pending = 1'b1;
    wait (!pending);
  endtask

  // Idle cycles; stray hits are out of window while the block runs
  task automatic idle_cycles(input int cycles, input int stray_per_cycle = 0);
    logic [NumLayers-1:0][BusesPerLayer-1:0]       valid_next;
    logic [NumLayers-1:0][BusesPerLayer-1:0][31:0] data_next;
    next_start_cycle = -1;
    for (int offset = 0; offset < cycles; offset++) begin
      @(posedge clk_i);
      fcmd.drive(fcmd_word(FcmdNop, 4'd0));
      valid_next = '0;
      data_next = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        int bus;
        bus = lane % BusesPerLayer;
        if (random_range(StreamStray, NumLanes - 1) < stray_per_cycle) begin
          int col;
          int row;
          col = bus * 64 + int'(random_range(StreamStray, 63));
          row = int'(random_range(StreamStray, 255));
          valid_next[lane/BusesPerLayer][bus] = 1'b1;
          data_next[lane/BusesPerLayer][bus] = hm_hit_word(col, row, 10, 5);
          if (rst_ni === 1'b1) hm_rej_window(lane / BusesPerLayer);
        end
      end
      hit_valid_o <= valid_next;
      hit_data_o <= data_next;
    end
    @(posedge clk_i);
    hit_valid_o <= '0;
  endtask

endinterface
