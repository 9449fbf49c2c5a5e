// Requester sequence compares

// a is after b in 24-bit sequence space
function after;
  input [`BSR_PSN_W-1:0] a;
  input [`BSR_PSN_W-1:0] b;
  reg [`BSR_PSN_W-1:0] diff;
  begin
    diff  = a - b;
    after = (diff != {`BSR_PSN_W{1'b0}}) && !diff[`BSR_PSN_W-1];
  end
endfunction

// after(a, b) from d = a - b
function seq_after;
  input [`BSR_PSN_W-1:0] d;
  begin
    seq_after = (d != {`BSR_PSN_W{1'b0}}) && !d[`BSR_PSN_W-1];
  end
endfunction

// after(a, b + 1) from d = a - b
function seq_after_next;
  input [`BSR_PSN_W-1:0] d;
  begin
    seq_after_next = (seq_after(d) && (d != {{(`BSR_PSN_W - 1) {1'b0}}, 1'b1})) ||
        (d == {1'b1, {(`BSR_PSN_W - 1) {1'b0}}});
  end
endfunction

// after(a + 1, b) from d = a - b
function seq_next_after;
  input [`BSR_PSN_W-1:0] d;
  begin
    seq_next_after = !d[`BSR_PSN_W-1] && (d != {1'b0, {(`BSR_PSN_W - 1) {1'b1}}});
  end
endfunction

function is_rd_op;
  input [`BSR_WQE_OP_W-1:0] op;
  begin
    is_rd_op = (op == `BSR_WQE_READ) || (op == `BSR_WQE_CMP_SWAP) || (op == `BSR_WQE_FETCH_ADD);
  end
endfunction
