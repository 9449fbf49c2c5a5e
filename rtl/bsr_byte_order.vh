// Wire byte order

// Swap a field between wire order, first byte in the low bits, and host order
function [15:0] byte_swap16;
  input [15:0] value;
  begin
    byte_swap16 = {value[7:0], value[15:8]};
  end
endfunction

function [23:0] byte_swap24;
  input [23:0] value;
  begin
    byte_swap24 = {value[7:0], value[15:8], value[23:16]};
  end
endfunction

function [31:0] byte_swap32;
  input [31:0] value;
  begin
    byte_swap32 = {byte_swap16(value[15:0]), byte_swap16(value[31:16])};
  end
endfunction

function [63:0] byte_swap64;
  input [63:0] value;
  begin
    byte_swap64 = {byte_swap32(value[31:0]), byte_swap32(value[63:32])};
  end
endfunction
