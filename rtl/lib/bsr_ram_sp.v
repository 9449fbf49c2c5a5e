// Single-port RAM

module bsr_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input wire clk,
    input wire rst,
    input wire en,
    input wire wr_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT_BITS = 4096;

  // A read (en high, wr_en low) returns its word on rd_data in the next cycle,
  // and the word is held until the next access. After a write rd_data is
  // undefined, because the macros do not hold their output across a write.
  generate
    if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro
      bsr_ram_sp_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .clk(clk),
          .en(en),
          .wr_en(wr_en),
          .addr(addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en && wr_en) begin
          mem_reg[addr] <= wr_data;
        end
        if (en && !wr_en) begin
          rd_data_reg <= mem_reg[addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
