// Timer expiry delivery

`include "bsr_defs.vh"

module bsr_timer_deliver #(
    parameter ROWS  = 256,
    parameter ROW_W = 8
) (
    input wire clk,
    input wire rst,

    input wire bitmap_free,
    input wire bitmap_write,
    input wire [ROW_W-1:0] bitmap_row,
    input wire [255:0] bitmap_data,

    output wire [31:0] take_valid,
    input wire [31:0] take_room,
    output wire [ROW_W-1:0] take_row,
    output wire [255:0] take_mask,

    input wire [255:0] result_mask,
    input wire [32*ROW_W-1:0] result_row,
    input wire [511:0] result_kind,
    input wire [2047:0] result_gen,
    output wire [31:0] pick_valid,
    output wire [2:0] pick_lane,

    input wire s_wait_free,
    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data
);

  localparam BANKS = 32;
  localparam LANES = 8;
  localparam ITEM_W = `BSR_QPN_W + 2 + 8;
  localparam QPN_HIGH_W = `BSR_QPN_W - 8;

  integer b;
  integer l;

  // bitmap summary and row scanner
  reg [ROWS-1:0] summary_reg;
  reg [ROWS-1:0] summary_next;
  reg [ROW_W-1:0] pointer_reg;
  reg [ROW_W-1:0] pointer_next;
  reg [ROWS-1:0] fetched_now;
  reg next_valid_reg;
  reg [ROW_W-1:0] next_row_reg;
  reg next_found;
  reg [ROW_W-1:0] next_row;
  reg [ROWS-1:0] above_pointer;
  reg [ROWS-1:0] candidates;
  reg word_valid_reg;
  reg [ROW_W-1:0] word_row_reg;
  reg [BANKS-1:0] word_banks;
  reg [255:0] word_mask;
  reg [255:0] word_left;
  reg [BANKS-1:0] taken_banks;

  // expiry picker
  reg [4:0] pick_bank;
  reg [7:0] bank_mask;
  reg [ROW_W-1:0] bank_row;
  reg [15:0] bank_kind;
  reg [63:0] bank_gen;
  reg [2:0] lane_index;
  reg [BANKS-1:0] bank_request;

  // output register
  reg out_valid_reg;
  reg out_valid_next;
  reg [ITEM_W-1:0] out_item_reg;
  reg [ITEM_W-1:0] out_item_next;

  wire [255:0] word_data;
  wire [BANKS-1:0] grant;
  wire item_s_ready;
  wire item_m_valid;
  wire [ITEM_W-1:0] item_m_data;
  wire fetch = next_valid_reg && bitmap_free;
  wire write_back = word_valid_reg && (taken_banks != {BANKS{1'b0}});
  wire pick = (grant != {BANKS{1'b0}}) && item_s_ready;
  wire out_load = item_m_valid && s_wait_free && (!out_valid_reg || m_local_ready);
  wire [`BSR_QPN_W-1:0] pick_qpn;
  reg [`BSR_LI_BODY_W-1:0] out_body;
  reg [`BSR_LI_W-1:0] out_data;

  // expired bitmap, one word per row
  bsr_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(256)
  ) u_bitmap (
      .clk(clk),
      .rst(rst),
      .wr_en(bitmap_write || write_back),
      .wr_addr(bitmap_write ? bitmap_row : word_row_reg),
      .wr_data(bitmap_write ? bitmap_data : word_left),
      .rd_en(fetch),
      .rd_addr(next_row_reg),
      .rd_data(word_data)
  );

  // track rows that hold expiries
  // A scan write always wins over the clear of a fetch in the same cycle,
  // because the fetch then reads the old word.
  always @(*) begin
    summary_next = summary_reg;
    if (fetch) begin
      summary_next[next_row_reg] = 1'b0;
    end
    if (word_valid_reg) begin
      summary_next[word_row_reg] = word_left != 256'd0;
    end
    if (bitmap_write) begin
      summary_next[bitmap_row] = bitmap_data != 256'd0;
    end
  end

  // pick the next row after the one being fetched
  always @(*) begin
    pointer_next = pointer_reg;
    fetched_now  = {ROWS{1'b0}};
    if (fetch) begin
      pointer_next = next_row_reg + 1'b1;
      fetched_now[next_row_reg] = 1'b1;
    end

    for (b = 0; b < ROWS; b = b + 1) begin
      above_pointer[b] = b >= pointer_next;
    end
    candidates = summary_reg & ~fetched_now & above_pointer;
    if (candidates == {ROWS{1'b0}}) begin
      candidates = summary_reg & ~fetched_now;
    end

    next_found = 1'b0;
    next_row   = {ROW_W{1'b0}};
    for (b = ROWS - 1; b >= 0; b = b - 1) begin
      if (candidates[b]) begin
        next_found = 1'b1;
        next_row   = b[ROW_W-1:0];
      end
    end
  end

  // offer one take per bank
  // The word goes back to the bitmap without the takes that were accepted,
  // so a bank with a full take queue is offered its part again later.
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        word_mask[b*LANES+l] = word_data[l*BANKS+b];
      end
      word_banks[b]  = word_mask[b*LANES+:LANES] != 8'd0;
      taken_banks[b] = word_valid_reg && word_banks[b] && take_room[b];
    end

    for (b = 0; b < BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        word_left[l*BANKS+b] = word_data[l*BANKS+b] && !taken_banks[b];
      end
    end
  end

  assign take_valid = word_valid_reg ? word_banks : {BANKS{1'b0}};
  assign take_row   = word_row_reg;
  assign take_mask  = word_mask;

  always @(posedge clk) begin
    if (rst) begin
      summary_reg <= {ROWS{1'b0}};
      pointer_reg <= {ROW_W{1'b0}};
      next_valid_reg <= 1'b0;
      word_valid_reg <= 1'b0;
    end else begin
      summary_reg <= summary_next;
      pointer_reg <= pointer_next;
      next_valid_reg <= next_found;
      word_valid_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    next_row_reg <= next_row;
    if (fetch) begin
      word_row_reg <= next_row_reg;
    end
  end

  // choose a bank with expiries, then its lowest lane
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_request[b] = result_mask[b*LANES+:LANES] != 8'd0;
    end

    pick_bank = 5'd0;
    bank_mask = 8'd0;
    bank_row  = {ROW_W{1'b0}};
    bank_kind = 16'd0;
    bank_gen  = 64'd0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (grant[b]) begin
        pick_bank = b[4:0];
        bank_mask = bank_mask | result_mask[b*LANES+:LANES];
        bank_row  = bank_row | result_row[b*ROW_W+:ROW_W];
        bank_kind = bank_kind | result_kind[b*16+:16];
        bank_gen  = bank_gen | result_gen[b*64+:64];
      end
    end

    lane_index = 3'd0;
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      if (bank_mask[l]) begin
        lane_index = l[2:0];
      end
    end
  end

  bsr_arb_rr #(
      .N(BANKS)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(bank_request),
      .accept(item_s_ready),
      .grant(grant)
  );

  assign pick_valid = pick ? grant : {BANKS{1'b0}};
  assign pick_lane  = lane_index;

  generate
    if (ROW_W < QPN_HIGH_W) begin : g_short_row
      assign pick_qpn = {{(QPN_HIGH_W - ROW_W) {1'b0}}, bank_row, lane_index, pick_bank};
    end else begin : g_full_row
      assign pick_qpn = {bank_row[QPN_HIGH_W-1:0], lane_index, pick_bank};
    end
  endgenerate

  bsr_skid #(
      .WIDTH(ITEM_W)
  ) u_items (
      .clk(clk),
      .rst(rst),
      .s_valid(pick),
      .s_ready(item_s_ready),
      .s_data({bank_gen[lane_index*8+:8], bank_kind[lane_index*2+:2], pick_qpn}),
      .m_valid(item_m_valid),
      .m_ready(out_load),
      .m_data(item_m_data)
  );

  // present an item only while the cache has a free wait entry
  always @(*) begin
    out_valid_next = out_valid_reg;
    out_item_next  = out_item_reg;
    if (out_valid_reg && m_local_ready) begin
      out_valid_next = 1'b0;
    end
    if (out_load) begin
      out_valid_next = 1'b1;
      out_item_next  = item_m_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_item_reg <= out_item_next;
  end

  // pack the local item
  always @(*) begin
    out_body = {`BSR_LI_BODY_W{1'b0}};
    out_body[`BSR_LB_TIMER_KIND] = out_item_reg[`BSR_QPN_W+:2];
    out_body[`BSR_LB_TIMER_GEN] = out_item_reg[`BSR_QPN_W+2+:8];
    out_data = {`BSR_LI_W{1'b0}};
    out_data[`BSR_LI_KIND] = `BSR_LK_TIMER;
    out_data[`BSR_LI_QPN] = out_item_reg[`BSR_QPN_W-1:0];
    out_data[`BSR_LI_BODY] = out_body;
  end

  assign m_local_valid = out_valid_reg;
  assign m_local_data  = out_data;

endmodule
