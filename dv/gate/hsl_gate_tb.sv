// Gate-level replay of recorded pins

`timescale 1ns / 1ps

module hsl_gate_tb;

  localparam integer NumLanes = 16;
  localparam integer DataWidth = NumLanes * 32;
  localparam realtime HalfPeriod = 5.2;

  reg clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Design ports
  reg                  rst_n;
  reg  [NumLanes-1:0]  hit_valid;
  reg  [DataWidth-1:0] hit_data;
  reg  [7:0]           fast_cmd;
  reg                  scl;
  reg                  sda;
  wire [31:0]          out_data;
  wire                 out_ctrl;
  wire                 sda_oe;

  hsl_top u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .hit_valid_i (hit_valid),
    .hit_data_i  (hit_data),
    .fast_cmd_i  (fast_cmd),
    .out_data_o  (out_data),
    .out_ctrl_o  (out_ctrl),
    .i2c_scl_i   (scl),
    .i2c_sda_i   (sda),
    .i2c_sda_oe_o(sda_oe)
  );

  // Recorded line
  reg                  next_rst_n;
  reg  [NumLanes-1:0]  next_valid;
  reg  [DataWidth-1:0] next_data;
  reg  [7:0]           next_cmd;
  reg                  next_scl;
  reg                  next_sda;
  reg  [31:0]          expected_data;
  reg                  expected_ctrl;
  reg                  expected_oe;

  integer stimulus;
  integer status;
  integer cycle = 0;
  integer last_cycle;
  integer errors = 0;
  integer words_compared = 0;
  integer frames_compared = 0;
  integer released_cycle = -1;
  integer reset_only = 0;
  integer after_reset = 200;
  integer upsets_done = 0;
  reg     running = 1'b1;
  reg [8*256-1:0] path;

  initial begin
    if (!$value$plusargs("pins=%s", path)) begin
      $display("TEST FAILED: no +pins=FILE");
      $finish;
    end
    stimulus = $fopen(path, "r");
    if (stimulus == 0) begin
      $display("TEST FAILED: cannot read %0s", path);
      $finish;
    end
    if (!$value$plusargs("last_cycle=%d", last_cycle)) last_cycle = 32'h7fffffff;
    if ($test$plusargs("reset_only")) reset_only = 1;
    $display("gate: replaying %0s", path);

    // Drive the first line before the first rising edge, so that no edge samples undriven inputs
    replay_step();
  end

  always @(negedge clk) begin
    replay_step();
  end

  // Read the next line, compare the outputs of the last edge with it, then drive its inputs.
  // A line holds the outputs that the edge before it produced from the previous line's inputs.
  task replay_step;
    if (running) begin
      status = $fscanf(stimulus, "%b %h %h %h %b %b %h %b %b\n", next_rst_n, next_valid, next_data,
                       next_cmd, next_scl, next_sda, expected_data, expected_ctrl, expected_oe);
      if (status != 9 || cycle >= last_cycle) begin
        finish_run();
      end else begin
        if (cycle > 0) check_outputs();
        rst_n <= next_rst_n;
        hit_valid <= next_valid;
        hit_data <= next_data;
        fast_cmd <= next_cmd;
        scl <= next_scl;
        sda <= next_sda;
        if (next_rst_n === 1'b1 && released_cycle < 0) released_cycle = cycle;
        cycle = cycle + 1;
        if (cycle % 5000 == 0) begin
          $display("gate: cycle %0d, %0d words and %0d frames compared, %0d upsets, %0d errors",
                   cycle, words_compared, frames_compared, upsets_done, errors);
        end
      end
    end
  endtask

  // Every control output must be known once reset is released, and equal the recording
  task check_outputs;
    begin
      if (released_cycle >= 0 && $isunknown({out_ctrl, sda_oe, out_data})) begin
        report($sformatf("cycle %0d: unknown output data %h ctrl %b sda_oe %b", cycle, out_data,
                         out_ctrl, sda_oe));
      end else if (expected_oe !== 1'bx && sda_oe !== expected_oe) begin
        report($sformatf("cycle %0d: sda_oe %b, expected %b", cycle, sda_oe, expected_oe));
      end else if (!$isunknown({expected_ctrl, expected_data})) begin
        if (out_ctrl !== expected_ctrl || out_data !== expected_data) begin
          report($sformatf("cycle %0d: word %h ctrl %b, expected %h ctrl %b", cycle, out_data,
                           out_ctrl, expected_data, expected_ctrl));
        end
        if (!expected_ctrl || expected_data != 32'hBCBC_BCBC) words_compared = words_compared + 1;
        if (expected_ctrl && expected_data[31:28] == 4'h2) frames_compared = frames_compared + 1;
      end
      if (reset_only && released_cycle >= 0 && cycle >= released_cycle + after_reset) finish_run();
    end
  endtask

  task report(input [8*200-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("gate: ERROR %0s", text);
    end
  endtask

  task finish_run;
    begin
      running = 1'b0;
      $display("gate: %0d cycles, %0d frame words and %0d trailers compared, %0d upsets, %0d errors",
               cycle, words_compared, frames_compared, upsets_done, errors);
      if (released_cycle < 0) report("reset was never released");
      if (!reset_only && frames_compared == 0) report("no frame was compared");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // Upsets generated from the netlist names
  task wait_cycle(input integer target);
    begin
      while (cycle < target) @(negedge clk);
    end
  endtask

`ifdef HSL_GATE_UPSETS
  `include "hsl_gate_upsets.svh"
`endif

endmodule
