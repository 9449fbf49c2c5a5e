// Statistics counters

`include "bsr_defs.vh"

module bsr_csr_stats (
    input wire clk,
    input wire rst,
    input wire [`BSR_STAT_NUM-1:0] stat_inc,
    input wire clear_en,
    input wire [`BSR_STAT_NUM-1:0] clear_select,
    input wire [$clog2(`BSR_STAT_NUM)-1:0] rd_index,
    output wire [`BSR_STAT_W-1:0] rd_value
);

  localparam NUM = `BSR_STAT_NUM;
  localparam STAT_W = `BSR_STAT_W;

  reg [STAT_W-1:0] count_reg[0:NUM-1];

  // Clear the counters from a registered copy of rst, so that the reset input
  // and its buffer tree are not in series with the adders. The counters clear
  // a cycle late, and in the first cycle after reset they load that cycle's
  // event, so no event after reset is lost.
  reg count_rst_reg;

  always @(posedge clk) begin
    count_rst_reg <= rst;
  end

  // A clear drops the old count, and an event in the same cycle still counts.
  genvar k;
  generate
    for (k = 0; k < NUM; k = k + 1) begin : g_count
      wire clear_here = clear_en && clear_select[k];
      wire [STAT_W-1:0] base = clear_here ? {STAT_W{1'b0}} : count_reg[k];

      always @(posedge clk) begin
        if (count_rst_reg) begin
          count_reg[k] <= {{(STAT_W - 1) {1'b0}}, stat_inc[k] && !rst};
        end else begin
          count_reg[k] <= base + {{(STAT_W - 1) {1'b0}}, stat_inc[k]};
        end
      end
    end
  endgenerate

  // Read zero past the last counter
  assign rd_value = (rd_index < NUM) ? count_reg[rd_index] : {STAT_W{1'b0}};

endmodule
