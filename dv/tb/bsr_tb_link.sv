// Link between two MAC models

`timescale 1ns/1ps

// One direction with its fault program
module bsr_tb_link_path #(
  parameter string  SRC     = "a",
  parameter string  DST     = "b",
  parameter string  LABEL   = "a>b",
  parameter integer SEED    = 1,
  parameter integer CLK_MHZ = 480
) (
  input wire clk,
  input wire rst
);
  import bsr_tb_pkg::*;

  // Fault program, probabilities in parts per million
  int unsigned rng_state = SEED;
  int unsigned drop_ppm;
  int unsigned dup_ppm;
  int unsigned corrupt_ppm;
  int unsigned delay_ppm;
  int unsigned delay_min = 1;
  int unsigned delay_max = 100;
  int unsigned wire_delay;
  bit          reorder;
  bit          hold;
  bit          drop_at[int unsigned];
  bit          dup_at[int unsigned];
  bit          corrupt_at[int unsigned];
  int unsigned delay_at[int unsigned];

  // Statistics and the fate of every frame, by index
  int unsigned frames_in;
  int unsigned dropped;
  int unsigned duplicated;
  int unsigned corrupted;
  int unsigned delayed;
  int unsigned delivered;
  int unsigned injected;
  int unsigned flushed;
  string       fate_log[$];

  // CE marking by destination QPN, on its own number sequence
  int unsigned     ce_rng_state = SEED * 31 + 17;
  int unsigned     ce_ppm[int unsigned];
  int unsigned     ce_marked[int unsigned];

  // Frames and payload bytes by destination QPN, and frames by kind
  longint unsigned qp_frames[int unsigned];
  longint unsigned qp_payload[int unsigned];
  int unsigned     kind_sent[string];
  int unsigned     kind_arrived[string];
  longint unsigned cnp_cycles[$];
  int unsigned     cnp_qpns[$];

  bsr_tb_chan      src_chan;
  bsr_tb_chan      dst_chan;
  bsr_tb_frame     held[$];
  bsr_tb_frame     flight[$];
  longint unsigned flight_due[$];
  longint unsigned last_due;
  longint unsigned cycle;

  initial begin
    src_chan = get_chan({SRC, ".tx"});
    dst_chan = get_chan({DST, ".rx"});
  end

  function automatic void reseed(int unsigned seed);
    rng_state = seed;
  endfunction

  function automatic void set_rates(int unsigned drop, int unsigned dup, int unsigned corrupt,
                                    int unsigned delay);
    drop_ppm = drop;
    dup_ppm = dup;
    corrupt_ppm = corrupt;
    delay_ppm = delay;
  endfunction

  function automatic void drop_frame(int unsigned index);
    drop_at[index] = 1;
  endfunction

  function automatic void dup_frame(int unsigned index);
    dup_at[index] = 1;
  endfunction

  function automatic void corrupt_frame(int unsigned index);
    corrupt_at[index] = 1;
  endfunction

  function automatic void delay_frame(int unsigned index, int unsigned cycles);
    delay_at[index] = cycles;
  endfunction

  function automatic void clear_faults();
    set_rates(0, 0, 0, 0);
    drop_at.delete();
    dup_at.delete();
    corrupt_at.delete();
    delay_at.delete();
  endfunction

  function automatic void mark_ce(int unsigned dqpn, int unsigned ppm);
    ce_ppm[dqpn] = ppm;
  endfunction

  function automatic void stop_ce();
    ce_ppm.delete();
  endfunction

  // Kind of a frame for the counter checks
  function automatic string frame_kind(bytes_t d, output int unsigned dqpn, output int unsigned payload);
    roce_layout_t l;
    byte unsigned op;
    bit [7:0] syndrome;
    dqpn = 0;
    payload = 0;
    l = roce_layout(d);
    if (!l.ok) return "other";
    op = d[l.bth_offset];
    dqpn = {d[l.bth_offset + 5], d[l.bth_offset + 6], d[l.bth_offset + 7]};
    payload = l.icrc_offset - l.payload_offset - d[l.bth_offset + 1][5:4];
    if (op == 8'h81) return "cnp";
    if (op <= 8'h0C || op == 8'h13 || op == 8'h14) return "req";
    if (op != OP_ACKNOWLEDGE) return "rsp";
    syndrome = d[l.bth_offset + 12];
    if (syndrome[7:5] == 3'b000) return "ack";
    if (syndrome[7:5] == 3'b001) return "rnr";
    if (syndrome[7:5] == 3'b011 && syndrome[4:0] == 0) return "nak_seq";
    return "nak_err";
  endfunction

  // Set CE in an ECT frame and redo the IPv4 checksum. The ICRC masks the ECN bits.
  function automatic bsr_tb_frame set_ce(bsr_tb_frame f);
    roce_layout_t l;
    bsr_tb_frame m;
    int o;
    l = roce_layout(f.data);
    o = l.l3_offset;
    if (!l.is_ipv6 && f.data[o + 1][1:0] != 2'b00) begin
      int unsigned sum = 0;
      m = f.copy();
      m.data[o + 1][1:0] = 2'b11;
      m.data[o + 10] = 0;
      m.data[o + 11] = 0;
      for (int i = 0; i < 20; i += 2) sum += {m.data[o + i], m.data[o + i + 1]};
      while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
      {m.data[o + 10], m.data[o + 11]} = ~sum[15:0];
      return m;
    end
    if (l.is_ipv6 && f.data[o + 1][5:4] != 2'b00) begin
      m = f.copy();
      m.data[o + 1][5:4] = 2'b11;
      return m;
    end
    return f;
  endfunction

  // Scripted peer: hold frames, take them, inject others
  task automatic take(output bsr_tb_frame f, input int unsigned timeout_cycles = 0);
    longint unsigned deadline;
    deadline = cycle + timeout_cycles;
    while (held.size() == 0 && (timeout_cycles == 0 || cycle < deadline)) @(posedge clk);
    f = held.size() != 0 ? held.pop_front() : null;
  endtask

  function automatic void inject(bytes_t data, bit bad_fcs = 0);
    bsr_tb_frame f;
    f = new();
    f.data = data;
    f.bad_fcs = bad_fcs;
    f.stamp_ns = cycle * 1000 / CLK_MHZ;
    f.index = injected++;
    pcap_record(f, LABEL, "inject");
    dst_chan.put(f);
  endfunction

  function automatic void release_held();
    hold = 0;
    while (held.size() != 0) begin
      flight.push_back(held.pop_front());
      flight_due.push_back(cycle);
    end
  endfunction

  // Apply the program to one frame
  function automatic void route(bsr_tb_frame f);
    bit drop;
    bit dup;
    bit corrupt;
    int unsigned delay;
    int unsigned bit_index;
    longint unsigned due;
    string fate;
    string kind;
    int unsigned dqpn;
    int unsigned payload_bytes;

    // Draw every number for every frame so the sequence does not depend on the rates
    drop = rng_chance(rng_state, drop_ppm) || drop_at.exists(f.index);
    dup = rng_chance(rng_state, dup_ppm) || dup_at.exists(f.index);
    corrupt = rng_chance(rng_state, corrupt_ppm) || corrupt_at.exists(f.index);
    delay = rng_chance(rng_state, delay_ppm) ?
            delay_min + rng_next(rng_state) % (delay_max - delay_min + 1) : 0;
    bit_index = rng_next(rng_state) % 32;
    if (delay_at.exists(f.index)) delay = delay_at[f.index];

    // Account, then mark
    kind = frame_kind(f.data, dqpn, payload_bytes);
    kind_sent[kind] += 1;
    qp_frames[dqpn] += 1;
    qp_payload[dqpn] += payload_bytes;
    if (ce_ppm.exists(dqpn) && kind != "other" && rng_chance(ce_rng_state, ce_ppm[dqpn])) begin
      bsr_tb_frame marked;
      marked = set_ce(f);
      if (marked != f) begin
        f = marked;
        ce_marked[dqpn] += 1;
      end
    end

    if (hold) begin
      pcap_record(f, LABEL, "held");
      fate_log.push_back("held");
      held.push_back(f);
      return;
    end
    if (drop) begin
      pcap_record(f, LABEL, "drop");
      fate_log.push_back("drop");
      dropped++;
      return;
    end

    fate = "pass";
    if (corrupt) begin
      f = f.copy();
      if (corrupt_icrc(f.data, bit_index)) begin
        corrupted++;
        fate = "corrupt";
      end
    end
    if (delay != 0) begin
      delayed++;
      fate = {fate, $sformatf("+delay%0d", delay)};
    end
    if (dup) begin
      duplicated++;
      fate = {fate, "+dup"};
    end
    pcap_record(f, LABEL, fate);
    fate_log.push_back(fate);
    kind_arrived[fate.substr(0, 6) == "corrupt" ? "corrupt" : kind] += dup ? 2 : 1;
    if (kind == "cnp" && fate.substr(0, 6) != "corrupt") begin
      cnp_cycles.push_back(cycle);
      cnp_qpns.push_back(dqpn);
    end

    due = cycle + wire_delay + delay;
    if (!reorder && due < last_due) due = last_due;
    last_due = due;
    flight.push_back(f);
    flight_due.push_back(due);
    if (dup) begin
      flight.push_back(f.copy());
      flight_due.push_back(due);
    end
  endfunction

  // Lose every frame on the wire and every held frame, as a link reset would
  function automatic void flush();
    int unsigned lost;
    lost = flight.size() + held.size() + src_chan.q.size();
    flight.delete();
    flight_due.delete();
    held.delete();
    src_chan.q.delete();
    last_due = 0;
    flushed += lost;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      flush();
    end else begin
      bsr_tb_frame f;

      // Take frames from the sender
      f = src_chan.try_get();
      while (f != null) begin
        f.index = frames_in++;
        route(f);
        f = src_chan.try_get();
      end

      // Deliver what is due; in order unless reordering is allowed
      for (int i = 0; i < flight.size(); i++) begin
        if (flight_due[i] <= cycle) begin
          dst_chan.put(flight[i]);
          delivered++;
          flight.delete(i);
          flight_due.delete(i);
          i--;
        end else if (!reorder) begin
          break;
        end
      end
    end
  end

endmodule

// Both directions
module bsr_tb_link #(
  parameter string  A       = "a",
  parameter string  B       = "b",
  parameter integer SEED    = 1,
  parameter integer CLK_MHZ = 480
) (
  input wire clk,
  input wire rst
);
  bsr_tb_link_path #(.SRC(A), .DST(B), .LABEL({A, ">", B}), .SEED(SEED), .CLK_MHZ(CLK_MHZ))
    a2b (.clk(clk), .rst(rst));
  bsr_tb_link_path #(.SRC(B), .DST(A), .LABEL({B, ">", A}), .SEED(SEED * 7 + 3),
                     .CLK_MHZ(CLK_MHZ))
    b2a (.clk(clk), .rst(rst));
endmodule
