// Unit property twins

`include "bsr_defs.vh"

module bsr_mpt_check_twin (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [`BSR_KEY_W-1:0] in_key,
    input logic [`BSR_PD_W-1:0] in_pd,
    input logic [`BSR_ACC_W-1:0] in_access,
    input logic [`BSR_ADDR_W-1:0] in_va,
    input logic [`BSR_LEN_W-1:0] in_len,
    input logic [`BSR_TW_DATA_W-1:0] in_entry,
    input logic out_valid,
    input logic [`BSR_MCHK_W-1:0] out_status,
    input logic out_paged,
    input logic [`BSR_ADDR_W-1:0] out_iova,
    input logic [`BSR_PAGE_LEFT_W-1:0] out_page_left,
    input logic [`BSR_PAGE_INDEX_W-1:0] out_page_index,
    input logic [`BSR_PAGE_OFF_W-1:0] out_page_off,
    input logic [`BSR_PAGE_OFF_W-1:0] out_page_mask
);

  localparam int LATENCY = 4;

  // entry fields
  logic [63:0] e_va;
  logic [63:0] e_len;
  logic [63:0] e_base;
  logic [4:0] e_shift;
  logic e_paged;
  assign e_va = in_entry[`BSR_MRE_VA];
  assign e_len = in_entry[`BSR_MRE_LEN];
  assign e_base = in_entry[`BSR_MRE_BASE];
  assign e_shift = in_entry[`BSR_MRE_PAGE_SHIFT];
  assign e_paged = in_entry[`BSR_MRE_PAGED];

  // reference at full width
  logic zero;
  logic key_ok;
  logic pd_ok;
  logic access_ok;
  logic in_region;
  logic shift_ok;
  logic granted;
  logic [64:0] offset;
  logic [65:0] end_offset;
  logic [20:0] mask;
  logic [63:0] position;
  logic [63:0] iova;
  logic [51:0] page_index;
  logic [20:0] page_off;
  logic [21:0] paged_left;
  logic [21:0] flat_left;

  always_comb begin
    zero = in_len == 0;
    key_ok = in_entry[`BSR_MRE_VALID] && in_key[31:20] == 12'd0 &&
        in_key[7:0] == in_entry[`BSR_MRE_TAG];
    pd_ok = in_pd == in_entry[`BSR_MRE_PD];
    access_ok = (in_access & ~in_entry[`BSR_MRE_ACCESS]) == 0;
    offset = {1'b0, in_va} - {1'b0, e_va};
    end_offset = {2'b00, offset[63:0]} + {34'd0, in_len};
    in_region = !offset[64] && end_offset <= {2'b00, e_len};
    shift_ok = !e_paged || (e_shift >= 5'd12 && e_shift <= 5'd21);
    granted = key_ok && pd_ok && access_ok && in_region && shift_ok;
    mask = ~({21{1'b1}} << e_shift);
    position = offset[63:0] + {43'd0, e_va[20:0] & mask};
    iova = e_base + offset[63:0];
    page_index = position[63:12] >> (e_shift - 5'd12);
    page_off = position[20:0] & mask;
    paged_left = {1'b0, mask} + 22'd1 - {1'b0, page_off};
    flat_left = 22'd4096 - {10'd0, iova[11:0]};
  end

  // delay the length check to the output
  logic [LATENCY-1:0] zero_reg;
  logic grant_out;

  always_ff @(posedge clk) zero_reg <= {zero_reg[LATENCY-2:0], zero};

  assign grant_out = out_valid && out_status == `BSR_MCHK_OK && !zero_reg[LATENCY-1];

  // a grant lies inside the region, with the PD and rights asked for
  a_grant_rules :
  assert property (@(posedge clk) disable iff (rst)
    grant_out |-> $past(key_ok && pd_ok && access_ok && in_region, LATENCY))
  else $error("mpt_check: access granted outside its key, PD, rights or region");

  a_grant_exact :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && !zero_reg[LATENCY-1] |->
      (out_status == `BSR_MCHK_OK) == $past(granted, LATENCY))
  else $error("mpt_check: verdict differs from the key, PD, rights and bounds rules");

  a_zero_ok :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && zero_reg[LATENCY-1] |-> out_status == `BSR_MCHK_OK)
  else $error("mpt_check: zero-length check refused");

  a_refused_blank :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && (zero_reg[LATENCY-1] || out_status != `BSR_MCHK_OK) |->
      !out_paged && out_iova == 0 && out_page_left == 0)
  else $error("mpt_check: address given for a refused or zero-length check");

  a_flat_address :
  assert property (@(posedge clk) disable iff (rst)
    grant_out && !$past(e_paged, LATENCY) |->
      !out_paged && out_iova == $past(iova, LATENCY) &&
      out_page_left == $past(flat_left, LATENCY))
  else $error("mpt_check: wrong flat address");

  a_page_position :
  assert property (@(posedge clk) disable iff (rst)
    grant_out && $past(e_paged, LATENCY) |->
      out_paged && out_page_index == $past(page_index, LATENCY) &&
      out_page_off == $past(page_off, LATENCY) && out_page_mask == $past(mask, LATENCY) &&
      out_page_left == $past(paged_left, LATENCY))
  else $error("mpt_check: wrong page-list position");

endmodule

bind bsr_mpt_check bsr_mpt_check_twin u_bsr_mpt_check_twin (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .in_key(in_key),
    .in_pd(in_pd),
    .in_access(in_access),
    .in_va(in_va),
    .in_len(in_len),
    .in_entry(in_entry),
    .out_valid(out_valid),
    .out_status(out_status),
    .out_paged(out_paged),
    .out_iova(out_iova),
    .out_page_left(out_page_left),
    .out_page_index(out_page_index),
    .out_page_off(out_page_off),
    .out_page_mask(out_page_mask)
);
