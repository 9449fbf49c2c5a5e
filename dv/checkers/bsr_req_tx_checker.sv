// Requester transmit checker

`include "bsr_defs.vh"

module bsr_req_tx_checker #(
    parameter int NUM_SESS = 16
) (
    input logic clk,
    input logic rst,
    input logic s_txreq_valid,
    input logic s_txreq_ready,
    input logic [455:0] s_txreq_data,
    input logic m_sess_valid,
    input logic m_sess_ready,
    input logic [17:0] m_sess,
    input logic m_ap_valid,
    input logic m_ap_ready,
    input logic [317:0] m_ap_data,
    input logic m_td_valid,
    input logic m_td_ready,
    input logic [421:0] m_td_data,
    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic [9:0] m_pin_slot,
    input logic m_mchk_valid,
    input logic m_mchk_ready,
    input logic [7:0] m_mchk_tag,
    input logic s_mres_valid,
    input logic s_mres_ready,
    input logic [7:0] s_mres_tag,
    input logic m_wqe_rd_req_valid,
    input logic m_wqe_rd_req_ready,
    input logic [84:0] m_wqe_rd_req,
    input logic m_pay_rd_req_valid,
    input logic m_pay_rd_req_ready,
    input logic [84:0] m_pay_rd_req
);

  bsr_stream_checker #(.WIDTH(456)) u_txreq (
      .clk(clk),
      .rst(rst),
      .valid(s_txreq_valid),
      .ready(s_txreq_ready),
      .data(s_txreq_data)
  );

  bsr_stream_checker #(.WIDTH(18)) u_sess (
      .clk(clk),
      .rst(rst),
      .valid(m_sess_valid),
      .ready(m_sess_ready),
      .data(m_sess)
  );

  bsr_stream_checker #(.WIDTH(318)) u_ap (
      .clk(clk),
      .rst(rst),
      .valid(m_ap_valid),
      .ready(m_ap_ready),
      .data(m_ap_data)
  );

  bsr_stream_checker #(.WIDTH(422)) u_td (
      .clk(clk),
      .rst(rst),
      .valid(m_td_valid),
      .ready(m_td_ready),
      .data(m_td_data)
  );

  bsr_stream_checker #(.WIDTH(10)) u_pin (
      .clk(clk),
      .rst(rst),
      .valid(m_pin_valid),
      .ready(m_pin_ready),
      .data(m_pin_slot)
  );

  bsr_stream_checker #(.WIDTH(8)) u_mchk (
      .clk(clk),
      .rst(rst),
      .valid(m_mchk_valid),
      .ready(m_mchk_ready),
      .data(m_mchk_tag)
  );

  bsr_stream_checker #(.WIDTH(8)) u_mres (
      .clk(clk),
      .rst(rst),
      .valid(s_mres_valid),
      .ready(s_mres_ready),
      .data(s_mres_tag)
  );

  bsr_stream_checker #(.WIDTH(85)) u_wqe_rd (
      .clk(clk),
      .rst(rst),
      .valid(m_wqe_rd_req_valid),
      .ready(m_wqe_rd_req_ready),
      .data(m_wqe_rd_req)
  );

  bsr_stream_checker #(.WIDTH(85)) u_pay_rd (
      .clk(clk),
      .rst(rst),
      .valid(m_pay_rd_req_valid),
      .ready(m_pay_rd_req_ready),
      .data(m_pay_rd_req)
  );

  // reads are 1 to 4,096 bytes and never cross 4 KB
  a_pay_read_size :
  assert property (@(posedge clk) disable iff (rst)
      m_pay_rd_req_valid |-> m_pay_rd_req[20:8] != 0 &&
      {1'b0, m_pay_rd_req[32:21]} + m_pay_rd_req[20:8] <= 13'd4096);

  a_wqe_read_size :
  assert property (@(posedge clk) disable iff (rst)
      m_wqe_rd_req_valid |-> m_wqe_rd_req[20:8] != 0 && m_wqe_rd_req[13:8] == 0 &&
      {1'b0, m_wqe_rd_req[32:21]} + m_wqe_rd_req[20:8] <= 13'd4096);

endmodule

module bsr_req_tx_pay_checker #(
    parameter int RING_W = 10,
    parameter int BEAT_LOG2 = 6,
    parameter int BEATS_W = 7
) (
    input logic clk,
    input logic rst,
    input logic [10:0] ring_free,
    input logic [8:0] dq_count,
    input logic tag_take,
    input logic tag_avail,
    input logic out_push,
    input logic out_in_ready,
    input logic pin_push,
    input logic pinq_in_ready,
    input logic first_go,
    input logic ring_room,
    input logic [RING_W-1:0] ring_wr,
    input logic [BEATS_W-1:0] alloc_beats,
    input logic out_pop,
    input logic [16:0] out_payoff,
    input logic done_pop,
    input logic [BEATS_W-1:0] done_beats,
    input logic ring_wr_en,
    input logic [RING_W-1:0] ring_wr_addr,
    input logic ring_rd_en,
    input logic [RING_W-1:0] ring_rd_addr
);

  localparam int RING_BEATS = 1 << RING_W;

  a_ring_bound :
  assert property (@(posedge clk) disable iff (rst) ring_free <= 11'd1024);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) dq_count <= 9'd256);

  a_tag_free :
  assert property (@(posedge clk) disable iff (rst) tag_take |-> tag_avail);

  a_ring_reserved :
  assert property (@(posedge clk) disable iff (rst) first_go |-> ring_room);

  // the head reserves room in its output FIFOs before it reads
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_in_ready);

  a_pin_room :
  assert property (@(posedge clk) disable iff (rst) pin_push |-> pinq_in_ready);

  // track the held part of the ring, from its oldest beat, and the starts of
  // the descriptors waiting in the done queue
  logic [RING_W-1:0] oldest_beat;
  int held;
  logic [RING_W-1:0] done_starts[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      oldest_beat <= '0;
      held <= 0;
      done_starts.delete();
    end else begin
      if (out_pop) done_starts.push_back(out_payoff[BEAT_LOG2+:RING_W]);
      if (done_pop) begin
        void'(done_starts.pop_front());
        oldest_beat <= oldest_beat + RING_W'(done_beats);
      end
      held <= held + int'(alloc_beats) - (done_pop ? int'(done_beats) : 0);
    end
  end

  function automatic int ring_distance(logic [RING_W-1:0] beat, logic [RING_W-1:0] oldest);
    logic [RING_W-1:0] distance;
    distance = beat - oldest;
    return int'(distance);
  endfunction

  // space is taken right after the held part and released from its start
  a_ring_alloc_order :
  assert property (@(posedge clk) disable iff (rst)
      first_go && alloc_beats != 0 |-> ring_distance(ring_wr, oldest_beat) == held % RING_BEATS);

  a_ring_release_order :
  assert property (@(posedge clk) disable iff (rst)
      done_pop && done_beats != 0 |-> done_starts.size() != 0 && done_starts[0] == oldest_beat);

  a_ring_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(ring_free) == RING_BEATS - held);

  // read data lands only in held space, and encapsulation reads only held space
  a_ring_write_held :
  assert property (@(posedge clk) disable iff (rst)
      ring_wr_en |-> ring_distance(ring_wr_addr, oldest_beat) < held);

  a_ring_read_held :
  assert property (@(posedge clk) disable iff (rst)
      ring_rd_en |-> ring_distance(ring_rd_addr, oldest_beat) < held);

endmodule

module bsr_req_tx_items_checker #(
    parameter int NUM_SESS = 16
) (
    input logic clk,
    input logic rst,
    input logic x_valid,
    input logic [2:0] x_op,
    input logic [3:0] x_kind,
    input logic hit,
    input logic create_valid,
    input logic [NUM_SESS-1:0] sess_valid,
    input logic [4:0] create_index,
    input logic sess_push,
    input logic sess_in_ready,
    input logic pin_push,
    input logic pin_in_ready,
    input logic pool_push,
    input logic pool_ready,
    input logic range_push,
    input logic range_ready
);

  localparam logic [2:0] OP_ITEM = 3'd0;
  localparam logic [3:0] KIND_GRANT = 4'd2;

  // the scheduler grants a QP once at a time
  a_one_session_per_qp :
  assert property (@(posedge clk) disable iff (rst)
      x_valid && x_op == OP_ITEM && x_kind == KIND_GRANT |-> !hit);

  a_create_free :
  assert property (@(posedge clk) disable iff (rst) create_valid |-> !sess_valid[create_index]);

  a_sess_room :
  assert property (@(posedge clk) disable iff (rst) sess_push |-> sess_in_ready);

  a_pin_room :
  assert property (@(posedge clk) disable iff (rst) pin_push |-> pin_in_ready);

  a_pool_room :
  assert property (@(posedge clk) disable iff (rst) pool_push |-> pool_ready);

  a_range_room :
  assert property (@(posedge clk) disable iff (rst) range_push |-> range_ready);

endmodule

module bsr_req_tx_fetch_checker #(
    parameter int NUM_SESS = 16,
    parameter int SESS_W = 4,
    parameter int NUM_TAGS = 32,
    parameter int TAG_W = 5
) (
    input logic clk,
    input logic rst,
    input logic start_valid,
    input logic [TAG_W-1:0] free_tag,
    input logic [NUM_TAGS-1:0] busy,
    input logic [NUM_TAGS-1:0] dead,
    input logic [SESS_W*NUM_TAGS-1:0] tag_sess,
    input logic data_valid,
    input logic [TAG_W-1:0] data_tag,
    input logic wqe_write,
    input logic done_valid
);

  // a tag is granted only while free, and beats come only for busy tags
  a_tag_grant_free :
  assert property (@(posedge clk) disable iff (rst) start_valid |-> !busy[free_tag]);

  a_beat_tag_busy :
  assert property (@(posedge clk) disable iff (rst) data_valid |-> busy[data_tag]);

  // a dead burst never writes the WQE buffer and reports no done
  a_dead_no_write :
  assert property (@(posedge clk) disable iff (rst) wqe_write |-> !dead[data_tag]);

  a_dead_no_done :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> !dead[data_tag]);

  function automatic int live_bursts(int index);
    int count = 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (busy[tag] && !dead[tag] && int'(tag_sess[tag*SESS_W+:SESS_W]) == index) count++;
    end
    return count;
  endfunction

  // at most one live burst per session
  for (genvar index = 0; index < NUM_SESS; index++) begin : g_sess
    a_one_live_burst :
    assert property (@(posedge clk) disable iff (rst) live_bursts(index) <= 1);
  end

endmodule

module bsr_req_tx_sess_checker (
    input logic clk,
    input logic rst,
    input logic done_valid,
    input logic done_pending
);

  // a reported burst is the one that its session waits for
  a_done_pending :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> done_pending);

endmodule

bind bsr_req_tx bsr_req_tx_checker #(
    .NUM_SESS(NUM_SESS)
) u_bsr_req_tx_checker (
    .clk(clk),
    .rst(rst),
    .s_txreq_valid(s_txreq_valid),
    .s_txreq_ready(s_txreq_ready),
    .s_txreq_data(s_txreq_data),
    .m_sess_valid(m_sess_valid),
    .m_sess_ready(m_sess_ready),
    .m_sess({m_sess_qpn, m_sess_status}),
    .m_ap_valid(m_ap_valid),
    .m_ap_ready(m_ap_ready),
    .m_ap_data(m_ap_data),
    .m_td_valid(m_td_valid),
    .m_td_ready(m_td_ready),
    .m_td_data(m_td_data),
    .m_pin_valid(m_pin_valid),
    .m_pin_ready(m_pin_ready),
    .m_pin_slot(m_pin_slot),
    .m_mchk_valid(m_mchk_valid),
    .m_mchk_ready(m_mchk_ready),
    .m_mchk_tag(m_mchk_tag),
    .s_mres_valid(s_mres_valid),
    .s_mres_ready(s_mres_ready),
    .s_mres_tag(s_mres_tag),
    .m_wqe_rd_req_valid(m_wqe_rd_req_valid),
    .m_wqe_rd_req_ready(m_wqe_rd_req_ready),
    .m_wqe_rd_req({m_wqe_rd_req_addr, m_wqe_rd_req_len, m_wqe_rd_req_tag}),
    .m_pay_rd_req_valid(m_pay_rd_req_valid),
    .m_pay_rd_req_ready(m_pay_rd_req_ready),
    .m_pay_rd_req({m_pay_rd_req_addr, m_pay_rd_req_len, m_pay_rd_req_tag})
);

bind bsr_req_tx_pay bsr_req_tx_pay_checker #(
    .RING_W(RING_W),
    .BEAT_LOG2(BEAT_LOG2),
    .BEATS_W(BEATS_W)
) u_bsr_req_tx_pay_checker (
    .clk(clk),
    .rst(rst),
    .ring_free(ring_free_reg),
    .dq_count(dq_count_reg),
    .tag_take(tag_take),
    .tag_avail(tag_avail),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .pin_push(pin_push),
    .pinq_in_ready(pinq_in_ready),
    .first_go(first_go),
    .ring_room(ring_room),
    .ring_wr(ring_wr_reg),
    .alloc_beats(alloc_beats),
    .out_pop(out_pop),
    .out_payoff(out_header[`BSR_PH_PAYOFF]),
    .done_pop(done_pop),
    .done_beats(done_beats),
    .ring_wr_en(s_rd_valid),
    .ring_wr_addr(data_beat),
    .ring_rd_en(s_txbuf_rd_valid),
    .ring_rd_addr(s_txbuf_rd_addr)
);

