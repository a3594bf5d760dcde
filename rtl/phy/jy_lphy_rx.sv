// Lane receive path

`include "jy_assert.svh"

module jy_lphy_rx
  import jy_pkg::*;
  import jy_phy_pkg::*;
#(
    parameter  int unsigned SpareLanes = 2,
    localparam int unsigned PhyLanes   = Lanes + SpareLanes
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flit256_i,
    input  logic [ PhyLanes-1:0][  LaneWidth-1:0] lane_data_i,
    input  logic [ PhyLanes-1:0]                  lane_lock_i,
    input  logic                                  align_enable_i,
    input  logic [    Lanes-1:0][LaneIdWidth-1:0] lane_map_i,
    input  logic                                  width_x8_i,
    input  logic                                  deskew_start_i,
    output logic [ PhyLanes-1:0]                  lane_aligned_o,
    output logic [ PhyLanes-1:0][LaneIdWidth-1:0] lane_id_o,
    output logic                                  deskew_done_o,
    output logic                                  deskew_fail_o,
    output logic                                  sod_o,
    output logic                                  flit_valid_o,
    output logic [FlitWidth-1:0]                  flit_o,
    output logic [BeatIndexWidth-1:0]             beat_o
);

  localparam int unsigned CombinedWidth = 2 * WordWidth;
  localparam int unsigned HalfWidth = WordWidth / 2;

  logic [PhyLanes-1:0][LaneWidth-1:0] aligned_word;
  logic [Lanes-1:0][LaneWidth-1:0] logical_word;
  logic [Lanes-1:0][LaneWidth-1:0] deskewed_word;
  logic [Lanes-1:0] active;
  logic [Lanes-1:0] is_sod;
  logic [Lanes-1:0] is_training;
  logic sod_seen;
  logic training_seen;
  logic data_q;
  logic sod_q;

  // Descrambler and gearbox
  logic [Lanes-1:0][LfsrWidth-1:0] lfsr_q;
  logic [WordWidth-1:0] word;
  logic [WordWidth-1:0] residue_q;
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth:0] total;
  logic [FillWidth-1:0] word_units;
  logic [CombinedWidth-1:0] combined;
  logic flit_ready;
  logic flit_valid_q;
  logic [FlitWidth-1:0] flit_q;

  // Beats of 256-byte flits, around the gearbox
  logic beat_cut;
  logic beat_ready;
  logic half_q;
  logic [BeatWidth-1:0] beat;
  logic [BeatIndexWidth-1:0] next_beat_q;
  logic [BeatIndexWidth-1:0] beat_q;

  // Align each physical lane
  for (genvar phy = 0; phy < PhyLanes; phy++) begin : gen_align
    jy_lphy_align #(
        .PhyLanes(PhyLanes)
    ) u_align (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .lane_data_i   (lane_data_i[phy]),
        .lane_lock_i   (lane_lock_i[phy]),
        .align_enable_i(align_enable_i),
        .word_o        (aligned_word[phy]),
        .aligned_o     (lane_aligned_o[phy]),
        .lane_id_o     (lane_id_o[phy])
    );
  end

  // Map physical lanes onto logical lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_remap
    always_comb begin
      logical_word[lane] = '0;
      for (int phy = 0; phy < PhyLanes; phy++) begin
        if (lane_map_i[lane] == LaneIdWidth'(phy)) logical_word[lane] = aligned_word[phy];
      end
    end
    assign active[lane] = !width_x8_i || (lane < LanesX8);
  end

  jy_lphy_deskew u_deskew (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (align_enable_i),
      .start_i (deskew_start_i),
      .active_i(active),
      .words_i (logical_word),
      .words_o (deskewed_word),
      .done_o  (deskew_done_o),
      .fail_o  (deskew_fail_o)
  );

  // Detect the start-of-data marker and a return to training words
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_detect
    assign is_sod[lane] = !active[lane] || (deskewed_word[lane] == SodWord);
    assign is_training[lane] = !active[lane] || is_lock(
        deskewed_word[lane]
    ) || (deskewed_word[lane] == IdleWord);
  end

  assign sod_seen = deskew_done_o && !data_q && (is_sod == '1);
  assign training_seen = (is_training == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= 1'b0;
      sod_q  <= 1'b0;
    end else begin
      sod_q <= sod_seen;
      if (align_enable_i || deskew_start_i || (data_q && training_seen)) begin
        data_q <= 1'b0;
      end else if (sod_seen) begin
        data_q <= 1'b1;
      end
    end
  end

  assign sod_o = sod_q;

  // Descramble each logical lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_descramble
    localparam logic [LfsrWidth-1:0] Seed = lfsr_seed(lane);

    assign word[lane*LaneWidth+:LaneWidth] = active[lane] ? (deskewed_word[lane] ^ lfsr_bits(
        lfsr_q[lane]
    )) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lfsr_q[lane] <= Seed;
      end else if (data_q) begin
        lfsr_q[lane] <= lfsr_next(lfsr_q[lane]);
      end else begin
        lfsr_q[lane] <= Seed;
      end
    end
  end

  // Append the word and cut 33-unit flits. Units past the fill count are masked, so a clear resets
  // only the fill count and the late training-word decision reaches a few registers, not every
  // data bit.
  logic [WordWidth-1:0] residue_kept;
  logic cut;

  always_comb begin
    for (int u = 0; u < WordUnits; u++) begin
      residue_kept[u*UnitWidth+:UnitWidth] = (FillWidth'(u) < fill_q) ?
          residue_q[u*UnitWidth+:UnitWidth] : '0;
    end
  end

  assign word_units = width_x8_i ? FillWidth'(WordUnitsX8) : FillWidth'(WordUnits);
  assign combined = (CombinedWidth'(word) << {fill_q, 4'b0}) | CombinedWidth'(residue_kept);
  assign total = {1'b0, fill_q} + {1'b0, word_units};
  assign cut = (total >= (FillWidth + 1)'(FlitUnits));
  assign flit_ready = data_q && !training_seen && cut;

  // Join the halves of an x8 beat, the first one held in the residue
  assign beat = width_x8_i ? {word[HalfWidth-1:0], residue_q[HalfWidth-1:0]} : word;
  assign beat_cut = !width_x8_i || half_q;
  assign beat_ready = data_q && !training_seen && beat_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_q <= '0;
      fill_q <= '0;
      flit_valid_q <= 1'b0;
    end else begin
      flit_valid_q <= flit256_i ? beat_ready : flit_ready;
      if (flit256_i) begin
        residue_q <= word;
      end else if (cut) begin
        residue_q <= WordWidth'(combined >> FlitWidth);
      end else begin
        residue_q <= combined[WordWidth-1:0];
      end
      if (flit256_i || !data_q || training_seen) begin
        fill_q <= '0;
      end else if (flit_ready) begin
        fill_q <= FillWidth'(total - (FillWidth + 1)'(FlitUnits));
      end else begin
        fill_q <= FillWidth'(total);
      end
    end
  end

  // Count beats from the start of data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      next_beat_q <= '0;
      beat_q <= '0;
    end else begin
      half_q <= flit256_i && width_x8_i && data_q && !training_seen && !half_q;
      if (!flit256_i || !data_q) begin
        next_beat_q <= '0;
      end else if (beat_ready) begin
        next_beat_q <= next_beat_q + 1'b1;
      end
      if (flit256_i && beat_ready) beat_q <= next_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit256_i) begin
      if (beat_cut) flit_q <= FlitWidth'(beat);
    end else if (cut) begin
      flit_q <= combined[FlitWidth-1:0];
    end
  end

  assign flit_valid_o = flit_valid_q;
  assign flit_o = flit_q;
  assign beat_o = beat_q;

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(flit_valid_known_a, flit_valid_o)
  `JY_ASSERT_KNOWN(sod_known_a, sod_o)
  `JY_ASSERT_KNOWN(flit_known_a, flit_valid_o ? flit_o : '0)
  `JY_ASSERT(fill_range_a, fill_q <= FillWidth'(WordUnits))
  `JY_ASSERT(flit_in_data_a, flit_valid_o |-> $past(data_q))
  `JY_ASSERT(flit_cut_a, flit_ready |-> cut)
  `JY_ASSERT(width_stable_a, data_q |-> $stable(width_x8_i))
  `JY_ASSERT(map_stable_a, data_q |-> $stable(lane_map_i))

  // 256-byte flits: mode held in data, beat cadence and count
  `JY_ASSERT(mode_stable_a, data_q |-> $stable(flit256_i))
  `JY_ASSERT(beat_x16_cadence_a, (flit256_i && !width_x8_i && data_q && !training_seen) |=>
                                 flit_valid_o)
  `JY_ASSERT(beat_x8_half_a, (flit256_i && width_x8_i && flit_valid_o) |-> $past(half_q))
  `JY_ASSERT(beat_x8_apart_a, (flit256_i && width_x8_i && flit_valid_o) |=> !flit_valid_o)
  `JY_ASSERT(beat_first_a, (flit256_i && sod_q) |-> (next_beat_q == '0 && !half_q))
  `JY_ASSERT(beat_step_a, (flit256_i && flit_valid_o && $past(beat_ready)) |->
                          (beat_o == $past(next_beat_q)) && (next_beat_q == beat_o + 1'b1))
  `JY_ASSERT(beat_upper_zero_a, (flit256_i && flit_valid_o) |-> (flit_o[FlitWidth-1:BeatWidth] == '0))
  `JY_COVER(beat_x8_last_c, flit256_i && width_x8_i && flit_valid_o && beat_o == 2'd3)
  `JY_COVER(beat_cut_c, flit256_i && data_q && training_seen && next_beat_q != '0)

endmodule
