// Requester completion ordered outputs

`include "bsr_defs.vh"

module bsr_req_comp_out #(
    parameter DEPTH = 8
) (
    input wire clk,
    input wire rst,

    input wire s_ev_valid,
    input wire [`BSR_SLOT_W-1:0] s_ev_slot,
    input wire [`BSR_QPN_W-1:0] s_ev_qpn,
    input wire s_ev_order,
    input wire s_ev_cqe_valid,
    input wire [`BSR_CR_W-1:0] s_ev_cqe,
    input wire s_ev_qperr_valid,
    input wire s_ev_flush_valid,
    input wire [`BSR_IDX_W-1:0] s_ev_flush_sq_idx,
    output wire [$clog2(DEPTH+1)-1:0] ev_count,

    output wire [`BSR_SLOT_W-1:0] order_slot,
    output wire order_fresh,
    input wire order_wait,

    output wire m_cr_valid,
    input wire m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

    output wire m_flush_valid,
    input wire m_flush_ready,
    output wire [`BSR_QPN_W-1:0] m_flush_qpn,
    output wire [`BSR_IDX_W-1:0] m_flush_sq_idx,

    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn
);

  // event word
  localparam EV_SLOT = 0;
  localparam EV_QPN = EV_SLOT + `BSR_SLOT_W;
  localparam EV_ORDER = EV_QPN + `BSR_QPN_W;
  localparam EV_CQE_VALID = EV_ORDER + 1;
  localparam EV_CQE = EV_CQE_VALID + 1;
  localparam EV_QPERR = EV_CQE + `BSR_CR_W;
  localparam EV_FLUSH = EV_QPERR + 1;
  localparam EV_FLUSH_IDX = EV_FLUSH + 1;
  localparam EV_W = EV_FLUSH_IDX + `BSR_IDX_W;

  // The queue has a power-of-two depth, so that no value of its read pointer
  // points past the last entry. The room check still admits at most DEPTH
  // events to the queue and the head together.
  localparam QUEUE_DEPTH = DEPTH;
  localparam QUEUE_CW = $clog2(QUEUE_DEPTH + 1);

  wire [EV_W-1:0] in_word;
  wire [EV_W-1:0] queue_word;
  wire queue_valid;
  wire [QUEUE_CW-1:0] queue_count;
  wire head_pop;
  wire unused_ready;

  reg head_valid_reg;
  reg head_valid_next;
  reg [EV_W-1:0] head_word_reg;

  reg fresh_reg;
  reg cqe_done_reg;
  reg cqe_done_next;
  reg qperr_done_reg;
  reg qperr_done_next;
  reg flush_done_reg;
  reg flush_done_next;

  assign in_word = {
    s_ev_flush_sq_idx,
    s_ev_flush_valid,
    s_ev_qperr_valid,
    s_ev_cqe,
    s_ev_cqe_valid,
    s_ev_order,
    s_ev_qpn,
    s_ev_slot
  };

  // The head event sits in a register, so that the output ports are driven
  // from flops. An event that finds the queue empty and the head free goes
  // straight to the head.
  wire head_free = !head_valid_reg || head_pop;
  wire load_input = s_ev_valid && !queue_valid && head_free;
  wire load_queue = queue_valid && head_free;

  // Room is checked before an op enters the pipeline, so a push never meets a
  // full queue.
  bsr_fifo #(
      .WIDTH(EV_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_ev_valid && !load_input),
      .s_ready(unused_ready),
      .s_data(in_word),
      .m_valid(queue_valid),
      .m_ready(load_queue),
      .m_data(queue_word),
      .count(queue_count)
  );

  assign ev_count = queue_count + {{(QUEUE_CW - 1) {1'b0}}, head_valid_reg};

  wire [`BSR_QPN_W-1:0] head_qpn = head_word_reg[EV_QPN+:`BSR_QPN_W];
  wire head_order = head_word_reg[EV_ORDER];
  wire head_cqe = head_word_reg[EV_CQE_VALID];
  wire head_qperr = head_word_reg[EV_QPERR];
  wire head_flush = head_word_reg[EV_FLUSH];

  assign order_slot = head_word_reg[EV_SLOT+:`BSR_SLOT_W];

  // A completion request goes after the REWIND or ADVANCE of its own event
  // has been taken by the cache. The feedback table notes what the head
  // waits for in the head's first cycle and reports it from a register.
  wire cqe_pending = head_valid_reg && head_cqe && !cqe_done_reg;
  wire cqe_clear = !head_cqe || cqe_done_reg;

  assign order_fresh = fresh_reg;
  assign m_cr_valid = cqe_pending && (!head_order || (!fresh_reg && !order_wait));
  assign m_cr_data = head_word_reg[EV_CQE+:`BSR_CR_W];

  assign m_qperr_valid = head_valid_reg && head_qperr && !qperr_done_reg;
  assign m_qperr_qpn = head_qpn;

  // the flush hand-off after the last CQE
  assign m_flush_valid = head_valid_reg && head_flush && !flush_done_reg && cqe_clear;
  assign m_flush_qpn = head_qpn;
  assign m_flush_sq_idx = head_word_reg[EV_FLUSH_IDX+:`BSR_IDX_W];

  wire cqe_fire = m_cr_valid && m_cr_ready;
  wire qperr_fire = m_qperr_valid && m_qperr_ready;
  wire flush_fire = m_flush_valid && m_flush_ready;

  assign head_pop = head_valid_reg &&
      (!head_cqe || cqe_done_reg || cqe_fire) &&
      (!head_qperr || qperr_done_reg || qperr_fire) &&
      (!head_flush || flush_done_reg || flush_fire);

  // track the parts of the head event already sent
  always @(*) begin
    cqe_done_next   = cqe_done_reg || cqe_fire;
    qperr_done_next = qperr_done_reg || qperr_fire;
    flush_done_next = flush_done_reg || flush_fire;
    head_valid_next = head_valid_reg;
    if (head_pop) begin
      head_valid_next = 1'b0;
    end
    if (load_input || load_queue) begin
      head_valid_next = 1'b1;
    end
    if (head_pop) begin
      cqe_done_next   = 1'b0;
      qperr_done_next = 1'b0;
      flush_done_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_queue) begin
      head_word_reg <= queue_word;
    end else if (load_input) begin
      head_word_reg <= in_word;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      fresh_reg      <= 1'b0;
      cqe_done_reg   <= 1'b0;
      qperr_done_reg <= 1'b0;
      flush_done_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      fresh_reg      <= load_input || load_queue;
      cqe_done_reg   <= cqe_done_next;
      qperr_done_reg <= qperr_done_next;
      flush_done_reg <= flush_done_next;
    end
  end

endmodule
