// I2C register target

module hsl_i2c_target
  import hsl_pkg::*;
#(
    parameter logic [6:0] I2cAddress = 7'h48,
    localparam int unsigned SdaDelay = 3,
    localparam int unsigned SclSettle = 12
) (
    input  logic                    clk_i,
    input  logic [             2:0] rst_tmr_ni,
    input  logic                    rst_ni,
    input  logic                    i2c_scl_i,
    input  logic                    i2c_sda_i,
    output logic                    i2c_sda_oe_o,
    output logic [RegAddrWidth-1:0] addr_o,
    output logic                    write_o,
    output logic [RegDataWidth-1:0] wdata_o,
    output logic                    read_o,
    input  logic [RegDataWidth-1:0] rdata_i,
    output logic                    seu_o
);

  `include "hsl_assert.svh"

  localparam int unsigned ByteBits = 8;
  localparam int unsigned BitCountWidth = 4;
  localparam logic [BitCountWidth-1:0] ByteDone = BitCountWidth'(ByteBits);
  localparam int unsigned SettleWidth = $clog2(SclSettle + 1);
  localparam logic [SettleWidth-1:0] Settled = SettleWidth'(SclSettle);

  typedef enum logic [2:0] {
    StIdle,
    StReceive,
    StAckOut,
    StTransmit,
    StAckIn,
    StAckDone
  } bus_state_e;

  typedef enum logic [2:0] {
    PhaseDevice,
    PhaseRegHigh,
    PhaseRegLow,
    PhaseDataHigh,
    PhaseDataLow,
    PhaseReadHigh,
    PhaseReadLow
  } phase_e;

  typedef struct packed {
    bus_state_e               state;
    phase_e                   phase;
    logic [BitCountWidth-1:0] bit_count;
    logic [ByteBits-1:0]      shift;
    logic [ByteBits-1:0]      data_high;
    logic [RegAddrWidth-1:0]  reg_addr;
    logic                     sda_oe;
    logic                     write;
    logic                     read;
    logic [SettleWidth-1:0]   scl_high;
  } target_state_t;

  localparam target_state_t ResetState = '{
      state: StIdle,
      phase: PhaseDevice,
      scl_high: Settled,
      default: '0
  };

  logic          [         1:0] line_sync;
  logic          [SdaDelay-1:0] sda_delay_q;
  logic                         scl_level;
  logic                         scl_rise;
  logic                         scl_fall;
  logic                         sda_level;
  logic                         sda_rise;
  logic                         sda_fall;
  logic                         scl_settled;
  logic                         start;
  logic                         stop;
  logic          [ByteBits-1:0] tx_byte;
  logic          [         2:0] tx_bit;
  target_state_t                cur;
  target_state_t                next;
  logic          [         2:0] seu;

  // Synchronize both lines
  hsl_sync #(
      .Width     (2),
      .Stages    (2),
      .ResetValue(2'b11)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({i2c_scl_i, i2c_sda_i}),
      .q_o   (line_sync)
  );

  // Delay SDA behind SCL so that a data change at the SCL falling edge is never taken for START or STOP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sda_delay_q <= '1;
    end else begin
      sda_delay_q <= {sda_delay_q[SdaDelay-2:0], line_sync[0]};
    end
  end

  // Filter glitches
  hsl_i2c_filter u_scl_filter (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .line_i    (line_sync[1]),
      .level_o   (scl_level),
      .rise_o    (scl_rise),
      .fall_o    (scl_fall),
      .seu_o     (seu[0])
  );

  hsl_i2c_filter u_sda_filter (
      .clk_i     (clk_i),
      .rst_tmr_ni(rst_tmr_ni),
      .line_i    (sda_delay_q[SdaDelay-1]),
      .level_o   (sda_level),
      .rise_o    (sda_rise),
      .fall_o    (sda_fall),
      .seu_o     (seu[1])
  );

  // Take an SDA edge as START or STOP only once SCL has been high for a while. A spike just
  // after an SCL falling edge delays the filtered fall, and a controller that releases SDA at
  // that edge would otherwise look like a STOP.
  assign scl_settled = cur.scl_high == Settled;
  assign start = sda_fall && scl_level && scl_settled && !scl_fall;
  assign stop = sda_rise && scl_level && scl_settled && !scl_fall;

  // Pick the bit to send
  assign tx_byte = (cur.phase == PhaseReadHigh) ? rdata_i[RegDataWidth-1:ByteBits] :
                                                  rdata_i[ByteBits-1:0];
  assign tx_bit = 3'(ByteBits - 1) - cur.bit_count[2:0];

  // Step the bus state machine
  always_comb begin
    next       = cur;
    next.write = 1'b0;
    next.read  = 1'b0;

    // Count cycles of SCL high before the filter
    if (!line_sync[1]) begin
      next.scl_high = '0;
    end else if (!scl_settled) begin
      next.scl_high = cur.scl_high + 1'b1;
    end

    // Advance the address after a written word
    if (cur.write) begin
      next.reg_addr = cur.reg_addr + 1'b1;
    end

    if (start) begin
      next.state     = StReceive;
      next.phase     = PhaseDevice;
      next.bit_count = '0;
      next.sda_oe    = 1'b0;
    end else if (stop) begin
      next.state  = StIdle;
      next.phase  = PhaseDevice;
      next.sda_oe = 1'b0;
    end else begin
      case (cur.state)
        StReceive: begin
          if (scl_rise) begin
            next.shift     = {cur.shift[ByteBits-2:0], sda_level};
            next.bit_count = cur.bit_count + 1'b1;
          end else if (scl_fall && (cur.bit_count == ByteDone)) begin
            next.bit_count = '0;
            next.state     = StAckOut;
            next.sda_oe    = 1'b1;
            case (cur.phase)
              PhaseDevice: begin
                if (cur.shift[ByteBits-1:1] != I2cAddress) begin
                  next.state  = StIdle;
                  next.sda_oe = 1'b0;
                end else if (cur.shift[0]) begin
                  next.phase = PhaseReadHigh;
                  next.read  = 1'b1;
                end else begin
                  next.phase = PhaseRegHigh;
                end
              end
              PhaseRegHigh: begin
                next.data_high = cur.shift;
                next.phase     = PhaseRegLow;
              end
              PhaseRegLow: begin
                next.reg_addr = {cur.data_high, cur.shift};
                next.phase    = PhaseDataHigh;
              end
              PhaseDataHigh: begin
                next.data_high = cur.shift;
                next.phase     = PhaseDataLow;
              end
              PhaseDataLow: begin
                next.write = 1'b1;
                next.phase = PhaseDataHigh;
              end
              default: begin
                next.state  = StIdle;
                next.sda_oe = 1'b0;
              end
            endcase
          end
        end

        StAckOut: begin
          if (scl_fall) begin
            if (cur.phase == PhaseReadHigh) begin
              next.state  = StTransmit;
              next.sda_oe = !tx_byte[ByteBits-1];
            end else begin
              next.state  = StReceive;
              next.sda_oe = 1'b0;
            end
          end
        end

        StTransmit: begin
          if (scl_rise) begin
            next.bit_count = cur.bit_count + 1'b1;
          end else if (scl_fall) begin
            if (cur.bit_count == ByteDone) begin
              next.state     = StAckIn;
              next.sda_oe    = 1'b0;
              next.bit_count = '0;
            end else begin
              next.sda_oe = !tx_byte[tx_bit];
            end
          end
        end

        // A NACK ends the read. The word counts as read once its low byte is out
        StAckIn: begin
          if (scl_rise) begin
            if (cur.phase == PhaseReadLow) begin
              next.reg_addr = cur.reg_addr + 1'b1;
              next.phase    = PhaseReadHigh;
              next.read     = !sda_level;
            end else begin
              next.phase = PhaseReadLow;
            end
            next.state = sda_level ? StIdle : StAckDone;
          end
        end

        StAckDone: begin
          if (scl_fall) begin
            next.state  = StTransmit;
            next.sda_oe = !tx_byte[ByteBits-1];
          end
        end

        default: begin
          next.state  = StIdle;
          next.sda_oe = 1'b0;
        end
      endcase
    end
  end

  hsl_tmr_reg #(
      .Width     ($bits(target_state_t)),
      .ResetValue(ResetState)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (next),
      .q_o       (cur),
      .mismatch_o(seu[2])
  );

  assign i2c_sda_oe_o = cur.sda_oe;
  assign addr_o       = cur.reg_addr;
  assign write_o      = cur.write;
  assign wdata_o      = {cur.data_high, cur.shift};
  assign read_o       = cur.read;
  assign seu_o        = |seu;

  `HSL_ASSERT_NEVER(WriteAndRead, write_o && read_o, clk_i, rst_ni)
  `HSL_ASSERT(WritePulse, write_o |=> !write_o, clk_i, rst_ni)
  `HSL_ASSERT(ReadPulse, read_o |=> !read_o, clk_i, rst_ni)
  `HSL_ASSERT(DriveOnlyAfterFall, $rose(i2c_sda_oe_o) |-> $past(scl_fall), clk_i, rst_ni)
  `HSL_ASSERT(ReleaseOnFallOrBusEvent, $fell(i2c_sda_oe_o) |-> $past(scl_fall || start || stop),
              clk_i, rst_ni)
  `HSL_ASSERT(BitCountInRange, cur.bit_count <= ByteDone, clk_i, rst_ni)
  `HSL_ASSERT_INIT(SdaDelayAtLeastTwo, SdaDelay >= 2)

endmodule
