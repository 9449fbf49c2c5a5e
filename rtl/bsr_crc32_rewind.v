// CRC rewind over trailing zero bytes

module bsr_crc32_rewind #(
    parameter BYTES = 64
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire [31:0] s_state,
    input wire [$clog2(BYTES)-1:0] s_tail,
    output wire m_valid,
    output wire [31:0] m_crc
);

  localparam TAIL_W = $clog2(BYTES);
  localparam FIRST_STEPS = (TAIL_W + 1) / 2;
  localparam [31:0] POLY = 32'hEDB8_8320;

  // Undo one zero-bit shift. The top bit of the shifted state is the bit
  // that left, because the reflected polynomial has bit 31 set.
  function [31:0] unshift;
    input [31:0] value;
    begin
      unshift = (((value[31] ? (value ^ POLY) : value)) << 1) | {31'd0, value[31]};
    end
  endfunction

  // State bits that feed one output bit after undoing count zero bits. Undoing
  // moves bit m to bit m+1, so columns past bit 31 come from repeated
  // unshifts of bit 31.
  function [31:0] unshift_mask;
    input integer bit_index;
    input integer count;
    integer m;
    integer k;
    reg [31:0] value;
    reg [31:0] mask;
    begin
      mask = 32'd0;
      for (m = 0; m + count < 31; m = m + 1) begin
        mask[m] = (m + count == bit_index);
      end
      value = 32'h8000_0000;
      for (k = 0; k <= count; k = k + 1) begin
        m = k + 31 - count;
        if (m >= 0) begin
          mask[m] = value[bit_index];
        end
        value = unshift(value);
      end
      unshift_mask = mask;
    end
  endfunction

  wire [32*(TAIL_W+1)-1:0] chain;
  reg [31:0] half_state_reg;
  reg [TAIL_W-1:FIRST_STEPS] half_tail_reg;
  reg half_valid_reg;
  reg [31:0] out_crc_reg;
  reg out_valid_reg;

  // One conditional matrix per tail bit, the low bits in the first stage
  genvar p;
  genvar j;
  generate
    for (p = 0; p < TAIL_W; p = p + 1) begin : g_step
      wire [31:0] step_in;
      wire [31:0] step_out;
      wire step_en;
      if (p == FIRST_STEPS) begin : g_from_reg
        assign step_in = half_state_reg;
        assign step_en = half_tail_reg[p];
      end else if (p < FIRST_STEPS) begin : g_first
        assign step_in = chain[32*p+:32];
        assign step_en = s_tail[p];
      end else begin : g_second
        assign step_in = chain[32*p+:32];
        assign step_en = half_tail_reg[p];
      end
      for (j = 0; j < 32; j = j + 1) begin : g_bit
        localparam [31:0] MASK = unshift_mask(j, 8 << p);
        assign step_out[j] = step_en ? ^(step_in & MASK) : step_in[j];
      end
      assign chain[32*(p+1)+:32] = step_out;
    end
  endgenerate

  assign chain[31:0] = s_state;

  always @(posedge clk) begin
    if (rst) begin
      half_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      half_valid_reg <= s_valid;
      out_valid_reg  <= half_valid_reg;
    end
    half_state_reg <= chain[32*FIRST_STEPS+:32];
    half_tail_reg <= s_tail[TAIL_W-1:FIRST_STEPS];
    out_crc_reg <= ~chain[32*TAIL_W+:32];
  end

  assign m_valid = out_valid_reg;
  assign m_crc   = out_crc_reg;

endmodule
