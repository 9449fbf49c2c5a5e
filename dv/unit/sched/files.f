dv/unit/sched/tb_bsr_sched.sv
