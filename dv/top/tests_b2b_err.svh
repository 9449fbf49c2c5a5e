// Error, eviction, congestion and counter cases between two engines

  // Ticks by cycle, for placing CNPs in the engine's tick count
  longint unsigned tick_cycles[$];

  always @(posedge clk) if (tick) tick_cycles.push_back(cycle);

  // The engine's tick counter, which reset clears
  int unsigned engine_ticks;

  always @(posedge clk) begin
    if (rst) engine_ticks <= 0;
    else if (tick) engine_ticks <= engine_ticks + 1;
  end

  function automatic int unsigned tick_at(longint unsigned at);
    int lo = 0;
    int hi = tick_cycles.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (tick_cycles[mid] <= at) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // Poll both sides, keeping completions of the listed QPs for the test and giving the rest to the model
  typedef cqe_t cqe_list_t[$];
  bit         held_qp[2][int unsigned];
  cqe_list_t  held_cqes[2][int unsigned];

  task automatic poll_split();
    for (int side = 0; side < 2; side++) begin
      int unsigned cqns[$];
      cqns = cq_list[side];
      foreach (cqns[k]) begin
        cqe_t c;
        int unsigned n = 0;
        while (poll_cq(side, cqns[k], c)) begin
          if (held_qp[side].exists(c.qpn)) begin
            held_cqes[side][c.qpn].push_back(c);
            completions[side]++;
          end else begin
            take_completion(side, c);
          end
          n++;
        end
        if (n != 0) `ON_HOST(side, ring_cq(cqns[k]));
      end
    end
  endtask

  // Successes, then flushed completions only, each WR_ID in posting order
  function automatic void check_prefix(string what, cqe_t got[$], bit [63:0] wr_ids[$]);
    int unsigned ok = 0;
    bit flushing = 0;
    if (got.size() != wr_ids.size())
      fail($sformatf("%s: %0d completions, expected %0d", what, got.size(), wr_ids.size()));
    foreach (got[k]) begin
      if (k < wr_ids.size() && got[k].wr_id != wr_ids[k])
        fail($sformatf("%s: completion %0d has WR_ID %h, expected %h", what, k, got[k].wr_id, wr_ids[k]));
      if (got[k].status == `BSR_ST_SUCCESS && !flushing) ok++;
      else if (got[k].status == `BSR_ST_WR_FLUSH_ERR) flushing = 1;
      else fail($sformatf("%s: completion %0d has status %0d", what, k, got[k].status));
    end
    note($sformatf("%s: %0d completed, %0d flushed", what, ok, got.size() - ok));
  endfunction

  // Firmware moves a busy QP pair to ERR, destroys and recreates it, and traffic resumes
  task automatic test_err_fw_recreate();
    traffic_t t;
    bit error;
    bit [63:0] sq_ids[$];
    bit [63:0] rq_ids[$];
    int unsigned waited = 0;
    bit [31:0] stat[2][`BSR_STAT_NUM];

    // A full run takes about 80,000 cycles, so a flush that never completes
    // ends the run on this limit instead of the wall-clock one
    if (max_cycles > 200000) max_cycles = 200000;
    t = traffic_default();
    t.nqp = 4;
    t.msgs = 16;
    t.min_len = 256;
    t.max_len = 6000;
    t.ops = 4'b1111;
    t.both_dirs = 0;
    t.signal_pct = 100;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);

    // Data of the pair that fails is not specified after the error
    make_messages(0, 0, t);
    foreach (watched[k]) model.mark_dont_care(watched[k].side, watched[k].lo, watched[k].hi - watched[k].lo);
    watched.delete();
    for (int unsigned i = 1; i < t.nqp; i++) make_messages(0, i, t);
    begin
      sq_wqe_t sends[$];
      rq_wqe_t recvs[$];
      sends = send_list[0][QPN_A];
      recvs = recv_list[1][QPN_B];
      foreach (sends[k]) sq_ids.push_back(sends[k].wr_id);
      foreach (recvs[k]) rq_ids.push_back(recvs[k].wr_id);
    end
    held_qp[0][QPN_A] = 1;
    held_qp[1][QPN_B] = 1;
    post_all(0);
    model.cqes.delete(model.cq_key(0, QPN_A, 0));
    model.cqes.delete(model.cq_key(1, QPN_B, 1));

    // Both ends to ERR in mid-traffic
    repeat (4000) @(posedge clk);
    poll_split();
    note($sformatf("pair 0 before the error: %0d send and %0d receive completions", held_cqes[0][QPN_A].size(),
                   held_cqes[1][QPN_B].size()));
    u_a.u_host.command(QPN_A, `BSR_CMD_ERROR, 0, error);
    u_b.u_host.command(QPN_B, `BSR_CMD_ERROR, 0, error);
    note("pair 0 moved to ERR on both sides");
    while ((model.pending_cqes() != 0 || held_cqes[0][QPN_A].size() < sq_ids.size() ||
            held_cqes[1][QPN_B].size() < rq_ids.size()) && waited < 60000 && errors < 20) begin
      repeat (64) @(posedge clk);
      waited += 64;
      poll_split();
    end
    repeat (2000) @(posedge clk);
    poll_split();
    if (model.pending_cqes() != 0) fail($sformatf("%0d completions of the other QPs missing", model.pending_cqes()));
    check_prefix("side a send queue of pair 0", held_cqes[0][QPN_A], sq_ids);
    check_prefix("side b receive queue of pair 0", held_cqes[1][QPN_B], rq_ids);
    check_memory();

    // Destroy and recreate on the same QPNs
    u_a.u_host.command(QPN_A, `BSR_CMD_MODIFY, `BSR_QPS_RESET, error);
    u_b.u_host.command(QPN_B, `BSR_CMD_MODIFY, `BSR_QPS_RESET, error);
    u_a.u_host.command(QPN_A, `BSR_CMD_INVALIDATE, 0, error);
    u_b.u_host.command(QPN_B, `BSR_CMD_INVALIDATE, 0, error);
    held_qp[0].delete();
    held_qp[1].delete();
    connect(0, t, `BSR_PMTU_2048, $urandom, $urandom);
    u_a.u_host.command(QPN_A, `BSR_CMD_LOAD, 0, error);
    u_b.u_host.command(QPN_B, `BSR_CMD_LOAD, 0, error);
    note("pair 0 recreated");

    // New traffic both ways on every pair
    send_list[0].delete();
    send_list[1].delete();
    recv_list[0].delete();
    recv_list[1].delete();
    watched.delete();
    t.both_dirs = 1;
    t.msgs = 8;
    for (int unsigned i = 0; i < t.nqp; i++) begin
      make_messages(0, i, t);
      make_messages(1, i, t);
    end
    post_all(0);
    drain();
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    // The ERROR commands are not counted
    if (stat[0][`BSR_STAT_QP_ERR] != 0 || stat[1][`BSR_STAT_QP_ERR] != 0)
      fail($sformatf("QP_ERR %0d and %0d, expected 0 each", stat[0][`BSR_STAT_QP_ERR], stat[1][`BSR_STAT_QP_ERR]));
    note(u_a.u_dut.u_cqe_order.summary());
    note(u_b.u_dut.u_cqe_order.summary());
  endtask

  // A lost Write's ACK timer expires while its context is evicted
  task automatic test_err_evict_timer();
    traffic_t t;
    longint unsigned dropped_at;
    longint unsigned deadline;
    bit error;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned cold = 32;

    void'($value$plusargs("cold_qps=%d", cold));
    t = traffic_default();
    t.nqp = cold + 1;
    t.msgs = 1;
    t.min_len = 200;
    t.max_len = 200;
    t.ops = 4'b0100;
    t.both_dirs = 0;
    qpn_stride = 128;
    ack_timeout_code = 4;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    note($sformatf("%0d QPs per side at a stride of 128, so that they share one cache set", t.nqp));

    // The only packet of the Write on pair 0 is lost
    make_messages(0, 0, t);
    u_link.a2b.drop_frame(u_link.a2b.frames_in);
    post_all(0);
    while (u_link.a2b.dropped == 0) @(posedge clk);
    dropped_at = cycle;
    deadline = dropped_at + longint'($ceil(4.096 * 16.0 * 480.0));
    note($sformatf("Write of pair 0 dropped, its timer falls due near cycle %0d", deadline));

    // Cold QPs fill the set around the deadline, and pair 0 is invalidated just before it
    t.min_len = 64;
    t.max_len = 2000;
    t.ops = 4'b0011;
    for (int wave = 0; wave < 4; wave++) begin
      if (wave < 3) while (cycle < deadline - 14000 + wave * 3500) @(posedge clk);
      send_list[0].delete();
      recv_list[1].delete();
      for (int unsigned i = 1; i < t.nqp; i++) make_messages(0, i, t);
      post_all(0);
      note($sformatf("wave %0d of cold traffic posted", wave));
      poll_side(0);
      poll_side(1);

      // Invalidate pair 0 just before its timer falls due
      if (wave == 2) begin
        while (cycle < deadline - 150) @(posedge clk);
        u_a.u_host.command(qpn_of(0, 0), `BSR_CMD_INVALIDATE, 0, error);
        note("pair 0 invalidated on side a at its timer deadline");
      end
    end

    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (stat[0][`BSR_STAT_TIMEOUT] != 1) fail($sformatf("side a TIMEOUT %0d, expected 1", stat[0][`BSR_STAT_TIMEOUT]));
    if (stat[0][`BSR_STAT_CTX_EVICT] == 0) fail("side a evicted no context");
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
    note(u_a.u_dut.u_cqe_order.summary());
  endtask

  // Congestion parameters, the same on both sides
  function automatic cc_param_t cc_defaults();
    cc_param_t p;
    p = '{default: 0};
    p.rp_en = 1;
    p.np_en = 1;
    p.cnp_interval = 8;
    p.line_rate = LINE_GBPS == 400 ? 24'hC8_0000 : 24'h64_0000;
    p.min_rate = p.line_rate / 64;
    p.gain = 4;
    p.alpha_log = 5;
    p.period_log = 3;
    p.byte_log = 20;
    p.ai = p.line_rate / 16;
    p.hai = p.line_rate / 40;
    p.fast_steps = 5;
    p.bucket = 65536;
    return p;
  endfunction

  task automatic set_cc(input int side, input cc_param_t p);
    for (int k = 0; k < `BSR_CC_PARAMS; k++) `ON_HOST(side, reg_write(`BSR_REG_CC_BASE + 4 * k, cc_param_word(p, k)));
  endtask

  // Payload bytes the link has carried to a QP of side b
  function automatic longint unsigned qp_bytes(int unsigned i);
    return u_link.a2b.qp_payload.exists(qpn_of(1, i)) ? u_link.a2b.qp_payload[qpn_of(1, i)] : 0;
  endfunction

  // Bytes as the rate limiter counts them, payload plus 64 a packet
  function automatic longint unsigned qp_burst_bytes(int unsigned i);
    return qp_bytes(i) + (u_link.a2b.qp_frames.exists(qpn_of(1, i)) ? 64 * u_link.a2b.qp_frames[qpn_of(1, i)] : 0);
  endfunction

  // CE marks on some QPs, whose CNPs slow them down as predicted until they recover
  task automatic test_cc_rate();
    localparam int unsigned NQP = 4;
    localparam int unsigned WINDOW = 8;
    traffic_t t;
    cc_param_t p;
    cc_rate_t state[NQP];
    longint unsigned last_bytes[NQP];
    longint unsigned bytes_at_cut[NQP];
    int unsigned cnps_seen;
    int unsigned first_tick;
    int unsigned stop_tick;
    int unsigned windows = 20;
    int unsigned marked_windows = 6;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned cnp_count[NQP];

    void'($value$plusargs("windows=%d", windows));
    t = traffic_default();
    t.nqp = NQP;
    t.msgs = 40;
    t.min_len = 16384;
    t.max_len = 16384;
    t.ops = 4'b0100;
    t.both_dirs = 0;
    t.signal_pct = 10;
    t.unaligned = 0;
    setup_side(0);
    setup_side(1);
    p = cc_defaults();
    set_cc(0, p);
    set_cc(1, p);
    for (int unsigned i = 0; i < NQP; i++) connect(i, t, `BSR_PMTU_4096, $urandom, $urandom);
    for (int unsigned i = 0; i < NQP; i++) make_messages(0, i, t);

    // Pairs 0 and 1 are marked on one packet in ten, pairs 2 and 3 never
    u_link.a2b.mark_ce(qpn_of(1, 0), 100000);
    u_link.a2b.mark_ce(qpn_of(1, 1), 100000);
    post_all(0);
    foreach (state[i]) begin
      state[i] = '{default: 0};
      last_bytes[i] = 0;
      bytes_at_cut[i] = 0;
      cnp_count[i] = 0;
    end
    cnps_seen = 0;
    first_tick = tick_cycles.size();
    stop_tick = first_tick + marked_windows * WINDOW;
    note($sformatf("marking pairs 0 and 1 at 10%% for %0d ticks, line rate %0d bytes a tick", marked_windows * WINDOW,
                   p.line_rate / 256));

    // Compare payload bytes per window with the rate the equations give at each tick, less the
    // 64 bytes a packet that the limiter adds to every full 4 KB packet
    for (int unsigned w = 0; w < windows; w++) begin
      int unsigned start;
      real predicted[NQP];
      real measured[NQP];
      real share;
      start = tick_cycles.size();
      foreach (predicted[i]) predicted[i] = 0;

      // Apply the CNPs that reached side a, tick by tick
      for (int unsigned k = 0; k < WINDOW; k++) begin
        int unsigned now;
        @(posedge clk iff tick);
        now = tick_cycles.size();
        while (cnps_seen < u_link.b2a.cnp_cycles.size()) begin
          int unsigned q;
          q = u_link.b2a.cnp_qpns[cnps_seen] - qpn_of(0, 0);
          if (q < NQP) begin
            cc_cut(p, state[q], tick_at(u_link.b2a.cnp_cycles[cnps_seen]), qp_burst_bytes(q) - bytes_at_cut[q]);
            bytes_at_cut[q] = qp_burst_bytes(q);
            cnp_count[q]++;
          end
          cnps_seen++;
        end
        foreach (predicted[i]) begin
          longint alpha;
          predicted[i] += real'(cc_rate_at(p, state[i], now, qp_burst_bytes(i) - bytes_at_cut[i], alpha)) / 256.0 *
                          4096.0 / 4160.0;
        end
      end
      if (tick_cycles.size() >= stop_tick && u_link.a2b.ce_ppm.size() != 0) begin
        u_link.a2b.stop_ce();
        note("marking stopped");
      end

      // Unmarked pairs keep at least their share of the line and marked ones stay near the prediction
      share = real'(p.line_rate) / 256.0 * WINDOW / NQP;
      for (int unsigned i = 0; i < NQP; i++) begin
        measured[i] = qp_bytes(i) - last_bytes[i];
        last_bytes[i] = qp_bytes(i);
      end
      note($sformatf("window %0d: bytes %0.0f %0.0f %0.0f %0.0f, predicted at most %0.0f %0.0f %0.0f %0.0f", w,
                     measured[0], measured[1], measured[2], measured[3], predicted[0], predicted[1], predicted[2],
                     predicted[3]));
      if (w == 0) continue;

      // A marked pair's burst can leave a window late, behind the packets of the unmarked pairs that
      // fill the link, so each bound allows one burst of a grant (four packets)
      for (int unsigned i = 0; i < NQP; i++) begin
        if (measured[i] > predicted[i] * 1.10 + 4096 + 16384)
          fail($sformatf("window %0d pair %0d sent %0.0f bytes, above the predicted %0.0f", w, i, measured[i],
                         predicted[i]));
        if (predicted[i] < share * 0.8 && measured[i] < predicted[i] * 0.85 - 4096 - 16384 && qp_bytes(i) < t.msgs * t.max_len)
          fail($sformatf("window %0d pair %0d sent %0.0f bytes, below the predicted %0.0f", w, i, measured[i],
                         predicted[i]));
      end
      for (int unsigned i = 2; i < NQP; i++)
        if (measured[i] < share * 0.9 && qp_bytes(i) < t.msgs * t.max_len)
          fail($sformatf("window %0d unmarked pair %0d sent %0.0f bytes, below its share %0.0f", w, i, measured[i],
                         share));
    end

    // Check that each marked pair is predicted back at its share by the end
    for (int unsigned i = 0; i < 2; i++) begin
      longint alpha;
      longint rate;
      rate = cc_rate_at(p, state[i], tick_cycles.size(), qp_burst_bytes(i) - bytes_at_cut[i], alpha);
      note($sformatf("pair %0d: %0d CNPs, predicted rate at the end %0d bytes a tick", i, cnp_count[i], rate / 256));
      if (rate < p.line_rate / NQP) fail($sformatf("pair %0d is predicted below its share at the end", i));
    end
    if (cnp_count[0] == 0 || cnp_count[1] == 0) fail($sformatf("CNPs to pairs 0 and 1: %0d and %0d", cnp_count[0],
                                                               cnp_count[1]));
    if (cnp_count[2] != 0 || cnp_count[3] != 0) fail("CNPs to unmarked pairs");

    // A CNP answers a CE mark, and marks closer than the interval share one
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned marks;
      marks = u_link.a2b.ce_marked.exists(qpn_of(1, i)) ? u_link.a2b.ce_marked[qpn_of(1, i)] : 0;
      note($sformatf("pair %0d: %0d CE marks, %0d CNPs", i, marks, cnp_count[i]));
      if (cnp_count[i] > marks) fail($sformatf("pair %0d got %0d CNPs for %0d CE marks", i, cnp_count[i], marks));
      if (cnp_count[i] > marked_windows * WINDOW / p.cnp_interval + 2)
        fail($sformatf("pair %0d got %0d CNPs in %0d marked ticks at an interval of %0d", i, cnp_count[i],
                       marked_windows * WINDOW, p.cnp_interval));
    end
    drain(4000);
    check_memory();

    // Counters against the link
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    check_link_counters(stat);
    check_cc_capture();
  endtask

  // Congestion slice of a QP's context with a fixed rate. The bucket starts empty a tick before now,
  // because a query tick behind the bucket's tick would count almost the whole counter range.
  task automatic set_fixed_rate(input int side, input int unsigned qpn, input longint rate);
    bit [191:0] slice;
    longint unsigned ctx;
    slice = '0;
    slice[17] = 1'b1;
    slice[18] = 1'b1;
    slice[42:19] = rate;
    slice[66:43] = rate;
    slice[82:67] = 16'hFFFF;
    slice[171:156] = 16'(engine_ticks - 1);
    ctx = (side == 0 ? u_a.u_host.CTX_BASE : u_b.u_host.CTX_BASE) + longint'(qpn) * `BSR_CTX_BYTES + 232;
    for (int i = 0; i < 24; i++) begin
      if (side == 0) u_a.u_host.u_mem.write_byte(ctx + i, slice[8 * i +: 8]);
      else u_b.u_host.u_mem.write_byte(ctx + i, slice[8 * i +: 8]);
    end
  endtask

  // Rate with every bit more than eight places below its leading one cleared, as pacing divides by it
  function automatic longint pacing_rate(longint rate);
    int lead = 0;
    for (int b = 0; b < 24; b++) if (rate[b]) lead = b;
    return lead <= 8 ? rate : (rate >> (lead - 8)) << (lead - 8);
  endfunction

  // Burst starts of one pair: the cycle of a frame that follows a silence of the pair, and the
  // payload bytes the pair had sent before that frame
  longint unsigned burst_cycle[$];
  longint unsigned burst_bytes[$];
  int unsigned burst_pair = 0;
  bit burst_watch = 0;

  task automatic watch_bursts();
    localparam int unsigned SILENCE = 600;
    longint unsigned seen;
    longint unsigned last_frame;
    seen = qp_bytes(burst_pair);
    last_frame = 0;
    while (burst_watch) begin
      @(posedge clk);
      if (qp_bytes(burst_pair) != seen) begin
        if (last_frame == 0 || cycle - last_frame >= SILENCE) begin
          burst_cycle.push_back(cycle);
          burst_bytes.push_back(seen);
        end
        last_frame = cycle;
        seen = qp_bytes(burst_pair);
      end
    end
  endtask

  // Start watching a pair, let it settle, and measure from a burst start to the first burst start at
  // least the window later. Returns payload bytes a tick and the measured span in ticks.
  task automatic measure_bursts(input int unsigned pair, input int unsigned settle, input int unsigned window,
                                output real rate, output real ticks);
    int unsigned first;
    int unsigned last;
    burst_cycle.delete();
    burst_bytes.delete();
    burst_pair = pair;
    burst_watch = 1;
    fork
      watch_bursts();
    join_none
    repeat (settle) @(posedge clk iff tick);
    first = burst_cycle.size();
    while (burst_cycle.size() <= first) @(posedge clk);
    while (burst_cycle[$] < burst_cycle[first] + longint'(window * 491.52)) @(posedge clk);
    last = burst_cycle.size() - 1;
    burst_watch = 0;
    ticks = real'(burst_cycle[last] - burst_cycle[first]) / 491.52;
    rate = real'(burst_bytes[last] - burst_bytes[first]) / ticks;
  endtask

  // Pacing accuracy of one QP at several fixed rates, then a paced QP beside unpaced ones. Every packet
  // is a full 4 KB, so the payload rate is the rate times 4,096/4,160. The bucket holds a burst and what
  // the QP earns from its resume tick to its next query, about two ticks of host reads, so that the
  // bucket rule does not cap the rate. The QP takes several ticks to start, and the credit it earns
  // meanwhile is spent before the measurement begins.
  task automatic test_cc_pacing();
    localparam int unsigned WINDOW = 64;
    localparam int unsigned SETTLE = 24;
    localparam int unsigned MIX_WINDOW = 48;
    traffic_t t;
    cc_param_t p;
    bit error;
    real fractions[3] = '{0.5, 0.25, 0.03125};
    int unsigned quanta[3] = '{65536, 65536, 4096};

    t = traffic_default();
    t.nqp = 4;
    t.msgs = 128;
    t.min_len = 16384;
    t.max_len = 16384;
    t.ops = 4'b0100;
    t.both_dirs = 0;
    t.signal_pct = 10;
    t.unaligned = 0;
    setup_side(0);
    setup_side(1);

    // Keep every rate fixed, with no increase and the steps far apart
    p = cc_defaults();
    p.np_en = 0;
    p.period_log = 15;
    p.byte_log = 31;
    p.ai = 0;
    p.hai = 0;
    p.bucket = 262144;
    set_cc(0, p);
    set_cc(1, p);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_4096, $urandom, $urandom);

    // One QP at each rate. A grant covers several messages at the higher rates, so that the QP
    // alone can send faster than its rate.
    foreach (fractions[n]) begin
      longint rate;
      longint burst;
      real period;
      real got;
      real ticks;
      real want;
      real floor;
      real slack;
      rate = longint'(fractions[n] * p.line_rate);
      want = real'(rate) / 256.0 * 4096.0 / 4160.0;
      floor = real'(pacing_rate(rate)) / 256.0 * 4096.0 / 4160.0;
      burst = longint'(quanta[n]) / 4096 * 4160;
      period = real'(burst) * 256.0 / real'(rate);
      u_a.u_host.reg_write(`BSR_REG_QUANTUM, quanta[n]);
      u_a.u_host.command(qpn_of(0, 0), `BSR_CMD_INVALIDATE, 0, error);
      set_fixed_rate(0, qpn_of(0, 0), rate);
      u_a.u_host.command(qpn_of(0, 0), `BSR_CMD_LOAD, 0, error);
      send_list[0].delete();
      recv_list[1].delete();
      t.msgs = int'($ceil(want * (SETTLE + WINDOW + 2 * period + 4) / 16384.0)) + 1;
      make_messages(0, 0, t);
      post_all(0);
      measure_bursts(0, SETTLE, WINDOW, got, ticks);

      // A wait may run a tick long and a tick ends a span, so allow two ticks of the rate over the span
      slack = want * (0.01 + 2.0 / ticks);
      note($sformatf("pair 0 at %0.5f of the line, quantum %0d: %0.1f bytes a tick over %0.1f ticks, expected %0.1f to %0.1f (%0.2f%%)",
                     fractions[n], quanta[n], got, ticks, floor, want, 100.0 * got / want));
      if (got > want + slack || got < floor - slack)
        fail($sformatf("paced rate %0.1f bytes a tick, expected %0.1f to %0.1f within %0.1f", got, floor, want, slack));
      drain(2000);
    end

    // One paced pair at a tenth of the line beside three unpaced ones, which must keep at least 0.9
    // of an equal share of what the paced pair leaves of the line rate
    begin
      longint rate;
      longint unsigned start_bytes[4];
      longint unsigned start_cycle;
      real got[4];
      real ticks;
      real want;
      real floor;
      real slack;
      real share;
      rate = p.line_rate / 10;
      want = real'(rate) / 256.0 * 4096.0 / 4160.0;
      floor = real'(pacing_rate(rate)) / 256.0 * 4096.0 / 4160.0;
      share = (real'(p.line_rate) / 256.0 * 4096.0 / 4160.0 - want) / 3.0;
      u_a.u_host.reg_write(`BSR_REG_QUANTUM, 16384);
      u_a.u_host.command(qpn_of(0, 0), `BSR_CMD_INVALIDATE, 0, error);
      set_fixed_rate(0, qpn_of(0, 0), rate);
      u_a.u_host.command(qpn_of(0, 0), `BSR_CMD_LOAD, 0, error);
      send_list[0].delete();
      recv_list[1].delete();
      for (int unsigned i = 0; i < t.nqp; i++) begin
        t.msgs = i == 0 ? int'($ceil(want * (MIX_WINDOW + SETTLE + 24) / 16384.0)) + 2 :
                          int'($ceil(share * 1.6 * (MIX_WINDOW + SETTLE + 24) / 16384.0)) + 2;
        make_messages(0, i, t);
      end
      post_all(0);
      repeat (SETTLE) @(posedge clk iff tick);
      start_cycle = cycle;
      foreach (start_bytes[i]) start_bytes[i] = qp_bytes(i);
      measure_bursts(0, 0, MIX_WINDOW, got[0], ticks);
      for (int i = 1; i < 4; i++) got[i] = real'(qp_bytes(i) - start_bytes[i]) / (real'(cycle - start_cycle) / 491.52);
      slack = want * (0.01 + 2.0 / ticks);
      note($sformatf("paced pair 0 at a tenth: %0.1f bytes a tick over %0.1f ticks, expected %0.1f to %0.1f; unpaced pairs %0.1f %0.1f %0.1f, share %0.1f",
                     got[0], ticks, floor, want, got[1], got[2], got[3], share));
      if (got[0] > want + slack || got[0] < floor - slack)
        fail($sformatf("paced pair at %0.1f, expected %0.1f to %0.1f within %0.1f", got[0], floor, want, slack));
      for (int i = 1; i < 4; i++)
        if (got[i] < share * 0.9) fail($sformatf("unpaced pair %0d at %0.1f bytes a tick, below 0.9 of %0.1f", i, got[i], share));
      drain(4000);
    end
    check_memory();
    check_cc_capture();
  endtask

  // Decode the capture with tshark, which must find no malformed frame, and match the CNPs it decoded
  // with both engines' counters
  task automatic check_cc_capture();
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned sent[2];
    int unsigned passed[2];
    int rc;
    note($sformatf("checking %0d captured frames with tshark", pcap_sink.count));
    pcap_sink.close();
    rc = $system($sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --csv %s.csv", pcap_file,
                           pcap_sink.count, pcap_file));
    if (rc != 0) begin
      fail($sformatf("pcap_check.py exited %0d", rc));
      return;
    end
    if (!capture_cnps({pcap_file, ".csv"}, "a>b", sent[0], passed[0]) ||
        !capture_cnps({pcap_file, ".csv"}, "b>a", sent[1], passed[1])) begin
      fail($sformatf("cannot read %s.csv", pcap_file));
      return;
    end
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    for (int side = 0; side < 2; side++) begin
      compare_stat(side, "CNP_TX against the decoded capture", stat[side][`BSR_STAT_CNP_TX], sent[side]);
      compare_stat(side, "CNP_RX against the decoded capture", stat[side][`BSR_STAT_CNP_RX], passed[1-side]);
    end
  endtask

  // Statistics counters against what the link carried
  task automatic check_link_counters(input bit [31:0] stat[2][`BSR_STAT_NUM]);
    for (int side = 0; side < 2; side++) begin
      int unsigned sent[string];
      int unsigned arrived[string];
      int unsigned delivered;
      if (side == 0) begin
        sent = u_link.a2b.kind_sent;
        arrived = u_link.b2a.kind_arrived;
        delivered = u_link.b2a.delivered;
      end else begin
        sent = u_link.b2a.kind_sent;
        arrived = u_link.a2b.kind_arrived;
        delivered = u_link.a2b.delivered;
      end
      foreach (sent[k]) note($sformatf("side %0d sent %0d %s frames", side, sent[k], k));
      foreach (arrived[k]) note($sformatf("side %0d received %0d %s frames", side, arrived[k], k));
      compare_stat(side, "TX_FRAMES", stat[side][`BSR_STAT_TX_FRAMES], side == 0 ? u_link.a2b.frames_in :
                   u_link.b2a.frames_in);
      compare_stat(side, "TX_REQ", stat[side][`BSR_STAT_TX_REQ], count_of(sent, "req"));
      compare_stat(side, "TX_RSP", stat[side][`BSR_STAT_TX_RSP], count_of(sent, "ack") + count_of(sent, "rnr") +
                   count_of(sent, "nak_seq") + count_of(sent, "nak_err") + count_of(sent, "rsp"));
      compare_stat(side, "NAK_SEQ_TX", stat[side][`BSR_STAT_NAK_SEQ_TX], count_of(sent, "nak_seq"));
      compare_stat(side, "RNR_TX", stat[side][`BSR_STAT_RNR_TX], count_of(sent, "rnr"));
      compare_stat(side, "NAK_ERR_TX", stat[side][`BSR_STAT_NAK_ERR_TX], count_of(sent, "nak_err"));
      compare_stat(side, "CNP_TX", stat[side][`BSR_STAT_CNP_TX], count_of(sent, "cnp"));
      compare_stat(side, "RX_FRAMES", stat[side][`BSR_STAT_RX_FRAMES], delivered);
      compare_stat(side, "RX_BAD_ICRC", stat[side][`BSR_STAT_RX_BAD_ICRC], count_of(arrived, "corrupt"));
      compare_stat(side, "CNP_RX", stat[side][`BSR_STAT_CNP_RX], count_of(arrived, "cnp"));
      if (stat[side][`BSR_STAT_RX_NO_ROOM] == 0) begin
        compare_stat(side, "RNR_RX", stat[side][`BSR_STAT_RNR_RX], count_of(arrived, "rnr"));
        compare_stat(side, "RX_REQ", stat[side][`BSR_STAT_RX_REQ], count_of(arrived, "req"));
        compare_stat(side, "RX_RSP", stat[side][`BSR_STAT_RX_RSP], count_of(arrived, "ack") +
                     count_of(arrived, "rnr") + count_of(arrived, "nak_seq") + count_of(arrived, "nak_err") +
                     count_of(arrived, "rsp"));
      end else begin
        note($sformatf("side %0d dropped %0d frames for lack of room, so receive counts by kind are not compared",
                       side, stat[side][`BSR_STAT_RX_NO_ROOM]));
      end
      compare_stat(side, "CQE", stat[side][`BSR_STAT_CQE], completions[side]);
      compare_stat(side, "TX_FRAMES against its parts", stat[side][`BSR_STAT_TX_FRAMES],
                   stat[side][`BSR_STAT_TX_REQ] + stat[side][`BSR_STAT_TX_RSP] + stat[side][`BSR_STAT_TX_FW] +
                   stat[side][`BSR_STAT_CNP_TX]);
    end
  endtask

  function automatic int unsigned count_of(int unsigned counts[string], string kind);
    return counts.exists(kind) ? counts[kind] : 0;
  endfunction

  function automatic void compare_stat(int side, string name, bit [31:0] got, int unsigned want);
    if (got != want) fail($sformatf("side %0d %s %0d, the testbench counted %0d", side, name, got, want));
    else note($sformatf("side %0d %s %0d as counted", side, name, got));
  endfunction

  // Lossy traffic, then every counter the link can predict
  task automatic test_stats_lossy();
    bit [31:0] stat[2][`BSR_STAT_NUM];
    test_lossy(0);
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    check_link_counters(stat);
  endtask
