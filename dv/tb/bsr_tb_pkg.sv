// Testbench package

`timescale 1ns/1ps

package bsr_tb_pkg;

  typedef byte unsigned bytes_t[$];

  // BTH opcodes, RC transport
  localparam byte unsigned OP_SEND_FIRST           = 8'h00;
  localparam byte unsigned OP_SEND_MIDDLE          = 8'h01;
  localparam byte unsigned OP_SEND_LAST            = 8'h02;
  localparam byte unsigned OP_SEND_LAST_IMM        = 8'h03;
  localparam byte unsigned OP_SEND_ONLY            = 8'h04;
  localparam byte unsigned OP_SEND_ONLY_IMM        = 8'h05;
  localparam byte unsigned OP_WRITE_FIRST          = 8'h06;
  localparam byte unsigned OP_WRITE_MIDDLE         = 8'h07;
  localparam byte unsigned OP_WRITE_LAST           = 8'h08;
  localparam byte unsigned OP_WRITE_LAST_IMM       = 8'h09;
  localparam byte unsigned OP_WRITE_ONLY           = 8'h0A;
  localparam byte unsigned OP_WRITE_ONLY_IMM       = 8'h0B;
  localparam byte unsigned OP_READ_REQUEST         = 8'h0C;
  localparam byte unsigned OP_READ_RESPONSE_FIRST  = 8'h0D;
  localparam byte unsigned OP_READ_RESPONSE_MIDDLE = 8'h0E;
  localparam byte unsigned OP_READ_RESPONSE_LAST   = 8'h0F;
  localparam byte unsigned OP_READ_RESPONSE_ONLY   = 8'h10;
  localparam byte unsigned OP_ACKNOWLEDGE          = 8'h11;
  localparam byte unsigned OP_ATOMIC_ACKNOWLEDGE   = 8'h12;
  localparam byte unsigned OP_COMPARE_SWAP         = 8'h13;
  localparam byte unsigned OP_FETCH_ADD            = 8'h14;
  localparam byte unsigned OP_SEND_LAST_INV        = 8'h16;
  localparam byte unsigned OP_SEND_ONLY_INV        = 8'h17;

  localparam int unsigned ROCE_UDP_PORT = 4791;
  localparam int unsigned ETH_MIN_FRAME = 60;

  // Extension headers by opcode
  function automatic bit op_has_reth(byte unsigned op);
    return op == OP_WRITE_FIRST || op == OP_WRITE_ONLY || op == OP_WRITE_ONLY_IMM ||
           op == OP_READ_REQUEST;
  endfunction

  function automatic bit op_has_atomiceth(byte unsigned op);
    return op == OP_COMPARE_SWAP || op == OP_FETCH_ADD;
  endfunction

  function automatic bit op_has_aeth(byte unsigned op);
    return op == OP_READ_RESPONSE_FIRST || op == OP_READ_RESPONSE_LAST ||
           op == OP_READ_RESPONSE_ONLY || op == OP_ACKNOWLEDGE || op == OP_ATOMIC_ACKNOWLEDGE;
  endfunction

  function automatic bit op_has_atomicacketh(byte unsigned op);
    return op == OP_ATOMIC_ACKNOWLEDGE;
  endfunction

  function automatic bit op_has_immdt(byte unsigned op);
    return op == OP_SEND_LAST_IMM || op == OP_SEND_ONLY_IMM ||
           op == OP_WRITE_LAST_IMM || op == OP_WRITE_ONLY_IMM;
  endfunction

  function automatic bit op_has_ieth(byte unsigned op);
    return op == OP_SEND_LAST_INV || op == OP_SEND_ONLY_INV;
  endfunction

  // Header fields of one RoCEv2 frame
  typedef struct {
    bit [47:0]  dst_mac;
    bit [47:0]  src_mac;
    bit         has_vlan;
    bit [15:0]  vlan_tci;
    bit         is_ipv6;
    bit [7:0]   tos;
    bit [15:0]  ip_id;
    bit [2:0]   ip_flags;
    bit [12:0]  frag_offset;
    bit [7:0]   ttl;
    bit [15:0]  ip_checksum;
    bit [31:0]  ip4_src;
    bit [31:0]  ip4_dst;
    bit [7:0]   traffic_class;
    bit [19:0]  flow_label;
    bit [7:0]   hop_limit;
    bit [127:0] ip6_src;
    bit [127:0] ip6_dst;
    bit [15:0]  udp_sport;
    bit [15:0]  udp_dport;
    bit [15:0]  udp_length;
    bit [15:0]  udp_checksum;
    bit [7:0]   opcode;
    bit         se;
    bit         migreq;
    bit [1:0]   padcnt;
    bit [3:0]   tver;
    bit [15:0]  pkey;
    bit         fecn;
    bit         becn;
    bit [5:0]   resv6;
    bit [23:0]  dqpn;
    bit         ackreq;
    bit [6:0]   resv7;
    bit [23:0]  psn;
    bit [63:0]  va;
    bit [31:0]  rkey;
    bit [31:0]  dmalen;
    bit [63:0]  swap_add;
    bit [63:0]  compare;
    bit [7:0]   syndrome;
    bit [23:0]  msn;
    bit [63:0]  orig_data;
    bit [31:0]  imm;
    bit [31:0]  icrc;
  } roce_hdr_t;

  // Fill a header with usable defaults
  function automatic roce_hdr_t roce_hdr_default();
    roce_hdr_t h;
    h = '{default: '0};
    h.dst_mac   = 48'h02_00_00_00_00_02;
    h.src_mac   = 48'h02_00_00_00_00_01;
    h.ttl       = 8'd64;
    h.ip_flags  = 3'b010;
    h.ip4_src   = 32'h0A_00_00_01;
    h.ip4_dst   = 32'h0A_00_00_02;
    h.hop_limit = 8'd64;
    h.ip6_src   = {16'hFD00, 96'h1};
    h.ip6_dst   = {16'hFD00, 96'h2};
    h.udp_sport = 16'hC000;
    h.udp_dport = ROCE_UDP_PORT;
    h.pkey      = 16'hFFFF;
    return h;
  endfunction

  // CRC-32 as in Ethernet (reflected, init and final xor all ones)
  function automatic bit [31:0] crc32_step(bit [31:0] crc, byte unsigned b);
    crc = crc ^ {24'd0, b};
    for (int i = 0; i < 8; i++)
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    return crc;
  endfunction

  function automatic bit [31:0] crc32(bytes_t d);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (d[i]) crc = crc32_step(crc, d[i]);
    return ~crc;
  endfunction

  // One's complement sum over a 20-byte IPv4 header with the checksum field zeroed
  function automatic bit [15:0] ipv4_checksum(bytes_t f, int offset);
    bit [31:0] sum = 0;
    for (int i = 0; i < 20; i += 2) begin
      if (i != 10) sum += {f[offset + i], f[offset + i + 1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  // UDP checksum over the IPv6 pseudo-header, UDP header and data
  function automatic bit [15:0] udp6_checksum(bytes_t f, int l3);
    bit [31:0] sum = 0;
    int udp_len;
    int udp;
    udp = l3 + 40;
    udp_len = get16(f, l3 + 4);
    for (int i = 8; i < 40; i += 2) sum += {16'd0, f[l3 + i], f[l3 + i + 1]};
    sum += udp_len + 17;
    for (int i = 0; i < udp_len; i += 2) begin
      if (i != 6) sum += {16'd0, f[udp + i], (i + 1 < udp_len) ? f[udp + i + 1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    return (sum[15:0] == 16'hFFFF) ? 16'hFFFF : ~sum[15:0];
  endfunction

  function automatic void put16(ref bytes_t f, input bit [15:0] v);
    f.push_back(v[15:8]);
    f.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t f, input bit [31:0] v);
    put16(f, v[31:16]);
    put16(f, v[15:0]);
  endfunction

  function automatic void put64(ref bytes_t f, input bit [63:0] v);
    put32(f, v[63:32]);
    put32(f, v[31:0]);
  endfunction

  function automatic bit [15:0] get16(bytes_t f, int o);
    return {f[o], f[o + 1]};
  endfunction

  function automatic bit [31:0] get32(bytes_t f, int o);
    return {f[o], f[o + 1], f[o + 2], f[o + 3]};
  endfunction

  function automatic bit [63:0] get64(bytes_t f, int o);
    return {get32(f, o), get32(f, o + 4)};
  endfunction

  // Layout of a RoCEv2 frame, found from its headers
  typedef struct {
    bit ok;
    bit is_ipv6;
    int l3_offset;
    int udp_offset;
    int bth_offset;
    int payload_offset;
    int icrc_offset;
    string error;
  } roce_layout_t;

  function automatic roce_layout_t roce_layout(bytes_t f);
    roce_layout_t l;
    int ethertype;
    int ip_end;
    int ext;
    byte unsigned op;
    l.ok = 0;
    l.error = "";
    if (f.size() < 14) begin l.error = "runt frame"; return l; end

    // Ethernet and VLAN
    l.l3_offset = 14;
    ethertype = get16(f, 12);
    if (ethertype == 16'h8100) begin
      if (f.size() < 18) begin l.error = "runt VLAN frame"; return l; end
      ethertype = get16(f, 16);
      l.l3_offset = 18;
    end

    // IP
    if (ethertype == 16'h0800) begin
      l.is_ipv6 = 0;
      if (f.size() < l.l3_offset + 20) begin l.error = "short IPv4 header"; return l; end
      if (f[l.l3_offset] != 8'h45) begin l.error = "IPv4 version or IHL"; return l; end
      if (f[l.l3_offset + 9] != 8'd17) begin l.error = "not UDP"; return l; end
      l.udp_offset = l.l3_offset + 20;
      ip_end = l.l3_offset + get16(f, l.l3_offset + 2);
    end else if (ethertype == 16'h86DD) begin
      l.is_ipv6 = 1;
      if (f.size() < l.l3_offset + 40) begin l.error = "short IPv6 header"; return l; end
      if (f[l.l3_offset][7:4] != 4'd6) begin l.error = "IPv6 version"; return l; end
      if (f[l.l3_offset + 6] != 8'd17) begin l.error = "not UDP"; return l; end
      l.udp_offset = l.l3_offset + 40;
      ip_end = l.udp_offset + get16(f, l.l3_offset + 4);
    end else begin
      l.error = "not IP";
      return l;
    end
    if (ip_end > f.size()) begin l.error = "IP length beyond frame"; return l; end

    // UDP and BTH
    if (get16(f, l.udp_offset + 2) != ROCE_UDP_PORT) begin l.error = "not RoCEv2 port"; return l; end
    l.bth_offset = l.udp_offset + 8;
    l.icrc_offset = ip_end - 4;
    if (l.icrc_offset < l.bth_offset + 12) begin l.error = "short BTH"; return l; end

    // Extension headers
    op = f[l.bth_offset];
    ext = 0;
    if (op_has_reth(op)) ext += 16;
    if (op_has_atomiceth(op)) ext += 28;
    if (op_has_aeth(op)) ext += 4;
    if (op_has_atomicacketh(op)) ext += 8;
    if (op_has_immdt(op) || op_has_ieth(op)) ext += 4;
    l.payload_offset = l.bth_offset + 12 + ext;
    if (l.payload_offset + f[l.bth_offset + 1][5:4] > l.icrc_offset) begin
      l.error = "headers beyond ICRC";
      return l;
    end
    l.ok = 1;
    return l;
  endfunction

  // ICRC over the masked pseudo-header, IP, UDP, BTH and payload
  function automatic bit [31:0] roce_icrc(bytes_t f);
    roce_layout_t l;
    bytes_t m;
    l = roce_layout(f);
    if (!l.ok) return 32'h0;

    // Replace the LRH with ones
    repeat (8) m.push_back(8'hFF);
    for (int i = l.l3_offset; i < l.icrc_offset; i++) m.push_back(f[i]);

    // Mask the variant fields
    if (l.is_ipv6) begin
      m[8] = {m[8][7:4], 4'hF};
      m[9] = 8'hFF;
      m[10] = 8'hFF;
      m[11] = 8'hFF;
      m[8 + 7] = 8'hFF;
    end else begin
      m[8 + 1] = 8'hFF;
      m[8 + 8] = 8'hFF;
      m[8 + 10] = 8'hFF;
      m[8 + 11] = 8'hFF;
    end
    m[8 + l.udp_offset - l.l3_offset + 6] = 8'hFF;
    m[8 + l.udp_offset - l.l3_offset + 7] = 8'hFF;
    m[8 + l.bth_offset - l.l3_offset + 4] = 8'hFF;
    return crc32(m);
  endfunction

  // ICRC as carried in the frame, first byte least significant
  function automatic bit [31:0] roce_icrc_field(bytes_t f);
    roce_layout_t l;
    l = roce_layout(f);
    if (!l.ok) return 32'h0;
    return {f[l.icrc_offset + 3], f[l.icrc_offset + 2], f[l.icrc_offset + 1], f[l.icrc_offset]};
  endfunction

  // Parse a frame into header fields and payload
  function automatic bit parse_roce(input bytes_t f, output roce_hdr_t h, output bytes_t payload,
                                    output string error);
    roce_layout_t l;
    int o;
    h = '{default: '0};
    payload = {};
    l = roce_layout(f);
    error = l.error;
    if (!l.ok) return 0;

    h.dst_mac = {f[0], f[1], f[2], f[3], f[4], f[5]};
    h.src_mac = {f[6], f[7], f[8], f[9], f[10], f[11]};
    h.has_vlan = l.l3_offset == 18;
    if (h.has_vlan) h.vlan_tci = get16(f, 14);

    o = l.l3_offset;
    h.is_ipv6 = l.is_ipv6;
    if (l.is_ipv6) begin
      h.traffic_class = {f[o][3:0], f[o + 1][7:4]};
      h.flow_label = {f[o + 1][3:0], f[o + 2], f[o + 3]};
      h.hop_limit = f[o + 7];
      for (int i = 0; i < 16; i++) begin
        h.ip6_src[127 - 8 * i -: 8] = f[o + 8 + i];
        h.ip6_dst[127 - 8 * i -: 8] = f[o + 24 + i];
      end
    end else begin
      h.tos = f[o + 1];
      h.ip_id = get16(f, o + 4);
      h.ip_flags = f[o + 6][7:5];
      h.frag_offset = {f[o + 6][4:0], f[o + 7]};
      h.ttl = f[o + 8];
      h.ip_checksum = get16(f, o + 10);
      h.ip4_src = get32(f, o + 12);
      h.ip4_dst = get32(f, o + 16);
    end

    o = l.udp_offset;
    h.udp_sport = get16(f, o);
    h.udp_dport = get16(f, o + 2);
    h.udp_length = get16(f, o + 4);
    h.udp_checksum = get16(f, o + 6);

    o = l.bth_offset;
    h.opcode = f[o];
    {h.se, h.migreq, h.padcnt, h.tver} = f[o + 1];
    h.pkey = get16(f, o + 2);
    {h.fecn, h.becn, h.resv6} = f[o + 4];
    h.dqpn = {f[o + 5], f[o + 6], f[o + 7]};
    {h.ackreq, h.resv7} = f[o + 8];
    h.psn = {f[o + 9], f[o + 10], f[o + 11]};
    o += 12;

    if (op_has_reth(h.opcode)) begin
      h.va = get64(f, o);
      h.rkey = get32(f, o + 8);
      h.dmalen = get32(f, o + 12);
      o += 16;
    end
    if (op_has_atomiceth(h.opcode)) begin
      h.va = get64(f, o);
      h.rkey = get32(f, o + 8);
      h.swap_add = get64(f, o + 12);
      h.compare = get64(f, o + 20);
      o += 28;
    end
    if (op_has_aeth(h.opcode)) begin
      h.syndrome = f[o];
      h.msn = {f[o + 1], f[o + 2], f[o + 3]};
      o += 4;
    end
    if (op_has_atomicacketh(h.opcode)) begin
      h.orig_data = get64(f, o);
      o += 8;
    end
    if (op_has_immdt(h.opcode) || op_has_ieth(h.opcode)) begin
      h.imm = get32(f, o);
      o += 4;
    end

    for (int i = o; i < l.icrc_offset - h.padcnt; i++) payload.push_back(f[i]);
    h.icrc = roce_icrc_field(f);
    return 1;
  endfunction

  // Build a frame from header fields and payload
  // The pad count, lengths, IPv4 checksum and ICRC are computed here. A zero UDP
  // checksum is kept for IPv4 and computed for IPv6; any other value is sent as given.
  function automatic bytes_t build_roce(roce_hdr_t h, bytes_t payload);
    bytes_t f;
    int l3;
    int ext;
    int pad;
    int udp_len;
    bit [31:0] icrc;

    // Ethernet and VLAN
    for (int i = 5; i >= 0; i--) f.push_back(h.dst_mac[8 * i +: 8]);
    for (int i = 5; i >= 0; i--) f.push_back(h.src_mac[8 * i +: 8]);
    if (h.has_vlan) begin
      put16(f, 16'h8100);
      put16(f, h.vlan_tci);
    end
    put16(f, h.is_ipv6 ? 16'h86DD : 16'h0800);
    l3 = f.size();

    // Sizes
    ext = 0;
    if (op_has_reth(h.opcode)) ext += 16;
    if (op_has_atomiceth(h.opcode)) ext += 28;
    if (op_has_aeth(h.opcode)) ext += 4;
    if (op_has_atomicacketh(h.opcode)) ext += 8;
    if (op_has_immdt(h.opcode) || op_has_ieth(h.opcode)) ext += 4;
    pad = (4 - payload.size() % 4) % 4;
    udp_len = 8 + 12 + ext + payload.size() + pad + 4;

    // IP header
    if (h.is_ipv6) begin
      f.push_back({4'd6, h.traffic_class[7:4]});
      f.push_back({h.traffic_class[3:0], h.flow_label[19:16]});
      put16(f, h.flow_label[15:0]);
      put16(f, udp_len);
      f.push_back(8'd17);
      f.push_back(h.hop_limit);
      for (int i = 15; i >= 0; i--) f.push_back(h.ip6_src[8 * i +: 8]);
      for (int i = 15; i >= 0; i--) f.push_back(h.ip6_dst[8 * i +: 8]);
    end else begin
      f.push_back(8'h45);
      f.push_back(h.tos);
      put16(f, 20 + udp_len);
      put16(f, h.ip_id);
      put16(f, {h.ip_flags, h.frag_offset});
      f.push_back(h.ttl);
      f.push_back(8'd17);
      put16(f, 16'h0);
      put32(f, h.ip4_src);
      put32(f, h.ip4_dst);
      {f[l3 + 10], f[l3 + 11]} = ipv4_checksum(f, l3);
    end

    // UDP
    put16(f, h.udp_sport);
    put16(f, h.udp_dport);
    put16(f, udp_len);
    put16(f, h.udp_checksum);

    // BTH
    f.push_back(h.opcode);
    f.push_back({h.se, h.migreq, pad[1:0], h.tver});
    put16(f, h.pkey);
    f.push_back({h.fecn, h.becn, h.resv6});
    f.push_back(h.dqpn[23:16]);
    put16(f, h.dqpn[15:0]);
    f.push_back({h.ackreq, h.resv7});
    f.push_back(h.psn[23:16]);
    put16(f, h.psn[15:0]);

    // Extension headers
    if (op_has_reth(h.opcode)) begin
      put64(f, h.va);
      put32(f, h.rkey);
      put32(f, h.dmalen);
    end
    if (op_has_atomiceth(h.opcode)) begin
      put64(f, h.va);
      put32(f, h.rkey);
      put64(f, h.swap_add);
      put64(f, h.compare);
    end
    if (op_has_aeth(h.opcode)) begin
      f.push_back(h.syndrome);
      f.push_back(h.msn[23:16]);
      put16(f, h.msn[15:0]);
    end
    if (op_has_atomicacketh(h.opcode)) put64(f, h.orig_data);
    if (op_has_immdt(h.opcode) || op_has_ieth(h.opcode)) put32(f, h.imm);

    // Payload, pad and ICRC
    foreach (payload[i]) f.push_back(payload[i]);
    repeat (pad) f.push_back(8'h00);
    repeat (4) f.push_back(8'h00);
    icrc = roce_icrc(f);
    for (int i = 0; i < 4; i++) f[f.size() - 4 + i] = icrc[8 * i +: 8];

    // IPv6 needs a real UDP checksum; it is masked in the ICRC
    if (h.is_ipv6 && h.udp_checksum == 0) {f[l3 + 46], f[l3 + 47]} = udp6_checksum(f, l3);

    // Ethernet minimum
    while (f.size() < ETH_MIN_FRAME) f.push_back(8'h00);
    return f;
  endfunction

  // Flip one bit of the ICRC; returns 0 for a frame that is not RoCEv2
  function automatic bit corrupt_icrc(ref bytes_t f, input int unsigned bit_index);
    roce_layout_t l;
    l = roce_layout(f);
    if (!l.ok) return 0;
    f[l.icrc_offset + (bit_index / 8) % 4] ^= 8'h01 << (bit_index % 8);
    return 1;
  endfunction

  // Text forms
  function automatic string bytes_to_hex(bytes_t d);
    string s = "";
    foreach (d[i]) s = {s, $sformatf("%02x", d[i])};
    return s;
  endfunction

  function automatic bit hex_to_bytes(string s, output bytes_t d);
    byte unsigned nibble[2];
    d = {};
    if (s.len() % 2 != 0) return 0;
    for (int i = 0; i < s.len(); i += 2) begin
      for (int k = 0; k < 2; k++) begin
        byte c;
        c = s.getc(i + k);
        if (c >= "0" && c <= "9") nibble[k] = c - "0";
        else if (c >= "a" && c <= "f") nibble[k] = c - "a" + 10;
        else if (c >= "A" && c <= "F") nibble[k] = c - "A" + 10;
        else return 0;
      end
      d.push_back({nibble[0][3:0], nibble[1][3:0]});
    end
    return 1;
  endfunction

  function automatic string roce_summary(bytes_t f);
    roce_hdr_t h;
    bytes_t payload;
    string error;
    if (!parse_roce(f, h, payload, error)) return $sformatf("non-RoCE (%s)", error);
    return $sformatf("op=%02x qp=%06x psn=%06x a=%0d len=%0d", h.opcode, h.dqpn, h.psn, h.ackreq,
                     payload.size());
  endfunction

  // Seeded xorshift32, the same sequence on every simulator
  function automatic int unsigned rng_next(ref int unsigned state);
    if (state == 0) state = 32'h1234_5678;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // True with a probability of ppm parts per million
  function automatic bit rng_chance(ref int unsigned state, input int unsigned ppm);
    return (rng_next(state) % 1000000) < ppm;
  endfunction

  // One Ethernet frame in flight
  class bsr_tb_frame;
    byte unsigned data[$];
    bit bad_fcs;
    longint unsigned stamp_ns;
    int unsigned index;

    function bsr_tb_frame copy();
      bsr_tb_frame f = new();
      f.data = data;
      f.bad_fcs = bad_fcs;
      f.stamp_ns = stamp_ns;
      f.index = index;
      return f;
    endfunction
  endclass

  // Frame queue between models
  class bsr_tb_chan;
    string name;
    bsr_tb_frame q[$];
    int unsigned put_count;

    function new(string name);
      this.name = name;
    endfunction

    function void put(bsr_tb_frame f);
      q.push_back(f);
      put_count++;
    endfunction

    function bsr_tb_frame try_get();
      if (q.size() == 0) return null;
      return q.pop_front();
    endfunction
  endclass

  bsr_tb_chan chans[string];

  function automatic bsr_tb_chan get_chan(string name);
    if (!chans.exists(name)) chans[name] = new(name);
    return chans[name];
  endfunction

  // libpcap writer, nanosecond timestamps, link type Ethernet
  class bsr_tb_pcap_writer;
    int fd;
    int log_fd;
    int unsigned count;

    function bit open(string file, string log_file);
      fd = $fopen(file, "wb");
      log_fd = $fopen(log_file, "w");
      if (fd == 0 || log_fd == 0) return 0;
      put32le(32'hA1B2_3C4D);
      put16le(16'd2);
      put16le(16'd4);
      put32le(32'd0);
      put32le(32'd0);
      put32le(32'd65535);
      put32le(32'd1);
      $fdisplay(log_fd, "# number time_ns direction length fate summary");
      return 1;
    endfunction

    function void put16le(bit [15:0] v);
      $fwrite(fd, "%c%c", v[7:0], v[15:8]);
    endfunction

    function void put32le(bit [31:0] v);
      put16le(v[15:0]);
      put16le(v[31:16]);
    endfunction

    function void write(bsr_tb_frame f, string direction, string fate);
      if (fd == 0) return;
      count++;
      put32le(f.stamp_ns / 64'd1_000_000_000);
      put32le(f.stamp_ns % 64'd1_000_000_000);
      put32le(f.data.size());
      put32le(f.data.size());
      foreach (f.data[i]) $fwrite(fd, "%c", f.data[i]);
      $fdisplay(log_fd, "%0d %0d %s %0d %s %s", count, f.stamp_ns, direction, f.data.size(), fate,
                roce_summary(f.data));
      $fflush(fd);
      $fflush(log_fd);
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      if (log_fd != 0) $fclose(log_fd);
      fd = 0;
      log_fd = 0;
    endfunction
  endclass

  bsr_tb_pcap_writer pcap_sink;

  function automatic void pcap_record(bsr_tb_frame f, string direction, string fate);
    if (pcap_sink != null) pcap_sink.write(f, direction, fate);
  endfunction

endpackage
