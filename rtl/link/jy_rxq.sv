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
    input  logic                               in_hint_i,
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
  localparam int unsigned BankWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned AddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  // Queue state. Entry i of the RAM part lies in bank i % Ports at address i / Ports. Each bank
  // keeps its own write and read address in a register that drives the macro pins directly,
  // so no sum lies between a pointer and the many macro pins that it drives.
  logic [BankWidth-1:0] wr_bank_q;
  logic [BankWidth-1:0] rd_bank_q;
  logic [Ports-1:0][AddrWidth-1:0] wr_addr_q;
  logic [Ports-1:0][AddrWidth-1:0] rd_addr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [CountWidth-1:0] total_q;
  logic inflight_q;
  logic [BankWidth-1:0] inflight_bank_q;
  logic [OutDepth-1:0][Width-1:0] out_q;
  logic [OutCountWidth-1:0] out_count_q;

  // Step a bank number on by n, modulo the bank count, which is a power of two
  function automatic logic [BankWidth-1:0] bank_add(logic [BankWidth-1:0] bank,
                                                    logic [InCountWidth-1:0] n);
    return (Ports > 1) ? BankWidth'(32'(bank) + 32'(n)) : '0;
  endfunction

  // Whether a bank lies below the next bank, for the checks
  function automatic logic bank_below(int unsigned b, logic [BankWidth-1:0] bank);
    return (Ports > 1) && (32'(bank) > b);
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

  logic [Ports-1:0] bank_we;
  logic [Ports-1:0] bank_re;
  logic [Ports-1:0] ram_we;

  for (genvar b = 0; b < Ports; b++) begin : g_bank
    logic [BankWidth-1:0] offset;
    logic we;
    logic re;
    logic [Width-1:0] wdata;

    assign offset = (Ports > 1) ? BankWidth'(BankWidth'(b) - wr_bank_q) : '0;
    assign we = (Ports > 1) ? (32'(offset) < 32'(to_ram)) : (to_ram != '0);
    assign wdata = ((32'(to_out) + 32'(offset)) < Ports) ? in_data_i[32'(to_out)+32'(offset)] : '0;
    assign re = read_issue && ((Ports == 1) || (rd_bank_q == BankWidth'(b)));
    assign bank_we[b] = we;
    assign bank_re[b] = re;

    // The RAM takes a write into this bank's next slot in every cycle that may bring messages
    // while that slot is free, so the late message count never drives the write enables of
    // the macros. A slot that no message took is written again before it is read.
    assign ram_we[b] = in_hint_i && ((32'(ram_count_q) + 32'(offset)) < Depth);

    jy_ram_1r1w #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we[b]),
        .waddr_i(wr_addr_q[b]),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(rd_addr_q[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Next pointers and counts with a pop and without one. The consumer's ready comes late, so
  // it only picks between the two.
  typedef struct packed {
    logic [BankWidth-1:0]             wr_bank;
    logic [BankWidth-1:0]             rd_bank;
    logic [Ports-1:0][AddrWidth-1:0]  wr_addr;
    logic [Ports-1:0][AddrWidth-1:0]  rd_addr;
    logic [CountWidth-1:0]            ram_count;
    logic [CountWidth-1:0]            total;
    logic                             inflight;
    logic [OutCountWidth-1:0]         out_count;
  } step_t;

  step_t [1:0] step;
  step_t       step_next;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic popv;
      logic [OutCountWidth:0] space;
      logic [InCountWidth-1:0] out_n;
      logic [InCountWidth-1:0] ram_n;
      logic rd;
      popv  = (out_count_q != '0) && (p == 1);
      space = (OutCountWidth + 1)'(OutDepth) - (OutCountWidth + 1)'(out_count_q) +
              (OutCountWidth + 1)'(popv);
      out_n = '0;
      if (bypass_ok) out_n = (32'(count_in) < 32'(space)) ? count_in : InCountWidth'(space);
      ram_n = count_in - out_n;
      rd = (ram_count_q != '0) && ((32'(out_count_q) + 32'(inflight_q) - 32'(popv)) < OutDepth);
      step[p].wr_bank = bank_add(wr_bank_q, ram_n);
      step[p].rd_bank = bank_add(rd_bank_q, InCountWidth'(rd));
      for (int b = 0; b < Ports; b++) begin
        logic [BankWidth-1:0] off;
        logic wr_b;
        off = (Ports > 1) ? BankWidth'(BankWidth'(b) - wr_bank_q) : '0;
        wr_b = (Ports > 1) ? (32'(off) < 32'(ram_n)) : (ram_n != '0);
        step[p].wr_addr[b] = wr_addr_q[b] + AddrWidth'(wr_b);
        step[p].rd_addr[b] = rd_addr_q[b] +
                             AddrWidth'(rd && ((Ports == 1) || (rd_bank_q == BankWidth'(b))));
      end
      step[p].ram_count = ram_count_q + CountWidth'(ram_n) - CountWidth'(rd);
      step[p].total = total_q + CountWidth'(count_in) - CountWidth'(popv);
      step[p].inflight = rd;
      step[p].out_count = out_count_q - OutCountWidth'(popv) + OutCountWidth'(inflight_q) +
                          OutCountWidth'(out_n);
    end
    step_next = step[out_ready_i];
  end

  // Advance pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bank_q <= '0;
      rd_bank_q <= '0;
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      ram_count_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      inflight_bank_q <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      wr_bank_q <= '0;
      rd_bank_q <= '0;
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      ram_count_q <= '0;
      total_q <= '0;
      inflight_q <= 1'b0;
      inflight_bank_q <= '0;
      out_count_q <= '0;
    end else begin
      wr_bank_q <= step_next.wr_bank;
      rd_bank_q <= step_next.rd_bank;
      wr_addr_q <= step_next.wr_addr;
      rd_addr_q <= step_next.rd_addr;
      ram_count_q <= step_next.ram_count;
      total_q <= step_next.total;
      inflight_q <= step_next.inflight;
      if (read_issue) inflight_bank_q <= rd_bank_q;
      out_count_q <= step_next.out_count;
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
  // The picked step is the step of this cycle's pop
  `JY_ASSERT(step_match_a, (step_next.ram_count ==
                           ram_count_q + CountWidth'(to_ram) - CountWidth'(read_issue)) &&
                           (step_next.total == total_q + CountWidth'(count_in) - CountWidth'(pop)) &&
                           (step_next.inflight == read_issue) &&
                           (step_next.wr_bank == bank_add(wr_bank_q, to_ram)))
  for (genvar b = 0; b < Ports; b++) begin : g_step_checks
    `JY_ASSERT(step_addr_a, (step_next.wr_addr[b] == wr_addr_q[b] + AddrWidth'(bank_we[b])) &&
                            (step_next.rd_addr[b] == rd_addr_q[b] + AddrWidth'(bank_re[b])))
  end
  `JY_ASSERT(in_hint_a, (in_count_i != '0) |-> in_hint_i)
  `JY_ASSERT(ram_we_cover_a, (bank_we & ~ram_we) == '0)
  `JY_ASSERT(out_bound_a, 32'(out_count_q) <= OutDepth)
  `JY_ASSERT(total_bound_a, 32'(total_q) <= Depth)
  `JY_ASSERT(total_match_a, 32'(total_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(out_count_q))
  `JY_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !clear_i |=> out_valid_o)
  `JY_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !clear_i |=> $stable(out_data_o))
  `JY_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  // The banks below the next bank are one row ahead of the others, for writes and for reads
  for (genvar b = 0; b < Ports; b++) begin : g_addr_checks
    `JY_ASSERT(wr_addr_step_a, wr_addr_q[b] ==
               wr_addr_q[Ports-1] + AddrWidth'(bank_below(b, wr_bank_q)))
    `JY_ASSERT(rd_addr_step_a, rd_addr_q[b] ==
               rd_addr_q[Ports-1] + AddrWidth'(bank_below(b, rd_bank_q)))
  end

  // Banks must be a power of two and divide the depth
  if ((Ports & (Ports - 1)) != 0 || (Depth % Ports) != 0) begin : g_bad_ports
    $error("jy_rxq: Ports must be a power of two that divides Depth");
  end

endmodule
