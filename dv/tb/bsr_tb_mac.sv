// Ethernet MAC model for one engine

`timescale 1ns/1ps

module bsr_tb_mac #(
  parameter integer DATA_W  = 512,
  parameter string  NAME    = "a",
  parameter integer CLK_MHZ = 480
) (
  input  wire                clk,
  input  wire                rst,

  // To the engine receive port
  output reg  [DATA_W-1:0]   m_axis_rx_tdata = '0,
  output reg  [DATA_W/8-1:0] m_axis_rx_tkeep = '0,
  output reg                 m_axis_rx_tlast = 1'b0,
  output reg                 m_axis_rx_tuser = 1'b0,
  output wire                m_axis_rx_tvalid,
  input  wire                m_axis_rx_tready,

  // From the engine transmit port
  input  wire [DATA_W-1:0]   s_axis_tx_tdata,
  input  wire [DATA_W/8-1:0] s_axis_tx_tkeep,
  input  wire                s_axis_tx_tlast,
  input  wire                s_axis_tx_tvalid,
  output reg                 s_axis_tx_tready = 1'b0
);
  import bsr_tb_pkg::*;

  localparam integer KEEP_W = DATA_W / 8;

  // Wire overhead per frame: FCS, preamble and inter-frame gap
  localparam integer WIRE_OVERHEAD = 4 + 8 + 12;

  // Knobs
  int unsigned rate_gbps      = 200;
  bit          back_to_back   = 0;
  int unsigned rx_gap_pct     = 0;
  int unsigned tx_ready_mode  = 0;
  int unsigned tx_ready_pct   = 100;
  int unsigned tx_ready_on    = 1;
  int unsigned tx_ready_off   = 0;
  bit          rx_at_reset_exit = 0;
  bit          tx_ready_at_reset_exit = 0;
  bit          bad_fcs_at[int unsigned];

  // Statistics
  longint unsigned cycle;
  int unsigned     rx_frames;
  longint unsigned rx_bytes;
  int unsigned     tx_frames;
  longint unsigned tx_bytes;
  int unsigned     rx_ready_errors;
  longint unsigned rx_first_cycle;
  longint unsigned rx_last_cycle;

  bsr_tb_chan rx_chan;
  bsr_tb_chan tx_chan;

  initial begin
    rx_chan = get_chan({NAME, ".rx"});
    tx_chan = get_chan({NAME, ".tx"});
  end

  function automatic longint unsigned now_ns();
    return cycle * 1000 / CLK_MHZ;
  endfunction

  // Queue a frame for the engine receive port
  function automatic void send_frame(bytes_t data, bit bad_fcs = 0);
    bsr_tb_frame f;
    f = new();
    f.data = data;
    f.bad_fcs = bad_fcs;
    f.stamp_ns = now_ns();
    rx_chan.put(f);
  endfunction

  // Take the next frame sent by the engine
  task automatic get_tx_frame(output bsr_tb_frame f, input int unsigned timeout_cycles = 0);
    longint unsigned deadline;
    deadline = cycle + timeout_cycles;
    f = tx_chan.try_get();
    while (f == null && (timeout_cycles == 0 || cycle < deadline)) begin
      @(posedge clk);
      f = tx_chan.try_get();
    end
  endtask

  task automatic wait_rx_idle();
    while (rx_chan.q.size() != 0 || rx_frame != null) @(posedge clk);
  endtask

  function automatic void mark_bad_fcs(int unsigned index);
    bad_fcs_at[index] = 1;
  endfunction

  function automatic void set_tx_ready_random(int unsigned pct);
    tx_ready_mode = 1;
    tx_ready_pct = pct;
  endfunction

  function automatic void set_tx_ready_pattern(int unsigned on_cycles, int unsigned off_cycles);
    tx_ready_mode = 2;
    tx_ready_on = on_cycles;
    tx_ready_off = off_cycles;
  endfunction

  // Receive side pacing
  // Credit is kept in units of 1/(8*CLK_MHZ) byte so the 200G and 400G rates
  // (52.08 and 104.17 bytes per cycle at 480 MHz) stay exact integers.
  longint credit;
  bsr_tb_frame rx_frame;
  int unsigned rx_offset;
  int unsigned rx_index;
  reg          rx_valid_q = 1'b0;
  reg          rst_q = 1'b0;

  // Valid is masked during reset, so a beat loaded then is on the port in the
  // first cycle after it
  assign m_axis_rx_tvalid = rx_valid_q && !rst;

  // Take the next queued frame and charge its wire time
  function automatic void start_frame();
    int unsigned wire_bytes;
    rx_frame = rx_chan.try_get();
    rx_frame.index = rx_index;
    if (bad_fcs_at.exists(rx_index)) rx_frame.bad_fcs = 1;
    rx_index++;
    rx_offset = 0;
    wire_bytes = rx_frame.data.size() < ETH_MIN_FRAME ? ETH_MIN_FRAME : rx_frame.data.size();
    credit -= longint'(wire_bytes + WIRE_OVERHEAD) * 8 * CLK_MHZ;
    if (rx_frames == 0) rx_first_cycle = cycle;
    rx_last_cycle = cycle;
  endfunction

  // Load the next beat of the current frame into the output registers
  function automatic void drive_beat();
    int unsigned remaining;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    remaining = rx_frame.data.size() - rx_offset;
    data = '0;
    keep = '0;
    for (int i = 0; i < KEEP_W && i < remaining; i++) begin
      data[8 * i +: 8] = rx_frame.data[rx_offset + i];
      keep[i] = 1'b1;
    end
    rx_valid_q <= 1'b1;
    m_axis_rx_tdata <= data;
    m_axis_rx_tkeep <= keep;
    m_axis_rx_tlast <= remaining <= KEEP_W;
    m_axis_rx_tuser <= remaining <= KEEP_W && rx_frame.bad_fcs;
    rx_offset += KEEP_W;
    if (remaining <= KEEP_W) begin
      rx_frames++;
      rx_bytes += rx_frame.data.size();
      rx_frame = null;
    end
  endfunction

  function automatic void idle_beat();
    rx_valid_q <= 1'b0;
    m_axis_rx_tlast <= 1'b0;
    m_axis_rx_tuser <= 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst;
    if (rst) begin
      // Drop what arrived before the reset; frames queued during it are kept
      if (!rst_q) begin
        rx_chan.q.delete();
        rx_frame = null;
        idle_beat();
      end
      credit = 0;
      if (rx_at_reset_exit && !rx_valid_q && rx_frame == null && rx_chan.q.size() != 0) begin
        start_frame();
        drive_beat();
      end else if (!rx_at_reset_exit) begin
        rx_frame = null;
        idle_beat();
      end
    end else begin
      credit += longint'(rate_gbps) * 1000;
      if (rx_frame == null && rx_chan.q.size() == 0 && credit > 0) credit = 0;

      if (m_axis_rx_tvalid && !m_axis_rx_tready) begin
        rx_ready_errors++;
        $error("%m: receive TREADY low out of reset");
      end else begin
        // Start the next frame when the line has room
        if (rx_frame == null && rx_chan.q.size() != 0 && (back_to_back || credit >= 0)) start_frame();

        // Drive one beat
        if (rx_frame != null && (rx_gap_pct == 0 || $urandom_range(99) >= rx_gap_pct)) drive_beat();
        else idle_beat();
      end
    end
  end

  // Transmit side collection
  byte unsigned tx_bytes_q[$];
  int unsigned  tx_pattern_count;

  always @(posedge clk) begin
    if (rst) begin
      // Raise ready during reset when asked, so that it is high in the first
      // cycle after reset
      s_axis_tx_tready <= tx_ready_at_reset_exit;
      tx_bytes_q.delete();
      tx_pattern_count = 0;
    end else begin
      if (s_axis_tx_tvalid && s_axis_tx_tready) begin
        for (int i = 0; i < KEEP_W; i++) begin
          if (s_axis_tx_tkeep[i]) tx_bytes_q.push_back(s_axis_tx_tdata[8 * i +: 8]);
        end
        if (s_axis_tx_tlast) begin
          bsr_tb_frame f;
          f = new();
          f.data = tx_bytes_q;
          f.stamp_ns = now_ns();
          f.index = tx_frames;
          tx_chan.put(f);
          tx_frames++;
          tx_bytes += tx_bytes_q.size();
          tx_bytes_q.delete();
        end
      end

      // Ready pattern
      case (tx_ready_mode)
        1: s_axis_tx_tready <= $urandom_range(99) < tx_ready_pct;
        2: begin
          s_axis_tx_tready <= tx_pattern_count < tx_ready_on;
          tx_pattern_count = (tx_pattern_count + 1) % (tx_ready_on + tx_ready_off);
        end
        default: s_axis_tx_tready <= 1'b1;
      endcase
    end
  end

endmodule
