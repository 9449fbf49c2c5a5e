// One engine with its host and MAC

`timescale 1ns/1ps
`include "bsr_defs.vh"

module bsr_top_node #(
  parameter integer DATA_W = 512,
  parameter string  NAME   = "a"
) (
  input  wire clk,
  input  wire rst,
  input  wire tick,
  output wire progress
);
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer CLK_MHZ = 480;

  // Host memory port
  wire [7:0]          axi_awid;
  wire [63:0]         axi_awaddr;
  wire [7:0]          axi_awlen;
  wire [2:0]          axi_awsize;
  wire [1:0]          axi_awburst;
  wire                axi_awvalid;
  wire                axi_awready;
  wire [DATA_W-1:0]   axi_wdata;
  wire [KEEP_W-1:0]   axi_wstrb;
  wire                axi_wlast;
  wire                axi_wvalid;
  wire                axi_wready;
  wire [7:0]          axi_bid;
  wire [1:0]          axi_bresp;
  wire                axi_bvalid;
  wire                axi_bready;
  wire [7:0]          axi_arid;
  wire [63:0]         axi_araddr;
  wire [7:0]          axi_arlen;
  wire [2:0]          axi_arsize;
  wire [1:0]          axi_arburst;
  wire                axi_arvalid;
  wire                axi_arready;
  wire [7:0]          axi_rid;
  wire [DATA_W-1:0]   axi_rdata;
  wire [1:0]          axi_rresp;
  wire                axi_rlast;
  wire                axi_rvalid;
  wire                axi_rready;

  // Register port
  wire [15:0]         axil_awaddr;
  wire [2:0]          axil_awprot;
  wire                axil_awvalid;
  wire                axil_awready;
  wire [31:0]         axil_wdata;
  wire [3:0]          axil_wstrb;
  wire                axil_wvalid;
  wire                axil_wready;
  wire [1:0]          axil_bresp;
  wire                axil_bvalid;
  wire                axil_bready;
  wire [15:0]         axil_araddr;
  wire [2:0]          axil_arprot;
  wire                axil_arvalid;
  wire                axil_arready;
  wire [31:0]         axil_rdata;
  wire [1:0]          axil_rresp;
  wire                axil_rvalid;
  wire                axil_rready;

  // MAC streams
  wire [DATA_W-1:0]   rx_tdata;
  wire [KEEP_W-1:0]   rx_tkeep;
  wire                rx_tlast;
  wire                rx_tuser;
  wire                rx_tvalid;
  wire                rx_tready;
  wire [DATA_W-1:0]   tx_tdata;
  wire [KEEP_W-1:0]   tx_tkeep;
  wire                tx_tlast;
  wire                tx_tvalid;
  wire                tx_tready;
  wire                mac_tx_tvalid;
  wire                mac_tx_tready;

  bsr_top u_dut (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .m_axi_awid(axi_awid),
    .m_axi_awaddr(axi_awaddr),
    .m_axi_awlen(axi_awlen),
    .m_axi_awsize(axi_awsize),
    .m_axi_awburst(axi_awburst),
    .m_axi_awvalid(axi_awvalid),
    .m_axi_awready(axi_awready),
    .m_axi_wdata(axi_wdata),
    .m_axi_wstrb(axi_wstrb),
    .m_axi_wlast(axi_wlast),
    .m_axi_wvalid(axi_wvalid),
    .m_axi_wready(axi_wready),
    .m_axi_bid(axi_bid),
    .m_axi_bresp(axi_bresp),
    .m_axi_bvalid(axi_bvalid),
    .m_axi_bready(axi_bready),
    .m_axi_arid(axi_arid),
    .m_axi_araddr(axi_araddr),
    .m_axi_arlen(axi_arlen),
    .m_axi_arsize(axi_arsize),
    .m_axi_arburst(axi_arburst),
    .m_axi_arvalid(axi_arvalid),
    .m_axi_arready(axi_arready),
    .m_axi_rid(axi_rid),
    .m_axi_rdata(axi_rdata),
    .m_axi_rresp(axi_rresp),
    .m_axi_rlast(axi_rlast),
    .m_axi_rvalid(axi_rvalid),
    .m_axi_rready(axi_rready),
    .s_axil_awaddr(axil_awaddr),
    .s_axil_awprot(axil_awprot),
    .s_axil_awvalid(axil_awvalid),
    .s_axil_awready(axil_awready),
    .s_axil_wdata(axil_wdata),
    .s_axil_wstrb(axil_wstrb),
    .s_axil_wvalid(axil_wvalid),
    .s_axil_wready(axil_wready),
    .s_axil_bresp(axil_bresp),
    .s_axil_bvalid(axil_bvalid),
    .s_axil_bready(axil_bready),
    .s_axil_araddr(axil_araddr),
    .s_axil_arprot(axil_arprot),
    .s_axil_arvalid(axil_arvalid),
    .s_axil_arready(axil_arready),
    .s_axil_rdata(axil_rdata),
    .s_axil_rresp(axil_rresp),
    .s_axil_rvalid(axil_rvalid),
    .s_axil_rready(axil_rready),
    .s_axis_rx_tdata(rx_tdata),
    .s_axis_rx_tkeep(rx_tkeep),
    .s_axis_rx_tlast(rx_tlast),
    .s_axis_rx_tuser(rx_tuser),
    .s_axis_rx_tvalid(rx_tvalid),
    .s_axis_rx_tready(rx_tready),
    .m_axis_tx_tdata(tx_tdata),
    .m_axis_tx_tkeep(tx_tkeep),
    .m_axis_tx_tlast(tx_tlast),
    .m_axis_tx_tvalid(tx_tvalid),
    .m_axis_tx_tready(tx_tready)
  );

  bsr_host #(.DATA_W(DATA_W), .NAME(NAME)) u_host (
    .clk(clk),
    .rst(rst),
    .m_axil_awaddr(axil_awaddr),
    .m_axil_awprot(axil_awprot),
    .m_axil_awvalid(axil_awvalid),
    .m_axil_awready(axil_awready),
    .m_axil_wdata(axil_wdata),
    .m_axil_wstrb(axil_wstrb),
    .m_axil_wvalid(axil_wvalid),
    .m_axil_wready(axil_wready),
    .m_axil_bresp(axil_bresp),
    .m_axil_bvalid(axil_bvalid),
    .m_axil_bready(axil_bready),
    .m_axil_araddr(axil_araddr),
    .m_axil_arprot(axil_arprot),
    .m_axil_arvalid(axil_arvalid),
    .m_axil_arready(axil_arready),
    .m_axil_rdata(axil_rdata),
    .m_axil_rresp(axil_rresp),
    .m_axil_rvalid(axil_rvalid),
    .m_axil_rready(axil_rready),
    .s_axi_awid(axi_awid),
    .s_axi_awaddr(axi_awaddr),
    .s_axi_awlen(axi_awlen),
    .s_axi_awsize(axi_awsize),
    .s_axi_awburst(axi_awburst),
    .s_axi_awvalid(axi_awvalid),
    .s_axi_awready(axi_awready),
    .s_axi_wdata(axi_wdata),
    .s_axi_wstrb(axi_wstrb),
    .s_axi_wlast(axi_wlast),
    .s_axi_wvalid(axi_wvalid),
    .s_axi_wready(axi_wready),
    .s_axi_bid(axi_bid),
    .s_axi_bresp(axi_bresp),
    .s_axi_bvalid(axi_bvalid),
    .s_axi_bready(axi_bready),
    .s_axi_arid(axi_arid),
    .s_axi_araddr(axi_araddr),
    .s_axi_arlen(axi_arlen),
    .s_axi_arsize(axi_arsize),
    .s_axi_arburst(axi_arburst),
    .s_axi_arvalid(axi_arvalid),
    .s_axi_arready(axi_arready),
    .s_axi_rid(axi_rid),
    .s_axi_rdata(axi_rdata),
    .s_axi_rresp(axi_rresp),
    .s_axi_rlast(axi_rlast),
    .s_axi_rvalid(axi_rvalid),
    .s_axi_rready(axi_rready)
  );

  bsr_tb_mac #(.DATA_W(DATA_W), .NAME(NAME), .CLK_MHZ(CLK_MHZ)) u_mac (
    .clk(clk),
    .rst(rst),
    .m_axis_rx_tdata(rx_tdata),
    .m_axis_rx_tkeep(rx_tkeep),
    .m_axis_rx_tlast(rx_tlast),
    .m_axis_rx_tuser(rx_tuser),
    .m_axis_rx_tvalid(rx_tvalid),
    .m_axis_rx_tready(rx_tready),
    .s_axis_tx_tdata(tx_tdata),
    .s_axis_tx_tkeep(tx_tkeep),
    .s_axis_tx_tlast(tx_tlast),
    .s_axis_tx_tvalid(mac_tx_tvalid),
    .s_axis_tx_tready(mac_tx_tready)
  );

  // Stream checkers
  bsr_axis_checker #(.DATA_W(DATA_W), .NO_GAPS(1)) u_tx_check (
    .clk(clk),
    .rst(rst),
    .tdata(tx_tdata),
    .tkeep(tx_tkeep),
    .tlast(tx_tlast),
    .tuser(1'b0),
    .tvalid(tx_tvalid),
    .tready(tx_tready)
  );

  bsr_axis_checker #(.DATA_W(DATA_W), .ALWAYS_READY(1)) u_rx_check (
    .clk(clk),
    .rst(rst),
    .tdata(rx_tdata),
    .tkeep(rx_tkeep),
    .tlast(rx_tlast),
    .tuser(rx_tuser),
    .tvalid(rx_tvalid),
    .tready(rx_tready)
  );

  // Transmit shaper at line rate
  // Credit is kept like the MAC model's receive pacing: each frame costs its
  // length (60 bytes at least) plus 24 bytes of FCS, preamble and gap. A rate
  // of zero turns the shaper off.
  int unsigned     shape_gbps = 0;
  longint          shape_credit;
  int unsigned     frame_bytes;
  wire             shape_open = shape_gbps == 0 || shape_credit >= 0;

  assign mac_tx_tvalid = tx_tvalid && shape_open;
  assign tx_tready = mac_tx_tready && shape_open && !rst;

  // Transmit statistics
  longint unsigned cycle;
  longint unsigned tx_frames;
  longint unsigned tx_wire_bytes;
  longint unsigned tx_payload_bytes;
  int unsigned     first_beat_payload;

  function automatic int unsigned roce_payload(logic [DATA_W-1:0] data, int unsigned length);
    int unsigned l3;
    int unsigned bth;
    int unsigned ip_end;
    int unsigned ext;
    int unsigned header;
    byte unsigned op;
    bit [15:0] ethertype;
    ethertype = {data[12 * 8 +: 8], data[13 * 8 +: 8]};
    if (ethertype == `BSR_ETHERTYPE_IPV4) begin
      l3 = 14;
      bth = l3 + 28;
      ip_end = l3 + {data[(l3 + 2) * 8 +: 8], data[(l3 + 3) * 8 +: 8]};
    end else if (ethertype == `BSR_ETHERTYPE_IPV6) begin
      l3 = 14;
      bth = l3 + 48;
      ip_end = l3 + 40 + {data[(l3 + 4) * 8 +: 8], data[(l3 + 5) * 8 +: 8]};
    end else begin
      return 0;
    end
    op = data[bth * 8 +: 8];
    ext = 0;
    if (bsr_tb_pkg::op_has_reth(op)) ext += 16;
    if (bsr_tb_pkg::op_has_atomiceth(op)) ext += 28;
    if (bsr_tb_pkg::op_has_aeth(op)) ext += 4;
    if (bsr_tb_pkg::op_has_atomicacketh(op)) ext += 8;
    if (bsr_tb_pkg::op_has_immdt(op) || bsr_tb_pkg::op_has_ieth(op)) ext += 4;
    header = bth + 12 + ext + data[(bth + 1) * 8 + 4 +: 2] + 4;
    return ip_end > header ? ip_end - header : 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      shape_credit <= 0;
      frame_bytes = 0;
    end else begin
      longint credit;
      credit = shape_credit + longint'(shape_gbps) * 1000;
      if (!tx_tvalid && credit > 0) credit = 0;
      if (tx_tvalid && tx_tready) begin
        int unsigned beat;
        beat = $countones(tx_tkeep);
        if (frame_bytes == 0) first_beat_payload = roce_payload(tx_tdata, beat);
        frame_bytes += beat;
        credit -= longint'(beat) * 8 * CLK_MHZ;
        if (tx_tlast) begin
          int unsigned on_wire;
          on_wire = (frame_bytes < `BSR_MIN_FRAME_BYTES ? `BSR_MIN_FRAME_BYTES : frame_bytes) + 24;
          credit -= longint'(on_wire - frame_bytes) * 8 * CLK_MHZ;
          tx_frames++;
          tx_wire_bytes += on_wire;
          tx_payload_bytes += first_beat_payload;
          frame_bytes = 0;
        end
      end
      shape_credit <= shape_gbps == 0 ? 0 : credit;
    end
  end

  assign progress = (axi_awvalid && axi_awready) || (axi_wvalid && axi_wready) ||
                    (axi_bvalid && axi_bready) || (axi_arvalid && axi_arready) ||
                    (axi_rvalid && axi_rready) || (tx_tvalid && tx_tready) ||
                    (rx_tvalid && rx_tready) || (axil_bvalid && axil_bready) ||
                    (axil_rvalid && axil_rready);

endmodule
