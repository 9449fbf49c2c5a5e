// Port handshakes around reset

module bsr_reset_port_checker #(
  parameter integer DATA_W = 512,
  parameter integer ID_W   = 8,
  parameter integer ADDR_W = 64
) (
  input wire                clk,
  input wire                rst,
  input wire [ID_W-1:0]     m_axi_awid,
  input wire [ADDR_W-1:0]   m_axi_awaddr,
  input wire [7:0]          m_axi_awlen,
  input wire [2:0]          m_axi_awsize,
  input wire [1:0]          m_axi_awburst,
  input wire                m_axi_awvalid,
  input wire [DATA_W/8-1:0] m_axi_wstrb,
  input wire                m_axi_wlast,
  input wire                m_axi_wvalid,
  input wire                m_axi_bready,
  input wire [ID_W-1:0]     m_axi_arid,
  input wire [ADDR_W-1:0]   m_axi_araddr,
  input wire [7:0]          m_axi_arlen,
  input wire [2:0]          m_axi_arsize,
  input wire [1:0]          m_axi_arburst,
  input wire                m_axi_arvalid,
  input wire                m_axi_rready,
  input wire                s_axil_awready,
  input wire                s_axil_wready,
  input wire [1:0]          s_axil_bresp,
  input wire                s_axil_bvalid,
  input wire                s_axil_arready,
  input wire [1:0]          s_axil_rresp,
  input wire                s_axil_rvalid,
  input wire                s_axis_rx_tready,
  input wire [DATA_W/8-1:0] m_axis_tx_tkeep,
  input wire                m_axis_tx_tlast,
  input wire                m_axis_tx_tvalid
);
  // Track the reset edges
  reg rst_q = 1'b0;
  reg rst_qq = 1'b0;
  reg reset_done = 1'b0;
  always @(posedge clk) begin
    rst_q  <= rst;
    rst_qq <= rst_q;
    if (rst && rst_q) reset_done <= 1'b1;
  end

  // Group the handshake outputs
  wire [10:0] handshakes = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                            s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                            s_axil_rvalid, m_axis_tx_tvalid};
  wire        checked = reset_done || (rst && rst_q);

  // The first cycle of reset still shows the values from before it, as in
  // the protocol checkers, so these start at the second cycle.
  a_quiet_in_reset: assert property (@(posedge clk) rst && rst_q |->
      handshakes == '0 && !s_axis_rx_tready)
    else $error("%m: valid or ready output %b, receive ready %b during reset", $sampled(handshakes),
                $sampled(s_axis_rx_tready));

  // Units leave reset one cycle after rst falls
  a_quiet_first_cycle: assert property (@(posedge clk) !rst && rst_q |-> handshakes == '0)
    else $error("%m: valid or ready output %b in the first cycle after reset", $sampled(handshakes));

  // Receive ready from the first cycle, response readies from the second.
  // BREADY may fall later, while a write error waits to be reported.
  a_rx_ready: assert property (@(posedge clk) !rst && reset_done |-> s_axis_rx_tready)
    else $error("%m: receive ready low out of reset");
  a_read_ready: assert property (@(posedge clk) !rst && !rst_q && reset_done |-> m_axi_rready)
    else $error("%m: RREADY low from the second cycle after reset");
  a_write_ready: assert property (@(posedge clk) !rst && !rst_q && rst_qq && reset_done |->
      m_axi_bready)
    else $error("%m: BREADY low in the second cycle after reset");

  // Known controls
  a_handshakes_known: assert property (@(posedge clk) checked |->
      !$isunknown({handshakes, s_axis_rx_tready}))
    else $error("%m: unknown valid or ready output %b", $sampled({handshakes, s_axis_rx_tready}));
  a_aw_known: assert property (@(posedge clk) checked && m_axi_awvalid |->
      !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
    else $error("%m: unknown AW field");
  a_w_known: assert property (@(posedge clk) checked && m_axi_wvalid |->
      !$isunknown({m_axi_wstrb, m_axi_wlast}))
    else $error("%m: unknown WSTRB or WLAST");
  a_ar_known: assert property (@(posedge clk) checked && m_axi_arvalid |->
      !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
    else $error("%m: unknown AR field");
  a_axil_b_known: assert property (@(posedge clk) checked && s_axil_bvalid |->
      !$isunknown(s_axil_bresp))
    else $error("%m: unknown register BRESP");
  a_axil_r_known: assert property (@(posedge clk) checked && s_axil_rvalid |->
      !$isunknown(s_axil_rresp))
    else $error("%m: unknown register RRESP");
  a_tx_known: assert property (@(posedge clk) checked && m_axis_tx_tvalid |->
      !$isunknown({m_axis_tx_tkeep, m_axis_tx_tlast}))
    else $error("%m: unknown transmit TKEEP or TLAST");

  // Count the first cycles seen, for the tests to print
  int unsigned resets_seen;
  always @(posedge clk) if (!rst && rst_q) resets_seen <= resets_seen + 1;

endmodule
