// Lane transmit path

`include "jy_assert.svh"

module jy_lphy_tx
  import jy_pkg::*;
  import jy_phy_pkg::*;
#(
    parameter  int unsigned SpareLanes = 2,
    localparam int unsigned PhyLanes   = Lanes + SpareLanes
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         flit256_i,
    input  logic                                         flit_valid_i,
    input  logic        [     FlitWidth-1:0]             flit_i,
    output logic        [               2:0]             take_o,
    output logic        [BeatIndexWidth-1:0]             take_beat_o,
    input  tx_pattern_e                                  pattern_i,
    input  logic                                         width_x8_i,
    input  logic        [ PhyLanes-1:0][LaneIdWidth-1:0] lane_select_i,
    output logic        [ PhyLanes-1:0][  LaneWidth-1:0] lane_data_o
);

  localparam int unsigned CombinedWidth = 2 * WordWidth;
  localparam int unsigned DeskewCountWidth = $clog2(DeskewPeriod) + MarkSeqWidth;
  localparam logic [FlitWidth-1:0] FillerFlit = retry_idle_flit();
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned BeatUnits = BeatWidth / UnitWidth;

  // Retry.Idle of 256-byte flits, one constant beat per index
  localparam logic [Flit256Width-1:0] FillerFlit256 = jy_fec_pkg::retry_idle_flit256();
  localparam logic [BeatsPerFlit256-1:0][BeatWidth-1:0] FillerBeats = FillerFlit256;

  // Pattern pipeline, two cycles ahead of the lanes
  tx_pattern_e pattern_lead_q;
  tx_pattern_e pattern_q;
  logic [GearPhaseWidth-1:0] lead_phase_q;
  logic take_lead;
  logic take_next_q;
  logic take_now_q;
  logic lead_takes;
  logic data_mode;

  // Beat index of each take, in step with the takes
  logic [BeatIndexWidth-1:0] lead_beat_q;
  logic [BeatIndexWidth-1:0] next_beat_q;
  logic [BeatIndexWidth-1:0] now_beat_q;

  // Gearbox
  logic [WordWidth-1:0] residue_q;
  logic [WordWidth-1:0] residue_d;
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth-1:0] fill_d;
  logic [FlitWidth-1:0] flit;
  logic [CombinedWidth-1:0] combined;
  logic [WordWidth-1:0] word;
  logic [FillWidth-1:0] word_units;
  logic [FillWidth-1:0] flit_units;
  logic [WordWidth-1:0] gear_word;
  logic [WordWidth-1:0] gear_residue;

  // Gearbox bypass for 256-byte flits
  logic [BeatWidth-1:0] beat;
  logic [WordWidth-1:0] beat_word;
  logic [WordWidth-1:0] beat_residue;

  // Scrambler and lanes
  logic [Lanes-1:0][LfsrWidth-1:0] lfsr_q;
  logic [Lanes-1:0][LaneWidth-1:0] scrambled;
  logic [DeskewCountWidth-1:0] deskew_count_q;
  logic [LaneIdWidth-1:0] active_lanes;
  logic [PhyLanes-1:0][LaneWidth-1:0] lane_data_d;
  logic [PhyLanes-1:0][LaneWidth-1:0] lane_data_q;

  assign data_mode = (pattern_q == TP_DATA);
  assign word_units = width_x8_i ? FillWidth'(WordUnitsX8) : FillWidth'(WordUnits);
  assign flit_units = flit256_i ? FillWidth'(BeatUnits) : FillWidth'(FlitUnits);
  assign active_lanes = width_x8_i ? LaneIdWidth'(LanesX8) : LaneIdWidth'(Lanes);

  // Predict takes two cycles ahead. With 256-byte flits x16 takes a beat every cycle and x8 every
  // other cycle, so the phase then wraps at a power of two to keep the x8 cadence.
  assign lead_takes = flit256_i ? (!width_x8_i || !lead_phase_q[0]) :
      gear_takes(lead_phase_q, width_x8_i);
  assign take_lead = (pattern_i == TP_DATA) && lead_takes;
  assign take_o = {take_lead, take_next_q, take_now_q};
  assign take_beat_o = (pattern_i == TP_DATA) ? lead_beat_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_lead_q <= TP_IDLE;
      pattern_q <= TP_IDLE;
      lead_phase_q <= '0;
      take_next_q <= 1'b0;
      take_now_q <= 1'b0;
    end else begin
      pattern_lead_q <= pattern_i;
      pattern_q <= pattern_lead_q;
      take_next_q <= take_lead;
      take_now_q <= take_next_q;
      if (pattern_i != TP_DATA || (!flit256_i && int'(lead_phase_q) == FlitUnits - 1)) begin
        lead_phase_q <= '0;
      end else begin
        lead_phase_q <= lead_phase_q + 1'b1;
      end
    end
  end

  // Count takes from the start of data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_beat_q <= '0;
      next_beat_q <= '0;
      now_beat_q  <= '0;
    end else begin
      if (pattern_i != TP_DATA) begin
        lead_beat_q <= '0;
      end else if (take_lead) begin
        lead_beat_q <= lead_beat_q + 1'b1;
      end
      next_beat_q <= take_beat_o;
      now_beat_q  <= next_beat_q;
    end
  end

  // Place the flit behind the residue
  always_comb begin
    flit = flit_valid_i ? flit_i : FillerFlit;
    if (take_now_q) begin
      combined = (CombinedWidth'(flit) << {fill_q, 4'b0}) | CombinedWidth'(residue_q);
      fill_d   = fill_q + flit_units - word_units;
    end else begin
      combined = CombinedWidth'(residue_q);
      fill_d   = fill_q - word_units;
    end
    if (width_x8_i) begin
      gear_word = {(WordWidth / 2)'(0), combined[WordWidth/2-1:0]};
      gear_residue = combined[WordWidth/2+:WordWidth];
    end else begin
      gear_word = combined[WordWidth-1:0];
      gear_residue = combined[WordWidth+:WordWidth];
    end
  end

  // Send a beat straight to the lanes. At x8 its upper half waits in the residue for one cycle.
  // The filler is the Retry.Idle beat of the take's index.
  always_comb begin
    beat = flit_valid_i ? flit_i[BeatWidth-1:0] : FillerBeats[now_beat_q];
    if (!take_now_q) begin
      beat_word = {HalfWidth'(0), residue_q[HalfWidth-1:0]};
      beat_residue = '0;
    end else if (width_x8_i) begin
      beat_word = {HalfWidth'(0), beat[HalfWidth-1:0]};
      beat_residue = {HalfWidth'(0), beat[BeatWidth-1:HalfWidth]};
    end else begin
      beat_word = beat;
      beat_residue = '0;
    end
  end

  assign word = flit256_i ? beat_word : gear_word;
  assign residue_d = flit256_i ? beat_residue : gear_residue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_q <= '0;
      fill_q <= '0;
    end else if (data_mode) begin
      residue_q <= residue_d;
      fill_q <= fill_d;
    end else begin
      residue_q <= '0;
      fill_q <= '0;
    end
  end

  // Scramble each logical lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_scramble
    localparam logic [LfsrWidth-1:0] Seed = lfsr_seed(lane);

    assign scrambled[lane] = word[lane*LaneWidth+:LaneWidth] ^ lfsr_bits(lfsr_q[lane]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lfsr_q[lane] <= Seed;
      end else if (data_mode) begin
        lfsr_q[lane] <= lfsr_next(lfsr_q[lane]);
      end else begin
        lfsr_q[lane] <= Seed;
      end
    end
  end

  // Count deskew marker spacing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deskew_count_q <= '0;
    end else if (pattern_q == TP_DESKEW) begin
      deskew_count_q <= deskew_count_q + 1'b1;
    end else begin
      deskew_count_q <= '0;
    end
  end

  // Select each physical lane's word
  for (genvar phy = 0; phy < PhyLanes; phy++) begin : gen_lane
    localparam logic [LaneIdWidth-1:0] PhyId = LaneIdWidth'(phy);
    logic [LaneIdWidth-1:0] select;
    logic active;

    assign select = lane_select_i[phy];
    assign active = (select < active_lanes);

    always_comb begin
      lane_data_d[phy] = IdleWord;
      unique case (pattern_q)
        TP_LOCK: lane_data_d[phy] = lock_word(PhyId);
        TP_DESKEW: begin
          if (active) begin
            lane_data_d[phy] = (deskew_count_q[DeskewCountWidth-MarkSeqWidth-1:0] == '0) ?
                deskew_word(deskew_count_q[DeskewCountWidth-1-:MarkSeqWidth], select) :
                lock_word(PhyId);
          end
        end
        TP_SOD:  if (active) lane_data_d[phy] = SodWord;
        TP_DATA: if (active) lane_data_d[phy] = scrambled[select[LaneIdWidth-2:0]];
        default: lane_data_d[phy] = IdleWord;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_data_q <= '0;
    end else begin
      lane_data_q <= lane_data_d;
    end
  end

  assign lane_data_o = lane_data_q;

  // Assertions
  // Waive SYNCASYNCNET, because disable iff in the assertion macros reads rst_ni as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `JY_ASSERT_KNOWN(take_known_a, take_o)
  `JY_ASSERT_KNOWN(lanes_known_a, lane_data_o)
  `JY_ASSERT(take_needs_room_a, take_now_q |-> (fill_q < word_units))
  `JY_ASSERT(hold_has_word_a, (data_mode && !take_now_q) |-> (fill_q >= word_units))
  `JY_ASSERT(fill_range_a, fill_q <= FillWidth'(WordUnits))
  `JY_ASSERT(take_only_data_a, take_now_q |-> data_mode)
  `JY_ASSERT(width_stable_a, (pattern_i == TP_DATA) |-> $stable(width_x8_i))
  `JY_ASSERT(sod_single_a, (pattern_i == TP_SOD) |=> (pattern_i == TP_DATA))
  `JY_COVER(filler_sent_c, take_now_q && !flit_valid_i)

  // 256-byte flits: mode held in data, take cadence, beat count and whole flits offered
  `JY_ASSERT(mode_stable_a, (pattern_i == TP_DATA || data_mode) |-> $stable(flit256_i))
  `JY_ASSERT(beat_x16_every_cycle_a, (flit256_i && !width_x8_i && data_mode) |-> take_now_q)
  `JY_ASSERT(beat_x8_alternate_a, (flit256_i && width_x8_i && data_mode && $past(data_mode)
                                  ) |-> (take_now_q != $past(take_now_q)))
  `JY_ASSERT(beat_first_a, (pattern_i == TP_DATA && $past(pattern_i) != TP_DATA) |-> (take_beat_o == '0))
  `JY_ASSERT(beat_step_a, (take_lead && pattern_i == TP_DATA) |=> (pattern_i != TP_DATA) ||
                          (take_beat_o == $past(take_beat_o) + 1'b1))
  `JY_ASSERT(beat_upper_zero_a, (flit256_i && take_now_q && flit_valid_i) |->
                                (flit_i[FlitWidth-1:BeatWidth] == '0))
  `JY_ASSERT(beat_whole_flit_a, (flit256_i && take_now_q && now_beat_q != '0) |->
                                (flit_valid_i == (width_x8_i ? $past(flit_valid_i, 2) :
                                                               $past(flit_valid_i))))
  `JY_COVER(beat_filler_c, flit256_i && take_now_q && !flit_valid_i && now_beat_q == 2'd3)
  `JY_COVER(beat_x8_c, flit256_i && width_x8_i && take_now_q && now_beat_q == 2'd3)

endmodule
