// Pin counter proof harness

`include "bsr_defs.vh"

module bsr_qpc_pins_formal #(
    parameter SLOTS = 4,
    parameter SLOT_BITS = 2,
    parameter PIN_W = 3,
    parameter RELEASERS = 6
) (
    input wire clk,
    input wire rst,
    input wire net_pin,
    input wire [SLOT_BITS-1:0] net_pin_slot,
    input wire local_pin,
    input wire [SLOT_BITS-1:0] local_pin_slot,
    input wire [RELEASERS-1:0] s_pin_valid,
    input wire [RELEASERS*SLOT_BITS-1:0] pin_slot
);

  localparam SLOT_W = `BSR_SLOT_W;
  localparam [PIN_W:0] PIN_LIMIT = (1 << PIN_W) - 2;

  wire [RELEASERS-1:0] s_pin_ready;
  wire [SLOTS-1:0] pinned;
  reg [RELEASERS*SLOT_W-1:0] s_pin_slot;
  integer i;

  // widen the release slots to the port width
  always @(*) begin
    s_pin_slot = {RELEASERS * SLOT_W{1'b0}};
    for (i = 0; i < RELEASERS; i = i + 1) begin
      s_pin_slot[i*SLOT_W+:SLOT_BITS] = pin_slot[i*SLOT_BITS+:SLOT_BITS];
    end
  end

  bsr_qpc_pins #(
      .SLOTS(SLOTS),
      .SLOT_BITS(SLOT_BITS),
      .PIN_W(PIN_W),
      .RELEASERS(RELEASERS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_slot(s_pin_slot),
      .pinned(pinned)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      reg [PIN_W:0] held_reg;
      reg [1:0] landing_reg;
      reg [1:0] acquired;
      reg [RELEASERS:0] asked;
      reg [RELEASERS:0] released;
      integer r;

      // count pins and releases of this slot
      always @(*) begin
        acquired = {1'b0, net_pin && net_pin_slot == g} + {1'b0, local_pin && local_pin_slot == g};
        asked = 0;
        released = 0;
        for (r = 0; r < RELEASERS; r = r + 1) begin
          if (s_pin_valid[r] && pin_slot[r*SLOT_BITS+:SLOT_BITS] == g) begin
            asked = asked + 1'b1;
            if (s_pin_ready[r]) released = released + 1'b1;
          end
        end
      end

      // Releasers hold only pins they took, and the count stays in range.
      always @(*) begin
        if (!rst) begin
          assume (asked <= held_reg);
          assume (held_reg + acquired <= PIN_LIMIT);
        end
      end

      // Pins count at once, releases one cycle after their handshake.
      always @(posedge clk) begin
        if (rst) begin
          held_reg <= 0;
          landing_reg <= 2'd0;
        end else begin
          held_reg <= held_reg + acquired - released;
          landing_reg <= released[1:0];
        end
      end

      // every release lands once, and no count goes below zero
      always @(*) begin
        if (!rst) begin
          assert (released <= 2);
          assert ({1'b0, dut.count_reg[g]} + acquired >= landing_reg);
          assert ({1'b0, dut.count_reg[g]} == held_reg + landing_reg);
          assert (pinned[g] == (held_reg + landing_reg != 0));
        end
      end
    end
  endgenerate

endmodule
