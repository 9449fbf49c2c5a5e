// ICRC and frame codec cross-check

`timescale 1ns/1ps

module tb_crc_selftest;
  import bsr_tb_pkg::*;

  initial begin
    string file;
    string line;
    string name;
    string hex;
    string failure;
    int fd;
    int frames;
    int opcodes_seen[int];
    bytes_t f;
    bytes_t rebuilt;
    bytes_t payload;
    roce_hdr_t h;
    string error;

    failure = "";
    if (!$value$plusargs("frames=%s", file)) file = "dv/tests/cases/roce_frames.hex";
    $display("tb_crc_selftest: reading %s", file);
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", file);
      $finish;
    end

    // Check every frame
    frames = 0;
    while (!$feof(fd) && failure == "") begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") continue;
      if ($sscanf(line, "%s %s", name, hex) != 2) begin
        failure = $sformatf("unparsed line '%s'", line);
        break;
      end
      if (!hex_to_bytes(hex, f)) begin
        failure = $sformatf("%s: bad hex", name);
        break;
      end
      frames++;

      // Parse and recompute the ICRC
      if (!parse_roce(f, h, payload, error)) begin
        failure = $sformatf("%s: parse failed: %s", name, error);
        break;
      end
      opcodes_seen[h.opcode] = 1;
      if (roce_icrc(f) !== h.icrc) begin
        failure = $sformatf("%s: ICRC %08x, scapy %08x", name, roce_icrc(f), h.icrc);
        break;
      end
      if (!h.is_ipv6 && ipv4_checksum(f, h.has_vlan ? 18 : 14) !== h.ip_checksum) begin
        failure = $sformatf("%s: IPv4 checksum", name);
        break;
      end

      // Rebuild from the parsed fields
      rebuilt = build_roce(h, payload);
      if (rebuilt != f) begin
        failure = $sformatf("%s: rebuilt frame differs\n  scapy %s\n  built %s", name,
                            bytes_to_hex(f), bytes_to_hex(rebuilt));
        break;
      end

      // The IPv6 UDP checksum from scapy must come out of the builder too
      if (h.is_ipv6) begin
        h.udp_checksum = 0;
        rebuilt = build_roce(h, payload);
        if (rebuilt != f) begin
          failure = $sformatf("%s: IPv6 UDP checksum differs", name);
          break;
        end
      end

      // A flipped ICRC bit must be seen
      void'(corrupt_icrc(f, frames));
      if (roce_icrc(f) === roce_icrc_field(f)) begin
        failure = $sformatf("%s: corrupted ICRC not detected", name);
        break;
      end
      if (frames % 50 == 0) $display("tb_crc_selftest: %0d frames checked", frames);
    end
    $fclose(fd);

    if (failure == "" && frames < 300) failure = $sformatf("only %0d frames in %s", frames, file);
    if (failure == "" && opcodes_seen.num() != 23)
      failure = $sformatf("%0d opcodes seen, 23 expected", opcodes_seen.num());
    $display("tb_crc_selftest: %0d frames, %0d opcodes", frames, opcodes_seen.num());
    if (failure == "") $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end
endmodule
