// Context cache writeback

`include "bsr_defs.vh"

module bsr_qpc_wb #(
    parameter WAITS = 32,
    parameter SLOTS = 1024,
    parameter ROWS = 4,
    parameter WAIT_W = $clog2(WAITS),
    parameter SLOT_BITS = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_ctx_base,

    input wire job_valid,
    input wire [WAIT_W-1:0] job_entry,
    input wire [SLOT_BITS-1:0] job_slot,
    input wire [`BSR_QPN_W-1:0] job_qpn,
    input wire job_report,
    input wire job_discard,
    output wire row_free,
    output wire [ROWS-1:0] row_busy,
    output wire [ROWS*`BSR_QPN_W-1:0] row_qpn,

    input wire [SLOTS*`BSR_QPS_W-1:0] tag_state,

    output wire m_wb_valid,
    output wire [`BSR_SLOT_W-1:0] m_wb_slot,
    input wire [`BSR_QPC_SLICE_PORTS-1:0] s_wb_ready,
    input wire [`BSR_QPC_SLICE_TX_W-1:0] s_wb_data_tx,
    input wire [`BSR_QPC_SLICE_COMP_W-1:0] s_wb_data_comp,
    input wire [`BSR_QPC_SLICE_RX_W-1:0] s_wb_data_rx,
    input wire [`BSR_QPC_SLICE_RSP_W-1:0] s_wb_data_rsp,
    input wire [`BSR_QPC_SLICE_CC_W-1:0] s_wb_data_cc,
    output wire gathered_valid,
    output wire [WAIT_W-1:0] gathered_entry,

    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,
    input wire s_wr_err_valid,
    input wire [`BSR_DMA_TAG_W-1:0] s_wr_err_tag,
    output wire s_wr_err_ready,

    output wire mark_insert,
    output wire [`BSR_QPN_W-1:0] mark_qpn,
    input wire mark_ready,
    output wire done_valid,
    output wire done_err
);

  localparam DATA_W = `BSR_DATA_W;
  localparam BEAT_BYTES = DATA_W / 8;
  localparam BEATS = `BSR_CTX_W / DATA_W;
  localparam [31:0] FIRST_BEAT = (8 * `BSR_CTX_DYN) / DATA_W;
  localparam REQS = BEATS - FIRST_BEAT;
  localparam REQ_W = (REQS > 1) ? $clog2(REQS) : 1;
  localparam [31:0] LAST_REQ_FULL = REQS - 1;
  localparam [REQ_W-1:0] LAST_REQ = LAST_REQ_FULL[REQ_W-1:0];
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam [31:0] FIRST_LEN_FULL = BEAT_BYTES * (FIRST_BEAT + 1) - `BSR_CTX_DYN;
  localparam [`BSR_PKTLEN_W-1:0] FIRST_LEN = FIRST_LEN_FULL[`BSR_PKTLEN_W-1:0];
  localparam [31:0] BEAT_BYTES_FULL = BEAT_BYTES;
  localparam [7:0] BEAT_BYTES8 = BEAT_BYTES_FULL[7:0];
  localparam [`BSR_PKTLEN_W-1:0] BEAT_LEN = BEAT_BYTES;
  localparam [7:0] FIRST_OFFSET = `BSR_CTX_DYN;
  localparam WSEQ_W = `BSR_WSEQ_W;

  integer r;

  // writeback rows
  reg [ROWS-1:0] busy_reg;
  reg [ROWS-1:0] queued_reg;
  reg [ROWS-1:0] issued_reg;
  reg [ROWS-1:0] err_reg;
  reg [ROWS-1:0] report_reg;
  reg [ROWS-1:0] discard_reg;
  reg [`BSR_QPN_W-1:0] qpn_reg[0:ROWS-1];
  reg [SLOT_BITS-1:0] slot_reg[0:ROWS-1];
  reg [WAIT_W-1:0] entry_reg[0:ROWS-1];
  reg [WSEQ_W-1:0] seq_reg[0:ROWS-1];

  reg [ROW_W-1:0] free_row;
  reg [ROW_W-1:0] queued_row;
  reg [ROWS-1:0] passed;
  reg [ROWS-1:0] finishing;
  reg [ROW_W-1:0] finish_row;
  reg [WSEQ_W-1:0] distance;

  // completed write number, a cycle late
  // A row then finishes a cycle later, which is safe because the number
  // only grows. It starts the row compares from a register.
  reg [WSEQ_W-1:0] done_seq_reg;

  always @(posedge clk) begin
    done_seq_reg <= s_wr_done_seq;
  end

  always @(*) begin
    free_row   = {ROW_W{1'b0}};
    queued_row = {ROW_W{1'b0}};
    finish_row = {ROW_W{1'b0}};
    for (r = ROWS - 1; r >= 0; r = r - 1) begin
      if (!busy_reg[r]) begin
        free_row = r[ROW_W-1:0];
      end
      if (queued_reg[r]) begin
        queued_row = r[ROW_W-1:0];
      end
    end

    // a row is done once the completed number has passed its last write
    for (r = 0; r < ROWS; r = r + 1) begin
      distance = done_seq_reg - seq_reg[r];
      passed[r] = (distance != {WSEQ_W{1'b0}}) && !distance[WSEQ_W-1];
      finishing[r] = busy_reg[r] && issued_reg[r] && passed[r];
    end
    for (r = ROWS - 1; r >= 0; r = r - 1) begin
      if (finishing[r]) begin
        finish_row = r[ROW_W-1:0];
      end
    end
  end

  wire finish = (|finishing) && (!err_reg[finish_row] || mark_ready);

  assign row_free = ~&busy_reg;
  assign row_busy = busy_reg;

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_rows
      assign row_qpn[g*`BSR_QPN_W+:`BSR_QPN_W] = qpn_reg[g];
    end
  endgenerate

  // gather, add, write
  localparam [2:0] STEP_IDLE = 3'd0;
  localparam [2:0] STEP_GATHER = 3'd1;
  localparam [2:0] STEP_ADD = 3'd2;
  localparam [2:0] STEP_HIGH = 3'd3;
  localparam [2:0] STEP_WRITE = 3'd4;

  reg [2:0] step_reg;
  reg [ROW_W-1:0] row_reg;
  reg [REQ_W-1:0] req_reg;
  reg [`BSR_CTX_W-1:0] context_reg;
  reg [16:0] low_sum_reg;
  reg [`BSR_ADDR_W-9:0] base_reg;
  reg [`BSR_QPS_W-1:0] state_reg;

  wire all_ready = &s_wb_ready[5:1];
  wire discard_done = (step_reg == STEP_GATHER) && all_ready && discard_reg[row_reg];
  wire write_fire = (step_reg == STEP_WRITE) && m_wr_req_ready;
  wire last_write = write_fire && (req_reg == LAST_REQ);

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= STEP_IDLE;
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          if (|queued_reg) begin
            step_reg <= STEP_GATHER;
          end
        end
        STEP_GATHER: begin
          if (discard_done) begin
            step_reg <= STEP_IDLE;
          end else if (all_ready) begin
            step_reg <= STEP_ADD;
          end
        end
        STEP_ADD:  step_reg <= STEP_HIGH;
        STEP_HIGH: step_reg <= STEP_WRITE;
        default: begin
          if (last_write) begin
            step_reg <= STEP_IDLE;
          end
        end
      endcase
    end
  end

  // the context base is 256-byte aligned
  always @(posedge clk) begin
    case (step_reg)
      STEP_IDLE: begin
        row_reg   <= queued_row;
        req_reg   <= {REQ_W{1'b0}};
        state_reg <= tag_state[slot_reg[queued_row]*`BSR_QPS_W+:`BSR_QPS_W];
      end
      STEP_GATHER: begin
        context_reg <= {
          s_wb_data_cc,
          s_wb_data_rsp,
          s_wb_data_rx,
          s_wb_data_tx,
          s_wb_data_comp,
          24'd0,
          {(8 - `BSR_QPS_W) {1'b0}},
          state_reg,
          {(8 * `BSR_CTX_DYN) {1'b0}}
        };
        low_sum_reg <= {1'b0, cfg_ctx_base[23:8]} + {1'b0, qpn_reg[row_reg]};
      end
      STEP_ADD: begin
        base_reg <= {cfg_ctx_base[63:24] + {39'd0, low_sum_reg[16]}, low_sum_reg[15:0]};
      end
      STEP_WRITE: begin
        if (write_fire) begin
          req_reg <= req_reg + 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // pick the beat of the request, with a count past the last beat reading zero
  reg [DATA_W-1:0] req_data;
  integer beat;
  always @(*) begin
    req_data = {DATA_W{1'b0}};
    for (beat = 0; beat < REQS; beat = beat + 1) begin
      if (req_reg == beat[REQ_W-1:0]) begin
        req_data = context_reg[(FIRST_BEAT+beat)*DATA_W+:DATA_W];
      end
    end
  end

  wire [REQ_W:0] req_beat = FIRST_BEAT[REQ_W:0] + {1'b0, req_reg};
  wire [7:0] beat_offset = {{(7 - REQ_W) {1'b0}}, req_beat} * BEAT_BYTES8;
  wire [7:0] req_offset = (req_reg == {REQ_W{1'b0}}) ? FIRST_OFFSET : beat_offset;

  assign m_wb_valid = step_reg == STEP_GATHER;
  assign m_wb_slot = {{(`BSR_SLOT_W - SLOT_BITS) {1'b0}}, slot_reg[row_reg]};
  assign gathered_valid = (step_reg == STEP_GATHER) && all_ready;
  assign gathered_entry = entry_reg[row_reg];

  assign m_wr_req_valid = step_reg == STEP_WRITE;
  assign m_wr_req_addr = {base_reg, req_offset};
  assign m_wr_req_len = (req_reg == {REQ_W{1'b0}}) ? FIRST_LEN : BEAT_LEN;
  assign m_wr_req_data = req_data;
  assign m_wr_req_tag = {{(`BSR_DMA_TAG_W - ROW_W) {1'b0}}, row_reg};
  assign s_wr_err_ready = !rst;

  // tags above the row number and the low base bits are always zero
  wire unused_bits = &{1'b0, s_wb_ready[0], s_wr_err_tag[`BSR_DMA_TAG_W-1:ROW_W], cfg_ctx_base[7:0]};

  // row bookkeeping
  always @(posedge clk) begin
    if (rst) begin
      busy_reg   <= {ROWS{1'b0}};
      queued_reg <= {ROWS{1'b0}};
      issued_reg <= {ROWS{1'b0}};
      err_reg    <= {ROWS{1'b0}};
    end else begin
      if (finish) begin
        busy_reg[finish_row]   <= 1'b0;
        issued_reg[finish_row] <= 1'b0;
      end
      if (step_reg == STEP_IDLE && (|queued_reg)) begin
        queued_reg[queued_row] <= 1'b0;
      end
      if (last_write || discard_done) begin
        issued_reg[row_reg] <= 1'b1;
      end
      if (s_wr_err_valid) begin
        err_reg[s_wr_err_tag[ROW_W-1:0]] <= 1'b1;
      end
      if (job_valid) begin
        busy_reg[free_row] <= 1'b1;
        queued_reg[free_row] <= 1'b1;
        err_reg[free_row] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_valid) begin
      report_reg[free_row] <= job_report;
      discard_reg[free_row] <= job_discard;
      qpn_reg[free_row] <= job_qpn;
      slot_reg[free_row] <= job_slot;
      entry_reg[free_row] <= job_entry;
    end
    if (last_write) begin
      seq_reg[row_reg] <= s_wr_next_seq;
    end

    // Finish a discarded row on the next cycle, with no write of its own
    if (discard_done) begin
      seq_reg[row_reg] <= done_seq_reg - 1'b1;
    end
  end

  assign mark_insert = finish && err_reg[finish_row];
  assign mark_qpn = qpn_reg[finish_row];
  assign done_valid = finish && report_reg[finish_row];
  assign done_err = err_reg[finish_row];

endmodule
