// Completion order checker test

`include "bsr_defs.vh"

module tb_bsr_cqe_order_chk;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int CQE_B = `BSR_CQE_BYTES;
  localparam int CQN = 3;
  localparam int CQ_LOG = 6;
  localparam longint unsigned CQ_BASE = 64'h0000_0000_2000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [63:0] m_axi_awaddr = '0;
  logic [7:0] m_axi_awlen = '0;
  logic m_axi_awvalid = 1'b0;
  logic [DATA_W-1:0] m_axi_wdata = '0;
  logic [KEEP_W-1:0] m_axi_wstrb = '0;
  logic m_axi_wlast = 1'b0;
  logic m_axi_wvalid = 1'b0;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  logic [31:0] s_axil_wdata = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_bvalid = 1'b0;

  int unsigned produced = 0;
  int errors = 0;

  always #5 clk = ~clk;

  bsr_cqe_order_chk #(
      .DATA_W(DATA_W)
  ) u_chk (
      .clk(clk),
      .rst(rst),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(1'b1),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(1'b1),
      .s_axil_bresp(`BSR_RESP_OKAY),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1)
  );

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Write one register, address and data together, then its response
  task automatic reg_write(bit [15:0] addr, bit [31:0] data);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wvalid  <= 1'b1;
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bvalid  <= 1'b1;
    @(posedge clk);
    s_axil_bvalid <= 1'b0;
  endtask

  // Program CQ CQN as a ring of 2^CQ_LOG entries at CQ_BASE
  task automatic add_cq();
    bit [255:0] entry;
    entry = '0;
    entry[`BSR_CQE_T_BASE] = CQ_BASE;
    entry[`BSR_CQE_T_LOG] = CQ_LOG;
    entry[`BSR_CQE_T_VALID] = 1'b1;
    for (int k = 0; k < `BSR_TBL_WORDS; k++) reg_write(`BSR_REG_TBL_DATA0 + 4 * k, entry[32*k+:32]);
    reg_write(`BSR_REG_TBL_SELECT, `BSR_TBL_CQ);
    reg_write(`BSR_REG_TBL_INDEX, CQN);
    reg_write(`BSR_REG_TBL_COMMIT, 1);
  endtask

  // Offer the next CQE of the ring as a one-beat host write for one cycle
  task automatic write_cqe(int unsigned qpn, bit [7:0] opcode, bit [15:0] idx, bit [7:0] status);
    bit [255:0] cqe;
    longint unsigned addr;
    int unsigned slot;
    int unsigned piece;
    slot = produced % (1 << CQ_LOG);
    addr = CQ_BASE + slot * CQE_B;
    piece = (addr % KEEP_W) / CQE_B;
    cqe = '0;
    cqe[`BSR_CQE_WR_ID] = 64'h1000 + idx;
    cqe[`BSR_CQE_QPN] = qpn;
    cqe[`BSR_CQE_OPCODE] = opcode;
    cqe[`BSR_CQE_STATUS] = status;
    cqe[`BSR_CQE_WQE_IDX] = idx;
    cqe[`BSR_CQE_OWNER] = !((produced >> CQ_LOG) & 1);
    m_axi_awaddr <= addr;
    m_axi_awlen <= 8'd0;
    m_axi_awvalid <= 1'b1;
    m_axi_wdata <= DATA_W'(cqe) << (piece * CQE_B * 8);
    m_axi_wstrb <= KEEP_W'({CQE_B{1'b1}}) << (piece * CQE_B);
    m_axi_wlast <= 1'b1;
    m_axi_wvalid <= 1'b1;
    @(posedge clk);
    produced++;
  endtask

  // Write a sequence of statuses to one queue, from WQE index 0. Valid stays
  // high between the beats, because Verilator loses a valid that a task
  // drops and raises again in one time step.
  task automatic write_queue(int unsigned qpn, bit [7:0] opcodes[], bit [7:0] statuses[]);
    for (int k = 0; k < statuses.size(); k++) write_cqe(qpn, opcodes[k], k, statuses[k]);
    m_axi_awvalid <= 1'b0;
    m_axi_wvalid  <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Offer a sequence that the specification allows, which must pass quietly
  task automatic legal(string name, int unsigned qpn, bit [7:0] opcodes[], bit [7:0] statuses[]);
    int unsigned count;
    count = u_chk.violations;
    write_queue(qpn, opcodes, statuses);
    if (u_chk.violations != count) fail($sformatf("%s: flagged, but the order is legal", name));
    else $display("%s: accepted", name);
  endtask

  // Offer a sequence whose last CQE breaks the rules, which must fire once
  task automatic illegal(string name, int unsigned qpn, bit [7:0] opcodes[], bit [7:0] statuses[]);
    int unsigned caught;
    caught = bsr_check_pkg::caught_failures;
    bsr_check_pkg::expected_failures = 1;
    write_queue(qpn, opcodes, statuses);
    if (bsr_check_pkg::caught_failures != caught + 1) fail($sformatf("%s: not flagged", name));
    else $display("%s: flagged", name);
    bsr_check_pkg::expected_failures = 0;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    add_cq();

    // Unacknowledged Send flushed, Read with a bad response, later Send flushed
    legal("send flushed ahead of a bad read response", 'h100, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_READ,
                                                              `BSR_CQE_OP_SEND}, '{5, 7, 5});
    legal("success, flush, placement error, flush", 'h101, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_WRITE,
                                                            `BSR_CQE_OP_FETCH_ADD, `BSR_CQE_OP_SEND},
          '{0, 5, 4, 5});
    legal("read flushed ahead of a failed payload read", 'h102, '{`BSR_CQE_OP_READ, `BSR_CQE_OP_SEND},
          '{5, 2});
    legal("retry count exceeded, then flushes", 'h103, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_WRITE,
                                                        `BSR_CQE_OP_SEND}, '{0, 12, 5});
    legal("flush by firmware", 'h104, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_SEND, `BSR_CQE_OP_SEND},
          '{0, 5, 5});
    legal("receive error, then receive flushes", 'h105, '{`BSR_CQE_OP_RECV, `BSR_CQE_OP_RECV,
                                                         `BSR_CQE_OP_RECV}, '{0, 2, 5});

    illegal("success after a flush", 'h200, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_SEND}, '{5, 0});
    illegal("second error after an error", 'h201, '{`BSR_CQE_OP_READ, `BSR_CQE_OP_READ}, '{7, 7});
    illegal("success after an error", 'h202, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_SEND}, '{12, 0});
    illegal("retry count exceeded after a flush", 'h203, '{`BSR_CQE_OP_SEND, `BSR_CQE_OP_SEND},
            '{5, 12});
    illegal("receive error after a receive flush", 'h204, '{`BSR_CQE_OP_RECV, `BSR_CQE_OP_RECV},
            '{5, 2});

    repeat (4) @(posedge clk);
    $display("%s", u_chk.summary());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
