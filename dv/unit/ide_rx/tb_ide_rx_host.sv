// Receive control testbench, host role

`timescale 1ns / 1ps

module tb_ide_rx_host;
  tb_ide_rx #(.Role(jy_pkg::ROLE_HOST)) u_tb ();
endmodule
