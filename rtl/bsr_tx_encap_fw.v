// Firmware transmit ring reader

`include "bsr_defs.vh"

module bsr_tx_encap_fw #(
    parameter DATA_W = `BSR_DATA_W
) (
    input wire clk,
    input wire rst,

    input  wire [63:0] cfg_fwtx_base,
    input  wire [ 3:0] cfg_fwtx_log,
    input  wire [15:0] cfg_fwtx_prod,
    output wire [15:0] fwtx_cons,

    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [63:0] m_rd_req_addr,
    output wire [12:0] m_rd_req_len,
    output wire [7:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [DATA_W-1:0] s_rd_data,
    input wire [7:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    output wire m_frame_valid,
    input wire m_frame_ready,
    output wire [`BSR_BUF_AW-1:0] m_frame_offset,
    output wire [`BSR_PKTLEN_W-1:0] m_frame_len,
    input wire s_frame_done,

    input wire s_stage_rd_valid,
    input wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] s_stage_rd_addr,
    output wire [DATA_W-1:0] m_stage_rd_data
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam ENTRY_BYTES = 16;
  localparam MAX_FRAME_BYTES = 2048;
  localparam STAGE_BEATS = 2 * MAX_FRAME_BYTES / BEAT_BYTES;
  localparam STAGE_AW = $clog2(STAGE_BEATS);
  localparam ENTRIES_PER_BEAT = BEAT_BYTES / ENTRY_BYTES;
  localparam [12:0] MAX_FRAME = MAX_FRAME_BYTES;
  localparam [12:0] PAGE_BYTES = 13'd4096;
  localparam END_W = BEAT_LOG2 + STAGE_AW;
  localparam [END_W-1:0] BEAT_ROUND = BEAT_BYTES - 1;

  localparam [7:0] TAG_ENTRY = 8'd0;
  localparam [7:0] TAG_FIRST = 8'd1;
  localparam [7:0] TAG_SECOND = 8'd2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ENTRY = 3'd1;
  localparam [2:0] ST_ENTRY_WAIT = 3'd2;
  localparam [2:0] ST_FIRST = 3'd3;
  localparam [2:0] ST_SECOND = 3'd4;
  localparam [2:0] ST_DATA_WAIT = 3'd5;
  localparam [2:0] ST_OFFER = 3'd6;
  localparam [2:0] ST_SEND = 3'd7;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [15:0] cons_reg;
  reg [15:0] cons_next;
  reg [63:0] addr_reg;
  reg [63:0] addr_next;
  reg [12:0] len_reg;
  reg [12:0] len_next;
  reg [12:0] first_len_reg;
  reg [12:0] first_len_next;
  reg [1:0] pending_reg;
  reg [1:0] pending_next;
  reg bad_reg;
  reg bad_next;
  reg [STAGE_AW-1:0] first_beat_reg;
  reg [STAGE_AW-1:0] first_beat_next;
  reg [STAGE_AW-1:0] second_beat_reg;
  reg [STAGE_AW-1:0] second_beat_next;
  reg [STAGE_AW-1:0] second_base_reg;
  reg [STAGE_AW-1:0] second_base_next;
  reg req_valid;
  reg [63:0] req_addr;
  reg [12:0] req_len;
  reg [7:0] req_tag;
  reg [DATA_W-1:0] stage_data_reg;
  reg [`BSR_ADDR_W-1:0] entry_addr_reg;
  reg [`BSR_ADDR_W-1:0] second_addr_reg;
  reg [`BSR_PKTLEN_W-1:0] second_len_reg;

  // Register the ring configuration, so that no path from the CSR ports runs
  // through the address add. A write reaches the ring one cycle later.
  reg [63:0] base_reg;
  reg [3:0] log_reg;
  reg [15:0] prod_reg;

  always @(posedge clk) begin
    base_reg <= cfg_fwtx_base;
    log_reg  <= cfg_fwtx_log;
    prod_reg <= cfg_fwtx_prod;
  end

  wire [15:0] ring_mask = ~(16'hFFFF << log_reg);
  wire [15:0] slot = cons_reg & ring_mask;
  wire [63:0] entry_addr = base_reg + {44'd0, slot, 4'd0};

  // Pick the entry out of its beat
  reg [79:0] entry;
  integer e;
  always @(*) begin
    entry = s_rd_data[79:0];
    for (e = 1; e < ENTRIES_PER_BEAT; e = e + 1) begin
      if (addr_reg[BEAT_LOG2-1:4] == e[BEAT_LOG2-5:0]) begin
        entry = s_rd_data[e*128+:80];
      end
    end
  end

  wire [63:0] entry_host = entry[63:0];
  wire [15:0] entry_len = entry[79:64];
  wire entry_ok = !s_rd_err && entry_len != 16'd0 && entry_len <= {3'd0, MAX_FRAME};
  wire [12:0] page_left = PAGE_BYTES - {1'b0, entry_host[11:0]};
  wire [12:0] first_len = (entry_len[12:0] > page_left) ? page_left : entry_len[12:0];
  wire [END_W-1:0] first_end = {{STAGE_AW{1'b0}}, entry_host[BEAT_LOG2-1:0]} +
      first_len[END_W-1:0] + BEAT_ROUND;

  wire data_beat = s_rd_valid && (s_rd_tag == TAG_FIRST || s_rd_tag == TAG_SECOND);
  wire second_beat = s_rd_tag == TAG_SECOND;
  wire [STAGE_AW-1:0] stage_wr_addr = second_beat ? (second_base_reg + second_beat_reg) : first_beat_reg;

  // Fetch an entry, then its frame, then offer the frame
  always @(*) begin
    state_next = state_reg;
    cons_next = cons_reg;
    addr_next = addr_reg;
    len_next = len_reg;
    first_len_next = first_len_reg;
    pending_next = pending_reg;
    bad_next = bad_reg;
    first_beat_next = first_beat_reg;
    second_beat_next = second_beat_reg;
    second_base_next = second_base_reg;
    req_valid = 1'b0;
    req_addr = entry_addr_reg;
    req_len = ENTRY_BYTES;
    req_tag = TAG_ENTRY;

    if (data_beat) begin
      if (second_beat) begin
        second_beat_next = second_beat_reg + 1'b1;
      end else begin
        first_beat_next = first_beat_reg + 1'b1;
      end
      if (s_rd_err) begin
        bad_next = 1'b1;
      end
      if (s_rd_last) begin
        pending_next = pending_next - 1'b1;
      end
    end

    case (state_reg)
      ST_IDLE: begin
        if (cons_reg != prod_reg) begin
          state_next = ST_ENTRY;
        end
      end
      ST_ENTRY: begin
        req_valid = 1'b1;
        addr_next = entry_addr_reg;
        if (m_rd_req_ready) begin
          state_next = ST_ENTRY_WAIT;
        end
      end
      ST_ENTRY_WAIT: begin
        if (s_rd_valid && s_rd_tag == TAG_ENTRY) begin
          addr_next = entry_host;
          len_next = entry_len[12:0];
          first_len_next = first_len;
          second_base_next = first_end[END_W-1:BEAT_LOG2];
          first_beat_next = {STAGE_AW{1'b0}};
          second_beat_next = {STAGE_AW{1'b0}};
          bad_next = 1'b0;
          if (entry_ok) begin
            state_next = ST_FIRST;
          end else begin
            cons_next  = cons_reg + 1'b1;
            state_next = ST_IDLE;
          end
        end
      end
      ST_FIRST: begin
        req_valid = 1'b1;
        req_addr  = addr_reg;
        req_len   = first_len_reg;
        req_tag   = TAG_FIRST;
        if (m_rd_req_ready) begin
          pending_next = pending_next + 1'b1;
          state_next   = (first_len_reg == len_reg) ? ST_DATA_WAIT : ST_SECOND;
        end
      end
      ST_SECOND: begin
        req_valid = 1'b1;
        req_addr  = second_addr_reg;
        req_len   = second_len_reg;
        req_tag   = TAG_SECOND;
        if (m_rd_req_ready) begin
          pending_next = pending_next + 1'b1;
          state_next   = ST_DATA_WAIT;
        end
      end
      ST_DATA_WAIT: begin
        if (pending_next == 2'd0) begin
          cons_next  = cons_reg + 1'b1;
          state_next = bad_next ? ST_IDLE : ST_OFFER;
        end
      end
      ST_OFFER: begin
        if (m_frame_ready) begin
          state_next = ST_SEND;
        end
      end
      default: begin
        if (s_frame_done) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      cons_reg <= 16'd0;
      pending_reg <= 2'd0;
      bad_reg <= 1'b0;
      first_beat_reg <= {STAGE_AW{1'b0}};
      second_beat_reg <= {STAGE_AW{1'b0}};
    end else begin
      state_reg <= state_next;
      cons_reg <= cons_next;
      pending_reg <= pending_next;
      bad_reg <= bad_next;
      first_beat_reg <= first_beat_next;
      second_beat_reg <= second_beat_next;
    end
  end

  // Load the entry fields, which the states from ST_ENTRY on guard
  always @(posedge clk) begin
    second_base_reg <= second_base_next;
    addr_reg <= addr_next;
    len_reg <= len_next;
    first_len_reg <= first_len_next;
  end

  // Form the request addresses a cycle ahead, so that no add runs from here
  // into the host read arbiter. ST_ENTRY always follows a cycle of ST_IDLE,
  // and ST_SECOND a cycle of ST_FIRST, so the sums are current when used.
  always @(posedge clk) begin
    entry_addr_reg  <= entry_addr;
    second_addr_reg <= {addr_reg[63:12] + 1'b1, 12'd0};
    second_len_reg  <= len_reg - first_len_reg;
  end

  // Staging buffer, two cycles from address to data like the payload buffers
  wire [DATA_W-1:0] stage_rd_data;

  bsr_ram_1r1w #(
      .DEPTH(STAGE_BEATS),
      .WIDTH(DATA_W)
  ) u_stage (
      .clk(clk),
      .rst(rst),
      .wr_en(data_beat),
      .wr_addr(stage_wr_addr),
      .wr_data(s_rd_data),
      .rd_en(s_stage_rd_valid),
      .rd_addr(s_stage_rd_addr[STAGE_AW-1:0]),
      .rd_data(stage_rd_data)
  );

  always @(posedge clk) begin
    stage_data_reg <= stage_rd_data;
  end

  assign m_stage_rd_data = stage_data_reg;
  assign m_rd_req_valid = req_valid;
  assign m_rd_req_addr = req_addr;
  assign m_rd_req_len = req_len;
  assign m_rd_req_tag = req_tag;
  assign m_frame_valid = state_reg == ST_OFFER;
  assign m_frame_offset = {{(`BSR_BUF_AW - BEAT_LOG2) {1'b0}}, addr_reg[BEAT_LOG2-1:0]};
  assign m_frame_len = len_reg;
  assign fwtx_cons = cons_reg;

endmodule
