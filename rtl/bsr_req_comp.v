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
    output wire [`BSR_SLICE_COMP_BYTES*8-1:0] s_wb_data,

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

    output wire m_rec_free_valid,

    output wire m_tmr_valid,
    input wire m_tmr_ready,
    output wire [1:0] m_tmr_kind,
    output wire [`BSR_QPN_W-1:0] m_tmr_qpn,
    output wire [4:0] m_tmr_code,
    output wire [7:0] m_tmr_gen,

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
    input wire [21:0] s_mres_page_left,

    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    input wire [15:0] s_wr_next_seq,
    input wire [15:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [15:0] s_wr_err_seq,

    output wire stat_nak_rx,
    output wire stat_rnr_rx,
    output wire stat_retransmit,
    output wire stat_timeout
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam REC_AW = $clog2(NUM_REC);
  localparam FRESH_W = REC_AW + 1;
  localparam [FRESH_W-1:0] FRESH_END = NUM_REC;
  localparam COMP_W = `BSR_SLICE_COMP_BYTES * 8;
  localparam CFG_W = 50;
  localparam SLICE_W = COMP_W + CFG_W;
  localparam REC_LSB = 26;
  localparam REC_W = `BSR_AP_W - REC_LSB;

  // list fields of the slice, for the read stage and the stale check
  localparam SL_HEAD = 144;
  localparam SL_TAIL = 157;
  localparam SL_NONEMPTY = 205;
  localparam SL_RD_REC = 48;
  localparam SL_RD_VALID = 206;
  localparam SL_RD_GUESS = 67;
  localparam SL_RD_PSN = 120;
  localparam LIST_W = 2 * REC_AW + 1;

  // op kinds and walk modes
  localparam [1:0] OP_ITEM = 2'd0;
  localparam [1:0] OP_APPEND = 2'd1;
  localparam [1:0] OP_WALK = 2'd2;
  localparam [1:0] OP_TXERR = 2'd3;
  localparam [1:0] WALK_RETIRE = 2'd0;
  localparam [1:0] WALK_SEARCH = 2'd1;
  localparam [1:0] WALK_FIND = 2'd2;

  // fill and writeback sequencing
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_FILL_DRAIN = 3'd1;
  localparam [2:0] CS_FILL_ACK = 3'd2;
  localparam [2:0] CS_WB_DRAIN = 3'd3;
  localparam [2:0] CS_WB_ACK = 3'd4;

  localparam SIDE_DEPTH = 8;
  localparam SIDE_CW = $clog2(SIDE_DEPTH + 1);
  localparam EV_DEPTH = 8;
  localparam EV_CW = $clog2(EV_DEPTH + 1);
  localparam WALK_W = `BSR_SLOT_W + `BSR_QPN_W + REC_AW + 3 + 1 + `BSR_SSN_W + 5;
  localparam TMR_W = 2 + `BSR_QPN_W + 5 + 8;
  localparam ADV_BODY_W = 64;
  localparam POST_BODY_W = 244;
  localparam JOB_DEPTH = 4;
  localparam JOB_CW = $clog2(JOB_DEPTH + 1);
  localparam [SIDE_CW:0] SIDE_MARGIN = 2;
  localparam [EV_CW:0] EV_MARGIN = 2;
  localparam [JOB_CW:0] JOB_MARGIN = 2;

  reg [2:0] cs_reg;
  reg [2:0] cs_next;
  reg [`BSR_SLOT_W-1:0] cs_slot_reg;
  reg [`BSR_SLOT_W-1:0] cs_slot_next;
  reg turn_reg;
  reg turn_next;
  reg [FRESH_W-1:0] fresh_reg;
  reg [FRESH_W-1:0] fresh_next;

  // read stage
  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [`BSR_SLOT_W-1:0] s1_slot_reg;
  reg [`BSR_QPN_W-1:0] s1_qpn_reg;
  reg [`BSR_CI_W-1:0] s1_payload_reg;
  reg [REC_AW-1:0] s1_rec_reg;
  reg [1:0] s1_mode_reg;
  reg s1_retired_reg;
  reg s1_nopin_reg;
  reg [`BSR_SSN_W-1:0] s1_ssn_reg;
  reg [4:0] s1_ord_reg;

  // execute stage
  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [`BSR_SLOT_W-1:0] s2_slot_reg;
  reg [`BSR_QPN_W-1:0] s2_qpn_reg;
  reg [`BSR_CI_W-1:0] s2_payload_reg;
  reg [REC_AW-1:0] s2_rec_reg;
  reg [1:0] s2_mode_reg;
  reg s2_retired_reg;
  reg s2_nopin_reg;
  reg [`BSR_SSN_W-1:0] s2_ssn_reg;
  reg [4:0] s2_ord_reg;
  reg s2_rd_sel_reg;
  reg [REC_AW-1:0] s2_rec_addr_reg;
  reg [SLICE_W-1:0] s2_slice_reg;
  reg [LIST_W-1:0] s2_list_reg;
  reg s2_bypass_reg;
  reg s2_bypass_next;
  reg [`BSR_PSN_W-1:0] s2_psn_next_reg;
  reg s2_may_place_reg;

  // post stage
  reg s3_valid_reg;
  reg [`BSR_SLOT_W-1:0] s3_slot_reg;
  reg [`BSR_QPN_W-1:0] s3_qpn_reg;
  reg [`BSR_CI_W-1:0] s3_payload_reg;
  reg [REC_W-1:0] s3_rec_reg;
  reg s3_may_place_reg;
  reg s3_free_en_reg;
  reg [REC_AW-1:0] s3_free_rec_reg;
  reg s3_walk_push_reg;
  reg [1:0] s3_walk_mode_reg;
  reg [REC_AW-1:0] s3_walk_rec_reg;
  reg s3_walk_retired_reg;
  reg s3_walk_nopin_reg;
  reg [`BSR_SSN_W-1:0] s3_credit_ssn_reg;
  reg [4:0] s3_credit_ord_reg;
  reg s3_place_push_reg;
  reg s3_place_ring_reg;
  reg s3_place_restart_reg;
  reg s3_pin_push_reg;
  reg s3_rel_push_reg;
  reg s3_tmr_push_reg;
  reg [1:0] s3_tmr_action_reg;
  reg s3_adv_valid_reg;
  reg s3_cqe_valid_reg;
  reg [7:0] s3_status_reg;
  reg s3_post_valid_reg;
  reg s3_rewind_post_reg;
  reg s3_credit_post_reg;
  reg [REC_AW-1:0] s3_rewind_rec_reg;
  reg s3_qperr_valid_reg;
  reg s3_flush_valid_reg;
  reg s3_flush_from_msn_reg;
  reg [3:0] s3_stat_reg;

  // Keep the slices that reach the RAM too late for the read of a later op.
  // The post stage's slice is written now, and w2 was written a cycle ago.
  reg [SLICE_W-1:0] s3_slice_reg;
  reg [SLICE_W-1:0] w2_data_reg;
  reg s1_fwd1_reg;
  reg s1_fwd2_reg;
  reg s1_rd_next_reg;

  // admission room, registered a cycle early with one op of margin
  reg room_out_reg;
  reg room_walk_reg;
  reg room_job_reg;
  reg s1_may_place_reg;

  reg free_pulse_reg;
  reg [3:0] stat_reg;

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
  wire [$clog2(NUM_REC+1)-1:0] free_count;

  wire [SLICE_W-1:0] slice_rd_data;
  wire [REC_W-1:0] rec_rd_data;
  wire [REC_AW-1:0] next_rd_data;

  // execute outputs
  wire [SLICE_W-1:0] slice_new;
  wire next_wr_en;
  wire [REC_AW-1:0] next_wr_addr;
  wire [REC_AW-1:0] next_wr_data;
  wire exec_free_en;
  wire [REC_AW-1:0] exec_free_rec;
  wire exec_walk_push;
  wire [1:0] exec_walk_mode;
  wire [REC_AW-1:0] exec_walk_rec;
  wire exec_walk_retired;
  wire exec_walk_nopin;
  wire [`BSR_SSN_W-1:0] exec_credit_ssn;
  wire [4:0] exec_credit_ord;
  wire exec_place_push;
  wire exec_place_ring;
  wire exec_place_restart;
  wire exec_pin_push;
  wire exec_rel_push;
  wire exec_tmr_push;
  wire [1:0] exec_tmr_action;
  wire exec_adv_valid;
  wire exec_cqe_valid;
  wire [7:0] exec_status;
  wire exec_post_valid;
  wire exec_rewind_post;
  wire exec_credit_post;
  wire [REC_AW-1:0] exec_rewind_rec;
  wire exec_qperr_valid;
  wire exec_flush_valid;
  wire exec_flush_from_msn;
  wire stat_nak;
  wire stat_rnr;
  wire stat_rexmit;
  wire stat_tmo;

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
  wire [1:0] tmr_kind;
  wire [4:0] tmr_code;
  wire [7:0] tmr_gen;
  wire [`BSR_LI_W-1:0] adv_item;
  wire [`BSR_CR_W-1:0] cqe_data;
  wire [`BSR_LI_W-1:0] post_item;
  wire [`BSR_IDX_W-1:0] flush_sq_idx;

  wire [JOB_CW-1:0] job_count;
  wire place_ev_valid;
  wire [`BSR_CI_W-1:0] place_ev_data;
  wire place_out_valid;
  wire place_out_ready;
  wire [`BSR_CI_W-1:0] place_out_data;

  // fill image of the slice and the configuration it needs
  wire [CFG_W-1:0] fill_cfg = {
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
  wire room_out_next = ({1'b0, pin_count} + side_need <= SIDE_DEPTH) &&
      ({1'b0, rel_count} + side_need <= SIDE_DEPTH) &&
      ({1'b0, tmr_count} + side_need <= SIDE_DEPTH) && ({1'b0, ev_count} + ev_need <= EV_DEPTH);
  wire room_walk_next = {1'b0, walk_count} + side_need <= SIDE_DEPTH;
  wire room_job_next = {1'b0, job_count} + job_need <= JOB_DEPTH;

  // Only a read response or Atomic Acknowledge can hand a job to placement.
  // Placement events must not wait for job room, because a full job queue
  // drains only through them.
  wire [7:0] comp_opcode = s_comp_data[`BSR_PH_OPCODE];
  wire comp_may_place = s_comp_data[`BSR_CI_NET] &&
      (((comp_opcode >= `BSR_OP_READ_RESP_FIRST) && (comp_opcode <= `BSR_OP_READ_RESP_ONLY)) ||
       (comp_opcode == `BSR_OP_ATOMIC_ACK));

  // input selection
  wire room_out = room_out_reg;
  wire open_in = (cs_reg == CS_IDLE) && !s_fill_valid && !s_wb_valid && room_out;
  wire draining = (cs_reg == CS_FILL_DRAIN) || (cs_reg == CS_WB_DRAIN);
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
  wire take_walk = (open_in || (draining && room_out)) && walk_ready;
  wire walk_direct = take_walk && !walk_valid;
  wire new_open = open_in && !walk_ready && room_walk_reg;
  wire take_txerr = new_open && s_txerr_valid;
  wire take_place = new_open && !s_txerr_valid && place_ev_valid;
  wire new_item_open = new_open && !s_txerr_valid && !place_ev_valid;
  wire take_item = new_item_open && (room_job_reg || !comp_may_place) && s_comp_valid &&
      (!s_ap_valid || !can_alloc || turn_reg);
  wire take_ap = new_item_open && s_ap_valid && can_alloc && !take_item;
  wire take_any = take_walk || take_item || take_ap || take_txerr || take_place;
  wire [REC_AW-1:0] alloc_rec = fresh_left ? fresh_reg[REC_AW-1:0] : free_data;
  wire free_pop = take_ap && !fresh_left;

  assign s_comp_ready = take_item;
  assign s_ap_ready = take_ap;
  assign s_txerr_ready = take_txerr;

  wire [`BSR_SLOT_W-1:0] walk_slot_field = walk_word[0+:`BSR_SLOT_W];
  wire [`BSR_QPN_W-1:0] walk_qpn_field = walk_word[`BSR_SLOT_W+:`BSR_QPN_W];
  wire [REC_AW-1:0] walk_rec_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+:REC_AW];
  wire [1:0] walk_mode_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+REC_AW+:2];
  wire walk_retired_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+REC_AW+2];
  wire walk_nopin_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+REC_AW+3];
  wire [`BSR_SSN_W-1:0] walk_ssn_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+REC_AW+4+:`BSR_SSN_W];
  wire [4:0] walk_ord_field = walk_word[WALK_W-5+:5];

  reg [1:0] s0_kind;
  reg [`BSR_SLOT_W-1:0] s0_slot;
  reg [`BSR_QPN_W-1:0] s0_qpn;
  reg [`BSR_CI_W-1:0] s0_payload;
  reg [REC_AW-1:0] s0_rec;
  reg [1:0] s0_mode;
  reg s0_retired;
  reg s0_nopin;
  reg [`BSR_SSN_W-1:0] s0_ssn;
  reg [4:0] s0_ord;

  // form the op entering the pipeline
  always @(*) begin
    s0_kind = OP_ITEM;
    s0_slot = s_comp_data[`BSR_CI_SLOT];
    s0_qpn = s_comp_data[`BSR_CI_QPN];
    s0_payload = s_comp_data;
    s0_rec = alloc_rec;
    s0_mode = WALK_RETIRE;
    s0_retired = 1'b0;
    s0_nopin = 1'b0;
    s0_ssn = {`BSR_SSN_W{1'b0}};
    s0_ord = 5'd0;
    if (take_walk) begin
      s0_kind = OP_WALK;
      s0_slot = walk_slot_field;
      s0_qpn = walk_qpn_field;
      s0_rec = walk_rec_field;
      s0_mode = walk_mode_field;
      s0_retired = walk_retired_field;
      s0_nopin = walk_nopin_field;
      s0_ssn = walk_ssn_field;
      s0_ord = walk_ord_field;
    end else if (take_place) begin
      s0_slot = place_ev_data[`BSR_CI_SLOT];
      s0_qpn = place_ev_data[`BSR_CI_QPN];
      s0_payload = place_ev_data;
    end else if (take_ap) begin
      s0_kind = OP_APPEND;
      s0_slot = s_ap_data[`BSR_AP_SLOT];
      s0_qpn = s_ap_data[`BSR_AP_QPN];
      s0_payload = {{(`BSR_CI_W - `BSR_AP_W) {1'b0}}, s_ap_data};
    end else if (take_txerr) begin
      s0_kind = OP_TXERR;
      s0_slot = s_txerr_slot;
      s0_qpn = s_txerr_qpn;
      s0_payload = {{(`BSR_CI_W - `BSR_PSN_W) {1'b0}}, s_txerr_psn};
    end
  end

  // fill and writeback wait for the pipeline to drain
  wire drained = !s1_valid_reg && !s2_valid_reg && !s3_valid_reg && !walk_valid &&
      (walk_count == {SIDE_CW{1'b0}});
  wire fill_write = (cs_reg == CS_FILL_DRAIN) && drained;
  wire wb_read = (cs_reg == CS_WB_DRAIN) && drained;

  always @(*) begin
    cs_next = cs_reg;
    cs_slot_next = cs_slot_reg;
    case (cs_reg)
      CS_IDLE: begin
        if (s_fill_valid) begin
          cs_next = CS_FILL_DRAIN;
          cs_slot_next = s_fill_slot;
        end else if (s_wb_valid) begin
          cs_next = CS_WB_DRAIN;
          cs_slot_next = s_wb_slot;
        end
      end
      CS_FILL_DRAIN: begin
        if (drained) begin
          cs_next = CS_FILL_ACK;
        end
      end
      CS_WB_DRAIN: begin
        if (drained) begin
          cs_next = CS_WB_ACK;
        end
      end
      CS_FILL_ACK: begin
        if (!s_fill_valid || (s_fill_slot != cs_slot_reg)) begin
          cs_next = CS_IDLE;
        end
      end
      CS_WB_ACK: begin
        if (!s_wb_valid || (s_wb_slot != cs_slot_reg)) begin
          cs_next = CS_IDLE;
        end
      end
      default: cs_next = CS_IDLE;
    endcase
  end

  assign s_fill_ready = (cs_reg == CS_FILL_ACK) && s_fill_valid && (s_fill_slot == cs_slot_reg);
  assign s_wb_ready = (cs_reg == CS_WB_ACK) && s_wb_valid && (s_wb_slot == cs_slot_reg);
  assign s_wb_data = slice_rd_data[COMP_W-1:0];

  // slice RAM, one read and one write per cycle
  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(SLICE_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s3_valid_reg || fill_write),
      .wr_addr(fill_write ? cs_slot_reg[SLOT_AW-1:0] : s3_slot_reg[SLOT_AW-1:0]),
      .wr_data(fill_write ? fill_slice : s3_slice_reg),
      .rd_en(take_any || wb_read),
      .rd_addr(wb_read ? cs_slot_reg[SLOT_AW-1:0] : s0_slot[SLOT_AW-1:0]),
      .rd_data(slice_rd_data)
  );

  // read stage: merge the writes of two and three ops ahead and read the record
  wire [SLICE_W-1:0] s1_slice = s1_fwd1_reg ? s3_slice_reg :
      (s1_fwd2_reg ? w2_data_reg : slice_rd_data);
  wire [LIST_W-1:0] s1_list = {
    s1_slice[SL_NONEMPTY], s1_slice[SL_TAIL+:REC_AW], s1_slice[SL_HEAD+:REC_AW]
  };
  wire s1_own_rec = (s1_kind_reg == OP_WALK) &&
      ((s1_mode_reg == WALK_SEARCH) || (s1_mode_reg == WALK_FIND));
  wire [7:0] s1_opcode = s1_payload_reg[`BSR_PH_OPCODE];
  wire s1_rd_resp = (s1_kind_reg == OP_ITEM) && s1_payload_reg[`BSR_CI_NET] &&
      (((s1_opcode >= `BSR_OP_READ_RESP_FIRST) && (s1_opcode <= `BSR_OP_READ_RESP_ONLY)) ||
       (s1_opcode == `BSR_OP_ATOMIC_ACK));
  wire s1_ack = (s1_kind_reg == OP_ITEM) && s1_payload_reg[`BSR_CI_NET] &&
      (s1_opcode == `BSR_OP_ACK);
  wire s1_rd_sel = (s1_rd_resp || (s1_ack && s1_slice[SL_RD_GUESS])) && s1_slice[SL_RD_VALID];

  // The last response of the tracked Read, at its expected PSN, moves the
  // tracking to the record linked behind it. An op of the same slot right
  // behind it then reads that record, whose index is the link read now. When
  // this op's own record came the same way, its expected PSN is not in the
  // slice yet, and the PSN is not compared.
  wire s1_ends_read = (s1_opcode == `BSR_OP_READ_RESP_LAST) ||
      (s1_opcode == `BSR_OP_READ_RESP_ONLY) || (s1_opcode == `BSR_OP_ATOMIC_ACK);
  wire s1_moves_rd = s1_valid_reg && s1_rd_resp && s1_rd_sel && s1_ends_read &&
      ((s1_payload_reg[`BSR_PH_PSN] == s1_slice[SL_RD_PSN+:`BSR_PSN_W]) || s1_rd_next_reg);
  wire [REC_AW-1:0] s1_rd_rec = s1_rd_next_reg ? next_rd_data : s1_slice[SL_RD_REC+:REC_AW];
  wire [REC_AW-1:0] rec_rd_addr = s1_own_rec ? s1_rec_reg :
      (s1_rd_sel ? s1_rd_rec : s1_slice[SL_HEAD+:REC_AW]);

  bsr_ram_1r1w #(
      .DEPTH(NUM_REC),
      .WIDTH(REC_W)
  ) u_rec_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(take_ap),
      .wr_addr(alloc_rec),
      .wr_data(s_ap_data[`BSR_AP_W-1:REC_LSB]),
      .rd_en(s1_valid_reg),
      .rd_addr(rec_rd_addr),
      .rd_data(rec_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_REC),
      .WIDTH(REC_AW)
  ) u_next_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s2_valid_reg && next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data),
      .rd_en(s1_valid_reg),
      .rd_addr(rec_rd_addr),
      .rd_data(next_rd_data)
  );

  // execute stage: merge the write of the op just ahead
  wire s2_bypass = s2_bypass_reg;
  wire [SLICE_W-1:0] s2_slice = s2_bypass ? s3_slice_reg : s2_slice_reg;
  wire [LIST_W-1:0] s3_list = {
    s3_slice_reg[SL_NONEMPTY], s3_slice_reg[SL_TAIL+:REC_AW], s3_slice_reg[SL_HEAD+:REC_AW]
  };
  wire s2_stale = s2_bypass && (s3_list != s2_list_reg);

  bsr_req_comp_exec #(
      .REC_AW (REC_AW),
      .SLICE_W(SLICE_W)
  ) u_exec (
      .op_kind(s2_kind_reg),
      .op_payload(s2_payload_reg),
      .op_psn_next(s2_psn_next_reg),
      .op_rec(s2_rec_reg),
      .op_mode(s2_mode_reg),
      .op_retired(s2_retired_reg),
      .op_nopin(s2_nopin_reg),
      .op_ssn(s2_ssn_reg),
      .op_ord(s2_ord_reg),
      .slice_cur(s2_slice),
      .stale(s2_stale),
      .rec_word({rec_rd_data, {REC_LSB{1'b0}}}),
      .rec_next(next_rd_data),
      .rec_sel_rd(s2_rd_sel_reg),
      .rec_addr(s2_rec_addr_reg),
      .slice_new(slice_new),
      .next_wr_en(next_wr_en),
      .next_wr_addr(next_wr_addr),
      .next_wr_data(next_wr_data),
      .free_en(exec_free_en),
      .free_rec(exec_free_rec),
      .walk_push(exec_walk_push),
      .walk_mode(exec_walk_mode),
      .walk_rec(exec_walk_rec),
      .walk_retired(exec_walk_retired),
      .walk_nopin(exec_walk_nopin),
      .credit_ssn(exec_credit_ssn),
      .credit_ord(exec_credit_ord),
      .place_push(exec_place_push),
      .place_ring(exec_place_ring),
      .place_restart(exec_place_restart),
      .pin_push(exec_pin_push),
      .rel_push(exec_rel_push),
      .tmr_push(exec_tmr_push),
      .tmr_action(exec_tmr_action),
      .adv_valid(exec_adv_valid),
      .cqe_valid(exec_cqe_valid),
      .status(exec_status),
      .post_valid(exec_post_valid),
      .rewind_post(exec_rewind_post),
      .credit_post(exec_credit_post),
      .rewind_rec(exec_rewind_rec),
      .qperr_valid(exec_qperr_valid),
      .flush_valid(exec_flush_valid),
      .flush_from_msn(exec_flush_from_msn),
      .stat_nak(stat_nak),
      .stat_rnr(stat_rnr),
      .stat_retransmit(stat_rexmit),
      .stat_timeout(stat_tmo)
  );

  // post stage: words for the queues, from registers only
  wire [`BSR_AP_W-1:0] s3_rec_word = {s3_rec_reg, {REC_LSB{1'b0}}};

  bsr_req_comp_post #(
      .REC_AW (REC_AW),
      .SLICE_W(SLICE_W)
  ) u_post (
      .op_qpn(s3_qpn_reg),
      .syndrome(s3_payload_reg[`BSR_PH_SYN]),
      .rec_word(s3_rec_word),
      .slice_new(s3_slice_reg),
      .status(s3_status_reg),
      .rewind_post(s3_rewind_post_reg),
      .credit_post(s3_credit_post_reg),
      .rewind_rec(s3_rewind_rec_reg),
      .credit_ssn(s3_credit_ssn_reg),
      .credit_ord(s3_credit_ord_reg),
      .tmr_action(s3_tmr_action_reg),
      .flush_from_msn(s3_flush_from_msn_reg),
      .adv_item(adv_item),
      .post_item(post_item),
      .cqe_data(cqe_data),
      .tmr_kind(tmr_kind),
      .tmr_code(tmr_code),
      .tmr_gen(tmr_gen),
      .flush_sq_idx(flush_sq_idx)
  );

  // read and atomic placement
  localparam CF_PMTU = COMP_W + 6;
  localparam CF_PD = COMP_W + 26;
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
      .s_job_pd(s3_slice_reg[CF_PD+:`BSR_PD_W]),
      .s_job_pmtu(s3_slice_reg[CF_PMTU+:3]),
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
  wire [`BSR_LI_BODY_W-1:0] adv_body = adv_item[`BSR_LI_BODY];
  wire [`BSR_LI_BODY_W-1:0] post_body = post_item[`BSR_LI_BODY];

  // walk steps come back to the pipeline ahead of new ops
  bsr_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(SIDE_DEPTH)
  ) u_walk_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(walk_post_valid && !walk_direct),
      .s_ready(walk_in_ready),
      .s_data(walk_post_data),
      .m_valid(walk_valid),
      .m_ready(take_walk && walk_valid),
      .m_data(walk_data),
      .count(walk_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(SIDE_DEPTH)
  ) u_pin_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s3_go && pin_push),
      .s_ready(pin_in_ready),
      .s_data(s3_slot_reg),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_HANDLE_W),
      .DEPTH(SIDE_DEPTH)
  ) u_rel_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s3_go && rel_push),
      .s_ready(rel_in_ready),
      .s_data(s3_payload_reg[`BSR_ND_HANDLE]),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_handle),
      .count(rel_count)
  );

  bsr_fifo #(
      .WIDTH(TMR_W),
      .DEPTH(SIDE_DEPTH)
  ) u_tmr_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s3_go && tmr_push),
      .s_ready(tmr_in_ready),
      .s_data({tmr_gen, tmr_code, s3_qpn_reg, tmr_kind}),
      .m_valid(m_tmr_valid),
      .m_ready(m_tmr_ready),
      .m_data({m_tmr_gen, m_tmr_code, m_tmr_qpn, m_tmr_kind}),
      .count(tmr_count)
  );

  // free records, handed out again after the never-used ones run out
  bsr_fifo_ram #(
      .WIDTH(REC_AW),
      .DEPTH(NUM_REC)
  ) u_free_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s3_go && free_en),
      .s_ready(free_in_ready),
      .s_data(s3_free_rec_reg),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data(free_data),
      .count(free_count)
  );

  // The bodies of ADVANCE, CREDIT and REWIND items end at bit 63 and bit 243,
  // so the event queue keeps only those bits to stay within a flop array.
  bsr_req_comp_out #(
      .DEPTH(EV_DEPTH),
      .ADV_BODY_W(ADV_BODY_W),
      .POST_BODY_W(POST_BODY_W)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_ev_valid(s3_go && (adv_valid || cqe_valid || post_valid || qperr_valid || flush_valid)),
      .s_ev_qpn(s3_qpn_reg),
      .s_ev_adv_valid(adv_valid),
      .s_ev_adv_body(adv_valid ? adv_body[ADV_BODY_W-1:0] : {ADV_BODY_W{1'b0}}),
      .s_ev_cqe_valid(cqe_valid),
      .s_ev_cqe(cqe_valid ? cqe_data : {`BSR_CR_W{1'b0}}),
      .s_ev_post_valid(post_valid),
      .s_ev_post_kind(post_item[`BSR_LI_KIND]),
      .s_ev_post_body(post_body[POST_BODY_W-1:0]),
      .s_ev_qperr_valid(qperr_valid),
      .s_ev_flush_valid(flush_valid),
      .s_ev_flush_sq_idx(flush_sq_idx),
      .ev_count(ev_count),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .m_cr_valid(m_cr_valid),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(m_cr_data),
      .m_flush_valid(m_flush_valid),
      .m_flush_ready(m_flush_ready),
      .m_flush_qpn(m_flush_qpn),
      .m_flush_sq_idx(m_flush_sq_idx),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn)
  );

  // The side FIFOs are sized by the admission check, and the free list holds
  // every record, so their input ready is never low when they are pushed. The
  // fill carries the whole context, of which only a few fields are kept.
  wire unused_ok = &{
    1'b0,
    walk_in_ready,
    pin_in_ready,
    rel_in_ready,
    tmr_in_ready,
    free_in_ready,
    free_count,
    s3_payoff,
    s3_payload_reg,
    s3_rec_word,
    adv_item[`BSR_LI_KIND],
    adv_item[`BSR_LI_QPN],
    post_item[`BSR_LI_QPN],
    adv_body[`BSR_LI_BODY_W-1:ADV_BODY_W],
    post_body[`BSR_LI_BODY_W-1:POST_BODY_W],
    s_fill_data,
    1'b0
  };

  // bypass selects, fill and allocation state
  always @(*) begin
    s2_bypass_next = s2_valid_reg && (s2_slot_reg == s1_slot_reg);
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
      cs_reg <= CS_IDLE;
      cs_slot_reg <= {`BSR_SLOT_W{1'b0}};
      turn_reg <= 1'b0;
      fresh_reg <= {FRESH_W{1'b0}};
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s1_fwd1_reg <= 1'b0;
      s1_fwd2_reg <= 1'b0;
      s1_rd_next_reg <= 1'b0;
      s2_bypass_reg <= 1'b0;
      room_out_reg <= 1'b0;
      room_walk_reg <= 1'b0;
      room_job_reg <= 1'b0;
      s1_may_place_reg <= 1'b0;
      s2_may_place_reg <= 1'b0;
      s3_may_place_reg <= 1'b0;
      s1_kind_reg <= OP_ITEM;
      s1_slot_reg <= {`BSR_SLOT_W{1'b0}};
      s1_rec_reg <= {REC_AW{1'b0}};
      s1_mode_reg <= WALK_RETIRE;
      s1_retired_reg <= 1'b0;
      s1_nopin_reg <= 1'b0;
      s2_kind_reg <= OP_ITEM;
      s2_slot_reg <= {`BSR_SLOT_W{1'b0}};
      s2_rec_reg <= {REC_AW{1'b0}};
      s2_mode_reg <= WALK_RETIRE;
      s2_retired_reg <= 1'b0;
      s2_nopin_reg <= 1'b0;
      s2_rd_sel_reg <= 1'b0;
      s2_list_reg <= {LIST_W{1'b0}};
      free_pulse_reg <= 1'b0;
      stat_reg <= 4'd0;
    end else begin
      cs_reg <= cs_next;
      cs_slot_reg <= cs_slot_next;
      turn_reg <= turn_next;
      fresh_reg <= fresh_next;
      s1_valid_reg <= take_any;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s1_fwd1_reg <= s2_valid_reg && (s2_slot_reg == s0_slot);
      s1_fwd2_reg <= s3_valid_reg && (s3_slot_reg == s0_slot);
      s1_rd_next_reg <= s1_moves_rd && (s1_slot_reg == s0_slot);
      s2_bypass_reg <= s2_bypass_next;
      room_out_reg <= room_out_next;
      room_walk_reg <= room_walk_next;
      room_job_reg <= room_job_next;
      s1_may_place_reg <= take_item && comp_may_place;
      s2_may_place_reg <= s1_may_place_reg;
      s3_may_place_reg <= s2_may_place_reg;
      s1_kind_reg <= s0_kind;
      s1_slot_reg <= s0_slot;
      s1_rec_reg <= s0_rec;
      s1_mode_reg <= s0_mode;
      s1_retired_reg <= s0_retired;
      s1_nopin_reg <= s0_nopin;
      s2_kind_reg <= s1_kind_reg;
      s2_slot_reg <= s1_slot_reg;
      s2_rec_reg <= s1_rec_reg;
      s2_mode_reg <= s1_mode_reg;
      s2_retired_reg <= s1_retired_reg;
      s2_nopin_reg <= s1_nopin_reg;
      s2_rd_sel_reg <= s1_rd_sel && !s1_own_rec;
      s2_list_reg <= s1_list;
      free_pulse_reg <= s3_go && free_en;
      stat_reg <= s3_go ? s3_stat_reg : 4'd0;
    end
  end

  // pipeline data
  always @(posedge clk) begin
    s1_qpn_reg <= s0_qpn;
    s1_payload_reg <= s0_payload;
    s2_qpn_reg <= s1_qpn_reg;
    s2_payload_reg <= s1_payload_reg;
    s1_ssn_reg <= s0_ssn;
    s1_ord_reg <= s0_ord;
    s2_ssn_reg <= s1_ssn_reg;
    s2_ord_reg <= s1_ord_reg;
    s2_rec_addr_reg <= rec_rd_addr;
    s2_slice_reg <= s1_slice;
    s2_psn_next_reg <= s1_payload_reg[`BSR_PH_PSN] + 1'b1;
  end

  // post stage data and decisions
  always @(posedge clk) begin
    s3_slot_reg <= s2_slot_reg;
    s3_qpn_reg <= s2_qpn_reg;
    s3_payload_reg <= s2_payload_reg;
    s3_rec_reg <= rec_rd_data;
    s3_slice_reg <= slice_new;
    s3_free_en_reg <= exec_free_en;
    s3_free_rec_reg <= exec_free_rec;
    s3_walk_push_reg <= exec_walk_push;
    s3_walk_mode_reg <= exec_walk_mode;
    s3_walk_rec_reg <= exec_walk_rec;
    s3_walk_retired_reg <= exec_walk_retired;
    s3_walk_nopin_reg <= exec_walk_nopin;
    s3_credit_ssn_reg <= exec_credit_ssn;
    s3_credit_ord_reg <= exec_credit_ord;
    s3_place_push_reg <= exec_place_push;
    s3_place_ring_reg <= exec_place_ring;
    s3_place_restart_reg <= exec_place_restart;
    s3_pin_push_reg <= exec_pin_push;
    s3_rel_push_reg <= exec_rel_push;
    s3_tmr_push_reg <= exec_tmr_push;
    s3_tmr_action_reg <= exec_tmr_action;
    s3_adv_valid_reg <= exec_adv_valid;
    s3_cqe_valid_reg <= exec_cqe_valid;
    s3_status_reg <= exec_status;
    s3_post_valid_reg <= exec_post_valid;
    s3_rewind_post_reg <= exec_rewind_post;
    s3_credit_post_reg <= exec_credit_post;
    s3_rewind_rec_reg <= exec_rewind_rec;
    s3_qperr_valid_reg <= exec_qperr_valid;
    s3_flush_valid_reg <= exec_flush_valid;
    s3_flush_from_msn_reg <= exec_flush_from_msn;
    s3_stat_reg <= {stat_tmo, stat_rexmit, stat_rnr, stat_nak};
    w2_data_reg <= s3_slice_reg;
  end

  assign m_rec_free_valid = free_pulse_reg;
  assign stat_nak_rx = stat_reg[0];
  assign stat_retransmit = stat_reg[2];
  assign stat_rnr_rx = stat_reg[1];
  assign stat_timeout = stat_reg[3];

endmodule
