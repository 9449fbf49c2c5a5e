// MAC, link and capture self-test

`timescale 1ns/1ps

// Engine transmit port stand-in
module tb_link_selftest_source #(
  parameter integer DATA_W = 512
) (
  input  wire                clk,
  input  wire                rst,
  output reg  [DATA_W-1:0]   tdata = '0,
  output reg  [DATA_W/8-1:0] tkeep = '0,
  output reg                 tlast = 1'b0,
  output reg                 tvalid = 1'b0,
  input  wire                tready
);
  import bsr_tb_pkg::*;

  localparam integer KEEP_W = DATA_W / 8;

  bytes_t      frames[$];
  int unsigned offset;
  bit          busy;

  function automatic void send(bytes_t data);
    frames.push_back(data);
  endfunction

  function automatic bit idle();
    return frames.size() == 0 && !busy;
  endfunction

  // Frames go out without gaps, as the engine sends them
  always @(posedge clk) begin
    if (rst) begin
      tvalid <= 1'b0;
      busy = 0;
    end else if (!(tvalid && !tready)) begin
      if (tvalid && tlast) begin
        void'(frames.pop_front());
        busy = 0;
      end
      if (frames.size() != 0) begin
        int unsigned remaining;
        if (!busy) offset = 0;
        busy = 1;
        remaining = frames[0].size() - offset;
        for (int i = 0; i < KEEP_W; i++) begin
          tdata[8 * i +: 8] <= i < remaining ? frames[0][offset + i] : 8'h00;
          tkeep[i] <= i < remaining;
        end
        tlast <= remaining <= KEEP_W;
        tvalid <= 1'b1;
        offset += KEEP_W;
      end else begin
        tvalid <= 1'b0;
        tlast <= 1'b0;
      end
    end
  end
endmodule

// Engine receive port stand-in
module tb_link_selftest_sink #(
  parameter integer DATA_W = 512
) (
  input  wire                clk,
  input  wire                rst,
  input  wire [DATA_W-1:0]   tdata,
  input  wire [DATA_W/8-1:0] tkeep,
  input  wire                tlast,
  input  wire                tuser,
  input  wire                tvalid,
  output wire                tready
);
  import bsr_tb_pkg::*;

  localparam integer KEEP_W = DATA_W / 8;

  bsr_tb_frame     frames[$];
  longint unsigned start_cycle[$];
  bytes_t          partial;
  longint unsigned cycle;
  longint unsigned first_beat;

  assign tready = !rst;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && tvalid) begin
      if (partial.size() == 0) first_beat = cycle;
      for (int i = 0; i < KEEP_W; i++) if (tkeep[i]) partial.push_back(tdata[8 * i +: 8]);
      if (tlast) begin
        bsr_tb_frame f;
        f = new();
        f.data = partial;
        f.bad_fcs = tuser;
        frames.push_back(f);
        start_cycle.push_back(first_beat);
        partial.delete();
      end
    end
  end
endmodule

module tb_link_selftest;
  import bsr_tb_pkg::*;

`ifdef BSR_BUILD_400G
  localparam integer DATA_W = 1024;
  localparam integer RATE = 400;
