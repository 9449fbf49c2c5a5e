// Responder response ordering and ACK coalescing

`include "bsr_defs.vh"

module bsr_resp_rd #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter SEQ_TABLE_LOG2 = 8,
    parameter NUM_JOBS = 32
) (
    input wire clk,
    input wire rst,
    input wire [7:0] cfg_ack_coalesce,
    input wire [`BSR_ADDR_W-1:0] cfg_resp_base,

    // responses from the receive side
    input wire s_rsp_valid,
    output wire s_rsp_ready,
    input wire [1:0] s_rsp_kind,
    input wire [`BSR_SLOT_W-1:0] s_rsp_slot,
    input wire [`BSR_QPN_W-1:0] s_rsp_qpn,
    input wire s_rsp_pin,
    input wire [`BSR_PSN_W-1:0] s_rsp_psn,
    input wire [`BSR_MSN_W-1:0] s_rsp_msn,
    input wire [7:0] s_rsp_syn,
    input wire s_rsp_ack_now,
    input wire [`BSR_WSEQ_W-1:0] s_rsp_wait_seq,
    input wire [7:0] s_rsp_opcode,
    input wire [`BSR_ADDR_W-1:0] s_rsp_va,
    input wire [`BSR_KEY_W-1:0] s_rsp_rkey,
    input wire [`BSR_LEN_W-1:0] s_rsp_len,
    input wire [63:0] s_rsp_swap,
    input wire [63:0] s_rsp_cmp,

    // placement write numbers and errors
    input wire s_wnote_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wnote_seq,
    input wire [`BSR_SLOT_W-1:0] s_wnote_slot,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,
    input wire [7:0] s_wr_err_tag,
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
    output wire [7:0] m_mchk_tag,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [21:0] s_mres_page_left,
    input wire [7:0] s_mres_tag,

    // host reads: payload, and ring and atomic
    output wire m_pay_rd_req_valid,
    input wire m_pay_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_pay_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_pay_rd_req_len,
    output wire [7:0] m_pay_rd_req_tag,
    output wire m_ring_rd_req_valid,
    input wire m_ring_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_ring_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_ring_rd_req_len,
    output wire [7:0] m_ring_rd_req_tag,
    input wire s_pay_rd_valid,
    input wire s_ring_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [7:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // host writes: ring entries and atomic results
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [7:0] m_wr_req_tag,
    input wire s_ring_wr_err_valid,
    output wire s_ring_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_ring_wr_err_seq,
    input wire [7:0] s_ring_wr_err_tag,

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
  localparam QUEUE_W = 16;
  localparam WORD_W = SLICE_W + QUEUE_W;
  localparam CFG_W = `BSR_PD_W + 3 + 5;

  // event kinds
  localparam [1:0] EV_RSP = 2'd0;
  localparam [1:0] EV_LEAVE = 2'd1;
  localparam [1:0] EV_ERR = 2'd2;
  localparam [1:0] EV_END = 2'd3;

  // job kinds
  localparam [1:0] JK_READ = 2'd0;
  localparam [1:0] JK_ATOMIC = 2'd1;
  localparam [1:0] JK_DUP_READ = 2'd2;
  localparam [1:0] JK_DUP_ATOMIC = 2'd3;

  // slice fields
  localparam F_VALID = 0;
  localparam F_NAK = 1;
  localparam F_SYN = 2;
  localparam F_PSN = 10;
  localparam F_MSN = 34;
  localparam F_SEQ = 58;
  localparam L_VALID = 74;
  localparam L_ELIG = 75;
  localparam L_NAK = 76;
  localparam L_SYN = 77;
  localparam L_PSN = 85;
  localparam L_MSN = 109;
  localparam L_SEQ = 133;
  localparam L_COUNT = 149;
  localparam PIN_HELD = 157;
  localparam ERR = 158;
  localparam ERR_SEQ = 159;
  localparam RING_IDX = 175;

  // queue state above the slice
  localparam Q_JOBS = 0;
  localparam Q_NEW = 5;
  localparam Q_TAIL = 10;
  localparam Q_STOP = 15;

  localparam [7:0] SYN_ACK = {`BSR_SYN_ACK, `BSR_CREDIT_INVALID};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};
  localparam [7:0] SYN_NAK_SEQ = {`BSR_SYN_NAK, `BSR_NAK_PSN_SEQ};
  localparam [7:0] SYN_INV_REQ = {`BSR_SYN_NAK, `BSR_NAK_INV_REQ};

  localparam [1:0] MT_IDLE = 2'd0;
  localparam [1:0] MT_READ = 2'd1;
  localparam [1:0] MT_DONE = 2'd2;

  // write number to slot table
  wire [SLOT_W-1:0] err_slot;
  reg err_pend_reg;
  wire err_take;

  bsr_ram_1r1w #(
      .DEPTH(1 << SEQ_TABLE_LOG2),
      .WIDTH(SLOT_W)
  ) u_seq_table (
      .clk(clk),
      .rst(rst),
      .wr_en(s_wnote_valid),
      .wr_addr(s_wnote_seq[SEQ_TABLE_LOG2-1:0]),
      .wr_data(s_wnote_slot),
      .rd_en(s_wr_err_valid && !err_pend_reg),
      .rd_addr(s_wr_err_seq[SEQ_TABLE_LOG2-1:0]),
      .rd_data(err_slot)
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
  wire [SLOT_W+SEQ_W-1:0] fence_head;
  wire fence_push;
  wire [SLOT_W+SEQ_W-1:0] fence_in;
  wire [SLOT_W-1:0] fence_slot = fence_head[SLOT_W+SEQ_W-1:SEQ_W];
  wire [SEQ_W-1:0] fence_seq = fence_head[SEQ_W-1:0];
  wire [SEQ_W-1:0] fence_gap = s_wr_done_seq - fence_seq;
  wire fence_due = fence_valid && fence_gap != {SEQ_W{1'b0}} && !fence_gap[SEQ_W-1];

  bsr_fifo_ram #(
      .WIDTH(SLOT_W + SEQ_W),
      .DEPTH(NUM_SLOTS)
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

  // output queues
  wire [$clog2(OUT_DEPTH+1)-1:0] td_count;
  wire [$clog2(OUT_DEPTH+1)-1:0] pin_count;
  wire [$clog2(OUT_DEPTH+1)-1:0] qperr_count;
  wire [JOB_W:0] free_count;
  wire room = td_count <= OUT_DEPTH - IN_FLIGHT && pin_count <= OUT_DEPTH - IN_FLIGHT &&
      qperr_count <= OUT_DEPTH - IN_FLIGHT;
  wire pool_room = free_count >= IN_FLIGHT;

  // job ends from the job pool
  wire jend_valid;
  wire jend_ready;
  wire [SLOT_W-1:0] jend_slot;
  wire [`BSR_QPN_W-1:0] jend_qpn;
  wire jend_new;
  wire jend_err;

  // choose the next event
  reg [1:0] fill_state_reg;
  reg [1:0] wb_state_reg;
  reg [SLOT_W-1:0] fill_slot_reg;
  reg [SLOT_W-1:0] wb_slot_reg;
  wire maint_busy = s_fill_valid || s_wb_valid;
  wire admit_open = room && !maint_busy && !rst;
  assign err_take = admit_open && err_pend_reg && s_wr_err_valid;
  wire take_leave = admit_open && !err_take && fence_due;
  wire take_end = admit_open && !err_take && !fence_due && jend_valid;
  wire take_rsp = admit_open && !err_take && !fence_due && !jend_valid && s_rsp_valid && pool_room;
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
  wire [SEQ_W-1:0] s0_seq = err_take ? s_wr_err_seq : s_rsp_wait_seq;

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
  reg [SLICE_W-1:0] wb_data_reg;

  reg slice_we;
  reg [SLICE_W-1:0] slice_next;
  reg [QUEUE_W-1:0] queue_next;

  // slice RAM
  wire pipe_empty = !s1_valid_reg && !s2_valid_reg;
  wire fill_do = s_fill_valid && fill_state_reg == MT_IDLE && pipe_empty;
  // A fill already written no longer holds off a writeback of another slot;
  // other owners may take the two in the opposite order.
  wire fill_taken = fill_state_reg == MT_DONE && fill_slot_reg == s_fill_slot;
  wire fill_pending = s_fill_valid && !fill_taken;
  wire wb_read = s_wb_valid && !fill_pending && wb_state_reg == MT_IDLE && pipe_empty;
  wire ram_we = fill_do || (s2_valid_reg && slice_we);
  wire [SLOT_W-1:0] ram_wslot = fill_do ? s_fill_slot : s2_slot_reg;
  wire [WORD_W-1:0] ram_wdata = fill_do ? {{QUEUE_W{1'b0}}, s_fill_data[`BSR_CB_RSP_SLICE]} :
      {queue_next, slice_next};
  wire [WORD_W-1:0] ram_rdata;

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

  // configuration copied at fill
  wire [CFG_W-1:0] cfg_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(fill_do),
      .wr_addr(s_fill_slot),
      .wr_data({s_fill_data[`BSR_CB_PD], s_fill_data[`BSR_CB_PMTU], s_fill_data[`BSR_CB_MAX_IRD]}),
      .rd_en(admit),
      .rd_addr(s0_slot),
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
      s1_psn_reg <= s_rsp_psn;
      s1_msn_reg <= s_rsp_msn;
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
  wire [SLICE_W-1:0] sl = s2_slice_reg;
  wire f_valid = sl[F_VALID];
  wire f_nak = sl[F_NAK];
  wire [7:0] f_syn = sl[F_SYN+:8];
  wire [PSN_W-1:0] f_psn = sl[F_PSN+:PSN_W];
  wire [MSN_W-1:0] f_msn = sl[F_MSN+:MSN_W];
  wire [SEQ_W-1:0] f_seq = sl[F_SEQ+:SEQ_W];
  wire l_valid = sl[L_VALID];
  wire l_nak = sl[L_NAK];
  wire [PSN_W-1:0] l_psn = sl[L_PSN+:PSN_W];
  wire [7:0] l_count = sl[L_COUNT+:8];
  wire pin_held = sl[PIN_HELD];
  wire err = sl[ERR];
  wire [SEQ_W-1:0] err_seq = sl[ERR_SEQ+:SEQ_W];
  wire [3:0] ring_idx = sl[RING_IDX+:4];

  wire [4:0] q_jobs = s2_queue_reg[Q_JOBS+:5];
  wire [4:0] q_new = s2_queue_reg[Q_NEW+:5];
  wire [JOB_W-1:0] q_tail = s2_queue_reg[Q_TAIL+:JOB_W];
  wire q_stop = s2_queue_reg[Q_STOP];

  wire [`BSR_PD_W-1:0] cfg_pd;
  wire [2:0] cfg_pmtu;
  wire [4:0] cfg_max_ird;

  assign {cfg_pd, cfg_pmtu, cfg_max_ird} = s2_cfg_reg;

  wire [4:0] ird_limit = (cfg_max_ird == 5'd0) ? 5'd1 : cfg_max_ird;
  wire [SEQ_W-1:0] err_gap = f_seq - err_seq;
  wire err_covered = err && !err_gap[SEQ_W-1];
  wire [PSN_W-1:0] psn_gap = s2_psn_reg - l_psn;
  wire ack_behind_nak = l_valid && l_nak && psn_gap[PSN_W-1];
  wire [7:0] count_inc = l_valid ? l_count + 1'b1 : 8'd1;
  wire count_reached = count_inc >= cfg_ack_coalesce;
  wire rsp_job = s2_rsp_kind_reg == `BSR_RK_JOB || s2_rsp_kind_reg == `BSR_RK_DUP;
  wire rsp_read = s2_opcode_reg == `BSR_OP_READ_REQ;
  wire [JOB_W-1:0] free_index;

  reg td_push;
  reg [7:0] td_syn;
  reg td_pin_rel;
  reg pin_push;
  reg fence_push_c;
  reg [SEQ_W-1:0] fence_push_seq;
  reg promote;
  reg pending;
  reg alloc;
  reg qperr_push;

  always @(*) begin
    slice_we = 1'b0;
    slice_next = sl;
    queue_next = s2_queue_reg;
    td_push = 1'b0;
    td_syn = SYN_ACK;
    td_pin_rel = 1'b0;
    pin_push = 1'b0;
    fence_push_c = 1'b0;
    fence_push_seq = sl[L_SEQ+:SEQ_W];
    promote = 1'b0;
    pending = 1'b0;
    alloc = 1'b0;
    qperr_push = 1'b0;

    if (s2_valid_reg) begin
      slice_we = 1'b1;
      case (s2_kind_reg)
        EV_ERR: begin
          // keep the first failed write
          if (!err) begin
            slice_next[ERR] = 1'b1;
            slice_next[ERR_SEQ+:SEQ_W] = s2_seq_reg;
          end
        end

        EV_LEAVE: begin
          td_push = 1'b1;
          td_syn = err_covered ? SYN_REM_OP : f_nak ? f_syn : SYN_ACK;
          slice_next[F_VALID] = 1'b0;
          promote = l_valid && q_jobs == 5'd0;
          pending = l_valid || q_jobs != 5'd0;
          if (!pending && pin_held) begin
            td_pin_rel = 1'b1;
            slice_next[PIN_HELD] = 1'b0;
          end
        end

        EV_END: begin
          // a job has sent its last response or was dropped
          queue_next[Q_JOBS+:5] = q_jobs - 1'b1;
          queue_next[Q_NEW+:5] = q_new - {4'd0, s2_end_new_reg};
          fence_push_seq = sl[L_SEQ+:SEQ_W];
          promote = !f_valid && l_valid && sl[L_ELIG] && q_jobs == 5'd1;
          pending = f_valid || l_valid || q_jobs != 5'd1;
          if (s2_end_err_reg) begin
            // the job's NAK has been sent, so nothing after it may leave
            queue_next[Q_STOP] = 1'b1;
            qperr_push = 1'b1;
            slice_next[L_VALID] = 1'b0;
            promote = 1'b0;
            pending = f_valid || q_jobs != 5'd1;
          end
          if (!pending && pin_held) begin
            pin_push = 1'b1;
            slice_next[PIN_HELD] = 1'b0;
          end
        end

        default: begin
          if (q_stop) begin
            // a fatal NAK is queued, so later requests get no answer
          end else if (rsp_job) begin
            if (s2_rsp_kind_reg == `BSR_RK_JOB && q_new >= ird_limit) begin
              // beyond the IRD
              slice_next[L_VALID] = 1'b1;
              slice_next[L_ELIG] = 1'b1;
              slice_next[L_NAK] = 1'b1;
              slice_next[L_SYN+:8] = SYN_INV_REQ;
              slice_next[L_PSN+:PSN_W] = s2_psn_reg;
              slice_next[L_MSN+:MSN_W] = s2_msn_reg - 1'b1;
              slice_next[L_SEQ+:SEQ_W] = s2_seq_reg;
              slice_next[L_COUNT+:8] = 8'd0;
              queue_next[Q_STOP] = 1'b1;
              qperr_push = 1'b1;
            end else if (q_jobs != 5'd31) begin
              // queue the job behind the QP's earlier ones
              alloc = 1'b1;
              queue_next[Q_JOBS+:5] = q_jobs + 1'b1;
              queue_next[Q_TAIL+:JOB_W] = free_index;

              // A new job's first response acknowledges what the latest snapshot holds. A
              // duplicate's PSN is lower, so the snapshot stays and leaves after it.
              if (s2_rsp_kind_reg == `BSR_RK_JOB) begin
                queue_next[Q_NEW+:5] = q_new + 1'b1;
                slice_next[RING_IDX+:4] = ring_idx + 1'b1;
                slice_next[L_VALID] = 1'b0;
                slice_next[L_ELIG] = 1'b0;
                slice_next[L_COUNT+:8] = 8'd0;
              end
            end
          end else if (s2_rsp_kind_reg == `BSR_RK_NAK) begin
            // update the latest snapshot
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = 1'b1;
            slice_next[L_NAK] = 1'b1;
            slice_next[L_SYN+:8] = s2_syn_reg;
            slice_next[L_PSN+:PSN_W] = s2_psn_reg;
            slice_next[L_MSN+:MSN_W] = s2_msn_reg;
            slice_next[L_SEQ+:SEQ_W] = s2_seq_reg;
            slice_next[L_COUNT+:8] = 8'd0;
          end else if (!ack_behind_nak) begin
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = sl[L_ELIG] && l_valid || s2_ack_now_reg || count_reached;
            slice_next[L_NAK] = 1'b0;
            slice_next[L_PSN+:PSN_W] = s2_psn_reg;
            slice_next[L_MSN+:MSN_W] = s2_msn_reg;
            slice_next[L_SEQ+:SEQ_W] = s2_seq_reg;
            slice_next[L_COUNT+:8] = count_inc;
          end
          fence_push_seq = slice_next[L_SEQ+:SEQ_W];
          promote = !f_valid && slice_next[L_VALID] && slice_next[L_ELIG] &&
              queue_next[Q_JOBS+:5] == 5'd0;
          pending = f_valid || slice_next[L_VALID] || queue_next[Q_JOBS+:5] != 5'd0;

          // keep one pin while anything is pending
          if (s2_pin_reg) begin
            if (pin_held || !pending) begin
              pin_push = 1'b1;
            end else begin
              slice_next[PIN_HELD] = 1'b1;
            end
          end
        end
      endcase

      // fence the latest snapshot
      if (promote) begin
        fence_push_c = 1'b1;
        slice_next[F_VALID] = 1'b1;
        slice_next[F_NAK] = slice_next[L_NAK];
        slice_next[F_SYN+:8] = slice_next[L_SYN+:8];
        slice_next[F_PSN+:PSN_W] = slice_next[L_PSN+:PSN_W];
        slice_next[F_MSN+:MSN_W] = slice_next[L_MSN+:MSN_W];
        slice_next[F_SEQ+:SEQ_W] = slice_next[L_SEQ+:SEQ_W];
        slice_next[L_VALID] = 1'b0;
        slice_next[L_ELIG] = 1'b0;
        slice_next[L_COUNT+:8] = 8'd0;
      end
    end
  end

  assign fence_push = fence_push_c;
  assign fence_in   = {s2_slot_reg, fence_push_seq};

  // transmit descriptor
  wire [`BSR_TD_W-1:0] td_in;
  wire ack_valid;
  wire ack_ready;
  wire [`BSR_TD_W-1:0] ack_data;

  assign td_in[`BSR_PH_OPCODE] = `BSR_OP_ACK;
  assign td_in[`BSR_PH_PSN] = f_psn;
  assign td_in[`BSR_PH_ACKREQ] = 1'b0;
  assign td_in[`BSR_PH_SE] = 1'b0;
  assign td_in[`BSR_PH_PADCNT] = 2'd0;
  assign td_in[`BSR_PH_BECN] = 1'b0;
  assign td_in[`BSR_PH_QPN] = {`BSR_WIRE_QPN_W{1'b0}};
  assign td_in[`BSR_PH_IMM] = 32'd0;
  assign td_in[`BSR_PH_SYN] = td_syn;
  assign td_in[`BSR_PH_MSN] = f_msn;
  assign td_in[`BSR_PH_VA] = {`BSR_ADDR_W{1'b0}};
  assign td_in[`BSR_PH_RKEY] = {`BSR_KEY_W{1'b0}};
  assign td_in[`BSR_PH_DMALEN] = {`BSR_LEN_W{1'b0}};
  assign td_in[`BSR_PH_SWAP] = 64'd0;
  assign td_in[`BSR_PH_CMP] = 64'd0;
  assign td_in[`BSR_PH_PAYLEN] = {`BSR_PKTLEN_W{1'b0}};
  assign td_in[`BSR_PH_PAYOFF] = 17'd0;
  assign td_in[`BSR_TD_SLOT] = s2_slot_reg;
  assign td_in[`BSR_TD_PIN_REL] = td_pin_rel;

  bsr_fifo #(
      .WIDTH(`BSR_TD_W),
      .DEPTH(OUT_DEPTH)
  ) u_td_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(td_push),
      .s_ready(),
      .s_data(td_in),
      .m_valid(ack_valid),
      .m_ready(ack_ready),
      .m_data(ack_data),
      .count(td_count)
  );

  bsr_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OUT_DEPTH)
  ) u_pin_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(),
      .s_data(s2_slot_reg),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  // QP errors of this pipeline and of the ring writes
  wire pipe_qperr_valid;
  wire pipe_qperr_ready;
  wire [`BSR_QPN_W-1:0] pipe_qperr_qpn;
  wire ring_qperr_valid;
  wire ring_qperr_ready;
  wire [`BSR_QPN_W-1:0] ring_qperr_qpn;

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(OUT_DEPTH)
  ) u_qperr_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(qperr_push),
      .s_ready(),
      .s_data(s2_qpn_reg),
      .m_valid(pipe_qperr_valid),
      .m_ready(pipe_qperr_ready),
      .m_data(pipe_qperr_qpn),
      .count(qperr_count)
  );

  assign m_qperr_valid = pipe_qperr_valid || ring_qperr_valid;
  assign m_qperr_qpn = pipe_qperr_valid ? pipe_qperr_qpn : ring_qperr_qpn;
  assign pipe_qperr_ready = m_qperr_ready;
  assign ring_qperr_ready = m_qperr_ready && !pipe_qperr_valid;

  // job pool
  wire [1:0] alloc_kind = rsp_read ? (s2_rsp_kind_reg == `BSR_RK_DUP ? JK_DUP_READ : JK_READ) :
      (s2_rsp_kind_reg == `BSR_RK_DUP ? JK_DUP_ATOMIC : JK_ATOMIC);
  wire leave_valid = s2_valid_reg && s2_kind_reg == EV_LEAVE;
  wire msn_valid = s2_valid_reg && s2_kind_reg == EV_RSP && s2_rsp_kind_reg == `BSR_RK_ACK &&
      !q_stop && q_jobs != 5'd0;

  wire pkt_valid;
  wire pkt_room;
  wire [6:0] pkt_index;
  wire [JOB_W-1:0] pkt_job;
  wire [SLOT_W-1:0] pkt_slot;
  wire [`BSR_QPN_W-1:0] pkt_qpn;
  wire [1:0] pkt_kind;
  wire [7:0] pkt_opcode;
  wire [PSN_W-1:0] pkt_psn;
  wire [MSN_W-1:0] pkt_msn;
  wire [`BSR_ADDR_W-1:0] pkt_va;
  wire [`BSR_PKTLEN_W-1:0] pkt_len;
  wire [`BSR_KEY_W-1:0] pkt_key;
  wire [`BSR_PD_W-1:0] pkt_pd;
  wire [`BSR_ACC_W-1:0] pkt_access;
  wire pkt_last;
  wire [63:0] pkt_orig;
  wire [3:0] pkt_ring_index;
  wire [7:0] pkt_req_opcode;
  wire [63:0] pkt_swap;
  wire [63:0] pkt_cmp;

  wire rw_valid;
  wire rw_ready;
  wire [JOB_W-1:0] rw_job;
  wire [`BSR_QPN_W-1:0] rw_qpn;
  wire [3:0] rw_index;
  wire [127:0] rw_entry;
  wire rw_done_valid;
  wire [JOB_W-1:0] rw_done_job;

  wire dr_valid;
  wire dr_ready;
  wire [JOB_W-1:0] dr_job;
  wire [`BSR_QPN_W-1:0] dr_qpn;
  wire [PSN_W-1:0] dr_psn;
  wire dr_atomic;
  wire dr_res_valid;
  wire [JOB_W-1:0] dr_res_job;
  wire dr_res_match;
  wire [63:0] dr_res_orig;

  wire end_valid;
  wire end_ready;
  wire [JOB_W-1:0] end_job;
  wire end_err;
  wire fail_valid;
  wire [JOB_W-1:0] fail_job;
  wire [NUM_JOBS-1:0] kill_jobs;

  bsr_resp_rd_jobs #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_jobs (
      .clk(clk),
      .rst(rst),
      .s_alloc_valid(alloc),
      .s_alloc_kind(alloc_kind),
      .s_alloc_slot(s2_slot_reg),
      .s_alloc_qpn(s2_qpn_reg),
      .s_alloc_pd(cfg_pd),
      .s_alloc_pmtu(cfg_pmtu),
      .s_alloc_opcode(s2_opcode_reg),
      .s_alloc_psn(s2_psn_reg),
      .s_alloc_msn(s2_msn_reg),
      .s_alloc_va(s2_va_reg),
      .s_alloc_rkey(s2_rkey_reg),
      .s_alloc_len(s2_len_reg),
      .s_alloc_swap(s2_swap_reg),
      .s_alloc_cmp(s2_cmp_reg),
      .s_alloc_ring_index(ring_idx),
      .s_alloc_pred_valid(q_jobs != 5'd0),
      .s_alloc_pred(q_tail),
      .s_alloc_fence_wait(f_valid),
      .s_alloc_wait_seq(s2_seq_reg),
      .m_free_index(free_index),
      .m_free_count(free_count),
      .s_leave_valid(leave_valid),
      .s_leave_slot(s2_slot_reg),
      .s_msn_valid(msn_valid),
      .s_msn_slot(s2_slot_reg),
      .s_msn(s2_msn_reg),
      .s_msn_seq(s2_seq_reg),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .m_pkt_valid(pkt_valid),
      .s_pkt_room(pkt_room),
      .m_pkt_job(pkt_job),
      .m_pkt_slot(pkt_slot),
      .m_pkt_qpn(pkt_qpn),
      .m_pkt_kind(pkt_kind),
      .m_pkt_opcode(pkt_opcode),
      .m_pkt_psn(pkt_psn),
      .m_pkt_msn(pkt_msn),
      .m_pkt_va(pkt_va),
      .m_pkt_len(pkt_len),
      .m_pkt_key(pkt_key),
      .m_pkt_pd(pkt_pd),
      .m_pkt_access(pkt_access),
      .m_pkt_last(pkt_last),
      .m_pkt_orig(pkt_orig),
      .m_pkt_ring_index(pkt_ring_index),
      .m_pkt_req_opcode(pkt_req_opcode),
      .m_pkt_swap(pkt_swap),
      .m_pkt_cmp(pkt_cmp),
      .m_rw_valid(rw_valid),
      .m_rw_ready(rw_ready),
      .m_rw_job(rw_job),
      .m_rw_qpn(rw_qpn),
      .m_rw_index(rw_index),
      .m_rw_entry(rw_entry),
      .s_rw_done_valid(rw_done_valid),
      .s_rw_done_job(rw_done_job),
      .m_dr_valid(dr_valid),
      .m_dr_ready(dr_ready),
      .m_dr_job(dr_job),
      .m_dr_qpn(dr_qpn),
      .m_dr_psn(dr_psn),
      .m_dr_atomic(dr_atomic),
      .s_dr_res_valid(dr_res_valid),
      .s_dr_res_job(dr_res_job),
      .s_dr_res_match(dr_res_match),
      .s_dr_res_orig(dr_res_orig),
      .s_end_valid(end_valid),
      .s_end_ready(end_ready),
      .s_end_job(end_job),
      .s_end_err(end_err),
      .s_fail_valid(fail_valid),
      .s_fail_job(fail_job),
      .kill_jobs(kill_jobs),
      .m_jend_valid(jend_valid),
      .m_jend_ready(jend_ready),
      .m_jend_slot(jend_slot),
      .m_jend_qpn(jend_qpn),
      .m_jend_new(jend_new),
      .m_jend_err(jend_err)
  );

  // packet queue, payload reads and output
  wire ax_valid;
  wire ax_ready;
  wire [6:0] ax_packet;
  wire ax_ok;
  wire [`BSR_ADDR_W-1:0] ax_iova;
  wire ax_res_valid;
  wire ax_res_ready;
  wire [6:0] ax_res_packet;
  wire [63:0] ax_res_orig;
  wire ax_res_err;
  wire pay_nak_err;

  bsr_resp_rd_pay #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_pay (
      .clk(clk),
      .rst(rst),
      .s_pkt_valid(pkt_valid),
      .s_pkt_room(pkt_room),
      .m_pkt_index(pkt_index),
      .s_pkt_job(pkt_job),
      .s_pkt_slot(pkt_slot),
      .s_pkt_qpn(pkt_qpn),
      .s_pkt_kind(pkt_kind),
      .s_pkt_opcode(pkt_opcode),
      .s_pkt_psn(pkt_psn),
      .s_pkt_msn(pkt_msn),
      .s_pkt_va(pkt_va),
      .s_pkt_len(pkt_len),
      .s_pkt_key(pkt_key),
      .s_pkt_pd(pkt_pd),
      .s_pkt_access(pkt_access),
      .s_pkt_last(pkt_last),
      .s_pkt_orig(pkt_orig),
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
      .m_ax_valid(ax_valid),
      .m_ax_ready(ax_ready),
      .m_ax_packet(ax_packet),
      .m_ax_ok(ax_ok),
      .m_ax_iova(ax_iova),
      .s_ax_res_valid(ax_res_valid),
      .s_ax_res_ready(ax_res_ready),
      .s_ax_res_packet(ax_res_packet),
      .s_ax_res_orig(ax_res_orig),
      .s_ax_res_err(ax_res_err),
      .m_rd_req_valid(m_pay_rd_req_valid),
      .m_rd_req_ready(m_pay_rd_req_ready),
      .m_rd_req_addr(m_pay_rd_req_addr),
      .m_rd_req_len(m_pay_rd_req_len),
      .m_rd_req_tag(m_pay_rd_req_tag),
      .s_rd_valid(s_pay_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .m_txbuf_rd_data(m_txbuf_rd_data),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_data(ack_data),
      .m_td_valid(m_td_valid),
      .m_td_ready(m_td_ready),
      .m_td_data(m_td_data),
      .s_td_done(s_td_done),
      .m_end_valid(end_valid),
      .m_end_ready(end_ready),
      .m_end_job(end_job),
      .m_end_err(end_err),
      .m_fail_valid(fail_valid),
      .m_fail_job(fail_job),
      .kill_jobs(kill_jobs),
      .stat_nak_err(pay_nak_err)
  );

  // atomic unit and response ring
  bsr_resp_rd_atomic #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_atomic (
      .clk(clk),
      .rst(rst),
      .cfg_resp_base(cfg_resp_base),
      .s_rw_valid(rw_valid),
      .s_rw_ready(rw_ready),
      .s_rw_job(rw_job),
      .s_rw_qpn(rw_qpn),
      .s_rw_index(rw_index),
      .s_rw_entry(rw_entry),
      .m_rw_done_valid(rw_done_valid),
      .m_rw_done_job(rw_done_job),
      .s_dr_valid(dr_valid),
      .s_dr_ready(dr_ready),
      .s_dr_job(dr_job),
      .s_dr_qpn(dr_qpn),
      .s_dr_psn(dr_psn),
      .s_dr_atomic(dr_atomic),
      .m_dr_res_valid(dr_res_valid),
      .m_dr_res_job(dr_res_job),
      .m_dr_res_match(dr_res_match),
      .m_dr_res_orig(dr_res_orig),
      .s_ai_valid(pkt_valid && pkt_kind == 2'd1),
      .s_ai_packet(pkt_index),
      .s_ai_job(pkt_job),
      .s_ai_qpn(pkt_qpn),
      .s_ai_index(pkt_ring_index),
      .s_ai_psn(pkt_psn),
      .s_ai_opcode(pkt_req_opcode),
      .s_ai_swap(pkt_swap),
      .s_ai_cmp(pkt_cmp),
      .s_ax_valid(ax_valid),
      .s_ax_ready(ax_ready),
      .s_ax_packet(ax_packet),
      .s_ax_ok(ax_ok),
      .s_ax_iova(ax_iova),
      .m_ax_res_valid(ax_res_valid),
      .m_ax_res_ready(ax_res_ready),
      .m_ax_res_packet(ax_res_packet),
      .m_ax_res_orig(ax_res_orig),
      .m_ax_res_err(ax_res_err),
      .m_rd_req_valid(m_ring_rd_req_valid),
      .m_rd_req_ready(m_ring_rd_req_ready),
      .m_rd_req_addr(m_ring_rd_req_addr),
      .m_rd_req_len(m_ring_rd_req_len),
      .m_rd_req_tag(m_ring_rd_req_tag),
      .s_rd_valid(s_ring_rd_valid),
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
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_ring_wr_err_valid),
      .s_wr_err_ready(s_ring_wr_err_ready),
      .s_wr_err_tag(s_ring_wr_err_tag),
      .m_qperr_valid(ring_qperr_valid),
      .m_qperr_ready(ring_qperr_ready),
      .m_qperr_qpn(ring_qperr_qpn)
  );

  wire unused_ok = &{1'b0, s_ring_wr_err_seq, 1'b0};

  assign stat_nak_seq = td_push && td_syn == SYN_NAK_SEQ;
  assign stat_rnr = td_push && td_syn[7:5] == `BSR_SYN_RNR;
  assign stat_nak_err = td_push && td_syn[7:5] == `BSR_SYN_NAK && td_syn != SYN_NAK_SEQ ||
      pay_nak_err;

  // Hold ready until valid falls or the slot changes, because the cache waits
  // for the ready of every owner at once. A new slot is a new fill.
  always @(posedge clk) begin
    if (rst) begin
      fill_state_reg <= MT_IDLE;
    end else if (!s_fill_valid || (fill_state_reg == MT_DONE && !fill_taken)) begin
      fill_state_reg <= MT_IDLE;
    end else if (fill_do) begin
      fill_state_reg <= MT_DONE;
    end
  end

  always @(posedge clk) begin
    if (fill_do) begin
      fill_slot_reg <= s_fill_slot;
    end
    if (wb_read) begin
      wb_slot_reg <= s_wb_slot;
    end
  end

  assign s_fill_ready = fill_taken;

  // writeback read
  always @(posedge clk) begin
    if (rst) begin
      wb_state_reg <= MT_IDLE;
    end else begin
      case (wb_state_reg)
        MT_IDLE: begin
          if (wb_read) begin
            wb_state_reg <= MT_READ;
          end
        end
        MT_READ: begin
          wb_state_reg <= MT_DONE;
        end
        default: begin
          if (!s_wb_valid || s_wb_slot != wb_slot_reg) begin
            wb_state_reg <= MT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wb_state_reg == MT_READ) begin
      wb_data_reg <= ram_rdata[SLICE_W-1:0];
    end
  end

  assign s_wb_ready = wb_state_reg == MT_DONE && s_wb_valid && s_wb_slot == wb_slot_reg;
  assign s_wb_data  = wb_data_reg;

endmodule
