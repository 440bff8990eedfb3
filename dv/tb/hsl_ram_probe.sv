// Error injector for single-port RAM models

`timescale 1ns / 1ps

module hsl_ram_probe #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 48
) (
  input logic        clk_i,
  input logic        req_i,
  input logic        we_i,
  input logic [31:0] addr_i
);

  import hsl_tb_pkg::*;

  string path;

  function automatic bit selected();
    if (ram_target_width != 0 && ram_target_width != Width) return 1'b0;
    if (ram_target_depth != 0 && ram_target_depth != Depth) return 1'b0;
    if (ram_target_word >= int'(Depth)) return 1'b0;
    return ram_path_matches(path, ram_target_path);
  endfunction

  // Flip the requested bits of one word, counted against the request's limit
  task automatic flip(input int index);
    if (ram_limit > 0 && ram_applied >= ram_limit) return;
    hsl_ram_sp.mem[index] = hsl_ram_sp.mem[index] ^ Width'(ram_target_mask);
    ram_applied++;
    ram_last_index = index;
    ram_last_path = path;
    if (ram_verbose) $display("tb: RAM error 0x%0h in word %0d of %s", Width'(ram_target_mask), index, path);
  endtask

  // Set one word, or compare it with the requested value
  task automatic store(input int index);
    hsl_ram_sp.mem[index] = Width'(ram_target_mask);
    ram_applied++;
  endtask

  task automatic compare(input int index);
    ram_applied++;
    if (hsl_ram_sp.mem[index] !== Width'(ram_target_mask)) begin
      ram_mismatches++;
      $display("tb: RAM word %0d of %s holds 0x%0h, expected 0x%0h", index, path,
               hsl_ram_sp.mem[index], Width'(ram_target_mask));
    end
  endtask

  // Wait for the next matching access of this request, then flip the word it uses: before a
  // read, so that the read sees the error, or after the access, so that it lands in the array
  task automatic watch(input int mine, input ram_mode_e mode, input int target);
    int index;
    forever begin
      @(negedge clk_i);
      if (ram_generation != mine) return;
      if (req_i === 1'b1 && we_i === (mode == RamFlipAfterWrite) &&
          (target < 0 || addr_i == 32'(target))) begin
        index = int'(addr_i);
        if (mode != RamFlipBeforeRead) @(negedge clk_i);
        if (ram_generation == mine) flip(index);
        return;
      end
    end
  endtask

  // Count the accesses of a watched RAM and the most words written but not yet read, and check them
  // against a queue that writes in address order and reads each word once
  bit watched = 1'b0;
  bit held[Depth];
  int next_write = -1;

  always @(ram_watch_fire) begin
    watched = ram_watch_path != "" && ram_path_matches(path, ram_watch_path);
    foreach (held[index]) held[index] = 1'b0;
    next_write = -1;
  end

  always @(negedge clk_i) begin
    if (watched && req_i === 1'b1) begin
      if (we_i === 1'b1) begin
        if (ram_watch_first_write < 0) ram_watch_first_write = cycle;
        ram_watch_writes++;
        if (addr_i < Depth && held[addr_i]) ram_watch_overwrites++;
        if (next_write >= 0 && addr_i != 32'(next_write)) ram_watch_order_errors++;
        if (addr_i < Depth) held[addr_i] = 1'b1;
        next_write = int'((addr_i + 1) % Depth);
      end else begin
        if (ram_watch_first_read < 0) ram_watch_first_read = cycle;
        ram_watch_reads++;
        if (addr_i >= Depth || !held[addr_i]) ram_watch_stray_reads++;
        else held[addr_i] = 1'b0;
      end
      if (ram_watch_writes - ram_watch_reads > ram_watch_peak) ram_watch_peak = ram_watch_writes - ram_watch_reads;
    end
  end

  // Register, then serve each request: flip, set or compare a word at once, or flip one after
  // the next matching write or read
  initial begin
    path = $sformatf("%m");
    ram_register(path, Depth, Width);
    forever begin
      @(ram_fire);
      if (!selected()) continue;
      if (ram_mode == RamFlipNow) begin
        @(negedge clk_i);
        flip(ram_target_word);
      end else if (ram_mode == RamWriteNow) begin
        @(negedge clk_i);
        store(ram_target_word);
      end else if (ram_mode == RamCheckNow) begin
        @(negedge clk_i);
        compare(ram_target_word);
      end else begin
        fork
          watch(ram_generation, ram_mode, ram_target_word);
        join_none
      end
    end
  end

endmodule

bind hsl_ram_sp hsl_ram_probe #(
  .Depth(Depth),
  .Width(Width)
) u_ram_probe (
  .clk_i (clk_i),
  .req_i (req_i),
  .we_i  (we_i),
  .addr_i(32'(addr_i))
);
