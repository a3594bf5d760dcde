// One-port RAM macro select

module jy_ram_1p_macro
  import jy_ram_pkg::*;
#(
  parameter  int unsigned Kind      = Ram256x256,
  localparam int unsigned AddrWidth = $clog2(kind_depth(FamilyOnePort, Kind)),
  localparam int unsigned DataWidth = kind_width(FamilyOnePort, Kind)
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [DataWidth-1:0] wdata_i,
  output logic [DataWidth-1:0] rdata_o
);

  if (Kind == Ram256x256) begin : g_256x256
    fakeram7_256x256 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (Kind == Ram64x256) begin : g_64x256
    fakeram7_64x256 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (Kind == Ram256x128) begin : g_256x128
    fakeram_256x128 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (Kind == Ram256x64) begin : g_256x64
    fakeram_256x64 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else begin : g_128x64
    fakeram7_128x64 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end

endmodule
