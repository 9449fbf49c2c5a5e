// Atomic write count on every engine

`include "bsr_defs.vh"

bind bsr_top bsr_atomic_write_checker #(.DATA_W(`BSR_DATA_W)) u_atomic_check (.*);
