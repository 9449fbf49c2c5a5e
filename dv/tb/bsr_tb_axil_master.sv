// Register bus master

`timescale 1ns/1ps

module bsr_tb_axil_master #(
  parameter integer ADDR_W = 16
) (
  input  wire              clk,
  input  wire              rst,
  output reg  [ADDR_W-1:0] m_axil_awaddr = '0,
  output reg  [2:0]        m_axil_awprot = 3'b000,
  output wire              m_axil_awvalid,
  input  wire              m_axil_awready,
  output reg  [31:0]       m_axil_wdata = '0,
  output reg  [3:0]        m_axil_wstrb = 4'h0,
  output wire              m_axil_wvalid,
  input  wire              m_axil_wready,
  input  wire [1:0]        m_axil_bresp,
  input  wire              m_axil_bvalid,
  output wire              m_axil_bready,
  output reg  [ADDR_W-1:0] m_axil_araddr = '0,
  output reg  [2:0]        m_axil_arprot = 3'b000,
  output wire              m_axil_arvalid,
  input  wire              m_axil_arready,
  input  wire [31:0]       m_axil_rdata,
  input  wire [1:0]        m_axil_rresp,
  input  wire              m_axil_rvalid,
  output wire              m_axil_rready
);
  // Knobs: up to this many idle cycles before each valid, and ready held low
  // for a random number of cycles up to this many
  int unsigned max_valid_delay = 0;
  int unsigned max_ready_delay = 0;

  int unsigned errors;
  int unsigned writes;
  int unsigned reads;

  typedef struct {
    bit [ADDR_W-1:0] addr;
    bit [31:0]       data;
    bit [3:0]        strb;
    int unsigned     delay;
  } request_t;

  // Tasks queue requests; the channel drivers below own every output, so
  // back-to-back calls never race on a valid or ready.
  request_t    aw_q[$];
  request_t    w_q[$];
  request_t    ar_q[$];
  int unsigned write_tickets;
  int unsigned read_tickets;
  int unsigned b_count;
  int unsigned r_count;
  bit [1:0]    b_resp_by_ticket[int unsigned];
  bit [31:0]   r_data_by_ticket[int unsigned];
  bit [1:0]    r_resp_by_ticket[int unsigned];

  function automatic int unsigned pick_delay(int unsigned max_cycles);
    return max_cycles == 0 ? 0 : $urandom_range(max_cycles);
  endfunction

  function automatic bit ready_now();
    return max_ready_delay == 0 || $urandom_range(max_ready_delay) == 0;
  endfunction

  // Valid and ready are masked during reset, so a request queued then goes out
  // in the first cycle after it
  reg awvalid_q = 1'b0;
  reg wvalid_q = 1'b0;
  reg arvalid_q = 1'b0;
  reg bready_q = 1'b0;
  reg rready_q = 1'b0;

  assign m_axil_awvalid = awvalid_q && !rst;
  assign m_axil_wvalid = wvalid_q && !rst;
  assign m_axil_arvalid = arvalid_q && !rst;
  assign m_axil_bready = bready_q && !rst;
  assign m_axil_rready = rready_q && !rst;

  // Present the head of each queue
  always @(posedge clk) begin
    // Write address
    if (m_axil_awvalid && m_axil_awready) void'(aw_q.pop_front());
    if (!(m_axil_awvalid && !m_axil_awready)) begin
      if (aw_q.size() != 0 && aw_q[0].delay != 0) aw_q[0].delay--;
      if (aw_q.size() != 0 && aw_q[0].delay == 0) begin
        awvalid_q <= 1'b1;
        m_axil_awaddr <= aw_q[0].addr;
      end else awvalid_q <= 1'b0;
    end

    // Write data
    if (m_axil_wvalid && m_axil_wready) void'(w_q.pop_front());
    if (!(m_axil_wvalid && !m_axil_wready)) begin
      if (w_q.size() != 0 && w_q[0].delay != 0) w_q[0].delay--;
      if (w_q.size() != 0 && w_q[0].delay == 0) begin
        wvalid_q <= 1'b1;
        m_axil_wdata <= w_q[0].data;
        m_axil_wstrb <= w_q[0].strb;
      end else wvalid_q <= 1'b0;
    end

    // Read address
    if (m_axil_arvalid && m_axil_arready) void'(ar_q.pop_front());
    if (!(m_axil_arvalid && !m_axil_arready)) begin
      if (ar_q.size() != 0 && ar_q[0].delay != 0) ar_q[0].delay--;
      if (ar_q.size() != 0 && ar_q[0].delay == 0) begin
        arvalid_q <= 1'b1;
        m_axil_araddr <= ar_q[0].addr;
      end else arvalid_q <= 1'b0;
    end

    // Responses
    if (m_axil_bvalid && m_axil_bready) begin
      b_resp_by_ticket[b_count] = m_axil_bresp;
      b_count++;
    end
    bready_q <= write_tickets > b_count && ready_now();
    if (m_axil_rvalid && m_axil_rready) begin
      r_data_by_ticket[r_count] = m_axil_rdata;
      r_resp_by_ticket[r_count] = m_axil_rresp;
      r_count++;
    end
    rready_q <= read_tickets > r_count && ready_now();
  end

  function automatic int unsigned queue_write(bit [ADDR_W-1:0] addr, bit [31:0] data,
                                              bit [3:0] strb);
    request_t r;
    r = '{addr: addr, data: data, strb: strb, delay: pick_delay(max_valid_delay)};
    aw_q.push_back(r);
    r.delay = pick_delay(max_valid_delay);
    w_q.push_back(r);
    return write_tickets++;
  endfunction

  function automatic int unsigned queue_read(bit [ADDR_W-1:0] addr);
    request_t r;
    r = '{addr: addr, data: 32'h0, strb: 4'h0, delay: pick_delay(max_valid_delay)};
    ar_q.push_back(r);
    return read_tickets++;
  endfunction

  task automatic write32(input [ADDR_W-1:0] addr, input [31:0] data, output [1:0] resp,
                         input [3:0] strb = 4'hF);
    int unsigned ticket;
    ticket = queue_write(addr, data, strb);
    wait (b_count > ticket);
    resp = b_resp_by_ticket[ticket];
    b_resp_by_ticket.delete(ticket);
    writes++;
  endtask

  task automatic read32(input [ADDR_W-1:0] addr, output [31:0] data, output [1:0] resp);
    int unsigned ticket;
    ticket = queue_read(addr);
    wait (r_count > ticket);
    data = r_data_by_ticket[ticket];
    resp = r_resp_by_ticket[ticket];
    r_data_by_ticket.delete(ticket);
    r_resp_by_ticket.delete(ticket);
    reads++;
  endtask

  task automatic write32_expect(input [ADDR_W-1:0] addr, input [31:0] data,
                                input [1:0] expected_resp = 2'b00);
    bit [1:0] resp;
    write32(addr, data, resp);
    if (resp != expected_resp) begin
      errors++;
      $error("%m: write %h to %h answered %0d, expected %0d", data, addr, resp, expected_resp);
    end
  endtask

  task automatic read32_expect(input [ADDR_W-1:0] addr, input [31:0] expected,
                               input [1:0] expected_resp = 2'b00,
                               input [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    bit [1:0] resp;
    read32(addr, data, resp);
    if (resp != expected_resp || (resp == 2'b00 && (data & mask) != (expected & mask))) begin
      errors++;
      $error("%m: read %h gave %h resp %0d, expected %h resp %0d", addr, data, resp, expected,
             expected_resp);
    end
  endtask

  // Requests back to back, responses collected in order
  task automatic write32_pipelined(input bit [ADDR_W-1:0] addrs[$], input bit [31:0] data[$],
                                   output bit [1:0] resps[$]);
    int unsigned first;
    first = write_tickets;
    foreach (addrs[i]) void'(queue_write(addrs[i], data[i], 4'hF));
    wait (b_count >= first + addrs.size());
    resps = {};
    foreach (addrs[i]) begin
      resps.push_back(b_resp_by_ticket[first + i]);
      b_resp_by_ticket.delete(first + i);
    end
    writes += addrs.size();
  endtask

  task automatic read32_pipelined(input bit [ADDR_W-1:0] addrs[$], output bit [31:0] data[$],
                                  output bit [1:0] resps[$]);
    int unsigned first;
    first = read_tickets;
    foreach (addrs[i]) void'(queue_read(addrs[i]));
    wait (r_count >= first + addrs.size());
    data = {};
    resps = {};
    foreach (addrs[i]) begin
      data.push_back(r_data_by_ticket[first + i]);
      resps.push_back(r_resp_by_ticket[first + i]);
      r_data_by_ticket.delete(first + i);
      r_resp_by_ticket.delete(first + i);
    end
    reads += addrs.size();
  endtask

endmodule
