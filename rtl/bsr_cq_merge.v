// CQE write merge

`include "bsr_defs.vh"

module bsr_cq_merge (
    input wire clk,
    input wire rst,

    // one CQE, or a pair in one 64-byte half beat, in producer order
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [2*`BSR_TW_DATA_W-1:0] s_entries,
    input  wire                        s_pair,
    input  wire [     `BSR_ADDR_W-1:0] s_addr,
    input  wire [      `BSR_CQN_W-1:0] s_cqn,
    input  wire                        s_event,
    input  wire [      `BSR_EQN_W-1:0] s_eqn,

    // one host write of one or more CQEs
    output wire                     m_valid,
    input  wire                     m_ready,
    output wire [  `BSR_ADDR_W-1:0] m_addr,
    output wire [  `BSR_DATA_W-1:0] m_data,
    output wire [`BSR_PKTLEN_W-1:0] m_len,
    output wire [   `BSR_CQN_W-1:0] m_cqn,
    output wire                     m_event,
    output wire [   `BSR_EQN_W-1:0] m_eqn
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam DATA_W = `BSR_DATA_W;
  localparam CQN_W = `BSR_CQN_W;
  localparam EQN_W = `BSR_EQN_W;
  localparam LEN_W = `BSR_PKTLEN_W;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam LANES = DATA_W / 256;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [LEN_W-1:0] CQE_LEN = `BSR_CQE_BYTES;
  localparam [LEN_W-1:0] PAIR_LEN = 2 * `BSR_CQE_BYTES;

  reg group_valid_reg;
  reg [ADDR_W-1:0] group_addr_reg;
  reg [DATA_W-1:0] group_data_reg;
  reg [LANE_W:0] group_next_lane_reg;
  reg [LEN_W-1:0] group_len_reg;
  reg [CQN_W-1:0] group_cqn_reg;
  reg group_event_reg;
  reg [EQN_W-1:0] group_eqn_reg;

  // lane of the incoming entry within its beat
  wire [LANE_W-1:0] lane;

  generate
    if (LANES > 1) begin : g_lane
      assign lane = s_addr[5+:LANE_W];
    end else begin : g_one_lane
      assign lane = 1'b0;
    end
  endgenerate

  // The second entry of a single CQE is zero, so it may shift past the beat.
  wire [DATA_W-1:0] placed = {{(DATA_W - 512) {1'b0}}, s_entries} << (lane * 256);
  wire [LEN_W-1:0] s_len = s_pair ? PAIR_LEN : CQE_LEN;
  wire [LANE_W:0] lane_step = {{(LANE_W - 1) {1'b0}}, s_pair, !s_pair};
  wire [LANE_W:0] lane_after = {1'b0, lane} + lane_step;

  // Entries join the waiting write only when they are the next entries of the
  // same CQ in the same beat and the write raises no event. They never join in
  // a cycle where the write leaves, because the write register would miss them.
  wire same_beat = s_addr[ADDR_W-1:BEAT_LOG2] == group_addr_reg[ADDR_W-1:BEAT_LOG2];
  wire next_lane = {1'b0, lane} == group_next_lane_reg;
  wire absorb = group_valid_reg && !m_ready && s_valid && !group_event_reg &&
      (s_cqn == group_cqn_reg) && same_beat && next_lane;
  wire leave = group_valid_reg && m_ready;

  // The queue head goes straight out while nothing waits, so a CQE that is not
  // held back by the write register costs no extra cycle.
  wire pass = !group_valid_reg && s_valid && m_ready;
  wire load = s_valid && (!group_valid_reg || leave) && !pass;

  assign s_ready = !rst && (!group_valid_reg || m_ready || absorb);

  always @(posedge clk) begin
    if (rst) begin
      group_valid_reg <= 1'b0;
    end else if (load) begin
      group_valid_reg <= 1'b1;
    end else if (leave) begin
      group_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      group_addr_reg <= s_addr;
      group_data_reg <= placed;
      group_len_reg <= s_len;
      group_cqn_reg <= s_cqn;
      group_event_reg <= s_event;
      group_eqn_reg <= s_eqn;
      group_next_lane_reg <= lane_after;
    end else if (absorb) begin
      group_data_reg <= group_data_reg | placed;
      group_len_reg <= group_len_reg + s_len;
      group_event_reg <= s_event;
      group_eqn_reg <= s_eqn;
      group_next_lane_reg <= lane_after;
    end
  end

  assign m_valid = !rst && (group_valid_reg || s_valid);
  assign m_addr  = group_valid_reg ? group_addr_reg : s_addr;
  assign m_data  = group_valid_reg ? group_data_reg : placed;
  assign m_len   = group_valid_reg ? group_len_reg : s_len;
  assign m_cqn   = group_valid_reg ? group_cqn_reg : s_cqn;
  assign m_event = group_valid_reg ? group_event_reg : s_event;
  assign m_eqn   = group_valid_reg ? group_eqn_reg : s_eqn;

endmodule
