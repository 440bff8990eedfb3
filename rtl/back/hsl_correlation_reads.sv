// Correlation top read arbitration

module hsl_correlation_reads
  import hsl_pkg::*;
  import hsl_correlator_pkg::*;
(
    input  logic                                             clk_i,
    input  logic        [           2:0]                     rst_tmr_ni,
    input  logic                                             rst_ni,
    input  logic                                             closed_i,
    input  logic                                             clear_i,
    input  logic        [NumRegions-1:0]                     top_req_i,
    input  top_source_e [NumRegions-1:0]                     top_source_i,
    input  logic        [NumRegions-1:0][StoreAddrWidth-1:0] top_addr_i,
    output logic        [NumRegions-1:0]                     top_read_req_o,
    output logic        [NumRegions-1:0][StoreAddrWidth-1:0] top_read_addr_o,
    input  logic        [NumRegions-1:0]                     top_read_valid_i,
    input  store_data_t [NumRegions-1:0]                     top_read_data_i,
    input  logic        [NumRegions-1:0]                     top_read_double_i,
    output logic        [NumRegions-1:0]                     top_valid_o,
    output logic        [NumRegions-1:0]                     top_empty_o,
    output store_data_t [NumRegions-1:0]                     top_data_o,
    output logic                                             seu_o
);

  `include "hsl_assert.svh"

  // Top read requests of each lane. A request goes to the arbiter in the cycle it arrives when the
  // lane's queue is empty, and waits in the queue otherwise. A lane has at most TopReadCredits
  // reads outstanding, so the queue never overflows.
  localparam int unsigned RequestCountWidth = $clog2(TopReadCredits + 1);

  top_request_t [NumRegions-1:0]                        request_in;
  top_request_t [NumRegions-1:0]                        request_head;
  top_request_t [NumRegions-1:0]                        offer;
  logic         [NumRegions-1:0]                        offer_valid;
  logic         [NumRegions-1:0]                        offer_granted;
  logic         [NumRegions-1:0]                        request_push;
  logic         [NumRegions-1:0]                        request_pop;
  logic         [NumRegions-1:0]                        request_empty;
  logic         [NumRegions-1:0]                        request_full;
  logic         [NumRegions-1:0][RequestCountWidth-1:0] request_count;
  logic         [NumRegions-1:0]                        request_mismatch;

  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_request
    assign request_in[lane] = '{source: top_source_i[lane], addr: top_addr_i[lane]};
    assign offer_valid[lane] = !closed_i && (!request_empty[lane] || top_req_i[lane]);
    assign offer[lane] = request_empty[lane] ? request_in[lane] : request_head[lane];
    assign request_pop[lane] = !closed_i && !request_empty[lane] && offer_granted[lane];
    assign request_push[lane] = !closed_i && top_req_i[lane] &&
                                !(request_empty[lane] && offer_granted[lane]);

    hsl_fifo #(
        .Width($bits(top_request_t)),
        .Depth(TopReadCredits)
    ) u_request_queue (
        .clk_i     (clk_i),
        .rst_tmr_ni(rst_tmr_ni),
        .clear_i   (clear_i),
        .push_i    (request_push[lane]),
        .data_i    (request_in[lane]),
        .full_o    (request_full[lane]),
        .pop_i     (request_pop[lane]),
        .data_o    (request_head[lane]),
        .empty_o   (request_empty[lane]),
        .count_o   (request_count[lane]),
        .seu_o     (request_mismatch[lane])
    );
  end

  // Top read arbitration per store region: requester 0 is the left lane, 1 the own, 2 the right
  logic         [NumRegions-1:0][               2:0] region_req;
  logic         [NumRegions-1:0][               2:0] region_grant;
  logic         [NumRegions-1:0][               1:0] last_grant_q;
  read_record_t [NumRegions-1:0][StoreReadLatency:0] record_d;
  read_record_t [NumRegions-1:0][StoreReadLatency:0] record_q;
  logic                                              record_mismatch;
  logic         [NumRegions-1:0][StoreAddrWidth-1:0] read_addr_d;
  logic         [NumRegions-1:0][StoreAddrWidth-1:0] read_addr_q;

  // The right lane reads this region's tail band before it can compare anything, so it goes
  // first. The left lane's head band and the own lane's sections share the rest in turn.
  function automatic logic [2:0] pick_next(input logic [2:0] req, input logic [1:0] last);
    logic [2:0] grant;
    if (req[2]) begin
      grant = 3'b100;
    end else if (last == 2'd0) begin
      grant = req[1] ? 3'b010 : (req[0] ? 3'b001 : 3'b000);
    end else begin
      grant = req[0] ? 3'b001 : (req[1] ? 3'b010 : 3'b000);
    end
    return grant;
  endfunction

  for (genvar region = 0; region < NumRegions; region++) begin : g_arbiter
    logic [1:0] owner;

    if (region > 0) begin : g_from_left
      assign region_req[region][0] = offer_valid[region-1] &&
                                     (offer[region-1].source == SourceRight);
    end else begin : g_no_left
      assign region_req[region][0] = 1'b0;
    end
    assign region_req[region][1] = offer_valid[region] && (offer[region].source == SourceOwn);
    if (region < NumRegions - 1) begin : g_from_right
      assign region_req[region][2] = offer_valid[region+1] &&
                                     (offer[region+1].source == SourceLeft);
    end else begin : g_no_right
      assign region_req[region][2] = 1'b0;
    end

    assign region_grant[region] = pick_next(region_req[region], last_grant_q[region]);
    assign owner = region_grant[region][0] ? 2'd0 : (region_grant[region][1] ? 2'd1 : 2'd2);

    // Register the read with the requester it serves, and follow it through the store
    always_comb begin
      record_d[region] = '0;
      record_d[region][0] = '{valid: |region_req[region], owner: owner};
      for (int stage = 1; stage <= StoreReadLatency; stage++) begin
        record_d[region][stage] = record_q[region][stage-1];
      end
      case (owner)
        2'd0: read_addr_d[region] = offer[(region+NumRegions-1)%NumRegions].addr;
        2'd1: read_addr_d[region] = offer[region].addr;
        default: read_addr_d[region] = offer[(region+1)%NumRegions].addr;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_grant_q[region] <= 2'd0;
      end else begin
        if (|region_req[region]) begin
          last_grant_q[region] <= owner;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      read_addr_q[region] <= read_addr_d[region];
    end

    assign top_read_req_o[region]  = record_q[region][0].valid;
    assign top_read_addr_o[region] = read_addr_q[region];
  end

  hsl_tmr_reg #(
      .Width($bits(record_q))
  ) u_records (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (record_d),
      .q_o       (record_q),
      .mismatch_o(record_mismatch)
  );

  // Grants to the lanes' offers
  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_granted
    always_comb begin
      case (offer[lane].source)
        SourceLeft: begin
          offer_granted[lane] = region_grant[(lane+NumRegions-1)%NumRegions][2] && (lane > 0);
        end
        SourceRight: begin
          offer_granted[lane] = region_grant[(lane+1)%NumRegions][0] && (lane < NumRegions - 1);
        end
        default: begin
          offer_granted[lane] = region_grant[lane][1];
        end
      endcase
    end
  end

  // Route the read results back to the lanes, each with a flag for a read that returned nothing
  top_return_t [NumRegions-1:0]      return_d;
  top_return_t [NumRegions-1:0]      return_q;
  logic                              return_mismatch;
  store_data_t [NumRegions-1:0]      return_data_d;
  store_data_t [NumRegions-1:0]      return_data_q;
  logic        [NumRegions-1:0][2:0] returning;

  for (genvar lane = 0; lane < NumRegions; lane++) begin : g_route
    logic from_left;
    logic from_own;
    logic from_right;
    logic usable;

    if (lane > 0) begin : g_left
      assign from_left = record_q[lane-1][StoreReadLatency].valid &&
                         (record_q[lane-1][StoreReadLatency].owner == 2'd2);
    end else begin : g_no_left
      assign from_left = 1'b0;
    end
    assign from_own = record_q[lane][StoreReadLatency].valid &&
                      (record_q[lane][StoreReadLatency].owner == 2'd1);
    if (lane < NumRegions - 1) begin : g_right
      assign from_right = record_q[lane+1][StoreReadLatency].valid &&
                          (record_q[lane+1][StoreReadLatency].owner == 2'd0);
    end else begin : g_no_right
      assign from_right = 1'b0;
    end

    assign returning[lane] = {from_right, from_own, from_left};

    always_comb begin
      if (from_left) begin
        usable = top_read_valid_i[(lane+NumRegions-1)%NumRegions] &&
                 !top_read_double_i[(lane+NumRegions-1)%NumRegions];
        return_data_d[lane] = top_read_data_i[(lane+NumRegions-1)%NumRegions];
      end else if (from_right) begin
        usable = top_read_valid_i[(lane+1)%NumRegions] && !top_read_double_i[(lane+1)%NumRegions];
        return_data_d[lane] = top_read_data_i[(lane+1)%NumRegions];
      end else begin
        usable = top_read_valid_i[lane] && !top_read_double_i[lane];
        return_data_d[lane] = top_read_data_i[lane];
      end
      return_d[lane].valid = (|returning[lane]) && usable;
      return_d[lane].empty = (|returning[lane]) && !usable;
    end

    assign top_valid_o[lane] = return_q[lane].valid;
    assign top_empty_o[lane] = return_q[lane].empty;
    assign top_data_o[lane]  = return_data_q[lane];
  end

  hsl_tmr_reg #(
      .Width($bits(return_q))
  ) u_returns (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (return_d),
      .q_o       (return_q),
      .mismatch_o(return_mismatch)
  );

  always_ff @(posedge clk_i) begin
    return_data_q <= return_data_d;
  end

  assign seu_o = record_mismatch || return_mismatch || (|request_mismatch);

  // Sink unused counts
  logic unused_counts;
  assign unused_counts = ^request_count;

  // Assertions
  for (genvar region = 0; region < NumRegions; region++) begin : g_check
    `HSL_ASSERT(OneGrant, $onehot0(region_grant[region]), clk_i, rst_ni)
    `HSL_ASSERT(TopReadIssued,
                top_read_valid_i[region] |-> record_q[region][StoreReadLatency].valid, clk_i,
                rst_ni)
    `HSL_COVER(NeighbourReadDouble,
               top_read_double_i[region] && (record_q[region][StoreReadLatency].owner != 2'd1),
               clk_i, rst_ni)
    `HSL_ASSERT_NEVER(RequestOverflow,
                      request_push[region] && request_full[region] && !request_pop[region], clk_i,
                      rst_ni)
    `HSL_ASSERT(OneReturn, $onehot0(returning[region]), clk_i, rst_ni)
    `HSL_ASSERT_NEVER(ReadWhileClosed, closed_i && |region_grant[region], clk_i, rst_ni)
    `HSL_COVER(RequestQueued, request_push[region], clk_i, rst_ni)
    `HSL_COVER(RequestWaited, request_pop[region], clk_i, rst_ni)
  end

endmodule
