// Congestion reaction point, pacing wait

module bsr_cc_wait (
    input wire clk,
    input wire rst,

    input wire s_valid,
    input wire [23:0] s_deficit,
    input wire [23:0] s_rate,

    output wire m_valid,
    output wire [15:0] m_wait,
    output wire [23:0] m_rate
);

  localparam STAGES = 11;
  localparam [5:0] SCALE_SHIFT = 6'd15;
  localparam [15:0] WAIT_MAX = 16'hFFFF;

  integer lead_k;
  integer valid_k;
  integer rate_k;

  reg [STAGES:1] valid_reg;
  reg [23:0] rate_reg[1:STAGES];

  reg [23:0] deficit1_reg;
  reg [23:0] rate1_reg;

  reg [23:0] deficit2_reg;
  reg [23:0] rate2_reg;
  reg [4:0] lead2_reg;

  reg [23:0] deficit3_reg;
  reg [7:0] index3_reg;
  reg [5:0] shift3_reg;

  reg [23:0] deficit4_reg;
  reg [23:0] recip4_reg;
  reg [5:0] shift4_reg;

  reg [31:0] p00_5_reg;
  reg [23:0] p01_5_reg;
  reg [23:0] p10_5_reg;
  reg [15:0] p11_5_reg;
  reg [5:0] shift5_reg;

  reg [31:0] p00_6_reg;
  reg [24:0] mid_column6_reg;
  reg [15:0] p11_6_reg;
  reg [5:0] shift6_reg;

  reg [15:0] low_bits7_reg;
  reg [16:0] low_column7_reg;
  reg [16:0] high_column7_reg;
  reg [5:0] shift7_reg;

  reg [47:0] prod8_reg;
  reg [5:0] shift8_reg;

  reg [47:0] coarse9_reg;
  reg sticky9_reg;
  reg [2:0] fine9_reg;

  reg [32:0] quotient10_reg;
  reg sticky10_reg;

  reg [15:0] wait_reg;

  wire [23:0] recip3;

  // stage 1: leading one of the rate
  reg [4:0] lead1;
  always @(*) begin
    lead1 = 5'd0;
    for (lead_k = 0; lead_k < 24; lead_k = lead_k + 1) begin
      if (rate1_reg[lead_k]) begin
        lead1 = lead_k[4:0];
      end
    end
  end

  // stage 2: the eight bits below the leading one index the table
  wire [23:0] normalized2 = rate2_reg << (5'd23 - lead2_reg);
  wire [ 5:0] shift2 = SCALE_SHIFT + {1'b0, lead2_reg};

  // stage 3: reciprocal
  bsr_cc_recip u_recip (
      .index(index3_reg),
      .value(recip3)
  );

  // stage 4: partial products of deficit and reciprocal
  wire [31:0] p00_4 = deficit4_reg[15:0] * recip4_reg[15:0];
  wire [23:0] p01_4 = deficit4_reg[15:0] * recip4_reg[23:16];
  wire [23:0] p10_4 = deficit4_reg[23:16] * recip4_reg[15:0];
  wire [15:0] p11_4 = deficit4_reg[23:16] * recip4_reg[23:16];

  // stage 5: middle column
  wire [24:0] mid_column5 = {1'b0, p01_5_reg} + {1'b0, p10_5_reg};

  // stage 6: low and high columns
  wire [16:0] low_column6 = {1'b0, p00_6_reg[31:16]} + {1'b0, mid_column6_reg[15:0]};
  wire [16:0] high_column6 = {1'b0, p11_6_reg} + {8'd0, mid_column6_reg[24:16]};

  // stage 7: carry into the high column
  wire [16:0] top_column7 = high_column7_reg + {16'd0, low_column7_reg[16]};
  wire [47:0] prod7 = {top_column7[15:0], low_column7_reg[15:0], low_bits7_reg};

  // stage 8: shift by whole bytes, keep whether anything was shifted out
  wire [5:0] coarse_shift8 = {shift8_reg[5:3], 3'd0};
  wire [47:0] coarse8 = prod8_reg >> coarse_shift8;
  wire [47:0] coarse_mask8 = ~({48{1'b1}} << coarse_shift8);
  wire sticky8 = |(prod8_reg & coarse_mask8);

  // stage 9: shift by the remaining bits
  wire [47:0] fine9 = coarse9_reg >> fine9_reg;
  wire [47:0] fine_mask9 = ~({48{1'b1}} << fine9_reg);
  wire sticky9 = sticky9_reg || |(coarse9_reg & fine_mask9);

  // stage 10: round up and saturate
  wire sat10 = (quotient10_reg[32:16] != 17'd0) || ((quotient10_reg[15:0] == WAIT_MAX) && sticky10_reg);
  wire [15:0] wait10 = sat10 ? WAIT_MAX : quotient10_reg[15:0] + {15'd0, sticky10_reg};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg[1] <= s_valid;
      for (valid_k = 2; valid_k <= STAGES; valid_k = valid_k + 1) begin
        valid_reg[valid_k] <= valid_reg[valid_k-1];
      end
    end
  end

  always @(posedge clk) begin
    rate_reg[1] <= s_rate;
    for (rate_k = 2; rate_k <= STAGES; rate_k = rate_k + 1) begin
      rate_reg[rate_k] <= rate_reg[rate_k-1];
    end

    deficit1_reg <= s_deficit;
    rate1_reg <= s_rate;

    deficit2_reg <= deficit1_reg;
    rate2_reg <= rate1_reg;
    lead2_reg <= lead1;

    deficit3_reg <= deficit2_reg;
    index3_reg <= normalized2[22:15];
    shift3_reg <= shift2;

    deficit4_reg <= deficit3_reg;
    recip4_reg <= recip3;
    shift4_reg <= shift3_reg;

    p00_5_reg <= p00_4;
    p01_5_reg <= p01_4;
    p10_5_reg <= p10_4;
    p11_5_reg <= p11_4;
    shift5_reg <= shift4_reg;

    p00_6_reg <= p00_5_reg;
    mid_column6_reg <= mid_column5;
    p11_6_reg <= p11_5_reg;
    shift6_reg <= shift5_reg;

    low_bits7_reg <= p00_6_reg[15:0];
    low_column7_reg <= low_column6;
    high_column7_reg <= high_column6;
    shift7_reg <= shift6_reg;

    prod8_reg <= prod7;
    shift8_reg <= shift7_reg;

    coarse9_reg <= coarse8;
    sticky9_reg <= sticky8;
    fine9_reg <= shift8_reg[2:0];

    quotient10_reg <= fine9[32:0];
    sticky10_reg <= sticky9;

    wait_reg <= wait10;
  end

  assign m_valid = valid_reg[STAGES];
  assign m_wait  = wait_reg;
  assign m_rate  = rate_reg[STAGES];

  // The product is below 2^48 and the shift at least 15, so the quotient
  // fits 33 bits and the high column never carries past bit 15.
  wire unused_ok = &{1'b0, fine9[47:33], top_column7[16], normalized2[23], normalized2[14:0], 1'b0};

endmodule
