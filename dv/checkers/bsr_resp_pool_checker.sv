// Receive WQE pool checkers

module bsr_resp_rx_pool_checker #(
    parameter int POOL_SIZE = 512,
    parameter int POOL_W = 9,
    parameter int COUNT_W = 4
) (
    input logic clk,
    input logic rst,
    input logic alloc,
    input logic [POOL_W-1:0] alloc_index,
    input logic fresh_left,
    input logic free_valid,
    input logic free_push,
    input logic [POOL_W-1:0] free_push_index,
    input logic [POOL_W:0] fresh_reg,
    input logic [POOL_W:0] free_count,
    input logic [POOL_W:0] credit_reg,
    input logic take_valid,
    input logic [COUNT_W-1:0] take_count,
    input logic s1_refill,
    input logic s2_refill,
    input logic starved_wait,
    input logic starved_push,
    input logic starved_ready,
    input logic free_ready,
    input logic release_push,
    input logic release_ready,
    input logic list_push,
    input logic list_ready
);

  logic [POOL_SIZE-1:0] held;
  int held_count;

  // track every entry handed out
  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      held_count <= 0;
    end else begin
      if (free_push) begin
        held[free_push_index] <= 1'b0;
      end
      if (alloc) begin
        held[alloc_index] <= 1'b1;
      end
      held_count <= held_count + int'(alloc) - int'(free_push);
    end
  end

  // an entry is handed out once and given back once
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc |-> !held[alloc_index]);
  a_push_held :
  assert property (@(posedge clk) disable iff (rst) free_push |-> held[free_push_index]);
  a_alloc_push_apart :
  assert property (@(posedge clk) disable iff (rst) alloc && free_push |->
      alloc_index != free_push_index);

  // the free list and the fresh counter hold exactly the entries not handed out
  a_free_count :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_count) + POOL_SIZE - int'(fresh_reg) == POOL_SIZE - held_count);

  // credits guarantee an entry for every accepted arrival
  a_alloc_ready :
  assert property (@(posedge clk) disable iff (rst) alloc |-> fresh_left || free_valid);

  // credits are never overdrawn and never exceed the pool
  a_credit_take :
  assert property (@(posedge clk) disable iff (rst) take_valid |->
      int'(take_count) <= int'(credit_reg));
  a_credit_max :
  assert property (@(posedge clk) disable iff (rst) int'(credit_reg) <= POOL_SIZE);

  // while slots wait on the starved list, only their refill events take credits
  a_starved_first :
  assert property (@(posedge clk) disable iff (rst) take_valid && take_count != 0 && !s2_refill
      |-> !starved_wait && !s1_refill);

  // queues without backpressure are pushed only with room
  a_starved_room :
  assert property (@(posedge clk) disable iff (rst) starved_push |-> starved_ready)
  else $error("resp_rx_pool: slot pushed into a full starved list");

  a_free_room :
  assert property (@(posedge clk) disable iff (rst) free_push |-> free_ready)
  else $error("resp_rx_pool: entry %0d pushed into a full free list", free_push_index);

  a_release_room :
  assert property (@(posedge clk) disable iff (rst) release_push |-> release_ready)
  else $error("resp_rx_pool: window pushed into a full release queue");

  a_release_list_room :
  assert property (@(posedge clk) disable iff (rst) list_push |-> list_ready)
  else $error("resp_rx_pool: slot pushed into a full release list");

endmodule

module bsr_resp_rx_exec_pool_checker #(
    parameter int RQ_WINDOW = 8
) (
    input logic clk,
    input logic rst,
    input logic ev_valid,
    input logic [2:0] ev_kind,
    input logic ev_is_srq,
    input logic arrive_rq_match,
    input logic [RQ_WINDOW-1:0] qp_wvalid,
    input logic [RQ_WINDOW-1:0] arrive_mask,
    input logic bind_free,
    input logic pool_use_b,
    input logic [15:0] rq_cons,
    input logic s1_valid,
    input logic [15:0] lookup_cons
);

  logic [15:0] read_cons;

  // consumer index that the pool read at S1 used (CONS sits at bits 66:51 of the context)
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      read_cons <= lookup_cons;
    end
  end

  // An RQ read that matches the slot, its epoch and its run never finds a position valid,
  // because the epoch rejects every read issued before the last writeback.
  a_arrive_into_valid :
  assert property (@(posedge clk) disable iff (rst)
      ev_valid && ev_kind == 3'd1 && !ev_is_srq && arrive_rq_match |->
      (arrive_mask & qp_wvalid) == '0);

  // a bind takes copy B exactly when the bind ahead moved its consumer index
  a_bind_copy :
  assert property (@(posedge clk) disable iff (rst) ev_valid && bind_free |->
      rq_cons == read_cons + (pool_use_b ? 16'd1 : 16'd0));

endmodule

bind bsr_resp_rx_pool bsr_resp_rx_pool_checker #(
    .POOL_SIZE(POOL_SIZE),
    .POOL_W(POOL_W),
    .COUNT_W(COUNT_W)
) u_bsr_resp_rx_pool_checker (
    .clk(clk),
    .rst(rst),
    .alloc(alloc),
    .alloc_index(alloc_index),
    .fresh_left(fresh_left),
    .free_valid(free_valid),
    .free_push(free_push),
    .free_push_index(free_push_index),
    .fresh_reg(fresh_reg),
    .free_count(u_free.count),
    .credit_reg(credit_reg),
    .take_valid(take_valid),
    .take_count(take_count),
    .s1_refill(s1_refill),
    .s2_refill(s2_refill),
    .starved_wait(starved_wait),
    .starved_push(u_starved.s_valid),
    .starved_ready(u_starved.s_ready),
    .free_ready(u_free.s_ready),
    .release_push(u_release.s_valid),
    .release_ready(u_release.s_ready),
    .list_push(u_release_list.s_valid),
    .list_ready(u_release_list.s_ready)
);

bind bsr_resp_rx bsr_resp_rx_exec_pool_checker #(
    .RQ_WINDOW(RQ_WINDOW)
) u_bsr_resp_rx_exec_pool_checker (
    .clk(clk),
    .rst(rst),
    .ev_valid(u_exec.ev_valid),
    .ev_kind(u_exec.ev_kind),
    .ev_is_srq(u_exec.ev_is_srq),
    .arrive_rq_match(u_exec.arrive_rq_match),
    .qp_wvalid(u_exec.qp_wvalid),
    .arrive_mask(u_exec.arrive_mask),
    .bind_free(u_exec.bind_free),
    .pool_use_b(u_exec.pool_use_b),
    .rq_cons(u_exec.rq_cons),
    .s1_valid(u_pipe.s1_valid_reg),
    .lookup_cons(u_exec.lookup_ctx[66:51])
);
