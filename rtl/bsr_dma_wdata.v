// Host write data path

`include "bsr_defs.vh"

module bsr_dma_wdata (
    input wire clk,
    input wire rst,

    input wire s_job_valid,
    output wire s_job_ready,
    input wire s_job_ring,
    input wire [`BSR_DATA_W-1:0] s_job_data,
    input wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_job_ring_beat,
    input wire [`BSR_BEAT_LOG2-1:0] s_job_first_lane,
    input wire [`BSR_BEAT_LOG2-1:0] s_job_last_lane,
    input wire [`BSR_AXI_LEN_W-1:0] s_job_host_beats,
    input wire [`BSR_AXI_LEN_W-1:0] s_job_ring_beats,
    input wire s_job_skip,
    input wire s_job_flush,
    input wire [`BSR_BEAT_LOG2:0] s_job_shift,
    input wire [`BSR_HANDLE_W-1:0] s_job_handle,
    input wire s_job_release,

    output wire m_ring_rd_valid,
    output wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] m_ring_rd_addr,
    input wire [`BSR_DATA_W-1:0] s_ring_rd_data,

    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,

    output wire [`BSR_DATA_W-1:0] m_axi_wdata,
    output wire [`BSR_KEEP_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready
);

  localparam DATA_W = `BSR_DATA_W;
  localparam KEEP_W = `BSR_KEEP_W;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam RING_AW = `BSR_BUF_AW - BEAT_LOG2;
  localparam HANDLE_W = `BSR_HANDLE_W;
  localparam SHIFT_W = BEAT_LOG2 + 1;
  localparam FINE_W = SHIFT_W >> 1;
  localparam COARSE_W = SHIFT_W - FINE_W;
  localparam FINE_BYTES = 1 << FINE_W;
  localparam COARSE_OUT_W = DATA_W + 8 * FINE_BYTES;
  localparam W_WIDTH = DATA_W + KEEP_W + 1;
  localparam W_DEPTH = 16;
  localparam W_COUNT_W = 5;
  localparam REL_DEPTH = 4;
  localparam REL_COUNT_W = 3;

  // slot state of the head job
  reg [7:0] ring_count_reg;
  reg [7:0] ring_count_next;
  reg [7:0] emit_count_reg;
  reg [7:0] emit_count_next;
  reg ring_done_reg;
  reg ring_done_next;

  wire ring_phase = s_job_ring && !ring_done_reg;
  wire ring_last = ring_count_reg == s_job_ring_beats;

  // A skipped write that lies within one ring beat takes that beat as the low half and goes out
  // in one slot, so that minimum-size payloads do not cost two slots each.
  wire slot_direct = s_job_skip && s_job_ring_beats == 8'd0;
  wire slot_ring = ring_phase;
  wire slot_emit = !(ring_phase && s_job_skip && !slot_direct && (ring_count_reg == 8'd0));
  wire slot_end = !s_job_ring || ring_done_reg || (ring_last && (!s_job_flush || slot_direct));
  wire slot_rel = ring_phase && ring_last && s_job_release;
  wire slot_first = emit_count_reg == 8'd0;
  wire slot_final = emit_count_reg == s_job_host_beats;
  wire [RING_AW-1:0] slot_addr = s_job_ring_beat + {{(RING_AW - 8) {1'b0}}, ring_count_reg};

  // Slots never stall once issued, so room in the W and release queues is
  // reserved at issue for every slot still in the pipeline.
  reg p1_valid_reg;
  reg p1_direct_reg;
  reg p1_ring_reg;
  reg p1_emit_reg;
  reg p1_rel_reg;
  reg p2_valid_reg;
  reg p2_direct_reg;
  reg p2_ring_reg;
  reg p2_emit_reg;
  reg p2_rel_reg;
  reg p3_valid_reg;
  reg p3_direct_reg;
  reg p3_ring_reg;
  reg p3_emit_reg;
  reg p3_rel_reg;
  reg s2_valid_reg;
  reg s2_emit_reg;

  wire [W_COUNT_W-1:0] w_count;
  wire [REL_COUNT_W-1:0] rel_count;
  wire [W_COUNT_W-1:0] emit_in_flight = {{(W_COUNT_W - 1) {1'b0}}, p1_valid_reg && p1_emit_reg} +
      {{(W_COUNT_W - 1) {1'b0}}, p2_valid_reg && p2_emit_reg} +
      {{(W_COUNT_W - 1) {1'b0}}, p3_valid_reg && p3_emit_reg} +
      {{(W_COUNT_W - 1) {1'b0}}, s2_valid_reg && s2_emit_reg};
  wire [REL_COUNT_W-1:0] rel_in_flight = {2'd0, p1_valid_reg && p1_rel_reg} +
      {2'd0, p2_valid_reg && p2_rel_reg} + {2'd0, p3_valid_reg && p3_rel_reg};
  wire w_room = (w_count + emit_in_flight) < W_DEPTH;
  wire rel_room = (rel_count + rel_in_flight) < REL_DEPTH;
  wire slot_issue = !rst && s_job_valid && (!slot_emit || w_room) && (!slot_rel || rel_room);

  assign s_job_ready = slot_issue && slot_end;

  // step through the head job
  always @(*) begin
    ring_count_next = ring_count_reg;
    emit_count_next = emit_count_reg;
    ring_done_next  = ring_done_reg;

    if (slot_issue) begin
      if (slot_end) begin
        ring_count_next = 8'd0;
        emit_count_next = 8'd0;
        ring_done_next  = 1'b0;
      end else begin
        if (slot_ring) begin
          ring_count_next = ring_count_reg + 1'b1;
          ring_done_next  = ring_last;
        end
        if (slot_emit) begin
          emit_count_next = emit_count_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ring_count_reg <= 8'd0;
      emit_count_reg <= 8'd0;
      ring_done_reg  <= 1'b0;
    end else begin
      ring_count_reg <= ring_count_next;
      emit_count_reg <= emit_count_next;
      ring_done_reg  <= ring_done_next;
    end
  end

  // slot pipeline up to the ring data
  reg [RING_AW-1:0] p1_addr_reg;
  reg p1_inline_reg;
  reg p1_first_reg;
  reg p1_last_reg;
  reg [BEAT_LOG2-1:0] p1_first_lane_reg;
  reg [BEAT_LOG2-1:0] p1_last_lane_reg;
  reg [SHIFT_W-1:0] p1_shift_reg;
  reg [HANDLE_W-1:0] p1_handle_reg;
  reg [DATA_W-1:0] p1_data_reg;
  reg p2_inline_reg;
  reg p2_first_reg;
  reg p2_last_reg;
  reg [BEAT_LOG2-1:0] p2_first_lane_reg;
  reg [BEAT_LOG2-1:0] p2_last_lane_reg;
  reg [SHIFT_W-1:0] p2_shift_reg;
  reg [HANDLE_W-1:0] p2_handle_reg;
  reg [DATA_W-1:0] p2_data_reg;
  reg p3_inline_reg;
  reg p3_first_reg;
  reg p3_last_reg;
  reg [BEAT_LOG2-1:0] p3_first_lane_reg;
  reg [BEAT_LOG2-1:0] p3_last_lane_reg;
  reg [SHIFT_W-1:0] p3_shift_reg;
  reg [HANDLE_W-1:0] p3_handle_reg;
  reg [DATA_W-1:0] p3_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= slot_issue;
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_direct_reg <= slot_direct;
    p1_ring_reg <= slot_ring;
    p1_emit_reg <= slot_emit;
    p1_rel_reg <= slot_rel;
    p1_addr_reg <= slot_addr;
    p1_inline_reg <= !s_job_ring;
    p1_first_reg <= slot_first;
    p1_last_reg <= slot_final;
    p1_first_lane_reg <= s_job_first_lane;
    p1_last_lane_reg <= s_job_last_lane;
    p1_shift_reg <= s_job_shift;
    p1_handle_reg <= s_job_handle;
    p1_data_reg <= s_job_data;

    p2_direct_reg <= p1_direct_reg;
    p2_ring_reg <= p1_ring_reg;
    p2_emit_reg <= p1_emit_reg;
    p2_rel_reg <= p1_rel_reg;
    p2_inline_reg <= p1_inline_reg;
    p2_first_reg <= p1_first_reg;
    p2_last_reg <= p1_last_reg;
    p2_first_lane_reg <= p1_first_lane_reg;
    p2_last_lane_reg <= p1_last_lane_reg;
    p2_shift_reg <= p1_shift_reg;
    p2_handle_reg <= p1_handle_reg;
    p2_data_reg <= p1_data_reg;

    p3_direct_reg <= p2_direct_reg;
    p3_ring_reg <= p2_ring_reg;
    p3_emit_reg <= p2_emit_reg;
    p3_rel_reg <= p2_rel_reg;
    p3_inline_reg <= p2_inline_reg;
    p3_first_reg <= p2_first_reg;
    p3_last_reg <= p2_last_reg;
    p3_first_lane_reg <= p2_first_lane_reg;
    p3_last_lane_reg <= p2_last_lane_reg;
    p3_shift_reg <= p2_shift_reg;
    p3_handle_reg <= p2_handle_reg;
    p3_data_reg <= p2_data_reg;
  end

  assign m_ring_rd_valid = p1_valid_reg && p1_ring_reg && !rst;
  assign m_ring_rd_addr  = p1_addr_reg;

  // keep the previous ring beat of the job
  reg [DATA_W-1:0] prev_reg;
  wire p3_ring_data = p3_valid_reg && p3_ring_reg;

  always @(posedge clk) begin
    if (p3_ring_data) begin
      prev_reg <= s_ring_rd_data;
    end
  end

  // rotate, coarse step
  wire [DATA_W-1:0] cat_low = p3_inline_reg ? p3_data_reg : p3_direct_reg ? s_ring_rd_data :
      prev_reg;
  wire [DATA_W-1:0] cat_high = p3_ring_reg ? s_ring_rd_data : {DATA_W{1'b0}};
  wire [2*DATA_W-1:0] cat = {cat_high, cat_low};
  wire [COARSE_W-1:0] coarse_amount = p3_shift_reg[SHIFT_W-1-:COARSE_W];
  wire [2*DATA_W-1:0] coarse_full = cat >> {coarse_amount, {(FINE_W + 3) {1'b0}}};

  // byte strobes of the first and last beats
  wire [KEEP_W-1:0] first_mask = {KEEP_W{1'b1}} << p3_first_lane_reg;
  wire [KEEP_W-1:0] last_mask = {KEEP_W{1'b1}} >> (~p3_last_lane_reg);
  wire [KEEP_W-1:0] strb = (p3_first_reg ? first_mask : {KEEP_W{1'b1}}) &
      (p3_last_reg ? last_mask : {KEEP_W{1'b1}});

  wire unused_coarse = &{1'b0, coarse_full[2*DATA_W-1:COARSE_OUT_W]};
  reg [COARSE_OUT_W-1:0] s2_data_reg;
  reg [FINE_W-1:0] s2_fine_reg;
  reg [KEEP_W-1:0] s2_strb_reg;
  reg s2_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= p3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_emit_reg <= p3_emit_reg;
    s2_data_reg <= coarse_full[COARSE_OUT_W-1:0];
    s2_fine_reg <= p3_shift_reg[FINE_W-1:0];
    s2_strb_reg <= strb;
    s2_last_reg <= p3_last_reg;
  end

  // rotate, fine step
  wire [COARSE_OUT_W-1:0] fine_full = s2_data_reg >> {s2_fine_reg, 3'b000};
  wire unused_fine = &{1'b0, fine_full[COARSE_OUT_W-1:DATA_W]};
  reg [DATA_W-1:0] lane_data;
  integer lane;

  // Lanes outside the write are driven as zero so that no other frame's
  // ring bytes reach the host bus.
  always @(*) begin
    for (lane = 0; lane < KEEP_W; lane = lane + 1) begin
      lane_data[8*lane+:8] = s2_strb_reg[lane] ? fine_full[8*lane+:8] : 8'd0;
    end
  end

  wire w_push = s2_valid_reg && s2_emit_reg;
  wire w_s_ready;
  wire w_valid;
  wire rel_valid;

  // The RAM queue holds a word for four cycles on its way through, so it is
  // twice as deep as the four slots in flight to keep W at full rate.
  bsr_fifo_ram #(
      .WIDTH(W_WIDTH),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(w_push),
      .s_ready(w_s_ready),
      .s_data({s2_last_reg, s2_strb_reg, lane_data}),
      .m_valid(w_valid),
      .m_ready(m_axi_wready),
      .m_data({m_axi_wlast, m_axi_wstrb, m_axi_wdata}),
      .count(w_count)
  );

  // release the handle once its last ring beat is read
  wire rel_s_ready;

  bsr_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(p3_valid_reg && p3_rel_reg),
      .s_ready(rel_s_ready),
      .s_data(p3_handle_reg),
      .m_valid(rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_handle),
      .count(rel_count)
  );

  wire unused_ready = &{1'b0, w_s_ready, rel_s_ready};

  // outputs stay low for the whole reset
  assign m_axi_wvalid = w_valid && !rst;
  assign m_rel_valid  = rel_valid && !rst;

endmodule
