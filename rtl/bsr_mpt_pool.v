// Check results waiting for their turn or their page-list read

`include "bsr_defs.vh"

module bsr_mpt_pool #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input wire clk,
    input wire rst,

    // looked-up request
    input wire                         in_valid,
    input wire [      `BSR_MCHK_W-1:0] in_status,
    input wire                         in_miss,
    input wire [      `BSR_ADDR_W-1:0] in_iova,
    input wire [ `BSR_PAGE_LEFT_W-1:0] in_page_left,
    input wire [      `BSR_ADDR_W-1:0] in_fetch_addr,
    input wire [`BSR_PAGE_INDEX_W-1:0] in_page_index,
    input wire [  `BSR_PAGE_OFF_W-1:0] in_page_off,
    input wire [  `BSR_PAGE_OFF_W-1:0] in_page_mask,
    input wire [   `BSR_XLC_SET_W-1:0] in_set,
    input wire [        `BSR_MR_W-1:0] in_region,
    input wire [       `BSR_QPN_W-1:0] in_qpn,
    input wire [   `BSR_MPT_TAG_W-1:0] in_tag,
    input wire                         in_epoch,

    // page-list reads
    output wire                   m_fetch_valid,
    input  wire                   m_fetch_ready,
    output wire [`BSR_ADDR_W-1:0] m_fetch_addr,
    output wire [     SLOT_W-1:0] m_fetch_slot,

    input wire                   s_data_valid,
    input wire [`BSR_DATA_W-1:0] s_data,
    input wire [     SLOT_W-1:0] s_data_slot,
    input wire                   s_data_err,

    // new translation
    output reg                         fill_valid,
    output reg [   `BSR_XLC_SET_W-1:0] fill_set,
    output reg [        `BSR_MR_W-1:0] fill_region,
    output reg [`BSR_PAGE_INDEX_W-1:0] fill_page_index,
    output reg [`BSR_PAGE_INDEX_W-1:0] fill_page,

    // results
    output wire                        m_mres_valid,
    input  wire                        m_mres_ready,
    output wire [     `BSR_MCHK_W-1:0] m_mres_status,
    output wire [     `BSR_ADDR_W-1:0] m_mres_iova,
    output wire [`BSR_PAGE_LEFT_W-1:0] m_mres_page_left,
    output wire [      `BSR_QPN_W-1:0] m_mres_qpn,
    output wire [  `BSR_MPT_TAG_W-1:0] m_mres_tag,
    output wire                        m_mres_epoch
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam MR_W = `BSR_MR_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam MCHK_W = `BSR_MCHK_W;
  localparam WORD_W = `BSR_BEAT_LOG2 - 3;
  localparam AHEAD_W = SLOT_W + 1;

  integer i;

  // slot state
  reg [SLOTS-1:0] used_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] issued_reg;
  reg [AHEAD_W-1:0] ahead_reg[0:SLOTS-1];
  reg [QPN_W-1:0] qpn_reg[0:SLOTS-1];
  reg [7:0] tag_reg[0:SLOTS-1];
  reg [SLOTS-1:0] epoch_reg;
  reg [MCHK_W-1:0] status_reg[0:SLOTS-1];
  reg [ADDR_W-1:0] iova_reg[0:SLOTS-1];
  reg [21:0] page_left_reg[0:SLOTS-1];
  reg [ADDR_W-1:0] fetch_addr_reg[0:SLOTS-1];
  reg [51:0] page_index_reg[0:SLOTS-1];
  reg [20:0] page_off_reg[0:SLOTS-1];
  reg [20:0] page_mask_reg[0:SLOTS-1];
  reg [5:0] set_reg[0:SLOTS-1];
  reg [MR_W-1:0] region_reg[0:SLOTS-1];

  // result register
  reg out_valid_reg;
  reg [MCHK_W-1:0] out_status_reg;
  reg [ADDR_W-1:0] out_iova_reg;
  reg [21:0] out_page_left_reg;
  reg [QPN_W-1:0] out_qpn_reg;
  reg [7:0] out_tag_reg;
  reg out_epoch_reg;

  // pick a slot to leave, oldest of its QPN and with its result
  wire [SLOTS-1:0] leave_grant;
  reg [SLOTS-1:0] eligible;
  wire out_free = !out_valid_reg || m_mres_ready;
  wire leave = out_free && (|eligible);

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      eligible[i] = used_reg[i] && ready_reg[i] && (ahead_reg[i] == {AHEAD_W{1'b0}});
    end
  end

  bsr_arb_rr #(
      .N(SLOTS)
  ) u_leave_arb (
      .clk(clk),
      .rst(rst),
      .req(eligible),
      .accept(leave),
      .grant(leave_grant)
  );

  reg [SLOT_W-1:0] leave_slot;

  always @(*) begin
    leave_slot = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (leave_grant[i]) begin
        leave_slot = i[SLOT_W-1:0];
      end
    end
  end

  // find a free slot and the entries of the same QPN ahead of the new one
  reg [SLOT_W-1:0] free_slot;
  reg free_seen;
  reg [SLOTS-1:0] same_qpn_in;
  reg [SLOTS-1:0] same_qpn_leave;
  reg [AHEAD_W-1:0] ahead_in;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    free_seen = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (!used_reg[i] && !free_seen) begin
        free_slot = i[SLOT_W-1:0];
        free_seen = 1'b1;
      end
    end
  end

  always @(*) begin
    ahead_in = {AHEAD_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      same_qpn_in[i] = used_reg[i] && (qpn_reg[i] == in_qpn) && !(leave && leave_grant[i]);
      same_qpn_leave[i] = used_reg[i] && (qpn_reg[i] == qpn_reg[leave_slot]);
      ahead_in = ahead_in + {{(AHEAD_W - 1) {1'b0}}, same_qpn_in[i]};
    end
  end

  // pick the next page-list read
  reg fetch_valid_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [ADDR_W-1:0] fetch_addr_out_reg;
  reg [SLOT_W-1:0] fetch_pick;
  reg fetch_seen;
  wire fetch_load = (!fetch_valid_reg || m_fetch_ready) && fetch_seen;

  always @(*) begin
    fetch_pick = {SLOT_W{1'b0}};
    fetch_seen = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (used_reg[i] && !ready_reg[i] && !issued_reg[i] && !fetch_seen) begin
        fetch_pick = i[SLOT_W-1:0];
        fetch_seen = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
    end else if (!fetch_valid_reg || m_fetch_ready) begin
      fetch_valid_reg <= fetch_seen;
    end
  end

  always @(posedge clk) begin
    if (fetch_load) begin
      fetch_slot_reg <= fetch_pick;
      fetch_addr_out_reg <= fetch_addr_reg[fetch_pick];
    end
  end

  assign m_fetch_valid = fetch_valid_reg;
  assign m_fetch_addr  = fetch_addr_out_reg;
  assign m_fetch_slot  = fetch_slot_reg;

  // take the page address out of the returned beat
  wire [WORD_W-1:0] word_sel = fetch_addr_reg[s_data_slot][`BSR_BEAT_LOG2-1:3];
  reg ret_valid_reg;
  reg [SLOT_W-1:0] ret_slot_reg;
  reg ret_err_reg;
  reg [63:0] ret_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      ret_valid_reg <= 1'b0;
    end else begin
      ret_valid_reg <= s_data_valid;
    end
  end

  always @(posedge clk) begin
    ret_slot_reg <= s_data_slot;
    ret_err_reg  <= s_data_err;
    ret_word_reg <= s_data[word_sel*64+:64];
  end

  wire [ADDR_W-1:0] ret_mask = {43'd0, page_mask_reg[ret_slot_reg]};
  wire [ADDR_W-1:0] ret_iova = ({ret_word_reg[63:12], 12'd0} & ~ret_mask) |
      {43'd0, page_off_reg[ret_slot_reg]};

  wire unused_ok = &{1'b0, ret_word_reg[11:0], 1'b0};

  // fill the translation cache from a good page-list read
  always @(posedge clk) begin
    if (rst) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= ret_valid_reg && !ret_err_reg;
    end
  end

  always @(posedge clk) begin
    fill_set <= set_reg[ret_slot_reg];
    fill_region <= region_reg[ret_slot_reg];
    fill_page_index <= page_index_reg[ret_slot_reg];
    fill_page <= ret_word_reg[63:12];
  end

  // slot control
  always @(posedge clk) begin
    if (rst) begin
      used_reg   <= {SLOTS{1'b0}};
      ready_reg  <= {SLOTS{1'b0}};
      issued_reg <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        ahead_reg[i] <= {AHEAD_W{1'b0}};
      end
    end else begin
      if (leave) begin
        used_reg[leave_slot] <= 1'b0;
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (same_qpn_leave[i] && !leave_grant[i]) begin
            ahead_reg[i] <= ahead_reg[i] - 1'b1;
          end
        end
      end
      if (fetch_load) begin
        issued_reg[fetch_pick] <= 1'b1;
      end
      if (ret_valid_reg) begin
        ready_reg[ret_slot_reg] <= 1'b1;
      end
      if (in_valid) begin
        used_reg[free_slot]   <= 1'b1;
        ready_reg[free_slot]  <= !in_miss;
        issued_reg[free_slot] <= 1'b0;
        ahead_reg[free_slot]  <= ahead_in;
      end
    end
  end

  // slot contents
  always @(posedge clk) begin
    if (ret_valid_reg) begin
      status_reg[ret_slot_reg] <= ret_err_reg ? `BSR_MCHK_XLATE : status_reg[ret_slot_reg];
      iova_reg[ret_slot_reg]   <= ret_err_reg ? {ADDR_W{1'b0}} : ret_iova;
      if (ret_err_reg) begin
        page_left_reg[ret_slot_reg] <= 22'd0;
      end
    end
    if (in_valid) begin
      qpn_reg[free_slot] <= in_qpn;
      tag_reg[free_slot] <= in_tag;
      epoch_reg[free_slot] <= in_epoch;
      status_reg[free_slot] <= in_status;
      iova_reg[free_slot] <= in_iova;
      page_left_reg[free_slot] <= in_page_left;
      fetch_addr_reg[free_slot] <= in_fetch_addr;
      page_index_reg[free_slot] <= in_page_index;
      page_off_reg[free_slot] <= in_page_off;
      page_mask_reg[free_slot] <= in_page_mask;
      set_reg[free_slot] <= in_set;
      region_reg[free_slot] <= in_region;
    end
  end

  // result register
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= leave;
    end
  end

  always @(posedge clk) begin
    if (leave) begin
      out_status_reg <= status_reg[leave_slot];
      out_iova_reg <= iova_reg[leave_slot];
      out_page_left_reg <= page_left_reg[leave_slot];
      out_qpn_reg <= qpn_reg[leave_slot];
      out_tag_reg <= tag_reg[leave_slot];
      out_epoch_reg <= epoch_reg[leave_slot];
    end
  end

  assign m_mres_valid = out_valid_reg && !rst;
  assign m_mres_status = out_status_reg;
  assign m_mres_iova = out_iova_reg;
  assign m_mres_page_left = out_page_left_reg;
  assign m_mres_qpn = out_qpn_reg;
  assign m_mres_tag = out_tag_reg;
  assign m_mres_epoch = out_epoch_reg;

endmodule
