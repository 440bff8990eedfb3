// Pixel mask lane

module hsl_mask
  import hsl_pkg::*;
#(
    parameter int unsigned Layer = 0,
    parameter int unsigned Bus   = 0
) (
    input  logic                                     clk_i,
    input  logic            [                   2:0] rst_tmr_ni,
    input  logic                                     rst_ni,
    input  logic                                     valid_i,
    input  hit_t                                     hit_i,
    input  logic                                     window_idle_i,
    input  mask_access_t                             access_i,
    input  automask_set_t                            automask_set_i,
    input  logic                                     automask_last_i,
    input  logic                                     automask_clear_i,
    output logic                                     busy_o,
    output logic                                     fetch_valid_o,
    output logic            [    MaskWordPixels-1:0] fetch_data_o,
    output logic                                     valid_o,
    output logic                                     masked_o,
    output hit_t                                     hit_o,
    output logic                                     lookup_double_o,
    output logic                                     single_o,
    output logic                                     double_o,
    output logic                                     auto_masked_o,
    output logic                                     automask_entered_o,
    output logic                                     automask_full_o,
    output automask_entry_t [   AutomaskEntries-1:0] automask_entries_o,
    output logic            [AutomaskCandidates-1:0] automask_candidates_o,
    output logic                                     init_done_o,
    output logic                                     seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned CheckWidth = secded_check_width(MaskWordPixels);
  localparam int unsigned RamWidth = MaskWordPixels + CheckWidth;
  localparam int unsigned InitWidth = MaskAddrWidth + 1;

  typedef struct packed {
    logic                      pending;
    logic                      issued;
    logic                      returning;
    logic                      we;
    logic [MaskAddrWidth-1:0]  addr;
    logic [MaskWordPixels-1:0] wdata;
  } access_state_t;

  // Sweep after reset and hold one access
  logic          [InitWidth-1:0] init_count_q;
  logic          [InitWidth-1:0] init_count_d;
  logic                          init_done;
  access_state_t                 access_q;
  access_state_t                 access_d;
  logic          [          1:0] tmr_mismatch;

  assign init_done = init_count_q[MaskAddrWidth];
  assign init_count_d = init_done ? init_count_q : init_count_q + 1'b1;

  hsl_tmr_reg #(
      .Width(InitWidth)
  ) u_init_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (init_count_d),
      .q_o       (init_count_q),
      .mismatch_o(tmr_mismatch[0])
  );

  logic address_match;
  logic apply;

  assign address_match = access_i.req && (access_i.layer == 1'(Layer)) &&
                         (access_i.bus == LaneWidth'(Bus));
  assign apply = access_q.pending && !access_q.issued && !access_q.returning && window_idle_i &&
                 init_done;

  always_comb begin
    access_d = access_q;
    if (access_q.returning) begin
      access_d.pending   = 1'b0;
      access_d.returning = 1'b0;
    end else if (access_q.issued) begin
      access_d.issued    = 1'b0;
      access_d.returning = 1'b1;
    end else if (apply) begin
      access_d.pending = !access_q.we;
      access_d.issued  = !access_q.we;
    end else if (address_match && !access_q.pending) begin
      access_d = '{
          pending: 1'b1,
          issued: 1'b0,
          returning: 1'b0,
          we: access_i.we,
          addr: access_i.addr,
          wdata: access_i.wdata
      };
    end
  end

  hsl_tmr_reg #(
      .Width($bits(access_state_t))
  ) u_access (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (access_d),
      .q_o       (access_q),
      .mismatch_o(tmr_mismatch[1])
  );

  // Share the port: sweep, then queued access between windows, then lookups
  logic [   CheckWidth-1:0] write_check;
  logic                     ram_req;
  logic                     ram_we;
  logic [MaskAddrWidth-1:0] ram_addr;
  logic [     RamWidth-1:0] ram_wdata;
  logic [     RamWidth-1:0] ram_rdata;

  hsl_secded_enc #(
      .DataWidth(MaskWordPixels)
  ) u_enc (
      .data_i (access_q.wdata),
      .check_o(write_check)
  );

  always_comb begin
    if (!init_done) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = init_count_q[MaskAddrWidth-1:0];
      ram_wdata = '0;
    end else if (apply) begin
      ram_req = 1'b1;
      ram_we = access_q.we;
      ram_addr = access_q.addr;
      ram_wdata = {write_check, access_q.wdata};
    end else begin
      ram_req = valid_i;
      ram_we = 1'b0;
      ram_addr = {hit_i.col[LocalColWidth-1:0], hit_i.row[RowWidth-1:4]};
      ram_wdata = '0;
    end
  end

  hsl_ram_sp #(
      .Depth(MaskWords),
      .Width(RamWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Register the read word, then decode it
  logic                      lookup_q;
  hit_t                      lookup_hit_q;
  logic                      read_q;
  hit_t                      read_hit_q;
  logic [      RamWidth-1:0] read_word_q;
  logic [MaskWordPixels-1:0] word;
  logic                      word_single;
  logic                      word_double;
  logic                      pixel_masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      lookup_hit_q <= '0;
      read_q <= 1'b0;
      read_hit_q <= '0;
      read_word_q <= '0;
    end else begin
      lookup_q <= valid_i;
      lookup_hit_q <= hit_i;
      read_q <= lookup_q;
      read_hit_q <= lookup_hit_q;
      if (lookup_q || access_q.issued) begin
        read_word_q <= ram_rdata;
      end
    end
  end

  hsl_secded_dec #(
      .DataWidth(MaskWordPixels)
  ) u_dec (
      .data_i  (read_word_q[MaskWordPixels-1:0]),
      .check_i (read_word_q[RamWidth-1:MaskWordPixels]),
      .data_o  (word),
      .single_o(word_single),
      .double_o(word_double)
  );

  // A word with a double error masks nothing
  assign pixel_masked = !word_double && word[read_hit_q.row[3:0]];

  // Auto-mask: compare beside the SRAM read, decide beside the decode
  logic auto_masked;
  logic automask_entered;
  logic automask_full;
  logic automask_seu;

  hsl_automask u_automask (
      .clk_i          (clk_i),
      .rst_tmr_ni     (rst_tmr_ni),
      .rst_ni         (rst_ni),
      .compare_valid_i(lookup_q),
      .compare_pixel_i({lookup_hit_q.col[LocalColWidth-1:0], lookup_hit_q.row}),
      .decide_valid_i (read_q),
      .decide_pixel_i ({read_hit_q.col[LocalColWidth-1:0], read_hit_q.row}),
      .decide_passed_i(!pixel_masked),
      .last_i         (automask_last_i),
      .set_i          (automask_set_i),
      .clear_i        (automask_clear_i),
      .masked_o       (auto_masked),
      .entered_o      (automask_entered),
      .full_o         (automask_full),
      .entries_o      (automask_entries_o),
      .candidates_o   (automask_candidates_o),
      .seu_o          (automask_seu)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      masked_o <= 1'b0;
      auto_masked_o <= 1'b0;
      automask_entered_o <= 1'b0;
      automask_full_o <= 1'b0;
      hit_o <= '0;
      lookup_double_o <= 1'b0;
      single_o <= 1'b0;
      double_o <= 1'b0;
    end else begin
      valid_o <= read_q && !pixel_masked && !auto_masked;
      masked_o <= read_q && (pixel_masked || auto_masked);
      auto_masked_o <= auto_masked;
      automask_entered_o <= automask_entered;
      automask_full_o <= automask_full;
      hit_o <= read_hit_q;
      lookup_double_o <= read_q && word_double;
      single_o <= (read_q || access_q.returning) && word_single;
      double_o <= (read_q || access_q.returning) && word_double;
    end
  end

  // The fetched word is taken straight from the decoder, so it is ready as busy falls
  assign fetch_valid_o = access_q.returning;
  assign fetch_data_o = word;
  assign busy_o = access_q.pending;
  assign init_done_o = init_done;
  assign seu_o = (|tmr_mismatch) || automask_seu;

  `HSL_ASSERT_NEVER(LookupDuringInit, valid_i && !init_done, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(LookupDuringAccess, valid_i && apply, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(FetchWithLookup,
                    (access_q.issued || access_q.returning) && (lookup_q || read_q), clk_i, rst_ni)
  `HSL_ASSERT(IssuedIsPendingRead, access_q.issued |-> access_q.pending && !access_q.we, clk_i,
              rst_ni)
  `HSL_ASSERT_KNOWN(OutputKnown, {valid_o, masked_o, single_o, double_o, busy_o}, clk_i, rst_ni)

endmodule
