// QP scheduler

`include "bsr_defs.vh"

module bsr_sched (
    input wire clk,
    input wire rst,

    input  wire                 s_db_valid,
    output wire                 s_db_ready,
    input  wire [`BSR_DB_W-1:0] s_db_data,

    input  wire                   s_sess_valid,
    output wire                   s_sess_ready,
    input  wire [ `BSR_QPN_W-1:0] s_sess_qpn,
    input  wire [            1:0] s_sess_status,
    input  wire [`BSR_TICK_W-1:0] s_sess_resume,
    input  wire                   s_sess_paced,

    input wire [23:0] cfg_quantum,

    output wire                 m_local_valid,
    input  wire                 m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data
);

  // per-QP states, two bits each
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACTIVE = 2'd1;
  localparam [1:0] ST_ACTIVE_DB = 2'd2;
  localparam [1:0] ST_BLOCKED = 2'd3;

  // session-end status
  localparam [1:0] SESS_IDLE = 2'd0;
  localparam [1:0] SESS_MORE = 2'd1;
  localparam [1:0] SESS_BLOCKED = 2'd2;
  localparam [1:0] SESS_WAKE = 2'd3;

  localparam NUM_QP = `BSR_NUM_QP;
  localparam QPN_W = `BSR_QPN_W;
  localparam QP_PER_WORD = 16;
  localparam LANE_W = 4;
  localparam WORD_W = 2 * QP_PER_WORD;
  localparam WORDS = NUM_QP / QP_PER_WORD;
  localparam WADDR_W = QPN_W - LANE_W;
  localparam [WADDR_W-1:0] LAST_WORD = {WADDR_W{1'b1}};
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] OUT_DEPTH_COUNT = OUT_DEPTH;
  localparam READY_COUNT_W = $clog2(NUM_QP + 1);

  // state RAM initialisation
  reg init_reg;
  reg init_next;
  reg [WADDR_W-1:0] init_addr_reg;
  reg [WADDR_W-1:0] init_addr_next;

  // event stage
  reg e1_valid_reg;
  reg e1_valid_next;
  reg e1_is_db_reg;
  reg e1_is_db_next;
  reg [QPN_W-1:0] e1_qpn_reg;
  reg [QPN_W-1:0] e1_qpn_next;
  reg [1:0] e1_status_reg;
  reg [1:0] e1_status_next;
  reg [`BSR_IDX_W-1:0] e1_index_reg;
  reg [`BSR_IDX_W-1:0] e1_index_next;
  reg turn_reg;
  reg turn_next;

  // last state write, for the read-after-write bypass
  reg last_valid_reg;
  reg last_valid_next;
  reg [WADDR_W-1:0] last_addr_reg;
  reg [WADDR_W-1:0] last_addr_next;
  reg [WORD_W-1:0] last_data_reg;
  reg [WORD_W-1:0] last_data_next;

  reg [WORD_W-1:0] word_cur;
  reg [WORD_W-1:0] word_new;
  reg [1:0] state_cur;
  reg [1:0] state_new;
  reg enqueue;

  wire [WORD_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [WADDR_W-1:0] ram_wr_addr;
  wire [WORD_W-1:0] ram_wr_data;

  wire ready_in_ready;
  wire ready_out_valid;
  wire [QPN_W-1:0] ready_out_qpn;
  wire [READY_COUNT_W-1:0] ready_count;

  wire out_in_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_push_db;
  wire out_push_grant;
  wire out_push;
  reg [`BSR_LI_W-1:0] out_item;

  wire [`BSR_QPN_W-1:0] db_qpn = s_db_data[`BSR_DB_TARGET];
  wire [`BSR_IDX_W-1:0] db_index = s_db_data[`BSR_DB_VALUE];
  wire [WADDR_W-1:0] e1_word_addr = e1_qpn_reg[QPN_W-1:LANE_W];
  wire [LANE_W-1:0] e1_lane = e1_qpn_reg[LANE_W-1:0];

  // Only SQ doorbells arrive on this stream and the arm bits are for CQs. The
  // ready FIFO holds every QP at most once, so it never fills.
  wire unused_ok = &{1'b0, s_db_data[`BSR_DB_KIND], s_db_data[`BSR_DB_ARM], s_sess_resume,
      ready_count, ready_in_ready, out_in_ready, 1'b0};

  // output room: a doorbell taken now is pushed next cycle
  wire [OUT_COUNT_W:0] out_reserved = {1'b0, out_count} +
      {{OUT_COUNT_W{1'b0}}, e1_valid_reg && e1_is_db_reg} + {{OUT_COUNT_W{1'b0}}, out_push_grant};
  wire db_room = out_reserved < {1'b0, OUT_DEPTH_COUNT};

  // alternate between doorbells and session ends when both wait
  wire take_sess = !rst && !init_reg && s_sess_valid && (!s_db_valid || !db_room || turn_reg);
  wire take_db = !rst && !init_reg && s_db_valid && db_room && !take_sess;

  assign s_sess_ready = take_sess;
  assign s_db_ready   = take_db;

  always @(*) begin
    e1_valid_next = take_sess || take_db;
    e1_is_db_next = take_db;
    e1_qpn_next = take_db ? db_qpn : s_sess_qpn;
    e1_status_next = s_sess_paced ? SESS_MORE : s_sess_status;
    e1_index_next = db_index;
    turn_next = turn_reg;
    if (take_sess) begin
      turn_next = 1'b0;
    end else if (take_db) begin
      turn_next = 1'b1;
    end
  end

  // sweep the state RAM to idle after reset
  always @(*) begin
    init_next = init_reg;
    init_addr_next = init_addr_reg;
    if (init_reg) begin
      init_addr_next = init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_WORD) begin
        init_next = 1'b0;
      end
    end
  end

  bsr_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(take_sess || take_db),
      .rd_addr(e1_qpn_next[QPN_W-1:LANE_W]),
      .rd_data(ram_rd_data)
  );

  // next state of the QP in the event stage
  always @(*) begin
    word_cur = ram_rd_data;
    if (last_valid_reg && last_addr_reg == e1_word_addr) begin
      word_cur = last_data_reg;
    end
    state_cur = word_cur[e1_lane*2+:2];
    state_new = state_cur;
    enqueue   = 1'b0;

    if (e1_is_db_reg) begin
      case (state_cur)
        ST_IDLE: begin
          state_new = ST_ACTIVE;
          enqueue   = 1'b1;
        end
        ST_ACTIVE: state_new = ST_ACTIVE_DB;
        default:   state_new = state_cur;
      endcase
    end else begin
      case (e1_status_reg)
        SESS_IDLE: begin
          if (state_cur == ST_ACTIVE_DB) begin
            state_new = ST_ACTIVE;
            enqueue   = 1'b1;
          end else if (state_cur == ST_ACTIVE) begin
            state_new = ST_IDLE;
          end
        end
        SESS_MORE: begin
          if (state_cur == ST_ACTIVE || state_cur == ST_ACTIVE_DB) begin
            state_new = ST_ACTIVE;
            enqueue   = 1'b1;
          end
        end
        SESS_BLOCKED: begin
          if (state_cur == ST_ACTIVE || state_cur == ST_ACTIVE_DB) begin
            state_new = ST_BLOCKED;
          end
        end
        SESS_WAKE: begin
          if (state_cur == ST_IDLE || state_cur == ST_BLOCKED) begin
            state_new = ST_ACTIVE;
            enqueue   = 1'b1;
          end else begin
            state_new = ST_ACTIVE_DB;
          end
        end
      endcase
    end

    word_new = word_cur;
    word_new[e1_lane*2+:2] = state_new;
  end

  assign ram_wr_en   = init_reg || e1_valid_reg;
  assign ram_wr_addr = init_reg ? init_addr_reg : e1_word_addr;
  assign ram_wr_data = init_reg ? {WORD_W{1'b0}} : word_new;

  always @(*) begin
    last_valid_next = e1_valid_reg;
    last_addr_next  = e1_word_addr;
    last_data_next  = word_new;
  end

  // ready QPs in arrival order
  bsr_fifo_ram #(
      .WIDTH(QPN_W),
      .DEPTH(NUM_QP)
  ) u_ready_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(e1_valid_reg && enqueue),
      .s_ready(ready_in_ready),
      .s_data(e1_qpn_reg),
      .m_valid(ready_out_valid),
      .m_ready(out_push_grant),
      .m_data(ready_out_qpn),
      .count(ready_count)
  );

  // one item a cycle toward the cache, doorbells first
  assign out_push_db = e1_valid_reg && e1_is_db_reg;
  assign out_push_grant = ready_out_valid && !out_push_db && (out_count < OUT_DEPTH_COUNT - 1'b1);
  assign out_push = out_push_db || out_push_grant;

  always @(*) begin
    out_item = {`BSR_LI_W{1'b0}};
    if (out_push_db) begin
      out_item[`BSR_LI_KIND] = `BSR_LK_SQ_DB;
      out_item[`BSR_LI_QPN]  = e1_qpn_reg;
      out_item[`BSR_LI_BODY] = {{(`BSR_LI_BODY_W - `BSR_IDX_W) {1'b0}}, e1_index_reg};
    end else begin
      out_item[`BSR_LI_KIND] = `BSR_LK_GRANT;
      out_item[`BSR_LI_QPN]  = ready_out_qpn;
      out_item[`BSR_LI_BODY] = {{(`BSR_LI_BODY_W - 24) {1'b0}}, cfg_quantum};
    end
  end

  bsr_fifo #(
      .WIDTH(`BSR_LI_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(out_push),
      .s_ready(out_in_ready),
      .s_data(out_item),
      .m_valid(m_local_valid),
      .m_ready(m_local_ready),
      .m_data(m_local_data),
      .count(out_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      init_reg <= 1'b1;
      init_addr_reg <= {WADDR_W{1'b0}};
      e1_valid_reg <= 1'b0;
      e1_is_db_reg <= 1'b0;
      e1_qpn_reg <= {QPN_W{1'b0}};
      e1_status_reg <= SESS_IDLE;
      e1_index_reg <= {`BSR_IDX_W{1'b0}};
      turn_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      last_addr_reg <= {WADDR_W{1'b0}};
      last_data_reg <= {WORD_W{1'b0}};
    end else begin
      init_reg <= init_next;
      init_addr_reg <= init_addr_next;
      e1_valid_reg <= e1_valid_next;
      e1_is_db_reg <= e1_is_db_next;
      e1_qpn_reg <= e1_qpn_next;
      e1_status_reg <= e1_status_next;
      e1_index_reg <= e1_index_next;
      turn_reg <= turn_next;
      last_valid_reg <= last_valid_next;
      last_addr_reg <= last_addr_next;
      last_data_reg <= last_data_next;
    end
  end

endmodule
