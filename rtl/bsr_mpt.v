// Memory protection and translation

`include "bsr_defs.vh"

module bsr_mpt (
    input wire clk,
    input wire rst,

    // memory region table writes
    input  wire                 s_tw_valid,
    output wire                 s_tw_ready,
    input  wire [`BSR_TW_W-1:0] s_tw_data,

    // check ports, 0 transmit and 1 receive
    input wire [`BSR_MPT_PORTS-1:0] s_mchk_valid,
    output wire [`BSR_MPT_PORTS-1:0] s_mchk_ready,
    input wire [2*`BSR_KEY_W-1:0] s_mchk_key,
    input wire [2*`BSR_PD_W-1:0] s_mchk_pd,
    input wire [2*`BSR_ACC_W-1:0] s_mchk_access,
    input wire [2*`BSR_ADDR_W-1:0] s_mchk_va,
    input wire [2*`BSR_LEN_W-1:0] s_mchk_len,
    input wire [2*`BSR_QPN_W-1:0] s_mchk_qpn,
    input wire [`BSR_MPT_PORTS*`BSR_MPT_TAG_W-1:0] s_mchk_tag,

    output wire [`BSR_MPT_PORTS-1:0] m_mres_valid,
    input wire [`BSR_MPT_PORTS-1:0] m_mres_ready,
    output wire [2*`BSR_MCHK_W-1:0] m_mres_status,
    output wire [2*`BSR_ADDR_W-1:0] m_mres_iova,
    output wire [`BSR_MPT_PORTS*`BSR_PAGE_LEFT_W-1:0] m_mres_page_left,
    output wire [2*`BSR_QPN_W-1:0] m_mres_qpn,
    output wire [`BSR_MPT_PORTS*`BSR_MPT_TAG_W-1:0] m_mres_tag,

    // page-list reads, host read client 4
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,

    input wire                      s_rd_valid,
    input wire [   `BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire                      s_rd_last,
    input wire                      s_rd_err,

    // key invalidation
    input  wire                  s_keyinv_valid,
    output wire                  s_keyinv_ready,
    input  wire [`BSR_KEY_W-1:0] s_keyinv_key,
    output wire                  m_keyinv_done,

    // host write numbers
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam MR_W = `BSR_MR_W;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam ENTRY_W = 256;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam [`BSR_PKTLEN_W-1:0] LIST_ENTRY_BYTES = 8;

  // invalidation states
  localparam [2:0] INV_IDLE = 3'd0;
  localparam [2:0] INV_READ = 3'd1;
  localparam [2:0] INV_CLEAR = 3'd2;
  localparam [2:0] INV_DRAIN = 3'd3;
  localparam [2:0] INV_PURGE = 3'd4;
  localparam [2:0] INV_WRITES = 3'd5;
  localparam [2:0] INV_SWEEP = 3'd6;

  reg [2:0] inv_state_reg;
  reg [2:0] inv_state_next;
  reg [`BSR_KEY_W-1:0] inv_key_reg;
  reg [SEQ_W-1:0] inv_seq_reg;
  reg epoch_reg;
  reg keyinv_done_reg;
  reg inv_valid_reg;

  wire [1:0] table_rd;
  wire [2*MR_W-1:0] table_rd_index;
  wire [2*ENTRY_W-1:0] ram_rd_data;
  reg [2*ENTRY_W-1:0] table_rd_data;
  wire [3:0] epoch_empty;

  // table writes and the invalidation's own access take the table for a cycle
  wire inv_table = (inv_state_reg == INV_READ) || (inv_state_reg == INV_CLEAR);
  wire tw_fire = s_tw_valid && s_tw_ready;
  wire tw_is_mr = s_tw_data[`BSR_TW_TABLE] == `BSR_TBL_MR;
  wire port_hold = s_tw_valid || inv_table;
  wire [15:0] tw_index_field = s_tw_data[`BSR_TW_INDEX];
  wire [MR_W-1:0] tw_index = tw_index_field[MR_W-1:0];

  assign s_tw_ready = !rst && !inv_table;

  // clear the entry only when the key names it
  wire [MR_W-1:0] inv_index = inv_key_reg[8+:MR_W];
  wire [ENTRY_W-1:0] inv_entry = ram_rd_data[0+:ENTRY_W];
  wire inv_match = inv_valid_reg && (inv_key_reg[31:20] == 12'd0) &&
      (inv_key_reg[7:0] == inv_entry[`BSR_MRE_TAG]);
  wire inv_clear = (inv_state_reg == INV_CLEAR) && inv_match;
  wire table_write = (tw_fire && tw_is_mr) || inv_clear;
  wire [MR_W-1:0] write_index = inv_clear ? inv_index : tw_index;
  wire [ENTRY_W-1:0] write_data = inv_clear ? {ENTRY_W{1'b0}} : s_tw_data[`BSR_TW_DATA];

  // Valid bits live in flops because reset must clear them, and the RAM
  // copies are not reset.
  reg [`BSR_NUM_MR-1:0] mr_valid_reg;
  reg [1:0] rd_valid_bit_reg;

  always @(posedge clk) begin
    if (rst) begin
      mr_valid_reg <= {`BSR_NUM_MR{1'b0}};
    end else if (table_write) begin
      mr_valid_reg[write_index] <= !inv_clear && write_data[`BSR_MRE_VALID];
    end
  end

  always @(posedge clk) begin
    rd_valid_bit_reg[0] <= mr_valid_reg[table_rd_index[0+:MR_W]];
    rd_valid_bit_reg[1] <= mr_valid_reg[table_rd_index[MR_W+:MR_W]];
    inv_valid_reg <= mr_valid_reg[inv_index];
  end

  // key table, one copy per port
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_table
      wire inv_read = (port == 0) && (inv_state_reg == INV_READ);
      wire [MR_W-1:0] read_index = inv_read ? inv_index : table_rd_index[port*MR_W+:MR_W];

      bsr_ram_sp #(
          .DEPTH(`BSR_NUM_MR),
          .WIDTH(ENTRY_W)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .en(table_write || table_rd[port] || inv_read),
          .wr_en(table_write),
          .addr(table_write ? write_index : read_index),
          .wr_data(write_data),
          .rd_data(ram_rd_data[port*ENTRY_W+:ENTRY_W])
      );

      // replace the stored valid bit with the flop copy
      always @(*) begin
        table_rd_data[port*ENTRY_W+:ENTRY_W] = ram_rd_data[port*ENTRY_W+:ENTRY_W];
        table_rd_data[port*ENTRY_W+`BSR_MRE_VALID] = rd_valid_bit_reg[port];
      end
    end
  endgenerate

  // check ports
  wire [1:0] fetch_valid;
  wire [1:0] fetch_ready;
  wire [2*ADDR_W-1:0] fetch_addr;
  wire [2*SLOT_W-1:0] fetch_slot;
  wire purge_valid = inv_state_reg == INV_PURGE;
  wire [1:0] purge_busy;

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      bsr_mpt_port #(
          .SLOTS (SLOTS),
          .SLOT_W(SLOT_W)
      ) u_port (
          .clk(clk),
          .rst(rst),
          .s_mchk_valid(s_mchk_valid[port]),
          .s_mchk_ready(s_mchk_ready[port]),
          .s_mchk_key(s_mchk_key[port*`BSR_KEY_W+:`BSR_KEY_W]),
          .s_mchk_pd(s_mchk_pd[port*`BSR_PD_W+:`BSR_PD_W]),
          .s_mchk_access(s_mchk_access[port*`BSR_ACC_W+:`BSR_ACC_W]),
          .s_mchk_va(s_mchk_va[port*ADDR_W+:ADDR_W]),
          .s_mchk_len(s_mchk_len[port*`BSR_LEN_W+:`BSR_LEN_W]),
          .s_mchk_qpn(s_mchk_qpn[port*`BSR_QPN_W+:`BSR_QPN_W]),
          .s_mchk_tag(s_mchk_tag[port*8+:8]),
          .m_mres_valid(m_mres_valid[port]),
          .m_mres_ready(m_mres_ready[port]),
          .m_mres_status(m_mres_status[port*`BSR_MCHK_W+:`BSR_MCHK_W]),
          .m_mres_iova(m_mres_iova[port*ADDR_W+:ADDR_W]),
          .m_mres_page_left(m_mres_page_left[port*22+:22]),
          .m_mres_qpn(m_mres_qpn[port*`BSR_QPN_W+:`BSR_QPN_W]),
          .m_mres_tag(m_mres_tag[port*8+:8]),
          .table_rd(table_rd[port]),
          .table_rd_index(table_rd_index[port*MR_W+:MR_W]),
          .table_rd_data(table_rd_data[port*ENTRY_W+:ENTRY_W]),
          .hold(port_hold),
          .epoch(epoch_reg),
          .epoch_empty(epoch_empty[port*2+:2]),
          .purge_valid(purge_valid),
          .purge_region(inv_index),
          .purge_busy(purge_busy[port]),
          .m_fetch_valid(fetch_valid[port]),
          .m_fetch_ready(fetch_ready[port]),
          .m_fetch_addr(fetch_addr[port*ADDR_W+:ADDR_W]),
          .m_fetch_slot(fetch_slot[port*SLOT_W+:SLOT_W]),
          .s_data_valid(s_rd_valid && s_rd_last && (s_rd_tag[7] == port)),
          .s_data(s_rd_data),
          .s_data_slot(s_rd_tag[SLOT_W-1:0]),
          .s_data_err(s_rd_err)
      );
    end
  endgenerate

  // merge the page-list reads of both ports
  wire [1:0] fetch_grant;
  reg rd_valid_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [7:0] rd_tag_reg;
  wire rd_free = !rd_valid_reg || m_rd_req_ready;
  wire fetch_take = rd_free && (|fetch_valid);

  bsr_arb_rr #(
      .N(2)
  ) u_fetch_arb (
      .clk(clk),
      .rst(rst),
      .req(fetch_valid),
      .accept(fetch_take),
      .grant(fetch_grant)
  );

  assign fetch_ready = rd_free ? fetch_grant : 2'b00;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
    end else if (rd_free) begin
      rd_valid_reg <= |fetch_valid;
    end
  end

  always @(posedge clk) begin
    if (fetch_take) begin
      rd_addr_reg <= fetch_grant[1] ? fetch_addr[ADDR_W+:ADDR_W] : fetch_addr[0+:ADDR_W];
      rd_tag_reg <= {
        fetch_grant[1], 3'b000, fetch_grant[1] ? fetch_slot[SLOT_W+:SLOT_W] : fetch_slot[0+:SLOT_W]
      };
    end
  end

  assign m_rd_req_valid = rd_valid_reg && !rst;
  assign m_rd_req_addr  = rd_addr_reg;
  assign m_rd_req_len   = LIST_ENTRY_BYTES;
  assign m_rd_req_tag   = rd_tag_reg;

  wire unused_ok = &{1'b0, s_rd_tag[6:SLOT_W], tw_index_field[15:MR_W], inv_entry[255:224],
      inv_entry[215:0], 1'b0};

  // invalidation sequence
  wire old_epoch = !epoch_reg;
  wire old_drained = old_epoch ? (epoch_empty[1] && epoch_empty[3]) : (epoch_empty[0] && epoch_empty[2]);
  wire [SEQ_W-1:0] seq_gap = s_wr_done_seq - inv_seq_reg;
  wire writes_done = !seq_gap[SEQ_W-1];
  wire keyinv_fire = s_keyinv_valid && s_keyinv_ready;

  assign s_keyinv_ready = !rst && (inv_state_reg == INV_IDLE);
  assign m_keyinv_done  = keyinv_done_reg && !rst;

  always @(*) begin
    inv_state_next = inv_state_reg;
    case (inv_state_reg)
      INV_IDLE: begin
        if (keyinv_fire) begin
          inv_state_next = INV_READ;
        end
      end
      INV_READ: begin
        inv_state_next = INV_CLEAR;
      end
      INV_CLEAR: begin
        inv_state_next = INV_DRAIN;
      end
      INV_DRAIN: begin
        if (old_drained) begin
          inv_state_next = INV_PURGE;
        end
      end
      INV_PURGE: begin
        inv_state_next = INV_SWEEP;
      end
      INV_SWEEP: begin
        if (purge_busy == 2'b00) begin
          inv_state_next = INV_WRITES;
        end
      end
      INV_WRITES: begin
        if (writes_done) begin
          inv_state_next = INV_IDLE;
        end
      end
      default: begin
        inv_state_next = INV_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      inv_state_reg <= INV_IDLE;
      epoch_reg <= 1'b0;
      keyinv_done_reg <= 1'b0;
    end else begin
      inv_state_reg   <= inv_state_next;
      keyinv_done_reg <= (inv_state_reg == INV_WRITES) && writes_done;
      if (keyinv_fire) begin
        epoch_reg <= !epoch_reg;
      end
    end
  end

  // The write number is taken once every result of the old epoch has been
  // taken, so it also covers writes issued after a check but before then.
  always @(posedge clk) begin
    if (keyinv_fire) begin
      inv_key_reg <= s_keyinv_key;
    end
    if (inv_state_reg == INV_PURGE) begin
      inv_seq_reg <= s_wr_next_seq;
    end
  end

endmodule
