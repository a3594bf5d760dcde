// Register block unit testbench without the cache classes

`timescale 1ns / 1ps

module tb_csr_nocache;

  tb_csr #(
    .CacheEn(1'b0)
  ) u_tb ();

endmodule
