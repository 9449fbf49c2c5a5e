// Unit property twins

`include "bsr_defs.vh"

module bsr_mpt_check_twin (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [`BSR_KEY_W-1:0] in_key,
    input logic [`BSR_PD_W-1:0] in_pd,
    input logic [`BSR_ACC_W-1:0] in_access,
    input logic [`BSR_ADDR_W-1:0] in_va,
    input logic [`BSR_LEN_W-1:0] in_len,
    input logic [`BSR_TW_DATA_W-1:0] in_entry,
    input logic out_valid,
    input logic [`BSR_MCHK_W-1:0] out_status,
    input logic out_paged,
    input logic [`BSR_ADDR_W-1:0] out_iova,
    input logic [`BSR_PAGE_LEFT_W-1:0] out_page_left,
    input logic [`BSR_PAGE_INDEX_W-1:0] out_page_index,
    input logic [`BSR_PAGE_OFF_W-1:0] out_page_off,
    input logic [`BSR_PAGE_OFF_W-1:0] out_page_mask
);

  localparam int LATENCY = 4;

  // entry fields
  logic [63:0] e_va;
  logic [63:0] e_len;
  logic [63:0] e_base;
  logic [4:0] e_shift;
  logic e_paged;
  assign e_va = in_entry[`BSR_MRE_VA];
  assign e_len = in_entry[`BSR_MRE_LEN];
  assign e_base = in_entry[`BSR_MRE_BASE];
  assign e_shift = in_entry[`BSR_MRE_PAGE_SHIFT];
  assign e_paged = in_entry[`BSR_MRE_PAGED];

  // reference at full width
  logic zero;
  logic key_ok;
  logic pd_ok;
  logic access_ok;
  logic in_region;
  logic shift_ok;
  logic granted;
  logic [64:0] offset;
  logic [65:0] end_offset;
  logic [20:0] mask;
  logic [63:0] position;
  logic [63:0] iova;
  logic [51:0] page_index;
  logic [20:0] page_off;
  logic [21:0] paged_left;
  logic [21:0] flat_left;

  always_comb begin
    zero = in_len == 0;
    key_ok = in_entry[`BSR_MRE_VALID] && in_key[31:20] == 12'd0 &&
        in_key[7:0] == in_entry[`BSR_MRE_TAG];
    pd_ok = in_pd == in_entry[`BSR_MRE_PD];
    access_ok = (in_access & ~in_entry[`BSR_MRE_ACCESS]) == 0;
    offset = {1'b0, in_va} - {1'b0, e_va};
    end_offset = {2'b00, offset[63:0]} + {34'd0, in_len};
    in_region = !offset[64] && end_offset <= {2'b00, e_len};
    shift_ok = !e_paged || (e_shift >= 5'd12 && e_shift <= 5'd21);
    granted = key_ok && pd_ok && access_ok && in_region && shift_ok;
    mask = ~({21{1'b1}} << e_shift);
    position = offset[63:0] + {43'd0, e_va[20:0] & mask};
    iova = e_base + offset[63:0];
    page_index = position[63:12] >> (e_shift - 5'd12);
    page_off = position[20:0] & mask;
    paged_left = {1'b0, mask} + 22'd1 - {1'b0, page_off};
    flat_left = 22'd4096 - {10'd0, iova[11:0]};
  end

  // delay the length check to the output
  logic [LATENCY-1:0] zero_reg;
  logic grant_out;

  always_ff @(posedge clk) zero_reg <= {zero_reg[LATENCY-2:0], zero};

  assign grant_out = out_valid && out_status == `BSR_MCHK_OK && !zero_reg[LATENCY-1];

  // a grant lies inside the region, with the PD and rights asked for
  a_grant_rules :
  assert property (@(posedge clk) disable iff (rst)
    grant_out |-> $past(key_ok && pd_ok && access_ok && in_region, LATENCY))
  else $error("mpt_check: access granted outside its key, PD, rights or region");

  a_grant_exact :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && !zero_reg[LATENCY-1] |->
      (out_status == `BSR_MCHK_OK) == $past(granted, LATENCY))
  else $error("mpt_check: verdict differs from the key, PD, rights and bounds rules");

  a_zero_ok :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && zero_reg[LATENCY-1] |-> out_status == `BSR_MCHK_OK)
  else $error("mpt_check: zero-length check refused");

  a_refused_blank :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && (zero_reg[LATENCY-1] || out_status != `BSR_MCHK_OK) |->
      !out_paged && out_iova == 0 && out_page_left == 0)
  else $error("mpt_check: address given for a refused or zero-length check");

  a_flat_address :
  assert property (@(posedge clk) disable iff (rst)
    grant_out && !$past(e_paged, LATENCY) |->
      !out_paged && out_iova == $past(iova, LATENCY) &&
      out_page_left == $past(flat_left, LATENCY))
  else $error("mpt_check: wrong flat address");

  a_page_position :
  assert property (@(posedge clk) disable iff (rst)
    grant_out && $past(e_paged, LATENCY) |->
      out_paged && out_page_index == $past(page_index, LATENCY) &&
      out_page_off == $past(page_off, LATENCY) && out_page_mask == $past(mask, LATENCY) &&
      out_page_left == $past(paged_left, LATENCY))
  else $error("mpt_check: wrong page-list position");

endmodule

bind bsr_mpt_check bsr_mpt_check_twin u_bsr_mpt_check_twin (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .in_key(in_key),
    .in_pd(in_pd),
    .in_access(in_access),
    .in_va(in_va),
    .in_len(in_len),
    .in_entry(in_entry),
    .out_valid(out_valid),
    .out_status(out_status),
    .out_paged(out_paged),
    .out_iova(out_iova),
    .out_page_left(out_page_left),
    .out_page_index(out_page_index),
    .out_page_off(out_page_off),
    .out_page_mask(out_page_mask)
);

module bsr_resp_rx_exec_twin #(
    parameter int CTX_W = 612,
    parameter int SRQ_W = 150,
    parameter int PARK_TAG_W = 6
) (
    input logic clk,
    input logic rst,
    input logic ev_valid,
    input logic [`BSR_RX_KIND_W-1:0] ev_kind,
    input logic [`BSR_CI_W-1:0] ev_item,
    input logic ev_replay,
    input logic [PARK_TAG_W-1:0] ev_park_tag,
    input logic fence,
    input logic park_hit,
    input logic [PARK_TAG_W-1:0] park_hit_tag,
    input logic park_hit_waiting,
    input logic [CTX_W-1:0] ctx,
    input logic [SRQ_W-1:0] srq,
    input logic ctx_we,
    input logic [CTX_W-1:0] ctx_next,
    input logic srq_we,
    input logic [SRQ_W-1:0] srq_next,
    input logic bind_free,
    input logic srq_bind,
    input logic [`BSR_RX_KIND_W-1:0] job_kind,
    input logic [`BSR_IDX_W-1:0] job_cq_wqe_idx,
    input logic stat_dup,
    input logic stat_oos
);

  localparam int PSN_W = `BSR_PSN_W;
  localparam int IDX_W = `BSR_IDX_W;
  localparam logic [2:0] EV_ITEM = 3'd0;
  localparam logic [2:0] EV_ARRIVE = 3'd1;
  localparam logic [2:0] EV_SRQ_DB = 3'd2;
  localparam logic [2:0] EV_REFILL = 3'd4;
  localparam logic [2:0] JOB_NULL = 3'd0;
  localparam logic [2:0] JOB_RANGE = 3'd6;
  localparam logic [PSN_W:0] HALF = 1 << (PSN_W - 1);
  localparam logic [PSN_W:0] WRAP = 1 << PSN_W;

  logic [PSN_W-1:0] psn;
  logic [PSN_W-1:0] epsn;
  logic [PSN_W-1:0] epsn_next;
  logic [PSN_W:0] back;
  logic [PSN_W:0] ahead;
  logic checked;
  logic is_new;
  logic is_dup;
  logic is_oos;
  logic [IDX_W-1:0] rq_cons;
  logic [IDX_W-1:0] rq_cons_next;
  logic [IDX_W-1:0] srq_cons;
  logic [IDX_W-1:0] srq_cons_next;
  logic table_write;

  // reference PSN rule and queue indexes
  always_comb begin
    psn = ev_item[`BSR_PH_PSN];
    epsn = ctx[`BSR_RXC_EPSN+:PSN_W];
    epsn_next = ctx_next[`BSR_RXC_EPSN+:PSN_W];
    checked = ev_valid && ev_kind == EV_ITEM && ev_item[`BSR_CI_NET] &&
        !(ev_replay && !(park_hit && ev_park_tag == park_hit_tag && !park_hit_waiting)) &&
        !(park_hit && !ev_replay) && ev_item[`BSR_CI_STATE] != `BSR_QPS_ERR && !fence;
    back = ({1'b0, epsn} + WRAP - {1'b0, psn}) & (WRAP - 1);
    ahead = ({1'b0, psn} + WRAP - {1'b0, epsn}) & (WRAP - 1);
    is_new = psn == epsn;
    is_dup = back != 0 && back <= HALF;
    is_oos = ahead != 0 && ahead < HALF;
    rq_cons = ctx[`BSR_RXC_CONS+:IDX_W];
    rq_cons_next = ctx_next[`BSR_RXC_CONS+:IDX_W];
    srq_cons = srq[`BSR_RXQ_CONS+:IDX_W];
    srq_cons_next = srq_next[`BSR_RXQ_CONS+:IDX_W];
    table_write = ev_kind != EV_ITEM && ev_kind != EV_ARRIVE && ev_kind != EV_SRQ_DB &&
        ev_kind != EV_REFILL;
  end

  a_psn_one_class :
  assert property (@(posedge clk) disable iff (rst) checked |-> is_new + is_dup + is_oos == 1)
  else $error("resp_rx: PSN %0h against expected %0h not in exactly one class", psn, epsn);

  a_psn_class :
  assert property (@(posedge clk) disable iff (rst)
    checked |-> stat_dup == is_dup && stat_oos == is_oos)
  else $error("resp_rx: PSN %0h against expected %0h classified wrongly", psn, epsn);

  a_psn_unchecked :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && !checked |-> !stat_dup && !stat_oos)
  else $error("resp_rx: PSN counted for an item that skips the check");

  a_psn_old_holds :
  assert property (@(posedge clk) disable iff (rst)
    checked && !is_new |-> (!ctx_we || epsn_next == epsn) && !bind_free && !srq_bind &&
      (!is_oos || job_kind == JOB_NULL))
  else $error("resp_rx: duplicate or out-of-sequence PSN %0h acted on", psn);

  a_epsn_moves_on_new :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && ctx_we && epsn_next != epsn |-> checked && is_new)
  else $error("resp_rx: expected PSN moved by PSN %0h", psn);

  a_rq_bind :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && bind_free |-> checked && is_new && !ctx[`BSR_RXC_USESRQ] &&
      rq_cons != ctx[`BSR_RXC_PROD+:IDX_W] && ctx_we && rq_cons_next == rq_cons + 1'b1 &&
      job_cq_wqe_idx == rq_cons && !srq_bind)
  else $error("resp_rx: receive queue bind of index %0h wrong", rq_cons);

  a_srq_bind :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && srq_bind |-> checked && is_new && ctx[`BSR_RXC_USESRQ] && srq[`BSR_RXQ_VALID] &&
      srq_cons != srq[`BSR_RXQ_PROD+:IDX_W] && srq_we && srq_cons_next == srq_cons + 1'b1 &&
      job_cq_wqe_idx == srq_cons)
  else $error("resp_rx: SRQ bind of index %0h wrong", srq_cons);

  a_rq_cons_moves :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && ctx_we && rq_cons_next != rq_cons |-> bind_free || job_kind == JOB_RANGE)
  else $error("resp_rx: receive queue consumer moved without a bind or flush");

  a_srq_cons_moves :
  assert property (@(posedge clk) disable iff (rst)
    ev_valid && srq_we && srq_cons_next != srq_cons |-> srq_bind || table_write)
  else $error("resp_rx: SRQ consumer moved without a bind or table write");

endmodule

bind bsr_resp_rx bsr_resp_rx_exec_twin #(
    .CTX_W(CTX_W),
    .SRQ_W(SRQ_W),
    .PARK_TAG_W(PARK_TAG_W)
) u_bsr_resp_rx_exec_twin (
    .clk(clk),
    .rst(rst),
    .ev_valid(u_exec.ev_valid),
    .ev_kind(u_exec.ev_kind),
    .ev_item(u_exec.ev_item),
    .ev_replay(u_exec.ev_replay),
    .ev_park_tag(u_exec.ev_park_tag),
    .fence(u_exec.fence),
    .park_hit(u_exec.park_hit),
    .park_hit_tag(u_exec.park_hit_tag),
    .park_hit_waiting(u_exec.park_hit_waiting),
    .ctx(u_exec.ctx),
    .srq(u_exec.srq),
    .ctx_we(u_exec.ctx_we),
    .ctx_next(u_exec.ctx_next),
    .srq_we(u_exec.srq_we),
    .srq_next(u_exec.srq_next),
    .bind_free(u_exec.bind_free),
    .srq_bind(u_exec.item_srq_bind),
    .job_kind(u_exec.job_kind),
    .job_cq_wqe_idx(u_exec.job_cq_wqe_idx),
    .stat_dup(u_exec.stat_dup),
    .stat_oos(u_exec.stat_oos)
);

module bsr_qpc_park_twin #(
    parameter int WAITS = 32,
    parameter int WAIT_W = 5,
    parameter int CNT_W  = 9
) (
    input logic clk,
    input logic rst,
    input logic [CNT_W-1:0] count[WAITS],
    input logic staged_valid,
    input logic [WAIT_W-1:0] staged_entry,
    input logic [WAITS-1:0] list_empty,
    input logic net_append,
    input logic [WAIT_W-1:0] net_append_entry,
    input logic [`BSR_CI_W-1:0] net_append_item,
    input logic local_append,
    input logic [WAIT_W-1:0] local_append_entry,
    input logic [`BSR_CI_W-1:0] local_append_item,
    input logic net_room,
    input logic local_room,
    input logic replay_valid,
    input logic replay_ready,
    input logic [`BSR_CI_W-1:0] replay_item,
    input logic [WAIT_W-1:0] replay_entry
);

  // items of each entry in arrival order, net ahead of local in one cycle
  logic [`BSR_CI_W-1:0] held_q[WAITS][$];
  logic take;
  logic take_held;
  logic take_first;
  logic lost;

  assign take = replay_valid && replay_ready;

  // each list and the staged item hold exactly the items not yet replayed
  always_comb begin
    lost = 1'b0;
    for (int e = 0; e < WAITS; e++) begin
      if (held_q[e].size() != int'(count[e]) + int'(staged_valid && staged_entry == e)) lost = 1'b1;
      if (list_empty[e] != (count[e] == 0)) lost = 1'b1;
    end
  end

  always_comb begin
    take_held = held_q[replay_entry].size() != 0;
    take_first = take_held && held_q[replay_entry][0] == replay_item;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < WAITS; e++) held_q[e].delete();
    end else begin
      if (take && take_held) void'(held_q[replay_entry].pop_front());
      if (net_append) held_q[net_append_entry].push_back(net_append_item);
      if (local_append) held_q[local_append_entry].push_back(local_append_item);
    end
  end

  a_append_room :
  assert property (@(posedge clk) disable iff (rst)
    (!net_append || net_room) && (!local_append || local_room))
  else $error("qpc_park: append without room");

  a_replay_once :
  assert property (@(posedge clk) disable iff (rst) take |-> take_held)
  else $error("qpc_park: entry %0d replayed an item it does not hold", replay_entry);

  a_replay_order :
  assert property (@(posedge clk) disable iff (rst) take |-> take_first)
  else $error("qpc_park: entry %0d replayed out of arrival order", replay_entry);

  a_nothing_lost :
  assert property (@(posedge clk) disable iff (rst) !lost)
  else $error("qpc_park: list counts differ from the items appended and not replayed");

endmodule

bind bsr_qpc_park bsr_qpc_park_twin #(
    .WAITS (WAITS),
    .WAIT_W(WAIT_W),
    .CNT_W (CNT_W)
) u_bsr_qpc_park_twin (
    .clk(clk),
    .rst(rst),
    .count(count_reg),
    .staged_valid(staged_valid_reg),
    .staged_entry(staged_entry_reg),
    .list_empty(list_empty),
    .net_append(net_append),
    .net_append_entry(net_append_entry),
    .net_append_item(net_append_item),
    .local_append(local_append),
    .local_append_entry(local_append_entry),
    .local_append_item(local_append_item),
    .net_room(net_room),
    .local_room(local_room),
    .replay_valid(replay_valid),
    .replay_ready(replay_ready),
    .replay_item(replay_item),
    .replay_entry(replay_entry)
);

module bsr_qpc_victim_twin #(
    parameter int WAITS = 32,
    parameter int WAIT_W = 5,
    parameter int SLOTS = 1024,
    parameter int SLOT_BITS = 10,
    parameter int SET_W = 7,
    parameter int WAY_W = 3,
    parameter int PHASE_W = `BSR_QPC_PHASE_W
) (
    input logic clk,
    input logic rst,
    input logic [WAITS-1:0] entry_valid,
    input logic [WAITS*PHASE_W-1:0] entry_phase,
    input logic [WAITS*SLOT_BITS-1:0] entry_slot,
    input logic [WAITS-1:0] entry_idle,
    input logic [SLOTS-1:0] pinned,
    input logic net_pin,
    input logic [SLOT_BITS-1:0] net_pin_slot,
    input logic local_pin,
    input logic [SLOT_BITS-1:0] local_pin_slot,
    input logic local_alloc_valid,
    input logic open_alloc_valid,
    input logic [SLOT_BITS-1:0] local_alloc_slot,
    input logic [SLOT_BITS-1:0] open_alloc_slot,
    input logic install_busy,
    input logic row_free,
    input logic commit,
    input logic [WAIT_W-1:0] commit_entry,
    input logic [SLOT_BITS-1:0] commit_slot,
    input logic commit_gather,
    input logic [SET_W-1:0] commit_set,
    input logic [WAY_W-1:0] commit_way
);

  localparam logic [PHASE_W-1:0] PHASE_VICTIM = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_EVICT = 3'd1;

  logic held_elsewhere;
  logic pin_now;
  logic [PHASE_W-1:0] phase;

  always_comb begin
    held_elsewhere = (local_alloc_valid && local_alloc_slot == commit_slot) ||
        (open_alloc_valid && open_alloc_slot == commit_slot);
    for (int e = 0; e < WAITS; e++) begin
      if (entry_valid[e] && entry_phase[e*PHASE_W+:PHASE_W] != PHASE_VICTIM &&
          entry_slot[e*SLOT_BITS+:SLOT_BITS] == commit_slot && e != commit_entry) begin
        held_elsewhere = 1'b1;
      end
    end
    pin_now = pinned[commit_slot] || (net_pin && net_pin_slot == commit_slot) ||
        (local_pin && local_pin_slot == commit_slot);
    phase = entry_phase[commit_entry*PHASE_W+:PHASE_W];
  end

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (rst) commit |-> !pin_now)
  else $error("qpc_victim: pinned slot %0d chosen as a victim", commit_slot);

  a_victim_unowned :
  assert property (@(posedge clk) disable iff (rst)
    commit |-> !held_elsewhere && !install_busy && (!commit_gather || row_free))
  else $error("qpc_victim: slot %0d committed while another owner holds it", commit_slot);

  a_victim_wanted :
  assert property (@(posedge clk) disable iff (rst)
    commit |-> entry_valid[commit_entry] && commit_slot == {commit_set, commit_way} &&
      (phase == PHASE_VICTIM || (phase == PHASE_EVICT && entry_idle[commit_entry])))
  else $error("qpc_victim: entry %0d committed a slot it no longer wants", commit_entry);

