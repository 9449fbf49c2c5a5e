// Transmit header builder

`include "bsr_defs.vh"

module bsr_tx_encap_hdr #(
    parameter DATA_W = `BSR_DATA_W,
    parameter AV_W = 446,
    parameter JOB_W = 1024 + 7 + 3 * (`BSR_PKTLEN_W + 1) + `BSR_BUF_AW + 16 + 2 + $clog2(
        DATA_W / 8
    ) + 5
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire [`BSR_PH_W-1:0] s_ph,
    input wire [1:0] s_src,
    input wire [AV_W-1:0] s_av,
    output wire m_valid,
    output wire [JOB_W-1:0] m_job
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam HDR_BYTES = 128;
  localparam LEN_W = `BSR_PKTLEN_W + 1;
  localparam OFF_W = `BSR_BUF_AW;
  localparam CNT_W = 8;

  // address-vector word, packed by the top
  localparam AV_DMAC = 0;
  localparam AV_SMAC = 48;
  localparam AV_VLAN = 96;
  localparam AV_FLAG_VLAN = 112;
  localparam AV_FLAG_IPV6 = 113;
  localparam AV_TCLASS = 114;
  localparam AV_HOP = 122;
  localparam AV_FLOW = 130;
  localparam AV_SPORT = 150;
  localparam AV_SIP = 166;
  localparam AV_DIP = 294;
  localparam AV_RQPN = 422;

  // job word
  localparam JOB_HDR = 0;
  localparam JOB_HL = HDR_BYTES * 8;
  localparam JOB_PAYLEN = JOB_HL + 7;
  localparam JOB_PAYOFF = JOB_PAYLEN + LEN_W;
  localparam JOB_CE = JOB_PAYOFF + OFF_W;
  localparam JOB_FLEN = JOB_CE + LEN_W;
  localparam JOB_NOUT = JOB_FLEN + LEN_W;
  localparam JOB_NBUF = JOB_NOUT + CNT_W;
  localparam JOB_SKEW = JOB_NBUF + CNT_W;
  localparam JOB_ROT = JOB_SKEW + 2;
  localparam JOB_SRC = JOB_ROT + BEAT_LOG2;
  localparam JOB_VLAN = JOB_SRC + 2;
  localparam JOB_IPV6 = JOB_VLAN + 1;
  localparam JOB_RAW = JOB_IPV6 + 1;

  localparam [1:0] SRC_FW = 2'd3;
  localparam [LEN_W-1:0] MIN_FRAME = `BSR_MIN_FRAME_BYTES;
  localparam [LEN_W-1:0] BEAT_ROUND = BEAT_BYTES - 1;

  // extension header kinds
  localparam [2:0] EXT_NONE = 3'd0;
  localparam [2:0] EXT_RETH = 3'd1;
  localparam [2:0] EXT_RETH_IMM = 3'd2;
  localparam [2:0] EXT_AETH = 3'd3;
  localparam [2:0] EXT_ATOMIC_ACK = 3'd4;
  localparam [2:0] EXT_ATOMIC = 3'd5;
  localparam [2:0] EXT_IMM = 3'd6;
  localparam [2:0] EXT_CNP = 3'd7;

  `include "bsr_byte_order.vh"

  // stage 2
  reg st2_valid_reg;
  reg [`BSR_PH_W-1:0] st2_ph_reg;
  reg [AV_W-1:0] st2_av_reg;
  reg [1:0] st2_src_reg;
  reg [2:0] st2_ext_reg;
  reg [6:0] st2_hl_reg;
  reg [6:0] st2_hl_pad_reg;
  reg [6:0] st2_udp_extra_reg;
  reg [1:0] st2_pad_reg;

  // stage 3
  reg st3_valid_reg;
  reg [`BSR_PH_W-1:0] st3_ph_reg;
  reg [AV_W-1:0] st3_av_reg;
  reg [1:0] st3_src_reg;
  reg [2:0] st3_ext_reg;
  reg [6:0] st3_hl_reg;
  reg [1:0] st3_pad_reg;
  reg [LEN_W-1:0] st3_udp_len_reg;
  reg [LEN_W-1:0] st3_ce_reg;
  reg [LEN_W-1:0] st3_buf_end_reg;
  reg [BEAT_LOG2+1:0] st3_diff_reg;
  reg [16:0] st3_sum_src_reg;
  reg [16:0] st3_sum_dst_reg;
  reg [17:0] st3_sum_fixed_reg;

  // stage 4
  reg st4_valid_reg;
  reg [`BSR_PH_W-1:0] st4_ph_reg;
  reg [AV_W-1:0] st4_av_reg;
  reg [1:0] st4_src_reg;
  reg [2:0] st4_ext_reg;
  reg [6:0] st4_hl_reg;
  reg [1:0] st4_pad_reg;
  reg [LEN_W-1:0] st4_udp_len_reg;
  reg [LEN_W-1:0] st4_ip_len_reg;
  reg [LEN_W-1:0] st4_ce_reg;
  reg [LEN_W-1:0] st4_end_reg;
  reg [CNT_W-1:0] st4_nbuf_reg;
  reg [BEAT_LOG2+1:0] st4_diff_reg;
  reg [18:0] st4_sum_reg;

  // stage 5
  reg st5_valid_reg;
  reg [HDR_BYTES*8-1:0] st5_hdr_reg;
  reg [LEN_W-1:0] st5_paylen_reg;
  reg [OFF_W-1:0] st5_payoff_reg;
  reg [1:0] st5_src_reg;
  reg st5_vlan_reg;
  reg st5_ipv6_reg;
  reg [6:0] st5_hl_reg;
  reg [LEN_W-1:0] st5_ce_reg;
  reg [LEN_W-1:0] st5_flen_reg;
  reg [CNT_W-1:0] st5_nbuf_reg;
  reg [BEAT_LOG2+1:0] st5_diff_reg;
  reg [19:0] st5_sum_reg;

  // stage 6
  reg st6_valid_reg;
  reg [JOB_W-1:0] st6_job_reg;

  wire [7:0] opcode = s_ph[`BSR_PH_OPCODE];
  wire [LEN_W-1:0] paylen = {1'b0, s_ph[`BSR_PH_PAYLEN]};
  wire raw = s_src == SRC_FW;
  wire av_vlan = s_av[AV_FLAG_VLAN];
  wire av_ipv6 = s_av[AV_FLAG_IPV6];
  reg [2:0] ext_kind;
  reg [4:0] ext_len;
  reg [6:0] hl_base;
  wire [1:0] pad = raw ? 2'd0 : (2'd0 - paylen[1:0]);

  // Decode the extension headers
  always @(*) begin
    case (opcode)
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
      `BSR_OP_SEND_LAST_IMM, `BSR_OP_SEND_ONLY_IMM, `BSR_OP_WRITE_LAST_IMM,
          `BSR_OP_SEND_LAST_INV, `BSR_OP_SEND_ONLY_INV: begin
        ext_kind = EXT_IMM;
        ext_len  = `BSR_IMMDT_BYTES;
      end
      `BSR_OP_CNP: begin
        ext_kind = EXT_CNP;
        ext_len  = 5'd16;
      end
      default: begin
        ext_kind = EXT_NONE;
        ext_len  = 5'd0;
      end
    endcase
    case ({
      av_vlan, av_ipv6
    })
      2'b00:   hl_base = 7'd54;
      2'b01:   hl_base = 7'd74;
      2'b10:   hl_base = 7'd58;
      default: hl_base = 7'd78;
    endcase
  end

  // Stage 2: header length and fixed parts of the lengths
  always @(posedge clk) begin
    if (rst) begin
      st2_valid_reg <= 1'b0;
    end else begin
      st2_valid_reg <= s_valid;
    end
    st2_ph_reg  <= s_ph;
    st2_av_reg  <= s_av;
    st2_src_reg <= s_src;
    st2_ext_reg <= ext_kind;
    st2_pad_reg <= pad;
    if (raw) begin
      st2_hl_reg <= 7'd0;
      st2_hl_pad_reg <= 7'd0;
    end else begin
      st2_hl_reg <= hl_base + {2'd0, ext_len};
      st2_hl_pad_reg <= hl_base + {2'd0, ext_len} + {5'd0, pad};
    end
    st2_udp_extra_reg <= 7'd24 + {2'd0, ext_len} + {5'd0, pad};
  end

  wire [LEN_W-1:0] st2_paylen = {1'b0, st2_ph_reg[`BSR_PH_PAYLEN]};
  wire [16:0] st2_payoff = st2_ph_reg[`BSR_PH_PAYOFF];
  wire [BEAT_LOG2-1:0] st2_lane = st2_payoff[BEAT_LOG2-1:0];
  wire [31:0] st2_sip_v4 = st2_av_reg[AV_SIP+96+:32];
  wire [31:0] st2_dip_v4 = st2_av_reg[AV_DIP+96+:32];
  wire [7:0] st2_tos = {st2_av_reg[AV_TCLASS+2+:6], 2'b10};

  // Stage 3: lengths and checksum partial sums
  always @(posedge clk) begin
    if (rst) begin
      st3_valid_reg <= 1'b0;
    end else begin
      st3_valid_reg <= st2_valid_reg;
    end
    st3_ph_reg <= st2_ph_reg;
    st3_av_reg <= st2_av_reg;
    st3_src_reg <= st2_src_reg;
    st3_ext_reg <= st2_ext_reg;
    st3_hl_reg <= st2_hl_reg;
    st3_pad_reg <= st2_pad_reg;
    st3_udp_len_reg <= st2_paylen + {{(LEN_W - 7) {1'b0}}, st2_udp_extra_reg};
    st3_ce_reg <= st2_paylen + {{(LEN_W - 7) {1'b0}}, st2_hl_pad_reg};
    st3_buf_end_reg <= st2_paylen + {{(LEN_W - BEAT_LOG2) {1'b0}}, st2_lane} + BEAT_ROUND;
    st3_diff_reg <= {2'b00, st2_lane} - {{(BEAT_LOG2 + 2 - 7) {1'b0}}, st2_hl_reg};
    st3_sum_src_reg <= {1'b0, st2_sip_v4[0+:8], st2_sip_v4[8+:8]} +
        {1'b0, st2_sip_v4[16+:8], st2_sip_v4[24+:8]};
    st3_sum_dst_reg <= {1'b0, st2_dip_v4[0+:8], st2_dip_v4[8+:8]} +
        {1'b0, st2_dip_v4[16+:8], st2_dip_v4[24+:8]};
    st3_sum_fixed_reg <= {2'b00, 8'h45, st2_tos} + {2'b00, st2_av_reg[AV_HOP+:8],
        `BSR_IP_PROTO_UDP} + 18'h04000;
  end

  // Stage 4: IP length, buffer beats and the address sum
  always @(posedge clk) begin
    if (rst) begin
      st4_valid_reg <= 1'b0;
    end else begin
      st4_valid_reg <= st3_valid_reg;
    end
    st4_ph_reg <= st3_ph_reg;
    st4_av_reg <= st3_av_reg;
    st4_src_reg <= st3_src_reg;
    st4_ext_reg <= st3_ext_reg;
    st4_hl_reg <= st3_hl_reg;
    st4_pad_reg <= st3_pad_reg;
    st4_udp_len_reg <= st3_udp_len_reg;
    st4_ip_len_reg <= st3_udp_len_reg + 14'd20;
    st4_ce_reg <= st3_ce_reg;
    if (st3_src_reg == SRC_FW) begin
      st4_end_reg <= {1'b0, st3_ph_reg[`BSR_PH_PAYLEN]};
    end else begin
      st4_end_reg <= st3_ce_reg + `BSR_ICRC_BYTES;
    end
    if (st3_ph_reg[`BSR_PH_PAYLEN] == {`BSR_PKTLEN_W{1'b0}}) begin
      st4_nbuf_reg <= {CNT_W{1'b0}};
    end else begin
      st4_nbuf_reg <= {{(CNT_W - LEN_W + BEAT_LOG2) {1'b0}}, st3_buf_end_reg[LEN_W-1:BEAT_LOG2]};
    end
    st4_diff_reg <= st3_diff_reg;
    st4_sum_reg  <= {2'b00, st3_sum_src_reg} + {2'b00, st3_sum_dst_reg} + {1'b0, st3_sum_fixed_reg};
  end

  // Assemble the headers in wire order
  wire [7:0] st4_opcode = st4_ph_reg[`BSR_PH_OPCODE];
  wire st4_vlan = st4_av_reg[AV_FLAG_VLAN];
  wire st4_ipv6 = st4_av_reg[AV_FLAG_IPV6];
  wire [7:0] st4_tclass = {st4_av_reg[AV_TCLASS+2+:6], 2'b10};
  wire [19:0] st4_flow = st4_av_reg[AV_FLOW+:20];
  wire st4_becn = st4_ph_reg[`BSR_PH_BECN] || (st4_opcode == `BSR_OP_CNP);
  wire [16:0] st4_payoff = st4_ph_reg[`BSR_PH_PAYOFF];
  reg [28*8-1:0] ext_bytes;
  wire [12*8-1:0] bth_bytes;
  wire [8*8-1:0] udp_bytes;
  wire [48*8-1:0] upper_bytes;
  wire [20*8-1:0] ip4_bytes;
  wire [40*8-1:0] ip6_bytes;
  wire [88*8-1:0] l3_bytes;
  wire [18*8-1:0] eth_bytes;
  wire [HDR_BYTES*8-1:0] hdr_bytes;

  always @(*) begin
    ext_bytes = {28 * 8{1'b0}};
    case (st4_ext_reg)
      EXT_RETH, EXT_RETH_IMM: begin
        ext_bytes[0+:64]  = byte_swap64(st4_ph_reg[`BSR_PH_VA]);
        ext_bytes[64+:32] = byte_swap32(st4_ph_reg[`BSR_PH_RKEY]);
        ext_bytes[96+:32] = byte_swap32(st4_ph_reg[`BSR_PH_DMALEN]);
        if (st4_ext_reg == EXT_RETH_IMM) begin
          ext_bytes[128+:32] = byte_swap32(st4_ph_reg[`BSR_PH_IMM]);
        end
      end
      EXT_AETH, EXT_ATOMIC_ACK: begin
        ext_bytes[0+:8]  = st4_ph_reg[`BSR_PH_SYN];
        ext_bytes[8+:24] = byte_swap24(st4_ph_reg[`BSR_PH_MSN]);
        if (st4_ext_reg == EXT_ATOMIC_ACK) begin
          ext_bytes[32+:64] = byte_swap64(st4_ph_reg[`BSR_PH_SWAP]);
        end
      end
      EXT_ATOMIC: begin
        ext_bytes[0+:64]   = byte_swap64(st4_ph_reg[`BSR_PH_VA]);
        ext_bytes[64+:32]  = byte_swap32(st4_ph_reg[`BSR_PH_RKEY]);
        ext_bytes[96+:64]  = byte_swap64(st4_ph_reg[`BSR_PH_SWAP]);
        ext_bytes[160+:64] = byte_swap64(st4_ph_reg[`BSR_PH_CMP]);
      end
      EXT_IMM: begin
        // Send with Invalidate carries its R_Key in the IETH
        if (st4_opcode == `BSR_OP_SEND_LAST_INV || st4_opcode == `BSR_OP_SEND_ONLY_INV) begin
          ext_bytes[0+:32] = byte_swap32(st4_ph_reg[`BSR_PH_RKEY]);
        end else begin
          ext_bytes[0+:32] = byte_swap32(st4_ph_reg[`BSR_PH_IMM]);
        end
      end
      default: begin
        ext_bytes = {28 * 8{1'b0}};
      end
    endcase
  end

  assign bth_bytes = {
    byte_swap24(st4_ph_reg[`BSR_PH_PSN]),
    st4_ph_reg[`BSR_PH_ACKREQ],
    7'd0,
    byte_swap24(st4_av_reg[AV_RQPN+:24]),
    1'b0,
    st4_becn,
    6'd0,
    byte_swap16(`BSR_DEFAULT_PKEY),
    st4_ph_reg[`BSR_PH_SE],
    1'b0,
    st4_pad_reg,
    4'd0,
    st4_opcode
  };

  assign udp_bytes = {
    16'd0,
    byte_swap16({2'b00, st4_udp_len_reg}),
    byte_swap16(`BSR_UDP_PORT_ROCE),
    byte_swap16(st4_av_reg[AV_SPORT+:16])
  };

  assign upper_bytes = {ext_bytes, bth_bytes, udp_bytes};

  // The IPv4 checksum goes in at stage 6
  assign ip4_bytes = {
    st4_av_reg[AV_DIP+96+:32],
    st4_av_reg[AV_SIP+96+:32],
    16'd0,
    `BSR_IP_PROTO_UDP,
    st4_av_reg[AV_HOP+:8],
    byte_swap16(16'h4000),
    16'd0,
    byte_swap16({2'b00, st4_ip_len_reg}),
    st4_tclass,
    8'h45
  };

  assign ip6_bytes = {
    st4_av_reg[AV_DIP+:128],
    st4_av_reg[AV_SIP+:128],
    st4_av_reg[AV_HOP+:8],
    `BSR_IP_PROTO_UDP,
    byte_swap16({2'b00, st4_udp_len_reg}),
    byte_swap16(st4_flow[15:0]),
    st4_tclass[3:0],
    st4_flow[19:16],
    4'd6,
    st4_tclass[7:4]
  };

  assign l3_bytes = st4_ipv6 ? {upper_bytes, ip6_bytes} : {160'd0, upper_bytes, ip4_bytes};

  assign eth_bytes = st4_vlan ? {byte_swap16(
      st4_ipv6 ? `BSR_ETHERTYPE_IPV6 : `BSR_ETHERTYPE_IPV4
  ), byte_swap16(
      st4_av_reg[AV_VLAN+:16]
  ), byte_swap16(
      `BSR_ETHERTYPE_VLAN
  ), st4_av_reg[AV_SMAC+:48], st4_av_reg[AV_DMAC+:48]} : {32'd0, byte_swap16(
      st4_ipv6 ? `BSR_ETHERTYPE_IPV6 : `BSR_ETHERTYPE_IPV4
  ), st4_av_reg[AV_SMAC+:48], st4_av_reg[AV_DMAC+:48]};

  assign hdr_bytes = st4_vlan ? {{(HDR_BYTES - 106) * 8{1'b0}}, l3_bytes, eth_bytes[0+:18*8]} :
      {{(HDR_BYTES - 102) * 8{1'b0}}, l3_bytes, eth_bytes[0+:14*8]};

  // Stage 5: header without checksum, frame length, first fold
  always @(posedge clk) begin
    if (rst) begin
      st5_valid_reg <= 1'b0;
    end else begin
      st5_valid_reg <= st4_valid_reg;
    end
    if (st4_src_reg == SRC_FW) begin
      st5_hdr_reg <= {HDR_BYTES * 8{1'b0}};
    end else begin
      st5_hdr_reg <= hdr_bytes;
    end
    st5_paylen_reg <= {1'b0, st4_ph_reg[`BSR_PH_PAYLEN]};
    st5_payoff_reg <= st4_payoff[OFF_W-1:0];
    st5_src_reg <= st4_src_reg;
    st5_vlan_reg <= st4_vlan && (st4_src_reg != SRC_FW);
    st5_ipv6_reg <= st4_ipv6 && (st4_src_reg != SRC_FW);
    st5_hl_reg <= st4_hl_reg;
    st5_ce_reg <= st4_ce_reg;
    st5_flen_reg <= (st4_end_reg < MIN_FRAME) ? MIN_FRAME : st4_end_reg;
    st5_nbuf_reg <= st4_nbuf_reg;
    st5_diff_reg <= st4_diff_reg;
    st5_sum_reg <= {4'd0, st4_sum_reg[15:0]} + {4'd0, 2'b00, st4_ip_len_reg} +
        {17'd0, st4_sum_reg[18:16]};
  end

  // Stage 6: checksum into the header, beat counts
  wire [16:0] fold = {1'b0, st5_sum_reg[15:0]} + {13'd0, st5_sum_reg[19:16]};
  wire [15:0] checksum = ~(fold[15:0] +{15'd0, fold[16]});
  wire [LEN_W-1:0] flen_round = st5_flen_reg + BEAT_ROUND;
  wire [6:0] ip_off = st5_vlan_reg ? 7'd18 : 7'd14;
  reg [HDR_BYTES*8-1:0] hdr_final;

  always @(*) begin
    hdr_final = st5_hdr_reg;
    if (!st5_ipv6_reg && st5_src_reg != SRC_FW) begin
      hdr_final[(ip_off+10)*8+:16] = byte_swap16(checksum);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st6_valid_reg <= 1'b0;
    end else begin
      st6_valid_reg <= st5_valid_reg;
    end
    st6_job_reg[JOB_HDR+:HDR_BYTES*8] <= hdr_final;
    st6_job_reg[JOB_HL+:7] <= st5_hl_reg;
    st6_job_reg[JOB_PAYLEN+:LEN_W] <= st5_paylen_reg;
    st6_job_reg[JOB_PAYOFF+:OFF_W] <= st5_payoff_reg;
    st6_job_reg[JOB_CE+:LEN_W] <= st5_ce_reg;
    st6_job_reg[JOB_FLEN+:LEN_W] <= st5_flen_reg;
    st6_job_reg[JOB_NOUT+:CNT_W] <= {
      {(CNT_W - LEN_W + BEAT_LOG2) {1'b0}}, flen_round[LEN_W-1:BEAT_LOG2]
    };
    st6_job_reg[JOB_NBUF+:CNT_W] <= st5_nbuf_reg;
    st6_job_reg[JOB_SKEW+:2] <= st5_diff_reg[BEAT_LOG2+:2];
    st6_job_reg[JOB_ROT+:BEAT_LOG2] <= st5_diff_reg[BEAT_LOG2-1:0];
    st6_job_reg[JOB_SRC+:2] <= st5_src_reg;
    st6_job_reg[JOB_VLAN] <= st5_vlan_reg;
    st6_job_reg[JOB_IPV6] <= st5_ipv6_reg;
    st6_job_reg[JOB_RAW] <= st5_src_reg == SRC_FW;
  end

  assign m_valid = st6_valid_reg;
  assign m_job   = st6_job_reg;

endmodule
