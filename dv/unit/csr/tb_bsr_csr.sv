// Register block test

`include "bsr_defs.vh"

module tb_bsr_csr;

  localparam int DB_W = `BSR_DB_W;
  localparam int LI_W = `BSR_LI_W;
  localparam int TW_W = `BSR_TW_W;
  localparam int NSTREAM = 9;
  localparam int S_SQ = 0;
  localparam int S_RQ = 1;
  localparam int S_SRQ = 2;
  localparam int S_CQ = 3;
  localparam int S_MPT = 4;
  localparam int S_TW_CQ = 5;
  localparam int S_TW_SRQ = 6;
  localparam int S_CMD = 7;
  localparam int S_KEYINV = 8;
  localparam int STREAM_BUFFER = 2;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic [NSTREAM-1:0] out_valid;
  logic [NSTREAM-1:0] out_ready;
  logic [DB_W-1:0] db_sq_data;
  logic [LI_W-1:0] db_rq_data;
  logic [DB_W-1:0] db_srq_data;
  logic [DB_W-1:0] db_cq_data;
  logic [TW_W-1:0] tw_mpt_data;
  logic [TW_W-1:0] tw_cq_data;
  logic [TW_W-1:0] tw_srq_data;
  logic [2:0] cmd_op;
  logic [15:0] cmd_qpn;
  logic [31:0] cmd_arg;
  logic cmd_done_valid;
  logic cmd_done_err;
  logic [31:0] keyinv_key;
  logic keyinv_done;
  logic cfg_enable;
  logic [63:0] cfg_ctx_base;
  logic [63:0] cfg_resp_base;
  logic [15:0] cfg_rec_cap;
  logic [23:0] cfg_quantum;
  logic [7:0] cfg_ack_coalesce;
  logic [15:0] cfg_entropy_seed;
  logic [16*32-1:0] cfg_cc_param;
  logic [63:0] cfg_fwrx_base;
  logic [4:0] cfg_fwrx_log;
  logic [15:0] cfg_fwrx_cons;
  logic [63:0] cfg_fwtx_base;
  logic [4:0] cfg_fwtx_log;
  logic [15:0] cfg_fwtx_prod;
  logic [15:0] fwrx_prod;
  logic [15:0] fwtx_cons;
  logic [5:0] msix_index;
  logic [127:0] msix_data;
  logic [63:0] msix_mask;
  logic [63:0] msix_pending;
  logic [`BSR_STAT_NUM-1:0] stat_inc;

  bsr_csr u_dut (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .m_db_sq_valid(out_valid[S_SQ]),
      .m_db_sq_ready(out_ready[S_SQ]),
      .m_db_sq_data(db_sq_data),
      .m_db_rq_valid(out_valid[S_RQ]),
      .m_db_rq_ready(out_ready[S_RQ]),
      .m_db_rq_data(db_rq_data),
      .m_db_srq_valid(out_valid[S_SRQ]),
      .m_db_srq_ready(out_ready[S_SRQ]),
      .m_db_srq_data(db_srq_data),
      .m_db_cq_valid(out_valid[S_CQ]),
      .m_db_cq_ready(out_ready[S_CQ]),
      .m_db_cq_data(db_cq_data),
      .m_tw_mpt_valid(out_valid[S_MPT]),
      .m_tw_mpt_ready(out_ready[S_MPT]),
      .m_tw_mpt_data(tw_mpt_data),
      .m_tw_cq_valid(out_valid[S_TW_CQ]),
      .m_tw_cq_ready(out_ready[S_TW_CQ]),
      .m_tw_cq_data(tw_cq_data),
      .m_tw_srq_valid(out_valid[S_TW_SRQ]),
      .m_tw_srq_ready(out_ready[S_TW_SRQ]),
      .m_tw_srq_data(tw_srq_data),
      .m_cmd_valid(out_valid[S_CMD]),
      .m_cmd_ready(out_ready[S_CMD]),
      .m_cmd_op(cmd_op),
      .m_cmd_qpn(cmd_qpn),
      .m_cmd_arg(cmd_arg),
      .s_cmd_done_valid(cmd_done_valid),
      .s_cmd_done_err(cmd_done_err),
      .m_keyinv_valid(out_valid[S_KEYINV]),
      .m_keyinv_ready(out_ready[S_KEYINV]),
      .m_keyinv_key(keyinv_key),
      .s_keyinv_done(keyinv_done),
      .cfg_enable(cfg_enable),
      .cfg_ctx_base(cfg_ctx_base),
      .cfg_resp_base(cfg_resp_base),
      .cfg_rec_cap(cfg_rec_cap),
      .cfg_quantum(cfg_quantum),
      .cfg_ack_coalesce(cfg_ack_coalesce),
      .cfg_entropy_seed(cfg_entropy_seed),
      .cfg_cc_param(cfg_cc_param),
      .cfg_fwrx_base(cfg_fwrx_base),
      .cfg_fwrx_log(cfg_fwrx_log),
      .cfg_fwrx_cons(cfg_fwrx_cons),
      .cfg_fwtx_base(cfg_fwtx_base),
      .cfg_fwtx_log(cfg_fwtx_log),
      .cfg_fwtx_prod(cfg_fwtx_prod),
      .fwrx_prod(fwrx_prod),
      .fwtx_cons(fwtx_cons),
      .s_msix_rd_index(msix_index),
      .m_msix_rd_data(msix_data),
      .m_msix_mask(msix_mask),
      .msix_pending(msix_pending),
      .stat_inc(stat_inc)
  );

  // ---------------------------------------------------------------------
  // register model, written from the register table

  typedef enum {
    RW,
    RO,
    WO
  } access_t;

  typedef struct {
    logic [15:0] addr;
    access_t access;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_t;

  reg_t regs[$];
  logic [31:0] model[logic [15:0]];
  logic [31:0] msix_model[logic [15:0]];
  int unsigned stat_model[`BSR_STAT_NUM];

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic void add(logic [15:0] addr, access_t access, logic [31:0] mask,
                              logic [31:0] reset);
    regs.push_back('{addr, access, mask, reset});
  endfunction

  function automatic void build_map();
    regs.delete();
    add(`BSR_REG_ID, RO, 32'h0, `BSR_ID_VALUE);
    add(`BSR_REG_VERSION, RO, 32'h0, `BSR_VERSION);
    add(`BSR_REG_BUILD, RO, 32'h0, (`BSR_DATA_W == 1024) ? 32'd400 : 32'd200);
    add(`BSR_REG_CONTROL, RW, 32'h1, 32'h0);
    add(`BSR_REG_STATUS, RO, 32'h0, 32'h0);
    add(`BSR_REG_CTX_BASE_LO, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_CTX_BASE_HI, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_RESP_BASE_LO, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_RESP_BASE_HI, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_REC_CAP, RW, 32'hFFFF, 32'd64);
    add(`BSR_REG_QUANTUM, RW, 32'hFF_FFFF, 32'd16384);
    add(`BSR_REG_ACK_COALESCE, RW, 32'hFF, 32'd4);
    add(`BSR_REG_ENTROPY_SEED, RW, 32'hFFFF, 32'h0);
    add(`BSR_REG_CMD_QPN, RW, 32'hFFFF, 32'h0);
    add(`BSR_REG_CMD_ARG, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_CMD_STATUS, RO, 32'h0, 32'h0);
    add(`BSR_REG_DB_SQ, WO, 32'h0, 32'h0);
    add(`BSR_REG_DB_RQ, WO, 32'h0, 32'h0);
    add(`BSR_REG_DB_SRQ, WO, 32'h0, 32'h0);
    add(`BSR_REG_DB_CQ, WO, 32'h0, 32'h0);
    add(`BSR_REG_DB_EQ, WO, 32'h0, 32'h0);
    add(`BSR_REG_TBL_SELECT, RW, 32'h7, 32'h0);
    add(`BSR_REG_TBL_INDEX, RW, 32'hFFFF, 32'h0);
    add(`BSR_REG_TBL_COMMIT, WO, 32'h0, 32'h0);
    add(`BSR_REG_TBL_STATUS, RO, 32'h0, 32'h0);
    for (int i = 0; i < 8; i++) add(`BSR_REG_TBL_DATA0 + 4 * i, RW, 32'hFFFF_FFFF, 32'h0);
    for (int i = 0; i < 16; i++) add(`BSR_REG_CC_BASE + 4 * i, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_FWRX_BASE_LO, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_FWRX_BASE_HI, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_FWRX_LOG, RW, 32'h1F, 32'h0);
    add(`BSR_REG_FWRX_PROD, RO, 32'h0, 32'h0);
    add(`BSR_REG_FWRX_CONS, RW, 32'hFFFF, 32'h0);
    add(`BSR_REG_FWTX_BASE_LO, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_FWTX_BASE_HI, RW, 32'hFFFF_FFFF, 32'h0);
    add(`BSR_REG_FWTX_LOG, RW, 32'h1F, 32'h0);
    add(`BSR_REG_FWTX_PROD, RW, 32'hFFFF, 32'h0);
    add(`BSR_REG_FWTX_CONS, RO, 32'h0, 32'h0);
    add(`BSR_REG_MSIX_PBA_LO, RO, 32'h0, 32'h0);
    add(`BSR_REG_MSIX_PBA_HI, RO, 32'h0, 32'h0);
  endfunction

  function automatic void model_reset();
    model.delete();
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
    for (int i = 0; i < `BSR_STAT_NUM; i++) stat_model[i] = 0;
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] new_value,
                                               logic [3:0] strb);
    logic [31:0] r;
    for (int b = 0; b < 4; b++) r[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    return r;
  endfunction

  // ---------------------------------------------------------------------
  // register-port master with independent channels

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } wreq_t;

  typedef struct {
    logic [1:0] resp;
    int stream;
    int stream_count;
  } bexp_t;

  typedef struct {
    logic [31:0] data;
    logic [31:0] mask;
    logic [1:0]  resp;
  } rexp_t;

  logic [15:0] aw_q[$];
  wreq_t w_q[$];
  logic [15:0] ar_q[$];
  bexp_t b_exp[$];
  rexp_t r_exp[$];
  bit fast = 1'b0;
  bit hold_in_reset = 1'b0;
  int stream_taken[NSTREAM];

  always @(posedge clk) begin
    if (rst) begin
      if (!hold_in_reset) begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
      end
      bready <= 1'b0;
      rready <= 1'b0;
      if (awready || wready || arready) begin
        $display("ERROR: register port ready during reset");
        errors++;
      end
    end else begin
      if (awvalid && awready) awvalid <= 1'b0;
      if ((!awvalid || awready) && aw_q.size() != 0 && (fast || chance(60))) begin
        awaddr  <= aw_q.pop_front();
        awvalid <= 1'b1;
      end

      if (wvalid && wready) wvalid <= 1'b0;
      if ((!wvalid || wready) && w_q.size() != 0 && (fast || chance(60))) begin
        wreq_t w;
        w = w_q.pop_front();
        wdata  <= w.data;
        wstrb  <= w.strb;
        wvalid <= 1'b1;
      end

      if (arvalid && arready) arvalid <= 1'b0;
      if ((!arvalid || arready) && ar_q.size() != 0 && (fast || chance(60))) begin
        araddr  <= ar_q.pop_front();
        arvalid <= 1'b1;
      end

      if (bvalid && bready) begin
        bexp_t e;
        if (b_exp.size() == 0) begin
          $display("ERROR: unexpected write response");
          errors++;
        end else begin
          e = b_exp.pop_front();
          if (bresp != e.resp) begin
            $display("ERROR: write response %0d, expected %0d", bresp, e.resp);
            errors++;
          end
          if (e.stream >= 0 && stream_taken[e.stream] < e.stream_count - STREAM_BUFFER) begin
            $display("ERROR: write response before stream %0d took its word", e.stream);
            errors++;
          end
        end
      end
      if (rvalid && rready) begin
        rexp_t e;
        if (r_exp.size() == 0) begin
          $display("ERROR: unexpected read response");
          errors++;
        end else begin
          e = r_exp.pop_front();
          if (rresp != e.resp || ((rdata ^ e.data) & e.mask) != 0) begin
            $display("ERROR: read %08h resp %0d, expected %08h resp %0d (mask %08h)", rdata, rresp,
                     e.data, e.resp, e.mask);
            errors++;
          end
        end
      end
      bready <= fast || chance(70);
      rready <= fast || chance(70);
    end
  end

  task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       logic [1:0] resp = OKAY, int stream = -1);
    aw_q.push_back(addr);
    w_q.push_back('{addr, data, strb});
    b_exp.push_back('{resp, stream, 0});
  endtask

  task automatic read(logic [15:0] addr, logic [31:0] data, logic [31:0] mask = 32'hFFFF_FFFF,
                      logic [1:0] resp = OKAY);
    ar_q.push_back(addr);
    r_exp.push_back('{data, mask, resp});
  endtask

  task automatic settle();
    int waited;
    waited = 0;
    while ((aw_q.size() != 0 || w_q.size() != 0 || ar_q.size() != 0 || b_exp.size() != 0 ||
            r_exp.size() != 0 || awvalid || wvalid || arvalid || out_valid != '0 ||
            stream_exp[S_SQ].size() + stream_exp[S_RQ].size() + stream_exp[S_SRQ].size() +
            stream_exp[S_CQ].size() + stream_exp[S_MPT].size() + stream_exp[S_TW_CQ].size() +
            stream_exp[S_TW_SRQ].size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) begin
      $display("ERROR: register port did not settle (%0d writes, %0d reads pending)", b_exp.size(),
               r_exp.size());
      errors++;
    end
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // stream sinks and command responder

  typedef logic [TW_W-1:0] word_t;
  word_t stream_exp[NSTREAM][$];
  bit stream_random = 1'b1;

  function automatic word_t stream_word(int s);
    case (s)
      S_SQ: return word_t'(db_sq_data);
      S_RQ: return word_t'(db_rq_data);
      S_SRQ: return word_t'(db_srq_data);
      S_CQ: return word_t'(db_cq_data);
      S_MPT: return word_t'(tw_mpt_data);
      S_TW_CQ: return word_t'(tw_cq_data);
      S_TW_SRQ: return word_t'(tw_srq_data);
      S_CMD: return word_t'({cmd_op, cmd_qpn, cmd_arg});
      default: return word_t'(keyinv_key);
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      out_ready <= '0;
      for (int s = 0; s < NSTREAM; s++) stream_taken[s] = 0;
    end else begin
      for (int s = 0; s < NSTREAM; s++) begin
        if (out_valid[s] && out_ready[s]) begin
          if (stream_exp[s].size() == 0) begin
            $display("ERROR: stream %0d: unexpected word %h", s, stream_word(s));
            errors++;
          end else begin
            word_t e;
            e = stream_exp[s].pop_front();
            if (e != stream_word(s)) begin
              $display("ERROR: stream %0d: word %h, expected %h", s, stream_word(s), e);
              errors++;
            end
          end
          stream_taken[s]++;
        end
        out_ready[s] <= !stream_random || chance(30);
      end
    end
  end

  // expect a stream word and tie the write response to it
  task automatic write_to_stream(logic [15:0] addr, logic [31:0] data, int s, word_t word);
    stream_exp[s].push_back(word);
    aw_q.push_back(addr);
    w_q.push_back('{addr, data, 4'hF});
    b_exp.push_back('{OKAY, s, stream_taken[s] + stream_exp[s].size()});
  endtask

  // ---------------------------------------------------------------------
  // expected stream words, built field by field from the header layouts

  function automatic word_t db_word(logic [2:0] kind, logic [15:0] target, logic [15:0] value,
                                    logic [1:0] arm);
    logic [DB_W-1:0] w;
    w = '0;
    w[`BSR_DB_KIND] = kind;
    w[`BSR_DB_TARGET] = target;
    w[`BSR_DB_VALUE] = value;
    w[`BSR_DB_ARM] = arm;
    return word_t'(w);
  endfunction

  function automatic word_t rq_word(logic [15:0] qpn, logic [15:0] index);
    logic [LI_W-1:0] w;
    logic [`BSR_LI_BODY_W-1:0] body;
    w = '0;
    body = '0;
    body[`BSR_LB_DB_INDEX] = index;
    w[`BSR_LI_KIND] = `BSR_LK_RQ_DB;
    w[`BSR_LI_QPN] = qpn;
    w[`BSR_LI_BODY] = body;
    return word_t'(w);
  endfunction

  function automatic word_t tw_word(logic [2:0] table_sel, logic [15:0] index, logic [255:0] data);
    logic [TW_W-1:0] w;
    w = '0;
    w[`BSR_TW_TABLE] = table_sel;
    w[`BSR_TW_INDEX] = index;
    w[`BSR_TW_DATA] = data;
    return word_t'(w);
  endfunction

  // ---------------------------------------------------------------------
  // checks

  task automatic check_reset_values();
    $display("reset values");
    foreach (regs[i]) begin
      logic [31:0] expect_value;
      expect_value = regs[i].reset;
      if (regs[i].addr == `BSR_REG_FWRX_PROD) expect_value = {16'd0, fwrx_prod};
      if (regs[i].addr == `BSR_REG_FWTX_CONS) expect_value = {16'd0, fwtx_cons};
      read(regs[i].addr, expect_value);
    end
    read(`BSR_REG_CMD_OP, 32'h0);
    for (int i = 0; i < `BSR_STAT_NUM; i++) read(`BSR_REG_STAT_BASE + 4 * i, 32'h0);
    for (int v = 0; v < `BSR_NUM_VEC; v++) read(`BSR_REG_MSIX_BASE + 16 * v + 12, 32'h1);
    settle();
    if (msix_mask !== {`BSR_NUM_VEC{1'b1}}) begin
      $display("ERROR: MSI-X mask output %h after reset", msix_mask);
      errors++;
    end
    if (cfg_enable !== 1'b0 || cfg_rec_cap !== 16'd64 || cfg_quantum !== 24'd16384 ||
        cfg_ack_coalesce !== 8'd4 || cfg_ctx_base !== 64'd0 || cfg_cc_param !== '0) begin
      $display("ERROR: configuration outputs differ from reset values");
      errors++;
    end
  endtask

  task automatic check_read_write();
    $display("read and write of every register");
    for (int round = 0; round < 4; round++) begin
      foreach (regs[i]) begin
        logic [31:0] value;
        logic [ 3:0] strb;
        value = $urandom;
        strb  = (round == 0) ? 4'hF : 4'($urandom);
        if (regs[i].access == RW) begin
          model[regs[i].addr] = strobe_merge(model[regs[i].addr], value, strb) & regs[i].mask;
          write(regs[i].addr, value, strb);
        end else if (regs[i].access == RO) begin
          write(regs[i].addr, value, strb);
        end
      end
      settle();
      foreach (regs[i]) begin
        if (regs[i].access == RW) read(regs[i].addr, model[regs[i].addr]);
        if (regs[i].access == WO) read(regs[i].addr, 32'h0);
        if (regs[i].addr inside {`BSR_REG_ID, `BSR_REG_VERSION, `BSR_REG_BUILD}) begin
          read(regs[i].addr, regs[i].reset);
        end
      end
      settle();
    end

    // configuration outputs follow the registers
    if (cfg_enable !== model[`BSR_REG_CONTROL][0] ||
        cfg_ctx_base !== {model[`BSR_REG_CTX_BASE_HI], model[`BSR_REG_CTX_BASE_LO]} ||
        cfg_resp_base !== {model[`BSR_REG_RESP_BASE_HI], model[`BSR_REG_RESP_BASE_LO]} ||
        cfg_rec_cap !== model[`BSR_REG_REC_CAP][15:0] ||
        cfg_quantum !== model[`BSR_REG_QUANTUM][23:0] ||
        cfg_ack_coalesce !== model[`BSR_REG_ACK_COALESCE][7:0] ||
        cfg_entropy_seed !== model[`BSR_REG_ENTROPY_SEED][15:0] ||
        cfg_fwrx_base !== {model[`BSR_REG_FWRX_BASE_HI], model[`BSR_REG_FWRX_BASE_LO]} ||
        cfg_fwrx_log !== model[`BSR_REG_FWRX_LOG][4:0] ||
        cfg_fwrx_cons !== model[`BSR_REG_FWRX_CONS][15:0] ||
        cfg_fwtx_base !== {model[`BSR_REG_FWTX_BASE_HI], model[`BSR_REG_FWTX_BASE_LO]} ||
        cfg_fwtx_log !== model[`BSR_REG_FWTX_LOG][4:0] ||
        cfg_fwtx_prod !== model[`BSR_REG_FWTX_PROD][15:0]) begin
      $display("ERROR: configuration outputs differ from the register model");
      errors++;
    end
    for (int i = 0; i < 16; i++) begin
      if (cfg_cc_param[32*i+:32] !== model[`BSR_REG_CC_BASE+4*i]) begin
        $display("ERROR: congestion parameter %0d output %h, expected %h", i,
                 cfg_cc_param[32*i+:32], model[`BSR_REG_CC_BASE+4*i]);
        errors++;
      end
    end

    // read-only inputs
    fwrx_prod = 16'($urandom);
    fwtx_cons = 16'($urandom);
    read(`BSR_REG_FWRX_PROD, {16'd0, fwrx_prod});
    read(`BSR_REG_FWTX_CONS, {16'd0, fwtx_cons});
    read(`BSR_REG_STATUS, {31'd0, model[`BSR_REG_CONTROL][0]});
    settle();
  endtask

  task automatic check_unmapped();
    logic [15:0] holes[$];
    $display("unmapped addresses");
    holes = '{
        16'h0014,
        16'h0018,
        16'h0040,
        16'h007C,
        16'h0090,
        16'h00FC,
        16'h0114,
        16'h01FC,
        16'h0210,
        16'h0214,
        16'h0240,
        16'h02FC,
        16'h0340,
        16'h03FC,
        16'h0488,
        16'h04FC,
        16'h05FC,
        16'h0614,
        16'h0634,
        16'h0700,
        16'h0FFC,
        16'h1408,
        16'h17FC,
        16'h8000,
        16'hFFFC
    };
    foreach (holes[i]) begin
      write(holes[i], $urandom, 4'hF, SLVERR);
      read(holes[i], 32'h0, 32'hFFFF_FFFF, SLVERR);
    end
    settle();
    foreach (regs[i]) if (regs[i].access == RW) read(regs[i].addr, model[regs[i].addr]);
    settle();
  endtask

  task automatic check_doorbells(int count);
    $display("doorbells, %0d of each kind", count);
    for (int n = 0; n < count; n++) begin
      logic [31:0] v;
      v = $urandom;
      write_to_stream(`BSR_REG_DB_SQ, v, S_SQ, db_word(`BSR_DB_SQ, v[15:0], v[31:16], 2'd0));
      v = $urandom;
      write_to_stream(`BSR_REG_DB_RQ, v, S_RQ, rq_word(v[15:0], v[31:16]));
      v = $urandom;
      write_to_stream(`BSR_REG_DB_SRQ, v, S_SRQ, db_word(`BSR_DB_SRQ, {6'd0, v[9:0]}, v[31:16], 2'd0
                      ));
      v = $urandom;
      write_to_stream(`BSR_REG_DB_CQ, v, S_CQ, db_word(
                      `BSR_DB_CQ, {4'd0, v[11:0]}, v[31:16], v[15:14]));
      v = $urandom;
      write_to_stream(`BSR_REG_DB_EQ, v, S_CQ, db_word(
                      `BSR_DB_EQ, {10'd0, v[5:0]}, v[31:16], v[15:14]));
    end
    settle();
    for (int s = 0; s < NSTREAM; s++) begin
      if (stream_exp[s].size() != 0) begin
        $display("ERROR: stream %0d: %0d words never delivered", s, stream_exp[s].size());
        errors++;
      end
    end
  endtask

  task automatic load_table_word(logic [2:0] table_sel, logic [15:0] index,
                                 output logic [255:0] data);
    for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom;
    write(`BSR_REG_TBL_SELECT, {29'd0, table_sel});
    write(`BSR_REG_TBL_INDEX, {16'd0, index});
    for (int i = 0; i < 8; i++) write(`BSR_REG_TBL_DATA0 + 4 * i, data[32*i+:32]);
    model[`BSR_REG_TBL_SELECT] = {29'd0, table_sel};
    model[`BSR_REG_TBL_INDEX]  = {16'd0, index};
    for (int i = 0; i < 8; i++) model[`BSR_REG_TBL_DATA0+4*i] = data[32*i+:32];
  endtask

  task automatic check_tables(int count);
    logic [255:0] data;
    $display("indirect table writes");
    for (int n = 0; n < count; n++) begin
      logic [15:0] index;
      index = 16'($urandom_range(0, `BSR_NUM_MR - 1));
      load_table_word(`BSR_TBL_MR, index, data);
      write_to_stream(`BSR_REG_TBL_COMMIT, $urandom, S_MPT, tw_word(`BSR_TBL_MR, index, data));
      index = 16'($urandom_range(0, `BSR_NUM_CQ - 1));
      load_table_word(`BSR_TBL_CQ, index, data);
      write_to_stream(`BSR_REG_TBL_COMMIT, $urandom, S_TW_CQ, tw_word(`BSR_TBL_CQ, index, data));
      index = 16'($urandom_range(0, `BSR_NUM_EQ - 1));
      load_table_word(`BSR_TBL_EQ, index, data);
      write_to_stream(`BSR_REG_TBL_COMMIT, $urandom, S_TW_CQ, tw_word(`BSR_TBL_EQ, index, data));
      index = 16'($urandom_range(0, `BSR_NUM_SRQ - 1));
      load_table_word(`BSR_TBL_SRQ, index, data);
      write_to_stream(`BSR_REG_TBL_COMMIT, $urandom, S_TW_SRQ, tw_word(`BSR_TBL_SRQ, index, data));
    end

    // out-of-range indices and unknown tables are refused
    load_table_word(`BSR_TBL_MR, 16'(`BSR_NUM_MR), data);
    write(`BSR_REG_TBL_COMMIT, 32'h0, 4'hF, SLVERR);
    load_table_word(`BSR_TBL_EQ, 16'(`BSR_NUM_EQ), data);
    write(`BSR_REG_TBL_COMMIT, 32'h0, 4'hF, SLVERR);
    load_table_word(`BSR_TBL_SRQ, 16'(`BSR_NUM_SRQ), data);
    write(`BSR_REG_TBL_COMMIT, 32'h0, 4'hF, SLVERR);
    load_table_word(`BSR_TBL_MSIX, 16'(`BSR_NUM_VEC), data);
    write(`BSR_REG_TBL_COMMIT, 32'h0, 4'hF, SLVERR);
    load_table_word(3'd5, 16'd0, data);
    write(`BSR_REG_TBL_COMMIT, 32'h0, 4'hF, SLVERR);
    settle();
    read(`BSR_REG_TBL_STATUS, 32'h0);
    settle();
  endtask

  task automatic check_msix();
    logic [255:0] data;
    $display("MSI-X table");
    for (int v = 0; v < `BSR_NUM_VEC; v++) begin
      for (int w = 0; w < 4; w++) begin
        logic [15:0] a;
        logic [31:0] value;
        a = `BSR_REG_MSIX_BASE + 16 * v + 4 * w;
        value = $urandom;
        write(a, value);
        msix_model[a] = (w == 3) ? {31'd0, value[0]} : value;
      end
    end

    // an entry written through the table path
    load_table_word(`BSR_TBL_MSIX, 16'd17, data);
    write(`BSR_REG_TBL_COMMIT, 32'h0);
    msix_model[`BSR_REG_MSIX_BASE+16*17+0]  = data[31:0];
    msix_model[`BSR_REG_MSIX_BASE+16*17+4]  = data[63:32];
    msix_model[`BSR_REG_MSIX_BASE+16*17+8]  = data[95:64];
    msix_model[`BSR_REG_MSIX_BASE+16*17+12] = {31'd0, data[96]};
    settle();

    for (int v = 0; v < `BSR_NUM_VEC; v++) begin
      for (int w = 0; w < 4; w++) begin
        logic [15:0] a;
        a = `BSR_REG_MSIX_BASE + 16 * v + 4 * w;
        read(a, msix_model[a]);
      end
    end
    settle();

    // engine read port, one cycle after the index
    for (int v = 0; v < `BSR_NUM_VEC; v++) begin
      logic [127:0] expect_entry;
      @(negedge clk);
      msix_index = 6'(v);
      @(negedge clk);
      for (int w = 0; w < 4; w++) begin
        expect_entry[32*w+:32] = msix_model[`BSR_REG_MSIX_BASE+16*v+4*w];
      end
      if (msix_data !== expect_entry) begin
        $display("ERROR: MSI-X port vector %0d: %h, expected %h", v, msix_data, expect_entry);
        errors++;
      end
    end
  endtask

  // The pending bits come from the completion engine and read as they are.
  task automatic check_msix_pba();
    $display("MSI-X pending bit array");
    for (int n = 0; n < 8; n++) begin
      msix_pending = (n == 0) ? 64'h0000_0000_0000_0200 : {$urandom, $urandom};
      read(`BSR_REG_MSIX_PBA_LO, msix_pending[31:0]);
      read(`BSR_REG_MSIX_PBA_HI, msix_pending[63:32]);
      write(`BSR_REG_MSIX_PBA_LO, $urandom, 4'($urandom));
      write(`BSR_REG_MSIX_PBA_HI, $urandom, 4'($urandom));
      read(`BSR_REG_MSIX_PBA_LO, msix_pending[31:0]);
      read(`BSR_REG_MSIX_PBA_HI, msix_pending[63:32]);
      settle();
    end
    msix_pending = 64'd0;

    // mask bits leave the block as they are written
    for (int v = 0; v < `BSR_NUM_VEC; v++) begin
      if (msix_mask[v] !== msix_model[`BSR_REG_MSIX_BASE+16*v+12][0]) begin
        $display("ERROR: MSI-X mask output of vector %0d is %b, expected %b", v, msix_mask[v],
                 msix_model[`BSR_REG_MSIX_BASE+16*v+12][0]);
        errors++;
      end
    end
    write(`BSR_REG_MSIX_BASE + 16 * 9 + 12, 32'h0);
    msix_model[`BSR_REG_MSIX_BASE+16*9+12] = 32'h0;
    settle();
    if (msix_mask[9] !== 1'b0) begin
      $display("ERROR: MSI-X mask output of vector 9 still set after its control write");
      errors++;
    end
    write(`BSR_REG_MSIX_BASE + 16 * 9 + 12, 32'h1);
    msix_model[`BSR_REG_MSIX_BASE+16*9+12] = 32'h1;
    settle();
    if (msix_mask[9] !== 1'b1) begin
      $display("ERROR: MSI-X mask output of vector 9 clear after its control write");
      errors++;
    end
  endtask

  task automatic check_commands();
    int waited;
    $display("QP commands");
    for (int n = 0; n < 12; n++) begin
      logic [2:0] op;
      logic [15:0] qpn;
      logic [31:0] arg;
      bit fail;
      op   = 3'($urandom_range(0, 5));
      qpn  = 16'($urandom);
      arg  = $urandom;
      fail = chance(40);
      write(`BSR_REG_CMD_QPN, {16'd0, qpn});
      write(`BSR_REG_CMD_ARG, arg);
      model[`BSR_REG_CMD_QPN] = {16'd0, qpn};
      model[`BSR_REG_CMD_ARG] = arg;
      settle();
      if (op == `BSR_CMD_NOP) begin
        write(`BSR_REG_CMD_OP, {29'd0, op});
        settle();
        read(`BSR_REG_CMD_STATUS, 32'h2);
        settle();
        continue;
      end
      if (op == `BSR_CMD_INVALIDATE_KEY) begin
        stream_exp[S_KEYINV].push_back(word_t'(arg));
      end else begin
        stream_exp[S_CMD].push_back(word_t'({op, qpn, arg}));
      end
      write(`BSR_REG_CMD_OP, {29'd0, op});
      settle();
      read(`BSR_REG_CMD_STATUS, 32'h1);
      read(`BSR_REG_STATUS, 32'h2, 32'h2);
      read(`BSR_REG_CMD_OP, {29'd0, op});

      // a second command while busy is refused
      write(`BSR_REG_CMD_OP, 32'd1, 4'hF, SLVERR);
      settle();
      read(`BSR_REG_CMD_STATUS, 32'h1);
      settle();

      // completion, once the command has been taken
      while (stream_exp[S_CMD].size() != 0 || stream_exp[S_KEYINV].size() != 0) @(posedge clk);
      repeat ($urandom_range(0, 5)) @(posedge clk);
      @(negedge clk);
      if (op == `BSR_CMD_INVALIDATE_KEY) begin
        keyinv_done = 1'b1;
        fail = 1'b0;
      end else begin
        cmd_done_valid = 1'b1;
        cmd_done_err   = fail;
      end
      @(negedge clk);
      keyinv_done = 1'b0;
      cmd_done_valid = 1'b0;
      cmd_done_err = 1'b0;
      read(`BSR_REG_CMD_STATUS, fail ? 32'h6 : 32'h2);
      settle();
    end

    // unknown opcodes are refused
    write(`BSR_REG_CMD_OP, 32'd6, 4'hF, SLVERR);
    write(`BSR_REG_CMD_OP, 32'd7, 4'hF, SLVERR);
    settle();
  endtask

  // statistics events, counted by the testbench
  bit stat_run = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < `BSR_STAT_NUM; i++) stat_model[i] = 0;
    end else begin
      for (int i = 0; i < `BSR_STAT_NUM; i++) if (stat_inc[i]) stat_model[i]++;
    end
  end

  always @(negedge clk) begin
    for (int i = 0; i < `BSR_STAT_NUM; i++) stat_inc[i] = stat_run && chance(20 + i);
  end

  task automatic check_stats();
    $display("statistics counters");
    stat_run = 1'b1;
    repeat (500) @(posedge clk);
    stat_run = 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < `BSR_STAT_NUM; i++) read(`BSR_REG_STAT_BASE + 4 * i, stat_model[i]);
    settle();

    // clear on write, with events still arriving
    stat_run = 1'b1;
    for (int i = 0; i < `BSR_STAT_NUM; i++) write(`BSR_REG_STAT_BASE + 4 * i, $urandom);
    while (b_exp.size() != 0) @(posedge clk);
    stat_run = 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < `BSR_STAT_NUM; i++) begin
      read(`BSR_REG_STAT_BASE + 4 * i, 32'h0, 32'h0);
    end
    settle();

    // clear with the counters quiet
    for (int i = 0; i < `BSR_STAT_NUM; i++) write(`BSR_REG_STAT_BASE + 4 * i, 32'h0);
    settle();
    for (int i = 0; i < `BSR_STAT_NUM; i++) begin
      stat_model[i] = 0;
      read(`BSR_REG_STAT_BASE + 4 * i, 32'h0);
    end
    settle();
  endtask

  // full-rate accesses with no backpressure
  task automatic check_rate();
    longint start;
    int writes;
    int reads;
    $display("back-to-back accesses");
    fast = 1'b1;
    stream_random = 1'b0;
    @(posedge clk);
    for (int n = 0; n < 64; n++) begin
      logic [15:0] a;
      logic [31:0] v;
      a = `BSR_REG_CC_BASE + 4 * (n % 16);
      v = $urandom;
      model[a] = v;
      write(a, v);
    end
    start  = cycle;
    writes = 0;
    while (b_exp.size() != 0) begin
      @(posedge clk);
      if (awvalid && awready) writes++;
    end
    $display("64 writes accepted in %0d cycles", cycle - start);
    if (cycle - start > 64 + 8) begin
      $display("ERROR: writes not accepted every cycle");
      errors++;
    end
    for (int n = 0; n < 64; n++) begin
      logic [15:0] a;
      a = `BSR_REG_CC_BASE + 4 * (n % 16);
      read(a, model[a]);
    end
    start = cycle;
    while (r_exp.size() != 0) @(posedge clk);
    $display("64 reads answered in %0d cycles", cycle - start);
    if (cycle - start > 64 + 8) begin
      $display("ERROR: reads not accepted every cycle");
      errors++;
    end

    // doorbells at full rate
    for (int n = 0; n < 32; n++) begin
      logic [31:0] v;
      v = $urandom;
      write_to_stream(`BSR_REG_DB_SQ, v, S_SQ, db_word(`BSR_DB_SQ, v[15:0], v[31:16], 2'd0));
    end
    start = cycle;
    while (b_exp.size() != 0) @(posedge clk);
    $display("32 doorbells accepted in %0d cycles", cycle - start);
    if (cycle - start > 32 + 8) begin
      $display("ERROR: doorbells not accepted every cycle");
      errors++;
    end
    settle();
    fast = 1'b0;
    stream_random = 1'b1;
  endtask

  task automatic reset_all(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    b_exp.delete();
    r_exp.delete();
    for (int s = 0; s < NSTREAM; s++) stream_exp[s].delete();
    model_reset();
    rst <= 1'b0;
  endtask

  initial begin
    string check_name;
    fwrx_prod = 16'h1234;
    fwtx_cons = 16'h4321;
    msix_index = 6'd0;
    msix_pending = 64'd0;
    cmd_done_valid = 1'b0;
    cmd_done_err = 1'b0;
    keyinv_done = 1'b0;
    stat_inc = '0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    build_map();
    reset_all(8);

    // rows that check the MSI-X table and pending bits alone
    if ($value$plusargs("check=%s", check_name)) begin
      if (check_name == "msix_pba") begin
        check_reset_values();
        check_msix();
        check_msix_pba();
      end else begin
        $display("ERROR: unknown check %s", check_name);
        errors++;
      end
      if (errors == 0) $display("TEST PASSED");
      else $error("TEST FAILED: %0d errors", errors);
      $finish;
    end

    check_reset_values();
    check_read_write();
    check_unmapped();
    check_doorbells(40);
    check_tables(20);
    check_msix();
    check_msix_pba();
    check_commands();
    check_stats();
    check_rate();

    // reset in the middle of accesses
    $display("reset in mid access");
    for (int n = 0; n < 8; n++) begin
      logic [31:0] v;
      v = $urandom;
      read(`BSR_REG_ID, `BSR_ID_VALUE);
      write_to_stream(`BSR_REG_DB_SQ, v, S_SQ, db_word(`BSR_DB_SQ, v[15:0], v[31:16], 2'd0));
    end
    aw_q.push_back(`BSR_REG_CC_BASE);
    repeat (6) @(posedge clk);
    reset_all(3);
    settle();
    foreach (regs[i]) if (regs[i].access == RW) read(regs[i].addr, regs[i].reset);
    settle();

    // accesses waiting in the first cycle after reset
    $display("access in the first cycle after reset");
    rst <= 1'b1;
    @(posedge clk);
    hold_in_reset = 1'b1;
    awaddr  <= `BSR_REG_CTX_BASE_LO;
    awvalid <= 1'b1;
    wdata   <= 32'hCAFE_F00D;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= `BSR_REG_ID;
    arvalid <= 1'b1;
    b_exp.push_back('{OKAY, -1, 0});
    r_exp.push_back('{`BSR_ID_VALUE, 32'hFFFF_FFFF, OKAY});
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!(awvalid && awready && wvalid && wready && arvalid && arready)) begin
      $display("ERROR: accesses not accepted in the first cycle after reset");
      errors++;
    end
    hold_in_reset = 1'b0;
    model[`BSR_REG_CTX_BASE_LO] = 32'hCAFE_F00D;
    settle();
    read(`BSR_REG_CTX_BASE_LO, 32'hCAFE_F00D);
    settle();

    // Count events from the first cycle after reset
    $display("events in the first cycle after reset");
    reset_all(3);
    stat_run = 1'b1;
    repeat (4) @(posedge clk);
    stat_run = 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < `BSR_STAT_NUM; i++) read(`BSR_REG_STAT_BASE + 4 * i, stat_model[i]);
    settle();

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
