// Event counter test

module tb;

  `include "hsl_unit_tb.svh"
  import hsl_tb_random_pkg::*;

  import hsl_pkg::*;

  localparam int unsigned Saturated = 16'hFFFF;

  logic                   rst_n = 1'b0;
  logic                   clear = 1'b0;
  counter_events_t        events = '0;
  logic            [15:0] addr = '0;
  logic            [15:0] rdata;

  int unsigned            expected     [int];
  int                     counter_addrs[$];

  hsl_counter_bank u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (clear),
      .events_i(events),
      .automask_events_i('0),
      .spy_events_i('0),
      .trigger_events_i('0),
      .addr_i  (addr),
      .rdata_o (rdata)
  );

  // Return the increment that an event word gives the counter at a register address
  function automatic int unsigned increment_of(int address, counter_events_t ev);
    if (address >= 'h0800 && address <= 'h0805) return ev.rejects[0][address-'h0800];
    if (address >= 'h0808 && address <= 'h080D) return ev.rejects[1][address-'h0808];
    case (address)
      'h0810:  return ev.fcmd_invalid;
      'h0811:  return ev.watchdog_inserted;
      'h0812:  return ev.late_start;
      'h0813:  return ev.id_mismatch;
      'h0814:  return ev.swap_ignored;
      'h0815:  return ev.shadow_write_refused;
      'h0816:  return ev.seu;
      'h0817:  return ev.frame_sent;
      'h0820:  return ev.mask_single;
      'h0821:  return ev.mask_double;
      'h0822:  return ev.store_single;
      'h0823:  return ev.store_double;
      'h0824:  return ev.table_single;
      'h0825:  return ev.table_double;
      'h0826:  return ev.scrub_single;
      'h0827:  return ev.scrub_double;
      'h0828:  return ev.stub_buffer_single;
      'h0829:  return ev.stub_buffer_double;
      'h082A:  return ev.cluster_table_full;
      'h082B:  return ev.frag_single;
      'h082C:  return ev.frag_double;
      'h082D:  return ev.queue_single;
      'h082E:  return ev.queue_double;
      'h0836:  return ev.edge_single;
      'h0837:  return ev.edge_double;
      default: return 0;
    endcase
  endfunction

  // Update the model at every clock edge
  always @(posedge clk or negedge rst_n) begin
    foreach (counter_addrs[index]) begin
      automatic int address = counter_addrs[index];
      if (!rst_n || clear) begin
        expected[address] = 0;
      end else begin
        expected[address] = expected[address] + increment_of(address, events);
        if (expected[address] > Saturated) expected[address] = Saturated;
      end
    end
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic counter_events_t random_events(int density);
    counter_events_t value;
    value = counter_events_t'(random_bits(StreamMain, $bits(counter_events_t)));
    if (random_range(StreamMain, 99) >= density) value = '0;
    return value;
  endfunction

  // Compare every counter, and a few unlisted addresses, after the pipeline has drained
  task automatic compare_all(string label);
    int mismatches = 0;
    events = '0;
    cycles(2);
    foreach (counter_addrs[index]) begin
      addr = 16'(counter_addrs[index]);
      #1;
      if (rdata !== 16'(expected[counter_addrs[index]])) begin
        mismatches++;
        if (mismatches <= 5) begin
          $error("%s: counter 0x%04h reads 0x%04h, expected 0x%04h", label, addr, rdata,
                 expected[counter_addrs[index]]);
        end
      end
    end
    foreach (unlisted_addrs[index]) begin
      addr = unlisted_addrs[index];
      #1;
      if (rdata !== 16'h0000) begin
        mismatches++;
        $error("%s: unlisted address 0x%04h reads 0x%04h", label, addr, rdata);
      end
    end
    errors += mismatches;
    $display("tb: %s: %0d counters compared, %0d mismatches", label, counter_addrs.size(),
             mismatches);
  endtask

  logic [15:0] unlisted_addrs[$] = '{
      16'h0806,
      16'h0807,
      16'h080E,
      16'h080F,
      16'h0818,
      16'h081F,
      16'h082F,
      16'h0830,
      16'h07FF,
      16'h0900,
      16'h0000
  };

  initial begin
    for (int address = 'h0800; address <= 'h0805; address++) counter_addrs.push_back(address);
    for (int address = 'h0808; address <= 'h080D; address++) counter_addrs.push_back(address);
    for (int address = 'h0810; address <= 'h0817; address++) counter_addrs.push_back(address);
    for (int address = 'h0820; address <= 'h082E; address++) counter_addrs.push_back(address);
    for (int address = 'h0836; address <= 'h0837; address++) counter_addrs.push_back(address);
    foreach (counter_addrs[index]) expected[counter_addrs[index]] = 0;

    $display("tb: counter bank, %0d counters", counter_addrs.size());
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
    compare_all("after reset");

    // Random traffic with rare clears
    for (int burst = 0; burst < 20; burst++) begin
      for (int cycle = 0; cycle < 200; cycle++) begin
        events = random_events(60);
        clear  = (random_range(StreamMain, 299) == 0);
        cycles(1);
      end
      clear = 1'b0;
      compare_all($sformatf("random burst %0d", burst));
    end

    // Clear against increments before, during and after it
    events = '1;
    cycles(5);
    events = '1;
    clear  = 1'b1;
    cycles(1);
    clear  = 1'b0;
    events = '0;
    compare_all("clear with increments up to and in its cycle");
    foreach (counter_addrs[index]) begin
      if (expected[counter_addrs[index]] != 0) begin
        errors++;
        $error("model kept a count across a clear");
      end
    end
    events = '1;
    clear  = 1'b1;
    cycles(1);
    clear = 1'b0;
    cycles(1);
    events = '0;
    compare_all("increment in the cycle after a clear");

    // Saturate every counter, including the one-bit events
    $display("tb: driving every event at its maximum until all counters saturate");
    events = '1;
    cycles(66000);
    compare_all("saturated");
    foreach (counter_addrs[index]) begin
      if (expected[counter_addrs[index]] != Saturated) begin
        errors++;
        $error("counter 0x%04h did not reach saturation in the model", counter_addrs[index]);
      end
    end
    events = '1;
    cycles(100);
    compare_all("held at saturation");

    // Reset in mid-traffic, then an event in the first cycle after release
    events = random_events(100);
    cycles(3);
    rst_n = 1'b0;
    cycles(2);
    events = '1;
    rst_n  = 1'b1;
    cycles(1);
    events = '0;
    compare_all("event in the first cycle after reset");

    // Clear from saturation
    events = '1;
    cycles(70000);
    clear  = 1'b1;
    events = '0;
    cycles(1);
    clear = 1'b0;
    compare_all("clear from saturation");

    finish_test(errors);
  end

endmodule
