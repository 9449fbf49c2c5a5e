// Round-robin arbiter proof harness

module bsr_arb_rr_formal #(
    parameter N = 6
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req,
    input wire accept
);

  wire [N-1:0] grant;

  bsr_arb_rr #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst(rst),
      .req(req),
      .accept(accept),
      .grant(grant)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // count accepted grants that pass over a waiting requester
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_wait
      reg [3:0] waits_reg;

      always @(posedge clk) begin
        if (rst || !req[g] || grant[g]) begin
          waits_reg <= 4'd0;
        end else if (accept) begin
          waits_reg <= waits_reg + 1'b1;
        end
      end

      // progress within N - 1 passes
      always @(*) begin
        if (!rst) assert (waits_reg < N);
      end
    end
  endgenerate

  // grant shape
  always @(*) begin
    if (!rst) begin
      assert ((grant & (grant - 1'b1)) == 0);
      assert ((grant & ~req) == 0);
      assert ((req == 0) || (grant != 0));
    end
  end

endmodule
