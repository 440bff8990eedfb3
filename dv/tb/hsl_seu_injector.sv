// Upset injector for triplicated registers

`timescale 1ns / 1ps

module hsl_seu_injector #(
  parameter int unsigned Width = 1
) (
  input logic clk_i
);

  import hsl_tb_pkg::*;

  string path;
  int rank;
  logic [Width-1:0] flipped;

  // Register, then wait for this instance to be picked
  initial begin
    path = $sformatf("%m");
    seu_register(path);
    rank = -1;
    forever begin
      @(seu_fire);
      if (rank < 0) rank = seu_rank(path);
      if (seu_target == rank) begin
        flip(seu_copy, seu_bit % Width);
      end
    end
  end

  // Force one bit of one copy for one cycle; the voter rewrites it at the next edge
  task automatic flip(input int copy, input int bit_index);
    @(negedge clk_i);
    seu_last_path = $sformatf("%m copy %0d bit %0d", copy, bit_index);
    case (copy)
      0: begin
        flipped = hsl_tmr_reg.copy0_q;
        flipped[bit_index] = ~flipped[bit_index];
        force hsl_tmr_reg.copy0_q = flipped;
        @(negedge clk_i);
        release hsl_tmr_reg.copy0_q;
      end
      1: begin
        flipped = hsl_tmr_reg.copy1_q;
        flipped[bit_index] = ~flipped[bit_index];
        force hsl_tmr_reg.copy1_q = flipped;
        @(negedge clk_i);
        release hsl_tmr_reg.copy1_q;
      end
      default: begin
        flipped = hsl_tmr_reg.copy2_q;
        flipped[bit_index] = ~flipped[bit_index];
        force hsl_tmr_reg.copy2_q = flipped;
        @(negedge clk_i);
        release hsl_tmr_reg.copy2_q;
      end
    endcase
    seu_done++;
  endtask

endmodule

bind hsl_tmr_reg hsl_seu_injector #(.Width(Width)) u_seu_injector (.clk_i(clk_i));
