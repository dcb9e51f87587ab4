#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsn_frer.h"
#include "tsn_model.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                        \
  do {                                          \
    checks++;                                   \
    if (!(cond)) {                              \
      failures++;                               \
      printf("FAIL line %d: ", __LINE__);       \
      printf(__VA_ARGS__);                      \
      printf("\n");                             \
    }                                           \
  } while (0)

#define ALL_PORTS ((1u << TSN_NUM_PORTS) - 1)

static int frame(uint8_t *b, uint64_t da, uint64_t sa, int tag_tpid, int pcp, int vid, int len) {
  memset(b, 0, len);
  tsn_mac_put(b, da);
  tsn_mac_put(b + 6, sa);
  int off = 12;
  if (tag_tpid) {
    b[off++] = (uint8_t)(tag_tpid >> 8);
    b[off++] = (uint8_t)tag_tpid;
    b[off++] = (uint8_t)((pcp << 5) | (vid >> 8));
    b[off++] = (uint8_t)vid;
  }
  b[off++] = 0x88;
  b[off++] = 0xB5;
  for (int i = off; i < len - 4; i++) b[i] = (uint8_t)(i * 7);
  tsn_fcs_append(b, len - 4);
  return len;
}

static void test_crc(void) {
  const char *s = "123456789";
  CHECK(tsn_crc32((const uint8_t *)s, 9) == 0xCBF43926u, "crc32 check value");
  uint8_t b[64];
  frame(b, 1, 2, 0, 0, 0, 64);
  CHECK(tsn_fcs_ok(b, 64), "appended fcs");
  b[20] ^= 1;
  CHECK(!tsn_fcs_ok(b, 64), "corrupted fcs");
}

static void test_forwarding(void) {
  uint8_t b[2048], e[2048];
  int drop, tclass;
  uint32_t mask;
  uint64_t a = 0x020000000101ull, c = 0x020000000202ull;
  tsn_model_reset();

  /* unknown unicast floods, learning */
  frame(b, c, a, 0, 0, 0, 100);
  int id = tsn_model_rx(1, b, 100, 0, 1000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_NONE && mask == (ALL_PORTS & ~2u), "flood mask %x", mask);
  CHECK(tsn_model_expected(id, 5, e) == 100 && !memcmp(e, b, 100), "unaware bytes unchanged");
  CHECK(tsn_model_fdb_lookup(a, 0, 1050) == -1, "learning settles");
  CHECK(tsn_model_fdb_lookup(a, 0, 1200) == 2, "learned port 1");

  frame(b, a, c, 0, 0, 0, 100);
  tsn_model_rx(2, b, 100, 0, 1050, &drop, &mask, &tclass);
  CHECK(tsn_model_ambiguous() == 1, "lookup within 100 ns is ambiguous");
  tsn_model_rx(2, b, 100, 0, 1300, &drop, &mask, &tclass);
  CHECK(mask == 2u, "unicast to learned port, mask %x", mask);

  /* move */
  frame(b, c, a, 0, 0, 0, 100);
  tsn_model_rx(3, b, 100, 0, 2000, &drop, &mask, &tclass);
  CHECK(tsn_model_fdb_lookup(a, 0, 2200) == 8, "moved to port 3");

  /* to own port: filtered */
  frame(b, a, c, 0, 0, 0, 100);
  tsn_model_rx(3, b, 100, 0, 3000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER && mask == 0, "own port filtered");
  CHECK(tsn_model_counter(3, TSN_CNT_RX_FILTER) == 1, "filter counted");

  /* static entry never learned over */
  tsn_model_fdb_static(0x020000000999ull, 0, 1u << 7);
  frame(b, c, 0x020000000999ull, 0, 0, 0, 100);
  tsn_model_rx(4, b, 100, 0, 4000, &drop, &mask, &tclass);
  CHECK(tsn_model_fdb_lookup(0x020000000999ull, 0, 5000) == 0x80, "static unchanged");

  /* multicast group and unknown multicast */
  tsn_model_fdb_static(0x01005E000001ull, 0, 0x0F0);
  frame(b, 0x01005E000001ull, c, 0, 0, 0, 80);
  tsn_model_rx(4, b, 80, 0, 6000, &drop, &mask, &tclass);
  CHECK(mask == 0x0E0, "group mask less ingress %x", mask);
  frame(b, 0x01005E000002ull, c, 0, 0, 0, 80);
  tsn_model_rx(4, b, 80, 0, 6100, &drop, &mask, &tclass);
  CHECK(mask == (ALL_PORTS & ~0x10u), "unknown multicast floods %x", mask);

  /* receive drops */
  frame(b, c, a, 0, 0, 0, 63);
  tsn_model_rx(0, b, 63, 0, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_LENGTH, "runt");
  frame(b, c, a, 0, 0, 0, 1523);
  tsn_model_rx(0, b, 1523, 0, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_LENGTH, "1523");
  frame(b, c, a, 0, 0, 0, 1522);
  tsn_model_rx(0, b, 1522, 0, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_NONE, "1522 passes");
  tsn_model_rx(0, b, 1536, TSN_RXF_CUT, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_CUT, "cut");
  frame(b, c, a, 0, 0, 0, 200);
  b[199] ^= 0x80;
  tsn_model_rx(0, b, 200, 0, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FCS, "fcs");
  frame(b, c, a, 0, 0, 0, 200);
  tsn_model_rx(0, b, 200, TSN_RXF_ERROR, 7000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_RX_ERROR, "rx error");
  CHECK(tsn_model_counter(0, TSN_CNT_RX_LENGTH) == 2 && tsn_model_counter(0, TSN_CNT_RX_CUT) == 1 &&
            tsn_model_counter(0, TSN_CNT_RX_FCS) == 1 && tsn_model_counter(0, TSN_CNT_RX_ERROR) == 1,
        "drop counters");

  /* disabled and link down ports */
  tsn_model_set_port(6, 0, 1, 0, 1, 0);
  tsn_model_set_link(9, 0);
  frame(b, 0xFFFFFFFFFFFFull, a, 0, 0, 0, 64);
  tsn_model_rx(0, b, 64, 0, 8000, &drop, &mask, &tclass);
  CHECK(mask == (ALL_PORTS & ~(1u | 0x40u | 0x200u)), "broadcast flood %x", mask);
  tsn_model_rx(6, b, 64, 0, 8000, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER, "disabled ingress");

  /* class */
  tsn_model_set_pcp_class(5, 2);
  frame(b, 0xFFFFFFFFFFFFull, a, 0x8100, 5, 0, 64);
  tsn_model_rx(0, b, 64, 0, 9000, &drop, &mask, &tclass);
  CHECK(tclass == 2, "pcp to class");
  tsn_model_set_port(0, 1, 1, 0, 1, 5);
  frame(b, 0xFFFFFFFFFFFFull, a, 0, 0, 0, 64);
  tsn_model_rx(0, b, 64, 0, 9000, &drop, &mask, &tclass);
  CHECK(tclass == 2, "default pcp to class");
}

