// Dual-port RAM, one read and one write port

module bsr_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input wire clk,
    input wire rst,
    input wire wr_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT_BITS = 4096;

  // A read returns its word on rd_data in the next cycle and holds it until
  // the next read. A read of the address being written in the same cycle
  // returns the old word in both the flop and the macro form, so callers that
  // need the new word must bypass it themselves.
  generate
    if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro
      bsr_ram_1r1w_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
