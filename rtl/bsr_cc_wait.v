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

  reg [23:0] d1_reg;
  reg [23:0] r1_reg;

  reg [23:0] d2_reg;
  reg [23:0] r2_reg;
  reg [4:0] lead2_reg;

  reg [23:0] d3_reg;
  reg [7:0] index3_reg;
  reg [5:0] sh3_reg;

  reg [23:0] d4_reg;
  reg [23:0] recip4_reg;
  reg [5:0] sh4_reg;

  reg [31:0] p00_5_reg;
  reg [23:0] p01_5_reg;
  reg [23:0] p10_5_reg;
  reg [15:0] p11_5_reg;
  reg [5:0] sh5_reg;

  reg [31:0] p00_6_reg;
  reg [24:0] mid6_reg;
  reg [15:0] p11_6_reg;
  reg [5:0] sh6_reg;

  reg [15:0] low7_reg;
  reg [16:0] lo7_reg;
  reg [16:0] hi7_reg;
  reg [5:0] sh7_reg;

  reg [47:0] prod8_reg;
  reg [5:0] sh8_reg;

  reg [47:0] coarse9_reg;
  reg sticky9_reg;
  reg [2:0] fine9_reg;

  reg [32:0] quot10_reg;
  reg sticky10_reg;

  reg [15:0] wait_reg;

  wire [23:0] recip3;

  // stage 1: leading one of the rate
  reg [4:0] lead1;
  always @(*) begin
    lead1 = 5'd0;
    for (lead_k = 0; lead_k < 24; lead_k = lead_k + 1) begin
      if (r1_reg[lead_k]) begin
        lead1 = lead_k[4:0];
      end
    end
  end

  // stage 2: the eight bits below the leading one index the table
  wire [23:0] norm2 = r2_reg << (5'd23 - lead2_reg);
  wire [5:0] sh2 = SCALE_SHIFT + {1'b0, lead2_reg};

  // stage 3: reciprocal
  bsr_cc_recip u_recip (
      .index(index3_reg),
      .value(recip3)
  );

  // stage 4: partial products of deficit and reciprocal
  wire [31:0] p00_4 = d4_reg[15:0] * recip4_reg[15:0];
  wire [23:0] p01_4 = d4_reg[15:0] * recip4_reg[23:16];
  wire [23:0] p10_4 = d4_reg[23:16] * recip4_reg[15:0];
  wire [15:0] p11_4 = d4_reg[23:16] * recip4_reg[23:16];

  // stage 5: middle column
  wire [24:0] mid5 = {1'b0, p01_5_reg} + {1'b0, p10_5_reg};

  // stage 6: low and high columns
  wire [16:0] lo6 = {1'b0, p00_6_reg[31:16]} + {1'b0, mid6_reg[15:0]};
  wire [16:0] hi6 = {1'b0, p11_6_reg} + {8'd0, mid6_reg[24:16]};

  // stage 7: carry into the high column
  wire [16:0] top7 = hi7_reg + {16'd0, lo7_reg[16]};
  wire [47:0] prod7 = {top7[15:0], lo7_reg[15:0], low7_reg};

  // stage 8: shift by whole bytes, keep whether anything was shifted out
  wire [5:0] coarse_sh8 = {sh8_reg[5:3], 3'd0};
  wire [47:0] coarse8 = prod8_reg >> coarse_sh8;
  wire [47:0] coarse_mask8 = ~({48{1'b1}} << coarse_sh8);
  wire sticky8 = |(prod8_reg & coarse_mask8);

  // stage 9: shift by the remaining bits
  wire [47:0] fine9 = coarse9_reg >> fine9_reg;
  wire [47:0] fine_mask9 = ~({48{1'b1}} << fine9_reg);
  wire sticky9 = sticky9_reg || |(coarse9_reg & fine_mask9);

  // stage 10: round up and saturate
  wire sat10 = (quot10_reg[32:16] != 17'd0) || ((quot10_reg[15:0] == WAIT_MAX) && sticky10_reg);
  wire [15:0] wait10 = sat10 ? WAIT_MAX : quot10_reg[15:0] + {15'd0, sticky10_reg};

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

    d1_reg <= s_deficit;
    r1_reg <= s_rate;

    d2_reg <= d1_reg;
    r2_reg <= r1_reg;
    lead2_reg <= lead1;

    d3_reg <= d2_reg;
    index3_reg <= norm2[22:15];
    sh3_reg <= sh2;

    d4_reg <= d3_reg;
    recip4_reg <= recip3;
    sh4_reg <= sh3_reg;

    p00_5_reg <= p00_4;
    p01_5_reg <= p01_4;
    p10_5_reg <= p10_4;
    p11_5_reg <= p11_4;
    sh5_reg <= sh4_reg;

    p00_6_reg <= p00_5_reg;
    mid6_reg <= mid5;
    p11_6_reg <= p11_5_reg;
    sh6_reg <= sh5_reg;

    low7_reg <= p00_6_reg[15:0];
    lo7_reg <= lo6;
    hi7_reg <= hi6;
    sh7_reg <= sh6_reg;

    prod8_reg <= prod7;
    sh8_reg <= sh7_reg;

    coarse9_reg <= coarse8;
    sticky9_reg <= sticky8;
    fine9_reg <= sh8_reg[2:0];

    quot10_reg <= fine9[32:0];
    sticky10_reg <= sticky9;

    wait_reg <= wait10;
  end

  assign m_valid = valid_reg[STAGES];
  assign m_wait  = wait_reg;
  assign m_rate  = rate_reg[STAGES];

  // The product is below 2^48 and the shift at least 15, so the quotient
  // fits 33 bits and the high column never carries past bit 15.
  wire unused_ok = &{1'b0, fine9[47:33], top7[16], norm2[23], norm2[14:0], 1'b0};

endmodule
