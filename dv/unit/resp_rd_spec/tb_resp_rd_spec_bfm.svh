// Host, translation and encapsulation models

  //--------------------------------------------------------------------------
  // Host memory

  byte unsigned host_mem[longint unsigned];

  function automatic byte unsigned host_byte(longint unsigned address);
    if (host_mem.exists(address)) return host_mem[address];
    if (in_ring_area(address)) return 8'h00;
    return pattern_byte(address);
  endfunction

  function automatic void host_word(longint unsigned address, longint unsigned value);
    for (int b = 0; b < 8; b++) host_mem[address+b] = byte'(value >> (8 * b));
  endfunction

  function automatic longint unsigned host_word_value(longint unsigned address);
    longint unsigned value = 0;
    for (int b = 7; b >= 0; b--) value = (value << 8) | host_byte(address + b);
    return value;
  endfunction

  //--------------------------------------------------------------------------
  // Host writes
  //
  // Placement writes of the receive side and writes of the unit share one
  // numbering, as they do in the host master.

  typedef struct {
    longint due;
    bit hold;
    bit unit;
    bit complete;
    bit error;
    logic [7:0] tag;
    longint unsigned address;
    int len;
    int order;
    byte unsigned data[$];
  } write_t;

  write_t writes[int];
  int first_write = 0;
  int write_next = 0;
  int write_done = 0;
  int place_slots[$];
  int place_psns[$];
  int place_msns[$];
  longint unsigned bad_write_lo[$];
  longint unsigned bad_write_hi[$];
  int failed_write = -1;
  int failed_place = -1;
  bit place_error_next = 0;
  int perr_count = 0;
  bit place_hold_next = 0;
  int last_placed = -1;
  bit place_now = 0;
  int value_write_total = 0;

  assign wr_next_seq = write_next[15:0];
  assign wr_done_seq = write_done[15:0];

  function automatic bit write_pending_at(longint unsigned address);
    foreach (writes[n])
      if (writes[n].unit && !writes[n].complete && writes[n].address == address) return 1;
    return 0;
  endfunction

  function automatic bit other_write_pending(longint unsigned address);
    foreach (writes[n])
      if (writes[n].unit && !writes[n].complete && writes[n].len == 8 && writes[n].address != address)
        return 1;
    return 0;
  endfunction

  // A ring write of an entry that arrived before entry `floor` of the QP is still pending
  function automatic bit ring_write_pending(longint unsigned base, int floor);
    foreach (writes[n])
      if (writes[n].unit && !writes[n].complete && writes[n].address >= base &&
          writes[n].address < base + RING_AREA && writes[n].order >= 0 && writes[n].order < floor)
        return 1;
    return 0;
  endfunction

  function automatic void release_write(int number);
    if (writes.exists(number)) writes[number].hold = 0;
  endfunction

  function automatic void unit_write(longint unsigned address, int len, logic [DATA_W-1:0] data,
                                     logic [7:0] tag);
    write_t w;
    byte unsigned bytes[$];
    w.due = cycle + pick(write_latency_min, write_latency_max);
    w.hold = 0;
    w.unit = 1;
    w.complete = 0;
    w.tag = tag;
    w.error = 0;
    foreach (bad_write_lo[i]) if (address < bad_write_hi[i] && address + len > bad_write_lo[i]) w.error = 1;
    w.address = address;
    w.len = len;
    w.order = -1;
    if (len < 1 || (address % KEEP_W) + len > KEEP_W)
      fail($sformatf("write of %0d bytes at 0x%016h does not fit one beat", len, address));
    for (int i = 0; i < len; i++) bytes.push_back(data[((address + i) % KEEP_W)*8+:8]);
    w.data = bytes;
    if (in_ring_area(address)) w.order = model.ring_write(address, len, bytes, write_next & 16'hFFFF);
    writes[write_next] = w;
    write_next++;
    if (!in_ring_area(address)) begin
      longint unsigned value = 0;
      for (int b = len - 1; b >= 0; b--) value = (value << 8) | bytes[b];
      value_write_total++;
      model.value_write(address, len, value);
    end
  endfunction

  always @(posedge clk) begin
    wnote_valid <= 1'b0;
    if (rst) begin
      writes.delete();
      failed_write = -1;
      failed_place = -1;
      ring_wr_err_valid <= 1'b0;
      wr_err_valid <= 1'b0;
      write_next = first_write;
      write_done = first_write;
      place_slots.delete();
      place_psns.delete();
      place_msns.delete();
      place_now = 0;
      wr_req_ready <= 1'b0;
    end else begin
      // Number this cycle's write
      if (place_now && place_slots.size() != 0) begin
        automatic write_t w;
        w.due = cycle + pick(write_latency_min, write_latency_max);
        w.hold = place_hold_next;
        w.unit = 0;
        w.complete = 0;
        w.error = place_error_next;
        place_error_next = 0;
        w.address = 0;
        w.len = 0;
        place_hold_next = 0;
        writes[write_next] = w;
        wnote_valid <= 1'b1;
        wnote_seq <= write_next[15:0];
        model.write_slot[write_next & 16'hFFFF] = place_slots[0];
        model.write_psn[write_next & 16'hFFFF] = place_psns[0];
        model.write_msn[write_next & 16'hFFFF] = place_msns[0];
        wnote_slot <= place_slots.pop_front();
        wnote_psn <= place_psns.pop_front();
        wnote_msn <= place_msns.pop_front();
        last_placed = write_next;
        write_next++;
      end else if (wr_req_valid && wr_req_ready) begin
        unit_write(wr_req_addr, int'(wr_req_len), wr_req_data, wr_req_tag);
      end

      // Complete a failed write when the unit takes its error
      if (ring_wr_err_valid && ring_wr_err_ready) begin
        writes[failed_write].complete = 1;
        failed_write = -1;
        ring_wr_err_valid <= 1'b0;
      end

      if (wr_err_valid && wr_err_ready) begin
        writes[failed_place].complete = 1;
        failed_place = -1;
        wr_err_valid <= 1'b0;
      end

      // Offer the error of a failed placement write
      if (failed_place < 0) begin
        foreach (writes[n]) begin
          if (failed_place < 0 && !writes[n].unit && writes[n].error && !writes[n].complete &&
              !writes[n].hold && writes[n].due <= cycle) begin
            failed_place = n;
            wr_err_valid <= 1'b1;
            wr_err_seq <= n[15:0];
            model.placement_error(n & 16'hFFFF);
            $display("resp_rd_spec: cycle %0d: SLVERR on placement write %0d", cycle, n);
          end
        end
      end

      // Offer the error of a failed write of the unit
      if (failed_write < 0) begin
        foreach (writes[n]) begin
          if (failed_write < 0 && writes[n].unit && writes[n].error && !writes[n].complete &&
              !writes[n].hold && writes[n].due <= cycle) begin
            failed_write = n;
            ring_wr_err_valid <= 1'b1;
            ring_wr_err_seq <= n[15:0];
            ring_wr_err_tag <= writes[n].tag;
            $display("resp_rd_spec: cycle %0d: SLVERR on write %0d at 0x%016h", cycle, n,
                     writes[n].address);
          end
        end
      end

      // Complete writes into memory
      foreach (writes[n]) begin
        if (!writes[n].complete && !writes[n].error && !writes[n].hold && writes[n].due <= cycle) begin
          writes[n].complete = 1;
          for (int i = 0; i < writes[n].len; i++)
            host_mem[writes[n].address+i] = writes[n].data[i];
        end
      end
      if (writes.exists(write_done) && writes[write_done].complete) begin
        writes.delete(write_done);
        write_done++;
      end

      place_now = place_slots.size() != 0 && chance(70);
      wr_req_ready <= !place_now && chance(aw_pct);
    end
  end

  //--------------------------------------------------------------------------
  // Translation

  typedef struct {
    longint due;
    longint unsigned iova;
    int page_left;
    logic [7:0] tag;
    logic [`BSR_MCHK_W-1:0] status;
    int qpn;
  } check_t;

  typedef struct {
    int qp;
    longint unsigned iova;
    int len;
  } chunk_t;

  check_t checks[$];
  chunk_t chunks[$];
  int check_count = 0;

  always @(posedge clk) begin
    if (rst) begin
      checks.delete();
      chunks.delete();
      mres_valid <= 1'b0;
      mchk_ready <= 1'b0;
    end else begin
      if (mchk_valid && mchk_ready) begin
        automatic qp_c qp = model.qp_by_qpn(int'(mchk_qpn));
        automatic check_t c;
        check_count++;
        if (qp == null) begin
          fail($sformatf("translation request for unknown QPN 0x%04h", mchk_qpn));
        end else begin
          automatic longint unsigned iova = mchk_va + qp.iova_offset;
          if (mchk_key !== qp.rkey) fail($sformatf("translation key 0x%08h, QP key 0x%08h", mchk_key, qp.rkey));
          if (mchk_pd !== qp.pd) fail($sformatf("translation PD 0x%06h, QP PD 0x%06h", mchk_pd, qp.pd));
          if (mchk_access !== 4'b0010 && mchk_access !== 4'b1000)
            fail($sformatf("translation access 0x%01h is neither remote read nor remote atomic", mchk_access));
          if (mchk_access === 4'b1000 && mchk_len !== 32'd8)
            fail($sformatf("atomic translation of %0d bytes", mchk_len));
          if (mchk_tag[`BSR_MCHK_TAG_RSP] !== 1'b1) fail("translation tag bit 7 is clear");
          if (mchk_len > 4096 || (mchk_va % 4096) + mchk_len > 4096)
            fail($sformatf("translation chunk 0x%016h + %0d crosses 4 KB", mchk_va, mchk_len));
          c.due = cycle + pick(check_latency_min, check_latency_max);
          c.iova = iova;
          c.page_left = 4096 - int'(iova % 4096);
          c.tag = mchk_tag;
          c.status = `BSR_MCHK_OK;
          c.qpn = int'(mchk_qpn);
          if (model.refused(iova, iova + mchk_len)) begin
            c.status = `BSR_MCHK_BOUNDS;
            c.iova = 0;
            c.page_left = 0;
          end else begin
            chunks.push_back('{qp.id, iova, int'(mchk_len)});
          end
          checks.push_back(c);
          if (chunks.size() > 4096) void'(chunks.pop_front());
        end
      end
      if (mres_valid && mres_ready) mres_valid <= 1'b0;
      // Return results in request order per QPN, in any order between QPNs
      if ((!mres_valid || mres_ready) && checks.size() != 0) begin
        automatic int heads[$];
        automatic int index;
        automatic check_t c;
        foreach (checks[i]) begin
          automatic bit first = 1;
          for (int j = 0; j < i; j++) if (checks[j].qpn == checks[i].qpn) first = 0;
          if (first && checks[i].due <= cycle) heads.push_back(i);
        end
        if (heads.size() != 0) begin
          index = heads[$urandom % heads.size()];
          c = checks[index];
          checks.delete(index);
          mres_valid <= 1'b1;
          mres_status <= c.status;
          mres_iova <= c.iova;
          mres_page_left <= 22'(c.page_left);
          mres_tag <= c.tag;
        end
      end
      mchk_ready <= chance(mchk_pct);
    end
  end

  //--------------------------------------------------------------------------
  // Host reads

  typedef struct {
    longint due;
    bit ring;
    longint unsigned address;
    int len;
    logic [7:0] tag;
    int beats;
    int next_beat;
    int err_beat;
    byte unsigned data[$];
  } read_t;

  read_t reads[$];
  longint unsigned poison_lo[$];
  longint unsigned poison_hi[$];
  int payload_reads = 0;
  int ring_reads = 0;
  int atomic_reads = 0;
  int atomic_overlap = 0;
  int atomic_read_count[longint unsigned];

  function automatic bit read_poisoned(longint unsigned lo, longint unsigned hi);
    foreach (poison_lo[i]) if (lo < poison_hi[i] && hi > poison_lo[i]) return 1;
    return 0;
  endfunction

  function automatic void poison(longint unsigned lo, longint unsigned hi);
    poison_lo.push_back(lo);
    poison_hi.push_back(hi);
    model.poison_lo.push_back(lo);
    model.poison_hi.push_back(hi);
  endfunction

  function automatic void fail_writes(longint unsigned lo, longint unsigned hi);
    bad_write_lo.push_back(lo);
    bad_write_hi.push_back(hi);
    model.bad_write_lo.push_back(lo);
    model.bad_write_hi.push_back(hi);
  endfunction

  function automatic void clear_poison();
    poison_lo.delete();
    poison_hi.delete();
    model.poison_lo.delete();
    model.poison_hi.delete();
    bad_write_lo.delete();
    bad_write_hi.delete();
    model.bad_write_lo.delete();
    model.bad_write_hi.delete();
  endfunction

  function automatic read_t new_read(bit ring, longint unsigned address, int len, logic [7:0] tag);
    read_t r;
    longint unsigned first = address / KEEP_W;
    r.ring = ring;
    r.address = address;
    r.len = len;
    r.tag = tag;
    r.beats = int'((address + len - 1) / KEEP_W - first) + 1;
    r.next_beat = 0;
    r.due = cycle + pick(read_latency_min, read_latency_max);
    if (address < slow_hi && address + len > slow_lo) r.due = cycle + slow_latency;
    r.err_beat = read_poisoned(address, address + len) ? pick(0, r.beats - 1) : r.beats;
    for (int i = 0; i < r.beats * KEEP_W; i++) r.data.push_back(host_byte(first * KEEP_W + i));
    return r;
  endfunction

  function automatic void check_payload_read(longint unsigned address, int len);
    bit covered = 0;
    payload_reads++;
    if (len < 1 || len > 4096) fail($sformatf("payload read of %0d bytes", len));
    if ((address % 4096) + len > 4096) fail($sformatf("payload read 0x%016h + %0d crosses 4 KB", address, len));
    for (int i = chunks.size() - 1; i >= 0; i--) begin
      if (address >= chunks[i].iova && address + len <= chunks[i].iova + chunks[i].len) begin
        qp_c qp = model.qps[chunks[i].qp];
        entry_c job = model.job_at(qp, address - qp.iova_offset);
        covered = 1;
        if (job != null && !seq_passed(job.seq, write_done & 16'hFFFF))
          fail($sformatf("payload read at 0x%016h before write %0d of its QP was done", address, job.seq));
        break;
      end
    end
    if (!covered) fail($sformatf("payload read 0x%016h + %0d is outside every translated chunk", address, len));
  endfunction

  function automatic void check_ring_client_read(longint unsigned address, int len);
    if (in_ring_area(address)) begin
      qp_c qp = model.qp_by_qpn(int'((address - RESP_BASE) / RING_AREA));
      ring_reads++;
      if (len != RING_BYTES || address % RING_AREA != 0)
        fail($sformatf("ring read of %0d bytes at 0x%016h", len, address));
      // Entries that arrive after the duplicate may still be in flight.
      if (qp != null && qp.dup_floor.size() != 0 && ring_write_pending(address, qp.dup_floor.pop_front()))
        fail($sformatf("ring read at 0x%016h before an earlier entry write has completed", address));
      return;
    end
    atomic_reads++;
    if (!atomic_read_count.exists(address)) atomic_read_count[address] = 0;
    atomic_read_count[address]++;
    if (len != 8 || address % 8 != 0) fail($sformatf("atomic read of %0d bytes at 0x%016h", len, address));
    if (write_pending_at(address))
      fail($sformatf("atomic read at 0x%016h before the earlier write there has its B response", address));
    if (other_write_pending(address)) atomic_overlap++;
    begin
      entry_c job;
      qp_c owner = model.atomic_owner(address, job);
      if (owner != null && ring_write_pending(owner.ring_base(), job.index))
        fail($sformatf("atomic read at 0x%016h before an earlier ring entry write of QP 0x%04h completed",
                       address, owner.qpn));
      if (owner != null && !seq_passed(job.seq, write_done & 16'hFFFF))
        fail($sformatf("atomic read at 0x%016h before write %0d of its QP was done", address, job.seq));
    end
    foreach (reads[i]) if (reads[i].ring && !in_ring_area(reads[i].address)) atomic_overlap++;
  endfunction

  always @(posedge clk) begin
    pay_rd_valid <= 1'b0;
    ring_rd_valid <= 1'b0;
    rd_last <= 1'b0;
    rd_err <= 1'b0;
    if (rst) begin
      reads.delete();
      pay_req_ready <= 1'b0;
      ring_req_ready <= 1'b0;
    end else begin
      if (pay_req_valid && pay_req_ready) begin
        check_payload_read(pay_req_addr, int'(pay_req_len));
        reads.push_back(new_read(0, pay_req_addr, int'(pay_req_len), pay_req_tag));
      end
      if (ring_req_valid && ring_req_ready) begin
        check_ring_client_read(ring_req_addr, int'(ring_req_len));
        reads.push_back(new_read(1, ring_req_addr, int'(ring_req_len), ring_req_tag));
      end

      // Send one beat of a due read
      begin
        automatic int candidates[$];
        // Reads of one client and tag share an AXI ID in the host master, so they return in
        // issue order and one after the other.
        foreach (reads[i]) begin
          automatic bit behind = 0;
          for (int k = 0; k < i; k++)
            if (reads[k].ring == reads[i].ring && reads[k].tag == reads[i].tag) behind = 1;
          if (reads[i].due <= cycle && !behind) candidates.push_back(i);
        end
        if (candidates.size() != 0) begin
          automatic int index = read_interleave ? candidates[$urandom % candidates.size()] : candidates[0];
          automatic int beat = reads[index].next_beat;
          automatic logic [DATA_W-1:0] data;
          for (int b = 0; b < KEEP_W; b++)
            data[b*8+:8] = beat >= reads[index].err_beat ? 8'hEE : reads[index].data[beat*KEEP_W+b];
          pay_rd_valid <= !reads[index].ring;
          ring_rd_valid <= reads[index].ring;
          rd_data <= data;
          rd_tag <= reads[index].tag;
          rd_last <= beat == reads[index].beats - 1;
          rd_err <= beat >= reads[index].err_beat;
          reads[index].next_beat++;
          if (reads[index].next_beat == reads[index].beats) reads.delete(index);
        end
      end

      pay_req_ready <= chance(pay_ar_pct);
      ring_req_ready <= chance(ring_ar_pct);
    end
  end

  //--------------------------------------------------------------------------
  // Encapsulation

  td_t td_log[$];
  int td_busy = 0;
  int pins_returned = 0;
  int pins_given = 0;
  int slot_pins[int];

  initial begin
    forever begin
      @(posedge clk);
      td_ready <= 1'b0;
      if (rst) continue;
      if (td_valid && td_ready) begin
        automatic td_t d;
        automatic int first_beat;
        automatic int beats;
        automatic byte unsigned bytes[$];
        automatic bit lost = 0;
        td_busy = 1;
        d.slot = int'(td_data[`BSR_TD_SLOT]);
        d.opcode = td_data[`BSR_PH_OPCODE];
        d.psn = int'(td_data[`BSR_PH_PSN]);
        d.syn = td_data[`BSR_PH_SYN];
        d.msn = int'(td_data[`BSR_PH_MSN]);
        d.paylen = int'(td_data[`BSR_PH_PAYLEN]);
        d.payoff = int'(td_data[`BSR_PH_PAYOFF]);
        d.orig = td_data[`BSR_PH_ORIG];
        d.pin_release = td_data[`BSR_TD_PIN_REL];
        d.cycle = cycle;
        first_beat = (d.payoff / KEEP_W) % ROWS;
        beats = d.paylen == 0 ? 0 : ((d.payoff % KEEP_W) + d.paylen + KEEP_W - 1) / KEEP_W;

        // Read the payload beats
        if ($test$plusargs("trace")) $display("resp_rd_spec: cycle %0d: slot %0d %s", cycle, d.slot, model.show(d));
        for (int step = 0; step < beats + 2 && beats != 0; step++) begin
          if (step < beats) begin
            txbuf_rd_valid <= 1'b1;
            txbuf_rd_addr <= BEAT_AW'((first_beat + step) % ROWS);
          end else begin
            txbuf_rd_valid <= 1'b0;
          end
          @(posedge clk);
          if (rst) begin
            lost = 1;
            break;
          end
          if (step >= 2) begin
            for (int b = 0; b < KEEP_W; b++) bytes.push_back(txbuf_rd_data[b*8+:8]);
          end
        end
        txbuf_rd_valid <= 1'b0;
        if (lost || rst) begin
          td_busy = 0;
          continue;
        end
        for (int i = 0; i < d.paylen; i++) d.data.push_back(bytes[(d.payoff % KEEP_W)+i]);
        td_done <= 1'b1;
        @(posedge clk);
        td_done <= 1'b0;
        if (d.pin_release) begin
          pins_returned++;
          if (!slot_pins.exists(d.slot)) slot_pins[d.slot] = 0;
          slot_pins[d.slot] = slot_pins[d.slot] - 1;
        end
        td_log.push_back(d);
        count_nak(d);
        model.take(d, write_done & 16'hFFFF);
        td_busy = 0;
      end
      td_ready <= !td_hold && chance(td_pct);
    end
  end

  // Take pins and QP errors
  always @(posedge clk) begin
    if (rst) begin
      pin_ready <= 1'b0;
      qperr_ready <= 1'b0;
    end else begin
      if (pin_valid && pin_ready) begin
        pins_returned++;
        if (!slot_pins.exists(int'(pin_slot))) slot_pins[int'(pin_slot)] = 0;
        slot_pins[int'(pin_slot)] = slot_pins[int'(pin_slot)] - 1;
        if (model.qp_by_slot(int'(pin_slot)) == null) fail($sformatf("pin released for unknown slot %0d", pin_slot));
      end
      if (qperr_valid && qperr_ready) begin
        automatic qp_c qp = model.qp_by_qpn(int'(qperr_qpn));
        $display("resp_rd_spec: cycle %0d: QP error for QPN 0x%04h", cycle, qperr_qpn);
        if (qp == null) fail($sformatf("QP error for unknown QPN 0x%04h", qperr_qpn));
        else qp.qperr_seen++;
      end
      pin_ready <= chance(pin_pct);
      qperr_ready <= chance(qperr_pct);
    end
  end

  // Log placement errors reported by the unit
  always @(posedge clk) begin
    if (!rst && perr_valid) begin
      perr_count++;
      $display("resp_rd_spec: cycle %0d: placement error reported for slot %0d, write %0d", cycle,
               perr_slot, perr_seq);
    end
  end

  // Count NAK statistics
  int stat_counts[3];
  int nak_counts[3];
  always @(posedge clk) begin
    if (rst) begin
      stat_counts = '{0, 0, 0};
    end else begin
      if (stat_nak_seq) stat_counts[0]++;
      if (stat_rnr) stat_counts[1]++;
      if (stat_nak_err) stat_counts[2]++;
    end
  end

  function automatic void count_nak(td_t d);
    if (d.opcode != OP_ACK) return;
    if (d.syn == 8'h60) nak_counts[0]++;
    else if (d.syn[7:5] == 3'b001) nak_counts[1]++;
    else if (d.syn[7:5] == 3'b011) nak_counts[2]++;
  endfunction

  // Check outputs during reset
  int reset_cycles = 0;
  always @(posedge clk) begin
    reset_cycles <= rst ? reset_cycles + 1 : 0;
    if (rst && reset_cycles >= 1) begin
      if (rsp_ready || fill_ready || wb_ready || wr_err_ready || ring_wr_err_ready || mchk_valid ||
          mres_ready || pay_req_valid || ring_req_valid || wr_req_valid || td_valid || pin_valid ||
          qperr_valid || perr_valid)
        fail("a valid or ready output is high during reset");
    end
  end