static void test_vlan(void) {
  uint8_t b[2048], e[2048];
  int drop, tclass;
  uint32_t mask;
  uint64_t a = 0x020000000101ull;
  tsn_model_reset();
  tsn_model_set_vlan_aware(1);
  tsn_model_set_vlan(10, 1, 0x00F, 0x003);
  tsn_model_set_port(0, 1, 1, 1, 10, 3);
  tsn_model_set_port(4, 1, 1, 1, 10, 0);

  /* untagged in on port 0: vid 10, tagged out on 2 and 3, untagged on 1 */
  frame(b, 0xFFFFFFFFFFFFull, a, 0, 0, 0, 64);
  int id = tsn_model_rx(0, b, 64, 0, 100, &drop, &mask, &tclass);
  CHECK(mask == 0x00E, "member set %x", mask);
  CHECK(tsn_model_expected(id, 1, e) == 64 && !memcmp(e, b, 64), "untag port unchanged");
  int n = tsn_model_expected(id, 2, e);
  CHECK(n == 68 && e[12] == 0x81 && e[13] == 0 && e[14] == 0x60 && e[15] == 10 &&
            !memcmp(e + 16, b + 12, 48) && tsn_fcs_ok(e, 68),
        "tag inserted");

  /* tagged 64 in: stripped and padded on port 1 */
  frame(b, 0xFFFFFFFFFFFFull, a, 0x8100, 6, 10, 64);
  id = tsn_model_rx(2, b, 64, 0, 200, &drop, &mask, &tclass);
  CHECK(mask == 0x00B, "tagged member set %x", mask);
  n = tsn_model_expected(id, 1, e);
  CHECK(n == 64 && !memcmp(e + 12, b + 16, 44) && e[56] == 0 && e[59] == 0 && tsn_fcs_ok(e, 64),
        "strip and pad");
  CHECK(tsn_model_expected(id, 3, e) == 64 && !memcmp(e, b, 64), "tag kept");

  /* 0x88a8 outer tag with an inner tag */
  uint8_t d[100];
  frame(d, 0xFFFFFFFFFFFFull, a, 0x88A8, 1, 10, 100);
  d[16] = 0x81;
  d[17] = 0x00;
  d[18] = 0x00;
  d[19] = 0x05;
  tsn_fcs_append(d, 96);
  tsn_parse_t p;
  tsn_parse(d, 100, &p);
  CHECK(p.tags == 2 && p.vid[0] == 10 && p.vid[1] == 5 && p.tpid[0] == 0x88A8, "double tag parse");
  id = tsn_model_rx(2, d, 100, 0, 300, &drop, &mask, &tclass);
  n = tsn_model_expected(id, 0, e);
  CHECK(n == 96 && e[12] == 0x81 && e[15] == 5 && tsn_fcs_ok(e, 96), "outer tag stripped");

  /* ingress filter */
  frame(b, 0xFFFFFFFFFFFFull, a, 0x8100, 0, 20, 64);
  tsn_model_rx(4, b, 64, 0, 400, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER, "ingress filter");
  /* invalid vid without ingress filter: no members */
  tsn_model_rx(5, b, 64, 0, 400, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER && mask == 0, "invalid vid");
}

