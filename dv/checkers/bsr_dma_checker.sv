// Host master checkers

`include "bsr_defs.vh"

module bsr_dma_checker #(
    parameter int NRD = 9,
    parameter int NWR = 6,
    parameter int WINDOW = 1024,
    parameter int ID_DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic [NRD-1:0] s_rd_req_valid,
    input logic [NRD-1:0] s_rd_req_ready,
    input logic [NRD*64-1:0] s_rd_req_addr,
    input logic [NRD*13-1:0] s_rd_req_len,
    input logic [NRD*8-1:0] s_rd_req_tag,
    input logic [NRD-1:0] m_rd_valid,
    input logic [NWR-1:0] s_wr_req_valid,
    input logic [NWR-1:0] s_wr_req_ready,
    input logic [NWR*64-1:0] s_wr_req_addr,
    input logic [NWR*13-1:0] s_wr_req_len,
    input logic [NWR-1:0] s_wr_req_src,
    input logic [15:0] m_wr_next_seq,
    input logic [15:0] m_wr_done_seq,
    input logic [NWR-1:0] m_wr_err_valid,
    input logic [15:0] m_wr_err_seq,
    input logic [7:0] m_wr_err_tag,
    input logic [NWR-1:0] s_wr_err_ready,
    input logic m_ring_rd_valid,
    input logic m_rel_valid,
    input logic m_rel_ready,
    input logic [8:0] m_rel_handle,
    input logic [7:0] m_axi_awid,
    input logic [63:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`BSR_KEEP_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [7:0] m_axi_bid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [7:0] m_axi_arid,
    input logic [63:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [7:0] m_axi_rid,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic issue_valid,
    input logic [7:0] issue_beats
);

  localparam int KEEP_W = `BSR_KEEP_W;

  function automatic bit after16(logic [15:0] a, logic [15:0] b);
    logic [15:0] d;
    d = a - b;
    return d != 16'd0 && !d[15];
  endfunction

  // nothing moves during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !m_axi_rready && s_rd_req_ready == '0 && s_wr_req_ready == '0 &&
      m_rd_valid == '0 && m_wr_err_valid == '0 && !m_ring_rd_valid && !m_rel_valid);

  // AXI master channels hold until taken
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wstrb, m_axi_wlast}
  ));

  // no burst crosses 4 KB
  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * KEEP_W <= 4096);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * KEEP_W <= 4096);

  // client requests stay inside one 4 KB page
  for (genvar c = 0; c < NRD; c++) begin : g_rd_client
    a_rd_req_4k :
    assert property (@(posedge clk) disable iff (rst) s_rd_req_valid[c] |->
        s_rd_req_len[c*13+:13] != 13'd0 &&
        int'(s_rd_req_addr[c*64+:12]) + int'(s_rd_req_len[c*13+:13]) <= 4096);

    a_rd_req_held :
    assert property (@(posedge clk) disable iff (rst) s_rd_req_valid[c] && !s_rd_req_ready[c] |=>
        s_rd_req_valid[c] && $stable(
        {s_rd_req_addr[c*64+:64], s_rd_req_len[c*13+:13], s_rd_req_tag[c*8+:8]}
    ));
  end

  for (genvar c = 0; c < NWR; c++) begin : g_wr_client
    a_wr_req_4k :
    assert property (@(posedge clk) disable iff (rst) s_wr_req_valid[c] |->
        s_wr_req_len[c*13+:13] != 13'd0 &&
        int'(s_wr_req_addr[c*64+:12]) + int'(s_wr_req_len[c*13+:13]) <= 4096);

    a_wr_inline_one_beat :
    assert property (@(posedge clk) disable iff (rst) s_wr_req_valid[c] && !s_wr_req_src[c] |->
        int'(s_wr_req_addr[c*64+:`BSR_BEAT_LOG2]) + int'(s_wr_req_len[c*13+:13]) <= KEEP_W);

    a_wr_req_held :
    assert property (@(posedge clk) disable iff (rst) s_wr_req_valid[c] && !s_wr_req_ready[c] |=>
        s_wr_req_valid[c] && $stable(
        {s_wr_req_addr[c*64+:64], s_wr_req_len[c*13+:13], s_wr_req_src[c]}
    ));
  end

  a_one_write_accepted :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_wr_req_valid & s_wr_req_ready));

  a_rd_beat_one_client :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_rd_valid));

  // check that reads of one ID return whole and in issue order
  int ar_lens[256] [$];
  int r_beat [256];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < 256; id++) begin
        ar_lens[id].delete();
        r_beat[id] = 0;
      end
    end else begin
      if (m_axi_rvalid && m_axi_rready && ar_lens[m_axi_rid].size() != 0) begin
        if (m_axi_rlast) begin
          void'(ar_lens[m_axi_rid].pop_front());
          r_beat[m_axi_rid] = 0;
        end else begin
          r_beat[m_axi_rid]++;
        end
      end
      if (m_axi_arvalid && m_axi_arready) ar_lens[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
    end
  end

  a_arid_room :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && m_axi_arready |->
      ar_lens[m_axi_arid].size() < ID_DEPTH);

  a_rid_known :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |->
      ar_lens[m_axi_rid].size() != 0);

  a_rlast_in_id_order :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && ar_lens[m_axi_rid].size() != 0 |->
      m_axi_rlast == (r_beat[m_axi_rid] + 1 == ar_lens[m_axi_rid][0]));

  // check that every B answers an open write of its ID
  int aw_open[256];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < 256; id++) aw_open[id] = 0;
    end else begin
      if (m_axi_bvalid && m_axi_bready && aw_open[m_axi_bid] != 0) aw_open[m_axi_bid]--;
      if (m_axi_awvalid && m_axi_awready) aw_open[m_axi_awid]++;
    end
  end

  a_awid_open :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && m_axi_awready |->
      aw_open[m_axi_awid] < WINDOW);

  // the AWID is the page number modulo 256
  a_awid_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      m_axi_awid == m_axi_awaddr[19:12]);

  a_bid_known :
  assert property (@(posedge clk) disable iff (rst) m_axi_bvalid |-> aw_open[m_axi_bid] != 0);

  // WLAST closes each burst, in issue order
  int w_lens [$];
  int w_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      w_lens.delete();
      w_beat <= 0;
    end else begin
      if (issue_valid) w_lens.push_back(int'(issue_beats) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= m_axi_wlast ? 0 : w_beat + 1;
        if (m_axi_wlast) void'(w_lens.pop_front());
      end
    end
  end

  a_wlast_position :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && w_lens.size() != 0 |->
      m_axi_wlast == (w_beat + 1 == w_lens[0]));

  a_w_after_issue :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> w_lens.size() != 0);

  // write numbers and the done number
  a_done_not_after_next :
  assert property (@(posedge clk) disable iff (rst) !after16(m_wr_done_seq, m_wr_next_seq));

  a_window_bound :
  assert property (@(posedge clk) disable iff (rst) 16'(m_wr_next_seq - m_wr_done_seq) <= 16'(WINDOW));

  a_done_steps :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> m_wr_done_seq == $past(
      m_wr_done_seq
  ) || m_wr_done_seq == 16'($past(
      m_wr_done_seq
  ) + 1));

  a_done_not_past_error :
  assert property (@(posedge clk) disable iff (rst) m_wr_err_valid != '0 |-> !after16(
      m_wr_done_seq, m_wr_err_seq
  ));

  a_err_one_client :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_wr_err_valid));

  a_err_held :
  assert property (@(posedge clk) disable iff (rst) (m_wr_err_valid & ~s_wr_err_ready) != '0 |=>
      m_wr_err_valid == $past(
      m_wr_err_valid
  ) && $stable(
      {m_wr_err_seq, m_wr_err_tag}
  ));

  // handle releases hold until taken
  a_rel_held :
  assert property (@(posedge clk) disable iff (rst) m_rel_valid && !m_rel_ready |=>
      m_rel_valid && $stable(
      m_rel_handle
  ));

