// AXI4-Lite slave port checker

module bsr_axil_checker #(
  parameter integer ADDR_W = 16
) (
  input wire              clk,
  input wire              rst,
  input wire [ADDR_W-1:0] s_axil_awaddr,
  input wire [2:0]        s_axil_awprot,
  input wire              s_axil_awvalid,
  input wire              s_axil_awready,
  input wire [31:0]       s_axil_wdata,
  input wire [3:0]        s_axil_wstrb,
  input wire              s_axil_wvalid,
  input wire              s_axil_wready,
  input wire [1:0]        s_axil_bresp,
  input wire              s_axil_bvalid,
  input wire              s_axil_bready,
  input wire [ADDR_W-1:0] s_axil_araddr,
  input wire [2:0]        s_axil_arprot,
  input wire              s_axil_arvalid,
  input wire              s_axil_arready,
  input wire [31:0]       s_axil_rdata,
  input wire [1:0]        s_axil_rresp,
  input wire              s_axil_rvalid,
  input wire              s_axil_rready
);
  // Reset seen for a full cycle
  reg rst_q = 1'b0;
  always @(posedge clk) rst_q <= rst;

  // Count accepted requests against responses
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always @(posedge clk) begin
    if (rst) begin
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_count <= aw_count + 1;
      if (s_axil_wvalid && s_axil_wready) w_count <= w_count + 1;
      if (s_axil_bvalid && s_axil_bready) b_count <= b_count + 1;
      if (s_axil_arvalid && s_axil_arready) ar_count <= ar_count + 1;
      if (s_axil_rvalid && s_axil_rready) r_count <= r_count + 1;
    end
  end

  // Quiet during reset
  a_reset_slave: assert property (@(posedge clk) rst && rst_q |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
    else $error("%m: slave valid or ready during reset");
  a_reset_master: assert property (@(posedge clk) rst && rst_q |->
      !s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid)
    else $error("%m: master valid during reset");

  // Valid held until ready
  a_aw_hold: assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid) else $error("%m: AWVALID dropped");
  a_w_hold: assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid) else $error("%m: WVALID dropped");
  a_b_hold: assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid) else $error("%m: BVALID dropped");
  a_ar_hold: assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid) else $error("%m: ARVALID dropped");
  a_r_hold: assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid) else $error("%m: RVALID dropped");

  // Payload stable while stalled
  a_aw_stable: assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> $stable({s_axil_awaddr, s_axil_awprot}))
    else $error("%m: AW payload changed while stalled");
  a_w_stable: assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> $stable({s_axil_wdata, s_axil_wstrb}))
    else $error("%m: W payload changed while stalled");
  a_b_stable: assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> $stable(s_axil_bresp))
    else $error("%m: B payload changed while stalled");
  a_ar_stable: assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> $stable({s_axil_araddr, s_axil_arprot}))
    else $error("%m: AR payload changed while stalled");
  a_r_stable: assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> $stable({s_axil_rdata, s_axil_rresp}))
    else $error("%m: R payload changed while stalled");

  // Responses follow requests and never carry EXOKAY
  a_b_after_request: assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid |-> b_count < aw_count && b_count < w_count)
    else $error("%m: BVALID before address and data were accepted");
  a_r_after_request: assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid |-> r_count < ar_count)
    else $error("%m: RVALID before an address was accepted");
  a_bresp_code: assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid |-> s_axil_bresp != 2'b01) else $error("%m: BRESP is EXOKAY");
  a_rresp_code: assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid |-> s_axil_rresp != 2'b01) else $error("%m: RRESP is EXOKAY");

endmodule
