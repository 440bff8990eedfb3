// Boundary fragment store

module hsl_cluster_fragment_store
  import hsl_pkg::*;
#(
    parameter int unsigned Width = 1,
    parameter int unsigned NumBanks = NumSlots,
    parameter int unsigned NumFragments = NumRows,
    parameter int unsigned RecentDepth = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 write_i,
    input  logic [SlotWidth-1:0] write_tag_i,
    input  logic [ RowWidth-1:0] write_frag_i,
    input  logic [    Width-1:0] write_word_i,
    input  logic [SlotWidth-1:0] fetch_tag_i,
    input  logic [ RowWidth-1:0] fetch_frag_i,
    output logic                 recent_hit_o,
    input  logic                 fetch_i,
    input  logic                 read_i,
    input  logic                 load_i,
    input  logic                 load_recent_i,
    input  logic                 word_recent_i,
    output logic [    Width-1:0] word_o,
    output logic                 single_o,
    output logic                 double_o
);

  `include "hsl_assert.svh"

  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned FragWidth = $clog2(NumFragments);
  localparam int unsigned Depth = NumBanks * NumFragments;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned CheckWidth = secded_check_width(Width);
  localparam int unsigned CodeWidth = CheckWidth + Width;

  // Encode and store the written word
  logic [IndexWidth-1:0] addr;
  logic [CheckWidth-1:0] write_check;
  logic [ CodeWidth-1:0] read_code;
  logic [ CodeWidth-1:0] code_q;
  logic [     Width-1:0] decoded;

  assign addr = write_i ? {write_tag_i[BankWidth-1:0], write_frag_i[FragWidth-1:0]} :
                          {fetch_tag_i[BankWidth-1:0], fetch_frag_i[FragWidth-1:0]};

  hsl_secded_enc #(
      .DataWidth(Width)
  ) u_encode (
      .data_i (write_word_i),
      .check_o(write_check)
  );

  hsl_ram_sp #(
      .Depth(Depth),
      .Width(CodeWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write_i || read_i),
      .we_i   (write_i),
      .addr_i (addr),
      .wdata_i({write_check, write_word_i}),
      .rdata_o(read_code)
  );

  // Keep the last few written words in flops
  typedef struct packed {
    logic                 valid;
    logic [SlotWidth-1:0] tag;
    logic [RowWidth-1:0]  frag;
    logic [Width-1:0]     word;
  } recent_t;

  recent_t [RecentDepth-1:0] recent_q;
  logic    [      Width-1:0] recent_word;
  logic    [      Width-1:0] recent_word_q;

  always_comb begin
    recent_hit_o = 1'b0;
    recent_word  = '0;
    for (int index = RecentDepth - 1; index >= 0; index--) begin
      if (recent_q[index].valid && recent_q[index].tag == fetch_tag_i &&
          recent_q[index].frag == fetch_frag_i) begin
        recent_hit_o = 1'b1;
        recent_word  = recent_q[index].word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else if (write_i) begin
      recent_q <= {
        recent_q[RecentDepth-2:0],
        recent_t'{valid: 1'b1, tag: write_tag_i, frag: write_frag_i, word: write_word_i}
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_word_q <= '0;
    end else if (fetch_i) begin
      recent_word_q <= recent_word;
    end
  end

  // A word from the write path takes the place of the code word and skips the decoder
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      code_q <= load_recent_i ? {{CheckWidth{1'b0}}, recent_word_q} : read_code;
    end
  end

  hsl_secded_dec #(
      .DataWidth(Width)
  ) u_decode (
      .data_i  (code_q[Width-1:0]),
      .check_i (code_q[CodeWidth-1:Width]),
      .data_o  (decoded),
      .single_o(single_o),
      .double_o(double_o)
  );

  assign word_o = word_recent_i ? code_q[Width-1:0] : decoded;

  `HSL_ASSERT_NEVER(FragmentInRange, (write_i && 32'(write_frag_i) >= NumFragments) ||
                    (read_i && 32'(fetch_frag_i) >= NumFragments), clk_i, rst_ni)
  `HSL_ASSERT_NEVER(WriteWithRead, write_i && read_i, clk_i, rst_ni)
  `HSL_ASSERT_NEVER(ReadOfRecentWord, read_i && recent_hit_o, clk_i, rst_ni)
  `HSL_ASSERT_KNOWN(RequestKnown, {write_i, read_i}, clk_i, rst_ni)

endmodule
