// RoCEv2 receive parser and payload ring

`include "bsr_defs.vh"

module bsr_rx_parse #(
    parameter DATA_W = `BSR_DATA_W,
    parameter MAX_FRAME_BYTES = 4224,
    parameter FW_MAX_FRAME = 1984,
    parameter DESC_DEPTH = 32
) (
    input wire clk,
    input wire rst,
    input wire rst_mac,

    input wire [DATA_W-1:0] s_axis_rx_tdata,
    input wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input wire s_axis_rx_tlast,
    input wire s_axis_rx_tuser,
    input wire s_axis_rx_tvalid,
    output wire s_axis_rx_tready,

    output wire m_net_valid,
    input wire m_net_ready,
    output wire [`BSR_ND_W-1:0] m_net_data,

    input wire [4:0] s_rel_valid,
    input wire [5*`BSR_HANDLE_W-1:0] s_rel_handle,
    output wire [4:0] s_rel_ready,

    input wire s_ring_rd_valid,
    input wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] s_ring_rd_addr,
    output wire [DATA_W-1:0] m_ring_rd_data,

    input wire [63:0] cfg_fwrx_base,
    input wire [3:0] cfg_fwrx_log,
    input wire [15:0] cfg_fwrx_cons,
    output wire [15:0] fwrx_prod,
    output wire m_fw_wr_req_valid,
    input wire m_fw_wr_req_ready,
    output wire [63:0] m_fw_wr_req_addr,
    output wire [12:0] m_fw_wr_req_len,
    output wire m_fw_wr_req_src,
    output wire [DATA_W-1:0] m_fw_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_fw_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_fw_wr_req_handle,
    output wire m_fw_wr_req_release,
    output wire [7:0] m_fw_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_fw_wr_err_valid,
    output wire s_fw_wr_err_ready,

    output wire stat_rx_frames,
    output wire stat_rx_bad_fcs,
    output wire stat_rx_bad_icrc,
    output wire stat_rx_no_room,
    output wire stat_rx_fw,
    output wire stat_rx_runt
);

  localparam BEAT_BYTES = DATA_W / 8;
  localparam BEAT_LOG2 = $clog2(BEAT_BYTES);
  localparam HDR_BYTES = 128;
  localparam HDR_BEATS = HDR_BYTES / BEAT_BYTES;
  localparam RING_AW = `BSR_BUF_AW - BEAT_LOG2;
  localparam RING_BEATS = 1 << RING_AW;
  localparam MAX_BEATS = (MAX_FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam HANDLES = 1 << `BSR_HANDLE_W;
  localparam RES_W = `BSR_PH_W + 28;
  localparam RES_HL = `BSR_PH_W;
  localparam RES_IP_END = RES_HL + 7;
  localparam RES_CE = RES_IP_END + 17;
  localparam RES_IPV6 = RES_CE + 1;
  localparam RES_CLASS = RES_IPV6 + 1;
  localparam FW_JOB_W = RING_AW + `BSR_PKTLEN_W + `BSR_HANDLE_W + 1;
  localparam REL_W = 17;
  localparam DLY = 6;
  localparam CTRL_W = 2 + 1 + 16 + 32 + 1;

  localparam [1:0] CLASS_FW = 2'd0;
  localparam [1:0] CLASS_BAD = 2'd1;
  localparam [1:0] CLASS_ROCE = 2'd2;
  localparam [1:0] CLASS_ROCE_FW = 2'd3;
  localparam [REL_W-1:0] BEAT_STEP = BEAT_BYTES;
  localparam [15:0] MIN_FRAME = `BSR_MIN_FRAME_BYTES;
  localparam [RING_AW:0] ROOM_NEEDED = MAX_BEATS[RING_AW:0];
  // The beat index saturates at 255, so MAX_BEATS must stay below 256.
  localparam [7:0] INDEX_LIMIT = MAX_BEATS[7:0];

  // ICRC masks
  `include "bsr_icrc_mask.vh"

  wire live = !rst;

  // Take beats from the first cycle after rst_mac falls, because the MAC
  // cannot be stalled. rst may fall one cycle later than rst_mac, which is
  // when stage 0 first holds a beat, so stage 1 still sees every beat.
  wire mac_live = !rst_mac;

  assign s_axis_rx_tready = mac_live;

  // Stage 0: take the beat
  reg r0_valid_reg;
  reg [DATA_W-1:0] r0_data_reg;
  reg [BEAT_BYTES-1:0] r0_keep_reg;
  reg r0_last_reg;
  reg r0_user_reg;
  reg r0_first_reg;
  reg [7:0] r0_index_reg;
  reg mid_frame_reg;
  reg [7:0] next_index_reg;

  always @(posedge clk) begin
    if (rst_mac) begin
      r0_valid_reg   <= 1'b0;
      mid_frame_reg  <= 1'b0;
      next_index_reg <= 8'd0;
    end else begin
      r0_valid_reg <= s_axis_rx_tvalid && mac_live;
      if (s_axis_rx_tvalid && mac_live) begin
        mid_frame_reg <= !s_axis_rx_tlast;
        if (s_axis_rx_tlast) begin
          next_index_reg <= 8'd0;
        end else if (next_index_reg != 8'hFF) begin
          next_index_reg <= next_index_reg + 1'b1;
        end
      end
    end
    r0_data_reg  <= s_axis_rx_tdata;
    r0_keep_reg  <= s_axis_rx_tkeep;
    r0_last_reg  <= s_axis_rx_tlast;
    r0_user_reg  <= s_axis_rx_tuser;
    r0_first_reg <= !mid_frame_reg;
    r0_index_reg <= next_index_reg;
  end

  // Stage 1: layout of the first beat, ICRC end, header capture
  wire first_vlan = r0_data_reg[12*8+:16] == 16'h0081;
  wire [15:0] first_type = first_vlan ? r0_data_reg[16*8+:16] : r0_data_reg[12*8+:16];
  wire first_ipv6 = first_type == 16'hDD86;
  wire [15:0] first_len_v4 = first_vlan ? {r0_data_reg[20*8+:8], r0_data_reg[21*8+:8]} :
      {r0_data_reg[16*8+:8], r0_data_reg[17*8+:8]};
  wire [15:0] first_len_v6 = first_vlan ? {r0_data_reg[22*8+:8], r0_data_reg[23*8+:8]} :
      {r0_data_reg[18*8+:8], r0_data_reg[19*8+:8]};
  wire [REL_W-1:0] first_ce = {1'b0, first_ipv6 ? first_len_v6 : first_len_v4} +
      (first_ipv6 ? (first_vlan ? 17'd54 : 17'd50) : (first_vlan ? 17'd14 : 17'd10));
  reg r1_valid_reg;
  reg [DATA_W-1:0] r1_data_reg;
  reg r1_last_reg;
  reg r1_user_reg;
  reg r1_first_reg;
  reg [7:0] r1_index_reg;
  reg r1_vlan_reg;
  reg r1_ipv6_reg;
  reg [REL_W-1:0] r1_ce_rel_reg;
  reg [BEAT_LOG2:0] r1_bytes_reg;
  reg frame_vlan_reg;
  reg frame_ipv6_reg;
  reg [REL_W-1:0] frame_ce_next_reg;
  reg [HDR_BYTES*8-1:0] hdr_reg;
  reg hdr_push_reg;
  reg [BEAT_LOG2:0] keep_count;
  reg [DATA_W-1:0] kept_data;
  integer lane;
  integer mask_lane;
  integer port;

  always @(*) begin
    keep_count = {(BEAT_LOG2 + 1) {1'b0}};
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
      keep_count = keep_count + {{BEAT_LOG2{1'b0}}, r0_keep_reg[lane]};
      kept_data[lane*8+:8] = r0_keep_reg[lane] ? r0_data_reg[lane*8+:8] : 8'd0;
    end
  end

  wire [REL_W-1:0] beat_ce = r0_first_reg ? first_ce : frame_ce_next_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      hdr_push_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r0_valid_reg;
      hdr_push_reg <= r0_valid_reg && ((r0_first_reg && (r0_last_reg || HDR_BEATS == 1)) ||
          (HDR_BEATS > 1 && r0_index_reg == 8'd1));
    end
    if (r0_valid_reg) begin
      if (r0_first_reg) begin
        frame_vlan_reg <= first_vlan;
        frame_ipv6_reg <= first_ipv6;
        hdr_reg <= {{(HDR_BYTES * 8 - DATA_W) {1'b0}}, kept_data};
      end else if (HDR_BEATS > 1 && r0_index_reg == 8'd1) begin
        hdr_reg[HDR_BYTES*8-1-:DATA_W] <= kept_data;
      end
      frame_ce_next_reg <= beat_ce - BEAT_STEP;
    end
    r1_data_reg   <= r0_data_reg;
    r1_last_reg   <= r0_last_reg;
    r1_user_reg   <= r0_user_reg;
    r1_first_reg  <= r0_first_reg;
    r1_index_reg  <= r0_index_reg;
    r1_vlan_reg   <= r0_first_reg ? first_vlan : frame_vlan_reg;
    r1_ipv6_reg   <= r0_first_reg ? first_ipv6 : frame_ipv6_reg;
    r1_ce_rel_reg <= beat_ce;
    r1_bytes_reg  <= keep_count;
  end

  // Stage 2: mask the ICRC copy and pick out the received ICRC
  reg [HDR_BYTES*8-1:0] ones_mask;
  reg [DATA_W-1:0] ones_slice;
  reg [DATA_W-1:0] keep_slice;
  reg [DATA_W-1:0] crc_data;
  reg [31:0] icrc_seen;
  reg [REL_W-1:0] icrc_index;
  reg crc_active_reg;
  reg [31:0] icrc_frame_reg;
  wire r1_ce_pos = !r1_ce_rel_reg[REL_W-1] && r1_ce_rel_reg != {REL_W{1'b0}};
  wire r1_ce_here = !r1_ce_rel_reg[REL_W-1] && r1_ce_rel_reg <= BEAT_STEP;
  wire crc_feed = r1_valid_reg && (r1_first_reg || crc_active_reg);
  wire crc_end = crc_feed && (r1_ce_here || r1_last_reg);
  wire [BEAT_LOG2-1:0] crc_tail = BEAT_STEP[BEAT_LOG2-1:0] - r1_ce_rel_reg[BEAT_LOG2-1:0];

  always @(*) begin
    case ({
      r1_vlan_reg, r1_ipv6_reg
    })
      2'b00:   ones_mask = ONES_V4;
      2'b01:   ones_mask = ONES_V6;
      2'b10:   ones_mask = ONES_VLAN_V4;
      default: ones_mask = ONES_VLAN_V6;
    endcase
    ones_slice = {DATA_W{1'b0}};
    keep_slice = {DATA_W{1'b1}};
    if (r1_index_reg == 8'd0) begin
      ones_slice = ones_mask[DATA_W-1:0];
      keep_slice = r1_vlan_reg ? KEEP_VLAN[DATA_W-1:0] : KEEP_PLAIN[DATA_W-1:0];
    end else if (HDR_BEATS > 1 && r1_index_reg == 8'd1) begin
      ones_slice = ones_mask[HDR_BYTES*8-1-:DATA_W];
      keep_slice = r1_vlan_reg ? KEEP_VLAN[HDR_BYTES*8-1-:DATA_W] : KEEP_PLAIN[HDR_BYTES*8-1-:DATA_W];
    end
    icrc_seen = r1_first_reg ? 32'd0 : icrc_frame_reg;
    for (mask_lane = 0; mask_lane < BEAT_BYTES; mask_lane = mask_lane + 1) begin
      if ($signed(r1_ce_rel_reg) > $signed(mask_lane[REL_W-1:0])) begin
        crc_data[mask_lane*8+:8] = (r1_data_reg[mask_lane*8+:8] & keep_slice[mask_lane*8+:8]) |
            ones_slice[mask_lane*8+:8];
      end else begin
        crc_data[mask_lane*8+:8] = 8'd0;
      end
      icrc_index = mask_lane[REL_W-1:0] - r1_ce_rel_reg;
      if (icrc_index < 4) begin
        icrc_seen[icrc_index[1:0]*8+:8] = r1_data_reg[mask_lane*8+:8];
      end
    end
  end

  reg r2_valid_reg;
  reg [DATA_W-1:0] r2_data_reg;
  reg r2_last_reg;
  reg r2_first_reg;
  reg [7:0] r2_index_reg;
  reg [CTRL_W-1:0] r2_ctrl_reg;
  reg r2_crc_feed_reg;
  reg r2_crc_first_reg;
  reg r2_crc_last_reg;
  reg [BEAT_LOG2-1:0] r2_crc_tail_reg;
  reg [DATA_W-1:0] r2_crc_data_reg;
  wire [15:0] frame_len = {{(8 - BEAT_LOG2) {1'b0}}, r1_index_reg, {BEAT_LOG2{1'b0}}} +
      {{(15 - BEAT_LOG2) {1'b0}}, r1_bytes_reg};

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
      r2_crc_feed_reg <= 1'b0;
      crc_active_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
      r2_crc_feed_reg <= crc_feed;
      if (crc_feed) begin
        crc_active_reg <= !crc_end;
      end
    end
    if (r1_valid_reg) begin
      icrc_frame_reg <= icrc_seen;
    end
    r2_data_reg <= r1_data_reg;
    r2_last_reg <= r1_last_reg;
    r2_first_reg <= r1_first_reg;
    r2_index_reg <= r1_index_reg;
    r2_ctrl_reg <= {
      r1_user_reg, r1_index_reg >= INDEX_LIMIT, frame_len, icrc_seen, r1_ipv6_reg, r1_vlan_reg
    };
    r2_crc_first_reg <= r1_first_reg;
    r2_crc_last_reg <= crc_end;
    r2_crc_tail_reg <= (r1_ce_pos && r1_ce_here) ? crc_tail : {BEAT_LOG2{1'b0}};
    r2_crc_data_reg <= crc_data;
  end

  // ICRC engine, one result a frame
  wire crc_valid;
  wire [31:0] crc_value;

  bsr_crc32_stream #(
      .BYTES(BEAT_BYTES)
  ) u_icrc (
      .clk(clk),
      .rst(rst),
      .s_valid(r2_crc_feed_reg),
      .s_start(r2_crc_first_reg),
      .s_last(r2_crc_last_reg),
      .s_data(r2_crc_data_reg),
      .s_tail(r2_crc_tail_reg),
      .m_valid(crc_valid),
      .m_crc(crc_value)
  );

  // Header decode, one result a frame
  wire hdr_valid;
  wire [RES_W-1:0] hdr_result;

  bsr_rx_parse_hdr #(
      .HDR_BYTES(HDR_BYTES),
      .RES_W(RES_W)
  ) u_hdr (
      .clk(clk),
      .rst(rst),
      .s_valid(hdr_push_reg),
      .s_hdr(hdr_reg),
      .m_valid(hdr_valid),
      .m_result(hdr_result)
  );

  wire verdict;
  wire crc_q_valid;
  wire crc_q_ready;
  wire [31:0] crc_q_value;
  wire res_q_valid;
  wire res_q_ready;
  wire [RES_W-1:0] res_q;

  bsr_fifo #(
      .WIDTH(32),
      .DEPTH(4)
  ) u_crc_q (
      .clk(clk),
      .rst(rst),
      .s_valid(crc_valid),
      .s_ready(crc_q_ready),
      .s_data(crc_value),
      .m_valid(crc_q_valid),
      .m_ready(verdict),
      .m_data(crc_q_value),
      .count()
  );

  bsr_fifo #(
      .WIDTH(RES_W),
      .DEPTH(4)
  ) u_res_q (
      .clk(clk),
      .rst(rst),
      .s_valid(hdr_valid),
      .s_ready(res_q_ready),
      .s_data(hdr_result),
      .m_valid(res_q_valid),
      .m_ready(verdict),
      .m_data(res_q),
      .count()
  );

  // Stages 3 to 8: hold the beat until its frame is judged
  reg [DLY-1:0] dly_valid_reg;
  reg [DLY-1:0] dly_last_reg;
  reg [DLY-1:0] dly_first_reg;
  reg [8*DLY-1:0] dly_index_reg;
  reg [DATA_W*DLY-1:0] dly_data_reg;
  reg [CTRL_W*DLY-1:0] dly_ctrl_reg;

  always @(posedge clk) begin
    if (rst) begin
      dly_valid_reg <= {DLY{1'b0}};
    end else begin
      dly_valid_reg <= {dly_valid_reg[DLY-2:0], r2_valid_reg};
    end
    dly_last_reg  <= {dly_last_reg[DLY-2:0], r2_last_reg};
    dly_first_reg <= {dly_first_reg[DLY-2:0], r2_first_reg};
    dly_index_reg <= {dly_index_reg[8*(DLY-1)-1:0], r2_index_reg};
    dly_data_reg  <= {dly_data_reg[DATA_W*(DLY-1)-1:0], r2_data_reg};
    dly_ctrl_reg  <= {dly_ctrl_reg[CTRL_W*(DLY-1)-1:0], r2_ctrl_reg};
  end

  wire w_valid = dly_valid_reg[DLY-1];
  wire w_last = dly_last_reg[DLY-1];
  wire w_first = dly_first_reg[DLY-1];
  wire [7:0] w_index = dly_index_reg[8*(DLY-1)+:8];
  wire [DATA_W-1:0] w_data = dly_data_reg[DATA_W*(DLY-1)+:DATA_W];
  wire [CTRL_W-1:0] w_ctrl = dly_ctrl_reg[CTRL_W*(DLY-1)+:CTRL_W];
  wire w_user = w_ctrl[CTRL_W-1];
  wire w_oversize = w_ctrl[CTRL_W-2];
  wire [15:0] w_len = w_ctrl[34+:16];
  wire [31:0] w_icrc = w_ctrl[2+:32];

  // Ring pointers and handles
  reg [RING_AW:0] wr_ptr_reg;
  reg [RING_AW:0] frame_start_reg;
  reg [RING_AW:0] reclaim_ptr_reg;
  reg writing_reg;
  reg [`BSR_HANDLE_W:0] alloc_reg;
  reg [`BSR_HANDLE_W:0] head_reg;
  reg [`BSR_HANDLE_W:0] head_next;
  reg [HANDLES-1:0] released_reg;
  reg [HANDLES-1:0] released_next;
  reg end_written_reg;
  reg [`BSR_HANDLE_W-1:0] end_written_handle_reg;
  reg [15:0] fw_alloc_reg;
  wire [RING_AW:0] used = wr_ptr_reg - reclaim_ptr_reg;
  wire [RING_AW:0] free_beats = RING_BEATS[RING_AW:0] - used;
  wire [`BSR_HANDLE_W:0] handles_used = alloc_reg - head_reg;
  wire start_room = (free_beats >= ROOM_NEEDED) && (handles_used < HANDLES - 1);
  wire w_write = w_valid && (w_first ? start_room : writing_reg) && (w_index < INDEX_LIMIT);
  wire [RING_AW:0] end_ptr = wr_ptr_reg + {{RING_AW{1'b0}}, w_write};
  wire [RING_AW:0] end_rd_data;
  wire [DATA_W-1:0] ring_rd_data;

  // Judge the frame on its last beat
  wire [1:0] res_class = res_q[RES_CLASS+:2];
  wire [16:0] res_ip_end = res_q[RES_IP_END+:17];
  wire [6:0] res_hl = res_q[RES_HL+:7];
  reg [15:0] fw_cons_reg;
  reg [15:0] fw_size_reg;

  // Register the firmware ring's consumer index and size, so that no path
  // from the CSR ports runs through the verdict. A returned slot is seen one
  // cycle later.
  always @(posedge clk) begin
    fw_cons_reg <= cfg_fwrx_cons;
    fw_size_reg <= 16'd1 << cfg_fwrx_log;
  end

  wire [15:0] fw_used = fw_alloc_reg - fw_cons_reg;
  wire desc_room;
  wire fw_job_room;
  wire is_roce = res_class == CLASS_ROCE || res_class == CLASS_ROCE_FW;
  wire to_fw = res_class == CLASS_FW || res_class == CLASS_ROCE_FW;
  wire bad_fcs = w_user;
  wire runt = !bad_fcs && (w_len < MIN_FRAME || w_oversize);
  wire malformed = !bad_fcs && !runt &&
      (res_class == CLASS_BAD || (is_roce && {1'b0, w_len} < res_ip_end));
  wire bad_icrc = !bad_fcs && !runt && !malformed && is_roce && crc_q_value != w_icrc;
  wire room = (w_first ? start_room : writing_reg) &&
      (to_fw ? (fw_job_room && fw_used < fw_size_reg && w_len <= FW_MAX_FRAME) : desc_room);
  wire no_room = !bad_fcs && !runt && !malformed && !bad_icrc && !room;
  wire accept = !bad_fcs && !runt && !malformed && !bad_icrc && room;

  assign verdict = w_valid && w_last;

  always @(*) begin
    released_next = released_reg;
    head_next = head_reg;
    if (head_reg != alloc_reg && released_reg[head_reg[`BSR_HANDLE_W-1:0]] &&
        !(end_written_reg && end_written_handle_reg == head_reg[`BSR_HANDLE_W-1:0])) begin
      released_next[head_reg[`BSR_HANDLE_W-1:0]] = 1'b0;
      head_next = head_reg + 1'b1;
    end
    for (port = 0; port < 5; port = port + 1) begin
      if (s_rel_valid[port] && live) begin
        released_next[s_rel_handle[port*`BSR_HANDLE_W+:`BSR_HANDLE_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {(RING_AW + 1) {1'b0}};
      frame_start_reg <= {(RING_AW + 1) {1'b0}};
      reclaim_ptr_reg <= {(RING_AW + 1) {1'b0}};
      writing_reg <= 1'b0;
      alloc_reg <= {(`BSR_HANDLE_W + 1) {1'b0}};
      head_reg <= {(`BSR_HANDLE_W + 1) {1'b0}};
      released_reg <= {HANDLES{1'b0}};
      end_written_reg <= 1'b0;
      fw_alloc_reg <= 16'd0;
    end else begin
      released_reg <= released_next;
      head_reg <= head_next;
      if (head_next != head_reg) begin
        reclaim_ptr_reg <= end_rd_data;
      end
      end_written_reg <= verdict && accept;
      if (w_valid && w_first) begin
        writing_reg <= start_room;
        frame_start_reg <= wr_ptr_reg;
      end
      if (verdict) begin
        if (accept) begin
          wr_ptr_reg <= end_ptr;
          alloc_reg  <= alloc_reg + 1'b1;
          if (to_fw) begin
            fw_alloc_reg <= fw_alloc_reg + 1'b1;
          end
        end else begin
          wr_ptr_reg <= w_first ? wr_ptr_reg : frame_start_reg;
        end
      end else if (w_write) begin
        wr_ptr_reg <= end_ptr;
      end
    end
    end_written_handle_reg <= alloc_reg[`BSR_HANDLE_W-1:0];
  end

  assign s_rel_ready = {5{live}};

  bsr_ram_1r1w #(
      .DEPTH(RING_BEATS),
      .WIDTH(DATA_W)
  ) u_ring (
      .clk(clk),
      .rst(rst),
      .wr_en(w_write),
      .wr_addr(wr_ptr_reg[RING_AW-1:0]),
      .wr_data(w_data),
      .rd_en(s_ring_rd_valid),
      .rd_addr(s_ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  reg [DATA_W-1:0] ring_out_reg;

  always @(posedge clk) begin
    ring_out_reg <= ring_rd_data;
  end

  assign m_ring_rd_data = ring_out_reg;

  // Ring end of every handle, read for the oldest one
  bsr_ram_1r1w #(
      .DEPTH(HANDLES),
      .WIDTH(RING_AW + 1)
  ) u_ends (
      .clk(clk),
      .rst(rst),
      .wr_en(verdict && accept),
      .wr_addr(alloc_reg[`BSR_HANDLE_W-1:0]),
      .wr_data(end_ptr),
      .rd_en(1'b1),
      .rd_addr(head_next[`BSR_HANDLE_W-1:0]),
      .rd_data(end_rd_data)
  );

  // Descriptors to the context cache
  wire [RING_AW-1:0] start_beat = w_first ? wr_ptr_reg[RING_AW-1:0] : frame_start_reg[RING_AW-1:0];
  reg desc_push_reg;
  reg [`BSR_ND_W-1:0] desc_reg;
  wire desc_push_ready;
  wire [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  assign desc_room = desc_count < DESC_DEPTH - 1;

  always @(posedge clk) begin
    if (rst) begin
      desc_push_reg <= 1'b0;
    end else begin
      desc_push_reg <= verdict && accept && !to_fw;
    end
    desc_reg[`BSR_PH_W-1:0] <= res_q[`BSR_PH_W-1:0];
    desc_reg[`BSR_PH_PAYOFF] <= {start_beat, {BEAT_LOG2{1'b0}}} +
        {{(`BSR_BUF_AW - 7) {1'b0}}, res_hl};
    desc_reg[`BSR_ND_CE] <= res_q[RES_CE];
    desc_reg[`BSR_ND_IPV6] <= res_q[RES_IPV6];
    desc_reg[`BSR_ND_HANDLE] <= alloc_reg[`BSR_HANDLE_W-1:0];
  end

  bsr_fifo_ram #(
      .WIDTH(`BSR_ND_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk(clk),
      .rst(rst),
      .s_valid(desc_push_reg),
      .s_ready(desc_push_ready),
      .s_data(desc_reg),
      .m_valid(m_net_valid),
      .m_ready(m_net_ready),
      .m_data(m_net_data),
      .count(desc_count)
  );

  // Frames for firmware
  wire fw_job_valid;
  wire fw_job_ready;
  wire [FW_JOB_W-1:0] fw_job;
  wire fw_job_push_ready;
  wire [3:0] fw_job_count;
  reg fw_push_reg;
  reg [FW_JOB_W-1:0] fw_push_job_reg;

  assign fw_job_room = fw_job_count < 4'd7;

  always @(posedge clk) begin
    if (rst) begin
      fw_push_reg <= 1'b0;
    end else begin
      fw_push_reg <= verdict && accept && to_fw;
    end
    fw_push_job_reg <= {
      res_class == CLASS_ROCE_FW, alloc_reg[`BSR_HANDLE_W-1:0], w_len[`BSR_PKTLEN_W-1:0], start_beat
    };
  end

  bsr_fifo #(
      .WIDTH(FW_JOB_W),
      .DEPTH(8)
  ) u_fw_q (
      .clk(clk),
      .rst(rst),
      .s_valid(fw_push_reg),
      .s_ready(fw_job_push_ready),
      .s_data(fw_push_job_reg),
      .m_valid(fw_job_valid),
      .m_ready(fw_job_ready),
      .m_data(fw_job),
      .count(fw_job_count)
  );

  bsr_rx_parse_fw #(
      .DATA_W(DATA_W),
      .JOB_W (FW_JOB_W)
  ) u_fw (
      .clk(clk),
      .rst(rst),
      .s_job_valid(fw_job_valid),
      .s_job_ready(fw_job_ready),
      .s_job(fw_job),
      .cfg_fwrx_base(cfg_fwrx_base),
      .cfg_fwrx_log(cfg_fwrx_log),
      .fwrx_prod(fwrx_prod),
      .m_wr_req_valid(m_fw_wr_req_valid),
      .m_wr_req_ready(m_fw_wr_req_ready),
      .m_wr_req_addr(m_fw_wr_req_addr),
      .m_wr_req_len(m_fw_wr_req_len),
      .m_wr_req_src(m_fw_wr_req_src),
      .m_wr_req_data(m_fw_wr_req_data),
      .m_wr_req_ring(m_fw_wr_req_ring),
      .m_wr_req_handle(m_fw_wr_req_handle),
      .m_wr_req_release(m_fw_wr_req_release),
      .m_wr_req_tag(m_fw_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq)
  );

  // The dma counts write errors itself, so they are taken and dropped here
  assign s_fw_wr_err_ready = live;

  // Statistics
  assign stat_rx_frames = verdict;
  assign stat_rx_bad_fcs = verdict && bad_fcs;
  assign stat_rx_runt = verdict && (runt || malformed);
  assign stat_rx_bad_icrc = verdict && bad_icrc;
  assign stat_rx_no_room = verdict && no_room;
  assign stat_rx_fw = verdict && accept && to_fw;

endmodule
