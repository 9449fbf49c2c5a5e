// Congestion reaction point, rate pipeline

`include "bsr_defs.vh"

module bsr_cc_rate #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter RP_W = 155
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_line_rate,
    input wire [23:0] cfg_min_rate,
    input wire [3:0] cfg_gain_shift,
    input wire [3:0] cfg_alpha_log,
    input wire [3:0] cfg_period_log,
    input wire [4:0] cfg_byte_log,
    input wire [23:0] cfg_ai,
    input wire [23:0] cfg_hai,
    input wire [7:0] cfg_fast_steps,
    input wire [23:0] cfg_bucket,

    input wire s_valid,
    input wire [1:0] s_kind,
    input wire s_apply,
    input wire [`BSR_SLOT_W-1:0] s_slot,
    input wire [`BSR_TICK_W-1:0] s_tick,
    input wire [23:0] s_bytes,
    input wire [`BSR_HANDLE_W-1:0] s_handle,
    input wire [RP_W-1:0] s_fill,

    input wire [`BSR_SLOT_W-1:0] probe_a_slot,
    output wire probe_a_busy,
    input wire [`BSR_SLOT_W-1:0] probe_b_slot,
    output wire probe_b_busy,
    input wire [`BSR_SLOT_W-1:0] probe_c_slot,
    output wire probe_c_busy,

    output wire m_wb_valid,
    output wire [RP_W-1:0] m_wb_data,

    output wire m_query_valid,
    output wire [23:0] m_query_deficit,
    output wire [23:0] m_query_rate,

    output wire m_cnp_valid,
    output wire [`BSR_SLOT_W-1:0] m_cnp_slot,
    output wire [`BSR_HANDLE_W-1:0] m_cnp_handle
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam LAST = 17;

  // item kinds
  localparam [1:0] K_QUERY = 2'd0;
  localparam [1:0] K_CNP = 2'd1;
  localparam [1:0] K_FILL = 2'd2;
  localparam [1:0] K_WB = 2'd3;

  // slice fields
  localparam RS_ACTIVE = 0;
  localparam RS_SEEN = 1;
  localparam RS_RC0 = 2;
  localparam RS_RT0 = 26;
  localparam RS_ALPHA = 50;
  localparam RS_TCUT = 66;
  localparam RS_BYTES = 82;
  localparam RS_TOKENS = 114;
  localparam RS_TQ = 139;
  localparam TOKEN_W = 25;

  // carried item fields
  localparam B_KIND = 0;
  localparam B_APPLY = 2;
  localparam B_SLOT = 3;
  localparam B_TICK = B_SLOT + `BSR_SLOT_W;
  localparam B_BYTES = B_TICK + `BSR_TICK_W;
  localparam B_HANDLE = B_BYTES + 24;
  localparam B_SLICE = B_HANDLE + `BSR_HANDLE_W;
  localparam B_W = B_SLICE + RP_W;

  localparam [15:0] ALPHA_ONE = 16'hFFFF;
  localparam [24:0] SAT25 = 25'h1FF_FFFF;
  localparam [23:0] DEFICIT_MAX = 24'hFF_FFFF;
  localparam [TOKEN_W-1:0] TOKENS_MIN = 25'h100_0001;

  integer probe_k;
  integer valid_k;
  integer line_k;

  reg [LAST:1] valid_reg;
  reg [B_W-1:0] line_reg[1:LAST];

  wire [RP_W-1:0] rd_data;

  // stage values, named by the stage that reads them
  reg [15:0] e2_reg;
  reg [15:0] el2_reg;
  reg [32:0] bsum2_reg;
  reg [23:0] gap2_reg;

  reg [7:0] tt3_reg;
  reg [4:0] ash3_reg;
  reg [15:0] el3_reg;
  reg [23:0] gap3_reg;

  reg [7:0] tt4_reg;
  reg [7:0] tb4_reg;
  reg [15:0] alpha4_reg;
  reg [15:0] el4_reg;
  reg [23:0] gap4_reg;

  reg [8:0] n5_reg;
  reg [7:0] mn5_reg;
  reg [15:0] alpha5_reg;
  reg [15:0] inc5_reg;
  reg [15:0] el5_reg;
  reg [23:0] gap5_reg;

  reg [8:0] p6_reg;
  reg [7:0] h6_reg;
  reg [4:0] nsh6_reg;
  reg [15:0] alpha6_reg;
  reg [15:0] anew6_reg;
  reg [15:0] el6_reg;
  reg [23:0] gap6_reg;

  reg [24:0] ai_lo7_reg;
  reg [16:0] ai_hi7_reg;
  reg [23:0] hai_lo7_reg;
  reg [15:0] hai_hi7_reg;
  reg [23:0] gsh7_reg;
  reg [15:0] alpha7_reg;
  reg [15:0] anew7_reg;
  reg [15:0] el7_reg;

  reg [33:0] up_ai8_reg;
  reg [32:0] up_hai8_reg;
  reg [23:0] gsh8_reg;
  reg [15:0] alpha8_reg;
  reg [15:0] anew8_reg;
  reg [15:0] el8_reg;

  reg [25:0] up9_reg;
  reg [23:0] gsh9_reg;
  reg [15:0] alpha9_reg;
  reg [15:0] anew9_reg;
  reg [15:0] el9_reg;

  reg [26:0] rtraw10_reg;
  reg [23:0] gsh10_reg;
  reg [15:0] alpha10_reg;
  reg [15:0] anew10_reg;
  reg [15:0] el10_reg;

  reg [26:0] rcr11_reg;
  reg [15:0] alpha11_reg;
  reg [15:0] anew11_reg;
  reg [15:0] el11_reg;

  reg [23:0] rc12_reg;
  reg [15:0] alpha12_reg;
  reg [15:0] anew12_reg;
  reg [15:0] el12_reg;

  reg [31:0] plo13_reg;
  reg [23:0] phi13_reg;
  reg [23:0] rc13_reg;
  reg atline13_reg;
  reg [15:0] anew13_reg;

  reg [39:0] prod14_reg;
  reg [23:0] rc14_reg;
  reg atline14_reg;
  reg [15:0] anew14_reg;

  reg [26:0] craw15_reg;
  reg [23:0] cut15_reg;
  reg [23:0] rc15_reg;
  reg atline15_reg;
  reg [15:0] anew15_reg;

  reg [26:0] credit16_reg;
  reg [23:0] rcn16_reg;
  reg [23:0] rc16_reg;
  reg atline16_reg;
  reg [15:0] anew16_reg;

  reg [26:0] tok17_reg;
  reg [26:0] def17_reg;
  reg [23:0] rtn17_reg;
  reg [23:0] rcn17_reg;
  reg [23:0] rc17_reg;
  reg atline17_reg;
  reg [15:0] anew17_reg;

  // pack the entering item
  wire [RP_W-1:0] in_slice = (s_kind == K_FILL) ? s_fill : {RP_W{1'b0}};
  wire [B_W-1:0] in_item = {in_slice, s_handle, s_bytes, s_tick, s_slot, s_apply, s_kind};

  // slot interlock over every stage
  reg busy_a;
  reg busy_b;
  reg busy_c;
  always @(*) begin
    busy_a = 1'b0;
    busy_b = 1'b0;
    busy_c = 1'b0;
    for (probe_k = 1; probe_k <= LAST; probe_k = probe_k + 1) begin
      if (valid_reg[probe_k] && (line_reg[probe_k][B_SLOT+:`BSR_SLOT_W] == probe_a_slot)) begin
        busy_a = 1'b1;
      end
      if (valid_reg[probe_k] && (line_reg[probe_k][B_SLOT+:`BSR_SLOT_W] == probe_b_slot)) begin
        busy_b = 1'b1;
      end
      if (valid_reg[probe_k] && (line_reg[probe_k][B_SLOT+:`BSR_SLOT_W] == probe_c_slot)) begin
        busy_c = 1'b1;
      end
    end
  end

  assign probe_a_busy = busy_a;
  assign probe_b_busy = busy_b;
  assign probe_c_busy = busy_c;

  // stage 1: take the slice from the RAM or the fill
  wire [B_W-1:0] it1 = line_reg[1];
  wire [1:0] kind1 = it1[B_KIND+:2];
  wire [`BSR_TICK_W-1:0] tick1 = it1[B_TICK+:`BSR_TICK_W];
  wire [RP_W-1:0] slice1 = (kind1 == K_FILL) ? it1[B_SLICE+:RP_W] : rd_data;
  wire add1 = (kind1 == K_QUERY) && it1[B_APPLY] && slice1[RS_ACTIVE];
  wire [23:0] add_bytes1 = add1 ? it1[B_BYTES+:24] : 24'd0;
  wire [B_W-1:0] out1 = {slice1, it1[B_SLICE-1:0]};

  // stage 2: saturate the byte count, count timer steps and alpha halvings
  wire [B_W-1:0] it2 = line_reg[2];
  wire [31:0] bytes2 = bsum2_reg[32] ? 32'hFFFF_FFFF : bsum2_reg[31:0];
  wire [15:0] tsteps2 = e2_reg >> cfg_period_log;
  wire [15:0] halves2 = e2_reg >> cfg_alpha_log;
  wire [7:0] tt2 = (tsteps2[15:8] != 8'd0) ? 8'hFF : tsteps2[7:0];
  wire [4:0] ash2 = (halves2 > 16'd16) ? 5'd16 : halves2[4:0];
  reg [B_W-1:0] out2;
  always @(*) begin
    out2 = it2;
    out2[B_SLICE+RS_BYTES+:32] = bytes2;
  end

  // stage 3: count byte steps, decay alpha
  wire [31:0] bytes3 = line_reg[3][B_SLICE+RS_BYTES+:32];
  wire seen3 = line_reg[3][B_SLICE+RS_SEEN];
  wire [15:0] alpha_cut3 = line_reg[3][B_SLICE+RS_ALPHA+:16];
  wire [31:0] bsteps3 = bytes3 >> cfg_byte_log;
  wire [7:0] tb3 = (bsteps3[31:8] != 24'd0) ? 8'hFF : bsteps3[7:0];
  wire [15:0] alpha3 = seen3 ? (alpha_cut3 >> ash3_reg) : ALPHA_ONE;

  // stage 4: total and common steps, alpha gain
  wire [8:0] n4 = {1'b0, tt4_reg} + {1'b0, tb4_reg};
  wire [7:0] mn4 = (tt4_reg < tb4_reg) ? tt4_reg : tb4_reg;
  wire [15:0] inc4 = (~alpha4_reg) >> cfg_gain_shift;

  // stage 5: steps past fast recovery, alpha after a cut
  wire [8:0] p5 = (n5_reg > {1'b0, cfg_fast_steps}) ? n5_reg - {1'b0, cfg_fast_steps} : 9'd0;
  wire [7:0] h5 = (mn5_reg > cfg_fast_steps) ? mn5_reg - cfg_fast_steps : 8'd0;
  wire [4:0] nsh5 = (n5_reg > 9'd31) ? 5'd31 : n5_reg[4:0];
  wire [15:0] anew5 = alpha5_reg + inc5_reg;

  // stage 6: increase products, remaining gap
  wire [24:0] ai_lo6 = cfg_ai[15:0] * p6_reg;
  wire [16:0] ai_hi6 = cfg_ai[23:16] * p6_reg;
  wire [23:0] hai_lo6 = cfg_hai[15:0] * h6_reg;
  wire [15:0] hai_hi6 = cfg_hai[23:16] * h6_reg;
  wire [23:0] gsh6 = gap6_reg >> nsh6_reg;

  // stage 7: sum the partial products
  wire [33:0] up_ai7 = {9'd0, ai_lo7_reg} + {1'b0, ai_hi7_reg, 16'd0};
  wire [32:0] up_hai7 = {9'd0, hai_lo7_reg} + {1'b0, hai_hi7_reg, 16'd0};

  // stage 8: total increase
  wire [24:0] up_ai_sat8 = (up_ai8_reg[33:25] != 9'd0) ? SAT25 : up_ai8_reg[24:0];
  wire [24:0] up_hai_sat8 = (up_hai8_reg[32:25] != 8'd0) ? SAT25 : up_hai8_reg[24:0];
  wire [25:0] up8 = {1'b0, up_ai_sat8} + {1'b0, up_hai_sat8};

  // stage 9: raw target
  wire [23:0] rt0_9 = line_reg[9][B_SLICE+RS_RT0+:24];
  wire [26:0] rtraw9 = {3'd0, rt0_9} + {1'b0, up9_reg};

  // stage 10: raw current rate
  wire [26:0] rcr10 = rtraw10_reg - {3'd0, gsh10_reg};

  // stage 11: limit to the line rate
  wire active11 = line_reg[11][B_SLICE+RS_ACTIVE];
  wire over11 = rcr11_reg > {3'd0, cfg_line_rate};
  wire [23:0] rc11 = (!active11 || over11) ? cfg_line_rate : rcr11_reg[23:0];

  // stage 12: rate times alpha for a cut, or times elapsed ticks for the bucket
  wire [1:0] kind12 = line_reg[12][B_KIND+:2];
  wire [15:0] mb12 = (kind12 == K_CNP) ? alpha12_reg : el12_reg;
  wire [31:0] plo12 = rc12_reg[15:0] * mb12;
  wire [23:0] phi12 = rc12_reg[23:16] * mb12;
  wire atline12 = rc12_reg == cfg_line_rate;

  // stage 13: sum the product
  wire [24:0] prod_hi13 = {1'b0, phi13_reg} + {9'd0, plo13_reg[31:16]};
  wire [39:0] prod13 = {prod_hi13[23:0], plo13_reg[15:0]};

  // stage 14: refill the bucket, cut the rate
  wire [TOKEN_W-1:0] tokens14 = line_reg[14][B_SLICE+RS_TOKENS+:TOKEN_W];
  wire [24:0] refill14 = (prod14_reg[39:33] != 7'd0) ? SAT25 : prod14_reg[32:8];
  wire [26:0] craw14 = {{2{tokens14[TOKEN_W-1]}}, tokens14} + {2'd0, refill14};
  wire [23:0] cut14 = rc14_reg - prod14_reg[39:17];

  // stage 15: cap the credit, floor the cut rate
  wire credit_over15 = !craw15_reg[26] && (craw15_reg[25:0] > {2'd0, cfg_bucket});
  wire [26:0] credit15 = credit_over15 ? {3'd0, cfg_bucket} : craw15_reg;
  wire [23:0] floor15 = (cut15_reg < cfg_min_rate) ? cfg_min_rate : cut15_reg;
  wire [23:0] rcn15 = (floor15 == 24'd0) ? 24'd1 : floor15;

  // stage 16: spend the burst, new target
  wire [26:0] burst16 = {3'd0, line_reg[16][B_BYTES+:24]};
  wire [26:0] tok16 = credit16_reg - burst16;
  wire [26:0] def16 = burst16 - credit16_reg;
  wire [23:0] rtn16 = (rc16_reg > rcn16_reg) ? rc16_reg : rcn16_reg;

  // stage 17: new slice and results
  wire [B_W-1:0] it17 = line_reg[17];
  wire [1:0] kind17 = it17[B_KIND+:2];
  wire apply17 = it17[B_APPLY];
  wire [`BSR_TICK_W-1:0] tick17 = it17[B_TICK+:`BSR_TICK_W];
  wire [RP_W-1:0] slice17 = it17[B_SLICE+:RP_W];
  wire active17 = slice17[RS_ACTIVE];
  wire pace17 = (kind17 == K_QUERY) && apply17 && active17 && !atline17_reg;
  wire owe17 = !def17_reg[26] && (def17_reg != 27'd0);
  wire over17 = !def17_reg[26] && (def17_reg[25:24] != 2'd0);
  wire [23:0] deficit17 = !pace17 ? 24'd0 : over17 ? DEFICIT_MAX : owe17 ? def17_reg[23:0] : 24'd0;
  wire [TOKEN_W-1:0] tokens17 = over17 ? TOKENS_MIN : tok17_reg[TOKEN_W-1:0];

  reg [RP_W-1:0] new17;
  reg write17;
  always @(*) begin
    new17   = slice17;
    write17 = 1'b0;
    case (kind17)
      K_FILL: begin
        write17 = 1'b1;
      end
      K_CNP: begin
        if (apply17) begin
          write17 = 1'b1;
          new17[RS_ACTIVE] = 1'b1;
          new17[RS_SEEN] = 1'b1;
          new17[RS_RC0+:24] = rcn17_reg;
          new17[RS_RT0+:24] = rtn17_reg;
          new17[RS_ALPHA+:16] = anew17_reg;
          new17[RS_TCUT+:16] = tick17;
          new17[RS_BYTES+:32] = 32'd0;
          new17[RS_TOKENS+:TOKEN_W] = {TOKEN_W{1'b0}};
          new17[RS_TQ+:16] = tick17;
        end
      end
      K_QUERY: begin
        if (apply17 && active17) begin
          write17 = 1'b1;
          if (atline17_reg) begin
            new17[RS_ACTIVE] = 1'b0;
          end else begin
            new17[RS_TOKENS+:TOKEN_W] = tokens17;
            new17[RS_TQ+:16] = tick17;
          end
        end
      end
      default: begin
        write17 = 1'b0;
      end
    endcase
  end

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(RP_W)
  ) u_rp_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(valid_reg[LAST] && write17),
      .wr_addr(it17[B_SLOT+:SLOT_AW]),
      .wr_data(new17),
      .rd_en(s_valid),
      .rd_addr(s_slot[SLOT_AW-1:0]),
      .rd_data(rd_data)
  );

  // valid bits; a writeback leaves after its read
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LAST{1'b0}};
    end else begin
      valid_reg[1] <= s_valid;
      valid_reg[2] <= valid_reg[1] && (kind1 != K_WB);
      for (valid_k = 3; valid_k <= LAST; valid_k = valid_k + 1) begin
        valid_reg[valid_k] <= valid_reg[valid_k-1];
      end
    end
  end

  // carried items
  always @(posedge clk) begin
    line_reg[1] <= in_item;
    line_reg[2] <= out1;
    line_reg[3] <= out2;
    for (line_k = 4; line_k <= LAST; line_k = line_k + 1) begin
      line_reg[line_k] <= line_reg[line_k-1];
    end
  end

  // stage values
  always @(posedge clk) begin
    e2_reg <= tick1 - slice1[RS_TCUT+:16];
    el2_reg <= tick1 - slice1[RS_TQ+:16];
    bsum2_reg <= {1'b0, slice1[RS_BYTES+:32]} + {9'd0, add_bytes1};
    gap2_reg <= slice1[RS_RT0+:24] - slice1[RS_RC0+:24];

    tt3_reg <= tt2;
    ash3_reg <= ash2;
    el3_reg <= el2_reg;
    gap3_reg <= gap2_reg;

    tt4_reg <= tt3_reg;
    tb4_reg <= tb3;
    alpha4_reg <= alpha3;
    el4_reg <= el3_reg;
    gap4_reg <= gap3_reg;

    n5_reg <= n4;
    mn5_reg <= mn4;
    alpha5_reg <= alpha4_reg;
    inc5_reg <= inc4;
    el5_reg <= el4_reg;
    gap5_reg <= gap4_reg;

    p6_reg <= p5;
    h6_reg <= h5;
    nsh6_reg <= nsh5;
    alpha6_reg <= alpha5_reg;
    anew6_reg <= anew5;
    el6_reg <= el5_reg;
    gap6_reg <= gap5_reg;

    ai_lo7_reg <= ai_lo6;
    ai_hi7_reg <= ai_hi6;
    hai_lo7_reg <= hai_lo6;
    hai_hi7_reg <= hai_hi6;
    gsh7_reg <= gsh6;
    alpha7_reg <= alpha6_reg;
    anew7_reg <= anew6_reg;
    el7_reg <= el6_reg;

    up_ai8_reg <= up_ai7;
    up_hai8_reg <= up_hai7;
    gsh8_reg <= gsh7_reg;
    alpha8_reg <= alpha7_reg;
    anew8_reg <= anew7_reg;
    el8_reg <= el7_reg;

    up9_reg <= up8;
    gsh9_reg <= gsh8_reg;
    alpha9_reg <= alpha8_reg;
    anew9_reg <= anew8_reg;
    el9_reg <= el8_reg;

    rtraw10_reg <= rtraw9;
    gsh10_reg <= gsh9_reg;
    alpha10_reg <= alpha9_reg;
    anew10_reg <= anew9_reg;
    el10_reg <= el9_reg;

    rcr11_reg <= rcr10;
    alpha11_reg <= alpha10_reg;
    anew11_reg <= anew10_reg;
    el11_reg <= el10_reg;

    rc12_reg <= rc11;
    alpha12_reg <= alpha11_reg;
    anew12_reg <= anew11_reg;
    el12_reg <= el11_reg;

    plo13_reg <= plo12;
    phi13_reg <= phi12;
    rc13_reg <= rc12_reg;
    atline13_reg <= atline12;
    anew13_reg <= anew12_reg;

    prod14_reg <= prod13;
    rc14_reg <= rc13_reg;
    atline14_reg <= atline13_reg;
    anew14_reg <= anew13_reg;

    craw15_reg <= craw14;
    cut15_reg <= cut14;
    rc15_reg <= rc14_reg;
    atline15_reg <= atline14_reg;
    anew15_reg <= anew14_reg;

    credit16_reg <= credit15;
    rcn16_reg <= rcn15;
    rc16_reg <= rc15_reg;
    atline16_reg <= atline15_reg;
    anew16_reg <= anew15_reg;

    tok17_reg <= tok16;
    def17_reg <= def16;
    rtn17_reg <= rtn16;
    rcn17_reg <= rcn16_reg;
    rc17_reg <= rc16_reg;
    atline17_reg <= atline16_reg;
    anew17_reg <= anew16_reg;
  end

  assign m_wb_valid = valid_reg[1] && (kind1 == K_WB);
  assign m_wb_data = rd_data;

  assign m_query_valid = valid_reg[LAST] && (kind17 == K_QUERY);
  assign m_query_deficit = deficit17;
  assign m_query_rate = apply17 ? rc17_reg : cfg_line_rate;

  assign m_cnp_valid = valid_reg[LAST] && (kind17 == K_CNP);
  assign m_cnp_slot = it17[B_SLOT+:`BSR_SLOT_W];
  assign m_cnp_handle = it17[B_HANDLE+:`BSR_HANDLE_W];

  // Product bits past the rate width are zero by construction, and the
  // refill drops the fraction of a byte.
  wire unused_ok = &{1'b0, prod_hi13[24], prod14_reg[7:0], tok17_reg[26:TOKEN_W], 1'b0};

endmodule
