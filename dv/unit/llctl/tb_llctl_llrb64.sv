// Link layer unit test at the layout's replay buffer size

`timescale 1ns / 1ps

module tb_llctl_llrb64;
  tb_llctl #(.LlrbDepth(64)) u_tb ();
endmodule
