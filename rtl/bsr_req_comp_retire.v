// Requester completion retirement and walks

`include "bsr_defs.vh"

module bsr_req_comp_retire #(
    parameter REC_AW = 13
) (
    input wire [`BSR_RC_OP_KIND_W-1:0] op_kind,
    input wire [`BSR_RC_WALK_MODE_W-1:0] op_mode,
    input wire [REC_AW-1:0] op_rec,
    input wire op_retired,
    input wire op_nopin,
    input wire [`BSR_RC_ORD_W-1:0] op_ord,

    input wire [`BSR_RC_SLICE_W-1:0] slice_cur,
    input wire [`BSR_RC_SLICE_W-1:0] slice_mid,
    input wire [`BSR_AP_W-1:0] rec_word,
    input wire [REC_AW-1:0] rec_next,
    input wire stale,
    input wire rec_sel_rd,

    input wire drop,
    input wire qperr_live,
    input wire place_hold,
    input wire txerr_live,
    input wire fail_now,
    input wire [`BSR_RC_ERR_W-1:0] fail_code,
    input wire progressed,
    input wire take_msn,
    input wire place_push,
    input wire rnr_after_last,
    input wire last_acked,
    input wire next_first_acked,
    input wire ssn_pending,
    input wire next_ssn_pending,

    input wire early_tmr_push,
    input wire [`BSR_RC_TMR_KIND_W-1:0] early_tmr_action,
    input wire early_free_en,
    input wire [REC_AW-1:0] early_free_rec,
    input wire early_post_valid,
    input wire [`BSR_SSN_W-1:0] early_credit_ssn,
    input wire [`BSR_RC_ORD_W-1:0] early_credit_ord,

    output reg [`BSR_RC_SLICE_W-1:0] slice_new,

    output reg tmr_push,
    output reg [`BSR_RC_TMR_KIND_W-1:0] tmr_action,

    output reg free_en,
    output reg [REC_AW-1:0] free_rec,

    output reg walk_push,
    output reg [`BSR_RC_WALK_MODE_W-1:0] walk_mode,
    output reg [REC_AW-1:0] walk_rec,
    output reg walk_retired,
    output reg walk_nopin,
    output reg [`BSR_SSN_W-1:0] credit_ssn,
    output reg [`BSR_RC_ORD_W-1:0] credit_ord,

    output reg pin_push,

    output reg adv_valid,
    output reg cqe_valid,
    output reg [`BSR_RC_STATUS_W-1:0] status,
    output reg post_valid,
    output reg rewind_post,
    output reg credit_post,
    output reg [REC_AW-1:0] rewind_rec,
    output reg qperr_valid,
    output reg flush_valid,
    output reg flush_from_msn,

    output reg stat_retransmit
);

  // op kinds and walk modes
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_ITEM = 2'd0;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_WALK = 2'd2;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_TXERR = 2'd3;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_RETIRE = 2'd0;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_SEARCH = 2'd1;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_FIND = 2'd2;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_LOCAL = 2'd3;

  localparam [`BSR_RC_TMR_KIND_W-1:0] TMR_IDLE = 2'd0;

  // error codes kept in the slice
  localparam [`BSR_RC_ERR_W-1:0] ERR_RETRY = 3'd0;
  localparam [`BSR_RC_ERR_W-1:0] ERR_RNR = 3'd1;
  localparam [`BSR_RC_ERR_W-1:0] ERR_INV_REQ = 3'd2;
  localparam [`BSR_RC_ERR_W-1:0] ERR_ACCESS = 3'd3;
  localparam [`BSR_RC_ERR_W-1:0] ERR_REM_OP = 3'd4;
  localparam [`BSR_RC_ERR_W-1:0] ERR_LOCAL = 3'd6;
  localparam [`BSR_RC_ERR_W-1:0] ERR_PROT = 3'd7;

  localparam PSN_W = `BSR_PSN_W;
  localparam ORD_W = `BSR_RC_ORD_W;

  `include "bsr_req_comp_seq.vh"

  function [`BSR_RC_STATUS_W-1:0] err_status;
    input [`BSR_RC_ERR_W-1:0] code;
    begin
      case (code)
        ERR_RETRY: err_status = `BSR_ST_RETRY_EXC_ERR;
        ERR_RNR: err_status = `BSR_ST_RNR_RETRY_EXC_ERR;
        ERR_INV_REQ: err_status = `BSR_ST_REM_INV_REQ_ERR;
        ERR_ACCESS: err_status = `BSR_ST_REM_ACCESS_ERR;
        ERR_REM_OP: err_status = `BSR_ST_REM_OP_ERR;
        ERR_LOCAL: err_status = `BSR_ST_LOC_QP_OP_ERR;
        ERR_PROT: err_status = `BSR_ST_LOC_PROT_ERR;
        default: err_status = `BSR_ST_BAD_RESP_ERR;
      endcase
    end
  endfunction

  wire op_item = op_kind == OP_ITEM;
  wire op_walk = op_kind == OP_WALK;
  wire op_txerr = op_kind == OP_TXERR;
  wire walk_retire_mode = (op_mode == WALK_RETIRE) || (op_mode == WALK_LOCAL);
  wire fence_early = slice_cur[`BSR_RC_FENCE_LSB] || qperr_live;

  // fields as the op found them
  wire [PSN_W-1:0] ack_psn = slice_cur[`BSR_RC_ACK_PSN_LSB+:PSN_W];
  wire [REC_AW-1:0] head = slice_cur[`BSR_RC_HEAD_LSB+:REC_AW];
  wire [REC_AW-1:0] rew_rec = slice_cur[`BSR_RC_REW_REC_LSB+:REC_AW];
  wire [`BSR_RC_TMR_GEN_W-1:0] gen = slice_cur[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W];
  wire nonempty = slice_cur[`BSR_RC_NONEMPTY_LSB];
  wire armed = slice_cur[`BSR_RC_TMR_ARMED_LSB];
  wire walking = slice_cur[`BSR_RC_WALKING_LSB];
  wire rew_active = slice_cur[`BSR_RC_REW_ACTIVE_LSB];
  wire rew_hit = slice_cur[`BSR_RC_REW_HIT_LSB];

  // record fields
  wire [PSN_W-1:0] rec_ssn = rec_word[`BSR_AP_SSN];
  wire [PSN_W-1:0] rec_first = rec_word[`BSR_AP_FIRST_PSN];
  wire [`BSR_WQE_OP_W-1:0] rec_op = rec_word[`BSR_AP_OPCODE];
  wire [7:0] rec_flags = rec_word[`BSR_AP_FLAGS];

  // Records and slices are wide words of which only a few fields matter here.
  wire unused_ok = &{1'b0, rec_word, rec_flags, slice_cur, 1'b0};

  // working copies of the slice
  reg [REC_AW-1:0] n_rd_rec;
  reg [ORD_W-1:0] n_placed;
  reg n_err_at_psn;
  reg [PSN_W-1:0] n_rd_psn;
  reg [REC_AW-1:0] n_head;
  reg [REC_AW-1:0] n_tail;
  reg [REC_AW-1:0] n_rew_rec;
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
  reg n_rnr_after_last;

  // decisions
  reg eval_head;
  reg retirable;
  reg retired;
  reg held;
  reg more_retire;
  reg need_walk;
  reg walk_end;
  reg found;

  always @(*) begin
    n_rd_rec = slice_mid[`BSR_RC_RD_REC_LSB+:REC_AW];
    n_placed = slice_mid[`BSR_RC_PLACED_LSB+:ORD_W];
    n_err_at_psn = slice_mid[`BSR_RC_ERR_AT_PSN_LSB];
    n_rd_psn = slice_mid[`BSR_RC_RD_PSN_LSB+:PSN_W];
    n_head = slice_mid[`BSR_RC_HEAD_LSB+:REC_AW];
    n_tail = slice_mid[`BSR_RC_TAIL_LSB+:REC_AW];
    n_rew_rec = slice_mid[`BSR_RC_REW_REC_LSB+:REC_AW];
    n_gen = slice_mid[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W];
    n_rd_count = slice_mid[`BSR_RC_RD_COUNT_LSB+:ORD_W];
    n_err_code = slice_mid[`BSR_RC_ERR_CODE_LSB+:`BSR_RC_ERR_W];
    n_nonempty = slice_mid[`BSR_RC_NONEMPTY_LSB];
    n_rd_valid = slice_mid[`BSR_RC_RD_VALID_LSB];
    n_gap = slice_mid[`BSR_RC_GAP_LSB];
    n_rnr_wait = slice_mid[`BSR_RC_RNR_WAIT_LSB];
    n_armed = slice_mid[`BSR_RC_TMR_ARMED_LSB];
    n_fence = slice_mid[`BSR_RC_FENCE_LSB];
    n_err_done = slice_mid[`BSR_RC_ERR_DONE_LSB];
    n_qperr = slice_mid[`BSR_RC_QPERR_LSB];
    n_flushed = slice_mid[`BSR_RC_FLUSHED_LSB];
    n_walking = slice_mid[`BSR_RC_WALKING_LSB];
    n_rew_pend = slice_mid[`BSR_RC_REW_PEND_LSB];
    n_find_pend = slice_mid[`BSR_RC_FIND_PEND_LSB];
    n_rew_active = slice_mid[`BSR_RC_REW_ACTIVE_LSB];
    n_rew_hit = slice_mid[`BSR_RC_REW_HIT_LSB];
    n_rnr_after_last = rnr_after_last;

    tmr_push = early_tmr_push;
    tmr_action = early_tmr_action;
    free_en = early_free_en;
    free_rec = early_free_rec;
    credit_ssn = early_credit_ssn;
    credit_ord = early_credit_ord;
    post_valid = early_post_valid;

    found = 1'b0;
    rewind_post = 1'b0;
    rewind_rec = op_rec;
    walk_push = 1'b0;
    walk_mode = WALK_RETIRE;
    walk_rec = op_rec;
    walk_retired = op_retired;
    walk_nopin = op_nopin;
    pin_push = 1'b0;
    adv_valid = 1'b0;
    cqe_valid = 1'b0;
    credit_post = 1'b0;
    qperr_valid = 1'b0;
    flush_valid = 1'b0;
    flush_from_msn = 1'b0;
    stat_retransmit = 1'b0;

    // set the error fence
    if (fail_now || qperr_live) begin
      n_fence = 1'b1;
      n_err_done = n_err_done || qperr_live;
      n_qperr = qperr_live;
      n_err_code = fail_code;
      n_rew_pend = 1'b0;
      n_find_pend = 1'b0;
      n_gap = 1'b0;
      // keep the bit that a failed placement sets
      if (!n_err_at_psn) begin
        n_rnr_wait = 1'b0;
      end
      qperr_valid = !qperr_live;
      tmr_push = armed;
      tmr_action = TMR_IDLE;
    end

    if (tmr_push) begin
      n_gen   = gen + 1'b1;
      n_armed = tmr_action != TMR_IDLE;
    end

    // An empty list hands off at once. Every SSN is one WQE, so the MSN is the next SQ index.
    if (qperr_live && !nonempty) begin
      flush_valid = 1'b1;
      n_flushed = 1'b1;
      flush_from_msn = 1'b1;
    end

    // retire or flush the head record
    eval_head = n_nonempty && !stale && !rec_sel_rd && ((op_walk && walk_retire_mode) ||
        (op_item && !drop && !walking) || (txerr_live && !walking));
    retirable = !ssn_pending && last_acked && (!is_rd_op(rec_op) || (n_placed != {ORD_W{1'b0}}));
    retired = eval_head && (((fail_now || fence_early) && !place_hold) || retirable);
    held = eval_head && place_hold;
    status = `BSR_ST_SUCCESS;
    if (retired) begin
      // Flush every WQE behind the failed one, even one already acknowledged.
      // Ahead of a failed payload read or placement, flush the WQEs that do
      // not retire, so that the error status lands on the WQE that caused it.
      // After a QP error item no WQE has failed, so records already
      // acknowledged complete as they would have without the error.
      if (n_fence && n_err_done) begin
        status = (n_qperr && retirable) ? `BSR_ST_SUCCESS : `BSR_ST_WR_FLUSH_ERR;
      end else if (!retirable && !n_err_done && n_err_at_psn && n_rnr_after_last) begin
        status = `BSR_ST_WR_FLUSH_ERR;
      end else if (!retirable) begin
        status = n_err_done ? `BSR_ST_WR_FLUSH_ERR : err_status(n_err_code);
        n_err_done = 1'b1;
      end
      free_en = 1'b1;
      free_rec = head;
      cqe_valid = (status != `BSR_ST_SUCCESS) || rec_flags[`BSR_WQE_FLAG_SIGNALED];
      credit_ssn = rec_ssn;
      if (is_rd_op(rec_op)) begin
        credit_ord = op_ord + 1'b1;
        if (n_placed != {ORD_W{1'b0}}) begin
          n_placed = n_placed - 1'b1;
        end
      end
      if (!n_fence && rew_active && (rew_hit || (head == rew_rec))) begin
        adv_valid = 1'b1;
        n_rew_hit = 1'b1;
      end
      if (head == n_tail) begin
        n_nonempty   = 1'b0;
        n_rew_active = 1'b0;
        if (n_fence && !n_flushed) begin
          flush_valid = 1'b1;
          n_flushed   = 1'b1;
        end
      end else begin
        n_head = rec_next;
      end
    end
    more_retire = n_nonempty && (n_fence || (!next_ssn_pending && next_first_acked));

    // walk steps and item hand-off
    need_walk = 1'b0;
    walk_end = 1'b0;
    if (op_walk) begin
      case (op_mode)
        WALK_SEARCH, WALK_FIND: begin
          if (n_fence) begin
            need_walk = 1'b1;
          end else if (stale) begin
            need_walk = 1'b1;
            walk_mode = op_mode;
          end else begin
            if (op_mode == WALK_SEARCH) begin
              found = !last_acked;
            end else begin
              found = is_rd_op(rec_op) && !last_acked;
            end
            need_walk = 1'b1;
            if (found && (op_mode == WALK_SEARCH)) begin
              rewind_post = 1'b1;
              rewind_rec  = op_rec;
            end else if (found) begin
              n_rd_valid = 1'b1;
              n_rd_rec   = op_rec;
              n_rd_psn   = after(rec_first, ack_psn) ? rec_first : ack_psn;
              n_rd_count = n_rd_count - 1'b1;
            end else if (op_rec == n_tail) begin
              if (op_mode == WALK_FIND) begin
                n_rd_count = {ORD_W{1'b0}};
              end
            end else begin
              walk_mode = op_mode;
              walk_rec  = rec_next;
            end
          end
        end
        default: begin
          walk_mode = op_mode;
          walk_retired = op_retired || retired;
          if (stale) begin
            need_walk = 1'b1;
          end else if (retired && more_retire) begin
            need_walk = 1'b1;
          end else if (n_fence) begin
            need_walk = n_nonempty && !held;
          end else if (n_rew_pend && n_nonempty) begin
            need_walk  = 1'b1;
            walk_mode  = WALK_SEARCH;
            walk_rec   = n_head;
            n_rew_pend = 1'b0;
          end else if (n_find_pend && n_nonempty) begin
            need_walk   = 1'b1;
            walk_mode   = WALK_FIND;
            walk_rec    = n_head;
            n_find_pend = 1'b0;
          end else begin
            if (n_find_pend) begin
              n_rd_count = {ORD_W{1'b0}};
            end
            n_rew_pend  = 1'b0;
            n_find_pend = 1'b0;
          end
          walk_end = !need_walk;
        end
      endcase
      walk_push = need_walk;
      if (walk_end) begin
        n_walking = 1'b0;
        pin_push  = (op_mode != WALK_LOCAL) && !op_nopin;
        if (walk_retired) begin
          post_valid = 1'b1;
        end
      end
    end else if (op_item) begin
      // rewind at once when the head holds the restart PSN
      if (!drop && !walking && !stale && !rec_sel_rd && !n_fence && n_nonempty && n_rew_pend &&
          !retired && !last_acked) begin
        rewind_post = 1'b1;
        rewind_rec  = head;
        n_rew_pend  = 1'b0;
      end
      if (!drop && !walking) begin
        need_walk = (retired && more_retire) || (n_fence && n_nonempty && !held) ||
            (!n_fence && n_nonempty && (n_rew_pend || n_find_pend)) ||
            (stale && n_nonempty && (progressed || take_msn)) ||
            (rec_sel_rd && n_nonempty && take_msn);
      end
      // A response handed to placement gives its pin to the placement job,
      // so a walk that it starts returns none.
      // Start the search at once when the head neither retired nor went
      // stale, because a retire step would find nothing to retire.
      if (need_walk && !retired && !stale && !rec_sel_rd && !n_fence && n_rew_pend &&
          n_nonempty) begin
        walk_mode  = WALK_SEARCH;
        walk_rec   = n_head;
        n_rew_pend = 1'b0;
      end
      // Look for the next Read or Atomic first when the one that just ended
      // has none behind it, because its responses are dropped until found.
      // The walk retires from the head once the Read is found.
      if (need_walk && !retired && !stale && !n_fence && !n_rew_pend && n_find_pend &&
          n_nonempty) begin
        walk_mode   = WALK_FIND;
        walk_rec    = n_head;
        n_find_pend = 1'b0;
      end
      walk_push = need_walk;
      walk_retired = retired;
      walk_nopin = place_push;
      if (need_walk) begin
        n_walking = 1'b1;
      end else begin
        pin_push   = !place_push;
        post_valid = retired;
      end
    end else if (op_txerr) begin
      // the error message holds no pin, so its walk returns none
      if (txerr_live && !walking) begin
        need_walk = n_nonempty && !held;
      end
      walk_push = need_walk;
      walk_mode = WALK_LOCAL;
      walk_retired = retired;
      if (need_walk) begin
        n_walking = 1'b1;
      end else begin
        post_valid = retired;
      end
    end

    // rewind from the record that holds the restart PSN
    if (rewind_post) begin
      post_valid = 1'b1;
      n_rew_active = 1'b1;
      n_rew_rec = rewind_rec;
      n_rew_hit = 1'b0;
      stat_retransmit = 1'b1;
    end

    // credit for retired records
    credit_post = post_valid && !rewind_post && !(op_walk && !walk_retire_mode);

    // pack the slice
    slice_new = slice_mid;
    slice_new[`BSR_RC_RD_REC_LSB+:`BSR_RC_RD_REC_W] = {
      {(`BSR_RC_RD_REC_W - REC_AW) {1'b0}}, n_rd_rec
    };
    slice_new[`BSR_RC_PLACED_LSB+:ORD_W] = n_placed;
    slice_new[`BSR_RC_RD_PSN_LSB+:PSN_W] = n_rd_psn;
    slice_new[`BSR_RC_HEAD_LSB+:`BSR_RC_HEAD_W] = {{(`BSR_RC_HEAD_W - REC_AW) {1'b0}}, n_head};
    slice_new[`BSR_RC_REW_REC_LSB+:`BSR_RC_REW_REC_W] = {
      {(`BSR_RC_REW_REC_W - REC_AW) {1'b0}}, n_rew_rec
    };
    slice_new[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W] = n_gen;
    slice_new[`BSR_RC_RD_COUNT_LSB+:ORD_W] = n_rd_count;
    slice_new[`BSR_RC_ERR_CODE_LSB+:`BSR_RC_ERR_W] = n_err_code;
    slice_new[`BSR_RC_NONEMPTY_LSB] = n_nonempty;
    slice_new[`BSR_RC_RD_VALID_LSB] = n_rd_valid;
    slice_new[`BSR_RC_GAP_LSB] = n_gap;
    slice_new[`BSR_RC_RNR_WAIT_LSB] = n_rnr_wait;
    slice_new[`BSR_RC_TMR_ARMED_LSB] = n_armed;
    slice_new[`BSR_RC_FENCE_LSB] = n_fence;
    slice_new[`BSR_RC_ERR_DONE_LSB] = n_err_done;
    slice_new[`BSR_RC_QPERR_LSB] = n_qperr;
    slice_new[`BSR_RC_FLUSHED_LSB] = n_flushed;
    slice_new[`BSR_RC_WALKING_LSB] = n_walking;
    slice_new[`BSR_RC_REW_PEND_LSB] = n_rew_pend;
    slice_new[`BSR_RC_FIND_PEND_LSB] = n_find_pend;
    slice_new[`BSR_RC_REW_ACTIVE_LSB] = n_rew_active;
    slice_new[`BSR_RC_REW_HIT_LSB] = n_rew_hit;
  end

endmodule
