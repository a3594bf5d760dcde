// Reference model imports

package tb_model_pkg;

  // Setup and progress
  import "DPI-C" function void jy_model_set(input string name, input longint value);
  import "DPI-C" function int jy_model_start(input string test, input string case_name);
  import "DPI-C" function longint jy_model_get(input string name);
  import "DPI-C" function void jy_model_event(input string name);
  import "DPI-C" function void jy_model_tick(input longint cycle, input int link_up);
  import "DPI-C" function int jy_model_errors();
  import "DPI-C" function int jy_model_done();
  import "DPI-C" function int jy_model_final();

  // Host agent class ports
  import "DPI-C" function int jy_host_pull(
    input  int         cls,
    output bit [63:0]  hdr,
    output bit         full,
    output bit         be_en,
    output bit [63:0]  be,
    output bit [511:0] data
  );
  import "DPI-C" function void jy_host_sent(input int cls, input longint cycle);
  import "DPI-C" function void jy_host_recv(
    input int         cls,
    input longint     cycle,
    input bit [63:0]  hdr,
    input bit         full,
    input bit         be_en,
    input bit [63:0]  be,
    input bit [511:0] data
  );
  import "DPI-C" function int jy_host_rx_stall(input int cls);

  // Device memory port
  import "DPI-C" function void jy_dev_ar(
    input longint cycle,
    input int     id,
    input longint addr,
    input int     len,
    input int     size,
    input int     burst
  );
  import "DPI-C" function void jy_dev_aw(
    input longint cycle,
    input int     id,
    input longint addr,
    input int     len,
    input int     size,
    input int     burst,
    input int     user
  );
  import "DPI-C" function void jy_dev_w(
    input longint     cycle,
    input bit [511:0] data,
    input bit [63:0]  strb,
    input int         last,
    input int         user
  );
  import "DPI-C" function void jy_dev_r(
    input longint     cycle,
    input int         id,
    input bit [511:0] data,
    input int         resp
  );
  import "DPI-C" function void jy_dev_b(input longint cycle, input int id, input int resp);
  import "DPI-C" function int jy_mem_resp(input int is_write, input int id, input longint addr);
  import "DPI-C" function void jy_mem_default(input longint line, output bit [511:0] data);

  // Device cache port
  import "DPI-C" function void jy_dev_cache_req(input longint cycle, input int op, input longint addr);
  import "DPI-C" function void jy_dev_cache_snp(
    input longint cycle,
    input int     op,
    input int     tag,
    input longint addr
  );
  import "DPI-C" function void jy_dev_cache_cmp(
    input longint     cycle,
    input int         kind,
    input int         state,
    input int         err,
    input int         poison,
    input longint     addr,
    input bit [511:0] data
  );
  import "DPI-C" function void jy_dev_cache_srsp(input longint cycle, input int op, input int tag);
  import "DPI-C" function void jy_dev_cache_dat(
    input longint     cycle,
    input int         kind,
    input int         tag,
    input longint     addr,
    input int         poison,
    input bit [511:0] data
  );
  import "DPI-C" function int jy_cache_allow(input longint cycle);

  // Lane taps at both transmitters
  import "DPI-C" function void jy_lane_tap(
    input int         side,
    input longint     cycle,
    input bit [575:0] words,
    input int         lanes
  );

  import "DPI-C" function void jy_lane_error(input int side, input longint cycle, input int lane, input int bit_index);
  import "DPI-C" function int jy_lane_phase_open(input int side, input longint cycle);

  // Planned faults on the wire
  import "DPI-C" function void jy_lane_plan(input string text);
  import "DPI-C" function int jy_lane_action(
    input  int side,
    output int lane,
    output int age,
    output int bit_index
  );

  // Bursts on one lane and sweeps of error patterns over 256-byte flits
  import "DPI-C" function void jy_lane_bursts(input string text);
  import "DPI-C" function void jy_lane_sweeps(input string text);
  import "DPI-C" function int jy_lane_beat(input int side);
  import "DPI-C" function int jy_lane_flit_state(input int side);

  // Lane select of a transmitter, as its deskew markers showed it
  import "DPI-C" function int jy_lane_select(input int side, input int lane);

  // Host end of the link in C
  import "DPI-C" function void jy_hend_reset(input int in_reset);
  import "DPI-C" function void jy_hend_tick(
    input  longint     cycle,
    input  bit [575:0] rx_words,
    input  int         rx_lock,
    input  int         sb_rx,
    output bit [575:0] tx_words,
    output int         sb_tx
  );
  import "DPI-C" function int jy_hend_link_down();
  import "DPI-C" function longint jy_hend_get(input string name);
  import "DPI-C" function void jy_hlink_plan(input string text);

  // Link encryption of the C host end, and what the flit monitors saw of it
  import "DPI-C" function int jy_hlink_ide_enable(input int device_role);
  import "DPI-C" function int jy_hlink_ide_key(input int bank, input int slot, input bit [255:0] key);
  import "DPI-C" function int jy_hlink_ide_start(input int slot);
  import "DPI-C" function void jy_hlink_ide_set(input string name, input longint value);
  import "DPI-C" function longint jy_hlink_ide_get(input string name);
  import "DPI-C" function longint jy_lane_ide_get(input string name);

endpackage
