// Completion request wait queues

`include "bsr_defs.vh"

module bsr_cq_in #(
    parameter               SOURCES      = 3,
    parameter               DEPTH        = 4,
    parameter               WAIT_DEPTH   = 512,
    parameter [SOURCES-1:0] WAIT_SOURCES = {SOURCES{1'b0}},
    parameter               RANGE_SOURCE = 1
) (
    input wire clk,
    input wire rst,

    // completion requests by source
    input  wire [          SOURCES-1:0] s_cr_valid,
    output wire [          SOURCES-1:0] s_cr_ready,
    input  wire [SOURCES*`BSR_CR_W-1:0] s_cr_data,

    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    // a receive flush range at the head of its source goes only when the flush engine is free
    input wire range_ready,

    // requests whose writes are done, one source at a time
    output wire                 m_cr_valid,
    input  wire                 m_cr_ready,
    output reg  [`BSR_CR_W-1:0] m_cr_data,
    output reg  [  SOURCES-1:0] m_cr_source,

    // sources whose queue is empty
    output wire [SOURCES-1:0] m_empty
);

  localparam CR_W = `BSR_CR_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);

  integer i;

  wire [SOURCES-1:0] queue_ready;
  wire [SOURCES-1:0] head_valid;
  wire [SOURCES*CR_W-1:0] head_data;
  wire [SOURCES-1:0] head_pop;
  reg [SOURCES-1:0] head_eligible;
  wire [SOURCES-1:0] grant;
  wire [SOURCES-1:0] queue_empty;

  // One queue per source keeps each source in arrival order. Sources whose
  // requests wait for write numbers spill into a RAM queue behind the four
  // flop entries, so a full host write window does not push back on the unit
  // that sends them. A request goes straight to the flops only while the RAM
  // queue is empty, which keeps the order and the latency of a light load.
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_queue
      wire head_ready;
      wire head_in_valid;
      wire [CR_W-1:0] head_in_data;
      wire [COUNT_W-1:0] head_count;

      if (WAIT_SOURCES[source]) begin : g_wait
        wire spill_ready;
        wire spill_out_valid;
        wire [CR_W-1:0] spill_out_data;
        wire [WAIT_COUNT_W-1:0] count;
        wire spill_empty = count == {WAIT_COUNT_W{1'b0}};
        wire direct = spill_empty && head_ready;

        bsr_fifo_ram #(
            .WIDTH(CR_W),
            .DEPTH(WAIT_DEPTH)
        ) u_spill (
            .clk(clk),
            .rst(rst),
            .s_valid(s_cr_valid[source] && !direct),
            .s_ready(spill_ready),
            .s_data(s_cr_data[source*CR_W+:CR_W]),
            .m_valid(spill_out_valid),
            .m_ready(!spill_empty && head_ready),
            .m_data(spill_out_data),
            .count(count)
        );

        assign head_in_valid = spill_empty ? direct && s_cr_valid[source] : spill_out_valid;
        assign head_in_data = spill_empty ? s_cr_data[source*CR_W+:CR_W] : spill_out_data;
        assign queue_ready[source] = direct || spill_ready;
        assign queue_empty[source] = spill_empty && (head_count == {COUNT_W{1'b0}});
      end else begin : g_flop
        assign head_in_valid = s_cr_valid[source];
        assign head_in_data = s_cr_data[source*CR_W+:CR_W];
        assign queue_ready[source] = head_ready;
        assign queue_empty[source] = head_count == {COUNT_W{1'b0}};
      end

      bsr_fifo #(
          .WIDTH(CR_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(head_in_valid),
          .s_ready(head_ready),
          .s_data(head_in_data),
          .m_valid(head_valid[source]),
          .m_ready(head_pop[source]),
          .m_data(head_data[source*CR_W+:CR_W]),
          .count(head_count)
      );
    end
  endgenerate

  // A head waits until the done number is after its write number. A range head that the
  // flush engine cannot take must not win the pick, because the pick holds until it is taken
  // and the engine's own requests would then wait behind it.
  reg [ CR_W-1:0] head_word;
  reg [SEQ_W-1:0] gap;
  reg [      7:0] head_flags;

  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      head_word = head_data[i*CR_W+:CR_W];
      gap = s_wr_done_seq - head_word[`BSR_CR_WAIT_SEQ];
      head_flags = head_word[`BSR_CR_FLAGS];
      head_eligible[i] = head_valid[i] && (!head_word[`BSR_CR_WAIT_EN] ||
          ((gap != {SEQ_W{1'b0}}) && !gap[SEQ_W-1])) &&
          !(i == RANGE_SOURCE && head_flags[`BSR_CR_FLAG_RANGE] && !range_ready);
    end
  end

  bsr_arb_rr #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(head_eligible),
      .accept(m_cr_ready),
      .grant(grant)
  );

  always @(*) begin
    m_cr_data = {CR_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (grant[i]) begin
        m_cr_data = head_data[i*CR_W+:CR_W];
      end
    end
    m_cr_source = grant;
  end

  // a RAM queue can hold entries before its head is valid
  assign m_empty = queue_empty;

  assign s_cr_ready = rst ? {SOURCES{1'b0}} : queue_ready;
  assign m_cr_valid = |head_eligible;
  assign head_pop = m_cr_ready ? grant : {SOURCES{1'b0}};

  wire unused_ok = &{1'b0, head_word[`BSR_CR_SLOT], head_word[203:0], head_flags, 1'b0};

endmodule
