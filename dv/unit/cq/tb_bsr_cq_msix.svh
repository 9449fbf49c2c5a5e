// MSI-X pending bits

  localparam int UNMASK_LIMIT = 3000;

  task automatic check_pending(logic [63:0] expect_bits, string step);
    if (m_msix_pending !== expect_bits) begin
      $display("ERROR: %s: pending bits %h, expected %h", step, m_msix_pending, expect_bits);
      errors++;
    end
  endtask

  // arm an EQ and its CQ, then raise one completion event on it
  task automatic raise_completion(int e, int c, bit message);
    db_q.push_back(doorbell(1, e, eq_prod[e], 2'b01));
    db_q.push_back(doorbell(0, c, cq_prod[c], 2'b01));
    repeat (20) @(posedge clk);
    cr_q[1].push_back(make_cr(c, 30 + c, 1));
    expected_events[e].push_back({8'd0, 24'(c)});
    if (message) msix_expected.push_back(eq_vec[e]);
    wait_quiet(20000);
    repeat (300) @(posedge clk);
  endtask

  // clear the mask of a vector and count its messages over the next cycles
  task automatic unmask_and_count(int v, int window, output int sent, output longint latency);
    int seen;
    longint start;
    seen = msix_seen;
    msix_table[v][96] = 1'b0;
    start = cycle;
    latency = -1;
    while (cycle - start < window) begin
      @(posedge clk);
      if (latency < 0 && msix_seen != seen) latency = cycle - start;
    end
    sent = msix_seen - seen;
  endtask

  task automatic msix_pending_checks();
    int sent;
    longint latency;
    logic [63:0] new_addr;

    $display("cq msix: a message due on masked vector 9 sets its pending bit");
    raise_completion(2, 2, 1'b0);
    check_pending(64'h200, "masked message");
    if (msix_seen != 0) begin
      $display("ERROR: %0d MSI-X writes while vector 9 is masked", msix_seen);
      errors++;
    end

    $display("cq msix: a second masked message keeps the one pending bit");
    raise_completion(2, 2, 1'b0);
    check_pending(64'h200, "second masked message");

    $display("cq msix: an unmasked vector sends while vector 9 is pending");
    raise_completion(1, 1, 1'b1);
    check_pending(64'h200, "message on vector 3");
    if (msix_seen != 1) begin
      $display("ERROR: %0d MSI-X writes, expected the one of vector 3", msix_seen);
      errors++;
    end

    // The message must carry the address and data that the entry holds at the unmask.
    $display("cq msix: the unmask of vector 9 sends one message with the entry as it is then");
    new_addr = MSIX_AREA + 64'(9) * 64'h100 + 64'h40;
    msix_table[9][63:0] = new_addr;
    msix_table[9][95:64] = $urandom;
    repeat (10) @(posedge clk);
    msix_expected.push_back(9);
    unmask_and_count(9, UNMASK_LIMIT, sent, latency);
    if (sent != 1) begin
      $display("ERROR: %0d messages for vector 9 within %0d cycles of the unmask, expected 1", sent,
               UNMASK_LIMIT);
      errors++;
      msix_expected.delete();
    end else begin
      $display("cq msix: vector 9 message %0d cycles after the unmask", latency);
    end
    check_pending(64'h0, "after the unmask");

    $display("cq msix: masking and unmasking with nothing pending sends nothing");
    msix_table[9][96] = 1'b1;
    repeat (20) @(posedge clk);
    unmask_and_count(9, 500, sent, latency);
    if (sent != 0) begin
      $display("ERROR: %0d messages for vector 9 with no pending bit", sent);
      errors++;
    end

    $display("cq msix: an unmasked vector 9 sends at once and sets no pending bit");
    raise_completion(2, 2, 1'b1);
    check_pending(64'h0, "unmasked message");

    $display("cq msix: a pending bit survives an unmask of one cycle");
    msix_table[9][96] = 1'b1;
    repeat (20) @(posedge clk);
    raise_completion(2, 2, 1'b0);
    check_pending(64'h200, "masked again");
    // The unmask lasts one cycle, so the message may go or stay pending.
    msix_expected.push_back(9);
    msix_table[9][96] = 1'b0;
    @(posedge clk);
    msix_table[9][96] = 1'b1;
    repeat (300) @(posedge clk);
    if (msix_seen == 3) begin
      check_pending(64'h200, "one-cycle unmask without a message");
      unmask_and_count(9, UNMASK_LIMIT, sent, latency);
      if (sent != 1) begin
        $display("ERROR: %0d messages for vector 9 after the second unmask, expected 1", sent);
        errors++;
        msix_expected.delete();
      end
    end else begin
      $display("cq msix: the one-cycle unmask sent the message");
      msix_table[9][96] = 1'b0;
    end
    repeat (300) @(posedge clk);
    check_pending(64'h0, "after the second unmask");
    if (msix_seen != 4) begin
      $display("ERROR: %0d MSI-X writes in all, expected 4", msix_seen);
      errors++;
    end
    wait_quiet(20000);
  endtask
