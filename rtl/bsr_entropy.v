// UDP source port from flow entropy

`include "bsr_defs.vh"

module bsr_entropy (
    input wire [`BSR_ENTROPY_W-1:0] seed,
    input wire [`BSR_QPN_W-1:0] local_qpn,
    input wire [23:0] remote_qpn,
    input wire [15:0] context_port,
    output wire [15:0] port
);

  localparam [15:0] CRC_POLY = 16'h1021;
  localparam [15:0] CRC_INIT = 16'hFFFF;
  localparam [15:0] PORT_BASE = 16'hC000;

  // Hash the seed and both QPNs as eight bytes, first byte first
  function [15:0] crc16;
    input [63:0] bytes;
    integer bit_index;
    reg [15:0] crc;
    reg feedback;
    begin
      crc = CRC_INIT;
      for (bit_index = 63; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback = crc[15] ^ bytes[bit_index];
        crc = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
      end
      crc16 = crc;
    end
  endfunction

  wire [63:0] message = {
    seed, {(24 - `BSR_QPN_W) {1'b0}}, local_qpn, remote_qpn
  };
  wire [15:0] hash = crc16(message);

  // Keep a port that the context gives, else place the hash in 49152 to 65535
  assign port = (context_port != 16'd0) ? context_port : (PORT_BASE | (hash & ~PORT_BASE));

endmodule
