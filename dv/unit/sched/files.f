dv/unit/sched/tb_bsr_sched.sv
dv/unit/sched/tb_bsr_sched_cal.sv
