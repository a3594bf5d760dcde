// One-read one-write RAM wrapper

`include "jy_assert.svh"

module jy_ram_1r1w
  import jy_ram_pkg::*;
#(
  parameter  int unsigned Depth     = 64,
  parameter  int unsigned Width     = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    Width-1:0] wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    Width-1:0] rdata_o
);

  if (Depth * Width <= FlopMaxBits) begin : g_flops
    logic [    Width-1:0] mem_q   [Depth];
    logic [    Width-1:0] rdata_q;
    logic                 wr_q;
    logic [AddrWidth-1:0] waddr_q;
    logic [    Width-1:0] wdata_q;

    // Land each write a cycle late, so late write data loads one register, not every row.
    // A read of that address meanwhile takes the register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_q <= 1'b0;
      end else begin
        wr_q <= we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        waddr_q <= waddr_i;
        wdata_q <= wdata_i;
      end
      if (wr_q) mem_q[waddr_q] <= wdata_q;
      if (re_i) rdata_q <= (wr_q && (waddr_q == raddr_i)) ? wdata_q : mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    // Tile full columns of one kind and close with the cheapest kind that fits the rest
    localparam int unsigned MainKind = main_kind(FamilyTwoPort, Depth, Width);
    localparam int unsigned MainWidth = kind_width(FamilyTwoPort, MainKind);
    localparam int unsigned MainColumns = Width / MainWidth;
    localparam int unsigned TailBits = Width % MainWidth;
    localparam int unsigned TailKind = tail_kind(
      FamilyTwoPort, Depth, (TailBits > 0) ? TailBits : 1
    );
    localparam int unsigned Columns = MainColumns + ((TailBits > 0) ? 1 : 0);

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam int unsigned Kind = (column < MainColumns) ? MainKind : TailKind;
      localparam int unsigned Base = column * MainWidth;
      localparam int unsigned Bits = (column < MainColumns) ? MainWidth : TailBits;
      localparam int unsigned KindDepth = kind_depth(FamilyTwoPort, Kind);
      localparam int unsigned KindWidth = kind_width(FamilyTwoPort, Kind);
      localparam int unsigned KindAddrWidth = $clog2(KindDepth);
      localparam int unsigned Rows = ceil_div(Depth, KindDepth);
      localparam int unsigned RowWidth = index_bits(Rows);

      logic [ RowWidth-1:0]                write_row;
      logic [ RowWidth-1:0]                read_row;
      logic [ RowWidth-1:0]                read_row_q;
      logic [KindWidth-1:0]                macro_wdata;
      logic [     Rows-1:0][KindWidth-1:0] macro_rdata;
      logic [KindWidth-1:0]                column_rdata;

      // Split both addresses into row and macro word
      if (Rows > 1) begin : g_rows
        assign write_row = waddr_i[AddrWidth-1:KindAddrWidth];
        assign read_row  = raddr_i[AddrWidth-1:KindAddrWidth];
      end else begin : g_one_row
        assign write_row = '0;
        assign read_row  = '0;
      end
      assign macro_wdata = KindWidth'(wdata_i[Base+:Bits]);

      for (genvar index = 0; index < Rows; index++) begin : g_row
        localparam logic [RowWidth-1:0] RowIndex = RowWidth'(index);

        jy_ram_1r1w_macro #(
          .Kind(Kind)
        ) u_macro (
          .clk_i  (clk_i),
          .we_i   (we_i && (write_row == RowIndex)),
          .waddr_i(KindAddrWidth'(waddr_i)),
          .wdata_i(macro_wdata),
          .re_i   (re_i && (read_row == RowIndex)),
          .raddr_i(KindAddrWidth'(raddr_i)),
          .rdata_o(macro_rdata[index])
        );
      end

      // Remember the row read, since macro data comes a cycle later
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= read_row;
        end
      end

      // Pick the row read, zero past the last macro
      always_comb begin
        column_rdata = '0;
        for (int index = 0; index < Rows; index++) begin
          column_rdata |= {KindWidth{read_row_q == RowWidth'(index)}} & macro_rdata[index];
        end
      end

      assign rdata_o[Base+:Bits] = column_rdata[Bits-1:0];

      if (Bits < KindWidth) begin : g_unused
        logic unused_rdata;
        assign unused_rdata = ^column_rdata[KindWidth-1:Bits];
      end
    end
  end

  `JY_ASSERT(waddr_in_range_a, we_i |-> (32'(waddr_i) < Depth))
  `JY_ASSERT(raddr_in_range_a, re_i |-> (32'(raddr_i) < Depth))
  // Callers bypass a read of the address being written
  `JY_ASSERT(no_read_during_write_a, (we_i && re_i) |-> (waddr_i != raddr_i))

endmodule
