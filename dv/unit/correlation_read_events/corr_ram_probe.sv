// Cluster store RAM access recorder

`timescale 1ns / 1ps

package corr_probe_pkg;

  typedef struct {
    int     ram;
    longint cycle;
    bit     write;
    int     addr;
  } access_t;

  // Clock count kept by the testbench, sampled by the probes at falling edges
  longint       now = 0;
  bit           recording = 1'b0;
  access_t      accesses[$];
  int           ram_count = 0;
  // One pending flip: RAM number, word and bit mask
  int           flip_ram = -1;
  int           flip_addr = 0;
  logic [127:0] flip_mask = '0;
  int           flips_done = 0;

  function automatic int ram_number();
    return ram_count++;
  endfunction

endpackage

module corr_ram_probe #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 48
) (
    input logic        clk_i,
    input logic        req_i,
    input logic        we_i,
    input logic [31:0] addr_i
);

  import corr_probe_pkg::*;

  int id;

  initial id = ram_number();

  // Record every access, and flip the requested word
  always @(negedge clk_i) begin
    if (recording && req_i === 1'b1) accesses.push_back('{id, now, we_i === 1'b1, int'(addr_i)});
    if (flip_ram == id) begin
      hsl_ram_sp.mem[flip_addr] = hsl_ram_sp.mem[flip_addr] ^ Width'(flip_mask);
      flip_ram = -1;
      flips_done++;
    end
  end

endmodule

bind hsl_ram_sp corr_ram_probe #(
    .Depth(Depth),
    .Width(Width)
) u_corr_probe (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(32'(addr_i))
);
