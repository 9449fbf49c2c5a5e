// Round-robin arbiter test

module tb_bsr_arb_rr;

  localparam int HARNESSES = 4;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_arb_harness #(
      .N(1)
  ) u_arb1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_arb_harness #(
      .N(3)
  ) u_arb3 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_arb_harness #(
      .N(8)
  ) u_arb8 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_arb_harness #(
      .N(32)
  ) u_arb32 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  lib_test_end #(
      .HARNESSES(HARNESSES)
  ) u_end (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done),
      .errors(errors)
  );

endmodule
