// Requester completion, own errors during placement

// Watch one Read for its payload write and then its CQE
bit hold_watch_on = 1'b0;
longint unsigned hold_read_wr_id;
bit hold_read_written = 1'b0;
bit [15:0] hold_write_seq;
bit hold_read_done = 1'b0;

always @(posedge clk) begin
  if (!rst && hold_watch_on && m_wr_req_valid && m_wr_req_ready && m_wr_req_src &&
      m_wr_req_addr == 64'h8000_0000 + hold_read_wr_id * 4096) begin
    hold_read_written = 1'b1;
    hold_write_seq = s_wr_next_seq;
  end
  if (!rst && hold_watch_on && m_cr_valid && m_cr_ready &&
      m_cr_data[`BSR_CR_WR_ID] == hold_read_wr_id) begin
    hold_read_done = 1'b1;
    if (m_cr_data[`BSR_CR_STATUS] == ST_SUCCESS) begin
      if (!hold_read_written)
        fail_check("Read completed before its payload write was issued");
      else if (s_wr_done_seq - hold_write_seq == 0 || s_wr_done_seq - hold_write_seq > 16'h8000)
        fail_check("Read completed before its payload write finished");
    end
  end
end

// Give the CQE of one WQE another expected status
function automatic void expect_status(int qp, longint unsigned wr_id, int status);
  foreach (qps[qp].exp_cqe[i])
    if (qps[qp].exp_cqe[i].wr_id == wr_id) qps[qp].exp_cqe[i].status = status;
endfunction

// Fail the QP while its Read is placed with the check held
task automatic fatal_hold_step(int qp, int cause);
  bit [23:0] base = 24'd100 + qp * 24'd100;
  string name;
  case (cause)
    1: name = "remote access NAK of the Send";
    2: name = "retry exhaustion by the timer";
    3: name = "RNR retry exhaustion at the Send";
    default: name = "payload read failure of the last Send";
  endcase
  open_qp(qp, base, cause == 2 ? 0 : 3, cause == 3 ? 0 : 7, 1);
  post(qp, OP_READ, 1);
  post(qp, OP_SEND, 1);
  post(qp, OP_SEND, 2);
  hold_read_wr_id = qps[qp].list[0].wr_id;
  hold_read_written = 1'b0;
  hold_read_done = 1'b0;
  hold_watch_on = 1'b1;
  settle();

  // Take the Read response with its check held
  $display("  QP %0d: Read response, then %s", qp, name);
  force m_mchk_ready = 1'b0;
  read_resp(qp, `BSR_OP_READ_RESP_ONLY, base, 24'd1);
  settle(20);
  case (cause)
    1: nak(qp, base + 1, 24'd1, 2);
    2: fire_timer(qp);
    3: rnr(qp, base + 1, 24'd1, 5);
    default: tx_err(qp, base + 3);
  endcase
  settle(80);
  expect_cqes(qp, 3, $sformatf("%s with the check held", name));
  if (flush_seen[qp] != 0)
    fail_check($sformatf("QP %0d: flush hand-off before the Read was placed", qp));

  // Release the check and expect the Read first, with status 0
  $display("  QP %0d: placement check released", qp);
  release m_mchk_ready;
  settle(200);
  if (!hold_read_done) fail_check($sformatf("QP %0d: no CQE for the Read after its placement", qp));
  expect_flushed(qp, name);
  expect_disarmed(qp);
  hold_watch_on = 1'b0;
endtask

task automatic case_fatal_hold();
  logic [`BSR_CI_W-1:0] item;
  longint unsigned read_wr_id;
  longint unsigned send_wr_id;
  for (int cause = 1; cause <= 4; cause++) fatal_hold_step(cause - 1, cause);

  // A fatal NAK past a Read without responses must not hold that Read
  $display("  QP 4: remote access NAK past a Read that got no response");
  open_qp(4, 24'd500);
  post(4, OP_SEND, 1);
  post(4, OP_READ, 2);
  post(4, OP_SEND, 1);
  read_wr_id = qps[4].list[1].wr_id;
  send_wr_id = qps[4].list[2].wr_id;
  settle();
  nak(4, 24'd503, 24'd2, 2);
  expect_status(4, read_wr_id, ST_REM_ACCESS);
  expect_status(4, send_wr_id, ST_FLUSH);
  settle(200);
  expect_flushed(4, "a NAK past the Read");
  expect_disarmed(4);

  // Hold an Atomic in the same way
  $display("  QP 5: Atomic Acknowledge, then remote access NAK of the Send");
  open_qp(5, 24'd600, 3, 7, 1);
  post(5, OP_FETCH_ADD, 1);
  post(5, OP_SEND, 1);
  post(5, OP_SEND, 1);
  settle();
  force m_mchk_ready = 1'b0;
  item = net_item(5, `BSR_OP_ATOMIC_ACK, 24'd600, 8'h1F, 24'd1);
  item[`BSR_PH_ORIG] = 64'h0000_5555_0000_0005;
  send_item(item);
  settle(20);
  nak(5, 24'd601, 24'd1, 2);
  settle(80);
  expect_cqes(5, 3, "the NAK with the Atomic's check held");
  release m_mchk_ready;
  settle(200);
  expect_flushed(5, "a NAK behind the Atomic");
  expect_disarmed(5);
  if (inline_data != 64'h0000_5555_0000_0005)
    fail_check($sformatf("QP 5: original value %h written, expected 0000555500000005",
                         inline_data));
endtask

// Fail the held Read's placement after a fatal NAK of the Send behind it
task automatic case_fatal_hold_fault();
  logic [`BSR_CI_W-1:0] item;
  int kind;
  longint unsigned read_wr_id;
  longint unsigned send_wr_id;
  if (!$value$plusargs("fault=%d", kind)) kind = 1;
  open_qp(0, 24'd100, 3, 7, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  read_wr_id = qps[0].list[0].wr_id;
  send_wr_id = qps[0].list[1].wr_id;
  settle();

  // Take every response with the checks held, then the NAK
  $display("  three read responses and a remote access NAK with the checks held");
  force m_mchk_ready = 1'b0;
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd100, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_MIDDLE, 24'd101, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd102, 24'd1);
  nak(0, 24'd103, 24'd1, 2);
  settle(80);
  expect_cqes(0, 3, "the NAK with the checks held");

  // The Read takes the NAK's status once its placement fails
  expect_status(0, read_wr_id, ST_REM_ACCESS);
  expect_status(0, send_wr_id, ST_FLUSH);
  $display("  %s after the NAK",
           kind == 1 ? "key failure on every check" : "SLVERR on the first write");
  place_fault_qp = 0;
  place_fault = kind;
  release m_mchk_ready;
  settle(300);
  place_fault = 0;
  expect_flushed(0, "a placement failure after the NAK");
  expect_disarmed(0);

  // Fail the first write of the Read while the error walk still retires the
  // Sends ahead. The later responses place without error but must not count.
  $display("  QP 1: twenty Sends and a Read, NAK behind it, SLVERR on the Read's first write");
  open_qp(1, 24'd300, 3, 7, 1);
  for (int i = 0; i < 20; i++) post(1, OP_SEND, 1);
  post(1, OP_READ, 3);
  post(1, OP_SEND, 1);
  read_wr_id = qps[1].list[20].wr_id;
  send_wr_id = qps[1].list[21].wr_id;
  settle();
  place_fault_qp = 1;
  place_fault = 2;
  item = net_item(1, `BSR_OP_READ_RESP_FIRST, 24'd320, 8'h1F, 24'd20);
  item[`BSR_PH_PAYLEN] = 128 << qps[1].pmtu_code;
  send_item(item, 0);
  item = net_item(1, `BSR_OP_READ_RESP_MIDDLE, 24'd321, 8'h1F, 24'd0);
  item[`BSR_PH_PAYLEN] = 128 << qps[1].pmtu_code;
  send_item(item, 0);
  item = net_item(1, `BSR_OP_READ_RESP_LAST, 24'd322, 8'h1F, 24'd21);
  item[`BSR_PH_PAYLEN] = 128 << qps[1].pmtu_code;
  send_item(item, 0);
  nak(1, 24'd323, 24'd21, 2);
  expect_status(1, read_wr_id, ST_REM_ACCESS);
  expect_status(1, send_wr_id, ST_FLUSH);
  settle(300);
  place_fault = 0;
  expect_flushed(1, "a placement failure during the error walk");
  expect_disarmed(1);

  // Fail the first write of a Read while a walk retires the Sends ahead,
  // with no other error
  $display("  QP 2: twenty Sends and a Read, SLVERR on the Read's first write");
  open_qp(2, 24'd500, 3, 7, 1);
  for (int i = 0; i < 20; i++) post(2, OP_SEND, 1);
  post(2, OP_READ, 3);
  post(2, OP_SEND, 1);
  settle();
  place_fault_qp = 2;
  place_fault = 2;
  item = net_item(2, `BSR_OP_READ_RESP_FIRST, 24'd520, 8'h1F, 24'd20);
  item[`BSR_PH_PAYLEN] = 128 << qps[2].pmtu_code;
  send_item(item, 0);
  qps[2].on_place_err(24'd520, ST_LOC_QP_OP);
  item = net_item(2, `BSR_OP_READ_RESP_MIDDLE, 24'd521, 8'h1F, 24'd0);
  item[`BSR_PH_PAYLEN] = 128 << qps[2].pmtu_code;
  send_item(item, 0);
  item = net_item(2, `BSR_OP_READ_RESP_LAST, 24'd522, 8'h1F, 24'd21);
  item[`BSR_PH_PAYLEN] = 128 << qps[2].pmtu_code;
  send_item(item);
  settle(300);
  place_fault = 0;
  expect_flushed(2, "a placement failure during a walk");
endtask

// Send the fatal NAK 0 to 39 cycles after the responses of two Reads
task automatic case_fatal_place_race();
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
  $display("  two Read responses, then a remote access NAK of the Send 0 to 39 cycles later");
  for (int delay = 0; delay < 40; delay++) begin
    psn = 24'd1000 + delay * 16;
    item = net_item(delay, `BSR_OP_READ_RESP_ONLY, psn, 8'h1F, 24'd1);
    item[`BSR_PH_PAYLEN] = 128 << qps[delay].pmtu_code;
    send_item(item, 0);
    item = net_item(delay, `BSR_OP_READ_RESP_ONLY, psn + 1, 8'h1F, 24'd2);
    item[`BSR_PH_PAYLEN] = 128 << qps[delay].pmtu_code;
    send_item(item, delay != 0);
    if (delay > 1) repeat (delay - 1) @(negedge clk);
    nak(delay, psn + 2, 24'd2, 2);
    settle(150);
    expect_flushed(delay, $sformatf("the NAK %0d cycles after the responses", delay));
    expect_disarmed(delay);
  end
endtask
