// Every operation type between two engines over the lossy link

  localparam int unsigned MIX_ORDS[4] = '{1, 2, 4, 16};

  longint unsigned atomic_word[2][int unsigned];
  bit [63:0]       atomic_shadow[2][int unsigned];
  bit              short_lengths;

  function automatic bytes_t word_bytes(bit [63:0] value);
    bytes_t b;
    for (int i = 0; i < 8; i++) b.push_back(value[8 * i +: 8]);
    return b;
  endfunction

  function automatic void watch_region(int side, longint unsigned lo, longint unsigned hi, string cqe_key = "");
    region_t r;
    r = '{side: side, lo: lo, hi: hi};
    watched.push_back(r);
    if (cqe_key != "") cqe_regions[cqe_key].push_back(r);
  endfunction

  // One Atomic target per connection and direction, so that only one QP orders its updates
  function automatic longint unsigned atomic_target(int side, int unsigned i);
    bit [63:0] value;
    if (atomic_word[side].exists(i)) return atomic_word[side][i];
    atomic_word[side][i] = alloc_data(1 - side, 8, 0);
    value = {$urandom, $urandom};
    load(1 - side, atomic_word[side][i], word_bytes(value));
    atomic_shadow[side][i] = value;
    watch_region(1 - side, atomic_word[side][i] - 8, atomic_word[side][i] + 16);
    return atomic_word[side][i];
  endfunction

  // Messages of connection i sent by one side, any of the seven operations
  function automatic void mix_messages(int side, int unsigned i, traffic_t t);
    int other;
    int unsigned sqpn;
    int unsigned rqpn;
    int unsigned pmtu;
    other = 1 - side;
    sqpn = qpn_of(side, i);
    rqpn = qpn_of(other, i);
    pmtu = pmtu_bytes(qp_cfg[side][sqpn].pmtu_code);

    for (int unsigned m = 0; m < t.msgs; m++) begin
      sq_wqe_t w;
      longint unsigned src;
      longint unsigned dst;
      int unsigned len;
      bytes_t data;
      string key;

      w = '{default: '0};
      w.opcode = $urandom % 7;
      w.wr_id = {8'hE0, 8'(side), 16'(i), 32'(wr_seq)};
      wr_seq++;
      w.imm = $urandom;
      w.lkey = mr_key[side];
      w.flags[`BSR_WQE_FLAG_SIGNALED] = m == t.msgs - 1 || $urandom % 100 < t.signal_pct;
      if (w.opcode == `BSR_WQE_SEND || w.opcode == `BSR_WQE_SEND_IMM)
        w.flags[`BSR_WQE_FLAG_SOLICITED] = $urandom % 4 == 0;
      key = $sformatf("%0d/%0h", side, w.wr_id);
      len = short_lengths ? short_len(pmtu) : pick_len(pmtu, t);

      case (w.opcode)

        // Read: the source on the far side stays as loaded, the data lands here
        `BSR_WQE_READ: begin
          src = alloc_data(other, len, $urandom % 64);
          load(other, src, random_bytes(len));
          watch_region(other, src, src + len);
          dst = alloc_data(side, len, $urandom % 64);
          watch_region(side, dst - 16, dst + len + 16, key);
          w.len = len;
          w.laddr = data_va(side, dst);
          w.raddr = data_va(other, src);
          w.rkey = mr_key[other];
        end

        // Atomics: the original value lands here, the target word is on the far side
        `BSR_WQE_CMP_SWAP, `BSR_WQE_FETCH_ADD: begin
          longint unsigned target;
          target = atomic_target(side, i);
          dst = alloc_data(side, 8, 0);
          watch_region(side, dst - 8, dst + 16, key);
          w.len = 8;
          w.laddr = data_va(side, dst);
          w.raddr = data_va(other, target);
          w.rkey = mr_key[other];
          w.swap = {$urandom, $urandom};
          w.compare = $urandom % 2 ? atomic_shadow[side][i] : {$urandom, $urandom};
          if (w.opcode == `BSR_WQE_FETCH_ADD) atomic_shadow[side][i] += w.swap;
          else if (atomic_shadow[side][i] == w.compare) atomic_shadow[side][i] = w.swap;
        end

        // Sends and Writes as in the other traffic tests
        default: begin
          src = alloc_data(side, len, $urandom % 64);
          data = random_bytes(len);
          load(side, src, data);
          w.len = len;
          w.laddr = data_va(side, src);
          if (w.opcode == `BSR_WQE_WRITE || w.opcode == `BSR_WQE_WRITE_IMM) begin
            dst = alloc_data(other, len, $urandom % 64);
            w.raddr = data_va(other, dst);
            w.rkey = mr_key[other];
            watch_region(other, dst - 16, dst + len + 16, key);
          end
          if (w.opcode != `BSR_WQE_WRITE) begin
            rq_wqe_t rw;
            longint unsigned buffer;
            int unsigned buffer_len;
            rw = '{default: '0};
            rw.wr_id = {8'hD0, 8'(other), 16'(i), 32'(wr_seq)};
            wr_seq++;
            buffer_len = w.opcode == `BSR_WQE_WRITE_IMM ? 0 : len + $urandom % 64;
            buffer = alloc_data(other, buffer_len, $urandom % 64);
            rw.laddr = data_va(other, buffer);
            rw.lkey = mr_key[other];
            rw.len = buffer_len;
            recv_list[other][rqpn].push_back(rw);
            if (buffer_len != 0)
              watch_region(other, buffer - 16, buffer + buffer_len + 16, $sformatf("%0d/%0h", other, rw.wr_id));
          end
        end
      endcase
      send_list[side][sqpn].push_back(w);
    end
  endfunction

  // Give each requester QP its own ORD and tell both engines' checkers
  task automatic mix_ords(input int unsigned nqp);
    for (int unsigned i = 0; i < nqp; i++) begin
      for (int side = 0; side < 2; side++) begin
        int unsigned qpn;
        int unsigned ord;
        qpn = qpn_of(side, i);
        ord = MIX_ORDS[$urandom % 4];
        qp_cfg[side][qpn].max_ord = ord;
        model.qps[side][qpn].cfg.max_ord = ord;
        `ON_HOST(side, create_qp(qp_cfg[side][qpn]));
        if (side == 0)
          u_a.u_dut.u_ord_check.watch_qp(qpn, qpn_of(1, i), ord, pmtu_bytes(qp_cfg[side][qpn].pmtu_code));
        else
          u_b.u_dut.u_ord_check.watch_qp(qpn, qpn_of(0, i), ord, pmtu_bytes(qp_cfg[side][qpn].pmtu_code));
      end
    end
  endtask

  // Decode the capture with tshark and match it with the model's packet log, read responses included
  task automatic mix_capture();
    check_capture(1);
  endtask

  task automatic test_b2b_mix();
    traffic_t t;
    t = traffic_default();
    t.nqp = 8;
    t.msgs = 12;
    t.min_len = 0;
    t.max_len = 5000;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_1024;
    t.psn_near_wrap = 1;
    t.ipv6_mix = 1;
    t.signal_pct = 60;
    run_mix(t);
  endtask

  // Many connections and messages, every PMTU, on the seed of the row
  task automatic test_soak_b2b();
    traffic_t t;
    t = traffic_default();
    t.nqp = 64;
    t.msgs = 200;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.psn_near_wrap = 1;
    t.ipv6_mix = 1;
    t.signal_pct = 60;
    void'($value$plusargs("qps=%d", t.nqp));
    void'($value$plusargs("msgs=%d", t.msgs));
    short_lengths = 1;
    run_mix(t);
  endtask

  task automatic run_mix(input traffic_t t);
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned seed = 1;
    int unsigned sends[2];
    int unsigned ops[2][7];
    string names[7] = '{"Send", "Send with Immediate", "Write", "Write with Immediate", "Read",
                        "Compare-and-Swap", "Fetch-and-Add"};
    void'($value$plusargs("link_seed=%d", seed));
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(10000, 10000, 5000, 0);
    u_link.b2a.set_rates(10000, 10000, 5000, 0);
    note($sformatf("%0d connections, %0d messages each way on each, link seed %0d", t.nqp, t.msgs, seed));

    // Connections near the PSN wrap, each with its own ORD
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++)
      connect(i, t, rand_range(t.pmtu_lo, t.pmtu_hi), 24'hFFFFFF - ($urandom % 16), 24'hFFFFFF - ($urandom % 16));
    mix_ords(t.nqp);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      mix_messages(0, i, t);
      mix_messages(1, i, t);
    end
    for (int side = 0; side < 2; side++) begin
      sq_wqe_t side_sends[int unsigned][$];
      rq_wqe_t side_recvs[int unsigned][$];
      side_sends = send_list[side];
      side_recvs = recv_list[side];
      sends[side] = 0;
      foreach (side_recvs[qpn]) sends[side] += side_recvs[qpn].size();
      foreach (side_sends[qpn, k]) ops[side][side_sends[qpn][k].opcode]++;
      for (int op = 0; op < 7; op++) note($sformatf("side %0d posts %0d %s", side, ops[side][op], names[op]));
    end
    count_cq_writes(0, RECV_CQN);
    count_cq_writes(1, RECV_CQN);

    // Traffic, completions and memory
    post_all(1);
    drain(4000);
    check_memory();
    note_link();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    check_recovery(stat);
    check_cqe_slots(0, RECV_CQN, sends[0]);
    check_cqe_slots(1, RECV_CQN, sends[1]);
    if (u_link.a2b.dropped + u_link.b2a.dropped == 0) fail("the link dropped nothing");
    note($sformatf("ORD checkers: %0d and %0d new Reads and Atomics, %0d and %0d violations",
                   u_a.u_dut.u_ord_check.new_requests, u_b.u_dut.u_ord_check.new_requests,
                   u_a.u_dut.u_ord_check.violations, u_b.u_dut.u_ord_check.violations));
    if (u_a.u_dut.u_ord_check.violations + u_b.u_dut.u_ord_check.violations != 0)
      fail("Reads and Atomics outstanding beyond ORD");
    mix_capture();
  endtask
