#include <string.h>

#include "tsn_frer.h"
#include "tsn_model.h"

typedef struct {
  tsn_frer_config_t config;
  int recov_seq;
  uint32_t history;
  int take_any;
  int remaining;
  int64_t latent_base;
  int latent_period_left;
  int latent_reset_left;
  int latent_faults;
  uint32_t counters[TSN_FRER_NUM_COUNTERS];
} frer_instance_t;

static frer_instance_t instances[TSN_FRER_INSTANCES];
static int generators[TSN_FRER_GENERATORS];

static int64_t latent_now(const frer_instance_t *s) {
  return (int64_t)s->counters[TSN_FRER_PASSED] * (s->config.latent_paths - 1) -
         (int64_t)s->counters[TSN_FRER_DISCARDED];
}

static void instance_clear(frer_instance_t *s) {
  s->take_any = 1;
  s->history = 0;
  s->recov_seq = 0;
  s->latent_base = latent_now(s);
  s->latent_period_left = s->config.latent_period_msec;
  s->latent_reset_left = s->config.latent_reset_msec;
}

void tsn_frer_reset(void) {
  memset(instances, 0, sizeof instances);
  memset(generators, 0, sizeof generators);
  for (int i = 0; i < TSN_FRER_INSTANCES; i++) instance_clear(&instances[i]);
}

void tsn_frer_configure(int instance, const tsn_frer_config_t *config) {
  frer_instance_t *s = &instances[instance];
  s->config = *config;
  if (s->config.history_length < 1) s->config.history_length = 1;
  if (s->config.history_length > 32) s->config.history_length = 32;
  /* a configuration write resets the instance and keeps its counters */
  instance_clear(s);
  s->remaining = 0;
  s->latent_faults = 0;
}


static int signed_delta(int seq, int recov_seq) {
  int d = (seq - recov_seq) & 0xFFFF;
  return d >= 0x8000 ? d - 0x10000 : d;
}

static int recover_vector(frer_instance_t *s, int seq) {
  int hist = s->config.history_length;
  int forward = hist > 2 ? hist : 2;
  int delta;
  uint32_t mask = hist >= 32 ? 0xFFFFFFFFu : ((1u << hist) - 1u);
  if (s->take_any) {
    s->recov_seq = seq;
    s->history = 1;
    s->take_any = 0;
    s->counters[TSN_FRER_PASSED]++;
    return 1;
  }
  delta = signed_delta(seq, s->recov_seq);
  if (delta <= -hist || delta >= forward) {
    s->counters[TSN_FRER_ROGUE]++;
    return 0;
  }
  if (delta <= 0) {
    if ((s->history >> -delta) & 1u) {
      s->counters[TSN_FRER_DISCARDED]++;
      return 0;
    }
    s->history |= 1u << -delta;
    s->counters[TSN_FRER_PASSED]++;
    s->counters[TSN_FRER_OUT_OF_ORDER]++;
    return 1;
  }
  /* bits shifted out of the history without a pass are lost */
  for (int k = 0; k < delta; k++) {
    int bit = hist - 1 - k;
    if (bit >= 0 && !((s->history >> bit) & 1u)) s->counters[TSN_FRER_LOST]++;
  }
  s->history = delta >= 32 ? 0 : (s->history << delta);
  s->history = (s->history | 1u) & mask;
  s->recov_seq = seq;
  s->counters[TSN_FRER_PASSED]++;
  if (delta != 1) s->counters[TSN_FRER_OUT_OF_ORDER]++;
  return 1;
}

static int recover_match(frer_instance_t *s, int seq) {
  int delta;
  if (s->take_any) {
    s->recov_seq = seq;
    s->take_any = 0;
    s->counters[TSN_FRER_PASSED]++;
    return 1;
  }
  delta = signed_delta(seq, s->recov_seq);
  if (delta == 0) {
    s->counters[TSN_FRER_DISCARDED]++;
    return 0;
  }
  s->recov_seq = seq;
  s->counters[TSN_FRER_PASSED]++;
  if (delta != 1) s->counters[TSN_FRER_OUT_OF_ORDER]++;
  return 1;
}

