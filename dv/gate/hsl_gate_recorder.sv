// Pin recorder for the gate-level replay

`timescale 1ns / 1ps

module hsl_gate_recorder #(
  parameter int unsigned NumLanes = 16,
  parameter int unsigned WordWidth = 32
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic [NumLanes-1:0]           hit_valid_i,
  input logic [NumLanes*WordWidth-1:0] hit_data_i,
  input logic [7:0]                    fast_cmd_i,
  input logic                          i2c_scl_i,
  input logic                          i2c_sda_i,
  input logic [31:0]                   out_data_o,
  input logic                          out_ctrl_o,
  input logic                          i2c_sda_oe_o
);

  int    file = 0;
  string path;

  initial begin
    if ($value$plusargs("gate_dump=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "recorder: cannot write %s", path);
      $display("recorder: pins go to %s", path);
    end
  end

  // Record at the falling edge what the next rising edge samples, and the outputs
  always @(negedge clk_i) begin
    if (file != 0) begin
      $fwrite(file, "%b %h %h %h %b %b %h %b %b\n", rst_ni, hit_valid_i, hit_data_i, fast_cmd_i,
              i2c_scl_i, i2c_sda_i, out_data_o, out_ctrl_o, i2c_sda_oe_o);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

// List every triplicated register with its width
module hsl_gate_tmr_list #(
  parameter int unsigned Width = 1
) ();

  initial begin
    if ($test$plusargs("gate_dump")) $display("tmr-register %m %0d", Width);
  end

endmodule

// Name each instance that a unit's routed netlist is to replace
module hsl_gate_unit_list #(
  parameter string Unit  = "",
  parameter bit    Match = 1'b1
) ();

  initial begin
    if (Match && $test$plusargs("gate_dump")) $display("gate-unit %s %m", Unit);
  end

endmodule

bind hsl_top hsl_gate_recorder u_gate_recorder (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .hit_valid_i (hit_valid_i),
  .hit_data_i  (hit_data_i),
  .fast_cmd_i  (fast_cmd_i),
  .i2c_scl_i   (i2c_scl_i),
  .i2c_sda_i   (i2c_sda_i),
  .out_data_o  (out_data_o),
  .out_ctrl_o  (out_ctrl_o),
  .i2c_sda_oe_o(i2c_sda_oe_o)
);

bind hsl_tmr_reg hsl_gate_tmr_list #(.Width(Width)) u_gate_tmr_list ();
