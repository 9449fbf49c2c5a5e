// Receive WQE fetch

`include "bsr_defs.vh"

module bsr_resp_rx_fetch #(
    parameter NUM_FETCH   = 256,
    parameter BEAT_DEPTH  = 512,
    parameter QUEUE_DEPTH = 8,
    parameter IN_FLIGHT   = 3,
    parameter COUNT_W     = 4,
    parameter EPOCH_W     = 4,
    parameter RQ_WINDOW   = 8,
    parameter POOL_W      = 9,
    parameter ENTRY_W     = 193,
    parameter EV_DATA_W   = 256
) (
    input wire clk,
    input wire rst,

    // fetch requests from the execute stage
    input wire s_fetch_valid,
    input wire s_fetch_is_srq,
    input wire [`BSR_SLOT_W-1:0] s_fetch_slot,
    input wire [`BSR_SRQN_W-1:0] s_fetch_srqn,
    input wire [`BSR_QPN_W-1:0] s_fetch_qpn,
    input wire [EPOCH_W-1:0] s_fetch_epoch,
    input wire [`BSR_ADDR_W-1:0] s_fetch_base,
    input wire [`BSR_RX_LOG_W-1:0] s_fetch_log,
    input wire [`BSR_IDX_W-1:0] s_fetch_index,
    input wire [COUNT_W-1:0] s_fetch_count,
    output wire room,

    // host reads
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

    // pool entries for RQ WQEs
    output wire alloc,
    input wire [POOL_W-1:0] alloc_index,
    output wire pool_we,
    output wire [POOL_W-1:0] pool_windex,
    output wire [ENTRY_W-1:0] pool_wdata,

    // arrivals, one WQE of an SRQ or one RQ read each
    output wire m_arrive_valid,
    input wire m_arrive_ready,
    output wire m_arrive_is_srq,
    output wire [`BSR_SLOT_W-1:0] m_arrive_slot,
    output wire [`BSR_SRQN_W-1:0] m_arrive_srqn,
    output wire [EV_DATA_W-1:0] m_arrive_data
);

  localparam TAG_W = (NUM_FETCH > 1) ? $clog2(NUM_FETCH) : 1;
  localparam IDX_W = `BSR_IDX_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam SLOT_W = `BSR_SLOT_W;
  localparam SRQN_W = `BSR_SRQN_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam WQE_W = 192;
  localparam WQE_BITS = 8 * `BSR_RQ_WQE_BYTES;
  localparam LANE_W = `BSR_BEAT_LOG2 - 5;
  localparam LANES = 1 << LANE_W;
  localparam BEAT_W = COUNT_W - LANE_W;
  localparam BUF_W = LANES * WQE_W;
  localparam REQ_W = 1 + SLOT_W + SRQN_W + QPN_W + EPOCH_W + ADDR_W + 5 + IDX_W + COUNT_W;
  localparam META_W = 1 + SLOT_W + SRQN_W + QPN_W + EPOCH_W + IDX_W + 2 * LANE_W;
  localparam BEATQ_W = TAG_W + BEAT_W + 2 + BUF_W;
  localparam CREDIT_W = $clog2(BEAT_DEPTH + 1);
  localparam PAGE_ENTRIES_W = 7;
  localparam [TAG_W:0] TAG_COUNT = NUM_FETCH[TAG_W:0];
  localparam [CREDIT_W-1:0] BEAT_COUNT = BEAT_DEPTH[CREDIT_W-1:0];
  localparam [LANE_W-1:0] LAST_LANE = LANES - 1;
  localparam POS_W = $clog2(RQ_WINDOW);
  localparam MAP_W = RQ_WINDOW * POOL_W;
  localparam RUN_W = RQ_WINDOW + MAP_W;

  integer i;

  // request queue
  wire queue_valid;
  wire queue_ready;
  wire [REQ_W-1:0] queue_data;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  bsr_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_fetch_valid),
      .s_ready(),
      .s_data({
        s_fetch_is_srq,
        s_fetch_slot,
        s_fetch_srqn,
        s_fetch_qpn,
        s_fetch_epoch,
        s_fetch_base,
        s_fetch_log,
        s_fetch_index,
        s_fetch_count
      }),
      .m_valid(queue_valid),
      .m_ready(queue_ready),
      .m_data(queue_data),
      .count(queue_count)
  );

  assign room = queue_count <= QUEUE_DEPTH - IN_FLIGHT;

  wire q_is_srq;
  wire [SLOT_W-1:0] q_slot;
  wire [SRQN_W-1:0] q_srqn;
  wire [QPN_W-1:0] q_qpn;
  wire [EPOCH_W-1:0] q_epoch;
  wire [ADDR_W-1:0] q_base;
  wire [4:0] q_log;
  wire [IDX_W-1:0] q_index;
  wire [COUNT_W-1:0] q_count;

  assign {q_is_srq, q_slot, q_srqn, q_qpn, q_epoch, q_base, q_log, q_index, q_count} = queue_data;

  // cursor over the head request, which may be split into several reads
  reg cur_valid_reg;
  reg cur_is_srq_reg;
  reg [SLOT_W-1:0] cur_slot_reg;
  reg [SRQN_W-1:0] cur_srqn_reg;
  reg [QPN_W-1:0] cur_qpn_reg;
  reg [EPOCH_W-1:0] cur_epoch_reg;
  reg [ADDR_W-1:0] cur_base_reg;
  reg [IDX_W-1:0] cur_mask_reg;
  reg [IDX_W:0] cur_size_reg;
  reg [IDX_W-1:0] cur_index_reg;
  reg [IDX_W-1:0] cur_pos_reg;
  reg [COUNT_W-1:0] cur_count_reg;

  // read being addressed, then read being requested
  reg piece_valid_reg;
  reg [32:0] piece_addr_low_reg;
  reg [ADDR_W-33:0] piece_addr_high_reg;
  reg [COUNT_W-1:0] piece_count_reg;
  reg [LANE_W-1:0] piece_lane_reg;
  reg [META_W-1:0] piece_meta_reg;
  reg req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg;
  reg [COUNT_W-1:0] req_count_reg;
  reg [TAG_W-1:0] req_tag_reg;

  // size the next read: stop at the ring's end and at the next 4 KB boundary
  wire [IDX_W:0] ring_left = cur_size_reg - {1'b0, cur_pos_reg};
  wire [PAGE_ENTRIES_W-1:0] page_pos = cur_base_reg[11:5] + cur_pos_reg[PAGE_ENTRIES_W-1:0];
  wire [PAGE_ENTRIES_W:0] page_left = {1'b1, {PAGE_ENTRIES_W{1'b0}}} - {1'b0, page_pos};
  wire cut_ring = ring_left < {{(IDX_W + 1 - COUNT_W) {1'b0}}, cur_count_reg};
  wire cut_page = page_left < {{(PAGE_ENTRIES_W + 1 - COUNT_W) {1'b0}}, cur_count_reg};
  wire ring_first = ring_left[PAGE_ENTRIES_W:0] <= page_left;
  wire [COUNT_W-1:0] ring_count = ring_left[COUNT_W-1:0];
  wire [COUNT_W-1:0] page_count = page_left[COUNT_W-1:0];
  wire [COUNT_W-1:0] piece_count = (cut_ring && (!cut_page || ring_first)) ? ring_count :
      cut_page ? page_count : cur_count_reg;
  wire piece_last = piece_count == cur_count_reg;
  wire [32:0] piece_addr_low = {1'b0, cur_base_reg[31:0]} + {12'd0, cur_pos_reg, 5'd0};
  wire [LANE_W-1:0] piece_lane = cur_base_reg[`BSR_BEAT_LOG2-1:5] + cur_pos_reg[LANE_W-1:0];
  wire [LANE_W-1:0] piece_end_lane = piece_lane + piece_count[LANE_W-1:0] - 1'b1;

  // beats the read returns, from its first lane and its WQE count
  wire [COUNT_W:0] piece_span = {{(COUNT_W + 1 - LANE_W) {1'b0}}, piece_lane_reg} +
      {1'b0, piece_count_reg} - 1'b1;
  wire [CREDIT_W-1:0] piece_beats = {{(CREDIT_W - COUNT_W - 1 + LANE_W) {1'b0}},
      piece_span[COUNT_W:LANE_W]} + 1'b1;
  wire unused_span = &{1'b0, piece_span[LANE_W-1:0]};

  // read tags: fresh ones from a counter after reset, then recycled ones
  reg [TAG_W:0] tag_fresh_reg;
  wire tag_fresh_left = tag_fresh_reg < TAG_COUNT;
  wire tag_free_valid;
  wire [TAG_W-1:0] tag_free_head;
  wire tag_avail = tag_fresh_left || tag_free_valid;
  wire [TAG_W-1:0] alloc_tag = tag_fresh_left ? tag_fresh_reg[TAG_W-1:0] : tag_free_head;
  wire tag_release;
  wire [TAG_W-1:0] tag_release_tag;

  // beat buffer places not promised to a read in flight
  reg [CREDIT_W-1:0] beat_credit_reg;
  wire beat_pop;

  // move the pipeline
  wire req_free = !req_valid_reg || m_rd_req_ready;
  wire piece_move = piece_valid_reg && req_free && tag_avail && beat_credit_reg >= piece_beats;
  wire piece_free = !piece_valid_reg || piece_move;
  wire issue = cur_valid_reg && piece_free;
  wire cur_load = !cur_valid_reg || (issue && piece_last);

  assign queue_ready = queue_valid && cur_load;

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg   <= 1'b0;
      piece_valid_reg <= 1'b0;
      req_valid_reg   <= 1'b0;
    end else begin
      if (cur_load) begin
        cur_valid_reg <= queue_valid;
      end
      if (issue) begin
        piece_valid_reg <= 1'b1;
      end else if (piece_move) begin
        piece_valid_reg <= 1'b0;
      end
      if (piece_move) begin
        req_valid_reg <= 1'b1;
      end else if (m_rd_req_ready) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_ready) begin
      cur_is_srq_reg <= q_is_srq;
      cur_slot_reg <= q_slot;
      cur_srqn_reg <= q_srqn;
      cur_qpn_reg <= q_qpn;
      cur_epoch_reg <= q_epoch;
      cur_base_reg <= q_base;
      cur_mask_reg <= ~({IDX_W{1'b1}} << q_log);
      cur_size_reg <= {{IDX_W{1'b0}}, 1'b1} << q_log;
      cur_index_reg <= q_index;
      cur_pos_reg <= q_index & ~({IDX_W{1'b1}} << q_log);
      cur_count_reg <= q_count;
    end else if (issue) begin
      cur_index_reg <= cur_index_reg + {{(IDX_W - COUNT_W) {1'b0}}, piece_count};
      cur_pos_reg   <= (cur_pos_reg + {{(IDX_W - COUNT_W) {1'b0}}, piece_count}) & cur_mask_reg;
      cur_count_reg <= cur_count_reg - piece_count;
    end
    if (issue) begin
      piece_addr_low_reg <= piece_addr_low;
      piece_addr_high_reg <= cur_base_reg[ADDR_W-1:32];
      piece_count_reg <= piece_count;
      piece_lane_reg <= piece_lane;
      piece_meta_reg <= {
        cur_is_srq_reg,
        cur_slot_reg,
        cur_srqn_reg,
        cur_qpn_reg,
        cur_epoch_reg,
        cur_index_reg,
        piece_end_lane,
        piece_lane
      };
    end
    if (piece_move) begin
      req_addr_reg <= {
        piece_addr_high_reg + {{(ADDR_W - 33) {1'b0}}, piece_addr_low_reg[32]},
        piece_addr_low_reg[31:0]
      };
      req_count_reg <= piece_count_reg;
      req_tag_reg <= alloc_tag;
    end
  end

  assign m_rd_req_valid = req_valid_reg;
  assign m_rd_req_addr  = req_addr_reg;
  assign m_rd_req_len   = {{(`BSR_PKTLEN_W - COUNT_W - 5) {1'b0}}, req_count_reg, 5'd0};
  assign m_rd_req_tag   = {{(`BSR_DMA_TAG_W - TAG_W) {1'b0}}, req_tag_reg};

  // hand out tags
  always @(posedge clk) begin
    if (rst) begin
      tag_fresh_reg <= {(TAG_W + 1) {1'b0}};
    end else if (piece_move && tag_fresh_left) begin
      tag_fresh_reg <= tag_fresh_reg + 1'b1;
    end
  end

  bsr_fifo_ram #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_FETCH)
  ) u_tag_free (
      .clk(clk),
      .rst(rst),
      .s_valid(tag_release),
      .s_ready(),
      .s_data(tag_release_tag),
      .m_valid(tag_free_valid),
      .m_ready(piece_move && !tag_fresh_left),
      .m_data(tag_free_head),
      .count()
  );

  // promise buffer places at the request, take them back as beats leave the buffer
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, beat_pop};
  wire [CREDIT_W-1:0] credit_taken = piece_move ? piece_beats : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      beat_credit_reg <= BEAT_COUNT;
    end else begin
      beat_credit_reg <= beat_credit_reg + credit_back - credit_taken;
    end
  end

  // read fields by tag
  wire [ TAG_W-1:0] beat_head_tag;
  wire [META_W-1:0] meta_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_FETCH),
      .WIDTH(META_W)
  ) u_meta_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(piece_move),
      .wr_addr(alloc_tag),
      .wr_data(piece_meta_reg),
      .rd_en(beat_pop),
      .rd_addr(beat_head_tag),
      .rd_data(meta_rdata)
  );

  // count the beats of each read as they return
  wire [TAG_W-1:0] rd_tag = s_rd_tag[TAG_W-1:0];
  reg [BEAT_W-1:0] beat_count_reg[0:NUM_FETCH-1];

  always @(posedge clk) begin
    if (piece_move) begin
      beat_count_reg[alloc_tag] <= {BEAT_W{1'b0}};
    end
    if (s_rd_valid) begin
      beat_count_reg[rd_tag] <= beat_count_reg[rd_tag] + 1'b1;
    end
  end

  // keep each returned beat, WQE lanes only
  reg [BUF_W-1:0] rd_lanes;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      rd_lanes[i*WQE_W+:WQE_W] = s_rd_data[i*WQE_BITS+:WQE_W];
    end
  end

  // Beats are kept in arrival order. Every read has its places promised before it issues,
  // so the buffer never holds back read data.
  wire beat_head_valid;
  wire [BEATQ_W-1:0] beat_head;

  bsr_fifo_ram #(
      .WIDTH(BEATQ_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rd_valid),
      .s_ready(),
      .s_data({rd_tag, beat_count_reg[rd_tag], s_rd_err, s_rd_last, rd_lanes}),
      .m_valid(beat_head_valid),
      .m_ready(beat_pop),
      .m_data(beat_head),
      .count()
  );

  assign beat_head_tag = beat_head[BEATQ_W-1-:TAG_W];

  // beat waiting for its read fields
  reg a_valid_reg;
  reg [TAG_W-1:0] a_tag_reg;
  reg [BEAT_W-1:0] a_beat_reg;
  reg a_err_reg;
  reg a_last_reg;
  reg [BUF_W-1:0] a_lanes_reg;
  reg a_run_hit_reg;
  reg [RUN_W-1:0] a_run_hit_data_reg;

  // beat whose WQEs leave one per cycle
  reg b_valid_reg;
  reg [TAG_W-1:0] b_tag_reg;
  reg b_err_reg;
  reg b_last_reg;
  reg [BUF_W-1:0] b_lanes_reg;
  reg b_is_srq_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg [SRQN_W-1:0] b_srqn_reg;
  reg [QPN_W-1:0] b_qpn_reg;
  reg [EPOCH_W-1:0] b_epoch_reg;
  reg [IDX_W-1:0] b_first_reg;
  reg [IDX_W-1:0] b_index_reg;
  reg [LANE_W-1:0] b_lane_reg;
  reg [LANE_W-1:0] b_end_lane_reg;
  reg [RQ_WINDOW-1:0] b_mask_reg;
  reg [MAP_W-1:0] b_map_reg;

  reg out_valid_reg;
  reg out_is_srq_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [SRQN_W-1:0] out_srqn_reg;
  reg [QPN_W-1:0] out_qpn_reg;
  reg [EPOCH_W-1:0] out_epoch_reg;
  reg [IDX_W-1:0] out_index_reg;
  reg out_err_reg;
  reg [WQE_W-1:0] out_wqe_reg;

  wire meta_is_srq;
  wire [SLOT_W-1:0] meta_slot;
  wire [SRQN_W-1:0] meta_srqn;
  wire [QPN_W-1:0] meta_qpn;
  wire [EPOCH_W-1:0] meta_epoch;
  wire [IDX_W-1:0] meta_index;
  wire [LANE_W-1:0] meta_end_lane;
  wire [LANE_W-1:0] meta_lane;

  assign {meta_is_srq, meta_slot, meta_srqn, meta_qpn, meta_epoch, meta_index, meta_end_lane, meta_lane} = meta_rdata;

  // An SRQ WQE leaves as an arrival of its own. An RQ WQE goes into the pool here, and only
  // the last WQE of its read waits for the arrival output.
  wire out_free = !out_valid_reg || m_arrive_ready;
  wire b_rq = !b_is_srq_reg;
  wire b_beat_end = b_lane_reg == b_end_lane_reg;
  wire b_read_end = b_last_reg && b_beat_end;
  wire emit_go = b_valid_reg && (out_free || (b_rq && !b_read_end));
  wire emit_out = emit_go && (!b_rq || b_read_end);
  wire b_done = emit_go && b_beat_end;
  wire a_move = a_valid_reg && (!b_valid_reg || b_done);

  assign beat_pop = beat_head_valid && (!a_valid_reg || a_move);
  assign tag_release = b_done && b_last_reg;
  assign tag_release_tag = b_tag_reg;

  // lanes of the beat that hold WQEs of the read, and the index of lane zero
  wire [LANE_W-1:0] a_first_lane = (a_beat_reg == {BEAT_W{1'b0}}) ? meta_lane : {LANE_W{1'b0}};
  wire [LANE_W-1:0] a_end_lane = a_last_reg ? meta_end_lane : LAST_LANE;
  wire [IDX_W-1:0] a_beat_first = {{(IDX_W - COUNT_W) {1'b0}}, a_beat_reg, {LANE_W{1'b0}}} -
      {{(IDX_W - LANE_W) {1'b0}}, meta_lane};
  wire [IDX_W-1:0] a_index = meta_index + a_beat_first;

  // add the WQE at b_lane_reg to the pool entries of its read
  wire [IDX_W-1:0] b_wqe_index = b_index_reg + {{(IDX_W - LANE_W) {1'b0}}, b_lane_reg};
  wire [POS_W-1:0] b_pos = b_wqe_index[POS_W-1:0];
  reg [RQ_WINDOW-1:0] b_mask_next;
  reg [MAP_W-1:0] b_map_next;

  always @(*) begin
    b_mask_next = b_mask_reg;
    b_map_next = b_map_reg;
    b_mask_next[b_pos] = 1'b1;
    b_map_next[b_pos*POOL_W+:POOL_W] = alloc_index;
  end

  // Keep the entries of a read between its beats, by tag. A later beat of the same read may
  // read the table before the beat ahead has written it, so bypass both writes.
  wire run_we = b_done && b_rq && !b_last_reg;
  wire [RUN_W-1:0] run_rdata;
  wire a_follows_b = b_valid_reg && b_tag_reg == a_tag_reg;
  wire [RUN_W-1:0] a_run = (a_beat_reg == {BEAT_W{1'b0}}) ? {RUN_W{1'b0}} :
      a_follows_b ? {b_mask_next, b_map_next} : a_run_hit_reg ? a_run_hit_data_reg : run_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_FETCH),
      .WIDTH(RUN_W)
  ) u_run_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(run_we),
      .wr_addr(b_tag_reg),
      .wr_data({b_mask_next, b_map_next}),
      .rd_en(beat_pop),
      .rd_addr(beat_head_tag),
      .rd_data(run_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg   <= 1'b0;
      b_valid_reg   <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (beat_pop) begin
        a_valid_reg <= 1'b1;
      end else if (a_move) begin
        a_valid_reg <= 1'b0;
      end
      if (a_move) begin
        b_valid_reg <= 1'b1;
      end else if (b_done) begin
        b_valid_reg <= 1'b0;
      end
      if (emit_out) begin
        out_valid_reg <= 1'b1;
      end else if (m_arrive_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_pop) begin
      {a_tag_reg, a_beat_reg, a_err_reg, a_last_reg, a_lanes_reg} <= beat_head;
      a_run_hit_reg <= run_we && b_tag_reg == beat_head_tag;
      a_run_hit_data_reg <= {b_mask_next, b_map_next};
    end
    if (a_move) begin
      b_tag_reg <= a_tag_reg;
      b_err_reg <= a_err_reg;
      b_last_reg <= a_last_reg;
      b_lanes_reg <= a_lanes_reg;
      b_is_srq_reg <= meta_is_srq;
      b_slot_reg <= meta_slot;
      b_srqn_reg <= meta_srqn;
      b_qpn_reg <= meta_qpn;
      b_epoch_reg <= meta_epoch;
      b_first_reg <= meta_index;
      b_index_reg <= a_index;
      b_lane_reg <= a_first_lane;
      b_end_lane_reg <= a_end_lane;
      {b_mask_reg, b_map_reg} <= a_run;
    end else if (emit_go) begin
      b_lane_reg <= b_lane_reg + 1'b1;
      b_mask_reg <= b_mask_next;
      b_map_reg  <= b_map_next;
    end
  end

  // pick the WQE out of its beat
  reg [WQE_W-1:0] b_wqe;

  always @(*) begin
    b_wqe = b_lanes_reg[WQE_W-1:0];
    for (i = 0; i < LANES; i = i + 1) begin
      if (b_lane_reg == i[LANE_W-1:0]) begin
        b_wqe = b_lanes_reg[i*WQE_W+:WQE_W];
      end
    end
  end

  // write RQ WQEs into the pool
  assign alloc = emit_go && b_rq;
  assign pool_we = alloc;
  assign pool_windex = alloc_index;
  assign pool_wdata = {b_err_reg, b_wqe};

  // An RQ arrival carries the window positions and pool entries of its read in the WQE field.
  wire [WQE_W-1:0] b_run_word = {{(WQE_W - RUN_W) {1'b0}}, b_mask_next, b_map_next};

  always @(posedge clk) begin
    if (emit_out) begin
      out_is_srq_reg <= b_is_srq_reg;
      out_slot_reg <= b_slot_reg;
      out_srqn_reg <= b_srqn_reg;
      out_qpn_reg <= b_qpn_reg;
      out_epoch_reg <= b_epoch_reg;
      out_index_reg <= b_rq ? b_first_reg : b_wqe_index;
      out_err_reg <= b_err_reg;
      out_wqe_reg <= b_rq ? b_run_word : b_wqe;
    end
  end

  assign m_arrive_valid = out_valid_reg;
  assign m_arrive_is_srq = out_is_srq_reg;
  assign m_arrive_slot = out_slot_reg;
  assign m_arrive_srqn = out_srqn_reg;
  assign m_arrive_data = {
    {(EV_DATA_W - WQE_W - IDX_W - 1 - QPN_W - EPOCH_W) {1'b0}},
    out_epoch_reg,
    out_qpn_reg,
    out_err_reg,
    out_index_reg,
    out_wqe_reg
  };

endmodule
