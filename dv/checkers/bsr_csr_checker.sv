// Register block checkers

`include "bsr_defs.vh"

module bsr_csr_checker (
    input logic clk,
    input logic rst,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [8:0] out_valid,
    input logic [8:0] out_ready,
    input logic [`BSR_DB_W-1:0] m_db_sq_data,
    input logic [`BSR_LI_W-1:0] m_db_rq_data,
    input logic [`BSR_DB_W-1:0] m_db_srq_data,
    input logic [`BSR_DB_W-1:0] m_db_cq_data,
    input logic [`BSR_TW_W-1:0] m_tw_mpt_data,
    input logic [`BSR_TW_W-1:0] m_tw_cq_data,
    input logic [`BSR_TW_W-1:0] m_tw_srq_data,
    input logic [`BSR_CMD_W+`BSR_QPN_W+32-1:0] m_cmd_word,
    input logic [`BSR_KEY_W-1:0] m_keyinv_key,
    input logic cmd_busy,
    input logic s_cmd_done_valid,
    input logic s_keyinv_done
);

  // nothing moves during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
      !s_axil_arready && !s_axil_rvalid && out_valid == '0);

  // responses hold until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ));

  // one response per address and data pair
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + int'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + int'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + int'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_aw :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> b_count < aw_count &&
      b_count < w_count);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> r_count < ar_count);

  // output streams hold until taken
  logic [8:0] out_stall;
  assign out_stall = out_valid & ~out_ready;

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (out_valid & $past(
      out_stall
  )) == $past(
      out_stall
  ));

  a_sq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[0] |=> $stable(m_db_sq_data));

  a_rq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[1] |=> $stable(m_db_rq_data));

  a_srq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[2] |=> $stable(m_db_srq_data));

  a_cq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[3] |=> $stable(m_db_cq_data));

  a_mpt_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[4] |=> $stable(m_tw_mpt_data));

  a_tw_cq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[5] |=> $stable(m_tw_cq_data));

  a_tw_srq_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[6] |=> $stable(m_tw_srq_data));

  a_cmd_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[7] |=> $stable(m_cmd_word));

  a_keyinv_data_held :
  assert property (@(posedge clk) disable iff (rst) out_stall[8] |=> $stable(m_keyinv_key));

  // one command at a time
  a_cmd_only_busy :
  assert property (@(posedge clk) disable iff (rst) (out_valid[7] || out_valid[8]) |-> cmd_busy);

  a_cmd_one_stream :
  assert property (@(posedge clk) disable iff (rst) !(out_valid[7] && out_valid[8]));

  a_done_only_busy :
  assert property (@(posedge clk) disable iff (rst) s_cmd_done_valid || s_keyinv_done |-> cmd_busy);

endmodule

bind bsr_csr bsr_csr_checker u_bsr_csr_checker (
    .clk(clk),
    .rst(rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .out_valid({
      m_keyinv_valid,
      m_cmd_valid,
      m_tw_srq_valid,
      m_tw_cq_valid,
      m_tw_mpt_valid,
      m_db_cq_valid,
      m_db_srq_valid,
      m_db_rq_valid,
      m_db_sq_valid
    }),
    .out_ready({
      m_keyinv_ready,
      m_cmd_ready,
      m_tw_srq_ready,
      m_tw_cq_ready,
      m_tw_mpt_ready,
      m_db_cq_ready,
      m_db_srq_ready,
      m_db_rq_ready,
      m_db_sq_ready
    }),
    .m_db_sq_data(m_db_sq_data),
    .m_db_rq_data(m_db_rq_data),
    .m_db_srq_data(m_db_srq_data),
    .m_db_cq_data(m_db_cq_data),
    .m_tw_mpt_data(m_tw_mpt_data),
    .m_tw_cq_data(m_tw_cq_data),
    .m_tw_srq_data(m_tw_srq_data),
    .m_cmd_word({m_cmd_op, m_cmd_qpn, m_cmd_arg}),
    .m_keyinv_key(m_keyinv_key),
    .cmd_busy(cmd_busy_reg),
    .s_cmd_done_valid(s_cmd_done_valid),
    .s_keyinv_done(s_keyinv_done)
);

// The register block runs on a registered copy of the reset of bsr_top, but
// the AXI4-Lite master sees rst itself and drops its valids in the first
// cycle of rst. Hand rst to the source side of the skids that take the port.
module bsr_csr_port_reset (
    input logic rst
);

  assign u_csr.u_aw_skid.u_bsr_skid_checker.source_rst = rst;
  assign u_csr.u_w_skid.u_bsr_skid_checker.source_rst  = rst;

endmodule

bind bsr_top bsr_csr_port_reset u_bsr_csr_port_reset (.rst(rst));
