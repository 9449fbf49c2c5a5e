// Parallel ICRC engine

module bsr_crc32_stream #(
    parameter BYTES  = 64,
    parameter GROUPS = 8
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire s_start,
    input wire s_last,
    input wire [BYTES*8-1:0] s_data,
    input wire [$clog2(BYTES)-1:0] s_tail,
    output wire m_valid,
    output wire [31:0] m_crc
);

  localparam TAIL_W = $clog2(BYTES);
  localparam BITS = BYTES * 8;
  localparam GROUP_BITS = BITS / GROUPS;
  localparam [31:0] POLY = 32'hEDB8_8320;

  // State after k zero-bit shifts from state bit 0. Shifting is linear and
  // shift(bit m) = bit m-1, so every matrix column is one of these vectors.
  function [31:0] shift_vector;
    input integer count;
    integer k;
    reg [31:0] value;
    begin
      value = 32'd1;
      for (k = 0; k < count; k = k + 1) begin
        value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
      end
      shift_vector = value;
    end
  endfunction

  // Data bits that feed one output bit, for a beat that starts from state zero
  function [BITS-1:0] data_mask;
    input [4:0] bit_index;
    integer k;
    integer lane;
    integer lane_bit;
    reg [31:0] value;
    reg [BITS-1:0] mask;
    begin
      mask  = {BITS{1'b0}};
      value = 32'd1;
      for (k = 1; k <= BITS; k = k + 1) begin
        value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
        lane = BYTES - 1 - ((k - 1) / 8);
        lane_bit = 8 * (BYTES - lane) - k;
        mask[8*lane+lane_bit] = value[bit_index];
      end
      data_mask = mask;
    end
  endfunction

  // State bits that feed one output bit after a whole beat
  function [31:0] state_mask;
    input [4:0] bit_index;
    integer m;
    reg [31:0] value;
    reg [31:0] mask;
    begin
      mask  = 32'd0;
      value = shift_vector(BITS - 31);
      for (m = 31; m >= 0; m = m - 1) begin
        mask[m] = value[bit_index];
        value   = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
      end
      state_mask = mask;
    end
  endfunction

  reg [GROUPS*32-1:0] part_reg;
  reg part_valid_reg;
  reg part_start_reg;
  reg part_last_reg;
  reg [TAIL_W-1:0] part_tail_reg;
  reg [31:0] state_reg;
  reg [31:0] state_next;
  reg sum_valid_reg;
  reg [TAIL_W-1:0] sum_tail_reg;
  reg [31:0] beat_sum;
  wire [31:0] state_advanced;
  wire [GROUPS*32-1:0] part_next;
  integer g;

  // Fold each lane group through its matrix
  genvar gi;
  genvar ji;
  generate
    for (ji = 0; ji < 32; ji = ji + 1) begin : g_bit
      localparam [BITS-1:0] MASK = data_mask(ji);
      localparam [31:0] SMASK = state_mask(ji);
      for (gi = 0; gi < GROUPS; gi = gi + 1) begin : g_group
        assign part_next[gi*32+ji] =
            ^(s_data[gi*GROUP_BITS+:GROUP_BITS] & MASK[gi*GROUP_BITS+:GROUP_BITS]);
      end
      assign state_advanced[ji] = ^(state_reg & SMASK);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= s_valid;
    end
    part_reg <= part_next;
    part_start_reg <= s_start;
    part_last_reg <= s_last;
    part_tail_reg <= s_tail;
  end

  // Combine the groups and carry the running state
  always @(*) begin
    beat_sum = 32'd0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      beat_sum = beat_sum ^ part_reg[g*32+:32];
    end
    state_next = state_reg;
    if (part_valid_reg) begin
      state_next = part_start_reg ? beat_sum : (state_advanced ^ beat_sum);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= 32'd0;
      sum_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      sum_valid_reg <= part_valid_reg && part_last_reg;
    end
    sum_tail_reg <= part_tail_reg;
  end

  // Take back the zero bytes past the end of the region
  bsr_crc32_rewind #(
      .BYTES(BYTES)
  ) u_rewind (
      .clk(clk),
      .rst(rst),
      .s_valid(sum_valid_reg),
      .s_state(state_reg),
      .s_tail(sum_tail_reg),
      .m_valid(m_valid),
      .m_crc(m_crc)
  );

endmodule
