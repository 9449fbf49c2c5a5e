// AXI memory model for the host master test

module dma_axi_mem #(
    parameter int DATA_W = 512,
    parameter int FAST_LATENCY = 32
) (
    input logic clk,
    input logic rst,
    input logic fast,

    input logic [7:0] awid,
    input logic [63:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    output logic awready,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    output logic wready,
    output logic [7:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input logic bready,
    input logic [7:0] arid,
    input logic [63:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    output logic arready,
    output logic [7:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input logic rready,

    output int errors
);

  localparam int KEEP_W = DATA_W / 8;

  typedef struct {
    logic [7:0] id;
    longint addr;
    int beats;
    int done;
    longint due;
    logic [1:0] resp;
    longint wr_addr[$];
    byte unsigned wr_byte[$];
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } beat_t;

  byte unsigned mem[longint];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  beat_t w_q[$];
  longint now = 0;

  // latency and order knobs set by the test
  int fixed_latency = 0;
  int jitter = 0;
  bit shuffle = 1'b0;

  // The next write whose data completes while slow_next is set answers after
  // slow_latency cycles. Write err_aw, counted from reset, answers SLVERR.
  bit slow_next = 1'b0;
  int slow_latency = 0;
  int err_aw = -1;
  int aw_taken = 0;

  // Bytes never written read as a fixed function of their address.
  function automatic byte unsigned pattern(longint a);
    longint h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h[63:56] ^ a[7:0]);
  endfunction

  function automatic byte unsigned peek(longint a);
    if (mem.exists(a)) return mem[a];
    return pattern(a);
  endfunction

  // Page 14 of every 16 answers DECERR and page 15 SLVERR.
  function automatic logic [1:0] page_resp(longint a);
    case (a[15:12])
      4'hE: return 2'b11;
      4'hF: return 2'b10;
      default: return 2'b00;
    endcase
  endfunction

  // Page 13 of every 16 answers SLVERR on each read beat that holds a 64-byte
  // line whose index in the page is 2 or 3 modulo 8, and OKAY on the others.
  function automatic logic [1:0] beat_resp(longint a);
    for (longint line = a >> 6; line < (a + KEEP_W) >> 6; line++) begin
      if (a[15:12] == 4'hD && line[2:1] == 2'b01) return 2'b10;
    end
    return 2'b00;
  endfunction

  function automatic longint latency();
    if (fixed_latency != 0) return fixed_latency + $urandom_range(0, jitter);
    if (fast) return FAST_LATENCY;
    return $urandom_range(2, 60);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Indexes of due bursts that are the oldest of their ID. AXI returns
  // responses of one ID in request order, so only these may answer next.
  function automatic void heads_due(ref burst_t q[$], ref int due[$]);
    bit [255:0] seen;
    seen = '0;
    for (int i = 0; i < q.size(); i++) begin
      if (!seen[q[i].id] && q[i].due <= now) due.push_back(i);
      seen[q[i].id] = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    if (rst) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      errors  <= 0;
      aw_taken = 0;
    end else begin
      // take addresses
      if (arvalid && arready) begin
        if (arburst != 2'b01 || arsize != $clog2(KEEP_W)) begin
          $display("ERROR: mem: AR burst %0d size %0d", arburst, arsize);
          errors <= errors + 1;
        end
        begin
          burst_t ar;
          ar.id = arid;
          ar.addr = araddr;
          ar.beats = int'(arlen) + 1;
          ar.done = 0;
          ar.due = now + latency();
          ar.resp = page_resp(araddr);
          rd_q.push_back(ar);
        end
      end
      if (awvalid && awready) begin
        if (awburst != 2'b01 || awsize != $clog2(KEEP_W)) begin
          $display("ERROR: mem: AW burst %0d size %0d", awburst, awsize);
          errors <= errors + 1;
        end
        begin
          burst_t aw;
          aw.id = awid;
          aw.addr = awaddr;
          aw.beats = int'(awlen) + 1;
          aw.done = 0;
          aw.due = 0;
          aw.resp = (aw_taken == err_aw) ? 2'b10 : page_resp(awaddr);
          aw_q.push_back(aw);
          aw_taken++;
        end
      end
      if (wvalid && wready) begin
        w_q.push_back('{wdata, wstrb, wlast});
      end

      // collect write beats in their bursts in AW order
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        beat_t  beat;
        longint base;
        beat = w_q.pop_front();
        base = aw_q[0].addr + longint'(aw_q[0].done) * KEEP_W;
        for (int lane = 0; lane < KEEP_W; lane++) begin
          if (beat.strb[lane]) begin
            aw_q[0].wr_addr.push_back(base + lane);
            aw_q[0].wr_byte.push_back(beat.data[8*lane+:8]);
          end
        end
        aw_q[0].done++;
        if (beat.last != (aw_q[0].done == aw_q[0].beats)) begin
          $display("ERROR: mem: WLAST %0b on beat %0d of %0d", beat.last, aw_q[0].done,
                   aw_q[0].beats);
          errors <= errors + 1;
        end
        if (aw_q[0].done == aw_q[0].beats) begin
          burst_t b;
          b = aw_q.pop_front();
          b.due = now + (slow_next ? slow_latency : latency());
          slow_next = 1'b0;
          b_q.push_back(b);
        end
      end

      // Send one write response, any ID, oldest first within an ID. A write
      // becomes visible with its response, so writes of one ID land in
      // issue order and writes of different IDs in any order.
      if (!bvalid || bready) begin
        int pick;
        pick = -1;
        bvalid <= 1'b0;
        if (fast || chance(70)) begin
          automatic int due[$];
          heads_due(b_q, due);
          if (due.size() != 0)
            pick = (fast && !shuffle) ? due[0] : due[$urandom_range(0, due.size()-1)];
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid <= b_q[pick].id;
          bresp <= b_q[pick].resp;
          if (b_q[pick].resp == 2'b00) begin
            foreach (b_q[pick].wr_addr[k]) mem[b_q[pick].wr_addr[k]] = b_q[pick].wr_byte[k];
          end
          b_q.delete(pick);
        end
      end

      // send one read beat, interleaved across IDs, in order within an ID
      if (!rvalid || rready) begin
        int pick;
        pick = -1;
        rvalid <= 1'b0;
        if (fast || chance(80)) begin
          automatic int due[$];
          heads_due(rd_q, due);
          if (due.size() != 0)
            pick = (fast && !shuffle) ? due[0] : due[$urandom_range(0, due.size()-1)];
        end
        if (pick >= 0) begin
          logic [DATA_W-1:0] data;
          longint base;
          base = rd_q[pick].addr + longint'(rd_q[pick].done) * KEEP_W;
          for (int lane = 0; lane < KEEP_W; lane++) data[8*lane+:8] = peek(base + lane);
          rvalid <= 1'b1;
          rid <= rd_q[pick].id;
          rdata <= data;
          // DECERR comes on the first beat only, SLVERR on every beat
          if (rd_q[pick].resp == 2'b00) rresp <= beat_resp(base);
          else if (rd_q[pick].resp == 2'b11 && rd_q[pick].done != 0) rresp <= 2'b00;
          else rresp <= rd_q[pick].resp;
          rd_q[pick].done++;
          rlast <= rd_q[pick].done == rd_q[pick].beats;
          if (rd_q[pick].done == rd_q[pick].beats) rd_q.delete(pick);
        end
      end

      // ready patterns
      awready <= fast || chance(70);
      wready  <= fast || chance(75);
      arready <= fast || chance(70);
    end
  end

endmodule
