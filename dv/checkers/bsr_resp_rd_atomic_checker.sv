// Responder atomic unit and job pool checkers

`include "bsr_defs.vh"

module bsr_resp_rd_atomic_checker #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [63:0] m_rd_req_addr,
    input logic [12:0] m_rd_req_len,
    input logic [7:0] m_rd_req_tag,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [63:0] m_wr_req_addr,
    input logic [12:0] m_wr_req_len,
    input logic [7:0] m_wr_req_tag,
    input logic [DATA_W-1:0] m_wr_req_data,
    input logic ax_append,
    input logic [2:0] append_state,
    input logic load_pend,
    input logic [2:0] load_state,
    input logic load_any,
    input logic qperr_push,
    input logic qperr_ready,
    input logic result_push,
    input logic result_ready,
    input logic err_valid,
    input logic [7:0] err_tag,
    input logic [5:0] rw_head,
    input logic [5:0] rw_tail
);

  logic [4:0] err_offset;
  logic [5:0] rw_count;

  assign err_offset = err_tag[4:0] - rw_head[4:0];
  assign rw_count   = rw_tail - rw_head;

  // host requests are held unchanged until taken
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid && !m_rd_req_ready |=>
      m_rd_req_valid && $stable(
      {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
  ));

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready |=>
      m_wr_req_valid && $stable(
      {m_wr_req_addr, m_wr_req_len, m_wr_req_tag, m_wr_req_data}
  ));

  // an Atomic waits only behind an entry in use
  a_append_busy :
  assert property (@(posedge clk) disable iff (rst) ax_append |-> append_state != 3'd0);

  // a load takes a waiting Atomic from the entry's own list
  a_load_listed :
  assert property (@(posedge clk) disable iff (rst) load_pend |-> load_state == 3'd7 && load_any);

  // queues without backpressure are pushed only with room
  a_qperr_room :
  assert property (@(posedge clk) disable iff (rst) qperr_push |-> qperr_ready)
  else $error("resp_rd_atomic: QP error pushed into a full queue");

  a_result_room :
  assert property (@(posedge clk) disable iff (rst) result_push |-> result_ready)
  else $error("resp_rd_atomic: atomic result pushed into a full queue");

  // an entry write error names a write still in flight
  a_err_in_flight :
  assert property (@(posedge clk) disable iff (rst) err_valid && !err_tag[7] |->
      {1'b0, err_offset} < rw_count)
  else $error("resp_rd_atomic: entry write error for place %0d, not in flight", err_tag[4:0]);

endmodule

bind bsr_resp_rd_atomic bsr_resp_rd_atomic_checker #(
    .DATA_W(`BSR_DATA_W)
) u_bsr_resp_rd_atomic_checker (
    .clk(clk),
    .rst(rst),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_addr(m_rd_req_addr),
    .m_rd_req_len(m_rd_req_len),
    .m_rd_req_tag(m_rd_req_tag),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_addr(m_wr_req_addr),
    .m_wr_req_len(m_wr_req_len),
    .m_wr_req_tag(m_wr_req_tag),
    .m_wr_req_data(m_wr_req_data),
    .ax_append(ax_append),
    .append_state(state_reg[busy_entry]),
    .load_pend(load_pend_reg),
    .load_state(state_reg[load_entry_reg]),
    .load_any(hold_any_reg[load_entry_reg]),
    .qperr_push(u_qperr_queue.s_valid),
    .qperr_ready(u_qperr_queue.s_ready),
    .result_push(u_result_queue.s_valid),
    .result_ready(u_result_queue.s_ready),
    .err_valid(s_wr_err_valid),
    .err_tag(s_wr_err_tag),
    .rw_head(rw_head_reg),
    .rw_tail(rw_tail_reg)
);

module bsr_resp_rd_jobs_checker #(
    parameter int NUM_JOBS = 32,
    parameter int JOB_W = 5
) (
    input logic clk,
    input logic rst,
    input logic [NUM_JOBS-1:0] valid,
    input logic [JOB_W:0] free_count,
    input logic alloc,
    input logic [JOB_W-1:0] free_index,
    input logic entry_push,
    input logic entry_ready,
    input logic ring_push,
    input logic ring_ready,
    input logic jend_push,
    input logic jend_ready
);

  // the free counter matches the entries not in use
  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(free_count) == NUM_JOBS - $countones(
      valid
  ));

  // a new job takes an entry not in use
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc |-> !valid[free_index])
  else $error("resp_rd_jobs: job %0d allocated while in use", free_index);

  // queues without backpressure are pushed only with room
  a_entry_room :
  assert property (@(posedge clk) disable iff (rst) entry_push |-> entry_ready)
  else $error("resp_rd_jobs: ring entry job pushed into a full queue");

  a_ring_room :
  assert property (@(posedge clk) disable iff (rst) ring_push |-> ring_ready)
  else $error("resp_rd_jobs: ring write pushed into a full queue");

  a_jend_room :
  assert property (@(posedge clk) disable iff (rst) jend_push |-> jend_ready)
  else $error("resp_rd_jobs: job end pushed into a full queue");

endmodule

bind bsr_resp_rd_jobs bsr_resp_rd_jobs_checker #(
    .NUM_JOBS(NUM_JOBS),
    .JOB_W(JOB_W)
) u_bsr_resp_rd_jobs_checker (
    .clk(clk),
    .rst(rst),
    .valid(valid_reg),
    .free_count(free_count_reg),
    .alloc(s_alloc_valid),
    .free_index(free_index),
    .entry_push(u_entry_queue.s_valid),
    .entry_ready(u_entry_queue.s_ready),
    .ring_push(u_ring_queue.s_valid),
    .ring_ready(u_ring_queue.s_ready),
    .jend_push(u_jend_queue.s_valid),
    .jend_ready(u_jend_queue.s_ready)
);
