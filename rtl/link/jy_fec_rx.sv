// Receive FEC

`include "jy_assert.svh"

module jy_fec_rx
  import jy_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    clear_i,
  input  logic                                    beat_valid_i,
  input  logic       [        BeatIndexWidth-1:0] beat_i,
  input  logic       [             BeatWidth-1:0] data_i,
  input  logic                                    ks_en_i,
  // Slot k of the keystream is in bits 128k+127:128k, and the two lanes past slot 13 are unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [          Flit256Width-1:0] ks_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                    out_valid_o,
  output logic       [        BeatIndexWidth-1:0] out_beat_o,
  output logic                                    out_last_o,
  output logic       [             BeatWidth-1:0] out_data_o,
  output logic       [             SlotWidth-1:0] out_trailer_o,
  output logic       [Flit256Slots*SlotWidth-1:0] out_slots_o,
  output logic       [Flit256Slots*SlotWidth-1:0] out_cipher_o,
  output logic                                    out_retry_o,
  output logic                                    out_slots_zero_o,
  output logic                                    bad_o,
  output fec_event_t                              fec_event_o,
  output logic                                    corrected_o
);

  // Two flits are enough, because beats are replaced one at a time. A beat leaves at most 6 cycles
  // after it arrived, and the same beat of the flit two places behind, which takes its place,
  // arrives at least 8 cycles after it.
  localparam int unsigned HoldFlits = 2;
  localparam int unsigned HoldIndexWidth = 1;
  localparam int unsigned BeatBytes = BeatWidth / 8;
  localparam int unsigned BeatSymbols = BeatBytes / FecCodewords;
  localparam int unsigned LastSymbols = BeatSymbols - 2;
  localparam int unsigned CrcLow = (Crc64Bytes % BeatBytes) * 8;
  localparam int unsigned TrailerLow = TrailerUnit * SlotWidth - (BeatsPerFlit256 - 1) * BeatWidth;
  localparam int unsigned CrcSymbols = Crc64Bytes / FecCodewords;
  localparam int unsigned SlotBits = Flit256Slots * SlotWidth;
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(BeatsPerFlit256 - 1);
  localparam logic [HoldIndexWidth-1:0] LastHold = HoldIndexWidth'(HoldFlits - 1);

  typedef logic [BeatsPerFlit256-1:0][BeatWidth-1:0] flit_t;
  typedef logic [BeatSymbols-1:0][7:0] beat_symbols_t;
  typedef logic [BeatSymbols-3:0][7:0] last_symbols_t;
  typedef logic [1:0][7:0] remainder_t;
  typedef logic [FecSymbols-1:0][7:0][Crc64Width-1:0] fix_table_t;

  // Advance the serial CRC by one zero input bit
  function automatic logic [Crc64Width-1:0] shift_zero(logic [Crc64Width-1:0] state);
    return state[Crc64Width-1] ? ({state[Crc64Width-2:0], 1'b0} ^ Crc64Poly) :
      {state[Crc64Width-2:0], 1'b0};
  endfunction

  // Change of the CRC residual for each bit of each symbol of one codeword. A CRC byte in
  // error flips its own residual bits, and a check byte leaves the residual alone.
  function automatic fix_table_t build_fix_table(int unsigned codeword);
    fix_table_t                  table_bits;
    logic       [Crc64Width-1:0] column;
    for (int j = 0; j < FecSymbols; j++) table_bits[j] = '0;
    column = Crc64Poly;
    for (int j = CrcSymbols - 1; j >= 0; j--) begin
      for (int c = FecCodewords - 1; c >= 0; c--) begin
        for (int b = 7; b >= 0; b--) begin
          if (c == int'(codeword)) table_bits[j][b] = column;
          column = shift_zero(column);
        end
      end
    end
    for (int j = CrcSymbols; j < CrcSymbols + Crc64Width / 32; j++) begin
      for (int b = 0; b < 8; b++) begin
        table_bits[j][b] = Crc64Width'(1) << (32 * (j - CrcSymbols) + 8 * codeword + b);
      end
    end
    return table_bits;
  endfunction

  function automatic logic [HoldIndexWidth-1:0] next_hold(logic [HoldIndexWidth-1:0] index);
    return (index == LastHold) ? '0 : index + 1'b1;
  endfunction

  // Slots that a protocol flit carries encrypted, from its trailer, which is sent in clear
  function automatic logic [Flit256Slots-1:0] encrypted_slots(logic [SlotWidth-1:0] trailer);
    // Only the frame type and the slot formats are read here
    /* verilator lint_off UNUSEDSIGNAL */
    flit256_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Flit256Slots-1:0] slots;
    header = flit256_hdr_t'(trailer);
    for (int k = 0; k < Flit256Slots; k++) begin
      slots[k] = !header.ftype && (header.fmt[k] != SF_EMPTY);
    end
    return slots;
  endfunction

  // Hold and per-flit status
  flit_t                                           hold_q            [HoldFlits];
  logic       [     HoldFlits-1:0]                 busy_q;
  logic       [     HoldFlits-1:0]                 ready_q;
  logic       [     HoldFlits-1:0]                 bad_q;
  logic       [     HoldFlits-1:0]                 retry_q;
  logic       [     HoldFlits-1:0]                 zero_q;
  logic       [     HoldFlits-1:0]                 corrected_q;
  logic       [     HoldFlits-1:0]                 event_q;
  logic       [  FecCodewords-1:0]                 cw_err_q          [HoldFlits];
  logic       [               7:0]                 byte_q            [HoldFlits];
  logic       [  Flit256Slots-1:0]                 encrypted_q       [HoldFlits];

  // Receive side
  logic       [HoldIndexWidth-1:0]                 write_q;
  logic       [BeatIndexWidth-1:0]                 next_beat_q;
  logic                                            partial_q;
  logic                                            accept;
  logic                                            complete;
  logic                                            first_beat;
  logic       [    Crc64Width-1:0]                 crc_q;
  remainder_t [  FecCodewords-1:0]                 remainder_q;
  logic                                            zero_acc_q;
  logic       [    Crc64Width-1:0]                 crc_in;
  logic       [    Crc64Width-1:0]                 crc_beat;
  logic       [    Crc64Width-1:0]                 crc_last;
  logic       [    Crc64Width-1:0]                 residual;
  remainder_t [  FecCodewords-1:0]                 remainder_in;
  remainder_t [  FecCodewords-1:0]                 remainder_beat;
  remainder_t [  FecCodewords-1:0]                 residue;
  logic                                            zero_beat;
  logic                                            crc_good;
  logic                                            crc_retry;

  // Locate stage
  logic                                            locate_valid_q;
  logic       [HoldIndexWidth-1:0]                 locate_hold_q;
  remainder_t [  FecCodewords-1:0]                 locate_residue_q;
  logic       [    Crc64Width-1:0]                 locate_residual_q;
  logic       [  FecCodewords-1:0]                 cw_error;
  logic       [  FecCodewords-1:0]                 cw_correctable;
  logic       [  FecCodewords-1:0][           5:0] cw_symbol;
  logic       [  FecCodewords-1:0][           7:0] cw_value;
  logic       [               7:0]                 first_byte;

  // Fix stage
  logic                                            fix_valid_q;
  logic       [HoldIndexWidth-1:0]                 fix_hold_q;
  logic       [  FecCodewords-1:0][           5:0] fix_symbol_q;
  logic       [  FecCodewords-1:0][           7:0] fix_value_q;
  logic                                            fix_uncorr_q;
  logic       [  FecCodewords-1:0]                 fix_cw_err_q;
  logic       [               7:0]                 fix_byte_q;
  logic       [    Crc64Width-1:0]                 fix_residual_q;
  flit_t                                           error_flit;
  flit_t                                           fix_held;
  flit_t                                           fixed_flit;
  logic       [    Crc64Width-1:0]                 fix_delta;
  logic       [  FecCodewords-1:0][Crc64Width-1:0] cw_delta;
  logic       [    Crc64Width-1:0]                 fixed_residual;
  logic                                            fix_bad;
  logic                                            fix_retry;
  logic                                            fix_zero;

  // Release side
  logic       [HoldIndexWidth-1:0]                 read_q;
  logic       [BeatIndexWidth-1:0]                 release_beat_q;
  flit_t                                           head_flit;
  logic                                            head_ready;
  logic                                            head_bad;
  logic                                            head_retry;
  logic                                            head_zero;
  logic                                            head_corrected;
  logic                                            head_event;
  logic       [  FecCodewords-1:0]                 head_cw_err;
  logic       [               7:0]                 head_byte;
  logic                                            head_control;
  logic                                            head_first;
  logic                                            finish;
  logic       [  Flit256Slots-1:0]                 head_encrypted;
  logic       [      SlotBits-1:0]                 ks_masked;
  flit_t                                           release_flit;
  logic                                            write_back;

  // Take a beat 0 at any time, and a later beat only in sequence
  assign first_beat = (beat_i == '0);
  assign accept = beat_valid_i && !clear_i &&
    (first_beat || (partial_q && (beat_i == next_beat_q)));
  assign complete = accept && (beat_i == LastBeat);

  // Step the CRC and the remainders, from the initial state at beat 0
  assign crc_in = first_beat ? Crc64Init : crc_q;
  assign remainder_in = first_beat ? '0 : remainder_q;

  jy_fec_crc64 #(
    .DataWidth(BeatWidth)
  ) u_crc_beat (
    .crc_i (crc_in),
    .data_i(data_i),
    .crc_o (crc_beat)
  );

  jy_fec_crc64 #(
    .DataWidth(CrcLow)
  ) u_crc_last (
    .crc_i (crc_in),
    .data_i(data_i[CrcLow-1:0]),
    .crc_o (crc_last)
  );

  assign residual = crc_last ^ data_i[CrcLow+:Crc64Width];

  // Divide each codeword by the generator as the transmitter does, and at the last beat add the
  // check bytes received, which leaves a residue of zero for a codeword without error
  for (genvar c = 0; c < FecCodewords; c++) begin : g_codeword
    beat_symbols_t beat_symbols;
    last_symbols_t last_symbols;
    remainder_t    last_remainder;

    always_comb begin
      for (int j = 0; j < BeatSymbols; j++) beat_symbols[j] = data_i[32*j+8*c+:8];
      for (int j = 0; j < LastSymbols; j++) last_symbols[j] = data_i[32*j+8*c+:8];
    end

    jy_fec_rem #(
      .Symbols(BeatSymbols)
    ) u_rem_beat (
      .rem_i    (remainder_in[c]),
      .symbols_i(beat_symbols),
      .rem_o    (remainder_beat[c])
    );

    jy_fec_rem #(
      .Symbols(LastSymbols)
    ) u_rem_last (
      .rem_i    (remainder_in[c]),
      .symbols_i(last_symbols),
      .rem_o    (last_remainder)
    );

    assign residue[c][1] = last_remainder[1] ^ beat_symbols[BeatSymbols-2];
    assign residue[c][0] = last_remainder[0] ^ beat_symbols[BeatSymbols-1];
  end

  // Check slots 0 to 13 for zero, the last beat up to its trailer
  assign zero_beat = (first_beat || zero_acc_q) &&
    ((beat_i == LastBeat) ? (data_i[TrailerLow-1:0] == '0) : (data_i == '0));

  assign crc_good = (residual == '0);
  assign crc_retry = (residual == RetryCrc64Mark);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Crc64Init;
      remainder_q <= '0;
      zero_acc_q <= 1'b1;
    end else if (accept) begin
      crc_q <= crc_beat;
      remainder_q <= remainder_beat;
      zero_acc_q <= zero_beat;
    end
  end

  // Follow the flit being received
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      next_beat_q <= '0;
      partial_q <= 1'b0;
    end else if (clear_i) begin
      write_q <= '0;
      next_beat_q <= '0;
      partial_q <= 1'b0;
    end else if (complete) begin
      write_q <= next_hold(write_q);
      next_beat_q <= '0;
      partial_q <= 1'b0;
    end else if (accept) begin
      next_beat_q <= beat_i + 1'b1;
      partial_q   <= 1'b1;
    end else if (beat_valid_i) begin
      partial_q <= 1'b0;
    end
  end

  // Find the symbol in error in each codeword
  for (genvar c = 0; c < FecCodewords; c++) begin : g_locate
    jy_fec_locate u_locate (
      .residue_i    (locate_residue_q[c]),
      .error_o      (cw_error[c]),
      .correctable_o(cw_correctable[c]),
      .symbol_o     (cw_symbol[c]),
      .value_o      (cw_value[c])
    );
  end

  // Log the byte of the lowest codeword in error
  always_comb begin
    first_byte = '0;
    for (int c = FecCodewords - 1; c >= 0; c--) begin
      if (cw_error[c]) first_byte = {cw_symbol[c], 2'(c)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locate_valid_q <= 1'b0;
      locate_hold_q <= '0;
      locate_residue_q <= '0;
      locate_residual_q <= '0;
    end else begin
      locate_valid_q <= complete && (residue != '0);
      if (complete) begin
        locate_hold_q <= write_q;
        locate_residue_q <= residue;
        locate_residual_q <= residual;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
      fix_hold_q <= '0;
      fix_symbol_q <= '0;
      fix_value_q <= '0;
      fix_uncorr_q <= 1'b0;
      fix_cw_err_q <= '0;
      fix_byte_q <= '0;
      fix_residual_q <= '0;
    end else begin
      fix_valid_q <= locate_valid_q && !clear_i;
      if (locate_valid_q) begin
        fix_hold_q <= locate_hold_q;
        fix_symbol_q <= cw_symbol;
        fix_value_q <= cw_value;
        fix_uncorr_q <= (cw_error & ~cw_correctable) != '0;
        fix_cw_err_q <= cw_error;
        fix_byte_q <= first_byte;
        fix_residual_q <= locate_residual_q;
      end
    end
  end

  // Spread the corrections over the flit
  always_comb begin
    error_flit = '0;
    for (int c = 0; c < FecCodewords; c++) begin
      for (int j = 0; j < FecSymbols; j++) begin
        if (fix_symbol_q[c] == 6'(j))
          error_flit[(32*j+8*c)/BeatWidth][(32*j+8*c)%BeatWidth+:8] = fix_value_q[c];
      end
    end
  end

  // Pick the flit being fixed from the two hold places by compare, as the release picks the head
  always_comb begin
    fix_held = hold_q[0];
    for (int h = 1; h < HoldFlits; h++) begin
      if (fix_hold_q == HoldIndexWidth'(h)) fix_held = hold_q[h];
    end
  end

  assign fixed_flit = fix_held ^ error_flit;

  // Correct the CRC residual by table, one term per bit of each correction
  for (genvar c = 0; c < FecCodewords; c++) begin : g_fix
    localparam fix_table_t FixTable = build_fix_table(c);

    always_comb begin
      cw_delta[c] = '0;
      for (int b = 0; b < 8; b++) begin
        if (fix_value_q[c][b]) cw_delta[c] = cw_delta[c] ^ FixTable[fix_symbol_q[c]][b];
      end
    end
  end

  always_comb begin
    fix_delta = '0;
    for (int c = 0; c < FecCodewords; c++) fix_delta = fix_delta ^ cw_delta[c];
  end

  assign fixed_residual = fix_residual_q ^ fix_delta;
  assign fix_retry = (fixed_residual == RetryCrc64Mark);
  assign fix_bad = fix_uncorr_q || !((fixed_residual == '0) || fix_retry);
  assign fix_zero = (fixed_flit[SlotBits/BeatWidth-1:0] == '0) &&
    (fixed_flit[SlotBits/BeatWidth][TrailerLow-1:0] == '0);

  // Release the oldest flit once its check is done
  always_comb begin
    head_flit = hold_q[0];
    head_encrypted = encrypted_q[0];
    head_ready = ready_q[0];
    head_bad = bad_q[0];
    head_retry = retry_q[0];
    head_zero = zero_q[0];
    head_corrected = corrected_q[0];
    head_event = event_q[0];
    head_cw_err = cw_err_q[0];
    head_byte = byte_q[0];
    for (int h = 1; h < HoldFlits; h++) begin
      if (read_q == HoldIndexWidth'(h)) begin
        head_flit = hold_q[h];
        head_encrypted = encrypted_q[h];
        head_ready = ready_q[h];
        head_bad = bad_q[h];
        head_retry = retry_q[h];
        head_zero = zero_q[h];
        head_corrected = corrected_q[h];
        head_event = event_q[h];
        head_cw_err = cw_err_q[h];
        head_byte = byte_q[h];
      end
    end
  end

  assign head_control = head_flit[LastBeat][TrailerLow];
  assign head_first = (release_beat_q == '0);
  assign finish = head_ready && (head_bad || head_control || (release_beat_q == LastBeat));

  // Decrypt a protocol flit at its first release, where the whole flit is checked
  // The keystream moves on to the next flit once this one is taken, so the later beats are written
  // back as plaintext and leave without it.
  always_comb begin
    for (int k = 0; k < Flit256Slots; k++) begin
      ks_masked[k*SlotWidth+:SlotWidth] = (ks_en_i && head_first && head_encrypted[k]) ?
        ks_i[k*SlotWidth+:SlotWidth] : '0;
    end
  end

  assign release_flit = head_flit ^ {{(Flit256Width - SlotBits) {1'b0}}, ks_masked};
  assign write_back = out_valid_o && head_first && !finish && ks_en_i;

  assign out_valid_o = head_ready && !head_bad;
  assign out_beat_o = head_control ? LastBeat : release_beat_q;
  assign out_last_o = out_valid_o && (head_control || (release_beat_q == LastBeat));
  assign out_data_o = release_flit[out_beat_o];
  assign out_trailer_o = head_flit[LastBeat][TrailerLow+:SlotWidth];
  assign out_slots_o = SlotBits'(release_flit);
  assign out_cipher_o = SlotBits'(head_flit);
  assign out_retry_o = head_retry;
  assign out_slots_zero_o = head_zero;
  assign bad_o = head_ready && head_bad;
  assign corrected_o = out_valid_o && head_first && head_corrected;

  always_comb begin
    fec_event_o = '0;
    fec_event_o.valid = head_ready && head_first && head_event;
    fec_event_o.uncorr = head_bad;
    fec_event_o.cw_err = head_cw_err;
    fec_event_o.byte_index = head_byte;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      release_beat_q <= '0;
    end else if (clear_i) begin
      read_q <= '0;
      release_beat_q <= '0;
    end else if (finish) begin
      read_q <= next_hold(read_q);
      release_beat_q <= '0;
    end else if (head_ready) begin
      release_beat_q <= release_beat_q + 1'b1;
    end
  end

  // Write beats, plaintext and corrections
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < HoldFlits; h++) begin
      if (write_back && (read_q == HoldIndexWidth'(h))) begin
        for (int b = 1; b < BeatsPerFlit256; b++) hold_q[h][b] <= release_flit[b];
      end
      if (accept && (write_q == HoldIndexWidth'(h))) hold_q[h][beat_i] <= data_i;
      if (fix_valid_q && !fix_uncorr_q && (fix_hold_q == HoldIndexWidth'(h))) begin
        hold_q[h] <= fixed_flit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      ready_q <= '0;
      bad_q <= '0;
      retry_q <= '0;
      zero_q <= '0;
      corrected_q <= '0;
      event_q <= '0;
      for (int h = 0; h < HoldFlits; h++) begin
        cw_err_q[h] <= '0;
        byte_q[h] <= '0;
        encrypted_q[h] <= '0;
      end
    end else if (clear_i) begin
      busy_q  <= '0;
      ready_q <= '0;
    end else begin
      for (int h = 0; h < HoldFlits; h++) begin
        if (finish && (read_q == HoldIndexWidth'(h))) begin
          busy_q[h]  <= 1'b0;
          ready_q[h] <= 1'b0;
        end
        if (complete && (write_q == HoldIndexWidth'(h))) begin
          busy_q[h] <= 1'b1;
          ready_q[h] <= (residue == '0);
          bad_q[h] <= !(crc_good || crc_retry);
          retry_q[h] <= crc_retry;
          zero_q[h] <= zero_beat;
          corrected_q[h] <= 1'b0;
          event_q[h] <= 1'b0;
          cw_err_q[h] <= '0;
          byte_q[h] <= '0;
          encrypted_q[h] <= encrypted_slots(data_i[TrailerLow+:SlotWidth]);
        end
        if (fix_valid_q && (fix_hold_q == HoldIndexWidth'(h))) begin
          ready_q[h] <= 1'b1;
          bad_q[h] <= fix_bad;
          retry_q[h] <= fix_retry;
          zero_q[h] <= fix_zero;
          corrected_q[h] <= !fix_bad;
          event_q[h] <= 1'b1;
          cw_err_q[h] <= fix_cw_err_q;
          byte_q[h] <= fix_bad ? '0 : fix_byte_q;
          encrypted_q[h] <= encrypted_slots(fixed_flit[LastBeat][TrailerLow+:SlotWidth]);
        end
      end
    end
  end

  // Hold bound, order and single release
  `JY_ASSERT(complete_spacing_a, complete |-> !locate_valid_q && !fix_valid_q)
  `JY_ASSERT(fix_apart_a, (fix_valid_q && accept) |-> (fix_hold_q != write_q))
  `JY_ASSERT(release_busy_a, head_ready |-> busy_q[read_q])
  `JY_ASSERT(one_outcome_a, !(out_valid_o && bad_o))
  `JY_ASSERT(last_finishes_a, out_last_o |-> finish)
  `JY_ASSERT(finish_outcome_a, finish |-> (out_last_o || bad_o))
  `JY_ASSERT(release_in_beat_order_a,
             (out_valid_o && !finish) |=> (out_valid_o && (out_beat_o == $past(out_beat_o)
             + 1'b1)) || $past(clear_i))
  `JY_ASSERT_KNOWN(out_valid_known_a, {out_valid_o, bad_o, out_last_o})

  // Decrypt only the slots of a protocol flit at its first release, and write back apart from the
  // beats and corrections coming in
  `JY_ASSERT(clear_unless_first_a,
             (head_ready && !(ks_en_i && head_first)) |-> (release_flit === head_flit))
  `JY_ASSERT(trailer_in_clear_a, head_ready |-> (((release_flit ^ head_flit) >> SlotBits) === '0))
  `JY_ASSERT(control_in_clear_a, (head_ready && head_control) |-> (release_flit === head_flit))
  `JY_ASSERT(
    write_back_apart_a,
    write_back |-> !(accept && (write_q == read_q)) && !(fix_valid_q && (fix_hold_q == read_q)))

`ifdef JY_ASSERT_ON
  // Replace a beat of a flit still held only once that beat has left
  logic replaced_left;

  assign replaced_left = (read_q == write_q) && ((beat_i < release_beat_q) ||
    ((head_control || head_bad) && (beat_i != LastBeat)));

  `JY_ASSERT(hold_room_a, (accept && busy_q[write_q]) |-> replaced_left)

  // Number the flits as they complete and as they leave
  logic [7:0] arrived_q;
  logic [7:0] finished_q;
  logic [7:0] number_q[HoldFlits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q  <= '0;
      finished_q <= '0;
      for (int h = 0; h < HoldFlits; h++) number_q[h] <= '0;
    end else if (clear_i) begin
      arrived_q  <= '0;
      finished_q <= '0;
    end else begin
      if (complete) begin
        number_q[write_q] <= arrived_q;
        arrived_q <= arrived_q + 1'b1;
      end
      if (finish) finished_q <= finished_q + 1'b1;
    end
  end

  `JY_ASSERT(release_order_a, finish |-> (number_q[read_q] == finished_q))
  `JY_ASSERT(held_count_a, (arrived_q - finished_q) == 8'($countones(busy_q)))
`endif

endmodule
