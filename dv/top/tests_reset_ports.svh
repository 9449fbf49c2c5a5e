// Port accesses in the first cycle after reset

  localparam int unsigned     PORT_QPN = 16'h0090;
  localparam int unsigned     PORT_PEER_QPN = 16'h00C0;
  localparam int unsigned     PORT_STRAY_QPN = 16'h0055;
  localparam longint unsigned PORT_CTX_AREA = 64'h0000_0000_1000_0000;
  localparam longint unsigned PORT_RESP_AREA = 64'h0000_0000_1800_0000;

  bytes_t      port_payload[bit [23:0]];
  qp_cfg_t     port_cfg;
  longint unsigned port_ctx_base;
  int unsigned port_ssn;

  // Cycle of the first handshake on each port, counted from 1 in the first cycle after rst falls
  int unsigned port_cycle;
  int unsigned port_aw_at;
  int unsigned port_w_at;
  int unsigned port_ar_at;
  int unsigned port_rx_at;

  always @(posedge clk) begin
    if (rst) begin
      port_cycle = 0;
      port_aw_at = 0;
      port_w_at = 0;
      port_ar_at = 0;
      port_rx_at = 0;
    end else begin
      port_cycle++;
      if (port_aw_at == 0 && u_dut.axil_awvalid && u_dut.axil_awready) port_aw_at = port_cycle;
      if (port_w_at == 0 && u_dut.axil_wvalid && u_dut.axil_wready) port_w_at = port_cycle;
      if (port_ar_at == 0 && u_dut.axil_arvalid && u_dut.axil_arready) port_ar_at = port_cycle;
      if (port_rx_at == 0 && u_dut.rx_tvalid && u_dut.rx_tready) port_rx_at = port_cycle;
    end
  end

  // Post one WQE on the port test QP and keep the payload of each packet
  function automatic void port_post(int unsigned op, int unsigned len, bit signaled);
    sq_wqe_t w;
    longint unsigned src;
    bytes_t data;
    int unsigned first;
    int unsigned pmtu;
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    port_ssn++;
    w.wr_id = 64'hB0_0000 + port_ssn;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = signaled;
    src = u_dut.u_host.alloc_data(len, $urandom % 16);
    data = random_bytes(len);
    u_dut.u_host.load(src, data);
    model.load(0, src, data);
    w.laddr = u_dut.u_host.data_va(src);
    w.lkey = mr_key;
    first = model.pkts.size();
    u_dut.u_host.post_send(PORT_QPN, w);
    model.post_send(0, PORT_QPN, w);
    pmtu = pmtu_bytes(port_cfg.pmtu_code);
    for (int unsigned k = first; k < model.pkts.size(); k++) begin
      bytes_t slice;
      for (int unsigned i = 0; i < model.pkts[k].payload_len; i++) slice.push_back(data[(k - first) * pmtu + i]);
      port_payload[model.pkts[k].psn] = slice;
    end
  endfunction

  // Context of the port test QP at the base the engine will read it from
  task automatic port_create_qp();
    port_cfg = peer_cfg(PORT_QPN, PORT_PEER_QPN);
    port_cfg.pmtu_code = `BSR_PMTU_1024;
    port_cfg.sq_psn = $urandom;
    port_cfg.ack_timeout = 20;
    u_dut.u_host.create_qp(port_cfg);
    model.add_qp(0, port_cfg);
    port_payload.delete();
    port_ssn = 0;

    // Copy the context when the engine still reads contexts at the reset base
    if (port_ctx_base != PORT_CTX_AREA) begin
      for (int i = 0; i < `BSR_CTX_BYTES; i++)
        u_dut.u_host.u_mem.write_byte(port_ctx_base + PORT_QPN * `BSR_CTX_BYTES + i,
                                      u_dut.u_host.u_mem.read_byte(PORT_CTX_AREA + PORT_QPN * `BSR_CTX_BYTES + i));
    end
  endtask

  // Configuration after reset, leaving out what the first-cycle access already wrote
  task automatic port_configure(input string kind);
    mr_t mr;
    u_dut.u_mac.rate_gbps = LINE_GBPS;
    if (!port_has(kind, "write") && !port_has(kind, "doorbell"))
      u_dut.u_host.reg_write(`BSR_REG_CTX_BASE_LO, port_ctx_base[31:0]);
    u_dut.u_host.reg_write(`BSR_REG_CTX_BASE_HI, port_ctx_base[63:32]);
    u_dut.u_host.reg_write(`BSR_REG_RESP_BASE_LO, PORT_RESP_AREA[31:0]);
    u_dut.u_host.reg_write(`BSR_REG_RESP_BASE_HI, PORT_RESP_AREA[63:32]);
    u_dut.u_host.add_mr(1, 8'h3C, 24'd1, 4'b1111, mr_key, mr);
    void'(model.add_mr(0, 1, mr));
    u_dut.u_host.add_cq(SEND_CQN, 10);
    u_dut.u_host.add_cq(RECV_CQN, 10);
    u_dut.u_host.enable(1);
  endtask

  // Take the engine's next request and check it against the model
  task automatic port_expect(input string what, input bit [23:0] psn, output bit ok);
    bsr_tb_frame f;
    pkt_t want;
    bytes_t none;
    int errors_before;
    ok = 0;
    u_link.a2b.take(f, 20000);
    if (f == null) begin
      fail($sformatf("%s: no frame within 20000 cycles, expected PSN %h", what, psn));
      return;
    end
    if (!model.request_at(0, PORT_QPN, psn, want)) begin
      fail($sformatf("%s: the model has no request at PSN %h", what, psn));
      return;
    end
    errors_before = errors;
    check_request(f, want, port_payload.exists(psn) ? port_payload[psn] : none);
    note($sformatf("%s: %s", what, roce_summary(f.data)));
    ok = errors == errors_before;
  endtask

  function automatic void port_ack(bit [23:0] psn, bit [23:0] msn);
    roce_hdr_t h;
    bytes_t none;
    h = peer_header(PORT_QPN, OP_ACKNOWLEDGE, psn);
    h.msn = msn;
    u_link.b2a.inject(build_roce(h, none));
    note($sformatf("peer sends ACK psn %h msn %0d", psn, msn));
    void'(model.acknowledge(0, PORT_QPN, psn, msn));
  endfunction

  // Send every request the model holds from this PSN on, acknowledge them, and check the completions
  task automatic port_traffic(input string step, input bit [23:0] from_psn);
    bit ok;
    bit [23:0] psn;
    bit [23:0] end_psn;
    psn = from_psn;
    port_post(`BSR_WQE_SEND, 100, 1);
    port_post(`BSR_WQE_SEND, 2500, 1);
    port_post(`BSR_WQE_SEND_IMM, 0, 1);
    u_dut.u_host.ring_sq(PORT_QPN);
    end_psn = port_cfg.sq_psn + model.pkts.size();
    while (psn != end_psn) begin
      port_expect(step, psn, ok);
      if (!ok) return;
      psn++;
    end
    port_ack(psn - 24'd1, port_ssn);
    expect_completions(step, 2000);
    gbn_quiet(step, 3000);
  endtask

  // Accesses of each case; the last one uses every port at once
  function automatic bit port_has(string kind, string access);
    return kind == access || (kind == "all" && access != "write");
  endfunction

  // Assert reset, queue the accesses while it is held, and release it
  task automatic port_reset(input string kind);
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    bit [31:0] data;
    bit [31:0] stat;
    roce_hdr_t h;

    rst_req <= 1'b1;
    repeat (3) @(posedge clk);
    u_dut.u_host.clear_state();
    model = new();
    model.name = {test_name, " model"};
    port_ctx_base = port_has(kind, "doorbell") ? 64'h0 : PORT_CTX_AREA;
    repeat (8) @(posedge clk);

    // A Send for a QP in RESET, on the receive port in the first cycle
    if (port_has(kind, "frame")) begin
      h = peer_header(PORT_STRAY_QPN, OP_SEND_ONLY, 24'h000010);
      h.ackreq = 1;
      u_dut.u_mac.rx_at_reset_exit = 1;
      u_link.b2a.inject(build_roce(h, random_bytes(32)));
    end

    // A zero-length unsignaled Send, rung while the contexts still sit at the reset base of 0
    if (port_has(kind, "doorbell")) begin
      port_create_qp();
      port_post(`BSR_WQE_SEND, 0, 0);
    end

    write_resp = `BSR_RESP_OKAY;
    read_resp = `BSR_RESP_OKAY;
    fork
      if (port_has(kind, "write")) u_dut.u_host.u_axil.write32(`BSR_REG_CTX_BASE_LO, PORT_CTX_AREA[31:0], write_resp);
      if (port_has(kind, "doorbell")) u_dut.u_host.u_axil.write32(`BSR_REG_DB_SQ, {16'd1, PORT_QPN[15:0]}, write_resp);
      if (port_has(kind, "read")) u_dut.u_host.u_axil.read32(`BSR_REG_ID, data, read_resp);
      begin
        @(negedge rst);
        @(posedge clk);
        #0;
        if ((port_has(kind, "write") || port_has(kind, "doorbell")) && (!u_dut.axil_awvalid || !u_dut.axil_wvalid))
          fail("no register write in the first cycle after reset");
        if (port_has(kind, "read") && !u_dut.axil_arvalid) fail("no register read in the first cycle after reset");
        if (port_has(kind, "frame") && !u_dut.rx_tvalid) fail("no receive beat in the first cycle after reset");
        u_dut.u_mac.rx_at_reset_exit = 0;
      end
      rst_req <= 1'b0;
    join
    note($sformatf("%s in the first cycle: AW at %0d, W at %0d, AR at %0d, receive at %0d", kind, port_aw_at,
                   port_w_at, port_ar_at, port_rx_at));

    // Check the outcome of each access
    if (write_resp != `BSR_RESP_OKAY) fail($sformatf("register write answered %0d, expected OKAY", write_resp));
    if (read_resp != `BSR_RESP_OKAY) fail($sformatf("register read answered %0d, expected OKAY", read_resp));
    if (port_has(kind, "write")) begin
      if (port_aw_at != 2 || port_w_at != 2) fail("register write not taken in the second cycle after reset");
      u_dut.u_host.reg_read(`BSR_REG_CTX_BASE_LO, data);
      if (data != PORT_CTX_AREA[31:0]) fail($sformatf("CTX_BASE_LO reads %h after the write", data));
    end
    if (port_has(kind, "read")) begin
      if (port_ar_at != 2) fail("register read not taken in the second cycle after reset");
      if (data != `BSR_ID_VALUE) fail($sformatf("ID reads %h in the first access after reset", data));
    end
    if (port_has(kind, "doorbell") && port_aw_at < 2) fail("doorbell taken before the second cycle after reset");
    if (port_has(kind, "frame")) begin
      if (port_rx_at != 1) fail("receive beat not taken in the first cycle after reset");
      repeat (3000) @(posedge clk);
      u_dut.u_host.read_stat(`BSR_STAT_RX_FRAMES, stat);
      if (stat != 1) fail($sformatf("RX_FRAMES %0d after one frame, expected 1", stat));
      u_dut.u_host.read_stat(`BSR_STAT_RX_DROP_QP, stat);
      if (stat != 1) fail($sformatf("RX_DROP_QP %0d for a frame to a QP in RESET, expected 1", stat));
    end
  endtask

  // Configure and send on the port test QP, after the Send rung in the first cycle if there is one
  task automatic port_bring_up(input string kind, input string step);
    bit ok;
    if (!port_has(kind, "doorbell")) begin
      port_configure(kind);
      port_create_qp();
      port_traffic(step, port_cfg.sq_psn);
      return;
    end
    port_configure(kind);
    port_expect({step, ", Send rung in the first cycle"}, port_cfg.sq_psn, ok);
    port_ack(port_cfg.sq_psn, 1);
    port_traffic(step, port_cfg.sq_psn + 24'd1);
  endtask

  // One access alone in the first cycle after a quiet reset and after a reset in mid-traffic
  task automatic test_reset_port(input string kind);
    bit [23:0] psn;
    int unsigned ssn;
    bsr_tb_frame f;
    roce_hdr_t h;

    note($sformatf("%s after a quiet reset", kind));
    port_reset(kind);
    port_bring_up(kind, "after the quiet reset");

    // Long Sends in flight both ways when the reset comes
    psn = port_cfg.sq_psn + model.pkts.size();
    ssn = port_ssn;
    for (int k = 0; k < 6; k++) port_post(`BSR_WQE_SEND, 3000 + 100 * k, 1);
    u_dut.u_host.ring_sq(PORT_QPN);
    for (int k = 0; k < 4; k++) begin
      u_link.a2b.take(f, 20000);
      if (f == null) begin
        fail("no request before the reset in traffic");
        break;
      end
    end

    // A long frame half way through the receive port, and an ACK with two duplicates behind it
    u_dut.u_mac.back_to_back = 1;
    h = peer_header(PORT_STRAY_QPN, OP_SEND_ONLY, 24'h000020);
    u_link.b2a.inject(build_roce(h, random_bytes(1500)));
    for (int k = 0; k < 3; k++) port_ack(psn + 24'd2, ssn + 1);
    repeat (4) @(posedge clk);
    u_dut.u_mac.back_to_back = 0;
    if (!u_dut.rx_tvalid) fail("receive port idle when the reset comes");
    note($sformatf("reset after %0d frames sent", u_dut.tx_frames));

    note($sformatf("%s after a reset in traffic", kind));
    port_reset(kind);
    port_bring_up(kind, "after the reset in traffic");
    note($sformatf("%0d first cycles after reset seen by the reset checker", u_dut.u_dut.u_reset_check.resets_seen));
  endtask
