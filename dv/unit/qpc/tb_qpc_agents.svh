// Context cache testbench agents and scoreboard

  // scoreboard
  int gen_next[int];
  int exp_next[int];
  bit resync[int];
  int delivered_total[int];
  logic [`BSR_QPS_W-1:0] ref_state[int];
  logic [`BSR_QPS_W-1:0] old_state[int];
  logic [`BSR_QPS_W-1:0] mem_state[int];
  bit in_transition[int];
  bit cmd_pending[int];
  bit stale[int];
  int expect_err_fill[int];
  int expect_event[int];
  logic [`BSR_CTX_W-1:0] expect_image[int];
  bit expect_discard[int];
  int order_log[$];
  int order_qpn = -1;

  // QPs that have been in ERR, and the error items each QP still owes
  bit err_seen[int];
  int expect_qperr[int];
  int expect_rq_flush[int];
  int expect_stop[int];
  bit after_qperr[int];
  bit after_rq_flush[int];
  bit after_stop[int];
  int err_items_seen = 0;
  int stop_items_seen = 0;
  longint stop_cycle[int];

  int sent = 0;
  int delivered = 0;
  int drops_expected = 0;
  int drops_seen = 0;
  int declined = 0;
  int grants_open[int];
  int lost = 0;
  int fills = 0;
  int writebacks = 0;
  int events_seen = 0;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int watchdog = 20000;
  int owner_ready_percent = 85;
  bit [OWNERS-1:0] owner_hold = '0;
  int pin_delay_max = 30;
  bit hold_set_valid = 0;
  int hold_set = 0;

  // slot view held by the owners
  bit view_valid[SLOTS];
  int view_qpn[SLOTS];
  logic [`BSR_CTX_W-1:0] view_image[SLOTS];
  int pins_out[SLOTS];

  typedef struct {
    int slot;
    longint due;
  } pin_t;
  pin_t pin_queue[6][$];

  logic [`BSR_ND_W-1:0] net_queue[$];
  logic [`BSR_LI_W-1:0] local_queue[5][$];

  function automatic void fail(string reason);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $finish;
  endfunction

  function automatic int key_of(int source, int owner, int qpn);
    return (source * OWNERS + owner) * 65536 + qpn;
  endfunction

  function automatic logic [`BSR_QPS_W-1:0] state_of(int qpn);
    if (!ref_state.exists(qpn)) ref_state[qpn] = u_host.image_of(qpn) >> 768;
    return ref_state[qpn];
  endfunction

  function automatic logic [`BSR_QPS_W-1:0] memory_state_of(int qpn);
    if (!mem_state.exists(qpn)) mem_state[qpn] = u_host.image_of(qpn) >> 768;
    return mem_state[qpn];
  endfunction

  function automatic bit drop_state(logic [`BSR_QPS_W-1:0] state);
    return state == `BSR_QPS_RESET || state == `BSR_QPS_INIT || state == `BSR_QPS_ERR;
  endfunction

  function automatic bit drops_net(int qpn);
    return drop_state(state_of(qpn));
  endfunction

  // Record a command that moves the QP to ERR from another state
  function automatic void expect_err_items(int qpn);
    err_seen[qpn] = 1;
    if (!expect_qperr.exists(qpn)) expect_qperr[qpn] = 0;
    if (!expect_rq_flush.exists(qpn)) expect_rq_flush[qpn] = 0;
    if (!expect_stop.exists(qpn)) expect_stop[qpn] = 0;
    expect_qperr[qpn]++;
    expect_rq_flush[qpn]++;
    expect_stop[qpn]++;
  endfunction

  // Check a QPERR, STOP or RQ_FLUSH item from the cache
  function automatic void take_err_item(int owner, logic [CI_W-1:0] item);
    int qpn;
    int slot;
    int port;
    pin_t pin;
    qpn = item[`BSR_CI_QPN];
    slot = item[`BSR_CI_SLOT];
    if (slot >= SLOTS || !view_valid[slot] || view_qpn[slot] != qpn)
      fail($sformatf("QP %0d error item on slot %0d that owners do not hold for it", qpn, slot));
    if (item[`BSR_CI_STATE] != `BSR_QPS_ERR) fail($sformatf("QP %0d error item in state %0d", qpn, item[`BSR_CI_STATE]));
    if (item[`BSR_CI_BODY] != '0) fail($sformatf("QP %0d error item with a body", qpn));
    if (item[`BSR_CI_KIND] == `BSR_LK_QPERR) begin
      if (owner != 2) fail($sformatf("QP %0d QPERR routed to owner %0d", qpn, owner));
      if (!expect_qperr.exists(qpn) || expect_qperr[qpn] == 0) fail($sformatf("QP %0d unexpected QPERR", qpn));
      expect_qperr[qpn]--;
      after_qperr[qpn] = 1;
    end else if (item[`BSR_CI_KIND] == `BSR_LK_STOP) begin
      if (owner != 0) fail($sformatf("QP %0d STOP routed to owner %0d", qpn, owner));
      if (!expect_stop.exists(qpn) || expect_stop[qpn] == 0) fail($sformatf("QP %0d unexpected STOP", qpn));
      expect_stop[qpn]--;
      after_stop[qpn] = 1;
      stop_cycle[qpn] = cycle;
    end else begin
      if (owner != 1) fail($sformatf("QP %0d RQ_FLUSH routed to owner %0d", qpn, owner));
      if (!expect_rq_flush.exists(qpn) || expect_rq_flush[qpn] == 0) fail($sformatf("QP %0d unexpected RQ_FLUSH", qpn));
      expect_rq_flush[qpn]--;
      after_rq_flush[qpn] = 1;
    end
    // count STOP apart, so that the error totals of the older tests hold
    if (item[`BSR_CI_KIND] == `BSR_LK_STOP) stop_items_seen++;
    else err_items_seen++;
    last_progress = cycle;
    pins_out[slot]++;
    pin.slot = slot;
    pin.due = cycle + $urandom_range(pin_delay_max);
    port = (owner == 2) ? 2 : (owner == 0) ? 1 : 3;
    pin_queue[port].push_back(pin);
  endfunction

  // item builders; owners are 0 tx, 1 rx, 2 comp, 3 cc, 4 cq
  function automatic void send_net(int qpn, int owner, bit wide = 0);
    logic [`BSR_ND_W-1:0] nd;
    int key;
    nd = '0;
    case (owner)
      1: nd[`BSR_PH_OPCODE] = `BSR_OP_SEND_ONLY;
      2: nd[`BSR_PH_OPCODE] = `BSR_OP_ACK;
      default: nd[`BSR_PH_OPCODE] = `BSR_OP_CNP;
    endcase
    nd[`BSR_PH_QPN] = {wide ? 8'h01 : 8'h00, qpn[15:0]};
    nd[`BSR_ND_HANDLE] = $urandom_range(511);
    key = key_of(NET_SOURCE, owner, qpn);
    if (!gen_next.exists(key)) gen_next[key] = 0;
    if (wide || (drops_net(qpn) && !err_seen.exists(qpn))) begin
      drops_expected++;
    end else begin
      nd[`BSR_PH_PSN] = gen_next[key];
      gen_next[key]++;
    end
    sent++;
    net_queue.push_back(nd);
  endfunction

  function automatic void send_local(int source, int qpn);
    logic [`BSR_LI_W-1:0] li;
    int owner;
    int key;
    li = '0;
    case (source)
      0: begin li[`BSR_LI_KIND] = $urandom_range(1) ? `BSR_LK_SQ_DB : `BSR_LK_GRANT; owner = 0; end
      1: begin li[`BSR_LI_KIND] = `BSR_LK_RQ_DB; owner = 1; end
      2: begin li[`BSR_LI_KIND] = `BSR_LK_CREDIT; owner = 0; end
      3: begin li[`BSR_LI_KIND] = `BSR_LK_TIMER; owner = 2; end
      default: begin li[`BSR_LI_KIND] = `BSR_LK_CQ; owner = 4; end
    endcase
    li[`BSR_LI_QPN] = qpn[15:0];
    key = key_of((li[`BSR_LI_KIND] == `BSR_LK_GRANT) ? GRANT_SOURCE : source, owner, qpn);
    if (li[`BSR_LI_KIND] == `BSR_LK_GRANT) begin
      if (!grants_open.exists(qpn)) grants_open[qpn] = 0;
      grants_open[qpn]++;
    end
    if (!gen_next.exists(key)) gen_next[key] = 0;
    li[`BSR_LI_BODY] = {96'd0, gen_next[key][31:0]};
    gen_next[key]++;
    sent++;
    local_queue[source].push_back(li);
  endfunction

  // drive the sources, holding each item until it is taken
  always @(posedge clk) begin
    if (s_net_valid && s_net_ready) void'(net_queue.pop_front());
    s_net_valid <= net_queue.size() > 0;
    if (net_queue.size() > 0) s_net_data <= net_queue[0];
    for (int s = 0; s < 5; s++) begin
      if (s_local_valid[s] && s_local_ready[s]) void'(local_queue[s].pop_front());
      s_local_valid[s] <= local_queue[s].size() > 0;
      if (local_queue[s].size() > 0) s_local_data[s*`BSR_LI_W+:`BSR_LI_W] <= local_queue[s][0];
    end
  end

  function automatic int source_of(logic [CI_W-1:0] item);
    if (item[`BSR_CI_NET]) return NET_SOURCE;
    case (item[`BSR_CI_KIND])
      `BSR_LK_SQ_DB: return 0;
      `BSR_LK_GRANT: return GRANT_SOURCE;
      `BSR_LK_RQ_DB: return 1;
      `BSR_LK_CREDIT: return 2;
      `BSR_LK_TIMER: return 3;
      default: return 4;
    endcase
  endfunction

  // check one routed item against the reference
  function automatic void take_item(int owner, logic [CI_W-1:0] item);
    int qpn;
    int slot;
    int source;
    int seq;
    int key;
    int port;
    logic [`BSR_QPS_W-1:0] state;
    pin_t pin;

    if (!item[`BSR_CI_NET] && (item[`BSR_CI_KIND] == `BSR_LK_QPERR || item[`BSR_CI_KIND] == `BSR_LK_RQ_FLUSH ||
                               item[`BSR_CI_KIND] == `BSR_LK_STOP)) begin
      take_err_item(owner, item);
      return;
    end
    qpn = item[`BSR_CI_QPN];
    slot = item[`BSR_CI_SLOT];
    state = item[`BSR_CI_STATE];
    source = source_of(item);
    seq = item[`BSR_CI_NET] ? int'(item[`BSR_PH_PSN]) : int'(item[31:0]);
    key = key_of(source, owner, qpn);

    if (slot >= SLOTS || !view_valid[slot] || view_qpn[slot] != qpn)
      fail($sformatf("QP %0d item on slot %0d that owners do not hold for it", qpn, slot));
    if (item[`BSR_CI_NET] && drop_state(state))
      fail($sformatf("QP %0d network item delivered in state %0d", qpn, state));
    if ((owner == 2 && after_qperr.exists(qpn) && after_qperr[qpn]) ||
        (owner == 1 && after_rq_flush.exists(qpn) && after_rq_flush[qpn]) ||
        (owner == 0 && after_stop.exists(qpn) && after_stop[qpn])) begin
      if (state != `BSR_QPS_ERR && !(state == `BSR_QPS_RESET && state_of(qpn) == `BSR_QPS_RESET))
        fail($sformatf("QP %0d item in state %0d after its error item", qpn, state));
    end
    if (state != state_of(qpn) && !(in_transition.exists(qpn) && in_transition[qpn] && state == old_state[qpn]))
      fail($sformatf("QP %0d item state %0d, expected %0d", qpn, state, state_of(qpn)));
    if (state == state_of(qpn)) in_transition[qpn] = 0;

    if (!exp_next.exists(key)) exp_next[key] = 0;
    // skip the GRANTs that the cache sent back to the scheduler
    if (source == GRANT_SOURCE) begin
      if (seq < exp_next[key])
        fail($sformatf("QP %0d GRANT %0d after GRANT %0d", qpn, seq, exp_next[key] - 1));
      exp_next[key] = seq;
      grants_open[qpn]--;
    end
    // items of a QP that was in ERR may have been dropped
    if (((resync.exists(key) && resync[key]) || (item[`BSR_CI_NET] && err_seen.exists(qpn))) &&
        seq >= exp_next[key]) begin
      exp_next[key] = seq;
      resync[key] = 0;
    end
    if (seq != exp_next[key])
      fail($sformatf("QP %0d source %0d owner %0d item %0d, expected %0d", qpn, source, owner, seq, exp_next[key]));
    exp_next[key]++;

    if (qpn == order_qpn && owner == 2) order_log.push_back(source * 1000000 + seq);

    // owners count their items in their own slice
    view_image[slot][SLICE_LO[owner]+:32] = view_image[slot][SLICE_LO[owner]+:32] + 1;
    if (!delivered_total.exists(owner * 65536 + qpn)) delivered_total[owner*65536+qpn] = 0;
    delivered_total[owner*65536+qpn]++;
    delivered++;
    last_progress = cycle;

    case (owner)
      0: port = 1;
      1: port = $urandom_range(1) ? 3 : 4;
      2: port = 2;
      3: port = 0;
      default: port = 5;
    endcase
    pins_out[slot]++;
    pin.slot = slot;
    pin.due = cycle + $urandom_range(pin_delay_max);
    pin_queue[port].push_back(pin);
  endfunction

  // owners
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int o = 0; o < OWNERS; o++) begin
      if (!rst && owner_valid[o] && owner_ready[o]) take_item(o, owner_data[o]);
      owner_ready[o] <= !owner_hold[o] && ($urandom_range(99) < owner_ready_percent);
    end
    if (!rst && m_rel_valid && m_rel_ready) begin
      drops_seen++;
      last_progress = cycle;
    end
    m_rel_ready <= ($urandom_range(99) < owner_ready_percent);
  end

  // GRANTs sent back to the scheduler
  always @(posedge clk) begin
    if (!rst && m_back_valid && m_back_ready) begin
      if (!grants_open.exists(m_back_qpn) || grants_open[m_back_qpn] == 0)
        fail($sformatf("QP %0d sent back with no GRANT open", m_back_qpn));
      grants_open[m_back_qpn]--;
      declined++;
      last_progress = cycle;
    end
    m_back_ready <= ($urandom_range(99) < owner_ready_percent);
  end

  // pin releases
  always @(posedge clk) begin
    for (int p = 0; p < 6; p++) begin
      if (!rst && s_pin_valid[p] && s_pin_ready[p]) begin
        pin_t done_pin;
        done_pin = pin_queue[p].pop_front();
        pins_out[done_pin.slot]--;
        if (pins_out[done_pin.slot] < 0) fail("pin released twice");
      end
    end
    for (int p = 0; p < 6; p++) begin
      bit offer;
      offer = pin_queue[p].size() > 0 && pin_queue[p][0].due <= cycle &&
          !(hold_set_valid && pin_queue[p][0].slot / WAYS == hold_set);
      s_pin_valid[p] <= offer && !rst;
      if (offer) s_pin_slot[p*`BSR_SLOT_W+:`BSR_SLOT_W] <= pin_queue[p][0].slot;
    end
  end

  // fills
  always @(posedge clk) begin
    if (!rst && m_fill_valid && (&s_fill_ready)) begin
      int slot;
      int qpn;
      slot = m_fill_slot;
      qpn = m_fill_data[15:0];
      fills++;
      last_progress = cycle;
      if (slot >= SLOTS || view_valid[slot]) fail($sformatf("fill of QP %0d into slot %0d that owners still hold", qpn, slot));
      if (slot / WAYS != qpn % SETS) fail($sformatf("fill of QP %0d into slot %0d of another set", qpn, slot));
      if (expect_err_fill.exists(qpn) && expect_err_fill[qpn] > 0) begin
        expect_err_fill[qpn]--;
        ref_state[qpn] = `BSR_QPS_ERR;
        in_transition[qpn] = 0;
        after_qperr[qpn] = 0;
        after_rq_flush[qpn] = 0;
        after_stop[qpn] = 0;
        err_seen[qpn] = 1;
        if (m_fill_data[TX_FLUSHED] || m_fill_data[RX_FLUSHED])
          fail($sformatf("failed fill of QP %0d keeps a flushed bit", qpn));
        if (!expect_event.exists(qpn)) expect_event[qpn] = 0;
        expect_event[qpn]++;
      end else begin
        if (m_fill_data[`BSR_CB_STATE] != memory_state_of(qpn))
          fail($sformatf("fill of QP %0d has state %0d, expected %0d", qpn, m_fill_data[`BSR_CB_STATE], memory_state_of(qpn)));
        if (!(stale.exists(qpn) && stale[qpn])) begin
          for (int o = 0; o < OWNERS; o++) begin
            int want;
            want = delivered_total.exists(o * 65536 + qpn) ? delivered_total[o*65536+qpn] : 0;
            if (m_fill_data[SLICE_LO[o]+:32] != want)
              fail($sformatf("fill of QP %0d owner %0d count %0d, expected %0d", qpn, o, m_fill_data[SLICE_LO[o]+:32], want));
          end
        end
      end
      view_valid[slot] = 1;
      view_qpn[slot] = qpn;
      view_image[slot] = m_fill_data;
    end
    for (int i = 0; i < 6; i++) begin
      if (rst || !m_fill_valid || (&s_fill_ready)) s_fill_ready[i] <= 1'b0;
      else if (!s_fill_ready[i] && $urandom_range(2) == 0) s_fill_ready[i] <= 1'b1;
    end
  end

  // writebacks
  assign wb_image = (m_wb_slot < SLOTS) ? view_image[m_wb_slot] : '0;

  always @(posedge clk) begin
    if (!rst && m_wb_valid && (&s_wb_ready[5:1])) begin
      int slot;
      int qpn;
      logic [`BSR_CTX_W-1:0] image;
      slot = m_wb_slot;
      writebacks++;
      if (!view_valid[slot]) fail($sformatf("writeback of slot %0d that owners do not hold", slot));
      if (pins_out[slot] != 0) fail($sformatf("writeback of slot %0d with %0d pins out", slot, pins_out[slot]));
      qpn = view_qpn[slot];
      image = view_image[slot];
      // a discarded copy writes nothing, so memory keeps what firmware wrote
      if (expect_discard.exists(qpn) && expect_discard[qpn]) begin
        expect_discard[qpn] = 0;
        view_valid[slot] = 0;
      end else begin
      image[`BSR_CB_STATE] = state_of(qpn);
      image[799:771] = '0;
      expect_image[qpn] = image;
      void'(memory_state_of(qpn));
      if (!u_host.write_error.exists(qpn)) mem_state[qpn] = state_of(qpn);
      if (u_host.write_error.exists(qpn)) begin
        stale[qpn] = 1;
        if (!expect_err_fill.exists(qpn)) expect_err_fill[qpn] = 0;
        expect_err_fill[qpn] = 1;
        err_seen[qpn] = 1;
      end
      view_valid[slot] = 0;
      end
    end
    for (int i = 0; i < 6; i++) begin
      if (rst || !m_wb_valid || (&s_wb_ready[5:1])) s_wb_ready[i] <= 1'b0;
      else if (!s_wb_ready[i] && $urandom_range(2) == 0) s_wb_ready[i] <= 1'b1;
    end
  end

  // writeback data must match what the owners held
  always @(posedge clk) begin
    if (!rst && m_wr_req_valid && m_wr_req_ready) begin
      int qpn;
      int offset;
      logic [63:0] rel;
      rel = m_wr_req_addr - CTX_BASE;
      qpn = int'(rel >> 8);
      offset = int'(rel[7:0]);
      if (!expect_image.exists(qpn)) fail($sformatf("write to QP %0d context without writeback", qpn));
      if (offset < `BSR_CTX_DYN || offset + m_wr_req_len > 256) fail($sformatf("write outside bytes 96 to 255: %0d", offset));
      for (int b = 0; b < m_wr_req_len; b++) begin
        int at;
        logic [7:0] written;
        at = offset + b;
        written = m_wr_req_data[8*(at%(`BSR_DATA_W/8))+:8];

        // A victim gathered after a MODIFY or ERROR was taken but before it
        // was decided holds the old state. The command then misses and
        // applies to the refilled copy, so memory keeps the old state.
        if (at == `BSR_CTX_DYN && cmd_pending.exists(qpn) && cmd_pending[qpn] &&
            written == 8'(old_state[qpn]) && written != expect_image[qpn][8*at+:8]) begin
          $display("QP %0d written back in state %0d before its command was decided (cycle %0d)",
                   qpn, written, cycle);
          expect_image[qpn][8*at+:8] = written;
          if (!u_host.write_error.exists(qpn)) mem_state[qpn] = old_state[qpn];
        end
        if (written != expect_image[qpn][8*at+:8])
          fail($sformatf("QP %0d writeback byte %0d is %h, expected %h", qpn, at,
                         written, expect_image[qpn][8*at+:8]));
      end
    end
  end

  // events
  always @(posedge clk) begin
    if (!rst && m_event_valid && m_event_ready) begin
      events_seen++;
      if (!expect_event.exists(m_event_qpn) || expect_event[m_event_qpn] == 0)
        fail($sformatf("unexpected context event for QP %0d", m_event_qpn));
      expect_event[m_event_qpn]--;
    end
    m_event_ready <= $urandom_range(1);
  end

  // watchdog
  always @(posedge clk) begin
    if (!rst && cycle - last_progress > watchdog)
      fail($sformatf("no progress for %0d cycles (%0d of %0d items out)", watchdog, delivered + drops_seen + declined, sent));
  end
