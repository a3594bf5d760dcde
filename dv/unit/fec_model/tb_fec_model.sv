// C model of 256-byte flits against the package reference

module tb_fec_model;
  import jy_pkg::*;
  import jy_fec_pkg::*;

  import "DPI-C" function int jy_fec_selftest();
  import "DPI-C" function void jy_fec_seal(
    input  bit [Flit256Width-1:0] flit,
    input  int                    retry,
    output bit [Flit256Width-1:0] sealed
  );
  import "DPI-C" function int jy_fec_decode(
    input  bit [Flit256Width-1:0] flit,
    output bit [Flit256Width-1:0] corrected,
    output int                    codeword_errors,
    output int                    log_byte
  );
  import "DPI-C" function int jy_hlink_loopback(input int seed);
  import "DPI-C" function int jy_hend_pair(input int seed, input int scenario);

  localparam int unsigned Flits = 300;

  int errors;

  // Draw a flit whose every bit is random
  function automatic logic [Flit256Width-1:0] random_flit();
    logic [Flit256Width-1:0] flit;
    for (int k = 0; k < Flit256Width / 32; k++) flit[32*k+:32] = $urandom();
    return flit;
  endfunction

  initial begin
    logic [Flit256Width-1:0] flit;
    logic [Flit256Width-1:0] reference;
    bit   [Flit256Width-1:0] model;
    bit   [Flit256Width-1:0] corrected;
    int                      outcome;
    int                      codeword_errors;
    int                      log_byte;
    int                      seed;
    int unsigned             index;
    int unsigned             crc_mismatches;
    int unsigned             check_mismatches;

    errors = 0;
    crc_mismatches = 0;
    check_mismatches = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Compare sealed flits, plain and marked
    $display("tb_fec_model: sealing %0d random flits in the package and in the model", Flits);
    for (int n = 0; n < Flits; n++) begin
      logic retry;
      retry = n[0];
      flit = random_flit();
      reference = flit_seal(flit, retry);
      jy_fec_seal(flit, int'(retry), model);
      if (model[Crc64Bytes*8+:Crc64Width] != reference[Crc64Bytes*8+:Crc64Width]) begin
        crc_mismatches++;
        if (crc_mismatches <= 3) begin
          $display("ERROR: flit %0d CRC-64 model %h package %h", n, model[Crc64Bytes*8+:Crc64Width],
                   reference[Crc64Bytes*8+:Crc64Width]);
        end
      end
      if (model[(Crc64Bytes+8)*8+:FecCheckBytes*8] != reference[(Crc64Bytes+8)*8+:FecCheckBytes*8]) begin
        check_mismatches++;
        if (check_mismatches <= 3) begin
          $display("ERROR: flit %0d check bytes model %h package %h", n, model[(Crc64Bytes+8)*8+:FecCheckBytes*8],
                   reference[(Crc64Bytes+8)*8+:FecCheckBytes*8]);
        end
      end
      if (model[Crc64Bytes*8-1:0] != reference[Crc64Bytes*8-1:0]) begin
        errors++;
        $display("ERROR: flit %0d bytes 0 to 239 changed by sealing", n);
      end

      // Correct one byte of the package's flit in the model
      index = $urandom_range(Flit256Bytes - 1);
      flit = reference;
      flit[8*index+:8] = flit[8*index+:8] ^ 8'($urandom_range(255, 1));
      outcome = jy_fec_decode(flit, corrected, codeword_errors, log_byte);
      if (outcome != 1 || corrected != reference || log_byte != int'(index)
          || codeword_errors != (1 << (index % FecCodewords))) begin
        errors++;
        $display("ERROR: flit %0d byte %0d: outcome %0d, log byte %0d, codewords %b, contents %s", n, index,
                 outcome, log_byte, codeword_errors[3:0], corrected == reference ? "right" : "wrong");
      end
    end
    errors += crc_mismatches + check_mismatches;
    $display("tb_fec_model: %0d CRC-64 and %0d check byte mismatches", crc_mismatches, check_mismatches);

    // Compare the Retry.Idle filler
    flit = '0;
    flit[TrailerUnit*SlotWidth+:SlotWidth] = retry_idle_flit256()[TrailerUnit*SlotWidth+:SlotWidth];
    jy_fec_seal(flit, 1, model);
    if (model != retry_idle_flit256()) begin
      errors++;
      $display("ERROR: Retry.Idle differs, model %h package %h", model[Flit256Width-1-:128],
               retry_idle_flit256()[Flit256Width-1-:128]);
    end
    outcome = jy_fec_decode(retry_idle_flit256(), corrected, codeword_errors, log_byte);
    if (outcome != 0 || codeword_errors != 0) begin
      errors++;
      $display("ERROR: the package's Retry.Idle decodes with outcome %0d", outcome);
    end

    // Run the model's own checks
    $display("tb_fec_model: codec self-check");
    errors += jy_fec_selftest();
    $display("tb_fec_model: link layer loopback in the mode");
    errors += jy_hlink_loopback(seed);
    $display("tb_fec_model: two host ends with the mode enabled at both");
    errors += jy_hend_pair(seed, 0);
    $display("tb_fec_model: two host ends with the mode enabled at one");
    errors += jy_hend_pair(seed, 1);

    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d error(s)", errors);
    $finish;
  end
endmodule
