// Fast-command driver

`timescale 1ns / 1ps

interface hsl_tb_fcmd_bfm (
  input  logic       clk_i,
  output logic [7:0] fast_cmd_o
);

  import hsl_tb_pkg::*;

  // Drive one word from the next edge on; call it just after a rising edge
  task automatic drive(input logic [7:0] word);
    fast_cmd_o <= word;
  endtask

  task automatic idle();
    fast_cmd_o <= '0;
  endtask

  // One word per cycle, then NOP; counted words are invalid commands that the model counts
  task automatic send(input logic [7:0] words[$], input bit counted);
    foreach (words[index]) begin
      @(posedge clk_i);
      fast_cmd_o <= words[index];
      if (counted && model_running) hm_fcmd_invalid();
    end
    @(posedge clk_i);
    fast_cmd_o <= fcmd_word(FcmdNop, 4'd0);
  endtask

  // One trigger command outside a driven crossing, resolved by the model
  task automatic trigger();
    @(posedge clk_i);
    fast_cmd_o <= fcmd_word(FcmdTrigger, 4'd0);
    trigger_outcomes.push_back(hm_trig_command(cycle + 2, int'(model_running)));
    @(posedge clk_i);
    fast_cmd_o <= fcmd_word(FcmdNop, 4'd0);
  endtask

endinterface
