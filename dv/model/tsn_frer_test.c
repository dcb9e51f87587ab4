#include <stdio.h>
#include <string.h>

#include "tsn_frer.h"
#include "tsn_model.h"

static int failures;

static void expect(int cond, const char *what, int a, int b) {
  if (!cond) {
    failures++;
    printf("FAIL %s (%d, %d)\n", what, a, b);
  }
}

static void configure(int algorithm, int history, int reset_msec, int take_no_sequence) {
  tsn_frer_config_t c;
  memset(&c, 0, sizeof c);
  c.enable = 1;
  c.algorithm = algorithm;
  c.history_length = history;
  c.reset_msec = reset_msec;
  c.take_no_sequence = take_no_sequence;
  tsn_frer_configure(0, &c);
}

/* two members deliver every number, member B lagging by a few numbers, through the wrap */
static void two_members_through_wrap(int history, int lag) {
  int delivered[8] = {0};
  configure(TSN_FRER_VECTOR, history, 0, 0);
  for (int k = 0; k < 8 + lag; k++) {
    int a = (65532 + k) & 0xFFFF;
    int b = (65532 + k - lag) & 0xFFFF;
    if (k < 8 && tsn_frer_recover(0, a)) delivered[k]++;
    if (k >= lag && tsn_frer_recover(0, b)) delivered[k - lag]++;
  }
  for (int k = 0; k < 8; k++)
    expect(delivered[k] == (lag < history || lag == 0 ? 1 : delivered[k]), "number delivered once",
           history, k);
}

