// Formal property twins

`include "bsr_defs.vh"

module bsr_fifo_twin #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic push;
  logic pop;
  logic a_inside_reg;
  logic b_inside_reg;
  logic [COUNT_WIDTH-1:0] a_ahead_reg;
  logic [COUNT_WIDTH-1:0] b_ahead_reg;
  logic [WIDTH-1:0] a_data_reg;
  logic [WIDTH-1:0] b_data_reg;
  logic a_out;
  logic b_out;
  int held_reg;

  assign push  = s_valid && s_ready;
  assign pop   = m_valid && m_ready;
  assign a_out = pop && a_inside_reg && a_ahead_reg == 0;
  assign b_out = pop && b_inside_reg && b_ahead_reg == 0;

  // Tag A takes the next push once both tags are free, and tag B the next
  // push while A is inside, so B is always the later word of the pair.
  always_ff @(posedge clk) begin
    if (rst) begin
      a_inside_reg <= 1'b0;
      b_inside_reg <= 1'b0;
      held_reg <= 0;
    end else begin
      held_reg <= held_reg + int'(push) - int'(pop);

      if (push && !a_inside_reg && !b_inside_reg) begin
        a_inside_reg <= 1'b1;
        a_ahead_reg <= count - COUNT_WIDTH'(pop);
        a_data_reg <= s_data;
      end else if (a_out) begin
        a_inside_reg <= 1'b0;
      end else if (pop && a_inside_reg) begin
        a_ahead_reg <= a_ahead_reg - 1'b1;
      end

      if (push && a_inside_reg && !b_inside_reg) begin
        b_inside_reg <= 1'b1;
        b_ahead_reg <= count - COUNT_WIDTH'(pop);
        b_data_reg <= s_data;
      end else if (b_out) begin
        b_inside_reg <= 1'b0;
      end else if (pop && b_inside_reg) begin
        b_ahead_reg <= b_ahead_reg - 1'b1;
      end
    end
  end

  // occupancy
  t_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  t_count_held :
  assert property (@(posedge clk) disable iff (rst) int'(count) == held_reg);

  t_no_push_when_full :
  assert property (@(posedge clk) disable iff (rst) !(count == DEPTH && s_ready));

  t_valid_has_word :
  assert property (@(posedge clk) disable iff (rst) !m_valid || count != 0);

  // tagged words leave once, with their own data, in order
  t_a_data :
  assert property (@(posedge clk) disable iff (rst) a_out |-> m_data === a_data_reg);

  t_b_data :
  assert property (@(posedge clk) disable iff (rst) b_out |-> m_data === b_data_reg);

  t_b_after_a :
  assert property (@(posedge clk) disable iff (rst) b_out |-> !a_inside_reg);

  t_a_inside :
  assert property (@(posedge clk) disable iff (rst) a_inside_reg |-> a_ahead_reg < count);

  t_b_inside :
  assert property (@(posedge clk) disable iff (rst) b_inside_reg |-> b_ahead_reg < count);

endmodule

module bsr_fifo_flop_twin #(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic m_valid,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  t_valid_when_held :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));

endmodule

module bsr_arb_rr_twin #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] req,
    input logic accept,
    input logic [N-1:0] grant
);

  // grant shape
  t_onehot :
  assert property (@(posedge clk) disable iff (rst) (grant & (grant - 1'b1)) == '0);

  t_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0);

  t_work_conserving :
  assert property (@(posedge clk) disable iff (rst) req == '0 || grant != '0);

  // count accepted grants that pass over a waiting requester
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [7:0] waits_reg;

    always_ff @(posedge clk) begin
      if (rst || !req[i] || grant[i]) begin
        waits_reg <= 8'd0;
      end else if (accept && waits_reg != 8'hff) begin
        waits_reg <= waits_reg + 1'b1;
      end
    end

    t_progress :
    assert property (@(posedge clk) disable iff (rst) waits_reg < N);
  end

endmodule

module bsr_cmd_merge_twin (
    input logic clk,
    input logic rst,
    input logic s_csr_valid,
    input logic s_csr_ready,
    input logic [`BSR_CMD_W-1:0] s_csr_op,
    input logic [`BSR_QPN_W-1:0] s_csr_qpn,
    input logic [31:0] s_csr_arg,
    input logic m_csr_done_valid,
    input logic m_csr_done_err,
    input logic s_err_valid,
    input logic s_err_ready,
    input logic [`BSR_QPN_W-1:0] s_err_qpn,
    input logic m_cmd_valid,
    input logic m_cmd_ready,
    input logic [`BSR_CMD_W-1:0] m_cmd_op,
    input logic [`BSR_QPN_W-1:0] m_cmd_qpn,
    input logic [31:0] m_cmd_arg,
    input logic s_cmd_done_valid,
    input logic s_cmd_done_err
);

  logic csr_taken;
  logic err_taken;
  logic cmd_taken;
  logic open_reg;
  logic open_csr_reg;

  assign csr_taken = s_csr_valid && s_csr_ready;
  assign err_taken = s_err_valid && s_err_ready;
  assign cmd_taken = m_cmd_valid && m_cmd_ready;

  // follow the outstanding command
  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      open_csr_reg <= 1'b0;
    end else if (cmd_taken) begin
      open_reg <= 1'b1;
      open_csr_reg <= csr_taken;
    end else if (s_cmd_done_valid) begin
      open_reg <= 1'b0;
    end
  end

  t_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) !(m_cmd_valid && open_reg));

  t_done_owner :
  assert property (@(posedge clk) disable iff (rst)
                   m_csr_done_valid == (s_cmd_done_valid && open_reg && open_csr_reg));

  t_done_err :
  assert property (@(posedge clk) disable iff (rst) m_csr_done_valid |-> m_csr_done_err == s_cmd_done_err);

  // every request taken leaves as exactly one command, errors first
  t_one_source :
  assert property (@(posedge clk) disable iff (rst) !(csr_taken && err_taken));

  t_taken_issued :
  assert property (@(posedge clk) disable iff (rst) cmd_taken == (csr_taken || err_taken));

  t_err_command :
  assert property (@(posedge clk) disable iff (rst) err_taken |->
                   m_cmd_op == `BSR_CMD_ERROR && m_cmd_qpn == s_err_qpn &&
                   m_cmd_arg == {{(32 - `BSR_QPS_W) {1'b0}}, `BSR_QPS_ERR});

  t_csr_command :
  assert property (@(posedge clk) disable iff (rst) csr_taken |->
                   m_cmd_op == s_csr_op && m_cmd_qpn == s_csr_qpn && m_cmd_arg == s_csr_arg);

  t_err_first :
  assert property (@(posedge clk) disable iff (rst) s_err_valid && !open_reg && m_cmd_ready |-> s_err_ready);

endmodule

module bsr_dma_wdone_twin #(
    parameter int NWR = 6,
    parameter int TAG_W = 8,
    parameter int ID_W = 8,
    parameter int WIN_LOG2 = 10
) (
    input logic clk,
    input logic rst,
    input logic s_issue_valid,
    input logic [WIN_LOG2-1:0] s_issue_slot,
    input logic [((NWR > 1) ? $clog2(NWR) : 1)-1:0] s_issue_client,
    input logic [TAG_W-1:0] s_issue_tag,
    input logic [ID_W-1:0] s_issue_id,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [NWR-1:0] m_wr_err_valid,
    input logic [`BSR_WSEQ_W-1:0] m_wr_err_seq,
    input logic [TAG_W-1:0] m_wr_err_tag,
    input logic [NWR-1:0] s_wr_err_ready,
    input logic [`BSR_WSEQ_W-1:0] m_wr_done_seq
);

  localparam int SEQ_W = `BSR_WSEQ_W;
  localparam int CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam int NUM_ID = 1 << ID_W;

  logic b_fire;
  logic [SEQ_W-1:0] next_seq_reg;
  logic [ID_W-1:0] issue_id;
  int open_count[NUM_ID];
  logic [SEQ_W-1:0] done_seq_reg;

  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign issue_id = s_issue_id;

  // number writes in issue order and count open writes per AWID
  always_ff @(posedge clk) begin
    if (rst) begin
      next_seq_reg <= '0;
      done_seq_reg <= '0;
      for (int id = 0; id < NUM_ID; id++) open_count[id] <= 0;
    end else begin
      if (s_issue_valid) begin
        next_seq_reg <= next_seq_reg + 1'b1;
      end
      for (int id = 0; id < NUM_ID; id++) begin
        open_count[id] <= open_count[id] + int'(s_issue_valid && issue_id == id) -
            int'(b_fire && m_axi_bid == id);
      end
      done_seq_reg <= m_wr_done_seq;
    end
  end

  // The writer numbers writes in window slots, and B answers open writes only.
  t_issue_numbered :
  assert property (@(posedge clk) disable iff (rst)
                   s_issue_valid |-> s_issue_slot == next_seq_reg[WIN_LOG2-1:0]);

  t_b_open :
  assert property (@(posedge clk) disable iff (rst) b_fire |-> open_count[m_axi_bid] != 0);

  // follow one write at a time, the next issued once the last is passed
  logic picked_reg;
  logic answered_reg;
  logic failed_reg;
  logic error_taken_reg;
  logic [SEQ_W-1:0] seq_reg;
  logic [CLIENT_W-1:0] client_reg;
  logic [TAG_W-1:0] tag_reg;
  logic [ID_W-1:0] id_reg;
  int ahead_reg;
  logic [2:0] ready_age_reg;
  logic id_b;
  logic picked_b;
  logic picked_error;
  logic passed;
  logic complete;

  assign id_b = b_fire && m_axi_bid == id_reg;
  assign picked_b = picked_reg && !answered_reg && id_b && ahead_reg == 0;
  assign picked_error = picked_reg && failed_reg && !error_taken_reg && |m_wr_err_valid &&
      m_wr_err_seq == seq_reg;
  assign passed = picked_reg && done_seq_reg == seq_reg && m_wr_done_seq != seq_reg;
  assign complete = answered_reg && (!failed_reg || error_taken_reg);

  always_ff @(posedge clk) begin
    if (rst) begin
      picked_reg <= 1'b0;
      answered_reg <= 1'b0;
      failed_reg <= 1'b0;
      error_taken_reg <= 1'b0;
      ready_age_reg <= '0;
      ahead_reg <= 0;
    end else if (!picked_reg || passed) begin
      picked_reg <= s_issue_valid;
      answered_reg <= 1'b0;
      failed_reg <= 1'b0;
      error_taken_reg <= 1'b0;
      ready_age_reg <= '0;
      seq_reg <= next_seq_reg;
      client_reg <= s_issue_client;
      tag_reg <= s_issue_tag;
      id_reg <= issue_id;
      ahead_reg <= open_count[issue_id] - int'(b_fire && m_axi_bid == issue_id);
    end else begin
      if (id_b && ahead_reg != 0) begin
        ahead_reg <= ahead_reg - 1;
      end
      if (picked_b) begin
        answered_reg <= 1'b1;
        failed_reg <= m_axi_bresp[1];
      end
      if (picked_error && |(m_wr_err_valid & s_wr_err_ready)) begin
        error_taken_reg <= 1'b1;
      end
      if (m_wr_done_seq == seq_reg && complete && ready_age_reg != 3'd7) begin
        ready_age_reg <= ready_age_reg + 1'b1;
      end
    end
  end

  t_done_after_complete :
  assert property (@(posedge clk) disable iff (rst) passed |-> complete);

  t_error_owner :
  assert property (@(posedge clk) disable iff (rst) picked_error |->
                   m_wr_err_valid == NWR'(1) << client_reg && m_wr_err_tag == tag_reg);

  t_error_answered :
  assert property (@(posedge clk) disable iff (rst)
                   picked_reg && |m_wr_err_valid && m_wr_err_seq == seq_reg |-> answered_reg && failed_reg);

  t_done_moves :
  assert property (@(posedge clk) disable iff (rst) ready_age_reg < 3);

endmodule

module bsr_qpc_pins_twin #(
    parameter int SLOTS = 1024,
    parameter int SLOT_BITS = 10,
    parameter int PIN_W = 8,
    parameter int RELEASERS = 6
) (
    input logic clk,
    input logic rst,
    input logic net_pin,
    input logic [SLOT_BITS-1:0] net_pin_slot,
    input logic local_pin,
    input logic [SLOT_BITS-1:0] local_pin_slot,
    input logic [RELEASERS-1:0] s_pin_valid,
    input logic [RELEASERS-1:0] s_pin_ready,
    input logic [RELEASERS*`BSR_SLOT_W-1:0] s_pin_slot,
    input logic [SLOTS-1:0] pinned
);

  localparam int SLOT_W = `BSR_SLOT_W;
  localparam int EVENTS = RELEASERS + 2;

  // The events of a cycle are the releases taken and the two pin inputs.
  // Pins count at once and releases one cycle after their handshake, so a
  // slot's count is its held pins plus the releases still landing.
  int held_reg[SLOTS];
  logic [SLOT_BITS-1:0] event_slot[EVENTS];
  int event_step[EVENTS];
  logic [SLOT_BITS-1:0] last_slot_reg[EVENTS];
  logic [EVENTS-1:0] last_valid_reg;
  logic [EVENTS-1:0] last_release_reg;
  logic [SLOT_BITS-1:0] older_slot_reg[RELEASERS];
  logic [RELEASERS-1:0] older_release_reg;
  logic over_ask;
  logic pin_wrong;
  logic underflow;
  int releases;

  always_comb begin
    for (int r = 0; r < RELEASERS; r++) begin
      event_slot[r] = s_pin_slot[r*SLOT_W+:SLOT_BITS];
      event_step[r] = (s_pin_valid[r] && s_pin_ready[r]) ? -1 : 0;
    end
    event_slot[RELEASERS] = net_pin_slot;
    event_step[RELEASERS] = net_pin ? 1 : 0;
    event_slot[RELEASERS+1] = local_pin_slot;
    event_step[RELEASERS+1] = local_pin ? 1 : 0;
  end

  // A releaser asks only for pins it holds.
  always_comb begin
    over_ask = 1'b0;
    releases = 0;
    for (int r = 0; r < RELEASERS; r++) begin
      int asked;
      asked = 0;
      for (int q = 0; q < RELEASERS; q++) begin
        if (s_pin_valid[q] && event_slot[q] == event_slot[r]) asked++;
      end
      if (s_pin_valid[r] && asked > held_reg[event_slot[r]]) over_ask = 1'b1;
      if (s_pin_valid[r] && s_pin_ready[r]) releases++;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) begin
        held_reg[s] <= 0;
      end
      last_valid_reg <= '0;
      last_release_reg <= '0;
      older_release_reg <= '0;
    end else begin
      for (int r = 0; r < RELEASERS; r++) begin
        older_slot_reg[r] <= last_slot_reg[r];
        older_release_reg[r] <= last_release_reg[r];
      end
      for (int e = 0; e < EVENTS; e++) begin
        int step;
        step = 0;
        for (int f = 0; f < EVENTS; f++) begin
          if (event_slot[f] == event_slot[e]) step += event_step[f];
        end
        if (event_step[e] != 0) held_reg[event_slot[e]] <= held_reg[event_slot[e]] + step;
        last_slot_reg[e] <= event_slot[e];
        last_valid_reg[e] <= event_step[e] != 0;
        last_release_reg[e] <= event_step[e] < 0;
      end
    end
  end

  // Compare every slot touched in the last cycle and every slot whose release
  // landed in this one.
  function automatic logic slot_wrong(logic [SLOT_BITS-1:0] slot);
    int landing;
    landing = 0;
    for (int f = 0; f < RELEASERS; f++) begin
      if (last_release_reg[f] && last_slot_reg[f] == slot) landing++;
    end
    return pinned[slot] != (held_reg[slot] + landing != 0);
  endfunction

  always_comb begin
    pin_wrong = 1'b0;
    underflow = 1'b0;
    for (int e = 0; e < EVENTS; e++) begin
      if (last_valid_reg[e] && slot_wrong(last_slot_reg[e])) pin_wrong = 1'b1;
      if (last_valid_reg[e] && held_reg[last_slot_reg[e]] < 0) underflow = 1'b1;
    end
    for (int r = 0; r < RELEASERS; r++) begin
      if (older_release_reg[r] && slot_wrong(older_slot_reg[r])) pin_wrong = 1'b1;
    end
  end

  t_release_held :
  assert property (@(posedge clk) disable iff (rst) !over_ask);

  t_two_releases :
  assert property (@(posedge clk) disable iff (rst) releases <= 2);

  t_no_underflow :
  assert property (@(posedge clk) disable iff (rst) !underflow);

  t_count_matches :
  assert property (@(posedge clk) disable iff (rst) !pin_wrong);

endmodule

bind bsr_fifo bsr_fifo_twin #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_twin (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_fifo bsr_fifo_flop_twin #(
    .DEPTH(DEPTH)
) u_bsr_fifo_flop_twin (
    .clk(clk),
    .rst(rst),
    .m_valid(m_valid),
    .count(count)
);

bind bsr_fifo_ram bsr_fifo_twin #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_twin (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_fifo_packed bsr_fifo_twin #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_twin (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_arb_rr bsr_arb_rr_twin #(
    .N(N)
) u_bsr_arb_rr_twin (
    .clk(clk),
    .rst(rst),
    .req(req),
    .accept(accept),
    .grant(grant)
);

bind bsr_cmd_merge bsr_cmd_merge_twin u_bsr_cmd_merge_twin (
    .clk(clk),
    .rst(rst),
    .s_csr_valid(s_csr_valid),
    .s_csr_ready(s_csr_ready),
    .s_csr_op(s_csr_op),
    .s_csr_qpn(s_csr_qpn),
    .s_csr_arg(s_csr_arg),
    .m_csr_done_valid(m_csr_done_valid),
    .m_csr_done_err(m_csr_done_err),
    .s_err_valid(s_err_valid),
    .s_err_ready(s_err_ready),
    .s_err_qpn(s_err_qpn),
    .m_cmd_valid(m_cmd_valid),
    .m_cmd_ready(m_cmd_ready),
    .m_cmd_op(m_cmd_op),
    .m_cmd_qpn(m_cmd_qpn),
    .m_cmd_arg(m_cmd_arg),
    .s_cmd_done_valid(s_cmd_done_valid),
    .s_cmd_done_err(s_cmd_done_err)
);

bind bsr_dma_wdone bsr_dma_wdone_twin #(
    .NWR(NWR),
    .TAG_W(TAG_W),
    .ID_W(ID_W),
    .WIN_LOG2(WIN_LOG2)
) u_bsr_dma_wdone_twin (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_slot(s_issue_slot),
    .s_issue_client(s_issue_client),
    .s_issue_tag(s_issue_tag),
    .s_issue_id(s_issue_id),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_wr_err_valid(m_wr_err_valid),
    .m_wr_err_seq(m_wr_err_seq),
    .m_wr_err_tag(m_wr_err_tag),
    .s_wr_err_ready(s_wr_err_ready),
    .m_wr_done_seq(m_wr_done_seq)
);

bind bsr_qpc_pins bsr_qpc_pins_twin #(
    .SLOTS(SLOTS),
    .SLOT_BITS(SLOT_BITS),
    .PIN_W(PIN_W),
    .RELEASERS(RELEASERS)
) u_bsr_qpc_pins_twin (
    .clk(clk),
    .rst(rst),
    .net_pin(net_pin),
    .net_pin_slot(net_pin_slot),
    .local_pin(local_pin),
    .local_pin_slot(local_pin_slot),
    .s_pin_valid(s_pin_valid),
    .s_pin_ready(s_pin_ready),
    .s_pin_slot(s_pin_slot),
    .pinned(pinned)
);
