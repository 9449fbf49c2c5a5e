// Responder test scripts

// statistics seen at the response side
int stat_count_nak_seq = 0;
int stat_count_rnr = 0;
int nak_done_ok = 0;
bit nak_early = 0;

localparam int ACC_ALL = ACC_REMOTE_WRITE | ACC_REMOTE_READ;
localparam longint unsigned WRITE_VA = 64'h2000_0000;

// a Send message of len bytes split into PMTU packets
task automatic send_message(int qpn, inout int psn, input int len, bit with_imm = 0, int imm = 0);
  int pmtu = qps[qpn].pmtu_bytes;
  int left = len;
  bit first = 1;
  do begin
    int size = left > pmtu ? pmtu : left;
    bit last = left <= pmtu;
    byte unsigned op;
    if (first && last) op = with_imm ? OP_SEND_ONLY_IMM : OP_SEND_ONLY;
    else if (first) op = OP_SEND_FIRST;
    else if (last) op = with_imm ? OP_SEND_LAST_IMM : OP_SEND_LAST;
    else op = OP_SEND_MIDDLE;
    add_packet(qpn, op, psn, size, last, 0, 0, 0, imm);
    psn = (psn + 1) & PSN_MASK;
    left -= size;
    first = 0;
  end while (left > 0);
endtask

// an RDMA Write message
task automatic write_message(int qpn, inout int psn, input longint unsigned va, int len, bit with_imm = 0,
                             int imm = 0, int key = -1);
  int pmtu = qps[qpn].pmtu_bytes;
  int left = len;
  bit first = 1;
  if (key == -1) key = write_key;
  do begin
    int size = left > pmtu ? pmtu : left;
    bit last = left <= pmtu;
    byte unsigned op;
    if (first && last) op = with_imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    else if (first) op = OP_WRITE_FIRST;
    else if (last) op = with_imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    else op = OP_WRITE_MIDDLE;
    add_packet(qpn, op, psn, size, last, first ? va : 0, first ? key : 0, first ? len : 0, imm);
    psn = (psn + 1) & PSN_MASK;
    left -= size;
    first = 0;
  end while (left > 0);
endtask

