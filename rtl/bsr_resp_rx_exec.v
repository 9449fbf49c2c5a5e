// Responder receive execute stage

`include "bsr_defs.vh"

module bsr_resp_rx_exec #(
    parameter RQ_WINDOW = 8,
    parameter SRQ_WINDOW = 4,
    parameter COUNT_W = 4,
    parameter ENTRY_W = 193,
    parameter POOL_W = 9,
    parameter EPOCH_W = 4,
    parameter CTX_W = 612,
    parameter SRQ_W = 150,
    parameter EV_DATA_W = 256,
    parameter PARK_TAG_W = 6
) (
    // event at the execute stage
    input wire ev_valid,
    input wire [`BSR_RX_KIND_W-1:0] ev_kind,
    input wire [`BSR_CI_W-1:0] ev_item,
    input wire [`BSR_LEN_W-1:0] ev_read_span,
    input wire ev_read_empty,
    input wire ev_replay,
    input wire [PARK_TAG_W-1:0] ev_park_tag,
    input wire [`BSR_SLOT_W-1:0] ev_slot,
    input wire [`BSR_SRQN_W-1:0] ev_srqn,
    input wire ev_is_srq,
    input wire [EV_DATA_W-1:0] ev_data,
    input wire [CTX_W-1:0] ctx,
    input wire [SRQ_W-1:0] srq,
    input wire [SRQ_WINDOW*ENTRY_W-1:0] srq_window,
    input wire fence,
    input wire limit_room,

    // pool words read at the previous stage
    input wire [ENTRY_W-1:0] pool_a,
    input wire [ENTRY_W-1:0] pool_b,
    input wire pool_use_b,

    // pool credits and entries
    input wire [EPOCH_W-1:0] ev_epoch,
    input wire ev_filled,
    input wire [COUNT_W-1:0] grant_limit,
    input wire pool_short,

    // park lookup for ev_slot
    input wire park_hit,
    input wire [PARK_TAG_W-1:0] park_hit_tag,
    input wire park_hit_waiting,

    // SRQ number of the context read at the previous stage
    input wire [CTX_W-1:0] lookup_ctx,
    output wire [`BSR_SRQN_W-1:0] lookup_srqn,
    output wire [POOL_W-1:0] lookup_pool_a,
    output wire [POOL_W-1:0] lookup_pool_b,

    // fill and writeback layouts
    input wire [`BSR_CTX_W-1:0] fill_data,
    output wire [CTX_W-1:0] fill_word,
    input wire [CTX_W-1:0] wb_ctx,
    output wire [CTX_W-1:0] wb_ctx_clear,
    output wire [RQ_WINDOW-1:0] wb_rel_mask,
    output wire [RQ_WINDOW*POOL_W-1:0] wb_rel_map,

    // next state
    output reg ctx_we,
    output reg [CTX_W-1:0] ctx_next,
    output reg srq_we,
    output reg [SRQ_W-1:0] srq_next,
    output reg srq_window_we,
    output reg [SRQ_WINDOW*ENTRY_W-1:0] srq_window_next,
    output wire limit_fire,

    // job to placement
    output wire job_valid,
    output wire [`BSR_RX_KIND_W-1:0] job_kind,
    output wire job_pin,
    output wire job_handle_valid,
    output wire job_place,
    output wire [`BSR_KEY_W-1:0] job_key,
    output wire [`BSR_PD_W-1:0] job_pd,
    output wire [`BSR_ACC_W-1:0] job_access,
    output wire [`BSR_ADDR_W-1:0] job_va_base,
    output wire [`BSR_LEN_W-1:0] job_va_offset,
    output wire [`BSR_LEN_W-1:0] job_check_len,
    output wire [`BSR_RX_RESP_W-1:0] job_resp,
    output wire [`BSR_PSN_W-1:0] job_psn,
    output wire [`BSR_MSN_W-1:0] job_msn,
    output wire [`BSR_MSN_W-1:0] job_msn_prev,
    output wire [`BSR_RX_SYN_W-1:0] job_syn,
    output wire job_ack_now,
    output wire job_err,
    output wire [`BSR_RX_SYN_W-1:0] job_fail_syn,
    output wire [`BSR_RX_CQ_FIELD_W-1:0] job_fail_status,
    output wire job_cqe,
    output wire job_wqe_bound,
    output wire [`BSR_RX_CQ_FIELD_W-1:0] job_cq_opcode,
    output wire [`BSR_RX_CQ_FIELD_W-1:0] job_cq_status,
    output wire [`BSR_RX_CQ_FIELD_W-1:0] job_cq_flags,
    output wire [`BSR_RX_WRID_W-1:0] job_cq_wr_id,
    output wire [`BSR_LEN_W-1:0] job_cq_byte_len,
    output wire [`BSR_IDX_W-1:0] job_cq_wqe_idx,
    output wire [`BSR_CQN_W-1:0] job_cq_cqn,

    // receive WQE fetch
    output reg fetch_valid,
    output reg fetch_is_srq,
    output reg [`BSR_ADDR_W-1:0] fetch_base,
    output reg [`BSR_RX_LOG_W-1:0] fetch_log,
    output reg [`BSR_IDX_W-1:0] fetch_index,
    output reg [COUNT_W-1:0] fetch_count,
    output wire [EPOCH_W-1:0] fetch_epoch,
    output wire [`BSR_QPN_W-1:0] fetch_qpn,

    // pool bookkeeping
    output reg arrive_held,
    output wire bind_free,
    output reg [POOL_W-1:0] bind_index,
    output reg rel_valid,
    output reg [RQ_WINDOW-1:0] rel_mask,
    output reg [RQ_WINDOW*POOL_W-1:0] rel_map,
    output reg starved_push,
    input wire reclaim_open,
    output reg epoch_step,

    // park actions
    output wire park_push,
    output wire park_open,
    output wire park_rewait,
    output wire park_commit,
    output reg park_key_srq,
    output reg [`BSR_SLOT_W-1:0] park_key,
    output reg wake_valid,
    output reg wake_is_srq,
    output reg [`BSR_SLOT_W-1:0] wake_key,

    // error fence and statistics
    output wire fence_set,
    output wire stat_dup,
    output wire stat_oos,
    output wire stat_nak_seq,
    output wire stat_rnr,
    output wire stat_nak_err
);

  // event kinds
  localparam [2:0] EV_ITEM = 3'd0;
  localparam [2:0] EV_ARRIVE = 3'd1;
  localparam [2:0] EV_SRQ_DB = 3'd2;
  localparam [2:0] EV_REFILL = 3'd4;
  localparam [2:0] EV_RELEASE = 3'd5;

  // context word: window state after the configuration copy, cleared at fill
  localparam SL_CONS = `BSR_RXC_CONS;
  localparam SL_PROD = `BSR_RXC_PROD;
  localparam CFG_END = `BSR_RXC_CFG_END;
  localparam DY_WVALID = CFG_END;
  localparam DY_RCOUNT = DY_WVALID + RQ_WINDOW;
  localparam DY_QPN = DY_RCOUNT + COUNT_W;
  localparam DY_MAP = DY_QPN + `BSR_QPN_W;
  localparam MAP_W = RQ_WINDOW * POOL_W;

  // SRQ word
  localparam SQ_BASE = `BSR_RXQ_BASE;
  localparam SQ_LOG = `BSR_RXQ_LOG;
  localparam SQ_PD = `BSR_RXQ_PD;
  localparam SQ_LIMIT = `BSR_RXQ_LIMIT;
  localparam SQ_VALID = `BSR_RXQ_VALID;
  localparam SQ_PROD = `BSR_RXQ_PROD;
  localparam SQ_CONS = `BSR_RXQ_CONS;
  localparam SQ_WVALID = `BSR_RXQ_WVALID;
  localparam SQ_RCOUNT = SQ_WVALID + SRQ_WINDOW;

  // arrival event data
  localparam WQE_W = `BSR_RX_WQE_W;
  localparam AR_WQE = 0;
  localparam AR_INDEX = AR_WQE + WQE_W;
  localparam AR_ERR = AR_INDEX + `BSR_IDX_W;
  localparam AR_QPN = AR_ERR + 1;
  localparam AR_EPOCH = AR_QPN + `BSR_QPN_W;
  localparam RQ_POS_W = $clog2(RQ_WINDOW);
  localparam SRQ_POS_W = $clog2(SRQ_WINDOW);
  localparam [COUNT_W-1:0] RQ_LIMIT = RQ_WINDOW;
  localparam [COUNT_W-1:0] SRQ_LIMIT = SRQ_WINDOW;
  localparam [COUNT_W-1:0] RQ_BURST = RQ_WINDOW / 4;
  localparam [`BSR_PKTLEN_W-1:0] LONG_PACKET = 256;
  localparam IDX_W = `BSR_IDX_W;
  localparam LOG_W = `BSR_RX_LOG_W;

  assign lookup_srqn = lookup_ctx[`BSR_RXC_SRQN+:`BSR_SRQN_W];

  // pool entries of CONS and CONS + 1 for the read at the previous stage
  wire [ RQ_WINDOW*POOL_W-1:0] lookup_map = lookup_ctx[DY_MAP+:MAP_W];
  wire [$clog2(RQ_WINDOW)-1:0] lookup_pos = lookup_ctx[SL_CONS+:$clog2(RQ_WINDOW)];
  wire [$clog2(RQ_WINDOW)-1:0] lookup_pos_next = lookup_pos + 1'b1;

  assign lookup_pool_a = lookup_map[lookup_pos*POOL_W+:POOL_W];
  assign lookup_pool_b = lookup_map[lookup_pos_next*POOL_W+:POOL_W];

  // writeback gives the window back
  assign wb_rel_mask = wb_ctx[DY_WVALID+:RQ_WINDOW];
  assign wb_rel_map = wb_ctx[DY_MAP+:MAP_W];
  assign wb_ctx_clear = {
    wb_ctx[CTX_W-1:DY_QPN], {COUNT_W{1'b0}}, {RQ_WINDOW{1'b0}}, wb_ctx[DY_WVALID-1:0]
  };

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


  // item fields used by the window
  wire item_net = ev_item[`BSR_CI_NET];
  wire [`BSR_LK_W-1:0] item_kind = ev_item[`BSR_CI_KIND];
  wire [`BSR_QPN_W-1:0] item_qpn = ev_item[`BSR_CI_QPN];
  wire [IDX_W-1:0] db_index = ev_item[`BSR_LB_DB_INDEX];

  // slice, configuration and window fields
  wire [IDX_W-1:0] rq_cons = ctx[SL_CONS+:IDX_W];
  wire [IDX_W-1:0] rq_prod = ctx[SL_PROD+:IDX_W];
  wire rq_flushed = ctx[`BSR_RXC_FLUSHED];
  wire [`BSR_ADDR_W-1:0] rq_base = ctx[`BSR_RXC_RQBASE+:`BSR_ADDR_W];
  wire [LOG_W-1:0] rq_log = ctx[`BSR_RXC_RQLOG+:LOG_W];
  wire use_srq = ctx[`BSR_RXC_USESRQ];
  wire [RQ_WINDOW-1:0] qp_wvalid = ctx[DY_WVALID+:RQ_WINDOW];
  wire [COUNT_W-1:0] qp_rcount = ctx[DY_RCOUNT+:COUNT_W];
  wire [`BSR_QPN_W-1:0] ctx_qpn = ctx[DY_QPN+:`BSR_QPN_W];
  wire [MAP_W-1:0] qp_map = ctx[DY_MAP+:MAP_W];

  // SRQ fields
  wire [`BSR_ADDR_W-1:0] srq_base = srq[SQ_BASE+:`BSR_ADDR_W];
  wire [LOG_W-1:0] srq_log = srq[SQ_LOG+:LOG_W];
  wire srq_valid = srq[SQ_VALID];
  wire [IDX_W-1:0] srq_prod = srq[SQ_PROD+:IDX_W];
  wire [IDX_W-1:0] srq_cons = srq[SQ_CONS+:IDX_W];
  wire [SRQ_WINDOW-1:0] srq_wvalid = srq[SQ_WVALID+:SRQ_WINDOW];
  wire [COUNT_W-1:0] srq_rcount = srq[SQ_RCOUNT+:COUNT_W];
  wire [IDX_W-1:0] srq_limit = srq[SQ_LIMIT+:IDX_W];

  // arrival fields
  wire [WQE_W-1:0] arrive_wqe = ev_data[AR_WQE+:WQE_W];
  wire [IDX_W-1:0] arrive_index = ev_data[AR_INDEX+:IDX_W];
  wire arrive_err = ev_data[AR_ERR];
  wire [`BSR_QPN_W-1:0] arrive_qpn = ev_data[AR_QPN+:`BSR_QPN_W];
  wire [EPOCH_W-1:0] arrive_epoch = ev_data[AR_EPOCH+:EPOCH_W];

  // head entries of both windows
  wire [RQ_POS_W-1:0] qp_head_pos = rq_cons[RQ_POS_W-1:0];
  wire [SRQ_POS_W-1:0] srq_head_pos = srq_cons[SRQ_POS_W-1:0];
  reg [ENTRY_W-1:0] srq_head;
  integer i;

  // The read at S1 missed the write of the event ahead. Take copy B when that event bound a
  // WQE of this slot.
  wire [ENTRY_W-1:0] qp_head = pool_use_b ? pool_b : pool_a;
  wire [POOL_W-1:0] qp_head_entry = qp_map[qp_head_pos*POOL_W+:POOL_W];

  always @(*) begin
    srq_head = srq_window[ENTRY_W-1:0];
    for (i = 0; i < SRQ_WINDOW; i = i + 1) begin
      if (srq_head_pos == i[SRQ_POS_W-1:0]) begin
        srq_head = srq_window[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // receive WQE source, the QP's RQ or an SRQ
  wire is_rq_db = ev_kind == EV_ITEM && !item_net && item_kind == `BSR_LK_RQ_DB;
  wire on_srq = (ev_kind == EV_ITEM) ? use_srq : ev_is_srq;
  wire [IDX_W-1:0] src_cons = on_srq ? srq_cons : rq_cons;
  wire [IDX_W-1:0] src_prod = on_srq ? srq_prod : rq_prod;
  wire [COUNT_W-1:0] src_rcount = on_srq ? srq_rcount : qp_rcount;
  wire src_wvalid = use_srq ? srq_wvalid[srq_head_pos] : qp_wvalid[qp_head_pos];
  // mask the head while it is not on chip, because its RAM word may never have been written
  wire [ENTRY_W-1:0] src_head = (use_srq ? srq_head : qp_head) & {ENTRY_W{src_wvalid}};
  wire src_werr = src_head[WQE_W];
  wire [WQE_W-1:0] src_wqe = src_head[WQE_W-1:0];
  wire [RQ_WINDOW-1:0] qp_head_bit = {{(RQ_WINDOW - 1) {1'b0}}, 1'b1} << qp_head_pos;
  wire [SRQ_WINDOW-1:0] srq_head_bit = {{(SRQ_WINDOW - 1) {1'b0}}, 1'b1} << srq_head_pos;
  wire [IDX_W-1:0] src_cons_inc = src_cons + 1'b1;
  wire src_empty = src_cons == src_prod || (use_srq && !srq_valid);

  // window top-up: request every posted WQE that fits, from the end of the requested run
  wire [IDX_W-1:0] new_prod = (ev_kind == EV_SRQ_DB) ? ev_data[IDX_W-1:0] : db_index;
  wire [IDX_W-1:0] prod_now = (is_rq_db || ev_kind == EV_SRQ_DB) ? new_prod : src_prod;
  wire [IDX_W-1:0] posted = prod_now - src_cons;
  wire [IDX_W-1:0] posted_after_bind = prod_now + ~src_cons;
  wire posted_full = on_srq ? posted[IDX_W-1:SRQ_POS_W] != 0 : posted[IDX_W-1:RQ_POS_W] != 0;
  wire posted_after_full = on_srq ? posted_after_bind[IDX_W-1:SRQ_POS_W] != 0 :
      posted_after_bind[IDX_W-1:RQ_POS_W] != 0;
  wire [COUNT_W-1:0] limit = on_srq ? SRQ_LIMIT : RQ_LIMIT;
  wire [COUNT_W-1:0] top_target = posted_full ? limit : posted[COUNT_W-1:0];
  wire [COUNT_W-1:0] bind_target = posted_after_full ? limit : posted_after_bind[COUNT_W-1:0];
  wire [COUNT_W-1:0] bind_rcount = src_rcount - 1'b1;
  wire top_fetch = top_target > src_rcount;
  wire [COUNT_W-1:0] top_need = top_target - src_rcount;
  wire [COUNT_W-1:0] bind_need = bind_target - bind_rcount;

  // Every RQ read costs one arrival event, so a bind of a QP with a full window posted waits
  // until a quarter of the window can be read in one burst. Do not raise this to half a window:
  // a QP that binds every 100 cycles then runs dry before its burst returns. Refill at once for
  // a packet of 256 bytes or more, because one read per bind then fits the event rate, and a
  // QP that takes such packets at line rate would otherwise run dry within one read latency.
  wire [`BSR_PKTLEN_W-1:0] item_paylen = ev_item[`BSR_PH_PAYLEN];
  wire long_packet = item_paylen >= LONG_PACKET;
  wire bind_defer = !on_srq && posted_after_full && bind_need < RQ_BURST && !long_packet;
  wire bind_fetch = bind_target > bind_rcount && !bind_defer;

  // cut RQ bursts to the pool credits granted
  wire [COUNT_W-1:0] top_grant = (top_need < grant_limit) ? top_need : grant_limit;
  wire [COUNT_W-1:0] bind_grant = (bind_need < grant_limit) ? bind_need : grant_limit;
  wire top_granted = top_grant != {COUNT_W{1'b0}};
  wire bind_granted = bind_grant != {COUNT_W{1'b0}};
  wire slot_filled = ev_filled;
  wire [IDX_W-1:0] run_end = src_cons + {{(IDX_W - COUNT_W) {1'b0}}, src_rcount};

  // arrival inside the requested run, by its first WQE for an RQ read
  wire [IDX_W-1:0] arrive_offset = arrive_index - src_cons;
  wire arrive_in_run = arrive_offset[IDX_W-1:COUNT_W] == 0 &&
      arrive_offset[COUNT_W-1:0] < src_rcount;
  wire arrive_rq_match = arrive_in_run && arrive_qpn == ctx_qpn && arrive_epoch == ev_epoch;
  wire arrive_at_head = arrive_offset == {IDX_W{1'b0}};
  wire [SRQ_POS_W-1:0] arrive_srq_pos = arrive_index[SRQ_POS_W-1:0];
  wire [SRQ_WINDOW-1:0] arrive_srq_bit = {{(SRQ_WINDOW - 1) {1'b0}}, 1'b1} << arrive_srq_pos;
  wire arrive_srq_take = arrive_in_run && srq_valid;

  // positions of the run from the head, for the WQEs of an RQ read
  wire [MAP_W-1:0] arrive_map = ev_data[AR_WQE+:MAP_W];
  wire [RQ_WINDOW-1:0] arrive_mask = ev_data[AR_WQE+MAP_W+:RQ_WINDOW];
  reg [RQ_WINDOW-1:0] run_mask;
  reg [RQ_POS_W-1:0] run_offset;

  always @(*) begin
    for (i = 0; i < RQ_WINDOW; i = i + 1) begin
      run_offset  = i[RQ_POS_W-1:0] - qp_head_pos;
      run_mask[i] = {1'b0, run_offset} < qp_rcount;
    end
  end

  wire [RQ_WINDOW-1:0] arrive_rq_take = arrive_rq_match ? arrive_mask & run_mask & ~qp_wvalid :
      {RQ_WINDOW{1'b0}};
  wire [RQ_WINDOW-1:0] arrive_rq_drop = arrive_mask & ~arrive_rq_take;
  reg [MAP_W-1:0] arrive_rq_map;

  always @(*) begin
    arrive_rq_map = qp_map;
    for (i = 0; i < RQ_WINDOW; i = i + 1) begin
      if (arrive_rq_take[i]) begin
        arrive_rq_map[i*POOL_W+:POOL_W] = arrive_map[i*POOL_W+:POOL_W];
      end
    end
  end

  assign fetch_epoch = ev_epoch;
  assign fetch_qpn   = (ev_kind == EV_REFILL) ? ctx_qpn : item_qpn;

  // item stage
  wire item_ctx_we;
  wire [CTX_W-1:0] item_ctx_next;
  wire item_srq_we;
  wire [SRQ_W-1:0] item_srq_next;
  wire item_srq_bind;
  wire item_fetch_valid;
  wire [COUNT_W-1:0] item_fetch_count;
  wire item_starved_push;
  wire item_rel_valid;
  wire [RQ_WINDOW-1:0] item_rel_mask;

  bsr_resp_rx_item #(
      .RQ_WINDOW(RQ_WINDOW),
      .SRQ_WINDOW(SRQ_WINDOW),
      .COUNT_W(COUNT_W),
      .CTX_W(CTX_W),
      .SRQ_W(SRQ_W),
      .PARK_TAG_W(PARK_TAG_W)
  ) u_item (
      .item_valid(ev_valid && ev_kind == EV_ITEM),
      .ev_item(ev_item),
      .read_span(ev_read_span),
      .read_empty(ev_read_empty),
      .ev_replay(ev_replay),
      .ev_park_tag(ev_park_tag),
      .ctx(ctx),
      .srq(srq),
      .fence(fence),
      .pool_short(pool_short),
      .park_hit(park_hit),
      .park_hit_tag(park_hit_tag),
      .park_hit_waiting(park_hit_waiting),
      .is_rq_db(is_rq_db),
      .src_empty(src_empty),
      .src_wvalid(src_wvalid),
      .src_werr(src_werr),
      .src_wqe(src_wqe),
      .src_cons(src_cons),
      .src_cons_inc(src_cons_inc),
      .src_rcount(src_rcount),
      .qp_head_bit(qp_head_bit),
      .srq_head_bit(srq_head_bit),
      .top_fetch(top_fetch),
      .top_granted(top_granted),
      .top_grant(top_grant),
      .top_target(top_target),
      .bind_fetch(bind_fetch),
      .bind_granted(bind_granted),
      .bind_grant(bind_grant),
      .bind_target(bind_target),
      .bind_rcount(bind_rcount),
      .ctx_we(item_ctx_we),
      .ctx_next(item_ctx_next),
      .srq_we(item_srq_we),
      .srq_next(item_srq_next),
      .srq_bind(item_srq_bind),
      .job_valid(job_valid),
      .job_kind(job_kind),
      .job_pin(job_pin),
      .job_handle_valid(job_handle_valid),
      .job_place(job_place),
      .job_key(job_key),
      .job_pd(job_pd),
      .job_access(job_access),
      .job_va_base(job_va_base),
      .job_va_offset(job_va_offset),
      .job_check_len(job_check_len),
      .job_resp(job_resp),
      .job_psn(job_psn),
      .job_msn(job_msn),
      .job_msn_prev(job_msn_prev),
      .job_syn(job_syn),
      .job_ack_now(job_ack_now),
      .job_err(job_err),
      .job_fail_syn(job_fail_syn),
      .job_fail_status(job_fail_status),
      .job_cqe(job_cqe),
      .job_wqe_bound(job_wqe_bound),
      .job_cq_opcode(job_cq_opcode),
      .job_cq_status(job_cq_status),
      .job_cq_flags(job_cq_flags),
      .job_cq_wr_id(job_cq_wr_id),
      .job_cq_byte_len(job_cq_byte_len),
      .job_cq_wqe_idx(job_cq_wqe_idx),
      .job_cq_cqn(job_cq_cqn),
      .fetch_valid(item_fetch_valid),
      .fetch_count(item_fetch_count),
      .bind_free(bind_free),
      .rel_valid(item_rel_valid),
      .rel_mask(item_rel_mask),
      .starved_push(item_starved_push),
      .park_push(park_push),
      .park_open(park_open),
      .park_rewait(park_rewait),
      .park_commit(park_commit),
      .fence_set(fence_set),
      .stat_dup(stat_dup),
      .stat_oos(stat_oos),
      .stat_nak_seq(stat_nak_seq),
      .stat_rnr(stat_rnr),
      .stat_nak_err(stat_nak_err)
  );

  // Compare the count before the bind, which is at least one, so that a zero limit never
  // fires. A bind that finds the event queue full leaves the limit set for a later bind.
  wire [IDX_W-1:0] srq_posted = srq_prod - srq_cons;
  wire srq_low = srq_posted <= srq_limit;

  assign limit_fire = ev_valid && ev_kind == EV_ITEM && item_srq_bind && srq_low && limit_room;

  always @(*) begin
    ctx_we = item_ctx_we;
    ctx_next = item_ctx_next;
    srq_we = item_srq_we;
    srq_next = item_srq_next;
    arrive_held = 1'b0;
    bind_index = qp_head_entry;
    starved_push = item_starved_push;
    rel_valid = item_rel_valid;
    rel_mask = item_rel_mask;
    rel_map = qp_map;
    epoch_step = 1'b0;
    srq_window_we = 1'b0;
    srq_window_next = srq_window;

    fetch_valid = item_fetch_valid;
    fetch_is_srq = on_srq;
    fetch_base = on_srq ? srq_base : rq_base;
    fetch_log = on_srq ? srq_log : rq_log;
    fetch_index = run_end;
    fetch_count = item_fetch_count;

    park_key_srq = use_srq;
    park_key = use_srq ? ev_srqn : ev_slot;
    wake_valid = 1'b0;
    wake_is_srq = ev_is_srq;
    wake_key = ev_is_srq ? ev_srqn : ev_slot;

    if (ev_valid) begin
      case (ev_kind)
        // decided by the item stage
        EV_ITEM: begin
          // disarm the SRQ
          if (limit_fire) begin
            srq_next[SQ_LIMIT+:IDX_W] = {IDX_W{1'b0}};
          end
        end

        EV_ARRIVE: begin
          // Only the head can release a wait. An arrival that is not taken
          // still wakes the key, so a wait never outlives its fetch.
          if (ev_is_srq) begin
            wake_valid = !arrive_srq_take || arrive_at_head;
            if (arrive_srq_take) begin
              srq_we = 1'b1;
              srq_next[SQ_WVALID+:SRQ_WINDOW] = srq_wvalid | arrive_srq_bit;
              srq_window_we = 1'b1;
              srq_window_next[arrive_srq_pos*ENTRY_W+:ENTRY_W] = {arrive_err, arrive_wqe};
            end
          end else begin
            // hand the entries of dropped WQEs back through the release queue
            wake_valid = arrive_rq_drop != {RQ_WINDOW{1'b0}} || arrive_rq_take[qp_head_pos];
            if (arrive_rq_take != {RQ_WINDOW{1'b0}}) begin
              ctx_we = 1'b1;
              ctx_next[DY_WVALID+:RQ_WINDOW] = qp_wvalid | arrive_rq_take;
              ctx_next[DY_MAP+:MAP_W] = arrive_rq_map;
              arrive_held = 1'b1;
            end
            rel_valid = arrive_rq_drop != {RQ_WINDOW{1'b0}};
            rel_mask  = arrive_rq_drop;
            rel_map   = arrive_map;
          end
        end

        EV_REFILL: begin
          // A slot that holds no QP any more, or no longer needs the pool, drops the refill.
          if (slot_filled && !fence && !rq_flushed && !use_srq && top_fetch) begin
            if (top_granted) begin
              fetch_valid = 1'b1;
              fetch_count = top_grant;
              ctx_we = 1'b1;
              ctx_next[DY_RCOUNT+:COUNT_W] = src_rcount + top_grant;
            end else if (qp_rcount == {COUNT_W{1'b0}}) begin
              starved_push = 1'b1;
            end
          end
        end

        EV_RELEASE: begin
          // A fenced slot gives its window back for good. An idle slot gives it back only
          // while the starved list waits, and steps its epoch so that its reads in flight
          // can never land in the window requested after this one.
          if (slot_filled && !use_srq && (qp_wvalid != {RQ_WINDOW{1'b0}} || qp_rcount != {COUNT_W{1'b0}}) &&
              (fence || (reclaim_open && !park_hit))) begin
            ctx_we = 1'b1;
            ctx_next[DY_WVALID+:RQ_WINDOW] = {RQ_WINDOW{1'b0}};
            ctx_next[DY_RCOUNT+:COUNT_W] = {COUNT_W{1'b0}};
            rel_valid = 1'b1;
            rel_mask = qp_wvalid;
            epoch_step = !fence;
          end
        end

        EV_SRQ_DB: begin
          srq_we = 1'b1;
          srq_next[SQ_PROD+:IDX_W] = new_prod;
          if (srq_valid && top_fetch) begin
            fetch_valid = 1'b1;
            srq_next[SQ_RCOUNT+:COUNT_W] = top_target;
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
