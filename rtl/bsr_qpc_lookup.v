// Context cache lookup lane

`include "bsr_defs.vh"

module bsr_qpc_lookup #(
    parameter NET = 1,
    parameter SRCS = 1,
    parameter SRC_W = `BSR_ND_W,
    parameter SRC_DEPTH = 5,
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter QPN_W = 16,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOTS = SETS * WAYS,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter SRC_ID_W = `BSR_QPC_SRC_ID_W,
    parameter OWNER_W = `BSR_QPC_OWNER_W,
    parameter ALLOCS = `BSR_QPC_ALLOCS
) (
    input wire clk,
    input wire rst,

    input wire [SRCS-1:0] s_valid,
    output wire [SRCS-1:0] s_ready,
    input wire [SRCS*SRC_W-1:0] s_data,

    input wire replay_valid,
    output wire replay_ready,
    input wire [`BSR_CI_W-1:0] replay_item,
    input wire [WAIT_W-1:0] replay_entry,
    input wire [WAY_W-1:0] replay_way,

    input wire [SRCS-1:0] src_commit,
    input wire [SRCS-1:0] src_refuse,
    input wire [SRCS-1:0] src_owner_wait,
    input wire [(1<<OWNER_W)-1:0] owner_room,
    input wire src_unblock,

    // replay room per owner code, and the replays that the lane holds
    input  wire [  (1<<OWNER_W)-1:0] replay_room_two,
    input  wire [  (1<<OWNER_W)-1:0] replay_room_three,
    output reg  [3*(1<<OWNER_W)-1:0] replay_reserved,

    input wire [SLOTS-1:0] tag_valid,
    input wire [SLOTS*TAG_W-1:0] tag_value,
    input wire [SLOTS*`BSR_QPS_W-1:0] tag_state,

    input wire tw_valid,
    input wire [SET_W-1:0] tw_set,
    input wire [WAY_W-1:0] tw_way,
    input wire tw_tag_valid,
    input wire [TAG_W-1:0] tw_tag,
    input wire [`BSR_QPS_W-1:0] tw_state,
    input wire sw_valid,
    input wire [SLOT_BITS-1:0] sw_slot,
    input wire [`BSR_QPS_W-1:0] sw_state,

    input wire [WAITS-1:0] entry_valid,
    input wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    input wire [WAITS-1:0] entry_close,
    input wire [ALLOCS-1:0] alloc_valid,
    input wire [ALLOCS*WAIT_W-1:0] alloc_entry,
    input wire [ALLOCS*`BSR_QPN_W-1:0] alloc_qpn,

    output wire s3_valid,
    output wire [`BSR_CI_W-1:0] s3_item,
    output wire [SRC_ID_W-1:0] s3_src,
    output wire s3_current,
    output wire s3_replay,
    output wire [WAIT_W-1:0] s3_entry,
    output wire [WAY_W-1:0] s3_way,
    output wire [OWNER_W-1:0] s3_owner,
    output wire s3_qpn_high,
    output wire [WAYS-1:0] s3_hit,
    output wire [WAYS*`BSR_QPS_W-1:0] s3_state,
    output wire [WAITS-1:0] s3_match,
    input wire s3_done
);

  localparam QPS_W = `BSR_QPS_W;
  localparam HI_W = SET_W / 2;
  localparam LO_W = SET_W - HI_W;
  localparam ROWS = 1 << HI_W;
  localparam ROW_W = WAYS * (1 + TAG_W + QPS_W);
  localparam WAY_ENTRY_W = 1 + TAG_W + QPS_W;

  localparam [OWNER_W-1:0] OWNER_TX = 3'd0;
  localparam [OWNER_W-1:0] OWNER_RX = 3'd1;
  localparam [OWNER_W-1:0] OWNER_COMP = 3'd2;
  localparam [OWNER_W-1:0] OWNER_CC = 3'd3;
  localparam [OWNER_W-1:0] OWNER_CQ = 3'd4;
  localparam [OWNER_W-1:0] OWNER_NONE = 3'd7;

  integer i;
  integer w;
  integer r;

  // owning unit of an item
  function [OWNER_W-1:0] owner_of;
    input net;
    input [`BSR_LK_W-1:0] kind;
    input [7:0] opcode;
    begin
      if (net) begin
        if (opcode == `BSR_OP_CNP) begin
          owner_of = OWNER_CC;
        end else if (opcode >= `BSR_OP_READ_RESP_FIRST && opcode <= `BSR_OP_ATOMIC_ACK) begin
          owner_of = OWNER_COMP;
        end else begin
          owner_of = OWNER_RX;
        end
      end else begin
        case (kind)
          `BSR_LK_SQ_DB, `BSR_LK_GRANT, `BSR_LK_REWIND, `BSR_LK_CREDIT, `BSR_LK_ADVANCE,
              `BSR_LK_FLUSH:
          owner_of = OWNER_TX;
          `BSR_LK_RQ_DB, `BSR_LK_RQ_FLUSH: owner_of = OWNER_RX;
          `BSR_LK_TIMER, `BSR_LK_QPERR: owner_of = OWNER_COMP;
          `BSR_LK_CQ: owner_of = OWNER_CQ;
          `BSR_LK_CE: owner_of = OWNER_CC;
          default: owner_of = OWNER_NONE;
        endcase
      end
    end
  endfunction

  // source buffers
  wire [SRCS-1:0] issue_valid;
  wire [SRCS*SRC_W-1:0] issue_data;
  wire [SRCS-1:0] issue_epoch;
  wire [SRCS-1:0] issue_take;
  wire [SRCS-1:0] grant;
  wire advance;
  wire [SRCS-1:0] unused_blocked;

  // owner queue that each source waits for after an owner refusal
  reg [SRCS-1:0] owner_wait_reg;
  reg [OWNER_W*SRCS-1:0] wait_owner_reg;
  wire [OWNER_W-1:0] s3_owner_code;
  wire [SRCS-1:0] src_unblock_any;
  wire [SRCS-1:0] src_refuse_any = src_refuse | src_owner_wait;

  genvar g;
  generate
    for (g = 0; g < SRCS; g = g + 1) begin : g_src
      assign src_unblock_any[g] = src_unblock ||
          (owner_wait_reg[g] && owner_room[wait_owner_reg[g*OWNER_W+:OWNER_W]]);

      always @(posedge clk) begin
        if (rst) begin
          owner_wait_reg[g] <= 1'b0;
        end else if (src_refuse_any[g]) begin
          owner_wait_reg[g] <= src_owner_wait[g];
        end else if (src_unblock_any[g]) begin
          owner_wait_reg[g] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (src_owner_wait[g]) begin
          wait_owner_reg[g*OWNER_W+:OWNER_W] <= s3_owner_code;
        end
      end

      bsr_qpc_srcbuf #(
          .WIDTH(SRC_W),
          .DEPTH(SRC_DEPTH)
      ) u_buf (
          .clk(clk),
          .rst(rst),
          .s_valid(s_valid[g]),
          .s_ready(s_ready[g]),
          .s_data(s_data[g*SRC_W+:SRC_W]),
          .issue_valid(issue_valid[g]),
          .issue_data(issue_data[g*SRC_W+:SRC_W]),
          .issue_epoch(issue_epoch[g]),
          .issue_take(issue_take[g]),
          .commit(src_commit[g]),
          .refuse(src_refuse_any[g]),
          .unblock(src_unblock_any[g]),
          .blocked(unused_blocked[g])
      );
    end
  endgenerate

  // stage registers
  reg [3:0] valid_reg;
  reg [`BSR_CI_W-1:0] item_reg[0:3];
  reg [SRC_ID_W-1:0] src_reg[0:3];
  reg [3:0] epoch_reg;
  reg [3:0] replay_reg;
  reg [WAIT_W-1:0] entry_reg[0:3];
  reg [WAY_W-1:0] way_reg[0:3];
  reg [OWNER_W-1:0] owner_reg[0:3];
  reg [3:0] qpn_high_reg;

  // Admit a replay only into room that nothing else can take, so that a
  // replayed item never waits at S3. The room needed is one more when S3
  // holds a new item for the same owner, which may push in this cycle.
  wire [OWNER_W-1:0] replay_owner = owner_of(
      replay_item[`BSR_CI_NET], replay_item[`BSR_CI_KIND], replay_item[`BSR_PH_OPCODE]
  );
  wire s3_new_same = valid_reg[3] && !replay_reg[3] && owner_reg[3] == replay_owner;
  wire replay_room = replay_owner == OWNER_NONE ||
      (s3_new_same ? replay_room_three[replay_owner] : replay_room_two[replay_owner]);
  wire replay_go = replay_valid && replay_room;

  assign issue_take   = (advance && !replay_go) ? grant : {SRCS{1'b0}};
  assign replay_ready = advance && replay_go && !rst;

  // count the replays in the lane per owner
  integer o;
  always @(*) begin
    replay_reserved = {3 * (1 << OWNER_W) {1'b0}};
    for (o = 0; o < (1 << OWNER_W); o = o + 1) begin
      for (i = 0; i < 4; i = i + 1) begin
        if (valid_reg[i] && replay_reg[i] && owner_reg[i] == o[OWNER_W-1:0]) begin
          replay_reserved[o*3+:3] = replay_reserved[o*3+:3] + 3'd1;
        end
      end
    end
  end

  bsr_arb_rr #(
      .N(SRCS)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(issue_valid),
      .accept(advance && !replay_go),
      .grant(grant)
  );

  // pick the new item
  reg new_valid;
  reg [`BSR_CI_W-1:0] new_item;
  reg [SRC_ID_W-1:0] new_src;
  reg new_epoch;
  reg new_qpn_high;
  reg [SRC_W-1:0] granted_data;
  reg [`BSR_ND_W-1:0] granted_wide;
  reg [`BSR_WIRE_QPN_W-1:0] wire_qpn;

  always @(*) begin
    granted_data = {SRC_W{1'b0}};
    new_src = {SRC_ID_W{1'b0}};
    new_epoch = 1'b0;
    for (i = 0; i < SRCS; i = i + 1) begin
      if (grant[i]) begin
        granted_data = issue_data[i*SRC_W+:SRC_W];
        new_src = i[SRC_ID_W-1:0];
        new_epoch = issue_epoch[i];
      end
    end

    new_item = {`BSR_CI_W{1'b0}};
    new_qpn_high = 1'b0;
    granted_wide = {`BSR_ND_W{1'b0}};
    granted_wide[SRC_W-1:0] = granted_data;
    wire_qpn = granted_wide[`BSR_PH_QPN];
    if (replay_go) begin
      new_item = replay_item;
    end else if (NET != 0) begin
      new_item[`BSR_CI_NET] = 1'b1;
      new_item[`BSR_CI_BODY] = granted_wide;
      new_item[`BSR_CI_QPN] = wire_qpn[`BSR_QPN_W-1:0];
      new_qpn_high = |wire_qpn[`BSR_WIRE_QPN_W-1:`BSR_QPN_W];
    end else begin
      new_item[`BSR_CI_KIND] = granted_wide[`BSR_LI_KIND];
      new_item[`BSR_CI_QPN] = granted_wide[`BSR_LI_QPN];
      new_item[`BSR_LI_BODY_W-1:0] = granted_wide[`BSR_LI_BODY];
    end
    new_valid = replay_go || (|grant);
  end

  reg [ROW_W-1:0] cand_reg[0:ROWS-1];
  reg [ROW_W-1:0] cand_next[0:ROWS-1];
  reg [WAYS-1:0] hit_reg[2:3];
  reg [WAYS-1:0] hit_next[2:3];
  reg [WAYS*QPS_W-1:0] state_reg[2:3];
  reg [WAYS*QPS_W-1:0] state_next[2:3];
  reg [WAITS-1:0] match_reg[2:3];
  reg [WAITS-1:0] match_next[2:3];

  assign advance = !valid_reg[3] || s3_done;

  wire [`BSR_QPN_W-1:0] qpn_of_s0 = item_reg[0][`BSR_CI_QPN];
  wire [`BSR_QPN_W-1:0] qpn_of_s1 = item_reg[1][`BSR_CI_QPN];
  wire [`BSR_QPN_W-1:0] qpn_of_s2 = item_reg[2][`BSR_CI_QPN];
  wire [`BSR_QPN_W-1:0] qpn_of_s3 = item_reg[3][`BSR_CI_QPN];
  wire [LO_W-1:0] lo_of_s0 = qpn_of_s0[LO_W-1:0];
  wire unused_s0 = &{1'b0, qpn_of_s0[`BSR_QPN_W-1:LO_W]};
  wire [SET_W-1:0] set_of_s1 = qpn_of_s1[SET_W-1:0];
  wire [SET_W-1:0] set_of_s2 = qpn_of_s2[SET_W-1:0];
  wire [SET_W-1:0] set_of_s3 = qpn_of_s3[SET_W-1:0];
  wire [TAG_W-1:0] tag_of_s1 = qpn_of_s1[QPN_W-1:SET_W];
  wire [TAG_W-1:0] tag_of_s2 = qpn_of_s2[QPN_W-1:SET_W];
  wire [TAG_W-1:0] tag_of_s3 = qpn_of_s3[QPN_W-1:SET_W];
  wire [SET_W-1:0] sw_set = sw_slot[SLOT_BITS-1:WAY_W];
  wire [WAY_W-1:0] sw_way = sw_slot[WAY_W-1:0];

  // first-level set mux, with tag and state writes folded in
  reg [SET_W-1:0] row_set;
  reg [SLOT_BITS-1:0] row_slot;
  reg [ROW_W-1:0] s1_source[0:ROWS-1];

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        row_set = {r[HI_W-1:0], lo_of_s0};
        row_slot = {row_set, w[WAY_W-1:0]};
        s1_source[r][w*WAY_ENTRY_W+:WAY_ENTRY_W] = {
          tag_valid[row_slot], tag_value[row_slot*TAG_W+:TAG_W], tag_state[row_slot*QPS_W+:QPS_W]
        };
      end
    end

    for (r = 0; r < ROWS; r = r + 1) begin
      cand_next[r] = advance ? s1_source[r] : cand_reg[r];
    end

    for (r = 0; r < ROWS; r = r + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        row_set = {r[HI_W-1:0], advance ? lo_of_s0 : set_of_s1[LO_W-1:0]};
        if (sw_valid && sw_set == row_set && sw_way == w[WAY_W-1:0]) begin
          cand_next[r][w*WAY_ENTRY_W+:QPS_W] = sw_state;
        end
        if (tw_valid && tw_set == row_set && tw_way == w[WAY_W-1:0]) begin
          cand_next[r][w*WAY_ENTRY_W+:WAY_ENTRY_W] = {tw_tag_valid, tw_tag, tw_state};
        end
      end
    end
  end

  // second-level mux and tag compare
  reg [ROW_W-1:0] s1_row;
  reg [WAYS-1:0] s2_hit;
  reg [WAYS*QPS_W-1:0] s2_state;
  reg [WAITS-1:0] s2_match;
  reg [WAY_ENTRY_W-1:0] way_entry;

  always @(*) begin
    s1_row = cand_reg[set_of_s1[SET_W-1:LO_W]];
    for (w = 0; w < WAYS; w = w + 1) begin
      way_entry = s1_row[w*WAY_ENTRY_W+:WAY_ENTRY_W];
      s2_hit[w] = way_entry[WAY_ENTRY_W-1] && (way_entry[QPS_W+:TAG_W] == tag_of_s1);
      s2_state[w*QPS_W+:QPS_W] = way_entry[QPS_W-1:0];
    end
    for (i = 0; i < WAITS; i = i + 1) begin
      s2_match[i] = entry_valid[i] && (entry_qpn[i*`BSR_QPN_W+:`BSR_QPN_W] == qpn_of_s1);
    end
  end

  // keep hits, states and wait matches current in stages 2 and 3
  reg [SET_W-1:0] fold_set;
  reg [TAG_W-1:0] fold_tag;
  reg [`BSR_QPN_W-1:0] fold_qpn;
  integer stage;
  integer a;

  always @(*) begin
    if (advance) begin
      hit_next[2]   = s2_hit;
      state_next[2] = s2_state;
      match_next[2] = s2_match;
      hit_next[3]   = hit_reg[2];
      state_next[3] = state_reg[2];
      match_next[3] = match_reg[2];
    end else begin
      hit_next[2]   = hit_reg[2];
      state_next[2] = state_reg[2];
      match_next[2] = match_reg[2];
      hit_next[3]   = hit_reg[3];
      state_next[3] = state_reg[3];
      match_next[3] = match_reg[3];
    end

    // Fold this cycle's state, tag and wait-entry writes into both stages.
    // The writes are read here directly so the block stays sensitive to them.
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      if (stage == 2) begin
        fold_set = advance ? set_of_s1 : set_of_s2;
        fold_tag = advance ? tag_of_s1 : tag_of_s2;
        fold_qpn = advance ? qpn_of_s1 : qpn_of_s2;
      end else begin
        fold_set = advance ? set_of_s2 : set_of_s3;
        fold_tag = advance ? tag_of_s2 : tag_of_s3;
        fold_qpn = advance ? qpn_of_s2 : qpn_of_s3;
      end
      if (sw_valid && sw_set == fold_set) begin
        state_next[stage][sw_way*QPS_W+:QPS_W] = sw_state;
      end
      if (tw_valid && tw_set == fold_set) begin
        hit_next[stage][tw_way] = tw_tag_valid && (tw_tag == fold_tag);
        state_next[stage][tw_way*QPS_W+:QPS_W] = tw_state;
      end
      match_next[stage] = match_next[stage] & ~entry_close;
      for (a = 0; a < ALLOCS; a = a + 1) begin
        if (alloc_valid[a] && alloc_qpn[a*`BSR_QPN_W+:`BSR_QPN_W] == fold_qpn) begin
          match_next[stage][alloc_entry[a*WAIT_W+:WAIT_W]] = 1'b1;
        end
      end
    end
  end

  // advance the lane
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 4'b0000;
    end else if (advance) begin
      valid_reg <= {valid_reg[2:0], new_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      item_reg[0] <= new_item;
      src_reg[0] <= new_src;
      epoch_reg[0] <= new_epoch;
      replay_reg[0] <= replay_go;
      entry_reg[0] <= replay_entry;
      way_reg[0] <= replay_way;
      owner_reg[0] <= owner_of(
          new_item[`BSR_CI_NET], new_item[`BSR_CI_KIND], new_item[`BSR_PH_OPCODE]
      );
      qpn_high_reg[0] <= new_qpn_high;
      for (i = 1; i < 4; i = i + 1) begin
        item_reg[i] <= item_reg[i-1];
        src_reg[i] <= src_reg[i-1];
        epoch_reg[i] <= epoch_reg[i-1];
        replay_reg[i] <= replay_reg[i-1];
        entry_reg[i] <= entry_reg[i-1];
        way_reg[i] <= way_reg[i-1];
        owner_reg[i] <= owner_reg[i-1];
        qpn_high_reg[i] <= qpn_high_reg[i-1];
      end
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      cand_reg[r] <= cand_next[r];
    end
    for (i = 2; i < 4; i = i + 1) begin
      hit_reg[i]   <= hit_next[i];
      state_reg[i] <= state_next[i];
      match_reg[i] <= match_next[i];
    end
  end

  // stage 3 outputs
  reg current_epoch;
  always @(*) begin
    current_epoch = 1'b0;
    for (i = 0; i < SRCS; i = i + 1) begin
      if (src_reg[3] == i[SRC_ID_W-1:0]) begin
        current_epoch = issue_epoch[i];
      end
    end
  end

  assign s3_valid = valid_reg[3];
  assign s3_item = item_reg[3];
  assign s3_src = src_reg[3];
  assign s3_current = replay_reg[3] || (epoch_reg[3] == current_epoch);
  assign s3_replay = replay_reg[3];
  assign s3_entry = entry_reg[3];
  assign s3_way = way_reg[3];
  assign s3_owner = owner_reg[3];
  assign s3_owner_code = owner_reg[3];
  assign s3_qpn_high = qpn_high_reg[3];
  assign s3_hit = hit_reg[3];
  assign s3_state = state_reg[3];
  assign s3_match = match_reg[3];

endmodule
