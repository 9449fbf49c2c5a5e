// QP command merge

`include "bsr_defs.vh"

module bsr_cmd_merge (
    input wire clk,
    input wire rst,

    input  wire                   s_csr_valid,
    output wire                   s_csr_ready,
    input  wire [ `BSR_CMD_W-1:0] s_csr_op,
    input  wire [ `BSR_QPN_W-1:0] s_csr_qpn,
    input  wire [           31:0] s_csr_arg,
    output wire                   m_csr_done_valid,
    output wire                   m_csr_done_err,

    input  wire                   s_err_valid,
    output wire                   s_err_ready,
    input  wire [ `BSR_QPN_W-1:0] s_err_qpn,

    output wire                   m_cmd_valid,
    input  wire                   m_cmd_ready,
    output wire [ `BSR_CMD_W-1:0] m_cmd_op,
    output wire [ `BSR_QPN_W-1:0] m_cmd_qpn,
    output wire [           31:0] m_cmd_arg,
    input  wire                   s_cmd_done_valid,
    input  wire                   s_cmd_done_err
);

  // One command is outstanding at a time, so a done belongs to the source
  // recorded at issue. Commands are rare and carry no throughput target.
  reg busy_reg;
  reg busy_next;
  reg from_csr_reg;
  reg from_csr_next;

  wire pick_err = s_err_valid;
  wire pick_csr = s_csr_valid & ~s_err_valid;
  wire issue = ~busy_reg & m_cmd_ready & (pick_err | pick_csr);

  assign m_cmd_valid = ~busy_reg & (pick_err | pick_csr);
  assign m_cmd_op = pick_err ? `BSR_CMD_ERROR : s_csr_op;
  assign m_cmd_qpn = pick_err ? s_err_qpn : s_csr_qpn;
  assign m_cmd_arg = pick_err ? {{(32 - `BSR_QPS_W) {1'b0}}, `BSR_QPS_ERR} : s_csr_arg;

  assign s_err_ready = ~busy_reg & m_cmd_ready;
  assign s_csr_ready = ~busy_reg & m_cmd_ready & ~s_err_valid;

  assign m_csr_done_valid = busy_reg & from_csr_reg & s_cmd_done_valid;
  assign m_csr_done_err = s_cmd_done_err;

  // Track the outstanding command
  always @(*) begin
    busy_next = busy_reg;
    from_csr_next = from_csr_reg;
    if (issue) begin
      busy_next = 1'b1;
      from_csr_next = pick_csr;
    end else if (busy_reg & s_cmd_done_valid) begin
      busy_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      from_csr_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      from_csr_reg <= from_csr_next;
    end
  end

endmodule
