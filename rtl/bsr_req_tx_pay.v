// Requester transmit payload reads and descriptor queue

`include "bsr_defs.vh"

module bsr_req_tx_pay #(
    parameter PKT_W = 566,
    parameter AP_SEQ_W = 10,
    parameter PF_W = 245
) (
    input wire clk,
    input wire rst,

    input  wire             s_pkt_valid,
    output wire             s_pkt_ready,
    input  wire [PKT_W-1:0] s_pkt_data,

    input  wire            s_prefetch_valid,
    output wire            s_prefetch_ready,
    input  wire [PF_W-1:0] s_prefetch_data,

    output wire                           m_mchk_valid,
    input  wire                           m_mchk_ready,
    output wire [         `BSR_KEY_W-1:0] m_mchk_key,
    output wire [          `BSR_PD_W-1:0] m_mchk_pd,
    output wire [         `BSR_ACC_W-1:0] m_mchk_access,
    output wire [        `BSR_ADDR_W-1:0] m_mchk_va,
    output wire [         `BSR_LEN_W-1:0] m_mchk_len,
    output wire [         `BSR_QPN_W-1:0] m_mchk_qpn,
    output wire [`BSR_TXS_MCHK_TAG_W-1:0] m_mchk_tag,

    input  wire                           s_mres_valid,
    output wire                           s_mres_ready,
    input  wire [        `BSR_MCHK_W-1:0] s_mres_status,
    input  wire [        `BSR_ADDR_W-1:0] s_mres_iova,
    input  wire [    `BSR_TXS_PAGE_W-1:0] s_mres_page_left,
    input  wire [         `BSR_QPN_W-1:0] s_mres_qpn,
    input  wire [`BSR_TXS_MCHK_TAG_W-1:0] s_mres_tag,

    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,

    input wire                      s_rd_valid,
    input wire [   `BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire                      s_rd_last,
    input wire                      s_rd_err,

    input wire                      gen_wr_en,
    input wire [   `BSR_SLOT_W-1:0] gen_wr_slot,
    input wire [`BSR_TXS_GEN_W-1:0] gen_wr_data,
    input wire                      gen_wr_stop,

    input wire ap_accepted,

    output wire                 m_td_valid,
    input  wire                 m_td_ready,
    output wire [`BSR_TD_W-1:0] m_td_data,
    input  wire                 s_td_done,

    output wire                   m_txerr_valid,
    input  wire                   m_txerr_ready,
    output wire [`BSR_SLOT_W-1:0] m_txerr_slot,
    output wire [ `BSR_QPN_W-1:0] m_txerr_qpn,
    output wire [ `BSR_PSN_W-1:0] m_txerr_psn,

    // slot of a failed payload, to stop the QP
    output reg                    m_fail_valid,
    input  wire                   m_fail_ready,
    output reg  [`BSR_SLOT_W-1:0] m_fail_slot,

    input  wire                                  s_txbuf_rd_valid,
    input  wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [               `BSR_DATA_W-1:0] s_txbuf_rd_data,

    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    output wire stat_tx_req
);

  // packet record fields
  localparam PK_MARKER = 0;
  localparam PK_ERR = 1;
  localparam PK_PIN_REL = 2;
  localparam PK_SLOT = 3;
  localparam PK_GEN = 13;
  localparam PK_AP_SEQ = 21;
  localparam PK_LADDR = 31;
  localparam PK_LKEY = 95;
  localparam PK_PD = 127;
  localparam PK_PH = 151;
  localparam PK_RESEND = 562;
  localparam PK_PF = 563;


  // descriptor RAM word
  localparam DE_SLOT = `BSR_PH_W;
  localparam DE_PIN_REL = DE_SLOT + `BSR_SLOT_W;
  localparam DE_GEN = DE_PIN_REL + 1;
  localparam DE_AP_SEQ = DE_GEN + 8;
  localparam DE_MARKER = DE_AP_SEQ + AP_SEQ_W;
  localparam DESC_W = DE_MARKER + 1;

  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam RING_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam [RING_W:0] RING_BEATS = 1 << RING_W;
  localparam [6:0] PAGE_BEATS = 7'd1 << (12 - BEAT_LOG2);
  localparam BEATS_W = 7;
  localparam TAG_W = `BSR_PTAG_W;
  localparam NUM_TAGS = `BSR_NUM_PTAG;
  localparam XTAG_W = `BSR_DMA_TAG_W;
  localparam RESEND_W = 4;
  localparam NUM_RESEND = 1 << RESEND_W;
  localparam DQ_W = 8;
  localparam DQ_DEPTH = 1 << DQ_W;
  localparam OUT_DEPTH = 4;
  localparam PINQ_DEPTH = 8;
  localparam DONE_DEPTH = 16;
  localparam CNT_W = 10;
  localparam OWED_W = 5;
  localparam MCHK_W = `BSR_KEY_W + `BSR_PD_W + `BSR_ADDR_W + 13 + `BSR_QPN_W + TAG_W;
  localparam RDQ_W = `BSR_ADDR_W + 13 + XTAG_W;
  localparam OUT_W = `BSR_TD_W + 2 + BEATS_W;

  integer i;

  // resend prefetch
  wire pf_valid;
  wire pf_ready;
  wire [PKT_W-1:0] pf_record;
  wire cand_valid;
  wire patch_go;
  wire [DQ_W-1:0] patch_desc;
  wire [16:0] patch_payoff;
  wire issue_valid;
  wire plain_valid;
  wire [`BSR_TXS_PF_INDEX_W-1:0] issue_index;
  wire [`BSR_TXS_PF_INDEX_W-1:0] pf_index;
  wire [DQ_W-1:0] dq_wr;
  wire [16:0] issue_payoff;
  wire [DQ_W-1:0] dq_rd;
  wire head_pending;
  wire head_kill;
  wire head_drop;
  wire [PKT_W-1:0] pkt;
  wire [`BSR_ADDR_W-1:0] va;
  wire [12:0] pay_len;

  bsr_req_tx_prefetch #(
      .PKT_W(PKT_W),
      .PF_W (PF_W),
      .DQ_W (DQ_W)
  ) u_prefetch (
      .clk(clk),
      .rst(rst),
      .s_prefetch_valid(s_prefetch_valid),
      .s_prefetch_ready(s_prefetch_ready),
      .s_prefetch_data(s_prefetch_data),
      .gen_wr_en(gen_wr_en),
      .gen_wr_slot(gen_wr_slot),
      .m_pkt_valid(pf_valid),
      .m_pkt_ready(pf_ready),
      .m_pkt_data(pf_record),
      .m_pkt_index(pf_index),
      .cand_valid(cand_valid),
      .cand_slot(pkt[PK_SLOT+:`BSR_SLOT_W]),
      .cand_gen(pkt[PK_GEN+:8]),
      .cand_va(va),
      .cand_len(pay_len),
      .cand_lkey(pkt[PK_LKEY+:`BSR_KEY_W]),
      .cand_pd(pkt[PK_PD+:`BSR_PD_W]),
      .cand_err(pkt[PK_ERR]),
      .patch_go(patch_go),
      .patch_desc(patch_desc),
      .patch_payoff(patch_payoff),
      .issue_valid(issue_valid),
      .issue_index(issue_index),
      .issue_desc(dq_wr),
      .issue_payoff(issue_payoff),
      .plain_valid(plain_valid),
      .head_desc(dq_rd),
      .head_pending(head_pending),
      .head_kill(head_kill),
      .head_drop(head_drop)
  );

  // Prefetches go ahead of the segmenter's packets. Keep the choice while the
  // split stage refuses it, so the offered record stays stable.
  wire split_ready;
  reg in_hold_reg;
  reg in_hold_pf_reg;
  wire in_pf = in_hold_reg ? in_hold_pf_reg : pf_valid;
  wire in_valid = pf_valid || s_pkt_valid;
  wire [PKT_W-1:0] in_pkt = in_pf ? pf_record : s_pkt_data;
  wire [`BSR_TXS_PF_INDEX_W-1:0] in_index = in_pf ? pf_index : {`BSR_TXS_PF_INDEX_W{1'b0}};

  assign pf_ready = split_ready && in_pf;
  assign s_pkt_ready = split_ready && !in_pf;

  always @(posedge clk) begin
    if (rst) begin
      in_hold_reg <= 1'b0;
    end else begin
      in_hold_reg <= in_valid && !split_ready;
      in_hold_pf_reg <= in_pf;
    end
  end

  // split each packet into pieces at the 4 KB boundary
  wire [`BSR_PH_W-1:0] in_header = in_pkt[PK_PH+:`BSR_PH_W];
  wire [12:0] in_len = in_header[`BSR_PH_PAYLEN];
  wire [`BSR_ADDR_W-1:0] in_va = in_pkt[PK_LADDR+:`BSR_ADDR_W];
  wire in_has_pay = !in_pkt[PK_MARKER] && in_len != 13'd0;
  wire [12:0] in_to_page = 13'd4096 - {1'b0, in_va[11:0]};
  wire in_two = in_has_pay && in_len > in_to_page;
  wire [13:0] in_span = {{(14 - BEAT_LOG2) {1'b0}}, in_va[BEAT_LOG2-1:0]} + {1'b0, in_len} +
      ((14'd1 << BEAT_LOG2) - 14'd1);
  wire [BEATS_W-1:0] in_beats = in_has_pay ? in_span[BEAT_LOG2+:BEATS_W] : {BEATS_W{1'b0}};
  wire [BEATS_W-1:0] in_first_beats = PAGE_BEATS -
      {{(BEATS_W - 12 + BEAT_LOG2) {1'b0}}, in_va[11:BEAT_LOG2]};

  wire i0_valid;
  wire i0_ready;
  wire [`BSR_TXS_PF_INDEX_W+PKT_W+1+1+2*BEATS_W+13-1:0] i0_data;

  bsr_skid #(
      .WIDTH(`BSR_TXS_PF_INDEX_W + PKT_W + 1 + 1 + 2 * BEATS_W + 13)
  ) u_split (
      .clk(clk),
      .rst(rst),
      .s_valid(in_valid),
      .s_ready(split_ready),
      .s_data({in_index, in_has_pay, in_two, in_beats, in_first_beats, in_to_page, in_pkt}),
      .m_valid(i0_valid),
      .m_ready(i0_ready),
      .m_data(i0_data)
  );

  assign pkt = i0_data[PKT_W-1:0];
  wire [12:0] to_page = i0_data[PKT_W+:13];
  wire [BEATS_W-1:0] first_beats = i0_data[PKT_W+13+:BEATS_W];
  wire [BEATS_W-1:0] beats = i0_data[PKT_W+13+BEATS_W+:BEATS_W];
  wire two = i0_data[PKT_W+13+2*BEATS_W];
  wire has_pay = i0_data[PKT_W+13+2*BEATS_W+1];
  assign issue_index = i0_data[PKT_W+13+2*BEATS_W+2+:`BSR_TXS_PF_INDEX_W];
  wire [`BSR_PH_W-1:0] header = pkt[PK_PH+:`BSR_PH_W];
  assign pay_len = header[`BSR_PH_PAYLEN];
  assign va = pkt[PK_LADDR+:`BSR_ADDR_W];
  wire [12:0] first_len = two ? to_page : pay_len;
  wire [`BSR_WIRE_QPN_W-1:0] header_qpn = header[`BSR_PH_QPN];

  // issue state
  reg second_reg;
  reg [DQ_W-1:0] second_desc_reg;
  reg [RING_W-1:0] second_beat_reg;
  reg [12:0] second_len_reg;
  reg [`BSR_ADDR_W-1:0] second_va_reg;
  reg [DQ_W-1:0] dq_wr_reg;
  reg [DQ_W-1:0] dq_rd_reg;
  reg [DQ_W:0] dq_count_reg;
  reg [RING_W-1:0] ring_wr_reg;
  reg [RING_W:0] ring_free_reg;

  // Tags 128 to 143 are kept for the reads of resent packets, so that a
  // resend never waits for the stale reads of its QP. They share key check
  // IDs 0 to 15 with the normal tags of those numbers, and a tag is granted
  // only while no check of its ID is in flight.
  reg [NUM_TAGS-1:0] tag_free_reg;
  reg [NUM_RESEND-1:0] resend_free_reg;
  reg [NUM_RESEND-1:0] low_check_reg;
  reg [NUM_RESEND-1:0] resend_check_reg;
  reg [DQ_W-1:0] tag_desc_reg[0:NUM_TAGS-1];
  reg [RING_W-1:0] tag_beat_reg[0:NUM_TAGS-1];
  reg [12:0] tag_len_reg[0:NUM_TAGS-1];
  reg [DQ_W-1:0] resend_desc_reg[0:NUM_RESEND-1];
  reg [RING_W-1:0] resend_beat_reg[0:NUM_RESEND-1];
  reg [12:0] resend_len_reg[0:NUM_RESEND-1];

  wire [NUM_TAGS-1:0] normal_usable = tag_free_reg &
      ~{{(NUM_TAGS - NUM_RESEND) {1'b0}}, resend_check_reg};
  wire [NUM_RESEND-1:0] resend_usable = resend_free_reg & ~low_check_reg;

  reg normal_avail;
  reg [TAG_W-1:0] normal_pick;
  reg resend_avail;
  reg [RESEND_W-1:0] resend_pick;
  always @(*) begin
    normal_avail = 1'b0;
    normal_pick  = {TAG_W{1'b0}};
    for (i = NUM_TAGS - 1; i >= 0; i = i - 1) begin
      if (normal_usable[i]) begin
        normal_avail = 1'b1;
        normal_pick  = i[TAG_W-1:0];
      end
    end
    resend_avail = 1'b0;
    resend_pick  = {RESEND_W{1'b0}};
    for (i = NUM_RESEND - 1; i >= 0; i = i - 1) begin
      if (resend_usable[i]) begin
        resend_avail = 1'b1;
        resend_pick  = i[RESEND_W-1:0];
      end
    end
  end

  // prefetches and resend candidates take a kept tag first
  wire resend_piece = pkt[PK_PF] || pkt[PK_RESEND];
  wire use_resend = resend_piece && resend_avail;
  wire tag_avail = use_resend || normal_avail;
  wire [TAG_W-1:0] check_id = use_resend ? {{(TAG_W - RESEND_W) {1'b0}}, resend_pick} : normal_pick;

  // a resend candidate fills the descriptor its prefetch holds
  wire i0_pf = pkt[PK_PF];
  assign cand_valid = i0_valid && !second_reg && pkt[PK_RESEND];

  wire mchk_in_ready;
  wire dq_room = dq_count_reg != DQ_DEPTH[DQ_W:0];
  wire ring_room = ring_free_reg >= {{(RING_W + 1 - BEATS_W) {1'b0}}, beats};
  wire first_go = i0_valid && !second_reg && !patch_go && dq_room && ring_room &&
      (!has_pay || (tag_avail && mchk_in_ready));

  assign issue_valid = first_go && i0_pf;
  assign plain_valid = first_go && !i0_pf;
  assign dq_wr = dq_wr_reg;
  assign dq_rd = dq_rd_reg;
  wire second_go = i0_valid && second_reg && tag_avail && mchk_in_ready;
  wire tag_take = (first_go && has_pay) || second_go;

  assign i0_ready = patch_go || (first_go && !two) || second_go;

  // piece check requests
  wire [MCHK_W-1:0] mchk_in = second_reg ?
      {pkt[PK_LKEY+:32], pkt[PK_PD+:`BSR_PD_W], second_va_reg, second_len_reg,
       header_qpn[`BSR_QPN_W-1:0], check_id} :
      {pkt[PK_LKEY+:32], pkt[PK_PD+:`BSR_PD_W], va, first_len, header_qpn[`BSR_QPN_W-1:0], check_id};
  wire [MCHK_W-1:0] mchk_out;
  wire [1:0] mchk_count;

  bsr_fifo #(
      .WIDTH(MCHK_W),
      .DEPTH(2)
  ) u_mchk_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(tag_take),
      .s_ready(mchk_in_ready),
      .s_data(mchk_in),
      .m_valid(m_mchk_valid),
      .m_ready(m_mchk_ready),
      .m_data(mchk_out),
      .count(mchk_count)
  );

  wire [12:0] mchk_len13;
  wire [TAG_W-1:0] mchk_tag7;
  assign {m_mchk_key, m_mchk_pd, m_mchk_va, mchk_len13, m_mchk_qpn, mchk_tag7} = mchk_out;
  assign m_mchk_len = {19'd0, mchk_len13};
  assign m_mchk_tag = {1'b0, mchk_tag7};
  assign m_mchk_access = {`BSR_ACC_W{1'b0}};

  // check results become reads, or errors on the descriptor
  wire [TAG_W-1:0] res_id = s_mres_tag[TAG_W-1:0];
  wire res_low = res_id[TAG_W-1:RESEND_W] == {(TAG_W - RESEND_W) {1'b0}};
  wire res_resend = res_low && resend_check_reg[res_id[RESEND_W-1:0]];
  wire [XTAG_W-1:0] res_tag = {res_resend, res_id};
  wire [RESEND_W-1:0] res_kept = res_id[RESEND_W-1:0];
  wire [12:0] res_len = res_resend ? resend_len_reg[res_kept] : tag_len_reg[res_id];
  wire [12:0] res_end = {1'b0, s_mres_iova[11:0]} + res_len;
  wire res_ok = s_mres_status == `BSR_MCHK_OK && {9'd0, res_len} <= s_mres_page_left &&
      res_end <= 13'd4096;
  wire rdq_in_ready;
  wire [RDQ_W-1:0] rdq_out;
  wire [2:0] rdq_count;
  wire res_take = s_mres_valid && rdq_in_ready;
  wire res_fail = res_take && !res_ok;

  assign s_mres_ready = rdq_in_ready;

  bsr_fifo #(
      .WIDTH(RDQ_W),
      .DEPTH(4)
  ) u_rdq_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(res_take && res_ok),
      .s_ready(rdq_in_ready),
      .s_data({s_mres_iova, res_len, res_tag}),
      .m_valid(m_rd_req_valid),
      .m_ready(m_rd_req_ready),
      .m_data(rdq_out),
      .count(rdq_count)
  );

  assign {m_rd_req_addr, m_rd_req_len, m_rd_req_tag} = rdq_out;

  // read data into the ring
  wire [XTAG_W-1:0] data_tag = s_rd_tag;
  wire data_resend = data_tag[XTAG_W-1];
  wire [RESEND_W-1:0] data_kept = data_tag[RESEND_W-1:0];
  wire [RING_W-1:0] data_beat = data_resend ? resend_beat_reg[data_kept] :
      tag_beat_reg[data_tag[TAG_W-1:0]];
  wire data_done = s_rd_valid && s_rd_last;

  wire [`BSR_DATA_W-1:0] ring_rd_data;

  bsr_ram_1r1w #(
      .DEPTH(1 << RING_W),
      .WIDTH(`BSR_DATA_W)
  ) u_ring (
      .clk(clk),
      .rst(rst),
      .wr_en(s_rd_valid),
      .wr_addr(data_beat),
      .wr_data(s_rd_data),
      .rd_en(s_txbuf_rd_valid),
      .rd_addr(s_txbuf_rd_addr),
      .rd_data(ring_rd_data)
  );

  reg [`BSR_DATA_W-1:0] txbuf_data_reg;
  always @(posedge clk) begin
    txbuf_data_reg <= ring_rd_data;
  end
  assign s_txbuf_rd_data = txbuf_data_reg;

  // descriptor status, one entry per queue place
  reg [1:0] pieces_reg[0:DQ_DEPTH-1];
  reg err_reg[0:DQ_DEPTH-1];
  reg [BEATS_W-1:0] beats_reg[0:DQ_DEPTH-1];
  wire [DQ_W-1:0] fail_desc = res_resend ? resend_desc_reg[res_kept] : tag_desc_reg[res_id];
  wire [DQ_W-1:0] done_desc = data_resend ? resend_desc_reg[data_kept] :
      tag_desc_reg[data_tag[TAG_W-1:0]];

  // descriptor RAM
  wire [`BSR_BUF_AW:0] payoff = {1'b0, ring_wr_reg, va[BEAT_LOG2-1:0]};

  assign issue_payoff = payoff[16:0];
  reg [DESC_W-1:0] desc_in;
  always @(*) begin
    desc_in = {DESC_W{1'b0}};
    desc_in[`BSR_PH_W-1:0] = header;
    desc_in[`BSR_PH_PAYOFF] = patch_go ? patch_payoff : payoff[16:0];
    desc_in[DE_SLOT+:`BSR_SLOT_W] = pkt[PK_SLOT+:`BSR_SLOT_W];
    desc_in[DE_PIN_REL] = pkt[PK_PIN_REL] || patch_go;
    desc_in[DE_GEN+:8] = pkt[PK_GEN+:8];
    desc_in[DE_AP_SEQ+:AP_SEQ_W] = pkt[PK_AP_SEQ+:AP_SEQ_W];
    desc_in[DE_MARKER] = pkt[PK_MARKER];
  end

  // head of the queue
  wire [2:0] out_count;
  wire [3:0] pinq_count;
  reg h1_valid_reg;
  reg h2_valid_reg;
  reg h1_err_reg;
  reg h2_err_reg;
  reg h1_kill_reg;
  reg h2_kill_reg;
  reg [BEATS_W-1:0] h1_beats_reg;
  reg [BEATS_W-1:0] h2_beats_reg;
  reg [DESC_W-1:0] h2_desc_reg;
  wire [DESC_W-1:0] desc_rd_data;
  wire [7:0] gen_rd_data;

  wire [2:0] head_inflight = {2'd0, h1_valid_reg} + {2'd0, h2_valid_reg};
  wire [3:0] head_pins = pinq_count + {1'b0, head_inflight} + {1'b0, out_count};
  wire head_room = (out_count + head_inflight < OUT_DEPTH) && (head_pins < PINQ_DEPTH);
  wire head_any = dq_count_reg != {(DQ_W + 1) {1'b0}};
  reg fail_hold_reg;
  wire head_go = head_any && pieces_reg[dq_rd_reg] == 2'd0 && !head_pending && head_room &&
      !fail_hold_reg;

  bsr_ram_1r1w #(
      .DEPTH(DQ_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(first_go || patch_go),
      .wr_addr(patch_go ? patch_desc : dq_wr_reg),
      .wr_data(desc_in),
      .rd_en(head_go),
      .rd_addr(dq_rd_reg),
      .rd_data(desc_rd_data)
  );

  bsr_ram_1r1w #(
      .DEPTH(`BSR_NUM_SLOTS),
      .WIDTH(8)
  ) u_gen_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(gen_wr_en),
      .wr_addr(gen_wr_slot),
      .wr_data(gen_wr_data),
      .rd_en(h1_valid_reg),
      .rd_addr(desc_rd_data[DE_SLOT+:`BSR_SLOT_W]),
      .rd_data(gen_rd_data)
  );

  // A STOP or FLUSH is seen here one cycle after its generation write. The
  // generation read of the second head stage and the output queue miss that
  // write, so both compare their slot with it as well. A payload failure is
  // not flagged, because its own descriptor still waits in the output queue
  // for m_txerr.
  reg stop_reg;
  reg [`BSR_SLOT_W-1:0] stop_slot_reg;

  // voided packets of a rewound QP and pin markers never reach encapsulation
  wire h2_marker = h2_desc_reg[DE_MARKER];
  wire h2_stop = stop_reg && stop_slot_reg == h2_desc_reg[DE_SLOT+:`BSR_SLOT_W];
  wire h2_void = !h2_marker && (gen_rd_data != h2_desc_reg[DE_GEN+:8] || h2_kill_reg || h2_stop);
  wire out_push = h2_valid_reg && !h2_marker;
  wire h2_fail = h2_valid_reg && !h2_marker && !h2_void && h2_err_reg;
  wire h2_pin_push = h2_valid_reg && h2_desc_reg[DE_PIN_REL] && (h2_marker || h2_void || h2_err_reg);

  reg [CNT_W-1:0] pushed_reg;
  reg [CNT_W-1:0] done_reg;
  reg [AP_SEQ_W-1:0] ap_count_reg;

  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire out_in_ready;
  wire out_pop;
  wire done_pop;
  wire [`BSR_TD_W-1:0] td_in = {
    h2_desc_reg[DE_PIN_REL], h2_desc_reg[DE_SLOT+:`BSR_SLOT_W], h2_desc_reg[`BSR_PH_W-1:0]
  };

  bsr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(out_push),
      .s_ready(out_in_ready),
      .s_data({h2_beats_reg, h2_void, h2_err_reg, td_in}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data(out_data),
      .count(out_count)
  );

  wire done_in_ready;
  wire [4:0] done_count;
  wire done_valid;
  wire done_skip;
  wire [BEATS_W-1:0] done_beats;
  wire out_err = out_data[`BSR_TD_W];
  wire out_void = out_data[`BSR_TD_W+1];

  // track the slot, pin count and stop of each output queue place
  reg [1:0] out_wr_reg;
  reg [1:0] out_rd_reg;
  reg [`BSR_SLOT_W-1:0] out_slot_reg[0:OUT_DEPTH-1];
  reg [CNT_W-1:0] out_pin_reg[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] out_stop_reg;
  reg out_held_reg;

  // offer a descriptor once its append has been taken
  reg [AP_SEQ_W-1:0] out_ap_seq_reg[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] out_ap_ok_reg;
  wire [AP_SEQ_W-1:0] ap_count_next = ap_count_reg + {{(AP_SEQ_W - 1) {1'b0}}, ap_accepted};
  wire [AP_SEQ_W-1:0] h2_ap_seq = h2_desc_reg[DE_AP_SEQ+:AP_SEQ_W];
  wire [OUT_DEPTH-1:0] out_ap_ok_next;
  wire out_ap_ok = out_ap_ok_reg[out_rd_reg];

  // The descriptor offer drives a port, so the append check of each place is
  // kept in a register and the stop slot is compared with each place before
  // the head is picked.
  wire [OUT_DEPTH-1:0] out_stop_hit;
  genvar place;
  generate
    for (place = 0; place < OUT_DEPTH; place = place + 1) begin : g_place
      localparam [1:0] PLACE = place;
      wire [AP_SEQ_W-1:0] seq_next = (out_push && out_wr_reg == PLACE) ? h2_ap_seq :
          out_ap_seq_reg[place];
      wire [AP_SEQ_W-1:0] gap_next = ap_count_next - seq_next;
      assign out_ap_ok_next[place] = !gap_next[AP_SEQ_W-1];
      assign out_stop_hit[place] = out_stop_reg[place] ||
          (stop_reg && stop_slot_reg == out_slot_reg[place]);
    end
  endgenerate

  // An offer that waits for ready is kept, so only a new offer is stopped.
  wire out_stop = !out_held_reg && out_stop_hit[out_rd_reg];
  wire out_drop = out_void || out_stop;
  wire out_stop_pin = out_stop && !out_void && !out_err && out_data[`BSR_TD_PIN_REL];
  wire out_go = out_valid && (out_drop || out_ap_ok) && done_in_ready &&
      !(out_stop_pin && h2_pin_push);
  wire out_offer = out_valid && out_ap_ok && done_in_ready && !out_void && !out_stop;
  wire out_pin_push = out_go && out_stop_pin;
  wire pin_push = h2_pin_push || out_pin_push;
  wire [`BSR_PH_W-1:0] out_header = out_data[`BSR_PH_W-1:0];
  wire [`BSR_WIRE_QPN_W-1:0] out_qpn = out_header[`BSR_PH_QPN];

  // A descriptor whose payload failed goes to requester completion instead
  // of encapsulation, and a voided one goes nowhere. Both still take their
  // place in the done queue, so ring space and later pins are released in
  // ring order, after every earlier descriptor has been read.
  assign m_td_valid = out_offer && !out_err;
  assign m_td_data = out_data[`BSR_TD_W-1:0];
  assign m_txerr_valid = out_offer && out_err;
  assign m_txerr_slot = out_data[`BSR_TD_SLOT];
  assign m_txerr_qpn = out_qpn[`BSR_QPN_W-1:0];
  assign m_txerr_psn = out_header[`BSR_PH_PSN];
  assign stat_tx_req = m_td_valid && m_td_ready;

  assign out_pop = (m_td_valid && m_td_ready) || (m_txerr_valid && m_txerr_ready) ||
      (out_go && out_drop);

  bsr_fifo #(
      .WIDTH(BEATS_W + 1),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(out_pop),
      .s_ready(done_in_ready),
      .s_data({out_err || out_drop, out_data[`BSR_TD_W+2+:BEATS_W]}),
      .m_valid(done_valid),
      .m_ready(done_pop),
      .m_data({done_skip, done_beats}),
      .count(done_count)
  );

  // pair done pulses with sent descriptors, skipping failed and voided ones
  reg [OWED_W-1:0] owed_reg;
  wire owed_any = owed_reg != {OWED_W{1'b0}};
  assign done_pop = done_valid && (done_skip || s_td_done || owed_any);
  wire owed_take = done_pop && !done_skip && owed_any;
  wire owed_add = s_td_done && !(done_pop && !done_skip && !owed_any);

  // release a pin once encapsulation has finished every earlier descriptor
  wire pinq_valid;
  wire [`BSR_SLOT_W+CNT_W-1:0] pinq_data;
  wire pinq_in_ready;
  wire [CNT_W-1:0] pin_wait = done_reg - pinq_data[CNT_W-1:0];
  wire [CNT_W-1:0] pin_after = pushed_reg + {{(CNT_W - 1) {1'b0}}, out_push};

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W + CNT_W),
      .DEPTH(PINQ_DEPTH)
  ) u_pin_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(pinq_in_ready),
      .s_data(h2_pin_push ? {h2_desc_reg[DE_SLOT+:`BSR_SLOT_W], pin_after} :
              {out_data[`BSR_TD_SLOT], out_pin_reg[out_rd_reg]}),
      .m_valid(pinq_valid),
      .m_ready(m_pin_valid && m_pin_ready),
      .m_data(pinq_data),
      .count(pinq_count)
  );

  assign m_pin_valid = pinq_valid && !pin_wait[CNT_W-1];
  assign m_pin_slot  = pinq_data[CNT_W+:`BSR_SLOT_W];

  // A prefetched descriptor that waits at the head for its header is dropped
  // when the input waits for ring or queue room with nothing after the head
  // left to free space, and the resend then reads its payload again.
  wire head_full_drop = i0_valid && !second_reg && !patch_go && !(dq_room && ring_room) &&
      !h1_valid_reg && !h2_valid_reg && !out_valid && !done_valid;
  assign head_drop = head_any && head_pending && head_full_drop;

  // ring space
  wire [BEATS_W-1:0] alloc_beats = first_go ? beats : {BEATS_W{1'b0}};
  wire [BEATS_W-1:0] freed_beats = done_pop ? done_beats : {BEATS_W{1'b0}};
  wire [RING_W:0] ring_free_next = ring_free_reg - {{(RING_W + 1 - BEATS_W) {1'b0}}, alloc_beats} +
      {{(RING_W + 1 - BEATS_W) {1'b0}}, freed_beats};

  always @(posedge clk) begin
    if (rst) begin
      second_reg <= 1'b0;
      dq_wr_reg <= {DQ_W{1'b0}};
      dq_rd_reg <= {DQ_W{1'b0}};
      dq_count_reg <= {(DQ_W + 1) {1'b0}};
      ring_wr_reg <= {RING_W{1'b0}};
      ring_free_reg <= RING_BEATS;
      tag_free_reg <= {NUM_TAGS{1'b1}};
      resend_free_reg <= {NUM_RESEND{1'b1}};
      low_check_reg <= {NUM_RESEND{1'b0}};
      resend_check_reg <= {NUM_RESEND{1'b0}};
      h1_valid_reg <= 1'b0;
      out_wr_reg <= 2'd0;
      out_rd_reg <= 2'd0;
      out_held_reg <= 1'b0;
      out_stop_reg <= {OUT_DEPTH{1'b0}};
      stop_reg <= 1'b0;
      h2_valid_reg <= 1'b0;
      pushed_reg <= {CNT_W{1'b0}};
      done_reg <= {CNT_W{1'b0}};
      owed_reg <= {OWED_W{1'b0}};
      ap_count_reg <= {AP_SEQ_W{1'b0}};
      fail_hold_reg <= 1'b0;
      m_fail_valid <= 1'b0;
      for (i = 0; i < DQ_DEPTH; i = i + 1) begin
        pieces_reg[i] <= 2'd0;
        err_reg[i] <= 1'b0;
      end
    end else begin
      // issue
      if (first_go) begin
        dq_wr_reg <= dq_wr_reg + 1'b1;
        ring_wr_reg <= ring_wr_reg + {{(RING_W - BEATS_W) {1'b0}}, beats};
        second_reg <= two;
        second_desc_reg <= dq_wr_reg;
        second_beat_reg <= ring_wr_reg + {{(RING_W - BEATS_W) {1'b0}}, first_beats};
        second_len_reg <= pay_len - to_page;
        second_va_reg <= {va[63:12] + 1'b1, 12'd0};
        pieces_reg[dq_wr_reg] <= has_pay ? (two ? 2'd2 : 2'd1) : 2'd0;
        err_reg[dq_wr_reg] <= pkt[PK_ERR];
        beats_reg[dq_wr_reg] <= beats;
      end
      if (second_go) begin
        second_reg <= 1'b0;
      end

      ring_free_reg <= ring_free_next;

      // pieces finish by error or by their last beat
      if (res_fail && data_done && fail_desc == done_desc) begin
        pieces_reg[fail_desc] <= pieces_reg[fail_desc] - 2'd2;
        err_reg[fail_desc] <= 1'b1;
      end else begin
        if (res_fail) begin
          pieces_reg[fail_desc] <= pieces_reg[fail_desc] - 2'd1;
          err_reg[fail_desc] <= 1'b1;
        end
        if (data_done) begin
          pieces_reg[done_desc] <= pieces_reg[done_desc] - 2'd1;
        end
      end
      if (s_rd_valid && s_rd_err) begin
        err_reg[done_desc] <= 1'b1;
      end

      // tag bitmaps
      if (tag_take && use_resend) begin
        resend_free_reg[resend_pick] <= 1'b0;
      end else if (tag_take) begin
        tag_free_reg[normal_pick] <= 1'b0;
      end
      if (res_fail && res_resend) begin
        resend_free_reg[res_kept] <= 1'b1;
      end else if (res_fail) begin
        tag_free_reg[res_id] <= 1'b1;
      end
      if (data_done && data_resend) begin
        resend_free_reg[data_kept] <= 1'b1;
      end else if (data_done) begin
        tag_free_reg[data_tag[TAG_W-1:0]] <= 1'b1;
      end

      // key checks in flight on the shared IDs
      if (res_take && res_resend) begin
        resend_check_reg[res_kept] <= 1'b0;
      end else if (res_take && res_low) begin
        low_check_reg[res_kept] <= 1'b0;
      end
      if (tag_take && use_resend) begin
        resend_check_reg[resend_pick] <= 1'b1;
      end else if (tag_take && normal_pick[TAG_W-1:RESEND_W] == {(TAG_W - RESEND_W) {1'b0}}) begin
        low_check_reg[normal_pick[RESEND_W-1:0]] <= 1'b1;
      end

      // head
      h1_valid_reg <= head_go;
      h2_valid_reg <= h1_valid_reg;
      if (head_go) begin
        dq_rd_reg <= dq_rd_reg + 1'b1;
      end
      if (first_go && !head_go) begin
        dq_count_reg <= dq_count_reg + 1'b1;
      end else if (head_go && !first_go) begin
        dq_count_reg <= dq_count_reg - 1'b1;
      end

      if (out_push) begin
        pushed_reg <= pushed_reg + 1'b1;
        out_wr_reg <= out_wr_reg + 1'b1;
      end
      if (out_pop) begin
        out_rd_reg <= out_rd_reg + 1'b1;
      end
      out_held_reg <= (m_td_valid && !m_td_ready) || (m_txerr_valid && !m_txerr_ready);
      stop_reg <= gen_wr_en && gen_wr_stop;

      // mark the waiting descriptors of a stopped slot
      for (i = 0; i < OUT_DEPTH; i = i + 1) begin
        if (stop_reg && stop_slot_reg == out_slot_reg[i] &&
            !(i[1:0] == out_rd_reg && (m_td_valid || m_txerr_valid))) begin
          out_stop_reg[i] <= 1'b1;
        end
      end
      if (out_push) begin
        out_stop_reg[out_wr_reg] <= 1'b0;
      end
      if (done_pop) begin
        done_reg <= done_reg + 1'b1;
      end
      if (owed_add && !owed_take) begin
        owed_reg <= owed_reg + 1'b1;
      end else if (owed_take && !owed_add) begin
        owed_reg <= owed_reg - 1'b1;
      end
      ap_count_reg <= ap_count_next;

      // A payload failure moves the QP to ERR. Hold the head behind a failed
      // descriptor until the item pipeline takes the slot and advances its
      // generation, so that no later descriptor of the QP passes the head.
      if (head_go && err_reg[dq_rd_reg]) begin
        fail_hold_reg <= 1'b1;
      end else if (h2_valid_reg && h2_err_reg && !h2_fail) begin
        fail_hold_reg <= 1'b0;
      end else if (m_fail_valid && m_fail_ready) begin
        fail_hold_reg <= 1'b0;
      end
      if (h2_fail) begin
        m_fail_valid <= 1'b1;
      end else if (m_fail_ready) begin
        m_fail_valid <= 1'b0;
      end
    end
  end

  // tag table and head registers carry no control state
  always @(posedge clk) begin
    if (tag_take && use_resend) begin
      resend_desc_reg[resend_pick] <= second_reg ? second_desc_reg : dq_wr_reg;
      resend_beat_reg[resend_pick] <= second_reg ? second_beat_reg : ring_wr_reg;
      resend_len_reg[resend_pick]  <= second_reg ? second_len_reg : first_len;
    end else if (tag_take) begin
      tag_desc_reg[normal_pick] <= second_reg ? second_desc_reg : dq_wr_reg;
      tag_beat_reg[normal_pick] <= second_reg ? second_beat_reg : ring_wr_reg;
      tag_len_reg[normal_pick]  <= second_reg ? second_len_reg : first_len;
    end
    if (s_rd_valid && data_resend) begin
      resend_beat_reg[data_kept] <= data_beat + 1'b1;
    end else if (s_rd_valid) begin
      tag_beat_reg[data_tag[TAG_W-1:0]] <= data_beat + 1'b1;
    end
    h1_err_reg   <= err_reg[dq_rd_reg];
    h1_kill_reg  <= head_kill;
    h2_kill_reg  <= h1_kill_reg;
    h1_beats_reg <= beats_reg[dq_rd_reg];
    h2_err_reg   <= h1_err_reg;
    h2_beats_reg <= h1_beats_reg;
    h2_desc_reg  <= desc_rd_data;
    if (h2_fail) begin
      m_fail_slot <= h2_desc_reg[DE_SLOT+:`BSR_SLOT_W];
    end
  end

  // stop slot and output queue places
  always @(posedge clk) begin
    stop_slot_reg <= gen_wr_slot;
    if (out_push) begin
      out_slot_reg[out_wr_reg] <= h2_desc_reg[DE_SLOT+:`BSR_SLOT_W];
      out_pin_reg[out_wr_reg]  <= pin_after;
      out_ap_seq_reg[out_wr_reg] <= h2_ap_seq;
    end
    out_ap_ok_reg <= out_ap_ok_next;
  end

  wire unused_ok = &{1'b0, mchk_count, rdq_count, s_mres_qpn, s_mres_tag[7:TAG_W],
      out_in_ready, pinq_in_ready, done_count, payoff, header_qpn, in_header, in_va, in_span,
      out_header, out_qpn, 1'b0};

endmodule
