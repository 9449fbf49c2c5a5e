// Responder checkers

module bsr_resp_rx_checker (
    input logic clk,
    input logic rst,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [63:0] m_wr_req_addr,
    input logic [12:0] m_wr_req_len,
    input logic m_cr_valid,
    input logic m_cr_ready,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic m_mchk_valid,
    input logic m_mchk_ready,
    input logic m_rel_valid,
    input logic m_rel_ready,
    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [63:0] m_rd_req_addr,
    input logic [12:0] m_rd_req_len,
    input logic m_xwait_open_valid,
    input logic m_xwait_open_ready,
    input logic [15:0] m_xwait_open_qpn
);

  // hold each request until it is taken
  a_wr_held :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready |=>
      m_wr_req_valid && $stable(m_wr_req_addr) && $stable(m_wr_req_len));
  a_cr_held :
  assert property (@(posedge clk) disable iff (rst) m_cr_valid && !m_cr_ready |=> m_cr_valid);
  a_rsp_held :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid && !m_rsp_ready |=> m_rsp_valid);
  a_mchk_held :
  assert property (@(posedge clk) disable iff (rst) m_mchk_valid && !m_mchk_ready |=> m_mchk_valid);
  a_rel_held :
  assert property (@(posedge clk) disable iff (rst) m_rel_valid && !m_rel_ready |=> m_rel_valid);
  a_pin_held :
  assert property (@(posedge clk) disable iff (rst) m_pin_valid && !m_pin_ready |=> m_pin_valid);
  a_rd_held :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid && !m_rd_req_ready |=>
      m_rd_req_valid && $stable(m_rd_req_addr) && $stable(m_rd_req_len));
  a_open_held :
  assert property (@(posedge clk) disable iff (rst) m_xwait_open_valid && !m_xwait_open_ready |=>
      m_xwait_open_valid && $stable(m_xwait_open_qpn));

  // placement writes stay inside one 4 KB page and are never empty
  a_wr_shape :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |->
      m_wr_req_len != 0 && ({1'b0, m_wr_req_addr[11:0]} + m_wr_req_len) <= 13'd4096);

  // receive WQE reads are whole WQEs inside one 4 KB page
  a_rd_shape :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid |->
      m_rd_req_len != 0 && m_rd_req_len[4:0] == 5'd0 && m_rd_req_addr[4:0] == 5'd0 &&
      ({1'b0, m_rd_req_addr[11:0]} + m_rd_req_len) <= 13'd4096);

endmodule

module bsr_resp_rx_fetch_checker #(
    parameter int QUEUE_DEPTH = 8,
    parameter int NUM_FETCH = 256,
    parameter int BEAT_DEPTH = 512,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst,
    input logic s_fetch_valid,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic piece_move,
    input logic [TAG_W-1:0] alloc_tag,
    input logic tag_release,
    input logic [TAG_W-1:0] tag_release_tag,
    input logic s_rd_valid,
    input logic [TAG_W-1:0] rd_tag,
    input logic beat_s_ready,
    input logic [$clog2(BEAT_DEPTH+1)-1:0] beat_credit,
    input logic tag_free_ready
);

  logic [NUM_FETCH-1:0] busy;

  // track the tags handed out
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
    end else begin
      if (tag_release) begin
        busy[tag_release_tag] <= 1'b0;
      end
      if (piece_move) begin
        busy[alloc_tag] <= 1'b1;
      end
    end
  end

  // the request queue has no backpressure, so admission must leave it room
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) s_fetch_valid |-> queue_count < QUEUE_DEPTH);

  // a tag is handed out only while free, and read data names a tag in use
  a_tag_free :
  assert property (@(posedge clk) disable iff (rst) piece_move |-> !busy[alloc_tag]);
  a_tag_release_busy :
  assert property (@(posedge clk) disable iff (rst) tag_release |-> busy[tag_release_tag]);
  a_rd_tag_busy :
  assert property (@(posedge clk) disable iff (rst) s_rd_valid |-> busy[rd_tag]);

  // places are promised before a read issues, so a returned beat always finds one
  a_beat_room :
  assert property (@(posedge clk) disable iff (rst) s_rd_valid |-> beat_s_ready);
  a_beat_credit_max :
  assert property (@(posedge clk) disable iff (rst) int'(beat_credit) <= BEAT_DEPTH);

  // a released tag always finds a place in the free list
  a_tag_free_room :
  assert property (@(posedge clk) disable iff (rst) tag_release |-> tag_free_ready)
  else $error("resp_rx_fetch: tag %0d released into a full free list", tag_release_tag);

endmodule

module bsr_resp_rx_maint_checker (
    input logic clk,
    input logic rst,
    input logic s_fill_valid,
    input logic [9:0] s_fill_slot,
    input logic s_wb_valid,
    input logic [9:0] s_wb_slot
);

  // a fill and a writeback offered together may be taken in either order
  a_fill_wb_apart :
  assert property (@(posedge clk) disable iff (rst) s_fill_valid && s_wb_valid |->
      s_fill_slot != s_wb_slot);

endmodule

module bsr_resp_rd_checker #(
    parameter int NUM_SLOTS = 1024
) (
    input logic clk,
    input logic rst,
    input logic m_td_valid,
    input logic m_td_ready,
    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic s2_valid_reg,
    input logic [1:0] s2_kind_reg,
    input logic [9:0] s2_slot_reg,
    input logic [191:0] s2_slice_reg,
    input logic [15:0] s2_seq_reg,
    input logic [4:0] s2_jobs,
    input logic td_push,
    input logic pin_push,
    input logic fence_push,
    input logic [15:0] fence_push_seq,
    input logic fence_room
);

  a_td_held :
  assert property (@(posedge clk) disable iff (rst) m_td_valid && !m_td_ready |=> m_td_valid);
  a_pin_held :
  assert property (@(posedge clk) disable iff (rst) m_pin_valid && !m_pin_ready |=> m_pin_valid);

  // a fenced snapshot leaves only from a slot that holds one
  a_leave_has_fence :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg && s2_kind_reg == 2'd1 |->
      s2_slice_reg[0]);

  // a leave of a replaced quiet fence only queues the fence again
  a_replaced_leave_requeued :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg && s2_kind_reg == 2'd1 &&
      s2_seq_reg != s2_slice_reg[73:58] |-> !td_push && !pin_push && fence_push &&
      fence_push_seq == s2_slice_reg[73:58]);

  a_fence_push_room :
  assert property (@(posedge clk) disable iff (rst) fence_push |-> fence_room)
  else bsr_check_pkg::fail($sformatf("%m: fence queue push offered while the queue is full"));

  // count the entries of each slot from its push to the execute stage of its leave
  logic [1:0] fence_entries[NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) fence_entries[slot] <= 2'd0;
    end else if (s2_valid_reg) begin
      fence_entries[s2_slot_reg] <= fence_entries[s2_slot_reg] + 2'(fence_push) -
          2'(s2_kind_reg == 2'd1);
    end
  end

  // a slot has exactly one entry while its fenced snapshot is present
  a_one_fence_entry :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg |->
      fence_entries[s2_slot_reg] == 2'(s2_slice_reg[0]));

  a_push_beside_no_entry :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg && fence_push |->
      fence_entries[s2_slot_reg] == 2'(s2_kind_reg == 2'd1));

  // a fenced snapshot or a queued job always keeps a pin on its slot
  a_pending_pinned :
  assert property (@(posedge clk) disable iff (rst) s2_valid_reg && (s2_slice_reg[0] ||
      s2_jobs != 5'd0) |-> s2_slice_reg[157]);

endmodule

bind bsr_resp_rx bsr_resp_rx_checker u_bsr_resp_rx_checker (
    .clk(clk),
    .rst(rst),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_addr(m_wr_req_addr),
    .m_wr_req_len(m_wr_req_len),
    .m_cr_valid(m_cr_valid),
    .m_cr_ready(m_cr_ready),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_mchk_valid(m_mchk_valid),
    .m_mchk_ready(m_mchk_ready),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_pin_valid(m_pin_valid),
    .m_pin_ready(m_pin_ready),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_addr(m_rd_req_addr),
    .m_rd_req_len(m_rd_req_len),
    .m_xwait_open_valid(m_xwait_open_valid),
    .m_xwait_open_ready(m_xwait_open_ready),
    .m_xwait_open_qpn(m_xwait_open_qpn)
);

bind bsr_resp_rd bsr_resp_rd_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_bsr_resp_rd_checker (
    .clk(clk),
    .rst(rst),
    .m_td_valid(m_td_valid),
    .m_td_ready(m_td_ready),
    .m_pin_valid(m_pin_valid),
    .m_pin_ready(m_pin_ready),
    .s2_valid_reg(s2_valid_reg),
    .s2_kind_reg(s2_kind_reg),
    .s2_slot_reg(s2_slot_reg),
    .s2_slice_reg(s2_slice_reg),
    .s2_seq_reg(s2_seq_reg),
    .s2_jobs(s2_queue_reg[4:0]),
    .td_push(td_push),
    .pin_push(pin_push),
    .fence_push(fence_push),
    .fence_push_seq(fence_push_seq),
    .fence_room(u_fence_queue.s_ready)
);

bind bsr_resp_rx_fetch bsr_resp_rx_fetch_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .NUM_FETCH(NUM_FETCH),
    .BEAT_DEPTH(BEAT_DEPTH),
    .TAG_W(TAG_W)
) u_bsr_resp_rx_fetch_checker (
    .clk(clk),
    .rst(rst),
    .s_fetch_valid(s_fetch_valid),
    .queue_count(queue_count),
    .piece_move(piece_move),
    .alloc_tag(alloc_tag),
    .tag_release(tag_release),
    .tag_release_tag(tag_release_tag),
    .s_rd_valid(s_rd_valid),
    .rd_tag(rd_tag),
    .beat_s_ready(u_beats.s_ready),
    .beat_credit(beat_credit_reg),
    .tag_free_ready(u_tag_free.s_ready)
);

bind bsr_resp_rx bsr_resp_rx_maint_checker u_bsr_resp_rx_maint_checker (
    .clk(clk),
    .rst(rst),
    .s_fill_valid(s_fill_valid),
    .s_fill_slot(s_fill_slot),
    .s_wb_valid(s_wb_valid),
    .s_wb_slot(s_wb_slot)
);

// Responder park buffer checker

module bsr_resp_rx_park_checker #(
    parameter int CTX_DEPTH = 16,
    parameter int PTR_W = 5
) (
    input logic clk,
    input logic rst,
    input logic open_valid,
    input logic [1:0] open_state,
    input logic act_open,
    input logic free_found,
    input logic act_push,
    input logic hit,
    input logic [PTR_W-1:0] push_used
);

  // a wait is offered to the cache only while its context holds items
  a_open_of_wait :
  assert property (@(posedge clk) disable iff (rst) open_valid |-> open_state != 2'd0)
  else $error("resp_rx_park: wait open offered for a free context");

  // item admission leaves a free context and a free place for every item in flight
  a_open_room :
  assert property (@(posedge clk) disable iff (rst) act_open |-> free_found)
  else $error("resp_rx_park: wait opened with no free context");

  a_push_room :
  assert property (@(posedge clk) disable iff (rst) act_push |-> hit && int'(push_used) < CTX_DEPTH)
  else $error("resp_rx_park: item parked into a full context");

endmodule

bind bsr_resp_rx_park bsr_resp_rx_park_checker #(
    .CTX_DEPTH(CTX_DEPTH),
    .PTR_W(PTR_W)
) u_bsr_resp_rx_park_checker (
    .clk(clk),
    .rst(rst),
    .open_valid(m_xwait_open_valid),
    .open_state(state_reg[open_pick]),
    .act_open(act_valid && act_open),
    .free_found(free_found),
    .act_push(act_valid && act_push),
    .hit(hit),
    .push_used(wr_ptr_reg[hit_tag[CTX_W-1:0]] - cm_ptr_reg[hit_tag[CTX_W-1:0]])
);
