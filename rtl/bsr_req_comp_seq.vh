// Requester sequence compares

// The compares below take one side from the record RAM late in the cycle.
// They are built from a prefix compare and carry-free tests instead of a
// subtraction, so that synthesis never leaves a ripple chain on the path.

// a < b on all but the top bit of a sequence number
function below_low;
  input [`BSR_PSN_W-2:0] a;
  input [`BSR_PSN_W-2:0] b;
  reg [`BSR_PSN_W-2:0] less;
  reg [`BSR_PSN_W-2:0] equal;
  integer span;
  integer i;
  begin
    less  = ~a & b;
    equal = ~(a ^ b);
    // combine spans of 1, 2, 4 and more bits, high bits first so that each
    // step reads the spans of the step before
    for (span = 1; span < `BSR_PSN_W - 1; span = span * 2) begin
      for (i = `BSR_PSN_W - 2; i >= span; i = i - 1) begin
        less[i]  = less[i] | (equal[i] & less[i-span]);
        equal[i] = equal[i] & equal[i-span];
      end
    end
    below_low = less[`BSR_PSN_W-2];
  end
endfunction

// sign bit of a - b
function diff_negative;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  begin
    diff_negative = a[`BSR_PSN_W-1] ^ b[`BSR_PSN_W-1] ^
        below_low(a[`BSR_PSN_W-2:0], b[`BSR_PSN_W-2:0]);
  end
endfunction

// a - b == k, from the carry that every bit would need
function diff_is;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  input [`BSR_PSN_W-1:0] k;
  reg [`BSR_PSN_W-2:0] carry_out;
  begin
    carry_out = (a[`BSR_PSN_W-2:0] & ~b[`BSR_PSN_W-2:0]) |
        ((a[`BSR_PSN_W-2:0] | ~b[`BSR_PSN_W-2:0]) & ~k[`BSR_PSN_W-2:0]);
    diff_is = (a ^ ~b ^ k) == {carry_out, 1'b1};
  end
endfunction

// a is after b in 24-bit sequence space
function after;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  begin
    after = (a != b) && !diff_negative(a, b);
  end
endfunction

// after(a, b + 1)
function after_next;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  begin
    after_next = (after(a, b) && !diff_is(a, b, {{(`BSR_PSN_W - 1) {1'b0}}, 1'b1})) ||
        ((a ^ b) == {1'b1, {(`BSR_PSN_W - 1) {1'b0}}});
  end
endfunction

// after(a + 1, b)
function next_after;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  begin
    next_after = !diff_negative(a, b) && !diff_is(a, b, {1'b0, {(`BSR_PSN_W - 1) {1'b1}}});
  end
endfunction

function is_rd_op;
  input [`BSR_WQE_OP_W-1:0] op;
  begin
    is_rd_op = (op == `BSR_WQE_READ) || (op == `BSR_WQE_CMP_SWAP) || (op == `BSR_WQE_FETCH_ADD);
  end
endfunction
