#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "tsn_model.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define RATE_WIRE_EXTRA 20 /* start, preamble and SFD, plus the 12-byte average gap */
#define RATE_MIN_WIRE (64 + RATE_WIRE_EXTRA)
#define RATE_MAX_WIRE (1522 + RATE_WIRE_EXTRA)
#define RATE_BURST_XG 8000
#define RATE_BURST_G 4000

static struct {
  uint32_t seed;
  int pattern;
  uint32_t mask;
  int burst[TSN_LINE_PORTS];
  int left[TSN_LINE_PORTS];
  int sent[TSN_LINE_PORTS];
  uint64_t state[TSN_LINE_PORTS];
} r;

static uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xFF51AFD7ED558CCDull;
  x ^= x >> 33;
  x *= 0xC4CEB9FE1A85EC53ull;
  x ^= x >> 33;
  return x;
}

static uint32_t port_rand(int port) {
  r.state[port] = mix(r.state[port] + 0x9E3779B97F4A7C15ull);
  return (uint32_t)(r.state[port] >> 16);
}

static int group_of(int port) { return port < TSN_NUM_XG ? 0 : 1; }

static int burst_bytes(int port) { return port < TSN_NUM_XG ? RATE_BURST_XG : RATE_BURST_G; }

/* The ports of a rate group send in bursts of equal wire length, and in each burst the sources map
   onto the destinations as a permutation without fixed points. Every egress then receives exactly
   its line rate, so an idle egress wire can only come from the switch. */
static int burst_dest(int port, int burst) {
  int group = group_of(port);
  int members[TSN_LINE_PORTS];
  int perm[TSN_LINE_PORTS];
  int n = 0;
  for (int p = 0; p < TSN_LINE_PORTS; p++)
    if (((r.mask >> p) & 1) && group_of(p) == group) members[n++] = p;
  if (n < 2) return -1;
  uint64_t h = mix(((uint64_t)r.seed << 32) ^ ((uint64_t)burst << 2) ^ (uint64_t)group);
  int hot = r.pattern == TSN_PAT_HOTSPOT && (h & 1);
  if (hot) {
    /* every output takes this burst from its neighbour */
    for (int i = 0; i < n; i++) perm[i] = (i + 1) % n;
  } else {
    int fixed;
    do {
      for (int i = 0; i < n; i++) perm[i] = i;
      for (int i = n - 1; i > 0; i--) {
        h = mix(h + 1);
        int j = (int)(h % (uint64_t)(i + 1));
        int t = perm[i];
        perm[i] = perm[j];
        perm[j] = t;
      }
      fixed = 0;
      for (int i = 0; i < n; i++) fixed |= perm[i] == i;
      h = mix(h + 7);
    } while (fixed);
  }
  for (int i = 0; i < n; i++)
    if (members[i] == port) return members[perm[i]];
  return -1;
}

/* Mixed speeds. Every burst lasts 12.8 us on every port (16,000 wire bytes at 10G, 1,600 at 1G),
   and each port takes one role of the plan below, drawn anew for every burst. The plan crosses
   the speeds in both directions and replicates four of its sixteen streams to two ports, and every
   egress role receives exactly its line rate. Sources left with spare time idle. */
#define MIXED_BURST_XG 16000
#define MIXED_BURST_G 1600
#define MIXED_ROLES_XG 8
#define MIXED_ROLES_G 4
#define MIXED_MAX_PARTS 3

enum { PART_END = 0, PART_UNICAST, PART_PAIR, PART_IDLE };

typedef struct {
  int kind;
  int gig;  /* destination roles are 1G roles */
  int role_a;
  int role_b;
  int bytes;
} part_t;

static const part_t mixed_plan[MIXED_ROLES_XG + MIXED_ROLES_G][MIXED_MAX_PARTS] = {
    {{PART_PAIR, 0, 4, 5, 8000}, {PART_UNICAST, 0, 4, 0, 8000}},
    {{PART_UNICAST, 0, 5, 0, 8000}, {PART_IDLE, 0, 0, 0, 8000}},
    {{PART_PAIR, 0, 6, 7, 8000}, {PART_UNICAST, 0, 6, 0, 8000}},
    {{PART_UNICAST, 0, 7, 0, 8000}, {PART_IDLE, 0, 0, 0, 8000}},
    {{PART_PAIR, 1, 0, 1, 1600}, {PART_UNICAST, 0, 0, 0, 14400}},
    {{PART_UNICAST, 0, 1, 0, 14400}, {PART_IDLE, 0, 0, 0, 1600}},
    {{PART_PAIR, 1, 2, 3, 1600}, {PART_UNICAST, 0, 2, 0, 14400}},
    {{PART_UNICAST, 0, 3, 0, 14400}, {PART_IDLE, 0, 0, 0, 1600}},
    {{PART_UNICAST, 0, 0, 0, 1600}},
    {{PART_UNICAST, 0, 1, 0, 1600}},
    {{PART_UNICAST, 0, 2, 0, 1600}},
    {{PART_UNICAST, 0, 3, 0, 1600}},
};

