// Bassano-RDMA shared definitions

`ifndef BSR_DEFS_VH
`define BSR_DEFS_VH

// Build selection
`ifdef BSR_BUILD_400G
`define BSR_DATA_W 1024
`define BSR_BEAT_LOG2 7
`define BSR_BUF_AW 17
`else
`define BSR_DATA_W 512
`define BSR_BEAT_LOG2 6
`define BSR_BUF_AW 16
`endif
`define BSR_KEEP_W (`BSR_DATA_W / 8)

// Identification
`define BSR_ID_VALUE 32'h4253_5201
`define BSR_VERSION 32'h0001_0000

// Widths
`define BSR_QPN_W 16
`define BSR_WIRE_QPN_W 24
`define BSR_SLOT_W 10
`define BSR_SET_W 7
`define BSR_WAYS 8
`define BSR_WAIT_W 5
`define BSR_PSN_W 24
`define BSR_MSN_W 24
`define BSR_SSN_W 24
`define BSR_REC_W 13
`define BSR_PTAG_W 7
`define BSR_MR_W 12
`define BSR_KEY_W 32
`define BSR_PD_W 24
`define BSR_CQN_W 12
`define BSR_EQN_W 6
`define BSR_SRQN_W 10
`define BSR_VEC_W 6
`define BSR_WSEQ_W 16
`define BSR_WR_WIN_LOG2 10
`define BSR_ADDR_W 64
`define BSR_LEN_W 32
`define BSR_PKTLEN_W 13
`define BSR_HANDLE_W 9
`define BSR_IDX_W 16
`define BSR_TICK_W 16
`define BSR_STAT_W 32

// Shipped table sizes
`define BSR_NUM_QP 65536
`define BSR_NUM_SLOTS 1024
`define BSR_NUM_WAIT 32
`define BSR_NUM_REC 8192
`define BSR_NUM_PTAG 128
`define BSR_NUM_MR 4096
`define BSR_NUM_XLATE 512
`define BSR_NUM_CQ 4096
`define BSR_NUM_EQ 64
`define BSR_NUM_VEC 64
`define BSR_NUM_SRQ 1024
`define BSR_MAX_ORD 16
`define BSR_MAX_IRD 16

// Network constants
`define BSR_ETHERTYPE_IPV4 16'h0800
`define BSR_ETHERTYPE_IPV6 16'h86DD
`define BSR_ETHERTYPE_VLAN 16'h8100
`define BSR_UDP_PORT_ROCE 16'd4791
`define BSR_IP_PROTO_UDP 8'd17
`define BSR_BTH_BYTES 12
`define BSR_RETH_BYTES 16
`define BSR_AETH_BYTES 4
`define BSR_ATOMICETH_BYTES 28
`define BSR_ATOMICACK_BYTES 8
`define BSR_IMMDT_BYTES 4
`define BSR_ICRC_BYTES 4
`define BSR_DEFAULT_PKEY 16'hFFFF
`define BSR_MIN_FRAME_BYTES 60

// BTH opcodes, reliable connection
`define BSR_OP_SEND_FIRST 8'h00
`define BSR_OP_SEND_MIDDLE 8'h01
`define BSR_OP_SEND_LAST 8'h02
`define BSR_OP_SEND_LAST_IMM 8'h03
`define BSR_OP_SEND_ONLY 8'h04
`define BSR_OP_SEND_ONLY_IMM 8'h05
`define BSR_OP_WRITE_FIRST 8'h06
`define BSR_OP_WRITE_MIDDLE 8'h07
`define BSR_OP_WRITE_LAST 8'h08
`define BSR_OP_WRITE_LAST_IMM 8'h09
`define BSR_OP_WRITE_ONLY 8'h0A
`define BSR_OP_WRITE_ONLY_IMM 8'h0B
`define BSR_OP_READ_REQ 8'h0C
`define BSR_OP_READ_RESP_FIRST 8'h0D
`define BSR_OP_READ_RESP_MIDDLE 8'h0E
`define BSR_OP_READ_RESP_LAST 8'h0F
`define BSR_OP_READ_RESP_ONLY 8'h10
`define BSR_OP_ACK 8'h11
`define BSR_OP_ATOMIC_ACK 8'h12
`define BSR_OP_CMP_SWAP 8'h13
`define BSR_OP_FETCH_ADD 8'h14
`define BSR_OP_SEND_LAST_INV 8'h16
`define BSR_OP_SEND_ONLY_INV 8'h17
`define BSR_OP_CNP 8'h81

// AETH syndrome classes (bits 7:5) and NAK codes (bits 4:0)
`define BSR_SYN_ACK 3'b000
`define BSR_SYN_RNR 3'b001
`define BSR_SYN_NAK 3'b011
`define BSR_NAK_PSN_SEQ 5'd0
`define BSR_NAK_INV_REQ 5'd1
`define BSR_NAK_REM_ACCESS 5'd2
`define BSR_NAK_REM_OP 5'd3
`define BSR_NAK_INV_RD_REQ 5'd4
`define BSR_CREDIT_INVALID 5'd31

// QP states
`define BSR_QPS_W 3
`define BSR_QPS_RESET 3'd0
`define BSR_QPS_INIT 3'd1
`define BSR_QPS_RTR 3'd2
`define BSR_QPS_RTS 3'd3
`define BSR_QPS_SQD 3'd4
`define BSR_QPS_SQE 3'd5
`define BSR_QPS_ERR 3'd6

// Path MTU codes
`define BSR_PMTU_256 3'd1
`define BSR_PMTU_512 3'd2
`define BSR_PMTU_1024 3'd3
`define BSR_PMTU_2048 3'd4
`define BSR_PMTU_4096 3'd5

// Send queue WQE opcodes
`define BSR_WQE_OP_W 4
`define BSR_WQE_SEND 4'd0
`define BSR_WQE_SEND_IMM 4'd1
`define BSR_WQE_WRITE 4'd2
`define BSR_WQE_WRITE_IMM 4'd3
`define BSR_WQE_READ 4'd4
`define BSR_WQE_CMP_SWAP 4'd5
`define BSR_WQE_FETCH_ADD 4'd6

// WQE flags
`define BSR_WQE_FLAG_SIGNALED 0
`define BSR_WQE_FLAG_SOLICITED 1
`define BSR_WQE_FLAG_FENCE 2

// CQE opcodes
`define BSR_CQE_OP_SEND 8'd0
`define BSR_CQE_OP_WRITE 8'd1
`define BSR_CQE_OP_READ 8'd2
`define BSR_CQE_OP_CMP_SWAP 8'd3
`define BSR_CQE_OP_FETCH_ADD 8'd4
`define BSR_CQE_OP_RECV 8'd128
`define BSR_CQE_OP_RECV_WRITE_IMM 8'd129

// CQE status
`define BSR_ST_SUCCESS 8'd0
`define BSR_ST_LOC_LEN_ERR 8'd1
`define BSR_ST_LOC_QP_OP_ERR 8'd2
`define BSR_ST_LOC_PROT_ERR 8'd4
`define BSR_ST_WR_FLUSH_ERR 8'd5
`define BSR_ST_BAD_RESP_ERR 8'd7
`define BSR_ST_LOC_ACCESS_ERR 8'd8
`define BSR_ST_REM_INV_REQ_ERR 8'd9
`define BSR_ST_REM_ACCESS_ERR 8'd10
`define BSR_ST_REM_OP_ERR 8'd11
`define BSR_ST_RETRY_EXC_ERR 8'd12
`define BSR_ST_RNR_RETRY_EXC_ERR 8'd13
`define BSR_ST_FATAL_ERR 8'd19
`define BSR_ST_GENERAL_ERR 8'd21

// CQE flags
`define BSR_CQE_FLAG_IMM 0
`define BSR_CQE_FLAG_SOLICITED 1

// Completion request flag: report a QP error without writing a CQE
`define BSR_CR_FLAG_NO_CQE 7

// Completion request flag: the word is a receive flush range (BSR_RR_* fields)
`define BSR_CR_FLAG_RANGE 6

// EQE types
`define BSR_EQE_COMPLETION 8'd0
`define BSR_EQE_QP_FATAL 8'd1
`define BSR_EQE_CQ_ERROR 8'd2
`define BSR_EQE_SRQ_LAST_WQE 8'd3
`define BSR_EQE_SRQ_LIMIT 8'd4
`define BSR_EQE_CTX_ERROR 8'd5
`define BSR_EQE_EQ_ERROR 8'd6

// Memory access rights
`define BSR_ACC_W 4
`define BSR_ACC_LOCAL_WRITE 0
`define BSR_ACC_REMOTE_READ 1
`define BSR_ACC_REMOTE_WRITE 2
`define BSR_ACC_REMOTE_ATOMIC 3

// Memory check status
`define BSR_MCHK_W 3
`define BSR_MCHK_OK 3'd0
`define BSR_MCHK_KEY 3'd1
`define BSR_MCHK_PD 3'd2
`define BSR_MCHK_ACCESS 3'd3
`define BSR_MCHK_BOUNDS 3'd4
`define BSR_MCHK_XLATE 3'd5

// Host structure sizes in bytes
`define BSR_CTX_BYTES 256
`define BSR_SQ_WQE_BYTES 64
`define BSR_RQ_WQE_BYTES 32
`define BSR_CQE_BYTES 32
`define BSR_EQE_BYTES 16
`define BSR_RESP_ENTRY_BYTES 64

// Send queue WQE, bit ranges within the 64-byte entry
`define BSR_SWQE_OPCODE 3:0
`define BSR_SWQE_FLAGS 15:8
`define BSR_SWQE_IMM 63:32
`define BSR_SWQE_WR_ID 127:64
`define BSR_SWQE_LADDR 191:128
`define BSR_SWQE_LKEY 223:192
`define BSR_SWQE_LEN 255:224
`define BSR_SWQE_RADDR 319:256
`define BSR_SWQE_RKEY 351:320
`define BSR_SWQE_SWAP 447:384
`define BSR_SWQE_CMP 511:448

// Receive queue WQE, bit ranges within the 32-byte entry
`define BSR_RWQE_WR_ID 63:0
`define BSR_RWQE_LADDR 127:64
`define BSR_RWQE_LKEY 159:128
`define BSR_RWQE_LEN 191:160

// CQE, bit ranges within the 32-byte entry
`define BSR_CQE_WR_ID 63:0
`define BSR_CQE_BYTE_LEN 95:64
`define BSR_CQE_IMM 127:96
`define BSR_CQE_QPN 151:128
`define BSR_CQE_OPCODE 167:160
`define BSR_CQE_STATUS 175:168
`define BSR_CQE_FLAGS 183:176
`define BSR_CQE_WQE_IDX 207:192
`define BSR_CQE_OWNER 248

// EQE, bit ranges within the 16-byte entry
`define BSR_EQE_TYPE 7:0
`define BSR_EQE_SOURCE 55:32
`define BSR_EQE_OWNER 120

// QP context, byte offsets in the 256-byte host context
`define BSR_CTX_DMAC 0
`define BSR_CTX_SMAC 6
`define BSR_CTX_VLAN 12
`define BSR_CTX_NETFLAGS 14
`define BSR_CTX_TCLASS 15
`define BSR_CTX_HOPLIMIT 16
`define BSR_CTX_FLOWLABEL 17
`define BSR_CTX_UDP_SPORT 20
`define BSR_CTX_SIP 24
`define BSR_CTX_DIP 40
`define BSR_CTX_REMOTE_QPN 56
`define BSR_CTX_PMTU 59
`define BSR_CTX_PD 60
`define BSR_CTX_ACCESS 63
`define BSR_CTX_SQ_BASE 64
`define BSR_CTX_SQ_LOG 72
`define BSR_CTX_RQ_LOG 73
`define BSR_CTX_SRQN 74
`define BSR_CTX_QPFLAGS 76
`define BSR_CTX_RETRY 77
`define BSR_CTX_MIN_RNR 78
`define BSR_CTX_ACK_TIMEOUT 79
`define BSR_CTX_RQ_BASE 80
`define BSR_CTX_SEND_CQN 88
`define BSR_CTX_RECV_CQN 90
`define BSR_CTX_MAX_ORD 92
`define BSR_CTX_MAX_IRD 93
`define BSR_CTX_WEIGHT 94
`define BSR_CTX_DYN 96
`define BSR_CTX_STATE 96
`define BSR_CTX_COMP_SLICE 100
`define BSR_CTX_COMP_PSN 100
`define BSR_CTX_TX_SLICE 128
`define BSR_CTX_TX_PSN 128
`define BSR_CTX_RX_SLICE 160
`define BSR_CTX_RX_EPSN 160
`define BSR_CTX_RSP_SLICE 208
`define BSR_CTX_CC_SLICE 232

// Context slice sizes in bytes
`define BSR_SLICE_COMP_BYTES 28
`define BSR_SLICE_TX_BYTES 32
`define BSR_SLICE_RX_BYTES 48
`define BSR_SLICE_RSP_BYTES 24
`define BSR_SLICE_CC_BYTES 24

// Context flag bits
`define BSR_NETF_VLAN 0
`define BSR_NETF_IPV6 1
`define BSR_QPF_SRQ 0

// Context fields as bit ranges of the 2,048-bit context
`define BSR_CB_DMAC 47:0
`define BSR_CB_SMAC 95:48
`define BSR_CB_VLAN 111:96
`define BSR_CB_NETFLAGS 119:112
`define BSR_CB_TCLASS 127:120
`define BSR_CB_HOPLIMIT 135:128
`define BSR_CB_FLOWLABEL 155:136
`define BSR_CB_UDP_SPORT 175:160
`define BSR_CB_SIP 319:192
`define BSR_CB_DIP 447:320
`define BSR_CB_REMOTE_QPN 471:448
`define BSR_CB_PMTU 474:472
`define BSR_CB_PD 503:480
`define BSR_CB_ACCESS 507:504
`define BSR_CB_SQ_BASE 575:512
`define BSR_CB_SQ_LOG 580:576
`define BSR_CB_RQ_LOG 588:584
`define BSR_CB_SRQN 601:592
`define BSR_CB_QPFLAGS 615:608
`define BSR_CB_RETRY_CNT 618:616
`define BSR_CB_RNR_RETRY 621:619
`define BSR_CB_MIN_RNR 628:624
`define BSR_CB_ACK_TIMEOUT 636:632
`define BSR_CB_RQ_BASE 703:640
`define BSR_CB_SEND_CQN 715:704
`define BSR_CB_RECV_CQN 731:720
`define BSR_CB_MAX_ORD 740:736
`define BSR_CB_MAX_IRD 748:744
`define BSR_CB_WEIGHT 759:752
`define BSR_CB_STATE 770:768
`define BSR_CB_COMP_PSN 823:800
`define BSR_CB_COMP_SLICE 1023:800
`define BSR_CB_TX_PSN 1047:1024
`define BSR_CB_TX_SLICE 1279:1024
`define BSR_CB_RX_EPSN 1303:1280
`define BSR_CB_RX_SLICE 1663:1280
`define BSR_CB_RSP_SLICE 1855:1664
`define BSR_CB_CC_SLICE 2047:1856
`define BSR_CTX_W 2048

// Packet header bundle shared by receive descriptors and transmit descriptors
`define BSR_PH_OPCODE 7:0
`define BSR_PH_PSN 31:8
`define BSR_PH_ACKREQ 32
`define BSR_PH_SE 33
`define BSR_PH_PADCNT 35:34
`define BSR_PH_BECN 36
`define BSR_PH_QPN 60:37
`define BSR_PH_IMM 92:61
`define BSR_PH_SYN 100:93
`define BSR_PH_MSN 124:101
`define BSR_PH_VA 188:125
`define BSR_PH_RKEY 220:189
`define BSR_PH_DMALEN 252:221
`define BSR_PH_SWAP 316:253
`define BSR_PH_CMP 380:317
`define BSR_PH_PAYLEN 393:381
`define BSR_PH_PAYOFF 410:394
`define BSR_PH_W 411

// Atomic acknowledge data shares the swap field
`define BSR_PH_ORIG 316:253

// Receive descriptor: header bundle plus parser fields
`define BSR_ND_CE 411
`define BSR_ND_IPV6 412
`define BSR_ND_HANDLE 421:413
`define BSR_ND_W 422

// Transmit descriptor: header bundle plus slot and pin release
`define BSR_TD_SLOT 420:411
`define BSR_TD_PIN_REL 421
`define BSR_TD_W 422

// Timer kinds
`define BSR_TMR_IDLE 2'd0
`define BSR_TMR_ACK 2'd1
`define BSR_TMR_RNR 2'd2

// Local-port item kinds
`define BSR_LK_W 4
`define BSR_LK_SQ_DB 4'd0
`define BSR_LK_RQ_DB 4'd1
`define BSR_LK_GRANT 4'd2
`define BSR_LK_TIMER 4'd3
`define BSR_LK_REWIND 4'd4
`define BSR_LK_CREDIT 4'd5
`define BSR_LK_CQ 4'd6
`define BSR_LK_ADVANCE 4'd7
`define BSR_LK_CE 4'd8
`define BSR_LK_FLUSH 4'd9
`define BSR_LK_QPERR 4'd10
`define BSR_LK_RQ_FLUSH 4'd11
`define BSR_LK_STOP 4'd13
`define BSR_LK_CMD 4'hF

// Local-port item: kind, QPN and a 256-bit body
`define BSR_LI_KIND 3:0
`define BSR_LI_QPN 19:4
`define BSR_LI_BODY 275:20
`define BSR_LI_BODY_W 256
`define BSR_LI_W 276

// Local item bodies, bit ranges within the 128-bit body
`define BSR_LB_DB_INDEX 15:0
`define BSR_LB_GRANT_QUANTUM 23:0
`define BSR_LB_TIMER_KIND 1:0
`define BSR_LB_TIMER_GEN 9:2
`define BSR_LB_CE_TICK 15:0
`define BSR_LB_CREDIT_SSN 23:0
`define BSR_LB_CREDIT_PSN 47:24
`define BSR_LB_CREDIT_ORD 52:48
`define BSR_LB_ADV_SSN 23:0
`define BSR_LB_ADV_PSN 47:24
`define BSR_LB_ADV_SQ_IDX 63:48
`define BSR_LB_REW_REC 12:0
`define BSR_LB_REW_PSN 39:16
`define BSR_LB_REW_OFFSET 71:40
`define BSR_LB_REW_SSN 95:72
`define BSR_LB_REW_SQ_IDX 111:96
`define BSR_LB_REW_LADDR 175:112
`define BSR_LB_REW_LKEY 207:176
`define BSR_LB_REW_LEN 239:208
`define BSR_LB_REW_OPCODE 243:240

// Cache item routed to an owning unit: header, then a descriptor or a local body
`define BSR_CI_BODY 421:0
`define BSR_CI_QPN 437:422
`define BSR_CI_KIND 441:438
`define BSR_CI_NET 442
`define BSR_CI_STATE 445:443
`define BSR_CI_SLOT 455:446
`define BSR_CI_W 456

// Append message from requester transmit to requester completion
`define BSR_AP_SLOT 9:0
`define BSR_AP_QPN 25:10
`define BSR_AP_SSN 49:26
`define BSR_AP_FIRST_PSN 73:50
`define BSR_AP_LAST_PSN 97:74
`define BSR_AP_OPCODE 101:98
`define BSR_AP_FLAGS 109:102
`define BSR_AP_SQ_IDX 125:110
`define BSR_AP_LEN 157:126
`define BSR_AP_LADDR 221:158
`define BSR_AP_LKEY 253:222
`define BSR_AP_WR_ID 317:254
`define BSR_AP_W 318

// Completion request to the completion engine
`define BSR_CR_CQN 11:0
`define BSR_CR_WR_ID 75:12
`define BSR_CR_BYTE_LEN 107:76
`define BSR_CR_IMM 139:108
`define BSR_CR_QPN 163:140
`define BSR_CR_OPCODE 171:164
`define BSR_CR_STATUS 179:172
`define BSR_CR_FLAGS 187:180
`define BSR_CR_WQE_IDX 203:188
`define BSR_CR_WAIT_EN 204
`define BSR_CR_WAIT_SEQ 220:205
`define BSR_CR_SLOT 230:221
`define BSR_CR_W 231

// SQ flush range from requester transmit to the completion engine
`define BSR_FR_QPN 15:0
`define BSR_FR_CQN 27:16
`define BSR_FR_BASE 91:28
`define BSR_FR_LOG 96:92
`define BSR_FR_FIRST 112:97
`define BSR_FR_END 128:113
`define BSR_FR_W 129

// Receive flush range, sent in the receive completion stream with BSR_CR_FLAG_RANGE set and
// BSR_CR_WAIT_EN clear
`define BSR_RR_CQN 11:0
`define BSR_RR_BASE 75:12
`define BSR_RR_BOUND_WR_ID 139:76
`define BSR_RR_QPN 155:140
`define BSR_RR_BOUND_IDX 171:156
`define BSR_RR_LOG 176:172
`define BSR_RR_SRQ 177
`define BSR_RR_BOUND 178
`define BSR_RR_FIRST 203:188
`define BSR_RR_END 220:205
`define BSR_RR_SLOT 230:221

// Doorbell stream from the register block
`define BSR_DB_KIND_W 3
`define BSR_DB_SQ 3'd0
`define BSR_DB_RQ 3'd1
`define BSR_DB_SRQ 3'd2
`define BSR_DB_CQ 3'd3
`define BSR_DB_EQ 3'd4
`define BSR_DB_KIND 2:0
`define BSR_DB_TARGET 18:3
`define BSR_DB_VALUE 34:19
`define BSR_DB_ARM 36:35
`define BSR_DB_W 37

// Doorbell register words
`define BSR_DBW_TARGET 15:0
`define BSR_DBW_INDEX 31:16
`define BSR_DBW_SRQN 9:0
`define BSR_DBW_CQN 11:0
`define BSR_DBW_EQN 5:0
`define BSR_DBW_ARM 15:14
`define BSR_DB_ARM_NONE 2'd0
`define BSR_DB_ARM_NEXT 2'd1
`define BSR_DB_ARM_SOLICITED 2'd2

// Indirect table write stream from the register block
`define BSR_TBL_MR 3'd0
`define BSR_TBL_CQ 3'd1
`define BSR_TBL_EQ 3'd2
`define BSR_TBL_SRQ 3'd3
`define BSR_TBL_MSIX 3'd4
`define BSR_TW_TABLE 2:0
`define BSR_TW_INDEX 18:3
`define BSR_TW_DATA 274:19
`define BSR_TW_W 275

// Memory region entry, bit ranges within the 256-bit table word
`define BSR_MRE_VA 63:0
`define BSR_MRE_LEN 127:64
`define BSR_MRE_BASE 191:128
`define BSR_MRE_PD 215:192
`define BSR_MRE_TAG 223:216
`define BSR_MRE_ACCESS 227:224
`define BSR_MRE_VALID 228
`define BSR_MRE_PAGED 229
`define BSR_MRE_PAGE_SHIFT 236:232

// CQ entry, bit ranges within the 256-bit table word
`define BSR_CQE_T_BASE 63:0
`define BSR_CQE_T_LOG 68:64
`define BSR_CQE_T_EQN 77:72
`define BSR_CQE_T_VALID 80
`define BSR_CQE_T_EQ_EN 81

// EQ entry, bit ranges within the 256-bit table word
`define BSR_EQE_T_BASE 63:0
`define BSR_EQE_T_LOG 68:64
`define BSR_EQE_T_VEC 77:72
`define BSR_EQE_T_VALID 80
`define BSR_EQE_T_MSIX_EN 81

// SRQ entry, bit ranges within the 256-bit table word
`define BSR_SRQE_T_BASE 63:0
`define BSR_SRQE_T_LOG 68:64
`define BSR_SRQE_T_PD 103:80
`define BSR_SRQE_T_LIMIT 127:112
`define BSR_SRQE_T_VALID 128

// MSI-X entry, bit ranges within the 256-bit table word
`define BSR_MSIX_ADDR 63:0
`define BSR_MSIX_DATA 95:64
`define BSR_MSIX_MASK 96

// QP commands
`define BSR_CMD_W 3
`define BSR_CMD_NOP 3'd0
`define BSR_CMD_LOAD 3'd1
`define BSR_CMD_INVALIDATE 3'd2
`define BSR_CMD_MODIFY 3'd3
`define BSR_CMD_ERROR 3'd4
`define BSR_CMD_INVALIDATE_KEY 3'd5

// Register map, byte addresses on the register port
`define BSR_REG_ID 16'h0000
`define BSR_REG_VERSION 16'h0004
`define BSR_REG_BUILD 16'h0008
`define BSR_REG_CONTROL 16'h000C
`define BSR_REG_STATUS 16'h0010
`define BSR_REG_CTX_BASE_LO 16'h0020
`define BSR_REG_CTX_BASE_HI 16'h0024
`define BSR_REG_RESP_BASE_LO 16'h0028
`define BSR_REG_RESP_BASE_HI 16'h002C
`define BSR_REG_REC_CAP 16'h0030
`define BSR_REG_QUANTUM 16'h0034
`define BSR_REG_ACK_COALESCE 16'h0038
`define BSR_REG_ENTROPY_SEED 16'h003C
`define BSR_REG_CMD_QPN 16'h0080
`define BSR_REG_CMD_ARG 16'h0084
`define BSR_REG_CMD_OP 16'h0088
`define BSR_REG_CMD_STATUS 16'h008C
`define BSR_REG_DB_SQ 16'h0100
`define BSR_REG_DB_RQ 16'h0104
`define BSR_REG_DB_SRQ 16'h0108
`define BSR_REG_DB_CQ 16'h010C
`define BSR_REG_DB_EQ 16'h0110
`define BSR_REG_TBL_SELECT 16'h0200
`define BSR_REG_TBL_INDEX 16'h0204
`define BSR_REG_TBL_COMMIT 16'h0208
`define BSR_REG_TBL_STATUS 16'h020C
`define BSR_REG_TBL_DATA0 16'h0220
`define BSR_REG_CC_BASE 16'h0300
`define BSR_REG_STAT_BASE 16'h0400
`define BSR_REG_FWRX_BASE_LO 16'h0600
`define BSR_REG_FWRX_BASE_HI 16'h0604
`define BSR_REG_FWRX_LOG 16'h0608
`define BSR_REG_FWRX_PROD 16'h060C
`define BSR_REG_FWRX_CONS 16'h0610
`define BSR_REG_FWTX_BASE_LO 16'h0620
`define BSR_REG_FWTX_BASE_HI 16'h0624
`define BSR_REG_FWTX_LOG 16'h0628
`define BSR_REG_FWTX_PROD 16'h062C
`define BSR_REG_FWTX_CONS 16'h0630
`define BSR_REG_MSIX_BASE 16'h1000
`define BSR_REG_MSIX_PBA_LO 16'h1400
`define BSR_REG_MSIX_PBA_HI 16'h1404

// Control and status register bits
`define BSR_CTRL_ENABLE 0
`define BSR_STATUS_ENABLE 0
`define BSR_STATUS_CMD_BUSY 1
`define BSR_STATUS_TBL_BUSY 2
`define BSR_CMDST_BUSY 0
`define BSR_CMDST_DONE 1
`define BSR_CMDST_ERROR 2
`define BSR_TBLST_BUSY 0

// Register reset values and register-file sizes
`define BSR_REC_CAP_RESET 64
`define BSR_QUANTUM_RESET 16384
`define BSR_ACK_COALESCE_RESET 4
`define BSR_FWLOG_W 5
`define BSR_CC_PARAMS 16
`define BSR_TBL_WORDS 8

// Host port widths and client counts
`define BSR_AXI_ID_W 8
`define BSR_DMA_TAG_W 8
`define BSR_DMA_NRD 9
`define BSR_DMA_NWR 6

// Statistics counters, index times four above the statistics base
`define BSR_STAT_NUM 34
`define BSR_STAT_RX_FRAMES 0
`define BSR_STAT_RX_BAD_FCS 1
`define BSR_STAT_RX_BAD_ICRC 2
`define BSR_STAT_RX_NO_ROOM 3
`define BSR_STAT_RX_FW 4
`define BSR_STAT_RX_RUNT 5
`define BSR_STAT_TX_FRAMES 6
`define BSR_STAT_TX_REQ 7
`define BSR_STAT_TX_RSP 8
`define BSR_STAT_TX_FW 9
`define BSR_STAT_RX_REQ 10
`define BSR_STAT_RX_RSP 11
`define BSR_STAT_RX_DUP 12
`define BSR_STAT_RX_OOS 13
`define BSR_STAT_NAK_SEQ_TX 14
`define BSR_STAT_RNR_TX 15
`define BSR_STAT_NAK_ERR_TX 16
`define BSR_STAT_NAK_RX 17
`define BSR_STAT_RNR_RX 18
`define BSR_STAT_RETRANSMIT 19
`define BSR_STAT_TIMEOUT 20
`define BSR_STAT_CQE 21
`define BSR_STAT_EQE 22
`define BSR_STAT_MSIX 23
`define BSR_STAT_CTX_MISS 24
`define BSR_STAT_CTX_EVICT 25
`define BSR_STAT_CNP_TX 26
`define BSR_STAT_CNP_RX 27
`define BSR_STAT_DMA_ERR 28
`define BSR_STAT_QP_ERR 29
`define BSR_STAT_RX_DROP_QP 30
`define BSR_STAT_WAIT_REFUSED 31
`define BSR_STAT_RX_CE 32
`define BSR_STAT_CE_DROP 33

// Firmware frame rings
`define BSR_FWTX_ENTRY_BYTES 16
`define BSR_FWTX_ADDR 63:0
`define BSR_FWTX_LEN 79:64
`define BSR_FWTX_FLAGS 95:80
`define BSR_FWTX_MAX_FRAME 2048
`define BSR_FWRX_SLOT_BYTES 2048
`define BSR_FWRX_DATA_OFFSET 64
`define BSR_FWRX_MAX_FRAME 1984
`define BSR_FWRX_LEN 15:0
`define BSR_FWRX_FLAGS 31:16
`define BSR_FWRX_FLAG_ROCE 0
`define BSR_MAX_FRAME_BYTES 4224

// Responder response kinds from bsr_resp_rx
`define BSR_RK_ACK 2'd0
`define BSR_RK_NAK 2'd1
`define BSR_RK_JOB 2'd2
`define BSR_RK_DUP 2'd3

// Response-ring entry, bit ranges within the 64-byte entry
`define BSR_RE_FIRST_PSN 23:0
`define BSR_RE_VALID 24
`define BSR_RE_ATOMIC 25
`define BSR_RE_ORIG_VALID 26
`define BSR_RE_SAVED 27
`define BSR_RE_LAP 28
`define BSR_RE_LAST_PSN 55:32
`define BSR_RE_OPCODE 63:56
`define BSR_RE_ORIG 127:64
`define BSR_RE_VA 191:128
`define BSR_RE_RKEY 223:192
`define BSR_RE_LENGTH 255:224
`define BSR_RE_SWAP 319:256
`define BSR_RE_CMP 383:320
`define BSR_RE_MSN 407:384
`define BSR_RE_SAVED_PSN 439:416
`define BSR_RE_SAVED_VA 511:448
`define BSR_RESP_RING_BYTES 1024
`define BSR_RESP_AREA_LOG2 11

// Responder check tags and read tags
`define BSR_MCHK_TAG_RSP 7
`define BSR_RRD_TAG_ATOMIC 7

// AXI response codes
`define BSR_RESP_OKAY 2'b00
`define BSR_RESP_SLVERR 2'b10
`define BSR_RESP_DECERR 2'b11

// bsr_resp_rx: receive WQE pool, one WQE for every slot and one read latency of binds
`define BSR_RX_POOL_SIZE 1536
`define BSR_RX_EPOCH_W 8

// bsr_resp_rx: receive WQE reads in flight and read beats buffered
`define BSR_RX_FETCH_READS 320
`define BSR_RX_FETCH_BEATS 512

// ---- bsr_req_tx items: transmit slice and configuration copy ----

// Field widths of the transmit slice and the copy
`define BSR_TXS_ORD_W 5
`define BSR_TXS_GEN_W 8
`define BSR_TXS_PMTU_W 3
`define BSR_TXS_SQ_LOG_W 5
`define BSR_TXS_WEIGHT_W 8
`define BSR_TXS_QUANTUM_W 34
`define BSR_TXS_GRANT_W 24
`define BSR_TXS_REASON_W 3
`define BSR_TXS_STATUS_W 2
`define BSR_TXS_BURST_W 3
`define BSR_TXS_WQE_W (8 * `BSR_SQ_WQE_BYTES)
`define BSR_TXS_REC_CAP_W 16
`define BSR_TXS_PAYOFF_W 17
`define BSR_TXS_PF_INDEX_W 2
`define BSR_TXS_MCHK_TAG_W 8
`define BSR_TXS_PAGE_W 22

// Transmit slice fields, offsets within the 256-bit slice
`define BSR_TXS_PSN 0
`define BSR_TXS_SSN (`BSR_TXS_PSN + `BSR_PSN_W)
`define BSR_TXS_PROD (`BSR_TXS_SSN + `BSR_SSN_W)
`define BSR_TXS_TX (`BSR_TXS_PROD + `BSR_IDX_W)
`define BSR_TXS_NEW (`BSR_TXS_TX + `BSR_IDX_W)
`define BSR_TXS_OFFSET (`BSR_TXS_NEW + `BSR_IDX_W)
`define BSR_TXS_RETIRED (`BSR_TXS_OFFSET + `BSR_LEN_W)
`define BSR_TXS_UNA (`BSR_TXS_RETIRED + `BSR_SSN_W)
`define BSR_TXS_BLOCKED (`BSR_TXS_UNA + `BSR_PSN_W)
`define BSR_TXS_ORD_STARTED (`BSR_TXS_BLOCKED + 1)
`define BSR_TXS_ORD_DONE (`BSR_TXS_ORD_STARTED + `BSR_TXS_ORD_W)
`define BSR_TXS_ORD_WAIT (`BSR_TXS_ORD_DONE + `BSR_TXS_ORD_W)
`define BSR_TXS_FENCE_WAIT (`BSR_TXS_ORD_WAIT + 1)
`define BSR_TXS_RESEND (`BSR_TXS_FENCE_WAIT + 1)
`define BSR_TXS_FLUSHED (`BSR_TXS_RESEND + 1)
`define BSR_TXS_HALTED (`BSR_TXS_FLUSHED + 1)
`define BSR_TXS_W (8 * `BSR_SLICE_TX_BYTES)

