// Send queue WQE fetch

`include "bsr_defs.vh"

module bsr_req_tx_fetch #(
    parameter NUM_SESS = 16,
    parameter SESS_W   = 4
) (
    input wire clk,
    input wire rst,

    // sessions that need WQEs, and their rings
    input wire [            NUM_SESS-1:0] want,
    input wire [ NUM_SESS*`BSR_IDX_W-1:0] sess_tx,
    input wire [ NUM_SESS*`BSR_IDX_W-1:0] sess_prod,
    input wire [NUM_SESS*`BSR_ADDR_W-1:0] sess_sq_base,
    input wire [          NUM_SESS*5-1:0] sess_sq_log,
    input wire [          NUM_SESS*3-1:0] sess_room,

    // sessions whose bursts in flight become stale
    input wire [NUM_SESS-1:0] kill,

    output wire              start_valid,
    output wire [SESS_W-1:0] start_index,

    output reg                        done_valid,
    output reg [          SESS_W-1:0] done_index,
    output reg [`BSR_TXS_BURST_W-1:0] done_count,
    output reg                        done_err,

    // WQE buffer writes, even and odd ring indices
    output reg                      wqe_wr_even,
    output reg                      wqe_wr_odd,
    output reg [          SESS_W:0] wqe_wr_row,
    output reg [`BSR_TXS_WQE_W-1:0] wqe_wr_data_even,
    output reg [`BSR_TXS_WQE_W-1:0] wqe_wr_data_odd,

    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,

    input wire                      s_rd_valid,
    input wire [   `BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire                      s_rd_last,
    input wire                      s_rd_err
);

  localparam IDX_W = `BSR_IDX_W;
  localparam BEAT_WQES = `BSR_DATA_W / 512;
  localparam TAG_W = SESS_W + 1;
  localparam NUM_TAGS = 2 * NUM_SESS;

  integer i;
  integer j;

  // pipeline
  reg f1_valid_reg;
  reg [TAG_W-1:0] f1_tag_reg;
  reg [IDX_W-1:0] f1_tx_reg;
  reg [IDX_W-1:0] f1_prod_reg;
  reg [`BSR_ADDR_W-1:0] f1_base_reg;
  reg [4:0] f1_log_reg;
  reg [2:0] f1_room_reg;

  reg f2_valid_reg;
  reg [TAG_W-1:0] f2_tag_reg;
  reg [IDX_W-1:0] f2_tx_reg;
  reg [IDX_W:0] f2_avail_reg;
  reg [IDX_W:0] f2_ring_left_reg;
  reg [32:0] f2_addr_low_reg;
  reg [31:0] f2_base_high_reg;
  reg [2:0] f2_room_reg;

  reg f3_valid_reg;
  reg [`BSR_ADDR_W-1:0] f3_addr_reg;
  reg [2:0] f3_count_reg;
  reg [TAG_W-1:0] f3_tag_reg;

  // Tags are shared by all sessions. A tag turns dead when its session is
  // rewound, stopped or handed to the item pipeline, so that its beats are
  // dropped and its done is not reported. A session whose bursts are all dead
  // fetches at once, and a later session on the same index never takes them.
  reg [IDX_W*NUM_TAGS-1:0] next_index_reg;
  reg [3*NUM_TAGS-1:0] left_reg;
  reg [3*NUM_TAGS-1:0] count_reg;
  reg [SESS_W*NUM_TAGS-1:0] sess_reg;
  reg [NUM_TAGS-1:0] err_reg;
  reg [NUM_TAGS-1:0] busy_reg;
  reg [NUM_TAGS-1:0] dead_reg;

  // pick the lowest free tag
  reg [TAG_W-1:0] free_tag;
  always @(*) begin
    free_tag = {TAG_W{1'b0}};
    for (i = NUM_TAGS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        free_tag = i[TAG_W-1:0];
      end
    end
  end

  wire tag_free = !(&busy_reg);
  wire stall = f3_valid_reg && !m_rd_req_ready;
  wire [NUM_SESS-1:0] grant;

  bsr_arb_rr #(
      .N(NUM_SESS)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(want),
      .accept(!stall && tag_free),
      .grant(grant)
  );

  reg [SESS_W-1:0] grant_index;
  always @(*) begin
    grant_index = {SESS_W{1'b0}};
    for (i = 0; i < NUM_SESS; i = i + 1) begin
      if (grant[i]) begin
        grant_index = i[SESS_W-1:0];
      end
    end
  end

  assign start_valid = !stall && tag_free && (|want);
  assign start_index = grant_index;

  // ring position and address
  wire [IDX_W:0] ring_size = {{IDX_W{1'b0}}, 1'b1} << f1_log_reg;
  wire [IDX_W-1:0] ring_mask = ring_size[IDX_W-1:0] - 1'b1;
  wire [IDX_W-1:0] ring_pos = f1_tx_reg & ring_mask;
  wire [31:0] ring_offset = {10'd0, ring_pos, 6'd0};

  // burst size: the free buffer places, cut at the ring end and at 4 KB
  wire [6:0] page_left = 7'd64 - {1'b0, f2_addr_low_reg[11:6]};
  reg [2:0] count;
  always @(*) begin
    count = f2_room_reg;
    if (f2_avail_reg < {{(IDX_W - 2) {1'b0}}, count}) begin
      count = f2_avail_reg[2:0];
    end
    if (f2_ring_left_reg < {{(IDX_W - 2) {1'b0}}, count}) begin
      count = f2_ring_left_reg[2:0];
    end
    if (page_left < {4'd0, count}) begin
      count = page_left[2:0];
    end
  end

  always @(posedge clk) begin
    if (!stall) begin
      f1_tag_reg <= free_tag;
      f1_tx_reg <= sess_tx[grant_index*IDX_W+:IDX_W];
      f1_prod_reg <= sess_prod[grant_index*IDX_W+:IDX_W];
      f1_base_reg <= sess_sq_base[grant_index*`BSR_ADDR_W+:`BSR_ADDR_W];
      f1_log_reg <= sess_sq_log[grant_index*5+:5];
      f1_room_reg <= sess_room[grant_index*3+:3];

      f2_tag_reg <= f1_tag_reg;
      f2_tx_reg <= f1_tx_reg;
      f2_avail_reg <= {1'b0, f1_prod_reg - f1_tx_reg};
      f2_ring_left_reg <= ring_size - {1'b0, ring_pos};
      f2_addr_low_reg <= {1'b0, f1_base_reg[31:0]} + {1'b0, ring_offset};
      f2_base_high_reg <= f1_base_reg[63:32];
      f2_room_reg <= f1_room_reg;

      f3_addr_reg <= {f2_base_high_reg + {31'd0, f2_addr_low_reg[32]}, f2_addr_low_reg[31:0]};
      f3_count_reg <= count;
      f3_tag_reg <= f2_tag_reg;
    end
  end

  assign m_rd_req_valid = f3_valid_reg;
  assign m_rd_req_addr  = f3_addr_reg;
  assign m_rd_req_len   = {4'd0, f3_count_reg, 6'd0};
  assign m_rd_req_tag   = {{(8 - TAG_W) {1'b0}}, f3_tag_reg};

  // write returning beats into the WQE buffer
  wire [TAG_W-1:0] data_tag = s_rd_tag[TAG_W-1:0];
  wire [SESS_W-1:0] data_index = sess_reg[data_tag*SESS_W+:SESS_W];
  wire [IDX_W-1:0] data_next = next_index_reg[data_tag*IDX_W+:IDX_W];
  wire [2:0] data_left = left_reg[data_tag*3+:3];
  wire data_live = !dead_reg[data_tag];
  reg [2:0] data_taken;

  always @(*) begin
    wqe_wr_row = {data_index, data_next[1]};
    wqe_wr_data_even = s_rd_data[511:0];
    wqe_wr_data_odd = s_rd_data[511:0];
    wqe_wr_even = 1'b0;
    wqe_wr_odd = 1'b0;
    data_taken = 3'd0;
    if (s_rd_valid && data_live && data_left != 3'd0) begin
      if (BEAT_WQES == 1) begin
        wqe_wr_even = !data_next[0];
        wqe_wr_odd  = data_next[0];
        data_taken  = 3'd1;
      end else begin
        wqe_wr_data_odd = s_rd_data[`BSR_DATA_W-1:`BSR_DATA_W-512];
        if (data_next[0]) begin
          wqe_wr_odd = 1'b1;
          data_taken = 3'd1;
        end else begin
          wqe_wr_even = 1'b1;
          wqe_wr_odd  = data_left != 3'd1;
          data_taken  = (data_left == 3'd1) ? 3'd1 : 3'd2;
        end
      end
    end

    done_valid = s_rd_valid && s_rd_last && data_live;
    done_index = data_index;
    done_count = count_reg[data_tag*3+:3];
    done_err   = err_reg[data_tag] || s_rd_err;
  end

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      f3_valid_reg <= 1'b0;
      next_index_reg <= {IDX_W * NUM_TAGS{1'b0}};
      left_reg <= {3 * NUM_TAGS{1'b0}};
      err_reg <= {NUM_TAGS{1'b0}};
      busy_reg <= {NUM_TAGS{1'b0}};
    end else begin
      if (!stall) begin
        f1_valid_reg <= start_valid;
        f2_valid_reg <= f1_valid_reg;
        f3_valid_reg <= f2_valid_reg;
      end

      // a burst's progress is set before its request leaves
      if (!stall && f2_valid_reg) begin
        next_index_reg[f2_tag_reg*IDX_W+:IDX_W] <= f2_tx_reg;
        left_reg[f2_tag_reg*3+:3] <= count;
        err_reg[f2_tag_reg] <= 1'b0;
      end

      if (s_rd_valid) begin
        next_index_reg[data_tag*IDX_W+:IDX_W] <= data_next + {13'd0, data_taken};
        left_reg[data_tag*3+:3] <= data_left - data_taken;
        if (s_rd_err) begin
          err_reg[data_tag] <= 1'b1;
        end
      end

      // a tag is busy from its grant to its last beat
      if (s_rd_valid && s_rd_last) begin
        busy_reg[data_tag] <= 1'b0;
      end
      if (start_valid) begin
        busy_reg[free_tag] <= 1'b1;
      end
    end
  end

  // The dead flag lags a kill by a cycle. A beat in the kill cycle still
  // lands in the buffer, which is harmless because a moved session empties
  // its buffer in that cycle and an ending one reads it no more.
  always @(posedge clk) begin
    for (j = 0; j < NUM_TAGS; j = j + 1) begin
      if (busy_reg[j] && kill[sess_reg[j*SESS_W+:SESS_W]]) begin
        dead_reg[j] <= 1'b1;
      end
    end
    if (start_valid) begin
      sess_reg[free_tag*SESS_W+:SESS_W] <= grant_index;
      dead_reg[free_tag] <= kill[grant_index];
    end
  end

  // burst size, read back when its data returns
  always @(posedge clk) begin
    if (!stall && f2_valid_reg) begin
      count_reg[f2_tag_reg*3+:3] <= count;
    end
  end

  wire unused_ok = &{1'b0, s_rd_tag[7:TAG_W], 1'b0};

endmodule
