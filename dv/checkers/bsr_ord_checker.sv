// Outstanding Reads and Atomics against ORD

module bsr_ord_checker #(
  parameter integer DATA_W = 512
) (
  input wire                clk,
  input wire                rst,
  input wire [DATA_W-1:0]   tx_tdata,
  input wire [DATA_W/8-1:0] tx_tkeep,
  input wire                tx_tlast,
  input wire                tx_tvalid,
  input wire                tx_tready,
  input wire [DATA_W-1:0]   rx_tdata,
  input wire [DATA_W/8-1:0] rx_tkeep,
  input wire                rx_tlast,
  input wire                rx_tuser,
  input wire                rx_tvalid,
  input wire                rx_tready
);
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer HEAD_BYTES = 128;

  typedef struct {
    bit [23:0] first;
    bit [23:0] last;
  } range_t;

  // QPs under watch, keyed by the peer's QPN that requests carry
  int unsigned limit[int unsigned];
  int unsigned pmtu[int unsigned];
  int unsigned remote_of[int unsigned];
  range_t      pending[int unsigned][$];
  bit [23:0]   next_psn[int unsigned];
  int unsigned most[int unsigned];
  int unsigned violations;
  int unsigned new_requests;

  function automatic void watch_qp(int unsigned local_qpn, int unsigned remote_qpn, int unsigned ord,
                                   int unsigned pmtu_bytes);
    limit[remote_qpn] = ord;
    pmtu[remote_qpn] = pmtu_bytes;
    remote_of[local_qpn] = remote_qpn;
    pending[remote_qpn] = {};
    next_psn.delete(remote_qpn);
    most[remote_qpn] = 0;
  endfunction

  function automatic int unsigned most_outstanding(int unsigned remote_qpn);
    return most.exists(remote_qpn) ? most[remote_qpn] : 0;
  endfunction

  function automatic bit psn_le(bit [23:0] a, bit [23:0] b);
    bit [23:0] diff;
    diff = b - a;
    return !diff[23];
  endfunction

  // BTH offset, or -1 for a frame that is not RoCEv2
  function automatic int bth_offset(byte unsigned h[HEAD_BYTES]);
    int l3;
    int udp;
    int ethertype;
    l3 = 14;
    ethertype = {h[12], h[13]};
    if (ethertype == 16'h8100) begin
      l3 = 18;
      ethertype = {h[16], h[17]};
    end
    if (ethertype == 16'h0800) begin
      if (h[l3+9] != 8'd17) return -1;
      udp = l3 + 4 * (h[l3] & 8'h0F);
    end else if (ethertype == 16'h86DD) begin
      if (h[l3+6] != 8'd17) return -1;
      udp = l3 + 40;
    end else begin
      return -1;
    end
    if ({h[udp+2], h[udp+3]} != 16'd4791) return -1;
    return udp + 8;
  endfunction

  // Count a new Read or Atomic. A request below the next new PSN is a resend,
  // which is not counted again even when the checker already saw its last response.
  function automatic void take_request(byte unsigned h[HEAD_BYTES]);
    int b;
    bit [7:0] opcode;
    int unsigned qpn;
    bit [23:0] psn;
    bit [31:0] length;
    int unsigned packets;
    range_t r;
    b = bth_offset(h);
    if (b < 0) return;
    opcode = h[b];
    if (opcode > 8'h14 || (opcode >= 8'h0D && opcode <= 8'h12)) return;
    qpn = {h[b+5], h[b+6], h[b+7]};
    psn = {h[b+9], h[b+10], h[b+11]};
    if (!limit.exists(qpn)) return;
    if (next_psn.exists(qpn) && !psn_le(next_psn[qpn], psn)) return;

    packets = 1;
    if (opcode == 8'h0C) begin
      length = {h[b+24], h[b+25], h[b+26], h[b+27]};
      packets = (length + pmtu[qpn] - 1) / pmtu[qpn];
      if (packets == 0) packets = 1;
    end
    next_psn[qpn] = psn + packets;
    if (opcode != 8'h0C && opcode != 8'h13 && opcode != 8'h14) return;

    r.first = psn;
    r.last = psn + packets - 1;
    pending[qpn].push_back(r);
    new_requests++;
    if (pending[qpn].size() > most[qpn]) most[qpn] = pending[qpn].size();
    a_ord: assert (pending[qpn].size() <= limit[qpn])
    else begin
      violations++;
      $error("%m: %0d Reads and Atomics outstanding to QP %0h with ORD %0d, the newest at PSN %h",
             pending[qpn].size(), qpn, limit[qpn], psn);
    end
  endfunction

  // The last response of a Read, or an Atomic Acknowledge, ends every range up to its PSN
  function automatic void take_response(byte unsigned h[HEAD_BYTES]);
    int b;
    bit [7:0] opcode;
    int unsigned local_qpn;
    int unsigned qpn;
    bit [23:0] psn;
    b = bth_offset(h);
    if (b < 0) return;
    opcode = h[b];
    if (opcode != 8'h0F && opcode != 8'h10 && opcode != 8'h12) return;
    local_qpn = {h[b+5], h[b+6], h[b+7]};
    if (!remote_of.exists(local_qpn)) return;
    qpn = remote_of[local_qpn];
    psn = {h[b+9], h[b+10], h[b+11]};
    while (pending[qpn].size() != 0 && psn_le(pending[qpn][0].last, psn)) void'(pending[qpn].pop_front());
  endfunction

  // Collect the first bytes of every frame on each stream
  byte unsigned tx_head[HEAD_BYTES];
  byte unsigned rx_head[HEAD_BYTES];
  int unsigned  tx_fill;
  int unsigned  rx_fill;

  always @(posedge clk) begin
    if (rst) begin
      tx_fill = 0;
      rx_fill = 0;
      foreach (pending[q]) pending[q] = {};
      next_psn.delete();
    end else begin
      if (tx_tvalid && tx_tready) begin
        for (int i = 0; i < KEEP_W; i++)
          if (tx_fill + i < HEAD_BYTES) tx_head[tx_fill+i] = tx_tdata[8*i+:8];
        tx_fill += KEEP_W;
        if (tx_tlast) begin
          take_request(tx_head);
          tx_fill = 0;
        end
      end
      if (rx_tvalid && rx_tready) begin
        for (int i = 0; i < KEEP_W; i++)
          if (rx_fill + i < HEAD_BYTES) rx_head[rx_fill+i] = rx_tdata[8*i+:8];
        rx_fill += KEEP_W;
        if (rx_tlast) begin

          // Take no frame that the MAC marked bad, because the engine drops it
          if (!rx_tuser) take_response(rx_head);
          rx_fill = 0;
        end
      end
    end
  end

endmodule