`else
  localparam integer DATA_W = 512;
  localparam integer RATE = 200;
`endif
  localparam integer KEEP_W = DATA_W / 8;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.0417 clk = ~clk;

  // Engine A and engine B ports
  wire [DATA_W-1:0] a_tx_tdata, b_tx_tdata, a_rx_tdata, b_rx_tdata;
  wire [KEEP_W-1:0] a_tx_tkeep, b_tx_tkeep, a_rx_tkeep, b_rx_tkeep;
  wire a_tx_tlast, b_tx_tlast, a_rx_tlast, b_rx_tlast, a_rx_tuser, b_rx_tuser;
  wire a_tx_tvalid, b_tx_tvalid, a_rx_tvalid, b_rx_tvalid;
  wire a_tx_tready, b_tx_tready, a_rx_tready, b_rx_tready;

  tb_link_selftest_source #(.DATA_W(DATA_W)) u_a_src (
    .clk(clk), .rst(rst), .tdata(a_tx_tdata), .tkeep(a_tx_tkeep), .tlast(a_tx_tlast),
    .tvalid(a_tx_tvalid), .tready(a_tx_tready));
  tb_link_selftest_source #(.DATA_W(DATA_W)) u_b_src (
    .clk(clk), .rst(rst), .tdata(b_tx_tdata), .tkeep(b_tx_tkeep), .tlast(b_tx_tlast),
    .tvalid(b_tx_tvalid), .tready(b_tx_tready));
  tb_link_selftest_sink #(.DATA_W(DATA_W)) u_a_sink (
    .clk(clk), .rst(rst), .tdata(a_rx_tdata), .tkeep(a_rx_tkeep), .tlast(a_rx_tlast),
    .tuser(a_rx_tuser), .tvalid(a_rx_tvalid), .tready(a_rx_tready));
  tb_link_selftest_sink #(.DATA_W(DATA_W)) u_b_sink (
    .clk(clk), .rst(rst), .tdata(b_rx_tdata), .tkeep(b_rx_tkeep), .tlast(b_rx_tlast),
    .tuser(b_rx_tuser), .tvalid(b_rx_tvalid), .tready(b_rx_tready));

  bsr_tb_mac #(.DATA_W(DATA_W), .NAME("a")) u_mac_a (
    .clk(clk), .rst(rst),
    .m_axis_rx_tdata(a_rx_tdata), .m_axis_rx_tkeep(a_rx_tkeep), .m_axis_rx_tlast(a_rx_tlast),
    .m_axis_rx_tuser(a_rx_tuser), .m_axis_rx_tvalid(a_rx_tvalid), .m_axis_rx_tready(a_rx_tready),
    .s_axis_tx_tdata(a_tx_tdata), .s_axis_tx_tkeep(a_tx_tkeep), .s_axis_tx_tlast(a_tx_tlast),
    .s_axis_tx_tvalid(a_tx_tvalid), .s_axis_tx_tready(a_tx_tready));
  bsr_tb_mac #(.DATA_W(DATA_W), .NAME("b")) u_mac_b (
    .clk(clk), .rst(rst),
    .m_axis_rx_tdata(b_rx_tdata), .m_axis_rx_tkeep(b_rx_tkeep), .m_axis_rx_tlast(b_rx_tlast),
    .m_axis_rx_tuser(b_rx_tuser), .m_axis_rx_tvalid(b_rx_tvalid), .m_axis_rx_tready(b_rx_tready),
    .s_axis_tx_tdata(b_tx_tdata), .s_axis_tx_tkeep(b_tx_tkeep), .s_axis_tx_tlast(b_tx_tlast),
    .s_axis_tx_tvalid(b_tx_tvalid), .s_axis_tx_tready(b_tx_tready));

  bsr_tb_link #(.A("a"), .B("b"), .SEED(11)) u_link (.clk(clk), .rst(rst));
  bsr_tb_pcap #(.FILE("tb_link_selftest.pcap")) u_pcap ();

  // Stream rules on all four ports
  bsr_axis_checker #(.DATA_W(DATA_W), .NO_GAPS(1)) u_chk_a_tx (
    .clk(clk), .rst(rst), .tdata(a_tx_tdata), .tkeep(a_tx_tkeep), .tlast(a_tx_tlast),
    .tuser(1'b0), .tvalid(a_tx_tvalid), .tready(a_tx_tready));
  bsr_axis_checker #(.DATA_W(DATA_W), .NO_GAPS(1)) u_chk_b_tx (
    .clk(clk), .rst(rst), .tdata(b_tx_tdata), .tkeep(b_tx_tkeep), .tlast(b_tx_tlast),
    .tuser(1'b0), .tvalid(b_tx_tvalid), .tready(b_tx_tready));
  bsr_axis_checker #(.DATA_W(DATA_W), .ALWAYS_READY(1)) u_chk_a_rx (
    .clk(clk), .rst(rst), .tdata(a_rx_tdata), .tkeep(a_rx_tkeep), .tlast(a_rx_tlast),
    .tuser(a_rx_tuser), .tvalid(a_rx_tvalid), .tready(a_rx_tready));
  bsr_axis_checker #(.DATA_W(DATA_W), .ALWAYS_READY(1)) u_chk_b_rx (
    .clk(clk), .rst(rst), .tdata(b_rx_tdata), .tkeep(b_rx_tkeep), .tlast(b_rx_tlast),
    .tuser(b_rx_tuser), .tvalid(b_rx_tvalid), .tready(b_rx_tready));

  string failure = "";

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
    $display("tb_link_selftest: error: %s", reason);
  endfunction

  // Test frames carry their sequence number in the PSN
  function automatic bytes_t make_frame(int unsigned seq, int unsigned length);
    roce_hdr_t h;
    bytes_t payload;
    h = roce_hdr_default();
    h.opcode = OP_SEND_ONLY;
    h.dqpn = 24'h000011;
    h.psn = seq;
    h.is_ipv6 = seq % 3 == 0;
    h.has_vlan = seq % 5 == 0;
    for (int unsigned i = 0; i < length; i++) payload.push_back($urandom);
    return build_roce(h, payload);
  endfunction

  function automatic int unsigned seq_of(bytes_t f);
    roce_hdr_t h;
    bytes_t payload;
    string error;
    if (!parse_roce(f, h, payload, error)) return 32'hFFFF_FFFF;
    return h.psn;
  endfunction

  task automatic wait_quiet(int unsigned cycles);
    int unsigned quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (u_a_src.idle() && u_b_src.idle() && !a_rx_tvalid && !b_rx_tvalid &&
          u_link.a2b.flight.size() == 0 && u_link.b2a.flight.size() == 0)
        quiet++;
      else
        quiet = 0;
    end
  endtask

  bytes_t sent[int unsigned];

  initial begin
    int unsigned seq;
    int unsigned first;
    int unsigned expected[$];
    string fates_first[$];
    string fates_second[$];
    bsr_tb_frame f;
    int rc;
    string pcap;
    string cmd;
    real cycles_per_frame;
    real expected_cycles;
    longint unsigned span;

    $display("tb_link_selftest: DATA_W=%0d, line rate %0dG", DATA_W, RATE);
    u_mac_a.rate_gbps = RATE;
    u_mac_b.rate_gbps = RATE;
    u_mac_a.set_tx_ready_random(80);
    u_mac_b.set_tx_ready_pattern(3, 1);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Clean path
    $display("tb_link_selftest: clean A to B");
    seq = 0;
    for (int i = 0; i < 20; i++) begin
      sent[seq] = make_frame(seq, $urandom_range(1500));
      u_a_src.send(sent[seq]);
      seq++;
    end
    wait_quiet(50);
    if (u_b_sink.frames.size() != 20) fail($sformatf("%0d frames at B, 20 sent",
                                                     u_b_sink.frames.size()));
    foreach (u_b_sink.frames[i]) begin
      if (u_b_sink.frames[i].data != sent[i]) begin
        fail($sformatf("frame %0d differs at B", i));
        break;
      end
    end

    // Explicit faults, order kept
    $display("tb_link_selftest: explicit drop, duplicate, corrupt and delay");
    u_b_sink.frames.delete();
    first = seq;
    u_link.a2b.drop_frame(22);
    u_link.a2b.dup_frame(25);
    u_link.a2b.corrupt_frame(27);
    u_link.a2b.delay_frame(30, 300);
    for (int i = 0; i < 20; i++) begin
      sent[seq] = make_frame(seq, $urandom_range(200));
      u_a_src.send(sent[seq]);
      if (seq != 22) expected.push_back(seq);
      if (seq == 25) expected.push_back(seq);
      seq++;
    end
    wait_quiet(400);
    if (u_b_sink.frames.size() != expected.size())
      fail($sformatf("%0d frames at B, %0d expected", u_b_sink.frames.size(), expected.size()));
    foreach (u_b_sink.frames[i]) begin
      bytes_t d;
      d = u_b_sink.frames[i].data;
      if (i < expected.size() && seq_of(d) != expected[i]) begin
        fail($sformatf("frame %0d at B has sequence %0d, expected %0d", i, seq_of(d), expected[i]));
        break;
      end
      if ((roce_icrc(d) != roce_icrc_field(d)) != (seq_of(d) == 27))
        fail($sformatf("ICRC of sequence %0d wrong", seq_of(d)));
    end

    // Random faults on a fixed seed, B to A, reordering allowed
    $display("tb_link_selftest: random faults B to A");
    u_link.b2a.reseed(99);
    u_link.b2a.set_rates(100000, 50000, 0, 200000);
    u_link.b2a.delay_min = 5;
    u_link.b2a.delay_max = 80;
    u_link.b2a.reorder = 1;
    for (int i = 0; i < 300; i++) begin
      sent[seq] = make_frame(seq, $urandom_range(300));
      u_b_src.send(sent[seq]);
      seq++;
    end
    wait_quiet(200);
    begin
      int unsigned seen[int unsigned];
      int unsigned out_of_order;
      int unsigned last;
      last = 0;
      out_of_order = 0;
      foreach (u_a_sink.frames[i]) begin
        int unsigned s;
        s = seq_of(u_a_sink.frames[i].data);
        if (!sent.exists(s) || sent[s] != u_a_sink.frames[i].data) begin
          fail($sformatf("frame %0d at A was never sent", i));
          break;
        end
        seen[s] = seen.exists(s) ? seen[s] + 1 : 1;
        if (s < last) out_of_order++;
        last = s;
      end
      $display("tb_link_selftest: %0d at A, %0d dropped, %0d duplicated, %0d delayed, %0d reordered",
               u_a_sink.frames.size(), u_link.b2a.dropped, u_link.b2a.duplicated,
               u_link.b2a.delayed, out_of_order);
      if (u_a_sink.frames.size() != 300 - u_link.b2a.dropped + u_link.b2a.duplicated)
        fail("frame count at A does not match the link's counts");
      if (seen.num() != 300 - u_link.b2a.dropped) fail("distinct frames at A do not match drops");
      if (u_link.b2a.dropped < 10 || u_link.b2a.dropped > 50) fail("drop rate far from 10%");
      if (u_link.b2a.duplicated < 3 || u_link.b2a.duplicated > 30) fail("dup rate far from 5%");
      if (out_of_order == 0) fail("no frame reordered");
      foreach (seen[s]) if (seen[s] > 2) fail($sformatf("sequence %0d seen %0d times", s, seen[s]));
    end

    // The same seed gives the same fates
    $display("tb_link_selftest: repeatability");
    fates_first = u_link.b2a.fate_log;
    u_link.b2a.fate_log.delete();
    u_link.b2a.reseed(99);
    for (int i = 0; i < 300; i++) begin
      u_b_src.send(make_frame(seq, $urandom_range(300)));
      seq++;
    end
    wait_quiet(200);
    fates_second = u_link.b2a.fate_log;
    if (fates_first != fates_second) fail("fates differ for the same seed");
    u_link.b2a.clear_faults();
    u_link.b2a.reorder = 0;

    // Line rate pacing at B
    $display("tb_link_selftest: line rate");
    u_b_sink.frames.delete();
    u_b_sink.start_cycle.delete();
    u_mac_a.tx_ready_mode = 0;
    for (int i = 0; i < 40; i++) begin
      sent[seq] = make_frame(seq, 1000 - 62);
      u_a_src.send(sent[seq]);
      seq++;
    end
    wait_quiet(50);
    cycles_per_frame = real'(u_b_sink.start_cycle[39] - u_b_sink.start_cycle[0]) / 39.0;
    expected_cycles = (1000.0 + 24.0) * 8.0 / (RATE * 1.0e9) * 480.0e6;
    $display("tb_link_selftest: %0.3f cycles per 1000-byte frame, line rate needs %0.3f",
             cycles_per_frame, expected_cycles);
    if (cycles_per_frame < expected_cycles * 0.99 || cycles_per_frame > expected_cycles * 1.01)
      fail("receive pacing off line rate");

    // Back to back minimum frames
    u_b_sink.frames.delete();
    u_b_sink.start_cycle.delete();
    u_mac_b.back_to_back = 1;
    u_link.a2b.hold = 1;
    for (int i = 0; i < 10; i++) begin
      sent[seq] = make_frame(seq, 0);
      u_a_src.send(sent[seq]);
      seq++;
    end
    for (int i = 0; i < 10; i++) begin
      u_link.a2b.take(f, 1000);
      if (f == null) fail("held frame missing");
    end
    for (int i = 0; i < 10; i++) u_link.a2b.inject(sent[seq - 10 + i]);
    wait_quiet(20);
    span = 0;
    for (int i = 0; i < 9; i++) span += (sent[seq - 10 + i].size() + KEEP_W - 1) / KEEP_W;
    if (u_b_sink.start_cycle.size() != 10 ||
        u_b_sink.start_cycle[9] - u_b_sink.start_cycle[0] != span)
      fail($sformatf("minimum frames not back to back: %0d frames over %0d cycles, %0d beats",
                     u_b_sink.start_cycle.size(),
                     u_b_sink.start_cycle[u_b_sink.start_cycle.size() - 1] - u_b_sink.start_cycle[0],
                     span));
    u_mac_b.back_to_back = 0;

    // Bad FCS on a chosen frame
    $display("tb_link_selftest: bad FCS flag");
    u_b_sink.frames.delete();
    u_mac_b.mark_bad_fcs(u_mac_b.rx_index + 1);
    for (int i = 0; i < 3; i++) u_link.a2b.inject(make_frame(seq + i, 100));
    seq += 3;
    wait_quiet(20);
    if (u_b_sink.frames.size() != 3 || u_b_sink.frames[0].bad_fcs || !u_b_sink.frames[1].bad_fcs ||
        u_b_sink.frames[2].bad_fcs)
      fail("TUSER not on the chosen frame only");

    // Scripted peer: hold, take and answer
    $display("tb_link_selftest: hold and inject");
    u_b_sink.frames.delete();
    sent[seq] = make_frame(seq, 64);
    u_a_src.send(sent[seq]);
    u_link.a2b.take(f, 2000);
    if (f == null || f.data != sent[seq]) fail("held frame not taken");
    seq++;
    u_link.a2b.inject(make_frame(seq, 32));
    u_link.a2b.release_held();
    wait_quiet(20);
    if (u_b_sink.frames.size() != 1 || seq_of(u_b_sink.frames[0].data) != seq)
      fail("injected frame not delivered alone");

    // Capture check
    u_pcap.close();
    pcap = u_pcap.file;
    $display("tb_link_selftest: %0d frames captured, checking %s", pcap_sink.count, pcap);
    cmd = $sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --csv %s.csv",
                    pcap, pcap_sink.count, pcap);
    rc = $system(cmd);
    if (rc != 0) fail($sformatf("pcap check exited %0d", rc));

    if (failure == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end

  initial begin
    #10ms;
    $display("TEST FAILED: time-out");
    $finish;
  end
endmodule
