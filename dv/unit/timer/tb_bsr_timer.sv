// Timer wheel test, shipped size

`timescale 1ns / 1ps

module tb_bsr_timer;

  timer_env #(
      .NUM_QP (65536),
      .COUNT_W(17)
  ) u_env ();

endmodule
