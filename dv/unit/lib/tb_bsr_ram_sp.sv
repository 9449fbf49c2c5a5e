// Single-port RAM test

module tb_bsr_ram_sp;

  localparam int HARNESSES = 6;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_16x8 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0])
  );

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(100),
      .WIDTH(40)
  ) u_ram_100x40 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(200),
      .WIDTH(70)
  ) u_ram_200x70 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(1024),
      .WIDTH(64)
  ) u_ram_1024x64 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(3000),
      .WIDTH(39)
  ) u_ram_3000x39 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4])
  );

  lib_ram_harness #(
      .KIND ("sp"),
      .DEPTH(64),
      .WIDTH(256)
  ) u_ram_64x256 (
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
