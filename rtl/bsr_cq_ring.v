// CQ table and CQE builder

`include "bsr_defs.vh"

module bsr_cq_ring (
    input wire clk,
    input wire rst,

    // host write queue above the pairing threshold
    input wire pair_on,

    // CQ table writes
    input  wire                      s_tw_valid,
    output wire                      s_tw_ready,
    input  wire [    `BSR_CQN_W-1:0] s_tw_cqn,
    input  wire [`BSR_TW_DATA_W-1:0] s_tw_entry,

    // CQE write errors
    input  wire                  s_err_valid,
    output wire                  s_err_ready,
    input  wire [`BSR_CQN_W-1:0] s_err_cqn,

    // CQ doorbells
    input  wire                     s_db_valid,
    output wire                     s_db_ready,
    input  wire [   `BSR_CQN_W-1:0] s_db_cqn,
    input  wire [   `BSR_IDX_W-1:0] s_db_consumer,
    input  wire [`BSR_DB_ARM_W-1:0] s_db_arm,

    // completion requests
    input  wire                 s_cr_valid,
    output wire                 s_cr_ready,
    input  wire [`BSR_CR_W-1:0] s_cr_data,

    // CQE writes
    output wire                     m_cqe_valid,
    input  wire                     m_cqe_ready,
    output wire [  `BSR_ADDR_W-1:0] m_cqe_addr,
    output wire [  `BSR_DATA_W-1:0] m_cqe_data,
    output wire [`BSR_PKTLEN_W-1:0] m_cqe_len,
    output wire [   `BSR_CQN_W-1:0] m_cqe_cqn,
    output wire                     m_cqe_event,
    output wire [   `BSR_EQN_W-1:0] m_cqe_eqn,

    // CQ errors for the event queues
    output wire                           m_event_valid,
    input  wire                           m_event_ready,
    output wire [  `BSR_EVENT_TYPE_W-1:0] m_event_type,
    output wire [`BSR_EVENT_SOURCE_W-1:0] m_event_source,
    output wire [         `BSR_EQN_W-1:0] m_event_eqn,

    output reg  drop_pulse,
    output wire cqe_pulse
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam CQN_W = `BSR_CQN_W;
  localparam EQN_W = `BSR_EQN_W;
  localparam IDX_W = `BSR_IDX_W;
  localparam CR_W = `BSR_CR_W;
  localparam CFG_W = 64 + 5 + EQN_W + 2;
  localparam STATE_W = 2 * IDX_W + 3;
  localparam CQE_FIFO_DEPTH = 8;
  localparam CQE_FIFO_W = 256 + ADDR_W + CQN_W + 1 + EQN_W + 2;
  localparam EVENT_FIFO_DEPTH = 4;
  localparam EVENT_FIFO_W = 8 + 24 + EQN_W;
  localparam KNOWN_WORD_W = 64;
  localparam KNOWN_BIT_W = 6;
  localparam KNOWN_WORDS = `BSR_NUM_CQ / KNOWN_WORD_W;
  localparam KNOWN_AW = CQN_W - KNOWN_BIT_W;

  // item kinds
  localparam [1:0] ITEM_CR = 2'd0;
  localparam [1:0] ITEM_DB = 2'd1;
  localparam [1:0] ITEM_TW = 2'd2;
  localparam [1:0] ITEM_ERR = 2'd3;

  // state word fields
  localparam ST_ERR = 0;
  localparam ST_ARM_ANY = 1;
  localparam ST_ARM_SOL = 2;

  // room in both output queues for every item in flight
  wire [3:0] cqe_count;
  wire [2:0] event_count;
  reg p1_valid_reg;
  reg p2_valid_reg;
  reg p3_valid_reg;
  wire [3:0] in_flight = cqe_count + {3'd0, p1_valid_reg} + {3'd0, p2_valid_reg} +
      {3'd0, p3_valid_reg};
  wire room = (in_flight < CQE_FIFO_DEPTH) && (event_count < EVENT_FIFO_DEPTH - 1);

  // pick one item: table writes, then errors, doorbells and completions
  assign s_tw_ready  = !rst && room;
  assign s_err_ready = !rst && room && !s_tw_valid;
  assign s_db_ready  = !rst && room && !s_tw_valid && !s_err_valid;
  assign s_cr_ready  = !rst && room && !s_tw_valid && !s_err_valid && !s_db_valid;

  wire take_tw = s_tw_valid && s_tw_ready;
  wire take_err = s_err_valid && s_err_ready;
  wire take_db = s_db_valid && s_db_ready;
  wire take_cr = s_cr_valid && s_cr_ready;
  wire take = take_tw || take_err || take_db || take_cr;

  reg [1:0] p0_kind;
  reg [CQN_W-1:0] p0_cqn;

  always @(*) begin
    if (take_tw) begin
      p0_kind = ITEM_TW;
      p0_cqn  = s_tw_cqn;
    end else if (take_err) begin
      p0_kind = ITEM_ERR;
      p0_cqn  = s_err_cqn;
    end else if (take_db) begin
      p0_kind = ITEM_DB;
      p0_cqn  = s_db_cqn;
    end else begin
      p0_kind = ITEM_CR;
      p0_cqn  = s_cr_data[`BSR_CR_CQN];
    end
  end

  // stage 1 registers and table reads
  reg [1:0] p1_kind_reg;
  reg [CQN_W-1:0] p1_cqn_reg;
  reg [CR_W-1:0] p1_cr_reg;
  reg [IDX_W-1:0] p1_consumer_reg;
  reg [1:0] p1_arm_reg;

  wire [CFG_W-1:0] tw_cfg = {
    s_tw_entry[`BSR_CQE_T_EQ_EN],
    s_tw_entry[`BSR_CQE_T_VALID],
    s_tw_entry[`BSR_CQE_T_EQN],
    s_tw_entry[`BSR_CQE_T_LOG],
    s_tw_entry[`BSR_CQE_T_BASE]
  };

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      p1_kind_reg <= p0_kind;
      p1_cqn_reg <= p0_cqn;
      p1_cr_reg <= s_cr_data;
      p1_consumer_reg <= s_db_consumer;
      p1_arm_reg <= s_db_arm;
    end
  end

  wire [CFG_W-1:0] cfg_rd;
  wire [STATE_W-1:0] state_rd;
  reg known_wr;
  reg state_wr;
  reg [STATE_W-1:0] state_new;

  // A table write uses its own take cycle to write the configuration, so the
  // single port is never wanted by a read in the same cycle. Every later item
  // reads the new word, and the configuration needs no bypass.
  bsr_ram_sp #(
      .DEPTH(`BSR_NUM_CQ),
      .WIDTH(CFG_W)
  ) u_cfg (
      .clk(clk),
      .rst(rst),
      .en(take),
      .wr_en(take_tw),
      .addr(p0_cqn),
      .wr_data(tw_cfg),
      .rd_data(cfg_rd)
  );

  bsr_ram_1r1w #(
      .DEPTH(`BSR_NUM_CQ),
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst(rst),
      .wr_en(state_wr),
      .wr_addr(p1_cqn_reg),
      .wr_data(state_new),
      .rd_en(take),
      .rd_addr(p0_cqn),
      .rd_data(state_rd)
  );

  // The state RAM returns the old word when the item ahead writes it in the
  // read cycle, so the last write is kept and replaces the read on a CQN match.
  reg last_valid_reg;
  reg [CQN_W-1:0] last_cqn_reg;
  reg [STATE_W-1:0] last_state_reg;

  wire bypass = last_valid_reg && (last_cqn_reg == p1_cqn_reg);
  wire [STATE_W-1:0] state_cur = bypass ? last_state_reg : state_rd;

  // Known bits mark the CQs written since reset, 64 to a RAM word. A word
  // never written since reset reads as zero through its valid flop, so reset
  // needs no RAM sweep.
  wire [KNOWN_AW-1:0] known_rd_addr = p0_cqn[CQN_W-1:KNOWN_BIT_W];
  wire [KNOWN_AW-1:0] known_addr = p1_cqn_reg[CQN_W-1:KNOWN_BIT_W];
  wire [KNOWN_BIT_W-1:0] known_bit = p1_cqn_reg[KNOWN_BIT_W-1:0];
  wire [KNOWN_WORD_W-1:0] known_rd;
  reg [KNOWN_WORDS-1:0] known_word_valid_reg;
  reg known_rd_valid_reg;
  reg known_last_valid_reg;
  reg [KNOWN_AW-1:0] known_last_addr_reg;
  reg [KNOWN_WORD_W-1:0] known_last_word_reg;

  always @(posedge clk) begin
    if (take) begin
      known_rd_valid_reg <= known_word_valid_reg[known_rd_addr];
    end
  end

  // take the word of the last write to the same address
  wire known_bypass = known_last_valid_reg && (known_last_addr_reg == known_addr);
  wire [KNOWN_WORD_W-1:0] known_word = known_bypass ? known_last_word_reg :
      (known_rd_valid_reg ? known_rd : {KNOWN_WORD_W{1'b0}});
  wire [KNOWN_WORD_W-1:0] known_word_new = known_word |
      ({{(KNOWN_WORD_W - 1) {1'b0}}, 1'b1} << known_bit);
  wire known = known_word[known_bit];

  bsr_ram_1r1w #(
      .DEPTH(KNOWN_WORDS),
      .WIDTH(KNOWN_WORD_W)
  ) u_known (
      .clk(clk),
      .rst(rst),
      .wr_en(known_wr),
      .wr_addr(known_addr),
      .wr_data(known_word_new),
      .rd_en(take),
      .rd_addr(known_rd_addr),
      .rd_data(known_rd)
  );

  always @(posedge clk) begin
    if (rst) begin
      known_word_valid_reg <= {KNOWN_WORDS{1'b0}};
      known_last_valid_reg <= 1'b0;
    end else if (known_wr) begin
      known_word_valid_reg[known_addr] <= 1'b1;
      known_last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (known_wr) begin
      known_last_addr_reg <= known_addr;
      known_last_word_reg <= known_word_new;
    end
  end

  wire [63:0] c_base = cfg_rd[63:0];
  wire [4:0] c_log = cfg_rd[68:64];
  wire [EQN_W-1:0] c_eqn = cfg_rd[69+:EQN_W];
  wire c_valid = known && cfg_rd[69+EQN_W];
  wire c_eq_en = cfg_rd[70+EQN_W];
  wire [IDX_W-1:0] s_producer = state_cur[3+IDX_W+:IDX_W];
  wire [IDX_W-1:0] s_consumer = state_cur[3+:IDX_W];
  wire s_err = state_cur[ST_ERR];
  wire s_arm_any = state_cur[ST_ARM_ANY];
  wire s_arm_sol = state_cur[ST_ARM_SOL];

  // stage 1: decide and update the CQ
  wire [IDX_W-1:0] used = s_producer - s_consumer;
  wire [IDX_W:0] size = {{IDX_W{1'b0}}, 1'b1} << c_log;
  wire full = {1'b0, used} >= size;
  wire [IDX_W-1:0] slot_mask = size[IDX_W-1:0] - 1'b1;
  wire [IDX_W-1:0] slot = s_producer & slot_mask;
  wire pairable = slot != slot_mask;
  wire owner = !s_producer[c_log[3:0]] && (c_log < 5'd16);
  wire [7:0] cr_flags = p1_cr_reg[`BSR_CR_FLAGS];
  wire solicited = cr_flags[`BSR_CQE_FLAG_SOLICITED];
  wire fire = c_eq_en && (s_arm_any || (s_arm_sol && solicited));

  reg write_1;
  reg event_1;
  reg [7:0] event_type_1;
  reg [EQN_W-1:0] event_eqn_1;

  always @(*) begin
    known_wr = 1'b0;
    state_wr = 1'b0;
    state_new = state_cur;
    write_1 = 1'b0;
    event_1 = 1'b0;
    event_type_1 = `BSR_EQE_CQ_ERROR;
    event_eqn_1 = c_eqn;
    if (p1_valid_reg) begin
      case (p1_kind_reg)
        ITEM_TW: begin
          known_wr  = 1'b1;
          state_wr  = 1'b1;
          state_new = {STATE_W{1'b0}};
        end
        ITEM_ERR: begin
          state_wr = 1'b1;
          state_new[ST_ERR] = 1'b1;
          event_1 = c_valid && !s_err;
          event_eqn_1 = {EQN_W{1'b0}};
        end
        ITEM_DB: begin
          state_wr = 1'b1;
          state_new[3+:IDX_W] = p1_consumer_reg;
          state_new[ST_ARM_ANY] = s_arm_any || p1_arm_reg[0];
          state_new[ST_ARM_SOL] = s_arm_sol || p1_arm_reg[1];
        end
        default: begin
          if (c_valid && !s_err && full) begin
            state_wr = 1'b1;
            state_new[ST_ERR] = 1'b1;
            event_1 = 1'b1;
          end else if (c_valid && !s_err) begin
            state_wr = 1'b1;
            write_1 = 1'b1;
            state_new[3+IDX_W+:IDX_W] = s_producer + 1'b1;
            if (fire) begin
              state_new[ST_ARM_ANY] = 1'b0;
              state_new[ST_ARM_SOL] = 1'b0;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
      drop_pulse <= 1'b0;
    end else begin
      if (state_wr) begin
        last_valid_reg <= 1'b1;
      end
      drop_pulse <= p1_valid_reg && (p1_kind_reg == ITEM_CR) && !write_1;
    end
  end

  always @(posedge clk) begin
    if (state_wr) begin
      last_cqn_reg   <= p1_cqn_reg;
      last_state_reg <= state_new;
    end
  end

  // CQ errors for the event queues
  wire event_ready;

  bsr_fifo #(
      .WIDTH(EVENT_FIFO_W),
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(event_1),
      .s_ready(event_ready),
      .s_data({event_type_1, 12'd0, p1_cqn_reg, event_eqn_1}),
      .m_valid(m_event_valid),
      .m_ready(m_event_ready),
      .m_data({m_event_type, m_event_source, m_event_eqn}),
      .count(event_count)
  );

  // Every item that writes no CQE releases a CQE its CQ holds for pairing,
  // behind the CQEs built before it.
  wire release_1 = p1_valid_reg && !write_1;

  // stage 2: low half of the entry address
  reg p2_release_reg;
  reg p2_pairable_reg;
  reg [CR_W-1:0] p2_cr_reg;
  reg [CQN_W-1:0] p2_cqn_reg;
  reg [EQN_W-1:0] p2_eqn_reg;
  reg p2_fire_reg;
  reg p2_owner_reg;
  reg [63:0] p2_base_reg;
  reg [IDX_W-1:0] p2_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= write_1 || release_1;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_release_reg <= !write_1;
      p2_cqn_reg <= p1_cqn_reg;
    end
    if (write_1) begin
      p2_pairable_reg <= pairable;
      p2_cr_reg <= p1_cr_reg;
      p2_eqn_reg <= c_eqn;
      p2_fire_reg <= fire;
      p2_owner_reg <= owner;
      p2_base_reg <= c_base;
      p2_slot_reg <= slot;
    end
  end

  wire [32:0] addr_lo_2 = {1'b0, p2_base_reg[31:0]} + {12'd0, p2_slot_reg, 5'd0};

  // stage 3: high half and the entry itself
  reg p3_release_reg;
  reg p3_pairable_reg;
  reg [CR_W-1:0] p3_cr_reg;
  reg [CQN_W-1:0] p3_cqn_reg;
  reg [EQN_W-1:0] p3_eqn_reg;
  reg p3_fire_reg;
  reg p3_owner_reg;
  reg [31:0] p3_base_hi_reg;
  reg [31:0] p3_addr_lo_reg;
  reg p3_carry_reg;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      p3_release_reg <= p2_release_reg;
      p3_cqn_reg <= p2_cqn_reg;
    end
    if (p2_valid_reg && !p2_release_reg) begin
      p3_pairable_reg <= p2_pairable_reg;
      p3_cr_reg <= p2_cr_reg;
      p3_eqn_reg <= p2_eqn_reg;
      p3_fire_reg <= p2_fire_reg;
      p3_owner_reg <= p2_owner_reg;
      p3_base_hi_reg <= p2_base_reg[63:32];
      p3_addr_lo_reg <= addr_lo_2[31:0];
      p3_carry_reg <= addr_lo_2[32];
    end
  end

  wire [ 31:0] addr_hi_3 = p3_base_hi_reg + {31'd0, p3_carry_reg};
  reg  [255:0] cqe_3;

  always @(*) begin
    cqe_3 = 256'd0;
    cqe_3[`BSR_CQE_WR_ID] = p3_cr_reg[`BSR_CR_WR_ID];
    cqe_3[`BSR_CQE_BYTE_LEN] = p3_cr_reg[`BSR_CR_BYTE_LEN];
    cqe_3[`BSR_CQE_IMM] = p3_cr_reg[`BSR_CR_IMM];
    cqe_3[`BSR_CQE_QPN] = p3_cr_reg[`BSR_CR_QPN];
    cqe_3[`BSR_CQE_OPCODE] = p3_cr_reg[`BSR_CR_OPCODE];
    cqe_3[`BSR_CQE_STATUS] = p3_cr_reg[`BSR_CR_STATUS];
    cqe_3[`BSR_CQE_FLAGS] = p3_cr_reg[`BSR_CR_FLAGS];
    cqe_3[`BSR_CQE_WQE_IDX] = p3_cr_reg[`BSR_CR_WQE_IDX];
    cqe_3[`BSR_CQE_OWNER] = p3_owner_reg;
  end

  // A release mark carries its CQN only, so no stale entry follows it.
  wire [CQE_FIFO_W-1:0] cqe_word = p3_release_reg ?
      {{(256 + ADDR_W) {1'b0}}, p3_cqn_reg, 1'b0, {EQN_W{1'b0}}, 2'b10} :
      {cqe_3, addr_hi_3, p3_addr_lo_reg, p3_cqn_reg, p3_fire_reg, p3_eqn_reg, 1'b0, p3_pairable_reg};

  // CQE queue
  wire cqe_push_ready;
  wire cqe_pop_valid;
  wire cqe_pop_ready;
  wire [CQE_FIFO_W-1:0] cqe_out;

  bsr_fifo #(
      .WIDTH(CQE_FIFO_W),
      .DEPTH(CQE_FIFO_DEPTH)
  ) u_cqe_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(p3_valid_reg),
      .s_ready(cqe_push_ready),
      .s_data(cqe_word),
      .m_valid(cqe_pop_valid),
      .m_ready(cqe_pop_ready),
      .m_data(cqe_out),
      .count(cqe_count)
  );

  assign cqe_pulse = p3_valid_reg && !p3_release_reg;

  // pair CQEs of one CQ over time while the host write queue is deep
  wire pair_valid;
  wire pair_ready;
  wire [511:0] pair_entries;
  wire pair_two;
  wire [ADDR_W-1:0] pair_addr;
  wire [CQN_W-1:0] pair_cqn;
  wire pair_event;
  wire [EQN_W-1:0] pair_eqn;

  bsr_cq_pair u_pair (
      .clk(clk),
      .rst(rst),
      .pair_on(pair_on),
      .s_valid(cqe_pop_valid),
      .s_ready(cqe_pop_ready),
      .s_release(cqe_out[1]),
      .s_entry(cqe_out[CQE_FIFO_W-1-:256]),
      .s_addr(cqe_out[CQN_W+3+EQN_W+:ADDR_W]),
      .s_cqn(cqe_out[3+EQN_W+:CQN_W]),
      .s_event(cqe_out[2+EQN_W]),
      .s_eqn(cqe_out[2+:EQN_W]),
      .s_pairable(cqe_out[0]),
      .m_valid(pair_valid),
      .m_ready(pair_ready),
      .m_entries(pair_entries),
      .m_pair(pair_two),
      .m_addr(pair_addr),
      .m_cqn(pair_cqn),
      .m_event(pair_event),
      .m_eqn(pair_eqn)
  );

  // merge consecutive entries of one CQ into one write
  bsr_cq_merge u_merge (
      .clk(clk),
      .rst(rst),
      .s_valid(pair_valid),
      .s_ready(pair_ready),
      .s_entries(pair_entries),
      .s_pair(pair_two),
      .s_addr(pair_addr),
      .s_cqn(pair_cqn),
      .s_event(pair_event),
      .s_eqn(pair_eqn),
      .m_valid(m_cqe_valid),
      .m_ready(m_cqe_ready),
      .m_addr(m_cqe_addr),
      .m_data(m_cqe_data),
      .m_len(m_cqe_len),
      .m_cqn(m_cqe_cqn),
      .m_event(m_cqe_event),
      .m_eqn(m_cqe_eqn)
  );

  wire unused_ok = &{1'b0, cqe_push_ready, event_ready, s_tw_entry[255:82], s_tw_entry[79:78],
      s_tw_entry[71:69], cr_flags[7:2], cr_flags[0], p3_cr_reg[`BSR_CR_SLOT], p3_cr_reg[220:204],
      p3_cr_reg[11:0], 1'b0};

endmodule
