// Timer wheel test environment

`timescale 1ns / 1ps

`include "bsr_defs.vh"

module timer_env #(
    parameter int NUM_QP  = 65536,
    parameter int COUNT_W = 17
);

  localparam int TICK = 492;
  localparam int ROWS = NUM_QP / 256;
  localparam int MAX_TICKS = (1 << (COUNT_W - 1)) - 1;
  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_ACK = 2'd1;
  localparam logic [1:0] KIND_RNR = 2'd2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic tick;
  logic s_arm_valid = 1'b0;
  logic s_arm_ready;
  logic [15:0] s_arm_qpn = '0;
  logic [1:0] s_arm_kind = '0;
  logic [7:0] s_arm_gen = '0;
  logic [15:0] s_arm_ticks = '0;
  logic s_wait_free = 1'b1;
  logic m_local_valid;
  logic m_local_ready = 1'b1;
  logic [`BSR_LI_W-1:0] m_local_data;
  logic [255:0] fire_valid;
  logic [15:0] fire_qpn;

  bsr_timer #(
      .NUM_QP (NUM_QP),
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .tick(tick),
      .s_arm_valid(s_arm_valid),
      .s_arm_ready(s_arm_ready),
      .s_arm_qpn(s_arm_qpn),
      .s_arm_kind(s_arm_kind),
      .s_arm_gen(s_arm_gen),
      .s_arm_ticks(s_arm_ticks),
      .s_wait_free(s_wait_free),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .fire_valid(fire_valid),
      .fire_qpn(fire_qpn)
  );

  // cycle count and free-running tick
  longint cycle = 0;
  int tick_offset = 100;
  assign tick = (cycle % TICK) == tick_offset;

  // reference timers
  typedef struct {
    logic [7:0] gen;
    logic [1:0] kind;
    bit optional;
  } owed_t;

  bit active[NUM_QP];
  logic [7:0] act_gen[NUM_QP];
  logic [1:0] act_kind[NUM_QP];
  longint act_expiry[NUM_QP];
  int act_serial[NUM_QP];
  owed_t owed[NUM_QP][$];
  logic [7:0] next_gen[NUM_QP];

  typedef struct {
    int qpn;
    int serial;
  } watch_t;
  watch_t watch[longint][$];

  int errors = 0;
  int arms = 0;
  int disarms = 0;
  int fires = 0;
  int deliveries = 0;
  int optional_dropped = 0;
  int owed_count = 0;
  int active_count = 0;
  longint worst_late = -1;
  longint best_late = -1;
  longint late_sum = 0;
  longint busiest_tick_fires = 0;
  longint tick_fires = 0;
  int arm_stall_cycles = 0;
  int longest_arm_stall = 0;
  int arm_stall_run = 0;
  longint open_cycles = 0;
  longint open_deliveries = 0;
  bit wait_free_d = 1'b1;
  bit out_taken_d = 1'b1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // clear the reference after a reset
  task automatic model_reset();
    for (int q = 0; q < NUM_QP; q++) begin
      active[q] = 1'b0;
      owed[q].delete();
    end
    watch.delete();
    owed_count   = 0;
    active_count = 0;
  endtask

  // check every event of the cycle against the reference
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (tick) begin
      busiest_tick_fires = (tick_fires > busiest_tick_fires) ? tick_fires : busiest_tick_fires;
      tick_fires = 0;
    end

    if (!rst) begin
      // timers recorded as expired
      if (fire_valid != '0) begin
        for (int i = 0; i < 256; i++) begin
          if (fire_valid[i]) begin
            int q;
            longint late;
            q = int'(fire_qpn) + i;
            fires++;
            tick_fires++;
            if (q >= NUM_QP || !active[q]) begin
              fail($sformatf("QPN %0d fired with no timer armed", q));
            end else begin
              late = cycle - act_expiry[q];
              if (late < 0) fail($sformatf("QPN %0d fired %0d cycles early", q, -late));
              if (late >= TICK) fail($sformatf("QPN %0d fired %0d cycles late", q, late));
              if (late > worst_late) worst_late = late;
              if (best_late < 0 || late < best_late) best_late = late;
              late_sum += late;
              active[q] = 1'b0;
              active_count--;
              owed[q].push_back('{gen: act_gen[q], kind: act_kind[q], optional: 1'b0});
              owed_count++;
            end
          end
        end
      end

      // arms, rearms and disarms
      if (s_arm_valid && s_arm_ready) begin
        int q;
        q = int'(s_arm_qpn);
        if (active[q]) begin
          active[q] = 1'b0;
          active_count--;
        end
        foreach (owed[q][k]) begin
          if (!owed[q][k].optional) begin
            owed[q][k].optional = 1'b1;
            owed_count--;
          end
        end
        if (s_arm_kind == KIND_IDLE) begin
          disarms++;
        end else begin
          arms++;
          active[q] = 1'b1;
          active_count++;
          act_gen[q] = s_arm_gen;
          act_kind[q] = s_arm_kind;
          act_expiry[q] = cycle + longint'(s_arm_ticks) * TICK;
          act_serial[q]++;
          watch[act_expiry[q]/TICK+2].push_back('{qpn: q, serial: act_serial[q]});
        end
      end

      // stalls of the arm input
      if (s_arm_valid && !s_arm_ready) begin
        arm_stall_cycles++;
        arm_stall_run++;
        if (arm_stall_run > longest_arm_stall) longest_arm_stall = arm_stall_run;
      end else begin
        arm_stall_run = 0;
      end

      // delivery rate while expiries are owed and the cache takes them
      if (owed_count >= 1024 && s_wait_free && m_local_ready) begin
        open_cycles++;
        if (m_local_valid) open_deliveries++;
      end

      // delivered expiries
      if (m_local_valid && out_taken_d && !wait_free_d) begin
        fail("an expiry was presented while no wait entry was free");
      end
      if (m_local_valid && m_local_ready) begin
        int q;
        int found;
        logic [`BSR_LI_BODY_W-1:0] body;
        logic [7:0] gen;
        logic [1:0] kind;
        q = int'(m_local_data[`BSR_LI_QPN]);
        body = m_local_data[`BSR_LI_BODY];
        gen = body[`BSR_LB_TIMER_GEN];
        kind = body[`BSR_LB_TIMER_KIND];
        deliveries++;
        if (m_local_data[`BSR_LI_KIND] != `BSR_LK_TIMER) fail("local item is not a TIMER item");
        if (body[`BSR_LI_BODY_W-1:10] != '0) fail("TIMER item body has stray bits");
        found = -1;
        if (q < NUM_QP) begin
          foreach (owed[q][k]) begin
            if (found < 0 && owed[q][k].gen == gen && owed[q][k].kind == kind) found = k;
          end
        end
        if (found < 0) begin
          fail($sformatf("QPN %0d delivered kind %0d gen %0d that never fired", q, kind, gen));
        end else begin
          for (int k = 0; k < found; k++) begin
            if (!owed[q][0].optional) begin
              fail($sformatf("QPN %0d expiry delivered out of order", q));
              owed_count--;
            end else begin
              optional_dropped++;
            end
            void'(owed[q].pop_front());
          end
          if (!owed[q][0].optional) owed_count--;
          void'(owed[q].pop_front());
        end
      end

      // timers that should have fired by now
      if (tick && watch.exists(cycle / TICK)) begin
        foreach (watch[cycle/TICK][k]) begin
          watch_t w;
          w = watch[cycle/TICK][k];
          if (active[w.qpn] && act_serial[w.qpn] == w.serial && cycle >= act_expiry[w.qpn] + TICK) begin
            fail($sformatf("QPN %0d did not fire within a tick of its expiry", w.qpn));
          end
        end
        watch.delete(cycle / TICK);
      end
    end

    wait_free_d <= s_wait_free;
    out_taken_d <= !m_local_valid || m_local_ready;
  end

  // arm driver
  int unsigned arm_q[$];
  logic [1:0] arm_kind_q[$];
  int arm_ticks_q[$];

  // A duration below one is a tick number for the timer to fall due in.
  task automatic queue_arm(input int q, input logic [1:0] kind, input int ticks);
    arm_q.push_back(q);
    arm_kind_q.push_back(kind);
    arm_ticks_q.push_back(ticks);
  endtask

  always @(posedge clk) begin
    if (rst) begin
      s_arm_valid <= 1'b0;
    end else if (!s_arm_valid || s_arm_ready) begin
      if (arm_q.size() > 0) begin
        int q;
        int ticks;
        q = arm_q.pop_front();
        ticks = arm_ticks_q.pop_front();
        if (ticks < 1) begin
          ticks = -ticks - tick_now();
          if (ticks < 1) ticks = 1;
        end
        s_arm_valid <= 1'b1;
        s_arm_qpn   <= 16'(q);
        s_arm_kind  <= arm_kind_q.pop_front();
        s_arm_ticks <= 16'(ticks);
        s_arm_gen   <= next_gen[q];
        next_gen[q] <= next_gen[q] + 8'd1;
      end else begin
        s_arm_valid <= 1'b0;
      end
    end
  end

  // output handshake and wait-entry pacing
  int ready_percent = 90;
  int free_percent = 95;
  int free_hold = 0;
  int free_low_cycles = 0;

  always @(posedge clk) begin
    m_local_ready <= ($urandom_range(99) < ready_percent);
    if (free_hold > 0) begin
      free_hold <= free_hold - 1;
    end else begin
      s_wait_free <= ($urandom_range(99) < free_percent);
      if ($urandom_range(999) == 0) begin
        s_wait_free <= 1'b0;
        free_hold   <= free_low_cycles;
      end
    end
  end

  // test helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_arms_sent();
    while (arm_q.size() > 0 || s_arm_valid) @(posedge clk);
  endtask

  function automatic int tick_now();
    return int'((cycle - tick_offset) / TICK);
  endfunction

  function automatic int random_ticks(input int limit);
    int top;
    top = (limit < MAX_TICKS) ? limit : MAX_TICKS;
    if ($urandom_range(9) == 0) return $urandom_range(top, 1);
    return $urandom_range((top < 6) ? top : 6, 1);
  endfunction

  task automatic drain(input longint limit);
    longint start;
    start = cycle;
    while ((active_count > 0 || owed_count > 0) && cycle - start < limit) begin
      wait_cycles(TICK);
      $display("drain: cycle %0d, %0d timers armed, %0d expiries owed", cycle, active_count,
               owed_count);
    end
    // let optional expiries already in flight leave
    wait_cycles(4 * TICK);
    if (active_count > 0) fail($sformatf("%0d timers never fired", active_count));
    if (owed_count > 0) fail($sformatf("%0d expiries never delivered", owed_count));
  endtask

  task automatic start(input int reset_cycles);
    rst <= 1'b1;
    wait_cycles(reset_cycles);
    model_reset();
    rst <= 1'b0;
  endtask

  // random arms, rearms and disarms on a crowded set of QPNs
  task automatic run_random(input int ticks, input int pool_size, input int arm_percent);
    int pool[$];
    int rows[5];
    rows = '{0, 1, ROWS / 2, ROWS - 2, ROWS - 1};
    for (int i = 0; i < pool_size; i++) begin
      int row;
      row = (i < pool_size * 3 / 4) ? rows[$urandom_range(4)] : $urandom_range(ROWS - 1);
      pool.push_back((row << 8) | $urandom_range(255));
    end

    for (int t = 0; t < ticks; t++) begin
      for (int c = 0; c < TICK; c++) begin
        bit burst;
        burst = (t % 7) == 3;
        if (arm_q.size() < 4 && (burst || $urandom_range(99) < arm_percent)) begin
          int q;
          int pick;
          q = pool[$urandom_range(pool.size()-1)];
          pick = $urandom_range(9);
          queue_arm(q, (pick < 2) ? KIND_IDLE : ((pick < 7) ? KIND_ACK : KIND_RNR), random_ticks(40
                    ));
        end
        @(posedge clk);
      end
      if (t % 10 == 9) begin
        $display("random: tick %0d, %0d arms, %0d disarms, %0d fires, %0d delivered", t + 1, arms,
                 disarms, fires, deliveries);
      end
    end
    wait_arms_sent();
  endtask

  // every QPN armed at the highest rate the input takes
  task automatic run_full();
    int order  [];
    int common;
    order = new[NUM_QP];
    foreach (order[i]) order[i] = i;
    order.shuffle();

    // Half of the timers fall due in one tick soon after the last arm.
    common = tick_now() + NUM_QP / TICK + 12;
    foreach (order[i]) begin
      int ticks;
      if (order[i] % 2 == 0) begin
        ticks = -common;
      end else begin
        ticks = 1 + $urandom_range(39);
      end
      queue_arm(order[i], (order[i] % 3 == 0) ? KIND_RNR : KIND_ACK, ticks);
    end

    while (arm_q.size() > 0 || s_arm_valid) begin
      wait_cycles(TICK);
      if (tick_now() % 10 == 0) begin
        $display("full: cycle %0d, %0d armed, %0d fired, %0d delivered, %0d stall cycles", cycle,
                 arms, fires, deliveries, arm_stall_cycles);
      end
    end
    $display("full: all %0d armed by cycle %0d", arms, cycle);
  endtask

  // reset while timers run, then arm right after the clearing sweep
  task automatic check_sweep(input string label);
    longint release_cycle;
    int ready_at;
    int tick_at;
    int arm_at;
    int expected;
    int arms_before;

    release_cycle = cycle;
    arms_before = arms;
    ready_at = -1;
    tick_at = -1;
    arm_at = -1;
    for (int i = 0; i < TICK + ROWS + 4; i++) begin
      @(posedge clk);
      if (tick && tick_at < 0) tick_at = int'(cycle - release_cycle);
      if (s_arm_ready && ready_at < 0) ready_at = int'(cycle - release_cycle);
      if (s_arm_valid && s_arm_ready && arm_at < 0) arm_at = int'(cycle - release_cycle);
    end
    expected = (tick_at + 1 > ROWS + 1) ? tick_at + 1 : ROWS + 1;
    $display(
        "reset: %s, first tick %0d cycles after reset, arm input ready after %0d, arm taken after %0d",
        label, tick_at, ready_at, arm_at);
    if (ready_at != expected) begin
      fail($sformatf("arm input ready after %0d cycles, expected %0d", ready_at, expected));
    end
    if (arm_at != expected || arms != arms_before + 1)
      fail("the waiting arm was not taken at once");
  endtask

  task automatic run_reset();

    // hold back deliveries so that expiries are waiting at the reset
    run_random(12, 200, 40);
    free_percent = 0;
    wait_cycles(3 * TICK);
    free_percent = 95;
    $display("reset: reset with %0d timers armed and %0d expiries owed", active_count, owed_count);
    arm_q.delete();
    arm_kind_q.delete();
    arm_ticks_q.delete();

    // release reset so that a tick falls inside the sweep
    while ((cycle - tick_offset) % TICK != TICK - ROWS / 2 - 3) @(posedge clk);
    start(3);
    queue_arm(5, KIND_ACK, 2);
    check_sweep("tick inside the sweep");

    // release reset so that the first tick comes after the sweep
    run_random(6, 100, 40);
    arm_q.delete();
    arm_kind_q.delete();
    arm_ticks_q.delete();
    while ((cycle - tick_offset) % TICK != TICK - ROWS - 155) @(posedge clk);
    start(5);
    queue_arm(NUM_QP - 1, KIND_RNR, 1);
    check_sweep("tick after the sweep");
    run_random(10, 200, 40);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($value$plusargs("ready_percent=%d", ready_percent));
    $display("timer test %s, %0d QPs, %0d-bit tick count", test, NUM_QP, COUNT_W);
    foreach (next_gen[q]) next_gen[q] = 8'(q * 7);
    foreach (act_serial[q]) act_serial[q] = 0;

    start(5);

    case (test)
      "random": begin
        run_random(60, 300, 30);
        drain(400 * TICK);
      end
      "throttle": begin
        free_percent = 60;
        free_low_cycles = 6000;
        run_random(40, 2000, 60);
        drain(600 * TICK);
      end
      "full": begin
        free_percent = 97;
        free_low_cycles = 200;
        void'($value$plusargs("free_percent=%d", free_percent));
        void'($value$plusargs("free_low_cycles=%d", free_low_cycles));
        run_full();
        drain(400 * TICK);
      end
      "reset": begin
        run_reset();
        drain(400 * TICK);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display(
        "summary: %0d arms, %0d disarms, %0d fires, %0d delivered, %0d rearmed before delivery",
        arms, disarms, fires, deliveries, optional_dropped);
    if (fires > 0) begin
      $display("summary: lateness %0d to %0d cycles, mean %0d, busiest tick %0d fires", best_late,
               worst_late, late_sum / fires, busiest_tick_fires);
    end
    if (open_cycles > 0) begin
      $display(
          "summary: %0d expiries delivered in %0d cycles with a backlog of 1,024 and the cache free (%0d%%)",
          open_deliveries, open_cycles, open_deliveries * 100 / open_cycles);
    end
    $display("summary: arm input stalled %0d cycles, longest stall %0d cycles", arm_stall_cycles,
             longest_arm_stall);
    if (fires == 0) fail("no timer fired");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    wait (cycle >= limit);
    $display("TEST FAILED: time-out after %0d cycles", limit);
    $finish;
  end

endmodule
