// Timer duration decode

`include "bsr_defs.vh"

module bsr_timer_code (
    input  wire [           1:0] s_kind,
    input  wire [           4:0] s_code,
    output reg  [           1:0] m_kind,
    output reg  [`BSR_TICK_W-1:0] m_ticks
);

  // Longest ACK timeout exponent the wheel can hold: 4 x 2^13 ticks
  localparam [4:0] ACK_CODE_MAX = 5'd13;

  // RNR timer codes in 1.024 us ticks, rounded up. The InfiniBand RNR NAK
  // timer field runs from 0.01 ms to 491.52 ms, with code 0 meaning 655.36 ms.
  // Codes past 61.44 ms are clamped to the wheel's longest timeout.
  function [`BSR_TICK_W-1:0] rnr_ticks;
    input [4:0] code;
    begin
      case (code)
        5'd1: rnr_ticks = 16'd10;
        5'd2: rnr_ticks = 16'd20;
        5'd3: rnr_ticks = 16'd30;
        5'd4: rnr_ticks = 16'd40;
        5'd5: rnr_ticks = 16'd59;
        5'd6: rnr_ticks = 16'd79;
        5'd7: rnr_ticks = 16'd118;
        5'd8: rnr_ticks = 16'd157;
        5'd9: rnr_ticks = 16'd235;
        5'd10: rnr_ticks = 16'd313;
        5'd11: rnr_ticks = 16'd469;
        5'd12: rnr_ticks = 16'd625;
        5'd13: rnr_ticks = 16'd938;
        5'd14: rnr_ticks = 16'd1250;
        5'd15: rnr_ticks = 16'd1875;
        5'd16: rnr_ticks = 16'd2500;
        5'd17: rnr_ticks = 16'd3750;
        5'd18: rnr_ticks = 16'd5000;
        5'd19: rnr_ticks = 16'd7500;
        5'd20: rnr_ticks = 16'd10000;
        5'd21: rnr_ticks = 16'd15000;
        5'd22: rnr_ticks = 16'd20000;
        5'd23: rnr_ticks = 16'd30000;
        5'd24: rnr_ticks = 16'd40000;
        5'd25: rnr_ticks = 16'd60000;
        default: rnr_ticks = 16'd65535;
      endcase
    end
  endfunction

  // Decode the duration
  always @(*) begin
    m_kind  = s_kind;
    m_ticks = 16'd1;
    case (s_kind)
      `BSR_TMR_ACK: begin
        // An ACK timeout exponent of zero disables the timer.
        if (s_code == 5'd0) begin
          m_kind = `BSR_TMR_IDLE;
        end else if (s_code > ACK_CODE_MAX) begin
          m_ticks = 16'd4 << ACK_CODE_MAX;
        end else begin
          m_ticks = 16'd4 << s_code;
        end
      end
      `BSR_TMR_RNR: begin
        m_ticks = rnr_ticks(s_code);
      end
      default: begin
        m_ticks = 16'd1;
      end
    endcase
  end

endmodule
