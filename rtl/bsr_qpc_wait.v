// Context cache wait entries and lookup decisions

`include "bsr_defs.vh"

module bsr_qpc_wait #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter XRESERVE = 4,
    parameter LOCAL_SRCS = 6,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter SRC_ID_W = 3,
    parameter OWNER_W = 3,
    parameter OWNERS = 5,
    parameter PHASE_W = 3
) (
    input wire clk,
    input wire rst,

    // network lane, stage 3
    input wire net_valid,
    input wire [`BSR_CI_W-1:0] net_item,
    input wire net_current,
    input wire [OWNER_W-1:0] net_owner,
    input wire net_qpn_high,
    input wire [WAYS-1:0] net_hit,
    input wire [WAYS*`BSR_QPS_W-1:0] net_state,
    input wire [WAITS-1:0] net_match,
    output wire wait_free,
    output reg net_done,
    output reg net_commit,
    output reg net_refuse,

    // local lane, stage 3
    input wire local_valid,
    input wire [`BSR_CI_W-1:0] local_item,
    input wire [SRC_ID_W-1:0] local_src,
    input wire local_current,
    input wire local_replay,
    input wire [WAIT_W-1:0] local_entry,
    input wire [WAY_W-1:0] local_way,
    input wire [OWNER_W-1:0] local_owner,
    input wire [WAYS-1:0] local_hit,
    input wire [WAYS*`BSR_QPS_W-1:0] local_state,
    input wire [WAITS-1:0] local_match,
    output reg local_done,
    output reg [LOCAL_SRCS-1:0] local_commit,
    output reg [LOCAL_SRCS-1:0] local_refuse,
    output wire unblock,

    // owner queues and handle release
    input wire [OWNERS-1:0] room_one,
    input wire [OWNERS-1:0] room_two,
    input wire rel_room_one,
    input wire rel_room_two,
    output reg net_push,
    output reg local_push,
    output reg [`BSR_CI_W-1:0] net_push_item,
    output reg [`BSR_CI_W-1:0] local_push_item,
    output reg [OWNER_W-1:0] net_push_owner,
    output reg [OWNER_W-1:0] local_push_owner,
    output reg net_rel,
    output reg local_rel,

    // pins, pLRU and state
    output reg net_pin,
    output reg [SLOT_BITS-1:0] net_pin_slot,
    output reg local_pin,
    output reg [SLOT_BITS-1:0] local_pin_slot,
    output reg sw_valid,
    output reg [SLOT_BITS-1:0] sw_slot,
    output reg [`BSR_QPS_W-1:0] sw_state,

    // park buffer
    input wire net_room,
    input wire local_room,
    input wire park_freed,
    input wire [WAITS-1:0] list_empty,
    input wire pop_valid,
    input wire [WAIT_W-1:0] pop_entry,
    output reg net_append,
    output reg [WAIT_W-1:0] net_append_entry,
    output reg local_append,
    output reg [WAIT_W-1:0] local_append_entry,

    // engines
    input wire victim_valid,
    input wire [WAIT_W-1:0] victim_entry,
    input wire [SLOT_BITS-1:0] victim_slot,
    input wire victim_gather,
    input wire fetch_valid,
    input wire [WAIT_W-1:0] fetch_entry,
    input wire fetch_force_err,
    input wire filled_valid,
    input wire [WAIT_W-1:0] filled_entry,
    input wire filled_err,
    input wire gathered_valid,
    input wire [WAIT_W-1:0] gathered_entry,
    input wire install_valid,
    input wire [WAIT_W-1:0] install_entry,

    // receive-WQE waits
    input wire s_xwait_open_valid,
    output wire s_xwait_open_ready,
    input wire [`BSR_QPN_W-1:0] s_xwait_open_qpn,
    input wire [SLOT_BITS-1:0] s_xwait_open_slot,
    input wire s_xwait_close_valid,
    input wire [`BSR_QPN_W-1:0] s_xwait_close_qpn,

    // entry table
    output wire [WAITS-1:0] entry_valid,
    output wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    output wire [WAITS*PHASE_W-1:0] entry_phase,
    output wire [WAITS*SLOT_BITS-1:0] entry_slot,
    output wire [WAITS*WAY_W-1:0] entry_way,
    output wire [WAITS-1:0] entry_gather,
    output wire [WAITS-1:0] entry_fill_err,
    output wire [WAITS-1:0] entry_discard,
    output wire [SLOT_BITS-1:0] open_slot,
    output wire [WAITS-1:0] entry_idle,
    output wire [WAITS-1:0] entry_replayable,
    output wire [WAITS-1:0] entry_close,
    output reg [2:0] alloc_valid,
    output reg [3*WAIT_W-1:0] alloc_entry,
    output reg [3*`BSR_QPN_W-1:0] alloc_qpn,

    output reg  cmd_done_valid,
    output reg  cmd_done_err,
    output wire stat_miss,
    output wire stat_refused,
    output wire stat_drop
);

  localparam QPS_W = `BSR_QPS_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam CNT_W = WAIT_W + 1;
  localparam INFLIGHT_W = 3;

  localparam [PHASE_W-1:0] PHASE_VICTIM = 3'd0;
  localparam [PHASE_W-1:0] PHASE_EVICT = 3'd1;
  localparam [PHASE_W-1:0] PHASE_FETCH = 3'd2;
  localparam [PHASE_W-1:0] PHASE_READ = 3'd3;
  localparam [PHASE_W-1:0] PHASE_FILLED = 3'd4;
  localparam [PHASE_W-1:0] PHASE_READY = 3'd5;
  localparam [PHASE_W-1:0] PHASE_GONE = 3'd6;

  localparam [OWNER_W-1:0] OWNER_RX = 3'd1;
  localparam [OWNER_W-1:0] OWNER_COMP = 3'd2;
  localparam [OWNER_W-1:0] OWNER_NONE = 3'd7;
  localparam [`BSR_LK_W-1:0] KIND_CMD = 4'hF;
  localparam [CNT_W-1:0] RESERVE = XRESERVE;

  integer e;

  // entry state
  reg [WAITS-1:0] valid_reg;
  reg [WAITS-1:0] valid_next;
  reg [QPN_W-1:0] qpn_reg[0:WAITS-1];
  reg [QPN_W-1:0] qpn_next[0:WAITS-1];
  reg [PHASE_W-1:0] phase_reg[0:WAITS-1];
  reg [PHASE_W-1:0] phase_next[0:WAITS-1];
  reg [SLOT_BITS-1:0] slot_reg[0:WAITS-1];
  reg [SLOT_BITS-1:0] slot_next[0:WAITS-1];
  reg [WAITS-1:0] xwait_reg;
  reg [WAITS-1:0] xwait_next;
  reg [WAITS-1:0] gather_reg;
  reg [WAITS-1:0] gather_next;
  reg [WAITS-1:0] fill_err_reg;
  reg [WAITS-1:0] fill_err_next;
  reg [WAITS-1:0] discard_reg;
  reg [WAITS-1:0] discard_next;
  reg [INFLIGHT_W-1:0] inflight_reg[0:WAITS-1];
  reg [INFLIGHT_W-1:0] inflight_next[0:WAITS-1];
  reg [CNT_W-1:0] free_count_reg;
  reg [CNT_W-1:0] free_count_next;

  // Free entries beyond the receive-WQE reserve
  assign wait_free = free_count_reg > RESERVE + 1;

  // lowest and highest free entries
  reg [WAIT_W-1:0] free_low;
  reg [WAIT_W-1:0] free_high;
  always @(*) begin
    free_low  = {WAIT_W{1'b0}};
    free_high = {WAIT_W{1'b0}};
    for (e = WAITS - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        free_low = e[WAIT_W-1:0];
      end
    end
    for (e = 0; e < WAITS; e = e + 1) begin
      if (!valid_reg[e]) begin
        free_high = e[WAIT_W-1:0];
      end
    end
  end

  function [WAY_W-1:0] encode_way;
    input [WAYS-1:0] onehot;
    integer k;
    begin
      encode_way = {WAY_W{1'b0}};
      for (k = 0; k < WAYS; k = k + 1) begin
        if (onehot[k]) begin
          encode_way = k[WAY_W-1:0];
        end
      end
    end
  endfunction

  function [WAIT_W-1:0] encode_entry;
    input [WAITS-1:0] onehot;
    integer k;
    begin
      encode_entry = {WAIT_W{1'b0}};
      for (k = 0; k < WAITS; k = k + 1) begin
        if (onehot[k]) begin
          encode_entry = k[WAIT_W-1:0];
        end
      end
    end
  endfunction

  function drops_in_state;
    input [QPS_W-1:0] state;
    begin
      drops_in_state = (state == `BSR_QPS_RESET) || (state == `BSR_QPS_INIT) ||
          (state == `BSR_QPS_ERR);
    end
  endfunction

  // network lane fields
  wire [QPN_W-1:0] net_qpn = net_item[`BSR_CI_QPN];
  wire [SET_W-1:0] net_set = net_qpn[SET_W-1:0];
  wire net_hit_any = |net_hit;
  wire [WAY_W-1:0] net_hit_way = encode_way(net_hit);
  wire [QPS_W-1:0] net_way_state = net_state[net_hit_way*QPS_W+:QPS_W];
  wire net_match_any = |net_match;
  wire [WAIT_W-1:0] net_match_entry = encode_entry(net_match);

  // local lane fields
  wire [QPN_W-1:0] local_qpn = local_item[`BSR_CI_QPN];
  wire [SET_W-1:0] local_set = local_qpn[SET_W-1:0];
  wire local_hit_any = |local_hit;
  wire [WAY_W-1:0] local_use_way = local_replay ? local_way : encode_way(local_hit);
  wire [QPS_W-1:0] local_way_state = local_state[local_use_way*QPS_W+:QPS_W];
  wire local_is_cmd = !local_item[`BSR_CI_NET] && (local_item[`BSR_CI_KIND] == KIND_CMD);
  wire [`BSR_CMD_W-1:0] cmd_op = local_item[`BSR_CMD_W-1:0];
  wire [QPS_W-1:0] cmd_arg_state = local_item[`BSR_CMD_W+:QPS_W];
  wire cmd_known = (cmd_op == `BSR_CMD_LOAD) || (cmd_op == `BSR_CMD_INVALIDATE) ||
      (cmd_op == `BSR_CMD_MODIFY && cmd_arg_state <= `BSR_QPS_ERR) || (cmd_op == `BSR_CMD_ERROR);
  wire cmd_sets_state = (cmd_op == `BSR_CMD_MODIFY) || (cmd_op == `BSR_CMD_ERROR);
  wire [QPS_W-1:0] cmd_state = (cmd_op == `BSR_CMD_ERROR) ? `BSR_QPS_ERR : cmd_arg_state;

  // A command that moves the QP into ERR holds S3 for a second cycle. The
  // first cycle writes the state and sends BSR_LK_QPERR to the requester, the
  // second sends BSR_LK_RQ_FLUSH to the responder and completes the command.
  // A move to RESET from a live state drains the QP the same way, so that no
  // record or timer of the old QP outlives it.
  reg err_step_reg;
  reg err_step_next;
  wire cmd_drains = (cmd_state == `BSR_QPS_ERR && local_way_state != `BSR_QPS_ERR) ||
      (cmd_state == `BSR_QPS_RESET && local_way_state != `BSR_QPS_ERR &&
       local_way_state != `BSR_QPS_RESET);
  wire cmd_enters_err = local_is_cmd && cmd_sets_state && (err_step_reg || cmd_drains);

  // The first replay after a failed fill sends the same two items, because the
  // fill installed the QP in ERR without a command.
  reg [WAITS-1:0] fill_flush_reg;
  reg [WAITS-1:0] fill_flush_next;
  reg fill_flush_sent;
  wire fill_flush = local_replay && fill_flush_reg[local_entry];
  wire sends_err = cmd_enters_err || (local_valid && local_current && fill_flush);
  wire err_room = err_step_reg ? room_two[OWNER_RX] : room_two[OWNER_COMP];
  wire [`BSR_LK_W-1:0] err_kind = err_step_reg ? `BSR_LK_RQ_FLUSH : `BSR_LK_QPERR;

  always @(posedge clk) begin
    if (rst) begin
      err_step_reg <= 1'b0;
    end else begin
      err_step_reg <= err_step_next;
    end
  end

  // Read the owner queues' room with an owner code past the last queue reading
  // no room, which is what simulation does with the unknown bit.
  reg net_owner_room;
  reg local_owner_room;
  integer q;
  always @(*) begin
    net_owner_room   = 1'b0;
    local_owner_room = 1'b0;
    for (q = 0; q < OWNERS; q = q + 1) begin
      if (net_owner == q[OWNER_W-1:0]) begin
        net_owner_room = room_one[q];
      end
      if (local_owner == q[OWNER_W-1:0]) begin
        local_owner_room = room_two[q];
      end
    end
  end

  // network lane decision
  reg net_alloc;
  reg net_miss;
  reg net_stat_drop;
  always @(*) begin
    net_done = 1'b0;
    net_commit = 1'b0;
    net_refuse = 1'b0;
    net_push = 1'b0;
    net_rel = 1'b0;
    net_pin = 1'b0;
    net_append = 1'b0;
    net_append_entry = net_match_entry;
    net_alloc = 1'b0;
    net_miss = 1'b0;
    net_stat_drop = 1'b0;
    net_pin_slot = {net_set, net_hit_way};
    net_push_owner = net_owner;
    net_push_item = net_item;
    net_push_item[`BSR_CI_SLOT] = {{(`BSR_SLOT_W - SLOT_BITS) {1'b0}}, net_set, net_hit_way};
    net_push_item[`BSR_CI_STATE] = net_way_state;

    if (net_valid && !net_current) begin
      net_done = 1'b1;
    end else if (net_valid && net_qpn_high) begin
      if (rel_room_one) begin
        net_done = 1'b1;
        net_commit = 1'b1;
        net_rel = 1'b1;
        net_stat_drop = 1'b1;
      end
    end else if (net_valid && net_match_any) begin
      net_done = 1'b1;
      if (net_room) begin
        net_commit = 1'b1;
        net_append = 1'b1;
      end else begin
        net_refuse = 1'b1;
      end
    end else if (net_valid && net_hit_any) begin
      if (drops_in_state(net_way_state)) begin
        if (rel_room_one) begin
          net_done = 1'b1;
          net_commit = 1'b1;
          net_rel = 1'b1;
          net_stat_drop = 1'b1;
        end
      end else if (net_owner_room) begin
        net_done = 1'b1;
        net_commit = 1'b1;
        net_push = 1'b1;
        net_pin = 1'b1;
      end
    end else if (net_valid) begin
      net_done = 1'b1;
      if (net_room && free_count_reg > RESERVE) begin
        net_commit = 1'b1;
        net_alloc = 1'b1;
        net_miss = 1'b1;
        net_append = 1'b1;
        net_append_entry = free_low;
      end else begin
        net_refuse = 1'b1;
      end
    end
  end

  // local lane decision, after the network lane so that a same-cycle miss merges
  reg local_alloc;
  reg local_alloc_evict;
  reg local_alloc_discard;
  reg local_miss;
  reg local_stat_drop;
  reg local_evict_entry;
  reg local_retire;
  reg local_joins_net;
  reg [WAIT_W-1:0] local_target;
  reg local_target_any;
  reg [CNT_W-1:0] local_need;

  always @(*) begin
    local_done = 1'b0;
    local_commit = {LOCAL_SRCS{1'b0}};
    local_refuse = {LOCAL_SRCS{1'b0}};
    local_push = 1'b0;
    local_rel = 1'b0;
    local_pin = 1'b0;
    local_append = 1'b0;
    local_alloc = 1'b0;
    local_alloc_evict = 1'b0;
    local_alloc_discard = 1'b0;
    local_miss = 1'b0;
    local_stat_drop = 1'b0;
    local_evict_entry = 1'b0;
    local_retire = 1'b0;
    sw_valid = 1'b0;
    sw_slot = {local_set, local_use_way};
    sw_state = cmd_state;
    cmd_done_valid = 1'b0;
    cmd_done_err = 1'b0;
    err_step_next = err_step_reg;
    local_pin_slot = {local_set, local_use_way};
    local_push_owner = local_owner;
    local_push_item = local_item;
    local_push_item[`BSR_CI_SLOT] = {{(`BSR_SLOT_W - SLOT_BITS) {1'b0}}, local_set, local_use_way};
    local_push_item[`BSR_CI_STATE] = local_way_state;
    fill_flush_sent = 1'b0;
    if (sends_err) begin
      local_push_owner = err_step_reg ? OWNER_RX : OWNER_COMP;
      local_push_item = {`BSR_CI_W{1'b0}};
      local_push_item[`BSR_CI_KIND] = err_kind;
      local_push_item[`BSR_CI_QPN] = local_qpn;
      local_push_item[`BSR_CI_SLOT] = {
        {(`BSR_SLOT_W - SLOT_BITS) {1'b0}}, local_set, local_use_way
      };
      local_push_item[`BSR_CI_STATE] = `BSR_QPS_ERR;
    end

    local_joins_net = net_alloc && (net_qpn == local_qpn);
    local_target_any = (|local_match) || local_joins_net;
    local_target = local_joins_net ? free_low : encode_entry(local_match);
    local_append_entry = local_target;
    local_need = RESERVE + {{(CNT_W - 1) {1'b0}}, net_alloc};

    if (local_valid && !local_current) begin
      local_done = 1'b1;
    end else if (local_valid && local_replay) begin
      // replayed items never park and are never refused
      if (fill_flush) begin
        if (err_room) begin
          local_push = 1'b1;
          local_pin = 1'b1;
          err_step_next = !err_step_reg;
          fill_flush_sent = err_step_reg;
        end
      end else if (cmd_enters_err) begin
        if (err_room) begin
          local_push = 1'b1;
          local_pin = 1'b1;
          sw_valid = !err_step_reg;
          err_step_next = !err_step_reg;
          if (err_step_reg) begin
            local_done = 1'b1;
            local_retire = 1'b1;
            cmd_done_valid = 1'b1;
            cmd_done_err = fill_err_reg[local_entry];
          end
        end
      end else if (local_is_cmd) begin
        local_done   = 1'b1;
        local_retire = 1'b1;
        if (cmd_op == `BSR_CMD_INVALIDATE) begin
          local_evict_entry = 1'b1;
        end else begin
          cmd_done_valid = 1'b1;
          cmd_done_err = fill_err_reg[local_entry];
          sw_valid = cmd_sets_state;
        end
      end else if (local_item[`BSR_CI_NET] && drops_in_state(local_way_state)) begin
        if (rel_room_two) begin
          local_done = 1'b1;
          local_retire = 1'b1;
          local_rel = 1'b1;
          local_stat_drop = 1'b1;
        end
      end else if (local_owner == OWNER_NONE) begin
        local_done   = 1'b1;
        local_retire = 1'b1;
      end else if (local_owner_room) begin
        local_done = 1'b1;
        local_retire = 1'b1;
        local_push = 1'b1;
        local_pin = 1'b1;
      end
    end else if (local_valid && local_is_cmd && !cmd_known) begin
      local_done = 1'b1;
      local_commit[local_src] = 1'b1;
      cmd_done_valid = 1'b1;
      cmd_done_err = 1'b1;
    end else if (local_valid && err_step_reg) begin
      // A wait entry opened since the first step must not park the second.
      if (err_room) begin
        local_done = 1'b1;
        local_commit[local_src] = 1'b1;
        local_push = 1'b1;
        local_pin = 1'b1;
        cmd_done_valid = 1'b1;
        err_step_next = 1'b0;
      end
    end else if (local_valid && local_target_any) begin
      local_done = 1'b1;
      if (local_room) begin
        local_commit[local_src] = 1'b1;
        local_append = 1'b1;
      end else begin
        local_refuse[local_src] = 1'b1;
      end
    end else if (local_valid && local_hit_any) begin
      if (local_is_cmd && cmd_op == `BSR_CMD_INVALIDATE) begin
        local_done = 1'b1;
        if (free_count_reg > local_need) begin
          local_commit[local_src] = 1'b1;
          local_alloc = 1'b1;
          local_alloc_evict = 1'b1;
        end else begin
          local_refuse[local_src] = 1'b1;
        end
      end else if (local_is_cmd && cmd_op == `BSR_CMD_LOAD && local_way_state == `BSR_QPS_RESET) begin
        // A copy in RESET may predate the context firmware has just written.
        // Drop it without a writeback, which would overwrite that context, and
        // park the LOAD on the entry so that it replays after the new fill.
        local_done = 1'b1;
        if (local_room && free_count_reg > local_need) begin
          local_commit[local_src] = 1'b1;
          local_alloc = 1'b1;
          local_alloc_evict = 1'b1;
          local_alloc_discard = 1'b1;
          local_append = 1'b1;
          local_append_entry = free_high;
        end else begin
          local_refuse[local_src] = 1'b1;
        end
      end else if (cmd_enters_err) begin
        if (err_room) begin
          local_push = 1'b1;
          local_pin = 1'b1;
          sw_valid = 1'b1;
          err_step_next = 1'b1;
        end
      end else if (local_is_cmd) begin
        local_done = 1'b1;
        local_commit[local_src] = 1'b1;
        cmd_done_valid = 1'b1;
        sw_valid = cmd_sets_state;
      end else if (local_item[`BSR_CI_NET] && drops_in_state(local_way_state)) begin
        if (rel_room_two) begin
          local_done = 1'b1;
          local_commit[local_src] = 1'b1;
          local_rel = 1'b1;
          local_stat_drop = 1'b1;
        end
      end else if (local_owner == OWNER_NONE) begin
        local_done = 1'b1;
        local_commit[local_src] = 1'b1;
      end else if (local_owner_room) begin
        local_done = 1'b1;
        local_commit[local_src] = 1'b1;
        local_push = 1'b1;
        local_pin = 1'b1;
      end
    end else if (local_valid && local_is_cmd && cmd_op == `BSR_CMD_INVALIDATE) begin
      local_done = 1'b1;
      local_commit[local_src] = 1'b1;
      cmd_done_valid = 1'b1;
    end else if (local_valid) begin
      local_done = 1'b1;
      if (local_room && free_count_reg > local_need) begin
        local_commit[local_src] = 1'b1;
        local_alloc = 1'b1;
        local_miss = 1'b1;
        local_append = 1'b1;
        local_append_entry = free_high;
      end else begin
        local_refuse[local_src] = 1'b1;
      end
    end
  end

  // receive-WQE wait requests
  reg open_valid_reg;
  reg [QPN_W-1:0] open_qpn_reg;
  reg [SLOT_BITS-1:0] open_slot_reg;
  reg close_valid_reg;
  reg [QPN_W-1:0] close_qpn_reg;
  reg [WAITS-1:0] open_match;
  reg [WAITS-1:0] close_match;
  reg open_join;
  reg open_alloc;
  reg open_cancel;

  assign s_xwait_open_ready = !rst && !open_valid_reg;

  always @(*) begin
    for (e = 0; e < WAITS; e = e + 1) begin
      open_match[e]  = valid_reg[e] && (qpn_reg[e] == open_qpn_reg);
      close_match[e] = valid_reg[e] && (qpn_reg[e] == close_qpn_reg);
    end
    open_cancel = open_valid_reg && close_valid_reg && (open_qpn_reg == close_qpn_reg);
    open_join = open_valid_reg && !open_cancel && (|open_match);
    open_alloc = open_valid_reg && !open_cancel && !(|open_match) && !net_alloc && !local_alloc &&
        (free_count_reg != {CNT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (rst) begin
      open_valid_reg  <= 1'b0;
      close_valid_reg <= 1'b0;
    end else begin
      if (s_xwait_open_valid && s_xwait_open_ready) begin
        open_valid_reg <= 1'b1;
      end else if (open_join || open_alloc || open_cancel) begin
        open_valid_reg <= 1'b0;
      end
      close_valid_reg <= s_xwait_close_valid;
    end
  end

  always @(posedge clk) begin
    if (s_xwait_open_valid && s_xwait_open_ready) begin
      open_qpn_reg  <= s_xwait_open_qpn;
      open_slot_reg <= s_xwait_open_slot;
    end
    if (s_xwait_close_valid) begin
      close_qpn_reg <= s_xwait_close_qpn;
    end
  end

  // allocation events for the lanes
  always @(*) begin
    alloc_valid = {open_alloc, local_alloc, net_alloc};
    alloc_entry = {free_low, free_high, free_low};
    alloc_qpn   = {open_qpn_reg, local_qpn, net_qpn};
  end

  // entries that can close this cycle, one at a time
  reg [WAITS-1:0] closable;
  reg [WAITS-1:0] close_one;
  reg [WAITS-1:0] touched;
  always @(*) begin
    touched = {WAITS{1'b0}};
    if (net_append) begin
      touched[net_append_entry] = 1'b1;
    end
    if (local_append) begin
      touched[local_append_entry] = 1'b1;
    end
    if (open_join) begin
      touched = touched | open_match;
    end
    for (e = 0; e < WAITS; e = e + 1) begin
      closable[e] = valid_reg[e] && (phase_reg[e] == PHASE_READY || phase_reg[e] == PHASE_GONE) &&
          list_empty[e] && (inflight_reg[e] == {INFLIGHT_W{1'b0}}) && !xwait_reg[e] && !touched[e];
    end
    close_one = closable & (~closable + 1'b1);
  end

  assign entry_close = close_one;
  assign unblock = (|close_one) || park_freed;

  // next entry state
  always @(*) begin
    valid_next = valid_reg;
    xwait_next = xwait_reg;
    gather_next = gather_reg;
    fill_err_next = fill_err_reg;
    fill_flush_next = fill_flush_reg;
    discard_next = discard_reg;
    free_count_next = free_count_reg;
    for (e = 0; e < WAITS; e = e + 1) begin
      qpn_next[e] = qpn_reg[e];
      phase_next[e] = phase_reg[e];
      slot_next[e] = slot_reg[e];
      inflight_next[e] = inflight_reg[e];
    end

    // engine progress
    if (victim_valid) begin
      slot_next[victim_entry] = victim_slot;
      gather_next[victim_entry] = victim_gather;
      discard_next[victim_entry] = 1'b0;
      if (phase_reg[victim_entry] == PHASE_EVICT) begin
        phase_next[victim_entry] = PHASE_GONE;
      end else begin
        phase_next[victim_entry] = PHASE_FETCH;
      end
    end
    if (fetch_valid) begin
      phase_next[fetch_entry] = PHASE_READ;
      fill_err_next[fetch_entry] = fetch_force_err;
      fill_flush_next[fetch_entry] = 1'b0;
    end
    if (filled_valid) begin
      phase_next[filled_entry] = PHASE_FILLED;
      fill_err_next[filled_entry] = fill_err_reg[filled_entry] || filled_err;
      fill_flush_next[filled_entry] = fill_err_reg[filled_entry] || filled_err;
    end
    if (fill_flush_sent) begin
      fill_flush_next[local_entry] = 1'b0;
    end
    if (gathered_valid) begin
      gather_next[gathered_entry] = 1'b0;
    end
    if (install_valid) begin
      phase_next[install_entry] = PHASE_READY;
    end

    // an evicted entry with parked items fetches again into its own slot
    for (e = 0; e < WAITS; e = e + 1) begin
      if (valid_reg[e] && phase_reg[e] == PHASE_GONE && (!list_empty[e] || touched[e])) begin
        phase_next[e] = PHASE_FETCH;
      end
    end

    // replay accounting
    if (pop_valid) begin
      inflight_next[pop_entry] = inflight_next[pop_entry] + 1'b1;
    end
    if (local_retire) begin
      inflight_next[local_entry] = inflight_next[local_entry] - 1'b1;
    end
    if (local_evict_entry) begin
      phase_next[local_entry] = PHASE_EVICT;
    end

    // receive-WQE waits
    if (open_join) begin
      xwait_next = xwait_next | open_match;
    end
    if (close_valid_reg && !open_cancel) begin
      xwait_next = xwait_next & ~close_match;
    end

    // close
    valid_next = valid_next & ~close_one;
    if (|close_one) begin
      free_count_next = free_count_next + 1'b1;
    end

    // allocate
    if (net_alloc) begin
      valid_next[free_low] = 1'b1;
      qpn_next[free_low] = net_qpn;
      phase_next[free_low] = PHASE_VICTIM;
      xwait_next[free_low] = 1'b0;
      gather_next[free_low] = 1'b0;
      fill_err_next[free_low] = 1'b0;
      fill_flush_next[free_low] = 1'b0;
      discard_next[free_low] = 1'b0;
      inflight_next[free_low] = {INFLIGHT_W{1'b0}};
      free_count_next = free_count_next - 1'b1;
    end
    if (local_alloc) begin
      valid_next[free_high] = 1'b1;
      qpn_next[free_high] = local_qpn;
      phase_next[free_high] = local_alloc_evict ? PHASE_EVICT : PHASE_VICTIM;
      slot_next[free_high] = {local_set, local_use_way};
      xwait_next[free_high] = 1'b0;
      gather_next[free_high] = 1'b0;
      fill_err_next[free_high] = 1'b0;
      fill_flush_next[free_high] = 1'b0;
      discard_next[free_high] = local_alloc_discard;
      inflight_next[free_high] = {INFLIGHT_W{1'b0}};
      free_count_next = free_count_next - 1'b1;
    end
    if (open_alloc) begin
      valid_next[free_low] = 1'b1;
      qpn_next[free_low] = open_qpn_reg;
      phase_next[free_low] = PHASE_READY;
      slot_next[free_low] = open_slot_reg;
      xwait_next[free_low] = !(close_valid_reg && close_qpn_reg == open_qpn_reg);
      gather_next[free_low] = 1'b0;
      fill_err_next[free_low] = 1'b0;
      fill_flush_next[free_low] = 1'b0;
      discard_next[free_low] = 1'b0;
      inflight_next[free_low] = {INFLIGHT_W{1'b0}};
      free_count_next = free_count_next - 1'b1;
    end
  end

  localparam [CNT_W-1:0] ALL_FREE = WAITS;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {WAITS{1'b0}};
      xwait_reg <= {WAITS{1'b0}};
      gather_reg <= {WAITS{1'b0}};
      fill_err_reg <= {WAITS{1'b0}};
      fill_flush_reg <= {WAITS{1'b0}};
      discard_reg <= {WAITS{1'b0}};
      free_count_reg <= ALL_FREE;
      for (e = 0; e < WAITS; e = e + 1) begin
        phase_reg[e] <= PHASE_VICTIM;
        inflight_reg[e] <= {INFLIGHT_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      xwait_reg <= xwait_next;
      gather_reg <= gather_next;
      fill_err_reg <= fill_err_next;
      fill_flush_reg <= fill_flush_next;
      discard_reg <= discard_next;
      free_count_reg <= free_count_next;
      for (e = 0; e < WAITS; e = e + 1) begin
        phase_reg[e] <= phase_next[e];
        inflight_reg[e] <= inflight_next[e];
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < WAITS; e = e + 1) begin
      qpn_reg[e]  <= qpn_next[e];
      slot_reg[e] <= slot_next[e];
    end
  end

  // entry table views
  genvar g;
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_view
      assign entry_qpn[g*QPN_W+:QPN_W] = qpn_reg[g];
      assign entry_phase[g*PHASE_W+:PHASE_W] = phase_reg[g];
      assign entry_slot[g*SLOT_BITS+:SLOT_BITS] = slot_reg[g];
      assign entry_way[g*WAY_W+:WAY_W] = slot_reg[g][WAY_W-1:0];
      assign entry_idle[g] = inflight_reg[g] == {INFLIGHT_W{1'b0}};
      assign entry_replayable[g] = valid_reg[g] && (phase_reg[g] == PHASE_READY) && !xwait_reg[g];
    end
  endgenerate

  assign entry_valid = valid_reg;
  assign entry_gather = gather_reg;
  assign entry_fill_err = fill_err_reg;
  assign entry_discard = discard_reg;
  assign open_slot = open_slot_reg;

  assign stat_miss = net_miss || local_miss;
  assign stat_refused = net_refuse || (|local_refuse);
  assign stat_drop = net_stat_drop || local_stat_drop;

endmodule
