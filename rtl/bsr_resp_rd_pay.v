// Responder packet queue and payload buffer

`include "bsr_defs.vh"

module bsr_resp_rd_pay #(
    parameter NUM_JOBS = 32,
    parameter JOB_W = 5
) (
    input wire clk,
    input wire rst,

    // packets from the job engine
    input wire s_pkt_valid,
    output wire s_pkt_room,
    output wire [`BSR_RRD_PKT_W-1:0] m_pkt_index,
    input wire [JOB_W-1:0] s_pkt_job,
    input wire [`BSR_SLOT_W-1:0] s_pkt_slot,
    input wire [`BSR_QPN_W-1:0] s_pkt_qpn,
    input wire [`BSR_RRD_KIND_W-1:0] s_pkt_kind,
    input wire [`BSR_RRD_OPCODE_W-1:0] s_pkt_opcode,
    input wire [`BSR_PSN_W-1:0] s_pkt_psn,
    input wire [`BSR_MSN_W-1:0] s_pkt_msn,
    input wire [`BSR_ADDR_W-1:0] s_pkt_va,
    input wire [`BSR_PKTLEN_W-1:0] s_pkt_len,
    input wire [`BSR_KEY_W-1:0] s_pkt_key,
    input wire [`BSR_PD_W-1:0] s_pkt_pd,
    input wire [`BSR_ACC_W-1:0] s_pkt_access,
    input wire s_pkt_last,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_pkt_orig,

    // translation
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

    // atomics
    output wire m_ax_valid,
    input wire m_ax_ready,
    output wire [`BSR_RRD_PKT_W-1:0] m_ax_packet,
    output wire m_ax_ok,
    output wire [`BSR_ADDR_W-1:0] m_ax_iova,
    input wire s_ax_res_valid,
    output wire s_ax_res_ready,
    input wire [`BSR_RRD_PKT_W-1:0] s_ax_res_packet,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_ax_res_orig,
    input wire s_ax_res_err,

    // payload reads
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // payload buffer read by the encapsulation
    input wire s_txbuf_rd_valid,
    input wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [`BSR_DATA_W-1:0] m_txbuf_rd_data,

    // ACK and NAK descriptors
    input wire s_ack_valid,
    output wire s_ack_ready,
    input wire [`BSR_TD_W-1:0] s_ack_data,

    // descriptors to the encapsulation
    output wire m_td_valid,
    input wire m_td_ready,
    output wire [`BSR_TD_W-1:0] m_td_data,
    input wire s_td_done,

    // job ends and failures
    output wire m_end_valid,
    input wire m_end_ready,
    output wire [JOB_W-1:0] m_end_job,
    output wire m_end_err,
    output wire m_fail_valid,
    output wire [JOB_W-1:0] m_fail_job,
    input wire [NUM_JOBS-1:0] kill_jobs,

    output wire stat_nak_err
);

  localparam PKT_N = 128;
  localparam PKT_W = 7;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam BEAT_BYTES = `BSR_KEEP_W;
  localparam ROW_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam ROWS = 1 << ROW_W;
  localparam LEN_W = `BSR_PKTLEN_W;
  localparam BUF_AW = `BSR_BUF_AW;
  localparam BEATS_W = 8;
  localparam integer ROOM_BEATS_INT = 2 * ((4096 >> BEAT_LOG2) + 1);
  localparam [ROW_W:0] ROOM_BEATS = ROOM_BEATS_INT[ROW_W:0];
  localparam [LEN_W-1:0] PAGE_BYTES = 13'd4096;

  // packet kinds
  localparam [1:0] PK_READ = 2'd0;
  localparam [1:0] PK_ATOMIC = 2'd1;
  localparam [1:0] PK_REPLAY = 2'd2;
  localparam [1:0] PK_MARKER = 2'd3;

  // packet errors
  localparam [1:0] PE_NONE = 2'd0;
  localparam [1:0] PE_ACCESS = 2'd1;
  localparam [1:0] PE_OP = 2'd2;

  localparam [7:0] SYN_ACK = {`BSR_SYN_ACK, `BSR_CREDIT_INVALID};
  localparam [7:0] SYN_REM_ACCESS = {`BSR_SYN_NAK, `BSR_NAK_REM_ACCESS};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};

  // queue pointers and per-packet state
  reg [PKT_W:0] tail_reg;
  reg [PKT_W:0] head_reg;
  reg [2:0] owed_reg[0:PKT_N-1];
  reg [1:0] perr_reg[0:PKT_N-1];
  reg chunk_seen_reg[0:PKT_N-1];
  wire [PKT_W:0] queued = tail_reg - head_reg;
  wire [PKT_W-1:0] tail = tail_reg[PKT_W-1:0];
  wire [PKT_W-1:0] head = head_reg[PKT_W-1:0];

  // payload ring reservation
  reg [ROW_W-1:0] ring_row_reg;
  reg [ROW_W:0] ring_used_reg;
  wire [ROW_W:0] ring_free_beats;

  wire has_data = s_pkt_kind == PK_READ && s_pkt_len != {LEN_W{1'b0}};
  wire [LEN_W:0] len_beats_sum = {1'b0, s_pkt_len} + (BEAT_BYTES - 1);
  wire [LEN_W:0] len_rows = len_beats_sum >> BEAT_LOG2;
  wire [BEATS_W-1:0] pkt_beats = has_data ? len_rows[BEATS_W-1:0] + 1'b1 : {BEATS_W{1'b0}};
  wire [11:0] to_boundary = 12'd0 - s_pkt_va[11:0];
  wire pkt_two = has_data && s_pkt_va[11:0] != 12'd0 && {1'b0, to_boundary} < s_pkt_len;
  wire [2:0] pkt_owed = (s_pkt_kind == PK_ATOMIC) ? 3'd1 : !has_data ? 3'd0 : pkt_two ? 3'd2 : 3'd1;
  wire needs_xlate = has_data || s_pkt_kind == PK_ATOMIC;

  // room for this packet and the one being issued
  wire xlate_room;
  assign s_pkt_room  = queued <= PKT_N - 2 && ring_free_beats >= ROOM_BEATS && xlate_room;
  assign m_pkt_index = tail;

  // packet descriptor fields
  localparam DESC_W = JOB_W + `BSR_SLOT_W + 2 + 8 + `BSR_PSN_W + `BSR_MSN_W + LEN_W + 1 + BEATS_W;
  wire [DESC_W-1:0] desc_in = {
    s_pkt_job,
    s_pkt_slot,
    s_pkt_kind,
    s_pkt_opcode,
    s_pkt_psn,
    s_pkt_msn,
    s_pkt_len,
    s_pkt_last,
    pkt_beats
  };
  wire [DESC_W-1:0] desc_out;
  reg head_read;

  bsr_ram_1r1w #(
      .DEPTH(PKT_N),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_pkt_valid),
      .wr_addr(tail),
      .wr_data(desc_in),
      .rd_en(head_read),
      .rd_addr(head),
      .rd_data(desc_out)
  );

  // translation work, one entry per packet
  localparam XQ_W = PKT_W + 1 + 1 + `BSR_ADDR_W + LEN_W + `BSR_KEY_W + `BSR_PD_W + `BSR_ACC_W +
      `BSR_QPN_W;
  wire xq_valid;
  wire xq_ready;
  wire [XQ_W-1:0] xq_out;
  wire [$clog2(8+1)-1:0] xq_count;

  bsr_fifo #(
      .WIDTH(XQ_W),
      .DEPTH(8)
  ) u_xlate_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_pkt_valid && needs_xlate),
      .s_ready(),
      .s_data({
        tail,
        s_pkt_kind == PK_ATOMIC,
        pkt_two,
        s_pkt_va,
        s_pkt_len,
        s_pkt_key,
        s_pkt_pd,
        s_pkt_access,
        s_pkt_qpn
      }),
      .m_valid(xq_valid),
      .m_ready(xq_ready),
      .m_data(xq_out),
      .count(xq_count)
  );

  assign xlate_room = xq_count <= 8 - 2;

  wire [PKT_W-1:0] xq_pkt;
  wire xq_atomic;
  wire xq_two;
  wire [`BSR_ADDR_W-1:0] xq_va;
  wire [LEN_W-1:0] xq_len;
  wire [`BSR_KEY_W-1:0] xq_key;
  wire [`BSR_PD_W-1:0] xq_pd;
  wire [`BSR_ACC_W-1:0] xq_access;
  wire [`BSR_QPN_W-1:0] xq_qpn;

  assign {xq_pkt, xq_atomic, xq_two, xq_va, xq_len, xq_key, xq_pd, xq_access, xq_qpn} = xq_out;

  // send one check per chunk
  reg xq_phase_reg;
  wire [11:0] xq_first_len = 12'd0 - xq_va[11:0];
  wire [LEN_W-1:0] xq_chunk0 = xq_two ? {1'b0, xq_first_len} : xq_len;
  wire [`BSR_ADDR_W-1:0] xq_va1 = {xq_va[`BSR_ADDR_W-1:12] + 1'b1, 12'd0};
  wire xq_fire = xq_valid && m_mchk_ready;

  assign xq_ready = xq_fire && (xq_phase_reg || !xq_two);

  always @(posedge clk) begin
    if (rst) begin
      xq_phase_reg <= 1'b0;
    end else if (xq_ready) begin
      xq_phase_reg <= 1'b0;
    end else if (xq_fire) begin
      xq_phase_reg <= 1'b1;
    end
  end

  assign m_mchk_valid = xq_valid;
  assign m_mchk_key = xq_key;
  assign m_mchk_pd = xq_pd;
  assign m_mchk_access = xq_access;
  assign m_mchk_va = xq_phase_reg ? xq_va1 : xq_va;
  assign m_mchk_len = xq_atomic ? 32'd8 : {{(`BSR_LEN_W - LEN_W) {1'b0}},
                                           xq_phase_reg ? xq_len - xq_chunk0 : xq_chunk0};
  assign m_mchk_qpn = xq_qpn;
  assign m_mchk_tag = {1'b1, xq_pkt};

  // per-packet translation facts
  localparam XI_W = 1 + 1 + 12 + LEN_W + ROW_W;
  wire [XI_W-1:0] xinfo_out;
  wire mres_take = s_mres_valid && s_mres_ready;
  wire [PKT_W-1:0] mres_pkt = s_mres_tag[PKT_W-1:0];

  bsr_ram_1r1w #(
      .DEPTH(PKT_N),
      .WIDTH(XI_W)
  ) u_xinfo_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_pkt_valid),
      .wr_addr(tail),
      .wr_data({s_pkt_kind == PK_ATOMIC, pkt_two, s_pkt_va[11:0], s_pkt_len, ring_row_reg}),
      .rd_en(mres_take),
      .rd_addr(mres_pkt),
      .rd_data(xinfo_out)
  );

  // result stage
  reg r1_valid_reg;
  reg [PKT_W-1:0] r1_pkt_reg;
  reg [`BSR_MCHK_W-1:0] r1_status_reg;
  reg [`BSR_ADDR_W-1:0] r1_iova_reg;
  reg [21:0] r1_page_left_reg;
  reg r1_phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= mres_take;
    end
  end

  always @(posedge clk) begin
    if (mres_take) begin
      r1_pkt_reg <= mres_pkt;
      r1_status_reg <= s_mres_status;
      r1_iova_reg <= s_mres_iova;
      r1_page_left_reg <= s_mres_page_left;
      r1_phase_reg <= chunk_seen_reg[mres_pkt];
    end
  end

  wire r1_atomic;
  wire r1_two;
  wire [11:0] r1_va_low;
  wire [LEN_W-1:0] r1_len;
  wire [ROW_W-1:0] r1_row;

  assign {r1_atomic, r1_two, r1_va_low, r1_len, r1_row} = xinfo_out;

  // cut the chunk into pieces at the page and the 4 KB boundary of its host address
  wire [11:0] r1_first_len = 12'd0 - r1_va_low;
  wire [LEN_W-1:0] r1_chunk0 = r1_two ? {1'b0, r1_first_len} : r1_len;
  wire [LEN_W-1:0] r1_chunk = r1_phase_reg ? r1_len - r1_chunk0 : r1_chunk0;
  wire [LEN_W-1:0] r1_iova_room = PAGE_BYTES - {1'b0, r1_iova_reg[11:0]};
  wire [21:0] r1_chunk_wide = {{(22 - LEN_W) {1'b0}}, r1_chunk};
  wire [LEN_W-1:0] r1_page_room = (r1_page_left_reg < r1_chunk_wide) ?
      r1_page_left_reg[LEN_W-1:0] : r1_chunk;
  wire [LEN_W-1:0] r1_piece0 = (r1_iova_room < r1_page_room) ? r1_iova_room : r1_page_room;
  wire [LEN_W-1:0] r1_piece1 = r1_chunk - r1_piece0;
  wire r1_ok = r1_status_reg == `BSR_MCHK_OK;
  wire [1:0] r1_pieces = !r1_ok || r1_atomic ? 2'd0 : (r1_piece1 == {LEN_W{1'b0}}) ? 2'd1 : 2'd2;

  // The second chunk starts on a 4 KB boundary of its own host address, at the lane that
  // follows the first chunk, so its ring place follows from its own address.
  wire [BEAT_LOG2-1:0] r1_lane0 = r1_phase_reg ? r1_iova_reg[BEAT_LOG2-1:0] -
      r1_chunk0[BEAT_LOG2-1:0] : r1_iova_reg[BEAT_LOG2-1:0];
  wire [BUF_AW-1:0] r1_payoff = {r1_row, r1_lane0};
  wire [BUF_AW-1:0] r1_ring = r1_phase_reg ? r1_payoff + {{(BUF_AW - LEN_W) {1'b0}}, r1_chunk0} :
      r1_payoff;

  // payload offsets
  wire [BUF_AW-1:0] payoff_out;

  bsr_ram_1r1w #(
      .DEPTH(PKT_N),
      .WIDTH(BUF_AW)
  ) u_payoff_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(r1_valid_reg && !r1_phase_reg && !r1_atomic),
      .wr_addr(r1_pkt_reg),
      .wr_data(r1_payoff),
      .rd_en(head_read),
      .rd_addr(head),
      .rd_data(payoff_out)
  );

  // payload reads and buffer
  wire [$clog2(8+1)-1:0] pq_count;
  wire data_done;
  wire [PKT_W-1:0] data_pkt;

  bsr_resp_rd_read u_read (
      .clk(clk),
      .rst(rst),
      .s_piece_valid(r1_valid_reg && r1_pieces != 2'd0),
      .s_piece_pkt(r1_pkt_reg),
      .s_piece_iova(r1_iova_reg),
      .s_piece_len0(r1_piece0),
      .s_piece_len1(r1_piece1),
      .s_piece_count(r1_pieces),
      .s_piece_ring(r1_ring),
      .piece_queued(pq_count),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .data_done(data_done),
      .data_pkt(data_pkt),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .m_txbuf_rd_data(m_txbuf_rd_data)
  );

  // atomics after translation
  wire [$clog2(4+1)-1:0] aq_count;

  bsr_fifo #(
      .WIDTH(PKT_W + 1 + `BSR_ADDR_W),
      .DEPTH(4)
  ) u_atomic_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(r1_valid_reg && r1_atomic),
      .s_ready(),
      .s_data({r1_pkt_reg, r1_ok, r1_iova_reg}),
      .m_valid(m_ax_valid),
      .m_ready(m_ax_ready),
      .m_data({m_ax_packet, m_ax_ok, m_ax_iova}),
      .count(aq_count)
  );

  assign s_mres_ready = pq_count <= 8 - 2 && aq_count <= 4 - 2 && !rst;

  // per-packet work owed and errors
  wire ax_res_take = s_ax_res_valid && s_ax_res_ready;
  wire [PKT_W-1:0] ax_pkt = s_ax_res_packet;
  wire data_on_r1 = data_done && data_pkt == r1_pkt_reg;
  wire ax_on_r1 = ax_res_take && ax_pkt == r1_pkt_reg;
  wire ax_on_data = ax_res_take && data_done && ax_pkt == data_pkt;
  wire [2:0] r1_owed = owed_reg[r1_pkt_reg] + {1'b0, r1_pieces} - {2'd0, !r1_atomic} -
      {2'd0, data_on_r1} - {2'd0, ax_on_r1};
  wire [2:0] data_owed = owed_reg[data_pkt] - 3'd1 - {2'd0, ax_on_data};
  wire [2:0] ax_owed = owed_reg[ax_pkt] - 3'd1;

  // Each source updates only its own packet, and a packet named by several sources takes
  // the sum once, from the first of them below.
  always @(posedge clk) begin
    if (ax_res_take && !(r1_valid_reg && ax_on_r1) && !ax_on_data) begin
      owed_reg[ax_pkt] <= ax_owed;
    end
    if (ax_res_take && s_ax_res_err && perr_reg[ax_pkt] == PE_NONE) begin
      perr_reg[ax_pkt] <= PE_OP;
    end
    if (data_done && !(r1_valid_reg && data_on_r1)) begin
      owed_reg[data_pkt] <= data_owed;
    end
    if (data_done && s_rd_err && perr_reg[data_pkt] == PE_NONE) begin
      perr_reg[data_pkt] <= PE_OP;
    end
    if (r1_valid_reg) begin
      owed_reg[r1_pkt_reg] <= r1_owed;
      if (!r1_ok) begin
        perr_reg[r1_pkt_reg] <= PE_ACCESS;
      end
    end
    if (mres_take) begin
      chunk_seen_reg[mres_pkt] <= 1'b1;
    end
    if (s_pkt_valid) begin
      owed_reg[tail] <= pkt_owed;
      perr_reg[tail] <= PE_NONE;
      chunk_seen_reg[tail] <= 1'b0;
    end
  end

  // original values of atomics and replays
  wire [63:0] orig_out;
  wire replay_write = s_pkt_valid && s_pkt_kind == PK_REPLAY;

  bsr_ram_1r1w #(
      .DEPTH(PKT_N),
      .WIDTH(64)
  ) u_orig_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(replay_write || ax_res_take),
      .wr_addr(replay_write ? tail : s_ax_res_packet),
      .wr_data(replay_write ? s_pkt_orig : s_ax_res_orig),
      .rd_en(head_read),
      .rd_addr(head),
      .rd_data(orig_out)
  );

  assign s_ax_res_ready = !replay_write && !rst;

  // head of the packet queue
  reg out_valid_reg;
  reg [JOB_W-1:0] out_job_reg;
  reg [1:0] out_err_reg;
  reg out_skip_reg;
  reg out_last_reg;
  reg [BEATS_W-1:0] out_beats_reg;
  reg [`BSR_TD_W-1:0] out_td_reg;
  reg head_wait_reg;

  wire head_ready = queued != {(PKT_W + 1) {1'b0}} && owed_reg[head] == 3'd0;

  always @(*) begin
    head_read = head_ready && !out_valid_reg && !head_wait_reg;
  end

  wire [JOB_W-1:0] h_job;
  wire [`BSR_SLOT_W-1:0] h_slot;
  wire [1:0] h_kind;
  wire [7:0] h_opcode;
  wire [`BSR_PSN_W-1:0] h_psn;
  wire [`BSR_MSN_W-1:0] h_msn;
  wire [LEN_W-1:0] h_len;
  wire h_last;
  wire [BEATS_W-1:0] h_beats;

  assign {h_job, h_slot, h_kind, h_opcode, h_psn, h_msn, h_len, h_last, h_beats} = desc_out;

  wire [1:0] h_err = perr_reg[head];
  wire h_nak = h_err != PE_NONE;
  reg [`BSR_TD_W-1:0] h_td;

  always @(*) begin
    h_td = {`BSR_TD_W{1'b0}};
    h_td[`BSR_PH_OPCODE] = h_nak ? `BSR_OP_ACK : h_opcode;
    h_td[`BSR_PH_PSN] = h_psn;
    h_td[`BSR_PH_SYN] = (h_err == PE_ACCESS) ? SYN_REM_ACCESS : (h_err == PE_OP) ? SYN_REM_OP :
        SYN_ACK;
    h_td[`BSR_PH_MSN] = h_msn;
    h_td[`BSR_PH_ORIG] = (h_kind == PK_ATOMIC || h_kind == PK_REPLAY) ? orig_out : 64'd0;
    h_td[`BSR_PH_PAYLEN] = h_nak ? {LEN_W{1'b0}} : h_len;
    h_td[`BSR_PH_PAYOFF] = h_nak || h_beats == {BEATS_W{1'b0}} ? 17'd0 :
        {{(17 - BUF_AW) {1'b0}}, payoff_out};
    h_td[`BSR_TD_SLOT] = h_slot;
  end

  // register the head one cycle after its read
  always @(posedge clk) begin
    if (rst) begin
      head_wait_reg <= 1'b0;
    end else begin
      head_wait_reg <= head_read;
    end
  end

  // done queue: buffer beats of every descriptor in the order it was taken
  wire done_valid;
  wire done_pop;
  wire [BEATS_W:0] done_head;
  wire [$clog2(64+1)-1:0] done_count;
  wire done_room = done_count <= 64 - 2;

  // outputs
  wire end_room;
  wire out_ok = done_room && (!out_last_reg || end_room);
  wire ack_take = s_ack_valid && m_td_ready && done_room;
  wire out_take = out_valid_reg && !out_skip_reg && !s_ack_valid && out_ok && m_td_ready;
  wire out_skip = out_valid_reg && out_skip_reg && !s_ack_valid && out_ok;
  wire out_leave = out_take || out_skip;
  wire end_push = out_leave && out_last_reg;

  assign s_ack_ready = ack_take;
  assign m_td_valid  = s_ack_valid ? done_room : out_valid_reg && !out_skip_reg && out_ok;
  assign m_td_data   = s_ack_valid ? s_ack_data : out_td_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (head_wait_reg) begin
      out_valid_reg <= 1'b1;
    end else if (out_leave) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_wait_reg) begin
      out_job_reg <= h_job;
      out_err_reg <= h_err;
      out_skip_reg <= h_kind == PK_MARKER || kill_jobs[h_job];
      out_last_reg <= h_last;
      out_beats_reg <= h_beats;
      out_td_reg <= h_td;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {(PKT_W + 1) {1'b0}};
      tail_reg <= {(PKT_W + 1) {1'b0}};
    end else begin
      if (out_leave) begin
        head_reg <= head_reg + 1'b1;
      end
      if (s_pkt_valid) begin
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  bsr_fifo #(
      .WIDTH(BEATS_W + 1),
      .DEPTH(64)
  ) u_done_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(ack_take || out_leave),
      .s_ready(),
      .s_data(ack_take ? {1'b0, {BEATS_W{1'b0}}} : {out_skip, out_beats_reg}),
      .m_valid(done_valid),
      .m_ready(done_pop),
      .m_data(done_head),
      .count(done_count)
  );

  // free ring space in order, at the done pulse or at once for a skipped packet
  reg [7:0] pulses_reg;
  wire done_skip = done_head[BEATS_W];
  wire pulse_use = done_valid && !done_skip && (pulses_reg != 8'd0 || s_td_done);

  assign done_pop = done_valid && (done_skip || pulse_use);

  always @(posedge clk) begin
    if (rst) begin
      pulses_reg <= 8'd0;
    end else begin
      pulses_reg <= pulses_reg + {7'd0, s_td_done} - {7'd0, pulse_use};
    end
  end

  wire [BEATS_W-1:0] freed = done_pop ? done_head[BEATS_W-1:0] : {BEATS_W{1'b0}};
  wire [BEATS_W-1:0] reserved = s_pkt_valid ? pkt_beats : {BEATS_W{1'b0}};

  assign ring_free_beats = ROWS[ROW_W:0] - ring_used_reg;

  always @(posedge clk) begin
    if (rst) begin
      ring_row_reg  <= {ROW_W{1'b0}};
      ring_used_reg <= {(ROW_W + 1) {1'b0}};
    end else begin
      ring_row_reg <= ring_row_reg + {{(ROW_W - BEATS_W) {1'b0}}, reserved};
      ring_used_reg <= ring_used_reg + {{(ROW_W + 1 - BEATS_W) {1'b0}}, reserved} -
          {{(ROW_W + 1 - BEATS_W) {1'b0}}, freed};
    end
  end

  // job ends
  wire [$clog2(4+1)-1:0] end_count;

  bsr_fifo #(
      .WIDTH(JOB_W + 1),
      .DEPTH(4)
  ) u_end_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(end_push),
      .s_ready(),
      .s_data({out_job_reg, out_err_reg != PE_NONE && !out_skip_reg}),
      .m_valid(m_end_valid),
      .m_ready(m_end_ready),
      .m_data({m_end_job, m_end_err}),
      .count(end_count)
  );

  assign end_room = end_count <= 4 - 1;

  // a NAK in place of a response stops the job and the QP
  assign m_fail_valid = out_take && out_err_reg != PE_NONE;
  assign m_fail_job = out_job_reg;
  assign stat_nak_err = m_fail_valid;

  wire unused_ok = &{1'b0, s_mres_tag[7], len_rows[LEN_W:BEATS_W], 1'b0};

endmodule
