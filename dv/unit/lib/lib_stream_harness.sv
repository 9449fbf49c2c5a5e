// Stream harness for the FIFOs and the skid buffer

module lib_stream_harness #(
    parameter string KIND = "fifo",
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CAPACITY = DEPTH,
    parameter int PACK = 4,
    parameter int MIN_RATE_PERCENT = 100
) (
    input  logic clk,
    input  logic rst,
    input  int   cycles,
    output logic done,
    output int   errors
);

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [WIDTH-1:0] expected[$];
  int received;
  int sent;

  if (KIND == "fifo") begin : g_fifo
    bsr_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else if (KIND == "fifo_ram") begin : g_fifo_ram
    bsr_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else if (KIND == "fifo_packed") begin : g_fifo_packed
    bsr_fifo_packed #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .PACK (PACK)
    ) u_dut (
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
  end else begin : g_skid
    bsr_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst(rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data(s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data(m_data)
    );
    assign count = '0;
  end

  // check every word taken at the output against the reference queue
  always @(posedge clk) begin
    if (!rst) begin
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        sent++;
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          $error("%s %0dx%0d: word %h with nothing outstanding", KIND, DEPTH, WIDTH, m_data);
          errors++;
        end else begin
          if (m_data !== expected[0]) begin
            $error("%s %0dx%0d: word %0d is %h, expected %h", KIND, DEPTH, WIDTH, received, m_data,
                   expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        received++;
      end
    end
  end

  // offer a new word whenever the last one was taken
  task automatic drive(input int valid_percent, input int ready_percent);
    if (!s_valid || s_ready) begin
      s_valid <= ($urandom_range(99) < valid_percent);
      s_data  <= WIDTH'({$urandom(), $urandom(), $urandom()});
    end
    m_ready <= ($urandom_range(99) < ready_percent);
  endtask

  initial begin
    int taken;
    int full_count;

    done = 0;
    errors = 0;
    received = 0;
    sent = 0;
    s_valid = 0;
    s_data = '0;
    m_ready = 0;
    @(negedge rst);

    // random traffic
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      drive(((i / 500) % 2 == 0) ? 70 : 30, ((i / 700) % 2 == 0) ? 80 : 20);
    end

    // fill with the output stalled, leaving the last offer pending
    for (int i = 0; i < CAPACITY + 8; i++) begin
      @(posedge clk);
      drive(100, 0);
    end
    for (int i = 0; i < 2; i++) begin
      @(posedge clk);
      drive(0, 0);
    end
    @(negedge clk);
    full_count = expected.size();
    if (full_count != CAPACITY) begin
      $error("%s %0dx%0d: holds %0d words, expected %0d", KIND, DEPTH, WIDTH, full_count, CAPACITY);
      errors++;
    end
    if (KIND != "skid" && count != CAPACITY) begin
      $error("%s %0dx%0d: count is %0d when full", KIND, DEPTH, WIDTH, count);
      errors++;
    end

    // drain, then stream with both sides always ready
    while (s_valid || expected.size() != 0) begin
      @(posedge clk);
      drive(0, 100);
    end
    for (int i = 0; i < 16; i++) begin
      @(posedge clk);
      drive(100, 100);
    end
    @(negedge clk);
    taken = received;
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      drive(100, 100);
    end
    @(negedge clk);
    taken = received - taken;
    if (taken < 2 * MIN_RATE_PERCENT) begin
      $error("%s %0dx%0d: %0d words in 200 cycles at full rate", KIND, DEPTH, WIDTH, taken);
      errors++;
    end

    // drain
    repeat (DEPTH + 8) begin
      @(posedge clk);
      drive(0, 100);
    end
    if (expected.size() != 0 || m_valid) begin
      $error("%s %0dx%0d: %0d words left after drain", KIND, DEPTH, WIDTH, expected.size());
      errors++;
    end

    $display("%s %0dx%0d: %0d words checked, %0d errors", KIND, DEPTH, WIDTH, received, errors);
    done = 1;
  end

endmodule
