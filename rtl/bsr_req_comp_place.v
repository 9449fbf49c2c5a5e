// Requester read and atomic placement

`include "bsr_defs.vh"

module bsr_req_comp_place #(
    parameter JOB_DEPTH  = 4,
    parameter DONE_DEPTH = 16
) (
    input wire clk,
    input wire rst,

    input wire s_job_valid,
    input wire [`BSR_SLOT_W-1:0] s_job_slot,
    input wire [`BSR_QPN_W-1:0] s_job_qpn,
    input wire [`BSR_PSN_W-1:0] s_job_psn,
    input wire [`BSR_RC_OPCODE_W-1:0] s_job_opcode,
    input wire s_job_atomic,
    input wire s_job_ring,
    input wire s_job_restart,
    input wire [`BSR_PSN_W-1:0] s_job_first,
    input wire [`BSR_PSN_W-1:0] s_job_last,
    input wire [`BSR_LEN_W-1:0] s_job_len,
    input wire [`BSR_ADDR_W-1:0] s_job_laddr,
    input wire [`BSR_KEY_W-1:0] s_job_lkey,
    input wire [`BSR_PD_W-1:0] s_job_pd,
    input wire [`BSR_RC_PMTU_W-1:0] s_job_pmtu,
    input wire [`BSR_HANDLE_W-1:0] s_job_handle,
    input wire [`BSR_BUF_AW-1:0] s_job_payoff,
    input wire [`BSR_PKTLEN_W-1:0] s_job_paylen,
    input wire [`BSR_RC_ORIG_W-1:0] s_job_orig,
    output wire [$clog2(JOB_DEPTH+1)-1:0] job_count,

    output wire m_mchk_valid,
    input wire m_mchk_ready,
    output wire [`BSR_KEY_W-1:0] m_mchk_key,
    output wire [`BSR_PD_W-1:0] m_mchk_pd,
    output wire [`BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [`BSR_LEN_W-1:0] m_mchk_len,
    output wire [`BSR_QPN_W-1:0] m_mchk_qpn,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RC_PAGE_LEFT_W-1:0] s_mres_page_left,

    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    output wire s_wr_err_ready,
    input wire [`BSR_WSEQ_W-1:0] s_wr_err_seq,

    output wire m_ev_valid,
    input wire m_ev_ready,
    output wire [`BSR_CI_W-1:0] m_ev_data
);

  // placement outcome carried by the event
  localparam [1:0] PS_OK = 2'd0;
  localparam [1:0] PS_PROT = 2'd1;
  localparam [1:0] PS_HOST = 2'd2;
  localparam [1:0] PS_BAD = 2'd3;

  // event item fields, inside the item body
  localparam EV_PSN = 0;
  localparam EV_STATUS = 24;
  localparam EV_LAST = 26;
  localparam EV_RELEASE = 27;
  localparam [`BSR_LK_W-1:0] KIND_PLACED = 4'hE;

  // sequencer states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INDEX = 4'd1;
  localparam [3:0] ST_OFFSET = 4'd2;
  localparam [3:0] ST_SUM_LOW = 4'd3;
  localparam [3:0] ST_SUM_HIGH = 4'd4;
  localparam [3:0] ST_CHECK = 4'd5;
  localparam [3:0] ST_RESULT = 4'd6;
  localparam [3:0] ST_WRITE = 4'd7;
  localparam [3:0] ST_NEXT_VA = 4'd8;
  localparam [3:0] ST_CHECK2 = 4'd9;
  localparam [3:0] ST_RESULT2 = 4'd10;
  localparam [3:0] ST_WRITE2 = 4'd11;
  localparam [3:0] ST_FINISH = 4'd12;

  localparam JOB_W = `BSR_SLOT_W + `BSR_QPN_W + 3 * `BSR_PSN_W + 8 + 3 + `BSR_LEN_W +
      `BSR_ADDR_W + `BSR_KEY_W + `BSR_PD_W + 3 + `BSR_HANDLE_W + `BSR_BUF_AW +
      `BSR_PKTLEN_W + 64;
  localparam DONE_W = `BSR_SLOT_W + `BSR_QPN_W + `BSR_PSN_W + 2 + 1 + 1 + `BSR_HANDLE_W + 1 +
      16 + 16;

  function [31:0] pmtu_offset;
    input [`BSR_PSN_W-1:0] packets;
    input [2:0] pmtu;
    begin
      case (pmtu)
        `BSR_PMTU_256: pmtu_offset = {packets, 8'd0};
        `BSR_PMTU_512: pmtu_offset = {packets[22:0], 9'd0};
        `BSR_PMTU_1024: pmtu_offset = {packets[21:0], 10'd0};
        `BSR_PMTU_2048: pmtu_offset = {packets[20:0], 11'd0};
        default: pmtu_offset = {packets[19:0], 12'd0};
      endcase
    end
  endfunction

  function [12:0] pmtu_bytes;
    input [2:0] pmtu;
    begin
      case (pmtu)
        `BSR_PMTU_256: pmtu_bytes = 13'd256;
        `BSR_PMTU_512: pmtu_bytes = 13'd512;
        `BSR_PMTU_1024: pmtu_bytes = 13'd1024;
        `BSR_PMTU_2048: pmtu_bytes = 13'd2048;
        default: pmtu_bytes = 13'd4096;
      endcase
    end
  endfunction

  // job queue
  wire job_valid;
  wire job_pop;
  wire [JOB_W-1:0] job_word;
  wire unused_job_ready;

  bsr_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_job_valid),
      .s_ready(unused_job_ready),
      .s_data({
        s_job_orig,
        s_job_paylen,
        s_job_payoff,
        s_job_handle,
        s_job_pmtu,
        s_job_pd,
        s_job_lkey,
        s_job_laddr,
        s_job_len,
        s_job_restart,
        s_job_ring,
        s_job_atomic,
        s_job_opcode,
        s_job_last,
        s_job_first,
        s_job_psn,
        s_job_qpn,
        s_job_slot
      }),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data(job_word),
      .count(job_count)
  );

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // job under work
  reg [`BSR_SLOT_W-1:0] slot_reg;
  reg [`BSR_QPN_W-1:0] qpn_reg;
  reg [`BSR_PSN_W-1:0] psn_reg;
  reg [`BSR_PSN_W-1:0] first_reg;
  reg [`BSR_PSN_W-1:0] last_reg;
  reg [7:0] opcode_reg;
  reg atomic_reg;
  reg ring_reg;
  reg restart_reg;
  reg [`BSR_LEN_W-1:0] len_reg;
  reg [`BSR_ADDR_W-1:0] laddr_reg;
  reg [`BSR_KEY_W-1:0] lkey_reg;
  reg [`BSR_PD_W-1:0] pd_reg;
  reg [2:0] pmtu_reg;
  reg [`BSR_HANDLE_W-1:0] handle_reg;
  reg [`BSR_BUF_AW-1:0] payoff_reg;
  reg [`BSR_PKTLEN_W-1:0] paylen_reg;
  reg [63:0] orig_reg;

  // derived values, one step per state
  reg [`BSR_PSN_W-1:0] index_reg;
  reg is_first_reg;
  reg is_last_reg;
  reg [31:0] offset_reg;
  reg [32:0] va_low_reg;
  reg [31:0] remain_reg;
  reg [`BSR_ADDR_W-1:0] va_reg;
  reg [`BSR_PKTLEN_W-1:0] part_reg;
  reg two_reg;
  reg [`BSR_ADDR_W-1:0] iova_reg;
  reg [15:0] seq_first_reg;
  reg [1:0] result_reg;
  reg wrote_reg;

  wire [`BSR_PKTLEN_W-1:0] write_len = atomic_reg ? 13'd8 : paylen_reg;
  wire [7:0] fit_opcode = is_first_reg ?
      (is_last_reg ? `BSR_OP_READ_RESP_ONLY : `BSR_OP_READ_RESP_FIRST) :
      (is_last_reg ? `BSR_OP_READ_RESP_LAST : `BSR_OP_READ_RESP_MIDDLE);
  // A Read restarted inside its range is answered First or Only at the
  // restart PSN, so either opcode also fits the first response after a gap.
  wire [7:0] restart_opcode = is_last_reg ? `BSR_OP_READ_RESP_ONLY : `BSR_OP_READ_RESP_FIRST;
  wire read_fits = (opcode_reg == fit_opcode) || (restart_reg && (opcode_reg == restart_opcode));
  wire opcode_fits = atomic_reg ? (opcode_reg == `BSR_OP_ATOMIC_ACK) : read_fits;
  wire [31:0] due_len = is_last_reg ? remain_reg : {19'd0, pmtu_bytes(pmtu_reg)};
  wire len_fits = atomic_reg || ({19'd0, paylen_reg} == due_len);
  wire nothing_to_write = !atomic_reg && (paylen_reg == {`BSR_PKTLEN_W{1'b0}});
  wire misaligned = atomic_reg && (laddr_reg[2:0] != 3'd0);
  wire refused = !opcode_fits || !len_fits || misaligned;

  // room to the end of the page and of the 4 KB block
  wire [12:0] block_room = 13'd4096 - {1'b0, s_mres_iova[11:0]};
  wire [21:0] room = (s_mres_page_left < {9'd0, block_room}) ? s_mres_page_left : {9'd0, block_room};
  wire split = {9'd0, write_len} > room;

  // done queue
  reg done_push;
  reg [1:0] done_status;
  reg done_wrote;
  reg [15:0] done_seq_end;
  wire done_valid;
  wire done_pop;
  wire [DONE_W-1:0] done_word;
  wire [$clog2(DONE_DEPTH+1)-1:0] done_count;
  wire unused_done_ready;
  wire done_room = done_count < DONE_DEPTH;

  // host write request
  wire write_state = (state_reg == ST_WRITE) || (state_reg == ST_WRITE2);
  wire write_final = (state_reg == ST_WRITE2) || !two_reg;
  wire write_go = write_state && (!write_final || done_room);
  wire write_fire = write_go && m_wr_req_ready;
  wire [`BSR_PKTLEN_W-1:0] write_part = (state_reg == ST_WRITE2) ? write_len - part_reg :
      (two_reg ? part_reg : write_len);
  wire [`BSR_BUF_AW-1:0] write_ring = (state_reg == ST_WRITE2) ?
      payoff_reg + {{(`BSR_BUF_AW - `BSR_PKTLEN_W) {1'b0}}, part_reg} : payoff_reg;
  wire [$clog2(`BSR_KEEP_W)-1:0] write_lane = iova_reg[$clog2(`BSR_KEEP_W)-1:0];

  assign m_wr_req_valid = write_go;
  assign m_wr_req_addr = iova_reg;
  assign m_wr_req_len = write_part;
  assign m_wr_req_src = !atomic_reg;
  assign m_wr_req_data = {{(`BSR_DATA_W - 64) {1'b0}}, orig_reg} << {write_lane, 3'd0};
  assign m_wr_req_ring = write_ring;
  assign m_wr_req_handle = handle_reg;
  assign m_wr_req_release = ring_reg && write_final;

  // memory check request
  wire check_state = (state_reg == ST_CHECK) || (state_reg == ST_CHECK2);
  assign m_mchk_valid = check_state;
  assign m_mchk_key = lkey_reg;
  assign m_mchk_pd = pd_reg;
  assign m_mchk_access = 4'b0001 << `BSR_ACC_LOCAL_WRITE;
  assign m_mchk_va = va_reg;
  assign m_mchk_len = (state_reg == ST_CHECK2) ? {19'd0, write_len - part_reg} : {19'd0, write_len};
  assign m_mchk_qpn = qpn_reg;
  assign s_mres_ready = (state_reg == ST_RESULT) || (state_reg == ST_RESULT2);

  wire result_fire = s_mres_valid && s_mres_ready;
  wire result_ok = s_mres_status == `BSR_MCHK_OK;

  assign job_pop = (state_reg == ST_IDLE) && job_valid;

  // step the job through check and write
  always @(*) begin
    state_next = state_reg;
    done_push = 1'b0;
    done_status = PS_OK;
    done_wrote = 1'b0;
    done_seq_end = s_wr_next_seq + 1'b1;
    case (state_reg)
      ST_IDLE: begin
        if (job_valid) begin
          state_next = ST_INDEX;
        end
      end
      ST_INDEX: state_next = ST_OFFSET;
      ST_OFFSET: state_next = ST_SUM_LOW;
      ST_SUM_LOW: state_next = ST_SUM_HIGH;
      ST_SUM_HIGH: begin
        if (refused || nothing_to_write) begin
          state_next = ST_FINISH;
        end else begin
          state_next = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (m_mchk_ready) begin
          state_next = ST_RESULT;
        end
      end
      ST_RESULT: begin
        if (result_fire) begin
          state_next = result_ok ? ST_WRITE : ST_FINISH;
        end
      end
      ST_WRITE: begin
        if (write_fire) begin
          if (two_reg) begin
            state_next = ST_NEXT_VA;
          end else begin
            state_next   = ST_IDLE;
            done_push    = 1'b1;
            done_wrote   = 1'b1;
            done_seq_end = s_wr_next_seq + 1'b1;
          end
        end
      end
      ST_NEXT_VA: state_next = ST_CHECK2;
      ST_CHECK2: begin
        if (m_mchk_ready) begin
          state_next = ST_RESULT2;
        end
      end
      ST_RESULT2: begin
        if (result_fire) begin
          state_next = result_ok ? ST_WRITE2 : ST_FINISH;
        end
      end
      ST_WRITE2: begin
        if (write_fire) begin
          state_next   = ST_IDLE;
          done_push    = 1'b1;
          done_wrote   = 1'b1;
          done_seq_end = s_wr_next_seq + 1'b1;
        end
      end
      ST_FINISH: begin
        if (done_room) begin
          state_next   = ST_IDLE;
          done_push    = 1'b1;
          done_status  = result_reg;
          done_wrote   = wrote_reg;
          done_seq_end = seq_first_reg + 1'b1;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // job fields and the values derived from them
  always @(posedge clk) begin
    if (job_pop) begin
      {orig_reg, paylen_reg, payoff_reg, handle_reg, pmtu_reg, pd_reg, lkey_reg, laddr_reg,
       len_reg, restart_reg, ring_reg, atomic_reg, opcode_reg, last_reg, first_reg, psn_reg,
       qpn_reg, slot_reg} <= job_word;
      wrote_reg <= 1'b0;
      result_reg <= PS_OK;
      seq_first_reg <= s_wr_next_seq;
      two_reg <= 1'b0;
    end
    if (state_reg == ST_INDEX) begin
      index_reg <= psn_reg - first_reg;
      is_first_reg <= psn_reg == first_reg;
      is_last_reg <= psn_reg == last_reg;
    end
    if (state_reg == ST_OFFSET) begin
      offset_reg <= pmtu_offset(index_reg, pmtu_reg);
    end
    if (state_reg == ST_SUM_LOW) begin
      va_low_reg <= {1'b0, laddr_reg[31:0]} + {1'b0, offset_reg};
      remain_reg <= len_reg - offset_reg;
    end
    if (state_reg == ST_SUM_HIGH) begin
      va_reg <= {laddr_reg[63:32] + {31'd0, va_low_reg[32]}, va_low_reg[31:0]};
      if (!opcode_fits || !len_fits) begin
        result_reg <= PS_BAD;
      end else if (misaligned) begin
        result_reg <= PS_PROT;
      end
    end
    if (result_fire) begin
      iova_reg <= s_mres_iova;
      if (!result_ok) begin
        result_reg <= PS_PROT;
      end
      if (state_reg == ST_RESULT) begin
        two_reg  <= split;
        part_reg <= split ? room[`BSR_PKTLEN_W-1:0] : write_len;
      end
    end
    if (write_fire && (state_reg == ST_WRITE)) begin
      seq_first_reg <= s_wr_next_seq;
      wrote_reg <= 1'b1;
    end
    if (state_reg == ST_NEXT_VA) begin
      va_reg <= va_reg + {{(`BSR_ADDR_W - `BSR_PKTLEN_W) {1'b0}}, part_reg};
    end
  end

  // writes wait here for their B responses, in issue order
  bsr_fifo_ram #(
      .WIDTH(DONE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(done_push),
      .s_ready(unused_done_ready),
      .s_data({
        (state_reg == ST_FINISH) ? seq_first_reg : (two_reg ? seq_first_reg : s_wr_next_seq),
        done_seq_end,
        ring_reg && (state_reg == ST_FINISH),
        handle_reg,
        done_wrote,
        is_last_reg,
        done_status,
        psn_reg,
        qpn_reg,
        slot_reg
      }),
      .m_valid(done_valid),
      .m_ready(done_pop),
      .m_data(done_word),
      .count(done_count)
  );

  wire [`BSR_SLOT_W-1:0] head_slot = done_word[0+:`BSR_SLOT_W];
  wire [ `BSR_QPN_W-1:0] head_qpn = done_word[`BSR_SLOT_W+:`BSR_QPN_W];
  localparam HD_PSN = `BSR_SLOT_W + `BSR_QPN_W;
  localparam HD_STATUS = HD_PSN + `BSR_PSN_W;
  localparam HD_LAST = HD_STATUS + 2;
  localparam HD_WROTE = HD_LAST + 1;
  localparam HD_HANDLE = HD_WROTE + 1;
  localparam HD_RELEASE = HD_HANDLE + `BSR_HANDLE_W;
  localparam HD_SEQ_END = HD_RELEASE + 1;
  localparam HD_SEQ_FIRST = HD_SEQ_END + 16;
  wire [`BSR_PSN_W-1:0] head_psn = done_word[HD_PSN+:`BSR_PSN_W];
  wire [1:0] head_status = done_word[HD_STATUS+:2];
  wire head_last = done_word[HD_LAST];
  wire head_wrote = done_word[HD_WROTE];
  wire [`BSR_HANDLE_W-1:0] head_handle = done_word[HD_HANDLE+:`BSR_HANDLE_W];
  wire head_release = done_word[HD_RELEASE];
  wire [15:0] head_seq_end = done_word[HD_SEQ_END+:16];
  wire [15:0] head_seq_first = done_word[HD_SEQ_FIRST+:16];

  // Take a write error at once and hold it until the job that owns it is
  // reported, so that the done number can pass it meanwhile.
  reg err_hold_reg;
  reg [15:0] err_seq_reg;
  wire [15:0] done_gap = s_wr_done_seq - head_seq_end;
  wire done_behind = done_gap[15];
  wire head_complete = !head_wrote || !done_behind;
  wire [15:0] err_rel = err_seq_reg - head_seq_first;
  wire [15:0] head_span = head_seq_end - head_seq_first;
  wire head_owns_err = err_hold_reg && head_wrote && (err_rel < head_span);
  wire err_before_head = err_rel[15];
  wire part_out = (state_reg == ST_NEXT_VA) || (state_reg == ST_CHECK2) ||
      (state_reg == ST_RESULT2) || (state_reg == ST_WRITE2) ||
      ((state_reg == ST_FINISH) && wrote_reg);
  wire err_orphan = err_hold_reg && !head_owns_err &&
      ((done_valid && err_before_head) || ((done_count == 0) && !part_out));

  assign s_wr_err_ready = !err_hold_reg;
  assign m_ev_valid = done_valid && (head_complete || head_owns_err);
  assign done_pop = m_ev_valid && m_ev_ready;

  always @(posedge clk) begin
    if (rst) begin
      err_hold_reg <= 1'b0;
    end else if (s_wr_err_valid && s_wr_err_ready) begin
      err_hold_reg <= 1'b1;
    end else if ((done_pop && head_owns_err) || err_orphan) begin
      err_hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_wr_err_valid && s_wr_err_ready) begin
      err_seq_reg <= s_wr_err_seq;
    end
  end

  // event item back to the execute stage
  reg [`BSR_CI_W-1:0] event_item;
  always @(*) begin
    event_item = {`BSR_CI_W{1'b0}};
    event_item[`BSR_CI_SLOT] = head_slot;
    event_item[`BSR_CI_STATE] = `BSR_QPS_RTS;
    event_item[`BSR_CI_KIND] = KIND_PLACED;
    event_item[`BSR_CI_QPN] = head_qpn;
    event_item[EV_PSN+:`BSR_PSN_W] = head_psn;
    event_item[EV_STATUS+:2] = head_owns_err ? PS_HOST : head_status;
    event_item[EV_LAST] = head_last;
    event_item[EV_RELEASE] = head_release;
    event_item[`BSR_ND_HANDLE] = head_handle;
  end
  assign m_ev_data = event_item;

  wire unused_ok = &{1'b0, unused_job_ready, unused_done_ready, done_gap, 1'b0};

endmodule
