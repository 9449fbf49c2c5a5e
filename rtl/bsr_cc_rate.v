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
    input wire [ 3:0] cfg_gain_shift,
    input wire [ 3:0] cfg_alpha_log,
    input wire [ 3:0] cfg_period_log,
    input wire [ 4:0] cfg_byte_log,
    input wire [23:0] cfg_ai,
    input wire [23:0] cfg_hai,
    input wire [ 7:0] cfg_fast_steps,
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

    output wire m_limit_valid,
    output wire m_limited,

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
  reg [15:0] elapsed2_reg;
  reg [15:0] since_query2_reg;
  reg [32:0] byte_sum2_reg;
  reg [23:0] gap2_reg;

  reg [7:0] timer_steps3_reg;
  reg [4:0] alpha_shift3_reg;
  reg [15:0] since_query3_reg;
  reg [23:0] gap3_reg;

  reg [7:0] timer_steps4_reg;
  reg [7:0] byte_steps4_reg;
  reg [15:0] alpha4_reg;
  reg [15:0] since_query4_reg;
  reg [23:0] gap4_reg;

  reg [8:0] steps5_reg;
  reg [7:0] common_steps5_reg;
  reg [15:0] alpha5_reg;
  reg [15:0] alpha_gain5_reg;
  reg [15:0] since_query5_reg;
  reg [23:0] gap5_reg;

  reg [8:0] past_steps6_reg;
  reg [7:0] hyper_steps6_reg;
  reg [4:0] gap_shift6_reg;
  reg [15:0] alpha6_reg;
  reg [15:0] alpha_next6_reg;
  reg [15:0] since_query6_reg;
  reg [23:0] gap6_reg;

  reg [24:0] ai_low7_reg;
  reg [16:0] ai_high7_reg;
  reg [23:0] hai_low7_reg;
  reg [15:0] hai_high7_reg;
  reg [23:0] gap_left7_reg;
  reg [15:0] alpha7_reg;
  reg [15:0] alpha_next7_reg;
  reg [15:0] since_query7_reg;

  reg [33:0] ai_sum8_reg;
  reg [32:0] hai_sum8_reg;
  reg [23:0] gap_left8_reg;
  reg [15:0] alpha8_reg;
  reg [15:0] alpha_next8_reg;
  reg [15:0] since_query8_reg;

  reg [25:0] increase9_reg;
  reg [23:0] gap_left9_reg;
  reg [15:0] alpha9_reg;
  reg [15:0] alpha_next9_reg;
  reg [15:0] since_query9_reg;

  reg [26:0] target_raw10_reg;
  reg [23:0] gap_left10_reg;
  reg [15:0] alpha10_reg;
  reg [15:0] alpha_next10_reg;
  reg [15:0] since_query10_reg;

  reg [26:0] rate_raw11_reg;
  reg [15:0] alpha11_reg;
  reg [15:0] alpha_next11_reg;
  reg [15:0] since_query11_reg;

  reg [23:0] rate12_reg;
  reg [15:0] alpha12_reg;
  reg [15:0] alpha_next12_reg;
  reg [15:0] since_query12_reg;

  reg [31:0] product_low13_reg;
  reg [23:0] product_high13_reg;
  reg [23:0] rate13_reg;
  reg at_line13_reg;
  reg [15:0] alpha_next13_reg;

  reg [39:0] product14_reg;
  reg [23:0] rate14_reg;
  reg at_line14_reg;
  reg [15:0] alpha_next14_reg;

  reg [26:0] credit_raw15_reg;
  reg [23:0] cut15_reg;
  reg [23:0] rate15_reg;
  reg at_line15_reg;
  reg [15:0] alpha_next15_reg;

  reg [26:0] credit16_reg;
  reg [23:0] rate_cut16_reg;
  reg [23:0] rate16_reg;
  reg at_line16_reg;
  reg [15:0] alpha_next16_reg;

  reg [26:0] tokens_left17_reg;
  reg [26:0] deficit_raw17_reg;
  reg [23:0] target_cut17_reg;
  reg [23:0] rate_cut17_reg;
  reg [23:0] rate17_reg;
  reg at_line17_reg;
  reg [15:0] alpha_next17_reg;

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
  wire [B_W-1:0] item1 = line_reg[1];
  wire [1:0] kind1 = item1[B_KIND+:2];
  wire [`BSR_TICK_W-1:0] tick1 = item1[B_TICK+:`BSR_TICK_W];
  wire [RP_W-1:0] slice1 = (kind1 == K_FILL) ? item1[B_SLICE+:RP_W] : rd_data;
  wire add_burst1 = (kind1 == K_QUERY) && item1[B_APPLY] && slice1[RS_ACTIVE];
  wire [23:0] burst_added1 = add_burst1 ? item1[B_BYTES+:24] : 24'd0;
  wire [B_W-1:0] item_out1 = {slice1, item1[B_SLICE-1:0]};

  // A query of a QP that is not rate limited will return wait 0, which is
  // known as soon as its slice is read. The requester uses this answer to end
  // the session without waiting for the full result.
  reg limit_valid_reg;
  reg limited_reg;

  always @(posedge clk) begin
    limited_reg <= add_burst1;
    if (rst) begin
      limit_valid_reg <= 1'b0;
    end else begin
      limit_valid_reg <= valid_reg[1] && (kind1 == K_QUERY);
    end
  end

  assign m_limit_valid = limit_valid_reg;
  assign m_limited = limited_reg;

  // stage 2: saturate the byte count, count timer steps and alpha halvings
  wire [B_W-1:0] item2 = line_reg[2];
  wire [31:0] bytes2 = byte_sum2_reg[32] ? 32'hFFFF_FFFF : byte_sum2_reg[31:0];
  wire [15:0] timer_count_steps2 = elapsed2_reg >> cfg_period_log;
  wire [15:0] halves2 = elapsed2_reg >> cfg_alpha_log;
  wire [7:0] timer_steps2 = (timer_count_steps2[15:8] != 8'd0) ? 8'hFF : timer_count_steps2[7:0];
  wire [4:0] alpha_shift2 = (halves2 > 16'd16) ? 5'd16 : halves2[4:0];
  reg [B_W-1:0] item_out2;
  always @(*) begin
    item_out2 = item2;
    item_out2[B_SLICE+RS_BYTES+:32] = bytes2;
  end

  // stage 3: count byte steps, decay alpha
  wire [31:0] bytes3 = line_reg[3][B_SLICE+RS_BYTES+:32];
  wire seen3 = line_reg[3][B_SLICE+RS_SEEN];
  wire [15:0] alpha_cut3 = line_reg[3][B_SLICE+RS_ALPHA+:16];
  wire [31:0] byte_count_steps3 = bytes3 >> cfg_byte_log;
  wire [7:0] byte_steps3 = (byte_count_steps3[31:8] != 24'd0) ? 8'hFF : byte_count_steps3[7:0];
  wire [15:0] alpha3 = seen3 ? (alpha_cut3 >> alpha_shift3_reg) : ALPHA_ONE;

  // stage 4: total and common steps, alpha gain
  wire [8:0] steps4 = {1'b0, timer_steps4_reg} + {1'b0, byte_steps4_reg};
  wire [7:0] common_steps4 = (timer_steps4_reg < byte_steps4_reg) ? timer_steps4_reg : byte_steps4_reg;
  wire [15:0] alpha_gain4 = (~alpha4_reg) >> cfg_gain_shift;

  // stage 5: steps past fast recovery, alpha after a cut
  wire [8:0] past_steps5 = (steps5_reg > {1'b0, cfg_fast_steps}) ? steps5_reg - {1'b0, cfg_fast_steps} : 9'd0;
  wire [7:0] hyper_steps5 = (common_steps5_reg > cfg_fast_steps) ? common_steps5_reg - cfg_fast_steps : 8'd0;
  wire [4:0] gap_shift5 = (steps5_reg > 9'd31) ? 5'd31 : steps5_reg[4:0];
  wire [15:0] alpha_next5 = alpha5_reg + alpha_gain5_reg;

  // stage 6: increase products, remaining gap
  wire [24:0] ai_low6 = cfg_ai[15:0] * past_steps6_reg;
  wire [16:0] ai_high6 = cfg_ai[23:16] * past_steps6_reg;
  wire [23:0] hai_low6 = cfg_hai[15:0] * hyper_steps6_reg;
  wire [15:0] hai_high6 = cfg_hai[23:16] * hyper_steps6_reg;
  wire [23:0] gap_left6 = gap6_reg >> gap_shift6_reg;

  // stage 7: sum the partial products
  wire [33:0] ai_sum7 = {9'd0, ai_low7_reg} + {1'b0, ai_high7_reg, 16'd0};
  wire [32:0] hai_sum7 = {9'd0, hai_low7_reg} + {1'b0, hai_high7_reg, 16'd0};

  // stage 8: total increase
  wire [24:0] ai_sum_sat8 = (ai_sum8_reg[33:25] != 9'd0) ? SAT25 : ai_sum8_reg[24:0];
  wire [24:0] hai_sum_sat8 = (hai_sum8_reg[32:25] != 8'd0) ? SAT25 : hai_sum8_reg[24:0];
  wire [25:0] increase8 = {1'b0, ai_sum_sat8} + {1'b0, hai_sum_sat8};

  // stage 9: raw target
  wire [23:0] rt0_9 = line_reg[9][B_SLICE+RS_RT0+:24];
  wire [26:0] target_raw9 = {3'd0, rt0_9} + {1'b0, increase9_reg};

  // stage 10: raw current rate
  wire [26:0] rate_raw10 = target_raw10_reg - {3'd0, gap_left10_reg};

  // stage 11: limit to the line rate
  wire active11 = line_reg[11][B_SLICE+RS_ACTIVE];
  wire over11 = rate_raw11_reg > {3'd0, cfg_line_rate};
  wire [23:0] rate11 = (!active11 || over11) ? cfg_line_rate : rate_raw11_reg[23:0];

  // stage 12: rate times alpha for a cut, or times elapsed ticks for the bucket
  wire [1:0] kind12 = line_reg[12][B_KIND+:2];
  wire [15:0] multiplier12 = (kind12 == K_CNP) ? alpha12_reg : since_query12_reg;
  wire [31:0] product_low12 = rate12_reg[15:0] * multiplier12;
  wire [23:0] product_high12 = rate12_reg[23:16] * multiplier12;
  wire at_line12 = rate12_reg == cfg_line_rate;

  // stage 13: sum the product
  wire [24:0] product_top13 = {1'b0, product_high13_reg} + {9'd0, product_low13_reg[31:16]};
  wire [39:0] product13 = {product_top13[23:0], product_low13_reg[15:0]};

  // stage 14: refill the bucket, cut the rate
  wire [TOKEN_W-1:0] tokens14 = line_reg[14][B_SLICE+RS_TOKENS+:TOKEN_W];
  wire [24:0] refill14 = (product14_reg[39:33] != 7'd0) ? SAT25 : product14_reg[32:8];
  wire [26:0] credit_raw14 = {{2{tokens14[TOKEN_W-1]}}, tokens14} + {2'd0, refill14};
  wire [23:0] cut14 = rate14_reg - product14_reg[39:17];

  // stage 15: cap the credit, floor the cut rate
  wire credit_over15 = !credit_raw15_reg[26] && (credit_raw15_reg[25:0] > {2'd0, cfg_bucket});
  wire [26:0] credit15 = credit_over15 ? {3'd0, cfg_bucket} : credit_raw15_reg;
  wire [23:0] floor15 = (cut15_reg < cfg_min_rate) ? cfg_min_rate : cut15_reg;
  wire [23:0] rate_cut15 = (floor15 == 24'd0) ? 24'd1 : floor15;

  // stage 16: spend the burst, new target
  wire [26:0] burst16 = {3'd0, line_reg[16][B_BYTES+:24]};
  wire [26:0] tokens_left16 = credit16_reg - burst16;
  wire [26:0] deficit_raw16 = burst16 - credit16_reg;
  wire [23:0] target_cut16 = (rate16_reg > rate_cut16_reg) ? rate16_reg : rate_cut16_reg;

  // stage 17: new slice and results
  wire [B_W-1:0] item17 = line_reg[17];
  wire [1:0] kind17 = item17[B_KIND+:2];
  wire apply17 = item17[B_APPLY];
  wire [`BSR_TICK_W-1:0] tick17 = item17[B_TICK+:`BSR_TICK_W];
  wire [RP_W-1:0] slice17 = item17[B_SLICE+:RP_W];
  wire active17 = slice17[RS_ACTIVE];
  wire pace17 = (kind17 == K_QUERY) && apply17 && active17 && !at_line17_reg;
  wire owes17 = !deficit_raw17_reg[26] && (deficit_raw17_reg != 27'd0);
  wire over17 = !deficit_raw17_reg[26] && (deficit_raw17_reg[25:24] != 2'd0);
  wire [23:0] deficit17 = !pace17 ? 24'd0 : over17 ? DEFICIT_MAX : owes17 ? deficit_raw17_reg[23:0] : 24'd0;
  wire [TOKEN_W-1:0] tokens17 = over17 ? TOKENS_MIN : tokens_left17_reg[TOKEN_W-1:0];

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
          new17[RS_RC0+:24] = rate_cut17_reg;
          new17[RS_RT0+:24] = target_cut17_reg;
          new17[RS_ALPHA+:16] = alpha_next17_reg;
          new17[RS_TCUT+:16] = tick17;
          new17[RS_BYTES+:32] = 32'd0;
          new17[RS_TOKENS+:TOKEN_W] = {TOKEN_W{1'b0}};
          new17[RS_TQ+:16] = tick17;
        end
      end
      K_QUERY: begin
        if (apply17 && active17) begin
          write17 = 1'b1;
          if (at_line17_reg) begin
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
      .wr_addr(item17[B_SLOT+:SLOT_AW]),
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
    line_reg[2] <= item_out1;
    line_reg[3] <= item_out2;
    for (line_k = 4; line_k <= LAST; line_k = line_k + 1) begin
      line_reg[line_k] <= line_reg[line_k-1];
    end
  end

  // stage values
  always @(posedge clk) begin
    elapsed2_reg <= tick1 - slice1[RS_TCUT+:16];
    since_query2_reg <= tick1 - slice1[RS_TQ+:16];
    byte_sum2_reg <= {1'b0, slice1[RS_BYTES+:32]} + {9'd0, burst_added1};
    gap2_reg <= slice1[RS_RT0+:24] - slice1[RS_RC0+:24];

    timer_steps3_reg <= timer_steps2;
    alpha_shift3_reg <= alpha_shift2;
    since_query3_reg <= since_query2_reg;
    gap3_reg <= gap2_reg;

    timer_steps4_reg <= timer_steps3_reg;
    byte_steps4_reg <= byte_steps3;
    alpha4_reg <= alpha3;
    since_query4_reg <= since_query3_reg;
    gap4_reg <= gap3_reg;

    steps5_reg <= steps4;
    common_steps5_reg <= common_steps4;
    alpha5_reg <= alpha4_reg;
    alpha_gain5_reg <= alpha_gain4;
    since_query5_reg <= since_query4_reg;
    gap5_reg <= gap4_reg;

    past_steps6_reg <= past_steps5;
    hyper_steps6_reg <= hyper_steps5;
    gap_shift6_reg <= gap_shift5;
    alpha6_reg <= alpha5_reg;
    alpha_next6_reg <= alpha_next5;
    since_query6_reg <= since_query5_reg;
    gap6_reg <= gap5_reg;

    ai_low7_reg <= ai_low6;
    ai_high7_reg <= ai_high6;
    hai_low7_reg <= hai_low6;
    hai_high7_reg <= hai_high6;
    gap_left7_reg <= gap_left6;
    alpha7_reg <= alpha6_reg;
    alpha_next7_reg <= alpha_next6_reg;
    since_query7_reg <= since_query6_reg;

    ai_sum8_reg <= ai_sum7;
    hai_sum8_reg <= hai_sum7;
    gap_left8_reg <= gap_left7_reg;
    alpha8_reg <= alpha7_reg;
    alpha_next8_reg <= alpha_next7_reg;
    since_query8_reg <= since_query7_reg;

    increase9_reg <= increase8;
    gap_left9_reg <= gap_left8_reg;
    alpha9_reg <= alpha8_reg;
    alpha_next9_reg <= alpha_next8_reg;
    since_query9_reg <= since_query8_reg;

    target_raw10_reg <= target_raw9;
    gap_left10_reg <= gap_left9_reg;
    alpha10_reg <= alpha9_reg;
    alpha_next10_reg <= alpha_next9_reg;
    since_query10_reg <= since_query9_reg;

    rate_raw11_reg <= rate_raw10;
    alpha11_reg <= alpha10_reg;
    alpha_next11_reg <= alpha_next10_reg;
    since_query11_reg <= since_query10_reg;

    rate12_reg <= rate11;
    alpha12_reg <= alpha11_reg;
    alpha_next12_reg <= alpha_next11_reg;
    since_query12_reg <= since_query11_reg;

    product_low13_reg <= product_low12;
    product_high13_reg <= product_high12;
    rate13_reg <= rate12_reg;
    at_line13_reg <= at_line12;
    alpha_next13_reg <= alpha_next12_reg;

    product14_reg <= product13;
    rate14_reg <= rate13_reg;
    at_line14_reg <= at_line13_reg;
    alpha_next14_reg <= alpha_next13_reg;

    credit_raw15_reg <= credit_raw14;
    cut15_reg <= cut14;
    rate15_reg <= rate14_reg;
    at_line15_reg <= at_line14_reg;
    alpha_next15_reg <= alpha_next14_reg;

    credit16_reg <= credit15;
    rate_cut16_reg <= rate_cut15;
    rate16_reg <= rate15_reg;
    at_line16_reg <= at_line15_reg;
    alpha_next16_reg <= alpha_next15_reg;

    tokens_left17_reg <= tokens_left16;
    deficit_raw17_reg <= deficit_raw16;
    target_cut17_reg <= target_cut16;
    rate_cut17_reg <= rate_cut16_reg;
    rate17_reg <= rate16_reg;
    at_line17_reg <= at_line16_reg;
    alpha_next17_reg <= alpha_next16_reg;
  end

  assign m_wb_valid = valid_reg[1] && (kind1 == K_WB);
  assign m_wb_data = rd_data;

  assign m_query_valid = valid_reg[LAST] && (kind17 == K_QUERY);
  assign m_query_deficit = deficit17;
  assign m_query_rate = apply17 ? rate17_reg : cfg_line_rate;

  assign m_cnp_valid = valid_reg[LAST] && (kind17 == K_CNP);
  assign m_cnp_slot = item17[B_SLOT+:`BSR_SLOT_W];
  assign m_cnp_handle = item17[B_HANDLE+:`BSR_HANDLE_W];

  // Product bits past the rate width are zero by construction, and the
  // refill drops the fraction of a byte.
  wire unused_ok = &{1'b0, product_top13[24], product14_reg[7:0], tokens_left17_reg[26:TOKEN_W], 1'b0};

endmodule
