// Context cache pin counters

`include "bsr_defs.vh"

module bsr_qpc_pins #(
    parameter SLOTS = 1024,
    parameter SLOT_BITS = 10,
    parameter PIN_W = 8,
    parameter RELEASERS = 6
) (
    input wire clk,
    input wire rst,

    input wire net_pin,
    input wire [SLOT_BITS-1:0] net_pin_slot,
    input wire local_pin,
    input wire [SLOT_BITS-1:0] local_pin_slot,

    input wire [RELEASERS-1:0] s_pin_valid,
    output wire [RELEASERS-1:0] s_pin_ready,
    input wire [RELEASERS*`BSR_SLOT_W-1:0] s_pin_slot,

    output wire [SLOTS-1:0] pinned
);

  integer i;
  integer slot;

  // take up to two releases a cycle
  wire [RELEASERS-1:0] first_grant;
  wire [RELEASERS-1:0] second_grant;
  wire [RELEASERS-1:0] second_req = s_pin_valid & ~first_grant;

  bsr_arb_rr #(
      .N(RELEASERS)
  ) u_first (
      .clk(clk),
      .rst(rst),
      .req(s_pin_valid),
      .accept(!rst),
      .grant(first_grant)
  );

  bsr_arb_rr #(
      .N(RELEASERS)
  ) u_second (
      .clk(clk),
      .rst(rst),
      .req(second_req),
      .accept(!rst),
      .grant(second_grant)
  );

  assign s_pin_ready = rst ? {RELEASERS{1'b0}} : (first_grant | second_grant);

  reg [`BSR_SLOT_W-1:0] first_slot;
  reg [`BSR_SLOT_W-1:0] second_slot;
  always @(*) begin
    first_slot  = {`BSR_SLOT_W{1'b0}};
    second_slot = {`BSR_SLOT_W{1'b0}};
    for (i = 0; i < RELEASERS; i = i + 1) begin
      if (first_grant[i]) begin
        first_slot = s_pin_slot[i*`BSR_SLOT_W+:`BSR_SLOT_W];
      end
      if (second_grant[i]) begin
        second_slot = s_pin_slot[i*`BSR_SLOT_W+:`BSR_SLOT_W];
      end
    end
  end

  // register the releases before the counters
  reg release_a_reg;
  reg release_b_reg;
  reg [SLOT_BITS-1:0] release_a_slot_reg;
  reg [SLOT_BITS-1:0] release_b_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      release_a_reg <= 1'b0;
      release_b_reg <= 1'b0;
    end else begin
      release_a_reg <= |first_grant;
      release_b_reg <= |second_grant;
    end
  end

  always @(posedge clk) begin
    release_a_slot_reg <= first_slot[SLOT_BITS-1:0];
    release_b_slot_reg <= second_slot[SLOT_BITS-1:0];
  end

  // count pins per slot
  reg [PIN_W-1:0] count_reg[0:SLOTS-1];
  reg [PIN_W-1:0] count_next[0:SLOTS-1];
  reg [1:0] up;
  reg [1:0] down;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      up = {1'b0, net_pin && net_pin_slot == slot[SLOT_BITS-1:0]} +
          {1'b0, local_pin && local_pin_slot == slot[SLOT_BITS-1:0]};
      down = {1'b0, release_a_reg && release_a_slot_reg == slot[SLOT_BITS-1:0]} +
          {1'b0, release_b_reg && release_b_slot_reg == slot[SLOT_BITS-1:0]};
      count_next[slot] = count_reg[slot] + {{(PIN_W - 2) {1'b0}}, up} - {{(PIN_W - 2) {1'b0}}, down};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (rst) begin
        count_reg[slot] <= {PIN_W{1'b0}};
      end else begin
        count_reg[slot] <= count_next[slot];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_pinned
      assign pinned[g] = count_reg[g] != {PIN_W{1'b0}};
    end
  endgenerate

endmodule
