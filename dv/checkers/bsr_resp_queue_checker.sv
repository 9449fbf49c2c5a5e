// Responder queue room checkers

module bsr_resp_rd_out_checker (
    input logic clk,
    input logic rst,
    input logic td_push,
    input logic td_ready,
    input logic pin_push,
    input logic pin_ready,
    input logic qperr_push,
    input logic qperr_ready
);

  // admission leaves room for every event in the pipeline
  a_td_room :
  assert property (@(posedge clk) disable iff (rst) td_push |-> td_ready)
  else $error("resp_rd_out: ACK pushed into a full queue");

  a_pin_room :
  assert property (@(posedge clk) disable iff (rst) pin_push |-> pin_ready)
  else $error("resp_rd_out: pin release pushed into a full queue");

  a_qperr_room :
  assert property (@(posedge clk) disable iff (rst) qperr_push |-> qperr_ready)
  else $error("resp_rd_out: QP error pushed into a full queue");

endmodule

module bsr_resp_rd_pay_checker #(
    parameter int PKT_N = 128,
    parameter int PKT_W = 7,
    parameter int ROW_W = 11,
    parameter int BEATS_W = 8
) (
    input logic clk,
    input logic rst,
    input logic pkt_valid,
    input logic [PKT_W:0] queued,
    input logic [BEATS_W-1:0] pkt_beats,
    input logic [ROW_W:0] ring_free_beats,
    input logic xlate_push,
    input logic xlate_ready,
    input logic atomic_push,
    input logic atomic_ready,
    input logic piece_push,
    input logic piece_ready,
    input logic done_push,
    input logic done_ready,
    input logic end_push,
    input logic end_ready
);

  // the packet pick reserves a descriptor and its payload rows
  a_pkt_ring_room :
  assert property (@(posedge clk) disable iff (rst) pkt_valid |-> int'(queued) < PKT_N)
  else $error("resp_rd_pay: packet written into a full descriptor ring");

  a_pay_ring_room :
  assert property (@(posedge clk) disable iff (rst) pkt_valid |->
      int'(pkt_beats) <= int'(ring_free_beats))
  else $error("resp_rd_pay: %0d payload rows reserved with %0d free", pkt_beats, ring_free_beats);

  // queues without backpressure are pushed only with room
  a_xlate_room :
  assert property (@(posedge clk) disable iff (rst) xlate_push |-> xlate_ready)
  else $error("resp_rd_pay: translation pushed into a full queue");

  a_atomic_room :
  assert property (@(posedge clk) disable iff (rst) atomic_push |-> atomic_ready)
  else $error("resp_rd_pay: atomic pushed into a full queue");

  a_piece_room :
  assert property (@(posedge clk) disable iff (rst) piece_push |-> piece_ready)
  else $error("resp_rd_pay: payload piece pushed into a full queue");

  a_done_room :
  assert property (@(posedge clk) disable iff (rst) done_push |-> done_ready)
  else $error("resp_rd_pay: descriptor pushed into a full done queue");

  a_end_room :
  assert property (@(posedge clk) disable iff (rst) end_push |-> end_ready)
  else $error("resp_rd_pay: job end pushed into a full queue");

endmodule

module bsr_resp_rx_jobs_checker (
    input logic clk,
    input logic rst,
    input logic job_push,
    input logic job_ready,
    input logic post_push,
    input logic post_ready
);

  // queues without backpressure are pushed only with room
  a_job_room :
  assert property (@(posedge clk) disable iff (rst) job_push |-> job_ready)
  else $error("resp_rx_jobs: job pushed into a full queue");

  a_post_room :
  assert property (@(posedge clk) disable iff (rst) post_push |-> post_ready)
  else $error("resp_rx_jobs: checked job pushed into a full post queue");

endmodule

bind bsr_resp_rd_out bsr_resp_rd_out_checker u_bsr_resp_rd_out_checker (
    .clk(clk),
    .rst(rst),
    .td_push(u_td_queue.s_valid),
    .td_ready(u_td_queue.s_ready),
    .pin_push(u_pin_queue.s_valid),
    .pin_ready(u_pin_queue.s_ready),
    .qperr_push(u_qperr_queue.s_valid),
    .qperr_ready(u_qperr_queue.s_ready)
);

bind bsr_resp_rd_pay bsr_resp_rd_pay_checker #(
    .PKT_N(PKT_N),
    .PKT_W(PKT_W),
    .ROW_W(ROW_W),
    .BEATS_W(BEATS_W)
) u_bsr_resp_rd_pay_checker (
    .clk(clk),
    .rst(rst),
    .pkt_valid(s_pkt_valid),
    .queued(queued),
    .pkt_beats(pkt_beats),
    .ring_free_beats(ring_free_beats),
    .xlate_push(u_xlate_queue.s_valid),
    .xlate_ready(u_xlate_queue.s_ready),
    .atomic_push(u_atomic_queue.s_valid),
    .atomic_ready(u_atomic_queue.s_ready),
    .piece_push(u_read.u_piece_queue.s_valid),
    .piece_ready(u_read.u_piece_queue.s_ready),
    .done_push(u_done_queue.s_valid),
    .done_ready(u_done_queue.s_ready),
    .end_push(u_end_queue.s_valid),
    .end_ready(u_end_queue.s_ready)
);

bind bsr_resp_rx_jobs bsr_resp_rx_jobs_checker u_bsr_resp_rx_jobs_checker (
    .clk(clk),
    .rst(rst),
    .job_push(u_job_queue.s_valid),
    .job_ready(u_job_queue.s_ready),
    .post_push(u_post_queue.s_valid),
    .post_ready(u_post_queue.s_ready)
);
