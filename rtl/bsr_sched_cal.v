// Pacing calendar

`include "bsr_defs.vh"

module bsr_sched_cal #(
    parameter ENTRIES = 4096,
    parameter BUCKETS = 256
) (
    input wire clk,
    input wire rst,

    input wire [`BSR_TICK_W-1:0] tick_now,

    input  wire                   s_ins_valid,
    output wire                   s_ins_ready,
    input  wire [ `BSR_QPN_W-1:0] s_ins_qpn,
    input  wire [`BSR_TICK_W-1:0] s_ins_resume,

    output wire                  m_rel_valid,
    input  wire                  m_rel_ready,
    output wire [`BSR_QPN_W-1:0] m_rel_qpn,

    output wire busy,
    output wire full_release
);

  localparam QPN_W = `BSR_QPN_W;
  localparam TICK_W = `BSR_TICK_W;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam BUCKET_W = $clog2(BUCKETS);
  localparam ENTRY_W = QPN_W + TICK_W + INDEX_W;
  localparam HEAD_W = INDEX_W + 1;
  localparam LAST_ENTRY = ENTRIES - 1;
  localparam LAST_BUCKET = BUCKETS - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_ENTRY[INDEX_W-1:0];
  localparam [TICK_W-1:0] SPAN = LAST_BUCKET[TICK_W-1:0];
  localparam [BUCKET_W-1:0] SPAN_BUCKETS = LAST_BUCKET[BUCKET_W-1:0];
  localparam REL_DEPTH = 4;

  // pool entry fields
  localparam E_QPN = 0;
  localparam E_RESUME = QPN_W;
  localparam E_NEXT = QPN_W + TICK_W;

  localparam [1:0] OP_INSERT = 2'd0;
  localparam [1:0] OP_DETACH = 2'd1;
  localparam [1:0] OP_CLEAR = 2'd2;

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_DETACH = 2'd1;
  localparam [1:0] WALK_READ = 2'd2;

  // free-list fill and bucket clear after reset
  reg init_reg;
  reg [INDEX_W-1:0] init_index_reg;

  // bucket being drained
  reg [TICK_W-1:0] drain_tick_reg;
  reg [TICK_W-1:0] drain_tick_next;
  reg [1:0] walk_state_reg;
  reg [1:0] walk_state_next;
  reg [INDEX_W-1:0] walk_entry_reg;
  reg [INDEX_W-1:0] walk_entry_next;

  // head write stage
  reg b_valid_reg;
  reg [1:0] b_op_reg;
  reg [BUCKET_W-1:0] b_bucket_reg;
  reg [INDEX_W-1:0] b_entry_reg;
  reg [QPN_W-1:0] b_qpn_reg;
  reg [TICK_W-1:0] b_resume_reg;

  // last head write, for the read-after-write bypass
  reg last_valid_reg;
  reg [BUCKET_W-1:0] last_bucket_reg;
  reg [HEAD_W-1:0] last_head_reg;

  reg a_valid;
  reg [1:0] a_op;
  reg [BUCKET_W-1:0] a_bucket;
  reg [INDEX_W-1:0] a_entry;
  reg [QPN_W-1:0] a_qpn;
  reg [TICK_W-1:0] a_resume;
  reg ins_take;
  reg ins_direct;
  reg walk_release;
  reg walk_reinsert;
  reg walk_advance;
  reg pool_rd_en;
  reg [INDEX_W-1:0] pool_rd_addr;
  reg rel_push;
  reg [QPN_W-1:0] rel_qpn;
  reg [HEAD_W-1:0] head_old;
  reg head_wr_en;
  reg [HEAD_W-1:0] head_wr_data;
  reg pool_wr_en;
  reg [ENTRY_W-1:0] pool_wr_data;

  wire [HEAD_W-1:0] head_rd_data;
  wire [ENTRY_W-1:0] pool_rd_data;
  wire free_valid;
  wire [INDEX_W-1:0] free_index;
  wire free_in_ready;
  wire rel_in_ready;
  wire [$clog2(ENTRIES+1)-1:0] free_count;
  wire [$clog2(REL_DEPTH+1)-1:0] rel_count;

  wire unused_ok = &{1'b0, free_in_ready, free_count, rel_count, 1'b0};

  // walker view of the entry just read
  wire [QPN_W-1:0] walk_qpn = pool_rd_data[E_QPN+:QPN_W];
  wire [TICK_W-1:0] walk_resume = pool_rd_data[E_RESUME+:TICK_W];
  wire [INDEX_W-1:0] walk_next = pool_rd_data[E_NEXT+:INDEX_W];
  wire [TICK_W-1:0] walk_late = tick_now - walk_resume;
  wire walk_due = !walk_late[TICK_W-1];
  wire walk_last = walk_next == walk_entry_reg;
  wire [TICK_W-1:0] drain_late = tick_now - drain_tick_reg;
  wire drain_due = !drain_late[TICK_W-1];

  // new entries that are due already, or find no free entry, skip the calendar
  wire [TICK_W-1:0] ins_late = tick_now - s_ins_resume;
  wire ins_now = !ins_late[TICK_W-1];

  assign busy = init_reg;
  assign full_release = ins_take && !free_valid && !ins_now;

  // bucket of an entry that waits: its own tick, or the farthest bucket
  function [BUCKET_W-1:0] bucket_of;
    input [TICK_W-1:0] resume;
    input [TICK_W-1:0] drain;
    reg [TICK_W-1:0] ahead;
    begin
      ahead = resume - drain;
      bucket_of = (ahead < SPAN) ? resume[BUCKET_W-1:0] : drain[BUCKET_W-1:0] + SPAN_BUCKETS;
    end
  endfunction

  // choose one operation a cycle: walker first, then a detach, then inserts
  always @(*) begin
    a_valid = 1'b0;
    a_op = OP_INSERT;
    a_bucket = bucket_of(s_ins_resume, drain_tick_reg);
    a_entry = free_index;
    a_qpn = s_ins_qpn;
    a_resume = s_ins_resume;
    ins_take = 1'b0;
    ins_direct = 1'b0;
    walk_release = 1'b0;
    walk_reinsert = 1'b0;
    walk_advance = 1'b0;
    rel_push = 1'b0;
    rel_qpn = s_ins_qpn;
    walk_state_next = walk_state_reg;
    walk_entry_next = walk_entry_reg;
    drain_tick_next = drain_tick_reg;

    if (init_reg) begin
      a_valid  = 1'b1;
      a_op     = OP_CLEAR;
      a_bucket = init_index_reg[BUCKET_W-1:0];
    end else if (walk_state_reg == WALK_READ) begin
      if (walk_due) begin
        walk_release = rel_in_ready;
        rel_push = rel_in_ready;
        rel_qpn = walk_qpn;
      end else begin
        walk_reinsert = 1'b1;
        a_valid = 1'b1;
        a_bucket = bucket_of(walk_resume, drain_tick_reg);
        a_entry = walk_entry_reg;
        a_qpn = walk_qpn;
        a_resume = walk_resume;
      end
      walk_advance = walk_release || walk_reinsert;
      if (walk_advance) begin
        walk_entry_next = walk_next;
        if (walk_last) begin
          walk_state_next = WALK_IDLE;
          drain_tick_next = drain_tick_reg + 1'b1;
        end
      end
    end else if (walk_state_reg == WALK_IDLE && drain_due) begin
      a_valid = 1'b1;
      a_op = OP_DETACH;
      a_bucket = drain_tick_reg[BUCKET_W-1:0];
      walk_state_next = WALK_DETACH;
    end else if (s_ins_valid && rel_in_ready) begin
      ins_take = 1'b1;
      ins_direct = ins_now || !free_valid;
      a_valid = !ins_direct;
      rel_push = ins_direct;
    end

    // the detach result arrives in the write stage
    if (b_valid_reg && b_op_reg == OP_DETACH) begin
      if (head_old[INDEX_W]) begin
        walk_state_next = WALK_READ;
        walk_entry_next = head_old[INDEX_W-1:0];
      end else begin
        walk_state_next = WALK_IDLE;
        drain_tick_next = drain_tick_reg + 1'b1;
      end
    end
  end

  assign s_ins_ready = ins_take;

  bsr_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH(HEAD_W)
  ) u_head_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(head_wr_en),
      .wr_addr(b_bucket_reg),
      .wr_data(head_wr_data),
      .rd_en(a_valid),
      .rd_addr(a_bucket),
      .rd_data(head_rd_data)
  );

  // write stage: link the entry in front of the bucket, or empty the bucket
  always @(*) begin
    head_old = head_rd_data;
    if (last_valid_reg && last_bucket_reg == b_bucket_reg) begin
      head_old = last_head_reg;
    end

    head_wr_en = b_valid_reg;
    head_wr_data = {1'b1, b_entry_reg};
    pool_wr_en = 1'b0;
    pool_wr_data = {ENTRY_W{1'b0}};
    pool_wr_data[E_QPN+:QPN_W] = b_qpn_reg;
    pool_wr_data[E_RESUME+:TICK_W] = b_resume_reg;
    pool_wr_data[E_NEXT+:INDEX_W] = head_old[INDEX_W] ? head_old[INDEX_W-1:0] : b_entry_reg;
    if (b_op_reg == OP_INSERT) begin
      pool_wr_en = b_valid_reg;
    end else begin
      head_wr_data = {HEAD_W{1'b0}};
    end
  end

  // the walker reads the head of a detached list, then follows the links
  always @(*) begin
    pool_rd_en   = 1'b0;
    pool_rd_addr = walk_next;
    if (b_valid_reg && b_op_reg == OP_DETACH && head_old[INDEX_W]) begin
      pool_rd_en   = 1'b1;
      pool_rd_addr = head_old[INDEX_W-1:0];
    end else if (walk_advance && !walk_last) begin
      pool_rd_en = 1'b1;
    end
  end

  bsr_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_pool_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(pool_wr_en),
      .wr_addr(b_entry_reg),
      .wr_data(pool_wr_data),
      .rd_en(pool_rd_en),
      .rd_addr(pool_rd_addr),
      .rd_data(pool_rd_data)
  );

  // free entries, filled with every index after reset
  bsr_fifo_packed #(
      .WIDTH(INDEX_W),
      .PACK (4),
      .DEPTH(ENTRIES)
  ) u_free_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(init_reg || walk_release),
      .s_ready(free_in_ready),
      .s_data(init_reg ? init_index_reg : walk_entry_reg),
      .m_valid(free_valid),
      .m_ready(ins_take && a_valid),
      .m_data(free_index),
      .count(free_count)
  );

  bsr_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rel_push),
      .s_ready(rel_in_ready),
      .s_data(rel_qpn),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_qpn),
      .count(rel_count)
  );

  always @(posedge clk) begin
    b_bucket_reg <= a_bucket;
    b_entry_reg <= a_entry;
    b_qpn_reg <= a_qpn;
    b_resume_reg <= a_resume;
    last_bucket_reg <= b_bucket_reg;
    last_head_reg <= head_wr_data;
    walk_entry_reg <= walk_entry_next;
    if (rst) begin
      init_reg <= 1'b1;
      init_index_reg <= {INDEX_W{1'b0}};
      drain_tick_reg <= tick_now;
      walk_state_reg <= WALK_IDLE;
      b_valid_reg <= 1'b0;
      b_op_reg <= OP_INSERT;
      last_valid_reg <= 1'b0;
    end else begin
      if (init_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        if (init_index_reg == LAST_INDEX) begin
          init_reg <= 1'b0;
        end
        drain_tick_reg <= tick_now;
      end else begin
        drain_tick_reg <= drain_tick_next;
      end
      walk_state_reg <= walk_state_next;
      b_valid_reg <= a_valid;
      b_op_reg <= a_op;
      last_valid_reg <= head_wr_en;
    end
  end

endmodule
