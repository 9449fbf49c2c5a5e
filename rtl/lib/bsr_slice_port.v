// Slice fill and writeback port

`include "bsr_defs.vh"

module bsr_slice_port #(
    parameter SLICE_W = 64
) (
    input wire clk,
    input wire rst,
    input wire pipe_empty,

    // slice fill
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,
    output wire fill_do,
    output wire fill_done,

    // slice writeback
    input wire s_wb_valid,
    output wire s_wb_ready,
    input wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [SLICE_W-1:0] s_wb_data,
    output wire wb_read,
    input wire [SLICE_W-1:0] ram_rdata
);

  localparam SLOT_W = `BSR_SLOT_W;

  localparam [1:0] MT_IDLE = 2'd0;
  localparam [1:0] MT_READ = 2'd1;
  localparam [1:0] MT_DONE = 2'd2;

  reg [1:0] wb_state_reg;
  reg [SLOT_W-1:0] wb_slot_reg;
  reg [SLICE_W-1:0] wb_data_reg;
  wire fill_pending;

  bsr_slice_fill u_fill (
      .clk(clk),
      .rst(rst),
      .pipe_empty(pipe_empty),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .fill_do(fill_do),
      .fill_pending(fill_pending),
      .fill_done(fill_done)
  );

  assign wb_read = s_wb_valid && !fill_pending && wb_state_reg == MT_IDLE && pipe_empty;

  always @(posedge clk) begin
    if (wb_read) begin
      wb_slot_reg <= s_wb_slot;
    end
  end

  // writeback read
  always @(posedge clk) begin
    if (rst) begin
      wb_state_reg <= MT_IDLE;
    end else begin
      case (wb_state_reg)
        MT_IDLE: begin
          if (wb_read) begin
            wb_state_reg <= MT_READ;
          end
        end
        MT_READ: begin
          wb_state_reg <= MT_DONE;
        end
        default: begin
          if (!s_wb_valid || s_wb_slot != wb_slot_reg) begin
            wb_state_reg <= MT_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (wb_state_reg == MT_READ) begin
      wb_data_reg <= ram_rdata;
    end
  end

  assign s_wb_ready = wb_state_reg == MT_DONE && s_wb_valid && s_wb_slot == wb_slot_reg;
  assign s_wb_data  = wb_data_reg;

endmodule
