// Requester completion execute stage

`include "bsr_defs.vh"

module bsr_req_comp_exec #(
    parameter REC_AW  = 13,
    parameter SLICE_W = 274
) (
    input wire [1:0] op_kind,
    input wire [`BSR_CI_W-1:0] op_payload,
    input wire [`BSR_PSN_W-1:0] op_psn_next,
    input wire [REC_AW-1:0] op_rec,
    input wire [1:0] op_mode,
    input wire op_retired,
    input wire op_nopin,
    input wire [`BSR_SSN_W-1:0] op_ssn,
    input wire [4:0] op_ord,

    input wire [SLICE_W-1:0] slice_cur,
    input wire stale,
    input wire [`BSR_AP_W-1:0] rec_word,
    input wire [REC_AW-1:0] rec_next,
    input wire rec_sel_rd,
    input wire [REC_AW-1:0] rec_addr,

    output reg [SLICE_W-1:0] slice_new,

    output reg next_wr_en,
    output reg [REC_AW-1:0] next_wr_addr,
    output reg [REC_AW-1:0] next_wr_data,

    output reg free_en,
    output reg [REC_AW-1:0] free_rec,

    output reg walk_push,
    output reg [1:0] walk_mode,
    output reg [REC_AW-1:0] walk_rec,
    output reg walk_retired,
    output reg walk_nopin,
    output reg [`BSR_SSN_W-1:0] credit_ssn,
    output reg [4:0] credit_ord,

    output reg place_push,
    output reg place_ring,
    output reg place_restart,

    output reg pin_push,
    output reg rel_push,

    output reg tmr_push,
    output reg [1:0] tmr_action,

    output reg adv_valid,
    output reg cqe_valid,
    output reg [7:0] status,
    output reg post_valid,
    output reg rewind_post,
    output reg credit_post,
    output reg [REC_AW-1:0] rewind_rec,
    output reg qperr_valid,
    output reg flush_valid,
    output reg flush_from_msn,

    output reg stat_nak,
    output reg stat_rnr,
    output reg stat_retransmit,
    output reg stat_timeout
);

  // op kinds and walk modes
  localparam [1:0] OP_ITEM = 2'd0;
  localparam [1:0] OP_APPEND = 2'd1;
  localparam [1:0] OP_WALK = 2'd2;
  localparam [1:0] OP_TXERR = 2'd3;
  localparam [1:0] WALK_RETIRE = 2'd0;
  localparam [1:0] WALK_SEARCH = 2'd1;
  localparam [1:0] WALK_FIND = 2'd2;
  localparam [1:0] WALK_LOCAL = 2'd3;

  // timer kinds
  localparam [1:0] TMR_IDLE = 2'd0;
  localparam [1:0] TMR_ACK = 2'd1;
  localparam [1:0] TMR_RNR = 2'd2;

  // error codes kept in the slice
  localparam [2:0] ERR_RETRY = 3'd0;
  localparam [2:0] ERR_RNR = 3'd1;
  localparam [2:0] ERR_INV_REQ = 3'd2;
  localparam [2:0] ERR_ACCESS = 3'd3;
  localparam [2:0] ERR_REM_OP = 3'd4;
  localparam [2:0] ERR_BAD_RESP = 3'd5;
  localparam [2:0] ERR_LOCAL = 3'd6;
  localparam [2:0] ERR_PROT = 3'd7;

  // placement events
  localparam [`BSR_LK_W-1:0] KIND_PLACED = 4'hE;
  localparam [1:0] PS_OK = 2'd0;
  localparam [1:0] PS_PROT = 2'd1;
  localparam [1:0] PS_HOST = 2'd2;
  localparam EV_STATUS = 24;
  localparam EV_LAST = 26;
  localparam EV_RELEASE = 27;

  localparam PSN_W = `BSR_PSN_W;
  localparam [2:0] RNR_UNLIMITED = 3'd7;

  // slice fields
  localparam SL_ACK_PSN = 0;
  localparam SL_MSN = 24;
  localparam SL_RD_REC = 48;
  localparam SL_PLACED = 61;
  localparam SL_ERR_AT_PSN = 66;
  localparam SL_RD_GUESS = 67;
  localparam SL_END_PSN = 72;
  localparam SL_RNR_PSN = 96;
  localparam SL_RD_PSN = 120;
  localparam SL_HEAD = 144;
  localparam SL_TAIL = 157;
  localparam SL_REW_REC = 170;
  localparam SL_RETRY_USED = 183;
  localparam SL_RNR_USED = 186;
  localparam SL_TMR_GEN = 189;
  localparam SL_RD_COUNT = 197;
  localparam SL_ERR_CODE = 202;
  localparam SL_NONEMPTY = 205;
  localparam SL_RD_VALID = 206;
  localparam SL_GAP = 207;
  localparam SL_RNR_WAIT = 208;
  localparam SL_TMR_ARMED = 209;
  localparam SL_FENCE = 210;
  localparam SL_ERR_DONE = 211;
  localparam SL_FLUSHED = 212;
  localparam SL_WALKING = 213;
  localparam SL_REW_PEND = 214;
  localparam SL_FIND_PEND = 215;
  localparam SL_REW_ACTIVE = 216;
  localparam SL_REW_HIT = 217;
  localparam SL_QPERR = 218;
  localparam REC_FIELD_W = 13;

  // configuration copied at fill
  localparam CF_RETRY = 224;
  localparam CF_RNR_RETRY = 227;

  // a is after b in 24-bit sequence space
  function after;
    input [PSN_W-1:0] a;
    input [PSN_W-1:0] b;
    reg [PSN_W-1:0] diff;
    begin
      diff  = a - b;
      after = (diff != {PSN_W{1'b0}}) && !diff[PSN_W-1];
    end
  endfunction

  // after(a, b) from d = a - b
  function seq_after;
    input [PSN_W-1:0] d;
    begin
      seq_after = (d != {PSN_W{1'b0}}) && !d[PSN_W-1];
    end
  endfunction

  // after(a, b + 1) from d = a - b
  function seq_after_next;
    input [PSN_W-1:0] d;
    begin
      seq_after_next = (seq_after(d) && (d != {{(PSN_W - 1) {1'b0}}, 1'b1})) ||
          (d == {1'b1, {(PSN_W - 1) {1'b0}}});
    end
  endfunction

  // after(a + 1, b) from d = a - b
  function seq_next_after;
    input [PSN_W-1:0] d;
    begin
      seq_next_after = !d[PSN_W-1] && (d != {1'b0, {(PSN_W - 1) {1'b1}}});
    end
  endfunction

  function is_rd_op;
    input [`BSR_WQE_OP_W-1:0] op;
    begin
      is_rd_op = (op == `BSR_WQE_READ) || (op == `BSR_WQE_CMP_SWAP) || (op == `BSR_WQE_FETCH_ADD);
    end
  endfunction

  function [7:0] err_status;
    input [2:0] code;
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

  // op fields
  wire op_item = op_kind == OP_ITEM;
  wire op_append = op_kind == OP_APPEND;
  wire op_walk = op_kind == OP_WALK;
  wire op_txerr = op_kind == OP_TXERR;
  wire [PSN_W-1:0] txerr_psn = op_payload[PSN_W-1:0];
  wire [`BSR_CI_BODY] body = op_payload[`BSR_CI_BODY];
  wire item_net = op_payload[`BSR_CI_NET];
  wire [`BSR_LK_W-1:0] item_kind = op_payload[`BSR_CI_KIND];
  wire [`BSR_QPS_W-1:0] item_state = op_payload[`BSR_CI_STATE];
  wire [7:0] opcode = body[`BSR_PH_OPCODE];
  wire [PSN_W-1:0] psn = body[`BSR_PH_PSN];
  wire [7:0] syndrome = body[`BSR_PH_SYN];
  wire [PSN_W-1:0] aeth_msn = body[`BSR_PH_MSN];
  wire [1:0] timer_kind = body[`BSR_LB_TIMER_KIND];
  wire [7:0] timer_gen = body[`BSR_LB_TIMER_GEN];
  wire [2:0] syn_class = syndrome[7:5];
  wire [`BSR_AP_W-1:0] ap = op_payload[`BSR_AP_W-1:0];
  wire [1:0] place_status = body[EV_STATUS+:2];
  wire place_last = body[EV_LAST];
  wire place_release = body[EV_RELEASE];
  wire [`BSR_PKTLEN_W-1:0] paylen = body[`BSR_PH_PAYLEN];

  // slice fields
  wire [PSN_W-1:0] ack_psn = slice_cur[SL_ACK_PSN+:PSN_W];
  wire [PSN_W-1:0] end_psn = slice_cur[SL_END_PSN+:PSN_W];
  wire [PSN_W-1:0] rnr_psn = slice_cur[SL_RNR_PSN+:PSN_W];
  wire [PSN_W-1:0] rd_psn = slice_cur[SL_RD_PSN+:PSN_W];
  wire [REC_AW-1:0] head = slice_cur[SL_HEAD+:REC_AW];
  wire [REC_AW-1:0] tail = slice_cur[SL_TAIL+:REC_AW];
  wire [REC_AW-1:0] rew_rec = slice_cur[SL_REW_REC+:REC_AW];
  wire [2:0] retry_used = slice_cur[SL_RETRY_USED+:3];
  wire [2:0] rnr_used = slice_cur[SL_RNR_USED+:3];
  wire [7:0] gen = slice_cur[SL_TMR_GEN+:8];
  wire [4:0] rd_count = slice_cur[SL_RD_COUNT+:5];
  wire [2:0] err_code = slice_cur[SL_ERR_CODE+:3];
  wire nonempty = slice_cur[SL_NONEMPTY];
  wire rd_valid = slice_cur[SL_RD_VALID];
  wire gap = slice_cur[SL_GAP];
  wire rnr_wait = slice_cur[SL_RNR_WAIT];
  wire armed = slice_cur[SL_TMR_ARMED];
  wire fence = slice_cur[SL_FENCE];
  wire flushed = slice_cur[SL_FLUSHED];
  wire walking = slice_cur[SL_WALKING];
  wire rew_active = slice_cur[SL_REW_ACTIVE];
  wire rew_hit = slice_cur[SL_REW_HIT];
  wire [2:0] cfg_retry = slice_cur[CF_RETRY+:3];
  wire [2:0] cfg_rnr_retry = slice_cur[CF_RNR_RETRY+:3];
  wire [REC_AW-1:0] rd_rec = slice_cur[SL_RD_REC+:REC_AW];
  wire [4:0] placed = slice_cur[SL_PLACED+:5];
  wire rd_guess = slice_cur[SL_RD_GUESS];

  // record fields
  wire [PSN_W-1:0] rec_ssn = rec_word[`BSR_AP_SSN];
  wire [PSN_W-1:0] rec_first = rec_word[`BSR_AP_FIRST_PSN];
  wire [PSN_W-1:0] rec_last = rec_word[`BSR_AP_LAST_PSN];
  wire [`BSR_WQE_OP_W-1:0] rec_op = rec_word[`BSR_AP_OPCODE];
  wire [7:0] rec_flags = rec_word[`BSR_AP_FLAGS];

  // Items, appends and records share wide words of which only a few fields
  // matter here. The PD rides along in the slice for the placement port.
  wire unused_ok = &{1'b0, op_payload, rec_word, body, ap, rec_flags, slice_cur, 1'b0};

  // PSNs relative to the oldest unacknowledged one
  wire [PSN_W-1:0] rel_psn = psn - ack_psn;
  wire [PSN_W-1:0] rel_end = nonempty ? end_psn - ack_psn : {PSN_W{1'b0}};
  wire [PSN_W-1:0] rel_rd = rd_psn - ack_psn;
  wire psn_live = rel_psn < rel_end;

  // The new oldest unacknowledged PSN is the old one, psn + 1, psn or the
  // awaited Read PSN, and the new MSN the old one or the AETH MSN. Compare
  // every candidate at once and select afterwards, so that no compare waits
  // for the classification.
  wire [PSN_W-1:0] msn_cur = slice_cur[SL_MSN+:PSN_W];
  wire [PSN_W-1:0] psn_next = op_psn_next;
  wire [PSN_W-1:0] rel_psn_next = psn_next - ack_psn;
  wire psn_next_ok = (rel_psn_next != {PSN_W{1'b0}}) && (rel_psn_next <= rel_end);
  wire psn_ok = (rel_psn != {PSN_W{1'b0}}) && (rel_psn <= rel_end);
  wire rd_ok = (rel_rd != {PSN_W{1'b0}}) && (rel_rd <= rel_end);
  wire [PSN_W-1:0] ack_to_last = ack_psn - rec_last;
  wire [PSN_W-1:0] psn_next_to_last = psn_next - rec_last;
  wire [PSN_W-1:0] psn_to_last = psn - rec_last;
  wire [PSN_W-1:0] rd_to_last = rd_psn - rec_last;
  wire [PSN_W-1:0] txerr_to_last = txerr_psn - rec_last;
  wire [PSN_W-1:0] event_to_last = body[PSN_W-1:0] - rec_last;
  wire [PSN_W-1:0] ssn_to_msn = rec_ssn - msn_cur;
  wire [PSN_W-1:0] ssn_to_aeth = rec_ssn - aeth_msn;
  wire aeth_newer = after(aeth_msn, msn_cur);
  wire psn_next_end = psn_next == end_psn;
  wire psn_end = psn == end_psn;
  wire rd_end_eq = rd_psn == end_psn;
  wire rnr_after_last = after(rnr_psn, rec_last);

  // response classes
  wire is_ack_pkt = opcode == `BSR_OP_ACK;
  wire qperr_live = op_item && !item_net && (item_kind == `BSR_LK_QPERR) && !fence;
  wire drop = op_item && (((item_state == `BSR_QPS_ERR) && !qperr_live) || fence);
  wire is_resp = op_item && item_net && !drop;
  wire is_timer = op_item && !item_net && (item_kind == `BSR_LK_TIMER) && !drop;
  wire is_placed = op_item && !item_net && (item_kind == KIND_PLACED) && !drop;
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
  wire refute_safe = guess_refute && is_ack_pkt && !after(psn, rec_last);
  wire rd_unknown = ((rd_valid && rd_guess && !guess_confirm) || (!rd_valid && (rd_count != 5'd0))) &&
      !refute_safe;
  wire txerr_live = op_txerr && !fence;
  wire walk_retire_mode = (op_mode == WALK_RETIRE) || (op_mode == WALK_LOCAL);

  wire implied;
  wire prog_try;
  wire [PSN_W-1:0] prog_psn;
  wire [PSN_W-1:0] rel_prog;
  wire take_msn;
  wire resp_retry;
  wire resp_fail;
  wire [2:0] resp_fail_code;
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
  reg [4:0] n_placed;
  reg n_err_at_psn;
  reg n_rd_guess;
  reg [PSN_W-1:0] n_end;
  reg [PSN_W-1:0] n_rnr_psn;
  reg [PSN_W-1:0] n_rd_psn;
  reg [REC_AW-1:0] n_head;
  reg [REC_AW-1:0] n_tail;
  reg [REC_AW-1:0] n_rew_rec;
  reg [2:0] n_retry_used;
  reg [2:0] n_rnr_used;
  reg [7:0] n_gen;
  reg [4:0] n_rd_count;
  reg [2:0] n_err_code;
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

  // candidate compares after selection
  reg prog_next;
  reg prog_same;
  reg prog_ok;
  reg prog_end;
  reg [PSN_W-1:0] ack_last_diff;
  reg [PSN_W-1:0] ssn_msn_diff;
  reg n_rnr_after_last;

  // decisions
  reg progressed;
  reg retry_req;
  reg fail_now;
  reg [2:0] fail_code;
  reg eval_head;
  reg retirable;
  reg retired;
  reg more_retire;
  reg need_walk;
  reg walk_end;
  reg found;

  always @(*) begin
    n_ack = ack_psn;
    n_msn = slice_cur[SL_MSN+:PSN_W];
    n_rd_rec = rd_rec;
    n_placed = placed;
    n_err_at_psn = slice_cur[SL_ERR_AT_PSN];
    n_rd_guess = rd_guess;
    credit_ssn = op_ssn;
    credit_ord = op_ord;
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
    n_err_done = slice_cur[SL_ERR_DONE];
    n_qperr = slice_cur[SL_QPERR];
    n_flushed = flushed;
    n_walking = walking;
    n_rew_pend = slice_cur[SL_REW_PEND];
    n_find_pend = slice_cur[SL_FIND_PEND];
    n_rew_active = rew_active;
    n_rew_hit = rew_hit;

    progressed = 1'b0;
    retry_req = resp_retry;
    fail_now = resp_fail;
    fail_code = resp_fail_code;
    tmr_action = TMR_IDLE;
    tmr_push = 1'b0;
    found = 1'b0;
    rewind_post = 1'b0;
    rewind_rec = op_rec;

    next_wr_en = 1'b0;
    next_wr_addr = tail;
    next_wr_data = op_rec;
    free_en = 1'b0;
    free_rec = head;
    walk_push = 1'b0;
    walk_mode = WALK_RETIRE;
    walk_rec = op_rec;
    walk_retired = op_retired;
    walk_nopin = op_nopin;
    pin_push = 1'b0;
    rel_push = 1'b0;
    place_push = 1'b0;
    place_ring = 1'b0;
    place_restart = 1'b0;

    adv_valid = 1'b0;
    cqe_valid = 1'b0;
    post_valid = 1'b0;
    credit_post = 1'b0;
    qperr_valid = 1'b0;
    flush_valid = 1'b0;
    flush_from_msn = 1'b0;
    stat_nak = resp_stat_nak;
    stat_rnr = resp_stat_rnr;
    stat_retransmit = 1'b0;
    stat_timeout = 1'b0;

    // link an appended record
    if (op_append) begin
      if (flushed) begin
        free_en  = 1'b1;
        free_rec = op_rec;
        // a Read appended after the flush still owes its ORD credit
        if (is_rd_op(ap[`BSR_AP_OPCODE])) begin
          post_valid = 1'b1;
          credit_ssn = ap[`BSR_AP_SSN];
          credit_ord = 5'd1;
        end
      end else begin
        next_wr_en = nonempty;
        if (!nonempty) begin
          n_head = op_rec;
        end
        n_tail = op_rec;
        n_nonempty = 1'b1;
        n_end = ap[`BSR_AP_LAST_PSN] + 1'b1;
        if (is_rd_op(ap[`BSR_AP_OPCODE])) begin
          if (!rd_valid && (rd_count == 5'd0) && !n_find_pend) begin
            n_rd_valid = 1'b1;
            n_rd_psn   = ap[`BSR_AP_FIRST_PSN];
            n_rd_rec   = op_rec;
          end else begin
            n_rd_count = rd_count + 1'b1;
          end
        end
        if (!armed && !rnr_wait && !fence) begin
          tmr_push   = 1'b1;
          tmr_action = TMR_ACK;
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
    end else if (guess_refute && !stale && (rec_addr != tail)) begin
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
      if (rd_end) begin
        n_rd_valid = 1'b0;
        n_rd_guess = 1'b0;
        if ((n_rd_count != 5'd0) && !stale) begin
          n_rd_valid = 1'b1;
          n_rd_guess = 1'b1;
          n_rd_rec   = rec_next;
          n_rd_psn   = rec_last + 1'b1;
        end else if (n_rd_count != 5'd0) begin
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
      n_retry_used = 3'd0;
      n_rnr_used = 3'd0;
      progressed = 1'b1;
    end
    ack_last_diff = !progressed ? ack_to_last :
        (prog_next ? psn_next_to_last : (prog_same ? psn_to_last : rd_to_last));
    ssn_msn_diff = ssn_to_msn;
    if (take_msn && aeth_newer) begin
      n_msn = aeth_msn;
      ssn_msn_diff = ssn_to_aeth;
    end

    // restart the ACK timer on progress
    prog_end = prog_next ? psn_next_end : (prog_same ? psn_end : rd_end_eq);
    if (progressed && !n_rnr_wait) begin
      tmr_push   = armed || !prog_end;
      tmr_action = prog_end ? TMR_IDLE : TMR_ACK;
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
        n_rnr_after_last = seq_after(psn_to_last);
        n_rew_pend = 1'b0;
        n_gap = 1'b0;
        tmr_push = 1'b1;
        tmr_action = TMR_RNR;
      end
    end

    // timer expiry, dropped when a later arm replaced it
    if (is_timer && armed && (timer_gen == gen)) begin
      if ((timer_kind == TMR_ACK) && !rnr_wait) begin
        stat_timeout = 1'b1;
        if (!nonempty || (ack_psn == end_psn)) begin
          tmr_push   = 1'b1;
          tmr_action = TMR_IDLE;
        end else begin
          n_gap = 1'b0;
          retry_req = 1'b1;
        end
      end else if ((timer_kind == TMR_RNR) && rnr_wait) begin
        n_rnr_wait = 1'b0;
        n_rew_pend = 1'b1;
        n_gap = 1'b1;
        tmr_push = 1'b1;
        tmr_action = TMR_ACK;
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
        tmr_push = 1'b1;
        tmr_action = TMR_ACK;
      end
    end

    // fail on a payload read error and keep its PSN for the walk
    if (txerr_live) begin
      fail_now = 1'b1;
      fail_code = ERR_LOCAL;
      n_rnr_psn = txerr_psn;
      n_rnr_after_last = seq_after(txerr_to_last);
      n_err_at_psn = 1'b1;
    end

    // count a finished placement, or fail on a placement error
    if (is_placed) begin
      if (place_status == PS_OK) begin
        if (place_last) begin
          n_placed = placed + 1'b1;
        end
      end else begin
        fail_now = 1'b1;
        fail_code = (place_status == PS_PROT) ? ERR_PROT :
            (place_status == PS_HOST) ? ERR_LOCAL : ERR_BAD_RESP;
        n_rnr_psn = body[PSN_W-1:0];
        n_rnr_after_last = seq_after(event_to_last);
        n_err_at_psn = 1'b1;
      end
    end

    // set the error fence
    if (fail_now || qperr_live) begin
      n_fence = 1'b1;
      n_err_done = n_err_done || qperr_live;
      n_qperr = qperr_live;
      n_err_code = fail_code;
      n_rew_pend = 1'b0;
      n_find_pend = 1'b0;
      n_gap = 1'b0;
      n_rnr_wait = 1'b0;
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
    retirable = !seq_after(ssn_msn_diff) && seq_after(ack_last_diff) &&
        (!is_rd_op(rec_op) || (n_placed != 5'd0));
    retired = eval_head && (n_fence || retirable);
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
        if (n_placed != 5'd0) begin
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
    more_retire = n_nonempty &&
        (n_fence || (!seq_next_after(ssn_msn_diff) && seq_after_next(ack_last_diff)));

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
              found = !seq_after(ack_last_diff);
            end else begin
              found = is_rd_op(rec_op) && !seq_after(ack_last_diff);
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
                n_rd_count = 5'd0;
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
            need_walk = n_nonempty;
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
              n_rd_count = 5'd0;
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
          !retired && !seq_after(
              ack_last_diff
          )) begin
        rewind_post = 1'b1;
        rewind_rec  = head;
        n_rew_pend  = 1'b0;
      end
      if (!drop && !walking) begin
        need_walk = (retired && more_retire) || (n_fence && n_nonempty) ||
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
        need_walk = n_nonempty;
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
    slice_new = slice_cur;
    slice_new[SL_ACK_PSN+:PSN_W] = n_ack;
    slice_new[SL_MSN+:PSN_W] = n_msn;
    slice_new[SL_RD_REC+:REC_FIELD_W] = {{(REC_FIELD_W - REC_AW) {1'b0}}, n_rd_rec};
    slice_new[SL_PLACED+:5] = n_placed;
    slice_new[SL_ERR_AT_PSN] = n_err_at_psn;
    slice_new[SL_RD_GUESS] = n_rd_guess;
    slice_new[SL_END_PSN+:PSN_W] = n_end;
    slice_new[SL_RNR_PSN+:PSN_W] = n_rnr_psn;
    slice_new[SL_RD_PSN+:PSN_W] = n_rd_psn;
    slice_new[SL_HEAD+:REC_FIELD_W] = {{(REC_FIELD_W - REC_AW) {1'b0}}, n_head};
    slice_new[SL_TAIL+:REC_FIELD_W] = {{(REC_FIELD_W - REC_AW) {1'b0}}, n_tail};
    slice_new[SL_REW_REC+:REC_FIELD_W] = {{(REC_FIELD_W - REC_AW) {1'b0}}, n_rew_rec};
    slice_new[SL_RETRY_USED+:3] = n_retry_used;
    slice_new[SL_RNR_USED+:3] = n_rnr_used;
    slice_new[SL_TMR_GEN+:8] = n_gen;
    slice_new[SL_RD_COUNT+:5] = n_rd_count;
    slice_new[SL_ERR_CODE+:3] = n_err_code;
    slice_new[SL_NONEMPTY] = n_nonempty;
    slice_new[SL_RD_VALID] = n_rd_valid;
    slice_new[SL_GAP] = n_gap;
    slice_new[SL_RNR_WAIT] = n_rnr_wait;
    slice_new[SL_TMR_ARMED] = n_armed;
    slice_new[SL_FENCE] = n_fence;
    slice_new[SL_ERR_DONE] = n_err_done;
    slice_new[SL_QPERR] = n_qperr;
    slice_new[SL_FLUSHED] = n_flushed;
    slice_new[SL_WALKING] = n_walking;
    slice_new[SL_REW_PEND] = n_rew_pend;
    slice_new[SL_FIND_PEND] = n_find_pend;
    slice_new[SL_REW_ACTIVE] = n_rew_active;
    slice_new[SL_REW_HIT] = n_rew_hit;
  end

endmodule
