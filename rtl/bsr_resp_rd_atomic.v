// Responder atomic unit and response ring

`include "bsr_defs.vh"

module bsr_resp_rd_atomic #(
    parameter NUM_JOBS = 32,
    parameter JOB_W = 5,
    parameter NUM_ATOMIC = 8,
    parameter DR_DEPTH = 4
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_resp_base,

    // ring entries of new Reads and Atomics
    input wire s_rw_valid,
    output wire s_rw_ready,
    input wire [`BSR_QPN_W-1:0] s_rw_qpn,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_rw_index,
    input wire [`BSR_RRD_ENTRY_W-1:0] s_rw_entry,
    output wire m_rw_done_valid,
    output wire [JOB_W-1:0] m_rw_done_job,

    // duplicate search
    input wire s_dr_valid,
    output wire s_dr_ready,
    input wire [JOB_W-1:0] s_dr_job,
    input wire [`BSR_QPN_W-1:0] s_dr_qpn,
    input wire [`BSR_PSN_W-1:0] s_dr_psn,
    input wire s_dr_atomic,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_dr_ring,
    output wire m_dr_res_valid,
    output wire [JOB_W-1:0] m_dr_res_job,
    output wire m_dr_res_match,
    output wire [63:0] m_dr_res_orig,

    // atomic facts at issue
    input wire s_ai_valid,
    input wire [6:0] s_ai_packet,
    input wire [JOB_W-1:0] s_ai_job,
    input wire [`BSR_QPN_W-1:0] s_ai_qpn,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_ai_index,
    input wire [`BSR_PSN_W-1:0] s_ai_psn,
    input wire [7:0] s_ai_opcode,
    input wire [63:0] s_ai_swap,
    input wire [63:0] s_ai_cmp,

    // atomics after translation
    input wire s_ax_valid,
    output wire s_ax_ready,
    input wire [6:0] s_ax_packet,
    input wire s_ax_ok,
    input wire [`BSR_ADDR_W-1:0] s_ax_iova,
    output wire m_ax_res_valid,
    input wire m_ax_res_ready,
    output wire [6:0] m_ax_res_packet,
    output wire [63:0] m_ax_res_orig,
    output wire m_ax_res_err,

    // host reads
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [7:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [7:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // host writes
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [7:0] m_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [7:0] s_wr_err_tag,

    // QPs whose ring entry write failed
    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn
);

  localparam AT_W = $clog2(NUM_ATOMIC);
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam DATA_W = `BSR_DATA_W;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam WORDS = DATA_W / 64;
  localparam ENTRY_W = `BSR_RRD_ENTRY_W;
  localparam ENTRIES = DATA_W / ENTRY_W;
  localparam ENTRY_LOG2 = $clog2(`BSR_RESP_ENTRY_BYTES);
  localparam IDX_W = `BSR_RRD_RING_IDX_W;
  localparam BEAT_IDX_W = IDX_W - 1 - (BEAT_LOG2 - ENTRY_LOG2);
  localparam AREA_PAD = `BSR_ADDR_W - `BSR_QPN_W - `BSR_RESP_AREA_LOG2;
  localparam [`BSR_PKTLEN_W-1:0] RING_LEN = `BSR_RESP_RING_BYTES;
  localparam [`BSR_PKTLEN_W-1:0] ENTRY_LEN = `BSR_RESP_ENTRY_BYTES;
  localparam [`BSR_PKTLEN_W-1:0] RESULT_LEN = 13'd16;
  localparam RW_DEPTH = 32;
  localparam RW_W = $clog2(RW_DEPTH);

  // atomic states
  localparam [2:0] A_FREE = 3'd0;
  localparam [2:0] A_READ = 3'd1;
  localparam [2:0] A_DATA = 3'd2;
  localparam [2:0] A_VALUE = 3'd3;
  localparam [2:0] A_RING = 3'd4;
  localparam [2:0] A_WAIT = 3'd5;
  localparam [2:0] A_RESULT = 3'd6;
  localparam [2:0] A_LOAD = 3'd7;

  // write tags
  localparam TAG_ATOMIC = 7;

  // atomic facts by packet
  localparam AI_W = JOB_W + `BSR_QPN_W + IDX_W + `BSR_PSN_W + 8 + 64 + 64;
  wire [AI_W-1:0] ai_out;
  wire ax_take = s_ax_valid && s_ax_ready;
  wire load_want;
  wire load_pick;
  wire [6:0] load_packet;

  bsr_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(AI_W)
  ) u_info_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s_ai_valid),
      .wr_addr(s_ai_packet),
      .wr_data({s_ai_job, s_ai_qpn, s_ai_index, s_ai_psn, s_ai_opcode, s_ai_swap, s_ai_cmp}),
      .rd_en(ax_take || load_pick),
      .rd_addr(load_pick ? load_packet : s_ax_packet),
      .rd_data(ai_out)
  );

  // table of atomics in flight
  reg [2:0] state_reg[0:NUM_ATOMIC-1];
  reg [`BSR_ADDR_W-1:3] addr_reg[0:NUM_ATOMIC-1];
  reg [6:0] packet_reg[0:NUM_ATOMIC-1];
  reg [JOB_W-1:0] job_reg[0:NUM_ATOMIC-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_ATOMIC-1];
  reg [IDX_W-1:0] index_reg[0:NUM_ATOMIC-1];
  reg [`BSR_PSN_W-1:0] psn_reg[0:NUM_ATOMIC-1];
  reg [7:0] opcode_reg[0:NUM_ATOMIC-1];
  reg [63:0] swap_reg[0:NUM_ATOMIC-1];
  reg [63:0] cmp_reg[0:NUM_ATOMIC-1];
  reg [63:0] orig_reg[0:NUM_ATOMIC-1];
  reg [63:0] value_reg[0:NUM_ATOMIC-1];
  reg [SEQ_W-1:0] seq_reg[0:NUM_ATOMIC-1];
  reg err_reg[0:NUM_ATOMIC-1];
  reg [`BSR_ADDR_W-1:0] ring_addr_reg[0:NUM_ATOMIC-1];

  // Atomics that wait for the address of an entry, linked by job
  reg hold_any_reg[0:NUM_ATOMIC-1];
  reg [JOB_W-1:0] hold_head_reg[0:NUM_ATOMIC-1];
  reg [JOB_W-1:0] hold_tail_reg[0:NUM_ATOMIC-1];
  reg [6:0] hold_packet_reg[0:NUM_JOBS-1];
  reg [JOB_W-1:0] hold_next_reg[0:NUM_JOBS-1];

  // hold the incoming atomic while its facts are read
  reg ax_pend_reg;
  reg ax_have_reg;
  reg [6:0] ax_packet_reg;
  reg ax_ok_reg;
  reg [`BSR_ADDR_W-1:0] ax_iova_reg;
  reg [AI_W-1:0] ax_info_reg;

  assign s_ax_ready = !ax_pend_reg && !ax_have_reg && !load_want && !rst;

  always @(posedge clk) begin
    if (ax_take) begin
      ax_packet_reg <= s_ax_packet;
      ax_ok_reg <= s_ax_ok;
      ax_iova_reg <= s_ax_iova;
    end
    if (ax_pend_reg) begin
      ax_info_reg <= ai_out;
    end
  end

  wire [JOB_W-1:0] ax_job;
  wire [`BSR_QPN_W-1:0] ax_qpn;
  wire [IDX_W-1:0] ax_index;
  wire [`BSR_PSN_W-1:0] ax_psn;
  wire [7:0] ax_opcode;
  wire [63:0] ax_swap;
  wire [63:0] ax_cmp;

  assign {ax_job, ax_qpn, ax_index, ax_psn, ax_opcode, ax_swap, ax_cmp} = ax_info_reg;

  // find a free entry and the entry on the same address
  reg [AT_W-1:0] free_entry;
  reg free_found;
  reg addr_busy;
  reg [AT_W-1:0] busy_entry;
  integer e;
  integer f;
  integer r;

  always @(*) begin
    free_entry = {AT_W{1'b0}};
    free_found = 1'b0;
    addr_busy  = 1'b0;
    busy_entry = {AT_W{1'b0}};
    for (e = NUM_ATOMIC - 1; e >= 0; e = e - 1) begin
      if (state_reg[e] == A_FREE) begin
        free_entry = e[AT_W-1:0];
        free_found = 1'b1;
      end else if (addr_reg[e] == ax_iova_reg[`BSR_ADDR_W-1:3]) begin
        addr_busy  = 1'b1;
        busy_entry = e[AT_W-1:0];
      end
    end
  end

  // pick an entry whose address passes to its first waiting Atomic
  reg [AT_W-1:0] load_entry;
  reg load_found;
  reg load_pend_reg;
  reg [AT_W-1:0] load_entry_reg;

  always @(*) begin
    load_entry = {AT_W{1'b0}};
    load_found = 1'b0;
    for (e = NUM_ATOMIC - 1; e >= 0; e = e - 1) begin
      if (state_reg[e] == A_LOAD) begin
        load_entry = e[AT_W-1:0];
        load_found = 1'b1;
      end
    end
  end

  // Let a load read the facts RAM ahead of a new Atomic, because both share its read port.
  assign load_want   = load_found && !load_pend_reg;
  assign load_pick   = load_want;
  assign load_packet = hold_packet_reg[hold_head_reg[load_entry]];

  // results in packet order of their completion
  wire res_push;
  wire [6:0] res_packet;
  wire [63:0] res_orig;
  wire res_err;
  wire [$clog2(4+1)-1:0] res_count;
  wire res_room = res_count <= 4 - 2;

  // a refused translation answers at once, without an entry
  wire ax_refused = ax_have_reg && !ax_ok_reg;
  wire ax_alloc = ax_have_reg && ax_ok_reg && free_found && !addr_busy;
  wire res_take;
  wire [AT_W-1:0] res_entry_taken;

  // Queue an Atomic behind the entry of its address. Skip the cycle in which that entry is
  // freed or a load takes a waiting Atomic, so that neither update of the list is lost.
  wire ax_append = ax_have_reg && ax_ok_reg && addr_busy && !load_pend_reg &&
      !(res_take && res_entry_taken == busy_entry);

  always @(posedge clk) begin
    if (rst) begin
      ax_pend_reg <= 1'b0;
      ax_have_reg <= 1'b0;
    end else begin
      ax_pend_reg <= ax_take;
      if (ax_pend_reg) begin
        ax_have_reg <= 1'b1;
      end else if (ax_alloc || ax_append || ax_refused && res_room) begin
        ax_have_reg <= 1'b0;
      end
    end
  end

  // pick work for the read port, the write port and the result queue
  reg [AT_W-1:0] read_entry;
  reg read_found;
  reg [AT_W-1:0] write_entry;
  reg write_found;
  reg [AT_W-1:0] res_entry;
  reg res_entry_found;
  wire [SEQ_W-1:0] seq_gap[0:NUM_ATOMIC-1];

  genvar g;
  generate
    for (g = 0; g < NUM_ATOMIC; g = g + 1) begin : g_gap
      assign seq_gap[g] = s_wr_done_seq - seq_reg[g];
    end
  endgenerate

  always @(*) begin
    read_entry = {AT_W{1'b0}};
    read_found = 1'b0;
    write_entry = {AT_W{1'b0}};
    write_found = 1'b0;
    res_entry = {AT_W{1'b0}};
    res_entry_found = 1'b0;
    for (f = NUM_ATOMIC - 1; f >= 0; f = f - 1) begin
      if (state_reg[f] == A_READ) begin
        read_entry = f[AT_W-1:0];
        read_found = 1'b1;
      end
      if (state_reg[f] == A_VALUE || state_reg[f] == A_RING) begin
        write_entry = f[AT_W-1:0];
        write_found = 1'b1;
      end
      if (state_reg[f] == A_RESULT || state_reg[f] == A_WAIT && seq_gap[f] != {SEQ_W{1'b0}} &&
          !seq_gap[f][SEQ_W-1]) begin
        res_entry = f[AT_W-1:0];
        res_entry_found = 1'b1;
      end
    end
  end

  // Duplicate searches
  // Ring reads all take tag 0, so their data returns in issue order, and the searches are
  // kept in a ring of contexts with separate pointers for accept, issue and data.
  localparam DR_W = $clog2(DR_DEPTH);
  reg [JOB_W-1:0] dr_job_reg[0:DR_DEPTH-1];
  reg [`BSR_PSN_W-1:0] dr_psn_reg[0:DR_DEPTH-1];
  reg dr_atomic_reg[0:DR_DEPTH-1];
  reg [IDX_W-1:0] dr_ring_reg[0:DR_DEPTH-1];
  reg [`BSR_ADDR_W-1:0] dr_addr_reg[0:DR_DEPTH-1];
  reg [DR_W:0] dr_tail_reg;
  reg [DR_W:0] dr_issue_reg;
  reg [DR_W:0] dr_data_reg;
  reg [BEAT_IDX_W-1:0] dr_beat_reg;
  wire [DR_W:0] dr_open = dr_tail_reg - dr_data_reg;
  wire dr_take = s_dr_valid && s_dr_ready;

  assign s_dr_ready = dr_open != DR_DEPTH[DR_W:0] && !rst;

  // Choose the read once, atomics first, and keep that choice until the port takes it.
  reg rd_hold_reg;
  reg rd_hold_atomic_reg;
  reg [AT_W-1:0] rd_hold_entry_reg;
  wire dr_want = dr_issue_reg != dr_tail_reg;
  wire rd_atomic = rd_hold_reg ? rd_hold_atomic_reg : read_found;
  wire [AT_W-1:0] rd_entry = rd_hold_reg ? rd_hold_entry_reg : read_entry;
  wire [`BSR_ADDR_W-1:0] atomic_addr = {addr_reg[rd_entry], 3'b000};

  assign m_rd_req_valid = rd_hold_reg || read_found || dr_want;
  assign m_rd_req_addr  = rd_atomic ? atomic_addr : dr_addr_reg[dr_issue_reg[DR_W-1:0]];
  assign m_rd_req_len   = rd_atomic ? 13'd8 : RING_LEN;
  assign m_rd_req_tag   = rd_atomic ? {1'b1, {(7 - AT_W) {1'b0}}, rd_entry} : 8'd0;
  wire rd_fire = m_rd_req_valid && m_rd_req_ready;

  always @(posedge clk) begin
    if (rst) begin
      rd_hold_reg <= 1'b0;
    end else begin
      rd_hold_reg <= m_rd_req_valid && !m_rd_req_ready;
    end
  end

  always @(posedge clk) begin
    rd_hold_atomic_reg <= rd_atomic;
    rd_hold_entry_reg  <= rd_entry;
  end

  // read data
  wire data_atomic = s_rd_valid && s_rd_tag[`BSR_RRD_TAG_ATOMIC];
  wire data_ring = s_rd_valid && !s_rd_tag[`BSR_RRD_TAG_ATOMIC];
  wire [AT_W-1:0] data_entry = s_rd_tag[AT_W-1:0];
  wire [BEAT_LOG2-4:0] data_word = addr_reg[data_entry][BEAT_LOG2-1:3];
  wire [63:0] data_value = s_rd_data[data_word*64+:64];

  // Register the read data and the entry's swap data before the compare and the add, so that
  // neither the lane select nor the entry select shares a cycle with an adder.
  reg c0_valid_reg;
  reg [AT_W-1:0] c0_entry_reg;
  reg [63:0] c0_value_reg;
  reg [63:0] c0_swap_reg;
  reg c0_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      c0_valid_reg <= 1'b0;
    end else begin
      c0_valid_reg <= data_atomic;
    end
  end

  always @(posedge clk) begin
    if (data_atomic) begin
      c0_entry_reg <= data_entry;
      c0_value_reg <= data_value;
      c0_swap_reg  <= swap_reg[data_entry];
      c0_err_reg   <= s_rd_err;
    end
  end

  // compute stage 1: compare and low half of the sum
  reg c1_valid_reg;
  reg [AT_W-1:0] c1_entry_reg;
  reg [63:0] c1_orig_reg;
  reg [63:0] c1_swap_reg;
  reg c1_err_reg;
  reg c1_equal_reg;
  reg [32:0] c1_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      c1_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= c0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (c0_valid_reg) begin
      c1_entry_reg <= c0_entry_reg;
      c1_orig_reg  <= c0_value_reg;
      c1_swap_reg  <= c0_swap_reg;
      c1_err_reg   <= c0_err_reg;
      c1_equal_reg <= c0_value_reg == cmp_reg[c0_entry_reg];
      c1_low_reg   <= {1'b0, c0_value_reg[31:0]} + {1'b0, c0_swap_reg[31:0]};
    end
  end

  // compute stage 2: high half and the choice
  wire c1_add = opcode_reg[c1_entry_reg] == `BSR_OP_FETCH_ADD;
  wire [31:0] c1_high = c1_orig_reg[63:32] + c1_swap_reg[63:32] + {31'd0, c1_low_reg[32]};
  wire [63:0] c1_value = c1_add ? {c1_high, c1_low_reg[31:0]} : c1_swap_reg;
  wire c1_write = c1_add || c1_equal_reg;

  // Choose the write once, atomics first, and keep that choice until the port takes it.
  reg wr_hold_reg;
  reg wr_hold_atomic_reg;
  reg [AT_W-1:0] wr_hold_entry_reg;
  wire wr_atomic = wr_hold_reg ? wr_hold_atomic_reg : write_found;
  wire [AT_W-1:0] wr_entry = wr_hold_reg ? wr_hold_entry_reg : write_entry;
  reg [RW_W:0] rw_tail_reg;
  reg [RW_W:0] rw_head_reg;
  wire rw_full = rw_tail_reg == {!rw_head_reg[RW_W], rw_head_reg[RW_W-1:0]};
  wire rw_pick = s_rw_valid && !wr_atomic && !rw_full;
  wire [`BSR_ADDR_W-1:0] value_addr = {addr_reg[wr_entry], 3'b000};
  wire write_ring = !wr_atomic || state_reg[wr_entry] == A_RING;
  wire [`BSR_ADDR_W-1:0] rw_addr = cfg_resp_base +
      {{AREA_PAD{1'b0}}, s_rw_qpn, 1'b0, s_rw_index[IDX_W-2:0], {ENTRY_LOG2{1'b0}}};
  wire [`BSR_ADDR_W-1:0] ring_addr = wr_atomic ? ring_addr_reg[wr_entry] : rw_addr;
  reg [ENTRY_W-1:0] atomic_entry;

  // An Atomic rewrites only the first 16 bytes of its entry, which were written at admission.
  always @(*) begin
    atomic_entry = {ENTRY_W{1'b0}};
    atomic_entry[`BSR_RE_FIRST_PSN] = psn_reg[wr_entry];
    atomic_entry[`BSR_RE_VALID] = 1'b1;
    atomic_entry[`BSR_RE_ATOMIC] = 1'b1;
    atomic_entry[`BSR_RE_ORIG_VALID] = 1'b1;
    atomic_entry[`BSR_RE_LAP] = index_reg[wr_entry][IDX_W-1];
    atomic_entry[`BSR_RE_LAST_PSN] = psn_reg[wr_entry];
    atomic_entry[`BSR_RE_OPCODE] = opcode_reg[wr_entry];
    atomic_entry[`BSR_RE_ORIG] = orig_reg[wr_entry];
  end

  // place the inline data in its host lanes
  wire [ENTRY_W-1:0] ring_entry = wr_atomic ? atomic_entry : s_rw_entry;
  wire [ENTRIES-1:0] ring_lane;
  reg [DATA_W-1:0] wr_data;
  integer w;

  generate
    if (ENTRIES == 1) begin : g_lane_one
      assign ring_lane = 1'b1;
    end else begin : g_lane_many
      for (g = 0; g < ENTRIES; g = g + 1) begin : g_lane
        localparam [BEAT_LOG2-ENTRY_LOG2-1:0] LANE = g;
        assign ring_lane[g] = ring_addr[BEAT_LOG2-1:ENTRY_LOG2] == LANE;
      end
    end
  endgenerate

  always @(*) begin
    wr_data = {DATA_W{1'b0}};
    if (write_ring) begin
      for (w = 0; w < ENTRIES; w = w + 1) begin
        if (ring_lane[w]) begin
          wr_data[w*ENTRY_W+:ENTRY_W] = ring_entry;
        end
      end
    end else begin
      for (w = 0; w < WORDS; w = w + 1) begin
        if (value_addr[BEAT_LOG2-1:3] == w[BEAT_LOG2-4:0]) begin
          wr_data[w*64+:64] = value_reg[wr_entry];
        end
      end
    end
  end

  assign m_wr_req_valid = wr_atomic || s_rw_valid && !rw_full;

  always @(posedge clk) begin
    if (rst) begin
      wr_hold_reg <= 1'b0;
    end else begin
      wr_hold_reg <= m_wr_req_valid && !m_wr_req_ready;
    end
  end

  always @(posedge clk) begin
    wr_hold_atomic_reg <= wr_atomic;
    wr_hold_entry_reg  <= wr_entry;
  end
  assign m_wr_req_addr = write_ring ? ring_addr : value_addr;
  assign m_wr_req_len = !write_ring ? 13'd8 : wr_atomic ? RESULT_LEN : ENTRY_LEN;
  assign m_wr_req_data = wr_data;
  assign m_wr_req_tag = wr_atomic ? {1'b1, {(7 - AT_W) {1'b0}}, wr_entry} :
      {1'b0, {(7 - RW_W) {1'b0}}, rw_tail_reg[RW_W-1:0]};
  wire wr_fire = m_wr_req_valid && m_wr_req_ready;

  assign s_rw_ready = rw_pick && m_wr_req_ready;
  assign m_rw_done_valid = wr_fire && wr_atomic && write_ring;
  assign m_rw_done_job = job_reg[wr_entry];

  // Tag each entry write with its place in this ring, which keeps the QPN until the done number
  // passes the write, because a Read's job can be taken again before the write's response
  // returns. A failed write is done only once its error has been taken, so no place is reused
  // before its error has read it.
  reg [`BSR_QPN_W-1:0] rw_qpn_reg[0:RW_DEPTH-1];
  reg [SEQ_W-1:0] rw_seq_reg[0:RW_DEPTH-1];
  wire rw_fire = s_rw_valid && s_rw_ready;
  wire [SEQ_W-1:0] rw_head_gap = s_wr_done_seq - rw_seq_reg[rw_head_reg[RW_W-1:0]];
  wire rw_retire = rw_head_reg != rw_tail_reg && rw_head_gap != {SEQ_W{1'b0}} &&
      !rw_head_gap[SEQ_W-1];

  always @(posedge clk) begin
    if (rw_fire) begin
      rw_qpn_reg[rw_tail_reg[RW_W-1:0]] <= s_rw_qpn;
      rw_seq_reg[rw_tail_reg[RW_W-1:0]] <= s_wr_next_seq;
    end
  end

  // advance the entry write pointers
  always @(posedge clk) begin
    if (rst) begin
      rw_tail_reg <= {(RW_W + 1) {1'b0}};
      rw_head_reg <= {(RW_W + 1) {1'b0}};
    end else begin
      if (rw_fire) begin
        rw_tail_reg <= rw_tail_reg + 1'b1;
      end
      if (rw_retire) begin
        rw_head_reg <= rw_head_reg + 1'b1;
      end
    end
  end

  wire err_atomic = s_wr_err_tag[TAG_ATOMIC];
  wire [$clog2(2+1)-1:0] qperr_count;
  wire qperr_room = qperr_count != 2'd2;

  assign s_wr_err_ready = (err_atomic || qperr_room) && !rst;

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(2)
  ) u_qperr_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_wr_err_valid && s_wr_err_ready && !err_atomic),
      .s_ready(),
      .s_data(rw_qpn_reg[s_wr_err_tag[RW_W-1:0]]),
      .m_valid(m_qperr_valid),
      .m_ready(m_qperr_ready),
      .m_data(m_qperr_qpn),
      .count(qperr_count)
  );

  // entry updates
  wire res_from_entry = res_entry_found && res_room;
  wire [AT_W-1:0] err_entry = s_wr_err_tag[AT_W-1:0];
  wire [JOB_W-1:0] load_job;
  wire [`BSR_QPN_W-1:0] load_qpn;
  wire [IDX_W-1:0] load_index;
  wire [`BSR_PSN_W-1:0] load_psn;
  wire [7:0] load_opcode;
  wire [63:0] load_swap;
  wire [63:0] load_cmp;
  wire [JOB_W-1:0] load_head = hold_head_reg[load_entry_reg];

  assign {load_job, load_qpn, load_index, load_psn, load_opcode, load_swap, load_cmp} = ai_out;
  assign res_take = res_from_entry && !ax_refused;
  assign res_entry_taken = res_entry;

  always @(posedge clk) begin
    if (rst) begin
      load_pend_reg <= 1'b0;
    end else begin
      load_pend_reg <= load_pick;
    end
  end

  always @(posedge clk) begin
    if (load_pick) begin
      load_entry_reg <= load_entry;
    end
  end

  // waiting lists
  always @(posedge clk) begin
    if (ax_append) begin
      hold_packet_reg[ax_job] <= ax_packet_reg;
      if (hold_any_reg[busy_entry]) begin
        hold_next_reg[hold_tail_reg[busy_entry]] <= ax_job;
      end else begin
        hold_head_reg[busy_entry] <= ax_job;
      end
      hold_tail_reg[busy_entry] <= ax_job;
    end
    if (load_pend_reg) begin
      hold_head_reg[load_entry_reg] <= hold_next_reg[load_head];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < NUM_ATOMIC; r = r + 1) begin
        hold_any_reg[r] <= 1'b0;
      end
    end else begin
      if (ax_alloc) begin
        hold_any_reg[free_entry] <= 1'b0;
      end
      if (ax_append) begin
        hold_any_reg[busy_entry] <= 1'b1;
      end
      if (load_pend_reg) begin
        hold_any_reg[load_entry_reg] <= load_head != hold_tail_reg[load_entry_reg];
      end
    end
  end

  always @(posedge clk) begin
    if (ax_alloc) begin
      addr_reg[free_entry] <= ax_iova_reg[`BSR_ADDR_W-1:3];
      packet_reg[free_entry] <= ax_packet_reg;
      job_reg[free_entry] <= ax_job;
      qpn_reg[free_entry] <= ax_qpn;
      index_reg[free_entry] <= ax_index;
      psn_reg[free_entry] <= ax_psn;
      opcode_reg[free_entry] <= ax_opcode;
      swap_reg[free_entry] <= ax_swap;
      cmp_reg[free_entry] <= ax_cmp;
      err_reg[free_entry] <= 1'b0;
    end
    if (load_pend_reg) begin
      packet_reg[load_entry_reg] <= hold_packet_reg[load_head];
      job_reg[load_entry_reg] <= load_job;
      qpn_reg[load_entry_reg] <= load_qpn;
      index_reg[load_entry_reg] <= load_index;
      psn_reg[load_entry_reg] <= load_psn;
      opcode_reg[load_entry_reg] <= load_opcode;
      swap_reg[load_entry_reg] <= load_swap;
      cmp_reg[load_entry_reg] <= load_cmp;
      err_reg[load_entry_reg] <= 1'b0;
    end
    if (c1_valid_reg) begin
      ring_addr_reg[c1_entry_reg] <= cfg_resp_base +
          {{AREA_PAD{1'b0}}, qpn_reg[c1_entry_reg], 1'b0, index_reg[c1_entry_reg][IDX_W-2:0],
           {ENTRY_LOG2{1'b0}}};
      orig_reg[c1_entry_reg] <= c1_orig_reg;
      value_reg[c1_entry_reg] <= c1_value;
      if (c1_err_reg) begin
        err_reg[c1_entry_reg] <= 1'b1;
      end
    end
    if (wr_fire && wr_atomic) begin
      seq_reg[wr_entry] <= s_wr_next_seq;
    end
    if (s_wr_err_valid && s_wr_err_ready && err_atomic) begin
      err_reg[err_entry] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < NUM_ATOMIC; r = r + 1) begin
        state_reg[r] <= A_FREE;
      end
    end else begin
      if (ax_alloc) begin
        state_reg[free_entry] <= A_READ;
      end
      if (load_pend_reg) begin
        state_reg[load_entry_reg] <= A_READ;
      end
      if (rd_fire && rd_atomic) begin
        state_reg[rd_entry] <= A_DATA;
      end
      if (c1_valid_reg) begin
        state_reg[c1_entry_reg] <= c1_err_reg ? A_RESULT : c1_write ? A_VALUE : A_RING;
      end
      if (wr_fire && wr_atomic) begin
        state_reg[wr_entry] <= (state_reg[wr_entry] == A_VALUE) ? A_RING : A_WAIT;
      end
      if (res_take) begin
        state_reg[res_entry] <= hold_any_reg[res_entry] ? A_LOAD : A_FREE;
      end
    end
  end

  assign res_push = ax_refused && res_room || res_from_entry && !ax_refused;
  assign res_packet = ax_refused ? ax_packet_reg : packet_reg[res_entry];
  assign res_orig = ax_refused ? 64'd0 : orig_reg[res_entry];
  assign res_err = ax_refused || err_reg[res_entry];

  bsr_fifo #(
      .WIDTH(7 + 64 + 1),
      .DEPTH(4)
  ) u_result_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(res_push),
      .s_ready(),
      .s_data({res_packet, res_orig, res_err}),
      .m_valid(m_ax_res_valid),
      .m_ready(m_ax_res_ready),
      .m_data({m_ax_res_packet, m_ax_res_orig, m_ax_res_err}),
      .count(res_count)
  );

  // Register the PSN differences of every ring entry in the beat before they are compared,
  // so that a subtract and a compare never share a cycle after the host read data.
  wire [DR_W-1:0] data_search = dr_data_reg[DR_W-1:0];
  wire [`BSR_PSN_W-1:0] data_psn = dr_psn_reg[data_search];
  wire [IDX_W-2:0] tail_index = dr_ring_reg[data_search][IDX_W-2:0];
  wire tail_lap = dr_ring_reg[data_search][IDX_W-1];
  reg scan_valid_reg;
  reg scan_first_reg;
  reg scan_last_reg;
  reg scan_err_reg;
  reg scan_atomic_reg;
  reg [JOB_W-1:0] scan_job_reg;
  wire [ENTRIES-1:0] scan_match;
  wire [ENTRIES-1:0] scan_orig_match;
  wire [ENTRIES*64-1:0] scan_orig;

  always @(posedge clk) begin
    if (rst) begin
      scan_valid_reg <= 1'b0;
    end else begin
      scan_valid_reg <= data_ring;
    end
  end

  always @(posedge clk) begin
    if (data_ring) begin
      scan_first_reg <= dr_beat_reg == {BEAT_IDX_W{1'b0}};
      scan_last_reg <= s_rd_last;
      scan_err_reg <= s_rd_err;
      scan_atomic_reg <= dr_atomic_reg[data_search];
      scan_job_reg <= dr_job_reg[data_search];
    end
  end

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_scan
      wire [ENTRY_W-1:0] entry_bits = s_rd_data[g*ENTRY_W+:ENTRY_W];
      wire [`BSR_PSN_W-1:0] first_psn = entry_bits[`BSR_RE_FIRST_PSN];
      wire [IDX_W-2:0] position;
      if (ENTRIES == 1) begin : g_one
        assign position = dr_beat_reg;
      end else begin : g_many
        localparam [IDX_W-2:0] LANE = g;
        assign position = {dr_beat_reg, LANE[IDX_W-2-BEAT_IDX_W:0]};
      end

      // An entry below the tail was written in the tail's lap and one at or above it in the
      // lap before. Any other lap is left over from a failed write and is skipped.
      wire lap_ok = entry_bits[`BSR_RE_LAP] == (position < tail_index ? tail_lap : !tail_lap);
      reg live_reg;
      reg atomic_reg;
      reg orig_valid_reg;
      reg [`BSR_PSN_W-1:0] off_reg;
      reg [`BSR_PSN_W-1:0] span_reg;
      reg [63:0] entry_orig_reg;

      always @(posedge clk) begin
        if (data_ring) begin
          live_reg <= entry_bits[`BSR_RE_VALID] && lap_ok;
          atomic_reg <= entry_bits[`BSR_RE_ATOMIC];
          orig_valid_reg <= entry_bits[`BSR_RE_ORIG_VALID];
          off_reg <= data_psn - first_psn;
          span_reg <= entry_bits[`BSR_RE_LAST_PSN] - first_psn;
          entry_orig_reg <= entry_bits[`BSR_RE_ORIG];
        end
      end

      // compare the registered entry
      assign scan_orig_match[g] = live_reg && scan_atomic_reg && atomic_reg && orig_valid_reg &&
          off_reg == {`BSR_PSN_W{1'b0}};
      assign scan_match[g] = scan_orig_match[g] ||
          live_reg && !scan_atomic_reg && !atomic_reg && off_reg <= span_reg;
      assign scan_orig[g*64+:64] = entry_orig_reg;

      wire unused_entry = &{
        1'b0, entry_bits[`BSR_RE_OPCODE], entry_bits[31:29], entry_bits[`BSR_RE_SAVED],
        entry_bits[ENTRY_W-1:128], 1'b0
      };
    end
  endgenerate

  // take the original value of the last matching entry
  wire beat_match = |scan_match;
  reg [63:0] beat_orig;

  always @(*) begin
    beat_orig = 64'd0;
    for (r = 0; r < ENTRIES; r = r + 1) begin
      if (scan_orig_match[r]) begin
        beat_orig = scan_orig[r*64+:64];
      end
    end
  end

  // gather the beats of one search
  reg dr_match_reg;
  reg dr_err_reg;
  reg [63:0] dr_orig_reg;
  reg res_valid_reg;
  reg [JOB_W-1:0] res_job_reg;
  reg res_match_reg;
  reg [63:0] res_orig_reg;
  wire match_so_far = !scan_first_reg && dr_match_reg || beat_match;
  wire err_so_far = !scan_first_reg && dr_err_reg || scan_err_reg;
  wire [63:0] orig_so_far = beat_match ? beat_orig : dr_orig_reg;

  always @(posedge clk) begin
    if (scan_valid_reg) begin
      dr_match_reg <= match_so_far;
      dr_err_reg   <= err_so_far;
      dr_orig_reg  <= orig_so_far;
    end
    if (scan_valid_reg && scan_last_reg) begin
      res_job_reg   <= scan_job_reg;
      res_match_reg <= match_so_far && !err_so_far;
      res_orig_reg  <= orig_so_far;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= scan_valid_reg && scan_last_reg;
    end
  end

  // advance the search pointers
  always @(posedge clk) begin
    if (rst) begin
      dr_tail_reg  <= {(DR_W + 1) {1'b0}};
      dr_issue_reg <= {(DR_W + 1) {1'b0}};
      dr_data_reg  <= {(DR_W + 1) {1'b0}};
      dr_beat_reg  <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (dr_take) begin
        dr_tail_reg <= dr_tail_reg + 1'b1;
      end
      if (rd_fire && !rd_atomic) begin
        dr_issue_reg <= dr_issue_reg + 1'b1;
      end
      if (data_ring) begin
        dr_beat_reg <= s_rd_last ? {BEAT_IDX_W{1'b0}} : dr_beat_reg + 1'b1;
        if (s_rd_last) begin
          dr_data_reg <= dr_data_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dr_take) begin
      dr_job_reg[dr_tail_reg[DR_W-1:0]] <= s_dr_job;
      dr_addr_reg[dr_tail_reg[DR_W-1:0]] <= cfg_resp_base +
          {{AREA_PAD{1'b0}}, s_dr_qpn, {`BSR_RESP_AREA_LOG2{1'b0}}};
      dr_psn_reg[dr_tail_reg[DR_W-1:0]] <= s_dr_psn;
      dr_atomic_reg[dr_tail_reg[DR_W-1:0]] <= s_dr_atomic;
      dr_ring_reg[dr_tail_reg[DR_W-1:0]] <= s_dr_ring;
    end
  end

  assign m_dr_res_valid = res_valid_reg;
  assign m_dr_res_job   = res_job_reg;
  assign m_dr_res_match = res_match_reg;
  assign m_dr_res_orig  = res_orig_reg;

  wire unused_ok = &{1'b0, s_rd_tag[6:AT_W], ax_iova_reg[2:0], s_rw_index[IDX_W-1], 1'b0};

endmodule
