// Cache tracker types

package jy_cachetrk_pkg;

  import jy_pkg::*;

  // Entry states
  typedef enum logic [2:0] {
    E_FREE   = 3'd0,
    E_WAIT   = 3'd1,
    E_CMP    = 3'd2,
    E_OUT    = 3'd3,
    E_PULL   = 3'd4,
    E_BOGUS  = 3'd5,
    E_WB_OUT = 3'd6,
    E_ACK    = 3'd7
  } entry_state_e;

  // Flush handshake states
  typedef enum logic [1:0] {
    F_IDLE = 2'd0,
    F_REQ  = 2'd1,
    F_DONE = 2'd2
  } flush_state_e;

  // Completion fields of one entry
  typedef struct packed {
    cache_cmp_kind_e kind;
    cache_state_e    state;
    logic            err;
    logic            poison;
  } cmp_fields_t;

endpackage
