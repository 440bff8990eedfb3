// Output stream monitor

`timescale 1ns / 1ps

module hsl_tb_out_monitor #(
  parameter logic [31:0] IdleWord = 32'hBCBC_BCBC
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic [31:0] out_data_i,
  input logic        out_ctrl_i,
  input logic        sda_oe_i,
  hsl_tb_scoreboard  sb
);

  import hsl_tb_pkg::*;

  // Clear to stop checking the output
  bit enable = 1'b1;

  // Idle words during reset, known outputs and every word to the scoreboard afterwards
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (cycle > 2 && (out_ctrl_i !== 1'b1 || out_data_i !== IdleWord)) begin
        fail($sformatf("output 0x%08h ctrl %b during reset, expected idle", out_data_i, out_ctrl_i));
      end
    end else if (enable) begin
      if ($isunknown({out_ctrl_i, out_data_i, sda_oe_i})) begin
        fail($sformatf("unknown output: data %h ctrl %b sda_oe %b", out_data_i, out_ctrl_i, sda_oe_i));
      end else begin
        sb.check_word(cycle, out_data_i, out_ctrl_i);
      end
    end
  end

endmodule
