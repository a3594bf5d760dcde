// Training testbench with a far end that cannot use 256-byte flits

`timescale 1ns / 1ps

module tb_train_incapable;

  tb_train #(
      .CapableB(1'b0)
  ) u_tb ();

endmodule
