// Context cache tests

  string test_name;
  int items;
  int qps;
  int cmd_done_seen = 0;
  bit cmd_done_err_seen;

  always @(posedge clk) begin
    if (!rst && m_cmd_done_valid) begin
      cmd_done_seen++;
      cmd_done_err_seen = m_cmd_done_err;
      last_progress = cycle;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // send a firmware command and wait for its done
  task automatic command(logic [`BSR_CMD_W-1:0] op, int qpn, int arg, bit expect_err);
    int done_before;
    done_before = cmd_done_seen;
    @(posedge clk);
    s_cmd_valid <= 1'b1;
    s_cmd_op <= op;
    s_cmd_qpn <= qpn[15:0];
    s_cmd_arg <= arg;
    do @(posedge clk); while (!s_cmd_ready);
    s_cmd_valid <= 1'b0;
    if ((op == `BSR_CMD_MODIFY || op == `BSR_CMD_ERROR) && !expect_err) begin
      after_qperr[qpn] = 0;
      after_rq_flush[qpn] = 0;
      after_stop[qpn] = 0;
      if ((op == `BSR_CMD_ERROR || arg[2:0] == `BSR_QPS_ERR) && state_of(qpn) != `BSR_QPS_ERR) expect_err_items(qpn);
      if (op == `BSR_CMD_MODIFY && arg[2:0] == `BSR_QPS_RESET && state_of(qpn) != `BSR_QPS_ERR &&
          state_of(qpn) != `BSR_QPS_RESET)
        expect_err_items(qpn);
      old_state[qpn] = state_of(qpn);
      in_transition[qpn] = 1;
      cmd_pending[qpn] = 1;
      ref_state[qpn] = (op == `BSR_CMD_ERROR) ? `BSR_QPS_ERR : arg[2:0];
    end
    while (cmd_done_seen == done_before) @(posedge clk);
    cmd_pending[qpn] = 0;
    if (cmd_done_err_seen != expect_err) fail($sformatf("command %0d on QP %0d done with error %0d", op, qpn, cmd_done_err_seen));
  endtask

  // wait until every item sent has come out and every pin is back
  task automatic drain(string label);
    int guard;
    guard = 0;
    while (net_queue.size() > 0 || local_queue[0].size() > 0 || local_queue[1].size() > 0 ||
           local_queue[2].size() > 0 || local_queue[3].size() > 0 || local_queue[4].size() > 0 ||
           delivered + drops_seen + declined + lost < sent) begin
      @(posedge clk);
    end
    $display("%s: %0d items, %0d delivered, %0d dropped, %0d GRANTs sent back, %0d lost to reset, %0d fills, %0d writebacks",
             label, sent, delivered, drops_seen, declined, lost, fills, writebacks);
  endtask

  function automatic int pick_qpn(int count);
    return $urandom_range(count - 1) + 2;
  endfunction

  // random items from every source over more QPs than entries
  task automatic random_traffic(int count, int qp_count, bit wide_drops);
    for (int n = 0; n < count; n++) begin
      int qpn;
      int source;
      qpn = pick_qpn(qp_count);
      source = $urandom_range(5);
      if (source == NET_SOURCE) begin
        send_net(qpn, $urandom_range(2) + 1, wide_drops && $urandom_range(40) == 0);
      end else begin
        send_local(source, qpn);
      end
      if ($urandom_range(3) == 0) @(posedge clk);
      while (net_queue.size() > 8 || local_queue[source % 5].size() > 8) @(posedge clk);
    end
  endtask

  task automatic test_random();
    for (int q = 2; q < qps + 2; q++) begin
      if (q % 13 == 5) u_host.set_state(q, `BSR_QPS_RESET);
      if (q % 13 == 6) u_host.set_state(q, `BSR_QPS_INIT);
    end
    u_host.read_error[7] = 1;
    expect_err_fill[7] = 1;
    err_seen[7] = 1;
    random_traffic(items, qps, 1);
    drain("random");
  endtask

  // more cold QPs than wait entries on both ports at once
  task automatic test_cold();
    u_host.read_latency = 300;
    watchdog = 3000;
    for (int round = 0; round < 4; round++) begin
      for (int q = 0; q < 4 * WAITS; q++) begin
        send_net(100 + round * 4 * WAITS + q, 2);
        send_local(3, 100 + round * 4 * WAITS + 2 * WAITS + q);
        send_local(0, 100 + round * 4 * WAITS + q);
      end
      $display("cold: round %0d queued", round);
      drain("cold");
    end
  endtask

  // a failed writeback marks the QPN and its next fill moves it to ERR
  task automatic test_wb_error();
    int victim;
    victim = 9;
    u_host.write_error[victim] = 1;
    for (int n = 0; n < 5; n++) send_local(0, victim);
    drain("wb_error: victim cached");
    command(`BSR_CMD_INVALIDATE, victim, 0, 1);
    $display("wb_error: invalidate done with error");
    for (int n = 0; n < 5; n++) begin
      send_local(0, victim);
      send_net(victim, 2);
    end
    drain("wb_error: refilled");
    if (state_of(victim) != `BSR_QPS_ERR) fail("victim QP is not in ERR after the failed writeback");
    random_traffic(items, qps, 0);
    drain("wb_error: traffic");
  endtask

  // items of one QP from both ports replay in arrival order
  task automatic test_order();
    int want[$];
    order_qpn = 11;
    u_host.read_latency = 400;
    send_local(0, order_qpn);
    for (int n = 0; n < 24; n++) begin
      int key;
      if (n % 2 == 0) begin
        key = key_of(NET_SOURCE, 2, order_qpn);
        want.push_back(NET_SOURCE * 1000000 + (gen_next.exists(key) ? gen_next[key] : 0));
        send_net(order_qpn, 2);
      end else begin
        key = key_of(3, 2, order_qpn);
        want.push_back(3 * 1000000 + (gen_next.exists(key) ? gen_next[key] : 0));
        send_local(3, order_qpn);
      end
      wait_cycles(8);
    end
    drain("order");
    if (order_log.size() != want.size()) fail("order: wrong number of items for the QP");
    foreach (want[i]) begin
      if (order_log[i] != want[i]) fail($sformatf("order: item %0d is %0d, expected %0d", i, order_log[i], want[i]));
    end
    $display("order: %0d items of QP %0d came out in arrival order", want.size(), order_qpn);
  endtask

  // a miss into a set whose ways are all pinned waits for a pin to drop
  task automatic test_pinned();
    int done_before;
    hold_set_valid = 1;
    hold_set = 1;
    for (int w = 0; w < WAYS; w++) send_local(0, 1 + w * SETS);
    drain("pinned: set full");
    done_before = delivered;
    send_local(0, 1 + WAYS * SETS);
    wait_cycles(600);
    if (delivered != done_before) fail("pinned: a miss went through while every way was pinned");
    $display("pinned: miss held for 600 cycles, releasing pins");
    hold_set_valid = 0;
    drain("pinned: released");
  endtask

  // commands racing items of the same QPs
  task automatic test_commands();
    fork
      random_traffic(items, qps, 0);
      begin
        for (int n = 0; n < 40; n++) begin
          int qpn;
          int pick;
          qpn = pick_qpn(qps);
          pick = $urandom_range(3);
          case (pick)
            0: command(`BSR_CMD_LOAD, qpn, 0, 0);
            1: command(`BSR_CMD_MODIFY, qpn, (state_of(qpn) == `BSR_QPS_RTS) ? `BSR_QPS_SQD : `BSR_QPS_RTS, 0);
            2: command(`BSR_CMD_INVALIDATE, qpn, 0, 0);
            default: if (n % 10 == 9) command(`BSR_CMD_ERROR, qpn, 0, 0);
          endcase
          wait_cycles($urandom_range(20));
        end
        command(`BSR_CMD_MODIFY, 2, 7, 1);
        command(`BSR_CMD_NOP, 2, 0, 1);
        $display("commands: 42 commands done");
      end
    join
    drain("commands");
  endtask

  // Check how many error items have come out
  task automatic expect_err_total(string label, int want);
    drain(label);
    wait_cycles(40);
    if (err_items_seen != want) fail($sformatf("%s: %0d error items, expected %0d", label, err_items_seen, want));
  endtask

  // a move into ERR sends QPERR and RQ_FLUSH once, in order with the QP's items
  task automatic test_qperr();
    int qpn;
    int drops_before;
    qpn = 21;

    // Move a cached QP to ERR while its items flow
    for (int n = 0; n < 6; n++) begin
      send_local(3, qpn);
      send_local(1, qpn);
      send_net(qpn, 2);
    end
    fork
      command(`BSR_CMD_ERROR, qpn, 0, 0);
      for (int n = 0; n < 12; n++) begin
        send_local(3, qpn);
        send_local(1, qpn);
        send_net(qpn, n % 2 + 1);
        wait_cycles(1);
      end
    join
    expect_err_total("qperr: cached QP to ERR", 2);

    // Drop and count every packet of a QP in ERR
    drops_before = drops_seen;
    for (int n = 0; n < 8; n++) send_net(qpn, n % 3 + 1);
    drain("qperr: packets in ERR");
    if (drops_seen - drops_before != 8) fail($sformatf("qperr: %0d of 8 packets in ERR dropped", drops_seen - drops_before));

    // Send nothing for a QP that is already in ERR
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_ERR, 0);
    command(`BSR_CMD_ERROR, qpn, 0, 0);
    expect_err_total("qperr: commands on a QP in ERR", 2);

    // Leave ERR and enter it again with MODIFY
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RTS, 0);
    for (int n = 0; n < 4; n++) send_net(qpn, 2);
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_ERR, 0);
    expect_err_total("qperr: MODIFY to ERR", 4);

    // Replay the command after a miss, with items parked behind it
    u_host.read_latency = 400;
    fork
      command(`BSR_CMD_ERROR, 40, 0, 0);
      begin
        send_local(3, 40);
        send_local(1, 40);
        send_net(40, 2);
      end
    join
    for (int n = 0; n < 4; n++) begin
      send_local(3, 41);
      send_local(0, 41);
    end
    wait_cycles(20);
    command(`BSR_CMD_ERROR, 41, 0, 0);
    for (int n = 0; n < 4; n++) begin
      send_local(3, 41);
      send_local(1, 41);
    end
    expect_err_total("qperr: uncached QPs to ERR", 8);
    u_host.read_latency = 40;

    // Owners that take items slowly, with commands racing traffic
    owner_ready_percent = 30;
    fork
      random_traffic(items, 64, 0);
      begin
        for (int n = 0; n < 30; n++) begin
          int target;
          target = pick_qpn(64);
          if (n % 3 == 2) command(`BSR_CMD_MODIFY, target, `BSR_QPS_RTS, 0);
          else if (n % 3 == 1) command(`BSR_CMD_MODIFY, target, `BSR_QPS_ERR, 0);
          else command(`BSR_CMD_ERROR, target, 0, 0);
          wait_cycles($urandom_range(30));
        end
      end
    join
    drain("qperr: traffic with commands");
    owner_ready_percent = 85;
    $display("qperr: %0d error items checked", err_items_seen);
  endtask

  // Check that the STOP of a command came out soon after its done
  task automatic expect_stop_after_done(string label, int qpn);
    wait_cycles(8);
    if (!expect_stop.exists(qpn) || expect_stop[qpn] != 0) fail($sformatf("%s: no STOP 8 cycles after the done", label));
    $display("%s: STOP of QP %0d checked", label, qpn);
  endtask

  // every move to ERR that can have running work sends STOP to the transmitter
  task automatic test_stop();
    int stops_before;
    int done_before;

    // Stop a cached QP in RTS with ERROR while transmit items flow
    owner_ready_percent = 100;
    for (int n = 0; n < 6; n++) begin
      send_local(0, 23);
      send_local(2, 23);
    end
    fork
      command(`BSR_CMD_ERROR, 23, 0, 0);
      for (int n = 0; n < 8; n++) begin
        send_local(0, 23);
        send_local(2, 23);
        wait_cycles(1);
      end
    join
    expect_stop_after_done("stop: ERROR", 23);

    // Stop cached QPs with MODIFY to ERR and MODIFY to RESET
    for (int n = 0; n < 4; n++) begin
      send_local(2, 24);
      send_local(2, 26);
    end
    drain("stop: QPs cached");
    command(`BSR_CMD_MODIFY, 24, `BSR_QPS_ERR, 0);
    expect_stop_after_done("stop: MODIFY to ERR", 24);
    command(`BSR_CMD_MODIFY, 26, `BSR_QPS_RESET, 0);
    expect_stop_after_done("stop: MODIFY to RESET", 26);

    // Send no STOP for a QP that is already in ERR or RESET
    stops_before = stop_items_seen;
    command(`BSR_CMD_ERROR, 23, 0, 0);
    command(`BSR_CMD_MODIFY, 24, `BSR_QPS_ERR, 0);
    command(`BSR_CMD_MODIFY, 26, `BSR_QPS_RESET, 0);
    drain("stop: commands without a move");
    if (stop_items_seen != stops_before) fail("stop: STOP sent for a QP not leaving a live state");

    // Replay ERROR after a miss, with transmit items parked behind it
    u_host.read_latency = 300;
    fork
      command(`BSR_CMD_ERROR, 96, 0, 0);
      begin
        send_local(0, 96);
        send_local(2, 96);
      end
    join
    u_host.read_latency = 40;
    expect_stop_after_done("stop: replayed ERROR", 96);

    // Send no STOP for a failed fill
    stops_before = stop_items_seen;
    u_host.read_error[97] = 1;
    expect_err_fill[97] = 1;
    err_seen[97] = 1;
    for (int n = 0; n < 4; n++) send_local(2, 97);
    drain("stop: failed fill");
    if (stop_items_seen != stops_before) fail("stop: STOP sent for a failed fill");

    // Hold the command while the transmitter queue is full
    for (int n = 0; n < 4; n++) send_local(2, 98);
    drain("stop: QP 98 cached");
    owner_hold[0] = 1'b1;
    for (int n = 0; n < 6; n++) send_local(2, 98);
    wait_cycles(40);
    if (!owner_valid[0]) fail("stop: transmitter queue empty while held");
    done_before = cmd_done_seen;
    fork
      command(`BSR_CMD_ERROR, 98, 0, 0);
      begin
        wait_cycles(60);
        if (cmd_done_seen != done_before) fail("stop: ERROR done while its STOP had no room");
        if (expect_stop[98] != 1) fail("stop: STOP taken while the transmitter was held");
        owner_hold[0] = 1'b0;
      end
    join
    expect_stop_after_done("stop: ERROR behind a full queue", 98);

    // Race commands against traffic with slow owners
    owner_ready_percent = 30;
    fork
      random_traffic(items, 64, 0);
      begin
        for (int n = 0; n < 30; n++) begin
          int target;
          target = pick_qpn(64);
          case (n % 4)
            0: command(`BSR_CMD_ERROR, target, 0, 0);
            1: command(`BSR_CMD_MODIFY, target, `BSR_QPS_ERR, 0);
            2: command(`BSR_CMD_MODIFY, target, `BSR_QPS_RESET, 0);
            default: command(`BSR_CMD_MODIFY, target, `BSR_QPS_RTS, 0);
          endcase
          wait_cycles($urandom_range(30));
        end
      end
    join
    drain("stop: traffic with commands");
    owner_ready_percent = 85;
    $display("stop: %0d STOP items checked", stop_items_seen);
  endtask

  // a move to RESET from a live state drains the QP as a move to ERR does
  task automatic test_reset_drain();
    int qpn;
    qpn = 25;

    // Drain a cached QP in RTS while its items flow
    for (int n = 0; n < 6; n++) begin
      send_local(3, qpn);
      send_net(qpn, 2);
    end
    fork
      command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RESET, 0);
      for (int n = 0; n < 8; n++) begin
        send_local(3, qpn);
        send_local(1, qpn);
        wait_cycles(1);
      end
    join
    expect_err_total("reset_drain: cached QP from RTS", 2);

    // Send nothing for RESET to RESET, nor for ERR to RESET
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RESET, 0);
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RTS, 0);
    command(`BSR_CMD_ERROR, qpn, 0, 0);
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RESET, 0);
    expect_err_total("reset_drain: RESET after RESET and after ERR", 4);

    // Drain an uncached QP in INIT, with items parked behind the command
    u_host.set_state(44, `BSR_QPS_INIT);
    u_host.read_latency = 300;
    fork
      command(`BSR_CMD_MODIFY, 44, `BSR_QPS_RESET, 0);
      begin
        send_local(3, 44);
        send_local(1, 44);
      end
    join
    u_host.read_latency = 40;
    expect_err_total("reset_drain: uncached QP from INIT", 6);

    random_traffic(items, qps, 0);
    drain("reset_drain: traffic");
    $display("reset_drain: %0d error items checked", err_items_seen);
  endtask

  // a failed fill installs the QP in ERR and sends no QPERR or RQ_FLUSH
  task automatic test_fill_err_flush();
    int read_victim;
    int write_victim;
    read_victim = 33;
    write_victim = 35;

    // Fail the context read under parked items of both lanes
    u_host.read_error[read_victim] = 1;
    expect_err_fill[read_victim] = 1;
    err_seen[read_victim] = 1;
    for (int n = 0; n < 4; n++) begin
      send_local(3, read_victim);
      send_net(read_victim, 2);
    end
    expect_err_total("fill_err_flush: failed read", 0);
    if (state_of(read_victim) != `BSR_QPS_ERR) fail("fill_err_flush: QP not in ERR after the failed read");

    // Fail the writeback, then refill through a LOAD
    u_host.write_error[write_victim] = 1;
    for (int n = 0; n < 3; n++) send_local(0, write_victim);
    drain("fill_err_flush: writeback victim cached");
    command(`BSR_CMD_INVALIDATE, write_victim, 0, 1);
    command(`BSR_CMD_LOAD, write_victim, 0, 1);
    expect_err_total("fill_err_flush: fill after the failed writeback", 0);

    // Send nothing more for the cached QP in ERR
    for (int n = 0; n < 4; n++) begin
      send_local(3, write_victim);
      send_local(1, read_victim);
    end
    command(`BSR_CMD_ERROR, write_victim, 0, 0);
    expect_err_total("fill_err_flush: QPs stay in ERR", 0);

    random_traffic(items, qps, 0);
    drain("fill_err_flush: traffic");
    $display("fill_err_flush: %0d error items checked", err_items_seen);
  endtask

  // Write a context whose QP is in ERR with both flushes already sent
  function automatic void write_flushed_context(int qpn);
    logic [`BSR_CTX_W-1:0] image;
    image = u_host.image_of(qpn);
    image[`BSR_CB_STATE] = `BSR_QPS_ERR;
    image[TX_FLUSHED] = 1'b1;
    image[RX_FLUSHED] = 1'b1;
    u_host.ctx[qpn] = image;
    ref_state[qpn] = `BSR_QPS_ERR;
    mem_state[qpn] = `BSR_QPS_ERR;
  endfunction

  // a fill after a failed writeback or read hands the owners a QP in ERR
  // with no flush sent, whatever the context read says
  task automatic test_wb_stale();
    int write_victim;
    int read_victim;
    int slot;
    write_victim = 41;
    read_victim = 43;

    // Cache a flushed QP in ERR and keep its flushed bits
    write_flushed_context(write_victim);
    for (int n = 0; n < 3; n++) begin
      send_local(0, write_victim);
      send_local(1, write_victim);
    end
    drain("wb_stale: flushed QP cached");
    slot = -1;
    for (int s = 0; s < SLOTS; s++) if (view_valid[s] && view_qpn[s] == write_victim) slot = s;
    if (slot < 0) fail("wb_stale: flushed QP not cached");
    if (!view_image[slot][TX_FLUSHED] || !view_image[slot][RX_FLUSHED])
      fail("wb_stale: fill of a flushed QP cleared a flushed bit");

    // Fail its writeback and fill it again through doorbells of both queues
    u_host.write_error[write_victim] = 1;
    command(`BSR_CMD_INVALIDATE, write_victim, 0, 1);
    for (int n = 0; n < 3; n++) begin
      send_local(0, write_victim);
      send_local(1, write_victim);
      send_net(write_victim, 1);
    end
    expect_err_total("wb_stale: fill after the failed writeback", 0);
    if (state_of(write_victim) != `BSR_QPS_ERR) fail("wb_stale: QP not in ERR after the failed writeback");

    // Fail the read of a flushed context under doorbells of both queues
    write_flushed_context(read_victim);
    u_host.read_error[read_victim] = 1;
    expect_err_fill[read_victim] = 1;
    err_seen[read_victim] = 1;
    for (int n = 0; n < 3; n++) begin
      send_local(0, read_victim);
      send_local(1, read_victim);
      send_net(read_victim, 1);
    end
    expect_err_total("wb_stale: failed read", 0);

    random_traffic(items, qps, 0);
    drain("wb_stale: traffic");
    $display("wb_stale: %0d error items, %0d context events", err_items_seen, events_seen);
  endtask

  // LOAD replaces a copy in RESET that a late packet fetched after INVALIDATE
  task automatic test_load_reset();
    int qpn;
    int drops_before;
    int delivered_before;
    qpn = 50;

    // Take the QP out of service as the recreate sequence does
    for (int n = 0; n < 3; n++) send_local(3, qpn);
    drain("load_reset: QP cached");
    command(`BSR_CMD_ERROR, qpn, 0, 0);
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RESET, 0);
    command(`BSR_CMD_INVALIDATE, qpn, 0, 0);
    expect_err_total("load_reset: QP invalidated in RESET", 2);

    // Fetch the written-back context with a late packet
    drops_before = drops_seen;
    send_net(qpn, 2);
    drain("load_reset: late packet");
    if (drops_seen - drops_before != 1) fail("load_reset: late packet not dropped");

    // Write the new context and load it
    u_host.set_state(qpn, `BSR_QPS_RTS);
    ref_state[qpn] = `BSR_QPS_RTS;
    mem_state[qpn] = `BSR_QPS_RTS;
    expect_discard[qpn] = 1;
    command(`BSR_CMD_LOAD, qpn, 0, 0);
    if (expect_discard[qpn]) fail("load_reset: cached copy in RESET kept by LOAD");

    // Deliver packets of the new QP
    drops_before = drops_seen;
    delivered_before = delivered;
    for (int n = 0; n < 4; n++) send_net(qpn, n % 2 + 1);
    drain("load_reset: packets of the new QP");
    if (drops_seen != drops_before || delivered - delivered_before != 4)
      fail($sformatf("load_reset: %0d of 4 packets delivered", delivered - delivered_before));

    // Leave a LOAD of a live QP a plain hit
    command(`BSR_CMD_LOAD, qpn, 0, 0);
    random_traffic(items, qps, 0);
    drain("load_reset: traffic");
  endtask

  // LOAD while a late packet's context read of the old copy is still out
  task automatic test_load_read();
    int qpn;
    int guard;
    int drops_before;
    int delivered_before;
    int fills_before;
    bit read_out;
    qpn = 50;

    // Take the QP out of service as the recreate sequence does
    for (int n = 0; n < 3; n++) send_local(3, qpn);
    drain("load_read: QP cached");
    command(`BSR_CMD_ERROR, qpn, 0, 0);
    command(`BSR_CMD_MODIFY, qpn, `BSR_QPS_RESET, 0);
    command(`BSR_CMD_INVALIDATE, qpn, 0, 0);
    expect_err_total("load_read: QP invalidated in RESET", 2);

    // Start a slow read of the written-back copy with a late packet
    u_host.read_latency = 400;
    drops_before = drops_seen;
    fills_before = fills;
    send_net(qpn, 2);
    read_out = 0;
    guard = 0;
    while (!read_out) begin
      @(posedge clk);
      foreach (u_host.reads[i]) if (u_host.reads[i].qpn == qpn) read_out = 1;
      guard++;
      if (guard > 2000) fail("load_read: context read of the late packet not seen");
    end
    $display("load_read: late packet read out at cycle %0d", cycle);

    // Write the new context while that read is out, then load it
    u_host.set_state(qpn, `BSR_QPS_RTS);
    fork
      command(`BSR_CMD_LOAD, qpn, 0, 0);
    join_none
    while (fills == fills_before) @(posedge clk);
    $display("load_read: old copy filled at cycle %0d", cycle);
    ref_state[qpn] = `BSR_QPS_RTS;
    mem_state[qpn] = `BSR_QPS_RTS;
    expect_discard[qpn] = 1;
    wait fork;
    u_host.read_latency = 40;
    if (expect_discard[qpn]) fail("load_read: LOAD kept the copy read before the new context");
    if (drops_seen - drops_before != 1) fail("load_read: late packet not dropped");

    // Deliver packets of the new QP
    drops_before = drops_seen;
    delivered_before = delivered;
    for (int n = 0; n < 4; n++) send_net(qpn, n % 2 + 1);
    drain("load_read: packets of the new QP");
    if (drops_seen != drops_before || delivered - delivered_before != 4)
      fail($sformatf("load_read: %0d of 4 packets delivered", delivered - delivered_before));

    random_traffic(items, qps, 0);
    drain("load_read: traffic");
  endtask

  // items park behind an open receive-WQE wait and replay when it closes
  task automatic test_xwait();
    int slot;
    int done_before;
    order_qpn = 13;
    send_local(3, order_qpn);
    drain("xwait: cached");
    slot = -1;
    for (int s = 0; s < SLOTS; s++) if (view_valid[s] && view_qpn[s] == order_qpn) slot = s;
    if (slot < 0) fail("xwait: QP not cached");
    pin_delay_max = 2000;
    send_local(1, order_qpn);
    drain("xwait: pinned by the responder");
    @(posedge clk);
    s_xwait_open_valid <= 1'b1;
    s_xwait_open_qpn <= order_qpn[15:0];
    s_xwait_open_slot <= slot[`BSR_SLOT_W-1:0];
    do @(posedge clk); while (!s_xwait_open_ready);
    s_xwait_open_valid <= 1'b0;
    wait_cycles(4);
    done_before = delivered;
    for (int n = 0; n < 6; n++) begin
      send_net(order_qpn, 2);
      send_local(3, order_qpn);
      send_local(1, order_qpn);
    end
    wait_cycles(40);
    if (delivered != done_before) fail("xwait: an item passed an open receive-WQE wait");
    $display("xwait: 18 items parked, closing the wait");
    @(posedge clk);
    s_xwait_close_valid <= 1'b1;
    s_xwait_close_qpn <= order_qpn[15:0];
    @(posedge clk);
    s_xwait_close_valid <= 1'b0;
    pin_delay_max = 30;
    drain("xwait: replayed");
    random_traffic(items, qps, 0);
    drain("xwait: traffic");
  endtask

  // Drop the owners' view of the cache while rst is high
  function automatic void forget_cache();
    for (int s = 0; s < SLOTS; s++) begin
      view_valid[s] = 0;
      pins_out[s] = 0;
    end
    for (int p = 0; p < 6; p++) pin_queue[p].delete();
    foreach (gen_next[k]) begin
      resync[k] = 1;
      if (!exp_next.exists(k)) exp_next[k] = 0;
    end
    foreach (u_host.ctx[q]) begin
      for (int o = 0; o < OWNERS; o++) delivered_total[o*65536+q] = u_host.ctx[q][SLICE_LO[o]+:32];
    end
  endfunction

  // reset in mid-traffic, then an item in the first cycle after reset
  task automatic test_reset();
    random_traffic(items / 2, qps, 0);
    wait_cycles(20);
    rst <= 1'b1;
    wait_cycles(4);
    lost = sent - delivered - drops_seen - declined - net_queue.size() - local_queue[0].size() - local_queue[1].size() -
        local_queue[2].size() - local_queue[3].size() - local_queue[4].size();
    forget_cache();
    $display("reset: %0d items lost in flight", lost);
    send_net(3, 2);
    @(negedge clk);
    rst = 1'b0;
    random_traffic(items / 2, qps, 0);
    drain("reset");
  endtask

  // a fill of a QP whose writeback is still being written waits for the write numbers
  bit wb_watch_arm = 0;
  int wb_watch_qpn = -1;
  int wb_writes = 0;
  int wb_last_seq = 0;
  longint wb_gather_cycle = 0;
  int wb_fill_reads = 0;
  int wb_fills_checked = 0;
  localparam int WB_WRITES = 255 / (`BSR_DATA_W / 8) - `BSR_CTX_DYN / (`BSR_DATA_W / 8) + 1;

  function automatic int context_qpn(logic [63:0] addr);
    logic [63:0] offset;
    offset = addr - CTX_BASE;
    return int'(offset >> 8);
  endfunction

  always @(posedge clk) begin : wb_fill_monitor
    logic [15:0] done_after;
    if (!rst && wb_watch_arm && wb_watch_qpn < 0 && m_wb_valid && (&s_wb_ready[5:1])) begin
      wb_watch_qpn = view_qpn[m_wb_slot];
      wb_gather_cycle = cycle;
    end
    if (!rst && wb_watch_qpn >= 0) begin
      if (m_wr_req_valid && m_wr_req_ready && context_qpn(m_wr_req_addr) == wb_watch_qpn) begin
        wb_writes++;
        wb_last_seq = wr_next_seq;
      end
      if (m_rd_req_valid && m_rd_req_ready && context_qpn(m_rd_req_addr) == wb_watch_qpn) begin
        done_after = wr_done_seq - wb_last_seq[15:0];
        wb_fill_reads++;
        $display("fill_after_wb: QP %0d read issued %0d cycles after the gather, %0d writes issued, done number %0d, last write %0d",
                 wb_watch_qpn, cycle - wb_gather_cycle, wb_writes, wr_done_seq, wb_last_seq);
        if (wb_writes != WB_WRITES)
          fail($sformatf("fill_after_wb: QP %0d read issued after %0d of %0d writeback writes", wb_watch_qpn,
                         wb_writes, WB_WRITES));
        else if (done_after == 0 || done_after[15])
          fail($sformatf("fill_after_wb: QP %0d read issued at done number %0d before write %0d completed",
                         wb_watch_qpn, wr_done_seq, wb_last_seq));
      end
      if (m_fill_valid && (&s_fill_ready) && m_fill_data[15:0] == wb_watch_qpn) begin
        wb_fills_checked++;
        if (m_fill_data[`BSR_CTX_W-1:`BSR_CTX_DYN*8] != expect_image[wb_watch_qpn][`BSR_CTX_W-1:`BSR_CTX_DYN*8])
          fail($sformatf("fill_after_wb: QP %0d fill differs from its written-back bytes", wb_watch_qpn));
      end
    end
  end

  task automatic test_fill_after_wb();
    int victim;
    // three QPs of set 2 in a two-way set; QP 2 is the least recently used
    send_local(3, 2);
    drain("fill_after_wb: QP 2 cached");
    wait_cycles(80);
    send_local(3, 6);
    drain("fill_after_wb: QP 6 cached");
    wait_cycles(80);

    // slow write completions, then a miss that evicts one of them
    u_host.write_latency = 1500;
    wb_watch_arm = 1;
    send_local(3, 10);
    while (wb_watch_qpn < 0) @(posedge clk);
    victim = wb_watch_qpn;
    $display("fill_after_wb: QP %0d gathered for writeback, sending its items at once", victim);
    send_local(3, victim);
    send_net(victim, 2);
    drain("fill_after_wb: victim refilled");
    if (wb_fill_reads != 1) fail($sformatf("fill_after_wb: %0d context reads of QP %0d", wb_fill_reads, victim));
    if (wb_fills_checked != 1) fail($sformatf("fill_after_wb: %0d fills of QP %0d", wb_fills_checked, victim));
    u_host.write_latency = 30;
    wb_watch_arm = 0;
    wb_watch_qpn = -1;
    random_traffic(items, qps, 0);
    drain("fill_after_wb: traffic");
  endtask

  // two wait entries in a set whose other way is pinned; the second waits for a victim
  function automatic int owned_by_comp(int qpn);
    return delivered_total.exists(2 * 65536 + qpn) ? delivered_total[2*65536+qpn] : 0;
  endfunction

  task automatic reserve_round(int pinned_qpn, int first_qpn, int second_qpn, string label);
    int fills_before;
    int got_first;
    int got_second;
    hold_set_valid = 1;
    hold_set = 3;
    send_local(3, pinned_qpn);
    drain($sformatf("reserve %s: QP %0d pinned", label, pinned_qpn));
    fills_before = fills;

    // both misses in one cycle, the rest spread over both ports
    send_net(first_qpn, 2);
    send_local(3, second_qpn);
    for (int n = 0; n < 3; n++) begin
      wait_cycles(2);
      send_local(3, first_qpn);
      send_net(second_qpn, 2);
    end
    wait_cycles(600);
    got_first = owned_by_comp(first_qpn);
    got_second = owned_by_comp(second_qpn);
    $display("reserve %s: after 600 cycles %0d fills, QP %0d has %0d items, QP %0d has %0d", label,
             fills - fills_before, first_qpn, got_first, second_qpn, got_second);
    if (fills - fills_before != 1) fail($sformatf("reserve %s: %0d fills while only one way was free", label,
                                                  fills - fills_before));
    if (!((got_first == 4 && got_second == 0) || (got_first == 0 && got_second == 4)))
      fail($sformatf("reserve %s: items delivered %0d and %0d, expected 4 and 0", label, got_first, got_second));

    // releasing the pins lets the waiting entry choose a victim
    hold_set_valid = 0;
    drain($sformatf("reserve %s: released", label));
    if (fills - fills_before != 2) fail($sformatf("reserve %s: %0d fills in all", label, fills - fills_before));
    wait_cycles(100);
  endtask

  task automatic test_reserve();
    int cached[$];
    // an empty way first, then a way held by an unpinned QP
    reserve_round(3, 7, 11, "empty way");
    for (int w = 0; w < WAYS; w++) if (view_valid[3 * WAYS + w]) cached.push_back(view_qpn[3 * WAYS + w]);
    if (cached.size() != 2) fail($sformatf("reserve: set 3 holds %0d QPs", cached.size()));
    reserve_round(cached[0], 15, 19, "valid way");
    random_traffic(items, qps, 0);
    drain("reserve: traffic");
  endtask

  // items that arrive on both ports while a fill completes keep arrival order
  int arrival_log[$];
  bit arrival_watch = 0;
  bit order_fill_seen = 0;
  int parked_total = 0;
  int late_arrivals = 0;

  always @(posedge clk) begin : arrival_monitor
    if (!rst && arrival_watch) begin
      if (s_net_valid && s_net_ready && s_net_data[`BSR_PH_QPN] == order_qpn) begin
        arrival_log.push_back(NET_SOURCE * 1000000 + int'(s_net_data[`BSR_PH_PSN]));
        // count arrivals after the fill that find parked items not yet at the owner
        if (order_fill_seen && order_log.size() < parked_total) late_arrivals++;
      end
      if (s_local_valid[3] && s_local_ready[3] && s_local_data[3*`BSR_LI_W+4+:16] == order_qpn)
        arrival_log.push_back(3 * 1000000 + int'(s_local_data[3*`BSR_LI_W+20+:32]));
      if (m_fill_valid && (&s_fill_ready) && m_fill_data[15:0] == order_qpn) order_fill_seen = 1;
    end
  end

  task automatic test_fill_arrival();
    int rounds = 10;
    order_qpn = 17;
    owner_ready_percent = 100;
    u_host.read_latency = 60;
    arrival_watch = 1;
    for (int round = 0; round < rounds; round++) begin
      order_fill_seen = 0;

      // items that park while the context is read
      for (int n = 0; n < 6; n++) begin
        if (n % 2 == 0) send_net(order_qpn, 2);
        else send_local(3, order_qpn);
        wait_cycles(6);
      end
      parked_total += 6;

      // more items on both ports as the fill lands
      while (!order_fill_seen) @(posedge clk);
      wait_cycles(round % 5);
      for (int n = 0; n < 3; n++) send_net(order_qpn, 2);
      while (net_queue.size() > 0) @(posedge clk);
      for (int n = 0; n < 3; n++) send_local(3, order_qpn);
      drain($sformatf("fill_arrival: round %0d", round));
      parked_total += 6;
      command(`BSR_CMD_INVALIDATE, order_qpn, 0, 0);
    end
    arrival_watch = 0;
    if (order_log.size() != arrival_log.size())
      fail($sformatf("fill_arrival: %0d items at the owner, %0d arrived", order_log.size(), arrival_log.size()));
    foreach (arrival_log[i]) begin
      if (order_log[i] != arrival_log[i])
        fail($sformatf("fill_arrival: item %0d at the owner is %0d, arrived %0d", i, order_log[i], arrival_log[i]));
    end
    $display("fill_arrival: %0d items of QP %0d in arrival order over %0d fills, %0d arrived behind parked items",
             arrival_log.size(), order_qpn, rounds, late_arrivals);
    if (late_arrivals == 0) fail("fill_arrival: no item arrived after a fill while parked items were waiting");
  endtask

  // a hit held at stage 3 while a waiting QP's item sits behind it in the lane
  task automatic test_stall_match();
    int hit_qpn;
    int wait_qpn;
    int delivered_before;
    hit_qpn = 13;
    wait_qpn = 18;

    // Cache another QP of the same set first. The hit then sits in a
    // different way from the one the waiting QP will fill.
    send_local(3, hit_qpn + SETS);
    drain("stall_match: first way cached");
    send_local(3, hit_qpn);
    drain("stall_match: hit QP cached");

    // a miss opens a wait entry that stays open while the owners are full
    u_host.read_latency = 400;
    owner_ready_percent = 0;
    wait_cycles(2);
    send_local(3, wait_qpn);
    wait_cycles(20);

    // hits fill the owner queue and stall, items of the waiting QP follow them
    delivered_before = delivered;
    for (int n = 0; n < 16; n++) begin
      send_local(3, hit_qpn);
      send_local(0, wait_qpn);
    end
    wait_cycles(200);
    $display("stall_match: %0d items out while the owners were not ready", delivered - delivered_before);
    owner_ready_percent = 85;
    drain("stall_match: released");
    if (owned_by_comp(hit_qpn) != 17) fail($sformatf("stall_match: QP %0d has %0d items at its owner, expected 17",
                                                     hit_qpn, owned_by_comp(hit_qpn)));
    random_traffic(items, qps, 0);
    drain("stall_match: traffic");
  endtask

  // The same on the network lane, which still stalls on a full owner queue
  task automatic test_stall_match_net();
    int hit_qpn;
    int wait_qpn;
    int delivered_before;
    hit_qpn = 13;
    wait_qpn = 18;
    send_local(3, hit_qpn + SETS);
    drain("stall_match_net: first way cached");
    send_local(3, hit_qpn);
    drain("stall_match_net: hit QP cached");

    // open a wait, then let network hits stall the lane with the waiting QP's ACKs behind them
    u_host.read_latency = 400;
    owner_ready_percent = 0;
    wait_cycles(2);
    send_local(3, wait_qpn);
    wait_cycles(20);
    delivered_before = delivered;
    for (int n = 0; n < 16; n++) begin
      send_net(hit_qpn, 2);
      send_net(wait_qpn, 2);
    end
    wait_cycles(200);
    $display("stall_match_net: %0d items out while the owners were not ready", delivered - delivered_before);
    owner_ready_percent = 85;
    drain("stall_match_net: released");
    if (owned_by_comp(hit_qpn) != 17) fail($sformatf("stall_match_net: QP %0d has %0d items at its owner, expected 17",
                                                     hit_qpn, owned_by_comp(hit_qpn)));
    random_traffic(items, qps, 0);
    drain("stall_match_net: traffic");
  endtask

  // A full owner queue holds only the sources whose items are bound for it
  int owner_waits = 0;

  function automatic int owned_by(int owner, int qpn);
    return delivered_total.exists(owner * 65536 + qpn) ? delivered_total[owner*65536+qpn] : 0;
  endfunction

  task automatic test_owner_wait();
    int comp_qpn;
    int tx_qpn;
    int cold_tx_qpn;
    int cold_comp_qpn;
    comp_qpn = 13;
    tx_qpn = 14;
    cold_tx_qpn = 21;
    cold_comp_qpn = 22;
    send_local(3, comp_qpn);
    send_local(2, tx_qpn);
    drain("owner_wait: QPs cached");

    // hold bsr_req_comp's queue, then offer its items ahead of credits
    owner_ready_percent = 100;
    owner_hold[2] = 1'b1;
    for (int n = 0; n < 24; n++) send_local(3, comp_qpn);
    for (int n = 0; n < 4; n++) send_local(3, cold_comp_qpn);
    wait_cycles(50);
    for (int n = 0; n < 16; n++) begin
      send_local(2, tx_qpn);
      if (n < 4) send_local(2, cold_tx_qpn);
    end
    wait_cycles(2000);
    $display("owner_wait: %0d owner waits, %0d and %0d credits out, %0d timer items out while held",
             owner_waits, owned_by(0, tx_qpn) - 1, owned_by(0, cold_tx_qpn), owned_by(2, comp_qpn) - 1);
    if (owned_by(0, tx_qpn) != 17) fail("owner_wait: credits of a cached QP held behind a full queue");
    if (owned_by(0, cold_tx_qpn) != 4) fail("owner_wait: replayed credits held behind a full queue");
    if (owner_waits == 0) fail("owner_wait: no item went back to its source");

    owner_hold[2] = 1'b0;
    owner_ready_percent = 85;
    drain("owner_wait: released");
    if (owned_by(2, comp_qpn) != 25) fail($sformatf("owner_wait: QP %0d has %0d timer items, expected 25",
                                                    comp_qpn, owned_by(2, comp_qpn)));
    if (owned_by(2, cold_comp_qpn) != 4) fail("owner_wait: replayed timer items missing");
    random_traffic(items, qps, 0);
    drain("owner_wait: traffic");
  endtask

  // every wait entry busy while a further miss arrives on each port
  int full_offers[SOURCES];

  always @(posedge clk) begin : full_monitor
    if (!rst && (&dut.entry_valid)) begin
      if (s_net_valid) full_offers[NET_SOURCE]++;
      for (int p = 0; p < 5; p++) if (s_local_valid[p]) full_offers[p]++;
    end
  end

  task automatic test_waits_full();
    int xwait_qpn;
    int xwait_slot;
    int wait_qpns[$];
    int further[SOURCES];
    int owner_of[SOURCES];
    int delivered_before;
    int declined_before;
    int drops_before;
    int guard;
    xwait_qpn = 13;
    wait_qpns = '{2, 3, 4};
    further = '{7, 8, 10, 11, 12, 6};
    owner_of = '{0, 1, 0, 2, 4, 2};
    if (wait_qpns.size() + XRESERVE != WAITS) fail("waits_full: QP list does not match the wait entries");

    // Cache and pin the QP of the receive-WQE wait
    hold_set_valid = 1;
    hold_set = xwait_qpn % SETS;
    send_local(1, xwait_qpn);
    drain("waits_full: receive-WQE QP cached");
    xwait_slot = -1;
    for (int s = 0; s < SLOTS; s++) if (view_valid[s] && view_qpn[s] == xwait_qpn) xwait_slot = s;
    if (xwait_slot < 0) fail("waits_full: receive-WQE QP not cached");

    // Hold the context reads and open every entry a miss may take
    u_host.read_latency = 1000000;
    foreach (wait_qpns[i]) send_local(3, wait_qpns[i]);
    guard = 0;
    while (u_host.reads.size() < wait_qpns.size()) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) fail($sformatf("waits_full: %0d of %0d context reads out", u_host.reads.size(), wait_qpns.size()));
    end
    $display("waits_full: %0d context reads held", u_host.reads.size());

    // Open the reserved entries with a receive-WQE wait
    @(posedge clk);
    s_xwait_open_valid <= 1'b1;
    s_xwait_open_qpn <= xwait_qpn[15:0];
    s_xwait_open_slot <= xwait_slot[`BSR_SLOT_W-1:0];
    do @(posedge clk); while (!s_xwait_open_ready);
    s_xwait_open_valid <= 1'b0;
    guard = 0;
    while (!(&dut.entry_valid)) begin
      @(posedge clk);
      guard++;
      if (guard > 100) fail("waits_full: wait entries not all busy");
    end
    $display("waits_full: all %0d wait entries busy at cycle %0d", WAITS, cycle);

    // Offer two items of a further missing QP on every port
    delivered_before = delivered;
    declined_before = declined;
    drops_before = drops_seen;
    foreach (full_offers[p]) full_offers[p] = 0;
    for (int n = 0; n < 2; n++) begin
      send_net(further[NET_SOURCE], 2);
      for (int p = 0; p < 5; p++) send_local(p, further[p]);
    end
    wait_cycles(200);
    if (!(&dut.entry_valid)) fail("waits_full: a wait entry closed while the reads were held");
    if (delivered != delivered_before || drops_seen != drops_before)
      fail($sformatf("waits_full: %0d items out while every entry was busy", delivered + drops_seen - delivered_before - drops_before));
    foreach (full_offers[p]) begin
      if (full_offers[p] == 0) fail($sformatf("waits_full: source %0d offered nothing while every entry was busy", p));
    end
    $display("waits_full: cycles offered with every entry busy, net %0d, local %0d %0d %0d %0d %0d",
             full_offers[NET_SOURCE], full_offers[0], full_offers[1], full_offers[2], full_offers[3], full_offers[4]);

    // Release the reads, then the receive-WQE wait and its pin
    u_host.read_latency = 40;
    foreach (u_host.reads[i]) u_host.reads[i].due = 0;
    @(posedge clk);
    s_xwait_close_valid <= 1'b1;
    s_xwait_close_qpn <= xwait_qpn[15:0];
    @(posedge clk);
    s_xwait_close_valid <= 1'b0;
    hold_set_valid = 0;
    drain("waits_full: released");

    // Check that every item of the further QPs reached its owner once
    if (drops_seen != drops_before) fail($sformatf("waits_full: %0d items dropped", drops_seen - drops_before));
    foreach (further[p]) begin
      int got;
      got = owned_by(owner_of[p], further[p]);
      // an SQ port GRANT that would be refused goes back to the scheduler
      if (p == 0) got += declined - declined_before;
      if (got != 2) fail($sformatf("waits_full: QP %0d of source %0d has %0d of 2 items", further[p], p, got));
    end
    foreach (wait_qpns[i]) begin
      if (owned_by(2, wait_qpns[i]) != 1) fail($sformatf("waits_full: QP %0d item missing", wait_qpns[i]));
    end
    $display("waits_full: %0d items of %0d further QPs reached their owners in order", 2 * SOURCES, SOURCES);
  endtask

  // QPs marked by failed writebacks, spread over the mark words
  int marks;

  function automatic int marked_qpn(int k);
    if (QPN_W < 16) return 30 + 5 * k;
    if (k < 5) return 'hF50 + k;
    return ('h1234 + 2503 * k) % 65536;
  endfunction

  function automatic void pick_marked(ref int marked[$], input int count);
    marked.delete();
    for (int k = 0; k < count; k++) marked.push_back(marked_qpn(k));
  endfunction

  // Cache each QP and fail the writeback of its INVALIDATE
  task automatic mark_qps(int marked[$], string label);
    int events_before;
    events_before = events_seen;
    foreach (marked[i]) begin
      send_local(0, marked[i]);
      send_local(3, marked[i]);
      drain($sformatf("%s: QP %0d cached", label, marked[i]));
      u_host.write_error[marked[i]] = 1;
      command(`BSR_CMD_INVALIDATE, marked[i], 0, 1);
      u_host.write_error.delete(marked[i]);
    end
    wait_cycles(100);
    if (events_seen != events_before)
      fail($sformatf("%s: %0d context events before any fill", label, events_seen - events_before));
    $display("%s: %0d QPs marked by failed writebacks, no event yet", label, marked.size());
  endtask

  // Fill each marked QP through items and check that it lands in ERR
  task automatic fill_marked(int marked[$], string label);
    int events_before;
    events_before = events_seen;
    foreach (marked[i]) begin
      send_local(0, marked[i]);
      send_local(3, marked[i]);
      send_net(marked[i], 2);
      if (i % 4 == 3) wait_cycles(300);
    end
    drain($sformatf("%s: marked QPs filled", label));
    wait_cycles(100);
    foreach (marked[i]) begin
      if (state_of(marked[i]) != `BSR_QPS_ERR) fail($sformatf("%s: QP %0d not in ERR after its fill", label, marked[i]));
    end
    if (events_seen - events_before != marked.size())
      fail($sformatf("%s: %0d context events for %0d marked QPs", label, events_seen - events_before, marked.size()));
    $display("%s: %0d marked QPs filled in ERR with one event each", label, marked.size());
  endtask

  // any number of QPs marked at once, each moved to ERR by its own fill
  task automatic test_marks();
    int marked[$];
    pick_marked(marked, marks);
    mark_qps(marked, "marks");
    wait_cycles(2000);
    marked.shuffle();
    fill_marked(marked, "marks");

    // Evict and refill the QPs in ERR with good writebacks
    for (int n = 0; n < 2 * SLOTS; n++) send_local(3, 2 + n);
    drain("marks: QPs in ERR evicted");
    foreach (marked[i]) send_local(3, marked[i]);
    drain("marks: QPs in ERR refilled");
    random_traffic(items, qps, 0);
    drain("marks: traffic");
  endtask

  // failed writebacks of evicted QPs under random traffic, with a new half
  // of the QPs failing in each round
  task automatic test_marks_evict();
    int rounds;
    rounds = 6;
    for (int round = 0; round < rounds; round++) begin
      int failing;
      failing = 0;
      u_host.write_error.delete();
      for (int q = 2; q < qps + 2; q++) begin
        if ($urandom_range(1)) begin
          u_host.write_error[q] = 1;
          failing++;
        end
      end
      $display("marks_evict: round %0d, writebacks of %0d of %0d QPs fail", round, failing, qps);
      random_traffic(items / rounds, qps, 0);
      drain($sformatf("marks_evict: round %0d", round));

      // Let every write of the round be taken before the failing set changes
      wait_cycles(600);
    end
    $display("marks_evict: %0d context events", events_seen);
    if (events_seen < 5) fail($sformatf("marks_evict: only %0d context events", events_seen));
  endtask

  // a marked QP recreated by the firmware sequence comes back live
  task automatic test_mark_recreate();
    int marked[$];
    int delivered_before;
    int drops_before;
    int events_before;
    pick_marked(marked, marks);
    mark_qps(marked, "mark_recreate");
    fill_marked(marked, "mark_recreate");

    // Take each QP through RESET and INVALIDATE, write a new context and load it
    foreach (marked[i]) begin
      command(`BSR_CMD_MODIFY, marked[i], `BSR_QPS_RESET, 0);
      command(`BSR_CMD_INVALIDATE, marked[i], 0, 0);
      u_host.set_state(marked[i], `BSR_QPS_RTS);
      ref_state[marked[i]] = `BSR_QPS_RTS;
      mem_state[marked[i]] = `BSR_QPS_RTS;
      command(`BSR_CMD_LOAD, marked[i], 0, 0);
    end
    expect_err_total("mark_recreate: QPs recreated", 0);

    // Deliver packets of the new QPs, then refill them from host memory
    events_before = events_seen;
    for (int round = 0; round < 2; round++) begin
      delivered_before = delivered;
      drops_before = drops_seen;
      foreach (marked[i]) begin
        send_net(marked[i], 2);
        send_local(3, marked[i]);
      end
      drain($sformatf("mark_recreate: round %0d", round));
      if (drops_seen != drops_before || delivered - delivered_before != 2 * marked.size())
        fail($sformatf("mark_recreate: %0d of %0d items delivered", delivered - delivered_before, 2 * marked.size()));
      foreach (marked[i]) command(`BSR_CMD_INVALIDATE, marked[i], 0, 0);
    end
    if (events_seen != events_before) fail("mark_recreate: context event after the recreate");
    $display("mark_recreate: %0d recreated QPs live over two fills each", marked.size());
    random_traffic(items, qps, 0);
    drain("mark_recreate: traffic");
  endtask

  // Pulse reset with nothing in flight and forget the marks in the scoreboard
  task automatic reset_idle(int marked[$]);
    @(posedge clk);
    rst <= 1'b1;
    wait_cycles(4);
    forget_cache();
    foreach (marked[i]) begin
      expect_err_fill.delete(marked[i]);
      ref_state[marked[i]] = memory_state_of(marked[i]);
    end
    @(negedge clk);
    rst = 1'b0;
  endtask

  // reset clears every mark, so each QP fills from host memory
  task automatic test_mark_reset();
    int marked[$];
    int fills_before;
    pick_marked(marked, marks);
    mark_qps(marked, "mark_reset");
    reset_idle(marked);
    wait_cycles(4000);
    fills_before = fills;
    foreach (marked[i]) begin
      send_local(3, marked[i]);
      send_net(marked[i], 2);
    end
    drain("mark_reset: marked QPs filled after reset");
    foreach (marked[i]) begin
      if (state_of(marked[i]) != `BSR_QPS_RTS) fail($sformatf("mark_reset: QP %0d in state %0d", marked[i], state_of(marked[i])));
    end
    if (events_seen != 0) fail($sformatf("mark_reset: %0d context events", events_seen));
    $display("mark_reset: %0d QPs filled live after reset, %0d fills", marked.size(), fills - fills_before);
    random_traffic(items, qps, 0);
    drain("mark_reset: traffic");
  endtask

  // fills that arrive right after reset wait for the marks to be cleared
  longint reset_end_cycle = 0;
  longint first_read_cycle = -1;

  task automatic test_mark_sweep();
    int marked[$];
    // the last mark word is cleared last
    for (int k = 0; k < marks; k++) marked.push_back((1 << QPN_W) - 1 - 7 * k);
    mark_qps(marked, "mark_sweep");
    reset_idle(marked);
    reset_end_cycle = cycle;
    foreach (marked[i]) begin
      send_local(3, marked[i]);
      send_net(marked[i], 2);
    end
    drain("mark_sweep: QPs offered in the first cycle after reset");
    $display("mark_sweep: first context read %0d cycles after reset", first_read_cycle - reset_end_cycle);
    foreach (marked[i]) begin
      if (state_of(marked[i]) != `BSR_QPS_RTS) fail($sformatf("mark_sweep: QP %0d in state %0d", marked[i], state_of(marked[i])));
    end
    if (events_seen != 0) fail($sformatf("mark_sweep: %0d context events", events_seen));

    // Mark them again after the sweep and fill them in ERR
    mark_qps(marked, "mark_sweep");
    fill_marked(marked, "mark_sweep");
    random_traffic(items, qps, 0);
    drain("mark_sweep: traffic");
  endtask

  initial begin
    s_cmd_valid = 0;
    s_cmd_op = 0;
    s_cmd_qpn = 0;
    s_cmd_arg = 0;
    s_xwait_open_valid = 0;
    s_xwait_open_qpn = 0;
    s_xwait_open_slot = 0;
    s_xwait_close_valid = 0;
    s_xwait_close_qpn = 0;
    s_net_valid = 0;
    s_local_valid = 0;
    s_pin_valid = 0;
    s_fill_ready = 0;
    s_wb_ready = 0;
    for (int s = 0; s < SLOTS; s++) begin
      view_valid[s] = 0;
      pins_out[s] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("items=%d", items)) items = 2000;
    if (!$value$plusargs("qps=%d", qps)) qps = 3 * SLOTS;
    if (!$value$plusargs("marks=%d", marks)) marks = 6;
    $display("tb_qpc: test %s, %0d sets, %0d ways, %0d wait entries, %0d items over %0d QPs",
             test_name, SETS, WAYS, WAITS, items, qps);

    rst = 1'b1;
    wait_cycles(5);
    @(negedge clk);
    rst = 1'b0;

    case (test_name)
      "random": test_random();
      "cold": test_cold();
      "wb_error": test_wb_error();
      "order": test_order();
      "pinned": test_pinned();
      "commands": test_commands();
      "reset": test_reset();
      "xwait": test_xwait();
      "fill_after_wb": test_fill_after_wb();
      "reserve": test_reserve();
      "fill_arrival": test_fill_arrival();
      "stall_match": test_stall_match();
      "stall_match_net": test_stall_match_net();
      "owner_wait": test_owner_wait();
      "qperr": test_qperr();
      "stop": test_stop();
      "reset_drain": test_reset_drain();
      "fill_err_flush": test_fill_err_flush();
      "wb_stale": test_wb_stale();
      "load_reset": test_load_reset();
      "load_read": test_load_read();
      "waits_full": test_waits_full();
      "marks": test_marks();
      "marks_evict": test_marks_evict();
      "mark_recreate": test_mark_recreate();
      "mark_reset": test_mark_reset();
      "mark_sweep": test_mark_sweep();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(200);
    foreach (expect_event[q]) begin
      if (expect_event[q] != 0) fail($sformatf("QP %0d context event missing", q));
    end
    if (delivered + drops_seen + declined + lost != sent) fail("item accounting does not balance");
    if (test_name != "reset" && (drops_seen < drops_expected || (drops_seen != drops_expected && err_seen.size() == 0)))
      fail($sformatf("%0d drops seen, %0d expected", drops_seen, drops_expected));
    foreach (expect_qperr[q]) if (expect_qperr[q] != 0) fail($sformatf("QP %0d QPERR missing", q));
    foreach (expect_rq_flush[q]) if (expect_rq_flush[q] != 0) fail($sformatf("QP %0d RQ_FLUSH missing", q));
    foreach (expect_stop[q]) if (expect_stop[q] != 0) fail($sformatf("QP %0d STOP missing", q));
    $display("tb_qpc: %0d events, %0d cycles", events_seen, cycle);
    $display("TEST PASSED");
    $finish;
  end

  // Count owner waits and note the first context read after the reset of
  // test mark_sweep. These blocks come last, so that the processes above keep
  // the random streams they had before they were added.
  always @(posedge clk) if (!rst && (|dut.u_lanes.local_owner_wait)) owner_waits++;

  always @(posedge clk) begin : first_read_monitor
    if (!rst && first_read_cycle < 0 && reset_end_cycle > 0 && m_rd_req_valid && m_rd_req_ready)
      first_read_cycle = cycle;
  end
