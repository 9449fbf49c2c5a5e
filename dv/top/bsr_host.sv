// Host model for one engine

`timescale 1ns/1ps
`include "bsr_defs.vh"

module bsr_host #(
  parameter integer DATA_W = 512,
  parameter string  NAME   = "a"
) (
  input  wire                clk,
  input  wire                rst,

  // To the engine register port
  output wire [15:0]         m_axil_awaddr,
  output wire [2:0]          m_axil_awprot,
  output wire                m_axil_awvalid,
  input  wire                m_axil_awready,
  output wire [31:0]         m_axil_wdata,
  output wire [3:0]          m_axil_wstrb,
  output wire                m_axil_wvalid,
  input  wire                m_axil_wready,
  input  wire [1:0]          m_axil_bresp,
  input  wire                m_axil_bvalid,
  output wire                m_axil_bready,
  output wire [15:0]         m_axil_araddr,
  output wire [2:0]          m_axil_arprot,
  output wire                m_axil_arvalid,
  input  wire                m_axil_arready,
  input  wire [31:0]         m_axil_rdata,
  input  wire [1:0]          m_axil_rresp,
  input  wire                m_axil_rvalid,
  output wire                m_axil_rready,

  // From the engine host memory port
  input  wire [7:0]          s_axi_awid,
  input  wire [63:0]         s_axi_awaddr,
  input  wire [7:0]          s_axi_awlen,
  input  wire [2:0]          s_axi_awsize,
  input  wire [1:0]          s_axi_awburst,
  input  wire                s_axi_awvalid,
  output wire                s_axi_awready,
  input  wire [DATA_W-1:0]   s_axi_wdata,
  input  wire [DATA_W/8-1:0] s_axi_wstrb,
  input  wire                s_axi_wlast,
  input  wire                s_axi_wvalid,
  output wire                s_axi_wready,
  output wire [7:0]          s_axi_bid,
  output wire [1:0]          s_axi_bresp,
  output wire                s_axi_bvalid,
  input  wire                s_axi_bready,
  input  wire [7:0]          s_axi_arid,
  input  wire [63:0]         s_axi_araddr,
  input  wire [7:0]          s_axi_arlen,
  input  wire [2:0]          s_axi_arsize,
  input  wire [1:0]          s_axi_arburst,
  input  wire                s_axi_arvalid,
  output wire                s_axi_arready,
  output wire [7:0]          s_axi_rid,
  output wire [DATA_W-1:0]   s_axi_rdata,
  output wire [1:0]          s_axi_rresp,
  output wire                s_axi_rlast,
  output wire                s_axi_rvalid,
  input  wire                s_axi_rready
);
  import bsr_tb_pkg::bytes_t;
  import bsr_rc_model_pkg::*;

  // Host memory layout
  localparam longint unsigned CTX_BASE   = 64'h0000_0000_1000_0000;
  localparam longint unsigned RESP_BASE  = 64'h0000_0000_1800_0000;
  localparam longint unsigned RING_BASE  = 64'h0000_0000_2000_0000;
  localparam longint unsigned DATA_BASE  = 64'h0000_0000_4000_0000;
  localparam longint unsigned DATA_BYTES = 64'h0000_0000_1000_0000;
  localparam longint unsigned DATA_VA    = 64'h0000_7F00_0000_0000;

  bsr_tb_axil_master #(.ADDR_W(16)) u_axil (
    .clk(clk),
    .rst(rst),
    .m_axil_awaddr(m_axil_awaddr),
    .m_axil_awprot(m_axil_awprot),
    .m_axil_awvalid(m_axil_awvalid),
    .m_axil_awready(m_axil_awready),
    .m_axil_wdata(m_axil_wdata),
    .m_axil_wstrb(m_axil_wstrb),
    .m_axil_wvalid(m_axil_wvalid),
    .m_axil_wready(m_axil_wready),
    .m_axil_bresp(m_axil_bresp),
    .m_axil_bvalid(m_axil_bvalid),
    .m_axil_bready(m_axil_bready),
    .m_axil_araddr(m_axil_araddr),
    .m_axil_arprot(m_axil_arprot),
    .m_axil_arvalid(m_axil_arvalid),
    .m_axil_arready(m_axil_arready),
    .m_axil_rdata(m_axil_rdata),
    .m_axil_rresp(m_axil_rresp),
    .m_axil_rvalid(m_axil_rvalid),
    .m_axil_rready(m_axil_rready)
  );

  bsr_tb_axi_mem #(.DATA_W(DATA_W)) u_mem (
    .clk(clk),
    .rst(rst),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready)
  );

  int unsigned errors;

  // Ring state kept by software
  typedef struct {
    longint unsigned sq_base;
    longint unsigned rq_base;
    int unsigned     sq_log;
    int unsigned     rq_log;
    int unsigned     sq_prod;
    int unsigned     rq_prod;
  } qp_rings_t;

  typedef struct {
    longint unsigned base;
    int unsigned     log;
    int unsigned     cons;
  } cq_ring_t;

  qp_rings_t       qp_rings[int unsigned];
  cq_ring_t        cq_rings[int unsigned];
  cq_ring_t        srq_rings[int unsigned];
  cq_ring_t        eq_rings[int unsigned];
  longint unsigned ring_next;
  longint unsigned data_next;

  // Forget the software view, as after a reset. Data buffers are not reused,
  // because memory still holds what the last traffic left there and the
  // reference model starts from zeroed buffers.
  function automatic void clear_state();
    qp_rings.delete();
    cq_rings.delete();
    srq_rings.delete();
    eq_rings.delete();
    ring_next = RING_BASE;
  endfunction

  initial begin
    clear_state();
    data_next = DATA_BASE;
  end

  // Allocate ring and data space
  function automatic longint unsigned alloc_ring(longint unsigned bytes);
    longint unsigned addr;
    addr = (ring_next + 4095) & ~longint'(4095);
    ring_next = addr + bytes;
    return addr;
  endfunction

  function automatic longint unsigned alloc_data(longint unsigned bytes, int unsigned misalign = 0);
    longint unsigned addr;
    addr = ((data_next + 255) & ~longint'(255)) + misalign;
    data_next = addr + bytes + 64;
    if (data_next > DATA_BASE + DATA_BYTES) $fatal(1, "%m: data area exhausted");
    return addr;
  endfunction

  function automatic longint unsigned data_va(longint unsigned addr);
    return DATA_VA + (addr - DATA_BASE);
  endfunction

  function automatic longint unsigned data_addr(longint unsigned va);
    return DATA_BASE + (va - DATA_VA);
  endfunction

  function automatic void zero(longint unsigned addr, longint unsigned bytes);
    for (longint unsigned i = 0; i < bytes; i++) u_mem.write_byte(addr + i, 8'h00);
  endfunction

  // Register access
  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data,
                           input bit [1:0] expected = `BSR_RESP_OKAY);
    bit [1:0] resp;
    u_axil.write32(addr, data, resp);
    if (resp != expected) begin
      errors++;
      $error("%m: %s write %h to %h answered %0d, expected %0d", NAME, data, addr, resp, expected);
    end
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    u_axil.read32(addr, data, resp);
    if (resp != `BSR_RESP_OKAY) begin
      errors++;
      $error("%m: %s read %h answered %0d", NAME, addr, resp);
    end
  endtask

  task automatic read_stat(input int unsigned index, output bit [31:0] value);
    reg_read(`BSR_REG_STAT_BASE + 4 * index, value);
  endtask

  // Global registers
  task automatic init(input int unsigned ack_coalesce = `BSR_ACK_COALESCE_RESET);
    reg_write(`BSR_REG_CTX_BASE_LO, CTX_BASE[31:0]);
    reg_write(`BSR_REG_CTX_BASE_HI, CTX_BASE[63:32]);
    reg_write(`BSR_REG_RESP_BASE_LO, RESP_BASE[31:0]);
    reg_write(`BSR_REG_RESP_BASE_HI, RESP_BASE[63:32]);
    reg_write(`BSR_REG_ACK_COALESCE, ack_coalesce);
  endtask

  task automatic enable(input bit on = 1);
    reg_write(`BSR_REG_CONTROL, on ? 32'h1 : 32'h0);
  endtask

  // Indirect table write
  task automatic table_write(input bit [2:0] table_id, input int unsigned index,
                             input bit [255:0] entry);
    bit [31:0] status;
    int unsigned polls;
    do begin
      reg_read(`BSR_REG_TBL_STATUS, status);
      polls++;
      if (polls > 10000) begin
        errors++;
        $error("%m: %s table stays busy", NAME);
        return;
      end
    end while (status[`BSR_TBLST_BUSY]);
    for (int k = 0; k < `BSR_TBL_WORDS; k++) reg_write(`BSR_REG_TBL_DATA0 + 4 * k, entry[32 * k +: 32]);
    reg_write(`BSR_REG_TBL_SELECT, table_id);
    reg_write(`BSR_REG_TBL_INDEX, index);
    reg_write(`BSR_REG_TBL_COMMIT, 32'h1);
  endtask

  // Memory region over the data area; returns the key
  task automatic add_mr(input int unsigned index, input bit [7:0] tag, input bit [23:0] pd,
                        input bit [3:0] access, output bit [31:0] key, output mr_t mr);
    bit [255:0] e;
    mr = '{va: DATA_VA, len: DATA_BYTES, base: DATA_BASE, pd: pd, tag: tag, access: access, valid: 1};
    e = '0;
    e[`BSR_MRE_VA] = mr.va;
    e[`BSR_MRE_LEN] = mr.len;
    e[`BSR_MRE_BASE] = mr.base;
    e[`BSR_MRE_PD] = pd;
    e[`BSR_MRE_TAG] = tag;
    e[`BSR_MRE_ACCESS] = access;
    e[`BSR_MRE_VALID] = 1'b1;
    table_write(`BSR_TBL_MR, index, e);
    key = {12'd0, index[11:0], tag};
  endtask

  task automatic add_cq(input int unsigned cqn, input int unsigned log_entries);
    bit [255:0] e;
    cq_ring_t c;
    c.base = alloc_ring(`BSR_CQE_BYTES << log_entries);
    c.log = log_entries;
    c.cons = 0;
    zero(c.base, `BSR_CQE_BYTES << log_entries);
    cq_rings[cqn] = c;
    e = '0;
    e[`BSR_CQE_T_BASE] = c.base;
    e[`BSR_CQE_T_LOG] = log_entries;
    e[`BSR_CQE_T_VALID] = 1'b1;
    table_write(`BSR_TBL_CQ, cqn, e);
  endtask

  // Shared receive queue; its producer index is kept in the cons field
  task automatic add_srq(input int unsigned srqn, input int unsigned log_entries, input bit [23:0] pd);
    bit [255:0] e;
    cq_ring_t r;
    r.base = alloc_ring(`BSR_RQ_WQE_BYTES << log_entries);
    r.log = log_entries;
    r.cons = 0;
    zero(r.base, `BSR_RQ_WQE_BYTES << log_entries);
    srq_rings[srqn] = r;
    e = '0;
    e[`BSR_SRQE_T_BASE] = r.base;
    e[`BSR_SRQE_T_LOG] = log_entries;
    e[`BSR_SRQE_T_PD] = pd;
    e[`BSR_SRQE_T_VALID] = 1'b1;
    table_write(`BSR_TBL_SRQ, srqn, e);
  endtask

  function automatic void post_srq(int unsigned srqn, rq_wqe_t w);
    bit [255:0] e;
    longint unsigned addr;
    cq_ring_t r;
    r = srq_rings[srqn];
    e = '0;
    e[`BSR_RWQE_WR_ID] = w.wr_id;
    e[`BSR_RWQE_LADDR] = w.laddr;
    e[`BSR_RWQE_LKEY] = w.lkey;
    e[`BSR_RWQE_LEN] = w.len;
    addr = r.base + longint'(r.cons % (1 << r.log)) * `BSR_RQ_WQE_BYTES;
    for (int i = 0; i < `BSR_RQ_WQE_BYTES; i++) u_mem.write_byte(addr + i, e[8 * i +: 8]);
    srq_rings[srqn].cons = (r.cons + 1) & 16'hFFFF;
  endfunction

  task automatic ring_srq(input int unsigned srqn);
    reg_write(`BSR_REG_DB_SRQ, {srq_rings[srqn].cons[15:0], 6'd0, srqn[9:0]});
  endtask

  // Context in host memory, as firmware writes it for a new QP
  function automatic bit [7:0] ipv4_mapped_byte(input bit [31:0] address, input int index);
    if (index >= 12) return address[31-8*(index-12)-:8];
    if (index >= 10) return 8'hFF;
    return 8'h00;
  endfunction

  task automatic create_qp(input qp_cfg_t cfg);
    longint unsigned ctx;
    qp_rings_t r;
    bit [7:0] c[256];

    r.sq_log = cfg.sq_log;
    r.rq_log = cfg.rq_log;
    r.sq_base = alloc_ring(`BSR_SQ_WQE_BYTES << cfg.sq_log);
    r.rq_base = alloc_ring(`BSR_RQ_WQE_BYTES << cfg.rq_log);
    r.sq_prod = 0;
    r.rq_prod = 0;
    qp_rings[cfg.qpn] = r;

    foreach (c[i]) c[i] = 8'h00;
    for (int i = 0; i < 6; i++) begin
      c[`BSR_CTX_DMAC + i] = cfg.dmac[47 - 8 * i -: 8];
      c[`BSR_CTX_SMAC + i] = cfg.smac[47 - 8 * i -: 8];
    end
    {c[`BSR_CTX_VLAN + 1], c[`BSR_CTX_VLAN]} = cfg.vlan_tci;
    c[`BSR_CTX_NETFLAGS] = {6'd0, cfg.ipv6, cfg.vlan};
    c[`BSR_CTX_TCLASS] = cfg.tclass;
    c[`BSR_CTX_HOPLIMIT] = cfg.hop_limit;
    {c[`BSR_CTX_FLOWLABEL + 2], c[`BSR_CTX_FLOWLABEL + 1], c[`BSR_CTX_FLOWLABEL]} = {4'd0, cfg.flow_label};
    {c[`BSR_CTX_UDP_SPORT + 1], c[`BSR_CTX_UDP_SPORT]} = cfg.udp_sport;
    for (int i = 0; i < 16; i++) begin
      // IPv4 addresses are stored in their IPv4-mapped form, ::ffff:a.b.c.d
      c[`BSR_CTX_SIP + i] = cfg.ipv6 ? cfg.sip[127 - 8 * i -: 8] : ipv4_mapped_byte(cfg.sip[31:0], i);
      c[`BSR_CTX_DIP + i] = cfg.ipv6 ? cfg.dip[127 - 8 * i -: 8] : ipv4_mapped_byte(cfg.dip[31:0], i);
    end
    for (int i = 0; i < 3; i++) begin
      c[`BSR_CTX_REMOTE_QPN + i] = cfg.remote_qpn[8 * i +: 8];
      c[`BSR_CTX_PD + i] = cfg.pd[8 * i +: 8];
      c[`BSR_CTX_COMP_PSN + i] = cfg.sq_psn[8 * i +: 8];
      c[`BSR_CTX_TX_PSN + i] = cfg.sq_psn[8 * i +: 8];
      c[`BSR_CTX_RX_EPSN + i] = cfg.rq_psn[8 * i +: 8];
    end
    c[`BSR_CTX_PMTU] = cfg.pmtu_code;
    c[`BSR_CTX_ACCESS] = {4'd0, cfg.access};
    for (int i = 0; i < 8; i++) begin
      c[`BSR_CTX_SQ_BASE + i] = r.sq_base[8 * i +: 8];
      c[`BSR_CTX_RQ_BASE + i] = r.rq_base[8 * i +: 8];
    end
    c[`BSR_CTX_SQ_LOG] = cfg.sq_log;
    c[`BSR_CTX_RQ_LOG] = cfg.rq_log;
    c[`BSR_CTX_QPFLAGS] = {7'd0, cfg.srq};
    {c[`BSR_CTX_SRQN + 1], c[`BSR_CTX_SRQN]} = cfg.srqn[15:0];
    c[`BSR_CTX_RETRY] = {2'd0, cfg.rnr_retry[2:0], cfg.retry[2:0]};
    c[`BSR_CTX_MIN_RNR] = cfg.min_rnr;
    c[`BSR_CTX_ACK_TIMEOUT] = cfg.ack_timeout;
    {c[`BSR_CTX_SEND_CQN + 1], c[`BSR_CTX_SEND_CQN]} = cfg.send_cqn;
    {c[`BSR_CTX_RECV_CQN + 1], c[`BSR_CTX_RECV_CQN]} = cfg.recv_cqn;
    c[`BSR_CTX_MAX_ORD] = cfg.max_ord;
    c[`BSR_CTX_MAX_IRD] = cfg.max_ird;
    c[`BSR_CTX_WEIGHT] = cfg.weight;
    c[`BSR_CTX_STATE] = cfg.state;

    ctx = CTX_BASE + longint'(cfg.qpn) * `BSR_CTX_BYTES;
    foreach (c[i]) u_mem.write_byte(ctx + i, c[i]);
    zero(r.sq_base, `BSR_SQ_WQE_BYTES << cfg.sq_log);
    zero(r.rq_base, `BSR_RQ_WQE_BYTES << cfg.rq_log);
  endtask

  // QP command; waits for done and returns the error bit
  task automatic command(input int unsigned qpn, input bit [2:0] op, input bit [31:0] arg,
                         output bit error);
    bit [31:0] status;
    int unsigned polls;
    reg_write(`BSR_REG_CMD_QPN, qpn);
    reg_write(`BSR_REG_CMD_ARG, arg);
    reg_write(`BSR_REG_CMD_OP, op);
    polls = 0;
    do begin
      reg_read(`BSR_REG_CMD_STATUS, status);
      polls++;
    end while (!status[`BSR_CMDST_DONE] && !status[`BSR_CMDST_ERROR] && polls < 100000);
    error = status[`BSR_CMDST_ERROR] || !status[`BSR_CMDST_DONE];
    if (error) begin
      errors++;
      $error("%m: %s command %0d on QP %0h ended with status %h", NAME, op, qpn, status);
    end
  endtask

  // Post one send WQE into the ring; the doorbell is separate
  function automatic void post_send(int unsigned qpn, sq_wqe_t w);
    bit [511:0] e;
    longint unsigned addr;
    qp_rings_t r;
    r = qp_rings[qpn];
    e = '0;
    e[`BSR_SWQE_OPCODE] = w.opcode;
    e[`BSR_SWQE_FLAGS] = w.flags;
    e[`BSR_SWQE_IMM] = w.imm;
    e[`BSR_SWQE_WR_ID] = w.wr_id;
    e[`BSR_SWQE_LADDR] = w.laddr;
    e[`BSR_SWQE_LKEY] = w.lkey;
    e[`BSR_SWQE_LEN] = w.len;
    e[`BSR_SWQE_RADDR] = w.raddr;
    e[`BSR_SWQE_RKEY] = w.rkey;
    e[`BSR_SWQE_SWAP] = w.swap;
    e[`BSR_SWQE_CMP] = w.compare;
    addr = r.sq_base + longint'(r.sq_prod % (1 << r.sq_log)) * `BSR_SQ_WQE_BYTES;
    for (int i = 0; i < `BSR_SQ_WQE_BYTES; i++) u_mem.write_byte(addr + i, e[8 * i +: 8]);
    qp_rings[qpn].sq_prod = (r.sq_prod + 1) & 16'hFFFF;
  endfunction

  function automatic void post_recv(int unsigned qpn, rq_wqe_t w);
    bit [255:0] e;
    longint unsigned addr;
    qp_rings_t r;
    r = qp_rings[qpn];
    e = '0;
    e[`BSR_RWQE_WR_ID] = w.wr_id;
    e[`BSR_RWQE_LADDR] = w.laddr;
    e[`BSR_RWQE_LKEY] = w.lkey;
    e[`BSR_RWQE_LEN] = w.len;
    addr = r.rq_base + longint'(r.rq_prod % (1 << r.rq_log)) * `BSR_RQ_WQE_BYTES;
    for (int i = 0; i < `BSR_RQ_WQE_BYTES; i++) u_mem.write_byte(addr + i, e[8 * i +: 8]);
    qp_rings[qpn].rq_prod = (r.rq_prod + 1) & 16'hFFFF;
  endfunction

  function automatic int unsigned sq_room(int unsigned qpn);
    return 1 << qp_rings[qpn].sq_log;
  endfunction

  // Doorbells
  task automatic ring_sq(input int unsigned qpn);
    reg_write(`BSR_REG_DB_SQ, {qp_rings[qpn].sq_prod[15:0], qpn[15:0]});
  endtask

  // Send queue doorbells of many QPs, issued back to back
  task automatic ring_sq_many(input int unsigned qpns[$]);
    bit [15:0] addrs[$];
    bit [31:0] data[$];
    bit [1:0] resps[$];
    foreach (qpns[k]) begin
      addrs.push_back(`BSR_REG_DB_SQ);
      data.push_back({qp_rings[qpns[k]].sq_prod[15:0], qpns[k][15:0]});
    end
    u_axil.write32_pipelined(addrs, data, resps);
    foreach (resps[k]) begin
      if (resps[k] != `BSR_RESP_OKAY) begin
        errors++;
        $error("%m: %s doorbell of QP %0h answered %0d", NAME, qpns[k], resps[k]);
      end
    end
  endtask

  task automatic ring_rq(input int unsigned qpn);
    reg_write(`BSR_REG_DB_RQ, {qp_rings[qpn].rq_prod[15:0], qpn[15:0]});
  endtask

  task automatic ring_cq(input int unsigned cqn, input bit [1:0] arm = `BSR_DB_ARM_NONE);
    reg_write(`BSR_REG_DB_CQ, {cq_rings[cqn].cons[15:0], arm, 2'b00, cqn[11:0]});
  endtask

  // Take the next completion if its owner bit says it is new
  function automatic bit poll_cq(int unsigned cqn, output cqe_t c);
    cq_ring_t r;
    longint unsigned addr;
    bit [255:0] e;
    bit owner;
    r = cq_rings[cqn];
    addr = r.base + longint'(r.cons % (1 << r.log)) * `BSR_CQE_BYTES;
    for (int i = 0; i < `BSR_CQE_BYTES; i++) e[8 * i +: 8] = u_mem.read_byte(addr + i);
    owner = !r.cons[r.log];
    c = '{default: '0};
    if (e[`BSR_CQE_OWNER] != owner) return 0;
    c.wr_id = e[`BSR_CQE_WR_ID];
    c.byte_len = e[`BSR_CQE_BYTE_LEN];
    c.imm = e[`BSR_CQE_IMM];
    c.qpn = e[`BSR_CQE_QPN];
    c.opcode = e[`BSR_CQE_OPCODE];
    c.status = e[`BSR_CQE_STATUS];
    c.flags = e[`BSR_CQE_FLAGS];
    c.wqe_idx = e[`BSR_CQE_WQE_IDX];
    c.owner = owner;
    cq_rings[cqn].cons = r.cons + 1;
    return 1;
  endfunction

  // Payload buffers
  function automatic void load(longint unsigned addr, bytes_t data);
    u_mem.write_block(addr, data);
  endfunction

endmodule
