// Memory key check and address arithmetic

`include "bsr_defs.vh"

module bsr_mpt_check (
    input wire clk,
    input wire rst,

    // request with its table entry
    input wire                      in_valid,
    input wire [    `BSR_KEY_W-1:0] in_key,
    input wire [     `BSR_PD_W-1:0] in_pd,
    input wire [    `BSR_ACC_W-1:0] in_access,
    input wire [   `BSR_ADDR_W-1:0] in_va,
    input wire [    `BSR_LEN_W-1:0] in_len,
    input wire [    `BSR_QPN_W-1:0] in_qpn,
    input wire [`BSR_MPT_TAG_W-1:0] in_tag,
    input wire                      in_epoch,
    input wire [`BSR_TW_DATA_W-1:0] in_entry,

    // checked request
    output reg                         out_valid,
    output reg [      `BSR_MCHK_W-1:0] out_status,
    output reg                         out_paged,
    output reg [      `BSR_ADDR_W-1:0] out_iova,
    output reg [ `BSR_PAGE_LEFT_W-1:0] out_page_left,
    output reg [`BSR_PAGE_INDEX_W-1:0] out_page_index,
    output reg [  `BSR_PAGE_OFF_W-1:0] out_page_off,
    output reg [  `BSR_PAGE_OFF_W-1:0] out_page_mask,
    output reg [      `BSR_ADDR_W-1:0] out_list_base,
    output reg [        `BSR_MR_W-1:0] out_region,
    output reg [       `BSR_QPN_W-1:0] out_qpn,
    output reg [   `BSR_MPT_TAG_W-1:0] out_tag,
    output reg                         out_epoch
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam MR_W = `BSR_MR_W;
  localparam MCHK_W = `BSR_MCHK_W;
  localparam [4:0] MIN_SHIFT = 5'd12;
  localparam [4:0] MAX_SHIFT = 5'd21;
  localparam [21:0] SMALL_PAGE = 22'd4096;

  // entry fields
  wire [ADDR_W-1:0] e_va = in_entry[`BSR_MRE_VA];
  wire [ADDR_W-1:0] e_len = in_entry[`BSR_MRE_LEN];
  wire [ADDR_W-1:0] e_base = in_entry[`BSR_MRE_BASE];
  wire [`BSR_PD_W-1:0] e_pd = in_entry[`BSR_MRE_PD];
  wire [7:0] e_tag = in_entry[`BSR_MRE_TAG];
  wire [`BSR_ACC_W-1:0] e_access = in_entry[`BSR_MRE_ACCESS];
  wire e_valid = in_entry[`BSR_MRE_VALID];
  wire e_paged = in_entry[`BSR_MRE_PAGED];
  wire [4:0] e_shift = in_entry[`BSR_MRE_PAGE_SHIFT];

  wire unused_ok = &{1'b0, in_entry[255:237], in_entry[231:230], 1'b0};

  // stage 1: key, PD and rights, offset limbs
  wire key_bad_1 = !e_valid || (in_key[31:20] != 12'd0) || (in_key[7:0] != e_tag);
  wire pd_bad_1 = in_pd != e_pd;
  wire access_bad_1 = |(in_access & ~e_access);
  wire shift_bad_1 = e_paged && ((e_shift < MIN_SHIFT) || (e_shift > MAX_SHIFT));
  wire [20:0] mask_1 = ~({21{1'b1}} << e_shift);

  // The 64-bit offset is formed in 16-bit limbs so that no stage holds a
  // carry chain longer than 17 bits. Each upper limb is formed for both
  // borrows in, and bit 16 of a limb is its borrow out. The borrow-in form
  // uses va + ~VA = va - VA - 1 + 2^16, whose carry out is the inverted borrow.
  wire [16:0] off0_1 = {1'b0, in_va[15:0]} - {1'b0, e_va[15:0]};
  wire [16:0] off1_1 = {1'b0, in_va[31:16]} - {1'b0, e_va[31:16]};
  wire [16:0] off2_1 = {1'b0, in_va[47:32]} - {1'b0, e_va[47:32]};
  wire [16:0] off3_1 = {1'b0, in_va[63:48]} - {1'b0, e_va[63:48]};
  wire [16:0] off1_sum_1 = {1'b0, in_va[31:16]} + {1'b0, ~e_va[31:16]};
  wire [16:0] off2_sum_1 = {1'b0, in_va[47:32]} + {1'b0, ~e_va[47:32]};
  wire [16:0] off3_sum_1 = {1'b0, in_va[63:48]} + {1'b0, ~e_va[63:48]};

  reg s2_valid_reg;
  reg [MCHK_W-1:0] s2_early_reg;
  reg s2_zero_reg;
  reg s2_paged_reg;
  reg s2_shift_bad_reg;
  reg [4:0] s2_shift_reg;
  reg [20:0] s2_mask_reg;
  reg [20:0] s2_first_off_reg;
  reg [16:0] s2_off0_reg;
  reg [16:0] s2_off1_reg;
  reg [16:0] s2_off2_reg;
  reg [16:0] s2_off3_reg;
  reg [16:0] s2_off1_borrow_reg;
  reg [16:0] s2_off2_borrow_reg;
  reg [16:0] s2_off3_borrow_reg;
  reg [LEN_W-1:0] s2_len_reg;
  reg [ADDR_W-1:0] s2_e_len_reg;
  reg [ADDR_W-1:0] s2_e_base_reg;
  reg [MR_W-1:0] s2_region_reg;
  reg [`BSR_QPN_W-1:0] s2_qpn_reg;
  reg [7:0] s2_tag_reg;
  reg s2_epoch_reg;

  reg [MCHK_W-1:0] early_1;

  // pick the first failing check
  always @(*) begin
    if (key_bad_1) begin
      early_1 = `BSR_MCHK_KEY;
    end else if (pd_bad_1) begin
      early_1 = `BSR_MCHK_PD;
    end else if (access_bad_1) begin
      early_1 = `BSR_MCHK_ACCESS;
    end else begin
      early_1 = `BSR_MCHK_OK;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s2_early_reg <= early_1;
    s2_zero_reg <= in_len == {LEN_W{1'b0}};
    s2_paged_reg <= e_paged;
    s2_shift_bad_reg <= shift_bad_1;
    s2_shift_reg <= e_shift;
    s2_mask_reg <= mask_1;
    s2_first_off_reg <= e_va[20:0] & mask_1;
    s2_off0_reg <= off0_1;
    s2_off1_reg <= off1_1;
    s2_off2_reg <= off2_1;
    s2_off3_reg <= off3_1;
    s2_off1_borrow_reg <= {~off1_sum_1[16], off1_sum_1[15:0]};
    s2_off2_borrow_reg <= {~off2_sum_1[16], off2_sum_1[15:0]};
    s2_off3_borrow_reg <= {~off3_sum_1[16], off3_sum_1[15:0]};
    s2_len_reg <= in_len;
    s2_e_len_reg <= e_len;
    s2_e_base_reg <= e_base;
    s2_region_reg <= in_key[8+:MR_W];
    s2_qpn_reg <= in_qpn;
    s2_tag_reg <= in_tag;
    s2_epoch_reg <= in_epoch;
  end

  // stage 2: resolve the offset borrows
  wire borrow0_2 = s2_off0_reg[16];
  wire [16:0] off1_2 = borrow0_2 ? s2_off1_borrow_reg : s2_off1_reg;
  wire [16:0] off2_2 = off1_2[16] ? s2_off2_borrow_reg : s2_off2_reg;
  wire [16:0] off3_2 = off2_2[16] ? s2_off3_borrow_reg : s2_off3_reg;

  // Sum the limbs for both carries in. Adding {a, 1} and {b, 1} gives
  // a + b + 1 in bits 17:1 from a single adder.
  wire [16:0] end0_2 = {1'b0, s2_off0_reg[15:0]} + {1'b0, s2_len_reg[15:0]};
  wire [16:0] end1_2 = {1'b0, off1_2[15:0]} + {1'b0, s2_len_reg[31:16]};
  wire [17:0] end1_carry_2 = {1'b0, off1_2[15:0], 1'b1} + {1'b0, s2_len_reg[31:16], 1'b1};

  wire [16:0] iova0_2 = {1'b0, s2_off0_reg[15:0]} + {1'b0, s2_e_base_reg[15:0]};
  wire [16:0] iova1_2 = {1'b0, off1_2[15:0]} + {1'b0, s2_e_base_reg[31:16]};
  wire [17:0] iova1_carry_2 = {1'b0, off1_2[15:0], 1'b1} + {1'b0, s2_e_base_reg[31:16], 1'b1};
  wire [16:0] iova2_2 = {1'b0, off2_2[15:0]} + {1'b0, s2_e_base_reg[47:32]};
  wire [17:0] iova2_carry_2 = {1'b0, off2_2[15:0], 1'b1} + {1'b0, s2_e_base_reg[47:32], 1'b1};
  wire [15:0] iova3_2 = off3_2[15:0] + s2_e_base_reg[63:48];
  wire [16:0] iova3_carry_2 = {off3_2[15:0], 1'b1} + {s2_e_base_reg[63:48], 1'b1};

  wire [16:0] pos0_2 = {1'b0, s2_off0_reg[15:0]} + {1'b0, s2_first_off_reg[15:0]};
  wire [16:0] pos1_2 = {1'b0, off1_2[15:0]} + {12'd0, s2_first_off_reg[20:16]};
  wire [17:0] pos1_carry_2 = {1'b0, off1_2[15:0], 1'b1} + {12'd0, s2_first_off_reg[20:16], 1'b1};

  // the high word of the end and position is the offset plus a carry
  wire [16:0] off2_inc_2 = {1'b0, off2_2[15:0]} + 17'd1;
  wire [16:0] off3_inc_2 = {1'b0, off3_2[15:0]} + 17'd1;

  reg s3_valid_reg;
  reg [MCHK_W-1:0] s3_early_reg;
  reg s3_zero_reg;
  reg s3_paged_reg;
  reg s3_shift_bad_reg;
  reg [4:0] s3_shift_reg;
  reg [20:0] s3_mask_reg;
  reg s3_below_reg;
  reg [15:0] s3_off2_reg;
  reg [15:0] s3_off3_reg;
  reg [16:0] s3_off2_inc_reg;
  reg [16:0] s3_off3_inc_reg;
  reg [16:0] s3_end0_reg;
  reg [16:0] s3_end1_reg;
  reg [16:0] s3_end1_carry_reg;
  reg [16:0] s3_iova0_reg;
  reg [16:0] s3_iova1_reg;
  reg [16:0] s3_iova1_carry_reg;
  reg [16:0] s3_iova2_reg;
  reg [16:0] s3_iova2_carry_reg;
  reg [15:0] s3_iova3_reg;
  reg [15:0] s3_iova3_carry_reg;
  reg [16:0] s3_pos0_reg;
  reg [16:0] s3_pos1_reg;
  reg [16:0] s3_pos1_carry_reg;
  reg [ADDR_W-1:0] s3_e_len_reg;
  reg [ADDR_W-1:0] s3_e_base_reg;
  reg [MR_W-1:0] s3_region_reg;
  reg [`BSR_QPN_W-1:0] s3_qpn_reg;
  reg [7:0] s3_tag_reg;
  reg s3_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_early_reg <= s2_early_reg;
    s3_zero_reg <= s2_zero_reg;
    s3_paged_reg <= s2_paged_reg;
    s3_shift_bad_reg <= s2_shift_bad_reg;
    s3_shift_reg <= s2_shift_reg;
    s3_mask_reg <= s2_mask_reg;
    s3_below_reg <= off3_2[16];
    s3_off2_reg <= off2_2[15:0];
    s3_off3_reg <= off3_2[15:0];
    s3_off2_inc_reg <= off2_inc_2;
    s3_off3_inc_reg <= off3_inc_2;
    s3_end0_reg <= end0_2;
    s3_end1_reg <= end1_2;
    s3_end1_carry_reg <= end1_carry_2[17:1];
    s3_iova0_reg <= iova0_2;
    s3_iova1_reg <= iova1_2;
    s3_iova1_carry_reg <= iova1_carry_2[17:1];
    s3_iova2_reg <= iova2_2;
    s3_iova2_carry_reg <= iova2_carry_2[17:1];
    s3_iova3_reg <= iova3_2;
    s3_iova3_carry_reg <= iova3_carry_2[16:1];
    s3_pos0_reg <= pos0_2;
    s3_pos1_reg <= pos1_2;
    s3_pos1_carry_reg <= pos1_carry_2[17:1];
    s3_e_len_reg <= s2_e_len_reg;
    s3_e_base_reg <= s2_e_base_reg;
    s3_region_reg <= s2_region_reg;
    s3_qpn_reg <= s2_qpn_reg;
    s3_tag_reg <= s2_tag_reg;
    s3_epoch_reg <= s2_epoch_reg;
  end

  // stage 3: select the limbs by their carries in
  wire [16:0] end1_3 = s3_end0_reg[16] ? s3_end1_carry_reg : s3_end1_reg;
  wire end_carry_3 = end1_3[16];
  wire [15:0] end2_3 = end_carry_3 ? s3_off2_inc_reg[15:0] : s3_off2_reg;
  wire end_carry2_3 = end_carry_3 && s3_off2_inc_reg[16];
  wire [15:0] end3_3 = end_carry2_3 ? s3_off3_inc_reg[15:0] : s3_off3_reg;
  wire end_top_3 = end_carry2_3 && s3_off3_inc_reg[16];

  wire [16:0] iova1_3 = s3_iova0_reg[16] ? s3_iova1_carry_reg : s3_iova1_reg;
  wire [16:0] iova2_3 = iova1_3[16] ? s3_iova2_carry_reg : s3_iova2_reg;
  wire [15:0] iova3_3 = iova2_3[16] ? s3_iova3_carry_reg : s3_iova3_reg;

  wire [16:0] pos1_3 = s3_pos0_reg[16] ? s3_pos1_carry_reg : s3_pos1_reg;
  wire pos_carry_3 = pos1_3[16];
  wire [15:0] pos2_3 = pos_carry_3 ? s3_off2_inc_reg[15:0] : s3_off2_reg;
  wire pos_carry2_3 = pos_carry_3 && s3_off2_inc_reg[16];
  wire [15:0] pos3_3 = pos_carry2_3 ? s3_off3_inc_reg[15:0] : s3_off3_reg;

  // compare the 65-bit end with the length limb by limb
  wire end0_above_3 = s3_end0_reg[15:0] > s3_e_len_reg[15:0];
  wire end1_above_3 = end1_3[15:0] > s3_e_len_reg[31:16];
  wire end1_equal_3 = end1_3[15:0] == s3_e_len_reg[31:16];
  wire end2_above_3 = end2_3 > s3_e_len_reg[47:32];
  wire end2_equal_3 = end2_3 == s3_e_len_reg[47:32];
  wire end3_above_3 = end3_3 > s3_e_len_reg[63:48];
  wire end3_equal_3 = end3_3 == s3_e_len_reg[63:48];
  wire end_lo_above_3 = end1_above_3 || (end1_equal_3 && end0_above_3);
  wire end_hi_above_3 = end_top_3 || end3_above_3 || (end3_equal_3 && end2_above_3);
  wire end_hi_equal_3 = !end_top_3 && end3_equal_3 && end2_equal_3;
  wire end_above_3 = end_hi_above_3 || (end_hi_equal_3 && end_lo_above_3);

  reg s4_valid_reg;
  reg [MCHK_W-1:0] s4_early_reg;
  reg s4_zero_reg;
  reg s4_paged_reg;
  reg s4_shift_bad_reg;
  reg [4:0] s4_shift_reg;
  reg [20:0] s4_mask_reg;
  reg s4_below_reg;
  reg s4_end_above_reg;
  reg [ADDR_W-1:0] s4_iova_reg;
  reg [ADDR_W-1:0] s4_pos_reg;
  reg [ADDR_W-1:0] s4_e_base_reg;
  reg [MR_W-1:0] s4_region_reg;
  reg [`BSR_QPN_W-1:0] s4_qpn_reg;
  reg [7:0] s4_tag_reg;
  reg s4_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_early_reg <= s3_early_reg;
    s4_zero_reg <= s3_zero_reg;
    s4_paged_reg <= s3_paged_reg;
    s4_shift_bad_reg <= s3_shift_bad_reg;
    s4_shift_reg <= s3_shift_reg;
    s4_mask_reg <= s3_mask_reg;
    s4_below_reg <= s3_below_reg;
    s4_end_above_reg <= end_above_3;
    s4_iova_reg <= {iova3_3, iova2_3[15:0], iova1_3[15:0], s3_iova0_reg[15:0]};
    s4_pos_reg <= {pos3_3, pos2_3, pos1_3[15:0], s3_pos0_reg[15:0]};
    s4_e_base_reg <= s3_e_base_reg;
    s4_region_reg <= s3_region_reg;
    s4_qpn_reg <= s3_qpn_reg;
    s4_tag_reg <= s3_tag_reg;
    s4_epoch_reg <= s3_epoch_reg;
  end

  wire unused_carry_ok = &{1'b0, end1_carry_2[0], iova1_carry_2[0], iova2_carry_2[0],
      iova3_carry_2[0], pos1_carry_2[0], 1'b0};

  // stage 4: bounds verdict, page index and page room
  wire bounds_bad_4 = s4_below_reg || s4_end_above_reg;
  wire [51:0] small_index_4 = s4_pos_reg[63:12];
  wire [4:0] extra_shift_4 = s4_shift_reg - MIN_SHIFT;
  wire [51:0] page_index_4 = small_index_4 >> extra_shift_4;
  wire [20:0] page_off_4 = s4_pos_reg[20:0] & s4_mask_reg;
  wire [21:0] page_size_4 = {1'b0, s4_mask_reg} + 22'd1;
  wire [21:0] paged_left_4 = page_size_4 - {1'b0, page_off_4};
  wire [21:0] flat_left_4 = SMALL_PAGE - {10'd0, s4_iova_reg[11:0]};

  reg [MCHK_W-1:0] status_4;

  always @(*) begin
    if (s4_zero_reg) begin
      status_4 = `BSR_MCHK_OK;
    end else if (s4_early_reg != `BSR_MCHK_OK) begin
      status_4 = s4_early_reg;
    end else if (bounds_bad_4) begin
      status_4 = `BSR_MCHK_BOUNDS;
    end else if (s4_shift_bad_reg) begin
      status_4 = `BSR_MCHK_XLATE;
    end else begin
      status_4 = `BSR_MCHK_OK;
    end
  end

  // A zero-length check needs no key, so it never translates and its
  // address fields read zero.
  wire translate_4 = (status_4 == `BSR_MCHK_OK) && !s4_zero_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_status <= status_4;
    out_paged <= translate_4 && s4_paged_reg;
    out_iova <= (translate_4 && !s4_paged_reg) ? s4_iova_reg : {ADDR_W{1'b0}};
    out_page_left <= !translate_4 ? 22'd0 : (s4_paged_reg ? paged_left_4 : flat_left_4);
    out_page_index <= page_index_4;
    out_page_off <= page_off_4;
    out_page_mask <= s4_mask_reg;
    out_list_base <= s4_e_base_reg;
    out_region <= s4_region_reg;
    out_qpn <= s4_qpn_reg;
    out_tag <= s4_tag_reg;
    out_epoch <= s4_epoch_reg;
  end

endmodule
