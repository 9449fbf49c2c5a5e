// Transmit item output queues

`include "bsr_defs.vh"

module bsr_req_tx_items_out (
    input wire clk,
    input wire rst,

    // room for the operation in flight and the next one
    input  wire x_valid,
    output wire room,

    // QPs waiting on the record pool
    input  wire                  pool_push,
    output wire                  pool_in_ready,
    input  wire [`BSR_QPN_W-1:0] pool_qpn,
    output wire                  pool_out_valid,
    input  wire                  pool_pop,
    output wire [`BSR_QPN_W-1:0] pool_out_qpn,

    // session status
    input  wire                  sess_push,
    output wire                  sess_in_ready,
    input  wire [`BSR_QPN_W-1:0] sess_qpn,
    input  wire [           1:0] sess_status,
    input  wire                  sess_decline,
    output wire                  m_sess_valid,
    input  wire                  m_sess_ready,
    output wire [`BSR_QPN_W-1:0] m_sess_qpn,
    output wire [           1:0] m_sess_status,
    output wire                  m_sess_decline,

    // pin release
    input  wire                   pin_push,
    output wire                   pin_in_ready,
    input  wire [`BSR_SLOT_W-1:0] pin_slot,
    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // SQ flush ranges
    input  wire                  range_push,
    input  wire [`BSR_QPN_W-1:0] range_qpn,
    input  wire [`BSR_CQN_W-1:0] range_cqn,
    input  wire [          63:0] range_base,
    input  wire [           4:0] range_log,
    input  wire [`BSR_IDX_W-1:0] range_first,
    input  wire [`BSR_IDX_W-1:0] range_end,
    output wire                  m_range_valid,
    input  wire                  m_range_ready,
    output wire [ `BSR_FR_W-1:0] m_range_data
);

  localparam SESS_DEPTH = 8;
  localparam PIN_DEPTH = 8;
  localparam RANGE_DEPTH = 4;
  localparam POOL_DEPTH = 32;

  wire [3:0] sess_fifo_count;
  wire [3:0] pin_fifo_count;
  wire [5:0] pool_fifo_count;
  wire [2:0] range_fifo_count;
  wire range_in_ready;

  // check room for one more entry per queue
  wire room_sess = {1'b0, sess_fifo_count} + {4'd0, x_valid} < SESS_DEPTH;
  wire room_pin = {1'b0, pin_fifo_count} + {4'd0, x_valid} < PIN_DEPTH;
  wire room_range = {1'b0, range_fifo_count} + {3'd0, x_valid} < RANGE_DEPTH;

  assign room = room_sess && room_pin && room_range;

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(POOL_DEPTH)
  ) u_pool_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(pool_push),
      .s_ready(pool_in_ready),
      .s_data(pool_qpn),
      .m_valid(pool_out_valid),
      .m_ready(pool_pop),
      .m_data(pool_out_qpn),
      .count(pool_fifo_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W + 3),
      .DEPTH(SESS_DEPTH)
  ) u_sess_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(sess_push),
      .s_ready(sess_in_ready),
      .s_data({sess_decline, sess_qpn, sess_status}),
      .m_valid(m_sess_valid),
      .m_ready(m_sess_ready),
      .m_data({m_sess_decline, m_sess_qpn, m_sess_status}),
      .count(sess_fifo_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(PIN_DEPTH)
  ) u_pin_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(pin_in_ready),
      .s_data(pin_slot),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_fifo_count)
  );

  // pack the flush range
  wire [`BSR_FR_W-1:0] range_in;

  assign range_in[`BSR_FR_QPN]   = range_qpn;
  assign range_in[`BSR_FR_CQN]   = range_cqn;
  assign range_in[`BSR_FR_BASE]  = range_base;
  assign range_in[`BSR_FR_LOG]   = range_log;
  assign range_in[`BSR_FR_FIRST] = range_first;
  assign range_in[`BSR_FR_END]   = range_end;

  bsr_fifo #(
      .WIDTH(`BSR_FR_W),
      .DEPTH(RANGE_DEPTH)
  ) u_range_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(range_push),
      .s_ready(range_in_ready),
      .s_data(range_in),
      .m_valid(m_range_valid),
      .m_ready(m_range_ready),
      .m_data(m_range_data),
      .count(range_fifo_count)
  );

  // Room is checked when an operation is taken, so s_ready of the range queue is not needed.
  wire unused_ok = &{1'b0, range_in_ready, pool_fifo_count, 1'b0};

endmodule
