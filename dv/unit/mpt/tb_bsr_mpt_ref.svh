// Memory protection reference

  // reference check, from the access rule and page-list rule of the interface
  function automatic exp_t ref_check(req_t r);
    exp_t e;
    logic [255:0] ent;
    logic [64:0] lo;
    logic [64:0] hi;
    logic [63:0] va0;
    logic [63:0] page;
    logic [63:0] index;
    logic [63:0] list_addr;
    logic [63:0] word;
    int shift;
    e = '0;
    e.tag = r.tag;
    ent = ref_table[r.key[19:8]];
    lo = {1'b0, r.va} + {33'd0, r.len};
    hi = {1'b0, ent[`BSR_MRE_VA]} + {1'b0, ent[`BSR_MRE_LEN]};
    shift = int'(ent[`BSR_MRE_PAGE_SHIFT]);
    if (r.len == 0) begin
      e.status = `BSR_MCHK_OK;
      return e;
    end
    if (!ent[`BSR_MRE_VALID] || r.key[31:20] != 0 || r.key[7:0] != ent[`BSR_MRE_TAG]) begin
      e.status = `BSR_MCHK_KEY;
    end else if (r.pd != ent[`BSR_MRE_PD]) begin
      e.status = `BSR_MCHK_PD;
    end else if ((r.access & ~ent[`BSR_MRE_ACCESS]) != 0) begin
      e.status = `BSR_MCHK_ACCESS;
    end else if (r.va < ent[`BSR_MRE_VA] || lo > hi) begin
      e.status = `BSR_MCHK_BOUNDS;
    end else if (!ent[`BSR_MRE_PAGED]) begin
      e.status = `BSR_MCHK_OK;
      e.iova   = ent[`BSR_MRE_BASE] + (r.va - ent[`BSR_MRE_VA]);
      e.left   = 22'd4096 - {10'd0, e.iova[11:0]};
    end else if (shift < 12 || shift > 21) begin
      e.status = `BSR_MCHK_XLATE;
    end else begin
      page = 64'd1 << shift;
      va0 = ent[`BSR_MRE_VA] & ~(page - 1);
      index = (r.va - va0) >> shift;
      list_addr = ent[`BSR_MRE_BASE] + index * 8;
      if (host_err.exists(list_addr)) begin
        e.status = `BSR_MCHK_XLATE;
      end else begin
        word = host_mem.exists(list_addr) ? host_mem[list_addr] : 64'd0;
        e.status = `BSR_MCHK_OK;
        e.iova = (word & ~(page - 1)) | (r.va & (page - 1));
        e.left = 22'(page - (r.va & (page - 1)));
      end
    end
    return e;
  endfunction

  // region builders
  function automatic logic [255:0] make_region(logic [63:0] va, logic [63:0] len, logic [63:0] base,
                                               logic [23:0] pd, logic [7:0] tag, logic [3:0] access,
                                               bit valid, bit paged, int shift);
    logic [255:0] ent;
    ent = '0;
    ent[`BSR_MRE_VA] = va;
    ent[`BSR_MRE_LEN] = len;
    ent[`BSR_MRE_BASE] = base;
    ent[`BSR_MRE_PD] = pd;
    ent[`BSR_MRE_TAG] = tag;
    ent[`BSR_MRE_ACCESS] = access;
    ent[`BSR_MRE_VALID] = valid;
    ent[`BSR_MRE_PAGED] = paged;
    ent[`BSR_MRE_PAGE_SHIFT] = 5'(shift);
    return ent;
  endfunction

  function automatic logic [31:0] key_of(int index);
    return {12'd0, 12'(index), ref_table[index][`BSR_MRE_TAG]};
  endfunction

  // fill a page list with random aligned pages
  task automatic make_list(logic [63:0] list, int pages, int shift);
    for (int i = 0; i < pages; i++) begin
      logic [63:0] page;
      page = {16'h0000, 8'($urandom_range(1, 255)), 20'($urandom), 20'($urandom)};
      page = page & ~((64'd1 << shift) - 1);
      host_mem[list+i*8] = page;
    end
  endtask
