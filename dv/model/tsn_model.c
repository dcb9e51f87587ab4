#include "tsn_frer.h"
#include "tsn_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LEARN_SETTLE_NS 100.0
#define MAX_ENTRIES 8192

/* crc */
static uint32_t crc_table[256];
static int crc_ready;

static void crc_init(void) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int k = 0; k < 8; k++) c = (c & 1) ? (c >> 1) ^ 0xEDB88320u : c >> 1;
    crc_table[i] = c;
  }
  crc_ready = 1;
}

uint32_t tsn_crc32(const uint8_t *data, int len) {
  if (!crc_ready) crc_init();
  uint32_t c = 0xFFFFFFFFu;
  for (int i = 0; i < len; i++) c = crc_table[(c ^ data[i]) & 0xFF] ^ (c >> 8);
  return c ^ 0xFFFFFFFFu;
}

void tsn_fcs_append(uint8_t *frame, int len_without_fcs) {
  uint32_t c = tsn_crc32(frame, len_without_fcs);
  for (int i = 0; i < 4; i++) frame[len_without_fcs + i] = (uint8_t)(c >> (8 * i));
}

int tsn_fcs_ok(const uint8_t *frame, int len) {
  if (len < 5) return 0;
  uint32_t c = tsn_crc32(frame, len - 4);
  for (int i = 0; i < 4; i++)
    if (frame[len - 4 + i] != (uint8_t)(c >> (8 * i))) return 0;
  return 1;
}

uint64_t tsn_mac_get(const uint8_t *b) {
  uint64_t m = 0;
  for (int i = 0; i < 6; i++) m = (m << 8) | b[i];
  return m;
}

void tsn_mac_put(uint8_t *b, uint64_t mac) {
  for (int i = 0; i < 6; i++) b[i] = (uint8_t)(mac >> (8 * (5 - i)));
}

static int get16(const uint8_t *b) { return (b[0] << 8) | b[1]; }

/* parse */
void tsn_parse(const uint8_t *f, int len, tsn_parse_t *p) {
  memset(p, 0, sizeof(*p));
  p->ethertype = -1;
  if (len < 14) return;
  p->da = tsn_mac_get(f);
  p->sa = tsn_mac_get(f + 6);
  int off = 12;
  while (p->tags < 2 && off + 4 <= len) {
    int t = get16(f + off);
    if (t != 0x8100 && t != 0x88A8) break;
    int tci = get16(f + off + 2);
    p->tpid[p->tags] = t;
    p->pcp[p->tags] = tci >> 13;
    p->dei[p->tags] = (tci >> 12) & 1;
    p->vid[p->tags] = tci & 0xFFF;
    p->tags++;
    off += 4;
  }
  if (off + 2 > len) return;
  p->ethertype = get16(f + off);
  off += 2;
  if (p->ethertype == 0xF1C1 && off + 6 <= len) {
    p->rtag = 1;
    p->rtag_seq = get16(f + off + 2);
    p->ethertype = get16(f + off + 4);
    off += 6;
  }
  const uint8_t *ptp = NULL;
  if (p->ethertype == 0x88F7) {
    ptp = f + off;
  } else if (p->ethertype == 0x0800 && off + 28 <= len) {
    int ihl = (f[off] & 0xF) * 4;
    if (f[off + 9] == 17 && off + ihl + 8 <= len) {
      int dport = get16(f + off + ihl + 2);
      if (dport == 319 || dport == 320) ptp = f + off + ihl + 8;
    }
  } else if (p->ethertype == 0x86DD && off + 48 <= len) {
    if (f[off + 6] == 17) {
      int dport = get16(f + off + 40 + 2);
      if (dport == 319 || dport == 320) ptp = f + off + 48;
    }
  }
  if (ptp && ptp + 34 <= f + len) {
    p->ptp = 1;
    p->ptp_type = ptp[0] & 0xF;
    p->ptp_domain = ptp[4];
    p->ptp_seq = get16(ptp + 30);
  }
}

/* configuration and state */
typedef struct {
  int enable, learn, ingress_filter, pvid, default_pcp, link;
} port_cfg_t;

typedef struct {
  int valid;
  uint32_t member, untag;
} vlan_t;

typedef struct {
  int used;
  uint64_t mac;
  int vid;
  int is_static;
  uint32_t mask;
  double refreshed; /* last refresh */
  double changed;   /* creation or move */
} fdb_entry_t;

/* destination identification only, which is what the fail-safe tests use */
#define MAX_NULL_STREAMS 64
#define MAX_SOURCE_STREAMS 2048
typedef struct {
  uint64_t mac;
  int vid;
  int handle;
} null_stream_t;

typedef struct expect {
  int id;
  int epoch;
  int in_port, out_port, tclass;
  int len;
  uint8_t *bytes;
  double t_in;
  int optional;
  int forbidden;
  int delivered;
  int seq;
  struct expect *next; /* per (out, in, class) fifo */
} expect_t;

