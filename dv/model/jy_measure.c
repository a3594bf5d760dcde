/* Jerycho-C2C reference model, latency and bandwidth figures */

#pragma GCC optimize("O2")

#include <stdlib.h>
#include "jy_model.h"

#define MAX_SAMPLES 65536

static struct {
  int64_t read_sent[MAX_TAGS];
  int64_t rx_arrival[MAX_TAGS];
  int64_t r_cycle[MAX_TAGS];
  int64_t *arrivals;
  size_t arrival_count;
  int64_t tx_worst;
  int64_t tx_samples;
  int64_t tx_last_word_worst;
  int64_t rx_worst;
  int64_t rx_samples;
  int64_t rx_bound;
  int64_t rx_bound_max;
  int64_t rx_allowed[MAX_TAGS];
  int64_t rx_excess;
  int64_t replay_worst;
  int64_t replay_samples;
  int64_t replay_side_worst[2];
  int64_t replay_side_samples[2];
  int beat256;
  int rx_beat[MAX_TAGS];
  int rx_late[MAX_TAGS];
  int64_t rx_beat_worst[4];
  int64_t rx_beat_samples[4];
  int64_t rx_late_worst;
  int64_t rx_late_samples;
  int64_t rx_late_beat_worst[4];
  int64_t rx_late_beat_samples[4];
  int64_t rx_skew_max;
} measure;

void measure_beat_message(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle, int beat);
void measure_rx_late(unsigned tag, int cycles);

/* Read data samples for the link encryption measures (jy_lanes_ide.c), where a test links them */
__attribute__((weak)) void lanes_ide_read(int64_t r_cycle, int64_t first_cycle);

/* A corrupted flit's replay reached the lanes this many cycles after the first copy */
void measure_replay(int side, int64_t first_last, int first_lane, int64_t replay_last, int replay_lane) {
  char first_name[32], replay_name[32];
  int64_t cycles;

  /* Both last words are timed where they reach the receiver, each on its own lane */
  snprintf(first_name, sizeof first_name, "skew_to_%s_%d", side ? "dev" : "far", first_lane);
  snprintf(replay_name, sizeof replay_name, "skew_to_%s_%d", side ? "dev" : "far", replay_lane);
  cycles = replay_last + model_setting(replay_name, 0) - first_last - model_setting(first_name, 0);
  model_note("measure: replay toward side %d's receiver after %lld cycles", !side, (long long)cycles);
  if (cycles > measure.replay_worst) measure.replay_worst = cycles;
  measure.replay_samples++;
  if (cycles > measure.replay_side_worst[side & 1]) measure.replay_side_worst[side & 1] = cycles;
  measure.replay_side_samples[side & 1]++;
}

void measure_read_sent(unsigned tag, int64_t cycle) { measure.read_sent[tag & 255] = cycle; }

/* Receive latency runs from the flit's arrival at the device to its AR */
void measure_axi_ar(unsigned id, int64_t cycle) {
  int64_t arrival = measure.rx_arrival[id & 255];
  if (arrival <= 0) return;
  if (cycle - arrival > measure.rx_worst) measure.rx_worst = cycle - arrival;
  if (cycle - arrival - measure.rx_allowed[id & 255] > measure.rx_excess) {
    measure.rx_excess = cycle - arrival - measure.rx_allowed[id & 255];
  }
  measure.rx_samples++;
  measure.rx_arrival[id & 255] = 0;
  if (measure.beat256) {
    int beat = measure.rx_beat[id & 255] & 3;

    /* Keep reads behind a corrected flit apart, so that they are compared with the error-free ones */
    if (measure.rx_late[id & 255]) {
      if (cycle - arrival > measure.rx_late_worst) measure.rx_late_worst = cycle - arrival;
      measure.rx_late_samples++;
      if (cycle - arrival > measure.rx_late_beat_worst[beat]) measure.rx_late_beat_worst[beat] = cycle - arrival;
      measure.rx_late_beat_samples[beat]++;
    } else {
      if (cycle - arrival > measure.rx_beat_worst[beat]) measure.rx_beat_worst[beat] = cycle - arrival;
      measure.rx_beat_samples[beat]++;
    }
  }
}

