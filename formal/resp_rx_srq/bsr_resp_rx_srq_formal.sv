// Responder SRQ word proof checker

module bsr_resp_rx_srq_formal #(
    parameter SRQ_W = 4,
    parameter SRQN_W = 10,
    parameter NUM_SRQ = 1024
) (
    input wire clk,
    input wire rst,
    input wire s2_valid,
    input wire [SRQN_W-1:0] s2_srqn,
    input wire [SRQ_W-1:0] ev_srq,
    input wire [SRQ_W-1:0] stored
);

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // the execute stage sees the word that the SRQ table holds
  always @(*) begin
    if (!rst && s2_valid) begin
      assert (ev_srq == stored);
    end
  end

endmodule

bind bsr_resp_rx_pipe bsr_resp_rx_srq_formal #(
    .SRQ_W(SRQ_W),
    .SRQN_W(SRQN_W),
    .NUM_SRQ(NUM_SRQ)
) u_srq_formal (
    .clk(clk),
    .rst(rst),
    .s2_valid(s2_valid_reg),
    .s2_srqn(s2_srqn_reg),
    .ev_srq(ev_srq),
    .stored(u_srq_ram.g_flop.mem_reg[s2_srqn_reg])
);
