// Dual-port RAM test

module tb_bsr_ram_1r1w;

  localparam int HARNESSES = 6;

  logic clk = 0;
  logic rst;
  int cycles;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  always #5 clk = ~clk;

  lib_ram_harness #(
      .KIND ("1r1w"),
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
      .KIND ("1r1w"),
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_64x64 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1])
  );

  lib_ram_harness #(
      .KIND ("1r1w"),
      .DEPTH(64),
      .WIDTH(65)
  ) u_ram_64x65 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2])
  );

  lib_ram_harness #(
      .KIND ("1r1w"),
      .DEPTH(200),
      .WIDTH(70)
  ) u_ram_200x70 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3])
  );

  lib_ram_harness #(
      .KIND ("1r1w"),
      .DEPTH(256),
      .WIDTH(64)
  ) u_ram_256x64 (
      .clk(clk),
      .rst(rst),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4])
  );

  lib_ram_harness #(
      .KIND ("1r1w"),
      .DEPTH(40),
      .WIDTH(128)
  ) u_ram_40x128 (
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
