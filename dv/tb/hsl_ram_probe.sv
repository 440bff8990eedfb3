// Error injector for single-port RAM models

`timescale 1ns / 1ps

module hsl_ram_probe #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48
) (
  input logic clk_i
);

  import hsl_tb_pkg::*;

  // Flip the requested bits of one word in every RAM of the requested shape
  initial begin
    ram_register();
    forever begin
      @(ram_fire);
      if (ram_target_width == Width && ram_target_depth == Depth && ram_target_word < Depth) begin
        @(negedge clk_i);
        hsl_ram_sp.mem[ram_target_word] = hsl_ram_sp.mem[ram_target_word] ^ Width'(ram_target_mask);
        ram_applied++;
      end
    end
  end

endmodule

bind hsl_ram_sp hsl_ram_probe #(
  .Depth(Depth),
  .Width(Width)
) u_ram_probe (
  .clk_i(clk_i)
);
