// Received message field checks without the cache classes

`timescale 1ns / 1ps

module tb_llctl_fields_nocache;
  tb_llctl_fields #(.CacheEn(1'b0)) u_tb ();
endmodule
