// Requester completion order proof harness

`include "bsr_defs.vh"

module bsr_req_comp_formal #(
    parameter NUM_SLOTS = 2,
    parameter NUM_REC = 4
) (
    input wire clk,
    input wire rst,

    input wire s_fill_valid,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,
    input wire s_ap_valid,
    input wire [`BSR_AP_W-1:0] s_ap_data,
    input wire s_txerr_valid,
    input wire [`BSR_SLOT_W-1:0] s_txerr_slot,
    input wire [`BSR_QPN_W-1:0] s_txerr_qpn,
    input wire [`BSR_PSN_W-1:0] s_txerr_psn,
    input wire s_comp_valid,
    input wire [`BSR_CI_W-1:0] s_comp_data,

    input wire m_pin_ready,
    input wire m_rel_ready,
    input wire m_cr_ready,
    input wire m_local_ready,
    input wire m_local_commit,
    input wire m_tmr_ready,
    input wire m_flush_ready,
    input wire m_qperr_ready,
    input wire m_mchk_ready,
    input wire s_mres_valid,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RC_PAGE_LEFT_W-1:0] s_mres_page_left,
    input wire m_wr_req_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq
);

  localparam REC_AW = $clog2(NUM_REC);
  localparam SLOT_AW = $clog2(NUM_SLOTS);
  localparam COUNT_W = REC_AW + 1;
  localparam IDX_W = `BSR_IDX_W;

  wire s_fill_ready;
  wire s_wb_ready;
  wire [`BSR_RC_COMP_W-1:0] s_wb_data;
  wire s_ap_ready;
  wire s_txerr_ready;
  wire s_comp_ready;

  bsr_req_comp #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REC(NUM_REC)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .s_fill_data(s_fill_data),
      .s_wb_valid(1'b0),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot({`BSR_SLOT_W{1'b0}}),
      .s_wb_data(s_wb_data),
      .s_ap_valid(s_ap_valid),
      .s_ap_ready(s_ap_ready),
      .s_ap_data(s_ap_data),
      .s_txerr_valid(s_txerr_valid),
      .s_txerr_ready(s_txerr_ready),
      .s_txerr_slot(s_txerr_slot),
      .s_txerr_qpn(s_txerr_qpn),
      .s_txerr_psn(s_txerr_psn),
      .s_comp_valid(s_comp_valid),
      .s_comp_ready(s_comp_ready),
      .s_comp_data(s_comp_data),
      .m_pin_valid(),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(),
      .m_rel_valid(),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(),
      .m_cr_valid(),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(),
      .m_local_valid(),
      .m_local_ready(m_local_ready),
      .m_local_data(),
      .m_local_commit(m_local_commit),
      .m_rec_free_valid(),
      .m_tmr_valid(),
      .m_tmr_ready(m_tmr_ready),
      .m_tmr_kind(),
      .m_tmr_qpn(),
      .m_tmr_code(),
      .m_tmr_gen(),
      .m_flush_valid(),
      .m_flush_ready(m_flush_ready),
      .m_flush_qpn(),
      .m_flush_sq_idx(),
      .m_qperr_valid(),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(),
      .m_mchk_valid(),
      .m_mchk_ready(m_mchk_ready),
      .m_mchk_key(),
      .m_mchk_pd(),
      .m_mchk_access(),
      .m_mchk_va(),
      .m_mchk_len(),
      .m_mchk_qpn(),
      .s_mres_valid(s_mres_valid),
      .s_mres_ready(),
      .s_mres_status(s_mres_status),
      .s_mres_iova(s_mres_iova),
      .s_mres_page_left(s_mres_page_left),
      .m_wr_req_valid(),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(),
      .m_wr_req_len(),
      .m_wr_req_src(),
      .m_wr_req_data(),
      .m_wr_req_ring(),
      .m_wr_req_handle(),
      .m_wr_req_release(),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_ready(),
      .s_wr_err_seq(s_wr_err_seq),
      .stat_nak_rx(),
      .stat_rnr_rx(),
      .stat_retransmit(),
      .stat_timeout()
  );

  // start in reset, then run without one
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) assume (rst == first_reg);

  // The QPN of a slot is its slot number. Every input names a slot that is
  // already filled, with that QPN.
  reg [NUM_SLOTS-1:0] filled_reg;
  wire [`BSR_SLOT_W-1:0] ap_slot = s_ap_data[`BSR_AP_SLOT];
  wire [`BSR_SLOT_W-1:0] comp_slot = s_comp_data[`BSR_CI_SLOT];

  always @(*) begin
    if (s_ap_valid) begin
      assume (ap_slot < NUM_SLOTS && filled_reg[ap_slot[SLOT_AW-1:0]]);
      assume (s_ap_data[`BSR_AP_QPN] == ap_slot);
    end
    if (s_comp_valid) begin
      assume (comp_slot < NUM_SLOTS && filled_reg[comp_slot[SLOT_AW-1:0]]);
      assume (s_comp_data[`BSR_CI_QPN] == comp_slot);
    end
    if (s_txerr_valid) begin
      assume (s_txerr_slot < NUM_SLOTS && filled_reg[s_txerr_slot[SLOT_AW-1:0]]);
      assume (s_txerr_qpn == s_txerr_slot);
    end
  end

  // Fill each slot once, with the slice of a new QP: a start PSN and
  // nothing else. The request is held until it is taken.
  reg fill_hold_reg;
  reg [`BSR_SLOT_W-1:0] fill_slot_reg;
  reg [`BSR_CTX_W-1:0] fill_data_reg;

  always @(*) begin
    if (s_fill_valid) begin
      assume (s_fill_slot < NUM_SLOTS && !filled_reg[s_fill_slot[SLOT_AW-1:0]]);
      assume (s_fill_data[`BSR_CB_COMP_SLICE] >> `BSR_PSN_W == 0);
    end
    if (fill_hold_reg) begin
      assume (s_fill_valid && s_fill_slot == fill_slot_reg && s_fill_data == fill_data_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      filled_reg <= {NUM_SLOTS{1'b0}};
      fill_hold_reg <= 1'b0;
    end else begin
      fill_hold_reg <= s_fill_valid && !s_fill_ready;
      if (s_fill_valid && s_fill_ready) begin
        filled_reg[s_fill_slot[SLOT_AW-1:0]] <= 1'b1;
      end
    end
    fill_slot_reg <= s_fill_slot;
    fill_data_reg <= s_fill_data;
  end

  // appends and frees at the record pool
  wire append = dut.take_ap;
  wire [SLOT_AW-1:0] append_slot = ap_slot[SLOT_AW-1:0];
  wire [REC_AW-1:0] append_rec = dut.alloc_rec;
  wire [IDX_W-1:0] append_idx = s_ap_data[`BSR_AP_SQ_IDX];
  wire free = dut.s3_go && dut.free_en;
  wire [SLOT_AW-1:0] free_slot = dut.s3_slot_reg[SLOT_AW-1:0];
  wire [REC_AW-1:0] free_rec = dut.s3_free_rec_reg;
  wire complete = dut.s3_go && dut.cqe_valid;
  wire [IDX_W-1:0] complete_idx = dut.s3_rec_word[`BSR_AP_SQ_IDX];

  // Keep each QP's records in posting order, and each record's SQ index.
  reg [REC_AW-1:0] order_reg[0:NUM_SLOTS-1][0:NUM_REC-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_SLOTS-1];
  reg [NUM_REC-1:0] owned_reg;
  reg [IDX_W-1:0] index_reg[0:NUM_REC-1];
  integer s;
  integer r;

  always @(posedge clk) begin
    if (rst) begin
      owned_reg <= {NUM_REC{1'b0}};
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        count_reg[s] <= {COUNT_W{1'b0}};
      end
    end else begin
      // drop the freed record from the front
      if (free) begin
        owned_reg[free_rec] <= 1'b0;
        for (r = 0; r < NUM_REC - 1; r = r + 1) begin
          order_reg[free_slot][r] <= order_reg[free_slot][r+1];
        end
      end

      // add the appended record at the back
      if (append) begin
        owned_reg[append_rec] <= 1'b1;
        index_reg[append_rec] <= append_idx;
        if (free && free_slot == append_slot) begin
          order_reg[append_slot][count_reg[append_slot]-1] <= append_rec;
        end else begin
          order_reg[append_slot][count_reg[append_slot]] <= append_rec;
        end
      end

      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        count_reg[s] <= count_reg[s] + (append && append_slot == s) - (free && free_slot == s);
      end
    end
  end

  // checks
  always @(posedge clk) begin
    if (!rst) begin
      // a new record is owned by no WQE
      if (append) begin
        assert (!owned_reg[append_rec]);
      end

      // a record is freed once, and only as the oldest of its QP
      if (free) begin
        assert (count_reg[free_slot] != 0);
        assert (order_reg[free_slot][0] == free_rec);
        assert (owned_reg[free_rec]);
      end

      // a completion belongs to the record freed with it
      if (complete) begin
        assert (free);
        assert (complete_idx == index_reg[free_rec]);
      end
    end
  end

  // reachable events, for the cover run
  reg [2:0] frees_reg;
  always @(posedge clk) begin
    if (rst) begin
      frees_reg <= 3'd0;
    end else if (free && frees_reg != 3'd7) begin
      frees_reg <= frees_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      cover (complete);
      cover (complete && dut.s3_status_reg != `BSR_ST_SUCCESS);
      cover (dut.s3_go && dut.s3_rewind_post_reg);
      cover (free && frees_reg == 3'd2);
    end
  end

endmodule
