// Requester transmit sessions and segmenter

`include "bsr_defs.vh"

module bsr_req_tx_sess #(
    parameter NUM_SESS = 16,
    parameter SESS_W = 4,
    parameter PKT_W = 562,
    parameter AP_SEQ_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_rec_cap,
    input wire        rec_free,

    // session create, forwards and release from the item pipeline
    input wire                   create_valid,
    input wire [     SESS_W-1:0] create_index,
    input wire [ `BSR_QPN_W-1:0] create_qpn,
    input wire [`BSR_SLOT_W-1:0] create_slot,
    input wire [            2:0] create_pmtu,
    input wire [  `BSR_PD_W-1:0] create_pd,
    input wire [`BSR_ADDR_W-1:0] create_sq_base,
    input wire [            4:0] create_sq_log,
    input wire [           33:0] create_quantum,
    input wire [ `BSR_IDX_W-1:0] create_prod,
    input wire [ `BSR_IDX_W-1:0] create_tx,
    input wire [ `BSR_IDX_W-1:0] create_new,
    input wire [ `BSR_PSN_W-1:0] create_psn,
    input wire [ `BSR_SSN_W-1:0] create_ssn,
    input wire [ `BSR_LEN_W-1:0] create_offset,
    input wire [ `BSR_SSN_W-1:0] create_retired,
    input wire [ `BSR_PSN_W-1:0] create_una,
    input wire [            7:0] create_gen,

    input wire                  fwd_prod_valid,
    input wire                  fwd_credit_valid,
    input wire                  fwd_pos_valid,
    input wire [    SESS_W-1:0] fwd_index,
    input wire [`BSR_IDX_W-1:0] fwd_prod,
    input wire [`BSR_SSN_W-1:0] fwd_retired,
    input wire [`BSR_PSN_W-1:0] fwd_una,
    input wire [`BSR_IDX_W-1:0] fwd_tx,
    input wire [`BSR_PSN_W-1:0] fwd_psn,
    input wire [`BSR_SSN_W-1:0] fwd_ssn,
    input wire [`BSR_LEN_W-1:0] fwd_offset,
    input wire [           7:0] fwd_gen,

    input wire              release_valid,
    input wire [SESS_W-1:0] release_index,

    input  wire [    SESS_W-1:0] snap_index,
    output wire [`BSR_QPN_W-1:0] snap_qpn,
    output wire [`BSR_IDX_W-1:0] snap_prod,
    output wire [`BSR_IDX_W-1:0] snap_tx,
    output wire [`BSR_IDX_W-1:0] snap_new,
    output wire [`BSR_PSN_W-1:0] snap_psn,
    output wire [`BSR_SSN_W-1:0] snap_ssn,
    output wire [`BSR_LEN_W-1:0] snap_offset,
    output wire [           7:0] snap_gen,
    output wire                  snap_sent,
    output wire                  snap_credit_seen,

    output wire              m_end_valid,
    input  wire              m_end_ready,
    output wire [SESS_W-1:0] m_end_index,
    output wire [       1:0] m_end_reason,

    // WQE fetch
    output wire [            NUM_SESS-1:0] fetch_want,
    output wire [ NUM_SESS*`BSR_IDX_W-1:0] fetch_tx,
    output wire [ NUM_SESS*`BSR_IDX_W-1:0] fetch_prod,
    output wire [NUM_SESS*`BSR_ADDR_W-1:0] fetch_sq_base,
    output wire [          NUM_SESS*5-1:0] fetch_sq_log,
    output wire [          NUM_SESS*8-1:0] fetch_gen,
    output wire [          NUM_SESS*3-1:0] fetch_room,
    input  wire                            fetch_start_valid,
    input  wire [              SESS_W-1:0] fetch_start_index,
    input  wire                            fetch_done_valid,
    input  wire [              SESS_W-1:0] fetch_done_index,
    input  wire [                     7:0] fetch_done_gen,
    input  wire [                     2:0] fetch_done_count,
    input  wire                            fetch_done_err,
    input  wire                            wqe_wr_even,
    input  wire                            wqe_wr_odd,
    input  wire [                SESS_W:0] wqe_wr_row,
    input  wire [                   511:0] wqe_wr_data_even,
    input  wire [                   511:0] wqe_wr_data_odd,

    output wire                 m_ap_valid,
    input  wire                 m_ap_ready,
    output wire [`BSR_AP_W-1:0] m_ap_data,

    output wire             m_pkt_valid,
    input  wire             m_pkt_ready,
    output wire [PKT_W-1:0] m_pkt_data
);

  // session-end reasons
  localparam [1:0] END_NORMAL = 2'd0;
  localparam [1:0] END_BLOCK = 2'd1;
  localparam [1:0] END_POOL = 2'd2;
  localparam [1:0] END_FAIL = 2'd3;

  localparam IDX_W = `BSR_IDX_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam CREDIT_W = `BSR_REC_W + 1;
  localparam [CREDIT_W-1:0] CREDIT_INIT = `BSR_NUM_REC;
  localparam [33:0] PACKET_COST = 34'd64;
  localparam [PSN_W-1:0] PSN_ONE = 1;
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
  reg [1:0] end_reason_reg[0:NUM_SESS-1];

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
      assign fetch_gen[g*8+:8] = gen_reg[g];
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      pick_want[i] = valid_reg[i] && !ending_reg[i] && !busy_reg[i] &&
          (buf_count_reg[i] != 3'd0 ||
           (!fetch_pending_reg[i] && (tx_reg[i] == prod_reg[i] || fetch_fail_reg[i])));
      want[i] = valid_reg[i] && !ending_reg[i] && buf_count_reg[i] != BUF_WQES &&
          !fetch_pending_reg[i] && !fetch_fail_reg[i] &&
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

  // S2 registers: session snapshot
  reg s2_valid_reg;
  reg [SESS_W-1:0] s2_index_reg;
  reg s2_idle_reg;
  reg s2_fail_reg;
  reg s2_sent_reg;
  reg [`BSR_QPN_W-1:0] s2_qpn_reg;
  reg [`BSR_SLOT_W-1:0] s2_slot_reg;
  reg [2:0] s2_pmtu_reg;
  reg [`BSR_PD_W-1:0] s2_pd_reg;
  reg [33:0] s2_quantum_reg;
  reg [IDX_W-1:0] s2_prod_reg;
  reg [`BSR_SSN_W-1:0] s2_retired_reg;
  reg [PSN_W-1:0] s2_una_reg;
  reg [IDX_W-1:0] s2_tx_reg;
  reg [IDX_W-1:0] s2_new_reg;
  reg [LEN_W-1:0] s2_offset_reg;
  reg [PSN_W-1:0] s2_psn_reg;
  reg [`BSR_SSN_W-1:0] s2_ssn_reg;
  reg [7:0] s2_gen_reg;

  always @(posedge clk) begin
    s2_index_reg <= s1_index_reg;
    s2_idle_reg <= buf_count_reg[s1_index_reg] == 3'd0;
    s2_fail_reg <= fetch_fail_reg[s1_index_reg];
    s2_sent_reg <= sent_reg[s1_index_reg];
    s2_qpn_reg <= qpn_reg[s1_index_reg];
    s2_slot_reg <= slot_reg[s1_index_reg];
    s2_pmtu_reg <= pmtu_reg[s1_index_reg];
    s2_pd_reg <= pd_reg[s1_index_reg];
    s2_quantum_reg <= quantum_reg[s1_index_reg];
    s2_prod_reg <= prod_reg[s1_index_reg];
    s2_retired_reg <= retired_reg[s1_index_reg];
    s2_una_reg <= una_reg[s1_index_reg];
    s2_tx_reg <= s1_tx;
    s2_new_reg <= new_reg[s1_index_reg];
    s2_offset_reg <= offset_reg[s1_index_reg];
    s2_psn_reg <= psn_reg[s1_index_reg];
    s2_ssn_reg <= ssn_reg[s1_index_reg];
    s2_gen_reg <= gen_reg[s1_index_reg];
  end

  // S2: decode the WQE, first subtractions
  wire [511:0] wqe = s2_tx_reg[0] ? wqe_odd : wqe_even;
  wire [LEN_W-1:0] w_len = wqe[`BSR_SWQE_LEN];

  reg [12:0] pmtu_bytes;
  reg [3:0] pmtu_shift;
  always @(*) begin
    case (s2_pmtu_reg)
      `BSR_PMTU_512: begin
        pmtu_bytes = 13'd512;
        pmtu_shift = 4'd9;
      end
      `BSR_PMTU_1024: begin
        pmtu_bytes = 13'd1024;
        pmtu_shift = 4'd10;
      end
      `BSR_PMTU_2048: begin
        pmtu_bytes = 13'd2048;
        pmtu_shift = 4'd11;
      end
      `BSR_PMTU_4096: begin
        pmtu_bytes = 13'd4096;
        pmtu_shift = 4'd12;
      end
      default: begin
        pmtu_bytes = 13'd256;
        pmtu_shift = 4'd8;
      end
    endcase
  end

  reg s3_valid_reg;
  reg [SESS_W-1:0] s3_index_reg;
  reg s3_idle_reg;
  reg s3_fail_reg;
  reg s3_sent_reg;
  reg [`BSR_QPN_W-1:0] s3_qpn_reg;
  reg [`BSR_SLOT_W-1:0] s3_slot_reg;
  reg [`BSR_PD_W-1:0] s3_pd_reg;
  reg [IDX_W-1:0] s3_tx_reg;
  reg [IDX_W-1:0] s3_tx_next_reg;
  reg [IDX_W-1:0] s3_prod_reg;
  reg [PSN_W-1:0] s3_psn_reg;
  reg [`BSR_SSN_W-1:0] s3_ssn_reg;
  reg [`BSR_SSN_W-1:0] s3_ssn_next_reg;
  reg [7:0] s3_gen_reg;
  reg [511:0] s3_wqe_reg;
  reg [12:0] s3_pmtu_bytes_reg;
  reg [3:0] s3_pmtu_shift_reg;
  reg s3_new_reg;
  reg s3_first_reg;
  reg [LEN_W-1:0] s3_rem_reg;
  reg [LEN_W-1:0] s3_rem_m1_reg;
  reg [PSN_W-1:0] s3_psn_gap_reg;
  reg [`BSR_SSN_W-1:0] s3_unacked_reg;
  reg [LEN_W-1:0] s3_offset_reg;
  reg [LEN_W-1:0] s3_offset_next_reg;
  reg [33:0] s3_quantum_reg;

  always @(posedge clk) begin
    s3_index_reg <= s2_index_reg;
    s3_idle_reg <= s2_idle_reg;
    s3_fail_reg <= s2_fail_reg;
    s3_sent_reg <= s2_sent_reg;
    s3_qpn_reg <= s2_qpn_reg;
    s3_slot_reg <= s2_slot_reg;
    s3_pd_reg <= s2_pd_reg;
    s3_tx_reg <= s2_tx_reg;
    s3_tx_next_reg <= s2_tx_reg + 1'b1;
    s3_prod_reg <= s2_prod_reg;
    s3_psn_reg <= s2_psn_reg;
    s3_ssn_reg <= s2_ssn_reg;
    s3_ssn_next_reg <= s2_ssn_reg + 1'b1;
    s3_gen_reg <= s2_gen_reg;
    s3_wqe_reg <= wqe;
    s3_pmtu_bytes_reg <= pmtu_bytes;
    s3_pmtu_shift_reg <= pmtu_shift;
    s3_new_reg <= s2_tx_reg == s2_new_reg;
    s3_first_reg <= s2_offset_reg == {LEN_W{1'b0}};
    s3_rem_reg <= w_len - s2_offset_reg;
    s3_rem_m1_reg <= w_len + ~s2_offset_reg;
    s3_psn_gap_reg <= s2_psn_reg - s2_una_reg;
    s3_unacked_reg <= s2_ssn_reg + ~s2_retired_reg;
    s3_offset_reg <= s2_offset_reg;
    s3_offset_next_reg <= s2_offset_reg + {19'd0, pmtu_bytes};
    s3_quantum_reg <= s2_quantum_reg - PACKET_COST;
  end

  // S3: packet length, PSNs and the checks for a new WQE
  wire [`BSR_WQE_OP_W-1:0] op = s3_wqe_reg[`BSR_SWQE_OPCODE];
  wire [LEN_W-1:0] len = s3_wqe_reg[`BSR_SWQE_LEN];
  wire [ADDR_W-1:0] laddr = s3_wqe_reg[`BSR_SWQE_LADDR];
  wire [ADDR_W-1:0] raddr = s3_wqe_reg[`BSR_SWQE_RADDR];
  wire is_send = op == `BSR_WQE_SEND || op == `BSR_WQE_SEND_IMM;
  wire is_write = op == `BSR_WQE_WRITE || op == `BSR_WQE_WRITE_IMM;
  wire is_read = op == `BSR_WQE_READ;
  wire is_atomic = op == `BSR_WQE_CMP_SWAP || op == `BSR_WQE_FETCH_ADD;
  wire has_imm = op == `BSR_WQE_SEND_IMM || op == `BSR_WQE_WRITE_IMM;
  wire bad_op = !is_send && !is_write && !is_read && !is_atomic;
  wire rem_zero = s3_rem_reg == {LEN_W{1'b0}};
  wire [LEN_W-1:0] segs_m1 = rem_zero ? {LEN_W{1'b0}} : (s3_rem_m1_reg >> s3_pmtu_shift_reg);
  wire single = segs_m1 == {LEN_W{1'b0}};
  wire last = single || is_read || is_atomic;
  wire [12:0] pay_len = (is_read || is_atomic) ? 13'd0 :
      (single ? s3_rem_reg[12:0] : s3_pmtu_bytes_reg);
  wire [PSN_W-1:0] psn_span = is_atomic ? {PSN_W{1'b0}} : segs_m1[PSN_W-1:0];
  wire [LEN_W-1:0] window = {8'd0, s3_psn_gap_reg} + (is_atomic ? {LEN_W{1'b0}} : segs_m1);
  wire len_big = len[31] && (|len[30:0]);
  wire window_block = (|window[31:23]) || len_big;
  wire cap_block = s3_unacked_reg >= {8'd0, cfg_rec_cap};

  // Add the offset to the buffer addresses here rather than with the WQE
  // select, and pick the upper word by the carry.
  wire [32:0] laddr_low = {1'b0, laddr[31:0]} + {1'b0, s3_offset_reg};
  wire [32:0] raddr_low = {1'b0, raddr[31:0]} + {1'b0, s3_offset_reg};
  wire [31:0] laddr_high_up = laddr[63:32] + 32'd1;
  wire [31:0] raddr_high_up = raddr[63:32] + 32'd1;

  reg [7:0] opcode;
  always @(*) begin
    case (op)
      `BSR_WQE_READ: opcode = `BSR_OP_READ_REQ;
      `BSR_WQE_CMP_SWAP: opcode = `BSR_OP_CMP_SWAP;
      `BSR_WQE_FETCH_ADD: opcode = `BSR_OP_FETCH_ADD;
      `BSR_WQE_WRITE, `BSR_WQE_WRITE_IMM: begin
        if (s3_first_reg && last) begin
          opcode = has_imm ? `BSR_OP_WRITE_ONLY_IMM : `BSR_OP_WRITE_ONLY;
        end else if (s3_first_reg) begin
          opcode = `BSR_OP_WRITE_FIRST;
        end else if (last) begin
          opcode = has_imm ? `BSR_OP_WRITE_LAST_IMM : `BSR_OP_WRITE_LAST;
        end else begin
          opcode = `BSR_OP_WRITE_MIDDLE;
        end
      end
      default: begin
        if (s3_first_reg && last) begin
          opcode = has_imm ? `BSR_OP_SEND_ONLY_IMM : `BSR_OP_SEND_ONLY;
        end else if (s3_first_reg) begin
          opcode = `BSR_OP_SEND_FIRST;
        end else if (last) begin
          opcode = has_imm ? `BSR_OP_SEND_LAST_IMM : `BSR_OP_SEND_LAST;
        end else begin
          opcode = `BSR_OP_SEND_MIDDLE;
        end
      end
    endcase
  end

  reg s4_valid_reg;
  reg [SESS_W-1:0] s4_index_reg;
  reg s4_idle_reg;
  reg s4_fail_reg;
  reg s4_sent_reg;
  reg [`BSR_QPN_W-1:0] s4_qpn_reg;
  reg [`BSR_SLOT_W-1:0] s4_slot_reg;
  reg [`BSR_PD_W-1:0] s4_pd_reg;
  reg [IDX_W-1:0] s4_tx_reg;
  reg [IDX_W-1:0] s4_tx_next_reg;
  reg s4_last_wqe_reg;
  reg [PSN_W-1:0] s4_psn_reg;
  reg [PSN_W-1:0] s4_psn_next_reg;
  reg [PSN_W-1:0] s4_psn_last_reg;
  reg [`BSR_SSN_W-1:0] s4_ssn_reg;
  reg [`BSR_SSN_W-1:0] s4_ssn_next_reg;
  reg [7:0] s4_gen_reg;
  reg [511:0] s4_wqe_reg;
  reg s4_new_reg;
  reg s4_first_reg;
  reg s4_last_reg;
  reg s4_is_send_reg;
  reg s4_is_write_reg;
  reg s4_is_read_reg;
  reg s4_is_atomic_reg;
  reg s4_has_imm_reg;
  reg s4_bad_op_reg;
  reg s4_block_reg;
  reg [7:0] s4_opcode_reg;
  reg [12:0] s4_pay_len_reg;
  reg [LEN_W-1:0] s4_rem_reg;
  reg [ADDR_W-1:0] s4_laddr_reg;
  reg [ADDR_W-1:0] s4_raddr_reg;
  reg [LEN_W-1:0] s4_offset_next_reg;
  reg [33:0] s4_quantum_reg;

  always @(posedge clk) begin
    s4_index_reg <= s3_index_reg;
    s4_idle_reg <= s3_idle_reg;
    s4_fail_reg <= s3_fail_reg;
    s4_sent_reg <= s3_sent_reg;
    s4_qpn_reg <= s3_qpn_reg;
    s4_slot_reg <= s3_slot_reg;
    s4_pd_reg <= s3_pd_reg;
    s4_tx_reg <= s3_tx_reg;
    s4_tx_next_reg <= s3_tx_next_reg;
    s4_last_wqe_reg <= s3_tx_next_reg == s3_prod_reg;
    s4_psn_reg <= s3_psn_reg;
    s4_psn_next_reg <= s3_psn_reg + (is_read ? segs_m1[PSN_W-1:0] : {PSN_W{1'b0}}) + PSN_ONE;
    s4_psn_last_reg <= s3_psn_reg + psn_span;
    s4_ssn_reg <= s3_ssn_reg;
    s4_ssn_next_reg <= s3_ssn_next_reg;
    s4_gen_reg <= s3_gen_reg;
    s4_wqe_reg <= s3_wqe_reg;
    s4_new_reg <= s3_new_reg;
    s4_first_reg <= s3_first_reg;
    s4_last_reg <= last;
    s4_is_send_reg <= is_send || bad_op;
    s4_is_write_reg <= is_write;
    s4_is_read_reg <= is_read;
    s4_is_atomic_reg <= is_atomic;
    s4_has_imm_reg <= has_imm;
    s4_bad_op_reg <= bad_op;
    s4_block_reg <= window_block || cap_block;
    s4_opcode_reg <= opcode;
    s4_pay_len_reg <= pay_len;
    s4_rem_reg <= s3_rem_reg;
    s4_laddr_reg <= {laddr_low[32] ? laddr_high_up : laddr[63:32], laddr_low[31:0]};
    s4_raddr_reg <= {raddr_low[32] ? raddr_high_up : raddr[63:32], raddr_low[31:0]};
    s4_offset_next_reg <= s3_offset_next_reg;
    s4_quantum_reg <= s3_quantum_reg - {21'd0, pay_len};
  end

  // S4: commit the packet or end the session
  wire pkt_in_ready;
  wire ap_in_ready;
  wire end_in_ready;
  wire [2:0] pkt_count;
  wire [2:0] ap_count;
  wire [SESS_W:0] end_count;

  wire s4_stale = s4_gen_reg != gen_reg[s4_index_reg] ||
      (fwd_pos_valid && fwd_index == s4_index_reg);
  wire s4_quantum_spent = s4_quantum_reg[33] || s4_quantum_reg == 34'd0;
  wire no_credit = credits_reg == {CREDIT_W{1'b0}};

  reg commit;
  reg send_packet;
  reg send_append;
  reg send_end;
  reg send_marker;
  reg [1:0] end_reason;
  reg session_last;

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
    end else if (s4_new_reg && no_credit) begin
      send_end   = 1'b1;
      end_reason = END_POOL;
    end else begin
      send_packet = 1'b1;
      send_append = s4_new_reg;
      session_last = s4_quantum_spent || (s4_last_reg && s4_last_wqe_reg);
      send_end = session_last;
    end
    send_marker = send_end && !session_last && s4_sent_reg;

    commit = s4_valid_reg && !s4_stale && (pkt_in_ready || !(send_packet || send_marker)) &&
        (ap_in_ready || !send_append);
  end

  // packet record toward the payload stage
  localparam PK_MARKER = 0;
  localparam PK_ERR = 1;
  localparam PK_PIN_REL = 2;
  localparam PK_SLOT = 3;
  localparam PK_GEN = 13;
  localparam PK_AP_SEQ = 21;
  localparam PK_LADDR = 31;
  localparam PK_LKEY = 95;
  localparam PK_PD = 127;
  localparam PK_PH = 151;

  reg [PKT_W-1:0] pkt_record;
  reg [`BSR_PH_W-1:0] header;
  wire [ADDR_W-1:0] reth_va = s4_is_read_reg ? s4_raddr_reg : s4_wqe_reg[`BSR_SWQE_RADDR];
  wire has_reth = (s4_is_write_reg && s4_first_reg) || s4_is_read_reg || s4_is_atomic_reg;
  wire [LEN_W-1:0] dma_len = s4_is_atomic_reg ? 32'd8 :
      (s4_is_read_reg ? s4_rem_reg : s4_wqe_reg[`BSR_SWQE_LEN]);
  wire [AP_SEQ_W-1:0] ap_seq_next = ap_seq_reg + {{(AP_SEQ_W - 1) {1'b0}}, send_append};

  always @(*) begin
    header = {`BSR_PH_W{1'b0}};
    if (!send_marker) begin
      header[`BSR_PH_OPCODE] = s4_opcode_reg;
      header[`BSR_PH_PSN] = s4_psn_reg;
      header[`BSR_PH_ACKREQ] = s4_last_reg;
      header[`BSR_PH_SE] = s4_last_reg && s4_is_send_reg && s4_wqe_reg[8+`BSR_WQE_FLAG_SOLICITED];
      header[`BSR_PH_PADCNT] = 2'd0 - s4_pay_len_reg[1:0];
      header[`BSR_PH_QPN] = {8'd0, s4_qpn_reg};
      if (s4_has_imm_reg && s4_last_reg) begin
        header[`BSR_PH_IMM] = s4_wqe_reg[`BSR_SWQE_IMM];
      end
      if (has_reth) begin
        header[`BSR_PH_VA] = reth_va;
        header[`BSR_PH_RKEY] = s4_wqe_reg[`BSR_SWQE_RKEY];
        header[`BSR_PH_DMALEN] = dma_len;
      end
      if (s4_is_atomic_reg) begin
        header[`BSR_PH_SWAP] = s4_wqe_reg[`BSR_SWQE_SWAP];
        header[`BSR_PH_CMP]  = s4_wqe_reg[`BSR_SWQE_CMP];
      end
      header[`BSR_PH_PAYLEN] = s4_pay_len_reg;
    end

    pkt_record = {PKT_W{1'b0}};
    pkt_record[PK_MARKER] = send_marker;
    pkt_record[PK_ERR] = s4_bad_op_reg;
    pkt_record[PK_PIN_REL] = session_last || send_marker;
    pkt_record[PK_SLOT+:`BSR_SLOT_W] = s4_slot_reg;
    pkt_record[PK_GEN+:8] = s4_gen_reg;
    pkt_record[PK_AP_SEQ+:AP_SEQ_W] = ap_seq_next;
    pkt_record[PK_LADDR+:ADDR_W] = s4_laddr_reg;
    pkt_record[PK_LKEY+:32] = s4_wqe_reg[`BSR_SWQE_LKEY];
    pkt_record[PK_PD+:`BSR_PD_W] = s4_pd_reg;
    pkt_record[PK_PH+:`BSR_PH_W] = header;
  end

  // append message toward requester completion
  reg [`BSR_AP_W-1:0] ap_record;
  always @(*) begin
    ap_record = {`BSR_AP_W{1'b0}};
    ap_record[`BSR_AP_SLOT] = s4_slot_reg;
    ap_record[`BSR_AP_QPN] = s4_qpn_reg;
    ap_record[`BSR_AP_SSN] = s4_ssn_reg;
    ap_record[`BSR_AP_FIRST_PSN] = s4_psn_reg;
    ap_record[`BSR_AP_LAST_PSN] = s4_psn_last_reg;
    ap_record[`BSR_AP_OPCODE] = s4_wqe_reg[`BSR_SWQE_OPCODE];
    ap_record[`BSR_AP_FLAGS] = s4_wqe_reg[`BSR_SWQE_FLAGS];
    ap_record[`BSR_AP_SQ_IDX] = s4_tx_reg;
    ap_record[`BSR_AP_LEN] = s4_wqe_reg[`BSR_SWQE_LEN];
    ap_record[`BSR_AP_LADDR] = s4_wqe_reg[`BSR_SWQE_LADDR];
    ap_record[`BSR_AP_LKEY] = s4_wqe_reg[`BSR_SWQE_LKEY];
    ap_record[`BSR_AP_WR_ID] = s4_wqe_reg[`BSR_SWQE_WR_ID];
  end

  // An ending session is handed to the item pipeline only once its WQE
  // fetch has returned, because a later session on the same index would
  // otherwise take the beats.
  reg end_push;
  reg [SESS_W-1:0] end_pick_index;
  reg [1:0] end_pick_reason;
  always @(*) begin
    end_push = 1'b0;
    end_pick_index = {SESS_W{1'b0}};
    end_pick_reason = END_NORMAL;
    for (i = NUM_SESS - 1; i >= 0; i = i - 1) begin
      if (valid_reg[i] && ending_reg[i] && !end_sent_reg[i] && !fetch_pending_reg[i]) begin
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
      .WIDTH(SESS_W + 2),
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

  wire unused_ok = &{1'b0, pkt_count, ap_count, end_count, window, s4_wqe_reg, 1'b0};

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
      if (fetch_done_valid && fetch_done_index == i[SESS_W-1:0] &&
          fetch_done_gen == gen_reg[i] && !fetch_done_err) begin
        buf_count_next[i] = buf_count_next[i] + fetch_done_count;
      end
      if (commit && send_packet && s4_last_reg && s4_index_reg == i[SESS_W-1:0]) begin
        buf_count_next[i] = buf_count_next[i] - 1'b1;
      end
      if ((fwd_pos_valid && fwd_index == i[SESS_W-1:0]) ||
          (create_valid && create_index == i[SESS_W-1:0])) begin
        buf_count_next[i] = 3'd0;
      end
    end
  end

  // session state updates, later ones take priority
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s1_index_reg <= {SESS_W{1'b0}};
      credits_reg  <= CREDIT_INIT;
      ap_seq_reg   <= {AP_SEQ_W{1'b0}};
      for (i = 0; i < NUM_SESS; i = i + 1) begin
        valid_reg[i] <= 1'b0;
        ending_reg[i] <= 1'b0;
        end_sent_reg[i] <= 1'b0;
        end_reason_reg[i] <= END_NORMAL;
        busy_reg[i] <= 1'b0;
        sent_reg[i] <= 1'b0;
        credit_seen_reg[i] <= 1'b0;
        fetch_pending_reg[i] <= 1'b0;
        fetch_fail_reg[i] <= 1'b0;
        buf_count_reg[i] <= 3'd0;
        quantum_reg[i] <= 34'd0;
        tx_reg[i] <= {IDX_W{1'b0}};
        new_reg[i] <= {IDX_W{1'b0}};
        offset_reg[i] <= {LEN_W{1'b0}};
        psn_reg[i] <= {PSN_W{1'b0}};
        ssn_reg[i] <= {`BSR_SSN_W{1'b0}};
        gen_reg[i] <= 8'd0;
        prod_reg[i] <= {IDX_W{1'b0}};
      end
    end else begin
      s1_valid_reg <= pick_valid;
      s1_index_reg <= pick_index;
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

      if (fetch_start_valid) begin
        fetch_pending_reg[fetch_start_index] <= 1'b1;
      end

      if (fetch_done_valid) begin
        fetch_pending_reg[fetch_done_index] <= 1'b0;
        if (fetch_done_gen == gen_reg[fetch_done_index] && fetch_done_err) begin
          fetch_fail_reg[fetch_done_index] <= 1'b1;
        end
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
          end_reason_reg[s4_index_reg] <= end_reason;
        end
        if (send_packet) begin
          sent_reg[s4_index_reg] <= 1'b1;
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
      end

      // forwards from the item pipeline
      if (fwd_prod_valid) begin
        prod_reg[fwd_index] <= fwd_prod;
      end

      if (fwd_credit_valid) begin
        credit_seen_reg[fwd_index] <= 1'b1;
      end

      if (fwd_pos_valid) begin
        tx_reg[fwd_index] <= fwd_tx;
        psn_reg[fwd_index] <= fwd_psn;
        ssn_reg[fwd_index] <= fwd_ssn;
        offset_reg[fwd_index] <= fwd_offset;
        gen_reg[fwd_index] <= fwd_gen;
        fetch_fail_reg[fwd_index] <= 1'b0;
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
    end else if (fwd_credit_valid) begin
      retired_reg[fwd_index] <= fwd_retired;
      una_reg[fwd_index] <= fwd_una;
    end
  end

endmodule
