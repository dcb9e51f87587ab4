#ifndef TSN_MODEL_H
#define TSN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TSN_NUM_XG 8
#define TSN_NUM_G 4
#define TSN_LINE_PORTS 12
#define TSN_NUM_PORTS 13
#define TSN_HOST_PORT 12
#define TSN_NUM_CLASSES 8
#define TSN_MAX_FRAME 4096
#define TSN_FDB_SETS 1024
#define TSN_FDB_WAYS 4
#define TSN_CORE_PERIOD_NS 1.875
#define TSN_STREAM_HANDLES 1024

/* receive flags from the driver */
#define TSN_RXF_ERROR 1 /* /E/, other control character, rx_er, bad preamble */
#define TSN_RXF_CUT 2   /* 1536 bytes reached without an end */
#define TSN_RXF_OPTIONAL 4  /* the switch may or may not have received it */
#define TSN_RXF_FORBIDDEN 8 /* the switch must not forward it (reset) */

/* drop reasons, also counter indexes */
enum tsn_drop {
  TSN_DROP_NONE = 0,
  TSN_DROP_FCS = 1,
  TSN_DROP_RX_ERROR = 2,
  TSN_DROP_LENGTH = 3,
  TSN_DROP_CUT = 4,
  TSN_DROP_FILTER = 5,
  TSN_DROP_ADMISSION = 6
};

/* per port counters */
enum tsn_counter {
  TSN_CNT_RX_OK = 0,
  TSN_CNT_RX_FCS = 1,
  TSN_CNT_RX_ERROR = 2,
  TSN_CNT_RX_LENGTH = 3,
  TSN_CNT_RX_CUT = 4,
  TSN_CNT_RX_FILTER = 5,
  TSN_CNT_RX_ADMISSION = 6,
  TSN_CNT_TX_OK = 7,
  TSN_CNT_TX_ADMISSION = 8,
  TSN_CNT_TX_ERROR = 9,
  TSN_NUM_COUNTERS = 10
};

/* scoreboard results of tsn_model_tx */
enum tsn_match {
  TSN_MATCH_OK = 0,
  TSN_MATCH_ORDER = 1,
  TSN_MATCH_UNEXPECTED = 2,
  TSN_MATCH_DUPLICATE = 3,
  TSN_MATCH_STALE = 4,
  TSN_MATCH_ERRORED = 5,
  TSN_MATCH_FORBIDDEN = 6
};

/* parse of a frame, enough for the checks and the capture dumps */
typedef struct {
  uint64_t da;
  uint64_t sa;
  int tags;        /* 0, 1 or 2 VLAN tags at the front */
  int tpid[2];
  int vid[2];
  int pcp[2];
  int dei[2];
  int ethertype;   /* after the VLAN tags */
  int rtag;        /* R-TAG present (directly after the tags) */
  int rtag_seq;
  int ptp;         /* PTP message found (L2 0x88F7 or UDP 319/320) */
  int ptp_type;
  int ptp_seq;
  int ptp_domain;
} tsn_parse_t;

/* crc and frame helpers */
uint32_t tsn_crc32(const uint8_t *data, int len);
int tsn_fcs_ok(const uint8_t *frame, int len);
void tsn_fcs_append(uint8_t *frame, int len_without_fcs);
void tsn_parse(const uint8_t *frame, int len, tsn_parse_t *p);
uint64_t tsn_mac_get(const uint8_t *b);
void tsn_mac_put(uint8_t *b, uint64_t mac);

/* configuration, defaults after tsn_model_reset: every port enabled, learning on,
   vlan-unaware, identity pcp to class, aging off */
void tsn_model_reset(void);
void tsn_model_set_port(int port, int enable, int learn, int ingress_filter, int pvid,
                        int default_pcp);
void tsn_model_set_link(int port, int up);
void tsn_model_set_vlan_aware(int on);
void tsn_model_set_pcp_class(int pcp, int tclass);
void tsn_model_set_vlan(int vid, int valid, uint32_t member, uint32_t untag);
int tsn_model_fdb_static(uint64_t mac, int vid, uint32_t port_mask);
void tsn_model_fdb_remove(uint64_t mac, int vid);
void tsn_model_set_aging(int enable, uint32_t age_period);

/* fail-safe forwarding: only frames of marked stream handles pass, the others are dropped as
   filtered after learning; streams are known to the model by destination MAC and VID (0 for an
   untagged frame) */
void tsn_model_stream_null(uint64_t mac, int vid, int handle);
void tsn_model_fail_safe_mark(int handle, int marked);
void tsn_model_set_fail_safe(int on);

/* FRER at egress: streams by source MAC and VID (0 untagged), sequence generation per stream
   handle, and the R-TAG rule of each egress port */
