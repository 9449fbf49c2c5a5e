// Packed FIFO test

module tb_bsr_fifo_packed;

  localparam int HARNESSES = 6;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_stream_harness #(
      .KIND ("fifo_packed"),
      .WIDTH(13),
      .DEPTH(8192),
      .PACK (4)
  ) u_fifo_packed_8192x13_4 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_stream_harness #(
      .KIND ("fifo_packed"),
      .WIDTH(16),
      .DEPTH(1024),
      .PACK (4)
  ) u_fifo_packed_1024x16_4 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_stream_harness #(
      .KIND ("fifo_packed"),
      .WIDTH(7),
      .DEPTH(100),
      .PACK (8)
  ) u_fifo_packed_100x7_8 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_stream_harness #(
      .KIND ("fifo_packed"),
      .WIDTH(5),
      .DEPTH(10),
      .PACK (3)
  ) u_fifo_packed_10x5_3 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  lib_stream_harness #(
      .KIND ("fifo_packed"),
      .WIDTH(20),
      .DEPTH(64),
      .PACK (1)
  ) u_fifo_packed_64x20_1 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4])
  );

  lib_stream_harness #(
      .KIND("fifo_packed"),
      .WIDTH(8),
      .DEPTH(2),
      .PACK(4),
      .MIN_RATE_PERCENT(50)
  ) u_fifo_packed_2x8_4 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[5]),
      .errors(errors[5])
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
