// Receive WQE fetch

`include "bsr_defs.vh"

module bsr_resp_rx_fetch #(
    parameter NUM_FETCH   = 16,
    parameter QUEUE_DEPTH = 8,
    parameter IN_FLIGHT   = 3,
    parameter COUNT_W     = 4,
    parameter EPOCH_W     = 4,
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

    // arrivals, one WQE each
    output wire m_arrive_valid,
    input wire m_arrive_ready,
    output wire m_arrive_is_srq,
    output wire [`BSR_SLOT_W-1:0] m_arrive_slot,
    output wire [`BSR_SRQN_W-1:0] m_arrive_srqn,
    output wire [EV_DATA_W-1:0] m_arrive_data
);

  localparam ENTRY_W = $clog2(NUM_FETCH);
  localparam IDX_W = `BSR_IDX_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam WQE_W = 192;
  localparam WQE_BITS = 8 * `BSR_RQ_WQE_BYTES;
  localparam LANE_W = `BSR_BEAT_LOG2 - 5;
  localparam LANES = 1 << LANE_W;
  localparam BEAT_W = COUNT_W - LANE_W;
  localparam BUF_W = LANES * WQE_W;
  localparam REQ_W = 1 + `BSR_SLOT_W + `BSR_SRQN_W + `BSR_QPN_W + EPOCH_W + ADDR_W + 5 + IDX_W +
      COUNT_W;
  localparam PAGE_ENTRIES_W = 7;

  localparam [1:0] EN_FREE = 2'd0;
  localparam [1:0] EN_BUSY = 2'd1;
  localparam [1:0] EN_DONE = 2'd2;
  localparam [1:0] EN_EMIT = 2'd3;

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
  wire [`BSR_SLOT_W-1:0] q_slot;
  wire [`BSR_SRQN_W-1:0] q_srqn;
  wire [`BSR_QPN_W-1:0] q_qpn;
  wire [EPOCH_W-1:0] q_epoch;
  wire [ADDR_W-1:0] q_base;
  wire [4:0] q_log;
  wire [IDX_W-1:0] q_index;
  wire [COUNT_W-1:0] q_count;

  assign {q_is_srq, q_slot, q_srqn, q_qpn, q_epoch, q_base, q_log, q_index, q_count} = queue_data;

  // per-read state
  reg [1:0] state_reg[0:NUM_FETCH-1];
  reg is_srq_reg[0:NUM_FETCH-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_FETCH-1];
  reg [`BSR_SRQN_W-1:0] srqn_reg[0:NUM_FETCH-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_FETCH-1];
  reg [EPOCH_W-1:0] epoch_reg[0:NUM_FETCH-1];
  reg [IDX_W-1:0] index_reg[0:NUM_FETCH-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_FETCH-1];
  reg [LANE_W-1:0] lane_reg[0:NUM_FETCH-1];
  reg [BEAT_W-1:0] beat_reg[0:NUM_FETCH-1];
  reg err_reg[0:NUM_FETCH-1];

  // cursor over the head request, which may be split into several reads
  reg cur_valid_reg;
  reg cur_is_srq_reg;
  reg [`BSR_SLOT_W-1:0] cur_slot_reg;
  reg [`BSR_SRQN_W-1:0] cur_srqn_reg;
  reg [`BSR_QPN_W-1:0] cur_qpn_reg;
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
  reg [ENTRY_W-1:0] piece_entry_reg;
  reg req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg;
  reg [COUNT_W-1:0] req_count_reg;
  reg [ENTRY_W-1:0] req_entry_reg;

  reg [ENTRY_W-1:0] free_index;
  reg free_found;
  reg [ENTRY_W-1:0] done_index;
  reg done_found;
  integer i;

  // find a free entry and a finished one
  always @(*) begin
    free_index = {ENTRY_W{1'b0}};
    free_found = 1'b0;
    done_index = {ENTRY_W{1'b0}};
    done_found = 1'b0;
    for (i = NUM_FETCH - 1; i >= 0; i = i - 1) begin
      if (state_reg[i] == EN_FREE) begin
        free_index = i[ENTRY_W-1:0];
        free_found = 1'b1;
      end
      if (state_reg[i] == EN_DONE) begin
        done_index = i[ENTRY_W-1:0];
        done_found = 1'b1;
      end
    end
  end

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

  // move the pipeline
  wire req_free = !req_valid_reg || m_rd_req_ready;
  wire piece_move = piece_valid_reg && req_free;
  wire piece_free = !piece_valid_reg || piece_move;
  wire issue = cur_valid_reg && free_found && piece_free;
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
      piece_entry_reg <= free_index;
    end
    if (piece_move) begin
      req_addr_reg <= {
        piece_addr_high_reg + {{(ADDR_W - 33) {1'b0}}, piece_addr_low_reg[32]},
        piece_addr_low_reg[31:0]
      };
      req_count_reg <= piece_count_reg;
      req_entry_reg <= piece_entry_reg;
    end
  end

  assign m_rd_req_valid = req_valid_reg;
  assign m_rd_req_addr  = req_addr_reg;
  assign m_rd_req_len   = {{(`BSR_PKTLEN_W - COUNT_W - 5) {1'b0}}, req_count_reg, 5'd0};
  assign m_rd_req_tag   = {{(8 - ENTRY_W) {1'b0}}, req_entry_reg};

  // keep each returned beat, WQE lanes only
  wire [ENTRY_W-1:0] rd_entry = s_rd_tag[ENTRY_W-1:0];
  reg  [  BUF_W-1:0] rd_lanes;

  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      rd_lanes[i*WQE_W+:WQE_W] = s_rd_data[i*WQE_BITS+:WQE_W];
    end
  end

  // emit the WQEs of a finished read one per cycle
  reg emit_active_reg;
  reg [ENTRY_W-1:0] emit_entry_reg;
  reg [COUNT_W-1:0] emit_step_reg;
  reg out_valid_reg;
  reg out_is_srq_reg;
  reg [`BSR_SLOT_W-1:0] out_slot_reg;
  reg [`BSR_SRQN_W-1:0] out_srqn_reg;
  reg [`BSR_QPN_W-1:0] out_qpn_reg;
  reg [EPOCH_W-1:0] out_epoch_reg;
  reg [IDX_W-1:0] out_index_reg;
  reg out_err_reg;
  reg [LANE_W-1:0] out_lane_reg;

  wire emit_start = !emit_active_reg && done_found;
  wire emit_go = emit_active_reg && (!out_valid_reg || m_arrive_ready);
  wire emit_last = emit_step_reg == count_reg[emit_entry_reg] - 1'b1;
  wire [COUNT_W-1:0] emit_slot = {{BEAT_W{1'b0}}, lane_reg[emit_entry_reg]} + emit_step_reg;
  wire [BEAT_W-1:0] emit_beat = emit_slot[COUNT_W-1:LANE_W];
  wire [BUF_W-1:0] buf_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_FETCH << BEAT_W),
      .WIDTH(BUF_W)
  ) u_buf_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_rd_valid),
      .wr_addr({rd_entry, beat_reg[rd_entry]}),
      .wr_data(rd_lanes),
      .rd_en(emit_go),
      .rd_addr({emit_entry_reg, emit_beat}),
      .rd_data(buf_rdata)
  );

  // entry states
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_FETCH; i = i + 1) begin
        state_reg[i] <= EN_FREE;
      end
      emit_active_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (issue) begin
        state_reg[free_index] <= EN_BUSY;
      end
      if (s_rd_valid && s_rd_last) begin
        state_reg[rd_entry] <= EN_DONE;
      end
      if (emit_start) begin
        state_reg[done_index] <= EN_EMIT;
        emit_active_reg <= 1'b1;
      end
      if (emit_go && emit_last) begin
        state_reg[emit_entry_reg] <= EN_FREE;
        emit_active_reg <= 1'b0;
      end
      if (emit_go) begin
        out_valid_reg <= 1'b1;
      end else if (m_arrive_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      is_srq_reg[free_index] <= cur_is_srq_reg;
      slot_reg[free_index] <= cur_slot_reg;
      srqn_reg[free_index] <= cur_srqn_reg;
      qpn_reg[free_index] <= cur_qpn_reg;
      epoch_reg[free_index] <= cur_epoch_reg;
      index_reg[free_index] <= cur_index_reg;
      count_reg[free_index] <= piece_count;
      lane_reg[free_index] <= piece_addr_low[`BSR_BEAT_LOG2-1:5];
      beat_reg[free_index] <= {BEAT_W{1'b0}};
      err_reg[free_index] <= 1'b0;
    end
    if (s_rd_valid) begin
      beat_reg[rd_entry] <= beat_reg[rd_entry] + 1'b1;
      if (s_rd_err) begin
        err_reg[rd_entry] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_start) begin
      emit_entry_reg <= done_index;
      emit_step_reg  <= {COUNT_W{1'b0}};
    end else if (emit_go) begin
      emit_step_reg <= emit_step_reg + 1'b1;
    end
    if (emit_go) begin
      out_is_srq_reg <= is_srq_reg[emit_entry_reg];
      out_slot_reg <= slot_reg[emit_entry_reg];
      out_srqn_reg <= srqn_reg[emit_entry_reg];
      out_qpn_reg <= qpn_reg[emit_entry_reg];
      out_epoch_reg <= epoch_reg[emit_entry_reg];
      out_index_reg <= index_reg[emit_entry_reg] + {{(IDX_W - COUNT_W) {1'b0}}, emit_step_reg};
      out_err_reg <= err_reg[emit_entry_reg];
      out_lane_reg <= emit_slot[LANE_W-1:0];
    end
  end

  // pick the WQE out of its beat
  reg [WQE_W-1:0] out_wqe;

  always @(*) begin
    out_wqe = buf_rdata[WQE_W-1:0];
    for (i = 0; i < LANES; i = i + 1) begin
      if (out_lane_reg == i[LANE_W-1:0]) begin
        out_wqe = buf_rdata[i*WQE_W+:WQE_W];
      end
    end
  end

  assign m_arrive_valid = out_valid_reg;
  assign m_arrive_is_srq = out_is_srq_reg;
  assign m_arrive_slot = out_slot_reg;
  assign m_arrive_srqn = out_srqn_reg;
  assign m_arrive_data = {
    {(EV_DATA_W - WQE_W - IDX_W - 1 - `BSR_QPN_W - EPOCH_W) {1'b0}},
    out_epoch_reg,
    out_qpn_reg,
    out_err_reg,
    out_index_reg,
    out_wqe
  };

endmodule