// Configuration copy fields, offsets within the copy
`define BSR_TXC_PMTU 0
`define BSR_TXC_PD (`BSR_TXC_PMTU + `BSR_TXS_PMTU_W)
`define BSR_TXC_SQ_BASE (`BSR_TXC_PD + `BSR_PD_W)
`define BSR_TXC_SQ_LOG (`BSR_TXC_SQ_BASE + `BSR_ADDR_W)
`define BSR_TXC_WEIGHT (`BSR_TXC_SQ_LOG + `BSR_TXS_SQ_LOG_W)
`define BSR_TXC_MAX_ORD (`BSR_TXC_WEIGHT + `BSR_TXS_WEIGHT_W)
`define BSR_TXC_SEND_CQN (`BSR_TXC_MAX_ORD + `BSR_TXS_ORD_W)
`define BSR_TXC_W (`BSR_TXC_SEND_CQN + `BSR_CQN_W)

// ---- end of bsr_req_tx items ----

// ---- bsr_resp_rd: responder response engine ----

`define BSR_RRD_OPCODE_W 8
`define BSR_RRD_SYN_W 8
`define BSR_RRD_TAG_W 8
`define BSR_RRD_KIND_W 2
`define BSR_RRD_PMTU_W 3
`define BSR_RRD_ATOMIC_W 64
`define BSR_RRD_RING_IDX_W 5
`define BSR_RRD_ENTRY_W 512
`define BSR_RRD_PAGE_W 22
`define BSR_RRD_PKT_W 7
`define BSR_RRD_COALESCE_W 8
`define BSR_RRD_PIECES_W 2

