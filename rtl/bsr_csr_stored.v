// Stored register decode

`include "bsr_defs.vh"

module bsr_csr_stored #(
    parameter TBL_WORDS = 8,
    parameter CC_WORDS  = 16
) (
    input wire [`BSR_AXIL_ADDR_W-1:0] addr,
    input wire control_enable,
    input wire [`BSR_ADDR_W-1:0] ctx_base,
    input wire [`BSR_ADDR_W-1:0] resp_base,
    input wire [`BSR_REC_CAP_W-1:0] rec_cap,
    input wire [`BSR_QUANTUM_W-1:0] quantum,
    input wire [`BSR_ACK_COALESCE_W-1:0] ack_coalesce,
    input wire [`BSR_ENTROPY_W-1:0] entropy_seed,
    input wire [`BSR_QPN_W-1:0] cmd_qpn,
    input wire [`BSR_CMD_ARG_W-1:0] cmd_arg,
    input wire [`BSR_CMD_W-1:0] cmd_op,
    input wire [`BSR_TBL_SEL_W-1:0] tbl_select,
    input wire [`BSR_TBL_INDEX_W-1:0] tbl_index,
    input wire [`BSR_ADDR_W-1:0] fwrx_base,
    input wire [`BSR_FWLOG_W-1:0] fwrx_log,
    input wire [`BSR_IDX_W-1:0] fwrx_cons,
    input wire [`BSR_ADDR_W-1:0] fwtx_base,
    input wire [`BSR_FWLOG_W-1:0] fwtx_log,
    input wire [`BSR_IDX_W-1:0] fwtx_prod,
    input wire [`BSR_AXIL_DATA_W*TBL_WORDS-1:0] tbl_data,
    input wire [`BSR_AXIL_DATA_W*CC_WORDS-1:0] cc_param,
    output reg [`BSR_AXIL_DATA_W-1:0] value
);

  localparam [15:0] TBL_DATA_BASE = `BSR_REG_TBL_DATA0;
  localparam [15:0] CC_BASE = `BSR_REG_CC_BASE;

  always @(*) begin
    value = 32'd0;
    case (addr)
      `BSR_REG_CONTROL: value = {31'd0, control_enable};
      `BSR_REG_CTX_BASE_LO: value = ctx_base[31:0];
      `BSR_REG_CTX_BASE_HI: value = ctx_base[63:32];
      `BSR_REG_RESP_BASE_LO: value = resp_base[31:0];
      `BSR_REG_RESP_BASE_HI: value = resp_base[63:32];
      `BSR_REG_REC_CAP: value = {16'd0, rec_cap};
      `BSR_REG_QUANTUM: value = {8'd0, quantum};
      `BSR_REG_ACK_COALESCE: value = {24'd0, ack_coalesce};
      `BSR_REG_ENTROPY_SEED: value = {16'd0, entropy_seed};
      `BSR_REG_CMD_QPN: value = {16'd0, cmd_qpn};
      `BSR_REG_CMD_ARG: value = cmd_arg;
      `BSR_REG_CMD_OP: value = {29'd0, cmd_op};
      `BSR_REG_TBL_SELECT: value = {29'd0, tbl_select};
      `BSR_REG_TBL_INDEX: value = {16'd0, tbl_index};
      `BSR_REG_FWRX_BASE_LO: value = fwrx_base[31:0];
      `BSR_REG_FWRX_BASE_HI: value = fwrx_base[63:32];
      `BSR_REG_FWRX_LOG: value = {27'd0, fwrx_log};
      `BSR_REG_FWRX_CONS: value = {16'd0, fwrx_cons};
      `BSR_REG_FWTX_BASE_LO: value = fwtx_base[31:0];
      `BSR_REG_FWTX_BASE_HI: value = fwtx_base[63:32];
      `BSR_REG_FWTX_LOG: value = {27'd0, fwtx_log};
      `BSR_REG_FWTX_PROD: value = {16'd0, fwtx_prod};
      default: begin
        if (addr[15:5] == TBL_DATA_BASE[15:5]) begin
          value = tbl_data[32*addr[4:2]+:32];
        end
        if (addr[15:6] == CC_BASE[15:6]) begin
          value = cc_param[32*addr[5:2]+:32];
        end
      end
    endcase
  end

endmodule
