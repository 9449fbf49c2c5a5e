// Requester transmit slice store

`include "bsr_defs.vh"

module bsr_req_tx_items_slice (
    input wire clk,
    input wire rst,

    // slice fill and writeback
    input  wire                   s_fill_valid,
    output wire                   s_fill_ready,
    input  wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input  wire [ `BSR_CTX_W-1:0] s_fill_data,
    output wire                   fill_do,

    input  wire                   s_wb_valid,
    output wire                   s_wb_ready,
    input  wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [ `BSR_TXS_W-1:0] s_wb_data,

    // read for the execute stage
    input wire                   rd_en,
    input wire [`BSR_SLOT_W-1:0] rd_slot,

    // execute stage
    input  wire                                 x_valid,
    input  wire [              `BSR_SLOT_W-1:0] x_slot,
    input  wire                                 wr_en,
    input  wire [`BSR_TXS_W+`BSR_TXS_GEN_W-1:0] wr_data,
    output wire [`BSR_TXS_W+`BSR_TXS_GEN_W-1:0] word,
    output wire [               `BSR_TXC_W-1:0] cfg
);

  localparam SLICE_W = `BSR_TXS_W;
  localparam GEN_W = `BSR_TXS_GEN_W;
  localparam WORD_W = SLICE_W + GEN_W;
  localparam CFG_W = `BSR_TXC_W;
  localparam SLOT_W = `BSR_SLOT_W;
  localparam NUM_SLOTS = `BSR_NUM_SLOTS;
  localparam PSN_W = `BSR_PSN_W;
  localparam SSN_W = `BSR_SSN_W;
  localparam FILL_LSB = 8 * `BSR_CTX_TX_SLICE;

  localparam PAIR_W = 2 * CFG_W;
  localparam PAIR_DEPTH = NUM_SLOTS / 2;
  localparam PAIR_AW = SLOT_W - 1;

  reg last_valid_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [WORD_W-1:0] last_word_reg;

  reg pair_valid_reg;
  wire fill_done;
  reg cfg_high_reg;

  wire [WORD_W-1:0] rd_data;
  wire wb_read;
  reg [SLICE_W-1:0] wb_image;

  // Hold a fill until the other slot of its configuration word has been read,
  // but never hold a writeback, which may follow a fill that is already done.
  // The port's fill state needs no slot compare, which keeps these terms short.
  wire fill_open = s_fill_valid && !fill_done;
  wire pair_read = fill_open && !pair_valid_reg;
  wire port_idle = !x_valid && (pair_valid_reg || !s_fill_valid || fill_done);

  bsr_slice_port #(
      .SLICE_W(SLICE_W)
  ) u_port (
      .clk(clk),
      .rst(rst),
      .pipe_empty(port_idle),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_do),
      .fill_done(fill_done),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .wb_read(wb_read),
      .ram_rdata(wb_image)
  );

  // In host memory the slice keeps the SSN of the last WQE started and the
  // count of unacknowledged PSNs, so that an all-zero slice is a new QP.
  // Convert to the next SSN and the oldest unacknowledged PSN on fill.
  wire [SSN_W-1:0] fill_ssn_next = s_fill_data[FILL_LSB+`BSR_TXS_SSN+:SSN_W] + 1'b1;
  wire [PSN_W-1:0] fill_una = s_fill_data[FILL_LSB+`BSR_TXS_PSN+:PSN_W] -
      s_fill_data[FILL_LSB+`BSR_TXS_UNA+:PSN_W];

  // convert back on writeback
  always @(*) begin
    wb_image = rd_data[SLICE_W-1:0];
    wb_image[`BSR_TXS_SSN+:SSN_W] = rd_data[`BSR_TXS_SSN+:SSN_W] - 1'b1;
    wb_image[`BSR_TXS_UNA+:PSN_W] = rd_data[`BSR_TXS_PSN+:PSN_W] - rd_data[`BSR_TXS_UNA+:PSN_W];
  end

  // fill images of the slice and the configuration copy
  reg [WORD_W-1:0] fill_word;
  reg [ CFG_W-1:0] fill_cfg;

  always @(*) begin
    fill_word = {{GEN_W{1'b0}}, s_fill_data[`BSR_CB_TX_SLICE]};
    fill_word[`BSR_TXS_SSN+:SSN_W] = fill_ssn_next;
    fill_word[`BSR_TXS_UNA+:PSN_W] = fill_una;
    fill_word[`BSR_TXS_RESEND] = 1'b0;
    fill_cfg = {CFG_W{1'b0}};
    fill_cfg[`BSR_TXC_PMTU+:`BSR_TXS_PMTU_W] = s_fill_data[`BSR_CB_PMTU];
    fill_cfg[`BSR_TXC_PD+:`BSR_PD_W] = s_fill_data[`BSR_CB_PD];
    fill_cfg[`BSR_TXC_SQ_BASE+:`BSR_ADDR_W] = s_fill_data[`BSR_CB_SQ_BASE];
    fill_cfg[`BSR_TXC_SQ_LOG+:`BSR_TXS_SQ_LOG_W] = s_fill_data[`BSR_CB_SQ_LOG];
    fill_cfg[`BSR_TXC_WEIGHT+:`BSR_TXS_WEIGHT_W] = s_fill_data[`BSR_CB_WEIGHT];
    fill_cfg[`BSR_TXC_MAX_ORD+:`BSR_TXS_ORD_W] = s_fill_data[`BSR_CB_MAX_ORD];
    fill_cfg[`BSR_TXC_SEND_CQN+:`BSR_CQN_W] = s_fill_data[`BSR_CB_SEND_CQN];
  end

  // slice and configuration RAMs
  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(WORD_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(fill_do || wr_en),
      .wr_addr(fill_do ? s_fill_slot : x_slot),
      .wr_data(fill_do ? fill_word : wr_data),
      .rd_en(rd_en || wb_read),
      .rd_addr(wb_read ? s_wb_slot : rd_slot),
      .rd_data(rd_data)
  );

  // Two slots share a configuration word, so that the copy fits the large
  // single-port macros. The port has no write mask, so a fill first reads the
  // word and then writes it back with its own half replaced. Item reads stop
  // while a fill waits, so neither access meets a read.
  wire [PAIR_AW-1:0] pair_addr = fill_open ? s_fill_slot[SLOT_W-1:1] : rd_slot[SLOT_W-1:1];
  wire [PAIR_W-1:0] pair_rd_data;
  wire [PAIR_W-1:0] pair_wr_data = s_fill_slot[0] ? {fill_cfg, pair_rd_data[CFG_W-1:0]} :
      {pair_rd_data[PAIR_W-1:CFG_W], fill_cfg};

  bsr_ram_sp #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(PAIR_W)
  ) u_cfg_ram (
      .clk(clk),
      .rst(rst),
      .en(fill_do || pair_read || rd_en),
      .wr_en(fill_do),
      .addr(pair_addr),
      .wr_data(pair_wr_data),
      .rd_data(pair_rd_data)
  );

  assign cfg = cfg_high_reg ? pair_rd_data[PAIR_W-1:CFG_W] : pair_rd_data[CFG_W-1:0];

  always @(posedge clk) begin
    if (rd_en) begin
      cfg_high_reg <= rd_slot[0];
    end
  end

  // track the partner read
  always @(posedge clk) begin
    if (rst) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= fill_open && !fill_do && (pair_valid_reg || pair_read);
    end
  end

  // merge the write of the item just ahead, which the read missed
  assign word = (last_valid_reg && last_slot_reg == x_slot) ? last_word_reg : rd_data;

  always @(posedge clk) begin
    if (wr_en) begin
      last_slot_reg <= x_slot;
      last_word_reg <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= wr_en;
    end
  end

  wire unused_ok = &{1'b0, s_fill_data, 1'b0};

endmodule
