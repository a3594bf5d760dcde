// Register file macro select

module jy_ram_1r1w_macro
  import jy_ram_pkg::*;
#(
  parameter  int unsigned Kind      = Regfile64x64,
  localparam int unsigned AddrWidth = $clog2(kind_depth(FamilyTwoPort, Kind)),
  localparam int unsigned DataWidth = kind_width(FamilyTwoPort, Kind)
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [DataWidth-1:0] wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [DataWidth-1:0] rdata_o
);

  // Write every bit, since the wrappers have no mask
  logic [DataWidth-1:0] wmask;

  assign wmask = '1;

  if (Kind == Regfile128x64) begin : g_128x64
    fakeregfile_128x64 u_macro (
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask),
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o)
    );
  end else if (Kind == Regfile64x64) begin : g_64x64
    fakeregfile_64x64 u_macro (
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask),
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask),
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o)
    );
  end

endmodule
