// Random access harness for the RAM wrappers

module lib_ram_harness #(
    parameter string KIND = "1r1w",
    parameter int DEPTH = 16,
    parameter int WIDTH = 8
) (
    input  logic clk,
    input  logic rst,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_valid;
  int reads;
  int collisions;

  if (KIND == "1r1w") begin : g_1r1w
    bsr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst(rst),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_sp
    assign en = wr_en || rd_en;

    bsr_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst(rst),
        .en(en),
        .wr_en(wr_en),
        .addr(wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end

  // check the word of the last read while it is held
  always @(negedge clk) begin
    if (!rst && expect_valid && rd_data !== expected) begin
      $error("%s %0dx%0d: read data %h, expected %h", KIND, DEPTH, WIDTH, rd_data, expected);
      errors++;
    end
  end

  // update the model with the access taken at this edge
  task automatic settle();
    if (rd_en) begin
      expect_valid = written[rd_addr];
      expected = model[rd_addr];
      reads++;
      if (wr_en && wr_addr == rd_addr) collisions++;
    end else if (wr_en && KIND == "sp") begin
      expect_valid = 0;
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1;
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    reads = 0;
    collisions = 0;
    expect_valid = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    @(negedge rst);

    for (int i = 0; i < cycles; i++) begin
      bit do_write;
      bit do_read;
      int addr;

      @(posedge clk);
      settle();

      // draw the next access
      do_write = ($urandom_range(99) < 50);
      do_read  = ($urandom_range(99) < 50);
      if (KIND == "sp" && do_write) do_read = 0;
      addr = $urandom_range(DEPTH - 1);
      wr_en   <= do_write;
      wr_addr <= ADDR_WIDTH'(addr);
      wr_data <= WIDTH'({$urandom(), $urandom(), $urandom()});
      rd_en   <= do_read;
      if ($urandom_range(99) < 25) begin
        rd_addr <= ADDR_WIDTH'(addr);
      end else begin
        rd_addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
      end
    end

    @(posedge clk);
    settle();
    wr_en <= 0;
    rd_en <= 0;
    repeat (2) @(posedge clk);

    if (KIND == "1r1w" && collisions == 0) begin
      $error("%s %0dx%0d: no read met a write at its address", KIND, DEPTH, WIDTH);
      errors++;
    end
    $display("%s %0dx%0d: %0d reads checked, %0d beside a write at the same address, %0d errors",
             KIND, DEPTH, WIDTH, reads, collisions, errors);
    done = 1;
  end

endmodule
