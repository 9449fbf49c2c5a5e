// Register read path

`include "bsr_defs.vh"

module bsr_csr_rd (
    input wire clk,
    input wire rst,

    // read channels of the register port
    input  wire [`BSR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`BSR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [ `BSR_AXI_RESP_W-1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // accepted address, and the address of the access being answered
    output wire                          rd_pop,
    output wire [`BSR_AXIL_ADDR_W-2-1:0] rd_word,
    output wire [  `BSR_AXIL_ADDR_W-1:0] rd_addr,

    // read sources
    input wire [`BSR_AXIL_DATA_W-1:0] stored_value,
    input wire [     `BSR_STAT_W-1:0] stat_value,
    input wire [`BSR_AXIL_DATA_W-1:0] msix_value,
    input wire [    `BSR_NUM_VEC-1:0] msix_pending,
    input wire                        enable,
    input wire                        cmd_busy,
    input wire                        cmd_done,
    input wire                        cmd_err,
    input wire                        tbl_busy,
    input wire [      `BSR_IDX_W-1:0] fwrx_prod,
    input wire [      `BSR_IDX_W-1:0] fwtx_cons
);

  localparam ADDR_W = `BSR_AXIL_ADDR_W;
  localparam WORD_W = `BSR_AXIL_ADDR_W - 2;
  localparam DATA_W = `BSR_AXIL_DATA_W;
  localparam RESP_W = `BSR_AXI_RESP_W;
  localparam [DATA_W-1:0] BUILD_VALUE = (`BSR_DATA_W == 1024) ? 400 : 200;
  localparam [ADDR_W-1:0] TBL_DATA_BASE = `BSR_REG_TBL_DATA0;
  localparam [ADDR_W-1:0] CC_BASE = `BSR_REG_CC_BASE;
  localparam [ADDR_W-1:0] STAT_BASE = `BSR_REG_STAT_BASE;
  localparam STAT_IDX_W = $clog2(`BSR_STAT_NUM);
  localparam [ADDR_W-1:0] MSIX_BASE = `BSR_REG_MSIX_BASE;
  localparam [2:0] STATUS_ENABLE = 3'd1;
  localparam [2:0] STATUS_CMD_BUSY = 3'd2;
  localparam [2:0] STATUS_TBL_BUSY = 3'd4;

  wire ar_s_ready;
  wire ar_valid;
  wire [WORD_W-1:0] ar_addr;
  wire ar_pop;
  reg r1_valid_reg;
  reg [ADDR_W-1:0] r1_addr_reg;
  wire r_s_ready;
  wire r_valid;
  wire r1_fire = r1_valid_reg && r_s_ready;
  wire r1_free = !r1_valid_reg || r1_fire;

  assign ar_pop  = ar_valid && r1_free;
  assign rd_pop  = ar_pop;
  assign rd_word = ar_addr;
  assign rd_addr = r1_addr_reg;

  bsr_skid #(
      .WIDTH(WORD_W)
  ) u_ar_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(s_axil_arvalid && !rst),
      .s_ready(ar_s_ready),
      .s_data(s_axil_araddr[ADDR_W-1:2]),
      .m_valid(ar_valid),
      .m_ready(ar_pop),
      .m_data(ar_addr)
  );

  assign s_axil_arready = ar_s_ready && !rst;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else if (r1_free) begin
      r1_valid_reg <= ar_pop;
    end
  end

  always @(posedge clk) begin
    if (ar_pop) begin
      r1_addr_reg <= {ar_addr, 2'b00};
    end
  end

  // read multiplexer
  wire r_in_tbl_data = r1_addr_reg[ADDR_W-1:5] == TBL_DATA_BASE[ADDR_W-1:5];
  wire r_in_cc = r1_addr_reg[ADDR_W-1:6] == CC_BASE[ADDR_W-1:6];
  wire r_in_stat = r1_addr_reg[ADDR_W-1:STAT_IDX_W+2] == STAT_BASE[ADDR_W-1:STAT_IDX_W+2] &&
      r1_addr_reg[STAT_IDX_W+1:2] < `BSR_STAT_NUM;
  wire r_in_msix = r1_addr_reg[ADDR_W-1:10] == MSIX_BASE[ADDR_W-1:10];
  wire [2:0] status_bits = (enable ? STATUS_ENABLE : 3'd0) |
      (cmd_busy ? STATUS_CMD_BUSY : 3'd0) | (tbl_busy ? STATUS_TBL_BUSY : 3'd0);

  reg [DATA_W-1:0] r_data;
  reg r_mapped;

  always @(*) begin
    r_data   = {DATA_W{1'b0}};
    r_mapped = 1'b1;
    case (r1_addr_reg)
      `BSR_REG_ID: r_data = `BSR_ID_VALUE;
      `BSR_REG_VERSION: r_data = `BSR_VERSION;
      `BSR_REG_BUILD: r_data = BUILD_VALUE;
      `BSR_REG_STATUS: r_data = {29'd0, status_bits};
      `BSR_REG_CMD_STATUS: r_data = {29'd0, cmd_err, cmd_done, cmd_busy};
      `BSR_REG_TBL_STATUS: r_data = {31'd0, tbl_busy};
      `BSR_REG_FWRX_PROD: r_data = {16'd0, fwrx_prod};
      `BSR_REG_FWTX_CONS: r_data = {16'd0, fwtx_cons};
      `BSR_REG_MSIX_PBA_LO: r_data = msix_pending[31:0];
      `BSR_REG_MSIX_PBA_HI: r_data = msix_pending[63:32];
      `BSR_REG_DB_SQ, `BSR_REG_DB_RQ, `BSR_REG_DB_SRQ, `BSR_REG_DB_CQ, `BSR_REG_DB_EQ,
      `BSR_REG_TBL_COMMIT:
      r_data = {DATA_W{1'b0}};
      `BSR_REG_CONTROL, `BSR_REG_CTX_BASE_LO, `BSR_REG_CTX_BASE_HI, `BSR_REG_RESP_BASE_LO,
      `BSR_REG_RESP_BASE_HI, `BSR_REG_REC_CAP, `BSR_REG_QUANTUM, `BSR_REG_ACK_COALESCE,
      `BSR_REG_ENTROPY_SEED, `BSR_REG_CMD_QPN, `BSR_REG_CMD_ARG, `BSR_REG_CMD_OP,
      `BSR_REG_TBL_SELECT, `BSR_REG_TBL_INDEX, `BSR_REG_FWRX_BASE_LO, `BSR_REG_FWRX_BASE_HI,
      `BSR_REG_FWRX_LOG, `BSR_REG_FWRX_CONS, `BSR_REG_FWTX_BASE_LO, `BSR_REG_FWTX_BASE_HI,
      `BSR_REG_FWTX_LOG, `BSR_REG_FWTX_PROD:
      r_data = stored_value;
      default: begin
        r_mapped = r_in_tbl_data || r_in_cc || r_in_stat || r_in_msix;
        if (r_in_tbl_data || r_in_cc) begin
          r_data = stored_value;
        end
        if (r_in_stat) begin
          r_data = stat_value;
        end
        if (r_in_msix) begin
          r_data = msix_value;
        end
      end
    endcase
  end

  wire [RESP_W-1:0] r_resp = r_mapped ? `BSR_RESP_OKAY : `BSR_RESP_SLVERR;

  bsr_skid #(
      .WIDTH(RESP_W + DATA_W)
  ) u_r_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(r1_fire),
      .s_ready(r_s_ready),
      .s_data({r_resp, r_data}),
      .m_valid(r_valid),
      .m_ready(s_axil_rready),
      .m_data({s_axil_rresp, s_axil_rdata})
  );

  assign s_axil_rvalid = r_valid && !rst;

  wire unused_ok = &{1'b0, s_axil_araddr[1:0], 1'b0};

endmodule
