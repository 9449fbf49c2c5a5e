// Context cache park buffer and replay

`include "bsr_defs.vh"

module bsr_qpc_park #(
    parameter WAITS  = 32,
    parameter WAYS   = 8,
    parameter PARK   = 256,
    parameter WAIT_W = $clog2(WAITS),
    parameter WAY_W  = $clog2(WAYS),
    parameter IDX_W  = $clog2(PARK)
) (
    input wire clk,
    input wire rst,

    input wire net_append,
    input wire [WAIT_W-1:0] net_append_entry,
    input wire [`BSR_CI_W-1:0] net_append_item,
    input wire local_append,
    input wire [WAIT_W-1:0] local_append_entry,
    input wire [`BSR_CI_W-1:0] local_append_item,
    output wire net_room,
    output wire local_room,
    output wire freed,

    input wire [WAITS-1:0] entry_replayable,
    input wire [WAITS*WAY_W-1:0] entry_way,
    output wire [WAITS-1:0] list_empty,

    output wire pop_valid,
    output wire [WAIT_W-1:0] pop_entry,

    output wire replay_valid,
    input wire replay_ready,
    output wire [`BSR_CI_W-1:0] replay_item,
    output wire [WAIT_W-1:0] replay_entry,
    output wire [WAY_W-1:0] replay_way
);

  localparam BANK_DEPTH = PARK / 2;
  localparam LOCAL_W = IDX_W - 1;
  localparam CNT_W = IDX_W + 1;
  localparam [31:0] BANK_DEPTH_FULL = BANK_DEPTH;
  localparam [LOCAL_W:0] BANK_FULL = BANK_DEPTH_FULL[LOCAL_W:0];

  integer e;

  // free indexes per bank: never-used indexes first, then the free FIFO
  reg [LOCAL_W:0] fresh_reg[0:1];
  wire [1:0] fifo_valid;
  wire [1:0] unused_free_ready;
  wire [2*(LOCAL_W+1)-1:0] unused_free_count;
  wire [2*LOCAL_W-1:0] fifo_data;
  wire [1:0] fifo_pop;
  wire [1:0] fifo_push;
  wire [LOCAL_W-1:0] freed_local;
  wire [1:0] take = {local_append, net_append};
  wire [1:0] fresh_left = {fresh_reg[1] != BANK_FULL, fresh_reg[0] != BANK_FULL};
  wire [LOCAL_W-1:0] alloc_local[0:1];
  wire [IDX_W-1:0] alloc_index[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank_free
      bsr_fifo_ram #(
          .WIDTH(LOCAL_W),
          .DEPTH(BANK_DEPTH)
      ) u_free (
          .clk(clk),
          .rst(rst),
          .s_valid(fifo_push[b]),
          .s_ready(unused_free_ready[b]),
          .s_data(freed_local),
          .m_valid(fifo_valid[b]),
          .m_ready(fifo_pop[b]),
          .m_data(fifo_data[b*LOCAL_W+:LOCAL_W]),
          .count(unused_free_count[b*(LOCAL_W+1)+:LOCAL_W+1])
      );

      assign fifo_pop[b] = take[b] && !fresh_left[b];
      assign alloc_local[b] = fresh_left[b] ? fresh_reg[b][LOCAL_W-1:0] : fifo_data[b*LOCAL_W+:LOCAL_W];
      assign alloc_index[b] = {alloc_local[b], b[0]};

      always @(posedge clk) begin
        if (rst) begin
          fresh_reg[b] <= {(LOCAL_W + 1) {1'b0}};
        end else if (take[b] && fresh_left[b]) begin
          fresh_reg[b] <= fresh_reg[b] + 1'b1;
        end
      end
    end
  endgenerate

  assign net_room   = fresh_left[0] || fifo_valid[0];
  assign local_room = fresh_left[1] || fifo_valid[1];

  // list heads, tails and counts
  reg [IDX_W-1:0] head_reg[0:WAITS-1];
  reg [IDX_W-1:0] head_next[0:WAITS-1];
  reg [IDX_W-1:0] tail_reg[0:WAITS-1];
  reg [IDX_W-1:0] tail_next[0:WAITS-1];
  reg [CNT_W-1:0] count_reg[0:WAITS-1];
  reg [CNT_W-1:0] count_next[0:WAITS-1];
  reg [IDX_W-1:0] link_reg[0:PARK-1];
  reg link_a_en;
  reg [IDX_W-1:0] link_a_addr;
  reg [IDX_W-1:0] link_a_data;
  reg link_b_en;
  reg [IDX_W-1:0] link_b_addr;
  reg [IDX_W-1:0] link_b_data;
  reg [WAITS-1:0] empty;

  reg pop;
  reg [WAIT_W-1:0] pop_e;
  reg [CNT_W-1:0] remaining;
  reg [IDX_W-1:0] head_after_pop;
  reg hit_net;
  reg hit_local;
  wire [IDX_W-1:0] pop_index;
  wire [IDX_W-1:0] pop_link = link_reg[pop_index];

  always @(*) begin
    link_a_en   = 1'b0;
    link_a_addr = {IDX_W{1'b0}};
    link_a_data = {IDX_W{1'b0}};
    link_b_en   = 1'b0;
    link_b_addr = {IDX_W{1'b0}};
    link_b_data = {IDX_W{1'b0}};

    for (e = 0; e < WAITS; e = e + 1) begin
      hit_net = net_append && (net_append_entry == e[WAIT_W-1:0]);
      hit_local = local_append && (local_append_entry == e[WAIT_W-1:0]);
      remaining = count_reg[e] - {{(CNT_W - 1) {1'b0}}, (pop && pop_e == e[WAIT_W-1:0])};
      head_after_pop = (pop && pop_e == e[WAIT_W-1:0]) ? pop_link : head_reg[e];

      count_next[e] = remaining + {{(CNT_W - 1) {1'b0}}, hit_net} + {{(CNT_W - 1) {1'b0}}, hit_local};
      head_next[e] = head_after_pop;
      tail_next[e] = tail_reg[e];

      if (remaining == {CNT_W{1'b0}}) begin
        if (hit_net) begin
          head_next[e] = alloc_index[0];
        end else if (hit_local) begin
          head_next[e] = alloc_index[1];
        end
      end

      if (hit_local) begin
        tail_next[e] = alloc_index[1];
      end else if (hit_net) begin
        tail_next[e] = alloc_index[0];
      end

      // link the new items behind the old tail
      if (hit_net && remaining != {CNT_W{1'b0}}) begin
        link_a_en   = 1'b1;
        link_a_addr = tail_reg[e];
        link_a_data = alloc_index[0];
      end
      if (hit_local && hit_net) begin
        link_b_en   = 1'b1;
        link_b_addr = alloc_index[0];
        link_b_data = alloc_index[1];
      end else if (hit_local && remaining != {CNT_W{1'b0}}) begin
        link_b_en   = 1'b1;
        link_b_addr = tail_reg[e];
        link_b_data = alloc_index[1];
      end

      empty[e] = count_reg[e] == {CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < WAITS; e = e + 1) begin
        count_reg[e] <= {CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < WAITS; e = e + 1) begin
        count_reg[e] <= count_next[e];
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < WAITS; e = e + 1) begin
      head_reg[e] <= head_next[e];
      tail_reg[e] <= tail_next[e];
    end
    if (link_a_en) begin
      link_reg[link_a_addr] <= link_a_data;
    end
    if (link_b_en) begin
      link_reg[link_b_addr] <= link_b_data;
    end
  end

  assign list_empty = empty;

  // item banks
  // A parked item has come from the wire or from the park, so its slot field
  // is always zero. The banks leave the field out, because synthesis removes
  // a macro column that holds only those bits.
  localparam STORE_W = `BSR_CI_W - `BSR_SLOT_W;

  wire [STORE_W-1:0] bank_data[0:1];
  reg [1:0] bank_read;
  reg [LOCAL_W-1:0] read_local;

  bsr_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(STORE_W)
  ) u_bank_net (
      .clk(clk),
      .rst(rst),
      .wr_en(net_append),
      .wr_addr(alloc_local[0]),
      .wr_data(net_append_item[STORE_W-1:0]),
      .rd_en(bank_read[0]),
      .rd_addr(read_local),
      .rd_data(bank_data[0])
  );

  bsr_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(STORE_W)
  ) u_bank_local (
      .clk(clk),
      .rst(rst),
      .wr_en(local_append),
      .wr_addr(alloc_local[1]),
      .wr_data(local_append_item[STORE_W-1:0]),
      .rd_en(bank_read[1]),
      .rd_addr(read_local),
      .rd_data(bank_data[1])
  );

  wire unused_slot = &{1'b0, net_append_item[`BSR_CI_SLOT], local_append_item[`BSR_CI_SLOT]};

  // replay entry choice
  reg current_valid_reg;
  reg [WAIT_W-1:0] current_reg;
  wire [WAITS-1:0] ready_lists = entry_replayable & ~empty;
  wire [WAITS-1:0] pick;
  reg [WAIT_W-1:0] pick_index;
  wire current_live = current_valid_reg && ready_lists[current_reg];

  bsr_arb_rr #(
      .N(WAITS)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .req(ready_lists),
      .accept(!current_live),
      .grant(pick)
  );

  always @(*) begin
    pick_index = {WAIT_W{1'b0}};
    for (e = 0; e < WAITS; e = e + 1) begin
      if (pick[e]) begin
        pick_index = e[WAIT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      current_valid_reg <= 1'b0;
    end else if (!current_live) begin
      current_valid_reg <= |ready_lists;
    end
  end

  always @(posedge clk) begin
    if (!current_live) begin
      current_reg <= pick_index;
    end
  end

  // read the head item, one in flight
  reg staged_valid_reg;
  reg staged_bank_reg;
  reg [LOCAL_W-1:0] staged_local_reg;
  reg [WAIT_W-1:0] staged_entry_reg;
  reg [WAY_W-1:0] staged_way_reg;
  wire staged_free = !staged_valid_reg || replay_ready;
  assign pop_index = head_reg[current_reg];

  always @(*) begin
    pop = current_live && staged_free && !rst;
    pop_e = current_reg;
    read_local = pop_index[IDX_W-1:1];
    bank_read = 2'b00;
    if (pop) begin
      bank_read[pop_index[0]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      staged_valid_reg <= 1'b0;
    end else if (staged_free) begin
      staged_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      staged_bank_reg  <= pop_index[0];
      staged_local_reg <= pop_index[IDX_W-1:1];
      staged_entry_reg <= current_reg;
      staged_way_reg   <= entry_way[current_reg*WAY_W+:WAY_W];
    end
  end

  assign pop_valid = pop;
  assign pop_entry = current_reg;
  assign replay_valid = staged_valid_reg;
  assign replay_item = {{`BSR_SLOT_W{1'b0}}, bank_data[staged_bank_reg]};
  assign replay_entry = staged_entry_reg;
  assign replay_way = staged_way_reg;

  // return an index once its item has left
  wire release_index = staged_valid_reg && replay_ready;
  assign fifo_push   = release_index ? (staged_bank_reg ? 2'b10 : 2'b01) : 2'b00;
  assign freed_local = staged_local_reg;

  // A returned index shows at the free FIFO's output three cycles after its
  // push, and a source refused in between would miss a wake-up on the push.
  // Wake the refused sources when a bank's room comes back instead.
  reg net_room_reg;
  reg local_room_reg;

  always @(posedge clk) begin
    if (rst) begin
      net_room_reg   <= 1'b0;
      local_room_reg <= 1'b0;
    end else begin
      net_room_reg   <= net_room;
      local_room_reg <= local_room;
    end
  end

  assign freed = (net_room && !net_room_reg) || (local_room && !local_room_reg);

endmodule