typedef struct {
  expect_t *head, *tail;
} fifo_t;

static struct {
  port_cfg_t port[TSN_NUM_PORTS];
  int vlan_aware;
  int pcp_class[8];
  vlan_t vlan[4096];
  fdb_entry_t fdb[MAX_ENTRIES];
  int age_enable;
  uint32_t age_period;
  int learn_full;
  int ambiguous;
  int next_id;
  int epoch;
  int64_t counter[TSN_NUM_PORTS][TSN_NUM_COUNTERS];
  fifo_t q[TSN_NUM_PORTS][TSN_NUM_PORTS][TSN_NUM_CLASSES];
  expect_t **by_id; /* every expectation by frame id and port */
  int by_id_cap;
  int last_id, last_in, last_class;
  double last_t_in;
  uint32_t optional_mask;
  null_stream_t null_stream[MAX_NULL_STREAMS];
  int null_streams;
  uint8_t fail_safe_mark[TSN_STREAM_HANDLES];
  int fail_safe;
  null_stream_t source_stream[MAX_SOURCE_STREAMS];
  int source_streams;
  uint8_t generate[TSN_STREAM_HANDLES];
  int rtag_rule[TSN_NUM_PORTS];
} m;

/* late drops, reset with the tables */
static struct {
  int64_t count[TSN_NUM_PORTS][TSN_LATE_KINDS];
  int admission_closed;
  int recovery[TSN_STREAM_HANDLES];
} late;

static void late_reset(void) {
  memset(&late, 0, sizeof(late));
  for (int h = 0; h < TSN_STREAM_HANDLES; h++) late.recovery[h] = -1;
}

static void fifo_free_all(void) {
  for (int o = 0; o < TSN_NUM_PORTS; o++)
    for (int i = 0; i < TSN_NUM_PORTS; i++)
      for (int c = 0; c < TSN_NUM_CLASSES; c++) m.q[o][i][c].head = m.q[o][i][c].tail = NULL;
  if (m.by_id) {
    for (int k = 0; k < m.by_id_cap; k++)
      if (m.by_id[k]) {
        free(m.by_id[k]->bytes);
        free(m.by_id[k]);
      }
    free(m.by_id);
  }
  m.by_id = NULL;
  m.by_id_cap = 0;
}

static void tables_reset(void) {
  for (int p = 0; p < TSN_NUM_PORTS; p++) {
    m.port[p].enable = 1;
    m.port[p].learn = 1;
    m.port[p].ingress_filter = 0;
    m.port[p].pvid = 1;
    m.port[p].default_pcp = 0;
  }
  m.vlan_aware = 0;
  for (int i = 0; i < 8; i++) m.pcp_class[i] = i;
  memset(m.vlan, 0, sizeof(m.vlan));
  memset(m.fdb, 0, sizeof(m.fdb));
  m.age_enable = 0;
  m.age_period = 0;
  m.learn_full = 0;
  memset(m.counter, 0, sizeof(m.counter));
  m.null_streams = 0;
  memset(m.fail_safe_mark, 0, sizeof(m.fail_safe_mark));
  m.fail_safe = 0;
  m.source_streams = 0;
  memset(m.generate, 0, sizeof(m.generate));
  memset(m.rtag_rule, 0, sizeof(m.rtag_rule));
  late_reset();
}

void tsn_model_reset(void) {
  fifo_free_all();
  memset(&m, 0, sizeof(m));
  tables_reset();
  for (int p = 0; p < TSN_NUM_PORTS; p++) m.port[p].link = 1;
}

void tsn_model_set_port(int port, int enable, int learn, int ingress_filter, int pvid,
                        int default_pcp) {
  port_cfg_t *c = &m.port[port];
  c->enable = enable;
  c->learn = learn;
  c->ingress_filter = ingress_filter;
  c->pvid = pvid;
  c->default_pcp = default_pcp;
}

void tsn_model_set_link(int port, int up) { m.port[port].link = up; }
void tsn_model_set_vlan_aware(int on) { m.vlan_aware = on; }
void tsn_model_set_pcp_class(int pcp, int tclass) { m.pcp_class[pcp & 7] = tclass & 7; }

void tsn_model_set_vlan(int vid, int valid, uint32_t member, uint32_t untag) {
  m.vlan[vid & 0xFFF].valid = valid;
  m.vlan[vid & 0xFFF].member = member;
  m.vlan[vid & 0xFFF].untag = untag;
}

void tsn_model_stream_null(uint64_t mac, int vid, int handle) {
  for (int i = 0; i < m.null_streams; i++)
    if (m.null_stream[i].mac == mac && m.null_stream[i].vid == vid) {
      m.null_stream[i].handle = handle;
      return;
    }
  if (m.null_streams == MAX_NULL_STREAMS) return;
  m.null_stream[m.null_streams].mac = mac;
  m.null_stream[m.null_streams].vid = vid;
  m.null_stream[m.null_streams].handle = handle;
  m.null_streams++;
}

