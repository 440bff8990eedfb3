// Occupancy histogram test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned BinMax = 65535;

  logic                                       rst_n;

  front_slot_t                                slot;
  logic        [BusesPerLayer-1:0]            accept_now;
  logic        [BusesPerLayer-1:0][        5:0] col_now;
  logic        [BusesPerLayer-1:0]            accepted_q;
  logic        [BusesPerLayer-1:0][        5:0] col_q;
  logic        [              1:0]            last_q;
  hist_cfg_t                                  cfg;
  logic                                       count_enable;
  hist_status_t                               status;
  logic        [BusesPerLayer-1:0][HistBinWidth-1:0] rdata;
  logic                                       seu;

  // Intake outputs trail the front slot by one cycle, and the flush by one more
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      col_q <= '0;
      last_q <= '0;
    end else begin
      accepted_q <= accept_now & {BusesPerLayer{slot.open}};
      col_q <= col_now;
      last_q <= {last_q[0], slot.open && slot.last};
    end
  end

  hsl_histogram_ctrl u_ctrl (
      .clk_i         (clk),
      .rst_tmr_ni    ({3{rst_n}}),
      .rst_ni        (rst_n),
      .slot_i        (slot),
      .cfg_i         (cfg),
      .count_enable_o(count_enable),
      .status_o      (status),
      .seu_o         (seu)
  );

  for (genvar bus = 0; bus < BusesPerLayer; bus++) begin : g_bus
    hsl_histogram u_histogram (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .accepted_i    (accepted_q[bus]),
        .col_i         (col_q[bus]),
        .count_enable_i(count_enable),
        .flush_i       (last_q[1]),
        .clear_i       (cfg.clear),
        .read_col_i    (cfg.addr[5:0]),
        .rdata_o       (rdata[bus])
    );
  end

  // Reference bins and crossing count, written from the specification
  int unsigned model_bins [BusesPerLayer][ColsPerBus];
  int unsigned model_count;

  // Accepted words of one bus: strictly increasing pixels, in column-then-row order
  typedef struct {
    int unsigned col;
    int unsigned row;
  } pixel_t;

  function automatic void make_hits(output pixel_t hits[$], input int unsigned count,
                                    input int unsigned hot_col, input int signed first_col);
    bit          taken[int];
    int unsigned lowest;
    hits.delete();
    if (hot_col < ColsPerBus) begin
      for (int row = 0; row < NumRows; row++) hits.push_back('{col: hot_col, row: row});
      return;
    end
    lowest = 0;
    if (first_col >= 0) begin
      lowest = first_col * NumRows;
      taken[lowest] = 1'b1;
    end
    for (int index = 0; index < count; index++) begin
      int unsigned key;
      key = random_range(StreamMain, ColsPerBus * NumRows - 1, lowest);
      if (!taken.exists(key)) taken[key] = 1'b1;
    end
    foreach (taken[key]) hits.push_back('{col: key / NumRows, row: key % NumRows});
  endfunction

  // Drive one crossing; a bus places its accepted words in random window cycles
  task automatic run_crossing(int unsigned length, int unsigned gap, int unsigned per_bus,
                              int unsigned hot_col, bit first_column_repeat);
    pixel_t      hits     [BusesPerLayer][$];
    int unsigned position [BusesPerLayer];
    bit          counted;

    counted = cfg.enable && ((cfg.crossings == 0) || (model_count < cfg.crossings));
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      make_hits(hits[bus], per_bus, (bus == 3) ? hot_col : ColsPerBus,
                first_column_repeat ? int'(col_now[bus]) : -1);
      position[bus] = 0;
      if (counted) begin
        for (int index = 0; index < hits[bus].size(); index++) begin
          int unsigned col;
          col = hits[bus][index].col;
          model_bins[bus][col] = (model_bins[bus][col] == BinMax) ? BinMax : model_bins[bus][col] + 1;
        end
      end
    end
    if (counted && model_count < BinMax) model_count++;

    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk);
      slot = '{open: 1'b1, first: cycle == 0, last: cycle == length - 1, index: 2'(0)};
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        int unsigned remaining;
        remaining = hits[bus].size() - position[bus];
        accept_now[bus] = 1'b0;
        if (remaining > 0 && (remaining >= length - cycle || random_range(StreamMain, 3) != 0)) begin
          accept_now[bus] = 1'b1;
          col_now[bus] = 6'(hits[bus][position[bus]].col);
          position[bus]++;
        end
      end
    end
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      if (position[bus] != hits[bus].size()) fail("window too short for the hits");
    end
    for (int cycle = 0; cycle < gap; cycle++) begin
      @(negedge clk);
      slot = '0;
      accept_now = '0;
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    @(negedge clk);
    slot = '0;
    accept_now = '0;
    while (status.busy && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (status.busy) fail("still busy after the crossing");
  endtask

  // Read every bin of every bus and compare
  task automatic check_bins(string label);
    int mismatches = 0;
    wait_idle();
    for (int col = 0; col < ColsPerBus; col++) begin
      @(negedge clk);
      cfg.addr = HistAddrWidth'(col);
      repeat (2) @(negedge clk);
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        if (rdata[bus] != model_bins[bus][col]) begin
          mismatches++;
          if (mismatches < 10) begin
            fail($sformatf("%s: bus %0d column %0d reads %0d, expected %0d", label, bus, col,
                           rdata[bus], model_bins[bus][col]));
          end
        end
      end
    end
    if (mismatches >= 10) fail($sformatf("%s: %0d bins differ", label, mismatches));
    if (status.count != model_count) begin
      fail($sformatf("%s: count %0d, expected %0d", label, status.count, model_count));
    end
    $display("%s: bins checked, %0d crossings counted", label, status.count);
  endtask

  task automatic clear();
    @(negedge clk);
    cfg.clear = 1'b1;
    @(negedge clk);
    cfg.clear = 1'b0;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      for (int col = 0; col < ColsPerBus; col++) model_bins[bus][col] = 0;
    end
    model_count = 0;
  endtask

  initial begin
    slot = '0;
    accept_now = '0;
    col_now = '0;
    cfg = '0;
    rst_n = 1'b1;
    for (int bus = 0; bus < BusesPerLayer; bus++) begin
      for (int col = 0; col < ColsPerBus; col++) model_bins[bus][col] = 0;
    end
    model_count = 0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Random crossings, some back to back, with counting switched on and off
    cfg.enable = 1'b1;
    for (int crossing = 0; crossing < 30; crossing++) begin
      int unsigned length;
      int unsigned gap;
      int unsigned per_bus;
      if (crossing % 7 == 6) cfg.enable = !cfg.enable;
      length = 100 + random_range(StreamMain, 400);
      gap = (crossing % 3 == 0) ? 0 : random_range(StreamMain, 1, 20);
      per_bus = random_range(StreamMain, 0, 90);
      run_crossing(length, gap, per_bus, ColsPerBus, crossing % 3 == 0);
    end
    check_bins("random");

    // Full load: every bus accepts a word in every cycle, and one column is fully hot
    cfg.enable = 1'b1;
    run_crossing(512, 0, 500, ColsPerBus, 1'b0);
    run_crossing(300, 4, 0, 17, 1'b0);
    check_bins("full load");

    // Crossing limit and done flag
    clear();
    cfg.crossings = 16'd3;
    for (int crossing = 0; crossing < 5; crossing++) begin
      run_crossing(200, 10, 60, ColsPerBus, 1'b0);
    end
    if (!status.done) fail("done not set at the crossing limit");
    check_bins("limit");
    cfg.crossings = 16'd0;
    @(negedge clk);
    if (status.done) fail("done set without a limit");

    // Saturation of one hot column
    clear();
    for (int crossing = 0; crossing < 257; crossing++) begin
      run_crossing(258, 0, 0, 40, 1'b0);
    end
    check_bins("saturation");
    if (model_bins[3][40] != BinMax) fail("saturation not reached");

    // Clear empties every bin
    clear();
    check_bins("clear");

    finish_test(errors);
  end

  initial begin
    #50ms;
    time_out();
  end

  logic unused_seu;
  assign unused_seu = seu;

endmodule