static void test_aging(void) {
  uint8_t b[128];
  int drop, tclass;
  uint32_t mask;
  uint64_t a = 0x020000000101ull;
  tsn_model_reset();
  tsn_model_set_aging(1, 10);
  double sweep = 1024 * 10 * TSN_CORE_PERIOD_NS;
  frame(b, 0xFFFFFFFFFFFFull, a, 0, 0, 0, 64);
  tsn_model_rx(1, b, 64, 0, 0, &drop, &mask, &tclass);
  CHECK(tsn_model_fdb_lookup(a, 0, 0.9 * sweep) == 2, "young entry");
  CHECK(tsn_model_fdb_lookup(a, 0, 1.5 * sweep) == -1, "aging window");
  tsn_model_rx(1, b, 64, 0, 1.5 * sweep, &drop, &mask, &tclass);
  CHECK(tsn_model_fdb_lookup(a, 0, 2.4 * sweep) == 2, "refreshed");
  CHECK(tsn_model_fdb_lookup(a, 0, 3.6 * sweep) == 0, "aged out");
  CHECK(tsn_model_fdb_count() == 0, "removed");
}

static void test_scoreboard(void) {
  uint8_t b[4][256];
  char msg[256];
  int drop, tclass, ids[4];
  uint32_t mask;
  tsn_model_reset();
  tsn_model_fdb_static(0x020000000500ull, 0, 1u << 5);
  for (int k = 0; k < 4; k++) {
    frame(b[k], 0x020000000500ull, 0x020000000100ull + k, 0, 0, 0, 100 + k);
    ids[k] = tsn_model_rx(k < 2 ? 1 : 2, b[k], 100 + k, 0, 100 * k, &drop, &mask, &tclass);
  }
  CHECK(tsn_model_pending(5) == 4, "pending 4");
  /* different ingress ports may interleave */
  CHECK(tsn_model_tx(5, b[2], 102, 0, 1000, msg, 256) == TSN_MATCH_OK, "%s", msg);
  CHECK(tsn_model_tx(5, b[1], 101, 0, 1000, msg, 256) == TSN_MATCH_ORDER, "order detected");
  CHECK(tsn_model_tx(5, b[1], 101, 0, 1000, msg, 256) == TSN_MATCH_DUPLICATE, "duplicate detected");
  CHECK(tsn_model_tx(5, b[0], 100, 0, 1000, msg, 256) == TSN_MATCH_OK, "%s", msg);
  CHECK(tsn_model_tx(3, b[3], 103, 0, 1000, msg, 256) == TSN_MATCH_UNEXPECTED, "wrong port");
  CHECK(tsn_model_pending(5) == 1, "one left");
  tsn_model_release_port(5);
  CHECK(tsn_model_pending(5) == 0, "released");
  (void)ids;

  /* stale after core reset */
  tsn_model_reset();
  frame(b[0], 0xFFFFFFFFFFFFull, 0x020000000100ull, 0, 0, 0, 64);
  tsn_model_rx(1, b[0], 64, 0, 0, &drop, &mask, &tclass);
  tsn_model_core_reset();
  CHECK(tsn_model_pending_all() == 0, "optional after reset");
  CHECK(tsn_model_tx(4, b[0], 64, 0, 1000, msg, 256) == TSN_MATCH_STALE, "stale detected");

  /* forbidden frames and ports */
  tsn_model_reset();
  frame(b[0], 0xFFFFFFFFFFFFull, 0x020000000100ull, 0, 0, 0, 64);
  tsn_model_rx(1, b[0], 64, TSN_RXF_FORBIDDEN, 0, &drop, &mask, &tclass);
  CHECK(mask == 0 && tsn_model_pending_all() == 0 && tsn_model_fdb_count() == 0, "forbidden frame");
  CHECK(tsn_model_tx(4, b[0], 64, 0, 1000, msg, 256) == TSN_MATCH_FORBIDDEN, "forbidden sent");
  frame(b[1], 0xFFFFFFFFFFFFull, 0x020000000100ull, 0, 0, 0, 65);
  tsn_model_rx(1, b[1], 65, 0, 0, &drop, &mask, &tclass);
  CHECK(tsn_model_oldest_pending(3) == 0 && tsn_model_pending(3) == 1, "oldest pending");
  tsn_model_forbid_port(3);
  CHECK(tsn_model_pending(3) == 0 && tsn_model_oldest_pending(3) < 0, "forbidden port");
  CHECK(tsn_model_tx(3, b[1], 65, 0, 1000, msg, 256) == TSN_MATCH_FORBIDDEN, "released copy sent");
  CHECK(tsn_model_tx(2, b[1], 65, 0, 1000, msg, 256) == TSN_MATCH_OK, "other port unaffected");
  tsn_model_set_optional_mask(1u << 2);
  tsn_model_rx(1, b[0], 64, 0, 0, &drop, &mask, &tclass);
  tsn_model_set_optional_mask(0);
  CHECK(tsn_model_pending(2) == 0 && tsn_model_pending(3) == 1, "optional mask");
}

