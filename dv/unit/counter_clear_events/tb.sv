// Counter clear beside events

module tb;

  `include "hsl_unit_tb.svh"

  import hsl_pkg::*;

  localparam logic [15:0] AddrFcmdInvalid = 16'h0810;
  localparam logic [15:0] AddrAutomaskFull = 16'h0830;

  logic rst_n;
  logic clear;
  logic fcmd_invalid;
  automask_events_t [NumLayers-1:0] automask_events;
  counter_events_t events;
  logic [15:0] addr;
  logic [15:0] rdata;

  hsl_top_ctrl u_top_ctrl (
      .clk_i                 (clk),
      .rst_tmr_ni            ({3{rst_n}}),
      .rst_ni                (rst_n),
      .run_enable_i          (1'b0),
      .front_init_done_i     ('1),
      .table_init_done_i     (1'b1),
      .init_done_o           (),
      .run_o                 (),
      .front_rejects_i       ('0),
      .front_mask_single_i   ('0),
      .front_mask_double_i   ('0),
      .cluster_table_full_i  ('0),
      .frag_single_i         ('0),
      .frag_double_i         ('0),
      .queue_single_i        ('0),
      .queue_double_i        ('0),
      .edge_single_i         ('0),
      .edge_double_i         ('0),
      .store_single_i        ('0),
      .store_double_i        ('0),
      .table_single_i        ('0),
      .table_double_i        ('0),
      .scrub_single_i        ('0),
      .scrub_double_i        ('0),
      .stub_buffer_single_i  ('0),
      .stub_buffer_double_i  ('0),
      .fcmd_invalid_i        (fcmd_invalid),
      .watchdog_inserted_i   (1'b0),
      .late_start_i          (1'b0),
      .id_mismatch_i         (1'b0),
      .swap_ignored_i        (1'b0),
      .shadow_write_refused_i(1'b0),
      .frame_sent_i          (1'b0),
      .seu_i                 ('0),
      .events_o              (events)
  );

  hsl_counter_bank u_counters (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .events_i         (events),
      .automask_events_i(automask_events),
      .spy_events_i     ('0),
      .trigger_events_i ('0),
      .addr_i           (addr),
      .rdata_o          (rdata)
  );

  // Step to just after the next rising edge
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Give one event of each kind offset cycles after the clear (negative for before it), then read
  // both counters once the pipeline has drained
  task automatic clear_beside_event(input int offset, output int fcmd_count,
                                    output int automask_count);
    int first;
    first = offset < 0 ? offset : 0;
    for (int step = first; step <= 1 + (offset > 0 ? offset : 0); step++) begin
      clear = (step == 0);
      fcmd_invalid = (step == offset);
      automask_events = '0;
      automask_events[0].full = (step == offset);
      next_cycle();
    end
    clear = 1'b0;
    fcmd_invalid = 1'b0;
    automask_events = '0;
    repeat (5) next_cycle();
    addr = AddrFcmdInvalid;
    #1 fcmd_count = rdata;
    addr = AddrAutomaskFull;
    #1 automask_count = rdata;
    $display("tb: event %0d cycles from the clear: fast-command count %0d, auto-mask count %0d",
             offset, fcmd_count, automask_count);
  endtask

  initial begin
    int fcmd_count;
    int automask_count;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    fcmd_invalid = 1'b0;
    automask_events = '0;
    addr = '0;
    errors = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) next_cycle();

    // An event after the clear cycle is counted
    clear_beside_event(1, fcmd_count, automask_count);
    if (fcmd_count != 1 || automask_count != 1) begin
      errors++;
      $error("event one cycle after the clear not counted");
    end

    // An event three cycles before the clear is cleared
    clear_beside_event(-3, fcmd_count, automask_count);
    if (fcmd_count != 0 || automask_count != 0) begin
      errors++;
      $error("event three cycles before the clear counted");
    end

    // Events of the clear cycle and of the two cycles before it may be counted or lost
    for (int offset = -2; offset <= 0; offset++) begin
      clear_beside_event(offset, fcmd_count, automask_count);
      if (fcmd_count > 1 || automask_count > 1) begin
        errors++;
        $error("event %0d cycles from the clear counted more than once", offset);
      end
    end

    finish_test(errors);
  end

  initial begin
    repeat (10000) @(posedge clk);
    time_out();
  end

endmodule
