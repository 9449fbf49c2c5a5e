// Requester completion, moves to ERR

// Watch timer requests per QP (0 idle, 1 move to ERR taken, 2 disarm seen)
int qperr_timer_state[MAX_QP];
bit qperr_was_armed[MAX_QP];

always @(posedge clk) begin
  if (!rst && m_tmr_valid && m_tmr_ready) begin
    if (qperr_timer_state[qp_of(m_tmr_qpn)] == 2 && m_tmr_kind != 0)
      fail_check($sformatf("QP %0d: timer kind %0d requested after the move to ERR",
                           qp_of(m_tmr_qpn), m_tmr_kind));
    else if (qperr_timer_state[qp_of(m_tmr_qpn)] == 1 && m_tmr_kind == 0)
      qperr_timer_state[qp_of(m_tmr_qpn)] = 2;
  end
end

function automatic logic [`BSR_CI_W-1:0] qperr_item(int qp);
  logic [`BSR_CI_W-1:0] item = '0;
  item[`BSR_CI_SLOT] = qp;
  item[`BSR_CI_STATE] = `BSR_QPS_ERR;
  item[`BSR_CI_QPN] = QPN_BASE + qp;
  item[`BSR_CI_KIND] = `BSR_LK_QPERR;
  return item;
endfunction

// Send the firmware move to ERR and update the reference once it is taken
task automatic send_qperr(int qp, bit wait_taken = 1);
  @(negedge clk);
  s_comp_valid = 1'b1;
  s_comp_data  = qperr_item(qp);
  pins_out[qp]++;
  @(posedge clk);
  while (!s_comp_ready) @(posedge clk);
  items_sent++;
  if (qperr_timer_state[qp] == 0) begin
    qperr_timer_state[qp] = 1;
    qperr_was_armed[qp] = tmr_last_kind[qp] != 0;
  end
  qps[qp].on_qperr();
  if (wait_taken) begin
    @(negedge clk);
    s_comp_valid = 1'b0;
  end
endtask

// Send a TIMER item with a kind and generation saved earlier
task automatic fire_saved_timer(int qp, int kind, int gen);
  logic [`BSR_CI_W-1:0] item = '0;
  item[`BSR_CI_SLOT] = qp;
  item[`BSR_CI_STATE] = `BSR_QPS_ERR;
  item[`BSR_CI_QPN] = QPN_BASE + qp;
  item[`BSR_CI_KIND] = `BSR_LK_TIMER;
  item[`BSR_LB_TIMER_KIND] = kind;
  item[`BSR_LB_TIMER_GEN] = gen;
  send_item(item);
endtask

// The timer of a QP in ERR must end disarmed and stay so
function automatic void expect_disarmed(int qp);
  if (tmr_last_kind[qp] != 0)
    fail_check($sformatf("QP %0d: timer kind %0d left armed after the move to ERR", qp,
                         tmr_last_kind[qp]));
  if (qperr_was_armed[qp] && qperr_timer_state[qp] != 2)
    fail_check($sformatf("QP %0d: no disarm after the move to ERR", qp));
endfunction

function automatic void expect_flushed(int qp, string step);
  expect_model(qps[qp].flushed, $sformatf("QP %0d not flushed after %s", qp, step));
  if (flush_seen[qp] != 1)
    fail_check($sformatf("QP %0d after %s: %0d flush hand-offs", qp, step, flush_seen[qp]));
  expect_cqes(qp, 0, step);
endfunction

// Records in flight, some acknowledged, then the move to ERR
task automatic case_qperr_flush();
  int kind;
  int gen;
  open_qp(0, 24'd100);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1, 0);
  post(0, OP_READ, 2);
  post(0, OP_WRITE, 1);
  post(0, OP_SEND, 1, 0);
  post(0, OP_FETCH_ADD, 1);
  open_qp(1, 24'd500);
  for (int i = 0; i < 6; i++) post(1, OP_SEND, 1);
  open_qp(2, 24'd200);
  for (int i = 0; i < 4; i++) post(2, OP_SEND, 2);
  settle();

  // Retire SSNs 1 and 2 of QP 0, then move it to ERR
  $display("  QP 0: ACK of SSNs 1 and 2, then the move to ERR with a Read in flight");
  ack(0, 24'd101, 24'd2);
  settle();
  expect_cqes(0, 0, "the ACK");
  kind = tmr_last_kind[0];
  gen  = tmr_last_gen[0];
  expect_model(kind == 1, "QP 0 has no ACK timer armed before the move to ERR");
  send_qperr(0);
  ack(1, 24'd501, 24'd2);
  settle(100);
  expect_flushed(0, "the move to ERR");
  expect_disarmed(0);

  // Move QP 2 to ERR a few cycles after an ACK
  $display("  QP 2: ACK of SSNs 1 and 2, the move to ERR 20 cycles later");
  ack(2, 24'd203, 24'd2);
  settle(20);
  send_qperr(2);
  settle(100);
  expect_flushed(2, "the move to ERR behind an ACK");
  expect_disarmed(2);

  // Send late items after the flush
  $display("  QP 0: stale timer, late ACK, second move to ERR, appends");
  fire_saved_timer(0, kind, gen);
  ack(0, 24'd103, 24'd3);
  send_qperr(0);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 1);

  // Expect the late Read's own CREDIT to carry its SSN
  qps[0].retired_ssn = qps[0].next_ssn - 1;
  settle(100);
  expect_flushed(0, "late items");
  expect_disarmed(0);

  // Finish QP 1 as before
  $display("  QP 1: remaining ACKs");
  ack(1, 24'd505, 24'd6);
  settle();
  expect_model(qps[1].retired_ssn == 6 && !qps[1].fence, "QP 1 disturbed by the other QPs");
  expect_cqes(1, 0, "the last ACK of QP 1");
endtask

// Long list after an eviction and a rewind, and a QP in its RNR wait
task automatic case_qperr_long();
  int kind;
  int gen;
  open_qp(4, 24'hFFFFF0);
  for (int i = 0; i < 40; i++) post(4, i % 7 == 3 ? OP_WRITE : OP_SEND, 1 + i % 3, i % 4 != 1);
  open_qp(3, 24'd300);
  for (int i = 0; i < 3; i++) post(3, OP_SEND, 1);
  settle();

  // Retire five, evict, then rewind at SSN 12
  $display("  QP 4: ACK of five, eviction, NAK-sequence at SSN 12");
  ack(4, qps[4].list[4].last, 24'd5);
  settle();
  evict_and_refill(4);
  nak(4, qps[4].list[6].first, 24'd11, 0);
  settle(100);
  expect_model(qps[4].retired_ssn == 11, "QP 4 did not retire up to SSN 11");

  // Move to ERR with an ACK right behind it, which the fence must drop
  $display("  QP 4: move to ERR, ACK of SSN 20 on the next cycle");
  send_qperr(4, 0);
  send_item(net_item(4, `BSR_OP_ACK, qps[4].list[8].last, 8'h1F, 24'd20));
  settle(300);
  expect_flushed(4, "the move to ERR of a long list");
  expect_disarmed(4);

  // Enter an RNR wait, move to ERR, then fire the old RNR expiry
  $display("  QP 3: RNR NAK, move to ERR, then the RNR expiry");
  rnr(3, 24'd300, 24'd0, 5);
  settle();
  kind = tmr_last_kind[3];
  gen  = tmr_last_gen[3];
  expect_model(kind == 2, "QP 3 has no RNR timer armed");
  send_qperr(3);
  settle(100);
  fire_saved_timer(3, kind, gen);
  settle(100);
  expect_flushed(3, "the move to ERR in an RNR wait");
  expect_disarmed(3);
