// Timer wheel checkers

`include "bsr_defs.vh"

module bsr_timer_checker #(
    parameter int NUM_QP = 65536,
    parameter int COUNT_W = 17,
    parameter int BUF_DEPTH = 16,
    parameter int RESULT_SLOTS = 3
) (
    input logic clk,
    input logic rst,
    input logic tick,
    input logic s_arm_valid,
    input logic s_arm_ready,
    input logic [15:0] s_arm_qpn,
    input logic [1:0] s_arm_kind,
    input logic [7:0] s_arm_gen,
    input logic [15:0] s_arm_ticks,
    input logic m_local_valid,
    input logic m_local_ready,
    input logic [`BSR_LI_W-1:0] m_local_data,
    input logic [8:0] phase_reg,
    input logic scan_period_reg,
    input logic sweep_reg,
    input logic synced_reg,
    input logic window,
    input logic stage_valid_reg,
    input logic stage_move
);

  localparam int ROWS = NUM_QP / 256;
  localparam int WINDOW_START = ROWS + 4;
  localparam int MAX_TICKS = (1 << (COUNT_W - 1)) - 1;

  logic window_d;
  logic stage_old;
  logic [`BSR_LI_BODY_W-1:0] body;

  assign body = m_local_data[`BSR_LI_BODY];

  bsr_stream_checker #(
      .WIDTH(42)
  ) u_arm (
      .clk  (clk),
      .rst  (rst),
      .valid(s_arm_valid),
      .ready(s_arm_ready),
      .data ({s_arm_qpn, s_arm_kind, s_arm_gen, s_arm_ticks})
  );

  bsr_stream_checker #(
      .WIDTH(`BSR_LI_W)
  ) u_local (
      .clk  (clk),
      .rst  (rst),
      .valid(m_local_valid),
      .ready(m_local_ready),
      .data (m_local_data)
  );

  // parameters the design relies on
  initial begin
    a_sizes :
    assert (NUM_QP % 512 == 0 && NUM_QP <= 65536 && (BUF_DEPTH & (BUF_DEPTH - 1)) == 0 &&
            COUNT_W > 1 && COUNT_W <= 17 && RESULT_SLOTS >= 1);
  end

  // legal arms
  a_arm_kind :
  assert property (@(posedge clk) disable iff (rst) s_arm_valid |-> s_arm_kind != 2'd3);

  a_arm_qpn :
  assert property (@(posedge clk) disable iff (rst) s_arm_valid |-> int'(s_arm_qpn) < NUM_QP);

  a_arm_ticks :
  assert property (@(posedge clk) disable iff (rst)
      s_arm_valid && s_arm_kind != 2'd0 |-> s_arm_ticks != 16'd0 && int'(s_arm_ticks) <= MAX_TICKS);

  // no arm during the sweep or before the first tick
  a_arm_closed :
  assert property (@(posedge clk) disable iff (rst) sweep_reg || !synced_reg |-> !s_arm_ready);

  // a tick never cuts the scan short
  a_tick_after_scan :
  assert property (@(posedge clk) disable iff (rst)
      tick && scan_period_reg |-> int'(phase_reg) >= WINDOW_START);

  // every item is a TIMER item for an ACK or RNR timer
  a_item_kind :
  assert property (@(posedge clk) disable iff (rst)
      m_local_valid |-> m_local_data[`BSR_LI_KIND] == `BSR_LK_TIMER &&
      (body[`BSR_LB_TIMER_KIND] == 2'd1 || body[`BSR_LB_TIMER_KIND] == 2'd2));

  // an arm staged when the write window opens leaves the stage before it closes
  always_ff @(posedge clk) begin
    if (rst) begin
      window_d  <= 1'b0;
      stage_old <= 1'b0;
    end else begin
      window_d <= window;
      if (window && !window_d) begin
        stage_old <= stage_valid_reg && !stage_move;
      end else if (stage_move) begin
        stage_old <= 1'b0;
      end
    end
  end

  a_stage_drained :
  assert property (@(posedge clk) disable iff (rst) window_d && !window && !sweep_reg |-> !stage_old);

endmodule

