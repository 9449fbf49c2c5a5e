// Scheduler checker

module bsr_sched_checker (
    input logic clk,
    input logic rst,
    input logic s_db_valid,
    input logic s_db_ready,
    input logic [36:0] s_db_data,
    input logic s_sess_valid,
    input logic s_sess_ready,
    input logic [15:0] s_sess_qpn,
    input logic [1:0] s_sess_status,
    input logic m_local_valid,
    input logic m_local_ready,
    input logic [147:0] m_local_data,
    input logic init,
    input logic e1_valid,
    input logic e1_is_db,
    input logic [1:0] e1_status,
    input logic [1:0] state_cur,
    input logic enqueue,
    input logic ready_in_ready,
    input logic out_push,
    input logic out_in_ready,
    input logic e1_is_rel,
    input logic defer,
    input logic ins_in_ready,
    input logic sess_end,
    input logic [7:0] grants_out,
    input logic cal_free_push,
    input logic cal_free_ready
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_BLOCKED = 2'd3;
  localparam logic [1:0] SESS_WAKE = 2'd3;

  bsr_stream_checker #(
      .WIDTH(37)
  ) u_db (
      .clk(clk),
      .rst(rst),
      .valid(s_db_valid),
      .ready(s_db_ready),
      .data(s_db_data)
  );

  bsr_stream_checker #(
      .WIDTH(18)
  ) u_sess (
      .clk(clk),
      .rst(rst),
      .valid(s_sess_valid),
      .ready(s_sess_ready),
      .data({s_sess_qpn, s_sess_status})
  );

  bsr_stream_checker #(
      .WIDTH(148)
  ) u_local (
      .clk(clk),
      .rst(rst),
      .valid(m_local_valid),
      .ready(m_local_ready),
      .data(m_local_data)
  );

  // nothing is taken while the state RAM is swept
  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (rst) init |-> !s_db_ready && !s_sess_ready);

  // a session ends only for a QP that holds a grant
  a_end_of_granted :
  assert property (@(posedge clk) disable iff (rst)
      e1_valid && !e1_is_db && e1_status != SESS_WAKE |-> state_cur != ST_IDLE &&
      state_cur != ST_BLOCKED);

  // the ready FIFO holds every QP at most once, so it never refuses
  a_ready_room :
  assert property (@(posedge clk) disable iff (rst) e1_valid && enqueue |-> ready_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_in_ready);

  // a QP leaves the calendar only while it is active
  a_release_of_active :
  assert property (@(posedge clk) disable iff (rst)
      e1_valid && e1_is_rel |-> state_cur != ST_IDLE && state_cur != ST_BLOCKED);

  // room for a paced end is reserved when the end is taken
  a_calendar_room :
  assert property (@(posedge clk) disable iff (rst) e1_valid && defer |-> ins_in_ready);

  // a calendar entry is given back once
  a_calendar_free_room :
  assert property (@(posedge clk) disable iff (rst) cal_free_push |-> cal_free_ready);

  // every session end returns a grant that was counted out
  a_end_has_grant :
  assert property (@(posedge clk) disable iff (rst) sess_end |-> grants_out != 8'd0);

endmodule

bind bsr_sched bsr_sched_checker u_bsr_sched_checker (
    .clk(clk),
    .rst(rst),
    .s_db_valid(s_db_valid),
    .s_db_ready(s_db_ready),
    .s_db_data(s_db_data),
    .s_sess_valid(s_sess_valid),
    .s_sess_ready(s_sess_ready),
    .s_sess_qpn(s_sess_qpn),
    .s_sess_status(s_sess_status),
    .m_local_valid(m_local_valid),
    .m_local_ready(m_local_ready),
    .m_local_data(m_local_data),
    .init(init_reg),
    .e1_valid(e1_valid_reg),
    .e1_is_db(e1_is_db_reg),
    .e1_status(e1_status_reg),
    .state_cur(state_cur),
    .enqueue(enqueue),
    .ready_in_ready(ready_in_ready),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .e1_is_rel(e1_is_rel_reg),
    .defer(defer),
    .ins_in_ready(ins_in_ready),
    .sess_end(sess_end),
    .grants_out(8'(grants_out_reg)),
    .cal_free_push(u_cal.u_free_fifo.s_valid),
    .cal_free_ready(u_cal.u_free_fifo.s_ready)
);
