// Register bus master self-test

`timescale 1ns/1ps

module tb_axil_selftest;
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.0417 clk = ~clk;

  wire [15:0] awaddr, araddr;
  wire [2:0]  awprot, arprot;
  wire        awvalid, wvalid, bready, arvalid, rready;
  wire [31:0] wdata;
  wire [3:0]  wstrb;
  reg         awready = 1'b0, wready = 1'b0, bvalid = 1'b0, arready = 1'b0, rvalid = 1'b0;
  reg  [1:0]  bresp = 2'b00, rresp = 2'b00;
  reg  [31:0] rdata = '0;

  bsr_tb_axil_master u_master (
    .clk(clk), .rst(rst),
    .m_axil_awaddr(awaddr), .m_axil_awprot(awprot), .m_axil_awvalid(awvalid),
    .m_axil_awready(awready), .m_axil_wdata(wdata), .m_axil_wstrb(wstrb),
    .m_axil_wvalid(wvalid), .m_axil_wready(wready), .m_axil_bresp(bresp),
    .m_axil_bvalid(bvalid), .m_axil_bready(bready), .m_axil_araddr(araddr),
    .m_axil_arprot(arprot), .m_axil_arvalid(arvalid), .m_axil_arready(arready),
    .m_axil_rdata(rdata), .m_axil_rresp(rresp), .m_axil_rvalid(rvalid), .m_axil_rready(rready)
  );

  bsr_axil_checker u_check (
    .clk(clk), .rst(rst),
    .s_axil_awaddr(awaddr), .s_axil_awprot(awprot), .s_axil_awvalid(awvalid),
    .s_axil_awready(awready), .s_axil_wdata(wdata), .s_axil_wstrb(wstrb),
    .s_axil_wvalid(wvalid), .s_axil_wready(wready), .s_axil_bresp(bresp),
    .s_axil_bvalid(bvalid), .s_axil_bready(bready), .s_axil_araddr(araddr),
    .s_axil_arprot(arprot), .s_axil_arvalid(arvalid), .s_axil_arready(arready),
    .s_axil_rdata(rdata), .s_axil_rresp(rresp), .s_axil_rvalid(rvalid), .s_axil_rready(rready)
  );

  // Small register slave: 16 registers at 0x00 to 0x3C, SLVERR elsewhere
  reg [31:0] regs [0:15];
  int unsigned ready_pct = 100;
  bit          have_aw, have_w;
  reg [15:0]   aw_addr_q;
  reg [31:0]   w_data_q;
  reg [3:0]    w_strb_q;
  longint unsigned cycle;
  longint unsigned first_awvalid_cycle;
  longint unsigned reset_release_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      have_aw = 0;
      have_w = 0;
      reset_release_cycle <= cycle + 1;
      first_awvalid_cycle <= 0;
    end else begin
      if (awvalid && first_awvalid_cycle == 0) first_awvalid_cycle <= cycle;
      if (awvalid && awready) begin
        have_aw = 1;
        aw_addr_q = awaddr;
      end
      if (wvalid && wready) begin
        have_w = 1;
        w_data_q = wdata;
        w_strb_q = wstrb;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if (have_aw && have_w && !(bvalid && !bready)) begin
        if (aw_addr_q < 16'h40) begin
          for (int i = 0; i < 4; i++) if (w_strb_q[i]) regs[aw_addr_q[5:2]][8 * i +: 8] = w_data_q[8 * i +: 8];
          bresp <= 2'b00;
        end else bresp <= 2'b10;
        bvalid <= 1'b1;
        have_aw = 0;
        have_w = 0;
      end
      awready <= !have_aw && !(awvalid && awready) && $urandom_range(99) < ready_pct;
      wready <= !have_w && !(wvalid && wready) && $urandom_range(99) < ready_pct;

      if (rvalid && rready) rvalid <= 1'b0;
      if (arvalid && arready) begin
        rvalid <= 1'b1;
        rdata <= araddr < 16'h40 ? regs[araddr[5:2]] : 32'hDEAD_BEEF;
        rresp <= araddr < 16'h40 ? 2'b00 : 2'b10;
        arready <= 1'b0;
      end else begin
        arready <= !rvalid && $urandom_range(99) < ready_pct;
      end
    end
  end

  string failure = "";

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
    $display("tb_axil_selftest: error: %s", reason);
  endfunction

  initial begin
    bit [1:0] resp;
    bit [31:0] data;
    bit [31:0] expected [0:15];
    bit [15:0] addrs[$];
    bit [31:0] values[$];
    bit [31:0] got[$];
    bit [1:0] resps[$];
    longint unsigned t0;

    // Access in the first cycle after reset
    $display("tb_axil_selftest: access at reset exit");
    fork
      u_master.write32(16'h0004, 32'h1111_2222, resp);
      begin
        repeat (5) @(posedge clk);
        rst <= 1'b0;
      end
    join
    if (resp != 2'b00) fail("write at reset exit not OKAY");
    if (first_awvalid_cycle != reset_release_cycle)
      fail($sformatf("AWVALID in cycle %0d, reset released for cycle %0d", first_awvalid_cycle,
                     reset_release_cycle));
    expected[1] = 32'h1111_2222;

    // Random delays on both sides
    $display("tb_axil_selftest: random writes and reads");
    u_master.max_valid_delay = 3;
    u_master.max_ready_delay = 3;
    ready_pct = 50;
    for (int i = 0; i < 16; i++) begin
      expected[i] = $urandom;
      u_master.write32_expect(i * 4, expected[i]);
    end
    for (int i = 0; i < 16; i++) u_master.read32_expect(i * 4, expected[i]);
    u_master.write32(16'h0008, 32'hAABB_CCDD, resp, 4'b0101);
    expected[2] = {expected[2][31:24], 8'hBB, expected[2][15:8], 8'hDD};
    u_master.read32_expect(16'h0008, expected[2]);

    // Unmapped address
    $display("tb_axil_selftest: error responses");
    u_master.write32_expect(16'h1000, 32'h0, 2'b10);
    u_master.read32_expect(16'h1000, 32'h0, 2'b10);

    // Back to back against an always-ready slave
    $display("tb_axil_selftest: back to back");
    u_master.max_valid_delay = 0;
    u_master.max_ready_delay = 0;
    ready_pct = 100;
    for (int i = 0; i < 8; i++) begin
      addrs.push_back(i * 4);
      values.push_back(32'h100 + i);
      expected[i] = 32'h100 + i;
    end
    @(posedge clk);
    t0 = cycle;
    u_master.write32_pipelined(addrs, values, resps);
    $display("tb_axil_selftest: 8 pipelined writes in %0d cycles", cycle - t0);
    foreach (resps[i]) if (resps[i] != 2'b00) fail("pipelined write not OKAY");
    if (resps.size() != 8) fail("pipelined writes lost a response");
    u_master.read32_pipelined(addrs, got, resps);
    foreach (got[i]) if (got[i] != expected[i]) fail($sformatf("pipelined read %0d gave %h", i, got[i]));

    if (u_master.errors != 0) fail($sformatf("%0d unexpected responses", u_master.errors));
    if (failure == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end

  initial begin
    #1ms;
    $display("TEST FAILED: time-out");
    $finish;
  end
endmodule