// ---- end of bsr_resp_rd ----

// ---- bsr_cc: congestion control ----

`define BSR_CC_BYTES_W 24
`define BSR_CC_WAIT_W 16
`define BSR_CC_RATE_W 24

// ---- end of bsr_cc ----

// ---- bsr_resp_rx: field widths and the context and SRQ words ----
`define BSR_RX_KIND_W 3
`define BSR_RX_RESP_W 2
`define BSR_RX_RSP_KIND_W 2
`define BSR_RX_MSG_W 2
`define BSR_RX_SYN_W 8
`define BSR_RX_CQ_FIELD_W 8
`define BSR_RX_OPCODE_W 8
`define BSR_RX_WRID_W 64
`define BSR_RX_IMM_W 32
`define BSR_RX_ATOMIC_W 64
`define BSR_RX_LOG_W 5
`define BSR_RX_RNR_W 5
`define BSR_RX_PMTU_W 3
`define BSR_RX_PAGE_LEFT_W 22
`define BSR_RX_TAG_W 8
`define BSR_RX_WQE_W 192

// Context word: the 48-byte slice, then the configuration copied at fill
`define BSR_RXC_EPSN 0
`define BSR_RXC_MSN (`BSR_RXC_EPSN + `BSR_PSN_W)
`define BSR_RXC_NAKS (`BSR_RXC_MSN + `BSR_MSN_W)
`define BSR_RXC_MSG (`BSR_RXC_NAKS + 1)
`define BSR_RXC_CONS (`BSR_RXC_MSG + `BSR_RX_MSG_W)
`define BSR_RXC_PROD (`BSR_RXC_CONS + `BSR_IDX_W)
`define BSR_RXC_WIDX (`BSR_RXC_PROD + `BSR_IDX_W)
`define BSR_RXC_WRID (`BSR_RXC_WIDX + `BSR_IDX_W)
`define BSR_RXC_ADDR (`BSR_RXC_WRID + `BSR_RX_WRID_W)
`define BSR_RXC_KEY (`BSR_RXC_ADDR + `BSR_ADDR_W)
`define BSR_RXC_LEN (`BSR_RXC_KEY + `BSR_KEY_W)
`define BSR_RXC_OFF (`BSR_RXC_LEN + `BSR_LEN_W)
`define BSR_RXC_FLUSHED (`BSR_RXC_OFF + `BSR_LEN_W)
`define BSR_RXC_SLICE_W 384
`define BSR_RXC_RQBASE `BSR_RXC_SLICE_W
`define BSR_RXC_RQLOG (`BSR_RXC_RQBASE + `BSR_ADDR_W)
`define BSR_RXC_SRQN (`BSR_RXC_RQLOG + `BSR_RX_LOG_W)
`define BSR_RXC_USESRQ (`BSR_RXC_SRQN + `BSR_SRQN_W)
`define BSR_RXC_MINRNR (`BSR_RXC_USESRQ + 1)
`define BSR_RXC_PD (`BSR_RXC_MINRNR + `BSR_RX_RNR_W)
`define BSR_RXC_ACCESS (`BSR_RXC_PD + `BSR_PD_W)
`define BSR_RXC_CQN (`BSR_RXC_ACCESS + `BSR_ACC_W)
`define BSR_RXC_PMTU (`BSR_RXC_CQN + `BSR_CQN_W)
`define BSR_RXC_CFG_END (`BSR_RXC_PMTU + `BSR_RX_PMTU_W)

// SRQ word, followed by the SRQ window state
`define BSR_RXQ_BASE 0
`define BSR_RXQ_LOG (`BSR_RXQ_BASE + `BSR_ADDR_W)
`define BSR_RXQ_PD (`BSR_RXQ_LOG + `BSR_RX_LOG_W)
`define BSR_RXQ_LIMIT (`BSR_RXQ_PD + `BSR_PD_W)
`define BSR_RXQ_VALID (`BSR_RXQ_LIMIT + `BSR_IDX_W)
`define BSR_RXQ_PROD (`BSR_RXQ_VALID + 1)
`define BSR_RXQ_CONS (`BSR_RXQ_PROD + `BSR_IDX_W)
`define BSR_RXQ_WVALID (`BSR_RXQ_CONS + `BSR_IDX_W)
// Job word from the execute stage to placement
`define BSR_RX_JOB_W (`BSR_RX_KIND_W + `BSR_SLOT_W + `BSR_QPN_W + 3 + `BSR_HANDLE_W + `BSR_KEY_W + \
    `BSR_PD_W + `BSR_ACC_W + `BSR_ADDR_W + 3 * `BSR_LEN_W + `BSR_PKTLEN_W + `BSR_BUF_AW + \
    `BSR_RX_RESP_W + `BSR_PSN_W + 2 * `BSR_MSN_W + 2 * `BSR_RX_SYN_W + 4 + \
    4 * `BSR_RX_CQ_FIELD_W + `BSR_RX_WRID_W + `BSR_IDX_W + `BSR_CQN_W + `BSR_RX_IMM_W + \
    `BSR_RX_OPCODE_W + 2 * `BSR_RX_ATOMIC_W)
// Post queue fields that follow the job word and the job index
`define BSR_RX_POST_TAIL_W (3 + `BSR_MCHK_W + `BSR_ADDR_W + 2 + 2 * `BSR_PKTLEN_W + `BSR_BUF_AW)
// ---- end of bsr_resp_rx ----

// ---- bsr_cq, bsr_csr, bsr_dma and bsr_mpt port widths ----
`define BSR_CR_PORTS 3
`define BSR_EVENT_TYPE_W 8
`define BSR_EVENT_SOURCE_W 24
`define BSR_TW_DATA_W 256
`define BSR_WR_ID_W 64
`define BSR_DB_ARM_W 2
`define BSR_MSIX_ENTRY_W 128
`define BSR_MSIX_WORD_SEL_W 2
`define BSR_AXIL_ADDR_W 16
`define BSR_AXIL_DATA_W 32
`define BSR_AXIL_STRB_W (`BSR_AXIL_DATA_W / 8)
`define BSR_AXI_PROT_W 3
`define BSR_AXI_RESP_W 2
`define BSR_AXI_LEN_W 8
`define BSR_AXI_SIZE_W 3
`define BSR_AXI_BURST_W 2
`define BSR_CMD_ARG_W 32
`define BSR_REC_CAP_W 16
`define BSR_QUANTUM_W 24
`define BSR_ACK_COALESCE_W 8
`define BSR_ENTROPY_W 16
`define BSR_TBL_SEL_W 3
`define BSR_TBL_INDEX_W 16
`define BSR_MPT_PORTS 2
`define BSR_MPT_TAG_W 8
`define BSR_PAGE_LEFT_W 22
`define BSR_PAGE_INDEX_W 52
`define BSR_PAGE_OFF_W 21
`define BSR_XLC_SET_W 6
`define BSR_MPT_EPOCHS 2
// ---- end of bsr_cq, bsr_csr, bsr_dma and bsr_mpt port widths ----

// Context cache (bsr_qpc) widths
`define BSR_QPC_SRC_ID_W 3
`define BSR_QPC_OWNERS 5
`define BSR_QPC_OWNER_W 3
`define BSR_QPC_PHASE_W 3
`define BSR_QPC_ALLOCS 3
`define BSR_QPC_SLICE_PORTS 6
`define BSR_QPC_SLICE_TX_W (8 * `BSR_SLICE_TX_BYTES)
`define BSR_QPC_SLICE_COMP_W (8 * `BSR_SLICE_COMP_BYTES)
`define BSR_QPC_SLICE_RX_W (8 * `BSR_SLICE_RX_BYTES)
`define BSR_QPC_SLICE_RSP_W (8 * `BSR_SLICE_RSP_BYTES)
`define BSR_QPC_SLICE_CC_W (8 * `BSR_SLICE_CC_BYTES)

