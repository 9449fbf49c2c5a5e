// Congestion control checkers

module bsr_cc_checker #(
    parameter int DONE_DEPTH = 4,
    parameter int QUERY_LATENCY = 28
) (
    input logic clk,
    input logic rst,
    input logic s_cc_valid,
    input logic s_cc_ready,
    input logic [455:0] s_cc_data,
    input logic m_local_valid,
    input logic m_local_ready,
    input logic [147:0] m_local_data,
    input logic s_rq_valid,
    input logic s_rq_ready,
    input logic [33:0] s_rq_data,
    input logic m_rq_valid,
    input logic m_cnp_td_valid,
    input logic m_cnp_td_ready,
    input logic [421:0] m_cnp_td_data,
    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic [9:0] m_pin_slot,
    input logic m_rel_valid,
    input logic m_rel_ready,
    input logic [8:0] m_rel_handle,
    input logic s_fill_valid,
    input logic s_fill_ready,
    input logic s_wb_valid,
    input logic s_wb_ready,
    input logic cnp_take,
    input logic rq_take,
    input logic fill_enter,
    input logic wb_enter,
    input logic ce_done_valid,
    input logic np_in_ready,
    input logic cnp_done_valid,
    input logic rp_in_ready,
    input logic pin_push,
    input logic pin_in_ready,
    input logic [2:0] np_credit,
    input logic [2:0] rp_credit,
    input logic [2:0] np_count,
    input logic [2:0] rp_count,
    input logic query_tick_ready
);

  bsr_stream_checker #(
      .WIDTH(456)
  ) u_cc (
      .clk  (clk),
      .rst  (rst),
      .valid(s_cc_valid),
      .ready(s_cc_ready),
      .data (s_cc_data)
  );

  bsr_stream_checker #(
      .WIDTH(148)
  ) u_local (
      .clk  (clk),
      .rst  (rst),
      .valid(m_local_valid),
      .ready(m_local_ready),
      .data (m_local_data)
  );

  bsr_stream_checker #(
      .WIDTH(34)
  ) u_rq (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rq_valid),
      .ready(s_rq_ready),
      .data (s_rq_data)
  );

  bsr_stream_checker #(
      .WIDTH(422)
  ) u_td (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cnp_td_valid),
      .ready(m_cnp_td_ready),
      .data (m_cnp_td_data)
  );

  bsr_stream_checker #(
      .WIDTH(10)
  ) u_pin (
      .clk  (clk),
      .rst  (rst),
      .valid(m_pin_valid),
      .ready(m_pin_ready),
      .data (m_pin_slot)
  );

  bsr_stream_checker #(
      .WIDTH(9)
  ) u_rel (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rel_valid),
      .ready(m_rel_ready),
      .data (m_rel_handle)
  );

  // no handshake during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !(s_cc_ready || s_rq_ready || s_fill_ready ||
      s_wb_ready || m_local_valid || m_rq_valid || m_cnp_td_valid || m_pin_valid || m_rel_valid));

  a_fill_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) s_fill_ready |-> s_fill_valid);

  a_wb_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) s_wb_ready |-> s_wb_valid);

  // one item a cycle enters the rate pipeline
  a_one_rate_item :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {cnp_take, rq_take, fill_enter, wb_enter}
  ));

  // every result answers a query taken a fixed time before
  a_query_latency :
  assert property (@(posedge clk) disable iff (rst) m_rq_valid |-> $past(
      s_rq_valid && s_rq_ready, QUERY_LATENCY
  ));

  // credits keep the done queues and the pin queue from refusing
  a_np_room :
  assert property (@(posedge clk) disable iff (rst) ce_done_valid |-> np_in_ready);

  a_rp_room :
  assert property (@(posedge clk) disable iff (rst) cnp_done_valid |-> rp_in_ready);

  a_pin_room :
  assert property (@(posedge clk) disable iff (rst) pin_push |-> pin_in_ready);

  // a query's tick waits only for its fixed latency
  a_query_tick_room :
  assert property (@(posedge clk) disable iff (rst) rq_take |-> query_tick_ready);

  a_np_credit :
  assert property (@(posedge clk) disable iff (rst) int'(np_credit) + int'(np_count) <= DONE_DEPTH);

  a_rp_credit :
  assert property (@(posedge clk) disable iff (rst) int'(rp_credit) + int'(rp_count) <= DONE_DEPTH);

endmodule

