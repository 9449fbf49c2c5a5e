// Context cache lookup decisions

`include "bsr_defs.vh"

module bsr_qpc_decide #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter XRESERVE = 4,
    parameter LOCAL_SRCS = 6,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter SRC_ID_W = `BSR_QPC_SRC_ID_W,
    parameter OWNER_W = `BSR_QPC_OWNER_W,
    parameter OWNERS = `BSR_QPC_OWNERS,
    parameter CNT_W = WAIT_W + 1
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
    output reg [LOCAL_SRCS-1:0] local_owner_wait,

    // owner queues and handle release
    input wire [OWNERS-1:0] room_one,
    input wire [OWNERS-1:0] room_two,
    input wire [OWNERS-1:0] room_three,
    input wire [OWNERS-1:0] room_raw,
    input wire rel_room_one,
    input wire rel_room_two,
    input wire back_room,
    output reg net_push,
    output reg local_push,
    output reg [`BSR_CI_W-1:0] net_push_item,
    output reg [`BSR_CI_W-1:0] local_push_item,
    output reg [OWNER_W-1:0] net_push_owner,
    output reg [OWNER_W-1:0] local_push_owner,
    output reg net_rel,
    output reg local_rel,
    output reg local_back,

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
    output reg net_append,
    output reg [WAIT_W-1:0] net_append_entry,
    output reg local_append,
    output reg [WAIT_W-1:0] local_append_entry,

    // entry table
    input wire [CNT_W-1:0] free_count,
    input wire [WAIT_W-1:0] free_low,
    input wire [WAIT_W-1:0] free_high,
    input wire [WAITS-1:0] entry_fill_err,
    input wire [WAITS-1:0] entry_reading,
    input wire [WAITS-1:0] entry_ready,
    output reg net_alloc,
    output reg local_alloc,
    output reg local_alloc_evict,
    output reg local_alloc_discard,
    output reg local_evict_entry,
    output reg local_retire,

    output reg  cmd_done_valid,
    output reg  cmd_done_err,
    output wire stat_miss,
    output wire stat_refused,
    output wire stat_drop
);

  localparam QPS_W = `BSR_QPS_W;
  localparam QPN_W = `BSR_QPN_W;

  localparam [OWNER_W-1:0] OWNER_TX = 3'd0;
  localparam [OWNER_W-1:0] OWNER_RX = 3'd1;
  localparam [OWNER_W-1:0] OWNER_COMP = 3'd2;
  localparam [OWNER_W-1:0] OWNER_NONE = 3'd7;
  localparam [`BSR_LK_W-1:0] KIND_CMD = 4'hF;
  localparam [CNT_W-1:0] RESERVE = XRESERVE;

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

  // A command that moves the QP into ERR holds S3 for three cycles. The
  // first writes the state and sends BSR_LK_QPERR to the requester, the
  // second sends BSR_LK_STOP to the transmitter and the third sends
  // BSR_LK_RQ_FLUSH to the responder and completes the command. A move to
  // RESET from a live state drains the QP the same way, so that no record,
  // timer or session of the old QP outlives it.
  localparam [1:0] STEP_QPERR = 2'd0;
  localparam [1:0] STEP_STOP = 2'd1;
  localparam [1:0] STEP_RQ_FLUSH = 2'd2;
  reg [1:0] err_step_reg;
  reg [1:0] err_step_next;
  wire err_step_first = err_step_reg == STEP_QPERR;
  wire err_step_last = err_step_reg == STEP_RQ_FLUSH;
  wire [1:0] err_step_after = err_step_last ? STEP_QPERR : err_step_reg + 2'd1;
  wire cmd_drains = (cmd_state == `BSR_QPS_ERR && local_way_state != `BSR_QPS_ERR) ||
      (cmd_state == `BSR_QPS_RESET && local_way_state != `BSR_QPS_ERR &&
       local_way_state != `BSR_QPS_RESET);
  wire cmd_enters_err = local_is_cmd && cmd_sets_state && (!err_step_first || cmd_drains);

  // Refuse a LOAD while its entry has a read out or a copy in RESET installed,
  // because that read may predate the new context. Once the entry closes the
  // LOAD hits the copy in RESET and discards it.
  wire local_is_load = local_is_cmd && (cmd_op == `BSR_CMD_LOAD);

  // A GRANT that finds no wait entry or park place goes back to the
  // scheduler instead of blocking its source buffer, because the GRANT of a
  // rewound QP behind it may be what frees the pinned ways. The lane waits
  // for room in the return queue, which the scheduler always drains.
  wire local_is_grant = !local_item[`BSR_CI_NET] && (local_item[`BSR_CI_KIND] == `BSR_LK_GRANT);
  wire load_behind_read = local_is_load && ((|(local_match & entry_reading)) ||
      ((|(local_match & entry_ready)) && local_hit_any && local_way_state == `BSR_QPS_RESET));

  // owner and kind of each error step
  reg [OWNER_W-1:0] err_owner;
  reg [`BSR_LK_W-1:0] err_kind;
  always @(*) begin
    case (err_step_reg)
      STEP_STOP: begin
        err_owner = OWNER_TX;
        err_kind  = `BSR_LK_STOP;
      end
      STEP_RQ_FLUSH: begin
        err_owner = OWNER_RX;
        err_kind  = `BSR_LK_RQ_FLUSH;
      end
      default: begin
        err_owner = OWNER_COMP;
        err_kind  = `BSR_LK_QPERR;
      end
    endcase
  end

  // A command's error items keep one more place free than a new item,
  // because a replay admitted in the same cycle does not count them.
  wire err_room = room_three[err_owner];

  // A replay's error items are not in the reserved room, so they take any
  // free place, as the replay itself does.
  wire err_room_replay = room_raw[err_owner];

  always @(posedge clk) begin
    if (rst) begin
      err_step_reg <= STEP_QPERR;
    end else begin
      err_step_reg <= err_step_next;
    end
  end

  // Read the owner queues' room with an owner code past the last queue reading
  // no room, which is what simulation does with the unknown bit.
  reg net_owner_room;
  reg local_owner_room;
  reg replay_owner_room;
  integer q;
  always @(*) begin
    net_owner_room = 1'b0;
    local_owner_room = 1'b0;
    replay_owner_room = 1'b0;
    for (q = 0; q < OWNERS; q = q + 1) begin
      if (net_owner == q[OWNER_W-1:0]) begin
        net_owner_room = room_one[q];
      end
      if (local_owner == q[OWNER_W-1:0]) begin
        local_owner_room  = room_two[q];
        replay_owner_room = room_raw[q];
      end
    end
  end

  // network lane decision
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
      if (net_room && free_count > RESERVE) begin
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
  reg local_miss;
  reg local_stat_drop;
  reg local_joins_net;
  reg [WAIT_W-1:0] local_target;
  reg local_target_any;
  reg [CNT_W-1:0] local_need;

  always @(*) begin
    local_done = 1'b0;
    local_commit = {LOCAL_SRCS{1'b0}};
    local_refuse = {LOCAL_SRCS{1'b0}};
    local_owner_wait = {LOCAL_SRCS{1'b0}};
    local_push = 1'b0;
    local_rel = 1'b0;
    local_back = 1'b0;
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
    if (cmd_enters_err) begin
      local_push_owner = err_owner;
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
      if (cmd_enters_err) begin
        if (err_room_replay) begin
          local_push = 1'b1;
          local_pin = 1'b1;
          sw_valid = err_step_first;
          err_step_next = err_step_after;
          if (err_step_last) begin
            local_done = 1'b1;
            local_retire = 1'b1;
            cmd_done_valid = 1'b1;
            cmd_done_err = entry_fill_err[local_entry];
          end
        end
      end else if (local_is_cmd) begin
        local_done   = 1'b1;
        local_retire = 1'b1;
        if (cmd_op == `BSR_CMD_INVALIDATE) begin
          local_evict_entry = 1'b1;
        end else begin
          cmd_done_valid = 1'b1;
          cmd_done_err = entry_fill_err[local_entry];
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
      end else if (replay_owner_room) begin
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
    end else if (local_valid && !err_step_first) begin
      // A wait entry opened since the first step must not park the later ones.
      if (err_room) begin
        local_done = err_step_last;
        local_commit[local_src] = err_step_last;
        local_push = 1'b1;
        local_pin = 1'b1;
        cmd_done_valid = err_step_last;
        err_step_next = err_step_after;
      end
    end else if (local_valid && local_target_any) begin
      local_done = 1'b1;
      if (local_room && !load_behind_read) begin
        local_commit[local_src] = 1'b1;
        local_append = 1'b1;
      end else if (local_is_grant) begin
        local_done = back_room;
        local_commit[local_src] = back_room;
        local_back = back_room;
      end else begin
        local_refuse[local_src] = 1'b1;
      end
    end else if (local_valid && local_hit_any) begin
      if (local_is_cmd && cmd_op == `BSR_CMD_INVALIDATE) begin
        local_done = 1'b1;
        if (free_count > local_need) begin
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
        if (local_room && free_count > local_need) begin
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
          err_step_next = STEP_STOP;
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
      end else begin
        // Send the item back to its source buffer instead of stalling the
        // lane, so that a full owner queue holds only its own source.
        local_done = 1'b1;
        local_owner_wait[local_src] = 1'b1;
      end
    end else if (local_valid && local_is_cmd && cmd_op == `BSR_CMD_INVALIDATE) begin
      local_done = 1'b1;
      local_commit[local_src] = 1'b1;
      cmd_done_valid = 1'b1;
    end else if (local_valid) begin
      local_done = 1'b1;
      if (local_room && free_count > local_need) begin
        local_commit[local_src] = 1'b1;
        local_alloc = 1'b1;
        local_miss = 1'b1;
        local_append = 1'b1;
        local_append_entry = free_high;
      end else if (local_is_grant) begin
        local_done = back_room;
        local_commit[local_src] = back_room;
        local_back = back_room;
      end else begin
        local_refuse[local_src] = 1'b1;
      end
    end
  end

  assign stat_miss = net_miss || local_miss;
  assign stat_refused = net_refuse || (|local_refuse) || local_back;
  assign stat_drop = net_stat_drop || local_stat_drop;

endmodule
