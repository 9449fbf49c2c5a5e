// Host read channel

`include "bsr_defs.vh"

module bsr_dma_rd #(
    parameter DATA_W = `BSR_DATA_W,
    parameter NRD = 9,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    input wire [NRD-1:0] s_rd_req_valid,
    output wire [NRD-1:0] s_rd_req_ready,
    input wire [NRD*`BSR_ADDR_W-1:0] s_rd_req_addr,
    input wire [NRD*`BSR_PKTLEN_W-1:0] s_rd_req_len,
    input wire [NRD*TAG_W-1:0] s_rd_req_tag,

    output wire [NRD-1:0] m_rd_valid,
    output wire [DATA_W-1:0] m_rd_data,
    output wire [TAG_W-1:0] m_rd_tag,
    output wire m_rd_last,
    output wire m_rd_err,

    output wire [`BSR_AXI_ID_W-1:0] m_axi_arid,
    output wire [`BSR_ADDR_W-1:0] m_axi_araddr,
    output wire [`BSR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [`BSR_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`BSR_AXI_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arvalid,
    input wire m_axi_arready,

    input wire [`BSR_AXI_ID_W-1:0] m_axi_rid,
    input wire [DATA_W-1:0] m_axi_rdata,
    input wire [`BSR_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

  localparam KEEP_W = DATA_W >> 3;
  localparam BEAT_LOG2 = $clog2(KEEP_W);
  localparam ADDR_W = `BSR_ADDR_W;
  localparam LEN_W = `BSR_PKTLEN_W;
  localparam SPAN_W = 16;
  localparam ID_W = 8;
  localparam NUM_ID = 1 << ID_W;
  localparam CLIENT_W = (NRD > 1) ? $clog2(NRD) : 1;
  localparam ENTRY_W = CLIENT_W + TAG_W;
  localparam AR_W = ID_W + ADDR_W + 8;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = BEAT_LOG2[2:0];

  integer i;

  // ID pool: fresh IDs first after reset, then recycled ones
  reg [ID_W:0] fresh_reg;
  reg [ID_W:0] fresh_next;
  wire fresh_left = !fresh_reg[ID_W];
  wire free_valid;
  wire [ID_W-1:0] free_id;
  wire free_pop;
  wire free_push;
  wire free_s_ready;
  wire [ID_W:0] free_count;
  wire id_avail = fresh_left || free_valid;
  wire [ID_W-1:0] alloc_id = fresh_left ? fresh_reg[ID_W-1:0] : free_id;

  // arbitration
  wire [NRD-1:0] grant;
  wire ar_s_ready;
  wire can_issue = !rst && id_avail && ar_s_ready;
  wire issue = can_issue && (|s_rd_req_valid);

  assign s_rd_req_ready = can_issue ? grant : {NRD{1'b0}};
  assign free_pop = issue && !fresh_left;

  bsr_arb_rr #(
      .N(NRD)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(s_rd_req_valid),
      .accept(issue),
      .grant(grant)
  );

  // select granted request
  reg [ADDR_W-1:0] sel_addr;
  reg [LEN_W-1:0] sel_len;
  reg [TAG_W-1:0] sel_tag;
  reg [CLIENT_W-1:0] sel_client;

  always @(*) begin
    sel_addr = {ADDR_W{1'b0}};
    sel_len = {LEN_W{1'b0}};
    sel_tag = {TAG_W{1'b0}};
    sel_client = {CLIENT_W{1'b0}};
    for (i = 0; i < NRD; i = i + 1) begin
      if (grant[i]) begin
        sel_addr = sel_addr | s_rd_req_addr[i*ADDR_W+:ADDR_W];
        sel_len = sel_len | s_rd_req_len[i*LEN_W+:LEN_W];
        sel_tag = sel_tag | s_rd_req_tag[i*TAG_W+:TAG_W];
        sel_client = sel_client | i[CLIENT_W-1:0];
      end
    end
  end

  // burst length from start lane and byte count
  wire [SPAN_W-1:0] sel_span = {{(SPAN_W - BEAT_LOG2) {1'b0}}, sel_addr[BEAT_LOG2-1:0]} +
      {{(SPAN_W - LEN_W) {1'b0}}, sel_len} - 1'b1;
  wire [7:0] sel_arlen = sel_span[BEAT_LOG2+:8];
  wire [ADDR_W-1:0] sel_base = {sel_addr[ADDR_W-1:BEAT_LOG2], {BEAT_LOG2{1'b0}}};
  wire unused_span = &{1'b0, sel_span[BEAT_LOG2-1:0], sel_span[SPAN_W-1:BEAT_LOG2+8]};

  // advance the fresh counter
  always @(*) begin
    fresh_next = fresh_reg;
    if (issue && fresh_left) begin
      fresh_next = fresh_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= {(ID_W + 1) {1'b0}};
    end else begin
      fresh_reg <= fresh_next;
    end
  end

  // AR output register
  wire [AR_W-1:0] ar_data;
  wire ar_valid;

  bsr_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(issue),
      .s_ready(ar_s_ready),
      .s_data({alloc_id, sel_base, sel_arlen}),
      .m_valid(ar_valid),
      .m_ready(m_axi_arready),
      .m_data(ar_data)
  );

  // outputs stay low for the whole reset
  assign m_axi_arvalid = ar_valid && !rst;
  assign m_axi_arid = ar_data[AR_W-1-:ID_W];
  assign m_axi_araddr = ar_data[8+:ADDR_W];
  assign m_axi_arlen = ar_data[7:0];
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;

  // ID table: owner client and client tag
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [ENTRY_W-1:0] entry_rd;

  bsr_ram_1r1w #(
      .DEPTH(NUM_ID),
      .WIDTH(ENTRY_W)
  ) u_id_table (
      .clk(clk),
      .rst(rst),
      .wr_en(issue),
      .wr_addr(alloc_id),
      .wr_data({sel_client, sel_tag}),
      .rd_en(r_fire),
      .rd_addr(m_axi_rid),
      .rd_data(entry_rd)
  );

  assign m_axi_rready = !rst;

  // capture beat while the table is read
  reg beat_valid_reg;
  reg [ID_W-1:0] beat_id_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg beat_err_reg;
  reg beat_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_fire;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_id_reg   <= m_axi_rid;
      beat_data_reg <= m_axi_rdata;
      beat_err_reg  <= (m_axi_rresp == `BSR_RESP_SLVERR) || (m_axi_rresp == `BSR_RESP_DECERR);
      beat_last_reg <= m_axi_rlast;
    end
  end

  assign free_push = beat_valid_reg && beat_last_reg;
  wire unused_free = &{1'b0, free_s_ready, free_count};

  // recycle IDs on the last beat
  bsr_fifo_ram #(
      .WIDTH(ID_W),
      .DEPTH(NUM_ID)
  ) u_free_ids (
      .clk(clk),
      .rst(rst),
      .s_valid(free_push),
      .s_ready(free_s_ready),
      .s_data(beat_id_reg),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data(free_id),
      .count(free_count)
  );

  // An error on any beat marks every later beat of the request, so the last
  // beat always carries the request's verdict.
  reg [NUM_ID-1:0] err_seen_reg;
  reg [NUM_ID-1:0] err_seen_next;
  wire beat_err = beat_err_reg || err_seen_reg[beat_id_reg];

  always @(*) begin
    err_seen_next = err_seen_reg;
    if (beat_valid_reg) begin
      err_seen_next[beat_id_reg] = beat_err && !beat_last_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_seen_reg <= {NUM_ID{1'b0}};
    end else begin
      err_seen_reg <= err_seen_next;
    end
  end

  // route beat to its client
  wire [CLIENT_W-1:0] beat_client = entry_rd[ENTRY_W-1-:CLIENT_W];
  reg [NRD-1:0] out_valid_reg;
  reg [NRD-1:0] out_valid_next;
  reg [DATA_W-1:0] out_data_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg out_last_reg;
  reg out_err_reg;

  always @(*) begin
    out_valid_next = {NRD{1'b0}};
    for (i = 0; i < NRD; i = i + 1) begin
      out_valid_next[i] = beat_valid_reg && (beat_client == i[CLIENT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= {NRD{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      out_data_reg <= beat_data_reg;
      out_tag_reg  <= entry_rd[TAG_W-1:0];
      out_last_reg <= beat_last_reg;
      out_err_reg  <= beat_err;
    end
  end

  assign m_rd_valid = rst ? {NRD{1'b0}} : out_valid_reg;
  assign m_rd_data  = out_data_reg;
  assign m_rd_tag   = out_tag_reg;
  assign m_rd_last  = out_last_reg;
  assign m_rd_err   = out_err_reg;

endmodule
