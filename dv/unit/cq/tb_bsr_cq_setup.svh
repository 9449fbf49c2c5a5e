// Completion engine set-up

  // table writes
  task automatic table_write(logic [2:0] table_id, int index, logic [255:0] entry);
    s_tw_valid <= 1'b1;
    s_tw_data <= '0;
    s_tw_data[`BSR_TW_TABLE] <= table_id;
    s_tw_data[`BSR_TW_INDEX] <= 16'(index);
    s_tw_data[`BSR_TW_DATA] <= entry;
    @(posedge clk);
    while (!s_tw_ready) @(posedge clk);
    s_tw_valid <= 1'b0;
  endtask

  task automatic setup_cq(int c, int log_size, int eqn, bit eq_en);
    logic [255:0] entry;
    entry = '0;
    cq_base[c] = CQ_AREA + 64'(c) * 64'h1_0000 + 64'h40 * 64'($urandom_range(3));
    cq_log[c] = log_size;
    cq_eqn[c] = eqn;
    cq_eq_en[c] = eq_en;
    cq_prod[c] = 0;
    cq_err[c] = 1'b0;
    cq_auto_consume[c] = 1'b1;
    entry[63:0] = cq_base[c];
    entry[68:64] = 5'(log_size);
    entry[77:72] = 6'(eqn);
    entry[80] = 1'b1;
    entry[81] = eq_en;
    table_write(`BSR_TBL_CQ, c, entry);
  endtask

  // Move a CQ while its completions flow. The reference keeps the old ring
  // until the first entry of the new one appears.
  task automatic move_cq_live(int c, int log_size, logic [63:0] base);
    logic [255:0] entry;
    cq_move_base[c] = base;
    cq_move_log[c] = log_size;
    cq_move_pending[c] = 1'b1;
    entry = '0;
    entry[63:0] = base;
    entry[68:64] = 5'(log_size);
    entry[77:72] = 6'(cq_eqn[c]);
    entry[80] = 1'b1;
    entry[81] = cq_eq_en[c];
    table_write(`BSR_TBL_CQ, c, entry);
  endtask

  task automatic setup_eq(int e, int log_size, int vec, bit msix_en);
    logic [255:0] entry;
    entry = '0;
    eq_base[e] = EQ_AREA + 64'(e) * 64'h1_0000 + 64'h10 * 64'($urandom_range(3));
    eq_log[e] = log_size;
    eq_vec[e] = vec;
    eq_prod[e] = 0;
    eq_auto_consume[e] = 1'b1;
    entry[63:0] = eq_base[e];
    entry[68:64] = 5'(log_size);
    entry[77:72] = 6'(vec);
    entry[80] = 1'b1;
    entry[81] = msix_en;
    table_write(`BSR_TBL_EQ, e, entry);
  endtask

  function automatic cr_t make_cr(int c, int qpn, int source);
    cr_t cr;
    cr.cqn   = 12'(c);
    cr.wr_id = wr_id_next;
    wr_id_next++;
    cr.byte_len = $urandom;
    cr.imm = $urandom;
    cr.qpn = 24'(qpn);
    cr.opcode = 8'($urandom_range(4));
    // responder requests with an error status move the QP to ERR, tested on their own
    cr.status = (source == 1) ? `BSR_ST_SUCCESS : 8'($urandom_range(21));
    cr.flags = 8'($urandom_range(1));
    cr.wqe_idx = 16'($urandom);
    cr.wait_en = 1'b0;
    cr.wait_seq = 16'd0;
    cr.source = 2'(source);
    return cr;
  endfunction

  task automatic send_srq_limit(int srqn);
    s_srq_limit_valid <= 1'b1;
    s_srq_limit_srqn  <= 10'(srqn);
    @(posedge clk);
    while (!s_srq_limit_ready) @(posedge clk);
    s_srq_limit_valid <= 1'b0;
  endtask

  task automatic wait_quiet(int limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int s = 0; s < 3; s++) if (cr_q[s].size() > 0 || s_cr_valid[s]) busy = 1'b1;
      for (int c = 0; c < NUM_CQ_USED; c++) if (pending[c].size() > 0 && !cq_err[c]) busy = 1'b1;
      for (int e = 0; e < NUM_EQ_USED; e++) if (expected_events[e].size() > 0) busy = 1'b1;
      if (msix_expected.size() > 0 || db_q.size() > 0) busy = 1'b1;
      if (range_q.size() > 0 || rd_q.size() > 0 || s_range_valid) busy = 1'b1;
      foreach (inflight[i]) if (inflight[i].kind == 2'd0) busy = 1'b1;
      if (cycle - start > limit) begin
        $display(
            "TEST FAILED: not quiet after %0d cycles (msix %0d, doorbells %0d, writes %0d, requests %0d %0d %0d)",
            limit, msix_expected.size(), db_q.size(), inflight.size(), cr_q[0].size(),
            cr_q[1].size(), cr_q[2].size());
        for (int c = 0; c < NUM_CQ_USED; c++) begin
          if (pending[c].size() > 0) $display("  CQ %0d has %0d pending", c, pending[c].size());
        end
        for (int e = 0; e < NUM_EQ_USED; e++) begin
          if (expected_events[e].size() > 0) begin
            $display("  EQ %0d has %0d events expected", e, expected_events[e].size());
          end
        end
        $finish;
      end
    end while (busy);
    repeat (20) @(posedge clk);
  endtask
