// Responder receive item execution

`include "bsr_defs.vh"

module bsr_resp_rx_item #(
    parameter RQ_WINDOW = 8,
    parameter SRQ_WINDOW = 4,
    parameter COUNT_W = 4,
    parameter CTX_W = 612,
    parameter SRQ_W = 150,
    parameter PARK_TAG_W = 6
) (
    // item at the execute stage
    input wire item_valid,
    input wire [`BSR_CI_W-1:0] ev_item,
    input wire [`BSR_LEN_W-1:0] read_span,
    input wire read_empty,
    input wire ev_replay,
    input wire [PARK_TAG_W-1:0] ev_park_tag,
    input wire [CTX_W-1:0] ctx,
    input wire [SRQ_W-1:0] srq,
    input wire fence,
    input wire pool_short,

    // park lookup for the item's slot
    input wire park_hit,
    input wire [PARK_TAG_W-1:0] park_hit_tag,
    input wire park_hit_waiting,

    // receive WQE window of the item
    input wire is_rq_db,
    input wire src_empty,
    input wire src_wvalid,
    input wire src_werr,
    input wire [`BSR_RX_WQE_W-1:0] src_wqe,
    input wire [`BSR_IDX_W-1:0] src_cons,
    input wire [`BSR_IDX_W-1:0] src_cons_inc,
    input wire [COUNT_W-1:0] src_rcount,
    input wire [RQ_WINDOW-1:0] qp_head_bit,
    input wire [SRQ_WINDOW-1:0] srq_head_bit,
    input wire top_fetch,
    input wire top_granted,
    input wire [COUNT_W-1:0] top_grant,
    input wire [COUNT_W-1:0] top_target,
    input wire bind_fetch,
    input wire bind_granted,
    input wire [COUNT_W-1:0] bind_grant,
    input wire [COUNT_W-1:0] bind_target,
    input wire [COUNT_W-1:0] bind_rcount,

    // next state
    output reg ctx_we,
    output reg [CTX_W-1:0] ctx_next,
    output reg srq_we,
    output reg [SRQ_W-1:0] srq_next,
    output reg srq_bind,

    // job to placement
    output reg job_valid,
    output reg [`BSR_RX_KIND_W-1:0] job_kind,
    output reg job_pin,
    output reg job_handle_valid,
    output reg job_place,
    output reg [`BSR_KEY_W-1:0] job_key,
    output reg [`BSR_PD_W-1:0] job_pd,
    output reg [`BSR_ACC_W-1:0] job_access,
    output reg [`BSR_ADDR_W-1:0] job_va_base,
    output reg [`BSR_LEN_W-1:0] job_va_offset,
    output reg [`BSR_LEN_W-1:0] job_check_len,
    output reg [`BSR_RX_RESP_W-1:0] job_resp,
    output reg [`BSR_PSN_W-1:0] job_psn,
    output reg [`BSR_MSN_W-1:0] job_msn,
    output wire [`BSR_MSN_W-1:0] job_msn_prev,
    output reg [`BSR_RX_SYN_W-1:0] job_syn,
    output reg job_ack_now,
    output reg job_err,
    output reg [`BSR_RX_SYN_W-1:0] job_fail_syn,
    output reg [`BSR_RX_CQ_FIELD_W-1:0] job_fail_status,
    output reg job_cqe,
    output reg job_wqe_bound,
    output reg [`BSR_RX_CQ_FIELD_W-1:0] job_cq_opcode,
    output reg [`BSR_RX_CQ_FIELD_W-1:0] job_cq_status,
    output reg [`BSR_RX_CQ_FIELD_W-1:0] job_cq_flags,
    output reg [`BSR_RX_WRID_W-1:0] job_cq_wr_id,
    output reg [`BSR_LEN_W-1:0] job_cq_byte_len,
    output reg [`BSR_IDX_W-1:0] job_cq_wqe_idx,
    output reg [`BSR_CQN_W-1:0] job_cq_cqn,

    // fetch, pool and park actions
    output reg fetch_valid,
    output reg [COUNT_W-1:0] fetch_count,
    output reg bind_free,
    output reg rel_valid,
    output reg [RQ_WINDOW-1:0] rel_mask,
    output reg starved_push,
    output reg park_push,
    output reg park_open,
    output reg park_rewait,
    output reg park_commit,

    // error fence and statistics
    output reg fence_set,
    output reg stat_dup,
    output reg stat_oos,
    output reg stat_nak_seq,
    output reg stat_rnr,
    output reg stat_nak_err
);

  // job kinds and responses
  localparam [2:0] JOB_NULL = 3'd0;
  localparam [2:0] JOB_SEND = 3'd1;
  localparam [2:0] JOB_WRITE = 3'd2;
  localparam [2:0] JOB_READ = 3'd3;
  localparam [2:0] JOB_ATOMIC = 3'd4;
  localparam [2:0] JOB_DUP = 3'd5;
  localparam [2:0] JOB_RANGE = 3'd6;
  localparam [1:0] RESP_NONE = 2'd0;
  localparam [1:0] RESP_ACK = 2'd1;
  localparam [1:0] RESP_NAK = 2'd2;
  localparam [1:0] RESP_QUEUE = 2'd3;

  // message in progress
  localparam [1:0] MSG_NONE = 2'd0;
  localparam [1:0] MSG_SEND = 2'd1;
  localparam [1:0] MSG_WRITE = 2'd2;

  // context and SRQ word fields
  localparam SL_EPSN = `BSR_RXC_EPSN;
  localparam SL_MSN = `BSR_RXC_MSN;
  localparam SL_NAKS = `BSR_RXC_NAKS;
  localparam SL_MSG = `BSR_RXC_MSG;
  localparam SL_CONS = `BSR_RXC_CONS;
  localparam SL_PROD = `BSR_RXC_PROD;
  localparam SL_WIDX = `BSR_RXC_WIDX;
  localparam SL_WRID = `BSR_RXC_WRID;
  localparam SL_ADDR = `BSR_RXC_ADDR;
  localparam SL_KEY = `BSR_RXC_KEY;
  localparam SL_LEN = `BSR_RXC_LEN;
  localparam SL_OFF = `BSR_RXC_OFF;
  localparam SL_FLUSHED = `BSR_RXC_FLUSHED;
  localparam DY_WVALID = `BSR_RXC_CFG_END;
  localparam DY_RCOUNT = DY_WVALID + RQ_WINDOW;
  localparam DY_QPN = DY_RCOUNT + COUNT_W;
  localparam SQ_CONS = `BSR_RXQ_CONS;
  localparam SQ_WVALID = `BSR_RXQ_WVALID;
  localparam SQ_RCOUNT = SQ_WVALID + SRQ_WINDOW;

  localparam PSN_W = `BSR_PSN_W;
  localparam PMTU_BASE_LOG2 = 7;
  localparam IDX_W = `BSR_IDX_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam MSG_W = `BSR_RX_MSG_W;
  localparam WRID_W = `BSR_RX_WRID_W;
  localparam [7:0] SYN_NAK_SEQ = {`BSR_SYN_NAK, `BSR_NAK_PSN_SEQ};
  localparam [7:0] SYN_INV_REQ = {`BSR_SYN_NAK, `BSR_NAK_INV_REQ};
  localparam [7:0] SYN_REM_ACCESS = {`BSR_SYN_NAK, `BSR_NAK_REM_ACCESS};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};
  localparam [7:0] FLAG_IMM = 8'd1 << `BSR_CQE_FLAG_IMM;
  localparam [7:0] FLAG_SOLICITED = 8'd1 << `BSR_CQE_FLAG_SOLICITED;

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
  wire [MSG_W-1:0] msg = ctx[SL_MSG+:MSG_W];
  wire [IDX_W-1:0] rq_cons = ctx[SL_CONS+:IDX_W];
  wire [IDX_W-1:0] rq_prod = ctx[SL_PROD+:IDX_W];
  wire [IDX_W-1:0] bound_idx = ctx[SL_WIDX+:IDX_W];
  wire [WRID_W-1:0] bound_wr_id = ctx[SL_WRID+:WRID_W];
  wire [`BSR_ADDR_W-1:0] bound_addr = ctx[SL_ADDR+:`BSR_ADDR_W];
  wire [`BSR_KEY_W-1:0] bound_key = ctx[SL_KEY+:`BSR_KEY_W];
  wire [LEN_W-1:0] bound_len = ctx[SL_LEN+:LEN_W];
  wire [LEN_W-1:0] bound_off = ctx[SL_OFF+:LEN_W];
  wire rq_flushed = ctx[SL_FLUSHED];
  wire [`BSR_ADDR_W-1:0] rq_base = ctx[`BSR_RXC_RQBASE+:`BSR_ADDR_W];
  wire [`BSR_RX_LOG_W-1:0] rq_log = ctx[`BSR_RXC_RQLOG+:`BSR_RX_LOG_W];
  wire use_srq = ctx[`BSR_RXC_USESRQ];
  wire [`BSR_RX_RNR_W-1:0] min_rnr = ctx[`BSR_RXC_MINRNR+:`BSR_RX_RNR_W];
  wire [`BSR_PD_W-1:0] qp_pd = ctx[`BSR_RXC_PD+:`BSR_PD_W];
  wire [`BSR_ACC_W-1:0] qp_access = ctx[`BSR_RXC_ACCESS+:`BSR_ACC_W];
  wire [`BSR_CQN_W-1:0] recv_cqn = ctx[`BSR_RXC_CQN+:`BSR_CQN_W];
  wire [`BSR_RX_PMTU_W-1:0] pmtu = ctx[`BSR_RXC_PMTU+:`BSR_RX_PMTU_W];
  wire [RQ_WINDOW-1:0] qp_wvalid = ctx[DY_WVALID+:RQ_WINDOW];
  wire [COUNT_W-1:0] qp_rcount = ctx[DY_RCOUNT+:COUNT_W];
  wire [SRQ_WINDOW-1:0] srq_wvalid = srq[SQ_WVALID+:SRQ_WINDOW];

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

  // Count the Read's response packets as floor((length - 1) / PMTU) plus a carry-in. The
  // carry-in is clear only for a PMTU code too large for the packet length field, where the
  // PMTU counts as zero bytes and the count is one less.
  wire [LEN_W-1:0] read_whole = (read_span >> PMTU_BASE_LOG2) >> pmtu;
  wire read_carry = read_empty || pmtu_bytes != {`BSR_PKTLEN_W{1'b0}};
  wire [PSN_W-1:0] epsn_read = epsn + read_whole[PSN_W-1:0] + {{(PSN_W - 1) {1'b0}}, read_carry};
  wire unused_read = &{1'b0, read_whole[LEN_W-1:PSN_W], 1'b0};
  wire atomic_misaligned = reth_va[2:0] != 3'b000;

  assign job_msn_prev = msn;

  wire replay_current = park_hit && ev_park_tag == park_hit_tag && !park_hit_waiting;

  wire is_rq_flush = !item_net && item_kind == `BSR_LK_RQ_FLUSH;
  wire qp_in_error = item_state == `BSR_QPS_ERR;

  reg [MSG_W-1:0] msg_next;
  reg window_drop;

  // receive flush range carried by a range job
  reg range_bound;
  reg [IDX_W-1:0] range_first;
  reg [IDX_W-1:0] range_end;
  wire [7:0] range_code = {1'b0, range_bound, use_srq, rq_log};

  always @(*) begin
    ctx_we = 1'b0;
    ctx_next = ctx;
    srq_we = 1'b0;
    srq_next = srq;
    srq_bind = 1'b0;
    bind_free = 1'b0;
    rel_valid = 1'b0;
    rel_mask = {RQ_WINDOW{1'b0}};
    starved_push = 1'b0;
    window_drop = 1'b0;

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
    fetch_count = top_target - src_rcount;

    park_push = 1'b0;
    park_open = 1'b0;
    park_rewait = 1'b0;
    park_commit = 1'b0;

    fence_set = 1'b0;
    stat_dup = 1'b0;
    stat_oos = 1'b0;
    stat_nak_seq = 1'b0;
    stat_rnr = 1'b0;
    stat_nak_err = 1'b0;
    msg_next = msg;
    range_bound = 1'b0;
    range_first = rq_cons;
    range_end = rq_prod;

    if (item_valid) begin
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

        if (is_rq_flush) begin
          // The first flush after the move to ERR completes the bound WQE and every posted
          // one. The fence means a fault has already completed the bound WQE.
          if (!rq_flushed) begin
            job_kind = JOB_RANGE;
            range_bound = msg == MSG_SEND && !fence;
            range_first = use_srq ? rq_prod : rq_cons;
            ctx_next[SL_FLUSHED] = 1'b1;
            ctx_next[SL_CONS+:IDX_W] = rq_prod;
            ctx_next[SL_MSG+:2] = MSG_NONE;
            window_drop = 1'b1;
          end
        end else if (is_rq_db && qp_in_error) begin
          // post in ERR: flush the new WQEs once the first flush is done
          ctx_next[SL_PROD+:IDX_W] = db_index;
          if (rq_flushed && !use_srq) begin
            job_kind = JOB_RANGE;
            range_first = rq_prod;
            range_end = db_index;
            ctx_next[SL_CONS+:IDX_W] = db_index;
          end
        end else if (qp_in_error || fence) begin
          job_kind = JOB_NULL;
        end else if (!item_net) begin
          // RQ doorbell
          if (is_rq_db) begin
            ctx_next[SL_PROD+:IDX_W] = db_index;
            // no prefetch while the pool is short
            if (!use_srq && top_fetch && !pool_short && top_granted) begin
              fetch_valid = 1'b1;
              fetch_count = top_grant;
              ctx_next[DY_RCOUNT+:COUNT_W] = src_rcount + top_grant;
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
          if (top_fetch && use_srq) begin
            // nothing requested yet, as after a refill of the slot
            fetch_valid = 1'b1;
            srq_we = 1'b1;
            srq_next[SQ_RCOUNT+:COUNT_W] = top_target;
          end else if (top_fetch && top_granted) begin
            fetch_valid = 1'b1;
            fetch_count = top_grant;
            ctx_we = 1'b1;
            ctx_next[DY_RCOUNT+:COUNT_W] = src_rcount + top_grant;
          end else if (top_fetch && qp_rcount == {COUNT_W{1'b0}}) begin
            // wait for a refill, because no credit came and nothing is read for the head
            starved_push = 1'b1;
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
          job_cq_status = `BSR_ST_REM_ACCESS_ERR;
          ctx_next[SL_NAKS] = 1'b1;
        end else if (op_atomic && atomic_misaligned) begin
          stat_nak_err = 1'b1;
          fence_set = 1'b1;
          job_err = 1'b1;
          job_resp = RESP_NAK;
          job_syn = SYN_INV_REQ;
          job_cq_status = `BSR_ST_REM_INV_REQ_ERR;
          ctx_next[SL_NAKS] = 1'b1;
        end else begin
          // new request
          ctx_next[SL_NAKS] = 1'b0;
          ctx_next[SL_EPSN+:PSN_W] = epsn_inc;

          // bind the receive WQE
          if (op_binds) begin
            fetch_valid = bind_fetch;
            fetch_count = bind_target - bind_rcount;
            if (use_srq) begin
              srq_we = 1'b1;
              srq_bind = 1'b1;
              srq_next[SQ_CONS+:IDX_W] = src_cons_inc;
              srq_next[SQ_WVALID+:SRQ_WINDOW] = srq_wvalid & ~srq_head_bit;
              srq_next[SQ_RCOUNT+:COUNT_W] = bind_fetch ? bind_target : bind_rcount;
            end else begin
              fetch_valid = bind_fetch && bind_granted;
              fetch_count = bind_grant;
              bind_free = 1'b1;
              ctx_next[SL_CONS+:IDX_W] = src_cons_inc;
              ctx_next[DY_WVALID+:RQ_WINDOW] = qp_wvalid & ~qp_head_bit;
              ctx_next[DY_RCOUNT+:COUNT_W] = (bind_fetch && bind_granted) ?
                  bind_rcount + bind_grant : bind_rcount;
            end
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
              // a Write with Immediate has bound its WQE, which completes with the error
              stat_nak_err = 1'b1;
              fence_set = 1'b1;
              job_err = 1'b1;
              job_resp = RESP_NAK;
              job_syn = SYN_INV_REQ;
              job_place = 1'b0;
              job_cq_status = `BSR_ST_REM_INV_REQ_ERR;
            end else begin
              // A Write without Immediate ends with a request that has no WQE behind it,
              // so that a failed placement write still moves the QP to ERR.
              job_resp = RESP_ACK;
              job_cqe = op_write_last_imm || op_write_only_imm ||
                  (op_ends && write_total != {LEN_W{1'b0}});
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
          if (!job_err && (op_ends || op_read || op_atomic)) begin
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

        // give the window back to the pool on a fault or a flush
        if (fence_set) begin
          window_drop = 1'b1;
        end
        if (window_drop) begin
          rel_valid = 1'b1;
          rel_mask = ctx_next[DY_WVALID+:RQ_WINDOW];
          ctx_next[DY_WVALID+:RQ_WINDOW] = {RQ_WINDOW{1'b0}};
          ctx_next[DY_RCOUNT+:COUNT_W] = {COUNT_W{1'b0}};
        end

        // pack the flush range into the completion fields
        if (job_kind == JOB_RANGE) begin
          job_va_base = rq_base;
          job_cq_opcode = range_code;
          job_cq_wr_id = bound_wr_id;
          job_cq_wqe_idx = bound_idx;
          job_cq_byte_len = {range_end, range_first};
        end
      end
    end
  end

endmodule
