// RAM-backed FIFO test

module tb_bsr_fifo_ram;

  localparam int HARNESSES = 6;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_stream_harness #(
      .KIND("fifo_ram"),
      .WIDTH(8),
      .DEPTH(1),
      .MIN_RATE_PERCENT(25)
  ) u_fifo_ram_1x8 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_stream_harness #(
      .KIND("fifo_ram"),
      .WIDTH(16),
      .DEPTH(2),
      .MIN_RATE_PERCENT(50)
  ) u_fifo_ram_2x16 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_stream_harness #(
      .KIND("fifo_ram"),
      .WIDTH(33),
      .DEPTH(3),
      .MIN_RATE_PERCENT(75)
  ) u_fifo_ram_3x33 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_stream_harness #(
      .KIND ("fifo_ram"),
      .WIDTH(40),
      .DEPTH(512)
  ) u_fifo_ram_512x40 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  lib_stream_harness #(
      .KIND ("fifo_ram"),
      .WIDTH(70),
      .DEPTH(200)
  ) u_fifo_ram_200x70 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4])
  );

  lib_stream_harness #(
      .KIND ("fifo_ram"),
      .WIDTH(12),
      .DEPTH(4)
  ) u_fifo_ram_4x12 (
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
