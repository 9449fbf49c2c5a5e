// Context cache

`include "bsr_defs.vh"

module bsr_qpc #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter QPN_W = 16,
    parameter PARK = 256,
    parameter XRESERVE = 4,
    parameter WB_ROWS = 4,
    parameter SRC_DEPTH = 5,
    parameter OUT_DEPTH = 4,
    parameter PIN_W = 8,
    parameter LOCALS = 5,
    parameter RELEASERS = 6,
    parameter OWNER_SLICES = `BSR_QPC_SLICE_PORTS
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_ctx_base,

    // lookup ports
    input wire s_net_valid,
    output wire s_net_ready,
    input wire [`BSR_ND_W-1:0] s_net_data,
    input wire [LOCALS-1:0] s_local_valid,
    output wire [LOCALS-1:0] s_local_ready,
    output wire [LOCALS-1:0] s_local_commit,
    input wire [LOCALS*`BSR_LI_W-1:0] s_local_data,

    // firmware commands
    input wire s_cmd_valid,
    output wire s_cmd_ready,
    input wire [`BSR_CMD_W-1:0] s_cmd_op,
    input wire [`BSR_QPN_W-1:0] s_cmd_qpn,
    input wire [`BSR_CMD_ARG_W-1:0] s_cmd_arg,
    output wire m_cmd_done_valid,
    output wire m_cmd_done_err,

    // receive-WQE waits
    input wire s_xwait_open_valid,
    output wire s_xwait_open_ready,
    input wire [`BSR_QPN_W-1:0] s_xwait_open_qpn,
    input wire [`BSR_SLOT_W-1:0] s_xwait_open_slot,
    input wire s_xwait_close_valid,
    input wire [`BSR_QPN_W-1:0] s_xwait_close_qpn,

    // items to owners
    output wire m_txreq_valid,
    input wire m_txreq_ready,
    output wire [`BSR_CI_W-1:0] m_txreq_data,
    output wire m_rxreq_valid,
    input wire m_rxreq_ready,
    output wire [`BSR_CI_W-1:0] m_rxreq_data,
    output wire m_comp_valid,
    input wire m_comp_ready,
    output wire [`BSR_CI_W-1:0] m_comp_data,
    output wire m_cc_valid,
    input wire m_cc_ready,
    output wire [`BSR_CI_W-1:0] m_cc_data,
    output wire m_cqreq_valid,
    input wire m_cqreq_ready,
    output wire [`BSR_CI_W-1:0] m_cqreq_data,
    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,
    output wire m_back_valid,
    input wire m_back_ready,
    output wire [`BSR_QPN_W-1:0] m_back_qpn,

    // pin releases
    input wire [RELEASERS-1:0] s_pin_valid,
    output wire [RELEASERS-1:0] s_pin_ready,
    input wire [RELEASERS*`BSR_SLOT_W-1:0] s_pin_slot,

    // fill and writeback of owner slices
    output wire m_fill_valid,
    output wire [`BSR_SLOT_W-1:0] m_fill_slot,
    output wire [`BSR_QPN_W-1:0] m_fill_qpn,
    output wire [`BSR_CTX_W-1:0] m_fill_data,
    input wire [OWNER_SLICES-1:0] s_fill_ready,
    output wire m_wb_valid,
    output wire [`BSR_SLOT_W-1:0] m_wb_slot,
    input wire [OWNER_SLICES-1:0] s_wb_ready,
    input wire [`BSR_QPC_SLICE_TX_W-1:0] s_wb_data_tx,
    input wire [`BSR_QPC_SLICE_COMP_W-1:0] s_wb_data_comp,
    input wire [`BSR_QPC_SLICE_RX_W-1:0] s_wb_data_rx,
    input wire [`BSR_QPC_SLICE_RSP_W-1:0] s_wb_data_rsp,
    input wire [`BSR_QPC_SLICE_CC_W-1:0] s_wb_data_cc,

    // host memory
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,
    input wire [`BSR_DMA_TAG_W-1:0] s_wr_err_tag,
    output wire s_wr_err_ready,

    // context error events
    output wire m_event_valid,
    input wire m_event_ready,
    output wire [`BSR_QPN_W-1:0] m_event_qpn,

    output wire stat_miss,
    output wire stat_evict,
    output wire stat_refused,
    output wire m_wait_free,
    output wire stat_drop
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam WAIT_W = $clog2(WAITS);
  localparam TAG_W = QPN_W - SET_W;
  localparam SLOTS = SETS * WAYS;
  localparam SLOT_BITS = SET_W + WAY_W;
  localparam QPS_W = `BSR_QPS_W;
  localparam OWNERS = `BSR_QPC_OWNERS;
  localparam OWNER_W = `BSR_QPC_OWNER_W;
  localparam PHASE_W = `BSR_QPC_PHASE_W;

  // tag store
  wire [SLOTS-1:0] tag_valid;
  wire [SLOTS*TAG_W-1:0] tag_value;
  wire [SLOTS*QPS_W-1:0] tag_state;
  wire [SETS*(WAYS-1)-1:0] plru;
  wire [SLOT_BITS-1:0] sw_slot;

  // entries
  wire [WAITS-1:0] entry_valid;
  wire [WAITS*`BSR_QPN_W-1:0] entry_qpn;
  wire [WAITS*PHASE_W-1:0] entry_phase;
  wire [WAITS*SLOT_BITS-1:0] entry_slot;
  wire [WAITS-1:0] entry_gather;
  wire [WAITS-1:0] entry_fill_err;
  wire [WAITS-1:0] entry_discard;
  wire [WAITS-1:0] entry_idle;
  wire [SLOT_BITS-1:0] open_slot;
  wire [`BSR_QPC_ALLOCS-1:0] alloc_valid;

  // routing
  wire [OWNERS-1:0] room_one;
  wire [OWNERS-1:0] room_two;
  wire [OWNERS-1:0] room_three;
  wire [OWNERS-1:0] room_raw;
  wire [3*OWNERS-1:0] replay_reserved;
  wire rel_room_one;
  wire rel_room_two;
  wire rel_room_three;
  wire rel_room_raw;
  wire back_room_one;
  wire back_room_two;
  wire back_room_three;
  wire back_room_raw;
  wire unused_room = &{
    1'b0, rel_room_three, rel_room_raw, back_room_one, back_room_three, back_room_raw, 1'b0
  };
  wire net_push;
  wire local_push;
  wire [`BSR_CI_W-1:0] net_push_item;
  wire [`BSR_CI_W-1:0] local_push_item;
  wire [OWNER_W-1:0] net_push_owner;
  wire [OWNER_W-1:0] local_push_owner;
  wire net_rel;
  wire local_rel;
  wire net_pin;
  wire [SLOT_BITS-1:0] net_pin_slot;
  wire local_pin;
  wire [SLOT_BITS-1:0] local_pin_slot;
  wire [`BSR_HANDLE_W-1:0] net_rel_handle;
  wire [`BSR_HANDLE_W-1:0] local_rel_handle;
  wire local_back;
  wire [`BSR_QPN_W-1:0] local_back_qpn;

  // engines
  wire [SLOTS-1:0] pinned;
  wire victim_commit;
  wire [WAIT_W-1:0] victim_entry;
  wire [SLOT_BITS-1:0] victim_slot;
  wire victim_gather;
  wire victim_report;
  wire victim_discard;
  wire [`BSR_QPN_W-1:0] victim_old_qpn;
  wire [SET_W-1:0] victim_set;
  wire [WAY_W-1:0] victim_way;
  wire fetch_valid;
  wire [WAIT_W-1:0] fetch_entry;
  wire fetch_force_err;
  wire filled_valid;
  wire [WAIT_W-1:0] filled_entry;
  wire filled_err;
  wire install_busy;
  wire install_valid;
  wire [WAIT_W-1:0] install_entry;
  wire [SET_W-1:0] install_set;
  wire [WAY_W-1:0] install_way;
  wire [TAG_W-1:0] install_tag;
  wire [QPS_W-1:0] install_state;
  wire gathered_valid;
  wire [WAIT_W-1:0] gathered_entry;
  wire row_free;
  wire [WB_ROWS-1:0] row_busy;
  wire [WB_ROWS*`BSR_QPN_W-1:0] row_qpn;
  wire mark_insert;
  wire [`BSR_QPN_W-1:0] mark_qpn;
  wire mark_ready;
  wire wb_done_valid;
  wire wb_done_err;

  // outputs held low during reset
  wire rd_req_valid;
  wire fill_valid;
  wire wb_valid;
  wire wr_req_valid;
  wire event_valid;
  wire rel_valid;
  wire back_valid;
  wire wait_stat_miss;
  wire wait_stat_refused;
  wire wait_stat_drop;


  bsr_qpc_lanes #(
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W),
      .PARK(PARK),
      .XRESERVE(XRESERVE),
      .SRC_DEPTH(SRC_DEPTH),
      .LOCALS(LOCALS),
      .OWNERS(OWNERS),
      .OWNER_W(OWNER_W),
      .PHASE_W(PHASE_W)
  ) u_lanes (
      .clk(clk),
      .rst(rst),
      .s_net_valid(s_net_valid),
      .s_net_ready(s_net_ready),
      .s_net_data(s_net_data),
      .s_local_valid(s_local_valid),
      .s_local_ready(s_local_ready),
      .s_local_commit(s_local_commit),
      .s_local_data(s_local_data),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_op(s_cmd_op),
      .s_cmd_qpn(s_cmd_qpn),
      .s_cmd_arg(s_cmd_arg),
      .m_cmd_done_valid(m_cmd_done_valid),
      .m_cmd_done_err(m_cmd_done_err),
      .wb_done_valid(wb_done_valid),
      .wb_done_err(wb_done_err),
      .s_xwait_open_valid(s_xwait_open_valid),
      .s_xwait_open_ready(s_xwait_open_ready),
      .s_xwait_open_qpn(s_xwait_open_qpn),
      .s_xwait_open_slot(s_xwait_open_slot),
      .s_xwait_close_valid(s_xwait_close_valid),
      .s_xwait_close_qpn(s_xwait_close_qpn),
      .room_one(room_one),
      .room_two(room_two),
      .room_three(room_three),
      .room_raw(room_raw),
      .replay_reserved(replay_reserved),
      .rel_room_one(rel_room_one),
      .rel_room_two(rel_room_two),
      .back_room(back_room_two),
      .net_push(net_push),
      .local_push(local_push),
      .net_push_item(net_push_item),
      .local_push_item(local_push_item),
      .net_push_owner(net_push_owner),
      .local_push_owner(local_push_owner),
      .net_rel(net_rel),
      .local_rel(local_rel),
      .net_rel_handle(net_rel_handle),
      .local_rel_handle(local_rel_handle),
      .local_back(local_back),
      .local_back_qpn(local_back_qpn),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .tag_state(tag_state),
      .plru(plru),
      .sw_slot(sw_slot),
      .victim_commit(victim_commit),
      .victim_entry(victim_entry),
      .victim_slot(victim_slot),
      .victim_gather(victim_gather),
      .victim_set(victim_set),
      .victim_way(victim_way),
      .fetch_valid(fetch_valid),
      .fetch_entry(fetch_entry),
      .fetch_force_err(fetch_force_err),
      .filled_valid(filled_valid),
      .filled_entry(filled_entry),
      .filled_err(filled_err),
      .gathered_valid(gathered_valid),
      .gathered_entry(gathered_entry),
      .install_busy(install_busy),
      .install_valid(install_valid),
      .install_entry(install_entry),
      .install_set(install_set),
      .install_way(install_way),
      .install_tag(install_tag),
      .install_state(install_state),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_phase(entry_phase),
      .entry_slot(entry_slot),
      .entry_gather(entry_gather),
      .entry_fill_err(entry_fill_err),
      .entry_discard(entry_discard),
      .entry_idle(entry_idle),
      .open_slot(open_slot),
      .alloc_valid(alloc_valid),
      .wait_free(m_wait_free),
      .stat_miss(wait_stat_miss),
      .stat_refused(wait_stat_refused),
      .stat_drop(wait_stat_drop)
  );

  bsr_qpc_pins #(
      .SLOTS(SLOTS),
      .SLOT_BITS(SLOT_BITS),
      .PIN_W(PIN_W),
      .RELEASERS(RELEASERS)
  ) u_pins (
      .clk(clk),
      .rst(rst),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_slot(s_pin_slot),
      .pinned(pinned)
  );

  bsr_qpc_victim #(
      .SETS (SETS),
      .WAYS (WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W)
  ) u_victim (
      .clk(clk),
      .rst(rst),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_phase(entry_phase),
      .entry_slot(entry_slot),
      .entry_idle(entry_idle),
      .entry_discard(entry_discard),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .plru(plru),
      .pinned(pinned),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .local_alloc_valid(alloc_valid[1]),
      .open_alloc_valid(alloc_valid[2]),
      .local_alloc_slot(sw_slot),
      .open_alloc_slot(open_slot),
      .install_busy(install_busy),
      .row_free(row_free),
      .commit(victim_commit),
      .commit_entry(victim_entry),
      .commit_slot(victim_slot),
      .commit_gather(victim_gather),
      .commit_report(victim_report),
      .commit_discard(victim_discard),
      .commit_old_qpn(victim_old_qpn),
      .commit_set(victim_set),
      .commit_way(victim_way)
  );

  // register the context base
  // The base reaches two adders, so a copy is kept here to start them from a
  // register instead of an input port.
  reg [`BSR_ADDR_W-1:0] ctx_base_reg;

  always @(posedge clk) begin
    ctx_base_reg <= cfg_ctx_base;
  end

  bsr_qpc_fill #(
      .SETS (SETS),
      .WAYS (WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W),
      .ROWS (WB_ROWS)
  ) u_fill (
      .clk(clk),
      .rst(rst),
      .cfg_ctx_base(ctx_base_reg),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_phase(entry_phase),
      .entry_slot(entry_slot),
      .entry_gather(entry_gather),
      .entry_fill_err(entry_fill_err),
      .row_busy(row_busy),
      .row_qpn(row_qpn),
      .mark_insert(mark_insert),
      .mark_qpn(mark_qpn),
      .mark_ready(mark_ready),
      .m_rd_req_valid(rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_fill_valid(fill_valid),
      .m_fill_slot(m_fill_slot),
      .m_fill_qpn(m_fill_qpn),
      .m_fill_data(m_fill_data),
      .s_fill_ready(s_fill_ready),
      .m_event_valid(event_valid),
      .m_event_ready(m_event_ready),
      .m_event_qpn(m_event_qpn),
      .fetch_valid(fetch_valid),
      .fetch_entry(fetch_entry),
      .fetch_force_err(fetch_force_err),
      .filled_valid(filled_valid),
      .filled_entry(filled_entry),
      .filled_err(filled_err),
      .install_busy(install_busy),
      .install_valid(install_valid),
      .install_entry(install_entry),
      .install_set(install_set),
      .install_way(install_way),
      .install_tag(install_tag),
      .install_state(install_state)
  );

  bsr_qpc_wb #(
      .WAITS(WAITS),
      .SLOTS(SLOTS),
      .ROWS (WB_ROWS)
  ) u_wb (
      .clk(clk),
      .rst(rst),
      .cfg_ctx_base(ctx_base_reg),
      .job_valid(victim_commit && victim_gather),
      .job_entry(victim_entry),
      .job_slot(victim_slot),
      .job_qpn(victim_old_qpn),
      .job_report(victim_report),
      .job_discard(victim_discard),
      .row_free(row_free),
      .row_busy(row_busy),
      .row_qpn(row_qpn),
      .tag_state(tag_state),
      .m_wb_valid(wb_valid),
      .m_wb_slot(m_wb_slot),
      .s_wb_ready(s_wb_ready),
      .s_wb_data_tx(s_wb_data_tx),
      .s_wb_data_comp(s_wb_data_comp),
      .s_wb_data_rx(s_wb_data_rx),
      .s_wb_data_rsp(s_wb_data_rsp),
      .s_wb_data_cc(s_wb_data_cc),
      .gathered_valid(gathered_valid),
      .gathered_entry(gathered_entry),
      .m_wr_req_valid(wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_tag(s_wr_err_tag),
      .s_wr_err_ready(s_wr_err_ready),
      .mark_insert(mark_insert),
      .mark_qpn(mark_qpn),
      .mark_ready(mark_ready),
      .done_valid(wb_done_valid),
      .done_err(wb_done_err)
  );


  // register the event counts
  // The counter pulses leave from registers, so they reach the counters a
  // cycle after the event.
  reg stat_miss_reg;
  reg stat_refused_reg;
  reg stat_drop_reg;
  reg stat_evict_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_miss_reg <= 1'b0;
      stat_refused_reg <= 1'b0;
      stat_drop_reg <= 1'b0;
      stat_evict_reg <= 1'b0;
    end else begin
      stat_miss_reg <= wait_stat_miss;
      stat_refused_reg <= wait_stat_refused;
      stat_drop_reg <= wait_stat_drop;
      stat_evict_reg <= victim_commit && victim_gather;
    end
  end

  assign stat_miss = stat_miss_reg;
  assign stat_refused = stat_refused_reg;
  assign stat_drop = stat_drop_reg;
  assign stat_evict = stat_evict_reg;

  assign m_rd_req_valid = rd_req_valid && !rst;
  assign m_fill_valid = fill_valid && !rst;
  assign m_wb_valid = wb_valid && !rst;
  assign m_wr_req_valid = wr_req_valid && !rst;
  assign m_event_valid = event_valid && !rst;
  assign m_rel_valid = rel_valid && !rst;
  assign m_back_valid = back_valid && !rst;

  // write errors are matched by tag
  wire unused_seq = &{1'b0, s_wr_err_seq};
  wire unused_net_alloc = alloc_valid[0];

  assign m_wr_req_src = 1'b0;
  assign m_wr_req_ring = {`BSR_BUF_AW{1'b0}};
  assign m_wr_req_handle = {`BSR_HANDLE_W{1'b0}};
  assign m_wr_req_release = 1'b0;

  // owner queues in owner order: tx, rx, comp, cc, cq
  wire [OWNERS-1:0] queue_valid;
  wire [OWNERS-1:0] queue_ready = {
    m_cqreq_ready, m_cc_ready, m_comp_ready, m_rxreq_ready, m_txreq_ready
  };
  wire [OWNERS*`BSR_CI_W-1:0] queue_data;

  genvar g;
  generate
    for (g = 0; g < OWNERS; g = g + 1) begin : g_owner
      bsr_qpc_outq #(
          .WIDTH(`BSR_CI_W),
          .DEPTH(OUT_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .push_a(net_push && net_push_owner == g),
          .push_a_data(net_push_item),
          .push_b(local_push && local_push_owner == g),
          .push_b_data(local_push_item),
          .reserved(replay_reserved[g*3+:3]),
          .room_one(room_one[g]),
          .room_two(room_two[g]),
          .room_three(room_three[g]),
          .room_raw(room_raw[g]),
          .m_valid(queue_valid[g]),
          .m_ready(queue_ready[g]),
          .m_data(queue_data[g*`BSR_CI_W+:`BSR_CI_W])
      );
    end
  endgenerate

  assign m_txreq_valid = queue_valid[0] && !rst;
  assign m_txreq_data = queue_data[0*`BSR_CI_W+:`BSR_CI_W];
  assign m_rxreq_valid = queue_valid[1] && !rst;
  assign m_rxreq_data = queue_data[1*`BSR_CI_W+:`BSR_CI_W];
  assign m_comp_valid = queue_valid[2] && !rst;
  assign m_comp_data = queue_data[2*`BSR_CI_W+:`BSR_CI_W];
  assign m_cc_valid = queue_valid[3] && !rst;
  assign m_cc_data = queue_data[3*`BSR_CI_W+:`BSR_CI_W];
  assign m_cqreq_valid = queue_valid[4] && !rst;
  assign m_cqreq_data = queue_data[4*`BSR_CI_W+:`BSR_CI_W];

  // handles of dropped network items
  bsr_qpc_outq #(
      .WIDTH(`BSR_HANDLE_W),
      .DEPTH(OUT_DEPTH)
  ) u_release (
      .clk(clk),
      .rst(rst),
      .push_a(net_rel),
      .push_a_data(net_rel_handle),
      .push_b(local_rel),
      .push_b_data(local_rel_handle),
      .reserved(3'd0),
      .room_one(rel_room_one),
      .room_two(rel_room_two),
      .room_three(rel_room_three),
      .room_raw(rel_room_raw),
      .m_valid(rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_handle)
  );

  // declined GRANTs on their way back to the scheduler
  bsr_qpc_outq #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(OUT_DEPTH)
  ) u_back (
      .clk(clk),
      .rst(rst),
      .push_a(1'b0),
      .push_a_data({`BSR_QPN_W{1'b0}}),
      .push_b(local_back),
      .push_b_data(local_back_qpn),
      .reserved(3'd0),
      .room_one(back_room_one),
      .room_two(back_room_two),
      .room_three(back_room_three),
      .room_raw(back_room_raw),
      .m_valid(back_valid),
      .m_ready(m_back_ready),
      .m_data(m_back_qpn)
  );

endmodule
