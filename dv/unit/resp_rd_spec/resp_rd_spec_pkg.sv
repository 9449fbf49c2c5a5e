// Responder Read and Atomic reference model

package resp_rd_spec_pkg;

  localparam int PSN_MASK = 24'hFF_FFFF;
  localparam int KIND_ACK = 0;
  localparam int KIND_NAK = 1;
  localparam int KIND_JOB = 2;
  localparam int KIND_DUP = 3;

  localparam byte unsigned OP_READ_REQ = 8'h0C;
  localparam byte unsigned OP_RESP_FIRST = 8'h0D;
  localparam byte unsigned OP_RESP_MIDDLE = 8'h0E;
  localparam byte unsigned OP_RESP_LAST = 8'h0F;
  localparam byte unsigned OP_RESP_ONLY = 8'h10;
  localparam byte unsigned OP_ACK = 8'h11;
  localparam byte unsigned OP_ATOMIC_ACK = 8'h12;
  localparam byte unsigned OP_CMP_SWAP = 8'h13;
  localparam byte unsigned OP_FETCH_ADD = 8'h14;

  // AETH syndromes
  localparam byte unsigned SYN_ACK = 8'h1F;
  localparam byte unsigned SYN_RNR = 8'h20;
  localparam byte unsigned SYN_NAK_SEQ = 8'h60;
  localparam byte unsigned SYN_NAK_INV_REQ = 8'h61;
  localparam byte unsigned SYN_NAK_REM_ACCESS = 8'h62;
  localparam byte unsigned SYN_NAK_REM_OP = 8'h63;

  localparam longint unsigned RESP_BASE = 64'h0000_0040_0000_0000;
  localparam int RING_AREA = 2048;
  localparam int RING_BYTES = 1024;
  localparam int ENTRY_BYTES = 64;
  localparam longint unsigned RING_END = RESP_BASE + 64'd65536 * RING_AREA;

  int model_errors = 0;

  function automatic void model_error(string text);
    model_errors++;
    if (model_errors <= 30) $display("ERROR: model: %s", text);
  endfunction

  function automatic int psn_add(int psn, int count);
    return (psn + count) & PSN_MASK;
  endfunction

  // Compare write numbers modulo 2^16
  function automatic bit seq_passed(int seq, int done);
    int distance = (done - seq - 1) & 16'hFFFF;
    return distance < 32768;
  endfunction

  function automatic int pmtu_bytes(int code);
    return 128 << code;
  endfunction

  // Host memory outside the rings reads as this pattern until it is written.
  function automatic byte unsigned pattern_byte(longint unsigned address);
    return byte'(address[7:0] ^ (address[15:8] * 8'd3) ^ (address[23:16] * 8'd7) ^
                 (address[31:24] * 8'd11) ^ (address[39:32] * 8'd13) ^ 8'hA5);
  endfunction

  function automatic bit in_ring_area(longint unsigned address);
    return address >= RESP_BASE && address < RING_END;
  endfunction

  typedef struct {
    int slot;
    byte unsigned opcode;
    int psn;
    byte unsigned syn;
    int msn;
    int paylen;
    int payoff;
    longint unsigned orig;
    bit pin_release;
    byte unsigned data[$];
    longint cycle;
  } td_t;

  typedef struct {
    int psn;
    byte unsigned opcode;
    int len;
    longint unsigned va;
    bit aeth;
    bit nak;
    byte unsigned syn;
  } packet_t;

  typedef struct {
    bit valid;
    bit atomic;
    bit orig_valid;
    bit lap;
    int first;
    int last;
    byte unsigned opcode;
    longint unsigned orig;
    longint unsigned va;
    int rkey;
    int len;
    longint unsigned swap;
    longint unsigned cmp;
    int msn;
    int order;
  } ring_entry_t;

  // An entry is written whole at admission, and an Atomic rewrites its first 16 bytes with the
  // original value once executed.
  typedef struct {
    int index;
    ring_entry_t entry;
    bit loose;
    int order;
  } ring_write_t;

  class entry_c;
    int index;
    int kind;
    int psn;
    int msn;
    int seq;
    bit ack_now;
    byte unsigned opcode;
    longint unsigned va;
    int rkey;
    int len;
    longint unsigned swap;
    longint unsigned cmp;
    byte unsigned syn;

    bit responds;
    bit fresh;
    bit atomic;
    bit loose;
    bit fatal;
    packet_t packets[$];
    int sent;
    longint unsigned orig;
    int handoff_msn[$];
    int handoff_seq[$];
    int first_msn = -1;
    int ring_slot = -1;
    int target = -1;
    bit ended;
  endclass

  class qp_c;
    int id;
    int slot;
    int qpn;
    int pmtu_code;
    int pd;
    int max_ird;
    int ring_index;
    longint unsigned iova_offset;
    int rkey;

    entry_c entries[$];
    ring_entry_t ring[16];
    ring_write_t ring_writes[$];
    ring_write_t result_writes[$];
    int dup_floor[$];
    int ring_seq[16];
    bit stopped;
    bit fatal_seen;
    int open_fresh;
    int err_seq = -1;
    int err_psn = -1;
    int err_msn = -1;
    int last_ack_index = -1;
    int ack_floor = -1;
    int next_job = 0;
    entry_c active;
    int qperr_expected;
    int qperr_seen;

    function int pmtu();
      return pmtu_bytes(pmtu_code);
    endfunction

    function longint unsigned ring_base();
      return RESP_BASE + longint'(qpn) * RING_AREA;
    endfunction
  endclass

  class rd_model;
    qp_c qps[$];
    longint unsigned atomic_word[longint unsigned];
    longint unsigned value_writes[longint unsigned][$];
    int value_write_owner[longint unsigned];
    int value_write_count[longint unsigned];
    bit loose_word[longint unsigned];
    longint unsigned loose_origs[longint unsigned][$];
    longint unsigned poison_lo[$];
    longint unsigned poison_hi[$];
    longint unsigned refuse_lo[$];
    longint unsigned refuse_hi[$];
    longint unsigned bad_write_lo[$];
    longint unsigned bad_write_hi[$];
    int coalesce = 1;
    int write_slot[int];
    int write_psn[int];
    int write_msn[int];

    function qp_c add_qp(int slot, int qpn, int pmtu_code, int max_ird, int ring_index,
                         longint unsigned iova_offset);
      qp_c qp = new();
      qp.id = qps.size();
      qp.slot = slot;
      qp.qpn = qpn;
      qp.pmtu_code = pmtu_code;
      qp.pd = 24'h00_0100 + qpn;
      qp.max_ird = max_ird;
      qp.ring_index = ring_index;
      qp.iova_offset = iova_offset;
      qp.rkey = 32'h0000_1000 | (qpn << 12);
      foreach (qp.ring[i]) qp.ring[i] = '{default: 0};
      qps.push_back(qp);
      return qp;
    endfunction

    function qp_c qp_by_slot(int slot);
      foreach (qps[i]) if (qps[i].slot == slot) return qps[i];
      return null;
    endfunction

    function qp_c qp_by_qpn(int qpn);
      foreach (qps[i]) if (qps[i].qpn == qpn) return qps[i];
      return null;
    endfunction

    function bit poisoned(longint unsigned lo, longint unsigned hi);
      foreach (poison_lo[i]) if (lo < poison_hi[i] && hi > poison_lo[i]) return 1;
      return 0;
    endfunction

    function bit refused(longint unsigned lo, longint unsigned hi);
      foreach (refuse_lo[i]) if (lo < refuse_hi[i] && hi > refuse_lo[i]) return 1;
      return 0;
    endfunction

    function bit bad_write(longint unsigned lo, longint unsigned hi);
      foreach (bad_write_lo[i]) if (lo < bad_write_hi[i] && hi > bad_write_lo[i]) return 1;
      return 0;
    endfunction

    function longint unsigned word_value(longint unsigned iova);
      longint unsigned value = 0;
      if (atomic_word.exists(iova)) return atomic_word[iova];
      for (int b = 7; b >= 0; b--) value = (value << 8) | pattern_byte(iova + b);
      return value;
    endfunction

    // Look up an expected payload byte
    function byte unsigned payload_byte(qp_c qp, longint unsigned va);
      longint unsigned iova = va + qp.iova_offset;
      longint unsigned word = iova & ~64'h7;
      if (atomic_word.exists(word)) return byte'(atomic_word[word] >> (8 * (iova - word)));
      return pattern_byte(iova);
    endfunction

    // Split a Read into responses
    function void build_read(qp_c qp, entry_c e, int psn, longint unsigned va, int len);
      int count = (len == 0) ? 1 : (len + qp.pmtu() - 1) / qp.pmtu();
      for (int i = 0; i < count; i++) begin
        packet_t p;
        p.psn = psn_add(psn, i);
        p.len = (len == 0) ? 0 : ((len - i * qp.pmtu() < qp.pmtu()) ? len - i * qp.pmtu() : qp.pmtu());
        p.va = va + longint'(i) * qp.pmtu();
        p.opcode = count == 1 ? OP_RESP_ONLY : i == 0 ? OP_RESP_FIRST :
            i == count - 1 ? OP_RESP_LAST : OP_RESP_MIDDLE;
        p.aeth = count == 1 || i == 0 || i == count - 1;
        p.nak = 0;
        p.syn = SYN_ACK;
        if (p.len != 0 && (refused(p.va + qp.iova_offset, p.va + qp.iova_offset + p.len) ||
                           poisoned(p.va + qp.iova_offset, p.va + qp.iova_offset + p.len))) begin
          p.opcode = OP_ACK;
          p.nak = 1;
          p.syn = refused(p.va + qp.iova_offset, p.va + qp.iova_offset + p.len) ?
              SYN_NAK_REM_ACCESS : SYN_NAK_REM_OP;
          p.len = 0;
          p.aeth = 1;
          e.fatal = 1;
          e.packets.push_back(p);
          return;
        end
        e.packets.push_back(p);
      end
    endfunction

    function void single(entry_c e, byte unsigned opcode, byte unsigned syn, bit nak);
      packet_t p;
      p.psn = e.psn;
      p.opcode = opcode;
      p.len = 0;
      p.va = 0;
      p.aeth = 1;
      p.nak = nak;
      p.syn = syn;
      e.packets.push_back(p);
    endfunction

    // Record a failed placement write against the QP that issued it
    function void placement_error(int seq);
      qp_c qp;
      if (!write_slot.exists(seq)) begin
        model_error($sformatf("placement error for write %0d, which no QP issued", seq));
        return;
      end
      qp = qp_by_slot(write_slot[seq]);
      // keep the oldest failed write, whatever order the errors come in
      if (qp != null && (qp.err_seq < 0 || seq_passed(seq, qp.err_seq))) begin
        qp.err_seq = seq;
        qp.err_psn = write_psn[seq];
        qp.err_msn = write_msn[seq];
      end
    endfunction

    // The NAK of a failed placement names the failed request and ends the QP's responses.
    function void placement_nak(qp_c qp, int index, td_t d, int done);
      if (d.psn != qp.err_psn || d.msn != qp.err_msn)
        model_error($sformatf("QP 0x%04h: placement NAK %s, expected PSN 0x%06h MSN %0d of the failed request",
                              qp.qpn, show(d), qp.err_psn, qp.err_msn));
      if (!seq_passed(qp.entries[index].seq, done))
        model_error($sformatf("QP 0x%04h: placement NAK left before write %0d was done (done %0d)",
                              qp.qpn, qp.entries[index].seq, done));
      qp.last_ack_index = index;
      qp.fatal_seen = 1;
      qp.stopped = 1;

      // Later jobs were killed, so an Atomic among them never wrote its word.
      foreach (qp.entries[i]) begin
        entry_c e = qp.entries[i];
        if (!e.responds || e.ended) continue;
        e.ended = 1;
        if (e.atomic && e.fresh) loose_word[e.va + qp.iova_offset] = 1;
      end
    endfunction

    // Give the syndrome an ACK entry leaves with
    function byte unsigned ack_syndrome(qp_c qp, entry_c e);
      if (qp.err_seq >= 0 && !seq_passed(e.seq, qp.err_seq)) return SYN_NAK_REM_OP;
      return e.syn;
    endfunction

    function void stop(qp_c qp);
      qp.stopped = 1;
      qp.qperr_expected++;
    endfunction

    // Execute an Atomic in PSN order
    function void execute_atomic(qp_c qp, entry_c e);
      longint unsigned iova = e.va + qp.iova_offset;
      longint unsigned value;
      // Atomics of several QPs on one word may run in any order, so the test checks them.
      if (loose_word.exists(iova)) begin
        e.loose = 1;
        return;
      end
      e.orig = word_value(iova);
      if (e.opcode == OP_FETCH_ADD) value = e.orig + e.swap;
      else value = (e.orig == e.cmp) ? e.swap : e.orig;
      if (e.opcode == OP_FETCH_ADD || e.orig == e.cmp) begin
        value_writes[iova].push_back(value);
        value_write_owner[iova] = qp.id;
      end
      atomic_word[iova] = value;
    endfunction

    function void hand_off(qp_c qp, entry_c ack);
      foreach (qp.entries[i]) begin
        entry_c e = qp.entries[i];
        if (e.responds && !e.ended && e.kind != KIND_ACK) begin
          e.handoff_msn.push_back(ack.msn);
          e.handoff_seq.push_back(ack.seq);
        end
      end
    endfunction

    function int ring_match_read(qp_c qp, int psn);
      foreach (qp.ring[i]) begin
        ring_entry_t r = qp.ring[i];
        if (r.valid && !r.atomic && ((psn - r.first) & PSN_MASK) <= ((r.last - r.first) & PSN_MASK))
          return i;
      end
      return -1;
    endfunction

    // The next new job of the QP would overwrite the entry that a queued duplicate looks for
    function bit overwrites_pending_dup(qp_c qp);
      foreach (qp.entries[i]) begin
        entry_c d = qp.entries[i];
        int after = 0;
        if (d.kind != KIND_DUP || !d.responds || d.ended || d.target < 0) continue;
        for (int k = d.target + 1; k < qp.entries.size(); k++)
          if (qp.entries[k].kind == KIND_JOB && qp.entries[k].fresh) after++;
        if (after >= 15) return 1;
      end
      return 0;
    endfunction

    function int ring_match_atomic(qp_c qp, int psn);
      foreach (qp.ring[i]) begin
        ring_entry_t r = qp.ring[i];
        if (r.valid && r.atomic && r.orig_valid && r.first == psn) return i;
      end
      return -1;
    endfunction

    // Predict the outcome of an entry
    function entry_c add(qp_c qp, entry_c e);
      e.index = qp.entries.size();
      qp.entries.push_back(e);
      e.atomic = e.opcode == OP_CMP_SWAP || e.opcode == OP_FETCH_ADD;

      if (qp.stopped) return e;

      if (e.kind == KIND_ACK || e.kind == KIND_NAK) begin
        if (e.kind == KIND_ACK) hand_off(qp, e);
        return e;
      end

      e.responds = 1;
      if (e.kind == KIND_JOB) begin
        int limit = qp.max_ird == 0 ? 1 : qp.max_ird;
        if (qp.open_fresh >= limit) begin
          single(e, OP_ACK, SYN_NAK_INV_REQ, 1);
          e.fatal = 1;
          stop(qp);
          return e;
        end
        e.fresh = 1;
        qp.open_fresh++;
        e.ring_slot = qp.ring_index % 16;
        qp.ring[e.ring_slot] = '{valid: 1, atomic: e.atomic, lap: qp.ring_index / 16, first: e.psn,
                                 last: e.atomic || e.len == 0 ? e.psn :
                                   psn_add(e.psn, (e.len + qp.pmtu() - 1) / qp.pmtu() - 1),
                                 opcode: e.opcode, va: e.va, rkey: e.rkey, len: e.atomic ? 0 : e.len,
                                 swap: e.swap, cmp: e.cmp, msn: e.msn, order: e.index, default: 0};
        qp.ring_writes.push_back('{e.ring_slot, qp.ring[e.ring_slot], 0, e.index});
        qp.ring_seq[e.ring_slot] = -1;
        qp.ring_index = (qp.ring_index + 1) % 32;
        if (e.atomic) begin
          longint unsigned iova = e.va + qp.iova_offset;
          if (refused(iova, iova + 8) || poisoned(iova, iova + 8)) begin
            single(e, OP_ACK, refused(iova, iova + 8) ? SYN_NAK_REM_ACCESS : SYN_NAK_REM_OP, 1);
            e.fatal = 1;
            stop(qp);
            return e;
          end
          execute_atomic(qp, e);
          if (bad_write(iova, iova + 8) && (e.opcode == OP_FETCH_ADD || e.orig == e.cmp)) begin
            atomic_word[iova] = e.orig;
            single(e, OP_ACK, SYN_NAK_REM_OP, 1);
            e.fatal = 1;
            stop(qp);
            return e;
          end
          single(e, OP_ATOMIC_ACK, SYN_ACK, 0);
          qp.ring[e.ring_slot].orig_valid = 1;
          qp.ring[e.ring_slot].orig = e.orig;
          qp.result_writes.push_back('{e.ring_slot, qp.ring[e.ring_slot], e.loose, e.index});
        end else begin
          build_read(qp, e, e.psn, e.va, e.len);
          if (e.fatal) stop(qp);
        end
        return e;
      end

      // Search the ring as earlier jobs left it
      qp.dup_floor.push_back(e.index);
      if (poisoned(qp.ring_base(), qp.ring_base() + RING_BYTES)) begin
        e.responds = 0;
        return e;
      end
      if (e.atomic) begin
        int hit = ring_match_atomic(qp, e.psn);
        if (hit < 0) begin
          e.responds = 0;
          return e;
        end
        e.orig = qp.ring[hit].orig;
        e.target = qp.ring[hit].order;
        single(e, OP_ATOMIC_ACK, SYN_ACK, 0);
      end else begin
        int hit = ring_match_read(qp, e.psn);
        if (hit < 0) begin
          e.responds = 0;
          return e;
        end
        e.target = qp.ring[hit].order;
        build_read(qp, e, e.psn, e.va, e.len);
        if (e.fatal) stop(qp);
      end
      return e;
    endfunction

    function bit msn_allowed(entry_c e, int msn, int done);
      if (msn == e.msn) return 1;
      foreach (e.handoff_msn[i])
        if (e.handoff_msn[i] == msn && seq_passed(e.handoff_seq[i], done)) return 1;
      return 0;
    endfunction

    function string show(td_t d);
      return $sformatf("opcode 0x%02h PSN 0x%06h syndrome 0x%02h MSN %0d length %0d", d.opcode,
                       d.psn, d.syn, d.msn, d.paylen);
    endfunction

    // Check one response of a job
    function void check_packet(qp_c qp, entry_c e, td_t d, int done);
      packet_t p = e.packets[e.sent];
      string where = $sformatf("QP 0x%04h entry %0d (PSN 0x%06h)", qp.qpn, e.index, e.psn);
      if (d.opcode != p.opcode || d.psn != p.psn || d.paylen != p.len)
        model_error($sformatf("%s: expected opcode 0x%02h PSN 0x%06h length %0d, seen %s", where,
                              p.opcode, p.psn, p.len, show(d)));
      if (p.aeth && d.syn != p.syn)
        model_error($sformatf("%s: syndrome 0x%02h, expected 0x%02h", where, d.syn, p.syn));
      if (p.aeth && !p.nak && !msn_allowed(e, d.msn, done))
        model_error($sformatf("%s: MSN %0d at PSN 0x%06h is neither the job's %0d nor a handed-off MSN whose writes are done",
                              where, d.msn, d.psn, e.msn));
      if (p.aeth && !p.nak && e.first_msn >= 0 && ((d.msn - e.first_msn) & PSN_MASK) >= 24'h80_0000)
        model_error($sformatf("%s: MSN fell from %0d to %0d", where, e.first_msn, d.msn));
      if (p.aeth && !p.nak && e.first_msn < 0) e.first_msn = d.msn;
      if (p.opcode == OP_ATOMIC_ACK && e.fresh &&
          (qp.ring_seq[e.ring_slot] < 0 || !seq_passed(qp.ring_seq[e.ring_slot], done)))
        model_error($sformatf("%s: Atomic Acknowledge left before its ring entry write was complete", where));
      if (p.opcode == OP_ATOMIC_ACK && e.loose) loose_origs[e.va + qp.iova_offset].push_back(d.orig);
      else if (p.opcode == OP_ATOMIC_ACK && d.orig != e.orig)
        model_error($sformatf("%s: original value 0x%016h, expected 0x%016h", where, d.orig, e.orig));
      if (d.paylen == p.len && p.len != 0) begin
        int bad = 0;
        for (int i = 0; i < p.len; i++) begin
          byte unsigned want = payload_byte(qp, p.va + i);
          if (d.data[i] != want) begin
            if (bad == 0)
              model_error($sformatf("%s: payload byte %0d of PSN 0x%06h is 0x%02h, expected 0x%02h",
                                    where, i, d.psn, d.data[i], want));
            bad++;
          end
        end
      end
      e.sent++;
      if (e.sent == e.packets.size()) begin
        e.ended = 1;
        if (e.fresh) qp.open_fresh--;
        qp.active = null;
        if (e.fatal) qp.fatal_seen = 1;
      end else begin
        qp.active = e;
      end
    endfunction

    // Match a descriptor to its entry
    function void take(td_t d, int done);
      qp_c qp = qp_by_slot(d.slot);
      entry_c job;
      int job_index;
      if (qp == null) begin
        model_error($sformatf("descriptor for unknown slot %0d: %s", d.slot, show(d)));
        return;
      end
      if (qp.fatal_seen) begin
        model_error($sformatf("QP 0x%04h: descriptor after its fatal NAK: %s", qp.qpn, show(d)));
        return;
      end
      if (qp.active != null) begin
        check_packet(qp, qp.active, d, done);
        return;
      end

      // Find the oldest open job
      job = null;
      job_index = qp.entries.size();
      for (int i = qp.next_job; i < qp.entries.size(); i++) begin
        entry_c e = qp.entries[i];
        if (e.responds && !e.ended) begin
          job = e;
          job_index = i;
          break;
        end
      end

      // Match an ACK entry ahead of it
      if (d.opcode == OP_ACK) begin
        for (int i = qp.last_ack_index + 1; i < job_index; i++) begin
          entry_c e = qp.entries[i];
          if (i <= qp.ack_floor) continue;
          if ((e.kind == KIND_ACK || e.kind == KIND_NAK) && d.syn == SYN_NAK_REM_OP &&
              qp.err_seq >= 0 && !seq_passed(e.seq, qp.err_seq)) begin
            placement_nak(qp, i, d, done);
            return;
          end
          if ((e.kind == KIND_ACK || e.kind == KIND_NAK) && e.psn == d.psn && e.msn == d.msn &&
              ack_syndrome(qp, e) == d.syn) begin
            if (!seq_passed(e.seq, done))
              model_error($sformatf("QP 0x%04h: ACK at PSN 0x%06h left before its write %0d was done (done %0d)",
                                    qp.qpn, d.psn, e.seq, done));
            qp.last_ack_index = i;
            return;
          end
        end
      end

      if (job == null) begin
        model_error($sformatf("QP 0x%04h: unexpected descriptor %s", qp.qpn, show(d)));
        for (int i = qp.last_ack_index + 1; i < qp.entries.size(); i++)
          $display("resp_rd_spec: QP 0x%04h entry %0d kind %0d PSN 0x%06h MSN %0d syndrome 0x%02h write %0d (first failed write %0d)",
                   qp.qpn, i, qp.entries[i].kind, qp.entries[i].psn, qp.entries[i].msn,
                   qp.entries[i].syn, qp.entries[i].seq, qp.err_seq);
        return;
      end
      if (d.opcode == OP_ACK && !job.packets[0].nak) begin
        model_error($sformatf("QP 0x%04h: %s leaves ahead of the responses of entry %0d (PSN 0x%06h)",
                              qp.qpn, show(d), job.index, job.psn));
        return;
      end
      qp.next_job = job_index + 1;
      if (job.kind == KIND_JOB) qp.ack_floor = job_index;
      check_packet(qp, job, d, done);
    endfunction

    function automatic longint unsigned le_bytes(byte unsigned data[$], int at, int count);
      longint unsigned value = 0;
      for (int b = count - 1; b >= 0; b--) value = (value << 8) | data[at+b];
      return value;
    endfunction

    // Check a ring write and return the arrival index of its entry, or -1
    function int ring_write(longint unsigned address, int len, byte unsigned data[$], int seq);
      qp_c qp;
      int index;
      bit result;
      ring_write_t want;
      ring_entry_t seen;
      if (!(len == ENTRY_BYTES || len == 16) || address % ENTRY_BYTES != 0 ||
          (address - RESP_BASE) % RING_AREA >= RING_BYTES) begin
        model_error($sformatf("ring write of %0d bytes at 0x%016h", len, address));
        return -1;
      end
      result = len == 16;
      qp = qp_by_qpn(int'((address - RESP_BASE) / RING_AREA));
      index = int'((address % RING_AREA) / ENTRY_BYTES);
      if (qp == null) begin
        model_error($sformatf("ring write at 0x%016h for an unknown QP", address));
        return -1;
      end
      seen.first = int'(le_bytes(data, 0, 3));
      seen.valid = data[3][0];
      seen.atomic = data[3][1];
      seen.orig_valid = data[3][2];
      seen.lap = data[3][4];
      seen.last = int'(le_bytes(data, 4, 3));
      seen.opcode = data[7];
      seen.orig = le_bytes(data, 8, 8);
      if (!result) begin
        seen.va = le_bytes(data, 16, 8);
        seen.rkey = int'(le_bytes(data, 24, 4));
        seen.len = int'(le_bytes(data, 28, 4));
        seen.swap = le_bytes(data, 32, 8);
        seen.cmp = le_bytes(data, 40, 8);
        seen.msn = int'(le_bytes(data, 48, 3));
        for (int b = 51; b < 64; b++)
          if (data[b] != 0) model_error($sformatf("QP 0x%04h ring entry %0d: reserved byte %0d is 0x%02h",
                                                  qp.qpn, index, b, data[b]));
      end
      if (data[3][7:5] != 0 || data[3][3])
        model_error($sformatf("QP 0x%04h ring entry %0d: flags 0x%02h", qp.qpn, index, data[3]));
      if ((result ? qp.result_writes.size() : qp.ring_writes.size()) == 0) begin
        if (!qp.stopped)
          model_error($sformatf("QP 0x%04h: unexpected ring write of %0d bytes to entry %0d (first PSN 0x%06h)",
                                qp.qpn, len, index, seen.first));
        return -1;
      end
      want = result ? qp.result_writes.pop_front() : qp.ring_writes.pop_front();
      if (result) qp.ring_seq[want.index] = seq;
      if (index != want.index || seen.valid != 1 || seen.atomic != want.entry.atomic ||
          seen.orig_valid != result || seen.lap != want.entry.lap || seen.first != want.entry.first ||
          seen.last != want.entry.last || seen.opcode != want.entry.opcode ||
          (result ? !want.loose && seen.orig != want.entry.orig :
           seen.orig != 0 || seen.va != want.entry.va || seen.rkey != want.entry.rkey ||
           seen.len != want.entry.len || seen.swap != want.entry.swap || seen.cmp != want.entry.cmp ||
           seen.msn != want.entry.msn))
        model_error($sformatf("QP 0x%04h ring write of %0d bytes: entry %0d first 0x%06h last 0x%06h opcode 0x%02h flags 0x%02h orig 0x%016h va 0x%016h rkey 0x%08h length %0d MSN %0d, expected entry %0d first 0x%06h last 0x%06h opcode 0x%02h atomic %0d lap %0d orig 0x%016h va 0x%016h rkey 0x%08h length %0d MSN %0d",
                              qp.qpn, len, index, seen.first, seen.last, seen.opcode, data[3], seen.orig,
                              seen.va, seen.rkey, seen.len, seen.msn, want.index, want.entry.first,
                              want.entry.last, want.entry.opcode, want.entry.atomic, want.entry.lap,
                              want.entry.orig, want.entry.va, want.entry.rkey, want.entry.len,
                              want.entry.msn));
      return want.order;
    endfunction

    function void value_write(longint unsigned address, int len, longint unsigned value);
      if (!value_write_count.exists(address)) value_write_count[address] = 0;
      value_write_count[address]++;
      if (len != 8) begin
        model_error($sformatf("host write of %0d bytes at 0x%016h", len, address));
        return;
      end
      if (loose_word.exists(address)) return;
      if (!value_writes.exists(address) || value_writes[address].size() == 0) begin
        if (!(value_write_owner.exists(address) && qps[value_write_owner[address]].stopped))
          model_error($sformatf("unexpected atomic write of 0x%016h at 0x%016h", value, address));
        return;
      end
      if (value != value_writes[address][0])
        model_error($sformatf("atomic write at 0x%016h: 0x%016h, expected 0x%016h", address, value,
                              value_writes[address][0]));
      void'(value_writes[address].pop_front());
    endfunction

    // Find the open Read holding a VA
    function entry_c job_at(qp_c qp, longint unsigned va);
      foreach (qp.entries[i]) begin
        entry_c e = qp.entries[i];
        if (e.responds && !e.ended && !e.atomic && va >= e.va && va < e.va + e.len) return e;
      end
      return null;
    endfunction

    // Find the one QP with open Atomics at an IOVA
    function qp_c atomic_owner(longint unsigned iova, output entry_c job);
      qp_c owner = null;
      job = null;
      foreach (qps[q])
        foreach (qps[q].entries[i]) begin
          entry_c e = qps[q].entries[i];
          if (e.fresh && e.atomic && !e.ended && e.va + qps[q].iova_offset == iova) begin
            if (owner != null && owner != qps[q]) return null;
            owner = qps[q];
            if (job == null) job = e;
          end
        end
      return owner;
    endfunction

    function int open_jobs(qp_c qp);
      int count = 0;
      foreach (qp.entries[i]) if (qp.entries[i].responds && !qp.entries[i].ended) count++;
      return count;
    endfunction

    function bit idle();
      foreach (qps[q]) begin
        if (open_jobs(qps[q]) != 0) return 0;
        if (qps[q].stopped) continue;
        if (qps[q].ring_writes.size() != 0 || qps[q].result_writes.size() != 0) return 0;
      end
      foreach (value_writes[a])
        if (value_writes[a].size() != 0 && !qps[value_write_owner[a]].stopped && !loose_word.exists(a))
          return 0;
      return 1;
    endfunction

    function string summary();
      int reads = 0, atomics = 0, duplicates = 0, dropped = 0, naks = 0, acks = 0;
      foreach (qps[q])
        foreach (qps[q].entries[i]) begin
          entry_c e = qps[q].entries[i];
          if (e.kind == KIND_ACK || e.kind == KIND_NAK) acks++;
          else if (!e.responds) dropped++;
          else if (e.packets[e.packets.size()-1].nak) naks++;
          else if (e.kind == KIND_DUP) duplicates++;
          else if (e.atomic) atomics++;
          else reads++;
        end
      return $sformatf("%0d Reads, %0d Atomics, %0d duplicates answered, %0d entries dropped, %0d NAKs, %0d ACK entries",
                       reads, atomics, duplicates, dropped, naks, acks);
    endfunction

    function void final_check();
      foreach (qps[q]) begin
        qp_c qp = qps[q];
        int last_ack_req = -1;
        foreach (qp.entries[i]) begin
          entry_c e = qp.entries[i];
          if (e.responds && !e.ended)
            model_error($sformatf("QP 0x%04h entry %0d (PSN 0x%06h): %0d of %0d responses sent",
                                  qp.qpn, i, e.psn, e.sent, e.packets.size()));
          if (e.responds && e.kind == KIND_JOB) last_ack_req = -1;
          if (e.kind == KIND_ACK && e.ack_now && !qp.stopped) last_ack_req = i;
        end
        if (last_ack_req >= 0 && qp.last_ack_index < last_ack_req)
          model_error($sformatf("QP 0x%04h: no ACK covers entry %0d (PSN 0x%06h), which asked for one",
                                qp.qpn, last_ack_req, qp.entries[last_ack_req].psn));

        // Count ACKs left to coalesce
        if (!qp.stopped) begin
          int unsent = 0;
          for (int i = qp.entries.size() - 1; i > qp.last_ack_index; i--) begin
            if (qp.entries[i].kind == KIND_JOB) break;
            if (qp.entries[i].kind == KIND_ACK) unsent++;
            if (qp.entries[i].kind == KIND_NAK && i == qp.entries.size() - 1)
              model_error($sformatf("QP 0x%04h: NAK at PSN 0x%06h never sent", qp.qpn, qp.entries[i].psn));
          end
          if (unsent >= (coalesce <= 1 ? 1 : coalesce))
            model_error($sformatf("QP 0x%04h: %0d ACK entries after the last ACK sent, coalescing %0d",
                                  qp.qpn, unsent, coalesce));
        end
        if (qp.ring_writes.size() != 0 && !qp.stopped)
          model_error($sformatf("QP 0x%04h: %0d ring writes missing, next entry %0d", qp.qpn,
                                qp.ring_writes.size(), qp.ring_writes[0].index));
        if (qp.result_writes.size() != 0 && !qp.stopped)
          model_error($sformatf("QP 0x%04h: %0d atomic result entries missing, next entry %0d", qp.qpn,
                                qp.result_writes.size(), qp.result_writes[0].index));
        if (qp.qperr_seen != qp.qperr_expected)
          model_error($sformatf("QP 0x%04h: %0d QP errors reported, expected %0d", qp.qpn,
                                qp.qperr_seen, qp.qperr_expected));
      end
      foreach (value_writes[a])
        if (value_writes[a].size() != 0 && !qps[value_write_owner[a]].stopped)
          model_error($sformatf("atomic write at 0x%016h missing (0x%016h)", a, value_writes[a][0]));
    endfunction
  endclass

endpackage
