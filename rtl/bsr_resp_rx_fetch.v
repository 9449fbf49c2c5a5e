// Receive WQE fetch

`include "bsr_defs.vh"

module bsr_resp_rx_fetch #(
    parameter NUM_FETCH   = 16,
    parameter QUEUE_DEPTH = 8,
    parameter IN_FLIGHT   = 3,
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
    input wire [`BSR_ADDR_W-1:0] s_fetch_base,
    input wire [4:0] s_fetch_log,
    input wire [`BSR_IDX_W-1:0] s_fetch_index,
    output wire room,

    // host reads
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [7:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [7:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // arrivals
    output wire m_arrive_valid,
    input wire m_arrive_ready,
    output wire m_arrive_is_srq,
    output wire [`BSR_SLOT_W-1:0] m_arrive_slot,
    output wire [`BSR_SRQN_W-1:0] m_arrive_srqn,
    output wire [EV_DATA_W-1:0] m_arrive_data
);

  localparam ENTRY_W = $clog2(NUM_FETCH);
  localparam WQE_W = 192;
  localparam WQE_BITS = 8 * `BSR_RQ_WQE_BYTES;
  localparam LANE_W = `BSR_BEAT_LOG2 - 5;
  localparam LANES = 1 << LANE_W;
  localparam REQ_W = 1 + `BSR_SLOT_W + `BSR_SRQN_W + `BSR_QPN_W + `BSR_ADDR_W + 5 + `BSR_IDX_W;

  localparam [1:0] EN_FREE = 2'd0;
  localparam [1:0] EN_BUSY = 2'd1;
  localparam [1:0] EN_DONE = 2'd2;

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
        s_fetch_base,
        s_fetch_log,
        s_fetch_index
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
  wire [`BSR_ADDR_W-1:0] q_base;
  wire [4:0] q_log;
  wire [`BSR_IDX_W-1:0] q_index;

  assign {q_is_srq, q_slot, q_srqn, q_qpn, q_base, q_log, q_index} = queue_data;

  reg [1:0] state_reg[0:NUM_FETCH-1];
  reg is_srq_reg[0:NUM_FETCH-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_FETCH-1];
  reg [`BSR_SRQN_W-1:0] srqn_reg[0:NUM_FETCH-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_FETCH-1];
  reg [`BSR_IDX_W-1:0] index_reg[0:NUM_FETCH-1];
  reg [LANE_W-1:0] lane_reg[0:NUM_FETCH-1];
  reg [WQE_W-1:0] wqe_reg[0:NUM_FETCH-1];
  reg err_reg[0:NUM_FETCH-1];

  reg req_valid_reg;
  reg [`BSR_ADDR_W-1:0] req_addr_reg;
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

  // address of the WQE in its ring
  wire [ `BSR_IDX_W-1:0] index_mask = ~({`BSR_IDX_W{1'b1}} << q_log);
  wire [ `BSR_IDX_W-1:0] ring_index = q_index & index_mask;
  wire [`BSR_ADDR_W-1:0] ring_offset = {{(`BSR_ADDR_W - `BSR_IDX_W - 5) {1'b0}}, ring_index, 5'd0};
  wire [`BSR_ADDR_W-1:0] q_addr = q_base + ring_offset;

  assign queue_ready = queue_valid && free_found && (!req_valid_reg || m_rd_req_ready);

  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg <= 1'b0;
    end else if (queue_ready) begin
      req_valid_reg <= 1'b1;
    end else if (m_rd_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queue_ready) begin
      req_addr_reg  <= q_addr;
      req_entry_reg <= free_index;
    end
  end

  assign m_rd_req_valid = req_valid_reg;
  assign m_rd_req_addr  = req_addr_reg;
  assign m_rd_req_len   = `BSR_RQ_WQE_BYTES;
  assign m_rd_req_tag   = {{(8 - ENTRY_W) {1'b0}}, req_entry_reg};

  // pick the WQE out of its beat
  wire [ENTRY_W-1:0] rd_entry = s_rd_tag[ENTRY_W-1:0];
  reg  [  WQE_W-1:0] rd_wqe;

  always @(*) begin
    rd_wqe = s_rd_data[WQE_W-1:0];
    for (i = 0; i < LANES; i = i + 1) begin
      if (lane_reg[rd_entry] == i[LANE_W-1:0]) begin
        rd_wqe = s_rd_data[i*WQE_BITS+:WQE_W];
      end
    end
  end

  // entry states
  wire arrive_take = done_found && m_arrive_ready;

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_FETCH; i = i + 1) begin
        state_reg[i] <= EN_FREE;
      end
    end else begin
      if (queue_ready) begin
        state_reg[free_index] <= EN_BUSY;
      end
      if (s_rd_valid && s_rd_last) begin
        state_reg[rd_entry] <= EN_DONE;
      end
      if (arrive_take) begin
        state_reg[done_index] <= EN_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_ready) begin
      is_srq_reg[free_index] <= q_is_srq;
      slot_reg[free_index] <= q_slot;
      srqn_reg[free_index] <= q_srqn;
      qpn_reg[free_index] <= q_qpn;
      index_reg[free_index] <= q_index;
      lane_reg[free_index] <= q_addr[`BSR_BEAT_LOG2-1:5];
      err_reg[free_index] <= 1'b0;
    end
    if (s_rd_valid) begin
      if (s_rd_err) begin
        err_reg[rd_entry] <= 1'b1;
      end
      if (s_rd_last) begin
        wqe_reg[rd_entry] <= rd_wqe;
      end
    end
  end

  assign m_arrive_valid = done_found;
  assign m_arrive_is_srq = is_srq_reg[done_index];
  assign m_arrive_slot = slot_reg[done_index];
  assign m_arrive_srqn = srqn_reg[done_index];
  assign m_arrive_data = {
    {(EV_DATA_W - WQE_W - `BSR_IDX_W - 1 - `BSR_QPN_W) {1'b0}},
    qpn_reg[done_index],
    err_reg[done_index],
    index_reg[done_index],
    wqe_reg[done_index]
  };

endmodule
