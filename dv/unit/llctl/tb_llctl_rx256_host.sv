// Received fields of 256-byte flits at the host role

`timescale 1ns / 1ps

module tb_llctl_rx256_host;
  tb_llctl_rx256 #(.Role(jy_pkg::ROLE_HOST)) u_tb ();
endmodule
