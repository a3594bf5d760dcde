// Packer unit testbench without the cache classes

module tb_pack_nocache;

  tb_pack #(.CacheEn(1'b0)) u_tb ();

endmodule