endmodule

bind bsr_qpc_victim bsr_qpc_victim_twin #(
    .WAITS(WAITS),
    .WAIT_W(WAIT_W),
    .SLOTS(SLOTS),
    .SLOT_BITS(SLOT_BITS),
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .PHASE_W(PHASE_W)
) u_bsr_qpc_victim_twin (
    .clk(clk),
    .rst(rst),
    .entry_valid(entry_valid),
    .entry_phase(entry_phase),
    .entry_slot(entry_slot),
    .entry_idle(entry_idle),
    .pinned(pinned),
    .net_pin(net_pin),
    .net_pin_slot(net_pin_slot),
    .local_pin(local_pin),
    .local_pin_slot(local_pin_slot),
    .local_alloc_valid(local_alloc_valid),
    .open_alloc_valid(open_alloc_valid),
    .local_alloc_slot(local_alloc_slot),
    .open_alloc_slot(open_alloc_slot),
    .install_busy(install_busy),
    .row_free(row_free),
    .commit(commit),
    .commit_entry(commit_entry),
    .commit_slot(commit_slot),
    .commit_gather(commit_gather),
    .commit_set(commit_set),
    .commit_way(commit_way)
);

module bsr_resp_rd_atomic_twin #(
    parameter int NUM_ATOMIC = 8,
    parameter int AT_W = 3
) (
    input logic clk,
    input logic rst,
    input logic [2:0] state[NUM_ATOMIC],
    input logic [`BSR_ADDR_W-1:3] addr[NUM_ATOMIC],
    input logic alloc,
    input logic [AT_W-1:0] alloc_entry,
    input logic load,
    input logic [AT_W-1:0] load_entry,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [7:0] m_rd_req_tag,
    input logic s_rd_valid,
    input logic [7:0] s_rd_tag,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    input logic [7:0] m_wr_req_tag,
    input logic [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input logic [`BSR_WSEQ_W-1:0] s_wr_done_seq
);

  localparam logic [2:0] A_FREE = 3'd0;
  localparam logic [2:0] A_READ = 3'd1;
  localparam logic [2:0] A_VALUE = 3'd3;
  localparam logic [2:0] A_LOAD = 3'd7;

  logic atomic_read;
  logic atomic_data;
  logic value_write;
  logic [AT_W-1:0] read_entry;
  logic [AT_W-1:0] write_entry;
  logic [AT_W-1:0] data_entry;
  logic overlap;
  int reads_reg[NUM_ATOMIC];
  int writes_reg[NUM_ATOMIC];
  logic [NUM_ATOMIC-1:0] answered_reg;
  logic [NUM_ATOMIC-1:0] loaded_reg;
  logic [`BSR_WSEQ_W-1:0] last_seq_reg[NUM_ATOMIC];
  logic [`BSR_WSEQ_W-1:0] last_gap[NUM_ATOMIC];
  logic [NUM_ATOMIC-1:0] write_done_reg;
  logic atomic_write;

  always_comb begin
    atomic_read  = m_rd_req_valid && m_rd_req_ready && m_rd_req_tag[`BSR_RRD_TAG_ATOMIC];
    atomic_data  = s_rd_valid && s_rd_tag[`BSR_RRD_TAG_ATOMIC];
    value_write  = m_wr_req_valid && m_wr_req_ready && m_wr_req_tag[7] && m_wr_req_len == 8;
    atomic_write = m_wr_req_valid && m_wr_req_ready && m_wr_req_tag[7];
    read_entry   = m_rd_req_tag[AT_W-1:0];
    write_entry  = m_wr_req_tag[AT_W-1:0];
    data_entry   = s_rd_tag[AT_W-1:0];
    for (int e = 0; e < NUM_ATOMIC; e++) last_gap[e] = s_wr_done_seq - last_seq_reg[e];
    overlap = 1'b0;
    for (int i = 0; i < NUM_ATOMIC; i++) begin
      for (int j = i + 1; j < NUM_ATOMIC; j++) begin
        if (state[i] != A_FREE && state[j] != A_FREE && addr[i] == addr[j]) overlap = 1'b1;
      end
    end
  end

  // reads, value writes and read data of each entry since it was taken
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < NUM_ATOMIC; e++) begin
        reads_reg[e] <= 0;
        writes_reg[e] <= 0;
      end
      answered_reg <= '0;
    end else begin
      for (int e = 0; e < NUM_ATOMIC; e++) begin
        // An entry that passes its address to a waiting Atomic starts a new execution.
        if (alloc && alloc_entry == e || load && load_entry == e) begin
          reads_reg[e] <= 0;
          writes_reg[e] <= 0;
          answered_reg[e] <= 1'b0;
        end else begin
          if (atomic_read && read_entry == e) reads_reg[e] <= reads_reg[e] + 1;
          if (value_write && write_entry == e) writes_reg[e] <= writes_reg[e] + 1;
          if (atomic_data && data_entry == e) answered_reg[e] <= 1'b1;
        end
      end
    end
  end

  // response of each entry's last write, and whether its Atomic came from a waiting list
  always_ff @(posedge clk) begin
    if (rst) begin
      loaded_reg <= '0;
      write_done_reg <= '1;
    end else begin
      for (int e = 0; e < NUM_ATOMIC; e++) begin
        if (alloc && alloc_entry == e) loaded_reg[e] <= 1'b0;
        if (load && load_entry == e) loaded_reg[e] <= 1'b1;
        if (atomic_write && write_entry == e) begin
          last_seq_reg[e]   <= s_wr_next_seq;
          write_done_reg[e] <= 1'b0;
        end else if (last_gap[e] != 0 && !last_gap[e][`BSR_WSEQ_W-1]) begin
          write_done_reg[e] <= 1'b1;
        end
      end
    end
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) !overlap)
  else $error("resp_rd_atomic: two atomics in flight on one address");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc |-> state[alloc_entry] == A_FREE)
  else $error("resp_rd_atomic: atomic entry %0d taken while in use", alloc_entry);

  a_load_waiting :
  assert property (@(posedge clk) disable iff (rst) load |-> state[load_entry] == A_LOAD)
  else $error("resp_rd_atomic: atomic entry %0d loaded while not waiting", load_entry);

  a_read_once :
  assert property (@(posedge clk) disable iff (rst)
    atomic_read |-> state[read_entry] == A_READ && reads_reg[read_entry] == 0)
  else $error("resp_rd_atomic: atomic entry %0d read twice", read_entry);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst)
    atomic_read && loaded_reg[read_entry] |-> write_done_reg[read_entry])
  else $error("resp_rd_atomic: waiting Atomic of entry %0d read before the last write's response",
              read_entry);

  a_write_once :
  assert property (@(posedge clk) disable iff (rst)
    value_write |-> state[write_entry] == A_VALUE && writes_reg[write_entry] == 0 &&
      answered_reg[write_entry])
  else $error("resp_rd_atomic: atomic entry %0d written twice or before its data", write_entry);

endmodule

bind bsr_resp_rd_atomic bsr_resp_rd_atomic_twin #(
    .NUM_ATOMIC(NUM_ATOMIC),
    .AT_W(AT_W)
) u_bsr_resp_rd_atomic_twin (
    .clk(clk),
    .rst(rst),
    .state(state_reg),
    .addr(addr_reg),
    .alloc(ax_alloc),
    .alloc_entry(free_entry),
    .load(load_pend_reg),
    .load_entry(load_entry_reg),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_tag(m_rd_req_tag),
    .s_rd_valid(s_rd_valid),
    .s_rd_tag(s_rd_tag),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_len(m_wr_req_len),
    .m_wr_req_tag(m_wr_req_tag),
    .s_wr_next_seq(s_wr_next_seq),
    .s_wr_done_seq(s_wr_done_seq)
);

module bsr_req_comp_order_twin #(
    parameter int NUM_REC = 8192,
    parameter int REC_AW = 13
) (
    input logic clk,
    input logic rst,
    input logic append,
    input logic [`BSR_QPN_W-1:0] append_qpn,
    input logic [REC_AW-1:0] append_rec,
    input logic [`BSR_IDX_W-1:0] append_idx,
    input logic free,
    input logic [`BSR_QPN_W-1:0] free_qpn,
    input logic [REC_AW-1:0] free_rec,
    input logic complete,
    input logic [`BSR_IDX_W-1:0] complete_idx
);

  // records of each QP in posting order, and the SQ index of each record
  int unsigned order_q[int unsigned][$];
  logic [NUM_REC-1:0] owned_reg;
  logic [`BSR_IDX_W-1:0] index_reg[NUM_REC];
  logic free_first;
  logic [`BSR_IDX_W-1:0] free_idx;

  always_comb begin
    free_first = order_q.exists(free_qpn) && order_q[free_qpn].size() != 0 &&
        order_q[free_qpn][0] == free_rec;
    free_idx = index_reg[free_rec];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      order_q.delete();
      owned_reg <= '0;
    end else begin
      if (free && free_first) begin
        void'(order_q[free_qpn].pop_front());
        owned_reg[free_rec] <= 1'b0;
      end
      if (append) begin
        order_q[append_qpn].push_back(append_rec);
        owned_reg[append_rec] <= 1'b1;
        index_reg[append_rec] <= append_idx;
      end
    end
  end

  a_record_unowned :
  assert property (@(posedge clk) disable iff (rst) append |-> !owned_reg[append_rec])
  else $error("req_comp: record %0d handed to a new WQE while in use", append_rec);

  a_free_in_order :
  assert property (@(posedge clk) disable iff (rst) free |-> free_first && owned_reg[free_rec])
  else $error("req_comp: record %0d of QP %h freed out of posting order or twice", free_rec, free_qpn);

  a_complete_freed :
  assert property (@(posedge clk) disable iff (rst) complete |-> free && complete_idx == free_idx)
  else $error("req_comp: completion of SQ index %h does not match the record freed with it",
              complete_idx);

endmodule

bind bsr_req_comp bsr_req_comp_order_twin #(
    .NUM_REC(NUM_REC),
    .REC_AW(REC_AW)
) u_bsr_req_comp_order_twin (
    .clk(clk),
    .rst(rst),
    .append(take_ap),
    .append_qpn(s_ap_data[`BSR_AP_QPN]),
    .append_rec(alloc_rec),
    .append_idx(s_ap_data[`BSR_AP_SQ_IDX]),
    .free(s3_go && free_en),
    .free_qpn(s3_qpn_reg),
    .free_rec(s3_free_rec_reg),
    .complete(s3_go && cqe_valid),
    .complete_idx(s3_rec_word[`BSR_AP_SQ_IDX])
);

