// Requester completion execute stage

`include "bsr_defs.vh"

module bsr_req_comp_exec #(
    parameter REC_AW = 13
) (
    input wire [`BSR_RC_OP_KIND_W-1:0] op_kind,
    input wire [`BSR_CI_W-1:0] op_payload,
    input wire [`BSR_PSN_W-1:0] op_psn_next,
    input wire [REC_AW-1:0] op_rec,
    input wire [`BSR_RC_WALK_MODE_W-1:0] op_mode,
    input wire op_retired,
    input wire op_nopin,
    input wire [`BSR_SSN_W-1:0] op_ssn,
    input wire [`BSR_RC_ORD_W-1:0] op_ord,

    input wire [`BSR_RC_SLICE_W-1:0] slice_cur,
    input wire stale,
    input wire [`BSR_AP_W-1:0] rec_word,
    input wire [REC_AW-1:0] rec_next,
    input wire rec_next_rd,
    input wire rec_sel_rd,
    input wire [REC_AW-1:0] rec_addr,

    output wire [`BSR_RC_SLICE_W-1:0] slice_new,

    output wire free_en,
    output wire [REC_AW-1:0] free_rec,

    output wire walk_push,
    output wire [`BSR_RC_WALK_MODE_W-1:0] walk_mode,
    output wire [REC_AW-1:0] walk_rec,
    output wire walk_retired,
    output wire walk_nopin,
    output wire [`BSR_SSN_W-1:0] credit_ssn,
    output wire [`BSR_RC_ORD_W-1:0] credit_ord,

    output reg place_push,
    output reg place_ring,
    output reg place_restart,

    output wire pin_push,
    output reg  rel_push,

    output wire tmr_push,
    output wire [`BSR_RC_TMR_KIND_W-1:0] tmr_action,

    output wire adv_valid,
    output wire cqe_valid,
    output wire [`BSR_RC_STATUS_W-1:0] status,
    output wire post_valid,
    output wire rewind_post,
    output wire credit_post,
    output wire [REC_AW-1:0] rewind_rec,
    output wire qperr_valid,
    output wire flush_valid,
    output wire flush_from_msn,

    output reg  stat_nak,
    output reg  stat_rnr,
    output wire stat_retransmit,
    output reg  stat_timeout
);

  // op kinds and walk modes
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_ITEM = 2'd0;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_APPEND = 2'd1;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_TXERR = 2'd3;

  // timer kinds
  localparam [`BSR_RC_TMR_KIND_W-1:0] TMR_IDLE = 2'd0;
  localparam [`BSR_RC_TMR_KIND_W-1:0] TMR_ACK = 2'd1;
  localparam [`BSR_RC_TMR_KIND_W-1:0] TMR_RNR = 2'd2;

  // error codes kept in the slice
  localparam [`BSR_RC_ERR_W-1:0] ERR_RETRY = 3'd0;
  localparam [`BSR_RC_ERR_W-1:0] ERR_RNR = 3'd1;
  localparam [`BSR_RC_ERR_W-1:0] ERR_BAD_RESP = 3'd5;
  localparam [`BSR_RC_ERR_W-1:0] ERR_LOCAL = 3'd6;
  localparam [`BSR_RC_ERR_W-1:0] ERR_PROT = 3'd7;

  // placement events
  localparam [`BSR_LK_W-1:0] KIND_PLACED = 4'hE;
  localparam [1:0] PS_OK = 2'd0;
  localparam [1:0] PS_PROT = 2'd1;
  localparam [1:0] PS_HOST = 2'd2;
  localparam EV_STATUS = 24;
  localparam EV_LAST = 26;
  localparam EV_RELEASE = 27;

  localparam PSN_W = `BSR_PSN_W;
  localparam ORD_W = `BSR_RC_ORD_W;
  localparam RETRY_W = `BSR_RC_RETRY_W;
  localparam [RETRY_W-1:0] RNR_UNLIMITED = 3'd7;

  `include "bsr_req_comp_seq.vh"

  // op fields
  wire op_item = op_kind == OP_ITEM;
  wire op_append = op_kind == OP_APPEND;
  wire op_txerr = op_kind == OP_TXERR;
  wire [PSN_W-1:0] txerr_psn = op_payload[PSN_W-1:0];
  wire [`BSR_CI_BODY] body = op_payload[`BSR_CI_BODY];
  wire item_net = op_payload[`BSR_CI_NET];
  wire [`BSR_LK_W-1:0] item_kind = op_payload[`BSR_CI_KIND];
  wire [`BSR_QPS_W-1:0] item_state = op_payload[`BSR_CI_STATE];
  wire [`BSR_RC_OPCODE_W-1:0] opcode = body[`BSR_PH_OPCODE];
  wire [PSN_W-1:0] psn = body[`BSR_PH_PSN];
  wire [`BSR_RC_SYN_W-1:0] syndrome = body[`BSR_PH_SYN];
  wire [PSN_W-1:0] aeth_msn = body[`BSR_PH_MSN];
  wire [`BSR_RC_TMR_KIND_W-1:0] timer_kind = body[`BSR_LB_TIMER_KIND];
  wire [`BSR_RC_TMR_GEN_W-1:0] timer_gen = body[`BSR_LB_TIMER_GEN];
  wire [2:0] syn_class = syndrome[7:5];
  wire [`BSR_AP_W-1:0] ap = op_payload[`BSR_AP_W-1:0];
  wire [1:0] place_status = body[EV_STATUS+:2];
  wire place_last = body[EV_LAST];
  wire place_release = body[EV_RELEASE];
  wire [`BSR_PKTLEN_W-1:0] paylen = body[`BSR_PH_PAYLEN];

  // slice fields
  wire [PSN_W-1:0] ack_psn = slice_cur[`BSR_RC_ACK_PSN_LSB+:PSN_W];
  wire [PSN_W-1:0] end_psn = slice_cur[`BSR_RC_END_PSN_LSB+:PSN_W];
  wire [PSN_W-1:0] rnr_psn = slice_cur[`BSR_RC_RNR_PSN_LSB+:PSN_W];
  wire [PSN_W-1:0] rd_psn = slice_cur[`BSR_RC_RD_PSN_LSB+:PSN_W];
  wire [REC_AW-1:0] head = slice_cur[`BSR_RC_HEAD_LSB+:REC_AW];
  wire [REC_AW-1:0] tail = slice_cur[`BSR_RC_TAIL_LSB+:REC_AW];
  wire [REC_AW-1:0] rew_rec = slice_cur[`BSR_RC_REW_REC_LSB+:REC_AW];
  wire [RETRY_W-1:0] retry_used = slice_cur[`BSR_RC_RETRY_USED_LSB+:RETRY_W];
  wire [RETRY_W-1:0] rnr_used = slice_cur[`BSR_RC_RNR_USED_LSB+:RETRY_W];
  wire [`BSR_RC_TMR_GEN_W-1:0] gen = slice_cur[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W];
  wire [ORD_W-1:0] rd_count = slice_cur[`BSR_RC_RD_COUNT_LSB+:ORD_W];
  wire [`BSR_RC_ERR_W-1:0] err_code = slice_cur[`BSR_RC_ERR_CODE_LSB+:`BSR_RC_ERR_W];
  wire nonempty = slice_cur[`BSR_RC_NONEMPTY_LSB];
  wire rd_valid = slice_cur[`BSR_RC_RD_VALID_LSB];
  wire gap = slice_cur[`BSR_RC_GAP_LSB];
  wire rnr_wait = slice_cur[`BSR_RC_RNR_WAIT_LSB];
  wire armed = slice_cur[`BSR_RC_TMR_ARMED_LSB];
  wire fence = slice_cur[`BSR_RC_FENCE_LSB];
  wire flushed = slice_cur[`BSR_RC_FLUSHED_LSB];
  wire walking = slice_cur[`BSR_RC_WALKING_LSB];
  wire rew_active = slice_cur[`BSR_RC_REW_ACTIVE_LSB];
  wire rew_hit = slice_cur[`BSR_RC_REW_HIT_LSB];
  wire [RETRY_W-1:0] cfg_retry = slice_cur[`BSR_RC_CF_RETRY_LSB+:RETRY_W];
  wire [RETRY_W-1:0] cfg_rnr_retry = slice_cur[`BSR_RC_CF_RNR_RETRY_LSB+:RETRY_W];
  wire [REC_AW-1:0] rd_rec = slice_cur[`BSR_RC_RD_REC_LSB+:REC_AW];
  wire [ORD_W-1:0] placed = slice_cur[`BSR_RC_PLACED_LSB+:ORD_W];
  wire rd_guess = slice_cur[`BSR_RC_RD_GUESS_LSB];

  // record fields
  wire [PSN_W-1:0] rec_ssn = rec_word[`BSR_AP_SSN];
  wire [PSN_W-1:0] rec_last = rec_word[`BSR_AP_LAST_PSN];
  wire [`BSR_WQE_OP_W-1:0] rec_op = rec_word[`BSR_AP_OPCODE];

  // Items, appends and records share wide words of which only a few fields
  // matter here. The PD rides along in the slice for the placement port.
  wire unused_ok = &{1'b0, op_payload, rec_word, body, ap, slice_cur, 1'b0};

  // PSNs relative to the oldest unacknowledged one
  wire [PSN_W-1:0] rel_psn = psn - ack_psn;
  wire [PSN_W-1:0] rel_end = nonempty ? end_psn - ack_psn : {PSN_W{1'b0}};
  wire [PSN_W-1:0] rel_rd = rd_psn - ack_psn;
  wire psn_live = rel_psn < rel_end;

  // The new oldest unacknowledged PSN is the old one, psn + 1, psn or the
  // awaited Read PSN, and the new MSN the old one or the AETH MSN. Compare
  // every candidate at once and select afterwards, so that no compare waits
  // for the classification.
  wire [PSN_W-1:0] msn_cur = slice_cur[`BSR_RC_MSN_LSB+:PSN_W];
  wire [PSN_W-1:0] psn_next = op_psn_next;
  wire [PSN_W-1:0] rel_psn_next = psn_next - ack_psn;
  wire psn_next_ok = (rel_psn_next != {PSN_W{1'b0}}) && (rel_psn_next <= rel_end);
  wire psn_ok = (rel_psn != {PSN_W{1'b0}}) && (rel_psn <= rel_end);
  wire rd_ok = (rel_rd != {PSN_W{1'b0}}) && (rel_rd <= rel_end);
  wire aeth_newer = after(aeth_msn, msn_cur);
  wire psn_next_end = psn_next == end_psn;
  wire psn_end = psn == end_psn;
  wire rd_end_eq = rd_psn == end_psn;
  wire rnr_after_last = after(rnr_psn, rec_last);

  // record bounds against every candidate PSN and MSN
  wire ack_past_last = after(ack_psn, rec_last);
  wire psn_next_past_last = after(psn_next, rec_last);
  wire psn_past_last = after(psn, rec_last);
  wire rd_past_last = after(rd_psn, rec_last);
  wire ack_past_next = after_next(ack_psn, rec_last);
  wire psn_next_past_next = after_next(psn_next, rec_last);
  wire psn_past_next = after_next(psn, rec_last);
  wire rd_past_next = after_next(rd_psn, rec_last);
  wire ssn_after_msn = after(rec_ssn, msn_cur);
  wire ssn_after_aeth = after(rec_ssn, aeth_msn);
  wire next_ssn_after_msn = next_after(rec_ssn, msn_cur);
  wire next_ssn_after_aeth = next_after(rec_ssn, aeth_msn);

  // response classes
  wire is_ack_pkt = opcode == `BSR_OP_ACK;
  wire qperr_live = op_item && !item_net && (item_kind == `BSR_LK_QPERR) && !fence;
  wire qperr_fenced = fence && slice_cur[`BSR_RC_QPERR_LSB];
  wire err_done = slice_cur[`BSR_RC_ERR_DONE_LSB];
  wire place_event = op_item && !item_net && (item_kind == KIND_PLACED);

  // A fence still takes placement events until the error status has been
  // given or a placement has failed, because the walk waits for the
  // placement of responses taken before the error.
  wire drop = op_item && (((item_state == `BSR_QPS_ERR) && !qperr_live) ||
      (fence && !(place_event && (qperr_fenced || (!err_done && !rnr_wait)))));
  wire is_resp = op_item && item_net && !drop;
  wire is_timer = op_item && !item_net && (item_kind == `BSR_LK_TIMER) && !drop;
  wire is_placed = place_event && !drop;
  wire rd_opcode = ((opcode >= `BSR_OP_READ_RESP_FIRST) && (opcode <= `BSR_OP_READ_RESP_ONLY)) ||
      (opcode == `BSR_OP_ATOMIC_ACK);

  // A read response needs the tracked record in this pass. When the read
  // stage fetched another one, the response is treated as unexpected.
  // After a Read ends, the record behind it is taken as the next tracked one
  // on trust, and the first response or ACK that reads it confirms or
  // refutes that.
  wire rec_read = rec_sel_rd && rd_valid && (rec_addr == rd_rec) && is_rd_op(rec_op);
  wire rec_is_rd = rec_read && (opcode != `BSR_OP_ACK);
  wire guess_live = op_item && item_net && !drop && rd_valid && rd_guess;
  wire guess_confirm = guess_live && rec_read;
  wire guess_refute = guess_live && !rec_read && rec_sel_rd && (rec_addr == rd_rec);
  wire resp_rd_valid = rd_valid && !(item_net && rd_opcode && !rec_is_rd) &&
      !(rd_guess && !guess_confirm);
  wire refute_safe = guess_refute && is_ack_pkt && !psn_past_last;
  wire rd_unknown = ((rd_valid && rd_guess && !guess_confirm) || (!rd_valid && (rd_count != {ORD_W{1'b0}}))) &&
      !refute_safe;
  wire txerr_live = op_txerr && !fence;

  // Hold a Read or Atomic whose responses have all arrived until it is
  // placed. No response is taken under the fence, so the bounds of the
  // slice as read are the ones that count. A fatal NAK may move the oldest
  // unacknowledged PSN past a Read that never got its responses, so under
  // the unit's own fence the record must also end below the PSN kept in the
  // RNR field, which is the failed packet or the oldest unacknowledged PSN
  // from before the failure.
  function slice_hold;
    input [PSN_W-1:0] ssn;
    input [PSN_W-1:0] last;
    input [PSN_W-1:0] msn;
    input [PSN_W-1:0] ack;
    input [PSN_W-1:0] rnr;
    input [ORD_W-1:0] placed_count;
    input fenced;
    input qperr;
    input done;
    input waiting;
    begin
      slice_hold = !after(ssn, msn) && after(ack, last) && (placed_count == {ORD_W{1'b0}}) &&
          ((fenced && qperr) || (!done && (!fenced || (after(rnr, last) && !waiting))));
    end
  endfunction

  wire hold_slice = slice_hold(
      rec_ssn,
      rec_last,
      slice_cur[`BSR_RC_MSN_LSB+:PSN_W],
      ack_psn,
      rnr_psn,
      placed,
      fence,
      slice_cur[`BSR_RC_QPERR_LSB],
      slice_cur[`BSR_RC_ERR_DONE_LSB],
      rnr_wait
  );
  wire place_ok_last = is_placed && (place_status == PS_OK) && place_last;
  wire place_failed = is_placed && (place_status != PS_OK);
  wire place_hold = is_rd_op(rec_op) && hold_slice && !place_ok_last && !place_failed;

  wire implied;
  wire prog_try;
  wire [PSN_W-1:0] prog_psn;
  wire [PSN_W-1:0] rel_prog;
  wire take_msn;
  wire resp_retry;
  wire resp_fail;
  wire [`BSR_RC_ERR_W-1:0] resp_fail_code;
  wire rd_step;
  wire rd_end;
  wire resp_stat_nak;
  wire resp_stat_rnr;

  bsr_req_comp_resp u_resp (
      .is_resp(is_resp),
      .opcode(opcode),
      .psn(psn),
      .syndrome(syndrome),
      .ack_psn(ack_psn),
      .rnr_psn(rnr_psn),
      .rd_psn(rd_psn),
      .rel_psn(rel_psn),
      .rel_rd(rel_rd),
      .psn_live(psn_live),
      .rd_valid(resp_rd_valid),
      .rd_unknown(rd_unknown),
      .gap(gap),
      .rnr_wait(rnr_wait),
      .implied(implied),
      .prog_try(prog_try),
      .prog_psn(prog_psn),
      .rel_prog(rel_prog),
      .take_msn(take_msn),
      .retry_req(resp_retry),
      .fail_now(resp_fail),
      .fail_code(resp_fail_code),
      .rd_step(rd_step),
      .rd_end(rd_end),
      .stat_nak(resp_stat_nak),
      .stat_rnr(resp_stat_rnr)
  );

  // Progress is checked against every candidate PSN in parallel, so the
  // relative form of the chosen one is not needed.
  wire unused_prog = &{1'b0, rel_prog, 1'b0};

  // working copies of the slice
  reg [PSN_W-1:0] n_ack;
  reg [PSN_W-1:0] n_msn;
  reg [REC_AW-1:0] n_rd_rec;
  reg [ORD_W-1:0] n_placed;
  reg n_err_at_psn;
  reg n_rd_guess;
  reg [PSN_W-1:0] n_end;
  reg [PSN_W-1:0] n_rnr_psn;
  reg [PSN_W-1:0] n_rd_psn;
  reg [REC_AW-1:0] n_head;
  reg [REC_AW-1:0] n_tail;
  reg [REC_AW-1:0] n_rew_rec;
  reg [RETRY_W-1:0] n_retry_used;
  reg [RETRY_W-1:0] n_rnr_used;
  reg [`BSR_RC_TMR_GEN_W-1:0] n_gen;
  reg [ORD_W-1:0] n_rd_count;
  reg [`BSR_RC_ERR_W-1:0] n_err_code;
  reg n_nonempty;
  reg n_rd_valid;
  reg n_gap;
  reg n_rnr_wait;
  reg n_armed;
  reg n_fence;
  reg n_err_done;
  reg n_qperr;
  reg n_flushed;
  reg n_walking;
  reg n_rew_pend;
  reg n_find_pend;
  reg n_rew_active;
  reg n_rew_hit;
  reg [`BSR_RC_SLICE_W-1:0] slice_mid;

  // candidate compares after selection
  reg prog_next;
  reg prog_same;
  reg prog_ok;
  reg prog_end;
  reg last_acked;
  reg next_first_acked;
  reg ssn_pending;
  reg next_ssn_pending;
  reg n_rnr_after_last;

  // decisions and the outputs that retirement may change
  reg progressed;
  reg retry_req;
  reg fail_now;
  reg [`BSR_RC_ERR_W-1:0] fail_code;
  reg early_tmr_push;
  reg [`BSR_RC_TMR_KIND_W-1:0] early_tmr_action;
  reg early_free_en;
  reg [REC_AW-1:0] early_free_rec;
  reg early_post_valid;
  reg [`BSR_SSN_W-1:0] early_credit_ssn;
  reg [ORD_W-1:0] early_credit_ord;

  always @(*) begin
    n_ack = ack_psn;
    n_msn = slice_cur[`BSR_RC_MSN_LSB+:PSN_W];
    n_rd_rec = rd_rec;
    n_placed = placed;
    n_err_at_psn = slice_cur[`BSR_RC_ERR_AT_PSN_LSB];
    n_rd_guess = rd_guess;
    early_credit_ssn = op_ssn;
    early_credit_ord = op_ord;
    n_end = end_psn;
    n_rnr_psn = rnr_psn;
    n_rnr_after_last = rnr_after_last;
    n_rd_psn = rd_psn;
    n_head = head;
    n_tail = tail;
    n_rew_rec = rew_rec;
    n_retry_used = retry_used;
    n_rnr_used = rnr_used;
    n_gen = gen;
    n_rd_count = rd_count;
    n_err_code = err_code;
    n_nonempty = nonempty;
    n_rd_valid = rd_valid;
    n_gap = gap;
    n_rnr_wait = rnr_wait;
    n_armed = armed;
    n_fence = fence;
    n_err_done = slice_cur[`BSR_RC_ERR_DONE_LSB];
    n_qperr = slice_cur[`BSR_RC_QPERR_LSB];
    n_flushed = flushed;
    n_walking = walking;
    n_rew_pend = slice_cur[`BSR_RC_REW_PEND_LSB];
    n_find_pend = slice_cur[`BSR_RC_FIND_PEND_LSB];
    n_rew_active = rew_active;
    n_rew_hit = rew_hit;

    progressed = 1'b0;
    retry_req = resp_retry;
    fail_now = resp_fail;
    fail_code = resp_fail_code;
    early_tmr_action = TMR_IDLE;
    early_tmr_push = 1'b0;

    early_free_en = 1'b0;
    early_free_rec = head;
    rel_push = 1'b0;
    place_push = 1'b0;
    place_ring = 1'b0;
    place_restart = 1'b0;

    early_post_valid = 1'b0;
    stat_nak = resp_stat_nak;
    stat_rnr = resp_stat_rnr;
    stat_timeout = 1'b0;

    // add an appended record to the list
    if (op_append) begin
      if (flushed) begin
        early_free_en  = 1'b1;
        early_free_rec = op_rec;
        // a Read appended after the flush still owes its ORD credit
        if (is_rd_op(ap[`BSR_AP_OPCODE])) begin
          early_post_valid = 1'b1;
          early_credit_ssn = ap[`BSR_AP_SSN];
          early_credit_ord = {{(ORD_W - 1) {1'b0}}, 1'b1};
        end
      end else begin
        if (!nonempty) begin
          n_head = op_rec;
        end
        n_tail = op_rec;
        n_nonempty = 1'b1;
        n_end = ap[`BSR_AP_LAST_PSN] + 1'b1;
        if (is_rd_op(ap[`BSR_AP_OPCODE])) begin
          if (!rd_valid && (rd_count == {ORD_W{1'b0}}) && !n_find_pend) begin
            n_rd_valid = 1'b1;
            n_rd_psn   = ap[`BSR_AP_FIRST_PSN];
            n_rd_rec   = op_rec;
          end else begin
            n_rd_count = rd_count + 1'b1;
          end
        end
        if (!armed && !rnr_wait && !fence) begin
          early_tmr_push   = 1'b1;
          early_tmr_action = TMR_ACK;
        end
      end
    end

    // release what every item carries
    if (op_item) begin
      rel_push = item_net || ((item_kind == KIND_PLACED) && place_release);
    end

    // settle a guessed next Read or Atomic
    if (guess_confirm) begin
      n_rd_guess = 1'b0;
      n_rd_count = rd_count - 1'b1;
    end else if (guess_refute && !stale && (rec_addr != tail) && rec_next_rd) begin
      n_rd_rec = rec_next;
      n_rd_psn = rec_last + 1'b1;
    end else if (guess_refute) begin
      n_rd_guess  = 1'b0;
      n_rd_valid  = 1'b0;
      n_find_pend = 1'b1;
    end

    // step the tracked Read or Atomic and hand the response to placement
    if (rd_step) begin
      n_rd_psn = rd_psn + 1'b1;
      n_gap = 1'b0;
      place_push = 1'b1;
      place_restart = gap;
      place_ring = (opcode != `BSR_OP_ATOMIC_ACK) && (paylen != {`BSR_PKTLEN_W{1'b0}});
      rel_push = !place_ring;
      // Track the record behind on trust only when its link marks a Read or
      // Atomic. A response that refutes a guess is dropped, so a walk finds
      // the next Read or Atomic instead.
      if (rd_end) begin
        n_rd_valid = 1'b0;
        n_rd_guess = 1'b0;
        if ((n_rd_count != {ORD_W{1'b0}}) && !stale && rec_next_rd) begin
          n_rd_valid = 1'b1;
          n_rd_guess = 1'b1;
          n_rd_rec   = rec_next;
          n_rd_psn   = rec_last + 1'b1;
        end else if (n_rd_count != {ORD_W{1'b0}}) begin
          n_find_pend = 1'b1;
        end
      end
    end

    // acknowledge up to the new PSN
    prog_next = prog_psn == psn_next;
    prog_same = !prog_next && (prog_psn == psn);
    prog_ok   = prog_next ? psn_next_ok : (prog_same ? psn_ok : rd_ok);
    if (prog_try && prog_ok) begin
      n_ack = prog_psn;
      n_gap = 1'b0;
      n_retry_used = {RETRY_W{1'b0}};
      n_rnr_used = {RETRY_W{1'b0}};
      progressed = 1'b1;
    end
    last_acked = !progressed ? ack_past_last :
        (prog_next ? psn_next_past_last : (prog_same ? psn_past_last : rd_past_last));
    next_first_acked = !progressed ? ack_past_next :
        (prog_next ? psn_next_past_next : (prog_same ? psn_past_next : rd_past_next));
    ssn_pending = ssn_after_msn;
    next_ssn_pending = next_ssn_after_msn;
    if (take_msn && aeth_newer) begin
      n_msn = aeth_msn;
      ssn_pending = ssn_after_aeth;
      next_ssn_pending = next_ssn_after_aeth;
    end

    // restart the ACK timer on progress
    prog_end = prog_next ? psn_next_end : (prog_same ? psn_end : rd_end_eq);
    if (progressed && !n_rnr_wait) begin
      early_tmr_push   = armed || !prog_end;
      early_tmr_action = prog_end ? TMR_IDLE : TMR_ACK;
    end

    // RNR NAK waits, or runs out of RNR retries
    if (is_resp && is_ack_pkt && (syn_class == `BSR_SYN_RNR) && prog_try && !implied) begin
      if ((cfg_rnr_retry != RNR_UNLIMITED) && (n_rnr_used == cfg_rnr_retry)) begin
        fail_now  = 1'b1;
        fail_code = ERR_RNR;
      end else begin
        if (cfg_rnr_retry != RNR_UNLIMITED) begin
          n_rnr_used = n_rnr_used + 1'b1;
        end
        n_rnr_wait = 1'b1;
        n_rnr_psn = psn;
        n_rnr_after_last = psn_past_last;
        n_rew_pend = 1'b0;
        n_gap = 1'b0;
        early_tmr_push = 1'b1;
        early_tmr_action = TMR_RNR;
      end
    end

    // timer expiry, dropped when a later arm replaced it
    if (is_timer && armed && (timer_gen == gen)) begin
      if ((timer_kind == TMR_ACK) && !rnr_wait) begin
        stat_timeout = 1'b1;
        if (!nonempty || (ack_psn == end_psn)) begin
          early_tmr_push   = 1'b1;
          early_tmr_action = TMR_IDLE;
        end else begin
          n_gap = 1'b0;
          retry_req = 1'b1;
        end
      end else if ((timer_kind == TMR_RNR) && rnr_wait) begin
        n_rnr_wait = 1'b0;
        n_rew_pend = 1'b1;
        n_gap = 1'b1;
        early_tmr_push = 1'b1;
        early_tmr_action = TMR_ACK;
      end
    end

    // spend a retry and rewind to the oldest unacknowledged PSN
    if (retry_req) begin
      if (n_retry_used == cfg_retry) begin
        fail_now  = 1'b1;
        fail_code = ERR_RETRY;
      end else begin
        n_retry_used = n_retry_used + 1'b1;
        n_rew_pend = 1'b1;
        n_gap = 1'b1;
        early_tmr_push = 1'b1;
        early_tmr_action = TMR_ACK;
      end
    end

    // fail on a payload read error and keep its PSN for the walk
    if (txerr_live) begin
      fail_now = 1'b1;
      fail_code = ERR_LOCAL;
      n_rnr_wait = 1'b0;
      n_rnr_psn = txerr_psn;
      n_rnr_after_last = after(txerr_psn, rec_last);
      n_err_at_psn = 1'b1;
    end

    // count a finished placement, or fail on a placement error
    if (is_placed) begin
      if (place_status == PS_OK) begin
        if (place_last) begin
          n_placed = placed + 1'b1;
        end
      end else if (fence) begin
        // End every hold and drop the later placement events, because the
        // Read whose placement failed may not have reached the head yet.
        // The RNR wait bit is free once fenced and marks this.
        n_qperr = 1'b0;
        n_rnr_wait = 1'b1;
      end else begin
        fail_now = 1'b1;
        n_rnr_wait = 1'b1;
        fail_code = (place_status == PS_PROT) ? ERR_PROT :
            (place_status == PS_HOST) ? ERR_LOCAL : ERR_BAD_RESP;
        n_rnr_psn = body[PSN_W-1:0];
        n_rnr_after_last = after(body[PSN_W-1:0], rec_last);
        n_err_at_psn = 1'b1;
      end
    end

    // keep the PSN that bounds the held Reads
    if (fail_now && !n_err_at_psn) begin
      n_rnr_psn = ack_psn;
    end

    // pack the slice for retirement
    slice_mid = slice_cur;
    slice_mid[`BSR_RC_ACK_PSN_LSB+:PSN_W] = n_ack;
    slice_mid[`BSR_RC_MSN_LSB+:PSN_W] = n_msn;
    slice_mid[`BSR_RC_RD_REC_LSB+:`BSR_RC_RD_REC_W] = {{(`BSR_REC_W - REC_AW) {1'b0}}, n_rd_rec};
    slice_mid[`BSR_RC_PLACED_LSB+:ORD_W] = n_placed;
    slice_mid[`BSR_RC_ERR_AT_PSN_LSB] = n_err_at_psn;
    slice_mid[`BSR_RC_RD_GUESS_LSB] = n_rd_guess;
    slice_mid[`BSR_RC_END_PSN_LSB+:PSN_W] = n_end;
    slice_mid[`BSR_RC_RNR_PSN_LSB+:PSN_W] = n_rnr_psn;
    slice_mid[`BSR_RC_RD_PSN_LSB+:PSN_W] = n_rd_psn;
    slice_mid[`BSR_RC_HEAD_LSB+:`BSR_RC_HEAD_W] = {{(`BSR_REC_W - REC_AW) {1'b0}}, n_head};
    slice_mid[`BSR_RC_TAIL_LSB+:`BSR_RC_TAIL_W] = {{(`BSR_REC_W - REC_AW) {1'b0}}, n_tail};
    slice_mid[`BSR_RC_REW_REC_LSB+:`BSR_RC_REW_REC_W] = {{(`BSR_REC_W - REC_AW) {1'b0}}, n_rew_rec};
    slice_mid[`BSR_RC_RETRY_USED_LSB+:RETRY_W] = n_retry_used;
    slice_mid[`BSR_RC_RNR_USED_LSB+:RETRY_W] = n_rnr_used;
    slice_mid[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W] = n_gen;
    slice_mid[`BSR_RC_RD_COUNT_LSB+:ORD_W] = n_rd_count;
    slice_mid[`BSR_RC_ERR_CODE_LSB+:`BSR_RC_ERR_W] = n_err_code;
    slice_mid[`BSR_RC_NONEMPTY_LSB] = n_nonempty;
    slice_mid[`BSR_RC_RD_VALID_LSB] = n_rd_valid;
    slice_mid[`BSR_RC_GAP_LSB] = n_gap;
    slice_mid[`BSR_RC_RNR_WAIT_LSB] = n_rnr_wait;
    slice_mid[`BSR_RC_TMR_ARMED_LSB] = n_armed;
    slice_mid[`BSR_RC_FENCE_LSB] = n_fence;
    slice_mid[`BSR_RC_ERR_DONE_LSB] = n_err_done;
    slice_mid[`BSR_RC_QPERR_LSB] = n_qperr;
    slice_mid[`BSR_RC_FLUSHED_LSB] = n_flushed;
    slice_mid[`BSR_RC_WALKING_LSB] = n_walking;
    slice_mid[`BSR_RC_REW_PEND_LSB] = n_rew_pend;
    slice_mid[`BSR_RC_FIND_PEND_LSB] = n_find_pend;
    slice_mid[`BSR_RC_REW_ACTIVE_LSB] = n_rew_active;
    slice_mid[`BSR_RC_REW_HIT_LSB] = n_rew_hit;
  end

  bsr_req_comp_retire #(
      .REC_AW(REC_AW)
  ) u_retire (
      .op_kind(op_kind),
      .op_mode(op_mode),
      .op_rec(op_rec),
      .op_retired(op_retired),
      .op_nopin(op_nopin),
      .op_ord(op_ord),
      .slice_cur(slice_cur),
      .slice_mid(slice_mid),
      .rec_word(rec_word),
      .rec_next(rec_next),
      .stale(stale),
      .rec_sel_rd(rec_sel_rd),
      .drop(drop),
      .qperr_live(qperr_live),
      .place_hold(place_hold),
      .txerr_live(txerr_live),
      .fail_now(fail_now),
      .fail_code(fail_code),
      .progressed(progressed),
      .take_msn(take_msn),
      .place_push(place_push),
      .rnr_after_last(n_rnr_after_last),
      .last_acked(last_acked),
      .next_first_acked(next_first_acked),
      .ssn_pending(ssn_pending),
      .next_ssn_pending(next_ssn_pending),
      .early_tmr_push(early_tmr_push),
      .early_tmr_action(early_tmr_action),
      .early_free_en(early_free_en),
      .early_free_rec(early_free_rec),
      .early_post_valid(early_post_valid),
      .early_credit_ssn(early_credit_ssn),
      .early_credit_ord(early_credit_ord),
      .slice_new(slice_new),
      .tmr_push(tmr_push),
      .tmr_action(tmr_action),
      .free_en(free_en),
      .free_rec(free_rec),
      .walk_push(walk_push),
      .walk_mode(walk_mode),
      .walk_rec(walk_rec),
      .walk_retired(walk_retired),
      .walk_nopin(walk_nopin),
      .credit_ssn(credit_ssn),
      .credit_ord(credit_ord),
      .pin_push(pin_push),
      .adv_valid(adv_valid),
      .cqe_valid(cqe_valid),
      .status(status),
      .post_valid(post_valid),
      .rewind_post(rewind_post),
      .credit_post(credit_post),
      .rewind_rec(rewind_rec),
      .qperr_valid(qperr_valid),
      .flush_valid(flush_valid),
      .flush_from_msn(flush_from_msn),
      .stat_retransmit(stat_retransmit)
  );

endmodule
