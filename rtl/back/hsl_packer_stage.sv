// Stub packer behind its input slice

module hsl_packer_stage
  import hsl_pkg::*;
#(
    parameter int unsigned BufferStubs = StubBufferStubs
) (
    input  logic                              clk_i,
    input  logic        [           2:0]      rst_tmr_ni,
    input  logic                              rst_ni,
    input  cfg_back_t   [  NumSlots-1:0]      cfg_back_i,
    input  front_slot_t                       slot_i,
    input  logic        [NumRegions-1:0][1:0] stub_valid_i,
    input  stub_t       [NumRegions-1:0][1:0] stub_i,
    output logic        [NumRegions-1:0]      stub_ready_o,
    input  logic                              end_valid_i,
    input  back_stats_t                       end_i,
    output logic                              end_ready_o,
    output logic                              out_valid_o,
    output stub_t                             out_stub_o,
    input  logic                              out_ready_i,
    output logic                              out_end_valid_o,
    output back_stats_t                       out_end_o,
    input  logic                              out_end_ready_i,
    output logic        [           1:0]      buffer_single_o,
    output logic        [           1:0]      buffer_double_o,
    output logic                              seu_o
);

  `include "hsl_assert.svh"

  logic        [NumRegions-1:0][1:0] slice_valid;
  stub_t       [NumRegions-1:0][1:0] slice_stub;
  logic        [NumRegions-1:0]      slice_ready;
  logic                              slice_end_valid;
  back_stats_t                       slice_end;
  logic                              slice_end_ready;
  logic        [           1:0]      mismatch;

  // The packer picks lanes from the offered stubs in the cycle they are offered, so the slice
  // keeps that choice off the ports
  hsl_stub_slice u_slice (
      .clk_i       (clk_i),
      .rst_tmr_ni  (rst_tmr_ni),
      .rst_ni      (rst_ni),
      .stub_valid_i(stub_valid_i),
      .stub_i      (stub_i),
      .stub_ready_o(stub_ready_o),
      .end_valid_i (end_valid_i),
      .end_i       (end_i),
      .end_ready_o (end_ready_o),
      .stub_valid_o(slice_valid),
      .stub_o      (slice_stub),
      .stub_ready_i(slice_ready),
      .end_valid_o (slice_end_valid),
      .end_o       (slice_end),
      .end_ready_i (slice_end_ready),
      .seu_o       (mismatch[0])
  );

  hsl_packer #(
      .BufferStubs(BufferStubs)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_tmr_ni     (rst_tmr_ni),
      .rst_ni         (rst_ni),
      .cfg_back_i     (cfg_back_i),
      .slot_i         (slot_i),
      .stub_valid_i   (slice_valid),
      .stub_i         (slice_stub),
      .stub_ready_o   (slice_ready),
      .end_valid_i    (slice_end_valid),
      .end_i          (slice_end),
      .end_ready_o    (slice_end_ready),
      .out_valid_o    (out_valid_o),
      .out_stub_o     (out_stub_o),
      .out_ready_i    (out_ready_i),
      .out_end_valid_o(out_end_valid_o),
      .out_end_o      (out_end_o),
      .out_end_ready_i(out_end_ready_i),
      .buffer_single_o(buffer_single_o),
      .buffer_double_o(buffer_double_o),
      .seu_o          (mismatch[1])
  );

  // Register the mismatch flag
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= |mismatch;
    end
  end

  assign seu_o = seu_q;

  `HSL_ASSERT_KNOWN(ReadyKnown, {stub_ready_o, end_ready_o}, clk_i, rst_ni)

endmodule