module bsr_cc_rate_checker #(
    parameter int LAST = 17
) (
    input logic clk,
    input logic rst,
    input logic [LAST:1] valid,
    input logic [LAST*10-1:0] slots
);

  // at most one item of a slot is inside the pipeline
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int i = 1; i <= LAST; i++) begin
      for (int j = i + 1; j <= LAST; j++) begin
        if (valid[i] && valid[j] && slots[(i-1)*10+:10] == slots[(j-1)*10+:10]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_item_per_slot :
  assert property (@(posedge clk) disable iff (rst) !duplicate);

endmodule

bind bsr_cc bsr_cc_checker u_bsr_cc_checker (
    .clk(clk),
    .rst(rst),
    .s_cc_valid(s_cc_valid),
    .s_cc_ready(s_cc_ready),
    .s_cc_data(s_cc_data),
    .m_local_valid(m_local_valid),
    .m_local_ready(m_local_ready),
    .m_local_data(m_local_data),
    .s_rq_valid(s_rq_valid),
    .s_rq_ready(s_rq_ready),
    .s_rq_data({s_rq_bytes, s_rq_slot}),
    .m_rq_valid(m_rq_valid),
    .m_cnp_td_valid(m_cnp_td_valid),
    .m_cnp_td_ready(m_cnp_td_ready),
    .m_cnp_td_data(m_cnp_td_data),
    .m_pin_valid(m_pin_valid),
    .m_pin_ready(m_pin_ready),
    .m_pin_slot(m_pin_slot),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_rel_handle(m_rel_handle),
    .s_fill_valid(s_fill_valid),
    .s_fill_ready(s_fill_ready),
    .s_wb_valid(s_wb_valid),
    .s_wb_ready(s_wb_ready),
    .cnp_take(cnp_take),
    .rq_take(rq_take),
    .fill_enter(fill_enter),
    .wb_enter(wb_enter),
    .ce_done_valid(ce_done_valid),
    .np_in_ready(np_in_ready),
    .cnp_done_valid(cnp_done_valid),
    .rp_in_ready(rp_in_ready),
    .pin_push(np_pin_grant || rp_pin_grant),
    .pin_in_ready(pin_in_ready),
    .np_credit(np_credit_reg),
    .rp_credit(rp_credit_reg),
    .np_count(np_count),
    .rp_count(rp_count),
    .query_tick_ready(query_tick_in_ready)
);

bind bsr_cc_rate bsr_cc_rate_checker u_bsr_cc_rate_checker (
    .clk(clk),
    .rst(rst),
    .valid(valid_reg),
    .slots({
      line_reg[17][12:3],
      line_reg[16][12:3],
      line_reg[15][12:3],
      line_reg[14][12:3],
      line_reg[13][12:3],
      line_reg[12][12:3],
      line_reg[11][12:3],
      line_reg[10][12:3],
      line_reg[9][12:3],
      line_reg[8][12:3],
      line_reg[7][12:3],
      line_reg[6][12:3],
      line_reg[5][12:3],
      line_reg[4][12:3],
      line_reg[3][12:3],
      line_reg[2][12:3],
      line_reg[1][12:3]
    })
);

// Pacing hook checker
module bsr_cc_pace_checker (
    input logic clk,
    input logic rst,
    input logic s_sess_valid,
    input logic [1:0] s_sess_status,
    input logic [15:0] s_sess_qpn,
    input logic end_head_valid,
    input logic [15:0] end_head_qpn,
    input logic end_valid,
    input logic end_in_ready,
    input logic burst_close,
    input logic free_found,
    input logic s_rate_valid,
    input logic flight_valid,
    input logic query_fire,
    input logic flight_in_ready,
    input logic s_rate_limit_valid,
    input logic limit_head_valid,
    input logic limit_in_ready
);

  localparam logic [1:0] SESS_MORE = 2'd1;
  localparam logic [1:0] SESS_BLOCKED = 2'd2;

  // an end with work left or blocked is the next session end
  a_end_matches :
  assert property (@(posedge clk) disable iff (rst)
      s_sess_valid && (s_sess_status == SESS_MORE || s_sess_status == SESS_BLOCKED) |->
      end_head_valid && s_sess_qpn == end_head_qpn);

  a_end_room :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> end_in_ready);

  a_entry_free :
  assert property (@(posedge clk) disable iff (rst) burst_close |-> free_found);

  a_result_expected :
  assert property (@(posedge clk) disable iff (rst) s_rate_valid |-> flight_valid);

  a_flight_room :
  assert property (@(posedge clk) disable iff (rst) query_fire |-> flight_in_ready);

  a_limit_expected :
  assert property (@(posedge clk) disable iff (rst) s_rate_limit_valid |-> limit_head_valid);

  a_limit_room :
  assert property (@(posedge clk) disable iff (rst) query_fire |-> limit_in_ready);

endmodule

bind bsr_cc_pace bsr_cc_pace_checker u_bsr_cc_pace_checker (
    .clk(clk),
    .rst(rst),
    .s_sess_valid(s_sess_valid),
    .s_sess_status(s_sess_status),
    .s_sess_qpn(s_sess_qpn),
    .end_head_valid(end_head_valid),
    .end_head_qpn(end_head_qpn),
    .end_valid(end_valid),
    .end_in_ready(end_in_ready),
    .burst_close(burst_close),
    .free_found(free_found),
    .s_rate_valid(s_rate_valid),
    .flight_valid(flight_valid),
    .query_fire(query_fire),
    .flight_in_ready(flight_in_ready),
    .s_rate_limit_valid(s_rate_limit_valid),
    .limit_head_valid(limit_head_valid),
    .limit_in_ready(limit_in_ready)
);
