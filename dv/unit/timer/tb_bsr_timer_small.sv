// Timer wheel test, 4,096 QPs and a 6-bit tick count

`timescale 1ns / 1ps

module tb_bsr_timer_small;

  timer_env #(
      .NUM_QP (4096),
      .COUNT_W(6)
  ) u_env ();

endmodule
