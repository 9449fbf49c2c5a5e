// Register port drops in the first cycle of reset

`include "bsr_defs.vh"

// The register block behind a registered reset copy and gated port
// handshakes, as bsr_top places it
module tb_csr_port_top (
    input logic clk,
    input logic rst,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic s_axil_bvalid
);

  logic rst_unit_reg = 1'b1;
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;

  always @(posedge clk) rst_unit_reg <= rst;

  assign s_axil_awready = csr_awready && !rst;
  assign s_axil_wready  = csr_wready && !rst;
  assign s_axil_bvalid  = csr_bvalid && !rst;

  bsr_csr u_csr (
      .clk(clk),
      .rst(rst_unit_reg),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(csr_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(4'hf),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(csr_wready),
      .s_axil_bresp(),
      .s_axil_bvalid(csr_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr(16'd0),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(),
      .s_axil_rdata(),
      .s_axil_rresp(),
      .s_axil_rvalid(),
      .s_axil_rready(1'b1),
      .m_db_sq_valid(),
      .m_db_sq_ready(1'b1),
      .m_db_sq_data(),
      .m_db_rq_valid(),
      .m_db_rq_ready(1'b1),
      .m_db_rq_data(),
      .m_db_srq_valid(),
      .m_db_srq_ready(1'b1),
      .m_db_srq_data(),
      .m_db_cq_valid(),
      .m_db_cq_ready(1'b1),
      .m_db_cq_data(),
      .m_tw_mpt_valid(),
      .m_tw_mpt_ready(1'b1),
      .m_tw_mpt_data(),
      .m_tw_cq_valid(),
      .m_tw_cq_ready(1'b1),
      .m_tw_cq_data(),
      .m_tw_srq_valid(),
      .m_tw_srq_ready(1'b1),
      .m_tw_srq_data(),
      .m_cmd_valid(),
      .m_cmd_ready(1'b1),
      .m_cmd_op(),
      .m_cmd_qpn(),
      .m_cmd_arg(),
      .s_cmd_done_valid(1'b0),
      .s_cmd_done_err(1'b0),
      .m_keyinv_valid(),
      .m_keyinv_ready(1'b1),
      .m_keyinv_key(),
      .s_keyinv_done(1'b0),
      .cfg_enable(),
      .cfg_ctx_base(),
      .cfg_resp_base(),
      .cfg_rec_cap(),
      .cfg_quantum(),
      .cfg_ack_coalesce(),
      .cfg_entropy_seed(),
      .cfg_cc_param(),
      .cfg_fwrx_base(),
      .cfg_fwrx_log(),
      .cfg_fwrx_cons(),
      .cfg_fwtx_base(),
      .cfg_fwtx_log(),
      .cfg_fwtx_prod(),
      .fwrx_prod('0),
      .fwtx_cons('0),
      .s_msix_rd_index('0),
      .m_msix_rd_data(),
      .stat_inc('0)
  );

endmodule

bind tb_csr_port_top bsr_csr_port_reset u_bsr_csr_port_reset (.rst(rst));

module tb_bsr_csr_port_reset;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic bvalid;
  int errors = 0;

  always #5 clk = ~clk;

  tb_csr_port_top u_top (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bvalid(bvalid)
  );

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Offer one channel alone until its skid is full and the port holds ready low
  task automatic stall(bit address);
    int waited;
    if (address) awvalid <= 1'b1;
    else wvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      if (address && awready) awaddr <= awaddr + 4;
      if (!address && wready) wdata <= wdata + 1;
      waited = (address ? awready : wready) ? 0 : waited + 1;
    end while (waited < 2);
  endtask

  task automatic reset_engine();
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // A master drops valid with the first cycle of rst, as AXI asks
  task automatic drop_in_reset(string name, bit address);
    stall(address);
    rst <= 1'b1;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);
    $display("%s: valid dropped in the first cycle of rst", name);
  endtask

  // Dropping a stalled valid outside reset breaks the rule and must be caught
  task automatic drop_outside_reset(string name, bit address);
    int unsigned caught;
    stall(address);
    caught = bsr_check_pkg::caught_failures;
    bsr_check_pkg::expected_failures = 1;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    repeat (3) @(posedge clk);
    if (bsr_check_pkg::caught_failures != caught + 1) fail($sformatf("%s: drop not flagged", name));
    else $display("%s: drop flagged", name);
    bsr_check_pkg::expected_failures = 0;
    reset_engine();
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);

    drop_in_reset("write data", 1'b0);
    drop_in_reset("write address", 1'b1);
    drop_outside_reset("write data", 1'b0);
    drop_outside_reset("write address", 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
