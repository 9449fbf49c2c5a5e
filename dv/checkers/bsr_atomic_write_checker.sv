// Atomic target write count on the host write channel

module bsr_atomic_write_checker #(
  parameter integer DATA_W = 512,
  parameter integer ADDR_W = 64
) (
  input wire                clk,
  input wire                rst,
  input wire [ADDR_W-1:0]   m_axi_awaddr,
  input wire                m_axi_awvalid,
  input wire                m_axi_awready,
  input wire [DATA_W/8-1:0] m_axi_wstrb,
  input wire                m_axi_wlast,
  input wire                m_axi_wvalid,
  input wire                m_axi_wready
);
  localparam integer KEEP_W = DATA_W / 8;

  // Targets and the writes each may take, set by the test
  int unsigned     allowed[longint unsigned];
  int unsigned     written[longint unsigned];
  longint unsigned aw_addr_q[$];
  bit [KEEP_W-1:0] w_strb_q[$];
  bit              w_last_q[$];
  int unsigned     beat;
  reg              over_error = 1'b0;

  function automatic void expect_target(longint unsigned addr, int unsigned writes);
    allowed[addr] = writes;
    written[addr] = 0;
  endfunction

  function automatic void add_target_write(longint unsigned addr);
    allowed[addr]++;
  endfunction

  function automatic int unsigned writes_to(longint unsigned addr);
    return written.exists(addr) ? written[addr] : 0;
  endfunction

  // Count the beat against every target whose bytes it strobes
  function automatic bit count_beat(longint unsigned base, bit [KEEP_W-1:0] strb);
    bit over = 0;
    foreach (allowed[t]) begin
      if (t + 8 > base && t < base + KEEP_W) begin
        bit hit = 0;
        for (longint unsigned a = t; a < t + 8; a++)
          if (a >= base && a < base + KEEP_W && strb[a - base]) hit = 1;
        if (hit) begin
          written[t]++;
          if (written[t] > allowed[t]) begin
            $display("%m: atomic target %h written %0d times, %0d allowed", t, written[t], allowed[t]);
            over = 1;
          end
        end
      end
    end
    return over;
  endfunction

  always @(posedge clk) begin
    over_error <= 1'b0;
    if (rst) begin
      aw_addr_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      beat = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_addr_q.push_back(m_axi_awaddr);
      if (m_axi_wvalid && m_axi_wready) begin
        w_strb_q.push_back(m_axi_wstrb);
        w_last_q.push_back(m_axi_wlast);
      end

      // Match beats to bursts in AW order
      while (aw_addr_q.size() != 0 && w_strb_q.size() != 0) begin
        longint unsigned base;
        base = (aw_addr_q[0] & ~longint'(KEEP_W - 1)) + longint'(beat) * KEEP_W;
        if (allowed.size() != 0 && count_beat(base, w_strb_q[0])) over_error <= 1'b1;
        beat++;
        if (w_last_q[0]) begin
          void'(aw_addr_q.pop_front());
          beat = 0;
        end
        void'(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
      end
    end
  end

  a_atomic_once: assert property (@(posedge clk) !over_error)
    else $error("%m: an atomic target was written more often than its atomics execute");

endmodule
