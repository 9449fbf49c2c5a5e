// Host memory model, AXI4 slave

`timescale 1ns/1ps

module bsr_tb_axi_mem #(
  parameter integer DATA_W = 512,
  parameter integer ID_W   = 8,
  parameter integer ADDR_W = 64
) (
  input  wire                clk,
  input  wire                rst,

  input  wire [ID_W-1:0]     s_axi_awid,
  input  wire [ADDR_W-1:0]   s_axi_awaddr,
  input  wire [7:0]          s_axi_awlen,
  input  wire [2:0]          s_axi_awsize,
  input  wire [1:0]          s_axi_awburst,
  input  wire                s_axi_awvalid,
  output reg                 s_axi_awready = 1'b0,

  input  wire [DATA_W-1:0]   s_axi_wdata,
  input  wire [DATA_W/8-1:0] s_axi_wstrb,
  input  wire                s_axi_wlast,
  input  wire                s_axi_wvalid,
  output reg                 s_axi_wready = 1'b0,

  output reg  [ID_W-1:0]     s_axi_bid,
  output reg  [1:0]          s_axi_bresp,
  output reg                 s_axi_bvalid = 1'b0,
  input  wire                s_axi_bready,

  input  wire [ID_W-1:0]     s_axi_arid,
  input  wire [ADDR_W-1:0]   s_axi_araddr,
  input  wire [7:0]          s_axi_arlen,
  input  wire [2:0]          s_axi_arsize,
  input  wire [1:0]          s_axi_arburst,
  input  wire                s_axi_arvalid,
  output reg                 s_axi_arready = 1'b0,

  output reg  [ID_W-1:0]     s_axi_rid,
  output reg  [DATA_W-1:0]   s_axi_rdata,
  output reg  [1:0]          s_axi_rresp,
  output reg                 s_axi_rlast = 1'b0,
  output reg                 s_axi_rvalid = 1'b0,
  input  wire                s_axi_rready
);
  import bsr_tb_pkg::*;

  localparam integer KEEP_W = DATA_W / 8;
  localparam integer SIZE = $clog2(KEEP_W);

  localparam [1:0] RESP_OKAY   = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // Knobs
  int unsigned read_latency  = 480;
  int unsigned write_latency = 480;
  int unsigned aw_ready_pct  = 100;
  int unsigned w_ready_pct   = 100;
  int unsigned ar_ready_pct  = 100;
  int unsigned r_valid_pct   = 100;
  int unsigned b_valid_pct   = 100;
  bit          read_reorder    = 0;
  bit          read_interleave = 0;
  bit          write_reorder   = 1;
  byte unsigned fill_byte    = 8'h00;

  // Statistics
  longint unsigned cycle;
  longint unsigned bytes_read;
  longint unsigned bytes_written;
  int unsigned     reads_done;
  int unsigned     writes_done;
  int unsigned     reads_out_of_order;
  int unsigned     protocol_errors;
  int unsigned     error_responses;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned cycle;
    bit [1:0]        resp;
  } write_log_t;

  write_log_t write_log[$];

  // Bytes written, counted per address inside the ranges given to count_writes
  longint unsigned count_lo[$];
  longint unsigned count_hi[$];
  int unsigned     write_count[longint unsigned];

  // Sparse memory
  byte unsigned mem[longint unsigned];

  typedef struct {
    int unsigned     tag;
    bit [ID_W-1:0]   id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    bit [1:0]        resp;
  } read_t;

  typedef struct {
    int unsigned     tag;
    bit [ID_W-1:0]   id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    bit [1:0]        resp;
  } write_t;

  typedef struct {
    int unsigned     tag;
    bit [ID_W-1:0]   id;
    bit [1:0]        resp;
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
    bit              committed;
  } bresp_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } wbeat_t;

  typedef struct {
    bit        is_write;
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]  resp;
    int        remaining;
  } error_rule_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
  } hold_rule_t;

  read_t       reads[$];
  write_t      aw_q[$];
  wbeat_t      w_q[$];
  bresp_t      b_q[$];
  error_rule_t error_rules[$];
  error_rule_t beat_error_rules[$];
  hold_rule_t  hold_rules[$];
  int unsigned b_current_tag;
  int unsigned next_tag;
  int unsigned read_current_tag;
  bit          read_current_valid;
  int unsigned last_read_tag_started;

  // Write data waiting to land, kept per burst tag. A burst can fall due ahead of an older one
  // when the write latency changes between them, so its bytes are never looked up by position.
  longint unsigned pend_addr[int unsigned][$];
  byte unsigned    pend_data[int unsigned][$];

  // Backdoor access
  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : fill_byte;
  endfunction

  function automatic void write32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr + i] = value[8 * i +: 8];
  endfunction

  function automatic void write64(longint unsigned addr, bit [63:0] value);
    for (int i = 0; i < 8; i++) mem[addr + i] = value[8 * i +: 8];
  endfunction

  function automatic bit [31:0] read32(longint unsigned addr);
    bit [31:0] v;
    for (int i = 0; i < 4; i++) v[8 * i +: 8] = read_byte(addr + i);
    return v;
  endfunction

  function automatic bit [63:0] read64(longint unsigned addr);
    bit [63:0] v;
    for (int i = 0; i < 8; i++) v[8 * i +: 8] = read_byte(addr + i);
    return v;
  endfunction

  function automatic void write_block(longint unsigned addr, bytes_t data);
    foreach (data[i]) mem[addr + i] = data[i];
  endfunction

  function automatic bytes_t read_block(longint unsigned addr, int unsigned len);
    bytes_t data;
    for (int unsigned i = 0; i < len; i++) data.push_back(read_byte(addr + i));
    return data;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Knob setters
  function automatic void set_latency(int unsigned read_cycles, int unsigned write_cycles);
    read_latency = read_cycles;
    write_latency = write_cycles;
  endfunction

  function automatic void set_backpressure(int unsigned ready_pct, int unsigned valid_pct);
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    ar_ready_pct = ready_pct;
    r_valid_pct = valid_pct;
    b_valid_pct = valid_pct;
  endfunction

  // Error injection
  function automatic void add_error_range(bit is_write, longint unsigned lo, longint unsigned hi,
                                          bit [1:0] resp);
    error_rule_t r;
    r = '{is_write: is_write, lo: lo, hi: hi, resp: resp, remaining: -1};
    error_rules.push_back(r);
  endfunction

  function automatic void inject_errors(bit is_write, int count, bit [1:0] resp,
                                        longint unsigned lo = 0,
                                        longint unsigned hi = 64'hFFFF_FFFF_FFFF_FFFF);
    error_rule_t r;
    r = '{is_write: is_write, lo: lo, hi: hi, resp: resp, remaining: count};
    error_rules.push_back(r);
  endfunction

  function automatic void clear_errors();
    error_rules.delete();
    beat_error_rules.delete();
  endfunction

  // Read beats whose bytes overlap [lo, hi) answer resp, the other beats of the burst OKAY
  function automatic void add_read_beat_errors(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    error_rule_t r;
    r = '{is_write: 0, lo: lo, hi: hi, resp: resp, remaining: -1};
    beat_error_rules.push_back(r);
  endfunction

  function automatic bit [1:0] beat_resp(longint unsigned addr);
    foreach (beat_error_rules[i]) begin
      if (addr < beat_error_rules[i].hi && addr + KEEP_W > beat_error_rules[i].lo) begin
        error_responses++;
        return beat_error_rules[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // Writes that store a byte in [lo, hi) land and answer that many cycles late
  function automatic void hold_writes(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    hold_rule_t r;
    r = '{lo: lo, hi: hi, cycles: cycles};
    hold_rules.push_back(r);
  endfunction

  function automatic void clear_holds();
    hold_rules.delete();
  endfunction

  function automatic int unsigned hold_of(int unsigned tag);
    int unsigned most = 0;
    if (hold_rules.size() == 0 || !pend_addr.exists(tag)) return 0;
    foreach (pend_addr[tag][k]) begin
      foreach (hold_rules[i]) begin
        if (pend_addr[tag][k] >= hold_rules[i].lo && pend_addr[tag][k] < hold_rules[i].hi &&
            hold_rules[i].cycles > most)
          most = hold_rules[i].cycles;
      end
    end
    return most;
  endfunction

  function automatic bit [1:0] pick_resp(bit is_write, longint unsigned lo, longint unsigned hi);
    // Counted rules first, so a test can override a standing range
    foreach (error_rules[i]) begin
      if (error_rules[i].is_write == is_write && error_rules[i].remaining > 0 &&
          lo < error_rules[i].hi && hi > error_rules[i].lo) begin
        error_rules[i].remaining--;
        error_responses++;
        return error_rules[i].resp;
      end
    end
    foreach (error_rules[i]) begin
      if (error_rules[i].is_write == is_write && error_rules[i].remaining < 0 &&
          lo < error_rules[i].hi && hi > error_rules[i].lo) begin
        error_responses++;
        return error_rules[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  // Wait until a write that overlaps [lo, hi) has landed
  task automatic wait_write(input longint unsigned lo, input longint unsigned hi,
                            input int unsigned timeout_cycles, output bit hit);
    int unsigned seen;
    longint unsigned deadline;
    seen = write_log.size();
    deadline = cycle + timeout_cycles;
    hit = 0;
    while (!hit && (timeout_cycles == 0 || cycle < deadline)) begin
      @(posedge clk);
      #0;
      while (!hit && seen < write_log.size()) begin
        if (write_log[seen].addr < hi && write_log[seen].addr + write_log[seen].len > lo) hit = 1;
        seen++;
      end
    end
  endtask

  task automatic measure_read_bw(input int unsigned cycles, output real bytes_per_cycle);
    longint unsigned start;
    start = bytes_read;
    repeat (cycles) @(posedge clk);
    bytes_per_cycle = real'(bytes_read - start) / real'(cycles);
  endtask

  function automatic bit chance(int unsigned pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

  // Protocol checks on an address phase
  function automatic void check_request(string kind, longint unsigned addr, int unsigned len,
                                        bit [2:0] size, bit [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    if (size != SIZE) begin
      protocol_errors++;
      $error("%m: %s size %0d, bus needs %0d", kind, size, SIZE);
    end
    if (burst != 2'b01) begin
      protocol_errors++;
      $error("%m: %s burst type %0d is not INCR", kind, burst);
    end
    first = addr & ~longint'(KEEP_W - 1);
    last = first + (len + 1) * KEEP_W - 1;
    if ((first >> 12) != (last >> 12)) begin
      protocol_errors++;
      $error("%m: %s at %h, %0d beats, crosses a 4 KB boundary", kind, addr, len + 1);
    end
  endfunction

  function automatic longint unsigned beat_addr(longint unsigned addr, int unsigned beat);
    return (addr & ~longint'(KEEP_W - 1)) + beat * KEEP_W;
  endfunction

  // Write data into the pending list; it lands when the response falls due
  function automatic void take_write_beat(wbeat_t b);
    longint unsigned base;
    base = beat_addr(aw_q[0].addr, aw_q[0].beat);
    for (int i = 0; i < KEEP_W; i++) begin
      if (b.strb[i]) begin
        pend_addr[aw_q[0].tag].push_back(base + longint'(i));
        pend_data[aw_q[0].tag].push_back(b.data[8 * i +: 8]);
      end
    end
  endfunction

  function automatic void count_writes(longint unsigned lo, longint unsigned hi);
    count_lo.push_back(lo);
    count_hi.push_back(hi);
  endfunction

  function automatic void count_byte(longint unsigned addr);
    foreach (count_lo[k]) begin
      if (addr >= count_lo[k] && addr < count_hi[k]) begin
        write_count[addr]++;
        return;
      end
    end
  endfunction

  function automatic void commit_write(int index);
    int unsigned count;
    write_log_t entry;
    bresp_t b;
    b = b_q[index];
    count = 0;
    if (pend_addr.exists(b.tag)) begin
      foreach (pend_addr[b.tag][k]) begin
        if (b.resp == RESP_OKAY) begin
          mem[pend_addr[b.tag][k]] = pend_data[b.tag][k];
          if (count_lo.size() != 0) count_byte(pend_addr[b.tag][k]);
        end
        count++;
      end
      pend_addr.delete(b.tag);
      pend_data.delete(b.tag);
    end
    bytes_written += count;
    writes_done++;
    entry = '{addr: b.addr, len: b.len, cycle: cycle, resp: b.resp};
    write_log.push_back(entry);
    b_q[index].committed = 1;
  endfunction

  function automatic logic [DATA_W-1:0] read_beat_data(longint unsigned addr);
    logic [DATA_W-1:0] d;
    for (int i = 0; i < KEEP_W; i++) d[8 * i +: 8] = read_byte(addr + i);
    return d;
  endfunction

  // Pick the read that sends the next beat, or -1. Only the oldest read of
  // each ID may answer, because AXI keeps the data of one ID in order.
  function automatic int pick_read();
    int due[$];
    bit [(1 << ID_W)-1:0] id_seen;
    if (read_current_valid) begin
      foreach (reads[i]) if (reads[i].tag == read_current_tag) return i;
    end
    if (!read_reorder) return (reads.size() != 0 && reads[0].due <= cycle) ? 0 : -1;
    id_seen = '0;
    foreach (reads[i]) begin
      if (!id_seen[reads[i].id] && reads[i].due <= cycle) due.push_back(i);
      id_seen[reads[i].id] = 1'b1;
    end
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size() - 1)];
  endfunction

  // Pick the write response to send, or -1. Responses of different IDs may
  // pass each other, never two of one ID.
  function automatic int pick_b();
    int due[$];
    bit [(1 << ID_W)-1:0] id_seen;
    if (!write_reorder) return (b_q.size() != 0 && b_q[0].committed) ? 0 : -1;
    id_seen = '0;
    foreach (b_q[i]) begin
      if (!id_seen[b_q[i].id] && b_q[i].committed) due.push_back(i);
      id_seen[b_q[i].id] = 1'b1;
    end
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size() - 1)];
  endfunction

  // Channel state machine
  always @(posedge clk) begin
    if (rst) begin
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_rlast <= 1'b0;
      reads.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      pend_addr.delete();
      pend_data.delete();
      read_current_valid = 0;
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;

      // Address and data handshakes
      if (s_axi_arvalid && s_axi_arready) begin
        read_t r;
        r.tag = next_tag++;
        r.id = s_axi_arid;
        r.addr = s_axi_araddr;
        r.len = s_axi_arlen;
        r.beat = 0;
        r.due = cycle + read_latency;
        r.resp = pick_resp(0, r.addr, beat_addr(r.addr, r.len + 1));
        check_request("AR", r.addr, r.len, s_axi_arsize, s_axi_arburst);
        reads.push_back(r);
      end

      if (s_axi_awvalid && s_axi_awready) begin
        write_t w;
        w.tag = next_tag++;
        w.id = s_axi_awid;
        w.addr = s_axi_awaddr;
        w.len = s_axi_awlen;
        w.beat = 0;
        w.resp = pick_resp(1, w.addr, beat_addr(w.addr, w.len + 1));
        check_request("AW", w.addr, w.len, s_axi_awsize, s_axi_awburst);
        aw_q.push_back(w);
      end

      if (s_axi_wvalid && s_axi_wready) begin
        wbeat_t b;
        b.data = s_axi_wdata;
        b.strb = s_axi_wstrb;
        b.last = s_axi_wlast;
        w_q.push_back(b);
      end

      // Match write beats to bursts in AW order
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        wbeat_t b;
        bit done;
        b = w_q.pop_front();
        take_write_beat(b);
        done = (aw_q[0].beat == aw_q[0].len);
        if (b.last != done) begin
          protocol_errors++;
          $error("%m: WLAST=%0d on beat %0d of a %0d-beat burst", b.last, aw_q[0].beat + 1,
                 aw_q[0].len + 1);
        end
        aw_q[0].beat++;
        if (done || b.last) begin
          bresp_t r;
          r.tag = aw_q[0].tag;
          r.id = aw_q[0].id;
          r.resp = aw_q[0].resp;
          r.addr = aw_q[0].addr;
          r.len = (aw_q[0].len + 1) * KEEP_W - (aw_q[0].addr % KEEP_W);
          r.due = cycle + write_latency + hold_of(r.tag);
          // keep the writes of one ID landing in their order
          foreach (b_q[j]) if (b_q[j].id == r.id && b_q[j].due > r.due) r.due = b_q[j].due;
          r.committed = 0;
          b_q.push_back(r);
          void'(aw_q.pop_front());
        end
      end

      // Land writes that are due
      foreach (b_q[i]) begin
        if (!b_q[i].committed && b_q[i].due <= cycle) commit_write(i);
      end

      // Write response
      if (s_axi_bvalid && s_axi_bready) begin
        foreach (b_q[j]) begin
          if (b_q[j].tag == b_current_tag) begin
            b_q.delete(j);
            break;
          end
        end
        s_axi_bvalid <= 1'b0;
      end
      if (!(s_axi_bvalid && !s_axi_bready)) begin
        int i;
        i = chance(b_valid_pct) ? pick_b() : -1;
        if (i >= 0) begin
          b_current_tag = b_q[i].tag;
          s_axi_bvalid <= 1'b1;
          s_axi_bid <= b_q[i].id;
          s_axi_bresp <= b_q[i].resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        int i;
        i = -1;
        foreach (reads[j]) if (reads[j].tag == read_current_tag) i = j;
        bytes_read += KEEP_W;
        reads[i].beat++;
        if (reads[i].beat > reads[i].len) begin
          reads.delete(i);
          reads_done++;
          read_current_valid = 0;
        end else begin
          read_current_valid = !read_interleave;
        end
      end
      if (!(s_axi_rvalid && !s_axi_rready)) begin
        int i;
        i = chance(r_valid_pct) ? pick_read() : -1;
        if (i >= 0) begin
          if (i != 0 && reads[i].beat == 0) reads_out_of_order++;
          read_current_tag = reads[i].tag;
          read_current_valid = 1;
          s_axi_rvalid <= 1'b1;
          s_axi_rid <= reads[i].id;
          s_axi_rdata <= read_beat_data(beat_addr(reads[i].addr, reads[i].beat));
          s_axi_rresp <= reads[i].resp != RESP_OKAY ? reads[i].resp :
                         beat_resp(beat_addr(reads[i].addr, reads[i].beat));
          s_axi_rlast <= (reads[i].beat == reads[i].len);
        end else begin
          s_axi_rvalid <= 1'b0;
          s_axi_rlast <= 1'b0;
        end
      end

      // Ready backpressure
      s_axi_awready <= chance(aw_ready_pct);
      s_axi_wready <= chance(w_ready_pct);
      s_axi_arready <= chance(ar_ready_pct);
    end
  end

endmodule
