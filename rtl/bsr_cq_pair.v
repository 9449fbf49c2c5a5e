// CQE pairing under load

`include "bsr_defs.vh"

module bsr_cq_pair #(
    parameter HOLD_DEPTH = 1024,
    parameter HOLD_LIMIT = 2048
) (
    input wire clk,
    input wire rst,

    // host write queue above the pairing threshold
    input wire pair_on,

    // CQEs in producer order, and release marks of other CQ items
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire                      s_release,
    input  wire [`BSR_TW_DATA_W-1:0] s_entry,
    input  wire [   `BSR_ADDR_W-1:0] s_addr,
    input  wire [    `BSR_CQN_W-1:0] s_cqn,
    input  wire                      s_event,
    input  wire [    `BSR_EQN_W-1:0] s_eqn,
    input  wire                      s_pairable,

    // one CQE, or two in one 64-byte half beat
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [2*`BSR_TW_DATA_W-1:0] m_entries,
    output wire                        m_pair,
    output wire [     `BSR_ADDR_W-1:0] m_addr,
    output wire [      `BSR_CQN_W-1:0] m_cqn,
    output wire                        m_event,
    output wire [      `BSR_EQN_W-1:0] m_eqn
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam CQN_W = `BSR_CQN_W;
  localparam EQN_W = `BSR_EQN_W;
  localparam ENTRY_W = 256;
  localparam HALF_W = ADDR_W - 6;
  localparam TABLE_W = ENTRY_W + HALF_W;
  localparam STAMP_W = 16;
  localparam HOLD_W = CQN_W + STAMP_W;
  localparam HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam OUT_DEPTH = 4;
  localparam OUT_W = 2 * ENTRY_W + 1 + ADDR_W + CQN_W + 1 + EQN_W;
  localparam WORD_W = 64;
  localparam BIT_W = 6;
  localparam WORDS = `BSR_NUM_CQ / WORD_W;
  localparam WORD_AW = CQN_W - BIT_W;
  localparam [STAMP_W-1:0] LIMIT = HOLD_LIMIT;

  // output kinds
  localparam [1:0] OUT_ALONE = 2'd0;
  localparam [1:0] OUT_PAIR = 2'd1;
  localparam [1:0] OUT_HELD = 2'd2;

  // cycle stamp for hold ages
  reg [STAMP_W-1:0] now_reg;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= {STAMP_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // Holds in the order they began. An entry whose CQE has since left stays
  // until it reaches the head, where it releases whatever its CQ then holds.
  // That release is early, never late, so the table needs no hold tags.
  wire hold_push;
  wire hold_room;
  wire hold_valid;
  wire hold_pop;
  wire [HOLD_W-1:0] hold_head;
  wire [HOLD_COUNT_W-1:0] hold_count;
  reg q1_valid_reg;
  reg [CQN_W-1:0] q1_cqn_reg;

  bsr_fifo_ram #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_holds (
      .clk(clk),
      .rst(rst),
      .s_valid(hold_push),
      .s_ready(hold_room),
      .s_data({q1_cqn_reg, now_reg}),
      .m_valid(hold_valid),
      .m_ready(hold_pop),
      .m_data(hold_head),
      .count(hold_count)
  );

  // release the oldest hold once it is due or the queue has drained
  wire [CQN_W-1:0] head_cqn = hold_head[STAMP_W+:CQN_W];
  wire [STAMP_W-1:0] head_age = now_reg - hold_head[STAMP_W-1:0];
  wire head_old = head_age >= LIMIT;
  reg head_old_reg;
  wire release_due = hold_valid && (!pair_on || head_old_reg);

  // Register the age test off the take path. It is cleared as the head
  // leaves, and a head seen old stays old, because the age wraps after 2^16
  // cycles.
  always @(posedge clk) begin
    if (rst) begin
      head_old_reg <= 1'b0;
    end else if (hold_pop) begin
      head_old_reg <= 1'b0;
    end else if (hold_valid && head_old) begin
      head_old_reg <= 1'b1;
    end
  end

  // take an item while the output queue has room for it and those in flight
  wire [2:0] out_count;
  wire out_room;
  reg q2_valid_reg;
  wire [2:0] in_flight = out_count + {2'd0, q1_valid_reg} + {2'd0, q2_valid_reg};
  wire room = in_flight < OUT_DEPTH;

  // With pairing off and nothing held or in flight, the input passes straight
  // to the output, so a light load sees no added cycles. A CQE offered that
  // way stays offered until taken, even if pairing turns on meanwhile.
  reg direct_wait_reg;
  wire direct = direct_wait_reg || (!pair_on && (hold_count == {HOLD_COUNT_W{1'b0}}) &&
      !q1_valid_reg && !q2_valid_reg && (out_count == 3'd0));

  always @(posedge clk) begin
    if (rst) begin
      direct_wait_reg <= 1'b0;
    end else begin
      direct_wait_reg <= direct && s_valid && !s_release && !m_ready;
    end
  end

  wire take_hold = room && release_due;
  wire take_in = room && !release_due && s_valid && !direct;
  wire take = take_hold || take_in;
  wire [CQN_W-1:0] p0_cqn = take_hold ? head_cqn : s_cqn;

  assign s_ready  = !rst && (direct ? (m_ready || (s_valid && s_release)) : (room && !release_due));
  assign hold_pop = take_hold;

  // stage 1 registers
  reg q1_release_reg;
  reg [ENTRY_W-1:0] q1_entry_reg;
  reg [ADDR_W-1:0] q1_addr_reg;
  reg q1_event_reg;
  reg [EQN_W-1:0] q1_eqn_reg;
  reg q1_pairable_reg;

  always @(posedge clk) begin
    if (rst) begin
      q1_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      q1_release_reg <= take_hold || s_release;
      q1_cqn_reg <= p0_cqn;
      q1_entry_reg <= s_entry;
      q1_addr_reg <= s_addr;
      q1_event_reg <= s_event;
      q1_eqn_reg <= s_eqn;
      q1_pairable_reg <= s_pairable;
    end
  end

  // Held bits, 64 to a word. A word not written since reset reads as zero,
  // and the last written word replaces the read when the item ahead wrote it.
  wire [WORD_AW-1:0] word_rd_addr = p0_cqn[CQN_W-1:BIT_W];
  wire [WORD_AW-1:0] word_addr = q1_cqn_reg[CQN_W-1:BIT_W];
  wire [BIT_W-1:0] word_bit = q1_cqn_reg[BIT_W-1:0];
  wire [WORD_W-1:0] word_rd;
  reg [WORDS-1:0] word_valid_reg;
  reg word_rd_valid_reg;
  reg last_valid_reg;
  reg [WORD_AW-1:0] last_addr_reg;
  reg [WORD_W-1:0] last_word_reg;
  wire word_wr;
  wire [WORD_W-1:0] word_new;

  always @(posedge clk) begin
    if (take) begin
      word_rd_valid_reg <= word_valid_reg[word_rd_addr];
    end
  end

  wire last_match = last_valid_reg && (last_addr_reg == word_addr);
  wire [WORD_W-1:0] word = last_match ? last_word_reg :
      (word_rd_valid_reg ? word_rd : {WORD_W{1'b0}});
  wire held = word[word_bit];

  bsr_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_held (
      .clk(clk),
      .rst(rst),
      .wr_en(word_wr),
      .wr_addr(word_addr),
      .wr_data(word_new),
      .rd_en(take),
      .rd_addr(word_rd_addr),
      .rd_data(word_rd)
  );

  // stage 1: pair with the held entry, hold, release, or pass alone
  wire first_half = !q1_addr_reg[5];
  wire holdable = pair_on && first_half && !q1_event_reg && q1_pairable_reg && hold_room;
  wire act_pair = q1_valid_reg && !q1_release_reg && held;
  wire act_held = q1_valid_reg && q1_release_reg && held;
  wire act_hold = q1_valid_reg && !q1_release_reg && !held && holdable;
  wire act_alone = q1_valid_reg && !q1_release_reg && !held && !holdable;

  assign word_wr   = act_pair || act_held || act_hold;
  assign word_new  = word ^ ({{(WORD_W - 1) {1'b0}}, 1'b1} << word_bit);
  assign hold_push = act_hold;

  always @(posedge clk) begin
    if (rst) begin
      word_valid_reg <= {WORDS{1'b0}};
      last_valid_reg <= 1'b0;
    end else if (word_wr) begin
      word_valid_reg[word_addr] <= 1'b1;
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (word_wr) begin
      last_addr_reg <= word_addr;
      last_word_reg <= word_new;
    end
  end

  // Held entries and their half-beat addresses, one per CQ. Every item makes
  // at most one access, so a single port serves: a hold writes, a pair or a
  // release reads the entry it takes.
  wire [TABLE_W-1:0] table_rd;

  bsr_ram_sp #(
      .DEPTH(`BSR_NUM_CQ),
      .WIDTH(TABLE_W)
  ) u_table (
      .clk(clk),
      .rst(rst),
      .en(word_wr),
      .wr_en(act_hold),
      .addr(q1_cqn_reg),
      .wr_data({q1_entry_reg, q1_addr_reg[ADDR_W-1:6]}),
      .rd_data(table_rd)
  );

  // stage 2 registers
  reg [1:0] q2_kind_reg;
  reg [ENTRY_W-1:0] q2_entry_reg;
  reg [ADDR_W-1:0] q2_addr_reg;
  reg [CQN_W-1:0] q2_cqn_reg;
  reg q2_event_reg;
  reg [EQN_W-1:0] q2_eqn_reg;

  always @(posedge clk) begin
    if (rst) begin
      q2_valid_reg <= 1'b0;
    end else begin
      q2_valid_reg <= act_pair || act_held || act_alone;
    end
  end

  always @(posedge clk) begin
    if (q1_valid_reg) begin
      q2_kind_reg  <= act_pair ? OUT_PAIR : (act_held ? OUT_HELD : OUT_ALONE);
      q2_entry_reg <= q1_entry_reg;
      q2_addr_reg  <= q1_addr_reg;
      q2_cqn_reg   <= q1_cqn_reg;
      q2_event_reg <= q1_event_reg && !q1_release_reg;
      q2_eqn_reg   <= q1_eqn_reg;
    end
  end

  // stage 2: the write, from the held entry where there is one
  wire [ENTRY_W-1:0] held_entry = table_rd[HALF_W+:ENTRY_W];
  wire [ADDR_W-1:0] held_addr = {table_rd[HALF_W-1:0], 6'd0};
  reg [2*ENTRY_W-1:0] out_entries;
  reg out_pair;
  reg [ADDR_W-1:0] out_addr;

  always @(*) begin
    case (q2_kind_reg)
      OUT_PAIR: begin
        out_entries = {q2_entry_reg, held_entry};
        out_pair = 1'b1;
        out_addr = held_addr;
      end
      OUT_HELD: begin
        out_entries = {{ENTRY_W{1'b0}}, held_entry};
        out_pair = 1'b0;
        out_addr = held_addr;
      end
      default: begin
        out_entries = {{ENTRY_W{1'b0}}, q2_entry_reg};
        out_pair = 1'b0;
        out_addr = q2_addr_reg;
      end
    endcase
  end

  wire queued_valid;
  wire [OUT_W-1:0] queued_word;

  bsr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(q2_valid_reg),
      .s_ready(out_room),
      .s_data({out_entries, out_pair, out_addr, q2_cqn_reg, q2_event_reg, q2_eqn_reg}),
      .m_valid(queued_valid),
      .m_ready(m_ready && !direct),
      .m_data(queued_word),
      .count(out_count)
  );

  wire [OUT_W-1:0] direct_word = {{ENTRY_W{1'b0}}, s_entry, 1'b0, s_addr, s_cqn, s_event, s_eqn};

  assign m_valid = !rst && (direct ? (s_valid && !s_release) : queued_valid);
  assign {m_entries, m_pair, m_addr, m_cqn, m_event, m_eqn} = direct ? direct_word : queued_word;

  wire unused_ok = &{1'b0, hold_count, out_room, 1'b0};

endmodule
