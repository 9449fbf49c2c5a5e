// Requester transmit sessions and segmenter

`include "bsr_defs.vh"

module bsr_req_tx_sess #(
    parameter NUM_SESS = 16,
    parameter SESS_W = 4,
    parameter PKT_W = 566,
    parameter AP_SEQ_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [`BSR_TXS_REC_CAP_W-1:0] cfg_rec_cap,
    input wire                          rec_free,

    // session create, forwards and release from the item pipeline
    input wire                          create_valid,
    input wire [            SESS_W-1:0] create_index,
    input wire [        `BSR_QPN_W-1:0] create_qpn,
    input wire [       `BSR_SLOT_W-1:0] create_slot,
    input wire [   `BSR_TXS_PMTU_W-1:0] create_pmtu,
    input wire [         `BSR_PD_W-1:0] create_pd,
    input wire [       `BSR_ADDR_W-1:0] create_sq_base,
    input wire [ `BSR_TXS_SQ_LOG_W-1:0] create_sq_log,
    input wire [`BSR_TXS_QUANTUM_W-1:0] create_quantum,
    input wire [        `BSR_IDX_W-1:0] create_prod,
    input wire [        `BSR_IDX_W-1:0] create_tx,
    input wire [        `BSR_IDX_W-1:0] create_new,
    input wire [        `BSR_PSN_W-1:0] create_psn,
    input wire [        `BSR_SSN_W-1:0] create_ssn,
    input wire [        `BSR_LEN_W-1:0] create_offset,
    input wire [        `BSR_SSN_W-1:0] create_retired,
    input wire [        `BSR_PSN_W-1:0] create_una,
    input wire [    `BSR_TXS_GEN_W-1:0] create_gen,
    input wire [    `BSR_TXS_ORD_W-1:0] create_max_ord,
    input wire [    `BSR_TXS_ORD_W-1:0] create_ord_started,
    input wire [    `BSR_TXS_ORD_W-1:0] create_ord_done,
    input wire                          create_resend,

    input wire                      fwd_prod_valid,
    input wire                      fwd_credit_valid,
    input wire                      fwd_pos_valid,
    input wire                      fwd_stop_valid,
    input wire [        SESS_W-1:0] fwd_index,
    input wire [    `BSR_IDX_W-1:0] fwd_prod,
    input wire [    `BSR_SSN_W-1:0] fwd_retired,
    input wire [    `BSR_PSN_W-1:0] fwd_una,
    input wire [    `BSR_IDX_W-1:0] fwd_tx,
    input wire [    `BSR_PSN_W-1:0] fwd_psn,
    input wire [    `BSR_SSN_W-1:0] fwd_ssn,
    input wire [    `BSR_LEN_W-1:0] fwd_offset,
    input wire [`BSR_TXS_GEN_W-1:0] fwd_gen,
    input wire [`BSR_TXS_ORD_W-1:0] fwd_ord_done,
    input wire                      fwd_resend,

    input wire              release_valid,
    input wire [SESS_W-1:0] release_index,

    input  wire [        SESS_W-1:0] snap_index,
    output wire [    `BSR_QPN_W-1:0] snap_qpn,
    output wire [    `BSR_IDX_W-1:0] snap_prod,
    output wire [    `BSR_IDX_W-1:0] snap_tx,
    output wire [    `BSR_IDX_W-1:0] snap_new,
    output wire [    `BSR_PSN_W-1:0] snap_psn,
    output wire [    `BSR_SSN_W-1:0] snap_ssn,
    output wire [    `BSR_LEN_W-1:0] snap_offset,
    output wire [`BSR_TXS_GEN_W-1:0] snap_gen,
    output wire                      snap_sent,
    output wire                      snap_credit_seen,
    output wire [`BSR_TXS_ORD_W-1:0] snap_ord_started,
    output wire                      snap_fence,
    output wire                      snap_resend,

    output wire                         m_end_valid,
    input  wire                         m_end_ready,
    output wire [           SESS_W-1:0] m_end_index,
    output wire [`BSR_TXS_REASON_W-1:0] m_end_reason,

    // WQE fetch
    output wire [            NUM_SESS-1:0] fetch_want,
    output wire [ NUM_SESS*`BSR_IDX_W-1:0] fetch_tx,
    output wire [ NUM_SESS*`BSR_IDX_W-1:0] fetch_prod,
    output wire [NUM_SESS*`BSR_ADDR_W-1:0] fetch_sq_base,
    output wire [          NUM_SESS*5-1:0] fetch_sq_log,
    output wire [          NUM_SESS*3-1:0] fetch_room,
    output reg  [            NUM_SESS-1:0] fetch_kill,
    input  wire                            fetch_start_valid,
    input  wire [              SESS_W-1:0] fetch_start_index,
    input  wire                            fetch_done_valid,
    input  wire [              SESS_W-1:0] fetch_done_index,
    input  wire [    `BSR_TXS_BURST_W-1:0] fetch_done_count,
    input  wire                            fetch_done_err,
    input  wire                            wqe_wr_even,
    input  wire                            wqe_wr_odd,
    input  wire [                SESS_W:0] wqe_wr_row,
    input  wire [      `BSR_TXS_WQE_W-1:0] wqe_wr_data_even,
    input  wire [      `BSR_TXS_WQE_W-1:0] wqe_wr_data_odd,

    output wire                 m_ap_valid,
    input  wire                 m_ap_ready,
    output wire [`BSR_AP_W-1:0] m_ap_data,

    output wire             m_pkt_valid,
    input  wire             m_pkt_ready,
    output wire [PKT_W-1:0] m_pkt_data
);

  // session-end reasons
  localparam [2:0] END_NORMAL = 3'd0;
  localparam [2:0] END_BLOCK = 3'd1;
  localparam [2:0] END_POOL = 3'd2;
  localparam [2:0] END_FAIL = 3'd3;
  localparam [2:0] END_ORD = 3'd4;

  localparam IDX_W = `BSR_IDX_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam CREDIT_W = `BSR_REC_W + 1;
  localparam [CREDIT_W-1:0] CREDIT_INIT = `BSR_NUM_REC;
  localparam PKT_DEPTH = 4;
  localparam AP_DEPTH = 4;
  localparam [2:0] BUF_WQES = 3'd4;

  integer i;

  // session state
  reg valid_reg[0:NUM_SESS-1];
  reg ending_reg[0:NUM_SESS-1];
  reg busy_reg[0:NUM_SESS-1];
  reg sent_reg[0:NUM_SESS-1];
  reg credit_seen_reg[0:NUM_SESS-1];
  reg fetch_pending_reg[0:NUM_SESS-1];
  reg fetch_fail_reg[0:NUM_SESS-1];
  reg stop_reg[0:NUM_SESS-1];
  reg [2:0] buf_count_reg[0:NUM_SESS-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_SESS-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_SESS-1];
  reg [2:0] pmtu_reg[0:NUM_SESS-1];
  reg [`BSR_PD_W-1:0] pd_reg[0:NUM_SESS-1];
  reg [ADDR_W-1:0] sq_base_reg[0:NUM_SESS-1];
  reg [4:0] sq_log_reg[0:NUM_SESS-1];
  reg [33:0] quantum_reg[0:NUM_SESS-1];
  reg [IDX_W-1:0] prod_reg[0:NUM_SESS-1];
  reg [`BSR_SSN_W-1:0] retired_reg[0:NUM_SESS-1];
  reg [PSN_W-1:0] una_reg[0:NUM_SESS-1];
  reg [IDX_W-1:0] tx_reg[0:NUM_SESS-1];
  reg [IDX_W-1:0] new_reg[0:NUM_SESS-1];
  reg [LEN_W-1:0] offset_reg[0:NUM_SESS-1];
  reg [PSN_W-1:0] psn_reg[0:NUM_SESS-1];
  reg [`BSR_SSN_W-1:0] ssn_reg[0:NUM_SESS-1];
  reg [7:0] gen_reg[0:NUM_SESS-1];
  reg end_sent_reg[0:NUM_SESS-1];
  reg [2:0] end_reason_reg[0:NUM_SESS-1];
  reg end_fence_reg[0:NUM_SESS-1];
  reg resend_reg[0:NUM_SESS-1];
  reg [4:0] ord_started_reg[0:NUM_SESS-1];
  reg [4:0] ord_done_reg[0:NUM_SESS-1];
  reg [4:0] max_ord_reg[0:NUM_SESS-1];

  reg [CREDIT_W-1:0] credits_reg;
  reg [AP_SEQ_W-1:0] ap_seq_reg;

  // snapshot for the item pipeline
  assign snap_qpn = qpn_reg[snap_index];
  assign snap_prod = prod_reg[snap_index];
  assign snap_tx = tx_reg[snap_index];
  assign snap_new = new_reg[snap_index];
  assign snap_psn = psn_reg[snap_index];
  assign snap_ssn = ssn_reg[snap_index];
  assign snap_offset = offset_reg[snap_index];
  assign snap_gen = gen_reg[snap_index];
  assign snap_sent = sent_reg[snap_index];
  assign snap_credit_seen = credit_seen_reg[snap_index];
  assign snap_ord_started = ord_started_reg[snap_index];
  assign snap_fence = end_fence_reg[snap_index];
  assign snap_resend = resend_reg[snap_index];

  // sessions ready for the segmenter or for a fetch
  reg [NUM_SESS-1:0] pick_want;
  reg [NUM_SESS-1:0] want;
  genvar g;
  generate
    for (g = 0; g < NUM_SESS; g = g + 1) begin : g_flat
      assign fetch_tx[g*IDX_W+:IDX_W] = tx_reg[g] + {13'd0, buf_count_reg[g]};
      assign fetch_room[g*3+:3] = BUF_WQES - buf_count_reg[g];
      assign fetch_prod[g*IDX_W+:IDX_W] = prod_reg[g];
      assign fetch_sq_base[g*ADDR_W+:ADDR_W] = sq_base_reg[g];
      assign fetch_sq_log[g*5+:5] = sq_log_reg[g];
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      pick_want[i] = valid_reg[i] && !ending_reg[i] && !busy_reg[i] &&
          (buf_count_reg[i] != 3'd0 || stop_reg[i] ||
           (!fetch_pending_reg[i] && (tx_reg[i] == prod_reg[i] || fetch_fail_reg[i])));
      want[i] = valid_reg[i] && !ending_reg[i] && buf_count_reg[i] != BUF_WQES &&
          !fetch_pending_reg[i] && !fetch_fail_reg[i] && !stop_reg[i] &&
          tx_reg[i] + {13'd0, buf_count_reg[i]} != prod_reg[i];
    end
  end

  assign fetch_want = want;

  // S0: pick a session
  wire [NUM_SESS-1:0] pick_grant;
  reg [SESS_W-1:0] pick_index;
  wire pick_valid = |pick_want;

  bsr_arb_rr #(
      .N(NUM_SESS)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(pick_want),
      .accept(1'b1),
      .grant(pick_grant)
  );

  always @(*) begin
    pick_index = {SESS_W{1'b0}};
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      if (pick_grant[i]) begin
        pick_index = i[SESS_W-1:0];
      end
    end
  end

  // S1: read the current WQE
  reg s1_valid_reg;
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg s1_moved_reg;
  reg s2_moved_reg;
  reg s3_moved_reg;
  reg s4_moved_reg;
  reg [SESS_W-1:0] s1_index_reg;
  wire [IDX_W-1:0] s1_tx = tx_reg[s1_index_reg];
  wire [511:0] wqe_even;
  wire [511:0] wqe_odd;

  bsr_ram_1r1w #(
      .DEPTH(2 * NUM_SESS),
      .WIDTH(512)
  ) u_wqe_even (
      .clk(clk),
      .rst(rst),
      .wr_en(wqe_wr_even),
      .wr_addr(wqe_wr_row),
      .wr_data(wqe_wr_data_even),
      .rd_en(s1_valid_reg),
      .rd_addr({s1_index_reg, s1_tx[1]}),
      .rd_data(wqe_even)
  );

  bsr_ram_1r1w #(
      .DEPTH(2 * NUM_SESS),
      .WIDTH(512)
  ) u_wqe_odd (
      .clk(clk),
      .rst(rst),
      .wr_en(wqe_wr_odd),
      .wr_addr(wqe_wr_row),
      .wr_data(wqe_wr_data_odd),
      .rd_en(s1_valid_reg),
      .rd_addr({s1_index_reg, s1_tx[1]}),
      .rd_data(wqe_odd)
  );

  // S2 to S4: segmenter datapath
  wire [SESS_W-1:0] s4_index_reg;
  wire s4_idle_reg;
  wire s4_fail_reg;
  wire s4_sent_reg;
  wire s4_resend_reg;
  wire [IDX_W-1:0] s4_tx_next_reg;
  wire s4_last_wqe_reg;
  wire [PSN_W-1:0] s4_psn_next_reg;
  wire [`BSR_SSN_W-1:0] s4_ssn_next_reg;
  wire [7:0] s4_gen_reg;
  wire s4_new_reg;
  wire s4_last_reg;
  wire s4_ord_op_reg;
  wire s4_fence_reg;
  wire s4_block_reg;
  wire s4_ord_block_reg;
  wire [LEN_W-1:0] s4_offset_next_reg;
  wire [33:0] s4_quantum_reg;
  wire [PKT_W-1:0] pkt_record;
  wire [`BSR_AP_W-1:0] ap_record;

  reg send_marker;
  reg session_last;
  wire [AP_SEQ_W-1:0] ap_seq_next;

  bsr_req_tx_seg #(
      .SESS_W(SESS_W),
      .PKT_W(PKT_W),
      .AP_SEQ_W(AP_SEQ_W)
  ) u_seg (
      .clk(clk),
      .cfg_rec_cap(cfg_rec_cap),
      .s1_index(s1_index_reg),
      .s1_idle(buf_count_reg[s1_index_reg] == 3'd0),
      .s1_fail(fetch_fail_reg[s1_index_reg] || stop_reg[s1_index_reg]),
      .s1_sent(sent_reg[s1_index_reg]),
      .s1_resend(resend_reg[s1_index_reg]),
      .s1_qpn(qpn_reg[s1_index_reg]),
      .s1_slot(slot_reg[s1_index_reg]),
      .s1_pmtu(pmtu_reg[s1_index_reg]),
      .s1_pd(pd_reg[s1_index_reg]),
      .s1_quantum(quantum_reg[s1_index_reg]),
      .s1_prod(prod_reg[s1_index_reg]),
      .s1_retired(retired_reg[s1_index_reg]),
      .s1_una(una_reg[s1_index_reg]),
      .s1_tx(s1_tx),
      .s1_new(new_reg[s1_index_reg]),
      .s1_offset(offset_reg[s1_index_reg]),
      .s1_psn(psn_reg[s1_index_reg]),
      .s1_ssn(ssn_reg[s1_index_reg]),
      .s1_gen(gen_reg[s1_index_reg]),
      .s1_ord_started(ord_started_reg[s1_index_reg]),
      .s1_ord_done(ord_done_reg[s1_index_reg]),
      .s1_max_ord(max_ord_reg[s1_index_reg]),
      .wqe_even(wqe_even),
      .wqe_odd(wqe_odd),
      .s4_index_reg(s4_index_reg),
      .s4_idle_reg(s4_idle_reg),
      .s4_fail_reg(s4_fail_reg),
      .s4_sent_reg(s4_sent_reg),
      .s4_resend_reg(s4_resend_reg),
      .s4_tx_next_reg(s4_tx_next_reg),
      .s4_last_wqe_reg(s4_last_wqe_reg),
      .s4_psn_next_reg(s4_psn_next_reg),
      .s4_ssn_next_reg(s4_ssn_next_reg),
      .s4_gen_reg(s4_gen_reg),
      .s4_new_reg(s4_new_reg),
      .s4_last_reg(s4_last_reg),
      .s4_ord_op_reg(s4_ord_op_reg),
      .s4_fence_reg(s4_fence_reg),
      .s4_block_reg(s4_block_reg),
      .s4_ord_block_reg(s4_ord_block_reg),
      .s4_offset_next_reg(s4_offset_next_reg),
      .s4_quantum_reg(s4_quantum_reg),
      .send_marker(send_marker),
      .pin_release(session_last || send_marker),
      .ap_seq(ap_seq_next),
      .pkt_record(pkt_record),
      .ap_record(ap_record)
  );

  // S4: commit the packet or end the session
  wire pkt_in_ready;
  wire ap_in_ready;
  wire end_in_ready;
  wire [2:0] pkt_count;
  wire [2:0] ap_count;
  wire [SESS_W:0] end_count;

  // A move in the pick cycle reaches S1 before its reads, so the generation
  // read there is already the new one. Mark that packet stale here instead,
  // because its empty buffer would otherwise end the session.
  wire fwd_move = fwd_pos_valid || fwd_stop_valid;
  wire pick_moved = fwd_move && fwd_index == pick_index;
  wire s4_stale = s4_moved_reg || s4_gen_reg != gen_reg[s4_index_reg] ||
      (fwd_move && fwd_index == s4_index_reg);
  wire s4_quantum_spent = s4_quantum_reg[33] || s4_quantum_reg == 34'd0;
  wire no_credit = credits_reg == {CREDIT_W{1'b0}};

  reg commit;
  reg send_packet;
  reg send_append;
  reg send_end;
  reg [2:0] end_reason;

  // The first packet of a resend never ends the session, so that its
  // descriptor can carry the pin of the rewind that read its payload.
  always @(*) begin
    send_packet = 1'b0;
    send_append = 1'b0;
    send_end = 1'b0;
    send_marker = 1'b0;
    end_reason = END_NORMAL;
    session_last = 1'b0;

    if (s4_idle_reg) begin
      send_end   = 1'b1;
      end_reason = s4_fail_reg ? END_FAIL : END_NORMAL;
    end else if (s4_new_reg && s4_block_reg) begin
      send_end   = 1'b1;
      end_reason = END_BLOCK;
    end else if (s4_new_reg && s4_ord_block_reg) begin
      send_end   = 1'b1;
      end_reason = END_ORD;
    end else if (s4_new_reg && no_credit) begin
      send_end   = 1'b1;
      end_reason = END_POOL;
    end else begin
      send_packet = 1'b1;
      send_append = s4_new_reg;
      session_last = !s4_resend_reg && (s4_quantum_spent || (s4_last_reg && s4_last_wqe_reg));
      send_end = session_last;
    end
    send_marker = send_end && !session_last && s4_sent_reg;

    commit = s4_valid_reg && !s4_stale && (pkt_in_ready || !(send_packet || send_marker)) &&
        (ap_in_ready || !send_append);
  end

  assign ap_seq_next = ap_seq_reg + {{(AP_SEQ_W - 1) {1'b0}}, send_append};

  // An ending session is handed to the item pipeline at once. Its bursts in
  // flight are killed then, so that a resend passed on by the end never waits
  // for a WQE read that it does not use.
  reg end_push;
  reg [SESS_W-1:0] end_pick_index;
  reg [2:0] end_pick_reason;
  always @(*) begin
    end_push = 1'b0;
    end_pick_index = {SESS_W{1'b0}};
    end_pick_reason = END_NORMAL;
    for (i = NUM_SESS - 1; i >= 0; i = i - 1) begin
      if (valid_reg[i] && ending_reg[i] && !end_sent_reg[i]) begin
        end_push = end_in_ready;
        end_pick_index = i[SESS_W-1:0];
        end_pick_reason = end_reason_reg[i];
      end
    end
  end

  bsr_fifo #(
      .WIDTH(PKT_W),
      .DEPTH(PKT_DEPTH)
  ) u_pkt_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(commit && (send_packet || send_marker)),
      .s_ready(pkt_in_ready),
      .s_data(pkt_record),
      .m_valid(m_pkt_valid),
      .m_ready(m_pkt_ready),
      .m_data(m_pkt_data),
      .count(pkt_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_AP_W),
      .DEPTH(AP_DEPTH)
  ) u_ap_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(commit && send_append),
      .s_ready(ap_in_ready),
      .s_data(ap_record),
      .m_valid(m_ap_valid),
      .m_ready(m_ap_ready),
      .m_data(m_ap_data),
      .count(ap_count)
  );

  bsr_fifo #(
      .WIDTH(SESS_W + 3),
      .DEPTH(NUM_SESS)
  ) u_end_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(end_push),
      .s_ready(end_in_ready),
      .s_data({end_pick_index, end_pick_reason}),
      .m_valid(m_end_valid),
      .m_ready(m_end_ready),
      .m_data({m_end_index, m_end_reason}),
      .count(end_count)
  );

  wire unused_ok = &{1'b0, pkt_count, ap_count, end_count, 1'b0};

  // record credits
  reg [CREDIT_W-1:0] credits_next;
  always @(*) begin
    credits_next = credits_reg;
    if (rec_free && !(commit && send_append)) begin
      credits_next = credits_reg + 1'b1;
    end else if (!rec_free && commit && send_append) begin
      credits_next = credits_reg - 1'b1;
    end
  end

  // WQEs in the buffer: fetched ones arrive while earlier ones are used
  reg [2:0] buf_count_next[0:NUM_SESS-1];
  always @(*) begin
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      buf_count_next[i] = buf_count_reg[i];
      if (fetch_done_valid && fetch_done_index == i[SESS_W-1:0] && !fetch_done_err) begin
        buf_count_next[i] = buf_count_next[i] + fetch_done_count;
      end
      if (commit && send_packet && s4_last_reg && s4_index_reg == i[SESS_W-1:0]) begin
        buf_count_next[i] = buf_count_next[i] - 1'b1;
      end
      if ((fwd_move && fwd_index == i[SESS_W-1:0]) ||
          (create_valid && create_index == i[SESS_W-1:0])) begin
        buf_count_next[i] = 3'd0;
      end
    end
  end

  // bursts of a moved or ending session turn stale
  always @(*) begin
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      fetch_kill[i] = (fwd_move && fwd_index == i[SESS_W-1:0]) ||
          (end_push && end_pick_index == i[SESS_W-1:0]);
    end
  end

  // session state updates, later ones take priority
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      credits_reg  <= CREDIT_INIT;
      ap_seq_reg   <= {AP_SEQ_W{1'b0}};
      for (i = 0; i < NUM_SESS; i = i + 1) begin
        valid_reg[i] <= 1'b0;
        ending_reg[i] <= 1'b0;
        end_sent_reg[i] <= 1'b0;
        end_fence_reg[i] <= 1'b0;
        resend_reg[i] <= 1'b0;
        ord_started_reg[i] <= 5'd0;
        busy_reg[i] <= 1'b0;
        sent_reg[i] <= 1'b0;
        credit_seen_reg[i] <= 1'b0;
        fetch_pending_reg[i] <= 1'b0;
        fetch_fail_reg[i] <= 1'b0;
        stop_reg[i] <= 1'b0;
        buf_count_reg[i] <= 3'd0;
      end
    end else begin
      s1_valid_reg <= pick_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      credits_reg  <= credits_next;
      if (commit && send_append) begin
        ap_seq_reg <= ap_seq_next;
      end

      if (pick_valid) begin
        busy_reg[pick_index] <= 1'b1;
        credit_seen_reg[pick_index] <= 1'b0;
      end

      // The fetch reports only live bursts. A move in the done cycle still
      // clears the pending flag and the buffer below.
      if (fetch_done_valid) begin
        fetch_pending_reg[fetch_done_index] <= 1'b0;
        if (fetch_done_err) begin
          fetch_fail_reg[fetch_done_index] <= 1'b1;
        end
      end

      if (fetch_start_valid) begin
        fetch_pending_reg[fetch_start_index] <= 1'b1;
      end

      if (fwd_move) begin
        fetch_pending_reg[fwd_index] <= 1'b0;
      end

      for (i = 0; i < NUM_SESS; i = i + 1) begin
        buf_count_reg[i] <= buf_count_next[i];
      end

      if (s4_valid_reg) begin
        busy_reg[s4_index_reg] <= 1'b0;
      end

      if (commit) begin
        if (send_end) begin
          ending_reg[s4_index_reg] <= 1'b1;
          end_fence_reg[s4_index_reg] <= end_reason == END_ORD && s4_fence_reg;
        end
        if (send_packet) begin
          sent_reg[s4_index_reg]   <= 1'b1;
          resend_reg[s4_index_reg] <= 1'b0;
          if (s4_new_reg && s4_ord_op_reg) begin
            ord_started_reg[s4_index_reg] <= ord_started_reg[s4_index_reg] + 1'b1;
          end
        end
      end

      if (fwd_credit_valid) begin
        credit_seen_reg[fwd_index] <= 1'b1;
      end

      if (fwd_pos_valid) begin
        fetch_fail_reg[fwd_index] <= 1'b0;
        resend_reg[fwd_index] <= fwd_resend;
      end

      // a stopped session never resends
      if (fwd_stop_valid) begin
        stop_reg[fwd_index]   <= 1'b1;
        resend_reg[fwd_index] <= 1'b0;
      end

      if (end_push) begin
        end_sent_reg[end_pick_index] <= 1'b1;
      end

      if (release_valid) begin
        valid_reg[release_index] <= 1'b0;
      end

      if (create_valid) begin
        valid_reg[create_index] <= 1'b1;
        ending_reg[create_index] <= 1'b0;
        end_sent_reg[create_index] <= 1'b0;
        busy_reg[create_index] <= 1'b0;
        sent_reg[create_index] <= 1'b0;
        credit_seen_reg[create_index] <= 1'b0;
        fetch_pending_reg[create_index] <= 1'b0;
        fetch_fail_reg[create_index] <= 1'b0;
        stop_reg[create_index] <= 1'b0;
        resend_reg[create_index] <= create_resend;
        end_fence_reg[create_index] <= 1'b0;
        ord_started_reg[create_index] <= create_ord_started;
      end
    end
  end

  // Session positions are data behind valid_reg and are written at create,
  // so they take no reset. Later writes take priority, as above.
  always @(posedge clk) begin
    s1_index_reg <= pick_index;
    s1_moved_reg <= pick_moved;
    s2_moved_reg <= s1_moved_reg;
    s3_moved_reg <= s2_moved_reg;
    s4_moved_reg <= s3_moved_reg;

    if (commit && send_end) begin
      end_reason_reg[s4_index_reg] <= end_reason;
    end
    if (commit && send_packet) begin
      psn_reg[s4_index_reg] <= s4_psn_next_reg;
      quantum_reg[s4_index_reg] <= s4_quantum_reg;
      if (s4_new_reg) begin
        new_reg[s4_index_reg] <= s4_tx_next_reg;
      end
      if (s4_last_reg) begin
        tx_reg[s4_index_reg] <= s4_tx_next_reg;
        ssn_reg[s4_index_reg] <= s4_ssn_next_reg;
        offset_reg[s4_index_reg] <= {LEN_W{1'b0}};
      end else begin
        offset_reg[s4_index_reg] <= s4_offset_next_reg;
      end
    end

    // forwards from the item pipeline
    if (fwd_prod_valid) begin
      prod_reg[fwd_index] <= fwd_prod;
    end
    if (fwd_pos_valid) begin
      tx_reg[fwd_index] <= fwd_tx;
      psn_reg[fwd_index] <= fwd_psn;
      ssn_reg[fwd_index] <= fwd_ssn;
      offset_reg[fwd_index] <= fwd_offset;
      gen_reg[fwd_index] <= fwd_gen;
    end
    if (fwd_stop_valid) begin
      gen_reg[fwd_index] <= fwd_gen;
    end

    if (create_valid) begin
      quantum_reg[create_index] <= create_quantum;
      prod_reg[create_index] <= create_prod;
      tx_reg[create_index] <= create_tx;
      new_reg[create_index] <= create_new;
      offset_reg[create_index] <= create_offset;
      psn_reg[create_index] <= create_psn;
      ssn_reg[create_index] <= create_ssn;
      gen_reg[create_index] <= create_gen;
    end
  end

  // session configuration and credit copies hold no control state
  always @(posedge clk) begin
    if (create_valid) begin
      qpn_reg[create_index] <= create_qpn;
      slot_reg[create_index] <= create_slot;
      pmtu_reg[create_index] <= create_pmtu;
      pd_reg[create_index] <= create_pd;
      sq_base_reg[create_index] <= create_sq_base;
      sq_log_reg[create_index] <= create_sq_log;
      retired_reg[create_index] <= create_retired;
      una_reg[create_index] <= create_una;
      max_ord_reg[create_index] <= create_max_ord;
      ord_done_reg[create_index] <= create_ord_done;
    end else if (fwd_credit_valid) begin
      retired_reg[fwd_index] <= fwd_retired;
      una_reg[fwd_index] <= fwd_una;
      ord_done_reg[fwd_index] <= fwd_ord_done;
    end
  end

endmodule
