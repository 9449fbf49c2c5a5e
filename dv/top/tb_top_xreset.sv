// Control outputs after reset from an unknown start

`timescale 1ns / 1ps
`include "bsr_defs.vh"

module tb_top_xreset;

  localparam integer RESET_CYCLES = 20;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.0415 clk = ~clk;

  // Idle inputs, with every ready asserted
  wire [7:0] m_axi_awid;
  wire [`BSR_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [`BSR_DATA_W-1:0] m_axi_wdata;
  wire [`BSR_KEEP_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [7:0] m_axi_arid;
  wire [`BSR_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire s_axis_rx_tready;
  wire [`BSR_DATA_W-1:0] m_axis_tx_tdata;
  wire [`BSR_KEEP_W-1:0] m_axis_tx_tkeep;
  wire m_axis_tx_tlast;
  wire m_axis_tx_tvalid;

  bsr_top u_dut (
      .clk             (clk),
      .rst             (rst),
      .tick            (1'b0),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (1'b1),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (1'b1),
      .m_axi_bid       (8'd0),
      .m_axi_bresp     (2'd0),
      .m_axi_bvalid    (1'b0),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (1'b1),
      .m_axi_rid       (8'd0),
      .m_axi_rdata     ({`BSR_DATA_W{1'b0}}),
      .m_axi_rresp     (2'd0),
      .m_axi_rlast     (1'b0),
      .m_axi_rvalid    (1'b0),
      .m_axi_rready    (m_axi_rready),
      .s_axil_awaddr   (16'd0),
      .s_axil_awprot   (3'd0),
      .s_axil_awvalid  (1'b0),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (32'd0),
      .s_axil_wstrb    (4'd0),
      .s_axil_wvalid   (1'b0),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (1'b1),
      .s_axil_araddr   (16'd0),
      .s_axil_arprot   (3'd0),
      .s_axil_arvalid  (1'b0),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (1'b1),
      .s_axis_rx_tdata ({`BSR_DATA_W{1'b0}}),
      .s_axis_rx_tkeep ({`BSR_KEEP_W{1'b0}}),
      .s_axis_rx_tlast (1'b0),
      .s_axis_rx_tuser (1'b0),
      .s_axis_rx_tvalid(1'b0),
      .s_axis_rx_tready(s_axis_rx_tready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(1'b1)
  );

  // Group the control outputs
  localparam integer CONTROLS = 12;
  wire [CONTROLS-1:0] controls = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_rx_tready,
    m_axis_tx_tvalid
  };
  string names[CONTROLS] = '{
      "m_axis_tx_tvalid",
      "s_axis_rx_tready",
      "s_axil_rvalid",
      "s_axil_arready",
      "s_axil_bvalid",
      "s_axil_wready",
      "s_axil_awready",
      "m_axi_rready",
      "m_axi_arvalid",
      "m_axi_bready",
      "m_axi_wvalid",
      "m_axi_awvalid"
  };

  int unsigned check_cycles = 2000;
  int unsigned errors;
  int unsigned cycle;

  // Report each output that is not 0 or 1
  task automatic check_known(input string when);
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[i])) begin
        errors++;
        if (errors <= 20) $error("%s is %b %s", names[i], controls[i], when);
      end
    end
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", check_cycles));
    $display("xreset: holding reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);

    // Check in the last reset cycle and after it
    #0.1;
    check_known("in the last reset cycle");
    @(negedge clk);
    rst = 1'b0;
    $display("xreset: reset released, checking %0d control outputs for %0d cycles", CONTROLS,
             check_cycles);
    for (cycle = 1; cycle <= check_cycles; cycle++) begin
      @(posedge clk);
      #0.1;
      check_known($sformatf("in cycle %0d after reset", cycle));
      if (cycle % 500 == 0) $display("xreset: %0d cycles checked", cycle);
    end

    if (errors == 0) begin
      $display("xreset: every control output known for %0d cycles after reset", check_cycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control output values", errors);
    end
    $finish;
  end

endmodule
