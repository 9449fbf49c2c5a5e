// Host read channel

`include "bsr_defs.vh"

module bsr_dma_rd #(
    parameter DATA_W = `BSR_DATA_W,
    parameter NRD = 9,
    parameter TAG_W = 8,
    parameter ID_DEPTH = 4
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
    output wire m_rd_beat_err,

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
  localparam ID_W = `BSR_AXI_ID_W;
  localparam NUM_ID = 1 << ID_W;
  localparam LAP_W = (ID_DEPTH > 1) ? $clog2(ID_DEPTH) : 1;
  localparam COUNT_W = LAP_W + 1;
  localparam SLOTS = NUM_ID * ID_DEPTH;
  localparam CLIENT_W = (NRD > 1) ? $clog2(NRD) : 1;
  localparam ENTRY_W = CLIENT_W + TAG_W;
  localparam AR_W = ID_W + ADDR_W + 8;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = BEAT_LOG2[2:0];

  integer i;

  // Spread the clients over the ID space. Most clients number their tags
  // from zero, so without an offset their low tags would queue on the same
  // IDs.
  function [ID_W-1:0] id_offset;
    input integer client;
    begin
      case (client)
        0: id_offset = 8'd192;
        1: id_offset = 8'd224;
        2: id_offset = 8'd0;
        3: id_offset = 8'd128;
        4: id_offset = 8'd160;
        5: id_offset = 8'd128;
        6: id_offset = 8'd64;
        7: id_offset = 8'd96;
        default: id_offset = client[ID_W-1:0] * 8'd29;
      endcase
    end
  endfunction

  // Each client has a request register. A request waits there while its ID
  // has ID_DEPTH reads open, so a full ID holds up only its own client.
  reg [NRD-1:0] rq_valid_reg;
  reg [ID_W-1:0] rq_id_reg[0:NRD-1];
  reg [ADDR_W-BEAT_LOG2-1:0] rq_base_reg[0:NRD-1];
  reg [7:0] rq_arlen_reg[0:NRD-1];
  reg [TAG_W-1:0] rq_tag_reg[0:NRD-1];
  reg [NUM_ID-1:0] full_reg;
  reg [NRD-1:0] rq_room;
  wire [NRD-1:0] grant;
  wire ar_s_ready;
  wire issue = ar_s_ready && (|(rq_valid_reg & rq_room));
  wire [NRD-1:0] taken = issue ? grant : {NRD{1'b0}};

  wire [NRD-1:0] rq_open = ~rq_valid_reg | taken;

  assign s_rd_req_ready = rst ? {NRD{1'b0}} : rq_open;

  always @(*) begin
    for (i = 0; i < NRD; i = i + 1) begin
      rq_room[i] = !full_reg[rq_id_reg[i]];
    end
  end

  // Reads of one client and tag always take the same ARID, so their data
  // returns in issue order.
  wire [NRD*ID_W-1:0] req_id;
  wire [NRD*8-1:0] req_arlen;
  // Load the request fields without the reset gate of the ready. A load in
  // reset is harmless because rq_valid_reg clears, and it keeps rst off the
  // enables of some 700 data flops.
  wire [NRD-1:0] load = s_rd_req_valid & rq_open;

  genvar c;
  generate
    for (c = 0; c < NRD; c = c + 1) begin : g_client
      wire [BEAT_LOG2-1:0] lane = s_rd_req_addr[c*ADDR_W+:BEAT_LOG2];
      wire [LEN_W-1:0] len = s_rd_req_len[c*LEN_W+:LEN_W];

      // burst length from start lane and byte count
      wire [SPAN_W-1:0] span = {{(SPAN_W - BEAT_LOG2) {1'b0}}, lane} +
          {{(SPAN_W - LEN_W) {1'b0}}, len} - 1'b1;
      wire unused_span = &{1'b0, span[BEAT_LOG2-1:0], span[SPAN_W-1:BEAT_LOG2+8]};

      assign req_arlen[c*8+:8] = span[BEAT_LOG2+:8];
      assign req_id[c*ID_W+:ID_W] = s_rd_req_tag[c*TAG_W+:ID_W] + id_offset(c);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rq_valid_reg <= {NRD{1'b0}};
    end else begin
      rq_valid_reg <= load | (rq_valid_reg & ~taken);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NRD; i = i + 1) begin
      if (load[i]) begin
        rq_id_reg[i] <= req_id[i*ID_W+:ID_W];
        rq_base_reg[i] <= s_rd_req_addr[i*ADDR_W+BEAT_LOG2+:ADDR_W-BEAT_LOG2];
        rq_arlen_reg[i] <= req_arlen[i*8+:8];
        rq_tag_reg[i] <= s_rd_req_tag[i*TAG_W+:TAG_W];
      end
    end
  end

  bsr_arb_rr #(
      .N(NRD)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(rq_valid_reg & rq_room),
      .accept(issue),
      .grant(grant)
  );

  // select granted request
  reg [ID_W-1:0] sel_id;
  reg [ADDR_W-BEAT_LOG2-1:0] sel_base;
  reg [7:0] sel_arlen;
  reg [TAG_W-1:0] sel_tag;
  reg [CLIENT_W-1:0] sel_client;

  always @(*) begin
    sel_id = {ID_W{1'b0}};
    sel_base = {(ADDR_W - BEAT_LOG2) {1'b0}};
    sel_arlen = 8'd0;
    sel_tag = {TAG_W{1'b0}};
    sel_client = {CLIENT_W{1'b0}};
    for (i = 0; i < NRD; i = i + 1) begin
      if (grant[i]) begin
        sel_id = sel_id | rq_id_reg[i];
        sel_base = sel_base | rq_base_reg[i];
        sel_arlen = sel_arlen | rq_arlen_reg[i];
        sel_tag = sel_tag | rq_tag_reg[i];
        sel_client = sel_client | i[CLIENT_W-1:0];
      end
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
      .s_data({sel_id, sel_base, {BEAT_LOG2{1'b0}}, sel_arlen}),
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

  // capture beat
  wire r_fire = m_axi_rvalid && m_axi_rready;
  reg beat_valid_reg;
  reg [ID_W-1:0] beat_id_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg beat_err_reg;
  reg beat_last_reg;

  assign m_axi_rready = !rst;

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

  // count issue and return laps per ID and mark the full IDs
  reg [COUNT_W-1:0] issue_lap_reg[0:NUM_ID-1];
  reg [COUNT_W-1:0] return_lap_reg[0:NUM_ID-1];
  wire [COUNT_W-1:0] sel_lap = issue_lap_reg[sel_id];
  wire [COUNT_W-1:0] beat_lap = return_lap_reg[beat_id_reg];
  wire beat_done = beat_valid_reg && beat_last_reg;
  wire same_id = sel_id == beat_id_reg;
  wire [COUNT_W-1:0] sel_open = sel_lap + 1'b1 - return_lap_reg[sel_id] -
      {{(COUNT_W - 1) {1'b0}}, beat_done && same_id};
  wire [COUNT_W-1:0] beat_open = issue_lap_reg[beat_id_reg] - beat_lap - 1'b1 +
      {{(COUNT_W - 1) {1'b0}}, issue && same_id};

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        issue_lap_reg[i]  <= {COUNT_W{1'b0}};
        return_lap_reg[i] <= {COUNT_W{1'b0}};
      end
      full_reg <= {NUM_ID{1'b0}};
    end else begin
      if (issue) begin
        issue_lap_reg[sel_id] <= sel_lap + 1'b1;
        full_reg[sel_id] <= sel_open >= ID_DEPTH;
      end
      if (beat_done) begin
        return_lap_reg[beat_id_reg] <= beat_lap + 1'b1;
        full_reg[beat_id_reg] <= beat_open >= ID_DEPTH;
      end
    end
  end

  // keep the client and tag of each open read
  wire [ENTRY_W-1:0] entry_rd;

  bsr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ENTRY_W)
  ) u_slot_table (
      .clk(clk),
      .rst(rst),
      .wr_en(issue),
      .wr_addr({sel_lap[LAP_W-1:0], sel_id}),
      .wr_data({sel_client, sel_tag}),
      .rd_en(beat_valid_reg),
      .rd_addr({beat_lap[LAP_W-1:0], beat_id_reg}),
      .rd_data(entry_rd)
  );

  // An error on any beat marks every later beat of the request on m_rd_err, so
  // the last beat always carries the request's verdict. m_rd_beat_err marks
  // only the beat that came back with the error.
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

  // wait for the slot table
  reg look_valid_reg;
  reg [DATA_W-1:0] look_data_reg;
  reg look_last_reg;
  reg look_err_reg;
  reg look_beat_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= beat_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      look_data_reg <= beat_data_reg;
      look_last_reg <= beat_last_reg;
      look_err_reg <= beat_err;
      look_beat_err_reg <= beat_err_reg;
    end
  end

  // route beat to its client
  wire [CLIENT_W-1:0] look_client = entry_rd[ENTRY_W-1-:CLIENT_W];
  reg [NRD-1:0] out_valid_reg;
  reg [NRD-1:0] out_valid_next;
  reg [DATA_W-1:0] out_data_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg out_last_reg;
  reg out_err_reg;
  reg out_beat_err_reg;

  always @(*) begin
    out_valid_next = {NRD{1'b0}};
    for (i = 0; i < NRD; i = i + 1) begin
      out_valid_next[i] = look_valid_reg && (look_client == i[CLIENT_W-1:0]);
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
    if (look_valid_reg) begin
      out_data_reg <= look_data_reg;
      out_tag_reg <= entry_rd[TAG_W-1:0];
      out_last_reg <= look_last_reg;
      out_err_reg <= look_err_reg;
      out_beat_err_reg <= look_beat_err_reg;
    end
  end

  assign m_rd_valid = rst ? {NRD{1'b0}} : out_valid_reg;
  assign m_rd_data = out_data_reg;
  assign m_rd_tag = out_tag_reg;
  assign m_rd_last = out_last_reg;
  assign m_rd_err = out_err_reg;
  assign m_rd_beat_err = out_beat_err_reg;

endmodule