void tsn_model_fail_safe_mark(int handle, int marked) {
  m.fail_safe_mark[handle % TSN_STREAM_HANDLES] = marked != 0;
}

void tsn_model_set_fail_safe(int on) { m.fail_safe = on; }

void tsn_model_stream_source(uint64_t mac, int vid, int handle) {
  for (int i = 0; i < m.source_streams; i++)
    if (m.source_stream[i].mac == mac && m.source_stream[i].vid == vid) {
      m.source_stream[i].handle = handle;
      return;
    }
  if (m.source_streams == MAX_SOURCE_STREAMS) return;
  m.source_stream[m.source_streams].mac = mac;
  m.source_stream[m.source_streams].vid = vid;
  m.source_stream[m.source_streams].handle = handle;
  m.source_streams++;
}

void tsn_model_frer_generate(int handle, int on) { m.generate[handle % TSN_STREAM_HANDLES] = on != 0; }
void tsn_model_set_rtag_rule(int port, int rule) { m.rtag_rule[port] = rule & 3; }

/* destination key before source key, as the stream table looks them up */
static int stream_handle(const tsn_parse_t *p) {
  int vid = p->tags > 0 ? p->vid[0] : 0;
  for (int i = 0; i < m.null_streams; i++)
    if (m.null_stream[i].mac == p->da && m.null_stream[i].vid == vid) return m.null_stream[i].handle;
  for (int i = 0; i < m.source_streams; i++)
    if (m.source_stream[i].mac == p->sa && m.source_stream[i].vid == vid)
      return m.source_stream[i].handle;
  return -1;
}

void tsn_model_set_admission_closed(int closed) { late.admission_closed = closed != 0; }

void tsn_model_stream_recovery(int handle, int instance) {
  late.recovery[handle % TSN_STREAM_HANDLES] = instance;
}

int64_t tsn_model_late_drops(int port, int kind) { return late.count[port][kind]; }

/* Forwarding drops a frame of a non-member port first, and a frame of an unmarked stream in
   fail-safe even when it has no destination. Admission and recovery see only frames that
   forwarding passed with a destination. Returns the egress mask that is left. */
static uint32_t late_drop(int port, const tsn_parse_t *p, int received, int vlan_filtered,
                          int *drop, uint32_t egress) {
  int handle = stream_handle(p);
  int kind = -1;
  if (!received) return egress;
  if (vlan_filtered) {
    kind = TSN_LATE_VLAN;
  } else if (m.fail_safe && (handle < 0 || !m.fail_safe_mark[handle])) {
    kind = TSN_LATE_FAIL_SAFE;
  } else if (*drop == TSN_DROP_NONE && egress != 0 && late.admission_closed) {
    kind = TSN_LATE_ADMISSION;
    *drop = TSN_DROP_ADMISSION;
    egress = 0;
  } else if (*drop == TSN_DROP_NONE && egress != 0 && handle >= 0 && late.recovery[handle] >= 0 &&
             !tsn_frer_recover(late.recovery[handle], p->rtag ? p->rtag_seq : -1)) {
    kind = TSN_LATE_RECOVERY;
    egress = 0;
  }
  if (kind >= 0) late.count[port][kind]++;
  return egress;
}

void tsn_model_set_aging(int enable, uint32_t age_period) {
  m.age_enable = enable;
  m.age_period = age_period;
}

/* learning table: the set hash is not part of the specification, so the model keeps a
   fully associative table and cannot predict set-full refusals */
static fdb_entry_t *fdb_find(uint64_t mac, int vid) {
  for (int i = 0; i < MAX_ENTRIES; i++)
    if (m.fdb[i].used && m.fdb[i].mac == mac && m.fdb[i].vid == vid) return &m.fdb[i];
  return NULL;
}

static fdb_entry_t *fdb_alloc(void) {
  int used = 0;
  for (int i = 0; i < MAX_ENTRIES; i++) used += m.fdb[i].used;
  if (used >= TSN_FDB_SETS * TSN_FDB_WAYS) return NULL;
  for (int i = 0; i < MAX_ENTRIES; i++)
    if (!m.fdb[i].used) return &m.fdb[i];
  return NULL;
}

static double sweep_ns(void) { return 1024.0 * m.age_period * TSN_CORE_PERIOD_NS; }

/* 1 present, 0 aged out, -1 either */
static int fdb_alive(fdb_entry_t *e, double t) {
  if (e->is_static || !m.age_enable || m.age_period == 0) return 1;
  double age = t - e->refreshed;
  if (age < sweep_ns()) return 1;
  if (age > 2.0 * sweep_ns()) return 0;
  return -1;
}

