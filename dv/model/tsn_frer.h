#ifndef TSN_FRER_H
#define TSN_FRER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TSN_FRER_INSTANCES 1024
#define TSN_FRER_GENERATORS 1024
#define TSN_RTAG_TYPE 0xF1C1
#define TSN_RTAG_LAST_OFFSET 26

enum tsn_frer_algorithm { TSN_FRER_VECTOR = 0, TSN_FRER_MATCH = 1 };

enum tsn_frer_counter {
  TSN_FRER_PASSED = 0,
  TSN_FRER_DISCARDED = 1,
  TSN_FRER_OUT_OF_ORDER = 2,
  TSN_FRER_ROGUE = 3,
  TSN_FRER_LOST = 4,
  TSN_FRER_TAGLESS = 5,
  TSN_FRER_RESETS = 6,
  TSN_FRER_LATENT_RESETS = 7,
  TSN_FRER_NUM_COUNTERS = 8
};

typedef struct {
  int enable;
  int algorithm;
  int history_length;
  int reset_msec;
  int take_no_sequence;
  int latent_enable;
  int latent_paths;
  int latent_difference;
  int latent_period_msec;
  int latent_reset_msec;
} tsn_frer_config_t;

void tsn_frer_reset(void);
void tsn_frer_configure(int instance, const tsn_frer_config_t *config);
/* one copy at the instance: returns 1 when it passes, seq < 0 for a copy without an R-TAG */
int tsn_frer_recover(int instance, int seq);
/* one millisecond of the timer walk; returns the number of latent-error faults raised */
int tsn_frer_tick(void);
uint32_t tsn_frer_counter(int instance, int which);
int tsn_frer_latent_faults(int instance);
int tsn_frer_take_any(int instance);

/* sequence generation */
int tsn_frer_generate(int generator);
void tsn_frer_generator_set(int generator, int next);
int tsn_frer_generator_next(int generator);

/* R-TAG insertion after the outer VLAN tag and removal with padding to 64 bytes; both return
   the new length with a new FCS, or -1 */
int tsn_rtag_insert(uint8_t *frame, int len, int seq);
int tsn_rtag_remove(uint8_t *frame, int len, int *seq);

#ifdef __cplusplus
}
#endif

#endif
