// Responder response ordering and ACK coalescing

`include "bsr_defs.vh"

module bsr_resp_rd #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter SEQ_TABLE_LOG2 = 8
) (
    input wire clk,
    input wire rst,
    input wire [7:0] cfg_ack_coalesce,

    // responses from the receive side
    input wire s_rsp_valid,
    output wire s_rsp_ready,
    input wire [1:0] s_rsp_kind,
    input wire [`BSR_SLOT_W-1:0] s_rsp_slot,
    input wire [`BSR_QPN_W-1:0] s_rsp_qpn,
    input wire s_rsp_pin,
    input wire [`BSR_PSN_W-1:0] s_rsp_psn,
    input wire [`BSR_MSN_W-1:0] s_rsp_msn,
    input wire [7:0] s_rsp_syn,
    input wire s_rsp_ack_now,
    input wire [`BSR_WSEQ_W-1:0] s_rsp_wait_seq,
    input wire [7:0] s_rsp_opcode,
    input wire [`BSR_ADDR_W-1:0] s_rsp_va,
    input wire [`BSR_KEY_W-1:0] s_rsp_rkey,
    input wire [`BSR_LEN_W-1:0] s_rsp_len,
    input wire [63:0] s_rsp_swap,
    input wire [63:0] s_rsp_cmp,

    // placement write numbers and errors
    input wire s_wnote_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wnote_seq,
    input wire [`BSR_SLOT_W-1:0] s_wnote_slot,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,
    input wire [7:0] s_wr_err_tag,
    output wire m_perr_valid,
    output wire [`BSR_SLOT_W-1:0] m_perr_slot,
    output wire [`BSR_WSEQ_W-1:0] m_perr_seq,

    // slice fill and writeback
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input wire [`BSR_CTX_W-1:0] s_fill_data,
    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [8*`BSR_SLICE_RSP_BYTES-1:0] s_wb_data,

    // transmit descriptors
    output wire m_td_valid,
    input wire m_td_ready,
    output wire [`BSR_TD_W-1:0] m_td_data,

    // pin release
    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // statistics
    output wire stat_nak_seq,
    output wire stat_rnr,
    output wire stat_nak_err
);

  localparam SLICE_W = 8 * `BSR_SLICE_RSP_BYTES;
  localparam SLOT_W = `BSR_SLOT_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam MSN_W = `BSR_MSN_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam OUT_DEPTH = 4;
  localparam IN_FLIGHT = 3;

  // response kinds from the receive side
  localparam [1:0] RK_ACK = 2'd0;
  localparam [1:0] RK_NAK = 2'd1;

  // event kinds
  localparam [1:0] EV_RSP = 2'd0;
  localparam [1:0] EV_LEAVE = 2'd1;
  localparam [1:0] EV_ERR = 2'd2;

  // slice fields
  localparam F_VALID = 0;
  localparam F_NAK = 1;
  localparam F_SYN = 2;
  localparam F_PSN = 10;
  localparam F_MSN = 34;
  localparam F_SEQ = 58;
  localparam L_VALID = 74;
  localparam L_ELIG = 75;
  localparam L_NAK = 76;
  localparam L_SYN = 77;
  localparam L_PSN = 85;
  localparam L_MSN = 109;
  localparam L_SEQ = 133;
  localparam L_COUNT = 149;
  localparam PIN_HELD = 157;
  localparam ERR = 158;
  localparam ERR_SEQ = 159;

  localparam [7:0] SYN_ACK = {`BSR_SYN_ACK, `BSR_CREDIT_INVALID};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};
  localparam [7:0] SYN_NAK_SEQ = {`BSR_SYN_NAK, `BSR_NAK_PSN_SEQ};

  localparam [1:0] MT_IDLE = 2'd0;
  localparam [1:0] MT_READ = 2'd1;
  localparam [1:0] MT_DONE = 2'd2;

  // write number to slot table
  wire [SLOT_W-1:0] err_slot;
  reg err_pend_reg;
  wire err_take;

  bsr_ram_1r1w #(
      .DEPTH(1 << SEQ_TABLE_LOG2),
      .WIDTH(SLOT_W)
  ) u_seq_table (
      .clk(clk),
      .rst(rst),
      .wr_en(s_wnote_valid),
      .wr_addr(s_wnote_seq[SEQ_TABLE_LOG2-1:0]),
      .wr_data(s_wnote_slot),
      .rd_en(s_wr_err_valid && !err_pend_reg),
      .rd_addr(s_wr_err_seq[SEQ_TABLE_LOG2-1:0]),
      .rd_data(err_slot)
  );

  always @(posedge clk) begin
    if (rst) begin
      err_pend_reg <= 1'b0;
    end else if (err_take) begin
      err_pend_reg <= 1'b0;
    end else if (s_wr_err_valid) begin
      err_pend_reg <= 1'b1;
    end
  end

  // fenced snapshots in the order they were fenced
  wire fence_valid;
  wire fence_ready;
  wire [SLOT_W+SEQ_W-1:0] fence_head;
  wire fence_push;
  wire [SLOT_W+SEQ_W-1:0] fence_in;
  wire [SLOT_W-1:0] fence_slot = fence_head[SLOT_W+SEQ_W-1:SEQ_W];
  wire [SEQ_W-1:0] fence_seq = fence_head[SEQ_W-1:0];
  wire [SEQ_W-1:0] fence_gap = s_wr_done_seq - fence_seq;
  wire fence_due = fence_valid && fence_gap != {SEQ_W{1'b0}} && !fence_gap[SEQ_W-1];

  bsr_fifo_ram #(
      .WIDTH(SLOT_W + SEQ_W),
      .DEPTH(NUM_SLOTS)
  ) u_fence_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(fence_push),
      .s_ready(),
      .s_data(fence_in),
      .m_valid(fence_valid),
      .m_ready(fence_ready),
      .m_data(fence_head),
      .count()
  );

  // output queues
  wire [$clog2(OUT_DEPTH+1)-1:0] td_count;
  wire [$clog2(OUT_DEPTH+1)-1:0] pin_count;
  wire room = td_count <= OUT_DEPTH - IN_FLIGHT && pin_count <= OUT_DEPTH - IN_FLIGHT;

  // choose the next event
  reg [1:0] fill_state_reg;
  reg [1:0] wb_state_reg;
  wire maint_busy = s_fill_valid || s_wb_valid;
  wire admit_open = room && !maint_busy && !rst;
  assign err_take = admit_open && err_pend_reg && s_wr_err_valid;
  wire take_leave = admit_open && !err_take && fence_due;
  wire take_rsp = admit_open && !err_take && !fence_due && s_rsp_valid;
  wire admit = err_take || take_leave || take_rsp;

  assign s_wr_err_ready = err_take;
  assign m_perr_valid = err_take;
  assign m_perr_slot = err_slot;
  assign m_perr_seq = s_wr_err_seq;
  assign fence_ready = take_leave;
  assign s_rsp_ready = take_rsp;

  wire [1:0] s0_kind = err_take ? EV_ERR : take_leave ? EV_LEAVE : EV_RSP;
  wire [SLOT_W-1:0] s0_slot = err_take ? err_slot : take_leave ? fence_slot : s_rsp_slot;
  wire [SEQ_W-1:0] s0_seq = err_take ? s_wr_err_seq : s_rsp_wait_seq;

  // stage registers
  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [SEQ_W-1:0] s1_seq_reg;
  reg [1:0] s1_rsp_kind_reg;
  reg s1_pin_reg;
  reg [PSN_W-1:0] s1_psn_reg;
  reg [MSN_W-1:0] s1_msn_reg;
  reg [7:0] s1_syn_reg;
  reg s1_ack_now_reg;

  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [SEQ_W-1:0] s2_seq_reg;
  reg [1:0] s2_rsp_kind_reg;
  reg s2_pin_reg;
  reg [PSN_W-1:0] s2_psn_reg;
  reg [MSN_W-1:0] s2_msn_reg;
  reg [7:0] s2_syn_reg;
  reg s2_ack_now_reg;
  reg [SLICE_W-1:0] s2_slice_reg;

  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [SLICE_W-1:0] wr_data_reg;
  reg [SLICE_W-1:0] wb_data_reg;

  reg slice_we;
  reg [SLICE_W-1:0] slice_next;

  // slice RAM
  wire pipe_empty = !s1_valid_reg && !s2_valid_reg;
  wire fill_do = s_fill_valid && fill_state_reg == MT_IDLE && pipe_empty;
  // A fill already written no longer holds off a writeback of another slot;
  // other owners may take the two in the opposite order.
  wire fill_pending = s_fill_valid && fill_state_reg != MT_DONE;
  wire wb_read = s_wb_valid && !fill_pending && wb_state_reg == MT_IDLE && pipe_empty;
  wire ram_we = fill_do || (s2_valid_reg && slice_we);
  wire [SLOT_W-1:0] ram_wslot = fill_do ? s_fill_slot : s2_slot_reg;
  wire [SLICE_W-1:0] ram_wdata = fill_do ? s_fill_data[`BSR_CB_RSP_SLICE] : slice_next;
  wire [SLICE_W-1:0] ram_rdata;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(SLICE_W)
  ) u_slice_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ram_we),
      .wr_addr(ram_wslot),
      .wr_data(ram_wdata),
      .rd_en(admit || wb_read),
      .rd_addr(wb_read ? s_wb_slot : s0_slot),
      .rd_data(ram_rdata)
  );

  // same-slot bypass
  wire [SLICE_W-1:0] s1_slice = (wr_valid_reg && wr_slot_reg == s1_slot_reg) ? wr_data_reg :
      ram_rdata;
  wire [SLICE_W-1:0] s1_slice_next = (s2_valid_reg && slice_we && s2_slot_reg == s1_slot_reg) ?
      slice_next : s1_slice;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= admit;
      s2_valid_reg <= s1_valid_reg;
      wr_valid_reg <= ram_we;
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      s1_kind_reg <= s0_kind;
      s1_slot_reg <= s0_slot;
      s1_seq_reg <= s0_seq;
      s1_rsp_kind_reg <= s_rsp_kind;
      s1_pin_reg <= s_rsp_pin && take_rsp;
      s1_psn_reg <= s_rsp_psn;
      s1_msn_reg <= s_rsp_msn;
      s1_syn_reg <= s_rsp_syn;
      s1_ack_now_reg <= s_rsp_ack_now;
    end
    if (s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_slot_reg <= s1_slot_reg;
      s2_seq_reg <= s1_seq_reg;
      s2_rsp_kind_reg <= s1_rsp_kind_reg;
      s2_pin_reg <= s1_pin_reg;
      s2_psn_reg <= s1_psn_reg;
      s2_msn_reg <= s1_msn_reg;
      s2_syn_reg <= s1_syn_reg;
      s2_ack_now_reg <= s1_ack_now_reg;
      s2_slice_reg <= s1_slice_next;
    end
    wr_slot_reg <= ram_wslot;
    wr_data_reg <= ram_wdata;
  end

  // execute stage
  wire [SLICE_W-1:0] sl = s2_slice_reg;
  wire f_valid = sl[F_VALID];
  wire f_nak = sl[F_NAK];
  wire [7:0] f_syn = sl[F_SYN+:8];
  wire [PSN_W-1:0] f_psn = sl[F_PSN+:PSN_W];
  wire [MSN_W-1:0] f_msn = sl[F_MSN+:MSN_W];
  wire [SEQ_W-1:0] f_seq = sl[F_SEQ+:SEQ_W];
  wire l_valid = sl[L_VALID];
  wire l_nak = sl[L_NAK];
  wire [PSN_W-1:0] l_psn = sl[L_PSN+:PSN_W];
  wire [7:0] l_count = sl[L_COUNT+:8];
  wire pin_held = sl[PIN_HELD];
  wire err = sl[ERR];
  wire [SEQ_W-1:0] err_seq = sl[ERR_SEQ+:SEQ_W];

  wire [SEQ_W-1:0] err_gap = f_seq - err_seq;
  wire err_covered = err && !err_gap[SEQ_W-1];
  wire [PSN_W-1:0] psn_gap = s2_psn_reg - l_psn;
  wire ack_behind_nak = l_valid && l_nak && psn_gap[PSN_W-1];
  wire [7:0] count_inc = l_valid ? l_count + 1'b1 : 8'd1;
  wire count_reached = count_inc >= cfg_ack_coalesce;

  reg td_push;
  reg [7:0] td_syn;
  reg td_pin_rel;
  reg pin_push;
  reg fence_push_c;
  reg [SEQ_W-1:0] fence_push_seq;
  reg promote;
  reg pending;

  always @(*) begin
    slice_we = 1'b0;
    slice_next = sl;
    td_push = 1'b0;
    td_syn = SYN_ACK;
    td_pin_rel = 1'b0;
    pin_push = 1'b0;
    fence_push_c = 1'b0;
    fence_push_seq = sl[L_SEQ+:SEQ_W];
    promote = 1'b0;
    pending = 1'b0;

    if (s2_valid_reg) begin
      slice_we = 1'b1;
      case (s2_kind_reg)
        EV_ERR: begin
          // keep the first failed write
          if (!err) begin
            slice_next[ERR] = 1'b1;
            slice_next[ERR_SEQ+:SEQ_W] = s2_seq_reg;
          end
        end

        EV_LEAVE: begin
          td_push = 1'b1;
          td_syn = err_covered ? SYN_REM_OP : f_nak ? f_syn : SYN_ACK;
          slice_next[F_VALID] = 1'b0;
          promote = l_valid;
          pending = l_valid;
          if (!pending && pin_held) begin
            td_pin_rel = 1'b1;
            slice_next[PIN_HELD] = 1'b0;
          end
        end

        default: begin
          // update the latest snapshot
          if (s2_rsp_kind_reg == RK_NAK) begin
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = 1'b1;
            slice_next[L_NAK] = 1'b1;
            slice_next[L_SYN+:8] = s2_syn_reg;
            slice_next[L_PSN+:PSN_W] = s2_psn_reg;
            slice_next[L_MSN+:MSN_W] = s2_msn_reg;
            slice_next[L_SEQ+:SEQ_W] = s2_seq_reg;
            slice_next[L_COUNT+:8] = 8'd0;
          end else if (s2_rsp_kind_reg == RK_ACK && !ack_behind_nak) begin
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = sl[L_ELIG] && l_valid || s2_ack_now_reg || count_reached;
            slice_next[L_NAK] = 1'b0;
            slice_next[L_PSN+:PSN_W] = s2_psn_reg;
            slice_next[L_MSN+:MSN_W] = s2_msn_reg;
            slice_next[L_SEQ+:SEQ_W] = s2_seq_reg;
            slice_next[L_COUNT+:8] = count_inc;
          end
          fence_push_seq = slice_next[L_SEQ+:SEQ_W];
          promote = !f_valid && slice_next[L_VALID] && slice_next[L_ELIG];
          pending = f_valid || slice_next[L_VALID];

          // keep one pin while anything is pending
          if (s2_pin_reg) begin
            if (pin_held || !pending) begin
              pin_push = 1'b1;
            end else begin
              slice_next[PIN_HELD] = 1'b1;
            end
          end
        end
      endcase

      // fence the latest snapshot
      if (promote) begin
        fence_push_c = 1'b1;
        slice_next[F_VALID] = 1'b1;
        slice_next[F_NAK] = slice_next[L_NAK];
        slice_next[F_SYN+:8] = slice_next[L_SYN+:8];
        slice_next[F_PSN+:PSN_W] = slice_next[L_PSN+:PSN_W];
        slice_next[F_MSN+:MSN_W] = slice_next[L_MSN+:MSN_W];
        slice_next[F_SEQ+:SEQ_W] = slice_next[L_SEQ+:SEQ_W];
        slice_next[L_VALID] = 1'b0;
        slice_next[L_ELIG] = 1'b0;
        slice_next[L_COUNT+:8] = 8'd0;
      end
    end
  end

  assign fence_push = fence_push_c;
  assign fence_in   = {s2_slot_reg, fence_push_seq};

  // transmit descriptor
  wire [`BSR_TD_W-1:0] td_in;

  assign td_in[`BSR_PH_OPCODE] = `BSR_OP_ACK;
  assign td_in[`BSR_PH_PSN] = f_psn;
  assign td_in[`BSR_PH_ACKREQ] = 1'b0;
  assign td_in[`BSR_PH_SE] = 1'b0;
  assign td_in[`BSR_PH_PADCNT] = 2'd0;
  assign td_in[`BSR_PH_BECN] = 1'b0;
  assign td_in[`BSR_PH_QPN] = {`BSR_WIRE_QPN_W{1'b0}};
  assign td_in[`BSR_PH_IMM] = 32'd0;
  assign td_in[`BSR_PH_SYN] = td_syn;
  assign td_in[`BSR_PH_MSN] = f_msn;
  assign td_in[`BSR_PH_VA] = {`BSR_ADDR_W{1'b0}};
  assign td_in[`BSR_PH_RKEY] = {`BSR_KEY_W{1'b0}};
  assign td_in[`BSR_PH_DMALEN] = {`BSR_LEN_W{1'b0}};
  assign td_in[`BSR_PH_SWAP] = 64'd0;
  assign td_in[`BSR_PH_CMP] = 64'd0;
  assign td_in[`BSR_PH_PAYLEN] = {`BSR_PKTLEN_W{1'b0}};
  assign td_in[`BSR_PH_PAYOFF] = 17'd0;
  assign td_in[`BSR_TD_SLOT] = s2_slot_reg;
  assign td_in[`BSR_TD_PIN_REL] = td_pin_rel;

  bsr_fifo #(
      .WIDTH(`BSR_TD_W),
      .DEPTH(OUT_DEPTH)
  ) u_td_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(td_push),
      .s_ready(),
      .s_data(td_in),
      .m_valid(m_td_valid),
      .m_ready(m_td_ready),
      .m_data(m_td_data),
      .count(td_count)
  );

  bsr_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OUT_DEPTH)
  ) u_pin_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(),
      .s_data(s2_slot_reg),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  assign stat_nak_seq = td_push && td_syn == SYN_NAK_SEQ;
  assign stat_rnr = td_push && td_syn[7:5] == `BSR_SYN_RNR;
  assign stat_nak_err = td_push && td_syn[7:5] == `BSR_SYN_NAK && td_syn != SYN_NAK_SEQ;

  // fill handshake
  always @(posedge clk) begin
    if (rst) begin
      fill_state_reg <= MT_IDLE;
    end else if (!s_fill_valid) begin
      fill_state_reg <= MT_IDLE;
    end else if (fill_do) begin
      fill_state_reg <= MT_DONE;
    end
  end

  assign s_fill_ready = fill_state_reg == MT_DONE;

  // writeback read
  always @(posedge clk) begin
    if (rst) begin
      wb_state_reg <= MT_IDLE;
    end else begin
      case (wb_state_reg)
        MT_IDLE: begin
          if (wb_read) begin
            wb_state_reg <= MT_READ;
          end
        end
        MT_READ: begin
          wb_state_reg <= MT_DONE;
        end
        default: begin
          if (!s_wb_valid) begin
            wb_state_reg <= MT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wb_state_reg == MT_READ) begin
      wb_data_reg <= ram_rdata;
    end
  end

  assign s_wb_ready = wb_state_reg == MT_DONE && s_wb_valid;
  assign s_wb_data  = wb_data_reg;

endmodule
