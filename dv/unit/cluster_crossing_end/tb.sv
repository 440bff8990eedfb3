// Back-to-back crossings in the cluster layer

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  import "DPI-C" function void tce_clear(input int slot);
  import "DPI-C" function void tce_hit(
    input int slot,
    input int bus,
    input int col,
    input int row,
    input int time_rel,
    input int tot
  );
  import "DPI-C" function int tce_model(
    input int slot,
    input int toa_window
  );
  import "DPI-C" function void tce_seen(
    input int slot,
    input int region,
    input int col_half,
    input int row_half,
    input int width_class,
    input int time_min,
    input int tot_sum,
    input int wide,
    input int overflow,
    input int edge_flag
  );
  import "DPI-C" function int tce_compare(
    input int    slot,
    input string name
  );

  localparam int ToaWindow = 4;
  localparam int DoneTimeout = 4000;
  localparam int HitsPerBus = 2;

  `include "hsl_cluster_layer_dut.svh"

  typedef struct {
    string name;
    int    index;
    int    clusters;
  } pending_t;

  // Driver side of the inputs, applied on the falling edge
  logic       [BusesPerLayer-1:0] drive_valid = '0;
  timed_hit_t [BusesPerLayer-1:0] drive_hit = '0;
  logic                           drive_last = 1'b0;
  logic       [    SlotWidth-1:0] drive_slot = '0;
  logic                           drive_rst_n = 1'b0;

  int                             seed;
  longint                         cycle = 0;
  int                             crossings_started = 0;
  int                             crossings_done = 0;
  pending_t                       pending[$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    valid = drive_valid;
    hit = drive_hit;
    last = drive_last;
    slot = drive_slot;
    rst_n = drive_rst_n;
    rst_tmr_n = {3{drive_rst_n}};
  end

  // Collect the clusters of the oldest crossing in flight until it is done
  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown({cluster_valid, done})) fail($sformatf("unknown control output at cycle %0d", cycle));
      for (int region = 0; region < NumRegions; region++) begin
        if (cluster_valid[region]) begin
          if (pending.size() == 0) begin
            fail($sformatf("cluster in region %0d with no crossing in flight", region));
          end else begin
            tce_seen(pending[0].index, region, int'(cluster[region].col_half),
                     int'(cluster[region].row_half), int'(cluster[region].width_class),
                     int'(cluster[region].time_min), int'(cluster[region].tot_sum),
                     int'(cluster[region].wide), int'(cluster[region].overflow),
                     int'(cluster_edge[region]));
          end
        end
      end
      if (done) finish_crossing();
    end
  end

  function automatic void finish_crossing();
    pending_t current;
    int differences;
    if (pending.size() == 0) begin
      fail("done with no crossing in flight");
      return;
    end
    current = pending.pop_front();
    crossings_done++;
    if (done_slot != SlotWidth'(current.index % NumSlots)) begin
      fail($sformatf("%s done for slot %0d, expected %0d", current.name, done_slot,
                     current.index % NumSlots));
    end
    differences = tce_compare(current.index, current.name);
    if (differences != 0) fail($sformatf("%s has %0d cluster differences", current.name, differences));
    $display("tb: %s done, %0d clusters expected, %0d differences", current.name, current.clusters,
             differences);
  endfunction

  // Hit of one bus in a crossing: the column is local to the bus
  function automatic timed_hit_t bus_hit(int index, int bus, int local_col, int row, int time_rel,
                                         int tot);
    int col;
    col = bus * 64 + local_col;
    tce_hit(index, bus, col, row, time_rel, tot);
    return '{
        col: ColWidth'(col),
        row: RowWidth'(row),
        time_rel: TimeWidth'(time_rel),
        tot: TotWidth'(tot)
    };
  endfunction

  // Drive one crossing whose hits on every bus touch the rows that the previous crossing left in the
  // line buffer, then hold the crossing end back by end_gap idle cycles
  task automatic drive_crossing(string name, bit second, int row, int end_gap);
    int index = crossings_started;
    timed_hit_t hits[HitsPerBus][BusesPerLayer];
    pending_t entry;

    tce_clear(index);
    for (int step = 0; step < HitsPerBus; step++) begin
      for (int bus = 0; bus < BusesPerLayer; bus++) begin
        if (!second) begin
          // A vertical pair in local column 20
          hits[step][bus] = bus_hit(index, bus, 20, row + step, 10, 3);
        end else if (step == 0) begin
          // Just above the pair in the same column, then beside it in the next column
          hits[step][bus] = bus_hit(index, bus, 20, row + 2, 10, 5);
        end else begin
          hits[step][bus] = bus_hit(index, bus, 21, row, 11, 6);
        end
      end
    end
    entry = '{name: name, index: index, clusters: tce_model(index, ToaWindow)};
    pending.push_back(entry);
    crossings_started++;

    for (int step = 0; step < HitsPerBus; step++) begin
      drive_valid = '1;
      for (int bus = 0; bus < BusesPerLayer; bus++) drive_hit[bus] = hits[step][bus];
      drive_last = (step == HitsPerBus - 1) && (end_gap == 0);
      drive_slot = SlotWidth'(index % NumSlots);
      @(posedge clk);
    end
    drive_valid = '0;
    drive_last  = 1'b0;
    for (int idle = 0; idle < end_gap; idle++) begin
      drive_last = (idle == end_gap - 1);
      drive_slot = SlotWidth'(index % NumSlots);
      @(posedge clk);
    end
    drive_last = 1'b0;
  endtask

  task automatic drain();
    longint wait_start;
    wait_start = cycle;
    while (crossings_done < crossings_started && cycle - wait_start < DoneTimeout) @(posedge clk);
    if (crossings_done < crossings_started) begin
      fail($sformatf("%0d crossings not done after %0d cycles", crossings_started - crossings_done,
                     DoneTimeout));
      finish_test(errors);
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    int row;

    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "tb: +seed is not given");
    $display("tb: back-to-back crossings in the cluster layer, seed %0d", seed);

    // Give the asynchronous reset a falling edge, so flops leave their random start at once
    rst_tmr_n = '1;
    rst_n = 1'b1;
    #1;
    rst_tmr_n = '0;
    rst_n = 1'b0;
    for (int index = 0; index < NumSlots; index++) begin
      cfg_back[index] = '0;
      cfg_back[index].toa_window = TimeWidth'(ToaWindow);
    end
    repeat (5) @(posedge clk);
    drive_rst_n = 1'b1;
    @(posedge clk);

    // The crossing end comes with the last hit or up to three cycles later, and the next crossing
    // starts in the cycle after it or up to two cycles later
    row = 40;
    for (int end_gap = 0; end_gap <= 3; end_gap++) begin
      for (int next_gap = 0; next_gap <= 2; next_gap++) begin
        string name;
        name = $sformatf("end %0d, next %0d", end_gap, next_gap);
        $display("tb: crossing end %0d cycles after the last hit, next crossing %0d cycles later",
                 end_gap, next_gap);
        drive_crossing({name, ", first"}, 1'b0, row, end_gap);
        repeat (next_gap) @(posedge clk);
        drive_crossing({name, ", second"}, 1'b1, row, 0);
        drain();
        row += 12;
      end
    end

    $display("tb: %0d crossings done", crossings_done);
    finish_test(errors);
  end

endmodule
