// Transmit beat sequencer and datapath

`include "bsr_defs.vh"

module bsr_tx_encap_beat #(
    parameter DATA_W = `BSR_DATA_W,
    parameter JOB_W = 1024 + 7 + 3 * (`BSR_PKTLEN_W + 1) + `BSR_BUF_AW + 16 + 2 + $clog2(
        DATA_W / 8
    ) + 5,
    parameter OUT_DEPTH = 32
) (
    input wire clk,
    input wire rst,

    input wire s_job_valid,
    output wire s_job_ready,
    input wire [JOB_W-1:0] s_job,

    output wire m_req_rd_valid,
    output wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] m_req_rd_addr,
    input wire [DATA_W-1:0] s_req_rd_data,
    output wire m_rsp_rd_valid,
    output wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] m_rsp_rd_addr,
    input wire [DATA_W-1:0] s_rsp_rd_data,
    output wire m_fw_rd_valid,
    output wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] m_fw_rd_addr,
    input wire [DATA_W-1:0] s_fw_rd_data,
    output wire [3:0] m_done,

    output wire [DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire m_axis_tx_tlast,
    output wire m_axis_tx_tvalid,
    input wire m_axis_tx_tready,

    output wire m_sent_valid,
    output wire [1:0] m_sent_src
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam HDR_BYTES = 128;
  localparam HDR_BEATS = HDR_BYTES / BEAT_BYTES;
  localparam LEN_W = `BSR_PKTLEN_W + 1;
  localparam OFF_W = `BSR_BUF_AW;
  localparam ADDR_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam CNT_W = 8;
  localparam REL_W = LEN_W + 1;
  localparam IDX_W = CNT_W + 2;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = DATA_W + BEAT_BYTES + 3;
  localparam COARSE_BYTES = BEAT_BYTES + 8;
  localparam DLY = 5;

  localparam JOB_HDR = 0;
  localparam JOB_HL = HDR_BYTES * 8;
  localparam JOB_PAYLEN = JOB_HL + 7;
  localparam JOB_PAYOFF = JOB_PAYLEN + LEN_W;
  localparam JOB_CE = JOB_PAYOFF + OFF_W;
  localparam JOB_FLEN = JOB_CE + LEN_W;
  localparam JOB_NOUT = JOB_FLEN + LEN_W;
  localparam JOB_NBUF = JOB_NOUT + CNT_W;
  localparam JOB_SKEW = JOB_NBUF + CNT_W;
  localparam JOB_ROT = JOB_SKEW + 2;
  localparam JOB_SRC = JOB_ROT + BEAT_LOG2;
  localparam JOB_VLAN = JOB_SRC + 2;
  localparam JOB_IPV6 = JOB_VLAN + 1;
  localparam JOB_RAW = JOB_IPV6 + 1;

  localparam [1:0] SRC_REQ = 2'd0;
  localparam [1:0] SRC_RSP = 2'd1;
  localparam [1:0] SRC_FW = 2'd3;
  localparam [REL_W-1:0] BEAT_STEP = BEAT_BYTES;
  localparam [CREDIT_W-1:0] CREDIT_FULL = OUT_DEPTH;

  // ICRC masks
  `include "bsr_icrc_mask.vh"

  // job fields
  wire [HDR_BYTES*8-1:0] job_hdr = s_job[JOB_HDR+:HDR_BYTES*8];
  wire [6:0] job_hl = s_job[JOB_HL+:7];
  wire [LEN_W-1:0] job_paylen = s_job[JOB_PAYLEN+:LEN_W];
  wire [OFF_W-1:0] job_payoff = s_job[JOB_PAYOFF+:OFF_W];
  wire [LEN_W-1:0] job_ce = s_job[JOB_CE+:LEN_W];
  wire [LEN_W-1:0] job_flen = s_job[JOB_FLEN+:LEN_W];
  wire [CNT_W-1:0] job_nout = s_job[JOB_NOUT+:CNT_W];
  wire [CNT_W-1:0] job_nbuf = s_job[JOB_NBUF+:CNT_W];
  wire [1:0] job_skew = s_job[JOB_SKEW+:2];
  wire [BEAT_LOG2-1:0] job_rot = s_job[JOB_ROT+:BEAT_LOG2];
  wire [1:0] job_src = s_job[JOB_SRC+:2];
  wire job_vlan = s_job[JOB_VLAN];
  wire job_ipv6 = s_job[JOB_IPV6];
  wire job_raw = s_job[JOB_RAW];

  // sequencer
  reg started_reg;
  reg [CNT_W-1:0] beat_reg;
  reg [IDX_W-1:0] low_reg;
  reg [CNT_W-1:0] reads_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [REL_W-1:0] hl_rel_reg;
  reg [REL_W-1:0] pe_rel_reg;
  reg [REL_W-1:0] ce_rel_reg;
  reg [REL_W-1:0] fl_rel_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [CREDIT_W-1:0] credit_next;

  // stage 1 and 2
  reg s1_emit_reg;
  reg s1_read_reg;
  reg [1:0] s1_src_reg;
  reg [ADDR_W-1:0] s1_addr_reg;
  reg s1_low_cur_reg;
  reg [BEAT_LOG2-1:0] s1_rot_reg;
  reg [DATA_W-1:0] s1_hdr_reg;
  reg [DATA_W-1:0] s1_crc_hdr_reg;
  reg [REL_W-1:0] s1_hl_rel_reg;
  reg [REL_W-1:0] s1_pe_rel_reg;
  reg [REL_W-1:0] s1_ce_rel_reg;
  reg [REL_W-1:0] s1_fl_rel_reg;
  reg s1_last_reg;
  reg s1_raw_reg;
  reg s1_first_reg;
  reg [3:0] s1_done_reg;
  reg [3:0] s2_done_reg;
  reg [3:0] s3_done_reg;
  reg s2_emit_reg;
  reg s2_read_reg;
  reg [1:0] s2_src_reg;
  reg s2_low_cur_reg;
  reg [BEAT_LOG2-1:0] s2_rot_reg;
  reg [DATA_W-1:0] s2_hdr_reg;
  reg [DATA_W-1:0] s2_crc_hdr_reg;
  reg [REL_W-1:0] s2_hl_rel_reg;
  reg [REL_W-1:0] s2_pe_rel_reg;
  reg [REL_W-1:0] s2_ce_rel_reg;
  reg [REL_W-1:0] s2_fl_rel_reg;
  reg s2_last_reg;
  reg s2_raw_reg;
  reg s2_first_reg;

  reg s2b_emit_reg;
  reg s2b_read_reg;
  reg [1:0] s2b_src_reg;
  reg s2b_low_cur_reg;
  reg [BEAT_LOG2-1:0] s2b_rot_reg;
  reg [DATA_W-1:0] s2b_hdr_reg;
  reg [DATA_W-1:0] s2b_crc_hdr_reg;
  reg [REL_W-1:0] s2b_hl_rel_reg;
  reg [REL_W-1:0] s2b_pe_rel_reg;
  reg [REL_W-1:0] s2b_ce_rel_reg;
  reg [REL_W-1:0] s2b_fl_rel_reg;
  reg s2b_last_reg;
  reg s2b_raw_reg;
  reg s2b_first_reg;

  // stage 3 and 4
  reg [DATA_W-1:0] win_cur_reg;
  reg [DATA_W-1:0] win_prev_reg;
  reg s3_emit_reg;
  reg [1:0] s3_src_reg;
  reg [COARSE_BYTES*8-1:0] s3_coarse_reg;
  reg [2:0] s3_fine_reg;
  reg [DATA_W-1:0] s3_hdr_reg;
  reg [DATA_W-1:0] s3_crc_hdr_reg;
  reg [REL_W-1:0] s3_hl_rel_reg;
  reg [REL_W-1:0] s3_pe_rel_reg;
  reg [REL_W-1:0] s3_ce_rel_reg;
  reg [REL_W-1:0] s3_fl_rel_reg;
  reg s3_last_reg;
  reg s3_raw_reg;
  reg s3_first_reg;
  reg s4_emit_reg;
  reg [1:0] s4_src_reg;
  reg [DATA_W-1:0] s4_payload_reg;
  reg [DATA_W-1:0] s4_hdr_reg;
  reg [DATA_W-1:0] s4_crc_hdr_reg;
  reg [REL_W-1:0] s4_hl_rel_reg;
  reg [REL_W-1:0] s4_pe_rel_reg;
  reg [REL_W-1:0] s4_ce_rel_reg;
  reg [REL_W-1:0] s4_fl_rel_reg;
  reg s4_last_reg;
  reg s4_raw_reg;
  reg s4_first_reg;

  // stage 5 to 9
  reg [DLY-1:0] dly_emit_reg;
  reg [2*DLY-1:0] dly_src_reg;
  reg [DATA_W*DLY-1:0] dly_data_reg;
  reg [BEAT_BYTES*DLY-1:0] dly_keep_reg;
  reg [DLY-1:0] dly_last_reg;
  reg [DLY-1:0] dly_raw_reg;
  reg [REL_W*DLY-1:0] dly_ce_rel_reg;
  reg [DATA_W-1:0] s5_crc_data_reg;
  reg s5_crc_feed_reg;
  reg s5_crc_first_reg;
  reg s5_crc_last_reg;
  reg [BEAT_LOG2-1:0] s5_crc_tail_reg;
  reg [31:0] icrc_hold_reg;

  wire crc_valid;
  wire [31:0] crc_value;
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire out_pop = m_axis_tx_tvalid && m_axis_tx_tready;

  // Plan this cycle's buffer read and output beat. The first step of a job
  // runs before the counters load, so it takes its start values from the job.
  wire [IDX_W-1:0] plan_low = started_reg ? low_reg : {{(IDX_W - 2) {job_skew[1]}}, job_skew};
  wire [IDX_W-1:0] high = plan_low + 1'b1;
  wire [IDX_W-1:0] reads_wide = {2'b00, reads_reg};
  wire [IDX_W-1:0] nbuf_wide = {2'b00, job_nbuf};
  wire high_neg = high[IDX_W-1];
  wire can_read = (reads_reg < job_nbuf) && !high_neg && (reads_wide <= high);
  wire [IDX_W-1:0] reads_after = reads_wide + {{(IDX_W - 1) {1'b0}}, can_read};
  wire [IDX_W-1:0] need = (high_neg || high < nbuf_wide) ? high : nbuf_wide - 1'b1;
  wire can_emit = need[IDX_W-1] || (need < reads_after);
  wire go = s_job_valid && (credit_reg != {CREDIT_W{1'b0}});
  wire do_read = go && can_read;
  wire do_emit = go && can_emit;
  wire last_beat = do_emit && (beat_reg == job_nout - 1'b1);
  wire low_cur = (high == reads_after);
  wire [ADDR_W-1:0] job_addr = job_payoff[OFF_W-1:BEAT_LOG2];
  wire [ADDR_W-1:0] read_addr = started_reg ? rd_addr_reg : job_addr;
  reg [DATA_W-1:0] hdr_slice;
  reg [DATA_W-1:0] ones_slice;
  reg [DATA_W-1:0] keep_slice;
  reg [HDR_BYTES*8-1:0] ones_mask;

  assign s_job_ready = last_beat;

  // Pick the header slice for this beat
  always @(*) begin
    case ({
      job_vlan, job_ipv6
    })
      2'b00:   ones_mask = ONES_V4;
      2'b01:   ones_mask = ONES_V6;
      2'b10:   ones_mask = ONES_VLAN_V4;
      default: ones_mask = ONES_VLAN_V6;
    endcase
    hdr_slice  = job_hdr[DATA_W-1:0];
    ones_slice = ones_mask[DATA_W-1:0];
    keep_slice = job_vlan ? KEEP_VLAN[DATA_W-1:0] : KEEP_PLAIN[DATA_W-1:0];
    if (HDR_BEATS > 1 && beat_reg[0]) begin
      hdr_slice  = job_hdr[HDR_BYTES*8-1-:DATA_W];
      ones_slice = ones_mask[HDR_BYTES*8-1-:DATA_W];
      keep_slice = job_vlan ? KEEP_VLAN[HDR_BYTES*8-1-:DATA_W] : KEEP_PLAIN[HDR_BYTES*8-1-:DATA_W];
    end
  end

  wire [REL_W-1:0] cur_hl_rel = started_reg ? hl_rel_reg : {{(REL_W - 7) {1'b0}}, job_hl};
  wire [REL_W-1:0] cur_pe_rel = started_reg ? pe_rel_reg :
      {{(REL_W - 7) {1'b0}}, job_hl} + {1'b0, job_paylen};
  wire [REL_W-1:0] cur_ce_rel = started_reg ? ce_rel_reg : {1'b0, job_ce};
  wire [REL_W-1:0] cur_fl_rel = started_reg ? fl_rel_reg : {1'b0, job_flen};

  // Advance the sequencer
  always @(*) begin
    credit_next = credit_reg;
    if (do_emit && !out_pop) begin
      credit_next = credit_reg - 1'b1;
    end else if (out_pop && !do_emit) begin
      credit_next = credit_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b0;
      beat_reg <= {CNT_W{1'b0}};
      reads_reg <= {CNT_W{1'b0}};
      credit_reg <= CREDIT_FULL;
    end else begin
      credit_reg <= credit_next;
      if (last_beat) begin
        started_reg <= 1'b0;
        beat_reg <= {CNT_W{1'b0}};
        reads_reg <= {CNT_W{1'b0}};
      end else if (go) begin
        started_reg <= 1'b1;
        if (do_read) begin
          reads_reg <= reads_after[CNT_W-1:0];
        end
        if (do_emit) begin
          beat_reg <= beat_reg + 1'b1;
        end
      end
    end
  end

  // Track the job position, which started_reg guards
  always @(posedge clk) begin
    if (go && !last_beat) begin
      if (!started_reg) begin
        low_reg <= plan_low;
        hl_rel_reg <= cur_hl_rel;
        pe_rel_reg <= cur_pe_rel;
        ce_rel_reg <= cur_ce_rel;
        fl_rel_reg <= cur_fl_rel;
        rd_addr_reg <= job_addr;
      end
      if (do_read) begin
        rd_addr_reg <= read_addr + 1'b1;
      end
      if (do_emit) begin
        low_reg <= high;
        hl_rel_reg <= cur_hl_rel - BEAT_STEP;
        pe_rel_reg <= cur_pe_rel - BEAT_STEP;
        ce_rel_reg <= cur_ce_rel - BEAT_STEP;
        fl_rel_reg <= cur_fl_rel - BEAT_STEP;
      end
    end
  end

  // Stage 1 to 2b: read request and wait for the data
  always @(posedge clk) begin
    if (rst) begin
      s1_emit_reg <= 1'b0;
      s1_read_reg <= 1'b0;
      s1_done_reg <= 4'd0;
      s2_emit_reg <= 1'b0;
      s2_read_reg <= 1'b0;
      s2_done_reg <= 4'd0;
    end else begin
      s1_emit_reg <= do_emit;
      s1_read_reg <= do_read;
      s1_done_reg <= last_beat ? (4'd1 << job_src) : 4'd0;
      s2_emit_reg <= s1_emit_reg;
      s2_read_reg <= s1_read_reg;
      s2_done_reg <= s1_done_reg;
    end
    s1_src_reg <= job_src;
    s1_addr_reg <= read_addr;
    s1_low_cur_reg <= low_cur;
    s1_rot_reg <= job_rot;
    s1_hdr_reg <= hdr_slice;
    s1_crc_hdr_reg <= (hdr_slice & keep_slice) | ones_slice;
    s1_hl_rel_reg <= cur_hl_rel;
    s1_pe_rel_reg <= cur_pe_rel;
    s1_ce_rel_reg <= cur_ce_rel;
    s1_fl_rel_reg <= cur_fl_rel;
    s1_last_reg <= last_beat;
    s1_raw_reg <= job_raw;
    s1_first_reg <= !started_reg || beat_reg == {CNT_W{1'b0}};
    s2_src_reg <= s1_src_reg;
    s2_low_cur_reg <= s1_low_cur_reg;
    s2_rot_reg <= s1_rot_reg;
    s2_hdr_reg <= s1_hdr_reg;
    s2_crc_hdr_reg <= s1_crc_hdr_reg;
    s2_hl_rel_reg <= s1_hl_rel_reg;
    s2_pe_rel_reg <= s1_pe_rel_reg;
    s2_ce_rel_reg <= s1_ce_rel_reg;
    s2_fl_rel_reg <= s1_fl_rel_reg;
    s2_last_reg <= s1_last_reg;
    s2_raw_reg <= s1_raw_reg;
    s2_first_reg <= s1_first_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      s2b_emit_reg <= 1'b0;
      s2b_read_reg <= 1'b0;
    end else begin
      s2b_emit_reg <= s2_emit_reg;
      s2b_read_reg <= s2_read_reg;
    end
    s2b_src_reg <= s2_src_reg;
    s2b_low_cur_reg <= s2_low_cur_reg;
    s2b_rot_reg <= s2_rot_reg;
    s2b_hdr_reg <= s2_hdr_reg;
    s2b_crc_hdr_reg <= s2_crc_hdr_reg;
    s2b_hl_rel_reg <= s2_hl_rel_reg;
    s2b_pe_rel_reg <= s2_pe_rel_reg;
    s2b_ce_rel_reg <= s2_ce_rel_reg;
    s2b_fl_rel_reg <= s2_fl_rel_reg;
    s2b_last_reg <= s2_last_reg;
    s2b_raw_reg <= s2_raw_reg;
    s2b_first_reg <= s2_first_reg;
  end

  assign m_req_rd_valid = s1_read_reg && s1_src_reg == SRC_REQ;
  assign m_rsp_rd_valid = s1_read_reg && s1_src_reg == SRC_RSP;
  assign m_fw_rd_valid = s1_read_reg && s1_src_reg == SRC_FW;
  assign m_req_rd_addr = s1_addr_reg;
  assign m_rsp_rd_addr = s1_addr_reg;
  assign m_fw_rd_addr = s1_addr_reg;
  // Report a job done once its last buffer beat is back, so the source may
  // reuse the space at once.
  assign m_done = s3_done_reg;

  // Stage 3: take the read data and shift by whole eight-byte groups
  reg  [  DATA_W-1:0] rd_data;
  wire [2*DATA_W-1:0] window = s2b_read_reg ? {rd_data, win_cur_reg} : {win_cur_reg, win_prev_reg};
  wire [ BEAT_LOG2:0] shift = {s2b_low_cur_reg, s2b_rot_reg};
  wire [2*DATA_W-1:0] coarse = window >> ({shift[BEAT_LOG2:3], 6'd0});

  always @(*) begin
    case (s2b_src_reg)
      SRC_REQ: rd_data = s_req_rd_data;
      SRC_RSP: rd_data = s_rsp_rd_data;
      default: rd_data = s_fw_rd_data;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      s3_emit_reg <= 1'b0;
      s3_done_reg <= 4'd0;
    end else begin
      s3_emit_reg <= s2b_emit_reg;
      s3_done_reg <= s2_done_reg;
    end
    if (s2b_read_reg) begin
      win_cur_reg  <= rd_data;
      win_prev_reg <= win_cur_reg;
    end
    s3_coarse_reg <= coarse[COARSE_BYTES*8-1:0];
    s3_fine_reg <= shift[2:0];
    s3_src_reg <= s2b_src_reg;
    s3_hdr_reg <= s2b_hdr_reg;
    s3_crc_hdr_reg <= s2b_crc_hdr_reg;
    s3_hl_rel_reg <= s2b_hl_rel_reg;
    s3_pe_rel_reg <= s2b_pe_rel_reg;
    s3_ce_rel_reg <= s2b_ce_rel_reg;
    s3_fl_rel_reg <= s2b_fl_rel_reg;
    s3_last_reg <= s2b_last_reg;
    s3_raw_reg <= s2b_raw_reg;
    s3_first_reg <= s2b_first_reg;
  end

  // Stage 4: finish the payload shift
  wire [COARSE_BYTES*8-1:0] fine = s3_coarse_reg >> ({s3_fine_reg, 3'd0});

  always @(posedge clk) begin
    if (rst) begin
      s4_emit_reg <= 1'b0;
    end else begin
      s4_emit_reg <= s3_emit_reg;
    end
    s4_payload_reg <= fine[DATA_W-1:0];
    s4_src_reg <= s3_src_reg;
    s4_hdr_reg <= s3_hdr_reg;
    s4_crc_hdr_reg <= s3_crc_hdr_reg;
    s4_hl_rel_reg <= s3_hl_rel_reg;
    s4_pe_rel_reg <= s3_pe_rel_reg;
    s4_ce_rel_reg <= s3_ce_rel_reg;
    s4_fl_rel_reg <= s3_fl_rel_reg;
    s4_last_reg <= s3_last_reg;
    s4_raw_reg <= s3_raw_reg;
    s4_first_reg <= s3_first_reg;
  end

  // Stage 5: merge header, payload and pad, and mask the ICRC copy
  reg [DATA_W-1:0] merged;
  reg [DATA_W-1:0] merged_crc;
  reg [BEAT_BYTES-1:0] merged_keep;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
      if ($signed(s4_hl_rel_reg) > $signed(lane[REL_W-1:0])) begin
        merged[lane*8+:8] = s4_hdr_reg[lane*8+:8];
        merged_crc[lane*8+:8] = s4_crc_hdr_reg[lane*8+:8];
      end else if ($signed(s4_pe_rel_reg) > $signed(lane[REL_W-1:0])) begin
        merged[lane*8+:8] = s4_payload_reg[lane*8+:8];
        merged_crc[lane*8+:8] = s4_payload_reg[lane*8+:8];
      end else begin
        merged[lane*8+:8] = 8'd0;
        merged_crc[lane*8+:8] = 8'd0;
      end
      merged_keep[lane] = $signed(s4_fl_rel_reg) > $signed(lane[REL_W-1:0]);
    end
  end

  wire [REL_W-1:0] ce_rel = s4_ce_rel_reg;
  wire crc_in_beat = !ce_rel[REL_W-1] && (ce_rel != {REL_W{1'b0}});
  wire crc_ends = crc_in_beat && (ce_rel <= BEAT_STEP);
  wire [BEAT_LOG2-1:0] crc_tail = BEAT_STEP[BEAT_LOG2-1:0] - ce_rel[BEAT_LOG2-1:0];

  always @(posedge clk) begin
    if (rst) begin
      s5_crc_feed_reg <= 1'b0;
      dly_emit_reg <= {DLY{1'b0}};
    end else begin
      s5_crc_feed_reg <= s4_emit_reg && !s4_raw_reg && crc_in_beat;
      dly_emit_reg <= {dly_emit_reg[DLY-2:0], s4_emit_reg};
    end
    s5_crc_data_reg <= merged_crc;
    s5_crc_first_reg <= s4_first_reg;
    s5_crc_last_reg <= crc_ends;
    s5_crc_tail_reg <= crc_tail;
    dly_data_reg <= {dly_data_reg[DATA_W*(DLY-1)-1:0], merged};
    dly_keep_reg <= {dly_keep_reg[BEAT_BYTES*(DLY-1)-1:0], merged_keep};
    dly_last_reg <= {dly_last_reg[DLY-2:0], s4_last_reg};
    dly_raw_reg <= {dly_raw_reg[DLY-2:0], s4_raw_reg};
    dly_src_reg <= {dly_src_reg[2*(DLY-1)-1:0], s4_src_reg};
    dly_ce_rel_reg <= {dly_ce_rel_reg[REL_W*(DLY-1)-1:0], s4_ce_rel_reg};
  end

  // ICRC over the masked copy
  bsr_crc32_stream #(
      .BYTES(BEAT_BYTES)
  ) u_icrc (
      .clk(clk),
      .rst(rst),
      .s_valid(s5_crc_feed_reg),
      .s_start(s5_crc_first_reg),
      .s_last(s5_crc_last_reg),
      .s_data(s5_crc_data_reg),
      .s_tail(s5_crc_tail_reg),
      .m_valid(crc_valid),
      .m_crc(crc_value)
  );

  always @(posedge clk) begin
    if (crc_valid) begin
      icrc_hold_reg <= crc_value;
    end
  end

  // Stage 9: place the ICRC behind the payload
  wire [31:0] icrc = crc_valid ? crc_value : icrc_hold_reg;
  wire [DATA_W-1:0] final_data_in = dly_data_reg[DATA_W*(DLY-1)+:DATA_W];
  wire [REL_W-1:0] final_ce_rel = dly_ce_rel_reg[REL_W*(DLY-1)+:REL_W];
  wire final_raw = dly_raw_reg[DLY-1];
  reg [DATA_W-1:0] final_data;
  reg [REL_W-1:0] icrc_index;
  integer icrc_lane;

  always @(*) begin
    final_data = final_data_in;
    for (icrc_lane = 0; icrc_lane < BEAT_BYTES; icrc_lane = icrc_lane + 1) begin
      icrc_index = icrc_lane[REL_W-1:0] - final_ce_rel;
      if (!final_raw && icrc_index < 4) begin
        final_data[icrc_lane*8+:8] = icrc[icrc_index[1:0]*8+:8];
      end
    end
  end

  bsr_fifo_ram #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(dly_emit_reg[DLY-1]),
      .s_ready(),
      .s_data({
        dly_src_reg[2*(DLY-1)+:2],
        dly_last_reg[DLY-1],
        dly_keep_reg[BEAT_BYTES*(DLY-1)+:BEAT_BYTES],
        final_data
      }),
      .m_valid(out_valid),
      .m_ready(m_axis_tx_tready),
      .m_data(out_data),
      .count()
  );

  assign m_axis_tx_tvalid = out_valid && !rst;
  assign m_axis_tx_tdata = out_data[DATA_W-1:0];
  assign m_axis_tx_tkeep = out_data[DATA_W+:BEAT_BYTES];
  assign m_axis_tx_tlast = out_data[DATA_W+BEAT_BYTES];
  assign m_sent_valid = out_pop && out_data[DATA_W+BEAT_BYTES];
  assign m_sent_src = out_data[DATA_W+BEAT_BYTES+1+:2];

endmodule
