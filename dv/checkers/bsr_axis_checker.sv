// AXI4-Stream frame checker

module bsr_axis_checker #(
  parameter integer DATA_W       = 512,
  parameter integer NO_GAPS      = 0,
  parameter integer ALWAYS_READY = 0
) (
  input wire                clk,
  input wire                rst,
  input wire [DATA_W-1:0]   tdata,
  input wire [DATA_W/8-1:0] tkeep,
  input wire                tlast,
  input wire                tuser,
  input wire                tvalid,
  input wire                tready
);
  localparam integer KEEP_W = DATA_W / 8;

  // Reset seen for a full cycle
  reg rst_q = 1'b0;
  always @(posedge clk) rst_q <= rst;

  // Inside a frame after its first beat
  reg in_frame = 1'b0;
  always @(posedge clk) begin
    if (rst) in_frame <= 1'b0;
    else if (tvalid && tready) in_frame <= !tlast;
  end

  wire [KEEP_W-1:0] keep_plus_one = tkeep + {{(KEEP_W-1){1'b0}}, 1'b1};

  // Quiet during reset
  a_reset: assert property (@(posedge clk) rst && rst_q |-> !tvalid && !tready)
    else $error("%m: TVALID or TREADY during reset");

  // Handshake
  a_hold: assert property (@(posedge clk) disable iff (rst)
      tvalid && !tready |=> tvalid) else $error("%m: TVALID dropped");
  a_stable: assert property (@(posedge clk) disable iff (rst)
      tvalid && !tready |=> $stable({tdata, tkeep, tlast, tuser}))
    else $error("%m: payload changed while stalled");

  // Byte enables
  a_keep_contiguous: assert property (@(posedge clk) disable iff (rst)
      tvalid |-> tkeep[0] && (keep_plus_one & tkeep) == '0)
    else $error("%m: TKEEP %h not contiguous from lane 0", tkeep);
  a_keep_full: assert property (@(posedge clk) disable iff (rst)
      tvalid && !tlast |-> &tkeep)
    else $error("%m: TKEEP %h not all ones on a beat before TLAST", tkeep);

  // Options
  generate
    if (NO_GAPS != 0) begin : g_no_gaps
      a_no_gap: assert property (@(posedge clk) disable iff (rst) in_frame |-> tvalid)
        else $error("%m: TVALID gap inside a frame");
    end
    if (ALWAYS_READY != 0) begin : g_always_ready
      a_ready: assert property (@(posedge clk) !rst |-> tready)
        else $error("%m: TREADY low out of reset");
    end
  endgenerate

endmodule
