// Response slice update

`include "bsr_defs.vh"

module bsr_resp_rd_exec #(
    parameter JOB_W   = 5,
    parameter QUEUE_W = 64,
    parameter CFG_W   = `BSR_PD_W + 3 + 5
) (
    input wire [7:0] cfg_ack_coalesce,

    // event in the execute stage
    input wire valid,
    input wire [1:0] kind,
    input wire [`BSR_WSEQ_W-1:0] seq,
    input wire [1:0] rsp_kind,
    input wire pin,
    input wire [`BSR_PSN_W-1:0] psn,
    input wire [`BSR_MSN_W-1:0] msn,
    input wire [7:0] syn,
    input wire ack_now,
    input wire end_new,
    input wire end_err,
    input wire [7:0] opcode,
    input wire [8*`BSR_SLICE_RSP_BYTES-1:0] slice,
    input wire [QUEUE_W-1:0] queue,
    input wire [CFG_W-1:0] cfg,

    // slice write
    output reg slice_we,
    output reg [8*`BSR_SLICE_RSP_BYTES-1:0] slice_next,
    output reg [QUEUE_W-1:0] queue_next,

    // outputs of the event
    output reg td_push,
    output reg [7:0] td_syn,
    output reg td_pin_rel,
    output reg [`BSR_PSN_W-1:0] td_psn,
    output reg [`BSR_MSN_W-1:0] td_msn,
    output reg pin_push,
    output reg fence_push,
    output reg [`BSR_WSEQ_W-1:0] fence_seq,
    output reg fence_quiet,
    output reg qperr_push,

    // job pool requests
    input wire [JOB_W-1:0] free_index,
    output reg alloc,
    output wire [1:0] alloc_kind,
    output wire [`BSR_PD_W-1:0] alloc_pd,
    output wire [2:0] alloc_pmtu,
    output wire [`BSR_RRD_RING_IDX_W-1:0] alloc_ring_index,
    output wire alloc_pred_valid,
    output wire [JOB_W-1:0] alloc_pred,
    output wire alloc_fence_wait,
    output wire leave_valid,
    output reg leave_kill,
    output wire msn_valid
);

  localparam PSN_W = `BSR_PSN_W;
  localparam MSN_W = `BSR_MSN_W;
  localparam SEQ_W = `BSR_WSEQ_W;

  // event kinds
  localparam [1:0] EV_RSP = 2'd0;
  localparam [1:0] EV_LEAVE = 2'd1;
  localparam [1:0] EV_ERR = 2'd2;
  localparam [1:0] EV_END = 2'd3;

  // job kinds
  localparam [1:0] JK_READ = 2'd0;
  localparam [1:0] JK_ATOMIC = 2'd1;
  localparam [1:0] JK_DUP_READ = 2'd2;
  localparam [1:0] JK_DUP_ATOMIC = 2'd3;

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
  localparam RING_IDX = 175;
  localparam F_QUIET = 180;

  // queue state above the slice
  localparam Q_JOBS = 0;
  localparam Q_NEW = 5;
  localparam Q_TAIL = 10;
  localparam Q_STOP = 15;
  localparam Q_ERR_PSN = 16;
  localparam Q_ERR_MSN = 40;

  localparam [7:0] SYN_ACK = {`BSR_SYN_ACK, `BSR_CREDIT_INVALID};
  localparam [7:0] SYN_REM_OP = {`BSR_SYN_NAK, `BSR_NAK_REM_OP};
  localparam [7:0] SYN_INV_REQ = {`BSR_SYN_NAK, `BSR_NAK_INV_REQ};

  // unpack the slice
  wire f_valid = slice[F_VALID];
  wire f_quiet = slice[F_QUIET];
  wire f_nak = slice[F_NAK];
  wire [7:0] f_syn = slice[F_SYN+:8];
  wire [SEQ_W-1:0] f_seq = slice[F_SEQ+:SEQ_W];
  wire l_valid = slice[L_VALID];
  wire l_nak = slice[L_NAK];
  wire [PSN_W-1:0] l_psn = slice[L_PSN+:PSN_W];
  wire [7:0] l_count = slice[L_COUNT+:8];
  wire pin_held = slice[PIN_HELD];
  wire err = slice[ERR];
  wire [SEQ_W-1:0] err_seq = slice[ERR_SEQ+:SEQ_W];
  wire [`BSR_RRD_RING_IDX_W-1:0] ring_idx = slice[RING_IDX+:`BSR_RRD_RING_IDX_W];

  wire [4:0] q_jobs = queue[Q_JOBS+:5];
  wire [4:0] q_new = queue[Q_NEW+:5];
  wire [JOB_W-1:0] q_tail = queue[Q_TAIL+:JOB_W];
  wire q_stop = queue[Q_STOP];
  wire [PSN_W-1:0] q_err_psn = queue[Q_ERR_PSN+:PSN_W];
  wire [MSN_W-1:0] q_err_msn = queue[Q_ERR_MSN+:MSN_W];

  wire [4:0] cfg_max_ird;

  assign {alloc_pd, alloc_pmtu, cfg_max_ird} = cfg;

  // compare against the snapshots
  wire [4:0] ird_limit = (cfg_max_ird == 5'd0) ? 5'd1 : cfg_max_ird;
  wire [SEQ_W-1:0] err_gap = f_seq - err_seq;
  wire err_covered = err && !err_gap[SEQ_W-1];
  wire [SEQ_W-1:0] err_age = seq - err_seq;
  wire err_older = !err || err_age[SEQ_W-1];
  wire [PSN_W-1:0] psn_gap = psn - l_psn;
  wire ack_behind_nak = l_valid && l_nak && psn_gap[PSN_W-1];
  wire [7:0] count_inc = l_valid ? l_count + 1'b1 : 8'd1;
  wire count_reached = count_inc >= cfg_ack_coalesce;
  wire rsp_job = rsp_kind == `BSR_RK_JOB || rsp_kind == `BSR_RK_DUP;
  wire rsp_read = opcode == `BSR_OP_READ_REQ;

  // A quiet fence holds back nothing but the pin, so an eligible snapshot replaces it at once.
  // The replacement takes over the quiet entry of the fence queue instead of a second entry,
  // because the queue has one place per slot. When that entry leaves with its older write
  // number, it is queued again with F_SEQ.
  wire f_open = !f_valid || f_quiet;
  wire leave_own = f_valid && seq == f_seq;
  wire leave_requeue = f_valid && seq != f_seq;

  reg promote;
  reg quiet;
  reg requeue;
  reg pending;

  always @(*) begin
    slice_we = 1'b0;
    slice_next = slice;
    queue_next = queue;
    td_push = 1'b0;
    td_syn = SYN_ACK;
    td_pin_rel = 1'b0;
    td_psn = slice[F_PSN+:PSN_W];
    td_msn = slice[F_MSN+:MSN_W];
    leave_kill = 1'b0;
    pin_push = 1'b0;
    fence_push = 1'b0;
    fence_seq = slice[L_SEQ+:SEQ_W];
    fence_quiet = 1'b0;
    promote = 1'b0;
    quiet = 1'b0;
    requeue = 1'b0;
    pending = 1'b0;
    alloc = 1'b0;
    qperr_push = 1'b0;

    if (valid) begin
      slice_we = 1'b1;
      case (kind)
        EV_ERR: begin
          // keep the oldest failed write and its request
          if (err_older) begin
            slice_next[ERR] = 1'b1;
            slice_next[ERR_SEQ+:SEQ_W] = seq;
            queue_next[Q_ERR_PSN+:PSN_W] = psn;
            queue_next[Q_ERR_MSN+:MSN_W] = msn;
          end

          // The NAK of the failed request replaces whatever the QP would answer after it,
          // and the jobs behind the request are killed at S1. It is fenced by the next
          // event of the slot, because a slot with nothing pending may hold no pin until
          // the request's own entry arrives.
          if (err_older && !q_stop) begin
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = 1'b1;
            slice_next[L_NAK] = 1'b1;
            slice_next[L_SYN+:8] = SYN_REM_OP;
            slice_next[L_PSN+:PSN_W] = psn;
            slice_next[L_MSN+:MSN_W] = msn;
            slice_next[L_SEQ+:SEQ_W] = seq;
            slice_next[L_COUNT+:8] = 8'd0;
            queue_next[Q_STOP] = 1'b1;
          end
        end

        EV_LEAVE: begin
          requeue = leave_requeue;
          if (leave_own) begin
            td_push = !f_quiet;
            td_syn = f_nak ? f_syn : SYN_ACK;
            slice_next[F_VALID] = 1'b0;
            slice_next[F_QUIET] = 1'b0;
            if (f_quiet) begin
              // The writes are done, so only an eligible snapshot or a new write needs the slot.
              promote = l_valid && slice[L_ELIG] && q_jobs == 5'd0;
              quiet   = l_valid && !slice[L_ELIG] && q_jobs == 5'd0 && slice[L_SEQ+:SEQ_W] != f_seq;
            end else begin
              promote = l_valid && q_jobs == 5'd0;
            end
            pending = promote || quiet || q_jobs != 5'd0;

            // The snapshot may merge later requests, so the NAK names the failed request
            // itself. Nothing of the QP may leave after it, and every queued job is later.
            if (err_covered) begin
              td_push = 1'b1;
              td_syn = SYN_REM_OP;
              td_psn = q_err_psn;
              td_msn = q_err_msn;
              leave_kill = 1'b1;
              queue_next[Q_STOP] = 1'b1;
              slice_next[L_VALID] = 1'b0;
              promote = 1'b0;
              quiet = 1'b0;
              pending = q_jobs != 5'd0;
            end
            if (!pending && pin_held) begin
              td_pin_rel = td_push;
              pin_push = !td_push;
              slice_next[PIN_HELD] = 1'b0;
            end
          end
        end

        EV_END: begin
          // a job has sent its last response or was dropped
          queue_next[Q_JOBS+:5] = q_jobs - 1'b1;
          queue_next[Q_NEW+:5] = q_new - {4'd0, end_new};
          promote = f_open && l_valid && slice[L_ELIG] && q_jobs == 5'd1;
          quiet = !f_valid && l_valid && !slice[L_ELIG] && q_jobs == 5'd1;
          if (end_err) begin
            // the job's NAK has been sent, so nothing after it may leave
            queue_next[Q_STOP] = 1'b1;
            qperr_push = 1'b1;
            slice_next[L_VALID] = 1'b0;
            promote = 1'b0;
            quiet = 1'b0;
          end
          pending = f_valid || promote || quiet || q_jobs != 5'd1;
          if (!pending && pin_held) begin
            pin_push = 1'b1;
            slice_next[PIN_HELD] = 1'b0;
          end
        end

        default: begin
          if (q_stop) begin
            // a fatal NAK is queued, so later requests get no answer
          end else if (rsp_job) begin
            if (rsp_kind == `BSR_RK_JOB && q_new >= ird_limit) begin
              // beyond the IRD
              slice_next[L_VALID] = 1'b1;
              slice_next[L_ELIG] = 1'b1;
              slice_next[L_NAK] = 1'b1;
              slice_next[L_SYN+:8] = SYN_INV_REQ;
              slice_next[L_PSN+:PSN_W] = psn;
              slice_next[L_MSN+:MSN_W] = msn - 1'b1;
              slice_next[L_SEQ+:SEQ_W] = seq;
              slice_next[L_COUNT+:8] = 8'd0;
              queue_next[Q_STOP] = 1'b1;
              qperr_push = 1'b1;
            end else if (q_jobs != 5'd31) begin
              // queue the job behind the QP's earlier ones
              alloc = 1'b1;
              queue_next[Q_JOBS+:5] = q_jobs + 1'b1;
              queue_next[Q_TAIL+:JOB_W] = free_index;

              // A new job's first response acknowledges what the latest snapshot holds. A
              // duplicate's PSN is lower, so the snapshot stays and leaves after it.
              if (rsp_kind == `BSR_RK_JOB) begin
                queue_next[Q_NEW+:5] = q_new + 1'b1;
                slice_next[RING_IDX+:`BSR_RRD_RING_IDX_W] = ring_idx + 1'b1;
                slice_next[L_VALID] = 1'b0;
                slice_next[L_ELIG] = 1'b0;
                slice_next[L_COUNT+:8] = 8'd0;
              end
            end
          end else if (rsp_kind == `BSR_RK_NAK) begin
            // update the latest snapshot
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = 1'b1;
            slice_next[L_NAK] = 1'b1;
            slice_next[L_SYN+:8] = syn;
            slice_next[L_PSN+:PSN_W] = psn;
            slice_next[L_MSN+:MSN_W] = msn;
            slice_next[L_SEQ+:SEQ_W] = seq;
            slice_next[L_COUNT+:8] = 8'd0;
          end else if (!ack_behind_nak) begin
            slice_next[L_VALID] = 1'b1;
            slice_next[L_ELIG] = slice[L_ELIG] && l_valid || ack_now || count_reached;
            slice_next[L_NAK] = 1'b0;
            slice_next[L_PSN+:PSN_W] = psn;
            slice_next[L_MSN+:MSN_W] = msn;
            slice_next[L_SEQ+:SEQ_W] = seq;
            slice_next[L_COUNT+:8] = count_inc;
          end
          promote = f_open && slice_next[L_VALID] && slice_next[L_ELIG] &&
              queue_next[Q_JOBS+:5] == 5'd0;
          quiet = !f_valid && slice_next[L_VALID] && !slice_next[L_ELIG] &&
              queue_next[Q_JOBS+:5] == 5'd0 && (pin || pin_held);
          pending = f_valid || promote || quiet || queue_next[Q_JOBS+:5] != 5'd0;

          // keep one pin while anything is pending
          if (pin) begin
            if (pin_held || !pending) begin
              pin_push = 1'b1;
            end else begin
              slice_next[PIN_HELD] = 1'b1;
            end
          end
        end
      endcase

      // fence the latest snapshot
      fence_seq = slice_next[L_SEQ+:SEQ_W];
      if (promote) begin
        fence_push = !slice_next[F_VALID];
        slice_next[F_VALID] = 1'b1;
        slice_next[F_QUIET] = 1'b0;
        slice_next[F_NAK] = slice_next[L_NAK];
        slice_next[F_SYN+:8] = slice_next[L_SYN+:8];
        slice_next[F_PSN+:PSN_W] = slice_next[L_PSN+:PSN_W];
        slice_next[F_MSN+:MSN_W] = slice_next[L_MSN+:MSN_W];
        slice_next[F_SEQ+:SEQ_W] = slice_next[L_SEQ+:SEQ_W];
        slice_next[L_VALID] = 1'b0;
        slice_next[L_ELIG] = 1'b0;
        slice_next[L_COUNT+:8] = 8'd0;
      end

      // An ACK that is not eligible waits in the latest snapshot, which keeps no pin once its
      // writes are done. Until then the slot stays pinned behind a fence that sends nothing,
      // so that a failed write still finds the slot and is answered.
      if (quiet) begin
        fence_push = 1'b1;
        fence_quiet = 1'b1;
        slice_next[F_VALID] = 1'b1;
        slice_next[F_QUIET] = 1'b1;
        slice_next[F_SEQ+:SEQ_W] = slice_next[L_SEQ+:SEQ_W];
      end

      // queue a replaced quiet fence again under its new write number
      if (requeue) begin
        fence_push  = 1'b1;
        fence_seq   = f_seq;
        fence_quiet = f_quiet;
      end
    end
  end

  // job pool requests
  assign alloc_kind = rsp_read ? (rsp_kind == `BSR_RK_DUP ? JK_DUP_READ : JK_READ) :
      (rsp_kind == `BSR_RK_DUP ? JK_DUP_ATOMIC : JK_ATOMIC);
  assign alloc_ring_index = ring_idx;
  assign alloc_pred_valid = q_jobs != 5'd0;
  assign alloc_pred = q_tail;
  assign alloc_fence_wait = f_valid && !f_quiet;
  assign leave_valid = valid && kind == EV_LEAVE && leave_own;
  assign msn_valid = valid && kind == EV_RSP && rsp_kind == `BSR_RK_ACK && !q_stop &&
      q_jobs != 5'd0;

endmodule
