// Library checkers

module bsr_stream_checker #(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst,
    input logic valid,
    input logic ready,
    input logic [WIDTH-1:0] data
);

  // hold valid and data until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid)
  else bsr_check_pkg::fail($sformatf("%m: valid dropped before it was taken"));

  a_data_held :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> $stable(data));

  a_handshake_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({valid, ready}));

  a_data_known :
  assert property (@(posedge clk) disable iff (rst) valid |-> !$isunknown(data));

endmodule

module bsr_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  int push;
  int pop;

  assign push = (s_valid && s_ready) ? 1 : 0;
  assign pop  = (m_valid && m_ready) ? 1 : 0;

  bsr_stream_checker #(
      .WIDTH(WIDTH)
  ) u_s_checker (
      .clk  (clk),
      .rst  (rst),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  bsr_stream_checker #(
      .WIDTH(WIDTH)
  ) u_m_checker (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  // occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  // Start outside reset only, because a FIFO ignores pushes offered in its
  // last reset cycle.
  a_count_step :
  assert property (@(posedge clk) disable iff (rst) !rst |=> int'(count) == $past(
      int'(count) + push - pop
  ));

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (rst) s_ready == (count != DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (rst) count == 0 |-> !m_valid);

endmodule

module bsr_fifo_ptr_checker #(
    parameter int DEPTH = 4,
    parameter int ADDR_WIDTH = 2
) (
    input logic clk,
    input logic rst,
    input logic [ADDR_WIDTH-1:0] wr_ptr,
    input logic [ADDR_WIDTH-1:0] rd_ptr
);

  // pointers stay inside a depth that is not a power of two
  a_wr_ptr_range :
  assert property (@(posedge clk) disable iff (rst) int'(wr_ptr) < DEPTH);

  a_rd_ptr_range :
  assert property (@(posedge clk) disable iff (rst) int'(rd_ptr) < DEPTH);

endmodule

module bsr_fifo_ram_checker (
    input logic clk,
    input logic rst,
    input logic out_valid,
    input logic spare_valid,
    input logic rd_pending,
    input logic ram_has_data,
    input logic rd_issue
);

  // output slots never overflow
  a_slots :
  assert property (@(posedge clk) disable iff (rst) 2'(out_valid) + 2'(spare_valid) + 2'(rd_pending)
                   <= 2);

  a_spare_behind_out :
  assert property (@(posedge clk) disable iff (rst) spare_valid |-> out_valid);

  a_read_has_data :
  assert property (@(posedge clk) disable iff (rst) rd_issue |-> ram_has_data);

endmodule

module bsr_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic skid_valid
);

  // A source that sees its reset a cycle ahead of the skid, such as a port
  // in front of a unit on a registered reset copy, may drop valid in that
  // cycle. bsr_csr_port_reset drives this for the register block's skids.
  bit source_rst;

  bsr_stream_checker #(
      .WIDTH(WIDTH)
  ) u_s_checker (
      .clk  (clk),
      .rst  (rst || source_rst),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  bsr_stream_checker #(
      .WIDTH(WIDTH)
  ) u_m_checker (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (rst) skid_valid |-> m_valid);

endmodule

module bsr_arb_rr_checker #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] req,
    input logic accept,
    input logic [N-1:0] grant
);

  int waits[N];

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (rst) |req |-> |grant);

  // count accepted grants that passed over a waiting requester
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst || !req[i] || grant[i]) begin
        waits[i] <= 0;
      end else if (accept && |grant) begin
        waits[i] <= waits[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (rst) waits[i] < N);
  end

endmodule

module bsr_ram_checker #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic clk,
    input logic rst,
    input logic wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr
);

  a_enables_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({wr_en, rd_en}));

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (rst) wr_en |-> !$isunknown(
      wr_addr
  ) && wr_addr < DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> !$isunknown(
      rd_addr
  ) && rd_addr < DEPTH);

endmodule

bind bsr_fifo bsr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_checker (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_fifo bsr_fifo_ptr_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_bsr_fifo_ptr_checker (
    .clk(clk),
    .rst(rst),
    .wr_ptr(wr_ptr_reg),
    .rd_ptr(rd_ptr_reg)
);

bind bsr_fifo_ram bsr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_checker (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_fifo_ram bsr_fifo_ram_checker u_bsr_fifo_ram_checker (
    .clk(clk),
    .rst(rst),
    .out_valid(out_valid_reg),
    .spare_valid(spare_valid_reg),
    .rd_pending(rd_pending_reg),
    .ram_has_data(ram_has_data),
    .rd_issue(rd_issue)
);

bind bsr_skid bsr_skid_checker #(
    .WIDTH(WIDTH)
) u_bsr_skid_checker (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .skid_valid(skid_valid_reg)
);

bind bsr_arb_rr bsr_arb_rr_checker #(
    .N(N)
) u_bsr_arb_rr_checker (
    .clk(clk),
    .rst(rst),
    .req(req),
    .accept(accept),
    .grant(grant)
);

bind bsr_ram_1r1w bsr_ram_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH((DEPTH > 1) ? $clog2(DEPTH) : 1)
) u_bsr_ram_checker (
    .clk(clk),
    .rst(rst),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);

bind bsr_ram_sp bsr_ram_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH((DEPTH > 1) ? $clog2(DEPTH) : 1)
) u_bsr_ram_checker (
    .clk(clk),
    .rst(rst),
    .wr_en(en && wr_en),
    .wr_addr(addr),
    .rd_en(en && !wr_en),
    .rd_addr(addr)
);
