// Requester completion feedback per slot

`include "bsr_defs.vh"

module bsr_req_comp_feedback #(
    parameter NUM_SLOTS  = `BSR_NUM_SLOTS,
    parameter ADV_BODY_W = 64,
    parameter REW_BODY_W = 244
) (
    input wire clk,
    input wire rst,

    input wire s_valid,
    input wire [`BSR_SLOT_W-1:0] s_slot,
    input wire [`BSR_QPN_W-1:0] s_qpn,
    input wire s_adv_valid,
    input wire [ADV_BODY_W-1:0] s_adv_body,
    input wire s_rew_valid,
    input wire [REW_BODY_W-1:0] s_rew_body,
    input wire s_credit_valid,
    input wire [`BSR_SSN_W-1:0] s_credit_ssn,
    input wire [`BSR_PSN_W-1:0] s_credit_psn,
    input wire [`BSR_RC_ORD_W-1:0] s_credit_ord,
    input wire s_pin_offer,
    output wire s_pin_keep,

    input wire [`BSR_SLOT_W-1:0] order_slot,
    input wire order_fresh,
    output wire order_wait,
    input wire [`BSR_SLOT_W-1:0] slice_slot,
    output wire slice_busy,
    output wire stage_busy,
    output wire [$clog2(NUM_SLOTS+1)-1:0] pending_count,

    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,
    input wire m_local_commit,

    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam ORD_W = `BSR_RC_ORD_W;
  localparam CREDIT_W = ORD_W + `BSR_PSN_W + `BSR_SSN_W;
  localparam FLIGHT_DEPTH = 8;
  localparam FLIGHT_CW = $clog2(FLIGHT_DEPTH + 1);

  // merge stage
  reg b_valid_reg;
  reg [SLOT_AW-1:0] b_slot_reg;
  reg [`BSR_QPN_W-1:0] b_qpn_reg;
  reg b_adv_reg;
  reg [ADV_BODY_W-1:0] b_adv_body_reg;
  reg b_rew_reg;
  reg [REW_BODY_W-1:0] b_rew_body_reg;
  reg b_credit_reg;
  reg [`BSR_SSN_W-1:0] b_credit_ssn_reg;
  reg [`BSR_PSN_W-1:0] b_credit_psn_reg;
  reg [ORD_W-1:0] b_credit_ord_reg;
  reg b_ord_forward_reg;
  reg b_keep_reg;
  reg [ORD_W-1:0] ord_last_reg;

  // pending kinds and the queued mark of each slot
  reg [NUM_SLOTS-1:0] rew_pend_reg;
  reg [NUM_SLOTS-1:0] adv_pend_reg;
  reg [NUM_SLOTS-1:0] credit_pend_reg;
  reg [NUM_SLOTS-1:0] queued_reg;
  reg [NUM_SLOTS-1:0] pin_held_reg;

  // drain stage
  reg out_valid_reg;
  reg [SLOT_AW-1:0] out_slot_reg;
  reg out_rew_reg;
  reg out_adv_reg;
  reg out_credit_reg;
  reg out_pin_reg;
  reg out_direct_reg;

  // REWIND or ADVANCE that the head completion request waits for
  reg wait_table_reg;
  reg wait_out_reg;
  reg flight_room_reg;

  // items that went straight to the drain stage
  reg [`BSR_QPN_W-1:0] direct_qpn_reg;
  reg [REW_BODY_W-1:0] direct_rew_reg;
  reg [ADV_BODY_W-1:0] direct_adv_reg;
  reg [CREDIT_W-1:0] direct_credit_reg;

  wire [ORD_W-1:0] ord_rd_data;
  wire [`BSR_QPN_W-1:0] qpn_rd_data;
  wire [ADV_BODY_W-1:0] adv_rd_data;
  wire [REW_BODY_W-1:0] rew_rd_data;
  wire [CREDIT_W-1:0] credit_rd_data;

  wire fifo_valid;
  wire [SLOT_AW-1:0] fifo_head;
  wire [COUNT_W-1:0] fifo_count;
  wire unused_order_ready;

  // slot that skips the FIFO when it is empty
  reg bypass_valid_reg;
  reg [SLOT_AW-1:0] bypass_slot_reg;

  // items handed to the cache and pins to return
  wire flight_valid;
  wire [SLOT_AW:0] flight_word;
  wire [FLIGHT_CW-1:0] flight_count;
  wire unused_flight_ready;
  wire [FLIGHT_CW-1:0] return_count;
  wire unused_return_ready;

  wire [SLOT_AW-1:0] s_index = s_slot[SLOT_AW-1:0];

  // Sum the Read and Atomic counts of merged CREDITs. The count of the push
  // just ahead is forwarded, because its RAM write lands in the cycle of
  // this push's read.
  wire b_any = b_valid_reg && (b_adv_reg || b_rew_reg || b_credit_reg);
  wire [ORD_W-1:0] ord_old = b_ord_forward_reg ? ord_last_reg : ord_rd_data;
  wire [ORD_W-1:0] ord_sum = (credit_pend_reg[b_slot_reg] ? ord_old : {ORD_W{1'b0}}) +
      b_credit_ord_reg;
  wire b_push_order = b_any && !queued_reg[b_slot_reg];

  // The oldest slot is in the bypass register when it is valid, because the
  // register is loaded only while the FIFO is empty.
  wire order_valid = bypass_valid_reg || fifo_valid;
  wire [SLOT_AW-1:0] order_head = bypass_valid_reg ? bypass_slot_reg : fifo_head;

  // REWIND, then ADVANCE, then CREDIT
  wire send_rew = out_rew_reg;
  wire send_adv = !out_rew_reg && out_adv_reg;
  wire send_credit = !out_rew_reg && !out_adv_reg && out_credit_reg;
  wire out_last = (send_rew && !out_adv_reg && !out_credit_reg) ||
      (send_adv && !out_credit_reg) || send_credit || !(out_rew_reg || out_adv_reg || out_credit_reg);

  // Take the head slot unless the merge stage writes it in this cycle.
  wire out_items = out_rew_reg || out_adv_reg || out_credit_reg;
  wire out_free = !out_valid_reg || !out_items || (m_local_valid && m_local_ready && out_last);
  wire pop = order_valid && out_free && !(b_any && (b_slot_reg == order_head));
  wire pop_bypass = pop && bypass_valid_reg;
  wire load_bypass = b_push_order && (!bypass_valid_reg || pop_bypass) && !fifo_valid &&
      (fifo_count == {COUNT_W{1'b0}});

  // A slot with pending feedback keeps the pin of the op that made it
  // pending, until the cache has decided the last item drained with it, so
  // that the slot is never a victim while its feedback is on the way and the
  // feedback always finds its QP cached.
  wire s_any = s_valid && (s_adv_valid || s_rew_valid || s_credit_valid);
  wire entry_pinned = (pin_held_reg[s_index] && !(pop && (order_head == s_index))) ||
      (b_valid_reg && b_keep_reg && (b_slot_reg == s_index));
  assign s_pin_keep = s_any && s_pin_offer && !entry_pinned;

  // Feedback that finds the table and the merge stage empty goes straight to
  // the drain stage, so that a lone REWIND leaves as early as it did from the
  // ordered queue.
  wire direct = s_any && !order_valid && (fifo_count == {COUNT_W{1'b0}}) && !b_valid_reg &&
      out_free;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(ORD_W)
  ) u_ord_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(b_valid_reg && b_credit_reg),
      .wr_addr(b_slot_reg),
      .wr_data(ord_sum),
      .rd_en(s_valid && s_credit_valid),
      .rd_addr(s_index),
      .rd_data(ord_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(`BSR_QPN_W)
  ) u_qpn_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(b_any),
      .wr_addr(b_slot_reg),
      .wr_data(b_qpn_reg),
      .rd_en(pop),
      .rd_addr(order_head),
      .rd_data(qpn_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(REW_BODY_W)
  ) u_rew_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(b_valid_reg && b_rew_reg),
      .wr_addr(b_slot_reg),
      .wr_data(b_rew_body_reg),
      .rd_en(pop),
      .rd_addr(order_head),
      .rd_data(rew_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(ADV_BODY_W)
  ) u_adv_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(b_valid_reg && b_adv_reg && !b_rew_reg),
      .wr_addr(b_slot_reg),
      .wr_data(b_adv_body_reg),
      .rd_en(pop),
      .rd_addr(order_head),
      .rd_data(adv_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(CREDIT_W)
  ) u_credit_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(b_valid_reg && b_credit_reg),
      .wr_addr(b_slot_reg),
      .wr_data({ord_sum, b_credit_psn_reg, b_credit_ssn_reg}),
      .rd_en(pop),
      .rd_addr(order_head),
      .rd_data(credit_rd_data)
  );

  // Every slot enters the order FIFO at most once, so it never fills.
  bsr_fifo_ram #(
      .WIDTH(SLOT_AW),
      .DEPTH(NUM_SLOTS)
  ) u_order (
      .clk(clk),
      .rst(rst),
      .s_valid(b_push_order && !load_bypass),
      .s_ready(unused_order_ready),
      .s_data(b_slot_reg),
      .m_valid(fifo_valid),
      .m_ready(pop && !bypass_valid_reg),
      .m_data(fifo_head),
      .count(fifo_count)
  );

  assign pending_count = fifo_count + bypass_valid_reg;

  // Items in flight and pins waiting to return share one bound, so that
  // neither FIFO is pushed when full.
  wire [FLIGHT_CW:0] flight_total = {1'b0, flight_count} + {1'b0, return_count};
  wire flight_room = flight_total + {{(FLIGHT_CW - 1) {1'b0}}, 2'd2} <= FLIGHT_DEPTH;
  assign m_local_valid = out_valid_reg && (out_rew_reg || out_adv_reg || out_credit_reg) &&
      flight_room_reg;
  assign m_local_data[`BSR_LI_KIND] = send_rew ? `BSR_LK_REWIND :
      send_adv ? `BSR_LK_ADVANCE : `BSR_LK_CREDIT;
  wire [`BSR_QPN_W-1:0] out_qpn = out_direct_reg ? direct_qpn_reg : qpn_rd_data;
  wire [REW_BODY_W-1:0] out_rew_body = out_direct_reg ? direct_rew_reg : rew_rd_data;
  wire [ADV_BODY_W-1:0] out_adv_body = out_direct_reg ? direct_adv_reg : adv_rd_data;
  wire [  CREDIT_W-1:0] out_credit_body = out_direct_reg ? direct_credit_reg : credit_rd_data;

  assign m_local_data[`BSR_LI_QPN] = out_qpn;
  assign m_local_data[`BSR_LI_BODY] = send_rew ?
      {{(`BSR_LI_BODY_W - REW_BODY_W) {1'b0}}, out_rew_body} : send_adv ?
      {{(`BSR_LI_BODY_W - ADV_BODY_W) {1'b0}}, out_adv_body} :
      {{(`BSR_LI_BODY_W - CREDIT_W) {1'b0}}, out_credit_body};

  wire local_fire = m_local_valid && m_local_ready;

  // Items handed to the cache and not yet decided, in order. The cache
  // decides the items of one source in the order it took them.
  wire return_push = m_local_commit && flight_valid && flight_word[SLOT_AW];
  wire [SLOT_AW-1:0] return_slot;

  assign m_pin_slot = {{(`BSR_SLOT_W - SLOT_AW) {1'b0}}, return_slot};

  bsr_fifo #(
      .WIDTH(SLOT_AW + 1),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight (
      .clk(clk),
      .rst(rst),
      .s_valid(local_fire),
      .s_ready(unused_flight_ready),
      .s_data({out_pin_reg && out_last, out_slot_reg}),
      .m_valid(flight_valid),
      .m_ready(m_local_commit),
      .m_data(flight_word),
      .count(flight_count)
  );

  bsr_fifo #(
      .WIDTH(SLOT_AW),
      .DEPTH(FLIGHT_DEPTH)
  ) u_return (
      .clk(clk),
      .rst(rst),
      .s_valid(return_push),
      .s_ready(unused_return_ready),
      .s_data(flight_word[SLOT_AW-1:0]),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(return_slot),
      .count(return_count)
  );

  // The completion request at the head of the event queue waits for the
  // REWIND or ADVANCE of its slot that was in the table, the merge stage or
  // the drain register when it reached the head, and not for later ones, so
  // that a walk that keeps making ADVANCE items cannot hold it. Its own
  // ADVANCE is in one of these places by then.
  wire [SLOT_AW-1:0] order_index = order_slot[SLOT_AW-1:0];
  wire order_table = rew_pend_reg[order_index] || adv_pend_reg[order_index] ||
      (b_valid_reg && (b_rew_reg || b_adv_reg) && (b_slot_reg == order_index));
  wire order_out = out_valid_reg && (out_rew_reg || out_adv_reg) && (out_slot_reg == order_index);
  wire wait_table = order_fresh ? order_table : wait_table_reg;
  wire wait_out = order_fresh ? order_out : wait_out_reg;
  wire order_popped = pop && (order_head == order_index) && wait_table;
  wire out_order_left = (out_rew_reg && !(local_fire && send_rew)) ||
      (out_adv_reg && !(local_fire && send_adv));
  wire wait_out_next = order_popped || (!pop && !direct && wait_out && out_order_left);

  assign order_wait = wait_table_reg || wait_out_reg;

  // A fill or writeback of a slot waits until its feedback has left the table.
  wire [SLOT_AW-1:0] slice_index = slice_slot[SLOT_AW-1:0];
  assign slice_busy = rew_pend_reg[slice_index] || adv_pend_reg[slice_index] ||
      credit_pend_reg[slice_index];
  assign stage_busy = b_valid_reg;

  // merge stage registers
  always @(posedge clk) begin
    b_slot_reg <= s_index;
    b_qpn_reg <= s_qpn;
    b_adv_reg <= s_adv_valid;
    b_adv_body_reg <= s_adv_body;
    b_rew_reg <= s_rew_valid;
    b_rew_body_reg <= s_rew_body;
    b_credit_reg <= s_credit_valid;
    b_credit_ssn_reg <= s_credit_ssn;
    b_credit_psn_reg <= s_credit_psn;
    b_credit_ord_reg <= s_credit_ord;
    b_keep_reg <= s_pin_keep;
    if (direct) begin
      direct_qpn_reg <= s_qpn;
      direct_rew_reg <= s_rew_body;
      direct_adv_reg <= s_adv_body;
      direct_credit_reg <= {s_credit_ord, s_credit_psn, s_credit_ssn};
    end
    if (b_valid_reg && b_credit_reg) begin
      ord_last_reg <= ord_sum;
    end
  end

  // pending bits, order marks and the drain stage
  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      b_ord_forward_reg <= 1'b0;
      rew_pend_reg <= {NUM_SLOTS{1'b0}};
      adv_pend_reg <= {NUM_SLOTS{1'b0}};
      credit_pend_reg <= {NUM_SLOTS{1'b0}};
      queued_reg <= {NUM_SLOTS{1'b0}};
      pin_held_reg <= {NUM_SLOTS{1'b0}};
      flight_room_reg <= 1'b0;
      bypass_valid_reg <= 1'b0;
      bypass_slot_reg <= {SLOT_AW{1'b0}};
      out_valid_reg <= 1'b0;
      out_slot_reg <= {SLOT_AW{1'b0}};
      out_rew_reg <= 1'b0;
      out_adv_reg <= 1'b0;
      out_credit_reg <= 1'b0;
      out_pin_reg <= 1'b0;
      out_direct_reg <= 1'b0;
      wait_table_reg <= 1'b0;
      wait_out_reg <= 1'b0;
    end else begin
      wait_table_reg <= wait_table && !order_popped;
      wait_out_reg <= wait_out_next;
      flight_room_reg <= flight_room;
      b_valid_reg <= s_any && !direct;
      b_ord_forward_reg <= b_valid_reg && b_credit_reg && (b_slot_reg == s_index);

      if (load_bypass) begin
        bypass_valid_reg <= 1'b1;
        bypass_slot_reg  <= b_slot_reg;
      end else if (pop_bypass) begin
        bypass_valid_reg <= 1'b0;
      end

      if (pop) begin
        rew_pend_reg[order_head] <= 1'b0;
        adv_pend_reg[order_head] <= 1'b0;
        credit_pend_reg[order_head] <= 1'b0;
        queued_reg[order_head] <= 1'b0;
        pin_held_reg[order_head] <= 1'b0;
      end

      // A REWIND replaces the ADVANCE items before it, because it restarts
      // at or after each of their positions.
      if (b_any) begin
        queued_reg[b_slot_reg] <= 1'b1;
        if (b_keep_reg) begin
          pin_held_reg[b_slot_reg] <= 1'b1;
        end
        if (b_rew_reg) begin
          rew_pend_reg[b_slot_reg] <= 1'b1;
          adv_pend_reg[b_slot_reg] <= 1'b0;
        end else if (b_adv_reg) begin
          adv_pend_reg[b_slot_reg] <= 1'b1;
        end
        if (b_credit_reg) begin
          credit_pend_reg[b_slot_reg] <= 1'b1;
        end
      end

      if (pop) begin
        out_valid_reg <= 1'b1;
        out_direct_reg <= 1'b0;
        out_slot_reg <= order_head;
        out_rew_reg <= rew_pend_reg[order_head];
        out_adv_reg <= adv_pend_reg[order_head];
        out_credit_reg <= credit_pend_reg[order_head];
        out_pin_reg <= pin_held_reg[order_head];
      end else if (direct) begin
        out_valid_reg <= 1'b1;
        out_direct_reg <= 1'b1;
        out_slot_reg <= s_index;
        out_rew_reg <= s_rew_valid;
        out_adv_reg <= s_adv_valid && !s_rew_valid;
        out_credit_reg <= s_credit_valid;
        out_pin_reg <= s_pin_keep;
      end else if (out_valid_reg) begin
        if (local_fire && send_rew) begin
          out_rew_reg <= 1'b0;
        end
        if (local_fire && send_adv) begin
          out_adv_reg <= 1'b0;
        end
        if (local_fire && send_credit) begin
          out_credit_reg <= 1'b0;
        end
        if (out_free) begin
          out_valid_reg <= 1'b0;
        end
      end
    end
  end

endmodule
