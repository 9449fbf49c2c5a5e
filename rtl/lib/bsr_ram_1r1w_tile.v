// One fakeregfile macro of a dual-port RAM

module bsr_ram_1r1w_tile #(
    parameter KIND = 0,
    parameter ADDR_WIDTH = 5,
    parameter DATA_WIDTH = 46
) (
    input wire clk,
    input wire wr_en,
    input wire [ADDR_WIDTH-1:0] wr_addr,
    input wire [DATA_WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [DATA_WIDTH-1:0] rd_data
);

  wire [DATA_WIDTH-1:0] wr_mask = {DATA_WIDTH{1'b1}};

  generate
    case (KIND)
      0: begin : g_32x46
        fakeregfile_32x46 u_ram (
            .rclk(clk),
            .ren_in(rd_en),
            .raddr_in(rd_addr),
            .rdata_out(rd_data),
            .wclk(clk),
            .wen_in(wr_en),
            .waddr_in(wr_addr),
            .wdata_in(wr_data),
            .wmask_in(wr_mask)
        );
      end
      default:
      begin : g_64x64
        fakeregfile_64x64 u_ram (
            .rclk(clk),
            .ren_in(rd_en),
            .raddr_in(rd_addr),
            .rdata_out(rd_data),
            .wclk(clk),
            .wen_in(wr_en),
            .waddr_in(wr_addr),
            .wdata_in(wr_data),
            .wmask_in(wr_mask)
        );
      end
    endcase
  endgenerate

endmodule
