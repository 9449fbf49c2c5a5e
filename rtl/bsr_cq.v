// Completion and event engine

`include "bsr_defs.vh"

module bsr_cq (
    input wire clk,
    input wire rst,

    // CQ and EQ table writes, CQ and EQ doorbells
    input  wire                 s_tw_valid,
    output wire                 s_tw_ready,
    input  wire [`BSR_TW_W-1:0] s_tw_data,

    input  wire                 s_db_valid,
    output wire                 s_db_ready,
    input  wire [`BSR_DB_W-1:0] s_db_data,

    // completion requests: 0 requester, 1 responder, 2 flush
    input  wire [            2:0] s_cr_valid,
    output wire [            2:0] s_cr_ready,
    input  wire [3*`BSR_CR_W-1:0] s_cr_data,

    // asynchronous events from other units, reported on EQ 0
    input  wire        s_event_valid,
    output wire        s_event_ready,
    input  wire [ 7:0] s_event_type,
    input  wire [23:0] s_event_source,

    // QP errors, reported on EQ 0 and passed to the cache as a state change
    input  wire                  s_qperr_valid,
    output wire                  s_qperr_ready,
    input  wire [`BSR_QPN_W-1:0] s_qperr_qpn,
    output wire                  m_qperr_valid,
    input  wire                  m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn,

    // send-queue flush requests and their context lookups
    input  wire                  s_flush_valid,
    output wire                  s_flush_ready,
    input  wire [`BSR_QPN_W-1:0] s_flush_qpn,
    input  wire [`BSR_IDX_W-1:0] s_flush_sq_idx,

    output wire                 m_local_valid,
    input  wire                 m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,

    input  wire                 s_range_valid,
    output wire                 s_range_ready,
    input  wire [`BSR_FR_W-1:0] s_range_data,

    // placement write errors of the responder, by slot
    input  wire                   s_perr_valid,
    output wire                   s_perr_ready,
    input  wire [`BSR_SLOT_W-1:0] s_perr_slot,
    input  wire [`BSR_WSEQ_W-1:0] s_perr_seq,

    // context fills, watched for slot reuse
    input wire                   s_fill_valid,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,

    input  wire                 s_cqreq_valid,
    output wire                 s_cqreq_ready,
    input  wire [`BSR_CI_W-1:0] s_cqreq_data,

    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // SQ and RQ flush WQE reads, host read client 7
    output wire                     m_rd_req_valid,
    input  wire                     m_rd_req_ready,
    output wire [  `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [              7:0] m_rd_req_tag,

    input wire                   s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [            7:0] s_rd_tag,
    input wire                   s_rd_last,
    input wire                   s_rd_err,

    // CQE, EQE and MSI-X writes, host write client 3
    output wire                     m_wr_req_valid,
    input  wire                     m_wr_req_ready,
    output wire [  `BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire                     m_wr_req_src,
    output wire [  `BSR_DATA_W-1:0] m_wr_req_data,
    output wire [  `BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire                     m_wr_req_release,
    output wire [              7:0] m_wr_req_tag,

    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    input  wire                   s_wr_err_valid,
    output wire                   s_wr_err_ready,
    input  wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,
    input  wire [            7:0] s_wr_err_tag,

    // MSI-X table read port of the register block
    output wire [`BSR_VEC_W-1:0] m_msix_rd_index,
    input  wire [         127:0] s_msix_rd_data,

    // statistics
    output reg  stat_cqe,
    output reg  stat_eqe,
    output reg  stat_msix,
    output wire stat_cqe_drop,
    output wire stat_eqe_drop
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam DATA_W = `BSR_DATA_W;
  localparam CQN_W = `BSR_CQN_W;
  localparam EQN_W = `BSR_EQN_W;
  localparam VEC_W = `BSR_VEC_W;
  localparam QPN_W = `BSR_QPN_W;
  localparam MAP_DEPTH = 256;
  localparam MAP_W = 2 + CQN_W;

  // Event type for a failed EQE write. It is not yet in the shared header.
  localparam [7:0] EQE_EQ_ERROR = 8'd6;

  // write kinds
  localparam [1:0] KIND_CQE = 2'd0;
  localparam [1:0] KIND_EQE = 2'd1;
  localparam [1:0] KIND_MSIX = 2'd2;

  localparam [`BSR_PKTLEN_W-1:0] EQE_LEN = `BSR_EQE_BYTES;
  localparam [`BSR_PKTLEN_W-1:0] MSIX_LEN = 4;

  // split table writes and doorbells by queue kind
  wire tw_cq = s_tw_data[`BSR_TW_TABLE] == `BSR_TBL_CQ;
  wire tw_eq = s_tw_data[`BSR_TW_TABLE] == `BSR_TBL_EQ;
  wire [15:0] tw_index = s_tw_data[`BSR_TW_INDEX];
  wire [255:0] tw_entry = s_tw_data[`BSR_TW_DATA];
  wire ring_tw_ready;
  wire eq_tw_ready;

  assign s_tw_ready = tw_cq ? ring_tw_ready : (tw_eq ? eq_tw_ready : !rst);

  wire db_cq = s_db_data[`BSR_DB_KIND] == `BSR_DB_CQ;
  wire [15:0] db_target = s_db_data[`BSR_DB_TARGET];
  wire [1:0] db_arm = s_db_data[`BSR_DB_ARM];
  wire ring_db_ready;
  wire eq_db_ready;

  assign s_db_ready = db_cq ? ring_db_ready : eq_db_ready;

  // A done number one cycle old only holds requests back a cycle longer, and
  // it keeps the port off the path into the CQ table read.
  reg [`BSR_WSEQ_W-1:0] done_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_seq_reg <= {`BSR_WSEQ_W{1'b0}};
    end else begin
      done_seq_reg <= s_wr_done_seq;
    end
  end

  // completion requests wait for their data
  wire in_valid;
  wire in_ready;
  wire [`BSR_CR_W-1:0] in_data;
  wire [4:0] in_source;
  wire [4:0] in_empty;
  wire flush_cr_valid;
  wire flush_cr_ready;
  wire [`BSR_CR_W-1:0] flush_cr_data;
  wire rflush_cr_valid;
  wire rflush_cr_ready;
  wire [`BSR_CR_W-1:0] rflush_cr_data;
  wire [4:0] cr_ready_all;
  wire range_room;

  bsr_cq_in #(
      .SOURCES(5),
      .DEPTH  (4)
  ) u_in (
      .clk(clk),
      .rst(rst),
      .s_cr_valid({rflush_cr_valid, flush_cr_valid, s_cr_valid}),
      .s_cr_ready(cr_ready_all),
      .s_cr_data({rflush_cr_data, flush_cr_data, s_cr_data}),
      .s_wr_done_seq(done_seq_reg),
      .range_ready(range_room),
      .m_cr_valid(in_valid),
      .m_cr_ready(in_ready),
      .m_cr_data(in_data),
      .m_cr_source(in_source),
      .m_empty(in_empty)
  );

  assign s_cr_ready = cr_ready_all[2:0];
  assign flush_cr_ready = cr_ready_all[3];
  assign rflush_cr_ready = cr_ready_all[4];

  // Placement errors wait here for the receive requests that cover them. One entry per slot
  // holds the first and the last failed write number, and ready is low while no entry is free,
  // so an error is held back rather than lost.
  localparam PERR_N = 8;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam SLOT_W = `BSR_SLOT_W;

  reg [PERR_N-1:0] perr_valid_reg;
  reg [SLOT_W*PERR_N-1:0] perr_slot_reg;
  reg [SEQ_W*PERR_N-1:0] perr_first_reg;
  reg [SEQ_W*PERR_N-1:0] perr_last_reg;
  reg [PERR_N-1:0] perr_hit;
  reg [PERR_N-1:0] perr_done;
  reg [PERR_N-1:0] perr_same;
  reg [PERR_N-1:0] perr_free;
  reg [PERR_N-1:0] perr_later;
  reg [SEQ_W-1:0] perr_gap;
  reg [SEQ_W-1:0] perr_tail_gap;
  reg [SEQ_W-1:0] perr_new_gap;
  integer e;

  wire in_responder = in_source[1];
  wire [SLOT_W-1:0] in_slot = in_data[`BSR_CR_SLOT];
  wire [`BSR_WIRE_QPN_W-1:0] in_wire_qpn = in_data[`BSR_CR_QPN];
  wire [7:0] in_flags = in_data[`BSR_CR_FLAGS];
  wire [SEQ_W-1:0] in_seq = in_data[`BSR_CR_WAIT_SEQ];
  wire in_range = in_responder && in_flags[`BSR_CR_FLAG_RANGE];

  // A request of the slot at or after the first failed write is marked. It frees the entry
  // when it also covers the last one, or else moves the first past its own number.
  always @(*) begin
    perr_hit = {PERR_N{1'b0}};
    perr_done = {PERR_N{1'b0}};
    perr_free = {PERR_N{1'b0}};
    perr_gap = {SEQ_W{1'b0}};
    perr_tail_gap = {SEQ_W{1'b0}};
    for (e = 0; e < PERR_N; e = e + 1) begin
      perr_gap = in_seq - perr_first_reg[e*SEQ_W+:SEQ_W];
      perr_tail_gap = in_seq - perr_last_reg[e*SEQ_W+:SEQ_W];
      if (perr_valid_reg[e] && in_responder && in_data[`BSR_CR_WAIT_EN] &&
          perr_slot_reg[e*SLOT_W+:SLOT_W] == in_slot && !perr_gap[SEQ_W-1]) begin
        perr_hit[e]  = 1'b1;
        perr_done[e] = !perr_tail_gap[SEQ_W-1];
      end
      perr_new_gap  = s_perr_seq - perr_last_reg[e*SEQ_W+:SEQ_W];
      perr_later[e] = !perr_new_gap[SEQ_W-1];
    end
    for (e = PERR_N - 1; e >= 0; e = e - 1) begin
      if (!perr_valid_reg[e]) begin
        perr_free = {PERR_N{1'b0}};
        perr_free[e] = 1'b1;
      end
    end
  end

  // Mark the receive completion failed and move the QP to ERR, for every
  // responder request whose status is not success. A request with the no-CQE
  // flag reports the error only.
  reg [`BSR_CR_W-1:0] cr_data;
  wire placement_failed = |perr_hit;
  wire no_cqe = in_flags[`BSR_CR_FLAG_NO_CQE];

  always @(*) begin
    cr_data = in_data;
    if (placement_failed && in_data[`BSR_CR_STATUS] == `BSR_ST_SUCCESS) begin
      cr_data[`BSR_CR_STATUS] = `BSR_ST_LOC_QP_OP_ERR;
    end
  end

  // receive flush ranges go to the RQ flush engine in the order of the responder's requests
  wire resp_error = in_responder && !in_range && cr_data[`BSR_CR_STATUS] != `BSR_ST_SUCCESS;
  wire qerr_room;
  wire in_go = !resp_error || qerr_room;
  wire cr_valid = in_valid && !in_range && in_go && !(in_responder && no_cqe);
  wire cr_ready;
  wire in_take = in_valid && in_ready;
  wire resp_error_push = in_take && resp_error;
  wire range_take = in_take && in_range;

  assign in_ready = in_range ? range_room : in_go && (cr_ready || (in_responder && no_cqe));

  // A fill of the slot or its flush ends an entry that no request took, so the next QP in the
  // slot does not inherit it.
  // An error of a slot whose entry ends in the same cycle takes a new entry.
  reg [PERR_N-1:0] perr_end;
  wire perr_take = s_perr_valid && s_perr_ready;
  wire perr_merge = |perr_same;

  always @(*) begin
    for (e = 0; e < PERR_N; e = e + 1) begin
      perr_end[e] = (s_fill_valid && perr_slot_reg[e*SLOT_W+:SLOT_W] == s_fill_slot) ||
          (range_take && perr_slot_reg[e*SLOT_W+:SLOT_W] == in_slot) ||
          (in_take && perr_done[e]);
      perr_same[e] = perr_valid_reg[e] && !perr_end[e] &&
          perr_slot_reg[e*SLOT_W+:SLOT_W] == s_perr_slot;
    end
  end

  assign s_perr_ready = !rst && perr_free != {PERR_N{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      perr_valid_reg <= {PERR_N{1'b0}};
    end else begin
      perr_valid_reg <= (perr_valid_reg & ~perr_end) |
          ((perr_take && !perr_merge) ? perr_free : {PERR_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < PERR_N; e = e + 1) begin
      if (perr_take && !perr_merge && perr_free[e]) begin
        perr_slot_reg[e*SLOT_W+:SLOT_W] <= s_perr_slot;
        perr_first_reg[e*SEQ_W+:SEQ_W]  <= s_perr_seq;
        perr_last_reg[e*SEQ_W+:SEQ_W]   <= s_perr_seq;
      end else begin
        if (in_take && perr_hit[e]) begin
          perr_first_reg[e*SEQ_W+:SEQ_W] <= in_seq + 1'b1;
        end
        if (perr_take && perr_same[e] && perr_later[e]) begin
          perr_last_reg[e*SEQ_W+:SEQ_W] <= s_perr_seq;
        end
      end
    end
  end

  // CQ table and CQEs
  wire cqerr_valid;
  wire cqerr_ready;
  wire [CQN_W-1:0] cqerr_cqn;
  wire cqe_valid;
  wire cqe_ready;
  wire [ADDR_W-1:0] cqe_addr;
  wire [DATA_W-1:0] cqe_data;
  wire [`BSR_PKTLEN_W-1:0] cqe_len;
  wire cqe_pulse;
  wire [CQN_W-1:0] cqe_cqn;
  wire cqe_event;
  wire [EQN_W-1:0] cqe_eqn;
  wire ring_ev_valid;
  wire ring_ev_ready;
  wire [7:0] ring_ev_type;
  wire [23:0] ring_ev_source;
  wire [EQN_W-1:0] ring_ev_eqn;

  bsr_cq_ring u_ring (
      .clk(clk),
      .rst(rst),
      .s_tw_valid(s_tw_valid && tw_cq),
      .s_tw_ready(ring_tw_ready),
      .s_tw_cqn(tw_index[CQN_W-1:0]),
      .s_tw_entry(tw_entry),
      .s_err_valid(cqerr_valid),
      .s_err_ready(cqerr_ready),
      .s_err_cqn(cqerr_cqn),
      .s_db_valid(s_db_valid && db_cq),
      .s_db_ready(ring_db_ready),
      .s_db_cqn(db_target[CQN_W-1:0]),
      .s_db_consumer(s_db_data[`BSR_DB_VALUE]),
      .s_db_arm(db_arm),
      .s_cr_valid(cr_valid),
      .s_cr_ready(cr_ready),
      .s_cr_data(cr_data),
      .m_cqe_valid(cqe_valid),
      .m_cqe_ready(cqe_ready),
      .m_cqe_addr(cqe_addr),
      .m_cqe_data(cqe_data),
      .m_cqe_len(cqe_len),
      .m_cqe_cqn(cqe_cqn),
      .m_cqe_event(cqe_event),
      .m_cqe_eqn(cqe_eqn),
      .m_event_valid(ring_ev_valid),
      .m_event_ready(ring_ev_ready),
      .m_event_type(ring_ev_type),
      .m_event_source(ring_ev_source),
      .m_event_eqn(ring_ev_eqn),
      .drop_pulse(stat_cqe_drop),
      .cqe_pulse(cqe_pulse)
  );

  // write issue
  reg wr_valid_reg;
  reg [1:0] wr_kind_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [DATA_W-1:0] wr_data_reg;
  reg [`BSR_PKTLEN_W-1:0] wr_length_reg;
  reg [CQN_W-1:0] wr_number_reg;
  reg wr_follow_reg;
  reg [EQN_W-1:0] wr_eqn_reg;
  reg [VEC_W-1:0] wr_vec_reg;
  wire wr_fire = wr_valid_reg && m_wr_req_ready;
  wire wr_free = !wr_valid_reg || m_wr_req_ready;

  wire eqe_valid;
  wire eqe_ready;
  wire [ADDR_W-1:0] eqe_addr;
  wire [DATA_W-1:0] eqe_data;
  wire [EQN_W-1:0] eqe_eqn;
  wire eqe_msix;
  wire [VEC_W-1:0] eqe_vec;
  wire msix_valid;
  wire msix_ready;
  wire [ADDR_W-1:0] msix_addr;
  wire [DATA_W-1:0] msix_data;
  wire fire_ready;
  wire irq_ready;

  // A write that starts an event or interrupt is loaded only while its queue
  // has room, because that queue is filled at the write's handshake.
  wire fire_room = fire_ready && !(wr_valid_reg && wr_follow_reg && (wr_kind_reg == KIND_CQE));
  wire irq_room = irq_ready && !(wr_valid_reg && wr_follow_reg && (wr_kind_reg == KIND_EQE));
  wire pick_msix = msix_valid;
  wire pick_eqe = !pick_msix && eqe_valid && (!eqe_msix || irq_room);
  wire pick_cqe = !pick_msix && !eqe_valid && cqe_valid && (!cqe_event || fire_room);
  wire wr_load = wr_free && (pick_msix || pick_eqe || pick_cqe);

  assign msix_ready = wr_free && pick_msix;
  assign eqe_ready  = wr_free && pick_eqe;
  assign cqe_ready  = wr_free && pick_cqe;

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg <= 1'b0;
    end else if (wr_free) begin
      wr_valid_reg <= wr_load;
    end
  end

  always @(posedge clk) begin
    if (wr_load) begin
      if (pick_msix) begin
        wr_kind_reg   <= KIND_MSIX;
        wr_addr_reg   <= msix_addr;
        wr_data_reg   <= msix_data;
        wr_number_reg <= {CQN_W{1'b0}};
        wr_follow_reg <= 1'b0;
      end else if (pick_eqe) begin
        wr_kind_reg   <= KIND_EQE;
        wr_addr_reg   <= eqe_addr;
        wr_data_reg   <= eqe_data;
        wr_number_reg <= {{(CQN_W - EQN_W) {1'b0}}, eqe_eqn};
        wr_follow_reg <= eqe_msix;
      end else begin
        wr_kind_reg   <= KIND_CQE;
        wr_addr_reg   <= cqe_addr;
        wr_data_reg   <= cqe_data;
        wr_length_reg <= cqe_len;
        wr_number_reg <= cqe_cqn;
        wr_follow_reg <= cqe_event;
      end
      wr_eqn_reg <= cqe_eqn;
      wr_vec_reg <= eqe_vec;
    end
  end

  assign m_wr_req_valid = wr_valid_reg && !rst;
  assign m_wr_req_addr = wr_addr_reg;
  assign m_wr_req_len = (wr_kind_reg == KIND_CQE) ? wr_length_reg :
      ((wr_kind_reg == KIND_EQE) ? EQE_LEN : MSIX_LEN);
  assign m_wr_req_src = 1'b0;
  assign m_wr_req_data = wr_data_reg;
  assign m_wr_req_ring = {`BSR_BUF_AW{1'b0}};
  assign m_wr_req_handle = {`BSR_HANDLE_W{1'b0}};
  assign m_wr_req_release = 1'b0;
  assign m_wr_req_tag = {6'd0, wr_kind_reg};

  always @(posedge clk) begin
    if (rst) begin
      stat_cqe  <= 1'b0;
      stat_eqe  <= 1'b0;
      stat_msix <= 1'b0;
    end else begin
      stat_cqe  <= cqe_pulse;
      stat_eqe  <= wr_fire && (wr_kind_reg == KIND_EQE);
      stat_msix <= wr_fire && (wr_kind_reg == KIND_MSIX);
    end
  end

  // owner of each write number still in the host window
  wire [MAP_W-1:0] map_rd_data;
  wire err_take = s_wr_err_valid && s_wr_err_ready;

  bsr_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_W)
  ) u_owner_map (
      .clk(clk),
      .rst(rst),
      .wr_en(wr_fire),
      .wr_addr(s_wr_next_seq[7:0]),
      .wr_data({wr_kind_reg, wr_number_reg}),
      .rd_en(err_take),
      .rd_addr(s_wr_err_seq[7:0]),
      .rd_data(map_rd_data)
  );

  // write errors: the CQ or EQ enters error and EQ 0 hears of it
  localparam [1:0] ERR_IDLE = 2'd0;
  localparam [1:0] ERR_LOOK = 2'd1;
  localparam [1:0] ERR_CQ = 2'd2;
  localparam [1:0] ERR_EQ = 2'd3;

  reg [1:0] err_state_reg;
  reg [CQN_W-1:0] err_number_reg;
  wire [1:0] err_kind = map_rd_data[MAP_W-1-:2];
  wire misc_eq_err = err_state_reg == ERR_EQ;
  wire misc_ready;

  assign s_wr_err_ready = !rst && (err_state_reg == ERR_IDLE);
  assign cqerr_valid = err_state_reg == ERR_CQ;
  assign cqerr_cqn = err_number_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_state_reg <= ERR_IDLE;
    end else begin
      case (err_state_reg)
        ERR_IDLE: begin
          if (err_take) begin
            err_state_reg <= ERR_LOOK;
          end
        end
        ERR_LOOK: begin
          if (err_kind == KIND_CQE) begin
            err_state_reg <= ERR_CQ;
          end else if (err_kind == KIND_EQE) begin
            err_state_reg <= ERR_EQ;
          end else begin
            err_state_reg <= ERR_IDLE;
          end
        end
        ERR_CQ: begin
          if (cqerr_ready) begin
            err_state_reg <= ERR_IDLE;
          end
        end
        default: begin
          if (misc_ready) begin
            err_state_reg <= ERR_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (err_state_reg == ERR_LOOK) begin
      err_number_reg <= map_rd_data[CQN_W-1:0];
    end
  end

  // QP errors of the requester and the responder queue up here
  wire [2:0] qerr_count;
  wire qerr_valid;
  wire [QPN_W-1:0] qerr_qpn;
  wire qerr_take;

  bsr_fifo #(
      .WIDTH(QPN_W),
      .DEPTH(4)
  ) u_qerr (
      .clk(clk),
      .rst(rst),
      .s_valid(resp_error_push || (s_qperr_valid && s_qperr_ready)),
      .s_ready(qerr_room),
      .s_data(resp_error_push ? in_wire_qpn[QPN_W-1:0] : s_qperr_qpn),
      .m_valid(qerr_valid),
      .m_ready(qerr_take),
      .m_data(qerr_qpn),
      .count(qerr_count)
  );

  assign s_qperr_ready = !rst && qerr_room && !resp_error_push;

  // QP errors: an event and a state change, each taken on its own
  reg qperr_event_reg;
  reg qperr_cmd_reg;
  reg [QPN_W-1:0] qperr_qpn_reg;
  wire srq_event_valid;
  wire [QPN_W-1:0] srq_event_qpn;
  wire misc_qperr = !misc_eq_err && qperr_event_reg;
  wire misc_ext = !misc_eq_err && !qperr_event_reg && s_event_valid;
  wire misc_srq = !misc_eq_err && !qperr_event_reg && !s_event_valid && srq_event_valid;
  wire srq_event_ready = misc_srq && misc_ready;

  assign qerr_take = !rst && !qperr_event_reg && !qperr_cmd_reg && qerr_valid;
  assign m_qperr_valid = qperr_cmd_reg && !rst;
  assign m_qperr_qpn = qperr_qpn_reg;
  assign s_event_ready = misc_ext && misc_ready;

  always @(posedge clk) begin
    if (rst) begin
      qperr_event_reg <= 1'b0;
      qperr_cmd_reg   <= 1'b0;
    end else if (qerr_take) begin
      qperr_event_reg <= 1'b1;
      qperr_cmd_reg   <= 1'b1;
    end else begin
      if (misc_qperr && misc_ready) begin
        qperr_event_reg <= 1'b0;
      end
      if (m_qperr_ready) begin
        qperr_cmd_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (qerr_take) begin
      qperr_qpn_reg <= qerr_qpn;
    end
  end

  reg [ 7:0] misc_type;
  reg [23:0] misc_source;

  always @(*) begin
    if (misc_eq_err) begin
      misc_type   = EQE_EQ_ERROR;
      misc_source = {{(24 - CQN_W) {1'b0}}, err_number_reg};
    end else if (qperr_event_reg) begin
      misc_type   = `BSR_EQE_QP_FATAL;
      misc_source = {{(24 - QPN_W) {1'b0}}, qperr_qpn_reg};
    end else if (!s_event_valid && srq_event_valid) begin
      misc_type   = `BSR_EQE_SRQ_LAST_WQE;
      misc_source = {{(24 - QPN_W) {1'b0}}, srq_event_qpn};
    end else begin
      misc_type   = s_event_type;
      misc_source = s_event_source;
    end
  end

  // event queues and interrupts
  bsr_cq_eq u_eq (
      .clk(clk),
      .rst(rst),
      .s_tw_valid(s_tw_valid && tw_eq),
      .s_tw_ready(eq_tw_ready),
      .s_tw_eqn(tw_index[EQN_W-1:0]),
      .s_tw_entry(tw_entry),
      .s_db_valid(s_db_valid && !db_cq),
      .s_db_ready(eq_db_ready),
      .s_db_eqn(db_target[EQN_W-1:0]),
      .s_db_consumer(s_db_data[`BSR_DB_VALUE]),
      .s_db_arm(db_arm[0]),
      .err_valid((err_state_reg == ERR_LOOK) && (err_kind == KIND_EQE)),
      .err_eqn(map_rd_data[EQN_W-1:0]),
      .s_fire_valid(wr_fire && wr_follow_reg && (wr_kind_reg == KIND_CQE)),
      .s_fire_ready(fire_ready),
      .s_fire_eqn(wr_eqn_reg),
      .s_fire_cqn(wr_number_reg),
      .s_fire_seq(s_wr_next_seq),
      .s_ring_valid(ring_ev_valid),
      .s_ring_ready(ring_ev_ready),
      .s_ring_type(ring_ev_type),
      .s_ring_source(ring_ev_source),
      .s_ring_eqn(ring_ev_eqn),
      .s_misc_valid(misc_eq_err || qperr_event_reg || s_event_valid || srq_event_valid),
      .s_misc_ready(misc_ready),
      .s_misc_type(misc_type),
      .s_misc_source(misc_source),
      .s_wr_done_seq(done_seq_reg),
      .m_eqe_valid(eqe_valid),
      .m_eqe_ready(eqe_ready),
      .m_eqe_addr(eqe_addr),
      .m_eqe_data(eqe_data),
      .m_eqe_eqn(eqe_eqn),
      .m_eqe_msix(eqe_msix),
      .m_eqe_vec(eqe_vec),
      .s_irq_valid(wr_fire && wr_follow_reg && (wr_kind_reg == KIND_EQE)),
      .s_irq_ready(irq_ready),
      .s_irq_vec(wr_vec_reg),
      .s_irq_seq(s_wr_next_seq),
      .m_msix_rd_index(m_msix_rd_index),
      .s_msix_rd_data(s_msix_rd_data),
      .m_msix_valid(msix_valid),
      .m_msix_ready(msix_ready),
      .m_msix_addr(msix_addr),
      .m_msix_data(msix_data),
      .drop_pulse(stat_eqe_drop)
  );

  // Hand the flush index to requester transmit, which owns the SQ ring. The
  // hand-off waits until the requester queue is empty, so the flush CQEs
  // cannot pass the error CQEs sent ahead of it.
  reg local_valid_reg;
  reg [QPN_W-1:0] local_qpn_reg;
  reg [`BSR_IDX_W-1:0] local_index_reg;

  assign s_flush_ready = !rst && (!local_valid_reg || m_local_ready) && in_empty[0];

  always @(posedge clk) begin
    if (rst) begin
      local_valid_reg <= 1'b0;
    end else if (s_flush_valid && s_flush_ready) begin
      local_valid_reg <= 1'b1;
    end else if (m_local_ready) begin
      local_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_flush_valid && s_flush_ready) begin
      local_qpn_reg   <= s_flush_qpn;
      local_index_reg <= s_flush_sq_idx;
    end
  end

  assign m_local_valid = local_valid_reg && !rst;
  assign m_local_data[`BSR_LI_KIND] = `BSR_LK_FLUSH;
  assign m_local_data[`BSR_LI_QPN] = local_qpn_reg;
  assign m_local_data[`BSR_LI_BODY] = {{(`BSR_LI_BODY_W - `BSR_IDX_W) {1'b0}}, local_index_reg};

  // The two flush engines share read client 7, and the tag routes the data back. A request
  // that waits keeps the port until it is taken.
  localparam [7:0] TAG_SQ = 8'd0;
  localparam [7:0] TAG_RQ = 8'd1;

  wire sq_rd_valid;
  wire sq_rd_ready;
  wire [ADDR_W-1:0] sq_rd_addr;
  wire [`BSR_PKTLEN_W-1:0] sq_rd_len;
  wire [7:0] sq_rd_tag;
  wire rq_rd_valid;
  wire rq_rd_ready;
  wire [ADDR_W-1:0] rq_rd_addr;
  wire [`BSR_PKTLEN_W-1:0] rq_rd_len;
  wire [7:0] rq_rd_tag;
  reg rd_hold_reg;
  reg rd_hold_rq_reg;
  wire rd_pick_rq = rd_hold_reg ? rd_hold_rq_reg : (!sq_rd_valid && rq_rd_valid);

  always @(posedge clk) begin
    if (rst) begin
      rd_hold_reg <= 1'b0;
    end else begin
      rd_hold_reg <= m_rd_req_valid && !m_rd_req_ready;
    end
  end

  always @(posedge clk) begin
    rd_hold_rq_reg <= rd_pick_rq;
  end

  assign m_rd_req_valid = rd_pick_rq ? rq_rd_valid : sq_rd_valid;
  assign m_rd_req_addr = rd_pick_rq ? rq_rd_addr : sq_rd_addr;
  assign m_rd_req_len = rd_pick_rq ? rq_rd_len : sq_rd_len;
  assign m_rd_req_tag = rd_pick_rq ? TAG_RQ : TAG_SQ;
  assign sq_rd_ready = m_rd_req_ready && !rd_pick_rq;
  assign rq_rd_ready = m_rd_req_ready && rd_pick_rq;

  // SQ flush WQE reads and their completions
  wire sq_event_valid;
  wire [QPN_W-1:0] sq_event_qpn;

  bsr_cq_flush #(
      .RECEIVE(0)
  ) u_flush (
      .clk(clk),
      .rst(rst),
      .s_range_valid(s_range_valid),
      .s_range_ready(s_range_ready),
      .s_range_data(s_range_data),
      .s_range_bound(1'b0),
      .s_range_bound_wr_id(64'd0),
      .s_range_bound_idx({`BSR_IDX_W{1'b0}}),
      .s_range_srq(1'b0),
      .m_rd_req_valid(sq_rd_valid),
      .m_rd_req_ready(sq_rd_ready),
      .m_rd_req_addr(sq_rd_addr),
      .m_rd_req_len(sq_rd_len),
      .m_rd_req_tag(sq_rd_tag),
      .s_rd_valid(s_rd_valid && s_rd_tag == TAG_SQ),
      .s_rd_data(s_rd_data),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_cr_valid(flush_cr_valid),
      .m_cr_ready(flush_cr_ready),
      .m_cr_data(flush_cr_data),
      .cr_drained(in_empty[3]),
      .m_event_valid(sq_event_valid),
      .m_event_ready(1'b0),
      .m_event_qpn(sq_event_qpn)
  );

  // Receive flush ranges leave the responder's request stream into a queue of their own, so
  // the receive completions behind a range wait only while the queue is full.
  localparam RANGE_W = `BSR_FR_W + 1 + 64 + `BSR_IDX_W + 1;

  wire [`BSR_FR_W-1:0] range_in;
  wire rq_range_valid;
  wire rq_range_ready;
  wire [RANGE_W-1:0] rq_range_word;
  wire [`BSR_FR_W-1:0] rq_range;
  wire rq_range_bound;
  wire [63:0] rq_range_wr_id;
  wire [`BSR_IDX_W-1:0] rq_range_idx;
  wire rq_range_srq;
  wire [2:0] range_count;

  assign range_in[`BSR_FR_QPN]   = in_data[`BSR_RR_QPN];
  assign range_in[`BSR_FR_CQN]   = in_data[`BSR_RR_CQN];
  assign range_in[`BSR_FR_BASE]  = in_data[`BSR_RR_BASE];
  assign range_in[`BSR_FR_LOG]   = in_data[`BSR_RR_LOG];
  assign range_in[`BSR_FR_FIRST] = in_data[`BSR_RR_FIRST];
  assign range_in[`BSR_FR_END]   = in_data[`BSR_RR_END];

  bsr_fifo #(
      .WIDTH(RANGE_W),
      .DEPTH(4)
  ) u_range_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(range_take),
      .s_ready(range_room),
      .s_data({
        in_data[`BSR_RR_SRQ],
        in_data[`BSR_RR_BOUND_IDX],
        in_data[`BSR_RR_BOUND_WR_ID],
        in_data[`BSR_RR_BOUND],
        range_in
      }),
      .m_valid(rq_range_valid),
      .m_ready(rq_range_ready),
      .m_data(rq_range_word),
      .count(range_count)
  );

  assign {rq_range_srq, rq_range_idx, rq_range_wr_id, rq_range_bound, rq_range} = rq_range_word;

  bsr_cq_flush #(
      .RECEIVE(1)
  ) u_rflush (
      .clk(clk),
      .rst(rst),
      .s_range_valid(rq_range_valid),
      .s_range_ready(rq_range_ready),
      .s_range_data(rq_range),
      .s_range_bound(rq_range_bound),
      .s_range_bound_wr_id(rq_range_wr_id),
      .s_range_bound_idx(rq_range_idx),
      .s_range_srq(rq_range_srq),
      .m_rd_req_valid(rq_rd_valid),
      .m_rd_req_ready(rq_rd_ready),
      .m_rd_req_addr(rq_rd_addr),
      .m_rd_req_len(rq_rd_len),
      .m_rd_req_tag(rq_rd_tag),
      .s_rd_valid(s_rd_valid && s_rd_tag == TAG_RQ),
      .s_rd_data(s_rd_data),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_cr_valid(rflush_cr_valid),
      .m_cr_ready(rflush_cr_ready),
      .m_cr_data(rflush_cr_data),
      .cr_drained(in_empty[4]),
      .m_event_valid(srq_event_valid),
      .m_event_ready(srq_event_ready),
      .m_event_qpn(srq_event_qpn)
  );

  assign s_cqreq_ready = 1'b0;
  assign m_pin_valid = 1'b0;
  assign m_pin_slot = {`BSR_SLOT_W{1'b0}};

  wire unused_ok = &{1'b0, tw_index[15:CQN_W], db_target[15:CQN_W], s_cqreq_valid, s_cqreq_data,
      m_pin_ready, s_wr_err_tag, s_wr_err_seq[15:8], in_source[4:2], in_source[0], in_empty[2:1],
      qerr_count, perr_gap, perr_tail_gap, in_flags, in_wire_qpn[`BSR_WIRE_QPN_W-1:QPN_W],
      sq_rd_tag, rq_rd_tag, sq_event_valid, sq_event_qpn, range_count, 1'b0};

endmodule
