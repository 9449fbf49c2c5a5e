// Single-QP throughput and pacing of many QPs

  // Reads of connection i from side 0, whose data side 1 sends back
  function automatic void read_messages(int unsigned i, traffic_t t);
    for (int unsigned m = 0; m < t.msgs; m++) begin
      sq_wqe_t w;
      longint unsigned src;
      longint unsigned dst;
      w = '{default: '0};
      w.opcode = `BSR_WQE_READ;
      w.wr_id = {8'hE0, 8'd0, 16'(i), 32'(wr_seq)};
      wr_seq++;
      w.lkey = mr_key[0];
      w.flags[`BSR_WQE_FLAG_SIGNALED] = m == t.msgs - 1 || $urandom % 100 < t.signal_pct;
      src = alloc_data(1, t.max_len, 0);
      load(1, src, random_bytes(t.max_len));
      dst = alloc_data(0, t.max_len, 0);
      watch_region(0, dst - 16, dst + t.max_len + 16, $sformatf("0/%0h", w.wr_id));
      w.len = t.max_len;
      w.laddr = data_va(0, dst);
      w.raddr = data_va(1, src);
      w.rkey = mr_key[1];
      send_list[0][qpn_of(0, i)].push_back(w);
    end
  endfunction

  // One connection, 4 KB PMTU, 64 KB Writes or Reads at 1 us host latency. The side that carries the
  // payload is held to line rate, and the window runs from 15% to 75% of the payload.
  task automatic test_qp_rate();
    traffic_t t;
    string op = "write";
    int unsigned msgs = 16;
    int unsigned len = 65536;
    int sender;
    longint unsigned total;
    longint unsigned start_cycle;
    longint unsigned start_wire;
    longint unsigned start_payload;
    longint unsigned end_cycle;
    longint unsigned wire_bytes;
    longint unsigned payload_bytes;
    real wire_pct;
    real payload_gbps;

    void'($value$plusargs("rate_op=%s", op));
    void'($value$plusargs("rate_msgs=%d", msgs));
    void'($value$plusargs("rate_len=%d", len));
    if (op != "write" && op != "read") fail($sformatf("unknown +rate_op=%s", op));
    sender = op == "read" ? 1 : 0;
    t = traffic_default();
    t.nqp = 1;
    t.msgs = msgs;
    t.min_len = len;
    t.max_len = len;
    t.ops = 4'b0100;
    t.pmtu_lo = `BSR_PMTU_4096;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.both_dirs = 0;
    t.signal_pct = 0;
    t.unaligned = 0;
    u_a.u_host.u_mem.set_latency(480, 480);
    u_b.u_host.u_mem.set_latency(480, 480);
    `ON_NODE(sender, shape_gbps = LINE_GBPS);
    setup_side(0);
    setup_side(1);
    connect(0, t, `BSR_PMTU_4096, $urandom, $urandom);
    if (op == "read") read_messages(0, t);
    else make_messages(0, 0, t);
    total = longint'(msgs) * len;
    note($sformatf("one QP, %0d RDMA %ss of %0d bytes, side %s sends the payload", msgs, op == "read" ? "Read" : "Write",
                   len, sender == 0 ? "a" : "b"));
    post_all(0);

    // Measure the steady window at the sending node
    wait ((sender == 0 ? u_a.tx_payload_bytes : u_b.tx_payload_bytes) >= total * 15 / 100);
    start_cycle = cycle;
    start_wire = sender == 0 ? u_a.tx_wire_bytes : u_b.tx_wire_bytes;
    start_payload = sender == 0 ? u_a.tx_payload_bytes : u_b.tx_payload_bytes;
    note("measurement window opens");
    wait ((sender == 0 ? u_a.tx_payload_bytes : u_b.tx_payload_bytes) >= total * 75 / 100);
    end_cycle = cycle;
    wire_bytes = (sender == 0 ? u_a.tx_wire_bytes : u_b.tx_wire_bytes) - start_wire;
    payload_bytes = (sender == 0 ? u_a.tx_payload_bytes : u_b.tx_payload_bytes) - start_payload;
    wire_pct = 100.0 * real'(wire_bytes) * 8.0 * 480.0e6 / (real'(end_cycle - start_cycle) * real'(LINE_GBPS) * 1.0e9);
    payload_gbps = real'(payload_bytes) * 8.0 * 480.0e6 / (real'(end_cycle - start_cycle) * 1.0e9);
    note($sformatf("RDMA %s on one QP over %0d cycles: wire %0.2f%% of %0d Gb/s, payload %0.1f Gb/s (%0.2f%%)",
                   op == "read" ? "Read" : "Write", end_cycle - start_cycle, wire_pct, LINE_GBPS, payload_gbps,
                   100.0 * payload_gbps / real'(LINE_GBPS)));
    drain();
    check_memory();
    check_capture();
  endtask

  // Frame starts of the paced pairs: the first and last frame seen in the window, with the payload
  // the pair had sent before each
  bit              pace_watch;
  int unsigned     pace_frames[int unsigned];
  longint unsigned pace_first_cycle[int unsigned];
  longint unsigned pace_last_cycle[int unsigned];
  longint unsigned pace_first_bytes[int unsigned];
  longint unsigned pace_last_bytes[int unsigned];

  always @(posedge clk) begin
    if (pace_watch) begin
      foreach (pace_frames[i]) begin
        int unsigned frames;
        frames = u_link.a2b.qp_frames.exists(qpn_of(1, i)) ? u_link.a2b.qp_frames[qpn_of(1, i)] : 0;
        if (frames != pace_frames[i]) begin
          if (!pace_first_cycle.exists(i)) begin
            pace_first_cycle[i] = cycle;
            pace_first_bytes[i] = qp_bytes(i) - 4096;
          end
          pace_last_cycle[i] = cycle;
          pace_last_bytes[i] = qp_bytes(i) - 4096;
          pace_frames[i] = frames;
        end
      end
    end
  end

  // Many QPs paced at once, each at its own fixed rate, which add up to 0.37 of the line. Each QP sends
  // one 4 KB packet a session, so its payload rate is its rate times 4,096/4,160, and it is measured
  // from the start of its first packet in the window to the start of its last. A QP starts with a full
  // bucket, so the window opens only after the QPs have spent it.
  task automatic test_cc_pacing_many();
    int unsigned nqp = 32;
    int unsigned settle = 32;
    int unsigned window = 64;
    int unsigned divisors[4] = '{128, 96, 80, 64};
    traffic_t t;
    cc_param_t p;
    bit error;
    longint rate[$];
    real want[$];
    real got[$];
    real low;
    real high;
    real sum_want;
    real sum_got;
    int unsigned over;

    void'($value$plusargs("qps=%d", nqp));
    t = traffic_default();
    t.nqp = nqp;
    t.min_len = 16384;
    t.max_len = 16384;
    t.ops = 4'b0100;
    t.pmtu_lo = `BSR_PMTU_4096;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.both_dirs = 0;
    t.signal_pct = 10;
    t.unaligned = 0;
    setup_side(0);
    setup_side(1);

    // Fixed rates, no increase and the steps far apart
    p = cc_defaults();
    p.np_en = 0;
    p.period_log = 15;
    p.byte_log = 31;
    p.ai = 0;
    p.hai = 0;
    p.bucket = 16384;
    u_a.shape_gbps = LINE_GBPS;
    set_cc(0, p);
    set_cc(1, p);
    u_a.u_host.reg_write(`BSR_REG_QUANTUM, 4096);
    for (int unsigned i = 0; i < nqp; i++) connect(i, t, `BSR_PMTU_4096, $urandom, $urandom);

    // Set each QP's rate in its context and reload it
    for (int unsigned i = 0; i < nqp; i++) begin
      rate.push_back(p.line_rate / divisors[i % 4]);
      want.push_back(real'(rate[i]) / 256.0 * 4096.0 / 4160.0);
      u_a.u_host.command(qpn_of(0, i), `BSR_CMD_INVALIDATE, 0, error);
      set_fixed_rate(0, qpn_of(0, i), rate[i]);
      u_a.u_host.command(qpn_of(0, i), `BSR_CMD_LOAD, 0, error);
      t.msgs = int'($ceil(want[i] * (settle + window + 24) / 16384.0)) + 2;
      make_messages(0, i, t);
    end
    post_all(0);

    // Watch the frame starts of every pair over the window
    repeat (settle) @(posedge clk iff tick);
    for (int unsigned i = 0; i < nqp; i++)
      pace_frames[i] = u_link.a2b.qp_frames.exists(qpn_of(1, i)) ? u_link.a2b.qp_frames[qpn_of(1, i)] : 0;
    pace_watch = 1;
    repeat (window) @(posedge clk iff tick);
    pace_watch = 0;

    low = 1.0e9;
    high = 0.0;
    sum_want = 0.0;
    sum_got = 0.0;
    over = 0;
    for (int unsigned i = 0; i < nqp; i++) begin
      real ticks;
      real ratio;
      ticks = pace_first_cycle.exists(i) ? real'(pace_last_cycle[i] - pace_first_cycle[i]) / 491.52 : 0.0;
      if (ticks < 4.0) begin
        fail($sformatf("pair %0d sent fewer than two packets four ticks apart in the window", i));
        got.push_back(0.0);
        continue;
      end
      got.push_back(real'(pace_last_bytes[i] - pace_first_bytes[i]) / ticks);
      ratio = got[i] / want[i];
      if (ratio < low) low = ratio;
      if (ratio > high) high = ratio;
      sum_want += want[i];
      sum_got += got[i];
      if (got[i] > want[i] * (1.01 + 2.0 / ticks)) over++;
      note($sformatf("pair %0d at 1/%0d of the line: %0.1f bytes a tick over %0.1f ticks, set %0.1f (%0.2f%%)", i,
                     divisors[i % 4], got[i], ticks, want[i], 100.0 * ratio));
    end
    note($sformatf("%0d paced QPs: %0.2f%% to %0.2f%% of the set rate, together %0.1f of %0.1f bytes a tick (%0.2f%%)",
                   nqp, 100.0 * low, 100.0 * high, sum_got, sum_want, 100.0 * sum_got / sum_want));
    if (over != 0) fail($sformatf("%0d QPs above their set rate by more than 1%% and two ticks of it", over));
    drain(4000);
    check_memory();
    check_cc_capture();
  endtask