static struct {
  int part[TSN_LINE_PORTS];
  int left[TSN_LINE_PORTS];
  int idle_after[TSN_LINE_PORTS];
  part_t parts[TSN_LINE_PORTS][MIXED_MAX_PARTS];
} mx;

/* ports of each role in a burst */
static void mixed_roles(int burst, int *xg, int *g) {
  uint64_t h = mix(((uint64_t)r.seed << 32) ^ ((uint64_t)burst << 4) ^ 0x5Aull);
  for (int i = 0; i < MIXED_ROLES_XG; i++) xg[i] = i;
  for (int i = 0; i < MIXED_ROLES_G; i++) g[i] = TSN_NUM_XG + i;
  for (int i = MIXED_ROLES_XG - 1; i > 0; i--) {
    h = mix(h + 1);
    int j = (int)(h % (uint64_t)(i + 1));
    int t = xg[i];
    xg[i] = xg[j];
    xg[j] = t;
  }
  for (int i = MIXED_ROLES_G - 1; i > 0; i--) {
    h = mix(h + 1);
    int j = (int)(h % (uint64_t)(i + 1));
    int t = g[i];
    g[i] = g[j];
    g[j] = t;
  }
}

/* The first burst gives every egress a standing backlog, so that the merge of a 10G source with a
   1G trickle never finds the egress empty: unicast to a 10G role also goes to its neighbour
   role (0 and 1, 2 and 3, and so on), and the pairs to the 1G roles are twice as long. */
static void mixed_load(int port, int burst) {
  int xg[MIXED_ROLES_XG], g[MIXED_ROLES_G];
  int role = -1;
  mixed_roles(burst, xg, g);
  for (int i = 0; i < MIXED_ROLES_XG; i++)
    if (xg[i] == port) role = i;
  for (int i = 0; i < MIXED_ROLES_G; i++)
    if (g[i] == port) role = MIXED_ROLES_XG + i;
  for (int k = 0; k < MIXED_MAX_PARTS; k++) {
    part_t p = mixed_plan[role][k];
    if (burst == 0 && p.kind == PART_UNICAST && !p.gig) {
      p.kind = PART_PAIR;
      p.role_b = p.role_a ^ 1;
    }
    if (burst == 0 && role >= 4 && role < MIXED_ROLES_XG && k < 2 && mixed_plan[role][0].gig)
      p.bytes = k == 0 ? 3200 : 12800;
    /* roles become ports here, so that a pair is named by its two ports */
    if (p.kind == PART_UNICAST || p.kind == PART_PAIR) {
      p.role_a = p.gig ? g[p.role_a] : xg[p.role_a];
      p.role_b = p.kind == PART_PAIR ? (p.gig ? g[p.role_b] : xg[p.role_b]) : -1;
    }
    mx.parts[port][k] = p;
  }
  mx.part[port] = 0;
  mx.left[port] = mx.parts[port][0].bytes;
}

int tsn_rate_pair_id(int a, int b) {
  int lo = a < b ? a : b;
  int hi = a < b ? b : a;
  if (hi < TSN_NUM_XG) return lo * TSN_NUM_XG + hi;
  if (lo >= TSN_NUM_XG) return 64 + (lo - TSN_NUM_XG) * TSN_NUM_G + (hi - TSN_NUM_XG);
  return -1;
}

uint32_t tsn_rate_pair_mask(int id) {
  for (int a = 0; a < TSN_LINE_PORTS; a++)
    for (int b = a + 1; b < TSN_LINE_PORTS; b++)
      if (tsn_rate_pair_id(a, b) == id) return (1u << a) | (1u << b);
  return 0;
}

/* wire bytes each egress role receives and each source role sends in a burst after the first;
   returns the number of roles that miss their line rate or overrun the burst */
int tsn_rate_mixed_check(void) {
  int in[MIXED_ROLES_XG + MIXED_ROLES_G] = {0};
  int errors = 0;
  for (int s = 0; s < MIXED_ROLES_XG + MIXED_ROLES_G; s++) {
    int sent = 0;
    for (int k = 0; k < MIXED_MAX_PARTS; k++) {
      const part_t *p = &mixed_plan[s][k];
      int base = p->gig ? MIXED_ROLES_XG : 0;
      if (p->kind == PART_UNICAST || p->kind == PART_PAIR) in[base + p->role_a] += p->bytes;
      if (p->kind == PART_PAIR) in[base + p->role_b] += p->bytes;
      if (p->kind != PART_END) sent += p->bytes;
    }
    if (sent != (s < MIXED_ROLES_XG ? MIXED_BURST_XG : MIXED_BURST_G)) errors++;
  }
  for (int e = 0; e < MIXED_ROLES_XG + MIXED_ROLES_G; e++)
    if (in[e] != (e < MIXED_ROLES_XG ? MIXED_BURST_XG : MIXED_BURST_G)) errors++;
  return errors;
}

