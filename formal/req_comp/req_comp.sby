[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang --top bsr_req_comp_formal -I . bsr_ram_1r1w.v bsr_ram_sp.v bsr_fifo.v bsr_fifo_ram.v bsr_fifo_packed.v bsr_skid.v bsr_slice_fill.v bsr_slice_port.v bsr_req_comp_resp.v bsr_req_comp_retire.v bsr_req_comp_exec.v bsr_req_comp_post.v bsr_req_comp_feedback.v bsr_req_comp_out.v bsr_req_comp_place.v bsr_req_comp_pipe.v bsr_req_comp_queues.v bsr_req_comp.v bsr_req_comp_formal.sv
prep -top bsr_req_comp_formal
memory_map
opt -fast

[files]
rtl/bsr_defs.vh
rtl/bsr_req_comp_seq.vh
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_ram_sp.v
rtl/lib/bsr_fifo.v
rtl/lib/bsr_fifo_ram.v
rtl/lib/bsr_fifo_packed.v
rtl/lib/bsr_skid.v
rtl/lib/bsr_slice_fill.v
rtl/lib/bsr_slice_port.v
rtl/bsr_req_comp_resp.v
rtl/bsr_req_comp_retire.v
rtl/bsr_req_comp_exec.v
rtl/bsr_req_comp_post.v
rtl/bsr_req_comp_feedback.v
rtl/bsr_req_comp_out.v
rtl/bsr_req_comp_place.v
rtl/bsr_req_comp_pipe.v
rtl/bsr_req_comp_queues.v
rtl/bsr_req_comp.v
formal/req_comp/bsr_req_comp_formal.sv
