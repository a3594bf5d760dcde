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

  // Entry i of the RAM part is in bank i % Ports at address i / Ports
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

  // Step a bank number on by n
  function automatic logic [BankWidth-1:0] bank_add(logic [BankWidth-1:0] bank,
                                                    logic [InCountWidth-1:0] n);
    return (Ports > 1) ? BankWidth'(32'(bank) + 32'(n)) : '0;
  endfunction

  // Test a bank against the next bank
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

  // Next state by count and pop
  localparam int unsigned SourceHold = 0;
  localparam int unsigned SourceShift = 1;
  localparam int unsigned SourceRam = 2;
  localparam int unsigned SourceIn = 3;
  localparam int unsigned Sources = SourceIn + Ports;
  localparam int unsigned Counts = 2 ** InCountWidth;

  typedef struct packed {
    logic [BankWidth-1:0]            wr_bank;
    logic [BankWidth-1:0]            rd_bank;
    logic [Ports-1:0][AddrWidth-1:0] wr_addr;
    logic [Ports-1:0][AddrWidth-1:0] rd_addr;
    logic [CountWidth-1:0]           ram_count;
    logic [CountWidth-1:0]           total;
    logic                            inflight;
    logic [OutCountWidth-1:0]        out_count;
  } step_t;

  step_t [1:0][Counts-1:0] step;
  step_t                   step_next;

  // Data selects by pop
  typedef struct packed {
    logic [Ports-1:0][Ports-1:0]      write_source;
    logic [OutDepth-1:0][Sources-1:0] out_source;
  } route_t;

  route_t [      1:0]            route;
  route_t                        route_next;

  // Spread consecutive entries over the banks
  logic   [Ports-1:0][Width-1:0] bank_rdata;
  logic   [Ports-1:0]            bank_we;
  logic   [Ports-1:0]            bank_take;
  logic   [Ports-1:0]            bank_re;
  logic   [Ports-1:0]            ram_we;
  logic   [Ports-1:0][Width-1:0] bank_wdata;

  for (genvar b = 0; b < Ports; b++) begin : g_bank
    logic [BankWidth-1:0] offset;
    logic head;
    logic [Width-1:0] wdata;

    assign offset = (Ports > 1) ? BankWidth'(BankWidth'(b) - wr_bank_q) : '0;
    assign head = (Ports == 1) || (rd_bank_q == BankWidth'(b));
    assign bank_we[b] = (Ports > 1) ? (32'(offset) < 32'(to_ram)) : (to_ram != '0);
    assign bank_take[b] = read_issue && head;
    assign bank_wdata[b] = wdata;

    // Pick this bank's message
    always_comb begin
      wdata = '0;
      for (int k = 0; k < Ports; k++) begin
        wdata = wdata | ({Width{route_next.write_source[b][k]}} & in_data_i[k]);
      end
    end

    // Write the next free slot in every cycle that may bring messages, and read the head
    // whenever this bank holds it. This keeps the late count and ready off the RAM pins. An
    // unused write is overwritten before it is read, and an unused read changes nothing.
    assign ram_we[b]  = in_hint_i && ((32'(ram_count_q) + 32'(offset)) < Depth);
    assign bank_re[b] = (ram_count_q != '0) && head;

    jy_ram_1r1w #(
      .Depth(BankDepth),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we[b]),
      .waddr_i(wr_addr_q[b]),
      .wdata_i(wdata),
      .re_i   (bank_re[b]),
      .raddr_i(rd_addr_q[b]),
      .rdata_o(bank_rdata[b])
    );
  end

  // Fill the output stage from the picked sources
  logic [OutDepth-1:0][Width-1:0] out_next;

  always_comb begin
    for (int j = 0; j < OutDepth; j++) begin
      logic [Sources-1:0][Width-1:0] source;
      source[SourceHold]  = out_q[j];
      source[SourceShift] = out_q[(j+1<OutDepth)?j+1 : j];
      source[SourceRam]   = bank_rdata[inflight_bank_q];
      for (int k = 0; k < Ports; k++) source[SourceIn+k] = in_data_i[k];
      out_next[j] = '0;
      for (int s = 0; s < Sources; s++) begin
        out_next[j] = out_next[j] | ({Width{route_next.out_source[j][s]}} & source[s]);
      end
    end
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

  // Form every next state
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < Counts; n++) begin
        logic popv;
        logic [InCountWidth-1:0] count_n;
        logic [OutCountWidth:0] space;
        logic [InCountWidth-1:0] out_n;
        logic [InCountWidth-1:0] ram_n;
        logic rd;
        popv = (out_count_q != '0) && (p == 1);
        count_n = ((32'(total_q) + 32'(n)) <= Depth) ? InCountWidth'(n) : '0;
        space = (OutCountWidth + 1)'(OutDepth) - (OutCountWidth + 1)'(out_count_q) +
                (OutCountWidth + 1)'(popv);
        out_n = '0;
        if (bypass_ok) out_n = (32'(count_n) < 32'(space)) ? count_n : InCountWidth'(space);
        ram_n = count_n - out_n;
        rd = (ram_count_q != '0) && ((32'(out_count_q) + 32'(inflight_q) - 32'(popv)) < OutDepth);
        step[p][n].wr_bank = bank_add(wr_bank_q, ram_n);
        step[p][n].rd_bank = bank_add(rd_bank_q, InCountWidth'(rd));
        for (int b = 0; b < Ports; b++) begin
          logic [BankWidth-1:0] off;
          logic wr_b;
          off = (Ports > 1) ? BankWidth'(BankWidth'(b) - wr_bank_q) : '0;
          wr_b = (Ports > 1) ? (32'(off) < 32'(ram_n)) : (ram_n != '0);
          step[p][n].wr_addr[b] = wr_addr_q[b] + AddrWidth'(wr_b);
          step[p][n].rd_addr[b] = rd_addr_q[b] +
                                  AddrWidth'(rd && ((Ports == 1) || (rd_bank_q == BankWidth'(b))));
        end
        step[p][n].ram_count = ram_count_q + CountWidth'(ram_n) - CountWidth'(rd);
        step[p][n].total = total_q + CountWidth'(count_n) - CountWidth'(popv);
        step[p][n].inflight = rd;
        step[p][n].out_count = out_count_q - OutCountWidth'(popv) + OutCountWidth'(inflight_q) +
                               OutCountWidth'(out_n);
      end
    end
  end

  // Pick the step by count, then by ready.
  // Select with explicit AND-OR terms so synthesis can't share the adders of the steps and put
  // them behind the late count and ready.
  localparam int unsigned StepWidth = $bits(step_t);

  logic  [Counts-1:0] count_hot;
  step_t [       1:0] step_by_count;

  always_comb begin
    for (int n = 0; n < Counts; n++) count_hot[n] = (in_count_i == InCountWidth'(n));
    for (int p = 0; p < 2; p++) begin
      step_by_count[p] = '0;
      for (int n = 0; n < Counts; n++) begin
        step_by_count[p] = step_t'(step_by_count[p] | ({StepWidth{count_hot[n]}} & step[p][n]));
      end
    end
    step_next = step_t'(({StepWidth{!out_ready_i}} & step_by_count[0]) |
                        ({StepWidth{out_ready_i}} & step_by_count[1]));
  end

  // Form the data selects without the message count.
  // The RAM part only takes what the output stage has no room for, so the room alone sets each
  // bank's message. Inputs past the count land in entries that stay invalid.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic popv;
      logic [OutCountWidth:0] space;
      int unsigned first;
      int unsigned fill;
      popv = (out_count_q != '0) && (p == 1);
      space = (OutCountWidth + 1)'(OutDepth) - (OutCountWidth + 1)'(out_count_q) +
              (OutCountWidth + 1)'(popv);
      first = bypass_ok ? 32'(space) : 0;
      for (int b = 0; b < Ports; b++) begin
        int unsigned index;
        index = first + ((Ports > 1) ? 32'(BankWidth'(BankWidth'(b) - wr_bank_q)) : 0);
        route[p].write_source[b] = '0;
        if (index < Ports) route[p].write_source[b][index] = 1'b1;
      end

      // Fill the output stage, oldest first
      fill = 32'(out_count_q);
      for (int j = 0; j < OutDepth; j++) begin
        route[p].out_source[j] = '0;
        route[p].out_source[j][SourceHold] = 1'b1;
      end
      if (popv) begin
        for (int j = 0; j < OutDepth - 1; j++) begin
          route[p].out_source[j] = '0;
          route[p].out_source[j][SourceShift] = 1'b1;
        end
        fill = fill - 1;
      end
      if (inflight_q && fill < OutDepth) begin
        route[p].out_source[fill] = '0;
        route[p].out_source[fill][SourceRam] = 1'b1;
        fill = fill + 1;
      end
      for (int i = 0; i < Ports; i++) begin
        if (bypass_ok && fill < OutDepth) begin
          route[p].out_source[fill] = '0;
          route[p].out_source[fill][SourceIn+i] = 1'b1;
          fill = fill + 1;
        end
      end
    end
    route_next = route[out_ready_i];
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_next;
  end

  // Reference data for the checks
  logic [OutDepth-1:0][Width-1:0] out_reference;
  logic [Ports-1:0][Width-1:0] wdata_reference;

  always_comb begin
    int unsigned fill;
    out_reference = out_q;
    fill = 32'(out_count_q);
    if (pop) begin
      for (int i = 0; i < OutDepth - 1; i++) out_reference[i] = out_q[i+1];
      fill = fill - 1;
    end
    if (inflight_q && fill < OutDepth) begin
      out_reference[fill] = bank_rdata[inflight_bank_q];
      fill = fill + 1;
    end
    for (int i = 0; i < Ports; i++) begin
      if (i < 32'(to_out) && fill < OutDepth) begin
        out_reference[fill] = in_data_i[i];
        fill = fill + 1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Ports; b++) begin
      int unsigned index;
      index = 32'(to_out) + ((Ports > 1) ? 32'(BankWidth'(BankWidth'(b) - wr_bank_q)) : 0);
      wdata_reference[b] = (index < Ports) ? in_data_i[index] : '0;
    end
  end

  assign out_valid_o = (out_count_q != '0);
  assign out_data_o = out_q[0];
  assign free_o = pop;
  assign overflow_o = (in_count_i != '0) && !accept;

  `JY_ASSERT(in_count_bound_a, 32'(in_count_i) <= Ports)
  `JY_ASSERT(step_pick_a, step_next == step[out_ready_i][in_count_i])
  // Check the picked step
  `JY_ASSERT(
    step_match_a,
    (step_next.ram_count == ram_count_q + CountWidth'(to_ram) - CountWidth'(read_issue)) && (step_next.total == total_q + CountWidth'(count_in) - CountWidth'(pop)) && (step_next.inflight == read_issue) && (step_next.wr_bank == bank_add(
    wr_bank_q, to_ram)))
  for (genvar b = 0; b < Ports; b++) begin : g_step_checks
    `JY_ASSERT(step_addr_a,
               (step_next.wr_addr[b] == wr_addr_q[b] + AddrWidth'(bank_we[b])) &&
                            (step_next.rd_addr[b] == rd_addr_q[b] + AddrWidth'(bank_take[b])))
    // Check the data selects and read enable
    `JY_ASSERT(wdata_pick_a, bank_we[b] |-> (bank_wdata[b] === wdata_reference[b]))
    `JY_ASSERT(read_cover_a, bank_take[b] |-> bank_re[b])
  end
  `JY_ASSERT(
    step_out_a,
    (step_next.out_count == out_count_q - OutCountWidth'(pop) + OutCountWidth'(inflight_q) + OutCountWidth'(to_out)) && (step_next.rd_bank == bank_add(
    rd_bank_q, InCountWidth'(read_issue))))
  for (genvar j = 0; j < OutDepth; j++) begin : g_out_checks
    `JY_ASSERT(out_pick_a,
               (32'(j) < 32'(step_next.out_count)) |-> (out_next[j] === out_reference[j]))
  end
  `JY_ASSERT(in_hint_a, (in_count_i != '0) |-> in_hint_i)
  `JY_ASSERT(ram_we_cover_a, (bank_we & ~ram_we) == '0)
  `JY_ASSERT(out_bound_a, 32'(out_count_q) <= OutDepth)
  `JY_ASSERT(total_bound_a, 32'(total_q) <= Depth)
  `JY_ASSERT(total_match_a, 32'(total_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(out_count_q))
  `JY_ASSERT(out_hold_a, out_valid_o && !out_ready_i && !clear_i |=> out_valid_o)
  `JY_ASSERT(out_stable_a, out_valid_o && !out_ready_i && !clear_i |=> $stable(out_data_o))
  `JY_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  // Keep lower banks one row ahead
  for (genvar b = 0; b < Ports; b++) begin : g_addr_checks
    `JY_ASSERT(wr_addr_step_a, wr_addr_q[b] == wr_addr_q[Ports-1] + AddrWidth'(bank_below(
               b, wr_bank_q)))
    `JY_ASSERT(rd_addr_step_a, rd_addr_q[b] == rd_addr_q[Ports-1] + AddrWidth'(bank_below(
               b, rd_bank_q)))
  end

  // Check the bank count
  if ((Ports & (Ports - 1)) != 0 || (Depth % Ports) != 0) begin : g_bad_ports
    $error("jy_rxq: Ports must be a power of two that divides Depth");
  end

endmodule