endtask

// Move to ERR with no record in flight
task automatic case_qperr_empty();
  open_qp(0, 24'd100);
  open_qp(1, 24'd400);
  for (int i = 0; i < 3; i++) post(1, OP_SEND, 1);
  open_qp(2, 24'hFFFFFE);
  for (int i = 0; i < 4; i++) post(2, OP_WRITE, 1, i == 3);
  settle();
  ack(1, 24'd402, 24'd3);
  ack(2, 24'd1, 24'd4);
  settle();
  expect_cqes(1, 0, "the ACK of QP 1");
  expect_cqes(2, 0, "the ACK of QP 2");

  // Expect the hand-off at once with the next SQ index
  $display("  QP 0 without history, QPs 1 and 2 with every WQE retired");
  send_qperr(0);
  send_qperr(1);
  send_qperr(2);
  settle(100);
  for (int qp = 0; qp < 3; qp++) begin
    expect_flushed(qp, "the move to ERR");
    expect_disarmed(qp);
  end

  // Append after the hand-off, freed without a completion
  $display("  appends after the hand-off");
  post(0, OP_SEND, 1);
  post(1, OP_CMP_SWAP, 1);
  post(2, OP_SEND, 1);

  // Expect the late Atomic's own CREDIT to carry its SSN
  qps[1].retired_ssn = qps[1].next_ssn - 1;
  send_qperr(1);
  settle(100);
  for (int qp = 0; qp < 3; qp++) expect_flushed(qp, "late appends");
endtask

// Move to ERR on the cycle after an ACK that retires the head and starts a
// walk, so the acknowledged WQE behind the head is still in the list
task automatic case_qperr_behind_ack();
  open_qp(0, 24'd200);
  for (int i = 0; i < 4; i++) post(0, OP_SEND, 2);
  settle();
  $display("  ACK of SSNs 1 and 2, the move to ERR on the next cycle");
  send_item(net_item(0, `BSR_OP_ACK, 24'd203, 8'h1F, 24'd2), 0);
  send_qperr(0);
  settle(100);
  expect_flushed(0, "the move to ERR behind an ACK");
  expect_disarmed(0);
endtask

// Move to ERR of a QP that the unit has already failed
task automatic case_qperr_after_err();
  open_qp(0, 24'd100, 1);
  for (int i = 0; i < 3; i++) post(0, OP_SEND, 1);
  open_qp(1, 24'd300);
  for (int i = 0; i < 4; i++) post(1, OP_SEND, 1);
  open_qp(2, 24'd600);
  for (int i = 0; i < 3; i++) post(2, OP_SEND, 1);
  settle();

  // Exhaust the single retry of QP 0
  $display("  QP 0: two timeouts exhaust its retry, then the move to ERR");
  fire_timer(0);
  settle();
  fire_timer(0);
  settle(100);
  expect_model(qps[0].exp_qperr && qps[0].flushed, "QP 0 did not fail on its retry count");
  expect_flushed(0, "retry exhaustion");
  send_qperr(0);
  settle(100);
  expect_flushed(0, "the move to ERR after retry exhaustion");

  // Follow a fatal NAK with the move to ERR
  $display("  QP 1: remote access NAK, the move to ERR on the next cycle");
  ack(1, 24'd300, 24'd1);
  send_item(net_item(1, `BSR_OP_ACK, 24'd301, {3'b011, 5'd2}, 24'd1), 0);
  send_qperr(1);
  settle(100);
  expect_model(qps[1].exp_qperr, "QP 1 did not fail on the NAK");
  expect_flushed(1, "the NAK and the move to ERR");

  // Send two moves to ERR back to back
  $display("  QP 2: two moves to ERR back to back");
  send_qperr(2, 0);
  send_qperr(2);
  settle(100);
  expect_flushed(2, "two moves to ERR");
  expect_disarmed(2);
  expect_model(!qps[2].exp_qperr, "QP 2 expects a QP error report");
endtask

// A Read whose responses have all arrived and a Send acknowledged behind
// it, with the move to ERR taken while the Read is still being placed
task automatic case_qperr_placing();
  logic [`BSR_CI_W-1:0] item;
  open_qp(0, 24'd100, 3, 7, 1);
  post(0, OP_READ, 1);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  settle();
  $display("  Read response, ACK of the Send behind it, then the move to ERR");
  item = net_item(0, `BSR_OP_READ_RESP_ONLY, 24'd100, 8'h1F, 24'd1);
  item[`BSR_PH_PAYLEN] = 128 << qps[0].pmtu_code;
  send_item(item, 0);
  send_item(net_item(0, `BSR_OP_ACK, 24'd101, 8'h1F, 24'd2), 0);
  send_qperr(0);
  settle(200);
  expect_flushed(0, "the move to ERR during placement");
  expect_disarmed(0);
endtask

// A placement that fails after the move to ERR flushes the Read it belongs
// to and every WQE behind it, and reports no QP error. An Atomic
// acknowledged just before the move completes once its original value is
// written.
task automatic case_qperr_place_fault();
  logic [`BSR_CI_W-1:0] item;
  int kind;
  if (!$value$plusargs("fault=%d", kind)) kind = 1;
  open_qp(0, 24'd100, 3, 7, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  open_qp(1, 24'd400, 3, 7, 1);
  post(1, OP_FETCH_ADD, 1);
  post(1, OP_SEND, 1);
  settle();

  // Hold the checks while every response of the Read and the ACK arrive
  $display("  QP 0: three read responses and an ACK with the checks held");
  force m_mchk_ready = 1'b0;
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd100, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_MIDDLE, 24'd101, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd102, 24'd1);
  ack(0, 24'd103, 24'd2);
  settle();
  expect_cqes(0, 2, "responses with the checks held");

  // Expect the failed Read and both Sends flushed
  foreach (qps[0].exp_cqe[i]) qps[0].exp_cqe[i].status = ST_FLUSH;
  send_qperr(0);
  settle();
  expect_cqes(0, 3, "the move to ERR with the checks held");
  $display("  QP 0: %s after the move to ERR",
           kind == 1 ? "key failure on every check" : "SLVERR on the first write");
  place_fault_qp = 0;
  place_fault = kind;
  release m_mchk_ready;
  settle(300);
  place_fault = 0;
  expect_flushed(0, "a placement failure after the move to ERR");
  expect_disarmed(0);

  // Follow the Atomic Acknowledge with the move to ERR on the next cycle
  $display("  QP 1: Atomic Acknowledge, the move to ERR on the next cycle");
  item = net_item(1, `BSR_OP_ATOMIC_ACK, 24'd400, 8'h1F, 24'd1);
  item[`BSR_PH_ORIG] = 64'h0000_7777_0000_0001;
  send_item(item, 0);
  send_qperr(1);
  settle(200);
  expect_flushed(1, "the move to ERR during the Atomic placement");
  expect_disarmed(1);
  if (inline_data != 64'h0000_7777_0000_0001)
    fail_check($sformatf("QP 1: original value %h written, expected 0000777700000001",
                         inline_data));
endtask

// Two Reads answered and the Send behind them acknowledged, with the move to
// ERR 0 to 39 idle cycles later, one QP per delay, so that it meets every
// step of the placement
task automatic case_qperr_place_race();
  logic [`BSR_CI_W-1:0] item;
  bit [23:0] psn;
  for (int delay = 0; delay < 40; delay++) begin
    psn = 24'd1000 + delay * 16;
    open_qp(delay, psn, 3, 7, 1);
    post(delay, OP_READ, 1);
    post(delay, OP_READ, 1);
    post(delay, OP_SEND, 1);
    post(delay, OP_SEND, 1);
  end
  settle();
  $display("  two Read responses and an ACK, then the move to ERR 0 to 39 cycles later");
  for (int delay = 0; delay < 40; delay++) begin
    psn = 24'd1000 + delay * 16;
    item = net_item(delay, `BSR_OP_READ_RESP_ONLY, psn, 8'h1F, 24'd1);
    item[`BSR_PH_PAYLEN] = 128 << qps[delay].pmtu_code;
    send_item(item, 0);
    item = net_item(delay, `BSR_OP_READ_RESP_ONLY, psn + 1, 8'h1F, 24'd2);
    item[`BSR_PH_PAYLEN] = 128 << qps[delay].pmtu_code;
    send_item(item, 0);
    send_item(net_item(delay, `BSR_OP_ACK, psn + 2, 8'h1F, 24'd3), delay != 0);
    if (delay > 1) repeat (delay - 1) @(negedge clk);
    send_qperr(delay);
    settle(150);
    expect_flushed(delay, $sformatf("the move to ERR %0d cycles after the ACK", delay));
    expect_disarmed(delay);
  end
endtask

// Atomic behind a Write behind a Read, answered while the next Read or
// Atomic is still a guess

// The unit may drop responses during the guess and recover through an
// implied NAK or the timer, so the reference is kept by this case instead of
// the QP model. Every REWIND is accepted when it lies between the oldest
// record not yet completed and the Atomic, and the peer answers it.
bit guess_case_on = 1'b0;
int guess_qp = 0;
bit guess_resend = 1'b0;
bit [23:0] guess_resend_psn;
bit [23:0] guess_atomic_psn;
longint unsigned guess_atomic_addr;
longint unsigned guess_atomic_wr_id;
bit guess_placed = 1'b0;
bit [15:0] guess_place_seq;
int guess_rewinds = 0;
int guess_total = 4;
int guess_atomic_index = 2;

always @(negedge clk) begin
  if (!rst && guess_case_on && m_local_valid && m_local_ready &&
      m_local_data[`BSR_LI_KIND] == `BSR_LK_REWIND &&
      qp_of(m_local_data[`BSR_LI_QPN]) == guess_qp)
    accept_guess_rewind(m_local_data[`BSR_LI_BODY]);
end

function automatic void accept_guess_rewind(logic [`BSR_LI_BODY_W-1:0] body);
  qp_model m = qps[guess_qp];
  bit [23:0] psn = body[`BSR_LB_REW_PSN];
  int done = guess_total - m.exp_cqe.size();
  int target = -1;
  rewind_t r;
  foreach (m.list[i])
    if (target < 0 && !after(psn, m.list[i].last) && !after(m.list[i].first, psn)) target = i;
  if (target < done || (done <= guess_atomic_index && after(psn, guess_atomic_psn))) begin
    fail_check($sformatf("QP %0d: REWIND at PSN %0d with %0d WQEs completed", guess_qp, psn, done));
    return;
  end
  r.psn = psn;
  r.offset = (psn - m.list[target].first) << (m.pmtu_code + 7);
  r.ssn = m.list[target].ssn;
  r.sq_idx = m.list[target].sq_idx;
  m.exp_rewind.push_back(r);
  m.stat_rexmit++;
  foreach (m.exp_cqe[i]) if (m.exp_cqe[i].ssn >= r.ssn) m.exp_cqe[i].needs_advance = 1;
  guess_rewinds++;
  guess_resend = 1'b1;
  guess_resend_psn = psn;
endfunction

// Catch the Atomic's original value going out, then its CQE
always @(posedge clk) begin
  if (!rst && guess_case_on) begin
    if (m_wr_req_valid && m_wr_req_ready && !m_wr_req_src &&
        m_wr_req_addr == guess_atomic_addr && !guess_placed) begin
      guess_placed = 1'b1;
      guess_place_seq = s_wr_next_seq;
    end
    if (m_cr_valid && m_cr_ready && m_cr_data[`BSR_CR_WR_ID] == guess_atomic_wr_id) begin
      if (!guess_placed)
        fail_check("Atomic completed before its Acknowledge was placed");
      else if (s_wr_done_seq - guess_place_seq == 0 || s_wr_done_seq - guess_place_seq > 16'h8000)
        fail_check("Atomic completed before its original value write finished");
    end
  end
end

// Send an item without the QP model
task automatic send_raw(logic [`BSR_CI_W-1:0] item, bit wait_taken = 1);
  int qp = item[`BSR_CI_SLOT];
  @(negedge clk);
  s_comp_valid = 1'b1;
  s_comp_data  = item;
  pins_out[qp]++;
  if (item[`BSR_CI_NET]) begin
    handle_out[item[`BSR_ND_HANDLE]]++;
    handle_next = (handle_next + 1) % 512;
  end
  @(posedge clk);
  while (!s_comp_ready) @(posedge clk);
  items_sent++;
  if (wait_taken) begin
    @(negedge clk);
    s_comp_valid = 1'b0;
  end
endtask

// Send without the model, then leave the given number of idle cycles
task automatic send_raw_spaced(logic [`BSR_CI_W-1:0] item, int spacing);
  send_raw(item, spacing != 0);
  if (spacing > 1) repeat (spacing - 1) @(negedge clk);
endtask

function automatic logic [`BSR_CI_W-1:0] guess_atomic_item(int qp, bit [23:0] msn);
  logic [`BSR_CI_W-1:0] item = net_item(qp, `BSR_OP_ATOMIC_ACK, guess_atomic_psn, 8'h1F, msn);
  item[`BSR_PH_ORIG] = 64'h0000_5555_AAAA_0001;
  return item;
endfunction

task automatic guess_atomic_ack(int qp, bit [23:0] msn);
  send_raw(guess_atomic_item(qp, msn));
endtask

// Answer every request from the given PSN on, as the responder would
task automatic guess_answer_from(int qp, bit [23:0] psn);
  qp_model m = qps[qp];
  logic [`BSR_CI_W-1:0] item;
  for (int i = 0; i < guess_total; i++) begin
    if (after(psn, m.list[i].last)) continue;
    if (i == 0) begin
      item = net_item(qp, `BSR_OP_READ_RESP_ONLY, m.list[i].first, 8'h1F, m.list[i].ssn);
      item[`BSR_PH_PAYLEN] = 128 << m.pmtu_code;
      send_raw(item);
    end else if (i == guess_atomic_index) guess_atomic_ack(qp, m.list[i].ssn);
    else send_raw(net_item(qp, `BSR_OP_ACK, m.list[i].last, 8'h1F, m.list[i].ssn));
  end
endtask

task automatic guess_run(int qp, int writes, int spacing, int atomic_acks);
  logic [`BSR_CI_W-1:0] item;
  int rounds = 0;
  int timeouts = 0;
  cqe_t c;
  guess_qp = qp;
  guess_placed = 1'b0;
  guess_resend = 1'b0;
  guess_rewinds = 0;
  open_qp(qp, 24'd100, 7, 7, 1);
  post(qp, OP_READ, 1);
  repeat (writes) post(qp, OP_WRITE, 1);
  post(qp, OP_FETCH_ADD, 1);
  post(qp, OP_SEND, 1);
  guess_total = writes + 3;
  guess_atomic_index = writes + 1;
  guess_atomic_psn = qps[qp].list[guess_atomic_index].first;
  guess_atomic_wr_id = qps[qp].list[guess_atomic_index].wr_id;
  guess_atomic_addr = 64'h8000_0000 + guess_atomic_wr_id * 4096;
  foreach (qps[qp].list[i]) begin
    c.wr_id = qps[qp].list[i].wr_id;
    c.status = ST_SUCCESS;
    c.op = qps[qp].list[i].op;
    c.len = qps[qp].list[i].len;
    c.sq_idx = qps[qp].list[i].sq_idx;
    c.ssn = qps[qp].list[i].ssn;
    c.needs_advance = 0;
    qps[qp].exp_cqe.push_back(c);
  end
  guess_case_on = 1'b1;
  settle();

  // End the Read so that the Write behind it is tracked on trust
  $display("  QP %0d: %0d Writes, Read response, %0d Atomic Acknowledges, ACK, %0d idle cycles apart",
           qp, writes, atomic_acks, spacing);
  item = net_item(qp, `BSR_OP_READ_RESP_ONLY, 24'd100, 8'h1F, 24'd1);
  item[`BSR_PH_PAYLEN] = 128 << qps[qp].pmtu_code;
  send_raw_spaced(item, spacing);
  repeat (atomic_acks) send_raw_spaced(guess_atomic_item(qp, guess_atomic_index + 1), spacing);
  send_raw(net_item(qp, `BSR_OP_ACK, qps[qp].next_psn - 1, 8'h1F, guess_total));

  // Answer rewinds, or let the ACK timer expire, until every WQE completes
  while (qps[qp].exp_cqe.size() != 0 && rounds < 10) begin
    rounds++;
    settle(150);
    if (qps[qp].exp_cqe.size() == 0) break;
    if (guess_resend) begin
      guess_resend = 1'b0;
      $display("  round %0d: peer answers from PSN %0d", rounds, guess_resend_psn);
      guess_answer_from(qp, guess_resend_psn);
    end else if (tmr_last_kind[qp] == 1) begin
      $display("  round %0d: ACK timer expires", rounds);
      item = '0;
      item[`BSR_CI_SLOT] = qp;
      item[`BSR_CI_STATE] = `BSR_QPS_RTS;
      item[`BSR_CI_QPN] = QPN_BASE + qp;
      item[`BSR_CI_KIND] = `BSR_LK_TIMER;
      item[`BSR_LB_TIMER_KIND] = 1;
      item[`BSR_LB_TIMER_GEN] = tmr_last_gen[qp];
      send_raw(item);
      qps[qp].stat_timeout++;
      timeouts++;
    end else begin
      fail_check($sformatf("QP %0d: %0d WQEs open, no REWIND and no timer armed", qp,
                           qps[qp].exp_cqe.size()));
      break;
    end
  end
  if (qps[qp].exp_cqe.size() != 0)
    fail_check($sformatf("QP %0d: WQEs still open after ten rounds", qp));
  if (inline_addr != guess_atomic_addr || inline_data != 64'h0000_5555_AAAA_0001)
    fail_check($sformatf("QP %0d: last original value %h written at %h", qp, inline_data,
                         inline_addr));
  if (!guess_placed) fail_check($sformatf("QP %0d: the Atomic Acknowledge was never placed", qp));
  $display("  QP %0d: %0d rounds, %0d rewinds, %0d timeouts", qp, rounds, guess_rewinds, timeouts);

  // Hand the QP back to the model's bookkeeping for the final checks
  settle();
  guess_case_on = 1'b0;
  qps[qp].list.delete();
  qps[qp].retired_ssn = guess_total;
  qps[qp].rd_freed = 2;
  qps[qp].freed = guess_total;
endtask

task automatic case_qperr_atomic_guess();
  for (int writes = 1; writes < 3; writes++)
    for (int spacing = 0; spacing < 4; spacing++)
      for (int acks = 0; acks < 3; acks++)
        guess_run((writes - 1) * 12 + spacing * 3 + acks, writes, spacing, acks);
endtask
