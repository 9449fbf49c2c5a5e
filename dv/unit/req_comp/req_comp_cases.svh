// Requester completion directed cases

// Atomic Acknowledge: the original value is written, then the Atomic retires
task automatic case_atomic();
  logic [`BSR_CI_W-1:0] item;
  longint unsigned want_addr;
  open_qp(0, 24'd100);
  post(0, OP_SEND, 1);
  post(0, OP_FETCH_ADD, 1);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 1);
  post(0, OP_CMP_SWAP, 1);
  settle();
  want_addr = 64'h8000_0000 + qps[0].list[1].wr_id * 4096;
  item = net_item(0, `BSR_OP_ATOMIC_ACK, 24'd101, 8'h1F, 24'd2);
  item[`BSR_PH_ORIG] = 64'h0123_4567_89AB_CDEF;
  send_item(item);
  settle(120);
  expect_model(qps[0].retired_ssn == 2, "atomic acknowledge did not retire SSNs 1 and 2");
  expect_cqes(0, 0, "atomic acknowledge");
  if (inline_len != 8 || inline_addr != want_addr || inline_data != 64'h0123_4567_89AB_CDEF)
    fail_check($sformatf("atomic result written as %0d bytes %h at %h, expected %h at %h",
                         inline_len, inline_data, inline_addr, 64'h0123_4567_89AB_CDEF,
                         want_addr));
  $display("  original value written at %h", inline_addr);

  // an ACK that covers the Send behind the Read arrives before the Read ends
  ack(0, 24'd102, 24'd3);
  read_resp(0, `BSR_OP_READ_RESP_ONLY, 24'd103, 24'd4);
  item = net_item(0, `BSR_OP_ATOMIC_ACK, 24'd104, 8'h1F, 24'd5);
  item[`BSR_PH_ORIG] = 64'hFEDC_BA98_7654_3210;
  send_item(item);
  settle(200);
  expect_model(qps[0].retired_ssn == 5, "Read and Compare-and-Swap did not retire");
  expect_cqes(0, 0, "second atomic acknowledge");
endtask

// a placement check or a placement write fails on the first read response
task automatic case_place_fault();
  int kind;
  if (!$value$plusargs("fault=%d", kind)) kind = 1;
  open_qp(0, 24'd10, 3, 7, 1);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1, 0);
  open_qp(1, 24'd50, 3, 7, 1);
  post(1, OP_READ, 2);
  post(1, OP_SEND, 1);
  settle();
  ack(0, 24'd10, 24'd1);
  settle();
  expect_cqes(0, 0, "ACK of the first Send");
  $display("  QP 0: %s on the first read response", kind == 1 ? "key failure" : "SLVERR");
  place_fault_qp = 0;
  place_fault = kind;
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd11, 24'd1);
  qps[0].on_place_err(24'd11, kind == 1 ? ST_LOC_PROT : ST_LOC_QP_OP);
  settle(200);
  place_fault = 0;
  expect_model(qps[0].flushed, "QP 0 was not flushed");

  // the other QP goes on
  read_resp(1, `BSR_OP_READ_RESP_FIRST, 24'd50, 24'd0);
  read_resp(1, `BSR_OP_READ_RESP_LAST, 24'd51, 24'd1);
  ack(1, 24'd52, 24'd2);
  settle(200);
  expect_model(qps[1].retired_ssn == 2, "QP 1 did not finish");
endtask

// read responses of the wrong length or opcode at the expected PSN
task automatic case_bad_resp();
  logic [`BSR_CI_W-1:0] item;
  open_qp(0, 24'd200, 3, 7, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  open_qp(1, 24'd300, 3, 7, 1);
  post(1, OP_SEND, 1);
  post(1, OP_READ, 3);
  post(1, OP_SEND, 1);
  settle();
  $display("  QP 0: first read response 100 bytes short");
  item = net_item(0, `BSR_OP_READ_RESP_FIRST, 24'd200, 8'h1F, 24'd0);
  item[`BSR_PH_PAYLEN] = 156;
  send_item(item);
  qps[0].on_place_err(24'd200, ST_BAD_RESP);
  settle(200);
  expect_model(qps[0].flushed, "QP 0 was not flushed");
  $display("  QP 1: Only where a First is due");
  read_resp(1, `BSR_OP_READ_RESP_ONLY, 24'd301, 24'd1);
  qps[1].on_place_err(24'd301, ST_BAD_RESP);
  settle(200);
  expect_model(qps[1].flushed, "QP 1 was not flushed");
endtask

// cycles from a NAK-sequence taken to its REWIND leaving the unit
task automatic case_nak_latency();
  open_qp(0, 24'd400, 3, 7, 1);
  post(0, OP_SEND, 6);
  open_qp(1, 24'd500, 3, 7, 1);
  for (int i = 0; i < 8; i++) post(1, OP_SEND, 1);
  settle();
  $display("  QP 0: NAK inside a six-packet Send at the head");
  nak(0, 24'd403, 24'd0, 0);
  settle();
  $display("  QP 1: NAK at the sixth of eight Sends, five retired first");
  nak(1, 24'd505, 24'd5, 0);
  settle();
  ack(0, 24'd405, 24'd1);
  ack(1, 24'd507, 24'd8);
  settle();
  $display("  longest NAK to REWIND: %0d cycles", nak_latency_max);
  if (nak_latency_max > 150) fail_check("NAK to REWIND above 150 cycles");
endtask


// NAK-sequence in the newest of 64 records, so that a walk retires the 63
// records below it before the REWIND; each record must cost three cycles
task automatic case_nak_cap();
  int records = 64;
  open_qp(0, 24'd600, 3, 7, 1);
  for (int i = 0; i < records; i++) post(0, OP_SEND, 1);
  settle();
  nak_latency_max = 0;
  $display("  NAK at the last of %0d one-packet Sends", records);
  nak(0, 24'd600 + records - 1, records - 1, 0);
  settle(400);
  $display("  NAK to REWIND with %0d records retired first: %0d cycles", records - 1,
           nak_latency_max);
  if (nak_latency_max == 0) fail_check("no REWIND seen");
  if (nak_latency_max > 4 + 3 * (records - 1))
    fail_check($sformatf("%0d cycles, above 4 plus 3 per record retired", nak_latency_max));
  ack(0, 24'd600 + records - 1, records);
  settle();
  expect_model(qps[0].retired_ssn == records, "the last Send did not retire");
endtask

// evict a slot and fill it back from what the writeback returned
task automatic evict_and_refill(int qp);
  logic [`BSR_SLICE_COMP_BYTES*8-1:0] saved;
  logic [`BSR_CTX_W-1:0] ctx = '0;
  @(negedge clk);
  s_wb_valid = 1'b1;
  s_wb_slot  = qp;
  @(posedge clk);
  while (!s_wb_ready) @(posedge clk);
  saved = s_wb_data;
  @(negedge clk);
  s_wb_valid = 1'b0;
  if (saved[23:0] != qps[qp].ack)
    fail_check($sformatf("QP %0d: written-back PSN %0h, expected %0h", qp, saved[23:0], qps[qp].ack));
  ctx[`BSR_CB_PMTU] = qps[qp].pmtu_code;
  ctx[`BSR_CB_RETRY_CNT] = qps[qp].retry_cnt;
  ctx[`BSR_CB_RNR_RETRY] = qps[qp].rnr_limit;
  ctx[`BSR_CB_ACK_TIMEOUT] = 5'd14;
  ctx[`BSR_CB_SEND_CQN] = qp + 12'h40;
  ctx[`BSR_CB_COMP_SLICE] = saved;
  drive_fill(qp + 1, '0);
  drive_fill(qp, ctx);
  $display("  slot %0d written back and filled again", qp);
endtask

// two-packet Send acknowledged packet by packet
task automatic case_pkt_ack();
  open_qp(0, 24'd15);
  post(0, OP_SEND, 2);
  settle();
  ack(0, 24'd15, 24'd0);
  settle();
  expect_model(qps[0].retired_ssn == 0, "ACK with MSN 0 retired a WQE");
  expect_cqes(0, 0, "ACK of PSN 15");
  ack(0, 24'd16, 24'd1);
  settle();
  expect_model(qps[0].retired_ssn == 1, "ACK with MSN 1 did not retire SSN 1");
  expect_cqes(0, 0, "ACK of PSN 16");
endtask

// three Sends retired by one coalesced ACK, across a writeback
task automatic case_coalesced();
  open_qp(0, 24'd1);
  open_qp(2, 24'h00_1000);
  for (int i = 0; i < 3; i++) post(0, OP_SEND, 1);
  for (int i = 0; i < 4; i++) post(2, OP_WRITE, 1, i[0]);
  settle();
  ack(0, 24'd3, 24'd3);
  settle();
  expect_model(qps[0].retired_ssn == 3, "coalesced ACK did not retire SSNs 1 to 3");
  expect_cqes(0, 0, "coalesced ACK");
  ack(2, 24'h00_1001, 24'd2);
  settle();
  evict_and_refill(2);
  ack(2, 24'h00_1003, 24'd4);
  settle();
  expect_model(qps[2].retired_ssn == 4, "ACK after refill did not retire");
endtask

// two Sends, a three-packet Read and a Send, as in the reference chapter
task automatic case_worked();
  open_qp(0, 24'd1);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  settle();
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd3, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 2, "first read response must retire SSNs 1 and 2 only");
  expect_cqes(0, 0, "first read response");
  read_resp(0, `BSR_OP_READ_RESP_MIDDLE, 24'd4, 24'd0);
  settle();
  expect_model(qps[0].retired_ssn == 2, "middle read response retired a WQE");
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd5, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 3, "last read response must retire the Read only");
  expect_cqes(0, 0, "last read response");
  ack(0, 24'd6, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 4, "ACK of PSN 6 must retire SSN 4");
  expect_cqes(0, 0, "final ACK");
endtask

// a coalesced ACK whose PSN and MSN pass an outstanding Read
task automatic case_past_read();
  open_qp(0, 24'd1);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 3);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  open_qp(1, 24'd1);
  post(1, OP_SEND, 1);
  post(1, OP_READ, 3);
  post(1, OP_SEND, 1);
  post(1, OP_SEND, 1);
  settle();

  // read responses lost: the ACK is an implied NAK at PSN 2 and retires SSN 1
  ack(0, 24'd6, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 1, "implied NAK did not retire the Send ahead of the Read");
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd2, 24'd4);
  read_resp(0, `BSR_OP_READ_RESP_MIDDLE, 24'd3, 24'd0);
  settle();
  expect_model(qps[0].retired_ssn == 1, "first read response retired past the Read");
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd4, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 2, "Read did not retire on its last response");
  ack(0, 24'd6, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 4, "final ACK did not retire the Sends");

  // relaxed ordering: the first read response already counts the later Sends
  read_resp(1, `BSR_OP_READ_RESP_FIRST, 24'd2, 24'd4);
  settle();
  expect_model(qps[1].retired_ssn == 1, "MSN 4 retired past the outstanding Read");
  read_resp(1, `BSR_OP_READ_RESP_MIDDLE, 24'd3, 24'd0);
  read_resp(1, `BSR_OP_READ_RESP_LAST, 24'd4, 24'd4);
  ack(1, 24'd6, 24'd4);
  settle();
  expect_model(qps[1].retired_ssn == 4, "QP 1 did not finish");
endtask

// NAK-sequence inside a four-packet Send
task automatic case_nak_mid();
  open_qp(0, 24'd10, 3, 7, 3);
  post(0, OP_SEND, 4);
  post(0, OP_SEND, 1);
  open_qp(1, 24'd40, 3, 7, 5);
  post(1, OP_WRITE, 8);
  settle();
  nak(0, 24'd12, 24'd0, 0);
  settle();
  expect_model(qps[0].exp_rewind.size() == 0, "no REWIND seen for PSN 12");
  ack(0, 24'd13, 24'd1);
  settle();
  ack(0, 24'd14, 24'd2);
  nak(1, 24'd45, 24'd0, 0);
  settle();
  ack(1, 24'd47, 24'd1);
  settle();
  expect_model(qps[0].retired_ssn == 2 && qps[1].retired_ssn == 1, "retirement after the rewinds");
endtask

// fatal NAK, then flush in order; one QP NAKs while a long retirement is in flight
task automatic case_fatal();
  logic [`BSR_CI_W-1:0] first;
  open_qp(0, 24'd100);
  for (int i = 0; i < 5; i++) post(0, OP_SEND, 1, i != 1);
  open_qp(1, 24'd900);
  for (int i = 0; i < 8; i++) post(1, OP_SEND, 1, 1);
  settle();
  $display("  QP 0: ACK of SSN 1, then remote access NAK at PSN 102");
  ack(0, 24'd100, 24'd1);
  nak(0, 24'd102, 24'd2, 2);
  settle(80);
  expect_model(qps[0].flushed, "QP 0 was not flushed");

  // the NAK arrives on the cycle after a coalesced ACK
  $display("  QP 1: coalesced ACK of six, remote operation NAK on the next cycle");
  first = net_item(1, `BSR_OP_ACK, 24'd905, 8'h1F, 24'd6);
  send_item(first, 0);
  send_item(net_item(1, `BSR_OP_ACK, 24'd906, {3'b011, 5'd3}, 24'd6));
  settle(80);

  // late responses and appends after the flush
  $display("  late responses and appends after the flush");
  ack(0, 24'd104, 24'd5);
  post(0, OP_SEND, 1);
  post(1, OP_SEND, 1);
  settle(80);
  expect_model(qps[0].list.size() == 0 && qps[1].list.size() == 0, "records left after flush");
endtask

// A remote access NAK of the Send behind a Read whose response is still being
// placed. The Read must complete with status 0 once placed, and the Send
// takes the error.
task automatic case_fatal_placing();
  logic [`BSR_CI_W-1:0] item;
  open_qp(0, 24'd100, 3, 7, 1);
  post(0, OP_READ, 1);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  settle();
  $display("  Read response, remote access NAK of the Send on the next cycle");
  item = net_item(0, `BSR_OP_READ_RESP_ONLY, 24'd100, 8'h1F, 24'd1);
  item[`BSR_PH_PAYLEN] = 128 << qps[0].pmtu_code;
  send_item(item, 0);
  send_item(net_item(0, `BSR_OP_ACK, 24'd101, {3'b011, 5'd2}, 24'd1));
  settle(200);
  expect_model(qps[0].exp_qperr && qps[0].flushed, "QP 0 did not fail on the NAK");
  expect_flushed(0, "the NAK behind the Read");
endtask

// payload read errors reported by the transmitter
task automatic case_local_err();
  open_qp(0, 24'd300);
  for (int i = 0; i < 4; i++) post(0, OP_SEND, 2, i != 0);
  open_qp(1, 24'd700);
  for (int i = 0; i < 3; i++) post(1, OP_SEND, 3, 1);
  settle();

  // QP 0 has SSN 1 acknowledged, SSN 2 in flight and SSN 3 failed at its
  // second packet, so SSN 2 is flushed ahead of the error on SSN 3
  $display("  QP 0: ACK of SSN 1, then a read error at PSN 305");
  ack(0, 24'd301, 24'd1);
  tx_err(0, 24'd305);
  settle(80);
  expect_model(qps[0].flushed, "QP 0 was not flushed");

  // the error arrives right behind an ACK that retires the head
  $display("  QP 1: ACK of SSN 1 and a read error at PSN 703 back to back");
  send_item(net_item(1, `BSR_OP_ACK, 24'd702, 8'h1F, 24'd1), 0);
  tx_err(1, 24'd703);
  settle(80);
  expect_model(qps[1].flushed, "QP 1 was not flushed");

  // a second error, late responses and appends after the flush are ignored
  $display("  second error, late responses and appends after the flush");
  tx_err(0, 24'd306);
  ack(0, 24'd307, 24'd4);
  post(0, OP_SEND, 1);
  post(1, OP_SEND, 1);
  settle(80);
  expect_model(qps[0].list.size() == 0 && qps[1].list.size() == 0, "records left after flush");
endtask

// retry exhaustion with acknowledged WQEs not yet retired
task automatic case_retry();
  open_qp(0, 24'd200, 2);
  for (int i = 0; i < 8; i++) post(0, OP_SEND, 1);
  open_qp(1, 24'd300, 2);
  for (int i = 0; i < 4; i++) post(1, OP_SEND, 1);
  settle();

  // MSN lags the PSN, so the first six are acknowledged but not retired
  $display("  QP 0: one NAK and one timeout spend both retries");
  ack(0, 24'd205, 24'd0);
  nak(0, 24'd206, 24'd0, 0);
  settle();
  nak(0, 24'd206, 24'd0, 0);
  settle();
  expect_model(qps[0].retry_used == 1, "a NAK at the gap PSN spent a retry");
  fire_timer(0);
  settle();

  // the MSN arrives with the NAK at the gap, and the last timeout right behind it
  $display("  QP 0: NAK with MSN 6 and the exhausting timeout on the next cycle");
  send_item(net_item(0, `BSR_OP_ACK, 24'd206, {3'b011, 5'd0}, 24'd6), 0);
  fire_timer(0);
  settle(80);
  expect_model(qps[0].flushed, "retries did not run out");
  expect_model(qps[0].retired_ssn == 8, "QP 0 records left");

  $display("  QP 1: three timeouts after one ACK");
  ack(1, 24'd300, 24'd1);
  settle();
  fire_timer(1);
  settle();
  fire_timer(1);
  settle();
  fire_timer(1);
  settle(80);
  expect_model(qps[1].flushed, "timeouts did not exhaust the retries");
endtask

// PSN wrap at 2^24
task automatic case_wrap();
  open_qp(0, 24'hFF_FFFE);
  post(0, OP_SEND, 3);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 2);
  post(0, OP_SEND, 2);
  settle();
  nak(0, 24'hFF_FFFF, 24'd0, 0);
  settle();
  ack(0, 24'h00_0000, 24'd1);
  settle();
  ack(0, 24'h00_0001, 24'd2);
  settle();
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd2, 24'd3);
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd3, 24'd3);
  ack(0, 24'd5, 24'd4);
  settle();
  expect_model(qps[0].retired_ssn == 4, "WQEs across the wrap did not retire");
endtask

// RNR NAKs, the NAK-sequence they hide and RNR retry exhaustion
task automatic case_rnr();
  open_qp(0, 24'd300, 3, 7);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  open_qp(1, 24'd50, 3, 1);
  post(1, OP_SEND, 1);
  settle();
  rnr(0, 24'd300, 24'd0, 12);
  settle();
  if (tmr_last_kind[0] != 2 || tmr_last_code[0] != 12)
    fail_check($sformatf("RNR timer armed with kind %0d code %0d", tmr_last_kind[0],
                         tmr_last_code[0]));
  nak(0, 24'd300, 24'd0, 0);
  settle();
  fire_timer(0);
  settle();
  rnr(0, 24'd300, 24'd0, 12);
  settle();
  fire_timer(0);
  settle();
  if (tmr_last_kind[0] != 1) fail_check("ACK timer not armed after the RNR wait");
  ack(0, 24'd301, 24'd2);
  settle();
  expect_model(qps[0].retired_ssn == 2 && !qps[0].fence, "unlimited RNR retries ended in error");

  rnr(1, 24'd50, 24'd0, 3);
  settle();
  fire_timer(1);
  settle();
  rnr(1, 24'd50, 24'd0, 3);
  settle(60);
  expect_model(qps[1].flushed, "RNR retry limit did not end in error");
endtask

// one lost response in a 16-packet Read costs one rewind
task automatic case_read_gap();
  open_qp(0, 24'd500, 3, 7, 1);
  post(0, OP_READ, 16);
  post(0, OP_SEND, 1);
  settle();
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd500, 24'd1);
  for (int p = 502; p < 515; p++) read_resp(0, `BSR_OP_READ_RESP_MIDDLE, p, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd515, 24'd1);
  settle();
  expect_model(qps[0].retry_used == 1, "retry counter must drop by one");
  for (int p = 501; p < 515; p++) read_resp(0, `BSR_OP_READ_RESP_MIDDLE, p, 24'd0);
  read_resp(0, `BSR_OP_READ_RESP_LAST, 24'd515, 24'd2);
  ack(0, 24'd516, 24'd2);
  settle();
  expect_model(qps[0].retired_ssn == 2, "Read and Send did not retire");
endtask

// one response per cycle over many QPs
task automatic case_stream();
  int queues = 48;
  int depth = 5;
  longint start;
  longint taken;
  for (int qp = 0; qp < queues; qp++) open_qp(qp, 24'h10_0000 * qp + 24'hFF_FFFD);
  for (int round = 0; round < depth; round++)
    for (int qp = 0; qp < queues; qp++) post(qp, OP_SEND, 1, 1);
  settle();
  $display("  %0d ACKs, one per cycle", queues * depth);
  start = cycle;
  for (int round = 0; round < depth; round++) begin
    for (int qp = 0; qp < queues; qp++) begin
      bit [23:0] psn = 24'h10_0000 * qp + 24'hFF_FFFD + round;
      send_item(net_item(qp, `BSR_OP_ACK, psn, 8'h1F, round + 1), 0);
    end
  end
  @(negedge clk);
  s_comp_valid = 1'b0;
  taken = cycle - start;
  $display("  %0d items taken in %0d cycles", queues * depth, taken);
  if (stall_pct == 0 && taken > queues * depth + 4)
    fail_check($sformatf("%0d items took %0d cycles", queues * depth, taken));
  settle(100);
  for (int qp = 0; qp < queues; qp++)
    expect_model(qps[qp].retired_ssn == depth, $sformatf("QP %0d not fully retired", qp));
endtask

// MSN a correct responder reports with a response at PSN q
function automatic bit [23:0] peer_msn(int qp, bit [23:0] q, bit below);
  bit [23:0] msn = qps[qp].retired_ssn;
  foreach (qps[qp].list[i]) begin
    bit [23:0] last = qps[qp].list[i].last;
    if (below ? after(q, last) : !after(last, q)) msn = qps[qp].list[i].ssn;
  end
  return msn;
endfunction

// random traffic over many QPs against the reference model
task automatic case_random();
  int queues = 24;
  int steps;
  longint last_item[MAX_QP];
  if (!$value$plusargs("steps=%d", steps)) steps = 3000;
  for (int qp = 0; qp < queues; qp++) begin
    open_qp(qp, $urandom(), 7, 7, $urandom_range(5, 1));
    last_item[qp] = 0;
  end
  for (int step = 0; step < steps; step++) begin
    int qp = $urandom_range(queues - 1);
    qp_model m = qps[qp];
    int outstanding = m.list.size();
    int pick = $urandom_range(99);
    bit [23:0] span = m.end_psn() - m.ack;
    if (step % 500 == 0) $display("  step %0d, %0d records in use", step, appends - frees);
    if (m.fence) continue;
    if (cycle - last_item[qp] < 40) begin
      @(posedge clk);
      continue;
    end
    last_item[qp] = cycle;
    if (pick < 30 && outstanding < 12 && appends - frees < NUM_REC - 16) begin
      int op = ($urandom_range(1) == 0) ? OP_SEND : OP_WRITE;
      post(qp, op, $urandom_range(4, 1), $urandom_range(3) != 0);
    end else if (outstanding == 0) begin
      continue;
    end else if (pick < 70) begin
      bit [23:0] q = m.ack + $urandom_range(span - 1);
      ack(qp, q, peer_msn(qp, q, 0));
    end else if (pick < 80) begin
      bit [23:0] q = m.ack - 1 - $urandom_range(3);
      ack(qp, q, peer_msn(qp, m.ack - 1, 0));
    end else if (pick < 88) begin
      bit [23:0] p = m.ack + $urandom_range(span - 1);
      nak(qp, p, peer_msn(qp, p, 1), 0);
    end else if (pick < 92) begin
      rnr(qp, m.ack, peer_msn(qp, m.ack, 1), $urandom_range(31));
    end else if (pick < 99) begin
      if (tmr_last_kind[qp] != 0) fire_timer(qp);
    end else begin
      bit [23:0] p = m.ack + $urandom_range(span - 1);
      nak(qp, p, peer_msn(qp, p, 1), $urandom_range(3, 1));
    end
  end

  // acknowledge everything left, after any RNR wait ends
  settle(100);
  for (int qp = 0; qp < queues; qp++) begin
    if (qps[qp].fence || qps[qp].list.size() == 0) continue;
    if (qps[qp].rnr_wait) begin
      fire_timer(qp);
      settle(60);
    end
    ack(qp, qps[qp].end_psn() - 1, peer_msn(qp, qps[qp].end_psn() - 1, 0));
    settle(60);
    expect_model(qps[qp].list.size() == 0, $sformatf("QP %0d did not drain", qp));
  end
endtask

// RNR wait ends at the ack cursor when an ACK retired the RNR WQE meanwhile
task automatic case_rnr_retired();
  int rnr_gen[2];
  bit [23:0] start[2] = '{24'd10, 24'h7F_FFFE};
  bit [23:0] cursor_psn[2];
  for (int qp = 0; qp < 2; qp++) begin
    open_qp(qp, start[qp]);
    post(qp, OP_SEND, 2);
    post(qp, OP_SEND, 2);
  end
  settle();

  // RNR NAK at the first packet of SSN 1
  for (int qp = 0; qp < 2; qp++) rnr(qp, start[qp], 24'd0, 9);
  settle();
  for (int qp = 0; qp < 2; qp++) begin
    if (tmr_last_kind[qp] != 2)
      fail_check($sformatf("QP %0d: RNR NAK armed timer kind %0d", qp, tmr_last_kind[qp]));
    rnr_gen[qp] = tmr_last_gen[qp];
  end

  // the duplicate copy is accepted and its ACK retires SSN 1 during the wait
  $display("  ACK during the RNR wait: QP 0 ends at SSN 1, QP 1 one packet into SSN 2");
  ack(0, start[0] + 1, 24'd1);
  ack(1, start[1] + 2, 24'd1);
  settle();
  for (int qp = 0; qp < 2; qp++) begin
    expect_model(qps[qp].retired_ssn == 1 && qps[qp].rnr_wait, "SSN 1 retired inside the RNR wait");
    cursor_psn[qp] = qps[qp].ack;
    if (tmr_last_kind[qp] != 2 || tmr_last_gen[qp] != rnr_gen[qp])
      fail_check($sformatf("QP %0d: ACK in the RNR wait replaced the RNR timer (kind %0d gen %0d, was gen %0d)",
                           qp, tmr_last_kind[qp], tmr_last_gen[qp], rnr_gen[qp]));
  end

  // expiry restarts at the cursor, not at the retired WQE
  for (int qp = 0; qp < 2; qp++) begin
    $display("  QP %0d: RNR expiry, cursor at PSN %0h", qp, cursor_psn[qp]);
    fire_timer(qp);
  end
  settle();
  for (int qp = 0; qp < 2; qp++)
    expect_model(qps[qp].exp_rewind.size() == 0, $sformatf("QP %0d: REWIND at the cursor not seen", qp));

  // acknowledge the resend
  for (int qp = 0; qp < 2; qp++) ack(qp, start[qp] + 3, 24'd2);
  settle();
  for (int qp = 0; qp < 2; qp++)
    expect_model(qps[qp].retired_ssn == 2, $sformatf("QP %0d did not finish", qp));
endtask

// an ADVANCE to the first unretired WQE goes out before the retired WQEs' CQEs
bit watch_offer = 1'b0;
int offer_qp = 0;
int offer_adv_ssn = 0;
longint unsigned adv_log[$];

always @(posedge clk) begin : offer_monitor
  int ssn;
  logic [127:0] body;
  if (!rst && watch_offer) begin
    // CQEs of WQEs at or after the rewind need an earlier ADVANCE past them
    if (m_cr_valid && qp_of(m_cr_data[`BSR_CR_QPN]) == offer_qp) begin
      ssn = int'(m_cr_data[`BSR_CR_WQE_IDX]) + 1;
      if (offer_adv_ssn <= ssn)
        fail_check($sformatf("QP %0d: CQE of SSN %0d offered while the last ADVANCE taken names SSN %0d",
                             offer_qp, ssn, offer_adv_ssn));
    end
    if (m_local_valid && m_local_ready && m_local_data[`BSR_LI_KIND] == `BSR_LK_ADVANCE &&
        qp_of(m_local_data[`BSR_LI_QPN]) == offer_qp) begin
      body = m_local_data[`BSR_LI_BODY];
      offer_adv_ssn = int'(body[`BSR_LB_ADV_SSN]);
      adv_log.push_back({body[`BSR_LB_ADV_SQ_IDX], body[`BSR_LB_ADV_PSN], body[`BSR_LB_ADV_SSN]});
    end
  end
end

// check every ADVANCE taken against the posted WQEs
function automatic void check_adv_log(int qp, int lowest, int highest, bit [23:0] first_psn[int]);
  int top = 0;
  foreach (adv_log[i]) begin
    int ssn = int'(adv_log[i][23:0]);
    bit [23:0] psn = adv_log[i][47:24];
    int sq_idx = int'(adv_log[i][63:48]);
    if (ssn < lowest || ssn > highest || !first_psn.exists(ssn) || psn != first_psn[ssn] ||
        sq_idx != ssn - 1)
      fail_check($sformatf("QP %0d: ADVANCE SSN %0d PSN %0h SQ %0d does not name a WQE in %0d to %0d",
                           qp, ssn, psn, sq_idx, lowest, highest));
    if (ssn < top) fail_check($sformatf("QP %0d: ADVANCE went back to SSN %0d", qp, ssn));
    if (ssn > top) top = ssn;
  end
  if (top != highest)
    fail_check($sformatf("QP %0d: last ADVANCE names SSN %0d, expected %0d", qp, top, highest));
endfunction

task automatic case_advance_order();
  bit [23:0] first_psn[int];
  int cqes_before;
  int packets[5] = '{1, 3, 2, 1, 2};
  int ops[5] = '{OP_SEND, OP_WRITE, OP_SEND, OP_SEND, OP_WRITE};
  open_qp(0, 24'd100);
  for (int i = 0; i < 5; i++) begin
    first_psn[i + 1] = qps[0].next_psn;
    post(0, ops[i], packets[i]);
  end
  first_psn[6] = qps[0].next_psn;
  settle();
  offer_qp = 0;
  watch_offer = 1'b1;

  // rewind to SSN 1
  $display("  NAK-sequence at PSN 100 rewinds to SSN 1");
  nak(0, 24'd100, 24'd0, 0);
  settle();
  expect_model(qps[0].exp_rewind.size() == 0, "REWIND to SSN 1 not seen");

  // a coalesced ACK retires SSNs 1 to 3 while the cache refuses local items
  $display("  coalesced ACK of PSN 105 with the local output held");
  hold_local = 1'b1;
  cqes_before = cqe_count;
  ack(0, 24'd105, 24'd3);
  settle(200);
  if (cqe_count != cqes_before)
    fail_check($sformatf("%0d CQEs taken while no ADVANCE could leave", cqe_count - cqes_before));
  hold_local = 1'b0;
  settle();
  expect_model(qps[0].retired_ssn == 3, "coalesced ACK did not retire SSNs 1 to 3");
  expect_cqes(0, 0, "coalesced ACK");
  check_adv_log(0, 2, 4, first_psn);

  // the rest retires with the output running
  adv_log.delete();
  ack(0, 24'd108, 24'd5);
  settle();
  expect_model(qps[0].retired_ssn == 5, "final ACK did not retire SSNs 4 and 5");
  check_adv_log(0, 5, 6, first_psn);
  watch_offer = 1'b0;
endtask

// a coalesced ACK above a NAK-sequence rewind inside a Write acknowledges it
task automatic case_coalesced_after_rewind();
  // one retry only, so a discarded ACK would exhaust the counter at the next timeout
  open_qp(0, 24'd20, 1, 7, 3);
  post(0, OP_WRITE, 4);
  post(0, OP_SEND, 1);
  open_qp(1, 24'hFF_FFFE, 1, 7, 5);
  post(1, OP_WRITE, 5);
  post(1, OP_SEND, 1);
  settle();

  $display("  NAK-sequence at the third packet of each Write");
  nak(0, 24'd22, 24'd0, 0);
  nak(1, 24'h00_0000, 24'd0, 0);
  settle();
  expect_model(qps[0].exp_rewind.size() == 0 && qps[1].exp_rewind.size() == 0,
               "REWIND into the Write not seen");

  // QP 0: one ACK past the whole resend; QP 1: one ACK at the Write's last packet
  $display("  coalesced ACKs above the rewind PSN");
  ack(0, 24'd24, 24'd2);
  ack(1, 24'h00_0002, 24'd1);
  settle();
  expect_model(qps[0].retired_ssn == 2, "QP 0: coalesced ACK did not retire the Write and the Send");
  expect_model(qps[1].retired_ssn == 1, "QP 1: coalesced ACK did not retire the Write");
  expect_model(qps[0].retry_used == 0 && qps[1].retry_used == 0, "retry count not cleared");

  // a later loss still has its retry
  $display("  a timeout after the ACK rewinds instead of failing");
  post(0, OP_SEND, 1);
  settle();
  fire_timer(0);
  fire_timer(1);
  settle();
  expect_model(!qps[0].fence && !qps[1].fence, "timeout after the coalesced ACK exhausted the retries");
  ack(0, 24'd25, 24'd3);
  ack(1, 24'h00_0003, 24'd2);
  settle();
  expect_model(qps[0].retired_ssn == 3 && qps[1].retired_ssn == 2, "WQEs left after the resend");
endtask

// send an item and leave gap idle cycles before the next one
task automatic send_spaced(logic [`BSR_CI_W-1:0] item, int gap);
  send_item(item, gap != 0);
  if (gap > 1) repeat (gap - 1) @(negedge clk);
endtask

// items of one QP one, two and three cycles apart, so that each reads a slice
// that the one ahead has not yet written to the RAM
task automatic case_same_qp();
  int total = 0;
  bit [23:0] psn = 24'd100;
  open_qp(0, 24'd100);
  for (int i = 0; i < 24; i++) post(0, OP_SEND, 1);
  settle();
  for (int gap = 0; gap < 4; gap++) begin
    $display("  four ACKs of QP 0, %0d idle cycles between them", gap);
    for (int i = 0; i < 4; i++) begin
      total++;
      send_spaced(net_item(0, `BSR_OP_ACK, psn, 8'h1F, total), gap);
      psn++;
    end
    @(negedge clk);
    s_comp_valid = 1'b0;
    settle();
    expect_model(qps[0].retired_ssn == total, $sformatf("%0d WQEs retired, expected %0d",
                                                        qps[0].retired_ssn, total));
  end

  // The NAK-sequence reads the head that the ACK two ahead retired, and the
  // ACK right behind it retires the rewound WQE, so its ADVANCE goes first.
  // Back to back, the NAK would read a stale head and rewind later, which the
  // reference does not model.
  $display("  ACK, idle cycle, NAK-sequence and ACK of QP 0");
  send_spaced(net_item(0, `BSR_OP_ACK, psn, 8'h1F, total + 1), 1);
  send_spaced(net_item(0, `BSR_OP_ACK, psn + 1, {3'b011, 5'd0}, total + 1), 0);
  send_spaced(net_item(0, `BSR_OP_ACK, psn + 1, 8'h1F, total + 2), 0);
  @(negedge clk);
  s_comp_valid = 1'b0;
  total += 2;
  psn += 2;
  settle(100);
  expect_model(qps[0].retired_ssn == total, "ACK behind a NAK-sequence did not retire");

  // an append and an ACK of the same QP, taken in turn
  $display("  appends and ACKs of QP 0 taken in turn");
  fork
    for (int i = 0; i < 4; i++) post(0, OP_SEND, 1);
    for (int i = 0; i < 4; i++) begin
      total++;
      send_spaced(net_item(0, `BSR_OP_ACK, psn, 8'h1F, total), 0);
      psn++;
    end
  join
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(100);
  expect_model(qps[0].retired_ssn == total, "ACKs beside appends did not retire");
  ack(0, qps[0].next_psn - 1, qps[0].next_ssn - 1);
  settle(100);
  expect_model(qps[0].retired_ssn == qps[0].next_ssn - 1, "WQEs left at the end");
endtask

// appends of one QP in consecutive cycles, alone, between another QP's and
// right behind the ACK that empties the list
task automatic case_ap_burst();
  bit [23:0] psn;
  bit [23:0] msn;
  open_qp(0, 24'd100);
  open_qp(1, 24'd700);

  // chain eight records and retire them in one walk
  $display("  eight appends of QP 0 back to back, then one ACK");
  for (int i = 0; i < 8; i++) post(0, OP_SEND, 1 + i % 3, 1, i != 7);
  settle();
  ack(0, qps[0].next_psn - 1, qps[0].next_ssn - 1);
  settle(100);
  expect_model(qps[0].retired_ssn == qps[0].next_ssn - 1, "burst of QP 0 not retired");

  // interleave two QPs so that each append's tail comes from two ahead
  $display("  appends of QPs 0 and 1 in turn, back to back");
  for (int i = 0; i < 12; i++) post(i % 2, OP_SEND, 1, 1, i != 11);
  settle();
  for (int qp = 0; qp < 2; qp++) ack(qp, qps[qp].next_psn - 1, qps[qp].next_ssn - 1);
  settle(100);
  for (int qp = 0; qp < 2; qp++)
    expect_model(qps[qp].retired_ssn == qps[qp].next_ssn - 1,
                 $sformatf("interleaved burst of QP %0d not retired", qp));

  // Offer an ACK that retires the whole list and one or two appends, the
  // appends up to one cycle and the ACK up to two cycles late. When the ACK
  // empties the list right ahead of an append, the append links into the
  // record being freed. Enough rounds run to hand out freed records again.
  $display("  appends beside the ACK that empties the list, 240 rounds");
  post(0, OP_SEND, 1);
  for (int round = 0; round < 240; round++) begin
    psn = qps[0].next_psn - 1;
    msn = qps[0].next_ssn - 1;
    fork
      begin
        repeat (round % 2) @(negedge clk);
        if (round % 8 == 7) post(0, OP_SEND, 1, 1, 1);
        post(0, OP_SEND, 1);
      end
      begin
        repeat ((round / 2) % 3) @(negedge clk);
        ack(0, psn, msn);
      end
    join
    settle(8);
  end
  ack(0, qps[0].next_psn - 1, qps[0].next_ssn - 1);
  settle(100);
  expect_model(qps[0].retired_ssn == qps[0].next_ssn - 1, "WQEs left after the rounds");
endtask

// payload writes of read responses, in the order they are taken
longint unsigned ring_write_addr[$];
always @(posedge clk) begin
  if (!rst && m_wr_req_valid && m_wr_req_ready && m_wr_req_src)
    ring_write_addr.push_back(m_wr_req_addr);
end

// the next payload write must land at the given address
function automatic void expect_write(longint unsigned want, string step);
  if (ring_write_addr.size() == 0) begin
    fail_check($sformatf("%s: no payload write, expected one at %h", step, want));
  end else begin
    longint unsigned got = ring_write_addr.pop_front();
    if (got != want) fail_check($sformatf("%s: payload written at %h, expected %h", step, got, want));
  end
endfunction

// last responses of one QP's Reads and Atomics in consecutive cycles, so
// that each reaches the read stage before the one ahead has moved the
// tracking to its record
task automatic case_read_pair();
  logic [`BSR_CI_W-1:0] item;
  longint unsigned laddr[8];
  int unsigned bytes;
  open_qp(0, 24'd100, 3, 7, 1);
  bytes = 128 << qps[0].pmtu_code;
  for (int i = 0; i < 3; i++) post(0, OP_READ, 1);
  post(0, OP_READ, 3);
  post(0, OP_READ, 1);
  post(0, OP_FETCH_ADD, 1);
  post(0, OP_CMP_SWAP, 1);
  post(0, OP_SEND, 1);
  foreach (laddr[i]) laddr[i] = 64'h8000_0000 + qps[0].list[i].wr_id * 4096;
  settle();
  ring_write_addr.delete();

  $display("  three one-packet Reads answered in consecutive cycles");
  for (int i = 0; i < 3; i++) begin
    item = net_item(0, `BSR_OP_READ_RESP_ONLY, 24'd100 + i, 8'h1F, i + 1);
    item[`BSR_PH_PAYLEN] = bytes;
    send_spaced(item, 0);
  end
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  for (int i = 0; i < 3; i++) expect_write(laddr[i], $sformatf("Read %0d", i + 1));
  expect_model(qps[0].retired_ssn == 3, "the three Reads did not retire");

  $display("  last response of a three-packet Read and a one-packet Read back to back");
  read_resp(0, `BSR_OP_READ_RESP_FIRST, 24'd103, 24'd3);
  read_resp(0, `BSR_OP_READ_RESP_MIDDLE, 24'd104, 24'd3);
  for (int i = 0; i < 2; i++) begin
    item = net_item(0, i == 0 ? `BSR_OP_READ_RESP_LAST : `BSR_OP_READ_RESP_ONLY, 24'd105 + i,
                    8'h1F, 4 + i);
    item[`BSR_PH_PAYLEN] = bytes;
    send_spaced(item, 0);
  end
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  for (int p = 0; p < 3; p++)
    expect_write(laddr[3] + p * bytes, $sformatf("three-packet Read, packet %0d", p));
  expect_write(laddr[4], "one-packet Read behind it");
  expect_model(qps[0].retired_ssn == 5, "the Reads did not retire");

  $display("  two Atomic Acknowledges back to back");
  for (int i = 0; i < 2; i++) begin
    item = net_item(0, `BSR_OP_ATOMIC_ACK, 24'd107 + i, 8'h1F, 6 + i);
    item[`BSR_PH_ORIG] = 64'h1111_0000 + i;
    send_spaced(item, 0);
  end
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  if (inline_data != 64'h1111_0001 || inline_addr != laddr[6])
    fail_check($sformatf("second original value %h written at %h, expected at %h", inline_data,
                         inline_addr, laddr[6]));
  expect_model(qps[0].retired_ssn == 7, "the Atomics did not retire");
  ack(0, 24'd109, 24'd8);
  settle();
  expect_model(qps[0].retired_ssn == 8, "WQEs left at the end");
endtask

// last response of a Read tracked on trust at the tail, with an ACK of the
// QP right behind it, so that the ACK reaches the read stage before the
// tracking has ended and must not follow the tail's link, which no append
// has written
task automatic case_read_tail();
  logic [`BSR_CI_W-1:0] item;
  open_qp(0, 24'd100, 3, 7, 1);
  post(0, OP_READ, 1);
  post(0, OP_READ, 1);
  settle();

  $display("  first Read answered, the second tracked on trust");
  read_resp(0, `BSR_OP_READ_RESP_ONLY, 24'd100, 24'd1);
  settle(200);
  expect_model(qps[0].retired_ssn == 1, "the first Read did not retire");

  $display("  last response of the second Read and an ACK back to back");
  item = net_item(0, `BSR_OP_READ_RESP_ONLY, 24'd101, 8'h1F, 24'd2);
  item[`BSR_PH_PAYLEN] = 128 << qps[0].pmtu_code;
  send_spaced(item, 0);
  send_spaced(net_item(0, `BSR_OP_ACK, 24'd101, 8'h1F, 24'd2), 0);
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  expect_model(qps[0].retired_ssn == 2, "the second Read did not retire");
endtask

// A QP error item reaches a Send that an ACK covered while the Read ahead of
// it still waits for its placement check. The Read completes with status 0
// once its write is done, then the acknowledged Send, and the unsent Send is
// flushed.
bit acked_case_on = 1'b0;
longint unsigned acked_read_wr_id;
bit acked_read_written = 1'b0;
bit [15:0] acked_write_seq;
bit acked_read_done = 1'b0;

// Catch the Read's payload write, then its CQE
always @(posedge clk) begin
  if (!rst && acked_case_on && m_wr_req_valid && m_wr_req_ready && m_wr_req_src &&
      m_wr_req_addr == 64'h8000_0000 + acked_read_wr_id * 4096) begin
    acked_read_written = 1'b1;
    acked_write_seq = s_wr_next_seq;
  end
  if (!rst && acked_case_on && m_cr_valid && m_cr_ready &&
      m_cr_data[`BSR_CR_WR_ID] == acked_read_wr_id) begin
    acked_read_done = 1'b1;
    if (!acked_read_written)
      fail_check("Read completed before its payload write was issued");
    else if (s_wr_done_seq - acked_write_seq == 0 || s_wr_done_seq - acked_write_seq > 16'h8000)
      fail_check("Read completed before its payload write finished");
  end
end

task automatic case_qperr_acked();
  open_qp(0, 24'd200);
  post(0, OP_READ, 1);
  post(0, OP_SEND, 1);
  post(0, OP_SEND, 1);
  acked_read_wr_id = qps[0].list[0].wr_id;
  acked_case_on = 1'b1;
  settle();

  // Hold the placement check so that the Read cannot retire
  force m_mchk_ready = 1'b0;
  read_resp(0, `BSR_OP_READ_RESP_ONLY, 24'd200, 24'd1);
  ack(0, 24'd201, 24'd2);
  settle(60);
  expect_cqes(0, 2, "ACK behind the held Read");

  // Expect nothing until the Read is placed
  $display("  QP error item with the Read unplaced");
  send_qperr(0);
  settle(80);
  expect_cqes(0, 3, "QP error item with the placement check held");
  if (flush_seen[0] != 0) fail_check("flush hand-off before the Read was placed");

  // Place the Read, then complete it and the WQEs behind it
  $display("  placement check released");
  release m_mchk_ready;
  settle(200);
  if (!acked_read_done) fail_check("no CQE for the Read after its placement");
  expect_write(64'h8000_0000 + acked_read_wr_id * 4096, "Read held by the QP error item");
  expect_flushed(0, "placement after the QP error item");
  expect_disarmed(0);
  expect_model(qps[0].list.size() == 0, "records left after the QP error item");
endtask

// a full-size read response, as read_resp sends it
function automatic logic [`BSR_CI_W-1:0] read_resp_item(int qp, int opcode, bit [23:0] psn,
                                                         bit [23:0] msn);
  logic [`BSR_CI_W-1:0] item = net_item(qp, opcode, psn, 8'h1F, msn);
  item[`BSR_PH_PAYLEN] = 128 << qps[qp].pmtu_code;
  return item;
endfunction

// Responses that reach the unit while it searches for the next Read or
// Atomic of their QP. First an ACK right behind the last response of a Read
// whose next Read is two records further on, then six QPs whose chains mix
// Reads and Atomics with Sends and Writes, answered in order and interleaved,
// and last two QPs whose searches overlap. Every response is at its expected PSN, so
// nothing may be resent and every WQE completes.
task automatic case_read_search();
  logic [`BSR_CI_W-1:0] answers[7][$];
  bit left;
  open_qp(0, 24'd100);
  post(0, OP_READ, 1);
  post(0, OP_SEND, 1);
  post(0, OP_READ, 1);
  post(0, OP_SEND, 1);
  settle();

  $display("  Read Response Only and the ACK of the Send behind it back to back");
  send_spaced(read_resp_item(0, `BSR_OP_READ_RESP_ONLY, 24'd100, 24'd1), 0);
  send_spaced(net_item(0, `BSR_OP_ACK, 24'd101, 8'h1F, 24'd2), 0);
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  expect_model(qps[0].retired_ssn == 2, "the Read and the Send did not retire");
  expect_cqes(0, 0, "the ACK right behind the Read");
  send_spaced(read_resp_item(0, `BSR_OP_READ_RESP_ONLY, 24'd102, 24'd3), 0);
  send_spaced(net_item(0, `BSR_OP_ACK, 24'd103, 8'h1F, 24'd4), 0);
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(200);
  expect_cqes(0, 0, "the second Read and Send");

  // QP q posts a Read, 3 + q Sends and Writes, an Atomic, three more and a
  // Read, 10 to 15 WQEs. The peer answers each run of Sends and Writes with
  // one coalesced ACK, so that the searches of the QPs are long and overlap.
  $display("  chains of six QPs answered in turn");
  for (int qp = 1; qp <= 6; qp++) begin
    open_qp(qp, 24'd1000 * qp, 3, 7, 1);
    post(qp, OP_READ, 1 + qp % 2);
    for (int i = 0; i < 3 + qp; i++) post(qp, i % 2 ? OP_WRITE : OP_SEND, 1 + i % 2);
    post(qp, qp % 2 ? OP_CMP_SWAP : OP_FETCH_ADD, 1);
    for (int i = 0; i < 3; i++) post(qp, i % 2 ? OP_WRITE : OP_SEND, 1);
    post(qp, OP_READ, 1);
    foreach (qps[qp].list[i]) begin
      wqe_t w = qps[qp].list[i];
      bit run_end = (i + 1 == qps[qp].list.size()) || is_rd(qps[qp].list[i+1].op);
      if (w.op == OP_READ && w.last != w.first) begin
        answers[qp].push_back(read_resp_item(qp, `BSR_OP_READ_RESP_FIRST, w.first, w.ssn - 1));
        answers[qp].push_back(read_resp_item(qp, `BSR_OP_READ_RESP_LAST, w.last, w.ssn));
      end else if (w.op == OP_READ) begin
        answers[qp].push_back(read_resp_item(qp, `BSR_OP_READ_RESP_ONLY, w.last, w.ssn));
      end else if (is_rd(w.op)) begin
        logic [`BSR_CI_W-1:0] item = net_item(qp, `BSR_OP_ATOMIC_ACK, w.last, 8'h1F, w.ssn);
        item[`BSR_PH_ORIG] = 64'hA000 + w.ssn;
        answers[qp].push_back(item);
      end else if (run_end) begin
        answers[qp].push_back(net_item(qp, `BSR_OP_ACK, w.last, 8'h1F, w.ssn));
      end
    end
  end
  settle();

  // one response of each QP in turn, each QP's about 12 cycles apart
  do begin
    left = 1'b0;
    for (int qp = 1; qp <= 6; qp++) begin
      if (answers[qp].size() != 0) begin
        send_spaced(answers[qp].pop_front(), 1);
        left = 1'b1;
      end
    end
  end while (left);
  @(negedge clk);
  s_comp_valid = 1'b0;
  settle(400);

  // QP a searches past ten Sends for its Atomic while QP b searches past two
  // for its own, and the responses of QP a arrive meanwhile. The last
  // responses of the two Reads are three to five cycles apart, so that the
  // walk steps of the two searches meet in every order.
  for (int pair = 0; pair < 3; pair++) begin
    int a = 7 + 2 * pair;
    int b = 8 + 2 * pair;
    bit [23:0] psn_a = 24'd7000 + 24'd1000 * a;
    bit [23:0] psn_b = 24'd7000 + 24'd1000 * b;
    $display("  searches of QPs %0d and %0d at once, %0d cycles apart", a, b, 3 + pair);
    open_qp(a, psn_a);
    open_qp(b, psn_b);
    post(a, OP_READ, 1);
    for (int i = 0; i < 10; i++) post(a, OP_SEND, 1);
    post(a, OP_FETCH_ADD, 1);
    post(a, OP_SEND, 1);
    post(b, OP_READ, 1);
    for (int i = 0; i < 2; i++) post(b, OP_SEND, 1);
    post(b, OP_CMP_SWAP, 1);
    settle();
    send_spaced(read_resp_item(a, `BSR_OP_READ_RESP_ONLY, psn_a, 24'd1), 2 + pair);
    send_spaced(read_resp_item(b, `BSR_OP_READ_RESP_ONLY, psn_b, 24'd1), 4);
    send_spaced(net_item(a, `BSR_OP_ACK, psn_a + 10, 8'h1F, 24'd11), 4);
    send_spaced(net_item(a, `BSR_OP_ATOMIC_ACK, psn_a + 11, 8'h1F, 24'd12), 4);
    send_spaced(net_item(b, `BSR_OP_ACK, psn_b + 2, 8'h1F, 24'd3), 4);
    send_spaced(net_item(b, `BSR_OP_ATOMIC_ACK, psn_b + 3, 8'h1F, 24'd4), 20);
    send_spaced(net_item(a, `BSR_OP_ACK, psn_a + 12, 8'h1F, 24'd13), 0);
    @(negedge clk);
    s_comp_valid = 1'b0;
    settle(400);
  end
  for (int qp = 0; qp <= 12; qp++) begin
    expect_model(qps[qp].list.size() == 0, $sformatf("QP %0d kept %0d WQEs", qp,
                                                     qps[qp].list.size()));
    expect_cqes(qp, 0, "the chains");
  end
  if (stat_rexmit_count != 0)
    fail_check($sformatf("%0d resends, where every response was in order", stat_rexmit_count));
endtask

task automatic run_case(string name);
  $display("case %s", name);
  case (name)
    "pkt_ack": case_pkt_ack();
    "coalesced": case_coalesced();
    "worked": case_worked();
    "past_read": case_past_read();
    "nak_mid": case_nak_mid();
    "atomic": case_atomic();
    "place_fault": case_place_fault();
    "bad_resp": case_bad_resp();
    "nak_latency": case_nak_latency();
    "fatal": case_fatal();
    "fatal_placing": case_fatal_placing();
    "fatal_hold": case_fatal_hold();
    "fatal_hold_fault": case_fatal_hold_fault();
    "fatal_place_race": case_fatal_place_race();
    "local_err": case_local_err();
    "retry": case_retry();
    "wrap": case_wrap();
    "rnr": case_rnr();
    "read_gap": case_read_gap();
    "stream": case_stream();
    "random": case_random();
    "rnr_retired": case_rnr_retired();
    "advance_order": case_advance_order();
    "coalesced_after_rewind": case_coalesced_after_rewind();
    "same_qp": case_same_qp();
    "ap_burst": case_ap_burst();
    "read_pair": case_read_pair();
    "read_tail": case_read_tail();
    "nak_cap": case_nak_cap();
    "qperr_flush": case_qperr_flush();
    "qperr_long": case_qperr_long();
    "qperr_empty": case_qperr_empty();
    "qperr_after_err": case_qperr_after_err();
    "qperr_behind_ack": case_qperr_behind_ack();
    "qperr_placing": case_qperr_placing();
    "qperr_place_fault": case_qperr_place_fault();
    "qperr_place_race": case_qperr_place_race();
    "qperr_atomic_guess": case_qperr_atomic_guess();
    "qperr_acked": case_qperr_acked();
    "read_search": case_read_search();
    default: fail_check({"unknown case ", name});
  endcase
  $display("case %s done", name);
endtask
