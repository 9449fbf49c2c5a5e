// Single-port RAM built from fakeram7 macros

module bsr_ram_sp_macro #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64
) (
    input wire clk,
    input wire en,
    input wire wr_en,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam KIND_COUNT = 9;

  // macro table, area in um^2
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 64;
        1: kind_depth = 64;
        2: kind_depth = 64;
        3: kind_depth = 64;
        4: kind_depth = 128;
        5: kind_depth = 256;
        6: kind_depth = 256;
        7: kind_depth = 256;
        default: kind_depth = 2048;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 21;
        1: kind_width = 25;
        2: kind_width = 28;
        3: kind_width = 256;
        4: kind_width = 64;
        5: kind_width = 32;
        6: kind_width = 34;
        7: kind_width = 256;
        default: kind_width = 39;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0: kind_area = 56;
        1: kind_area = 67;
        2: kind_area = 75;
        3: kind_area = 1517;
        4: kind_area = 344;
        5: kind_area = 344;
        6: kind_area = 365;
        7: kind_area = 2752;
        default: kind_area = 3354;
      endcase
    end
  endfunction

  // LEF outline, in units of 10 nm
  function integer kind_size_x;
    input integer kind;
    begin
      case (kind)
        0: kind_size_x = 551;
        1: kind_size_x = 1311;
        2: kind_size_x = 1463;
        3: kind_size_x = 3325;
        4: kind_size_x = 1672;
        5: kind_size_x = 836;
        6: kind_size_x = 893;
        7: kind_size_x = 3325;
        default: kind_size_x = 2033;
      endcase
    end
  endfunction

  function integer kind_size_y;
    input integer kind;
    begin
      case (kind)
        0: kind_size_y = 1120;
        1: kind_size_y = 600;
        2: kind_size_y = 600;
        3: kind_size_y = 4680;
        4: kind_size_y = 2160;
        5: kind_size_y = 4200;
        6: kind_size_y = 4200;
        7: kind_size_y = 8400;
        default: kind_size_y = 16660;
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
  wire [TILE_ADDR_WIDTH-1:0] tile_addr;
  wire [ROW_WIDTH-1:0] row;
  wire [ROWS*PADDED_WIDTH-1:0] rows_rd_data;
  reg [ROW_WIDTH-1:0] rd_row_reg;
  reg [ROW_WIDTH-1:0] rd_row_next;
  reg [PADDED_WIDTH-1:0] rd_data_mux;
  integer i;

  // split the address into row and tile address
  generate
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign wr_data_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign wr_data_padded = wr_data;
    end

    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign tile_addr = addr[TILE_ADDR_WIDTH-1:0];
    end else if (ADDR_WIDTH < TILE_ADDR_WIDTH) begin : g_short_addr
      assign row = 1'b0;
      assign tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
    end else begin : g_one_row
      assign row = 1'b0;
      assign tile_addr = addr;
    end
  endgenerate

  // macro array
  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_en = en && (row == r);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        bsr_ram_sp_tile #(
            .KIND(KIND),
            .ADDR_WIDTH(TILE_ADDR_WIDTH),
            .DATA_WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk(clk),
            .en(row_en),
            .wr_en(wr_en),
            .addr(tile_addr),
            .wr_data(wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_data(rows_rd_data[r*PADDED_WIDTH+c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  endgenerate

  // remember which row a read went to
  always @(*) begin
    rd_row_next = rd_row_reg;
    if (en && !wr_en) begin
      rd_row_next = row;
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
