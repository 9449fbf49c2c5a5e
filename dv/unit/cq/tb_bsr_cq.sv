// Completion engine test

`include "bsr_defs.vh"

module tb_bsr_cq;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int CR_W = `BSR_CR_W;
  localparam int NUM_CQ_USED = 8;
  localparam int NUM_EQ_USED = 4;
  localparam longint CQ_AREA = 64'h0000_0010_0000_0000;
  localparam longint EQ_AREA = 64'h0000_0020_0000_0000;
  localparam longint MSIX_AREA = 64'h0000_0030_0000_0000;

  typedef struct packed {
    logic [11:0] cqn;
    logic [63:0] wr_id;
    logic [31:0] byte_len;
    logic [31:0] imm;
    logic [23:0] qpn;
    logic [7:0]  opcode;
    logic [7:0]  status;
    logic [7:0]  flags;
    logic [15:0] wqe_idx;
    logic        wait_en;
    logic [15:0] wait_seq;
    logic [1:0]  source;
  } cr_t;

  typedef struct packed {
    logic [63:0]  addr;
    logic [1:0]   kind;
    logic [255:0] bytes;
    logic [15:0]  seq;
    longint       due;
  } wr_t;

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
  logic s_db_valid;
  logic s_db_ready;
  logic [`BSR_DB_W-1:0] s_db_data;
  logic [2:0] s_cr_valid;
  logic [2:0] s_cr_ready;
  logic [3*CR_W-1:0] s_cr_data;
  logic s_event_valid;
  logic s_event_ready;
  logic [7:0] s_event_type;
  logic [23:0] s_event_source;
  logic s_srq_limit_valid;
  logic s_srq_limit_ready;
  logic [`BSR_SRQN_W-1:0] s_srq_limit_srqn;
  logic s_qperr_valid;
  logic s_qperr_ready;
  logic [15:0] s_qperr_qpn;
  logic m_qperr_valid;
  logic m_qperr_ready;
  logic s_flush_valid = 1'b0;
  logic [15:0] s_flush_qpn;
  logic [15:0] s_flush_sq_idx;
  logic s_range_valid;
  logic s_range_ready;
  logic [`BSR_FR_W-1:0] s_range_data;
  logic s_perr_valid = 1'b0;
  logic [`BSR_SLOT_W-1:0] s_perr_slot;
  logic [15:0] s_perr_seq;
  logic s_perr_ready;
  logic [7:0] s_rd_tag;
  logic s_fill_valid = 1'b0;
  logic [`BSR_SLOT_W-1:0] s_fill_slot;
  logic m_rd_req_ready;
  logic s_rd_valid;
  logic [DATA_W-1:0] s_rd_data;
  logic s_rd_last;
  logic s_rd_err;
  logic [15:0] m_qperr_qpn;
  logic s_flush_ready;
  logic m_local_valid;
  logic [`BSR_LI_W-1:0] m_local_data;
  logic s_cqreq_ready;
  logic m_pin_valid;
  logic [`BSR_SLOT_W-1:0] m_pin_slot;
  logic m_rd_req_valid;
  logic [63:0] m_rd_req_addr;
  logic [12:0] m_rd_req_len;
  logic [7:0] m_rd_req_tag;
  logic m_wr_req_valid;
  logic m_wr_req_ready;
  logic [63:0] m_wr_req_addr;
  logic [12:0] m_wr_req_len;
  logic m_wr_req_src;
  logic [DATA_W-1:0] m_wr_req_data;
  logic [`BSR_BUF_AW-1:0] m_wr_req_ring;
  logic [8:0] m_wr_req_handle;
  logic m_wr_req_release;
  logic [7:0] m_wr_req_tag;
  logic [15:0] s_wr_next_seq;
  logic [15:0] s_wr_done_seq;
  logic s_wr_err_valid;
  logic s_wr_err_ready;
  logic [15:0] s_wr_err_seq;
  logic [7:0] s_wr_err_tag;
  logic [5:0] m_msix_rd_index;
  logic [127:0] s_msix_rd_data;
  logic [63:0] s_msix_mask;
  logic [63:0] m_msix_pending;
  logic stat_cqe;
  logic stat_eqe;
  logic stat_msix;
  logic stat_cqe_drop;
  logic stat_eqe_drop;

  bsr_cq u_dut (
      .clk(clk),
      .rst(rst),
      .s_tw_valid(s_tw_valid),
      .s_tw_ready(s_tw_ready),
      .s_tw_data(s_tw_data),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_data(s_db_data),
      .s_cr_valid(s_cr_valid),
      .s_cr_ready(s_cr_ready),
      .s_cr_data(s_cr_data),
      .s_event_valid(s_event_valid),
      .s_event_ready(s_event_ready),
      .s_event_type(s_event_type),
      .s_event_source(s_event_source),
      .s_srq_limit_valid(s_srq_limit_valid),
      .s_srq_limit_ready(s_srq_limit_ready),
      .s_srq_limit_srqn(s_srq_limit_srqn),
      .s_qperr_valid(s_qperr_valid),
      .s_qperr_ready(s_qperr_ready),
      .s_qperr_qpn(s_qperr_qpn),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn),
      .s_flush_valid(s_flush_valid),
      .s_flush_ready(s_flush_ready),
      .s_flush_qpn(s_flush_qpn),
      .s_flush_sq_idx(s_flush_sq_idx),
      .m_local_valid(m_local_valid),
      .m_local_ready(1'b1),
      .m_local_data(m_local_data),
      .s_range_valid(s_range_valid),
      .s_range_ready(s_range_ready),
      .s_range_data(s_range_data),
      .s_perr_valid(s_perr_valid),
      .s_perr_slot(s_perr_slot),
      .s_perr_seq(s_perr_seq),
      .s_perr_ready(s_perr_ready),
      .s_fill_valid(s_fill_valid),
      .s_fill_slot(s_fill_slot),
      .s_cqreq_valid(1'b0),
      .s_cqreq_ready(s_cqreq_ready),
      .s_cqreq_data('0),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(1'b1),
      .m_pin_slot(m_pin_slot),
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
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_src(m_wr_req_src),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_ring(m_wr_req_ring),
      .m_wr_req_handle(m_wr_req_handle),
      .m_wr_req_release(m_wr_req_release),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_ready(s_wr_err_ready),
      .s_wr_err_seq(s_wr_err_seq),
      .s_wr_err_tag(s_wr_err_tag),
      .m_msix_rd_index(m_msix_rd_index),
      .s_msix_rd_data(s_msix_rd_data),
      .s_msix_mask(s_msix_mask),
      .m_msix_pending(m_msix_pending),
      .stat_cqe(stat_cqe),
      .stat_eqe(stat_eqe),
      .stat_msix(stat_msix),
      .stat_cqe_drop(stat_cqe_drop),
      .stat_eqe_drop(stat_eqe_drop)
  );

  // reference CQ and EQ state, from the interface's table and entry rules
  logic [63:0] cq_base[NUM_CQ_USED];
  int cq_log[NUM_CQ_USED];
  int cq_eqn[NUM_CQ_USED];
  bit cq_eq_en[NUM_CQ_USED];
  int cq_prod[NUM_CQ_USED];
  bit cq_err[NUM_CQ_USED];
  bit cq_auto_consume[NUM_CQ_USED];
  int cq_written[NUM_CQ_USED];
  logic [63:0] eq_base[NUM_EQ_USED];
  int eq_log[NUM_EQ_USED];
  int eq_vec[NUM_EQ_USED];
  int eq_prod[NUM_EQ_USED];
  bit eq_auto_consume[NUM_EQ_USED];
  logic [127:0] msix_table[64];

  // pending completion requests by CQ, and expected events by EQ
  cr_t pending[NUM_CQ_USED][$];
  logic [31:0] expected_events[NUM_EQ_USED][$];
  logic [15:0] event_cqe_seq[NUM_CQ_USED];
  bit cq_arm_any[NUM_CQ_USED];
  bit cq_arm_sol[NUM_CQ_USED];
  bit cq_move_pending[NUM_CQ_USED];
  logic [63:0] cq_move_base[NUM_CQ_USED];
  int cq_move_log[NUM_CQ_USED];
  int moved_at[NUM_CQ_USED];
  logic [15:0] last_eqe_seq[NUM_EQ_USED];
  int msix_expected[$];
  int msix_seen = 0;
  int cqe_total = 0;
  int eqe_total = 0;
  int drops = 0;
  int eqe_drops = 0;
  int stat_cqe_count = 0;
  int stat_eqe_count = 0;
  int stat_msix_count = 0;

  // host write numbering: this client's writes and other clients' writes
  bit done_map[int];
  bit err_seq[int];
  wr_t inflight[$];
  logic [63:0] err_addr[$];
  int wr_ready_pct = 100;
  int other_write_pct = 20;
  int lat_min = 20;
  int lat_max = 80;

  function automatic bit after16(logic [15:0] a, logic [15:0] b);
    logic [15:0] d;
    d = a - b;
    return d != 16'd0 && !d[15];
  endfunction

  function automatic logic [255:0] take_bytes(logic [DATA_W-1:0] beat, logic [63:0] addr, int len);
    logic [255:0] out;
    int lane;
    out  = '0;
    lane = int'(addr % KEEP_W);
    for (int b = 0; b < len; b++) out[b*8+:8] = beat[(lane+b)*8+:8];
    return out;
  endfunction

  // expected CQE bytes from the completion queue entry layout
  function automatic logic [255:0] cqe_bytes(cr_t cr, bit owner);
    logic [255:0] e;
    e = '0;
    e[0+:64] = cr.wr_id;
    e[64+:32] = cr.byte_len;
    e[96+:32] = cr.imm;
    e[128+:24] = cr.qpn;
    e[160+:8] = cr.opcode;
    e[168+:8] = cr.status;
    e[176+:8] = cr.flags;
    e[192+:16] = cr.wqe_idx;
    e[248] = owner;
    return e;
  endfunction

  // CQ and EQ doorbells share one stream
  logic [`BSR_DB_W-1:0] db_q[$];

  always @(posedge clk) begin
    if (rst) begin
      s_db_valid <= 1'b0;
    end else if (!s_db_valid || s_db_ready) begin
      if (db_q.size() > 0) begin
        s_db_valid <= 1'b1;
        s_db_data  <= db_q.pop_front();
      end else begin
        s_db_valid <= 1'b0;
      end
    end
  end

  function automatic logic [`BSR_DB_W-1:0] doorbell(bit eq, int target, int consumer,
                                                    logic [1:0] arm);
    logic [`BSR_DB_W-1:0] d;
    d = '0;
    d[`BSR_DB_KIND] = eq ? `BSR_DB_EQ : `BSR_DB_CQ;
    d[`BSR_DB_TARGET] = 16'(target);
    d[`BSR_DB_VALUE] = 16'(consumer);
    d[`BSR_DB_ARM] = arm;
    return d;
  endfunction

  // completion request drivers, one queue per source
  cr_t cr_q[3][$];
  longint wr_id_next = 64'h1000;

  // wr_ids of the CQEs in the order they were written
  logic [63:0] cqe_log[$];
  logic [7:0] status_override[logic [63:0]];
  logic [`BSR_SLOT_W-1:0] cr_slot[logic [63:0]];
  int cr_valid_pct = 100;

  // receive flush range words, sent in place of the request with the same wr_id
  logic [CR_W-1:0] range_words[logic [63:0]];

  function automatic logic [CR_W-1:0] pack_cr(cr_t cr);
    logic [CR_W-1:0] w;
    if (range_words.exists(cr.wr_id)) return range_words[cr.wr_id];
    w = '0;
    w[`BSR_CR_CQN] = cr.cqn;
    w[`BSR_CR_WR_ID] = cr.wr_id;
    w[`BSR_CR_BYTE_LEN] = cr.byte_len;
    w[`BSR_CR_IMM] = cr.imm;
    w[`BSR_CR_QPN] = cr.qpn;
    w[`BSR_CR_OPCODE] = cr.opcode;
    w[`BSR_CR_STATUS] = cr.status;
    w[`BSR_CR_FLAGS] = cr.flags;
    w[`BSR_CR_WQE_IDX] = cr.wqe_idx;
    w[`BSR_CR_WAIT_EN] = cr.wait_en;
    w[`BSR_CR_WAIT_SEQ] = cr.wait_seq;
    if (cr_slot.exists(cr.wr_id)) w[`BSR_CR_SLOT] = cr_slot[cr.wr_id];
    return w;
  endfunction

  function automatic cr_t unpack_cr(logic [CR_W-1:0] w, int source);
    cr_t cr;
    cr.cqn = w[`BSR_CR_CQN];
    cr.wr_id = w[`BSR_CR_WR_ID];
    cr.byte_len = w[`BSR_CR_BYTE_LEN];
    cr.imm = w[`BSR_CR_IMM];
    cr.qpn = w[`BSR_CR_QPN];
    cr.opcode = w[`BSR_CR_OPCODE];
    cr.status = w[`BSR_CR_STATUS];
    cr.flags = w[`BSR_CR_FLAGS];
    cr.wqe_idx = w[`BSR_CR_WQE_IDX];
    cr.wait_en = w[`BSR_CR_WAIT_EN];
    cr.wait_seq = w[`BSR_CR_WAIT_SEQ];
    cr.source = 2'(source);
    return cr;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < 3; s++) begin
      if (rst) begin
        s_cr_valid[s] <= 1'b0;
      end else begin
        if (s_cr_valid[s] && s_cr_ready[s]) begin
          cr_t cr;
          cr = unpack_cr(s_cr_data[s*CR_W+:CR_W], s);
          if (status_override.exists(cr.wr_id)) begin
            cr.status = status_override[cr.wr_id];
            status_override.delete(cr.wr_id);
          end
          if (cr.cqn < NUM_CQ_USED && !cr.flags[`BSR_CR_FLAG_NO_CQE] &&
              !cr.flags[`BSR_CR_FLAG_RANGE])
            pending[cr.cqn].push_back(cr);
        end
        if (!s_cr_valid[s] || s_cr_ready[s]) begin
          if (cr_q[s].size() > 0 && $urandom_range(99) < cr_valid_pct) begin
            s_cr_valid[s] <= 1'b1;
            s_cr_data[s*CR_W+:CR_W] <= pack_cr(cr_q[s].pop_front());
          end else begin
            s_cr_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // MSI-X table read port, data one cycle after the index, and the mask flops
  always @(posedge clk) begin
    s_msix_rd_data <= msix_table[m_msix_rd_index];
    for (int v = 0; v < 64; v++) s_msix_mask[v] <= msix_table[v][96];
  end

  // host writes: check each one against the reference as it is issued
  always @(posedge clk) begin
    if (rst) begin
      m_wr_req_ready <= 1'b0;
      s_wr_next_seq  <= 16'hFFC0;
      s_wr_done_seq  <= 16'hFFC0;
      s_wr_err_valid <= 1'b0;
    end else begin
      logic [15:0] next;
      next = s_wr_next_seq;
      if (m_wr_req_valid && m_wr_req_ready) begin
        wr_t w;
        w.addr  = m_wr_req_addr;
        w.seq   = next;
        w.due   = cycle + $urandom_range(lat_max, lat_min);
        w.kind  = 2'd0;
        w.bytes = '0;
        if (m_wr_req_src != 1'b0 || m_wr_req_release != 1'b0) begin
          $display("ERROR: write is not inline");
          errors++;
        end
        for (int i = 0; i < err_addr.size(); i++) begin
          if (err_addr[i] >= m_wr_req_addr && err_addr[i] < m_wr_req_addr + 64'(m_wr_req_len)) begin
            err_seq[int'(next)] = 1'b1;
            err_addr.delete(i);
            break;
          end
        end
        check_write(m_wr_req_addr, int'(m_wr_req_len), m_wr_req_data, next);
        inflight.push_back(w);
        next = next + 1'b1;
      end
      if ($urandom_range(99) < other_write_pct) begin
        wr_t w;
        w.addr  = 64'd0;
        w.seq   = next;
        w.due   = cycle + $urandom_range(lat_max, lat_min);
        w.kind  = 2'd3;
        w.bytes = '0;
        inflight.push_back(w);
        next = next + 1'b1;
      end
      s_wr_next_seq  <= next;
      m_wr_req_ready <= $urandom_range(99) < wr_ready_pct;

      // B responses: an errored write completes once its error is taken
      if (s_wr_err_valid && s_wr_err_ready) begin
        done_map[int'(s_wr_err_seq)] = 1'b1;
        s_wr_err_valid <= 1'b0;
      end
      for (int n = 0; n < 2; n++) begin
        for (int i = 0; i < inflight.size(); i++) begin
          if (inflight[i].due <= cycle) begin
            if (err_seq.exists(int'(inflight[i].seq))) begin
              if (!s_wr_err_valid && n == 0) begin
                s_wr_err_valid <= 1'b1;
                s_wr_err_seq   <= inflight[i].seq;
                s_wr_err_tag   <= 8'd0;
                err_seq.delete(int'(inflight[i].seq));
                inflight.delete(i);
              end
            end else begin
              done_map[int'(inflight[i].seq)] = 1'b1;
              inflight.delete(i);
            end
            break;
          end
        end
      end
      begin
        logic [15:0] done;
        done = s_wr_done_seq;
        for (int n = 0; n < 3; n++) begin
          if (done_map.exists(int'(done))) begin
            done_map.delete(int'(done));
            done = done + 1'b1;
          end
        end
        s_wr_done_seq <= done;
      end
    end
  end

  `include "tb_bsr_cq_ref.svh"

  always @(posedge clk) begin
    if (!rst) begin
      stat_cqe_count <= stat_cqe_count + int'(stat_cqe);
      stat_eqe_count <= stat_eqe_count + int'(stat_eqe);
      stat_msix_count <= stat_msix_count + int'(stat_msix);
      drops <= drops + int'(stat_cqe_drop);
      eqe_drops <= eqe_drops + int'(stat_eqe_drop);
    end
  end

  always @(posedge clk) begin
    if (rst) m_qperr_ready <= 1'b0;
    else m_qperr_ready <= $urandom_range(1);
  end

  // count items taken right behind a table write of their own CQ
  int tw_then_same_cq = 0;

  always @(posedge clk) begin
    if (!rst && u_dut.u_ring.p1_valid_reg && u_dut.u_ring.p1_kind_reg == 2'd2 &&
        u_dut.u_ring.take_cr && u_dut.u_ring.p0_cqn == u_dut.u_ring.p1_cqn_reg) begin
      tw_then_same_cq++;
    end
  end

  `include "tb_bsr_cq_flush.svh"
  `include "tb_bsr_cq_setup.svh"
  `include "tb_bsr_cq_merge.svh"
  `include "tb_bsr_cq_pair.svh"
  `include "tb_bsr_cq_msix.svh"

  task automatic finish_test();
    if (stat_cqe_count != cqe_total || stat_eqe_count != eqe_total ||
        stat_msix_count != msix_seen) begin
      $display("ERROR: statistics %0d %0d %0d, writes %0d %0d %0d", stat_cqe_count, stat_eqe_count,
               stat_msix_count, cqe_total, eqe_total, msix_seen);
      errors++;
    end
    $display("cq: %0d CQEs, %0d EQEs, %0d MSI-X writes, %0d drops", cqe_total, eqe_total,
             msix_seen, drops);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endtask

  initial begin
    longint start;
    int start_count;
    string check_name;

    s_tw_valid = 1'b0;
    s_event_valid = 1'b0;
    s_srq_limit_valid = 1'b0;
    s_qperr_valid = 1'b0;
    foreach (cq_move_pending[c]) cq_move_pending[c] = 1'b0;
    for (int v = 0; v < 64; v++) begin
      msix_table[v] = '0;
      msix_table[v][63:0] = MSIX_AREA + 64'(v) * 64'h100 + 64'(4 * $urandom_range(7));
      msix_table[v][95:64] = $urandom;
      msix_table[v][96] = (v == 9);
    end

    repeat (10) @(posedge clk);
    if (s_tw_ready || s_db_ready || s_cr_ready != 3'b000 || m_wr_req_valid || s_event_ready ||
        s_srq_limit_ready || s_qperr_ready || s_wr_err_ready || s_flush_ready || m_local_valid ||
        m_rd_req_valid) begin
      $display("ERROR: a port is active during reset");
      errors++;
    end
    rst <= 1'b0;
    @(posedge clk);
    if (m_msix_pending !== 64'd0) begin
      $display("ERROR: MSI-X pending bits %h after reset", m_msix_pending);
      errors++;
    end

    $display("cq: loading CQs and EQs");
    setup_eq(0, 3, 0, 1'b0);
    setup_eq(1, 2, 3, 1'b1);
    setup_eq(2, 4, 9, 1'b1);
    setup_eq(3, 5, 5, 1'b0);
    setup_cq(0, 2, 0, 1'b0);
    setup_cq(1, 3, 1, 1'b1);
    setup_cq(2, 3, 2, 1'b1);
    setup_cq(3, 4, 3, 1'b1);
    setup_cq(4, 2, 3, 1'b0);
    setup_cq(5, 6, 0, 1'b0);
    setup_cq(6, 2, 3, 1'b1);
    setup_cq(7, 5, 0, 1'b0);

    // rows that run one check alone
    if ($value$plusargs("check=%s", check_name)) begin
      if (check_name == "pair") pair_checks();
      else if (check_name == "wait_fill") wait_fill_checks();
      else if (check_name == "msix_pending") msix_pending_checks();
      else begin
        $display("ERROR: unknown check %s", check_name);
        errors++;
      end
      finish_test();
    end

    $display("cq: entry layout and owner bit over several ring passes");
    cr_valid_pct = 8;
    for (int i = 0; i < 40; i++) cr_q[0].push_back(make_cr(0, 7, 0));
    for (int i = 0; i < 40; i++) cr_q[1].push_back(make_cr(4, 8, 1));
    wait_quiet(20000);
    if (cq_written[0] != 40 || cq_written[4] != 40) begin
      $display("ERROR: ring passes wrote %0d and %0d entries", cq_written[0], cq_written[4]);
      errors++;
    end

    $display("cq: many QPs on one CQ back to back");
    other_write_pct = 0;
    cr_valid_pct = 100;
    start_count = cq_written[5];
    for (int i = 0; i < 300; i++) begin
      cr_q[0].push_back(make_cr(5, i % 17, 0));
      cr_q[1].push_back(make_cr(5, 100 + (i % 13), 1));
    end
    start = cycle;
    wait_quiet(20000);
    $display("cq: 600 CQEs to one CQ in %0d cycles", cycle - start);
    if (cq_written[5] - start_count != 600 || cycle - start > 600 + 200) begin
      $display("ERROR: one-CQ run wrote %0d entries in %0d cycles", cq_written[5] - start_count,
               cycle - start);
      errors++;
    end

    $display("cq: waits on write numbers, random traffic on every CQ");
    other_write_pct = 40;
    wr_ready_pct = 70;
    cr_valid_pct = 70;
    for (int i = 0; i < 600; i++) begin
      for (int s = 0; s < 3; s++) begin
        cr_t cr;
        int  c;
        c  = (s == 2) ? 7 : ($urandom_range(1) ? 5 : 7);
        cr = make_cr(c, $urandom_range(5) + s * 10, s);
        if (s == 0 && $urandom_range(1) == 1) begin
          cr.wait_en  = 1'b1;
          cr.wait_seq = s_wr_next_seq + 16'($urandom_range(60));
        end
        cr_q[s].push_back(cr);
      end
    end
    wait_quiet(100000);
    merge_checks();

    $display("cq: table writes inside a stream of completions");
    wr_ready_pct = 100;
    cr_valid_pct = 100;
    cq_auto_consume[7] = 1'b0;
    move_cq(7, 6, 0);
    wait_quiet(5000);
    start_count = cq_written[7];
    tw_then_same_cq = 0;
    for (int i = 0; i < 48; i++) cr_q[i % 2].push_back(make_cr(7, 50 + i % 2, i % 2));
    while (cq_written[7] - start_count < 8) @(posedge clk);
    move_cq_live(7, 6, CQ_AREA + 64'(7) * 64'h1_0000 + 64'h4000);
    repeat (4) @(posedge clk);
    setup_cq(6, 2, 3, 1'b1);
    wait_quiet(20000);
    $display("cq: %0d CQEs before the move, %0d after, %0d items right behind the write",
             moved_at[7], cq_written[7] - start_count - moved_at[7], tw_then_same_cq);
    if (cq_move_pending[7] || moved_at[7] == 0 || cq_written[7] - start_count != 48 ||
        tw_then_same_cq == 0) begin
      $display("ERROR: moved CQ 7 wrote %0d CQEs, %0d before the move, %0d right behind",
               cq_written[7] - start_count, moved_at[7], tw_then_same_cq);
      errors++;
    end
    cq_auto_consume[7] = 1'b1;
    move_cq(7, 5, 0);

    $display("cq: full CQ drops, errs and raises an event");
    wr_ready_pct = 100;
    cr_valid_pct = 100;
    cq_auto_consume[6] = 1'b0;
    start_count = drops;
    for (int i = 0; i < 7; i++) cr_q[2].push_back(make_cr(6, 44, 2));
    expected_events[3].push_back({8'd2, 24'd6});
    repeat (200) @(posedge clk);
    cq_err[6] = 1'b1;
    wait_quiet(20000);
    if (cq_written[6] != 4 || drops - start_count != 3) begin
      $display("ERROR: full CQ wrote %0d and dropped %0d", cq_written[6], drops - start_count);
      errors++;
    end
    pending[6].delete();

    $display("cq: armed CQ, EQE and MSI-X in order");
    db_q.push_back(doorbell(1, 1, 0, 2'b01));
    db_q.push_back(doorbell(0, 1, cq_prod[1], 2'b01));
    repeat (20) @(posedge clk);
    cr_q[0].push_back(make_cr(1, 3, 0));
    expected_events[1].push_back({8'd0, 24'd1});
    msix_expected.push_back(3);
    wait_quiet(20000);
    // disarmed now: another CQE raises nothing
    cr_q[0].push_back(make_cr(1, 3, 0));
    wait_quiet(20000);
    // solicited arm fires only on a solicited CQE; EQ 2 uses a masked vector
    db_q.push_back(doorbell(1, 2, eq_prod[2], 2'b01));
    db_q.push_back(doorbell(0, 2, cq_prod[2], 2'b10));
    repeat (20) @(posedge clk);
    begin
      cr_t cr;
      cr = make_cr(2, 9, 1);
      cr.flags = 8'h00;
      cr_q[1].push_back(cr);
      cr = make_cr(2, 9, 1);
      cr.flags = 8'h02;
      cr_q[1].push_back(cr);
      expected_events[2].push_back({8'd0, 24'd2});
    end
    wait_quiet(20000);

    $display("cq: a failed CQE write puts the CQ in error and tells EQ 0");
    err_addr.push_back(cq_base[3] + 64'((cq_prod[3] % (1 << cq_log[3])) * 32));
    cr_q[0].push_back(make_cr(3, 21, 0));
    expected_events[0].push_back({8'd2, 24'd3});
    wait_quiet(20000);
    cq_err[3]   = 1'b1;
    start_count = drops;
    for (int i = 0; i < 3; i++) cr_q[0].push_back(make_cr(3, 21, 0));
    repeat (300) @(posedge clk);
    if (drops - start_count != 3 || pending[3].size() != 3) begin
      $display("ERROR: CQ in error dropped %0d of 3", drops - start_count);
      errors++;
    end
    pending[3].delete();

    $display("cq: asynchronous events and QP errors on EQ 0");
    s_event_valid  <= 1'b1;
    s_event_type   <= 8'd5;
    s_event_source <= 24'h00_1234;
    expected_events[0].push_back({8'd5, 24'h00_1234});
    @(posedge clk);
    while (!s_event_ready) @(posedge clk);
    s_event_valid <= 1'b0;
    s_qperr_valid <= 1'b1;
    s_qperr_qpn   <= 16'hBEEF;
    expected_events[0].push_back({8'd1, 24'h00_BEEF});
    @(posedge clk);
    while (!s_qperr_ready) @(posedge clk);
    s_qperr_valid <= 1'b0;
    start = cycle;
    while (!(m_qperr_valid && m_qperr_ready)) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        $display("ERROR: QP error never reached the cache");
        errors++;
        break;
      end
    end
    if (m_qperr_qpn != 16'hBEEF) begin
      $display("ERROR: QP error for QPN %h", m_qperr_qpn);
      errors++;
    end
    wait_quiet(20000);

    $display("cq: a failed EQE write puts the EQ in error and tells EQ 0");
    err_addr.push_back(eq_base[2] + 64'((eq_prod[2] % (1 << eq_log[2])) * 16));
    db_q.push_back(doorbell(0, 2, cq_prod[2], 2'b01));
    repeat (20) @(posedge clk);
    cr_q[1].push_back(make_cr(2, 9, 1));
    expected_events[2].push_back({8'd0, 24'd2});
    expected_events[0].push_back({8'd6, 24'd2});
    wait_quiet(20000);
    if (err_addr.size() != 0) begin
      $display("ERROR: the EQE to fail was never written");
      errors++;
    end

    $display("cq: responder errors write their CQE and move the QP to ERR");
    begin
      cr_t cr;
      cr = make_cr(7, 24'h77, 1);
      cr.status = `BSR_ST_REM_INV_REQ_ERR;
      cr_q[1].push_back(cr);
      expected_events[0].push_back({8'd1, 24'h77});
      cr = make_cr(7, 24'h78, 1);
      cr.status = `BSR_ST_REM_ACCESS_ERR;
      cr.flags = 8'h80;
      cr_q[1].push_back(cr);
      expected_events[0].push_back({8'd1, 24'h78});
    end
    wait_quiet(20000);

    $display("cq: a failed placement write fails the receive completion that covers it");
    begin
      cr_t cr;
      logic [15:0] seq;
      seq = s_wr_done_seq - 16'd6;
      @(posedge clk);
      s_perr_valid <= 1'b1;
      s_perr_slot  <= 10'd17;
      s_perr_seq   <= seq;
      @(posedge clk);
      s_perr_valid <= 1'b0;
      // an earlier message of the slot, a message of another slot, then the covering one
      cr = make_cr(5, 24'h91, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = seq - 16'd1;
      cr_slot[cr.wr_id] = 10'd17;
      cr_q[1].push_back(cr);
      cr = make_cr(5, 24'h92, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = seq + 16'd1;
      cr_slot[cr.wr_id] = 10'd18;
      cr_q[1].push_back(cr);
      cr = make_cr(5, 24'h91, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = seq + 16'd2;
      cr_slot[cr.wr_id] = 10'd17;
      status_override[cr.wr_id] = `BSR_ST_LOC_QP_OP_ERR;
      cr_q[1].push_back(cr);
      expected_events[0].push_back({8'd1, 24'h91});
      // the error is taken once
      cr = make_cr(5, 24'h91, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = seq + 16'd3;
      cr_slot[cr.wr_id] = 10'd17;
      cr_q[1].push_back(cr);
    end
    wait_quiet(20000);

    $display("cq: a fill of the slot ends a placement error that no completion took");
    begin
      cr_t cr;
      logic [15:0] seq;
      seq = s_wr_done_seq - 16'd6;
      @(posedge clk);
      s_perr_valid <= 1'b1;
      s_perr_slot  <= 10'd20;
      s_perr_seq   <= seq;
      @(posedge clk);
      s_perr_valid <= 1'b0;
      s_fill_valid <= 1'b1;
      s_fill_slot  <= 10'd20;
      repeat (3) @(posedge clk);
      s_fill_valid <= 1'b0;
      cr = make_cr(5, 24'h93, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = seq + 16'd1;
      cr_slot[cr.wr_id] = 10'd20;
      cr_q[1].push_back(cr);
    end
    wait_quiet(20000);

    $display("cq: flush ranges complete every WQE in posting order");
    start_count = rd_count;
    cr_valid_pct = 60;
    flush_range(7, 16'h60, SQ_AREA, 4, 16'd3, 16'd12, 1'b0);
    flush_range(7, 16'h61, SQ_AREA + 64'h1_0000, 3, 16'hFFFC, 16'd3, 1'b0);
    flush_range(7, 16'h62, SQ_AREA + 64'h2_0F40, 6, 16'd0, 16'd10, 1'b0);
    flush_range(7, 16'h63, SQ_AREA + 64'h3_0000, 5, 16'd5, 16'd5, 1'b0);
    flush_range(5, 16'h64, SQ_AREA + 64'h4_0000, 7, 16'd100, 16'd131, 1'b0);
    for (int i = 0; i < 40; i++) cr_q[0].push_back(make_cr(7, 16'h60 + (i % 3), 0));
    wait_quiet(50000);
    $display("cq: %0d flush reads", rd_count - start_count);

    $display("cq: a failed flush read completes its WQEs with WR_ID zero");
    flush_range(7, 16'h65, SQ_AREA + 64'h5_0000, 4, 16'd0, 16'd6, 1'b1);
    wait_quiet(20000);
    rd_err_addr.delete();

    $display("cq: the flush hand-off waits behind requester completions and goes to the cache");
    begin
      logic [15:0] wait_seq;
      wait_seq = s_wr_next_seq + 16'd30;
      for (int i = 0; i < 4; i++) begin
        cr_t cr;
        cr = make_cr(7, 16'h66, 0);
        cr.wait_en = 1'b1;
        cr.wait_seq = wait_seq;
        cr_q[0].push_back(cr);
      end
      while (cr_q[0].size() != 0 || s_cr_valid[0]) @(posedge clk);
      s_flush_valid  <= 1'b1;
      s_flush_qpn    <= 16'h66;
      s_flush_sq_idx <= 16'h1234;
      @(posedge clk);
      while (!s_flush_ready) @(posedge clk);
      if (!after16(s_wr_done_seq, wait_seq)) begin
        $display("ERROR: flush hand-off taken ahead of the requester completions before it");
        errors++;
      end
      s_flush_valid <= 1'b0;
    end
    @(posedge clk);
    if (!m_local_valid || m_local_data[`BSR_LI_KIND] != `BSR_LK_FLUSH ||
        m_local_data[`BSR_LI_QPN] != 16'h66 || m_local_data[`BSR_LI_BODY] != 256'h1234) begin
      $display("ERROR: flush local item %h", m_local_data);
      errors++;
    end
    wait_quiet(20000);

    $display("cq: receive flush ranges wait behind the responder's requests and keep posting order");
    begin
      cr_t cr;
      logic [63:0] before_id;
      logic [63:0] first_flush_id;
      int at_before;
      int at_flush;
      cr_valid_pct = 70;
      cr = make_cr(7, 16'h70, 1);
      cr.wait_en = 1'b1;
      cr.wait_seq = s_wr_next_seq + 16'd10;
      before_id = cr.wr_id;
      cr_q[1].push_back(cr);
      first_flush_id = wr_id_next;
      rq_flush_range(7, 16'h70, RQ_AREA, 4, 16'd3, 16'd12, 1'b1, 16'd2, 1'b0, 1'b0);
      rq_flush_range(7, 16'h71, RQ_AREA + 64'h1_0000, 3, 16'hFFFC, 16'd3, 1'b0, 16'd0, 1'b0,
                     1'b0);
      rq_flush_range(7, 16'h72, RQ_AREA + 64'h2_0F40, 7, 16'd0, 16'd11, 1'b0, 16'd0, 1'b0, 1'b0);
      rq_flush_range(7, 16'h73, RQ_AREA + 64'h3_0000, 5, 16'd5, 16'd5, 1'b1, 16'd4, 1'b0, 1'b0);
      rq_flush_range(7, 16'h74, 64'd0, 0, 16'd0, 16'd0, 1'b1, 16'd77, 1'b1, 1'b0);
      rq_flush_range(7, 16'h75, 64'd0, 0, 16'd0, 16'd0, 1'b0, 16'd0, 1'b1, 1'b0);
      rq_flush_range(7, 16'h76, RQ_AREA + 64'h4_0000, 6, 16'd40, 16'd61, 1'b0, 16'd0, 1'b0, 1'b0);
      flush_range(5, 16'h77, SQ_AREA + 64'h6_0000, 4, 16'd0, 16'd9, 1'b0);
      for (int i = 0; i < 20; i++) cr_q[0].push_back(make_cr(5, 16'h78, 0));
      wait_quiet(50000);
      at_before = logged_at(before_id);
      at_flush = logged_at(first_flush_id);
      if (at_before < 0 || at_flush < 0 || at_flush < at_before) begin
        $display("ERROR: flush CQE of QP 70 at %0d, the completion ahead of its range at %0d",
                 at_flush, at_before);
        errors++;
      end
    end

    $display("cq: a failed receive flush read completes its WQEs with WR_ID zero");
    rq_flush_range(7, 16'h79, RQ_AREA + 64'h5_0000, 4, 16'd0, 16'd7, 1'b0, 16'd0, 1'b0, 1'b1);
    wait_quiet(20000);
    rd_err_addr.delete();

    $display("cq: placement errors merge per slot and hold back once no entry is free");
    begin
      cr_t cr;
      logic [15:0] seq;
      seq = s_wr_done_seq - 16'd40;
      for (int i = 0; i < 8; i++) begin
        @(posedge clk);
        while (!s_perr_ready) @(posedge clk);
        s_perr_valid <= 1'b1;
        s_perr_slot  <= 10'(30 + i);
        s_perr_seq   <= seq + 16'(i);
        @(posedge clk);
        s_perr_valid <= 1'b0;
      end
      @(posedge clk);
      if (s_perr_ready) begin
        $display("ERROR: placement error port ready with every entry taken");
        errors++;
      end
      // a ninth slot waits for room, and each covering request frees its slot's entry
      fork
        begin
          s_perr_valid <= 1'b1;
          s_perr_slot  <= 10'd38;
          s_perr_seq   <= seq + 16'd10;
          @(posedge clk);
          while (!s_perr_ready) @(posedge clk);
          s_perr_valid <= 1'b0;
        end
      join_none
      repeat (20) @(posedge clk);
      for (int i = 0; i < 9; i++) begin
        cr = make_cr(5, 24'hA0 + i, 1);
        cr.wait_en = 1'b1;
        cr.wait_seq = seq + 16'(i) + 16'd12;
        cr_slot[cr.wr_id] = 10'(30 + i);
        status_override[cr.wr_id] = `BSR_ST_LOC_QP_OP_ERR;
        cr_q[1].push_back(cr);
        expected_events[0].push_back({8'd1, 24'hA0 + 24'(i)});
      end
      wait_quiet(20000);

      // two errors of one slot: the first request covers only the first, so both are marked
      @(posedge clk);
      s_perr_valid <= 1'b1;
      s_perr_slot  <= 10'd40;
      s_perr_seq   <= seq + 16'd3;
      @(posedge clk);
      s_perr_seq <= seq + 16'd9;
      @(posedge clk);
      s_perr_valid <= 1'b0;
      for (int i = 0; i < 3; i++) begin
        cr = make_cr(5, 24'hB0, 1);
        cr.wait_en = 1'b1;
        cr.wait_seq = seq + 16'(4 + 5 * i);
        cr_slot[cr.wr_id] = 10'd40;
        if (i < 2) status_override[cr.wr_id] = `BSR_ST_LOC_QP_OP_ERR;
        cr_q[1].push_back(cr);
        if (i < 2) expected_events[0].push_back({8'd1, 24'hB0});
      end
      wait_quiet(20000);
    end

    $display("cq: SRQ limit events on EQ 0, behind the other event sources");
    expected_events[0].push_back({8'd5, 24'h00_0C0C});
    expected_events[0].push_back({8'd4, 24'h00_0005});
    expected_events[0].push_back({8'd4, 24'h00_03FF});
    fork
      begin
        s_event_valid  <= 1'b1;
        s_event_type   <= 8'd5;
        s_event_source <= 24'h00_0C0C;
        @(posedge clk);
        while (!s_event_ready) @(posedge clk);
        s_event_valid <= 1'b0;
      end
      begin
        send_srq_limit(10'h005);
        send_srq_limit(10'h3FF);
      end
    join
    wait_quiet(20000);

    $display("cq: limit and last-WQE events of one SRQ close together");
    rq_flush_range(7, 16'h7A, 64'd0, 0, 16'd0, 16'd0, 1'b1, 16'd9, 1'b1, 1'b0);
    repeat (2) @(posedge clk);
    expected_events[0].push_back({8'd4, 24'h00_0009});
    send_srq_limit(10'h009);
    rq_flush_range(7, 16'h7B, 64'd0, 0, 16'd0, 16'd0, 1'b0, 16'd0, 1'b1, 1'b0);
    expected_events[0].push_back({8'd4, 24'h00_000A});
    send_srq_limit(10'h00A);
    wait_quiet(20000);

    // EQ 0 is left in error, so this goes last
    $display("cq: a full EQ drops the event, enters error and reports nothing more");
    begin
      int eqe_before;
      int drops_before;
      eq_auto_consume[0] = 1'b0;
      eqe_before = eqe_total;
      drops_before = eqe_drops;
      for (int i = 0; i < (1 << eq_log[0]) + 3; i++) begin
        if (i < (1 << eq_log[0])) expected_events[0].push_back({8'd5, 24'(i)});
        s_event_valid  <= 1'b1;
        s_event_type   <= 8'd5;
        s_event_source <= 24'(i);
        @(posedge clk);
        while (!s_event_ready) @(posedge clk);
        s_event_valid <= 1'b0;
        repeat (30) @(posedge clk);
      end
      wait_quiet(20000);
      if (eqe_total - eqe_before != (1 << eq_log[0]) || eqe_drops - drops_before != 3) begin
        $display("ERROR: full EQ wrote %0d and dropped %0d", eqe_total - eqe_before,
                 eqe_drops - drops_before);
        errors++;
      end
    end

    $display("cq: an SRQ limit event for EQ 0 in error is dropped");
    begin
      int eqe_before;
      int drops_before;
      eqe_before = eqe_total;
      drops_before = eqe_drops;
      send_srq_limit(10'h011);
      repeat (50) @(posedge clk);
      if (eqe_total != eqe_before || eqe_drops - drops_before != 1) begin
        $display("ERROR: SRQ limit event on EQ 0 in error wrote %0d and dropped %0d",
                 eqe_total - eqe_before, eqe_drops - drops_before);
        errors++;
      end
    end

    finish_test();
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