void measure_axi_r(unsigned id, int64_t cycle) { measure.r_cycle[id & 255] = cycle; }

void measure_read_data(unsigned tag, int64_t cycle) {
  (void)tag;
  if (!measure.arrivals) measure.arrivals = (int64_t *)calloc(MAX_SAMPLES, sizeof(int64_t));
  if (measure.arrival_count < MAX_SAMPLES) measure.arrivals[measure.arrival_count++] = cycle;
}

static int64_t lane_skew(int lane) {
  char name[32];
  snprintf(name, sizeof name, "skew_to_dev_%d", lane);
  return model_setting(name, 0);
}

/* A flit monitor found a message on a transmitter's lanes */
void measure_flit_message(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle, int last_lane) {
  unsigned tag = msg_tag(hdr);
  if (side == 0 && msg_cls(hdr) == CI_MEM_DATA + 1 && msg_op(hdr) == OP_RD_DATA) {
    int64_t latency = first_cycle - measure.r_cycle[tag];
    if (latency > measure.tx_worst) measure.tx_worst = latency;
    if (last_cycle - measure.r_cycle[tag] > measure.tx_last_word_worst) {
      measure.tx_last_word_worst = last_cycle - measure.r_cycle[tag];
    }
    measure.tx_samples++;
    if (lanes_ide_read) lanes_ide_read(measure.r_cycle[tag], first_cycle);
  } else if (side == 1 && msg_cls(hdr) == CI_MEM_REQ_RSP + 1 && msg_op(hdr) == OP_MEM_RD) {
    /* The flit's last word reaches the device on its own lane, and the deskew then holds that lane back to the
       latest one */
    int64_t skew_max = 0;
    for (int lane = 0; lane < 16; lane++) {
      if (lane_skew(lane) > skew_max) skew_max = lane_skew(lane);
    }
    measure.rx_arrival[tag] = last_cycle + model_setting("wire_cycles", 40) + lane_skew(last_lane);
    measure.rx_bound = 6 + skew_max - lane_skew(last_lane);
    if (measure.rx_bound > measure.rx_bound_max) measure.rx_bound_max = measure.rx_bound;
    measure.rx_allowed[tag] = measure.rx_bound;
  }
}

/* A message of a 256-byte flit. Every lane carries the flit's last word, so the receive latency runs from that
   word's arrival on an unskewed lane, and the bound adds the largest skew, which the deskew waits for. Beats
   leave the check one per cycle, so beat m is allowed 6 + m cycles, which is 9 for the last beat. */
void measure_beat_message(int side, uint64_t hdr, int64_t first_cycle, int64_t last_cycle, int beat) {
  unsigned tag = msg_tag(hdr);
  measure.beat256 = 1;
  if (side == 1 && msg_cls(hdr) == CI_MEM_REQ_RSP + 1 && msg_op(hdr) == OP_MEM_RD) {
    int64_t skew_max = 0;
    for (int lane = 0; lane < 16; lane++) {
      if (lane_skew(lane) > skew_max) skew_max = lane_skew(lane);
    }
    measure.rx_skew_max = skew_max;
    measure.rx_arrival[tag] = last_cycle + model_setting("wire_cycles", 40);
    measure.rx_bound = 6 + beat + skew_max;
    if (measure.rx_bound > measure.rx_bound_max) measure.rx_bound_max = measure.rx_bound;
    measure.rx_allowed[tag] = measure.rx_bound;
    measure.rx_beat[tag] = beat;
    measure.rx_late[tag] = 0;
  } else {
    measure_flit_message(side, hdr, first_cycle, last_cycle, 0);
  }
}

