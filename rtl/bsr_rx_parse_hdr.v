// Receive header decode

`include "bsr_defs.vh"

module bsr_rx_parse_hdr #(
    parameter HDR_BYTES = 128,
    parameter RES_W = `BSR_PH_W + 28
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire [HDR_BYTES*8-1:0] s_hdr,
    output wire m_valid,
    output wire [RES_W-1:0] m_result
);

  localparam LEN_W = 16;

  // result word
  localparam RES_PH = 0;
  localparam RES_HL = `BSR_PH_W;
  localparam RES_IP_END = RES_HL + 7;
  localparam RES_CE = RES_IP_END + LEN_W + 1;
  localparam RES_IPV6 = RES_CE + 1;
  localparam RES_CLASS = RES_IPV6 + 1;

  localparam [1:0] CLASS_FW = 2'd0;
  localparam [1:0] CLASS_BAD = 2'd1;
  localparam [1:0] CLASS_ROCE = 2'd2;
  localparam [1:0] CLASS_ROCE_FW = 2'd3;

  localparam [2:0] EXT_NONE = 3'd0;
  localparam [2:0] EXT_RETH = 3'd1;
  localparam [2:0] EXT_RETH_IMM = 3'd2;
  localparam [2:0] EXT_AETH = 3'd3;
  localparam [2:0] EXT_ATOMIC_ACK = 3'd4;
  localparam [2:0] EXT_ATOMIC = 3'd5;
  localparam [2:0] EXT_IMM = 3'd6;
  localparam [2:0] EXT_IETH = 3'd7;

  `include "bsr_byte_order.vh"

  // Stage 1: find the layout
  wire vlan = byte_swap16(s_hdr[12*8+:16]) == `BSR_ETHERTYPE_VLAN;
  wire [15:0] ethertype = vlan ? byte_swap16(s_hdr[16*8+:16]) : byte_swap16(s_hdr[12*8+:16]);
  wire [20*8-1:0] ip_bytes = vlan ? s_hdr[18*8+:20*8] : s_hdr[14*8+:20*8];
  wire is_ipv6 = ethertype == `BSR_ETHERTYPE_IPV6;
  reg [48*8-1:0] upper_bytes;

  always @(*) begin
    case ({
      vlan, is_ipv6
    })
      2'b00:   upper_bytes = s_hdr[34*8+:48*8];
      2'b01:   upper_bytes = s_hdr[54*8+:48*8];
      2'b10:   upper_bytes = s_hdr[38*8+:48*8];
      default: upper_bytes = s_hdr[58*8+:48*8];
    endcase
  end

  reg p1_valid_reg;
  reg p1_vlan_reg;
  reg p1_ipv4_reg;
  reg p1_ipv6_reg;
  reg [20*8-1:0] p1_ip_reg;
  reg [48*8-1:0] p1_upper_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= s_valid;
    end
    p1_vlan_reg  <= vlan;
    p1_ipv4_reg  <= ethertype == `BSR_ETHERTYPE_IPV4;
    p1_ipv6_reg  <= is_ipv6;
    p1_ip_reg    <= ip_bytes;
    p1_upper_reg <= upper_bytes;
  end

  // Stage 2: header checks, opcode, first checksum sums
  wire [7:0] p1_opcode = p1_upper_reg[8*8+:8];
  wire [15:0] p1_v4_total = byte_swap16(p1_ip_reg[2*8+:16]);
  wire [15:0] p1_v6_payload = byte_swap16(p1_ip_reg[4*8+:16]);
  wire [15:0] p1_udp_len = byte_swap16(p1_upper_reg[4*8+:16]);
  wire p1_v4_ok_version = p1_ip_reg[7:4] == 4'd4;
  wire p1_v6_ok_version = p1_ip_reg[7:4] == 4'd6;
  wire p1_v4_plain = (p1_ip_reg[3:0] == 4'd5) && (p1_ip_reg[6*8+:8] & 8'h3F) == 8'd0 &&
      p1_ip_reg[7*8+:8] == 8'd0 && p1_ip_reg[9*8+:8] == `BSR_IP_PROTO_UDP;
  wire p1_v6_udp = p1_ip_reg[6*8+:8] == `BSR_IP_PROTO_UDP;
  wire p1_roce_port = byte_swap16(p1_upper_reg[2*8+:16]) == `BSR_UDP_PORT_ROCE;
  reg [2:0] ext_kind;
  reg [4:0] ext_len;
  reg rc_opcode;

  always @(*) begin
    rc_opcode = 1'b1;
    case (p1_opcode)
      `BSR_OP_WRITE_FIRST, `BSR_OP_WRITE_ONLY, `BSR_OP_READ_REQ: begin
        ext_kind = EXT_RETH;
        ext_len  = `BSR_RETH_BYTES;
      end
      `BSR_OP_WRITE_ONLY_IMM: begin
        ext_kind = EXT_RETH_IMM;
        ext_len  = `BSR_RETH_BYTES + `BSR_IMMDT_BYTES;
      end
      `BSR_OP_READ_RESP_FIRST, `BSR_OP_READ_RESP_LAST, `BSR_OP_READ_RESP_ONLY, `BSR_OP_ACK: begin
        ext_kind = EXT_AETH;
        ext_len  = `BSR_AETH_BYTES;
      end
      `BSR_OP_ATOMIC_ACK: begin
        ext_kind = EXT_ATOMIC_ACK;
        ext_len  = `BSR_AETH_BYTES + `BSR_ATOMICACK_BYTES;
      end
      `BSR_OP_CMP_SWAP, `BSR_OP_FETCH_ADD: begin
        ext_kind = EXT_ATOMIC;
        ext_len  = `BSR_ATOMICETH_BYTES;
      end
      `BSR_OP_SEND_LAST_IMM, `BSR_OP_SEND_ONLY_IMM, `BSR_OP_WRITE_LAST_IMM: begin
        ext_kind = EXT_IMM;
        ext_len  = `BSR_IMMDT_BYTES;
      end
      `BSR_OP_SEND_LAST_INV, `BSR_OP_SEND_ONLY_INV: begin
        ext_kind = EXT_IETH;
        ext_len  = `BSR_IMMDT_BYTES;
      end
      `BSR_OP_SEND_FIRST, `BSR_OP_SEND_MIDDLE, `BSR_OP_SEND_LAST, `BSR_OP_SEND_ONLY,
          `BSR_OP_WRITE_MIDDLE, `BSR_OP_WRITE_LAST, `BSR_OP_READ_RESP_MIDDLE: begin
        ext_kind = EXT_NONE;
        ext_len  = 5'd0;
      end
      `BSR_OP_CNP: begin
        ext_kind = EXT_NONE;
        ext_len  = 5'd16;
      end
      default: begin
        ext_kind  = EXT_NONE;
        ext_len   = 5'd0;
        rc_opcode = 1'b0;
      end
    endcase
  end

  // Add the IPv4 header words in pairs
  wire [16*5+4:0] pair_sums;

  genvar pair;
  generate
    for (pair = 0; pair < 5; pair = pair + 1) begin : g_pair
      assign pair_sums[pair*17+:17] = {1'b0, byte_swap16(
          p1_ip_reg[pair*32+:16]
      )} + {1'b0, byte_swap16(
          p1_ip_reg[pair*32+16+:16]
      )};
    end
  endgenerate

  reg p2_valid_reg;
  reg p2_vlan_reg;
  reg p2_ipv4_reg;
  reg p2_ipv6_reg;
  reg p2_bad_reg;
  reg p2_roce_reg;
  reg p2_rc_reg;
  reg [2:0] p2_ext_reg;
  reg [4:0] p2_ext_len_reg;
  reg [15:0] p2_ip_len_reg;
  reg [15:0] p2_udp_len_reg;
  reg [48*8-1:0] p2_upper_reg;
  reg [1:0] p2_ecn_reg;
  reg [16*5+4:0] p2_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
    p2_vlan_reg <= p1_vlan_reg;
    p2_ipv4_reg <= p1_ipv4_reg;
    p2_ipv6_reg <= p1_ipv6_reg;
    p2_bad_reg <= (p1_ipv4_reg && !p1_v4_ok_version) || (p1_ipv6_reg && !p1_v6_ok_version);
    p2_roce_reg <= p1_roce_port && ((p1_ipv4_reg && p1_v4_plain) || (p1_ipv6_reg && p1_v6_udp));
    p2_rc_reg <= rc_opcode;
    p2_ext_reg <= ext_kind;
    p2_ext_len_reg <= ext_len;
    p2_ip_len_reg <= p1_ipv6_reg ? p1_v6_payload + 16'd40 : p1_v4_total;
    p2_udp_len_reg <= p1_udp_len;
    p2_upper_reg <= p1_upper_reg;
    p2_ecn_reg <= p1_ipv6_reg ? p1_ip_reg[13:12] : p1_ip_reg[9:8];
    p2_sum_reg <= pair_sums;
  end

  // Stage 3: lengths, fields, checksum sums
  wire [7:0] p2_opcode = p2_upper_reg[8*8+:8];
  wire [1:0] p2_pad = p2_upper_reg[9*8+4+:2];
  wire [6:0] p2_hl_base = {p2_vlan_reg, p2_ipv6_reg} == 2'b00 ? 7'd54 :
      {p2_vlan_reg, p2_ipv6_reg} == 2'b01 ? 7'd74 : {p2_vlan_reg, p2_ipv6_reg} == 2'b10 ? 7'd58 : 7'd78;
  wire [7:0] p2_overhead = 8'd24 + {3'd0, p2_ext_len_reg} + {6'd0, p2_pad};
  wire [28*8-1:0] ext = p2_upper_reg[20*8+:28*8];
  reg [`BSR_PH_W-1:0] ph;

  always @(*) begin
    ph = {`BSR_PH_W{1'b0}};
    ph[`BSR_PH_OPCODE] = p2_opcode;
    ph[`BSR_PH_SE] = p2_upper_reg[9*8+7];
    ph[`BSR_PH_PADCNT] = p2_pad;
    ph[`BSR_PH_BECN] = p2_upper_reg[12*8+6];
    ph[`BSR_PH_QPN] = byte_swap24(p2_upper_reg[13*8+:24]);
    ph[`BSR_PH_ACKREQ] = p2_upper_reg[16*8+7];
    ph[`BSR_PH_PSN] = byte_swap24(p2_upper_reg[17*8+:24]);
    case (p2_ext_reg)
      EXT_RETH, EXT_RETH_IMM: begin
        ph[`BSR_PH_VA] = byte_swap64(ext[0+:64]);
        ph[`BSR_PH_RKEY] = byte_swap32(ext[64+:32]);
        ph[`BSR_PH_DMALEN] = byte_swap32(ext[96+:32]);
        if (p2_ext_reg == EXT_RETH_IMM) begin
          ph[`BSR_PH_IMM] = byte_swap32(ext[128+:32]);
        end
      end
      EXT_AETH, EXT_ATOMIC_ACK: begin
        ph[`BSR_PH_SYN] = ext[0+:8];
        ph[`BSR_PH_MSN] = byte_swap24(ext[8+:24]);
        if (p2_ext_reg == EXT_ATOMIC_ACK) begin
          ph[`BSR_PH_SWAP] = byte_swap64(ext[32+:64]);
        end
      end
      EXT_ATOMIC: begin
        ph[`BSR_PH_VA]   = byte_swap64(ext[0+:64]);
        ph[`BSR_PH_RKEY] = byte_swap32(ext[64+:32]);
        ph[`BSR_PH_SWAP] = byte_swap64(ext[96+:64]);
        ph[`BSR_PH_CMP]  = byte_swap64(ext[160+:64]);
      end
      EXT_IMM: begin
        ph[`BSR_PH_IMM] = byte_swap32(ext[0+:32]);
      end
      EXT_IETH: begin
        ph[`BSR_PH_RKEY] = byte_swap32(ext[0+:32]);
      end
      default: begin
        ph[`BSR_PH_IMM] = 32'd0;
      end
    endcase
  end

  reg p3_valid_reg;
  reg [`BSR_PH_W-1:0] p3_ph_reg;
  reg p3_ipv4_reg;
  reg p3_ipv6_reg;
  reg p3_bad_reg;
  reg p3_roce_reg;
  reg p3_rc_reg;
  reg p3_tver_ok_reg;
  reg p3_ce_reg;
  reg [6:0] p3_hl_reg;
  reg [LEN_W:0] p3_ip_end_reg;
  reg p3_udp_match_reg;
  reg [LEN_W:0] p3_paylen_reg;
  reg [18:0] p3_sum_reg;
  reg [17:0] p3_sum_rest_reg;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_valid_reg;
    end
    p3_ph_reg <= ph;
    p3_ipv4_reg <= p2_ipv4_reg;
    p3_ipv6_reg <= p2_ipv6_reg;
    p3_bad_reg <= p2_bad_reg;
    p3_roce_reg <= p2_roce_reg;
    p3_rc_reg <= p2_rc_reg;
    p3_tver_ok_reg <= p2_upper_reg[9*8+:4] == 4'd0;
    p3_ce_reg <= p2_ecn_reg == 2'b11;
    p3_hl_reg <= p2_hl_base + {2'd0, p2_ext_len_reg};
    p3_ip_end_reg <= {1'b0, p2_ip_len_reg} + (p2_vlan_reg ? 17'd18 : 17'd14);
    p3_udp_match_reg <= p2_udp_len_reg == p2_ip_len_reg - (p2_ipv6_reg ? 16'd40 : 16'd20);
    p3_paylen_reg <= {1'b0, p2_udp_len_reg} - {9'd0, p2_overhead};
    p3_sum_reg <= {2'b00, p2_sum_reg[0+:17]} + {2'b00, p2_sum_reg[17+:17]} +
        {2'b00, p2_sum_reg[34+:17]};
    p3_sum_rest_reg <= {1'b0, p2_sum_reg[51+:17]} + {1'b0, p2_sum_reg[68+:17]};
  end

  // Stage 4: fold the checksum
  reg p4_valid_reg;
  reg [`BSR_PH_W-1:0] p4_ph_reg;
  reg p4_ipv4_reg;
  reg p4_ipv6_reg;
  reg p4_bad_reg;
  reg p4_roce_reg;
  reg p4_rc_reg;
  reg p4_tver_ok_reg;
  reg p4_ce_reg;
  reg [6:0] p4_hl_reg;
  reg [LEN_W:0] p4_ip_end_reg;
  reg p4_len_ok_reg;
  reg [19:0] p4_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      p4_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= p3_valid_reg;
    end
    p4_ph_reg <= p3_ph_reg;
    p4_ph_reg[`BSR_PH_PAYLEN] <= p3_paylen_reg[`BSR_PKTLEN_W-1:0];
    p4_ipv4_reg <= p3_ipv4_reg;
    p4_ipv6_reg <= p3_ipv6_reg;
    p4_bad_reg <= p3_bad_reg;
    p4_roce_reg <= p3_roce_reg;
    p4_rc_reg <= p3_rc_reg;
    p4_tver_ok_reg <= p3_tver_ok_reg;
    p4_ce_reg <= p3_ce_reg;
    p4_hl_reg <= p3_hl_reg;
    p4_ip_end_reg <= p3_ip_end_reg;
    p4_len_ok_reg <= p3_udp_match_reg && !p3_paylen_reg[LEN_W] &&
        p3_paylen_reg[LEN_W-1:`BSR_PKTLEN_W] == {(LEN_W - `BSR_PKTLEN_W) {1'b0}};
    p4_sum_reg <= {1'b0, p3_sum_reg} + {2'd0, p3_sum_rest_reg};
  end

  // Stage 5: classify
  wire [16:0] fold = {1'b0, p4_sum_reg[15:0]} + {13'd0, p4_sum_reg[19:16]};
  wire [15:0] folded = fold[15:0] + {15'd0, fold[16]};
  wire checksum_ok = !p4_ipv4_reg || folded == 16'hFFFF;
  wire [23:0] qpn = p4_ph_reg[`BSR_PH_QPN];
  wire low_qp = qpn < 24'd2;
  reg [1:0] frame_class;
  reg p5_valid_reg;
  reg [RES_W-1:0] p5_result_reg;

  always @(*) begin
    if (p4_bad_reg) begin
      frame_class = CLASS_BAD;
    end else if (!p4_roce_reg) begin
      frame_class = CLASS_FW;
    end else if (!checksum_ok || !p4_len_ok_reg || !p4_tver_ok_reg) begin
      frame_class = CLASS_BAD;
    end else if (!p4_rc_reg || low_qp) begin
      frame_class = CLASS_ROCE_FW;
    end else begin
      frame_class = CLASS_ROCE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      p5_valid_reg <= 1'b0;
    end else begin
      p5_valid_reg <= p4_valid_reg;
    end
    p5_result_reg[RES_PH+:`BSR_PH_W] <= p4_ph_reg;
    p5_result_reg[RES_HL+:7] <= p4_hl_reg;
    p5_result_reg[RES_IP_END+:LEN_W+1] <= p4_ip_end_reg;
    p5_result_reg[RES_CE] <= p4_ce_reg;
    p5_result_reg[RES_IPV6] <= p4_ipv6_reg;
    p5_result_reg[RES_CLASS+:2] <= frame_class;
  end

  assign m_valid  = p5_valid_reg;
  assign m_result = p5_result_reg;

endmodule
