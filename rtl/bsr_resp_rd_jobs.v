// Responder read and atomic job pool

`include "bsr_defs.vh"

module bsr_resp_rd_jobs #(
    parameter NUM_JOBS = 32,
    parameter JOB_W = 5
) (
    input wire clk,
    input wire rst,

    // new jobs from the slice pipeline
    input wire s_alloc_valid,
    input wire [1:0] s_alloc_kind,
    input wire [`BSR_SLOT_W-1:0] s_alloc_slot,
    input wire [`BSR_QPN_W-1:0] s_alloc_qpn,
    input wire [`BSR_PD_W-1:0] s_alloc_pd,
    input wire [2:0] s_alloc_pmtu,
    input wire [7:0] s_alloc_opcode,
    input wire [`BSR_PSN_W-1:0] s_alloc_psn,
    input wire [`BSR_MSN_W-1:0] s_alloc_msn,
    input wire [`BSR_ADDR_W-1:0] s_alloc_va,
    input wire [`BSR_KEY_W-1:0] s_alloc_rkey,
    input wire [`BSR_LEN_W-1:0] s_alloc_len,
    input wire [63:0] s_alloc_swap,
    input wire [63:0] s_alloc_cmp,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_alloc_ring_index,
    input wire s_alloc_pred_valid,
    input wire [JOB_W-1:0] s_alloc_pred,
    input wire s_alloc_fence_wait,
    input wire [`BSR_WSEQ_W-1:0] s_alloc_wait_seq,
    output wire [JOB_W-1:0] m_free_index,
    output wire [JOB_W:0] m_free_count,

    // fenced snapshot left
    input wire s_leave_valid,
    input wire s_leave_kill,

    // failed placement write of a QP
    input wire s_werr_valid,
    input wire [`BSR_SLOT_W-1:0] s_werr_slot,
    input wire [`BSR_WSEQ_W-1:0] s_werr_seq,
    input wire [`BSR_SLOT_W-1:0] s_leave_slot,

    // newer MSN of a QP and the write number it waits for
    input wire s_msn_valid,
    input wire [`BSR_SLOT_W-1:0] s_msn_slot,
    input wire [`BSR_MSN_W-1:0] s_msn,
    input wire [`BSR_WSEQ_W-1:0] s_msn_seq,

    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    // packets
    output reg m_pkt_valid,
    input wire s_pkt_room,
    output reg [JOB_W-1:0] m_pkt_job,
    output reg [`BSR_SLOT_W-1:0] m_pkt_slot,
    output reg [`BSR_QPN_W-1:0] m_pkt_qpn,
    output reg [1:0] m_pkt_kind,
    output reg [7:0] m_pkt_opcode,
    output reg [`BSR_PSN_W-1:0] m_pkt_psn,
    output reg [`BSR_MSN_W-1:0] m_pkt_msn,
    output reg [`BSR_ADDR_W-1:0] m_pkt_va,
    output reg [`BSR_PKTLEN_W-1:0] m_pkt_len,
    output reg [`BSR_KEY_W-1:0] m_pkt_key,
    output reg [`BSR_PD_W-1:0] m_pkt_pd,
    output reg [`BSR_ACC_W-1:0] m_pkt_access,
    output reg m_pkt_last,
    output reg [63:0] m_pkt_orig,
    output wire [`BSR_RRD_RING_IDX_W-1:0] m_pkt_ring_index,
    output wire [7:0] m_pkt_req_opcode,
    output wire [63:0] m_pkt_swap,
    output wire [63:0] m_pkt_cmp,

    // ring entries of new Reads and Atomics
    output wire m_rw_valid,
    input wire m_rw_ready,
    output wire [`BSR_QPN_W-1:0] m_rw_qpn,
    output wire [`BSR_RRD_RING_IDX_W-1:0] m_rw_index,
    output wire [`BSR_RRD_ENTRY_W-1:0] m_rw_entry,
    input wire s_rw_done_valid,
    input wire [JOB_W-1:0] s_rw_done_job,

    // duplicate search
    output wire m_dr_valid,
    input wire m_dr_ready,
    output wire [JOB_W-1:0] m_dr_job,
    output wire [`BSR_QPN_W-1:0] m_dr_qpn,
    output wire [`BSR_PSN_W-1:0] m_dr_psn,
    output wire m_dr_atomic,
    output wire [`BSR_RRD_RING_IDX_W-1:0] m_dr_ring,
    input wire s_dr_res_valid,
    input wire [JOB_W-1:0] s_dr_res_job,
    input wire s_dr_res_match,
    input wire [63:0] s_dr_res_orig,

    // packet queue reports
    input wire s_end_valid,
    output wire s_end_ready,
    input wire [JOB_W-1:0] s_end_job,
    input wire s_end_err,
    input wire s_fail_valid,
    input wire [JOB_W-1:0] s_fail_job,
    output wire [NUM_JOBS-1:0] kill_jobs,

    // job ends to the slice pipeline
    output wire m_jend_valid,
    input wire m_jend_ready,
    output wire [`BSR_SLOT_W-1:0] m_jend_slot,
    output wire [`BSR_QPN_W-1:0] m_jend_qpn,
    output wire m_jend_new,
    output wire m_jend_err
);

  localparam SEQ_W = `BSR_WSEQ_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam LEN_W = `BSR_LEN_W;
  localparam PKT_LEN_W = `BSR_PKTLEN_W;
  localparam IDX_W = `BSR_RRD_RING_IDX_W;
  localparam ENTRY_W = `BSR_RRD_ENTRY_W;

  // job kinds
  localparam [1:0] JK_READ = 2'd0;
  localparam [1:0] JK_ATOMIC = 2'd1;
  localparam [1:0] JK_DUP_READ = 2'd2;
  localparam [1:0] JK_DUP_ATOMIC = 2'd3;

  // packet kinds
  localparam [1:0] PK_READ = 2'd0;
  localparam [1:0] PK_ATOMIC = 2'd1;
  localparam [1:0] PK_REPLAY = 2'd2;
  localparam [1:0] PK_MARKER = 2'd3;

  // duplicate search states
  localparam [1:0] DS_NONE = 2'd0;
  localparam [1:0] DS_NEED = 2'd1;
  localparam [1:0] DS_BUSY = 2'd2;

  // per-job state
  reg [NUM_JOBS-1:0] valid_reg;
  reg [NUM_JOBS-1:0] pred_wait_reg;
  reg [NUM_JOBS-1:0] fence_wait_reg;
  reg [NUM_JOBS-1:0] armed_reg;
  reg [NUM_JOBS-1:0] ring_wait_reg;
  reg [NUM_JOBS-1:0] entry_wait_reg;
  reg [NUM_JOBS-1:0] issued_reg;
  reg [NUM_JOBS-1:0] kill_reg;
  reg [NUM_JOBS-1:0] matched_reg;
  reg [NUM_JOBS-1:0] first_reg;
  reg [NUM_JOBS-1:0] failed_reg;
  reg [1:0] kind_reg[0:NUM_JOBS-1];
  reg [1:0] search_reg[0:NUM_JOBS-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_JOBS-1];
  reg [JOB_W-1:0] pred_reg[0:NUM_JOBS-1];
  reg [SEQ_W-1:0] wait_seq_reg[0:NUM_JOBS-1];
  reg [SEQ_W-1:0] alloc_seq_reg[0:NUM_JOBS-1];
  reg [PSN_W-1:0] psn_reg[0:NUM_JOBS-1];
  reg [`BSR_ADDR_W-1:0] va_reg[0:NUM_JOBS-1];
  reg [LEN_W-1:0] remain_reg[0:NUM_JOBS-1];
  reg [`BSR_MSN_W-1:0] msn_reg[0:NUM_JOBS-1];
  reg [`BSR_MSN_W-1:0] msn_pend_reg[0:NUM_JOBS-1];
  reg [SEQ_W-1:0] msn_seq_reg[0:NUM_JOBS-1];
  reg [NUM_JOBS-1:0] msn_wait_reg;

  // a job has issued its last packet and, for an Atomic, its result entry
  wire [NUM_JOBS-1:0] issue_done = issued_reg & ~ring_wait_reg;

  assign kill_jobs = kill_reg;

  // free entries
  reg [JOB_W-1:0] free_index;
  integer i;

  always @(*) begin
    free_index = {JOB_W{1'b0}};
    for (i = NUM_JOBS - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_index = i[JOB_W-1:0];
      end
    end
  end

  // Count the free entries in a register, because a count of the valid bits ran too long
  // ahead of the admission of a response entry.
  localparam [JOB_W:0] ALL_FREE = NUM_JOBS;
  reg [JOB_W:0] free_count_reg;
  wire end_take;

  always @(posedge clk) begin
    if (rst) begin
      free_count_reg <= ALL_FREE;
    end else begin
      free_count_reg <= free_count_reg + {{JOB_W{1'b0}}, end_take} - {{JOB_W{1'b0}}, s_alloc_valid};
    end
  end

  assign m_free_index = free_index;
  assign m_free_count = free_count_reg;

  // job fields that do not change
  localparam STATIC_W = `BSR_QPN_W + `BSR_PD_W + 3 + 8 + `BSR_KEY_W + 64 + 64 + `BSR_MSN_W + IDX_W;
  wire [STATIC_W-1:0] static_out;
  reg [JOB_W-1:0] pick_job;
  reg [JOB_W-1:0] search_job;
  reg search_found;
  wire pick;
  wire search_pick;
  wire dr_free;
  wire entry_read;
  wire [JOB_W-1:0] entry_job;

  bsr_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_alloc_valid),
      .wr_addr(free_index),
      .wr_data({
        s_alloc_qpn,
        s_alloc_pd,
        s_alloc_pmtu,
        s_alloc_opcode,
        s_alloc_rkey,
        s_alloc_swap,
        s_alloc_cmp,
        s_alloc_msn,
        s_alloc_ring_index
      }),
      .rd_en(entry_read || pick || search_pick),
      // The pick comes late from the wait compares, so it selects last. It is never high
      // together with an entry read.
      .rd_addr(pick ? pick_job : entry_read ? entry_job : search_job),
      .rd_data(static_out)
  );

  wire [`BSR_QPN_W-1:0] st_qpn;
  wire [`BSR_PD_W-1:0] st_pd;
  wire [2:0] st_pmtu;
  wire [7:0] st_opcode;
  wire [`BSR_KEY_W-1:0] st_rkey;
  wire [63:0] st_swap;
  wire [63:0] st_cmp;
  wire [`BSR_MSN_W-1:0] st_msn;
  wire [IDX_W-1:0] st_ring_index;

  assign {st_qpn, st_pd, st_pmtu, st_opcode, st_rkey, st_swap, st_cmp, st_msn, st_ring_index} =
      static_out;

  // issue conditions
  reg [NUM_JOBS-1:0] passed;
  reg [NUM_JOBS-1:0] ready;
  reg [NUM_JOBS-1:0] wants_search;
  reg [SEQ_W-1:0] gap;
  reg p1_valid_reg;
  reg [JOB_W-1:0] p1_job_reg;
  reg p1_search_reg;

  always @(*) begin
    for (i = 0; i < NUM_JOBS; i = i + 1) begin
      gap = s_wr_done_seq - wait_seq_reg[i];
      passed[i] = armed_reg[i] && !gap[SEQ_W-1];
      wants_search[i] = valid_reg[i] && !kill_reg[i] && passed[i] && search_reg[i] == DS_NEED;
      // a killed job only sends its end marker, so it waits for nothing but its search
      ready[i] = valid_reg[i] && !issued_reg[i] && !entry_wait_reg[i] &&
          search_reg[i] != DS_BUSY &&
          (kill_reg[i] || !pred_wait_reg[i] && !fence_wait_reg[i] && passed[i] &&
           search_reg[i] == DS_NONE) &&
          !(p1_valid_reg && !p1_search_reg && p1_job_reg == i[JOB_W-1:0]);
    end
  end

  // pick a duplicate to search, lowest index first

  always @(*) begin
    search_job   = {JOB_W{1'b0}};
    search_found = 1'b0;
    for (i = NUM_JOBS - 1; i >= 0; i = i - 1) begin
      if (wants_search[i]) begin
        search_job   = i[JOB_W-1:0];
        search_found = 1'b1;
      end
    end
  end

  // round-robin pick of the next packet
  wire [NUM_JOBS-1:0] grant;
  wire any_ready = |ready;
  assign pick = any_ready && s_pkt_room && !entry_read;
  assign search_pick = !pick && !entry_read && search_found && dr_free;

  bsr_arb_rr #(
      .N(NUM_JOBS)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(ready),
      .accept(pick),
      .grant(grant)
  );

  always @(*) begin
    pick_job = {JOB_W{1'b0}};
    for (i = 0; i < NUM_JOBS; i = i + 1) begin
      if (grant[i]) begin
        pick_job = i[JOB_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= pick || search_pick;
    end
  end

  always @(posedge clk) begin
    if (pick || search_pick) begin
      p1_job_reg <= pick ? pick_job : search_job;
      p1_search_reg <= !pick;
    end
  end

  // duplicate search request, one held at a time
  reg dr_valid_reg;
  reg [JOB_W-1:0] dr_job_reg;
  reg [`BSR_QPN_W-1:0] dr_qpn_reg;
  reg [PSN_W-1:0] dr_psn_reg;
  reg dr_atomic_reg;
  reg [IDX_W-1:0] dr_ring_reg;

  assign dr_free = !dr_valid_reg && !(p1_valid_reg && p1_search_reg);
  assign m_dr_valid = dr_valid_reg;
  assign m_dr_job = dr_job_reg;
  assign m_dr_qpn = dr_qpn_reg;
  assign m_dr_psn = dr_psn_reg;
  assign m_dr_atomic = dr_atomic_reg;
  assign m_dr_ring = dr_ring_reg;

  wire p1_search = p1_valid_reg && p1_search_reg;

  always @(posedge clk) begin
    if (rst) begin
      dr_valid_reg <= 1'b0;
    end else if (p1_search) begin
      dr_valid_reg <= 1'b1;
    end else if (m_dr_ready) begin
      dr_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p1_search) begin
      dr_job_reg <= p1_job_reg;
      dr_qpn_reg <= st_qpn;
      dr_psn_reg <= psn_reg[p1_job_reg];
      dr_atomic_reg <= kind_reg[p1_job_reg] == JK_DUP_ATOMIC;
      dr_ring_reg <= st_ring_index;
    end
  end

  // build the packet
  wire p1 = p1_valid_reg && !p1_search_reg;
  wire [JOB_W-1:0] job = p1_job_reg;
  wire [1:0] p1_kind = kind_reg[job];
  wire p1_marker = kill_reg[job] || (p1_kind == JK_DUP_READ || p1_kind == JK_DUP_ATOMIC) &&
      !matched_reg[job];
  wire [PKT_LEN_W-1:0] pmtu_bytes = 13'd128 << st_pmtu;
  wire [LEN_W-1:0] remain = remain_reg[job];
  wire fits = remain <= {{(LEN_W - PKT_LEN_W) {1'b0}}, pmtu_bytes};
  wire [PKT_LEN_W-1:0] p1_len = fits ? remain[PKT_LEN_W-1:0] : pmtu_bytes;
  wire p1_first = first_reg[job];
  wire [7:0] read_opcode = p1_first && fits ? `BSR_OP_READ_RESP_ONLY : p1_first ?
      `BSR_OP_READ_RESP_FIRST : fits ? `BSR_OP_READ_RESP_LAST : `BSR_OP_READ_RESP_MIDDLE;

  always @(*) begin
    m_pkt_valid = p1;
    m_pkt_job = job;
    m_pkt_slot = slot_reg[job];
    m_pkt_qpn = st_qpn;
    m_pkt_kind = PK_READ;
    m_pkt_opcode = read_opcode;
    m_pkt_psn = psn_reg[job];
    m_pkt_msn = msn_reg[job];
    m_pkt_va = va_reg[job];
    m_pkt_len = p1_len;
    m_pkt_key = st_rkey;
    m_pkt_pd = st_pd;
    m_pkt_access = 4'd1 << `BSR_ACC_REMOTE_READ;
    m_pkt_last = fits;
    m_pkt_orig = va_reg[job];
    if (p1_marker) begin
      m_pkt_kind = PK_MARKER;
      m_pkt_len  = {PKT_LEN_W{1'b0}};
      m_pkt_last = 1'b1;
    end else if (p1_kind == JK_ATOMIC) begin
      m_pkt_kind = PK_ATOMIC;
      m_pkt_opcode = `BSR_OP_ATOMIC_ACK;
      m_pkt_len = {PKT_LEN_W{1'b0}};
      m_pkt_access = 4'd1 << `BSR_ACC_REMOTE_ATOMIC;
      m_pkt_last = 1'b1;
    end else if (p1_kind == JK_DUP_ATOMIC) begin
      m_pkt_kind = PK_REPLAY;
      m_pkt_opcode = `BSR_OP_ATOMIC_ACK;
      m_pkt_len = {PKT_LEN_W{1'b0}};
      m_pkt_last = 1'b1;
    end
  end

  assign m_pkt_ring_index = st_ring_index;
  assign m_pkt_req_opcode = st_opcode;
  assign m_pkt_swap = st_swap;
  assign m_pkt_cmp = st_cmp;

  // Ring entries of new jobs
  // The entry read takes the RAM port ahead of the packet pick, because a job does not issue
  // before its entry is written and a starved entry would stall its QP.
  wire entry_queued;
  wire [$clog2(NUM_JOBS+1)-1:0] unused_entry_count;
  wire [$clog2(4+1)-1:0] rw_count;
  reg e0_valid_reg;
  reg [JOB_W-1:0] e0_job_reg;
  reg e1_valid_reg;

  bsr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_JOBS)
  ) u_entry_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_alloc_valid && (s_alloc_kind == JK_READ || s_alloc_kind == JK_ATOMIC)),
      .s_ready(),
      .s_data(free_index),
      .m_valid(entry_queued),
      .m_ready(entry_read),
      .m_data(entry_job),
      .count(unused_entry_count)
  );

  // keep room in the ring queue for every entry in the two stages
  wire [2:0] entry_slots = {2'b00, e0_valid_reg} + {2'b00, e1_valid_reg} + rw_count;
  assign entry_read = entry_queued && entry_slots < 3'd4;

  always @(posedge clk) begin
    if (rst) begin
      e0_valid_reg <= 1'b0;
      e1_valid_reg <= 1'b0;
    end else begin
      e0_valid_reg <= entry_read;
      e1_valid_reg <= e0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (entry_read) begin
      e0_job_reg <= entry_job;
    end
  end

  // count the responses of a Read
  wire [PKT_LEN_W-1:0] e0_pmtu_bytes = 13'd128 << st_pmtu;
  wire [LEN_W-1:0] e0_len = remain_reg[e0_job_reg];
  wire [LEN_W:0] span = {1'b0, e0_len} + {{(LEN_W + 1 - PKT_LEN_W) {1'b0}}, e0_pmtu_bytes} - 1'b1;
  // Widen the shift amount to 4 bits, because a 3-bit sum wraps for every PMTU code above 0.
  wire [3:0] pmtu_shift = {1'b0, st_pmtu} + 4'd7;
  wire [LEN_W:0] span_packets = span >> pmtu_shift;
  wire [PSN_W-1:0] packets = e0_len == {LEN_W{1'b0}} ? {{(PSN_W - 1) {1'b0}}, 1'b1} :
      span_packets[PSN_W-1:0];
  wire unused_ok = &{1'b0, span_packets[LEN_W:PSN_W], unused_entry_count, 1'b0};

  reg [JOB_W-1:0] e1_job_reg;
  reg [`BSR_QPN_W-1:0] e1_qpn_reg;
  reg [IDX_W-1:0] e1_index_reg;
  reg e1_atomic_reg;
  reg [PSN_W-1:0] e1_psn_reg;
  reg [PSN_W-1:0] e1_packets_reg;
  reg [7:0] e1_opcode_reg;
  reg [`BSR_ADDR_W-1:0] e1_va_reg;
  reg [`BSR_KEY_W-1:0] e1_rkey_reg;
  reg [LEN_W-1:0] e1_len_reg;
  reg [63:0] e1_swap_reg;
  reg [63:0] e1_cmp_reg;
  reg [`BSR_MSN_W-1:0] e1_msn_reg;

  // The job has not issued, so its PSN, VA and length flops still hold the request.
  always @(posedge clk) begin
    if (e0_valid_reg) begin
      e1_job_reg <= e0_job_reg;
      e1_qpn_reg <= st_qpn;
      e1_index_reg <= st_ring_index;
      e1_atomic_reg <= kind_reg[e0_job_reg] == JK_ATOMIC;
      e1_psn_reg <= psn_reg[e0_job_reg];
      e1_packets_reg <= packets;
      e1_opcode_reg <= st_opcode;
      e1_va_reg <= va_reg[e0_job_reg];
      e1_rkey_reg <= st_rkey;
      e1_len_reg <= e0_len;
      e1_swap_reg <= st_swap;
      e1_cmp_reg <= st_cmp;
      e1_msn_reg <= st_msn;
    end
  end

  // build the entry
  reg [ENTRY_W-1:0] e1_entry;

  always @(*) begin
    e1_entry = {ENTRY_W{1'b0}};
    e1_entry[`BSR_RE_FIRST_PSN] = e1_psn_reg;
    e1_entry[`BSR_RE_VALID] = 1'b1;
    e1_entry[`BSR_RE_ATOMIC] = e1_atomic_reg;
    e1_entry[`BSR_RE_LAP] = e1_index_reg[IDX_W-1];
    e1_entry[`BSR_RE_LAST_PSN] = e1_psn_reg + e1_packets_reg - 1'b1;
    e1_entry[`BSR_RE_OPCODE] = e1_opcode_reg;
    e1_entry[`BSR_RE_VA] = e1_va_reg;
    e1_entry[`BSR_RE_RKEY] = e1_rkey_reg;
    e1_entry[`BSR_RE_LENGTH] = e1_len_reg;
    e1_entry[`BSR_RE_SWAP] = e1_swap_reg;
    e1_entry[`BSR_RE_CMP] = e1_cmp_reg;
    e1_entry[`BSR_RE_MSN] = e1_msn_reg;
  end

  wire [JOB_W-1:0] rw_job;

  bsr_fifo #(
      .WIDTH(JOB_W + `BSR_QPN_W + IDX_W + ENTRY_W),
      .DEPTH(4)
  ) u_ring_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(e1_valid_reg),
      .s_ready(),
      .s_data({e1_job_reg, e1_qpn_reg, e1_index_reg, e1_entry}),
      .m_valid(m_rw_valid),
      .m_ready(m_rw_ready),
      .m_data({rw_job, m_rw_qpn, m_rw_index, m_rw_entry}),
      .count(rw_count)
  );

  // job ends to the slice pipeline
  reg [`BSR_QPN_W-1:0] end_qpn_reg[0:NUM_JOBS-1];
  wire [$clog2(4+1)-1:0] jend_count;
  wire [1:0] end_kind = kind_reg[s_end_job];

  assign s_end_ready = jend_count <= 4 - 1 && !rst;

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W + `BSR_QPN_W + 2),
      .DEPTH(4)
  ) u_jend_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_end_valid && s_end_ready),
      .s_ready(),
      .s_data({
        slot_reg[s_end_job],
        end_qpn_reg[s_end_job],
        end_kind == JK_READ || end_kind == JK_ATOMIC,
        s_end_err || failed_reg[s_end_job]
      }),
      .m_valid(m_jend_valid),
      .m_ready(m_jend_ready),
      .m_data({m_jend_slot, m_jend_qpn, m_jend_new, m_jend_err}),
      .count(jend_count)
  );

  // state updates
  assign end_take = s_end_valid && s_end_ready;
  wire [`BSR_SLOT_W-1:0] fail_slot = slot_reg[s_fail_job];
  wire alloc_pred_wait = s_alloc_pred_valid && s_alloc_pred != free_index &&
      valid_reg[s_alloc_pred] && slot_reg[s_alloc_pred] == s_alloc_slot &&
      !issue_done[s_alloc_pred];
  reg [NUM_JOBS-1:0] msn_newer;
  reg [NUM_JOBS-1:0] msn_ready;
  reg [`BSR_MSN_W-1:0] msn_gap;
  reg [SEQ_W-1:0] msn_done;
  reg [NUM_JOBS-1:0] werr_behind;
  reg [SEQ_W-1:0] werr_gap;

  always @(*) begin
    for (i = 0; i < NUM_JOBS; i = i + 1) begin
      msn_gap = s_msn - msn_reg[i];
      msn_done = s_wr_done_seq - msn_seq_reg[i];
      msn_newer[i] = msn_gap != {`BSR_MSN_W{1'b0}} && !msn_gap[`BSR_MSN_W-1];
      msn_ready[i] = msn_done != {SEQ_W{1'b0}} && !msn_done[SEQ_W-1];
      werr_gap = alloc_seq_reg[i] - s_werr_seq;
      werr_behind[i] = s_werr_valid && slot_reg[i] == s_werr_slot && !werr_gap[SEQ_W-1];
    end
  end

  // A job queued after the failed write's request must not answer, because its responses
  // would acknowledge that request.
  wire [SEQ_W-1:0] alloc_werr_gap = s_alloc_wait_seq - s_werr_seq;
  wire alloc_behind = s_werr_valid && s_alloc_slot == s_werr_slot && !alloc_werr_gap[SEQ_W-1];
  wire [PKT_LEN_W-1:0] p1_step = p1_marker ? {PKT_LEN_W{1'b0}} : p1_len;

  // A Read waits for the placement writes below it. An Atomic, a duplicate and a job right
  // behind an Atomic wait, once released, for every write issued by then, so they see
  // the earlier atomic results and ring entries.
  wire alloc_early = s_alloc_kind == JK_READ && !(alloc_pred_wait &&
      kind_reg[s_alloc_pred] == JK_ATOMIC);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NUM_JOBS{1'b0}};
      kill_reg <= {NUM_JOBS{1'b0}};
      pred_wait_reg <= {NUM_JOBS{1'b0}};
      fence_wait_reg <= {NUM_JOBS{1'b0}};
      armed_reg <= {NUM_JOBS{1'b0}};
      ring_wait_reg <= {NUM_JOBS{1'b0}};
      entry_wait_reg <= {NUM_JOBS{1'b0}};
      issued_reg <= {NUM_JOBS{1'b0}};
      matched_reg <= {NUM_JOBS{1'b0}};
      first_reg <= {NUM_JOBS{1'b0}};
      failed_reg <= {NUM_JOBS{1'b0}};
      msn_wait_reg <= {NUM_JOBS{1'b0}};
      for (i = 0; i < NUM_JOBS; i = i + 1) begin
        search_reg[i] <= DS_NONE;
      end
    end else begin
      for (i = 0; i < NUM_JOBS; i = i + 1) begin
        // release waits
        if (pred_wait_reg[i] && (!valid_reg[pred_reg[i]] || issue_done[pred_reg[i]] ||
                                 slot_reg[pred_reg[i]] != slot_reg[i])) begin
          pred_wait_reg[i] <= 1'b0;
        end
        if (s_leave_valid && slot_reg[i] == s_leave_slot) begin
          fence_wait_reg[i] <= 1'b0;
          if (s_leave_kill && valid_reg[i]) begin
            kill_reg[i] <= 1'b1;
          end
        end
        // Arm an Atomic only after its own entry write has gone, so that its original value
        // write cannot reach host memory ahead of the entry on another write ID.
        if (valid_reg[i] && !armed_reg[i] && !pred_wait_reg[i] && !fence_wait_reg[i] &&
            !entry_wait_reg[i]) begin
          armed_reg[i] <= 1'b1;
          wait_seq_reg[i] <= s_wr_next_seq;
        end
        if (s_fail_valid && valid_reg[i] && slot_reg[i] == fail_slot) begin
          kill_reg[i] <= 1'b1;
        end
        if (valid_reg[i] && werr_behind[i]) begin
          kill_reg[i] <= 1'b1;
        end
        if (s_rw_done_valid && s_rw_done_job == i[JOB_W-1:0]) begin
          ring_wait_reg[i] <= 1'b0;
        end

        // take a newer MSN once the writes it counts are done
        if (s_msn_valid && valid_reg[i] && slot_reg[i] == s_msn_slot && msn_newer[i]) begin
          msn_wait_reg[i] <= 1'b1;
          msn_pend_reg[i] <= s_msn;
          msn_seq_reg[i]  <= s_msn_seq;
        end else if (msn_wait_reg[i] && msn_ready[i]) begin
          msn_wait_reg[i] <= 1'b0;
          msn_reg[i] <= msn_pend_reg[i];
        end
      end

      if (s_fail_valid) begin
        failed_reg[s_fail_job] <= 1'b1;
      end

      // duplicate search
      if (p1_search) begin
        search_reg[p1_job_reg] <= DS_BUSY;
      end
      if (s_dr_res_valid) begin
        search_reg[s_dr_res_job] <= DS_NONE;
        matched_reg[s_dr_res_job] <= s_dr_res_match;
        va_reg[s_dr_res_job] <= kind_reg[s_dr_res_job] == JK_DUP_ATOMIC ? s_dr_res_orig :
            va_reg[s_dr_res_job];
      end

      // packet issued
      if (p1) begin
        first_reg[job] <= 1'b0;
        psn_reg[job] <= psn_reg[job] + 1'b1;
        va_reg[job] <= va_reg[job] + {{(`BSR_ADDR_W - PKT_LEN_W) {1'b0}}, p1_step};
        remain_reg[job] <= remain - {{(LEN_W - PKT_LEN_W) {1'b0}}, p1_step};
        if (m_pkt_last) begin
          issued_reg[job] <= 1'b1;
        end
        if (p1_marker) begin
          ring_wait_reg[job] <= 1'b0;
        end
      end

      // entry written
      if (m_rw_valid && m_rw_ready) begin
        entry_wait_reg[rw_job] <= 1'b0;
      end

      // job ended
      if (end_take) begin
        valid_reg[s_end_job] <= 1'b0;
        kill_reg[s_end_job]  <= 1'b0;
      end

      // new job
      if (s_alloc_valid) begin
        valid_reg[free_index] <= 1'b1;
        msn_reg[free_index] <= s_alloc_msn;
        msn_wait_reg[free_index] <= 1'b0;
        kill_reg[free_index] <= alloc_behind;
        failed_reg[free_index] <= 1'b0;
        kind_reg[free_index] <= s_alloc_kind;
        slot_reg[free_index] <= s_alloc_slot;
        end_qpn_reg[free_index] <= s_alloc_qpn;
        pred_reg[free_index] <= s_alloc_pred;
        pred_wait_reg[free_index] <= alloc_pred_wait;
        fence_wait_reg[free_index] <= s_alloc_fence_wait;
        armed_reg[free_index] <= alloc_early;
        wait_seq_reg[free_index] <= s_alloc_wait_seq + 1'b1;
        alloc_seq_reg[free_index] <= s_alloc_wait_seq;
        issued_reg[free_index] <= 1'b0;
        first_reg[free_index] <= 1'b1;
        matched_reg[free_index] <= 1'b0;
        search_reg[free_index] <= (s_alloc_kind == JK_DUP_READ ||
                                   s_alloc_kind == JK_DUP_ATOMIC) ? DS_NEED : DS_NONE;
        ring_wait_reg[free_index] <= s_alloc_kind == JK_ATOMIC;
        entry_wait_reg[free_index] <= s_alloc_kind == JK_READ || s_alloc_kind == JK_ATOMIC;
        psn_reg[free_index] <= s_alloc_psn;
        va_reg[free_index] <= s_alloc_va;
        remain_reg[free_index] <= s_alloc_kind == JK_ATOMIC || s_alloc_kind == JK_DUP_ATOMIC ?
            {LEN_W{1'b0}} : s_alloc_len;
      end
    end
  end

endmodule
