// Context cache lookup lanes

`include "bsr_defs.vh"

module bsr_qpc_lanes #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter QPN_W = 16,
    parameter PARK = 256,
    parameter XRESERVE = 4,
    parameter SRC_DEPTH = 5,
    parameter LOCALS = 5,
    parameter OWNERS = `BSR_QPC_OWNERS,
    parameter OWNER_W = `BSR_QPC_OWNER_W,
    parameter PHASE_W = `BSR_QPC_PHASE_W,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOTS = SETS * WAYS,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter ALLOCS = `BSR_QPC_ALLOCS
) (
    input wire clk,
    input wire rst,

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
    input wire wb_done_valid,
    input wire wb_done_err,

    // receive-WQE waits
    input wire s_xwait_open_valid,
    output wire s_xwait_open_ready,
    input wire [`BSR_QPN_W-1:0] s_xwait_open_qpn,
    input wire [`BSR_SLOT_W-1:0] s_xwait_open_slot,
    input wire s_xwait_close_valid,
    input wire [`BSR_QPN_W-1:0] s_xwait_close_qpn,

    // owner queues and handle release
    input wire [OWNERS-1:0] room_one,
    input wire [OWNERS-1:0] room_two,
    input wire [OWNERS-1:0] room_three,
    input wire [OWNERS-1:0] room_raw,
    output wire [3*OWNERS-1:0] replay_reserved,
    input wire rel_room_one,
    input wire rel_room_two,
    input wire back_room,
    output wire net_push,
    output wire local_push,
    output wire [`BSR_CI_W-1:0] net_push_item,
    output wire [`BSR_CI_W-1:0] local_push_item,
    output wire [OWNER_W-1:0] net_push_owner,
    output wire [OWNER_W-1:0] local_push_owner,
    output wire net_rel,
    output wire local_rel,
    output wire [`BSR_HANDLE_W-1:0] net_rel_handle,
    output wire [`BSR_HANDLE_W-1:0] local_rel_handle,
    output wire local_back,
    output wire [`BSR_QPN_W-1:0] local_back_qpn,

    // pins
    output wire net_pin,
    output wire [SLOT_BITS-1:0] net_pin_slot,
    output wire local_pin,
    output wire [SLOT_BITS-1:0] local_pin_slot,

    // tag store
    output wire [SLOTS-1:0] tag_valid,
    output wire [SLOTS*TAG_W-1:0] tag_value,
    output wire [SLOTS*`BSR_QPS_W-1:0] tag_state,
    output wire [SETS*(WAYS-1)-1:0] plru,
    output wire [SLOT_BITS-1:0] sw_slot,

    // engines
    input wire victim_commit,
    input wire [WAIT_W-1:0] victim_entry,
    input wire [SLOT_BITS-1:0] victim_slot,
    input wire victim_gather,
    input wire [SET_W-1:0] victim_set,
    input wire [WAY_W-1:0] victim_way,
    input wire fetch_valid,
    input wire [WAIT_W-1:0] fetch_entry,
    input wire fetch_force_err,
    input wire filled_valid,
    input wire [WAIT_W-1:0] filled_entry,
    input wire filled_err,
    input wire gathered_valid,
    input wire [WAIT_W-1:0] gathered_entry,
    input wire install_busy,
    input wire install_valid,
    input wire [WAIT_W-1:0] install_entry,
    input wire [SET_W-1:0] install_set,
    input wire [WAY_W-1:0] install_way,
    input wire [TAG_W-1:0] install_tag,
    input wire [`BSR_QPS_W-1:0] install_state,

    // entry table
    output wire [WAITS-1:0] entry_valid,
    output wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    output wire [WAITS*PHASE_W-1:0] entry_phase,
    output wire [WAITS*SLOT_BITS-1:0] entry_slot,
    output wire [WAITS-1:0] entry_gather,
    output wire [WAITS-1:0] entry_fill_err,
    output wire [WAITS-1:0] entry_discard,
    output wire [WAITS-1:0] entry_idle,
    output wire [SLOT_BITS-1:0] open_slot,
    output wire [ALLOCS-1:0] alloc_valid,

    output wire wait_free,
    output wire stat_miss,
    output wire stat_refused,
    output wire stat_drop
);

  localparam LOCAL_SRCS = LOCALS + 1;
  localparam QPS_W = `BSR_QPS_W;
  localparam SRC_ID_W = `BSR_QPC_SRC_ID_W;
  localparam [`BSR_LK_W-1:0] KIND_CMD = 4'hF;

  // tag writes
  wire tw_valid;
  wire [SET_W-1:0] tw_set;
  wire [WAY_W-1:0] tw_way;
  wire tw_tag_valid;
  wire [TAG_W-1:0] tw_tag;
  wire [QPS_W-1:0] tw_state;
  wire sw_valid;
  wire [QPS_W-1:0] sw_state;

  // lanes
  wire unused_net_replay_ready;
  wire [SRC_ID_W-1:0] unused_net_src;
  wire unused_net_replay;
  wire [WAIT_W-1:0] unused_net_entry;
  wire [WAY_W-1:0] unused_net_way;
  wire unused_local_qpn_high;
  wire net_s3_valid;
  wire [`BSR_CI_W-1:0] net_s3_item;
  wire net_s3_current;
  wire [OWNER_W-1:0] net_s3_owner;
  wire net_s3_qpn_high;
  wire [WAYS-1:0] net_s3_hit;
  wire [WAYS*QPS_W-1:0] net_s3_state;
  wire [WAITS-1:0] net_s3_match;
  wire net_done;
  wire net_commit;
  wire net_refuse;
  wire local_s3_valid;
  wire [`BSR_CI_W-1:0] local_s3_item;
  wire [SRC_ID_W-1:0] local_s3_src;
  wire local_s3_current;
  wire local_s3_replay;
  wire [WAIT_W-1:0] local_s3_entry;
  wire [WAY_W-1:0] local_s3_way;
  wire [OWNER_W-1:0] local_s3_owner;
  wire [WAYS-1:0] local_s3_hit;
  wire [WAYS*QPS_W-1:0] local_s3_state;
  wire [WAITS-1:0] local_s3_match;
  wire local_done;
  wire [LOCAL_SRCS-1:0] local_commit;

  // decided items of each local source, for sources that track them
  assign s_local_commit = local_commit[LOCALS-1:0];
  wire [LOCAL_SRCS-1:0] local_refuse;
  wire [LOCAL_SRCS-1:0] local_owner_wait;
  wire [(1<<OWNER_W)-1:0] owner_room = {{((1 << OWNER_W) - OWNERS) {1'b0}}, room_two};
  wire [(1<<OWNER_W)-1:0] owner_room_three = {{((1 << OWNER_W) - OWNERS) {1'b0}}, room_three};
  wire [3*(1<<OWNER_W)-1:0] local_reserved;
  wire [3*(1<<OWNER_W)-1:0] unused_net_reserved;
  wire unused_reserved = &{1'b0, local_reserved[3*(1<<OWNER_W)-1:3*OWNERS], 1'b0};

  assign replay_reserved = local_reserved[3*OWNERS-1:0];
  wire unblock;

  // entries
  wire [WAITS*WAY_W-1:0] entry_way;
  wire [WAITS-1:0] entry_replayable;
  wire [WAITS-1:0] entry_close;
  wire [ALLOCS*WAIT_W-1:0] alloc_entry;
  wire [ALLOCS*`BSR_QPN_W-1:0] alloc_qpn;

  // park buffer
  wire net_room;
  wire local_room;
  wire park_freed;
  wire [WAITS-1:0] list_empty;
  wire pop_valid;
  wire [WAIT_W-1:0] pop_entry;
  wire net_append;
  wire [WAIT_W-1:0] net_append_entry;
  wire local_append;
  wire [WAIT_W-1:0] local_append_entry;
  wire replay_valid;
  wire replay_ready;
  wire [`BSR_CI_W-1:0] replay_item;
  wire [WAIT_W-1:0] replay_entry;
  wire [WAY_W-1:0] replay_way;

  // command completion
  wire wait_done_valid;
  wire wait_done_err;

  // one firmware command at a time
  reg cmd_busy_reg;
  wire [LOCAL_SRCS-1:0] lane_ready;
  wire [`BSR_LI_W-1:0] cmd_item;
  wire cmd_done = wait_done_valid || wb_done_valid;

  assign cmd_item[`BSR_LI_KIND] = KIND_CMD;
  assign cmd_item[`BSR_LI_QPN] = s_cmd_qpn;
  assign cmd_item[`BSR_LI_BODY] = {
    {(`BSR_LI_BODY_W - `BSR_CMD_ARG_W - `BSR_CMD_W) {1'b0}}, s_cmd_arg, s_cmd_op
  };
  assign s_cmd_ready = lane_ready[LOCALS] && !cmd_busy_reg && !rst;
  assign s_local_ready = lane_ready[LOCALS-1:0];
  assign m_cmd_done_valid = cmd_done && !rst;
  assign m_cmd_done_err = wait_done_valid ? wait_done_err : wb_done_err;

  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg <= 1'b0;
    end else if (s_cmd_valid && s_cmd_ready) begin
      cmd_busy_reg <= 1'b1;
    end else if (cmd_done) begin
      cmd_busy_reg <= 1'b0;
    end
  end

  bsr_qpc_tags #(
      .SETS (SETS),
      .WAYS (WAYS),
      .QPN_W(QPN_W)
  ) u_tags (
      .clk(clk),
      .rst(rst),
      .tw_valid(tw_valid),
      .tw_set(tw_set),
      .tw_way(tw_way),
      .tw_tag_valid(tw_tag_valid),
      .tw_tag(tw_tag),
      .tw_state(tw_state),
      .sw_valid(sw_valid),
      .sw_slot(sw_slot),
      .sw_state(sw_state),
      .touch_valid({victim_commit, local_pin, net_pin}),
      .touch_set({victim_set, local_pin_slot[SLOT_BITS-1:WAY_W], net_pin_slot[SLOT_BITS-1:WAY_W]}),
      .touch_way({victim_way, local_pin_slot[WAY_W-1:0], net_pin_slot[WAY_W-1:0]}),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .tag_state(tag_state),
      .plru(plru)
  );

  // the fill install goes ahead of a victim invalidation, which waits for it
  assign tw_valid = install_valid || (victim_commit && victim_gather);
  assign tw_set = install_busy ? install_set : victim_set;
  assign tw_way = install_busy ? install_way : victim_way;
  assign tw_tag_valid = install_busy;
  assign tw_tag = install_tag;
  assign tw_state = install_state;

  bsr_qpc_lookup #(
      .NET(1),
      .SRCS(1),
      .SRC_W(`BSR_ND_W),
      .SRC_DEPTH(SRC_DEPTH),
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W)
  ) u_net (
      .clk(clk),
      .rst(rst),
      .s_valid(s_net_valid),
      .s_ready(s_net_ready),
      .s_data(s_net_data),
      .replay_valid(1'b0),
      .replay_ready(unused_net_replay_ready),
      .replay_item({`BSR_CI_W{1'b0}}),
      .replay_entry({WAIT_W{1'b0}}),
      .replay_way({WAY_W{1'b0}}),
      .src_commit(net_commit),
      .src_refuse(net_refuse),
      .src_owner_wait(1'b0),
      .owner_room({(1 << OWNER_W) {1'b0}}),
      .src_unblock(unblock),
      .replay_room_two({(1 << OWNER_W) {1'b0}}),
      .replay_room_three({(1 << OWNER_W) {1'b0}}),
      .replay_reserved(unused_net_reserved),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .tag_state(tag_state),
      .tw_valid(tw_valid),
      .tw_set(tw_set),
      .tw_way(tw_way),
      .tw_tag_valid(tw_tag_valid),
      .tw_tag(tw_tag),
      .tw_state(tw_state),
      .sw_valid(sw_valid),
      .sw_slot(sw_slot),
      .sw_state(sw_state),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_close(entry_close),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .alloc_qpn(alloc_qpn),
      .s3_valid(net_s3_valid),
      .s3_item(net_s3_item),
      .s3_src(unused_net_src),
      .s3_current(net_s3_current),
      .s3_replay(unused_net_replay),
      .s3_entry(unused_net_entry),
      .s3_way(unused_net_way),
      .s3_owner(net_s3_owner),
      .s3_qpn_high(net_s3_qpn_high),
      .s3_hit(net_s3_hit),
      .s3_state(net_s3_state),
      .s3_match(net_s3_match),
      .s3_done(net_done)
  );

  bsr_qpc_lookup #(
      .NET(0),
      .SRCS(LOCAL_SRCS),
      .SRC_W(`BSR_LI_W),
      .SRC_DEPTH(SRC_DEPTH),
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W)
  ) u_local (
      .clk(clk),
      .rst(rst),
      .s_valid({s_cmd_valid && !cmd_busy_reg, s_local_valid}),
      .s_ready(lane_ready),
      .s_data({cmd_item, s_local_data}),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay_item(replay_item),
      .replay_entry(replay_entry),
      .replay_way(replay_way),
      .src_commit(local_commit),
      .src_refuse(local_refuse),
      .src_owner_wait(local_owner_wait),
      .owner_room(owner_room),
      .src_unblock(unblock),
      .replay_room_two(owner_room),
      .replay_room_three(owner_room_three),
      .replay_reserved(local_reserved),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .tag_state(tag_state),
      .tw_valid(tw_valid),
      .tw_set(tw_set),
      .tw_way(tw_way),
      .tw_tag_valid(tw_tag_valid),
      .tw_tag(tw_tag),
      .tw_state(tw_state),
      .sw_valid(sw_valid),
      .sw_slot(sw_slot),
      .sw_state(sw_state),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_close(entry_close),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .alloc_qpn(alloc_qpn),
      .s3_valid(local_s3_valid),
      .s3_item(local_s3_item),
      .s3_src(local_s3_src),
      .s3_current(local_s3_current),
      .s3_replay(local_s3_replay),
      .s3_entry(local_s3_entry),
      .s3_way(local_s3_way),
      .s3_owner(local_s3_owner),
      .s3_qpn_high(unused_local_qpn_high),
      .s3_hit(local_s3_hit),
      .s3_state(local_s3_state),
      .s3_match(local_s3_match),
      .s3_done(local_done)
  );

  bsr_qpc_wait #(
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .XRESERVE(XRESERVE),
      .LOCAL_SRCS(LOCAL_SRCS)
  ) u_wait (
      .clk(clk),
      .rst(rst),
      .net_valid(net_s3_valid),
      .net_item(net_s3_item),
      .net_current(net_s3_current),
      .net_owner(net_s3_owner),
      .net_qpn_high(net_s3_qpn_high),
      .net_hit(net_s3_hit),
      .net_state(net_s3_state),
      .net_match(net_s3_match),
      .net_done(net_done),
      .net_commit(net_commit),
      .net_refuse(net_refuse),
      .local_valid(local_s3_valid),
      .local_item(local_s3_item),
      .local_src(local_s3_src),
      .local_current(local_s3_current),
      .local_replay(local_s3_replay),
      .local_entry(local_s3_entry),
      .local_way(local_s3_way),
      .local_owner(local_s3_owner),
      .local_hit(local_s3_hit),
      .local_state(local_s3_state),
      .local_match(local_s3_match),
      .local_done(local_done),
      .local_commit(local_commit),
      .local_refuse(local_refuse),
      .local_owner_wait(local_owner_wait),
      .unblock(unblock),
      .wait_free(wait_free),
      .room_one(room_one),
      .room_two(room_two),
      .room_three(room_three),
      .room_raw(room_raw),
      .rel_room_one(rel_room_one),
      .rel_room_two(rel_room_two),
      .back_room(back_room),
      .net_push(net_push),
      .local_push(local_push),
      .net_push_item(net_push_item),
      .local_push_item(local_push_item),
      .net_push_owner(net_push_owner),
      .local_push_owner(local_push_owner),
      .net_rel(net_rel),
      .local_rel(local_rel),
      .local_back(local_back),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .sw_valid(sw_valid),
      .sw_slot(sw_slot),
      .sw_state(sw_state),
      .net_room(net_room),
      .local_room(local_room),
      .park_freed(park_freed),
      .list_empty(list_empty),
      .pop_valid(pop_valid),
      .pop_entry(pop_entry),
      .net_append(net_append),
      .net_append_entry(net_append_entry),
      .local_append(local_append),
      .local_append_entry(local_append_entry),
      .victim_valid(victim_commit),
      .victim_entry(victim_entry),
      .victim_slot(victim_slot),
      .victim_gather(victim_gather),
      .fetch_valid(fetch_valid),
      .fetch_entry(fetch_entry),
      .fetch_force_err(fetch_force_err),
      .filled_valid(filled_valid),
      .filled_entry(filled_entry),
      .filled_err(filled_err),
      .gathered_valid(gathered_valid),
      .gathered_entry(gathered_entry),
      .install_valid(install_valid),
      .install_entry(install_entry),
      .s_xwait_open_valid(s_xwait_open_valid),
      .s_xwait_open_ready(s_xwait_open_ready),
      .s_xwait_open_qpn(s_xwait_open_qpn),
      .s_xwait_open_slot(s_xwait_open_slot[SLOT_BITS-1:0]),
      .s_xwait_close_valid(s_xwait_close_valid),
      .s_xwait_close_qpn(s_xwait_close_qpn),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_phase(entry_phase),
      .entry_slot(entry_slot),
      .entry_way(entry_way),
      .entry_gather(entry_gather),
      .entry_fill_err(entry_fill_err),
      .entry_discard(entry_discard),
      .open_slot(open_slot),
      .entry_idle(entry_idle),
      .entry_replayable(entry_replayable),
      .entry_close(entry_close),
      .alloc_valid(alloc_valid),
      .alloc_entry(alloc_entry),
      .alloc_qpn(alloc_qpn),
      .cmd_done_valid(wait_done_valid),
      .cmd_done_err(wait_done_err),
      .stat_miss(stat_miss),
      .stat_refused(stat_refused),
      .stat_drop(stat_drop)
  );

  bsr_qpc_park #(
      .WAITS(WAITS),
      .WAYS (WAYS),
      .PARK (PARK)
  ) u_park (
      .clk(clk),
      .rst(rst),
      .net_append(net_append),
      .net_append_entry(net_append_entry),
      .net_append_item(net_s3_item),
      .local_append(local_append),
      .local_append_entry(local_append_entry),
      .local_append_item(local_s3_item),
      .net_room(net_room),
      .local_room(local_room),
      .freed(park_freed),
      .entry_replayable(entry_replayable),
      .entry_way(entry_way),
      .list_empty(list_empty),
      .pop_valid(pop_valid),
      .pop_entry(pop_entry),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay_item(replay_item),
      .replay_entry(replay_entry),
      .replay_way(replay_way)
  );

  assign net_rel_handle   = net_s3_item[`BSR_ND_HANDLE];
  assign local_rel_handle = local_s3_item[`BSR_ND_HANDLE];
  assign local_back_qpn   = local_s3_item[`BSR_CI_QPN];

endmodule