int tsn_model_fdb_static(uint64_t mac, int vid, uint32_t port_mask) {
  fdb_entry_t *e = fdb_find(mac, vid);
  if (!e) e = fdb_alloc();
  if (!e) return -1;
  e->used = 1;
  e->mac = mac;
  e->vid = vid;
  e->is_static = 1;
  e->mask = port_mask;
  e->refreshed = e->changed = -1e18;
  return 0;
}

void tsn_model_fdb_remove(uint64_t mac, int vid) {
  fdb_entry_t *e = fdb_find(mac, vid);
  if (e) e->used = 0;
}

int tsn_model_fdb_lookup(uint64_t mac, int vid, double t) {
  fdb_entry_t *e = fdb_find(mac, vid);
  if (!e) return 0;
  int alive = fdb_alive(e, t);
  if (alive < 0) return -1;
  if (!alive) {
    e->used = 0;
    return 0;
  }
  if (t - e->changed <= LEARN_SETTLE_NS) return -1;
  return (int)e->mask;
}

int tsn_model_fdb_count(void) {
  int n = 0;
  for (int i = 0; i < MAX_ENTRIES; i++) n += m.fdb[i].used;
  return n;
}

int tsn_model_learn_full(void) { return m.learn_full; }
int tsn_model_ambiguous(void) { return m.ambiguous; }

static void learn(uint64_t sa, int vid, int port, double t) {
  if (sa & 0x010000000000ull) return;
  fdb_entry_t *e = fdb_find(sa, vid);
  if (e && !e->is_static && fdb_alive(e, t) == 0) {
    e->used = 0;
    e = NULL;
  }
  if (e) {
    if (e->is_static) return;
    if (e->mask != (1u << port)) {
      e->mask = 1u << port;
      e->changed = t;
    }
    e->refreshed = t;
    return;
  }
  e = fdb_alloc();
  if (!e) {
    m.learn_full++;
    return;
  }
  e->used = 1;
  e->mac = sa;
  e->vid = vid;
  e->is_static = 0;
  e->mask = 1u << port;
  e->refreshed = e->changed = t;
}

static int port_up(int p) { return m.port[p].enable && m.port[p].link; }

static uint32_t flood_set(void) {
  uint32_t s = 0;
  for (int p = 0; p < TSN_NUM_PORTS; p++)
    if (port_up(p)) s |= 1u << p;
  return s;
}

/* egress bytes of one copy */
static int edit(const uint8_t *in, int len, int tagged_in, int add_tag, int strip_tag, int pcp,
                int vid, uint8_t *out) {
  int n;
  if (strip_tag && tagged_in) {
    memcpy(out, in, 12);
    memcpy(out + 12, in + 16, len - 16 - 4);
    n = len - 4 - 4;
  } else if (add_tag && !tagged_in) {
    memcpy(out, in, 12);
    out[12] = 0x81;
    out[13] = 0x00;
    out[14] = (uint8_t)((pcp << 5) | ((vid >> 8) & 0xF));
    out[15] = (uint8_t)(vid & 0xFF);
    memcpy(out + 16, in + 12, len - 12 - 4);
    n = len + 4 - 4;
  } else {
    memcpy(out, in, len);
    return len;
  }
  while (n < 60) out[n++] = 0;
  tsn_fcs_append(out, n);
  return n + 4;
}

/* R-TAG rule of the egress port on a copy after its VLAN edit; rule 3 acts as keep */
static int rtag_edit(uint8_t *out, int len, int port, int received, int generated, int seq) {
  int removed_seq;
  if (m.rtag_rule[port] == TSN_RTAG_STRIP && received) {
    int n = tsn_rtag_remove(out, len, &removed_seq);
    return n < 0 ? len : n;
  }
  if (m.rtag_rule[port] == TSN_RTAG_INSERT && generated) return tsn_rtag_insert(out, len, seq);
  return len;
}

static expect_t **id_slot(int id, int port) {
  int need = (id + 1) * TSN_NUM_PORTS;
  if (need > m.by_id_cap) {
    int cap = m.by_id_cap ? m.by_id_cap : 1024;
    while (cap < need) cap *= 2;
    m.by_id = (expect_t **)realloc(m.by_id, sizeof(expect_t *) * cap);
    memset(m.by_id + m.by_id_cap, 0, sizeof(expect_t *) * (cap - m.by_id_cap));
    m.by_id_cap = cap;
  }
  return &m.by_id[id * TSN_NUM_PORTS + port];
}

