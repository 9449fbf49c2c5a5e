// Completion order checker

`include "bsr_defs.vh"

module bsr_cqe_order_chk #(
  parameter integer DATA_W = 512,
  parameter integer ADDR_W = 64
) (
  input wire                clk,
  input wire                rst,
  input wire [ADDR_W-1:0]   m_axi_awaddr,
  input wire [7:0]          m_axi_awlen,
  input wire                m_axi_awvalid,
  input wire                m_axi_awready,
  input wire [DATA_W-1:0]   m_axi_wdata,
  input wire [DATA_W/8-1:0] m_axi_wstrb,
  input wire                m_axi_wlast,
  input wire                m_axi_wvalid,
  input wire                m_axi_wready,
  input wire [15:0]         s_axil_awaddr,
  input wire                s_axil_awvalid,
  input wire                s_axil_awready,
  input wire [31:0]         s_axil_wdata,
  input wire                s_axil_wvalid,
  input wire                s_axil_wready,
  input wire [1:0]          s_axil_bresp,
  input wire                s_axil_bvalid,
  input wire                s_axil_bready
);
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer CQE_B = `BSR_CQE_BYTES;
  localparam integer SLOTS_PER_BEAT = KEEP_W / CQE_B;

  typedef struct {
    longint unsigned base;
    int unsigned     log;
    longint unsigned produced;
  } ring_t;

  typedef struct {
    bit        seen;
    bit [15:0] last_idx;
    bit        flushed;
    bit        failed;
  } queue_t;

  // Register writes, paired in order and applied when answered OKAY
  bit [15:0] reg_addr_q[$];
  bit [31:0] reg_data_q[$];
  bit [15:0] reg_done_addr_q[$];
  bit [31:0] reg_done_data_q[$];
  bit [31:0] table_data[`BSR_TBL_WORDS];
  bit [31:0] table_select;
  bit [31:0] table_index;
  bit [31:0] cmd_qpn;
  bit [31:0] cmd_arg;

  // Rings the testbench programmed, and per-QP order state
  ring_t     cq_rings[int unsigned];
  queue_t    sq_state[int unsigned];
  queue_t    rq_state[int unsigned];

  // Host write bursts
  longint unsigned aw_addr_q[$];
  bit [DATA_W-1:0] w_data_q[$];
  bit [KEEP_W-1:0] w_strb_q[$];
  bit              w_last_q[$];
  longint unsigned w_beat_addr;
  bit              w_open;

  // Totals for the closing line
  int unsigned cqes_seen;
  int unsigned sq_cqes;
  int unsigned rq_cqes;
  int unsigned error_cqes;
  int unsigned violations;

  reg order_error = 1'b0;
  reg slot_error = 1'b0;
  reg shape_error = 1'b0;

  function automatic void forget_qp(int unsigned qpn);
    sq_state.delete(qpn);
    rq_state.delete(qpn);
  endfunction

  // Apply one register write that the engine accepted
  function automatic void register_write(bit [15:0] addr, bit [31:0] data);
    bit [255:0] entry;
    if (addr >= `BSR_REG_TBL_DATA0 && addr < `BSR_REG_TBL_DATA0 + 4 * `BSR_TBL_WORDS) begin
      table_data[(addr - `BSR_REG_TBL_DATA0) / 4] = data;
    end else if (addr == `BSR_REG_TBL_SELECT) begin
      table_select = data;
    end else if (addr == `BSR_REG_TBL_INDEX) begin
      table_index = data;
    end else if (addr == `BSR_REG_TBL_COMMIT && table_select[2:0] == `BSR_TBL_CQ) begin
      for (int k = 0; k < `BSR_TBL_WORDS; k++) entry[32 * k +: 32] = table_data[k];
      if (entry[`BSR_CQE_T_VALID]) begin
        ring_t r;
        r.base = entry[`BSR_CQE_T_BASE];
        r.log = entry[`BSR_CQE_T_LOG];
        r.produced = 0;
        cq_rings[table_index] = r;
      end else begin
        cq_rings.delete(table_index);
      end
    end else if (addr == `BSR_REG_TBL_COMMIT && table_select[2:0] == `BSR_TBL_SRQ) begin
      // An SRQ entry write restarts its indices at 0. Which QPs use the SRQ is
      // not known here, so every QP may start its receive indices again.
      foreach (rq_state[qpn]) rq_state[qpn].seen = 0;
    end else if (addr == `BSR_REG_CMD_QPN) begin
      cmd_qpn = data;
    end else if (addr == `BSR_REG_CMD_ARG) begin
      cmd_arg = data;
    end else if (addr == `BSR_REG_CMD_OP) begin
      // A QP taken back to RESET starts again from SSN 1 and index 0
      if (data[2:0] == `BSR_CMD_MODIFY && cmd_arg[2:0] == `BSR_QPS_RESET) forget_qp(cmd_qpn[23:0]);
    end
  endfunction

  // Ring and slot of a host address, or -1
  function automatic int find_ring(longint unsigned addr, output int unsigned slot);
    slot = 0;
    foreach (cq_rings[cqn]) begin
      longint unsigned size;
      size = longint'(CQE_B) << cq_rings[cqn].log;
      if (addr >= cq_rings[cqn].base && addr < cq_rings[cqn].base + size) begin
        slot = (addr - cq_rings[cqn].base) / CQE_B;
        return cqn;
      end
    end
    return -1;
  endfunction

  function automatic string describe(int unsigned cqn, bit [255:0] e);
    return $sformatf("CQ %0d QP %0h op %0d status %0d idx %0d wr_id %h", cqn, e[`BSR_CQE_QPN],
                     e[`BSR_CQE_OPCODE], e[`BSR_CQE_STATUS], e[`BSR_CQE_WQE_IDX], e[`BSR_CQE_WR_ID]);
  endfunction

  // Statuses of a failing SQ WQE that may follow the flush of unacknowledged
  // WQEs ahead of it: bad response, and placement or payload read errors
  function automatic bit fails_after_flush(bit [7:0] status);
    return status == `BSR_ST_BAD_RESP_ERR || status == `BSR_ST_LOC_PROT_ERR ||
        status == `BSR_ST_LOC_QP_OP_ERR;
  endfunction

  // Check one queue's order and flush rule. Both queues complete in posting
  // order, successes first and flushes last. An SQ may flush the WQEs ahead
  // of a Read or Atomic that failed on its response or placement, or of a WQE
  // whose payload read failed, before that WQE's own error.
  function automatic bit queue_step(inout queue_t q, input bit send, input bit [15:0] idx,
                                    input bit [7:0] status, output string why);
    bit [15:0] step;
    why = "";
    step = idx - q.last_idx;
    if (q.seen && (step == 0 || step[15])) why = $sformatf("index %0d after %0d", idx, q.last_idx);
    else if (q.failed && status != `BSR_ST_WR_FLUSH_ERR)
      why = $sformatf("status %0d after an error completion, expected flushed", status);
    else if (q.flushed && status == `BSR_ST_SUCCESS)
      why = "status 0 after a flushed WQE";
    else if (q.flushed && status != `BSR_ST_WR_FLUSH_ERR && !(send && fails_after_flush(status)))
      why = $sformatf("status %0d after a flushed WQE, expected flushed", status);
    q.seen = 1;
    q.last_idx = idx;
    if (status == `BSR_ST_WR_FLUSH_ERR) q.flushed = 1;
    else if (status != `BSR_ST_SUCCESS) q.failed = 1;
    return why == "";
  endfunction

  // Decode one CQE at its ring slot
  function automatic void take_cqe(int unsigned cqn, int unsigned slot, bit [255:0] e);
    ring_t r;
    int unsigned want_slot;
    bit want_owner;
    int unsigned qpn;
    queue_t q;
    string why;
    bit ok;
    r = cq_rings[cqn];
    want_slot = r.produced % (1 << r.log);
    want_owner = !r.produced[r.log];
    cqes_seen++;
    if (slot != want_slot || e[`BSR_CQE_OWNER] != want_owner) begin
      $display("%m: CQE %0d of CQ %0d at slot %0d owner %0d, expected slot %0d owner %0d: %s", r.produced,
               cqn, slot, e[`BSR_CQE_OWNER], want_slot, want_owner, describe(cqn, e));
      slot_error <= 1'b1;
      violations++;
    end
    cq_rings[cqn].produced = r.produced + 1;

    qpn = e[`BSR_CQE_QPN];
    if (e[`BSR_CQE_STATUS] != `BSR_ST_SUCCESS) error_cqes++;
    if (e[`BSR_CQE_OPCODE] >= `BSR_CQE_OP_RECV) begin
      rq_cqes++;
      q = '{seen: 0, last_idx: 0, flushed: 0, failed: 0};
      if (rq_state.exists(qpn)) q = rq_state[qpn];
      ok = queue_step(q, 1'b0, e[`BSR_CQE_WQE_IDX], e[`BSR_CQE_STATUS], why);
      rq_state[qpn] = q;
      if (!ok) why = {"receive WQE consumed out of order: ", why};
    end else begin
      sq_cqes++;
      q = '{seen: 0, last_idx: 0, flushed: 0, failed: 0};
      if (sq_state.exists(qpn)) q = sq_state[qpn];
      ok = queue_step(q, 1'b1, e[`BSR_CQE_WQE_IDX], e[`BSR_CQE_STATUS], why);
      sq_state[qpn] = q;
      if (!ok) why = {"send WQE completed out of posting order: ", why};
    end
    if (!ok) begin
      $display("%m: %s: %s", why, describe(cqn, e));
      order_error <= 1'b1;
      violations++;
    end
  endfunction

  // Look at every CQE-sized piece of one write beat
  function automatic void take_beat(longint unsigned addr, bit [DATA_W-1:0] data, bit [KEEP_W-1:0] strb);
    for (int k = 0; k < SLOTS_PER_BEAT; k++) begin
      bit [CQE_B-1:0] piece_strb;
      int cqn;
      int unsigned slot;
      piece_strb = strb[k * CQE_B +: CQE_B];
      if (piece_strb == '0) continue;
      cqn = find_ring(addr + k * CQE_B, slot);
      if (cqn < 0) continue;
      if (piece_strb != '1) begin
        $display("%m: partial write of %0d bytes into slot %0d of CQ %0d", $countones(piece_strb), slot, cqn);
        shape_error <= 1'b1;
        violations++;
        continue;
      end
      take_cqe(cqn, slot, data[k * CQE_B * 8 +: CQE_B * 8]);
    end
  endfunction

  always @(posedge clk) begin
    order_error <= 1'b0;
    slot_error <= 1'b0;
    shape_error <= 1'b0;
    if (rst) begin
      // Tables and QP state start empty after a reset
      reg_addr_q.delete();
      reg_data_q.delete();
      reg_done_addr_q.delete();
      reg_done_data_q.delete();
      cq_rings.delete();
      sq_state.delete();
      rq_state.delete();
      aw_addr_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      w_open = 0;
    end else begin
      // Register port
      if (s_axil_awvalid && s_axil_awready) reg_addr_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) reg_data_q.push_back(s_axil_wdata);
      while (reg_addr_q.size() != 0 && reg_data_q.size() != 0) begin
        reg_done_addr_q.push_back(reg_addr_q.pop_front());
        reg_done_data_q.push_back(reg_data_q.pop_front());
      end
      if (s_axil_bvalid && s_axil_bready && reg_done_addr_q.size() != 0) begin
        bit [15:0] addr;
        bit [31:0] data;
        addr = reg_done_addr_q.pop_front();
        data = reg_done_data_q.pop_front();
        if (s_axil_bresp == `BSR_RESP_OKAY) register_write(addr, data);
      end

      // Host writes, whose data follows AW order and may lead its address
      if (m_axi_awvalid && m_axi_awready) aw_addr_q.push_back(m_axi_awaddr & ~longint'(KEEP_W - 1));
      if (m_axi_wvalid && m_axi_wready) begin
        w_data_q.push_back(m_axi_wdata);
        w_strb_q.push_back(m_axi_wstrb);
        w_last_q.push_back(m_axi_wlast);
      end
      while (w_data_q.size() != 0 && (w_open || aw_addr_q.size() != 0)) begin
        if (!w_open) begin
          w_beat_addr = aw_addr_q.pop_front();
          w_open = 1;
        end
        take_beat(w_beat_addr, w_data_q.pop_front(), w_strb_q.pop_front());
        w_beat_addr += KEEP_W;
        if (w_last_q.pop_front()) w_open = 0;
      end
    end
  end

  a_cqe_order: assert property (@(posedge clk) !order_error)
    else bsr_check_pkg::fail($sformatf("%m: completion order broken"));
  a_cqe_slot: assert property (@(posedge clk) !slot_error)
    else $error("%m: CQE written out of producer order");
  a_cqe_shape: assert property (@(posedge clk) !shape_error)
    else $error("%m: CQE write does not cover one whole entry");

  function automatic string summary();
    return $sformatf("%0d CQEs in %0d CQs (%0d send, %0d receive, %0d with errors), %0d order violations",
                     cqes_seen, cq_rings.size(), sq_cqes, rq_cqes, error_cqes, violations);
  endfunction

endmodule
