// SQ and RQ flush engine

`include "bsr_defs.vh"

module bsr_cq_flush #(
    parameter RECEIVE = 0
) (
    input wire clk,
    input wire rst,

    input  wire                 s_range_valid,
    output wire                 s_range_ready,
    input  wire [`BSR_FR_W-1:0] s_range_data,

    // receive flush only: the WQE bound to a message in progress, and the SRQ event
    input wire                    s_range_bound,
    input wire [`BSR_WR_ID_W-1:0] s_range_bound_wr_id,
    input wire [  `BSR_IDX_W-1:0] s_range_bound_idx,
    input wire                    s_range_srq,

    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,

    input wire                   s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire                   s_rd_last,
    input wire                   s_rd_err,

    output wire                 m_cr_valid,
    input  wire                 m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

    // SRQ last-WQE event, raised once the requests sent ahead of it have left the wait queue
    input  wire                  cr_drained,
    output wire                  m_event_valid,
    input  wire                  m_event_ready,
    output wire [`BSR_QPN_W-1:0] m_event_qpn
);

  localparam IDX_W = `BSR_IDX_W;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam WQE_LOG = RECEIVE ? 5 : 6;
  localparam WQE_BITS = 8 << WQE_LOG;
  localparam LANES = `BSR_DATA_W / WQE_BITS;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam TAKE_W = $clog2(LANES + 1);
  localparam BUF_DEPTH = 8;
  localparam COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam REC_W = 64 + 32 + 4 + 1;
  localparam ENTRY_W = LANES * REC_W + IDX_W + TAKE_W;

  // low bits of BSR_SWQE_OPCODE, BSR_SWQE_WR_ID and BSR_SWQE_LEN, and of BSR_RWQE_WR_ID
  localparam WQE_OPCODE = 0;
  localparam WQE_WR_ID = RECEIVE ? 0 : 64;
  localparam WQE_LEN = 224;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOW = 3'd1;
  localparam [2:0] ST_SIZE = 3'd2;
  localparam [2:0] ST_ADDR = 3'd3;
  localparam [2:0] ST_REQ = 3'd4;
  localparam [2:0] ST_DATA = 3'd5;
  localparam [2:0] ST_BOUND = 3'd6;
  localparam [2:0] ST_EVENT = 3'd7;

  reg [2:0] state_reg;
  reg [`BSR_QPN_W-1:0] qpn_reg;
  reg [`BSR_CQN_W-1:0] cqn_reg;
  reg [ADDR_W-1:0] base_reg;
  reg [IDX_W-1:0] mask_reg;
  reg [IDX_W-1:0] next_reg;
  reg [IDX_W-1:0] end_reg;
  reg [3:0] count_reg;
  reg [32:0] addr_low_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [IDX_W-1:0] data_idx_reg;
  reg [3:0] data_left_reg;
  reg [LANE_W-1:0] data_lane_reg;
  reg srq_reg;
  reg [63:0] bound_wr_id_reg;
  reg [IDX_W-1:0] bound_idx_reg;

  wire [COUNT_W-1:0] buf_count;
  wire buf_in_ready;
  wire buf_valid;
  reg [TAKE_W-1:0] beat_taken;
  reg [LANES*REC_W-1:0] beat_records;

  // A new range waits for the last one's records to drain, because the
  // records leave with the QPN and CQN held here.
  assign s_range_ready = !rst && state_reg == ST_IDLE && !buf_valid;

  // size the next read: free buffer room, cut at the range end, ring end and 4 KB
  wire [IDX_W:0] ring_size = {1'b0, mask_reg} + 1'b1;
  wire [IDX_W-1:0] ring_pos = next_reg & mask_reg;
  wire [IDX_W:0] ring_left = ring_size - {1'b0, ring_pos};
  wire [IDX_W-1:0] range_left = end_reg - next_reg;
  wire [31:0] ring_offset = {16'd0, ring_pos} << WQE_LOG;
  wire [12:0] page_bytes_left = 13'd4096 - {1'b0, addr_low_reg[11:0]};
  wire [12:0] page_wqes = page_bytes_left >> WQE_LOG;
  wire [7:0] page_left = page_wqes[7:0];
  wire [COUNT_W:0] room = BUF_DEPTH[COUNT_W:0] - {1'b0, buf_count};

  reg [3:0] size;
  always @(*) begin
    size = room[3:0];
    if (range_left < {{(IDX_W - 4) {1'b0}}, size}) begin
      size = range_left[3:0];
    end
    if (ring_left < {{(IDX_W - 3) {1'b0}}, size}) begin
      size = ring_left[3:0];
    end
    if (page_left < {4'd0, size}) begin
      size = page_left[3:0];
    end
  end

  // walk the range one read at a time
  wire range_take = s_range_valid && s_range_ready;
  wire range_empty = s_range_data[`BSR_FR_FIRST] == s_range_data[`BSR_FR_END];
  wire take_bound = RECEIVE && s_range_bound;
  wire take_srq = RECEIVE && s_range_srq;
  wire req_fire = m_rd_req_valid && m_rd_req_ready;
  wire data_done = state_reg == ST_DATA && s_rd_valid && s_rd_last;
  wire bound_fire = state_reg == ST_BOUND && m_cr_ready;
  wire range_done = next_reg == end_reg;
  wire event_fire = m_event_valid && m_event_ready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (range_take && take_bound) begin
            state_reg <= ST_BOUND;
          end else if (range_take && !range_empty) begin
            state_reg <= ST_LOW;
          end else if (range_take && take_srq) begin
            state_reg <= ST_EVENT;
          end
        end
        ST_BOUND: begin
          if (bound_fire) begin
            state_reg <= !range_done ? ST_LOW : srq_reg ? ST_EVENT : ST_IDLE;
          end
        end
        ST_LOW:  state_reg <= ST_SIZE;
        ST_SIZE: begin
          if (size != 4'd0) begin
            state_reg <= ST_ADDR;
          end
        end
        ST_ADDR: state_reg <= ST_REQ;
        ST_REQ: begin
          if (req_fire) begin
            state_reg <= ST_DATA;
          end
        end
        ST_EVENT: begin
          if (event_fire) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          if (data_done) begin
            state_reg <= !range_done ? ST_LOW : srq_reg ? ST_EVENT : ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (range_take) begin
      qpn_reg <= s_range_data[`BSR_FR_QPN];
      cqn_reg <= s_range_data[`BSR_FR_CQN];
      base_reg <= s_range_data[`BSR_FR_BASE];
      mask_reg <= ({{(IDX_W - 1) {1'b0}}, 1'b1} << s_range_data[`BSR_FR_LOG]) - 1'b1;
      next_reg <= s_range_data[`BSR_FR_FIRST];
      end_reg <= s_range_data[`BSR_FR_END];
      srq_reg <= take_srq;
      bound_wr_id_reg <= s_range_bound_wr_id;
      bound_idx_reg <= s_range_bound_idx;
    end

    // Form the 64-bit address over two cycles, one 32-bit add in each. The
    // page cut needs the low sum, so it is formed first.
    if (state_reg == ST_LOW) begin
      addr_low_reg <= {1'b0, base_reg[31:0]} + {1'b0, ring_offset};
    end
    if (state_reg == ST_SIZE) begin
      count_reg <= size;
    end
    if (state_reg == ST_ADDR) begin
      addr_reg <= {base_reg[63:32] + {31'd0, addr_low_reg[32]}, addr_low_reg[31:0]};
      data_idx_reg <= next_reg;
      data_left_reg <= count_reg;
      data_lane_reg <= (LANES > 1) ? addr_low_reg[WQE_LOG+:LANE_W] : {LANE_W{1'b0}};
      next_reg <= next_reg + {{(IDX_W - 4) {1'b0}}, count_reg};
    end
    if (state_reg == ST_DATA && s_rd_valid) begin
      data_idx_reg  <= data_idx_reg + {{(IDX_W - TAKE_W) {1'b0}}, beat_taken};
      data_left_reg <= data_left_reg - {{(4 - TAKE_W) {1'b0}}, beat_taken};
      data_lane_reg <= {LANE_W{1'b0}};
    end
  end

  assign m_rd_req_valid = !rst && state_reg == ST_REQ;
  assign m_rd_req_addr  = addr_reg;
  assign m_rd_req_len   = {{(`BSR_PKTLEN_W - 4 - WQE_LOG) {1'b0}}, count_reg, {WQE_LOG{1'b0}}};
  assign m_rd_req_tag   = 8'd0;

  // unpack the WQEs of a beat
  wire [LANES*REC_W-1:0] lane_records;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      if (RECEIVE) begin : g_receive
        assign lane_records[lane*REC_W+:REC_W] = {
          s_rd_err, 36'd0, s_rd_data[lane*WQE_BITS+WQE_WR_ID+:64]
        };
      end else begin : g_send
        assign lane_records[lane*REC_W+:REC_W] = {
          s_rd_err,
          s_rd_data[lane*WQE_BITS+WQE_OPCODE+:4],
          s_rd_data[lane*WQE_BITS+WQE_LEN+:32],
          s_rd_data[lane*WQE_BITS+WQE_WR_ID+:64]
        };
      end
    end
  endgenerate

  // a read that starts inside a beat has its first WQE in a later lane
  reg [LANE_W:0] lanes_left;
  integer shift;
  integer pick;

  always @(*) begin
    lanes_left   = LANES[LANE_W:0] - {1'b0, data_lane_reg};
    beat_records = lane_records;
    for (shift = 1; shift < LANES; shift = shift + 1) begin
      if (data_lane_reg == shift[LANE_W-1:0]) begin
        beat_records = lane_records >> (shift * REC_W);
      end
    end
    if ({{(4 - LANE_W - 1) {1'b0}}, lanes_left} < data_left_reg) begin
      beat_taken = lanes_left[TAKE_W-1:0];
    end else begin
      beat_taken = data_left_reg[TAKE_W-1:0];
    end
  end

  // completion records, one beat an entry
  wire buf_push = state_reg == ST_DATA && s_rd_valid && beat_taken != {TAKE_W{1'b0}};
  wire buf_pop;
  wire [ENTRY_W-1:0] buf_head;

  bsr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk(clk),
      .rst(rst),
      .s_valid(buf_push),
      .s_ready(buf_in_ready),
      .s_data({beat_taken, data_idx_reg, beat_records}),
      .m_valid(buf_valid),
      .m_ready(buf_pop),
      .m_data(buf_head),
      .count(buf_count)
  );

  // one completion request a cycle from the head entry
  reg [LANE_W-1:0] sel_reg;
  reg [REC_W-1:0] record;
  wire [TAKE_W-1:0] head_count = buf_head[ENTRY_W-1-:TAKE_W];
  wire [IDX_W-1:0] head_idx = buf_head[LANES*REC_W+:IDX_W];
  wire record_err = record[REC_W-1];
  wire [3:0] record_op = record[REC_W-2-:4];
  wire cr_fire = m_cr_valid && m_cr_ready;
  wire [3:0] sel_wide = {{(4 - LANE_W) {1'b0}}, sel_reg};
  wire [3:0] count_wide = {{(4 - TAKE_W) {1'b0}}, head_count};
  wire head_last = sel_wide + 4'd1 == count_wide;

  always @(*) begin
    record = buf_head[REC_W-1:0];
    for (pick = 1; pick < LANES; pick = pick + 1) begin
      if (sel_reg == pick[LANE_W-1:0]) begin
        record = buf_head[pick*REC_W+:REC_W];
      end
    end
  end

  assign buf_pop = cr_fire && buf_valid && head_last;

  always @(posedge clk) begin
    if (rst) begin
      sel_reg <= {LANE_W{1'b0}};
    end else if (cr_fire && buf_valid) begin
      sel_reg <= head_last ? {LANE_W{1'b0}} : sel_reg + 1'b1;
    end
  end

  reg [7:0] cqe_opcode;
  always @(*) begin
    case (record_op)
      `BSR_WQE_WRITE, `BSR_WQE_WRITE_IMM: cqe_opcode = `BSR_CQE_OP_WRITE;
      `BSR_WQE_READ: cqe_opcode = `BSR_CQE_OP_READ;
      `BSR_WQE_CMP_SWAP: cqe_opcode = `BSR_CQE_OP_CMP_SWAP;
      `BSR_WQE_FETCH_ADD: cqe_opcode = `BSR_CQE_OP_FETCH_ADD;
      default: cqe_opcode = `BSR_CQE_OP_SEND;
    endcase
  end

  // A receive flush CQE has a BYTE_LEN of zero, like every flush of a failed read.
  reg [`BSR_CR_W-1:0] cr;
  always @(*) begin
    cr = {`BSR_CR_W{1'b0}};
    cr[`BSR_CR_CQN] = cqn_reg;
    cr[`BSR_CR_QPN] = {{(`BSR_WIRE_QPN_W - `BSR_QPN_W) {1'b0}}, qpn_reg};
    cr[`BSR_CR_STATUS] = `BSR_ST_WR_FLUSH_ERR;
    cr[`BSR_CR_WQE_IDX] = head_idx + {{(IDX_W - LANE_W) {1'b0}}, sel_reg};
    if (RECEIVE) begin
      cr[`BSR_CR_OPCODE] = `BSR_CQE_OP_RECV;
    end
    if (state_reg == ST_BOUND) begin
      cr[`BSR_CR_WR_ID]   = bound_wr_id_reg;
      cr[`BSR_CR_WQE_IDX] = bound_idx_reg;
    end else if (!record_err) begin
      cr[`BSR_CR_WR_ID] = record[63:0];
      if (!RECEIVE) begin
        cr[`BSR_CR_BYTE_LEN] = record[95:64];
        cr[`BSR_CR_OPCODE]   = cqe_opcode;
      end
    end
  end

  assign m_cr_valid = !rst && (buf_valid || state_reg == ST_BOUND);
  assign m_cr_data = cr;

  assign m_event_valid = !rst && state_reg == ST_EVENT && !buf_valid && cr_drained;
  assign m_event_qpn = qpn_reg;

  wire unused_ok = &{1'b0, buf_in_ready, ring_left[IDX_W], room[COUNT_W], s_rd_data,
      page_wqes, lanes_left, 1'b0};

endmodule
