// Pacing calendar test

`timescale 1ns / 1ps

`include "bsr_defs.vh"

module tb_bsr_sched_cal;

  // A small calendar, so that long waits go round the buckets and the entries
  // run out.
  localparam int CAL_ENTRIES = 64;
  localparam int CAL_BUCKETS = 16;
  localparam int QUANTUM = 24'h00_1000;

  localparam logic [1:0] SESS_IDLE = 2'd0;
  localparam logic [1:0] SESS_MORE = 2'd1;
  localparam logic [1:0] SESS_BLOCKED = 2'd2;
  localparam logic [1:0] SESS_WAKE = 2'd3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [15:0] tick_now = '0;
  logic s_db_valid = 1'b0;
  logic s_db_ready;
  logic [`BSR_DB_W-1:0] s_db_data = '0;
  logic s_sess_valid = 1'b0;
  logic s_sess_ready;
  logic [15:0] s_sess_qpn = '0;
  logic [1:0] s_sess_status = '0;
  logic [15:0] s_sess_resume = '0;
  logic s_sess_paced = 1'b0;
  logic m_local_valid;
  logic m_local_ready = 1'b0;
  logic [`BSR_LI_W-1:0] m_local_data;

  bsr_sched #(
      .CAL_ENTRIES(CAL_ENTRIES),
      .CAL_BUCKETS(CAL_BUCKETS)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .tick_now(tick_now),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_data(s_db_data),
      .s_sess_valid(s_sess_valid),
      .s_sess_ready(s_sess_ready),
      .s_sess_qpn(s_sess_qpn),
      .s_sess_status(s_sess_status),
      .s_sess_resume(s_sess_resume),
      .s_sess_paced(s_sess_paced),
      .s_back_valid(1'b0),
      .s_back_ready(),
      .s_back_qpn(16'd0),
      .cfg_quantum(QUANTUM[23:0]),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data)
  );

  typedef struct {
    int qpn;
    logic [1:0] status;
    bit paced;
    int resume;
    int due;
  } end_t;

  int cycle = 0;
  int errors = 0;
  int grants = 0;
  int releases = 0;
  int full_releases = 0;
  int late_max = 0;
  int paced_percent = 0;
  int wait_min = 1;
  int wait_max = 40;
  int hold_max = 4;
  int ready_percent = 100;
  int tick_cycles = 100;

  int prod[int];
  int consumed[int];
  int rung[int];
  bit granted[int];
  bit busy[int];
  bit waiting[int];
  int resume_of[int];
  bit early_ok[int];
  int grant_count[int];
  end_t pending_ends[$];

  always @(posedge clk) cycle <= cycle + 1;

  // the tick counter that the congestion unit keeps
  always @(posedge clk) begin
    if (!rst && cycle % tick_cycles == 0) tick_now <= tick_now + 1'b1;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d tick %0d: %s", cycle, tick_now, message);
  endtask

  // ticks from a to b, modulo 2^16, as a signed number
  function automatic int tick_diff(int a, int b);
    int d = (b - a) & 16'hFFFF;
    return d >= 32768 ? d - 65536 : d;
  endfunction

  // releases from the calendar
  always @(posedge clk) begin
    if (!rst && u_dut.u_cal.full_release) begin
      full_releases++;
      early_ok[int'(u_dut.u_cal.s_ins_qpn)] = 1'b1;
    end
    if (!rst && u_dut.u_cal.m_rel_valid && u_dut.u_cal.m_rel_ready) begin
      int qpn;
      int late;
      qpn = int'(u_dut.u_cal.m_rel_qpn);
      releases++;
      if (!(waiting.exists(qpn) && waiting[qpn])) begin
        fail($sformatf("calendar released QP %0d, which was not waiting", qpn));
      end else if (!(early_ok.exists(qpn) && early_ok[qpn])) begin
        late = tick_diff(resume_of[qpn], int'(tick_now));
        if (late < 0) fail($sformatf("QP %0d released at tick %0d, before its tick %0d", qpn,
                                     tick_now, resume_of[qpn]));
        if (late > 1) fail($sformatf("QP %0d released at tick %0d, %0d ticks after %0d", qpn,
                                     tick_now, late, resume_of[qpn]));
        if (late > late_max) late_max = late;
      end
      waiting[qpn]  = 1'b0;
      early_ok[qpn] = 1'b0;
    end
  end

  // grants: never to a waiting QP, never twice
  always @(posedge clk) begin
    if (!rst && m_local_valid && m_local_ready) begin
      int qpn;
      qpn = int'(m_local_data[`BSR_LI_QPN]);
      if (m_local_data[`BSR_LI_KIND] == `BSR_LK_SQ_DB) begin
        prod[qpn] = int'(m_local_data[20+:16]);
      end else if (m_local_data[`BSR_LI_KIND] == `BSR_LK_GRANT) begin
        end_t item;
        int work;
        int step;
        grants++;
        grant_count[qpn] = (grant_count.exists(qpn) ? grant_count[qpn] : 0) + 1;
        if (waiting.exists(qpn) && waiting[qpn]) begin
          fail($sformatf("GRANT for QP %0d while it waits for tick %0d", qpn, resume_of[qpn]));
        end
        if (granted.exists(qpn) && granted[qpn]) fail($sformatf("second GRANT for QP %0d", qpn));
        granted[qpn] = 1'b1;
        work = (prod.exists(qpn) ? prod[qpn] : 0) - (consumed.exists(qpn) ? consumed[qpn] : 0);
        step = $urandom_range(1, 3);
        if (step > work) step = work;
        consumed[qpn] = (consumed.exists(qpn) ? consumed[qpn] : 0) + step;
        item.qpn = qpn;
        item.status = (work > step) ? SESS_MORE : SESS_IDLE;
        item.paced = busy.exists(qpn) && busy[qpn] ? 1'b0 :
            ($urandom_range(0, 99) < paced_percent);
        item.resume = 0;
        item.due = cycle + $urandom_range(0, hold_max);
        pending_ends.push_back(item);
      end else begin
        fail("unknown item kind");
      end
    end
  end

  always @(posedge clk) begin
    m_local_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // session ends, with the resume tick taken when the end leaves
  always @(posedge clk) begin
    if (rst) begin
      s_sess_valid <= 1'b0;
    end else if (!s_sess_valid || s_sess_ready) begin
      s_sess_valid <= 1'b0;
      if (pending_ends.size() != 0 && pending_ends[0].due <= cycle) begin
        end_t item;
        int resume;
        item = pending_ends.pop_front();
        resume = (int'(tick_now) + $urandom_range(wait_min, wait_max)) & 16'hFFFF;
        s_sess_valid <= 1'b1;
        s_sess_qpn <= item.qpn[15:0];
        s_sess_status <= item.status;
        s_sess_paced <= item.paced;
        s_sess_resume <= resume[15:0];
        granted[item.qpn] = 1'b0;
      end
    end
  end

  // A paced end that would have made the QP ready sends it to the calendar.
  always @(posedge clk) begin
    if (!rst && u_dut.e1_valid_reg && u_dut.defer) begin
      waiting[int'(u_dut.e1_qpn_reg)] = 1'b1;
      resume_of[int'(u_dut.e1_qpn_reg)] = int'(u_dut.e1_resume_reg);
    end
  end

  task automatic ring(int qpn, int count);
    int value;
    value = (rung.exists(qpn) ? rung[qpn] : 0) + count;
    rung[qpn] = value;
    @(posedge clk);
    s_db_valid <= 1'b1;
    s_db_data <= '0;
    s_db_data[`BSR_DB_KIND] <= `BSR_DB_SQ;
    s_db_data[`BSR_DB_TARGET] <= qpn[15:0];
    s_db_data[`BSR_DB_VALUE] <= value[15:0];
    forever begin
      @(negedge clk);
      if (s_db_ready) break;
    end
    @(posedge clk);
    s_db_valid <= 1'b0;
  endtask

  function automatic int waiting_count();
    int n = 0;
    foreach (waiting[qpn]) if (waiting[qpn]) n++;
    return n;
  endfunction

  task automatic drain(int limit);
    int start = cycle;
    while (cycle - start < limit) begin
      @(negedge clk);
      if (pending_ends.size() == 0 && waiting_count() == 0 && !s_sess_valid && !m_local_valid &&
          !u_dut.u_cal.m_rel_valid) begin
        repeat (40) @(negedge clk);
        if (pending_ends.size() == 0 && waiting_count() == 0 && !s_sess_valid &&
            !m_local_valid) begin
          return;
        end
      end
    end
    fail($sformatf("drain time-out, %0d QPs waiting", waiting_count()));
  endtask

  task automatic check_done(string phase);
    foreach (rung[qpn]) begin
      if ((consumed.exists(qpn) ? consumed[qpn] : 0) != rung[qpn]) begin
        fail($sformatf("%s: QP %0d consumed %0d of %0d", phase, qpn, consumed[qpn], rung[qpn]));
      end
    end
    $display("  %0d grants, %0d releases, %0d released for want of an entry, latest %0d tick",
             grants, releases, full_releases, late_max);
  endtask

  initial begin
    int start_grants;
    $display("reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    wait (!u_dut.init_reg && !u_dut.cal_busy);

    $display("phase 1: paced QPs, short waits");
    paced_percent = 60;
    wait_min = 1;
    wait_max = 12;
    for (int n = 0; n < 600; n++) begin
      ring($urandom_range(0, 31), $urandom_range(1, 4));
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    drain(400000);
    check_done("short waits");

    $display("phase 2: waits past the bucket span, with backpressure");
    wait_min = 10;
    wait_max = 120;
    ready_percent = 70;
    hold_max = 20;
    for (int n = 0; n < 400; n++) begin
      ring($urandom_range(100, 131), $urandom_range(1, 4));
      repeat ($urandom_range(0, 10)) @(posedge clk);
    end
    drain(2000000);
    check_done("long waits");

    $display("phase 3: paced QPs do not hold up the others");
    ready_percent = 100;
    hold_max = 2;
    paced_percent = 100;
    wait_min = 200;
    wait_max = 300;
    for (int q = 300; q < 340; q++) ring(q, 6);
    repeat (200) @(posedge clk);
    for (int q = 400; q < 404; q++) busy[q] = 1'b1;
    start_grants = grants;
    for (int q = 400; q < 404; q++) ring(q, 600);
    repeat (4000) @(posedge clk);
    if (waiting_count() < 30) fail($sformatf("only %0d QPs waiting", waiting_count()));
    if (grants - start_grants < 400) begin
      fail($sformatf("%0d grants in 4,000 cycles beside waiting QPs", grants - start_grants));
    end
    $display("  %0d grants in 4,000 cycles while %0d QPs wait", grants - start_grants,
             waiting_count());
    drain(2000000);
    check_done("others");

    $display("phase 4: more paced QPs than calendar entries");
    start_grants = full_releases;
    wait_min = 100;
    wait_max = 150;
    for (int q = 1000; q < 1000 + 2 * CAL_ENTRIES; q++) ring(q, 8);
    drain(2000000);
    check_done("full calendar");
    if (full_releases == start_grants) fail("no QP found the calendar full");

    $display("phase 5: waits across the tick counter wrap");
    wait_min = 1;
    wait_max = 30;
    paced_percent = 50;
    tick_cycles = 4;
    wait (tick_now >= 16'hFFC0);
    tick_cycles = 100;
    for (int n = 0; n < 300; n++) begin
      ring($urandom_range(2000, 2015), $urandom_range(1, 3));
      repeat ($urandom_range(0, 8)) @(posedge clk);
    end
    drain(1000000);
    check_done("wrap");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #40000000;
    $display("TEST FAILED: time-out, %0d grants, %0d waiting, %0d ends pending", grants,
             waiting_count(), pending_ends.size());
    $finish;
  end

endmodule
