// Round-robin arbiter

module bsr_arb_rr #(
    parameter N = 4
) (
    input wire clk,
    input wire rst,
    input wire [N-1:0] req,
    input wire accept,
    output wire [N-1:0] grant
);

  reg [N-1:0] mask_reg;
  reg [N-1:0] mask_next;
  reg [N-1:0] masked_first;
  reg [N-1:0] plain_first;
  reg [N-1:0] above_grant;
  reg masked_seen;
  reg plain_seen;
  integer i;

  wire [N-1:0] masked_req = req & mask_reg;

  // Mask bits are set above the last accepted grant, so the search starts
  // just past it and wraps to the plain request vector when nothing is above.
  always @(*) begin
    masked_seen = 1'b0;
    plain_seen  = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      masked_first[i] = masked_req[i] && !masked_seen;
      plain_first[i] = req[i] && !plain_seen;
      masked_seen = masked_seen || masked_req[i];
      plain_seen = plain_seen || req[i];
    end
  end

  assign grant = (|masked_req) ? masked_first : plain_first;

  // move the mask past an accepted grant
  always @(*) begin
    above_grant[0] = 1'b0;
    for (i = 1; i < N; i = i + 1) begin
      above_grant[i] = above_grant[i-1] || grant[i-1];
    end

    mask_next = mask_reg;
    if (accept && (|grant)) begin
      mask_next = above_grant;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
