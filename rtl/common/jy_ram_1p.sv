// One-port RAM wrapper

`include "jy_assert.svh"

module jy_ram_1p
  import jy_ram_pkg::*;
#(
  parameter  int unsigned Depth     = 256,
  parameter  int unsigned Width     = 528,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

  if (Depth * Width <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    // Tile full columns of one kind and close with the cheapest kind that fits the rest
    localparam int unsigned MainKind = main_kind(FamilyOnePort, Depth, Width);
    localparam int unsigned MainWidth = kind_width(FamilyOnePort, MainKind);
    localparam int unsigned MainColumns = Width / MainWidth;
    localparam int unsigned TailBits = Width % MainWidth;
    localparam int unsigned TailKind = tail_kind(
      FamilyOnePort, Depth, (TailBits > 0) ? TailBits : 1
    );
    localparam int unsigned Columns = MainColumns + ((TailBits > 0) ? 1 : 0);

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam int unsigned Kind = (column < MainColumns) ? MainKind : TailKind;
      localparam int unsigned Base = column * MainWidth;
      localparam int unsigned Bits = (column < MainColumns) ? MainWidth : TailBits;
      localparam int unsigned KindDepth = kind_depth(FamilyOnePort, Kind);
      localparam int unsigned KindWidth = kind_width(FamilyOnePort, Kind);
      localparam int unsigned KindAddrWidth = $clog2(KindDepth);
      localparam int unsigned Rows = ceil_div(Depth, KindDepth);
      localparam int unsigned RowWidth = index_bits(Rows);

      logic [     RowWidth-1:0]                row;
      logic [     RowWidth-1:0]                read_row_q;
      logic [KindAddrWidth-1:0]                macro_addr;
      logic [    KindWidth-1:0]                macro_wdata;
      logic [         Rows-1:0][KindWidth-1:0] macro_rdata;
      logic [    KindWidth-1:0]                column_rdata;

      // Split the address into row and macro word
      if (Rows > 1) begin : g_rows
        assign row = addr_i[AddrWidth-1:KindAddrWidth];
      end else begin : g_one_row
        assign row = '0;
      end
      assign macro_addr  = KindAddrWidth'(addr_i);
      assign macro_wdata = KindWidth'(wdata_i[Base+:Bits]);

      for (genvar index = 0; index < Rows; index++) begin : g_row
        localparam logic [RowWidth-1:0] RowIndex = RowWidth'(index);

        jy_ram_1p_macro #(
          .Kind(Kind)
        ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (req_i && (row == RowIndex)),
          .we_i   (we_i),
          .addr_i (macro_addr),
          .wdata_i(macro_wdata),
          .rdata_o(macro_rdata[index])
        );
      end

      // Remember the row read, since macro data comes a cycle later
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (req_i && !we_i) begin
          read_row_q <= row;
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

  `JY_ASSERT(addr_in_range_a, req_i |-> (32'(addr_i) < Depth))

endmodule
