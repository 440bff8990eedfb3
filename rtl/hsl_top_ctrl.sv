// Top-level start-up and counter events

module hsl_top_ctrl
  import hsl_pkg::*;
#(
    parameter int unsigned NumSeuSources = 12
) (
    input  logic                                          clk_i,
    input  logic            [              2:0]           rst_tmr_ni,
    input  logic                                          rst_ni,
    input  logic                                          run_enable_i,
    input  logic            [    NumLayers-1:0]           front_init_done_i,
    input  logic                                          table_init_done_i,
    output logic                                          init_done_o,
    output logic                                          run_o,
    input  logic            [    NumLayers-1:0][5:0][3:0] front_rejects_i,
    input  logic            [    NumLayers-1:0][2:0]      front_mask_single_i,
    input  logic            [    NumLayers-1:0][2:0]      front_mask_double_i,
    input  logic            [    NumLayers-1:0][3:0]      cluster_table_full_i,
    input  logic            [    NumLayers-1:0][3:0]      frag_single_i,
    input  logic            [    NumLayers-1:0][3:0]      frag_double_i,
    input  logic            [    NumLayers-1:0][3:0]      queue_single_i,
    input  logic            [    NumLayers-1:0][3:0]      queue_double_i,
    input  logic            [    NumLayers-1:0][3:0]      edge_single_i,
    input  logic            [    NumLayers-1:0][3:0]      edge_double_i,
    input  logic            [              4:0]           store_single_i,
    input  logic            [              4:0]           store_double_i,
    input  logic            [              4:0]           table_single_i,
    input  logic            [              4:0]           table_double_i,
    input  logic            [              4:0]           scrub_single_i,
    input  logic            [              4:0]           scrub_double_i,
    input  logic            [              1:0]           stub_buffer_single_i,
    input  logic            [              1:0]           stub_buffer_double_i,
    input  logic                                          fcmd_invalid_i,
    input  logic                                          watchdog_inserted_i,
    input  logic                                          late_start_i,
    input  logic                                          id_mismatch_i,
    input  logic                                          swap_ignored_i,
    input  logic                                          shadow_write_refused_i,
    input  logic                                          frame_sent_i,
    input  logic            [NumSeuSources-1:0]           seu_i,
    output counter_events_t                               events_o
);

  `include "hsl_assert.svh"

  // Start-up state
  typedef struct packed {
    logic init_done;
    logic run;
  } start_t;

  logic   init_done;
  logic   run;
  start_t start_d;
  start_t start_q;
  logic   start_mismatch;

  assign init_done = (&front_init_done_i) && table_init_done_i;
  assign run = run_enable_i && init_done;
  assign start_d = '{init_done: init_done, run: run};

  // Register start-up and events between the units
  // Every unit port is timed with half the cycle on each side, so nothing at the top may add logic
  // between two units. The flags and counter events therefore leave from flops, one cycle late.
  hsl_tmr_reg #(
      .Width($bits(start_t))
  ) u_start (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (start_d),
      .q_o       (start_q),
      .mismatch_o(start_mismatch)
  );

  assign init_done_o = start_q.init_done;
  assign run_o = start_q.run;

  // Gather counter events
  counter_events_t events;
  counter_events_t events_q;

  always_comb begin
    events = '0;
    events.rejects = front_rejects_i;
    events.mask_single = 5'(front_mask_single_i[0]) + 5'(front_mask_single_i[1]);
    events.mask_double = 5'(front_mask_double_i[0]) + 5'(front_mask_double_i[1]);
    events.fcmd_invalid = fcmd_invalid_i;
    events.watchdog_inserted = watchdog_inserted_i;
    events.late_start = late_start_i;
    events.id_mismatch = id_mismatch_i;
    events.swap_ignored = swap_ignored_i;
    events.shadow_write_refused = shadow_write_refused_i;
    events.seu = (|seu_i) || start_mismatch;
    events.frame_sent = frame_sent_i;
    events.store_single = store_single_i;
    events.store_double = store_double_i;
    events.table_single = table_single_i;
    events.table_double = table_double_i;
    events.scrub_single = scrub_single_i;
    events.scrub_double = scrub_double_i;
    events.stub_buffer_single = stub_buffer_single_i;
    events.stub_buffer_double = stub_buffer_double_i;
    events.cluster_table_full = 5'(cluster_table_full_i[0]) + 5'(cluster_table_full_i[1]);
    events.frag_single = 5'(frag_single_i[0]) + 5'(frag_single_i[1]);
    events.frag_double = 5'(frag_double_i[0]) + 5'(frag_double_i[1]);
    events.queue_single = 5'(queue_single_i[0]) + 5'(queue_single_i[1]);
    events.queue_double = 5'(queue_double_i[0]) + 5'(queue_double_i[1]);
    events.edge_single = 5'(edge_single_i[0]) + 5'(edge_single_i[1]);
    events.edge_double = 5'(edge_double_i[0]) + 5'(edge_double_i[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  assign events_o = events_q;

  `HSL_ASSERT(RunNeedsInit, run_o |-> init_done_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(EventsKnown, events_o, clk_i, rst_ni)

endmodule
