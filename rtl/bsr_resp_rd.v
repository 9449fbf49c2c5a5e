// Responder response ordering and ACK coalescing

`include "bsr_defs.vh"

module bsr_resp_rd #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter SEQ_TABLE_LOG2 = `BSR_WR_WIN_LOG2,
    parameter NUM_JOBS = 32
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_RRD_COALESCE_W-1:0] cfg_ack_coalesce,
    input wire [`BSR_ADDR_W-1:0] cfg_resp_base,

    // responses from the receive side
    input wire s_rsp_valid,
    output wire s_rsp_ready,
    input wire [`BSR_RRD_KIND_W-1:0] s_rsp_kind,
    input wire [`BSR_SLOT_W-1:0] s_rsp_slot,
    input wire [`BSR_QPN_W-1:0] s_rsp_qpn,
    input wire s_rsp_pin,
    input wire [`BSR_PSN_W-1:0] s_rsp_psn,
    input wire [`BSR_MSN_W-1:0] s_rsp_msn,
    input wire [`BSR_RRD_SYN_W-1:0] s_rsp_syn,
    input wire s_rsp_ack_now,
    input wire [`BSR_WSEQ_W-1:0] s_rsp_wait_seq,
    input wire [`BSR_RRD_OPCODE_W-1:0] s_rsp_opcode,
    input wire [`BSR_ADDR_W-1:0] s_rsp_va,
    input wire [`BSR_KEY_W-1:0] s_rsp_rkey,
    input wire [`BSR_LEN_W-1:0] s_rsp_len,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_rsp_swap,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_rsp_cmp,

    // placement write numbers and errors
    input wire s_wnote_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wnote_seq,
    input wire [`BSR_SLOT_W-1:0] s_wnote_slot,
    input wire [`BSR_PSN_W-1:0] s_wnote_psn,
    input wire [`BSR_MSN_W-1:0] s_wnote_msn,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,
    input wire [`BSR_DMA_TAG_W-1:0] s_wr_err_tag,
    output wire m_perr_valid,
    output wire [`BSR_SLOT_W-1:0] m_perr_slot,
    output wire [`BSR_WSEQ_W-1:0] m_perr_seq,

    // slice fill and writeback
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,
    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [8*`BSR_SLICE_RSP_BYTES-1:0] s_wb_data,

    // responder translation
    output wire m_mchk_valid,
    input wire m_mchk_ready,
    output wire [`BSR_KEY_W-1:0] m_mchk_key,
    output wire [`BSR_PD_W-1:0] m_mchk_pd,
    output wire [`BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [`BSR_LEN_W-1:0] m_mchk_len,
    output wire [`BSR_QPN_W-1:0] m_mchk_qpn,
    output wire [`BSR_RRD_TAG_W-1:0] m_mchk_tag,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RRD_PAGE_W-1:0] s_mres_page_left,
    input wire [`BSR_RRD_TAG_W-1:0] s_mres_tag,

    // host reads: payload, and ring and atomic
    output wire m_pay_rd_req_valid,
    input wire m_pay_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_pay_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_pay_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_pay_rd_req_tag,
    output wire m_ring_rd_req_valid,
    input wire m_ring_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_ring_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_ring_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_ring_rd_req_tag,
    input wire s_pay_rd_valid,
    input wire s_ring_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // host writes: ring entries and atomic results
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,
    input wire s_ring_wr_err_valid,
    output wire s_ring_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_ring_wr_err_seq,
    input wire [`BSR_DMA_TAG_W-1:0] s_ring_wr_err_tag,

    // transmit descriptors and payload buffer
    output wire m_td_valid,
    input wire m_td_ready,
    output wire [`BSR_TD_W-1:0] m_td_data,
    input wire s_txbuf_rd_valid,
    input wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [`BSR_DATA_W-1:0] m_txbuf_rd_data,
    input wire s_td_done,

    // pin release
    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // QP errors
    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn,

    // statistics
    output wire stat_nak_seq,
    output wire stat_rnr,
    output wire stat_nak_err
);

  localparam SLICE_W = 8 * `BSR_SLICE_RSP_BYTES;
  localparam SLOT_W = `BSR_SLOT_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam MSN_W = `BSR_MSN_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam OUT_DEPTH = 4;
  localparam IN_FLIGHT = 3;
  localparam JOB_W = $clog2(NUM_JOBS);
  localparam QUEUE_W = 64;
  localparam YIELD_W = 4;
  localparam WORD_W = SLICE_W + QUEUE_W;
  localparam CFG_W = `BSR_PD_W + 3 + 5;

  // event kinds
  localparam [1:0] EV_RSP = 2'd0;
  localparam [1:0] EV_LEAVE = 2'd1;
  localparam [1:0] EV_ERR = 2'd2;
  localparam [1:0] EV_END = 2'd3;

  // write number to slot and request table
  wire [SLOT_W-1:0] err_slot;
  wire [PSN_W-1:0] err_psn;
  wire [MSN_W-1:0] err_msn;
  reg err_pend_reg;
  wire err_take;

  bsr_ram_1r1w #(
      .DEPTH(1 << SEQ_TABLE_LOG2),
      .WIDTH(SLOT_W + PSN_W + MSN_W)
  ) u_seq_table (
      .clk(clk),
      .rst(rst),
      .wr_en(s_wnote_valid),
      .wr_addr(s_wnote_seq[SEQ_TABLE_LOG2-1:0]),
      .wr_data({s_wnote_slot, s_wnote_psn, s_wnote_msn}),
      .rd_en(s_wr_err_valid && !err_pend_reg),
      .rd_addr(s_wr_err_seq[SEQ_TABLE_LOG2-1:0]),
      .rd_data({err_slot, err_psn, err_msn})
  );

  always @(posedge clk) begin
    if (rst) begin
      err_pend_reg <= 1'b0;
    end else if (err_take) begin
      err_pend_reg <= 1'b0;
    end else if (s_wr_err_valid) begin
      err_pend_reg <= 1'b1;
    end
  end

  // fenced snapshots in the order they were fenced
  wire fence_valid;
  wire fence_ready;
  wire [SLOT_W+SEQ_W:0] fence_head;
  wire fence_push;
  wire [SLOT_W+SEQ_W:0] fence_in;
  wire fence_quiet = fence_head[SLOT_W+SEQ_W];
  wire [SLOT_W-1:0] fence_slot = fence_head[SLOT_W+SEQ_W-1:SEQ_W];
  wire [SEQ_W-1:0] fence_seq = fence_head[SEQ_W-1:0];
  wire [SEQ_W-1:0] fence_gap = s_wr_done_seq - fence_seq;
  wire fence_due = fence_valid && fence_gap != {SEQ_W{1'b0}} && !fence_gap[SEQ_W-1];

  bsr_fifo_packed #(
      .WIDTH(SLOT_W + SEQ_W + 1),
      .DEPTH(NUM_SLOTS),
      .PACK (2)
  ) u_fence_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(fence_push),
      .s_ready(),
      .s_data(fence_in),
      .m_valid(fence_valid),
      .m_ready(fence_ready),
      .m_data(fence_head),
      .count()
  );

  // room in the output queues and the job pool
  wire room;
  wire [JOB_W:0] free_count;
  wire rsp_job = s_rsp_kind == `BSR_RK_JOB || s_rsp_kind == `BSR_RK_DUP;

  // Only a job needs a pool entry, so an ACK or NAK never waits for entries of other QPs.
  wire pool_room = free_count >= IN_FLIGHT || !rsp_job;

  // job ends from the job pool
  wire jend_valid;
  wire jend_ready;
  wire [SLOT_W-1:0] jend_slot;
  wire [`BSR_QPN_W-1:0] jend_qpn;
  wire jend_new;
  wire jend_err;

  // choose the next event
  wire maint_busy = s_fill_valid || s_wb_valid;
  wire admit_open = room && !maint_busy && !rst;
  assign err_take = admit_open && err_pend_reg && s_wr_err_valid;
  wire rsp_offered = s_rsp_valid && pool_room;

  // A quiet fence sends nothing, so it gives way to responses for a bounded time.
  reg [YIELD_W-1:0] yield_count_reg;
  wire fence_yield = fence_quiet && rsp_offered && !(&yield_count_reg);
  wire fence_take = fence_due && !fence_yield;

  wire take_leave = admit_open && !err_take && fence_take;
  wire take_end = admit_open && !err_take && !fence_take && jend_valid;
  wire take_rsp = admit_open && !err_take && !fence_take && !jend_valid && rsp_offered;

  always @(posedge clk) begin
    if (rst || take_leave) begin
      yield_count_reg <= {YIELD_W{1'b0}};
    end else if (admit_open && !err_take && fence_due && fence_yield) begin
      yield_count_reg <= yield_count_reg + 1'b1;
    end
  end

  wire admit = err_take || take_leave || take_end || take_rsp;

  assign s_wr_err_ready = err_take;
  assign m_perr_valid = err_take;
  assign m_perr_slot = err_slot;
  assign m_perr_seq = s_wr_err_seq;
  assign fence_ready = take_leave;
  assign jend_ready = take_end;
  assign s_rsp_ready = take_rsp;

  wire [1:0] s0_kind = err_take ? EV_ERR : take_leave ? EV_LEAVE : take_end ? EV_END : EV_RSP;
  wire [SLOT_W-1:0] s0_slot = err_take ? err_slot : take_leave ? fence_slot : take_end ?
      jend_slot : s_rsp_slot;
  wire [SEQ_W-1:0] s0_seq = err_take ? s_wr_err_seq : take_leave ? fence_seq : s_rsp_wait_seq;

  // stage registers
  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [SEQ_W-1:0] s1_seq_reg;
  reg [1:0] s1_rsp_kind_reg;
  reg s1_pin_reg;
  reg [PSN_W-1:0] s1_psn_reg;
  reg [MSN_W-1:0] s1_msn_reg;
  reg [7:0] s1_syn_reg;
  reg s1_ack_now_reg;
  reg [`BSR_QPN_W-1:0] s1_qpn_reg;
  reg s1_end_new_reg;
  reg s1_end_err_reg;
  reg [7:0] s1_opcode_reg;
  reg [`BSR_ADDR_W-1:0] s1_va_reg;
  reg [`BSR_KEY_W-1:0] s1_rkey_reg;
  reg [`BSR_LEN_W-1:0] s1_len_reg;
  reg [63:0] s1_swap_reg;
  reg [63:0] s1_cmp_reg;

  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [SEQ_W-1:0] s2_seq_reg;
  reg [1:0] s2_rsp_kind_reg;
  reg s2_pin_reg;
  reg [PSN_W-1:0] s2_psn_reg;
  reg [MSN_W-1:0] s2_msn_reg;
  reg [7:0] s2_syn_reg;
  reg s2_ack_now_reg;
  reg [`BSR_QPN_W-1:0] s2_qpn_reg;
  reg s2_end_new_reg;
  reg s2_end_err_reg;
  reg [7:0] s2_opcode_reg;
  reg [`BSR_ADDR_W-1:0] s2_va_reg;
  reg [`BSR_KEY_W-1:0] s2_rkey_reg;
  reg [`BSR_LEN_W-1:0] s2_len_reg;
  reg [63:0] s2_swap_reg;
  reg [63:0] s2_cmp_reg;
  reg [SLICE_W-1:0] s2_slice_reg;
  reg [QUEUE_W-1:0] s2_queue_reg;
  reg [CFG_W-1:0] s2_cfg_reg;

  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [WORD_W-1:0] wr_data_reg;

  wire slice_we;
  wire [SLICE_W-1:0] slice_next;
  wire [QUEUE_W-1:0] queue_next;

  // slice fill and writeback
  wire pipe_empty = !s1_valid_reg && !s2_valid_reg;
  wire fill_do;
  wire wb_read;
  wire [WORD_W-1:0] ram_rdata;

  bsr_slice_port #(
      .SLICE_W(SLICE_W)
  ) u_maint (
      .clk(clk),
      .rst(rst),
      .pipe_empty(pipe_empty),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_do),
      .fill_done(),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .wb_read(wb_read),
      .ram_rdata(ram_rdata[SLICE_W-1:0])
  );

  // slice RAM
  wire ram_we = fill_do || (s2_valid_reg && slice_we);
  wire [SLOT_W-1:0] ram_wslot = fill_do ? s_fill_slot : s2_slot_reg;
  wire [WORD_W-1:0] ram_wdata = fill_do ? {{QUEUE_W{1'b0}}, s_fill_data[`BSR_CB_RSP_SLICE]} :
      {queue_next, slice_next};

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(WORD_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ram_we),
      .wr_addr(ram_wslot),
      .wr_data(ram_wdata),
      .rd_en(admit || wb_read),
      .rd_addr(wb_read ? s_wb_slot : s0_slot),
      .rd_data(ram_rdata)
  );

  // Copy the configuration at fill into a single-port RAM. A fill never meets
  // an admit, because admission stops while s_fill_valid is high, and it waits
  // for an empty pipeline, so S1 has taken its read word before the write.
  wire [CFG_W-1:0] cfg_rdata;

  bsr_ram_sp #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk(clk),
      .rst(rst),
      .en(fill_do || admit),
      .wr_en(fill_do),
      .addr(fill_do ? s_fill_slot : s0_slot),
      .wr_data({s_fill_data[`BSR_CB_PD], s_fill_data[`BSR_CB_PMTU], s_fill_data[`BSR_CB_MAX_IRD]}),
      .rd_data(cfg_rdata)
  );

  // same-slot bypass
  wire [WORD_W-1:0] s1_slice = (wr_valid_reg && wr_slot_reg == s1_slot_reg) ? wr_data_reg :
      ram_rdata;
  wire [WORD_W-1:0] s1_slice_next = (s2_valid_reg && slice_we && s2_slot_reg == s1_slot_reg) ?
      {queue_next, slice_next} : s1_slice;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= admit;
      s2_valid_reg <= s1_valid_reg;
      wr_valid_reg <= ram_we;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      s1_kind_reg <= s0_kind;
      s1_slot_reg <= s0_slot;
      s1_seq_reg <= s0_seq;
      s1_rsp_kind_reg <= s_rsp_kind;
      s1_pin_reg <= s_rsp_pin && take_rsp;
      s1_psn_reg <= err_take ? err_psn : s_rsp_psn;
      s1_msn_reg <= err_take ? err_msn : s_rsp_msn;
      s1_syn_reg <= s_rsp_syn;
      s1_ack_now_reg <= s_rsp_ack_now;
      s1_qpn_reg <= take_end ? jend_qpn : s_rsp_qpn;
      s1_end_new_reg <= jend_new;
      s1_end_err_reg <= jend_err;
      s1_opcode_reg <= s_rsp_opcode;
      s1_va_reg <= s_rsp_va;
      s1_rkey_reg <= s_rsp_rkey;
      s1_len_reg <= s_rsp_len;
      s1_swap_reg <= s_rsp_swap;
      s1_cmp_reg <= s_rsp_cmp;
    end
    if (s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_slot_reg <= s1_slot_reg;
      s2_seq_reg <= s1_seq_reg;
      s2_rsp_kind_reg <= s1_rsp_kind_reg;
      s2_pin_reg <= s1_pin_reg;
      s2_psn_reg <= s1_psn_reg;
      s2_msn_reg <= s1_msn_reg;
      s2_syn_reg <= s1_syn_reg;
      s2_ack_now_reg <= s1_ack_now_reg;
      s2_qpn_reg <= s1_qpn_reg;
      s2_end_new_reg <= s1_end_new_reg;
      s2_end_err_reg <= s1_end_err_reg;
      s2_opcode_reg <= s1_opcode_reg;
      s2_va_reg <= s1_va_reg;
      s2_rkey_reg <= s1_rkey_reg;
      s2_len_reg <= s1_len_reg;
      s2_swap_reg <= s1_swap_reg;
      s2_cmp_reg <= s1_cmp_reg;
      s2_slice_reg <= s1_slice_next[SLICE_W-1:0];
      s2_queue_reg <= s1_slice_next[WORD_W-1:SLICE_W];
      s2_cfg_reg <= cfg_rdata;
    end
    wr_slot_reg <= ram_wslot;
    wr_data_reg <= ram_wdata;
  end

  // execute stage
  wire td_push;
  wire [7:0] td_syn;
  wire td_pin_rel;
  wire [PSN_W-1:0] td_psn;
  wire [MSN_W-1:0] td_msn;
  wire pin_push;
  wire [SEQ_W-1:0] fence_push_seq;
  wire fence_push_quiet;
  wire qperr_push;
  wire [JOB_W-1:0] free_index;
  wire alloc;
  wire [1:0] alloc_kind;
  wire [`BSR_PD_W-1:0] alloc_pd;
  wire [2:0] alloc_pmtu;
  wire [`BSR_RRD_RING_IDX_W-1:0] alloc_ring_index;
  wire alloc_pred_valid;
  wire [JOB_W-1:0] alloc_pred;
  wire alloc_fence_wait;
  wire leave_valid;
  wire leave_kill;
  wire msn_valid;

  bsr_resp_rd_exec #(
      .JOB_W  (JOB_W),
      .QUEUE_W(QUEUE_W),
      .CFG_W  (CFG_W)
  ) u_exec (
      .cfg_ack_coalesce(cfg_ack_coalesce),
      .valid(s2_valid_reg),
      .kind(s2_kind_reg),
      .seq(s2_seq_reg),
      .rsp_kind(s2_rsp_kind_reg),
      .pin(s2_pin_reg),
      .psn(s2_psn_reg),
      .msn(s2_msn_reg),
      .syn(s2_syn_reg),
      .ack_now(s2_ack_now_reg),
      .end_new(s2_end_new_reg),
      .end_err(s2_end_err_reg),
      .opcode(s2_opcode_reg),
      .slice(s2_slice_reg),
      .queue(s2_queue_reg),
      .cfg(s2_cfg_reg),
      .slice_we(slice_we),
      .slice_next(slice_next),
      .queue_next(queue_next),
      .td_push(td_push),
      .td_syn(td_syn),
      .td_pin_rel(td_pin_rel),
      .td_psn(td_psn),
      .td_msn(td_msn),
      .pin_push(pin_push),
      .fence_push(fence_push),
      .fence_seq(fence_push_seq),
      .fence_quiet(fence_push_quiet),
      .qperr_push(qperr_push),
      .free_index(free_index),
      .alloc(alloc),
      .alloc_kind(alloc_kind),
      .alloc_pd(alloc_pd),
      .alloc_pmtu(alloc_pmtu),
      .alloc_ring_index(alloc_ring_index),
      .alloc_pred_valid(alloc_pred_valid),
      .alloc_pred(alloc_pred),
      .alloc_fence_wait(alloc_fence_wait),
      .leave_valid(leave_valid),
      .leave_kill(leave_kill),
      .msn_valid(msn_valid)
  );

  assign fence_in = {fence_push_quiet, s2_slot_reg, fence_push_seq};

  // output queues
  wire ack_valid;
  wire ack_ready;
  wire [`BSR_TD_W-1:0] ack_data;
  wire ring_qperr_valid;
  wire ring_qperr_ready;
  wire [`BSR_QPN_W-1:0] ring_qperr_qpn;
  wire pay_nak_err;

  bsr_resp_rd_out #(
      .OUT_DEPTH(OUT_DEPTH),
      .IN_FLIGHT(IN_FLIGHT)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .slot(s2_slot_reg),
      .qpn(s2_qpn_reg),
      .td_push(td_push),
      .td_syn(td_syn),
      .td_pin_rel(td_pin_rel),
      .td_psn(td_psn),
      .td_msn(td_msn),
      .pin_push(pin_push),
      .qperr_push(qperr_push),
      .room(room),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_data(ack_data),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .s_ring_qperr_valid(ring_qperr_valid),
      .s_ring_qperr_ready(ring_qperr_ready),
      .s_ring_qperr_qpn(ring_qperr_qpn),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn),
      .pay_nak_err(pay_nak_err),
      .stat_nak_seq(stat_nak_seq),
      .stat_rnr(stat_rnr),
      .stat_nak_err(stat_nak_err)
  );

  // Kill the jobs behind a failed write at S1, not S2. The done number can pass the failed
  // write in the cycle after the error is taken, and a job picked then reaches its packet
  // stage only after this kill is registered.
  wire werr_kill = s1_valid_reg && s1_kind_reg == EV_ERR;

  // job pool, payload and atomic units
  bsr_resp_rd_serve #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_serve (
      .clk(clk),
      .rst(rst),
      .cfg_resp_base(cfg_resp_base),
      .s_alloc_valid(alloc),
      .s_alloc_kind(alloc_kind),
      .s_alloc_slot(s2_slot_reg),
      .s_alloc_qpn(s2_qpn_reg),
      .s_alloc_pd(alloc_pd),
      .s_alloc_pmtu(alloc_pmtu),
      .s_alloc_opcode(s2_opcode_reg),
      .s_alloc_psn(s2_psn_reg),
      .s_alloc_msn(s2_msn_reg),
      .s_alloc_va(s2_va_reg),
      .s_alloc_rkey(s2_rkey_reg),
      .s_alloc_len(s2_len_reg),
      .s_alloc_swap(s2_swap_reg),
      .s_alloc_cmp(s2_cmp_reg),
      .s_alloc_ring_index(alloc_ring_index),
      .s_alloc_pred_valid(alloc_pred_valid),
      .s_alloc_pred(alloc_pred),
      .s_alloc_fence_wait(alloc_fence_wait),
      .s_alloc_wait_seq(s2_seq_reg),
      .m_free_index(free_index),
      .m_free_count(free_count),
      .s_leave_valid(leave_valid),
      .s_leave_kill(leave_kill),
      .s_werr_valid(werr_kill),
      .s_werr_slot(s1_slot_reg),
      .s_werr_seq(s1_seq_reg),
      .s_msn_valid(msn_valid),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .m_jend_valid(jend_valid),
      .m_jend_ready(jend_ready),
      .m_jend_slot(jend_slot),
      .m_jend_qpn(jend_qpn),
      .m_jend_new(jend_new),
      .m_jend_err(jend_err),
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
      .m_pay_rd_req_valid(m_pay_rd_req_valid),
      .m_pay_rd_req_ready(m_pay_rd_req_ready),
      .m_pay_rd_req_addr(m_pay_rd_req_addr),
      .m_pay_rd_req_len(m_pay_rd_req_len),
      .m_pay_rd_req_tag(m_pay_rd_req_tag),
      .m_ring_rd_req_valid(m_ring_rd_req_valid),
      .m_ring_rd_req_ready(m_ring_rd_req_ready),
      .m_ring_rd_req_addr(m_ring_rd_req_addr),
      .m_ring_rd_req_len(m_ring_rd_req_len),
      .m_ring_rd_req_tag(m_ring_rd_req_tag),
      .s_pay_rd_valid(s_pay_rd_valid),
      .s_ring_rd_valid(s_ring_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_tag(m_wr_req_tag),
      .s_ring_wr_err_valid(s_ring_wr_err_valid),
      .s_ring_wr_err_ready(s_ring_wr_err_ready),
      .s_ring_wr_err_tag(s_ring_wr_err_tag),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_data(ack_data),
      .m_td_valid(m_td_valid),
      .m_td_ready(m_td_ready),
      .m_td_data(m_td_data),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .m_txbuf_rd_data(m_txbuf_rd_data),
      .s_td_done(s_td_done),
      .m_qperr_valid(ring_qperr_valid),
      .m_qperr_ready(ring_qperr_ready),
      .m_qperr_qpn(ring_qperr_qpn),
      .stat_nak_err(pay_nak_err)
  );

  wire unused_ok = &{1'b0, s_ring_wr_err_seq, 1'b0};

endmodule
