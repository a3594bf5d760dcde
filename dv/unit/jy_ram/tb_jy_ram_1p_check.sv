// One-port RAM wrapper checker

module tb_jy_ram_1p_check #(
  parameter  int unsigned Depth     = 256,
  parameter  int unsigned Width     = 528,
  parameter  int unsigned Cycles    = 1000,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk,
  input  logic        rst_n,
  output int unsigned errors
);

  logic                        req;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    Width-1:0] wdata;
  logic        [    Width-1:0] rdata;
  logic        [    Width-1:0] expected            [Depth];
  logic        [    Width-1:0] read_expected;
  logic                        read_pending = 1'b0;
  int unsigned                 reads = 0;

  initial errors = 0;

  jy_ram_1p #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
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

  // Fill every word first, then mix reads and writes
  initial begin
    req   = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    @(posedge rst_n);
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk);
      req            = 1'b1;
      we             = 1'b1;
      addr           = AddrWidth'(word);
      wdata          = random_word();
      expected[word] = wdata;
    end
    for (int unsigned step = 0; step + Depth < Cycles; step++) begin
      @(negedge clk);
      req   = ($urandom_range(3) != 0);
      we    = $urandom_range(1);
      addr  = AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      if (req && we) expected[addr] = wdata;
    end
    @(negedge clk);
    req = 1'b0;
    $display("%m: %0d reads checked", reads);
  end

  // Compare read data one cycle after each read
  always @(posedge clk) begin
    if (read_pending) begin
      reads++;
      if (rdata !== read_expected) begin
        errors++;
        $error("%m: read data mismatch");
      end
    end
    read_pending  <= req && !we;
    read_expected <= expected[addr];
  end

endmodule
