// Host memory model for the context cache testbench

`include "bsr_defs.vh"

module qpc_host_model (
    input logic clk,
    input logic rst,
    input logic [63:0] base,

    input logic rd_req_valid,
    output logic rd_req_ready,
    input logic [63:0] rd_req_addr,
    input logic [12:0] rd_req_len,
    input logic [7:0] rd_req_tag,
    output logic rd_valid,
    output logic [`BSR_DATA_W-1:0] rd_data,
    output logic [7:0] rd_tag,
    output logic rd_last,
    output logic rd_err,

    input logic wr_req_valid,
    output logic wr_req_ready,
    input logic [63:0] wr_req_addr,
    input logic [12:0] wr_req_len,
    input logic [`BSR_DATA_W-1:0] wr_req_data,
    input logic [7:0] wr_req_tag,
    output logic [15:0] next_seq,
    output logic [15:0] done_seq,
    output logic err_valid,
    output logic [15:0] err_seq,
    output logic [7:0] err_tag,
    input logic err_ready
);

  localparam int DATA_W = `BSR_DATA_W;
  localparam int BEATS = `BSR_CTX_W / DATA_W;
  localparam int BEAT_BYTES = DATA_W / 8;

  typedef struct {
    longint due;
    int qpn;
    int tag;
    int beat;
    bit err;
    logic [`BSR_CTX_W-1:0] image;
  } read_t;

  typedef struct {
    longint due;
    int seq;
    int qpn;
    int offset;
    int len;
    int tag;
    bit err;
    logic [DATA_W-1:0] data;
  } write_t;

  // settings from the test
  int read_latency = 40;
  int write_latency = 30;
  int ready_percent = 80;
  logic [`BSR_QPS_W-1:0] default_state = `BSR_QPS_RTS;
  bit read_error[int];
  bit write_error[int];
  logic [`BSR_CTX_W-1:0] ctx[int];

  longint now;
  read_t reads[$];
  write_t writes[$];
  bit done_map[int];
  int issued;
  int completed_low;
  write_t error_queue[$];

  function automatic logic [`BSR_CTX_W-1:0] image_of(int qpn);
    logic [`BSR_CTX_W-1:0] image;
    if (!ctx.exists(qpn)) begin
      image = '0;
      image[15:0] = qpn[15:0];
      image[`BSR_CB_STATE] = default_state;
      ctx[qpn] = image;
    end
    return ctx[qpn];
  endfunction

  function automatic void set_state(int qpn, logic [`BSR_QPS_W-1:0] state);
    logic [`BSR_CTX_W-1:0] image;
    image = image_of(qpn);
    image[`BSR_CB_STATE] = state;
    ctx[qpn] = image;
  endfunction

  function automatic int qpn_of(logic [63:0] addr);
    logic [63:0] offset;
    offset = addr - base;
    return int'(offset >> 8);
  endfunction

  assign next_seq = issued[15:0];
  assign done_seq = completed_low[15:0];

  // read channel
  always_ff @(posedge clk) begin
    if (rst) begin
      reads.delete();
      rd_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      now <= 0;
    end else begin
      now <= now + 1;
      rd_req_ready <= ($urandom_range(99) < ready_percent);
      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        r.due = now + read_latency + $urandom_range(read_latency / 4);
        r.qpn = qpn_of(rd_req_addr);
        r.tag = rd_req_tag;
        r.beat = 0;
        r.err = read_error.exists(r.qpn);
        r.image = image_of(r.qpn);
        if (rd_req_len != 13'd256 || rd_req_addr[7:0] != 8'h00) begin
          $error("host: bad context read addr %h len %0d", rd_req_addr, rd_req_len);
        end
        reads.push_back(r);
      end

      rd_valid <= 1'b0;
      begin
        int ready_idx[$];
        ready_idx.delete();
        foreach (reads[i]) if (reads[i].due <= now) ready_idx.push_back(i);
        if (ready_idx.size() > 0) begin
          int k;
          k = ready_idx[$urandom_range(ready_idx.size() - 1)];
          rd_valid <= 1'b1;
          rd_data <= reads[k].image[reads[k].beat*DATA_W+:DATA_W];
          rd_tag <= reads[k].tag[7:0];
          rd_err <= reads[k].err;
          rd_last <= reads[k].beat == BEATS - 1;
          if (reads[k].beat == BEATS - 1) begin
            if (reads[k].err) read_error.delete(reads[k].qpn);
            reads.delete(k);
          end else begin
            reads[k].beat++;
          end
        end
      end
    end
  end

  // write channel, numbered in acceptance order
  always_ff @(posedge clk) begin
    if (rst) begin
      writes.delete();
      error_queue.delete();
      done_map.delete();
      issued <= 0;
      completed_low <= 0;
      wr_req_ready <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      wr_req_ready <= ($urandom_range(99) < ready_percent);
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        w.due = now + write_latency + $urandom_range(write_latency / 2);
        w.seq = issued;
        w.qpn = qpn_of(wr_req_addr);
        w.offset = int'(wr_req_addr - base) - 256 * w.qpn;
        w.len = wr_req_len;
        w.tag = wr_req_tag;
        w.err = write_error.exists(w.qpn);
        w.data = wr_req_data;
        writes.push_back(w);
        issued <= issued + 1;
      end

      // land writes whose time has come
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].due <= now) begin
          if (writes[i].err) begin
            error_queue.push_back(writes[i]);
          end else begin
            logic [`BSR_CTX_W-1:0] image;
            image = image_of(writes[i].qpn);
            for (int b = 0; b < writes[i].len; b++) begin
              int byte_at;
              byte_at = writes[i].offset + b;
              image[8*byte_at+:8] = writes[i].data[8*(byte_at%BEAT_BYTES)+:8];
            end
            ctx[writes[i].qpn] = image;
            done_map[writes[i].seq] = 1'b1;
          end
          writes.delete(i);
          break;
        end
      end

      // report errors one at a time
      if (err_valid && err_ready) begin
        done_map[err_seq] = 1'b1;
        err_valid <= 1'b0;
      end else if (!err_valid && error_queue.size() > 0) begin
        write_t w;
        w = error_queue.pop_front();
        err_valid <= 1'b1;
        err_seq <= w.seq[15:0];
        err_tag <= w.tag[7:0];
      end

      if (done_map.exists(completed_low)) begin
        done_map.delete(completed_low);
        completed_low <= completed_low + 1;
      end
    end
  end

endmodule
