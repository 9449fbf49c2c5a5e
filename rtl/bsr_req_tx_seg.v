// Requester transmit segmenter datapath

`include "bsr_defs.vh"

module bsr_req_tx_seg #(
    parameter SESS_W = 4,
    parameter PKT_W = 566,
    parameter AP_SEQ_W = 10
) (
    input wire clk,

    input wire [15:0] cfg_rec_cap,

    // session snapshot at the WQE read
    input wire [     SESS_W-1:0] s1_index,
    input wire                   s1_idle,
    input wire                   s1_fail,
    input wire                   s1_sent,
    input wire                   s1_resend,
    input wire [ `BSR_QPN_W-1:0] s1_qpn,
    input wire [`BSR_SLOT_W-1:0] s1_slot,
    input wire [            2:0] s1_pmtu,
    input wire [  `BSR_PD_W-1:0] s1_pd,
    input wire [           33:0] s1_quantum,
    input wire [ `BSR_IDX_W-1:0] s1_prod,
    input wire [ `BSR_SSN_W-1:0] s1_retired,
    input wire [ `BSR_PSN_W-1:0] s1_una,
    input wire [ `BSR_IDX_W-1:0] s1_tx,
    input wire [ `BSR_IDX_W-1:0] s1_new,
    input wire [ `BSR_LEN_W-1:0] s1_offset,
    input wire [ `BSR_PSN_W-1:0] s1_psn,
    input wire [ `BSR_SSN_W-1:0] s1_ssn,
    input wire [            7:0] s1_gen,
    input wire [            4:0] s1_ord_started,
    input wire [            4:0] s1_ord_done,
    input wire [            4:0] s1_max_ord,
    input wire [          511:0] wqe_even,
    input wire [          511:0] wqe_odd,

    // commit stage
    output reg [    SESS_W-1:0] s4_index_reg,
    output reg                  s4_idle_reg,
    output reg                  s4_fail_reg,
    output reg                  s4_sent_reg,
    output reg                  s4_resend_reg,
    output reg [`BSR_IDX_W-1:0] s4_tx_next_reg,
    output reg                  s4_last_wqe_reg,
    output reg [`BSR_PSN_W-1:0] s4_psn_next_reg,
    output reg [`BSR_SSN_W-1:0] s4_ssn_next_reg,
    output reg [           7:0] s4_gen_reg,
    output reg                  s4_new_reg,
    output reg                  s4_last_reg,
    output reg                  s4_ord_op_reg,
    output reg                  s4_fence_reg,
    output reg                  s4_block_reg,
    output reg                  s4_ord_block_reg,
    output reg [`BSR_LEN_W-1:0] s4_offset_next_reg,
    output reg [          33:0] s4_quantum_reg,

    // records of the committed packet
    input  wire                 send_marker,
    input  wire                 pin_release,
    input  wire [ AP_SEQ_W-1:0] ap_seq,
    output reg  [    PKT_W-1:0] pkt_record,
    output reg  [`BSR_AP_W-1:0] ap_record
);

  localparam IDX_W = `BSR_IDX_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam [33:0] PACKET_COST = 34'd64;
  localparam [PSN_W-1:0] PSN_ONE = 1;

  // packet record fields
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
  localparam PK_RESEND = 562;

  // S2 registers
  reg [SESS_W-1:0] s2_index_reg;
  reg s2_idle_reg;
  reg s2_fail_reg;
  reg s2_sent_reg;
  reg s2_resend_reg;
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
  reg [4:0] s2_ord_started_reg;
  reg [4:0] s2_ord_done_reg;
  reg [4:0] s2_max_ord_reg;

  always @(posedge clk) begin
    s2_index_reg <= s1_index;
    s2_idle_reg <= s1_idle;
    s2_fail_reg <= s1_fail;
    s2_sent_reg <= s1_sent;
    s2_resend_reg <= s1_resend;
    s2_qpn_reg <= s1_qpn;
    s2_slot_reg <= s1_slot;
    s2_pmtu_reg <= s1_pmtu;
    s2_pd_reg <= s1_pd;
    s2_quantum_reg <= s1_quantum;
    s2_prod_reg <= s1_prod;
    s2_retired_reg <= s1_retired;
    s2_una_reg <= s1_una;
    s2_tx_reg <= s1_tx;
    s2_new_reg <= s1_new;
    s2_offset_reg <= s1_offset;
    s2_psn_reg <= s1_psn;
    s2_ssn_reg <= s1_ssn;
    s2_gen_reg <= s1_gen;
    s2_ord_started_reg <= s1_ord_started;
    s2_ord_done_reg <= s1_ord_done;
    s2_max_ord_reg <= s1_max_ord;
  end

  // S2: decode the WQE, first subtractions
  wire [511:0] wqe = s2_tx_reg[0] ? wqe_odd : wqe_even;

  // Subtract the offset from the length of each bank and select after, to
  // keep the fanout of the bank select off the carry chains.
  wire [LEN_W-1:0] rem_even = wqe_even[`BSR_SWQE_LEN] - s2_offset_reg;
  wire [LEN_W-1:0] rem_odd = wqe_odd[`BSR_SWQE_LEN] - s2_offset_reg;
  wire [LEN_W-1:0] rem_m1_even = wqe_even[`BSR_SWQE_LEN] + ~s2_offset_reg;
  wire [LEN_W-1:0] rem_m1_odd = wqe_odd[`BSR_SWQE_LEN] + ~s2_offset_reg;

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

  reg [SESS_W-1:0] s3_index_reg;
  reg s3_idle_reg;
  reg s3_fail_reg;
  reg s3_sent_reg;
  reg s3_resend_reg;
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
  reg [4:0] s3_ord_left_reg;
  reg [4:0] s3_max_ord_reg;
  reg [LEN_W-1:0] s3_offset_reg;
  reg [LEN_W-1:0] s3_offset_next_reg;
  reg [33:0] s3_quantum_reg;

  always @(posedge clk) begin
    s3_index_reg <= s2_index_reg;
    s3_idle_reg <= s2_idle_reg;
    s3_fail_reg <= s2_fail_reg;
    s3_sent_reg <= s2_sent_reg;
    s3_resend_reg <= s2_resend_reg;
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
    s3_rem_reg <= s2_tx_reg[0] ? rem_odd : rem_even;
    s3_rem_m1_reg <= s2_tx_reg[0] ? rem_m1_odd : rem_m1_even;
    s3_psn_gap_reg <= s2_psn_reg - s2_una_reg;
    s3_unacked_reg <= s2_ssn_reg + ~s2_retired_reg;
    s3_ord_left_reg <= s2_ord_started_reg - s2_ord_done_reg;
    s3_max_ord_reg <= s2_max_ord_reg;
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
  wire fence = s3_wqe_reg[8+`BSR_WQE_FLAG_FENCE];
  wire ord_full = (is_read || is_atomic) && s3_ord_left_reg >= s3_max_ord_reg;
  wire fence_block = fence && s3_ord_left_reg != 5'd0;

  // Add the offset to the buffer addresses here rather than with the WQE
  // select.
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

  reg [`BSR_QPN_W-1:0] s4_qpn_reg;
  reg [`BSR_SLOT_W-1:0] s4_slot_reg;
  reg [`BSR_PD_W-1:0] s4_pd_reg;
  reg [IDX_W-1:0] s4_tx_reg;
  reg [PSN_W-1:0] s4_psn_reg;
  reg [PSN_W-1:0] s4_psn_last_reg;
  reg [`BSR_SSN_W-1:0] s4_ssn_reg;
  reg [511:0] s4_wqe_reg;
  reg s4_first_reg;
  reg s4_is_send_reg;
  reg s4_is_write_reg;
  reg s4_is_read_reg;
  reg s4_is_atomic_reg;
  reg s4_has_imm_reg;
  reg s4_bad_op_reg;
  reg [7:0] s4_opcode_reg;
  reg [12:0] s4_pay_len_reg;
  reg [LEN_W-1:0] s4_rem_reg;
  reg [31:0] s4_laddr_low_reg;
  reg s4_laddr_carry_reg;
  reg [31:0] s4_laddr_high_reg;
  reg [31:0] s4_laddr_high_up_reg;
  reg [31:0] s4_raddr_low_reg;
  reg s4_raddr_carry_reg;
  reg [31:0] s4_raddr_high_reg;
  reg [31:0] s4_raddr_high_up_reg;

  always @(posedge clk) begin
    s4_index_reg <= s3_index_reg;
    s4_idle_reg <= s3_idle_reg;
    s4_fail_reg <= s3_fail_reg;
    s4_sent_reg <= s3_sent_reg;
    s4_resend_reg <= s3_resend_reg;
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
    s4_ord_op_reg <= is_read || is_atomic;
    s4_fence_reg <= fence;
    s4_has_imm_reg <= has_imm;
    s4_bad_op_reg <= bad_op;
    s4_block_reg <= window_block || cap_block;
    s4_ord_block_reg <= ord_full || fence_block;
    s4_opcode_reg <= opcode;
    s4_pay_len_reg <= pay_len;
    s4_rem_reg <= s3_rem_reg;
    s4_laddr_low_reg <= laddr_low[31:0];
    s4_laddr_carry_reg <= laddr_low[32];
    s4_laddr_high_reg <= laddr[63:32];
    s4_laddr_high_up_reg <= laddr_high_up;
    s4_raddr_low_reg <= raddr_low[31:0];
    s4_raddr_carry_reg <= raddr_low[32];
    s4_raddr_high_reg <= raddr[63:32];
    s4_raddr_high_up_reg <= raddr_high_up;
    s4_offset_next_reg <= s3_offset_next_reg;
    s4_quantum_reg <= s3_quantum_reg - {21'd0, pay_len};
  end

  // S4: packet record toward the payload stage

  // The upper address word is picked by the carry here, one stage after the
  // add, because the carry of the 32-bit add cannot also drive 64 select
  // lines in the stage that computes it.
  wire [ADDR_W-1:0] s4_laddr = {
    s4_laddr_carry_reg ? s4_laddr_high_up_reg : s4_laddr_high_reg, s4_laddr_low_reg
  };
  wire [ADDR_W-1:0] s4_raddr = {
    s4_raddr_carry_reg ? s4_raddr_high_up_reg : s4_raddr_high_reg, s4_raddr_low_reg
  };
  reg [`BSR_PH_W-1:0] header;
  wire [ADDR_W-1:0] reth_va = s4_is_read_reg ? s4_raddr : s4_wqe_reg[`BSR_SWQE_RADDR];
  wire has_reth = (s4_is_write_reg && s4_first_reg) || s4_is_read_reg || s4_is_atomic_reg;
  wire [LEN_W-1:0] dma_len = s4_is_atomic_reg ? 32'd8 :
      (s4_is_read_reg ? s4_rem_reg : s4_wqe_reg[`BSR_SWQE_LEN]);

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

    // A marker can follow a pick that found the WQE buffer empty, so it
    // carries none of the WQE fields.
    pkt_record = {PKT_W{1'b0}};
    pkt_record[PK_MARKER] = send_marker;
    pkt_record[PK_PIN_REL] = pin_release;
    pkt_record[PK_SLOT+:`BSR_SLOT_W] = s4_slot_reg;
    pkt_record[PK_GEN+:8] = s4_gen_reg;
    pkt_record[PK_AP_SEQ+:AP_SEQ_W] = ap_seq;
    pkt_record[PK_PD+:`BSR_PD_W] = s4_pd_reg;
    pkt_record[PK_PH+:`BSR_PH_W] = header;
    if (!send_marker) begin
      pkt_record[PK_ERR] = s4_bad_op_reg;
      pkt_record[PK_LADDR+:ADDR_W] = s4_laddr;
      pkt_record[PK_LKEY+:32] = s4_wqe_reg[`BSR_SWQE_LKEY];
      pkt_record[PK_RESEND] = s4_resend_reg;
    end
  end

  // append message toward requester completion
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

  wire unused_ok = &{1'b0, window, s4_wqe_reg, 1'b0};

endmodule
