// Check port mux test

`include "bsr_defs.vh"

module tb_bsr_chk_mux;

  localparam int REQ_W = `BSR_KEY_W + `BSR_PD_W + `BSR_ACC_W + `BSR_ADDR_W + `BSR_LEN_W + `BSR_QPN_W + 8;

  logic clk = 0;
  logic rst;
  always #5 clk = ~clk;

  logic [1:0] s_valid;
  logic [1:0] s_ready;
  logic [REQ_W-1:0] s_req[2];
  logic m_valid;
  logic m_ready;
  logic [REQ_W-1:0] m_req;

  bsr_chk_mux u_dut (
      .clk(clk),
      .rst(rst),
      .s_a_valid(s_valid[0]),
      .s_a_ready(s_ready[0]),
      .s_a_key(s_req[0][REQ_W-1-:`BSR_KEY_W]),
      .s_a_pd(s_req[0][REQ_W-`BSR_KEY_W-1-:`BSR_PD_W]),
      .s_a_access(s_req[0][REQ_W-`BSR_KEY_W-`BSR_PD_W-1-:`BSR_ACC_W]),
      .s_a_va(s_req[0][`BSR_LEN_W+`BSR_QPN_W+8+:`BSR_ADDR_W]),
      .s_a_len(s_req[0][`BSR_QPN_W+8+:`BSR_LEN_W]),
      .s_a_qpn(s_req[0][8+:`BSR_QPN_W]),
      .s_a_tag(s_req[0][7:0]),
      .s_b_valid(s_valid[1]),
      .s_b_ready(s_ready[1]),
      .s_b_key(s_req[1][REQ_W-1-:`BSR_KEY_W]),
      .s_b_pd(s_req[1][REQ_W-`BSR_KEY_W-1-:`BSR_PD_W]),
      .s_b_access(s_req[1][REQ_W-`BSR_KEY_W-`BSR_PD_W-1-:`BSR_ACC_W]),
      .s_b_va(s_req[1][`BSR_LEN_W+`BSR_QPN_W+8+:`BSR_ADDR_W]),
      .s_b_len(s_req[1][`BSR_QPN_W+8+:`BSR_LEN_W]),
      .s_b_qpn(s_req[1][8+:`BSR_QPN_W]),
      .s_b_tag(s_req[1][7:0]),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_key(m_req[REQ_W-1-:`BSR_KEY_W]),
      .m_pd(m_req[REQ_W-`BSR_KEY_W-1-:`BSR_PD_W]),
      .m_access(m_req[REQ_W-`BSR_KEY_W-`BSR_PD_W-1-:`BSR_ACC_W]),
      .m_va(m_req[`BSR_LEN_W+`BSR_QPN_W+8+:`BSR_ADDR_W]),
      .m_len(m_req[`BSR_QPN_W+8+:`BSR_LEN_W]),
      .m_qpn(m_req[8+:`BSR_QPN_W]),
      .m_tag(m_req[7:0])
  );

  int errors = 0;
  int taken[2] = '{0, 0};
  int held_waits = 0;
  int both_waits = 0;
  int cycles;
  int stall_pct;
  logic [REQ_W-1:0] sent[2][$];

  function automatic logic [REQ_W-1:0] random_req(int client, int index);
    logic [REQ_W-1:0] r;
    for (int i = 0; i < REQ_W; i += 32) r[i+:32] = $urandom;
    r[7:0] = 8'(client * 128 + index % 128);
    return r;
  endfunction

  // Each client holds its request until taken and then may start the next one
  for (genvar c = 0; c < 2; c++) begin : g_client
    int index = 0;
    always @(posedge clk) begin
      if (rst) begin
        s_valid[c] <= 1'b0;
        s_req[c] <= '0;
      end else if (!s_valid[c] || s_ready[c]) begin
        if ($urandom % 100 < 60) begin
          logic [REQ_W-1:0] r;
          r = random_req(c, index);
          index++;
          s_valid[c] <= 1'b1;
          s_req[c] <= r;
          sent[c].push_back(r);
        end else begin
          s_valid[c] <= 1'b0;
        end
      end
    end
  end

  // The port stalls in runs, as when its result slots are full
  always @(posedge clk) begin
    if (rst) m_ready <= 1'b0;
    else if ($urandom % 100 < 20) m_ready <= $urandom % 100 >= stall_pct;
  end

  // Requests held while the port waits, taken in order per client, one client per cycle
  logic prev_wait = 1'b0;
  logic [REQ_W-1:0] prev_req;
  always @(posedge clk) begin
    if (!rst) begin
      if (prev_wait && !m_valid) begin
        $display("ERROR: valid fell while the port waited");
        errors++;
      end else if (prev_wait && m_req !== prev_req) begin
        if (errors < 10) $display("ERROR: request changed from %h to %h while the port waited", prev_req, m_req);
        errors++;
      end
      if (m_valid && !m_ready) held_waits++;
      if (s_valid == 2'b11 && !m_ready) both_waits++;
      if (s_valid[0] && s_ready[0] && s_valid[1] && s_ready[1]) begin
        $display("ERROR: both clients taken in one cycle");
        errors++;
      end
      for (int c = 0; c < 2; c++) begin
        if (s_valid[c] && s_ready[c]) begin
          logic [REQ_W-1:0] want;
          want = sent[c].pop_front();
          if (m_req !== want) begin
            if (errors < 10) $display("ERROR: client %0d request %h, the port got %h", c, want, m_req);
            errors++;
          end
          taken[c]++;
        end
      end
      prev_wait <= m_valid && !m_ready;
      prev_req <= m_req;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 50;
    $display("reset, %0d random cycles, the port stalls %0d%% of the time", cycles, stall_pct);
    rst = 1;
    repeat (8) @(posedge clk);
    rst <= 0;
    for (int k = 1; k <= 4; k++) begin
      repeat (cycles / 4) @(posedge clk);
      $display("%0d cycles: %0d and %0d requests taken, %0d cycles waiting with both clients valid, %0d errors",
               k * cycles / 4, taken[0], taken[1], both_waits, errors);
    end
    if (taken[0] == 0 || taken[1] == 0 || both_waits == 0) begin
      $display("ERROR: the port never saw both clients wait");
      errors++;
    end
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