module bsr_timer_bank_checker #(
    parameter int BUF_DEPTH = 16,
    parameter int TAKE_DEPTH = 4,
    parameter int SLOTS = 3
) (
    input logic clk,
    input logic rst,
    input logic sweep,
    input logic scan_read,
    input logic window,
    input logic issue,
    input logic do_arm,
    input logic s1_valid_reg,
    input logic s2_valid_reg,
    input logic scan_d1_reg,
    input logic scan_d2_reg,
    input logic s_push_valid,
    input logic s_push_ready,
    input logic take_valid,
    input logic take_room,
    input logic result_load,
    input logic [31:0] count_reg,
    input logic [31:0] take_count_reg,
    input logic [31:0] free_slots
);

  logic window_d;
  int   old_left;

  // one access a cycle on the single port
  a_port_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {sweep, s2_valid_reg, scan_read, issue}
  ));

  // the read-modify-write pipeline is empty whenever the scan runs
  a_scan_alone :
  assert property (@(posedge clk) disable iff (rst)
      scan_read || scan_d1_reg || scan_d2_reg |-> !s1_valid_reg && !s2_valid_reg && !window);

  // buffers stay in bounds
  a_arm_bound :
  assert property (@(posedge clk) disable iff (rst) count_reg <= BUF_DEPTH);

  a_take_bound :
  assert property (@(posedge clk) disable iff (rst) take_count_reg <= TAKE_DEPTH);

  a_take_room :
  assert property (@(posedge clk) disable iff (rst) take_room == (take_count_reg != TAKE_DEPTH));

  // a take result always finds an empty slot
  a_slot_free :
  assert property (@(posedge clk) disable iff (rst) result_load |-> free_slots != 0);

  bsr_stream_checker #(
      .WIDTH(1)
  ) u_push (
      .clk  (clk),
      .rst  (rst),
      .valid(s_push_valid),
      .ready(s_push_ready),
      .data (1'b0)
  );

  // every arm buffered when the write window opens is written before it closes
  always_ff @(posedge clk) begin
    if (rst) begin
      window_d <= 1'b0;
      old_left <= 0;
    end else begin
      window_d <= window;
      if (window && !window_d) begin
        old_left <= int'(count_reg) - (do_arm ? 1 : 0);
      end else if (do_arm && old_left > 0) begin
        old_left <= old_left - 1;
      end
    end
  end

  a_arms_drained :
  assert property (@(posedge clk) disable iff (rst) window_d && !window && !sweep |-> old_left == 0);

endmodule

module bsr_timer_deliver_checker #(
    parameter int ROWS = 256,
    parameter int ROW_W = 8
) (
    input logic clk,
    input logic rst,
    input logic [ROWS-1:0] summary_reg,
    input logic [ROW_W-1:0] next_row_reg,
    input logic bitmap_free,
    input logic bitmap_write,
    input logic write_back,
    input logic fetch,
    input logic s_wait_free,
    input logic m_local_valid,
    input logic m_local_ready
);

  // the scan and the scanner never write the bitmap together
  a_bitmap_port :
  assert property (@(posedge clk) disable iff (rst) !(bitmap_write && write_back));

  a_fetch_free :
  assert property (@(posedge clk) disable iff (rst) fetch |-> bitmap_free);

  // the scanner only reads a bitmap row that holds expiries
  a_fetch_summary :
  assert property (@(posedge clk) disable iff (rst) fetch |-> summary_reg[next_row_reg]);

  // a new item is presented only while a wait entry is free
  a_wait_free :
  assert property (@(posedge clk) disable iff (rst) m_local_valid && !$past(
      m_local_valid && !m_local_ready
  ) && !$past(
      rst
  ) |-> $past(
      s_wait_free
  ));

endmodule

bind bsr_timer bsr_timer_checker #(
    .NUM_QP(NUM_QP),
    .COUNT_W(COUNT_W),
    .BUF_DEPTH(BUF_DEPTH),
    .RESULT_SLOTS(RESULT_SLOTS)
) u_bsr_timer_checker (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .s_arm_valid(s_arm_valid),
    .s_arm_ready(s_arm_ready),
    .s_arm_qpn(s_arm_qpn),
    .s_arm_kind(s_arm_kind),
    .s_arm_gen(s_arm_gen),
    .s_arm_ticks(s_arm_ticks),
    .m_local_valid(m_local_valid),
    .m_local_ready(m_local_ready),
    .m_local_data(m_local_data),
    .phase_reg(phase_reg),
    .scan_period_reg(scan_period_reg),
    .sweep_reg(sweep_reg),
    .synced_reg(synced_reg),
    .window(window),
    .stage_valid_reg(stage_valid_reg),
    .stage_move(stage_move)
);

bind bsr_timer_bank bsr_timer_bank_checker #(
    .BUF_DEPTH(BUF_DEPTH),
    .TAKE_DEPTH(TAKE_DEPTH),
    .SLOTS(SLOTS)
) u_bsr_timer_bank_checker (
    .clk(clk),
    .rst(rst),
    .sweep(sweep),
    .scan_read(scan_read),
    .window(window),
    .issue(issue),
    .do_arm(do_arm),
    .s1_valid_reg(s1_valid_reg),
    .s2_valid_reg(s2_valid_reg),
    .scan_d1_reg(scan_d1_reg),
    .scan_d2_reg(scan_d2_reg),
    .s_push_valid(s_push_valid),
    .s_push_ready(s_push_ready),
    .take_valid(take_valid),
    .take_room(take_room),
    .result_load(result_load),
    .count_reg(32'(count_reg)),
    .take_count_reg(32'(take_count_reg)),
    .free_slots(32'(free_slots))
);

bind bsr_timer_deliver bsr_timer_deliver_checker #(
    .ROWS (ROWS),
    .ROW_W(ROW_W)
) u_bsr_timer_deliver_checker (
    .clk(clk),
    .rst(rst),
    .summary_reg(summary_reg),
    .next_row_reg(next_row_reg),
    .bitmap_free(bitmap_free),
    .bitmap_write(bitmap_write),
    .write_back(write_back),
    .fetch(fetch),
    .s_wait_free(s_wait_free),
    .m_local_valid(m_local_valid),
    .m_local_ready(m_local_ready)
);
