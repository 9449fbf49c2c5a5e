// Command merge proof harness

`include "bsr_defs.vh"

module bsr_cmd_merge_formal (
    input wire clk,
    input wire rst,
    input wire s_csr_valid,
    input wire [`BSR_CMD_W-1:0] s_csr_op,
    input wire [`BSR_QPN_W-1:0] s_csr_qpn,
    input wire [31:0] s_csr_arg,
    input wire s_err_valid,
    input wire [`BSR_QPN_W-1:0] s_err_qpn,
    input wire m_cmd_ready,
    input wire s_cmd_done_valid,
    input wire s_cmd_done_err
);

  wire s_csr_ready;
  wire m_csr_done_valid;
  wire m_csr_done_err;
  wire s_err_ready;
  wire m_cmd_valid;
  wire [`BSR_CMD_W-1:0] m_cmd_op;
  wire [`BSR_QPN_W-1:0] m_cmd_qpn;
  wire [31:0] m_cmd_arg;

  bsr_cmd_merge dut (
      .clk(clk),
      .rst(rst),
      .s_csr_valid(s_csr_valid),
      .s_csr_ready(s_csr_ready),
      .s_csr_op(s_csr_op),
      .s_csr_qpn(s_csr_qpn),
      .s_csr_arg(s_csr_arg),
      .m_csr_done_valid(m_csr_done_valid),
      .m_csr_done_err(m_csr_done_err),
      .s_err_valid(s_err_valid),
      .s_err_ready(s_err_ready),
      .s_err_qpn(s_err_qpn),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_ready(m_cmd_ready),
      .m_cmd_op(m_cmd_op),
      .m_cmd_qpn(m_cmd_qpn),
      .m_cmd_arg(m_cmd_arg),
      .s_cmd_done_valid(s_cmd_done_valid),
      .s_cmd_done_err(s_cmd_done_err)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  wire csr_taken = s_csr_valid && s_csr_ready;
  wire err_taken = s_err_valid && s_err_ready;
  wire cmd_taken = m_cmd_valid && m_cmd_ready;

  // The command side answers each command once, never before it is issued.
  reg [1:0] open_reg;
  reg open_csr_reg;
  wire done = s_cmd_done_valid && open_reg != 0;

  always @(*) begin
    if (open_reg == 0) assume (!s_cmd_done_valid);
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 2'd0;
      open_csr_reg <= 1'b0;
    end else begin
      open_reg <= open_reg + cmd_taken - done;
      if (cmd_taken) open_csr_reg <= csr_taken;
    end
  end

  // one command outstanding
  always @(*) begin
    if (!rst) begin
      assert (open_reg <= 1);
      assert (!(m_cmd_valid && open_reg != 0));
    end
  end

  // a done goes to the register block only for its own command
  always @(*) begin
    if (!rst) begin
      assert (m_csr_done_valid == (done && open_csr_reg));
      if (m_csr_done_valid) assert (m_csr_done_err == s_cmd_done_err);
    end
  end

  // every request taken leaves as exactly one command, errors first
  always @(*) begin
    if (!rst) begin
      assert (!(csr_taken && err_taken));
      assert (cmd_taken == (csr_taken || err_taken));
      if (err_taken) begin
        assert (m_cmd_op == `BSR_CMD_ERROR);
        assert (m_cmd_qpn == s_err_qpn);
        assert (m_cmd_arg == {{(32 - `BSR_QPS_W) {1'b0}}, `BSR_QPS_ERR});
      end
      if (csr_taken) begin
        assert (m_cmd_op == s_csr_op);
        assert (m_cmd_qpn == s_csr_qpn);
        assert (m_cmd_arg == s_csr_arg);
      end
      if (s_err_valid && open_reg == 0 && m_cmd_ready) assert (s_err_ready);
    end
  end

endmodule