int tsn_model_rx(int port, const uint8_t *f, int len, int flags, double t, int *drop_out,
                 uint32_t *egress_out, int *class_out) {
  int id = m.next_id++;
  int drop = TSN_DROP_NONE;
  uint32_t egress = 0;
  tsn_parse_t p;
  tsn_parse(f, len, &p);

  /* receive checks, the cut first because such a frame never ended */
  if (flags & TSN_RXF_CUT)
    drop = TSN_DROP_CUT;
  else if (flags & TSN_RXF_ERROR)
    drop = TSN_DROP_RX_ERROR;
  else if (len < 64 || len > 1522)
    drop = TSN_DROP_LENGTH;
  else if (!tsn_fcs_ok(f, len))
    drop = TSN_DROP_FCS;
  else if (!m.port[port].enable)
    drop = TSN_DROP_FILTER;
  int received = drop == TSN_DROP_NONE;

  int tagged = p.tags > 0;
  int pcp = tagged ? p.pcp[0] : m.port[port].default_pcp;
  int vid = 0;
  uint32_t member = (1u << TSN_NUM_PORTS) - 1;
  uint32_t untag = 0;
  if (m.vlan_aware) {
    vid = (tagged && p.vid[0] != 0) ? p.vid[0] : m.port[port].pvid;
    member = m.vlan[vid].valid ? m.vlan[vid].member : 0;
    untag = m.vlan[vid].untag;
  }
  int tclass = m.pcp_class[pcp];

  int vlan_filtered = drop == TSN_DROP_NONE && m.vlan_aware && m.port[port].ingress_filter &&
                      !(member & (1u << port));
  if (vlan_filtered) drop = TSN_DROP_FILTER;

  if (drop == TSN_DROP_NONE) {
    int multicast = (p.da >> 40) & 1;
    int broadcast = p.da == 0xFFFFFFFFFFFFull;
    uint32_t set;
    if (broadcast) {
      set = flood_set();
    } else {
      int r = tsn_model_fdb_lookup(p.da, vid, t);
      if (r < 0) {
        m.ambiguous++;
        r = tsn_model_fdb_lookup(p.da, vid, t + 2 * LEARN_SETTLE_NS);
        if (r < 0) r = 0;
      }
      if (r == 0)
        set = flood_set();
      else
        set = (uint32_t)r;
      if (!multicast && r != 0 && r == (int)(1u << port)) drop = TSN_DROP_FILTER;
    }
    set &= ~(1u << port);
    set &= flood_set();
    set &= member;
    if (drop == TSN_DROP_NONE && set == 0) drop = TSN_DROP_FILTER;
    egress = drop == TSN_DROP_NONE ? set : 0;
  }

  /* a frame the switch never took in changes no state, and no copy of it may leave */
  int forbidden = (flags & TSN_RXF_FORBIDDEN) != 0;

  /* one sequence number per frame, received or generated for its stream */
  int seq = p.rtag ? p.rtag_seq : -1;
  int generated = 0;
  if (drop == TSN_DROP_NONE && !forbidden && !p.rtag) {
    int handle = stream_handle(&p);
    if (handle >= 0 && m.generate[handle]) {
      seq = tsn_frer_generate(handle);
      generated = 1;
    }
  }
  int learnable = drop == TSN_DROP_NONE;

  /* fail-safe drops after learning, with an empty port mask */
  if (drop == TSN_DROP_NONE && m.fail_safe) {
    int handle = stream_handle(&p);
    if (handle < 0 || !m.fail_safe_mark[handle]) {
      drop = TSN_DROP_FILTER;
      egress = 0;
    }
  }

  if (!forbidden) egress = late_drop(port, &p, received, vlan_filtered, &drop, egress);

  if (!forbidden) {
    if (learnable && m.port[port].learn) learn(p.sa, vid, port, t);
    static const int reason_counter[] = {TSN_CNT_RX_OK,    TSN_CNT_RX_FCS, TSN_CNT_RX_ERROR,
                                         TSN_CNT_RX_LENGTH, TSN_CNT_RX_CUT, TSN_CNT_RX_FILTER,
                                         TSN_CNT_RX_ADMISSION};
    m.counter[port][reason_counter[drop]]++;
  }

  for (int o = 0; o < TSN_NUM_PORTS; o++) {
    if (!(egress & (1u << o))) continue;
    expect_t *e = (expect_t *)calloc(1, sizeof(expect_t));
    e->id = id;
    e->epoch = m.epoch;
    e->in_port = port;
    e->out_port = o;
    e->tclass = tclass;
    e->t_in = t;
    e->forbidden = forbidden;
    e->optional = forbidden || (flags & TSN_RXF_OPTIONAL) || ((m.optional_mask >> o) & 1);
    e->bytes = (uint8_t *)malloc(len + 8 + 64);
    int strip = m.vlan_aware && ((untag >> o) & 1);
    int add = m.vlan_aware && !((untag >> o) & 1);
    e->len = edit(f, len, tagged, add, strip, pcp, vid, e->bytes);
    e->len = rtag_edit(e->bytes, e->len, o, p.rtag, generated, seq);
    e->seq = seq;
    *id_slot(id, o) = e;
    if (forbidden) continue;
    fifo_t *q = &m.q[o][port][tclass];
    if (q->tail)
      q->tail->next = e;
    else
      q->head = e;
    q->tail = e;
  }

  if (drop_out) *drop_out = drop;
  if (egress_out) *egress_out = forbidden ? 0 : egress;
  if (class_out) *class_out = tclass;
  return id;
}

