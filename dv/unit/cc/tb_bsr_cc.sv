// Congestion control unit test

`timescale 1ns / 1ps

`include "bsr_defs.vh"

module tb_bsr_cc;

  import cc_ref_pkg::*;

  localparam int NUM_SLOTS = 1024;
  localparam int NUM_QPS = 20;
  localparam int WORK_SLOTS = 12;
  localparam int SLICE_LSB = `BSR_CTX_CC_SLICE * 8;
  localparam int WATCHDOG = 20000;
`ifdef BSR_BUILD_400G
  localparam longint LINE_RATE = 51200 * 256;
`else
  localparam longint LINE_RATE = 25600 * 256;
`endif

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic tick = 1'b0;
  always #1 clk = ~clk;

  logic [511:0] cfg_cc_param = '0;
  logic s_rxmon_valid = 1'b0;
  logic [`BSR_ND_W-1:0] s_rxmon_data = '0;
  logic m_local_valid;
  logic m_local_ready = 1'b0;
  logic [`BSR_LI_W-1:0] m_local_data;
  logic s_cc_valid = 1'b0;
  logic s_cc_ready;
  logic [`BSR_CI_W-1:0] s_cc_data = '0;
  logic s_fill_valid = 1'b0;
  logic s_fill_ready;
  logic [`BSR_SLOT_W-1:0] s_fill_slot = '0;
  logic [`BSR_CTX_W-1:0] s_fill_data = '0;
  logic s_wb_valid = 1'b0;
  logic s_wb_ready;
  logic [`BSR_SLOT_W-1:0] s_wb_slot = '0;
  logic [191:0] s_wb_data;
  logic s_rq_valid = 1'b0;
  logic s_rq_ready;
  logic [`BSR_SLOT_W-1:0] s_rq_slot = '0;
  logic [23:0] s_rq_bytes = '0;
  logic m_rq_limit_valid;
  logic m_rq_limited;
  logic m_rq_valid;
  logic [15:0] m_rq_wait_ticks;
  logic [23:0] m_rq_rate;
  logic m_cnp_td_valid;
  logic m_cnp_td_ready = 1'b0;
  logic [`BSR_TD_W-1:0] m_cnp_td_data;
  logic m_pin_valid;
  logic m_pin_ready = 1'b0;
  logic [`BSR_SLOT_W-1:0] m_pin_slot;
  logic m_rel_valid;
  logic m_rel_ready = 1'b0;
  logic [`BSR_HANDLE_W-1:0] m_rel_handle;
  logic stat_cnp_tx_req;
  logic stat_cnp_rx;
  logic stat_ce_drop;
  logic [15:0] tick_now;
  logic [15:0] m_rq_resume;

  bsr_cc #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .tick(tick),
      .tick_now(tick_now),
      .cfg_cc_param(cfg_cc_param),
      .s_rxmon_valid(s_rxmon_valid),
      .s_rxmon_data(s_rxmon_data),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .s_cc_valid(s_cc_valid),
      .s_cc_ready(s_cc_ready),
      .s_cc_data(s_cc_data),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .s_fill_data(s_fill_data),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .s_rq_valid(s_rq_valid),
      .s_rq_ready(s_rq_ready),
      .s_rq_slot(s_rq_slot),
      .s_rq_bytes(s_rq_bytes),
      .m_rq_limit_valid(m_rq_limit_valid),
      .m_rq_limited(m_rq_limited),
      .m_rq_valid(m_rq_valid),
      .m_rq_wait_ticks(m_rq_wait_ticks),
      .m_rq_rate(m_rq_rate),
      .m_rq_resume(m_rq_resume),
      .m_cnp_td_valid(m_cnp_td_valid),
      .m_cnp_td_ready(m_cnp_td_ready),
      .m_cnp_td_data(m_cnp_td_data),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .stat_cnp_tx_req(stat_cnp_tx_req),
      .stat_cnp_rx(stat_cnp_rx),
      .stat_ce_drop(stat_ce_drop)
  );

  // test state
  typedef struct {
    int qpn;
    int tick;
  } ce_t;

  typedef struct {
    int slot;
    int qpn;
    int tick;
  } td_t;

  typedef struct {
    longint rate;
    longint deficit;
    int qpn;
    int tick;
    bit limited;
  } rq_t;

  typedef struct {
    int slot;
    int bytes;
  } query_t;

  cc_cfg_t cfg;
  cc_state_t model[int];
  logic [191:0] host_img[int];
  int qp_state[int];
  int qpn_list[NUM_QPS];
  int work_slots[WORK_SLOTS];
  int slot_qpn[NUM_SLOTS];
  int qpn_slot[65536];
  int pins_out[NUM_SLOTS];
  int pins_expected[NUM_SLOTS];
  int pending_cc[NUM_SLOTS];
  int pending_rq[NUM_SLOTS];
  bit handle_out[512];
  int handles_out = 0;
  int last_td_tick[65536];

  ce_t exp_ce[$];
  ce_t inbox[$];
  td_t exp_td[$];
  rq_t exp_rq[$];
  rq_t exp_limit[$];
  int n_unlimited = 0;
  logic [`BSR_CI_W-1:0] cc_queue[$];
  query_t rq_queue[$];

  int errors = 0;
  string first_error = "";
  int cycle = 0;
  int tb_tick = 0;
  int drop_budget = 0;
  int epoch = 0;
  int last_progress = 0;
  bit running = 1'b0;

  // stimulus knobs, set per phase
  int tick_percent = 5;
  int mon_percent = 20;
  int ce_percent = 50;
  int cnp_percent = 0;
  int query_percent = 0;
  int evict_percent = 0;
  int ready_percent = 100;
  int local_ready_percent = 100;
  int valid_percent = 100;
  int big_burst_percent = 5;

  // counters
  int n_ce_seen = 0;
  int n_ce_items = 0;
  int n_td = 0;
  int n_cnp = 0;
  int n_query = 0;
  int n_wait_nonzero = 0;
  int n_wait_sat = 0;
  int n_fill = 0;
  int n_wb = 0;
  int n_drop = 0;
  int n_stat_tx = 0;
  int n_stat_rx = 0;
  int n_exp_stat_tx = 0;
  int n_exp_stat_rx = 0;
  int next_handle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // parameter sets
  function automatic cc_cfg_t random_cfg(bit rp_en, bit np_en);
    cc_cfg_t c;
    c.rp_en = rp_en;
    c.np_en = np_en;
    c.interval = $urandom_range(0, 40);
    c.line = LINE_RATE;
    if ($urandom_range(0, 1)) c.min_rate = longint'($urandom_range(0, 4000));
    else c.min_rate = longint'($urandom_range(0, int'(LINE_RATE / 2)));
    c.gain = $urandom_range(0, 10);
    c.alpha_log = $urandom_range(1, 9);
    c.period_log = $urandom_range(1, 7);
    c.byte_log = $urandom_range(12, 22);
    c.ai = longint'($urandom_range(0, 40000));
    c.hai = longint'($urandom_range(0, 200000));
    c.fast = $urandom_range(0, 6);
    c.bucket = longint'($urandom_range(0, 65536));
    return c;
  endfunction

  task automatic apply_cfg(cc_cfg_t c);
    cfg = c;
    cfg_cc_param = cfg_words(c);
  endtask

  // wire QPN of a working QP
  function automatic int pick_qpn();
    return qpn_list[$urandom_range(0, NUM_QPS-1)];
  endfunction

  // items toward the unit
  function automatic logic [`BSR_CI_W-1:0] make_ce_item(int slot, int qpn, int tick_value);
    logic [`BSR_CI_W-1:0] item;
    item = '0;
    item[`BSR_CI_SLOT] = slot[`BSR_SLOT_W-1:0];
    item[`BSR_CI_STATE] = qp_state[qpn][2:0];
    item[`BSR_CI_NET] = 1'b0;
    item[`BSR_CI_KIND] = `BSR_LK_CE;
    item[`BSR_CI_QPN] = qpn[15:0];
    item[`BSR_LB_CE_TICK] = tick_value[15:0];
    item[127:16] = {$urandom, $urandom, $urandom, $urandom};
    return item;
  endfunction

  function automatic logic [`BSR_CI_W-1:0] make_cnp_item(int slot, int qpn, int handle, bit cnp_op);
    logic [`BSR_CI_W-1:0] item;
    item = '0;
    item[`BSR_CI_SLOT] = slot[`BSR_SLOT_W-1:0];
    item[`BSR_CI_STATE] = qp_state[qpn][2:0];
    item[`BSR_CI_NET] = 1'b1;
    item[`BSR_CI_QPN] = qpn[15:0];
    item[`BSR_PH_OPCODE] = cnp_op ? `BSR_OP_CNP : `BSR_OP_ACK;
    item[`BSR_PH_BECN] = 1'b1;
    item[`BSR_PH_QPN] = 24'(qpn);
    item[`BSR_ND_HANDLE] = handle[`BSR_HANDLE_W-1:0];
    return item;
  endfunction

  // writeback of one slot, compared with the model
  task automatic writeback(int slot);
    int qpn;
    int my_epoch;
    int hold;
    logic [191:0] expect_img;
    if (rst) return;
    my_epoch = epoch;
    qpn = slot_qpn[slot];
    if (qpn == trace_qpn)
      $display("trace %0d: QP %0d writeback of slot %0d starts", cycle, qpn, slot);
    s_wb_valid <= 1'b1;
    s_wb_slot  <= slot[`BSR_SLOT_W-1:0];
    do begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end while (!s_wb_ready);
    expect_img = encode(model[qpn]);
    if (s_wb_data !== expect_img) begin
      fail($sformatf(
           "writeback of QP %0d slot %0d: %h, expected %h", qpn, slot, s_wb_data, expect_img));
    end
    host_img[qpn] = expect_img;
    if (qpn == trace_qpn)
      $display("trace %0d: QP %0d written back from slot %0d", cycle, qpn, slot);
    hold = $urandom_range(0, 3);
    repeat (hold) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
      if (!s_wb_ready) fail("writeback ready dropped while valid");
    end
    @(negedge clk);
    s_wb_valid <= 1'b0;
    slot_qpn[slot] = -1;
    qpn_slot[qpn]  = -1;
    n_wb++;
  endtask

  // fill of one slot from the host image
  task automatic fill(int slot, int qpn);
    int my_epoch;
    int hold;
    logic [`BSR_CTX_W-1:0] ctx;
    if (rst) return;
    my_epoch = epoch;
    for (int i = 0; i < `BSR_CTX_W / 32; i++) ctx[i*32+:32] = $urandom;
    ctx[SLICE_LSB+:192] = host_img[qpn];
    s_fill_valid <= 1'b1;
    s_fill_slot  <= slot[`BSR_SLOT_W-1:0];
    s_fill_data  <= ctx;
    do begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end while (!s_fill_ready);
    hold = $urandom_range(0, 3);
    repeat (hold) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
      if (!s_fill_ready) fail("fill ready dropped while valid");
    end
    @(negedge clk);
    s_fill_valid <= 1'b0;
    model[qpn] = decode(host_img[qpn]);
    if (qpn == trace_qpn) $display("trace %0d: QP %0d filled into slot %0d", cycle, qpn, slot);
    slot_qpn[slot] = qpn;
    qpn_slot[qpn]  = slot;
    n_fill++;
  endtask

  function automatic bit slot_idle(int slot);
    return pins_out[slot] == 0 && pending_cc[slot] == 0 && pending_rq[slot] == 0;
  endfunction

  // bring a QP into a working slot, evicting an idle one if needed
  task automatic make_cached(int qpn, output int slot);
    int free_slot;
    int victims[$];
    slot = -1;
    if (qpn_slot[qpn] >= 0) begin
      slot = qpn_slot[qpn];
      return;
    end
    free_slot = -1;
    foreach (work_slots[i]) begin
      if (slot_qpn[work_slots[i]] < 0) free_slot = work_slots[i];
      else if (slot_idle(work_slots[i])) victims.push_back(work_slots[i]);
    end
    if (free_slot < 0) begin
      if (victims.size() == 0) return;
      free_slot = victims[$urandom_range(0, victims.size()-1)];
      writeback(free_slot);
      if (slot_qpn[free_slot] >= 0) return;
    end
    @(negedge clk);
    fill(free_slot, qpn);
    if (qpn_slot[qpn] >= 0) slot = qpn_slot[qpn];
  endtask

  // cache front: returns CE items, sends CNPs and queries, evicts
  initial begin : front
    int  slot;
    int  qpn;
    ce_t ce;
    forever begin
      @(negedge clk);
      if (rst) continue;
      if (inbox.size() > 0 && $urandom_range(0, 3) != 0) begin
        ce = inbox[0];
        make_cached(ce.qpn, slot);
        if (slot >= 0 && !rst && inbox.size() > 0) begin
          void'(inbox.pop_front());
          cc_queue.push_back(make_ce_item(slot, ce.qpn, ce.tick));
          pending_cc[slot]++;
        end
      end
      if (rst || !running) continue;
      if ($urandom_range(0, 99) < cnp_percent) begin
        qpn = pick_qpn();
        if (qp_state[qpn] >= 2) begin
          make_cached(qpn, slot);
          if (slot >= 0 && !rst) begin
            int handle;
            handle = next_handle;
            next_handle = (next_handle + 1) % 512;
            if (!handle_out[handle]) begin
              handle_out[handle] = 1'b1;
              handles_out++;
              cc_queue.push_back(make_cnp_item(slot, qpn, handle, $urandom_range(0, 15) != 0));
              pending_cc[slot]++;
            end
          end
        end
      end
      if (rst) continue;
      if ($urandom_range(0, 99) < query_percent) begin
        query_t q;
        qpn = pick_qpn();
        make_cached(qpn, slot);
        if (slot >= 0 && !rst) begin
          q.slot = slot;
          if ($urandom_range(0, 99) < big_burst_percent) q.bytes = $urandom_range(0, 24'hFF_FFFF);
          else q.bytes = $urandom_range(0, 65536);
          rq_queue.push_back(q);
          pending_rq[slot]++;
        end
      end
      if (rst) continue;
      if ($urandom_range(0, 999) < evict_percent) begin
        slot = work_slots[$urandom_range(0, WORK_SLOTS-1)];
        if (slot_qpn[slot] >= 0 && slot_idle(slot)) writeback(slot);
      end
    end
  end

  // drivers change inputs at the falling edge
  bit cc_taken = 1'b0;
  bit rq_taken = 1'b0;

  always @(negedge clk) begin
    if (rst) begin
      s_cc_valid <= 1'b0;
      s_rq_valid <= 1'b0;
      s_rxmon_valid <= 1'b0;
      tick <= 1'b0;
    end else begin
      // cache items
      if (cc_taken) void'(cc_queue.pop_front());
      if ((!s_cc_valid || cc_taken) && cc_queue.size() > 0 && $urandom_range(
              0, 99
          ) < valid_percent) begin
        s_cc_valid <= 1'b1;
        s_cc_data  <= cc_queue[0];
      end else if (!s_cc_valid || cc_taken) begin
        s_cc_valid <= 1'b0;
      end

      // rate queries
      if (rq_taken) void'(rq_queue.pop_front());
      if ((!s_rq_valid || rq_taken) && rq_queue.size() > 0 && $urandom_range(
              0, 99
          ) < valid_percent) begin
        s_rq_valid <= 1'b1;
        s_rq_slot  <= rq_queue[0].slot[`BSR_SLOT_W-1:0];
        s_rq_bytes <= rq_queue[0].bytes[23:0];
      end else if (!s_rq_valid || rq_taken) begin
        s_rq_valid <= 1'b0;
      end

      // tapped receive descriptors
      if (running && $urandom_range(0, 99) < mon_percent) begin
        logic [`BSR_ND_W-1:0] nd;
        int pick;
        nd = '0;
        for (int i = 0; i < `BSR_ND_W / 32; i++) nd[i*32+:32] = $urandom;
        pick = $urandom_range(0, 9);
        if (pick < 6) nd[`BSR_PH_OPCODE] = 8'($urandom_range(0, 8'h14));
        else if (pick == 6) nd[`BSR_PH_OPCODE] = 8'($urandom_range(8'h16, 8'h17));
        else if (pick == 7) nd[`BSR_PH_OPCODE] = `BSR_OP_CNP;
        else if (pick == 8) nd[`BSR_PH_OPCODE] = 8'h15;
        else nd[`BSR_PH_OPCODE] = 8'($urandom_range(8'h18, 8'hFF));
        nd[`BSR_PH_QPN] = ($urandom_range(0, 19) == 0) ?
            24'($urandom_range(1, 255) << 16 | pick_qpn()) : 24'(pick_qpn());
        nd[`BSR_ND_CE] = $urandom_range(0, 99) < ce_percent;
        s_rxmon_valid <= 1'b1;
        s_rxmon_data  <= nd;
      end else begin
        s_rxmon_valid <= 1'b0;
      end

      tick <= running && ($urandom_range(0, 99) < tick_percent);
      m_local_ready <= $urandom_range(0, 99) < local_ready_percent;
      m_cnp_td_ready <= $urandom_range(0, 99) < ready_percent;
      m_pin_ready <= $urandom_range(0, 99) < ready_percent;
      m_rel_ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // check one query result
  task automatic check_wait(rq_t expect_rq, int wait_ticks, longint rate);
    longint pace;
    longint ceil_pace;
    longint ceil_true;
    longint lo;
    longint hi;
    real exact;
    if (rate != expect_rq.rate) begin
      fail($sformatf("QP %0d rate %0d, expected %0d", expect_rq.qpn, rate, expect_rq.rate));
    end
    if (expect_rq.deficit == 0) begin
      if (wait_ticks != 0)
        fail($sformatf("QP %0d wait %0d with no deficit", expect_rq.qpn, wait_ticks));
      return;
    end
    pace = pace_rate(expect_rq.rate);
    exact = real'(expect_rq.deficit) * 256.0 / real'(pace);
    ceil_pace = longint'($ceil(exact));
    if (ceil_pace != (expect_rq.deficit * 256 + pace - 1) / pace) begin
      fail("real and integer quotients differ");
    end
    ceil_true = (expect_rq.deficit * 256 + expect_rq.rate - 1) / expect_rq.rate;
    lo = min64(ceil_pace, WAIT_MAX);
    hi = min64(ceil_pace + 1, WAIT_MAX);
    if (wait_ticks < lo || wait_ticks > hi) begin
      fail($sformatf(
           "QP %0d wait %0d for %0d bytes at rate %0d, expected %0d to %0d",
           expect_rq.qpn,
           wait_ticks,
           expect_rq.deficit,
           expect_rq.rate,
           lo,
           hi
           ));
    end
    if (wait_ticks < min64(ceil_true, WAIT_MAX)) begin
      fail($sformatf(
           "QP %0d wait %0d below %0d at the full rate", expect_rq.qpn, wait_ticks, ceil_true));
    end
    n_wait_nonzero++;
    if (wait_ticks == WAIT_MAX) n_wait_sat++;
  endtask

  // monitor: every accepted transfer, in one place and in a fixed order
  always @(posedge clk) begin
    if (rst) begin
      if (s_cc_ready || s_rq_ready || s_fill_ready || s_wb_ready || m_local_valid || m_rq_valid ||
          m_cnp_td_valid || m_pin_valid || m_rel_valid) begin
        fail("handshake signal high during reset");
      end
      cc_taken <= 1'b0;
      rq_taken <= 1'b0;
      tb_tick = 0;
    end else begin
      cc_taken <= s_cc_valid && s_cc_ready;
      rq_taken <= s_rq_valid && s_rq_ready;

      // tap
      if (s_rxmon_valid && cfg.np_en && s_rxmon_data[`BSR_ND_CE] &&
          s_rxmon_data[`BSR_PH_QPN] < 24'h1_0000 &&
          (s_rxmon_data[`BSR_PH_OPCODE] <= 8'h14 || s_rxmon_data[`BSR_PH_OPCODE] == 8'h16 ||
           s_rxmon_data[`BSR_PH_OPCODE] == 8'h17)) begin
        ce_t ce;
        ce.qpn  = int'(s_rxmon_data[`BSR_PH_QPN]);
        ce.tick = tb_tick;
        exp_ce.push_back(ce);
        n_ce_seen++;
      end
      if (stat_ce_drop) begin
        drop_budget++;
        n_drop++;
      end

      // CE items toward the cache
      if (m_local_valid && m_local_ready) begin
        ce_t got;
        bit matched;
        logic [`BSR_LI_BODY_W-1:0] body;
        body = m_local_data[`BSR_LI_BODY];
        got.qpn = int'(m_local_data[`BSR_LI_QPN]);
        got.tick = int'(body[15:0]);
        matched = 1'b0;
        if (m_local_data[`BSR_LI_KIND] != `BSR_LK_CE) fail("local item is not LK_CE");
        if (body[`BSR_LI_BODY_W-1:16] != '0) fail("local item body has bits past the tick");
        while (!matched && exp_ce.size() > 0) begin
          if (exp_ce[0].qpn == got.qpn && exp_ce[0].tick == got.tick) begin
            matched = 1'b1;
            void'(exp_ce.pop_front());
          end else if (drop_budget > 0) begin
            drop_budget--;
            void'(exp_ce.pop_front());
          end else begin
            break;
          end
        end
        if (!matched) begin
          fail($sformatf("unexpected CE item QP %0d tick %0d", got.qpn, got.tick));
        end else begin
          inbox.push_back(got);
          n_ce_items++;
        end
        last_progress = cycle;
      end

      // items from the cache
      if (s_cc_valid && s_cc_ready) begin
        int slot;
        int qpn;
        int state;
        cc_state_t s;
        slot  = int'(s_cc_data[`BSR_CI_SLOT]);
        qpn   = int'(s_cc_data[`BSR_CI_QPN]);
        state = int'(s_cc_data[`BSR_CI_STATE]);
        pending_cc[slot]--;
        pins_out[slot]++;
        if (slot_qpn[slot] != qpn) fail("item slot does not hold its QP");
        if (qpn == trace_qpn) begin
          $display("trace %0d: QP %0d slot %0d item net %0d state %0d tick %0d, model %h", cycle,
                   qpn, slot, s_cc_data[`BSR_CI_NET], state, tb_tick, encode(model[qpn]));
        end
        s = model[qpn];
        if (s_cc_data[`BSR_CI_NET]) begin
          if (cfg.rp_en && s_cc_data[`BSR_PH_OPCODE] == `BSR_OP_CNP && state != `BSR_QPS_ERR) begin
            cnp(cfg, s, tb_tick);
            model[qpn] = s;
          end
          pins_expected[slot]++;
          n_cnp++;
          n_exp_stat_rx++;
        end else begin
          if (ce_send(cfg, s, state, int'(s_cc_data[`BSR_LB_CE_TICK]))) begin
            td_t td;
            model[qpn] = s;
            td.slot = slot;
            td.qpn = qpn;
            td.tick = int'(s_cc_data[`BSR_LB_CE_TICK]);
            exp_td.push_back(td);
            n_exp_stat_tx++;
          end else begin
            pins_expected[slot]++;
          end
        end
        last_progress = cycle;
      end

      // rate queries
      if (s_rq_valid && s_rq_ready) begin
        rq_t r;
        int slot;
        cc_state_t s;
        slot = int'(s_rq_slot);
        pending_rq[slot]--;
        if (slot_qpn[slot] < 0) begin
          fail("query for an empty slot");
        end else begin
          r.qpn = slot_qpn[slot];
          r.tick = tb_tick;
          s = model[r.qpn];
          r.limited = cfg.rp_en && s.active;
          query(cfg, s, tb_tick, longint'(s_rq_bytes), r.rate, r.deficit);
          model[r.qpn] = s;
          exp_rq.push_back(r);
          exp_limit.push_back(r);
        end
        last_progress = cycle;
      end

      // the early answer: whether the QP was rate limited when its query was taken
      if (m_rq_limit_valid) begin
        if (exp_limit.size() == 0) begin
          fail("unexpected early answer");
        end else begin
          rq_t r;
          r = exp_limit.pop_front();
          if (m_rq_limited != r.limited) begin
            fail($sformatf("QP %0d early answer limited %0d, expected %0d", r.qpn, m_rq_limited, r.limited));
          end
          if (!r.limited) n_unlimited++;
        end
      end

      if (m_rq_valid) begin
        if (exp_limit.size() != 0 && exp_limit.size() >= exp_rq.size()) fail("query result before its early answer");
        if (exp_rq.size() == 0) begin
          fail("unexpected query result");
        end else begin
          rq_t r;
          int cut;
          r = exp_rq.pop_front();
          check_wait(r, int'(m_rq_wait_ticks), longint'(m_rq_rate));
          // the resume tick is the query tick plus the wait, cut to 32,767
          cut = m_rq_wait_ticks > 16'h7FFF ? 32'h7FFF : int'(m_rq_wait_ticks);
          if (int'(m_rq_resume) != ((r.tick + cut) & 16'hFFFF)) begin
            fail($sformatf("QP %0d resume tick %0d, expected %0d + %0d", r.qpn, m_rq_resume,
                           r.tick, cut));
          end
        end
        n_query++;
        last_progress = cycle;
      end

      // CNP descriptors
      if (m_cnp_td_valid && m_cnp_td_ready) begin
        logic [`BSR_TD_W-1:0] want;
        td_t td;
        if (exp_td.size() == 0) begin
          fail("unexpected CNP descriptor");
        end else begin
          td = exp_td.pop_front();
          want = '0;
          want[`BSR_PH_OPCODE] = `BSR_OP_CNP;
          want[`BSR_PH_BECN] = 1'b1;
          want[`BSR_TD_SLOT] = td.slot[`BSR_SLOT_W-1:0];
          want[`BSR_TD_PIN_REL] = 1'b1;
          if (m_cnp_td_data !== want) begin
            fail($sformatf("CNP descriptor %h, expected %h", m_cnp_td_data, want));
          end
          if (last_td_tick[td.qpn] >= 0 &&
              ((td.tick - last_td_tick[td.qpn]) & 16'hFFFF) < cfg.interval) begin
            fail($sformatf("CNP to QP %0d within the interval", td.qpn));
          end
          last_td_tick[td.qpn] = td.tick;
          pins_out[td.slot]--;
        end
        n_td++;
        last_progress = cycle;
      end

      // pins and handles
      if (m_pin_valid && m_pin_ready) begin
        int slot;
        slot = int'(m_pin_slot);
        if (pins_expected[slot] <= 0) begin
          fail($sformatf("unexpected pin for slot %0d", slot));
        end else begin
          pins_expected[slot]--;
          pins_out[slot]--;
        end
        last_progress = cycle;
      end
      if (m_rel_valid && m_rel_ready) begin
        int handle;
        handle = int'(m_rel_handle);
        if (!handle_out[handle]) begin
          fail($sformatf("unexpected handle %0d", handle));
        end else begin
          handle_out[handle] = 1'b0;
          handles_out--;
        end
        last_progress = cycle;
      end
      if (stat_cnp_tx_req) n_stat_tx++;
      if (stat_cnp_rx) n_stat_rx++;

      if (int'(tick_now) != tb_tick) fail($sformatf("tick_now %0d, expected %0d", tick_now, tb_tick));
      if (tick) tb_tick = (tb_tick + 1) & 16'hFFFF;
    end
  end

  function automatic void clear_tables();
    foreach (slot_qpn[i]) begin
      slot_qpn[i] = -1;
      pins_out[i] = 0;
      pins_expected[i] = 0;
      pending_cc[i] = 0;
      pending_rq[i] = 0;
    end
    foreach (qpn_slot[i]) begin
      qpn_slot[i] = -1;
      last_td_tick[i] = -1;
    end
    foreach (handle_out[i]) handle_out[i] = 1'b0;
    handles_out = 0;
  endfunction

  // forget everything in flight, as the cache does at reset
  task automatic reset_unit(int cycles);
    @(negedge clk);
    rst = 1'b1;
    epoch++;
    s_fill_valid <= 1'b0;
    s_wb_valid   <= 1'b0;
    repeat (cycles) @(negedge clk);
    cc_queue.delete();
    rq_queue.delete();
    inbox.delete();
    exp_ce.delete();
    exp_td.delete();
    exp_rq.delete();
    exp_limit.delete();
    clear_tables();
    drop_budget   = 0;
    n_exp_stat_tx = n_stat_tx;
    n_exp_stat_rx = n_stat_rx;
    foreach (qpn_list[i]) model[qpn_list[i]] = decode(host_img[qpn_list[i]]);
    rst <= 1'b0;
  endtask

  function automatic bit quiet();
    int busy;
    busy = cc_queue.size() + rq_queue.size() + inbox.size() + exp_td.size() + exp_rq.size() +
        handles_out;
    foreach (pins_out[slot]) busy += pins_out[slot];
    return busy == 0 && !s_fill_valid && !s_wb_valid && !m_local_valid;
  endfunction

  // stop new work and wait for everything to come back
  task automatic drain(string what);
    running = 1'b0;
    last_progress = cycle;
    while (!quiet()) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d items, %0d queries, %0d CE, %0d TD",
             what,
             WATCHDOG,
             cc_queue.size(),
             rq_queue.size(),
             inbox.size(),
             exp_td.size()
             ));
        break;
      end
    end
    repeat (40) @(negedge clk);
    if (exp_rq.size() != 0) fail($sformatf("%s: %0d query results missing", what, exp_rq.size()));
    if (exp_limit.size() != 0) fail($sformatf("%s: %0d early answers missing", what, exp_limit.size()));
    foreach (pins_expected[slot]) begin
      if (pins_expected[slot] != 0)
        fail($sformatf("%s: slot %0d pin count %0d", what, slot, pins_expected[slot]));
    end
    exp_ce.delete();
    drop_budget = 0;
  endtask

  task automatic run_phase(string name, int cycles);
    $display("phase %s: %0d cycles", name, cycles);
    running = 1'b1;
    repeat (cycles) @(negedge clk);
    drain(name);
    $display("  %0d CE marks, %0d CE items, %0d drops, %0d CNPs out, %0d CNPs in, %0d queries, %0d not limited",
             n_ce_seen, n_ce_items, n_drop, n_td, n_cnp, n_query, n_unlimited);
    $display("  %0d waits above zero, %0d saturated, %0d fills, %0d writebacks", n_wait_nonzero,
             n_wait_sat, n_fill, n_wb);
  endtask

  task automatic evict_all();
    foreach (work_slots[i]) begin
      if (slot_qpn[work_slots[i]] >= 0) begin
        @(negedge clk);
        writeback(work_slots[i]);
      end
    end
  endtask

  // crafted host images with random rates for the wait sweep
  task automatic craft_images();
    foreach (qpn_list[i]) begin
      cc_state_t s;
      s = decode(host_img[qpn_list[i]]);
      s.active = 1'b1;
      s.seen = 1'b1;
      case ($urandom_range(
          0, 9
      ))
        0: s.rc0 = longint'($urandom_range(1, 255));
        1, 2, 3: s.rc0 = longint'($urandom_range(256, 65535));
        default: s.rc0 = longint'($urandom_range(65536, int'(LINE_RATE) - 1));
      endcase
      s.rt0 = s.rc0;
      s.alpha = longint'($urandom_range(0, 65535));
      s.t_cut = tb_tick;
      s.t_q = tb_tick;
      s.bytes = 0;
      s.tokens = -longint'($urandom_range(0, 1 << 20));
      host_img[qpn_list[i]] = encode(s);
    end
  endtask

  int trace_qpn = -1;
  int cycles_per_phase;

  // give up when the whole run takes far longer than its phases
  initial begin : time_limit
    int limit;
    #1;
    limit = 40 * cycles_per_phase + 200000;
    wait (cycle > limit);
    $display("TEST FAILED: time-out after %0d cycles", cycle);
    $finish;
  end

  initial begin
    clear_tables();
    if (!$value$plusargs("cycles=%d", cycles_per_phase)) cycles_per_phase = 6000;
    void'($value$plusargs("trace_qpn=%d", trace_qpn));

    // working QPs and slots
    for (int i = 0; i < NUM_QPS; i++) begin
      int qpn;
      do qpn = $urandom_range(2, 65535); while (model.exists(qpn));
      qpn_list[i] = qpn;
      host_img[qpn] = '0;
      model[qpn] = decode('0);
      case (i % 10)
        0: qp_state[qpn] = `BSR_QPS_ERR;
        1: qp_state[qpn] = `BSR_QPS_INIT;
        2: qp_state[qpn] = `BSR_QPS_RTR;
        3: qp_state[qpn] = `BSR_QPS_SQD;
        default: qp_state[qpn] = `BSR_QPS_RTS;
      endcase
    end
    for (int i = 0; i < WORK_SLOTS; i++) begin
      int slot;
      bit used;
      do begin
        slot = $urandom_range(0, NUM_SLOTS - 1);
        used = 1'b0;
        for (int j = 0; j < i; j++) if (work_slots[j] == slot) used = 1'b1;
      end while (used);
      work_slots[i] = slot;
    end
    apply_cfg(random_cfg(1'b0, 1'b0));

    $display("reset");
    repeat (4) @(negedge clk);
    rst <= 1'b0;
    repeat (4) @(negedge clk);

    // notification point alone, never full
    cfg = random_cfg(1'b0, 1'b1);
    cfg.interval = 24;
    apply_cfg(cfg);
    tick_percent = 10;
    mon_percent = 40;
    ce_percent = 60;
    local_ready_percent = 100;
    evict_percent = 5;
    run_phase("notify", cycles_per_phase);
    if (n_drop != 0) fail("CE marks dropped with the local port always ready");
    if (n_td == 0) fail("no CNP sent in the notify phase");

    // wait sweep over crafted rates
    evict_all();
    cfg = random_cfg(1'b1, 1'b0);
    cfg.period_log = 15;
    cfg.byte_log = 31;
    cfg.bucket = 0;
    apply_cfg(cfg);
    craft_images();
    tick_percent = 1;
    mon_percent = 0;
    query_percent = 60;
    big_burst_percent = 30;
    evict_percent = 10;
    run_phase("sweep", cycles_per_phase);
    evict_all();

    // reaction point with CNPs and increases
    foreach (qpn_list[i]) begin
      host_img[qpn_list[i]] = '0;
      model[qpn_list[i]] = decode('0);
      last_td_tick[qpn_list[i]] = -1;
    end
    cfg = random_cfg(1'b1, 1'b1);
    cfg.bucket = longint'($urandom_range(0, 4096));
    cfg.ai = longint'($urandom_range(0, 2000));
    cfg.hai = longint'($urandom_range(0, 8000));
    cfg.period_log = $urandom_range(4, 9);
    apply_cfg(cfg);
    tick_percent = 5;
    mon_percent = 20;
    ce_percent = 30;
    cnp_percent = 10;
    query_percent = 40;
    big_burst_percent = 5;
    evict_percent = 5;
    run_phase("react", cycles_per_phase);

    // everything with backpressure
    apply_cfg(random_cfg(1'b1, 1'b1));
    ready_percent = 40;
    local_ready_percent = 20;
    valid_percent = 50;
    mon_percent = 60;
    ce_percent = 50;
    cnp_percent = 15;
    query_percent = 50;
    evict_percent = 20;
    run_phase("mixed", cycles_per_phase);
    if (n_drop == 0) $display("  note: no CE mark was dropped");

    // long idle gaps between bursts
    apply_cfg(random_cfg(1'b1, 1'b1));
    ready_percent = 80;
    local_ready_percent = 80;
    valid_percent = 80;
    tick_percent = 90;
    cnp_percent = 5;
    query_percent = 30;
    run_phase("ticks", cycles_per_phase);

    // reset in the middle of traffic
    tick_percent = 20;
    running = 1'b1;
    mon_percent = 60;
    repeat ($urandom_range(cycles_per_phase / 4, cycles_per_phase / 2)) @(negedge clk);
    $display("phase reset: reset with %0d items, %0d queries in flight", cc_queue.size(),
             rq_queue.size());
    reset_unit($urandom_range(1, 6));
    run_phase("after reset", cycles_per_phase);

    // rate control off: every wait is zero
    cfg.rp_en = 1'b0;
    apply_cfg(cfg);
    run_phase("disabled", cycles_per_phase / 2);

    evict_all();
    drain("end");
    if (n_stat_tx != n_exp_stat_tx) begin
      fail($sformatf("stat_cnp_tx_req counted %0d, expected %0d", n_stat_tx, n_exp_stat_tx));
    end
    if (n_stat_rx != n_exp_stat_rx) begin
      fail($sformatf("stat_cnp_rx counted %0d, expected %0d", n_stat_rx, n_exp_stat_rx));
    end
    if (n_wait_nonzero == 0) fail("no query produced a wait");
    if (n_td == 0 || n_cnp == 0) fail("no CNP traffic");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
    $finish;
  end

endmodule
