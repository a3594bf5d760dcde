// Link layer unit test with a small replay buffer

`timescale 1ns / 1ps

module tb_llctl_small;
  tb_llctl #(.LlrbDepth(32)) u_tb ();
endmodule
