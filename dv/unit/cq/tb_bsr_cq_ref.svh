// Completion engine reference

  // CQ arming in the order the CQ pipeline decides its items. A CQE held for
  // pairing is written after a doorbell that the pipeline took behind it, and
  // the arm belongs to the next CQE built, not to the held one.
  bit fire_expected[logic [63:0]];

  always @(posedge clk) begin
    if (!rst && u_dut.u_ring.p1_valid_reg && u_dut.u_ring.p1_cqn_reg < NUM_CQ_USED) begin
      int c;
      c = int'(u_dut.u_ring.p1_cqn_reg);
      if (u_dut.u_ring.p1_kind_reg == 2'd1) begin
        if (u_dut.u_ring.p1_arm_reg[0]) cq_arm_any[c] = 1'b1;
        if (u_dut.u_ring.p1_arm_reg[1]) cq_arm_sol[c] = 1'b1;
      end else if (u_dut.u_ring.p1_kind_reg == 2'd2) begin
        cq_arm_any[c] = 1'b0;
        cq_arm_sol[c] = 1'b0;
      end else if (u_dut.u_ring.write_1) begin
        logic [CR_W-1:0] w;
        logic [7:0] flags;
        bit fire;
        w = u_dut.u_ring.p1_cr_reg;
        flags = w[`BSR_CR_FLAGS];
        fire = cq_eq_en[c] && (cq_arm_any[c] || (cq_arm_sol[c] && flags[`BSR_CQE_FLAG_SOLICITED]));
        fire_expected[w[`BSR_CR_WR_ID]] = fire;
        if (fire) begin
          cq_arm_any[c] = 1'b0;
          cq_arm_sol[c] = 1'b0;
        end
      end
    end
  end

  // one write against the reference rings
  task automatic check_write(logic [63:0] addr, int len, logic [DATA_W-1:0] beat, logic [15:0] seq);
    if (addr >= CQ_AREA && addr < EQ_AREA) begin
      int c;
      c = int'((addr - CQ_AREA) >> 16);
      if (len < 32 || len % 32 != 0 || int'(addr % KEEP_W) + len > KEEP_W) begin
        $display("ERROR: CQ %0d write at %h of length %0d", c, addr, len);
        errors++;
      end
      for (int k = 0; k < len / 32; k++) check_cqe(c, addr + 64'(32 * k), beat, seq);
    end else begin
      check_other_write(addr, len, beat, seq);
    end
  endtask

  // one CQE of a CQ write, which may hold several consecutive entries
  task automatic check_cqe(int c, logic [63:0] addr, logic [DATA_W-1:0] beat, logic [15:0] seq);
    int p;
    logic [255:0] got;
    logic [7:0] flags;
    bit found;
    got = take_bytes(beat, addr, 32);
    found = 1'b0;

    // switch to the new ring at its first entry
    if (cq_move_pending[c] && addr == cq_move_base[c]) begin
      moved_at[c] = cq_prod[c];
      cq_base[c] = cq_move_base[c];
      cq_log[c] = cq_move_log[c];
      cq_prod[c] = 0;
      cq_move_pending[c] = 1'b0;
    end

    p = cq_prod[c];
    if (addr != cq_base[c] + 64'((p % (1 << cq_log[c])) * 32)) begin
      $display("ERROR: CQ %0d entry %0d written at %h", c, p, addr);
      errors++;
    end
    // the entry is the oldest pending request of its source and QP
    for (int i = 0; i < pending[c].size(); i++) begin
      if (pending[c][i].wr_id == got[63:0]) begin
        cr_t cr;
        cr = pending[c][i];
        for (int j = 0; j < i; j++) begin
          if (pending[c][j].source == cr.source && pending[c][j].qpn == cr.qpn) begin
            $display("ERROR: CQ %0d QP %0d written out of order", c, cr.qpn);
            errors++;
          end
        end
        if (got != cqe_bytes(cr, !p[cq_log[c]])) begin
          $display("ERROR: CQ %0d entry %0d is %h, expected %h", c, p, got, cqe_bytes(
                   cr, !p[cq_log[c]]));
          errors++;
        end
        if (cr.wait_en && !after16(s_wr_done_seq, cr.wait_seq)) begin
          $display("ERROR: CQ %0d entry %0d written ahead of write %h completed", c, p, cr.wait_seq);
          errors++;
        end
        pending[c].delete(i);
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      $display("ERROR: CQ %0d entry %0d holds unknown wr_id %h", c, p, got[63:0]);
      errors++;
    end
    if (cq_err[c]) begin
      $display("ERROR: CQ %0d written while in error", c);
      errors++;
    end
    // the CQE that fires the event is the one its EQE must follow
    flags = got[`BSR_CQE_FLAGS];
    if (found && fire_expected.exists(got[63:0]) && fire_expected[got[63:0]]) begin
      event_cqe_seq[c] = seq;
    end
    if (fire_expected.exists(got[63:0])) fire_expected.delete(got[63:0]);
    cq_prod[c]++;
    cq_written[c]++;
    cqe_total++;
    cqe_log.push_back(got[63:0]);
    // software returns entries a quarter ring at a time
    if (cq_auto_consume[c] && (cq_prod[c] % (1 << (cq_log[c] < 2 ? 0 : cq_log[c] - 2))) == 0) begin
      db_q.push_back(doorbell(0, c, cq_prod[c], 2'b00));
    end
  endtask

  function automatic bit srq_kind(logic [31:0] ev);
    return ev[31:24] == `BSR_EQE_SRQ_LAST_WQE || ev[31:24] == `BSR_EQE_SRQ_LIMIT;
  endfunction

  // EQE and MSI-X writes
  task automatic check_other_write(logic [63:0] addr, int len, logic [DATA_W-1:0] beat,
                                   logic [15:0] seq);
    if (addr >= EQ_AREA && addr < MSIX_AREA) begin
      int e;
      int p;
      logic [127:0] got;
      logic [127:0] want;
      e   = int'((addr - EQ_AREA) >> 16);
      p   = eq_prod[e];
      got = take_bytes(beat, addr, 16);
      if (len != 16 || addr != eq_base[e] + 64'((p % (1 << eq_log[e])) * 16)) begin
        $display("ERROR: EQ %0d entry %0d written at %h length %0d", e, p, addr, len);
        errors++;
      end
      if (expected_events[e].size() == 0) begin
        $display("ERROR: EQ %0d unexpected entry %h", e, got);
        errors++;
      end else begin
        logic [31:0] ev;
        int take;
        // Last-WQE and limit events come from two units, so either kind may pass the other on
        // EQ 0. Each kind keeps its own order.
        take = 0;
        for (int k = 0; k < expected_events[e].size() && srq_kind(expected_events[e][k]); k++) begin
          if ({got[7:0], got[32+:24]} == expected_events[e][k]) begin
            take = k;
            break;
          end
          if (got[7:0] == expected_events[e][k][31:24]) break;
        end
        if (take != 0) $display("cq: EQ %0d event %h passed %0d SRQ events of the other kind", e, got[63:0], take);
        ev = expected_events[e][take];
        expected_events[e].delete(take);
        want = '0;
        want[7:0] = ev[31:24];
        want[32+:24] = ev[23:0];
        want[120] = !p[eq_log[e]];
        if (got != want) begin
          $display("ERROR: EQ %0d entry %0d is %h, expected %h", e, p, got, want);
          errors++;
        end
        // a completion event follows its CQE's write
        if (ev[31:24] == 8'd0 && !after16(s_wr_done_seq, event_cqe_seq[ev[11:0]])) begin
          $display("ERROR: EQE for CQ %0d written ahead of its CQE completed", ev[11:0]);
          errors++;
        end
      end
      eq_prod[e]++;
      last_eqe_seq[e] = seq;
      eqe_total++;
      if (eq_auto_consume[e]) db_q.push_back(doorbell(1, e, eq_prod[e], 2'b00));
    end else if (addr >= MSIX_AREA) begin
      int v;
      v = int'((addr - MSIX_AREA) >> 8);
      if (msix_expected.size() == 0 || msix_expected[0] != v) begin
        $display("ERROR: unexpected MSI-X write for vector %0d", v);
        errors++;
      end else begin
        void'(msix_expected.pop_front());
        if (len != 4 || take_bytes(beat, addr, 4) != {224'd0, msix_table[v][95:64]}) begin
          $display("ERROR: MSI-X write for vector %0d has wrong data", v);
          errors++;
        end
        if (addr != msix_table[v][63:0]) begin
          $display("ERROR: MSI-X write for vector %0d at %h, the entry holds %h", v, addr,
                   msix_table[v][63:0]);
          errors++;
        end
        if (!after16(s_wr_done_seq, last_eqe_seq[eq_of_vec(v)])) begin
          $display("ERROR: MSI-X write for vector %0d ahead of its EQE completed", v);
          errors++;
        end
      end
      msix_seen++;
    end else begin
      $display("ERROR: write to %h outside every ring", addr);
      errors++;
    end
  endtask

  function automatic int eq_of_vec(int v);
    for (int e = 0; e < NUM_EQ_USED; e++) if (eq_vec[e] == v) return e;
    return 0;
  endfunction