module bsr_resp_rx_srq_twin #(
    parameter int NUM_SRQ = 1024,
    parameter int SRQ_W = 150
) (
    input logic clk,
    input logic rst,
    input logic s2_valid,
    input logic [`BSR_SRQN_W-1:0] s2_srqn,
    input logic [SRQ_W-1:0] ev_srq,
    input logic srq_write,
    input logic [SRQ_W-1:0] srq_next
);

  // Shadow the SRQ table. Its words survive a reset, as the RAM's do.
  logic [SRQ_W-1:0] shadow[NUM_SRQ];
  logic [NUM_SRQ-1:0] known = '0;

  always_ff @(posedge clk) begin
    if (srq_write) begin
      shadow[s2_srqn] <= srq_next;
      known[s2_srqn] <= 1'b1;
    end
  end

  a_srq_word :
  assert property (@(posedge clk) disable iff (rst)
    s2_valid && s2_srqn < NUM_SRQ && known[s2_srqn] |-> ev_srq == shadow[s2_srqn])
  else $error("resp_rx: SRQ %0d word seen by the execute stage differs from the table", s2_srqn);

endmodule

bind bsr_resp_rx_pipe bsr_resp_rx_srq_twin #(
    .NUM_SRQ(NUM_SRQ),
    .SRQ_W(SRQ_W)
) u_bsr_resp_rx_srq_twin (
    .clk(clk),
    .rst(rst),
    .s2_valid(s2_valid_reg),
    .s2_srqn(s2_srqn_reg),
    .ev_srq(ev_srq),
    .srq_write(s2_valid_reg && srq_we),
    .srq_next(srq_next)
);
