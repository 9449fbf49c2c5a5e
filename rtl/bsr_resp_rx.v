// Responder receive

`include "bsr_defs.vh"

module bsr_resp_rx #(
    parameter NUM_SLOTS  = `BSR_NUM_SLOTS,
    parameter NUM_SRQ    = `BSR_NUM_SRQ,
    parameter RQ_WINDOW  = (`BSR_DATA_W > 512) ? 16 : 8,
    parameter SRQ_WINDOW = 8,
    parameter POOL_SIZE  = `BSR_RX_POOL_SIZE,
    parameter FETCH_READS = `BSR_RX_FETCH_READS
) (
    input wire clk,
    input wire rst,

    // items from the cache
    input wire s_rxreq_valid,
    output wire s_rxreq_ready,
    input wire [`BSR_CI_W-1:0] s_rxreq_data,

    // slice fill and writeback
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,
    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [8*`BSR_SLICE_RX_BYTES-1:0] s_wb_data,

    // SRQ doorbells and table writes
    input wire s_db_srq_valid,
    output wire s_db_srq_ready,
    input wire [`BSR_DB_W-1:0] s_db_srq_data,
    input wire s_tw_srq_valid,
    output wire s_tw_srq_ready,
    input wire [`BSR_TW_W-1:0] s_tw_srq_data,

    // receive WQE reads
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // placement writes
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,

    // memory checks on the receive port
    output wire m_mchk_valid,
    input wire m_mchk_ready,
    output wire [`BSR_KEY_W-1:0] m_mchk_key,
    output wire [`BSR_PD_W-1:0] m_mchk_pd,
    output wire [`BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [`BSR_LEN_W-1:0] m_mchk_len,
    output wire [`BSR_QPN_W-1:0] m_mchk_qpn,
    output wire [`BSR_RX_TAG_W-1:0] m_mchk_tag,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RX_PAGE_LEFT_W-1:0] s_mres_page_left,
    input wire [`BSR_QPN_W-1:0] s_mres_qpn,
    input wire [`BSR_RX_TAG_W-1:0] s_mres_tag,

    // receive completions
    output wire m_cr_valid,
    input wire m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

    // receive handle and pin release
    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,
    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // receive WQE waits in the cache
    output wire m_xwait_open_valid,
    input wire m_xwait_open_ready,
    output wire [`BSR_QPN_W-1:0] m_xwait_open_qpn,
    output wire [`BSR_SLOT_W-1:0] m_xwait_open_slot,
    output wire m_xwait_close_valid,
    output wire [`BSR_QPN_W-1:0] m_xwait_close_qpn,

    // responses to the response side
    output wire m_rsp_valid,
    input wire m_rsp_ready,
    output wire [`BSR_RX_RSP_KIND_W-1:0] m_rsp_kind,
    output wire [`BSR_SLOT_W-1:0] m_rsp_slot,
    output wire [`BSR_QPN_W-1:0] m_rsp_qpn,
    output wire m_rsp_pin,
    output wire [`BSR_PSN_W-1:0] m_rsp_psn,
    output wire [`BSR_MSN_W-1:0] m_rsp_msn,
    output wire [`BSR_RX_SYN_W-1:0] m_rsp_syn,
    output wire m_rsp_ack_now,
    output wire [`BSR_WSEQ_W-1:0] m_rsp_wait_seq,
    output wire [`BSR_RX_OPCODE_W-1:0] m_rsp_opcode,
    output wire [`BSR_ADDR_W-1:0] m_rsp_va,
    output wire [`BSR_KEY_W-1:0] m_rsp_rkey,
    output wire [`BSR_LEN_W-1:0] m_rsp_len,
    output wire [`BSR_RX_ATOMIC_W-1:0] m_rsp_swap,
    output wire [`BSR_RX_ATOMIC_W-1:0] m_rsp_cmp,
    output wire m_wnote_valid,
    output wire [`BSR_WSEQ_W-1:0] m_wnote_seq,
    output wire [`BSR_SLOT_W-1:0] m_wnote_slot,
    output wire [`BSR_PSN_W-1:0] m_wnote_psn,
    output wire [`BSR_MSN_W-1:0] m_wnote_msn,

    // SRQ limit events
    output wire m_srq_limit_valid,
    input wire m_srq_limit_ready,
    output wire [`BSR_SRQN_W-1:0] m_srq_limit_srqn,

    // statistics
    output wire stat_dup,
    output wire stat_oos
);

  // window sizes are powers of two, the SRQ one no larger than the RQ one
  localparam COUNT_W = $clog2(RQ_WINDOW) + 1;
  localparam ENTRY_W = `BSR_RX_WQE_W + 1;
  localparam POOL_W = $clog2(POOL_SIZE);
  localparam EPOCH_W = `BSR_RX_EPOCH_W;
  localparam CTX_W = `BSR_RXC_CFG_END + RQ_WINDOW + COUNT_W + `BSR_QPN_W + RQ_WINDOW * POOL_W;
  localparam SRQ_W = `BSR_RXQ_WVALID + SRQ_WINDOW + COUNT_W;
  localparam EV_DATA_W = 256;
  localparam PARK_TAG_W = 6;
  localparam SLICE_W = 8 * `BSR_SLICE_RX_BYTES;
  localparam [2:0] EV_ITEM = 3'd0;

  // Read tags are limited by the host read client's tag width.
  localparam TAG_LIMIT = 1 << `BSR_DMA_TAG_W;
  localparam NUM_FETCH = (FETCH_READS > TAG_LIMIT) ? TAG_LIMIT : FETCH_READS;

  // execute stage operands
  wire ev_valid;
  wire [2:0] ev_kind;
  wire [`BSR_CI_W-1:0] ev_item;
  wire ev_replay;
  wire [PARK_TAG_W-1:0] ev_park_tag;
  wire [`BSR_SLOT_W-1:0] ev_slot;
  wire [`BSR_SRQN_W-1:0] ev_srqn;
  wire ev_is_srq;
  wire [EV_DATA_W-1:0] ev_data;
  wire [`BSR_LEN_W-1:0] ev_read_span;
  wire ev_read_empty;
  wire [CTX_W-1:0] ev_ctx;
  wire [SRQ_W-1:0] ev_srq;
  wire [SRQ_WINDOW*ENTRY_W-1:0] ev_srq_window;
  wire ev_fence;
  wire limit_room;
  wire limit_fire;
  wire [CTX_W-1:0] lookup_ctx;
  wire [`BSR_SRQN_W-1:0] lookup_srqn;
  wire [CTX_W-1:0] fill_word;
  wire fill_write;
  wire wb_read;
  wire [CTX_W-1:0] wb_ctx;
  wire [CTX_W-1:0] wb_ctx_clear;
  wire wb_release;
  wire [RQ_WINDOW-1:0] wb_rel_mask;
  wire [RQ_WINDOW*POOL_W-1:0] wb_rel_map;

  // receive WQE pool
  wire s1_valid;
  wire [`BSR_SLOT_W-1:0] s1_slot;
  wire s1_refill;
  wire s2_refill;
  wire [POOL_W-1:0] lookup_pool_a;
  wire [POOL_W-1:0] lookup_pool_b;
  wire [ENTRY_W-1:0] ev_pool_a;
  wire [ENTRY_W-1:0] ev_pool_b;
  wire ev_pool_use_b;
  wire [EPOCH_W-1:0] ev_epoch;
  wire ev_filled;
  wire [COUNT_W-1:0] grant_limit;
  wire pool_short;
  wire [POOL_W-1:0] alloc_index;
  wire pool_we;
  wire [POOL_W-1:0] pool_windex;
  wire [ENTRY_W-1:0] pool_wdata;
  wire alloc;
  wire arrive_held;
  wire bind_free;
  wire [POOL_W-1:0] bind_index;
  wire rel_valid;
  wire [RQ_WINDOW-1:0] rel_mask;
  wire [RQ_WINDOW*POOL_W-1:0] rel_map;
  wire rel_room;
  wire starved_push;
  wire refill_valid;
  wire refill_ready;
  wire [`BSR_SLOT_W-1:0] refill_slot;
  wire reclaim_open;
  wire epoch_step;
  wire release_valid;
  wire release_ready;
  wire [`BSR_SLOT_W-1:0] release_slot;

  // execute stage results
  wire ctx_we;
  wire [CTX_W-1:0] ctx_next;
  wire srq_we;
  wire [SRQ_W-1:0] srq_next;
  wire srq_window_we;
  wire [SRQ_WINDOW*ENTRY_W-1:0] srq_window_next;
  wire fence_set;
  wire post_fence_set;
  wire [`BSR_SLOT_W-1:0] post_fence_slot;

  // job fields
  wire job_valid;
  wire [2:0] job_kind;
  wire job_pin;
  wire job_handle_valid;
  wire job_place;
  wire [`BSR_KEY_W-1:0] job_key;
  wire [`BSR_PD_W-1:0] job_pd;
  wire [`BSR_ACC_W-1:0] job_access;
  wire [`BSR_ADDR_W-1:0] job_va_base;
  wire [`BSR_LEN_W-1:0] job_va_offset;
  wire [`BSR_LEN_W-1:0] job_check_len;
  wire [1:0] job_resp;
  wire [`BSR_PSN_W-1:0] job_psn;
  wire [`BSR_MSN_W-1:0] job_msn;
  wire [`BSR_MSN_W-1:0] job_msn_prev;
  wire [7:0] job_syn;
  wire job_ack_now;
  wire job_err;
  wire [7:0] job_fail_syn;
  wire [7:0] job_fail_status;
  wire job_cqe;
  wire job_wqe_bound;
  wire [7:0] job_cq_opcode;
  wire [7:0] job_cq_status;
  wire [7:0] job_cq_flags;
  wire [63:0] job_cq_wr_id;
  wire [`BSR_LEN_W-1:0] job_cq_byte_len;
  wire [`BSR_IDX_W-1:0] job_cq_wqe_idx;
  wire [`BSR_CQN_W-1:0] job_cq_cqn;

  // fetch and park
  wire fetch_valid;
  wire fetch_is_srq;
  wire [`BSR_ADDR_W-1:0] fetch_base;
  wire [4:0] fetch_log;
  wire [`BSR_IDX_W-1:0] fetch_index;
  wire [COUNT_W-1:0] fetch_count;
  wire [EPOCH_W-1:0] fetch_epoch;
  wire [`BSR_QPN_W-1:0] fetch_qpn;
  wire park_push;
  wire park_open;
  wire park_rewait;
  wire park_commit;
  wire park_key_srq;
  wire [`BSR_SLOT_W-1:0] park_key;
  wire wake_valid;
  wire wake_is_srq;
  wire [`BSR_SLOT_W-1:0] wake_key;
  wire park_hit;
  wire [PARK_TAG_W-1:0] park_hit_tag;
  wire park_hit_waiting;
  wire item_room;
  wire replay_valid;
  wire replay_ready;
  wire [`BSR_CI_W-1:0] replay_data;
  wire [PARK_TAG_W-1:0] replay_tag;
  wire arrive_valid;
  wire arrive_ready;
  wire arrive_is_srq;
  wire [`BSR_SLOT_W-1:0] arrive_slot;
  wire [`BSR_SRQN_W-1:0] arrive_srqn;
  wire [EV_DATA_W-1:0] arrive_data;
  wire fetch_room;
  wire place_room;
  wire unused_stat_nak_seq;
  wire unused_stat_rnr;
  wire unused_stat_nak_err;
  wire unused_post_nak_err;
  wire [1:0] unused_limit_count;
  wire exec_stat_dup;
  wire exec_stat_oos;

  wire [16:0] payoff = ev_item[`BSR_PH_PAYOFF];

  bsr_resp_rx_pipe #(
      .CTX_W(CTX_W),
      .SRQ_W(SRQ_W),
      .SRQ_WINDOW(SRQ_WINDOW),
      .POOL_SIZE(POOL_SIZE),
      .POOL_W(POOL_W),
      .ENTRY_W(ENTRY_W),
      .EV_DATA_W(EV_DATA_W),
      .PARK_TAG_W(PARK_TAG_W),
      .SLICE_W(SLICE_W),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_SRQ(NUM_SRQ)
  ) u_pipe (
      .clk(clk),
      .rst(rst),
      .s_rxreq_valid(s_rxreq_valid),
      .s_rxreq_ready(s_rxreq_ready),
      .s_rxreq_data(s_rxreq_data),
      .s_replay_valid(replay_valid),
      .s_replay_ready(replay_ready),
      .s_replay_data(replay_data),
      .s_replay_tag(replay_tag),
      .s_arrive_valid(arrive_valid),
      .s_arrive_ready(arrive_ready),
      .s_arrive_is_srq(arrive_is_srq),
      .s_arrive_slot(arrive_slot),
      .s_arrive_srqn(arrive_srqn),
      .s_arrive_data(arrive_data),
      .s_refill_valid(refill_valid),
      .s_refill_ready(refill_ready),
      .s_refill_slot(refill_slot),
      .s_release_valid(release_valid),
      .s_release_ready(release_ready),
      .s_release_slot(release_slot),
      .s_db_srq_valid(s_db_srq_valid),
      .s_db_srq_ready(s_db_srq_ready),
      .s_db_srq_data(s_db_srq_data),
      .s_tw_srq_valid(s_tw_srq_valid),
      .s_tw_srq_ready(s_tw_srq_ready),
      .s_tw_srq_data(s_tw_srq_data),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_word(fill_word),
      .fill_write(fill_write),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .wb_read(wb_read),
      .wb_ctx(wb_ctx),
      .wb_ctx_clear(wb_ctx_clear),
      .wb_release(wb_release),
      .rel_room(rel_room),
      .room(fetch_room && place_room && rel_room),
      .item_room(item_room),
      .ev_valid(ev_valid),
      .ev_kind(ev_kind),
      .ev_item(ev_item),
      .ev_replay(ev_replay),
      .ev_park_tag(ev_park_tag),
      .ev_slot(ev_slot),
      .ev_srqn(ev_srqn),
      .ev_is_srq(ev_is_srq),
      .ev_data(ev_data),
      .ev_read_span(ev_read_span),
      .ev_read_empty(ev_read_empty),
      .ev_ctx(ev_ctx),
      .ev_srq(ev_srq),
      .ev_srq_window(ev_srq_window),
      .ev_fence(ev_fence),
      .s1_valid(s1_valid),
      .s1_slot(s1_slot),
      .s1_refill(s1_refill),
      .s2_refill(s2_refill),
      .lookup_ctx(lookup_ctx),
      .lookup_srqn(lookup_srqn),
      .lookup_pool_a(lookup_pool_a),
      .lookup_pool_b(lookup_pool_b),
      .ev_pool_a(ev_pool_a),
      .ev_pool_b(ev_pool_b),
      .ev_pool_use_b(ev_pool_use_b),
      .pool_we(pool_we),
      .pool_windex(pool_windex),
      .pool_wdata(pool_wdata),
      .ctx_we(ctx_we),
      .ctx_next(ctx_next),
      .srq_we(srq_we),
      .srq_next(srq_next),
      .bind_step(bind_free),
      .srq_window_we(srq_window_we),
      .srq_window_next(srq_window_next),
      .fence_set(fence_set),
      .post_fence_set(post_fence_set),
      .post_fence_slot(post_fence_slot)
  );

  bsr_resp_rx_exec #(
      .RQ_WINDOW(RQ_WINDOW),
      .SRQ_WINDOW(SRQ_WINDOW),
      .COUNT_W(COUNT_W),
      .ENTRY_W(ENTRY_W),
      .POOL_W(POOL_W),
      .EPOCH_W(EPOCH_W),
      .CTX_W(CTX_W),
      .SRQ_W(SRQ_W),
      .EV_DATA_W(EV_DATA_W),
      .PARK_TAG_W(PARK_TAG_W)
  ) u_exec (
      .ev_valid(ev_valid),
      .ev_kind(ev_kind),
      .ev_item(ev_item),
      .ev_replay(ev_replay),
      .ev_park_tag(ev_park_tag),
      .ev_slot(ev_slot),
      .ev_srqn(ev_srqn),
      .ev_is_srq(ev_is_srq),
      .ev_data(ev_data),
      .ev_read_span(ev_read_span),
      .ev_read_empty(ev_read_empty),
      .ctx(ev_ctx),
      .srq(ev_srq),
      .srq_window(ev_srq_window),
      .fence(ev_fence),
      .limit_room(limit_room),
      .pool_a(ev_pool_a),
      .pool_b(ev_pool_b),
      .pool_use_b(ev_pool_use_b),
      .ev_epoch(ev_epoch),
      .ev_filled(ev_filled),
      .grant_limit(grant_limit),
      .pool_short(pool_short),
      .park_hit(park_hit),
      .park_hit_tag(park_hit_tag),
      .park_hit_waiting(park_hit_waiting),
      .lookup_ctx(lookup_ctx),
      .lookup_srqn(lookup_srqn),
      .lookup_pool_a(lookup_pool_a),
      .lookup_pool_b(lookup_pool_b),
      .fill_data(s_fill_data),
      .fill_word(fill_word),
      .wb_ctx(wb_ctx),
      .wb_ctx_clear(wb_ctx_clear),
      .wb_rel_mask(wb_rel_mask),
      .wb_rel_map(wb_rel_map),
      .ctx_we(ctx_we),
      .ctx_next(ctx_next),
      .srq_we(srq_we),
      .srq_next(srq_next),
      .srq_window_we(srq_window_we),
      .srq_window_next(srq_window_next),
      .limit_fire(limit_fire),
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
      .fetch_valid(fetch_valid),
      .fetch_is_srq(fetch_is_srq),
      .fetch_base(fetch_base),
      .fetch_log(fetch_log),
      .fetch_index(fetch_index),
      .fetch_count(fetch_count),
      .fetch_epoch(fetch_epoch),
      .fetch_qpn(fetch_qpn),
      .arrive_held(arrive_held),
      .bind_free(bind_free),
      .bind_index(bind_index),
      .rel_valid(rel_valid),
      .rel_mask(rel_mask),
      .rel_map(rel_map),
      .starved_push(starved_push),
      .reclaim_open(reclaim_open),
      .epoch_step(epoch_step),
      .park_push(park_push),
      .park_open(park_open),
      .park_rewait(park_rewait),
      .park_commit(park_commit),
      .park_key_srq(park_key_srq),
      .park_key(park_key),
      .wake_valid(wake_valid),
      .wake_is_srq(wake_is_srq),
      .wake_key(wake_key),
      .fence_set(fence_set),
      .stat_dup(exec_stat_dup),
      .stat_oos(exec_stat_oos),
      .stat_nak_seq(unused_stat_nak_seq),
      .stat_rnr(unused_stat_rnr),
      .stat_nak_err(unused_stat_nak_err)
  );

  // queue SRQ limit events for the completion engine
  bsr_fifo #(
      .WIDTH(`BSR_SRQN_W),
      .DEPTH(2)
  ) u_limit_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(limit_fire),
      .s_ready(limit_room),
      .s_data(ev_srqn),
      .m_valid(m_srq_limit_valid),
      .m_ready(m_srq_limit_ready),
      .m_data(m_srq_limit_srqn),
      .count(unused_limit_count)
  );

  bsr_resp_rx_park #(
      .PARK_TAG_W(PARK_TAG_W)
  ) u_park (
      .clk(clk),
      .rst(rst),
      .lookup_slot(ev_slot),
      .hit(park_hit),
      .hit_tag(park_hit_tag),
      .hit_waiting(park_hit_waiting),
      .act_valid(ev_valid && ev_kind == EV_ITEM),
      .act_item(ev_item),
      .act_tag(ev_park_tag),
      .act_push(park_push),
      .act_open(park_open),
      .act_rewait(park_rewait),
      .act_commit(park_commit),
      .act_key_srq(park_key_srq),
      .act_key(park_key),
      .wake_valid(wake_valid),
      .wake_is_srq(wake_is_srq),
      .wake_key(wake_key),
      .item_room(item_room),
      .m_replay_valid(replay_valid),
      .m_replay_ready(replay_ready),
      .m_replay_data(replay_data),
      .m_replay_tag(replay_tag),
      .m_xwait_open_valid(m_xwait_open_valid),
      .m_xwait_open_ready(m_xwait_open_ready),
      .m_xwait_open_qpn(m_xwait_open_qpn),
      .m_xwait_open_slot(m_xwait_open_slot),
      .m_xwait_close_valid(m_xwait_close_valid),
      .m_xwait_close_qpn(m_xwait_close_qpn)
  );

  bsr_resp_rx_fetch #(
      .NUM_FETCH (NUM_FETCH),
      .BEAT_DEPTH(`BSR_RX_FETCH_BEATS),
      .COUNT_W   (COUNT_W),
      .EPOCH_W   (EPOCH_W),
      .RQ_WINDOW (RQ_WINDOW),
      .POOL_W    (POOL_W),
      .ENTRY_W   (ENTRY_W),
      .EV_DATA_W (EV_DATA_W)
  ) u_fetch (
      .clk(clk),
      .rst(rst),
      .s_fetch_valid(fetch_valid),
      .s_fetch_is_srq(fetch_is_srq),
      .s_fetch_slot(ev_slot),
      .s_fetch_srqn(ev_srqn),
      .s_fetch_qpn(fetch_qpn),
      .s_fetch_epoch(fetch_epoch),
      .s_fetch_base(fetch_base),
      .s_fetch_log(fetch_log),
      .s_fetch_index(fetch_index),
      .s_fetch_count(fetch_count),
      .room(fetch_room),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .alloc(alloc),
      .alloc_index(alloc_index),
      .pool_we(pool_we),
      .pool_windex(pool_windex),
      .pool_wdata(pool_wdata),
      .m_arrive_valid(arrive_valid),
      .m_arrive_ready(arrive_ready),
      .m_arrive_is_srq(arrive_is_srq),
      .m_arrive_slot(arrive_slot),
      .m_arrive_srqn(arrive_srqn),
      .m_arrive_data(arrive_data)
  );

  // receive WQE pool bookkeeping
  bsr_resp_rx_pool #(
      .POOL_SIZE(POOL_SIZE),
      .POOL_W(POOL_W),
      .RQ_WINDOW(RQ_WINDOW),
      .COUNT_W(COUNT_W),
      .EPOCH_W(EPOCH_W),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_pool (
      .clk(clk),
      .rst(rst),
      .fill_do(fill_write),
      .fill_slot(s_fill_slot),
      .wb_read(wb_read),
      .wb_slot(s_wb_slot),
      .s1_valid(s1_valid),
      .s1_slot(s1_slot),
      .s2_slot(ev_slot),
      .epoch_step(epoch_step),
      .ev_epoch(ev_epoch),
      .ev_filled(ev_filled),
      .s1_refill(s1_refill),
      .s2_refill(s2_refill),
      .grant_limit(grant_limit),
      .pool_short(pool_short),
      .take_valid(fetch_valid && !fetch_is_srq),
      .take_count(fetch_count),
      .alloc(alloc),
      .arrive_held(arrive_held),
      .alloc_index(alloc_index),
      .bind_free(bind_free),
      .bind_index(bind_index),
      .rel_valid(rel_valid || wb_release),
      .rel_mask(wb_release ? wb_rel_mask : rel_mask),
      .rel_map(wb_release ? wb_rel_map : rel_map),
      .rel_room(rel_room),
      .starved_push(starved_push),
      .starved_slot(ev_slot),
      .refill_valid(refill_valid),
      .refill_ready(refill_ready),
      .refill_slot(refill_slot),
      .item_seen(ev_valid && ev_kind == EV_ITEM),
      .post_fence_set(post_fence_set),
      .post_fence_slot(post_fence_slot),
      .reclaim_open(reclaim_open),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_slot(release_slot)
  );

  bsr_resp_rx_place #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_place (
      .clk(clk),
      .rst(rst),
      .s_job_valid(job_valid),
      .s_job_kind(job_kind),
      .s_job_slot(ev_slot),
      .s_job_qpn(ev_item[`BSR_CI_QPN]),
      .s_job_pin(job_pin),
      .s_job_handle_valid(job_handle_valid),
      .s_job_handle(ev_item[`BSR_ND_HANDLE]),
      .s_job_place(job_place),
      .s_job_key(job_key),
      .s_job_pd(job_pd),
      .s_job_access(job_access),
      .s_job_va_base(job_va_base),
      .s_job_va_offset(job_va_offset),
      .s_job_check_len(job_check_len),
      .s_job_paylen(ev_item[`BSR_PH_PAYLEN]),
      .s_job_payoff(payoff[`BSR_BUF_AW-1:0]),
      .s_job_resp(job_resp),
      .s_job_psn(job_psn),
      .s_job_msn(job_msn),
      .s_job_msn_prev(job_msn_prev),
      .s_job_syn(job_syn),
      .s_job_ack_now(job_ack_now),
      .s_job_err(job_err),
      .s_job_fail_syn(job_fail_syn),
      .s_job_fail_status(job_fail_status),
      .s_job_cqe(job_cqe),
      .s_job_wqe_bound(job_wqe_bound),
      .s_job_cq_opcode(job_cq_opcode),
      .s_job_cq_status(job_cq_status),
      .s_job_cq_flags(job_cq_flags),
      .s_job_cq_wr_id(job_cq_wr_id),
      .s_job_cq_byte_len(job_cq_byte_len),
      .s_job_cq_wqe_idx(job_cq_wqe_idx),
      .s_job_cq_cqn(job_cq_cqn),
      .s_job_imm(ev_item[`BSR_PH_IMM]),
      .s_job_opcode(ev_item[`BSR_PH_OPCODE]),
      .s_job_swap(ev_item[`BSR_PH_SWAP]),
      .s_job_cmp(ev_item[`BSR_PH_CMP]),
      .room(place_room),
      .m_mchk_valid(m_mchk_valid),
      .m_mchk_ready(m_mchk_ready),
      .m_mchk_key(m_mchk_key),
      .m_mchk_pd(m_mchk_pd),
      .m_mchk_access(m_mchk_access),
      .m_mchk_va(m_mchk_va),
      .m_mchk_len(m_mchk_len),
      .m_mchk_qpn(m_mchk_qpn),
      .m_mchk_tag(m_mchk_tag),
      .s_mres_valid(s_mres_valid),
      .s_mres_ready(s_mres_ready),
      .s_mres_status(s_mres_status),
      .s_mres_iova(s_mres_iova),
      .s_mres_page_left(s_mres_page_left),
      .s_mres_qpn(s_mres_qpn),
      .s_mres_tag(s_mres_tag),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_src(m_wr_req_src),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_ring(m_wr_req_ring),
      .m_wr_req_handle(m_wr_req_handle),
      .m_wr_req_release(m_wr_req_release),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .wnote_valid(m_wnote_valid),
      .wnote_seq(m_wnote_seq),
      .wnote_slot(m_wnote_slot),
      .wnote_psn(m_wnote_psn),
      .wnote_msn(m_wnote_msn),
      .m_cr_valid(m_cr_valid),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(m_cr_data),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_kind(m_rsp_kind),
      .m_rsp_slot(m_rsp_slot),
      .m_rsp_qpn(m_rsp_qpn),
      .m_rsp_pin(m_rsp_pin),
      .m_rsp_psn(m_rsp_psn),
      .m_rsp_msn(m_rsp_msn),
      .m_rsp_syn(m_rsp_syn),
      .m_rsp_ack_now(m_rsp_ack_now),
      .m_rsp_wait_seq(m_rsp_wait_seq),
      .m_rsp_opcode(m_rsp_opcode),
      .m_rsp_va(m_rsp_va),
      .m_rsp_rkey(m_rsp_rkey),
      .m_rsp_len(m_rsp_len),
      .m_rsp_swap(m_rsp_swap),
      .m_rsp_cmp(m_rsp_cmp),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .fill_write(fill_write),
      .fill_slot(s_fill_slot),
      .post_fence_set(post_fence_set),
      .post_fence_slot(post_fence_slot),
      .stat_nak_err(unused_post_nak_err)
  );

  // Register the counter pulses, because the PSN check behind them leaves no time for the
  // output delay. The counters see each event one cycle later.
  reg stat_dup_reg;
  reg stat_oos_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_dup_reg <= 1'b0;
      stat_oos_reg <= 1'b0;
    end else begin
      stat_dup_reg <= exec_stat_dup;
      stat_oos_reg <= exec_stat_oos;
    end
  end

  assign stat_dup = stat_dup_reg;
  assign stat_oos = stat_oos_reg;

endmodule
