/* Jerycho-C2C reference model, host end of the link */

#pragma GCC optimize("O2")

#include "jy_hend.h"

static struct {
  int started;
  int in_reset;
  int reset_pending;
  int64_t cycle;
  int64_t resets;
  int64_t ticks;
} hend = {0, 1, 1, 0, 0, 0};

static void hend_start(void) {
  hphy_start();
  hlink_start();
  hend.started = 1;
  hend.reset_pending = 0;
}

int64_t hend_get(const char *name) {
  if (strcmp(name, "link_down") == 0) return jy_hend_link_down();
  if (strcmp(name, "link_up") == 0) return !hend.in_reset && hlink_up();
  if (strcmp(name, "phy_up") == 0) return !hend.in_reset && hphy_up();
  if (strcmp(name, "phy_state") == 0) return hphy_state();
  if (strcmp(name, "phy_width") == 0) return hphy_width();
  if (strcmp(name, "in_reset") == 0) return hend.in_reset;
  if (strcmp(name, "resets") == 0) return hend.resets;
  if (strncmp(name, "phy.", 4) == 0) return hphy_get(name + 4);
  if (strncmp(name, "link.", 5) == 0) return hlink_get(name + 5);
  if (strncmp(name, "host.", 5) == 0) return host_get(name + 5);
  return hlink_get(name);
}

/* DPI entry points */
void jy_hend_reset(int in_reset) {
  if (in_reset && !hend.in_reset) {
    hend.resets++;
    model_note("hend: host end reset at cycle %lld", (long long)hend.cycle);
  }
  if (in_reset) hend.reset_pending = 1;
  hend.in_reset = in_reset != 0;
}

void jy_hend_tick(int64_t cycle, const svBitVecVal *rx_words, int rx_lock, int sb_rx, svBitVecVal *tx_words,
                  int *sb_tx) {
  uint32_t rx[HEND_MAX_LANES];
  uint32_t tx[HEND_MAX_LANES] = {0};
  hend.cycle = cycle;
  model_cycle = cycle;
  hend.in_reset = 0;
  if (!hend.started) hend_start();
  if (hend.reset_pending) {
    hphy_reset();
    hlink_reset();
    hend.reset_pending = 0;
  }
  for (int p = 0; p < HEND_MAX_LANES; p++) rx[p] = rx_words[p];
  hphy_tick(cycle, rx, (uint32_t)rx_lock, sb_rx & 1, tx, sb_tx);
  hlink_tick(cycle);
  jy_model_tick(cycle, hlink_up());
  for (int p = 0; p < HEND_MAX_LANES; p++) tx_words[p] = tx[p];
  hend.ticks++;
}

int hend_flit256(void) { return !hend.in_reset && hlink_flit256(); }

int jy_hend_link_down(void) { return hend.in_reset || !hlink_up(); }

int64_t jy_hend_get(const char *name) { return hend_get(name); }
