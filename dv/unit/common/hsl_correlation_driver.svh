// Input driver of the correlation unit, included in module tb after hsl_correlation_dut.svh

  typedef struct {
    cluster_t cluster;
    logic     edge_flag;
  } entry_t;

  // Cluster streams of one crossing, per layer and region
  entry_t streams[NumLayers][NumRegions][$];

  // Drive every stream of a crossing, one cluster per region per cycle, then the done pulses
  task automatic send_crossing(input int slot);
    int longest;
    longest = 0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int region = 0; region < NumRegions; region++) begin
        if (streams[layer][region].size() > longest) longest = streams[layer][region].size();
      end
    end
    for (int step = 0; step < longest; step++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int region = 0; region < NumRegions; region++) begin
          cluster_valid[layer][region] <= 1'b0;
          if (step < streams[layer][region].size()) begin
            cluster_valid[layer][region] <= 1'b1;
            cluster[layer][region] <= streams[layer][region][step].cluster;
            cluster_edge[layer][region] <= streams[layer][region][step].edge_flag;
          end
        end
      end
      @(posedge clk);
    end
    cluster_valid <= '0;
    cluster_done <= 2'b11;
    cluster_done_slot <= {2'(slot), 2'(slot)};
    @(posedge clk);
    cluster_done <= '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int region = 0; region < NumRegions; region++) begin
        streams[layer][region].delete();
      end
    end
  endtask

  // Idle every input and accept every output
  function automatic void idle_inputs();
    cluster_valid = '0;
    cluster = '0;
    cluster_edge = '0;
    cluster_done = '0;
    cluster_done_slot = '0;
    cand_ready = '1;
    end_ready = 1'b1;
  endfunction

  // Give the reset a falling edge before the first clock edge, whatever the start state
  task automatic reset_dut();
    rst_n = 1'b1;
    rst_tmr_n = 3'b111;
    #1;
    rst_n = 1'b0;
    rst_tmr_n = 3'b000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    rst_tmr_n <= 3'b111;
    repeat (2) @(posedge clk);
  endtask
