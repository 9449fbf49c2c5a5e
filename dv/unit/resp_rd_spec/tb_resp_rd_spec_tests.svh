// Stimulus and tests

  // Leave one idle cycle between fills, because a fill taken in the cycle
  // after another is lost. resp_rd_spec_fill runs them with +fill_gap=0.
  int fill_gap = 1;
  int next_psn[int];
  int cur_msn[int];
  entry_c last_entry;

  // Drop valid at the falling edge after a handshake unless the next request
  // raised it again. A task that dropped valid and the next call that raised it
  // in the same time step lost the raise under Verilator 5.052, which ordered
  // the two assignments by their place in the inlined code.
  bit rsp_drop = 1'b0;
  bit fill_drop = 1'b0;

  always @(negedge clk) begin
    if (rsp_drop) rsp_valid <= 1'b0;
    if (fill_drop) fill_valid <= 1'b0;
    rsp_drop = 1'b0;
    fill_drop = 1'b0;
  end

  function automatic longint unsigned read_base(qp_c qp);
    return 64'h0000_1000_0000 + longint'(qp.id) * 64'h10_0000;
  endfunction

  function automatic longint unsigned word_va(qp_c qp, int index);
    return 64'h0000_2000_0000 + longint'(qp.id) * 64'h1_0000 + longint'(index) * 8;
  endfunction

  function automatic void init_word(qp_c qp, longint unsigned va, longint unsigned value);
    host_word(va + qp.iova_offset, value);
    model.atomic_word[va+qp.iova_offset] = value;
  endfunction

  function automatic int packets_of(qp_c qp, int len);
    return len == 0 ? 1 : (len + qp.pmtu() - 1) / qp.pmtu();
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic fill_qp(qp_c qp, bit restore = 0, logic [191:0] slice = '0);
    logic [`BSR_CTX_W-1:0] context_word = '0;
    context_word[`BSR_CB_PMTU] = 3'(qp.pmtu_code);
    context_word[`BSR_CB_PD] = 24'(qp.pd);
    context_word[`BSR_CB_MAX_IRD] = 5'(qp.max_ird);
    // RING_IDX and its lap bit sit at bits 179:175 of the response slice
    if (restore) context_word[`BSR_CB_RSP_SLICE] = slice;
    else context_word[1664+175+:5] = 5'(qp.ring_index);

    // raise valid, the falling edge drops it
    fill_drop = 1'b0;
    fill_valid <= 1'b1;
    fill_slot <= 10'(qp.slot);
    fill_data <= context_word;
    do @(posedge clk); while (!fill_ready);
    fill_drop = 1'b1;
    wait_cycles(fill_gap);
  endtask

  task automatic new_qp(output qp_c qp, input int slot, input int qpn, input int pmtu_code,
                        input int max_ird, input int ring_index, input int first_psn,
                        input int first_msn);
    qp = model.add_qp(slot, qpn, pmtu_code, max_ird, ring_index,
                      64'h0000_0200_0000_0000 + longint'(qpn) * 64'h100_0000 + 64'hA40);
    next_psn[qp.id] = first_psn;
    cur_msn[qp.id] = first_msn;
    fill_qp(qp);
  endtask

  function automatic entry_c make_entry(int kind, qp_c qp, int psn, int msn);
    entry_c e = new();
    e.kind = kind;
    e.psn = psn & PSN_MASK;
    e.msn = msn & PSN_MASK;
    e.ack_now = 1;
    e.opcode = 0;
    e.va = 0;
    e.rkey = qp.rkey;
    e.len = 0;
    e.swap = 0;
    e.cmp = 0;
    e.syn = SYN_ACK;
    return e;
  endfunction

  // Serialize entries of tests that run several streams at once
  semaphore entry_port = new(1);

  task automatic send_entry(qp_c qp, entry_c e);
    entry_port.get(1);
    e.seq = (write_next - 1) & 16'hFFFF;

    // raise valid, the falling edge drops it
    rsp_drop = 1'b0;
    rsp_valid <= 1'b1;
    rsp_kind <= 2'(e.kind);
    rsp_slot <= 10'(qp.slot);
    rsp_qpn <= 16'(qp.qpn);
    rsp_pin <= 1'b1;
    rsp_psn <= 24'(e.psn);
    rsp_msn <= 24'(e.msn);
    rsp_syn <= e.syn;
    rsp_ack_now <= e.ack_now;
    rsp_wait_seq <= 16'(e.seq);
    rsp_opcode <= e.opcode;
    rsp_va <= e.va;
    rsp_rkey <= 32'(e.rkey);
    rsp_len <= 32'(e.len);
    rsp_swap <= e.swap;
    rsp_cmp <= e.cmp;
    do @(posedge clk); while (!rsp_ready);
    rsp_drop = 1'b1;
    pins_given++;
    if (!slot_pins.exists(qp.slot)) slot_pins[qp.slot] = 0;
    slot_pins[qp.slot] = slot_pins[qp.slot] + 1;
    last_entry = model.add(qp, e);

    // log the entry
    if ($test$plusargs("trace"))
      $display("resp_rd_spec: cycle %0d: QP 0x%04h entry %0d kind %0d opcode 0x%02h PSN 0x%06h MSN %0d length %0d write %0d, %0d responses",
               cycle, qp.qpn, e.index, e.kind, e.opcode, e.psn, e.msn, e.len, e.seq, e.responds ? e.packets.size() : 0);
    entry_port.put(1);
  endtask

  // Issue placement writes of the request at a PSN, which carry the MSN before it
  task automatic place_writes(int slot, int count, int psn, int msn, bit hold = 0, bit error = 0);
    for (int i = 0; i < count; i++) begin
      place_hold_next = hold && i == count - 1;
      place_error_next = error && i == count - 1;
      place_slots.push_back(slot);
      place_psns.push_back(psn & PSN_MASK);
      place_msns.push_back(msn & PSN_MASK);
      while (place_slots.size() != 0) @(posedge clk);
    end
  endtask

  task automatic do_read(qp_c qp, longint unsigned va, int len);
    entry_c e;
    cur_msn[qp.id]++;
    e = make_entry(KIND_JOB, qp, next_psn[qp.id], cur_msn[qp.id]);
    e.opcode = OP_READ_REQ;
    e.va = va;
    e.len = len;
    next_psn[qp.id] = psn_add(next_psn[qp.id], packets_of(qp, len));
    send_entry(qp, e);
  endtask

  task automatic do_atomic(qp_c qp, byte unsigned opcode, longint unsigned va,
                           longint unsigned swap, longint unsigned cmp);
    entry_c e;
    cur_msn[qp.id]++;
    e = make_entry(KIND_JOB, qp, next_psn[qp.id], cur_msn[qp.id]);
    e.opcode = opcode;
    e.va = va;
    e.len = 8;
    e.swap = swap;
    e.cmp = cmp;
    next_psn[qp.id] = psn_add(next_psn[qp.id], 1);
    send_entry(qp, e);
  endtask

  // Place a one-packet Send and acknowledge it
  task automatic do_send(qp_c qp, bit ack_now, int write_count, bit hold = 0, bit error = 0);
    entry_c e;
    place_writes(qp.slot, write_count, next_psn[qp.id], cur_msn[qp.id], hold, error);
    cur_msn[qp.id]++;
    e = make_entry(KIND_ACK, qp, next_psn[qp.id], cur_msn[qp.id]);
    e.ack_now = ack_now;
    next_psn[qp.id] = psn_add(next_psn[qp.id], 1);
    send_entry(qp, e);
  endtask

  task automatic do_dup_read(qp_c qp, entry_c original, int skip);
    entry_c e = make_entry(KIND_DUP, qp, psn_add(original.psn, skip), cur_msn[qp.id]);
    int len = original.len - skip * qp.pmtu();
    e.opcode = OP_READ_REQ;
    e.va = original.va + longint'(skip) * qp.pmtu();
    e.len = len < 0 ? 0 : len;
    send_entry(qp, e);
  endtask

  task automatic do_dup_atomic(qp_c qp, entry_c original);
    entry_c e = make_entry(KIND_DUP, qp, original.psn, cur_msn[qp.id]);
    e.opcode = original.opcode;
    e.va = original.va;
    e.len = 8;
    e.swap = original.swap;
    e.cmp = original.cmp;
    send_entry(qp, e);
  endtask

  task automatic do_dup_none(qp_c qp);
    entry_c e = make_entry(KIND_DUP, qp, psn_add(next_psn[qp.id], -24'h10_0000), cur_msn[qp.id]);
    e.opcode = OP_READ_REQ;
    e.va = read_base(qp);
    e.len = 100;
    send_entry(qp, e);
  endtask

  // Wait for room under the IRD, and 40 cycles more when the QP is one short of it, because
  // the specification leaves a request that meets the end of an earlier job counted either way.
  task automatic wait_ird_room(qp_c qp);
    int limit = qp.max_ird == 0 ? 1 : qp.max_ird;
    while (qp.open_fresh >= limit) @(posedge clk);
    if (qp.open_fresh >= limit - 1) wait_cycles(40);
    while (qp.open_fresh >= limit) @(posedge clk);
  endtask

  task automatic drain(string what, int limit = 300000);
    longint start = cycle;
    int quiet = 0;
    void'($value$plusargs("drain=%d", limit));
    while (quiet < 100) begin
      @(posedge clk);
      if (model.idle() && reads.size() == 0 && checks.size() == 0 && !td_busy && !td_valid &&
          writes.size() == 0 && place_slots.size() == 0 && !rsp_valid)
        quiet++;
      else quiet = 0;
      if (cycle - start > limit) begin
        fail($sformatf("%s: not drained after %0d cycles", what, limit));
        $display("resp_rd_spec: %0d reads, %0d checks, %0d writes open (next %0d, done %0d), entry ready %0b, translation %0b, reads %0b/%0b, write %0b, descriptor %0b",
                 reads.size(), checks.size(), writes.size(), write_next, write_done, rsp_ready,
                 mchk_valid, pay_req_valid, ring_req_valid, wr_req_valid, td_valid);
        $display("resp_rd_spec: pin %0b, QP error %0b, fill ready %0b, check result ready %0b",
                 pin_valid, qperr_valid, fill_ready, mres_ready);
        foreach (model.qps[q])
          foreach (model.qps[q].entries[i])
            if (model.qps[q].entries[i].responds && !model.qps[q].entries[i].ended)
              $display("resp_rd_spec: open: QP 0x%04h entry %0d PSN 0x%06h, %0d of %0d responses",
                       model.qps[q].qpn, i, model.qps[q].entries[i].psn,
                       model.qps[q].entries[i].sent, model.qps[q].entries[i].packets.size());
        return;
      end
    end
    $display("resp_rd_spec: %s drained at cycle %0d (%0d descriptors so far)", what, cycle,
             td_log.size());
  endtask

  // Find a logged descriptor
  function automatic int find_td(int slot, int psn, bit ack);
    foreach (td_log[i])
      if (td_log[i].slot == slot && td_log[i].psn == psn && ((td_log[i].opcode == OP_ACK) == ack))
        return i;
    return -1;
  endfunction

  function automatic void expect_msn(qp_c qp, int psn, int msn, string what);
    int index = find_td(qp.slot, psn, 0);
    if (index < 0) fail($sformatf("%s: no response at PSN 0x%06h", what, psn));
    else if (td_log[index].msn != msn)
      fail($sformatf("%s: response at PSN 0x%06h carries MSN %0d, expected %0d", what, psn,
                     td_log[index].msn, msn));
    else $display("resp_rd_spec: %s: PSN 0x%06h carries MSN %0d", what, psn, msn);
  endfunction

  task automatic set_backpressure(int percent);
    mchk_pct = percent;
    pay_ar_pct = percent;
    ring_ar_pct = percent;
    aw_pct = percent;
    td_pct = percent;
    pin_pct = percent;
    qperr_pct = percent;
  endtask

  task automatic finish_test();
    drain("end of test");
    model.coalesce = ack_coalesce;
    model.final_check();
    foreach (slot_pins[slot])
      if (slot_pins[slot] != 0) begin
        qp_c qp = model.qp_by_slot(slot);
        fail($sformatf("slot %0d holds %0d pins at the end", slot, slot_pins[slot]));
        if (qp != null)
          for (int i = qp.entries.size() > 6 ? qp.entries.size() - 6 : 0; i < qp.entries.size(); i++)
            $display("resp_rd_spec: slot %0d entry %0d kind %0d PSN 0x%06h AckReq %0b responds %0b, last ACK matched %0d",
                     slot, i, qp.entries[i].kind, qp.entries[i].psn, qp.entries[i].ack_now,
                     qp.entries[i].responds, qp.last_ack_index);
      end
    $display("resp_rd_spec: %s", model.summary());
    $display("resp_rd_spec: NAKs sent %0d sequence, %0d RNR, %0d error", nak_counts[0], nak_counts[1],
             nak_counts[2]);
    if (stat_counts != nak_counts)
      fail($sformatf("NAK statistics %0d/%0d/%0d (sequence, RNR, error), NAKs sent %0d/%0d/%0d",
                     stat_counts[0], stat_counts[1], stat_counts[2], nak_counts[0], nak_counts[1],
                     nak_counts[2]));
    $display("resp_rd_spec: %0d pins given with entries, %0d returned", pins_given, pins_returned);
    $display("resp_rd_spec: %0d descriptors, %0d payload reads, %0d ring reads, %0d atomic reads, %0d atomic writes, %0d translations",
             td_log.size(), payload_reads, ring_reads, atomic_reads, value_write_total, check_count);
    errors += model_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  //--------------------------------------------------------------------------
  // Reads of every length class, Compare-and-Swap and Fetch-and-Add

  task automatic test_read();
    qp_c qps[5];
    entry_c long_read;
    entry_c short_read;
    int first_logged;
    set_backpressure(80);
    new_qp(qps[4], 400, 16'h0440, 4, 16, 1, 24'h7F_FFFE, 3);
    new_qp(qps[0], 3, 16'h0101, 1, 16, 0, 24'h00_0100, 10);
    new_qp(qps[1], 700, 16'h2345, 2, 16, 7, 24'hFF_FFF0, 200);
    new_qp(qps[2], 12, 16'h0007, 3, 16, 15, 24'h12_3456, 0);
    new_qp(qps[3], 1023, 16'hFFFF, 5, 16, 3, 24'h00_0000, 77);

    foreach (qps[q]) begin
      qp_c qp = qps[q];
      int pmtu = qp.pmtu();
      int lengths[$] = '{0, 1, pmtu - 1, pmtu, pmtu + 1, 3 * pmtu + 17, 5000, 2 * pmtu};
      longint unsigned offsets[$] = '{64'h10, 64'h0, 64'h3, 64'h40, 64'hFFF, 64'h0C1, 64'hF00, 64'hFF9};
      $display("resp_rd_spec: cycle %0d: Reads on QP 0x%04h, PMTU %0d", cycle, qp.qpn, pmtu);
      foreach (lengths[i]) begin
        do_read(qp, read_base(qp) + longint'(i) * 64'h4000 + offsets[i], lengths[i]);
        if (i % 3 == 2) do_send(qp, 1, 1);
      end
    end
    drain("Reads");

    $display("resp_rd_spec: cycle %0d: a 1 MB Read and a 40,000-byte Read", cycle);
    first_logged = td_log.size();
    do_read(qps[3], read_base(qps[3]) + 64'h8_0123, 1 << 20);
    long_read = last_entry;
    do_read(qps[0], read_base(qps[0]) + 64'h8_0FF0, 40000);
    short_read = last_entry;
    do_send(qps[3], 1, 1);
    drain("long Reads");

    // Check that the two Reads interleave
    begin
      int run = 1;
      int longest = 0;
      int short_last = find_td(qps[0].slot, psn_add(short_read.psn, packets_of(qps[0], 40000) - 1), 0);
      for (int i = first_logged + 1; i <= short_last; i++) begin
        run = td_log[i].slot == td_log[i-1].slot ? run + 1 : 1;
        if (run > longest) longest = run;
      end
      $display("resp_rd_spec: longest run of one QP while both Reads were open: %0d", longest);
      if (longest > 2) fail($sformatf("Reads of two QPs did not interleave (%0d responses in a row)", longest));
      if (short_last < 0 || short_last > find_td(qps[3].slot, psn_add(long_read.psn, 255), 0))
        fail("the 40,000-byte Read did not finish ahead of the 1 MB Read it started beside");
    end

    foreach (qps[q]) begin
      qp_c qp = qps[q];
      longint unsigned value;
      $display("resp_rd_spec: cycle %0d: Atomics on QP 0x%04h", cycle, qp.qpn);
      init_word(qp, word_va(qp, 0), 64'h0000_0000_FFFF_FFFF);
      init_word(qp, word_va(qp, 1), 64'h1234_5678_9ABC_DEF0);
      do_atomic(qp, OP_FETCH_ADD, word_va(qp, 0), 64'd1, 0);
      do_atomic(qp, OP_FETCH_ADD, word_va(qp, 0), 64'hFFFF_FFFF_FFFF_FFFF, 0);
      value = model.word_value(word_va(qp, 1) + qp.iova_offset);
      do_atomic(qp, OP_CMP_SWAP, word_va(qp, 1), 64'hCAFE_F00D_0000_0001, value);
      do_atomic(qp, OP_CMP_SWAP, word_va(qp, 1), 64'h1111_1111_1111_1111, 64'h2222_2222_2222_2222);
      do_send(qp, 1, 2);
      do_read(qp, word_va(qp, 0), 16);
    end
    drain("Atomics");
  endtask

  //--------------------------------------------------------------------------
  // MSN hand-off to queued Read jobs

  task automatic test_msn();
    qp_c qps[3];
    int big_len = (ROWS / (4096 / KEEP_W + 1) + 1) * 4096;
    entry_c first;
    entry_c second;
    int send_msn;
    int seen;

    new_qp(qps[0], 5, 16'h0033, 1, 16, 0, 24'h00_1000, 100);
    new_qp(qps[1], 6, 16'h0034, 2, 16, 0, 24'h00_2000, 5000);
    new_qp(qps[2], 7, 16'h0035, 5, 16, 0, 24'h00_3000, 9000);

    // Leave a hand-off in every pool job
    $display("resp_rd_spec: cycle %0d: Reads each followed by a Send", cycle);
    for (int i = 0; i < 40; i++) begin
      wait_ird_room(qps[0]);
      do_read(qps[0], read_base(qps[0]) + longint'(i) * 64'h200, 64 + i);
      do_send(qps[0], 1, 1);
    end
    drain("Reads with hand-offs");

    // Send Reads with nothing behind
    $display("resp_rd_spec: cycle %0d: Reads with no later request", cycle);
    for (int i = 0; i < 40; i++) begin
      do_read(qps[1], read_base(qps[1]) + longint'(i) * 64'h400, 64 + 13 * i);
      wait_cycles(pick(0, 30));
    end
    drain("Reads without hand-offs");
    for (int i = 0; i < 40; i++) begin
      entry_c e = qps[1].entries[i];
      expect_msn(qps[1], e.psn, e.msn, "own MSN");
    end

    // Hand off to a queued Read
    $display("resp_rd_spec: cycle %0d: hand-off to a queued Read", cycle);
    td_hold = 1;
    seen = check_count;
    do_read(qps[2], read_base(qps[2]), big_len);
    first = last_entry;
    do_read(qps[2], read_base(qps[2]) + 64'h8_0000, 3000);
    second = last_entry;
    while (check_count == seen) @(posedge clk);
    do_send(qps[2], 1, 1);
    send_msn = cur_msn[qps[2].id];
    while (write_done <= last_placed) @(posedge clk);
    wait_cycles(300);
    td_hold = 0;
    drain("hand-off to a queued Read");
    expect_msn(qps[2], first.psn, first.msn, "first response before the Send");
    expect_msn(qps[2], psn_add(first.psn, packets_of(qps[2], big_len) - 1), send_msn,
               "last response after the Send's writes");
    expect_msn(qps[2], second.psn, send_msn, "queued Read");

    // Hold the hand-off's write
    $display("resp_rd_spec: cycle %0d: hand-off that has not passed", cycle);
    td_hold = 1;
    seen = check_count;
    do_read(qps[2], read_base(qps[2]) + 64'h10_0000, big_len);
    first = last_entry;
    while (check_count == seen) @(posedge clk);
    do_send(qps[2], 1, 1, 1);
    wait_cycles(300);
    td_hold = 0;
    while (find_td(qps[2].slot, psn_add(first.psn, packets_of(qps[2], big_len) - 1), 0) < 0)
      @(posedge clk);
    wait_cycles(50);
    release_write(last_placed);
    drain("pending hand-off");
    expect_msn(qps[2], first.psn, first.msn, "first response, Send pending");
    expect_msn(qps[2], psn_add(first.psn, packets_of(qps[2], big_len) - 1), first.msn,
               "last response, Send write pending");
  endtask

  //--------------------------------------------------------------------------
  // Read relaxed ordering behind a slow host read

  task automatic test_relaxed();
    qp_c qp;
    entry_c slow;
    int last_index;
    int ack_index;
    new_qp(qp, 9, 16'h0100, 3, 16, 0, 24'h00_0500, 40);
    slow_latency = 3000;

    $display("resp_rd_spec: cycle %0d: slow Read, then Sends", cycle);
    slow_lo = read_base(qp) + qp.iova_offset;
    slow_hi = slow_lo + 3 * 1024;
    do_read(qp, read_base(qp), 3 * 1024);
    slow = last_entry;
    for (int i = 0; i < 4; i++) do_send(qp, i != 1, 2);
    drain("slow Read");
    last_index = find_td(qp.slot, psn_add(slow.psn, 2), 0);
    ack_index = find_td(qp.slot, psn_add(next_psn[qp.id], -1), 1);
    if (last_index < 0 || ack_index < 0) fail("slow Read: last response or final ACK missing");
    else if (ack_index < last_index) fail("slow Read: final ACK left before the Read's last response");
    else
      $display("resp_rd_spec: last response at cycle %0d, later ACK (MSN %0d) at cycle %0d",
               td_log[last_index].cycle, td_log[ack_index].msn, td_log[ack_index].cycle);

    $display("resp_rd_spec: cycle %0d: slow Read, Send, Read, Send", cycle);
    slow_lo = read_base(qp) + 64'h4000 + qp.iova_offset;
    slow_hi = slow_lo + 2000;
    do_read(qp, read_base(qp) + 64'h4000, 2000);
    do_send(qp, 1, 1);
    do_read(qp, read_base(qp) + 64'h8000, 1500);
    do_send(qp, 1, 3);
    do_send(qp, 0, 1);
    do_send(qp, 1, 1);
    drain("two Reads");
    slow_hi = 0;
  endtask

  //--------------------------------------------------------------------------
  // Duplicate Reads and Atomics

  task automatic test_dup();
    qp_c qp;
    qp_c other;
    entry_c a;
    entry_c b;
    entry_c c;
    entry_c x;
    entry_c y;
    longint unsigned word;
    new_qp(qp, 20, 16'h0200, 1, 16, 14, 24'h00_0700, 300);
    new_qp(other, 21, 16'h0201, 3, 16, 0, 24'hFF_FFFE, 0);
    set_backpressure(85);

    $display("resp_rd_spec: cycle %0d: duplicate Reads after the responder advanced", cycle);
    do_read(qp, read_base(qp), 5 * 256);
    a = last_entry;
    do_read(qp, read_base(qp) + 64'h2000, 600);
    b = last_entry;
    do_read(other, read_base(other), 3000);
    c = last_entry;
    for (int i = 0; i < 3; i++) do_send(qp, 1, 1);
    drain("originals");
    do_dup_read(qp, a, 2);
    do_dup_read(qp, a, 0);
    do_dup_read(qp, b, 1);
    do_dup_none(qp);
    do_dup_read(qp, a, 4);
    do_dup_read(other, c, 1);
    do_dup_read(other, c, 2);
    do_send(qp, 1, 1);
    drain("duplicate Reads");

    $display("resp_rd_spec: cycle %0d: duplicate whose ring read fails", cycle);
    poison(other.ring_base() + 64, other.ring_base() + 72);
    do_dup_read(other, c, 0);
    do_send(other, 1, 1);
    drain("failed ring read");
    clear_poison();
    do_dup_read(other, c, 2);
    do_send(other, 1, 1);
    drain("ring read after the failure");

    $display("resp_rd_spec: cycle %0d: duplicate of a Read whose ring entry was reused", cycle);
    for (int i = 0; i < 16; i++) do_read(other, read_base(other) + 64'h1_0000 + longint'(i) * 64'h100, 64);
    do_dup_read(other, c, 1);
    do_dup_read(other, other.entries[other.entries.size() - 2], 0);
    do_send(other, 1, 1);
    drain("reused ring entry");

    $display("resp_rd_spec: cycle %0d: duplicate of a Read still in progress", cycle);
    slow_latency = 1500;
    slow_lo = read_base(qp) + 64'h6000 + qp.iova_offset;
    slow_hi = slow_lo + 4 * 256;
    do_read(qp, read_base(qp) + 64'h6000, 4 * 256);
    c = last_entry;
    wait_cycles(20);
    do_dup_read(qp, c, 1);
    drain("duplicate of an open Read");

    $display("resp_rd_spec: cycle %0d: duplicate Atomic before its value is known", cycle);
    word = word_va(qp, 0);
    init_word(qp, word, 64'h0000_0000_0000_0100);
    slow_lo = word + qp.iova_offset;
    slow_hi = slow_lo + 8;
    do_atomic(qp, OP_FETCH_ADD, word, 64'h10, 0);
    x = last_entry;
    wait_cycles(50);
    do_dup_atomic(qp, x);
    drain("duplicate Atomic before its value");
    slow_hi = 0;

    $display("resp_rd_spec: cycle %0d: duplicate Atomics after their values", cycle);
    init_word(qp, word_va(qp, 1), 64'h55);
    do_atomic(qp, OP_CMP_SWAP, word_va(qp, 1), 64'h77, 64'h55);
    y = last_entry;
    do_send(qp, 1, 1);
    drain("Compare-and-Swap");
    do_dup_atomic(qp, x);
    do_dup_atomic(qp, y);
    begin
      // Send an Atomic duplicate at a Read's PSN
      entry_c e = make_entry(KIND_DUP, qp, a.psn, cur_msn[qp.id]);
      e.opcode = OP_FETCH_ADD;
      e.va = word;
      e.len = 8;
      e.swap = 1;
      send_entry(qp, e);
    end
    do_send(qp, 1, 1);
    drain("duplicate Atomics");

    if (model.value_write_count[word+qp.iova_offset] != 1 || atomic_read_count[word+qp.iova_offset] != 1)
      fail($sformatf("Fetch-and-Add read %0d and written %0d times", atomic_read_count[word+qp.iova_offset],
                     model.value_write_count[word+qp.iova_offset]));
    if (model.value_write_count[word_va(qp, 1)+qp.iova_offset] != 1)
      fail($sformatf("Compare-and-Swap written %0d times",
                     model.value_write_count[word_va(qp, 1)+qp.iova_offset]));
    if (host_word_value(word + qp.iova_offset) != 64'h110)
      fail($sformatf("Fetch-and-Add word holds 0x%016h", host_word_value(word + qp.iova_offset)));
  endtask

  //--------------------------------------------------------------------------
  // Atomics on one address and on several

  task automatic test_atomic();
    qp_c qps[4];
    longint unsigned word;
    longint unsigned value;
    new_qp(qps[0], 30, 16'h0300, 2, 16, 0, 24'h00_0001, 1);
    new_qp(qps[1], 31, 16'h0301, 2, 16, 0, 24'h00_0001, 1);
    new_qp(qps[2], 32, 16'h0302, 2, 16, 0, 24'h00_0001, 1);
    new_qp(qps[3], 33, 16'h0303, 2, 16, 0, 24'h00_0001, 1);
    write_latency_min = 200;
    write_latency_max = 300;

    $display("resp_rd_spec: cycle %0d: Atomics back to back on one address", cycle);
    word = word_va(qps[0], 0);
    init_word(qps[0], word, 64'h0000_0001_FFFF_FFFE);
    do_atomic(qps[0], OP_FETCH_ADD, word, 64'h1, 0);
    do_atomic(qps[0], OP_FETCH_ADD, word, 64'h2, 0);
    value = model.word_value(word + qps[0].iova_offset);
    do_atomic(qps[0], OP_CMP_SWAP, word, 64'hABCD, value);
    do_atomic(qps[0], OP_CMP_SWAP, word, 64'h1, 64'h2);
    do_atomic(qps[0], OP_FETCH_ADD, word, 64'h100, 0);
    do_read(qps[0], word, 8);
    drain("one address");
    if (model.value_write_count[word+qps[0].iova_offset] != 4)
      fail($sformatf("%0d writes to the shared word, expected 4",
                     model.value_write_count[word+qps[0].iova_offset]));
    if (host_word_value(word + qps[0].iova_offset) != 64'hABCD + 64'h100)
      fail($sformatf("shared word holds 0x%016h", host_word_value(word + qps[0].iova_offset)));

    $display("resp_rd_spec: cycle %0d: Atomics of three QPs on three addresses", cycle);
    atomic_overlap = 0;
    for (int round = 0; round < 4; round++) begin
      for (int q = 1; q < 4; q++) begin
        init_word(qps[q], word_va(qps[q], round), 64'(round * 1000 + q));
        do_atomic(qps[q], OP_FETCH_ADD, word_va(qps[q], round), 64'd5, 0);
      end
    end
    drain("several addresses");
    $display("resp_rd_spec: %0d atomic reads overlapped another Atomic", atomic_overlap);
    if (atomic_overlap == 0) fail("no Atomic to one address overlapped an Atomic to another");

    $display("resp_rd_spec: cycle %0d: Fetch-and-Add of four QPs on one word", cycle);
    begin
      longint unsigned shared = 64'h0000_0500_0000_0000;
      longint unsigned adds[$] = '{64'h1, 64'h10, 64'h100, 64'h1000};
      longint unsigned start = 64'h7700_0000;
      longint unsigned origs[$];
      longint unsigned steps[$];
      host_word(shared, start);
      model.loose_word[shared] = 1;
      for (int round = 0; round < 2; round++)
        for (int q = 0; q < 4; q++)
          do_atomic(qps[q], OP_FETCH_ADD, shared - qps[q].iova_offset, adds[q] << (16 * round), 0);
      drain("one word, four QPs");
      origs = model.loose_origs[shared];
      origs.sort();
      for (int i = 1; i < origs.size(); i++) steps.push_back(origs[i] - origs[i-1]);
      if (origs.size() != 8) fail($sformatf("%0d Atomic Acknowledges on the shared word", origs.size()));
      else begin
        steps.push_back(host_word_value(shared) - origs[7]);
        steps.sort();
        adds = '{1, 16, 256, 4096, 64'h1_0000, 64'h10_0000, 64'h100_0000, 64'h1000_0000};
        if (origs[0] != start || steps != adds)
          fail($sformatf("shared word: originals are not a serial order of the adds (first 0x%0h, final 0x%0h)",
                         origs[0], host_word_value(shared)));
      end
      if (model.value_write_count[shared] != 8)
        fail($sformatf("shared word written %0d times", model.value_write_count[shared]));
    end
    write_latency_min = 10;
    write_latency_max = 40;
  endtask

  //--------------------------------------------------------------------------
  // IRD limit

  task automatic test_ird();
    qp_c full;
    qp_c single;
    qp_c four;
    new_qp(full, 40, 16'h0400, 3, 16, 9, 24'h00_4000, 0);
    new_qp(single, 41, 16'h0401, 3, 0, 0, 24'h00_5000, 0);
    new_qp(four, 42, 16'h0402, 3, 4, 0, 24'h00_6000, 0);

    $display("resp_rd_spec: cycle %0d: 16 Reads and Atomics held, then a seventeenth", cycle);
    td_hold = 1;
    for (int i = 0; i < 16; i++) begin
      if (i % 4 == 3) begin
        init_word(full, word_va(full, i), 64'(i));
        do_atomic(full, OP_FETCH_ADD, word_va(full, i), 64'd3, 0);
      end else begin
        do_read(full, read_base(full) + longint'(i) * 64'h1000, 2000);
      end
    end
    for (int i = 0; i < 4; i++) do_read(four, read_base(four) + longint'(i) * 64'h1000, 1500);
    do_dup_read(four, four.entries[0], 1);
    do_dup_read(four, four.entries[2], 0);
    do_read(single, read_base(single), 100);
    wait_cycles(1000);
    do_read(full, read_base(full) + 64'h2_0000, 100);
    do_read(single, read_base(single) + 64'h1000, 100);
    wait_cycles(200);
    do_read(full, read_base(full) + 64'h3_0000, 100);
    do_send(full, 1, 1);
    td_hold = 0;
    drain("IRD");

    $display("resp_rd_spec: cycle %0d: four more Reads at an IRD of 4", cycle);
    for (int i = 0; i < 4; i++) do_read(four, read_base(four) + longint'(i) * 64'h1000, 700);
    drain("IRD of 4");

    // Refill the stopped QP, which clears its stop
    $display("resp_rd_spec: cycle %0d: stopped QP written back and filled again", cycle);
    begin
      logic [191:0] slice;
      writeback(full, slice);
      fill_qp(full, 1, slice);
      full.stopped = 0;
      full.fatal_seen = 0;
      for (int i = 0; i < 3; i++) do_read(full, read_base(full) + 64'h4_0000 + longint'(i) * 64'h1000, 1500);
      do_send(full, 1, 1);
      drain("after the refill");
    end
  endtask

  //--------------------------------------------------------------------------
  // Host read errors under backpressure

  task automatic test_error();
    qp_c bad_read;
    qp_c bad_atomic;
    qp_c good;
    entry_c r;
    entry_c a;
    longint unsigned word_iova;
    new_qp(bad_read, 50, 16'h0500, 2, 16, 0, 24'h00_0010, 0);
    new_qp(bad_atomic, 51, 16'h0501, 2, 16, 0, 24'h00_0020, 0);
    new_qp(good, 52, 16'h0502, 1, 16, 0, 24'hFF_FFFD, 0);
    set_backpressure(40);
    read_latency_max = 150;
    write_latency_max = 150;

    $display("resp_rd_spec: cycle %0d: SLVERR in the third packet of a Read", cycle);
    poison(read_base(bad_read) + bad_read.iova_offset + 2 * 512 + 100,
           read_base(bad_read) + bad_read.iova_offset + 2 * 512 + 101);
    word_iova = word_va(bad_atomic, 0) + bad_atomic.iova_offset;
    poison(word_iova, word_iova + 8);
    init_word(bad_atomic, word_va(bad_atomic, 0), 64'h42);
    do_read(good, read_base(good), 1000);
    do_read(bad_read, read_base(bad_read), 4 * 512);
    r = last_entry;
    do_read(good, read_base(good) + 64'h1000, 700);
    do_atomic(bad_atomic, OP_FETCH_ADD, word_va(bad_atomic, 0), 64'h1, 0);
    a = last_entry;
    init_word(good, word_va(good, 0), 64'h9);
    do_atomic(good, OP_FETCH_ADD, word_va(good, 0), 64'h1, 0);
    drain("read errors");
    clear_poison();

    $display("resp_rd_spec: cycle %0d: translation refused in the second packet and for an Atomic", cycle);
    begin
      qp_c refused_read;
      qp_c refused_atomic;
      longint unsigned lo;
      new_qp(refused_read, 53, 16'h0503, 2, 16, 0, 24'h00_0030, 0);
      new_qp(refused_atomic, 54, 16'h0504, 2, 16, 0, 24'h00_0040, 0);
      lo = read_base(refused_read) + refused_read.iova_offset + 512 + 300;
      model.refuse_lo.push_back(lo);
      model.refuse_hi.push_back(lo + 1);
      lo = word_va(refused_atomic, 2) + refused_atomic.iova_offset;
      model.refuse_lo.push_back(lo);
      model.refuse_hi.push_back(lo + 8);
      do_read(refused_read, read_base(refused_read), 3 * 512);
      do_read(good, read_base(good) + 64'h3000, 600);
      do_atomic(refused_atomic, OP_FETCH_ADD, word_va(refused_atomic, 2), 64'h1, 0);
      drain("refused translations");
      model.refuse_lo.delete();
      model.refuse_hi.delete();
    end

    $display("resp_rd_spec: cycle %0d: SLVERR on the write of an Atomic's result", cycle);
    begin
      qp_c failed_write;
      longint unsigned iova;
      new_qp(failed_write, 55, 16'h0505, 2, 16, 0, 24'h00_0050, 0);
      iova = word_va(failed_write, 1) + failed_write.iova_offset;
      init_word(failed_write, word_va(failed_write, 1), 64'h500);
      fail_writes(iova, iova + 8);
      do_read(failed_write, read_base(failed_write), 700);
      do_atomic(failed_write, OP_FETCH_ADD, word_va(failed_write, 1), 64'h5, 0);
      do_read(good, read_base(good) + 64'h4000, 900);
      drain("failed atomic write");
      clear_poison();
      if (host_word_value(iova) != 64'h500)
        fail($sformatf("word of the failed write holds 0x%016h", host_word_value(iova)));
    end

    $display("resp_rd_spec: cycle %0d: requests after the errors", cycle);
    do_read(bad_read, read_base(bad_read) + 64'h1000, 100);
    do_atomic(bad_atomic, OP_FETCH_ADD, word_va(bad_atomic, 0), 64'h1, 0);
    begin
      // Run another QP's Atomic there
      longint unsigned va = word_iova - good.iova_offset;
      do_atomic(good, OP_FETCH_ADD, va, 64'h1000, 0);
    end
    do_read(good, read_base(good) + 64'h2000, 300);
    drain("after errors");
    if (model.value_write_count.exists(word_iova) && model.value_write_count[word_iova] != 1)
      fail($sformatf("failed Atomic's word written %0d times", model.value_write_count[word_iova]));
    if (host_word_value(word_iova) != 64'h1042)
      fail($sformatf("failed Atomic's word holds 0x%016h, expected 0x1042", host_word_value(word_iova)));
  endtask

  //--------------------------------------------------------------------------
  // Reset in mid-traffic

  task automatic random_requests(qp_c qp, int count);
    for (int i = 0; i < count; i++) begin
      int choice = pick(0, 9);
      if (model.open_jobs(qp) >= 12) begin
        do_send(qp, 1, 1);
        continue;
      end
      if (choice < 5) begin
        do_read(qp, read_base(qp) + longint'(pick(0, 63)) * 64'h100, pick(0, 3 * qp.pmtu()));
      end else if (choice < 7) begin
        int index = pick(0, 3);
        if (!model.atomic_word.exists(word_va(qp, index) + qp.iova_offset))
          init_word(qp, word_va(qp, index), 64'(index));
        do_atomic(qp, OP_FETCH_ADD, word_va(qp, index), 64'(pick(1, 100)), 0);
      end else begin
        do_send(qp, chance(50), pick(0, 2));
      end
      wait_cycles(pick(0, 10));
    end
  endtask

  task automatic test_reset();
    qp_c qps[2];
    qp_c fresh;
    new_qp(qps[0], 60, 16'h0600, 2, 16, 0, 24'h00_0100, 0);
    new_qp(qps[1], 61, 16'h0601, 3, 16, 0, 24'h00_0200, 0);
    set_backpressure(80);

    $display("resp_rd_spec: cycle %0d: traffic before reset", cycle);
    random_requests(qps[0], 20);
    random_requests(qps[1], 20);
    wait_cycles(150);

    $display("resp_rd_spec: cycle %0d: reset with %0d descriptors taken", cycle, td_log.size());
    rst <= 1'b1;
    wait_cycles(12);

    // Clear the rings and reload contexts
    foreach (host_mem[address]) if (in_ring_area(address)) host_mem.delete(address);
    model = new();
    pins_given = 0;
    pins_returned = 0;
    slot_pins.delete();
    nak_counts = '{0, 0, 0};
    next_psn.delete();
    cur_msn.delete();
    fresh = model.add_qp(62, 16'h0777, 1, 16, 5, 64'h0000_0300_0000_0A40);
    next_psn[fresh.id] = 24'h00_1234;
    cur_msn[fresh.id] = 7;

    // Fill and read right after reset
    rst <= 1'b0;
    fill_qp(fresh);
    $display("resp_rd_spec: cycle %0d: fill taken after reset", cycle);
    do_read(fresh, read_base(fresh), 700);
    $display("resp_rd_spec: cycle %0d: first Read after reset taken", cycle);
    new_qp(qps[0], 60, 16'h0600, 2, 16, 0, 24'h00_0100, 0);
    random_requests(fresh, 15);
    random_requests(qps[0], 15);
    drain("after reset");
  endtask

  //--------------------------------------------------------------------------
  // Eviction and refill in another slot

  task automatic writeback(qp_c qp, output logic [191:0] slice);
    wb_valid <= 1'b1;
    wb_slot <= 10'(qp.slot);
    do @(posedge clk); while (!wb_ready);
    slice = wb_data;
    wb_valid <= 1'b0;
    $display("resp_rd_spec: cycle %0d: slot %0d written back, RING_IDX %0d", cycle, qp.slot, slice[179:175]);
    if (slice[179:175] != 5'(qp.ring_index))
      fail($sformatf("slot %0d written back with RING_IDX %0d, expected %0d", qp.slot, slice[179:175],
                     qp.ring_index));
    if (slice[0] || slice[157] || slice[158])
      fail($sformatf("slot %0d written back with F_VALID %0b, PIN_HELD %0b, ERR %0b", qp.slot, slice[0],
                     slice[157], slice[158]));
  endtask

  task automatic test_evict();
    qp_c moved;
    qp_c busy;
    qp_c newcomer;
    entry_c early[$];
    logic [191:0] slice;
    new_qp(moved, 200, 16'h0A00, 1, 16, 13, 24'h00_0100, 50);
    new_qp(busy, 201, 16'h0A01, 3, 16, 0, 24'h00_0200, 0);
    set_backpressure(85);

    $display("resp_rd_spec: cycle %0d: traffic before the eviction", cycle);
    for (int i = 0; i < 6; i++) begin
      do_read(moved, read_base(moved) + longint'(i) * 64'h1000, 300 + 100 * i);
      early.push_back(last_entry);
    end
    init_word(moved, word_va(moved, 0), 64'h10);
    do_atomic(moved, OP_FETCH_ADD, word_va(moved, 0), 64'h1, 0);
    early.push_back(last_entry);
    do_send(moved, 1, 1);
    random_requests(busy, 10);
    while (model.open_jobs(moved) != 0) @(posedge clk);
    wait_cycles(100);

    // Evict under other traffic
    fork
      random_requests(busy, 30);
      begin
        writeback(moved, slice);
        moved.slot = 300;
        fill_qp(moved, 1, slice);
        new_qp(newcomer, 200, 16'h0A02, 2, 16, 4, 24'h00_0300, 0);
        $display("resp_rd_spec: cycle %0d: QP 0x%04h refilled in slot 300, slot 200 refilled", cycle,
                 moved.qpn);
        do_dup_read(moved, early[1], 1);
        do_dup_atomic(moved, early[6]);
        for (int i = 0; i < 4; i++) do_read(moved, read_base(moved) + 64'h2_0000 + longint'(i) * 64'h1000, 700);
        do_atomic(moved, OP_FETCH_ADD, word_va(moved, 0), 64'h2, 0);
        random_requests(newcomer, 10);
        do_send(moved, 1, 1);
      end
    join
    drain("after the eviction");
  endtask

  //--------------------------------------------------------------------------
  // Placement write errors

  task automatic test_write_error();
    qp_c failing;
    qp_c clean;
    new_qp(failing, 70, 16'h0700, 2, 16, 0, 24'h00_0100, 20);
    new_qp(clean, 71, 16'h0701, 2, 16, 0, 24'h00_0200, 30);
    set_backpressure(85);

    $display("resp_rd_spec: cycle %0d: Sends before the failed write", cycle);
    for (int i = 0; i < 3; i++) begin
      do_send(failing, 1, 2);
      do_send(clean, 1, 1);
    end
    drain("clean Sends");

    $display("resp_rd_spec: cycle %0d: a Send whose placement write fails, then more requests", cycle);
    do_send(failing, 1, 3, 0, 1);
    do_send(clean, 1, 2);
    drain("failed placement");
    do_send(failing, 1, 1);
    do_read(failing, read_base(failing), 1000);
    do_send(failing, 1, 1);
    do_read(clean, read_base(clean), 1000);
    do_send(clean, 1, 1);
    drain("requests after the failure");
    $display("resp_rd_spec: %0d placement errors reported on m_perr", perr_count);

    $display("resp_rd_spec: cycle %0d: SLVERR on the ring entry of the seventeenth Read", cycle);
    begin
      qp_c lapped;
      entry_c first;
      entry_c second;
      entry_c lost;
      new_qp(lapped, 72, 16'h0702, 1, 16, 0, 24'h00_0300, 40);
      for (int i = 0; i < 16; i++) begin
        do_read(lapped, read_base(lapped) + longint'(i) * 64'h400, 300);
        if (i == 0) first = last_entry;
        if (i == 1) second = last_entry;
      end
      drain("sixteen Reads");

      // The failed write leaves the first lap's entry in slot 0, which no duplicate may match.
      fail_writes(lapped.ring_base(), lapped.ring_base() + 64);
      do_read(lapped, read_base(lapped) + 64'h8000, 200);
      lost = last_entry;
      lapped.ring[lost.ring_slot].valid = 0;
      lapped.qperr_expected++;
      drain("Read with a failed ring entry");
      clear_poison();
      do_dup_read(lapped, first, 0);
      do_dup_read(lapped, lost, 0);
      do_dup_read(lapped, second, 1);
      do_send(lapped, 1, 1);
      drain("duplicates after the failed ring entry");
    end
  endtask

  //--------------------------------------------------------------------------
  // Ring entry write error after the job has ended

  // The ring entry write of a Read fails only after its response has gone and its job has
  // ended, and a Read of another QP has taken the freed job in the meantime. The QP error
  // must still name the QP whose write failed.
  task automatic test_ring_error_late();
    qp_c failing;
    qp_c other;
    entry_c lost;
    new_qp(failing, 75, 16'h0705, 1, 16, 0, 24'h00_0600, 50);
    new_qp(other, 76, 16'h0706, 1, 16, 0, 24'h00_0700, 60);

    $display("resp_rd_spec: cycle %0d: a Read whose ring entry write fails 4000 cycles later",
             cycle);
    write_latency_min = 4000;
    write_latency_max = 4000;
    fail_writes(failing.ring_base(), failing.ring_base() + RING_BYTES);
    do_read(failing, read_base(failing), 200);
    lost = last_entry;
    failing.ring[lost.ring_slot].valid = 0;
    failing.qperr_expected++;
    while (find_td(failing.slot, lost.psn, 0) < 0) @(posedge clk);
    wait_cycles(100);

    $display("resp_rd_spec: cycle %0d: a Read of another QP before the error returns", cycle);
    do_read(other, read_base(other), 200);
    drain("late ring entry error");
    clear_poison();
    write_latency_min = 10;
    write_latency_max = 40;
  endtask

  // Fail one Read's ring entry late, after the same QP has taken its job again
  task automatic test_ring_error_late_reuse();
    qp_c qp;
    entry_c lost;
    longint unsigned entry_addr;
    new_qp(qp, 77, 16'h0707, 1, 16, 0, 24'h00_0800, 70);

    $display("resp_rd_spec: cycle %0d: a Read whose ring entry write alone fails 4000 cycles later",
             cycle);
    write_latency_min = 4000;
    write_latency_max = 4000;
    entry_addr = qp.ring_base() + longint'(qp.ring_index % 16) * 64;
    fail_writes(entry_addr, entry_addr + 64);
    do_read(qp, read_base(qp), 200);
    lost = last_entry;
    qp.ring[lost.ring_slot].valid = 0;
    qp.qperr_expected++;
    while (find_td(qp.slot, lost.psn, 0) < 0) @(posedge clk);
    wait_cycles(100);

    $display("resp_rd_spec: cycle %0d: a second Read of the same QP before the error returns",
             cycle);
    do_read(qp, read_base(qp) + 256, 200);
    drain("late ring entry error after reuse");
    clear_poison();
    write_latency_min = 10;
    write_latency_max = 40;
  endtask

  //--------------------------------------------------------------------------
  // Placement errors under coalesced ACKs

  // Send one packet of a message without a response of its own
  task automatic send_packet(qp_c qp, bit ack_now, bit last, bit hold = 0, bit error = 0);
    entry_c e;
    place_writes(qp.slot, 1, next_psn[qp.id], cur_msn[qp.id], hold, error);
    if (last) cur_msn[qp.id]++;
    e = make_entry(KIND_ACK, qp, next_psn[qp.id], cur_msn[qp.id]);
    e.ack_now = ack_now;
    next_psn[qp.id] = psn_add(next_psn[qp.id], 1);
    send_entry(qp, e);
  endtask

  // Compare the descriptors of a QP from a log position with the expected ACKs and NAKs
  task automatic expect_acks(qp_c qp, int from, int psns[$], byte unsigned syns[$], int msns[$],
                             string what);
    int seen = 0;
    for (int i = from; i < td_log.size(); i++) begin
      if (td_log[i].slot != qp.slot) continue;
      if (seen >= psns.size()) begin
        fail($sformatf("%s: extra descriptor %s", what, model.show(td_log[i])));
      end else if (td_log[i].opcode != OP_ACK || td_log[i].psn != psns[seen] ||
                   td_log[i].syn != syns[seen] || td_log[i].msn != msns[seen]) begin
        fail($sformatf("%s: descriptor %0d is %s, expected syndrome 0x%02h PSN 0x%06h MSN %0d", what,
                       seen, model.show(td_log[i]), syns[seen], psns[seen], msns[seen]));
      end
      seen++;
    end
    if (seen < psns.size()) fail($sformatf("%s: %0d descriptors, expected %0d", what, seen, psns.size()));
    else $display("resp_rd_spec: %s: %0d descriptors as expected", what, seen);
  endtask

  task automatic test_write_error_psn();
    qp_c qp;
    int from;
    int held;
    int failed_psn;
    int failed_msn;
    int ack_psn;
    ack_coalesce = 8'd8;

    $display("resp_rd_spec: cycle %0d: Write without AckReq fails late under a later AckReq", cycle);
    new_qp(qp, 80, 16'h0800, 2, 16, 0, 24'h00_0100, 10);
    do_send(qp, 1, 1);
    drain("first Write");
    from = td_log.size();
    failed_psn = next_psn[qp.id];
    failed_msn = cur_msn[qp.id];
    do_send(qp, 0, 1, 1, 1);
    held = last_placed;
    do_send(qp, 1, 1);
    wait_cycles(1500);
    release_write(held);
    drain("late failure");
    expect_acks(qp, from, '{failed_psn}, '{SYN_NAK_REM_OP}, '{failed_msn}, "late failure");

    $display("resp_rd_spec: cycle %0d: the same with a NAK-sequence owed for the next PSN", cycle);
    new_qp(qp, 81, 16'h0801, 2, 16, 0, 24'h00_0200, 20);
    do_send(qp, 1, 1);
    drain("first Write");
    from = td_log.size();
    failed_psn = next_psn[qp.id];
    failed_msn = cur_msn[qp.id];
    do_send(qp, 0, 1, 1, 1);
    held = last_placed;
    begin
      entry_c e = make_entry(KIND_NAK, qp, next_psn[qp.id], cur_msn[qp.id]);
      e.syn = SYN_NAK_SEQ;
      send_entry(qp, e);
    end
    wait_cycles(1500);
    release_write(held);
    drain("failure with a NAK-sequence");
    expect_acks(qp, from, '{failed_psn}, '{SYN_NAK_REM_OP}, '{failed_msn}, "failure with a NAK-sequence");

    $display("resp_rd_spec: cycle %0d: Send Middle fails between a Send First and Last", cycle);
    new_qp(qp, 82, 16'h0802, 2, 16, 0, 24'h00_0300, 30);
    from = td_log.size();
    send_packet(qp, 0, 0);
    failed_psn = next_psn[qp.id];
    failed_msn = cur_msn[qp.id];
    send_packet(qp, 0, 0, 1, 1);
    held = last_placed;
    send_packet(qp, 1, 1);
    wait_cycles(1500);
    release_write(held);
    drain("failed Send Middle");
    expect_acks(qp, from, '{failed_psn}, '{SYN_NAK_REM_OP}, '{failed_msn}, "failed Send Middle");

    $display("resp_rd_spec: cycle %0d: failure behind a fenced ACK, then a queued Read", cycle);
    new_qp(qp, 83, 16'h0803, 2, 16, 0, 24'h00_0400, 40);
    from = td_log.size();
    ack_psn = next_psn[qp.id];
    do_send(qp, 1, 1, 1);
    held = last_placed;
    failed_psn = next_psn[qp.id];
    failed_msn = cur_msn[qp.id];
    do_send(qp, 0, 1, 0, 1);
    do_send(qp, 1, 1);
    do_read(qp, read_base(qp), 700);
    wait_cycles(1500);
    release_write(held);
    drain("failure behind a fenced ACK");
    expect_acks(qp, from, '{ack_psn, failed_psn}, '{SYN_ACK, SYN_NAK_REM_OP},
                '{failed_msn, failed_msn}, "failure behind a fenced ACK");

    $display("resp_rd_spec: cycle %0d: two failed Writes whose errors come in reverse order", cycle);
    new_qp(qp, 84, 16'h0804, 2, 16, 0, 24'h00_0500, 50);
    from = td_log.size();
    failed_psn = next_psn[qp.id];
    failed_msn = cur_msn[qp.id];
    do_send(qp, 0, 1, 1, 1);
    held = last_placed;
    do_send(qp, 0, 1, 0, 1);
    do_send(qp, 1, 1);
    wait_cycles(1500);
    release_write(held);
    drain("errors in reverse order");
    expect_acks(qp, from, '{failed_psn}, '{SYN_NAK_REM_OP}, '{failed_msn}, "errors in reverse order");
  endtask

  //--------------------------------------------------------------------------
  // Pins of a QP that is moved to ERR

  task automatic expect_no_pins(qp_c qp, string what);
    logic [191:0] slice;
    if (slot_pins.exists(qp.slot) && slot_pins[qp.slot] != 0)
      fail($sformatf("%s: slot %0d holds %0d pins", what, qp.slot, slot_pins[qp.slot]));
    else $display("resp_rd_spec: %s: slot %0d holds no pin", what, qp.slot);
    writeback(qp, slice);
  endtask

  task automatic test_pin_in_error();
    qp_c qp;
    ack_coalesce = 8'd4;

    // The QP is moved to ERR after each Send First, so no later entry comes.
    $display("resp_rd_spec: cycle %0d: Send First without AckReq, then nothing", cycle);
    new_qp(qp, 90, 16'h0900, 2, 16, 0, 24'h00_0100, 0);
    send_packet(qp, 0, 0);
    drain("Send First");
    expect_no_pins(qp, "Send First");

    $display("resp_rd_spec: cycle %0d: Send First without AckReq behind a Read", cycle);
    new_qp(qp, 91, 16'h0901, 2, 16, 0, 24'h00_0200, 0);
    do_read(qp, read_base(qp), 700);
    send_packet(qp, 0, 0);
    drain("Send First behind a Read");
    expect_no_pins(qp, "Send First behind a Read");

    $display("resp_rd_spec: cycle %0d: Send First without AckReq behind a fenced ACK", cycle);
    new_qp(qp, 92, 16'h0902, 2, 16, 0, 24'h00_0300, 0);
    do_send(qp, 1, 1, 1);
    begin
      int held = last_placed;
      send_packet(qp, 0, 0);
      wait_cycles(200);
      release_write(held);
    end
    drain("Send First behind a fenced ACK");
    expect_no_pins(qp, "Send First behind a fenced ACK");
  endtask

  //--------------------------------------------------------------------------
  // Jobs behind an ACK that waits to be coalesced

  // The ACK of a Send without AckReq holds the slot until its write is done. An Atomic of
  // the QP that arrives meanwhile must wait for the writes issued before it, not for the
  // writes issued before that write completes.
  task automatic test_quiet_job();
    qp_c qp;
    qp_c other;
    longint unsigned word;
    longint admitted;
    longint released;
    int atomic_psn;
    int held;
    int index;
    ack_coalesce = 8'd4;
    write_latency_min = 300;
    write_latency_max = 300;
    new_qp(qp, 93, 16'h0903, 2, 16, 0, 24'h00_0400, 1);
    new_qp(other, 94, 16'h0904, 2, 16, 0, 24'h00_0500, 1);
    word = word_va(qp, 0);
    init_word(qp, word, 64'h55);

    $display("resp_rd_spec: cycle %0d: Send without AckReq, its write held", cycle);
    do_send(qp, 0, 1, 1);
    held = last_placed;
    atomic_psn = next_psn[qp.id];
    do_atomic(qp, OP_FETCH_ADD, word, 64'h1, 0);
    admitted = cycle;

    // keep the host busy with Sends of another QP
    $display("resp_rd_spec: cycle %0d: Sends of another QP while the write is held", cycle);
    fork
      for (int i = 0; i < 60; i++) begin
        do_send(other, i == 59, 1);
        wait_cycles(10);
      end
    join_none
    wait_cycles(400);
    release_write(held);
    released = cycle;
    $display("resp_rd_spec: cycle %0d: held write released", cycle);
    wait fork;
    drain("Atomic behind a waiting ACK");

    // The Atomic's own result and ring entry take one write latency after the release.
    index = find_td(qp.slot, atomic_psn, 0);
    if (index < 0) fail("no Atomic Acknowledge");
    else if (td_log[index].cycle - released > 450)
      fail($sformatf("Atomic Acknowledge %0d cycles after the held write was released, expected at most 450",
                     td_log[index].cycle - released));
    else $display("resp_rd_spec: Atomic Acknowledge %0d cycles after the held write was released",
                  td_log[index].cycle - released);
    write_latency_min = 10;
    write_latency_max = 40;
  endtask

  //--------------------------------------------------------------------------
  // Coalesced ACKs replaced by requested ones on many QPs

  // Each QP first gets a Write without AckReq, whose ACK waits to be coalesced while its write
  // is pending, and then a zero-length Write with AckReq, which covers a later write number.
  // The first write of the burst is held, so no write completes until every QP has both.
  task automatic test_fence_full();
    qp_c qps[$];
    int count = 640;
    int ack_psn[$];
    int held;
    longint released;
    longint last_ack = 0;
    void'($value$plusargs("qps=%d", count));
    ack_coalesce = 8'd4;
    write_latency_min = 200;
    write_latency_max = 300;

    $display("resp_rd_spec: cycle %0d: %0d QPs", cycle, count);
    for (int q = 0; q < count; q++) begin
      qp_c qp;
      new_qp(qp, (q * 3) % 1024, 16'h2000 + q, 1, 16, 0, 24'h00_1000 + q * 16, q);
      qps.push_back(qp);
    end

    $display("resp_rd_spec: cycle %0d: Writes without AckReq, the first write held", cycle);
    foreach (qps[q]) begin
      do_send(qps[q], 0, 1, q == 0);
      if (q == 0) held = last_placed;
    end

    $display("resp_rd_spec: cycle %0d: zero-length Writes with AckReq", cycle);
    foreach (qps[q]) begin
      ack_psn.push_back(next_psn[qps[q].id]);
      do_send(qps[q], 1, 0);
    end
    wait_cycles(500);
    if (td_log.size() != 0) fail($sformatf("%0d descriptors left while the first write was held", td_log.size()));

    release_write(held);
    released = cycle;
    $display("resp_rd_spec: cycle %0d: held write released", cycle);
    drain("requested ACKs");

    // Check one ACK per QP at the requested PSN
    foreach (qps[q]) begin
      int index = find_td(qps[q].slot, ack_psn[q], 1);
      int acks = 0;
      foreach (td_log[i]) if (td_log[i].slot == qps[q].slot) acks++;
      if (index < 0) begin
        fail($sformatf("QP 0x%04h: no ACK at PSN 0x%06h", qps[q].qpn, ack_psn[q]));
      end else begin
        if (td_log[index].cycle > last_ack) last_ack = td_log[index].cycle;
        if (!td_log[index].pin_release)
          fail($sformatf("QP 0x%04h: ACK at PSN 0x%06h returns no pin", qps[q].qpn, ack_psn[q]));
      end
      if (acks != 1) fail($sformatf("QP 0x%04h: %0d descriptors, expected 1", qps[q].qpn, acks));
    end
    $display("resp_rd_spec: last requested ACK %0d cycles after the held write was released",
             last_ack - released);
    write_latency_min = 10;
    write_latency_max = 40;
  endtask

  //--------------------------------------------------------------------------
  // Random mix over several QPs

  task automatic test_random();
    qp_c qps[$];
    int count = 400;
    int qp_count = 4;
    int ready;
    int dead = -1;
    void'($value$plusargs("entries=%d", count));
    void'($value$plusargs("qps=%d", qp_count));
    ack_coalesce = 8'(pick(0, 5));
    mchk_pct = pick(50, 100);
    pay_ar_pct = pick(50, 100);
    ring_ar_pct = pick(50, 100);
    aw_pct = pick(50, 100);
    td_pct = pick(50, 100);
    pin_pct = pick(50, 100);
    qperr_pct = pick(50, 100);
    read_latency_max = pick(40, 300);
    write_latency_max = pick(20, 300);
    check_latency_max = pick(5, 40);
    if ($value$plusargs("ready=%d", ready)) set_backpressure(ready);
    void'($value$plusargs("read_latency=%d", read_latency_max));
    $display("resp_rd_spec: coalesce %0d, ready %0d/%0d/%0d/%0d/%0d percent, latencies %0d/%0d/%0d",
             ack_coalesce, mchk_pct, pay_ar_pct, ring_ar_pct, aw_pct, td_pct, read_latency_max,
             write_latency_max, check_latency_max);

    for (int q = 0; q < qp_count; q++) begin
      // Slot, QPN, PMTU code, MAX_IRD, RING_IDX, first PSN, first MSN
      int settings[8][7] = '{'{3, 16'h0101, 1, 16, 0, 24'h00_0100, 10},
                           '{700, 16'h2345, 3, 8, 11, 24'h40_0000, 5000},
                           '{12, 16'h0007, 5, 4, 0, 24'hFF_FF00, 0},
                           '{513, 16'h8000, 2, 16, 6, 24'h00_0000, 1},
                           '{100, 16'h1100, 4, 16, 15, 24'h7F_FFF0, 24'hFF_FFF0},
                           '{101, 16'h1101, 1, 2, 3, 24'h00_0010, 0},
                           '{900, 16'hF00D, 3, 16, 8, 24'hFF_FFFA, 100},
                           '{1022, 16'h0002, 2, 12, 1, 24'h12_3456, 777}};
      qp_c qp;
      new_qp(qp, settings[q][0], settings[q][1], settings[q][2], settings[q][3], settings[q][4], settings[q][5],
             settings[q][6]);
      qps.push_back(qp);
      for (int w = 0; w < 4; w++) init_word(qp, word_va(qp, w), {$urandom, $urandom});
    end

    for (int n = 0; n < count; n++) begin
      int q = pick(0, qp_count - 1);
      qp_c qp;
      int choice = pick(0, 99);
      if (q == dead) q = (q + 1) % qp_count;
      qp = qps[q];
      if (n % 50 == 0) $display("resp_rd_spec: cycle %0d: entry %0d of %0d", cycle, n, count);

      // Fail one placement write of the first QP
      if (n == 3 * count / 4) begin
        do_send(qps[0], 1, 1, 0, 1);
        continue;
      end

      // Poison one Read of the last QP
      if (n == count / 2 && dead < 0 && qp_count > 1) begin
        qp = qps[qp_count-1];
        while (model.overwrites_pending_dup(qp)) @(posedge clk);
        while (qp.open_fresh >= qp.max_ird) @(posedge clk);
        wait_cycles(40);
        poison(read_base(qp) + qp.iova_offset + 64'h7_0000 + 700,
               read_base(qp) + qp.iova_offset + 64'h7_0000 + 900);
        do_read(qp, read_base(qp) + 64'h7_0000, 3 * qp.pmtu());
        dead = qp_count - 1;
        continue;
      end

      if (choice < 50) begin
        if (model.open_jobs(qp) >= 24) begin
          do_send(qp, 1, 1);
          continue;
        end
        wait_ird_room(qp);
        // A requester keeps no more new requests outstanding than the ring holds, so a
        // duplicate's entry is not overwritten before its search.
        while (model.overwrites_pending_dup(qp)) @(posedge clk);
        if (choice < 35) begin
          int len;
          int shape = pick(0, 9);
          longint unsigned va = read_base(qp) + longint'(pick(0, 31)) * 64'h1000 + pick(0, 4095);
          len = shape == 0 ? 0 : shape < 4 ? pick(1, 64) : shape < 8 ? pick(65, 2 * qp.pmtu()) :
              pick(1, 3 * qp.pmtu() + 100);
          if (len > 9000) len = 9000;
          do_read(qp, va, len);
        end else begin
          int index = pick(0, 3);
          if (chance(50)) begin
            do_atomic(qp, OP_FETCH_ADD, word_va(qp, index), {$urandom, $urandom}, 0);
          end else begin
            longint unsigned value = model.word_value(word_va(qp, index) + qp.iova_offset);
            do_atomic(qp, OP_CMP_SWAP, word_va(qp, index), {$urandom, $urandom},
                      chance(60) ? value : value + 1);
          end
        end
      end else if (choice >= 96) begin
        // A sequence or RNR NAK at the PSN the responder expects next
        entry_c e = make_entry(KIND_NAK, qp, next_psn[qp.id], cur_msn[qp.id]);
        e.syn = chance(50) ? SYN_NAK_SEQ : 8'(SYN_RNR | pick(0, 31));
        send_entry(qp, e);
      end else if (choice >= 70) begin
        do_send(qp, chance(40), pick(0, 3));
      end else begin
        // Duplicate a recent job or nothing
        entry_c recent[$];
        if (model.open_jobs(qp) >= 24) continue;
        for (int i = qp.entries.size() - 1; i >= 0 && recent.size() < 12; i--)
          if (qp.entries[i].kind == KIND_JOB && qp.entries[i].fresh) recent.push_back(qp.entries[i]);
        if (recent.size() == 0 || choice >= 67) begin
          do_dup_none(qp);
        end else begin
          entry_c original = recent[pick(0, recent.size() - 1)];
          if (original.atomic) do_dup_atomic(qp, original);
          else do_dup_read(qp, original, pick(0, packets_of(qp, original.len) - 1));
        end
      end
      wait_cycles(pick(0, 12));
    end
  endtask
