// Memory key check proof harness

`include "bsr_defs.vh"

module bsr_mpt_check_formal (
    input wire clk,
    input wire rst,
    input wire in_valid,
    input wire [`BSR_KEY_W-1:0] in_key,
    input wire [`BSR_PD_W-1:0] in_pd,
    input wire [`BSR_ACC_W-1:0] in_access,
    input wire [`BSR_ADDR_W-1:0] in_va,
    input wire [`BSR_LEN_W-1:0] in_len,
    input wire [`BSR_QPN_W-1:0] in_qpn,
    input wire [`BSR_MPT_TAG_W-1:0] in_tag,
    input wire in_epoch,
    input wire [`BSR_TW_DATA_W-1:0] in_entry
);

  localparam LATENCY = 4;
  localparam MCHK_W = `BSR_MCHK_W;

  wire out_valid;
  wire [MCHK_W-1:0] out_status;
  wire out_paged;
  wire [63:0] out_iova;
  wire [`BSR_PAGE_LEFT_W-1:0] out_page_left;
  wire [`BSR_PAGE_INDEX_W-1:0] out_page_index;
  wire [`BSR_PAGE_OFF_W-1:0] out_page_off;
  wire [`BSR_PAGE_OFF_W-1:0] out_page_mask;
  wire [63:0] out_list_base;
  wire [`BSR_MR_W-1:0] out_region;
  wire [`BSR_QPN_W-1:0] out_qpn;
  wire [`BSR_MPT_TAG_W-1:0] out_tag;
  wire out_epoch;

  bsr_mpt_check dut (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_key(in_key),
      .in_pd(in_pd),
      .in_access(in_access),
      .in_va(in_va),
      .in_len(in_len),
      .in_qpn(in_qpn),
      .in_tag(in_tag),
      .in_epoch(in_epoch),
      .in_entry(in_entry),
      .out_valid(out_valid),
      .out_status(out_status),
      .out_paged(out_paged),
      .out_iova(out_iova),
      .out_page_left(out_page_left),
      .out_page_index(out_page_index),
      .out_page_off(out_page_off),
      .out_page_mask(out_page_mask),
      .out_list_base(out_list_base),
      .out_region(out_region),
      .out_qpn(out_qpn),
      .out_tag(out_tag),
      .out_epoch(out_epoch)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // entry fields
  wire [63:0] e_va = in_entry[`BSR_MRE_VA];
  wire [63:0] e_len = in_entry[`BSR_MRE_LEN];
  wire [63:0] e_base = in_entry[`BSR_MRE_BASE];
  wire [`BSR_PD_W-1:0] e_pd = in_entry[`BSR_MRE_PD];
  wire [7:0] e_tag = in_entry[`BSR_MRE_TAG];
  wire [`BSR_ACC_W-1:0] e_access = in_entry[`BSR_MRE_ACCESS];
  wire e_valid = in_entry[`BSR_MRE_VALID];
  wire e_paged = in_entry[`BSR_MRE_PAGED];
  wire [4:0] e_shift = in_entry[`BSR_MRE_PAGE_SHIFT];

  // reference arithmetic at full width
  wire zero = in_len == 0;
  wire key_ok = e_valid && in_key[31:20] == 12'd0 && in_key[7:0] == e_tag;
  wire pd_ok = in_pd == e_pd;
  wire access_ok = (in_access & ~e_access) == 0;
  wire [64:0] offset = {1'b0, in_va} - {1'b0, e_va};
  wire [65:0] end_offset = {2'b00, offset[63:0]} + {34'd0, in_len};
  wire in_region = !offset[64] && end_offset <= {2'b00, e_len};
  wire shift_ok = !e_paged || (e_shift >= 5'd12 && e_shift <= 5'd21);
  wire granted = key_ok && pd_ok && access_ok && in_region && shift_ok;
  wire [20:0] mask = ~({21{1'b1}} << e_shift);
  wire [63:0] position = offset[63:0] + {43'd0, e_va[20:0] & mask};
  wire [63:0] iova = e_base + offset[63:0];

  // delay the reference to the output
  reg [LATENCY-1:0] zero_reg;
  reg [LATENCY-1:0] granted_reg;
  reg [LATENCY-1:0] key_ok_reg;
  reg [LATENCY-1:0] pd_ok_reg;
  reg [LATENCY-1:0] access_ok_reg;
  reg [LATENCY-1:0] inside_reg;
  reg [LATENCY-1:0] paged_reg;
  reg [63:0] position_reg[0:LATENCY-1];
  reg [63:0] iova_reg[0:LATENCY-1];
  reg [4:0] shift_reg[0:LATENCY-1];
  reg [20:0] mask_reg[0:LATENCY-1];
  integer i;

  always @(posedge clk) begin
    zero_reg <= {zero_reg[LATENCY-2:0], zero};
    granted_reg <= {granted_reg[LATENCY-2:0], granted};
    key_ok_reg <= {key_ok_reg[LATENCY-2:0], key_ok};
    pd_ok_reg <= {pd_ok_reg[LATENCY-2:0], pd_ok};
    access_ok_reg <= {access_ok_reg[LATENCY-2:0], access_ok};
    inside_reg <= {inside_reg[LATENCY-2:0], in_region};
    paged_reg <= {paged_reg[LATENCY-2:0], e_paged};
    position_reg[0] <= position;
    iova_reg[0] <= iova;
    shift_reg[0] <= e_shift;
    mask_reg[0] <= mask;
    for (i = 1; i < LATENCY; i = i + 1) begin
      position_reg[i] <= position_reg[i-1];
      iova_reg[i] <= iova_reg[i-1];
      shift_reg[i] <= shift_reg[i-1];
      mask_reg[i] <= mask_reg[i-1];
    end
  end

  wire was_zero = zero_reg[LATENCY-1];
  wire was_granted = granted_reg[LATENCY-1];
  wire was_paged = paged_reg[LATENCY-1];
  wire [63:0] was_position = position_reg[LATENCY-1];
  wire [63:0] was_iova = iova_reg[LATENCY-1];
  wire [4:0] was_shift = shift_reg[LATENCY-1];
  wire [20:0] was_mask = mask_reg[LATENCY-1];
  wire [21:0] page_size = {1'b0, was_mask} + 22'd1;
  wire [51:0] page_index = was_position[63:12] >> (was_shift - 5'd12);
  wire [20:0] page_off = was_position[20:0] & was_mask;
  wire checked = out_valid && !rst;
  wire grant_out = checked && out_status == `BSR_MCHK_OK && !was_zero;

  // a grant meets the key, PD, rights and bounds
  always @(*) begin
    if (grant_out) begin
      assert (key_ok_reg[LATENCY-1]);
      assert (pd_ok_reg[LATENCY-1]);
      assert (access_ok_reg[LATENCY-1]);
      assert (inside_reg[LATENCY-1]);
    end
  end

  // a check that meets every rule is granted
  always @(*) begin
    if (checked && !was_zero) assert ((out_status == `BSR_MCHK_OK) == was_granted);
    if (checked && was_zero) assert (out_status == `BSR_MCHK_OK);
  end

  // zero length never translates
  always @(*) begin
    if (checked && (was_zero || out_status != `BSR_MCHK_OK)) begin
      assert (!out_paged);
      assert (out_iova == 64'd0);
      assert (out_page_left == 0);
    end
  end

  // flat translation
  always @(*) begin
    if (grant_out && !was_paged) begin
      assert (!out_paged);
      assert (out_iova == was_iova);
      assert (out_page_left == 22'd4096 - {10'd0, was_iova[11:0]});
    end
  end

  // page-list position
  always @(*) begin
    if (grant_out && was_paged) begin
      assert (out_paged);
      assert (out_page_index == page_index);
      assert (out_page_off == page_off);
      assert (out_page_mask == was_mask);
      assert (out_page_left == page_size - {1'b0, page_off});
    end
  end

endmodule
