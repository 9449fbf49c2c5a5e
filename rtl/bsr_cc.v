// Congestion control

`include "bsr_defs.vh"

module bsr_cc #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS
) (
    input wire clk,
    input wire rst,
    input wire tick,
    output wire [`BSR_TICK_W-1:0] tick_now,

    input wire [`BSR_CC_PARAMS*32-1:0] cfg_cc_param,

    input wire s_rxmon_valid,
    input wire [`BSR_ND_W-1:0] s_rxmon_data,

    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,

    input wire s_cc_valid,
    output wire s_cc_ready,
    input wire [`BSR_CI_W-1:0] s_cc_data,

    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,

    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [`BSR_SLICE_CC_BYTES*8-1:0] s_wb_data,

    input wire s_rq_valid,
    output wire s_rq_ready,
    input wire [`BSR_SLOT_W-1:0] s_rq_slot,
    input wire [`BSR_CC_BYTES_W-1:0] s_rq_bytes,

    output wire m_rq_limit_valid,
    output wire m_rq_limited,

    output wire m_rq_valid,
    output wire [`BSR_CC_WAIT_W-1:0] m_rq_wait_ticks,
    output wire [`BSR_CC_RATE_W-1:0] m_rq_rate,
    output wire [`BSR_TICK_W-1:0] m_rq_resume,

    output wire m_cnp_td_valid,
    input wire m_cnp_td_ready,
    output wire [`BSR_TD_W-1:0] m_cnp_td_data,

    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,

    output wire stat_cnp_tx_req,
    output wire stat_cnp_rx,
    output wire stat_ce_rx,
    output wire stat_ce_drop
);

  localparam SLICE_W = `BSR_SLICE_CC_BYTES * 8;
  localparam NP_W = 17;
  localparam RP_W = 155;
  localparam PAD_W = SLICE_W - NP_W - RP_W;
  localparam FILL_LSB = `BSR_CTX_CC_SLICE * 8;

  // parameter words
  localparam W_CTRL = 0;
  localparam W_INTERVAL = 1;
  localparam W_LINE = 2;
  localparam W_MIN = 3;
  localparam W_GAIN = 4;
  localparam W_ALPHA = 5;
  localparam W_PERIOD = 6;
  localparam W_BYTES = 7;
  localparam W_AI = 8;
  localparam W_HAI = 9;
  localparam W_FAST = 10;
  localparam W_BUCKET = 11;
  localparam CTRL_RP_EN = 0;
  localparam CTRL_NP_EN = 1;

  // item kinds of the two pipelines
  localparam [1:0] NK_CE = 2'd0;
  localparam [1:0] NK_PIN = 2'd1;
  localparam [1:0] RK_QUERY = 2'd0;
  localparam [1:0] RK_CNP = 2'd1;
  localparam [1:0] K_FILL = 2'd2;
  localparam [1:0] K_WB = 2'd3;

  // fill and writeback sequencing
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_FILL = 3'd1;
  localparam [2:0] CS_FILL_ACK = 3'd2;
  localparam [2:0] CS_WB = 3'd3;
  localparam [2:0] CS_WB_WAIT = 3'd4;
  localparam [2:0] CS_WB_ACK = 3'd5;

  localparam DONE_DEPTH = 4;
  localparam DONE_CW = $clog2(DONE_DEPTH + 1);
  localparam [DONE_CW-1:0] DONE_FULL = DONE_DEPTH;
  localparam PIN_DEPTH = 2;
  localparam RQ_TICK_DEPTH = 32;
  localparam RQ_TICK_CW = $clog2(RQ_TICK_DEPTH + 1);
  localparam [15:0] RESUME_MAX = 16'h7FFF;
  localparam PIN_CW = $clog2(PIN_DEPTH + 1);

  reg [`BSR_TICK_W-1:0] tick_count_reg;
  reg [2:0] cs_reg;
  reg [2:0] cs_next;
  reg [`BSR_SLOT_W-1:0] cs_slot_reg;
  reg [`BSR_SLOT_W-1:0] cs_slot_next;
  reg wb_have_rp_reg;
  reg wb_have_np_reg;
  reg [RP_W-1:0] wb_rp_reg;
  reg [NP_W-1:0] wb_np_reg;
  reg turn_reg;
  reg pin_turn_reg;
  reg [DONE_CW-1:0] np_credit_reg;
  reg [DONE_CW-1:0] rp_credit_reg;
  reg pin_done_reg;
  reg rel_done_reg;
  reg stat_tx_reg;
  reg stat_rx_reg;

  wire busy_cc;
  wire busy_rq;
  wire busy_cs;
  wire rp_wb_valid;
  wire [RP_W-1:0] rp_wb_data;
  wire np_wb_valid;
  wire [NP_W-1:0] np_wb_data;
  wire limit_valid;
  wire query_valid;
  wire [23:0] query_deficit;
  wire [23:0] query_rate;
  wire cnp_done_valid;
  wire [`BSR_SLOT_W-1:0] cnp_done_slot;
  wire [`BSR_HANDLE_W-1:0] cnp_done_handle;
  wire ce_done_valid;
  wire ce_done_send;
  wire [`BSR_SLOT_W-1:0] ce_done_slot;
  wire np_head_valid;
  wire [`BSR_SLOT_W:0] np_head;
  wire np_in_ready;
  wire [DONE_CW-1:0] np_count;
  wire rp_head_valid;
  wire [`BSR_SLOT_W+`BSR_HANDLE_W-1:0] rp_head;
  wire rp_in_ready;
  wire [DONE_CW-1:0] rp_count;
  wire pin_in_ready;
  wire [PIN_CW-1:0] pin_count;
  wire wait_valid;
  wire pin_out_valid;

  // configuration words
  wire [31:0] w_ctrl = cfg_cc_param[W_CTRL*32+:32];
  wire [31:0] w_interval = cfg_cc_param[W_INTERVAL*32+:32];
  wire [31:0] w_line = cfg_cc_param[W_LINE*32+:32];
  wire [31:0] w_min = cfg_cc_param[W_MIN*32+:32];
  wire [31:0] w_gain = cfg_cc_param[W_GAIN*32+:32];
  wire [31:0] w_alpha = cfg_cc_param[W_ALPHA*32+:32];
  wire [31:0] w_period = cfg_cc_param[W_PERIOD*32+:32];
  wire [31:0] w_bytes = cfg_cc_param[W_BYTES*32+:32];
  wire [31:0] w_ai = cfg_cc_param[W_AI*32+:32];
  wire [31:0] w_hai = cfg_cc_param[W_HAI*32+:32];
  wire [31:0] w_fast = cfg_cc_param[W_FAST*32+:32];
  wire [31:0] w_bucket = cfg_cc_param[W_BUCKET*32+:32];
  wire rp_enable = w_ctrl[CTRL_RP_EN];
  wire np_enable = w_ctrl[CTRL_NP_EN];

  // notification point monitor
  bsr_cc_notify u_notify (
      .clk(clk),
      .rst(rst),
      .cfg_np_enable(np_enable),
      .tick_count(tick_count_reg),
      .s_rxmon_valid(s_rxmon_valid),
      .s_rxmon_data(s_rxmon_data),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .stat_ce_rx(stat_ce_rx),
      .stat_ce_drop(stat_ce_drop)
  );

  // decode the head cache item
  wire cc_net = s_cc_data[`BSR_CI_NET];
  wire [`BSR_SLOT_W-1:0] cc_slot = s_cc_data[`BSR_CI_SLOT];
  wire [`BSR_QPS_W-1:0] cc_state = s_cc_data[`BSR_CI_STATE];
  wire [`BSR_LK_W-1:0] cc_kind = s_cc_data[`BSR_CI_KIND];
  wire [7:0] cc_opcode = s_cc_data[`BSR_PH_OPCODE];
  wire [`BSR_HANDLE_W-1:0] cc_handle = s_cc_data[`BSR_ND_HANDLE];
  wire [`BSR_TICK_W-1:0] cc_ce_tick = s_cc_data[`BSR_LB_CE_TICK];
  wire cc_cut = rp_enable && (cc_opcode == `BSR_OP_CNP) && (cc_state != `BSR_QPS_ERR);

  // fill image of the two slice parts
  wire [NP_W-1:0] fill_np = s_fill_data[FILL_LSB+:NP_W];
  wire [RP_W-1:0] fill_rp = s_fill_data[FILL_LSB+NP_W+:RP_W];

  // admission
  wire block = (cs_reg == CS_FILL) || (cs_reg == CS_WB) || rst;
  wire fill_enter = (cs_reg == CS_FILL) && !busy_cs && !rst;
  wire wb_enter = (cs_reg == CS_WB) && !busy_cs && !rst;
  wire np_room = np_credit_reg != {DONE_CW{1'b0}};
  wire rp_room = rp_credit_reg != {DONE_CW{1'b0}};
  wire np_take = !block && s_cc_valid && !cc_net && np_room;
  wire cnp_can = !block && s_cc_valid && cc_net && rp_room && !busy_cc;
  wire rq_can = !block && s_rq_valid && !busy_rq;
  wire cnp_take = cnp_can && (!rq_can || turn_reg);
  wire rq_take = rq_can && !cnp_take;

  assign s_cc_ready = np_take || cnp_take;
  assign s_rq_ready = rq_take;

  // notification point pipeline
  reg [1:0] np_kind;
  always @(*) begin
    np_kind = (cc_kind == `BSR_LK_CE) ? NK_CE : NK_PIN;
    if (fill_enter) begin
      np_kind = K_FILL;
    end else if (wb_enter) begin
      np_kind = K_WB;
    end
  end

  bsr_cc_ce #(
      .NUM_SLOTS(NUM_SLOTS),
      .NP_W(NP_W)
  ) u_ce (
      .clk(clk),
      .rst(rst),
      .cfg_interval(w_interval[`BSR_TICK_W-1:0]),
      .s_valid(np_take || fill_enter || wb_enter),
      .s_kind(np_kind),
      .s_slot((fill_enter || wb_enter) ? cs_slot_reg : cc_slot),
      .s_state(cc_state),
      .s_tick(cc_ce_tick),
      .s_fill(fill_np),
      .m_done_valid(ce_done_valid),
      .m_done_send(ce_done_send),
      .m_done_slot(ce_done_slot),
      .m_wb_valid(np_wb_valid),
      .m_wb_data(np_wb_data)
  );

  // reaction point pipeline
  reg [1:0] rp_kind;
  reg [`BSR_SLOT_W-1:0] rp_slot;
  always @(*) begin
    rp_kind = RK_QUERY;
    rp_slot = s_rq_slot;
    if (fill_enter) begin
      rp_kind = K_FILL;
      rp_slot = cs_slot_reg;
    end else if (wb_enter) begin
      rp_kind = K_WB;
      rp_slot = cs_slot_reg;
    end else if (cnp_take) begin
      rp_kind = RK_CNP;
      rp_slot = cc_slot;
    end
  end

  bsr_cc_rate #(
      .NUM_SLOTS(NUM_SLOTS),
      .RP_W(RP_W)
  ) u_rate (
      .clk(clk),
      .rst(rst),
      .cfg_line_rate(w_line[23:0]),
      .cfg_min_rate(w_min[23:0]),
      .cfg_gain_shift(w_gain[3:0]),
      .cfg_alpha_log(w_alpha[3:0]),
      .cfg_period_log(w_period[3:0]),
      .cfg_byte_log(w_bytes[4:0]),
      .cfg_ai(w_ai[23:0]),
      .cfg_hai(w_hai[23:0]),
      .cfg_fast_steps(w_fast[7:0]),
      .cfg_bucket(w_bucket[23:0]),
      .s_valid(cnp_take || rq_take || fill_enter || wb_enter),
      .s_kind(rp_kind),
      .s_apply(cnp_take ? cc_cut : rp_enable),
      .s_slot(rp_slot),
      .s_tick(tick_count_reg),
      .s_bytes(s_rq_bytes),
      .s_handle(cc_handle),
      .s_fill(fill_rp),
      .probe_a_slot(cc_slot),
      .probe_a_busy(busy_cc),
      .probe_b_slot(s_rq_slot),
      .probe_b_busy(busy_rq),
      .probe_c_slot(cs_slot_reg),
      .probe_c_busy(busy_cs),
      .m_wb_valid(rp_wb_valid),
      .m_wb_data(rp_wb_data),
      .m_limit_valid(limit_valid),
      .m_limited(m_rq_limited),
      .m_query_valid(query_valid),
      .m_query_deficit(query_deficit),
      .m_query_rate(query_rate),
      .m_cnp_valid(cnp_done_valid),
      .m_cnp_slot(cnp_done_slot),
      .m_cnp_handle(cnp_done_handle)
  );

  bsr_cc_wait u_wait (
      .clk(clk),
      .rst(rst),
      .s_valid(query_valid),
      .s_deficit(query_deficit),
      .s_rate(query_rate),
      .m_valid(wait_valid),
      .m_wait(m_rq_wait_ticks),
      .m_rate(m_rq_rate)
  );

  assign m_rq_valid = wait_valid && !rst;
  assign m_rq_limit_valid = limit_valid && !rst;

  // Keep the tick of each query for its result. Waits are cut to half the
  // tick range so that the scheduler can tell a future tick from a past one.
  wire [`BSR_TICK_W-1:0] query_tick;
  wire [RQ_TICK_CW-1:0] query_tick_count;
  wire query_tick_in_ready;
  wire query_tick_valid;
  wire [15:0] wait_cut = m_rq_wait_ticks[15] ? RESUME_MAX : m_rq_wait_ticks;

  bsr_fifo #(
      .WIDTH(`BSR_TICK_W),
      .DEPTH(RQ_TICK_DEPTH)
  ) u_query_tick (
      .clk(clk),
      .rst(rst),
      .s_valid(rq_take),
      .s_ready(query_tick_in_ready),
      .s_data(tick_count_reg),
      .m_valid(query_tick_valid),
      .m_ready(m_rq_valid),
      .m_data(query_tick),
      .count(query_tick_count)
  );

  assign m_rq_resume = query_tick + wait_cut;
  assign tick_now = tick_count_reg;

  // CE decisions, in order: a CNP descriptor or a returned pin
  wire np_head_send = np_head[`BSR_SLOT_W];
  wire [`BSR_SLOT_W-1:0] np_head_slot = np_head[`BSR_SLOT_W-1:0];
  wire td_fire = m_cnp_td_valid && m_cnp_td_ready;
  wire np_pin_req = np_head_valid && !np_head_send;

  // network CNPs done: pin and handle
  wire [`BSR_SLOT_W-1:0] rp_head_slot = rp_head[`BSR_SLOT_W-1:0];
  wire [`BSR_HANDLE_W-1:0] rp_head_handle = rp_head[`BSR_SLOT_W+:`BSR_HANDLE_W];
  wire rp_pin_req = rp_head_valid && !pin_done_reg;
  wire rel_fire = m_rel_valid && m_rel_ready;

  // merge pins of both kinds
  wire np_pin_grant = np_pin_req && pin_in_ready && (!rp_pin_req || !pin_turn_reg);
  wire rp_pin_grant = rp_pin_req && pin_in_ready && !np_pin_grant;
  wire np_pop = td_fire || np_pin_grant;
  wire rp_pop = rp_head_valid && (pin_done_reg || rp_pin_grant) && (rel_done_reg || rel_fire);

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W + 1),
      .DEPTH(DONE_DEPTH)
  ) u_np_done (
      .clk(clk),
      .rst(rst),
      .s_valid(ce_done_valid),
      .s_ready(np_in_ready),
      .s_data({ce_done_send, ce_done_slot}),
      .m_valid(np_head_valid),
      .m_ready(np_pop),
      .m_data(np_head),
      .count(np_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W + `BSR_HANDLE_W),
      .DEPTH(DONE_DEPTH)
  ) u_rp_done (
      .clk(clk),
      .rst(rst),
      .s_valid(cnp_done_valid),
      .s_ready(rp_in_ready),
      .s_data({cnp_done_handle, cnp_done_slot}),
      .m_valid(rp_head_valid),
      .m_ready(rp_pop),
      .m_data(rp_head),
      .count(rp_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(PIN_DEPTH)
  ) u_pin (
      .clk(clk),
      .rst(rst),
      .s_valid(np_pin_grant || rp_pin_grant),
      .s_ready(pin_in_ready),
      .s_data(np_pin_grant ? np_head_slot : rp_head_slot),
      .m_valid(pin_out_valid),
      .m_ready(m_pin_ready && !rst),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  assign m_pin_valid  = pin_out_valid && !rst;
  assign m_rel_valid  = rp_head_valid && !rel_done_reg && !rst;
  assign m_rel_handle = rp_head_handle;

  // CNP descriptor
  reg [`BSR_TD_W-1:0] td;
  always @(*) begin
    td = {`BSR_TD_W{1'b0}};
    td[`BSR_PH_OPCODE] = `BSR_OP_CNP;
    td[`BSR_PH_BECN] = 1'b1;
    td[`BSR_TD_SLOT] = np_head_slot;
    td[`BSR_TD_PIN_REL] = 1'b1;
  end

  assign m_cnp_td_valid = np_head_valid && np_head_send && !rst;
  assign m_cnp_td_data  = td;

  // fill and writeback sequencing
  always @(*) begin
    cs_next = cs_reg;
    cs_slot_next = cs_slot_reg;
    case (cs_reg)
      CS_IDLE: begin
        if (s_fill_valid) begin
          cs_next = CS_FILL;
          cs_slot_next = s_fill_slot;
        end else if (s_wb_valid) begin
          cs_next = CS_WB;
          cs_slot_next = s_wb_slot;
        end
      end
      CS_FILL: begin
        if (fill_enter) begin
          cs_next = CS_FILL_ACK;
        end
      end
      CS_FILL_ACK: begin
        if (!s_fill_valid || (s_fill_slot != cs_slot_reg)) begin
          cs_next = CS_IDLE;
        end
      end
      CS_WB: begin
        if (wb_enter) begin
          cs_next = CS_WB_WAIT;
        end
      end
      CS_WB_WAIT: begin
        if ((wb_have_rp_reg || rp_wb_valid) && (wb_have_np_reg || np_wb_valid)) begin
          cs_next = CS_WB_ACK;
        end
      end
      CS_WB_ACK: begin
        if (!s_wb_valid || (s_wb_slot != cs_slot_reg)) begin
          cs_next = CS_IDLE;
        end
      end
      default: cs_next = CS_IDLE;
    endcase
  end

  assign s_fill_ready = (cs_reg == CS_FILL_ACK) && s_fill_valid && (s_fill_slot == cs_slot_reg) &&
      !rst;
  assign s_wb_ready = (cs_reg == CS_WB_ACK) && s_wb_valid && (s_wb_slot == cs_slot_reg) && !rst;
  assign s_wb_data = {{PAD_W{1'b0}}, wb_rp_reg, wb_np_reg};

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= {`BSR_TICK_W{1'b0}};
      cs_reg <= CS_IDLE;
      wb_have_rp_reg <= 1'b0;
      wb_have_np_reg <= 1'b0;
      turn_reg <= 1'b0;
      pin_turn_reg <= 1'b0;
      np_credit_reg <= DONE_FULL;
      rp_credit_reg <= DONE_FULL;
      pin_done_reg <= 1'b0;
      rel_done_reg <= 1'b0;
      stat_tx_reg <= 1'b0;
      stat_rx_reg <= 1'b0;
    end else begin
      tick_count_reg <= tick_count_reg + {{(`BSR_TICK_W - 1) {1'b0}}, tick};
      cs_reg <= cs_next;
      cs_slot_reg <= cs_slot_next;
      if (wb_enter) begin
        wb_have_rp_reg <= 1'b0;
        wb_have_np_reg <= 1'b0;
      end else begin
        wb_have_rp_reg <= wb_have_rp_reg || rp_wb_valid;
        wb_have_np_reg <= wb_have_np_reg || np_wb_valid;
      end
      if (cnp_take) begin
        turn_reg <= 1'b0;
      end else if (rq_take) begin
        turn_reg <= 1'b1;
      end
      if (np_pin_grant) begin
        pin_turn_reg <= 1'b1;
      end else if (rp_pin_grant) begin
        pin_turn_reg <= 1'b0;
      end
      np_credit_reg <= np_credit_reg - {{(DONE_CW - 1) {1'b0}}, np_take} +
          {{(DONE_CW - 1) {1'b0}}, np_pop};
      rp_credit_reg <= rp_credit_reg - {{(DONE_CW - 1) {1'b0}}, cnp_take} +
          {{(DONE_CW - 1) {1'b0}}, rp_pop};
      if (rp_pop) begin
        pin_done_reg <= 1'b0;
        rel_done_reg <= 1'b0;
      end else begin
        pin_done_reg <= pin_done_reg || rp_pin_grant;
        rel_done_reg <= rel_done_reg || rel_fire;
      end
      stat_tx_reg <= ce_done_valid && ce_done_send;
      stat_rx_reg <= cnp_done_valid;
    end
  end

  // capture the writeback image
  always @(posedge clk) begin
    if (rp_wb_valid) begin
      wb_rp_reg <= rp_wb_data;
    end
    if (np_wb_valid) begin
      wb_np_reg <= np_wb_data;
    end
  end

  assign stat_cnp_tx_req = stat_tx_reg;
  assign stat_cnp_rx = stat_rx_reg;

  // Credits keep the done queues from filling, so their ready and count are
  // read only by the bound checker. The cache item and the parameter words
  // carry fields that this unit does not use.
  wire unused_ok = &{
    1'b0,
    np_in_ready,
    rp_in_ready,
    query_tick_in_ready,
    query_tick_valid,
    query_tick_count,
    np_count,
    rp_count,
    pin_count,
    s_cc_data,
    s_fill_data,
    w_ctrl,
    w_interval,
    w_line,
    w_min,
    w_gain,
    w_alpha,
    w_period,
    w_bytes,
    w_ai,
    w_hai,
    w_fast,
    w_bucket,
    cfg_cc_param,
    1'b0
  };

endmodule
