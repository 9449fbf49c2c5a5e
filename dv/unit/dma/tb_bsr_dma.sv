// Host master test

`include "bsr_defs.vh"

module tb_bsr_dma;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam int BUF_AW = `BSR_BUF_AW;
  localparam int RING_BYTES = 1 << BUF_AW;
  localparam int RING_BEATS = RING_BYTES / KEEP_W;
  localparam int NRD = 9;
  localparam int NWR = 6;
  localparam longint RD_BASE = 64'h0000_0001_0000_0000;
  localparam longint WR_BASE = 64'h0000_0002_0000_0000;
  localparam int WR_SPAN = 64 * 1024;
  localparam int RD_SPAN = 1024 * 1024;

  // client modes
  localparam int MODE_RANDOM = 0;
  localparam int MODE_READ_STREAM = 1;
  localparam int MODE_RING_STREAM = 2;
  localparam int MODE_INLINE_STREAM = 3;
  localparam int MODE_RELEASE_BURST = 4;
  localparam int MODE_SHORT_READ = 5;
  localparam int MODE_FIXED_READ = 6;
  localparam int MODE_SCRIPT = 7;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic fast;
  longint cycle = 0;
  int errors;

  always #1 clk = ~clk;

  // DUT ports
  logic [NRD-1:0] s_rd_req_valid;
  logic [NRD-1:0] s_rd_req_ready;
  logic [NRD*64-1:0] s_rd_req_addr;
  logic [NRD*13-1:0] s_rd_req_len;
  logic [NRD*8-1:0] s_rd_req_tag;
  logic [NRD-1:0] m_rd_valid;
  logic [DATA_W-1:0] m_rd_data;
  logic [7:0] m_rd_tag;
  logic m_rd_last;
  logic m_rd_err;
  logic m_rd_beat_err;
  logic [NWR-1:0] s_wr_req_valid;
  logic [NWR-1:0] s_wr_req_ready;
  logic [NWR*64-1:0] s_wr_req_addr;
  logic [NWR*13-1:0] s_wr_req_len;
  logic [NWR-1:0] s_wr_req_src;
  logic [NWR*DATA_W-1:0] s_wr_req_data;
  logic [NWR*BUF_AW-1:0] s_wr_req_ring;
  logic [NWR*9-1:0] s_wr_req_handle;
  logic [NWR-1:0] s_wr_req_release;
  logic [NWR*8-1:0] s_wr_req_tag;
  logic [15:0] m_wr_next_seq;
  logic [15:0] m_wr_done_seq;
  logic [NWR-1:0] m_wr_err_valid;
  logic [15:0] m_wr_err_seq;
  logic [7:0] m_wr_err_tag;
  logic [NWR-1:0] s_wr_err_ready;
  logic m_ring_rd_valid;
  logic [BUF_AW-BEAT_LOG2-1:0] m_ring_rd_addr;
  logic [DATA_W-1:0] s_ring_rd_data;
  logic m_rel_valid;
  logic m_rel_ready;
  logic [8:0] m_rel_handle;
  logic [7:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [KEEP_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [7:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [7:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  int mem_errors;

  bsr_dma u_dut (
      .clk(clk),
      .rst(rst),
      .s_rd_req_valid(s_rd_req_valid),
      .s_rd_req_ready(s_rd_req_ready),
      .s_rd_req_addr(s_rd_req_addr),
      .s_rd_req_len(s_rd_req_len),
      .s_rd_req_tag(s_rd_req_tag),
      .m_rd_valid(m_rd_valid),
      .m_rd_data(m_rd_data),
      .m_rd_tag(m_rd_tag),
      .m_rd_last(m_rd_last),
      .m_rd_err(m_rd_err),
      .m_rd_beat_err(m_rd_beat_err),
      .s_wr_req_valid(s_wr_req_valid),
      .s_wr_req_ready(s_wr_req_ready),
      .s_wr_req_addr(s_wr_req_addr),
      .s_wr_req_len(s_wr_req_len),
      .s_wr_req_src(s_wr_req_src),
      .s_wr_req_data(s_wr_req_data),
      .s_wr_req_ring(s_wr_req_ring),
      .s_wr_req_handle(s_wr_req_handle),
      .s_wr_req_release(s_wr_req_release),
      .s_wr_req_tag(s_wr_req_tag),
      .m_wr_next_seq(m_wr_next_seq),
      .m_wr_done_seq(m_wr_done_seq),
      .m_wr_err_valid(m_wr_err_valid),
      .m_wr_err_seq(m_wr_err_seq),
      .m_wr_err_tag(m_wr_err_tag),
      .s_wr_err_ready(s_wr_err_ready),
      .m_ring_rd_valid(m_ring_rd_valid),
      .m_ring_rd_addr(m_ring_rd_addr),
      .s_ring_rd_data(s_ring_rd_data),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready)
  );

  dma_axi_mem #(
      .DATA_W(DATA_W)
  ) u_mem (
      .clk(clk),
      .rst(rst),
      .fast(fast),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .errors(mem_errors)
  );

  // scenario controls
  int rd_left[NRD];
  int wr_left[NWR];
  int rd_mode[NRD];
  int wr_mode[NWR];
  int rd_limit[NRD];
  int rd_outstanding[NRD];
  int rd_tag_span[NRD];
  int wr_stream_count[NWR];
  int wr_err_at;
  bit err_hold;
  bit preload;
  longint wr_region;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic bit bad_page(longint a);
    return a[15:13] == 3'b111;
  endfunction

  // Each read beat has its own response: DECERR pages fail the first beat,
  // SLVERR pages every beat, and page 13 the beats of lines 2 and 3 of eight.
  function automatic bit beat_bad(longint beat_addr, int beat);
    if (beat_addr[15:12] == 4'hE) return beat == 0;
    if (beat_addr[15:12] == 4'hF) return 1'b1;
    return u_mem.beat_resp(beat_addr) != 2'b00;
  endfunction

  // fixed reads and the error flags of their beats
  typedef struct {
    longint addr;
    int len;
  } fixed_read_t;

  fixed_read_t fixed_reads[NRD][$];
  string beat_flags[NRD];
  string request_flags[NRD];

  // receive ring with its two-cycle read
  byte unsigned ring[RING_BYTES];
  logic ring_d1_valid;
  logic [BUF_AW-BEAT_LOG2-1:0] ring_d1_addr;

  initial begin
    for (int i = 0; i < RING_BYTES; i++) ring[i] = byte'($urandom);
  end

  always @(posedge clk) begin
    ring_d1_valid <= m_ring_rd_valid;
    ring_d1_addr  <= m_ring_rd_addr;
    if (ring_d1_valid) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        s_ring_rd_data[8*lane+:8] <= ring[int'(ring_d1_addr)*KEEP_W+lane];
      end
    end else begin
      s_ring_rd_data <= 'x;
    end
  end

  // scripted writes, offered in order
  typedef struct {
    longint addr;
    int len;
    bit ring_src;
    int ring_off;
    logic [DATA_W-1:0] data;
  } wr_script_t;

  wr_script_t wr_script[NWR][$];

  // reference state of the write path
  typedef struct {
    int client;
    logic [7:0] tag;
    bit bad;
    longint addr;
  } wr_info_t;

  typedef struct {
    logic [8:0] handle;
    longint earliest;
  } rel_t;

  typedef struct {
    int beat;
    bit release_here;
    logic [8:0] handle;
  } ring_read_t;

  byte unsigned ref_mem[longint];
  wr_info_t wr_info[int];
  bit complete[int];
  bit err_reported[int];
  int aw_seqs[256][$];
  int wr_accepted;
  int aw_count;
  int done_seen;
  int rd_accepted;
  int rd_finished;
  int wr_errors_expected;
  int wr_errors_seen;
  ring_read_t ring_exp[$];
  rel_t rel_exp[$];

  // read clients
  typedef struct {
    longint addr;
    int len;
    int beats;
    int seen;
    bit failed;
  } rd_exp_t;

  for (genvar c = 0; c < NRD; c++) begin : g_rd

    logic valid_r;
    logic [63:0] addr_r;
    logic [12:0] len_r;
    logic [7:0] tag_r;
    rd_exp_t pending[int][$];
    int open_reads;
    int tag_turn;
    longint stream_addr;

    assign s_rd_req_valid[c] = valid_r;
    assign s_rd_req_addr[c*64+:64] = addr_r;
    assign s_rd_req_len[c*13+:13] = len_r;
    assign s_rd_req_tag[c*8+:8] = tag_r;

    task automatic make_request();
      int len;
      int page_off;
      longint page;
      logic [7:0] tag;
      if (rd_mode[c] == MODE_FIXED_READ) begin
        fixed_read_t f;
        f = fixed_reads[c].pop_front();
        len = f.len;
        page_off = int'(f.addr % 4096);
        page = f.addr - RD_BASE - longint'(page_off);
      end else if (rd_mode[c] == MODE_READ_STREAM) begin
        len = 4096;
        page_off = 0;
        while (bad_page(RD_BASE + stream_addr)) stream_addr = (stream_addr + 4096) % RD_SPAN;
        page = stream_addr;
        stream_addr = (stream_addr + 4096) % RD_SPAN;
      end else begin
        if (rd_mode[c] == MODE_SHORT_READ) len = $urandom_range(1, 2 * KEEP_W);
        else len = chance(30) ? $urandom_range(1, 128) : $urandom_range(1, 4096);
        page_off = $urandom_range(0, 4096 - len);
        page = longint'($urandom_range(0, RD_SPAN / 4096 - 1)) * 4096;
      end
      // a shared tag may have several reads open, whose data returns in order
      if (rd_tag_span[c] != 0) begin
        tag = 8'(tag_turn % rd_tag_span[c]);
        tag_turn++;
      end else do tag = 8'($urandom); while (pending.exists(int'(tag)));
      addr_r  <= RD_BASE + page + page_off;
      len_r   <= 13'(len);
      tag_r   <= tag;
      valid_r <= 1'b1;
      rd_left[c]--;
    endtask

    always @(posedge clk) begin
      if (rst) begin
        pending.delete();
        open_reads = 0;
        tag_turn = 0;
        rd_outstanding[c] = 0;
        stream_addr = 0;
        if (!preload) valid_r <= 1'b0;
        else if (!valid_r && rd_left[c] > 0) make_request();
      end else begin
        // record an accepted request
        if (valid_r && s_rd_req_ready[c]) begin
          rd_exp_t e;
          e.addr = addr_r;
          e.len = len_r;
          e.beats = ((int'(addr_r[BEAT_LOG2-1:0]) + e.len - 1) >> BEAT_LOG2) + 1;
          e.seen = 0;
          e.failed = 1'b0;
          pending[int'(tag_r)].push_back(e);
          open_reads++;
          valid_r <= 1'b0;
          rd_accepted++;
        end

        // check a routed beat
        if (m_rd_valid[c]) begin
          if (!pending.exists(int'(m_rd_tag))) begin
            $display("ERROR: read client %0d: beat for unknown tag %0d", c, m_rd_tag);
            errors++;
          end else begin
            rd_exp_t e;
            longint base;
            bit bad;
            e = pending[int'(m_rd_tag)][0];
            base = (e.addr & ~longint'(KEEP_W - 1)) + longint'(e.seen) * KEEP_W;
            bad = beat_bad(base, e.seen);
            e.failed |= bad;
            if (m_rd_beat_err != bad || m_rd_err != e.failed) begin
              $display(
                  "ERROR: read client %0d tag %0d beat %0d: beat err %0b, err %0b, expected %0b %0b",
                  c, m_rd_tag, e.seen, m_rd_beat_err, m_rd_err, bad, e.failed);
              errors++;
            end
            if (rd_mode[c] == MODE_FIXED_READ) begin
              beat_flags[c] = {beat_flags[c], m_rd_beat_err ? "1" : "0", m_rd_last ? " " : ""};
              request_flags[c] = {request_flags[c], m_rd_err ? "1" : "0", m_rd_last ? " " : ""};
            end
            if (!bad) begin
              for (int lane = 0; lane < KEEP_W; lane++) begin
                longint a;
                a = base + lane;
                if (a >= e.addr && a < e.addr + e.len && m_rd_data[8*lane+:8] != u_mem.pattern(
                        a
                    )) begin
                  $display("ERROR: read client %0d tag %0d: byte %0h is %02h, expected %02h", c,
                           m_rd_tag, a, m_rd_data[8*lane+:8], u_mem.pattern(a));
                  errors++;
                  break;
                end
              end
            end
            e.seen++;
            if (m_rd_last != (e.seen == e.beats)) begin
              $display("ERROR: read client %0d tag %0d: last %0b on beat %0d of %0d", c, m_rd_tag,
                       m_rd_last, e.seen, e.beats);
              errors++;
            end
            if (e.seen == e.beats) begin
              void'(pending[int'(m_rd_tag)].pop_front());
              if (pending[int'(m_rd_tag)].size() == 0) pending.delete(int'(m_rd_tag));
              open_reads--;
              rd_finished++;
            end else begin
              pending[int'(m_rd_tag)][0] = e;
            end
          end
        end

        rd_outstanding[c] = open_reads;

        // offer the next request
        if ((!valid_r || s_rd_req_ready[c]) && rd_left[c] > 0 && open_reads < rd_limit[c] &&
            (rd_mode[c] != MODE_RANDOM || chance(
                40
            ))) begin
          make_request();
        end
      end
    end
  end

  // write clients
  for (genvar c = 0; c < NWR; c++) begin : g_wr
    logic valid_r;
    logic [63:0] addr_r;
    logic [12:0] len_r;
    logic src_r;
    logic [DATA_W-1:0] data_r;
    logic [BUF_AW-1:0] ring_r;
    logic [8:0] handle_r;
    logic release_r;
    logic [7:0] tag_r;
    logic err_ready_r;
    longint stream_addr;

    assign s_wr_req_valid[c] = valid_r;
    assign s_wr_req_addr[c*64+:64] = addr_r;
    assign s_wr_req_len[c*13+:13] = len_r;
    assign s_wr_req_src[c] = src_r;
    assign s_wr_req_data[c*DATA_W+:DATA_W] = data_r;
    assign s_wr_req_ring[c*BUF_AW+:BUF_AW] = ring_r;
    assign s_wr_req_handle[c*9+:9] = handle_r;
    assign s_wr_req_release[c] = release_r;
    assign s_wr_req_tag[c*8+:8] = tag_r;
    assign s_wr_err_ready[c] = err_ready_r;

    task automatic make_request();
      int len;
      int lane;
      longint addr;
      logic [DATA_W-1:0] data;
      bit ring_src;
      int ring_off;
      for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
      ring_src = 1'b0;
      ring_off = $urandom_range(0, RING_BYTES - 1);
      case (wr_mode[c])
        MODE_SCRIPT: begin
          wr_script_t w;
          w = wr_script[c].pop_front();
          addr = w.addr;
          len = w.len;
          ring_src = w.ring_src;
          ring_off = w.ring_off;
          data = w.data;
        end
        MODE_RING_STREAM: begin
          ring_src = 1'b1;
          len = 4096;
          while (bad_page(wr_region + stream_addr)) stream_addr = (stream_addr + 4096) % WR_SPAN;
          addr = wr_region + stream_addr;
          stream_addr = (stream_addr + 4096) % WR_SPAN;
          ring_off = $urandom_range(0, RING_BEATS - 1) * KEEP_W;
        end
        MODE_INLINE_STREAM: begin
          len = KEEP_W;
          while (bad_page(wr_region + stream_addr)) stream_addr = (stream_addr + 4096) % WR_SPAN;
          addr = wr_region + stream_addr;
          stream_addr = (stream_addr + KEEP_W) % WR_SPAN;
          wr_stream_count[c]++;
        end
        MODE_RELEASE_BURST: begin
          ring_src = 1'b1;
          len = $urandom_range(1, KEEP_W);
          addr = wr_region + longint'($urandom_range(0, WR_SPAN / 4096 - 1)) * 4096;
          while (bad_page(addr)) addr = addr + 4096;
        end
        default: begin
          ring_src = chance(60);
          if (ring_src) begin
            int page_off;
            len = chance(30) ? $urandom_range(1, 2 * KEEP_W) : $urandom_range(1, 4096);
            page_off = $urandom_range(0, 4096 - len);
            addr = wr_region + longint'($urandom_range(0, WR_SPAN / 4096 - 1)) * 4096 + page_off;
          end else begin
            lane = $urandom_range(0, KEEP_W - 1);
            len  = $urandom_range(1, KEEP_W - lane);
            addr = wr_region + longint'($urandom_range(0, WR_SPAN / KEEP_W - 1)) * KEEP_W + lane;
          end
        end
      endcase
      addr_r <= addr;
      len_r <= 13'(len);
      src_r <= ring_src;
      data_r <= data;
      ring_r <= BUF_AW'(ring_off);
      handle_r <= 9'($urandom);
      release_r <= ring_src && (wr_mode[c] == MODE_RELEASE_BURST || chance(50));
      tag_r <= 8'($urandom);
      valid_r <= 1'b1;
      wr_left[c]--;
    endtask

    always @(posedge clk) begin
      if (rst) begin
        err_ready_r <= 1'b0;
        stream_addr = 0;
        if (!preload) valid_r <= 1'b0;
        else if (!valid_r && wr_left[c] > 0) make_request();
      end else begin
        // apply an accepted write to the reference image
        if (valid_r && s_wr_req_ready[c]) begin
          wr_info_t info;
          int seq;
          seq = wr_accepted;
          if (m_wr_next_seq != 16'(seq)) begin
            $display("ERROR: write client %0d: next_seq %0d, expected %0d", c, m_wr_next_seq,
                     16'(seq));
            errors++;
          end
          info.client = c;
          info.tag = tag_r;
          info.bad = bad_page(addr_r) || seq == wr_err_at;
          info.addr = addr_r;
          wr_info[seq] = info;
          if (info.bad) wr_errors_expected++;
          if (!info.bad) begin
            for (int i = 0; i < len_r; i++) begin
              if (src_r) begin
                ref_mem[addr_r+i] = ring[(int'(ring_r)+i)%RING_BYTES];
              end else begin
                ref_mem[addr_r+i] = data_r[8*(int'(addr_r[BEAT_LOG2-1:0])+i)+:8];
              end
            end
          end
          if (src_r) begin
            int first;
            int beats;
            first = int'(ring_r) >> BEAT_LOG2;
            beats = ((int'(ring_r[BEAT_LOG2-1:0]) + int'(len_r) - 1) >> BEAT_LOG2) + 1;
            for (int b = 0; b < beats; b++) begin
              ring_exp.push_back('{(first + b) % RING_BEATS, release_r && b == beats - 1, handle_r
                                 });
            end
          end
          wr_accepted++;
          valid_r <= 1'b0;
        end

        // take an error report
        if (m_wr_err_valid[c] && err_ready_r) begin
          int seq;
          seq = done_seen + int'(16'(m_wr_err_seq - 16'(done_seen)));
          if (!wr_info.exists(
                  seq
              ) || wr_info[seq].client != c || !wr_info[seq].bad ||
                  wr_info[seq].tag != m_wr_err_tag || err_reported.exists(
                  seq
              )) begin
            $display("ERROR: write client %0d: unexpected error report seq %0d tag %0d", c, seq,
                     m_wr_err_tag);
            errors++;
          end
          err_reported[seq] = 1'b1;
          complete[seq] = 1'b1;
          wr_errors_seen++;
        end
        err_ready_r <= !err_hold && chance(30);

        // offer the next write
        if ((!valid_r || s_wr_req_ready[c]) && wr_left[c] > 0 &&
            (wr_mode[c] != MODE_SCRIPT || wr_script[c].size() != 0) &&
            (wr_mode[c] != MODE_RANDOM || chance(
                40
            ))) begin
          make_request();
        end
      end
    end
  end

  // AW, B and done-number monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      wr_info.delete();
      ref_mem.delete();
      complete.delete();
      err_reported.delete();
      ring_exp.delete();
      rel_exp.delete();
      wr_accepted = 0;
      aw_count = 0;
      foreach (aw_seqs[id]) aw_seqs[id].delete();
      done_seen = 0;
      wr_errors_expected = 0;
      wr_errors_seen = 0;
      if ((|s_rd_req_ready) || (|s_wr_req_ready) || arvalid || awvalid || wvalid || bready ||
          rready || (|m_rd_valid) || (|m_wr_err_valid) || m_ring_rd_valid || m_rel_valid) begin
        $display("ERROR: handshake signal high during reset");
        errors++;
      end
    end else begin
      if ($countones(s_wr_req_valid & s_wr_req_ready) > 1) begin
        $display("ERROR: two writes accepted in one cycle");
        errors++;
      end

      // the AWID is bits 19 to 12 of the address
      if (awvalid && awready) begin
        if (awid != awaddr[19:12]) begin
          $display("ERROR: AWID %0d for write %0d at %0h", awid, aw_count, awaddr);
          errors++;
        end
        aw_seqs[awid].push_back(aw_count);
        aw_count++;
      end

      // B responses of one ID answer its writes in AW order
      if (bvalid && bready) begin
        int seq;
        seq = aw_seqs[bid].size() != 0 ? aw_seqs[bid].pop_front() : -1;
        if (!wr_info.exists(seq) || (bresp != 2'b00) != wr_info[seq].bad) begin
          $display("ERROR: B for write %0d resp %0d unexpected", seq, bresp);
          errors++;
        end else if (bresp == 2'b00) begin
          complete[seq] = 1'b1;
        end
      end

      // the done number passes only completed writes
      if (m_wr_done_seq != 16'(done_seen)) begin
        int next_done;
        next_done = done_seen + int'(16'(m_wr_done_seq - 16'(done_seen)));
        for (int s = done_seen; s < next_done; s++) begin
          if (!complete.exists(s)) begin
            $display("ERROR: done number %0d passed write %0d before its completion",
                     m_wr_done_seq, s);
            errors++;
            break;
          end
        end
        done_seen = next_done;
      end
    end
  end

  // ring reads follow the accepted ring writes
  always @(posedge clk) begin
    if (!rst && m_ring_rd_valid) begin
      ring_read_t r;
      if (ring_exp.size() == 0) begin
        $display("ERROR: unexpected ring read of beat %0d", m_ring_rd_addr);
        errors++;
      end else begin
        r = ring_exp.pop_front();
        if (int'(m_ring_rd_addr) != r.beat) begin
          $display("ERROR: ring read of beat %0d, expected %0d", m_ring_rd_addr, r.beat);
          errors++;
        end
        if (r.release_here) rel_exp.push_back('{r.handle, cycle + 2});
      end
    end
  end

  // handle releases
  int rel_stall = 0;
  bit rel_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      m_rel_ready <= 1'b0;
    end else begin
      if (m_rel_valid && m_rel_ready) begin
        rel_t r;
        if (rel_exp.size() == 0) begin
          $display("ERROR: unexpected release of handle %0d", m_rel_handle);
          errors++;
        end else begin
          r = rel_exp.pop_front();
          if (r.handle != m_rel_handle || cycle < r.earliest) begin
            $display("ERROR: release of handle %0d at %0d, expected %0d after %0d", m_rel_handle,
                     cycle, r.handle, r.earliest);
            errors++;
          end
        end
      end
      // long stalls now and then fill the release queue
      if (rel_stall > 0) rel_stall <= rel_stall - 1;
      else if (!fast && chance(2)) rel_stall <= 40;
      m_rel_ready <= !rel_hold && (fast || (rel_stall == 0 && chance(60)));
    end
  end

  // beat counters for the rate measurement
  longint r_beats = 0;
  longint w_beats = 0;

  always @(posedge clk) begin
    if (rvalid && rready) r_beats <= r_beats + 1;
    if (wvalid && wready) w_beats <= w_beats + 1;
  end

  // peak of writes in flight and reads in flight per client
  int wr_in_flight_peak = 0;
  int both_read_cycles = 0;
  int rd_peak[NRD];

  always @(posedge clk) begin
    if (!rst) begin
      if (int'(16'(m_wr_next_seq - m_wr_done_seq)) > wr_in_flight_peak) begin
        wr_in_flight_peak <= int'(16'(m_wr_next_seq - m_wr_done_seq));
      end
      if (rd_outstanding[3] >= 320 && rd_outstanding[2] >= 128) begin
        both_read_cycles <= both_read_cycles + 1;
      end
      for (int c = 0; c < NRD; c++) begin
        if (rd_outstanding[c] > rd_peak[c]) rd_peak[c] <= rd_outstanding[c];
      end
    end
  end

  // compare host memory with the reference image
  task automatic check_memory(string name);
    int compared;
    int bad;
    compared = 0;
    bad = 0;
    foreach (u_mem.mem[a]) begin
      if (a >= wr_region && a < wr_region + WR_SPAN) begin
        if (!ref_mem.exists(a) || ref_mem[a] != u_mem.mem[a]) begin
          if (bad < 5) begin
            $display("ERROR: %s: host byte %0h is %02h, reference %s", name, a, u_mem.mem[a],
                     ref_mem.exists(a) ? $sformatf("%02h", ref_mem[a]) : "unwritten");
          end
          bad++;
        end
      end
    end
    foreach (ref_mem[a]) begin
      compared++;
      if (!u_mem.mem.exists(a)) begin
        if (bad < 5) $display("ERROR: %s: host byte %0h never written", name, a);
        bad++;
      end
    end
    errors += bad;
    $display("%s: %0d written bytes compared, %0d mismatches", name, compared, bad);
  endtask

  task automatic set_all(int rd_count, int wr_count);
    for (int c = 0; c < NRD; c++) begin
      rd_left[c] = rd_count;
      rd_mode[c] = MODE_RANDOM;
      rd_limit[c] = (c == 2) ? 128 : 16;
      rd_tag_span[c] = 0;
    end
    for (int c = 0; c < NWR; c++) begin
      wr_left[c] = wr_count;
      wr_mode[c] = MODE_RANDOM;
      wr_stream_count[c] = 0;
    end
    wr_err_at = -1;
  endtask

  function automatic bit idle();
    bit busy;
    busy = 1'b0;
    for (int c = 0; c < NRD; c++) busy |= rd_left[c] != 0 || rd_outstanding[c] != 0;
    for (int c = 0; c < NWR; c++) busy |= wr_left[c] != 0;
    busy |= (|s_rd_req_valid) || (|s_wr_req_valid);
    busy |= done_seen != wr_accepted || rel_exp.size() != 0 || m_rel_valid;
    return !busy;
  endfunction

  task automatic drain(string name, int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      $display("ERROR: %s: not idle after %0d cycles (done %0d of %0d writes)", name, limit,
               done_seen, wr_accepted);
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  task automatic measure(string name, int warmup, int window, bit reads, real minimum);
    longint start;
    real rate;
    repeat (warmup) @(posedge clk);
    start = reads ? r_beats : w_beats;
    repeat (window) @(posedge clk);
    rate = real'((reads ? r_beats : w_beats) - start) / real'(window);
    $display("%s: %0.3f beats per cycle over %0d cycles", name, rate, window);
    if (rate < minimum) begin
      $display("ERROR: %s below %0.2f beats per cycle", name, minimum);
      errors++;
    end
  endtask

  task automatic run_random(int count);
    // random traffic with backpressure, reordering and errors
    apply_reset(8);
    set_all(count, count);
    $display("random traffic");
    drain("random traffic", 400000);
    check_memory("random traffic");
    $display("reads %0d, writes %0d, write errors %0d of %0d", rd_finished, wr_accepted,
             wr_errors_seen, wr_errors_expected);
    if (wr_errors_seen != wr_errors_expected) begin
      $display("ERROR: %0d write errors reported, %0d expected", wr_errors_seen,
               wr_errors_expected);
      errors++;
    end

    // releases pile up while the receive side holds them off
    $display("release burst");
    set_all(0, 0);
    rel_hold   = 1'b1;
    wr_mode[4] = MODE_RELEASE_BURST;
    wr_left[4] = 40;
    repeat (600) @(posedge clk);
    rel_hold = 1'b0;
    drain("release burst", 20000);
    check_memory("release burst");

    // reset in mid traffic, requests waiting in the first cycle after it
    $display("reset in mid traffic");
    set_all(count, count);
    repeat ($urandom_range(200, 800)) @(posedge clk);
    preload   = 1'b1;
    wr_region = WR_BASE + 4 * WR_SPAN;
    set_all(count / 2, count / 2);
    apply_reset(3);
    @(posedge clk);
    if ((s_rd_req_valid & s_rd_req_ready) == 0 && (s_wr_req_valid & s_wr_req_ready) == 0) begin
      $display("ERROR: no request accepted in the first cycle after reset");
      errors++;
    end
    preload = 1'b0;
    drain("after reset", 400000);
    check_memory("after reset");

    // sustained rates without backpressure
    fast = 1'b1;
    wr_region = WR_BASE + 8 * WR_SPAN;
    ref_mem.delete();
    set_all(0, 0);
    rd_mode[2]  = MODE_READ_STREAM;
    rd_limit[2] = 64;
    rd_left[2]  = 1000000;
    measure("read stream", 400, 4000, 1'b1, 0.995);
    rd_left[2] = 0;
    drain("read stream", 20000);

    wr_mode[1] = MODE_RING_STREAM;
    wr_left[1] = 1000000;
    measure("ring write stream", 400, 4000, 1'b0, 0.995);
    wr_left[1] = 0;
    drain("ring write stream", 20000);

    wr_mode[3] = MODE_INLINE_STREAM;
    wr_left[3] = 1000000;
    measure("inline write stream", 400, 4000, 1'b0, 0.995);
    wr_left[3] = 0;
    drain("inline write stream", 20000);
    check_memory("streams");
  endtask

  // An SLVERR write sits between good writes of its AWID. The inline stream
  // puts a page of consecutive writes on one ID, and write 261 fails.
  task automatic run_write_error_run();
    int err_seq;
    int ahead;
    int behind;
    logic [7:0] err_id;
    err_seq = 261;
    fast = 1'b1;
    u_mem.fixed_latency = 480;
    // wide jitter, so that a later write of an ID is often due first and must wait
    u_mem.jitter = 300;
    u_mem.shuffle = 1'b1;
    apply_reset(8);
    set_all(0, 0);
    err_hold   = 1'b1;
    wr_err_at  = err_seq;
    u_mem.err_aw = err_seq;
    wr_mode[3] = MODE_INLINE_STREAM;
    wr_left[3] = 1500;
    $display("write error run: SLVERR on write %0d, 1,500 writes at 480 to 780 cycles", err_seq);
    while (m_wr_err_valid == '0) @(posedge clk);

    // find the neighbours of the failed write on its ID
    err_id = wr_info[err_seq].addr[19:12];
    ahead = -1;
    behind = -1;
    for (int seq = err_seq - 1; seq >= 0 && ahead < 0; seq--) begin
      if (wr_info[seq].addr[19:12] == err_id) ahead = seq;
    end
    for (int seq = err_seq + 1; seq < wr_accepted && behind < 0; seq++) begin
      if (wr_info[seq].addr[19:12] == err_id) behind = seq;
    end
    $display("write error run: AWID %0d, write %0d ahead and %0d behind on it", err_id, ahead,
             behind);

    // the write ahead on its ID has its response, the one behind is open
    if (ahead < 0 || behind < 0 || !complete.exists(
            ahead
        ) || aw_seqs[err_id].size() == 0 || aw_seqs[err_id][0] != behind) begin
      $display("ERROR: write error run: write %0d not answered or write %0d not open", ahead,
               behind);
      errors++;
    end
    if (m_wr_err_seq != 16'(err_seq) || m_wr_err_valid != 6'b001000) begin
      $display("ERROR: write error run: error on write %0d to clients %b", m_wr_err_seq,
               m_wr_err_valid);
      errors++;
    end

    // responses of earlier writes may still be out, so done stays at or below it
    repeat (200) begin
      @(posedge clk);
      if (int'(m_wr_done_seq) > err_seq || bready) begin
        $display("ERROR: write error run: done %0d, bready %0b while the error waits",
                 m_wr_done_seq, bready);
        errors++;
        break;
      end
    end
    $display("write error run: done number at %0d after 200 cycles, %0d writes accepted",
             m_wr_done_seq, wr_accepted);
    err_hold = 1'b0;
    drain("write error run", 100000);
    u_mem.err_aw = -1;
    check_memory("write error run");
    if (wr_errors_seen != 1 || wr_errors_expected != 1) begin
      $display("ERROR: write error run: %0d errors reported, %0d expected", wr_errors_seen,
               wr_errors_expected);
      errors++;
    end
  endtask

  // offer one scripted write and wait until it is accepted
  task automatic script_write(int client, longint addr, int len, bit ring_src, int ring_off,
                              output int seq);
    wr_script_t w;
    int start;
    w.addr = addr;
    w.len = len;
    w.ring_src = ring_src;
    w.ring_off = ring_off;
    for (int i = 0; i < DATA_W / 32; i++) w.data[32*i+:32] = $urandom;
    start = wr_accepted;
    wr_mode[client] = MODE_SCRIPT;
    wr_script[client].push_back(w);
    wr_left[client]++;
    while (wr_accepted == start) @(posedge clk);
    seq = start;
  endtask

  // Two writes share bytes, and the memory holds the response of the first
  // for 1,200 cycles while it answers others in 40. Once the done number
  // passes the second write, its bytes must hold the second write's data.
  task automatic overlap_pair(string name, int first_client, longint first_addr, int first_len,
                              bit first_ring, int second_client, longint second_addr,
                              int second_len, bit second_ring);
    int first_seq;
    int second_seq;
    int bad;
    bad = 0;
    u_mem.slow_next = 1'b1;
    script_write(first_client, first_addr, first_len, first_ring,
                 $urandom_range(0, RING_BYTES - 1), first_seq);
    script_write(second_client, second_addr, second_len, second_ring,
                 $urandom_range(0, RING_BYTES - 1), second_seq);
    while (done_seen <= second_seq) @(posedge clk);
    for (longint a = second_addr; a < second_addr + second_len; a++) begin
      if (u_mem.peek(a) != ref_mem[a]) begin
        if (bad == 0) begin
          $display("ERROR: %s: byte %0h is %02h after write %0d is done, expected %02h", name,
                   a, u_mem.peek(a), second_seq, ref_mem[a]);
        end
        bad++;
      end
    end
    errors += bad;
    $display("%s: writes %0d and %0d, %0d of %0d bytes of the second wrong", name, first_seq,
             second_seq, bad, second_len);
  endtask

  // overlapping placement writes of one QP and of one response ring
  task automatic run_overlap_order();
    longint page;
    fast = 1'b1;
    u_mem.fixed_latency = 40;
    u_mem.jitter = 0;
    u_mem.shuffle = 1'b1;
    u_mem.slow_latency = 1200;
    apply_reset(8);
    set_all(0, 0);
    page = wr_region + 64'h3000;
    $display("overlap order: first response held 1,200 cycles, others at 40");
    overlap_pair("write then write", 1, page + 64'h13, 3, 1'b1, 1, page + 64'h15, 252, 1'b1);
    overlap_pair("send then write", 1, page + 64'h200, 700, 1'b1, 1, page + 64'h380, 40, 1'b1);
    overlap_pair("write then send", 1, page + 64'h600, 20, 1'b1, 1, page + 64'h5f0, 300, 1'b1);
    overlap_pair("read then read", 2, page + 64'h900, 200, 1'b1, 2, page + 64'h964, 64, 1'b1);
    overlap_pair("atomic then read", 2, page + 64'hb08, 8, 1'b0, 2, page + 64'hb04, 16, 1'b1);
    overlap_pair("read then atomic", 2, page + 64'hc00, 64, 1'b1, 2, page + 64'hc10, 8, 1'b0);
    overlap_pair("ring entry then rewrite", 4, page + 64'hd00, 64, 1'b0, 4, page + 64'hd00, 16,
                 1'b0);
    overlap_pair("placement then result", 1, page + 64'he00, 256, 1'b1, 2, page + 64'he40, 8,
                 1'b0);
    drain("overlap order", 20000);
    check_memory("overlap order");
  endtask

  // Client 3 keeps 400 reads on 256 tags taken in turn beside 128 reads of
  // client 2, and client 0 keeps 16 reads on 4 tags, which fills its IDs.
  task automatic run_shared_read_ids();
    fast = 1'b1;
    u_mem.fixed_latency = 480;
    u_mem.jitter = 40;
    u_mem.shuffle = 1'b1;
    apply_reset(8);
    set_all(0, 0);
    for (int c = 0; c < NRD; c++) rd_peak[c] = 0;
    both_read_cycles = 0;
    rd_mode[3] = MODE_SHORT_READ;
    rd_limit[3] = 400;
    rd_tag_span[3] = 256;
    rd_left[3] = 4000;
    rd_mode[2] = MODE_SHORT_READ;
    rd_limit[2] = 128;
    rd_left[2] = 2000;
    rd_mode[0] = MODE_SHORT_READ;
    rd_limit[0] = 16;
    rd_tag_span[0] = 4;
    rd_left[0] = 400;
    $display("shared read IDs: 480 to 520 cycles, data of one ID in order");
    drain("shared read IDs", 200000);
    $display(
        "shared read IDs: %0d reads, peak in flight %0d (client 3), %0d (client 2), %0d (client 0)",
        rd_finished, rd_peak[3], rd_peak[2], rd_peak[0]);
    $display("shared read IDs: %0d cycles with at least 320 and 128 reads in flight",
             both_read_cycles);
    if (both_read_cycles == 0 || rd_finished != 6400) begin
      $display("ERROR: shared read IDs: never 320 and 128 reads in flight together");
      errors++;
    end
  endtask

  // Client 7 reads WQEs as a flush does, all on tag 0 and so on one ID, from
  // page 13, where the beats of lines 2 and 3 of every eight fail. Client 3
  // keeps short reads of random pages open beside it, so beats interleave.
  task automatic run_read_beat_error();
    localparam longint PAGE = RD_BASE + 64'h3_D000;
    int offsets[6] = '{'h000, 'h200, 'h080, 'h380, 'h0C0, 'h400};
    int lengths[6] = '{512, 128, 256, 128, 64, 512};
    string want_beats;
    string want_requests;
    fast = 1'b1;
    u_mem.fixed_latency = 200;
    u_mem.jitter = 40;
    u_mem.shuffle = 1'b1;
    apply_reset(8);
    set_all(0, 0);
    fixed_reads[7].delete();
    foreach (offsets[r]) fixed_reads[7].push_back('{PAGE + longint'(offsets[r]), lengths[r]});
    beat_flags[7] = "";
    request_flags[7] = "";
    rd_mode[7] = MODE_FIXED_READ;
    rd_limit[7] = 4;
    rd_tag_span[7] = 1;
    rd_left[7] = 6;
    rd_mode[3] = MODE_SHORT_READ;
    rd_limit[3] = 64;
    rd_left[3] = 600;
    $display("read beat error: 6 reads of client 7 on one ID, lines 2 and 3 of eight fail");
    drain("read beat error", 100000);

    // expected flags of each beat, from the lines it holds
    want_beats = "";
    want_requests = "";
    foreach (offsets[r]) begin
      int last;
      bit failed;
      last   = offsets[r] + lengths[r] - 1;
      failed = 1'b0;
      for (int b = offsets[r] - offsets[r] % KEEP_W; b <= last; b += KEEP_W) begin
        bit bad;
        string gap;
        bad = 1'b0;
        for (int line = b / 64; line < (b + KEEP_W) / 64; line++) bad |= line % 8 inside {2, 3};
        failed |= bad;
        gap = (b + KEEP_W > last) ? " " : "";
        want_beats = {want_beats, bad ? "1" : "0", gap};
        want_requests = {want_requests, failed ? "1" : "0", gap};
      end
    end
    $display("read beat error: beat errors    %s", beat_flags[7]);
    $display("read beat error: request errors %s", request_flags[7]);
    if (beat_flags[7] != want_beats || request_flags[7] != want_requests) begin
      $display("ERROR: read beat error: expected beat errors %s and request errors %s", want_beats,
               want_requests);
      errors++;
    end
    $display("read beat error: %0d reads in all", rd_finished);
  endtask

  // one-beat writes at 480 cycles, then at 1,200 cycles to fill the window
  task automatic run_write_window();
    fast = 1'b1;
    u_mem.shuffle = 1'b0;
    u_mem.jitter = 0;
    u_mem.fixed_latency = 480;
    apply_reset(8);
    set_all(0, 0);
    wr_in_flight_peak = 0;
    wr_mode[3] = MODE_INLINE_STREAM;
    wr_left[3] = 1000000;
    measure("writes at 480 cycles", 1000, 8000, 1'b0, 0.99);
    wr_left[3] = 0;
    drain("writes at 480 cycles", 20000);
    $display("writes at 480 cycles: %0d writes, at most %0d in flight", wr_accepted,
             wr_in_flight_peak);
    if (wr_in_flight_peak <= 256) begin
      $display("ERROR: at most %0d writes in flight", wr_in_flight_peak);
      errors++;
    end
    check_memory("writes at 480 cycles");

    u_mem.fixed_latency = 1200;
    apply_reset(8);
    set_all(0, 0);
    wr_in_flight_peak = 0;
    wr_mode[3] = MODE_INLINE_STREAM;
    wr_left[3] = 1000000;
    // the window limits this phase, so only its rate is printed
    measure("writes at 1,200 cycles", 2000, 8000, 1'b0, 0.0);
    wr_left[3] = 0;
    drain("writes at 1,200 cycles", 20000);
    $display("writes at 1,200 cycles: %0d writes, at most %0d in flight", wr_accepted,
             wr_in_flight_peak);
    if (wr_in_flight_peak != 1024) begin
      $display("ERROR: at most %0d writes in flight, window is 1,024", wr_in_flight_peak);
      errors++;
    end
    check_memory("writes at 1,200 cycles");
  endtask

  initial begin
    int count;
    string scenario;
    errors = 0;
    fast = 1'b0;
    preload = 1'b0;
    err_hold = 1'b0;
    wr_region = WR_BASE;
    if (!$value$plusargs("count=%d", count)) count = 60;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    set_all(0, 0);
    $display("build %0d bits, scenario %s, %0d requests a client", DATA_W, scenario, count);

    case (scenario)
      "random": run_random(count);
      "write_error_run": run_write_error_run();
      "shared_read_ids": run_shared_read_ids();
      "write_window": run_write_window();
      "read_beat_error": run_read_beat_error();
      "overlap_order": run_overlap_order();
      default: begin
        $display("ERROR: unknown scenario %s", scenario);
        errors++;
      end
    endcase

    errors += mem_errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 5000000);
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
