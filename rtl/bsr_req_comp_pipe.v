// Requester completion read, execute and post stages

`include "bsr_defs.vh"

module bsr_req_comp_pipe #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter NUM_REC = `BSR_NUM_REC,
    parameter WALK_W = 64
) (
    input wire clk,
    input wire rst,

    input wire take_any,
    input wire take_walk,
    input wire take_place,
    input wire take_ap,
    input wire take_txerr,
    input wire [WALK_W-1:0] walk_word,
    input wire [`BSR_CI_W-1:0] comp_data,
    input wire [`BSR_CI_W-1:0] place_data,
    input wire [`BSR_AP_W-1:0] ap_data,
    input wire [`BSR_SLOT_W-1:0] txerr_slot,
    input wire [`BSR_QPN_W-1:0] txerr_qpn,
    input wire [`BSR_PSN_W-1:0] txerr_psn,
    input wire [$clog2(NUM_REC)-1:0] alloc_rec,

    input wire fill_write,
    input wire [`BSR_SLOT_W-1:0] fill_slot,
    input wire [`BSR_RC_SLICE_W-1:0] fill_slice,
    input wire wb_read,
    input wire [`BSR_SLOT_W-1:0] wb_slot,
    output wire [`BSR_RC_SLICE_W-1:0] slice_rd_data,

    output reg  s1_valid_reg,
    output reg  s2_valid_reg,
    output reg  s3_valid_reg,
    output wire s2_bypass,
    output wire s2_stale,

    output reg [`BSR_SLOT_W-1:0] s3_slot_reg,
    output reg [`BSR_QPN_W-1:0] s3_qpn_reg,
    output reg [`BSR_CI_W-1:0] s3_payload_reg,
    output wire [`BSR_AP_W-1:0] s3_rec_word,
    output reg [`BSR_RC_SLICE_W-1:0] s3_slice_reg,
    output reg s3_free_en_reg,
    output reg [$clog2(NUM_REC)-1:0] s3_free_rec_reg,
    output reg s3_walk_push_reg,
    output reg [`BSR_RC_WALK_MODE_W-1:0] s3_walk_mode_reg,
    output reg [$clog2(NUM_REC)-1:0] s3_walk_rec_reg,
    output reg s3_walk_retired_reg,
    output reg s3_walk_nopin_reg,
    output reg [`BSR_SSN_W-1:0] s3_credit_ssn_reg,
    output reg [`BSR_RC_ORD_W-1:0] s3_credit_ord_reg,
    output reg s3_place_push_reg,
    output reg s3_place_ring_reg,
    output reg s3_place_restart_reg,
    output reg s3_pin_push_reg,
    output reg s3_rel_push_reg,
    output reg s3_tmr_push_reg,
    output reg [`BSR_RC_TMR_KIND_W-1:0] s3_tmr_action_reg,
    output reg s3_adv_valid_reg,
    output reg s3_cqe_valid_reg,
    output reg [`BSR_RC_STATUS_W-1:0] s3_status_reg,
    output reg s3_post_valid_reg,
    output reg s3_rewind_post_reg,
    output reg s3_credit_post_reg,
    output reg [$clog2(NUM_REC)-1:0] s3_rewind_rec_reg,
    output reg s3_qperr_valid_reg,
    output reg s3_flush_valid_reg,
    output reg s3_flush_from_msn_reg,
    output reg [`BSR_RC_STATS_W-1:0] s3_stat_reg
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam REC_AW = $clog2(NUM_REC);
  localparam SLICE_W = `BSR_RC_SLICE_W;
  localparam REC_LSB = `BSR_SLOT_W + `BSR_QPN_W;
  localparam REC_W = `BSR_AP_W - REC_LSB;
  localparam LIST_W = 2 * REC_AW + 1;

  // op kinds and walk modes
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_ITEM = 2'd0;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_APPEND = 2'd1;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_WALK = 2'd2;
  localparam [`BSR_RC_OP_KIND_W-1:0] OP_TXERR = 2'd3;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_RETIRE = 2'd0;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_SEARCH = 2'd1;
  localparam [`BSR_RC_WALK_MODE_W-1:0] WALK_FIND = 2'd2;

  // walk step fields
  wire [`BSR_SLOT_W-1:0] walk_slot_field = walk_word[0+:`BSR_SLOT_W];
  wire [`BSR_QPN_W-1:0] walk_qpn_field = walk_word[`BSR_SLOT_W+:`BSR_QPN_W];
  wire [REC_AW-1:0] walk_rec_field = walk_word[`BSR_SLOT_W+`BSR_QPN_W+:REC_AW];
  localparam WALK_MODE_LSB = `BSR_SLOT_W + `BSR_QPN_W + REC_AW;
  localparam WALK_SSN_LSB = WALK_MODE_LSB + `BSR_RC_WALK_MODE_W + 2;
  wire [`BSR_RC_WALK_MODE_W-1:0] walk_mode_field = walk_word[WALK_MODE_LSB+:`BSR_RC_WALK_MODE_W];
  wire walk_retired_field = walk_word[WALK_MODE_LSB+`BSR_RC_WALK_MODE_W];
  wire walk_nopin_field = walk_word[WALK_MODE_LSB+`BSR_RC_WALK_MODE_W+1];
  wire [`BSR_SSN_W-1:0] walk_ssn_field = walk_word[WALK_SSN_LSB+:`BSR_SSN_W];
  wire [`BSR_RC_ORD_W-1:0] walk_ord_field = walk_word[WALK_W-`BSR_RC_ORD_W+:`BSR_RC_ORD_W];

  reg [`BSR_RC_OP_KIND_W-1:0] s0_kind;
  reg [`BSR_SLOT_W-1:0] s0_slot;
  reg [`BSR_QPN_W-1:0] s0_qpn;
  reg [`BSR_CI_W-1:0] s0_payload;
  reg [REC_AW-1:0] s0_rec;
  reg [`BSR_RC_WALK_MODE_W-1:0] s0_mode;
  reg s0_retired;
  reg s0_nopin;
  reg [`BSR_SSN_W-1:0] s0_ssn;
  reg [`BSR_RC_ORD_W-1:0] s0_ord;

  // form the op entering the pipeline
  always @(*) begin
    s0_kind = OP_ITEM;
    s0_slot = comp_data[`BSR_CI_SLOT];
    s0_qpn = comp_data[`BSR_CI_QPN];
    s0_payload = comp_data;
    s0_rec = alloc_rec;
    s0_mode = WALK_RETIRE;
    s0_retired = 1'b0;
    s0_nopin = 1'b0;
    s0_ssn = {`BSR_SSN_W{1'b0}};
    s0_ord = {`BSR_RC_ORD_W{1'b0}};
    if (take_walk) begin
      s0_kind = OP_WALK;
      s0_slot = walk_slot_field;
      s0_qpn = walk_qpn_field;
      s0_rec = walk_rec_field;
      s0_mode = walk_mode_field;
      s0_retired = walk_retired_field;
      s0_nopin = walk_nopin_field;
      s0_ssn = walk_ssn_field;
      s0_ord = walk_ord_field;
    end else if (take_place) begin
      s0_slot = place_data[`BSR_CI_SLOT];
      s0_qpn = place_data[`BSR_CI_QPN];
      s0_payload = place_data;
    end else if (take_ap) begin
      s0_kind = OP_APPEND;
      s0_slot = ap_data[`BSR_AP_SLOT];
      s0_qpn = ap_data[`BSR_AP_QPN];
      s0_payload = {{(`BSR_CI_W - `BSR_AP_W) {1'b0}}, ap_data};
    end else if (take_txerr) begin
      s0_kind = OP_TXERR;
      s0_slot = txerr_slot;
      s0_qpn = txerr_qpn;
      s0_payload = {{(`BSR_CI_W - `BSR_PSN_W) {1'b0}}, txerr_psn};
    end
  end

  // read stage
  reg [`BSR_RC_OP_KIND_W-1:0] s1_kind_reg;
  reg [`BSR_SLOT_W-1:0] s1_slot_reg;
  reg [`BSR_QPN_W-1:0] s1_qpn_reg;
  reg [`BSR_CI_W-1:0] s1_payload_reg;
  reg [REC_AW-1:0] s1_rec_reg;
  reg [`BSR_RC_WALK_MODE_W-1:0] s1_mode_reg;
  reg s1_retired_reg;
  reg s1_nopin_reg;
  reg [`BSR_SSN_W-1:0] s1_ssn_reg;
  reg [`BSR_RC_ORD_W-1:0] s1_ord_reg;

  // execute stage
  reg [`BSR_RC_OP_KIND_W-1:0] s2_kind_reg;
  reg [`BSR_SLOT_W-1:0] s2_slot_reg;
  reg [`BSR_QPN_W-1:0] s2_qpn_reg;
  reg [`BSR_CI_W-1:0] s2_payload_reg;
  reg [REC_AW-1:0] s2_rec_reg;
  reg [`BSR_RC_WALK_MODE_W-1:0] s2_mode_reg;
  reg s2_retired_reg;
  reg s2_nopin_reg;
  reg [`BSR_SSN_W-1:0] s2_ssn_reg;
  reg [`BSR_RC_ORD_W-1:0] s2_ord_reg;
  reg s2_rd_sel_reg;
  reg [REC_AW-1:0] s2_rec_addr_reg;
  reg [SLICE_W-1:0] s2_slice_reg;
  reg [LIST_W-1:0] s2_list_reg;
  reg s2_bypass_reg;
  reg s2_bypass_next;
  reg [`BSR_PSN_W-1:0] s2_psn_next_reg;

  // post stage
  reg [REC_W-1:0] s3_rec_reg;

  // Keep the slices that reach the RAM too late for the read of a later op.
  // The post stage's slice is written now, and w2 was written a cycle ago.
  reg [SLICE_W-1:0] w2_data_reg;
  reg s1_fwd1_reg;
  reg s1_fwd2_reg;
  reg s1_after_ap_reg;

  wire [REC_W-1:0] rec_rd_data;
  wire [REC_AW:0] next_rd_word;
  wire [REC_AW-1:0] next_rd_data = next_rd_word[REC_AW-1:0];
  wire next_rd_is_rd = next_rd_word[REC_AW];

  // execute outputs
  wire [SLICE_W-1:0] slice_new;
  wire exec_free_en;
  wire [REC_AW-1:0] exec_free_rec;
  wire exec_walk_push;
  wire [`BSR_RC_WALK_MODE_W-1:0] exec_walk_mode;
  wire [REC_AW-1:0] exec_walk_rec;
  wire exec_walk_retired;
  wire exec_walk_nopin;
  wire [`BSR_SSN_W-1:0] exec_credit_ssn;
  wire [`BSR_RC_ORD_W-1:0] exec_credit_ord;
  wire exec_place_push;
  wire exec_place_ring;
  wire exec_place_restart;
  wire exec_pin_push;
  wire exec_rel_push;
  wire exec_tmr_push;
  wire [`BSR_RC_TMR_KIND_W-1:0] exec_tmr_action;
  wire exec_adv_valid;
  wire exec_cqe_valid;
  wire [`BSR_RC_STATUS_W-1:0] exec_status;
  wire exec_post_valid;
  wire exec_rewind_post;
  wire exec_credit_post;
  wire [REC_AW-1:0] exec_rewind_rec;
  wire exec_qperr_valid;
  wire exec_flush_valid;
  wire exec_flush_from_msn;
  wire stat_nak;
  wire stat_rnr;
  wire stat_rexmit;
  wire stat_tmo;

  // slice RAM, one read and one write per cycle
  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(SLICE_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(s3_valid_reg || fill_write),
      .wr_addr(fill_write ? fill_slot[SLOT_AW-1:0] : s3_slot_reg[SLOT_AW-1:0]),
      .wr_data(fill_write ? fill_slice : s3_slice_reg),
      .rd_en(take_any || wb_read),
      .rd_addr(wb_read ? wb_slot[SLOT_AW-1:0] : s0_slot[SLOT_AW-1:0]),
      .rd_data(slice_rd_data)
  );

  // read stage: merge the writes of two and three ops ahead and read the record
  wire [SLICE_W-1:0] s1_slice = s1_fwd1_reg ? s3_slice_reg :
      (s1_fwd2_reg ? w2_data_reg : slice_rd_data);
  wire [LIST_W-1:0] s1_list = {
    s1_slice[`BSR_RC_NONEMPTY_LSB],
    s1_slice[`BSR_RC_TAIL_LSB+:REC_AW],
    s1_slice[`BSR_RC_HEAD_LSB+:REC_AW]
  };
  wire s1_own_rec = (s1_kind_reg == OP_WALK) &&
      ((s1_mode_reg == WALK_SEARCH) || (s1_mode_reg == WALK_FIND));
  wire [`BSR_RC_OPCODE_W-1:0] s1_opcode = s1_payload_reg[`BSR_PH_OPCODE];
  wire s1_rd_resp = (s1_kind_reg == OP_ITEM) && s1_payload_reg[`BSR_CI_NET] &&
      (((s1_opcode >= `BSR_OP_READ_RESP_FIRST) && (s1_opcode <= `BSR_OP_READ_RESP_ONLY)) ||
       (s1_opcode == `BSR_OP_ATOMIC_ACK));
  wire s1_ack = (s1_kind_reg == OP_ITEM) && s1_payload_reg[`BSR_CI_NET] &&
      (s1_opcode == `BSR_OP_ACK);
  wire s1_rd_sel = (s1_rd_resp || (s1_ack && s1_slice[`BSR_RC_RD_GUESS_LSB])) &&
      s1_slice[`BSR_RC_RD_VALID_LSB];

  // Admission keeps every response of a slot at least three cycles behind
  // the last response of a Read, so the merged slice always names the
  // tracked record.
  wire [REC_AW-1:0] s1_rd_rec = s1_slice[`BSR_RC_RD_REC_LSB+:REC_AW];

  // Write an append's body and link in its own read stage, where it reads
  // neither RAM. The link goes into the tail left by the op just ahead. If
  // that op frees the last record, the link lands in the freed record, which
  // is harmless because a link is used only after a later append rewrites it.
  wire s1_append = s1_kind_reg == OP_APPEND;
  wire s1_link_en = s1_append && !s1_slice[`BSR_RC_FLUSHED_LSB] &&
      (s1_after_ap_reg || s1_slice[`BSR_RC_NONEMPTY_LSB]);
  wire [REC_AW-1:0] s1_link_addr = s1_after_ap_reg ? s2_rec_reg :
      s1_slice[`BSR_RC_TAIL_LSB+:REC_AW];
  wire [REC_AW-1:0] rec_addr = (s1_own_rec || s1_append) ? s1_rec_reg :
      (s1_rd_sel ? s1_rd_rec : s1_slice[`BSR_RC_HEAD_LSB+:REC_AW]);

  // The link keeps whether the record behind is a Read or Atomic, so that
  // the end of a tracked Read knows whether its successor can be tracked.
  wire [`BSR_WQE_OP_W-1:0] s1_ap_opcode = s1_payload_reg[`BSR_AP_OPCODE];
  wire s1_ap_is_rd = (s1_ap_opcode == `BSR_WQE_READ) || (s1_ap_opcode == `BSR_WQE_CMP_SWAP) ||
      (s1_ap_opcode == `BSR_WQE_FETCH_ADD);

  bsr_ram_sp #(
      .DEPTH(NUM_REC),
      .WIDTH(REC_W)
  ) u_rec_ram (
      .clk(clk),
      .rst(rst),
      .en(s1_valid_reg),
      .wr_en(s1_append),
      .addr(rec_addr),
      .wr_data(s1_payload_reg[`BSR_AP_W-1:REC_LSB]),
      .rd_data(rec_rd_data)
  );

  bsr_ram_sp #(
      .DEPTH(NUM_REC),
      .WIDTH(REC_AW + 1)
  ) u_next_ram (
      .clk(clk),
      .rst(rst),
      .en(s1_valid_reg && (!s1_append || s1_link_en)),
      .wr_en(s1_append),
      .addr(s1_append ? s1_link_addr : rec_addr),
      .wr_data({s1_ap_is_rd, s1_rec_reg}),
      .rd_data(next_rd_word)
  );

  // execute stage
  assign s2_bypass = s2_bypass_reg;
  wire [SLICE_W-1:0] s2_slice = s2_slice_reg;
  wire [LIST_W-1:0] s3_list = {
    s3_slice_reg[`BSR_RC_NONEMPTY_LSB],
    s3_slice_reg[`BSR_RC_TAIL_LSB+:REC_AW],
    s3_slice_reg[`BSR_RC_HEAD_LSB+:REC_AW]
  };
  assign s2_stale = s2_bypass && (s3_list != s2_list_reg);

  bsr_req_comp_exec #(
      .REC_AW(REC_AW)
  ) u_exec (
      .op_kind(s2_kind_reg),
      .op_payload(s2_payload_reg),
      .op_psn_next(s2_psn_next_reg),
      .op_rec(s2_rec_reg),
      .op_mode(s2_mode_reg),
      .op_retired(s2_retired_reg),
      .op_nopin(s2_nopin_reg),
      .op_ssn(s2_ssn_reg),
      .op_ord(s2_ord_reg),
      .slice_cur(s2_slice),
      .stale(s2_stale),
      .rec_word({rec_rd_data, {REC_LSB{1'b0}}}),
      .rec_next(next_rd_data),
      .rec_next_rd(next_rd_is_rd),
      .rec_sel_rd(s2_rd_sel_reg),
      .rec_addr(s2_rec_addr_reg),
      .slice_new(slice_new),
      .free_en(exec_free_en),
      .free_rec(exec_free_rec),
      .walk_push(exec_walk_push),
      .walk_mode(exec_walk_mode),
      .walk_rec(exec_walk_rec),
      .walk_retired(exec_walk_retired),
      .walk_nopin(exec_walk_nopin),
      .credit_ssn(exec_credit_ssn),
      .credit_ord(exec_credit_ord),
      .place_push(exec_place_push),
      .place_ring(exec_place_ring),
      .place_restart(exec_place_restart),
      .pin_push(exec_pin_push),
      .rel_push(exec_rel_push),
      .tmr_push(exec_tmr_push),
      .tmr_action(exec_tmr_action),
      .adv_valid(exec_adv_valid),
      .cqe_valid(exec_cqe_valid),
      .status(exec_status),
      .post_valid(exec_post_valid),
      .rewind_post(exec_rewind_post),
      .credit_post(exec_credit_post),
      .rewind_rec(exec_rewind_rec),
      .qperr_valid(exec_qperr_valid),
      .flush_valid(exec_flush_valid),
      .flush_from_msn(exec_flush_from_msn),
      .stat_nak(stat_nak),
      .stat_rnr(stat_rnr),
      .stat_retransmit(stat_rexmit),
      .stat_timeout(stat_tmo)
  );

  assign s3_rec_word = {s3_rec_reg, {REC_LSB{1'b0}}};

  // bypass select
  always @(*) begin
    s2_bypass_next = s2_valid_reg && (s2_slot_reg == s1_slot_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s1_fwd1_reg <= 1'b0;
      s1_fwd2_reg <= 1'b0;
      s1_after_ap_reg <= 1'b0;
      s2_bypass_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take_any;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s1_fwd1_reg <= s2_valid_reg && (s2_slot_reg == s0_slot);
      s1_fwd2_reg <= s3_valid_reg && (s3_slot_reg == s0_slot);
      s1_after_ap_reg <= s1_valid_reg && (s1_kind_reg == OP_APPEND) && (s1_slot_reg == s0_slot);
      s2_bypass_reg <= s2_bypass_next;
    end
  end

  // pipeline data, valid only with the stage's valid bit
  always @(posedge clk) begin
    s1_kind_reg <= s0_kind;
    s1_slot_reg <= s0_slot;
    s1_rec_reg <= s0_rec;
    s1_mode_reg <= s0_mode;
    s1_retired_reg <= s0_retired;
    s1_nopin_reg <= s0_nopin;
    s2_kind_reg <= s1_kind_reg;
    s2_slot_reg <= s1_slot_reg;
    s2_rec_reg <= s1_rec_reg;
    s2_mode_reg <= s1_mode_reg;
    s2_retired_reg <= s1_retired_reg;
    s2_nopin_reg <= s1_nopin_reg;
    s2_rd_sel_reg <= s1_rd_sel && !s1_own_rec;
    s2_list_reg <= s1_list;
    s1_qpn_reg <= s0_qpn;
    s1_payload_reg <= s0_payload;
    s2_qpn_reg <= s1_qpn_reg;
    s2_payload_reg <= s1_payload_reg;
    s1_ssn_reg <= s0_ssn;
    s1_ord_reg <= s0_ord;
    s2_ssn_reg <= s1_ssn_reg;
    s2_ord_reg <= s1_ord_reg;
    s2_rec_addr_reg <= rec_addr;
    s2_psn_next_reg <= s1_payload_reg[`BSR_PH_PSN] + 1'b1;
  end

  // Merge the write of the op just ahead as the execute stage's slice is
  // registered, so that the bypass select does not lead the execute path.
  always @(posedge clk) begin
    s2_slice_reg <= s2_bypass_next ? slice_new : s1_slice;
  end

  // post stage data and decisions
  always @(posedge clk) begin
    s3_slot_reg <= s2_slot_reg;
    s3_qpn_reg <= s2_qpn_reg;
    s3_payload_reg <= s2_payload_reg;
    s3_rec_reg <= rec_rd_data;
    s3_slice_reg <= slice_new;
    s3_free_en_reg <= exec_free_en;
    s3_free_rec_reg <= exec_free_rec;
    s3_walk_push_reg <= exec_walk_push;
    s3_walk_mode_reg <= exec_walk_mode;
    s3_walk_rec_reg <= exec_walk_rec;
    s3_walk_retired_reg <= exec_walk_retired;
    s3_walk_nopin_reg <= exec_walk_nopin;
    s3_credit_ssn_reg <= exec_credit_ssn;
    s3_credit_ord_reg <= exec_credit_ord;
    s3_place_push_reg <= exec_place_push;
    s3_place_ring_reg <= exec_place_ring;
    s3_place_restart_reg <= exec_place_restart;
    s3_pin_push_reg <= exec_pin_push;
    s3_rel_push_reg <= exec_rel_push;
    s3_tmr_push_reg <= exec_tmr_push;
    s3_tmr_action_reg <= exec_tmr_action;
    s3_adv_valid_reg <= exec_adv_valid;
    s3_cqe_valid_reg <= exec_cqe_valid;
    s3_status_reg <= exec_status;
    s3_post_valid_reg <= exec_post_valid;
    s3_rewind_post_reg <= exec_rewind_post;
    s3_credit_post_reg <= exec_credit_post;
    s3_rewind_rec_reg <= exec_rewind_rec;
    s3_qperr_valid_reg <= exec_qperr_valid;
    s3_flush_valid_reg <= exec_flush_valid;
    s3_flush_from_msn_reg <= exec_flush_from_msn;
    s3_stat_reg <= {stat_tmo, stat_rexmit, stat_rnr, stat_nak};
    w2_data_reg <= s3_slice_reg;
  end

endmodule
