// Responder receive state pipeline

`include "bsr_defs.vh"

module bsr_resp_rx_pipe #(
    parameter CTX_W = 540,
    parameter SRQ_W = 150,
    parameter RQ_WINDOW = 8,
    parameter SRQ_WINDOW = 4,
    parameter ENTRY_W = 193,
    parameter EV_DATA_W = 256,
    parameter PARK_TAG_W = 6,
    parameter SLICE_W = 384,
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter NUM_SRQ = `BSR_NUM_SRQ
) (
    input wire clk,
    input wire rst,

    // items from the cache
    input wire s_rxreq_valid,
    output wire s_rxreq_ready,
    input wire [`BSR_CI_W-1:0] s_rxreq_data,

    // parked items coming back
    input wire s_replay_valid,
    output wire s_replay_ready,
    input wire [`BSR_CI_W-1:0] s_replay_data,
    input wire [PARK_TAG_W-1:0] s_replay_tag,

    // receive WQE arrivals
    input wire s_arrive_valid,
    output wire s_arrive_ready,
    input wire s_arrive_is_srq,
    input wire [`BSR_SLOT_W-1:0] s_arrive_slot,
    input wire [`BSR_SRQN_W-1:0] s_arrive_srqn,
    input wire [EV_DATA_W-1:0] s_arrive_data,

    // SRQ doorbells and table writes
    input wire s_db_srq_valid,
    output wire s_db_srq_ready,
    input wire [`BSR_DB_W-1:0] s_db_srq_data,
    input wire s_tw_srq_valid,
    output wire s_tw_srq_ready,
    input wire [`BSR_TW_W-1:0] s_tw_srq_data,

    // slice fill and writeback
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [CTX_W-1:0] fill_word,
    output wire fill_write,
    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [SLICE_W-1:0] s_wb_data,

    // downstream room for every event in flight
    input wire room,
    input wire item_room,

    // execute stage operands
    output wire ev_valid,
    output wire [1:0] ev_kind,
    output wire [`BSR_CI_W-1:0] ev_item,
    output wire ev_replay,
    output wire [PARK_TAG_W-1:0] ev_park_tag,
    output wire [`BSR_SLOT_W-1:0] ev_slot,
    output wire [`BSR_SRQN_W-1:0] ev_srqn,
    output wire ev_is_srq,
    output wire [EV_DATA_W-1:0] ev_data,
    output wire [CTX_W-1:0] ev_ctx,
    output wire [SRQ_W-1:0] ev_srq,
    output wire [RQ_WINDOW*ENTRY_W-1:0] ev_rq_window,
    output wire [SRQ_WINDOW*ENTRY_W-1:0] ev_srq_window,
    output wire ev_fence,
    output wire [CTX_W-1:0] lookup_ctx,
    input wire [`BSR_SRQN_W-1:0] lookup_srqn,

    // execute stage results
    input wire ctx_we,
    input wire [CTX_W-1:0] ctx_next,
    input wire srq_we,
    input wire [SRQ_W-1:0] srq_next,
    input wire rq_window_we,
    input wire [RQ_WINDOW*ENTRY_W-1:0] rq_window_next,
    input wire srq_window_we,
    input wire [SRQ_WINDOW*ENTRY_W-1:0] srq_window_next,
    input wire fence_set,
    input wire post_fence_set,
    input wire [`BSR_SLOT_W-1:0] post_fence_slot
);

  localparam [1:0] EV_ITEM = 2'd0;
  localparam [1:0] EV_ARRIVE = 2'd1;
  localparam [1:0] EV_SRQ_DB = 2'd2;
  localparam [1:0] EV_SRQ_TW = 2'd3;

  localparam SLOT_W = `BSR_SLOT_W;
  localparam SRQN_W = `BSR_SRQN_W;
  localparam RQ_WORD_W = RQ_WINDOW * ENTRY_W;
  localparam SRQ_WORD_W = SRQ_WINDOW * ENTRY_W;

  // maintenance access states
  localparam [1:0] MT_IDLE = 2'd0;
  localparam [1:0] MT_READ = 2'd1;
  localparam [1:0] MT_DONE = 2'd2;

  // stage 1 and 2 registers
  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [`BSR_CI_W-1:0] s1_item_reg;
  reg s1_replay_reg;
  reg [PARK_TAG_W-1:0] s1_tag_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [SRQN_W-1:0] s1_srqn_reg;
  reg s1_is_srq_reg;
  reg [EV_DATA_W-1:0] s1_data_reg;

  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [`BSR_CI_W-1:0] s2_item_reg;
  reg s2_replay_reg;
  reg [PARK_TAG_W-1:0] s2_tag_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [SRQN_W-1:0] s2_srqn_reg;
  reg s2_is_srq_reg;
  reg [EV_DATA_W-1:0] s2_data_reg;
  reg [CTX_W-1:0] s2_ctx_reg;

  // last writes, for the bypasses
  reg ctx_wr_valid_reg;
  reg [SLOT_W-1:0] ctx_wr_slot_reg;
  reg [CTX_W-1:0] ctx_wr_data_reg;
  reg srq_wr_valid_reg;
  reg [SRQN_W-1:0] srq_wr_srqn_reg;
  reg [SRQ_W-1:0] srq_wr_data_reg;
  reg rq_window_wr_valid_reg;
  reg [SLOT_W-1:0] rq_window_wr_slot_reg;
  reg [RQ_WORD_W-1:0] rq_window_wr_data_reg;
  reg srq_window_wr_valid_reg;
  reg [SRQN_W-1:0] srq_window_wr_srqn_reg;
  reg [SRQ_WORD_W-1:0] srq_window_wr_data_reg;

  reg [NUM_SLOTS-1:0] fence_reg;

  reg [1:0] fill_state_reg;
  reg [1:0] wb_state_reg;
  reg [SLICE_W-1:0] wb_data_reg;

  // choose the next event
  wire maint_busy = s_fill_valid || s_wb_valid;
  wire arrive_open = !maint_busy && !rst;
  wire admit_open = room && arrive_open;
  wire take_replay = admit_open && s_replay_valid;

  // Take arrivals without downstream room, because they make no job and no fetch request.
  // The fetch unit frees its read tags only by delivering arrivals, so gating them on fetch
  // queue room would deadlock once every tag holds a finished read.
  wire take_arrive = arrive_open && !take_replay && s_arrive_valid;
  wire take_tw = admit_open && !s_replay_valid && !s_arrive_valid && s_tw_srq_valid;
  wire take_db = admit_open && !s_replay_valid && !s_arrive_valid && !s_tw_srq_valid &&
      s_db_srq_valid;
  wire take_item = admit_open && item_room && !s_replay_valid && !s_arrive_valid &&
      !s_tw_srq_valid && !s_db_srq_valid && s_rxreq_valid;
  wire admit = take_replay || take_arrive || take_tw || take_db || take_item;

  assign s_replay_ready = take_replay;
  assign s_arrive_ready = take_arrive;
  assign s_tw_srq_ready = take_tw;
  assign s_db_srq_ready = take_db;
  assign s_rxreq_ready  = take_item;

  wire [`BSR_CI_W-1:0] s0_item = take_replay ? s_replay_data : take_item ? s_rxreq_data :
      {`BSR_CI_W{1'b0}};
  wire [SLOT_W-1:0] s0_slot = take_arrive ? s_arrive_slot :
      (take_item || take_replay) ? s0_item[`BSR_CI_SLOT] : {SLOT_W{1'b0}};
  wire [15:0] tw_index = s_tw_srq_data[`BSR_TW_INDEX];
  wire [15:0] db_target = s_db_srq_data[`BSR_DB_TARGET];
  wire [SRQN_W-1:0] s0_srqn = take_arrive ? s_arrive_srqn : take_tw ? tw_index[SRQN_W-1:0] :
      db_target[SRQN_W-1:0];
  wire [1:0] s0_kind = take_arrive ? EV_ARRIVE : take_tw ? EV_SRQ_TW : take_db ? EV_SRQ_DB :
      EV_ITEM;
  wire [EV_DATA_W-1:0] tw_data = s_tw_srq_data[`BSR_TW_DATA];
  wire [EV_DATA_W-1:0] db_data = {{(EV_DATA_W - 16) {1'b0}}, s_db_srq_data[`BSR_DB_VALUE]};
  wire [EV_DATA_W-1:0] s0_data = take_arrive ? s_arrive_data : take_tw ? tw_data : db_data;

  // context RAM
  wire pipe_empty = !s1_valid_reg && !s2_valid_reg;
  wire fill_do = s_fill_valid && fill_state_reg == MT_IDLE && pipe_empty;

  // Let a fill already written here wait beside a writeback. The cache offers both at
  // once, and other owners may take the writeback first and hold the fill until it ends.
  wire fill_pending = s_fill_valid && fill_state_reg != MT_DONE;
  wire wb_read = s_wb_valid && !fill_pending && wb_state_reg == MT_IDLE && pipe_empty;
  wire ctx_ram_we = fill_do || (s2_valid_reg && ctx_we);
  wire [SLOT_W-1:0] ctx_ram_wslot = fill_do ? s_fill_slot : s2_slot_reg;
  wire [CTX_W-1:0] ctx_ram_wdata = fill_do ? fill_word : ctx_next;
  wire [CTX_W-1:0] ctx_ram_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ctx_ram_we),
      .wr_addr(ctx_ram_wslot),
      .wr_data(ctx_ram_wdata),
      .rd_en(admit || wb_read),
      .rd_addr(wb_read ? s_wb_slot : s0_slot),
      .rd_data(ctx_ram_rdata)
  );

  assign fill_write = fill_do;

  // bypass the write made while the read was in flight
  wire [CTX_W-1:0] s1_ctx = (ctx_wr_valid_reg && ctx_wr_slot_reg == s1_slot_reg) ?
      ctx_wr_data_reg : ctx_ram_rdata;
  wire [CTX_W-1:0] s1_ctx_next = (s2_valid_reg && ctx_we && s2_slot_reg == s1_slot_reg) ?
      ctx_next : s1_ctx;

  assign lookup_ctx = s1_ctx;

  // SRQ RAM, read with the context's SRQ number
  wire [SRQN_W-1:0] s1_srqn = (s1_kind_reg == EV_ITEM) ? lookup_srqn : s1_srqn_reg;
  wire [ SRQ_W-1:0] srq_ram_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SRQ),
      .WIDTH(SRQ_W)
  ) u_srq_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s2_valid_reg && srq_we),
      .wr_addr(s2_srqn_reg),
      .wr_data(srq_next),
      .rd_en(s1_valid_reg),
      .rd_addr(s1_srqn),
      .rd_data(srq_ram_rdata)
  );

  // SRQ same-key bypass
  assign ev_srq = (srq_wr_valid_reg && srq_wr_srqn_reg == s2_srqn_reg) ? srq_wr_data_reg :
      srq_ram_rdata;

  // receive WQE windows, read at S1 and written at S2 like the SRQ RAM
  wire [ RQ_WORD_W-1:0] rq_window_rdata;
  wire [SRQ_WORD_W-1:0] srq_window_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(RQ_WORD_W)
  ) u_rq_window_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s2_valid_reg && rq_window_we),
      .wr_addr(s2_slot_reg),
      .wr_data(rq_window_next),
      .rd_en(s1_valid_reg),
      .rd_addr(s1_slot_reg),
      .rd_data(rq_window_rdata)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SRQ),
      .WIDTH(SRQ_WORD_W)
  ) u_srq_window_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s2_valid_reg && srq_window_we),
      .wr_addr(s2_srqn_reg),
      .wr_data(srq_window_next),
      .rd_en(s1_valid_reg),
      .rd_addr(s1_srqn),
      .rd_data(srq_window_rdata)
  );

  // bypass the window write made while the read was in flight
  assign ev_rq_window = (rq_window_wr_valid_reg && rq_window_wr_slot_reg == s2_slot_reg) ?
      rq_window_wr_data_reg : rq_window_rdata;
  assign ev_srq_window = (srq_window_wr_valid_reg && srq_window_wr_srqn_reg == s2_srqn_reg) ?
      srq_window_wr_data_reg : srq_window_rdata;

  assign ev_valid = s2_valid_reg;
  assign ev_kind = s2_kind_reg;
  assign ev_item = s2_item_reg;
  assign ev_replay = s2_replay_reg;
  assign ev_park_tag = s2_tag_reg;
  assign ev_slot = s2_slot_reg;
  assign ev_srqn = s2_srqn_reg;
  assign ev_is_srq = s2_is_srq_reg;
  assign ev_data = s2_data_reg;
  assign ev_ctx = s2_ctx_reg;
  assign ev_fence = fence_reg[s2_slot_reg];

  // advance the stages
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= admit;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      s1_kind_reg <= s0_kind;
      s1_item_reg <= s0_item;
      s1_replay_reg <= take_replay;
      s1_tag_reg <= s_replay_tag;
      s1_slot_reg <= s0_slot;
      s1_srqn_reg <= s0_srqn;
      s1_is_srq_reg <= take_arrive ? s_arrive_is_srq : !take_item && !take_replay;
      s1_data_reg <= s0_data;
    end
    if (s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_item_reg <= s1_item_reg;
      s2_replay_reg <= s1_replay_reg;
      s2_tag_reg <= s1_tag_reg;
      s2_slot_reg <= s1_slot_reg;
      s2_srqn_reg <= s1_srqn;
      s2_is_srq_reg <= s1_is_srq_reg;
      s2_data_reg <= s1_data_reg;
      s2_ctx_reg <= s1_ctx_next;
    end
  end

  // remember the last writes
  always @(posedge clk) begin
    if (rst) begin
      ctx_wr_valid_reg <= 1'b0;
      srq_wr_valid_reg <= 1'b0;
      rq_window_wr_valid_reg <= 1'b0;
      srq_window_wr_valid_reg <= 1'b0;
    end else begin
      ctx_wr_valid_reg <= ctx_ram_we;
      srq_wr_valid_reg <= s2_valid_reg && srq_we;
      rq_window_wr_valid_reg <= s2_valid_reg && rq_window_we;
      srq_window_wr_valid_reg <= s2_valid_reg && srq_window_we;
    end
  end

  always @(posedge clk) begin
    ctx_wr_slot_reg <= ctx_ram_wslot;
    ctx_wr_data_reg <= ctx_ram_wdata;
    srq_wr_srqn_reg <= s2_srqn_reg;
    srq_wr_data_reg <= srq_next;
    rq_window_wr_slot_reg <= s2_slot_reg;
    rq_window_wr_data_reg <= rq_window_next;
    srq_window_wr_srqn_reg <= s2_srqn_reg;
    srq_window_wr_data_reg <= srq_window_next;
  end

  // error fence, cleared when the slot is filled again
  always @(posedge clk) begin
    if (rst) begin
      fence_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (s2_valid_reg && fence_set) begin
        fence_reg[s2_slot_reg] <= 1'b1;
      end
      if (post_fence_set) begin
        fence_reg[post_fence_slot] <= 1'b1;
      end
      if (fill_do) begin
        fence_reg[s_fill_slot] <= 1'b0;
      end
    end
  end

  // fill handshake
  always @(posedge clk) begin
    if (rst) begin
      fill_state_reg <= MT_IDLE;
    end else if (!s_fill_valid) begin
      fill_state_reg <= MT_IDLE;
    end else if (fill_do) begin
      fill_state_reg <= MT_DONE;
    end
  end

  assign s_fill_ready = fill_state_reg == MT_DONE;

  // writeback read
  always @(posedge clk) begin
    if (rst) begin
      wb_state_reg <= MT_IDLE;
    end else begin
      case (wb_state_reg)
        MT_IDLE: begin
          if (wb_read) begin
            wb_state_reg <= MT_READ;
          end
        end
        MT_READ: begin
          wb_state_reg <= MT_DONE;
        end
        default: begin
          if (!s_wb_valid) begin
            wb_state_reg <= MT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wb_state_reg == MT_READ) begin
      wb_data_reg <= ctx_ram_rdata[SLICE_W-1:0];
    end
  end

  assign s_wb_ready = wb_state_reg == MT_DONE && s_wb_valid;
  assign s_wb_data  = wb_data_reg;

endmodule
