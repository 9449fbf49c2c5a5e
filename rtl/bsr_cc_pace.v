// Pacing hook of requester transmit

`include "bsr_defs.vh"

module bsr_cc_pace #(
    parameter PKT_W = 562,
    parameter NUM_SLOTS = `BSR_NUM_SLOTS
) (
    input wire clk,
    input wire rst,

    input wire cfg_pace_en,

    // packet records from the sessions to the payload stage
    input  wire             s_pkt_valid,
    output wire             s_pkt_ready,
    input  wire [PKT_W-1:0] s_pkt_data,
    output wire             m_pkt_valid,
    input  wire             m_pkt_ready,

    // a session leaves its slot
    input wire                  end_valid,
    input wire [`BSR_QPN_W-1:0] end_qpn,
    input wire                  end_sent,

    // pin releases from the payload stage
    input  wire                   s_pin_valid,
    output wire                   s_pin_ready,
    input  wire [`BSR_SLOT_W-1:0] s_pin_slot,
    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,

    // session ends toward the scheduler
    input  wire                   s_sess_valid,
    output wire                   s_sess_ready,
    input  wire [ `BSR_QPN_W-1:0] s_sess_qpn,
    input  wire [            1:0] s_sess_status,
    output wire                   m_sess_valid,
    input  wire                   m_sess_ready,
    output wire [ `BSR_QPN_W-1:0] m_sess_qpn,
    output wire [            1:0] m_sess_status,
    output wire [`BSR_TICK_W-1:0] m_sess_resume,
    output wire                   m_sess_paced,

    // rate query and its result
    output wire                   m_rate_valid,
    input  wire                   m_rate_ready,
    output wire [`BSR_SLOT_W-1:0] m_rate_slot,
    output wire [           23:0] m_rate_bytes,
    input  wire                   s_rate_limit_valid,
    input  wire                   s_rate_limited,
    input  wire                   s_rate_valid,
    input  wire [           15:0] s_rate_wait,
    input  wire [`BSR_TICK_W-1:0] s_rate_resume
);

  localparam SLOT_W = `BSR_SLOT_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam TICK_W = `BSR_TICK_W;
  localparam BYTES_W = 24;
  localparam ACC_W = QPN_W + BYTES_W;
  localparam LAST_SLOT = NUM_SLOTS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT_INDEX = LAST_SLOT[SLOT_W-1:0];

  // packet record fields, as the sessions pack them
  localparam PK_MARKER = 0;
  localparam PK_PIN_REL = 2;
  localparam PK_SLOT = 3;
  localparam PK_PH = 151;

  // Each burst's bytes wait here until its session end takes them. One entry
  // per session that has sent and not yet ended toward the scheduler, which is
  // at most the sessions plus the ends queued ahead of the scheduler.
  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] ENTRIES_COUNT = ENTRIES;
  localparam END_DEPTH = 8;
  localparam LIMIT_DEPTH = 4;
  localparam [BYTES_W-1:0] PACKET_COST = 24'd64;
  localparam [BYTES_W-1:0] BYTES_MAX = {BYTES_W{1'b1}};

  localparam [1:0] SESS_IDLE = 2'd0;
  localparam [1:0] SESS_MORE = 2'd1;
  localparam [1:0] SESS_BLOCKED = 2'd2;

  // byte counts are cleared after reset
  reg sweep_reg;
  reg [SLOT_W-1:0] sweep_slot_reg;

  // count stage
  reg r1_valid_reg;
  reg r1_marker_reg;
  reg r1_last_reg;
  reg [SLOT_W-1:0] r1_slot_reg;
  reg [QPN_W-1:0] r1_qpn_reg;
  reg [BYTES_W-1:0] r1_add_reg;

  // last count written, for the read-after-write bypass
  reg last_valid_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [ACC_W-1:0] last_word_reg;

  // query waiting for the congestion unit
  reg query_valid_reg;
  reg [SLOT_W-1:0] query_slot_reg;
  reg [BYTES_W-1:0] query_bytes_reg;
  reg [INDEX_W-1:0] query_index_reg;

  // Burst entries. An entry stays until its end has left and its full result
  // has come back, because results name their entry by index.
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ENTRIES-1:0] entry_done_reg;
  reg [ENTRIES-1:0] entry_paced_reg;
  reg [ENTRIES-1:0] entry_pending_reg;
  reg [ENTRIES-1:0] entry_claimed_reg;
  reg [ENTRIES-1:0] entry_parked_reg;
  reg [ENTRIES-1:0] entry_more_reg;
  reg [QPN_W-1:0] entry_qpn_reg[0:ENTRIES-1];
  reg [TICK_W-1:0] entry_resume_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] used_reg;

  reg pin_offered_reg;

  reg [ACC_W-1:0] acc_old;
  reg [BYTES_W:0] acc_sum;
  reg [BYTES_W-1:0] acc_bytes;
  reg [QPN_W-1:0] acc_qpn;
  reg acc_wr_en;
  reg [SLOT_W-1:0] acc_wr_slot;
  reg [ACC_W-1:0] acc_wr_data;
  reg free_found;
  reg [INDEX_W-1:0] free_index;
  reg hit;
  reg [INDEX_W-1:0] hit_index;
  reg parked_found;
  reg [INDEX_W-1:0] parked_index;
  integer i;

  wire [ACC_W-1:0] acc_rd_data;
  wire flight_in_ready;
  wire flight_valid;
  wire [INDEX_W-1:0] flight_index;
  wire [$clog2(ENTRIES+1)-1:0] flight_count;
  wire limit_in_ready;
  wire limit_head_valid;
  wire [INDEX_W-1:0] limit_index;
  wire [$clog2(LIMIT_DEPTH+1)-1:0] limit_count;
  wire end_in_ready;
  wire out_ready;
  wire end_head_valid;
  wire end_head_sent;
  wire [QPN_W-1:0] end_head_qpn;
  wire [$clog2(END_DEPTH+1)-1:0] end_count;

  wire [SLOT_W-1:0] rec_slot = s_pkt_data[PK_SLOT+:SLOT_W];
  wire rec_marker = s_pkt_data[PK_MARKER];
  wire rec_last = s_pkt_data[PK_PIN_REL];
  wire [`BSR_PH_W-1:0] rec_header = s_pkt_data[PK_PH+:`BSR_PH_W];
  wire [23:0] rec_wire_qpn = rec_header[`BSR_PH_QPN];
  wire [QPN_W-1:0] rec_qpn = rec_wire_qpn[QPN_W-1:0];
  wire [12:0] rec_paylen = rec_header[`BSR_PH_PAYLEN];

  // The end queue mirrors the session ends that the item stage has queued, so
  // it never fills. The rest of the record is read by the payload stage.
  wire unused_ok = &{
    1'b0,
    flight_in_ready,
    flight_valid,
    flight_count,
    limit_in_ready,
    limit_head_valid,
    limit_count,
    end_in_ready,
    end_count,
    free_found,
    s_pkt_data,
    rec_header,
    rec_wire_qpn,
    1'b0
  };

  // hold the last record of a burst until its entry and query have room
  wire burst_close = r1_valid_reg && r1_last_reg;
  wire [COUNT_W:0] used_reserved = {1'b0, used_reg} + {{COUNT_W{1'b0}}, burst_close};
  wire last_room = (used_reserved < {1'b0, ENTRIES_COUNT}) && !query_valid_reg && !burst_close;
  wire pkt_open = !sweep_reg && !(s_pkt_valid && rec_last && !last_room);
  wire pkt_fire = s_pkt_valid && m_pkt_ready && pkt_open;

  assign m_pkt_valid = s_pkt_valid && pkt_open;
  assign s_pkt_ready = m_pkt_ready && pkt_open;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(ACC_W)
  ) u_acc_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(acc_wr_en),
      .wr_addr(acc_wr_slot),
      .wr_data(acc_wr_data),
      .rd_en(pkt_fire),
      .rd_addr(rec_slot),
      .rd_data(acc_rd_data)
  );

  // free entry for the next burst
  always @(*) begin
    free_found = 1'b0;
    free_index = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!entry_valid_reg[i]) begin
        free_found = 1'b1;
        free_index = i[INDEX_W-1:0];
      end
    end
  end

  // add the packet to its slot's count, and close the burst on its last record
  always @(*) begin
    acc_old = acc_rd_data;
    if (last_valid_reg && last_slot_reg == r1_slot_reg) begin
      acc_old = last_word_reg;
    end
    acc_sum = {1'b0, acc_old[BYTES_W-1:0]} + {1'b0, r1_add_reg};
    acc_bytes = acc_sum[BYTES_W] ? BYTES_MAX : acc_sum[BYTES_W-1:0];
    acc_qpn = r1_marker_reg ? acc_old[BYTES_W+:QPN_W] : r1_qpn_reg;

    acc_wr_en = r1_valid_reg;
    acc_wr_slot = r1_slot_reg;
    acc_wr_data = {acc_qpn, r1_last_reg ? {BYTES_W{1'b0}} : acc_bytes};
    if (sweep_reg) begin
      acc_wr_en   = 1'b1;
      acc_wr_slot = sweep_slot_reg;
      acc_wr_data = {ACC_W{1'b0}};
    end
  end

  wire burst_query = burst_close && cfg_pace_en;
  wire query_fire = query_valid_reg && m_rate_ready;

  assign m_rate_valid = query_valid_reg;
  assign m_rate_slot  = query_slot_reg;
  assign m_rate_bytes = query_bytes_reg;

  // entries of queries in flight, in query order
  bsr_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ENTRIES)
  ) u_flight (
      .clk(clk),
      .rst(rst),
      .s_valid(query_fire),
      .s_ready(flight_in_ready),
      .s_data(query_index_reg),
      .m_valid(flight_valid),
      .m_ready(s_rate_valid),
      .m_data(flight_index),
      .count(flight_count)
  );

  // entries of queries waiting for the early answer, which comes a few cycles
  // after the query is taken
  bsr_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(LIMIT_DEPTH)
  ) u_limit (
      .clk(clk),
      .rst(rst),
      .s_valid(query_fire),
      .s_ready(limit_in_ready),
      .s_data(query_index_reg),
      .m_valid(limit_head_valid),
      .m_ready(s_rate_limit_valid),
      .m_data(limit_index),
      .count(limit_count)
  );

  wire limit_free = s_rate_limit_valid && !s_rate_limited;

  // Hold a pin release of a slot whose query has not been taken, so that the
  // slot cannot be refilled under the query. An offer already shown is kept.
  wire pin_query = query_valid_reg && s_pin_slot == query_slot_reg;
  wire pin_close = burst_close && s_pin_slot == r1_slot_reg;
  wire pin_hold = s_pin_valid && !pin_offered_reg && (pin_query || pin_close);

  assign m_pin_valid = s_pin_valid && !pin_hold;
  assign s_pin_ready = m_pin_ready && !pin_hold;

  // An end with status more or blocked comes only from a session. An idle
  // end is a session's when its QPN matches the next session end, and
  // otherwise a refused grant.
  wire sess_is_end = s_sess_valid && end_head_valid && (s_sess_status == SESS_MORE ||
      s_sess_status == SESS_BLOCKED || (s_sess_status == SESS_IDLE && s_sess_qpn == end_head_qpn));
  wire sess_needs_entry = sess_is_end && end_head_sent;

  // find the burst entry of the ending QP
  always @(*) begin
    hit = 1'b0;
    hit_index = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (entry_valid_reg[i] && !entry_claimed_reg[i] && entry_qpn_reg[i] == s_sess_qpn) begin
        hit = 1'b1;
        hit_index = i[INDEX_W-1:0];
      end
    end
  end

  // An end whose result is not in yet is parked in its entry, so that the ends
  // behind it go on. A blocked end never waits for its result, because the
  // scheduler does not pace it, and it must not fall behind a later wake.
  wire sess_blocked = s_sess_status == SESS_BLOCKED;
  wire sess_wait = sess_needs_entry && !hit;
  wire sess_park = sess_needs_entry && hit && !sess_blocked && !entry_done_reg[hit_index];

  // ends whose result has come back leave from their entries first
  always @(*) begin
    parked_found = 1'b0;
    parked_index = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (entry_parked_reg[i] && entry_done_reg[i]) begin
        parked_found = 1'b1;
        parked_index = i[INDEX_W-1:0];
      end
    end
  end

  // keep an offer that the output has not taken, as the stream rules require
  reg offer_hold_reg;
  reg offer_parked_reg;
  reg [INDEX_W-1:0] offer_index_reg;
  wire use_parked = offer_hold_reg ? offer_parked_reg : parked_found;
  wire [INDEX_W-1:0] out_index = (offer_hold_reg && offer_parked_reg) ? offer_index_reg : parked_index;
  wire out_offer = use_parked || (s_sess_valid && !sess_wait && !sess_park);

  wire parked_fire = use_parked && out_ready;
  wire sess_pass = s_sess_valid && !sess_wait && !sess_park && !use_parked;
  wire sess_fire = (sess_pass && out_ready) || (s_sess_valid && sess_park);
  wire sess_claim = sess_fire && sess_needs_entry;

  // free an entry once its end has left and no result is due
  wire result_late = s_rate_valid && entry_done_reg[flight_index];
  wire result_hit = s_rate_valid && flight_index == hit_index;
  wire result_parked = s_rate_valid && flight_index == out_index;
  wire release_claim = sess_claim && !sess_park && !(entry_pending_reg[hit_index] && !result_hit);
  wire release_parked = parked_fire && !(entry_pending_reg[out_index] && !result_parked);
  wire release_result = s_rate_valid && entry_claimed_reg[flight_index] && !entry_parked_reg[flight_index];

  // session ends leaving the item stage, in the same order as its queue
  bsr_fifo #(
      .WIDTH(QPN_W + 1),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(end_valid),
      .s_ready(end_in_ready),
      .s_data({end_sent, end_qpn}),
      .m_valid(end_head_valid),
      .m_ready(sess_fire && sess_is_end),
      .m_data({end_head_sent, end_head_qpn}),
      .count(end_count)
  );

  assign s_sess_ready = sess_park || (out_ready && !sess_wait && !use_parked);

  wire sess_paced = sess_needs_entry && !sess_blocked && entry_paced_reg[hit_index];
  wire [TICK_W-1:0] sess_resume = sess_paced ? entry_resume_reg[hit_index] : {TICK_W{1'b0}};

  wire [1:0] parked_status = entry_more_reg[out_index] ? SESS_MORE : SESS_IDLE;
  wire parked_paced = entry_paced_reg[out_index];
  wire [TICK_W-1:0] parked_resume = parked_paced ? entry_resume_reg[out_index] : {TICK_W{1'b0}};
  wire [QPN_W+2+TICK_W:0] out_data = use_parked ?
      {entry_qpn_reg[out_index], parked_status, parked_resume, parked_paced} :
      {s_sess_qpn, s_sess_status, sess_resume, sess_paced};

  // register the ends, which cross to the scheduler's event stage
  bsr_skid #(
      .WIDTH(QPN_W + 2 + TICK_W + 1)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(out_offer),
      .s_ready(out_ready),
      .s_data(out_data),
      .m_valid(m_sess_valid),
      .m_ready(m_sess_ready),
      .m_data({m_sess_qpn, m_sess_status, m_sess_resume, m_sess_paced})
  );

  always @(posedge clk) begin
    r1_marker_reg <= rec_marker;
    r1_last_reg <= rec_last;
    r1_slot_reg <= rec_slot;
    r1_qpn_reg <= rec_qpn;
    r1_add_reg <= rec_marker ? {BYTES_W{1'b0}} : {11'd0, rec_paylen} + PACKET_COST;
    last_slot_reg <= acc_wr_slot;
    last_word_reg <= acc_wr_data;
    if (burst_query) begin
      query_slot_reg  <= r1_slot_reg;
      query_bytes_reg <= acc_bytes;
      query_index_reg <= free_index;
    end
    if (burst_close) begin
      entry_qpn_reg[free_index] <= acc_qpn;
      entry_resume_reg[free_index] <= {TICK_W{1'b0}};
    end
    if (s_rate_valid && !result_late) begin
      entry_resume_reg[flight_index] <= s_rate_resume;
    end
    if (sess_claim && sess_park) begin
      entry_more_reg[hit_index] <= s_sess_status == SESS_MORE;
    end
    offer_parked_reg <= use_parked;
    offer_index_reg  <= out_index;
    if (rst) begin
      sweep_reg <= 1'b1;
      sweep_slot_reg <= {SLOT_W{1'b0}};
      r1_valid_reg <= 1'b0;
      last_valid_reg <= 1'b0;
      query_valid_reg <= 1'b0;
      entry_valid_reg <= {ENTRIES{1'b0}};
      entry_done_reg <= {ENTRIES{1'b0}};
      entry_paced_reg <= {ENTRIES{1'b0}};
      entry_pending_reg <= {ENTRIES{1'b0}};
      entry_claimed_reg <= {ENTRIES{1'b0}};
      entry_parked_reg <= {ENTRIES{1'b0}};
      offer_hold_reg <= 1'b0;
      used_reg <= {COUNT_W{1'b0}};
      pin_offered_reg <= 1'b0;
    end else begin
      if (sweep_reg) begin
        sweep_slot_reg <= sweep_slot_reg + 1'b1;
        if (sweep_slot_reg == LAST_SLOT_INDEX) begin
          sweep_reg <= 1'b0;
        end
      end
      r1_valid_reg   <= pkt_fire;
      last_valid_reg <= acc_wr_en;
      if (burst_query) begin
        query_valid_reg <= 1'b1;
      end else if (query_fire) begin
        query_valid_reg <= 1'b0;
      end

      // open an entry at the burst's last record
      if (burst_close) begin
        entry_valid_reg[free_index] <= 1'b1;
        entry_done_reg[free_index] <= !cfg_pace_en;
        entry_paced_reg[free_index] <= 1'b0;
        entry_pending_reg[free_index] <= cfg_pace_en;
        entry_claimed_reg[free_index] <= 1'b0;
      end

      // complete it from the early answer or the full result
      if (limit_free) begin
        entry_done_reg[limit_index] <= 1'b1;
      end
      if (s_rate_valid) begin
        entry_pending_reg[flight_index] <= 1'b0;
        if (!result_late) begin
          entry_done_reg[flight_index]  <= 1'b1;
          entry_paced_reg[flight_index] <= s_rate_wait != 16'd0;
        end
      end

      // close it when its end is taken, and free it when nothing more is due
      if (sess_claim) begin
        entry_claimed_reg[hit_index] <= 1'b1;
      end
      if (sess_claim && sess_park) begin
        entry_parked_reg[hit_index] <= 1'b1;
      end
      if (parked_fire) begin
        entry_parked_reg[out_index] <= 1'b0;
      end
      if (release_claim) begin
        entry_valid_reg[hit_index] <= 1'b0;
      end
      if (release_parked) begin
        entry_valid_reg[out_index] <= 1'b0;
      end
      if (release_result) begin
        entry_valid_reg[flight_index] <= 1'b0;
      end
      used_reg <= used_reg + {{(COUNT_W - 1) {1'b0}}, burst_close} -
          {{(COUNT_W - 1) {1'b0}}, release_claim} - {{(COUNT_W - 1) {1'b0}}, release_parked} -
          {{(COUNT_W - 1) {1'b0}}, release_result};

      pin_offered_reg <= m_pin_valid && !m_pin_ready;
      offer_hold_reg <= out_offer && !out_ready;
    end
  end

endmodule
