// Atomic unit proof harness

`include "bsr_defs.vh"

module bsr_resp_rd_atomic_formal #(
    parameter NUM_JOBS = 4,
    parameter JOB_W = 2,
    parameter NUM_ATOMIC = 2
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_resp_base,
    input wire s_rw_valid,
    input wire [`BSR_QPN_W-1:0] s_rw_qpn,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_rw_index,
    input wire [`BSR_RRD_ENTRY_W-1:0] s_rw_entry,
    input wire s_dr_valid,
    input wire [JOB_W-1:0] s_dr_job,
    input wire [`BSR_QPN_W-1:0] s_dr_qpn,
    input wire [`BSR_PSN_W-1:0] s_dr_psn,
    input wire s_dr_atomic,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_dr_ring,
    input wire s_ai_valid,
    input wire [6:0] s_ai_packet,
    input wire [JOB_W-1:0] s_ai_job,
    input wire [`BSR_QPN_W-1:0] s_ai_qpn,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_ai_index,
    input wire [`BSR_PSN_W-1:0] s_ai_psn,
    input wire [7:0] s_ai_opcode,
    input wire [63:0] s_ai_swap,
    input wire [63:0] s_ai_cmp,
    input wire s_ax_valid,
    input wire [6:0] s_ax_packet,
    input wire s_ax_ok,
    input wire [`BSR_ADDR_W-1:0] s_ax_iova,
    input wire m_ax_res_ready,
    input wire m_rd_req_ready,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [7:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,
    input wire m_wr_req_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    input wire [7:0] s_wr_err_tag,
    input wire m_qperr_ready
);

  wire s_rw_ready;
  wire m_rw_done_valid;
  wire [JOB_W-1:0] m_rw_done_job;
  wire s_dr_ready;
  wire m_dr_res_valid;
  wire [JOB_W-1:0] m_dr_res_job;
  wire m_dr_res_match;
  wire [63:0] m_dr_res_orig;
  wire s_ax_ready;
  wire m_ax_res_valid;
  wire [6:0] m_ax_res_packet;
  wire [63:0] m_ax_res_orig;
  wire m_ax_res_err;
  wire m_rd_req_valid;
  wire [`BSR_ADDR_W-1:0] m_rd_req_addr;
  wire [`BSR_PKTLEN_W-1:0] m_rd_req_len;
  wire [7:0] m_rd_req_tag;
  wire m_wr_req_valid;
  wire [`BSR_ADDR_W-1:0] m_wr_req_addr;
  wire [`BSR_PKTLEN_W-1:0] m_wr_req_len;
  wire [`BSR_DATA_W-1:0] m_wr_req_data;
  wire [7:0] m_wr_req_tag;
  wire s_wr_err_ready;
  wire m_qperr_valid;
  wire [`BSR_QPN_W-1:0] m_qperr_qpn;

  bsr_resp_rd_atomic #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W),
      .NUM_ATOMIC(NUM_ATOMIC)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_resp_base(cfg_resp_base),
      .s_rw_valid(s_rw_valid),
      .s_rw_ready(s_rw_ready),
      .s_rw_qpn(s_rw_qpn),
      .s_rw_index(s_rw_index),
      .s_rw_entry(s_rw_entry),
      .m_rw_done_valid(m_rw_done_valid),
      .m_rw_done_job(m_rw_done_job),
      .s_dr_valid(s_dr_valid),
      .s_dr_ready(s_dr_ready),
      .s_dr_job(s_dr_job),
      .s_dr_qpn(s_dr_qpn),
      .s_dr_psn(s_dr_psn),
      .s_dr_atomic(s_dr_atomic),
      .s_dr_ring(s_dr_ring),
      .m_dr_res_valid(m_dr_res_valid),
      .m_dr_res_job(m_dr_res_job),
      .m_dr_res_match(m_dr_res_match),
      .m_dr_res_orig(m_dr_res_orig),
      .s_ai_valid(s_ai_valid),
      .s_ai_packet(s_ai_packet),
      .s_ai_job(s_ai_job),
      .s_ai_qpn(s_ai_qpn),
      .s_ai_index(s_ai_index),
      .s_ai_psn(s_ai_psn),
      .s_ai_opcode(s_ai_opcode),
      .s_ai_swap(s_ai_swap),
      .s_ai_cmp(s_ai_cmp),
      .s_ax_valid(s_ax_valid),
      .s_ax_ready(s_ax_ready),
      .s_ax_packet(s_ax_packet),
      .s_ax_ok(s_ax_ok),
      .s_ax_iova(s_ax_iova),
      .m_ax_res_valid(m_ax_res_valid),
      .m_ax_res_ready(m_ax_res_ready),
      .m_ax_res_packet(m_ax_res_packet),
      .m_ax_res_orig(m_ax_res_orig),
      .m_ax_res_err(m_ax_res_err),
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
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_ready(s_wr_err_ready),
      .s_wr_err_tag(s_wr_err_tag),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn)
  );

  localparam [2:0] A_FREE = 3'd0;
  localparam [2:0] A_READ = 3'd1;
  localparam [2:0] A_DATA = 3'd2;
  localparam [2:0] A_VALUE = 3'd3;
  localparam [2:0] A_RING = 3'd4;
  localparam [2:0] A_WAIT = 3'd5;
  localparam [2:0] A_RESULT = 3'd6;
  localparam [2:0] A_LOAD = 3'd7;

  integer e;
  integer n;

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // The host answers each atomic read once, in one beat.
  reg [NUM_ATOMIC-1:0] asked_reg;
  wire atomic_read = m_rd_req_valid && m_rd_req_ready && m_rd_req_tag[`BSR_RRD_TAG_ATOMIC];
  wire atomic_data = s_rd_valid && s_rd_tag[`BSR_RRD_TAG_ATOMIC];
  wire data_entry = s_rd_tag[0];

  always @(*) begin
    if (!rst && atomic_data) begin
      assume (asked_reg[data_entry]);
      assume (s_rd_tag[6:1] == 0);
      assume (s_rd_last);
    end
  end

  // reads and value writes of each entry since it was taken
  reg [1:0] reads_reg[0:NUM_ATOMIC-1];
  reg [1:0] writes_reg[0:NUM_ATOMIC-1];
  reg [NUM_ATOMIC-1:0] answered_reg;
  wire value_write = m_wr_req_valid && m_wr_req_ready && m_wr_req_len == 13'd8;
  wire write_entry = m_wr_req_tag[0];
  wire read_entry = m_rd_req_tag[0];
  wire alloc = dut.ax_alloc;
  wire alloc_entry = dut.free_entry;
  wire load = dut.load_pend_reg;
  wire load_entry = dut.load_entry_reg;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ATOMIC; e = e + 1) begin
      if (rst) begin
        asked_reg[e] <= 1'b0;
        answered_reg[e] <= 1'b0;
        reads_reg[e] <= 2'd0;
        writes_reg[e] <= 2'd0;
      end else begin
        // an entry passed to a waiting Atomic starts again like a new one
        if (alloc && alloc_entry == e || load && load_entry == e) begin
          reads_reg[e] <= 2'd0;
          writes_reg[e] <= 2'd0;
          answered_reg[e] <= 1'b0;
        end else begin
          if (atomic_read && read_entry == e) reads_reg[e] <= reads_reg[e] + 1'b1;
          if (value_write && write_entry == e) writes_reg[e] <= writes_reg[e] + 1'b1;
          if (atomic_data && data_entry == e) answered_reg[e] <= 1'b1;
        end
        if (atomic_read && read_entry == e) asked_reg[e] <= 1'b1;
        else if (atomic_data && data_entry == e) asked_reg[e] <= 1'b0;
      end
    end
  end

  // Number the host writes as the DMA unit does. Other clients may take numbers in any cycle,
  // and the done number never passes the next number nor trails it by more than the window.
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam [SEQ_W-1:0] WINDOW = 1024;
  localparam [SEQ_W-1:0] HALF = 1 << (SEQ_W - 1);
  reg [SEQ_W-1:0] next_seq_reg;
  reg [SEQ_W-1:0] done_seq_reg;
  wire [SEQ_W-1:0] next_step = s_wr_next_seq - next_seq_reg;
  wire [SEQ_W-1:0] done_step = s_wr_done_seq - done_seq_reg;
  wire atomic_write = m_wr_req_valid && m_wr_req_ready && m_wr_req_tag[7];

  always @(posedge clk) begin
    if (rst) begin
      next_seq_reg <= s_wr_next_seq;
      done_seq_reg <= s_wr_next_seq;
    end else begin
      next_seq_reg <= s_wr_next_seq + atomic_write;
      done_seq_reg <= s_wr_done_seq;
    end
  end

  always @(*) begin
    if (rst) begin
      assume (s_wr_done_seq == s_wr_next_seq);
    end else begin
      assume (next_step <= 3);
      assume (done_step <= next_seq_reg - done_seq_reg);
      assume (s_wr_next_seq - s_wr_done_seq <= WINDOW);
    end
  end

  // whether the last value or ring write of each entry has its response
  reg [SEQ_W-1:0] last_seq_reg[0:NUM_ATOMIC-1];
  reg [NUM_ATOMIC-1:0] write_done_reg;
  reg [NUM_ATOMIC-1:0] loaded_reg;
  wire [SEQ_W-1:0] last_gap[0:NUM_ATOMIC-1];

  genvar g;
  generate
    for (g = 0; g < NUM_ATOMIC; g = g + 1) begin : g_last
      assign last_gap[g] = s_wr_done_seq - last_seq_reg[g];
    end
  endgenerate

  always @(posedge clk) begin
    for (e = 0; e < NUM_ATOMIC; e = e + 1) begin
      if (rst) begin
        write_done_reg[e] <= 1'b1;
        loaded_reg[e] <= 1'b0;
      end else begin
        if (atomic_write && write_entry == e) begin
          last_seq_reg[e]   <= s_wr_next_seq;
          write_done_reg[e] <= 1'b0;
        end else if (last_gap[e] != 0 && !last_gap[e][SEQ_W-1]) begin
          write_done_reg[e] <= 1'b1;
        end
        if (alloc && alloc_entry == e) loaded_reg[e] <= 1'b0;
        if (load && load_entry == e) loaded_reg[e] <= 1'b1;
      end
    end
  end

  // no two atomics on one word, and each runs its read and its write once
  always @(*) begin
    if (!rst) begin
      if (dut.state_reg[0] != A_FREE && dut.state_reg[1] != A_FREE) begin
        assert (dut.addr_reg[0] != dut.addr_reg[1]);
      end
      if (alloc) assert (dut.state_reg[alloc_entry] == A_FREE);
      if (atomic_read) begin
        assert (dut.state_reg[read_entry] == A_READ);
        assert (reads_reg[read_entry] == 0);
        if (loaded_reg[read_entry]) assert (write_done_reg[read_entry]);
      end
      if (value_write) begin
        assert (dut.state_reg[write_entry] == A_VALUE);
        assert (writes_reg[write_entry] == 0);
        assert (answered_reg[write_entry]);
      end
    end
  end

  // helper invariants for the induction
  always @(*) begin
    if (!rst) begin
      for (n = 0; n < NUM_ATOMIC; n = n + 1) begin
        assert (dut.state_reg[n] <= A_RESULT || dut.state_reg[n] == A_LOAD);
        assert (reads_reg[n] <= 1 && writes_reg[n] <= 1);
        assert (asked_reg[n] ==
            (dut.state_reg[n] == A_DATA && !(dut.c0_valid_reg && dut.c0_entry_reg == n) &&
             !(dut.c1_valid_reg && dut.c1_entry_reg == n)));
        if (dut.state_reg[n] == A_READ)
          assert (reads_reg[n] == 0 && writes_reg[n] == 0 && !answered_reg[n]);
        if (dut.state_reg[n] == A_DATA) assert (reads_reg[n] == 1 && writes_reg[n] == 0);
        if (dut.state_reg[n] == A_VALUE)
          assert (reads_reg[n] == 1 && writes_reg[n] == 0 && answered_reg[n]);
        if (dut.state_reg[n] >= A_RING) assert (reads_reg[n] == 1 && answered_reg[n]);
      end
      if (load) assert (dut.state_reg[load_entry] == A_LOAD);
      // an entry with a write still open keeps its number and holds no new Atomic yet
      for (n = 0; n < NUM_ATOMIC; n = n + 1) begin
        if (!write_done_reg[n]) begin
          assert (dut.state_reg[n] == A_RING || dut.state_reg[n] == A_WAIT);
          assert (dut.seq_reg[n] == last_seq_reg[n]);
          assert (last_seq_reg[n] - done_seq_reg < next_seq_reg - done_seq_reg);
        end
      end
      // a request held for the port keeps an entry that still waits for it
      if (dut.rd_hold_reg && dut.rd_hold_atomic_reg) begin
        assert (dut.state_reg[dut.rd_hold_entry_reg] == A_READ);
      end
      if (dut.wr_hold_reg && dut.wr_hold_atomic_reg) begin
        assert (dut.state_reg[dut.wr_hold_entry_reg] == A_VALUE ||
                dut.state_reg[dut.wr_hold_entry_reg] == A_RING);
      end
      if (dut.c0_valid_reg) begin
        assert (dut.state_reg[dut.c0_entry_reg] == A_DATA);
        assert (answered_reg[dut.c0_entry_reg]);
        assert (!(dut.c1_valid_reg && dut.c1_entry_reg == dut.c0_entry_reg));
      end
      if (dut.c1_valid_reg) begin
        assert (dut.state_reg[dut.c1_entry_reg] == A_DATA);
        assert (answered_reg[dut.c1_entry_reg]);
      end
    end
  end

endmodule
