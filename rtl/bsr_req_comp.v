// Requester completion

`include "bsr_defs.vh"

module bsr_req_comp #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter NUM_REC   = `BSR_NUM_REC
) (
    input wire clk,
    input wire rst,

    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,

    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [`BSR_RC_COMP_W-1:0] s_wb_data,

    input wire s_ap_valid,
    output wire s_ap_ready,
    input wire [`BSR_AP_W-1:0] s_ap_data,

    input wire s_txerr_valid,
    output wire s_txerr_ready,
    input wire [`BSR_SLOT_W-1:0] s_txerr_slot,
    input wire [`BSR_QPN_W-1:0] s_txerr_qpn,
    input wire [`BSR_PSN_W-1:0] s_txerr_psn,

    input wire s_comp_valid,
    output wire s_comp_ready,
    input wire [`BSR_CI_W-1:0] s_comp_data,

    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,

    output wire m_cr_valid,
    input wire m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,
    input wire m_local_commit,

    output wire m_rec_free_valid,

    output wire m_tmr_valid,
    input wire m_tmr_ready,
    output wire [`BSR_RC_TMR_KIND_W-1:0] m_tmr_kind,
    output wire [`BSR_QPN_W-1:0] m_tmr_qpn,
    output wire [`BSR_RC_TMR_CODE_W-1:0] m_tmr_code,
    output wire [`BSR_RC_TMR_GEN_W-1:0] m_tmr_gen,

    output wire m_flush_valid,
    input wire m_flush_ready,
    output wire [`BSR_QPN_W-1:0] m_flush_qpn,
    output wire [`BSR_IDX_W-1:0] m_flush_sq_idx,

    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn,

    output wire m_mchk_valid,
    input wire m_mchk_ready,
    output wire [`BSR_KEY_W-1:0] m_mchk_key,
    output wire [`BSR_PD_W-1:0] m_mchk_pd,
    output wire [`BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [`BSR_LEN_W-1:0] m_mchk_len,
    output wire [`BSR_QPN_W-1:0] m_mchk_qpn,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RC_PAGE_LEFT_W-1:0] s_mres_page_left,

    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,

    output wire stat_nak_rx,
    output wire stat_rnr_rx,
    output wire stat_retransmit,
    output wire stat_timeout
);

  localparam REC_AW = $clog2(NUM_REC);
  localparam FRESH_W = REC_AW + 1;
  localparam [FRESH_W-1:0] FRESH_END = NUM_REC;
  localparam COMP_W = `BSR_RC_COMP_W;
  localparam SLICE_W = `BSR_RC_SLICE_W;
  localparam ORD_W = `BSR_RC_ORD_W;

  localparam SIDE_DEPTH = 8;
  localparam SIDE_CW = $clog2(SIDE_DEPTH + 1);
  localparam EV_DEPTH = 8;
  localparam EV_CW = $clog2(EV_DEPTH + 1);
  localparam WALK_W = `BSR_SLOT_W + `BSR_QPN_W + REC_AW + `BSR_RC_WALK_MODE_W + 1 + 1 + `BSR_SSN_W +
      ORD_W;
  localparam JOB_DEPTH = 4;
  localparam JOB_CW = $clog2(JOB_DEPTH + 1);
  localparam [SIDE_CW:0] SIDE_MARGIN = 2;
  localparam [EV_CW:0] EV_MARGIN = 2;
  localparam [JOB_CW:0] JOB_MARGIN = 2;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_FIND = 2'd2;

  // Every slot in a search has a walk step queued or in a stage, so the
  // search table never needs more entries than there are walk steps.
  localparam FIND_DEPTH = SIDE_DEPTH + 4;

  reg turn_reg;
  reg turn_next;
  reg [FRESH_W-1:0] fresh_reg;
  reg [FRESH_W-1:0] fresh_next;

  // pipeline stages
  wire s1_valid_reg;
  wire s2_valid_reg;
  wire s3_valid_reg;
  wire s2_bypass;
  wire s2_stale;
  wire [SLICE_W-1:0] slice_rd_data;
  wire [`BSR_SLOT_W-1:0] s3_slot_reg;
  wire [`BSR_QPN_W-1:0] s3_qpn_reg;
  wire [`BSR_CI_W-1:0] s3_payload_reg;
  wire [`BSR_AP_W-1:0] s3_rec_word;
  wire [SLICE_W-1:0] s3_slice_reg;
  wire s3_free_en_reg;
  wire [REC_AW-1:0] s3_free_rec_reg;
  wire s3_walk_push_reg;
  wire [`BSR_RC_WALK_MODE_W-1:0] s3_walk_mode_reg;
  wire [REC_AW-1:0] s3_walk_rec_reg;
  wire s3_walk_retired_reg;
  wire s3_walk_nopin_reg;
  wire [`BSR_SSN_W-1:0] s3_credit_ssn_reg;
  wire [ORD_W-1:0] s3_credit_ord_reg;
  wire s3_place_push_reg;
  wire s3_place_ring_reg;
  wire s3_place_restart_reg;
  wire s3_pin_push_reg;
  wire s3_rel_push_reg;
  wire s3_tmr_push_reg;
  wire [`BSR_RC_TMR_KIND_W-1:0] s3_tmr_action_reg;
  wire s3_adv_valid_reg;
  wire s3_cqe_valid_reg;
  wire [`BSR_RC_STATUS_W-1:0] s3_status_reg;
  wire s3_post_valid_reg;
  wire s3_rewind_post_reg;
  wire s3_credit_post_reg;
  wire [REC_AW-1:0] s3_rewind_rec_reg;
  wire s3_qperr_valid_reg;
  wire s3_flush_valid_reg;
  wire s3_flush_from_msn_reg;
  wire [`BSR_RC_STATS_W-1:0] s3_stat_reg;

  // admission room, registered a cycle early with one op of margin
  reg room_out_reg;
  reg room_ap_reg;
  reg room_walk_reg;
  reg room_job_reg;
  reg s1_may_place_reg;
  reg s2_may_place_reg;
  reg s3_may_place_reg;

  reg free_pulse_reg;
  reg [`BSR_RC_STATS_W-1:0] stat_reg;
  reg wb_seen_reg;
  reg [`BSR_SLOT_W-1:0] wb_seen_slot_reg;

  // items held while the next Read is not known
  reg end1_valid_reg;
  reg [`BSR_SLOT_W-1:0] end1_slot_reg;
  reg end2_valid_reg;
  reg [`BSR_SLOT_W-1:0] end2_slot_reg;
  reg [FIND_DEPTH-1:0] find_valid_reg;
  reg [FIND_DEPTH-1:0] find_valid_next;
  reg [`BSR_SLOT_W-1:0] find_slot_reg[0:FIND_DEPTH-1];
  reg find_comp_hit;
  reg find_post_hit;
  reg [FIND_DEPTH-1:0] find_post_match;
  reg [FIND_DEPTH-1:0] find_alloc;
  reg find_full;
  integer find_k;

  wire walk_valid;
  wire [WALK_W-1:0] walk_data;
  wire [SIDE_CW-1:0] walk_count;
  wire walk_in_ready;
  wire pin_in_ready;
  wire rel_in_ready;
  wire tmr_in_ready;
  wire [SIDE_CW-1:0] pin_count;
  wire [SIDE_CW-1:0] rel_count;
  wire [SIDE_CW-1:0] tmr_count;
  wire [EV_CW-1:0] ev_count;
  wire free_valid;
  wire free_in_ready;
  wire [REC_AW-1:0] free_data;

  // post stage pushes and words
  wire s3_go = s3_valid_reg;
  wire free_en = s3_free_en_reg;
  wire walk_push = s3_walk_push_reg;
  wire pin_push = s3_pin_push_reg;
  wire rel_push = s3_rel_push_reg;
  wire tmr_push = s3_tmr_push_reg;
  wire adv_valid = s3_adv_valid_reg;
  wire cqe_valid = s3_cqe_valid_reg;
  wire post_valid = s3_post_valid_reg;
  wire qperr_valid = s3_qperr_valid_reg;
  wire flush_valid = s3_flush_valid_reg;

  wire [JOB_CW-1:0] job_count;
  wire place_ev_valid;
  wire [`BSR_CI_W-1:0] place_ev_data;
  wire place_out_valid;
  wire place_out_ready;
  wire [`BSR_CI_W-1:0] place_out_data;

  // fill image of the slice and the configuration it needs
  wire [SLICE_W-COMP_W-1:0] fill_cfg = {
    s_fill_data[`BSR_CB_PD],
    s_fill_data[`BSR_CB_SEND_CQN],
    s_fill_data[`BSR_CB_ACK_TIMEOUT],
    s_fill_data[`BSR_CB_PMTU],
    s_fill_data[`BSR_CB_RNR_RETRY],
    s_fill_data[`BSR_CB_RETRY_CNT]
  };
  wire [SLICE_W-1:0] fill_slice = {fill_cfg, s_fill_data[`BSR_CB_COMP_SLICE]};

  // Count the ops in flight and the room each queue keeps for them. The
  // flags are registered, so they assume that one more op enters in this
  // cycle. Pops only add room, so the margin of one op is enough.
  wire [1:0] in_flight = {1'b0, s1_valid_reg} + {1'b0, s2_valid_reg} + {1'b0, s3_valid_reg};
  wire [1:0] place_in_flight = {1'b0, s1_may_place_reg} + {1'b0, s2_may_place_reg} +
      {1'b0, s3_may_place_reg};
  wire [SIDE_CW:0] side_need = {{(SIDE_CW - 1) {1'b0}}, in_flight} + SIDE_MARGIN;
  wire [EV_CW:0] ev_need = {{(EV_CW - 1) {1'b0}}, in_flight} + EV_MARGIN;
  wire [JOB_CW:0] job_need = {{(JOB_CW - 1) {1'b0}}, place_in_flight} + JOB_MARGIN;
  wire room_side_next = ({1'b0, pin_count} + side_need <= SIDE_DEPTH) &&
      ({1'b0, rel_count} + side_need <= SIDE_DEPTH) &&
      ({1'b0, tmr_count} + side_need <= SIDE_DEPTH);

  // An append never puts an event in the ordered queue, because its only
  // output there would be the late CREDIT of a flushed QP, which is merged
  // per slot. Appends therefore wait for no event room.
  wire room_out_next = room_side_next && ({1'b0, ev_count} + ev_need <= EV_DEPTH);
  wire room_ap_next = room_side_next;
  wire room_walk_next = {1'b0, walk_count} + side_need <= SIDE_DEPTH;
  wire room_job_next = {1'b0, job_count} + job_need <= JOB_DEPTH;

  // Only a read response or Atomic Acknowledge can hand a job to placement.
  // Placement events must not wait for job room, because a full job queue
  // drains only through them.
  wire [`BSR_RC_OPCODE_W-1:0] comp_opcode = s_comp_data[`BSR_PH_OPCODE];
  wire comp_may_place = s_comp_data[`BSR_CI_NET] &&
      (((comp_opcode >= `BSR_OP_READ_RESP_FIRST) && (comp_opcode <= `BSR_OP_READ_RESP_ONLY)) ||
       (comp_opcode == `BSR_OP_ATOMIC_ACK));

  // The execute stage drops a response taken before the next Read or Atomic
  // of its QP is known. Hold every response of a QP for two cycles behind the
  // last response of a Read or Atomic, until the execute stage has decided
  // whether a walk must search for the next one, and hold every item of the
  // QP while that walk searches. The search table keeps one entry per slot in
  // a search, so that searches of several QPs never release each other's
  // items.
  wire [`BSR_SLOT_W-1:0] comp_slot = s_comp_data[`BSR_CI_SLOT];
  wire comp_net = s_comp_data[`BSR_CI_NET];
  wire comp_ends_read = comp_net &&
      ((comp_opcode == `BSR_OP_READ_RESP_LAST) || (comp_opcode == `BSR_OP_READ_RESP_ONLY) ||
       (comp_opcode == `BSR_OP_ATOMIC_ACK));
  wire find_post = s3_go && ((walk_push && (s3_walk_mode_reg == WALK_FIND)) ||
      s3_slice_reg[`BSR_RC_FIND_PEND_LSB]);
  wire find_done = s3_go && !find_post && (walk_push || !s3_slice_reg[`BSR_RC_WALKING_LSB]);

  // match the search table
  always @(*) begin
    find_comp_hit = 1'b0;
    find_post_hit = 1'b0;
    for (find_k = 0; find_k < FIND_DEPTH; find_k = find_k + 1) begin
      find_post_match[find_k] = find_valid_reg[find_k] && (find_slot_reg[find_k] == s3_slot_reg);
      if (find_valid_reg[find_k] && (find_slot_reg[find_k] == comp_slot)) begin
        find_comp_hit = 1'b1;
      end
      if (find_post_match[find_k]) begin
        find_post_hit = 1'b1;
      end
    end
  end

  // add a slot that starts a search, and drop it when its search ends
  always @(*) begin
    find_alloc = {FIND_DEPTH{1'b0}};
    find_full  = 1'b1;
    for (find_k = FIND_DEPTH - 1; find_k >= 0; find_k = find_k - 1) begin
      if (!find_valid_reg[find_k]) begin
        find_alloc = {FIND_DEPTH{1'b0}};
        find_alloc[find_k] = 1'b1;
        find_full = 1'b0;
      end
    end
    find_valid_next = find_valid_reg;
    if (find_post && !find_post_hit) begin
      find_valid_next = find_valid_reg | find_alloc;
    end else if (find_done) begin
      find_valid_next = find_valid_reg & ~find_post_match;
    end
  end

  wire comp_held = (comp_net && end1_valid_reg && (end1_slot_reg == comp_slot)) ||
      (comp_net && end2_valid_reg && (end2_slot_reg == comp_slot)) ||
      (find_post && (s3_slot_reg == comp_slot)) || find_comp_hit;

  // input selection
  wire room_out = room_out_reg;
  wire slice_busy = s_fill_valid || s_wb_valid;
  wire open_in = !slice_busy && room_out;
  wire fresh_left = fresh_reg != FRESH_END;
  wire can_alloc = fresh_left || free_valid;

  // A walk step that the post stage pushes into an empty walk queue is taken
  // in the same cycle, so that a step costs three cycles and not four. Its
  // slice comes from the copy of the write made a cycle earlier.
  wire walk_post_valid = s3_go && walk_push;
  wire [WALK_W-1:0] walk_post_data = {
    s3_credit_ord_reg,
    s3_credit_ssn_reg,
    s3_walk_nopin_reg,
    s3_walk_retired_reg,
    s3_walk_mode_reg,
    s3_walk_rec_reg,
    s3_qpn_reg,
    s3_slot_reg
  };
  wire walk_ready = walk_valid || walk_post_valid;
  wire [WALK_W-1:0] walk_word = walk_valid ? walk_data : walk_post_data;

  // Walks keep running while a fill or writeback drains, because a walk
  // started by a response handed to placement holds no pin on its slot.
  wire take_walk = (open_in || (slice_busy && room_out)) && walk_ready;
  wire walk_direct = take_walk && !walk_valid;
  wire new_open = open_in && !walk_ready && room_walk_reg;
  wire take_txerr = new_open && s_txerr_valid;
  wire take_place = new_open && !s_txerr_valid && place_ev_valid;
  wire new_item_open = new_open && !s_txerr_valid && !place_ev_valid;

  // Appends also go while a walk or an item waits for event room.
  wire ap_open = !slice_busy && room_ap_reg && room_walk_reg && !take_walk && !take_txerr &&
      !take_place;
  wire ap_can = ap_open && s_ap_valid && can_alloc;
  wire take_item = new_item_open && (room_job_reg || !comp_may_place) && s_comp_valid &&
      !comp_held && (!ap_can || turn_reg);
  wire take_ap = ap_can && !take_item;
  wire take_any = take_walk || take_item || take_ap || take_txerr || take_place;
  wire [REC_AW-1:0] alloc_rec = fresh_left ? fresh_reg[REC_AW-1:0] : free_data;
  wire free_pop = take_ap && !fresh_left;

  assign s_comp_ready = take_item;
  assign s_ap_ready = take_ap;
  assign s_txerr_ready = take_txerr;

  // Fill and writeback wait until the pipeline and the walk queue are empty.
  // A writeback also waits until the feedback of its slot has left, so that
  // the merged items of a slot always belong to one QP.
  wire feedback_slice_busy;
  wire feedback_stage_busy;
  wire [$clog2(NUM_SLOTS+1)-1:0] feedback_count;
  wire drained = !s1_valid_reg && !s2_valid_reg && !s3_valid_reg && !walk_valid &&
      (walk_count == {SIDE_CW{1'b0}}) && !feedback_stage_busy;

  // The feedback table is looked up with the writeback slot of the cycle
  // before, because the lookup over every slot is too deep behind an input
  // port. A writeback therefore starts a cycle after its slot is seen.
  wire wb_seen = wb_seen_reg && (wb_seen_slot_reg == s_wb_slot);
  wire wb_port_valid = s_wb_valid && wb_seen && !feedback_slice_busy;
  wire fill_write;
  wire wb_read;

  bsr_slice_port #(
      .SLICE_W(COMP_W)
  ) u_slice_port (
      .clk(clk),
      .rst(rst),
      .pipe_empty(drained),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_write),
      .fill_done(),
      .s_wb_valid(wb_port_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .wb_read(wb_read),
      .ram_rdata(slice_rd_data[COMP_W-1:0])
  );

  // read, execute and post stages
  bsr_req_comp_pipe #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REC(NUM_REC),
      .WALK_W(WALK_W)
  ) u_pipe (
      .clk(clk),
      .rst(rst),
      .take_any(take_any),
      .take_walk(take_walk),
      .take_place(take_place),
      .take_ap(take_ap),
      .take_txerr(take_txerr),
      .walk_word(walk_word),
      .comp_data(s_comp_data),
      .place_data(place_ev_data),
      .ap_data(s_ap_data),
      .txerr_slot(s_txerr_slot),
      .txerr_qpn(s_txerr_qpn),
      .txerr_psn(s_txerr_psn),
      .alloc_rec(alloc_rec),
      .fill_write(fill_write),
      .fill_slot(s_fill_slot),
      .fill_slice(fill_slice),
      .wb_read(wb_read),
      .wb_slot(wb_seen_slot_reg),
      .slice_rd_data(slice_rd_data),
      .s1_valid_reg(s1_valid_reg),
      .s2_valid_reg(s2_valid_reg),
      .s3_valid_reg(s3_valid_reg),
      .s2_bypass(s2_bypass),
      .s2_stale(s2_stale),
      .s3_slot_reg(s3_slot_reg),
      .s3_qpn_reg(s3_qpn_reg),
      .s3_payload_reg(s3_payload_reg),
      .s3_rec_word(s3_rec_word),
      .s3_slice_reg(s3_slice_reg),
      .s3_free_en_reg(s3_free_en_reg),
      .s3_free_rec_reg(s3_free_rec_reg),
      .s3_walk_push_reg(s3_walk_push_reg),
      .s3_walk_mode_reg(s3_walk_mode_reg),
      .s3_walk_rec_reg(s3_walk_rec_reg),
      .s3_walk_retired_reg(s3_walk_retired_reg),
      .s3_walk_nopin_reg(s3_walk_nopin_reg),
      .s3_credit_ssn_reg(s3_credit_ssn_reg),
      .s3_credit_ord_reg(s3_credit_ord_reg),
      .s3_place_push_reg(s3_place_push_reg),
      .s3_place_ring_reg(s3_place_ring_reg),
      .s3_place_restart_reg(s3_place_restart_reg),
      .s3_pin_push_reg(s3_pin_push_reg),
      .s3_rel_push_reg(s3_rel_push_reg),
      .s3_tmr_push_reg(s3_tmr_push_reg),
      .s3_tmr_action_reg(s3_tmr_action_reg),
      .s3_adv_valid_reg(s3_adv_valid_reg),
      .s3_cqe_valid_reg(s3_cqe_valid_reg),
      .s3_status_reg(s3_status_reg),
      .s3_post_valid_reg(s3_post_valid_reg),
      .s3_rewind_post_reg(s3_rewind_post_reg),
      .s3_credit_post_reg(s3_credit_post_reg),
      .s3_rewind_rec_reg(s3_rewind_rec_reg),
      .s3_qperr_valid_reg(s3_qperr_valid_reg),
      .s3_flush_valid_reg(s3_flush_valid_reg),
      .s3_flush_from_msn_reg(s3_flush_from_msn_reg),
      .s3_stat_reg(s3_stat_reg)
  );

  // post stage words, side queues, free list and event queue
  bsr_req_comp_queues #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REC(NUM_REC),
      .SIDE_DEPTH(SIDE_DEPTH),
      .EV_DEPTH(EV_DEPTH),
      .WALK_W(WALK_W)
  ) u_queues (
      .clk(clk),
      .rst(rst),
      .op_valid(s3_go),
      .op_slot(s3_slot_reg),
      .op_qpn(s3_qpn_reg),
      .op_payload(s3_payload_reg),
      .rec_word(s3_rec_word),
      .slice_new(s3_slice_reg),
      .walk_in_valid(walk_post_valid && !walk_direct),
      .walk_in_ready(walk_in_ready),
      .walk_in_data(walk_post_data),
      .walk_valid(walk_valid),
      .walk_take(take_walk && walk_valid),
      .walk_data(walk_data),
      .walk_count(walk_count),
      .pin_push(pin_push),
      .pin_in_ready(pin_in_ready),
      .pin_count(pin_count),
      .rel_push(rel_push),
      .rel_in_ready(rel_in_ready),
      .rel_count(rel_count),
      .tmr_push(tmr_push),
      .tmr_in_ready(tmr_in_ready),
      .tmr_count(tmr_count),
      .tmr_action(s3_tmr_action_reg),
      .free_en(free_en),
      .free_in_ready(free_in_ready),
      .free_rec(s3_free_rec_reg),
      .free_valid(free_valid),
      .free_pop(free_pop),
      .free_data(free_data),
      .adv_valid(adv_valid),
      .cqe_valid(cqe_valid),
      .status(s3_status_reg),
      .post_valid(post_valid),
      .rewind_post(s3_rewind_post_reg),
      .credit_post(s3_credit_post_reg),
      .rewind_rec(s3_rewind_rec_reg),
      .credit_ssn(s3_credit_ssn_reg),
      .credit_ord(s3_credit_ord_reg),
      .qperr_valid(qperr_valid),
      .flush_valid(flush_valid),
      .flush_from_msn(s3_flush_from_msn_reg),
      .ev_count(ev_count),
      .slice_slot(wb_seen_slot_reg),
      .feedback_slice_busy(feedback_slice_busy),
      .feedback_stage_busy(feedback_stage_busy),
      .feedback_count(feedback_count),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_cr_valid(m_cr_valid),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(m_cr_data),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .m_local_commit(m_local_commit),
      .m_tmr_valid(m_tmr_valid),
      .m_tmr_ready(m_tmr_ready),
      .m_tmr_kind(m_tmr_kind),
      .m_tmr_qpn(m_tmr_qpn),
      .m_tmr_code(m_tmr_code),
      .m_tmr_gen(m_tmr_gen),
      .m_flush_valid(m_flush_valid),
      .m_flush_ready(m_flush_ready),
      .m_flush_qpn(m_flush_qpn),
      .m_flush_sq_idx(m_flush_sq_idx),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn)
  );

  // read and atomic placement
  wire [`BSR_WQE_OP_W-1:0] s3_rec_op = s3_rec_word[`BSR_AP_OPCODE];
  wire [16:0] s3_payoff = s3_payload_reg[`BSR_PH_PAYOFF];

  bsr_req_comp_place #(
      .JOB_DEPTH(JOB_DEPTH)
  ) u_place (
      .clk(clk),
      .rst(rst),
      .s_job_valid(s3_go && s3_place_push_reg),
      .s_job_slot(s3_slot_reg),
      .s_job_qpn(s3_qpn_reg),
      .s_job_psn(s3_payload_reg[`BSR_PH_PSN]),
      .s_job_opcode(s3_payload_reg[`BSR_PH_OPCODE]),
      .s_job_atomic((s3_rec_op == `BSR_WQE_CMP_SWAP) || (s3_rec_op == `BSR_WQE_FETCH_ADD)),
      .s_job_ring(s3_place_ring_reg),
      .s_job_restart(s3_place_restart_reg),
      .s_job_first(s3_rec_word[`BSR_AP_FIRST_PSN]),
      .s_job_last(s3_rec_word[`BSR_AP_LAST_PSN]),
      .s_job_len(s3_rec_word[`BSR_AP_LEN]),
      .s_job_laddr(s3_rec_word[`BSR_AP_LADDR]),
      .s_job_lkey(s3_rec_word[`BSR_AP_LKEY]),
      .s_job_pd(s3_slice_reg[`BSR_RC_CF_PD_LSB+:`BSR_PD_W]),
      .s_job_pmtu(s3_slice_reg[`BSR_RC_CF_PMTU_LSB+:`BSR_RC_PMTU_W]),
      .s_job_handle(s3_payload_reg[`BSR_ND_HANDLE]),
      .s_job_payoff(s3_payoff[`BSR_BUF_AW-1:0]),
      .s_job_paylen(s3_payload_reg[`BSR_PH_PAYLEN]),
      .s_job_orig(s3_payload_reg[`BSR_PH_ORIG]),
      .job_count(job_count),
      .m_mchk_valid(m_mchk_valid),
      .m_mchk_ready(m_mchk_ready),
      .m_mchk_key(m_mchk_key),
      .m_mchk_pd(m_mchk_pd),
      .m_mchk_access(m_mchk_access),
      .m_mchk_va(m_mchk_va),
      .m_mchk_len(m_mchk_len),
      .m_mchk_qpn(m_mchk_qpn),
      .s_mres_valid(s_mres_valid),
      .s_mres_ready(s_mres_ready),
      .s_mres_status(s_mres_status),
      .s_mres_iova(s_mres_iova),
      .s_mres_page_left(s_mres_page_left),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_src(m_wr_req_src),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_ring(m_wr_req_ring),
      .m_wr_req_handle(m_wr_req_handle),
      .m_wr_req_release(m_wr_req_release),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_ready(s_wr_err_ready),
      .s_wr_err_seq(s_wr_err_seq),
      .m_ev_valid(place_out_valid),
      .m_ev_ready(place_out_ready),
      .m_ev_data(place_out_data)
  );

  // placement events pass a register before input selection
  bsr_skid #(
      .WIDTH(`BSR_CI_W)
  ) u_place_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(place_out_valid),
      .s_ready(place_out_ready),
      .s_data(place_out_data),
      .m_valid(place_ev_valid),
      .m_ready(take_place),
      .m_data(place_ev_data)
  );

  // The side FIFOs are sized by the admission check, and the free list holds
  // every record, so their input ready is never low when they are pushed. The
  // fill carries the whole context, of which only a few fields are kept, and
  // the stale and bypass flags and the full search table are watched by the
  // checker only.
  wire unused_ok = &{
    1'b0,
    walk_in_ready,
    pin_in_ready,
    rel_in_ready,
    tmr_in_ready,
    free_in_ready,
    s3_payoff,
    s3_payload_reg,
    s3_rec_word,
    s_fill_data,
    slice_rd_data,
    s2_bypass,
    s2_stale,
    feedback_count,
    find_full,
    1'b0
  };

  // record allocation and the input turn
  always @(*) begin
    fresh_next = fresh_reg;
    if (take_ap && fresh_left) begin
      fresh_next = fresh_reg + 1'b1;
    end
    turn_next = turn_reg;
    if (take_item) begin
      turn_next = 1'b0;
    end else if (take_ap) begin
      turn_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= 1'b0;
      fresh_reg <= {FRESH_W{1'b0}};
      room_out_reg <= 1'b0;
      room_ap_reg <= 1'b0;
      room_walk_reg <= 1'b0;
      room_job_reg <= 1'b0;
      s1_may_place_reg <= 1'b0;
      s2_may_place_reg <= 1'b0;
      s3_may_place_reg <= 1'b0;
      free_pulse_reg <= 1'b0;
      stat_reg <= {`BSR_RC_STATS_W{1'b0}};
      wb_seen_reg <= 1'b0;
      end1_valid_reg <= 1'b0;
      end2_valid_reg <= 1'b0;
      find_valid_reg <= {FIND_DEPTH{1'b0}};
    end else begin
      turn_reg <= turn_next;
      fresh_reg <= fresh_next;
      room_out_reg <= room_out_next;
      room_ap_reg <= room_ap_next;
      room_walk_reg <= room_walk_next;
      room_job_reg <= room_job_next;
      s1_may_place_reg <= take_item && comp_may_place;
      s2_may_place_reg <= s1_may_place_reg;
      s3_may_place_reg <= s2_may_place_reg;
      free_pulse_reg <= s3_go && free_en;
      stat_reg <= s3_go ? s3_stat_reg : {`BSR_RC_STATS_W{1'b0}};
      wb_seen_reg <= s_wb_valid;
      end1_valid_reg <= take_item && comp_ends_read;
      end2_valid_reg <= end1_valid_reg;
      find_valid_reg <= find_valid_next;
    end
  end

  always @(posedge clk) begin
    wb_seen_slot_reg <= s_wb_slot;
    end1_slot_reg <= comp_slot;
    end2_slot_reg <= end1_slot_reg;
    for (find_k = 0; find_k < FIND_DEPTH; find_k = find_k + 1) begin
      if (find_post && !find_post_hit && find_alloc[find_k]) begin
        find_slot_reg[find_k] <= s3_slot_reg;
      end
    end
  end

  assign m_rec_free_valid = free_pulse_reg;
  assign stat_nak_rx = stat_reg[0];
  assign stat_retransmit = stat_reg[2];
  assign stat_rnr_rx = stat_reg[1];
  assign stat_timeout = stat_reg[3];

endmodule
