// First stub after a window end

module hsl_first_stub_monitor
  import hsl_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 slot_last_i,
    input logic [SlotWidth-1:0] slot_index_i,
    input logic                 stub_valid_i,
    input logic [SlotWidth-1:0] frame_slot_i
);

  longint unsigned cycle;
  longint unsigned window_end[NumSlots];
  bit              waiting   [NumSlots];
  longint unsigned earliest;
  int unsigned     crossings;

  initial begin
    cycle = 0;
    earliest = '1;
    crossings = 0;
    foreach (waiting[slot]) waiting[slot] = 1'b0;
  end

  // Time each crossing from the last cycle of its window to its first stub on the framer input
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      foreach (waiting[slot]) waiting[slot] <= 1'b0;
    end else begin
      if (stub_valid_i && waiting[frame_slot_i]) begin
        waiting[frame_slot_i] <= 1'b0;
        crossings <= crossings + 1;
        if (cycle - window_end[frame_slot_i] < earliest) begin
          earliest <= cycle - window_end[frame_slot_i];
        end
      end
      if (slot_last_i) begin
        window_end[slot_index_i] <= cycle;
        waiting[slot_index_i] <= 1'b1;
      end
    end
  end

  final begin
    if (crossings == 0) begin
      $display("first stub: no crossing offered a stub");
    end else begin
      $display(
          "first stub: earliest %0d cycles after the last cycle of its window, over %0d crossings",
          earliest, crossings);
    end
  end

endmodule

bind hsl_framer hsl_first_stub_monitor u_first_stub_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_last_i (slot_i.last),
    .slot_index_i(slot_i.index),
    .stub_valid_i(stub_valid_i),
    .frame_slot_i(seq_q.slot)
);
