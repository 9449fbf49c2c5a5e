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
    output wire [          255:0] s_wb_data,

    input wire rec_free,

    // session end requests
    input  wire              s_end_valid,
    output wire              s_end_ready,
    input  wire [SESS_W-1:0] s_end_index,
    input  wire [       2:0] s_end_reason,

    // session snapshot
    output wire [    SESS_W-1:0] snap_index,
    input  wire [`BSR_QPN_W-1:0] snap_qpn,
    input  wire [`BSR_IDX_W-1:0] snap_prod,
    input  wire [`BSR_IDX_W-1:0] snap_tx,
    input  wire [`BSR_IDX_W-1:0] snap_new,
    input  wire [`BSR_PSN_W-1:0] snap_psn,
    input  wire [`BSR_SSN_W-1:0] snap_ssn,
    input  wire [`BSR_LEN_W-1:0] snap_offset,
    input  wire [           7:0] snap_gen,
    input  wire                  snap_sent,
    input  wire                  snap_credit_seen,
    input  wire [           4:0] snap_ord_started,
    input  wire                  snap_fence,
    input  wire                  snap_resend,

    // session create
    output reg                   create_valid,
    output reg [     SESS_W-1:0] create_index,
    output reg [ `BSR_QPN_W-1:0] create_qpn,
    output reg [`BSR_SLOT_W-1:0] create_slot,
    output reg [            2:0] create_pmtu,
    output reg [  `BSR_PD_W-1:0] create_pd,
    output reg [`BSR_ADDR_W-1:0] create_sq_base,
    output reg [            4:0] create_sq_log,
    output reg [           33:0] create_quantum,
    output reg [ `BSR_IDX_W-1:0] create_prod,
    output reg [ `BSR_IDX_W-1:0] create_tx,
    output reg [ `BSR_IDX_W-1:0] create_new,
    output reg [ `BSR_PSN_W-1:0] create_psn,
    output reg [ `BSR_SSN_W-1:0] create_ssn,
    output reg [ `BSR_LEN_W-1:0] create_offset,
    output reg [ `BSR_SSN_W-1:0] create_retired,
    output reg [ `BSR_PSN_W-1:0] create_una,
    output reg [            7:0] create_gen,
    output reg [            4:0] create_max_ord,
    output reg [            4:0] create_ord_started,
    output reg [            4:0] create_ord_done,
    output reg                   create_resend,

    // updates forwarded to a running session
    output reg                  fwd_prod_valid,
    output reg                  fwd_credit_valid,
    output reg                  fwd_pos_valid,
    output reg [    SESS_W-1:0] fwd_index,
    output reg [`BSR_IDX_W-1:0] fwd_prod,
    output reg [`BSR_SSN_W-1:0] fwd_retired,
    output reg [`BSR_PSN_W-1:0] fwd_una,
    output reg [`BSR_IDX_W-1:0] fwd_tx,
    output reg [`BSR_PSN_W-1:0] fwd_psn,
    output reg [`BSR_SSN_W-1:0] fwd_ssn,
    output reg [`BSR_LEN_W-1:0] fwd_offset,
    output reg [           7:0] fwd_gen,
    output reg [           4:0] fwd_ord_done,
    output reg                  fwd_resend,

    output reg              release_valid,
    output reg [SESS_W-1:0] release_index,

    // rewind generation per slot
    output reg                   gen_wr_en,
    output reg [`BSR_SLOT_W-1:0] gen_wr_slot,
    output reg [            7:0] gen_wr_data,

    // payload read of the first packet after a rewind
    output reg             m_prefetch_valid,
    input  wire            m_prefetch_ready,
    output reg  [PF_W-1:0] m_prefetch_data,

    output wire                  m_sess_valid,
    input  wire                  m_sess_ready,
    output wire [`BSR_QPN_W-1:0] m_sess_qpn,
    output wire [           1:0] m_sess_status,

    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // SQ flush ranges to the completion engine
    output wire                 m_range_valid,
    input  wire                 m_range_ready,
    output wire [`BSR_FR_W-1:0] m_range_data
);

  // session-end reasons from the segmenter
  localparam [2:0] END_NORMAL = 3'd0;
  localparam [2:0] END_BLOCK = 3'd1;
  localparam [2:0] END_POOL = 3'd2;
  localparam [2:0] END_FAIL = 3'd3;
  localparam [2:0] END_ORD = 3'd4;

  // session-end status toward the scheduler
  localparam [1:0] SESS_IDLE = 2'd0;
  localparam [1:0] SESS_MORE = 2'd1;
  localparam [1:0] SESS_BLOCKED = 2'd2;
  localparam [1:0] SESS_WAKE = 2'd3;

  // pipeline operations
  localparam [2:0] OP_ITEM = 3'd0;
  localparam [2:0] OP_FILL = 3'd1;
  localparam [2:0] OP_WB = 3'd2;
  localparam [2:0] OP_END = 3'd3;
  localparam [2:0] OP_POOL = 3'd4;

  // transmit slice fields, bit ranges within the 256-bit slice
  localparam SL_PSN = 0;
  localparam SL_SSN = 24;
  localparam SL_PROD = 48;
  localparam SL_TX = 64;
  localparam SL_NEW = 80;
  localparam SL_OFFSET = 96;
  localparam SL_RETIRED = 128;
  localparam SL_UNA = 152;
  localparam SL_BLOCKED = 176;
  localparam SL_ORD_STARTED = 177;
  localparam SL_ORD_DONE = 182;
  localparam SL_ORD_WAIT = 187;
  localparam SL_FENCE_WAIT = 188;
  localparam SL_RESEND = 189;
  localparam SL_FLUSHED = 190;
  localparam SLICE_W = 256;

  // In host memory the slice keeps the SSN of the last WQE started and the
  // count of unacknowledged PSNs, so that an all-zero slice is a new QP.
  // Convert to the next SSN and the oldest unacknowledged PSN on fill.
  wire [`BSR_SSN_W-1:0] fill_ssn_next = s_fill_data[`BSR_CTX_TX_SLICE*8+SL_SSN+:24] + 24'd1;
  wire [`BSR_PSN_W-1:0] fill_una =
      s_fill_data[`BSR_CTX_TX_SLICE*8+SL_PSN+:24] - s_fill_data[`BSR_CTX_TX_SLICE*8+SL_UNA+:24];
  localparam GEN_W = 8;
  localparam WORD_W = SLICE_W + GEN_W;

  // configuration copy fields
  localparam CF_PMTU = 0;
  localparam CF_PD = 3;
  localparam CF_SQ_BASE = 27;
  localparam CF_SQ_LOG = 91;
  localparam CF_WEIGHT = 96;
  localparam CF_MAX_ORD = 104;
  localparam CF_SEND_CQN = 109;
  localparam CFG_W = 121;

  localparam SLOT_W = `BSR_SLOT_W;
  localparam NUM_SLOTS = `BSR_NUM_SLOTS;
  localparam TOKEN_W = `BSR_REC_W + 1;
  localparam [TOKEN_W-1:0] TOKEN_MAX = `BSR_NUM_REC;
  localparam [SESS_W:0] SESS_LIMIT = NUM_SESS;

  integer i;

  // input item fields
  wire [`BSR_LK_W-1:0] in_kind = s_txreq_data[`BSR_CI_KIND];
  wire [SLOT_W-1:0] in_slot = s_txreq_data[`BSR_CI_SLOT];
  wire in_is_grant = in_kind == `BSR_LK_GRANT;

  // pipeline registers
  reg x_valid_reg;
  reg [2:0] x_op_reg;
  reg [SLOT_W-1:0] x_slot_reg;
  reg [`BSR_CI_W-1:0] x_item_reg;
  reg [SESS_W-1:0] x_end_index_reg;
  reg [2:0] x_end_reason_reg;
  reg [`BSR_QPN_W-1:0] x_pool_qpn_reg;

  reg fill_done_reg;
  reg wb_done_reg;
  reg wb_form_reg;
  reg [SLICE_W-1:0] wb_data_reg;

  reg last_valid_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [WORD_W-1:0] last_word_reg;

  reg [NUM_SESS-1:0] sess_valid_reg;
  reg [SLOT_W*NUM_SESS-1:0] sess_slot_reg;
  reg [SESS_W:0] sess_count_reg;
  reg [TOKEN_W-1:0] tokens_reg;

  // input selection
  wire pool_out_valid;
  wire [`BSR_QPN_W-1:0] pool_out_qpn;
  wire pool_in_ready;
  wire sess_in_ready;
  wire pin_in_ready;
  wire room_out;
  wire grant_room = sess_count_reg + {{SESS_W{1'b0}},
      x_valid_reg && x_op_reg == OP_ITEM && x_item_reg[`BSR_CI_KIND] == `BSR_LK_GRANT} < SESS_LIMIT;
  wire fill_busy = x_valid_reg && x_op_reg == OP_FILL;
  wire wb_busy = (x_valid_reg && x_op_reg == OP_WB) || wb_form_reg;

  wire take_fill = !rst && s_fill_valid && !fill_done_reg && !fill_busy;
  wire take_wb = !rst && !take_fill && s_wb_valid && !wb_done_reg && !wb_busy;
  wire take_end = !rst && !take_fill && !take_wb && s_end_valid && room_out;
  wire take_pool = !rst && !take_fill && !take_wb && !take_end && pool_out_valid &&
      tokens_reg != {TOKEN_W{1'b0}} && room_out;
  wire take_item = !rst && !take_fill && !take_wb && !take_end && !take_pool && s_txreq_valid &&
      room_out && (!in_is_grant || grant_room);
  wire take_any = take_fill || take_wb || take_end || take_pool || take_item;

  assign s_txreq_ready = take_item;
  assign s_end_ready = take_end;
  assign s_fill_ready = fill_done_reg;
  assign s_wb_ready = wb_done_reg;
  assign s_wb_data = wb_data_reg;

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

  reg [SLOT_W-1:0] r_slot;
  always @(*) begin
    r_slot = in_slot;
    if (take_fill) begin
      r_slot = s_fill_slot;
    end else if (take_wb) begin
      r_slot = s_wb_slot;
    end else if (take_end) begin
      r_slot = end_slot;
    end
  end

  // slice and configuration RAMs
  wire [WORD_W-1:0] slice_rd_data;
  wire [CFG_W-1:0] cfg_rd_data;
  reg slice_wr_en;
  reg [WORD_W-1:0] slice_wr_data;
  reg cfg_wr_en;
  reg [CFG_W-1:0] cfg_wr_data;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(WORD_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(slice_wr_en),
      .wr_addr(x_slot_reg),
      .wr_data(slice_wr_data),
      .rd_en(take_any),
      .rd_addr(r_slot),
      .rd_data(slice_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(cfg_wr_en),
      .wr_addr(x_slot_reg),
      .wr_data(cfg_wr_data),
      .rd_en(take_any),
      .rd_addr(r_slot),
      .rd_data(cfg_rd_data)
  );

  // execute stage
  wire [WORD_W-1:0] word = (last_valid_reg && last_slot_reg == x_slot_reg) ?
      last_word_reg : slice_rd_data;
  wire [`BSR_LI_BODY_W-1:0] body = x_item_reg[`BSR_LI_BODY_W-1:0];
  wire [`BSR_LK_W-1:0] x_kind = x_item_reg[`BSR_CI_KIND];
  wire [`BSR_QPN_W-1:0] x_qpn = x_item_reg[`BSR_CI_QPN];
  wire [`BSR_QPS_W-1:0] x_state = x_item_reg[`BSR_CI_STATE];
  wire [GEN_W-1:0] word_gen = word[SLICE_W+:GEN_W];
  wire [7:0] weight = cfg_rd_data[CF_WEIGHT+:8];
  wire [7:0] weight_used = (weight == 8'd0) ? 8'd1 : weight;
  wire [31:0] quantum_scaled = body[23:0] * weight_used;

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
  wire rew_prefetch = x_state == `BSR_QPS_RTS && rew_has_pay && rew_left && m_prefetch_ready;

  always @(*) begin
    m_prefetch_data = {PF_W{1'b0}};
    m_prefetch_data[PF_SLOT+:`BSR_SLOT_W] = x_slot_reg;
    m_prefetch_data[PF_GEN+:GEN_W] = word_gen + 8'd1;
    m_prefetch_data[PF_QPN+:`BSR_QPN_W] = x_qpn;
    m_prefetch_data[PF_PD+:`BSR_PD_W] = cfg_rd_data[CF_PD+:24];
    m_prefetch_data[PF_PSN+:`BSR_PSN_W] = body[`BSR_LB_REW_PSN];
    m_prefetch_data[PF_LADDR+:`BSR_ADDR_W] = body[`BSR_LB_REW_LADDR];
    m_prefetch_data[PF_LKEY+:`BSR_KEY_W] = body[`BSR_LB_REW_LKEY];
    m_prefetch_data[PF_LEN+:`BSR_LEN_W] = body[`BSR_LB_REW_LEN];
    m_prefetch_data[PF_OFFSET+:`BSR_LEN_W] = body[`BSR_LB_REW_OFFSET];
    m_prefetch_data[PF_PMTU+:3] = cfg_rd_data[CF_PMTU+:3];
  end

  // outstanding Reads and Atomics after a credit
  wire [4:0] max_ord = cfg_rd_data[CF_MAX_ORD+:5];
  wire [4:0] max_ord_used = (max_ord == 5'd0) ? 5'd1 : max_ord;
  wire [4:0] ord_done_credit = word[SL_ORD_DONE+:5] + body[`BSR_LB_CREDIT_ORD];
  wire [4:0] ord_left = word[SL_ORD_STARTED+:5] - ord_done_credit;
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
  wire [`BSR_IDX_W-1:0] pos_tx = hit ? snap_tx : word[SL_TX+:16];
  wire [`BSR_IDX_W-1:0] pos_new = hit ? snap_new : word[SL_NEW+:16];
  wire [`BSR_IDX_W-1:0] adv_ahead = body[63:48] - pos_tx;
  wire [`BSR_IDX_W-1:0] new_ahead = pos_new - pos_tx;
  wire adv_moves = adv_ahead != 16'd0 && adv_ahead <= new_ahead;

  reg [1:0] end_status;
  reg sess_push;
  reg [`BSR_QPN_W-1:0] sess_qpn;
  reg [1:0] sess_status;
  reg pin_push;
  reg range_push;
  reg [`BSR_IDX_W-1:0] range_first;
  reg [`BSR_IDX_W-1:0] range_end;
  reg pool_push;
  reg pool_pop;
  reg fill_done_next;
  reg wb_done_next;

  always @(*) begin
    slice_wr_en = 1'b0;
    slice_wr_data = word;
    cfg_wr_en = 1'b0;
    cfg_wr_data = {CFG_W{1'b0}};
    create_valid = 1'b0;
    create_index = free_index;
    create_qpn = x_qpn;
    create_slot = x_slot_reg;
    create_pmtu = cfg_rd_data[CF_PMTU+:3];
    create_pd = cfg_rd_data[CF_PD+:24];
    create_sq_base = cfg_rd_data[CF_SQ_BASE+:64];
    create_sq_log = cfg_rd_data[CF_SQ_LOG+:5];
    create_quantum = {2'b00, quantum_scaled};
    create_prod = word[SL_PROD+:16];
    create_tx = word[SL_TX+:16];
    create_new = word[SL_NEW+:16];
    create_psn = word[SL_PSN+:24];
    create_ssn = word[SL_SSN+:24];
    create_offset = word[SL_OFFSET+:32];
    create_retired = word[SL_RETIRED+:24];
    create_una = word[SL_UNA+:24];
    create_gen = word_gen;
    create_max_ord = max_ord_used;
    create_ord_started = word[SL_ORD_STARTED+:5];
    create_ord_done = word[SL_ORD_DONE+:5];
    create_resend = word[SL_RESEND];
    fwd_prod_valid = 1'b0;
    fwd_credit_valid = 1'b0;
    fwd_pos_valid = 1'b0;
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
    sess_push = 1'b0;
    sess_qpn = x_qpn;
    sess_status = SESS_IDLE;
    pin_push = 1'b0;
    range_push = 1'b0;
    range_first = word[SL_PROD+:16];
    range_end = body[`BSR_LB_DB_INDEX];
    pool_push = 1'b0;
    pool_pop = take_pool;
    end_status = SESS_IDLE;
    fill_done_next = fill_done_reg && s_fill_valid;
    wb_done_next = (wb_done_reg || wb_form_reg) && s_wb_valid;

    if (x_valid_reg) begin
      case (x_op_reg)
        OP_FILL: begin
          slice_wr_en = 1'b1;
          slice_wr_data = {{GEN_W{1'b0}}, s_fill_data[`BSR_CB_TX_SLICE]};
          slice_wr_data[SL_SSN+:24] = fill_ssn_next;
          slice_wr_data[SL_UNA+:24] = fill_una;
          slice_wr_data[SL_RESEND] = 1'b0;
          cfg_wr_en = 1'b1;
          cfg_wr_data[CF_PMTU+:3] = s_fill_data[`BSR_CB_PMTU];
          cfg_wr_data[CF_PD+:24] = s_fill_data[`BSR_CB_PD];
          cfg_wr_data[CF_SQ_BASE+:64] = s_fill_data[`BSR_CB_SQ_BASE];
          cfg_wr_data[CF_SQ_LOG+:5] = s_fill_data[`BSR_CB_SQ_LOG];
          cfg_wr_data[CF_WEIGHT+:8] = s_fill_data[`BSR_CB_WEIGHT];
          cfg_wr_data[CF_MAX_ORD+:5] = s_fill_data[`BSR_CB_MAX_ORD];
          cfg_wr_data[CF_SEND_CQN+:`BSR_CQN_W] = s_fill_data[`BSR_CB_SEND_CQN];
          gen_wr_en = 1'b1;
          gen_wr_data = {GEN_W{1'b0}};
          fill_done_next = s_fill_valid;
        end

        OP_WB: begin
          // the word is captured for the writeback below
        end

        OP_POOL: begin
          sess_push = 1'b1;
          sess_qpn = x_pool_qpn_reg;
          sess_status = SESS_WAKE;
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
          slice_wr_en = 1'b1;
          slice_wr_data[SL_PSN+:24] = snap_psn;
          slice_wr_data[SL_SSN+:24] = snap_ssn;
          slice_wr_data[SL_TX+:16] = snap_tx;
          slice_wr_data[SL_NEW+:16] = snap_new;
          slice_wr_data[SL_OFFSET+:32] = snap_offset;
          slice_wr_data[SL_BLOCKED] = x_end_reason_reg == END_BLOCK && end_status == SESS_BLOCKED;
          slice_wr_data[SL_ORD_STARTED+:5] = snap_ord_started;
          slice_wr_data[SL_ORD_WAIT] = x_end_reason_reg == END_ORD && end_status == SESS_BLOCKED;
          slice_wr_data[SL_FENCE_WAIT] = snap_fence;
          slice_wr_data[SL_RESEND] = 1'b0;
          slice_wr_data[SLICE_W+:GEN_W] = snap_gen;
          if (snap_resend) begin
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
              slice_wr_data[SL_PROD+:16] = body[`BSR_LB_DB_INDEX];
              fwd_prod_valid = hit;
              pin_push = 1'b1;

              // WQEs posted in ERR after the first flush range
              range_push = x_state == `BSR_QPS_ERR && word[SL_FLUSHED] &&
                  word[SL_PROD+:16] != body[`BSR_LB_DB_INDEX];
            end

            `BSR_LK_FLUSH: begin
              slice_wr_en = 1'b1;
              slice_wr_data[SL_FLUSHED] = 1'b1;
              range_first = body[`BSR_LB_DB_INDEX];
              range_end = word[SL_PROD+:16];
              range_push = !word[SL_FLUSHED] && body[`BSR_LB_DB_INDEX] != word[SL_PROD+:16];
              pin_push = 1'b1;
            end

            `BSR_LK_CREDIT: begin
              slice_wr_en = 1'b1;
              slice_wr_data[SL_RETIRED+:24] = body[`BSR_LB_CREDIT_SSN];
              slice_wr_data[SL_UNA+:24] = body[`BSR_LB_CREDIT_PSN];
              slice_wr_data[SL_BLOCKED] = 1'b0;
              slice_wr_data[SL_ORD_DONE+:5] = ord_done_credit;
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
              slice_wr_data[SL_PSN+:24] = body[`BSR_LB_REW_PSN];
              slice_wr_data[SL_SSN+:24] = body[`BSR_LB_REW_SSN];
              slice_wr_data[SL_TX+:16] = body[`BSR_LB_REW_SQ_IDX];
              slice_wr_data[SL_OFFSET+:32] = body[`BSR_LB_REW_OFFSET];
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
                slice_wr_data[SL_PSN+:24] = body[`BSR_LB_ADV_PSN];
                slice_wr_data[SL_SSN+:24] = body[`BSR_LB_ADV_SSN];
                slice_wr_data[SL_TX+:16] = body[`BSR_LB_ADV_SQ_IDX];
                slice_wr_data[SL_OFFSET+:32] = {`BSR_LEN_W{1'b0}};
                slice_wr_data[SL_RESEND] = 1'b0;
                slice_wr_data[SLICE_W+:GEN_W] = word_gen + 1'b1;
                gen_wr_en = 1'b1;
                fwd_pos_valid = hit;
              end
            end

            `BSR_LK_GRANT: begin
              if (x_state == `BSR_QPS_RTS) begin
                slice_wr_en = 1'b1;
                slice_wr_data[SL_BLOCKED] = 1'b0;
                slice_wr_data[SL_ORD_WAIT] = 1'b0;
                slice_wr_data[SL_RESEND] = 1'b0;
                create_valid = 1'b1;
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
    end
  end

  // session table
  reg [NUM_SESS-1:0] sess_valid_next;
  reg [SLOT_W*NUM_SESS-1:0] sess_slot_next;
  reg [SESS_W:0] sess_count_next;
  reg [TOKEN_W-1:0] tokens_next;

  always @(*) begin
    sess_valid_next = sess_valid_reg;
    sess_slot_next  = sess_slot_reg;
    sess_count_next = sess_count_reg;
    if (create_valid) begin
      sess_valid_next[create_index] = 1'b1;
      sess_slot_next[create_index*SLOT_W+:SLOT_W] = x_slot_reg;
    end
    if (release_valid) begin
      sess_valid_next[release_index] = 1'b0;
    end
    if (create_valid && !release_valid) begin
      sess_count_next = sess_count_reg + 1'b1;
    end else if (release_valid && !create_valid) begin
      sess_count_next = sess_count_reg - 1'b1;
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
      .m_sess_valid(m_sess_valid),
      .m_sess_ready(m_sess_ready),
      .m_sess_qpn(m_sess_qpn),
      .m_sess_status(m_sess_status),
      .pin_push(pin_push),
      .pin_in_ready(pin_in_ready),
      .pin_slot(x_slot_reg),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .range_push(range_push),
      .range_qpn(x_qpn),
      .range_cqn(cfg_rd_data[CF_SEND_CQN+:`BSR_CQN_W]),
      .range_base(cfg_rd_data[CF_SQ_BASE+:64]),
      .range_log(cfg_rd_data[CF_SQ_LOG+:5]),
      .range_first(range_first),
      .range_end(range_end),
      .m_range_valid(m_range_valid),
      .m_range_ready(m_range_ready),
      .m_range_data(m_range_data)
  );

  // The checker reads the ready of the session and pin queues, and room is checked when an
  // operation is taken.
  wire unused_ok = &{1'b0, sess_in_ready, pin_in_ready, body[255:244],
      s_fill_data, x_item_reg[`BSR_CI_W-1:`BSR_LI_BODY_W], 1'b0};

  always @(posedge clk) begin
    if (take_any) begin
      x_slot_reg <= r_slot;
      x_item_reg <= s_txreq_data;
      x_end_index_reg <= s_end_index;
      x_end_reason_reg <= s_end_reason;
      x_pool_qpn_reg <= pool_out_qpn;
    end
    if (slice_wr_en) begin
      last_word_reg <= slice_wr_data;
    end
    // Capture the merged word first and form the SSN and unacknowledged
    // counts from it in the next cycle, so that the slot compare of the merge
    // is not in series with the subtractions.
    if (x_valid_reg && x_op_reg == OP_WB) begin
      wb_data_reg <= word[SLICE_W-1:0];
    end
    if (wb_form_reg) begin
      wb_data_reg[SL_SSN+:24] <= wb_data_reg[SL_SSN+:24] - 24'd1;
      wb_data_reg[SL_UNA+:24] <= wb_data_reg[SL_PSN+:24] - wb_data_reg[SL_UNA+:24];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg <= 1'b0;
      x_op_reg <= OP_ITEM;
      fill_done_reg <= 1'b0;
      wb_done_reg <= 1'b0;
      wb_form_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      last_slot_reg <= {SLOT_W{1'b0}};
      sess_valid_reg <= {NUM_SESS{1'b0}};
      sess_slot_reg <= {SLOT_W * NUM_SESS{1'b0}};
      sess_count_reg <= {(SESS_W + 1) {1'b0}};
      tokens_reg <= {TOKEN_W{1'b0}};
    end else begin
      x_valid_reg <= take_any;
      if (take_fill) begin
        x_op_reg <= OP_FILL;
      end else if (take_wb) begin
        x_op_reg <= OP_WB;
      end else if (take_end) begin
        x_op_reg <= OP_END;
      end else if (take_pool) begin
        x_op_reg <= OP_POOL;
      end else begin
        x_op_reg <= OP_ITEM;
      end
      fill_done_reg <= fill_done_next;
      wb_done_reg <= wb_done_next;
      wb_form_reg <= x_valid_reg && x_op_reg == OP_WB;
      last_valid_reg <= slice_wr_en;
      if (slice_wr_en) begin
        last_slot_reg <= x_slot_reg;
      end
      sess_valid_reg <= sess_valid_next;
      sess_slot_reg <= sess_slot_next;
      sess_count_reg <= sess_count_next;
      tokens_reg <= tokens_next;
    end
  end

endmodule
