// Minimum-frame bursts: host port use, completion lag and recovery

  longint unsigned minrate_buffers[$];
  int unsigned     minrate_buffer_len[$];

  // Host transactions in flight, counted at the ports from reset
  int              minrate_writes;
  int              minrate_reads;
  int              minrate_most_writes;
  int              minrate_most_reads;

  // Frames taken at the receive port and not yet matched by a CQE write
  bit              minrate_watch;
  longint unsigned minrate_arrivals[$];
  int unsigned     minrate_cqes_before;
  int unsigned     minrate_deepest;
  longint unsigned minrate_longest;
  int unsigned     minrate_frames;

  always @(posedge clk) begin
    if (rst) begin
      minrate_writes <= 0;
      minrate_reads <= 0;
    end else begin
      minrate_writes <= minrate_writes + (u_dut.axi_awvalid && u_dut.axi_awready) -
                        (u_dut.axi_bvalid && u_dut.axi_bready);
      minrate_reads <= minrate_reads + (u_dut.axi_arvalid && u_dut.axi_arready) -
                       (u_dut.axi_rvalid && u_dut.axi_rready && u_dut.axi_rlast);
    end
    if (minrate_watch) begin
      int unsigned cqes;
      if (minrate_writes > minrate_most_writes) minrate_most_writes = minrate_writes;
      if (minrate_reads > minrate_most_reads) minrate_most_reads = minrate_reads;
      if (u_dut.rx_tvalid && u_dut.rx_tready && u_dut.rx_tlast) minrate_arrivals.push_back(cycle);
      cqes = u_dut.u_dut.u_cqe_order.cqes_seen;
      while (minrate_cqes_before < cqes && minrate_arrivals.size() != 0) begin
        longint unsigned waited;
        waited = cycle - minrate_arrivals.pop_front();
        if (waited > minrate_longest) minrate_longest = waited;
        minrate_cqes_before++;
      end
      minrate_cqes_before = cqes;
      if (minrate_arrivals.size() > minrate_deepest) minrate_deepest = minrate_arrivals.size();
    end
  end

  function automatic int unsigned minrate_log(int unsigned entries);
    int unsigned l = 4;
    while ((1 << l) < entries && l < 15) l++;
    return l;
  endfunction

  // Start counting when the burst starts
  function automatic void minrate_open(int unsigned frames);
    minrate_frames = frames;
    minrate_most_writes = minrate_writes;
    minrate_most_reads = minrate_reads;
    minrate_arrivals.delete();
    minrate_cqes_before = u_dut.u_dut.u_cqe_order.cqes_seen;
    minrate_deepest = 0;
    minrate_longest = 0;
    minrate_watch = 1;
  endfunction

  // Print what the ports showed over the burst and its completions
  function automatic void minrate_close();
    minrate_watch = 0;
    note($sformatf("most host writes in flight %0d, most host reads in flight %0d", minrate_most_writes,
                   minrate_most_reads));
    note($sformatf("deepest wait seen at the ports: %0d frames received and not yet completed, the longest %0d cycles",
                   minrate_deepest, minrate_longest));
    if (minrate_arrivals.size() != 0)
      note($sformatf("%0d received frames matched by no CQE write", minrate_arrivals.size()));
  endfunction

  // Receive WQEs of 64 bytes, at the start of a 64-byte line or on its last byte
  task automatic minrate_post_recvs(input int unsigned qpn, input int unsigned count, input bit [63:0] wr_base,
                                    input bit straddle);
    for (int k = 0; k < count; k++) begin
      rq_wqe_t r;
      longint unsigned addr;
      addr = u_dut.u_host.alloc_data(64, straddle ? 63 : 0);
      r = '{wr_id: wr_base + k, laddr: u_dut.u_host.data_va(addr), lkey: mr_key, len: 64};
      u_dut.u_host.post_recv(qpn, r);
      model.post_recv(0, qpn, r);
      minrate_buffers.push_back(addr);
      minrate_buffer_len.push_back(64);
    end
    u_dut.u_host.ring_rq(qpn);
  endtask

  // Poll every CQ of the row until the model expects nothing more
  task automatic minrate_completions(input string step, input int unsigned cqns[$], input int unsigned quiet_cycles,
                                     input int unsigned limit = 40000);
    int unsigned waited = 0;
    while (model.pending_cqes() != 0 && waited < limit && errors < 20) begin
      repeat (64) @(posedge clk);
      waited += 64;
      foreach (cqns[k]) poll(cqns[k]);
    end
    if (model.pending_cqes() != 0)
      fail($sformatf("%s: %0d completions missing after %0d cycles", step, model.pending_cqes(), waited));
    repeat (quiet_cycles) @(posedge clk);
    foreach (cqns[k]) poll(cqns[k]);
    note($sformatf("%s: %0d completions so far", step, completions));
  endtask

  // Receive buffers against the model
  function automatic void minrate_check_memory();
    int unsigned bad = 0;
    foreach (minrate_buffers[k]) begin
      for (longint unsigned a = minrate_buffers[k]; a < minrate_buffers[k] + minrate_buffer_len[k]; a++) begin
        byte unsigned want;
        if (model.expected_byte(0, a, want) && u_dut.u_host.u_mem.read_byte(a) != want) begin
          if (bad < 4) fail($sformatf("receive byte %h is %02h, the model has %02h", a,
                                      u_dut.u_host.u_mem.read_byte(a), want));
          bad++;
        end
      end
    end
    note($sformatf("memory image: %0d receive buffers, %0d bytes differ", minrate_buffers.size(), bad));
  endfunction

  // The peer's side of go-back-N for Send Only streams: resend from each NAK-sequence PSN,
  // and from the oldest unacknowledged PSN of every QP when the engine falls quiet
  task automatic minrate_recover(input int unsigned qpn_base, input int unsigned peer_base, input string kinds[],
                                 input bit [23:0] first_psn[], input bit [23:0] end_psn[], input bytes_t payloads[][$]);
    bit [23:0] acked_to[];
    int unsigned naks = 0;
    int unsigned resent = 0;
    int unsigned rounds = 0;
    acked_to = new[kinds.size()];
    foreach (acked_to[q]) acked_to[q] = first_psn[q];
    forever begin
      bsr_tb_frame f;
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      int q;
      u_link.a2b.take(f, 6000);
      if (f == null) begin
        int unsigned open = 0;
        foreach (acked_to[k]) if (kinds[k] == "send" && acked_to[k] != end_psn[k]) open++;
        if (open == 0) break;
        rounds++;
        if (rounds > 40) begin
          fail($sformatf("%0d QPs still unacknowledged after %0d resend rounds", open, rounds));
          break;
        end
        foreach (acked_to[k]) begin
          if (kinds[k] != "send" || acked_to[k] == end_psn[k]) continue;
          resent += minrate_resend(qpn_base + k, acked_to[k], first_psn[k], end_psn[k], payloads[k]);
        end
        continue;
      end
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("engine frame is not RoCEv2: %s", reason));
        continue;
      end
      q = h.dqpn - peer_base;
      if (q < 0 || q >= kinds.size() || h.opcode != OP_ACKNOWLEDGE) begin
        fail($sformatf("engine sent %s during recovery", roce_summary(f.data)));
        continue;
      end
      if (h.syndrome[7:5] == `BSR_SYN_ACK) begin
        if (psn_le(acked_to[q], h.psn) && psn_le(h.psn, end_psn[q] - 24'd1)) acked_to[q] = h.psn + 24'd1;
      end else if (h.syndrome == 8'h60) begin
        naks++;
        if (psn_le(acked_to[q], h.psn)) acked_to[q] = h.psn;
        resent += minrate_resend(qpn_base + q, h.psn, first_psn[q], end_psn[q], payloads[q]);
      end else begin
        fail($sformatf("engine sent %s during recovery", roce_summary(f.data)));
      end
    end
    note($sformatf("go-back-N: %0d NAK-sequences, %0d frames resent, %0d resend rounds on silence", naks, resent,
                   rounds));
  endtask

  // Resend a QP's Sends from one PSN to the end of its burst, with AckReq on the last
  function automatic int unsigned minrate_resend(int unsigned qpn, bit [23:0] from, bit [23:0] first,
                                                 bit [23:0] stop, bytes_t payloads[$]);
    int unsigned n = 0;
    for (bit [23:0] psn = from; psn != stop; psn++) begin
      roce_hdr_t h;
      h = peer_header(qpn, OP_SEND_ONLY, psn);
      h.ackreq = psn + 24'd1 == stop;
      u_dut.u_mac.send_frame(build_roce(h, payloads[psn_distance(first, psn)]));
      n++;
    end
    return n;
  endfunction