static int mixed_frame(int port, uint8_t *out) {
  mx.idle_after[port] = 0;
  while (mx.part[port] >= MIXED_MAX_PARTS || mx.parts[port][mx.part[port]].kind == PART_END ||
         mx.parts[port][mx.part[port]].kind == PART_IDLE)
    mixed_load(port, ++r.burst[port]);
  part_t *p = &mx.parts[port][mx.part[port]];
  int left = mx.left[port];
  int wire = left;
  if (left > RATE_MAX_WIRE) {
    int hi = left - RATE_MIN_WIRE < RATE_MAX_WIRE ? left - RATE_MIN_WIRE : RATE_MAX_WIRE;
    wire = RATE_MIN_WIRE + (int)(port_rand(port) % (uint32_t)(hi - RATE_MIN_WIRE + 1));
  }
  mx.left[port] -= wire;
  if (mx.left[port] == 0) {
    mx.part[port]++;
    if (mx.part[port] < MIXED_MAX_PARTS && mx.parts[port][mx.part[port]].kind == PART_IDLE)
      mx.idle_after[port] = mx.parts[port][mx.part[port]].bytes;
    if (mx.part[port] < MIXED_MAX_PARTS) mx.left[port] = mx.parts[port][mx.part[port]].bytes;
  }
  r.sent[port]++;
  /* a quarter of the frames are express (PCP 7), the others preemptable */
  int pcp = (port_rand(port) & 3) == 0 ? 7 : 0;
  int len = wire - RATE_WIRE_EXTRA;
  if (p->kind == PART_PAIR)
    return tsn_gen_directed(port, 3, tsn_rate_pair_id(p->role_a, p->role_b), len, 1, pcp, 1, out);
  return tsn_gen_directed(port, 0, p->role_a, len, 1, pcp, 1, out);
}

/* idle wire bytes that follow the frame last returned for a port */
int tsn_rate_idle(int port) { return r.pattern == TSN_PAT_MIXED ? mx.idle_after[port] : 0; }

void tsn_rate_init(uint32_t seed, int pattern, uint32_t mask) {
  memset(&r, 0, sizeof(r));
  r.seed = seed;
  r.pattern = pattern;
  r.mask = mask;
  for (int p = 0; p < TSN_LINE_PORTS; p++) {
    r.state[p] = mix(((uint64_t)seed << 8) ^ (uint64_t)(p + 1));
    r.left[p] = burst_bytes(p);
    if (pattern == TSN_PAT_MIXED) mixed_load(p, 0);
  }
}

/* wire length of the next frame, so that the burst ends exactly on its length */
static int next_wire(int port) {
  int left = r.left[port];
  int lo = RATE_MIN_WIRE;
  int hi = RATE_MAX_WIRE;
  /* the first frame of a port is the longest, so the egress lag settles at once */
  if (r.sent[port] == 0) return RATE_MAX_WIRE;
  if (left <= RATE_MAX_WIRE) return left;
  if (left - hi < RATE_MIN_WIRE) hi = left - RATE_MIN_WIRE;
  return lo + (int)(port_rand(port) % (uint32_t)(hi - lo + 1));
}

int tsn_rate_frame(int port, uint8_t *out) {
  if (r.pattern == TSN_PAT_MIXED) return mixed_frame(port, out);
  if (!((r.mask >> port) & 1)) return 0;
  int dst = burst_dest(port, r.burst[port]);
  if (dst < 0) return 0;
  int wire = next_wire(port);
  r.left[port] -= wire;
  r.sent[port]++;
  if (r.left[port] <= 0) {
    r.burst[port]++;
    r.left[port] = burst_bytes(port);
  }
  return tsn_gen_directed(port, 0, dst, wire - RATE_WIRE_EXTRA, 0, 0, 0, out);
}

DPI_EXPORT void tsn_dpi_rate_init(int seed, int pattern, int mask) {
  tsn_rate_init((uint32_t)seed, pattern, (uint32_t)mask);
}

DPI_EXPORT int tsn_dpi_rate_frame(int port, const svOpenArrayHandle out) {
  return tsn_rate_frame(port, (uint8_t *)svGetArrayPtr(out));
}

DPI_EXPORT int tsn_dpi_rate_idle(int port) { return tsn_rate_idle(port); }
DPI_EXPORT int tsn_dpi_rate_pair_mask(int id) { return (int)tsn_rate_pair_mask(id); }
DPI_EXPORT int tsn_dpi_rate_mixed_check(void) { return tsn_rate_mixed_check(); }