/* The flit of this read, or one ahead of it since the last control flit, was corrected */
void measure_rx_late(unsigned tag, int cycles) {
  if (measure.rx_late[tag & 255]) return;
  measure.rx_allowed[tag & 255] += cycles;
  measure.rx_late[tag & 255] = 1;
}

int measure_final(void) {
  int mode = (int)model_setting("measure", 0);
  int failed = 0;

  /* Read bandwidth over the middle of the stream */
  if (measure.arrival_count > 100) {
    size_t first = measure.arrival_count / 10;
    size_t last = measure.arrival_count - 1 - measure.arrival_count / 10;
    double lines_per_cycle = (double)(last - first) / (double)(measure.arrivals[last] - measure.arrivals[first]);
    double gigabytes = lines_per_cycle * 64.0 * 0.4;
    int pass = lines_per_cycle >= 0.684;
    if (mode == 1) {
      model_note("measure: read data %.3f lines per cycle (%.1f GB/s) over %zu lines, target 0.684 (17.5 GB/s): %s",
                 lines_per_cycle, gigabytes, last - first, pass ? "PASS" : "FAIL");
    } else {
      model_note("measure: read data %.3f lines per cycle (%.1f GB/s) over %zu lines in mixed traffic",
                 lines_per_cycle, gigabytes, last - first);
    }
    if (mode == 1 && !pass) {
      model_error("measure: read bandwidth %.3f lines per cycle is below 0.684", lines_per_cycle);
      failed = 1;
    }
  } else if (mode == 1) {
    model_error("measure: too few reads completed (%zu) to measure bandwidth", measure.arrival_count);
    failed = 1;
  }

  /* Idle latencies, from the flit monitors */
  if (mode == 2) {
    if (measure.tx_samples == 0) {
      model_error("measure: no read data flit decoded on the device lanes, transmit latency not measured");
      failed = 1;
    } else {
      int pass = measure.tx_worst <= 5;
      model_note("measure: transmit latency %lld cycles to the first lane word (%lld to the last) over %lld reads, "
                 "target 5: %s",
                 (long long)measure.tx_worst, (long long)measure.tx_last_word_worst, (long long)measure.tx_samples,
                 pass ? "PASS" : "FAIL");
      if (!pass) model_error("measure: transmit latency %lld cycles exceeds 5", (long long)measure.tx_worst), failed = 1;
    }
    if (measure.rx_samples == 0) {
      model_error("measure: no memory read flit decoded on the host lanes, receive latency not measured");
      failed = 1;
    } else {
      int pass = measure.rx_excess <= 0;
      model_note("measure: receive latency %lld cycles at most over %lld reads, each within %s (at most %lld): %s",
                 (long long)measure.rx_worst, (long long)measure.rx_samples,
                 measure.beat256 ? "the bound of its beat"
                                 : "6 plus the deskew of the lane carrying the flit's last word",
                 (long long)measure.rx_bound_max, pass ? "PASS" : "FAIL");
      if (!pass) {
        model_error("measure: receive latency exceeds %s by %lld cycles",
                    measure.beat256 ? "the bound of its beat" : "6 plus the deskew", (long long)measure.rx_excess);
        failed = 1;
      }
    }
  }
  if (mode == 2 && measure.beat256) {
    int64_t first_bound = 6 + measure.rx_skew_max;
    int64_t last_bound = 9 + measure.rx_skew_max;
    int first_pass = measure.rx_beat_worst[0] <= first_bound;
    int last_pass = measure.rx_beat_worst[1] <= first_bound + 1 && measure.rx_beat_worst[2] <= first_bound + 2
                    && measure.rx_beat_worst[3] <= last_bound;
    model_note("measure: 256-byte flits, last lane word to the first beat's messages %lld cycles over %lld reads, "
               "target %lld (6 plus the deskew): %s", (long long)measure.rx_beat_worst[0],
               (long long)measure.rx_beat_samples[0], (long long)first_bound, first_pass ? "PASS" : "FAIL");
    model_note("measure: 256-byte flits, last lane word to the last beat's messages %lld cycles over %lld reads "
               "(beats 1 and 2 %lld and %lld, targets 7 and 8 plus the deskew), target %lld (9 plus the deskew): %s",
               (long long)measure.rx_beat_worst[3], (long long)measure.rx_beat_samples[3],
               (long long)measure.rx_beat_worst[1], (long long)measure.rx_beat_worst[2], (long long)last_bound,
               last_pass ? "PASS" : "FAIL");
    /* Compare each beat of a corrected flit with the same beat of the error-free flits of this run */
    for (int beat = 0; beat < 4; beat++) {
      int64_t late = measure.rx_late_beat_worst[beat];
      int64_t clean = measure.rx_beat_worst[beat];
      int pass;
      if (measure.rx_late_beat_samples[beat] == 0) continue;
      pass = measure.rx_beat_samples[beat] != 0 && late <= clean + 2;
      model_note("measure: 256-byte flits, beat %d of corrected flits and those behind them %lld cycles at most over "
                 "%lld reads, error-free %lld over %lld reads, target 2 more than error-free: %s", beat,
                 (long long)late, (long long)measure.rx_late_beat_samples[beat], (long long)clean,
                 (long long)measure.rx_beat_samples[beat], pass ? "PASS" : "FAIL");
      if (measure.rx_beat_samples[beat] == 0) {
        model_error("measure: no error-free read reached beat %d, the corrected-flit latency has nothing to compare "
                    "with", beat);
        failed = 1;
      } else if (!pass) {
        model_error("measure: beat %d of a corrected flit took %lld cycles, more than 2 beyond the error-free %lld",
                    beat, (long long)late, (long long)clean);
        failed = 1;
      }
    }
    if (model_setting("expect_late_reads", 0) && measure.rx_late_samples == 0) {
      model_error("measure: no read arrived in a corrected flit, the corrected-flit latency was not measured");
      failed = 1;
    }
    if (model_setting("expect_beats", 0) && (measure.rx_beat_samples[0] == 0 || measure.rx_beat_samples[3] == 0)) {
      model_error("measure: reads reached the first beat %lld times and the last beat %lld times, the test needs both",
                  (long long)measure.rx_beat_samples[0], (long long)measure.rx_beat_samples[3]);
      failed = 1;
    }
  }
  /* Replay after one corrupted flit, against the round trip plus 20 cycles */
  if (mode == 3) {
    int64_t skew_max = 0;
    int64_t bound;
    for (int lane = 0; lane < 16; lane++) {
      if (lane_skew(lane) > skew_max) skew_max = lane_skew(lane);
    }
    bound = 2 * (model_setting("wire_cycles", 40) + 5 + 6 + skew_max) + 20;
    if (model_setting("lanes_flit256", 0)) bound = 2 * (model_setting("wire_cycles", 40) + 5 + 9 + skew_max) + 48;
    if (measure.replay_samples == 0) {
      model_error("measure: no corrupted flit was replayed, replay latency not measured");
      failed = 1;
    } else {
      int pass = measure.replay_worst <= bound;
      model_note("measure: replay latency %lld cycles at most over %lld corrupted flits, target %lld (round trip "
                 "plus %d): %s",
                 (long long)measure.replay_worst, (long long)measure.replay_samples, (long long)bound,
                 model_setting("lanes_flit256", 0) ? 48 : 20, pass ? "PASS" : "FAIL");
      model_note("measure: replays sent by the device reach the host end after at most %lld cycles (%lld flits), "
                 "replays sent by the host end reach the device after at most %lld cycles (%lld flits)",
                 (long long)measure.replay_side_worst[0], (long long)measure.replay_side_samples[0],
                 (long long)measure.replay_side_worst[1], (long long)measure.replay_side_samples[1]);
      if (!pass) {
        model_error("measure: replay latency %lld cycles exceeds %lld", (long long)measure.replay_worst,
                    (long long)bound);
        failed = 1;
      }
    }
  }
  return failed;
}
