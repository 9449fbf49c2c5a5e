[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top bsr_resp_rd_atomic_formal -I . bsr_ram_1r1w.v bsr_ram_1r1w_macro.v bsr_ram_1r1w_tile.v fakeregfile_32x46.v fakeregfile_64x64.v bsr_fifo.v bsr_resp_rd_atomic.v bsr_resp_rd_atomic_formal.sv
prep -top bsr_resp_rd_atomic_formal
memory_map t:$mem_v2 n:*u_info_ram* %d

[files]
rtl/bsr_defs.vh
lib/bsr_ram_macro_cost.vh rtl/lib/bsr_ram_macro_cost.vh
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_ram_1r1w_macro.v
rtl/lib/bsr_ram_1r1w_tile.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
rtl/lib/bsr_fifo.v
rtl/bsr_resp_rd_atomic.v
formal/resp_rd_atomic/bsr_resp_rd_atomic_formal.sv
