// Requester completion response classes

`include "bsr_defs.vh"

module bsr_req_comp_resp (
    input wire is_resp,
    input wire [`BSR_RC_OPCODE_W-1:0] opcode,
    input wire [`BSR_PSN_W-1:0] psn,
    input wire [`BSR_RC_SYN_W-1:0] syndrome,

    input wire [`BSR_PSN_W-1:0] ack_psn,
    input wire [`BSR_PSN_W-1:0] rnr_psn,
    input wire [`BSR_PSN_W-1:0] rd_psn,
    input wire [`BSR_PSN_W-1:0] rel_psn,
    input wire [`BSR_PSN_W-1:0] rel_rd,
    input wire psn_live,
    input wire rd_valid,
    input wire rd_unknown,
    input wire gap,
    input wire rnr_wait,

    output reg implied,
    output reg prog_try,
    output reg [`BSR_PSN_W-1:0] prog_psn,
    output reg [`BSR_PSN_W-1:0] rel_prog,
    output reg take_msn,
    output reg retry_req,
    output reg fail_now,
    output reg [`BSR_RC_ERR_W-1:0] fail_code,
    output reg rd_step,
    output reg rd_end,
    output reg stat_nak,
    output reg stat_rnr
);

  // error codes kept in the slice
  localparam [2:0] ERR_INV_REQ = 3'd2;
  localparam [2:0] ERR_ACCESS = 3'd3;
  localparam [2:0] ERR_REM_OP = 3'd4;
  localparam [2:0] ERR_BAD_RESP = 3'd5;

  wire [2:0] syn_class = syndrome[7:5];
  wire [4:0] syn_code = syndrome[4:0];

  // response classes
  wire is_ack_pkt = opcode == `BSR_OP_ACK;
  wire is_read_resp = (opcode >= `BSR_OP_READ_RESP_FIRST) && (opcode <= `BSR_OP_READ_RESP_ONLY);
  wire is_atomic_ack = opcode == `BSR_OP_ATOMIC_ACK;
  wire has_aeth = (opcode != `BSR_OP_READ_RESP_MIDDLE);
  wire ends_read = (opcode == `BSR_OP_READ_RESP_LAST) || (opcode == `BSR_OP_READ_RESP_ONLY) ||
      is_atomic_ack;
  wire fatal_nak = is_ack_pkt && (syn_class != `BSR_SYN_ACK) && (syn_class != `BSR_SYN_RNR) &&
      !((syn_class == `BSR_SYN_NAK) && (syn_code == `BSR_NAK_PSN_SEQ));

  always @(*) begin
    implied = 1'b0;
    prog_try = 1'b0;
    prog_psn = psn;
    rel_prog = rel_psn;
    take_msn = 1'b0;
    retry_req = 1'b0;
    fail_now = 1'b0;
    fail_code = ERR_BAD_RESP;
    rd_step = 1'b0;
    rd_end = 1'b0;
    stat_nak = 1'b0;
    stat_rnr = 1'b0;

    // classify a response
    if (is_resp) begin
      if (is_ack_pkt) begin
        case (syn_class)
          `BSR_SYN_ACK: begin
            if (psn_live) begin
              if (rd_valid && (rel_psn >= rel_rd)) begin
                implied = 1'b1;
              end else begin
                prog_try = 1'b1;
                prog_psn = psn + 1'b1;
                rel_prog = rel_psn + 1'b1;
                take_msn = 1'b1;
              end
            end
          end
          `BSR_SYN_RNR: begin
            stat_rnr = 1'b1;
            if (psn_live && !(rnr_wait && (psn == rnr_psn))) begin
              if (rd_valid && (rel_psn > rel_rd)) begin
                implied = 1'b1;
              end else begin
                prog_try = 1'b1;
                take_msn = 1'b1;
              end
            end
          end
          `BSR_SYN_NAK: begin
            stat_nak = 1'b1;
            if (psn_live) begin
              if (syn_code == `BSR_NAK_PSN_SEQ) begin
                if (rnr_wait && (psn == rnr_psn)) begin
                  prog_try = 1'b0;
                end else if (rd_valid && (rel_psn > rel_rd)) begin
                  implied = 1'b1;
                end else begin
                  prog_try  = 1'b1;
                  take_msn  = 1'b1;
                  retry_req = !(gap && (psn == ack_psn)) && !rnr_wait;
                end
              end else begin
                prog_try = 1'b1;
                take_msn = 1'b1;
                fail_now = 1'b1;
                case (syn_code)
                  `BSR_NAK_INV_REQ: fail_code = ERR_INV_REQ;
                  `BSR_NAK_REM_ACCESS: fail_code = ERR_ACCESS;
                  `BSR_NAK_REM_OP: fail_code = ERR_REM_OP;
                  `BSR_NAK_INV_RD_REQ: fail_code = ERR_INV_REQ;
                  default: fail_code = ERR_BAD_RESP;
                endcase
              end
            end
          end
          default: begin
            if (psn_live) begin
              fail_now  = 1'b1;
              fail_code = ERR_BAD_RESP;
            end
          end
        endcase
      end else if ((is_read_resp || is_atomic_ack) && rd_valid) begin
        if (psn == rd_psn) begin
          rd_step  = 1'b1;
          rd_end   = ends_read;
          prog_try = 1'b1;
          prog_psn = psn + 1'b1;
          rel_prog = rel_psn + 1'b1;
          take_msn = has_aeth;
        end else if (psn_live && (rel_psn > rel_rd)) begin
          implied = 1'b1;
        end
      end
    end

    // While the next Read or Atomic is not known, an ACK or NAK-sequence could
    // acknowledge past it before its responses arrive. Drop every response but
    // a fatal NAK, and let a later implied NAK or the timer recover it.
    if (rd_unknown && !fatal_nak) begin
      implied = 1'b0;
      prog_try = 1'b0;
      take_msn = 1'b0;
      retry_req = 1'b0;
      rd_step = 1'b0;
      rd_end = 1'b0;
    end

    // An implied NAK restarts at the awaited response, once per gap. Its MSN
    // still counts, so the WQEs below the awaited response can retire at once.
    if (implied) begin
      if (!(gap && (ack_psn == rd_psn))) begin
        prog_try  = 1'b1;
        prog_psn  = rd_psn;
        rel_prog  = rel_rd;
        retry_req = 1'b1;
        take_msn  = has_aeth;
      end
    end
  end

endmodule
