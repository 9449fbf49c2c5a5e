// Memory protection test

`include "bsr_defs.vh"

module tb_bsr_mpt;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int NUM_MR = `BSR_NUM_MR;
  localparam int NUM_QP = 64;
  localparam int LIST_AREA = 32'h0100_0000;

  typedef struct packed {
    logic [31:0] key;
    logic [23:0] pd;
    logic [3:0] access;
    logic [63:0] va;
    logic [31:0] len;
    logic [15:0] qpn;
    logic [7:0] tag;
  } req_t;

  typedef struct packed {
    logic [2:0]  status;
    logic [63:0] iova;
    logic [21:0] left;
    logic [7:0]  tag;
    logic        old_epoch;
  } exp_t;

  typedef struct packed {
    logic [63:0] addr;
    logic [7:0]  tag;
    longint      due;
  } rd_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_tw_valid;
  logic s_tw_ready;
  logic [`BSR_TW_W-1:0] s_tw_data;
  logic [1:0] s_mchk_valid;
  logic [1:0] s_mchk_ready;
  logic [63:0] s_mchk_key;
  logic [47:0] s_mchk_pd;
  logic [7:0] s_mchk_access;
  logic [127:0] s_mchk_va;
  logic [63:0] s_mchk_len;
  logic [31:0] s_mchk_qpn;
  logic [15:0] s_mchk_tag;
  logic [1:0] m_mres_valid;
  logic [1:0] m_mres_ready;
  logic [5:0] m_mres_status;
  logic [127:0] m_mres_iova;
  logic [43:0] m_mres_page_left;
  logic [31:0] m_mres_qpn;
  logic [15:0] m_mres_tag;
  logic m_rd_req_valid;
  logic m_rd_req_ready;
  logic [63:0] m_rd_req_addr;
  logic [12:0] m_rd_req_len;
  logic [7:0] m_rd_req_tag;
  logic s_rd_valid;
  logic [DATA_W-1:0] s_rd_data;
  logic [7:0] s_rd_tag;
  logic s_rd_last;
  logic s_rd_err;
  logic s_keyinv_valid;
  logic s_keyinv_ready;
  logic [31:0] s_keyinv_key;
  logic m_keyinv_done;
  logic [15:0] s_wr_next_seq;
  logic [15:0] s_wr_done_seq;

  bsr_mpt u_dut (
      .clk(clk),
      .rst(rst),
      .s_tw_valid(s_tw_valid),
      .s_tw_ready(s_tw_ready),
      .s_tw_data(s_tw_data),
      .s_mchk_valid(s_mchk_valid),
      .s_mchk_ready(s_mchk_ready),
      .s_mchk_key(s_mchk_key),
      .s_mchk_pd(s_mchk_pd),
      .s_mchk_access(s_mchk_access),
      .s_mchk_va(s_mchk_va),
      .s_mchk_len(s_mchk_len),
      .s_mchk_qpn(s_mchk_qpn),
      .s_mchk_tag(s_mchk_tag),
      .m_mres_valid(m_mres_valid),
      .m_mres_ready(m_mres_ready),
      .m_mres_status(m_mres_status),
      .m_mres_iova(m_mres_iova),
      .m_mres_page_left(m_mres_page_left),
      .m_mres_qpn(m_mres_qpn),
      .m_mres_tag(m_mres_tag),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .s_keyinv_valid(s_keyinv_valid),
      .s_keyinv_ready(s_keyinv_ready),
      .s_keyinv_key(s_keyinv_key),
      .m_keyinv_done(m_keyinv_done),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq)
  );

  // reference state
  logic [255:0] ref_table[NUM_MR];
  logic [63:0] host_mem[longint unsigned];
  bit host_err[longint unsigned];
  bit host_slow[longint unsigned];

  // test controls
  int mres_ready_pct = 100;
  int rd_ready_pct = 80;
  int rd_lat_min = 10;
  int rd_lat_max = 60;
  int slow_latency = 400;

  // per-port stimulus and expected results per QPN
  req_t req_q[2][$];
  exp_t exp_q[2][NUM_QP][$];
  int valid_pct[2];
  int accepted[2];
  int results[2];
  longint last_result_cycle[2];
  longint qpn_result_cycle[2][NUM_QP];
  int outstanding_old = 0;
  int status_seen[8];

  `include "tb_bsr_mpt_ref.svh"

  // drive requests
  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst) begin
        s_mchk_valid[p] <= 1'b0;
      end else if (!s_mchk_valid[p] || s_mchk_ready[p]) begin
        if (req_q[p].size() > 0 && $urandom_range(99) < valid_pct[p]) begin
          req_t r;
          r = req_q[p].pop_front();
          s_mchk_valid[p] <= 1'b1;
          s_mchk_key[p*32+:32] <= r.key;
          s_mchk_pd[p*24+:24] <= r.pd;
          s_mchk_access[p*4+:4] <= r.access;
          s_mchk_va[p*64+:64] <= r.va;
          s_mchk_len[p*32+:32] <= r.len;
          s_mchk_qpn[p*16+:16] <= r.qpn;
          s_mchk_tag[p*8+:8] <= r.tag;
        end else begin
          s_mchk_valid[p] <= 1'b0;
        end
      end
      m_mres_ready[p] <= !rst && ($urandom_range(99) < mres_ready_pct);
    end
  end

  // Checks accepted in the cycle of a key invalidation's handshake read the
  // old entry, so they are predicted before the invalidation is applied.
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < 2; p++) begin
        if (s_mchk_valid[p] && s_mchk_ready[p]) begin
          req_t r;
          exp_t e;
          r.key = s_mchk_key[p*32+:32];
          r.pd = s_mchk_pd[p*24+:24];
          r.access = s_mchk_access[p*4+:4];
          r.va = s_mchk_va[p*64+:64];
          r.len = s_mchk_len[p*32+:32];
          r.qpn = s_mchk_qpn[p*16+:16];
          r.tag = s_mchk_tag[p*8+:8];
          e = ref_check(r);
          e.old_epoch = 1'b0;
          exp_q[p][r.qpn].push_back(e);
          accepted[p]++;
        end
        if (m_mres_valid[p] && m_mres_ready[p]) begin
          int   q;
          exp_t e;
          q = int'(m_mres_qpn[p*16+:16]);
          if (q >= NUM_QP || exp_q[p][q].size() == 0) begin
            $display("ERROR: port %0d unexpected result for QPN %0d", p, q);
            errors++;
          end else begin
            e = exp_q[p][q].pop_front();
            status_seen[e.status]++;
            if (e.old_epoch) outstanding_old--;
            if (m_mres_status[p*3+:3] != e.status || m_mres_iova[p*64+:64] != e.iova ||
                m_mres_page_left[p*22+:22] != e.left || m_mres_tag[p*8+:8] != e.tag) begin
              $display(
                  "ERROR: port %0d QPN %0d tag %0d: got status %0d iova %h left %0d tag %0d, expected status %0d iova %h left %0d tag %0d",
                  p, q, m_mres_tag[p*8+:8], m_mres_status[p*3+:3], m_mres_iova[p*64+:64],
                  m_mres_page_left[p*22+:22], m_mres_tag[p*8+:8], e.status, e.iova, e.left, e.tag);
              errors++;
            end
          end
          results[p]++;
          last_result_cycle[p] = cycle;
          if (q < NUM_QP) qpn_result_cycle[p][q] = cycle;
        end
      end
      if (s_keyinv_valid && s_keyinv_ready) apply_invalidation(s_keyinv_key);
    end
  end

  // host page-list reads, out of order with random latency
  rd_t rd_pending[$];

  always @(posedge clk) begin
    if (rst) begin
      m_rd_req_ready <= 1'b0;
      s_rd_valid <= 1'b0;
    end else begin
      if (m_rd_req_valid && m_rd_req_ready) begin
        rd_t r;
        if (m_rd_req_len != 13'd8 || m_rd_req_addr[2:0] != 3'd0) begin
          $display("ERROR: page-list read %h length %0d", m_rd_req_addr, m_rd_req_len);
          errors++;
        end
        r.addr = m_rd_req_addr;
        r.tag = m_rd_req_tag;
        r.due = cycle + (host_slow.exists(m_rd_req_addr) ? slow_latency :
                         $urandom_range(rd_lat_max, rd_lat_min));
        rd_pending.push_back(r);
      end
      m_rd_req_ready <= $urandom_range(99) < rd_ready_pct;

      s_rd_valid <= 1'b0;
      if (rd_pending.size() > 0) begin
        int pick;
        pick = $urandom_range(rd_pending.size() - 1);
        if (rd_pending[pick].due <= cycle) begin
          rd_t r;
          logic [DATA_W-1:0] beat;
          int lane;
          r = rd_pending[pick];
          rd_pending.delete(pick);
          for (int w = 0; w < DATA_W / 32; w++) beat[w*32+:32] = $urandom;
          lane = int'(r.addr % KEEP_W);
          beat[lane*8+:64] = host_mem.exists(r.addr) ? host_mem[r.addr] : 64'd0;
          s_rd_valid <= 1'b1;
          s_rd_data  <= beat;
          s_rd_tag   <= r.tag;
          s_rd_last  <= 1'b1;
          s_rd_err   <= host_err.exists(r.addr);
        end
      end
    end
  end

  // host write numbers: issued writes complete some time later
  always @(posedge clk) begin
    if (rst) begin
      s_wr_next_seq <= 16'hFF00;
      s_wr_done_seq <= 16'hFF00;
    end else begin
      if ($urandom_range(1) == 1) s_wr_next_seq <= s_wr_next_seq + 1'b1;
      if (s_wr_done_seq != s_wr_next_seq && $urandom_range(3) == 0) begin
        s_wr_done_seq <= s_wr_done_seq + 1'b1;
      end
    end
  end

  // table writes and key invalidation
  task automatic table_write(int index, logic [255:0] ent);
    s_tw_valid <= 1'b1;
    s_tw_data <= '0;
    s_tw_data[`BSR_TW_TABLE] <= `BSR_TBL_MR;
    s_tw_data[`BSR_TW_INDEX] <= 16'(index);
    s_tw_data[`BSR_TW_DATA] <= ent;
    @(posedge clk);
    while (!s_tw_ready) @(posedge clk);
    ref_table[index] = ent;
    s_tw_valid <= 1'b0;
  endtask

  // Every result promised so far belongs to the old epoch, and the entry is
  // cleared only when the key names it.
  function automatic void apply_invalidation(logic [31:0] key);
    logic [255:0] ent;
    exp_t e;
    for (int p = 0; p < 2; p++) begin
      for (int q = 0; q < NUM_QP; q++) begin
        for (int i = 0; i < exp_q[p][q].size(); i++) begin
          e = exp_q[p][q][i];
          if (!e.old_epoch) begin
            e.old_epoch = 1'b1;
            exp_q[p][q][i] = e;
            outstanding_old++;
          end
        end
      end
    end
    ent = ref_table[key[19:8]];
    if (ent[`BSR_MRE_VALID] && key[31:20] == 0 && key[7:0] == ent[`BSR_MRE_TAG]) begin
      ref_table[key[19:8]] = '0;
    end
  endfunction

  task automatic invalidate(logic [31:0] key, output longint wait_cycles);
    logic [15:0] seq_at_command;
    longint start;
    s_keyinv_valid <= 1'b1;
    s_keyinv_key   <= key;
    @(posedge clk);
    while (!s_keyinv_ready) @(posedge clk);
    s_keyinv_valid <= 1'b0;
    seq_at_command = s_wr_next_seq;
    start = cycle;
    @(posedge clk);
    while (!m_keyinv_done) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        $display("TEST FAILED: key invalidation did not finish");
        $finish;
      end
    end
    if (outstanding_old != 0) begin
      $display("ERROR: invalidation done with %0d earlier results still out", outstanding_old);
      errors++;
    end
    if (16'(s_wr_done_seq - seq_at_command) >= 16'h8000) begin
      $display("ERROR: invalidation done before write %h completed (done %h)", seq_at_command,
               s_wr_done_seq);
      errors++;
    end
    wait_cycles = cycle - start;
  endtask

  task automatic wait_idle(int limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = req_q[0].size() > 0 || req_q[1].size() > 0 || s_mchk_valid != 0 ||
          accepted[0] != results[0] || accepted[1] != results[1];
      if (cycle - start > limit) begin
        $display("TEST FAILED: traffic did not drain in %0d cycles (%0d/%0d, %0d/%0d)", limit,
                 results[0], accepted[0], results[1], accepted[1]);
        $finish;
      end
    end while (busy);
  endtask

  `include "tb_bsr_mpt_stim.svh"

  initial begin
    longint start;
    longint wait_cycles;
    int n;

    s_tw_valid = 1'b0;
    s_keyinv_valid = 1'b0;
    random_regions = '{
        R_FLAT,
        R_FLAT_ODD,
        R_PAGED_4K,
        R_PAGED_64K,
        R_PAGED_2M,
        R_PAGED_ERR,
        R_PAGED_BAD,
        R_INVALID,
        R_TOP
    };
    valid_pct[0] = 100;
    valid_pct[1] = 100;
    accepted[0] = 0;
    accepted[1] = 0;
    results[0] = 0;
    results[1] = 0;

    repeat (10) @(posedge clk);
    if (s_mchk_ready != 2'b00 || m_mres_valid != 2'b00 || s_tw_ready || m_rd_req_valid) begin
      $display("ERROR: a port is active during reset");
      errors++;
    end
    rst <= 1'b0;
    @(posedge clk);

    $display("mpt: loading regions");
    load_regions();

    $display("mpt: directed edges on both ports");
    foreach (random_regions[i]) begin
      edge_requests(0, random_regions[i], i);
      edge_requests(1, random_regions[i], i + 16);
    end
    wait_idle(20000);
    $display("mpt: %0d and %0d results checked", results[0], results[1]);

    $display("mpt: random traffic with back-pressure");
    mres_ready_pct = 70;
    valid_pct[0]   = 80;
    valid_pct[1]   = 80;
    for (int i = 0; i < 3000; i++) begin
      for (int p = 0; p < 2; p++) begin
        int index;
        index = random_regions[$urandom_range(8)];
        req_q[p].push_back(random_req(index, $urandom_range(15)));
      end
    end
    wait_idle(200000);
    $display("mpt: %0d and %0d results checked", results[0], results[1]);

    $display("mpt: a slow page-list read holds only its own QPN");
    mres_ready_pct = 100;
    valid_pct[0]   = 100;
    valid_pct[1]   = 100;
    begin
      logic [63:0] list;
      req_t r;
      list = LIST_AREA + 32'h4_0000;
      make_list(list, 4, 12);
      host_slow[list+2*8] = 1'b1;
      table_write(R_SLOW, make_region(
                  64'h0000_0000_0800_0000, 64'd16384, list, 24'h00_0777, 8'h20, 4'b1111, 1, 1, 12));
      r = '0;
      r.key = key_of(R_SLOW);
      r.pd = 24'h00_0777;
      r.va = 64'h0000_0000_0800_2010;
      r.len = 32'd64;
      r.qpn = 16'd40;
      r.tag = 8'd100;
      req_q[1].push_back(r);
      for (int i = 0; i < 60; i++) begin
        req_t h;
        h = random_req(R_FLAT, 41 + (i % 4));
        h.key = key_of(R_FLAT);
        h.pd = 24'h00_1234;
        h.va = 64'h0000_7000_0000_0000 + 64'(i * 256);
        h.len = 32'd256;
        h.access = 4'd0;
        req_q[1].push_back(h);
        if (i % 20 == 0) begin
          r.va  = r.va + 64;
          r.tag = r.tag + 1'b1;
          req_q[1].push_back(r);
        end
      end
      wait_idle(20000);
      for (int q = 41; q < 45; q++) begin
        if (qpn_result_cycle[1][q] >= qpn_result_cycle[1][40] - 200) begin
          $display("ERROR: QPN %0d finished at %0d, not ahead of the held QPN 40 at %0d", q,
                   qpn_result_cycle[1][q], qpn_result_cycle[1][40]);
          errors++;
        end
      end
    end

    $display("mpt: full rate on both ports");
    rd_ready_pct = 100;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 1000; i++) begin
        req_t h;
        h = '0;
        h.key = key_of(R_FLAT);
        h.pd = 24'h00_1234;
        h.va = 64'h0000_7000_0000_0000 + 64'(i * 4096 + p);
        h.len = 32'd4096 - p;
        h.qpn = 16'(i % NUM_QP);
        h.tag = 8'(i);
        req_q[p].push_back(h);
      end
    end
    n = results[0] + results[1];
    start = cycle;
    wait_idle(20000);
    $display("mpt: 2000 checks in %0d cycles", cycle - start);
    if (cycle - start > 1000 + 40) begin
      $display("ERROR: full-rate run took %0d cycles for 1000 checks a port", cycle - start);
      errors++;
    end

    $display("mpt: paged translation at full rate after warm-up");
    for (int i = 0; i < 200; i++) begin
      req_t h;
      h = '0;
      h.key = key_of(R_PAGED_64K);
      h.pd = 24'h00_0777;
      h.va = 64'h0000_0007_0001_2345 + 64'(($urandom_range(15)) * 65536 + $urandom_range(4000));
      h.len = 32'd64;
      h.qpn = 16'($urandom_range(NUM_QP - 1));
      h.tag = 8'(i);
      req_q[i%2].push_back(h);
    end
    wait_idle(20000);

    $display("mpt: key invalidation while traffic runs");
    begin
      logic [63:0] list;
      list = LIST_AREA + 32'h5_0000;
      make_list(list, 64, 12);
      table_write(R_INV, make_region(
                  64'h0000_0000_4000_0000, 64'd262144, list, 24'h00_0042, 8'h33, 4'b1111, 1, 1, 12
                  ));
      mres_ready_pct = 60;
      for (int i = 0; i < 400; i++) begin
        for (int p = 0; p < 2; p++) begin
          req_t h;
          h = '0;
          h.key = key_of(R_INV);
          h.pd = 24'h00_0042;
          h.va = 64'h0000_0000_4000_0000 + 64'($urandom_range(262144 - 64));
          h.len = 32'd64;
          h.qpn = 16'($urandom_range(NUM_QP - 1));
          h.tag = 8'(i);
          req_q[p].push_back(h);
          if (i % 3 == 0) req_q[p].push_back(random_req(R_FLAT, $urandom_range(NUM_QP - 1)));
        end
      end
      repeat (300) @(posedge clk);
      invalidate(key_of(R_INV), wait_cycles);
      $display("mpt: invalidation done after %0d cycles", wait_cycles);
      wait_idle(40000);

      // re-register with a new page list; no stale translation may survive
      list = LIST_AREA + 32'h6_0000;
      make_list(list, 64, 12);
      table_write(R_INV, make_region(
                  64'h0000_0000_4000_0000, 64'd262144, list, 24'h00_0042, 8'h34, 4'b1111, 1, 1, 12
                  ));
      for (int i = 0; i < 400; i++) begin
        req_t h;
        h = '0;
        h.key = key_of(R_INV);
        h.pd = 24'h00_0042;
        h.va = 64'h0000_0000_4000_0000 + 64'($urandom_range(262144 - 64));
        h.len = 32'd64;
        h.qpn = 16'($urandom_range(NUM_QP - 1));
        h.tag = 8'(i);
        req_q[i%2].push_back(h);
      end
      wait_idle(40000);

      // a stale key leaves the entry alone
      invalidate(key_of(R_INV) ^ 32'h1, wait_cycles);
      req_q[0].push_back(random_req(R_INV, 3));
      wait_idle(10000);
    end

    $display("mpt: table rewrites during traffic");
    mres_ready_pct = 90;
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 50; i++) begin
        req_q[0].push_back(random_req(R_FLAT_ODD, $urandom_range(NUM_QP - 1)));
        req_q[1].push_back(random_req(R_FLAT_ODD, $urandom_range(NUM_QP - 1)));
      end
      repeat ($urandom_range(40, 5)) @(posedge clk);
      table_write(R_FLAT_ODD, make_region(
                  64'hFFFF_FFFF_FFFF_F000,
                  64'hFFF,
                  {
                    32'h0000_0012, $urandom
                  },
                  24'hAB_CDEF,
                  8'h01,
                  4'($urandom),
                  1,
                  0,
                  0
                  ));
    end
    wait_idle(40000);

    $display("mpt: %0d and %0d results checked in all", results[0], results[1]);
    for (int st = 0; st <= `BSR_MCHK_XLATE; st++) begin
      $display("mpt: status %0d seen %0d times", st, status_seen[st]);
      if (status_seen[st] == 0) begin
        $display("ERROR: status %0d never produced", st);
        errors++;
      end
    end
    if (rd_pending.size() != 0) begin
      $display("ERROR: %0d page-list reads never returned", rd_pending.size());
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
