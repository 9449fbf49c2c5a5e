// Responder execute stage proof checker

`include "bsr_defs.vh"

module bsr_resp_rx_exec_formal #(
    parameter RQ_WINDOW = 8,
    parameter COUNT_W = 4,
    parameter CTX_W = 612,
    parameter SRQ_W = 150,
    parameter PARK_TAG_W = 6
) (
    input wire ev_valid,
    input wire [`BSR_RX_KIND_W-1:0] ev_kind,
    input wire [`BSR_CI_W-1:0] ev_item,
    input wire ev_replay,
    input wire [PARK_TAG_W-1:0] ev_park_tag,
    input wire fence,
    input wire park_hit,
    input wire [PARK_TAG_W-1:0] park_hit_tag,
    input wire park_hit_waiting,
    input wire [CTX_W-1:0] ctx,
    input wire [SRQ_W-1:0] srq,
    input wire ctx_we,
    input wire [CTX_W-1:0] ctx_next,
    input wire srq_we,
    input wire [SRQ_W-1:0] srq_next,
    input wire bind_free,
    input wire srq_bind,
    input wire [COUNT_W-1:0] grant_limit,
    input wire fetch_valid,
    input wire fence_set,
    input wire [`BSR_RX_KIND_W-1:0] job_kind,
    input wire [`BSR_IDX_W-1:0] job_cq_wqe_idx,
    input wire stat_dup,
    input wire stat_oos
);

  localparam PSN_W = `BSR_PSN_W;
  localparam IDX_W = `BSR_IDX_W;
  localparam [2:0] EV_ITEM = 3'd0;
  localparam [2:0] EV_ARRIVE = 3'd1;
  localparam [2:0] EV_SRQ_DB = 3'd2;
  localparam [2:0] EV_REFILL = 3'd4;
  localparam [2:0] JOB_NULL = 3'd0;
  localparam [2:0] JOB_RANGE = 3'd6;
  localparam [PSN_W:0] HALF = 1 << (PSN_W - 1);
  localparam [PSN_W:0] WRAP = 1 << PSN_W;
  localparam DY_RCOUNT = `BSR_RXC_CFG_END + RQ_WINDOW;
  localparam [COUNT_W-1:0] WINDOW = RQ_WINDOW;
  localparam [IDX_W-1:0] WINDOW_WQES = RQ_WINDOW;

  // item and context fields
  wire item = ev_valid && ev_kind == EV_ITEM;
  wire net = ev_item[`BSR_CI_NET];
  wire in_error = ev_item[`BSR_CI_STATE] == `BSR_QPS_ERR;
  wire [PSN_W-1:0] psn = ev_item[`BSR_PH_PSN];
  wire [PSN_W-1:0] epsn = ctx[`BSR_RXC_EPSN+:PSN_W];
  wire [PSN_W-1:0] epsn_next = ctx_next[`BSR_RXC_EPSN+:PSN_W];
  wire use_srq = ctx[`BSR_RXC_USESRQ];
  wire [IDX_W-1:0] rq_cons = ctx[`BSR_RXC_CONS+:IDX_W];
  wire [IDX_W-1:0] rq_prod = ctx[`BSR_RXC_PROD+:IDX_W];
  wire [IDX_W-1:0] rq_cons_next = ctx_next[`BSR_RXC_CONS+:IDX_W];
  wire srq_valid = srq[`BSR_RXQ_VALID];
  wire [IDX_W-1:0] srq_cons = srq[`BSR_RXQ_CONS+:IDX_W];
  wire [IDX_W-1:0] srq_prod = srq[`BSR_RXQ_PROD+:IDX_W];
  wire [IDX_W-1:0] srq_cons_next = srq_next[`BSR_RXQ_CONS+:IDX_W];

  // items that reach the PSN check
  wire replay_current = park_hit && ev_park_tag == park_hit_tag && !park_hit_waiting;
  wire stale = ev_replay && !replay_current;
  wire parked = park_hit && !ev_replay;
  wire checked = item && net && !stale && !parked && !in_error && !fence;

  // In the reference rule the distance back from the expected PSN decides a
  // duplicate, the distance forward an out-of-sequence packet.
  wire [PSN_W:0] back = ({1'b0, epsn} + WRAP - {1'b0, psn}) & (WRAP - 1);
  wire [PSN_W:0] ahead = ({1'b0, psn} + WRAP - {1'b0, epsn}) & (WRAP - 1);
  wire is_new = psn == epsn;
  wire is_dup = back != 0 && back <= HALF;
  wire is_oos = ahead != 0 && ahead < HALF;

  // PSN classes
  always @(*) begin
    assert (is_new + is_dup + is_oos == 1);
    if (checked) begin
      assert (stat_dup == is_dup);
      assert (stat_oos == is_oos);
    end else begin
      assert (!stat_dup);
      assert (!stat_oos);
    end
    if (checked && !is_new) begin
      assert (!ctx_we || epsn_next == epsn);
      assert (!bind_free && !srq_bind);
    end
    if (checked && is_oos) assert (job_kind == JOB_NULL);
  end

  // only a new PSN moves the expected PSN
  always @(*) begin
    if (ev_valid && ctx_we && epsn_next != epsn) assert (checked && is_new);
  end

  // a receive queue bind takes the consumer index and moves it on by one
  always @(*) begin
    if (ev_valid && bind_free) begin
      assert (checked && is_new && !use_srq);
      assert (rq_cons != rq_prod);
      assert (ctx_we && rq_cons_next == rq_cons + 1'b1);
      assert (job_cq_wqe_idx == rq_cons);
      assert (!srq_bind);
    end
    if (ev_valid && srq_bind) begin
      assert (checked && is_new && use_srq && srq_valid);
      assert (srq_cons != srq_prod);
      assert (srq_we && srq_cons_next == srq_cons + 1'b1);
      assert (job_cq_wqe_idx == srq_cons);
    end
  end

  // A bind of a packet of 256 bytes or more, with a full window posted and credits for every
  // missing WQE, requests them all. A fault of the same packet gives the window back instead.
  wire [`BSR_PKTLEN_W-1:0] paylen = ev_item[`BSR_PH_PAYLEN];
  wire [COUNT_W-1:0] rcount = ctx[DY_RCOUNT+:COUNT_W];
  wire [COUNT_W-1:0] rcount_next = ctx_next[DY_RCOUNT+:COUNT_W];
  wire [IDX_W-1:0] posted_after_bind = rq_prod - rq_cons - 1'b1;
  wire [COUNT_W-1:0] missing = WINDOW - rcount + 1'b1;
  wire window_sane = rcount != 0 && rcount <= WINDOW;

  always @(*) begin
    if (ev_valid && bind_free && paylen >= 256 && posted_after_bind >= WINDOW_WQES &&
        window_sane && grant_limit >= missing && !fence_set) begin
      assert (ctx_we && rcount_next == WINDOW);
      assert (fetch_valid);
    end
  end

  // nothing else moves a consumer index but a flush or a table write
  always @(*) begin
    if (ev_valid && ctx_we && rq_cons_next != rq_cons) assert (bind_free || job_kind == JOB_RANGE);
    if (ev_valid && srq_we && srq_cons_next != srq_cons) begin
      assert (srq_bind || (ev_kind != EV_ITEM && ev_kind != EV_ARRIVE &&
          ev_kind != EV_SRQ_DB && ev_kind != EV_REFILL));
    end
  end

endmodule

bind bsr_resp_rx_exec bsr_resp_rx_exec_formal #(
    .RQ_WINDOW(RQ_WINDOW),
    .COUNT_W(COUNT_W),
    .CTX_W(CTX_W),
    .SRQ_W(SRQ_W),
    .PARK_TAG_W(PARK_TAG_W)
) u_formal (
    .ev_valid(ev_valid),
    .ev_kind(ev_kind),
    .ev_item(ev_item),
    .ev_replay(ev_replay),
    .ev_park_tag(ev_park_tag),
    .fence(fence),
    .park_hit(park_hit),
    .park_hit_tag(park_hit_tag),
    .park_hit_waiting(park_hit_waiting),
    .ctx(ctx),
    .srq(srq),
    .ctx_we(ctx_we),
    .ctx_next(ctx_next),
    .srq_we(srq_we),
    .srq_next(srq_next),
    .bind_free(bind_free),
    .srq_bind(item_srq_bind),
    .grant_limit(grant_limit),
    .fetch_valid(fetch_valid),
    .fence_set(fence_set),
    .job_kind(job_kind),
    .job_cq_wqe_idx(job_cq_wqe_idx),
    .stat_dup(stat_dup),
    .stat_oos(stat_oos)
);
