// Merged CQE writes

  localparam int LANES = KEEP_W / 32;
  localparam int MERGE_LATENCY_LIMIT = 6;

  // CQ writes seen while a check runs
  typedef struct {
    int          cqn;
    logic [63:0] addr;
    int          len;
    longint      at;
  } cq_write_t;

  cq_write_t merge_log[$];
  bit merge_watch = 1'b0;
  longint accepted_at[logic [63:0]];
  longint worst_latency = 0;
  int cq_writes_seen = 0;
  int merged_seen = 0;

  // Record when each request is taken and when its entry is written
  always @(posedge clk) begin
    if (!rst) begin
      for (int s = 0; s < 3; s++) begin
        if (s_cr_valid[s] && s_cr_ready[s]) begin
          logic [CR_W-1:0] word;
          word = s_cr_data[s*CR_W+:CR_W];
          accepted_at[word[`BSR_CR_WR_ID]] = cycle;
        end
      end
      if (m_wr_req_valid && m_wr_req_ready && m_wr_req_addr >= CQ_AREA && m_wr_req_addr < EQ_AREA) begin
        for (int k = 0; k < int'(m_wr_req_len) / 32; k++) begin
          logic [63:0] wr_id;
          wr_id = take_bytes(m_wr_req_data, m_wr_req_addr + 64'(32 * k), 32);
          if (merge_watch && accepted_at.exists(wr_id) && cycle - accepted_at[wr_id] > worst_latency) begin
            worst_latency = cycle - accepted_at[wr_id];
          end
          accepted_at.delete(wr_id);
        end
        cq_writes_seen++;
        if (m_wr_req_len > 32) merged_seen++;
        if (merge_watch) begin
          merge_log.push_back('{int'((m_wr_req_addr - CQ_AREA) >> 16), m_wr_req_addr,
                                int'(m_wr_req_len), cycle});
        end
      end
    end
  end

  function automatic int merged_writes();
    int n = 0;
    foreach (merge_log[i]) if (merge_log[i].len > 32) n++;
    return n;
  endfunction

  function automatic int widest_write();
    int n = 0;
    foreach (merge_log[i]) if (merge_log[i].len / 32 > n) n = merge_log[i].len / 32;
    return n;
  endfunction

  // Hold the write port, queue requests, then let it go
  task automatic burst_held(int hold_cycles);
    wr_ready_pct = 0;
    repeat (hold_cycles) @(posedge clk);
    wr_ready_pct = 100;
  endtask

  // Move a CQ to a new base and size, with its first entry in a chosen lane
  task automatic move_cq(int c, int log_size, int lane);
    logic [255:0] entry;
    cq_base[c] = CQ_AREA + 64'(c) * 64'h1_0000 + 64'h800 + 64'(32 * lane);
    cq_log[c] = log_size;
    cq_prod[c] = 0;
    cq_err[c] = 1'b0;
    cq_arm_any[c] = 1'b0;
    cq_arm_sol[c] = 1'b0;
    entry = '0;
    entry[63:0] = cq_base[c];
    entry[68:64] = 5'(log_size);
    entry[77:72] = 6'(cq_eqn[c]);
    entry[80] = 1'b1;
    entry[81] = cq_eq_en[c];
    table_write(`BSR_TBL_CQ, c, entry);
  endtask

  task automatic merge_checks();
    int drops_before;
    int entries;
    int other_writes;

    $display("cq merge: random traffic merged %0d of %0d CQ writes", merged_seen, cq_writes_seen);
    if (merged_seen == 0) begin
      $display("ERROR: random traffic with a slow write port merged no CQ write");
      errors++;
    end
    other_writes = other_write_pct;
    other_write_pct = 0;
    cr_valid_pct = 100;
    wr_ready_pct = 100;

    $display("cq merge: at light load every CQE is written alone and without delay");
    merge_log.delete();
    worst_latency = 0;
    merge_watch = 1'b1;
    for (int i = 0; i < 24; i++) begin
      cr_q[i % 2].push_back(make_cr(5, 30 + i, i % 2));
      repeat (12) @(posedge clk);
    end
    wait_quiet(5000);
    merge_watch = 1'b0;
    $display("cq merge: %0d writes, longest request to write %0d cycles", merge_log.size(),
             worst_latency);
    if (merged_writes() != 0 || worst_latency > MERGE_LATENCY_LIMIT) begin
      $display("ERROR: light load merged %0d writes, latency %0d cycles", merged_writes(),
               worst_latency);
      errors++;
    end

    $display("cq merge: a held write port merges consecutive entries of one CQ");
    wait_quiet(5000);
    move_cq(5, 6, 0);
    merge_log.delete();
    merge_watch = 1'b1;
    // a CQE of CQ 7 takes the write register, so CQ 5 entry 0 opens the waiting write
    cr_q[0].push_back(make_cr(7, 40, 0));
    for (int i = 0; i < 16; i++) cr_q[0].push_back(make_cr(5, 41 + i % 3, 0));
    burst_held(60);
    wait_quiet(5000);
    merge_watch = 1'b0;
    $display("cq merge: 16 CQEs in %0d writes, widest %0d entries", merge_log.size(),
             widest_write());
    if (merged_writes() == 0 || widest_write() != LANES) begin
      $display("ERROR: held port gave %0d merged writes, widest %0d entries", merged_writes(),
               widest_write());
      errors++;
    end

    $display("cq merge: a held write starts at any position of its beat and ends at the beat end");
    for (int start = 0; start < LANES; start++) begin
      for (int ready = LANES - start; ready >= LANES - start - 1 && ready >= 1; ready--) begin
        wait_quiet(5000);
        move_cq(5, 6, start);
        merge_log.delete();
        merge_watch = 1'b1;
        cr_q[0].push_back(make_cr(7, 45, 0));
        for (int i = 0; i < ready; i++) cr_q[0].push_back(make_cr(5, 46, 0));
        burst_held(40);
        wait_quiet(5000);
        merge_watch = 1'b0;
        entries = 0;
        foreach (merge_log[i]) begin
          if (merge_log[i].cqn == 5 && merge_log[i].addr == cq_base[5]) entries = merge_log[i].len / 32;
        end
        $display("cq merge: first entry at position %0d, %0d ready, first write of %0d entries", start,
                 ready, entries);
        if (entries != ready) begin
          $display("ERROR: write from position %0d held %0d entries, expected %0d", start, entries,
                   ready);
          errors++;
        end
      end
    end

    $display("cq merge: odd first lane and ring wrap never cross a beat or the ring end");
    wait_quiet(5000);
    move_cq(4, 2, 1);
    merge_log.delete();
    merge_watch = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 3; i++) cr_q[0].push_back(make_cr(4, 50, 0));
      burst_held(40);
      wait_quiet(5000);
    end
    merge_watch = 1'b0;
    foreach (merge_log[i]) begin
      logic [63:0] ring_end;
      ring_end = cq_base[4] + 64'(32 << cq_log[4]);
      if (merge_log[i].addr + 64'(merge_log[i].len) > ring_end) begin
        $display("ERROR: CQ 4 write at %h of %0d bytes runs past the ring end", merge_log[i].addr,
                 merge_log[i].len);
        errors++;
      end
    end
    if (merged_writes() == 0) begin
      $display("ERROR: CQ 4 with its first entry in lane 1 never merged");
      errors++;
    end

    $display("cq merge: entries of two CQs never share a write");
    merge_log.delete();
    merge_watch = 1'b1;
    for (int i = 0; i < 12; i++) cr_q[0].push_back(make_cr(i % 2 ? 7 : 5, 60, 0));
    burst_held(50);
    wait_quiet(5000);
    merge_watch = 1'b0;
    if (merged_writes() != 0) begin
      $display("ERROR: alternating CQs merged %0d writes", merged_writes());
      errors++;
    end

    $display("cq merge: a CQE that raises an event ends its write");
    wait_quiet(5000);
    move_cq(1, 4, 0);
    db_q.push_back(doorbell(1, 1, eq_prod[1], 2'b01));
    db_q.push_back(doorbell(0, 1, 0, 2'b01));
    wait_quiet(5000);
    merge_log.delete();
    merge_watch = 1'b1;
    // one CQE on CQ 5 occupies the write register, so the next four meet in the merge stage
    cr_q[0].push_back(make_cr(7, 70, 0));
    for (int i = 0; i < 4; i++) cr_q[0].push_back(make_cr(1, 71, 0));
    expected_events[1].push_back({8'd0, 24'd1});
    msix_expected.push_back(3);
    burst_held(50);
    wait_quiet(5000);
    merge_watch = 1'b0;
    foreach (merge_log[i]) begin
      if (merge_log[i].cqn == 1 && merge_log[i].addr == cq_base[1] && merge_log[i].len != 32) begin
        $display("ERROR: the CQE that raised the event shares a write of %0d bytes",
                 merge_log[i].len);
        errors++;
      end
    end

    $display("cq merge: a failed merged write puts the CQ in error once");
    wait_quiet(5000);
    move_cq(3, 4, 0);
    cr_q[0].push_back(make_cr(7, 80, 0));
    cr_q[0].push_back(make_cr(3, 81, 0));
    cr_q[0].push_back(make_cr(3, 81, 0));
    err_addr.push_back(cq_base[3] + 64'd32);
    expected_events[0].push_back({8'd2, 24'd3});
    merge_log.delete();
    merge_watch = 1'b1;
    burst_held(40);
    wait_quiet(20000);
    merge_watch = 1'b0;
    cq_err[3] = 1'b1;
    drops_before = drops;
    cr_q[0].push_back(make_cr(3, 81, 0));
    repeat (300) @(posedge clk);
    if (drops - drops_before != 1 || err_addr.size() != 0) begin
      $display("ERROR: failed merged write left %0d drops and %0d unmatched errors", drops - drops_before,
               err_addr.size());
      errors++;
    end
    entries = 0;
    foreach (merge_log[i]) if (merge_log[i].cqn == 3) entries = merge_log[i].len / 32;
    if (entries != 2) begin
      $display("ERROR: the failed CQ 3 write held %0d entries, expected 2", entries);
      errors++;
    end
    pending[3].delete();
    move_cq(3, 4, 0);
    wait_quiet(5000);
    other_write_pct = other_writes;
  endtask
