// Firmware receive ring writer

`include "bsr_defs.vh"

module bsr_rx_parse_fw #(
    parameter DATA_W = `BSR_DATA_W,
    parameter JOB_W  = `BSR_BUF_AW - $clog2(DATA_W / 8) + `BSR_PKTLEN_W + `BSR_HANDLE_W + 1
) (
    input wire clk,
    input wire rst,

    input wire s_job_valid,
    output wire s_job_ready,
    input wire [JOB_W-1:0] s_job,

    input  wire [63:0] cfg_fwrx_base,
    input  wire [ 3:0] cfg_fwrx_log,
    output wire [15:0] fwrx_prod,

    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [63:0] m_wr_req_addr,
    output wire [12:0] m_wr_req_len,
    output wire m_wr_req_src,
    output wire [DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_BUF_AW-1:0] m_wr_req_ring,
    output wire [`BSR_HANDLE_W-1:0] m_wr_req_handle,
    output wire m_wr_req_release,
    output wire [7:0] m_wr_req_tag,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq
);

  localparam BEAT_LOG2 = $clog2(DATA_W / 8);
  localparam BEAT_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam SLOT_LOG2 = 11;
  localparam [SLOT_LOG2-1:0] DATA_OFFSET = 64;
  localparam PEND_DEPTH = 4;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_ENTRY = 2'd2;

  reg [1:0] state_reg;
  reg [JOB_W-1:0] job_reg;
  reg [15:0] slot_reg;
  reg [15:0] prod_reg;
  wire pend_ready;
  wire pend_valid;
  wire [`BSR_WSEQ_W-1:0] pend_seq;
  wire [$clog2(PEND_DEPTH+1)-1:0] pend_count;

  wire [BEAT_W-1:0] job_beat = job_reg[0+:BEAT_W];
  wire [`BSR_PKTLEN_W-1:0] job_len = job_reg[BEAT_W+:`BSR_PKTLEN_W];
  wire [`BSR_HANDLE_W-1:0] job_handle = job_reg[BEAT_W+`BSR_PKTLEN_W+:`BSR_HANDLE_W];
  wire job_roce = job_reg[JOB_W-1];
  // Register the ring configuration, so that no path from the CSR ports runs
  // through the address adds. A write reaches the ring one cycle later.
  reg [63:0] base_reg;
  reg [3:0] log_reg;

  always @(posedge clk) begin
    base_reg <= cfg_fwrx_base;
    log_reg  <= cfg_fwrx_log;
  end

  wire [15:0] ring_mask = ~(16'hFFFF << log_reg);
  wire [63:0] slot_addr = base_reg + {37'd0, slot_reg & ring_mask, {SLOT_LOG2{1'b0}}};
  wire [`BSR_ADDR_W-1:0] data_addr = base_reg + {37'd0, slot_reg & ring_mask, DATA_OFFSET};
  reg [`BSR_ADDR_W-1:0] slot_addr_reg;
  reg [`BSR_ADDR_W-1:0] data_addr_reg;
  wire entry_done = state_reg == ST_ENTRY && m_wr_req_ready;

  assign s_job_ready = state_reg == ST_IDLE && pend_ready && pend_count < PEND_DEPTH - 1;

  // Copy the frame, then write its entry header
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      slot_reg  <= 16'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (s_job_valid && s_job_ready) begin
            state_reg <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (m_wr_req_ready) begin
            state_reg <= ST_ENTRY;
          end
        end
        default: begin
          if (m_wr_req_ready) begin
            state_reg <= ST_IDLE;
            slot_reg  <= slot_reg + 1'b1;
          end
        end
      endcase
    end
    if (state_reg == ST_IDLE) begin
      job_reg <= s_job;
    end
  end

  // Form the write addresses a cycle ahead, so that no add runs from here
  // into the host write arbiter. ST_DATA always follows a cycle of ST_IDLE,
  // in which slot_reg already holds the slot of the frame.
  always @(posedge clk) begin
    slot_addr_reg <= slot_addr;
    data_addr_reg <= data_addr;
  end

  // Publish a slot once its entry write is complete
  wire [`BSR_WSEQ_W-1:0] seq_gap = s_wr_done_seq - pend_seq;
  wire pend_passed = pend_valid && seq_gap != {`BSR_WSEQ_W{1'b0}} && !seq_gap[`BSR_WSEQ_W-1];

  bsr_fifo #(
      .WIDTH(`BSR_WSEQ_W),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .clk(clk),
      .rst(rst),
      .s_valid(entry_done),
      .s_ready(pend_ready),
      .s_data(s_wr_next_seq),
      .m_valid(pend_valid),
      .m_ready(pend_passed),
      .m_data(pend_seq),
      .count(pend_count)
  );


  always @(posedge clk) begin
    if (rst) begin
      prod_reg <= 16'd0;
    end else if (pend_passed) begin
      prod_reg <= prod_reg + 1'b1;
    end
  end

  assign fwrx_prod = prod_reg;
  assign m_wr_req_valid = state_reg == ST_DATA || state_reg == ST_ENTRY;
  assign m_wr_req_addr = (state_reg == ST_DATA) ? data_addr_reg : slot_addr_reg;
  assign m_wr_req_len = (state_reg == ST_DATA) ? job_len : 13'd16;
  assign m_wr_req_src = state_reg == ST_DATA;
  assign m_wr_req_data = {{(DATA_W - 32) {1'b0}}, 15'd0, job_roce, 3'd0, job_len};
  assign m_wr_req_ring = {job_beat, {BEAT_LOG2{1'b0}}};
  assign m_wr_req_handle = job_handle;
  assign m_wr_req_release = state_reg == ST_DATA;
  assign m_wr_req_tag = 8'd0;

endmodule