endmodule

module bsr_dma_wdata_checker (
    input logic clk,
    input logic rst,
    input logic w_push,
    input logic w_s_ready,
    input logic rel_push,
    input logic rel_s_ready
);

  // credits reserved at issue cover every push
  a_w_room :
  assert property (@(posedge clk) disable iff (rst) w_push |-> w_s_ready);

  a_rel_room :
  assert property (@(posedge clk) disable iff (rst) rel_push |-> rel_s_ready);

endmodule

module bsr_dma_rd_checker (
    input logic clk,
    input logic rst,
    input logic beat_valid,
    input logic beat_open
);

  // a beat arrives only for an ID with an open read
  a_beat_open :
  assert property (@(posedge clk) disable iff (rst) beat_valid |-> beat_open);

endmodule

bind bsr_dma bsr_dma_checker #(
    .NRD(NRD),
    .NWR(NWR),
    .WINDOW(1 << WR_WIN_LOG2),
    .ID_DEPTH(RD_ID_DEPTH)
) u_bsr_dma_checker (
    .clk(clk),
    .rst(rst),
    .s_rd_req_valid(s_rd_req_valid),
    .s_rd_req_ready(s_rd_req_ready),
    .s_rd_req_addr(s_rd_req_addr),
    .s_rd_req_len(s_rd_req_len),
    .s_rd_req_tag(s_rd_req_tag),
    .m_rd_valid(m_rd_valid),
    .s_wr_req_valid(s_wr_req_valid),
    .s_wr_req_ready(s_wr_req_ready),
    .s_wr_req_addr(s_wr_req_addr),
    .s_wr_req_len(s_wr_req_len),
    .s_wr_req_src(s_wr_req_src),
    .m_wr_next_seq(m_wr_next_seq),
    .m_wr_done_seq(m_wr_done_seq),
    .m_wr_err_valid(m_wr_err_valid),
    .m_wr_err_seq(m_wr_err_seq),
    .m_wr_err_tag(m_wr_err_tag),
    .s_wr_err_ready(s_wr_err_ready),
    .m_ring_rd_valid(m_ring_rd_valid),
    .m_rel_valid(m_rel_valid),
    .m_rel_ready(m_rel_ready),
    .m_rel_handle(m_rel_handle),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .issue_valid(issue_valid),
    .issue_beats(u_wr.host_beats)
);

bind bsr_dma_wdata bsr_dma_wdata_checker u_bsr_dma_wdata_checker (
    .clk(clk),
    .rst(rst),
    .w_push(w_push),
    .w_s_ready(w_s_ready),
    .rel_push(p3_valid_reg && p3_rel_reg),
    .rel_s_ready(rel_s_ready)
);

bind bsr_dma_rd bsr_dma_rd_checker u_bsr_dma_rd_checker (
    .clk(clk),
    .rst(rst),
    .beat_valid(beat_valid_reg),
    .beat_open(beat_lap != issue_lap_reg[beat_id_reg])
);