static void test_fail_safe(void) {
  uint8_t b[128];
  int drop, tclass;
  uint32_t mask;
  uint64_t marked = 0x020000005A01ull, plain = 0x020000005A02ull, source = 0x020000000177ull;
  tsn_model_reset();
  tsn_model_stream_null(marked, 0, 517);
  tsn_model_stream_null(plain, 0, 9);
  tsn_model_fail_safe_mark(517, 1);
  tsn_model_set_fail_safe(1);
  frame(b, marked, source, 0, 0, 0, 64);
  tsn_model_rx(1, b, 64, 0, 0, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_NONE && mask == (ALL_PORTS & ~2u), "marked stream forwarded");
  frame(b, plain, source + 1, 0, 0, 0, 64);
  tsn_model_rx(3, b, 64, 0, 100, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER && mask == 0, "unmarked stream dropped");
  CHECK(tsn_model_fdb_lookup(source + 1, 0, 1000) == 1 << 3, "learned before the drop");
  frame(b, 0x020000005A03ull, source, 0, 0, 0, 64);
  tsn_model_rx(1, b, 64, 0, 200, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER && mask == 0, "frame without a stream dropped");
  CHECK(tsn_model_counter(1, TSN_CNT_RX_FILTER) == 1 && tsn_model_counter(3, TSN_CNT_RX_FILTER) == 1,
        "counted as filtered");
  frame(b, marked, source, 0x8100, 0, 5, 68);
  tsn_model_rx(1, b, 68, 0, 300, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_FILTER, "tagged frame matches its own VID");
  tsn_model_set_fail_safe(0);
  frame(b, source + 1, source, 0, 0, 0, 64);
  tsn_model_rx(1, b, 64, 0, 400, &drop, &mask, &tclass);
  CHECK(drop == TSN_DROP_NONE && mask == 1u << 3, "forwarded after fail-safe");
}

static int has_rtag(const uint8_t *b, int at, int seq) {
  return b[at] == 0xF1 && b[at + 1] == 0xC1 && b[at + 2] == 0 && b[at + 3] == 0 &&
         b[at + 4] == (uint8_t)(seq >> 8) && b[at + 5] == (uint8_t)seq;
}