int tsn_model_frame_seq(int id, int port) {
  if (id < 0 || (id + 1) * TSN_NUM_PORTS > m.by_id_cap) return -1;
  expect_t *e = m.by_id[id * TSN_NUM_PORTS + port];
  return e ? e->seq : -1;
}

int tsn_model_expected(int id, int port, uint8_t *out) {
  if ((id + 1) * TSN_NUM_PORTS > m.by_id_cap) return 0;
  expect_t *e = m.by_id[id * TSN_NUM_PORTS + port];
  if (!e) return 0;
  memcpy(out, e->bytes, e->len);
  return e->len;
}

static void fifo_unlink(fifo_t *q, expect_t *prev, expect_t *e) {
  if (prev)
    prev->next = e->next;
  else
    q->head = e->next;
  if (q->tail == e) q->tail = prev;
  e->next = NULL;
}

static int same(const expect_t *e, const uint8_t *f, int len) {
  return e->len == len && memcmp(e->bytes, f, len) == 0;
}

int tsn_model_tx(int port, const uint8_t *f, int len, int err, double t, char *msg, int msg_len) {
  (void)t;
  msg[0] = 0;
  m.last_id = -1;
  if (err) {
    m.counter[port][TSN_CNT_TX_ERROR]++;
    snprintf(msg, msg_len, "port %d: frame of %d bytes ended with an error", port, len);
    return TSN_MATCH_ERRORED;
  }
  /* search every (ingress, class) fifo of this port */
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++) {
      fifo_t *q = &m.q[port][i][c];
      int required_ahead = 0;
      int first_id = -1;
      for (expect_t *e = q->head; e; e = e->next) {
        if (!same(e, f, len)) {
          if (!e->optional) {
            required_ahead++;
            if (first_id < 0) first_id = e->id;
          }
          continue;
        }
        /* optional copies ahead of this one were lost legitimately */
        expect_t *x = q->head;
        expect_t *xp = NULL;
        while (x != e) {
          expect_t *nx = x->next;
          if (x->optional) {
            fifo_unlink(q, xp, x);
          } else {
            xp = x;
          }
          x = nx;
        }
        expect_t *p2 = NULL;
        for (x = q->head; x != e; x = x->next) p2 = x;
        fifo_unlink(q, p2, e);
        e->delivered = 1;
        m.counter[port][TSN_CNT_TX_OK]++;
        m.last_id = e->id;
        m.last_in = e->in_port;
        m.last_class = e->tclass;
        m.last_t_in = e->t_in;
        if (e->forbidden) {
          snprintf(msg, msg_len, "port %d: frame id %d from port %d must not be sent (reset)", port,
                   e->id, e->in_port);
          return TSN_MATCH_FORBIDDEN;
        }
        if (e->epoch != m.epoch) {
          snprintf(msg, msg_len, "port %d: frame id %d from before a core reset was sent", port,
                   e->id);
          return TSN_MATCH_STALE;
        }
        if (required_ahead) {
          snprintf(msg, msg_len,
                   "port %d: frame id %d (in %d class %d) overtook %d earlier frames, first id %d",
                   port, e->id, i, c, required_ahead, first_id);
          return TSN_MATCH_ORDER;
        }
        return TSN_MATCH_OK;
      }
    }
  /* delivered already, or never to be sent? */
  for (int k = 0; k < m.by_id_cap; k++) {
    expect_t *e = m.by_id[k];
    if (e && e->out_port == port && e->forbidden && !e->delivered && same(e, f, len)) {
      e->delivered = 1;
      snprintf(msg, msg_len, "port %d: frame id %d from port %d must not be sent (reset)", port,
               e->id, e->in_port);
      return TSN_MATCH_FORBIDDEN;
    }
    if (e && e->out_port == port && e->delivered && same(e, f, len)) {
      snprintf(msg, msg_len, "port %d: frame id %d sent twice", port, e->id);
      return TSN_MATCH_DUPLICATE;
    }
  }
  tsn_parse_t p;
  tsn_parse(f, len, &p);
  snprintf(msg, msg_len,
           "port %d: unexpected frame of %d bytes da %012llx sa %012llx type %04x fcs %s", port,
           len, (unsigned long long)p.da, (unsigned long long)p.sa, p.ethertype & 0xFFFF,
           tsn_fcs_ok(f, len) ? "ok" : "bad");
  return TSN_MATCH_UNEXPECTED;
}

void tsn_model_last_match(int *id, int *in_port, int *tclass, double *t_in) {
  *id = m.last_id;
  *in_port = m.last_in;
  *tclass = m.last_class;
  *t_in = m.last_t_in;
}

int tsn_model_pending(int port) {
  int n = 0;
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[port][i][c].head; e; e = e->next) n += !e->optional;
  return n;
}

