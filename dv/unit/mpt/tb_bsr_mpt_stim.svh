// Memory protection stimulus

  // random request against a region, around and inside its bounds
  function automatic req_t random_req(int index, int qpn);
    req_t r;
    logic [255:0] ent;
    logic [63:0] va;
    logic [63:0] len;
    int pick;
    ent = ref_table[index];
    va = ent[`BSR_MRE_VA];
    len = ent[`BSR_MRE_LEN];
    r.key = {12'd0, 12'(index), ent[`BSR_MRE_TAG]};
    r.pd = ent[`BSR_MRE_PD];
    r.access = 4'(1 << $urandom_range(3)) & ent[`BSR_MRE_ACCESS];
    r.qpn = 16'(qpn);
    r.tag = 8'($urandom);
    r.len = 32'($urandom_range(4096, 1));
    if (len > 64'd1 << 30) r.va = va + {$urandom, $urandom} % (64'd1 << 30);
    else r.va = va + {$urandom, $urandom} % len;
    pick = $urandom_range(99);
    if (pick < 3) r.key[7:0] = r.key[7:0] + 1'b1;
    else if (pick < 5) r.key[31:20] = 12'($urandom_range(4095, 1));
    else if (pick < 7) r.pd = r.pd ^ 24'h1;
    else if (pick < 10) r.access = 4'($urandom);
    else if (pick < 13) r.va = va - 64'($urandom_range(64, 1));
    else if (pick < 16) r.va = va + len - 64'($urandom_range(32, 0));
    else if (pick < 18) r.len = 32'd0;
    else if (pick < 20) r.key = $urandom;
    return r;
  endfunction

  // region map
  localparam int R_FLAT = 10;
  localparam int R_FLAT_ODD = 11;
  localparam int R_PAGED_4K = 20;
  localparam int R_PAGED_64K = 21;
  localparam int R_PAGED_2M = 22;
  localparam int R_PAGED_ERR = 23;
  localparam int R_PAGED_BAD = 24;
  localparam int R_INVALID = 25;
  localparam int R_TOP = 4095;
  localparam int R_SLOW = 30;
  localparam int R_INV = 40;
  int random_regions[9];

  task automatic load_regions();
    logic [63:0] list;
    for (int i = 0; i < NUM_MR; i++) ref_table[i] = '0;
    // contiguous regions
    table_write(R_FLAT, make_region(
                64'h0000_7000_0000_0000,
                64'h0000_0001_0000_0000,
                64'h0000_0040_0000_0000,
                24'h00_1234,
                8'h5A,
                4'b1111,
                1,
                0,
                0
                ));
    table_write(R_FLAT_ODD, make_region(
                64'hFFFF_FFFF_FFFF_F000,
                64'hFFF,
                64'h0000_0012_3456_7FF1,
                24'hAB_CDEF,
                8'h01,
                4'b0101,
                1,
                0,
                0
                ));
    table_write(R_TOP, make_region(
                64'h0000_0000_1000_0FFF,
                64'd77,
                64'h0000_0001_0000_0000,
                24'h00_0001,
                8'hFF,
                4'b0010,
                1,
                0,
                0
                ));
    // paged regions with a partial first page
    list = LIST_AREA;
    make_list(list, 300, 12);
    table_write(R_PAGED_4K, make_region(
                64'h0000_5555_0000_0123, 64'd1_200_000, list, 24'h00_0777, 8'h10, 4'b0111, 1, 1, 12
                ));
    list = LIST_AREA + 32'h1_0000;
    make_list(list, 40, 16);
    table_write(R_PAGED_64K, make_region(
                64'h0000_0007_0001_2345, 64'd2_500_000, list, 24'h00_0777, 8'h11, 4'b1111, 1, 1, 16
                ));
    list = LIST_AREA + 32'h2_0000;
    make_list(list, 40, 21);
    table_write(R_PAGED_2M, make_region(
                64'h0000_1000_001F_FFF0, 64'd60_000_000, list, 24'h00_0777, 8'h12, 4'b1111, 1, 1, 21
                ));
    list = LIST_AREA + 32'h3_0000;
    make_list(list, 16, 12);
    host_mem.delete(list + 3 * 8);
    host_err[list+3*8] = 1'b1;
    table_write(R_PAGED_ERR, make_region(
                64'h0000_0000_0000_0000, 64'd65536, list, 24'h00_0777, 8'h13, 4'b1111, 1, 1, 12));
    table_write(R_PAGED_BAD, make_region(
                64'h0000_0000_0010_0000, 64'd65536, list, 24'h00_0777, 8'h14, 4'b1111, 1, 1, 11));
    table_write(R_INVALID, make_region(
                64'h0000_0000_0010_0000, 64'd65536, 64'd0, 24'h00_0777, 8'h15, 4'b1111, 0, 0, 0));
  endtask

  // directed edges of one region on one port
  task automatic edge_requests(int p, int index, int qpn);
    req_t r;
    logic [255:0] ent;
    logic [63:0] len;
    ent = ref_table[index];
    r = '0;
    r.key = key_of(index);
    r.pd = ent[`BSR_MRE_PD];
    r.qpn = 16'(qpn);
    // whole region, first and last byte, one byte either side
    r.va = ent[`BSR_MRE_VA];
    len = ent[`BSR_MRE_LEN];
    r.len = (len > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : len[31:0];
    r.tag = 8'd1;
    req_q[p].push_back(r);
    r.len = 32'd1;
    r.tag = 8'd2;
    req_q[p].push_back(r);
    r.va  = ent[`BSR_MRE_VA] - 1;
    r.tag = 8'd3;
    req_q[p].push_back(r);
    r.va  = ent[`BSR_MRE_VA] + ent[`BSR_MRE_LEN] - 1;
    r.tag = 8'd4;
    req_q[p].push_back(r);
    r.len = 32'd2;
    r.tag = 8'd5;
    req_q[p].push_back(r);
    r.va  = ent[`BSR_MRE_VA] + ent[`BSR_MRE_LEN];
    r.len = 32'd1;
    r.tag = 8'd6;
    req_q[p].push_back(r);
    // zero length needs no key
    r.len = 32'd0;
    r.key = 32'hDEAD_BEEF;
    r.tag = 8'd7;
    req_q[p].push_back(r);
    // key, PD and each right
    r = '0;
    r.key = key_of(index);
    r.pd = ent[`BSR_MRE_PD];
    r.qpn = 16'(qpn);
    r.va = ent[`BSR_MRE_VA];
    r.len = 32'd8;
    r.key[7:0] = r.key[7:0] ^ 8'h80;
    r.tag = 8'd8;
    req_q[p].push_back(r);
    r.key = key_of(index) | 32'h0010_0000;
    r.tag = 8'd9;
    req_q[p].push_back(r);
    r.key = key_of(index);
    r.pd  = r.pd + 1'b1;
    r.tag = 8'd10;
    req_q[p].push_back(r);
    r.pd = ent[`BSR_MRE_PD];
    for (int a = 0; a < 4; a++) begin
      r.access = 4'(1 << a);
      r.tag = 8'(11 + a);
      req_q[p].push_back(r);
    end
    r.access = 4'd0;
    r.tag = 8'd15;
    req_q[p].push_back(r);
  endtask
