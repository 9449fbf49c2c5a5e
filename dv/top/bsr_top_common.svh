// Clock, tick, watchdog and verdict shared by the top-level harnesses

  localparam integer DATA_W = `BSR_DATA_W;
  localparam integer LINE_GBPS = `BSR_DATA_W == 1024 ? 400 : 200;

  // 480 MHz clock
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rst_req = 1'b1;
  logic tick = 1'b0;
  always #1.0415 clk = ~clk;

  // Register the reset request
  always @(posedge clk) rst <= rst_req;

  // Hold the assertions for the first edges, until the reset has reached every
  // unit. bsr_top registers rst once per unit without a reset of its own, so at
  // the first edge a bound checker sees that copy and the unit's state at their
  // start values, which are unknown in the simulator and random under Verilator.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

  longint unsigned cycle;
  int unsigned     errors;
  string           test_name;
  int unsigned     watchdog_limit = 200000;
  longint unsigned max_cycles = 4000000;
  longint unsigned idle_cycles;
  wire             progress;

  // Tick every 1.024 us, which is 491.52 cycles
  int unsigned tick_phase;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick_phase = tick_phase + 100;
    tick <= tick_phase >= 49152;
    if (tick_phase >= 49152) tick_phase -= 49152;
  end

  // Verdict
  function automatic void note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
  endfunction

  task automatic finish_test();
    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("%s: done after %0d cycles", test_name, cycle);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  endtask

  // Fail a test that makes no progress on any port, after the harness has
  // printed its state with report_hang
  event  hang_detected;
  bit    hang_seen;
  string hang_reason;

  always @(posedge clk) begin
    if (rst || progress) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (!hang_seen && idle_cycles == watchdog_limit) begin
      $error("%s: no progress on any port for %0d cycles", test_name, watchdog_limit);
      hang_reason = $sformatf("watchdog after %0d idle cycles", watchdog_limit);
      hang_seen = 1;
      -> hang_detected;
    end
    if (!hang_seen && cycle == max_cycles) begin
      $error("%s: still running after %0d cycles", test_name, max_cycles);
      hang_reason = $sformatf("time limit of %0d cycles", max_cycles);
      hang_seen = 1;
      -> hang_detected;
    end
  end

  initial begin
    @(hang_detected);
    fork
      report_hang();
      repeat (20000) @(posedge clk);
    join_any
    $display("TEST FAILED: %s, %s", test_name, hang_reason);
    $finish;
  end

  // Print the statistics counters that are not zero
  function automatic string stat_line(bit [31:0] stat[`BSR_STAT_NUM]);
    string names[`BSR_STAT_NUM] = '{"RX_FRAMES", "RX_BAD_FCS", "RX_BAD_ICRC", "RX_NO_ROOM", "RX_FW",
                                    "RX_RUNT", "TX_FRAMES", "TX_REQ", "TX_RSP", "TX_FW", "RX_REQ",
                                    "RX_RSP", "RX_DUP", "RX_OOS", "NAK_SEQ_TX", "RNR_TX",
                                    "NAK_ERR_TX", "NAK_RX", "RNR_RX", "RETRANSMIT", "TIMEOUT", "CQE",
                                    "EQE", "MSIX", "CTX_MISS", "CTX_EVICT", "CNP_TX", "CNP_RX",
                                    "DMA_ERR", "QP_ERR", "RX_DROP_QP", "WAIT_REFUSED", "RX_CE",
                                    "CE_DROP"};
    string line = "";
    for (int k = 0; k < `BSR_STAT_NUM; k++)
      if (stat[k] != 0) line = {line, $sformatf(" %s=%0d", names[k], stat[k])};
    return line;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_send_basic";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  // Random helpers
  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return hi <= lo ? lo : lo + $urandom % (hi - lo + 1);
  endfunction

  function automatic bsr_tb_pkg::bytes_t random_bytes(int unsigned length);
    bsr_tb_pkg::bytes_t data;
    for (int unsigned i = 0; i < length; i++) data.push_back($urandom);
    return data;
  endfunction

  // Soak message length: mostly short, with one message in twenty at a PMTU corner or of two to three
  // packets. The soaks keep the payload small because the host memory and the model hold every byte.
  function automatic int unsigned short_len(int unsigned pmtu);
    case ($urandom % 100)
      0, 1: return 0;
      2: return pmtu - 1;
      3: return pmtu;
      4: return pmtu + 1;
      5: return 2 * pmtu + $urandom % pmtu;
      default: return rand_range(1, 200);
    endcase
  endfunction
