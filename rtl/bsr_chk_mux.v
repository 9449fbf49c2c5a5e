// Memory check port shared by two clients

`include "bsr_defs.vh"

module bsr_chk_mux (
    input wire clk,
    input wire rst,

    input  wire                   s_a_valid,
    output wire                   s_a_ready,
    input  wire [ `BSR_KEY_W-1:0] s_a_key,
    input  wire [  `BSR_PD_W-1:0] s_a_pd,
    input  wire [ `BSR_ACC_W-1:0] s_a_access,
    input  wire [`BSR_ADDR_W-1:0] s_a_va,
    input  wire [ `BSR_LEN_W-1:0] s_a_len,
    input  wire [ `BSR_QPN_W-1:0] s_a_qpn,
    input  wire [            7:0] s_a_tag,

    input  wire                   s_b_valid,
    output wire                   s_b_ready,
    input  wire [ `BSR_KEY_W-1:0] s_b_key,
    input  wire [  `BSR_PD_W-1:0] s_b_pd,
    input  wire [ `BSR_ACC_W-1:0] s_b_access,
    input  wire [`BSR_ADDR_W-1:0] s_b_va,
    input  wire [ `BSR_LEN_W-1:0] s_b_len,
    input  wire [ `BSR_QPN_W-1:0] s_b_qpn,
    input  wire [            7:0] s_b_tag,

    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [ `BSR_KEY_W-1:0] m_key,
    output wire [  `BSR_PD_W-1:0] m_pd,
    output wire [ `BSR_ACC_W-1:0] m_access,
    output wire [`BSR_ADDR_W-1:0] m_va,
    output wire [ `BSR_LEN_W-1:0] m_len,
    output wire [ `BSR_QPN_W-1:0] m_qpn,
    output wire [            7:0] m_tag
);

  reg  prefer_b_reg;
  reg  lock_reg;
  reg  lock_b_reg;

  // Alternate when both wait, but keep the client that waits for ready, so
  // that the port sees its request held until taken.
  wire pick_free = s_b_valid && (!s_a_valid || prefer_b_reg);
  wire lock_live = lock_reg && (lock_b_reg ? s_b_valid : s_a_valid);
  wire pick_b = lock_live ? lock_b_reg : pick_free;
  wire accept = m_valid && m_ready;

  assign m_valid = s_a_valid || s_b_valid;
  assign s_a_ready = m_ready && !pick_b;
  assign s_b_ready = m_ready && pick_b;

  assign m_key = pick_b ? s_b_key : s_a_key;
  assign m_pd = pick_b ? s_b_pd : s_a_pd;
  assign m_access = pick_b ? s_b_access : s_a_access;
  assign m_va = pick_b ? s_b_va : s_a_va;
  assign m_len = pick_b ? s_b_len : s_a_len;
  assign m_qpn = pick_b ? s_b_qpn : s_a_qpn;
  assign m_tag = pick_b ? s_b_tag : s_a_tag;

  always @(posedge clk) begin
    if (rst) begin
      prefer_b_reg <= 1'b0;
      lock_reg <= 1'b0;
      lock_b_reg <= 1'b0;
    end else begin
      if (accept) begin
        prefer_b_reg <= !pick_b;
      end
      lock_reg   <= m_valid && !m_ready;
      lock_b_reg <= pick_b;
    end
  end

endmodule
