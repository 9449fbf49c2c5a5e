// QP scheduler

`include "bsr_defs.vh"

module bsr_sched #(
    parameter CAL_ENTRIES = 4096,
    parameter CAL_BUCKETS = 256,
    parameter GRANTS = 16
) (
    input wire clk,
    input wire rst,

    input wire [`BSR_TICK_W-1:0] tick_now,

    input  wire                 s_db_valid,
    output wire                 s_db_ready,
    input  wire [`BSR_DB_W-1:0] s_db_data,

    input  wire                   s_sess_valid,
    output wire                   s_sess_ready,
    input  wire [ `BSR_QPN_W-1:0] s_sess_qpn,
    input  wire [            1:0] s_sess_status,
    input  wire [`BSR_TICK_W-1:0] s_sess_resume,
    input  wire                   s_sess_paced,

    input  wire                  s_back_valid,
    output wire                  s_back_ready,
    input  wire [`BSR_QPN_W-1:0] s_back_qpn,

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
  localparam QP_PER_WORD = 32;
  localparam LANE_W = 5;
  localparam WORD_W = 2 * QP_PER_WORD;
  localparam WORDS = NUM_QP / QP_PER_WORD;
  localparam WADDR_W = QPN_W - LANE_W;
  localparam [WADDR_W-1:0] LAST_WORD = {WADDR_W{1'b1}};
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] OUT_DEPTH_COUNT = OUT_DEPTH;
  localparam READY_COUNT_W = $clog2(NUM_QP + 1);
  localparam INS_DEPTH = 4;
  localparam INS_COUNT_W = $clog2(INS_DEPTH + 1);
  localparam [INS_COUNT_W-1:0] INS_DEPTH_COUNT = INS_DEPTH;
  localparam GRANT_CW = $clog2(GRANTS + 1);
  localparam [GRANT_CW-1:0] GRANT_LIMIT = GRANTS;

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
  reg e1_is_rel_reg;
  reg e1_is_rel_next;
  reg e1_paced_reg;
  reg e1_paced_next;
  reg [`BSR_TICK_W-1:0] e1_resume_reg;
  reg [`BSR_TICK_W-1:0] e1_resume_next;
  reg [QPN_W-1:0] e1_qpn_reg;
  reg [QPN_W-1:0] e1_qpn_next;
  reg [1:0] e1_status_reg;
  reg [1:0] e1_status_next;
  reg [`BSR_IDX_W-1:0] e1_index_reg;
  reg [`BSR_IDX_W-1:0] e1_index_next;
  reg turn_reg;
  reg turn_next;
  reg back_turn_reg;
  reg back_turn_next;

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
  reg defer;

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

  // grants not yet ended by the transmit unit
  reg [GRANT_CW-1:0] grants_out_reg;
  reg [GRANT_CW-1:0] grants_out_next;

  wire ins_valid;
  wire ins_ready;
  wire ins_in_ready;
  wire [INS_COUNT_W-1:0] ins_count;
  wire [`BSR_QPN_W-1:0] ins_qpn;
  wire [`BSR_TICK_W-1:0] ins_resume;
  wire rel_valid;
  wire [`BSR_QPN_W-1:0] rel_qpn;
  wire cal_busy;
  wire cal_full_release;

  wire [`BSR_QPN_W-1:0] db_qpn = s_db_data[`BSR_DB_TARGET];
  wire [`BSR_IDX_W-1:0] db_index = s_db_data[`BSR_DB_VALUE];
  wire [WADDR_W-1:0] e1_word_addr = e1_qpn_reg[QPN_W-1:LANE_W];
  wire [LANE_W-1:0] e1_lane = e1_qpn_reg[LANE_W-1:0];

  // Only SQ doorbells arrive on this stream and the arm bits are for CQs. The
  // ready FIFO holds every QP at most once, so it never fills.
  wire unused_ok = &{1'b0, s_db_data[`BSR_DB_KIND], s_db_data[`BSR_DB_ARM], ready_count,
      ready_in_ready, out_in_ready, ins_in_ready, cal_full_release, 1'b0};

  // output room: a doorbell taken now is pushed next cycle
  wire [OUT_COUNT_W:0] out_reserved = {1'b0, out_count} +
      {{OUT_COUNT_W{1'b0}}, e1_valid_reg && e1_is_db_reg} + {{OUT_COUNT_W{1'b0}}, out_push_grant};
  wire db_room = out_reserved < {1'b0, OUT_DEPTH_COUNT};

  // room for a paced end that leaves the event stage next cycle
  wire [INS_COUNT_W:0] ins_reserved = {1'b0, ins_count} + {{INS_COUNT_W{1'b0}}, e1_valid_reg};
  wire ins_room = ins_reserved < {1'b0, INS_DEPTH_COUNT};

  // Releases from the calendar go first. Doorbells and session ends
  // alternate when both wait. Only the readies see rst, because the event
  // stage clears in reset anyway, and rst would otherwise reach the state RAM
  // address through the take.
  wire take_open = !init_reg && !cal_busy;
  wire take_rel = take_open && rel_valid;
  // GRANTs that the cache sends back end like a declined session, and take
  // turns with the session ends of bsr_req_tx.
  wire end_valid = s_sess_valid || s_back_valid;
  wire end_from_back = s_back_valid && (!s_sess_valid || back_turn_reg);
  wire sess_can = take_open && !rel_valid && end_valid && ins_room;
  wire db_can = take_open && !rel_valid && s_db_valid && db_room;
  wire take_sess = sess_can && (!db_can || turn_reg);
  wire take_db = db_can && !take_sess;
  wire [1:0] end_status = end_from_back ? SESS_MORE : s_sess_status;

  assign s_sess_ready = take_sess && !end_from_back && !rst;
  assign s_back_ready = take_sess && end_from_back && !rst;
  assign s_db_ready   = take_db && !rst;

  always @(*) begin
    e1_valid_next = take_rel || take_sess || take_db;
    e1_is_db_next = take_db;
    e1_is_rel_next = take_rel;
    e1_paced_next = take_sess && !end_from_back && s_sess_paced;
    e1_resume_next = s_sess_resume;
    e1_qpn_next = take_rel ? rel_qpn : (take_db ? db_qpn : (end_from_back ? s_back_qpn : s_sess_qpn));
    e1_status_next = take_rel ? SESS_MORE : end_status;
    e1_index_next = db_index;
    turn_next = turn_reg;
    back_turn_next = back_turn_reg;
    if (take_sess) begin
      turn_next = 1'b0;
      back_turn_next = !end_from_back;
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
      .rd_en(e1_valid_next),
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
    defer     = 1'b0;

    // a released QP keeps its state and joins the ready FIFO
    if (e1_is_rel_reg) begin
      enqueue = 1'b1;
    end else if (e1_is_db_reg) begin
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

    // a paced end waits in the calendar instead of the ready FIFO
    if (!e1_is_rel_reg && !e1_is_db_reg && e1_paced_reg && e1_status_reg != SESS_WAKE) begin
      defer   = enqueue;
      enqueue = 1'b0;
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

  // paced QPs on their way to the calendar
  bsr_fifo #(
      .WIDTH(QPN_W + `BSR_TICK_W),
      .DEPTH(INS_DEPTH)
  ) u_ins_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(e1_valid_reg && defer),
      .s_ready(ins_in_ready),
      .s_data({e1_resume_reg, e1_qpn_reg}),
      .m_valid(ins_valid),
      .m_ready(ins_ready),
      .m_data({ins_resume, ins_qpn}),
      .count(ins_count)
  );

  bsr_sched_cal #(
      .ENTRIES(CAL_ENTRIES),
      .BUCKETS(CAL_BUCKETS)
  ) u_cal (
      .clk(clk),
      .rst(rst),
      .tick_now(tick_now),
      .s_ins_valid(ins_valid),
      .s_ins_ready(ins_ready),
      .s_ins_qpn(ins_qpn),
      .s_ins_resume(ins_resume),
      .m_rel_valid(rel_valid),
      .m_rel_ready(take_rel),
      .m_rel_qpn(rel_qpn),
      .busy(cal_busy),
      .full_release(cal_full_release)
  );

  // ready QPs in arrival order, four to a RAM word
  bsr_fifo_packed #(
      .WIDTH(QPN_W),
      .PACK (4),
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

  // Hold grants once every transmit session is taken. A grant that reached
  // bsr_req_tx without a free session would block the cache's local lane,
  // and with it the items that let the sessions finish.
  wire grant_room = grants_out_reg != GRANT_LIMIT;
  assign out_push_grant = ready_out_valid && !out_push_db && (out_count < OUT_DEPTH_COUNT - 1'b1) &&
      grant_room;
  assign out_push = out_push_db || out_push_grant;

  // Count grants out, and return one at each session end
  wire sess_end = take_sess && end_status != SESS_WAKE;
  always @(*) begin
    grants_out_next = grants_out_reg;
    if (out_push_grant && !sess_end) begin
      grants_out_next = grants_out_reg + 1'b1;
    end else if (sess_end && !out_push_grant) begin
      grants_out_next = grants_out_reg - 1'b1;
    end
  end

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
      turn_reg <= 1'b0;
      back_turn_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      grants_out_reg <= {GRANT_CW{1'b0}};
    end else begin
      init_reg <= init_next;
      init_addr_reg <= init_addr_next;
      e1_valid_reg <= e1_valid_next;
      turn_reg <= turn_next;
      back_turn_reg <= back_turn_next;
      last_valid_reg <= last_valid_next;
      grants_out_reg <= grants_out_next;
    end
  end

  // Load the event and bypass fields, which e1_valid_reg and last_valid_reg guard
  always @(posedge clk) begin
    e1_is_db_reg <= e1_is_db_next;
    e1_is_rel_reg <= e1_is_rel_next;
    e1_paced_reg <= e1_paced_next;
    e1_resume_reg <= e1_resume_next;
    e1_qpn_reg <= e1_qpn_next;
    e1_status_reg <= e1_status_next;
    e1_index_reg <= e1_index_next;
    last_addr_reg <= last_addr_next;
    last_data_reg <= last_data_next;
  end

endmodule