enum tsn_rtag_rule { TSN_RTAG_KEEP = 0, TSN_RTAG_STRIP = 1, TSN_RTAG_INSERT = 2 };
void tsn_model_stream_source(uint64_t mac, int vid, int handle);
void tsn_model_frer_generate(int handle, int on);
void tsn_model_set_rtag_rule(int port, int rule);

/* drops after the ingress arbiter, counted by ingress port (statistics kinds 9 to 12) */
enum tsn_late_drop {
  TSN_LATE_VLAN = 0,
  TSN_LATE_ADMISSION = 1,
  TSN_LATE_RECOVERY = 2,
  TSN_LATE_FAIL_SAFE = 3,
  TSN_LATE_KINDS = 4
};
/* admission refuses every frame that has a destination (a total cell limit of 0) */
void tsn_model_set_admission_closed(int closed);
/* frames of a stream handle are offered to a recovery instance of the FRER model, which covers
   every egress port of the stream; an eliminated frame leaves no copy */
void tsn_model_stream_recovery(int handle, int instance);
int64_t tsn_model_late_drops(int port, int kind);

/* lookups on the learning table at time t_ns: returns port mask, 0 when absent,
   -1 when the outcome is not predictable (aging window or a change within 100 ns) */
int tsn_model_fdb_lookup(uint64_t mac, int vid, double t_ns);
int tsn_model_fdb_count(void);
int tsn_model_learn_full(void);

/* receive: returns the frame id, the drop reason through *drop and the egress mask */
int tsn_model_rx(int port, const uint8_t *frame, int len, int flags, double t_ns, int *drop,
                 uint32_t *egress_mask, int *tclass);
int tsn_model_ambiguous(void);

/* sequence number of the copy of frame id to a port, received or generated, -1 if none */
int tsn_model_frame_seq(int id, int port);

/* expected egress bytes of frame id on a port (0 if none) */
int tsn_model_expected(int id, int port, uint8_t *out);

/* scoreboard */
int tsn_model_tx(int port, const uint8_t *frame, int len, int err, double t_ns, char *msg,
                 int msg_len);
void tsn_model_last_match(int *id, int *in_port, int *tclass, double *t_in);
int tsn_model_pending(int port);
int tsn_model_pending_all(void);
void tsn_model_pending_report(int port, char *msg, int msg_len);
/* the copies still queued for a port may be lost (transmit reset, link down) */
void tsn_model_release_port(int port);
/* the copies still queued for a port must never be sent */
void tsn_model_forbid_port(int port);
/* copies of the next received frames to these ports are optional */
void tsn_model_set_optional_mask(uint32_t mask);
/* receive time of the oldest required copy waiting for a port, or -1 */
double tsn_model_oldest_pending(int port);
/* frames of a port whose last byte arrived in [t0, t1] may be lost (receive reset) */
void tsn_model_release_ingress(int port, double t0_ns, double t1_ns);
/* core reset: every expectation becomes stale, tables and counters reset */
void tsn_model_core_reset(void);
int64_t tsn_model_counter(int port, int which);
void tsn_model_counter_add(int port, int which, int64_t n);

/* random traffic */
enum tsn_pattern {
  TSN_PAT_UNIFORM = 0,  /* xg among xg, g among g, doubly stochastic */
  TSN_PAT_HOTSPOT = 1,  /* port 0 takes 1G ports and part of the 10G ports */
  TSN_PAT_GIG = 2,      /* g among g only */
  TSN_PAT_MIX = 3,      /* unicast, broadcast, multicast, unknown, low load */
  TSN_PAT_MIXED = 4     /* rate-matched bursts across both speeds with replication */
};
void tsn_gen_exclude(uint32_t port_mask); /* ports left out by the next tsn_gen_init */
void tsn_gen_init(uint32_t seed, int pattern, int stations_per_port, int min_len, int max_len);
uint32_t tsn_gen_rand(void);
double tsn_gen_rate(int src, int dst);
uint64_t tsn_gen_station(int port, int index);
int tsn_gen_frame(int port, uint8_t *out);
int tsn_gen_directed(int src, int dst_kind, int dst_port, int len, int vlan_tag, int pcp,
                     int vid, uint8_t *out);
int tsn_gen_learn_frame(int port, int index, uint8_t *out);

/* rate-matched bursts for the throughput tests, uniform or hot-spot permutations */
void tsn_rate_init(uint32_t seed, int pattern, uint32_t port_mask);
int tsn_rate_frame(int port, uint8_t *out);
int tsn_rate_idle(int port);
int tsn_rate_pair_id(int a, int b);
uint32_t tsn_rate_pair_mask(int id);
int tsn_rate_mixed_check(void);

/* pcap files */
int tsn_pcap_open_read(const char *path);
int tsn_pcap_next(int handle, uint8_t *out, int max);
int tsn_pcap_open_write(const char *path);
int tsn_pcap_write(int handle, const uint8_t *frame, int len, double t_ns);
void tsn_pcap_close(int handle);

#ifdef __cplusplus
}
#endif

#endif
