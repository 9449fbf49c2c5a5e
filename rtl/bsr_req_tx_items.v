// Requester transmit item pipeline

`include "bsr_defs.vh"

module bsr_req_tx_items #(
    parameter NUM_SESS = 16,
    parameter SESS_W = 4,
    parameter PF_W = 245
) (
    input wire clk,
    input wire rst,

    input  wire                 s_txreq_valid,
    output wire                 s_txreq_ready,
    input  wire [`BSR_CI_W-1:0] s_txreq_data,

    input  wire                   s_fill_valid,
    output wire                   s_fill_ready,
    input  wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input  wire [ `BSR_CTX_W-1:0] s_fill_data,

    input  wire                   s_wb_valid,
    output wire                   s_wb_ready,
    input  wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [ `BSR_TXS_W-1:0] s_wb_data,

    input wire rec_free,

    // slots of failed payload reads
    input  wire                   s_fail_valid,
    output wire                   s_fail_ready,
    input  wire [`BSR_SLOT_W-1:0] s_fail_slot,

    // session end requests
    input  wire                         s_end_valid,
    output wire                         s_end_ready,
    input  wire [           SESS_W-1:0] s_end_index,
    input  wire [`BSR_TXS_REASON_W-1:0] s_end_reason,

    // session snapshot
    output wire [        SESS_W-1:0] snap_index,
    input  wire [    `BSR_QPN_W-1:0] snap_qpn,
    input  wire [    `BSR_IDX_W-1:0] snap_prod,
    input  wire [    `BSR_IDX_W-1:0] snap_tx,
    input  wire [    `BSR_IDX_W-1:0] snap_new,
    input  wire [    `BSR_PSN_W-1:0] snap_psn,
    input  wire [    `BSR_SSN_W-1:0] snap_ssn,
    input  wire [    `BSR_LEN_W-1:0] snap_offset,
    input  wire [`BSR_TXS_GEN_W-1:0] snap_gen,
    input  wire                      snap_sent,
    input  wire                      snap_credit_seen,
    input  wire [`BSR_TXS_ORD_W-1:0] snap_ord_started,
    input  wire                      snap_fence,
    input  wire                      snap_resend,

    // session create
    output reg                          create_valid,
    output reg [            SESS_W-1:0] create_index,
    output reg [        `BSR_QPN_W-1:0] create_qpn,
    output reg [       `BSR_SLOT_W-1:0] create_slot,
    output reg [   `BSR_TXS_PMTU_W-1:0] create_pmtu,
    output reg [         `BSR_PD_W-1:0] create_pd,
    output reg [       `BSR_ADDR_W-1:0] create_sq_base,
    output reg [ `BSR_TXS_SQ_LOG_W-1:0] create_sq_log,
    output reg [`BSR_TXS_QUANTUM_W-1:0] create_quantum,
    output reg [        `BSR_IDX_W-1:0] create_prod,
    output reg [        `BSR_IDX_W-1:0] create_tx,
    output reg [        `BSR_IDX_W-1:0] create_new,
    output reg [        `BSR_PSN_W-1:0] create_psn,
    output reg [        `BSR_SSN_W-1:0] create_ssn,
    output reg [        `BSR_LEN_W-1:0] create_offset,
    output reg [        `BSR_SSN_W-1:0] create_retired,
    output reg [        `BSR_PSN_W-1:0] create_una,
    output reg [    `BSR_TXS_GEN_W-1:0] create_gen,
    output reg [    `BSR_TXS_ORD_W-1:0] create_max_ord,
    output reg [    `BSR_TXS_ORD_W-1:0] create_ord_started,
    output reg [    `BSR_TXS_ORD_W-1:0] create_ord_done,
    output reg                          create_resend,

    // updates forwarded to a running session
    output reg                      fwd_prod_valid,
    output reg                      fwd_credit_valid,
    output reg                      fwd_pos_valid,
    output reg                      fwd_stop_valid,
    output reg [        SESS_W-1:0] fwd_index,
    output reg [    `BSR_IDX_W-1:0] fwd_prod,
    output reg [    `BSR_SSN_W-1:0] fwd_retired,
    output reg [    `BSR_PSN_W-1:0] fwd_una,
    output reg [    `BSR_IDX_W-1:0] fwd_tx,
    output reg [    `BSR_PSN_W-1:0] fwd_psn,
    output reg [    `BSR_SSN_W-1:0] fwd_ssn,
    output reg [    `BSR_LEN_W-1:0] fwd_offset,
    output reg [`BSR_TXS_GEN_W-1:0] fwd_gen,
    output reg [`BSR_TXS_ORD_W-1:0] fwd_ord_done,
    output reg                      fwd_resend,

    output reg              release_valid,
    output reg [SESS_W-1:0] release_index,

    // rewind generation per slot
    output reg                      gen_wr_en,
    output reg [   `BSR_SLOT_W-1:0] gen_wr_slot,
    output reg [`BSR_TXS_GEN_W-1:0] gen_wr_data,
    output reg                      gen_wr_stop,

    // payload read of the first packet after a rewind
    output reg             m_prefetch_valid,
    input  wire            m_prefetch_ready,
    output reg  [PF_W-1:0] m_prefetch_data,

    output wire                         m_sess_valid,
    input  wire                         m_sess_ready,
    output wire [       `BSR_QPN_W-1:0] m_sess_qpn,
    output wire [`BSR_TXS_STATUS_W-1:0] m_sess_status,
    output wire                         m_sess_decline,

    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // SQ flush ranges to the completion engine
    output wire                 m_range_valid,
    input  wire                 m_range_ready,
    output wire [`BSR_FR_W-1:0] m_range_data
);

  // session-end reasons from the segmenter
  localparam [`BSR_TXS_REASON_W-1:0] END_NORMAL = 0;
  localparam [`BSR_TXS_REASON_W-1:0] END_BLOCK = 1;
  localparam [`BSR_TXS_REASON_W-1:0] END_POOL = 2;
  localparam [`BSR_TXS_REASON_W-1:0] END_FAIL = 3;
  localparam [`BSR_TXS_REASON_W-1:0] END_ORD = 4;

  // session-end status toward the scheduler
  localparam [`BSR_TXS_STATUS_W-1:0] SESS_IDLE = 0;
  localparam [`BSR_TXS_STATUS_W-1:0] SESS_MORE = 1;
  localparam [`BSR_TXS_STATUS_W-1:0] SESS_BLOCKED = 2;
  localparam [`BSR_TXS_STATUS_W-1:0] SESS_WAKE = 3;

  // pipeline operations
  localparam [2:0] OP_ITEM = 3'd0;
  localparam [2:0] OP_END = 3'd3;
  localparam [2:0] OP_POOL = 3'd4;
  localparam [2:0] OP_FAIL = 3'd5;

  // transmit slice and configuration copy fields
  localparam SL_PSN = `BSR_TXS_PSN;
  localparam SL_SSN = `BSR_TXS_SSN;
  localparam SL_PROD = `BSR_TXS_PROD;
  localparam SL_TX = `BSR_TXS_TX;
  localparam SL_NEW = `BSR_TXS_NEW;
  localparam SL_OFFSET = `BSR_TXS_OFFSET;
  localparam SL_RETIRED = `BSR_TXS_RETIRED;
  localparam SL_UNA = `BSR_TXS_UNA;
  localparam SL_BLOCKED = `BSR_TXS_BLOCKED;
  localparam SL_ORD_STARTED = `BSR_TXS_ORD_STARTED;
  localparam SL_ORD_DONE = `BSR_TXS_ORD_DONE;
  localparam SL_ORD_WAIT = `BSR_TXS_ORD_WAIT;
  localparam SL_FENCE_WAIT = `BSR_TXS_FENCE_WAIT;
  localparam SL_RESEND = `BSR_TXS_RESEND;
  localparam SL_FLUSHED = `BSR_TXS_FLUSHED;
  localparam SL_HALTED = `BSR_TXS_HALTED;
  localparam SLICE_W = `BSR_TXS_W;
  localparam GEN_W = `BSR_TXS_GEN_W;
  localparam WORD_W = SLICE_W + GEN_W;

  localparam CF_PMTU = `BSR_TXC_PMTU;
  localparam CF_PD = `BSR_TXC_PD;
  localparam CF_SQ_BASE = `BSR_TXC_SQ_BASE;
  localparam CF_SQ_LOG = `BSR_TXC_SQ_LOG;
  localparam CF_WEIGHT = `BSR_TXC_WEIGHT;
  localparam CF_MAX_ORD = `BSR_TXC_MAX_ORD;
  localparam CF_SEND_CQN = `BSR_TXC_SEND_CQN;
  localparam CFG_W = `BSR_TXC_W;

  // quantum times weight, and the values that a zero weight or MAX_ORD stands for
  localparam SCALED_W = `BSR_TXS_GRANT_W + `BSR_TXS_WEIGHT_W;
  localparam [`BSR_TXS_WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [`BSR_TXS_ORD_W-1:0] ORD_ONE = 1;

  localparam SLOT_W = `BSR_SLOT_W;
  localparam TOKEN_W = `BSR_REC_W + 1;
  localparam [TOKEN_W-1:0] TOKEN_MAX = `BSR_NUM_REC;

  integer i;

  // input item fields
  wire [SLOT_W-1:0] in_slot = s_txreq_data[`BSR_CI_SLOT];

  // pipeline registers
  reg x_valid_reg;
  reg [2:0] x_op_reg;
  reg [SLOT_W-1:0] x_slot_reg;
  reg [`BSR_CI_W-1:0] x_item_reg;
  reg [SESS_W-1:0] x_end_index_reg;
  reg [`BSR_TXS_REASON_W-1:0] x_end_reason_reg;
  reg [`BSR_QPN_W-1:0] x_pool_qpn_reg;

  reg [NUM_SESS-1:0] sess_valid_reg;
  reg [SLOT_W*NUM_SESS-1:0] sess_slot_reg;
  reg [TOKEN_W-1:0] tokens_reg;

  // input selection
  wire pool_out_valid;
  wire [`BSR_QPN_W-1:0] pool_out_qpn;
  wire pool_in_ready;
  wire sess_in_ready;
  wire pin_in_ready;
  wire room_out;

  // Hold new operations while a fill or writeback waits, so that the
  // single execute stage drains and the slice RAM is current for it.
  wire maint_wait = (s_fill_valid && !s_fill_ready) || (s_wb_valid && !s_wb_ready);
  wire take_open = !rst && !maint_wait;

  wire take_end = take_open && s_end_valid && room_out;
  wire take_fail = take_open && !take_end && s_fail_valid && room_out;
  wire take_pool = take_open && !take_end && !s_fail_valid && pool_out_valid &&
      tokens_reg != {TOKEN_W{1'b0}} && room_out;
  wire take_item = take_open && !take_end && !s_fail_valid && !take_pool && s_txreq_valid &&
      room_out;
  wire take_any = take_end || take_fail || take_pool || take_item;

  assign s_txreq_ready = take_item;
  assign s_end_ready   = take_end;
  assign s_fail_ready  = take_fail;

  // end requests name a session, so read the slot it holds
  reg [SLOT_W-1:0] end_slot;
  always @(*) begin
    end_slot = {SLOT_W{1'b0}};
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      if (s_end_index == i[SESS_W-1:0]) begin
        end_slot = sess_slot_reg[i*SLOT_W+:SLOT_W];
      end
    end
  end

  wire [SLOT_W-1:0] r_slot = take_end ? end_slot : s_fail_valid ? s_fail_slot : in_slot;

  // slice store
  wire fill_do;
  reg slice_wr_en;
  reg [WORD_W-1:0] slice_wr_data;
  wire [WORD_W-1:0] word;
  wire [CFG_W-1:0] cfg_rd_data;

  bsr_req_tx_items_slice u_slice (
      .clk(clk),
      .rst(rst),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .s_fill_data(s_fill_data),
      .fill_do(fill_do),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .rd_en(take_any),
      .rd_slot(r_slot),
      .x_valid(x_valid_reg),
      .x_slot(x_slot_reg),
      .wr_en(slice_wr_en),
      .wr_data(slice_wr_data),
      .word(word),
      .cfg(cfg_rd_data)
  );

  // execute stage
  wire [`BSR_LI_BODY_W-1:0] body = x_item_reg[`BSR_LI_BODY_W-1:0];
  wire [`BSR_LK_W-1:0] x_kind = x_item_reg[`BSR_CI_KIND];
  wire [`BSR_QPN_W-1:0] x_qpn = x_item_reg[`BSR_CI_QPN];
  wire [`BSR_QPS_W-1:0] x_state = x_item_reg[`BSR_CI_STATE];

  // a QP stopped by a payload failure or a STOP is treated as out of RTS
  wire x_rts = x_state == `BSR_QPS_RTS && !word[SL_HALTED];
  wire [GEN_W-1:0] word_gen = word[SLICE_W+:GEN_W];
  wire [`BSR_TXS_WEIGHT_W-1:0] weight = cfg_rd_data[CF_WEIGHT+:`BSR_TXS_WEIGHT_W];
  wire [`BSR_TXS_WEIGHT_W-1:0] weight_used = (|weight) ? weight : WEIGHT_ONE;
  wire [SCALED_W-1:0] quantum_scaled = body[`BSR_LB_GRANT_QUANTUM] * weight_used;

  // prefetch request for a rewind into a Send or Write
  localparam PF_SLOT = 0;
  localparam PF_GEN = 10;
  localparam PF_QPN = 18;
  localparam PF_PD = 34;
  localparam PF_PSN = 58;
  localparam PF_LADDR = 82;
  localparam PF_LKEY = 146;
  localparam PF_LEN = 178;
  localparam PF_OFFSET = 210;
  localparam PF_PMTU = 242;

  wire [`BSR_WQE_OP_W-1:0] rew_op = body[`BSR_LB_REW_OPCODE];
  wire rew_has_pay = rew_op == `BSR_WQE_SEND || rew_op == `BSR_WQE_SEND_IMM ||
      rew_op == `BSR_WQE_WRITE || rew_op == `BSR_WQE_WRITE_IMM;
  wire rew_left = body[`BSR_LB_REW_LEN] > body[`BSR_LB_REW_OFFSET];
  wire rew_prefetch = x_rts && rew_has_pay && rew_left && m_prefetch_ready;

  always @(*) begin
    m_prefetch_data = {PF_W{1'b0}};
    m_prefetch_data[PF_SLOT+:`BSR_SLOT_W] = x_slot_reg;
    m_prefetch_data[PF_GEN+:GEN_W] = word_gen + 8'd1;
    m_prefetch_data[PF_QPN+:`BSR_QPN_W] = x_qpn;
    m_prefetch_data[PF_PD+:`BSR_PD_W] = cfg_rd_data[CF_PD+:`BSR_PD_W];
    m_prefetch_data[PF_PSN+:`BSR_PSN_W] = body[`BSR_LB_REW_PSN];
    m_prefetch_data[PF_LADDR+:`BSR_ADDR_W] = body[`BSR_LB_REW_LADDR];
    m_prefetch_data[PF_LKEY+:`BSR_KEY_W] = body[`BSR_LB_REW_LKEY];
    m_prefetch_data[PF_LEN+:`BSR_LEN_W] = body[`BSR_LB_REW_LEN];
    m_prefetch_data[PF_OFFSET+:`BSR_LEN_W] = body[`BSR_LB_REW_OFFSET];
    m_prefetch_data[PF_PMTU+:`BSR_TXS_PMTU_W] = cfg_rd_data[CF_PMTU+:`BSR_TXS_PMTU_W];
  end

  // outstanding Reads and Atomics after a credit
  wire [`BSR_TXS_ORD_W-1:0] max_ord = cfg_rd_data[CF_MAX_ORD+:`BSR_TXS_ORD_W];
  wire [`BSR_TXS_ORD_W-1:0] max_ord_used = (|max_ord) ? max_ord : ORD_ONE;
  wire [`BSR_TXS_ORD_W-1:0] ord_done_credit = word[SL_ORD_DONE+:`BSR_TXS_ORD_W] + body[`BSR_LB_CREDIT_ORD];
  wire [`BSR_TXS_ORD_W-1:0] ord_left = word[SL_ORD_STARTED+:`BSR_TXS_ORD_W] - ord_done_credit;
  wire ord_wake = word[SL_ORD_WAIT] &&
      (word[SL_FENCE_WAIT] ? (ord_left == 5'd0) : (ord_left < max_ord_used));

  // session that holds the item's slot
  reg hit;
  reg [SESS_W-1:0] hit_index;
  always @(*) begin
    hit = 1'b0;
    hit_index = {SESS_W{1'b0}};
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      if (sess_valid_reg[i] && sess_slot_reg[i*SLOT_W+:SLOT_W] == x_slot_reg) begin
        hit = 1'b1;
        hit_index = i[SESS_W-1:0];
      end
    end
  end

  assign snap_index = (x_op_reg == OP_END) ? x_end_index_reg : hit_index;

  // Decline a GRANT that finds every session taken, so that the items
  // queued behind it (REWIND and CREDIT among them) never wait for a session.
  wire sess_all = &sess_valid_reg;

  // first free session
  reg [SESS_W-1:0] free_index;
  always @(*) begin
    free_index = {SESS_W{1'b0}};
    for (i = NUM_SESS - 1; i >= 0; i = i - 1) begin
      if (!sess_valid_reg[i]) begin
        free_index = i[SESS_W-1:0];
      end
    end
  end

  // resend position moves forward only inside the records already sent
  wire [`BSR_IDX_W-1:0] pos_tx = hit ? snap_tx : word[SL_TX+:`BSR_IDX_W];
  wire [`BSR_IDX_W-1:0] pos_new = hit ? snap_new : word[SL_NEW+:`BSR_IDX_W];
  wire [`BSR_IDX_W-1:0] adv_ahead = body[63:48] - pos_tx;
  wire [`BSR_IDX_W-1:0] new_ahead = pos_new - pos_tx;
  wire adv_moves = adv_ahead != 16'd0 && adv_ahead <= new_ahead;

  wire resend_carry = snap_resend && x_end_reason_reg != END_FAIL;

  reg [`BSR_TXS_STATUS_W-1:0] end_status;
  reg sess_push;
  reg [`BSR_QPN_W-1:0] sess_qpn;
  reg [`BSR_TXS_STATUS_W-1:0] sess_status;
  reg sess_decline;
  reg pin_push;
  reg range_push;
  reg stop_qp;
  reg [`BSR_IDX_W-1:0] range_first;
  reg [`BSR_IDX_W-1:0] range_end;
  reg pool_push;
  reg pool_pop;

  always @(*) begin
    slice_wr_en = 1'b0;
    slice_wr_data = word;
    create_valid = 1'b0;
    create_index = free_index;
    create_qpn = x_qpn;
    create_slot = x_slot_reg;
    create_pmtu = cfg_rd_data[CF_PMTU+:`BSR_TXS_PMTU_W];
    create_pd = cfg_rd_data[CF_PD+:`BSR_PD_W];
    create_sq_base = cfg_rd_data[CF_SQ_BASE+:`BSR_ADDR_W];
    create_sq_log = cfg_rd_data[CF_SQ_LOG+:`BSR_TXS_SQ_LOG_W];
    create_quantum = {{(`BSR_TXS_QUANTUM_W - SCALED_W) {1'b0}}, quantum_scaled};
    create_prod = word[SL_PROD+:`BSR_IDX_W];
    create_tx = word[SL_TX+:`BSR_IDX_W];
    create_new = word[SL_NEW+:`BSR_IDX_W];
    create_psn = word[SL_PSN+:`BSR_PSN_W];
    create_ssn = word[SL_SSN+:`BSR_SSN_W];
    create_offset = word[SL_OFFSET+:`BSR_LEN_W];
    create_retired = word[SL_RETIRED+:`BSR_SSN_W];
    create_una = word[SL_UNA+:`BSR_PSN_W];
    create_gen = word_gen;
    create_max_ord = max_ord_used;
    create_ord_started = word[SL_ORD_STARTED+:`BSR_TXS_ORD_W];
    create_ord_done = word[SL_ORD_DONE+:`BSR_TXS_ORD_W];
    create_resend = word[SL_RESEND];
    fwd_prod_valid = 1'b0;
    fwd_credit_valid = 1'b0;
    fwd_pos_valid = 1'b0;
    fwd_stop_valid = 1'b0;
    fwd_index = hit_index;
    fwd_prod = body[`BSR_LB_DB_INDEX];
    fwd_retired = body[`BSR_LB_CREDIT_SSN];
    fwd_una = body[`BSR_LB_CREDIT_PSN];
    fwd_tx = body[`BSR_LB_REW_SQ_IDX];
    fwd_psn = body[`BSR_LB_REW_PSN];
    fwd_ssn = body[`BSR_LB_REW_SSN];
    fwd_offset = body[`BSR_LB_REW_OFFSET];
    fwd_gen = word_gen + 1'b1;
    fwd_ord_done = ord_done_credit;
    fwd_resend = 1'b0;
    m_prefetch_valid = 1'b0;
    release_valid = 1'b0;
    release_index = x_end_index_reg;
    gen_wr_en = 1'b0;
    gen_wr_slot = x_slot_reg;
    gen_wr_data = word_gen + 1'b1;
    gen_wr_stop = 1'b0;
    stop_qp = 1'b0;
    sess_push = 1'b0;
    sess_qpn = x_qpn;
    sess_status = SESS_IDLE;
    sess_decline = 1'b0;
    pin_push = 1'b0;
    range_push = 1'b0;
    range_first = word[SL_PROD+:`BSR_IDX_W];
    range_end = body[`BSR_LB_DB_INDEX];
    pool_push = 1'b0;
    pool_pop = take_pool;
    end_status = SESS_IDLE;

    if (x_valid_reg) begin
      case (x_op_reg)
        OP_POOL: begin
          sess_push = 1'b1;
          sess_qpn = x_pool_qpn_reg;
          sess_status = SESS_WAKE;
        end

        // stop a QP whose payload read failed, because it is about to enter ERR
        OP_FAIL: begin
          stop_qp = 1'b1;
          slice_wr_data[SL_HALTED] = 1'b1;
        end

        OP_END: begin
          case (x_end_reason_reg)
            END_NORMAL: end_status = (snap_tx != snap_prod) ? SESS_MORE : SESS_IDLE;
            END_BLOCK: end_status = snap_credit_seen ? SESS_MORE : SESS_BLOCKED;
            END_POOL: end_status = pool_in_ready ? SESS_BLOCKED : SESS_MORE;
            END_FAIL: end_status = SESS_IDLE;
            END_ORD: end_status = snap_credit_seen ? SESS_MORE : SESS_BLOCKED;
            default: end_status = SESS_IDLE;
          endcase

          // A REWIND can reach a session after it has committed its end. The
          // resend then passes to the next grant through the slice, keeping
          // the generation that its prefetch carries, and a resend never
          // blocks. Only a failed session drops the prefetch.
          if (resend_carry) begin
            end_status = SESS_MORE;
          end
          slice_wr_en = 1'b1;
          slice_wr_data[SL_PSN+:`BSR_PSN_W] = snap_psn;
          slice_wr_data[SL_SSN+:`BSR_SSN_W] = snap_ssn;
          slice_wr_data[SL_TX+:`BSR_IDX_W] = snap_tx;
          slice_wr_data[SL_NEW+:`BSR_IDX_W] = snap_new;
          slice_wr_data[SL_OFFSET+:`BSR_LEN_W] = snap_offset;
          slice_wr_data[SL_BLOCKED] = x_end_reason_reg == END_BLOCK && end_status == SESS_BLOCKED;
          slice_wr_data[SL_ORD_STARTED+:`BSR_TXS_ORD_W] = snap_ord_started;
          slice_wr_data[SL_ORD_WAIT] = x_end_reason_reg == END_ORD && end_status == SESS_BLOCKED;
          slice_wr_data[SL_FENCE_WAIT] = snap_fence;
          slice_wr_data[SL_RESEND] = resend_carry;
          slice_wr_data[SLICE_W+:GEN_W] = snap_gen;
          if (snap_resend && !resend_carry) begin
            slice_wr_data[SLICE_W+:GEN_W] = snap_gen + 8'd1;
            gen_wr_en = 1'b1;
            gen_wr_data = snap_gen + 8'd1;
          end
          release_valid = 1'b1;
          sess_push = 1'b1;
          sess_qpn = snap_qpn;
          sess_status = end_status;
          pin_push = !snap_sent;
          pool_push = x_end_reason_reg == END_POOL && end_status == SESS_BLOCKED;
        end

        default: begin
          case (x_kind)
            `BSR_LK_SQ_DB: begin
              slice_wr_en = 1'b1;
              slice_wr_data[SL_PROD+:`BSR_IDX_W] = body[`BSR_LB_DB_INDEX];
              fwd_prod_valid = hit;
              pin_push = 1'b1;

              // WQEs posted in ERR after the first flush range
              range_push = x_state == `BSR_QPS_ERR && word[SL_FLUSHED] &&
                  word[SL_PROD+:`BSR_IDX_W] != body[`BSR_LB_DB_INDEX];
            end

            // stop the QP and send its flush range
            `BSR_LK_FLUSH: begin
              stop_qp = 1'b1;
              gen_wr_stop = 1'b1;
              slice_wr_data[SL_FLUSHED] = 1'b1;
              range_first = body[`BSR_LB_DB_INDEX];
              range_end = word[SL_PROD+:`BSR_IDX_W];
              range_push = !word[SL_FLUSHED] && body[`BSR_LB_DB_INDEX] != word[SL_PROD+:`BSR_IDX_W];
              pin_push = 1'b1;
            end

            // Stop the QP at its move to ERR, but leave the flush range and
            // the flushed bit to the FLUSH that follows.
            `BSR_LK_STOP: begin
              stop_qp = 1'b1;
              gen_wr_stop = 1'b1;
              slice_wr_data[SL_HALTED] = 1'b1;
              pin_push = 1'b1;
            end

            `BSR_LK_CREDIT: begin
              slice_wr_en = 1'b1;
              slice_wr_data[SL_RETIRED+:`BSR_SSN_W] = body[`BSR_LB_CREDIT_SSN];
              slice_wr_data[SL_UNA+:`BSR_PSN_W] = body[`BSR_LB_CREDIT_PSN];
              slice_wr_data[SL_BLOCKED] = 1'b0;
              slice_wr_data[SL_ORD_DONE+:`BSR_TXS_ORD_W] = ord_done_credit;
              fwd_credit_valid = hit;
              pin_push = 1'b1;
              if (ord_wake) begin
                slice_wr_data[SL_ORD_WAIT] = 1'b0;
              end
              if (!hit && (word[SL_BLOCKED] || ord_wake)) begin
                sess_push   = 1'b1;
                sess_status = SESS_WAKE;
              end
            end

            `BSR_LK_REWIND: begin
              slice_wr_en = 1'b1;
              slice_wr_data[SL_PSN+:`BSR_PSN_W] = body[`BSR_LB_REW_PSN];
              slice_wr_data[SL_SSN+:`BSR_SSN_W] = body[`BSR_LB_REW_SSN];
              slice_wr_data[SL_TX+:`BSR_IDX_W] = body[`BSR_LB_REW_SQ_IDX];
              slice_wr_data[SL_OFFSET+:`BSR_LEN_W] = body[`BSR_LB_REW_OFFSET];
              slice_wr_data[SL_RESEND] = rew_prefetch && !hit;
              slice_wr_data[SLICE_W+:GEN_W] = word_gen + 1'b1;
              gen_wr_en = 1'b1;
              fwd_pos_valid = hit;
              fwd_resend = rew_prefetch;
              m_prefetch_valid = rew_prefetch;
              pin_push = !rew_prefetch;
              if (!hit) begin
                sess_push   = 1'b1;
                sess_status = SESS_WAKE;
              end
            end

            `BSR_LK_ADVANCE: begin
              fwd_tx = body[`BSR_LB_ADV_SQ_IDX];
              fwd_psn = body[`BSR_LB_ADV_PSN];
              fwd_ssn = body[`BSR_LB_ADV_SSN];
              fwd_offset = {`BSR_LEN_W{1'b0}};
              pin_push = 1'b1;
              if (adv_moves) begin
                slice_wr_en = 1'b1;
                slice_wr_data[SL_PSN+:`BSR_PSN_W] = body[`BSR_LB_ADV_PSN];
                slice_wr_data[SL_SSN+:`BSR_SSN_W] = body[`BSR_LB_ADV_SSN];
                slice_wr_data[SL_TX+:`BSR_IDX_W] = body[`BSR_LB_ADV_SQ_IDX];
                slice_wr_data[SL_OFFSET+:`BSR_LEN_W] = {`BSR_LEN_W{1'b0}};
                slice_wr_data[SL_RESEND] = 1'b0;
                slice_wr_data[SLICE_W+:GEN_W] = word_gen + 1'b1;
                gen_wr_en = 1'b1;
                fwd_pos_valid = hit;
              end
            end

            `BSR_LK_GRANT: begin
              if (x_rts && !sess_all) begin
                slice_wr_en = 1'b1;
                slice_wr_data[SL_BLOCKED] = 1'b0;
                slice_wr_data[SL_ORD_WAIT] = 1'b0;
                slice_wr_data[SL_RESEND] = 1'b0;
                create_valid = 1'b1;
              end else if (x_rts) begin
                sess_push = 1'b1;
                sess_status = SESS_MORE;
                sess_decline = 1'b1;
                pin_push = 1'b1;
              end else begin
                sess_push = 1'b1;
                sess_status = SESS_IDLE;
                pin_push = 1'b1;
                if (word[SL_RESEND]) begin
                  slice_wr_en = 1'b1;
                  slice_wr_data[SL_RESEND] = 1'b0;
                  slice_wr_data[SLICE_W+:GEN_W] = word_gen + 1'b1;
                  gen_wr_en = 1'b1;
                end
              end
            end

            default: begin
              pin_push = 1'b1;
            end
          endcase
        end
      endcase

      // Advance the generation to void the QP's queued descriptors and
      // prefetches, and stop its session before it segments again.
      if (stop_qp) begin
        slice_wr_en = 1'b1;
        slice_wr_data[SL_RESEND] = 1'b0;
        slice_wr_data[SLICE_W+:GEN_W] = word_gen + 1'b1;
        gen_wr_en = 1'b1;
        fwd_stop_valid = hit;
      end
    end

    // clear the rewind generation of a filled slot
    if (fill_do) begin
      gen_wr_en   = 1'b1;
      gen_wr_slot = s_fill_slot;
      gen_wr_data = {GEN_W{1'b0}};
      gen_wr_stop = 1'b0;
    end
  end

  // session table
  reg [NUM_SESS-1:0] sess_valid_next;
  reg [SLOT_W*NUM_SESS-1:0] sess_slot_next;
  reg [TOKEN_W-1:0] tokens_next;

  always @(*) begin
    sess_valid_next = sess_valid_reg;
    sess_slot_next  = sess_slot_reg;
    if (create_valid) begin
      sess_valid_next[create_index] = 1'b1;
      sess_slot_next[create_index*SLOT_W+:SLOT_W] = x_slot_reg;
    end
    if (release_valid) begin
      sess_valid_next[release_index] = 1'b0;
    end

    // one wake per freed record while QPs wait on the pool
    tokens_next = tokens_reg;
    if (rec_free && !pool_pop && tokens_reg != TOKEN_MAX) begin
      tokens_next = tokens_reg + 1'b1;
    end else if (pool_pop && !rec_free) begin
      tokens_next = tokens_reg - 1'b1;
    end
  end

  // output queues
  bsr_req_tx_items_out u_out (
      .clk(clk),
      .rst(rst),
      .x_valid(x_valid_reg),
      .room(room_out),
      .pool_push(pool_push),
      .pool_in_ready(pool_in_ready),
      .pool_qpn(snap_qpn),
      .pool_out_valid(pool_out_valid),
      .pool_pop(pool_pop),
      .pool_out_qpn(pool_out_qpn),
      .sess_push(sess_push),
      .sess_in_ready(sess_in_ready),
      .sess_qpn(sess_qpn),
      .sess_status(sess_status),
      .sess_decline(sess_decline),
      .m_sess_valid(m_sess_valid),
      .m_sess_ready(m_sess_ready),
      .m_sess_qpn(m_sess_qpn),
      .m_sess_status(m_sess_status),
      .m_sess_decline(m_sess_decline),
      .pin_push(pin_push),
      .pin_in_ready(pin_in_ready),
      .pin_slot(x_slot_reg),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .range_push(range_push),
      .range_qpn(x_qpn),
      .range_cqn(cfg_rd_data[CF_SEND_CQN+:`BSR_CQN_W]),
      .range_base(cfg_rd_data[CF_SQ_BASE+:`BSR_ADDR_W]),
      .range_log(cfg_rd_data[CF_SQ_LOG+:`BSR_TXS_SQ_LOG_W]),
      .range_first(range_first),
      .range_end(range_end),
      .m_range_valid(m_range_valid),
      .m_range_ready(m_range_ready),
      .m_range_data(m_range_data)
  );

  // The checker reads the ready of the session and pin queues, and room is checked when an
  // operation is taken.
  wire unused_ok = &{1'b0, sess_in_ready, pin_in_ready, body[255:244],
      x_item_reg[`BSR_CI_W-1:`BSR_LI_BODY_W], 1'b0};

  always @(posedge clk) begin
    if (take_any) begin
      x_slot_reg <= r_slot;
      x_item_reg <= s_txreq_data;
      x_end_index_reg <= s_end_index;
      x_end_reason_reg <= s_end_reason;
      x_pool_qpn_reg <= pool_out_qpn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg <= 1'b0;
      x_op_reg <= OP_ITEM;
      sess_valid_reg <= {NUM_SESS{1'b0}};
      tokens_reg <= {TOKEN_W{1'b0}};
    end else begin
      x_valid_reg <= take_any;
      if (take_end) begin
        x_op_reg <= OP_END;
      end else if (take_fail) begin
        x_op_reg <= OP_FAIL;
      end else if (take_pool) begin
        x_op_reg <= OP_POOL;
      end else begin
        x_op_reg <= OP_ITEM;
      end
      sess_valid_reg <= sess_valid_next;
      sess_slot_reg <= sess_slot_next;
      tokens_reg <= tokens_next;
    end
  end

endmodule
