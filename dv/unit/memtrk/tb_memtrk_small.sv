// Memory tracker unit testbench at the layout size

`timescale 1ns / 1ps

module tb_memtrk_small;

  tb_memtrk #(
    .Trackers(32)
  ) u_tb ();

endmodule
