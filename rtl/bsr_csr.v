// Register block

`include "bsr_defs.vh"

module bsr_csr (
    input wire clk,
    input wire rst,

    // register port
    input wire [`BSR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [`BSR_AXI_PROT_W-1:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`BSR_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [`BSR_AXIL_STRB_W-1:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [`BSR_AXI_RESP_W-1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`BSR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [`BSR_AXI_PROT_W-1:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`BSR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [`BSR_AXI_RESP_W-1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    // doorbells
    output wire m_db_sq_valid,
    input wire m_db_sq_ready,
    output wire [`BSR_DB_W-1:0] m_db_sq_data,
    output wire m_db_rq_valid,
    input wire m_db_rq_ready,
    output wire [`BSR_LI_W-1:0] m_db_rq_data,
    output wire m_db_srq_valid,
    input wire m_db_srq_ready,
    output wire [`BSR_DB_W-1:0] m_db_srq_data,
    output wire m_db_cq_valid,
    input wire m_db_cq_ready,
    output wire [`BSR_DB_W-1:0] m_db_cq_data,

    // table writes
    output wire m_tw_mpt_valid,
    input wire m_tw_mpt_ready,
    output wire [`BSR_TW_W-1:0] m_tw_mpt_data,
    output wire m_tw_cq_valid,
    input wire m_tw_cq_ready,
    output wire [`BSR_TW_W-1:0] m_tw_cq_data,
    output wire m_tw_srq_valid,
    input wire m_tw_srq_ready,
    output wire [`BSR_TW_W-1:0] m_tw_srq_data,

    // QP commands and key invalidation
    output wire m_cmd_valid,
    input wire m_cmd_ready,
    output wire [`BSR_CMD_W-1:0] m_cmd_op,
    output wire [`BSR_QPN_W-1:0] m_cmd_qpn,
    output wire [`BSR_CMD_ARG_W-1:0] m_cmd_arg,
    input wire s_cmd_done_valid,
    input wire s_cmd_done_err,
    output wire m_keyinv_valid,
    input wire m_keyinv_ready,
    output wire [`BSR_KEY_W-1:0] m_keyinv_key,
    input wire s_keyinv_done,

    // configuration
    output wire cfg_enable,
    output wire [`BSR_ADDR_W-1:0] cfg_ctx_base,
    output wire [`BSR_ADDR_W-1:0] cfg_resp_base,
    output wire [`BSR_REC_CAP_W-1:0] cfg_rec_cap,
    output wire [`BSR_QUANTUM_W-1:0] cfg_quantum,
    output wire [`BSR_ACK_COALESCE_W-1:0] cfg_ack_coalesce,
    output wire [`BSR_ENTROPY_W-1:0] cfg_entropy_seed,
    output wire [`BSR_CC_PARAMS*`BSR_AXIL_DATA_W-1:0] cfg_cc_param,
    output wire [`BSR_ADDR_W-1:0] cfg_fwrx_base,
    output wire [`BSR_FWLOG_W-1:0] cfg_fwrx_log,
    output wire [`BSR_IDX_W-1:0] cfg_fwrx_cons,
    output wire [`BSR_ADDR_W-1:0] cfg_fwtx_base,
    output wire [`BSR_FWLOG_W-1:0] cfg_fwtx_log,
    output wire [`BSR_IDX_W-1:0] cfg_fwtx_prod,
    input wire [`BSR_IDX_W-1:0] fwrx_prod,
    input wire [`BSR_IDX_W-1:0] fwtx_cons,

    // MSI-X table read for the completion engine, masks and pending bits
    input wire [`BSR_VEC_W-1:0] s_msix_rd_index,
    output wire [`BSR_MSIX_ENTRY_W-1:0] m_msix_rd_data,
    output wire [`BSR_NUM_VEC-1:0] m_msix_mask,
    input wire [`BSR_NUM_VEC-1:0] msix_pending,

    // statistics events
    input wire [`BSR_STAT_NUM-1:0] stat_inc
);

  localparam STAT_IDX_W = $clog2(`BSR_STAT_NUM);
  localparam CC_WORDS = 16;
  localparam TBL_WORDS = 8;
  localparam [15:0] REC_CAP_RESET = 16'd64;
  localparam [23:0] QUANTUM_RESET = 24'd16384;
  localparam [7:0] ACK_COALESCE_RESET = 8'd4;
  localparam [15:0] TBL_DATA_BASE = `BSR_REG_TBL_DATA0;
  localparam [15:0] CC_BASE = `BSR_REG_CC_BASE;
  localparam [15:0] STAT_BASE = `BSR_REG_STAT_BASE;
  localparam [15:0] MSIX_BASE = `BSR_REG_MSIX_BASE;
  localparam [16:0] NUM_MR = `BSR_NUM_MR;
  localparam [16:0] NUM_CQ = `BSR_NUM_CQ;
  localparam [16:0] NUM_EQ = `BSR_NUM_EQ;
  localparam [16:0] NUM_SRQ = `BSR_NUM_SRQ;
  localparam [16:0] NUM_VEC = `BSR_NUM_VEC;

  integer i;

  // byte-strobe merge
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer b;
    begin
      merge = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        merge[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
      end
    end
  endfunction

  // write front end

  wire aw_s_ready;
  wire aw_valid;
  wire [13:0] aw_addr;
  wire w_s_ready;
  wire w_valid;
  wire [35:0] w_word;
  wire b_s_ready;
  wire b_valid;

  reg w1_valid_reg;
  reg [15:0] w1_addr_reg;
  reg [31:0] w1_data_reg;
  reg [3:0] w1_strb_reg;
  wire w1_fire;
  wire w1_free = !w1_valid_reg || w1_fire;
  wire w_join = aw_valid && w_valid && w1_free;

  // byte lanes within a register are ignored
  bsr_skid #(
      .WIDTH(14)
  ) u_aw_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(s_axil_awvalid && !rst),
      .s_ready(aw_s_ready),
      .s_data(s_axil_awaddr[15:2]),
      .m_valid(aw_valid),
      .m_ready(w_join),
      .m_data(aw_addr)
  );

  bsr_skid #(
      .WIDTH(36)
  ) u_w_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(s_axil_wvalid && !rst),
      .s_ready(w_s_ready),
      .s_data({s_axil_wstrb, s_axil_wdata}),
      .m_valid(w_valid),
      .m_ready(w_join),
      .m_data(w_word)
  );

  assign s_axil_awready = aw_s_ready && !rst;
  assign s_axil_wready  = w_s_ready && !rst;

  always @(posedge clk) begin
    if (rst) begin
      w1_valid_reg <= 1'b0;
    end else if (w1_free) begin
      w1_valid_reg <= w_join;
    end
  end

  // Decode the counter to clear as the address is taken, so that the clear
  // is not behind the register decode of w1_addr_reg.
  reg [`BSR_STAT_NUM-1:0] w1_stat_clear_reg;
  wire aw_in_stat = aw_addr[13:STAT_IDX_W] == STAT_BASE[15:STAT_IDX_W+2];

  always @(posedge clk) begin
    if (w_join) begin
      w1_addr_reg <= {aw_addr, 2'b00};
      w1_data_reg <= w_word[31:0];
      w1_strb_reg <= w_word[35:32];
      w1_stat_clear_reg <= aw_in_stat ?
          ({{(`BSR_STAT_NUM - 1) {1'b0}}, 1'b1} << aw_addr[STAT_IDX_W-1:0]) : {`BSR_STAT_NUM{1'b0}};
    end
  end

  // registers

  reg control_enable_reg;
  reg [63:0] ctx_base_reg;
  reg [63:0] resp_base_reg;
  reg [15:0] rec_cap_reg;
  reg [23:0] quantum_reg;
  reg [7:0] ack_coalesce_reg;
  reg [15:0] entropy_seed_reg;
  reg [15:0] cmd_qpn_reg;
  reg [31:0] cmd_arg_reg;
  reg [2:0] cmd_op_reg;
  reg cmd_busy_reg;
  reg cmd_done_reg;
  reg cmd_err_reg;
  reg cmd_valid_reg;
  reg keyinv_valid_reg;
  reg [2:0] tbl_select_reg;
  reg [15:0] tbl_index_reg;
  reg [31:0] tbl_data_reg[0:TBL_WORDS-1];
  reg [31:0] cc_param_reg[0:CC_WORDS-1];
  reg [63:0] fwrx_base_reg;
  reg [4:0] fwrx_log_reg;
  reg [15:0] fwrx_cons_reg;
  reg [63:0] fwtx_base_reg;
  reg [4:0] fwtx_log_reg;
  reg [15:0] fwtx_prod_reg;

  // flatten the table and CC words
  reg [32*TBL_WORDS-1:0] tbl_flat;

  always @(*) begin
    for (i = 0; i < TBL_WORDS; i = i + 1) begin
      tbl_flat[32*i+:32] = tbl_data_reg[i];
    end
  end

  genvar k;
  generate
    for (k = 0; k < CC_WORDS; k = k + 1) begin : g_cc
      assign cfg_cc_param[32*k+:32] = cc_param_reg[k];
    end
  endgenerate

  // stored value at the write address
  wire [31:0] w_stored;

  bsr_csr_stored #(
      .TBL_WORDS(TBL_WORDS),
      .CC_WORDS (CC_WORDS)
  ) u_w_stored (
      .addr(w1_addr_reg),
      .control_enable(control_enable_reg),
      .ctx_base(ctx_base_reg),
      .resp_base(resp_base_reg),
      .rec_cap(rec_cap_reg),
      .quantum(quantum_reg),
      .ack_coalesce(ack_coalesce_reg),
      .entropy_seed(entropy_seed_reg),
      .cmd_qpn(cmd_qpn_reg),
      .cmd_arg(cmd_arg_reg),
      .cmd_op(cmd_op_reg),
      .tbl_select(tbl_select_reg),
      .tbl_index(tbl_index_reg),
      .fwrx_base(fwrx_base_reg),
      .fwrx_log(fwrx_log_reg),
      .fwrx_cons(fwrx_cons_reg),
      .fwtx_base(fwtx_base_reg),
      .fwtx_log(fwtx_log_reg),
      .fwtx_prod(fwtx_prod_reg),
      .tbl_data(tbl_flat),
      .cc_param(cfg_cc_param),
      .value(w_stored)
  );

  // write decode

  wire [31:0] wdata = w1_data_reg;
  wire [2:0] new_op = wdata[2:0];
  wire in_tbl_data = w1_addr_reg[15:5] == TBL_DATA_BASE[15:5];
  wire in_cc = w1_addr_reg[15:6] == CC_BASE[15:6];
  wire in_stat = w1_addr_reg[15:STAT_IDX_W+2] == STAT_BASE[15:STAT_IDX_W+2] &&
      w1_addr_reg[STAT_IDX_W+1:2] < `BSR_STAT_NUM;
  wire in_msix = w1_addr_reg[15:10] == MSIX_BASE[15:10];
  wire [16:0] tbl_index_ext = {1'b0, tbl_index_reg};

  reg w_mapped;
  reg w_refused;
  reg want_sq;
  reg want_rq;
  reg want_srq;
  reg want_cq;
  reg want_mpt;
  reg want_tw_cq;
  reg want_tw_srq;
  reg want_msix_entry;
  reg cmd_start;
  reg keyinv_start;
  reg nop_start;

  always @(*) begin
    w_mapped = 1'b1;
    w_refused = 1'b0;
    want_sq = 1'b0;
    want_rq = 1'b0;
    want_srq = 1'b0;
    want_cq = 1'b0;
    want_mpt = 1'b0;
    want_tw_cq = 1'b0;
    want_tw_srq = 1'b0;
    want_msix_entry = 1'b0;
    cmd_start = 1'b0;
    keyinv_start = 1'b0;
    nop_start = 1'b0;

    case (w1_addr_reg)
      `BSR_REG_ID, `BSR_REG_VERSION, `BSR_REG_BUILD, `BSR_REG_CONTROL, `BSR_REG_STATUS,
      `BSR_REG_CTX_BASE_LO, `BSR_REG_CTX_BASE_HI, `BSR_REG_RESP_BASE_LO,
      `BSR_REG_RESP_BASE_HI, `BSR_REG_REC_CAP, `BSR_REG_QUANTUM, `BSR_REG_ACK_COALESCE,
      `BSR_REG_ENTROPY_SEED, `BSR_REG_CMD_QPN, `BSR_REG_CMD_ARG, `BSR_REG_CMD_STATUS,
      `BSR_REG_TBL_SELECT, `BSR_REG_TBL_INDEX, `BSR_REG_TBL_STATUS, `BSR_REG_FWRX_BASE_LO,
      `BSR_REG_FWRX_BASE_HI, `BSR_REG_FWRX_LOG, `BSR_REG_FWRX_PROD, `BSR_REG_FWRX_CONS,
      `BSR_REG_FWTX_BASE_LO, `BSR_REG_FWTX_BASE_HI, `BSR_REG_FWTX_LOG, `BSR_REG_FWTX_PROD,
      `BSR_REG_FWTX_CONS, `BSR_REG_MSIX_PBA_LO, `BSR_REG_MSIX_PBA_HI: begin
      end

      `BSR_REG_CMD_OP: begin
        if (cmd_busy_reg || new_op > `BSR_CMD_INVALIDATE_KEY) begin
          w_refused = 1'b1;
        end else if (new_op == `BSR_CMD_NOP) begin
          nop_start = 1'b1;
        end else if (new_op == `BSR_CMD_INVALIDATE_KEY) begin
          keyinv_start = 1'b1;
        end else begin
          cmd_start = 1'b1;
        end
      end

      `BSR_REG_DB_SQ: want_sq = 1'b1;
      `BSR_REG_DB_RQ: want_rq = 1'b1;
      `BSR_REG_DB_SRQ: want_srq = 1'b1;
      `BSR_REG_DB_CQ, `BSR_REG_DB_EQ: want_cq = 1'b1;

      `BSR_REG_TBL_COMMIT: begin
        case (tbl_select_reg)
          `BSR_TBL_MR: begin
            w_refused = tbl_index_ext >= NUM_MR;
            want_mpt  = !w_refused;
          end
          `BSR_TBL_CQ: begin
            w_refused  = tbl_index_ext >= NUM_CQ;
            want_tw_cq = !w_refused;
          end
          `BSR_TBL_EQ: begin
            w_refused  = tbl_index_ext >= NUM_EQ;
            want_tw_cq = !w_refused;
          end
          `BSR_TBL_SRQ: begin
            w_refused   = tbl_index_ext >= NUM_SRQ;
            want_tw_srq = !w_refused;
          end
          `BSR_TBL_MSIX: begin
            w_refused = tbl_index_ext >= NUM_VEC;
            want_msix_entry = !w_refused;
          end
          default: w_refused = 1'b1;
        endcase
      end

      default: begin
        w_mapped = in_tbl_data || in_cc || in_stat || in_msix;
      end
    endcase
  end

  // streams that take this write
  wire sq_s_ready;
  wire rq_s_ready;
  wire srq_s_ready;
  wire cq_s_ready;
  wire mpt_s_ready;
  wire tw_cq_s_ready;
  wire tw_srq_s_ready;
  wire w_ok = w_mapped && !w_refused;
  wire streams_ready = !(want_sq && !sq_s_ready) && !(want_rq && !rq_s_ready) &&
      !(want_srq && !srq_s_ready) && !(want_cq && !cq_s_ready) && !(want_mpt && !mpt_s_ready) &&
      !(want_tw_cq && !tw_cq_s_ready) && !(want_tw_srq && !tw_srq_s_ready);

  assign w1_fire = w1_valid_reg && b_s_ready && streams_ready;

  wire w_apply = w1_fire && w_ok;
  wire [31:0] w_merged = merge(w_stored, wdata, w1_strb_reg);

  // register updates
  always @(posedge clk) begin
    if (rst) begin
      control_enable_reg <= 1'b0;
      ctx_base_reg <= 64'd0;
      resp_base_reg <= 64'd0;
      rec_cap_reg <= REC_CAP_RESET;
      quantum_reg <= QUANTUM_RESET;
      ack_coalesce_reg <= ACK_COALESCE_RESET;
      entropy_seed_reg <= 16'd0;
      cmd_qpn_reg <= 16'd0;
      cmd_arg_reg <= 32'd0;
      tbl_select_reg <= 3'd0;
      tbl_index_reg <= 16'd0;
      fwrx_base_reg <= 64'd0;
      fwrx_log_reg <= 5'd0;
      fwrx_cons_reg <= 16'd0;
      fwtx_base_reg <= 64'd0;
      fwtx_log_reg <= 5'd0;
      fwtx_prod_reg <= 16'd0;
      for (i = 0; i < TBL_WORDS; i = i + 1) begin
        tbl_data_reg[i] <= 32'd0;
      end
      for (i = 0; i < CC_WORDS; i = i + 1) begin
        cc_param_reg[i] <= 32'd0;
      end
    end else if (w_apply) begin
      case (w1_addr_reg)
        `BSR_REG_CONTROL: control_enable_reg <= w_merged[`BSR_CTRL_ENABLE];
        `BSR_REG_CTX_BASE_LO: ctx_base_reg[31:0] <= w_merged;
        `BSR_REG_CTX_BASE_HI: ctx_base_reg[63:32] <= w_merged;
        `BSR_REG_RESP_BASE_LO: resp_base_reg[31:0] <= w_merged;
        `BSR_REG_RESP_BASE_HI: resp_base_reg[63:32] <= w_merged;
        `BSR_REG_REC_CAP: rec_cap_reg <= w_merged[15:0];
        `BSR_REG_QUANTUM: quantum_reg <= w_merged[23:0];
        `BSR_REG_ACK_COALESCE: ack_coalesce_reg <= w_merged[7:0];
        `BSR_REG_ENTROPY_SEED: entropy_seed_reg <= w_merged[15:0];
        `BSR_REG_CMD_QPN: cmd_qpn_reg <= w_merged[15:0];
        `BSR_REG_CMD_ARG: cmd_arg_reg <= w_merged;
        `BSR_REG_TBL_SELECT: tbl_select_reg <= w_merged[2:0];
        `BSR_REG_TBL_INDEX: tbl_index_reg <= w_merged[15:0];
        `BSR_REG_FWRX_BASE_LO: fwrx_base_reg[31:0] <= w_merged;
        `BSR_REG_FWRX_BASE_HI: fwrx_base_reg[63:32] <= w_merged;
        `BSR_REG_FWRX_LOG: fwrx_log_reg <= w_merged[4:0];
        `BSR_REG_FWRX_CONS: fwrx_cons_reg <= w_merged[15:0];
        `BSR_REG_FWTX_BASE_LO: fwtx_base_reg[31:0] <= w_merged;
        `BSR_REG_FWTX_BASE_HI: fwtx_base_reg[63:32] <= w_merged;
        `BSR_REG_FWTX_LOG: fwtx_log_reg <= w_merged[4:0];
        `BSR_REG_FWTX_PROD: fwtx_prod_reg <= w_merged[15:0];
        default: begin
          if (in_tbl_data) begin
            tbl_data_reg[w1_addr_reg[4:2]] <= w_merged;
          end
          if (in_cc) begin
            cc_param_reg[w1_addr_reg[5:2]] <= w_merged;
          end
        end
      endcase
    end
  end

  // command state
  wire cmd_finish = s_cmd_done_valid || s_keyinv_done;

  always @(posedge clk) begin
    if (rst) begin
      cmd_op_reg <= `BSR_CMD_NOP;
      cmd_busy_reg <= 1'b0;
      cmd_done_reg <= 1'b0;
      cmd_err_reg <= 1'b0;
      cmd_valid_reg <= 1'b0;
      keyinv_valid_reg <= 1'b0;
    end else begin
      if (cmd_valid_reg && m_cmd_ready) begin
        cmd_valid_reg <= 1'b0;
      end
      if (keyinv_valid_reg && m_keyinv_ready) begin
        keyinv_valid_reg <= 1'b0;
      end

      if (cmd_busy_reg && cmd_finish) begin
        cmd_busy_reg <= 1'b0;
        cmd_done_reg <= 1'b1;
        cmd_err_reg  <= s_cmd_done_valid && s_cmd_done_err;
      end

      if (w_apply && (cmd_start || keyinv_start || nop_start)) begin
        cmd_op_reg <= new_op;
        cmd_busy_reg <= !nop_start;
        cmd_done_reg <= nop_start;
        cmd_err_reg <= 1'b0;
        cmd_valid_reg <= cmd_start;
        keyinv_valid_reg <= keyinv_start;
      end
    end
  end

  assign m_cmd_valid = cmd_valid_reg && !rst;
  assign m_cmd_op = cmd_op_reg;
  assign m_cmd_qpn = cmd_qpn_reg;
  assign m_cmd_arg = cmd_arg_reg;
  assign m_keyinv_valid = keyinv_valid_reg && !rst;
  assign m_keyinv_key = cmd_arg_reg;

  // doorbell and table-write streams
  wire tbl_busy;

  bsr_csr_out u_out (
      .clk(clk),
      .rst(rst),
      .wdata(wdata),
      .eq_doorbell(w1_addr_reg == `BSR_REG_DB_EQ),
      .tbl_select_reg(tbl_select_reg),
      .tbl_index_reg(tbl_index_reg),
      .tbl_flat(tbl_flat),
      .push_sq(w_apply && want_sq),
      .sq_s_ready(sq_s_ready),
      .push_rq(w_apply && want_rq),
      .rq_s_ready(rq_s_ready),
      .push_srq(w_apply && want_srq),
      .srq_s_ready(srq_s_ready),
      .push_cq(w_apply && want_cq),
      .cq_s_ready(cq_s_ready),
      .push_mpt(w_apply && want_mpt),
      .mpt_s_ready(mpt_s_ready),
      .push_tw_cq(w_apply && want_tw_cq),
      .tw_cq_s_ready(tw_cq_s_ready),
      .push_tw_srq(w_apply && want_tw_srq),
      .tw_srq_s_ready(tw_srq_s_ready),
      .tbl_busy(tbl_busy),
      .m_db_sq_valid(m_db_sq_valid),
      .m_db_sq_ready(m_db_sq_ready),
      .m_db_sq_data(m_db_sq_data),
      .m_db_rq_valid(m_db_rq_valid),
      .m_db_rq_ready(m_db_rq_ready),
      .m_db_rq_data(m_db_rq_data),
      .m_db_srq_valid(m_db_srq_valid),
      .m_db_srq_ready(m_db_srq_ready),
      .m_db_srq_data(m_db_srq_data),
      .m_db_cq_valid(m_db_cq_valid),
      .m_db_cq_ready(m_db_cq_ready),
      .m_db_cq_data(m_db_cq_data),
      .m_tw_mpt_valid(m_tw_mpt_valid),
      .m_tw_mpt_ready(m_tw_mpt_ready),
      .m_tw_mpt_data(m_tw_mpt_data),
      .m_tw_cq_valid(m_tw_cq_valid),
      .m_tw_cq_ready(m_tw_cq_ready),
      .m_tw_cq_data(m_tw_cq_data),
      .m_tw_srq_valid(m_tw_srq_valid),
      .m_tw_srq_ready(m_tw_srq_ready),
      .m_tw_srq_data(m_tw_srq_data)
  );

  // write response
  wire [1:0] b_resp = w_ok ? `BSR_RESP_OKAY : `BSR_RESP_SLVERR;

  bsr_skid #(
      .WIDTH(2)
  ) u_b_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(w1_fire),
      .s_ready(b_s_ready),
      .s_data(b_resp),
      .m_valid(b_valid),
      .m_ready(s_axil_bready),
      .m_data(s_axil_bresp)
  );

  assign s_axil_bvalid = b_valid && !rst;

  // MSI-X table and statistics
  wire [`BSR_AXIL_DATA_W-1:0] msix_rd_data;
  wire [`BSR_STAT_W-1:0] stat_value;
  wire ar_pop;
  wire [`BSR_AXIL_ADDR_W-3:0] ar_addr;
  wire [`BSR_AXIL_ADDR_W-1:0] r1_addr;

  bsr_csr_msix u_msix (
      .clk(clk),
      .rst(rst),
      .wr_word_en(w_apply && in_msix),
      .wr_word_vector(w1_addr_reg[4+:`BSR_VEC_W]),
      .wr_word_sel(w1_addr_reg[3:2]),
      .wr_word_data(wdata),
      .wr_entry_en(w_apply && want_msix_entry),
      .wr_entry_vector(tbl_index_reg[`BSR_VEC_W-1:0]),
      .wr_entry_addr(tbl_flat[`BSR_MSIX_ADDR]),
      .wr_entry_data(tbl_flat[`BSR_MSIX_DATA]),
      .wr_entry_mask(tbl_flat[`BSR_MSIX_MASK]),
      .rd_en(ar_pop),
      .rd_vector(ar_addr[2+:`BSR_VEC_W]),
      .rd_sel(ar_addr[1:0]),
      .rd_data(msix_rd_data),
      .s_msix_rd_index(s_msix_rd_index),
      .m_msix_rd_data(m_msix_rd_data),
      .m_msix_mask(m_msix_mask)
  );

  bsr_csr_stats u_stats (
      .clk(clk),
      .rst(rst),
      .stat_inc(stat_inc),
      .clear_en(w1_valid_reg && b_s_ready),
      .clear_select(w1_stat_clear_reg),
      .rd_index(r1_addr[2+:STAT_IDX_W]),
      .rd_value(stat_value)
  );

  // stored value at the read address
  wire [`BSR_AXIL_DATA_W-1:0] r_stored;

  bsr_csr_stored #(
      .TBL_WORDS(TBL_WORDS),
      .CC_WORDS (CC_WORDS)
  ) u_r_stored (
      .addr(r1_addr),
      .control_enable(control_enable_reg),
      .ctx_base(ctx_base_reg),
      .resp_base(resp_base_reg),
      .rec_cap(rec_cap_reg),
      .quantum(quantum_reg),
      .ack_coalesce(ack_coalesce_reg),
      .entropy_seed(entropy_seed_reg),
      .cmd_qpn(cmd_qpn_reg),
      .cmd_arg(cmd_arg_reg),
      .cmd_op(cmd_op_reg),
      .tbl_select(tbl_select_reg),
      .tbl_index(tbl_index_reg),
      .fwrx_base(fwrx_base_reg),
      .fwrx_log(fwrx_log_reg),
      .fwrx_cons(fwrx_cons_reg),
      .fwtx_base(fwtx_base_reg),
      .fwtx_log(fwtx_log_reg),
      .fwtx_prod(fwtx_prod_reg),
      .tbl_data(tbl_flat),
      .cc_param(cfg_cc_param),
      .value(r_stored)
  );

  // read path
  bsr_csr_rd u_rd (
      .clk(clk),
      .rst(rst),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .rd_pop(ar_pop),
      .rd_word(ar_addr),
      .rd_addr(r1_addr),
      .stored_value(r_stored),
      .stat_value(stat_value),
      .msix_value(msix_rd_data),
      .msix_pending(msix_pending),
      .enable(control_enable_reg),
      .cmd_busy(cmd_busy_reg),
      .cmd_done(cmd_done_reg),
      .cmd_err(cmd_err_reg),
      .tbl_busy(tbl_busy),
      .fwrx_prod(fwrx_prod),
      .fwtx_cons(fwtx_cons)
  );


  // configuration outputs

  assign cfg_enable = control_enable_reg;
  assign cfg_ctx_base = ctx_base_reg;
  assign cfg_resp_base = resp_base_reg;
  assign cfg_rec_cap = rec_cap_reg;
  assign cfg_quantum = quantum_reg;
  assign cfg_ack_coalesce = ack_coalesce_reg;
  assign cfg_entropy_seed = entropy_seed_reg;
  assign cfg_fwrx_base = fwrx_base_reg;
  assign cfg_fwrx_log = fwrx_log_reg;
  assign cfg_fwrx_cons = fwrx_cons_reg;
  assign cfg_fwtx_base = fwtx_base_reg;
  assign cfg_fwtx_log = fwtx_log_reg;
  assign cfg_fwtx_prod = fwtx_prod_reg;

  wire unused_axil = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], ar_addr};

endmodule
