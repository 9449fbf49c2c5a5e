// Translation cache, VA page to host page

`include "bsr_defs.vh"

module bsr_mpt_xlc (
    input wire clk,
    input wire rst,

    // checked request
    input wire                         in_valid,
    input wire [      `BSR_MCHK_W-1:0] in_status,
    input wire                         in_paged,
    input wire [      `BSR_ADDR_W-1:0] in_iova,
    input wire [ `BSR_PAGE_LEFT_W-1:0] in_page_left,
    input wire [`BSR_PAGE_INDEX_W-1:0] in_page_index,
    input wire [  `BSR_PAGE_OFF_W-1:0] in_page_off,
    input wire [  `BSR_PAGE_OFF_W-1:0] in_page_mask,
    input wire [      `BSR_ADDR_W-1:0] in_list_base,
    input wire [        `BSR_MR_W-1:0] in_region,
    input wire [       `BSR_QPN_W-1:0] in_qpn,
    input wire [   `BSR_MPT_TAG_W-1:0] in_tag,
    input wire                         in_epoch,

    // looked-up request
    output reg                         out_valid,
    output reg [      `BSR_MCHK_W-1:0] out_status,
    output reg                         out_miss,
    output reg [      `BSR_ADDR_W-1:0] out_iova,
    output reg [ `BSR_PAGE_LEFT_W-1:0] out_page_left,
    output reg [      `BSR_ADDR_W-1:0] out_fetch_addr,
    output reg [`BSR_PAGE_INDEX_W-1:0] out_page_index,
    output reg [  `BSR_PAGE_OFF_W-1:0] out_page_off,
    output reg [  `BSR_PAGE_OFF_W-1:0] out_page_mask,
    output reg [   `BSR_XLC_SET_W-1:0] out_set,
    output reg [        `BSR_MR_W-1:0] out_region,
    output reg [       `BSR_QPN_W-1:0] out_qpn,
    output reg [   `BSR_MPT_TAG_W-1:0] out_tag,
    output reg                         out_epoch,

    // new translation
    input wire                         fill_valid,
    input wire [   `BSR_XLC_SET_W-1:0] fill_set,
    input wire [        `BSR_MR_W-1:0] fill_region,
    input wire [`BSR_PAGE_INDEX_W-1:0] fill_page_index,
    input wire [`BSR_PAGE_INDEX_W-1:0] fill_page,

    // drop every translation of one region
    input  wire                 purge_valid,
    input  wire [`BSR_MR_W-1:0] purge_region,
    output wire                 purge_busy
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam MR_W = `BSR_MR_W;
  localparam WAYS = 8;
  localparam WAY_W = 3;
  localparam SETS = `BSR_NUM_XLATE / WAYS;
  localparam SET_W = 6;
  localparam LINES = SETS * WAYS;
  localparam KEY_W = MR_W + 52;
  localparam LINE_W = KEY_W + 52;

  integer i;

  // line state in flops
  reg [LINES-1:0] line_valid_reg;
  reg [WAY_W-1:0] victim_reg[0:SETS-1];

  // purge sweep, one set a cycle
  reg sweep_active_reg;
  reg [SET_W-1:0] sweep_set_reg;
  reg [MR_W-1:0] sweep_region_reg;
  reg sweep_check_reg;
  reg [SET_W-1:0] sweep_check_set_reg;
  wire [MR_W*WAYS-1:0] region_rd_data;
  reg [WAYS-1:0] sweep_drop;

  // lookup read
  wire [SET_W-1:0] set_5 = in_page_index[SET_W-1:0] ^ in_region[SET_W-1:0];
  wire lookup_5 = in_valid && in_paged;
  wire [ADDR_W-1:0] list_step_5 = {9'd0, in_page_index, 3'b000};

  // Form the list address in 16-bit limbs, each upper limb for both carries
  // in. Adding {a, 1} and {b, 1} gives a + b + 1 in the bits above bit 0.
  wire [16:0] list0_5 = {1'b0, in_list_base[15:0]} + {1'b0, list_step_5[15:0]};
  wire [16:0] list1_5 = {1'b0, in_list_base[31:16]} + {1'b0, list_step_5[31:16]};
  wire [17:0] list1_carry_5 = {1'b0, in_list_base[31:16], 1'b1} + {1'b0, list_step_5[31:16], 1'b1};
  wire [16:0] list2_5 = {1'b0, in_list_base[47:32]} + {1'b0, list_step_5[47:32]};
  wire [17:0] list2_carry_5 = {1'b0, in_list_base[47:32], 1'b1} + {1'b0, list_step_5[47:32], 1'b1};
  wire [15:0] list3_5 = in_list_base[63:48] + list_step_5[63:48];
  wire [16:0] list3_carry_5 = {in_list_base[63:48], 1'b1} + {list_step_5[63:48], 1'b1};
  wire unused_carry_ok = &{1'b0, list1_carry_5[0], list2_carry_5[0], list3_carry_5[0], 1'b0};
  wire [LINE_W*WAYS-1:0] way_rd_data;

  // choose the fill victim, an empty way first
  reg [WAY_W-1:0] fill_way;
  reg fill_empty_seen;
  reg [WAYS-1:0] fill_set_valid;

  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      fill_set_valid[i] = line_valid_reg[fill_set*WAYS+i];
    end
    fill_way = victim_reg[fill_set];
    fill_empty_seen = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (!fill_set_valid[i] && !fill_empty_seen) begin
        fill_way = i[WAY_W-1:0];
        fill_empty_seen = 1'b1;
      end
    end
  end

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      bsr_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(LINE_W)
      ) u_way (
          .clk(clk),
          .rst(rst),
          .wr_en(fill_valid && (fill_way == way)),
          .wr_addr(fill_set),
          .wr_data({fill_region, fill_page_index, fill_page}),
          .rd_en(lookup_5),
          .rd_addr(set_5),
          .rd_data(way_rd_data[way*LINE_W+:LINE_W])
      );

      // region copy for the purge sweep, so that it never takes a lookup read
      bsr_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(MR_W)
      ) u_region (
          .clk(clk),
          .rst(rst),
          .wr_en(fill_valid && (fill_way == way)),
          .wr_addr(fill_set),
          .wr_data(fill_region),
          .rd_en(sweep_active_reg),
          .rd_addr(sweep_set_reg),
          .rd_data(region_rd_data[way*MR_W+:MR_W])
      );
    end
  endgenerate

  // walk the sets after a purge request
  assign purge_busy = sweep_active_reg || sweep_check_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_active_reg <= 1'b0;
      sweep_set_reg <= {SET_W{1'b0}};
      sweep_check_reg <= 1'b0;
    end else begin
      sweep_check_reg <= sweep_active_reg;
      if (purge_valid && !sweep_active_reg) begin
        sweep_active_reg <= 1'b1;
        sweep_set_reg <= {SET_W{1'b0}};
      end else if (sweep_active_reg) begin
        sweep_active_reg <= sweep_set_reg != {SET_W{1'b1}};
        sweep_set_reg <= sweep_set_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (purge_valid && !sweep_active_reg) begin
      sweep_region_reg <= purge_region;
    end
    sweep_check_set_reg <= sweep_set_reg;
  end

  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      sweep_drop[i] = sweep_check_reg && (region_rd_data[i*MR_W+:MR_W] == sweep_region_reg);
    end
  end

  // A fill in the cycle that the sweep drops its line wins, because the
  // line then holds the new region.
  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {LINES{1'b0}};
    end else begin
      for (i = 0; i < WAYS; i = i + 1) begin
        if (sweep_drop[i]) begin
          line_valid_reg[sweep_check_set_reg*WAYS+i] <= 1'b0;
        end
      end
      if (fill_valid) begin
        line_valid_reg[{fill_set, fill_way}] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < SETS; i = i + 1) begin
        victim_reg[i] <= {WAY_W{1'b0}};
      end
    end else if (fill_valid && fill_empty_seen == 1'b0) begin
      victim_reg[fill_set] <= victim_reg[fill_set] + 1'b1;
    end
  end

  // stage 6: compare the ways read with the valid bits sampled at the read
  reg s6_valid_reg;
  reg [`BSR_MCHK_W-1:0] s6_status_reg;
  reg s6_paged_reg;
  reg [WAYS-1:0] s6_line_valid_reg;
  reg [ADDR_W-1:0] s6_iova_reg;
  reg [21:0] s6_page_left_reg;
  reg [51:0] s6_page_index_reg;
  reg [20:0] s6_page_off_reg;
  reg [20:0] s6_page_mask_reg;
  reg [16:0] s6_list0_reg;
  reg [16:0] s6_list1_reg;
  reg [16:0] s6_list1_carry_reg;
  reg [16:0] s6_list2_reg;
  reg [16:0] s6_list2_carry_reg;
  reg [15:0] s6_list3_reg;
  reg [15:0] s6_list3_carry_reg;
  reg [SET_W-1:0] s6_set_reg;
  reg [MR_W-1:0] s6_region_reg;
  reg [`BSR_QPN_W-1:0] s6_qpn_reg;
  reg [7:0] s6_tag_reg;
  reg s6_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s6_status_reg <= in_status;
    s6_paged_reg  <= in_paged;
    for (i = 0; i < WAYS; i = i + 1) begin
      s6_line_valid_reg[i] <= line_valid_reg[set_5*WAYS+i];
    end
    s6_iova_reg <= in_iova;
    s6_page_left_reg <= in_page_left;
    s6_page_index_reg <= in_page_index;
    s6_page_off_reg <= in_page_off;
    s6_page_mask_reg <= in_page_mask;
    s6_list0_reg <= list0_5;
    s6_list1_reg <= list1_5;
    s6_list1_carry_reg <= list1_carry_5[17:1];
    s6_list2_reg <= list2_5;
    s6_list2_carry_reg <= list2_carry_5[17:1];
    s6_list3_reg <= list3_5;
    s6_list3_carry_reg <= list3_carry_5[16:1];
    s6_set_reg <= set_5;
    s6_region_reg <= in_region;
    s6_qpn_reg <= in_qpn;
    s6_tag_reg <= in_tag;
    s6_epoch_reg <= in_epoch;
  end

  reg [WAYS-1:0] hit_6;
  reg [51:0] page_6;
  wire [KEY_W-1:0] key_6 = {s6_region_reg, s6_page_index_reg};

  // select the list address limbs by their carries in
  wire [16:0] list1_6 = s6_list0_reg[16] ? s6_list1_carry_reg : s6_list1_reg;
  wire [16:0] list2_6 = list1_6[16] ? s6_list2_carry_reg : s6_list2_reg;
  wire [15:0] list3_6 = list2_6[16] ? s6_list3_carry_reg : s6_list3_reg;

  always @(*) begin
    page_6 = 52'd0;
    for (i = 0; i < WAYS; i = i + 1) begin
      hit_6[i] = s6_line_valid_reg[i] && (way_rd_data[i*LINE_W+52+:KEY_W] == key_6);
      if (hit_6[i]) begin
        page_6 = page_6 | way_rd_data[i*LINE_W+:52];
      end
    end
  end

  // Page addresses are page aligned, so the offset replaces their low bits.
  wire [ADDR_W-1:0] page_mask_6 = {43'd0, s6_page_mask_reg};
  wire [ADDR_W-1:0] page_iova_6 = ({page_6, 12'd0} & ~page_mask_6) | {43'd0, s6_page_off_reg};
  wire miss_6 = s6_paged_reg && !(|hit_6);

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_status <= s6_status_reg;
    out_miss <= miss_6;
    out_iova <= s6_paged_reg ? page_iova_6 : s6_iova_reg;
    out_page_left <= s6_page_left_reg;
    out_fetch_addr <= {list3_6, list2_6[15:0], list1_6[15:0], s6_list0_reg[15:0]};
    out_page_index <= s6_page_index_reg;
    out_page_off <= s6_page_off_reg;
    out_page_mask <= s6_page_mask_reg;
    out_set <= s6_set_reg;
    out_region <= s6_region_reg;
    out_qpn <= s6_qpn_reg;
    out_tag <= s6_tag_reg;
    out_epoch <= s6_epoch_reg;
  end

endmodule
