// Context cache fill

`include "bsr_defs.vh"

module bsr_qpc_fill #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter QPN_W = 16,
    parameter ROWS = 4,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter PHASE_W = `BSR_QPC_PHASE_W
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_ctx_base,

    input wire [WAITS-1:0] entry_valid,
    input wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    input wire [WAITS*PHASE_W-1:0] entry_phase,
    input wire [WAITS*SLOT_BITS-1:0] entry_slot,
    input wire [WAITS-1:0] entry_gather,
    input wire [WAITS-1:0] entry_fill_err,

    input wire [ROWS-1:0] row_busy,
    input wire [ROWS*`BSR_QPN_W-1:0] row_qpn,

    input wire mark_insert,
    input wire [`BSR_QPN_W-1:0] mark_qpn,
    output wire mark_ready,

    output reg m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    output wire m_fill_valid,
    output wire [`BSR_SLOT_W-1:0] m_fill_slot,
    output wire [`BSR_QPN_W-1:0] m_fill_qpn,
    output wire [`BSR_CTX_W-1:0] m_fill_data,
    input wire [`BSR_QPC_SLICE_PORTS-1:0] s_fill_ready,

    output wire m_event_valid,
    input wire m_event_ready,
    output wire [`BSR_QPN_W-1:0] m_event_qpn,

    output wire fetch_valid,
    output wire [WAIT_W-1:0] fetch_entry,
    output wire fetch_force_err,
    output reg filled_valid,
    output reg [WAIT_W-1:0] filled_entry,
    output reg filled_err,
    output wire install_busy,
    output wire install_valid,
    output wire [WAIT_W-1:0] install_entry,
    output wire [SET_W-1:0] install_set,
    output wire [WAY_W-1:0] install_way,
    output wire [TAG_W-1:0] install_tag,
    output wire [`BSR_QPS_W-1:0] install_state
);

  localparam DATA_W = `BSR_DATA_W;
  localparam BEATS = `BSR_CTX_W / DATA_W;
  localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam [31:0] LAST_BEAT_FULL = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_FULL[BEAT_W-1:0];
  localparam [`BSR_PKTLEN_W-1:0] CTX_LEN = `BSR_CTX_BYTES;
  localparam [PHASE_W-1:0] PHASE_FETCH = 3'd2;
  localparam [PHASE_W-1:0] PHASE_FILLED = 3'd4;
  localparam TX_FLUSHED = 8 * `BSR_CTX_TX_SLICE + `BSR_TXS_FLUSHED;
  localparam RX_FLUSHED = 8 * `BSR_CTX_RX_SLICE + `BSR_RXC_FLUSHED;
  localparam MARK_BITS = 1 << QPN_W;
  localparam MARK_WIDTH = (MARK_BITS < 64) ? MARK_BITS : 64;
  localparam MARK_DEPTH = MARK_BITS / MARK_WIDTH;
  localparam MARK_ADDR_W = (MARK_DEPTH > 1) ? $clog2(MARK_DEPTH) : 1;
  localparam MARK_BIT_W = (MARK_WIDTH > 1) ? $clog2(MARK_WIDTH) : 1;
  localparam [31:0] LAST_MARK_ADDR_FULL = MARK_DEPTH - 1;
  localparam [MARK_ADDR_W-1:0] LAST_MARK_ADDR = LAST_MARK_ADDR_FULL[MARK_ADDR_W-1:0];

  integer e;
  integer m;

  // bit of a QPN within its mark word
  function [MARK_WIDTH-1:0] mark_bit;
    input [MARK_BIT_W-1:0] index;
    begin
      mark_bit = {{(MARK_WIDTH - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // events raised by failed fills
  wire event_push;
  wire event_room;
  wire [`BSR_QPN_W-1:0] event_qpn;
  wire [1:0] unused_event_count;

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(2)
  ) u_events (
      .clk(clk),
      .rst(rst),
      .s_valid(event_push),
      .s_ready(event_room),
      .s_data(event_qpn),
      .m_valid(m_event_valid),
      .m_ready(m_event_ready),
      .m_data(m_event_qpn),
      .count(unused_event_count)
  );

  // fetch: pick, check, add, request
  localparam [1:0] FETCH_IDLE = 2'd0;
  localparam [1:0] FETCH_CHECK = 2'd1;
  localparam [1:0] FETCH_ADD = 2'd2;
  localparam [1:0] FETCH_ISSUE = 2'd3;

  reg [1:0] fetch_step_reg;
  reg [WAIT_W-1:0] fetch_entry_reg;
  reg [`BSR_QPN_W-1:0] fetch_qpn_reg;
  reg [16:0] low_sum_reg;
  reg [`BSR_ADDR_W-1:0] addr_reg;
  reg marked_reg;

  wire [WAITS-1:0] fetch_wants;
  wire [WAITS-1:0] fetch_pick;
  reg [WAIT_W-1:0] fetch_pick_index;

  genvar g;
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_fetch
      assign fetch_wants[g] = entry_valid[g] && entry_phase[g*PHASE_W+:PHASE_W] == PHASE_FETCH;
    end
  endgenerate

  bsr_arb_rr #(
      .N(WAITS)
  ) u_fetch_pick (
      .clk(clk),
      .rst(rst),
      .req(fetch_wants),
      .accept(fetch_step_reg == FETCH_IDLE),
      .grant(fetch_pick)
  );

  reg blocked;

  always @(*) begin
    fetch_pick_index = {WAIT_W{1'b0}};
    for (e = 0; e < WAITS; e = e + 1) begin
      if (fetch_pick[e]) begin
        fetch_pick_index = e[WAIT_W-1:0];
      end
    end

    // a fill waits for every writeback of its QPN
    blocked = 1'b0;
    for (m = 0; m < ROWS; m = m + 1) begin
      if (row_busy[m] && row_qpn[m*`BSR_QPN_W+:`BSR_QPN_W] == fetch_qpn_reg) begin
        blocked = 1'b1;
      end
    end
  end

  // Mark RAM, one bit per QPN. A set or a test of a bit reads its word and
  // writes it back two cycles later, so only one of them runs at a time.
  localparam [1:0] SET_IDLE = 2'd0;
  localparam [1:0] SET_READ = 2'd1;
  localparam [1:0] SET_HOLD = 2'd2;
  localparam [1:0] SET_WRITE = 2'd3;

  reg sweep_reg;
  reg [MARK_ADDR_W-1:0] sweep_addr_reg;
  reg [1:0] set_step_reg;
  reg [`BSR_QPN_W-1:0] set_qpn_reg;
  reg clear_reg;
  reg [MARK_WIDTH-1:0] mark_word_reg;
  wire [MARK_WIDTH-1:0] mark_rd_data;
  wire [MARK_ADDR_W-1:0] fetch_mark_word;
  wire [MARK_ADDR_W-1:0] set_mark_word;

  generate
    if (MARK_DEPTH > 1) begin : g_mark_words
      assign fetch_mark_word = fetch_qpn_reg[QPN_W-1:MARK_BIT_W];
      assign set_mark_word   = set_qpn_reg[QPN_W-1:MARK_BIT_W];
    end else begin : g_mark_word
      assign fetch_mark_word = 1'b0;
      assign set_mark_word   = 1'b0;
    end
  endgenerate

  wire mark_port_free = !sweep_reg && (set_step_reg == SET_IDLE);
  wire test_start = (fetch_step_reg == FETCH_CHECK) && !blocked && mark_port_free;
  wire fetch_fire = (fetch_step_reg == FETCH_ISSUE) && m_rd_req_ready;

  // take a set only while no test holds a word
  assign mark_ready = mark_port_free && !clear_reg && (fetch_step_reg != FETCH_CHECK) &&
      (fetch_step_reg != FETCH_ADD);
  wire set_start = mark_insert && mark_ready;

  wire mark_wr_en = sweep_reg || (set_step_reg == SET_WRITE) || clear_reg;
  reg [MARK_ADDR_W-1:0] mark_wr_addr;
  reg [MARK_WIDTH-1:0] mark_wr_data;

  always @(*) begin
    if (sweep_reg) begin
      mark_wr_addr = sweep_addr_reg;
      mark_wr_data = {MARK_WIDTH{1'b0}};
    end else if (set_step_reg == SET_WRITE) begin
      mark_wr_addr = set_mark_word;
      mark_wr_data = mark_word_reg | mark_bit(set_qpn_reg[MARK_BIT_W-1:0]);
    end else begin
      mark_wr_addr = fetch_mark_word;
      mark_wr_data = mark_word_reg & ~mark_bit(fetch_qpn_reg[MARK_BIT_W-1:0]);
    end
  end

  bsr_ram_1r1w #(
      .DEPTH(MARK_DEPTH),
      .WIDTH(MARK_WIDTH)
  ) u_mark_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(mark_wr_en),
      .wr_addr(mark_wr_addr),
      .wr_data(mark_wr_data),
      .rd_en(test_start || (set_step_reg == SET_READ)),
      .rd_addr((set_step_reg == SET_READ) ? set_mark_word : fetch_mark_word),
      .rd_data(mark_rd_data)
  );

  // Clear every word after reset. Fills and sets wait for the sweep, so
  // nothing reads a mark left from before the reset.
  always @(posedge clk) begin
    if (rst) begin
      sweep_reg <= 1'b1;
      sweep_addr_reg <= {MARK_ADDR_W{1'b0}};
      set_step_reg <= SET_IDLE;
      clear_reg <= 1'b0;
    end else begin
      if (sweep_reg) begin
        sweep_addr_reg <= sweep_addr_reg + 1'b1;
        if (sweep_addr_reg == LAST_MARK_ADDR) begin
          sweep_reg <= 1'b0;
        end
      end
      case (set_step_reg)
        SET_IDLE: begin
          if (set_start) begin
            set_step_reg <= SET_READ;
          end
        end
        SET_READ: set_step_reg <= SET_HOLD;
        SET_HOLD: set_step_reg <= SET_WRITE;
        default:  set_step_reg <= SET_IDLE;
      endcase

      // clear a mark that the test found, in the first cycle of the request
      clear_reg <= (fetch_step_reg == FETCH_ADD) && mark_rd_data[fetch_qpn_reg[MARK_BIT_W-1:0]];
    end
  end

  always @(posedge clk) begin
    if (set_start) begin
      set_qpn_reg <= mark_qpn;
    end
    if (set_step_reg == SET_HOLD || fetch_step_reg == FETCH_ADD) begin
      mark_word_reg <= mark_rd_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fetch_step_reg <= FETCH_IDLE;
      m_rd_req_valid <= 1'b0;
    end else begin
      case (fetch_step_reg)
        FETCH_IDLE: begin
          if (|fetch_wants) begin
            fetch_step_reg <= FETCH_CHECK;
          end
        end
        FETCH_CHECK: begin
          if (blocked) begin
            fetch_step_reg <= FETCH_IDLE;
          end else if (mark_port_free) begin
            fetch_step_reg <= FETCH_ADD;
          end
        end
        FETCH_ADD: begin
          fetch_step_reg <= FETCH_ISSUE;
          m_rd_req_valid <= 1'b1;
        end
        default: begin
          if (m_rd_req_ready) begin
            fetch_step_reg <= FETCH_IDLE;
            m_rd_req_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  // the context base is 256-byte aligned, so only bits 63:8 are added
  always @(posedge clk) begin
    case (fetch_step_reg)
      FETCH_IDLE: begin
        fetch_entry_reg <= fetch_pick_index;
        fetch_qpn_reg   <= entry_qpn[fetch_pick_index*`BSR_QPN_W+:`BSR_QPN_W];
      end
      FETCH_CHECK: begin
        low_sum_reg <= {1'b0, cfg_ctx_base[23:8]} + {1'b0, fetch_qpn_reg};
      end
      FETCH_ADD: begin
        addr_reg   <= {cfg_ctx_base[63:24] + {39'd0, low_sum_reg[16]}, low_sum_reg[15:0], 8'h00};
        marked_reg <= mark_rd_data[fetch_qpn_reg[MARK_BIT_W-1:0]];
      end
      default: begin
      end
    endcase
  end

  assign m_rd_req_addr = addr_reg;

  // tags above the entry number and the low base bits are always zero
  wire unused_bits = &{1'b0, s_rd_tag[`BSR_DMA_TAG_W-1:WAIT_W], cfg_ctx_base[7:0]};
  assign m_rd_req_len = CTX_LEN;
  assign m_rd_req_tag = {{(`BSR_DMA_TAG_W - WAIT_W) {1'b0}}, fetch_entry_reg};
  assign fetch_valid = fetch_fire;
  assign fetch_entry = fetch_entry_reg;
  assign fetch_force_err = marked_reg;

  // read data lands in the fill RAM by entry and beat
  reg [BEAT_W-1:0] beat_reg[0:WAITS-1];
  reg [WAITS-1:0] err_reg;
  wire [WAIT_W-1:0] beat_entry = s_rd_tag[WAIT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < WAITS; e = e + 1) begin
        beat_reg[e] <= {BEAT_W{1'b0}};
      end
      filled_valid <= 1'b0;
    end else begin
      filled_valid <= 1'b0;
      if (fetch_fire) begin
        beat_reg[fetch_entry_reg] <= {BEAT_W{1'b0}};
      end
      if (s_rd_valid) begin
        beat_reg[beat_entry] <= beat_reg[beat_entry] + 1'b1;
        if (s_rd_last) begin
          filled_valid <= 1'b1;
        end
      end
    end
  end

  // clear the error flag of an entry when its read is issued
  always @(posedge clk) begin
    if (fetch_fire) begin
      err_reg[fetch_entry_reg] <= 1'b0;
    end
    if (s_rd_valid) begin
      err_reg[beat_entry] <= err_reg[beat_entry] || s_rd_err;
    end
  end

  always @(posedge clk) begin
    filled_entry <= beat_entry;
    filled_err   <= err_reg[beat_entry] || s_rd_err;
  end

  // fan the filled context out
  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_READ = 2'd1;
  localparam [1:0] OUT_OFFER = 2'd2;
  localparam [1:0] OUT_INSTALL = 2'd3;

  reg [1:0] out_step_reg;
  reg [WAIT_W-1:0] out_entry_reg;
  reg [SLOT_BITS-1:0] out_slot_reg;
  reg [`BSR_QPN_W-1:0] out_qpn_reg;
  reg out_err_reg;
  reg [BEAT_W-1:0] read_beat_reg;
  reg landing_reg;
  reg [BEAT_W-1:0] landing_beat_reg;
  reg [`BSR_CTX_W-1:0] context_reg;
  wire [DATA_W-1:0] ram_data;

  wire [WAITS-1:0] out_wants;
  wire [WAITS-1:0] out_pick;
  reg [WAIT_W-1:0] out_pick_index;

  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_out
      assign out_wants[g] = entry_valid[g] && entry_phase[g*PHASE_W+:PHASE_W] == PHASE_FILLED &&
          !entry_gather[g];
    end
  endgenerate

  bsr_arb_rr #(
      .N(WAITS)
  ) u_out_pick (
      .clk(clk),
      .rst(rst),
      .req(out_wants),
      .accept(out_step_reg == OUT_IDLE),
      .grant(out_pick)
  );

  always @(*) begin
    out_pick_index = {WAIT_W{1'b0}};
    for (e = 0; e < WAITS; e = e + 1) begin
      if (out_pick[e]) begin
        out_pick_index = e[WAIT_W-1:0];
      end
    end
  end

  bsr_ram_1r1w #(
      .DEPTH(WAITS * BEATS),
      .WIDTH(DATA_W)
  ) u_fill_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_rd_valid),
      .wr_addr({beat_entry, beat_reg[beat_entry]}),
      .wr_data(s_rd_data),
      .rd_en(out_step_reg == OUT_READ),
      .rd_addr({out_entry_reg, read_beat_reg}),
      .rd_data(ram_data)
  );

  wire install_fire = (out_step_reg == OUT_INSTALL) && (!out_err_reg || event_room);

  always @(posedge clk) begin
    if (rst) begin
      out_step_reg <= OUT_IDLE;
      landing_reg  <= 1'b0;
    end else begin
      landing_reg <= out_step_reg == OUT_READ;
      case (out_step_reg)
        OUT_IDLE: begin
          if (|out_wants) begin
            out_step_reg <= OUT_READ;
          end
        end
        OUT_READ: begin
          if (read_beat_reg == LAST_BEAT) begin
            out_step_reg <= OUT_OFFER;
          end
        end
        OUT_OFFER: begin
          if (!landing_reg && (&s_fill_ready)) begin
            out_step_reg <= OUT_INSTALL;
          end
        end
        default: begin
          if (install_fire) begin
            out_step_reg <= OUT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (out_step_reg == OUT_IDLE) begin
      out_entry_reg <= out_pick_index;
      out_slot_reg  <= entry_slot[out_pick_index*SLOT_BITS+:SLOT_BITS];
      out_qpn_reg   <= entry_qpn[out_pick_index*`BSR_QPN_W+:`BSR_QPN_W];
      out_err_reg   <= entry_fill_err[out_pick_index];
      read_beat_reg <= {BEAT_W{1'b0}};
    end else if (out_step_reg == OUT_READ) begin
      read_beat_reg <= read_beat_reg + 1'b1;
    end
    if (out_step_reg == OUT_READ) begin
      landing_beat_reg <= read_beat_reg;
    end
    if (landing_reg) begin
      context_reg[landing_beat_reg*DATA_W+:DATA_W] <= ram_data;
    end
  end

  // A failed fill clears both flushed bits, so that the QP in ERR flushes no
  // SQ or RQ range from the stale or failed context, also when it was read
  // with a flush already done.
  reg [`BSR_CTX_W-1:0] fill_data;
  always @(*) begin
    fill_data = context_reg;
    if (out_err_reg) begin
      fill_data[TX_FLUSHED] = 1'b0;
      fill_data[RX_FLUSHED] = 1'b0;
    end
  end

  assign m_fill_valid = (out_step_reg == OUT_OFFER) && !landing_reg;
  assign m_fill_slot = {{(`BSR_SLOT_W - SLOT_BITS) {1'b0}}, out_slot_reg};
  assign m_fill_data = fill_data;
  assign m_fill_qpn = out_qpn_reg;

  assign install_busy = out_step_reg == OUT_INSTALL;
  assign install_valid = install_fire;
  assign install_entry = out_entry_reg;
  assign install_set = out_slot_reg[SLOT_BITS-1:WAY_W];
  assign install_way = out_slot_reg[WAY_W-1:0];
  assign install_tag = out_qpn_reg[QPN_W-1:SET_W];
  assign install_state = out_err_reg ? `BSR_QPS_ERR : context_reg[`BSR_CB_STATE];

  assign event_push = install_fire && out_err_reg;
  assign event_qpn = out_qpn_reg;

endmodule
