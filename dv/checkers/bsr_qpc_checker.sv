// Context cache checker

`include "bsr_defs.vh"

module bsr_qpc_checker #(
    parameter int SETS = 128,
    parameter int WAYS = 8,
    parameter int WAITS = 32,
    parameter int QPN_W = 16,
    parameter int PIN_W = 8
) (
    input logic clk,
    input logic rst,

    input logic s_net_valid,
    input logic s_net_ready,
    input logic [`BSR_ND_W-1:0] s_net_data,
    input logic [4:0] s_local_valid,
    input logic [4:0] s_local_ready,
    input logic [5*`BSR_LI_W-1:0] s_local_data,
    input logic s_cmd_valid,
    input logic s_cmd_ready,
    input logic [`BSR_CMD_W+`BSR_QPN_W+32-1:0] cmd_payload,
    input logic s_xwait_open_valid,
    input logic s_xwait_open_ready,
    input logic [`BSR_QPN_W+`BSR_SLOT_W-1:0] xwait_payload,
    input logic [4:0] owner_valid,
    input logic [4:0] owner_ready,
    input logic [5*`BSR_CI_W-1:0] owner_data,
    input logic m_rel_valid,
    input logic m_rel_ready,
    input logic [`BSR_HANDLE_W-1:0] m_rel_handle,
    input logic m_back_valid,
    input logic m_back_ready,
    input logic [`BSR_QPN_W-1:0] m_back_qpn,
    input logic [5:0] s_pin_valid,
    input logic [5:0] s_pin_ready,
    input logic [6*`BSR_SLOT_W-1:0] s_pin_slot,
    input logic m_fill_valid,
    input logic [5:0] s_fill_ready,
    input logic [`BSR_SLOT_W+`BSR_CTX_W-1:0] fill_payload,
    input logic m_wb_valid,
    input logic [5:0] s_wb_ready,
    input logic [`BSR_SLOT_W-1:0] m_wb_slot,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [`BSR_ADDR_W+`BSR_PKTLEN_W+8-1:0] rd_req_payload,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [`BSR_ADDR_W+`BSR_PKTLEN_W+`BSR_DATA_W+8-1:0] wr_req_payload,
    input logic m_event_valid,
    input logic m_event_ready,
    input logic [`BSR_QPN_W-1:0] m_event_qpn,

    input logic [SETS*WAYS-1:0] tag_valid,
    input logic [SETS*WAYS*(QPN_W-$clog2(SETS))-1:0] tag_value,
    input logic [WAITS-1:0] entry_valid,
    input logic [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    input logic [WAITS*3-1:0] entry_phase,
    input logic [WAITS*($clog2(SETS)+$clog2(WAYS))-1:0] entry_slot,
    input logic [SETS*WAYS-1:0] pinned,
    input logic victim_commit,
    input logic [$clog2(WAITS)-1:0] victim_entry,
    input logic [$clog2(SETS)+$clog2(WAYS)-1:0] victim_slot,
    input logic [PIN_W-1:0] pin_count[SETS*WAYS],
    input logic [PIN_W-1:0] pin_count_next[SETS*WAYS],
    input logic [5:0] local_refuse,
    input logic [`BSR_CI_W-1:0] local_s3_item
);

  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int TAG_W = QPN_W - SET_W;
  localparam int SLOTS = SETS * WAYS;
  localparam int SLOT_BITS = SET_W + WAY_W;
  localparam logic [2:0] PHASE_VICTIM = 3'd0;

  // handshakes
  bsr_stream_checker #(.WIDTH(`BSR_ND_W)) u_net (.clk(clk), .rst(rst), .valid(s_net_valid), .ready(s_net_ready), .data(s_net_data));
  bsr_stream_checker #(.WIDTH(`BSR_CMD_W + `BSR_QPN_W + 32)) u_cmd (.clk(clk), .rst(rst), .valid(s_cmd_valid), .ready(s_cmd_ready), .data(cmd_payload));
  bsr_stream_checker #(.WIDTH(`BSR_QPN_W + `BSR_SLOT_W)) u_xwait (.clk(clk), .rst(rst), .valid(s_xwait_open_valid), .ready(s_xwait_open_ready), .data(xwait_payload));
  bsr_stream_checker #(.WIDTH(`BSR_HANDLE_W)) u_rel (.clk(clk), .rst(rst), .valid(m_rel_valid), .ready(m_rel_ready), .data(m_rel_handle));
  bsr_stream_checker #(.WIDTH(`BSR_SLOT_W + `BSR_CTX_W)) u_fill (.clk(clk), .rst(rst), .valid(m_fill_valid), .ready(&s_fill_ready), .data(fill_payload));
  bsr_stream_checker #(.WIDTH(`BSR_SLOT_W)) u_wb (.clk(clk), .rst(rst), .valid(m_wb_valid), .ready(&s_wb_ready[5:1]), .data(m_wb_slot));
  bsr_stream_checker #(.WIDTH(`BSR_ADDR_W + `BSR_PKTLEN_W + 8)) u_rd (.clk(clk), .rst(rst), .valid(m_rd_req_valid), .ready(m_rd_req_ready), .data(rd_req_payload));
  bsr_stream_checker #(.WIDTH(`BSR_ADDR_W + `BSR_PKTLEN_W + `BSR_DATA_W + 8)) u_wr (.clk(clk), .rst(rst), .valid(m_wr_req_valid), .ready(m_wr_req_ready), .data(wr_req_payload));
  bsr_stream_checker #(.WIDTH(`BSR_QPN_W)) u_event (.clk(clk), .rst(rst), .valid(m_event_valid), .ready(m_event_ready), .data(m_event_qpn));
  bsr_stream_checker #(.WIDTH(`BSR_QPN_W)) u_back (.clk(clk), .rst(rst), .valid(m_back_valid), .ready(m_back_ready), .data(m_back_qpn));

  for (genvar i = 0; i < 5; i++) begin : g_local
    bsr_stream_checker #(.WIDTH(`BSR_LI_W)) u_local (.clk(clk), .rst(rst), .valid(s_local_valid[i]), .ready(s_local_ready[i]), .data(s_local_data[i*`BSR_LI_W+:`BSR_LI_W]));
    bsr_stream_checker #(.WIDTH(`BSR_CI_W)) u_owner (.clk(clk), .rst(rst), .valid(owner_valid[i]), .ready(owner_ready[i]), .data(owner_data[i*`BSR_CI_W+:`BSR_CI_W]));
  end

  for (genvar i = 0; i < 6; i++) begin : g_pin
    bsr_stream_checker #(.WIDTH(`BSR_SLOT_W)) u_pin (.clk(clk), .rst(rst), .valid(s_pin_valid[i]), .ready(s_pin_ready[i]), .data(s_pin_slot[i*`BSR_SLOT_W+:`BSR_SLOT_W]));
  end

  // a valid stays high until every owner is ready in one cycle
  a_fill_held :
  assert property (@(posedge clk) disable iff (rst) m_fill_valid && !(&s_fill_ready) |=> m_fill_valid);

  // pin counters never wrap
  logic pin_underflow;
  logic pin_overflow;
  always_comb begin
    pin_underflow = 1'b0;
    pin_overflow  = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (pin_count[s] == '0 && pin_count_next[s] == '1) pin_underflow = 1'b1;
      if (pin_count[s] == '1 && pin_count_next[s] == '0) pin_overflow = 1'b1;
    end
  end

  a_no_pin_underflow :
  assert property (@(posedge clk) disable iff (rst) !pin_underflow);

  a_no_pin_overflow :
  assert property (@(posedge clk) disable iff (rst) !pin_overflow);

  // a victim has no pins and no other wait entry
  logic victim_held;
  always_comb begin
    victim_held = 1'b0;
    for (int e = 0; e < WAITS; e++) begin
      if (entry_valid[e] && entry_phase[e*3+:3] != PHASE_VICTIM && e != victim_entry &&
          entry_slot[e*SLOT_BITS+:SLOT_BITS] == victim_slot) begin
        victim_held = 1'b1;
      end
    end
  end

  a_victim_unpinned :
  assert property (@(posedge clk) disable iff (rst) victim_commit |-> !pinned[victim_slot] && pin_count[victim_slot] == '0);

  a_victim_not_held :
  assert property (@(posedge clk) disable iff (rst) victim_commit |-> !victim_held);

  // tags of a set are distinct, and wait entries hold distinct QPNs
  logic tag_twice;
  logic entry_twice;
  always_comb begin
    tag_twice = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int a = 0; a < WAYS; a++) begin
        for (int b = a + 1; b < WAYS; b++) begin
          if (tag_valid[s*WAYS+a] && tag_valid[s*WAYS+b] &&
              tag_value[(s*WAYS+a)*TAG_W+:TAG_W] == tag_value[(s*WAYS+b)*TAG_W+:TAG_W]) begin
            tag_twice = 1'b1;
          end
        end
      end
    end
    entry_twice = 1'b0;
    for (int a = 0; a < WAITS; a++) begin
      for (int b = a + 1; b < WAITS; b++) begin
        if (entry_valid[a] && entry_valid[b] &&
            entry_qpn[a*`BSR_QPN_W+:`BSR_QPN_W] == entry_qpn[b*`BSR_QPN_W+:`BSR_QPN_W]) begin
          entry_twice = 1'b1;
        end
      end
    end
  end

  a_tags_distinct :
  assert property (@(posedge clk) disable iff (rst) !tag_twice);

  a_entries_distinct :
  assert property (@(posedge clk) disable iff (rst) !entry_twice);

  // every item leaves on a slot that holds its QPN
  logic item_slot_wrong;
  always_comb begin
    item_slot_wrong = 1'b0;
    for (int o = 0; o < 5; o++) begin
      logic [`BSR_CI_W-1:0] item;
      logic [SLOT_BITS-1:0] slot;
      logic [`BSR_QPN_W-1:0] qpn;
      item = owner_data[o*`BSR_CI_W+:`BSR_CI_W];
      slot = item[`BSR_CI_SLOT];
      qpn  = item[`BSR_CI_QPN];
      if (owner_valid[o] && owner_ready[o] &&
          (!tag_valid[slot] || tag_value[slot*TAG_W+:TAG_W] != qpn[QPN_W-1:SET_W] ||
           slot[SLOT_BITS-1:WAY_W] != qpn[SET_W-1:0])) begin
        item_slot_wrong = 1'b1;
      end
    end
  end

  a_item_slot_holds_qpn :
  assert property (@(posedge clk) disable iff (rst) !item_slot_wrong);

  // a GRANT goes back to the scheduler and never blocks its source
  a_grant_not_refused :
  assert property (@(posedge clk) disable iff (rst)
      (|local_refuse) |-> local_s3_item[`BSR_CI_NET] || local_s3_item[`BSR_CI_KIND] != `BSR_LK_GRANT);

endmodule

bind bsr_qpc bsr_qpc_checker #(
    .SETS (SETS),
    .WAYS (WAYS),
    .WAITS(WAITS),
    .QPN_W(QPN_W),
    .PIN_W(PIN_W)
) u_bsr_qpc_checker (
    .clk(clk),
    .rst(rst),
    .s_net_valid(s_net_valid),
    .s_net_ready(s_net_ready),
    .s_net_data(s_net_data),
    .s_local_valid(s_local_valid),
    .s_local_ready(s_local_ready),
    .s_local_data(s_local_data),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_ready(s_cmd_ready),
    .cmd_payload({s_cmd_op, s_cmd_qpn, s_cmd_arg}),
    .s_xwait_open_valid(s_xwait_open_valid),
    .s_xwait_open_ready(s_xwait_open_ready),
    .xwait_payload({s_xwait_open_qpn, s_xwait_open_slot}),
    .owner_valid({m_cqreq_valid, m_cc_valid, m_comp_valid, m_rxreq_valid, m_txreq_valid}),
    .owner_ready({m_cqreq_ready, m_cc_ready, m_comp_ready, m_rxreq_ready, m_txreq_ready}),
    .owner_data({m_cqreq_data, m_cc_data, m_comp_data, m_rxreq_data, m_txreq_data}),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_rel_handle(m_rel_handle),
    .m_back_valid(m_back_valid),
    .m_back_ready(m_back_ready),
    .m_back_qpn(m_back_qpn),
    .s_pin_valid(s_pin_valid),
    .s_pin_ready(s_pin_ready),
    .s_pin_slot(s_pin_slot),
    .m_fill_valid(m_fill_valid),
    .s_fill_ready(s_fill_ready),
    .fill_payload({m_fill_slot, m_fill_data}),
    .m_wb_valid(m_wb_valid),
    .s_wb_ready(s_wb_ready),
    .m_wb_slot(m_wb_slot),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .rd_req_payload({m_rd_req_addr, m_rd_req_len, m_rd_req_tag}),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .wr_req_payload({m_wr_req_addr, m_wr_req_len, m_wr_req_data, m_wr_req_tag}),
    .m_event_valid(m_event_valid),
    .m_event_ready(m_event_ready),
    .m_event_qpn(m_event_qpn),
    .tag_valid(tag_valid),
    .tag_value(tag_value),
    .entry_valid(entry_valid),
    .entry_qpn(entry_qpn),
    .entry_phase(entry_phase),
    .entry_slot(entry_slot),
    .pinned(pinned),
    .victim_commit(victim_commit),
    .victim_entry(victim_entry),
    .victim_slot(victim_slot),
    .pin_count(u_pins.count_reg),
    .pin_count_next(u_pins.count_next),
    .local_refuse(u_lanes.local_refuse),
    .local_s3_item(u_lanes.local_s3_item)
);

// Park free list checker

module bsr_qpc_park_free_checker (
    input logic clk,
    input logic rst,
    input logic [1:0] free_push,
    input logic [1:0] free_ready
);

  // an entry of a bank is given back once, so its free list never fills
  a_free_room :
  assert property (@(posedge clk) disable iff (rst) (free_push & ~free_ready) == 2'b00)
  else $error("qpc_park: entry given back into a full free list");

endmodule

bind bsr_qpc_park bsr_qpc_park_free_checker u_bsr_qpc_park_free_checker (
    .clk(clk),
    .rst(rst),
    .free_push(fifo_push),
    .free_ready(unused_free_ready)
);

// Owner queue checker

module bsr_qpc_outq_checker #(
    parameter int DEPTH = 3,
    parameter int CNT_W = 2
) (
    input logic clk,
    input logic rst,
    input logic [CNT_W-1:0] count,
    input logic [1:0] pushes,
    input logic pop
);

  // the lanes push only into places that the room outputs promised
  a_room :
  assert property (@(posedge clk) disable iff (rst) int'(count) + int'(pushes) - int'(pop) <= DEPTH)
  else $error("qpc_outq: %0d entries pushed into %0d of %0d places", pushes, count, DEPTH);

endmodule

bind bsr_qpc_outq bsr_qpc_outq_checker #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_bsr_qpc_outq_checker (
    .clk(clk),
    .rst(rst),
    .count(count_reg),
    .pushes(pushes),
    .pop(pop)
);
