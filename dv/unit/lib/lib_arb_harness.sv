// Harness for the round-robin arbiter

module lib_arb_harness #(
    parameter int N = 4
) (
    input  logic clk,
    input  logic rst,
    input  int   cycles,
    output logic done,
    output int   errors
);

  logic [N-1:0] req;
  logic accept;
  logic [N-1:0] grant;
  logic [N-1:0] expected;
  int next_index;
  int grants;

  bsr_arb_rr #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .req(req),
      .accept(accept),
      .grant(grant)
  );

  // first requester at or after next_index, wrapping
  function automatic logic [N-1:0] model_grant(input logic [N-1:0] request, input int start);
    model_grant = '0;
    for (int k = 0; k < N; k++) begin
      int index = (start + k) % N;
      if (request[index]) begin
        model_grant[index] = 1'b1;
        return model_grant;
      end
    end
  endfunction

  initial begin
    done = 0;
    errors = 0;
    grants = 0;
    next_index = 0;
    req = '0;
    accept = 0;
    @(negedge rst);

    for (int i = 0; i < cycles; i++) begin
      // draw requests, sometimes all at once
      if ($urandom_range(99) < 20) begin
        req = '1;
      end else begin
        req = N'($urandom());
      end
      accept = ($urandom_range(99) < 70);
      #2;

      expected = model_grant(req, next_index);
      if (grant !== expected) begin
        $error("arb %0d: req %b grant %b, expected %b", N, req, grant, expected);
        errors++;
      end

      @(posedge clk);
      if (accept && |expected) begin
        grants++;
        for (int k = 0; k < N; k++) begin
          if (expected[k]) next_index = (k + 1) % N;
        end
      end
      #1;
    end

    req = '0;
    accept = 0;
    $display("arb %0d: %0d grants checked, %0d errors", N, grants, errors);
    done = 1;
  end

endmodule
