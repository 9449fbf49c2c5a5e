// Congestion notification point, CNP decision

`include "bsr_defs.vh"

module bsr_cc_ce #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter NP_W = 17
) (
    input wire clk,
    input wire rst,

    input wire [`BSR_TICK_W-1:0] cfg_interval,

    input wire s_valid,
    input wire [1:0] s_kind,
    input wire [`BSR_SLOT_W-1:0] s_slot,
    input wire [`BSR_QPS_W-1:0] s_state,
    input wire [`BSR_TICK_W-1:0] s_tick,
    input wire [NP_W-1:0] s_fill,

    output wire m_done_valid,
    output wire m_done_send,
    output wire [`BSR_SLOT_W-1:0] m_done_slot,

    output wire m_wb_valid,
    output wire [NP_W-1:0] m_wb_data
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  // item kinds
  localparam [1:0] K_CE = 2'd0;
  localparam [1:0] K_PIN = 2'd1;
  localparam [1:0] K_FILL = 2'd2;
  localparam [1:0] K_WB = 2'd3;

  // slice fields
  localparam NP_SENT = 0;
  localparam NP_TICK = 1;

  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [`BSR_SLOT_W-1:0] s1_slot_reg;
  reg [`BSR_QPS_W-1:0] s1_state_reg;
  reg [`BSR_TICK_W-1:0] s1_tick_reg;
  reg [NP_W-1:0] s1_fill_reg;

  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [`BSR_SLOT_W-1:0] s2_slot_reg;
  reg [`BSR_QPS_W-1:0] s2_state_reg;
  reg [`BSR_TICK_W-1:0] s2_tick_reg;
  reg [NP_W-1:0] s2_fill_reg;
  reg [NP_W-1:0] s2_cur_reg;

  reg w1_valid_reg;
  reg [`BSR_SLOT_W-1:0] w1_slot_reg;
  reg [NP_W-1:0] w1_data_reg;

  wire [NP_W-1:0] rd_data;

  // read stage, merge the write of two items ahead
  wire s1_bypass = w1_valid_reg && (w1_slot_reg == s1_slot_reg);
  wire [NP_W-1:0] s1_cur = s1_bypass ? w1_data_reg : rd_data;

  // execute stage, merge the write of the item just ahead
  wire s2_bypass = w1_valid_reg && (w1_slot_reg == s2_slot_reg);
  wire [NP_W-1:0] s2_cur = s2_bypass ? w1_data_reg : s2_cur_reg;

  wire s2_sent = s2_cur[NP_SENT];
  wire [`BSR_TICK_W-1:0] s2_last = s2_cur[NP_TICK+:`BSR_TICK_W];
  wire [`BSR_TICK_W-1:0] s2_since = s2_tick_reg - s2_last;
  wire s2_state_ok = (s2_state_reg >= `BSR_QPS_RTR) && (s2_state_reg <= `BSR_QPS_SQE);
  wire s2_send = (s2_kind_reg == K_CE) && s2_state_ok && (!s2_sent || (s2_since >= cfg_interval));

  reg [NP_W-1:0] s2_new;
  always @(*) begin
    s2_new = s2_cur;
    if (s2_kind_reg == K_FILL) begin
      s2_new = s2_fill_reg;
    end else if (s2_send) begin
      s2_new = {s2_tick_reg, 1'b1};
    end
  end

  wire s2_write = s2_valid_reg && (s2_kind_reg != K_WB);

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(NP_W)
  ) u_np_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s2_write),
      .wr_addr(s2_slot_reg[SLOT_AW-1:0]),
      .wr_data(s2_new),
      .rd_en(s_valid),
      .rd_addr(s_slot[SLOT_AW-1:0]),
      .rd_data(rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
      w1_valid_reg <= s2_write;
    end
  end

  always @(posedge clk) begin
    s1_kind_reg  <= s_kind;
    s1_slot_reg  <= s_slot;
    s1_state_reg <= s_state;
    s1_tick_reg  <= s_tick;
    s1_fill_reg  <= s_fill;
    s2_kind_reg  <= s1_kind_reg;
    s2_slot_reg  <= s1_slot_reg;
    s2_state_reg <= s1_state_reg;
    s2_tick_reg  <= s1_tick_reg;
    s2_fill_reg  <= s1_fill_reg;
    s2_cur_reg   <= s1_cur;
    w1_slot_reg  <= s2_slot_reg;
    w1_data_reg  <= s2_new;
  end

  assign m_done_valid = s2_valid_reg && ((s2_kind_reg == K_CE) || (s2_kind_reg == K_PIN));
  assign m_done_send = s2_send;
  assign m_done_slot = s2_slot_reg;
  assign m_wb_valid = s2_valid_reg && (s2_kind_reg == K_WB);
  assign m_wb_data = s2_cur;

endmodule
