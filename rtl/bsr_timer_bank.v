// Timer wheel bank

module bsr_timer_bank #(
    parameter ROWS = 256,
    parameter ROW_W = 8,
    parameter COUNT_W = 17,
    parameter BUF_DEPTH = 16,
    parameter SLOTS = 2,
    parameter TAKE_DEPTH = 4
) (
    input wire clk,
    input wire rst,

    input wire sweep,
    input wire [ROW_W-1:0] sweep_row,
    input wire scan_read,
    input wire [ROW_W-1:0] scan_row,
    input wire window,
    input wire [COUNT_W-1:0] now,

    input wire s_push_valid,
    output wire s_push_ready,
    input wire [ROW_W-1:0] s_push_row,
    input wire [2:0] s_push_lane,
    input wire [1:0] s_push_kind,
    input wire [7:0] s_push_gen,
    input wire [COUNT_W-1:0] s_push_deadline,
    input wire [ROW_W-1:0] s_next_row,
    input wire [2:0] s_next_lane,
    input wire s_next_valid,

    input wire take_valid,
    output wire take_room,
    input wire [ROW_W-1:0] take_row,
    input wire [7:0] take_mask,

    output wire [7:0] due,
    output wire [7:0] fire,

    output wire [7:0] result_mask,
    output wire [ROW_W-1:0] result_row,
    output wire [15:0] result_kind,
    output wire [63:0] result_gen,
    input wire pick_valid,
    input wire [2:0] pick_lane
);

  localparam LANES = 8;
  localparam ENTRY_W = 10 + COUNT_W;
  localparam ROW_BITS = LANES * ENTRY_W;
  localparam PTR_W = $clog2(BUF_DEPTH);
  localparam OCC_W = $clog2(BUF_DEPTH + 1);
  localparam [OCC_W-1:0] FULL = BUF_DEPTH[OCC_W-1:0];
  localparam SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam TAKE_PTR_W = (TAKE_DEPTH > 1) ? $clog2(TAKE_DEPTH) : 1;
  localparam TAKE_OCC_W = $clog2(TAKE_DEPTH + 1);
  localparam [TAKE_OCC_W-1:0] TAKE_FULL = TAKE_DEPTH[TAKE_OCC_W-1:0];
  localparam SLOT_COUNT_W = $clog2(SLOTS + 1);

  // entry fields
  localparam KIND_LSB = 0;
  localparam GEN_LSB = 2;
  localparam DEADLINE_LSB = 10;
  localparam [1:0] KIND_IDLE = 2'd0;

  integer i;
  integer lane;

  // arm buffer
  reg [BUF_DEPTH-1:0] ent_valid_reg;
  reg [BUF_DEPTH-1:0] ent_valid_next;
  reg [ROW_W-1:0] ent_row_reg[0:BUF_DEPTH-1];
  reg [2:0] ent_lane_reg[0:BUF_DEPTH-1];
  reg [1:0] ent_kind_reg[0:BUF_DEPTH-1];
  reg [7:0] ent_gen_reg[0:BUF_DEPTH-1];
  reg [COUNT_W-1:0] ent_deadline_reg[0:BUF_DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] head_next;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] tail_next;
  reg [OCC_W-1:0] count_reg;
  reg [OCC_W-1:0] count_next;

  // take queue
  reg [ROW_W-1:0] take_row_reg[0:TAKE_DEPTH-1];
  reg [7:0] take_mask_reg[0:TAKE_DEPTH-1];
  reg [7:0] take_mask_next[0:TAKE_DEPTH-1];
  reg [TAKE_PTR_W-1:0] take_head_reg;
  reg [TAKE_PTR_W-1:0] take_tail_reg;
  reg [TAKE_OCC_W-1:0] take_count_reg;
  reg [TAKE_OCC_W-1:0] take_count_next;
  reg [TAKE_DEPTH-1:0] take_live_reg;
  reg [TAKE_DEPTH-1:0] take_live_next;
  reg [7:0] hold_mask;
  reg prefer_take_reg;
  reg prefer_take_next;

  // read-modify-write pipeline
  reg s1_valid_reg;
  reg s1_take_reg;
  reg [ROW_W-1:0] s1_row_reg;
  reg [2:0] s1_lane_reg;
  reg [1:0] s1_kind_reg;
  reg [7:0] s1_gen_reg;
  reg [COUNT_W-1:0] s1_deadline_reg;
  reg [7:0] s1_mask_reg;
  reg s2_valid_reg;
  reg s2_valid_next;
  reg [ROW_W-1:0] s2_row_reg;
  reg [ROW_BITS-1:0] s2_data_reg;
  reg [ROW_BITS-1:0] s2_data_next;

  // scan delay line
  reg scan_d1_reg;
  reg scan_d2_reg;
  reg [ROW_W-1:0] scan_row_d1_reg;
  reg [ROW_W-1:0] scan_row_d2_reg;
  reg [7:0] due_reg;
  reg [7:0] fire_reg;

  // expiry result slots
  reg [7:0] slot_mask_reg[0:SLOTS-1];
  reg [7:0] slot_mask_next[0:SLOTS-1];
  reg [ROW_W-1:0] slot_row_reg[0:SLOTS-1];
  reg [15:0] slot_kind_reg[0:SLOTS-1];
  reg [63:0] slot_gen_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] load_slot;
  reg [SLOT_W-1:0] show_slot;
  reg [SLOT_COUNT_W-1:0] free_slots;

  // entries that hold the row and lane of the push
  reg [BUF_DEPTH-1:0] match_reg;
  reg [BUF_DEPTH-1:0] match_next;
  reg [ROW_W-1:0] cmp_row;
  reg [2:0] cmp_lane;

  // lanes of the scanned row with a newer arm waiting
  reg [7:0] scan_sup_reg;
  reg [7:0] scan_sup_next;
  reg [ROW_W-1:0] scan_cmp_row;
  reg [2:0] scan_cmp_lane;

  // combinational
  reg match_any;
  reg [PTR_W-1:0] match_index;
  reg [ROW_W-1:0] sup_row;
  reg [7:0] sup_mask;
  reg [ROW_BITS-1:0] base;
  reg [7:0] armed;
  reg [7:0] passed;
  reg [7:0] at_deadline;
  reg [COUNT_W-1:0] elapsed;
  reg [7:0] cleared;
  reg [ROW_BITS-1:0] new_row;
  reg [15:0] base_kind;
  reg [63:0] base_gen;

  wire [ROW_BITS-1:0] ram_rd_data;
  wire push_fire = s_push_valid && s_push_ready;
  wire append = push_fire && !match_any;
  wire merge = push_fire && match_any;
  wire arm_avail = count_reg != {OCC_W{1'b0}};
  wire result_load = s1_valid_reg && s1_take_reg;
  wire slot_for_take = free_slots > {{(SLOT_COUNT_W - 1) {1'b0}}, result_load};
  wire take_avail = (take_count_reg != {TAKE_OCC_W{1'b0}}) && slot_for_take;
  wire take_sel = take_avail && (!arm_avail || prefer_take_reg);
  wire issue = window && !sweep && !s2_valid_reg && (arm_avail || take_avail);
  wire do_take = issue && take_sel;
  wire do_arm = issue && !take_sel;
  wire [ROW_W-1:0] op_row = take_sel ? take_row_reg[take_head_reg] : ent_row_reg[head_reg];
  wire [7:0] push_lane_bit = 8'd1 << s_push_lane;
  wire take_load = take_valid && take_room;

  assign s_push_ready = match_any || (count_reg != FULL);
  assign take_room = take_count_reg != TAKE_FULL;
  assign due = scan_d2_reg ? (due_reg & ~scan_sup_reg & ~hold_mask) : 8'd0;
  assign fire = scan_d2_reg ? (fire_reg & ~scan_sup_reg) : 8'd0;
  assign result_mask = slot_mask_reg[show_slot];
  assign result_row = slot_row_reg[show_slot];
  assign result_kind = slot_kind_reg[show_slot];
  assign result_gen = slot_gen_reg[show_slot];

  // single-port row store
  bsr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_rows (
      .clk(clk),
      .rst(rst),
      .en(sweep || s2_valid_reg || scan_read || issue),
      .wr_en(sweep || s2_valid_reg),
      .addr(sweep ? sweep_row : (s2_valid_reg ? s2_row_reg : (scan_read ? scan_row : op_row))),
      .wr_data(sweep ? {ROW_BITS{1'b0}} : s2_data_reg),
      .rd_data(ram_rd_data)
  );

  // compare the next push with the entries of the next cycle
  // The push ready reaches the arm input ready in the same cycle, so the
  // compare is made a cycle early. An empty tail entry is compared as if this
  // push were appended there, which is harmless because an entry that stays
  // empty is masked by its valid bit.
  always @(*) begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      cmp_row  = ent_row_reg[i];
      cmp_lane = ent_lane_reg[i];
      if ((i[PTR_W-1:0] == tail_reg) && !ent_valid_reg[i]) begin
        cmp_row  = s_push_row;
        cmp_lane = s_push_lane;
      end
      match_next[i] = (cmp_row == s_next_row) && (cmp_lane == s_next_lane);
    end
  end

  always @(posedge clk) begin
    match_reg <= match_next;
  end

  // find the newer arms for the row that the scan shows next
  // The fire output leaves the bank in the cycle of the scan, so this mask
  // is made a cycle early. It stands for the newer-arm mask of the scanned
  // row, because the read-modify-write pipeline is empty during the scan.
  always @(*) begin
    scan_sup_next = 8'd0;
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      scan_cmp_row  = ent_row_reg[i];
      scan_cmp_lane = ent_lane_reg[i];
      if ((i[PTR_W-1:0] == tail_reg) && !ent_valid_reg[i]) begin
        scan_cmp_row  = s_push_row;
        scan_cmp_lane = s_push_lane;
      end
      if (ent_valid_next[i] && (scan_cmp_row == scan_row_d1_reg)) begin
        scan_sup_next = scan_sup_next | (8'd1 << scan_cmp_lane);
      end
    end
    if (s_next_valid && (s_next_row == scan_row_d1_reg)) begin
      scan_sup_next = scan_sup_next | (8'd1 << s_next_lane);
    end
  end

  always @(posedge clk) begin
    scan_sup_reg <= scan_sup_next;
  end

  // find a buffered arm for the same QPN
  // The head may be read out in this cycle, so a repeat arm for it is
  // appended behind instead of merged.
  always @(*) begin
    match_any   = 1'b0;
    match_index = {PTR_W{1'b0}};
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (ent_valid_reg[i] && (i[PTR_W-1:0] != head_reg) && match_reg[i]) begin
        match_any   = 1'b1;
        match_index = i[PTR_W-1:0];
      end
    end
  end

  // lanes with a newer arm waiting
  always @(*) begin
    sup_row  = s1_valid_reg ? s1_row_reg : scan_row_d2_reg;
    sup_mask = 8'd0;
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (ent_valid_reg[i] && (ent_row_reg[i] == sup_row)) begin
        sup_mask = sup_mask | (8'd1 << ent_lane_reg[i]);
      end
    end
    if (s_push_valid && (s_push_row == sup_row)) begin
      sup_mask = sup_mask | push_lane_bit;
    end
  end

  // lane status of the row just read
  // A row read right before the previous row write misses that write, so
  // the pending row is bypassed. The scan never overlaps a write.
  always @(*) begin
    base = ram_rd_data;
    if (s2_valid_reg && (s2_row_reg == s1_row_reg)) begin
      base = s2_data_reg;
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      elapsed = now - base[lane*ENTRY_W+DEADLINE_LSB+:COUNT_W];
      armed[lane] = base[lane*ENTRY_W+KIND_LSB+:2] != KIND_IDLE;
      passed[lane] = armed[lane] && !elapsed[COUNT_W-1];
      at_deadline[lane] = armed[lane] && (elapsed == {COUNT_W{1'b0}});
      base_kind[lane*2+:2] = base[lane*ENTRY_W+KIND_LSB+:2];
      base_gen[lane*8+:8] = base[lane*ENTRY_W+GEN_LSB+:8];
    end
  end

  // modify the row
  always @(*) begin
    cleared = passed & s1_mask_reg;
    new_row = base;
    if (s1_take_reg) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (cleared[lane]) begin
          new_row[lane*ENTRY_W+KIND_LSB+:2] = KIND_IDLE;
        end
      end
    end else begin
      new_row[s1_lane_reg*ENTRY_W+:ENTRY_W] = {s1_deadline_reg, s1_gen_reg, s1_kind_reg};
    end

    s2_valid_next = s1_valid_reg && (!s1_take_reg || (cleared != 8'd0));
    s2_data_next  = new_row;
  end

  // update the arm buffer
  always @(*) begin
    ent_valid_next = ent_valid_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    count_next = count_reg;

    if (do_arm) begin
      ent_valid_next[head_reg] = 1'b0;
      head_next = head_reg + 1'b1;
    end

    if (append) begin
      ent_valid_next[tail_reg] = 1'b1;
      tail_next = tail_reg + 1'b1;
    end

    if (append && !do_arm) begin
      count_next = count_reg + 1'b1;
    end else if (do_arm && !append) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (append) begin
      ent_row_reg[tail_reg] <= s_push_row;
      ent_lane_reg[tail_reg] <= s_push_lane;
      ent_kind_reg[tail_reg] <= s_push_kind;
      ent_gen_reg[tail_reg] <= s_push_gen;
      ent_deadline_reg[tail_reg] <= s_push_deadline;
    end

    if (merge) begin
      ent_kind_reg[match_index] <= s_push_kind;
      ent_gen_reg[match_index] <= s_push_gen;
      ent_deadline_reg[match_index] <= s_push_deadline;
    end
  end

  // take queue, with lanes of newer arms dropped
  always @(*) begin
    for (i = 0; i < TAKE_DEPTH; i = i + 1) begin
      take_mask_next[i] = take_mask_reg[i];
      if (s_push_valid && (s_push_row == take_row_reg[i])) begin
        take_mask_next[i] = take_mask_reg[i] & ~push_lane_bit;
      end
    end

    take_live_next = take_live_reg;
    if (do_take) begin
      take_live_next[take_head_reg] = 1'b0;
    end
    if (take_load) begin
      take_live_next[take_tail_reg] = 1'b1;
    end

    take_count_next = take_count_reg;
    if (take_load && !do_take) begin
      take_count_next = take_count_reg + 1'b1;
    end else if (do_take && !take_load) begin
      take_count_next = take_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < TAKE_DEPTH; i = i + 1) begin
      take_mask_reg[i] <= take_mask_next[i];
    end
    if (take_load) begin
      take_row_reg[take_tail_reg]  <= take_row;
      take_mask_reg[take_tail_reg] <= take_mask;
    end
  end

  // Expiries that a queued take will collect are left out of the bitmap,
  // so the deliverer does not queue a second take for them.
  always @(*) begin
    hold_mask = 8'd0;
    for (i = 0; i < TAKE_DEPTH; i = i + 1) begin
      if (take_live_reg[i] && (take_row_reg[i] == scan_row_d2_reg)) begin
        hold_mask = hold_mask | take_mask_reg[i];
      end
    end
  end

  // alternate arms and takes when both wait
  always @(*) begin
    prefer_take_next = prefer_take_reg;
    if (do_take) begin
      prefer_take_next = 1'b0;
    end else if (do_arm) begin
      prefer_take_next = 1'b1;
    end
  end

  // hold expiries until the deliverer picks them
  // The deliverer sees the lowest slot that holds expiries, and a take lands
  // in the lowest empty slot, which is never the one on show.
  always @(*) begin
    show_slot  = {SLOT_W{1'b0}};
    load_slot  = {SLOT_W{1'b0}};
    free_slots = {SLOT_COUNT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (slot_mask_reg[i] != 8'd0) begin
        show_slot = i[SLOT_W-1:0];
      end else begin
        load_slot  = i[SLOT_W-1:0];
        free_slots = free_slots + 1'b1;
      end
    end
  end

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_mask_next[i] = slot_mask_reg[i];
      if (pick_valid && (show_slot == i[SLOT_W-1:0])) begin
        slot_mask_next[i] = slot_mask_next[i] & ~(8'd1 << pick_lane);
      end
      if (s_push_valid && (s_push_row == slot_row_reg[i])) begin
        slot_mask_next[i] = slot_mask_next[i] & ~push_lane_bit;
      end
      if (result_load && (load_slot == i[SLOT_W-1:0])) begin
        slot_mask_next[i] = cleared & ~sup_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (result_load) begin
      slot_row_reg[load_slot]  <= s1_row_reg;
      slot_kind_reg[load_slot] <= base_kind;
      slot_gen_reg[load_slot]  <= base_gen;
    end
  end

  // pipeline registers
  always @(posedge clk) begin
    if (rst) begin
      ent_valid_reg <= {BUF_DEPTH{1'b0}};
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      count_reg <= {OCC_W{1'b0}};
      take_head_reg <= {TAKE_PTR_W{1'b0}};
      take_tail_reg <= {TAKE_PTR_W{1'b0}};
      take_count_reg <= {TAKE_OCC_W{1'b0}};
      take_live_reg <= {TAKE_DEPTH{1'b0}};
      prefer_take_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s1_take_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      scan_d1_reg <= 1'b0;
      scan_d2_reg <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_mask_reg[i] <= 8'd0;
      end
    end else begin
      ent_valid_reg <= ent_valid_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      count_reg <= count_next;
      if (take_load) begin
        take_tail_reg <= take_tail_reg + 1'b1;
      end
      if (do_take) begin
        take_head_reg <= take_head_reg + 1'b1;
      end
      take_count_reg <= take_count_next;
      take_live_reg <= take_live_next;
      prefer_take_reg <= prefer_take_next;
      s1_valid_reg <= issue;
      s1_take_reg <= do_take;
      s2_valid_reg <= s2_valid_next;
      scan_d1_reg <= scan_read;
      scan_d2_reg <= scan_d1_reg;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_mask_reg[i] <= slot_mask_next[i];
      end
    end
  end

  always @(posedge clk) begin
    s1_row_reg <= op_row;
    s1_lane_reg <= ent_lane_reg[head_reg];
    s1_kind_reg <= ent_kind_reg[head_reg];
    s1_gen_reg <= ent_gen_reg[head_reg];
    s1_deadline_reg <= ent_deadline_reg[head_reg];
    s1_mask_reg <= take_mask_reg[take_head_reg];
    s2_row_reg <= s1_row_reg;
    s2_data_reg <= s2_data_next;
    scan_row_d1_reg <= scan_row;
    scan_row_d2_reg <= scan_row_d1_reg;
    due_reg <= passed;
    fire_reg <= at_deadline;
  end

endmodule
