/* Second host end for the paired test, built from the same sources under other names */

#define hlink_far_fresh far_hlink_far_fresh
#define hlink_final far_hlink_final
#define hlink_flit256 far_hlink_flit256
#define hlink_flit256_capable far_hlink_flit256_capable
#define hlink_fresh far_hlink_fresh
#define hlink_get far_hlink_get
#define hlink_ide_enable far_hlink_ide_enable
#define hlink_ide_get far_hlink_ide_get
#define hlink_ide_key_load far_hlink_ide_key_load
#define hlink_ide_key_write far_hlink_ide_key_write
#define hlink_ide_set far_hlink_ide_set
#define hlink_ide_start far_hlink_ide_start
#define hlink_phy_down far_hlink_phy_down
#define hlink_phy_up far_hlink_phy_up
#define hlink_plan far_hlink_plan
#define hlink_reset far_hlink_reset
#define hlink_rx_beat far_hlink_rx_beat
#define hlink_rx_flit far_hlink_rx_flit
#define hlink_select far_hlink_select
#define hlink_set_flit256 far_hlink_set_flit256
#define hlink_start far_hlink_start
#define hlink_tick far_hlink_tick
#define hlink_tx_beat far_hlink_tx_beat
#define hlink_tx_flit far_hlink_tx_flit
#define hlink_tx_in_flit far_hlink_tx_in_flit
#define hlink_tx_stop far_hlink_tx_stop
#define hlink_up far_hlink_up
#define hphy_get far_hphy_get
#define hphy_reset far_hphy_reset
#define hphy_retrain far_hphy_retrain
#define hphy_start far_hphy_start
#define hphy_state far_hphy_state
#define hphy_tick far_hphy_tick
#define hphy_up far_hphy_up
#define hphy_width far_hphy_width
#define jy_hlink_ide_enable far_jy_hlink_ide_enable
#define jy_hlink_ide_get far_jy_hlink_ide_get
#define jy_hlink_ide_key far_jy_hlink_ide_key
#define jy_hlink_ide_set far_jy_hlink_ide_set
#define jy_hlink_ide_start far_jy_hlink_ide_start
#define jy_hlink_plan far_jy_hlink_plan

#include "../../model/jy_hphy.c"
#include "../../model/jy_hlink.c"
