// Slice fill port

`include "bsr_defs.vh"

module bsr_slice_fill (
    input wire clk,
    input wire rst,
    input wire pipe_empty,

    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    output wire fill_do,
    output wire fill_pending,
    output wire fill_done
);

  localparam SLOT_W = `BSR_SLOT_W;

  localparam MT_IDLE = 1'b0;
  localparam MT_DONE = 1'b1;

  reg fill_state_reg;
  reg [SLOT_W-1:0] fill_slot_reg;

  assign fill_do = s_fill_valid && fill_state_reg == MT_IDLE && pipe_empty;

  // A fill already written no longer holds off a writeback of another slot;
  // other owners may take the two in the opposite order.
  wire fill_taken = fill_state_reg == MT_DONE && fill_slot_reg == s_fill_slot;
  assign fill_pending = s_fill_valid && !fill_taken;

  // Hold ready until valid falls or the slot changes, because the cache waits
  // for the ready of every owner at once. A new slot is a new fill.
  always @(posedge clk) begin
    if (rst) begin
      fill_state_reg <= MT_IDLE;
    end else if (!s_fill_valid || (fill_state_reg == MT_DONE && !fill_taken)) begin
      fill_state_reg <= MT_IDLE;
    end else if (fill_do) begin
      fill_state_reg <= MT_DONE;
    end
  end

  always @(posedge clk) begin
    if (fill_do) begin
      fill_slot_reg <= s_fill_slot;
    end
  end

  assign s_fill_ready = fill_taken && s_fill_valid;
  assign fill_done = fill_state_reg == MT_DONE;

endmodule
