// Link layer unit test with 256-byte flits, far end built without the cache classes

`timescale 1ns / 1ps

module tb_llctl256_nocache;
  tb_llctl256 #(.CacheEnB(1'b0)) u_tb ();
endmodule
