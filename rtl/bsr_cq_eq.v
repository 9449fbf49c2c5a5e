// Event queues and MSI-X writes

`include "bsr_defs.vh"

module bsr_cq_eq (
    input wire clk,
    input wire rst,

    // EQ table writes and doorbells
    input  wire                      s_tw_valid,
    output wire                      s_tw_ready,
    input  wire [    `BSR_EQN_W-1:0] s_tw_eqn,
    input  wire [`BSR_TW_DATA_W-1:0] s_tw_entry,

    input  wire                  s_db_valid,
    output wire                  s_db_ready,
    input  wire [`BSR_EQN_W-1:0] s_db_eqn,
    input  wire [`BSR_IDX_W-1:0] s_db_consumer,
    input  wire                  s_db_arm,

    // EQE write errors
    input wire                  err_valid,
    input wire [`BSR_EQN_W-1:0] err_eqn,

    // completion events, each after its CQE write
    input  wire                   s_fire_valid,
    output wire                   s_fire_ready,
    input  wire [ `BSR_EQN_W-1:0] s_fire_eqn,
    input  wire [ `BSR_CQN_W-1:0] s_fire_cqn,
    input  wire [`BSR_WSEQ_W-1:0] s_fire_seq,

    // CQ errors
    input  wire                           s_ring_valid,
    output wire                           s_ring_ready,
    input  wire [  `BSR_EVENT_TYPE_W-1:0] s_ring_type,
    input  wire [`BSR_EVENT_SOURCE_W-1:0] s_ring_source,
    input  wire [         `BSR_EQN_W-1:0] s_ring_eqn,

    // asynchronous events for EQ 0
    input  wire                           s_misc_valid,
    output wire                           s_misc_ready,
    input  wire [  `BSR_EVENT_TYPE_W-1:0] s_misc_type,
    input  wire [`BSR_EVENT_SOURCE_W-1:0] s_misc_source,

    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    // EQE writes
    output wire                   m_eqe_valid,
    input  wire                   m_eqe_ready,
    output wire [`BSR_ADDR_W-1:0] m_eqe_addr,
    output wire [`BSR_DATA_W-1:0] m_eqe_data,
    output wire [ `BSR_EQN_W-1:0] m_eqe_eqn,
    output wire                   m_eqe_msix,
    output wire [ `BSR_VEC_W-1:0] m_eqe_vec,

    // MSI-X writes, each after its EQE write
    input  wire                   s_irq_valid,
    output wire                   s_irq_ready,
    input  wire [ `BSR_VEC_W-1:0] s_irq_vec,
    input  wire [`BSR_WSEQ_W-1:0] s_irq_seq,

    output wire [`BSR_VEC_W-1:0] m_msix_rd_index,
    input wire [`BSR_MSIX_ENTRY_W-1:0] s_msix_rd_data,

    // vector masks of the table, and the pending bits
    input  wire [`BSR_NUM_VEC-1:0] s_msix_mask,
    output wire [`BSR_NUM_VEC-1:0] m_msix_pending,

    output wire                   m_msix_valid,
    input  wire                   m_msix_ready,
    output wire [`BSR_ADDR_W-1:0] m_msix_addr,
    output wire [`BSR_DATA_W-1:0] m_msix_data,

    output reg drop_pulse
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam EQN_W = `BSR_EQN_W;
  localparam VEC_W = `BSR_VEC_W;
  localparam IDX_W = `BSR_IDX_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam DATA_W = `BSR_DATA_W;
  localparam NUM_EQ = `BSR_NUM_EQ;
  localparam NUM_VEC = `BSR_NUM_VEC;
  localparam EQE_LANES = DATA_W / 128;
  localparam EQE_LANE_W = $clog2(EQE_LANES);
  localparam WORD_LANES = DATA_W / 32;
  localparam WORD_LANE_W = $clog2(WORD_LANES);
  localparam FIRE_W = EQN_W + `BSR_CQN_W + SEQ_W;
  localparam IRQ_W = VEC_W + SEQ_W;
  localparam WAIT_DEPTH = 512;
  localparam WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);

  integer i;

  // EQ configuration and state in flops
  reg [63:0] base_reg[0:NUM_EQ-1];
  reg [4:0] log_reg[0:NUM_EQ-1];
  reg [VEC_W-1:0] vec_reg[0:NUM_EQ-1];
  reg [NUM_EQ-1:0] valid_reg;
  reg [NUM_EQ-1:0] msix_en_reg;
  reg [NUM_EQ-1:0] arm_reg;
  reg [NUM_EQ-1:0] err_reg;
  reg [IDX_W-1:0] producer_reg[0:NUM_EQ-1];
  reg [IDX_W-1:0] consumer_reg[0:NUM_EQ-1];

  // completion events wait for their CQE write
  wire fire_valid;
  wire fire_ready;
  wire [FIRE_W-1:0] fire_word;
  wire [WAIT_COUNT_W-1:0] fire_count;

  bsr_fifo_ram #(
      .WIDTH(FIRE_W),
      .DEPTH(WAIT_DEPTH)
  ) u_fire_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_fire_valid),
      .s_ready(s_fire_ready),
      .s_data({s_fire_eqn, s_fire_cqn, s_fire_seq}),
      .m_valid(fire_valid),
      .m_ready(fire_ready),
      .m_data(fire_word),
      .count(fire_count)
  );

  wire [SEQ_W-1:0] fire_gap = s_wr_done_seq - fire_word[SEQ_W-1:0];
  wire fire_due = fire_valid && (fire_gap != {SEQ_W{1'b0}}) && !fire_gap[SEQ_W-1];

  // pick one event; table writes keep the state to themselves
  wire [2:0] event_req = s_tw_valid ? 3'b000 : {s_misc_valid, s_ring_valid, fire_due};
  wire [2:0] event_grant;
  reg e2_valid_reg;
  reg out_valid_reg;
  wire out_free = !out_valid_reg || m_eqe_ready;
  wire e2_free = !e2_valid_reg || out_free;
  wire event_take = e2_free && (|event_req);

  bsr_arb_rr #(
      .N(3)
  ) u_event_arb (
      .clk(clk),
      .rst(rst),
      .req(event_req),
      .accept(event_take),
      .grant(event_grant)
  );

  assign fire_ready   = event_take && event_grant[0];
  assign s_ring_ready = !rst && event_take && event_grant[1];
  assign s_misc_ready = !rst && event_take && event_grant[2];

  reg [EQN_W-1:0] ev_eqn;
  reg [7:0] ev_type;
  reg [23:0] ev_source;

  always @(*) begin
    if (event_grant[0]) begin
      ev_eqn = fire_word[FIRE_W-1-:EQN_W];
      ev_type = `BSR_EQE_COMPLETION;
      ev_source = {12'd0, fire_word[SEQ_W+:`BSR_CQN_W]};
    end else if (event_grant[1]) begin
      ev_eqn = s_ring_eqn;
      ev_type = s_ring_type;
      ev_source = s_ring_source;
    end else begin
      ev_eqn = {EQN_W{1'b0}};
      ev_type = s_misc_type;
      ev_source = s_misc_source;
    end
  end

  // stage 1: place the event in its EQ
  wire [IDX_W-1:0] producer = producer_reg[ev_eqn];
  wire [IDX_W-1:0] used = producer - consumer_reg[ev_eqn];
  wire [4:0] log_size = log_reg[ev_eqn];
  wire [IDX_W:0] size = {{IDX_W{1'b0}}, 1'b1} << log_size;
  wire full = {1'b0, used} >= size;
  wire usable = valid_reg[ev_eqn] && !err_reg[ev_eqn];
  wire place = event_take && usable && !full;
  wire interrupt = arm_reg[ev_eqn] && msix_en_reg[ev_eqn];

  assign s_tw_ready = !rst;
  assign s_db_ready = !rst && !s_tw_valid;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NUM_EQ{1'b0}};
      msix_en_reg <= {NUM_EQ{1'b0}};
      arm_reg <= {NUM_EQ{1'b0}};
      err_reg <= {NUM_EQ{1'b0}};
      for (i = 0; i < NUM_EQ; i = i + 1) begin
        producer_reg[i] <= {IDX_W{1'b0}};
        consumer_reg[i] <= {IDX_W{1'b0}};
      end
    end else begin
      if (place) begin
        producer_reg[ev_eqn] <= producer + 1'b1;
        if (interrupt) begin
          arm_reg[ev_eqn] <= 1'b0;
        end
      end
      if (event_take && usable && full) begin
        err_reg[ev_eqn] <= 1'b1;
      end
      if (err_valid) begin
        err_reg[err_eqn] <= 1'b1;
      end
      if (s_db_valid && s_db_ready) begin
        consumer_reg[s_db_eqn] <= s_db_consumer;
        if (s_db_arm) begin
          arm_reg[s_db_eqn] <= 1'b1;
        end
      end
      if (s_tw_valid) begin
        valid_reg[s_tw_eqn] <= s_tw_entry[`BSR_EQE_T_VALID];
        msix_en_reg[s_tw_eqn] <= s_tw_entry[`BSR_EQE_T_MSIX_EN];
        arm_reg[s_tw_eqn] <= 1'b0;
        err_reg[s_tw_eqn] <= 1'b0;
        producer_reg[s_tw_eqn] <= {IDX_W{1'b0}};
        consumer_reg[s_tw_eqn] <= {IDX_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (s_tw_valid) begin
      base_reg[s_tw_eqn] <= s_tw_entry[`BSR_EQE_T_BASE];
      log_reg[s_tw_eqn]  <= s_tw_entry[`BSR_EQE_T_LOG];
      vec_reg[s_tw_eqn]  <= s_tw_entry[`BSR_EQE_T_VEC];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= event_take && !place;
    end
  end

  // stage 2: low half of the entry address
  reg [EQN_W-1:0] e2_eqn_reg;
  reg [7:0] e2_type_reg;
  reg [23:0] e2_source_reg;
  reg e2_owner_reg;
  reg e2_msix_reg;
  reg [VEC_W-1:0] e2_vec_reg;
  reg [63:0] e2_base_reg;
  reg [IDX_W-1:0] e2_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      e2_valid_reg <= 1'b0;
    end else if (e2_free) begin
      e2_valid_reg <= place;
    end
  end

  always @(posedge clk) begin
    if (place) begin
      e2_eqn_reg <= ev_eqn;
      e2_type_reg <= ev_type;
      e2_source_reg <= ev_source;
      e2_owner_reg <= !producer[log_size[3:0]];
      e2_msix_reg <= interrupt;
      e2_vec_reg <= vec_reg[ev_eqn];
      e2_base_reg <= base_reg[ev_eqn];
      e2_slot_reg <= producer & (size[IDX_W-1:0] - 1'b1);
    end
  end

  wire [32:0] addr_lo_2 = {1'b0, e2_base_reg[31:0]} + {13'd0, e2_slot_reg, 4'd0};

  // stage 3: high half, the entry on its lanes
  reg [ADDR_W-1:0] out_addr_reg;
  reg [127:0] out_entry_reg;
  reg [EQN_W-1:0] out_eqn_reg;
  reg out_msix_reg;
  reg [VEC_W-1:0] out_vec_reg;
  reg [127:0] entry_2;

  always @(*) begin
    entry_2 = 128'd0;
    entry_2[`BSR_EQE_TYPE] = e2_type_reg;
    entry_2[`BSR_EQE_SOURCE] = e2_source_reg;
    entry_2[`BSR_EQE_OWNER] = e2_owner_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= e2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (out_free && e2_valid_reg) begin
      out_addr_reg  <= {e2_base_reg[63:32] + {31'd0, addr_lo_2[32]}, addr_lo_2[31:0]};
      out_entry_reg <= entry_2;
      out_eqn_reg   <= e2_eqn_reg;
      out_msix_reg  <= e2_msix_reg;
      out_vec_reg   <= e2_vec_reg;
    end
  end

  wire [EQE_LANE_W-1:0] eqe_lane = out_addr_reg[4+:EQE_LANE_W];

  assign m_eqe_valid = out_valid_reg;
  assign m_eqe_addr  = out_addr_reg;
  assign m_eqe_data  = {{(DATA_W - 128) {1'b0}}, out_entry_reg} << (eqe_lane * 128);
  assign m_eqe_eqn   = out_eqn_reg;
  assign m_eqe_msix  = out_msix_reg;
  assign m_eqe_vec   = out_vec_reg;

  // MSI-X writes wait for their EQE write
  wire irq_valid;
  wire irq_ready;
  wire [IRQ_W-1:0] irq_word;
  wire [WAIT_COUNT_W-1:0] irq_count;

  bsr_fifo_ram #(
      .WIDTH(IRQ_W),
      .DEPTH(WAIT_DEPTH)
  ) u_irq_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_irq_valid),
      .s_ready(s_irq_ready),
      .s_data({s_irq_vec, s_irq_seq}),
      .m_valid(irq_valid),
      .m_ready(irq_ready),
      .m_data(irq_word),
      .count(irq_count)
  );

  wire [SEQ_W-1:0] irq_gap = s_wr_done_seq - irq_word[SEQ_W-1:0];
  wire irq_due = irq_valid && (irq_gap != {SEQ_W{1'b0}}) && !irq_gap[SEQ_W-1];

  // Pending bits of masked vectors. The mask copy is a cycle late, which is
  // harmless because the entry read checks the mask again before a send.
  reg [NUM_VEC-1:0] pending_reg;
  reg [NUM_VEC-1:0] mask_copy_reg;
  wire [NUM_VEC-1:0] resend = pending_reg & ~mask_copy_reg;
  wire resend_any = |resend;
  reg [VEC_W-1:0] resend_vec;

  always @(*) begin
    resend_vec = {VEC_W{1'b0}};
    for (i = NUM_VEC - 1; i >= 0; i = i - 1) begin
      if (resend[i]) begin
        resend_vec = i[VEC_W-1:0];
      end
    end
  end

  // present the vector, take the entry a cycle later, then write its message
  // or leave it pending while the vector is masked
  localparam [1:0] IRQ_IDLE = 2'd0;
  localparam [1:0] IRQ_INDEX = 2'd1;
  localparam [1:0] IRQ_READ = 2'd2;
  localparam [1:0] IRQ_SEND = 2'd3;

  reg [1:0] irq_state_reg;
  reg [VEC_W-1:0] irq_index_reg;
  reg irq_resend_reg;
  reg [ADDR_W-1:0] msix_addr_reg;
  reg [31:0] msix_word_reg;
  wire irq_masked = s_msix_rd_data[`BSR_MSIX_MASK];

  assign irq_ready = (irq_state_reg == IRQ_READ) && !irq_resend_reg;
  assign m_msix_rd_index = irq_index_reg;
  assign m_msix_pending = pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      irq_state_reg <= IRQ_IDLE;
    end else begin
      case (irq_state_reg)
        IRQ_IDLE: begin
          if (resend_any || irq_due) begin
            irq_state_reg <= IRQ_INDEX;
          end
        end
        IRQ_INDEX: begin
          irq_state_reg <= IRQ_READ;
        end
        IRQ_READ: begin
          irq_state_reg <= irq_masked ? IRQ_IDLE : IRQ_SEND;
        end
        default: begin
          if (m_msix_ready) begin
            irq_state_reg <= IRQ_IDLE;
          end
        end
      endcase
    end
  end

  // set a pending bit for a masked message, clear it when a message leaves
  always @(posedge clk) begin
    if (rst) begin
      pending_reg   <= {NUM_VEC{1'b0}};
      mask_copy_reg <= {NUM_VEC{1'b1}};
    end else begin
      mask_copy_reg <= s_msix_mask;
      if (irq_state_reg == IRQ_READ && irq_masked && !irq_resend_reg) begin
        pending_reg[irq_index_reg] <= 1'b1;
      end
      if (m_msix_valid && m_msix_ready) begin
        pending_reg[irq_index_reg] <= 1'b0;
      end
    end
  end

  // Reset the index and load it only from a pending bit or a queued entry,
  // because it drives the table read address in every cycle and the empty
  // queue holds unknown data. Pending bits go ahead of the queue.
  always @(posedge clk) begin
    if (rst) begin
      irq_index_reg  <= {VEC_W{1'b0}};
      irq_resend_reg <= 1'b0;
    end else if (irq_state_reg == IRQ_IDLE) begin
      if (resend_any) begin
        irq_index_reg  <= resend_vec;
        irq_resend_reg <= 1'b1;
      end else if (irq_valid) begin
        irq_index_reg  <= irq_word[SEQ_W+:VEC_W];
        irq_resend_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (irq_state_reg == IRQ_READ) begin
      msix_addr_reg <= s_msix_rd_data[`BSR_MSIX_ADDR];
      msix_word_reg <= s_msix_rd_data[`BSR_MSIX_DATA];
    end
  end

  wire [WORD_LANE_W-1:0] word_lane = msix_addr_reg[2+:WORD_LANE_W];

  assign m_msix_valid = (irq_state_reg == IRQ_SEND);
  assign m_msix_addr  = msix_addr_reg;
  assign m_msix_data  = {{(DATA_W - 32) {1'b0}}, msix_word_reg} << (word_lane * 32);

  wire unused_ok = &{1'b0, fire_count, irq_count, s_msix_rd_data[127:97], s_tw_entry[255:82],
      s_tw_entry[79:78], s_tw_entry[71:69], 1'b0};

endmodule
