// Triplicated reset synchronizer

module hsl_reset_sync (
  input  logic       clk_i,
  input  logic       rst_ni,
  output logic [2:0] rst_tmr_no,
  output logic       rst_no
);

  `include "hsl_assert.svh"

  localparam int unsigned Stages = 2;

  (* keep *) logic [Stages-1:0] chain0_q;
  (* keep *) logic [Stages-1:0] chain1_q;
  (* keep *) logic [Stages-1:0] chain2_q;

  // Assert asynchronously, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain0_q <= '0;
    end else begin
      chain0_q <= {chain0_q[Stages-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain1_q <= '0;
    end else begin
      chain1_q <= {chain1_q[Stages-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain2_q <= '0;
    end else begin
      chain2_q <= {chain2_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_tmr_no = {chain2_q[Stages-1], chain1_q[Stages-1], chain0_q[Stages-1]};

  // Reset the untriplicated logic from the majority, so one upset in a chain resets nothing
  assign rst_no = (rst_tmr_no[0] & rst_tmr_no[1]) | (rst_tmr_no[1] & rst_tmr_no[2]) |
                  (rst_tmr_no[0] & rst_tmr_no[2]);

endmodule
