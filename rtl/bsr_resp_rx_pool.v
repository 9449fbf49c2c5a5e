// Receive WQE pool bookkeeping

`include "bsr_defs.vh"

module bsr_resp_rx_pool #(
    parameter POOL_SIZE = 512,
    parameter POOL_W = 9,
    parameter RQ_WINDOW = 8,
    parameter COUNT_W = 4,
    parameter EPOCH_W = 4,
    parameter REL_DEPTH = 8,
    parameter IN_FLIGHT = 3,
    parameter NUM_SLOTS = `BSR_NUM_SLOTS
) (
    input wire clk,
    input wire rst,

    // fill epochs
    input wire fill_do,
    input wire [`BSR_SLOT_W-1:0] fill_slot,
    input wire wb_read,
    input wire [`BSR_SLOT_W-1:0] wb_slot,
    input wire s1_valid,
    input wire [`BSR_SLOT_W-1:0] s1_slot,
    input wire [`BSR_SLOT_W-1:0] s2_slot,
    input wire epoch_step,
    output wire [EPOCH_W-1:0] ev_epoch,
    output wire ev_filled,

    // credits for the event at the execute stage
    input wire s1_refill,
    input wire s2_refill,
    output wire [COUNT_W-1:0] grant_limit,
    output wire pool_short,
    input wire take_valid,
    input wire [COUNT_W-1:0] take_count,

    // entries taken and given back
    input wire alloc,
    input wire arrive_held,
    output wire [POOL_W-1:0] alloc_index,
    input wire bind_free,
    input wire [POOL_W-1:0] bind_index,

    // windows given up at writeback, flush and fence, and entries of dropped arrivals
    input wire rel_valid,
    input wire [RQ_WINDOW-1:0] rel_mask,
    input wire [RQ_WINDOW*POOL_W-1:0] rel_map,
    output wire rel_room,

    // slots refused a burst
    input wire starved_push,
    input wire [`BSR_SLOT_W-1:0] starved_slot,
    output wire refill_valid,
    input wire refill_ready,
    output wire [`BSR_SLOT_W-1:0] refill_slot,

    // windows to give back from fenced and idle slots
    input wire item_seen,
    input wire post_fence_set,
    input wire [`BSR_SLOT_W-1:0] post_fence_slot,
    output wire reclaim_open,
    output wire release_valid,
    input wire release_ready,
    output wire [`BSR_SLOT_W-1:0] release_slot
);

  localparam SLOT_W = `BSR_SLOT_W;
  localparam CREDIT_W = POOL_W + 1;
  localparam REL_W = RQ_WINDOW + RQ_WINDOW * POOL_W;
  localparam POS_W = $clog2(RQ_WINDOW);
  localparam SHORT_SIZE = POOL_SIZE / 4;
  localparam [CREDIT_W-1:0] POOL_COUNT = POOL_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] SHORT_LIMIT = SHORT_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] WINDOW_COUNT = RQ_WINDOW[CREDIT_W-1:0];

  integer i;

  // Fill epochs sit in a RAM, read at S1 for the event and at a writeback for its step. A
  // slot whose epoch was never written reads as zero, so the RAM needs no reset.
  reg [NUM_SLOTS-1:0] written_reg;
  reg [NUM_SLOTS-1:0] filled_reg;
  reg ev_written_reg;
  reg ev_filled_reg;
  reg step_hit_reg;
  reg [EPOCH_W-1:0] step_epoch_reg;
  reg wb_step_reg;
  reg [SLOT_W-1:0] wb_step_slot_reg;
  wire [EPOCH_W-1:0] epoch_rdata;
  wire [EPOCH_W-1:0] epoch_read = ev_written_reg ? epoch_rdata : {EPOCH_W{1'b0}};
  wire [EPOCH_W-1:0] epoch_stepped = ev_epoch + 1'b1;
  wire [EPOCH_W-1:0] wb_epoch_stepped = epoch_read + 1'b1;
  wire epoch_we = wb_step_reg || epoch_step;
  wire [SLOT_W-1:0] epoch_wslot = wb_step_reg ? wb_step_slot_reg : s2_slot;
  wire [EPOCH_W-1:0] epoch_wdata = wb_step_reg ? wb_epoch_stepped : epoch_stepped;
  wire [SLOT_W-1:0] epoch_rslot = wb_read ? wb_slot : s1_slot;

  bsr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(EPOCH_W)
  ) u_epoch_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(epoch_we),
      .wr_addr(epoch_wslot),
      .wr_data(epoch_wdata),
      .rd_en(wb_read || s1_valid),
      .rd_addr(epoch_rslot),
      .rd_data(epoch_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      written_reg <= {NUM_SLOTS{1'b0}};
      filled_reg  <= {NUM_SLOTS{1'b0}};
      wb_step_reg <= 1'b0;
    end else begin
      wb_step_reg <= wb_read;
      if (epoch_we) begin
        written_reg[epoch_wslot] <= 1'b1;
      end
      if (fill_do) begin
        filled_reg[fill_slot] <= 1'b1;
      end
      if (wb_read) begin
        filled_reg[wb_slot] <= 1'b0;
      end
    end
  end

  // A reclaim at S2 steps the epoch that the event behind it has just read, so pass it on.
  // A fill or writeback changes the slot's state only in an empty pipeline.
  always @(posedge clk) begin
    ev_written_reg <= written_reg[epoch_rslot];
    ev_filled_reg  <= filled_reg[s1_slot];
    step_hit_reg   <= epoch_step && s2_slot == s1_slot;
    step_epoch_reg <= epoch_stepped;
    if (wb_read) begin
      wb_step_slot_reg <= wb_slot;
    end
  end

  assign ev_epoch  = step_hit_reg ? step_epoch_reg : epoch_read;
  assign ev_filled = ev_filled_reg;

  // starved list, one entry per slot at most
  reg [NUM_SLOTS-1:0] starved_reg;
  wire starved_valid;
  wire [SLOT_W-1:0] starved_head;
  wire [$clog2(NUM_SLOTS+1)-1:0] starved_count;
  wire starved_pop = refill_valid && refill_ready;
  wire starved_again = starved_pop && refill_slot == starved_slot;
  wire starved_enq = starved_push && (!starved_reg[starved_slot] || starved_again);

  bsr_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_starved (
      .clk(clk),
      .rst(rst),
      .s_valid(starved_enq),
      .s_ready(),
      .s_data(starved_slot),
      .m_valid(starved_valid),
      .m_ready(starved_pop),
      .m_data(starved_head),
      .count(starved_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      starved_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (starved_pop) begin
        starved_reg[refill_slot] <= 1'b0;
      end
      if (starved_enq) begin
        starved_reg[starved_slot] <= 1'b1;
      end
    end
  end

  // credits
  reg [CREDIT_W-1:0] credit_reg;
  wire starved_wait = starved_count != 0;

  assign reclaim_open = starved_wait;
  wire [1:0] refills_held = {1'b0, s1_refill} + {1'b0, s2_refill};
  wire [CREDIT_W-1:0] credit_avail = (s2_refill || !(starved_wait || s1_refill)) ? credit_reg :
      {CREDIT_W{1'b0}};

  assign grant_limit = (credit_avail > WINDOW_COUNT) ? RQ_WINDOW[COUNT_W-1:0] :
      credit_avail[COUNT_W-1:0];
  assign pool_short = starved_wait || credit_reg < SHORT_LIMIT;
  assign refill_valid = starved_valid && credit_reg > {{(CREDIT_W - 2) {1'b0}}, refills_held};
  assign refill_slot = starved_head;

  // free list: fresh numbers from a counter first, then the FIFO
  reg [CREDIT_W-1:0] fresh_reg;
  wire fresh_left = fresh_reg < POOL_COUNT;
  wire free_valid;
  wire [POOL_W-1:0] free_head;
  wire free_push;
  wire [POOL_W-1:0] free_push_index;

  bsr_fifo_ram #(
      .WIDTH(POOL_W),
      .DEPTH(POOL_SIZE)
  ) u_free (
      .clk(clk),
      .rst(rst),
      .s_valid(free_push),
      .s_ready(),
      .s_data(free_push_index),
      .m_valid(free_valid),
      .m_ready(alloc && !fresh_left),
      .m_data(free_head),
      .count()
  );

  assign alloc_index = fresh_left ? fresh_reg[POOL_W-1:0] : free_head;

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= {CREDIT_W{1'b0}};
    end else if (alloc && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  // release queue, drained in cycles without a bind
  wire rel_out_valid;
  wire [REL_W-1:0] rel_out_data;
  wire [$clog2(REL_DEPTH+1)-1:0] rel_count;
  reg [RQ_WINDOW-1:0] drain_mask_reg;
  reg [RQ_WINDOW*POOL_W-1:0] drain_map_reg;
  wire drain_load = drain_mask_reg == {RQ_WINDOW{1'b0}} && rel_out_valid;

  bsr_fifo #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_release (
      .clk(clk),
      .rst(rst),
      .s_valid(rel_valid && rel_mask != {RQ_WINDOW{1'b0}}),
      .s_ready(),
      .s_data({rel_mask, rel_map}),
      .m_valid(rel_out_valid),
      .m_ready(drain_load),
      .m_data(rel_out_data),
      .count(rel_count)
  );

  assign rel_room = rel_count < REL_DEPTH - IN_FLIGHT;

  // pick the lowest held position
  reg [POS_W-1:0] drain_pos;
  always @(*) begin
    drain_pos = {POS_W{1'b0}};
    for (i = RQ_WINDOW - 1; i >= 0; i = i - 1) begin
      if (drain_mask_reg[i]) begin
        drain_pos = i[POS_W-1:0];
      end
    end
  end

  wire drain_go = !bind_free && drain_mask_reg != {RQ_WINDOW{1'b0}};
  wire [RQ_WINDOW-1:0] drain_bit = {{(RQ_WINDOW - 1) {1'b0}}, 1'b1} << drain_pos;

  always @(posedge clk) begin
    if (rst) begin
      drain_mask_reg <= {RQ_WINDOW{1'b0}};
    end else if (drain_load) begin
      drain_mask_reg <= rel_out_data[REL_W-1-:RQ_WINDOW];
    end else if (drain_go) begin
      drain_mask_reg <= drain_mask_reg & ~drain_bit;
    end
  end

  always @(posedge clk) begin
    if (drain_load) begin
      drain_map_reg <= rel_out_data[RQ_WINDOW*POOL_W-1:0];
    end
  end

  assign free_push = bind_free || drain_go;
  assign free_push_index = bind_free ? bind_index : drain_map_reg[drain_pos*POOL_W+:POOL_W];

  // return a credit for every push
  wire [CREDIT_W-1:0] credit_back = {{(CREDIT_W - 1) {1'b0}}, free_push};
  wire [CREDIT_W-1:0] credit_taken = take_valid ?
      {{(CREDIT_W - COUNT_W) {1'b0}}, take_count} : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= POOL_COUNT;
    end else begin
      credit_reg <= credit_reg + credit_back - credit_taken;
    end
  end

  // Walk the slots while the starved list waits. A slot that holds arrived entries and has
  // seen no item since the last pass is queued for reclaim. A fence set by the post stage
  // queues its slot at once and holds the walk for that cycle.
  reg [NUM_SLOTS-1:0] held_reg;
  reg [NUM_SLOTS-1:0] seen_reg;
  reg [NUM_SLOTS-1:0] queued_reg;
  reg [SLOT_W-1:0] walk_reg;
  wire walk_go = starved_wait && !post_fence_set;
  wire walk_push = walk_go && held_reg[walk_reg] && !seen_reg[walk_reg] && !queued_reg[walk_reg];
  wire fence_push = post_fence_set && !queued_reg[post_fence_slot];
  wire release_push = fence_push || walk_push;
  wire [SLOT_W-1:0] release_push_slot = post_fence_set ? post_fence_slot : walk_reg;
  wire release_pop = release_valid && release_ready;

  bsr_fifo_ram #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_release_list (
      .clk(clk),
      .rst(rst),
      .s_valid(release_push),
      .s_ready(),
      .s_data(release_push_slot),
      .m_valid(release_valid),
      .m_ready(release_pop),
      .m_data(release_slot),
      .count()
  );

  always @(posedge clk) begin
    if (rst) begin
      held_reg   <= {NUM_SLOTS{1'b0}};
      seen_reg   <= {NUM_SLOTS{1'b0}};
      queued_reg <= {NUM_SLOTS{1'b0}};
      walk_reg   <= {SLOT_W{1'b0}};
    end else begin
      if (walk_go) begin
        walk_reg <= walk_reg + 1'b1;
        seen_reg[walk_reg] <= 1'b0;
      end
      if (walk_push) begin
        held_reg[walk_reg] <= 1'b0;
      end
      if (item_seen) begin
        seen_reg[s2_slot] <= 1'b1;
      end
      if (arrive_held) begin
        held_reg[s2_slot] <= 1'b1;
      end
      if (release_pop) begin
        queued_reg[release_slot] <= 1'b0;
      end
      if (release_push) begin
        queued_reg[release_push_slot] <= 1'b1;
      end
    end
  end

endmodule
