// RAM wrapper testbench

module tb_jy_ram;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 100;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned errors       [8];
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  // Stop a run that never finishes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // One-port builds: replay buffer, layout replay buffer, flops, odd depth
  tb_jy_ram_1p_check #(
    .Depth (256),
    .Width (528),
    .Cycles(Cycles)
  ) u_1p_256x528 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[0])
  );
  tb_jy_ram_1p_check #(
    .Depth (64),
    .Width (528),
    .Cycles(Cycles)
  ) u_1p_64x528 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[1])
  );
  tb_jy_ram_1p_check #(
    .Depth (16),
    .Width (64),
    .Cycles(Cycles)
  ) u_1p_16x64 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[2])
  );
  tb_jy_ram_1p_check #(
    .Depth (300),
    .Width (100),
    .Cycles(Cycles)
  ) u_1p_300x100 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[3])
  );

  // Two-port builds: data queue bank, header queue, odd depth
  tb_jy_ram_1r1w_check #(
    .Depth (32),
    .Width (640),
    .Cycles(Cycles)
  ) u_1r1w_32x640 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[4])
  );
  tb_jy_ram_1r1w_check #(
    .Depth (128),
    .Width (64),
    .Cycles(Cycles)
  ) u_1r1w_128x64 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[5])
  );
  tb_jy_ram_1r1w_check #(
    .Depth (16),
    .Width (32),
    .Cycles(Cycles)
  ) u_1r1w_16x32 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[6])
  );
  tb_jy_ram_1r1w_check #(
    .Depth (200),
    .Width (100),
    .Cycles(Cycles)
  ) u_1r1w_200x100 (
    .clk   (clk),
    .rst_n (rst_n),
    .errors(errors[7])
  );

  initial begin
    $display("tb_jy_ram: %0d random cycles per RAM", Cycles);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles + 10) @(posedge clk);
    if (errors.sum() == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors.sum());
    end
    $finish;
  end

endmodule
