// RAM-backed FIFO
// A word that flows straight through is counted for four cycles, so below
// four entries the FIFO passes DEPTH words in four cycles.

module bsr_fifo_ram #(
    parameter WIDTH = 64,
    parameter DEPTH = 512
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam LAST = DEPTH - 1;
  localparam [ADDR_WIDTH-1:0] LAST_ADDR = LAST[ADDR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam OUT_SLOTS = 2;

  reg [ADDR_WIDTH-1:0] wr_ptr_reg;
  reg [ADDR_WIDTH-1:0] wr_ptr_next;
  reg [ADDR_WIDTH-1:0] rd_ptr_reg;
  reg [ADDR_WIDTH-1:0] rd_ptr_next;
  reg [COUNT_WIDTH-1:0] count_reg;
  reg [COUNT_WIDTH-1:0] count_next;
  reg [COUNT_WIDTH-1:0] ram_count_reg;
  reg [COUNT_WIDTH-1:0] ram_count_next;
  reg rd_pending_reg;
  reg out_valid_reg;
  reg out_valid_next;
  reg [WIDTH-1:0] out_data_reg;
  reg [WIDTH-1:0] out_data_next;
  reg spare_valid_reg;
  reg spare_valid_next;
  reg [WIDTH-1:0] spare_data_reg;
  reg [WIDTH-1:0] spare_data_next;

  wire [WIDTH-1:0] ram_rd_data;
  wire push = s_valid && s_ready;
  wire pop = out_valid_reg && m_ready;

  // Output slots in use or on their way, less the one leaving now. The read
  // enable therefore depends on m_ready in the same cycle.
  wire [1:0] slots_taken = {1'b0, out_valid_reg} + {1'b0, spare_valid_reg} + {1'b0, rd_pending_reg};
  wire [1:0] slots_after_pop = slots_taken - {1'b0, pop};
  wire ram_has_data = ram_count_reg != {COUNT_WIDTH{1'b0}};
  wire rd_issue = ram_has_data && (slots_after_pop < OUT_SLOTS);

  assign s_ready = count_reg != FULL_COUNT;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
  assign count   = count_reg;

  bsr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en(rd_issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // advance pointers and counts
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next = count_reg;
    ram_count_next = ram_count_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : wr_ptr_reg + 1'b1;
    end

    if (rd_issue) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : rd_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end

    if (push && !rd_issue) begin
      ram_count_next = ram_count_reg + 1'b1;
    end else if (rd_issue && !push) begin
      ram_count_next = ram_count_reg - 1'b1;
    end
  end

  // land read data in the output slots
  always @(*) begin
    out_valid_next = out_valid_reg;
    out_data_next = out_data_reg;
    spare_valid_next = spare_valid_reg;
    spare_data_next = spare_data_reg;

    if (pop || !out_valid_reg) begin
      if (spare_valid_reg) begin
        out_valid_next = 1'b1;
        out_data_next = spare_data_reg;
        spare_valid_next = rd_pending_reg;
        spare_data_next = ram_rd_data;
      end else begin
        out_valid_next = rd_pending_reg;
        out_data_next  = ram_rd_data;
      end
    end else if (rd_pending_reg) begin
      spare_valid_next = 1'b1;
      spare_data_next  = ram_rd_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_WIDTH{1'b0}};
      rd_ptr_reg <= {ADDR_WIDTH{1'b0}};
      count_reg <= {COUNT_WIDTH{1'b0}};
      ram_count_reg <= {COUNT_WIDTH{1'b0}};
      rd_pending_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg <= count_next;
      ram_count_reg <= ram_count_next;
      rd_pending_reg <= rd_issue;
      out_valid_reg <= out_valid_next;
      spare_valid_reg <= spare_valid_next;
    end
  end

  always @(posedge clk) begin
    out_data_reg   <= out_data_next;
    spare_data_reg <= spare_data_next;
  end

endmodule
