// Context cache wait entries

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
    parameter SRC_ID_W = `BSR_QPC_SRC_ID_W,
    parameter OWNER_W = `BSR_QPC_OWNER_W,
    parameter OWNERS = `BSR_QPC_OWNERS,
    parameter PHASE_W = `BSR_QPC_PHASE_W,
    parameter ALLOCS = `BSR_QPC_ALLOCS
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
    output wire net_done,
    output wire net_commit,
    output wire net_refuse,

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
    output wire local_done,
    output wire [LOCAL_SRCS-1:0] local_commit,
    output wire [LOCAL_SRCS-1:0] local_refuse,
    output wire [LOCAL_SRCS-1:0] local_owner_wait,
    output wire unblock,

    // owner queues and handle release
    input wire [OWNERS-1:0] room_one,
    input wire [OWNERS-1:0] room_two,
    input wire [OWNERS-1:0] room_three,
    input wire [OWNERS-1:0] room_raw,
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
    output wire local_back,

    // pins, pLRU and state
    output wire net_pin,
    output wire [SLOT_BITS-1:0] net_pin_slot,
    output wire local_pin,
    output wire [SLOT_BITS-1:0] local_pin_slot,
    output wire sw_valid,
    output wire [SLOT_BITS-1:0] sw_slot,
    output wire [`BSR_QPS_W-1:0] sw_state,

    // park buffer
    input wire net_room,
    input wire local_room,
    input wire park_freed,
    input wire [WAITS-1:0] list_empty,
    input wire pop_valid,
    input wire [WAIT_W-1:0] pop_entry,
    output wire net_append,
    output wire [WAIT_W-1:0] net_append_entry,
    output wire local_append,
    output wire [WAIT_W-1:0] local_append_entry,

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
    output reg [ALLOCS-1:0] alloc_valid,
    output reg [ALLOCS*WAIT_W-1:0] alloc_entry,
    output reg [ALLOCS*`BSR_QPN_W-1:0] alloc_qpn,

    output wire cmd_done_valid,
    output wire cmd_done_err,
    output wire stat_miss,
    output wire stat_refused,
    output wire stat_drop
);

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

  // lane decisions
  wire [WAITS-1:0] entry_reading;
  wire [WAITS-1:0] entry_ready;
  wire net_alloc;
  wire local_alloc;
  wire local_alloc_evict;
  wire local_alloc_discard;
  wire local_evict_entry;
  wire local_retire;
  wire [QPN_W-1:0] net_qpn = net_item[`BSR_CI_QPN];
  wire [QPN_W-1:0] local_qpn = local_item[`BSR_CI_QPN];

  bsr_qpc_decide #(
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .XRESERVE(XRESERVE),
      .LOCAL_SRCS(LOCAL_SRCS),
      .SRC_ID_W(SRC_ID_W),
      .OWNER_W(OWNER_W),
      .OWNERS(OWNERS)
  ) u_decide (
      .clk(clk),
      .rst(rst),
      .net_valid(net_valid),
      .net_item(net_item),
      .net_current(net_current),
      .net_owner(net_owner),
      .net_qpn_high(net_qpn_high),
      .net_hit(net_hit),
      .net_state(net_state),
      .net_match(net_match),
      .net_done(net_done),
      .net_commit(net_commit),
      .net_refuse(net_refuse),
      .local_valid(local_valid),
      .local_item(local_item),
      .local_src(local_src),
      .local_current(local_current),
      .local_replay(local_replay),
      .local_entry(local_entry),
      .local_way(local_way),
      .local_owner(local_owner),
      .local_hit(local_hit),
      .local_state(local_state),
      .local_match(local_match),
      .local_done(local_done),
      .local_commit(local_commit),
      .local_refuse(local_refuse),
      .local_owner_wait(local_owner_wait),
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
      .net_append(net_append),
      .net_append_entry(net_append_entry),
      .local_append(local_append),
      .local_append_entry(local_append_entry),
      .free_count(free_count_reg),
      .free_low(free_low),
      .free_high(free_high),
      .entry_fill_err(fill_err_reg),
      .entry_reading(entry_reading),
      .entry_ready(entry_ready),
      .net_alloc(net_alloc),
      .local_alloc(local_alloc),
      .local_alloc_evict(local_alloc_evict),
      .local_alloc_discard(local_alloc_discard),
      .local_evict_entry(local_evict_entry),
      .local_retire(local_retire),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done_err(cmd_done_err),
      .stat_miss(stat_miss),
      .stat_refused(stat_refused),
      .stat_drop(stat_drop)
  );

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
    end
    if (filled_valid) begin
      phase_next[filled_entry] = PHASE_FILLED;
      fill_err_next[filled_entry] = fill_err_reg[filled_entry] || filled_err;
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
      discard_next[free_low] = 1'b0;
      inflight_next[free_low] = {INFLIGHT_W{1'b0}};
      free_count_next = free_count_next - 1'b1;
    end
    if (local_alloc) begin
      valid_next[free_high] = 1'b1;
      qpn_next[free_high] = local_qpn;
      phase_next[free_high] = local_alloc_evict ? PHASE_EVICT : PHASE_VICTIM;
      slot_next[free_high] = local_pin_slot;
      xwait_next[free_high] = 1'b0;
      gather_next[free_high] = 1'b0;
      fill_err_next[free_high] = 1'b0;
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
      free_count_reg <= free_count_next;
      for (e = 0; e < WAITS; e = e + 1) begin
        phase_reg[e] <= phase_next[e];
        inflight_reg[e] <= inflight_next[e];
      end
    end
  end

  always @(posedge clk) begin
    discard_reg <= discard_next;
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
      assign entry_reading[g] = valid_reg[g] &&
          (phase_reg[g] == PHASE_READ || phase_reg[g] == PHASE_FILLED);
      assign entry_ready[g] = valid_reg[g] && (phase_reg[g] == PHASE_READY);
      assign entry_replayable[g] = valid_reg[g] && (phase_reg[g] == PHASE_READY) && !xwait_reg[g];
    end
  endgenerate

  assign entry_valid = valid_reg;
  assign entry_gather = gather_reg;
  assign entry_fill_err = fill_err_reg;
  assign entry_discard = discard_reg;
  assign open_slot = open_slot_reg;

endmodule
