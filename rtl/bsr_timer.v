// Timer wheel

`include "bsr_defs.vh"

module bsr_timer #(
    parameter NUM_QP = `BSR_NUM_QP,
    parameter COUNT_W = 17,
    parameter BUF_DEPTH = 16,
    parameter RESULT_SLOTS = 3
) (
    input wire clk,
    input wire rst,

    input wire tick,

    input wire s_arm_valid,
    output wire s_arm_ready,
    input wire [`BSR_QPN_W-1:0] s_arm_qpn,
    input wire [1:0] s_arm_kind,
    input wire [7:0] s_arm_gen,
    input wire [15:0] s_arm_ticks,

    input wire s_wait_free,
    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,

    output wire [255:0] fire_valid,
    output wire [`BSR_QPN_W-1:0] fire_qpn
);

  localparam BANKS = 32;
  localparam LANES = 8;
  localparam ROWS = NUM_QP / (BANKS * LANES);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam QPN_HIGH_W = `BSR_QPN_W - 8;

  // Row r is read at phase SCAN_START + r and its expiries are recorded two
  // cycles later. The first two phases after a tick let the last window
  // writes finish.
  localparam PHASE_W = 9;
  localparam [PHASE_W-1:0] PHASE_MAX = {PHASE_W{1'b1}};
  localparam SCAN_START = 2;
  localparam FIRE_OFFSET = SCAN_START + 2;
  localparam SCAN_STOP = SCAN_START + ROWS;
  localparam WINDOW_START = SCAN_START + ROWS + 2;
  localparam LAST = ROWS - 1;
  localparam [PHASE_W-1:0] SCAN_FIRST = SCAN_START[PHASE_W-1:0];
  localparam [PHASE_W-1:0] SCAN_END = SCAN_STOP[PHASE_W-1:0];
  localparam [PHASE_W-1:0] WINDOW_FIRST = WINDOW_START[PHASE_W-1:0];
  localparam [PHASE_W-1:0] FIRE_PHASE = FIRE_OFFSET[PHASE_W-1:0];
  localparam [ROW_W-1:0] SCAN_ROW_OFFSET = SCAN_START[ROW_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = LAST[ROW_W-1:0];

  integer b;
  integer l;

  // tick counters
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [COUNT_W-1:0] count_reg;
  reg synced_reg;
  reg scan_period_reg;

  // clearing sweep
  reg sweep_reg;
  reg [ROW_W-1:0] sweep_row_reg;

  // scan delay line
  reg scan_d1_reg;
  reg scan_d2_reg;
  reg [ROW_W-1:0] scan_row_d1_reg;
  reg [ROW_W-1:0] scan_row_d2_reg;

  // accepted arm
  reg stage_valid_reg;
  reg [`BSR_QPN_W-1:0] stage_qpn_reg;
  reg [1:0] stage_kind_reg;
  reg [7:0] stage_gen_reg;
  reg [15:0] stage_ticks_reg;
  reg stage_late_reg;
  reg [COUNT_W-1:0] stage_count_reg;

  // bank fan-in
  reg [255:0] due_word;
  reg [255:0] fire_word;
  reg stage_bank_ready;

  wire [BANKS-1:0] push_ready;
  wire [BANKS-1:0] take_valid;
  wire [BANKS-1:0] take_room;
  wire [ROW_W-1:0] take_row;
  wire [255:0] take_mask;
  wire [BANKS*8-1:0] bank_due;
  wire [BANKS*8-1:0] bank_fire;
  wire [255:0] result_mask;
  wire [BANKS*ROW_W-1:0] result_row;
  wire [511:0] result_kind;
  wire [2047:0] result_gen;
  wire [BANKS-1:0] pick_valid;
  wire [2:0] pick_lane;

  wire scan_read = scan_period_reg && (phase_reg >= SCAN_FIRST) && (phase_reg < SCAN_END);
  wire [ROW_W-1:0] scan_row = phase_reg[ROW_W-1:0] - SCAN_ROW_OFFSET;
  wire window = !sweep_reg && !tick && (phase_reg >= WINDOW_FIRST);

  wire [4:0] stage_bank = stage_qpn_reg[4:0];
  wire [2:0] stage_lane = stage_qpn_reg[7:5];
  wire [ROW_W-1:0] stage_row = stage_qpn_reg[8+:ROW_W];
  wire stage_move = stage_valid_reg && stage_bank_ready;
  wire arm_open = !sweep_reg && synced_reg;
  wire arm_take = s_arm_valid && s_arm_ready;
  wire [ROW_W-1:0] next_row = arm_take ? s_arm_qpn[8+:ROW_W] : stage_row;
  wire [2:0] next_lane = arm_take ? s_arm_qpn[7:5] : stage_lane;
  wire [4:0] next_bank = arm_take ? s_arm_qpn[4:0] : stage_bank;
  wire next_valid = arm_take || (stage_valid_reg && !stage_move);

  // An arm taken after its row's record slot in this tick is one tick
  // further out, so the first scan it meets is never before the expiry.
  wire [ROW_W-1:0] arm_row = s_arm_qpn[8+:ROW_W];
  wire [PHASE_W-1:0] arm_fire_phase = {{(PHASE_W - ROW_W) {1'b0}}, arm_row} + FIRE_PHASE;
  wire arm_late = phase_reg > arm_fire_phase;

  // deadline of the staged arm
  wire [COUNT_W-1:0] stage_ticks;
  wire [COUNT_W-1:0] stage_deadline = stage_count_reg + stage_ticks + {{(COUNT_W - 1) {1'b0}}, stage_late_reg};

  generate
    if (COUNT_W > 16) begin : g_wide_count
      assign stage_ticks = {{(COUNT_W - 16) {1'b0}}, stage_ticks_reg};
    end else begin : g_narrow_count
      assign stage_ticks = stage_ticks_reg[COUNT_W-1:0];
    end
  endgenerate

  assign s_arm_ready = arm_open && (!stage_valid_reg || stage_move);

  // advance the phase within the tick
  always @(*) begin
    phase_next = phase_reg;
    if (tick) begin
      phase_next = {PHASE_W{1'b0}};
    end else if (phase_reg != PHASE_MAX) begin
      phase_next = phase_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_MAX;
      count_reg <= {COUNT_W{1'b0}};
      synced_reg <= 1'b0;
      scan_period_reg <= 1'b0;
      sweep_reg <= 1'b1;
      sweep_row_reg <= {ROW_W{1'b0}};
      scan_d1_reg <= 1'b0;
      scan_d2_reg <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      if (tick) begin
        count_reg <= count_reg + 1'b1;
        synced_reg <= 1'b1;
        scan_period_reg <= !sweep_reg;
      end

      if (sweep_reg) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        if (sweep_row_reg == LAST_ROW) begin
          sweep_reg <= 1'b0;
        end
      end

      scan_d1_reg <= scan_read;
      scan_d2_reg <= scan_d1_reg;

      if (arm_take) begin
        stage_valid_reg <= 1'b1;
      end else if (stage_move) begin
        stage_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    scan_row_d1_reg <= scan_row;
    scan_row_d2_reg <= scan_row_d1_reg;
    if (arm_take) begin
      stage_qpn_reg   <= s_arm_qpn;
      stage_kind_reg  <= s_arm_kind;
      stage_gen_reg   <= s_arm_gen;
      stage_ticks_reg <= s_arm_ticks;
      stage_late_reg  <= arm_late;
      stage_count_reg <= count_reg;
    end
  end

  // banks
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      bsr_timer_bank #(
          .ROWS(ROWS),
          .ROW_W(ROW_W),
          .COUNT_W(COUNT_W),
          .BUF_DEPTH(BUF_DEPTH),
          .SLOTS(RESULT_SLOTS)
      ) u_bank (
          .clk(clk),
          .rst(rst),
          .sweep(sweep_reg),
          .sweep_row(sweep_row_reg),
          .scan_read(scan_read),
          .scan_row(scan_row),
          .window(window),
          .now(count_reg),
          .s_push_valid(stage_valid_reg && (stage_bank == g)),
          .s_push_ready(push_ready[g]),
          .s_push_row(stage_row),
          .s_push_lane(stage_lane),
          .s_push_kind(stage_kind_reg),
          .s_push_gen(stage_gen_reg),
          .s_push_deadline(stage_deadline),
          .s_next_row(next_row),
          .s_next_lane(next_lane),
          .s_next_valid(next_valid && (next_bank == g)),
          .take_valid(take_valid[g]),
          .take_room(take_room[g]),
          .take_row(take_row),
          .take_mask(take_mask[g*8+:8]),
          .due(bank_due[g*8+:8]),
          .fire(bank_fire[g*8+:8]),
          .result_mask(result_mask[g*8+:8]),
          .result_row(result_row[g*ROW_W+:ROW_W]),
          .result_kind(result_kind[g*16+:16]),
          .result_gen(result_gen[g*64+:64]),
          .pick_valid(pick_valid[g]),
          .pick_lane(pick_lane)
      );
    end
  endgenerate

  // gather the scanned row, bit index equal to the QPN's low byte
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        due_word[l*BANKS+b]  = bank_due[b*LANES+l];
        fire_word[l*BANKS+b] = bank_fire[b*LANES+l];
      end
    end

    stage_bank_ready = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (stage_bank == b[4:0]) begin
        stage_bank_ready = push_ready[b];
      end
    end
  end

  bsr_timer_deliver #(
      .ROWS (ROWS),
      .ROW_W(ROW_W)
  ) u_deliver (
      .clk(clk),
      .rst(rst),
      .bitmap_free(!sweep_reg && (phase_reg >= WINDOW_FIRST)),
      .bitmap_write(sweep_reg || scan_d2_reg),
      .bitmap_row(sweep_reg ? sweep_row_reg : scan_row_d2_reg),
      .bitmap_data(sweep_reg ? 256'd0 : due_word),
      .take_valid(take_valid),
      .take_room(take_room),
      .take_row(take_row),
      .take_mask(take_mask),
      .result_mask(result_mask),
      .result_row(result_row),
      .result_kind(result_kind),
      .result_gen(result_gen),
      .pick_valid(pick_valid),
      .pick_lane(pick_lane),
      .s_wait_free(s_wait_free),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data)
  );

  // debug view of the expiries recorded in this cycle
  assign fire_valid = scan_d2_reg ? fire_word : 256'd0;

  generate
    if (ROW_W < QPN_HIGH_W) begin : g_short_row
      assign fire_qpn = {{(QPN_HIGH_W - ROW_W) {1'b0}}, scan_row_d2_reg, 8'd0};
    end else begin : g_full_row
      assign fire_qpn = {scan_row_d2_reg[QPN_HIGH_W-1:0], 8'd0};
    end
  endgenerate

endmodule
