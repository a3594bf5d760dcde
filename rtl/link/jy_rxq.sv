// Banked receive class queue

`include "jy_assert.svh"

module jy_rxq #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned Ports = 4,
    localparam int unsigned InCountWidth = $clog2(Ports + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic [InCountWidth-1:0]            in_count_i,
    input  logic [       Ports-1:0][Width-1:0] in_data_i,
    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output logic [       Width-1:0]            out_data_o,
    output logic                               free_o,
    output logic                               overflow_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned BankDepth = Depth / Ports;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned BankWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned AddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  // Queue state
  logic [IndexWidth-1:0] ram_wr_q;
  logic [IndexWidth-1:0] ram_rd_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [CountWidth-1:0] total_q;
  logic inflight_q;
  logic [BankWidth-1:0] inflight_bank_q;
  logic [OutDepth-1:0][Width-1:0] out_q;
  logic [OutCountWidth-1:0] out_count_q;

  localparam int unsigned PortBits = $clog2(Ports);

  // Split an entry index into bank and address; the bank count is a power of two
  function automatic logic [BankWidth-1:0] bank_of(logic [IndexWidth-1:0] index);
    return (Ports > 1) ? BankWidth'(index & IndexWidth'(Ports - 1)) : '0;
  endfunction

  function automatic logic [AddrWidth-1:0] addr_of(logic [IndexWidth-1:0] index);
    return AddrWidth'(index >> PortBits);
  endfunction

  // Admit messages and choose bypass or RAM
  logic pop;
  logic accept;
  logic [InCountWidth-1:0] count_in;
  logic bypass_ok;
  logic [OutCountWidth:0] out_space;
  logic [InCountWidth-1:0] to_out;
  logic [InCountWidth-1:0] to_ram;
  logic read_issue;

  assign pop = (out_count_q != '0) && out_ready_i;
  assign accept = (32'(total_q) + 32'(in_count_i)) <= Depth;
  assign count_in = accept ? in_count_i : '0;
  assign bypass_ok = (ram_count_q == '0) && !inflight_q;
  assign out_space = (OutCountWidth + 1)'(OutDepth) - (OutCountWidth + 1)'(out_count_q) +
                     (OutCountWidth + 1)'(pop);

  always_comb begin
    to_out = '0;
    if (bypass_ok) begin
      to_out = (32'(count_in) < 32'(out_space)) ? count_in : InCountWidth'(out_space);
    end
    to_ram = count_in - to_out;
  end

  assign read_issue = (ram_count_q != '0) &&
                      ((32'(out_count_q) + 32'(inflight_q) - 32'(pop)) < OutDepth);

  // Write consecutive entries into separate banks
  logic [Ports-1:0][Width-1:0] bank_rdata;

  for (genvar b = 0; b < Ports; b++) begin : g_bank
    logic [BankWidth-1:0] offset;
    logic [IndexWidth-1:0] write_index;
    logic we;
    logic re;
    logic [Width-1:0] wdata;

    assign offset = BankWidth'(b) - bank_of(ram_wr_q);
    assign write_index = ram_wr_q + IndexWidth'(offset);
    assign we = (Ports > 1) ? (32'(offset) < 32'(to_ram)) : (to_ram != '0);
    assign wdata = ((32'(to_out) + 32'(offset)) < Ports) ? in_data_i[32'(to_out)+32'(offset)] : '0;
    assign re = read_issue && (bank_of(ram_rd_q) == BankWidth'(b));

    jy_ram_1r1w #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(addr_of(write_index)),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(addr_of(ram_rd_q)),
        .rdata_o(bank_rdata[b])
    );
  end

  // Advance pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_q <= '0;
      ram_rd_q <= '0;
      ram_count_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      inflight_bank_q <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      ram_wr_q <= '0;
      ram_rd_q <= '0;
      ram_count_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      inflight_bank_q <= '0;
      out_count_q <= '0;
    end else begin
      ram_wr_q <= ram_wr_q + IndexWidth'(to_ram);
      ram_rd_q <= ram_rd_q + IndexWidth'(read_issue);
      ram_count_q <= ram_count_q + CountWidth'(to_ram) - CountWidth'(read_issue);
      total_q <= total_q + CountWidth'(count_in) - CountWidth'(pop);
      inflight_q <= read_issue;
      if (read_issue) inflight_bank_q <= bank_of(ram_rd_q);
      out_count_q <= out_count_q - OutCountWidth'(pop) + OutCountWidth'(inflight_q) +
                     OutCountWidth'(to_out);
    end
  end

  // Fill the output buffer, oldest first
  logic [OutDepth-1:0][Width-1:0] out_next;

  always_comb begin
    int unsigned fill;
    out_next = out_q;
    fill = 32'(out_count_q);
    if (pop) begin
      for (int i = 0; i < OutDepth - 1; i++) out_next[i] = out_q[i+1];
      fill = fill - 1;
    end
    if (inflight_q && fill < OutDepth) begin
      out_next[fill] = bank_rdata[inflight_bank_q];
      fill = fill + 1;
    end
    for (int i = 0; i < Ports; i++) begin
      if (i < 32'(to_out) && fill < OutDepth) begin
        out_next[fill] = in_data_i[i];
        fill = fill + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_next;
  end

  assign out_valid_o = (out_count_q != '0);
  assign out_data_o = out_q[0];
  assign free_o = pop;
  assign overflow_o = (in_count_i != '0) && !accept;

  `JY_ASSERT(in_count_bound_a, 32'(in_count_i) <= Ports)
  `JY_ASSERT(out_bound_a, 32'(out_count_q) <= OutDepth)
  `JY_ASSERT(total_bound_a, 32'(total_q) <= Depth)
  `JY_ASSERT(total_match_a, 32'(total_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(out_count_q))
  `JY_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !clear_i |=> out_valid_o)
  `JY_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !clear_i |=> $stable(out_data_o))
  `JY_ASSERT_KNOWN(out_valid_known_a, out_valid_o)

  // Banks must be a power of two and divide the depth
  if ((Ports & (Ports - 1)) != 0 || (Depth % Ports) != 0) begin : g_bad_ports
    $error("jy_rxq: Ports must be a power of two that divides Depth");
  end

endmodule