static void test_rtag_rule(void) {
  uint8_t b[2048], e[2048];
  int drop, tclass, n, id;
  uint32_t mask;
  uint64_t source = 0x025A00000001ull, other = 0x025A00000002ull, dest = 0x025D00000002ull;
  tsn_model_reset();
  tsn_frer_reset();
  tsn_model_fdb_static(dest, 0, 0x00Eu);
  tsn_model_stream_source(source, 0, 40);
  tsn_model_stream_source(other, 0, 41);
  tsn_model_frer_generate(40, 1);
  tsn_frer_generator_set(40, 65535);
  tsn_model_set_rtag_rule(1, TSN_RTAG_KEEP);
  tsn_model_set_rtag_rule(2, TSN_RTAG_STRIP);
  tsn_model_set_rtag_rule(3, TSN_RTAG_INSERT);

  /* generated numbers through the wrap, inserted on port 3 only */
  for (int k = 0; k < 2; k++) {
    frame(b, dest, source, 0, 0, 0, 64);
    b[20] = (uint8_t)k;
    tsn_fcs_append(b, 60);
    id = tsn_model_rx(0, b, 64, 0, 100.0 * k, &drop, &mask, &tclass);
    CHECK(drop == TSN_DROP_NONE && mask == 0x00Eu, "generated frame forwarded");
    CHECK(tsn_model_expected(id, 1, e) == 64 && !memcmp(e, b, 64), "keep port unchanged");
    CHECK(tsn_model_expected(id, 2, e) == 64 && !memcmp(e, b, 64), "nothing to strip");
    n = tsn_model_expected(id, 3, e);
    CHECK(n == 70 && !memcmp(e, b, 12) && has_rtag(e, 12, k ? 0 : 65535) &&
              !memcmp(e + 18, b + 12, 48) && tsn_fcs_ok(e, n),
          "R-TAG inserted at byte 12 with number %d", k ? 0 : 65535);
    CHECK(tsn_model_frame_seq(id, 3) == (k ? 0 : 65535), "sequence number of the copy");
  }
  CHECK(tsn_frer_generator_next(40) == 1, "held number after the wrap");

  /* a frame with its own R-TAG keeps it and leaves the held number alone */
  frame(b, dest, source, 0, 0, 0, 64);
  memmove(b + 18, b + 12, 42);
  b[12] = 0xF1;
  b[13] = 0xC1;
  b[14] = 0;
  b[15] = 0;
  b[16] = 0x12;
  b[17] = 0x34;
  tsn_fcs_append(b, 60);
  id = tsn_model_rx(0, b, 64, 0, 300, &drop, &mask, &tclass);
  CHECK(tsn_frer_generator_next(40) == 1, "received R-TAG leaves the held number");
  CHECK(tsn_model_expected(id, 3, e) == 64 && !memcmp(e, b, 64), "no second R-TAG");
  CHECK(tsn_model_expected(id, 1, e) == 64 && !memcmp(e, b, 64), "received R-TAG kept");
  n = tsn_model_expected(id, 2, e);
  CHECK(n == 64 && !memcmp(e, b, 12) && !memcmp(e + 12, b + 18, 42) && e[54] == 0 && e[59] == 0 &&
            tsn_fcs_ok(e, n),
        "R-TAG stripped and padded to 64 bytes");
  CHECK(tsn_model_frame_seq(id, 2) == 0x1234, "received number");

  /* a stream without generation gets no number */
  frame(b, dest, other, 0, 0, 0, 100);
  id = tsn_model_rx(0, b, 100, 0, 400, &drop, &mask, &tclass);
  CHECK(tsn_model_expected(id, 3, e) == 100 && !memcmp(e, b, 100), "no number, no R-TAG");
  CHECK(tsn_model_frame_seq(id, 3) == -1, "no sequence number");

  /* after a VLAN tag that leaves with the frame, also one the port inserts */
  frame(b, dest, source, 0x8100, 3, 0, 100);
  id = tsn_model_rx(0, b, 100, 0, 500, &drop, &mask, &tclass);
  n = tsn_model_expected(id, 3, e);
  CHECK(n == 106 && !memcmp(e, b, 16) && has_rtag(e, 16, 1) && !memcmp(e + 22, b + 16, 80) &&
            tsn_fcs_ok(e, n),
        "R-TAG after the received tag");
  tsn_model_set_vlan_aware(1);
  tsn_model_set_vlan(1, 1, 0x00Fu, 0x004u);
  tsn_model_fdb_static(dest, 1, 0x00Eu);
  frame(b, dest, source, 0, 0, 0, 100);
  id = tsn_model_rx(0, b, 100, 0, 600, &drop, &mask, &tclass);
  n = tsn_model_expected(id, 3, e);
  CHECK(n == 110 && e[12] == 0x81 && e[15] == 1 && has_rtag(e, 16, 2) && !memcmp(e + 22, b + 12, 84) &&
            tsn_fcs_ok(e, n),
        "R-TAG after the tag the port inserts");
  n = tsn_model_expected(id, 1, e);
  CHECK(n == 104 && e[12] == 0x81 && !memcmp(e + 16, b + 12, 84), "tag only on the keep port");
  CHECK(tsn_frer_generator_next(40) == 3, "held number after four generated frames");
}

