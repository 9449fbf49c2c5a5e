// Pacing hook test

`timescale 1ns / 1ps

`include "bsr_defs.vh"

module tb_bsr_cc_pace;

  localparam int PKT_W = 562;
  localparam int PK_PH = 151;
  localparam int MAX_SESS = 16;
  localparam int END_QUEUE = 8;

  localparam logic [1:0] SESS_IDLE = 2'd0;
  localparam logic [1:0] SESS_MORE = 2'd1;
  localparam logic [1:0] SESS_BLOCKED = 2'd2;
  localparam logic [1:0] SESS_WAKE = 2'd3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic cfg_pace_en = 1'b1;
  logic s_pkt_valid = 1'b0;
  logic s_pkt_ready;
  logic [PKT_W-1:0] s_pkt_data = '0;
  logic m_pkt_valid;
  logic m_pkt_ready = 1'b0;
  logic end_valid = 1'b0;
  logic [15:0] end_qpn = '0;
  logic end_sent = 1'b0;
  logic s_pin_valid = 1'b0;
  logic s_pin_ready;
  logic [`BSR_SLOT_W-1:0] s_pin_slot = '0;
  logic m_pin_valid;
  logic m_pin_ready = 1'b0;
  logic s_sess_valid = 1'b0;
  logic s_sess_ready;
  logic [15:0] s_sess_qpn = '0;
  logic [1:0] s_sess_status = '0;
  logic m_sess_valid;
  logic m_sess_ready = 1'b0;
  logic [15:0] m_sess_qpn;
  logic [1:0] m_sess_status;
  logic [15:0] m_sess_resume;
  logic m_sess_paced;
  logic m_rate_valid;
  logic m_rate_ready = 1'b0;
  logic [`BSR_SLOT_W-1:0] m_rate_slot;
  logic [23:0] m_rate_bytes;
  logic s_rate_limit_valid = 1'b0;
  logic s_rate_limited = 1'b0;
  logic s_rate_valid = 1'b0;
  logic [15:0] s_rate_wait = '0;
  logic [15:0] s_rate_resume = '0;

  bsr_cc_pace #(
      .PKT_W(PKT_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cfg_pace_en(cfg_pace_en),
      .s_pkt_valid(s_pkt_valid),
      .s_pkt_ready(s_pkt_ready),
      .s_pkt_data(s_pkt_data),
      .m_pkt_valid(m_pkt_valid),
      .m_pkt_ready(m_pkt_ready),
      .end_valid(end_valid),
      .end_qpn(end_qpn),
      .end_sent(end_sent),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_slot(s_pin_slot),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .s_sess_valid(s_sess_valid),
      .s_sess_ready(s_sess_ready),
      .s_sess_qpn(s_sess_qpn),
      .s_sess_status(s_sess_status),
      .m_sess_valid(m_sess_valid),
      .m_sess_ready(m_sess_ready),
      .m_sess_qpn(m_sess_qpn),
      .m_sess_status(m_sess_status),
      .m_sess_resume(m_sess_resume),
      .m_sess_paced(m_sess_paced),
      .m_rate_valid(m_rate_valid),
      .m_rate_ready(m_rate_ready),
      .m_rate_slot(m_rate_slot),
      .m_rate_bytes(m_rate_bytes),
      .s_rate_limit_valid(s_rate_limit_valid),
      .s_rate_limited(s_rate_limited),
      .s_rate_valid(s_rate_valid),
      .s_rate_wait(s_rate_wait),
      .s_rate_resume(s_rate_resume)
  );

  // one burst of one QP
  typedef struct {
    int qpn;
    int slot;
    int packets;
    int sent_records;
    int bytes;
    bit marker;
    logic [1:0] status;
    bit records_done;
    bit end_told;
  } sess_t;

  typedef struct {
    int qpn;
    logic [1:0] status;
    bit from_session;
    int cyc;
  } end_t;

  typedef struct {
    int qpn;
    int wait_ticks;
    int resume;
    bit limited;
    int id;
    int due;
  } result_t;

  sess_t sessions[$];
  end_t items[$];
  end_t expected[$];
  result_t results[$];
  result_t answers[$];
  bit late_due[int];
  int open_ids[int][$];
  bit skipped[int];
  int overtakes = 0;
  int pins[$];
  bit qpn_busy[int];
  bit slot_busy[int];
  int slot_query_open[int];
  int result_of_qpn_wait[int];
  int result_of_qpn_resume[int];
  bit result_of_qpn_valid[int];
  bit session_sent[int];
  int closed_qpn[int];
  int closed_bytes[int];

  int cycle = 0;
  int errors = 0;
  int bursts = 0;
  int queries = 0;
  int paced_ends = 0;
  int ends_out = 0;
  int pin_holds = 0;
  int early_ends = 0;
  int end_pct = 50;
  int ready_pct = 80;
  bit running = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [PKT_W-1:0] record(sess_t s, bit last);
    logic [PKT_W-1:0] r;
    logic [`BSR_PH_W-1:0] header;
    r = '0;
    header = '0;
    r[3+:`BSR_SLOT_W] = s.slot[`BSR_SLOT_W-1:0];
    r[2] = last;
    if (last && s.marker) begin
      r[0] = 1'b1;
    end else begin
      header[`BSR_PH_QPN] = 24'(s.qpn);
      header[`BSR_PH_PAYLEN] = 13'($urandom_range(0, 4096));
    end
    r[PK_PH+:`BSR_PH_W] = header;
    return r;
  endfunction

  // start bursts on free QPs and slots
  function automatic void start_burst();
    sess_t s;
    // the sessions of requester transmit
    if (sessions.size() >= MAX_SESS) return;
    s.qpn = $urandom_range(0, 40);
    s.slot = $urandom_range(0, 60);
    if (qpn_busy.exists(s.qpn) && qpn_busy[s.qpn]) return;
    if (slot_busy.exists(s.slot) && slot_busy[s.slot]) return;
    s.packets = $urandom_range(0, 5);
    s.sent_records = 0;
    s.bytes = 0;
    s.marker = $urandom_range(0, 2) == 0;
    s.status = 2'($urandom_range(0, 2));
    s.records_done = s.packets == 0;
    s.end_told = 1'b0;
    qpn_busy[s.qpn] = 1'b1;
    slot_busy[s.slot] = 1'b1;
    sessions.push_back(s);
  endfunction

  // packet records, one session picked at random each time
  int pick = -1;
  always @(posedge clk) begin
    if (rst) begin
      s_pkt_valid <= 1'b0;
    end else begin
      if (s_pkt_valid && s_pkt_ready) begin
        sess_t s;
        s = sessions[pick];
        if (!s_pkt_data[0]) s.bytes += int'(s_pkt_data[PK_PH+381+:13]) + 64;
        s.sent_records++;
        if (s_pkt_data[2]) begin
          s.records_done = 1'b1;
          bursts++;
          if (cfg_pace_en) slot_query_open[s.slot] = 1;
          closed_qpn[s.slot] = s.qpn;
          closed_bytes[s.slot] = s.bytes;
          pins.push_back(s.slot);
        end
        sessions[pick] = s;
        s_pkt_valid <= 1'b0;
        pick = -1;
      end
      if ((!s_pkt_valid || s_pkt_ready) && running && sessions.size() != 0 &&
          $urandom_range(0, 3) != 0) begin
        int k;
        k = $urandom_range(0, sessions.size() - 1);
        if (!sessions[k].records_done) begin
          bit last;
          int total;
          total = sessions[k].packets + (sessions[k].marker ? 1 : 0);
          last = sessions[k].sent_records == total - 1;
          pick = k;
          s_pkt_valid <= 1'b1;
          s_pkt_data <= record(sessions[k], last);
        end
      end
    end
  end

  // the payload stage: takes records and later returns the pins of closed bursts
  always @(posedge clk) begin
    m_pkt_ready <= $urandom_range(0, 99) < ready_pct;
    if (rst) begin
      s_pin_valid <= 1'b0;
    end else begin
      if (s_pin_valid && s_pin_ready) s_pin_valid <= 1'b0;
      if ((!s_pin_valid || s_pin_ready) && pins.size() != 0) begin
        s_pin_valid <= 1'b1;
        s_pin_slot  <= pins.pop_front();
      end
    end
  end

  // pins leave only once their query is taken
  always @(posedge clk) begin
    m_pin_ready <= $urandom_range(0, 99) < ready_pct;
    if (!rst && s_pin_valid && !m_pin_valid) pin_holds++;
    if (!rst && m_pin_valid && m_pin_ready) begin
      int slot;
      slot = int'(s_pin_slot);
      if (slot_query_open.exists(slot) && slot_query_open[slot] != 0) begin
        fail($sformatf("pin of slot %0d released before its query was taken", slot));
      end
      slot_busy[slot] = 1'b0;
    end
  end

  // the congestion unit: takes queries and answers in order
  always @(posedge clk) begin
    m_rate_ready <= $urandom_range(0, 99) < ready_pct;
    s_rate_valid <= 1'b0;
    s_rate_limit_valid <= 1'b0;
    if (!rst && m_rate_valid && m_rate_ready) begin
      result_t r;
      int slot;
      slot = int'(m_rate_slot);
      if (!(slot_query_open.exists(slot) && slot_query_open[slot] != 0)) begin
        fail($sformatf("query for slot %0d with no closed burst", slot));
      end else begin
        if (int'(m_rate_bytes) != closed_bytes[slot]) begin
          fail($sformatf("QP %0d burst of %0d bytes, expected %0d", closed_qpn[slot],
                         m_rate_bytes, closed_bytes[slot]));
        end
        // a QP that is not rate limited always gets wait 0, and one at the line rate may too
        r.qpn = closed_qpn[slot];
        r.limited = $urandom_range(0, 2) != 0;
        r.wait_ticks = (!r.limited || $urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40000);
        r.resume = $urandom_range(0, 65535);
        r.id = queries;
        open_ids[r.qpn].push_back(r.id);
        r.due = cycle + 2;
        answers.push_back(r);
        r.due = cycle + 28;
        results.push_back(r);
      end
      slot_query_open[slot] = 0;
      queries++;
    end
    // the early answer: an end of a QP that is not limited may leave at once
    if (!rst && answers.size() != 0 && answers[0].due <= cycle) begin
      result_t r;
      r = answers.pop_front();
      s_rate_limit_valid <= 1'b1;
      s_rate_limited <= r.limited;
      if (!r.limited && !skipped.exists(r.id)) begin
        void'(open_ids[r.qpn].pop_front());
        late_due[r.qpn] = 1'b1;
        result_of_qpn_valid[r.qpn] = 1'b1;
        result_of_qpn_wait[r.qpn] = 0;
        result_of_qpn_resume[r.qpn] = 0;
      end
    end
    if (!rst && results.size() != 0 && results[0].due <= cycle) begin
      result_t r;
      r = results.pop_front();
      s_rate_valid <= 1'b1;
      s_rate_wait <= r.wait_ticks[15:0];
      s_rate_resume <= r.resume[15:0];
      late_due[r.qpn] = 1'b0;
      if (r.limited && !skipped.exists(r.id)) begin
        void'(open_ids[r.qpn].pop_front());
        result_of_qpn_valid[r.qpn] = 1'b1;
        result_of_qpn_wait[r.qpn] = r.wait_ticks;
        result_of_qpn_resume[r.qpn] = r.resume;
      end
    end
  end

  // the item stage: a session end after its session, plus refused grants and wakes
  always @(posedge clk) begin
    end_valid <= 1'b0;
    if (!rst && running && items.size() + 1 < END_QUEUE && $urandom_range(0, 99) < end_pct) begin
      int k;
      k = $urandom_range(0, 3);
      if (k == 0) begin
        end_t e;
        e.qpn = $urandom_range(100, 140);
        e.status = $urandom_range(0, 1) ? SESS_WAKE : SESS_IDLE;
        e.from_session = 1'b0;
        e.cyc = cycle;
        items.push_back(e);
      end else if (sessions.size() != 0) begin
        int j;
        j = $urandom_range(0, sessions.size() - 1);
        // a session ends once its records are queued, and then leaves the list
        if (!sessions[j].end_told && (sessions[j].packets == 0 ||
            sessions[j].sent_records + 2 >= sessions[j].packets)) begin
          end_t e;
          e.qpn = sessions[j].qpn;
          e.status = sessions[j].status;
          e.from_session = 1'b1;
          e.cyc = cycle;
          sessions[j].end_told = 1'b1;
          if (sessions[j].packets == 0) slot_busy[sessions[j].slot] = 1'b0;
          session_sent[e.qpn] = sessions[j].packets != 0;
          end_valid <= 1'b1;
          end_qpn <= e.qpn[15:0];
          end_sent <= sessions[j].packets != 0;
          items.push_back(e);
        end
      end
    end
    // drop sessions whose end is told and whose records are done
    for (int k = sessions.size() - 1; k >= 0; k--) begin
      if (sessions[k].end_told && sessions[k].records_done && pick != k) begin
        if (pick > k) pick--;
        sessions.delete(k);
      end
    end
  end

  // offer the queued ends in order
  always @(posedge clk) begin
    if (rst) begin
      s_sess_valid <= 1'b0;
    end else begin
      if (s_sess_valid && s_sess_ready) begin
        void'(items.pop_front());
        s_sess_valid <= 1'b0;
      end
      // an end shows up a cycle after the item stage queues it, as in its FIFO
      if ((!s_sess_valid || s_sess_ready) && items.size() != 0 && items[0].cyc < cycle) begin
        end_t e;
        e = items[0];
        s_sess_valid  <= 1'b1;
        s_sess_qpn    <= e.qpn[15:0];
        s_sess_status <= e.status;
      end
    end
  end

  // Ends toward the scheduler. An end that waits for its result may be overtaken
  // by later items, but every item leaves once and unchanged.
  always @(posedge clk) begin
    m_sess_ready <= $urandom_range(0, 99) < ready_pct;
    if (!rst && s_sess_valid && s_sess_ready) begin
      end_t e;
      e.qpn = int'(s_sess_qpn);
      e.status = s_sess_status;
      expected.push_back(e);
    end
    if (!rst && m_sess_valid && m_sess_ready) begin
      int qpn;
      end_t e;
      qpn = int'(m_sess_qpn);
      ends_out++;
      begin
        int found;
        found = -1;
        foreach (expected[k]) begin
          if (found < 0 && expected[k].qpn == qpn && expected[k].status == m_sess_status) found = k;
        end
        if (found < 0) begin
          fail($sformatf("end of QP %0d status %0d out with none such taken", qpn, m_sess_status));
        end else begin
          if (found != 0) overtakes++;
          expected.delete(found);
        end
      end
      if (m_sess_status == SESS_BLOCKED && qpn < 100 && session_sent.exists(qpn) && session_sent[qpn]) begin
        // a blocked end leaves without its result, which the next end must not take
        if (m_sess_paced) fail($sformatf("blocked QP %0d paced", qpn));
        if (cfg_pace_en) begin
          if (open_ids.exists(qpn) && open_ids[qpn].size() != 0) skipped[open_ids[qpn].pop_front()] = 1'b1;
          else result_of_qpn_valid[qpn] = 1'b0;
        end
      end else if (m_sess_status != SESS_WAKE && qpn < 100 && session_sent.exists(qpn) &&
          session_sent[qpn]) begin
        if (cfg_pace_en) begin
          if (!(result_of_qpn_valid.exists(qpn) && result_of_qpn_valid[qpn])) begin
            fail($sformatf("QP %0d ended before its rate result", qpn));
          end else begin
            if (m_sess_paced != (result_of_qpn_wait[qpn] != 0)) begin
              fail($sformatf("QP %0d paced %0d, wait %0d", qpn, m_sess_paced,
                             result_of_qpn_wait[qpn]));
            end
            if (m_sess_paced && int'(m_sess_resume) != result_of_qpn_resume[qpn]) begin
              fail($sformatf("QP %0d resume %0d, expected %0d", qpn, m_sess_resume,
                             result_of_qpn_resume[qpn]));
            end
          end
        end else if (m_sess_paced) begin
          fail($sformatf("QP %0d paced with pacing off", qpn));
        end
        if (m_sess_paced) paced_ends++;
        if (cfg_pace_en && late_due.exists(qpn) && late_due[qpn]) early_ends++;
        result_of_qpn_valid[qpn] = 1'b0;
      end else if (m_sess_paced) begin
        fail($sformatf("QP %0d paced without a burst", qpn));
      end
      if (qpn < 100) begin
        session_sent[qpn] = 1'b0;
        qpn_busy[qpn] = 1'b0;
      end
    end
  end

  task automatic run_phase(string name, int cycles);
    int start;
    $display("%s", name);
    start = cycle;
    running = 1'b1;
    while (cycle - start < cycles) begin
      @(posedge clk);
      if ($urandom_range(0, 3) == 0) start_burst();
    end
    running = 1'b0;
    start = cycle;
    while ((sessions.size() != 0 || items.size() != 0 || s_sess_valid || pins.size() != 0 ||
            results.size() != 0 || answers.size() != 0 || expected.size() != 0) && cycle - start < 20000) begin
      @(posedge clk);
      running = sessions.size() != 0;
    end
    running = 1'b0;
    if (expected.size() != 0) begin
      fail($sformatf("%0d ends taken and never sent, the first of QP %0d", expected.size(),
                     expected[0].qpn));
    end
    if (sessions.size() != 0 || items.size() != 0) begin
      fail("traffic did not drain");
      foreach (sessions[k]) begin
        $display("  session QP %0d slot %0d: %0d of %0d records, marker %0d, end %0d",
                 sessions[k].qpn, sessions[k].slot, sessions[k].sent_records,
                 sessions[k].packets, sessions[k].marker, sessions[k].end_told);
      end
      if (items.size() != 0) begin
        $display("  next end QP %0d status %0d", items[0].qpn, items[0].status);
      end
      $display("  hook: %0d entries, query %0d, end head %0d QP %0d sent %0d, pins queued %0d",
               u_dut.used_reg, u_dut.query_valid_reg, u_dut.end_head_valid, u_dut.end_head_qpn,
               u_dut.end_head_sent, pins.size());
    end
    $display("  %0d bursts, %0d queries, %0d ends, %0d paced, %0d before their full result, %0d overtaking, %0d cycles of held pins",
             bursts, queries, ends_out, paced_ends, early_ends, overtakes, pin_holds);
  endtask

  initial begin
    $display("reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    wait (!u_dut.sweep_reg);
    run_phase("phase 1: pacing on", 20000);
    ready_pct = 40;
    run_phase("phase 2: pacing on, backpressure", 20000);
    ready_pct = 90;
    end_pct = 90;
    run_phase("phase 3: pacing on, ends early", 20000);
    cfg_pace_en = 1'b0;
    run_phase("phase 4: pacing off", 10000);
    if (queries == 0 || paced_ends == 0) fail("no paced end was seen");
    if (early_ends == 0) fail("no end of a QP that is not limited left before its full result");
    if (overtakes == 0) fail("no item overtook an end that waits for its result");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out, %0d sessions, %0d ends queued", sessions.size(),
             items.size());
    $finish;
  end

endmodule
