// Responder receive job queue and memory checks

`include "bsr_defs.vh"

module bsr_resp_rx_jobs #(
    parameter JOB_DEPTH  = 8,
    parameter POST_DEPTH = 4,
    parameter NUM_JOBS   = 64,
    parameter IN_FLIGHT  = 3,
    parameter POST_W     = `BSR_RX_JOB_W + $clog2(NUM_JOBS) + `BSR_RX_POST_TAIL_W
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
    input wire [`BSR_RX_TAG_W-1:0] s_mres_tag,

    // checked jobs to the post stage
    output wire post_valid,
    input wire post_ready,
    output wire [POST_W-1:0] post_data,
    input wire done_valid,
    input wire [$clog2(NUM_JOBS)-1:0] done_index
);

  localparam [2:0] JOB_SEND = 3'd1;
  localparam [2:0] JOB_WRITE = 3'd2;

  localparam INDEX_W = $clog2(NUM_JOBS);
  localparam LEN_W = `BSR_LEN_W;
  localparam PKT_W = `BSR_PKTLEN_W;
  localparam [PKT_W-1:0] PAGE_BYTES = 13'd4096;
  localparam HEAD_W = 3 + 1 + `BSR_ADDR_W + LEN_W + PKT_W + `BSR_BUF_AW;
  localparam ISSUE_W = HEAD_W + `BSR_QPN_W + `BSR_KEY_W + `BSR_PD_W + `BSR_ACC_W + LEN_W;
  localparam JOB_W = `BSR_RX_JOB_W;

  // job queue
  wire [JOB_W-1:0] job_in = {
    s_job_kind,
    s_job_place,
    s_job_va_base,
    s_job_va_offset,
    s_job_paylen,
    s_job_payoff,
    s_job_qpn,
    s_job_key,
    s_job_pd,
    s_job_access,
    s_job_check_len,
    s_job_slot,
    s_job_pin,
    s_job_handle_valid,
    s_job_handle,
    s_job_resp,
    s_job_psn,
    s_job_msn,
    s_job_msn_prev,
    s_job_syn,
    s_job_ack_now,
    s_job_err,
    s_job_fail_syn,
    s_job_fail_status,
    s_job_cqe,
    s_job_wqe_bound,
    s_job_cq_opcode,
    s_job_cq_status,
    s_job_cq_flags,
    s_job_cq_wr_id,
    s_job_cq_byte_len,
    s_job_cq_wqe_idx,
    s_job_cq_cqn,
    s_job_imm,
    s_job_opcode,
    s_job_swap,
    s_job_cmp
  };

  wire queue_valid;
  wire queue_ready;
  wire [JOB_W-1:0] queue_job;
  wire [$clog2(JOB_DEPTH+1)-1:0] queue_count;

  // The job word is wide, so the queue sits in a RAM.
  bsr_fifo_ram #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_job_valid),
      .s_ready(),
      .s_data(job_in),
      .m_valid(queue_valid),
      .m_ready(queue_ready),
      .m_data(queue_job),
      .count(queue_count)
  );

  assign room = queue_count <= JOB_DEPTH - IN_FLIGHT;

  // job index allocation
  reg [NUM_JOBS-1:0] busy_reg;
  reg [INDEX_W-1:0] free_index;
  reg free_found;
  integer i;

  always @(*) begin
    free_index = {INDEX_W{1'b0}};
    free_found = 1'b0;
    for (i = NUM_JOBS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        free_index = i[INDEX_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // issue stage: fields of the queue head
  wire [2:0] q_kind;
  wire q_place;
  wire [`BSR_ADDR_W-1:0] q_va_base;
  wire [LEN_W-1:0] q_va_offset;
  wire [PKT_W-1:0] q_paylen;
  wire [`BSR_BUF_AW-1:0] q_payoff;
  wire [`BSR_QPN_W-1:0] q_qpn;
  wire [`BSR_KEY_W-1:0] q_key;
  wire [`BSR_PD_W-1:0] q_pd;
  wire [`BSR_ACC_W-1:0] q_access;
  wire [LEN_W-1:0] q_check_len;

  assign {q_kind, q_place, q_va_base, q_va_offset, q_paylen, q_payoff, q_qpn, q_key, q_pd,
          q_access, q_check_len} = queue_job[JOB_W-1-:ISSUE_W];

  // split the packet at the 4 KB boundary of its address
  wire q_data = (q_kind == JOB_SEND || q_kind == JOB_WRITE) && q_place;
  wire q_check = q_place;
  wire [11:0] q_va_low = q_va_base[11:0] + q_va_offset[11:0];
  wire [PKT_W-1:0] q_to_boundary = PAGE_BYTES - {1'b0, q_va_low};
  wire q_two = q_data && q_paylen > q_to_boundary;
  wire [PKT_W-1:0] q_chunk0 = q_two ? q_to_boundary : q_paylen;

  reg iss_valid_reg;
  reg iss_phase_reg;
  reg iss_two_reg;
  reg iss_check_reg;
  reg [INDEX_W-1:0] iss_index_reg;
  reg [`BSR_QPN_W-1:0] iss_qpn_reg;
  reg [`BSR_KEY_W-1:0] iss_key_reg;
  reg [`BSR_PD_W-1:0] iss_pd_reg;
  reg [`BSR_ACC_W-1:0] iss_access_reg;
  reg [`BSR_ADDR_W-1:0] iss_va_reg;
  reg [LEN_W-1:0] iss_len_reg;
  reg [PKT_W-1:0] iss_chunk1_reg;
  reg [`BSR_ADDR_W-1:0] iss_va1_reg;

  wire iss_done = iss_valid_reg && m_mchk_ready && (iss_phase_reg || !iss_two_reg);
  assign queue_ready = queue_valid && free_found && (!iss_valid_reg || iss_done);

  always @(posedge clk) begin
    if (rst) begin
      iss_valid_reg <= 1'b0;
      iss_phase_reg <= 1'b0;
    end else if (queue_ready) begin
      iss_valid_reg <= 1'b1;
      iss_phase_reg <= 1'b0;
    end else if (iss_done) begin
      iss_valid_reg <= 1'b0;
    end else if (iss_valid_reg && m_mchk_ready) begin
      iss_phase_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (queue_ready) begin
      iss_two_reg <= q_two;
      iss_check_reg <= q_check;
      iss_index_reg <= free_index;
      iss_qpn_reg <= q_qpn;
      iss_key_reg <= q_key;
      iss_pd_reg <= q_pd;
      iss_access_reg <= q_access;
      iss_va_reg <= q_va_base + {{(`BSR_ADDR_W - LEN_W) {1'b0}}, q_va_offset};
      iss_len_reg <= q_check_len;
      iss_chunk1_reg <= q_paylen - q_chunk0;
    end
    if (iss_valid_reg && !iss_phase_reg) begin
      iss_va1_reg <= {iss_va_reg[`BSR_ADDR_W-1:12] + 1'b1, 12'd0};
    end
  end

  // the second chunk checks only its own range and translation
  assign m_mchk_valid = iss_valid_reg;
  assign m_mchk_key = iss_check_reg ? iss_key_reg : {`BSR_KEY_W{1'b0}};
  assign m_mchk_pd = iss_pd_reg;
  assign m_mchk_access = iss_check_reg ? iss_access_reg : {`BSR_ACC_W{1'b0}};
  assign m_mchk_va = !iss_check_reg ? {`BSR_ADDR_W{1'b0}} : iss_phase_reg ? iss_va1_reg : iss_va_reg;
  assign m_mchk_len = !iss_check_reg ? {LEN_W{1'b0}} :
      iss_phase_reg ? {{(LEN_W - PKT_W) {1'b0}}, iss_chunk1_reg} : iss_len_reg;
  assign m_mchk_qpn = iss_qpn_reg;
  assign m_mchk_tag = {iss_phase_reg, iss_two_reg, {(6 - INDEX_W) {1'b0}}, iss_index_reg};

  // job table
  wire [JOB_W-1:0] table_job;

  bsr_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH(JOB_W)
  ) u_job_table (
      .clk(clk),
      .rst(rst),
      .wr_en(queue_ready),
      .wr_addr(free_index),
      .wr_data(queue_job),
      .rd_en(s_mres_valid && s_mres_ready),
      .rd_addr(s_mres_tag[INDEX_W-1:0]),
      .rd_data(table_job)
  );

  // result stage 1: table read in flight
  wire post_room;
  reg r1_valid_reg;
  reg [7:0] r1_tag_reg;
  reg [`BSR_MCHK_W-1:0] r1_status_reg;
  reg [`BSR_ADDR_W-1:0] r1_iova_reg;
  reg [21:0] r1_page_left_reg;

  assign s_mres_ready = post_room && !rst;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= s_mres_valid && s_mres_ready;
    end
  end

  always @(posedge clk) begin
    if (s_mres_valid && s_mres_ready) begin
      r1_tag_reg <= s_mres_tag;
      r1_status_reg <= s_mres_status;
      r1_iova_reg <= s_mres_iova;
      r1_page_left_reg <= s_mres_page_left;
    end
  end

  // result stage 1: work out the chunk
  wire [2:0] t_kind;
  wire t_place;
  wire [`BSR_ADDR_W-1:0] t_va_base;
  wire [LEN_W-1:0] t_va_offset;
  wire [PKT_W-1:0] t_paylen;
  wire [`BSR_BUF_AW-1:0] t_payoff;

  assign {t_kind, t_place, t_va_base, t_va_offset, t_paylen, t_payoff} = table_job[JOB_W-1-:HEAD_W];

  wire r1_phase = r1_tag_reg[7];
  wire r1_two = r1_tag_reg[6];
  wire r1_last = r1_phase || !r1_two;
  wire t_data = (t_kind == JOB_SEND || t_kind == JOB_WRITE) && t_place;
  wire [11:0] t_va_low = t_va_base[11:0] + t_va_offset[11:0];
  wire [PKT_W-1:0] t_to_boundary = PAGE_BYTES - {1'b0, t_va_low};
  wire [PKT_W-1:0] t_chunk0 = r1_two ? t_to_boundary : t_paylen;
  wire [PKT_W-1:0] r1_chunk = r1_phase ? t_paylen - t_chunk0 : t_chunk0;
  wire [`BSR_BUF_AW-1:0] r1_ring = r1_phase ? t_payoff + {{(`BSR_BUF_AW - PKT_W) {1'b0}}, t_chunk0} :
      t_payoff;

  // split the chunk at a page or 4 KB boundary of its translation
  wire [PKT_W-1:0] r1_iova_room = PAGE_BYTES - {1'b0, r1_iova_reg[11:0]};
  wire [21:0] r1_chunk_wide = {{(22 - PKT_W) {1'b0}}, r1_chunk};
  wire [PKT_W-1:0] r1_page_room = (r1_page_left_reg < r1_chunk_wide) ?
      r1_page_left_reg[PKT_W-1:0] : r1_chunk;
  wire [PKT_W-1:0] r1_piece0 = (r1_iova_room < r1_page_room) ? r1_iova_room : r1_page_room;
  wire [PKT_W-1:0] r1_piece1 = r1_chunk - r1_piece0;
  wire [1:0] r1_pieces = !t_data || r1_chunk == {PKT_W{1'b0}} ? 2'd0 :
      (r1_piece1 == {PKT_W{1'b0}}) ? 2'd1 : 2'd2;

  // post queue
  wire [$clog2(POST_DEPTH+1)-1:0] post_count;

  bsr_fifo #(
      .WIDTH(POST_W),
      .DEPTH(POST_DEPTH)
  ) u_post_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(r1_valid_reg),
      .s_ready(),
      .s_data({
        table_job,
        r1_tag_reg[INDEX_W-1:0],
        r1_phase,
        r1_two,
        r1_last,
        r1_status_reg,
        r1_iova_reg,
        r1_pieces,
        r1_piece0,
        r1_piece1,
        r1_ring
      }),
      .m_valid(post_valid),
      .m_ready(post_ready),
      .m_data(post_data),
      .count(post_count)
  );

  assign post_room = post_count <= POST_DEPTH - 2;

  // free the job index after its last chunk
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {NUM_JOBS{1'b0}};
    end else begin
      if (queue_ready) begin
        busy_reg[free_index] <= 1'b1;
      end
      if (done_valid) begin
        busy_reg[done_index] <= 1'b0;
      end
    end
  end

endmodule