static void test_generator(void) {
  uint8_t b[2048];
  for (int pat = 0; pat < 3; pat++) {
    tsn_gen_init(7, pat, 4, 64, 1522);
    for (int i = 0; i < TSN_LINE_PORTS; i++) {
      double rs = 0, cs = 0;
      for (int j = 0; j < TSN_LINE_PORTS; j++) {
        rs += tsn_gen_rate(i, j);
        cs += tsn_gen_rate(j, i);
      }
      double want = i < TSN_NUM_XG ? 10.0 : 1.0;
      if (pat == 2 && i < TSN_NUM_XG) want = 0;
      CHECK(fabs(rs - want) < 1e-3 && fabs(cs - want) < 1e-3, "pattern %d port %d rates %f %f",
            pat, i, rs, cs);
      CHECK(tsn_gen_rate(i, i) == 0, "no self traffic");
    }
  }
  tsn_gen_init(3, TSN_PAT_HOTSPOT, 4, 64, 1522);
  CHECK(tsn_gen_rate(8, 0) > 0.99, "1G ports feed the hot port");
  double sent[TSN_LINE_PORTS] = {0}, total = 0;
  for (int k = 0; k < 20000; k++) {
    int n = tsn_gen_frame(3, b);
    CHECK(n >= 64 && n <= 1522 && tsn_fcs_ok(b, n), "generated frame %d", n);
    int d = b[4];
    CHECK(tsn_mac_get(b + 6) >> 8 == 0x0200000003ull, "sa pool");
    sent[d] += n + 20;
    total += n + 20;
    if (failures > 10) break;
  }
  for (int d = 0; d < TSN_LINE_PORTS; d++)
    CHECK(fabs(sent[d] / total - tsn_gen_rate(3, d) / 10.0) < 0.002, "share to %d %f %f", d,
          sent[d] / total, tsn_gen_rate(3, d) / 10.0);
}

static void test_pcap(void) {
  uint8_t b[2048], r[2048];
  const char *path = getenv("TSN_TEST_PCAP") ? getenv("TSN_TEST_PCAP") : "/tmp/tsn_model_test.pcap";
  int h = tsn_pcap_open_write(path);
  CHECK(h >= 0, "open write");
  for (int k = 0; k < 3; k++) {
    frame(b, 0xFFFFFFFFFFFFull, 0x020000000100ull, 0, 0, 0, 64 + 500 * k);
    tsn_pcap_write(h, b, 64 + 500 * k, 1000.0 * k);
  }
  tsn_pcap_close(h);
  h = tsn_pcap_open_read(path);
  CHECK(h >= 0, "open read");
  for (int k = 0; k < 3; k++) {
    frame(b, 0xFFFFFFFFFFFFull, 0x020000000100ull, 0, 0, 0, 64 + 500 * k);
    int n = tsn_pcap_next(h, r, sizeof(r));
    CHECK(n == 64 + 500 * k && !memcmp(r, b, n), "record %d", k);
  }
  CHECK(tsn_pcap_next(h, r, sizeof(r)) == 0, "end of file");
  tsn_pcap_close(h);
  CHECK(tsn_pcap_open_read("/nonexistent.pcap") < 0, "missing file");
}

int main(void) {
  test_crc();
  test_forwarding();
  test_vlan();
  test_aging();
  test_scoreboard();
  test_fail_safe();
  test_rtag_rule();
  test_generator();
  test_pcap();
  if (failures)
    printf("FAIL tsn_model_test: %d of %d checks failed\n", failures, checks);
  else
    printf("PASS tsn_model_test: %d checks\n", checks);
  return failures != 0;
}
