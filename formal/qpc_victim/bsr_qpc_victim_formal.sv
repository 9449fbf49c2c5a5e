// Victim choice proof harness

`include "bsr_defs.vh"

module bsr_qpc_victim_formal #(
    parameter SETS = 4,
    parameter WAYS = 4,
    parameter WAITS = 2,
    parameter QPN_W = 4,
    parameter SET_W = 2,
    parameter WAY_W = 2,
    parameter WAIT_W = 1,
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOTS = SETS * WAYS,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter PHASE_W = `BSR_QPC_PHASE_W
) (
    input wire clk,
    input wire rst,
    input wire [WAITS-1:0] entry_valid,
    input wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    input wire [WAITS*PHASE_W-1:0] entry_phase,
    input wire [WAITS*SLOT_BITS-1:0] entry_slot,
    input wire [WAITS-1:0] entry_idle,
    input wire [WAITS-1:0] entry_discard,
    input wire [SLOTS-1:0] tag_valid,
    input wire [SLOTS*TAG_W-1:0] tag_value,
    input wire [SETS*(WAYS-1)-1:0] plru,
    input wire [SLOTS-1:0] pinned,
    input wire net_pin,
    input wire [SLOT_BITS-1:0] net_pin_slot,
    input wire local_pin,
    input wire [SLOT_BITS-1:0] local_pin_slot,
    input wire local_alloc_valid,
    input wire open_alloc_valid,
    input wire [SLOT_BITS-1:0] local_alloc_slot,
    input wire [SLOT_BITS-1:0] open_alloc_slot,
    input wire install_busy,
    input wire row_free
);

  localparam [PHASE_W-1:0] PHASE_VICTIM = 3'd0;
  localparam [PHASE_W-1:0] PHASE_EVICT = 3'd1;

  wire commit;
  wire [WAIT_W-1:0] commit_entry;
  wire [SLOT_BITS-1:0] commit_slot;
  wire commit_gather;
  wire commit_report;
  wire commit_discard;
  wire [`BSR_QPN_W-1:0] commit_old_qpn;
  wire [SET_W-1:0] commit_set;
  wire [WAY_W-1:0] commit_way;

  bsr_qpc_victim #(
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_phase(entry_phase),
      .entry_slot(entry_slot),
      .entry_idle(entry_idle),
      .entry_discard(entry_discard),
      .tag_valid(tag_valid),
      .tag_value(tag_value),
      .plru(plru),
      .pinned(pinned),
      .net_pin(net_pin),
      .net_pin_slot(net_pin_slot),
      .local_pin(local_pin),
      .local_pin_slot(local_pin_slot),
      .local_alloc_valid(local_alloc_valid),
      .open_alloc_valid(open_alloc_valid),
      .local_alloc_slot(local_alloc_slot),
      .open_alloc_slot(open_alloc_slot),
      .install_busy(install_busy),
      .row_free(row_free),
      .commit(commit),
      .commit_entry(commit_entry),
      .commit_slot(commit_slot),
      .commit_gather(commit_gather),
      .commit_report(commit_report),
      .commit_discard(commit_discard),
      .commit_old_qpn(commit_old_qpn),
      .commit_set(commit_set),
      .commit_way(commit_way)
  );

  // start in reset
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  // slot held by another entry that owns a slot
  reg held_elsewhere;
  integer e;

  always @(*) begin
    held_elsewhere = 1'b0;
    for (e = 0; e < WAITS; e = e + 1) begin
      if (entry_valid[e] && entry_phase[e*PHASE_W+:PHASE_W] != PHASE_VICTIM &&
          entry_slot[e*SLOT_BITS+:SLOT_BITS] == commit_slot && e != commit_entry) begin
        held_elsewhere = 1'b1;
      end
    end
  end

  wire [PHASE_W-1:0] phase = entry_phase[commit_entry*PHASE_W+:PHASE_W];

  // A committed victim is unpinned, owned by no other entry and by no
  // allocation of this cycle, and the committing entry still wants it.
  always @(*) begin
    if (!rst && commit) begin
      assert (!pinned[commit_slot]);
      assert (!(net_pin && net_pin_slot == commit_slot));
      assert (!(local_pin && local_pin_slot == commit_slot));
      assert (!held_elsewhere);
      assert (!(local_alloc_valid && local_alloc_slot == commit_slot));
      assert (!(open_alloc_valid && open_alloc_slot == commit_slot));
      assert (!install_busy);
      assert (entry_valid[commit_entry]);
      assert (phase == PHASE_VICTIM || (phase == PHASE_EVICT && entry_idle[commit_entry]));
      assert (commit_slot == {commit_set, commit_way});
      assert (!commit_gather || row_free);
    end
  end

endmodule
