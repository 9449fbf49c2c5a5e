// Host write issue

`include "bsr_defs.vh"

module bsr_dma_wr #(
    parameter NWR = 6,
    parameter TAG_W = 8,
    parameter WIN_LOG2 = 10
) (
    input wire clk,
    input wire rst,

    input wire [NWR-1:0] s_wr_req_valid,
    output wire [NWR-1:0] s_wr_req_ready,
    input wire [NWR*`BSR_ADDR_W-1:0] s_wr_req_addr,
    input wire [NWR*`BSR_PKTLEN_W-1:0] s_wr_req_len,
    input wire [NWR-1:0] s_wr_req_src,
    input wire [NWR*`BSR_DATA_W-1:0] s_wr_req_data,
    input wire [NWR*`BSR_BUF_AW-1:0] s_wr_req_ring,
    input wire [NWR*`BSR_HANDLE_W-1:0] s_wr_req_handle,
    input wire [NWR-1:0] s_wr_req_release,
    input wire [NWR*TAG_W-1:0] s_wr_req_tag,

    output wire [`BSR_WSEQ_W-1:0] m_wr_next_seq,

    input wire win_full,
    output wire m_issue_valid,
    output wire [WIN_LOG2-1:0] m_issue_slot,
    output wire [((NWR > 1) ? $clog2(NWR) : 1)-1:0] m_issue_client,
    output wire [TAG_W-1:0] m_issue_tag,
    output wire [`BSR_AXI_ID_W-1:0] m_issue_id,

    output wire m_job_valid,
    input wire m_job_ready,
    output wire m_job_ring,
    output wire [`BSR_DATA_W-1:0] m_job_data,
    output wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] m_job_ring_beat,
    output wire [`BSR_BEAT_LOG2-1:0] m_job_first_lane,
    output wire [`BSR_BEAT_LOG2-1:0] m_job_last_lane,
    output wire [`BSR_AXI_LEN_W-1:0] m_job_host_beats,
    output wire [`BSR_AXI_LEN_W-1:0] m_job_ring_beats,
    output wire m_job_skip,
    output wire m_job_flush,
    output wire [`BSR_BEAT_LOG2:0] m_job_shift,
    output wire [`BSR_HANDLE_W-1:0] m_job_handle,
    output wire m_job_release,

    output wire [`BSR_AXI_ID_W-1:0] m_axi_awid,
    output wire [`BSR_ADDR_W-1:0] m_axi_awaddr,
    output wire [`BSR_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [`BSR_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`BSR_AXI_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready
);

  localparam DATA_W = `BSR_DATA_W;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam ADDR_W = `BSR_ADDR_W;
  localparam LEN_W = `BSR_PKTLEN_W;
  localparam BUF_AW = `BSR_BUF_AW;
  localparam RING_AW = BUF_AW - BEAT_LOG2;
  localparam HANDLE_W = `BSR_HANDLE_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam SPAN_W = 16;
  localparam ID_W = `BSR_AXI_ID_W;
  localparam PAGE_LOG2 = 12;
  localparam CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam AW_W = ID_W + ADDR_W + 8;
  localparam JOB_W = 1 + DATA_W + RING_AW + 3 * BEAT_LOG2 + 1 + 8 + 8 + 2 + HANDLE_W + 1;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] BEAT_SIZE = BEAT_LOG2[2:0];

  integer i;

  reg [SEQ_W-1:0] next_seq_reg;

  // arbitration
  wire [NWR-1:0] grant;
  wire aw_s_ready;
  wire job_s_ready;
  reg st_valid_reg;
  wire st_push = st_valid_reg && aw_s_ready && job_s_ready;
  wire st_free = !st_valid_reg || st_push;
  wire can_issue = !rst && st_free && !win_full;
  wire issue = can_issue && (|s_wr_req_valid);

  assign s_wr_req_ready = can_issue ? grant : {NWR{1'b0}};

  bsr_arb_rr #(
      .N(NWR)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(s_wr_req_valid),
      .accept(issue),
      .grant(grant)
  );

  // select granted request
  reg [ADDR_W-1:0] sel_addr;
  reg [LEN_W-1:0] sel_len;
  reg sel_ring;
  reg [DATA_W-1:0] sel_data;
  reg [BUF_AW-1:0] sel_ring_off;
  reg [HANDLE_W-1:0] sel_handle;
  reg sel_release;
  reg [TAG_W-1:0] sel_tag;
  reg [CLIENT_W-1:0] sel_client;

  always @(*) begin
    sel_addr = {ADDR_W{1'b0}};
    sel_len = {LEN_W{1'b0}};
    sel_ring = 1'b0;
    sel_data = {DATA_W{1'b0}};
    sel_ring_off = {BUF_AW{1'b0}};
    sel_handle = {HANDLE_W{1'b0}};
    sel_release = 1'b0;
    sel_tag = {TAG_W{1'b0}};
    sel_client = {CLIENT_W{1'b0}};
    for (i = 0; i < NWR; i = i + 1) begin
      if (grant[i]) begin
        sel_addr = sel_addr | s_wr_req_addr[i*ADDR_W+:ADDR_W];
        sel_len = sel_len | s_wr_req_len[i*LEN_W+:LEN_W];
        sel_ring = sel_ring | s_wr_req_src[i];
        sel_data = sel_data | s_wr_req_data[i*DATA_W+:DATA_W];
        sel_ring_off = sel_ring_off | s_wr_req_ring[i*BUF_AW+:BUF_AW];
        sel_handle = sel_handle | s_wr_req_handle[i*HANDLE_W+:HANDLE_W];
        sel_release = sel_release | s_wr_req_release[i];
        sel_tag = sel_tag | s_wr_req_tag[i*TAG_W+:TAG_W];
        sel_client = sel_client | i[CLIENT_W-1:0];
      end
    end
  end

  // host and ring beat counts
  wire [BEAT_LOG2-1:0] sel_host_lane = sel_addr[BEAT_LOG2-1:0];
  wire [BEAT_LOG2-1:0] sel_ring_lane = sel_ring_off[BEAT_LOG2-1:0];
  wire [SPAN_W-1:0] host_span = {{(SPAN_W - BEAT_LOG2) {1'b0}}, sel_host_lane} +
      {{(SPAN_W - LEN_W) {1'b0}}, sel_len} - 1'b1;
  wire [SPAN_W-1:0] ring_span = {{(SPAN_W - BEAT_LOG2) {1'b0}}, sel_ring_lane} +
      {{(SPAN_W - LEN_W) {1'b0}}, sel_len} - 1'b1;
  wire [7:0] host_beats = sel_ring ? host_span[BEAT_LOG2+:8] : 8'd0;
  wire [7:0] ring_beats = ring_span[BEAT_LOG2+:8];
  wire unused_span = &{1'b0, host_span[SPAN_W-1:BEAT_LOG2+8], ring_span[SPAN_W-1:BEAT_LOG2+8],
      ring_span[BEAT_LOG2-1:0]};

  // A burst never crosses a 4 KB page, so writes that share a byte share a
  // page. Taking the AWID from the page number keeps them in issue order.
  wire [ID_W-1:0] sel_id = sel_addr[PAGE_LOG2+:ID_W];

  // Hold the accepted write for a cycle before it is queued, so that the
  // request valids do not reach the queues. It loads whenever it is free,
  // which keeps the valids off its enable too.
  reg [ID_W-1:0] st_id_reg;
  reg [ADDR_W-BEAT_LOG2-1:0] st_base_reg;
  reg [BEAT_LOG2-1:0] st_host_lane_reg;
  reg [BEAT_LOG2-1:0] st_ring_lane_reg;
  reg [BEAT_LOG2-1:0] st_last_lane_reg;
  reg st_ring_reg;
  reg [DATA_W-1:0] st_data_reg;
  reg [RING_AW-1:0] st_ring_beat_reg;
  reg [7:0] st_host_beats_reg;
  reg [7:0] st_ring_beats_reg;
  reg [HANDLE_W-1:0] st_handle_reg;
  reg st_release_reg;

  always @(posedge clk) begin
    if (rst) begin
      st_valid_reg <= 1'b0;
    end else if (st_free) begin
      st_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (st_free) begin
      st_id_reg <= sel_id;
      st_base_reg <= sel_addr[ADDR_W-1:BEAT_LOG2];
      st_host_lane_reg <= sel_host_lane;
      st_ring_lane_reg <= sel_ring_lane;
      st_last_lane_reg <= host_span[BEAT_LOG2-1:0];
      st_ring_reg <= sel_ring;
      st_data_reg <= sel_data;
      st_ring_beat_reg <= sel_ring_off[BUF_AW-1:BEAT_LOG2];
      st_host_beats_reg <= host_beats;
      st_ring_beats_reg <= ring_beats;
      st_handle_reg <= sel_handle;
      st_release_reg <= sel_release;
    end
  end

  // A ring lane above the host lane needs the next ring beat for every host
  // beat, so the first ring beat emits nothing. A ring lane at or below the
  // host lane shifts by a full beat less, which selects the newer ring beat.
  wire skip = st_ring_lane_reg > st_host_lane_reg;
  wire [BEAT_LOG2-1:0] lane_diff = st_ring_lane_reg - st_host_lane_reg;
  wire [BEAT_LOG2:0] shift = st_ring_reg ?
      {!skip && (lane_diff == {BEAT_LOG2{1'b0}}), lane_diff} : {(BEAT_LOG2 + 1) {1'b0}};
  wire flush = skip ? (st_host_beats_reg == st_ring_beats_reg) :
      (st_host_beats_reg != st_ring_beats_reg);

  // write numbering
  always @(posedge clk) begin
    if (rst) begin
      next_seq_reg <= {SEQ_W{1'b0}};
    end else if (issue) begin
      next_seq_reg <= next_seq_reg + 1'b1;
    end
  end

  assign m_wr_next_seq = next_seq_reg;
  assign m_issue_valid = issue;
  assign m_issue_slot = next_seq_reg[WIN_LOG2-1:0];
  assign m_issue_client = sel_client;
  assign m_issue_tag = sel_tag;
  assign m_issue_id = sel_id;

  // AW output register
  wire [AW_W-1:0] aw_data;
  wire aw_valid;
  wire [ADDR_W-1:0] st_base = {st_base_reg, {BEAT_LOG2{1'b0}}};

  bsr_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(st_push),
      .s_ready(aw_s_ready),
      .s_data({st_id_reg, st_base, st_host_beats_reg}),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready),
      .m_data(aw_data)
  );

  // outputs stay low for the whole reset
  assign m_axi_awvalid = aw_valid && !rst;
  assign m_axi_awid = aw_data[AW_W-1-:ID_W];
  assign m_axi_awaddr = aw_data[8+:ADDR_W];
  assign m_axi_awlen = aw_data[7:0];
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;

  // data job queue
  wire [JOB_W-1:0] job_in = {
    st_ring_reg,
    st_data_reg,
    st_ring_beat_reg,
    st_host_lane_reg,
    st_last_lane_reg,
    st_host_beats_reg,
    st_ring_beats_reg,
    skip,
    flush,
    shift,
    st_handle_reg,
    st_release_reg
  };
  wire [JOB_W-1:0] job_out;
  wire [1:0] job_count;

  bsr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2)
  ) u_job_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(st_push),
      .s_ready(job_s_ready),
      .s_data(job_in),
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data(job_out),
      .count(job_count)
  );

  wire unused_count = &{1'b0, job_count};

  assign {m_job_ring,
          m_job_data,
          m_job_ring_beat,
          m_job_first_lane,
          m_job_last_lane,
          m_job_host_beats,
          m_job_ring_beats,
          m_job_skip,
          m_job_flush,
          m_job_shift,
          m_job_handle,
          m_job_release} = job_out;

endmodule
