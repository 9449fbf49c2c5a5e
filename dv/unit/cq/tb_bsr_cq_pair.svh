// CQE pairing and deep wait queues

  localparam int HOLD_LIMIT = 2048;
  localparam int RELEASE_LIMIT = 24;

  // holds as they start, and the longest one seen in a write
  longint held_at[logic [63:0]];
  longint released_at[logic [63:0]];
  longint longest_hold = 0;
  int holds_seen = 0;
  int pairs_seen = 0;
  int pair_on_falls = 0;
  longint pair_off_at = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.u_ring.u_pair.act_hold) begin
        held_at[u_dut.u_ring.u_pair.q1_entry_reg[63:0]] = cycle;
        holds_seen++;
      end
      if (m_wr_req_valid && m_wr_req_ready && m_wr_req_addr >= CQ_AREA && m_wr_req_addr < EQ_AREA) begin
        if (m_wr_req_len == 13'd64 && m_wr_req_addr[5:0] == 6'd0) pairs_seen++;
        for (int k = 0; k < int'(m_wr_req_len) / 32; k++) begin
          logic [63:0] wr_id;
          wr_id = take_bytes(m_wr_req_data, m_wr_req_addr + 64'(32 * k), 32);
          released_at[wr_id] = cycle;
          if (held_at.exists(wr_id)) begin
            if (cycle - held_at[wr_id] > longest_hold) longest_hold = cycle - held_at[wr_id];
          end
        end
      end
    end
  end

  // Note every cycle in which the queue falls below the threshold
  logic pair_on_last = 1'b0;

  always @(posedge clk) begin
    pair_on_last <= u_dut.pair_on_reg;
    if (!rst && pair_on_last && !u_dut.pair_on_reg) begin
      pair_on_falls++;
      pair_off_at = cycle;
    end
  end

  // Keep the host write queue above the threshold with writes of other clients
  task automatic load_up();
    lat_min = 300;
    lat_max = 340;
    other_write_pct = 100;
    while (u_dut.level_reg < 16'd200) @(posedge clk);
  endtask

  task automatic load_down();
    other_write_pct = 0;
    lat_min = 20;
    lat_max = 80;
  endtask

  // Send one CQE and return its wr_id
  task automatic send_one(int c, output logic [63:0] wr_id);
    cr_t cr;
    cr = make_cr(c, 40 + c, 0);
    wr_id = cr.wr_id;
    cr_q[0].push_back(cr);
  endtask

  task automatic expect_held(int c, logic [63:0] wr_id, string why);
    repeat (60) @(posedge clk);
    if (!held_at.exists(wr_id) || released_at.exists(wr_id)) begin
      $display("ERROR: CQ %0d entry %h was not held %s", c, wr_id, why);
      errors++;
    end
  endtask

  task automatic expect_released(logic [63:0] wr_id, longint after, string why);
    longint limit;
    limit = cycle + 200;
    while (!released_at.exists(wr_id) && cycle < limit) @(posedge clk);
    if (!released_at.exists(wr_id)) begin
      $display("ERROR: held entry %h not released %s", wr_id, why);
      errors++;
    end else begin
      $display("cq pair: released %s %0d cycles later", why, released_at[wr_id] - after);
      if (released_at[wr_id] - after > RELEASE_LIMIT) begin
        $display("ERROR: release %s took %0d cycles", why, released_at[wr_id] - after);
        errors++;
      end
    end
  endtask

  // Fill the ring to an even entry, so the next CQE starts a half beat
  task automatic align_even(int c);
    logic [63:0] wr_id;
    if (cq_prod[c] % 2 == 1) begin
      send_one(c, wr_id);
      while (!released_at.exists(wr_id)) @(posedge clk);
    end
  endtask

  task automatic pair_checks();
    logic [63:0] first;
    logic [63:0] second;
    longint mark;
    int falls_before;

    foreach (cq_auto_consume[c]) cq_auto_consume[c] = 1'b0;
    setup_cq(5, 6, 0, 1'b0);
    setup_cq(7, 5, 0, 1'b0);
    cq_auto_consume[5] = 1'b0;
    cq_auto_consume[7] = 1'b0;
    cr_valid_pct = 100;

    $display("cq pair: a CQE in the first half waits for its partner while the queue is deep");
    load_up();
    send_one(5, first);
    expect_held(5, first, "under load");
    repeat (300) @(posedge clk);
    send_one(5, second);
    while (!released_at.exists(second)) @(posedge clk);
    if (released_at[first] != released_at[second]) begin
      $display("ERROR: partners %h and %h written at cycles %0d and %0d", first, second,
               released_at[first], released_at[second]);
      errors++;
    end

    $display("cq pair: the held CQE leaves alone once the queue falls below the threshold");
    send_one(5, first);
    expect_held(5, first, "before the queue drains");
    falls_before = pair_on_falls;
    load_down();
    while (pair_on_falls == falls_before) @(posedge clk);
    expect_released(first, pair_off_at, "by the threshold");

    $display("cq pair: a CQ doorbell without arm bits releases the held CQE");
    load_up();
    align_even(5);
    send_one(5, first);
    expect_held(5, first, "before the doorbell");
    mark = cycle;
    db_q.push_back(doorbell(0, 5, cq_prod[5], 2'b00));
    expect_released(first, mark, "by a consumer doorbell");

    $display("cq pair: arming the CQ releases the held CQE, and the next CQE raises the event");
    cq_auto_consume[1] = 1'b0;
    align_even(1);
    send_one(1, first);
    expect_held(1, first, "before the arm");
    mark = cycle;
    db_q.push_back(doorbell(0, 1, cq_prod[1], 2'b01));
    expect_released(first, mark, "by the arm");
    expected_events[1].push_back({8'd0, 24'd1});
    send_one(1, second);
    while (!released_at.exists(second)) @(posedge clk);
    mark = cycle;
    while (expected_events[1].size() != 0 && cycle < mark + 1000) @(posedge clk);
    if (expected_events[1].size() != 0) begin
      $display("ERROR: the CQE after the arm raised no event");
      errors++;
    end

    $display("cq pair: a CQ table write releases the held CQE to the old ring");
    cq_auto_consume[6] = 1'b0;
    align_even(6);
    send_one(6, first);
    expect_held(6, first, "before the table write");
    mark = cycle;
    move_cq_live(6, 2, CQ_AREA + 64'h6_0400);
    expect_released(first, mark, "by a table write");
    send_one(6, second);
    expect_held(6, second, "in the new ring");
    mark = cycle;
    db_q.push_back(doorbell(0, 6, 0, 2'b00));
    expect_released(second, mark, "from the new ring by a doorbell");

    $display("cq pair: a CQE without partner leaves after the longest hold");
    align_even(7);
    send_one(7, first);
    falls_before = pair_on_falls;
    while (!released_at.exists(first)) @(posedge clk);
    $display("cq pair: longest hold %0d cycles, limit %0d", released_at[first] - held_at[first],
             HOLD_LIMIT);
    if (pair_on_falls != falls_before) begin
      $display("ERROR: the queue fell below the threshold during the longest hold");
      errors++;
    end else if (released_at[first] - held_at[first] < HOLD_LIMIT ||
                 released_at[first] - held_at[first] > HOLD_LIMIT + RELEASE_LIMIT) begin
      $display("ERROR: held %0d cycles against a limit of %0d", released_at[first] - held_at[first],
               HOLD_LIMIT);
      errors++;
    end

    $display("cq pair: random traffic under load keeps every CQ in order");
    for (int i = 0; i < 400; i++) begin
      cr_t cr;
      int c;
      c = (i % 3 == 0) ? 5 : ((i % 3 == 1) ? 7 : 3);
      cr = make_cr(c, $urandom_range(3), i % 2);
      cr_q[i % 2].push_back(cr);
      if (i % 50 == 49) db_q.push_back(doorbell(0, c, cq_prod[c], 2'b00));
    end
    cq_auto_consume[3] = 1'b1;
    cq_auto_consume[5] = 1'b1;
    cq_auto_consume[7] = 1'b1;
    cr_valid_pct = 20;
    wait_quiet(20000);
    load_down();
    wait_quiet(20000);
    $display("cq pair: %0d holds, %0d paired writes, longest hold %0d cycles", holds_seen,
             pairs_seen, longest_hold);
    if (longest_hold > HOLD_LIMIT + RELEASE_LIMIT) begin
      $display("ERROR: a CQE was held %0d cycles", longest_hold);
      errors++;
    end
  endtask

  // Queue hundreds of requests behind one write that completes late
  int wait_peak = 0;

  always @(posedge clk) begin
    if (!rst && int'(u_dut.u_in.g_queue[1].g_wait.count) > wait_peak) begin
      wait_peak = int'(u_dut.u_in.g_queue[1].g_wait.count);
    end
  end

  task automatic wait_fill_checks();
    logic [15:0] late_seq;
    longint start;
    int written_before;
    int taken;
    int others;

    $display("cq wait: 450 receive completions queue behind one late write");
    cq_auto_consume[5] = 1'b1;
    cr_valid_pct = 100;
    lat_min = 4000;
    lat_max = 4000;
    other_write_pct = 100;
    repeat (3) @(posedge clk);
    other_write_pct = 0;
    lat_min = 20;
    lat_max = 80;
    repeat (2) @(posedge clk);
    late_seq = s_wr_done_seq;
    foreach (inflight[i]) begin
      if (inflight[i].due > cycle + 1000) begin
        late_seq = inflight[i].seq;
        break;
      end
    end
    written_before = cq_written[5];
    start = cycle;
    for (int i = 0; i < 450; i++) begin
      cr_t cr;
      cr = make_cr(5, 100 + i % 7, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = late_seq;
      cr_q[1].push_back(cr);
    end
    others = cq_written[7];
    for (int i = 0; i < 40; i++) cr_q[0].push_back(make_cr(7, 3, 0));
    while (cr_q[1].size() > 0 || s_cr_valid[1]) @(posedge clk);
    taken = int'(cycle - start);
    repeat (200) @(posedge clk);
    $display("cq wait: all taken in %0d cycles, RAM queue peak %0d, %0d written, requester %0d",
             taken, wait_peak, cq_written[5] - written_before, cq_written[7] - others);
    if (wait_peak < 440 || cq_written[5] != written_before || taken > 600) begin
      $display("ERROR: wait queue took %0d in %0d cycles and wrote %0d early", wait_peak, taken,
               cq_written[5] - written_before);
      errors++;
    end
    if (cq_written[7] - others != 40) begin
      $display("ERROR: requester completions waited behind the receive queue");
      errors++;
    end
    wait_quiet(20000);
    $display("cq wait: %0d written once the late write completed", cq_written[5] - written_before);
    if (cq_written[5] - written_before != 450) begin
      $display("ERROR: %0d of 450 receive completions written", cq_written[5] - written_before);
      errors++;
    end
  endtask
