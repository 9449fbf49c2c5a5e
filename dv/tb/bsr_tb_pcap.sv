// Capture of link traffic

`timescale 1ns/1ps

module bsr_tb_pcap #(
  parameter string FILE = "link.pcap"
);
  import bsr_tb_pkg::*;

  string file;
  string log_file;

  // Open the capture; +pcap=PATH overrides the parameter
  initial begin
    if (!$value$plusargs("pcap=%s", file)) file = FILE;
    log_file = {file, ".txt"};
    pcap_sink = new();
    if (!pcap_sink.open(file, log_file)) $error("%m: cannot open %s", file);
    else $display("%m: writing %s and %s", file, log_file);
  end

  function automatic void close();
    pcap_sink.close();
  endfunction

  final pcap_sink.close();

endmodule
