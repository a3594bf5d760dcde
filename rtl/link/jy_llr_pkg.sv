// Link layer retry sequence numbers

package jy_llr_pkg;

  import jy_pkg::*;

  // Step a sequence number with wrap
  function automatic logic [SeqWidth-1:0] seq_next(logic [SeqWidth-1:0] seq,
                                                   logic [SeqWidth-1:0] wrap);
    return (seq == wrap) ? '0 : seq + 1'b1;
  endfunction

  // Distance from b forward to a, modulo wrap + 1
  function automatic logic [SeqWidth-1:0] seq_dist(logic [SeqWidth-1:0] a, logic [SeqWidth-1:0] b,
                                                   logic [SeqWidth-1:0] wrap);
    logic [SeqCountWidth-1:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    if (a < b) diff = diff + {1'b0, wrap} + 1'b1;
    return diff[SeqWidth-1:0];
  endfunction

endpackage