// Requester completion (bsr_req_comp) widths
`define BSR_RC_OPCODE_W 8
`define BSR_RC_SYN_W 8
`define BSR_RC_STATUS_W 8
`define BSR_RC_ORD_W 5
`define BSR_RC_RETRY_W 3
`define BSR_RC_ERR_W 3
`define BSR_RC_PMTU_W 3
`define BSR_RC_TMR_KIND_W 2
`define BSR_RC_TMR_CODE_W 5
`define BSR_RC_TMR_GEN_W 8
`define BSR_RC_OP_KIND_W 2
`define BSR_RC_WALK_MODE_W 2
`define BSR_RC_PAGE_LEFT_W 22
`define BSR_RC_ORIG_W 64
`define BSR_RC_STATS_W 4

// Requester completion (bsr_req_comp) slice, fields from bit 0 up
`define BSR_RC_ACK_PSN_W `BSR_PSN_W
`define BSR_RC_ACK_PSN_LSB 0
`define BSR_RC_MSN_W `BSR_MSN_W
`define BSR_RC_MSN_LSB (`BSR_RC_ACK_PSN_LSB + `BSR_RC_ACK_PSN_W)
`define BSR_RC_RD_REC_W `BSR_REC_W
`define BSR_RC_RD_REC_LSB (`BSR_RC_MSN_LSB + `BSR_RC_MSN_W)
`define BSR_RC_PLACED_W `BSR_RC_ORD_W
`define BSR_RC_PLACED_LSB (`BSR_RC_RD_REC_LSB + `BSR_RC_RD_REC_W)
`define BSR_RC_ERR_AT_PSN_W 1
`define BSR_RC_ERR_AT_PSN_LSB (`BSR_RC_PLACED_LSB + `BSR_RC_PLACED_W)
`define BSR_RC_RD_GUESS_W 1
`define BSR_RC_RD_GUESS_LSB (`BSR_RC_ERR_AT_PSN_LSB + `BSR_RC_ERR_AT_PSN_W)
`define BSR_RC_RSVD_W 4
`define BSR_RC_RSVD_LSB (`BSR_RC_RD_GUESS_LSB + `BSR_RC_RD_GUESS_W)
`define BSR_RC_END_PSN_W `BSR_PSN_W
`define BSR_RC_END_PSN_LSB (`BSR_RC_RSVD_LSB + `BSR_RC_RSVD_W)
`define BSR_RC_RNR_PSN_W `BSR_PSN_W
`define BSR_RC_RNR_PSN_LSB (`BSR_RC_END_PSN_LSB + `BSR_RC_END_PSN_W)
`define BSR_RC_RD_PSN_W `BSR_PSN_W
`define BSR_RC_RD_PSN_LSB (`BSR_RC_RNR_PSN_LSB + `BSR_RC_RNR_PSN_W)
`define BSR_RC_HEAD_W `BSR_REC_W
`define BSR_RC_HEAD_LSB (`BSR_RC_RD_PSN_LSB + `BSR_RC_RD_PSN_W)
`define BSR_RC_TAIL_W `BSR_REC_W
`define BSR_RC_TAIL_LSB (`BSR_RC_HEAD_LSB + `BSR_RC_HEAD_W)
`define BSR_RC_REW_REC_W `BSR_REC_W
`define BSR_RC_REW_REC_LSB (`BSR_RC_TAIL_LSB + `BSR_RC_TAIL_W)
`define BSR_RC_RETRY_USED_W `BSR_RC_RETRY_W
`define BSR_RC_RETRY_USED_LSB (`BSR_RC_REW_REC_LSB + `BSR_RC_REW_REC_W)
`define BSR_RC_RNR_USED_W `BSR_RC_RETRY_W
`define BSR_RC_RNR_USED_LSB (`BSR_RC_RETRY_USED_LSB + `BSR_RC_RETRY_USED_W)
`define BSR_RC_GEN_W `BSR_RC_TMR_GEN_W
`define BSR_RC_GEN_LSB (`BSR_RC_RNR_USED_LSB + `BSR_RC_RNR_USED_W)
`define BSR_RC_RD_COUNT_W `BSR_RC_ORD_W
`define BSR_RC_RD_COUNT_LSB (`BSR_RC_GEN_LSB + `BSR_RC_GEN_W)
`define BSR_RC_ERR_CODE_W `BSR_RC_ERR_W
`define BSR_RC_ERR_CODE_LSB (`BSR_RC_RD_COUNT_LSB + `BSR_RC_RD_COUNT_W)
`define BSR_RC_NONEMPTY_W 1
`define BSR_RC_NONEMPTY_LSB (`BSR_RC_ERR_CODE_LSB + `BSR_RC_ERR_CODE_W)
`define BSR_RC_RD_VALID_W 1
`define BSR_RC_RD_VALID_LSB (`BSR_RC_NONEMPTY_LSB + `BSR_RC_NONEMPTY_W)
`define BSR_RC_GAP_W 1
`define BSR_RC_GAP_LSB (`BSR_RC_RD_VALID_LSB + `BSR_RC_RD_VALID_W)
`define BSR_RC_RNR_WAIT_W 1
`define BSR_RC_RNR_WAIT_LSB (`BSR_RC_GAP_LSB + `BSR_RC_GAP_W)
`define BSR_RC_TMR_ARMED_W 1
`define BSR_RC_TMR_ARMED_LSB (`BSR_RC_RNR_WAIT_LSB + `BSR_RC_RNR_WAIT_W)
`define BSR_RC_FENCE_W 1
`define BSR_RC_FENCE_LSB (`BSR_RC_TMR_ARMED_LSB + `BSR_RC_TMR_ARMED_W)
`define BSR_RC_ERR_DONE_W 1
`define BSR_RC_ERR_DONE_LSB (`BSR_RC_FENCE_LSB + `BSR_RC_FENCE_W)
`define BSR_RC_FLUSHED_W 1
`define BSR_RC_FLUSHED_LSB (`BSR_RC_ERR_DONE_LSB + `BSR_RC_ERR_DONE_W)
`define BSR_RC_WALKING_W 1
`define BSR_RC_WALKING_LSB (`BSR_RC_FLUSHED_LSB + `BSR_RC_FLUSHED_W)
`define BSR_RC_REW_PEND_W 1
`define BSR_RC_REW_PEND_LSB (`BSR_RC_WALKING_LSB + `BSR_RC_WALKING_W)
`define BSR_RC_FIND_PEND_W 1
`define BSR_RC_FIND_PEND_LSB (`BSR_RC_REW_PEND_LSB + `BSR_RC_REW_PEND_W)
`define BSR_RC_REW_ACTIVE_W 1
`define BSR_RC_REW_ACTIVE_LSB (`BSR_RC_FIND_PEND_LSB + `BSR_RC_FIND_PEND_W)
`define BSR_RC_REW_HIT_W 1
`define BSR_RC_REW_HIT_LSB (`BSR_RC_REW_ACTIVE_LSB + `BSR_RC_REW_ACTIVE_W)
`define BSR_RC_QPERR_W 1
`define BSR_RC_QPERR_LSB (`BSR_RC_REW_HIT_LSB + `BSR_RC_REW_HIT_W)
`define BSR_RC_USED_W (`BSR_RC_QPERR_LSB + `BSR_RC_QPERR_W)
`define BSR_RC_COMP_W (`BSR_SLICE_COMP_BYTES * 8)

// Requester completion (bsr_req_comp) configuration kept above the slice
`define BSR_RC_CF_RETRY_W `BSR_RC_RETRY_W
`define BSR_RC_CF_RETRY_LSB `BSR_RC_COMP_W
`define BSR_RC_CF_RNR_RETRY_W `BSR_RC_RETRY_W
`define BSR_RC_CF_RNR_RETRY_LSB (`BSR_RC_CF_RETRY_LSB + `BSR_RC_CF_RETRY_W)
`define BSR_RC_CF_PMTU_W `BSR_RC_PMTU_W
`define BSR_RC_CF_PMTU_LSB (`BSR_RC_CF_RNR_RETRY_LSB + `BSR_RC_CF_RNR_RETRY_W)
`define BSR_RC_CF_ACK_TIMEOUT_W `BSR_RC_TMR_CODE_W
`define BSR_RC_CF_ACK_TIMEOUT_LSB (`BSR_RC_CF_PMTU_LSB + `BSR_RC_CF_PMTU_W)
`define BSR_RC_CF_SEND_CQN_W `BSR_CQN_W
`define BSR_RC_CF_SEND_CQN_LSB (`BSR_RC_CF_ACK_TIMEOUT_LSB + `BSR_RC_CF_ACK_TIMEOUT_W)
`define BSR_RC_CF_PD_W `BSR_PD_W
`define BSR_RC_CF_PD_LSB (`BSR_RC_CF_SEND_CQN_LSB + `BSR_RC_CF_SEND_CQN_W)
`define BSR_RC_SLICE_W (`BSR_RC_CF_PD_LSB + `BSR_RC_CF_PD_W)

`endif
