// Skid buffer test

module tb_bsr_skid;

  localparam int HARNESSES = 2;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_stream_harness #(
      .KIND("skid"),
      .WIDTH(1),
      .DEPTH(2),
      .CAPACITY(2)
  ) u_skid_2x1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_stream_harness #(
      .KIND("skid"),
      .WIDTH(64),
      .DEPTH(2),
      .CAPACITY(2)
  ) u_skid_2x64 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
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
