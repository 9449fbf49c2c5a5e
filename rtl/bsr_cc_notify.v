// Congestion notification point, CE monitor

`include "bsr_defs.vh"

module bsr_cc_notify #(
    parameter CE_DEPTH = 8
) (
    input wire clk,
    input wire rst,

    input wire cfg_np_enable,
    input wire [`BSR_TICK_W-1:0] tick_count,

    input wire s_rxmon_valid,
    input wire [`BSR_ND_W-1:0] s_rxmon_data,

    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,

    output wire stat_ce_rx,
    output wire stat_ce_drop
);

  localparam CE_W = `BSR_QPN_W + `BSR_TICK_W;
  localparam CE_CW = $clog2(CE_DEPTH + 1);
  localparam WIRE_HIGH_W = `BSR_WIRE_QPN_W - `BSR_QPN_W;
  localparam [7:0] OP_LAST_RC = 8'h14;

  reg mark_valid_reg;
  reg [CE_W-1:0] mark_data_reg;
  reg drop_reg;
  reg ce_rx_reg;

  wire fifo_in_ready;
  wire fifo_valid;
  wire [CE_W-1:0] fifo_data;
  wire [CE_W-1:0] mon_entry;
  wire [CE_CW-1:0] fifo_count;

  // classify the tapped descriptor
  wire [7:0] mon_opcode = s_rxmon_data[`BSR_PH_OPCODE];
  wire [`BSR_WIRE_QPN_W-1:0] mon_qpn = s_rxmon_data[`BSR_PH_QPN];
  wire mon_rc_opcode = (mon_opcode <= OP_LAST_RC) ||
      (mon_opcode == `BSR_OP_SEND_LAST_INV) || (mon_opcode == `BSR_OP_SEND_ONLY_INV);
  wire mon_qpn_ok = mon_qpn[`BSR_WIRE_QPN_W-1:`BSR_QPN_W] == {WIRE_HIGH_W{1'b0}};
  wire mon_ce = s_rxmon_valid && s_rxmon_data[`BSR_ND_CE] && mon_rc_opcode && mon_qpn_ok;
  wire mon_mark = mon_ce && cfg_np_enable;

  assign mon_entry = {tick_count, mon_qpn[`BSR_QPN_W-1:0]};

  // queue marked QPNs, drop when full
  bsr_fifo #(
      .WIDTH(CE_W),
      .DEPTH(CE_DEPTH)
  ) u_ce_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(mark_valid_reg && fifo_in_ready),
      .s_ready(fifo_in_ready),
      .s_data(mark_data_reg),
      .m_valid(fifo_valid),
      .m_ready(m_local_ready && !rst),
      .m_data(fifo_data),
      .count(fifo_count)
  );

  // build the local item
  reg [`BSR_LI_BODY_W-1:0] item_body;
  always @(*) begin
    item_body = {`BSR_LI_BODY_W{1'b0}};
    item_body[`BSR_LB_CE_TICK] = fifo_data[CE_W-1:`BSR_QPN_W];
  end

  assign m_local_valid = fifo_valid && !rst;
  assign m_local_data  = {item_body, fifo_data[`BSR_QPN_W-1:0], `BSR_LK_CE};

  always @(posedge clk) begin
    if (rst) begin
      mark_valid_reg <= 1'b0;
      drop_reg <= 1'b0;
      ce_rx_reg <= 1'b0;
    end else begin
      mark_valid_reg <= mon_mark;
      drop_reg <= mark_valid_reg && !fifo_in_ready;
      ce_rx_reg <= mon_ce;
    end
  end

  always @(posedge clk) begin
    mark_data_reg <= mon_entry;
  end

  assign stat_ce_drop = drop_reg;
  assign stat_ce_rx = ce_rx_reg;

  // The FIFO count is read only by the bound checker, and the monitor needs
  // only the opcode, QPN and CE mark of the descriptor.
  wire unused_ok = &{1'b0, fifo_count, s_rxmon_data, 1'b0};

endmodule
