// Edge store RAM error planting

`timescale 1ns / 1ps

package edge_store_plan_pkg;

  localparam int NumStores = 2;

  // Errors to plant, by the index of the word write counted from the column's first write
  int error_plan[int];
  int write_count[NumStores];
  int planted[NumStores];

  // Forget the plan and start counting writes again
  function automatic void plan_reset();
    error_plan.delete();
    for (int store = 0; store < NumStores; store++) begin
      write_count[store] = 0;
      planted[store] = 0;
    end
  endfunction

endpackage

module edge_store_ram_probe #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 48
) (
    input logic        clk_i,
    input logic        req_i,
    input logic        we_i,
    input logic [31:0] addr_i
);

  import edge_store_plan_pkg::*;

  int store;

  // Find the store of this RAM from its instance path
  function automatic int store_of(input string path);
    string key;
    key = "g_store[1]";
    for (int at = 0; at + key.len() <= path.len(); at++) begin
      if (path.substr(at, at + key.len() - 1) == key) return 1;
    end
    return 0;
  endfunction

  initial store = store_of($sformatf("%m"));

  logic        written = 1'b0;
  logic [31:0] address = '0;

  always @(posedge clk_i) begin
    written <= req_i === 1'b1 && we_i === 1'b1;
    address <= addr_i;
  end

  // Flip one or two bits of a planned word half a cycle after its write
  always @(negedge clk_i) begin
    if (written) begin
      int index;
      int bit_at;
      logic [Width-1:0] mask;
      index = write_count[store];
      write_count[store]++;
      if (error_plan.exists(index) && error_plan[index] > 0) begin
        bit_at = (index * 5 + 3) % Width;
        mask = Width'(1) << bit_at;
        if (error_plan[index] > 1) mask |= Width'(1) << ((bit_at + 1) % Width);
        hsl_ram_sp.mem[address] = hsl_ram_sp.mem[address] ^ mask;
        planted[store]++;
      end
    end
  end

endmodule

bind hsl_ram_sp edge_store_ram_probe #(
    .Depth(Depth),
    .Width(Width)
) u_edge_probe (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(32'(addr_i))
);
