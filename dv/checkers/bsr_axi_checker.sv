// AXI4 master port checker

module bsr_axi_checker #(
  parameter integer DATA_W = 512,
  parameter integer ID_W   = 8,
  parameter integer ADDR_W = 64
) (
  input wire                clk,
  input wire                rst,
  input wire [ID_W-1:0]     m_axi_awid,
  input wire [ADDR_W-1:0]   m_axi_awaddr,
  input wire [7:0]          m_axi_awlen,
  input wire [2:0]          m_axi_awsize,
  input wire [1:0]          m_axi_awburst,
  input wire                m_axi_awvalid,
  input wire                m_axi_awready,
  input wire [DATA_W-1:0]   m_axi_wdata,
  input wire [DATA_W/8-1:0] m_axi_wstrb,
  input wire                m_axi_wlast,
  input wire                m_axi_wvalid,
  input wire                m_axi_wready,
  input wire [ID_W-1:0]     m_axi_bid,
  input wire [1:0]          m_axi_bresp,
  input wire                m_axi_bvalid,
  input wire                m_axi_bready,
  input wire [ID_W-1:0]     m_axi_arid,
  input wire [ADDR_W-1:0]   m_axi_araddr,
  input wire [7:0]          m_axi_arlen,
  input wire [2:0]          m_axi_arsize,
  input wire [1:0]          m_axi_arburst,
  input wire                m_axi_arvalid,
  input wire                m_axi_arready,
  input wire [ID_W-1:0]     m_axi_rid,
  input wire [DATA_W-1:0]   m_axi_rdata,
  input wire [1:0]          m_axi_rresp,
  input wire                m_axi_rlast,
  input wire                m_axi_rvalid,
  input wire                m_axi_rready
);
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer SIZE = $clog2(KEEP_W);

  function automatic bit crosses_4k(logic [ADDR_W-1:0] addr, logic [7:0] len);
    logic [12:0] first;
    first = {1'b0, addr[11:0]} & ~13'(KEEP_W - 1);
    return (first + (13'(len) + 13'd1) * KEEP_W) > 13'h1000;
  endfunction

  // Reset seen for a full cycle
  reg rst_q = 1'b0;
  always @(posedge clk) rst_q <= rst;

  // Burst length bookkeeping
  int unsigned aw_len_q[$];
  int unsigned w_burst_q[$];
  int unsigned w_count;
  int unsigned writes_open;
  int unsigned reads_open[int unsigned];
  reg          wlast_error = 1'b0;
  reg          rid_error = 1'b0;
  reg          bid_error = 1'b0;

  always @(posedge clk) begin
    wlast_error <= 1'b0;
    rid_error <= 1'b0;
    bid_error <= 1'b0;
    if (rst) begin
      aw_len_q.delete();
      w_burst_q.delete();
      w_count = 0;
      writes_open = 0;
      reads_open.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_len_q.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        w_count++;
        if (m_axi_wlast) begin
          w_burst_q.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_len_q.size() != 0 && w_burst_q.size() != 0) begin
        if (w_burst_q[0] != aw_len_q[0] + 1) begin
          $display("%m: W burst of %0d beats for AWLEN %0d", w_burst_q[0], aw_len_q[0]);
          wlast_error <= 1'b1;
        end
        void'(aw_len_q.pop_front());
        void'(w_burst_q.pop_front());
        writes_open++;
      end
      if (aw_len_q.size() > w_burst_q.size() && w_count > aw_len_q[w_burst_q.size()] + 1)
        wlast_error <= 1'b1;

      if (m_axi_bvalid && m_axi_bready) begin
        if (writes_open == 0) bid_error <= 1'b1;
        else writes_open--;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        if (!reads_open.exists(m_axi_rid)) rid_error <= 1'b1;
        else if (m_axi_rlast) begin
          reads_open[m_axi_rid]--;
          if (reads_open[m_axi_rid] == 0) reads_open.delete(m_axi_rid);
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (!reads_open.exists(m_axi_arid)) reads_open[m_axi_arid] = 0;
        reads_open[m_axi_arid]++;
      end
    end
  end

  // Quiet during reset
  a_reset_master: assert property (@(posedge clk) rst && rst_q |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
    else $error("%m: master valid or ready during reset");

  // Valid held until ready
  a_aw_hold: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid) else $error("%m: AWVALID dropped");
  a_w_hold: assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid) else $error("%m: WVALID dropped");
  a_ar_hold: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid) else $error("%m: ARVALID dropped");
  a_b_hold: assert property (@(posedge clk) disable iff (rst)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid) else $error("%m: BVALID dropped");
  a_r_hold: assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid) else $error("%m: RVALID dropped");

  // Payload stable while stalled
  a_aw_stable: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=>
        $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
    else $error("%m: AW payload changed while stalled");
  a_w_stable: assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
    else $error("%m: W payload changed while stalled");
  a_ar_stable: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=>
        $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
    else $error("%m: AR payload changed while stalled");
  a_b_stable: assert property (@(posedge clk) disable iff (rst)
      m_axi_bvalid && !m_axi_bready |=> $stable({m_axi_bid, m_axi_bresp}))
    else $error("%m: B payload changed while stalled");
  a_r_stable: assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && !m_axi_rready |=> $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
    else $error("%m: R payload changed while stalled");

  // Burst shape
  a_aw_shape: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awsize == SIZE && m_axi_awburst == 2'b01)
    else $error("%m: AW size %0d or burst %0d", m_axi_awsize, m_axi_awburst);
  a_ar_shape: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arsize == SIZE && m_axi_arburst == 2'b01)
    else $error("%m: AR size %0d or burst %0d", m_axi_arsize, m_axi_arburst);
  a_aw_4k: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> !crosses_4k(m_axi_awaddr, m_axi_awlen))
    else $error("%m: AW at %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);
  a_ar_4k: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> !crosses_4k(m_axi_araddr, m_axi_arlen))
    else $error("%m: AR at %h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);

  // Bookkeeping results
  a_wlast: assert property (@(posedge clk) !wlast_error)
    else $error("%m: WLAST does not match AWLEN");
  a_rid_known: assert property (@(posedge clk) !rid_error)
    else $error("%m: R beat for an ID with no outstanding read");
  a_b_known: assert property (@(posedge clk) !bid_error)
    else $error("%m: B response with no complete write outstanding");

endmodule
