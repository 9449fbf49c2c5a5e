// Reads and Atomics of many QPs against the responder

  // Frames seen at the engine's MAC ports
  bit              ird_monitor;
  bytes_t          ird_tx_bytes;
  bytes_t          ird_rx_bytes;
  int unsigned     ird_freed[int unsigned];
  longint unsigned ird_arrival[int unsigned][bit [23:0]];
  bit [23:0]       ird_unacked[int unsigned][$];
  longint unsigned ird_ack_gap;
  int unsigned     ird_ack_gap_qpn;
  int unsigned     ird_acks_timed;
  longint unsigned ird_response_at[int unsigned][bit [23:0]];

  always @(posedge clk) begin
    if (ird_monitor && !rst) begin
      if (u_dut.tx_tvalid && u_dut.tx_tready) begin
        for (int i = 0; i < DATA_W / 8; i++) if (u_dut.tx_tkeep[i]) ird_tx_bytes.push_back(u_dut.tx_tdata[8 * i +: 8]);
        if (u_dut.tx_tlast) begin
          ird_tx_frame(ird_tx_bytes);
          ird_tx_bytes.delete();
        end
      end
      if (u_dut.rx_tvalid && u_dut.rx_tready) begin
        for (int i = 0; i < DATA_W / 8; i++) if (u_dut.rx_tkeep[i]) ird_rx_bytes.push_back(u_dut.rx_tdata[8 * i +: 8]);
        if (u_dut.rx_tlast) begin
          ird_rx_frame(ird_rx_bytes);
          ird_rx_bytes.delete();
        end
      end
    end
  end

  // A response that ends a Read or an Atomic frees its place against the IRD as it leaves the engine
  function automatic void ird_tx_frame(bytes_t data);
    roce_hdr_t h;
    bytes_t payload;
    string reason;
    int unsigned qpn;
    if (!parse_roce(data, h, payload, reason) || !rd_engine_qpn.exists(h.dqpn)) return;
    qpn = rd_engine_qpn[h.dqpn];
    if (h.opcode inside {OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY, OP_ATOMIC_ACKNOWLEDGE}) begin
      int unsigned active;
      active = model.resp_active(0, qpn);
      model.resp_retire(0, qpn, h.psn);
      ird_freed[qpn] += active - model.resp_active(0, qpn);
    end
    if (h.opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_ONLY, OP_ATOMIC_ACKNOWLEDGE} &&
        !ird_response_at[qpn].exists(h.psn))
      ird_response_at[qpn][h.psn] = cycle;

    // ACK time against the arrival of every request it covers
    if (h.opcode == OP_ACKNOWLEDGE && h.syndrome[7:5] == `BSR_SYN_ACK && ird_unacked.exists(qpn)) begin
      while (ird_unacked[qpn].size() != 0 && psn_le(ird_unacked[qpn][0], h.psn)) begin
        bit [23:0] psn;
        psn = ird_unacked[qpn].pop_front();
        if (ird_arrival[qpn].exists(psn)) begin
          longint unsigned gap;
          gap = cycle - ird_arrival[qpn][psn];
          ird_acks_timed++;
          if (gap > ird_ack_gap) begin
            ird_ack_gap = gap;
            ird_ack_gap_qpn = qpn;
          end
        end
      end
    end
  endfunction

  function automatic void ird_rx_frame(bytes_t data);
    roce_hdr_t h;
    bytes_t payload;
    string reason;
    if (!parse_roce(data, h, payload, reason) || !ird_unacked.exists(h.dqpn)) return;
    if (!ird_arrival[h.dqpn].exists(h.psn)) ird_arrival[h.dqpn][h.psn] = cycle;
  endfunction

  // Decode the capture with tshark and match the engine's frames with the model's packet log
  task automatic ird_capture(input bit recovery = 0);
    string labels[2] = '{"dut>peer", "peer>dut"};
    int rc;
    capture_checked = 1;
    if (!model.write_log({pcap_file, ".model.csv"}, labels)) fail("cannot write the model log");
    if (!model.write_ack_table({pcap_file, ".acks.csv"}, labels)) fail("cannot write the ACK table");
    note($sformatf("checking %0d captured frames with tshark", pcap_sink.count));
    pcap_sink.close();
    rc = $system($sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --csv %s.csv",
                           pcap_file, pcap_sink.count, pcap_file));
    if (rc != 0) fail($sformatf("pcap_check.py exited %0d", rc));
    rc = $system($sformatf("python3 dv/top/check_capture.py %s.csv %s.model.csv %s.acks.csv --direction 'dut>peer'%s",
                           pcap_file, pcap_file, pcap_file, recovery ? " --allow-recovery" : ""));
    if (rc != 0) fail($sformatf("check_capture.py exited %0d", rc));
  endtask

  // Requests of the peer that a test script keeps in flight
  function automatic int unsigned ird_in_flight(int unsigned qpn, int unsigned issued);
    return issued - (ird_freed.exists(qpn) ? ird_freed[qpn] : 0);
  endfunction

  // Read or Atomic number k of a QP: three Reads of assorted lengths, then a Fetch-and-Add
  function automatic void ird_issue(int unsigned qpn, int unsigned k, bit [63:0] src, bit [63:0] target);
    int unsigned lengths[6] = '{8, 64, 700, 1024, 2500, 4096};
    bytes_t original;
    if (k % 4 == 3) original = rd_atomic(qpn, OP_FETCH_ADD, target, 64'(k + 1));
    else rd_read(qpn, src + 64 * ((qpn + k) % 256), lengths[(qpn + k) % 6]);
  endfunction

  // A Write or a Send of a QP whose ACKs are timed
  function automatic void ird_message(int unsigned qpn, int unsigned k, bit [63:0] dst);
    ird_unacked[qpn].push_back(rd_next_psn[qpn]);
    if (k % 2 == 0) rd_write(qpn, dst + 1024 * k, 1024);
    else rd_send(qpn, 200);
  endfunction

  // Take every frame the engine sends until the script is done and the responses owed have come
  task automatic ird_collect(input string step, ref bit script_done, input int unsigned limit = 100000);
    bsr_tb_frame f;
    forever begin
      u_link.a2b.take(f, script_done && rd_want.size() == 0 ? 3000 : limit);
      if (f == null) break;
      rd_check_frame(f);
      if (errors > 20) break;
    end
    if (rd_want.size() != 0)
      fail($sformatf("%s: %0d responses missing, the first %s", step, rd_want.size(), rd_want_text(rd_want[0])));
    foreach (rd_ack_due[qpn]) begin
      if (!rd_acked.exists(qpn) || !psn_le(rd_ack_due[qpn], rd_last_ack[qpn]))
        fail($sformatf("%s: QP %0h has no ACK for PSN %h", step, qpn, rd_ack_due[qpn]));
    end
    rd_want.delete();
    note($sformatf("%s: %0d frames checked, %0d ACKs", step, rd_frames, rd_acks));
  endtask

  // 64 QPs keep 16 Reads and Atomics each against the responder while 64 others send Writes and Sends
  task automatic test_rd_ird_many();
    localparam int unsigned NQP = 64;
    localparam int unsigned RD_QP = 16'h0400;
    localparam int unsigned WR_QP = 16'h0500;
    int unsigned per_qp = 32;
    int unsigned messages = 16;
    bit [63:0] src;
    bit [63:0] target[NQP];
    bit [63:0] dst[NQP];
    int unsigned issued[NQP];
    bit script_done;
    stat_vec_t stat;
    bit error;
    longint unsigned started;

    void'($value$plusargs("per_qp=%d", per_qp));
    void'($value$plusargs("messages=%d", messages));
    setup(12);
    for (int q = 0; q < NQP; q++) rd_open_qp(RD_QP + q, `BSR_PMTU_1024);
    for (int q = 0; q < NQP; q++) begin
      rd_open_qp(WR_QP + q, `BSR_PMTU_1024, 4'b1110, 16, 5);
      rd_post_recv(WR_QP + q, messages / 2 + 1, 256);
      u_dut.u_host.ring_rq(WR_QP + q);
      dst[q] = u_dut.u_host.data_va(u_dut.u_host.alloc_data(1024 * messages, 0));
      ird_unacked[WR_QP + q] = {};
    end
    src = rd_buffer(32768, 0);
    foreach (target[q]) target[q] = rd_target(64'h1000 * q);
    for (int q = 0; q < 2 * NQP; q++) u_dut.u_host.command((q < NQP ? RD_QP : WR_QP - NQP) + q, `BSR_CMD_LOAD, 0, error);
    repeat (3000) @(posedge clk);
    ird_monitor = 1;
    started = cycle;
    note($sformatf("%0d QPs with %0d Reads and Atomics each, 16 in flight, and %0d QPs with %0d Writes and Sends",
                   NQP, per_qp, NQP, messages));

    // Keep every Read QP at 16 in flight, and feed the Write QPs one message at a time
    script_done = 0;
    fork
      begin
        int unsigned sent_messages = 0;
        foreach (issued[q]) issued[q] = 0;
        while (!script_done && errors < 20) begin
          bit more = 0;
          for (int q = 0; q < NQP; q++) begin
            while (issued[q] < per_qp && ird_in_flight(RD_QP + q, issued[q]) < 16) begin
              ird_issue(RD_QP + q, issued[q], src, target[q]);
              issued[q]++;
            end
            if (issued[q] < per_qp) more = 1;
          end
          if (sent_messages < NQP * messages) begin
            ird_message(WR_QP + sent_messages % NQP, sent_messages / NQP, dst[sent_messages % NQP]);
            sent_messages++;
            more = 1;
          end
          script_done = !more;
          repeat (16) @(posedge clk);
        end
        note($sformatf("script done after %0d cycles", cycle - started));
      end
      ird_collect("Reads, Atomics, Writes and Sends", script_done);
    join
    expect_completions("receive completions", 1000);
    ird_monitor = 0;

    rd_stats(stat);
    note($sformatf("largest gap from a Write or Send to its ACK: %0d cycles (QP %0h), %0d ACKed requests timed, limit %0d",
                   ird_ack_gap, ird_ack_gap_qpn, ird_acks_timed, 2 * u_dut.u_host.u_mem.write_latency));
    if (ird_ack_gap > 2 * u_dut.u_host.u_mem.write_latency)
      fail($sformatf("an ACK left %0d cycles after its request, above two host write latencies", ird_ack_gap));
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0)
      fail($sformatf("%0d frames dropped for lack of room", stat[`BSR_STAT_RX_NO_ROOM]));
    if (stat[`BSR_STAT_NAK_ERR_TX] != 0 || stat[`BSR_STAT_QP_ERR] != 0) fail("a QP was refused or moved to ERR");
    rd_check_memory();
    ird_capture();
  endtask

  // Long Reads on a few QPs, 8-byte Reads on others one at a time
  task automatic test_rd_long_short();
    localparam int unsigned NLONG = 4;
    localparam int unsigned NSHORT = 8;
    localparam int unsigned LONG_QP = 16'h0600;
    localparam int unsigned SHORT_QP = 16'h0700;
    int unsigned long_bytes = 1 << 20;
    int unsigned short_reads = 24;
    bit [63:0] src;
    bit [63:0] short_src;
    bit script_done;
    longint unsigned latency_sum;
    longint unsigned latency_max;
    int unsigned latency_count;
    longint unsigned long_done;
    longint unsigned wire_cycles;
    stat_vec_t stat;
    bit error;

    void'($value$plusargs("long_bytes=%d", long_bytes));
    setup();
    for (int q = 0; q < NLONG; q++) rd_open_qp(LONG_QP + q, `BSR_PMTU_4096);
    for (int q = 0; q < NSHORT; q++) rd_open_qp(SHORT_QP + q, `BSR_PMTU_1024);
    src = rd_buffer(long_bytes, 0);
    short_src = rd_buffer(4096, 0);
    for (int q = 0; q < NLONG; q++) u_dut.u_host.command(LONG_QP + q, `BSR_CMD_LOAD, 0, error);
    for (int q = 0; q < NSHORT; q++) u_dut.u_host.command(SHORT_QP + q, `BSR_CMD_LOAD, 0, error);
    repeat (3000) @(posedge clk);
    ird_monitor = 1;
    u_dut.shape_gbps = LINE_GBPS;

    // Start the long Reads, then the short ones one after another on each QP
    for (int q = 0; q < NLONG; q++) rd_read(LONG_QP + q, src, long_bytes);
    note($sformatf("%0d Reads of %0d bytes started", NLONG, long_bytes));
    repeat (2000) @(posedge clk);
    latency_sum = 0;
    latency_max = 0;
    latency_count = 0;
    script_done = 0;
    fork
      begin
        bit [23:0] psn[NSHORT];
        longint unsigned sent_at[NSHORT];
        int unsigned done[NSHORT];
        int unsigned finished;
        foreach (done[q]) begin
          done[q] = 0;
          psn[q] = rd_next_psn[SHORT_QP + q];
          sent_at[q] = cycle;
          rd_read(SHORT_QP + q, short_src + 8 * q, 8);
        end
        finished = 0;
        while (finished < NSHORT && errors < 20) begin
          @(posedge clk);
          for (int q = 0; q < NSHORT; q++) begin
            longint unsigned latency;
            if (done[q] == short_reads || !ird_response_at[SHORT_QP + q].exists(psn[q])) continue;
            latency = ird_response_at[SHORT_QP + q][psn[q]] - sent_at[q];
            latency_sum += latency;
            latency_count++;
            if (latency > latency_max) latency_max = latency;
            done[q]++;
            if (done[q] == short_reads) begin
              finished++;
              continue;
            end
            psn[q] = rd_next_psn[SHORT_QP + q];
            sent_at[q] = cycle;
            rd_read(SHORT_QP + q, short_src + 8 * ((q + done[q]) % 512), 8);
          end
        end
        script_done = 1;
        note($sformatf("%0d short Reads answered after %0d cycles", latency_count, cycle));
      end
      ird_collect("long and short Reads", script_done, 200000);
    join
    ird_monitor = 0;
    long_done = 0;
    for (int q = 0; q < NLONG; q++) begin
      longint unsigned times[bit [23:0]];
      times = ird_response_at[LONG_QP + q];
      foreach (times[p]) if (times[p] > long_done) long_done = times[p];
    end

    // One long Read takes this long on the wire at the line rate
    wire_cycles = longint'(long_bytes) * 8 * 480 / (LINE_GBPS * 1000);
    rd_stats(stat);
    note($sformatf("short Read response latency: mean %0d, largest %0d cycles over %0d Reads; one long Read is %0d cycles on the wire",
                   latency_count == 0 ? 0 : latency_sum / latency_count, latency_max, latency_count, wire_cycles));
    if (latency_count != NSHORT * short_reads) fail($sformatf("%0d short Reads answered", latency_count));
    if (latency_max >= wire_cycles) fail("a short Read waited as long as a whole long Read takes on the wire");
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0) fail($sformatf("%0d frames dropped for lack of room", stat[`BSR_STAT_RX_NO_ROOM]));
    rd_check_memory();
    ird_capture();
  endtask

  // Go-back-N replays over many QPs: a partial re-read after the responder advanced,
  // a duplicate Atomic, a whole duplicate Read and a duplicate Send
  task automatic test_rd_dup_gbn();
    localparam int unsigned NQP = 16;
    localparam int unsigned QP_BASE = 16'h0680;
    int unsigned pmtu = 256;
    bit [63:0] src;
    bit [63:0] target[NQP];
    bit [23:0] first[NQP];
    bit [23:0] atomic_psn[NQP];
    bit [23:0] second[NQP];
    bit [23:0] send_psn[NQP];
    bit script_done;
    bytes_t original;

    setup();
    for (int q = 0; q < NQP; q++) begin
      rd_open_qp(QP_BASE + q, `BSR_PMTU_256);
      rd_post_recv(QP_BASE + q, 2, 256);
      u_dut.u_host.ring_rq(QP_BASE + q);
      target[q] = rd_target(64'h10_0000 * q);
    end
    src = rd_buffer(4096, 1);
    ird_monitor = 1;

    // First pass on every QP
    for (int q = 0; q < NQP; q++) begin
      first[q] = rd_next_psn[QP_BASE + q];
      rd_read(QP_BASE + q, src + 16 * q, 1000);
      atomic_psn[q] = rd_next_psn[QP_BASE + q];
      original = rd_atomic(QP_BASE + q, OP_FETCH_ADD, target[q], 64'h11 + q);
      second[q] = rd_next_psn[QP_BASE + q];
      rd_read(QP_BASE + q, src + 2000 + 16 * q, 600);
      send_psn[q] = rd_next_psn[QP_BASE + q];
      rd_send(QP_BASE + q, 100);
    end
    note($sformatf("%0d QPs: Read of 4 packets, Fetch-and-Add, Read of 3 packets and a Send", NQP));
    script_done = 1;
    ird_collect("first pass", script_done);
    expect_completions("Sends", 500);

    // The peer goes back to the third packet of the first Read and sends everything again
    for (int q = 0; q < NQP; q++) begin
      roce_hdr_t h;
      if (!rd_duplicate_read(QP_BASE + q, first[q] + 24'd2, src + 16 * q + 2 * pmtu, 1000 - 2 * pmtu))
        fail($sformatf("QP %0h: the model has no entry for the partial re-read", QP_BASE + q));
      if (!rd_duplicate_atomic(QP_BASE + q, atomic_psn[q], OP_FETCH_ADD, target[q], 64'h11 + q))
        fail($sformatf("QP %0h: the model has no entry for the duplicate Atomic", QP_BASE + q));
      if (!rd_duplicate_read(QP_BASE + q, second[q], src + 2000 + 16 * q, 600))
        fail($sformatf("QP %0h: the model has no entry for the duplicate Read", QP_BASE + q));
      h = rd_header(QP_BASE + q, OP_SEND_ONLY, send_psn[q]);
      u_link.b2a.inject(build_roce(h, random_bytes(100)));
    end
    note("every QP replays from the third packet of its first Read");
    ird_collect("replay", script_done);
    expect_completions("after the replay", 2000);
    ird_monitor = 0;
    rd_check_memory();
    ird_capture();
  endtask

  // Random host write latency of 200 to 1,000 cycles while it is set
  bit loop_random_b;

  always @(posedge clk) if (loop_random_b) u_dut.u_host.u_mem.write_latency <= $urandom_range(200, 1000);

  // Half the QPs race Fetch-and-Adds on one address, the others each use their own
  task automatic test_loop_atomic();
    localparam int unsigned NQP = 32;
    localparam int unsigned QP_BASE = 16'h0780;
    int unsigned shared_each = 4;
    int unsigned own_each = 16;
    bit [63:0] shared;
    bit [63:0] shared_init;
    bit [63:0] own[NQP];
    bit [63:0] adds[int unsigned][bit [23:0]];
    bit [63:0] originals[bit [63:0]];
    int unsigned issued[NQP];
    int unsigned answered[NQP];
    int unsigned total_shared;
    int unsigned total_own;
    int unsigned seen_shared;
    int unsigned seen_own;
    longint unsigned started;
    longint unsigned own_done;
    longint unsigned shared_done;
    bit script_done;
    bit error;
    stat_vec_t stat;

    void'($value$plusargs("shared_each=%d", shared_each));
    void'($value$plusargs("own_each=%d", own_each));
    watchdog_limit = 40000;
    setup();
    for (int q = 0; q < NQP; q++) rd_open_qp(QP_BASE + q, `BSR_PMTU_1024);
    shared_init = 64'h0000_0100_0000_0000;
    shared = rd_target(shared_init);
    for (int q = NQP / 2; q < NQP; q++) own[q] = rd_target(64'h1_0000 * q);
    for (int q = 0; q < NQP; q++) u_dut.u_host.command(QP_BASE + q, `BSR_CMD_LOAD, 0, error);
    repeat (3000) @(posedge clk);
    total_shared = NQP / 2 * shared_each;
    total_own = NQP / 2 * own_each;
    note($sformatf("%0d QPs with %0d Fetch-and-Adds each on one address, %0d QPs with %0d each on their own",
                   NQP / 2, shared_each, NQP / 2, own_each));
    loop_random_b = 1;
    ird_monitor = 1;
    started = cycle;
    own_done = 0;
    shared_done = 0;
    seen_shared = 0;
    seen_own = 0;
    foreach (issued[q]) issued[q] = 0;
    foreach (answered[q]) answered[q] = 0;
    script_done = 0;

    fork
      // Keep up to 16 in flight on every QP
      begin
        bit more;
        do begin
          more = 0;
          for (int q = 0; q < NQP; q++) begin
            int unsigned each;
            each = q < NQP / 2 ? shared_each : own_each;
            while (issued[q] < each && ird_in_flight(QP_BASE + q, issued[q]) < 16) begin
              bytes_t original;
              bit [63:0] add;
              add = 64'h1_0000 * (q + 1) + issued[q] + 1;
              adds[QP_BASE + q][rd_next_psn[QP_BASE + q]] = add;
              original = rd_atomic(QP_BASE + q, OP_FETCH_ADD, q < NQP / 2 ? shared : own[q], add);
              issued[q]++;
            end
            if (issued[q] < each) more = 1;
          end
          repeat (8) @(posedge clk);
        end while (more && errors < 20);
        script_done = 1;
      end

      // The racing QPs may see any serial order, so each original is recorded and chained afterwards
      begin
        bsr_tb_frame f;
        forever begin
          roce_hdr_t h;
          bytes_t payload;
          string reason;
          u_link.a2b.take(f, script_done && rd_want.size() == 0 ? 3000 : 100000);
          if (f == null) break;
          if (parse_roce(f.data, h, payload, reason) && h.opcode == OP_ATOMIC_ACKNOWLEDGE &&
              rd_engine_qpn.exists(h.dqpn)) begin
            int unsigned qpn;
            int q;
            qpn = rd_engine_qpn[h.dqpn];
            q = qpn - QP_BASE;
            if (q < NQP / 2) begin
              foreach (rd_want[i]) begin
                if (rd_want[i].qpn != qpn) continue;
                rd_want[i].has_alt = 1;
                rd_want[i].alt = model.bytes_of(h.orig_data);
                break;
              end
              if (originals.exists(h.orig_data)) fail($sformatf("two Atomics read the shared value %h", h.orig_data));
              else if (adds[qpn].exists(h.psn)) originals[h.orig_data] = adds[qpn][h.psn];
              seen_shared++;
              if (seen_shared == total_shared) shared_done = cycle;
            end else begin
              seen_own++;
              if (seen_own == total_own) own_done = cycle;
            end
          end
          rd_check_frame(f);
          if (errors > 20) break;
        end
        if (rd_want.size() != 0)
          fail($sformatf("%0d responses missing, the first %s", rd_want.size(), rd_want_text(rd_want[0])));
        rd_want.delete();
      end
    join
    loop_random_b = 0;
    ird_monitor = 0;
    u_dut.u_host.u_mem.set_latency(480, 480);

    // The racing originals must chain from the initial value, one execution each
    begin
      bit [63:0] value;
      value = shared_init;
      for (int k = 0; k < total_shared; k++) begin
        if (!originals.exists(value)) begin
          fail($sformatf("no Atomic read the shared value %h after %0d of %0d in the chain", value, k, total_shared));
          break;
        end
        value += originals[value];
      end
      note($sformatf("shared address: %0d originals chain from %h to %h", originals.size(), shared_init, value));
    end

    rd_stats(stat);
    if (own_done > started)
      note($sformatf("own addresses: %0d Atomics answered after %0d cycles, %0.2f per 1,000 cycles", seen_own,
                     own_done - started, 1000.0 * seen_own / (own_done - started)));
    else note($sformatf("own addresses: %0d of %0d Atomics answered", seen_own, total_own));
    if (shared_done > started)
      note($sformatf("shared address: %0d Atomics answered after %0d cycles, %0.2f per 1,000 cycles", seen_shared,
                     shared_done - started, 1000.0 * seen_shared / (shared_done - started)));
    else note($sformatf("shared address: %0d of %0d Atomics answered", seen_shared, total_shared));
    if (seen_own != total_own || seen_shared != total_shared) fail("Atomics unanswered");
    else if (own_done > shared_done) fail("the Atomics on their own addresses finished after the racing ones");
    rd_check_memory();
    ird_capture();
  endtask
