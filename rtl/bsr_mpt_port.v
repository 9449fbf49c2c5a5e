// One memory check port

`include "bsr_defs.vh"

module bsr_mpt_port #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input wire clk,
    input wire rst,

    // requests
    input  wire                      s_mchk_valid,
    output wire                      s_mchk_ready,
    input  wire [    `BSR_KEY_W-1:0] s_mchk_key,
    input  wire [     `BSR_PD_W-1:0] s_mchk_pd,
    input  wire [    `BSR_ACC_W-1:0] s_mchk_access,
    input  wire [   `BSR_ADDR_W-1:0] s_mchk_va,
    input  wire [    `BSR_LEN_W-1:0] s_mchk_len,
    input  wire [    `BSR_QPN_W-1:0] s_mchk_qpn,
    input  wire [`BSR_MPT_TAG_W-1:0] s_mchk_tag,

    // results
    output wire                        m_mres_valid,
    input  wire                        m_mres_ready,
    output wire [     `BSR_MCHK_W-1:0] m_mres_status,
    output wire [     `BSR_ADDR_W-1:0] m_mres_iova,
    output wire [`BSR_PAGE_LEFT_W-1:0] m_mres_page_left,
    output wire [      `BSR_QPN_W-1:0] m_mres_qpn,
    output wire [  `BSR_MPT_TAG_W-1:0] m_mres_tag,

    // key table read, data one cycle after the accept
    output wire                      table_rd,
    output wire [     `BSR_MR_W-1:0] table_rd_index,
    input  wire [`BSR_TW_DATA_W-1:0] table_rd_data,

    // control from the table owner
    input  wire                       hold,
    input  wire                       epoch,
    output wire [`BSR_MPT_EPOCHS-1:0] epoch_empty,
    input  wire                       purge_valid,
    input  wire [      `BSR_MR_W-1:0] purge_region,
    output wire                       purge_busy,

    // page-list reads
    output wire                   m_fetch_valid,
    input  wire                   m_fetch_ready,
    output wire [`BSR_ADDR_W-1:0] m_fetch_addr,
    output wire [     SLOT_W-1:0] m_fetch_slot,
    input  wire                   s_data_valid,
    input  wire [`BSR_DATA_W-1:0] s_data,
    input  wire [     SLOT_W-1:0] s_data_slot,
    input  wire                   s_data_err
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam MR_W = `BSR_MR_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam MCHK_W = `BSR_MCHK_W;
  localparam COUNT_W = SLOT_W + 1;
  localparam [COUNT_W-1:0] CAPACITY = SLOTS;

  // accept while every request in flight has a slot waiting for it
  reg [COUNT_W-1:0] count_reg[0:1];
  wire [COUNT_W-1:0] in_flight = count_reg[0] + count_reg[1];
  wire accept = s_mchk_valid && s_mchk_ready;
  wire result_taken = m_mres_valid && m_mres_ready;
  wire result_epoch;

  assign s_mchk_ready = !rst && !hold && (in_flight < CAPACITY);
  assign table_rd = accept;
  assign table_rd_index = s_mchk_key[8+:MR_W];

  // count requests in flight by epoch
  always @(posedge clk) begin
    if (rst) begin
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
    end else begin
      if (accept && !(result_taken && (result_epoch == epoch))) begin
        count_reg[epoch] <= count_reg[epoch] + 1'b1;
      end
      if (result_taken && !(accept && (result_epoch == epoch))) begin
        count_reg[result_epoch] <= count_reg[result_epoch] - 1'b1;
      end
    end
  end

  assign epoch_empty = {count_reg[1] == {COUNT_W{1'b0}}, count_reg[0] == {COUNT_W{1'b0}}};

  // register the request while the table is read
  reg s1_valid_reg;
  reg [`BSR_KEY_W-1:0] s1_key_reg;
  reg [`BSR_PD_W-1:0] s1_pd_reg;
  reg [`BSR_ACC_W-1:0] s1_access_reg;
  reg [ADDR_W-1:0] s1_va_reg;
  reg [`BSR_LEN_W-1:0] s1_len_reg;
  reg [QPN_W-1:0] s1_qpn_reg;
  reg [7:0] s1_tag_reg;
  reg s1_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      s1_key_reg <= s_mchk_key;
      s1_pd_reg <= s_mchk_pd;
      s1_access_reg <= s_mchk_access;
      s1_va_reg <= s_mchk_va;
      s1_len_reg <= s_mchk_len;
      s1_qpn_reg <= s_mchk_qpn;
      s1_tag_reg <= s_mchk_tag;
      s1_epoch_reg <= epoch;
    end
  end

  // check
  wire ck_valid;
  wire [MCHK_W-1:0] ck_status;
  wire ck_paged;
  wire [ADDR_W-1:0] ck_iova;
  wire [21:0] ck_page_left;
  wire [51:0] ck_page_index;
  wire [20:0] ck_page_off;
  wire [20:0] ck_page_mask;
  wire [ADDR_W-1:0] ck_list_base;
  wire [MR_W-1:0] ck_region;
  wire [QPN_W-1:0] ck_qpn;
  wire [7:0] ck_tag;
  wire ck_epoch;

  bsr_mpt_check u_check (
      .clk(clk),
      .rst(rst),
      .in_valid(s1_valid_reg),
      .in_key(s1_key_reg),
      .in_pd(s1_pd_reg),
      .in_access(s1_access_reg),
      .in_va(s1_va_reg),
      .in_len(s1_len_reg),
      .in_qpn(s1_qpn_reg),
      .in_tag(s1_tag_reg),
      .in_epoch(s1_epoch_reg),
      .in_entry(table_rd_data),
      .out_valid(ck_valid),
      .out_status(ck_status),
      .out_paged(ck_paged),
      .out_iova(ck_iova),
      .out_page_left(ck_page_left),
      .out_page_index(ck_page_index),
      .out_page_off(ck_page_off),
      .out_page_mask(ck_page_mask),
      .out_list_base(ck_list_base),
      .out_region(ck_region),
      .out_qpn(ck_qpn),
      .out_tag(ck_tag),
      .out_epoch(ck_epoch)
  );

  // translation cache
  wire lk_valid;
  wire [MCHK_W-1:0] lk_status;
  wire lk_miss;
  wire [ADDR_W-1:0] lk_iova;
  wire [21:0] lk_page_left;
  wire [ADDR_W-1:0] lk_fetch_addr;
  wire [51:0] lk_page_index;
  wire [20:0] lk_page_off;
  wire [20:0] lk_page_mask;
  wire [5:0] lk_set;
  wire [MR_W-1:0] lk_region;
  wire [QPN_W-1:0] lk_qpn;
  wire [7:0] lk_tag;
  wire lk_epoch;
  wire fill_valid;
  wire [5:0] fill_set;
  wire [MR_W-1:0] fill_region;
  wire [51:0] fill_page_index;
  wire [51:0] fill_page;

  bsr_mpt_xlc u_xlc (
      .clk(clk),
      .rst(rst),
      .in_valid(ck_valid),
      .in_status(ck_status),
      .in_paged(ck_paged),
      .in_iova(ck_iova),
      .in_page_left(ck_page_left),
      .in_page_index(ck_page_index),
      .in_page_off(ck_page_off),
      .in_page_mask(ck_page_mask),
      .in_list_base(ck_list_base),
      .in_region(ck_region),
      .in_qpn(ck_qpn),
      .in_tag(ck_tag),
      .in_epoch(ck_epoch),
      .out_valid(lk_valid),
      .out_status(lk_status),
      .out_miss(lk_miss),
      .out_iova(lk_iova),
      .out_page_left(lk_page_left),
      .out_fetch_addr(lk_fetch_addr),
      .out_page_index(lk_page_index),
      .out_page_off(lk_page_off),
      .out_page_mask(lk_page_mask),
      .out_set(lk_set),
      .out_region(lk_region),
      .out_qpn(lk_qpn),
      .out_tag(lk_tag),
      .out_epoch(lk_epoch),
      .fill_valid(fill_valid),
      .fill_set(fill_set),
      .fill_region(fill_region),
      .fill_page_index(fill_page_index),
      .fill_page(fill_page),
      .purge_valid(purge_valid),
      .purge_region(purge_region),
      .purge_busy(purge_busy)
  );

  // results in order per QPN
  bsr_mpt_pool #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_pool (
      .clk(clk),
      .rst(rst),
      .in_valid(lk_valid),
      .in_status(lk_status),
      .in_miss(lk_miss),
      .in_iova(lk_iova),
      .in_page_left(lk_page_left),
      .in_fetch_addr(lk_fetch_addr),
      .in_page_index(lk_page_index),
      .in_page_off(lk_page_off),
      .in_page_mask(lk_page_mask),
      .in_set(lk_set),
      .in_region(lk_region),
      .in_qpn(lk_qpn),
      .in_tag(lk_tag),
      .in_epoch(lk_epoch),
      .m_fetch_valid(m_fetch_valid),
      .m_fetch_ready(m_fetch_ready),
      .m_fetch_addr(m_fetch_addr),
      .m_fetch_slot(m_fetch_slot),
      .s_data_valid(s_data_valid),
      .s_data(s_data),
      .s_data_slot(s_data_slot),
      .s_data_err(s_data_err),
      .fill_valid(fill_valid),
      .fill_set(fill_set),
      .fill_region(fill_region),
      .fill_page_index(fill_page_index),
      .fill_page(fill_page),
      .m_mres_valid(m_mres_valid),
      .m_mres_ready(m_mres_ready),
      .m_mres_status(m_mres_status),
      .m_mres_iova(m_mres_iova),
      .m_mres_page_left(m_mres_page_left),
      .m_mres_qpn(m_mres_qpn),
      .m_mres_tag(m_mres_tag),
      .m_mres_epoch(result_epoch)
  );

endmodule
