`verilator_config

// The flop form of a RAM wrapper holds no control state, so it never reads rst.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_sp.v" -match "*'rst'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_1r1w.v" -match "*'rst'*"

// Data columns past WIDTH in the last macro column are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_sp_macro.v" -match "*'rd_data_mux'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bsr_ram_1r1w_macro.v" -match "*'rd_data_mux'*"

// Credits keep the output queue from filling, so its s_ready and count are not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_tx_encap_beat.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_tx_encap_beat.v" -match "*'count'*"

// Only the beat address of the payload offset is read, the lane arrives as the rotation.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_beat.v" -match "*'job_payoff'*"

// Each shifter stage keeps only the bytes that the next stage needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_beat.v" -match "*'coarse'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_beat.v" -match "*'fine'*"

// Only the address vector fields of the context fill are stored here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap.v" -match "*'s_fill_data'*"

// Credits keep the pin and job queues from filling, so only the bound checker reads their ready.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap.v" -match "*'pin_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap.v" -match "*'job_push_ready'*"

// The job queue is sized by credits, so its count is not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_tx_encap.v" -match "*'count'*"

// Only the low two bits of the payload length set the pad count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'paylen'*"

// Only the lane of the payload offset is needed to find the buffer end.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'st2_payoff'*"

// Only the whole beats of a length rounded up to the beat are kept.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'st3_buf_end_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'flen_round'*"

// The destination QPN comes from the address vector and the pad count is recomputed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'st4_ph_reg'*"

// The 200G buffer offset has 16 bits, so the top bit of the 17-bit header field is zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_hdr.v" -match "*'st4_payoff'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx.v" -match "*'payoff'*"

// The staging buffer is smaller than the payload buffers that share its read address.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_fw.v" -match "*'s_stage_rd_addr'*"

// Only the whole beats of the first piece rounded up to the beat are kept.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_tx_encap_fw.v" -match "*'first_end'*"

// The DMA engine counts firmware write errors, so they are taken without looking at valid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'s_fw_wr_err_valid'*"

// The verdict timing and the room checks cover these handshakes, which only the bound checker reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'crc_q_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'crc_q_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'res_q_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'res_q_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'desc_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse.v" -match "*'fw_job_push_ready'*"

// The ICRC and header result queues are drained by the verdict, so their counts are not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_rx_parse.v" -match "*'count'*"

// The MAC addresses and the bytes past the longest header are not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse_hdr.v" -match "*'s_hdr'*"

// The UDP header is checked at stage 1, and P_Key, FECN, MigReq and reserved BTH bits are ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_rx_parse_hdr.v" -match "*'p2_upper_reg'*"

// The execute stage decodes only the item fields it decides on, the rest go to placement.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_exec.v" -match "*'ev_item'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_item.v" -match "*'ev_item'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_item.v" -match "*'header'*"

// Only the SRQ number is taken from the context read one stage early.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_exec.v" -match "*'lookup_ctx'*"

// Only the receive slice and receive configuration of the context fill are stored here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_exec.v" -match "*'fill_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_exec.v" -match "*'fill_qpflags'*"

// The receive side checks only the remote access rights.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_item.v" -match "*'qp_access'*"

// PSN arithmetic is modulo 2^24, so the read packet count keeps only 24 bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_item.v" -match "*'read_packets_wide'*"

// Admission keeps room in the request queue, so its s_ready is not looked at.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_fetch.v" -match "*'s_ready'*"

// The tag and beat buffers are sized for every read in flight, so their counts are not read.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_fetch.v" -match "*'count'*"

// Fetch tags are issued with their upper bits clear.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_fetch.v" -match "*'s_rd_tag'*"

// The execute stage compares the whole tag, so an action needs only its context index.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_park.v" -match "*'act_tag'*"

// The kind, table and arm fields route doorbells and table writes upstream.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_pipe.v" -match "*'s_db_srq_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_pipe.v" -match "*'s_tw_srq_data'*"

// SRQ numbers have 10 bits, the rest of the 16-bit target is zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_pipe.v" -match "*'db_target'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_pipe.v" -match "*'tw_index'*"

// The writeback clears RCOUNT without reading it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_exec.v" -match "*'wb_ctx'*"

// Credits keep the free list, starved list and release queue from filling.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_pool.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_pool.v" -match "*'count'*"

// Credits keep the free list from running dry, so only the bound checker reads its valid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_pool.v" -match "*'free_valid'*"

// Each stage unpacks the whole job word and reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_jobs.v" -match "*'q_payoff'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_jobs.v" -match "*'t_va_base'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_jobs.v" -match "*'t_va_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_kind'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_place'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_pd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_access'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_va_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_paylen'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'p_payoff'*"

// The result tag names the job, so the QPN echoed with it is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rx_place.v" -match "*'s_mres_qpn'*"

// Admission and the post room check keep the job and post queues from filling.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_jobs.v" -match "*'s_ready'*"

// Room in the output queues is taken from s_ready, so their counts are not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_place.v" -match "*'count'*"

// Admission keeps room in the output queues and the fence queue holds one entry per slot.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd_out.v" -match "*'s_ready'*"

// The response job queues are admitted against their counts, so s_ready is not needed.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd_jobs.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd_pay.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd_atomic.v" -match "*'s_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd.v" -match "*'count'*"

// Read and Atomic responses and the per-QP response queue are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_qpn'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_opcode'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_va'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_rkey'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_len'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_swap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_rsp_cmp'*"

// A failed write is found by its write number, so its tag is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_wr_err_tag'*"

// The write number table is indexed by the low byte of the number.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_wnote_seq'*"

// Only the response slice of the context fill is stored here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_resp_rd.v" -match "*'s_fill_data'*"

// Top-level ports of features not built in this release: the response payload
// buffer for Read responses, the pacing query and the timer's debug fire port.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rsp_txbuf_rd_valid'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rsp_txbuf_rd_addr'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rsp_td_done'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'s_rq_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rq_valid'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rq_wait_ticks'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'m_rq_rate'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'fire_valid'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'fire_qpn'*"

// Congestion statistics without a counter index in the register map.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'stat_cnp_tx_req'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_top.v" -match "*'stat_ce_drop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'stat_cqe_drop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'stat_eqe_drop'*"

// Request packets are counted where they leave, in encapsulation.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'stat_req_tx_offered'*"

// The response ring base serves Read responses, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'cfg_resp_base'*"

// Firmware rings hold at most 2^15 entries, so the top bit of the log is unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'cfg_fwrx_log'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'cfg_fwtx_log'*"

// Completion input 2 is spare, because the flush engine feeds the completion engine inside it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'cr_ready'*"

// Payload read errors are not yet passed to requester completion.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bsr_top.v" -match "*'req_td_err'*"

// Only the transmit items read the fill state of the slice port.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rd.v" -match "*'fill_done'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_req_comp.v" -match "*'fill_done'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_resp_rx_pipe.v" -match "*'fill_done'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/bsr_tx_encap.v" -match "*'fill_done'*"
