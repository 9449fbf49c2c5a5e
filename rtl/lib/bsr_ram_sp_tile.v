// One fakeram7 macro of a single-port RAM

module bsr_ram_sp_tile #(
    parameter KIND = 0,
    parameter ADDR_WIDTH = 6,
    parameter DATA_WIDTH = 21
) (
    input wire clk,
    input wire en,
    input wire wr_en,
    input wire [ADDR_WIDTH-1:0] addr,
    input wire [DATA_WIDTH-1:0] wr_data,
    output wire [DATA_WIDTH-1:0] rd_data
);

  generate
    case (KIND)
      0: begin : g_64x21
        fakeram7_64x21 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      1: begin : g_64x25
        fakeram7_64x25 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      2: begin : g_64x28
        fakeram7_64x28 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      3: begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      4: begin : g_128x64
        fakeram7_128x64 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      5: begin : g_256x32
        fakeram7_256x32 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      6: begin : g_256x34
        fakeram7_256x34 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      7: begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
      default:
      begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .clk(clk),
            .ce_in(en),
            .we_in(wr_en),
            .addr_in(addr),
            .wd_in(wr_data),
            .rd_out(rd_data)
        );
      end
    endcase
  endgenerate

endmodule
