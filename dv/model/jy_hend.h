/* Jerycho-C2C reference model, host end of the link */

#ifndef JY_HEND_H
#define JY_HEND_H

#include "jy_model.h"

/* Lanes and flits */
#define HEND_MAX_LANES 18
#define HEND_FLIT_BITS 528
#define HEND_FLIT_WORDS 17

/* One flit, bit i in w[i / 32] bit i % 32, so w[16] holds bits 527:512 */
typedef struct {
  uint32_t w[HEND_FLIT_WORDS];
} hflit_t;

/* Training states as the sideband carries them */
enum {
  HT_RESET,
  HT_HELLO,
  HT_LOCK,
  HT_REPORT,
  HT_MAP,
  HT_DESKEW,
  HT_DESKEWED,
  HT_ACTIVE,
  HT_FAILED
};

/*
 * PHY of the host end (jy_hphy.c): lane words and the sideband on one side,
 * whole flits on the other. hphy_tick runs once per clock. It reads the words
 * that arrive at the host end's receive pins in this cycle and returns the words
 * and sideband level that the host end drives in this cycle.
 */
void hphy_start(void);
void hphy_reset(void);
void hphy_tick(int64_t cycle, const uint32_t *rx_words, uint32_t rx_lock, int sb_rx, uint32_t *tx_words,
               int *sb_tx);
int hphy_up(void);
int hphy_state(void);
int hphy_width(void);
void hphy_retrain(void);
int64_t hphy_get(const char *name);

/*
 * Link layer of the host end (jy_hlink.c), with packing, unpacking and the
 * receive-side checks. The PHY calls the four hlink_phy_* and hlink_*_flit
 * functions from hphy_tick; hlink_tick runs once per clock after hphy_tick.
 */
void hlink_start(void);
void hlink_reset(void);
void hlink_tick(int64_t cycle);

/* Fill the flit that the gearbox takes in this cycle, only while the PHY is up; every call must return one.
   Until hlink_phy_up the PHY sends Retry.Idle flits of its own. */
void hlink_tx_flit(hflit_t *flit);

/* A flit whose every bit arrived in data words; last_cycle is the cycle of its last word. Flits can
   arrive before hlink_phy_up, because the far end may start data first. */
void hlink_rx_flit(const hflit_t *flit, int64_t last_cycle);

/* The PHY entered data mode both ways, or left it for a retrain or a failure */
void hlink_phy_up(void);
void hlink_phy_down(void);

/* 256-byte flits. The PHY sets the mode of the session as training enters DESKEWED with a fresh link layer,
   and then passes 512-bit beats, indexed from the start of data, in place of 528-bit flits. Every
   hlink_tx_beat call fills one beat. */
void hlink_set_flit256(int enable);
int hlink_flit256(void);
int hlink_flit256_capable(void);
void hlink_tx_beat(uint32_t *beat, unsigned index);

/* Beats left of a flit that the PHY cut, which the lanes still take while they stay in data mode, and the lanes
   leaving data mode, which drops them */
int hlink_tx_in_flit(void);
void hlink_tx_stop(void);
void hlink_rx_beat(const uint32_t *beat, unsigned index, int64_t cycle);

/* Link layer instance that the calls above act on, 0 for the host end */
void hlink_select(int end);

/* Fresh flag of this end for the hellos, and the far end's fresh flag rising */
int hlink_fresh(void);
void hlink_far_fresh(void);

/* Link layer status for the testbench: "link_up", "init_state", "errors", counters */
int hlink_up(void);
int64_t hlink_get(const char *name);

/*
 * Planned faults of the host end's link layer, "kind.N.action[=value]" entries
 * separated by commas, and the final check that each one fired. Besides the
 * flit kinds, "due" counts the times INIT.Param becomes due, and "hello" to
 * "active" count the entries into those training states.
 */
void hlink_plan(const char *text);
int hlink_final(void);

/*
 * Link encryption of the host end's link layer (jy_ide.c, which needs the crypto library, l:crypto). It is off
 * until a test calls hlink_ide_enable, which fails in a test that does not link jy_ide.c. The host role sends
 * with direction byte 1; the device role, for a second instance in a loopback, sends with 0. Bank 0 holds the
 * transmit key slots and bank 1 the receive key slots. Writes and starts return 0 where the registers would
 * refuse them. hlink_ide_set takes the IDE_CTRL and IDE_EPOCH fields "epoch_len", "idle_close" and
 * "required", "clear_status" (1 write refused, 2 start refused, 4 unverified) and the hooks below.
 * hlink_ide_get, also reached as hlink_get("ide.NAME"), gives the status and counts.
 */
int hlink_ide_enable(int device_role);
int hlink_ide_key_write(int bank, int slot, int word, uint32_t value, unsigned strobes);
int hlink_ide_key_load(int bank, int slot, const uint8_t *key);
int hlink_ide_start(int slot);
void hlink_ide_set(const char *name, int64_t value);
int64_t hlink_ide_get(const char *name);

/*
 * Test hooks of hlink_ide_set, all off by default:
 *   hold_mac     1 holds every IDE.MAC until it is set to 0
 *   mac_ahead    N holds the next IDE.MAC until N protected flits are ahead of it, and lets the packer go on
 *                to N flits (9 breaks the bound)
 *   bad_tag      1 sends the next IDE.MAC with tag bit 0 flipped
 *   empty_mac    1 sends one IDE.MAC where no tag is pending and the open epoch is empty
 *   gap          N sends N IDE.Idle flits after the next IDE.Start in place of 32 or 8
 *   stale_start  1 lets the next start use a transmit slot that is not fresh, with the key it still holds
 *   hold_acks    1 sends no acknowledgment to the far end until it is set to 0, so that the far end's replay
 *                buffer fills and its IDE.MAC waits for room
 *   short_epochs 1 closes every epoch after 1, 2, 3, 1, ... protected flits where no chunks are owed, and holds
 *                new messages while its IDE.MAC is pending, so that the IDE.MAC is the next flit
 *   attack       N flips bit 0 of the first data chunk of the Nth protected flit with a data chunk on the wire,
 *                with the CRC (and in the 256-byte mode the FEC) corrected, while the replay buffer keeps the
 *                flit as sent. The host agent learns of it through host_attacked, and "attack_class",
 *                "attack_tag" and "attack_chunk" name the message and the chunk of the line.
 * A flit of kind idestart, ideidle or idemac can also be corrupted through hlink_plan ("idemac.2.crc").
 */

/*
 * Host end as a whole (jy_hend.c): starts, resets and ticks the PHY, the link
 * layer and the host agent of jy_host.c, and gives the testbench its DPI entry
 * points. Status names: link_down, link_up, phy_up, phy_state, phy_width,
 * in_reset, resets, "phy." with an hphy_get name, "host." with a host_get
 * name, and "link." or any other name for hlink_get.
 */
int64_t hend_get(const char *name);

#ifdef __cplusplus
extern "C" {
#endif
void jy_hend_reset(int in_reset);
void jy_hend_tick(int64_t cycle, const svBitVecVal *rx_words, int rx_lock, int sb_rx, svBitVecVal *tx_words,
                  int *sb_tx);
int jy_hend_link_down(void);
int64_t jy_hend_get(const char *name);
void jy_hlink_plan(const char *text);
int jy_hlink_ide_enable(int device_role);
int jy_hlink_ide_key(int bank, int slot, const svBitVecVal *key);
int jy_hlink_ide_start(int slot);
void jy_hlink_ide_set(const char *name, int64_t value);
int64_t jy_hlink_ide_get(const char *name);
#ifdef __cplusplus
}
#endif

#endif
