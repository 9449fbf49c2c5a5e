// Bassano-RDMA top level

`include "bsr_defs.vh"

module bsr_top (
    input wire clk,
    input wire rst,
    input wire tick,

    output wire [                7:0] m_axi_awid,
    output wire [   `BSR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [   `BSR_DATA_W-1:0] m_axi_wdata,
    output wire [   `BSR_KEEP_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [                7:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [                7:0] m_axi_arid,
    output wire [   `BSR_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [                7:0] m_axi_rid,
    input  wire [   `BSR_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    input  wire [`BSR_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`BSR_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                    s_axis_rx_tlast,
    input  wire                    s_axis_rx_tuser,
    input  wire                    s_axis_rx_tvalid,
    output wire                    s_axis_rx_tready,

    output wire [`BSR_DATA_W-1:0] m_axis_tx_tdata,
    output wire [`BSR_KEEP_W-1:0] m_axis_tx_tkeep,
    output wire                    m_axis_tx_tlast,
    output wire                    m_axis_tx_tvalid,
    input  wire                    m_axis_tx_tready
);

  // Host read clients
  localparam NRD = `BSR_DMA_NRD;
  localparam RD_FILL = 0;
  localparam RD_WQE = 1;
  localparam RD_PAY = 2;
  localparam RD_RWQE = 3;
  localparam RD_PAGE = 4;
  localparam RD_RSP_PAY = 5;
  localparam RD_RSP_RING = 6;
  localparam RD_FLUSH = 7;
  localparam RD_FWTX = 8;

  // Host write clients
  localparam NWR = `BSR_DMA_NWR;
  localparam WR_WB = 0;
  localparam WR_PLACE = 1;
  localparam WR_RDPLACE = 2;
  localparam WR_CQ = 3;
  localparam WR_RSP_RING = 4;
  localparam WR_FWRX = 5;

  // Receive handle releasers
  localparam NREL = 5;
  localparam REL_DMA = 0;
  localparam REL_QPC = 1;
  localparam REL_RESP = 2;
  localparam REL_COMP = 3;
  localparam REL_CC = 4;

  // Cache local sources
  localparam NLOCAL = 6;
  localparam LOC_SCHED = 0;
  localparam LOC_RQDB = 1;
  localparam LOC_COMP = 2;
  localparam LOC_TIMER = 3;
  localparam LOC_CQ = 4;
  localparam LOC_CC = 5;

  // Transmit sessions
  localparam TX_SESSIONS = 16;

  // Grants out, above all that the cache can hold, so the limit never holds
  // back the grant of a QP whose resend waits for a session
  localparam SCHED_GRANTS = 255;

  // Pin releasers
  localparam NPIN = 7;
  localparam PIN_ENCAP = 0;
  localparam PIN_TX = 1;
  localparam PIN_COMP = 2;
  localparam PIN_RESP = 3;
  localparam PIN_RSP = 4;
  localparam PIN_CQ = 5;
  localparam PIN_CC = 6;

  // Slice owners
  localparam NOWN = 6;
  localparam OWN_AV = 0;
  localparam OWN_TX = 1;
  localparam OWN_COMP = 2;
  localparam OWN_RX = 3;
  localparam OWN_RSP = 4;
  localparam OWN_CC = 5;

  localparam BEAT_AW = `BSR_BUF_AW - `BSR_BEAT_LOG2;

  // RP_EN, bit 0 of CC_PARAM0
  localparam CC_RP_EN = 0;

  // Reset copies
  localparam NRST = 15;
  localparam RST_CSR = 0;
  localparam RST_CMD = 1;
  localparam RST_DMA = 2;
  localparam RST_PARSE = 3;
  localparam RST_QPC = 4;
  localparam RST_SCHED = 5;
  localparam RST_REQ_TX = 6;
  localparam RST_MPT = 7;
  localparam RST_ENCAP = 8;
  localparam RST_RESP_RX = 9;
  localparam RST_RESP_RD = 10;
  localparam RST_REQ_COMP = 11;
  localparam RST_CQ = 12;
  localparam RST_CC = 13;
  localparam RST_TIMER = 14;

  // Register the reset once for every unit, so that rst, which arrives late
  // in the cycle, drives a handful of flops. Keep the copies apart, because
  // synthesis would otherwise join equal registers into one.
  (* keep *) reg [NRST-1:0] rst_unit_reg;

  always @(posedge clk) begin
    rst_unit_reg <= {NRST{rst}};
  end

  // Port handshakes seen by the units
  wire csr_awready;
  wire csr_wready;
  wire csr_bvalid;
  wire csr_arready;
  wire csr_rvalid;
  wire dma_awvalid;
  wire dma_wvalid;
  wire dma_bready;
  wire dma_arvalid;
  wire dma_rready;
  wire encap_tvalid;

  // Quiet every port from the first cycle of rst, before the copies follow it
  assign s_axil_awready = csr_awready && !rst;
  assign s_axil_wready = csr_wready && !rst;
  assign s_axil_bvalid = csr_bvalid && !rst;
  assign s_axil_arready = csr_arready && !rst;
  assign s_axil_rvalid = csr_rvalid && !rst;
  assign m_axi_awvalid = dma_awvalid && !rst;
  assign m_axi_wvalid = dma_wvalid && !rst;
  assign m_axi_bready = dma_bready && !rst;
  assign m_axi_arvalid = dma_arvalid && !rst;
  assign m_axi_rready = dma_rready && !rst;
  assign m_axis_tx_tvalid = encap_tvalid && !rst;

  // Configuration
  wire                         cfg_enable;
  wire [     `BSR_ADDR_W-1:0] cfg_ctx_base;
  wire [     `BSR_ADDR_W-1:0] cfg_resp_base;
  wire [                 15:0] cfg_rec_cap;
  wire [                 23:0] cfg_quantum;
  wire [                  7:0] cfg_ack_coalesce;
  wire [                 15:0] cfg_entropy_seed;
  wire [  `BSR_CC_PARAMS*32-1:0] cfg_cc_param;
  wire [     `BSR_ADDR_W-1:0] cfg_fwrx_base;
  wire [     `BSR_FWLOG_W-1:0] cfg_fwrx_log;
  wire [      `BSR_IDX_W-1:0] cfg_fwrx_cons;
  wire [     `BSR_ADDR_W-1:0] cfg_fwtx_base;
  wire [     `BSR_FWLOG_W-1:0] cfg_fwtx_log;
  wire [      `BSR_IDX_W-1:0] cfg_fwtx_prod;
  wire [      `BSR_IDX_W-1:0] fwrx_prod;
  wire [      `BSR_IDX_W-1:0] fwtx_cons;
  wire [     `BSR_STAT_NUM-1:0] stat_pulse;
  reg  [     `BSR_STAT_NUM-1:0] stat_inc_reg;

  // Doorbells and table writes
  wire                         db_sq_valid;
  wire                         db_sq_ready;
  wire [       `BSR_DB_W-1:0] db_sq_data;
  wire                         db_srq_valid;
  wire                         db_srq_ready;
  wire [       `BSR_DB_W-1:0] db_srq_data;
  wire                         db_cq_valid;
  wire                         db_cq_ready;
  wire [       `BSR_DB_W-1:0] db_cq_data;
  wire                         tw_mpt_valid;
  wire                         tw_mpt_ready;
  wire [       `BSR_TW_W-1:0] tw_mpt_data;
  wire                         tw_cq_valid;
  wire                         tw_cq_ready;
  wire [       `BSR_TW_W-1:0] tw_cq_data;
  wire                         tw_srq_valid;
  wire                         tw_srq_ready;
  wire [       `BSR_TW_W-1:0] tw_srq_data;

  // QP commands
  wire                         csr_cmd_valid;
  wire                         csr_cmd_ready;
  wire [      `BSR_CMD_W-1:0] csr_cmd_op;
  wire [      `BSR_QPN_W-1:0] csr_cmd_qpn;
  wire [                 31:0] csr_cmd_arg;
  wire                         csr_cmd_done_valid;
  wire                         csr_cmd_done_err;
  wire                         qpc_cmd_valid;
  wire                         qpc_cmd_ready;
  wire [      `BSR_CMD_W-1:0] qpc_cmd_op;
  wire [      `BSR_QPN_W-1:0] qpc_cmd_qpn;
  wire [                 31:0] qpc_cmd_arg;
  wire                         qpc_cmd_done_valid;
  wire                         qpc_cmd_done_err;
  wire                         keyinv_valid;
  wire                         keyinv_ready;
  wire [      `BSR_KEY_W-1:0] keyinv_key;
  wire                         keyinv_done;
  wire                         qperr_valid;
  wire                         qperr_ready;
  wire [      `BSR_QPN_W-1:0] qperr_qpn;

  // MSI-X table port, masks and pending bits
  wire [      `BSR_VEC_W-1:0] msix_rd_index;
  wire [                127:0] msix_rd_data;
  wire [     `BSR_NUM_VEC-1:0] msix_mask;
  wire [     `BSR_NUM_VEC-1:0] msix_pending;

  // Host memory clients
  wire [              NRD-1:0] rd_req_valid;
  wire [              NRD-1:0] rd_req_ready;
  wire [  NRD*`BSR_ADDR_W-1:0] rd_req_addr;
  wire [NRD*`BSR_PKTLEN_W-1:0] rd_req_len;
  wire [            NRD*8-1:0] rd_req_tag;
  wire [              NRD-1:0] rd_valid;
  wire [     `BSR_DATA_W-1:0] rd_data;
  wire [                  7:0] rd_tag;
  wire                         rd_last;
  wire                         rd_err;
  wire                         rd_beat_err;
  wire [              NWR-1:0] wr_req_valid;
  wire [              NWR-1:0] wr_req_ready;
  wire [  NWR*`BSR_ADDR_W-1:0] wr_req_addr;
  wire [NWR*`BSR_PKTLEN_W-1:0] wr_req_len;
  wire [              NWR-1:0] wr_req_src;
  wire [  NWR*`BSR_DATA_W-1:0] wr_req_data;
  wire [ NWR*`BSR_BUF_AW-1:0] wr_req_ring;
  wire [NWR*`BSR_HANDLE_W-1:0] wr_req_handle;
  wire [              NWR-1:0] wr_req_release;
  wire [            NWR*8-1:0] wr_req_tag;
  wire [     `BSR_WSEQ_W-1:0] wr_next_seq;
  wire [     `BSR_WSEQ_W-1:0] wr_done_seq;
  wire [              NWR-1:0] wr_err_valid;
  wire [     `BSR_WSEQ_W-1:0] wr_err_seq;
  wire [                  7:0] wr_err_tag;
  wire [              NWR-1:0] wr_err_ready;

  // Receive ring
  wire                         ring_rd_valid;
  wire [          BEAT_AW-1:0] ring_rd_addr;
  wire [     `BSR_DATA_W-1:0] ring_rd_data;
  wire [             NREL-1:0] rel_valid;
  wire [             NREL-1:0] rel_ready;
  wire [NREL*`BSR_HANDLE_W-1:0] rel_handle;

  // Context cache
  wire                         net_valid;
  wire                         net_ready;
  wire [       `BSR_ND_W-1:0] net_data;
  wire [           NLOCAL-1:0] local_valid;
  wire [           NLOCAL-1:0] local_ready;
  wire [           NLOCAL-1:0] local_commit;
  wire [NLOCAL*`BSR_LI_W-1:0] local_data;
  wire                         txreq_valid;
  wire                         txreq_ready;
  wire [       `BSR_CI_W-1:0] txreq_data;
  wire                         rxreq_valid;
  wire                         rxreq_ready;
  wire [       `BSR_CI_W-1:0] rxreq_data;
  wire                         comp_valid;
  wire                         comp_ready;
  wire [       `BSR_CI_W-1:0] comp_data;
  wire                         cc_valid;
  wire                         cc_ready;
  wire [       `BSR_CI_W-1:0] cc_data;
  wire                         range_valid;
  wire                         range_ready;
  wire [        `BSR_FR_W-1:0] range_data;
  wire                         perr_valid;
  wire                         perr_ready;
  wire [      `BSR_SLOT_W-1:0] perr_slot;
  wire [      `BSR_WSEQ_W-1:0] perr_seq;
  wire                         cqreq_valid;
  wire                         cqreq_ready;
  wire [       `BSR_CI_W-1:0] cqreq_data;
  wire [             NPIN-1:0] pin_valid;
  wire [             NPIN-1:0] pin_ready;
  wire [NPIN*`BSR_SLOT_W-1:0] pin_slot;
  wire                         fill_valid;
  wire [     `BSR_SLOT_W-1:0] fill_slot;
  wire [      `BSR_QPN_W-1:0] fill_qpn;
  wire [      `BSR_CTX_W-1:0] fill_data;
  wire [             NOWN-1:0] fill_ready;
  wire                         wb_valid;
  wire [     `BSR_SLOT_W-1:0] wb_slot;
  wire [             NOWN-1:0] wb_ready;
  wire [8*`BSR_SLICE_TX_BYTES-1:0] wb_data_tx;
  wire [8*`BSR_SLICE_COMP_BYTES-1:0] wb_data_comp;
  wire [8*`BSR_SLICE_RX_BYTES-1:0] wb_data_rx;
  wire [8*`BSR_SLICE_RSP_BYTES-1:0] wb_data_rsp;
  wire [8*`BSR_SLICE_CC_BYTES-1:0] wb_data_cc;
  wire                         xwait_open_valid;
  wire                         xwait_open_ready;
  wire [      `BSR_QPN_W-1:0] xwait_open_qpn;
  wire [     `BSR_SLOT_W-1:0] xwait_open_slot;
  wire                         xwait_close_valid;
  wire [      `BSR_QPN_W-1:0] xwait_close_qpn;
  wire                         event_valid;
  wire                         event_ready;
  wire [      `BSR_QPN_W-1:0] event_qpn;
  wire                         srq_limit_valid;
  wire                         srq_limit_ready;
  wire [     `BSR_SRQN_W-1:0] srq_limit_srqn;

  // Transmit path
  wire                         sess_valid;
  wire                         sess_ready;
  wire [      `BSR_QPN_W-1:0] sess_qpn;
  wire [                  1:0] sess_status;
  wire [     `BSR_TICK_W-1:0] sess_resume;
  wire                         sess_paced;
  wire                         grant_back_valid;
  wire                         grant_back_ready;
  wire [      `BSR_QPN_W-1:0] grant_back_qpn;
  wire [     `BSR_TICK_W-1:0] tick_now;
  wire                         pace_en = cfg_cc_param[CC_RP_EN];
  wire                         rate_valid;
  wire                         rate_ready;
  wire [     `BSR_SLOT_W-1:0] rate_slot;
  wire [                 23:0] rate_bytes;
  wire                         rate_limit_valid;
  wire                         rate_limited;
  wire                         rate_result_valid;
  wire [                 15:0] rate_result_wait;
  wire [     `BSR_TICK_W-1:0] rate_result_resume;
  wire                         ap_valid;
  wire                         ap_ready;
  wire [       `BSR_AP_W-1:0] ap_data;
  wire                         rec_free_valid;
  wire                         req_td_valid;
  wire                         req_td_ready;
  wire [       `BSR_TD_W-1:0] req_td_data;
  wire                         req_td_done;
  wire                         req_txbuf_rd_valid;
  wire [          BEAT_AW-1:0] req_txbuf_rd_addr;
  wire [     `BSR_DATA_W-1:0] req_txbuf_rd_data;
  wire                         rsp_td_valid;
  wire                         cnp_td_valid;
  wire                         cnp_td_ready;
  wire [       `BSR_TD_W-1:0] cnp_td_data;
  wire                         rsp_td_ready;
  wire [       `BSR_TD_W-1:0] rsp_td_data;

  // Memory checks
  wire [                  1:0] mchk_valid;
  wire [                  1:0] mchk_ready;
  wire [    2*`BSR_KEY_W-1:0] mchk_key;
  wire [     2*`BSR_PD_W-1:0] mchk_pd;
  wire [    2*`BSR_ACC_W-1:0] mchk_access;
  wire [   2*`BSR_ADDR_W-1:0] mchk_va;
  wire [    2*`BSR_LEN_W-1:0] mchk_len;
  wire [    2*`BSR_QPN_W-1:0] mchk_qpn;
  wire [                 15:0] mchk_tag;
  wire [                  1:0] mres_valid;
  wire [                  1:0] mres_ready;
  wire [   2*`BSR_MCHK_W-1:0] mres_status;
  wire [   2*`BSR_ADDR_W-1:0] mres_iova;
  wire [                 43:0] mres_page_left;
  wire [    2*`BSR_QPN_W-1:0] mres_qpn;
  wire [                 15:0] mres_tag;
  wire                         rx_mchk_valid;
  wire                         rx_mchk_ready;
  wire [       `BSR_KEY_W-1:0] rx_mchk_key;
  wire [        `BSR_PD_W-1:0] rx_mchk_pd;
  wire [       `BSR_ACC_W-1:0] rx_mchk_access;
  wire [      `BSR_ADDR_W-1:0] rx_mchk_va;
  wire [       `BSR_LEN_W-1:0] rx_mchk_len;
  wire [       `BSR_QPN_W-1:0] rx_mchk_qpn;
  wire [                  7:0] rx_mchk_tag;
  wire                         rx_mres_valid;
  wire                         rx_mres_ready;
  wire                         comp_mchk_valid;
  wire                         comp_mchk_ready;
  wire [       `BSR_KEY_W-1:0] comp_mchk_key;
  wire [        `BSR_PD_W-1:0] comp_mchk_pd;
  wire [       `BSR_ACC_W-1:0] comp_mchk_access;
  wire [      `BSR_ADDR_W-1:0] comp_mchk_va;
  wire [       `BSR_LEN_W-1:0] comp_mchk_len;
  wire [       `BSR_QPN_W-1:0] comp_mchk_qpn;
  wire                         comp_mres_valid;
  wire                         comp_mres_ready;

  // Transmit-side check port, shared by the requester and the responder
  wire                         txchk_valid;
  wire                         txchk_ready;
  wire [     `BSR_KEY_W-1:0] txchk_key;
  wire [      `BSR_PD_W-1:0] txchk_pd;
  wire [     `BSR_ACC_W-1:0] txchk_access;
  wire [    `BSR_ADDR_W-1:0] txchk_va;
  wire [     `BSR_LEN_W-1:0] txchk_len;
  wire [     `BSR_QPN_W-1:0] txchk_qpn;
  wire [                  7:0] txchk_tag;
  wire                         txres_ready;
  wire                         rspchk_valid;
  wire                         rspchk_ready;
  wire [     `BSR_KEY_W-1:0] rspchk_key;
  wire [      `BSR_PD_W-1:0] rspchk_pd;
  wire [     `BSR_ACC_W-1:0] rspchk_access;
  wire [    `BSR_ADDR_W-1:0] rspchk_va;
  wire [     `BSR_LEN_W-1:0] rspchk_len;
  wire [     `BSR_QPN_W-1:0] rspchk_qpn;
  wire [                  7:0] rspchk_tag;
  wire                         rspres_ready;

  // Responder payload buffer and QP errors
  wire                         rsp_txbuf_rd_valid;
  wire [          BEAT_AW-1:0] rsp_txbuf_rd_addr;
  wire [     `BSR_DATA_W-1:0] rsp_txbuf_rd_data;
  wire                         rsp_td_done;
  wire                         rsp_qperr_valid;
  wire                         rsp_qperr_ready;
  wire [     `BSR_QPN_W-1:0] rsp_qperr_qpn;
  wire                         any_qperr_valid;
  wire                         any_qperr_ready;
  wire [     `BSR_QPN_W-1:0] any_qperr_qpn;

  // Responder internal queue
  wire                         rsp_valid;
  wire                         rsp_ready;
  wire [                  1:0] rsp_kind;
  wire [     `BSR_SLOT_W-1:0] rsp_slot;
  wire [      `BSR_QPN_W-1:0] rsp_qpn;
  wire                         rsp_pin;
  wire [      `BSR_PSN_W-1:0] rsp_psn;
  wire [      `BSR_MSN_W-1:0] rsp_msn;
  wire [                  7:0] rsp_syn;
  wire                         rsp_ack_now;
  wire [     `BSR_WSEQ_W-1:0] rsp_wait_seq;
  wire [                  7:0] rsp_opcode;
  wire [     `BSR_ADDR_W-1:0] rsp_va;
  wire [      `BSR_KEY_W-1:0] rsp_rkey;
  wire [      `BSR_LEN_W-1:0] rsp_len;
  wire [                 63:0] rsp_swap;
  wire [                 63:0] rsp_cmp;
  wire                         wnote_valid;
  wire [     `BSR_WSEQ_W-1:0] wnote_seq;
  wire [     `BSR_SLOT_W-1:0] wnote_slot;
  wire [      `BSR_PSN_W-1:0] wnote_psn;
  wire [      `BSR_MSN_W-1:0] wnote_msn;

  // Completions
  wire [                  2:0] cr_valid;
  wire [                  2:0] cr_ready;
  wire [      3*`BSR_CR_W-1:0] cr_data;
  wire                         flush_valid;
  wire                         flush_ready;
  wire [      `BSR_QPN_W-1:0] flush_qpn;
  wire [      `BSR_IDX_W-1:0] flush_sq_idx;
  wire                         comp_qperr_valid;
  wire                         comp_qperr_ready;
  wire [      `BSR_QPN_W-1:0] comp_qperr_qpn;

  // Timer arming
  wire                         tmr_valid;
  wire                         tmr_ready;
  wire [                  1:0] tmr_kind;
  wire [      `BSR_QPN_W-1:0] tmr_qpn;
  wire [                  4:0] tmr_code;
  wire [                  7:0] tmr_gen;
  wire [                  1:0] tmr_arm_kind;
  wire [     `BSR_TICK_W-1:0] tmr_arm_ticks;
  wire                         wait_free;
  wire                         sched_local_valid;
  wire                         sched_local_ready;

  // Statistics sources
  wire stat_rx_frames;
  wire stat_rx_bad_fcs;
  wire stat_rx_bad_icrc;
  wire stat_rx_no_room;
  wire stat_rx_fw;
  wire stat_rx_runt;
  wire stat_tx_frames;
  wire stat_tx_req;
  wire stat_tx_rsp;
  wire stat_tx_fw;
  wire stat_cnp_tx;
  wire stat_cnp_rx;
  wire stat_ce_rx;
  wire stat_ce_drop;
  wire stat_req_tx_offered;
  wire stat_dup;
  wire stat_oos;
  wire stat_nak_seq;
  wire stat_rnr_tx;
  wire stat_nak_err;
  wire stat_nak_rx;
  wire stat_rnr_rx;
  wire stat_retransmit;
  wire stat_timeout;
  wire stat_cqe;
  wire stat_eqe;
  wire stat_msix;
  wire stat_cqe_drop;
  wire stat_eqe_drop;
  wire stat_miss;
  wire stat_evict;
  wire stat_refused;
  wire stat_drop;
  wire req_txerr_valid;
  wire req_txerr_ready;
  wire [`BSR_SLOT_W-1:0] req_txerr_slot;
  wire [`BSR_QPN_W-1:0] req_txerr_qpn;
  wire [`BSR_PSN_W-1:0] req_txerr_psn;

  // Register block
  bsr_csr u_csr (
      .clk             (clk),
      .rst             (rst_unit_reg[RST_CSR]),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (csr_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (csr_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (csr_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (csr_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (csr_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_db_sq_valid   (db_sq_valid),
      .m_db_sq_ready   (db_sq_ready),
      .m_db_sq_data    (db_sq_data),
      .m_db_rq_valid   (local_valid[LOC_RQDB]),
      .m_db_rq_ready   (local_ready[LOC_RQDB]),
      .m_db_rq_data    (local_data[LOC_RQDB*`BSR_LI_W+:`BSR_LI_W]),
      .m_db_srq_valid  (db_srq_valid),
      .m_db_srq_ready  (db_srq_ready),
      .m_db_srq_data   (db_srq_data),
      .m_db_cq_valid   (db_cq_valid),
      .m_db_cq_ready   (db_cq_ready),
      .m_db_cq_data    (db_cq_data),
      .m_tw_mpt_valid  (tw_mpt_valid),
      .m_tw_mpt_ready  (tw_mpt_ready),
      .m_tw_mpt_data   (tw_mpt_data),
      .m_tw_cq_valid   (tw_cq_valid),
      .m_tw_cq_ready   (tw_cq_ready),
      .m_tw_cq_data    (tw_cq_data),
      .m_tw_srq_valid  (tw_srq_valid),
      .m_tw_srq_ready  (tw_srq_ready),
      .m_tw_srq_data   (tw_srq_data),
      .m_cmd_valid     (csr_cmd_valid),
      .m_cmd_ready     (csr_cmd_ready),
      .m_cmd_op        (csr_cmd_op),
      .m_cmd_qpn       (csr_cmd_qpn),
      .m_cmd_arg       (csr_cmd_arg),
      .s_cmd_done_valid(csr_cmd_done_valid),
      .s_cmd_done_err  (csr_cmd_done_err),
      .m_keyinv_valid  (keyinv_valid),
      .m_keyinv_ready  (keyinv_ready),
      .m_keyinv_key    (keyinv_key),
      .s_keyinv_done   (keyinv_done),
      .cfg_enable      (cfg_enable),
      .cfg_ctx_base    (cfg_ctx_base),
      .cfg_resp_base   (cfg_resp_base),
      .cfg_rec_cap     (cfg_rec_cap),
      .cfg_quantum     (cfg_quantum),
      .cfg_ack_coalesce(cfg_ack_coalesce),
      .cfg_entropy_seed(cfg_entropy_seed),
      .cfg_cc_param    (cfg_cc_param),
      .cfg_fwrx_base   (cfg_fwrx_base),
      .cfg_fwrx_log    (cfg_fwrx_log),
      .cfg_fwrx_cons   (cfg_fwrx_cons),
      .cfg_fwtx_base   (cfg_fwtx_base),
      .cfg_fwtx_log    (cfg_fwtx_log),
      .cfg_fwtx_prod   (cfg_fwtx_prod),
      .fwrx_prod       (fwrx_prod),
      .fwtx_cons       (fwtx_cons),
      .s_msix_rd_index (msix_rd_index),
      .m_msix_rd_data  (msix_rd_data),
      .m_msix_mask     (msix_mask),
      .msix_pending    (msix_pending),
      .stat_inc        (stat_inc_reg)
  );

  // QP command merge
  bsr_cmd_merge u_cmd_merge (
      .clk                (clk),
      .rst                (rst_unit_reg[RST_CMD]),
      .s_csr_valid        (csr_cmd_valid),
      .s_csr_ready        (csr_cmd_ready),
      .s_csr_op           (csr_cmd_op),
      .s_csr_qpn          (csr_cmd_qpn),
      .s_csr_arg          (csr_cmd_arg),
      .m_csr_done_valid   (csr_cmd_done_valid),
      .m_csr_done_err     (csr_cmd_done_err),
      .s_err_valid        (qperr_valid),
      .s_err_ready        (qperr_ready),
      .s_err_qpn          (qperr_qpn),
      .m_cmd_valid        (qpc_cmd_valid),
      .m_cmd_ready        (qpc_cmd_ready),
      .m_cmd_op           (qpc_cmd_op),
      .m_cmd_qpn          (qpc_cmd_qpn),
      .m_cmd_arg          (qpc_cmd_arg),
      .s_cmd_done_valid   (qpc_cmd_done_valid),
      .s_cmd_done_err     (qpc_cmd_done_err)
  );

  // Host AXI master
  bsr_dma #(
      .NRD(NRD),
      .NWR(NWR)
  ) u_dma (
      .clk            (clk),
      .rst            (rst_unit_reg[RST_DMA]),
      .s_rd_req_valid (rd_req_valid),
      .s_rd_req_ready (rd_req_ready),
      .s_rd_req_addr  (rd_req_addr),
      .s_rd_req_len   (rd_req_len),
      .s_rd_req_tag   (rd_req_tag),
      .m_rd_valid     (rd_valid),
      .m_rd_data      (rd_data),
      .m_rd_tag       (rd_tag),
      .m_rd_last      (rd_last),
      .m_rd_err       (rd_err),
      .m_rd_beat_err  (rd_beat_err),
      .s_wr_req_valid (wr_req_valid),
      .s_wr_req_ready (wr_req_ready),
      .s_wr_req_addr  (wr_req_addr),
      .s_wr_req_len   (wr_req_len),
      .s_wr_req_src   (wr_req_src),
      .s_wr_req_data  (wr_req_data),
      .s_wr_req_ring  (wr_req_ring),
      .s_wr_req_handle(wr_req_handle),
      .s_wr_req_release(wr_req_release),
      .s_wr_req_tag   (wr_req_tag),
      .m_wr_next_seq  (wr_next_seq),
      .m_wr_done_seq  (wr_done_seq),
      .m_wr_err_valid (wr_err_valid),
      .m_wr_err_seq   (wr_err_seq),
      .m_wr_err_tag   (wr_err_tag),
      .s_wr_err_ready (wr_err_ready),
      .m_ring_rd_valid(ring_rd_valid),
      .m_ring_rd_addr (ring_rd_addr),
      .s_ring_rd_data (ring_rd_data),
      .m_rel_valid    (rel_valid[REL_DMA]),
      .m_rel_ready    (rel_ready[REL_DMA]),
      .m_rel_handle   (rel_handle[REL_DMA*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (dma_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (dma_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (dma_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (dma_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (dma_rready)
  );

  // Receive parser
  bsr_rx_parse u_rx_parse (
      .clk                (clk),
      .rst                (rst_unit_reg[RST_PARSE]),
      .rst_mac            (rst),
      .s_axis_rx_tdata    (s_axis_rx_tdata),
      .s_axis_rx_tkeep    (s_axis_rx_tkeep),
      .s_axis_rx_tlast    (s_axis_rx_tlast),
      .s_axis_rx_tuser    (s_axis_rx_tuser),
      .s_axis_rx_tvalid   (s_axis_rx_tvalid),
      .s_axis_rx_tready   (s_axis_rx_tready),
      .m_net_valid        (net_valid),
      .m_net_ready        (net_ready),
      .m_net_data         (net_data),
      .s_rel_valid        (rel_valid),
      .s_rel_handle       (rel_handle),
      .s_rel_ready        (rel_ready),
      .s_ring_rd_valid    (ring_rd_valid),
      .s_ring_rd_addr     (ring_rd_addr),
      .m_ring_rd_data     (ring_rd_data),
      .cfg_fwrx_base      (cfg_fwrx_base),
      .cfg_fwrx_log       (cfg_fwrx_log[3:0]),
      .cfg_fwrx_cons      (cfg_fwrx_cons),
      .fwrx_prod          (fwrx_prod),
      .m_fw_wr_req_valid  (wr_req_valid[WR_FWRX]),
      .m_fw_wr_req_ready  (wr_req_ready[WR_FWRX]),
      .m_fw_wr_req_addr   (wr_req_addr[WR_FWRX*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_fw_wr_req_len    (wr_req_len[WR_FWRX*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_fw_wr_req_src    (wr_req_src[WR_FWRX]),
      .m_fw_wr_req_data   (wr_req_data[WR_FWRX*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_fw_wr_req_ring   (wr_req_ring[WR_FWRX*`BSR_BUF_AW+:`BSR_BUF_AW]),
      .m_fw_wr_req_handle (wr_req_handle[WR_FWRX*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_fw_wr_req_release(wr_req_release[WR_FWRX]),
      .m_fw_wr_req_tag    (wr_req_tag[WR_FWRX*8+:8]),
      .s_wr_next_seq      (wr_next_seq),
      .s_wr_done_seq      (wr_done_seq),
      .s_fw_wr_err_valid  (wr_err_valid[WR_FWRX]),
      .s_fw_wr_err_ready  (wr_err_ready[WR_FWRX]),
      .stat_rx_frames     (stat_rx_frames),
      .stat_rx_bad_fcs    (stat_rx_bad_fcs),
      .stat_rx_bad_icrc   (stat_rx_bad_icrc),
      .stat_rx_no_room    (stat_rx_no_room),
      .stat_rx_fw         (stat_rx_fw),
      .stat_rx_runt       (stat_rx_runt)
  );

  // Context cache
  bsr_qpc #(
      .XRESERVE (8),
      .LOCALS   (NLOCAL),
      .RELEASERS(NPIN)
  ) u_qpc (
      .clk               (clk),
      .rst               (rst_unit_reg[RST_QPC]),
      .cfg_ctx_base      (cfg_ctx_base),
      .s_net_valid       (net_valid),
      .s_net_ready       (net_ready),
      .s_net_data        (net_data),
      .s_local_valid     (local_valid),
      .s_local_ready     (local_ready),
      .s_local_commit    (local_commit),
      .s_local_data      (local_data),
      .s_cmd_valid       (qpc_cmd_valid),
      .s_cmd_ready       (qpc_cmd_ready),
      .s_cmd_op          (qpc_cmd_op),
      .s_cmd_qpn         (qpc_cmd_qpn),
      .s_cmd_arg         (qpc_cmd_arg),
      .m_cmd_done_valid  (qpc_cmd_done_valid),
      .m_cmd_done_err    (qpc_cmd_done_err),
      .s_xwait_open_valid(xwait_open_valid),
      .s_xwait_open_ready(xwait_open_ready),
      .s_xwait_open_qpn  (xwait_open_qpn),
      .s_xwait_open_slot (xwait_open_slot),
      .s_xwait_close_valid(xwait_close_valid),
      .s_xwait_close_qpn (xwait_close_qpn),
      .m_txreq_valid     (txreq_valid),
      .m_txreq_ready     (txreq_ready),
      .m_txreq_data      (txreq_data),
      .m_rxreq_valid     (rxreq_valid),
      .m_rxreq_ready     (rxreq_ready),
      .m_rxreq_data      (rxreq_data),
      .m_comp_valid      (comp_valid),
      .m_comp_ready      (comp_ready),
      .m_comp_data       (comp_data),
      .m_cc_valid        (cc_valid),
      .m_cc_ready        (cc_ready),
      .m_cc_data         (cc_data),
      .m_cqreq_valid     (cqreq_valid),
      .m_cqreq_ready     (cqreq_ready),
      .m_cqreq_data      (cqreq_data),
      .m_rel_valid       (rel_valid[REL_QPC]),
      .m_rel_ready       (rel_ready[REL_QPC]),
      .m_rel_handle      (rel_handle[REL_QPC*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_back_valid      (grant_back_valid),
      .m_back_ready      (grant_back_ready),
      .m_back_qpn        (grant_back_qpn),
      .s_pin_valid       (pin_valid),
      .s_pin_ready       (pin_ready),
      .s_pin_slot        (pin_slot),
      .m_fill_valid      (fill_valid),
      .m_fill_slot       (fill_slot),
      .m_fill_qpn        (fill_qpn),
      .m_fill_data       (fill_data),
      .s_fill_ready      (fill_ready),
      .m_wb_valid        (wb_valid),
      .m_wb_slot         (wb_slot),
      .s_wb_ready        (wb_ready),
      .s_wb_data_tx      (wb_data_tx),
      .s_wb_data_comp    (wb_data_comp),
      .s_wb_data_rx      (wb_data_rx),
      .s_wb_data_rsp     (wb_data_rsp),
      .s_wb_data_cc      (wb_data_cc),
      .m_rd_req_valid    (rd_req_valid[RD_FILL]),
      .m_rd_req_ready    (rd_req_ready[RD_FILL]),
      .m_rd_req_addr     (rd_req_addr[RD_FILL*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_rd_req_len      (rd_req_len[RD_FILL*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_rd_req_tag      (rd_req_tag[RD_FILL*8+:8]),
      .s_rd_valid        (rd_valid[RD_FILL]),
      .s_rd_data         (rd_data),
      .s_rd_tag          (rd_tag),
      .s_rd_last         (rd_last),
      .s_rd_err          (rd_err),
      .m_wr_req_valid    (wr_req_valid[WR_WB]),
      .m_wr_req_ready    (wr_req_ready[WR_WB]),
      .m_wr_req_addr     (wr_req_addr[WR_WB*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wr_req_len      (wr_req_len[WR_WB*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wr_req_src      (wr_req_src[WR_WB]),
      .m_wr_req_data     (wr_req_data[WR_WB*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_wr_req_ring     (wr_req_ring[WR_WB*`BSR_BUF_AW+:`BSR_BUF_AW]),
      .m_wr_req_handle   (wr_req_handle[WR_WB*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_wr_req_release  (wr_req_release[WR_WB]),
      .m_wr_req_tag      (wr_req_tag[WR_WB*8+:8]),
      .s_wr_next_seq     (wr_next_seq),
      .s_wr_done_seq     (wr_done_seq),
      .s_wr_err_valid    (wr_err_valid[WR_WB]),
      .s_wr_err_seq      (wr_err_seq),
      .s_wr_err_tag      (wr_err_tag),
      .s_wr_err_ready    (wr_err_ready[WR_WB]),
      .m_event_valid     (event_valid),
      .m_event_ready     (event_ready),
      .m_event_qpn       (event_qpn),
      .stat_miss         (stat_miss),
      .stat_evict        (stat_evict),
      .stat_refused      (stat_refused),
      .m_wait_free       (wait_free),
      .stat_drop         (stat_drop)
  );

  // Scheduler
  bsr_sched #(
      .GRANTS(SCHED_GRANTS)
  ) u_sched (
      .clk           (clk),
      .rst           (rst_unit_reg[RST_SCHED]),
      .tick_now      (tick_now),
      .s_db_valid    (db_sq_valid),
      .s_db_ready    (db_sq_ready),
      .s_db_data     (db_sq_data),
      .s_sess_valid  (sess_valid),
      .s_sess_ready  (sess_ready),
      .s_sess_qpn    (sess_qpn),
      .s_sess_status (sess_status),
      .s_sess_resume (sess_resume),
      .s_sess_paced  (sess_paced),
      .s_back_valid  (grant_back_valid),
      .s_back_ready  (grant_back_ready),
      .s_back_qpn    (grant_back_qpn),
      .cfg_quantum   (cfg_quantum),
      .m_local_valid (sched_local_valid),
      .m_local_ready (sched_local_ready),
      .m_local_data  (local_data[LOC_SCHED*`BSR_LI_W+:`BSR_LI_W])
  );

  // Requester transmit
  bsr_req_tx #(
      .NUM_SESS(TX_SESSIONS)
  ) u_req_tx (
      .clk               (clk),
      .rst               (rst_unit_reg[RST_REQ_TX]),
      .s_txreq_valid     (txreq_valid),
      .s_txreq_ready     (txreq_ready),
      .s_txreq_data      (txreq_data),
      .s_fill_valid      (fill_valid),
      .s_fill_ready      (fill_ready[OWN_TX]),
      .s_fill_slot       (fill_slot),
      .s_fill_data       (fill_data),
      .s_wb_valid        (wb_valid),
      .s_wb_ready        (wb_ready[OWN_TX]),
      .s_wb_slot         (wb_slot),
      .s_wb_data         (wb_data_tx),
      .m_pin_valid       (pin_valid[PIN_TX]),
      .m_pin_ready       (pin_ready[PIN_TX]),
      .m_pin_slot        (pin_slot[PIN_TX*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_range_valid     (range_valid),
      .m_range_ready     (range_ready),
      .m_range_data      (range_data),
      .m_sess_valid      (sess_valid),
      .m_sess_ready      (sess_ready),
      .m_sess_qpn        (sess_qpn),
      .m_sess_status     (sess_status),
      .m_sess_resume     (sess_resume),
      .m_sess_paced      (sess_paced),
      .cfg_pace_en       (pace_en),
      .m_rate_valid      (rate_valid),
      .m_rate_ready      (rate_ready),
      .m_rate_slot       (rate_slot),
      .m_rate_bytes      (rate_bytes),
      .s_rate_limit_valid(rate_limit_valid),
      .s_rate_limited    (rate_limited),
      .s_rate_valid      (rate_result_valid),
      .s_rate_wait       (rate_result_wait),
      .s_rate_resume     (rate_result_resume),
      .m_ap_valid        (ap_valid),
      .m_ap_ready        (ap_ready),
      .m_ap_data         (ap_data),
      .s_rec_free_valid  (rec_free_valid),
      .cfg_rec_cap       (cfg_rec_cap),
      .m_wqe_rd_req_valid(rd_req_valid[RD_WQE]),
      .m_wqe_rd_req_ready(rd_req_ready[RD_WQE]),
      .m_wqe_rd_req_addr (rd_req_addr[RD_WQE*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wqe_rd_req_len  (rd_req_len[RD_WQE*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wqe_rd_req_tag  (rd_req_tag[RD_WQE*8+:8]),
      .m_pay_rd_req_valid(rd_req_valid[RD_PAY]),
      .m_pay_rd_req_ready(rd_req_ready[RD_PAY]),
      .m_pay_rd_req_addr (rd_req_addr[RD_PAY*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_pay_rd_req_len  (rd_req_len[RD_PAY*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_pay_rd_req_tag  (rd_req_tag[RD_PAY*8+:8]),
      .s_wqe_rd_valid    (rd_valid[RD_WQE]),
      .s_pay_rd_valid    (rd_valid[RD_PAY]),
      .s_rd_data         (rd_data),
      .s_rd_tag          (rd_tag),
      .s_rd_last         (rd_last),
      .s_rd_err          (rd_err),
      .m_mchk_valid      (txchk_valid),
      .m_mchk_ready      (txchk_ready),
      .m_mchk_key        (txchk_key),
      .m_mchk_pd         (txchk_pd),
      .m_mchk_access     (txchk_access),
      .m_mchk_va         (txchk_va),
      .m_mchk_len        (txchk_len),
      .m_mchk_qpn        (txchk_qpn),
      .m_mchk_tag        (txchk_tag),
      .s_mres_valid      (mres_valid[0] && !mres_tag[`BSR_MCHK_TAG_RSP]),
      .s_mres_ready      (txres_ready),
      .s_mres_status     (mres_status[0+:`BSR_MCHK_W]),
      .s_mres_iova       (mres_iova[0+:`BSR_ADDR_W]),
      .s_mres_page_left  (mres_page_left[0+:22]),
      .s_mres_qpn        (mres_qpn[0+:`BSR_QPN_W]),
      .s_mres_tag        (mres_tag[0+:8]),
      .m_td_valid        (req_td_valid),
      .m_td_ready        (req_td_ready),
      .m_td_data         (req_td_data),
      .m_txerr_valid     (req_txerr_valid),
      .m_txerr_ready     (req_txerr_ready),
      .m_txerr_slot      (req_txerr_slot),
      .m_txerr_qpn       (req_txerr_qpn),
      .m_txerr_psn       (req_txerr_psn),
      .s_td_done         (req_td_done),
      .s_txbuf_rd_valid  (req_txbuf_rd_valid),
      .s_txbuf_rd_addr   (req_txbuf_rd_addr),
      .s_txbuf_rd_data   (req_txbuf_rd_data),
      .stat_tx_req       (stat_req_tx_offered)
  );

  // Memory protection
  bsr_mpt u_mpt (
      .clk             (clk),
      .rst             (rst_unit_reg[RST_MPT]),
      .s_tw_valid      (tw_mpt_valid),
      .s_tw_ready      (tw_mpt_ready),
      .s_tw_data       (tw_mpt_data),
      .s_mchk_valid    (mchk_valid),
      .s_mchk_ready    (mchk_ready),
      .s_mchk_key      (mchk_key),
      .s_mchk_pd       (mchk_pd),
      .s_mchk_access   (mchk_access),
      .s_mchk_va       (mchk_va),
      .s_mchk_len      (mchk_len),
      .s_mchk_qpn      (mchk_qpn),
      .s_mchk_tag      (mchk_tag),
      .m_mres_valid    (mres_valid),
      .m_mres_ready    (mres_ready),
      .m_mres_status   (mres_status),
      .m_mres_iova     (mres_iova),
      .m_mres_page_left(mres_page_left),
      .m_mres_qpn      (mres_qpn),
      .m_mres_tag      (mres_tag),
      .m_rd_req_valid  (rd_req_valid[RD_PAGE]),
      .m_rd_req_ready  (rd_req_ready[RD_PAGE]),
      .m_rd_req_addr   (rd_req_addr[RD_PAGE*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_rd_req_len    (rd_req_len[RD_PAGE*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_rd_req_tag    (rd_req_tag[RD_PAGE*8+:8]),
      .s_rd_valid      (rd_valid[RD_PAGE]),
      .s_rd_data       (rd_data),
      .s_rd_tag        (rd_tag),
      .s_rd_last       (rd_last),
      .s_rd_err        (rd_err),
      .s_keyinv_valid  (keyinv_valid),
      .s_keyinv_ready  (keyinv_ready),
      .s_keyinv_key    (keyinv_key),
      .m_keyinv_done   (keyinv_done),
      .s_wr_next_seq   (wr_next_seq),
      .s_wr_done_seq   (wr_done_seq)
  );

  // Transmit encapsulation
  bsr_tx_encap u_tx_encap (
      .clk                 (clk),
      .rst                 (rst_unit_reg[RST_ENCAP]),
      .s_fill_valid        (fill_valid),
      .s_fill_ready        (fill_ready[OWN_AV]),
      .s_fill_slot         (fill_slot),
      .s_fill_data         (fill_data),
      .s_fill_qpn          (fill_qpn),
      .cfg_entropy_seed    (cfg_entropy_seed),
      .s_req_td_valid      (req_td_valid),
      .s_req_td_ready      (req_td_ready),
      .s_req_td_data       (req_td_data),
      .m_req_txbuf_rd_valid(req_txbuf_rd_valid),
      .m_req_txbuf_rd_addr (req_txbuf_rd_addr),
      .s_req_txbuf_rd_data (req_txbuf_rd_data),
      .m_req_td_done       (req_td_done),
      .s_rsp_td_valid      (rsp_td_valid),
      .s_rsp_td_ready      (rsp_td_ready),
      .s_rsp_td_data       (rsp_td_data),
      .m_rsp_txbuf_rd_valid(rsp_txbuf_rd_valid),
      .m_rsp_txbuf_rd_addr (rsp_txbuf_rd_addr),
      .s_rsp_txbuf_rd_data (rsp_txbuf_rd_data),
      .m_rsp_td_done       (rsp_td_done),
      .s_cnp_td_valid      (cnp_td_valid),
      .s_cnp_td_ready      (cnp_td_ready),
      .s_cnp_td_data       (cnp_td_data),
      .cfg_fwtx_base       (cfg_fwtx_base),
      .cfg_fwtx_log        (cfg_fwtx_log[3:0]),
      .cfg_fwtx_prod       (cfg_fwtx_prod),
      .fwtx_cons           (fwtx_cons),
      .m_fw_rd_req_valid   (rd_req_valid[RD_FWTX]),
      .m_fw_rd_req_ready   (rd_req_ready[RD_FWTX]),
      .m_fw_rd_req_addr    (rd_req_addr[RD_FWTX*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_fw_rd_req_len     (rd_req_len[RD_FWTX*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_fw_rd_req_tag     (rd_req_tag[RD_FWTX*8+:8]),
      .s_fw_rd_valid       (rd_valid[RD_FWTX]),
      .s_fw_rd_data        (rd_data),
      .s_fw_rd_tag         (rd_tag),
      .s_fw_rd_last        (rd_last),
      .s_fw_rd_err         (rd_err),
      .m_pin_valid         (pin_valid[PIN_ENCAP]),
      .m_pin_ready         (pin_ready[PIN_ENCAP]),
      .m_pin_slot          (pin_slot[PIN_ENCAP*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_axis_tx_tdata     (m_axis_tx_tdata),
      .m_axis_tx_tkeep     (m_axis_tx_tkeep),
      .m_axis_tx_tlast     (m_axis_tx_tlast),
      .m_axis_tx_tvalid    (encap_tvalid),
      .m_axis_tx_tready    (m_axis_tx_tready),
      .stat_tx_frames      (stat_tx_frames),
      .stat_tx_req         (stat_tx_req),
      .stat_tx_rsp         (stat_tx_rsp),
      .stat_tx_fw          (stat_tx_fw),
      .stat_cnp_tx         (stat_cnp_tx)
  );

  // Responder receive
  bsr_resp_rx u_resp_rx (
      .clk                (clk),
      .rst                (rst_unit_reg[RST_RESP_RX]),
      .s_rxreq_valid      (rxreq_valid),
      .s_rxreq_ready      (rxreq_ready),
      .s_rxreq_data       (rxreq_data),
      .s_fill_valid       (fill_valid),
      .s_fill_ready       (fill_ready[OWN_RX]),
      .s_fill_slot        (fill_slot),
      .s_fill_data        (fill_data),
      .s_wb_valid         (wb_valid),
      .s_wb_ready         (wb_ready[OWN_RX]),
      .s_wb_slot          (wb_slot),
      .s_wb_data          (wb_data_rx),
      .s_db_srq_valid     (db_srq_valid),
      .s_db_srq_ready     (db_srq_ready),
      .s_db_srq_data      (db_srq_data),
      .s_tw_srq_valid     (tw_srq_valid),
      .s_tw_srq_ready     (tw_srq_ready),
      .s_tw_srq_data      (tw_srq_data),
      .m_rd_req_valid     (rd_req_valid[RD_RWQE]),
      .m_rd_req_ready     (rd_req_ready[RD_RWQE]),
      .m_rd_req_addr      (rd_req_addr[RD_RWQE*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_rd_req_len       (rd_req_len[RD_RWQE*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_rd_req_tag       (rd_req_tag[RD_RWQE*8+:8]),
      .s_rd_valid         (rd_valid[RD_RWQE]),
      .s_rd_data          (rd_data),
      .s_rd_tag           (rd_tag),
      .s_rd_last          (rd_last),
      .s_rd_err           (rd_beat_err),
      .m_wr_req_valid     (wr_req_valid[WR_PLACE]),
      .m_wr_req_ready     (wr_req_ready[WR_PLACE]),
      .m_wr_req_addr      (wr_req_addr[WR_PLACE*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wr_req_len       (wr_req_len[WR_PLACE*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wr_req_src       (wr_req_src[WR_PLACE]),
      .m_wr_req_data      (wr_req_data[WR_PLACE*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_wr_req_ring      (wr_req_ring[WR_PLACE*`BSR_BUF_AW+:`BSR_BUF_AW]),
      .m_wr_req_handle    (wr_req_handle[WR_PLACE*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_wr_req_release   (wr_req_release[WR_PLACE]),
      .m_wr_req_tag       (wr_req_tag[WR_PLACE*8+:8]),
      .s_wr_next_seq      (wr_next_seq),
      .m_mchk_valid       (rx_mchk_valid),
      .m_mchk_ready       (rx_mchk_ready),
      .m_mchk_key         (rx_mchk_key),
      .m_mchk_pd          (rx_mchk_pd),
      .m_mchk_access      (rx_mchk_access),
      .m_mchk_va          (rx_mchk_va),
      .m_mchk_len         (rx_mchk_len),
      .m_mchk_qpn         (rx_mchk_qpn),
      .m_mchk_tag         (rx_mchk_tag),
      .s_mres_valid       (rx_mres_valid),
      .s_mres_ready       (rx_mres_ready),
      .s_mres_status      (mres_status[`BSR_MCHK_W+:`BSR_MCHK_W]),
      .s_mres_iova        (mres_iova[`BSR_ADDR_W+:`BSR_ADDR_W]),
      .s_mres_page_left   (mres_page_left[22+:22]),
      .s_mres_qpn         (mres_qpn[`BSR_QPN_W+:`BSR_QPN_W]),
      .s_mres_tag         (mres_tag[8+:8]),
      .m_cr_valid         (cr_valid[1]),
      .m_cr_ready         (cr_ready[1]),
      .m_cr_data          (cr_data[`BSR_CR_W+:`BSR_CR_W]),
      .m_rel_valid        (rel_valid[REL_RESP]),
      .m_rel_ready        (rel_ready[REL_RESP]),
      .m_rel_handle       (rel_handle[REL_RESP*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_pin_valid        (pin_valid[PIN_RESP]),
      .m_pin_ready        (pin_ready[PIN_RESP]),
      .m_pin_slot         (pin_slot[PIN_RESP*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_xwait_open_valid (xwait_open_valid),
      .m_xwait_open_ready (xwait_open_ready),
      .m_xwait_open_qpn   (xwait_open_qpn),
      .m_xwait_open_slot  (xwait_open_slot),
      .m_xwait_close_valid(xwait_close_valid),
      .m_xwait_close_qpn  (xwait_close_qpn),
      .m_rsp_valid        (rsp_valid),
      .m_rsp_ready        (rsp_ready),
      .m_rsp_kind         (rsp_kind),
      .m_rsp_slot         (rsp_slot),
      .m_rsp_qpn          (rsp_qpn),
      .m_rsp_pin          (rsp_pin),
      .m_rsp_psn          (rsp_psn),
      .m_rsp_msn          (rsp_msn),
      .m_rsp_syn          (rsp_syn),
      .m_rsp_ack_now      (rsp_ack_now),
      .m_rsp_wait_seq     (rsp_wait_seq),
      .m_rsp_opcode       (rsp_opcode),
      .m_rsp_va           (rsp_va),
      .m_rsp_rkey         (rsp_rkey),
      .m_rsp_len          (rsp_len),
      .m_rsp_swap         (rsp_swap),
      .m_rsp_cmp          (rsp_cmp),
      .m_wnote_valid      (wnote_valid),
      .m_wnote_seq        (wnote_seq),
      .m_wnote_slot       (wnote_slot),
      .m_wnote_psn        (wnote_psn),
      .m_wnote_msn        (wnote_msn),
      .m_srq_limit_valid  (srq_limit_valid),
      .m_srq_limit_ready  (srq_limit_ready),
      .m_srq_limit_srqn   (srq_limit_srqn),
      .stat_dup           (stat_dup),
      .stat_oos           (stat_oos)
  );

  // Responder responses
  bsr_resp_rd u_resp_rd (
      .clk             (clk),
      .rst             (rst_unit_reg[RST_RESP_RD]),
      .cfg_ack_coalesce(cfg_ack_coalesce),
      .cfg_resp_base   (cfg_resp_base),
      .s_rsp_valid     (rsp_valid),
      .s_rsp_ready     (rsp_ready),
      .s_rsp_kind      (rsp_kind),
      .s_rsp_slot      (rsp_slot),
      .s_rsp_qpn       (rsp_qpn),
      .s_rsp_pin       (rsp_pin),
      .s_rsp_psn       (rsp_psn),
      .s_rsp_msn       (rsp_msn),
      .s_rsp_syn       (rsp_syn),
      .s_rsp_ack_now   (rsp_ack_now),
      .s_rsp_wait_seq  (rsp_wait_seq),
      .s_rsp_opcode    (rsp_opcode),
      .s_rsp_va        (rsp_va),
      .s_rsp_rkey      (rsp_rkey),
      .s_rsp_len       (rsp_len),
      .s_rsp_swap      (rsp_swap),
      .s_rsp_cmp       (rsp_cmp),
      .s_wnote_valid   (wnote_valid),
      .s_wnote_seq     (wnote_seq),
      .s_wnote_slot    (wnote_slot),
      .s_wnote_psn     (wnote_psn),
      .s_wnote_msn     (wnote_msn),
      .s_wr_done_seq   (wr_done_seq),
      .s_wr_next_seq   (wr_next_seq),
      .s_wr_err_valid  (wr_err_valid[WR_PLACE] && perr_ready),
      .s_wr_err_ready  (wr_err_ready[WR_PLACE]),
      .s_wr_err_seq    (wr_err_seq),
      .s_wr_err_tag    (wr_err_tag),
      .m_perr_valid    (perr_valid),
      .m_perr_slot     (perr_slot),
      .m_perr_seq      (perr_seq),
      .s_fill_valid    (fill_valid),
      .s_fill_ready    (fill_ready[OWN_RSP]),
      .s_fill_slot     (fill_slot),
      .s_fill_data     (fill_data),
      .s_wb_valid      (wb_valid),
      .s_wb_ready      (wb_ready[OWN_RSP]),
      .s_wb_slot       (wb_slot),
      .s_wb_data       (wb_data_rsp),
      .m_mchk_valid    (rspchk_valid),
      .m_mchk_ready    (rspchk_ready),
      .m_mchk_key      (rspchk_key),
      .m_mchk_pd       (rspchk_pd),
      .m_mchk_access   (rspchk_access),
      .m_mchk_va       (rspchk_va),
      .m_mchk_len      (rspchk_len),
      .m_mchk_qpn      (rspchk_qpn),
      .m_mchk_tag      (rspchk_tag),
      .s_mres_valid    (mres_valid[0] && mres_tag[`BSR_MCHK_TAG_RSP]),
      .s_mres_ready    (rspres_ready),
      .s_mres_status   (mres_status[0+:`BSR_MCHK_W]),
      .s_mres_iova     (mres_iova[0+:`BSR_ADDR_W]),
      .s_mres_page_left(mres_page_left[0+:22]),
      .s_mres_tag      (mres_tag[0+:8]),
      .m_pay_rd_req_valid(rd_req_valid[RD_RSP_PAY]),
      .m_pay_rd_req_ready(rd_req_ready[RD_RSP_PAY]),
      .m_pay_rd_req_addr (rd_req_addr[RD_RSP_PAY*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_pay_rd_req_len  (rd_req_len[RD_RSP_PAY*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_pay_rd_req_tag  (rd_req_tag[RD_RSP_PAY*8+:8]),
      .m_ring_rd_req_valid(rd_req_valid[RD_RSP_RING]),
      .m_ring_rd_req_ready(rd_req_ready[RD_RSP_RING]),
      .m_ring_rd_req_addr (rd_req_addr[RD_RSP_RING*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_ring_rd_req_len  (rd_req_len[RD_RSP_RING*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_ring_rd_req_tag  (rd_req_tag[RD_RSP_RING*8+:8]),
      .s_pay_rd_valid  (rd_valid[RD_RSP_PAY]),
      .s_ring_rd_valid (rd_valid[RD_RSP_RING]),
      .s_rd_data       (rd_data),
      .s_rd_tag        (rd_tag),
      .s_rd_last       (rd_last),
      .s_rd_err        (rd_err),
      .m_wr_req_valid  (wr_req_valid[WR_RSP_RING]),
      .m_wr_req_ready  (wr_req_ready[WR_RSP_RING]),
      .m_wr_req_addr   (wr_req_addr[WR_RSP_RING*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wr_req_len    (wr_req_len[WR_RSP_RING*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wr_req_data   (wr_req_data[WR_RSP_RING*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_wr_req_tag    (wr_req_tag[WR_RSP_RING*8+:8]),
      .s_ring_wr_err_valid(wr_err_valid[WR_RSP_RING]),
      .s_ring_wr_err_ready(wr_err_ready[WR_RSP_RING]),
      .s_ring_wr_err_seq  (wr_err_seq),
      .s_ring_wr_err_tag  (wr_err_tag),
      .m_td_valid      (rsp_td_valid),
      .m_td_ready      (rsp_td_ready),
      .m_td_data       (rsp_td_data),
      .s_txbuf_rd_valid(rsp_txbuf_rd_valid),
      .s_txbuf_rd_addr (rsp_txbuf_rd_addr),
      .m_txbuf_rd_data (rsp_txbuf_rd_data),
      .s_td_done       (rsp_td_done),
      .m_pin_valid     (pin_valid[PIN_RSP]),
      .m_pin_ready     (pin_ready[PIN_RSP]),
      .m_pin_slot      (pin_slot[PIN_RSP*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_qperr_valid   (rsp_qperr_valid),
      .m_qperr_ready   (rsp_qperr_ready),
      .m_qperr_qpn     (rsp_qperr_qpn),
      .stat_nak_seq    (stat_nak_seq),
      .stat_rnr        (stat_rnr_tx),
      .stat_nak_err    (stat_nak_err)
  );

  // Receive translation port, shared by responder and read placement. Read
  // placement marks its checks with tag 8'h80, a phase and part pair that
  // responder placement never issues, so results are routed by tag.
  localparam [7:0] MCHK_TAG_COMP = 8'h80;
  wire mres_to_comp = mres_tag[15:14] == MCHK_TAG_COMP[7:6];

  bsr_chk_mux u_mchk_mux (
      .clk       (clk),
      .rst       (rst_unit_reg[RST_MPT]),
      .s_a_valid (rx_mchk_valid),
      .s_a_ready (rx_mchk_ready),
      .s_a_key   (rx_mchk_key),
      .s_a_pd    (rx_mchk_pd),
      .s_a_access(rx_mchk_access),
      .s_a_va    (rx_mchk_va),
      .s_a_len   (rx_mchk_len),
      .s_a_qpn   (rx_mchk_qpn),
      .s_a_tag   (rx_mchk_tag),
      .s_b_valid (comp_mchk_valid),
      .s_b_ready (comp_mchk_ready),
      .s_b_key   (comp_mchk_key),
      .s_b_pd    (comp_mchk_pd),
      .s_b_access(comp_mchk_access),
      .s_b_va    (comp_mchk_va),
      .s_b_len   (comp_mchk_len),
      .s_b_qpn   (comp_mchk_qpn),
      .s_b_tag   (MCHK_TAG_COMP),
      .m_valid   (mchk_valid[1]),
      .m_ready   (mchk_ready[1]),
      .m_key     (mchk_key[`BSR_KEY_W+:`BSR_KEY_W]),
      .m_pd      (mchk_pd[`BSR_PD_W+:`BSR_PD_W]),
      .m_access  (mchk_access[`BSR_ACC_W+:`BSR_ACC_W]),
      .m_va      (mchk_va[`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_len     (mchk_len[`BSR_LEN_W+:`BSR_LEN_W]),
      .m_qpn     (mchk_qpn[`BSR_QPN_W+:`BSR_QPN_W]),
      .m_tag     (mchk_tag[8+:8])
  );

  assign rx_mres_valid = mres_valid[1] && !mres_to_comp;
  assign comp_mres_valid = mres_valid[1] && mres_to_comp;
  assign mres_ready[1] = mres_to_comp ? comp_mres_ready : rx_mres_ready;

  // Requester completion
  bsr_req_comp u_req_comp (
      .clk             (clk),
      .rst             (rst_unit_reg[RST_REQ_COMP]),
      .s_fill_valid    (fill_valid),
      .s_fill_ready    (fill_ready[OWN_COMP]),
      .s_fill_slot     (fill_slot),
      .s_fill_data     (fill_data),
      .s_wb_valid      (wb_valid),
      .s_wb_ready      (wb_ready[OWN_COMP]),
      .s_wb_slot       (wb_slot),
      .s_wb_data       (wb_data_comp),
      .s_ap_valid      (ap_valid),
      .s_ap_ready      (ap_ready),
      .s_ap_data       (ap_data),
      .s_txerr_valid   (req_txerr_valid),
      .s_txerr_ready   (req_txerr_ready),
      .s_txerr_slot    (req_txerr_slot),
      .s_txerr_qpn     (req_txerr_qpn),
      .s_txerr_psn     (req_txerr_psn),
      .s_comp_valid    (comp_valid),
      .s_comp_ready    (comp_ready),
      .s_comp_data     (comp_data),
      .m_pin_valid     (pin_valid[PIN_COMP]),
      .m_pin_ready     (pin_ready[PIN_COMP]),
      .m_pin_slot      (pin_slot[PIN_COMP*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_rel_valid     (rel_valid[REL_COMP]),
      .m_rel_ready     (rel_ready[REL_COMP]),
      .m_rel_handle    (rel_handle[REL_COMP*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_cr_valid      (cr_valid[0]),
      .m_cr_ready      (cr_ready[0]),
      .m_cr_data       (cr_data[0+:`BSR_CR_W]),
      .m_local_valid   (local_valid[LOC_COMP]),
      .m_local_ready   (local_ready[LOC_COMP]),
      .m_local_data    (local_data[LOC_COMP*`BSR_LI_W+:`BSR_LI_W]),
      .m_local_commit  (local_commit[LOC_COMP]),
      .m_rec_free_valid(rec_free_valid),
      .m_tmr_valid     (tmr_valid),
      .m_tmr_ready     (tmr_ready),
      .m_tmr_kind      (tmr_kind),
      .m_tmr_qpn       (tmr_qpn),
      .m_tmr_code      (tmr_code),
      .m_tmr_gen       (tmr_gen),
      .m_flush_valid   (flush_valid),
      .m_flush_ready   (flush_ready),
      .m_flush_qpn     (flush_qpn),
      .m_flush_sq_idx  (flush_sq_idx),
      .m_qperr_valid   (comp_qperr_valid),
      .m_qperr_ready   (comp_qperr_ready),
      .m_qperr_qpn     (comp_qperr_qpn),
      .m_mchk_valid    (comp_mchk_valid),
      .m_mchk_ready    (comp_mchk_ready),
      .m_mchk_key      (comp_mchk_key),
      .m_mchk_pd       (comp_mchk_pd),
      .m_mchk_access   (comp_mchk_access),
      .m_mchk_va       (comp_mchk_va),
      .m_mchk_len      (comp_mchk_len),
      .m_mchk_qpn      (comp_mchk_qpn),
      .s_mres_valid    (comp_mres_valid),
      .s_mres_ready    (comp_mres_ready),
      .s_mres_status   (mres_status[`BSR_MCHK_W+:`BSR_MCHK_W]),
      .s_mres_iova     (mres_iova[`BSR_ADDR_W+:`BSR_ADDR_W]),
      .s_mres_page_left(mres_page_left[22+:22]),
      .m_wr_req_valid  (wr_req_valid[WR_RDPLACE]),
      .m_wr_req_ready  (wr_req_ready[WR_RDPLACE]),
      .m_wr_req_addr   (wr_req_addr[WR_RDPLACE*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wr_req_len    (wr_req_len[WR_RDPLACE*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wr_req_src    (wr_req_src[WR_RDPLACE]),
      .m_wr_req_data   (wr_req_data[WR_RDPLACE*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_wr_req_ring   (wr_req_ring[WR_RDPLACE*`BSR_BUF_AW+:`BSR_BUF_AW]),
      .m_wr_req_handle (wr_req_handle[WR_RDPLACE*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_wr_req_release(wr_req_release[WR_RDPLACE]),
      .s_wr_next_seq   (wr_next_seq),
      .s_wr_done_seq   (wr_done_seq),
      .s_wr_err_valid  (wr_err_valid[WR_RDPLACE]),
      .s_wr_err_ready  (wr_err_ready[WR_RDPLACE]),
      .s_wr_err_seq    (wr_err_seq),
      .stat_nak_rx     (stat_nak_rx),
      .stat_rnr_rx     (stat_rnr_rx),
      .stat_retransmit (stat_retransmit),
      .stat_timeout    (stat_timeout)
  );

  // Completion engine
  bsr_cq u_cq (
      .clk            (clk),
      .rst            (rst_unit_reg[RST_CQ]),
      .s_tw_valid     (tw_cq_valid),
      .s_tw_ready     (tw_cq_ready),
      .s_tw_data      (tw_cq_data),
      .s_db_valid     (db_cq_valid),
      .s_db_ready     (db_cq_ready),
      .s_db_data      (db_cq_data),
      .s_cr_valid     (cr_valid),
      .s_cr_ready     (cr_ready),
      .s_cr_data      (cr_data),
      .s_event_valid  (event_valid),
      .s_event_ready  (event_ready),
      .s_event_type   (`BSR_EQE_CTX_ERROR),
      .s_event_source ({8'd0, event_qpn}),
      .s_srq_limit_valid(srq_limit_valid),
      .s_srq_limit_ready(srq_limit_ready),
      .s_srq_limit_srqn (srq_limit_srqn),
      .s_qperr_valid  (any_qperr_valid),
      .s_qperr_ready  (any_qperr_ready),
      .s_qperr_qpn    (any_qperr_qpn),
      .m_qperr_valid  (qperr_valid),
      .m_qperr_ready  (qperr_ready),
      .m_qperr_qpn    (qperr_qpn),
      .s_flush_valid  (flush_valid),
      .s_flush_ready  (flush_ready),
      .s_flush_qpn    (flush_qpn),
      .s_flush_sq_idx (flush_sq_idx),
      .m_local_valid  (local_valid[LOC_CQ]),
      .m_local_ready  (local_ready[LOC_CQ]),
      .m_local_data   (local_data[LOC_CQ*`BSR_LI_W+:`BSR_LI_W]),
      .s_range_valid  (range_valid),
      .s_range_ready  (range_ready),
      .s_range_data   (range_data),
      .s_perr_valid   (perr_valid),
      .s_perr_ready   (perr_ready),
      .s_perr_slot    (perr_slot),
      .s_perr_seq     (perr_seq),
      .s_fill_valid   (fill_valid),
      .s_fill_slot    (fill_slot),
      .s_cqreq_valid  (cqreq_valid),
      .s_cqreq_ready  (cqreq_ready),
      .s_cqreq_data   (cqreq_data),
      .m_pin_valid    (pin_valid[PIN_CQ]),
      .m_pin_ready    (pin_ready[PIN_CQ]),
      .m_pin_slot     (pin_slot[PIN_CQ*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_rd_req_valid (rd_req_valid[RD_FLUSH]),
      .m_rd_req_ready (rd_req_ready[RD_FLUSH]),
      .m_rd_req_addr  (rd_req_addr[RD_FLUSH*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_rd_req_len   (rd_req_len[RD_FLUSH*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_rd_req_tag   (rd_req_tag[RD_FLUSH*8+:8]),
      .s_rd_valid     (rd_valid[RD_FLUSH]),
      .s_rd_data      (rd_data),
      .s_rd_tag       (rd_tag),
      .s_rd_last      (rd_last),
      .s_rd_err       (rd_beat_err),
      .m_wr_req_valid (wr_req_valid[WR_CQ]),
      .m_wr_req_ready (wr_req_ready[WR_CQ]),
      .m_wr_req_addr  (wr_req_addr[WR_CQ*`BSR_ADDR_W+:`BSR_ADDR_W]),
      .m_wr_req_len   (wr_req_len[WR_CQ*`BSR_PKTLEN_W+:`BSR_PKTLEN_W]),
      .m_wr_req_src   (wr_req_src[WR_CQ]),
      .m_wr_req_data  (wr_req_data[WR_CQ*`BSR_DATA_W+:`BSR_DATA_W]),
      .m_wr_req_ring  (wr_req_ring[WR_CQ*`BSR_BUF_AW+:`BSR_BUF_AW]),
      .m_wr_req_handle(wr_req_handle[WR_CQ*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .m_wr_req_release(wr_req_release[WR_CQ]),
      .m_wr_req_tag   (wr_req_tag[WR_CQ*8+:8]),
      .s_wr_next_seq  (wr_next_seq),
      .s_wr_done_seq  (wr_done_seq),
      .s_wr_err_valid (wr_err_valid[WR_CQ]),
      .s_wr_err_ready (wr_err_ready[WR_CQ]),
      .s_wr_err_seq   (wr_err_seq),
      .s_wr_err_tag   (wr_err_tag),
      .m_msix_rd_index(msix_rd_index),
      .s_msix_rd_data (msix_rd_data),
      .s_msix_mask    (msix_mask),
      .m_msix_pending (msix_pending),
      .stat_cqe       (stat_cqe),
      .stat_eqe       (stat_eqe),
      .stat_msix      (stat_msix),
      .stat_cqe_drop  (stat_cqe_drop),
      .stat_eqe_drop  (stat_eqe_drop)
  );

  // Congestion
  bsr_cc u_cc (
      .clk             (clk),
      .rst             (rst_unit_reg[RST_CC]),
      .tick            (tick),
      .tick_now        (tick_now),
      .cfg_cc_param    (cfg_cc_param),
      .s_rxmon_valid   (net_valid & net_ready),
      .s_rxmon_data    (net_data),
      .m_local_valid   (local_valid[LOC_CC]),
      .m_local_ready   (local_ready[LOC_CC]),
      .m_local_data    (local_data[LOC_CC*`BSR_LI_W+:`BSR_LI_W]),
      .s_cc_valid      (cc_valid),
      .s_cc_ready      (cc_ready),
      .s_cc_data       (cc_data),
      .s_fill_valid    (fill_valid),
      .s_fill_ready    (fill_ready[OWN_CC]),
      .s_fill_slot     (fill_slot),
      .s_fill_data     (fill_data),
      .s_wb_valid      (wb_valid),
      .s_wb_ready      (wb_ready[OWN_CC]),
      .s_wb_slot       (wb_slot),
      .s_wb_data       (wb_data_cc),
      .s_rq_valid      (rate_valid),
      .s_rq_ready      (rate_ready),
      .s_rq_slot       (rate_slot),
      .s_rq_bytes      (rate_bytes),
      .m_rq_limit_valid(rate_limit_valid),
      .m_rq_limited    (rate_limited),
      .m_rq_valid      (rate_result_valid),
      .m_rq_wait_ticks (rate_result_wait),
      .m_rq_rate       (),
      .m_rq_resume     (rate_result_resume),
      .m_cnp_td_valid  (cnp_td_valid),
      .m_cnp_td_ready  (cnp_td_ready),
      .m_cnp_td_data   (cnp_td_data),
      .m_pin_valid     (pin_valid[PIN_CC]),
      .m_pin_ready     (pin_ready[PIN_CC]),
      .m_pin_slot      (pin_slot[PIN_CC*`BSR_SLOT_W+:`BSR_SLOT_W]),
      .m_rel_valid     (rel_valid[REL_CC]),
      .m_rel_ready     (rel_ready[REL_CC]),
      .m_rel_handle    (rel_handle[REL_CC*`BSR_HANDLE_W+:`BSR_HANDLE_W]),
      .stat_cnp_tx_req (),
      .stat_cnp_rx     (stat_cnp_rx),
      .stat_ce_rx      (stat_ce_rx),
      .stat_ce_drop    (stat_ce_drop)
  );

  // Timer duration
  bsr_timer_code u_timer_code (
      .s_kind (tmr_kind),
      .s_code (tmr_code),
      .m_kind (tmr_arm_kind),
      .m_ticks(tmr_arm_ticks)
  );

  // Timer wheel
  bsr_timer u_timer (
      .clk          (clk),
      .rst          (rst_unit_reg[RST_TIMER]),
      .tick         (tick),
      .s_arm_valid  (tmr_valid),
      .s_arm_ready  (tmr_ready),
      .s_arm_qpn    (tmr_qpn),
      .s_arm_kind   (tmr_arm_kind),
      .s_arm_gen    (tmr_gen),
      .s_arm_ticks  (tmr_arm_ticks),
      .s_wait_free  (wait_free),
      .m_local_valid(local_valid[LOC_TIMER]),
      .m_local_ready(local_ready[LOC_TIMER]),
      .m_local_data (local_data[LOC_TIMER*`BSR_LI_W+:`BSR_LI_W]),
      .fire_valid   (),
      .fire_qpn     ()
  );

  // The address vector is never written back
  assign wb_ready[OWN_AV] = 1'b1;

  // Scheduler output held while the engine is disabled
  assign local_valid[LOC_SCHED] = sched_local_valid & cfg_enable;
  assign sched_local_ready = local_ready[LOC_SCHED] & cfg_enable;

  // Read-placement writes need no tag
  assign wr_req_tag[WR_RDPLACE*8+:8] = 8'd0;

  // Response-ring and atomic writes carry inline data
  assign wr_req_src[WR_RSP_RING] = 1'b0;
  assign wr_req_ring[WR_RSP_RING*`BSR_BUF_AW+:`BSR_BUF_AW] = {`BSR_BUF_AW{1'b0}};
  assign wr_req_handle[WR_RSP_RING*`BSR_HANDLE_W+:`BSR_HANDLE_W] = {`BSR_HANDLE_W{1'b0}};
  assign wr_req_release[WR_RSP_RING] = 1'b0;

  // Check port 0, shared by the requester and the responder
  bsr_chk_mux u_chk_mux (
      .clk       (clk),
      .rst       (rst_unit_reg[RST_MPT]),
      .s_a_valid (txchk_valid),
      .s_a_ready (txchk_ready),
      .s_a_key   (txchk_key),
      .s_a_pd    (txchk_pd),
      .s_a_access(txchk_access),
      .s_a_va    (txchk_va),
      .s_a_len   (txchk_len),
      .s_a_qpn   (txchk_qpn),
      .s_a_tag   (txchk_tag),
      .s_b_valid (rspchk_valid),
      .s_b_ready (rspchk_ready),
      .s_b_key   (rspchk_key),
      .s_b_pd    (rspchk_pd),
      .s_b_access(rspchk_access),
      .s_b_va    (rspchk_va),
      .s_b_len   (rspchk_len),
      .s_b_qpn   (rspchk_qpn),
      .s_b_tag   (rspchk_tag),
      .m_valid   (mchk_valid[0]),
      .m_ready   (mchk_ready[0]),
      .m_key     (mchk_key[0+:`BSR_KEY_W]),
      .m_pd      (mchk_pd[0+:`BSR_PD_W]),
      .m_access  (mchk_access[0+:`BSR_ACC_W]),
      .m_va      (mchk_va[0+:`BSR_ADDR_W]),
      .m_len     (mchk_len[0+:`BSR_LEN_W]),
      .m_qpn     (mchk_qpn[0+:`BSR_QPN_W]),
      .m_tag     (mchk_tag[0+:8])
  );
  assign mres_ready[0] = mres_tag[`BSR_MCHK_TAG_RSP] ? rspres_ready : txres_ready;

  // QP errors of requester completion go first
  assign any_qperr_valid = comp_qperr_valid || rsp_qperr_valid;
  assign any_qperr_qpn = comp_qperr_valid ? comp_qperr_qpn : rsp_qperr_qpn;
  assign comp_qperr_ready = any_qperr_ready;
  assign rsp_qperr_ready = any_qperr_ready && !comp_qperr_valid;

  assign cr_valid[2] = 1'b0;
  assign cr_data[2*`BSR_CR_W+:`BSR_CR_W] = {`BSR_CR_W{1'b0}};




  // Statistics
  // merge read and write errors into one pulse a cycle
  localparam DMA_OWED_W = 8;
  reg [DMA_OWED_W-1:0] dma_err_owed_reg;
  reg [3:0] dma_err_new;
  integer wr_index;
  always @(*) begin
    dma_err_new = {3'd0, (|rd_valid) && rd_last && rd_err};
    for (wr_index = 0; wr_index < NWR; wr_index = wr_index + 1) begin
      dma_err_new = dma_err_new + {3'd0, wr_err_valid[wr_index] && wr_err_ready[wr_index]};
    end
  end
  wire [DMA_OWED_W:0] dma_err_total = {1'b0, dma_err_owed_reg} +
      {{(DMA_OWED_W - 3) {1'b0}}, dma_err_new};
  wire dma_err_pulse = dma_err_total != {(DMA_OWED_W + 1) {1'b0}};
  wire [DMA_OWED_W:0] dma_err_left = dma_err_total - {{DMA_OWED_W{1'b0}}, dma_err_pulse};

  always @(posedge clk) begin
    if (rst_unit_reg[RST_CSR]) begin
      dma_err_owed_reg <= {DMA_OWED_W{1'b0}};
    end else if (dma_err_left[DMA_OWED_W]) begin
      dma_err_owed_reg <= {DMA_OWED_W{1'b1}};
    end else begin
      dma_err_owed_reg <= dma_err_left[DMA_OWED_W-1:0];
    end
  end

  assign stat_pulse[`BSR_STAT_RX_FRAMES] = stat_rx_frames;
  assign stat_pulse[`BSR_STAT_RX_BAD_FCS] = stat_rx_bad_fcs;
  assign stat_pulse[`BSR_STAT_RX_BAD_ICRC] = stat_rx_bad_icrc;
  assign stat_pulse[`BSR_STAT_RX_NO_ROOM] = stat_rx_no_room;
  assign stat_pulse[`BSR_STAT_RX_FW] = stat_rx_fw;
  assign stat_pulse[`BSR_STAT_RX_RUNT] = stat_rx_runt;
  assign stat_pulse[`BSR_STAT_TX_FRAMES] = stat_tx_frames;
  assign stat_pulse[`BSR_STAT_TX_REQ] = stat_tx_req;
  assign stat_pulse[`BSR_STAT_TX_RSP] = stat_tx_rsp;
  assign stat_pulse[`BSR_STAT_TX_FW] = stat_tx_fw;
  assign stat_pulse[`BSR_STAT_RX_REQ] = rxreq_valid & rxreq_ready & rxreq_data[`BSR_CI_NET];
  assign stat_pulse[`BSR_STAT_RX_RSP] = comp_valid & comp_ready & comp_data[`BSR_CI_NET];
  assign stat_pulse[`BSR_STAT_RX_DUP] = stat_dup;
  assign stat_pulse[`BSR_STAT_RX_OOS] = stat_oos;
  assign stat_pulse[`BSR_STAT_NAK_SEQ_TX] = stat_nak_seq;
  assign stat_pulse[`BSR_STAT_RNR_TX] = stat_rnr_tx;
  assign stat_pulse[`BSR_STAT_NAK_ERR_TX] = stat_nak_err;
  assign stat_pulse[`BSR_STAT_NAK_RX] = stat_nak_rx;
  assign stat_pulse[`BSR_STAT_RNR_RX] = stat_rnr_rx;
  assign stat_pulse[`BSR_STAT_RETRANSMIT] = stat_retransmit;
  assign stat_pulse[`BSR_STAT_TIMEOUT] = stat_timeout;
  assign stat_pulse[`BSR_STAT_CQE] = stat_cqe;
  assign stat_pulse[`BSR_STAT_EQE] = stat_eqe;
  assign stat_pulse[`BSR_STAT_MSIX] = stat_msix;
  assign stat_pulse[`BSR_STAT_CTX_MISS] = stat_miss;
  assign stat_pulse[`BSR_STAT_CTX_EVICT] = stat_evict;
  assign stat_pulse[`BSR_STAT_CNP_TX] = stat_cnp_tx;
  assign stat_pulse[`BSR_STAT_CNP_RX] = stat_cnp_rx;
  assign stat_pulse[`BSR_STAT_DMA_ERR] = dma_err_pulse;
  assign stat_pulse[`BSR_STAT_QP_ERR] = qperr_valid & qperr_ready;
  assign stat_pulse[`BSR_STAT_RX_DROP_QP] = stat_drop;
  assign stat_pulse[`BSR_STAT_WAIT_REFUSED] = stat_refused;
  assign stat_pulse[`BSR_STAT_RX_CE] = stat_ce_rx;
  assign stat_pulse[`BSR_STAT_CE_DROP] = stat_ce_drop;

  // Register the statistics pulses before the counters of the register
  // block, so that no unit's handshake or verdict logic runs on into them
  always @(posedge clk) begin
    if (rst_unit_reg[RST_CSR]) begin
      stat_inc_reg <= {`BSR_STAT_NUM{1'b0}};
    end else begin
      stat_inc_reg <= stat_pulse;
    end
  end

endmodule
