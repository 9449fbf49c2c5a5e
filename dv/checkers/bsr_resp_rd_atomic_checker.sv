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
    input logic load_any
);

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
    .load_any(hold_any_reg[load_entry_reg])
);

module bsr_resp_rd_jobs_checker #(
    parameter int NUM_JOBS = 32,
    parameter int JOB_W = 5
) (
    input logic clk,
    input logic rst,
    input logic [NUM_JOBS-1:0] valid,
    input logic [JOB_W:0] free_count
);

  // the free counter matches the entries not in use
  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(free_count) == NUM_JOBS - $countones(
      valid
  ));

endmodule

bind bsr_resp_rd_jobs bsr_resp_rd_jobs_checker #(
    .NUM_JOBS(NUM_JOBS),
    .JOB_W(JOB_W)
) u_bsr_resp_rd_jobs_checker (
    .clk(clk),
    .rst(rst),
    .valid(valid_reg),
    .free_count(free_count_reg)
);
