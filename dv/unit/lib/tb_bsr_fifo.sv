// Flop FIFO test

module tb_bsr_fifo;

  localparam int HARNESSES = 4;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_stream_harness #(
      .KIND("fifo"),
      .WIDTH(8),
      .DEPTH(1),
      .MIN_RATE_PERCENT(50)
  ) u_depth1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_stream_harness #(
      .KIND ("fifo"),
      .WIDTH(16),
      .DEPTH(2)
  ) u_depth2 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_stream_harness #(
      .KIND ("fifo"),
      .WIDTH(33),
      .DEPTH(5)
  ) u_depth5 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_stream_harness #(
      .KIND ("fifo"),
      .WIDTH(70),
      .DEPTH(16)
  ) u_depth16 (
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