int tsn_model_pending_all(void) {
  int n = 0;
  for (int p = 0; p < TSN_NUM_PORTS; p++) n += tsn_model_pending(p);
  return n;
}

void tsn_model_pending_report(int port, char *msg, int msg_len) {
  msg[0] = 0;
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[port][i][c].head; e; e = e->next)
        if (!e->optional) {
          snprintf(msg, msg_len, "port %d: frame id %d from port %d class %d, %d bytes, in at %.1f ns never sent",
                   port, e->id, e->in_port, e->tclass, e->len, e->t_in);
          return;
        }
}

void tsn_model_release_port(int port) {
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[port][i][c].head; e; e = e->next) e->optional = 1;
}

void tsn_model_forbid_port(int port) {
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[port][i][c].head; e; e = e->next) e->optional = e->forbidden = 1;
}

void tsn_model_set_optional_mask(uint32_t mask) { m.optional_mask = mask; }

double tsn_model_oldest_pending(int port) {
  double t = -1;
  for (int i = 0; i < TSN_NUM_PORTS; i++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[port][i][c].head; e; e = e->next)
        if (!e->optional && (t < 0 || e->t_in < t)) t = e->t_in;
  return t;
}

void tsn_model_release_ingress(int port, double t0, double t1) {
  for (int o = 0; o < TSN_NUM_PORTS; o++)
    for (int c = 0; c < TSN_NUM_CLASSES; c++)
      for (expect_t *e = m.q[o][port][c].head; e; e = e->next)
        if (e->t_in >= t0 && e->t_in <= t1) e->optional = 1;
}

void tsn_model_core_reset(void) {
  for (int o = 0; o < TSN_NUM_PORTS; o++) tsn_model_release_port(o);
  for (int h = 0; h < TSN_STREAM_HANDLES; h++) tsn_frer_generator_set(h, 0);
  m.epoch++;
  tables_reset();
}

int64_t tsn_model_counter(int port, int which) { return m.counter[port][which]; }
void tsn_model_counter_add(int port, int which, int64_t n) { m.counter[port][which] += n; }

/* random traffic */
static struct {
  uint64_t state;
  int pattern;
  int stations;
  int min_len, max_len;
  double rate[TSN_LINE_PORTS][TSN_LINE_PORTS];
  double sent[TSN_LINE_PORTS][TSN_LINE_PORTS];
  double total[TSN_LINE_PORTS];
} g;

/* kept across generator restarts so that no two frames of a run are equal */
static uint32_t serial;
static uint32_t exclude_mask;

void tsn_gen_exclude(uint32_t mask) { exclude_mask = mask; }

uint32_t tsn_gen_rand(void) {
  g.state ^= g.state << 13;
  g.state ^= g.state >> 7;
  g.state ^= g.state << 17;
  return (uint32_t)(g.state >> 11);
}

static double port_rate(int p) { return p < TSN_NUM_XG ? 10.0 : 1.0; }

/* balance a weight matrix to the port rates by alternating row and column scaling */
static void balance(double w[TSN_LINE_PORTS][TSN_LINE_PORTS]) {
  for (int it = 0; it < 2000; it++) {
    for (int i = 0; i < TSN_LINE_PORTS; i++) {
      double s = 0;
      for (int j = 0; j < TSN_LINE_PORTS; j++) s += w[i][j];
      if (s > 0)
        for (int j = 0; j < TSN_LINE_PORTS; j++) w[i][j] *= port_rate(i) / s;
    }
    for (int j = 0; j < TSN_LINE_PORTS; j++) {
      double s = 0;
      for (int i = 0; i < TSN_LINE_PORTS; i++) s += w[i][j];
      if (s > 0)
        for (int i = 0; i < TSN_LINE_PORTS; i++) w[i][j] *= port_rate(j) / s;
    }
  }
}

void tsn_gen_init(uint32_t seed, int pattern, int stations, int min_len, int max_len) {
  memset(&g, 0, sizeof(g));
  g.state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 1) ^ seed;
  if (!g.state) g.state = 1;
  for (int i = 0; i < 8; i++) tsn_gen_rand();
  g.pattern = pattern;
  g.stations = stations < 1 ? 1 : stations > 255 ? 255 : stations;
  g.min_len = min_len;
  g.max_len = max_len;
  double (*w)[TSN_LINE_PORTS] = g.rate;
  for (int i = 0; i < TSN_LINE_PORTS; i++)
    for (int j = 0; j < TSN_LINE_PORTS; j++) {
      int ixg = i < TSN_NUM_XG, jxg = j < TSN_NUM_XG;
      w[i][j] = 0;
      if (i == j || ((exclude_mask >> i) & 1) || ((exclude_mask >> j) & 1)) continue;
      switch (pattern) {
        case TSN_PAT_HOTSPOT:
          if (ixg && jxg) w[i][j] = j == 0 ? 4.0 : 1.0;
          if (!ixg && j == 0) w[i][j] = 1.0;
          if (ixg && !jxg) w[i][j] = 0.1;
          break;
        case TSN_PAT_GIG:
          if (!ixg && !jxg) w[i][j] = 1.0;
          break;
        default:
          if (ixg == jxg) w[i][j] = 1.0;
          break;
      }
    }
  balance(w);
}

