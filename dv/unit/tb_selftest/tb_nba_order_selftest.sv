// Back-to-back request drive self-test

`timescale 1ns/1ps

module tb_nba_order_selftest;
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic valid = 1'b0;
  logic [7:0] data = '0;
  int taken = 0;
  int errors = 0;

  // take one request per rising edge while valid is high
  always @(posedge clk) begin
    if (valid) begin
      if (data != 8'(taken + 1)) begin
        $display("ERROR: request %0d carries %0d", taken + 1, data);
        errors++;
      end
      taken++;
    end
  end

  // Drive one request as the unit benches do, dropping valid after its
  // edge. A following call raises it again in the same time step, and the
  // later assignment must win.
  task automatic send(int value);
    valid <= 1'b1;
    data <= 8'(value);
    @(posedge clk);
    valid <= 1'b0;
  endtask

  initial begin
    $display("four requests back to back");
    @(posedge clk);
    for (int i = 1; i <= 4; i++) send(i);
    repeat (4) @(posedge clk);

    // check the count
    if (taken != 4) begin
      $display("ERROR: %0d of 4 requests taken", taken);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