bind bsr_req_tx_items bsr_req_tx_items_checker #(
    .NUM_SESS(NUM_SESS)
) u_bsr_req_tx_items_checker (
    .clk(clk),
    .rst(rst),
    .x_valid(x_valid_reg),
    .x_op(x_op_reg),
    .x_kind(x_kind),
    .hit(hit),
    .create_valid(create_valid),
    .sess_valid(sess_valid_reg),
    .create_index({1'b0, create_index}),
    .sess_push(sess_push),
    .sess_in_ready(sess_in_ready),
    .pin_push(pin_push),
    .pin_in_ready(pin_in_ready),
    .pool_push(u_out.u_pool_fifo.s_valid),
    .pool_ready(u_out.u_pool_fifo.s_ready),
    .range_push(u_out.u_range_fifo.s_valid),
    .range_ready(u_out.u_range_fifo.s_ready)
);

bind bsr_req_tx_fetch bsr_req_tx_fetch_checker #(
    .NUM_SESS(NUM_SESS),
    .SESS_W(SESS_W),
    .NUM_TAGS(NUM_TAGS),
    .TAG_W(TAG_W)
) u_bsr_req_tx_fetch_checker (
    .clk(clk),
    .rst(rst),
    .start_valid(start_valid),
    .free_tag(free_tag),
    .busy(busy_reg),
    .dead(dead_reg),
    .tag_sess(sess_reg),
    .data_valid(s_rd_valid),
    .data_tag(data_tag),
    .wqe_write(wqe_wr_even || wqe_wr_odd),
    .done_valid(done_valid)
);

bind bsr_req_tx_sess bsr_req_tx_sess_checker u_bsr_req_tx_sess_checker (
    .clk(clk),
    .rst(rst),
    .done_valid(fetch_done_valid),
    .done_pending(fetch_pending_reg[fetch_done_index])
);

// Resend tags and prefetch entries

module bsr_req_tx_resend_checker #(
    parameter int NUM_TAGS = 128,
    parameter int NUM_RESEND = 16
) (
    input logic clk,
    input logic rst,
    input logic tag_take,
    input logic use_resend,
    input logic resend_piece,
    input logic [7:0] tag_pick,
    input logic [NUM_TAGS-1:0] tag_free,
    input logic [NUM_RESEND-1:0] resend_free,
    input logic [NUM_RESEND-1:0] low_check,
    input logic [NUM_RESEND-1:0] resend_check,
    input logic res_take,
    input logic [6:0] res_id,
    input logic data_valid,
    input logic [7:0] data_tag,
    input logic rd_req_valid,
    input logic [7:0] rd_req_tag
);

  localparam int NUM_XTAGS = NUM_TAGS + NUM_RESEND;

  // the bitmaps are passed in, so that the assertions sample them
  function automatic logic tag_is_free(logic [7:0] tag, logic [NUM_TAGS-1:0] normal,
                                       logic [NUM_RESEND-1:0] kept);
    if (tag >= 8'(NUM_TAGS)) return kept[tag-8'(NUM_TAGS)];
    return normal[tag[6:0]];
  endfunction

  // a granted tag was free, and a kept tag goes only to a resend
  a_tag_grant_free :
  assert property (@(posedge clk) disable iff (rst)
      tag_take |-> tag_is_free(tag_pick, tag_free, resend_free));

  a_resend_tag_use :
  assert property (@(posedge clk) disable iff (rst) tag_take && use_resend |-> resend_piece);

  a_resend_tag_range :
  assert property (@(posedge clk) disable iff (rst)
      tag_take |-> (use_resend ? tag_pick >= 8'(NUM_TAGS) : tag_pick < 8'(NUM_TAGS)) &&
      tag_pick < 8'(NUM_XTAGS));

  // one key check at a time on each shared ID
  a_check_id_once :
  assert property (@(posedge clk) disable iff (rst) (low_check & resend_check) == '0);

  a_check_id_free :
  assert property (@(posedge clk) disable iff (rst)
      tag_take && tag_pick[6:0] < 7'(NUM_RESEND) |->
      !low_check[tag_pick[3:0]] && !resend_check[tag_pick[3:0]]);

  a_check_result_known :
  assert property (@(posedge clk) disable iff (rst)
      res_take |-> (res_id < 7'(NUM_RESEND)) ?
      (low_check[res_id[3:0]] || resend_check[res_id[3:0]]) : !tag_free[res_id]);

  // reads and their data use granted tags only
  a_read_tag_taken :
  assert property (@(posedge clk) disable iff (rst)
      rd_req_valid |->
      rd_req_tag < 8'(NUM_XTAGS) && !tag_is_free(rd_req_tag, tag_free, resend_free));

  a_data_tag_taken :
  assert property (@(posedge clk) disable iff (rst)
      data_valid |->
      data_tag < 8'(NUM_XTAGS) && !tag_is_free(data_tag, tag_free, resend_free));

endmodule

module bsr_req_tx_prefetch_checker #(
    parameter int NUM_PF = 16
) (
    input logic clk,
    input logic rst,
    input logic [2:0] state[NUM_PF]
);

  logic [NUM_PF-1:0] calc;
  logic [NUM_PF-1:0] form;
  always_comb begin
    for (int i = 0; i < NUM_PF; i++) begin
      calc[i] = state[i] == 3'd1;
      form[i] = state[i] == 3'd2;
    end
  end

  // the shared address stages hold one entry each
  a_pf_calc_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(calc));

  a_pf_form_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(form));

endmodule

bind bsr_req_tx_pay bsr_req_tx_resend_checker #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_RESEND(NUM_RESEND)
) u_bsr_req_tx_resend_checker (
    .clk(clk),
    .rst(rst),
    .tag_take(tag_take),
    .use_resend(use_resend),
    .resend_piece(pkt[PK_PF] || pkt[PK_RESEND]),
    .tag_pick(use_resend ? {1'b1, 3'd0, resend_pick} : {1'b0, normal_pick}),
    .tag_free(tag_free_reg),
    .resend_free(resend_free_reg),
    .low_check(low_check_reg),
    .resend_check(resend_check_reg),
    .res_take(res_take),
    .res_id(res_id),
    .data_valid(s_rd_valid),
    .data_tag(data_tag),
    .rd_req_valid(m_rd_req_valid),
    .rd_req_tag(m_rd_req_tag)
);

bind bsr_req_tx_prefetch bsr_req_tx_prefetch_checker #(
    .NUM_PF(NUM_PF)
) u_bsr_req_tx_prefetch_checker (
    .clk(clk),
    .rst(rst),
    .state(state_reg)
);
