// Doorbell and table-write streams

`include "bsr_defs.vh"

module bsr_csr_out (
    input wire clk,
    input wire rst,

    input wire [`BSR_AXIL_DATA_W-1:0] wdata,
    input wire eq_doorbell,
    input wire [`BSR_TBL_SEL_W-1:0] tbl_select_reg,
    input wire [`BSR_TBL_INDEX_W-1:0] tbl_index_reg,
    input wire [`BSR_TW_DATA_W-1:0] tbl_flat,

    input  wire push_sq,
    output wire sq_s_ready,
    input  wire push_rq,
    output wire rq_s_ready,
    input  wire push_srq,
    output wire srq_s_ready,
    input  wire push_cq,
    output wire cq_s_ready,
    input  wire push_mpt,
    output wire mpt_s_ready,
    input  wire push_tw_cq,
    output wire tw_cq_s_ready,
    input  wire push_tw_srq,
    output wire tw_srq_s_ready,
    output wire tbl_busy,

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
    output wire m_tw_mpt_valid,
    input wire m_tw_mpt_ready,
    output wire [`BSR_TW_W-1:0] m_tw_mpt_data,
    output wire m_tw_cq_valid,
    input wire m_tw_cq_ready,
    output wire [`BSR_TW_W-1:0] m_tw_cq_data,
    output wire m_tw_srq_valid,
    input wire m_tw_srq_ready,
    output wire [`BSR_TW_W-1:0] m_tw_srq_data
);

  localparam DB_W = `BSR_DB_W;
  localparam LI_W = `BSR_LI_W;
  localparam TW_W = `BSR_TW_W;

  // stream words
  reg [DB_W-1:0] sq_word;
  reg [LI_W-1:0] rq_word;
  reg [`BSR_LI_BODY_W-1:0] rq_body;
  reg [DB_W-1:0] srq_word;
  reg [DB_W-1:0] cq_word;
  reg [TW_W-1:0] tw_word;

  always @(*) begin
    sq_word = {DB_W{1'b0}};
    sq_word[`BSR_DB_KIND] = `BSR_DB_SQ;
    sq_word[`BSR_DB_TARGET] = wdata[15:0];
    sq_word[`BSR_DB_VALUE] = wdata[31:16];

    rq_body = {`BSR_LI_BODY_W{1'b0}};
    rq_body[`BSR_LB_DB_INDEX] = wdata[31:16];
    rq_word = {LI_W{1'b0}};
    rq_word[`BSR_LI_KIND] = `BSR_LK_RQ_DB;
    rq_word[`BSR_LI_QPN] = wdata[15:0];
    rq_word[`BSR_LI_BODY] = rq_body;

    srq_word = {DB_W{1'b0}};
    srq_word[`BSR_DB_KIND] = `BSR_DB_SRQ;
    srq_word[`BSR_DB_TARGET] = {6'd0, wdata[`BSR_SRQN_W-1:0]};
    srq_word[`BSR_DB_VALUE] = wdata[31:16];

    cq_word = {DB_W{1'b0}};
    if (eq_doorbell) begin
      cq_word[`BSR_DB_KIND]   = `BSR_DB_EQ;
      cq_word[`BSR_DB_TARGET] = {10'd0, wdata[`BSR_EQN_W-1:0]};
    end else begin
      cq_word[`BSR_DB_KIND]   = `BSR_DB_CQ;
      cq_word[`BSR_DB_TARGET] = {4'd0, wdata[`BSR_CQN_W-1:0]};
    end
    cq_word[`BSR_DB_VALUE] = wdata[31:16];
    cq_word[`BSR_DB_ARM] = wdata[15:14];

    tw_word = {TW_W{1'b0}};
    tw_word[`BSR_TW_TABLE] = tbl_select_reg;
    tw_word[`BSR_TW_INDEX] = tbl_index_reg;
    tw_word[`BSR_TW_DATA] = tbl_flat;
  end

  wire sq_valid;
  wire rq_valid;
  wire srq_valid;
  wire cq_valid;
  wire mpt_valid;
  wire tw_cq_valid;
  wire tw_srq_valid;

  bsr_skid #(
      .WIDTH(DB_W)
  ) u_sq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_sq),
      .s_ready(sq_s_ready),
      .s_data(sq_word),
      .m_valid(sq_valid),
      .m_ready(m_db_sq_ready),
      .m_data(m_db_sq_data)
  );

  bsr_skid #(
      .WIDTH(LI_W)
  ) u_rq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_rq),
      .s_ready(rq_s_ready),
      .s_data(rq_word),
      .m_valid(rq_valid),
      .m_ready(m_db_rq_ready),
      .m_data(m_db_rq_data)
  );

  bsr_skid #(
      .WIDTH(DB_W)
  ) u_srq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_srq),
      .s_ready(srq_s_ready),
      .s_data(srq_word),
      .m_valid(srq_valid),
      .m_ready(m_db_srq_ready),
      .m_data(m_db_srq_data)
  );

  bsr_skid #(
      .WIDTH(DB_W)
  ) u_cq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_cq),
      .s_ready(cq_s_ready),
      .s_data(cq_word),
      .m_valid(cq_valid),
      .m_ready(m_db_cq_ready),
      .m_data(m_db_cq_data)
  );

  bsr_skid #(
      .WIDTH(TW_W)
  ) u_mpt_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_mpt),
      .s_ready(mpt_s_ready),
      .s_data(tw_word),
      .m_valid(mpt_valid),
      .m_ready(m_tw_mpt_ready),
      .m_data(m_tw_mpt_data)
  );

  bsr_skid #(
      .WIDTH(TW_W)
  ) u_tw_cq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_tw_cq),
      .s_ready(tw_cq_s_ready),
      .s_data(tw_word),
      .m_valid(tw_cq_valid),
      .m_ready(m_tw_cq_ready),
      .m_data(m_tw_cq_data)
  );

  bsr_skid #(
      .WIDTH(TW_W)
  ) u_tw_srq_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(push_tw_srq),
      .s_ready(tw_srq_s_ready),
      .s_data(tw_word),
      .m_valid(tw_srq_valid),
      .m_ready(m_tw_srq_ready),
      .m_data(m_tw_srq_data)
  );

  assign m_db_sq_valid = sq_valid && !rst;
  assign m_db_rq_valid = rq_valid && !rst;
  assign m_db_srq_valid = srq_valid && !rst;
  assign m_db_cq_valid = cq_valid && !rst;
  assign m_tw_mpt_valid = mpt_valid && !rst;
  assign m_tw_cq_valid = tw_cq_valid && !rst;
  assign m_tw_srq_valid = tw_srq_valid && !rst;

  assign tbl_busy = mpt_valid || tw_cq_valid || tw_srq_valid;

endmodule