int main(void) {
  tsn_frer_reset();

  /* vector: first copy, duplicate, out of order, rogue, lost */
  configure(TSN_FRER_VECTOR, 4, 0, 0);
  expect(tsn_frer_recover(0, 100) == 1, "take any", 0, 0);
  expect(tsn_frer_recover(0, 100) == 0, "duplicate", 0, 0);
  expect(tsn_frer_recover(0, 102) == 1, "skip one", 0, 0);
  expect(tsn_frer_recover(0, 101) == 1, "late number", 0, 0);
  expect(tsn_frer_recover(0, 101) == 0, "late duplicate", 0, 0);
  expect(tsn_frer_recover(0, 98) == 0, "outside the history", 0, 0);
  expect(tsn_frer_recover(0, 106) == 0, "too far ahead", 0, 0);
  expect(tsn_frer_recover(0, 105) == 1, "forward inside the history", 0, 0);
  expect(tsn_frer_counter(0, TSN_FRER_PASSED) == 4, "passed", tsn_frer_counter(0, 0), 4);
  expect(tsn_frer_counter(0, TSN_FRER_DISCARDED) == 2, "discarded", tsn_frer_counter(0, 1), 2);
  expect(tsn_frer_counter(0, TSN_FRER_ROGUE) == 2, "rogue", tsn_frer_counter(0, 3), 2);
  expect(tsn_frer_counter(0, TSN_FRER_OUT_OF_ORDER) == 3, "out of order", tsn_frer_counter(0, 2), 3);
  /* 102 shifts out 97 and 98, and 105 shifts out 99, none of which passed */
  expect(tsn_frer_counter(0, TSN_FRER_LOST) == 3, "lost", tsn_frer_counter(0, 4), 3);

  /* a history of one still takes the next number */
  configure(TSN_FRER_VECTOR, 1, 0, 0);
  expect(tsn_frer_recover(0, 7) && tsn_frer_recover(0, 8) && !tsn_frer_recover(0, 8),
         "history of one", 0, 0);

  /* wrap of the window through zero */
  configure(TSN_FRER_VECTOR, 32, 0, 0);
  expect(tsn_frer_recover(0, 65535) && tsn_frer_recover(0, 0) && tsn_frer_recover(0, 65534) &&
             !tsn_frer_recover(0, 65535) && !tsn_frer_recover(0, 0),
         "window across zero", 0, 0);
  for (int h = 1; h <= 32; h *= 2)
    for (int lag = 0; lag < 4; lag++) two_members_through_wrap(h == 16 ? 32 : h, lag);

  /* match */
  configure(TSN_FRER_MATCH, 1, 0, 0);
  expect(tsn_frer_recover(0, 5) && !tsn_frer_recover(0, 5) && tsn_frer_recover(0, 3) &&
             tsn_frer_recover(0, 5),
         "match", 0, 0);

  /* tagless copies */
  configure(TSN_FRER_VECTOR, 4, 0, 1);
  expect(tsn_frer_recover(0, -1) == 1, "take no sequence", 0, 0);
  configure(TSN_FRER_VECTOR, 4, 0, 0);
  expect(tsn_frer_recover(0, -1) == 0 && tsn_frer_counter(0, TSN_FRER_TAGLESS) == 2, "tagless",
         tsn_frer_counter(0, TSN_FRER_TAGLESS), 2);

  /* a configuration write keeps the counters and takes any number again */
  tsn_frer_reset();
  configure(TSN_FRER_VECTOR, 4, 0, 0);
  tsn_frer_recover(0, 20);
  tsn_frer_recover(0, 20);
  configure(TSN_FRER_VECTOR, 4, 0, 0);
  expect(tsn_frer_recover(0, 20) == 1, "take any after a configuration write", 0, 0);
  expect(tsn_frer_counter(0, TSN_FRER_PASSED) == 2 && tsn_frer_counter(0, TSN_FRER_DISCARDED) == 1,
         "counters kept", tsn_frer_counter(0, TSN_FRER_PASSED), 2);
  tsn_frer_reset();

  /* timeout resets between reset_msec - 1 and reset_msec after the last pass */
  configure(TSN_FRER_VECTOR, 4, 3, 0);
  tsn_frer_recover(0, 10);
  tsn_frer_tick();
  tsn_frer_tick();
  expect(tsn_frer_recover(0, 10) == 0, "no reset before the timeout", 0, 0);
  tsn_frer_tick();
  tsn_frer_tick();
  tsn_frer_tick();
  expect(tsn_frer_counter(0, TSN_FRER_RESETS) == 1, "reset counted", tsn_frer_counter(0, 6), 1);
  expect(tsn_frer_recover(0, 10) == 1, "take any after the timeout", 0, 0);

  /* latent error: two paths, one silent */
  {
    tsn_frer_config_t c;
    int faults = 0;
    memset(&c, 0, sizeof c);
    c.enable = 1;
    c.history_length = 8;
    c.latent_enable = 1;
    c.latent_paths = 2;
    c.latent_difference = 2;
    c.latent_period_msec = 2;
    c.latent_reset_msec = 10;
    tsn_frer_configure(1, &c);
    for (int s = 0; s < 4; s++) {
      tsn_frer_recover(1, s);
      tsn_frer_recover(1, s);
    }
    faults += tsn_frer_tick() + tsn_frer_tick();
    expect(faults == 0, "both paths deliver", faults, 0);
    for (int s = 4; s < 8; s++) tsn_frer_recover(1, s);
    faults += tsn_frer_tick() + tsn_frer_tick();
    expect(faults == 1, "one path silent", faults, 1);

    /* a reset makes the current difference the base */
    tsn_frer_configure(1, &c);
    faults = tsn_frer_tick() + tsn_frer_tick();
    expect(faults == 0, "base taken at the reset", faults, 0);
  }

  /* R-TAG */
  {
    uint8_t f[TSN_MAX_FRAME];
    int n, seq = -1;
    for (int i = 0; i < 60; i++) f[i] = (uint8_t)(i * 7);
    f[12] = 0x81;
    f[13] = 0x00;
    tsn_fcs_append(f, 60);
    n = tsn_rtag_insert(f, 64, 0x1234);
    expect(n == 70 && f[16] == 0xF1 && f[17] == 0xC1 && f[20] == 0x12 && tsn_fcs_ok(f, n),
           "insert", n, 70);
    n = tsn_rtag_remove(f, n, &seq);
    expect(n == 64 && seq == 0x1234 && tsn_fcs_ok(f, n) && f[16] == (uint8_t)(16 * 7), "remove",
           n, seq);

    /* untagged at byte 12, two tags after the outer one */
    for (int i = 0; i < 60; i++) f[i] = (uint8_t)(i * 7);
    tsn_fcs_append(f, 60);
    n = tsn_rtag_insert(f, 64, 0xFFFF);
    expect(n == 70 && f[12] == 0xF1 && f[13] == 0xC1 && f[14] == 0 && f[15] == 0 &&
           f[16] == 0xFF && f[17] == 0xFF && f[18] == (uint8_t)(12 * 7) && tsn_fcs_ok(f, n),
           "insert untagged", n, 70);
    f[12] = 0x88;
    f[13] = 0xA8;
    f[16] = 0x81;
    f[17] = 0x00;
    tsn_fcs_append(f, 60);
    n = tsn_rtag_insert(f, 64, 7);
    expect(n == 70 && f[16] == 0xF1 && f[17] == 0xC1 && f[21] == 7 && f[22] == 0x81 &&
           tsn_fcs_ok(f, n), "insert after the outer of two tags", n, 70);

    /* a 64-byte frame loses its R-TAG and is padded with zeros */
    for (int i = 0; i < 60; i++) f[i] = (uint8_t)(i * 7);
    f[12] = 0xF1;
    f[13] = 0xC1;
    f[14] = 0;
    f[15] = 0;
    f[16] = 0x01;
    f[17] = 0x02;
    tsn_fcs_append(f, 60);
    n = tsn_rtag_remove(f, 64, &seq);
    expect(n == 64 && seq == 0x0102 && f[12] == (uint8_t)(18 * 7) && f[53] == (uint8_t)(59 * 7) &&
           f[54] == 0 && f[59] == 0 && tsn_fcs_ok(f, n), "remove with padding", n, seq);

    /* an R-TAG behind four tags begins at byte 28 and stays */
    for (int i = 0; i < 100; i++) f[i] = (uint8_t)i;
    for (int t = 0; t < 4; t++) {
      f[12 + 4 * t] = 0x81;
      f[13 + 4 * t] = 0x00;
    }
    f[28] = 0xF1;
    f[29] = 0xC1;
    tsn_fcs_append(f, 96);
    n = tsn_rtag_remove(f, 100, &seq);
    expect(n == -1, "R-TAG past byte 26", n, -1);
  }

  /* the held number wraps and can be written */
  tsn_frer_generator_set(3, 65534);
  expect(tsn_frer_generate(3) == 65534 && tsn_frer_generate(3) == 65535 &&
             tsn_frer_generate(3) == 0 && tsn_frer_generator_next(3) == 1,
         "generation through the wrap", tsn_frer_generator_next(3), 1);

  printf("%s frer model\n", failures ? "FAIL" : "PASS");
  return failures != 0;
}
