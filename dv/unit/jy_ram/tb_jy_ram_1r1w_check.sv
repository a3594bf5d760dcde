// Two-port RAM wrapper checker

module tb_jy_ram_1r1w_check #(
  parameter  int unsigned Depth     = 64,
  parameter  int unsigned Width     = 64,
  parameter  int unsigned Cycles    = 1000,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk,
  input  logic        rst_n,
  output int unsigned errors
);

  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    Width-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    Width-1:0] rdata;
  logic        [    Width-1:0] expected            [Depth];
  logic        [    Width-1:0] read_expected;
  logic                        read_pending = 1'b0;
  int unsigned                 reads = 0;

  initial errors = 0;

  jy_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata),
    .re_i   (re),
    .raddr_i(raddr),
    .rdata_o(rdata)
  );

  // Draw a random word of the full width
  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Fill every word first, then read and write in the same cycles
  initial begin
    we    = 1'b0;
    re    = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge rst_n);
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk);
      we             = 1'b1;
      waddr          = AddrWidth'(word);
      wdata          = random_word();
      expected[word] = wdata;
    end
    for (int unsigned step = 0; step + Depth < Cycles; step++) begin
      @(negedge clk);
      we    = $urandom_range(1);
      re    = $urandom_range(1);
      waddr = AddrWidth'($urandom_range(Depth - 1));
      raddr = AddrWidth'($urandom_range(Depth - 1));
      if (raddr == waddr) re = 1'b0;
      wdata = random_word();
    end
    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    $display("%m: %0d reads checked", reads);
  end

  // Track writes and compare read data one cycle after each read
  always @(posedge clk) begin
    if (read_pending) begin
      reads++;
      if (rdata !== read_expected) begin
        errors++;
        $error("%m: read data mismatch");
      end
    end
    read_pending  <= re;
    read_expected <= expected[raddr];
    if (we) expected[waddr] <= wdata;
  end

endmodule
