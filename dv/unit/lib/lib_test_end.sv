// Reset, time-out and verdict for the library tests

module lib_test_end #(
    parameter int HARNESSES = 1
) (
    input logic clk,
    output logic rst,
    output int cycles,
    input logic [HARNESSES-1:0] done,
    input int errors[HARNESSES]
);

  initial begin
    int total;
    longint limit;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    limit = 20 * longint'(cycles) + 100000;
    $display("reset, %0d random cycles a harness", cycles);
    rst = 1;
    repeat (8) @(posedge clk);
    rst <= 0;

    fork
      wait (&done);
      repeat (limit) @(posedge clk);
    join_any
    disable fork;

    total = 0;
    for (int i = 0; i < HARNESSES; i++) total += errors[i];
    if (!(&done)) begin
      $display("TEST FAILED: time-out after %0d cycles", limit);
    end else if (total != 0) begin
      $display("TEST FAILED: %0d errors", total);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
