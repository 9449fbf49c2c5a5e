// Completion and event engine

`include "bsr_defs.vh"

module bsr_cq #(
    parameter PAIR_LEVEL = 128
) (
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
    input wire [`BSR_CR_PORTS-1:0] s_cr_valid,
    output wire [`BSR_CR_PORTS-1:0] s_cr_ready,
    input wire [`BSR_CR_PORTS*`BSR_CR_W-1:0] s_cr_data,

    // asynchronous events from other units, reported on EQ 0
    input  wire                           s_event_valid,
    output wire                           s_event_ready,
    input  wire [  `BSR_EVENT_TYPE_W-1:0] s_event_type,
    input  wire [`BSR_EVENT_SOURCE_W-1:0] s_event_source,

    // SRQ limit events of the responder, reported on EQ 0
    input  wire                   s_srq_limit_valid,
    output wire                   s_srq_limit_ready,
    input  wire [`BSR_SRQN_W-1:0] s_srq_limit_srqn,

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

    // CQE, EQE and MSI-X writes, host write client 3
    output wire                      m_wr_req_valid,
    input  wire                      m_wr_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire                      m_wr_req_src,
    output wire [   `BSR_DATA_W-1:0] m_wr_req_data,
    output wire [   `BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [ `BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire                      m_wr_req_release,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,

    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    input  wire                      s_wr_err_valid,
    output wire                      s_wr_err_ready,
    input  wire [   `BSR_WSEQ_W-1:0] s_wr_err_seq,
    input  wire [`BSR_DMA_TAG_W-1:0] s_wr_err_tag,

    // MSI-X table read port, vector masks and pending bits of the register block
    output wire [`BSR_VEC_W-1:0] m_msix_rd_index,
    input wire [`BSR_MSIX_ENTRY_W-1:0] s_msix_rd_data,
    input wire [`BSR_NUM_VEC-1:0] s_msix_mask,
    output wire [`BSR_NUM_VEC-1:0] m_msix_pending,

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
  localparam MAP_DEPTH = 1 << `BSR_WR_WIN_LOG2;
  localparam MAP_AW = $clog2(MAP_DEPTH);
  localparam [`BSR_WSEQ_W-1:0] PAIR_THRESHOLD = PAIR_LEVEL;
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

  // Writes issued and not yet done, from the two write numbers. The compare
  // is a cycle behind the difference, and pairing only needs the trend.
  reg [`BSR_WSEQ_W-1:0] level_reg;
  reg pair_on_reg;

  always @(posedge clk) begin
    if (rst) begin
      level_reg   <= {`BSR_WSEQ_W{1'b0}};
      pair_on_reg <= 1'b0;
    end else begin
      level_reg   <= s_wr_next_seq - s_wr_done_seq;
      pair_on_reg <= level_reg >= PAIR_THRESHOLD;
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
      .DEPTH(4),
      .WAIT_DEPTH(512),
      .WAIT_SOURCES(5'b00011)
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

  // head of the wait queues
  wire in_responder = in_source[1];
  wire [`BSR_SLOT_W-1:0] in_slot = in_data[`BSR_CR_SLOT];
  wire [`BSR_WIRE_QPN_W-1:0] in_wire_qpn = in_data[`BSR_CR_QPN];
  wire [7:0] in_flags = in_data[`BSR_CR_FLAGS];
  wire in_range = in_responder && in_flags[`BSR_CR_FLAG_RANGE];
  wire placement_failed;

  // Mark the receive completion failed and move the QP to ERR, for every
  // responder request whose status is not success. A request with the no-CQE
  // flag reports the error only.
  reg [`BSR_CR_W-1:0] cr_data;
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

  // placement errors wait for the receive requests that cover them
  bsr_cq_perr u_perr (
      .clk(clk),
      .rst(rst),
      .s_perr_valid(s_perr_valid),
      .s_perr_ready(s_perr_ready),
      .s_perr_slot(s_perr_slot),
      .s_perr_seq(s_perr_seq),
      .s_fill_valid(s_fill_valid),
      .s_fill_slot(s_fill_slot),
      .in_responder(in_responder),
      .in_wait(in_data[`BSR_CR_WAIT_EN]),
      .in_slot(in_slot),
      .in_seq(in_data[`BSR_CR_WAIT_SEQ]),
      .in_take(in_take),
      .range_take(range_take),
      .placement_failed(placement_failed)
  );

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
      .pair_on(pair_on_reg),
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
      .wr_addr(s_wr_next_seq[MAP_AW-1:0]),
      .wr_data({wr_kind_reg, wr_number_reg}),
      .rd_en(err_take),
      .rd_addr(s_wr_err_seq[MAP_AW-1:0]),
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
  wire misc_limit = !misc_eq_err && !qperr_event_reg && !s_event_valid && !srq_event_valid &&
      s_srq_limit_valid;
  wire srq_event_ready = misc_srq && misc_ready;

  assign qerr_take = !rst && !qperr_event_reg && !qperr_cmd_reg && qerr_valid;
  assign m_qperr_valid = qperr_cmd_reg && !rst;
  assign m_qperr_qpn = qperr_qpn_reg;
  assign s_event_ready = misc_ext && misc_ready;
  assign s_srq_limit_ready = misc_limit && misc_ready;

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
    end else if (!s_event_valid) begin
      misc_type   = `BSR_EQE_SRQ_LIMIT;
      misc_source = {{(24 - `BSR_SRQN_W) {1'b0}}, s_srq_limit_srqn};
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
      .s_misc_valid(misc_eq_err || qperr_event_reg || s_event_valid || srq_event_valid ||
                    s_srq_limit_valid),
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
      .s_msix_mask(s_msix_mask),
      .m_msix_pending(m_msix_pending),
      .m_msix_valid(msix_valid),
      .m_msix_ready(msix_ready),
      .m_msix_addr(msix_addr),
      .m_msix_data(msix_data),
      .drop_pulse(stat_eqe_drop)
  );

  // flush hand-off, ranges and WQE reads
  bsr_cq_flushes u_flushes (
      .clk(clk),
      .rst(rst),
      .s_flush_valid(s_flush_valid),
      .s_flush_ready(s_flush_ready),
      .s_flush_qpn(s_flush_qpn),
      .s_flush_sq_idx(s_flush_sq_idx),
      .sq_requests_empty(in_empty[0]),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .s_range_valid(s_range_valid),
      .s_range_ready(s_range_ready),
      .s_range_data(s_range_data),
      .s_rq_range_valid(range_take),
      .s_rq_range_ready(range_room),
      .s_rq_range_data(in_data),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_sq_cr_valid(flush_cr_valid),
      .m_sq_cr_ready(flush_cr_ready),
      .m_sq_cr_data(flush_cr_data),
      .sq_cr_drained(in_empty[3]),
      .m_rq_cr_valid(rflush_cr_valid),
      .m_rq_cr_ready(rflush_cr_ready),
      .m_rq_cr_data(rflush_cr_data),
      .rq_cr_drained(in_empty[4]),
      .m_srq_event_valid(srq_event_valid),
      .m_srq_event_ready(srq_event_ready),
      .m_srq_event_qpn(srq_event_qpn)
  );

  assign s_cqreq_ready = 1'b0;
  assign m_pin_valid = 1'b0;
  assign m_pin_slot = {`BSR_SLOT_W{1'b0}};

  wire unused_ok = &{1'b0, tw_index[15:CQN_W], db_target[15:CQN_W], s_cqreq_valid, s_cqreq_data,
      m_pin_ready, s_wr_err_tag, s_wr_err_seq[`BSR_WSEQ_W-1:MAP_AW], in_source[4:2], in_source[0],
      in_empty[2:1], qerr_count, in_flags, in_wire_qpn[`BSR_WIRE_QPN_W-1:QPN_W], 1'b0};

endmodule
