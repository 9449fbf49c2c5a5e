// ICRC pseudo-header masks

// Masks over the first HDR_BYTES bytes of a frame, by VLAN and IP version:
// bytes forced to ones and bytes kept. The four bytes ahead of the IP header
// stand for the all-ones seed and the four before them for the rest of the
// pseudo LRH, which a zero state absorbs. The including module defines
// HDR_BYTES.
function [HDR_BYTES*8-1:0] icrc_ones;
  input integer vlan;
  input integer ipv6;
  integer ip;
  integer udp;
  integer k;
  reg [HDR_BYTES*8-1:0] mask;
  begin
    mask = {HDR_BYTES * 8{1'b0}};
    ip   = (vlan != 0) ? 18 : 14;
    udp  = ip + ((ipv6 != 0) ? 40 : 20);
    for (k = ip - 4; k < ip; k = k + 1) begin
      mask[k*8+:8] = 8'hFF;
    end
    if (ipv6 != 0) begin
      mask[ip*8+:4] = 4'hF;
      mask[(ip+1)*8+:24] = 24'hFF_FFFF;
      mask[(ip+7)*8+:8] = 8'hFF;
    end else begin
      mask[(ip+1)*8+:8]   = 8'hFF;
      mask[(ip+8)*8+:8]   = 8'hFF;
      mask[(ip+10)*8+:16] = 16'hFFFF;
    end
    mask[(udp+6)*8+:16] = 16'hFFFF;
    mask[(udp+12)*8+:8] = 8'hFF;
    icrc_ones = mask;
  end
endfunction

function [HDR_BYTES*8-1:0] icrc_keep;
  input integer vlan;
  integer k;
  reg [HDR_BYTES*8-1:0] mask;
  begin
    mask = {HDR_BYTES * 8{1'b1}};
    for (k = 0; k < ((vlan != 0) ? 14 : 10); k = k + 1) begin
      mask[k*8+:8] = 8'h00;
    end
    icrc_keep = mask;
  end
endfunction

localparam [HDR_BYTES*8-1:0] ONES_V4 = icrc_ones(0, 0);
localparam [HDR_BYTES*8-1:0] ONES_V6 = icrc_ones(0, 1);
localparam [HDR_BYTES*8-1:0] ONES_VLAN_V4 = icrc_ones(1, 0);
localparam [HDR_BYTES*8-1:0] ONES_VLAN_V6 = icrc_ones(1, 1);
localparam [HDR_BYTES*8-1:0] KEEP_PLAIN = icrc_keep(0);
localparam [HDR_BYTES*8-1:0] KEEP_VLAN = icrc_keep(1);
