// Responder receive state pipeline

`include "bsr_defs.vh"

module bsr_resp_rx_pipe #(
    parameter CTX_W = 612,
    parameter SRQ_W = 150,
    parameter SRQ_WINDOW = 4,
    parameter POOL_SIZE = 512,
    parameter POOL_W = 9,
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

    // refills of starved slots
    input wire s_refill_valid,
    output wire s_refill_ready,
    input wire [`BSR_SLOT_W-1:0] s_refill_slot,

    // windows given back by fenced and idle slots
    input wire s_release_valid,
    output wire s_release_ready,
    input wire [`BSR_SLOT_W-1:0] s_release_slot,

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
    output wire wb_read,
    output wire [CTX_W-1:0] wb_ctx,
    input wire [CTX_W-1:0] wb_ctx_clear,
    output wire wb_release,
    input wire rel_room,

    // downstream room for every event in flight
    input wire room,
    input wire item_room,

    // execute stage operands
    output wire ev_valid,
    output wire [`BSR_RX_KIND_W-1:0] ev_kind,
    output wire [`BSR_CI_W-1:0] ev_item,
    output wire ev_replay,
    output wire [PARK_TAG_W-1:0] ev_park_tag,
    output wire [`BSR_SLOT_W-1:0] ev_slot,
    output wire [`BSR_SRQN_W-1:0] ev_srqn,
    output wire ev_is_srq,
    output wire [EV_DATA_W-1:0] ev_data,
    output wire [`BSR_LEN_W-1:0] ev_read_span,
    output wire ev_read_empty,
    output wire [CTX_W-1:0] ev_ctx,
    output wire [SRQ_W-1:0] ev_srq,
    output wire [SRQ_WINDOW*ENTRY_W-1:0] ev_srq_window,
    output wire ev_fence,
    output wire s1_valid,
    output wire [`BSR_SLOT_W-1:0] s1_slot,
    output wire s1_refill,
    output wire s2_refill,
    output wire [CTX_W-1:0] lookup_ctx,
    input wire [`BSR_SRQN_W-1:0] lookup_srqn,

    // pool reads at S1, pool writes from the fetch unit
    input wire [POOL_W-1:0] lookup_pool_a,
    input wire [POOL_W-1:0] lookup_pool_b,
    output wire [ENTRY_W-1:0] ev_pool_a,
    output wire [ENTRY_W-1:0] ev_pool_b,
    output wire ev_pool_use_b,
    input wire pool_we,
    input wire [POOL_W-1:0] pool_windex,
    input wire [ENTRY_W-1:0] pool_wdata,

    // execute stage results
    input wire ctx_we,
    input wire [CTX_W-1:0] ctx_next,
    input wire srq_we,
    input wire [SRQ_W-1:0] srq_next,
    input wire bind_step,
    input wire srq_window_we,
    input wire [SRQ_WINDOW*ENTRY_W-1:0] srq_window_next,
    input wire fence_set,
    input wire post_fence_set,
    input wire [`BSR_SLOT_W-1:0] post_fence_slot
);

  localparam [2:0] EV_ITEM = 3'd0;
  localparam [2:0] EV_ARRIVE = 3'd1;
  localparam [2:0] EV_SRQ_DB = 3'd2;
  localparam [2:0] EV_SRQ_TW = 3'd3;
  localparam [2:0] EV_REFILL = 3'd4;
  localparam [2:0] EV_RELEASE = 3'd5;

  localparam SLOT_W = `BSR_SLOT_W;
  localparam SRQN_W = `BSR_SRQN_W;
  localparam SRQ_WORD_W = SRQ_WINDOW * ENTRY_W;

  // stage 1 and 2 registers
  reg s1_valid_reg;
  reg [2:0] s1_kind_reg;
  reg [`BSR_CI_W-1:0] s1_item_reg;
  reg s1_replay_reg;
  reg [PARK_TAG_W-1:0] s1_tag_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [SRQN_W-1:0] s1_srqn_reg;
  reg s1_is_srq_reg;
  reg [EV_DATA_W-1:0] s1_data_reg;

  reg s2_valid_reg;
  reg [2:0] s2_kind_reg;
  reg [`BSR_CI_W-1:0] s2_item_reg;
  reg s2_replay_reg;
  reg [PARK_TAG_W-1:0] s2_tag_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [SRQN_W-1:0] s2_srqn_reg;
  reg s2_is_srq_reg;
  reg [EV_DATA_W-1:0] s2_data_reg;
  reg [`BSR_LEN_W-1:0] s2_read_span_reg;
  reg s2_read_empty_reg;
  reg [CTX_W-1:0] s2_ctx_reg;
  reg s2_pool_use_b_reg;

  // last writes, for the bypasses
  reg ctx_wr_valid_reg;
  reg [SLOT_W-1:0] ctx_wr_slot_reg;
  reg [CTX_W-1:0] ctx_wr_data_reg;
  reg srq_wr_hit_reg;
  reg [SRQ_W-1:0] srq_wr_data_reg;
  reg srq_window_wr_hit_reg;
  reg [SRQ_WORD_W-1:0] srq_window_wr_data_reg;

  reg [NUM_SLOTS-1:0] fence_reg;
  reg wb_release_reg;
  reg [SLOT_W-1:0] wb_release_slot_reg;

  // choose the next event
  wire maint_busy = s_fill_valid || s_wb_valid;
  wire arrive_open = !maint_busy && !rst;
  wire admit_open = room && arrive_open;

  // An RQ arrival at S1 changes the map that an item of its slot would read the pool with at
  // S1, so hold such an item for one cycle.
  wire s1_rq_arrive = s1_valid_reg && s1_kind_reg == EV_ARRIVE && !s1_is_srq_reg;
  wire replay_held = s1_rq_arrive && s_replay_data[`BSR_CI_SLOT] == s1_slot_reg;
  wire item_held = s1_rq_arrive && s_rxreq_data[`BSR_CI_SLOT] == s1_slot_reg;
  wire take_replay = admit_open && s_replay_valid && !replay_held;

  // Take arrivals without downstream room, because they make no job and no fetch request.
  // The fetch unit frees its read tags only by delivering arrivals, so gating them on fetch
  // queue room would deadlock once every tag holds a finished read. An RQ arrival still needs
  // release queue room for the entries it may drop, and that queue drains by itself.
  wire take_arrive = arrive_open && !take_replay && s_arrive_valid && (s_arrive_is_srq || rel_room);
  wire take_refill = admit_open && !s_replay_valid && !s_arrive_valid && s_refill_valid;
  wire take_release = admit_open && !s_replay_valid && !s_arrive_valid && !s_refill_valid &&
      s_release_valid;
  wire other_open = admit_open && !s_replay_valid && !s_arrive_valid && !s_refill_valid &&
      !s_release_valid;
  wire take_tw = other_open && s_tw_srq_valid;
  wire take_db = other_open && !s_tw_srq_valid && s_db_srq_valid;
  wire take_item = other_open && item_room && !s_tw_srq_valid && !s_db_srq_valid && s_rxreq_valid &&
      !item_held;
  wire admit = take_replay || take_arrive || take_refill || take_release || take_tw || take_db ||
      take_item;

  assign s_replay_ready  = take_replay;
  assign s_arrive_ready  = take_arrive;
  assign s_refill_ready  = take_refill;
  assign s_release_ready = take_release;
  assign s_tw_srq_ready  = take_tw;
  assign s_db_srq_ready  = take_db;
  assign s_rxreq_ready   = take_item;

  wire [`BSR_CI_W-1:0] s0_item = take_replay ? s_replay_data : take_item ? s_rxreq_data :
      {`BSR_CI_W{1'b0}};
  wire [SLOT_W-1:0] s0_slot = take_arrive ? s_arrive_slot : take_refill ? s_refill_slot :
      take_release ? s_release_slot :
      (take_item || take_replay) ? s0_item[`BSR_CI_SLOT] : {SLOT_W{1'b0}};
  wire [15:0] tw_index = s_tw_srq_data[`BSR_TW_INDEX];
  wire [15:0] db_target = s_db_srq_data[`BSR_DB_TARGET];
  wire [SRQN_W-1:0] s0_srqn = take_arrive ? s_arrive_srqn : take_tw ? tw_index[SRQN_W-1:0] :
      db_target[SRQN_W-1:0];
  wire [2:0] s0_kind = take_arrive ? EV_ARRIVE : take_refill ? EV_REFILL :
      take_release ? EV_RELEASE : take_tw ? EV_SRQ_TW :
      take_db ? EV_SRQ_DB : EV_ITEM;
  wire [EV_DATA_W-1:0] tw_data = s_tw_srq_data[`BSR_TW_DATA];
  wire [EV_DATA_W-1:0] db_data = {{(EV_DATA_W - 16) {1'b0}}, s_db_srq_data[`BSR_DB_VALUE]};
  wire [EV_DATA_W-1:0] s0_data = take_arrive ? s_arrive_data : take_tw ? tw_data : db_data;

  // fill and writeback wait for an idle pipeline and room in the release queue
  wire pipe_empty = !s1_valid_reg && !s2_valid_reg && !wb_release_reg && rel_room;
  wire fill_do;
  wire [CTX_W-1:0] ctx_ram_rdata;

  bsr_slice_port #(
      .SLICE_W(SLICE_W)
  ) u_slice_port (
      .clk(clk),
      .rst(rst),
      .pipe_empty(pipe_empty),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_do),
      .fill_done(),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .wb_read(wb_read),
      .ram_rdata(ctx_ram_rdata[SLICE_W-1:0])
  );

  // Write the word back with its window cleared in the cycle after the writeback read, so a
  // second writeback of the slot can never release its pool entries twice.
  always @(posedge clk) begin
    if (rst) begin
      wb_release_reg <= 1'b0;
    end else begin
      wb_release_reg <= wb_read;
    end
  end

  always @(posedge clk) begin
    if (wb_read) begin
      wb_release_slot_reg <= s_wb_slot;
    end
  end

  assign wb_ctx = ctx_ram_rdata;
  assign wb_release = wb_release_reg;

  // context RAM
  wire maint_we = fill_do || wb_release_reg;
  wire [SLOT_W-1:0] maint_slot = fill_do ? s_fill_slot : wb_release_slot_reg;
  wire [CTX_W-1:0] maint_word = fill_do ? fill_word : wb_ctx_clear;
  wire ctx_ram_we = maint_we || (s2_valid_reg && ctx_we);
  wire [SLOT_W-1:0] ctx_ram_wslot = maint_we ? maint_slot : s2_slot_reg;
  wire [CTX_W-1:0] ctx_ram_wdata = maint_we ? maint_word : ctx_next;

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
  wire s1_by_slot = s1_kind_reg == EV_ITEM || s1_kind_reg == EV_REFILL || s1_kind_reg == EV_RELEASE;
  wire [SRQN_W-1:0] s1_srqn = s1_by_slot ? lookup_srqn : s1_srqn_reg;
  wire [SRQ_W-1:0] srq_ram_rdata;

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
  assign ev_srq = srq_wr_hit_reg ? srq_wr_data_reg :
      srq_ram_rdata;

  // receive WQE pool, read at S1 at CONS and CONS + 1
  wire pool_ram_re = s1_valid_reg && s1_kind_reg == EV_ITEM;

  // Copy B serves only an item right behind a bind of its slot, so read it only behind an
  // event of the same slot.
  wire s2_same_slot = s2_valid_reg && s2_slot_reg == s1_slot_reg;
  wire pool_ram_b_re = pool_ram_re && s2_same_slot;
  wire [SRQ_WORD_W-1:0] srq_window_rdata;

  bsr_ram_1r1w #(
      .DEPTH(POOL_SIZE),
      .WIDTH(ENTRY_W)
  ) u_pool_ram_a (
      .clk(clk),
      .rst(rst),
      .wr_en(pool_we),
      .wr_addr(pool_windex),
      .wr_data(pool_wdata),
      .rd_en(pool_ram_re),
      .rd_addr(lookup_pool_a),
      .rd_data(ev_pool_a)
  );

  bsr_ram_1r1w #(
      .DEPTH(POOL_SIZE),
      .WIDTH(ENTRY_W)
  ) u_pool_ram_b (
      .clk(clk),
      .rst(rst),
      .wr_en(pool_we),
      .wr_addr(pool_windex),
      .wr_data(pool_wdata),
      .rd_en(pool_ram_b_re),
      .rd_addr(lookup_pool_b),
      .rd_data(ev_pool_b)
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
  assign ev_srq_window = srq_window_wr_hit_reg ? srq_window_wr_data_reg : srq_window_rdata;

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
  assign ev_pool_use_b = s2_pool_use_b_reg;
  assign ev_read_span = s2_read_span_reg;
  assign ev_read_empty = s2_read_empty_reg;
  assign s1_valid = s1_valid_reg;
  assign s1_slot = s1_slot_reg;
  assign s1_refill = s1_valid_reg && s1_kind_reg == EV_REFILL;
  assign s2_refill = s2_valid_reg && s2_kind_reg == EV_REFILL;

  // Take one less than the Read's DMA length here, a stage ahead of its use. The packet count
  // then needs only a shift and a carry-in at the execute stage, which keeps a second adder
  // off the path into the context RAM write data.
  wire [`BSR_LEN_W-1:0] s1_dmalen = s1_item_reg[`BSR_PH_DMALEN];
  wire s1_read_empty = s1_dmalen == {`BSR_LEN_W{1'b0}};
  wire [`BSR_LEN_W-1:0] s1_read_span = s1_read_empty ? {`BSR_LEN_W{1'b0}} : s1_dmalen - 1'b1;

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
      s1_is_srq_reg <= take_arrive ? s_arrive_is_srq : !take_item && !take_replay && !take_refill &&
          !take_release;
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
      s2_read_span_reg <= s1_read_span;
      s2_read_empty_reg <= s1_read_empty;
      s2_ctx_reg <= s1_ctx_next;
      s2_pool_use_b_reg <= s2_same_slot && bind_step;
    end
  end

  // The SRQ bypass selects drive hundreds of multiplexers, so compare the SRQ number of the
  // write with that of the next S2 event a cycle ahead and register the hits.
  wire s2_srqn_kept = !s1_valid_reg || s1_srqn == s2_srqn_reg;

  // remember the last writes
  always @(posedge clk) begin
    if (rst) begin
      ctx_wr_valid_reg <= 1'b0;
      srq_wr_hit_reg <= 1'b0;
      srq_window_wr_hit_reg <= 1'b0;
    end else begin
      ctx_wr_valid_reg <= ctx_ram_we;
      srq_wr_hit_reg <= s2_valid_reg && srq_we && s2_srqn_kept;
      srq_window_wr_hit_reg <= s2_valid_reg && srq_window_we && s2_srqn_kept;
    end
  end

  always @(posedge clk) begin
    ctx_wr_slot_reg <= ctx_ram_wslot;
    ctx_wr_data_reg <= ctx_ram_wdata;
    srq_wr_data_reg <= srq_next;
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

endmodule
