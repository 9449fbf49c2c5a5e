// Requester transmit resend prefetch

`include "bsr_defs.vh"

module bsr_req_tx_prefetch #(
    parameter PKT_W = 566,
    parameter PF_W  = 245,
    parameter DQ_W  = 8
) (
    input wire clk,
    input wire rst,

    // requests from the item pipeline
    input  wire            s_prefetch_valid,
    output wire            s_prefetch_ready,
    input  wire [PF_W-1:0] s_prefetch_data,

    input wire                   gen_wr_en,
    input wire [`BSR_SLOT_W-1:0] gen_wr_slot,

    // packet record toward the payload stage input
    output wire                           m_pkt_valid,
    input  wire                           m_pkt_ready,
    output reg  [              PKT_W-1:0] m_pkt_data,
    output wire [`BSR_TXS_PF_INDEX_W-1:0] m_pkt_index,

    // resend candidate at the payload stage input
    input  wire                         cand_valid,
    input  wire [      `BSR_SLOT_W-1:0] cand_slot,
    input  wire [   `BSR_TXS_GEN_W-1:0] cand_gen,
    input  wire [      `BSR_ADDR_W-1:0] cand_va,
    input  wire [    `BSR_PKTLEN_W-1:0] cand_len,
    input  wire [       `BSR_KEY_W-1:0] cand_lkey,
    input  wire [        `BSR_PD_W-1:0] cand_pd,
    input  wire                         cand_err,
    output wire                         patch_go,
    output wire [             DQ_W-1:0] patch_desc,
    output wire [`BSR_TXS_PAYOFF_W-1:0] patch_payoff,

    // descriptor taken by a prefetch record
    input wire                           issue_valid,
    input wire [`BSR_TXS_PF_INDEX_W-1:0] issue_index,
    input wire [               DQ_W-1:0] issue_desc,
    input wire [  `BSR_TXS_PAYOFF_W-1:0] issue_payoff,

    // descriptor taken by any other packet or marker
    input wire plain_valid,

    // queue head
    input  wire [DQ_W-1:0] head_desc,
    output wire            head_pending,
    output wire            head_kill,
    input  wire            head_drop
);

  // packet record fields
  localparam PK_PIN_REL = 2;
  localparam PK_SLOT = 3;
  localparam PK_GEN = 13;
  localparam PK_LADDR = 31;
  localparam PK_LKEY = 95;
  localparam PK_PD = 127;
  localparam PK_PH = 151;
  localparam PK_PF = 563;

  // request fields
  localparam PF_SLOT = 0;
  localparam PF_GEN = 10;
  localparam PF_QPN = 18;
  localparam PF_PD = 34;
  localparam PF_PSN = 58;
  localparam PF_LADDR = 82;
  localparam PF_LKEY = 146;
  localparam PF_LEN = 178;
  localparam PF_OFFSET = 210;
  localparam PF_PMTU = 242;

  // entry states
  localparam INDEX_W = `BSR_TXS_PF_INDEX_W;
  localparam NUM_PF = 1 << INDEX_W;
  localparam [2:0] PS_FREE = 3'd0;
  localparam [2:0] PS_CALC = 3'd1;
  localparam [2:0] PS_FORM = 3'd2;
  localparam [2:0] PS_READY = 3'd3;
  localparam [2:0] PS_SENT = 3'd4;
  localparam [2:0] PS_ISSUED = 3'd5;

  localparam DQ_DEPTH = 1 << DQ_W;

  integer i;

  function [12:0] pmtu_bytes;
    input [2:0] code;
    begin
      case (code)
        `BSR_PMTU_512: pmtu_bytes = 13'd512;
        `BSR_PMTU_1024: pmtu_bytes = 13'd1024;
        `BSR_PMTU_2048: pmtu_bytes = 13'd2048;
        `BSR_PMTU_4096: pmtu_bytes = 13'd4096;
        default: pmtu_bytes = 13'd256;
      endcase
    end
  endfunction

  // entries
  reg [2:0] state_reg[0:NUM_PF-1];
  reg kill_reg[0:NUM_PF-1];
  reg [`BSR_SLOT_W-1:0] slot_reg[0:NUM_PF-1];
  reg [7:0] gen_reg[0:NUM_PF-1];
  reg [`BSR_QPN_W-1:0] qpn_reg[0:NUM_PF-1];
  reg [`BSR_PD_W-1:0] pd_reg[0:NUM_PF-1];
  reg [`BSR_PSN_W-1:0] psn_reg[0:NUM_PF-1];
  reg [`BSR_KEY_W-1:0] lkey_reg[0:NUM_PF-1];
  reg [`BSR_ADDR_W-1:0] va_reg[0:NUM_PF-1];
  reg [12:0] pay_len_reg[0:NUM_PF-1];
  reg [DQ_W-1:0] desc_reg[0:NUM_PF-1];
  reg [16:0] payoff_reg[0:NUM_PF-1];

  // address and length stages, shared because one entry is taken per cycle
  reg [`BSR_ADDR_W-1:0] laddr_reg;
  reg [`BSR_LEN_W-1:0] len_reg;
  reg [`BSR_LEN_W-1:0] offset_reg;
  reg [2:0] pmtu_reg;
  reg [31:0] form_high_reg;
  reg [32:0] addr_low_reg;
  reg [`BSR_LEN_W-1:0] left_reg;
  reg [2:0] form_pmtu_reg;

  // descriptor flags, one per queue place
  reg desc_pending_reg[0:DQ_DEPTH-1];
  reg desc_kill_reg[0:DQ_DEPTH-1];

  assign head_pending = desc_pending_reg[head_desc];
  assign head_kill = desc_kill_reg[head_desc];

  // pick a free entry and a ready one
  reg free_any;
  reg [INDEX_W-1:0] free_index;
  reg ready_any;
  reg [INDEX_W-1:0] ready_index;
  always @(*) begin
    free_any = 1'b0;
    free_index = {INDEX_W{1'b0}};
    ready_any = 1'b0;
    ready_index = {INDEX_W{1'b0}};
    for (i = NUM_PF - 1; i >= 0; i = i - 1) begin
      if (state_reg[i] == PS_FREE) begin
        free_any   = 1'b1;
        free_index = i[INDEX_W-1:0];
      end
      if (state_reg[i] == PS_READY) begin
        ready_any   = 1'b1;
        ready_index = i[INDEX_W-1:0];
      end
    end
  end

  // keep the offered entry while the payload stage refuses it
  reg hold_reg;
  reg [INDEX_W-1:0] hold_index_reg;
  wire [INDEX_W-1:0] offer_index = hold_reg ? hold_index_reg : ready_index;

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= ready_any && !m_pkt_ready;
      hold_index_reg <= offer_index;
    end
  end

  assign s_prefetch_ready = free_any;
  assign m_pkt_valid = ready_any;
  assign m_pkt_index = offer_index;

  // form the record of the offered entry
  reg [`BSR_PH_W-1:0] header;
  always @(*) begin
    header = {`BSR_PH_W{1'b0}};
    header[`BSR_PH_PSN] = psn_reg[offer_index];
    header[`BSR_PH_QPN] = {8'd0, qpn_reg[offer_index]};
    header[`BSR_PH_PAYLEN] = pay_len_reg[offer_index];

    m_pkt_data = {PKT_W{1'b0}};
    m_pkt_data[PK_PIN_REL] = 1'b1;
    m_pkt_data[PK_SLOT+:`BSR_SLOT_W] = slot_reg[offer_index];
    m_pkt_data[PK_GEN+:8] = gen_reg[offer_index];
    m_pkt_data[PK_LADDR+:`BSR_ADDR_W] = va_reg[offer_index];
    m_pkt_data[PK_LKEY+:`BSR_KEY_W] = lkey_reg[offer_index];
    m_pkt_data[PK_PD+:`BSR_PD_W] = pd_reg[offer_index];
    m_pkt_data[PK_PH+:`BSR_PH_W] = header;
    m_pkt_data[PK_PF] = 1'b1;
  end

  // entry named by a resend candidate, compared per entry to keep the
  // payload stage's issue decision shallow
  reg [NUM_PF-1:0] match_hit;
  reg [NUM_PF-1:0] match_ok;
  reg match_any;
  reg [INDEX_W-1:0] match_index;
  always @(*) begin
    match_any   = 1'b0;
    match_index = {INDEX_W{1'b0}};
    for (i = NUM_PF - 1; i >= 0; i = i - 1) begin
      match_hit[i] = state_reg[i] != PS_FREE && slot_reg[i] == cand_slot && gen_reg[i] == cand_gen;
      match_ok[i] = state_reg[i] == PS_ISSUED && !kill_reg[i] && va_reg[i] == cand_va &&
          pay_len_reg[i] == cand_len && lkey_reg[i] == cand_lkey && pd_reg[i] == cand_pd;
      if (match_hit[i]) begin
        match_any   = 1'b1;
        match_index = i[INDEX_W-1:0];
      end
    end
  end

  assign patch_go = cand_valid && !cand_err && |(match_hit & match_ok);
  assign patch_desc = desc_reg[match_index];
  assign patch_payoff = payoff_reg[match_index];

  // drop causes
  reg [NUM_PF-1:0] kill_now;
  reg [NUM_PF-1:0] issue_now;
  reg [NUM_PF-1:0] patch_now;
  always @(*) begin
    for (i = 0; i < NUM_PF; i = i + 1) begin
      kill_now[i] = state_reg[i] != PS_FREE &&
          ((gen_wr_en && gen_wr_slot == slot_reg[i]) ||
           (cand_valid && match_any && !patch_go && match_index == i[INDEX_W-1:0]) ||
           (head_drop && state_reg[i] == PS_ISSUED && desc_reg[i] == head_desc));
      issue_now[i] = issue_valid && issue_index == i[INDEX_W-1:0];
      patch_now[i] = patch_go && match_index == i[INDEX_W-1:0];
    end
  end

  // entry states
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_PF; i = i + 1) begin
        state_reg[i] <= PS_FREE;
        kill_reg[i]  <= 1'b0;
      end
    end else begin
      for (i = 0; i < NUM_PF; i = i + 1) begin
        case (state_reg[i])
          PS_FREE: begin
            if (s_prefetch_valid && free_index == i[INDEX_W-1:0]) begin
              state_reg[i] <= PS_CALC;
              kill_reg[i]  <= 1'b0;
            end
          end
          PS_CALC: begin
            state_reg[i] <= PS_FORM;
            kill_reg[i]  <= kill_reg[i] || kill_now[i];
          end
          PS_FORM: begin
            state_reg[i] <= PS_READY;
            kill_reg[i]  <= kill_reg[i] || kill_now[i];
          end
          PS_READY: begin
            if (m_pkt_ready && offer_index == i[INDEX_W-1:0]) begin
              state_reg[i] <= PS_SENT;
            end
            kill_reg[i] <= kill_reg[i] || kill_now[i];
          end
          PS_SENT: begin
            if (issue_now[i]) begin
              state_reg[i] <= (kill_reg[i] || kill_now[i]) ? PS_FREE : PS_ISSUED;
            end
            kill_reg[i] <= kill_reg[i] || kill_now[i];
          end
          default: begin
            if (patch_now[i] || kill_now[i]) begin
              state_reg[i] <= PS_FREE;
            end
          end
        endcase
      end
    end
  end

  // descriptor flags
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < DQ_DEPTH; i = i + 1) begin
        desc_pending_reg[i] <= 1'b0;
        desc_kill_reg[i] <= 1'b0;
      end
    end else begin
      if (issue_valid) begin
        desc_pending_reg[issue_desc] <= !kill_reg[issue_index] && !kill_now[issue_index];
        desc_kill_reg[issue_desc] <= kill_reg[issue_index] || kill_now[issue_index];
      end

      // Clear the flags of a place that a plain descriptor takes. A killed
      // prefetch leaves its kill flag set after the head voids it, and the
      // next packet queued in that place would otherwise be voided too.
      if (plain_valid) begin
        desc_pending_reg[issue_desc] <= 1'b0;
        desc_kill_reg[issue_desc] <= 1'b0;
      end
      for (i = 0; i < NUM_PF; i = i + 1) begin
        if (state_reg[i] == PS_ISSUED && (patch_now[i] || kill_now[i])) begin
          desc_pending_reg[desc_reg[i]] <= 1'b0;
          if (!patch_now[i]) begin
            desc_kill_reg[desc_reg[i]] <= 1'b1;
          end
        end
      end
    end
  end

  // entry contents carry no control state
  always @(posedge clk) begin
    if (s_prefetch_valid && free_any) begin
      laddr_reg  <= s_prefetch_data[PF_LADDR+:`BSR_ADDR_W];
      len_reg    <= s_prefetch_data[PF_LEN+:`BSR_LEN_W];
      offset_reg <= s_prefetch_data[PF_OFFSET+:`BSR_LEN_W];
      pmtu_reg   <= s_prefetch_data[PF_PMTU+:3];
    end

    // remaining length and low address of the entry in PS_CALC
    left_reg <= len_reg - offset_reg;
    addr_low_reg <= {1'b0, laddr_reg[31:0]} + {1'b0, offset_reg};
    form_high_reg <= laddr_reg[63:32];
    form_pmtu_reg <= pmtu_reg;

    for (i = 0; i < NUM_PF; i = i + 1) begin
      if (state_reg[i] == PS_FREE && s_prefetch_valid && free_index == i[INDEX_W-1:0]) begin
        slot_reg[i] <= s_prefetch_data[PF_SLOT+:`BSR_SLOT_W];
        gen_reg[i]  <= s_prefetch_data[PF_GEN+:8];
        qpn_reg[i]  <= s_prefetch_data[PF_QPN+:`BSR_QPN_W];
        pd_reg[i]   <= s_prefetch_data[PF_PD+:`BSR_PD_W];
        psn_reg[i]  <= s_prefetch_data[PF_PSN+:`BSR_PSN_W];
        lkey_reg[i] <= s_prefetch_data[PF_LKEY+:`BSR_KEY_W];
      end

      // packet address and length of the entry in PS_FORM
      if (state_reg[i] == PS_FORM) begin
        va_reg[i] <= {form_high_reg + {31'd0, addr_low_reg[32]}, addr_low_reg[31:0]};
        pay_len_reg[i] <= (left_reg > {19'd0, pmtu_bytes(
            form_pmtu_reg
        )}) ? pmtu_bytes(
            form_pmtu_reg
        ) : left_reg[12:0];
      end

      if (issue_now[i]) begin
        desc_reg[i]   <= issue_desc;
        payoff_reg[i] <= issue_payoff;
      end
    end
  end

endmodule
