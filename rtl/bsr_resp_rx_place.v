// Responder receive checks, placement and completion

`include "bsr_defs.vh"

module bsr_resp_rx_place #(
    parameter JOB_DEPTH  = 8,
    parameter POST_DEPTH = 4,
    parameter CR_DEPTH   = 512,
    parameter NUM_JOBS   = 64,
    parameter IN_FLIGHT  = 3,
    parameter NUM_SLOTS  = `BSR_NUM_SLOTS
) (
    input wire clk,
    input wire rst,

    // job from the execute stage
    input wire s_job_valid,
    input wire [`BSR_RX_KIND_W-1:0] s_job_kind,
    input wire [`BSR_SLOT_W-1:0] s_job_slot,
    input wire [`BSR_QPN_W-1:0] s_job_qpn,
    input wire s_job_pin,
    input wire s_job_handle_valid,
    input wire [`BSR_HANDLE_W-1:0] s_job_handle,
    input wire s_job_place,
    input wire [`BSR_KEY_W-1:0] s_job_key,
    input wire [`BSR_PD_W-1:0] s_job_pd,
    input wire [`BSR_ACC_W-1:0] s_job_access,
    input wire [`BSR_ADDR_W-1:0] s_job_va_base,
    input wire [`BSR_LEN_W-1:0] s_job_va_offset,
    input wire [`BSR_LEN_W-1:0] s_job_check_len,
    input wire [`BSR_PKTLEN_W-1:0] s_job_paylen,
    input wire [`BSR_BUF_AW-1:0] s_job_payoff,
    input wire [`BSR_RX_RESP_W-1:0] s_job_resp,
    input wire [`BSR_PSN_W-1:0] s_job_psn,
    input wire [`BSR_MSN_W-1:0] s_job_msn,
    input wire [`BSR_MSN_W-1:0] s_job_msn_prev,
    input wire [`BSR_RX_SYN_W-1:0] s_job_syn,
    input wire s_job_ack_now,
    input wire s_job_err,
    input wire [`BSR_RX_SYN_W-1:0] s_job_fail_syn,
    input wire [`BSR_RX_CQ_FIELD_W-1:0] s_job_fail_status,
    input wire s_job_cqe,
    input wire s_job_wqe_bound,
    input wire [`BSR_RX_CQ_FIELD_W-1:0] s_job_cq_opcode,
    input wire [`BSR_RX_CQ_FIELD_W-1:0] s_job_cq_status,
    input wire [`BSR_RX_CQ_FIELD_W-1:0] s_job_cq_flags,
    input wire [`BSR_RX_WRID_W-1:0] s_job_cq_wr_id,
    input wire [`BSR_LEN_W-1:0] s_job_cq_byte_len,
    input wire [`BSR_IDX_W-1:0] s_job_cq_wqe_idx,
    input wire [`BSR_CQN_W-1:0] s_job_cq_cqn,
    input wire [`BSR_RX_IMM_W-1:0] s_job_imm,
    input wire [`BSR_RX_OPCODE_W-1:0] s_job_opcode,
    input wire [`BSR_RX_ATOMIC_W-1:0] s_job_swap,
    input wire [`BSR_RX_ATOMIC_W-1:0] s_job_cmp,
    output wire room,

    // memory checks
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
    output wire wnote_valid,
    output wire [`BSR_WSEQ_W-1:0] wnote_seq,
    output wire [`BSR_SLOT_W-1:0] wnote_slot,
    output wire [`BSR_PSN_W-1:0] wnote_psn,
    output wire [`BSR_MSN_W-1:0] wnote_msn,

    // receive completions
    output wire m_cr_valid,
    input wire m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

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

    // receive handle and pin release
    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,
    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // error fence
    input wire fill_write,
    input wire [`BSR_SLOT_W-1:0] fill_slot,
    output wire post_fence_set,
    output wire [`BSR_SLOT_W-1:0] post_fence_slot,
    output wire stat_nak_err
);

  localparam [1:0] RESP_NONE = 2'd0;
  localparam [1:0] RESP_ACK = 2'd1;
  localparam [1:0] RESP_NAK = 2'd2;
  localparam [1:0] RK_ACK = 2'd0;
  localparam [1:0] RK_NAK = 2'd1;
  localparam [1:0] RK_JOB = 2'd2;
  localparam [1:0] RK_DUP = 2'd3;
  localparam [2:0] JOB_DUP = 3'd5;
  localparam [2:0] JOB_RANGE = 3'd6;

  // completion flag that asks for the QP error transition without a CQE
  localparam CR_FLAG_NO_CQE = 7;

  localparam INDEX_W = $clog2(NUM_JOBS);
  localparam LEN_W = `BSR_LEN_W;
  localparam PKT_W = `BSR_PKTLEN_W;
  localparam JOB_W = `BSR_RX_JOB_W;

  // job queue, memory checks and job table
  localparam POST_W = JOB_W + INDEX_W + `BSR_RX_POST_TAIL_W;
  wire post_valid;
  wire post_ready;
  wire [POST_W-1:0] post_data;
  wire [INDEX_W-1:0] p_job_index;
  wire p_finish;
  wire p_last;

  bsr_resp_rx_jobs #(
      .JOB_DEPTH(JOB_DEPTH),
      .POST_DEPTH(POST_DEPTH),
      .NUM_JOBS(NUM_JOBS),
      .IN_FLIGHT(IN_FLIGHT),
      .POST_W(POST_W)
  ) u_jobs (
      .clk(clk),
      .rst(rst),
      .s_job_valid(s_job_valid),
      .s_job_kind(s_job_kind),
      .s_job_slot(s_job_slot),
      .s_job_qpn(s_job_qpn),
      .s_job_pin(s_job_pin),
      .s_job_handle_valid(s_job_handle_valid),
      .s_job_handle(s_job_handle),
      .s_job_place(s_job_place),
      .s_job_key(s_job_key),
      .s_job_pd(s_job_pd),
      .s_job_access(s_job_access),
      .s_job_va_base(s_job_va_base),
      .s_job_va_offset(s_job_va_offset),
      .s_job_check_len(s_job_check_len),
      .s_job_paylen(s_job_paylen),
      .s_job_payoff(s_job_payoff),
      .s_job_resp(s_job_resp),
      .s_job_psn(s_job_psn),
      .s_job_msn(s_job_msn),
      .s_job_msn_prev(s_job_msn_prev),
      .s_job_syn(s_job_syn),
      .s_job_ack_now(s_job_ack_now),
      .s_job_err(s_job_err),
      .s_job_fail_syn(s_job_fail_syn),
      .s_job_fail_status(s_job_fail_status),
      .s_job_cqe(s_job_cqe),
      .s_job_wqe_bound(s_job_wqe_bound),
      .s_job_cq_opcode(s_job_cq_opcode),
      .s_job_cq_status(s_job_cq_status),
      .s_job_cq_flags(s_job_cq_flags),
      .s_job_cq_wr_id(s_job_cq_wr_id),
      .s_job_cq_byte_len(s_job_cq_byte_len),
      .s_job_cq_wqe_idx(s_job_cq_wqe_idx),
      .s_job_cq_cqn(s_job_cq_cqn),
      .s_job_imm(s_job_imm),
      .s_job_opcode(s_job_opcode),
      .s_job_swap(s_job_swap),
      .s_job_cmp(s_job_cmp),
      .room(room),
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
      .s_mres_tag(s_mres_tag),
      .post_valid(post_valid),
      .post_ready(post_ready),
      .post_data(post_data),
      .done_valid(p_finish && p_last),
      .done_index(p_job_index)
  );

  // post stage fields
  wire [2:0] p_kind;
  wire [`BSR_SLOT_W-1:0] p_slot;
  wire [`BSR_QPN_W-1:0] p_qpn;
  wire p_pin;
  wire p_handle_valid;
  wire [`BSR_HANDLE_W-1:0] p_handle;
  wire p_place;
  wire [`BSR_KEY_W-1:0] p_key;
  wire [`BSR_PD_W-1:0] p_pd;
  wire [`BSR_ACC_W-1:0] p_access;
  wire [`BSR_ADDR_W-1:0] p_va_base;
  wire [LEN_W-1:0] p_va_offset;
  wire [LEN_W-1:0] p_check_len;
  wire [PKT_W-1:0] p_paylen;
  wire [`BSR_BUF_AW-1:0] p_payoff;
  wire [1:0] p_resp;
  wire [`BSR_PSN_W-1:0] p_psn;
  wire [`BSR_MSN_W-1:0] p_msn;
  wire [`BSR_MSN_W-1:0] p_msn_prev;
  wire [7:0] p_syn;
  wire p_ack_now;
  wire p_err;
  wire [7:0] p_fail_syn;
  wire [7:0] p_fail_status;
  wire p_cqe;
  wire p_wqe_bound;
  wire [7:0] p_cq_opcode;
  wire [7:0] p_cq_status;
  wire [7:0] p_cq_flags;
  wire [63:0] p_cq_wr_id;
  wire [LEN_W-1:0] p_cq_byte_len;
  wire [`BSR_IDX_W-1:0] p_cq_wqe_idx;
  wire [`BSR_CQN_W-1:0] p_cq_cqn;
  wire [31:0] p_imm;
  wire [7:0] p_opcode;
  wire [63:0] p_swap;
  wire [63:0] p_cmp;
  wire p_phase;
  wire p_two;
  wire [`BSR_MCHK_W-1:0] p_status;
  wire [`BSR_ADDR_W-1:0] p_iova;
  wire [1:0] p_pieces;
  wire [PKT_W-1:0] p_piece0;
  wire [PKT_W-1:0] p_piece1;
  wire [`BSR_BUF_AW-1:0] p_ring;

  assign {p_kind, p_place, p_va_base, p_va_offset, p_paylen, p_payoff, p_qpn, p_key, p_pd,
          p_access, p_check_len, p_slot, p_pin, p_handle_valid, p_handle, p_resp, p_psn, p_msn,
          p_msn_prev, p_syn, p_ack_now, p_err, p_fail_syn, p_fail_status, p_cqe, p_wqe_bound,
          p_cq_opcode, p_cq_status, p_cq_flags, p_cq_wr_id, p_cq_byte_len, p_cq_wqe_idx, p_cq_cqn,
          p_imm, p_opcode, p_swap, p_cmp, p_job_index, p_phase, p_two, p_last, p_status, p_iova,
          p_pieces, p_piece0, p_piece1, p_ring} = post_data;

  // error fence seen by the post stage
  reg [NUM_SLOTS-1:0] fence_reg;
  wire p_fenced = fence_reg[p_slot];
  wire p_fail = p_err || p_status != `BSR_MCHK_OK;

  // piece issue
  reg [1:0] issued_reg;
  reg [`BSR_ADDR_W-1:0] piece1_addr_reg;

  wire [1:0] pieces_left = (post_valid && !p_fenced && !p_fail) ? p_pieces - issued_reg : 2'd0;
  wire p_write = pieces_left != 2'd0;
  wire piece_second = issued_reg != 2'd0;
  wire p_final_piece = pieces_left == 2'd1;
  wire wr_fire = p_write && m_wr_req_ready;
  wire writes_done = pieces_left == 2'd0 || (pieces_left == 2'd1 && m_wr_req_ready);

  assign m_wr_req_valid = p_write;
  assign m_wr_req_addr = piece_second ? piece1_addr_reg : p_iova;
  assign m_wr_req_len = piece_second ? p_piece1 : p_piece0;
  assign m_wr_req_src = 1'b1;
  assign m_wr_req_data = {`BSR_DATA_W{1'b0}};
  assign m_wr_req_ring = piece_second ? p_ring + {{(`BSR_BUF_AW - PKT_W) {1'b0}}, p_piece0} : p_ring;
  assign m_wr_req_handle = p_handle;
  assign m_wr_req_release = p_final_piece && p_last;
  assign m_wr_req_tag = {{(8 - INDEX_W) {1'b0}}, p_job_index};

  assign wnote_valid = wr_fire;
  assign wnote_seq = s_wr_next_seq;
  assign wnote_slot = p_slot;
  assign wnote_psn = p_psn;
  assign wnote_msn = p_msn_prev;

  // output queues
  wire cr_room;
  wire rsp_room;
  wire rel_room;
  wire pin_room;

  // decide what the entry produces
  wire p_first = !p_phase;
  wire p_error = !p_fenced && p_fail;
  wire need_rsp = !p_fenced && (p_error || (p_last && p_resp != RESP_NONE));
  wire p_range = p_kind == JOB_RANGE;
  wire need_cr = p_range || (!p_fenced && (p_error || (p_last && p_cqe)));
  wire job_had_data = p_pieces != 2'd0 || p_two;
  wire need_rel = p_handle_valid && ((p_fenced && p_first) || p_error ||
      (!p_fenced && p_last && !job_had_data));
  wire need_pin = p_pin && ((p_fenced && p_first) || (!p_error && !p_fenced && p_last &&
      p_resp == RESP_NONE));
  wire outputs_ready = (!need_rsp || rsp_room) && (!need_cr || cr_room) &&
      (!need_rel || rel_room) && (!need_pin || pin_room);
  assign p_finish   = post_valid && outputs_ready && writes_done;

  assign post_ready = p_finish;

  always @(posedge clk) begin
    if (rst) begin
      issued_reg <= 2'd0;
    end else if (p_finish) begin
      issued_reg <= 2'd0;
    end else if (wr_fire) begin
      issued_reg <= issued_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_fire && !piece_second) begin
      piece1_addr_reg <= p_iova + {{(`BSR_ADDR_W - PKT_W) {1'b0}}, p_piece0};
    end
  end

  // wait for every write issued so far, including one accepted now
  wire [`BSR_WSEQ_W-1:0] wait_seq = wr_fire ? s_wr_next_seq : s_wr_next_seq - 1'b1;

  // response to the response side
  wire [1:0] rsp_kind = p_error ? RK_NAK : (p_resp == RESP_ACK) ? RK_ACK :
      (p_resp == RESP_NAK) ? RK_NAK : (p_kind == JOB_DUP) ? RK_DUP : RK_JOB;
  wire [7:0] rsp_syn = !p_error ? p_syn : p_err ? p_syn : p_fail_syn;
  wire [`BSR_MSN_W-1:0] rsp_msn = p_error ? p_msn_prev : p_msn;
  localparam RSP_W = 2 + `BSR_SLOT_W + `BSR_QPN_W + 1 + `BSR_PSN_W + `BSR_MSN_W + 8 + 1 +
      `BSR_WSEQ_W + 8 + `BSR_ADDR_W + `BSR_KEY_W + LEN_W + 64 + 64;
  wire [RSP_W-1:0] rsp_out;
  wire [7:0] rsp_opcode = p_opcode;

  bsr_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(4)
  ) u_rsp_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(p_finish && need_rsp),
      .s_ready(rsp_room),
      .s_data({
        rsp_kind,
        p_slot,
        p_qpn,
        p_pin,
        p_psn,
        rsp_msn,
        rsp_syn,
        p_ack_now,
        wait_seq,
        rsp_opcode,
        p_va_base,
        p_key,
        p_check_len,
        p_swap,
        p_cmp
      }),
      .m_valid(m_rsp_valid),
      .m_ready(m_rsp_ready),
      .m_data(rsp_out),
      .count()
  );

  assign {m_rsp_kind, m_rsp_slot, m_rsp_qpn, m_rsp_pin, m_rsp_psn, m_rsp_msn, m_rsp_syn,
          m_rsp_ack_now, m_rsp_wait_seq, m_rsp_opcode, m_rsp_va, m_rsp_rkey, m_rsp_len, m_rsp_swap,
          m_rsp_cmp} = rsp_out;

  // receive completion, or a request with no WQE behind it
  wire [7:0] cr_status = !p_error ? `BSR_ST_SUCCESS : p_err ? p_cq_status : p_fail_status;
  wire [7:0] cr_flags = !p_wqe_bound ? (p_cq_flags | (8'd1 << CR_FLAG_NO_CQE)) : p_cq_flags;
  wire [`BSR_CR_W-1:0] cr_word;
  reg [`BSR_CR_W-1:0] range_word;
  wire [`BSR_CR_W-1:0] cr_in = p_range ? range_word : cr_word;

  // A fault that fenced the slot after the flush passed the execute stage has already
  // completed the bound WQE, so the range drops it here.
  always @(*) begin
    range_word = {`BSR_CR_W{1'b0}};
    range_word[`BSR_RR_CQN] = p_cq_cqn;
    range_word[`BSR_RR_BASE] = p_va_base;
    range_word[`BSR_RR_BOUND_WR_ID] = p_cq_wr_id;
    range_word[`BSR_RR_QPN] = p_qpn;
    range_word[`BSR_RR_BOUND_IDX] = p_cq_wqe_idx;
    range_word[`BSR_RR_LOG] = p_cq_opcode[4:0];
    range_word[`BSR_RR_SRQ] = p_cq_opcode[5];
    range_word[`BSR_RR_BOUND] = p_cq_opcode[6] && !p_fenced;
    range_word[`BSR_RR_FIRST] = p_cq_byte_len[15:0];
    range_word[`BSR_RR_END] = p_cq_byte_len[31:16];
    range_word[`BSR_RR_SLOT] = p_slot;
    range_word[`BSR_CR_FLAGS] = 8'd1 << `BSR_CR_FLAG_RANGE;
  end

  assign cr_word[`BSR_CR_CQN] = p_cq_cqn;
  assign cr_word[`BSR_CR_WR_ID] = p_cq_wr_id;
  assign cr_word[`BSR_CR_BYTE_LEN] = p_cq_byte_len;
  assign cr_word[`BSR_CR_IMM] = p_imm;
  assign cr_word[`BSR_CR_QPN] = {{(`BSR_WIRE_QPN_W - `BSR_QPN_W) {1'b0}}, p_qpn};
  assign cr_word[`BSR_CR_OPCODE] = p_cq_opcode;
  assign cr_word[`BSR_CR_STATUS] = cr_status;
  assign cr_word[`BSR_CR_FLAGS] = cr_flags;
  assign cr_word[`BSR_CR_WQE_IDX] = p_cq_wqe_idx;
  assign cr_word[`BSR_CR_WAIT_EN] = 1'b1;
  assign cr_word[`BSR_CR_WAIT_SEQ] = wait_seq;
  assign cr_word[`BSR_CR_SLOT] = p_slot;

  // Hold a host write latency of completions here, because the completion
  // engine keeps each one until its write is done and has room for four.
  bsr_fifo_ram #(
      .WIDTH(`BSR_CR_W),
      .DEPTH(CR_DEPTH)
  ) u_cr_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(p_finish && need_cr),
      .s_ready(cr_room),
      .s_data(cr_in),
      .m_valid(m_cr_valid),
      .m_ready(m_cr_ready),
      .m_data(m_cr_data),
      .count()
  );

  bsr_fifo #(
      .WIDTH(`BSR_HANDLE_W),
      .DEPTH(4)
  ) u_rel_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(p_finish && need_rel),
      .s_ready(rel_room),
      .s_data(p_handle),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_handle),
      .count()
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(4)
  ) u_pin_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(p_finish && need_pin),
      .s_ready(pin_room),
      .s_data(p_slot),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count()
  );

  // set the fence at an error, clear it at a fill
  assign post_fence_set = p_finish && p_error;
  assign post_fence_slot = p_slot;
  assign stat_nak_err = p_finish && p_error && !p_err;

  always @(posedge clk) begin
    if (rst) begin
      fence_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (post_fence_set) begin
        fence_reg[p_slot] <= 1'b1;
      end
      if (fill_write) begin
        fence_reg[fill_slot] <= 1'b0;
      end
    end
  end

endmodule
