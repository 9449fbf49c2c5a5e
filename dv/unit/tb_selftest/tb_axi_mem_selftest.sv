// Host memory model self-test

`timescale 1ns/1ps

module tb_axi_mem_selftest;
  import bsr_tb_pkg::*;

`ifdef BSR_BUILD_400G
  localparam integer DATA_W = 1024;
`else
  localparam integer DATA_W = 512;
`endif
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer ID_W = 8;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.0417 clk = ~clk;

  // Master side of the bus
  reg  [ID_W-1:0]   awid = '0;
  reg  [63:0]       awaddr = '0;
  reg  [7:0]        awlen = '0;
  reg  [2:0]        awsize = $clog2(KEEP_W);
  reg  [1:0]        awburst = 2'b01;
  reg               awvalid = 1'b0;
  wire              awready;
  reg  [DATA_W-1:0] wdata = '0;
  reg  [KEEP_W-1:0] wstrb = '0;
  reg               wlast = 1'b0;
  reg               wvalid = 1'b0;
  wire              wready;
  wire [ID_W-1:0]   bid;
  wire [1:0]        bresp;
  wire              bvalid;
  reg               bready = 1'b0;
  reg  [ID_W-1:0]   arid = '0;
  reg  [63:0]       araddr = '0;
  reg  [7:0]        arlen = '0;
  reg  [2:0]        arsize = $clog2(KEEP_W);
  reg  [1:0]        arburst = 2'b01;
  reg               arvalid = 1'b0;
  wire              arready;
  wire [ID_W-1:0]   rid;
  wire [DATA_W-1:0] rdata;
  wire [1:0]        rresp;
  wire              rlast;
  wire              rvalid;
  reg               rready = 1'b0;

  bsr_tb_axi_mem #(.DATA_W(DATA_W), .ID_W(ID_W)) u_mem (
    .clk(clk), .rst(rst),
    .s_axi_awid(awid), .s_axi_awaddr(awaddr), .s_axi_awlen(awlen), .s_axi_awsize(awsize),
    .s_axi_awburst(awburst), .s_axi_awvalid(awvalid), .s_axi_awready(awready),
    .s_axi_wdata(wdata), .s_axi_wstrb(wstrb), .s_axi_wlast(wlast), .s_axi_wvalid(wvalid),
    .s_axi_wready(wready),
    .s_axi_bid(bid), .s_axi_bresp(bresp), .s_axi_bvalid(bvalid), .s_axi_bready(bready),
    .s_axi_arid(arid), .s_axi_araddr(araddr), .s_axi_arlen(arlen), .s_axi_arsize(arsize),
    .s_axi_arburst(arburst), .s_axi_arvalid(arvalid), .s_axi_arready(arready),
    .s_axi_rid(rid), .s_axi_rdata(rdata), .s_axi_rresp(rresp), .s_axi_rlast(rlast),
    .s_axi_rvalid(rvalid), .s_axi_rready(rready)
  );

  bsr_axi_checker #(.DATA_W(DATA_W), .ID_W(ID_W)) u_check (
    .clk(clk), .rst(rst),
    .m_axi_awid(awid), .m_axi_awaddr(awaddr), .m_axi_awlen(awlen), .m_axi_awsize(awsize),
    .m_axi_awburst(awburst), .m_axi_awvalid(awvalid), .m_axi_awready(awready),
    .m_axi_wdata(wdata), .m_axi_wstrb(wstrb), .m_axi_wlast(wlast), .m_axi_wvalid(wvalid),
    .m_axi_wready(wready),
    .m_axi_bid(bid), .m_axi_bresp(bresp), .m_axi_bvalid(bvalid), .m_axi_bready(bready),
    .m_axi_arid(arid), .m_axi_araddr(araddr), .m_axi_arlen(arlen), .m_axi_arsize(arsize),
    .m_axi_arburst(arburst), .m_axi_arvalid(arvalid), .m_axi_arready(arready),
    .m_axi_rid(rid), .m_axi_rdata(rdata), .m_axi_rresp(rresp), .m_axi_rlast(rlast),
    .m_axi_rvalid(rvalid), .m_axi_rready(rready)
  );

  // Expected memory, kept by the test
  byte unsigned shadow[longint unsigned];
  string failure = "";

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
    $display("tb_axi_mem_selftest: error: %s", reason);
  endfunction

  function automatic byte unsigned expect_byte(longint unsigned addr);
    return shadow.exists(addr) ? shadow[addr] : 8'h00;
  endfunction

  // Request queues of the driver
  typedef struct {
    bit [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    bit [1:0] resp;
    longint unsigned issue_cycle;
  } req_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } beat_t;

  req_t  ar_q[$];
  req_t  aw_q[$];
  beat_t w_q[$];
  req_t  open_reads[int unsigned];
  int unsigned read_beat[int unsigned];
  bit [1:0] b_expect[$];
  int unsigned valid_pct = 100;
  int unsigned ready_pct = 100;
  int unsigned reads_finished;
  int unsigned writes_finished;
  int unsigned interleaves;
  int unsigned overtakes;
  int unsigned resp_errors_seen;
  longint unsigned first_beat_latency;
  longint unsigned cycle;
  longint unsigned beat_error_lo;
  longint unsigned beat_error_hi;
  bit [ID_W-1:0] b_order[$];
  int last_rid = -1;
  bit last_rlast = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(int unsigned pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

  // AR driver
  always @(posedge clk) begin
    if (rst) arvalid <= 1'b0;
    else begin
      if (arvalid && arready) begin
        req_t r;
        r = ar_q.pop_front();
        r.issue_cycle = cycle;
        open_reads[r.id] = r;
        read_beat[r.id] = 0;
      end
      if (!(arvalid && !arready)) begin
        if (ar_q.size() != 0 && !open_reads.exists(ar_q[0].id) && chance(valid_pct)) begin
          arvalid <= 1'b1;
          arid <= ar_q[0].id;
          araddr <= ar_q[0].addr;
          arlen <= ar_q[0].len;
        end else arvalid <= 1'b0;
      end
    end
  end

  // R checker
  always @(posedge clk) begin
    if (rst) rready <= 1'b0;
    else begin
      if (rvalid && rready) begin
        if (!open_reads.exists(rid)) fail($sformatf("R beat for idle ID %h", rid));
        else begin
          req_t r;
          int unsigned beat;
          longint unsigned base;
          bit [1:0] want_resp;
          r = open_reads[rid];
          beat = read_beat[rid];
          if (beat == 0 && first_beat_latency == 0) first_beat_latency = cycle - r.issue_cycle;
          if (!last_rlast && rid != last_rid) interleaves++;
          last_rid = rid;
          last_rlast = rlast;
          base = (r.addr & ~longint'(KEEP_W - 1)) + beat * KEEP_W;
          want_resp = r.resp;
          if (want_resp == 2'b00 && base < beat_error_hi && base + KEEP_W > beat_error_lo) want_resp = 2'b10;
          if (rresp != want_resp)
            fail($sformatf("read %h beat %0d resp %0d, expected %0d", r.addr, beat, rresp, want_resp));
          if (rresp != 2'b00) resp_errors_seen++;
          for (int i = 0; i < KEEP_W && want_resp == 2'b00; i++) begin
            if (rdata[8 * i +: 8] !== expect_byte(base + i)) begin
              fail($sformatf("read %h byte %h got %h expected %h", r.addr, base + i,
                             rdata[8 * i +: 8], expect_byte(base + i)));
              break;
            end
          end
          if (rlast != (beat == r.len)) fail($sformatf("RLAST on beat %0d of %0d", beat, r.len + 1));
          read_beat[rid] = beat + 1;
          if (rlast) begin
            foreach (open_reads[k]) if (open_reads[k].issue_cycle < r.issue_cycle) overtakes++;
            open_reads.delete(rid);
            reads_finished++;
          end
        end
      end
      rready <= chance(ready_pct);
    end
  end

  // AW and W drivers
  always @(posedge clk) begin
    if (rst) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        b_expect.push_back(aw_q[0].resp);
        void'(aw_q.pop_front());
      end
      if (!(awvalid && !awready)) begin
        if (aw_q.size() != 0 && chance(valid_pct)) begin
          awvalid <= 1'b1;
          awid <= aw_q[0].id;
          awaddr <= aw_q[0].addr;
          awlen <= aw_q[0].len;
        end else awvalid <= 1'b0;
      end
      if (wvalid && wready) void'(w_q.pop_front());
      if (!(wvalid && !wready)) begin
        if (w_q.size() != 0 && chance(valid_pct)) begin
          wvalid <= 1'b1;
          wdata <= w_q[0].data;
          wstrb <= w_q[0].strb;
          wlast <= w_q[0].last;
        end else wvalid <= 1'b0;
      end
    end
  end

  // B checker
  always @(posedge clk) begin
    if (rst) bready <= 1'b0;
    else begin
      if (bvalid && bready) begin
        if (b_expect.size() == 0) fail("B response with no write");
        else begin
          if (bresp != b_expect[0]) fail($sformatf("BRESP %0d, expected %0d", bresp, b_expect[0]));
          if (bresp != 2'b00) resp_errors_seen++;
          b_order.push_back(bid);
          void'(b_expect.pop_front());
        end
        writes_finished++;
      end
      bready <= chance(ready_pct);
    end
  end

  // Queue a write of random bytes; the shadow follows unless an error is expected
  task automatic queue_write(bit [ID_W-1:0] id, longint unsigned addr, int unsigned len,
                             bit [1:0] resp);
    req_t r;
    longint unsigned base;
    r = '{id: id, addr: addr, len: len, resp: resp, issue_cycle: 0};
    aw_q.push_back(r);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      beat_t b;
      base = (addr & ~longint'(KEEP_W - 1)) + beat * KEEP_W;
      for (int i = 0; i < KEEP_W; i++) begin
        b.data[8 * i +: 8] = $urandom;
        b.strb[i] = (base + i >= addr) && ($urandom_range(7) != 0);
        if (b.strb[i] && resp == 2'b00) shadow[base + i] = b.data[8 * i +: 8];
      end
      b.last = (beat == len);
      w_q.push_back(b);
    end
  endtask

  task automatic queue_read(bit [ID_W-1:0] id, longint unsigned addr, int unsigned len,
                            bit [1:0] resp);
    req_t r;
    r = '{id: id, addr: addr, len: len, resp: resp, issue_cycle: 0};
    ar_q.push_back(r);
  endtask

  // Random burst inside one 4 KB page
  function automatic void random_burst(longint unsigned region, int unsigned size,
                                       output longint unsigned addr, output int unsigned len);
    int unsigned max_beats;
    addr = region + ($urandom_range(size / KEEP_W - 1) * KEEP_W);
    max_beats = (4096 - (addr % 4096)) / KEEP_W;
    len = $urandom_range((max_beats > 16 ? 16 : max_beats) - 1);
    if ($urandom_range(3) == 0) addr += $urandom_range(KEEP_W - 1);
  endfunction

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned n = 0;
    while ((ar_q.size() || open_reads.num() || aw_q.size() || w_q.size() || b_expect.size()) &&
           n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("%s did not finish in %0d cycles", what, limit));
  endtask

  initial begin
    longint unsigned addr;
    int unsigned len;
    bit hit;
    real bw;
    longint unsigned t0;

    $display("tb_axi_mem_selftest: DATA_W=%0d", DATA_W);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Backdoor fill
    $display("tb_axi_mem_selftest: backdoor fill");
    for (longint unsigned a = 64'h1_0000; a < 64'h1_4000; a++) begin
      byte unsigned v;
      v = $urandom;
      u_mem.write_byte(a, v);
      shadow[a] = v;
    end
    u_mem.write64(64'h2_0000, 64'h0123_4567_89AB_CDEF);
    if (u_mem.read32(64'h2_0004) != 32'h0123_4567) fail("backdoor read32");
    for (int i = 0; i < 8; i++) shadow[64'h2_0000 + i] = u_mem.read_byte(64'h2_0000 + i);

    // Writes and reads, short latency, backpressure
    $display("tb_axi_mem_selftest: random writes with backpressure");
    u_mem.set_latency(20, 15);
    u_mem.set_backpressure(60, 70);
    valid_pct = 70;
    ready_pct = 60;
    for (int n = 0; n < 120; n++) begin
      random_burst(64'h1_0000, 16384, addr, len);
      queue_write(n % 4, addr, len, 2'b00);
    end
    wait_idle(200000, "writes");
    for (longint unsigned a = 64'h1_0000; a < 64'h1_4000; a++) begin
      if (u_mem.read_byte(a) !== expect_byte(a)) begin
        fail($sformatf("backdoor byte %h is %h, expected %h", a, u_mem.read_byte(a), expect_byte(a)));
        break;
      end
    end

    $display("tb_axi_mem_selftest: reads out of order and interleaved");
    u_mem.read_reorder = 1;
    u_mem.read_interleave = 1;
    for (int n = 0; n < 200; n++) begin
      random_burst(64'h1_0000, 16384, addr, len);
      queue_read(n % 32, addr, len, 2'b00);
    end
    wait_idle(400000, "reads");
    $display("tb_axi_mem_selftest: %0d reads, %0d overtakes, %0d interleaves",
             reads_finished, overtakes, interleaves);
    if (overtakes == 0) fail("no read returned out of order");
    if (interleaves == 0) fail("no read data interleaved");

    // Error injection
    $display("tb_axi_mem_selftest: error injection");
    u_mem.add_error_range(0, 64'h3_0000, 64'h3_1000, 2'b10);
    u_mem.inject_errors(1, 2, 2'b11);
    resp_errors_seen = 0;
    queue_read(1, 64'h3_0040, 3, 2'b10);
    queue_read(2, 64'h1_0000, 3, 2'b00);
    queue_write(1, 64'h1_1000, 1, 2'b11);
    queue_write(1, 64'h1_2000, 0, 2'b11);
    queue_write(1, 64'h1_3000, 0, 2'b00);
    wait_idle(20000, "error accesses");
    if (resp_errors_seen != 4 + 2) fail($sformatf("%0d error beats seen, 6 expected", resp_errors_seen));
    u_mem.clear_errors();

    // Error on single beats of a burst
    $display("tb_axi_mem_selftest: read beat errors");
    beat_error_lo = 64'h3_8000 + 2 * KEEP_W + 5;
    beat_error_hi = 64'h3_8000 + 4 * KEEP_W - 9;
    u_mem.add_read_beat_errors(beat_error_lo, beat_error_hi, 2'b10);
    resp_errors_seen = 0;
    queue_read(3, 64'h3_8000, 7, 2'b00);
    queue_read(4, 64'h3_8000 + 3 * KEEP_W, 0, 2'b00);
    queue_read(5, 64'h3_8000 + 4 * KEEP_W, 3, 2'b00);
    wait_idle(20000, "beat error reads");
    if (resp_errors_seen != 3) fail($sformatf("%0d error beats seen, 3 expected", resp_errors_seen));
    u_mem.clear_errors();
    beat_error_lo = 0;
    beat_error_hi = 0;

    // Held writes: the held one lands late, a later one of its ID waits for it, another ID passes
    $display("tb_axi_mem_selftest: held writes");
    wait_idle(20000, "writes before the hold");
    u_mem.set_backpressure(100, 100);
    valid_pct = 100;
    ready_pct = 100;
    u_mem.set_latency(20, 30);
    u_mem.hold_writes(64'h4_0000, 64'h4_0000 + KEEP_W, 500);
    b_order.delete();
    begin
      int unsigned first_log;
      longint unsigned issued;
      longint unsigned landed[longint unsigned];
      first_log = u_mem.write_log.size();
      issued = cycle;
      queue_write(6, 64'h4_0000, 0, 2'b00);
      queue_write(6, 64'h4_1000, 1, 2'b00);
      queue_write(9, 64'h4_2000, 0, 2'b00);
      queue_write(9, 64'h4_2000 + 4 * KEEP_W, 0, 2'b00);
      wait_idle(5000, "held writes");
      for (int k = first_log; k < u_mem.write_log.size(); k++)
        landed[u_mem.write_log[k].addr] = u_mem.write_log[k].cycle - issued;
      $display("tb_axi_mem_selftest: held write after %0d cycles, its ID's next after %0d, other ID after %0d",
               landed[64'h4_0000], landed[64'h4_1000], landed[64'h4_2000]);
      if (landed.num() != 4) fail($sformatf("%0d held-phase writes landed, 4 expected", landed.num()));
      else begin
        if (landed[64'h4_0000] < 530) fail("held write landed early");
        if (landed[64'h4_1000] < landed[64'h4_0000]) fail("a write passed an older held write of its ID");
        if (landed[64'h4_2000] >= landed[64'h4_0000]) fail("a write of another ID waited for the held write");
      end
      if (b_order.size() != 4 || b_order[0] != 9 || b_order[1] != 9 || b_order[2] != 6 || b_order[3] != 6)
        fail($sformatf("B order %p, expected the two of ID 9 before the two of ID 6", b_order));
    end
    u_mem.clear_holds();

    // Latency and bandwidth
    $display("tb_axi_mem_selftest: latency and bandwidth");
    u_mem.set_latency(480, 480);
    u_mem.set_backpressure(100, 100);
    u_mem.read_reorder = 0;
    u_mem.read_interleave = 0;
    valid_pct = 100;
    ready_pct = 100;
    first_beat_latency = 0;
    queue_read(0, 64'h1_0000, 0, 2'b00);
    wait_idle(2000, "latency read");
    $display("tb_axi_mem_selftest: first beat after %0d cycles", first_beat_latency);
    if (first_beat_latency < 480 || first_beat_latency > 490)
      fail($sformatf("read latency %0d, expected 480 to 490", first_beat_latency));
    for (int n = 0; n < 128; n++) queue_read(n, 64'h1_0000 + (n % 16) * 1024, 1024 / KEEP_W - 1, 2'b00);
    repeat (500) @(posedge clk);
    u_mem.measure_read_bw(1000, bw);
    $display("tb_axi_mem_selftest: read bandwidth %0.2f bytes per cycle", bw);
    if (bw < 0.95 * KEEP_W) fail($sformatf("read bandwidth %0.2f below one beat per cycle", bw));
    wait_idle(20000, "bandwidth reads");

    // Writes whose latency changes from one to the next, so that younger ones can fall due first
    $display("tb_axi_mem_selftest: writes with a changing latency");
    fork
      begin : vary_latency
        forever begin
          @(posedge clk);
          u_mem.write_latency = $urandom_range(200, 1000);
        end
      end
    join_none
    for (int n = 0; n < 64; n++) queue_write(n % 8, 64'h7_0000 + n * 2 * KEEP_W, 1, 2'b00);

    // rewrite each beat four times from one ID, so the last write must land last
    for (int n = 0; n < 32; n++) queue_write(n % 4, 64'h7_0000 + 128 * KEEP_W + (n % 8) * KEEP_W, 0, 2'b00);
    wait_idle(20000, "writes with a changing latency");
    disable vary_latency;
    u_mem.set_latency(480, 480);
    for (longint unsigned a = 64'h7_0000; a < 64'h7_0000 + 136 * KEEP_W; a++) begin
      if (u_mem.read_byte(a) !== expect_byte(a)) begin
        fail($sformatf("write to %h lost: byte is %h, expected %h", a, u_mem.read_byte(a), expect_byte(a)));
        break;
      end
    end

    // Write hook
    $display("tb_axi_mem_selftest: write hook");
    t0 = cycle;
    queue_write(7, 64'h5_0000, 0, 2'b00);
    u_mem.wait_write(64'h5_0000, 64'h5_0040, 5000, hit);
    if (!hit) fail("write hook did not fire");
    if (cycle - t0 < 480) fail($sformatf("write landed after %0d cycles", cycle - t0));
    u_mem.wait_write(64'h6_0000, 64'h6_0040, 100, hit);
    if (hit) fail("write hook fired for an untouched range");
    wait_idle(5000, "hook write");

    $display("tb_axi_mem_selftest: %0d bytes read, %0d bytes written, %0d protocol errors",
             u_mem.bytes_read, u_mem.bytes_written, u_mem.protocol_errors);
    if (u_mem.protocol_errors != 0) fail("memory model reported protocol errors");
    if (failure == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $finish;
  end
endmodule
