// Stub input register slice

module hsl_stub_slice
  import hsl_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input  logic                              clk_i,
    input  logic        [           2:0]      rst_tmr_ni,
    input  logic                              rst_ni,
    input  logic        [NumRegions-1:0][1:0] stub_valid_i,
    input  stub_t       [NumRegions-1:0][1:0] stub_i,
    output logic        [NumRegions-1:0]      stub_ready_o,
    input  logic                              end_valid_i,
    input  back_stats_t                       end_i,
    output logic                              end_ready_o,
    output logic        [NumRegions-1:0][1:0] stub_valid_o,
    output stub_t       [NumRegions-1:0][1:0] stub_o,
    input  logic        [NumRegions-1:0]      stub_ready_i,
    output logic                              end_valid_o,
    output back_stats_t                       end_o,
    input  logic                              end_ready_i,
    output logic                              seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned QueueCountWidth = $clog2(Depth + 1);

  typedef struct packed {
    logic [1:0]  valid;
    stub_t [1:0] stub;
  } pair_t;

  // The end record waits here until every stub accepted before it has left. Stubs that arrive
  // with or after it are counted out of the older ones and held back until it has left.
  typedef struct packed {
    logic                                       end_held;
    logic [NumRegions-1:0][QueueCountWidth-1:0] older;
  } order_t;

  order_t                                            order_d;
  order_t                                            order_q;
  logic                                              order_mismatch;
  back_stats_t                                       end_q;
  logic        [NumRegions-1:0]                      push;
  logic        [NumRegions-1:0]                      pop;
  logic        [NumRegions-1:0]                      full;
  logic        [NumRegions-1:0]                      empty;
  logic        [NumRegions-1:0][QueueCountWidth-1:0] count;
  pair_t       [NumRegions-1:0]                      head;
  pair_t       [NumRegions-1:0]                      pair_in;
  logic        [NumRegions-1:0]                      queue_mismatch;
  logic                                              end_in;
  logic                                              end_out;
  logic                                              older_left;

  // Queue the pairs of each lane
  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_lane
    logic head_offered;

    assign stub_ready_o[lane] = !full[lane] && !order_q.end_held;
    assign push[lane] = (|stub_valid_i[lane]) && stub_ready_o[lane];
    assign pair_in[lane] = '{valid: stub_valid_i[lane], stub: stub_i[lane]};

    hsl_fifo #(
        .Width($bits(pair_t)),
        .Depth(Depth)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_tmr_ni(rst_tmr_ni),
        .clear_i   (1'b0),
        .push_i    (push[lane]),
        .data_i    (pair_in[lane]),
        .full_o    (full[lane]),
        .pop_i     (pop[lane]),
        .data_o    (head[lane]),
        .empty_o   (empty[lane]),
        .count_o   (count[lane]),
        .seu_o     (queue_mismatch[lane])
    );

    assign head_offered = !empty[lane] && (!order_q.end_held || (order_q.older[lane] != '0));
    assign stub_valid_o[lane] = head_offered ? head[lane].valid : 2'b00;
    assign stub_o[lane] = head[lane].stub;
    assign pop[lane] = head_offered && stub_ready_i[lane];
  end

  // Order the end record behind the older stubs
  assign end_ready_o = !order_q.end_held;
  assign end_in = end_valid_i && end_ready_o;
  assign older_left = (order_q.older == '0);
  assign end_valid_o = order_q.end_held && older_left;
  assign end_out = end_valid_o && end_ready_i;
  assign end_o = end_q;

  always_comb begin
    order_d = order_q;
    if (end_in) begin
      order_d.end_held = 1'b1;
      for (int lane = 0; lane < NumRegions; lane++) begin
        order_d.older[lane] = count[lane] - QueueCountWidth'(pop[lane]);
      end
    end else if (end_out) begin
      order_d.end_held = 1'b0;
    end else if (order_q.end_held) begin
      for (int lane = 0; lane < NumRegions; lane++) begin
        order_d.older[lane] = order_q.older[lane] - QueueCountWidth'(pop[lane]);
      end
    end
  end

  hsl_tmr_reg #(
      .Width($bits(order_t))
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (order_d),
      .q_o       (order_q),
      .mismatch_o(order_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= '0;
    end else if (end_in) begin
      end_q <= end_i;
    end
  end

  assign seu_o = order_mismatch || (|queue_mismatch);

  `HSL_ASSERT(EndHeld, (end_valid_o && !end_ready_i) |=> (end_valid_o && $stable(end_o)), clk_i,
              rst_ni)
  `HSL_ASSERT_NEVER(StubAndEnd, (|stub_valid_o) && end_valid_o, clk_i, rst_ni)
  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_check
    `HSL_ASSERT(OlderInQueue, order_q.end_held |-> (order_q.older[lane] <= count[lane]), clk_i,
                rst_ni)
    `HSL_ASSERT(ReadyOnlyOffered, stub_ready_i[lane] |-> (|stub_valid_o[lane]), clk_i, rst_ni)
  end

endmodule
