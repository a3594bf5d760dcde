// Packer hold rules

`include "jy_assert.svh"

module jy_pack_hold
  import jy_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flit256_i,
    input  logic [SeqCountWidth-1:0] llr_free_i,
    input  logic                     ide_hold_i,
    input  logic                     ide_msg_ok_i,
    input  logic                     ide_data_ok_i,
    output logic                     finish_ok_o,
    output logic                     header_ok_o,
    output logic                     data_ok_o,
    output logic                     header_open_o,
    output logic                     data_open_o
);

  localparam int unsigned FinishFree = 3;
  localparam int unsigned HeaderFree = 5;
  // Five plus ceil(10 / 4), for the most chunks a flit can leave owed
  localparam int unsigned DataFree = 8;
  // Beats count the flit in progress as free, and the next flit carries every chunk owed
  localparam int unsigned BeatFinishFree = 2;
  localparam int unsigned BeatHeaderFree = 4;
  localparam int unsigned BeatDataFree = 5;

  // Compare replay space a cycle early, off the assignment path. At most one flit is written
  // per cycle, so the last count less one is a safe bound.
  logic finish_ok;
  logic header_ok;
  logic data_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_ok <= 1'b0;
      header_ok <= 1'b0;
      data_ok   <= 1'b0;
    end else begin
      finish_ok <= flit256_i ? (llr_free_i >= SeqCountWidth'(BeatFinishFree + 1)) :
                               (llr_free_i >= SeqCountWidth'(FinishFree + 1));
      header_ok <= header_open_o;
      data_ok   <= data_open_o;
    end
  end

  assign finish_ok_o = finish_ok;
  assign header_ok_o = header_ok;
  assign data_ok_o = data_ok;

  // Apply the IDE.MAC bound and the encryption hold with the reserve. Their flags come from
  // registers, so they add one gate before the ready registers.
  logic header_room;
  logic data_room;

  assign header_room = flit256_i ? (llr_free_i >= SeqCountWidth'(BeatHeaderFree + 1)) :
                                   (llr_free_i >= SeqCountWidth'(HeaderFree + 1));
  assign data_room = flit256_i ? (llr_free_i >= SeqCountWidth'(BeatDataFree + 1)) :
                                 (llr_free_i >= SeqCountWidth'(DataFree + 1));
  assign header_open_o = header_room && ide_msg_ok_i && !ide_hold_i;
  assign data_open_o = data_room && ide_data_ok_i;

  `JY_ASSERT(finish_reserve_a, finish_ok |-> llr_free_i >=
             SeqCountWidth'(flit256_i ? BeatFinishFree : FinishFree))
  `JY_ASSERT(header_reserve_a, header_ok |-> llr_free_i >=
             SeqCountWidth'(flit256_i ? BeatHeaderFree : HeaderFree))
  `JY_ASSERT(data_reserve_a, data_ok |-> llr_free_i >=
             SeqCountWidth'(flit256_i ? BeatDataFree : DataFree))

  // Check the encryption flags one cycle on
  `JY_ASSERT(header_bound_a, header_ok |-> $past(ide_msg_ok_i && !ide_hold_i))
  `JY_ASSERT(data_bound_a, data_ok |-> $past(ide_data_ok_i))

endmodule
