// 256-byte flit CRC-64 and FEC helpers

package jy_fec_pkg;
  import jy_pkg::*;

  typedef logic [7:0] gf_t;

  // Multiply in GF(2^8)
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = shifted[7] ? ((shifted << 1) ^ GfPoly[7:0]) : (shifted << 1);
    end
    return product;
  endfunction

  // Byte of a flit
  function automatic gf_t flit_byte(logic [Flit256Width-1:0] flit, int unsigned index);
    return flit[8*index+:8];
  endfunction

  // CRC-64 over bytes 0 to 239, flit bit 0 first
  function automatic logic [Crc64Width-1:0] flit_crc64(logic [Flit256Width-1:0] flit);
    logic [Crc64Width-1:0] crc;
    logic                  feedback;
    crc = Crc64Init;
    for (int i = 0; i < Crc64Bytes * 8; i++) begin
      feedback = crc[Crc64Width-1] ^ flit[i];
      crc = {crc[Crc64Width-2:0], 1'b0};
      if (feedback) crc = crc ^ Crc64Poly;
    end
    return crc;
  endfunction

  // Check bytes of every codeword, bytes 248 to 255
  function automatic logic [FecCheckBytes*8-1:0] flit_check_bytes(logic [Flit256Width-1:0] flit);
    logic [FecCheckBytes*8-1:0] check;
    gf_t                        high;
    gf_t                        low;
    gf_t                        feedback;
    check = '0;
    for (int cw = 0; cw < FecCodewords; cw++) begin
      high = '0;
      low  = '0;
      for (int j = 0; j < FecSymbols - 2; j++) begin
        feedback = flit_byte(flit, FecCodewords * j + cw) ^ high;
        high = low ^ gf_mul(feedback, 8'h03);
        low = gf_mul(feedback, 8'h02);
      end
      check[8*cw+:8] = high;
      check[8*(cw+FecCodewords)+:8] = low;
    end
    return check;
  endfunction

  // Finish a flit whose bytes 0 to 239 are set
  function automatic logic [Flit256Width-1:0] flit_seal(logic [Flit256Width-1:0] flit, logic retry);
    logic [Flit256Width-1:0] sealed;
    sealed = flit;
    sealed[Crc64Bytes*8+:Crc64Width] = flit_crc64(flit) ^ (retry ? RetryCrc64Mark : '0);
    sealed[(Crc64Bytes+8)*8+:FecCheckBytes*8] = flit_check_bytes(sealed);
    return sealed;
  endfunction

  // Retry.Idle flit, the lane transmitter's filler
  function automatic logic [Flit256Width-1:0] retry_idle_flit256();
    retry_req_slot_t         slot;
    logic [Flit256Width-1:0] flit;
    slot = '0;
    slot.ftype = 1'b1;
    slot.ctype = CT_RETRY;
    slot.subtype = RT_IDLE;
    slot.marker = CtlMarker;
    flit = '0;
    flit[TrailerUnit*SlotWidth+:SlotWidth] = slot;
    return flit_seal(flit, 1'b1);
  endfunction

endpackage
