// Encapsulation unit test

`timescale 1ns / 1ps
`include "bsr_defs.vh"

module tb_encap;
  import bsr_tb_pkg::*;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int BEAT = DATA_W / 8;
  localparam int BEAT_LOG2 = $clog2(BEAT);
  localparam int ADDR_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam int BUF_BYTES = 1 << `BSR_BUF_AW;
  localparam int SRC_REQ = 0;
  localparam int SRC_RSP = 1;
  localparam int SRC_CNP = 2;
  localparam int SRC_FW = 3;
  localparam int OUTSTANDING_BYTES = 16384;
  localparam logic [63:0] RING_BASE = 64'h0000_0000_0008_0000;

  typedef struct {
    string name;
    int src;
    bit [`BSR_TD_W-1:0] td;
    bytes_t payload;
    int payoff;
    bytes_t frame;
    bit burst;
  } case_t;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // DUT ports
  logic fill_valid;
  wire fill_ready;
  logic [`BSR_SLOT_W-1:0] fill_slot;
  logic [`BSR_CTX_W-1:0] fill_data;
  logic [2:0] td_valid;
  wire [2:0] td_ready;
  logic [`BSR_TD_W-1:0] td_data[3];
  wire req_rd_valid;
  wire rsp_rd_valid;
  wire [ADDR_W-1:0] req_rd_addr;
  wire [ADDR_W-1:0] rsp_rd_addr;
  logic [DATA_W-1:0] req_rd_data;
  logic [DATA_W-1:0] rsp_rd_data;
  wire req_done;
  wire rsp_done;
  logic [15:0] fwtx_prod;
  wire [15:0] fwtx_cons;
  wire fw_rd_req_valid;
  logic fw_rd_req_ready;
  wire [63:0] fw_rd_req_addr;
  wire [12:0] fw_rd_req_len;
  wire [7:0] fw_rd_req_tag;
  logic fw_rd_valid;
  logic [DATA_W-1:0] fw_rd_data;
  logic [7:0] fw_rd_tag;
  logic fw_rd_last;
  wire pin_valid;
  logic pin_ready;
  wire [`BSR_SLOT_W-1:0] pin_slot;
  wire [DATA_W-1:0] tx_tdata;
  wire [BEAT-1:0] tx_tkeep;
  wire tx_tlast;
  wire tx_tvalid;
  logic tx_tready;
  wire stat_frames;
  wire stat_req;
  wire stat_rsp;
  wire stat_fw;
  wire stat_cnp;

  // Contexts of the cases give their own source port
  wire [`BSR_QPN_W-1:0] fill_qpn = {`BSR_QPN_W{1'b0}};
  wire [`BSR_ENTROPY_W-1:0] entropy_seed = {`BSR_ENTROPY_W{1'b0}};

  bsr_tx_encap u_dut (
      .clk(clk),
      .rst(rst),
      .s_fill_valid(fill_valid),
      .s_fill_ready(fill_ready),
      .s_fill_slot(fill_slot),
      .s_fill_data(fill_data),
      .s_fill_qpn(fill_qpn),
      .cfg_entropy_seed(entropy_seed),
      .s_req_td_valid(td_valid[SRC_REQ]),
      .s_req_td_ready(td_ready[SRC_REQ]),
      .s_req_td_data(td_data[SRC_REQ]),
      .m_req_txbuf_rd_valid(req_rd_valid),
      .m_req_txbuf_rd_addr(req_rd_addr),
      .s_req_txbuf_rd_data(req_rd_data),
      .m_req_td_done(req_done),
      .s_rsp_td_valid(td_valid[SRC_RSP]),
      .s_rsp_td_ready(td_ready[SRC_RSP]),
      .s_rsp_td_data(td_data[SRC_RSP]),
      .m_rsp_txbuf_rd_valid(rsp_rd_valid),
      .m_rsp_txbuf_rd_addr(rsp_rd_addr),
      .s_rsp_txbuf_rd_data(rsp_rd_data),
      .m_rsp_td_done(rsp_done),
      .s_cnp_td_valid(td_valid[SRC_CNP]),
      .s_cnp_td_ready(td_ready[SRC_CNP]),
      .s_cnp_td_data(td_data[SRC_CNP]),
      .cfg_fwtx_base(RING_BASE),
      .cfg_fwtx_log(4'd3),
      .cfg_fwtx_prod(fwtx_prod),
      .fwtx_cons(fwtx_cons),
      .m_fw_rd_req_valid(fw_rd_req_valid),
      .m_fw_rd_req_ready(fw_rd_req_ready),
      .m_fw_rd_req_addr(fw_rd_req_addr),
      .m_fw_rd_req_len(fw_rd_req_len),
      .m_fw_rd_req_tag(fw_rd_req_tag),
      .s_fw_rd_valid(fw_rd_valid),
      .s_fw_rd_data(fw_rd_data),
      .s_fw_rd_tag(fw_rd_tag),
      .s_fw_rd_last(fw_rd_last),
      .s_fw_rd_err(1'b0),
      .m_pin_valid(pin_valid),
      .m_pin_ready(pin_ready),
      .m_pin_slot(pin_slot),
      .m_axis_tx_tdata(tx_tdata),
      .m_axis_tx_tkeep(tx_tkeep),
      .m_axis_tx_tlast(tx_tlast),
      .m_axis_tx_tvalid(tx_tvalid),
      .m_axis_tx_tready(tx_tready),
      .stat_tx_frames(stat_frames),
      .stat_tx_req(stat_req),
      .stat_tx_rsp(stat_rsp),
      .stat_tx_fw(stat_fw),
      .stat_cnp_tx(stat_cnp)
  );

  // Test state
  case_t cases[$];
  case_t queue[3][$];
  bytes_t expected[4][$];
  string expected_name[4][$];
  byte unsigned buffer[2][int];
  byte unsigned host[longint];
  int outstanding[2][$];
  int outstanding_bytes[2];
  int errors = 0;
  int frames_seen = 0;
  int pins_expected = 0;
  int pins_seen = 0;
  int stat_count[5];
  int valid_percent = 70;
  int ready_percent = 70;
  bit burst_mode = 0;
  string failure = "";

  function automatic void fail(string message);
    errors++;
    if (failure == "") failure = message;
    $display("ERROR: %s", message);
  endfunction

  // Split a line into words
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

  function automatic bytes_t hexbytes(string s);
    bytes_t b;
    if (s == "-") return b;
    if (!hex_to_bytes(s, b)) $fatal(1, "bad hex %s", s);
    return b;
  endfunction

  // Turn one case line into context, descriptor and expected frame
  task automatic load_case(string words[$]);
    case_t c;
    logic [`BSR_CTX_W-1:0] ctx;
    bytes_t b;
    c.name = words[0];
    c.src = int'(hex64(words[1]));
    c.burst = words[0].substr(0, 4) == "burst";
    if (c.src == SRC_FW) begin
      c.payoff = int'(hex64(words[5]));
      c.payload = hexbytes(words[7]);
      c.frame = hexbytes(words[8]);
      cases.push_back(c);
      return;
    end
    ctx = '0;
    b = hexbytes(words[5]);
    for (int i = 0; i < 6; i++) ctx[8*i+:8] = b[i];
    b = hexbytes(words[6]);
    for (int i = 0; i < 6; i++) ctx[48+8*i+:8] = b[i];
    ctx[`BSR_CB_VLAN] = hex64(words[7]);
    ctx[`BSR_CB_NETFLAGS] = {6'd0, hex64(words[4]) != 0, hex64(words[3]) != 0};
    ctx[`BSR_CB_TCLASS] = hex64(words[8]);
    ctx[`BSR_CB_HOPLIMIT] = hex64(words[9]);
    ctx[`BSR_CB_FLOWLABEL] = hex64(words[10]);
    ctx[`BSR_CB_UDP_SPORT] = hex64(words[11]);
    b = hexbytes(words[12]);
    for (int i = 0; i < 16; i++) ctx[192+8*i+:8] = b[i];
    b = hexbytes(words[13]);
    for (int i = 0; i < 16; i++) ctx[320+8*i+:8] = b[i];
    ctx[`BSR_CB_REMOTE_QPN] = hex64(words[14]);

    c.td = '0;
    c.td[`BSR_PH_OPCODE] = hex64(words[15]);
    c.td[`BSR_PH_PSN] = hex64(words[16]);
    c.td[`BSR_PH_ACKREQ] = hex64(words[17]);
    c.td[`BSR_PH_SE] = hex64(words[18]);
    c.td[`BSR_PH_BECN] = hex64(words[19]);
    c.td[`BSR_PH_IMM] = hex64(words[20]);
    c.td[`BSR_PH_SYN] = hex64(words[21]);
    c.td[`BSR_PH_MSN] = hex64(words[22]);
    c.td[`BSR_PH_VA] = hex64(words[23]);
    c.td[`BSR_PH_RKEY] = hex64(words[24]);
    c.td[`BSR_PH_DMALEN] = hex64(words[25]);
    c.td[`BSR_PH_SWAP] = hex64(words[26]);
    c.td[`BSR_PH_CMP] = hex64(words[27]);
    c.td[`BSR_PH_QPN] = 24'hABCDEF;
    c.payoff = int'(hex64(words[28]));
    c.td[`BSR_PH_PAYOFF] = c.payoff;
    c.td[`BSR_PH_PAYLEN] = words[29].atoi();
    c.td[`BSR_TD_SLOT] = words[2].atoi();
    c.td[`BSR_TD_PIN_REL] = 1'b1;
    c.payload = hexbytes(words[30]);
    c.frame = hexbytes(words[31]);
    cases.push_back(c);

    // fill the address vector
    @(negedge clk);
    fill_valid = 1;
    fill_slot = c.td[`BSR_TD_SLOT];
    fill_data = ctx;
    do @(posedge clk); while (!fill_ready);
    @(negedge clk);
    fill_valid = 0;
  endtask

  // Payload buffers, data two cycles after the address
  logic [DATA_W-1:0] req_stage;
  logic [DATA_W-1:0] rsp_stage;
  function automatic logic [DATA_W-1:0] buffer_beat(int source, int address);
    logic [DATA_W-1:0] v;
    for (int i = 0; i < BEAT; i++) begin
      int a = (address * BEAT + i) % BUF_BYTES;
      v[8*i+:8] = buffer[source].exists(a) ? buffer[source][a] : 8'hEE;
    end
    return v;
  endfunction

  always @(posedge clk) begin
    req_stage <= req_rd_valid ? buffer_beat(SRC_REQ, req_rd_addr) : {DATA_W{1'bx}};
    rsp_stage <= rsp_rd_valid ? buffer_beat(SRC_RSP, rsp_rd_addr) : {DATA_W{1'bx}};
    req_rd_data <= req_stage;
    rsp_rd_data <= rsp_stage;
  end

  // Descriptor sources
  logic [2:0] td_taken;
  always @(posedge clk) td_taken <= td_valid & td_ready;

  for (genvar s = 0; s < 3; s++) begin : g_source
    initial begin
      td_valid[s] = 0;
      td_data[s] = '0;
      @(negedge rst);
      forever begin
        @(negedge clk);
        if (!td_valid[s] || td_taken[s]) begin
          td_valid[s] = 0;
          if (queue[s].size() != 0 && (burst_mode || $urandom_range(99) < valid_percent)) begin
            automatic case_t c = queue[s][0];
            automatic int len = c.payload.size();
            if (s == SRC_CNP || outstanding_bytes[s] + len <= OUTSTANDING_BYTES) begin
              void'(queue[s].pop_front());
              if (s != SRC_CNP) begin
                for (int i = 0; i < len; i++) buffer[s][(c.payoff+i)%BUF_BYTES] = c.payload[i];
                outstanding[s].push_back(len);
                outstanding_bytes[s] += len;
              end
              td_valid[s] = 1;
              td_data[s] = c.td;
            end
          end
        end
      end
    end
  end

  // Buffer release in descriptor order
  always @(posedge clk) begin
    if (!rst) begin
      if (req_done) begin
        if (outstanding[SRC_REQ].size() == 0) fail("requester done with nothing outstanding");
        else outstanding_bytes[SRC_REQ] -= outstanding[SRC_REQ].pop_front();
      end
      if (rsp_done) begin
        if (outstanding[SRC_RSP].size() == 0) fail("responder done with nothing outstanding");
        else outstanding_bytes[SRC_RSP] -= outstanding[SRC_RSP].pop_front();
      end
    end
  end

  // Host memory for the firmware ring, answering after a fixed latency
  typedef struct {
    longint addr;
    int len;
    int tag;
    int due;
  } read_t;
  read_t reads[$];
  int cycle = 0;
  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (!rst && fw_rd_req_valid && fw_rd_req_ready) begin
      read_t r;
      r.addr = fw_rd_req_addr;
      r.len = fw_rd_req_len;
      r.tag = fw_rd_req_tag;
      r.due = cycle + 20;
      reads.push_back(r);
    end
  end

  initial begin
    fw_rd_valid = 0;
    fw_rd_req_ready = 0;
    @(negedge rst);
    forever begin
      @(negedge clk);
      fw_rd_valid = 0;
      fw_rd_req_ready = $urandom_range(99) < 60;
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        automatic read_t r = reads.pop_front();
        automatic longint first = r.addr / BEAT;
        automatic longint last = (r.addr + r.len - 1) / BEAT;
        for (longint b = first; b <= last; b++) begin
          fw_rd_valid = 1;
          fw_rd_tag = r.tag;
          fw_rd_last = b == last;
          for (int i = 0; i < BEAT; i++) begin
            automatic longint a = b * BEAT + i;
            fw_rd_data[8*i+:8] = host.exists(a) ? host[a] : 8'h00;
          end
          if (b != last) @(negedge clk);
        end
      end
    end
  end

  // MAC sink: collect frames, refuse gaps inside a frame
  bytes_t rx_frame;
  bit in_frame = 0;
  int beats_seen = 0;
  int first_beat_cycle = -1;
  int last_beat_cycle = 0;

  initial begin
    tx_tready = 0;
    pin_ready = 0;
    @(negedge rst);
    forever begin
      @(negedge clk);
      tx_tready = burst_mode || ($urandom_range(99) < ready_percent);
      pin_ready = burst_mode || ($urandom_range(99) < 50);
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      if (in_frame && !tx_tvalid) fail($sformatf("tvalid gap inside frame %0d", frames_seen));
      if (pin_valid && pin_ready) pins_seen++;
      if (stat_frames) stat_count[4]++;
      if (stat_req) stat_count[SRC_REQ]++;
      if (stat_rsp) stat_count[SRC_RSP]++;
      if (stat_cnp) stat_count[SRC_CNP]++;
      if (stat_fw) stat_count[SRC_FW]++;
      if (tx_tvalid && tx_tready) begin
        beats_seen++;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        for (int i = 0; i < BEAT; i++) begin
          if (tx_tkeep[i]) rx_frame.push_back(tx_tdata[8*i+:8]);
        end
        in_frame = !tx_tlast;
        if (tx_tlast) begin
          check_frame(rx_frame);
          rx_frame.delete();
        end
      end
    end
  end

  // Match a frame against the head of each source's queue
  function automatic void check_frame(bytes_t f);
    int hit = -1;
    frames_seen++;
    for (int s = 0; s < 4; s++) begin
      if (expected[s].size() != 0 && expected[s][0] == f) begin
        hit = s;
        break;
      end
    end
    if (hit < 0) begin
      for (int s = 0; s < 4; s++) begin
        if (expected[s].size() != 0) begin
          fail($sformatf("frame %0d matches no queue head; %s expects\n  %s\n got\n  %s",
                         frames_seen, expected_name[s][0], bytes_to_hex(expected[s][0]),
                         bytes_to_hex(f)));
          void'(expected[s].pop_front());
          void'(expected_name[s].pop_front());
          return;
        end
      end
      fail($sformatf("frame %0d with nothing expected", frames_seen));
      return;
    end
    void'(expected[hit].pop_front());
    void'(expected_name[hit].pop_front());
    if (frames_seen % 50 == 0) $display("tb_encap: %0d frames checked", frames_seen);
  endfunction

  function automatic int pending();
    int n = 0;
    for (int s = 0; s < 4; s++) n += expected[s].size();
    return n;
  endfunction

  // Put the firmware frames in host memory and ring them
  task automatic post_fw(case_t c, int index);
    longint entry = RING_BASE + (index % 8) * 16;
    longint address = c.payoff;
    for (int i = 0; i < c.payload.size(); i++) host[c.payoff+i] = c.payload[i];
    for (int i = 0; i < 8; i++) host[entry+i] = address[8*i+:8];
    host[entry+8] = c.payload.size() % 256;
    host[entry+9] = c.payload.size() / 256;
    for (int i = 10; i < 16; i++) host[entry+i] = 0;
  endtask

  task automatic wait_drain(int limit, string phase);
    int waited = 0;
    while (pending() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (pending() != 0) fail($sformatf("%s: %0d frames never left", phase, pending()));
  endtask

  initial begin
    string file;
    string line;
    string words[$];
    int fd;
    int fw_index = 0;
    int measured_frames;
    int measured_beats;
    real rate;

    fill_valid = 0;
    fill_slot = '0;
    fill_data = '0;
    fwtx_prod = 0;
    if (!$value$plusargs("cases=%s", file)) file = "dv/tests/cases/encap/encap_cases.hex";
    void'($value$plusargs("valid=%d", valid_percent));
    void'($value$plusargs("ready=%d", ready_percent));
    $display("tb_encap: %0d-bit build, cases from %s", DATA_W, file);

    repeat (8) @(posedge clk);
    rst <= 0;
    @(posedge clk);

    // Read the cases and fill their address vectors
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", file);
      $finish;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      split(line, words);
      if (words.size() == 0) continue;
      if (!(words.size() == 32 || (words.size() == 9 && words[1] == "3"))) begin
        $display("TEST FAILED: unparsed line with %0d words: %s", words.size(), words[0]);
        $finish;
      end
      load_case(words);
    end
    $fclose(fd);
    $display("tb_encap: %0d cases loaded", cases.size());

    // Random traffic from every source with backpressure
    foreach (cases[i]) begin
      if (cases[i].burst) continue;
      if (cases[i].src == SRC_FW) begin
        post_fw(cases[i], fw_index);
        fw_index++;
        expected[SRC_FW].push_back(cases[i].frame);
        expected_name[SRC_FW].push_back(cases[i].name);
      end else begin
        queue[cases[i].src].push_back(cases[i]);
        expected[cases[i].src].push_back(cases[i].frame);
        expected_name[cases[i].src].push_back(cases[i].name);
        pins_expected++;
      end
    end
    fwtx_prod = fw_index;
    wait_drain(400000, "random traffic");
    $display("tb_encap: random traffic done, %0d frames", frames_seen);
    if (fwtx_cons != fwtx_prod) fail($sformatf("firmware consumer %0d, producer %0d", fwtx_cons, fwtx_prod));

    // Back-to-back bursts with the MAC always ready
    burst_mode = 1;
    foreach (cases[i]) begin
      if (!cases[i].burst || cases[i].name.substr(0, 8) != "burst_ack") continue;
      queue[cases[i].src].push_back(cases[i]);
      expected[cases[i].src].push_back(cases[i].frame);
      expected_name[cases[i].src].push_back(cases[i].name);
      pins_expected++;
    end
    measured_frames = frames_seen;
    first_beat_cycle = -1;
    wait_drain(20000, "ACK burst");
    measured_frames = frames_seen - measured_frames;
    rate = real'(measured_frames) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("tb_encap: single-beat ACK burst, %0d frames at %0.3f frames a cycle", measured_frames,
             rate);
    if (DATA_W == 1024 && rate < 0.95) fail($sformatf("ACK burst rate %0.3f below one a cycle", rate));

    foreach (cases[i]) begin
      if (!cases[i].burst || cases[i].name.substr(0, 10) != "burst_write") continue;
      queue[cases[i].src].push_back(cases[i]);
      expected[cases[i].src].push_back(cases[i].frame);
      expected_name[cases[i].src].push_back(cases[i].name);
      pins_expected++;
    end
    measured_beats = beats_seen;
    first_beat_cycle = -1;
    wait_drain(40000, "4 KB burst");
    measured_beats = beats_seen - measured_beats;
    rate = real'(measured_beats) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("tb_encap: 4 KB Write burst, %0d beats at %0.3f beats a cycle", measured_beats, rate);
    if (rate < 0.97) fail($sformatf("4 KB burst rate %0.3f below the MAC rate", rate));

    // Pins and counters
    repeat (50) @(posedge clk);
    if (pins_seen != pins_expected) fail($sformatf("%0d pins returned, %0d expected", pins_seen, pins_expected));
    if (stat_count[4] != frames_seen) fail($sformatf("frame counter %0d, frames %0d", stat_count[4], frames_seen));
    if (stat_count[SRC_FW] != fw_index) fail($sformatf("firmware counter %0d, expected %0d", stat_count[SRC_FW], fw_index));
    $display("tb_encap: %0d frames, %0d pins, counters req %0d rsp %0d cnp %0d fw %0d", frames_seen,
             pins_seen, stat_count[SRC_REQ], stat_count[SRC_RSP], stat_count[SRC_CNP],
             stat_count[SRC_FW]);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, failure);
    $finish;
  end

endmodule
