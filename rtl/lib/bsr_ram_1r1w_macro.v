// Dual-port RAM built from fakeregfile macros

module bsr_ram_1r1w_macro #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input wire clk,
    input wire wr_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  // The 128x64 register file is not used, because its model places M4 power
  // straps within corner spacing of its pins, which no route can clear. A
  // 128-word array takes two 64-word macros instead.
  localparam KIND_COUNT = 2;

  // macro table, area in um^2
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 32;
        default: kind_depth = 64;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 46;
        default: kind_width = 64;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0: kind_area = 82;
        default: kind_area = 229;
      endcase
    end
  endfunction

  // LEF outline, in units of 10 nm
  function integer kind_size_x;
    input integer kind;
    begin
      case (kind)
        0: kind_size_x = 608;
        default: kind_size_x = 836;
      endcase
    end
  endfunction

  function integer kind_size_y;
    input integer kind;
    begin
      case (kind)
        0: kind_size_y = 1680;
        default: kind_size_y = 2800;
      endcase
    end
  endfunction

  `include "lib/bsr_ram_macro_cost.vh"

  localparam KIND = best_kind(DEPTH, WIDTH);
  localparam TILE_DEPTH = kind_depth(KIND);
  localparam TILE_WIDTH = kind_width(KIND);
  localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [PADDED_WIDTH-1:0] wr_data_padded;
  wire [TILE_ADDR_WIDTH-1:0] wr_tile_addr;
  wire [TILE_ADDR_WIDTH-1:0] rd_tile_addr;
  wire [ROW_WIDTH-1:0] wr_row;
  wire [ROW_WIDTH-1:0] rd_row;
  wire [ROWS*PADDED_WIDTH-1:0] rows_rd_data;
  reg [ROW_WIDTH-1:0] rd_row_reg;
  reg [ROW_WIDTH-1:0] rd_row_next;
  reg [PADDED_WIDTH-1:0] rd_data_mux;
  integer i;

  // split the addresses into row and tile address
  generate
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign wr_data_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_padded = wr_data;
    end

    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign rd_row = rd_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign wr_tile_addr = wr_addr[TILE_ADDR_WIDTH-1:0];
      assign rd_tile_addr = rd_addr[TILE_ADDR_WIDTH-1:0];
    end else if (ADDR_WIDTH < TILE_ADDR_WIDTH) begin : g_short_addr
      assign wr_row = 1'b0;
      assign rd_row = 1'b0;
      assign wr_tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
      assign rd_tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
    end else begin : g_one_row
      assign wr_row = 1'b0;
      assign rd_row = 1'b0;
      assign wr_tile_addr = wr_addr;
      assign rd_tile_addr = rd_addr;
    end
  endgenerate

  // macro array
  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_wr_en = wr_en && (wr_row == r);
      wire row_rd_en = rd_en && (rd_row == r);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        bsr_ram_1r1w_tile #(
            .KIND(KIND),
            .ADDR_WIDTH(TILE_ADDR_WIDTH),
            .DATA_WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk(clk),
            .wr_en(row_wr_en),
            .wr_addr(wr_tile_addr),
            .wr_data(wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en(row_rd_en),
            .rd_addr(rd_tile_addr),
            .rd_data(rows_rd_data[r*PADDED_WIDTH+c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  // remember which row a read went to
  always @(*) begin
    rd_row_next = rd_row_reg;
    if (rd_en) begin
      rd_row_next = rd_row;
    end
  end

  always @(posedge clk) begin
    rd_row_reg <= rd_row_next;
  end

  // select the read row
  always @(*) begin
    rd_data_mux = {PADDED_WIDTH{1'b0}};
    for (i = 0; i < ROWS; i = i + 1) begin
      if (rd_row_reg == i[ROW_WIDTH-1:0]) begin
        rd_data_mux = rows_rd_data[i*PADDED_WIDTH+:PADDED_WIDTH];
      end
    end
  end

  assign rd_data = rd_data_mux[WIDTH-1:0];

endmodule