int tsn_frer_recover(int instance, int seq) {
  frer_instance_t *s = &instances[instance];
  int pass;
  if (!s->config.enable) return 1;
  if (seq < 0) {
    s->counters[TSN_FRER_TAGLESS]++;
    return s->config.take_no_sequence;
  }
  seq &= 0xFFFF;
  pass = s->config.algorithm == TSN_FRER_MATCH ? recover_match(s, seq) : recover_vector(s, seq);
  if (pass) s->remaining = s->config.reset_msec;
  return pass;
}

int tsn_frer_tick(void) {
  int faults = 0;
  for (int i = 0; i < TSN_FRER_INSTANCES; i++) {
    frer_instance_t *s = &instances[i];
    if (!s->config.enable) continue;
    if (s->config.reset_msec > 0 && s->remaining > 0 && --s->remaining == 0) {
      instance_clear(s);
      s->counters[TSN_FRER_RESETS]++;
    }
    if (!s->config.latent_enable) continue;
    if (s->config.latent_reset_msec > 0 && --s->latent_reset_left <= 0) {
      s->latent_reset_left = s->config.latent_reset_msec;
      s->latent_base = latent_now(s);
      s->counters[TSN_FRER_LATENT_RESETS]++;
    }
    if (s->config.latent_period_msec > 0 && --s->latent_period_left <= 0) {
      int64_t d = latent_now(s) - s->latent_base;
      s->latent_period_left = s->config.latent_period_msec;
      if (d > s->config.latent_difference || -d > s->config.latent_difference) {
        s->latent_faults++;
        faults++;
      }
    }
  }
  return faults;
}

uint32_t tsn_frer_counter(int instance, int which) { return instances[instance].counters[which]; }
int tsn_frer_latent_faults(int instance) { return instances[instance].latent_faults; }
int tsn_frer_take_any(int instance) { return instances[instance].take_any; }

int tsn_frer_generate(int generator) {
  int seq = generators[generator];
  generators[generator] = (seq + 1) & 0xFFFF;
  return seq;
}

void tsn_frer_generator_set(int generator, int next) { generators[generator] = next & 0xFFFF; }
int tsn_frer_generator_next(int generator) { return generators[generator]; }

static int is_vlan_tag(const uint8_t *b) {
  return (b[0] == 0x81 && b[1] == 0x00) || (b[0] == 0x88 && b[1] == 0xA8);
}

static int tag_offset(const uint8_t *frame, int len) {
  int off = 12;
  while (off + 4 <= len && is_vlan_tag(frame + off)) off += 4;
  return off;
}

/* after the outer VLAN tag, so a frame with two tags gets it between them */
int tsn_rtag_insert(uint8_t *frame, int len, int seq) {
  int off = len >= 18 && is_vlan_tag(frame + 12) ? 16 : 12;
  if (len < off + 4 || len + 6 > TSN_MAX_FRAME) return -1;
  memmove(frame + off + 6, frame + off, (size_t)(len - 4 - off));
  frame[off] = TSN_RTAG_TYPE >> 8;
  frame[off + 1] = TSN_RTAG_TYPE & 0xFF;
  frame[off + 2] = 0;
  frame[off + 3] = 0;
  frame[off + 4] = (uint8_t)(seq >> 8);
  frame[off + 5] = (uint8_t)seq;
  tsn_fcs_append(frame, len + 2);
  return len + 6;
}

/* only an R-TAG that begins at bytes 12 to 26 is removed, and a short result is padded */
int tsn_rtag_remove(uint8_t *frame, int len, int *seq) {
  int off = tag_offset(frame, len);
  int n = len - 10;
  if (off > TSN_RTAG_LAST_OFFSET || off + 10 > len || frame[off] != (TSN_RTAG_TYPE >> 8) ||
      frame[off + 1] != (TSN_RTAG_TYPE & 0xFF))
    return -1;
  *seq = (frame[off + 4] << 8) | frame[off + 5];
  memmove(frame + off, frame + off + 6, (size_t)(len - 10 - off));
  while (n < 60) frame[n++] = 0;
  tsn_fcs_append(frame, n);
  return n + 4;
}
