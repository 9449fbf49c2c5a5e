// Single-port configuration RAM assertions

`include "bsr_defs.vh"

module bsr_req_tx_cfg_checker #(
    parameter int SLOT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic rd_en,
    input logic x_valid,
    input logic fill_do,
    input logic fill_open,
    input logic pair_read,
    input logic pair_valid,
    input logic [SLOT_W-1:0] fill_slot
);

  // keep item reads off the port while a fill uses it
  a_read_not_in_fill :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> !fill_open);

  a_fill_after_pair :
  assert property (@(posedge clk) disable iff (rst) fill_do |-> pair_valid && !pair_read);

  a_fill_behind_execute :
  assert property (@(posedge clk) disable iff (rst) fill_do |-> !x_valid);

  // the partner half is only good for the slot it was read for
  a_pair_slot_held :
  assert property (@(posedge clk) disable iff (rst) pair_valid |-> $stable(fill_slot));

endmodule

module bsr_resp_rd_cfg_checker (
    input logic clk,
    input logic rst,
    input logic admit,
    input logic s1_valid,
    input logic fill_do
);

  a_admit_not_in_fill :
  assert property (@(posedge clk) disable iff (rst) !(admit && fill_do));

  a_fill_behind_s1 :
  assert property (@(posedge clk) disable iff (rst) fill_do |-> !s1_valid);

endmodule

module bsr_encap_av_checker (
    input logic clk,
    input logic rst,
    input logic grant,
    input logic fill_write
);

  a_grant_not_in_fill :
  assert property (@(posedge clk) disable iff (rst) !(grant && fill_write));

endmodule

bind bsr_req_tx_items_slice bsr_req_tx_cfg_checker #(
    .SLOT_W(`BSR_SLOT_W)
) u_bsr_req_tx_cfg_checker (
    .clk(clk),
    .rst(rst),
    .rd_en(rd_en),
    .x_valid(x_valid),
    .fill_do(fill_do),
    .fill_open(fill_open),
    .pair_read(pair_read),
    .pair_valid(pair_valid_reg),
    .fill_slot(s_fill_slot)
);

bind bsr_resp_rd bsr_resp_rd_cfg_checker u_bsr_resp_rd_cfg_checker (
    .clk(clk),
    .rst(rst),
    .admit(admit),
    .s1_valid(s1_valid_reg),
    .fill_do(fill_do)
);

bind bsr_tx_encap bsr_encap_av_checker u_bsr_encap_av_checker (
    .clk(clk),
    .rst(rst),
    .grant(grant),
    .fill_write(fill_write)
);
