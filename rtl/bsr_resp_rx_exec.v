// Responder receive execute stage

`include "bsr_defs.vh"

module bsr_resp_rx_exec #(
    parameter CTX_W = 723,
    parameter SRQ_W = 337,
    parameter EV_DATA_W = 256,
    parameter PARK_TAG_W = 6
) (
    // event at the execute stage
    input wire ev_valid,
    input wire [1:0] ev_kind,
    input wire [`BSR_CI_W-1:0] ev_item,
    input wire ev_replay,
    input wire [PARK_TAG_W-1:0] ev_park_tag,
    input wire [`BSR_SLOT_W-1:0] ev_slot,
    input wire [`BSR_SRQN_W-1:0] ev_srqn,
    input wire ev_is_srq,
    input wire [EV_DATA_W-1:0] ev_data,
    input wire [CTX_W-1:0] ctx,
    input wire [SRQ_W-1:0] srq,
    input wire fence,

    // park lookup for ev_slot
    input wire park_hit,
    input wire [PARK_TAG_W-1:0] park_hit_tag,
    input wire park_hit_waiting,

    // SRQ number of the context read at the previous stage
    input wire [CTX_W-1:0] lookup_ctx,
    output wire [`BSR_SRQN_W-1:0] lookup_srqn,

    // fill and writeback layouts
    input wire [`BSR_CTX_W-1:0] fill_data,
    output wire [CTX_W-1:0] fill_word,

    // next state
    output reg ctx_we,
    output reg [CTX_W-1:0] ctx_next,
    output reg srq_we,
    output reg [SRQ_W-1:0] srq_next,

    // job to placement
    output reg job_valid,
    output reg [2:0] job_kind,
    output reg job_pin,
    output reg job_handle_valid,
    output reg job_place,
    output reg [`BSR_KEY_W-1:0] job_key,
    output reg [`BSR_PD_W-1:0] job_pd,
    output reg [`BSR_ACC_W-1:0] job_access,
    output reg [`BSR_ADDR_W-1:0] job_va_base,
    output reg [`BSR_LEN_W-1:0] job_va_offset,
    output reg [`BSR_LEN_W-1:0] job_check_len,
    output reg [1:0] job_resp,
    output reg [`BSR_PSN_W-1:0] job_psn,
    output reg [`BSR_MSN_W-1:0] job_msn,
    output wire [`BSR_MSN_W-1:0] job_msn_prev,
    output reg [7:0] job_syn,
    output reg job_ack_now,
    output reg job_err,
    output reg [7:0] job_fail_syn,
    output reg [7:0] job_fail_status,
    output reg job_cqe,
    output reg job_wqe_bound,
    output reg [7:0] job_cq_opcode,
    output reg [7:0] job_cq_status,
    output reg [7:0] job_cq_flags,
    output reg [63:0] job_cq_wr_id,
    output reg [`BSR_LEN_W-1:0] job_cq_byte_len,
    output reg [`BSR_IDX_W-1:0] job_cq_wqe_idx,
    output reg [`BSR_CQN_W-1:0] job_cq_cqn,

    // receive WQE fetch
    output reg fetch_valid,
    output reg fetch_is_srq,
    output reg [`BSR_ADDR_W-1:0] fetch_base,
    output reg [4:0] fetch_log,
    output reg [`BSR_IDX_W-1:0] fetch_index,

    // park actions
    output reg park_push,
    output reg park_open,
    output reg park_rewait,
    output reg park_commit,
    output reg park_key_srq,
    output reg [`BSR_SLOT_W-1:0] park_key,
    output reg wake_valid,
    output reg wake_is_srq,
    output reg [`BSR_SLOT_W-1:0] wake_key,

    // error fence and statistics
    output reg fence_set,
    output reg stat_dup,
    output reg stat_oos,
    output reg stat_nak_seq,
    output reg stat_rnr,
    output reg stat_nak_err
);

  // event kinds
  localparam [1:0] EV_ITEM = 2'd0;
  localparam [1:0] EV_ARRIVE = 2'd1;
  localparam [1:0] EV_SRQ_DB = 2'd2;

  // job kinds and responses
  localparam [2:0] JOB_NULL = 3'd0;
  localparam [2:0] JOB_SEND = 3'd1;
  localparam [2:0] JOB_WRITE = 3'd2;
  localparam [2:0] JOB_READ = 3'd3;
  localparam [2:0] JOB_ATOMIC = 3'd4;
  localparam [2:0] JOB_DUP = 3'd5;
  localparam [1:0] RESP_NONE = 2'd0;
  localparam [1:0] RESP_ACK = 2'd1;
  localparam [1:0] RESP_NAK = 2'd2;
  localparam [1:0] RESP_QUEUE = 2'd3;

  // message in progress
  localparam [1:0] MSG_NONE = 2'd0;
  localparam [1:0] MSG_SEND = 2'd1;
  localparam [1:0] MSG_WRITE = 2'd2;

  // context word: slice
  localparam SL_EPSN = 0;
  localparam SL_MSN = 24;
  localparam SL_NAKS = 48;
  localparam SL_MSG = 49;
  localparam SL_CONS = 51;
  localparam SL_PROD = 67;
  localparam SL_WIDX = 83;
  localparam SL_WRID = 99;
  localparam SL_ADDR = 163;
  localparam SL_KEY = 227;
  localparam SL_LEN = 259;
  localparam SL_OFF = 291;

  // context word: configuration copied at fill
  localparam CF_RQBASE = 384;
  localparam CF_RQLOG = 448;
  localparam CF_SRQN = 453;
  localparam CF_USESRQ = 463;
  localparam CF_MINRNR = 464;
  localparam CF_PD = 469;
  localparam CF_ACCESS = 493;
  localparam CF_CQN = 497;
  localparam CF_PMTU = 509;
  localparam CFG_END = 512;

  // context word: on-chip window, cleared at fill
  localparam DY_WVALID = 512;
  localparam DY_WPEND = 513;
  localparam DY_WERR = 514;
  localparam DY_WQE = 515;
  localparam DY_QPN = 707;

  // SRQ word
  localparam SQ_BASE = 0;
  localparam SQ_LOG = 64;
  localparam SQ_PD = 69;
  localparam SQ_LIMIT = 93;
  localparam SQ_VALID = 109;
  localparam SQ_PROD = 110;
  localparam SQ_CONS = 126;
  localparam SQ_WVALID = 142;
  localparam SQ_WPEND = 143;
  localparam SQ_WERR = 144;
  localparam SQ_WQE = 145;

  // arrival event data
  localparam AR_WQE = 0;
  localparam AR_INDEX = 192;
  localparam AR_ERR = 208;
  localparam AR_QPN = 209;
  localparam WQE_W = 192;

  localparam PSN_W = `BSR_PSN_W;
  localparam IDX_W = `BSR_IDX_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam [7:0] SYN_NAK_SEQ = {`BSR_SYN_NAK, `BSR_NAK_PSN_SEQ};
  localparam [7:0] SYN_INV_REQ = {`BSR_SYN_NAK, `BSR_NAK_INV_REQ};
  localparam [7:0] SYN_REM_ACCESS = {`BSR_SYN_NAK, `BSR_NAK_REM_ACCESS};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};
  localparam [7:0] FLAG_IMM = 8'd1 << `BSR_CQE_FLAG_IMM;
  localparam [7:0] FLAG_SOLICITED = 8'd1 << `BSR_CQE_FLAG_SOLICITED;

  assign lookup_srqn = lookup_ctx[CF_SRQN+:`BSR_SRQN_W];

  wire [7:0] fill_qpflags = fill_data[`BSR_CB_QPFLAGS];

  // build the context word from a fill
  assign fill_word = {
    {(CTX_W - CFG_END) {1'b0}},
    fill_data[`BSR_CB_PMTU],
    fill_data[`BSR_CB_RECV_CQN],
    fill_data[`BSR_CB_ACCESS],
    fill_data[`BSR_CB_PD],
    fill_data[`BSR_CB_MIN_RNR],
    fill_qpflags[`BSR_QPF_SRQ],
    fill_data[`BSR_CB_SRQN],
    fill_data[`BSR_CB_RQ_LOG],
    fill_data[`BSR_CB_RQ_BASE],
    fill_data[`BSR_CB_RX_SLICE]
  };


  // item fields
  wire [`BSR_PH_W-1:0] header = ev_item[`BSR_PH_W-1:0];
  wire [7:0] opcode = header[`BSR_PH_OPCODE];
  wire [PSN_W-1:0] psn = header[`BSR_PH_PSN];
  wire ack_request = header[`BSR_PH_ACKREQ];
  wire [7:0] se_flag = header[`BSR_PH_SE] ? FLAG_SOLICITED : 8'd0;
  wire [`BSR_PKTLEN_W-1:0] paylen = header[`BSR_PH_PAYLEN];
  wire [LEN_W-1:0] paylen_wide = {{(LEN_W - `BSR_PKTLEN_W) {1'b0}}, paylen};
  wire [`BSR_LEN_W-1:0] dmalen = header[`BSR_PH_DMALEN];
  wire [`BSR_ADDR_W-1:0] reth_va = header[`BSR_PH_VA];
  wire [`BSR_KEY_W-1:0] reth_rkey = header[`BSR_PH_RKEY];
  wire item_net = ev_item[`BSR_CI_NET];
  wire [`BSR_LK_W-1:0] item_kind = ev_item[`BSR_CI_KIND];
  wire [`BSR_QPS_W-1:0] item_state = ev_item[`BSR_CI_STATE];
  wire [`BSR_QPN_W-1:0] item_qpn = ev_item[`BSR_CI_QPN];
  wire [IDX_W-1:0] db_index = ev_item[`BSR_LB_DB_INDEX];

  // slice and configuration fields
  wire [PSN_W-1:0] epsn = ctx[SL_EPSN+:PSN_W];
  wire [`BSR_MSN_W-1:0] msn = ctx[SL_MSN+:`BSR_MSN_W];
  wire nak_sent = ctx[SL_NAKS];
  wire [1:0] msg = ctx[SL_MSG+:2];
  wire [IDX_W-1:0] rq_cons = ctx[SL_CONS+:IDX_W];
  wire [IDX_W-1:0] rq_prod = ctx[SL_PROD+:IDX_W];
  wire [IDX_W-1:0] bound_idx = ctx[SL_WIDX+:IDX_W];
  wire [63:0] bound_wr_id = ctx[SL_WRID+:64];
  wire [`BSR_ADDR_W-1:0] bound_addr = ctx[SL_ADDR+:`BSR_ADDR_W];
  wire [`BSR_KEY_W-1:0] bound_key = ctx[SL_KEY+:`BSR_KEY_W];
  wire [LEN_W-1:0] bound_len = ctx[SL_LEN+:LEN_W];
  wire [LEN_W-1:0] bound_off = ctx[SL_OFF+:LEN_W];
  wire [`BSR_ADDR_W-1:0] rq_base = ctx[CF_RQBASE+:`BSR_ADDR_W];
  wire [4:0] rq_log = ctx[CF_RQLOG+:5];
  wire use_srq = ctx[CF_USESRQ];
  wire [4:0] min_rnr = ctx[CF_MINRNR+:5];
  wire [`BSR_PD_W-1:0] qp_pd = ctx[CF_PD+:`BSR_PD_W];
  wire [`BSR_ACC_W-1:0] qp_access = ctx[CF_ACCESS+:`BSR_ACC_W];
  wire [`BSR_CQN_W-1:0] recv_cqn = ctx[CF_CQN+:`BSR_CQN_W];
  wire [2:0] pmtu = ctx[CF_PMTU+:3];
  wire qp_wvalid = ctx[DY_WVALID];
  wire qp_wpend = ctx[DY_WPEND];
  wire qp_werr = ctx[DY_WERR];
  wire [WQE_W-1:0] qp_wqe = ctx[DY_WQE+:WQE_W];
  wire [`BSR_QPN_W-1:0] ctx_qpn = ctx[DY_QPN+:`BSR_QPN_W];

  // SRQ fields
  wire [`BSR_ADDR_W-1:0] srq_base = srq[SQ_BASE+:`BSR_ADDR_W];
  wire [4:0] srq_log = srq[SQ_LOG+:5];
  wire srq_valid = srq[SQ_VALID];
  wire [IDX_W-1:0] srq_prod = srq[SQ_PROD+:IDX_W];
  wire [IDX_W-1:0] srq_cons = srq[SQ_CONS+:IDX_W];
  wire srq_wvalid = srq[SQ_WVALID];
  wire srq_wpend = srq[SQ_WPEND];
  wire srq_werr = srq[SQ_WERR];
  wire [WQE_W-1:0] srq_wqe = srq[SQ_WQE+:WQE_W];

  // arrival fields
  wire [WQE_W-1:0] arrive_wqe = ev_data[AR_WQE+:WQE_W];
  wire [IDX_W-1:0] arrive_index = ev_data[AR_INDEX+:IDX_W];
  wire arrive_err = ev_data[AR_ERR];
  wire [`BSR_QPN_W-1:0] arrive_qpn = ev_data[AR_QPN+:`BSR_QPN_W];

  // decode opcode
  wire op_send_first = opcode == `BSR_OP_SEND_FIRST;
  wire op_send_middle = opcode == `BSR_OP_SEND_MIDDLE;
  wire op_send_last_plain = (opcode == `BSR_OP_SEND_LAST) || (opcode == `BSR_OP_SEND_LAST_INV);
  wire op_send_last_imm = opcode == `BSR_OP_SEND_LAST_IMM;
  wire op_send_only_plain = (opcode == `BSR_OP_SEND_ONLY) || (opcode == `BSR_OP_SEND_ONLY_INV);
  wire op_send_only_imm = opcode == `BSR_OP_SEND_ONLY_IMM;
  wire op_send_last = op_send_last_plain || op_send_last_imm;
  wire op_send_only = op_send_only_plain || op_send_only_imm;
  wire op_write_first = opcode == `BSR_OP_WRITE_FIRST;
  wire op_write_middle = opcode == `BSR_OP_WRITE_MIDDLE;
  wire op_write_last_imm = opcode == `BSR_OP_WRITE_LAST_IMM;
  wire op_write_last = (opcode == `BSR_OP_WRITE_LAST) || op_write_last_imm;
  wire op_write_only_imm = opcode == `BSR_OP_WRITE_ONLY_IMM;
  wire op_write_only = (opcode == `BSR_OP_WRITE_ONLY) || op_write_only_imm;
  wire op_read = opcode == `BSR_OP_READ_REQ;
  wire op_atomic = (opcode == `BSR_OP_CMP_SWAP) || (opcode == `BSR_OP_FETCH_ADD);
  wire op_send = op_send_first || op_send_middle || op_send_last || op_send_only;
  wire op_write = op_write_first || op_write_middle || op_write_last || op_write_only;
  wire op_imm = op_send_last_imm || op_send_only_imm || op_write_last_imm || op_write_only_imm;
  wire op_starts = op_send_first || op_send_only || op_write_first || op_write_only ||
      op_read || op_atomic;
  wire op_ends = op_send_last || op_send_only || op_write_last || op_write_only;
  wire op_full_packet = op_send_first || op_send_middle || op_write_first || op_write_middle;
  wire op_binds = op_send_first || op_send_only || op_write_last_imm || op_write_only_imm;
  wire op_known = op_send || op_write || op_read || op_atomic;

  // classify PSN
  wire [PSN_W-1:0] psn_diff = psn - epsn;
  wire psn_new = psn_diff == {PSN_W{1'b0}};
  wire psn_dup = psn_diff[PSN_W-1];
  wire [PSN_W-1:0] epsn_prev = epsn - 1'b1;
  wire [PSN_W-1:0] epsn_inc = epsn + 1'b1;
  wire [`BSR_MSN_W-1:0] msn_inc = msn + 1'b1;

  // check opcode sequence and packet size
  wire [`BSR_PKTLEN_W-1:0] pmtu_bytes = {{(`BSR_PKTLEN_W - 8) {1'b0}}, 8'd128} << pmtu;
  wire seq_bad = !op_known || (op_starts && (msg != MSG_NONE)) ||
      ((op_send_middle || op_send_last) && (msg != MSG_SEND)) ||
      ((op_write_middle || op_write_last) && (msg != MSG_WRITE));
  wire size_bad = (op_full_packet && (paylen != pmtu_bytes)) ||
      ((op_send_last || op_send_only || op_write_last || op_write_only) && (paylen > pmtu_bytes));

  // receive WQE source
  wire [IDX_W-1:0] src_cons = use_srq ? srq_cons : rq_cons;
  wire [IDX_W-1:0] src_prod = use_srq ? srq_prod : rq_prod;
  wire src_wvalid = use_srq ? srq_wvalid : qp_wvalid;
  wire src_wpend = use_srq ? srq_wpend : qp_wpend;
  wire src_werr = use_srq ? srq_werr : qp_werr;
  wire [WQE_W-1:0] src_wqe = use_srq ? srq_wqe : qp_wqe;
  wire [IDX_W-1:0] src_cons_inc = src_cons + 1'b1;
  wire src_empty = src_cons == src_prod || (use_srq && !srq_valid);
  wire src_more = src_cons_inc != src_prod;

  // WQE of the message
  wire [63:0] wqe_wr_id = op_binds ? src_wqe[`BSR_RWQE_WR_ID] : bound_wr_id;
  wire [`BSR_ADDR_W-1:0] wqe_addr = op_binds ? src_wqe[`BSR_RWQE_LADDR] : bound_addr;
  wire [`BSR_KEY_W-1:0] wqe_key = op_binds ? src_wqe[`BSR_RWQE_LKEY] : bound_key;
  wire [LEN_W-1:0] wqe_len = op_binds ? src_wqe[`BSR_RWQE_LEN] : bound_len;
  wire [IDX_W-1:0] wqe_idx = op_binds ? src_cons : bound_idx;

  // message offsets
  wire [LEN_W-1:0] msg_off = (op_send_first || op_send_only || op_write_first || op_write_only) ?
      {LEN_W{1'b0}} : bound_off;
  wire [LEN_W-1:0] msg_end = msg_off + paylen_wide;
  wire [LEN_W-1:0] write_total = (op_write_first || op_write_only) ? dmalen : bound_len;
  wire [`BSR_ADDR_W-1:0] write_va = (op_write_first || op_write_only) ? reth_va : bound_addr;
  wire [`BSR_KEY_W-1:0] write_key = (op_write_first || op_write_only) ? reth_rkey : bound_key;
  wire send_len_bad = msg_end > wqe_len;
  wire write_len_bad = (msg_end > write_total) || ((op_write_last || op_write_only) &&
      (msg_end != write_total));

  // read response packet count
  wire [LEN_W:0] read_span = {1'b0, dmalen} + {{(LEN_W + 1 - `BSR_PKTLEN_W) {1'b0}}, pmtu_bytes} -
      1'b1;
  wire [LEN_W:0] read_packets_wide = read_span >> ({1'b0, pmtu} + 4'd7);
  wire [PSN_W-1:0] read_packets = (dmalen == {LEN_W{1'b0}}) ? {{(PSN_W - 1) {1'b0}}, 1'b1} :
      read_packets_wide[PSN_W-1:0];
  wire [PSN_W-1:0] epsn_read = epsn + read_packets;
  wire atomic_misaligned = reth_va[2:0] != 3'b000;

  assign job_msn_prev = msn;

  wire replay_current = park_hit && ev_park_tag == park_hit_tag && !park_hit_waiting;

  reg [1:0] msg_next;

  always @(*) begin
    ctx_we = 1'b0;
    ctx_next = ctx;
    srq_we = 1'b0;
    srq_next = srq;

    job_valid = 1'b0;
    job_kind = JOB_NULL;
    job_pin = 1'b0;
    job_handle_valid = 1'b0;
    job_place = 1'b0;
    job_key = {`BSR_KEY_W{1'b0}};
    job_pd = qp_pd;
    job_access = {`BSR_ACC_W{1'b0}};
    job_va_base = {`BSR_ADDR_W{1'b0}};
    job_va_offset = {LEN_W{1'b0}};
    job_check_len = {LEN_W{1'b0}};
    job_resp = RESP_NONE;
    job_psn = psn;
    job_msn = msn;
    job_syn = 8'd0;
    job_ack_now = ack_request;
    job_err = 1'b0;
    job_fail_syn = SYN_REM_ACCESS;
    job_fail_status = `BSR_ST_REM_ACCESS_ERR;
    job_cqe = 1'b0;
    job_wqe_bound = 1'b0;
    job_cq_opcode = `BSR_CQE_OP_RECV;
    job_cq_status = `BSR_ST_SUCCESS;
    job_cq_flags = 8'd0;
    job_cq_wr_id = wqe_wr_id;
    job_cq_byte_len = msg_end;
    job_cq_wqe_idx = wqe_idx;
    job_cq_cqn = recv_cqn;

    fetch_valid = 1'b0;
    fetch_is_srq = use_srq;
    fetch_base = use_srq ? srq_base : rq_base;
    fetch_log = use_srq ? srq_log : rq_log;
    fetch_index = src_cons;

    park_push = 1'b0;
    park_open = 1'b0;
    park_rewait = 1'b0;
    park_commit = 1'b0;
    park_key_srq = use_srq;
    park_key = use_srq ? ev_srqn : ev_slot;
    wake_valid = 1'b0;
    wake_is_srq = ev_is_srq;
    wake_key = ev_is_srq ? ev_srqn : ev_slot;

    fence_set = 1'b0;
    stat_dup = 1'b0;
    stat_oos = 1'b0;
    stat_nak_seq = 1'b0;
    stat_rnr = 1'b0;
    stat_nak_err = 1'b0;
    msg_next = msg;

    if (ev_valid) begin
      case (ev_kind)
        EV_ITEM: begin
          // every item that reaches here holds a pin
          job_pin = 1'b1;
          job_handle_valid = item_net;

          if (ev_replay && !replay_current) begin
            // an earlier replay of this wait went back to waiting, so this copy is stale
            job_pin = 1'b0;
            job_handle_valid = 1'b0;
          end else if (park_hit && !ev_replay) begin
            // keep lookup order behind a receive WQE wait
            park_push = 1'b1;
            job_pin = 1'b0;
            job_handle_valid = 1'b0;
          end else begin
            job_valid = 1'b1;
            park_commit = ev_replay;
            ctx_we = 1'b1;
            ctx_next[DY_QPN+:`BSR_QPN_W] = item_qpn;

            if (item_state == `BSR_QPS_ERR || fence) begin
              job_kind = JOB_NULL;
            end else if (!item_net) begin
              // RQ doorbell
              if (item_kind == `BSR_LK_RQ_DB) begin
                ctx_next[SL_PROD+:IDX_W] = db_index;
                if (!use_srq && !qp_wvalid && !qp_wpend && db_index != rq_cons) begin
                  fetch_valid = 1'b1;
                  ctx_next[DY_WPEND] = 1'b1;
                end
              end
            end else if (psn_dup) begin
              stat_dup = 1'b1;
              if (op_read || op_atomic) begin
                job_kind = JOB_DUP;
                job_resp = RESP_QUEUE;
                job_key = reth_rkey;
                job_va_base = reth_va;
                job_check_len = dmalen;
              end else begin
                job_resp = RESP_ACK;
                job_psn = epsn_prev;
                job_ack_now = 1'b1;
              end
            end else if (!psn_new) begin
              stat_oos = 1'b1;
              if (!nak_sent) begin
                stat_nak_seq = 1'b1;
                job_resp = RESP_NAK;
                job_psn = epsn;
                job_syn = SYN_NAK_SEQ;
                ctx_next[SL_NAKS] = 1'b1;
              end
            end else if (seq_bad || size_bad) begin
              // opcode sequence or packet size fault
              stat_nak_err = 1'b1;
              fence_set = 1'b1;
              job_err = 1'b1;
              job_resp = RESP_NAK;
              job_syn = SYN_INV_REQ;
              job_wqe_bound = msg == MSG_SEND;
              job_cq_status = `BSR_ST_REM_INV_REQ_ERR;
              job_cq_wr_id = bound_wr_id;
              job_cq_wqe_idx = bound_idx;
              ctx_next[SL_NAKS] = 1'b1;
            end else if (op_binds && src_empty) begin
              // empty receive queue
              stat_rnr = 1'b1;
              job_resp = RESP_NAK;
              job_psn = epsn;
              job_syn = {`BSR_SYN_RNR, min_rnr};
              ctx_next[SL_NAKS] = 1'b1;
            end else if (op_binds && !src_wvalid) begin
              // posted but not on chip
              job_valid = 1'b0;
              job_pin = 1'b0;
              job_handle_valid = 1'b0;
              park_commit = 1'b0;
              ctx_we = 1'b0;
              park_open = !ev_replay;
              park_rewait = ev_replay;
              if (!src_wpend) begin
                fetch_valid = 1'b1;
                if (use_srq) begin
                  srq_we = 1'b1;
                  srq_next[SQ_WPEND] = 1'b1;
                end else begin
                  ctx_we = 1'b1;
                  ctx_next[DY_WPEND] = 1'b1;
                end
              end
            end else if ((op_write || op_read || op_atomic) && ((op_write_first || op_write_only) &&
                !qp_access[`BSR_ACC_REMOTE_WRITE] || op_read && !qp_access[`BSR_ACC_REMOTE_READ] ||
                op_atomic && !qp_access[`BSR_ACC_REMOTE_ATOMIC])) begin
              // operation not enabled on the QP
              stat_nak_err = 1'b1;
              fence_set = 1'b1;
              job_err = 1'b1;
              job_resp = RESP_NAK;
              job_syn = SYN_REM_ACCESS;
              ctx_next[SL_NAKS] = 1'b1;
            end else if (op_atomic && atomic_misaligned) begin
              stat_nak_err = 1'b1;
              fence_set = 1'b1;
              job_err = 1'b1;
              job_resp = RESP_NAK;
              job_syn = SYN_INV_REQ;
              ctx_next[SL_NAKS] = 1'b1;
            end else begin
              // new request
              ctx_next[SL_NAKS] = 1'b0;
              ctx_next[SL_EPSN+:PSN_W] = epsn_inc;

              // bind the receive WQE
              if (op_binds) begin
                if (use_srq) begin
                  srq_we = 1'b1;
                  srq_next[SQ_CONS+:IDX_W] = src_cons_inc;
                  srq_next[SQ_WVALID] = 1'b0;
                  srq_next[SQ_WPEND] = src_more;
                end else begin
                  ctx_next[SL_CONS+:IDX_W] = src_cons_inc;
                  ctx_next[DY_WVALID] = 1'b0;
                  ctx_next[DY_WPEND] = src_more;
                end
                fetch_valid = src_more;
                fetch_index = src_cons_inc;
              end

              if (op_send) begin
                job_kind = JOB_SEND;
                job_wqe_bound = 1'b1;
                job_key = wqe_key;
                job_access = 4'd1 << `BSR_ACC_LOCAL_WRITE;
                job_va_base = wqe_addr;
                job_va_offset = msg_off;
                job_check_len = paylen_wide;
                job_place = paylen != {`BSR_PKTLEN_W{1'b0}};
                job_fail_syn = SYN_REM_OP;
                job_fail_status = `BSR_ST_LOC_PROT_ERR;
                job_cq_flags = (op_imm ? FLAG_IMM : 8'd0) | se_flag;
                if (op_binds && src_werr) begin
                  // receive WQE read failed
                  stat_nak_err = 1'b1;
                  fence_set = 1'b1;
                  job_err = 1'b1;
                  job_resp = RESP_NAK;
                  job_syn = SYN_REM_OP;
                  job_place = 1'b0;
                  job_cq_status = `BSR_ST_LOC_QP_OP_ERR;
                end else if (send_len_bad) begin
                  stat_nak_err = 1'b1;
                  fence_set = 1'b1;
                  job_err = 1'b1;
                  job_resp = RESP_NAK;
                  job_syn = SYN_INV_REQ;
                  job_place = 1'b0;
                  job_cq_status = `BSR_ST_LOC_LEN_ERR;
                end else begin
                  job_resp = RESP_ACK;
                  job_cqe = op_ends;
                  msg_next = op_ends ? MSG_NONE : MSG_SEND;
                  ctx_next[SL_WIDX+:IDX_W] = wqe_idx;
                  ctx_next[SL_WRID+:64] = wqe_wr_id;
                  ctx_next[SL_ADDR+:`BSR_ADDR_W] = wqe_addr;
                  ctx_next[SL_KEY+:`BSR_KEY_W] = wqe_key;
                  ctx_next[SL_LEN+:LEN_W] = wqe_len;
                  ctx_next[SL_OFF+:LEN_W] = msg_end;
                end
              end else if (op_write) begin
                job_kind = JOB_WRITE;
                job_key = write_key;
                job_access = 4'd1 << `BSR_ACC_REMOTE_WRITE;
                job_va_base = write_va;
                job_va_offset = msg_off;
                job_check_len = (op_write_first || op_write_only) ? dmalen : paylen_wide;
                job_place = paylen != {`BSR_PKTLEN_W{1'b0}};
                job_wqe_bound = op_binds;
                job_cq_opcode = `BSR_CQE_OP_RECV_WRITE_IMM;
                job_cq_byte_len = write_total;
                job_cq_flags = FLAG_IMM | se_flag;
                if (op_binds && src_werr) begin
                  stat_nak_err = 1'b1;
                  fence_set = 1'b1;
                  job_err = 1'b1;
                  job_resp = RESP_NAK;
                  job_syn = SYN_REM_OP;
                  job_place = 1'b0;
                  job_cq_status = `BSR_ST_LOC_QP_OP_ERR;
                end else if (write_len_bad) begin
                  stat_nak_err = 1'b1;
                  fence_set = 1'b1;
                  job_err = 1'b1;
                  job_resp = RESP_NAK;
                  job_syn = SYN_INV_REQ;
                  job_place = 1'b0;
                  job_wqe_bound = 1'b0;
                end else begin
                  job_resp = RESP_ACK;
                  job_cqe = op_write_last_imm || op_write_only_imm;
                  msg_next = op_ends ? MSG_NONE : MSG_WRITE;
                  ctx_next[SL_ADDR+:`BSR_ADDR_W] = write_va;
                  ctx_next[SL_KEY+:`BSR_KEY_W] = write_key;
                  ctx_next[SL_LEN+:LEN_W] = write_total;
                  ctx_next[SL_OFF+:LEN_W] = msg_end;
                end
              end else begin
                // read or atomic, validated here and executed by the response side
                job_kind = op_read ? JOB_READ : JOB_ATOMIC;
                job_resp = RESP_QUEUE;
                job_key = reth_rkey;
                job_access = op_read ? (4'd1 << `BSR_ACC_REMOTE_READ) :
                    (4'd1 << `BSR_ACC_REMOTE_ATOMIC);
                job_va_base = reth_va;
                job_check_len = op_read ? dmalen : 32'd8;
                job_place = op_atomic || dmalen != {LEN_W{1'b0}};
                if (op_read) begin
                  ctx_next[SL_EPSN+:PSN_W] = epsn_read;
                end
              end

              // advance MSN at the end of a message and at a validated read
              if (!job_err && (op_ends || op_read)) begin
                ctx_next[SL_MSN+:`BSR_MSN_W] = msn_inc;
                job_msn = msn_inc;
              end
              if (job_err) begin
                ctx_next[SL_EPSN+:PSN_W] = epsn;
                ctx_next[SL_NAKS] = 1'b1;
              end
              ctx_next[SL_MSG+:2] = msg_next;
            end

            // fatal faults answer at the expected PSN
            if (job_err) begin
              job_psn = epsn;
            end
          end
        end

        EV_ARRIVE: begin
          wake_valid = 1'b1;
          if (ev_is_srq) begin
            if (srq_wpend && arrive_index == srq_cons) begin
              srq_we = 1'b1;
              srq_next[SQ_WVALID] = 1'b1;
              srq_next[SQ_WPEND] = 1'b0;
              srq_next[SQ_WERR] = arrive_err;
              srq_next[SQ_WQE+:WQE_W] = arrive_wqe;
            end
          end else if (qp_wpend && arrive_index == rq_cons && arrive_qpn == ctx_qpn) begin
            ctx_we = 1'b1;
            ctx_next[DY_WVALID] = 1'b1;
            ctx_next[DY_WPEND] = 1'b0;
            ctx_next[DY_WERR] = arrive_err;
            ctx_next[DY_WQE+:WQE_W] = arrive_wqe;
          end
        end

        EV_SRQ_DB: begin
          srq_we = 1'b1;
          srq_next[SQ_PROD+:IDX_W] = ev_data[IDX_W-1:0];
          if (srq_valid && !srq_wvalid && !srq_wpend && ev_data[IDX_W-1:0] != srq_cons) begin
            fetch_valid = 1'b1;
            fetch_is_srq = 1'b1;
            fetch_base = srq_base;
            fetch_log = srq_log;
            fetch_index = srq_cons;
            srq_next[SQ_WPEND] = 1'b1;
          end
        end

        default: begin
          // SRQ table write resets the queue
          srq_we = 1'b1;
          srq_next = {SRQ_W{1'b0}};
          srq_next[SQ_BASE+:`BSR_ADDR_W] = ev_data[`BSR_SRQE_T_BASE];
          srq_next[SQ_LOG+:5] = ev_data[`BSR_SRQE_T_LOG];
          srq_next[SQ_PD+:`BSR_PD_W] = ev_data[`BSR_SRQE_T_PD];
          srq_next[SQ_LIMIT+:IDX_W] = ev_data[`BSR_SRQE_T_LIMIT];
          srq_next[SQ_VALID] = ev_data[`BSR_SRQE_T_VALID];
        end
      endcase
    end
  end

endmodule
