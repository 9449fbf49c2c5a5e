// Receive parser unit test

`timescale 1ns / 1ps
`include "bsr_defs.vh"

module tb_parse;
  import bsr_tb_pkg::*;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int BEAT = DATA_W / 8;
  localparam int RING_AW = `BSR_BUF_AW - $clog2(BEAT);
  localparam int RING_BEATS = 1 << RING_AW;
  localparam int MAX_BEATS = (4224 + BEAT - 1) / BEAT;
  localparam int HANDLES = 1 << `BSR_HANDLE_W;
  localparam logic [63:0] FW_BASE = 64'h0000_0000_0100_0000;

  typedef struct {
    string name;
    string kind;
    bit [`BSR_PH_W-1:0] ph;
    int hl;
    bit ce;
    bit ipv6;
    bytes_t frame;
    bit fcs_bad;
  } case_t;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // Reset the unit through a register, as the top does, and its MAC stage
  // with rst itself
  logic rst_unit = 1;
  always @(posedge clk) rst_unit <= rst;

  logic [DATA_W-1:0] rx_tdata;
  logic [BEAT-1:0] rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic rx_tvalid;
  wire rx_tready;
  wire net_valid;
  logic net_ready;
  wire [`BSR_ND_W-1:0] net_data;
  logic [4:0] rel_valid;
  logic [5*`BSR_HANDLE_W-1:0] rel_handle;
  wire [4:0] rel_ready;
  logic ring_rd_valid;
  logic [RING_AW-1:0] ring_rd_addr;
  wire [DATA_W-1:0] ring_rd_data;
  logic [15:0] fwrx_cons;
  wire [15:0] fwrx_prod;
  wire fw_wr_valid;
  logic fw_wr_ready;
  wire [63:0] fw_wr_addr;
  wire [12:0] fw_wr_len;
  wire fw_wr_src;
  wire [DATA_W-1:0] fw_wr_data;
  wire [`BSR_BUF_AW-1:0] fw_wr_ring;
  wire [`BSR_HANDLE_W-1:0] fw_wr_handle;
  wire fw_wr_release;
  wire [7:0] fw_wr_tag;
  logic [15:0] wr_next_seq;
  logic [15:0] wr_done_seq;
  wire [5:0] stat;

  bsr_rx_parse u_dut (
      .clk(clk),
      .rst(rst_unit),
      .rst_mac(rst),
      .s_axis_rx_tdata(rx_tdata),
      .s_axis_rx_tkeep(rx_tkeep),
      .s_axis_rx_tlast(rx_tlast),
      .s_axis_rx_tuser(rx_tuser),
      .s_axis_rx_tvalid(rx_tvalid),
      .s_axis_rx_tready(rx_tready),
      .m_net_valid(net_valid),
      .m_net_ready(net_ready),
      .m_net_data(net_data),
      .s_rel_valid(rel_valid),
      .s_rel_handle(rel_handle),
      .s_rel_ready(rel_ready),
      .s_ring_rd_valid(ring_rd_valid),
      .s_ring_rd_addr(ring_rd_addr),
      .m_ring_rd_data(ring_rd_data),
      .cfg_fwrx_base(FW_BASE),
      .cfg_fwrx_log(4'd4),
      .cfg_fwrx_cons(fwrx_cons),
      .fwrx_prod(fwrx_prod),
      .m_fw_wr_req_valid(fw_wr_valid),
      .m_fw_wr_req_ready(fw_wr_ready),
      .m_fw_wr_req_addr(fw_wr_addr),
      .m_fw_wr_req_len(fw_wr_len),
      .m_fw_wr_req_src(fw_wr_src),
      .m_fw_wr_req_data(fw_wr_data),
      .m_fw_wr_req_ring(fw_wr_ring),
      .m_fw_wr_req_handle(fw_wr_handle),
      .m_fw_wr_req_release(fw_wr_release),
      .m_fw_wr_req_tag(fw_wr_tag),
      .s_wr_next_seq(wr_next_seq),
      .s_wr_done_seq(wr_done_seq),
      .s_fw_wr_err_valid(1'b0),
      .s_fw_wr_err_ready(),
      .stat_rx_frames(stat[0]),
      .stat_rx_bad_fcs(stat[1]),
      .stat_rx_bad_icrc(stat[2]),
      .stat_rx_no_room(stat[3]),
      .stat_rx_fw(stat[4]),
      .stat_rx_runt(stat[5])
  );

  case_t cases[$];
  case_t expected_roce[$];
  case_t expected_fw[$];
  bit [`BSR_ND_W-1:0] got_desc[$];
  int stat_count[6];
  int expected_stat[6];
  int model_wr = 0;
  int model_used = 0;
  int model_handles = 0;
  int errors = 0;
  int descs_checked = 0;
  int fw_checked = 0;
  int release_hold = 0;
  int gap_percent = 20;
  int ready_percent = 80;
  string failure = "";
  int cycle = 0;
  int desc_count = 0;
  int frames_sent = 0;
  string test_name;

  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    if (failure == "") failure = message;
    $display("ERROR: %s", message);
  endfunction

  function automatic void split(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c = line.getc(i);
      if (c == 32 || c == 10 || c == 13 || c == 9) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic logic [63:0] hex64(string s);
    logic [63:0] v;
    void'($sscanf(s, "%h", v));
    return v;
  endfunction

  // Expected descriptor fields from the generator
  function automatic case_t load_case(string words[$]);
    case_t c;
    c.name = words[0];
    c.kind = words[1];
    c.ph = '0;
    c.ph[`BSR_PH_OPCODE] = hex64(words[2]);
    c.ph[`BSR_PH_PSN] = hex64(words[3]);
    c.ph[`BSR_PH_ACKREQ] = hex64(words[4]);
    c.ph[`BSR_PH_SE] = hex64(words[5]);
    c.ph[`BSR_PH_PADCNT] = hex64(words[6]);
    c.ph[`BSR_PH_BECN] = hex64(words[7]);
    c.ph[`BSR_PH_QPN] = hex64(words[8]);
    c.ph[`BSR_PH_IMM] = hex64(words[9]);
    c.ph[`BSR_PH_SYN] = hex64(words[10]);
    c.ph[`BSR_PH_MSN] = hex64(words[11]);
    c.ph[`BSR_PH_VA] = hex64(words[12]);
    c.ph[`BSR_PH_RKEY] = hex64(words[13]);
    c.ph[`BSR_PH_DMALEN] = hex64(words[14]);
    c.ph[`BSR_PH_SWAP] = hex64(words[15]);
    c.ph[`BSR_PH_CMP] = hex64(words[16]);
    c.ph[`BSR_PH_PAYLEN] = words[17].atoi();
    c.hl = words[18].atoi();
    c.ce = words[19].atoi() != 0;
    c.ipv6 = words[20].atoi() != 0;
    if (!hex_to_bytes(words[21], c.frame)) $fatal(1, "bad hex in %s", c.name);
    c.fcs_bad = 0;
    return c;
  endfunction

  // Predict the verdict the way the ring is specified
  function automatic string predict(case_t c);
    int beats = (c.frame.size() + BEAT - 1) / BEAT;
    if (c.fcs_bad) return "fcs";
    if (c.kind == "runt" || c.kind == "malformed" || c.kind == "icrc") return c.kind;
    if (RING_BEATS - model_used < MAX_BEATS || model_handles >= HANDLES - 1) return "noroom";
    if (c.kind == "noroom") return "noroom";
    model_used += beats;
    model_handles++;
    return c.kind;
  endfunction

  // Send one frame, with random gaps unless asked for none
  task automatic send(case_t c, bit no_gaps);
    int beats = (c.frame.size() + BEAT - 1) / BEAT;
    string verdict = predict(c);
    int start = model_wr;
    case (verdict)
      "fcs": expected_stat[1]++;
      "icrc": expected_stat[2]++;
      "noroom": expected_stat[3]++;
      "runt", "malformed": expected_stat[5]++;
      "fw": begin
        expected_stat[4]++;
        expected_fw.push_back(c);
        model_wr = (model_wr + beats) % RING_BEATS;
      end
      default: begin
        c.ph[`BSR_PH_PAYOFF] = (start * BEAT + c.hl) % (RING_BEATS * BEAT);
        expected_roce.push_back(c);
        model_wr = (model_wr + beats) % RING_BEATS;
      end
    endcase
    expected_stat[0]++;
    frames_sent++;
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      while (!no_gaps && $urandom_range(99) < gap_percent) begin
        rx_tvalid = 0;
        @(negedge clk);
      end
      rx_tvalid = 1;
      rx_tlast = b == beats - 1;
      rx_tuser = rx_tlast && c.fcs_bad;
      for (int i = 0; i < BEAT; i++) begin
        int k = b * BEAT + i;
        rx_tkeep[i] = k < c.frame.size();
        rx_tdata[8*i+:8] = k < c.frame.size() ? c.frame[k] : 8'h5A;
      end
    end
    @(negedge clk);
    rx_tvalid = 0;
  endtask

  // Ring reads, data two cycles after the address
  task automatic ring_read(int byte_offset, int length, output bytes_t data);
    int first = byte_offset / BEAT;
    int last = (byte_offset + length - 1) / BEAT;
    bytes_t raw;
    data.delete();
    if (length == 0) return;
    for (int b = first; b <= last; b++) begin
      @(negedge clk);
      ring_rd_valid = 1;
      ring_rd_addr = b % RING_BEATS;
      @(negedge clk);
      ring_rd_valid = 0;
      @(posedge clk);
      #0.1;
      for (int i = 0; i < BEAT; i++) raw.push_back(ring_rd_data[8*i+:8]);
    end
    for (int i = 0; i < length; i++) data.push_back(raw[byte_offset%BEAT+i]);
  endtask

  // Collect descriptors
  always @(posedge clk) begin
    if (!rst) begin
      for (int s = 0; s < 6; s++) if (stat[s]) stat_count[s]++;
      if (net_valid && net_ready) begin
        got_desc.push_back(net_data);
        desc_count++;
      end
    end
  end

  initial begin
    net_ready = 0;
    @(negedge rst);
    forever begin
      @(negedge clk);
      net_ready = $urandom_range(99) < ready_percent;
    end
  end

  // Release one handle on a port
  task automatic release_handle(int port, int handle);
    @(negedge clk);
    rel_valid = 5'd1 << port;
    rel_handle = '0;
    rel_handle[port*`BSR_HANDLE_W+:`BSR_HANDLE_W] = handle;
    @(negedge clk);
    rel_valid = 0;
    model_handles--;
  endtask

  int held[$];
  int held_beats[$];
  int fast_release[$];
  bit fast_mode = 0;
  bit checker_busy = 0;

  // Release at one handle a cycle while the minimum frames run
  initial begin
    @(negedge rst);
    forever begin
      @(negedge clk);
      if (fast_mode) begin
        rel_valid = 0;
        if (fast_release.size() != 0) begin
          rel_valid = 5'b10000;
          rel_handle = '0;
          rel_handle[4*`BSR_HANDLE_W+:`BSR_HANDLE_W] = fast_release.pop_front();
          model_handles--;
        end
      end
    end
  end

  // Check each descriptor and the payload it points at, then release it
  initial begin
    ring_rd_valid = 0;
    ring_rd_addr = '0;
    rel_valid = 0;
    rel_handle = '0;
    @(negedge rst);
    forever begin
      @(negedge clk);
      checker_busy = got_desc.size() != 0;
      if (got_desc.size() != 0) begin
        automatic bit [`BSR_ND_W-1:0] d = got_desc.pop_front();
        automatic case_t c;
        automatic bytes_t payload;
        automatic bit [`BSR_PH_W-1:0] mask;
        if (expected_roce.size() == 0) begin
          fail($sformatf("descriptor with nothing expected: opcode %h psn %h",
                         d[`BSR_PH_OPCODE], d[`BSR_PH_PSN]));
          continue;
        end
        c = expected_roce.pop_front();
        mask = '1;
        if (d[`BSR_PH_W-1:0] !== c.ph) begin
          fail($sformatf("%s: header bundle\n  got      %h\n  expected %h", c.name,
                         d[`BSR_PH_W-1:0], c.ph));
        end
        if (d[`BSR_ND_CE] !== c.ce || d[`BSR_ND_IPV6] !== c.ipv6) begin
          fail($sformatf("%s: CE %0d IPv6 %0d, expected %0d %0d", c.name, d[`BSR_ND_CE],
                         d[`BSR_ND_IPV6], c.ce, c.ipv6));
        end
        ring_read(d[`BSR_PH_PAYOFF], d[`BSR_PH_PAYLEN], payload);
        for (int i = 0; i < payload.size(); i++) begin
          if (payload[i] !== c.frame[c.hl+i]) begin
            fail($sformatf("%s: payload byte %0d is %h, expected %h", c.name, i, payload[i],
                           c.frame[c.hl+i]));
            break;
          end
        end
        descs_checked++;
        if (descs_checked % 50 == 0) $display("tb_parse: %0d descriptors checked", descs_checked);
        if (release_hold != 0) begin
          held.push_back(d[`BSR_ND_HANDLE]);
          held_beats.push_back((c.frame.size() + BEAT - 1) / BEAT);
        end else if (fast_mode) begin
          fast_release.push_back(d[`BSR_ND_HANDLE]);
          model_used -= (c.frame.size() + BEAT - 1) / BEAT;
        end else begin
          release_handle(1 + descs_checked % 4, d[`BSR_ND_HANDLE]);
          model_used -= (c.frame.size() + BEAT - 1) / BEAT;
        end
      end
    end
  end

  // Firmware ring writes: the frame comes from the ring, then the entry
  case_t fw_checks[$];
  int fw_rings[$];
  int fw_handles[$];
  int fw_slot = 0;
  initial begin
    fw_wr_ready = 0;
    wr_next_seq = 0;
    wr_done_seq = 0;
    @(negedge rst);
    forever begin
      @(negedge clk);
      fw_wr_ready = $urandom_range(99) < 70;
      wr_done_seq = wr_next_seq;
    end
  end

  always @(posedge clk) begin
    if (!rst && fw_wr_valid && fw_wr_ready) begin
      wr_next_seq <= wr_next_seq + 1;
      if (fw_wr_src) begin
        if (expected_fw.size() == 0) begin
          fail("firmware write with nothing expected");
        end else begin
          automatic case_t c = expected_fw.pop_front();
          automatic logic [63:0] slot = FW_BASE + (fw_slot % 16) * 2048;
          if (fw_wr_addr != slot + 64 || fw_wr_len != c.frame.size() || !fw_wr_release) begin
            fail($sformatf("%s: firmware write at %h length %0d, expected %h length %0d", c.name,
                           fw_wr_addr, fw_wr_len, slot + 64, c.frame.size()));
          end
          fw_checks.push_back(c);
          fw_rings.push_back(fw_wr_ring);
          fw_handles.push_back(fw_wr_handle);
        end
      end else begin
        if (fw_wr_len != 16 || fw_wr_addr != FW_BASE + (fw_slot % 16) * 2048) begin
          fail($sformatf("firmware entry write at %h length %0d", fw_wr_addr, fw_wr_len));
        end
        fw_slot++;
      end
    end
  end

  // The dma reads the frame out of the ring and then releases it
  initial begin
    @(negedge rst);
    forever begin
      @(negedge clk);
      if (fw_checks.size() != 0) begin
        automatic case_t c = fw_checks.pop_front();
        automatic int ring = fw_rings.pop_front();
        automatic int handle = fw_handles.pop_front();
        automatic bytes_t data;
        wait (got_desc.size() == 0);
        ring_read(ring, c.frame.size(), data);
        if (data != c.frame) fail($sformatf("%s: firmware frame differs in the ring", c.name));
        fw_checked++;
        release_handle(0, handle);
        model_used -= (c.frame.size() + BEAT - 1) / BEAT;
        fwrx_cons = fwrx_cons + 1;
      end
    end
  end

  task automatic settle(int limit, string phase);
    int waited = 0;
    while ((expected_roce.size() != 0 || expected_fw.size() != 0 || fw_checks.size() != 0 ||
            got_desc.size() != 0 || checker_busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (30) @(posedge clk);
    if (expected_roce.size() != 0 || expected_fw.size() != 0)
      fail($sformatf("%s: %0d descriptors and %0d firmware frames missing", phase,
                     expected_roce.size(), expected_fw.size()));
  endtask

  initial begin
    string file;
    string line;
    string words[$];
    int fd;
    case_t big_case;
    case_t min_case;
    int accepted;
    int start_cycle;
    int sent;
    real rate;

    rx_tvalid = 0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = 0;
    rx_tuser = 0;
    fwrx_cons = 0;
    if (!$value$plusargs("cases=%s", file)) file = "dv/tests/cases/parse/parse_cases.hex";
    $display("tb_parse: %0d-bit build, cases from %s", DATA_W, file);
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", file);
      $finish;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      split(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 22) begin
        $display("TEST FAILED: unparsed line with %0d words: %s", words.size(), words[0]);
        $finish;
      end
      cases.push_back(load_case(words));
    end
    $fclose(fd);
    $display("tb_parse: %0d cases loaded", cases.size());

    repeat (8) @(posedge clk);
    rst <= 0;
    repeat (4) @(posedge clk);

    if ($value$plusargs("test=%s", test_name)) begin
      if (test_name == "reset_fill") reset_fill();
      else fail($sformatf("unknown test %s", test_name));
      finish_test();
    end

    // Every case, then some good frames with a bad FCS
    foreach (cases[i]) send(cases[i], 0);
    for (int i = 0; i < cases.size(); i += 17) begin
      automatic case_t c = cases[i];
      c.fcs_bad = 1;
      send(c, 0);
    end
    settle(200000, "cases");
    $display("tb_parse: cases done, %0d descriptors and %0d firmware frames checked", descs_checked,
             fw_checked);

    // Fill the ring while nothing is released, then release out of order
    foreach (cases[i]) begin
      if (cases[i].kind == "roce" && cases[i].frame.size() > big_case.frame.size()) big_case = cases[i];
      if (cases[i].kind == "roce" && cases[i].frame.size() <= 60 && min_case.frame.size() == 0)
        min_case = cases[i];
    end
    release_hold = 1;
    accepted = descs_checked;
    for (int i = 0; i < 70; i++) send(big_case, 1);
    settle(100000, "ring fill");
    $display("tb_parse: ring full after %0d frames of %0d bytes, %0d no-room drops",
             descs_checked - accepted, big_case.frame.size(), expected_stat[3]);
    if (held.size() < 2 || expected_stat[3] == 0) fail("ring never filled");

    // The oldest handle still holds the ring
    accepted = held.size();
    for (int i = accepted - 1; i > 0; i--) release_handle(2, held[i]);
    repeat (20) @(posedge clk);
    send(big_case, 1);
    settle(50000, "ring held");
    if (held.size() != accepted) fail("frame accepted while the oldest handle was held");
    release_handle(3, held[0]);
    for (int i = 0; i < held.size(); i++) model_used -= held_beats[i];
    held.delete();
    held_beats.delete();
    release_hold = 0;
    repeat (20) @(posedge clk);
    send(big_case, 1);
    settle(50000, "ring full");

    // Back-to-back minimum frames, one a cycle
    ready_percent = 100;
    fast_mode = 1;
    start_cycle = cycle;
    accepted = desc_count;
    sent = 0;
    for (int i = 0; i < 2000; i++) begin
      min_case.ph[`BSR_PH_PSN] = min_case.ph[`BSR_PH_PSN] + 0;
      send_fast(min_case);
      sent++;
    end
    @(negedge clk);
    rx_tvalid = 0;
    settle(50000, "minimum frames");
    fast_mode = 0;
    rate = real'(sent) / real'(fast_last_cycle - start_cycle + 1);
    $display("tb_parse: %0d minimum frames of %0d bytes offered at %0.3f a cycle, %0d accepted",
             sent, min_case.frame.size(), rate, desc_count - accepted);
    if (desc_count - accepted != sent) fail($sformatf("%0d minimum frames dropped", sent - (desc_count - accepted)));

    finish_test();
  end

  // Check the counters and end the test
  task automatic finish_test();
    repeat (50) @(posedge clk);
    for (int s = 0; s < 6; s++) begin
      if (stat_count[s] != expected_stat[s])
        fail($sformatf("counter %0d is %0d, expected %0d", s, stat_count[s], expected_stat[s]));
    end
    $display("tb_parse: frames %0d, bad FCS %0d, bad ICRC %0d, no room %0d, firmware %0d, runt %0d",
             stat_count[0], stat_count[1], stat_count[2], stat_count[3], stat_count[4],
             stat_count[5]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, failure);
    $finish;
  endtask

  // Fill the ring from reset to exactly one maximum frame of room
  // Nothing is released first, so the room still rests on the reclaim
  // pointer's reset value when the last frame starts.
  task automatic reset_fill();
    case_t big_case;
    case_t min_case;
    int room;

    foreach (cases[i]) begin
      if (cases[i].kind == "roce" && cases[i].frame.size() > big_case.frame.size()) big_case = cases[i];
      if (cases[i].kind == "roce" && cases[i].frame.size() <= 60 && min_case.frame.size() == 0)
        min_case = cases[i];
    end
    release_hold = 1;
    ready_percent = 100;

    // Take the ring down to one maximum frame of room
    while (RING_BEATS - model_used - MAX_BEATS >= (big_case.frame.size() + BEAT - 1) / BEAT)
      send(big_case, 0);
    while (RING_BEATS - model_used > MAX_BEATS) send(min_case, 0);
    room = RING_BEATS - model_used;
    $display("tb_parse: reset_fill, %0d of %0d beats used by %0d frames, %0d beats of room",
             model_used, RING_BEATS, model_handles, room);
    if (room != MAX_BEATS || model_handles >= HANDLES - 1)
      fail($sformatf("reset_fill: ring left with %0d beats and %0d handles", room, model_handles));

    // The last maximum-room frame fits, the one after it does not
    send(big_case, 0);
    send(min_case, 0);
    if (expected_stat[3] != 1) fail("reset_fill: the reference did not refuse the frame after the edge");
    settle(100000, "reset_fill");
    $display("tb_parse: reset_fill, %0d frames accepted, %0d no-room drops", descs_checked,
             stat_count[3]);

    // Hand every handle back in order and check that the ring takes frames again
    foreach (held[i]) release_handle(1 + i % 4, held[i]);
    for (int i = 0; i < held.size(); i++) model_used -= held_beats[i];
    held.delete();
    held_beats.delete();
    release_hold = 0;
    repeat (20) @(posedge clk);
    send(big_case, 0);
    settle(50000, "reset_fill released");
  endtask

  // One-beat frames with no gap between them
  int fast_last_cycle = 0;
  task automatic send_fast(case_t c);
    string verdict = predict(c);
    expected_stat[0]++;
    if (verdict == "noroom") expected_stat[3]++;
    else begin
      c.ph[`BSR_PH_PAYOFF] = (model_wr * BEAT + c.hl) % (RING_BEATS * BEAT);
      expected_roce.push_back(c);
      model_wr = (model_wr + 1) % RING_BEATS;
    end
    @(negedge clk);
    rx_tvalid = 1;
    rx_tlast = 1;
    rx_tuser = 0;
    for (int i = 0; i < BEAT; i++) begin
      rx_tkeep[i] = i < c.frame.size();
      rx_tdata[8*i+:8] = i < c.frame.size() ? c.frame[i] : 8'h5A;
    end
    fast_last_cycle = cycle;
  endtask

endmodule
