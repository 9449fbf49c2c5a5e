// Scheduler unit test

`timescale 1ns / 1ps

`include "bsr_defs.vh"

module tb_bsr_sched;

  localparam int NUM_QP = 65536;
  localparam int QUANTUM = 24'h00_2000;
  localparam int SESSIONS = 16;

  localparam logic [1:0] SESS_IDLE = 2'd0;
  localparam logic [1:0] SESS_MORE = 2'd1;
  localparam logic [1:0] SESS_BLOCKED = 2'd2;
  localparam logic [1:0] SESS_WAKE = 2'd3;

  // reference QP states
  localparam int M_IDLE = 0;
  localparam int M_ACTIVE = 1;
  localparam int M_ACTIVE_DB = 2;
  localparam int M_BLOCKED = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_db_valid = 1'b0;
  logic s_db_ready;
  logic [`BSR_DB_W-1:0] s_db_data = '0;
  logic s_sess_valid = 1'b0;
  logic s_sess_ready;
  logic [15:0] s_sess_qpn = '0;
  logic [1:0] s_sess_status = '0;
  logic m_local_valid;
  logic m_local_ready = 1'b0;
  logic [`BSR_LI_W-1:0] m_local_data;

  bsr_sched u_dut (
      .clk(clk),
      .rst(rst),
      .tick_now(16'd0),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_data(s_db_data),
      .s_sess_valid(s_sess_valid),
      .s_sess_ready(s_sess_ready),
      .s_sess_qpn(s_sess_qpn),
      .s_sess_status(s_sess_status),
      .s_sess_resume(16'd0),
      .s_sess_paced(1'b0),
      .s_back_valid(1'b0),
      .s_back_ready(),
      .s_back_qpn(16'd0),
      .cfg_quantum(QUANTUM[23:0]),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data)
  );

  // reference model of the scheduler
  typedef struct {
    int qpn;
    int db_needed;
  } ready_entry_t;

  typedef struct {
    int qpn;
    int index;
  } db_entry_t;

  int model_state[int];
  int db_accepted[int];
  int db_forwarded[int];
  ready_entry_t model_ready[$];
  db_entry_t model_db[$];

  // requester-transmit stand-in
  int prod[int];
  int consumed[int];
  bit granted[int];
  int blocked_list[$];
  typedef struct {
    int qpn;
    logic [1:0] status;
    int due;
  } end_t;
  end_t pending_ends[$];

  int errors = 0;
  int grants = 0;
  int cycle = 0;
  int block_percent = 0;
  int ready_percent = 100;
  int hold_max = 4;
  int last_grant_cycle = 0;
  int grant_log[$];
  int grants_held = 0;
  int grants_held_max = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic int model_get(int qpn);
    return model_state.exists(qpn) ? model_state[qpn] : M_IDLE;
  endfunction

  function automatic void model_enqueue(int qpn);
    ready_entry_t entry;
    entry.qpn = qpn;
    entry.db_needed = db_accepted.exists(qpn) ? db_accepted[qpn] : 0;
    model_ready.push_back(entry);
  endfunction

  // apply an accepted event to the model, in acceptance order
  function automatic void model_doorbell(int qpn, int index);
    db_entry_t entry;
    int state = model_get(qpn);
    db_accepted[qpn] = (db_accepted.exists(qpn) ? db_accepted[qpn] : 0) + 1;
    entry.qpn = qpn;
    entry.index = index;
    model_db.push_back(entry);
    if (state == M_IDLE) begin
      model_state[qpn] = M_ACTIVE;
      model_enqueue(qpn);
    end else if (state == M_ACTIVE) begin
      model_state[qpn] = M_ACTIVE_DB;
    end
  endfunction

  function automatic void model_end(int qpn, logic [1:0] status);
    int state = model_get(qpn);
    case (status)
      SESS_IDLE: begin
        if (state == M_ACTIVE_DB) begin
          model_state[qpn] = M_ACTIVE;
          model_enqueue(qpn);
        end else begin
          model_state[qpn] = M_IDLE;
        end
      end
      SESS_MORE: begin
        model_state[qpn] = M_ACTIVE;
        model_enqueue(qpn);
      end
      SESS_BLOCKED: model_state[qpn] = M_BLOCKED;
      default: begin
        if (state == M_IDLE || state == M_BLOCKED) begin
          model_state[qpn] = M_ACTIVE;
          model_enqueue(qpn);
        end else begin
          model_state[qpn] = M_ACTIVE_DB;
        end
      end
    endcase
  endfunction

  // watch accepted events
  always @(posedge clk) begin
    if (!rst && s_db_valid && s_db_ready) begin
      model_doorbell(int'(s_db_data[`BSR_DB_TARGET]), int'(s_db_data[`BSR_DB_VALUE]));
    end
    if (!rst && s_sess_valid && s_sess_ready) begin
      model_end(int'(s_sess_qpn), s_sess_status);
    end
  end

  // Count grants whose session has not ended
  always @(posedge clk) begin
    if (!rst) begin
      int held;
      held = grants_held;
      if (m_local_valid && m_local_ready && m_local_data[`BSR_LI_KIND] == `BSR_LK_GRANT) held++;
      if (s_sess_valid && s_sess_ready && s_sess_status != SESS_WAKE) held--;
      if (held > SESSIONS) begin
        fail($sformatf("%0d grants out, more than the %0d sessions", held, SESSIONS));
      end
      if (held > grants_held_max) grants_held_max = held;
      grants_held = held;
    end
  end

  // items toward the cache, checked against the model
  always @(posedge clk) begin
    if (!rst && m_local_valid && m_local_ready) begin
      int qpn;
      qpn = int'(m_local_data[`BSR_LI_QPN]);
      if (m_local_data[`BSR_LI_KIND] == `BSR_LK_SQ_DB) begin
        if (model_db.size() == 0) begin
          fail($sformatf("unexpected SQ_DB for QP %0d", qpn));
        end else begin
          db_entry_t expect_db;
          expect_db = model_db.pop_front();
          if (expect_db.qpn != qpn || expect_db.index != int'(m_local_data[20+:16])) begin
            fail($sformatf("SQ_DB QP %0d index %0d, expected QP %0d index %0d", qpn,
                           m_local_data[20+:16], expect_db.qpn, expect_db.index));
          end
          db_forwarded[qpn] = (db_forwarded.exists(qpn) ? db_forwarded[qpn] : 0) + 1;
          prod[qpn] = int'(m_local_data[20+:16]);
        end
      end else if (m_local_data[`BSR_LI_KIND] == `BSR_LK_GRANT) begin
        ready_entry_t expect_grant;
        grants++;
        grant_log.push_back(qpn);
        last_grant_cycle = cycle;
        if (int'(m_local_data[20+:24]) != QUANTUM) fail("grant quantum differs from cfg_quantum");
        if (model_ready.size() == 0) begin
          fail($sformatf("unexpected GRANT for QP %0d", qpn));
        end else begin
          expect_grant = model_ready.pop_front();
          if (expect_grant.qpn != qpn) begin
            fail($sformatf("GRANT for QP %0d, expected QP %0d", qpn, expect_grant.qpn));
          end
          if ((db_forwarded.exists(qpn) ? db_forwarded[qpn] : 0) < expect_grant.db_needed) begin
            fail($sformatf("GRANT for QP %0d before its SQ_DB", qpn));
          end
        end
        if (granted.exists(qpn) && granted[qpn]) begin
          fail($sformatf("second GRANT for QP %0d", qpn));
        end
        granted[qpn] = 1'b1;
        begin
          end_t item;
          int work;
          int step;
          work = (prod.exists(qpn) ? prod[qpn] : 0) - (consumed.exists(qpn) ? consumed[qpn] : 0);
          step = $urandom_range(1, 3);
          if (step > work) step = work;
          consumed[qpn] = (consumed.exists(qpn) ? consumed[qpn] : 0) + step;
          item.qpn = qpn;
          item.due = cycle + $urandom_range(0, hold_max);
          if (work > step && $urandom_range(0, 99) < block_percent) begin
            item.status = SESS_BLOCKED;
          end else begin
            item.status = (work > step) ? SESS_MORE : SESS_IDLE;
          end
          pending_ends.push_back(item);
        end
      end else begin
        fail("unknown item kind");
      end
    end
  end

  // random backpressure toward the cache
  always @(posedge clk) begin
    m_local_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // session ends and wakes in order
  always @(posedge clk) begin
    if (rst) begin
      s_sess_valid <= 1'b0;
    end else if (!s_sess_valid || s_sess_ready) begin
      s_sess_valid <= 1'b0;
      if (pending_ends.size() != 0 && pending_ends[0].due <= cycle) begin
        end_t item;
        item = pending_ends.pop_front();
        s_sess_valid <= 1'b1;
        s_sess_qpn <= item.qpn[15:0];
        s_sess_status <= item.status;
        granted[item.qpn] = 1'b0;
        if (item.status == SESS_BLOCKED) blocked_list.push_back(item.qpn);
      end else if (blocked_list.size() != 0 && $urandom_range(0, 7) == 0) begin
        int qpn;
        qpn = blocked_list.pop_front();
        s_sess_valid <= 1'b1;
        s_sess_qpn <= qpn[15:0];
        s_sess_status <= SESS_WAKE;
      end
    end
  end

  int rung[int];

  task automatic ring(int qpn, int count);
    int value;
    value = (rung.exists(qpn) ? rung[qpn] : 0) + count;
    rung[qpn] = value;
    // start on a fresh edge so that the previous doorbell's clear is not overridden
    @(posedge clk);
    s_db_valid <= 1'b1;
    s_db_data <= '0;
    s_db_data[`BSR_DB_KIND] <= `BSR_DB_SQ;
    s_db_data[`BSR_DB_TARGET] <= qpn[15:0];
    s_db_data[`BSR_DB_VALUE] <= value[15:0];
    // sample the handshake between edges
    forever begin
      @(negedge clk);
      if (s_db_ready) break;
    end
    @(posedge clk);
    s_db_valid <= 1'b0;
  endtask

  task automatic drain(int limit);
    int start = cycle;
    // sample between edges, after the drivers' updates have settled
    while (cycle - start < limit) begin
      @(negedge clk);
      if (pending_ends.size() == 0 && blocked_list.size() == 0 && model_ready.size() == 0 &&
          model_db.size() == 0 && !s_sess_valid && !m_local_valid) begin
        repeat (20) @(negedge clk);
        if (pending_ends.size() == 0 && blocked_list.size() == 0 && model_ready.size() == 0 &&
            model_db.size() == 0 && !s_sess_valid && !m_local_valid) begin
          return;
        end
      end
    end
    fail("drain time-out");
  endtask

  task automatic check_done(string phase);
    foreach (rung[qpn]) begin
      if ((consumed.exists(qpn) ? consumed[qpn] : 0) != rung[qpn]) begin
        fail($sformatf("%s: QP %0d consumed %0d of %0d", phase, qpn, consumed[qpn], rung[qpn]));
      end
      if (model_get(qpn) != M_IDLE) begin
        fail($sformatf("%s: QP %0d in state %0d, not idle", phase, qpn, model_get(qpn)));
      end
    end
  endtask

  initial begin
    int start;
    $display("reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // the state RAM sweep takes 4,096 cycles
    @(posedge clk);
    s_db_valid <= 1'b1;
    s_db_data <= '0;
    start = cycle;
    forever begin
      @(negedge clk);
      if (s_db_ready) break;
    end
    @(posedge clk);
    s_db_valid <= 1'b0;
    if (cycle - start < 4000) fail("doorbell taken before the state sweep ended");
    rung[0] = 0;
    drain(1000);
    grant_log.delete();

    $display("phase 1: fairness over 8 busy QPs");
    hold_max = 0;
    for (int q = 0; q < 8; q++) ring(100 + q, 60);
    drain(20000);
    check_done("fairness");
    // every window of 8 grants holds each QP once while all are busy
    for (int k = 16; k + 8 <= 100; k++) begin
      bit seen[int];
      seen.delete();
      for (int j = 0; j < 8; j++) begin
        if (seen.exists(grant_log[k+j])) fail($sformatf("QP %0d twice in grant window %0d",
                                                          grant_log[k+j], k));
        seen[grant_log[k+j]] = 1'b1;
      end
    end
    $display("  %0d grants", grants);

    $display("phase 2: doorbells while granted, random backpressure");
    hold_max = 20;
    ready_percent = 60;
    for (int n = 0; n < 3000; n++) begin
      ring($urandom_range(0, 63), $urandom_range(1, 4));
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    drain(200000);
    check_done("doorbells");
    $display("  %0d grants", grants);

    $display("phase 3: blocked and woken QPs");
    block_percent = 30;
    for (int n = 0; n < 2000; n++) begin
      ring($urandom_range(200, 231), $urandom_range(1, 6));
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
    drain(200000);
    check_done("blocked");
    block_percent = 0;
    $display("  %0d grants", grants);

    $display("phase 4: all 65,536 QPs once");
    hold_max = 2;
    ready_percent = 100;
    grant_log.delete();
    for (int q = 0; q < NUM_QP; q++) ring(q, 1);
    drain(400000);
    check_done("all QPs");
    for (int q = 0; q < NUM_QP && q < grant_log.size(); q++) begin
      if (grant_log[q] != q) begin
        fail($sformatf("grant %0d went to QP %0d", q, grant_log[q]));
        break;
      end
    end
    $display("  %0d grants", grants);

    $display("phase 5: QPs 0 and 65,535 back to back");
    for (int n = 0; n < 200; n++) begin
      ring(0, 1);
      ring(NUM_QP - 1, 2);
    end
    drain(50000);
    check_done("corners");

    $display("phase 6: sessions held long by 48 QPs");
    hold_max = 3000;
    grants_held_max = 0;
    for (int q = 0; q < 48; q++) ring(300 + q, 2);
    drain(200000);
    check_done("held sessions");
    if (grants_held_max != SESSIONS) begin
      fail($sformatf("at most %0d grants out, expected %0d", grants_held_max, SESSIONS));
    end
    $display("  %0d grants, at most %0d out at once", grants, grants_held_max);

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("grants %0d, ends waiting %0d, ready %0d, doorbells %0d, blocked %0d, cycle %0d",
             grants, pending_ends.size(), model_ready.size(), model_db.size(),
             blocked_list.size(), cycle);
    $display("db valid %0d ready %0d sess valid %0d local valid %0d ready %0d", s_db_valid,
             s_db_ready, s_sess_valid, m_local_valid, m_local_ready);
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
