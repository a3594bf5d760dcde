// Received message field checks of the host role

`timescale 1ns / 1ps

module tb_llctl_fields_host;
  tb_llctl_fields #(.Role(jy_pkg::ROLE_HOST)) u_tb ();
endmodule
