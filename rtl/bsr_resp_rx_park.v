// Responder receive park and replay

`include "bsr_defs.vh"

module bsr_resp_rx_park #(
    parameter NUM_CTX = 8,
    parameter CTX_DEPTH = 16,
    parameter EPOCH_W = 3,
    parameter PARK_TAG_W = 6,
    parameter IN_FLIGHT = 3
) (
    input wire clk,
    input wire rst,

    // lookup at the execute stage
    input wire [`BSR_SLOT_W-1:0] lookup_slot,
    output reg hit,
    output reg [PARK_TAG_W-1:0] hit_tag,
    output reg hit_waiting,

    // actions from the execute stage
    input wire act_valid,
    input wire [`BSR_CI_W-1:0] act_item,
    input wire [PARK_TAG_W-1:0] act_tag,
    input wire act_push,
    input wire act_open,
    input wire act_rewait,
    input wire act_commit,
    input wire act_key_srq,
    input wire [`BSR_SLOT_W-1:0] act_key,
    input wire wake_valid,
    input wire wake_is_srq,
    input wire [`BSR_SLOT_W-1:0] wake_key,

    // room for new items
    output wire item_room,

    // replay lane
    output wire m_replay_valid,
    input wire m_replay_ready,
    output wire [`BSR_CI_W-1:0] m_replay_data,
    output wire [PARK_TAG_W-1:0] m_replay_tag,

    // wait entries in the cache
    output wire m_xwait_open_valid,
    input wire m_xwait_open_ready,
    output wire [`BSR_QPN_W-1:0] m_xwait_open_qpn,
    output wire [`BSR_SLOT_W-1:0] m_xwait_open_slot,
    output wire m_xwait_close_valid,
    output wire [`BSR_QPN_W-1:0] m_xwait_close_qpn
);

  localparam CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam PTR_W = $clog2(CTX_DEPTH) + 1;
  localparam ADDR_W = CTX_W + PTR_W - 1;
  localparam [PTR_W-1:0] ROOM_LIMIT = CTX_DEPTH - IN_FLIGHT;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_REPLAY = 2'd2;

  reg [1:0] state_reg[0:NUM_CTX-1];
  reg [1:0] state_next[0:NUM_CTX-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_CTX-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_CTX-1];
  reg key_srq_reg[0:NUM_CTX-1];
  reg [`BSR_SLOT_W-1:0] key_reg[0:NUM_CTX-1];
  reg [PTR_W-1:0] wr_ptr_reg[0:NUM_CTX-1];
  reg [PTR_W-1:0] wr_ptr_next[0:NUM_CTX-1];
  reg [PTR_W-1:0] rd_ptr_reg[0:NUM_CTX-1];
  reg [PTR_W-1:0] rd_ptr_next[0:NUM_CTX-1];
  reg [PTR_W-1:0] cm_ptr_reg[0:NUM_CTX-1];
  reg [PTR_W-1:0] cm_ptr_next[0:NUM_CTX-1];
  reg [EPOCH_W-1:0] epoch_reg[0:NUM_CTX-1];
  reg [EPOCH_W-1:0] epoch_next[0:NUM_CTX-1];
  reg open_pend_reg[0:NUM_CTX-1];
  reg open_pend_next[0:NUM_CTX-1];
  reg opened_reg[0:NUM_CTX-1];
  reg opened_next[0:NUM_CTX-1];

  reg out_valid_reg;
  reg out_valid_next;
  reg [PARK_TAG_W-1:0] out_tag_reg;
  reg [PARK_TAG_W-1:0] out_tag_next;

  reg [CTX_W-1:0] free_index;
  reg free_found;
  reg [CTX_W:0] free_count;
  reg room_ok;
  reg [CTX_W-1:0] replay_index;
  reg replay_found;
  reg [CTX_W-1:0] open_index;
  reg open_found;
  reg [CTX_W-1:0] close_index;
  reg close_found;
  reg ram_we;
  reg [ADDR_W-1:0] ram_waddr;
  reg ram_re;
  reg [ADDR_W-1:0] ram_raddr;
  integer i;

  wire [CTX_W-1:0] act_ctx = act_tag[CTX_W-1:0];

  // find the context of the looked-up slot
  always @(*) begin
    hit = 1'b0;
    hit_tag = {PARK_TAG_W{1'b0}};
    hit_waiting = 1'b0;
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (state_reg[i] != ST_FREE && slot_reg[i] == lookup_slot) begin
        hit = 1'b1;
        hit_tag = {epoch_reg[i], i[CTX_W-1:0]};
        hit_waiting = state_reg[i] == ST_WAIT;
      end
    end
  end

  // pick free, replaying, opening and closing contexts
  always @(*) begin
    free_index = {CTX_W{1'b0}};
    free_found = 1'b0;
    free_count = {(CTX_W + 1) {1'b0}};
    room_ok = 1'b1;
    replay_index = {CTX_W{1'b0}};
    replay_found = 1'b0;
    open_index = {CTX_W{1'b0}};
    open_found = 1'b0;
    close_index = {CTX_W{1'b0}};
    close_found = 1'b0;
    for (i = NUM_CTX - 1; i >= 0; i = i - 1) begin
      if (state_reg[i] == ST_FREE) begin
        free_index = i[CTX_W-1:0];
        free_found = 1'b1;
        free_count = free_count + 1'b1;
      end else if (wr_ptr_reg[i] - cm_ptr_reg[i] > ROOM_LIMIT) begin
        room_ok = 1'b0;
      end
      if (state_reg[i] == ST_REPLAY && rd_ptr_reg[i] != wr_ptr_reg[i]) begin
        replay_index = i[CTX_W-1:0];
        replay_found = 1'b1;
      end
      if (open_pend_reg[i]) begin
        open_index = i[CTX_W-1:0];
        open_found = 1'b1;
      end
      if (state_reg[i] == ST_REPLAY && opened_reg[i] && cm_ptr_reg[i] == wr_ptr_reg[i]) begin
        close_index = i[CTX_W-1:0];
        close_found = 1'b1;
      end
    end
  end

  assign item_room = room_ok && free_count >= IN_FLIGHT;

  // Hold an offered open on its context until the cache takes it, because a wait opened
  // meanwhile on a lower context would otherwise change the request under the cache.
  reg open_held_reg;
  reg [CTX_W-1:0] open_held_index_reg;
  wire open_valid = open_held_reg || open_found;
  wire [CTX_W-1:0] open_pick = open_held_reg ? open_held_index_reg : open_index;

  always @(posedge clk) begin
    if (rst) begin
      open_held_reg <= 1'b0;
    end else begin
      open_held_reg <= open_valid && !m_xwait_open_ready;
    end
  end

  always @(posedge clk) begin
    open_held_index_reg <= open_pick;
  end

  // a close is held back while an item joins the same context
  wire close_fire = close_found && !(act_valid && act_push && hit_tag[CTX_W-1:0] == close_index);
  wire replay_issue = replay_found && (!out_valid_reg || m_replay_ready);

  // update contexts
  always @(*) begin
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      state_next[i] = state_reg[i];
      wr_ptr_next[i] = wr_ptr_reg[i];
      rd_ptr_next[i] = rd_ptr_reg[i];
      cm_ptr_next[i] = cm_ptr_reg[i];
      epoch_next[i] = epoch_reg[i];
      open_pend_next[i] = open_pend_reg[i];
      opened_next[i] = opened_reg[i];
    end
    ram_we = 1'b0;
    ram_waddr = {ADDR_W{1'b0}};

    // push a new item behind the wait
    if (act_valid && act_push) begin
      ram_we = 1'b1;
      ram_waddr = {hit_tag[CTX_W-1:0], wr_ptr_reg[hit_tag[CTX_W-1:0]][PTR_W-2:0]};
      wr_ptr_next[hit_tag[CTX_W-1:0]] = wr_ptr_reg[hit_tag[CTX_W-1:0]] + 1'b1;
    end

    // open a wait on a free context
    if (act_valid && act_open && free_found) begin
      ram_we = 1'b1;
      ram_waddr = {free_index, {(PTR_W - 1) {1'b0}}};
      state_next[free_index] = ST_WAIT;
      wr_ptr_next[free_index] = {{(PTR_W - 1) {1'b0}}, 1'b1};
      rd_ptr_next[free_index] = {PTR_W{1'b0}};
      cm_ptr_next[free_index] = {PTR_W{1'b0}};
      open_pend_next[free_index] = 1'b1;
      opened_next[free_index] = 1'b0;
    end

    if (replay_issue) begin
      rd_ptr_next[replay_index] = rd_ptr_reg[replay_index] + 1'b1;
    end

    // A rewait must win over a replay issued from the same context in this
    // cycle, because that copy is already stale and its read pointer step
    // would skip the items still to be replayed.
    if (act_valid && act_rewait) begin
      state_next[act_ctx]  = ST_WAIT;
      rd_ptr_next[act_ctx] = cm_ptr_reg[act_ctx];
      epoch_next[act_ctx]  = epoch_reg[act_ctx] + 1'b1;
    end

    if (act_valid && act_commit) begin
      cm_ptr_next[act_ctx] = cm_ptr_reg[act_ctx] + 1'b1;
    end

    // wake waits on an arrived WQE
    if (wake_valid) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if (state_reg[i] == ST_WAIT && key_srq_reg[i] == wake_is_srq && key_reg[i] == wake_key)
        begin
          state_next[i] = ST_REPLAY;
        end
      end
    end

    if (open_valid && m_xwait_open_ready) begin
      open_pend_next[open_pick] = 1'b0;
      opened_next[open_pick] = 1'b1;
    end

    if (close_fire) begin
      state_next[close_index]  = ST_FREE;
      opened_next[close_index] = 1'b0;
    end
  end

  // replay output
  always @(*) begin
    out_valid_next = out_valid_reg && !m_replay_ready;
    out_tag_next = out_tag_reg;
    ram_re = 1'b0;
    ram_raddr = {replay_index, rd_ptr_reg[replay_index][PTR_W-2:0]};
    if (replay_issue) begin
      ram_re = 1'b1;
      out_valid_next = 1'b1;
      out_tag_next = {epoch_reg[replay_index], replay_index};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        wr_ptr_reg[i] <= {PTR_W{1'b0}};
        rd_ptr_reg[i] <= {PTR_W{1'b0}};
        cm_ptr_reg[i] <= {PTR_W{1'b0}};
        epoch_reg[i] <= {EPOCH_W{1'b0}};
        open_pend_reg[i] <= 1'b0;
        opened_reg[i] <= 1'b0;
      end
      out_valid_reg <= 1'b0;
    end else begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        state_reg[i] <= state_next[i];
        wr_ptr_reg[i] <= wr_ptr_next[i];
        rd_ptr_reg[i] <= rd_ptr_next[i];
        cm_ptr_reg[i] <= cm_ptr_next[i];
        epoch_reg[i] <= epoch_next[i];
        open_pend_reg[i] <= open_pend_next[i];
        opened_reg[i] <= opened_next[i];
      end
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_tag_reg <= out_tag_next;
  end

  // context keys
  always @(posedge clk) begin
    if (act_valid && act_open && free_found) begin
      slot_reg[free_index] <= act_item[`BSR_CI_SLOT];
      qpn_reg[free_index] <= act_item[`BSR_CI_QPN];
      key_srq_reg[free_index] <= act_key_srq;
      key_reg[free_index] <= act_key;
    end
    if (act_valid && act_rewait) begin
      key_srq_reg[act_ctx] <= act_key_srq;
      key_reg[act_ctx] <= act_key;
    end
  end

  // parked items
  bsr_ram_1r1w #(
      .DEPTH(NUM_CTX * CTX_DEPTH),
      .WIDTH(`BSR_CI_W)
  ) u_park_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ram_we),
      .wr_addr(ram_waddr),
      .wr_data(act_item),
      .rd_en(ram_re),
      .rd_addr(ram_raddr),
      .rd_data(m_replay_data)
  );

  assign m_replay_valid = out_valid_reg;
  assign m_replay_tag = out_tag_reg;

  assign m_xwait_open_valid = open_valid;
  assign m_xwait_open_qpn = qpn_reg[open_pick];
  assign m_xwait_open_slot = slot_reg[open_pick];
  assign m_xwait_close_valid = close_fire;
  assign m_xwait_close_qpn = qpn_reg[close_index];

endmodule
