// Received fields of 256-byte flits without the cache classes

`timescale 1ns / 1ps

module tb_llctl_rx256_nocache;
  tb_llctl_rx256 #(.CacheEn(1'b0)) u_tb ();
endmodule
