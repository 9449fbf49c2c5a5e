// Ordering, flush and recovery cases at the ports

  localparam int unsigned FLT_QPN = 16'h0120;
  localparam longint unsigned FLT_MSIX_ADDR = 64'h0000_0000_3FF0_0090;
  localparam bit [31:0] FLT_MSIX_DATA = 32'h6A17_0009;
  localparam int unsigned FLT_VECTOR = 9;
  localparam int unsigned FLT_EQN = 2;
  localparam bit [15:0] FLT_REG_PBA = 16'h1400;

  typedef struct {
    roce_hdr_t       h;
    longint unsigned at;
  } flt_frame_t;

  typedef struct {
    cqe_t            c;
    longint unsigned at;
  } flt_cqe_t;

  flt_frame_t flt_frames[$];
  flt_cqe_t   flt_cqes[$];

  // Take the completions of one CQ, stamped with the cycle they were seen
  task automatic flt_poll(input int unsigned cqn, input bit to_model);
    cqe_t c;
    int unsigned n = 0;
    while (u_dut.u_host.poll_cq(cqn, c)) begin
      flt_cqes.push_back('{c: c, at: cycle});
      note($sformatf("CQE %s", cqe_text(c)));
      if (to_model) void'(model.check_cqe(0, c));
      completions++;
      n++;
    end
    if (n != 0) u_dut.u_host.ring_cq(cqn);
  endtask

  // Collect engine frames and completions cycle by cycle
  task automatic flt_watch(input int unsigned cycles, input bit to_model = 1);
    longint unsigned stop_at;
    stop_at = cycle + cycles;
    while (cycle < stop_at) begin
      @(posedge clk);
      while (u_link.a2b.held.size() != 0) begin
        bsr_tb_frame f;
        roce_hdr_t h;
        bytes_t payload;
        string reason;
        u_link.a2b.take(f, 1);
        if (!parse_roce(f.data, h, payload, reason)) fail($sformatf("engine frame is not RoCEv2: %s", reason));
        else begin
          flt_frames.push_back('{h: h, at: cycle});
          note($sformatf("engine sends %s", roce_summary(f.data)));
        end
      end
      flt_poll(SEND_CQN, to_model);
      flt_poll(RECV_CQN, to_model);
    end
  endtask

  // Issue a command and poll its status for a bounded number of cycles
  task automatic flt_command(input int unsigned qpn, input bit [2:0] op, input bit [31:0] arg,
                             input int unsigned limit, output bit [31:0] status);
    longint unsigned start;
    u_dut.u_host.reg_write(`BSR_REG_CMD_QPN, qpn);
    u_dut.u_host.reg_write(`BSR_REG_CMD_ARG, arg);
    u_dut.u_host.reg_write(`BSR_REG_CMD_OP, op);
    start = cycle;
    do u_dut.u_host.reg_read(`BSR_REG_CMD_STATUS, status);
    while (!status[`BSR_CMDST_DONE] && !status[`BSR_CMDST_ERROR] && cycle - start < limit);
    note($sformatf("command %0d on QP %0h: status %h after %0d cycles", op, qpn, status, cycle - start));
  endtask

  function automatic bit is_request(bit [7:0] opcode);
    return opcode < OP_READ_RESPONSE_FIRST || opcode == OP_COMPARE_SWAP || opcode == OP_FETCH_ADD;
  endfunction

  // Start of the next data buffer, for error ranges on a buffer that gbn_post allocates
  function automatic longint unsigned flt_next_data();
    return (u_dut.u_host.data_next + 255) & ~longint'(255);
  endfunction

  // One Send acknowledged, so that the QP is cached and its session warm
  task automatic flt_warm_up(input qp_cfg_t cfg);
    longint unsigned at;
    bit ok;
    gbn_post(`BSR_WQE_SEND, 64, 64'hE0FF);
    u_dut.u_host.ring_sq(GBN_QPN);
    gbn_expect("warm-up Send", cfg.sq_psn, 20000, at, ok);
    gbn_respond("ACK", 8'h00, cfg.sq_psn, 1);
    gbn_completions("warm-up Send acknowledged", 20000, 500);
  endtask

  // Two placements into overlapping bytes, the first held in host memory
  task automatic test_fault_overlap(input string kind);
    longint unsigned x;
    bit [23:0] p;
    byte unsigned first_value;
    byte unsigned want;
    byte unsigned got;
    bit acked;
    bsr_tb_frame f;

    setup();
    rd_open_qp(FLT_QPN, `BSR_PMTU_256);
    p = rd_next_psn[FLT_QPN];
    x = u_dut.u_host.alloc_data(512, 0);

    // Receive WQEs over the buffer for the Sends
    if (kind == "send_write" || kind == "write_send") begin
      rq_wqe_t r;
      r = '{wr_id: 64'hE100, laddr: u_dut.u_host.data_va(kind == "send_write" ? x : x + 2), lkey: mr_key,
            len: 256};
      u_dut.u_host.post_recv(FLT_QPN, r);
      model.post_recv(0, FLT_QPN, r);
      u_dut.u_host.ring_rq(FLT_QPN);
      rd_watch_addr.push_back(x);
      rd_watch_len.push_back(256);
      repeat (3000) @(posedge clk);
    end

    // Hold the first placement 800 cycles past the second
    u_dut.u_host.u_mem.hold_writes(x, x + 2, 800);
    if (kind == "send_write") rd_send(FLT_QPN, 3);
    else rd_write(FLT_QPN, u_dut.u_host.data_va(x), 3);
    first_value = model.src_byte(0, x + 2);
    if (kind == "write_send") rd_send(FLT_QPN, 252);
    else rd_write(FLT_QPN, u_dut.u_host.data_va(x + 2), 252);
    want = model.src_byte(0, x + 2);
    note($sformatf("%s: PSN %h places 3 bytes at %h, PSN %h places 252 bytes at %h; byte %h: first %02h, second %02h",
                   kind, p, x, p + 24'd1, x + 2, x + 2, first_value, want));
    if (want == first_value) fail("both messages carry the same value at the shared byte, so the case shows nothing");

    // The ACK of the second request is sent only after its data is in host memory
    acked = 0;
    while (!acked) begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 20000);
      if (f == null) begin
        fail($sformatf("no ACK of PSN %h", p + 24'd1));
        break;
      end
      rd_check_frame(f);
      if (parse_roce(f.data, h, payload, reason) && h.opcode == OP_ACKNOWLEDGE && h.syndrome[7:5] == 0 &&
          psn_le(p + 24'd1, h.psn)) begin
        acked = 1;
        got = u_dut.u_host.u_mem.read_byte(x + 2);
        note($sformatf("ACK of PSN %h sent, byte %h holds %02h", h.psn, x + 2, got));
        if (got != want)
          fail($sformatf("byte %h holds %02h when the ACK of PSN %h is sent, expected %02h of the second message",
                         x + 2, got, h.psn, want));
      end
    end

    rd_drain("after both messages", 3000);
    expect_completions("receive completions", 2000);
    repeat (2000) @(posedge clk);
    got = u_dut.u_host.u_mem.read_byte(x + 2);
    if (got != want) fail($sformatf("byte %h ends with %02h, expected %02h of the second message", x + 2, got, want));
    rd_check_memory();
  endtask

  // Two Reads into overlapping local buffers; the first Read's placement is held
  task automatic test_fault_overlap_read();
    roce_hdr_t req[2];
    peer_rsp_t rsp[$];
    longint unsigned y;
    bit ok;
    bit seen;
    int unsigned bad;
    bit [23:0] s;

    rd_setup(16, `BSR_PMTU_256, 14);
    s = rd_cfg.sq_psn;
    y = u_dut.u_host.alloc_data(512, 0);
    for (int k = 0; k < 2; k++) begin
      sq_wqe_t w;
      w = '{default: '0};
      w.opcode = `BSR_WQE_READ;
      w.len = 256;
      w.wr_id = 64'hAD10_0000 + k + 1;
      w.lkey = mr_key;
      w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
      w.laddr = u_dut.u_host.data_va(y + 128 * k);
      w.raddr = PEER_VA + 64'h1000 * (k + 1);
      w.rkey = PEER_RKEY;
      u_dut.u_host.post_send(RD_QPN, w);
      model.post_send(0, RD_QPN, w);
      rd_wqes.push_back(w);
    end
    u_dut.u_host.ring_sq(RD_QPN);
    note($sformatf("Read of 256 bytes into %h, then one into %h", y, y + 128));
    rd_expect("first Read", s, 20000, req[0], ok);
    rd_expect("second Read", s + 24'd1, 20000, req[1], ok);

    // Hold the first Read's placement, answer both in order
    u_dut.u_host.u_mem.hold_writes(y, y + 128, 800);
    for (int k = 0; k < 2; k++) begin
      peer_read(req[k], k + 1, k + 1, rsp);
      peer_deliver(rsp[0]);
      repeat (10) @(posedge clk);
    end

    // When the second Read's CQE appears its buffer holds its own data
    seen = 0;
    for (int n = 0; n < 20000 && !seen; n++) begin
      cqe_t c;
      @(posedge clk);
      while (u_dut.u_host.poll_cq(SEND_CQN, c)) begin
        completions++;
        void'(model.check_cqe(0, c));
        note($sformatf("CQE %s", cqe_text(c)));
        if (c.wqe_idx == 1) begin
          seen = 1;
          bad = 0;
          for (longint unsigned a = y + 128; a < y + 384; a++) begin
            byte unsigned want;
            void'(model.expected_byte(0, a, want));
            if (u_dut.u_host.u_mem.read_byte(a) != want) bad++;
          end
          note($sformatf("second Read's CQE written with %0d of its 256 bytes wrong", bad));
          if (bad != 0)
            fail($sformatf("the second Read's CQE is written while %0d bytes of its buffer hold other data", bad));
        end
      end
    end
    if (!seen) fail("no CQE for the second Read");
    u_dut.u_host.ring_cq(SEND_CQN);
    expect_completions("both Reads", 3000);
    req_quiet("after the Reads", 3000);
    req_check_memory();
  endtask

  // Two Fetch-and-Adds into one local buffer; the first result is held
  task automatic test_fault_overlap_atomic();
    roce_hdr_t req[2];
    longint unsigned y;
    bit ok;
    bit seen;
    bit [63:0] want;
    bit [23:0] s;

    rd_setup(16, `BSR_PMTU_256, 14);
    s = rd_cfg.sq_psn;
    y = u_dut.u_host.alloc_data(8, 0);
    model.watch(0, y, y + 8);
    for (int k = 0; k < 2; k++) begin
      sq_wqe_t w;
      w = '{default: '0};
      w.opcode = `BSR_WQE_FETCH_ADD;
      w.len = 8;
      w.wr_id = 64'hAD20_0000 + k + 1;
      w.lkey = mr_key;
      w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
      w.laddr = u_dut.u_host.data_va(y);
      w.raddr = PEER_VA + 64'h10000;
      w.rkey = PEER_RKEY;
      w.swap = 64'h1_0000_0001;
      u_dut.u_host.post_send(RD_QPN, w);
      model.post_send(0, RD_QPN, w);
      rd_wqes.push_back(w);
    end
    u_dut.u_host.ring_sq(RD_QPN);
    note($sformatf("two Fetch-and-Adds on one remote word, both results into %h", y));
    rd_expect("first Fetch-and-Add", s, 20000, req[0], ok);
    rd_expect("second Fetch-and-Add", s + 24'd1, 20000, req[1], ok);

    // Hold only the first result write: the hold is cleared before the second answer
    u_dut.u_host.u_mem.hold_writes(y, y + 8, 800);
    peer_deliver(peer_atomic(req[0], 1));
    repeat (200) @(posedge clk);
    u_dut.u_host.u_mem.clear_holds();
    peer_deliver(peer_atomic(req[1], 2));

    // When the second CQE appears the buffer holds the second original value
    seen = 0;
    for (int n = 0; n < 20000 && !seen; n++) begin
      cqe_t c;
      @(posedge clk);
      while (u_dut.u_host.poll_cq(SEND_CQN, c)) begin
        completions++;
        void'(model.check_cqe(0, c));
        note($sformatf("CQE %s", cqe_text(c)));
        if (c.wqe_idx == 1) begin
          seen = 1;
          for (int i = 0; i < 8; i++) begin
            byte unsigned b;
            void'(model.expected_byte(0, y + i, b));
            want[8 * i +: 8] = b;
          end
          note($sformatf("second CQE written with %h at %h, expected %h", u_dut.u_host.u_mem.read64(y), y, want));
          if (u_dut.u_host.u_mem.read64(y) != want)
            fail($sformatf("the second Fetch-and-Add's CQE is written while %h holds %h, expected %h", y,
                           u_dut.u_host.u_mem.read64(y), want));
        end
      end
    end
    if (!seen) fail("no CQE for the second Fetch-and-Add");
    u_dut.u_host.ring_cq(SEND_CQN);
    expect_completions("both Fetch-and-Adds", 3000);
    req_quiet("after the Fetch-and-Adds", 3000);
    req_check_memory();
  endtask

  // Requests of WQEs flushed by ERROR must not follow the command
  task automatic test_fault_err_requests(input int unsigned delay);
    qp_cfg_t cfg;
    bit error;
    longint unsigned done_at;
    longint unsigned flush_at[int unsigned];
    int unsigned late = 0;

    err_setup(7, 7, 4, 64, cfg);
    flt_warm_up(cfg);
    u_dut.u_host.u_mem.set_latency(150, 20);
    gbn_post(`BSR_WQE_SEND, 1536, 64'hE201);
    gbn_post(`BSR_WQE_READ, 700, 64'hE202);
    gbn_post(`BSR_WQE_WRITE, 300, 64'hE203);
    gbn_post(`BSR_WQE_FETCH_ADD, 8, 64'hE204);
    gbn_post(`BSR_WQE_SEND, 100, 64'hE205);
    u_dut.u_host.ring_sq(GBN_QPN);
    note($sformatf("five WQEs, %0d request packets, rung; ERROR %0d cycles later", model.pkts.size() - 1, delay));
    repeat (delay) @(posedge clk);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    done_at = cycle;
    note("ERROR done");
    model.fail_wqe(0, GBN_QPN, 2, `BSR_ST_WR_FLUSH_ERR);
    flt_watch(6000);
    if (model.pending_cqes() != 0) fail($sformatf("%0d flush CQEs missing", model.pending_cqes()));

    // No request after the command, and none of a WQE after its flush CQE
    foreach (flt_cqes[k]) flush_at[flt_cqes[k].c.wqe_idx] = flt_cqes[k].at;
    foreach (flt_frames[k]) begin
      int index;
      int unsigned wqe;
      if (!is_request(flt_frames[k].h.opcode)) continue;
      index = gbn_index(flt_frames[k].h.psn);
      wqe = index < 0 ? 0 : model.pkts[index].ssn - 1;
      if (flt_frames[k].at > done_at + 40) begin
        late++;
        if (late <= 4)
          fail($sformatf("request PSN %h of WQE %0d sent %0d cycles after ERROR was done", flt_frames[k].h.psn, wqe,
                         flt_frames[k].at - done_at));
      end
      if (flush_at.exists(wqe) && flt_frames[k].at > flush_at[wqe])
        fail($sformatf("request PSN %h of WQE %0d sent %0d cycles after its flush CQE", flt_frames[k].h.psn, wqe,
                       flt_frames[k].at - flush_at[wqe]));
    end
    note($sformatf("%0d frames, %0d requests after ERROR", flt_frames.size(), late));
  endtask

  // A failed payload read moves the QP to ERR; the Send rung with it must not leave
  task automatic test_fault_err_payload();
    qp_cfg_t cfg;
    longint unsigned lo;
    longint unsigned first_cqe;

    err_setup(7, 7, 4, 64, cfg);
    flt_warm_up(cfg);
    u_dut.u_host.u_mem.set_latency(150, 2);
    lo = flt_next_data();
    u_dut.u_host.u_mem.add_error_range(0, lo, lo + 16 + 200, `BSR_RESP_SLVERR);
    gbn_post(`BSR_WQE_SEND, 200, 64'hE301);
    gbn_post(`BSR_WQE_SEND, 100, 64'hE302);
    u_dut.u_host.ring_sq(GBN_QPN);
    note("Send whose payload read fails, then a Send rung with it");
    model.fail_wqe(0, GBN_QPN, 2, `BSR_ST_LOC_QP_OP_ERR);
    flt_watch(6000);
    if (model.pending_cqes() != 0) fail($sformatf("%0d CQEs missing", model.pending_cqes()));
    first_cqe = flt_cqes.size() != 0 ? flt_cqes[0].at : cycle;
    foreach (flt_frames[k]) begin
      if (!is_request(flt_frames[k].h.opcode)) continue;
      if (flt_frames[k].at > first_cqe)
        fail($sformatf("request PSN %h sent %0d cycles after the error CQE of the first Send", flt_frames[k].h.psn,
                       flt_frames[k].at - first_cqe));
    end
    note($sformatf("%0d frames", flt_frames.size()));
  endtask

  // A failed placement write reported at its own PSN
  task automatic test_fault_nak_psn(input bit lose);
    qp_cfg_t cfg;
    longint unsigned addr[3];
    roce_hdr_t h;
    bit [23:0] p;
    int unsigned naks = 0;

    err_setup(7, 7, 4, 4, cfg);
    p = cfg.rq_psn;
    foreach (addr[k]) addr[k] = u_dut.u_host.alloc_data(128, 0);

    // Write at p with AckReq, answered
    h = peer_header(GBN_QPN, OP_WRITE_ONLY, p);
    h.ackreq = 1;
    h.va = u_dut.u_host.data_va(addr[0]);
    h.rkey = mr_key;
    h.dmalen = 100;
    u_link.b2a.inject(build_roce(h, random_bytes(100)));
    flt_watch(3000);
    if (flt_frames.size() != 1 || flt_frames[0].h.opcode != OP_ACKNOWLEDGE || flt_frames[0].h.psn != p ||
        flt_frames[0].h.syndrome[7:5] != 0 || flt_frames[0].h.msn != 1)
      fail($sformatf("expected one ACK of PSN %h with MSN 1 for the first Write", p));
    flt_frames.delete();

    // Write at p+1 without AckReq, its placement failing 1,500 cycles late, then an AckReq
    u_dut.u_host.u_mem.hold_writes(addr[1], addr[1] + 100, 1500);
    u_dut.u_host.u_mem.add_error_range(1, addr[1], addr[1] + 100, `BSR_RESP_SLVERR);
    h.psn = p + 24'd1;
    h.ackreq = 0;
    h.va = u_dut.u_host.data_va(addr[1]);
    u_link.b2a.inject(build_roce(h, random_bytes(100)));
    h.psn = lose ? p + 24'd3 : p + 24'd2;
    h.ackreq = 1;
    h.va = u_dut.u_host.data_va(addr[2]);
    u_link.b2a.inject(build_roce(h, random_bytes(100)));
    note($sformatf("Write at %h fails in host memory, Write at %h with AckReq%s", p + 24'd1, h.psn,
                   lose ? ", PSN before it lost" : ""));
    flt_watch(6000);

    // One NAK with remote operation error naming the failed request
    foreach (flt_frames[k]) begin
      roce_hdr_t a;
      a = flt_frames[k].h;
      if (a.opcode != OP_ACKNOWLEDGE) fail($sformatf("engine sent opcode %02h", a.opcode));
      else if (a.syndrome != 8'h63)
        fail($sformatf("engine sent syndrome %02h at PSN %h MSN %0d, which acknowledges the failed Write at %h",
                       a.syndrome, a.psn, a.msn, p + 24'd1));
      else begin
        naks++;
        if (a.psn != p + 24'd1 || a.msn != 1)
          fail($sformatf("NAK with remote operation error at PSN %h MSN %0d, expected PSN %h MSN 1", a.psn, a.msn,
                         p + 24'd1));
      end
    end
    if (naks != 1) fail($sformatf("%0d NAKs with remote operation error, expected 1", naks));
  endtask

  // A message for a masked vector waits in the Pending Bit Array until the unmask
  task automatic test_fault_msix_pending();
    qp_cfg_t cfg;
    bit [255:0] e;
    bit [15:0] entry;
    bit [31:0] data;
    bit [1:0] resp;
    bit [7:0] kind;
    bit [23:0] source;
    bit found;
    int unsigned mark;
    int unsigned writes;
    longint unsigned unmask_at;
    longint unsigned sent_at;

    err_setup(7, 7, 4, 4, cfg);

    // EQ 2 on vector 9, which stays masked
    eq_base[FLT_EQN] = u_dut.u_host.alloc_ring(`BSR_EQE_BYTES << 4);
    eq_log[FLT_EQN] = 4;
    eq_cons[FLT_EQN] = 0;
    u_dut.u_host.zero(eq_base[FLT_EQN], `BSR_EQE_BYTES << 4);
    e = '0;
    e[`BSR_EQE_T_BASE] = eq_base[FLT_EQN];
    e[`BSR_EQE_T_LOG] = 4;
    e[`BSR_EQE_T_VEC] = FLT_VECTOR;
    e[`BSR_EQE_T_VALID] = 1'b1;
    e[`BSR_EQE_T_MSIX_EN] = 1'b1;
    u_dut.u_host.table_write(`BSR_TBL_EQ, FLT_EQN, e);
    entry = `BSR_REG_MSIX_BASE + 16 * FLT_VECTOR;
    u_dut.u_host.reg_write(entry, FLT_MSIX_ADDR[31:0]);
    u_dut.u_host.reg_write(entry + 4, FLT_MSIX_ADDR[63:32]);
    u_dut.u_host.reg_write(entry + 8, FLT_MSIX_DATA);
    u_dut.u_host.reg_write(entry + 12, 32'h1);

    // Receive CQ reports to EQ 2; arm both
    route_cq(RECV_CQN, FLT_EQN);
    u_dut.u_host.ring_cq(RECV_CQN, `BSR_DB_ARM_NEXT);
    u_dut.u_host.reg_write(`BSR_REG_DB_EQ, {16'd0, `BSR_DB_ARM_NEXT, 8'd0, 6'(FLT_EQN)});
    mark = u_dut.u_host.u_mem.write_log.size();

    // One receive completion raises an EQE of type 0
    err_post_recvs(GBN_QPN, 1, 64'hE400);
    peer_send(GBN_QPN, cfg.rq_psn, 64);
    expect_completions("receive completion", 1000);
    found = 0;
    for (int n = 0; n < 50 && !found; n++) begin
      repeat (100) @(posedge clk);
      found = poll_eq(FLT_EQN, kind, source);
    end
    if (!found) fail("no EQE on EQ 2");
    else if (kind != `BSR_EQE_COMPLETION || source != RECV_CQN)
      fail($sformatf("EQE type %0d source %0h, expected type 0 source %0h", kind, source, RECV_CQN));
    else note("EQE of type 0 written while the vector is masked");
    repeat (2000) @(posedge clk);

    // No message while masked, and the pending bit set
    writes = 0;
    for (int k = mark; k < u_dut.u_host.u_mem.write_log.size(); k++)
      if (u_dut.u_host.u_mem.write_log[k].addr < FLT_MSIX_ADDR + 4 &&
          u_dut.u_host.u_mem.write_log[k].addr + u_dut.u_host.u_mem.write_log[k].len > FLT_MSIX_ADDR)
        writes++;
    if (writes != 0) fail($sformatf("%0d MSI-X writes while the vector is masked", writes));
    u_dut.u_host.u_axil.read32(FLT_REG_PBA, data, resp);
    note($sformatf("Pending Bit Array word 0 reads %h, response %0d", data, resp));
    if (resp != `BSR_RESP_OKAY || !data[FLT_VECTOR])
      fail($sformatf("Pending Bit Array word 0 reads %h with response %0d, expected bit %0d set", data, resp,
                     FLT_VECTOR));

    // Unmask: exactly one message with the entry's address and data
    mark = u_dut.u_host.u_mem.write_log.size();
    u_dut.u_host.reg_write(entry + 12, 32'h0);
    unmask_at = cycle;
    repeat (3000) @(posedge clk);
    writes = 0;
    sent_at = 0;
    for (int k = mark; k < u_dut.u_host.u_mem.write_log.size(); k++) begin
      if (u_dut.u_host.u_mem.write_log[k].addr < FLT_MSIX_ADDR + 4 &&
          u_dut.u_host.u_mem.write_log[k].addr + u_dut.u_host.u_mem.write_log[k].len > FLT_MSIX_ADDR) begin
        writes++;
        if (sent_at == 0) sent_at = u_dut.u_host.u_mem.write_log[k].cycle;
      end
    end
    note($sformatf("%0d MSI-X writes in the 3,000 cycles after the unmask", writes));
    if (writes != 1) fail($sformatf("%0d MSI-X writes after the unmask, expected 1", writes));
    else begin
      if (sent_at - unmask_at > 1000)
        fail($sformatf("MSI-X write landed %0d cycles after the unmask", sent_at - unmask_at));
      if (u_dut.u_host.u_mem.read32(FLT_MSIX_ADDR) != FLT_MSIX_DATA)
        fail($sformatf("MSI-X address holds %h, expected %h", u_dut.u_host.u_mem.read32(FLT_MSIX_ADDR),
                       FLT_MSIX_DATA));
    end
    u_dut.u_host.u_axil.read32(FLT_REG_PBA, data, resp);
    if (resp != `BSR_RESP_OKAY || data[FLT_VECTOR])
      fail($sformatf("Pending Bit Array word 0 reads %h with response %0d after the message, expected bit %0d clear",
                     data, resp, FLT_VECTOR));
  endtask

  // INVALIDATE after a Send First without AckReq and a move to ERR
  task automatic test_fault_invalidate_send_first();
    qp_cfg_t cfg;
    roce_hdr_t h;
    bit error;
    bit [31:0] status;

    err_setup(7, 7, 4, 4, cfg);
    err_post_recvs(GBN_QPN, 2, 64'hE500);
    repeat (2000) @(posedge clk);
    h = peer_header(GBN_QPN, OP_SEND_FIRST, cfg.rq_psn);
    h.ackreq = 0;
    u_link.b2a.inject(build_roce(h, random_bytes(256)));
    repeat (3000) @(posedge clk);

    // Both receive WQEs flush, the bound one first
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    model_flush_rq(model, 0, GBN_QPN);
    err_completions("receive flush", 40000, 1000);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_MODIFY, `BSR_QPS_RESET, error);
    flt_command(GBN_QPN, `BSR_CMD_INVALIDATE, 0, 200000, status);
    if (!status[`BSR_CMDST_DONE] || status[`BSR_CMDST_ERROR])
      fail($sformatf("INVALIDATE not done after 200,000 cycles, CMD_STATUS %h", status));
  endtask

  // Six QPs with chains that mix Reads and Atomics with Sends and Writes, each answered in order by
  // groups of QPs with a fixed gap between frames. A read length of 0 varies it along the chain.
  task automatic test_fault_resp_search(input int unsigned group, input int unsigned gap,
                                        input int unsigned read_len);
    localparam int unsigned NQP = 6;
    localparam int unsigned QPN_BASE = 16'h0140;
    localparam int unsigned PEER_QPN_BASE = 16'h01C0;
    int unsigned pattern[16] = '{`BSR_WQE_READ, `BSR_WQE_SEND, `BSR_WQE_FETCH_ADD, `BSR_WQE_READ, `BSR_WQE_READ,
                                 `BSR_WQE_WRITE, `BSR_WQE_CMP_SWAP, `BSR_WQE_READ, `BSR_WQE_SEND, `BSR_WQE_READ,
                                 `BSR_WQE_FETCH_ADD, `BSR_WQE_WRITE, `BSR_WQE_READ, `BSR_WQE_SEND,
                                 `BSR_WQE_READ, `BSR_WQE_FETCH_ADD};
    int unsigned ops[NQP][$];
    sq_wqe_t wqes[NQP][$];
    roce_hdr_t req[NQP][$];
    int unsigned qpns[$];
    int unsigned total = 0;
    int unsigned taken = 0;
    int unsigned resent = 0;
    stat_vec_t stat;
    bsr_tb_frame f;

    setup();
    u_dut.u_host.u_mem.write_latency = 40;
    for (int q = 0; q < NQP; q++) begin
      qp_cfg_t cfg;
      cfg = peer_cfg(QPN_BASE + q, PEER_QPN_BASE + q);
      cfg.pmtu_code = `BSR_PMTU_256;
      cfg.sq_psn = 24'h100000 * (q + 1);
      cfg.ack_timeout = 14;
      u_dut.u_host.create_qp(cfg);
      model.add_qp(0, cfg);
      qpns.push_back(QPN_BASE + q);

      // Chain of 6 to 16 WQEs, one packet each
      for (int k = 0; k < 6 + 2 * q; k++) begin
        sq_wqe_t w;
        longint unsigned addr;
        bytes_t data;
        int unsigned op;
        op = pattern[(k + q) % 16];
        w = '{default: '0};
        w.opcode = op;
        w.wr_id = 64'hE600_0000 + q * 256 + k;
        w.lkey = mr_key;
        w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
        if (op == `BSR_WQE_READ) begin
          w.len = read_len != 0 ? read_len : 64 + 8 * k;
          addr = u_dut.u_host.alloc_data(w.len, 0);
          w.raddr = PEER_VA + 64'h1000 * q + 256 * k;
          model.watch(0, addr - 16, addr + w.len + 16);
        end else if (is_read_or_atomic(op)) begin
          w.len = 8;
          addr = u_dut.u_host.alloc_data(8, 0);
          w.raddr = PEER_VA + 64'h10000 + 64 * q + 8 * (k % 4);
          w.swap = {$urandom, $urandom};
          w.compare = peer_atomic_word(w.raddr);
          model.watch(0, addr - 16, addr + 24);
        end else begin
          w.len = 32 + 4 * k;
          addr = u_dut.u_host.alloc_data(w.len, 0);
          data = random_bytes(w.len);
          u_dut.u_host.load(addr, data);
          model.load(0, addr, data);
          if (op == `BSR_WQE_WRITE) w.raddr = PEER_VA + 64'h20000 + 256 * k;
        end
        w.laddr = u_dut.u_host.data_va(addr);
        if (w.raddr != 0) w.rkey = PEER_RKEY;
        u_dut.u_host.post_send(QPN_BASE + q, w);
        model.post_send(0, QPN_BASE + q, w);
        ops[q].push_back(op);
        wqes[q].push_back(w);
        total++;
      end
    end
    u_dut.u_host.ring_sq_many(qpns);
    note($sformatf("%0d QPs, %0d WQEs rung", NQP, total));

    // Every request once, in PSN order per QP
    while (taken < total) begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      int q;
      u_link.a2b.take(f, 20000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) continue;
      q = int'(h.dqpn) - int'(PEER_QPN_BASE);
      if (q < 0 || q >= NQP) continue;
      if (h.psn != 24'h100000 * (q + 1) + req[q].size()) begin
        fail($sformatf("QP %0h sent PSN %h out of order", QPN_BASE + q, h.psn));
        continue;
      end
      req[q].push_back(h);
      taken++;
    end
    note($sformatf("%0d of %0d requests taken", taken, total));

    // Answer in order, a group of QPs at a time
    note($sformatf("answers to %0d QPs at a time, one frame every %0d cycles", group, gap));
    for (int first = 0; first < NQP; first += group) for (int k = 0; k < 16; k++) begin
      for (int q = first; q < first + group && q < NQP; q++) begin
        roce_hdr_t h;
        bytes_t data;
        bytes_t none;
        bit [7:0] opcode;
        if (k >= req[q].size()) continue;
        opcode = ops[q][k] == `BSR_WQE_READ ? OP_READ_RESPONSE_ONLY :
                 is_read_or_atomic(ops[q][k]) ? OP_ATOMIC_ACKNOWLEDGE : OP_ACKNOWLEDGE;
        h = peer_header(QPN_BASE + q, opcode, req[q][k].psn);
        h.msn = k + 1;
        if (opcode == OP_READ_RESPONSE_ONLY) begin
          for (int i = 0; i < req[q][k].dmalen; i++) data.push_back(peer_byte(req[q][k].va + i));
          u_link.b2a.inject(build_roce(h, data));
          model.read_response(0, QPN_BASE + q, opcode, h.psn, h.msn, data);
        end else if (opcode == OP_ATOMIC_ACKNOWLEDGE) begin
          h.orig_data = peer_atomic(req[q][k], h.msn).original;
          u_link.b2a.inject(build_roce(h, none));
          model.atomic_response(0, QPN_BASE + q, h.psn, h.msn, model.bytes_of(h.orig_data));
        end else begin
          u_link.b2a.inject(build_roce(h, none));
          void'(model.acknowledge(0, QPN_BASE + q, h.psn, h.msn));
        end
        repeat (gap) @(posedge clk);
      end
    end

    // Nothing is sent again
    expect_completions("after the responses", 0);
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 3000);
      if (f == null) break;
      resent++;
      if (resent <= 4) fail($sformatf("engine sent %s again", roce_summary(f.data)));
    end
    expect_completions("after the last response", 3000);
    req_check_memory();
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0) fail($sformatf("RX_NO_ROOM %0d, expected 0", stat[`BSR_STAT_RX_NO_ROOM]));
    if (stat[`BSR_STAT_RETRANSMIT] != 0) fail($sformatf("RETRANSMIT %0d, expected 0", stat[`BSR_STAT_RETRANSMIT]));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
  endtask

  // Resend after a NAK-sequence early in a batch of six WQEs
  task automatic test_fault_resend_batch();
    qp_cfg_t cfg;
    int unsigned lose = 2;
    int unsigned msn;
    int unsigned last;
    longint unsigned at;
    longint unsigned sent_at;
    bit ok;
    bit [23:0] s;
    bit [23:0] lost_psn;
    bsr_tb_frame f;

    void'($value$plusargs("lose=%d", lose));
    gbn_setup(7, 4, cfg);
    u_dut.u_host.u_mem.set_latency(480, 40);
    s = cfg.sq_psn;
    lost_psn = s + lose;
    gbn_post(`BSR_WQE_SEND, 1024, 64'hE701);
    gbn_post(`BSR_WQE_WRITE_IMM, 1024, 64'hE702);
    gbn_post(`BSR_WQE_SEND, 100, 64'hE703);
    gbn_post(`BSR_WQE_WRITE, 100, 64'hE704);
    gbn_post(`BSR_WQE_SEND, 400, 64'hE705);
    gbn_post(`BSR_WQE_SEND, 50, 64'hE706);
    last = model.pkts.size() - 1;
    u_dut.u_host.ring_sq(GBN_QPN);
    note($sformatf("six WQEs, %0d packets from PSN %h; the peer loses PSN %h", last + 1, s, lost_psn));

    // The peer NAKs the packet after the lost one
    for (int k = 0; k <= lose + 1; k++) gbn_expect("first pass", s + k, 20000, at, ok);
    msn = 0;
    foreach (model.pkts[k]) if (k < lose && model.pkts[k].ackreq) msn++;
    gbn_respond("NAK-sequence", 8'h60, lost_psn, msn);
    sent_at = cycle;

    // Packets of the first pass may still come before the resend
    at = 0;
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 20000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) continue;
      if (h.psn == lost_psn) begin
        at = cycle;
        break;
      end
      note($sformatf("first pass: %s", roce_summary(f.data)));
    end
    if (at == 0) fail("no resend after the NAK");
    else begin
      note($sformatf("NAK to first resent packet: %0d cycles, budget %0d plus transit", at - sent_at,
                     150 + u_dut.u_host.u_mem.read_latency));
      if (at - sent_at > 150 + u_dut.u_host.u_mem.read_latency + 32)
        fail($sformatf("first resent packet %0d cycles after the NAK, budget 150 plus %0d of host read latency",
                       at - sent_at, u_dut.u_host.u_mem.read_latency));
    end

    // Finish the resend and acknowledge everything
    for (int k = lose + 1; k <= last; k++) gbn_expect("resend", s + k, 20000, at, ok);
    gbn_respond("ACK", 8'h00, s + last, 6);
    gbn_completions("after the last ACK", 20000, 500);
  endtask

  // Flush read of eight WQEs whose beats of slots 2 and 3 fail
  task automatic test_fault_flush_beats();
    qp_cfg_t cfg;
    bit error;
    longint unsigned base;
    string key;

    err_setup(7, 7, 4, 64, cfg);
    u_dut.u_host.enable(0);
    for (int k = 0; k < 8; k++) gbn_post(`BSR_WQE_WRITE, 100 + k, 64'hE800 + k);
    base = u_dut.u_host.qp_rings[GBN_QPN].sq_base;
    u_dut.u_host.u_mem.add_read_beat_errors(base + 2 * `BSR_SQ_WQE_BYTES, base + 4 * `BSR_SQ_WQE_BYTES,
                                            `BSR_RESP_SLVERR);
    u_dut.u_host.ring_sq(GBN_QPN);
    repeat (1000) @(posedge clk);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    u_dut.u_host.enable(1);
    note("eight Writes rung with the scheduler off, then ERROR; SQ slots 2 and 3 read with SLVERR");

    // Slots 2 and 3 zeroed, the others complete as the WQEs say
    model.fail_wqe(0, GBN_QPN, 1, `BSR_ST_WR_FLUSH_ERR);
    key = model.cq_key(0, GBN_QPN, 0);
    foreach (model.cqes[key][k]) begin
      model.cqes[key][k].check_len = 1;
      model.cqes[key][k].check_opcode = 1;
      model.cqes[key][k].opcode = `BSR_CQE_OP_WRITE;
      if (k == 2 || k == 3) begin
        model.cqes[key][k].wr_id = 0;
        model.cqes[key][k].byte_len = 0;
        model.cqes[key][k].opcode = 0;
      end
    end
    err_completions("flush", 40000, 1000);
  endtask

  // Flush after a failed context writeback completes each WQE at most once
  task automatic test_fault_writeback_flush();
    qp_cfg_t cfg;
    longint unsigned at;
    longint unsigned ctx;
    bit ok;
    bit [31:0] status;
    bit [7:0] kind;
    bit [23:0] source;
    int unsigned count[int unsigned];
    int unsigned type5 = 0;

    err_setup(7, 7, 4, 4, cfg);
    gbn_post(`BSR_WQE_SEND, 64, 64'hE901);
    u_dut.u_host.ring_sq(GBN_QPN);
    gbn_expect("Send", cfg.sq_psn, 20000, at, ok);
    gbn_respond("ACK", 8'h00, cfg.sq_psn, 1);
    gbn_completions("Send acknowledged", 20000, 500);
    count[0] = 1;

    // INVALIDATE whose writeback fails
    ctx = u_dut.u_host.CTX_BASE + longint'(GBN_QPN) * `BSR_CTX_BYTES;
    u_dut.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, ctx, ctx + `BSR_CTX_BYTES);
    flt_command(GBN_QPN, `BSR_CMD_INVALIDATE, 0, 100000, status);
    if (status != 32'h6) fail($sformatf("CMD_STATUS %h after the failed writeback, expected 6", status));

    // A new WQE fills the marked QP again
    gbn_post(`BSR_WQE_SEND, 64, 64'hE902);
    u_dut.u_host.ring_sq(GBN_QPN);
    flt_watch(20000, 0);
    while (poll_eq(EVENT_EQN, kind, source)) begin
      note($sformatf("EQE type %0d source %0h", kind, source));
      if (kind == `BSR_EQE_CTX_ERROR && source == GBN_QPN) type5++;
    end
    if (type5 != 1) fail($sformatf("%0d EQEs of type 5 for the QP, expected 1", type5));
    foreach (flt_cqes[k]) begin
      int unsigned index;
      index = flt_cqes[k].c.wqe_idx;
      if (flt_cqes[k].c.qpn != GBN_QPN || flt_cqes[k].c.opcode >= `BSR_CQE_OP_RECV) continue;
      if (index == 1) note($sformatf("index 1 completes with status %0d", flt_cqes[k].c.status));
      count[index] = count.exists(index) ? count[index] + 1 : 1;
      if (count[index] > 1)
        fail($sformatf("SQ index %0d completes again, status %0d", index, flt_cqes[k].c.status));
    end
    if (!count.exists(1)) note("no CQE for index 1");
    foreach (flt_frames[k])
      if (is_request(flt_frames[k].h.opcode)) note($sformatf("request PSN %h sent after the fill", flt_frames[k].h.psn));
  endtask

  // Send, Read and Send whose Read gets a Middle first: 5, 7, 5 and a QP fatal event
  task automatic test_fault_err_order();
    roce_hdr_t h;
    roce_hdr_t read_req;
    bit ok;
    bit [23:0] s;
    bytes_t data;
    bit [7:0] kinds[$];
    bit [23:0] sources[$];

    rd_setup(16, `BSR_PMTU_256, 14);
    add_eq(EVENT_EQN, 4);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_READ, 700));
    void'(rd_post(`BSR_WQE_SEND, 100));
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Send", s, 20000, h, ok);
    rd_expect("Read", s + 24'd1, 20000, read_req, ok);
    rd_expect("Send", s + 24'd4, 20000, h, ok);

    // No response to the Send; the Read's first response is a Middle
    for (int k = 0; k < 256; k++) data.push_back(peer_byte(read_req.va + 256 + k));
    peer_deliver(peer_frame(OP_READ_RESPONSE_MIDDLE, s + 24'd1, 0, data), 0);
    for (int k = 0; k < 3; k++) begin
      cqe_t c;
      c = '{default: '0};
      c.wr_id = rd_wqes[k].wr_id;
      c.qpn = RD_QPN;
      c.status = k == 1 ? `BSR_ST_BAD_RESP_ERR : `BSR_ST_WR_FLUSH_ERR;
      c.wqe_idx = k;
      c.idx_log = rd_cfg.sq_log;
      c.check_wr_id = 1;
      model.expect_cqe(0, RD_QPN, 0, c);
    end
    expect_completions("5, 7, 5", 2000);
    kinds.push_back(`BSR_EQE_QP_FATAL);
    sources.push_back(RD_QPN);
    expect_events("QP fatal", EVENT_EQN, kinds, sources);
    req_quiet("after the error", 3000);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // Reset rises while write data waits for wready, and the master drops wvalid with it
  task automatic test_fault_reset_wready();
    bit stalled;
    bit [31:0] data;

    setup();

    // Writes whose responses are never taken, so the write channels fill and stall
    u_dut.u_host.u_axil.max_ready_delay = 1000000;
    for (int k = 0; k < 6; k++) void'(u_dut.u_host.u_axil.queue_write(`BSR_REG_QUANTUM, 32'h4000 + k, 4'hF));
    stalled = 0;
    for (int n = 0; n < 200 && !stalled; n++) begin
      @(posedge clk);
      #0;
      stalled = u_dut.axil_wvalid && !u_dut.axil_wready;
    end
    repeat (5) @(posedge clk);
    #0;
    stalled &= u_dut.axil_wvalid && !u_dut.axil_wready;
    if (!stalled) fail("write data never waited for wready");
    note("wvalid waits for wready; reset requested");

    // Reset, then drop what the master still holds
    rst_req <= 1'b1;
    @(posedge rst);
    #0;
    if (u_dut.axil_wvalid) fail("wvalid high in the first cycle of reset");
    repeat (20) @(posedge clk);
    u_dut.u_host.u_axil.w_q.delete();
    u_dut.u_host.u_axil.aw_q.delete();
    u_dut.u_host.u_axil.write_tickets = u_dut.u_host.u_axil.b_count;
    u_dut.u_host.u_axil.max_ready_delay = 0;
    u_dut.u_host.clear_state();
    rst_req <= 1'b0;
    @(negedge rst);
    repeat (5) @(posedge clk);

    // The register port works after the reset
    u_dut.u_host.reg_read(`BSR_REG_ID, data);
    if (data != `BSR_ID_VALUE) fail($sformatf("ID reads %h after the reset", data));
    note("register port answers after the reset");
  endtask
