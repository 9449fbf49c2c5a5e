// Responder read and atomic smoke test

`include "bsr_defs.vh"

module tb_resp_rd_smoke;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_AW = `BSR_BUF_AW - `BSR_BEAT_LOG2;
  localparam longint unsigned IOVA_OFFSET = 64'h1_0000_0000;
  localparam longint unsigned RESP_BASE = 64'h0040_0000;
  localparam int SLOT = 5;
  localparam int QPN = 16'h0033;
  localparam int RD_LATENCY = 60;
  localparam int WR_LATENCY = 40;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  string test_name;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  //--------------------------------------------------------------------------
  // device under test

  logic rsp_valid = 0;
  logic [`BSR_SLOT_W-1:0] rsp_slot = 10'(SLOT);
  logic [15:0] rsp_qpn = 16'(QPN);
  logic [`BSR_SLOT_W-1:0] fill_slot = 10'(SLOT);
  logic rsp_ready;
  logic [1:0] rsp_kind;
  logic [`BSR_PSN_W-1:0] rsp_psn;
  logic [`BSR_MSN_W-1:0] rsp_msn;
  logic rsp_ack_now;
  logic [7:0] rsp_opcode;
  logic [63:0] rsp_va;
  logic [31:0] rsp_len;
  logic [63:0] rsp_swap;
  logic [63:0] rsp_cmp;
  logic [7:0] rsp_syn = 8'd0;
  logic fill_valid = 0;
  logic fill_ready;
  logic [`BSR_CTX_W-1:0] fill_data = '0;
  logic [191:0] wb_data;

  logic mchk_valid;
  logic mchk_ready = 1;
  logic [31:0] mchk_key;
  logic [23:0] mchk_pd;
  logic [3:0] mchk_access;
  logic [63:0] mchk_va;
  logic [31:0] mchk_len;
  logic [15:0] mchk_qpn;
  logic [7:0] mchk_tag;
  logic mres_valid = 0;
  logic mres_ready;
  logic [2:0] mres_status = 0;
  logic [63:0] mres_iova = 0;
  logic [21:0] mres_page_left = 0;
  logic [7:0] mres_tag = 0;

  logic pay_req_valid;
  logic pay_req_ready = 1;
  logic [63:0] pay_req_addr;
  logic [12:0] pay_req_len;
  logic [7:0] pay_req_tag;
  logic ring_req_valid;
  logic ring_req_ready = 1;
  logic [63:0] ring_req_addr;
  logic [12:0] ring_req_len;
  logic [7:0] ring_req_tag;
  logic pay_rd_valid = 0;
  logic ring_rd_valid = 0;
  logic [DATA_W-1:0] rd_data = '0;
  logic [7:0] rd_tag = 0;
  logic rd_last = 0;
  logic rd_err = 0;
  longint unsigned poison_lo = 0;
  longint unsigned poison_hi = 0;
  int qperrs = 0;

  logic wr_req_valid;
  logic wr_req_ready = 1;
  logic [63:0] wr_req_addr;
  logic [12:0] wr_req_len;
  logic [DATA_W-1:0] wr_req_data;
  logic [7:0] wr_req_tag;
  logic [15:0] wr_next_seq = 0;
  logic [15:0] wr_done_seq = 0;

  logic td_valid;
  logic td_ready = 0;
  logic [`BSR_TD_W-1:0] td_data;
  logic txbuf_rd_valid = 0;
  logic [BEAT_AW-1:0] txbuf_rd_addr = 0;
  logic [DATA_W-1:0] txbuf_rd_data;
  logic td_done = 0;
  logic pin_valid;
  logic [`BSR_SLOT_W-1:0] pin_slot;
  logic qperr_valid;
  logic [15:0] qperr_qpn;

  bsr_resp_rd u_dut (
      .clk(clk),
      .rst(rst),
      .cfg_ack_coalesce(8'd1),
      .cfg_resp_base(RESP_BASE),
      .s_rsp_valid(rsp_valid),
      .s_rsp_ready(rsp_ready),
      .s_rsp_kind(rsp_kind),
      .s_rsp_slot(rsp_slot),
      .s_rsp_qpn(rsp_qpn),
      .s_rsp_pin(1'b1),
      .s_rsp_psn(rsp_psn),
      .s_rsp_msn(rsp_msn),
      .s_rsp_syn(rsp_syn),
      .s_rsp_ack_now(rsp_ack_now),
      .s_rsp_wait_seq(wr_next_seq - 16'd1),
      .s_rsp_opcode(rsp_opcode),
      .s_rsp_va(rsp_va),
      .s_rsp_rkey(32'h0000_0700),
      .s_rsp_len(rsp_len),
      .s_rsp_swap(rsp_swap),
      .s_rsp_cmp(rsp_cmp),
      .s_wnote_valid(1'b0),
      .s_wnote_seq(16'd0),
      .s_wnote_slot(10'd0),
      .s_wnote_psn(24'd0),
      .s_wnote_msn(24'd0),
      .s_wr_done_seq(wr_done_seq),
      .s_wr_next_seq(wr_next_seq),
      .s_wr_err_valid(1'b0),
      .s_wr_err_ready(),
      .s_wr_err_seq(16'd0),
      .s_wr_err_tag(8'd0),
      .s_fill_valid(fill_valid),
      .s_fill_ready(fill_ready),
      .s_fill_slot(fill_slot),
      .s_fill_data(fill_data),
      .s_wb_valid(1'b0),
      .s_wb_ready(),
      .s_wb_slot(10'd0),
      .s_wb_data(wb_data),
      .m_mchk_valid(mchk_valid),
      .m_mchk_ready(mchk_ready),
      .m_mchk_key(mchk_key),
      .m_mchk_pd(mchk_pd),
      .m_mchk_access(mchk_access),
      .m_mchk_va(mchk_va),
      .m_mchk_len(mchk_len),
      .m_mchk_qpn(mchk_qpn),
      .m_mchk_tag(mchk_tag),
      .s_mres_valid(mres_valid),
      .s_mres_ready(mres_ready),
      .s_mres_status(mres_status),
      .s_mres_iova(mres_iova),
      .s_mres_page_left(mres_page_left),
      .s_mres_tag(mres_tag),
      .m_pay_rd_req_valid(pay_req_valid),
      .m_pay_rd_req_ready(pay_req_ready),
      .m_pay_rd_req_addr(pay_req_addr),
      .m_pay_rd_req_len(pay_req_len),
      .m_pay_rd_req_tag(pay_req_tag),
      .m_ring_rd_req_valid(ring_req_valid),
      .m_ring_rd_req_ready(ring_req_ready),
      .m_ring_rd_req_addr(ring_req_addr),
      .m_ring_rd_req_len(ring_req_len),
      .m_ring_rd_req_tag(ring_req_tag),
      .s_pay_rd_valid(pay_rd_valid),
      .s_ring_rd_valid(ring_rd_valid),
      .s_rd_data(rd_data),
      .s_rd_tag(rd_tag),
      .s_rd_last(rd_last),
      .s_rd_err(rd_err),
      .m_wr_req_valid(wr_req_valid),
      .m_wr_req_ready(wr_req_ready),
      .m_wr_req_addr(wr_req_addr),
      .m_wr_req_len(wr_req_len),
      .m_wr_req_data(wr_req_data),
      .m_wr_req_tag(wr_req_tag),
      .s_ring_wr_err_valid(1'b0),
      .s_ring_wr_err_ready(),
      .s_ring_wr_err_seq(16'd0),
      .s_ring_wr_err_tag(8'd0),
      .m_td_valid(td_valid),
      .m_td_ready(td_ready),
      .m_td_data(td_data),
      .s_txbuf_rd_valid(txbuf_rd_valid),
      .s_txbuf_rd_addr(txbuf_rd_addr),
      .m_txbuf_rd_data(txbuf_rd_data),
      .s_td_done(td_done),
      .m_pin_valid(pin_valid),
      .m_pin_ready(1'b1),
      .m_pin_slot(pin_slot),
      .m_qperr_valid(qperr_valid),
      .m_qperr_ready(1'b1),
      .m_qperr_qpn(qperr_qpn),
      .stat_nak_seq(),
      .stat_rnr(),
      .stat_nak_err()
  );

  // host requests stay unchanged until they are taken
  a_ring_req_held :
  assert property (@(posedge clk) disable iff (rst) ring_req_valid && !ring_req_ready |=>
      ring_req_valid && $stable({ring_req_addr, ring_req_len, ring_req_tag}));

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (rst) wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable({wr_req_addr, wr_req_len, wr_req_tag, wr_req_data}));

  //--------------------------------------------------------------------------
  // host memory

  byte unsigned host_mem[longint unsigned];

  function automatic byte unsigned host_byte(longint unsigned addr);
    if (host_mem.exists(addr)) return host_mem[addr];
    return byte'(addr[7:0] ^ addr[15:8] ^ 8'h5A);
  endfunction

  // translation: contiguous, offset by a fixed amount
  typedef struct {
    longint unsigned due;
    logic [63:0] iova;
    logic [7:0] tag;
  } check_t;
  check_t checks[$];

  always @(posedge clk) begin
    if (!rst && mchk_valid && mchk_ready) begin
      check_t c;
      c.due = cycle + 9;
      c.iova = mchk_va + IOVA_OFFSET;
      c.tag = mchk_tag;
      if (mchk_tag[7] !== 1'b1) fail("check tag bit 7 is not set");
      checks.push_back(c);
    end
    if (mres_valid && mres_ready) mres_valid <= 0;
    if ((!mres_valid || mres_ready) && checks.size() != 0 && checks[0].due <= cycle) begin
      automatic check_t c = checks.pop_front();
      mres_valid <= 1;
      mres_status <= `BSR_MCHK_OK;
      mres_iova <= c.iova;
      mres_page_left <= 22'd4096 - 22'(c.iova[11:0]);
      mres_tag <= c.tag;
    end
  end

  // reads of both clients, returned in order after a fixed latency
  typedef struct {
    longint unsigned due;
    longint unsigned addr;
    int len;
    logic [7:0] tag;
    bit ring;
  } read_t;
  read_t reads[$];
  longint unsigned atomic_reads[$];
  int pay_reads = 0;

  always @(posedge clk) begin
    if (!rst && pay_req_valid && pay_req_ready) begin
      read_t r;
      r = '{cycle + RD_LATENCY, pay_req_addr, int'(pay_req_len), pay_req_tag, 0};
      if (pay_req_len == 0 || pay_req_len > 4096) fail($sformatf("payload read of %0d bytes", pay_req_len));
      if ((pay_req_addr & 64'hFFF) + pay_req_len > 4096) fail("payload read crosses 4 KB");
      pay_reads++;
      reads.push_back(r);
    end
    if (!rst && ring_req_valid && ring_req_ready) begin
      read_t r;
      if (ring_req_tag[`BSR_RRD_TAG_ATOMIC]) atomic_reads.push_back(ring_req_addr);
      r = '{cycle + RD_LATENCY, ring_req_addr, int'(ring_req_len), ring_req_tag, 1};
      reads.push_back(r);
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      pay_rd_valid <= 0;
      ring_rd_valid <= 0;
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        automatic read_t r = reads.pop_front();
        automatic longint unsigned first = r.addr / KEEP_W;
        automatic longint unsigned last = (r.addr + r.len - 1) / KEEP_W;
        for (longint unsigned beat = first; beat <= last; beat++) begin
          logic [DATA_W-1:0] data;
          for (int b = 0; b < KEEP_W; b++) data[b*8+:8] = host_byte(beat * KEEP_W + b);
          pay_rd_valid <= !r.ring;
          ring_rd_valid <= r.ring;
          rd_data <= data;
          rd_tag <= r.tag;
          rd_last <= beat == last;
          rd_err <= beat == last && r.addr >= poison_lo && r.addr < poison_hi;
          @(posedge clk);
        end
        pay_rd_valid <= 0;
        ring_rd_valid <= 0;
      end
    end
  end

  // writes: store the bytes, complete after a fixed latency
  longint unsigned write_due[$];
  int value_writes = 0;

  always @(posedge clk) begin
    if (!rst && wr_req_valid && wr_req_ready) begin
      for (int i = 0; i < wr_req_len; i++) begin
        automatic longint unsigned a = wr_req_addr + i;
        host_mem[a] = wr_req_data[(a % KEEP_W)*8+:8];
      end
      if (wr_req_len == 8) value_writes++;
      wr_next_seq <= wr_next_seq + 1;
      write_due.push_back(cycle + WR_LATENCY);
    end
    if (write_due.size() != 0 && write_due[0] <= cycle) begin
      void'(write_due.pop_front());
      wr_done_seq <= wr_done_seq + 1;
    end
  end

  //--------------------------------------------------------------------------
  // encapsulation: take descriptors, read their payload, pulse done

  typedef struct {
    logic [7:0] opcode;
    int psn;
    int slot;
    logic [7:0] syn;
    int msn;
    int len;
    logic [63:0] orig;
    byte unsigned data[$];
  } sent_t;
  sent_t sent[$];

  initial begin
    forever begin
      @(posedge clk);
      td_ready <= $urandom % 100 < 70;
      if (!rst && td_valid && td_ready) begin
        automatic sent_t s;
        automatic int off = int'(td_data[`BSR_PH_PAYOFF]);
        s.opcode = td_data[`BSR_PH_OPCODE];
        s.psn = int'(td_data[`BSR_PH_PSN]);
        s.slot = int'(td_data[`BSR_TD_SLOT]);
        s.syn = td_data[`BSR_PH_SYN];
        s.msn = int'(td_data[`BSR_PH_MSN]);
        s.len = int'(td_data[`BSR_PH_PAYLEN]);
        s.orig = td_data[`BSR_PH_ORIG];
        td_ready <= 0;
        for (int beat = off / KEEP_W; beat <= (off + s.len - 1) / KEEP_W && s.len != 0; beat++) begin
          txbuf_rd_valid <= 1;
          txbuf_rd_addr <= BEAT_AW'(beat);
          @(posedge clk);
          txbuf_rd_valid <= 0;
          @(posedge clk);
          @(posedge clk);
          for (int b = 0; b < KEEP_W; b++) begin
            automatic int pos = beat * KEEP_W + b;
            if (pos >= off && pos < off + s.len) s.data.push_back(txbuf_rd_data[b*8+:8]);
          end
        end
        td_done <= 1;
        @(posedge clk);
        td_done <= 0;
        sent.push_back(s);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && qperr_valid) begin
      qperrs++;
      if (test_name != "order" && qperr_qpn != 16'(QPN)) fail($sformatf("QP error for QPN %0d", qperr_qpn));
    end
  end

  //--------------------------------------------------------------------------
  // stimulus and checks

  // Drop valid at the falling edge after a handshake unless the next request
  // raised it again. A task that dropped valid and the next call that raised it
  // in the same time step lost the raise under Verilator 5.052, which ordered
  // the two assignments by their place in the inlined code.
  bit rsp_drop = 0;

  always @(negedge clk) begin
    if (rsp_drop) rsp_valid <= 0;
    rsp_drop = 0;
  end

  task automatic send_rsp(logic [1:0] kind, logic [7:0] opcode, int psn, int msn, logic [63:0] va,
                          int len, logic [63:0] swap = 0, logic [63:0] cmp = 0);
    rsp_drop = 0;
    rsp_valid <= 1;
    rsp_kind <= kind;
    rsp_opcode <= opcode;
    rsp_psn <= 24'(psn);
    rsp_msn <= 24'(msn);
    rsp_ack_now <= 1;
    rsp_va <= va;
    rsp_len <= 32'(len);
    rsp_swap <= swap;
    rsp_cmp <= cmp;
    do @(posedge clk); while (!rsp_ready);
    rsp_drop = 1;
  endtask

  task automatic wait_sent(int count, int limit = 20000);
    int waited = 0;
    while (sent.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (sent.size() < count) fail($sformatf("%0d responses sent, %0d expected", sent.size(), count));
  endtask

  // the MSN of a response may be any from the request's own up to msn_max
  task automatic expect_read(int psn, int msn, logic [7:0] opcode, logic [63:0] va, int len,
                             int msn_max = -1);
    sent_t s;
    if (sent.size() == 0) begin
      fail($sformatf("no response for PSN %0d", psn));
      return;
    end
    s = sent.pop_front();
    $display("  sent opcode %02x PSN %0d MSN %0d length %0d", s.opcode, s.psn, s.msn, s.len);
    if (s.opcode != opcode) fail($sformatf("PSN %0d opcode %02x, expected %02x", psn, s.opcode, opcode));
    if (s.psn != psn) fail($sformatf("PSN %0d, expected %0d", s.psn, psn));
    if (s.len != len) fail($sformatf("PSN %0d length %0d, expected %0d", psn, s.len, len));
    if (msn_max < msn) msn_max = msn;
    if (opcode != `BSR_OP_READ_RESP_MIDDLE && (s.msn < msn || s.msn > msn_max))
      fail($sformatf("PSN %0d MSN %0d, expected %0d to %0d", psn, s.msn, msn, msn_max));
    if (s.syn != {`BSR_SYN_ACK, `BSR_CREDIT_INVALID} && opcode != `BSR_OP_ACK)
      fail($sformatf("PSN %0d syndrome %02x", psn, s.syn));
    for (int i = 0; i < s.data.size() && i < len; i++) begin
      if (s.data[i] != host_byte(va + IOVA_OFFSET + i)) begin
        fail($sformatf("PSN %0d byte %0d is %02x, expected %02x", psn, i, s.data[i],
                       host_byte(va + IOVA_OFFSET + i)));
        break;
      end
    end
  endtask

  task automatic expect_atomic(int psn, logic [63:0] orig);
    sent_t s;
    if (sent.size() == 0) begin
      fail($sformatf("no Atomic Acknowledge for PSN %0d", psn));
      return;
    end
    s = sent.pop_front();
    $display("  sent opcode %02x PSN %0d original %016x", s.opcode, s.psn, s.orig);
    if (s.opcode != `BSR_OP_ATOMIC_ACK || s.psn != psn || s.orig != orig)
      fail($sformatf("Atomic Acknowledge opcode %02x PSN %0d original %016x, expected PSN %0d %016x",
                     s.opcode, s.psn, s.orig, psn, orig));
  endtask

  function automatic logic [63:0] host_word(longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = host_byte(addr + i);
    return value;
  endfunction

  task automatic set_word(longint unsigned addr, logic [63:0] value);
    for (int i = 0; i < 8; i++) host_mem[addr+i] = value[i*8+:8];
  endtask

  localparam logic [63:0] READ_VA = 64'h0000_2000_0F80;
  localparam logic [63:0] ATOMIC_VA = 64'h0000_3000_0040;

  task automatic run_basic();
    $display("Read of 700 bytes across a 4 KB boundary at PMTU 256");
    send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 100, 5, READ_VA, 700);
    $display("ACK of a later Send");
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 103, 6, 0, 0);
    wait_sent(4);
    expect_read(100, 5, `BSR_OP_READ_RESP_FIRST, READ_VA, 256, 6);
    expect_read(101, 5, `BSR_OP_READ_RESP_MIDDLE, READ_VA + 256, 256);
    expect_read(102, 5, `BSR_OP_READ_RESP_LAST, READ_VA + 512, 188, 6);
    expect_read(103, 6, `BSR_OP_ACK, 0, 0);

    $display("Fetch-and-Add and Compare-and-Swap on one address");
    set_word(ATOMIC_VA + IOVA_OFFSET, 64'h10);
    send_rsp(`BSR_RK_JOB, `BSR_OP_FETCH_ADD, 104, 7, ATOMIC_VA, 8, 64'h5);
    send_rsp(`BSR_RK_JOB, `BSR_OP_CMP_SWAP, 105, 8, ATOMIC_VA, 8, 64'h99, 64'h15);
    wait_sent(2);
    expect_atomic(104, 64'h10);
    expect_atomic(105, 64'h15);
    if (host_word(ATOMIC_VA + IOVA_OFFSET) != 64'h99)
      fail($sformatf("atomic result %016x", host_word(ATOMIC_VA + IOVA_OFFSET)));

    $display("duplicate Read from inside the first Read's range");
    send_rsp(`BSR_RK_DUP, `BSR_OP_READ_REQ, 101, 8, READ_VA + 256, 444);
    wait_sent(2);
    expect_read(101, 8, `BSR_OP_READ_RESP_FIRST, READ_VA + 256, 256);
    expect_read(102, 8, `BSR_OP_READ_RESP_LAST, READ_VA + 512, 188);

    $display("duplicate Atomic is answered from the ring");
    value_writes = 0;
    send_rsp(`BSR_RK_DUP, `BSR_OP_FETCH_ADD, 104, 8, ATOMIC_VA, 8, 64'h5);
    wait_sent(1);
    expect_atomic(104, 64'h10);
    if (value_writes != 0) fail("duplicate Atomic wrote its address again");

    $display("duplicate that matches no entry is dropped");
    send_rsp(`BSR_RK_DUP, `BSR_OP_READ_REQ, 90, 8, READ_VA, 100);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 105, 8, 0, 0);
    wait_sent(1);
    expect_read(105, 8, `BSR_OP_ACK, 0, 0);
    repeat (500) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%0d responses left over", sent.size()));
  endtask

  task automatic run_ird();
    $display("a fifth Read beyond an IRD of 4 draws a NAK");
    mchk_ready <= 0;
    for (int k = 0; k < 5; k++) send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 200 + k, 10 + k, READ_VA, 64);
    repeat (50) @(posedge clk);
    mchk_ready <= 1;
    wait_sent(5);
    for (int k = 0; k < 4; k++) expect_read(200 + k, 10 + k, `BSR_OP_READ_RESP_ONLY, READ_VA, 64);
    if (sent.size() != 0) begin
      sent_t s = sent.pop_front();
      if (s.opcode != `BSR_OP_ACK || s.psn != 204 || s.syn != {`BSR_SYN_NAK, `BSR_NAK_INV_REQ})
        fail($sformatf("expected NAK invalid request at 204, got %02x PSN %0d syndrome %02x",
                       s.opcode, s.psn, s.syn));
    end
  endtask

  task automatic run_error();
    sent_t s;
    $display("a payload read error on the second packet of a Read");
    poison_lo = READ_VA + IOVA_OFFSET + 256;
    poison_hi = READ_VA + IOVA_OFFSET + 512;
    send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 300, 20, READ_VA, 700);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 303, 21, 0, 0);
    wait_sent(2);
    repeat (500) @(posedge clk);
    // the ACK of PSN 303 may reach the Read before its first packet
    expect_read(300, 20, `BSR_OP_READ_RESP_FIRST, READ_VA, 256, 21);
    if (sent.size() == 0) begin
      fail("no NAK after the read error");
      return;
    end
    s = sent.pop_front();
    $display("  sent opcode %02x PSN %0d syndrome %02x length %0d", s.opcode, s.psn, s.syn, s.len);
    if (s.opcode != `BSR_OP_ACK || s.psn != 301 || s.syn != {`BSR_SYN_NAK, `BSR_NAK_REM_OP})
      fail("expected NAK remote operational error at PSN 301");
    if (sent.size() != 0) fail($sformatf("%0d responses after the NAK", sent.size()));
    if (qperrs != 1) fail($sformatf("%0d QP errors reported, expected 1", qperrs));
  endtask

  // placement writes that the unit only sees as write numbers
  task automatic placement_write(int latency);
    wr_next_seq <= wr_next_seq + 1;
    write_due.push_back(cycle + latency);
    @(posedge clk);
  endtask

  task automatic fill_slot_now(int slot);
    fill_slot <= 10'(slot);
    fill_valid <= 1;
    do @(posedge clk); while (!fill_ready);
    fill_valid <= 0;
    @(posedge clk);
  endtask

  task automatic run_order();
    int last_psn[int];
    int reads_seen[int];
    $display("an ACK fenced behind a slow placement write leaves before a later Read");
    placement_write(400);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 10, 1, 0, 0);
    send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 11, 2, READ_VA, 300);
    wait_sent(3);
    expect_read(10, 1, `BSR_OP_ACK, 0, 0);
    expect_read(11, 2, `BSR_OP_READ_RESP_FIRST, READ_VA, 256);
    expect_read(12, 2, `BSR_OP_READ_RESP_LAST, READ_VA + 256, 44);

    $display("a Read that waits for its writes carries the MSN of a later Send");
    placement_write(300);
    send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 60, 10, READ_VA, 300);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 62, 11, 0, 0);
    wait_sent(3);
    expect_read(60, 11, `BSR_OP_READ_RESP_FIRST, READ_VA, 256);
    expect_read(61, 11, `BSR_OP_READ_RESP_LAST, READ_VA + 256, 44);
    expect_read(62, 11, `BSR_OP_ACK, 0, 0);

    $display("Reads of two QPs interleave and keep PSN order per QP");
    fill_slot_now(SLOT + 1);
    for (int k = 0; k < 3; k++) begin
      rsp_slot <= 10'(SLOT);
      rsp_qpn <= 16'(QPN);
      send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 20 + 8 * k, 3 + k, READ_VA + 1024 * k, 1024);
      rsp_slot <= 10'(SLOT + 1);
      rsp_qpn <= 16'(QPN + 1);
      send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 500 + 8 * k, 40 + k, READ_VA + 4096 + 1024 * k, 1024);
    end
    rsp_slot <= 10'(SLOT);
    rsp_qpn <= 16'(QPN);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 44, 6, 0, 0);
    wait_sent(25);
    last_psn[SLOT] = 19;
    last_psn[SLOT+1] = 499;
    reads_seen[SLOT] = 0;
    reads_seen[SLOT+1] = 0;
    while (sent.size() != 0) begin
      sent_t s = sent.pop_front();
      if (s.opcode == `BSR_OP_ACK) begin
        if (s.slot != SLOT || s.psn != 44 || reads_seen[SLOT] != 12)
          fail($sformatf("ACK at PSN %0d after %0d responses", s.psn, reads_seen[SLOT]));
        continue;
      end
      reads_seen[s.slot]++;
      if (s.psn != last_psn[s.slot] + 1 && !(s.psn == last_psn[s.slot] + 5))
        fail($sformatf("slot %0d PSN %0d after %0d", s.slot, s.psn, last_psn[s.slot]));
      last_psn[s.slot] = s.psn;
    end
    if (reads_seen[SLOT] != 12 || reads_seen[SLOT+1] != 12)
      fail($sformatf("%0d and %0d responses", reads_seen[SLOT], reads_seen[SLOT+1]));
  endtask

  // Atomics of four QPs, three on one address and one on another
  task automatic run_atomic_wait();
    localparam logic [63:0] OTHER_VA = ATOMIC_VA + 64'h100;
    logic [63:0] origs[int];
    int shared_reads = 0;
    $display("three Atomics on one address and one on another, from four QPs");
    for (int q = 1; q < 4; q++) fill_slot_now(SLOT + q);
    set_word(ATOMIC_VA + IOVA_OFFSET, 64'h100);
    set_word(OTHER_VA + IOVA_OFFSET, 64'h700);
    fork
      forever begin
        @(posedge clk);
        wr_req_ready <= $urandom % 100 < 60;
        ring_req_ready <= $urandom % 100 < 60;
      end
    join_none
    rsp_slot <= 10'(SLOT);
    rsp_qpn <= 16'(QPN);
    send_rsp(`BSR_RK_JOB, `BSR_OP_FETCH_ADD, 10, 1, ATOMIC_VA, 8, 64'h1);
    rsp_slot <= 10'(SLOT + 1);
    rsp_qpn <= 16'(QPN + 1);
    send_rsp(`BSR_RK_JOB, `BSR_OP_FETCH_ADD, 20, 1, ATOMIC_VA, 8, 64'h2);
    rsp_slot <= 10'(SLOT + 2);
    rsp_qpn <= 16'(QPN + 2);
    send_rsp(`BSR_RK_JOB, `BSR_OP_FETCH_ADD, 30, 1, OTHER_VA, 8, 64'h3);
    rsp_slot <= 10'(SLOT + 3);
    rsp_qpn <= 16'(QPN + 3);
    send_rsp(`BSR_RK_JOB, `BSR_OP_CMP_SWAP, 40, 1, ATOMIC_VA, 8, 64'h55, 64'h103);
    rsp_slot <= 10'(SLOT);
    rsp_qpn <= 16'(QPN);
    wait_sent(4);
    while (sent.size() != 0) begin
      sent_t s = sent.pop_front();
      $display("  sent opcode %02x PSN %0d original %016x", s.opcode, s.psn, s.orig);
      if (s.opcode != `BSR_OP_ATOMIC_ACK) fail($sformatf("PSN %0d opcode %02x", s.psn, s.opcode));
      origs[s.psn] = s.orig;
    end
    if (origs[10] != 64'h100 || origs[20] != 64'h101 || origs[30] != 64'h700 ||
        origs[40] != 64'h103)
      fail("original values do not follow arrival order on the shared address");
    if (host_word(ATOMIC_VA + IOVA_OFFSET) != 64'h55 || host_word(OTHER_VA + IOVA_OFFSET) != 64'h703)
      fail($sformatf("atomic words %016x %016x", host_word(ATOMIC_VA + IOVA_OFFSET),
                     host_word(OTHER_VA + IOVA_OFFSET)));
    // the Atomic on the other address must not wait behind the second one on the shared address
    foreach (atomic_reads[i]) begin
      $display("  atomic read %0d at %h", i, atomic_reads[i]);
      if (atomic_reads[i] == ATOMIC_VA + IOVA_OFFSET) shared_reads++;
      if (atomic_reads[i] == OTHER_VA + IOVA_OFFSET) break;
    end
    if (shared_reads != 1) fail("the other address was read after the second Atomic of the shared one");
  endtask

  // random Fetch-and-Adds of four QPs on two shared addresses with stalls on every port
  task automatic run_atomic_shared();
    localparam int QPS = 4;
    localparam int TOTAL = 160;
    localparam logic [63:0] INIT[2] = '{64'h1000, 64'h9000};
    logic [63:0] va[2];
    int next_psn[QPS];
    int expect_psn[QPS][$];
    int add_of[int];
    int addr_of[int];
    logic [63:0] orig_of[int];
    int outstanding[QPS];
    int received = 0;
    logic [63:0] value;
    va[0] = ATOMIC_VA;
    va[1] = ATOMIC_VA + 64'h208;
    $display("%0d Fetch-and-Adds of four QPs on two shared addresses", TOTAL);
    for (int q = 1; q < QPS; q++) fill_slot_now(SLOT + q);
    for (int a = 0; a < 2; a++) set_word(va[a] + IOVA_OFFSET, INIT[a]);
    for (int q = 0; q < QPS; q++) begin
      next_psn[q] = 100 * q;
      outstanding[q] = 0;
    end
    fork
      forever begin
        @(posedge clk);
        mchk_ready <= $urandom % 100 < 80;
        ring_req_ready <= $urandom % 100 < 60;
        wr_req_ready <= $urandom % 100 < 60;
      end
    join_none
    for (int k = 0; k < TOTAL || received < TOTAL; k++) begin
      while (sent.size() != 0) begin
        sent_t s = sent.pop_front();
        int sq = s.slot - SLOT;
        if (s.opcode != `BSR_OP_ATOMIC_ACK) begin
          fail($sformatf("QP %0d opcode %02x PSN %0d", sq, s.opcode, s.psn));
          continue;
        end
        if (expect_psn[sq].size() == 0 || s.psn != expect_psn[sq][0]) begin
          fail($sformatf("QP %0d Atomic Acknowledge PSN %0d out of order", sq, s.psn));
          continue;
        end
        void'(expect_psn[sq].pop_front());
        orig_of[sq * 65536 + s.psn] = s.orig;
        outstanding[sq]--;
        received++;
      end
      if (k >= TOTAL) begin
        if (k > TOTAL + 40000) begin
          fail($sformatf("%0d of %0d Atomic Acknowledges received", received, TOTAL));
          break;
        end
        @(posedge clk);
        continue;
      end
      begin
        int q = $urandom % QPS;
        int a = $urandom % 2;
        int add = 1 + $urandom % 1000;
        int key = q * 65536 + next_psn[q];
        while (outstanding[q] >= 12) begin
          @(posedge clk);
          while (sent.size() != 0) begin
            sent_t s = sent.pop_front();
            int sq = s.slot - SLOT;
            if (expect_psn[sq].size() != 0 && s.psn == expect_psn[sq][0]) begin
              void'(expect_psn[sq].pop_front());
              orig_of[sq * 65536 + s.psn] = s.orig;
              outstanding[sq]--;
              received++;
            end else begin
              fail($sformatf("QP %0d Atomic Acknowledge PSN %0d out of order", sq, s.psn));
            end
          end
        end
        rsp_slot <= 10'(SLOT + q);
        rsp_qpn <= 16'(QPN + q);
        add_of[key] = add;
        addr_of[key] = a;
        expect_psn[q].push_back(next_psn[q]);
        outstanding[q]++;
        send_rsp(`BSR_RK_JOB, `BSR_OP_FETCH_ADD, next_psn[q], next_psn[q], va[a], 8, 64'(add));
        next_psn[q]++;
      end
    end
    // the original values of each address must chain from its first value by the adds
    for (int a = 0; a < 2; a++) begin
      int keys[$];
      value = INIT[a];
      foreach (addr_of[key]) if (addr_of[key] == a) keys.push_back(key);
      while (keys.size() != 0) begin
        int found = -1;
        foreach (keys[i]) if (orig_of.exists(keys[i]) && orig_of[keys[i]] == value) found = i;
        if (found < 0) begin
          fail($sformatf("address %0d: no Atomic returned %016x", a, value));
          break;
        end
        value += 64'(add_of[keys[found]]);
        keys.delete(found);
      end
      if (host_word(va[a] + IOVA_OFFSET) != value)
        fail($sformatf("address %0d word %016x, expected %016x", a, host_word(va[a] + IOVA_OFFSET),
                       value));
    end
    $display("  %0d Atomic Acknowledges checked, final words %016x %016x", received,
             host_word(va[0] + IOVA_OFFSET), host_word(va[1] + IOVA_OFFSET));
  endtask

  // an ACK and a NAK of a third QP while the pool holds 32 Reads of two others
  task automatic run_pool_full();
    int reads_seen = 0;
    int acks_seen = 0;
    $display("32 Reads of two QPs held at the check port");
    for (int q = 1; q < 3; q++) fill_slot_now(SLOT + q);
    mchk_ready <= 0;
    for (int q = 0; q < 2; q++) begin
      rsp_slot <= 10'(SLOT + q);
      rsp_qpn <= 16'(QPN + q);
      for (int k = 0; k < 16; k++)
        send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, 100 * (q + 1) + k, k + 1, READ_VA, 64);
    end
    $display("an ACK and a NAK of the third QP leave while the pool is full");
    rsp_slot <= 10'(SLOT + 2);
    rsp_qpn <= 16'(QPN + 2);
    send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, 500, 1, 0, 0);
    wait_sent(1, 2000);
    if (sent.size() != 0) expect_read(500, 1, `BSR_OP_ACK, 0, 0);
    rsp_syn <= {`BSR_SYN_NAK, `BSR_NAK_INV_REQ};
    send_rsp(`BSR_RK_NAK, `BSR_OP_SEND_ONLY, 501, 1, 0, 0);
    rsp_syn <= 8'd0;
    wait_sent(1, 2000);
    if (sent.size() != 0) begin
      sent_t s = sent.pop_front();
      $display("  sent opcode %02x PSN %0d syndrome %02x", s.opcode, s.psn, s.syn);
      if (s.opcode != `BSR_OP_ACK || s.psn != 501 || s.syn != {`BSR_SYN_NAK, `BSR_NAK_INV_REQ})
        fail("expected NAK invalid request at PSN 501");
    end
    if (u_dut.free_count != 0) fail($sformatf("%0d pool entries free", u_dut.free_count));
    rsp_slot <= 10'(SLOT);
    rsp_qpn <= 16'(QPN);
    mchk_ready <= 1;
    wait_sent(32);
    while (sent.size() != 0) begin
      sent_t s = sent.pop_front();
      if (s.opcode == `BSR_OP_READ_RESP_ONLY) reads_seen++;
    end
    $display("  %0d Read responses after the check port opened", reads_seen);
    if (reads_seen != 32) fail($sformatf("%0d Read responses, expected 32", reads_seen));
  endtask

  // random Reads, Atomics and ACKs on four QPs with backpressure everywhere
  task automatic run_random();
    localparam int QPS = 4;
    int next_psn[QPS];
    int msn[QPS];
    int expect_psn[QPS][$];
    int expect_len[QPS][$];
    longint unsigned expect_va[QPS][$];
    logic [63:0] expect_orig[QPS][$];
    logic [63:0] word[QPS];
    int ack_psn[QPS];
    int outstanding[QPS];
    int total = 0;
    int checked = 0;
    int hist_psn[QPS][$];
    int hist_len[QPS][$];
    longint unsigned hist_va[QPS][$];
    logic [63:0] hist_orig[QPS][$];
    bit hist_atomic[QPS][$];
    int duplicates = 0;

    for (int q = 1; q < QPS; q++) fill_slot_now(SLOT + q);
    for (int q = 0; q < QPS; q++) begin
      next_psn[q] = 1000 * q + 7;
      msn[q] = 0;
      word[q] = 64'h100 * (q + 1);
      set_word(ATOMIC_VA + 64 * q + IOVA_OFFSET, word[q]);
      ack_psn[q] = -1;
      outstanding[q] = 0;
    end
    fork
      // responder side stalls
      forever begin
        @(posedge clk);
        mchk_ready <= $urandom % 100 < 80;
        pay_req_ready <= $urandom % 100 < 80;
        ring_req_ready <= $urandom % 100 < 80;
        wr_req_ready <= $urandom % 100 < 80;
      end
    join_none
    for (int k = 0; k < 160; k++) begin
      int q = $urandom % QPS;
      int pick = $urandom % 10;
      int psn = next_psn[q];
      rsp_slot <= 10'(SLOT + q);
      rsp_qpn <= 16'(QPN + q);
      while (outstanding[q] >= 12) begin
        @(posedge clk);
        while (sent.size() != 0) begin
          sent_t s = sent.pop_front();
          int sq = s.slot - SLOT;
          if (s.opcode == `BSR_OP_ACK) begin
            if (s.syn != {`BSR_SYN_ACK, `BSR_CREDIT_INVALID}) fail($sformatf("NAK %02x", s.syn));
            if (s.psn <= ack_psn[sq]) fail($sformatf("QP %0d ACK PSN %0d after %0d", sq, s.psn, ack_psn[sq]));
            ack_psn[sq] = s.psn;
            if (expect_psn[sq].size() != 0 && expect_psn[sq][0] < s.psn)
              fail($sformatf("QP %0d ACK %0d before response %0d", sq, s.psn, expect_psn[sq][0]));
            continue;
          end
          if (expect_psn[sq].size() == 0) begin
            fail($sformatf("QP %0d unexpected response PSN %0d", sq, s.psn));
            continue;
          end
          if (s.psn != expect_psn[sq][0] || s.len != expect_len[sq][0])
            fail($sformatf("QP %0d response PSN %0d length %0d, expected %0d %0d", sq, s.psn, s.len,
                           expect_psn[sq][0], expect_len[sq][0]));
          if (s.opcode == `BSR_OP_ATOMIC_ACK) begin
            if (s.orig != expect_orig[sq][0])
              fail($sformatf("QP %0d PSN %0d original %016x, expected %016x", sq, s.psn, s.orig,
                             expect_orig[sq][0]));
            outstanding[sq]--;
          end else begin
            for (int i = 0; i < s.len; i++) begin
              if (s.data[i] != host_byte(expect_va[sq][0] + IOVA_OFFSET + i)) begin
                fail($sformatf("QP %0d PSN %0d byte %0d", sq, s.psn, i));
                break;
              end
            end
            if (s.opcode == `BSR_OP_READ_RESP_LAST || s.opcode == `BSR_OP_READ_RESP_ONLY)
              outstanding[sq]--;
          end
          void'(expect_psn[sq].pop_front());
          void'(expect_len[sq].pop_front());
          void'(expect_va[sq].pop_front());
          void'(expect_orig[sq].pop_front());
          checked++;
        end
      end
      while (hist_psn[q].size() > 8) begin
        void'(hist_psn[q].pop_front());
        void'(hist_len[q].pop_front());
        void'(hist_va[q].pop_front());
        void'(hist_orig[q].pop_front());
        void'(hist_atomic[q].pop_front());
      end
      if (pick == 9 && hist_psn[q].size() != 0) begin
        // duplicate of one of the last eight Reads or Atomics
        int h = $urandom % hist_psn[q].size();
        duplicates++;
        if (hist_atomic[q][h]) begin
          expect_psn[q].push_back(hist_psn[q][h]);
          expect_len[q].push_back(0);
          expect_va[q].push_back(0);
          expect_orig[q].push_back(hist_orig[q][h]);
          send_rsp(`BSR_RK_DUP, `BSR_OP_FETCH_ADD, hist_psn[q][h], msn[q], ATOMIC_VA + 64 * q, 8, 1);
          total++;
        end else begin
          int n = (hist_len[q][h] == 0) ? 1 : (hist_len[q][h] + 255) / 256;
          int j = $urandom % n;
          int len = hist_len[q][h] - 256 * j;
          int m = (len <= 0) ? 1 : (len + 255) / 256;
          if (len < 0) len = 0;
          for (int i = 0; i < m; i++) begin
            expect_psn[q].push_back(hist_psn[q][h] + j + i);
            expect_len[q].push_back(i == m - 1 ? len - 256 * i : 256);
            expect_va[q].push_back(hist_va[q][h] + 256 * (j + i));
            expect_orig[q].push_back(0);
          end
          send_rsp(`BSR_RK_DUP, `BSR_OP_READ_REQ, hist_psn[q][h] + j, msn[q],
                   hist_va[q][h] + 256 * j, len);
          total += m;
        end
        outstanding[q]++;
      end else if (pick < 5) begin
        int len = ($urandom % 4 == 0) ? 0 : 1 + $urandom % 1500;
        longint unsigned va = READ_VA + 4096 * q + $urandom % 4096;
        int n = (len == 0) ? 1 : (len + 255) / 256;
        msn[q]++;
        for (int i = 0; i < n; i++) begin
          expect_psn[q].push_back(psn + i);
          expect_len[q].push_back(i == n - 1 ? len - 256 * i : 256);
          expect_va[q].push_back(va + 256 * i);
          expect_orig[q].push_back(0);
        end
        outstanding[q]++;
        hist_psn[q].push_back(psn);
        hist_len[q].push_back(len);
        hist_va[q].push_back(va);
        hist_orig[q].push_back(0);
        hist_atomic[q].push_back(0);
        send_rsp(`BSR_RK_JOB, `BSR_OP_READ_REQ, psn, msn[q], va, len);
        next_psn[q] = psn + n;
        total += n;
      end else if (pick < 7) begin
        logic [63:0] add = $urandom;
        bit cas = $urandom % 2;
        logic [63:0] cmp = ($urandom % 2) ? word[q] : 64'h1;
        msn[q]++;
        expect_psn[q].push_back(psn);
        expect_len[q].push_back(0);
        expect_va[q].push_back(0);
        expect_orig[q].push_back(word[q]);
        outstanding[q]++;
        hist_psn[q].push_back(psn);
        hist_len[q].push_back(0);
        hist_va[q].push_back(0);
        hist_orig[q].push_back(word[q]);
        hist_atomic[q].push_back(1);
        send_rsp(`BSR_RK_JOB, cas ? `BSR_OP_CMP_SWAP : `BSR_OP_FETCH_ADD, psn, msn[q],
                 ATOMIC_VA + 64 * q, 8, add, cmp);
        word[q] = cas ? (cmp == word[q] ? add : word[q]) : word[q] + add;
        next_psn[q] = psn + 1;
        total++;
      end else if (pick < 9) begin
        msn[q]++;
        if ($urandom % 2) placement_write(20 + $urandom % 200);
        send_rsp(`BSR_RK_ACK, `BSR_OP_SEND_ONLY, psn, msn[q], 0, 0);
        next_psn[q] = psn + 1;
      end
    end
    repeat (20000) begin
      @(posedge clk);
      if (sent.size() != 0) break;
    end
    // drain what is left
    for (int wait_cycles = 0; wait_cycles < 50000; wait_cycles++) begin
      @(posedge clk);
      while (sent.size() != 0) begin
        sent_t s = sent.pop_front();
        int sq = s.slot - SLOT;
        if (s.opcode == `BSR_OP_ACK) continue;
        if (expect_psn[sq].size() == 0 || s.psn != expect_psn[sq][0]) begin
          fail($sformatf("QP %0d response PSN %0d out of order", sq, s.psn));
          continue;
        end
        if (s.opcode == `BSR_OP_ATOMIC_ACK && s.orig != expect_orig[sq][0])
          fail($sformatf("QP %0d PSN %0d original %016x, expected %016x", sq, s.psn, s.orig,
                         expect_orig[sq][0]));
        void'(expect_psn[sq].pop_front());
        void'(expect_len[sq].pop_front());
        void'(expect_va[sq].pop_front());
        void'(expect_orig[sq].pop_front());
        checked++;
      end
    end
    for (int q = 0; q < QPS; q++) begin
      if (expect_psn[q].size() != 0) fail($sformatf("QP %0d: %0d responses missing from PSN %0d", q,
                                                    expect_psn[q].size(), expect_psn[q][0]));
      if (host_word(ATOMIC_VA + 64 * q + IOVA_OFFSET) != word[q])
        fail($sformatf("QP %0d atomic word %016x, expected %016x", q,
                       host_word(ATOMIC_VA + 64 * q + IOVA_OFFSET), word[q]));
    end
    $display("  %0d responses checked of %0d expected, %0d duplicates", checked, total, duplicates);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("responder read smoke test %s", test_name);
    fill_data[`BSR_CB_PMTU] = `BSR_PMTU_256;
    fill_data[`BSR_CB_MAX_IRD] = 5'd4;
    if ($test$plusargs("test=random") || $test$plusargs("test=pool_full") ||
        $test$plusargs("test=atomic_shared"))
      fill_data[`BSR_CB_MAX_IRD] = 5'd16;
    fill_data[`BSR_CB_PD] = 24'h42;
    repeat (10) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    fill_valid <= 1;
    do @(posedge clk); while (!fill_ready);
    fill_valid <= 0;
    @(posedge clk);
    case (test_name)
      "ird": run_ird();
      "error": run_error();
      "order": run_order();
      "random": run_random();
      "atomic_wait": run_atomic_wait();
      "pool_full": run_pool_full();
      "atomic_shared": run_atomic_shared();
      default: run_basic();
    endcase
    $display("checking");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("ERROR: watchdog");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
