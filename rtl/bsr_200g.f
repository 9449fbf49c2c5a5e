+incdir+rtl
rtl/lib/bsr_arb_rr.v
rtl/lib/bsr_fifo.v
rtl/lib/bsr_fifo_ram.v
rtl/lib/bsr_fifo_packed.v
rtl/lib/bsr_ram_1r1w.v
rtl/lib/bsr_ram_1r1w_macro.v
rtl/lib/bsr_ram_1r1w_tile.v
rtl/lib/bsr_ram_sp.v
rtl/lib/bsr_ram_sp_macro.v
rtl/lib/bsr_ram_sp_tile.v
rtl/lib/bsr_skid.v
rtl/lib/bsr_slice_fill.v
rtl/lib/bsr_slice_port.v
rtl/bsr_dma_rd.v
rtl/bsr_dma_wr.v
rtl/bsr_dma_wdata.v
rtl/bsr_dma_wdone.v
rtl/bsr_dma.v
rtl/bsr_csr_msix.v
rtl/bsr_csr_stats.v
rtl/bsr_csr_out.v
rtl/bsr_csr_stored.v
rtl/bsr_csr_rd.v
rtl/bsr_csr.v
rtl/bsr_crc32_rewind.v
rtl/bsr_crc32_stream.v
rtl/bsr_tx_encap_hdr.v
rtl/bsr_tx_encap_beat.v
rtl/bsr_tx_encap_fw.v
rtl/bsr_tx_encap.v
rtl/bsr_entropy.v
rtl/bsr_rx_parse_hdr.v
rtl/bsr_rx_parse_fw.v
rtl/bsr_rx_parse.v
rtl/bsr_resp_rx_pipe.v
rtl/bsr_resp_rx_exec.v
rtl/bsr_resp_rx_item.v
rtl/bsr_resp_rx_park.v
rtl/bsr_resp_rx_fetch.v
rtl/bsr_resp_rx_pool.v
rtl/bsr_resp_rx_jobs.v
rtl/bsr_resp_rx_place.v
rtl/bsr_resp_rx.v
rtl/bsr_resp_rd_jobs.v
rtl/bsr_resp_rd_read.v
rtl/bsr_resp_rd_pay.v
rtl/bsr_resp_rd_atomic.v
rtl/bsr_resp_rd_exec.v
rtl/bsr_resp_rd_out.v
rtl/bsr_resp_rd_serve.v
rtl/bsr_resp_rd.v
rtl/bsr_qpc_srcbuf.v
rtl/bsr_qpc_lookup.v
rtl/bsr_qpc_decide.v
rtl/bsr_qpc_wait.v
rtl/bsr_qpc_park.v
rtl/bsr_qpc_tags.v
rtl/bsr_qpc_pins.v
rtl/bsr_qpc_victim.v
rtl/bsr_qpc_fill.v
rtl/bsr_qpc_wb.v
rtl/bsr_qpc_outq.v
rtl/bsr_qpc_lanes.v
rtl/bsr_qpc.v
rtl/bsr_sched_cal.v
rtl/bsr_sched.v
rtl/bsr_cc_pace.v
rtl/bsr_req_tx_items_out.v
rtl/bsr_req_tx_items_slice.v
rtl/bsr_req_tx_items.v
rtl/bsr_req_tx_seg.v
rtl/bsr_req_tx_sess.v
rtl/bsr_req_tx_fetch.v
rtl/bsr_req_tx_prefetch.v
rtl/bsr_req_tx_pay.v
rtl/bsr_req_tx.v
rtl/bsr_mpt_check.v
rtl/bsr_mpt_xlc.v
rtl/bsr_mpt_pool.v
rtl/bsr_mpt_port.v
rtl/bsr_mpt.v
rtl/bsr_chk_mux.v
rtl/bsr_cq_in.v
rtl/bsr_cq_merge.v
rtl/bsr_cq_pair.v
rtl/bsr_cq_ring.v
rtl/bsr_cq_eq.v
rtl/bsr_cq_flush.v
rtl/bsr_cq_flushes.v
rtl/bsr_cq_perr.v
rtl/bsr_cq.v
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
rtl/bsr_cc_recip.v
rtl/bsr_cc_notify.v
rtl/bsr_cc_ce.v
rtl/bsr_cc_rate.v
rtl/bsr_cc_wait.v
rtl/bsr_cc.v
rtl/bsr_timer_bank.v
rtl/bsr_timer_deliver.v
rtl/bsr_timer.v
rtl/bsr_timer_code.v
rtl/bsr_cmd_merge.v
rtl/bsr_top.v
