// Saturating event counters

module hsl_counter_bank
  import hsl_pkg::*;
#(
    parameter bit TriggerEnable = 1'b1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  counter_events_t                     events_i,
    input  automask_events_t [   NumLayers-1:0] automask_events_i,
    input  spy_events_t                         spy_events_i,
    input  trigger_events_t                     trigger_events_i,
    input  logic             [RegAddrWidth-1:0] addr_i,
    output logic             [RegDataWidth-1:0] rdata_o
);

  `include "hsl_assert.svh"

  localparam int unsigned NumCauses = 6;
  localparam int unsigned IncrementWidth = 5;

  // Counter slots, in register order
  localparam int unsigned SlotRejects = 0;
  localparam int unsigned SlotFcmdInvalid = NumLayers * NumCauses;
  localparam int unsigned SlotWatchdog = SlotFcmdInvalid + 1;
  localparam int unsigned SlotLateStart = SlotFcmdInvalid + 2;
  localparam int unsigned SlotIdMismatch = SlotFcmdInvalid + 3;
  localparam int unsigned SlotSwapIgnored = SlotFcmdInvalid + 4;
  localparam int unsigned SlotShadowRefused = SlotFcmdInvalid + 5;
  localparam int unsigned SlotSeu = SlotFcmdInvalid + 6;
  localparam int unsigned SlotFrames = SlotFcmdInvalid + 7;
  localparam int unsigned SlotMaskSingle = SlotFcmdInvalid + 8;
  localparam int unsigned SlotMaskDouble = SlotMaskSingle + 1;
  localparam int unsigned SlotStoreSingle = SlotMaskSingle + 2;
  localparam int unsigned SlotStoreDouble = SlotMaskSingle + 3;
  localparam int unsigned SlotTableSingle = SlotMaskSingle + 4;
  localparam int unsigned SlotTableDouble = SlotMaskSingle + 5;
  localparam int unsigned SlotScrubSingle = SlotMaskSingle + 6;
  localparam int unsigned SlotScrubDouble = SlotMaskSingle + 7;
  localparam int unsigned SlotStubBufferSingle = SlotMaskSingle + 8;
  localparam int unsigned SlotStubBufferDouble = SlotMaskSingle + 9;
  localparam int unsigned SlotClusterTableFull = SlotMaskSingle + 10;
  localparam int unsigned SlotFragSingle = SlotMaskSingle + 11;
  localparam int unsigned SlotFragDouble = SlotMaskSingle + 12;
  localparam int unsigned SlotQueueSingle = SlotMaskSingle + 13;
  localparam int unsigned SlotQueueDouble = SlotMaskSingle + 14;
  localparam int unsigned SlotAutomask = SlotQueueDouble + 1;
  localparam int unsigned AutomaskCounters = 3 * NumLayers;
  localparam int unsigned SlotSpyCaptures = SlotAutomask + AutomaskCounters;
  localparam int unsigned NumSpyCounters = 6;
  localparam int unsigned SlotEdgeSingle = SlotSpyCaptures + NumSpyCounters;
  localparam int unsigned SlotEdgeDouble = SlotEdgeSingle + 1;
  localparam int unsigned SlotTrigger = SlotEdgeDouble + 1;
  localparam int unsigned NumTriggerCounters = $bits(trigger_events_t);
  localparam int unsigned NumCounters = SlotTrigger + NumTriggerCounters;
  localparam int unsigned IndexWidth = $clog2(NumCounters);

  // Register pages of the counters
  localparam logic [11:0] PageRejects = 12'h080;
  localparam logic [11:0] PageControl = 12'h081;
  localparam logic [11:0] PageMemory = 12'h082;
  localparam logic [11:0] PageAutomaskSpy = 12'h083;
  localparam logic [11:0] PageTrigger = 12'h084;
  localparam int unsigned ControlCounters = SlotMaskSingle - SlotFcmdInvalid;
  localparam int unsigned MemoryCounters = SlotAutomask - SlotMaskSingle;
  localparam int unsigned SpyCounterBase = 8;
  localparam int unsigned EdgeCounterBase = 6;

  counter_events_t                                            events_q;
  automask_events_t [      NumLayers-1:0]                     automask_events_q;
  spy_events_t                                                spy_events_q;
  trigger_events_t                                            trigger_events_q;
  logic             [    NumCounters-1:0][IncrementWidth-1:0] increment;
  logic             [    NumCounters-1:0][    CountWidth-1:0] count_q;
  logic             [(1<<IndexWidth)-1:0][    CountWidth-1:0] read_table;
  logic                                                       read_hit;
  logic             [     IndexWidth-1:0]                     read_slot;

  // Register the events; a clear drops the events of its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      automask_events_q <= '0;
      spy_events_q <= '0;
      trigger_events_q <= '0;
    end else if (clear_i) begin
      events_q <= '0;
      automask_events_q <= '0;
      spy_events_q <= '0;
      trigger_events_q <= '0;
    end else begin
      events_q <= events_i;
      automask_events_q <= automask_events_i;
      spy_events_q <= spy_events_i;
      trigger_events_q <= TriggerEnable ? trigger_events_i : '0;
    end
  end

  // Map events to counters
  always_comb begin
    increment = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int cause = 0; cause < NumCauses; cause++) begin
        increment[SlotRejects+layer*NumCauses+cause] = IncrementWidth'(events_q.rejects[layer][cause]);
      end
    end
    increment[SlotFcmdInvalid] = IncrementWidth'(events_q.fcmd_invalid);
    increment[SlotWatchdog] = IncrementWidth'(events_q.watchdog_inserted);
    increment[SlotLateStart] = IncrementWidth'(events_q.late_start);
    increment[SlotIdMismatch] = IncrementWidth'(events_q.id_mismatch);
    increment[SlotSwapIgnored] = IncrementWidth'(events_q.swap_ignored);
    increment[SlotShadowRefused] = IncrementWidth'(events_q.shadow_write_refused);
    increment[SlotSeu] = IncrementWidth'(events_q.seu);
    increment[SlotFrames] = IncrementWidth'(events_q.frame_sent);
    increment[SlotMaskSingle] = events_q.mask_single;
    increment[SlotMaskDouble] = events_q.mask_double;
    increment[SlotStoreSingle] = events_q.store_single;
    increment[SlotStoreDouble] = events_q.store_double;
    increment[SlotTableSingle] = events_q.table_single;
    increment[SlotTableDouble] = events_q.table_double;
    increment[SlotScrubSingle] = events_q.scrub_single;
    increment[SlotScrubDouble] = events_q.scrub_double;
    increment[SlotStubBufferSingle] = IncrementWidth'(events_q.stub_buffer_single);
    increment[SlotStubBufferDouble] = IncrementWidth'(events_q.stub_buffer_double);
    increment[SlotClusterTableFull] = events_q.cluster_table_full;
    increment[SlotFragSingle] = events_q.frag_single;
    increment[SlotFragDouble] = events_q.frag_double;
    increment[SlotQueueSingle] = events_q.queue_single;
    increment[SlotQueueDouble] = events_q.queue_double;
    for (int layer = 0; layer < NumLayers; layer++) begin
      increment[SlotAutomask+layer] = IncrementWidth'(automask_events_q[layer].full);
      increment[SlotAutomask+NumLayers+layer] = IncrementWidth'(automask_events_q[layer].entered);
      increment[SlotAutomask+2*NumLayers+layer] = IncrementWidth'(automask_events_q[layer].masked);
    end
    increment[SlotSpyCaptures]   = IncrementWidth'(spy_events_q.captured);
    increment[SlotSpyCaptures+1] = IncrementWidth'(spy_events_q.skipped);
    increment[SlotSpyCaptures+2] = IncrementWidth'(spy_events_q.dropped);
    increment[SlotSpyCaptures+3] = IncrementWidth'(spy_events_q.segment_sent);
    increment[SlotSpyCaptures+4] = IncrementWidth'(spy_events_q.single_error);
    increment[SlotSpyCaptures+5] = IncrementWidth'(spy_events_q.double_error);
    increment[SlotEdgeSingle] = events_q.edge_single;
    increment[SlotEdgeDouble] = events_q.edge_double;
    increment[SlotTrigger] = IncrementWidth'(trigger_events_q.received);
    increment[SlotTrigger+1] = IncrementWidth'(trigger_events_q.served);
    increment[SlotTrigger+2] = IncrementWidth'(trigger_events_q.refused_off);
    increment[SlotTrigger+3] = IncrementWidth'(trigger_events_q.refused_gone);
    increment[SlotTrigger+4] = IncrementWidth'(trigger_events_q.refused_busy);
    increment[SlotTrigger+5] = IncrementWidth'(trigger_events_q.dropped);
    increment[SlotTrigger+6] = IncrementWidth'(trigger_events_q.segment_sent);
    increment[SlotTrigger+7] = IncrementWidth'(trigger_events_q.single_error);
    increment[SlotTrigger+8] = IncrementWidth'(trigger_events_q.double_error);
  end

  // Count and saturate
  for (genvar slot = 0; slot < NumCounters; slot++) begin : g_counter
    logic [CountWidth:0] sum;

    assign sum = {1'b0, count_q[slot]} + (CountWidth + 1)'(increment[slot]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[slot] <= '0;
      end else if (clear_i) begin
        count_q[slot] <= '0;
      end else if (sum[CountWidth]) begin
        count_q[slot] <= '1;
      end else begin
        count_q[slot] <= sum[CountWidth-1:0];
      end
    end

    `HSL_ASSERT(NeverDecreases, !$past(clear_i) |-> count_q[slot] >= $past(count_q[slot]), clk_i,
                rst_ni)
  end

  // Decode the read address
  always_comb begin
    read_hit  = 1'b0;
    read_slot = '0;
    case (addr_i[15:4])
      PageRejects: begin
        read_hit = addr_i[2:0] < 3'(NumCauses);
        read_slot = IndexWidth'(SlotRejects) + IndexWidth'(addr_i[3] ? NumCauses : 0) +
                    IndexWidth'(addr_i[2:0]);
      end
      PageControl: begin
        read_hit  = !addr_i[3];
        read_slot = IndexWidth'(SlotFcmdInvalid) + IndexWidth'(addr_i[2:0]);
      end
      PageMemory: begin
        read_hit  = addr_i[3:0] < 4'(MemoryCounters);
        read_slot = IndexWidth'(SlotMaskSingle) + IndexWidth'(addr_i[3:0]);
      end
      PageAutomaskSpy: begin
        if (addr_i[3:0] < 4'(AutomaskCounters)) begin
          read_hit  = 1'b1;
          read_slot = IndexWidth'(SlotAutomask) + IndexWidth'(addr_i[3:0]);
        end else if (addr_i[3:1] == 3'(EdgeCounterBase / 2)) begin
          read_hit  = 1'b1;
          read_slot = IndexWidth'(SlotEdgeSingle) + IndexWidth'(addr_i[0]);
        end else begin
          read_hit = (addr_i[3:0] >= 4'(SpyCounterBase))
              && (addr_i[3:0] < 4'(SpyCounterBase + NumSpyCounters));
          read_slot = IndexWidth'(SlotSpyCaptures) + IndexWidth'(addr_i[2:0]);
        end
      end
      PageTrigger: begin
        read_hit  = TriggerEnable && (addr_i[3:0] < 4'(NumTriggerCounters));
        read_slot = IndexWidth'(SlotTrigger) + IndexWidth'(addr_i[3:0]);
      end
      default: ;
    endcase
    if (!read_hit) begin
      read_slot = '0;
    end
  end

  // Pad the counters to a power of two so that every slot index reads a defined value
  always_comb begin
    read_table = '0;
    read_table[NumCounters-1:0] = count_q;
  end

  assign rdata_o = read_hit ? read_table[read_slot] : '0;

  `HSL_ASSERT(ClearEmpties, clear_i |=> (count_q == '0), clk_i, rst_ni)
  `HSL_ASSERT_INIT(PagesFit, (ControlCounters == 8) && (MemoryCounters <= 16)
                   && (NumTriggerCounters <= 16))

endmodule
