// Park buffer proof harness

`include "bsr_defs.vh"

module bsr_qpc_park_formal #(
    parameter WAITS = 2,
    parameter WAYS = 2,
    parameter PARK = 4,
    parameter WAIT_W = 1,
    parameter WAY_W = 1,
    parameter SEQ_W = 3
) (
    input wire clk,
    input wire rst,
    input wire net_append,
    input wire [WAIT_W-1:0] net_append_entry,
    input wire [`BSR_CI_W-1:0] net_append_item,
    input wire local_append,
    input wire [WAIT_W-1:0] local_append_entry,
    input wire [`BSR_CI_W-1:0] local_append_item,
    input wire [WAITS-1:0] entry_replayable,
    input wire [WAITS*WAY_W-1:0] entry_way,
    input wire replay_ready
);

  wire net_room;
  wire local_room;
  wire freed;
  wire [WAITS-1:0] list_empty;
  wire pop_valid;
  wire [WAIT_W-1:0] pop_entry;
  wire replay_valid;
  wire [`BSR_CI_W-1:0] replay_item;
  wire [WAIT_W-1:0] replay_entry;
  wire [WAY_W-1:0] replay_way;

  bsr_qpc_park #(
      .WAITS(WAITS),
      .WAYS(WAYS),
      .PARK(PARK)
  ) dut (
      .clk(clk),
      .rst(rst),
      .net_append(net_append),
      .net_append_entry(net_append_entry),
      .net_append_item(net_append_item),
      .local_append(local_append),
      .local_append_entry(local_append_entry),
      .local_append_item(local_append_item),
      .net_room(net_room),
      .local_room(local_room),
      .freed(freed),
      .entry_replayable(entry_replayable),
      .entry_way(entry_way),
      .list_empty(list_empty),
      .pop_valid(pop_valid),
      .pop_entry(pop_entry),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay_item(replay_item),
      .replay_entry(replay_entry),
      .replay_way(replay_way)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // Number the items of every entry in arrival order. The net item of a
  // cycle goes ahead of the local item of the same entry.
  reg [SEQ_W-1:0] next_reg[0:WAITS-1];
  reg [SEQ_W-1:0] expect_reg[0:WAITS-1];
  reg [SEQ_W:0] inside_reg[0:WAITS-1];
  wire both = net_append && local_append && net_append_entry == local_append_entry;
  wire take = replay_valid && replay_ready;
  integer e;
  integer c;

  always @(*) begin
    if (!rst) begin
      if (net_append) begin
        assume (net_room);
        assume (net_append_item[SEQ_W-1:0] == next_reg[net_append_entry]);
      end
      if (local_append) begin
        assume (local_room);
        assume (local_append_item[SEQ_W-1:0] == next_reg[local_append_entry] + both);
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < WAITS; e = e + 1) begin
      if (rst) begin
        next_reg[e] <= 0;
        expect_reg[e] <= 0;
        inside_reg[e] <= 0;
      end else begin
        next_reg[e] <= next_reg[e] + (net_append && net_append_entry == e) +
            (local_append && local_append_entry == e);
        expect_reg[e] <= expect_reg[e] + (take && replay_entry == e);
        inside_reg[e] <= inside_reg[e] + (net_append && net_append_entry == e) +
            (local_append && local_append_entry == e) - (take && replay_entry == e);
      end
    end
  end

  // replayed once each, in arrival order, and nothing lost
  always @(*) begin
    if (!rst) begin
      if (take) begin
        assert (inside_reg[replay_entry] != 0);
        assert (replay_item[SEQ_W-1:0] == expect_reg[replay_entry]);
      end
      for (c = 0; c < WAITS; c = c + 1) begin
        assert (inside_reg[c] == dut.count_reg[c] +
            (dut.staged_valid_reg && dut.staged_entry_reg == c));
        assert (list_empty[c] == (dut.count_reg[c] == 0));
        assert (next_reg[c] - expect_reg[c] == inside_reg[c][SEQ_W-1:0]);
      end
    end
  end

  // Helper invariants for the induction. Every index is in exactly one
  // place: unused, in the free FIFO of its bank, in one list, or staged for
  // replay. Each list runs from its head through count - 1 links to its
  // tail, and its items carry consecutive numbers after the staged one.
  localparam IDX_W = 2;
  localparam BANK_DEPTH = PARK / 2;

  function [SEQ_W-1:0] stored_seq;
    input [IDX_W-1:0] index;
    begin
      if (index[0]) stored_seq = dut.u_bank_local.g_flop.mem_reg[index[1]][SEQ_W-1:0];
      else stored_seq = dut.u_bank_net.g_flop.mem_reg[index[1]][SEQ_W-1:0];
    end
  endfunction

  wire [IDX_W-1:0] node[0:WAITS-1][0:PARK-1];
  wire [SEQ_W-1:0] first_seq[0:WAITS-1];
  wire [IDX_W-1:0] staged_index = {dut.staged_local_reg, dut.staged_bank_reg};
  genvar g;
  genvar h;

  // walk each list from its head
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_walk
      assign node[g][0] = dut.head_reg[g];
      for (h = 1; h < PARK; h = h + 1) begin : g_step
        assign node[g][h] = dut.link_reg[node[g][h-1]];
      end
      assign first_seq[g] = expect_reg[g] + (dut.staged_valid_reg && dut.staged_entry_reg == g);
    end
  endgenerate

  // free FIFO of each bank and the free places of its indexes
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_free
      wire out_valid = dut.g_bank_free[g].u_free.out_valid_reg;
      wire spare_valid = dut.g_bank_free[g].u_free.spare_valid_reg;
      wire pending = dut.g_bank_free[g].u_free.rd_pending_reg;
      wire [1:0] ram_count = dut.g_bank_free[g].u_free.ram_count_reg;
      wire [1:0] count = dut.g_bank_free[g].u_free.count_reg;
      wire rd_ptr = dut.g_bank_free[g].u_free.rd_ptr_reg;
      wire wr_ptr = dut.g_bank_free[g].u_free.wr_ptr_reg;
      wire out_data = dut.g_bank_free[g].u_free.out_data_reg;
      wire spare_data = dut.g_bank_free[g].u_free.spare_data_reg;
      wire pending_data = dut.g_bank_free[g].u_free.u_ram.g_flop.rd_data_reg;
      wire first_data = dut.g_bank_free[g].u_free.u_ram.g_flop.mem_reg[rd_ptr];
      wire second_data = dut.g_bank_free[g].u_free.u_ram.g_flop.mem_reg[!rd_ptr];

      for (h = 0; h < BANK_DEPTH; h = h + 1) begin : g_local
        wire [2:0] held = (out_valid && out_data == h) + (spare_valid && spare_data == h) +
            (pending && pending_data == h) + (ram_count > 0 && first_data == h) +
            (ram_count > 1 && second_data == h) + (h >= dut.fresh_reg[g]);
      end

      always @(*) begin
        if (!rst) begin
          assert (dut.fresh_reg[g] <= BANK_DEPTH);
          assert (count == out_valid + spare_valid + pending + ram_count);
          assert (count <= BANK_DEPTH);
          assert (wr_ptr == (rd_ptr ^ ram_count[0]));
          assert (!spare_valid || out_valid);
          assert (out_valid + spare_valid + pending <= 2);
        end
      end
    end
  endgenerate

  // one place for every index
  generate
    for (g = 0; g < PARK; g = g + 1) begin : g_place
      reg [3:0] places;
      integer list;
      integer step;

      always @(*) begin
        places = g_free[g % 2].g_local[g / 2].held + (dut.staged_valid_reg && staged_index == g);
        for (list = 0; list < WAITS; list = list + 1) begin
          for (step = 0; step < PARK; step = step + 1) begin
            if (step < dut.count_reg[list] && node[list][step] == g) places = places + 1;
          end
        end
        if (!rst) assert (places == 1);
      end
    end
  endgenerate

  // list shape and item numbers
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_shape
      integer step;

      always @(*) begin
        if (!rst) begin
          assert (dut.count_reg[g] <= PARK);
          if (dut.count_reg[g] != 0) assert (node[g][dut.count_reg[g]-1] == dut.tail_reg[g]);
          for (step = 0; step < PARK; step = step + 1) begin
            if (step < dut.count_reg[g]) begin
              assert (stored_seq(node[g][step]) - first_seq[g] == step[SEQ_W-1:0]);
            end
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!rst && dut.staged_valid_reg) begin
      assert (replay_item[SEQ_W-1:0] == expect_reg[dut.staged_entry_reg]);
      assert (stored_seq(staged_index) == expect_reg[dut.staged_entry_reg]);
    end
  end

endmodule
