// RoCEv2 transmit encapsulation

`include "bsr_defs.vh"

module bsr_tx_encap #(
    parameter DATA_W = `BSR_DATA_W,
    parameter NUM_SLOTS = `BSR_NUM_SLOTS
) (
    input wire clk,
    input wire rst,

    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,
    input wire [`BSR_QPN_W-1:0] s_fill_qpn,
    input wire [`BSR_ENTROPY_W-1:0] cfg_entropy_seed,

    input wire s_req_td_valid,
    output wire s_req_td_ready,
    input wire [`BSR_TD_W-1:0] s_req_td_data,
    output wire m_req_txbuf_rd_valid,
    output wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] m_req_txbuf_rd_addr,
    input wire [DATA_W-1:0] s_req_txbuf_rd_data,
    output wire m_req_td_done,

    input wire s_rsp_td_valid,
    output wire s_rsp_td_ready,
    input wire [`BSR_TD_W-1:0] s_rsp_td_data,
    output wire m_rsp_txbuf_rd_valid,
    output wire [`BSR_BUF_AW-$clog2(DATA_W/8)-1:0] m_rsp_txbuf_rd_addr,
    input wire [DATA_W-1:0] s_rsp_txbuf_rd_data,
    output wire m_rsp_td_done,

    input wire s_cnp_td_valid,
    output wire s_cnp_td_ready,
    input wire [`BSR_TD_W-1:0] s_cnp_td_data,

    input wire [63:0] cfg_fwtx_base,
    input wire [3:0] cfg_fwtx_log,
    input wire [15:0] cfg_fwtx_prod,
    output wire [15:0] fwtx_cons,
    output wire m_fw_rd_req_valid,
    input wire m_fw_rd_req_ready,
    output wire [63:0] m_fw_rd_req_addr,
    output wire [12:0] m_fw_rd_req_len,
    output wire [7:0] m_fw_rd_req_tag,
    input wire s_fw_rd_valid,
    input wire [DATA_W-1:0] s_fw_rd_data,
    input wire [7:0] s_fw_rd_tag,
    input wire s_fw_rd_last,
    input wire s_fw_rd_err,

    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    output wire [DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire m_axis_tx_tlast,
    output wire m_axis_tx_tvalid,
    input wire m_axis_tx_tready,

    output wire stat_tx_frames,
    output wire stat_tx_req,
    output wire stat_tx_rsp,
    output wire stat_tx_fw,
    output wire stat_cnp_tx
);

  localparam BEAT_LOG2 = $clog2(DATA_W / 8);
  localparam AV_W = 446;
  localparam JOB_W = 1024 + 7 + 3 * (`BSR_PKTLEN_W + 1) + `BSR_BUF_AW + 16 + 2 + BEAT_LOG2 + 5;
  localparam JOB_DEPTH = 16;
  localparam JOB_CREDIT_W = $clog2(JOB_DEPTH + 1);
  localparam PIN_DEPTH = 4;

  localparam [1:0] SRC_REQ = 2'd0;
  localparam [1:0] SRC_RSP = 2'd1;
  localparam [1:0] SRC_CNP = 2'd2;
  localparam [1:0] SRC_FW = 2'd3;
  localparam [JOB_CREDIT_W-1:0] JOB_CREDIT_FULL = JOB_DEPTH;

  reg  live_reg;
  wire live = live_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // Derive the source port where the context leaves it zero
  wire [15:0] fill_sport;

  bsr_entropy u_entropy (
      .seed(cfg_entropy_seed),
      .local_qpn(s_fill_qpn),
      .remote_qpn(s_fill_data[`BSR_CB_REMOTE_QPN]),
      .context_port(s_fill_data[`BSR_CB_UDP_SPORT]),
      .port(fill_sport)
  );

  // Address vector, written whole at every fill
  wire [AV_W-1:0] fill_av = {
    s_fill_data[`BSR_CB_REMOTE_QPN],
    s_fill_data[`BSR_CB_DIP],
    s_fill_data[`BSR_CB_SIP],
    fill_sport,
    s_fill_data[`BSR_CB_FLOWLABEL],
    s_fill_data[`BSR_CB_HOPLIMIT],
    s_fill_data[`BSR_CB_TCLASS],
    s_fill_data[112+`BSR_NETF_IPV6],
    s_fill_data[112+`BSR_NETF_VLAN],
    s_fill_data[`BSR_CB_VLAN],
    s_fill_data[`BSR_CB_SMAC],
    s_fill_data[`BSR_CB_DMAC]
  };
  wire [AV_W-1:0] av_rd_data;
  wire fill_write;
  wire fill_pending;

  // The address vector RAM has one port, so a fill takes the cycle of a
  // grant. The port writes each fill once and raises ready in the next cycle.
  bsr_slice_fill u_fill_port (
      .clk(clk),
      .rst(rst),
      .pipe_empty(live),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_write),
      .fill_pending(fill_pending),
      .fill_done()
  );

  // the address vector is never written back, so a pending fill holds nothing
  wire unused_fill_port = &{1'b0, fill_pending, 1'b0};

  // Arbitrate at packet boundaries
  wire fw_frame_valid;
  wire [`BSR_BUF_AW-1:0] fw_frame_offset;
  wire [`BSR_PKTLEN_W-1:0] fw_frame_len;
  wire fw_frame_done;
  wire [3:0] done;
  wire job_pop;
  wire [$clog2(PIN_DEPTH+1)-1:0] pin_count;
  reg [JOB_CREDIT_W-1:0] job_credit_reg;
  reg urgent_turn_reg;
  reg normal_turn_reg;
  reg grant_req;
  reg grant_rsp;
  reg grant_cnp;
  reg grant_fw;

  wire rsp_urgent = s_rsp_td_valid && (s_rsp_td_data[`BSR_PH_OPCODE] == `BSR_OP_ACK);
  wire room = live && !fill_write && (job_credit_reg != {JOB_CREDIT_W{1'b0}}) &&
      (pin_count <= PIN_DEPTH - 2);

  always @(*) begin
    grant_req = 1'b0;
    grant_rsp = 1'b0;
    grant_cnp = 1'b0;
    grant_fw  = 1'b0;
    if (room) begin
      if (s_cnp_td_valid || rsp_urgent) begin
        if (s_cnp_td_valid && (!rsp_urgent || !urgent_turn_reg)) begin
          grant_cnp = 1'b1;
        end else begin
          grant_rsp = 1'b1;
        end
      end else if (s_req_td_valid || s_rsp_td_valid) begin
        if (s_req_td_valid && (!s_rsp_td_valid || !normal_turn_reg)) begin
          grant_req = 1'b1;
        end else begin
          grant_rsp = 1'b1;
        end
      end else if (fw_frame_valid) begin
        grant_fw = 1'b1;
      end
    end
  end

  wire grant = grant_req || grant_rsp || grant_cnp || grant_fw;
  reg [`BSR_TD_W-1:0] grant_td;
  reg [1:0] grant_src;

  always @(*) begin
    grant_td  = s_req_td_data;
    grant_src = SRC_REQ;
    if (grant_rsp) begin
      grant_td  = s_rsp_td_data;
      grant_src = SRC_RSP;
    end else if (grant_cnp) begin
      grant_td  = s_cnp_td_data;
      grant_src = SRC_CNP;
    end else if (grant_fw) begin
      grant_td = {`BSR_TD_W{1'b0}};
      grant_td[`BSR_PH_PAYOFF] = {{(17 - `BSR_BUF_AW) {1'b0}}, fw_frame_offset};
      grant_td[`BSR_PH_PAYLEN] = fw_frame_len;
      grant_src = SRC_FW;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      job_credit_reg  <= JOB_CREDIT_FULL;
      urgent_turn_reg <= 1'b0;
      normal_turn_reg <= 1'b0;
    end else begin
      if (grant && !job_pop) begin
        job_credit_reg <= job_credit_reg - 1'b1;
      end else if (job_pop && !grant) begin
        job_credit_reg <= job_credit_reg + 1'b1;
      end
      if (grant_cnp) begin
        urgent_turn_reg <= 1'b1;
      end else if (grant_rsp && rsp_urgent) begin
        urgent_turn_reg <= 1'b0;
      end
      if (grant_req) begin
        normal_turn_reg <= 1'b1;
      end else if (grant_rsp && !rsp_urgent) begin
        normal_turn_reg <= 1'b0;
      end
    end
  end

  assign s_req_td_ready = grant_req;
  assign s_rsp_td_ready = grant_rsp;
  assign s_cnp_td_ready = grant_cnp;

  bsr_ram_sp #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(AV_W)
  ) u_av (
      .clk(clk),
      .rst(rst),
      .en(fill_write || grant),
      .wr_en(fill_write),
      .addr(fill_write ? s_fill_slot : grant_td[`BSR_TD_SLOT]),
      .wr_data(fill_av),
      .rd_data(av_rd_data)
  );

  // Granted descriptor meets its address vector
  reg h1_valid_reg;
  reg [`BSR_PH_W-1:0] h1_ph_reg;
  reg [1:0] h1_src_reg;
  reg h1_pin_reg;
  reg [`BSR_SLOT_W-1:0] h1_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      h1_valid_reg <= 1'b0;
    end else begin
      h1_valid_reg <= grant;
    end
    h1_ph_reg   <= grant_td[`BSR_PH_W-1:0];
    h1_src_reg  <= grant_src;
    h1_pin_reg  <= grant_td[`BSR_TD_PIN_REL] && (grant_src != SRC_FW);
    h1_slot_reg <= grant_td[`BSR_TD_SLOT];
  end

  // Return pins once the address vector is read
  wire pin_push = h1_valid_reg && h1_pin_reg;
  wire pin_push_ready;

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(PIN_DEPTH)
  ) u_pin (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(pin_push_ready),
      .s_data(h1_slot_reg),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  // Build headers
  wire hdr_valid;
  wire [JOB_W-1:0] hdr_job;

  bsr_tx_encap_hdr #(
      .DATA_W(DATA_W),
      .AV_W  (AV_W),
      .JOB_W (JOB_W)
  ) u_hdr (
      .clk(clk),
      .rst(rst),
      .s_valid(h1_valid_reg),
      .s_ph(h1_ph_reg),
      .s_src(h1_src_reg),
      .s_av(av_rd_data),
      .m_valid(hdr_valid),
      .m_job(hdr_job)
  );

  // Queue jobs for the beat sequencer
  wire job_push_ready;
  wire job_valid;
  wire [JOB_W-1:0] job;

  bsr_fifo_ram #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .clk(clk),
      .rst(rst),
      .s_valid(hdr_valid),
      .s_ready(job_push_ready),
      .s_data(hdr_job),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data(job),
      .count()
  );

  // Emit beats
  wire fw_stage_rd_valid;
  wire [`BSR_BUF_AW-BEAT_LOG2-1:0] fw_stage_rd_addr;
  wire [DATA_W-1:0] fw_stage_rd_data;
  wire sent_valid;
  wire [1:0] sent_src;

  bsr_tx_encap_beat #(
      .DATA_W(DATA_W),
      .JOB_W (JOB_W)
  ) u_beat (
      .clk(clk),
      .rst(rst),
      .s_job_valid(job_valid),
      .s_job_ready(job_pop),
      .s_job(job),
      .m_req_rd_valid(m_req_txbuf_rd_valid),
      .m_req_rd_addr(m_req_txbuf_rd_addr),
      .s_req_rd_data(s_req_txbuf_rd_data),
      .m_rsp_rd_valid(m_rsp_txbuf_rd_valid),
      .m_rsp_rd_addr(m_rsp_txbuf_rd_addr),
      .s_rsp_rd_data(s_rsp_txbuf_rd_data),
      .m_fw_rd_valid(fw_stage_rd_valid),
      .m_fw_rd_addr(fw_stage_rd_addr),
      .s_fw_rd_data(fw_stage_rd_data),
      .m_done(done),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_sent_valid(sent_valid),
      .m_sent_src(sent_src)
  );

  assign m_req_td_done = done[SRC_REQ];
  assign m_rsp_td_done = done[SRC_RSP];
  assign fw_frame_done = done[SRC_FW];

  // Register the firmware read beats. The entry decode and the staging
  // buffer's write port then start at a register, so hold padding for the
  // buffer's write port no longer lengthens the decode from the input ports.
  reg fw_rd_valid_reg;
  reg [DATA_W-1:0] fw_rd_data_reg;
  reg [7:0] fw_rd_tag_reg;
  reg fw_rd_last_reg;
  reg fw_rd_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      fw_rd_valid_reg <= 1'b0;
    end else begin
      fw_rd_valid_reg <= s_fw_rd_valid;
    end
    fw_rd_data_reg <= s_fw_rd_data;
    fw_rd_tag_reg  <= s_fw_rd_tag;
    fw_rd_last_reg <= s_fw_rd_last;
    fw_rd_err_reg  <= s_fw_rd_err;
  end

  // Firmware transmit ring
  bsr_tx_encap_fw #(
      .DATA_W(DATA_W)
  ) u_fw (
      .clk(clk),
      .rst(rst),
      .cfg_fwtx_base(cfg_fwtx_base),
      .cfg_fwtx_log(cfg_fwtx_log),
      .cfg_fwtx_prod(cfg_fwtx_prod),
      .fwtx_cons(fwtx_cons),
      .m_rd_req_valid(m_fw_rd_req_valid),
      .m_rd_req_ready(m_fw_rd_req_ready),
      .m_rd_req_addr(m_fw_rd_req_addr),
      .m_rd_req_len(m_fw_rd_req_len),
      .m_rd_req_tag(m_fw_rd_req_tag),
      .s_rd_valid(fw_rd_valid_reg),
      .s_rd_data(fw_rd_data_reg),
      .s_rd_tag(fw_rd_tag_reg),
      .s_rd_last(fw_rd_last_reg),
      .s_rd_err(fw_rd_err_reg),
      .m_frame_valid(fw_frame_valid),
      .m_frame_ready(grant_fw),
      .m_frame_offset(fw_frame_offset),
      .m_frame_len(fw_frame_len),
      .s_frame_done(fw_frame_done),
      .s_stage_rd_valid(fw_stage_rd_valid),
      .s_stage_rd_addr(fw_stage_rd_addr),
      .m_stage_rd_data(fw_stage_rd_data)
  );

  // Count frames as they leave
  assign stat_tx_frames = sent_valid;
  assign stat_tx_req = sent_valid && sent_src == SRC_REQ;
  assign stat_tx_rsp = sent_valid && sent_src == SRC_RSP;
  assign stat_cnp_tx = sent_valid && sent_src == SRC_CNP;
  assign stat_tx_fw = sent_valid && sent_src == SRC_FW;

endmodule
