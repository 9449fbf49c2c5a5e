+incdir+rtl
dv/unit/timer/timer_env.sv
dv/unit/timer/tb_bsr_timer.sv
dv/unit/timer/tb_bsr_timer_small.sv