task automatic test_basic();
  int psn = 100;
  int psn2 = 7;
  $display("in-order Sends and Writes, with and without immediate");
  fill_qp(1, psn, ACC_ALL, 1);
  fill_qp(2, psn2, ACC_ALL, 5);
  add_rq_db(1, 16, 4096);
  add_rq_db(2, 8, 8192, 'h900);
  send_message(1, psn, 100);
  send_message(1, psn, 0, 1, 32'h1234_5678);
  send_message(1, psn, 562);
  send_message(1, psn, 200, 1, 32'hCAFE_F00D);
  write_message(1, psn, WRITE_VA + 'h100, 200);
  write_message(1, psn, WRITE_VA + 'h1000, 522, 1, 32'h0BAD_BEEF);
  write_message(1, psn, WRITE_VA, 0, 1, 32'h7);
  write_message(1, psn, WRITE_VA + 'h2FA0, 200);
  $display("4 KB packets crossing page boundaries");
  send_message(2, psn2, 6000);
  write_message(2, psn2, WRITE_VA + 'h5800, 9000);
  send_message(2, psn2, 4096, 1, 32'h55);
  drain();
  final_checks();
endtask

task automatic test_dup();
  int psn = 2000;
  int start;
  $display("duplicates are acknowledged and not placed again");
  fill_qp(3, psn, ACC_ALL, 1);
  add_rq_db(3, 8);
  start = psn;
  send_message(3, psn, 300);
  write_message(3, psn, WRITE_VA + 'h4000, 400);
  add_packet(3, OP_SEND_ONLY, start, 10, 1);
  add_packet(3, OP_WRITE_FIRST, start + 2, 256, 0, WRITE_VA + 'h8000, write_key, 400);
  send_message(3, psn, 50);
  add_packet(3, OP_SEND_ONLY, psn - 1, 50, 1);
  add_packet(3, OP_SEND_ONLY, psn - 3, 50, 1);
  send_message(3, psn, 20);
  drain();
  final_checks();
endtask

task automatic test_oos();
  int psn = 500;
  $display("out-of-sequence packets draw one NAK per gap");
  fill_qp(4, psn, ACC_ALL, 1);
  add_rq_db(4, 16);
  send_message(4, psn, 40);
  add_packet(4, OP_SEND_ONLY, psn + 1, 40, 1);
  add_packet(4, OP_SEND_ONLY, psn + 2, 40, 1);
  add_packet(4, OP_SEND_ONLY, psn + 3, 40, 1);
  add_delay(300);
  send_message(4, psn, 40);
  send_message(4, psn, 40);
  add_packet(4, OP_SEND_ONLY, psn + 5, 40, 1);
  add_packet(4, OP_SEND_ONLY, psn + 6, 40, 1);
  add_delay(300);
  send_message(4, psn, 40);
  drain();
  final_checks();
  if (stat_count_nak_seq != 2) fail($sformatf("%0d sequence NAKs, expected 2", stat_count_nak_seq));
endtask

// two QPs on one SRQ with back-to-back Sends
task automatic test_srq();
  int psn_a = 10;
  int psn_b = 900;
  int posted = 12;
  longint unsigned buffer[longint unsigned];
  bit seen[longint unsigned];
  int total = 0;
  $display("two QPs share an SRQ and consume each WQE once");
  fill_qp(5, psn_a, ACC_ALL, 1, 1, 3);
  fill_qp(6, psn_b, ACC_ALL, 1, 1, 3);
  srq_table_write(3, SRQ_BASE, 5);
  for (int i = 0; i < posted; i++) begin
    rwqe_t w;
    w.wr_id = 64'h5A00 + i;
    w.addr = 64'h1300_0000 + (longint'(i) << 12);
    w.lkey = recv_key;
    w.len = 256;
    buffer[w.wr_id] = w.addr;
    write_rwqe(SRQ_BASE + 32 * i, w);
  end
  begin
    action_t a;
    a.kind = A_SRQ_DB;
    a.qpn = 3;
    a.value = posted;
    script.push_back(a);
  end
  add_delay(200);
  for (int i = 0; i < posted / 2; i++) begin
    add_packet(5, OP_SEND_ONLY, psn_a + i, 64, 1, 0, 0, 0, 0, 0);
    add_packet(6, OP_SEND_ONLY, psn_b + i, 64, 1, 0, 0, 0, 0, 0);
  end
  drain();
  final_checks(0);
  foreach (got_cqes[q]) begin
    cqe_t list[$];
    list = got_cqes[q];
    foreach (list[i]) begin
      cqe_t c;
      c = list[i];
      total++;
      if (c.status != ST_SUCCESS) fail($sformatf("QP %0d completion with status %0d", q, c.status));
      if (!buffer.exists(c.wr_id)) fail($sformatf("unknown wr_id %h", c.wr_id));
      else if (seen.exists(c.wr_id)) fail($sformatf("SRQ WQE %h consumed twice", c.wr_id));
      else seen[c.wr_id] = 1;
    end
  end
  if (total != posted) fail($sformatf("%0d completions, expected %0d", total, posted));
  if (!got_resps.exists(5) || got_resps[5][$].psn != psn_a + posted / 2 - 1)
    fail("QP 5 last ACK is wrong");
  if (!got_resps.exists(6) || got_resps[6][$].psn != psn_b + posted / 2 - 1)
    fail("QP 6 last ACK is wrong");
endtask

// posted WQEs not yet on chip park the QP without a NAK
task automatic test_nowqe();
  int psn = 40;
  resp_t list[$];
  $display("Sends to WQEs that are posted but not on chip");
  rd_latency = 200;
  fill_qp(7, psn, ACC_ALL, 1);
  add_rq_db(7, 6);
  for (int i = 0; i < 6; i++) send_message(7, psn, 30 + i);
  add_delay(100);
  add_rq_db(7, 4);
  for (int i = 0; i < 4; i++) send_message(7, psn, 8);
  drain();
  final_checks();
  list = got_resps[7];
  foreach (list[i]) if (list[i].is_nak) fail("NAK while waiting for a WQE");
endtask

// empty RQ: only RNR NAKs, then completion once WQEs are posted
task automatic test_rnr();
  int psn = 77;
  int start = psn;
  resp_t list[$];
  $display("Sends into an empty RQ");
  fill_qp(8, psn, ACC_ALL, 1);
  for (int i = 0; i < 3; i++) add_packet(8, OP_SEND_ONLY, start + i, 16, 1);
  add_delay(400);
  add_rq_db(8, 4);
  add_delay(50);
  for (int i = 0; i < 3; i++) send_message(8, psn, 16);
  drain();
  final_checks();
  list = got_resps[8];
  foreach (list[i])
    if (list[i].is_nak && list[i].syn[7:5] != 3'b001)
      fail($sformatf("NAK with syndrome %02x on an empty RQ", list[i].syn));
  if (stat_count_rnr == 0) fail("no RNR NAK");
endtask

// single-QP Write stream keeps ACKs flowing
task automatic test_stream();
  int psn = 3000;
  longint gap = 0;
  int count = 48;
  wr_latency = 300;
  $display("single-QP Write stream, write latency %0d", wr_latency);
  ack_coalesce = 8'd64;
  fill_qp(9, psn, ACC_ALL, 5);
  for (int i = 0; i < count; i++) begin
    add_packet(9, OP_WRITE_ONLY, psn, 4096, 1, WRITE_VA + 'h1000 * (i % 32),
               write_key, 4096);
    add_delay(64);
    psn++;
  end
  drain();
  final_checks();
  for (int i = 1; i < td_cycles[9].size(); i++)
    if (td_cycles[9][i] - td_cycles[9][i-1] > gap) gap = td_cycles[9][i] - td_cycles[9][i-1];
  $display("  %0d ACKs, largest gap %0d cycles", td_cycles[9].size(), gap);
  if (td_cycles[9].size() < 3) fail("ACKs did not flow during the stream");
  if (gap > wr_latency + 100) fail($sformatf("ACK gap %0d cycles exceeds one write latency", gap));
endtask

// a NAK waits for the writes below it, and a failed write turns it into NAK remote operational
task automatic test_nakwait(bit with_error);
  int psn = 600;
  int qpn = 10;
  resp_t list[$];
  $display("NAK ordering behind placement writes%s", with_error ? " with a failed write" : "");
  wr_latency = 250;
  fill_qp(qpn, psn, ACC_ALL, 3);
  if (with_error) fail_write_at = 1;
  for (int i = 0; i < 3; i++) begin
    add_packet(qpn, OP_WRITE_ONLY, psn, 1024, 0, WRITE_VA + 'h800 * i, write_key, 1024);
    psn++;
  end
  add_packet(qpn, OP_WRITE_ONLY, psn + 2, 64, 1, WRITE_VA, write_key, 64);
  drain();
  final_checks(!with_error);
  if (nak_done_ok == 0) fail("no NAK seen");
  if (nak_early) fail("NAK left before the writes below it completed");
  if (with_error) begin
    if (!got_resps.exists(qpn) || got_resps[qpn][$].syn != SYN_REM_OP)
      fail("failed write did not turn the response into NAK remote operational error");
    list = got_resps[qpn];
    foreach (list[i])
      if (!list[i].is_nak && list[i].psn != 600)
        fail($sformatf("ACK psn %0d covers the failed write", list[i].psn));
  end
endtask

// key, bounds, access and length faults
task automatic test_access();
  int psn[int];
  int bad_key;
  rwqe_t w;
  $display("key, bounds, access and length faults");
  bad_key = add_region(7, 64'h4000_0000, 64'h1000, 64'h4000_0000, ACC_REMOTE_READ, PD);
  for (int q = 11; q <= 16; q++) begin
    psn[q] = 50 * q;
    fill_qp(q, psn[q], q == 14 ? ACC_REMOTE_READ : ACC_ALL, 1);
  end
  for (int q = 11; q <= 16; q++) add_rq_db(q, 4, q == 15 ? 100 : 4096);
  // Write with a key of another PD region
  write_message(11, psn[11], WRITE_VA, 64);
  write_message(11, psn[11], 64'h4000_0000, 64, 0, 0, bad_key);
  write_message(11, psn[11], WRITE_VA, 64);
  // Write past the region
  write_message(12, psn[12], WRITE_VA + 'h10_0000 - 'h100, 512);
  write_message(12, psn[12], WRITE_VA, 64);
  // Send into a WQE whose key is not valid
  qps[13].ring[qps[13].cons].lkey = 32'h0000_0912;
  w = qps[13].ring[qps[13].cons];
  write_rwqe(RQ_BASE + (longint'(13) << 12) + 32 * qps[13].cons, w);
  send_message(13, psn[13], 64);
  send_message(13, psn[13], 64);
  // Write on a QP without remote write
  write_message(14, psn[14], WRITE_VA, 64);
  send_message(14, psn[14], 64);
  // Send longer than its WQE
  send_message(15, psn[15], 90);
  send_message(15, psn[15], 300);
  send_message(15, psn[15], 20);
  // bad opcode sequence
  add_packet(16, OP_SEND_MIDDLE, psn[16], 256, 0);
  drain();
  final_checks();
endtask

task automatic test_wrap();
  int psn = 24'hFF_FFFD;
  int start = psn;
  $display("PSN wrap at 2^24");
  fill_qp(17, psn, ACC_ALL, 1);
  add_rq_db(17, 12);
  for (int i = 0; i < 5; i++) send_message(17, psn, 20 + i);
  add_packet(17, OP_SEND_ONLY, 24'hFF_FFFF, 20, 1);
  add_packet(17, OP_SEND_ONLY, start, 20, 1);
  add_packet(17, OP_SEND_ONLY, psn + 3, 20, 1);
  add_delay(200);
  send_message(17, psn, 600);
  write_message(17, psn, WRITE_VA + 'h3F00, 700);
  drain();
  final_checks();
endtask

// random traffic over many QPs
task automatic test_random();
  int num_qps = 12;
  int steps = 400;
  int psn[int];
  $display("random traffic over %0d QPs", num_qps);
  ready_percent = 60;
  ack_coalesce = 8'd3;
  for (int q = 20; q < 20 + num_qps; q++) begin
    psn[q] = $urandom & PSN_MASK;
    fill_qp(q, psn[q], ACC_ALL, 1 + ($urandom % 3));
    add_rq_db(q, 60, 2048);
  end
  for (int s = 0; s < steps; s++) begin
    int q = 20 + ($urandom % num_qps);
    int kind = $urandom % 10;
    int len = ($urandom % 3 == 0) ? 0 : ($urandom % 1400);
    if (qps[q].cons + 2 >= qps[q].prod && kind < 5) kind = 6;
    if (kind < 4) send_message(q, psn[q], len, kind == 0, $urandom);
    else if (kind == 4)
      write_message(q, psn[q], WRITE_VA + 'h1_0000 * (q - 20) + ($urandom % 'h8000), len, 1,
                    $urandom);
    else if (kind < 8)
      write_message(q, psn[q], WRITE_VA + 'h1_0000 * (q - 20) + ($urandom % 'h8000), len);
    else if (kind == 8) add_packet(q, OP_SEND_ONLY, psn[q] - 1 - ($urandom % 3), 8, 1);
    else add_packet(q, OP_SEND_ONLY, psn[q] + 1 + ($urandom % 3), 8, 1);
  end
  drain(5000);
  final_checks();
endtask


// window probes, sampled in the statistics block below
int parks = 0;
int arrivals[int];
int rewaits = 0;
int rewait_with_replay = 0;

// count the Sends that park once the QP's window has filled
task automatic test_burst_sends();
  int qpn = 40;
  int psn = 1000;
  int count = 64;
  int size = 4096;
  int gap = (size + 64 + KEEP_W - 1) / KEEP_W;
  int window = u_rx.RQ_WINDOW;
  rd_latency = 480;
  $display("%0d one-packet Sends at line rate, window %0d, read latency %0d", count, window,
           rd_latency);
  fill_qp(qpn, psn, ACC_ALL, 5);
  add_rq_db(qpn, count);
  add_delay(rd_latency + 200);
  for (int i = 0; i < count; i++) begin
    send_message(qpn, psn, size, i % 3 == 0, 32'h600D_0000 + i);
    add_delay(gap);
  end
  while (!arrivals.exists(qpn) || arrivals[qpn] < window) @(posedge clk);
  $display("  window filled at cycle %0d, %0d Sends parked before", cycle, parks);
  parks = 0;
  drain();
  final_checks();
  $display("  %0d WQEs in %0d reads, %0d Sends parked after the window filled", wqes_read,
           wqe_reads, parks);
  if (parks != 0) fail($sformatf("%0d Sends parked after the window filled", parks));
  if (wqes_read != count) fail($sformatf("%0d WQEs read for %0d posted", wqes_read, count));
endtask

// write count SRQ WQEs from index first, in ring slots of a 2^log_size ring
task automatic post_srq(int srqn, longint unsigned base, int log_size, int first, int count,
                        ref longint unsigned buffer[longint unsigned], input int len = 512,
                        input int wr_base = 0);
  action_t a;
  for (int i = first; i < first + count; i++) begin
    rwqe_t w;
    w.wr_id = 64'h5B00_0000 + (longint'(srqn) << 16) + wr_base + i;
    w.addr = 64'h1300_0000 + (longint'(srqn) << 20) + (longint'(wr_base + i) << 12);
    w.lkey = recv_key;
    w.len = len;
    buffer[w.wr_id] = w.addr;
    write_rwqe(base + 32 * (i % (1 << log_size)), w);
  end
  a.kind = A_SRQ_DB;
  a.qpn = srqn;
  a.value = first + count;
  script.push_back(a);
endtask

// a Send on an SRQ and its placed bytes, for checks without the per-QP model
typedef struct {
  int qpn;
  byte unsigned payload[];
} srq_send_t;

task automatic srq_send(int qpn, inout int psn, input int size, ref srq_send_t sends[$]);
  srq_send_t one;
  add_packet(qpn, OP_SEND_ONLY, psn, size, 1, 0, 0, 0, 0, 0);
  one.qpn = qpn;
  one.payload = script[$].pkt.payload;
  sends.push_back(one);
  psn = (psn + 1) & PSN_MASK;
endtask

// every completion names a posted WQE once, in SRQ order, and its buffer holds the Send's bytes
task automatic check_srq_sends(srq_send_t sends[$], longint unsigned buffer[longint unsigned],
                               int expected);
  bit seen[longint unsigned];
  int next[int];
  int total = 0;
  longint unsigned last_wr_id[int];
  foreach (got_cqes[q]) begin
    cqe_t list[$];
    list = got_cqes[q];
    next[q] = 0;
    foreach (list[i]) begin
      cqe_t c;
      c = list[i];
      total++;
      if (c.status != ST_SUCCESS) fail($sformatf("QP %0d completion with status %0d", q, c.status));
      if (!buffer.exists(c.wr_id)) begin
        fail($sformatf("unknown wr_id %h", c.wr_id));
        continue;
      end
      if (seen.exists(c.wr_id)) fail($sformatf("SRQ WQE %h consumed twice", c.wr_id));
      seen[c.wr_id] = 1;
      if (last_wr_id.exists(q) && c.wr_id <= last_wr_id[q])
        fail($sformatf("QP %0d bound WQE %h after %h", q, c.wr_id, last_wr_id[q]));
      last_wr_id[q] = c.wr_id;
      // find the QP's i-th Send
      begin
        int n = 0;
        foreach (sends[k]) begin
          if (sends[k].qpn != q) continue;
          if (n++ != i) continue;
          if (c.byte_len != sends[k].payload.size())
            fail($sformatf("QP %0d completion %0d length %0d, expected %0d", q, i, c.byte_len,
                           sends[k].payload.size()));
          foreach (sends[k].payload[b]) begin
            if (host_mem[buffer[c.wr_id]+b] != sends[k].payload[b]) begin
              fail($sformatf("QP %0d Send %0d byte %0d in WQE %h is %02x, expected %02x", q, i, b,
                             c.wr_id, host_mem[buffer[c.wr_id]+b], sends[k].payload[b]));
              break;
            end
          end
        end
      end
    end
  end
  if (total != expected) fail($sformatf("%0d completions, expected %0d", total, expected));
endtask

// a Send First waits for its SRQ WQE, loses it to another QP, and waits again
task automatic test_rewait();
  int srqn = 5;
  int log_size = 4;
  longint unsigned base = SRQ_BASE + 'h4000;
  int psn_a = 300;
  int psn_b = 700;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("Send First that waits twice for its SRQ WQE");
  rd_latency = 300;
  open_ready_percent = 3;
  fill_qp(41, psn_a, ACC_ALL, 1, 1, srqn);
  fill_qp(42, psn_b, ACC_ALL, 1, 1, srqn);
  srq_table_write(srqn, base, log_size);
  post_srq(srqn, base, log_size, 0, 1, buffer, 2048);
  add_delay(20);
  srq_send(41, psn_a, 64, sends);
  add_delay(4);
  // five PMTU packets on QP 42, parked in the unit while the cache is slow to open its wait
  begin
    srq_send_t one;
    byte unsigned all[$];
    one.qpn = 42;
    for (int i = 0; i < 5; i++) begin
      add_packet(42, i == 0 ? OP_SEND_FIRST : i == 4 ? OP_SEND_LAST : OP_SEND_MIDDLE, psn_b + i,
                 256, i == 4, 0, 0, 0, 0, 0);
      foreach (script[$].pkt.payload[b]) all.push_back(script[$].pkt.payload[b]);
    end
    one.payload = all;
    sends.push_back(one);
  end
  add_delay(100);
  post_srq(srqn, base, log_size, 1, 1, buffer, 2048);
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 2);
  $display("  %0d rewaits, %0d with a replay of the same wait in the cycle", rewaits,
           rewait_with_replay);
  if (rewait_with_replay == 0) fail("no rewait met a replay of its own wait");
  if (!got_resps.exists(42) || got_resps[42][$].psn != psn_b + 4 || got_resps[42][$].is_nak)
    fail("QP 42 message not acknowledged");
endtask

// two QPs on one SRQ with back-to-back Sends across the ring's end and a 4 KB boundary
task automatic test_srq_burst();
  int srqn = 6;
  int log_size = 5;
  longint unsigned base = SRQ_BASE + 'h1F00;
  int psn_a = 50;
  int psn_b = 24'hFF_FFF0;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("two QPs share an SRQ with back-to-back Sends, window %0d", u_rx.SRQ_WINDOW);
  rd_latency = 120;
  fill_qp(43, psn_a, ACC_ALL, 3, 1, srqn);
  fill_qp(44, psn_b, ACC_ALL, 3, 1, srqn);
  srq_table_write(srqn, base, log_size);
  post_srq(srqn, base, log_size, 0, 32, buffer);
  add_delay(200);
  for (int i = 0; i < 12; i++) begin
    srq_send(43, psn_a, 1 + $urandom % 512, sends);
    srq_send(44, psn_b, 1 + $urandom % 512, sends);
  end
  drain();
  // reuse the ring slots of the consumed WQEs
  post_srq(srqn, base, log_size, 32, 24, buffer);
  for (int i = 0; i < 16; i++) begin
    srq_send(43, psn_a, 1 + $urandom % 512, sends);
    srq_send(44, psn_b, 1 + $urandom % 512, sends);
  end
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 56);
  $display("  %0d WQEs in %0d reads", wqes_read, wqe_reads);
  if (wqes_read != 56) fail($sformatf("%0d SRQ WQEs read for 56 posted", wqes_read));
endtask


always @(posedge clk) begin
  if (u_rx.ev_valid && u_rx.ev_kind == 3'd0 &&
      (u_rx.park_open || u_rx.park_push || u_rx.park_rewait))
    parks <= parks + 1;
  // count WQEs, since one arrival event carries every WQE of its read
  if (u_rx.ev_valid && u_rx.ev_kind == 3'd1 && !u_rx.ev_is_srq)
    arrivals[u_rx.ev_slot] = (arrivals.exists(u_rx.ev_slot) ? arrivals[u_rx.ev_slot] : 0) +
        $countones(u_rx.u_exec.arrive_mask);
  if (u_rx.u_park.act_valid && u_rx.u_park.act_rewait) begin
    rewaits <= rewaits + 1;
    if (u_rx.u_park.replay_issue && u_rx.u_park.replay_index == u_rx.u_park.act_ctx)
      rewait_with_replay <= rewait_with_replay + 1;
  end
  if (stat_nak_seq) stat_count_nak_seq <= stat_count_nak_seq + 1;
  if (stat_rnr) stat_count_rnr <= stat_count_rnr + 1;
  if (td_valid && td_ready && td_data[`BSR_PH_SYN] != SYN_ACK) begin
    int qpn;
    qpn = td_data[`BSR_TD_SLOT];
    nak_done_ok <= nak_done_ok + 1;
    if (qp_last_write.exists(qpn) &&
        ((((seq_done - qp_last_write[qpn]) & 16'hFFFF) == 0) ||
         (((seq_done - qp_last_write[qpn]) & 16'hFFFF) & 16'h8000)))
      nak_early <= 1;
  end
end

// arrivals held back while the fetch queue is full
int fetch_full_arrivals = 0;

always @(posedge clk)
  if (!rst && u_rx.u_fetch.m_arrive_valid && !u_rx.u_fetch.room) fetch_full_arrivals++;

// many windows topped up at once, so every read tag finishes while requests still queue
task automatic test_fetch_full();
  int first_qpn = 16;
  int qp_count = 24;
  int rounds = 6;
  int psn[24];
  rd_latency = 480;
  $display("%0d QPs top up their windows at once, read latency %0d", qp_count, rd_latency);
  for (int q = 0; q < qp_count; q++) begin
    psn[q] = 1000 + 37 * q;
    fill_qp(first_qpn + q, psn[q], ACC_ALL, 1);
  end

  // post more than a window on every QP, then send to all of them
  for (int q = 0; q < qp_count; q++) add_rq_db(first_qpn + q, 40, 512);
  for (int r = 0; r < rounds; r++)
    for (int q = 0; q < qp_count; q++) send_message(first_qpn + q, psn[q], 64 + 8 * r, r == 1, r);

  drain();
  final_checks();
  $display("  %0d WQEs in %0d reads, %0d cycles with an arrival waiting on a full fetch queue",
           wqes_read, wqe_reads, fetch_full_arrivals);
  if (fetch_full_arrivals == 0) fail("no arrival met a full fetch queue");
endtask

// context word of a QP the model already holds, with the slices from a writeback
function automatic logic [`BSR_CTX_W-1:0] refill_data(int qpn, logic [383:0] rx_slice,
                                                      logic [191:0] rsp_slice);
  logic [`BSR_CTX_W-1:0] d = '0;
  d[`BSR_CB_RX_SLICE] = rx_slice;
  d[`BSR_CB_RSP_SLICE] = rsp_slice;
  d[`BSR_CB_RQ_BASE] = RQ_BASE + (longint'(qpn) << 12);
  d[`BSR_CB_RQ_LOG] = RQ_LOG;
  d[`BSR_CB_MIN_RNR] = 5'd12;
  d[`BSR_CB_PD] = PD;
  d[`BSR_CB_ACCESS] = qps[qpn].access;
  d[`BSR_CB_RECV_CQN] = qpn;
  d[`BSR_CB_PMTU] = $clog2(qps[qpn].pmtu_bytes) - 7;
  return d;
endfunction

// Write back one slot. When fill_qpn is not negative, a fill of that QP is offered in the
// same cycle and held until the receive side has ended the writeback, as an owner that takes
// the writeback first would hold it.
task automatic evict_slot(int qpn, int fill_qpn, output logic [383:0] rx_slice,
                          output logic [191:0] rsp_slice);
  longint limit = cycle + 2000;
  bit rx_done = 0;
  bit rd_done = 0;
  bit fill_done = fill_qpn < 0;
  wb_slot <= qpn;
  wb_valid <= 1;
  if (fill_qpn >= 0) begin
    fill_slot <= fill_qpn;
    fill_data <= refill_data(fill_qpn, '0, '0);
    fill_data[`BSR_CB_RX_EPSN] <= qps[fill_qpn].epsn;
    fill_valid <= 1;
  end
  while (!(rx_done && rd_done && fill_done) && cycle < limit) begin
    @(posedge clk);
    if (wb_ready_rx && !rx_done) begin
      rx_slice = wb_data_rx;
      rx_done = 1;
    end
    if (wb_ready_rd && !rd_done) begin
      rsp_slice = wb_data_rd;
      rd_done = 1;
    end
    if (rx_done && rd_done) wb_valid <= 0;
    if (!fill_done && rx_done && fill_ready_rx && fill_ready_rd) begin
      fill_valid <= 0;
      fill_done = 1;
    end
  end
  wb_valid <= 0;
  fill_valid <= 0;
  if (!rx_done || !rd_done) fail($sformatf("writeback of slot %0d never ended", qpn));
  if (!fill_done) fail($sformatf("fill of slot %0d beside the writeback never ended", fill_qpn));
  @(posedge clk);
endtask

// fill a slot again from its writeback
task automatic refill_slot(int qpn, logic [383:0] rx_slice, logic [191:0] rsp_slice);
  longint limit = cycle + 2000;
  fill_slot <= qpn;
  fill_data <= refill_data(qpn, rx_slice, rsp_slice);
  fill_valid <= 1;
  do @(posedge clk); while (!(fill_ready_rx && fill_ready_rd) && cycle < limit);
  if (cycle >= limit) fail($sformatf("refill of slot %0d never ended", qpn));
  fill_valid <= 0;
  @(posedge clk);
endtask

// check the indices a writeback returns against the model
task automatic check_slice(int qpn, logic [383:0] rx_slice);
  if (rx_slice[23:0] != qps[qpn].epsn[23:0] || rx_slice[66:51] != qps[qpn].cons[15:0] ||
      rx_slice[82:67] != qps[qpn].prod[15:0])
    fail($sformatf("QP %0d writeback EPSN %0d CONS %0d PROD %0d, expected %0d %0d %0d", qpn,
                   rx_slice[23:0], rx_slice[66:51], rx_slice[82:67], qps[qpn].epsn,
                   qps[qpn].cons, qps[qpn].prod));
endtask

// slots written back and filled again while their window reads are in flight
task automatic test_evict();
  int psn[3] = '{500, 900, 1300};
  logic [383:0] rx_slice[3];
  logic [191:0] rsp_slice[3];
  rd_latency = 300;
  $display("writebacks and fills while window reads are in flight, read latency %0d", rd_latency);
  for (int q = 0; q < 2; q++) fill_qp(50 + q, psn[q], ACC_ALL, 1);
  qps[52] = new(52, psn[2], PD, ACC_ALL, 256, 12);
  begin
    ring_t r;
    r.base = RQ_BASE + (longint'(52) << 12);
    r.bytes = 32 << RQ_LOG;
    rings.push_back(r);
  end

  // start window reads on both QPs
  add_rq_db(50, 24, 1024);
  add_rq_db(51, 24, 1024);
  while (script.size() != 0 || rxreq_valid) @(posedge clk);
  while (rd_req_valid || wqe_reads < 2) @(posedge clk);
  $display("  %0d window reads in flight at cycle %0d", reads.size(), cycle);

  // slot 50 out with a fill of QP 52 beside it, then back in before its reads land
  evict_slot(50, 52, rx_slice[0], rsp_slice[0]);
  check_slice(50, rx_slice[0]);
  refill_slot(50, rx_slice[0], rsp_slice[0]);

  // slot 51 out while its reads land, then back in
  evict_slot(51, -1, rx_slice[1], rsp_slice[1]);
  check_slice(51, rx_slice[1]);
  while (reads.size() != 0) @(posedge clk);
  repeat (50) @(posedge clk);
  refill_slot(51, rx_slice[1], rsp_slice[1]);
  $display("  slots back at cycle %0d", cycle);

  // traffic on all three QPs
  add_rq_db(52, 16, 1024);
  for (int r = 0; r < 10; r++)
    for (int q = 0; q < 3; q++) send_message(50 + q, psn[q], 100 + 40 * r, r % 4 == 0, r);
  drain();
  final_checks();
  $display("  %0d WQEs in %0d reads", wqes_read, wqe_reads);
endtask

// receive flush after the move to ERR, with a message in progress and posts in ERR
task automatic test_rqflush();
  int psn[int];
  int bad_key = 32'h0000_0912;
  $display("receive flush ranges after the move to ERR");
  for (int q = 20; q <= 24; q++) begin
    psn[q] = 300 * q;
    fill_qp(q, psn[q], ACC_ALL, 1);
  end

  // two whole Sends, then a Send cut off after two packets
  add_rq_db(20, 6, 4096);
  send_message(20, psn[20], 100);
  send_message(20, psn[20], 200);
  add_packet(20, OP_SEND_FIRST, psn[20], 256, 0);
  add_packet(20, OP_SEND_MIDDLE, psn[20] + 1, 256, 0);
  add_rq_flush(20);
  add_rq_db(20, 3, 4096);
  add_packet(20, OP_SEND_ONLY, psn[20] + 2, 64, 1);
  add_rq_flush(20);
  add_rq_db(20, 2, 4096);

  // no message in progress
  add_rq_db(21, 4, 4096);
  send_message(21, psn[21], 64);
  add_rq_flush(21);

  // nothing posted at all
  add_rq_flush(22);

  // a bad opcode sequence has completed the bound WQE already
  add_rq_db(23, 4, 4096);
  add_packet(23, OP_SEND_FIRST, psn[23], 256, 0);
  add_packet(23, OP_WRITE_MIDDLE, psn[23] + 1, 256, 0);
  add_rq_flush(23);

  // a key fault in the placement stage completes the bound WQE just ahead of the flush
  add_rq_db(24, 3, 4096);
  qps[24].ring[0].lkey = bad_key;
  write_rwqe(RQ_BASE + (longint'(24) << 12), qps[24].ring[0]);
  add_packet(24, OP_SEND_FIRST, psn[24], 256, 0);
  add_rq_flush(24);
  drain();
  final_checks();
endtask

// QPs on an SRQ: the flush names the WQE of a message in progress and asks for the event
task automatic test_rqflush_srq();
  int psn_a = 77;
  int psn_b = 4000;
  longint unsigned buffer[longint unsigned];
  $display("receive flush of QPs on an SRQ");
  fill_qp(26, psn_a, ACC_ALL, 1, 1, 4);
  fill_qp(27, psn_b, ACC_ALL, 1, 1, 4);
  srq_table_write(4, SRQ_BASE, 5);
  post_srq(4, SRQ_BASE, 5, 0, 4, buffer);
  add_delay(200);
  add_packet(26, OP_SEND_FIRST, psn_a, 256, 0, 0, 0, 0, 0, 0);
  add_packet(27, OP_SEND_ONLY, psn_b, 64, 1, 0, 0, 0, 0, 0);
  add_delay(400);
  add_rq_flush(26, 1, 1, 64'h5B00_0000 + (longint'(4) << 16), 0);
  add_rq_flush(27, 1);
  add_packet(26, OP_SEND_MIDDLE, psn_a + 1, 256, 0, 0, 0, 0, 0, 0);
  add_rq_flush(26, 1);
  drain();
  final_checks(0);
  if (!got_cqes.exists(27) || got_cqes[27].size() != 1 || got_cqes[27][0].status != ST_SUCCESS)
    fail("QP 27 Send did not complete once before its flush");
  if (got_cqes.exists(26)) fail("QP 26 completed a receive that was still in progress");
endtask

// Writes without immediate end with a placement check, and length faults carry status 9
task automatic test_write_checks();
  int psn_a = 500;
  int psn_b = 9000;
  int probes;
  cqe_t list[$];
  $display("placement checks of Writes and Write length faults");
  fill_qp(30, psn_a, ACC_ALL, 1);
  fill_qp(31, psn_b, ACC_ALL, 1);
  add_rq_db(30, 2, 4096);
  add_rq_db(31, 2, 4096);
  write_message(30, psn_a, WRITE_VA, 300);
  write_message(30, psn_a, WRITE_VA + 'h1000, 64);
  write_message(30, psn_a, WRITE_VA, 0);
  write_message(30, psn_a, WRITE_VA + 'h2000, 32, 1, 32'h1234);
  add_packet(30, OP_WRITE_ONLY, psn_a, 64, 1, WRITE_VA, write_key, 128);
  add_packet(31, OP_WRITE_ONLY_IMM, psn_b, 64, 1, WRITE_VA, write_key, 100, 32'h55);
  drain();
  final_checks();
  probes = got_probes.exists(30) ? got_probes[30] : 0;
  if (probes != 2) fail($sformatf("QP 30: %0d placement checks for 2 Writes with data", probes));
  if (got_probes.exists(31)) fail("QP 31: placement check for a Write with Immediate");
  if (got_cqes.exists(30)) begin
    list = got_cqes[30];
    if (!list[$].qp_error || list[$].status != ST_REM_INV_REQ_ERR)
      fail($sformatf("QP 30: length fault reported with error %0d status %0d", list[$].qp_error,
                     list[$].status));
  end
  if (got_cqes.exists(31)) begin
    list = got_cqes[31];
    if (list[0].qp_error || list[0].status != ST_REM_INV_REQ_ERR ||
        list[0].opcode != CQ_RECV_WRITE_IMM || list[0].wqe_idx != 0)
      fail($sformatf("QP 31: length fault completed with status %0d opcode %0d index %0d",
                     list[0].status, list[0].opcode, list[0].wqe_idx));
  end
endtask

// receive WQE pool probes
int pool_copy_b = 0;
int pool_forwards = 0;
int pool_stale = 0;
int pool_epoch_drops = 0;
int pool_starved = 0;
int pool_refills = 0;
int pool_fresh_frees = 0;
int pool_drain_beside = 0;
int qp_reads[int];

always @(posedge clk) begin
  if (!rst) begin
    if (u_rx.u_exec.ev_valid && u_rx.u_exec.bind_free && u_rx.u_exec.pool_use_b)
      pool_copy_b <= pool_copy_b + 1;
    if (u_rx.u_pipe.s_rxreq_valid && u_rx.u_pipe.item_held ||
        u_rx.u_pipe.s_replay_valid && u_rx.u_pipe.replay_held)
      pool_forwards <= pool_forwards + 1;
    if (u_rx.u_exec.ev_valid && u_rx.ev_kind == 3'd1 && !u_rx.ev_is_srq &&
        u_rx.u_exec.arrive_rq_drop != 0)
      pool_stale <= pool_stale + 1;
    if (u_rx.u_exec.ev_valid && u_rx.ev_kind == 3'd1 && !u_rx.ev_is_srq &&
        u_rx.u_exec.arrive_in_run && u_rx.u_exec.arrive_qpn == u_rx.u_exec.ctx_qpn &&
        u_rx.u_exec.arrive_epoch != u_rx.u_exec.ev_epoch)
      pool_epoch_drops <= pool_epoch_drops + 1;
    if (u_rx.u_pool.starved_enq) pool_starved <= pool_starved + 1;
    if (u_rx.u_pool.starved_pop) pool_refills <= pool_refills + 1;
    if (u_rx.u_pool.bind_free && u_rx.u_pool.fresh_left) pool_fresh_frees <= pool_fresh_frees + 1;
    if (u_rx.u_pool.drain_go && u_rx.u_pipe.admit) pool_drain_beside <= pool_drain_beside + 1;
    if (rd_req_valid && rd_req_ready) begin
      int q;
      q = int'((rd_req_addr - RQ_BASE) >> 12);
      qp_reads[q] = qp_reads.exists(q) ? qp_reads[q] + 1 : 1;
    end
  end
end

// pool probes of the reclaim, the fence return and single-WQE reads
int pool_reclaims = 0;
int pool_fence_returns = 0;
int single_reads = 0;

always @(posedge clk) begin
  if (!rst) begin
    if (u_rx.u_exec.ev_valid && u_rx.u_exec.rel_valid && u_rx.ev_kind == 3'd5) begin
      if (u_rx.u_exec.epoch_step) pool_reclaims <= pool_reclaims + 1;
      else pool_fence_returns <= pool_fence_returns + 1;
    end
    if (rd_req_valid && rd_req_ready && rd_req_len == 32) single_reads <= single_reads + 1;
  end
end

function automatic int reads_of(int qpn);
  return qp_reads.exists(qpn) ? qp_reads[qpn] : 0;
endfunction

// wait until the script has gone out and the unit is quiet for a while
task automatic settle(int cycles);
  while (script.size() != 0 || rxreq_valid) @(posedge clk);
  repeat (cycles) @(posedge clk);
endtask

// write back every slot used, then every pool entry and credit must be free
task automatic check_pool_empty(int slots[$]);
  logic [383:0] rx_slice;
  logic [191:0] rsp_slice;
  int held;
  foreach (slots[i]) evict_slot(slots[i], -1, rx_slice, rsp_slice);
  repeat (100) @(posedge clk);
  held = int'(u_rx.u_pool.fresh_reg) - int'(u_rx.u_pool.u_free.count);
  $display("  after %0d writebacks: %0d entries held, %0d of %0d credits free", slots.size(),
           held, u_rx.u_pool.credit_reg, u_rx.POOL_SIZE);
  if (held != 0 || int'(u_rx.u_pool.credit_reg) != u_rx.POOL_SIZE)
    fail($sformatf("pool not empty: %0d entries held, %0d credits", held,
                   u_rx.u_pool.credit_reg));
endtask

// P1: a slot written back with its reads in flight, the reads land before the next fill
task automatic test_pool_p1();
  int qpn = 60;
  int psn = 3000;
  logic [383:0] rx_slice;
  logic [191:0] rsp_slice;
  rd_latency = 300;
  $display("writeback with window reads in flight, arrivals before the next fill");
  fill_qp(qpn, psn, ACC_ALL, 1);
  add_rq_db(qpn, 12, 512);
  while (script.size() != 0 || rxreq_valid) @(posedge clk);
  while (rd_req_valid || reads.size() == 0) @(posedge clk);
  evict_slot(qpn, -1, rx_slice, rsp_slice);
  check_slice(qpn, rx_slice);
  while (reads.size() != 0) @(posedge clk);
  repeat (50) @(posedge clk);
  $display("  %0d stale arrivals before the fill", pool_stale);
  if (pool_stale == 0) fail("no arrival came between the writeback and the fill");
  refill_slot(qpn, rx_slice, rsp_slice);
  for (int i = 0; i < 10; i++) send_message(qpn, psn, 64 + 8 * i, i % 3 == 0, i);
  drain();
  final_checks();
  check_pool_empty('{qpn});
endtask

// P2: the same QP written back and filled again, old and new reads of one WQE both land
task automatic test_pool_p2();
  int qpn = 61;
  int psn = 4000;
  logic [383:0] rx_slice;
  logic [191:0] rsp_slice;
  rd_latency = 300;
  $display("same QP back in its slot while the reads of its first window are in flight");
  fill_qp(qpn, psn, ACC_ALL, 1);
  add_rq_db(qpn, 12, 512);
  while (script.size() != 0 || rxreq_valid) @(posedge clk);
  while (rd_req_valid || reads.size() == 0) @(posedge clk);
  evict_slot(qpn, -1, rx_slice, rsp_slice);
  refill_slot(qpn, rx_slice, rsp_slice);
  for (int i = 0; i < 10; i++) send_message(qpn, psn, 64 + 8 * i, i % 3 == 0, i);
  drain();
  final_checks();
  $display("  %0d arrivals dropped by their epoch", pool_epoch_drops);
  if (pool_epoch_drops == 0) fail("no old arrival met the new run of its slot");
  check_pool_empty('{qpn});
endtask

// P3: Sends of one QP in consecutive cycles bind consecutive WQEs
task automatic test_pool_p3();
  int qpn = 62;
  int psn = 5000;
  $display("back-to-back one-packet Sends of one QP");
  back_to_back = 1;
  ready_percent = 100;
  fill_qp(qpn, psn, ACC_ALL, 1);
  add_rq_db(qpn, 48, 256);
  add_delay(300);
  for (int i = 0; i < 40; i++) send_message(qpn, psn, 16 + i, i % 5 == 0, i);
  drain();
  final_checks();
  $display("  %0d binds took the second pool copy, %0d were held behind an arrival", pool_copy_b,
           pool_forwards);
  if (pool_copy_b == 0) fail("no bind followed a bind of its slot");
  check_pool_empty('{qpn});
endtask

// P4: an arrival at the execute stage and a bind of the same WQE right behind it
task automatic test_pool_p4();
  int qpn = 63;
  int psn = 6000;
  $display("Sends that meet the arrival of their WQE in the pipeline");
  back_to_back = 1;
  ready_percent = 100;
  fill_qp(qpn, psn, ACC_ALL, 1);
  for (int d = 4; d < 60; d++) begin
    add_rq_db(qpn, 1, 256);
    add_delay(d);
    send_message(qpn, psn, 32, 0, d);
    add_delay(80);
  end
  drain();
  final_checks();
  $display("  %0d items held behind an arrival of their slot, %0d Sends parked", pool_forwards,
           parks);
  if (pool_forwards == 0) fail("no bind met the arrival of its WQE");
  check_pool_empty('{qpn});
endtask

// P5: idle and errored QPs hold the whole pool while another QP needs a WQE
task automatic test_pool_p5();
  int psn[int];
  int idle[$] = '{3, 4};
  int all[$];
  $display("pool held by idle and errored QPs, pool of %0d", u_rx.POOL_SIZE);
  rd_latency = 100;
  for (int q = 1; q <= 6; q++) begin
    psn[q] = 100 * q;
    fill_qp(q, psn[q], ACC_ALL, 1);
    all.push_back(q);
  end

  // fill the pool with prefetched windows
  for (int q = 1; q <= 4; q++) add_rq_db(q, 16, 512);
  settle(400);
  $display("  %0d credits left after four doorbells", u_rx.u_pool.credit_reg);
  if (u_rx.u_pool.credit_reg != 0) fail("four full windows did not take the whole pool");

  // a doorbell while the pool is short prefetches nothing
  add_rq_db(6, 8, 512);
  settle(300);
  if (reads_of(6) != 0) fail("doorbell prefetched while the pool was short");

  // a Send that finds no entry parks on the starved list
  add_rq_db(5, 4, 512);
  for (int i = 0; i < 4; i++) send_message(5, psn[5], 40 + i, 0, i);
  repeat (600) @(posedge clk);
  $display("  %0d starved pushes, %0d completions on QP 5", pool_starved,
           got_cqes.exists(5) ? got_cqes[5].size() : 0);
  if (pool_starved == 0) fail("no Send was put on the starved list");

  // a fault on QP 1 and a flush of QP 2 give their windows back
  add_packet(1, OP_SEND_FIRST, psn[1], 256, 0);
  add_packet(1, OP_WRITE_MIDDLE, psn[1] + 1, 256, 0);
  add_rq_flush(1);
  add_rq_flush(2);
  for (int i = 0; i < 4; i++) send_message(6, psn[6], 80 + i, 1, i);
  foreach (idle[k]) send_message(idle[k], psn[idle[k]], 64, 0, 0);
  drain();
  final_checks();
  $display("  %0d refill events", pool_refills);
  if (pool_refills == 0) fail("no refill event ran");
  check_pool_empty(all);
endtask

// P6: starved QPs get the credits that a busy QP gives back
task automatic test_pool_p6();
  int psn[int];
  int all[$];
  $display("starved QPs beside a QP that binds without pause, pool of %0d", u_rx.POOL_SIZE);
  rd_latency = 60;
  for (int q = 8; q <= 15; q++) begin
    psn[q] = 77 * q;
    fill_qp(q, psn[q], ACC_ALL, 1);
    all.push_back(q);
  end
  for (int q = 8; q <= 11; q++) add_rq_db(q, 40, 256);
  settle(300);
  for (int q = 12; q <= 15; q++) begin
    add_rq_db(q, 6, 256);
    for (int i = 0; i < 6; i++) send_message(q, psn[q], 24 + i, i == 2, i);
  end
  for (int i = 0; i < 32; i++) send_message(8, psn[8], 32, 0, i);
  drain();
  final_checks();
  $display("  %0d starved pushes, %0d refill events", pool_starved, pool_refills);
  if (pool_refills < 4) fail("fewer refill events than starved QPs");
  check_pool_empty(all);
endtask

// P7: binds give entries back while fresh numbers still come from the counter
task automatic test_pool_p7();
  int qpn = 20;
  int psn = 700;
  $display("binds straight after reset, pool of %0d", u_rx.POOL_SIZE);
  back_to_back = 1;
  ready_percent = 100;
  fill_qp(qpn, psn, ACC_ALL, 1);

  // post in rounds that fit the ring
  for (int r = 0; r < 4; r++) begin
    add_rq_db(qpn, 40, 64);
    for (int i = 0; i < 40; i++) send_message(qpn, psn, 8, 0, i);
    settle(100);
  end
  drain();
  final_checks();
  $display("  %0d entries given back before the counter ran out", pool_fresh_frees);
  if (pool_fresh_frees == 0) fail("no entry came back while the counter was running");
  check_pool_empty('{qpn});
endtask

// P8: writebacks of full windows while another QP keeps binding
task automatic test_pool_p8();
  int psn = 900;
  int busy = 35;
  logic [383:0] rx_slice;
  logic [191:0] rsp_slice;
  int longest = 0;
  $display("writebacks of full windows beside a stream of Sends");
  rd_latency = 40;
  for (int q = 30; q <= 34; q++) fill_qp(q, 10 * q, ACC_ALL, 1);
  fill_qp(busy, psn, ACC_ALL, 1);
  for (int q = 30; q <= 34; q++) add_rq_db(q, 20, 256);
  add_rq_db(busy, 60, 256);
  settle(300);
  for (int i = 0; i < 60; i++) send_message(busy, psn, 16, 0, i);
  begin
    int start_items = items_sent;
    while (items_sent < start_items + 10) @(posedge clk);
  end
  for (int q = 30; q <= 34; q++) begin
    longint start = cycle;
    evict_slot(q, -1, rx_slice, rsp_slice);
    check_slice(q, rx_slice);
    if (cycle - start > longest) longest = cycle - start;
  end
  drain();
  final_checks();
  $display("  longest writeback %0d cycles, %0d entries freed beside an admitted event", longest,
           pool_drain_beside);
  if (pool_drain_beside == 0) fail("no entry was freed beside an admitted event");
  check_pool_empty('{busy});
endtask

// many QPs receive into a small pool
task automatic test_pool_random();
  int num_qps = 16;
  int steps = 600;
  int psn[int];
  int all[$];
  $display("random Sends over %0d QPs, pool of %0d", num_qps, u_rx.POOL_SIZE);
  rd_latency = 80;
  ready_percent = 90;
  for (int q = 40; q < 40 + num_qps; q++) begin
    psn[q] = $urandom & PSN_MASK;
    fill_qp(q, psn[q], ACC_ALL, 1 + ($urandom % 2));
    add_rq_db(q, 4 + ($urandom % 12), 2048);
    all.push_back(q);
  end
  for (int s = 0; s < steps; s++) begin
    int q = 40 + ($urandom % num_qps);
    int kind = $urandom % 10;
    if (kind == 0) add_rq_db(q, 1 + ($urandom % 8), 2048);
    else if (kind == 1) write_message(q, psn[q], WRITE_VA + 'h1_0000 * (q - 40), $urandom % 600);
    else if (qps[q].cons + 1 >= qps[q].prod && kind < 8) add_rq_db(q, 1 + ($urandom % 4), 2048);
    else send_message(q, psn[q], $urandom % 1500, kind == 2, $urandom);
  end
  drain(5000);
  final_checks();
  $display("  %0d starved pushes, %0d refill events, %0d stale arrivals, %0d reclaims",
           pool_starved, pool_refills, pool_stale, pool_reclaims);
  if (pool_starved == 0) fail("the pool never ran short");
  check_pool_empty(all);
endtask

// SRQ limit: one event at the bind that leaves fewer WQEs than the limit, none at it
task automatic test_srq_limit();
  int srqn = 7;
  longint unsigned base = SRQ_BASE + 'h8000;
  int psn_a = 120;
  int psn_b = 3300;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("SRQ limit of 8 with 12 WQEs posted");
  fill_qp(45, psn_a, ACC_ALL, 3, 1, srqn);
  fill_qp(46, psn_b, ACC_ALL, 3, 1, srqn);
  srq_table_write(srqn, base, 5, 8);
  post_srq(srqn, base, 5, 0, 12, buffer, 1024);
  add_delay(200);
  drain();
  if (limit_count(srqn) != 0) fail("limit event before any bind");

  // bring the count down to the limit
  for (int i = 0; i < 2; i++) begin
    srq_send(45, psn_a, 64 + $urandom % 512, sends);
    srq_send(46, psn_b, 64 + $urandom % 512, sends);
  end
  drain();
  $display("  4 binds, 8 WQEs left: %0d limit events", limit_count(srqn));
  if (limit_count(srqn) != 0) fail("limit event with the count at the limit");

  // one below the limit, then further down
  srq_send(45, psn_a, 200, sends);
  drain();
  $display("  5 binds, 7 WQEs left: %0d limit events", limit_count(srqn));
  check_limit(srqn, '{5});
  for (int i = 0; i < 3; i++) srq_send(46, psn_b, 64 + $urandom % 512, sends);
  drain();

  // a doorbell does not rearm
  post_srq(srqn, base, 5, 12, 4, buffer, 1024);
  add_delay(100);
  srq_send(45, psn_a, 100, sends);
  srq_send(46, psn_b, 100, sends);
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 10);
  check_limit(srqn, '{5});
endtask

// a zero limit never raises the event, down to an empty SRQ
task automatic test_srq_limit_zero();
  int srqn = 8;
  longint unsigned base = SRQ_BASE + 'h9000;
  int psn = 640;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("SRQ with a zero limit drained to empty");
  fill_qp(47, psn, ACC_ALL, 3, 1, srqn);
  srq_table_write(srqn, base, 4, 0);
  post_srq(srqn, base, 4, 0, 6, buffer);
  add_delay(200);
  for (int i = 0; i < 6; i++) srq_send(47, psn, 32 + $urandom % 256, sends);
  drain();
  $display("  6 binds, 0 WQEs left: %0d limit events", limit_count(srqn));
  final_checks(0);
  check_srq_sends(sends, buffer, 6);
  check_limit(srqn, '{});
endtask

// a table write rearms the SRQ, also with a limit above the WQEs posted after it
task automatic test_srq_limit_rearm();
  int srqn = 9;
  longint unsigned base = SRQ_BASE + 'hA000;
  int psn = 2000;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("SRQ limit rearmed by table writes");
  fill_qp(48, psn, ACC_ALL, 3, 1, srqn);
  srq_table_write(srqn, base, 4, 4);
  post_srq(srqn, base, 4, 0, 6, buffer);
  add_delay(200);
  for (int i = 0; i < 3; i++) srq_send(48, psn, 64 + $urandom % 256, sends);
  drain();
  check_limit(srqn, '{3});

  // rewrite with a limit of 5, which the table write itself does not raise
  srq_table_write(srqn, base, 4, 5);
  post_srq(srqn, base, 4, 0, 6, buffer, 512, 'h100);
  add_delay(200);
  drain();
  $display("  rewritten with limit 5 and 6 WQEs: %0d limit events", limit_count(srqn));
  if (limit_count(srqn) != 1) fail("limit event from a table write or a doorbell");
  for (int i = 0; i < 3; i++) srq_send(48, psn, 64 + $urandom % 256, sends);
  drain();
  check_limit(srqn, '{3, 2});

  // a limit of 10 over 3 WQEs raises the event at the first bind
  srq_table_write(srqn, base, 4, 10);
  post_srq(srqn, base, 4, 0, 3, buffer, 512, 'h200);
  add_delay(200);
  srq_send(48, psn, 100, sends);
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 7);
  check_limit(srqn, '{3, 2, 1});
endtask

// the bind that crosses the limit is the one a receive flush then reports for the QP
task automatic test_srq_limit_flush();
  int srqn = 10;
  longint unsigned base = SRQ_BASE + 'hB000;
  int psn_a = 70;
  int psn_b = 5000;
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("SRQ limit event and receive flush of a QP on the SRQ close together");
  fill_qp(49, psn_a, ACC_ALL, 1, 1, srqn);
  fill_qp(50, psn_b, ACC_ALL, 1, 1, srqn);
  srq_table_write(srqn, base, 4, 3);
  post_srq(srqn, base, 4, 0, 4, buffer);
  add_delay(200);
  srq_send(50, psn_b, 64, sends);
  drain();

  add_packet(49, OP_SEND_FIRST, psn_a, 256, 0, 0, 0, 0, 0, 0);
  add_rq_flush(49, 1, 1, 64'h5B00_0000 + (longint'(srqn) << 16) + 1, 1);
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 1);
  check_limit(srqn, '{2});
  if (got_cqes.exists(49)) fail("QP 49 completed a receive that was still in progress");
endtask

// With the event queue full, a crossing bind leaves the SRQ armed and a later bind raises it.
task automatic test_srq_limit_busy();
  int srqns[3] = '{11, 12, 13};
  int qpns[3] = '{51, 52, 53};
  int psns[3] = '{100, 200, 300};
  longint unsigned buffer[longint unsigned];
  srq_send_t sends[$];
  $display("SRQ limit events held back while the completion engine takes none");
  limit_ready_percent = 0;
  for (int s = 0; s < 3; s++) begin
    fill_qp(qpns[s], psns[s], ACC_ALL, 1, 1, srqns[s]);
    srq_table_write(srqns[s], SRQ_BASE + 'hC000 + s * 'h400, 4, 2);
    post_srq(srqns[s], SRQ_BASE + 'hC000 + s * 'h400, 4, 0, 3, buffer);
  end
  add_delay(200);
  for (int s = 0; s < 3; s++) begin
    srq_send(qpns[s], psns[s], 64, sends);
    srq_send(qpns[s], psns[s], 64, sends);
    settle(300);
  end
  $display("  SRQs 11, 12, 13 raised %0d, %0d, %0d events with none taken",
           limit_binds.exists(11) ? limit_binds[11].size() : 0,
           limit_binds.exists(12) ? limit_binds[12].size() : 0,
           limit_binds.exists(13) ? limit_binds[13].size() : 0);
  if (!limit_binds.exists(11) || !limit_binds.exists(12) || limit_binds.exists(13))
    fail("the first two SRQs did not fill the event queue ahead of the third");
  limit_ready_percent = 100;
  settle(50);
  srq_send(qpns[2], psns[2], 64, sends);
  drain();
  final_checks(0);
  check_srq_sends(sends, buffer, 7);
  check_limit(11, '{2});
  check_limit(12, '{2});
  check_limit(13, '{3});
endtask

// entries and credits of the pool, without writing any slot back
task automatic check_pool_free(string when);
  int held;
  held = int'(u_rx.u_pool.fresh_reg) - int'(u_rx.u_pool.u_free.count);
  $display("  %s: %0d entries held, %0d of %0d credits free", when, held,
           u_rx.u_pool.credit_reg, u_rx.POOL_SIZE);
  if (held != 0 || int'(u_rx.u_pool.credit_reg) != u_rx.POOL_SIZE)
    fail($sformatf("%s: pool not free, %0d entries held, %0d credits", when, held,
                   u_rx.u_pool.credit_reg));
endtask

// A read held across writebacks and fills of its slot, one pair short of the epoch's wrap,
// lands inside the run that the same QP requested again.
task automatic test_pool_epoch_wrap();
  int qpn = 50;
  int psn = 7000;
  int pairs = (1 << u_rx.EPOCH_W) - 1;
  int old_reads;
  logic [383:0] rx_slice;
  logic [191:0] rsp_slice;
  $display("read held over %0d writebacks and fills of its slot, epoch of %0d bits", pairs,
           u_rx.EPOCH_W);
  hold_base = RQ_BASE + (longint'(qpn) << 12);
  hold_bytes = 4096;
  fill_qp(qpn, psn, ACC_ALL, 1);
  add_rq_db(qpn, 4, 512);
  settle(50);
  old_reads = reads.size();
  $display("  %0d reads held", old_reads);
  if (old_reads == 0) fail("no read was held");
  for (int i = 0; i < pairs; i++) begin
    evict_slot(qpn, -1, rx_slice, rsp_slice);
    refill_slot(qpn, rx_slice, rsp_slice);
  end

  // the same WQEs are requested again, then the old reads land first
  add_rq_db(qpn, 1, 512);
  settle(50);
  $display("  %0d reads held after the new request", reads.size());
  if (reads.size() <= old_reads) fail("the refilled slot requested nothing");
  release_held(old_reads);
  repeat (200) @(posedge clk);
  $display("  %0d arrivals dropped by their epoch", pool_epoch_drops);
  if (pool_epoch_drops == 0) fail("no old arrival met the new run of its slot");
  hold_bytes = 0;
  release_held();
  for (int i = 0; i < 5; i++) send_message(qpn, psn, 48 + i, i == 2, i);
  drain();
  final_checks();
  check_pool_empty('{qpn});
endtask

// P5: idle QPs with full windows hold the whole pool, and a starved QP is served from them
task automatic test_pool_reclaim();
  int psn[int];
  int all[$];
  $display("idle QPs hold the pool while another QP starves, pool of %0d", u_rx.POOL_SIZE);
  rd_latency = 100;
  for (int q = 1; q <= 5; q++) begin
    psn[q] = 100 * q;
    fill_qp(q, psn[q], ACC_ALL, 1);
    all.push_back(q);
  end
  for (int q = 1; q <= 4; q++) add_rq_db(q, 16, 512);
  settle(400);
  $display("  %0d credits left after four doorbells", u_rx.u_pool.credit_reg);
  if (u_rx.u_pool.credit_reg != 0) fail("four full windows did not take the whole pool");

  // nothing else frees an entry, so only a reclaim can serve QP 5
  add_rq_db(5, 6, 512);
  for (int i = 0; i < 6; i++) send_message(5, psn[5], 40 + i, i == 3, i);
  drain();
  $display("  %0d starved pushes, %0d reclaims, %0d completions on QP 5", pool_starved,
           pool_reclaims, got_cqes.exists(5) ? got_cqes[5].size() : 0);
  if (pool_starved == 0) fail("no Send was put on the starved list");
  if (pool_reclaims == 0) fail("no idle slot gave its window back");

  // the idle QPs fetch their WQEs again when they receive
  for (int q = 1; q <= 4; q++)
    for (int i = 0; i < 3; i++) send_message(q, psn[q], 24 + i, 0, i);
  drain();
  final_checks();
  check_pool_empty(all);
endtask

// single-WQE reads at every lane of a beat, and a full window that starts at an odd lane
task automatic test_pool_single();
  int qpn = 52;
  int psn = 8000;
  $display("one WQE posted per Send, then a window that starts inside a beat");
  rd_latency = 60;
  fill_qp(qpn, psn, ACC_ALL, 1);
  for (int i = 0; i < 12; i++) begin
    add_rq_db(qpn, 1, 256);
    add_delay(150);
    send_message(qpn, psn, 16 + i, i % 4 == 1, i);
    add_delay(150);
  end
  settle(200);
  $display("  %0d reads of one WQE", single_reads);
  if (single_reads < 12) fail("fewer single-WQE reads than doorbells");
  add_rq_db(qpn, 1, 256);
  add_delay(150);
  add_rq_db(qpn, 20, 256);
  for (int i = 0; i < 21; i++) send_message(qpn, psn, 32 + i, i % 5 == 0, i);
  drain();
  final_checks();
  check_pool_empty('{qpn});
endtask

// a fault found by the post stage gives the window back at once, before any flush
task automatic test_pool_fence_return();
  int qpn = 13;
  int psn = 650;
  rwqe_t w;
  $display("Send into a WQE with a bad key, window returned at the post stage fence");
  fill_qp(qpn, psn, ACC_ALL, 1);
  add_rq_db(qpn, 12, 4096);
  qps[qpn].ring[qps[qpn].cons + 1].lkey = 32'h0000_0912;
  w = qps[qpn].ring[qps[qpn].cons + 1];
  write_rwqe(RQ_BASE + (longint'(qpn) << 12) + 32 * (qps[qpn].cons + 1), w);
  settle(300);
  send_message(qpn, psn, 64);
  send_message(qpn, psn, 64);
  send_message(qpn, psn, 64);
  drain();
  final_checks();
  $display("  %0d windows returned at a post stage fence", pool_fence_returns);
  if (pool_fence_returns == 0) fail("the post stage fence returned no window");
  check_pool_free("after the fence");
  check_pool_empty('{qpn});
endtask

task automatic run_test();
  case (test_name)
    "basic": test_basic();
    "dup": test_dup();
    "oos": test_oos();
    "srq": test_srq();
    "nowqe": test_nowqe();
    "rnr": test_rnr();
    "stream": test_stream();
    "nakwait": test_nakwait(0);
    "slverr": test_nakwait(1);
    "access": test_access();
    "wrap": test_wrap();
    "random": test_random();
    "burst_sends": test_burst_sends();
    "rewait": test_rewait();
    "srq_burst": test_srq_burst();
    "fetch_full": test_fetch_full();
    "evict": test_evict();
    "rqflush": test_rqflush();
    "rqflush_srq": test_rqflush_srq();
    "write_checks": test_write_checks();
    "pool_p1": test_pool_p1();
    "pool_p2": test_pool_p2();
    "pool_p3": test_pool_p3();
    "pool_p4": test_pool_p4();
    "pool_p5": test_pool_p5();
    "pool_p6": test_pool_p6();
    "pool_p7": test_pool_p7();
    "pool_p8": test_pool_p8();
    "pool_random": test_pool_random();
    "pool_epoch_wrap": test_pool_epoch_wrap();
    "pool_reclaim": test_pool_reclaim();
    "pool_single": test_pool_single();
    "pool_fence_return": test_pool_fence_return();
    "srq_limit": test_srq_limit();
    "srq_limit_zero": test_srq_limit_zero();
    "srq_limit_rearm": test_srq_limit_rearm();
    "srq_limit_flush": test_srq_limit_flush();
    "srq_limit_busy": test_srq_limit_busy();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
