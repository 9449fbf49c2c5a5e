// SRQ limit event

  localparam int unsigned LIMIT_SRQN = 9;
  localparam int unsigned LIMIT_SRQ_LOG = 6;
  localparam int unsigned LIMIT_WQE_LEN = 1500;
  localparam int unsigned LIMIT_VECTOR = 3;
  localparam longint unsigned LIMIT_MSIX_ADDR = 64'h0000_0000_3FF0_0040;
  localparam bit [31:0] LIMIT_MSIX_DATA = 32'h5A17_0003;

  typedef struct {
    bit [7:0]  kind;
    bit [23:0] source;
  } limit_event_t;

  // Connections of each SRQ, and QPs moved to ERR
  int unsigned     limit_conns[int unsigned][$];
  int unsigned     limit_next_conn[int unsigned];
  bit              limit_dead[int unsigned];

  // Expected SRQ state
  int unsigned     limit_left[int unsigned];
  int unsigned     limit_value[int unsigned];
  int unsigned     limit_index[bit [63:0]];
  longint unsigned limit_serial;

  // Expected EQ 0 state of side b
  longint unsigned limit_eq_base;
  int unsigned     limit_eq_log;
  int unsigned     limit_eq_cons;
  int unsigned     limit_eq_prod;
  int unsigned     limit_eq_hw_cons;
  bit              limit_eq_valid;
  bit              limit_eq_error;
  bit              limit_eq_msix;
  bit              limit_eq_armed;

  // Expected events and MSI-X writes since the last check
  limit_event_t    limit_want[$];
  int unsigned     limit_msix_want;
  int unsigned     limit_log_mark;
  bit [31:0]       limit_stat_eqe;
  bit [31:0]       limit_stat_msix;

  function automatic traffic_t limit_traffic();
    traffic_t t;
    t = traffic_default();
    t.msgs = 64;
    t.min_len = 0;
    t.max_len = LIMIT_WQE_LEN;
    t.ops = 4'b0011;
    t.both_dirs = 0;
    t.ipv6_mix = 1;
    t.signal_pct = 50;
    return t;
  endfunction

  // Connect per_srq QPs to each SRQ
  task automatic limit_connect(input int unsigned srqns[$], input int unsigned per_srq);
    traffic_t t;
    int unsigned n = 0;
    t = limit_traffic();
    srq_side[1] = 1;
    foreach (srqns[s]) begin
      srq_number = srqns[s];
      limit_next_conn[srqns[s]] = 0;
      for (int unsigned k = 0; k < per_srq; k++) begin
        connect(n, t, rand_range(`BSR_PMTU_256, `BSR_PMTU_1024), $urandom, $urandom);
        limit_conns[srqns[s]].push_back(n);
        n++;
      end
    end
    srq_side[1] = 0;
    load_contexts(0, n);
    load_contexts(1, n);
    note($sformatf("%0d QPs on %0d SRQs", n, srqns.size()));
  endtask

  // Write EQ 0 of side b
  task automatic limit_add_eq(input int unsigned log_entries, input bit valid, input bit msix);
    bit [255:0] e;
    limit_eq_base = u_b.u_host.alloc_ring(`BSR_EQE_BYTES << log_entries);
    limit_eq_log = log_entries;
    limit_eq_cons = 0;
    limit_eq_prod = 0;
    limit_eq_hw_cons = 0;
    limit_eq_valid = valid;
    limit_eq_error = 0;
    limit_eq_msix = msix;
    limit_eq_armed = 0;
    u_b.u_host.zero(limit_eq_base, `BSR_EQE_BYTES << log_entries);
    u_b.u_host.u_mem.count_writes(limit_eq_base, limit_eq_base + (`BSR_EQE_BYTES << log_entries));
    e = '0;
    e[`BSR_EQE_T_BASE] = limit_eq_base;
    e[`BSR_EQE_T_LOG] = log_entries;
    e[`BSR_EQE_T_VEC] = LIMIT_VECTOR;
    e[`BSR_EQE_T_VALID] = valid;
    e[`BSR_EQE_T_MSIX_EN] = msix;
    u_b.u_host.table_write(`BSR_TBL_EQ, 0, e);
    note($sformatf("EQ 0 of side b: %0d entries at %h, valid %0d, MSI-X %0d", 1 << log_entries, limit_eq_base,
                   valid, msix));
  endtask

  // Unmask the vector with its address and data
  task automatic limit_add_vector();
    bit [15:0] reg_base;
    reg_base = `BSR_REG_MSIX_BASE + 16 * LIMIT_VECTOR;
    u_b.u_host.reg_write(reg_base, LIMIT_MSIX_ADDR[31:0]);
    u_b.u_host.reg_write(reg_base + 4, LIMIT_MSIX_ADDR[63:32]);
    u_b.u_host.reg_write(reg_base + 8, LIMIT_MSIX_DATA);
    u_b.u_host.reg_write(reg_base + 12, 32'h0);
  endtask

  // Return the polled EQEs and arm EQ 0
  task automatic limit_arm_eq();
    u_b.u_host.reg_write(`BSR_REG_DB_EQ, {limit_eq_cons[15:0], `BSR_DB_ARM_NEXT, 8'd0, 6'd0});
    limit_eq_hw_cons = limit_eq_cons;
    limit_eq_armed = 1;
  endtask

  // Write the SRQ entry, which restarts both of its indices at 0
  task automatic limit_write_srq(input int unsigned srqn, input int unsigned limit);
    bit [255:0] e;
    if (!u_b.u_host.srq_rings.exists(srqn)) u_b.u_host.add_srq(srqn, LIMIT_SRQ_LOG, 24'd1);
    e = '0;
    e[`BSR_SRQE_T_BASE] = u_b.u_host.srq_rings[srqn].base;
    e[`BSR_SRQE_T_LOG] = u_b.u_host.srq_rings[srqn].log;
    e[`BSR_SRQE_T_PD] = 24'd1;
    e[`BSR_SRQE_T_LIMIT] = limit;
    e[`BSR_SRQE_T_VALID] = 1'b1;
    u_b.u_host.table_write(`BSR_TBL_SRQ, srqn, e);
    u_b.u_host.srq_rings[srqn].cons = 0;
    limit_left[srqn] = 0;
    limit_value[srqn] = limit;
    note($sformatf("SRQ %0d written with limit %0d", srqn, limit));
  endtask

  // Post WQEs to an SRQ and ring its doorbell
  task automatic limit_post(input int unsigned srqn, input int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      rq_wqe_t w;
      longint unsigned buffer;
      region_t r;
      buffer = alloc_data(1, LIMIT_WQE_LEN, $urandom % 64);
      w = '{wr_id: 64'h5300_0000_0000 + (longint'(srqn) << 24) + limit_serial, laddr: data_va(1, buffer),
            lkey: mr_key[1], len: LIMIT_WQE_LEN};
      limit_serial++;
      limit_index[w.wr_id] = u_b.u_host.srq_rings[srqn].cons;
      u_b.u_host.post_srq(srqn, w);
      model.post_srq(1, srqn, w);
      r = '{side: 1, lo: buffer - 16, hi: buffer + LIMIT_WQE_LEN + 16};
      watched.push_back(r);
      cqe_regions[$sformatf("1/%0h", w.wr_id)].push_back(r);
    end
    u_b.u_host.ring_srq(srqn);
    limit_left[srqn] += count;
    note($sformatf("SRQ %0d: %0d WQEs posted, %0d left, limit %0d", srqn, count, limit_left[srqn], limit_value[srqn]));
  endtask

  // Predict an event under the EQ rules
  function automatic void limit_event(bit [7:0] kind, bit [23:0] source);
    if (!limit_eq_valid || limit_eq_error) begin
      note($sformatf("event type %0d source %0h must be dropped, EQ 0 not valid or in error", kind, source));
      return;
    end
    if (limit_eq_prod - limit_eq_hw_cons == (1 << limit_eq_log)) begin
      note($sformatf("event type %0d source %0h finds EQ 0 full, which must enter error", kind, source));
      limit_eq_error = 1;
      return;
    end
    limit_eq_prod++;
    limit_want.push_back('{kind: kind, source: source});
    if (limit_eq_msix && limit_eq_armed) begin
      limit_eq_armed = 0;
      limit_msix_want++;
    end
  endfunction

  // Count one bind from its receive completion
  function automatic void limit_bind(cqe_t c);
    int unsigned srqn;
    if (!qp_cfg[1].exists(c.qpn) || !qp_cfg[1][c.qpn].srq || c.opcode < `BSR_CQE_OP_RECV) return;
    srqn = qp_cfg[1][c.qpn].srqn;
    if (limit_index.exists(c.wr_id) && c.wqe_idx != 16'(limit_index[c.wr_id]))
      fail($sformatf("QP %0h: SRQ %0d WQE %h completed with WQE_IDX %0d, posted at index %0d", c.qpn, srqn, c.wr_id,
                     c.wqe_idx, limit_index[c.wr_id]));
    if (limit_left[srqn] == 0) begin
      fail($sformatf("QP %0h bound a WQE of SRQ %0d with none left", c.qpn, srqn));
      return;
    end
    limit_left[srqn]--;
    if (limit_value[srqn] != 0 && limit_left[srqn] < limit_value[srqn]) begin
      note($sformatf("SRQ %0d: bind leaves %0d, below limit %0d", srqn, limit_left[srqn], limit_value[srqn]));
      limit_value[srqn] = 0;
      limit_event(`BSR_EQE_SRQ_LIMIT, srqn);
    end
  endfunction

  // Take every new CQE of both sides
  task automatic limit_poll();
    for (int side = 0; side < 2; side++) begin
      int unsigned cqns[$];
      cqns = cq_list[side];
      foreach (cqns[k]) begin
        cqe_t c;
        int unsigned n = 0;
        while (poll_cq(side, cqns[k], c)) begin
          if (side == 1) limit_bind(c);
          take_completion(side, c);
          n++;
        end
        if (n != 0) `ON_HOST(side, ring_cq(cqns[k]));
      end
    end
  endtask

  // Poll until the model has every completion, then let late events land
  task automatic limit_drain(input string step, input int unsigned settle = 3000);
    longint unsigned deadline;
    deadline = cycle + 200000;
    while (model.pending_cqes() != 0 && errors < 20 && cycle < deadline) begin
      repeat (64) @(posedge clk);
      limit_poll();
    end
    if (model.pending_cqes() != 0) begin
      fail($sformatf("%s: %0d completions missing", step, model.pending_cqes()));
      report_hang();
    end
    repeat (settle) @(posedge clk);
    limit_poll();
  endtask

  // Pick connections of one SRQ in turn
  function automatic void limit_pick(int unsigned srqn, int unsigned count, ref int unsigned conns[$]);
    int unsigned n;
    n = limit_conns[srqn].size();
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned i;
      do begin
        i = limit_conns[srqn][limit_next_conn[srqn] % n];
        limit_next_conn[srqn]++;
      end while (limit_dead.exists(qpn_of(1, i)));
      conns.push_back(i);
    end
  endfunction

  // Send once on each listed connection
  task automatic limit_sends(input int unsigned conns[$]);
    traffic_t one;
    one = limit_traffic();
    one.msgs = 1;
    send_list[0].delete();
    foreach (conns[k]) make_messages(0, conns[k], one);
    recv_list[1].delete();
    post_sends_quiet(0);
    model.acknowledge_everything();
    ring_sends(0);
  endtask

  // Compare EQ 0, MSI-X writes and counters with the prediction
  task automatic limit_expect(input string step);
    limit_event_t got[$];
    limit_event_t want[$];
    bit [7:0] kind;
    bit [23:0] source;
    bit [31:0] eqe;
    bit [31:0] msix;
    int unsigned msix_writes = 0;

    while (limit_poll_eq(kind, source)) begin
      note($sformatf("%s: EQE %0d type %0d source %0h", step, limit_eq_cons - 1, kind, source));
      got.push_back('{kind: kind, source: source});
    end
    want = limit_want;
    foreach (got[g]) begin
      int found[$];
      found = want.find_first_index with (item.kind == got[g].kind && item.source == got[g].source);
      if (found.size() == 0)
        fail($sformatf("%s: unexpected EQE type %0d source %0h", step, got[g].kind, got[g].source));
      else want.delete(found[0]);
    end
    foreach (want[w]) fail($sformatf("%s: no EQE type %0d source %0h", step, want[w].kind, want[w].source));

    for (int unsigned k = limit_log_mark; k < u_b.u_host.u_mem.write_log.size(); k++)
      if (u_b.u_host.u_mem.write_log[k].addr < LIMIT_MSIX_ADDR + 4
          && u_b.u_host.u_mem.write_log[k].addr + u_b.u_host.u_mem.write_log[k].len > LIMIT_MSIX_ADDR)
        msix_writes++;
    limit_log_mark = u_b.u_host.u_mem.write_log.size();
    if (msix_writes != limit_msix_want)
      fail($sformatf("%s: %0d MSI-X writes, expected %0d", step, msix_writes, limit_msix_want));
    if (msix_writes != 0 && u_b.u_host.u_mem.read32(LIMIT_MSIX_ADDR) != LIMIT_MSIX_DATA)
      fail($sformatf("%s: MSI-X address holds %h, expected %h", step, u_b.u_host.u_mem.read32(LIMIT_MSIX_ADDR),
                     LIMIT_MSIX_DATA));

    read_stat(1, `BSR_STAT_EQE, eqe);
    read_stat(1, `BSR_STAT_MSIX, msix);
    if (eqe - limit_stat_eqe != limit_want.size())
      fail($sformatf("%s: EQE counter moved by %0d, expected %0d", step, eqe - limit_stat_eqe, limit_want.size()));
    if (msix - limit_stat_msix != limit_msix_want)
      fail($sformatf("%s: MSIX counter moved by %0d, expected %0d", step, msix - limit_stat_msix, limit_msix_want));
    note($sformatf("%s: %0d events and %0d MSI-X writes, as expected", step, got.size(), msix_writes));
    limit_stat_eqe = eqe;
    limit_stat_msix = msix;
    limit_want = {};
    limit_msix_want = 0;
  endtask

  // Take the next EQE if its owner bit says it is new
  function automatic bit limit_poll_eq(output bit [7:0] kind, output bit [23:0] source);
    bit [127:0] e;
    longint unsigned addr;
    addr = limit_eq_base + longint'(limit_eq_cons % (1 << limit_eq_log)) * `BSR_EQE_BYTES;
    for (int i = 0; i < `BSR_EQE_BYTES; i++) e[8 * i +: 8] = u_b.u_host.u_mem.read_byte(addr + i);
    kind = e[`BSR_EQE_TYPE];
    source = e[`BSR_EQE_SOURCE];
    if (e[`BSR_EQE_OWNER] != !limit_eq_cons[limit_eq_log]) return 0;
    limit_eq_cons++;
    return 1;
  endfunction

  // Send into one SRQ and check
  task automatic limit_step(input string step, input int unsigned srqn, input int unsigned count);
    int unsigned conns[$];
    limit_pick(srqn, count, conns);
    note($sformatf("%s: %0d Sends into SRQ %0d", step, count, srqn));
    limit_sends(conns);
    limit_drain(step);
    limit_expect(step);
  endtask

  // Check that each EQ slot below count was written once
  function automatic void limit_check_slots(int unsigned count);
    int unsigned bad = 0;
    for (int unsigned slot = 0; slot < (1 << limit_eq_log); slot++) begin
      longint unsigned addr;
      int unsigned seen;
      addr = limit_eq_base + slot * `BSR_EQE_BYTES;
      seen = u_b.u_host.u_mem.write_count.exists(addr) ? u_b.u_host.u_mem.write_count[addr] : 0;
      if (seen != (slot < count ? 1 : 0)) begin
        fail($sformatf("EQ 0 slot %0d written %0d times, expected %0d", slot, seen, slot < count ? 1 : 0));
        bad++;
      end
    end
    note($sformatf("EQ 0: %0d slots each written once, %0d slots wrong", count, bad));
  endfunction

  task automatic limit_finish();
    check_memory();
    note_stats("at the end");
    if (model.srq_consumed(1, LIMIT_SRQN) == 0) fail($sformatf("SRQ %0d gave out no WQE", LIMIT_SRQN));
  endtask

  // One SRQ from arming to event, then the doorbell, rearm and zero-limit rules
  task automatic test_srq_limit();
    setup_side(0);
    setup_side(1);
    limit_add_eq(4, 1, 1);
    limit_add_vector();
    limit_connect('{LIMIT_SRQN, LIMIT_SRQN + 1}, 4);
    limit_write_srq(LIMIT_SRQN, 8);
    limit_write_srq(LIMIT_SRQN + 1, 0);
    limit_post(LIMIT_SRQN, 12);
    limit_post(LIMIT_SRQN + 1, 4);
    repeat (2000) @(posedge clk);
    limit_expect("table writes and doorbells");

    // Four binds leave 8, the fifth leaves 7
    limit_arm_eq();
    limit_step("binds 1 to 4, limit 8", LIMIT_SRQN, 4);
    limit_step("bind 5, 7 left", LIMIT_SRQN, 1);

    // A doorbell lifts the count but does not rearm
    limit_arm_eq();
    limit_post(LIMIT_SRQN, 6);
    limit_step("6 binds after the doorbell, disarmed", LIMIT_SRQN, 6);

    // A zero limit never fires
    limit_step("SRQ with limit 0 emptied", LIMIT_SRQN + 1, 4);

    // Rewriting the entry rearms it and restarts its indices at 0
    limit_write_srq(LIMIT_SRQN, 4);
    limit_post(LIMIT_SRQN, 6);
    limit_step("rearmed at 4, 2 binds", LIMIT_SRQN, 2);
    limit_step("rearmed at 4, third bind", LIMIT_SRQN, 1);

    // A limit above the WQEs posted fires at the first bind, not at the table write
    limit_arm_eq();
    limit_write_srq(LIMIT_SRQN, 10);
    limit_post(LIMIT_SRQN, 4);
    repeat (2000) @(posedge clk);
    limit_expect("rearmed at 10 with 4 posted");
    limit_step("first bind under limit 10", LIMIT_SRQN, 1);
    limit_step("more binds, disarmed", LIMIT_SRQN, 2);

    limit_check_slots(limit_eq_prod);
    limit_finish();
    check_capture();
  endtask

  // Four SRQs cross their limits in one burst of Sends from 16 QPs
  task automatic test_srq_limit_burst();
    int unsigned srqns[$];
    int unsigned conns[$];
    srqns = '{LIMIT_SRQN, LIMIT_SRQN + 1, LIMIT_SRQN + 2, LIMIT_SRQN + 3};
    setup_side(0);
    setup_side(1);
    limit_add_eq(4, 1, 0);
    limit_connect(srqns, 4);
    foreach (srqns[s]) begin
      limit_write_srq(srqns[s], 16 + s);
      limit_post(srqns[s], 24);
    end

    // Each SRQ crosses half way through its 16 Sends, so every crossing has later binds
    foreach (srqns[s]) limit_pick(srqns[s], 16, conns);
    note($sformatf("%0d Sends into %0d SRQs at once", conns.size(), srqns.size()));
    limit_sends(conns);
    limit_drain("burst");
    limit_expect("burst");
    foreach (srqns[s])
      if (model.srq_consumed(1, srqns[s]) != 16)
        fail($sformatf("SRQ %0d: %0d WQEs consumed for 16 Sends", srqns[s], model.srq_consumed(1, srqns[s])));
    limit_check_slots(limit_eq_prod);
    limit_finish();
    check_capture();
  endtask

  // The event meets EQ 0 not valid, then full, then in error
  task automatic test_srq_limit_eq();
    int unsigned srqns[$];
    srqns = '{LIMIT_SRQN, LIMIT_SRQN + 1, LIMIT_SRQN + 2, LIMIT_SRQN + 3};
    setup_side(0);
    setup_side(1);
    limit_add_eq(1, 0, 0);
    limit_connect(srqns, 2);
    foreach (srqns[s]) begin
      limit_write_srq(srqns[s], 4);
      limit_post(srqns[s], 6);
    end

    // Dropped while EQ 0 is not valid, and the SRQ stays disarmed after EQ 0 is written
    limit_step("EQ 0 not valid", LIMIT_SRQN, 3);
    limit_add_eq(1, 1, 0);
    limit_step("EQ 0 valid, SRQ disarmed", LIMIT_SRQN, 1);

    // Two events fill the two entries, and the third puts EQ 0 in error
    limit_step("first entry", LIMIT_SRQN + 1, 3);
    limit_step("second entry", LIMIT_SRQN + 2, 3);
    limit_step("EQ 0 full", LIMIT_SRQN + 3, 3);
    limit_check_slots(2);

    // In error everything is dropped, also after the consumer index moves
    limit_arm_eq();
    limit_write_srq(LIMIT_SRQN, 2);
    limit_post(LIMIT_SRQN, 3);
    limit_step("EQ 0 in error", LIMIT_SRQN, 2);
    limit_check_slots(2);

    // A new EQ 0 leaves error, and the SRQ that met it full is still disarmed
    limit_add_eq(2, 1, 0);
    limit_step("new EQ 0, SRQ disarmed", LIMIT_SRQN + 3, 2);
    limit_write_srq(LIMIT_SRQN + 3, 3);
    limit_post(LIMIT_SRQN + 3, 4);
    limit_step("SRQ rewritten", LIMIT_SRQN + 3, 2);
    limit_check_slots(1);
    limit_finish();
    check_capture();
  endtask

  // Find the EQE writes since a mark in the write log
  function automatic void limit_eqe_writes(int unsigned mark, ref longint unsigned cycles[$]);
    longint unsigned size;
    size = `BSR_EQE_BYTES << limit_eq_log;
    for (int unsigned k = mark; k < u_b.u_host.u_mem.write_log.size(); k++) begin
      longint unsigned addr;
      addr = u_b.u_host.u_mem.write_log[k].addr;
      if (addr >= limit_eq_base && addr < limit_eq_base + size) cycles.push_back(u_b.u_host.u_mem.write_log[k].cycle);
    end
  endfunction

  // Firmware moves an idle QP of the SRQ to ERR around the Send that crosses the limit
  task automatic test_srq_limit_flush();
    int unsigned offsets[$] = '{0, 400, 800, 1000, 1200, 1400, 1600, 2000};
    setup_side(0);
    setup_side(1);
    limit_add_eq(5, 1, 0);
    limit_connect('{LIMIT_SRQN}, offsets.size() + 1);
    foreach (offsets[r]) begin
      int unsigned idle_qpn;
      int unsigned busy;
      int unsigned mark;
      longint unsigned cycles[$];
      bit error;
      string step;

      // The first connection sends, a later one is moved to ERR
      busy = limit_conns[LIMIT_SRQN][0];
      idle_qpn = qpn_of(1, limit_conns[LIMIT_SRQN][r + 1]);
      limit_dead[idle_qpn] = 1;
      limit_write_srq(LIMIT_SRQN, 4);
      limit_post(LIMIT_SRQN, 6);
      step = $sformatf("round %0d, 2 binds", r);
      limit_sends('{busy, busy});
      limit_drain(step);
      limit_expect(step);

      // Start ERROR a set number of cycles after the doorbell of the crossing Send
      step = $sformatf("round %0d, ERROR on QP %0h %0d cycles after the Send doorbell", r, idle_qpn, offsets[r]);
      mark = u_b.u_host.u_mem.write_log.size();
      fork
        limit_sends('{busy});
        begin
          repeat (offsets[r]) @(posedge clk);
          u_b.u_host.command(idle_qpn, `BSR_CMD_ERROR, 0, error);
        end
      join
      limit_event(`BSR_EQE_SRQ_LAST_WQE, idle_qpn);
      limit_drain(step);
      limit_eqe_writes(mark, cycles);
      if (cycles.size() == 2) note($sformatf("%s: EQE writes at cycles %0d and %0d", step, cycles[0], cycles[1]));
      limit_expect(step);
    end
    limit_finish();
    check_capture();
  endtask

  // Duplicated and dropped Sends must bind once, so the count reaches the limit exactly
  task automatic test_srq_limit_lossy();
    int unsigned seed = 1;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    void'($value$plusargs("link_seed=%d", seed));
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(10000, 150000, 5000, 0);
    u_link.b2a.set_rates(10000, 150000, 5000, 0);
    setup_side(0);
    setup_side(1);
    limit_add_eq(4, 1, 0);
    limit_connect('{LIMIT_SRQN}, 4);
    limit_write_srq(LIMIT_SRQN, 16);
    limit_post(LIMIT_SRQN, 40);
    limit_step("24 binds leave the limit", LIMIT_SRQN, 24);
    limit_step("the next 8 binds", LIMIT_SRQN, 8);
    limit_finish();
    note_link();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    check_recovery(stat);
    if (model.srq_consumed(1, LIMIT_SRQN) != 32)
      fail($sformatf("SRQ %0d: %0d WQEs consumed for 32 Sends", LIMIT_SRQN, model.srq_consumed(1, LIMIT_SRQN)));
    if (stat[1][`BSR_STAT_RX_DUP] == 0) fail("side b saw no duplicate request");
    check_capture(1);
  endtask

  // Sends into an empty SRQ draw RNR NAKs and bind nothing, so only the later binds count
  task automatic test_srq_limit_rnr();
    bit [31:0] rnr;
    int unsigned conns[$];
    int unsigned waited = 0;
    setup_side(0);
    setup_side(1);
    limit_add_eq(4, 1, 0);
    limit_connect('{LIMIT_SRQN}, 2);
    limit_write_srq(LIMIT_SRQN, 4);
    limit_pick(LIMIT_SRQN, 2, conns);
    note("2 Sends into SRQ 9 with limit 4 and no WQE posted");
    limit_sends(conns);
    do begin
      repeat (500) @(posedge clk);
      waited += 500;
      read_stat(1, `BSR_STAT_RNR_TX, rnr);
    end while (rnr < 2 && waited < 100000);
    note($sformatf("%0d RNR NAKs after %0d cycles", rnr, waited));
    if (rnr < 2) fail("fewer than two RNR NAKs while the SRQ was empty");
    limit_expect("RNR NAKs only");

    // The first bind leaves 2 of 3, below the limit
    limit_post(LIMIT_SRQN, 3);
    limit_drain("WQEs posted after the RNR NAKs");
    limit_expect("WQEs posted after the RNR NAKs");
    limit_step("last WQE bound, disarmed", LIMIT_SRQN, 1);
    limit_finish();
    check_capture(1);
  endtask