double tsn_gen_rate(int src, int dst) { return g.rate[src][dst]; }

uint64_t tsn_gen_station(int port, int index) {
  return 0x020000000000ull | ((uint64_t)(port & 0xFF) << 8) | (uint64_t)(index & 0xFF);
}

static int gen_len(void) {
  int span = g.max_len - g.min_len + 1;
  return g.min_len + (int)(tsn_gen_rand() % (uint32_t)span);
}

/* frame with da, sa, optional tag, local ethertype 0x88b5, serial and random payload */
static int build(uint64_t da, uint64_t sa, int tag, int pcp, int vid, int src, int len,
                 uint8_t *out) {
  tsn_mac_put(out, da);
  tsn_mac_put(out + 6, sa);
  int off = 12;
  if (tag) {
    out[off++] = 0x81;
    out[off++] = 0x00;
    out[off++] = (uint8_t)((pcp << 5) | ((vid >> 8) & 0xF));
    out[off++] = (uint8_t)(vid & 0xFF);
  }
  out[off++] = 0x88;
  out[off++] = 0xB5;
  uint32_t s = serial++;
  out[off++] = (uint8_t)(s >> 24);
  out[off++] = (uint8_t)(s >> 16);
  out[off++] = (uint8_t)(s >> 8);
  out[off++] = (uint8_t)s;
  out[off++] = (uint8_t)src;
  while (off < len - 4) out[off++] = (uint8_t)tsn_gen_rand();
  tsn_fcs_append(out, len - 4);
  return len;
}

int tsn_gen_frame(int port, uint8_t *out) {
  int len = gen_len();
  int wire = len + 20;
  uint64_t sa = tsn_gen_station(port, (int)(tsn_gen_rand() % (uint32_t)g.stations));
  if (g.pattern == TSN_PAT_MIX) {
    uint32_t r = tsn_gen_rand() % 100;
    uint64_t da;
    int d = (int)(tsn_gen_rand() % TSN_LINE_PORTS);
    if (r < 10)
      da = 0xFFFFFFFFFFFFull;
    else if (r < 20)
      da = 0x01005E000000ull | (tsn_gen_rand() & 0x7F);
    else if (r < 25)
      da = 0x02AA00000000ull | (tsn_gen_rand() & 0xFFFF);
    else
      da = tsn_gen_station(d, (int)(tsn_gen_rand() % (uint32_t)g.stations));
    int tag = (tsn_gen_rand() & 3) == 0;
    return build(da, sa, tag, (int)(tsn_gen_rand() & 7), 0, port, len, out);
  }
  /* destination with the largest byte deficit against its rate share */
  int best = -1;
  double best_def = -1e300;
  double share_sum = 0;
  for (int d = 0; d < TSN_LINE_PORTS; d++) share_sum += g.rate[port][d];
  if (share_sum <= 0) return 0;
  for (int d = 0; d < TSN_LINE_PORTS; d++) {
    if (g.rate[port][d] <= 0) continue;
    double def = g.rate[port][d] / share_sum * (g.total[port] + wire) - g.sent[port][d];
    def += (tsn_gen_rand() & 0xFF) * 1e-6;
    if (def > best_def) {
      best_def = def;
      best = d;
    }
  }
  g.sent[port][best] += wire;
  g.total[port] += wire;
  uint64_t da = tsn_gen_station(best, (int)(tsn_gen_rand() % (uint32_t)g.stations));
  return build(da, sa, 0, 0, 0, port, len, out);
}

/* kinds: 0 known unicast to station 0 of dst, 1 unknown unicast, 2 broadcast, 3 multicast */
int tsn_gen_directed(int src, int kind, int dst, int len, int tag, int pcp, int vid,
                     uint8_t *out) {
  uint64_t da;
  switch (kind) {
    case 0:
      da = tsn_gen_station(dst, 0);
      break;
    case 1:
      da = 0x02AA00000000ull | (tsn_gen_rand() & 0xFFFF);
      break;
    case 2:
      da = 0xFFFFFFFFFFFFull;
      break;
    default:
      da = 0x01005E000000ull | (uint64_t)(dst & 0x7F);
      break;
  }
  return build(da, tsn_gen_station(src, 0), tag, pcp, vid, src, len, out);
}

int tsn_gen_learn_frame(int port, int index, uint8_t *out) {
  return build(0xFFFFFFFFFFFFull, tsn_gen_station(port, index), 0, 0, 0, port, 64, out);
}
