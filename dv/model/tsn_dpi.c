#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "tsn_frer.h"
#include "tsn_model.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

static char message[512];

static uint8_t *bytes(const svOpenArrayHandle h) { return (uint8_t *)svGetArrayPtr(h); }

DPI_EXPORT void tsn_dpi_reset(void) { tsn_model_reset(); }

DPI_EXPORT void tsn_dpi_set_port(int port, int enable, int learn, int ingress_filter, int pvid,
                                 int default_pcp) {
  tsn_model_set_port(port, enable, learn, ingress_filter, pvid, default_pcp);
}

DPI_EXPORT void tsn_dpi_set_link(int port, int up) { tsn_model_set_link(port, up); }
DPI_EXPORT void tsn_dpi_set_vlan_aware(int on) { tsn_model_set_vlan_aware(on); }
DPI_EXPORT void tsn_dpi_set_pcp_class(int pcp, int tclass) { tsn_model_set_pcp_class(pcp, tclass); }

DPI_EXPORT void tsn_dpi_set_vlan(int vid, int valid, int member, int untag) {
  tsn_model_set_vlan(vid, valid, (uint32_t)member, (uint32_t)untag);
}

DPI_EXPORT int tsn_dpi_fdb_static(long long mac, int vid, int mask) {
  return tsn_model_fdb_static((uint64_t)mac, vid, (uint32_t)mask);
}

DPI_EXPORT int tsn_dpi_fdb_lookup(long long mac, int vid, double t_ns) {
  return tsn_model_fdb_lookup((uint64_t)mac, vid, t_ns);
}

DPI_EXPORT void tsn_dpi_stream_null(long long mac, int vid, int handle) {
  tsn_model_stream_null((uint64_t)mac, vid, handle);
}

DPI_EXPORT void tsn_dpi_fail_safe_mark(int handle, int marked) {
  tsn_model_fail_safe_mark(handle, marked);
}

DPI_EXPORT void tsn_dpi_set_fail_safe(int on) { tsn_model_set_fail_safe(on); }

DPI_EXPORT void tsn_dpi_set_aging(int enable, int period) {
  tsn_model_set_aging(enable, (uint32_t)period);
}

DPI_EXPORT int tsn_dpi_rx(int port, const svOpenArrayHandle data, int len, int flags, double t_ns,
                          int *drop, int *egress, int *tclass) {
  uint32_t mask = 0;
  int id = tsn_model_rx(port, bytes(data), len, flags, t_ns, drop, &mask, tclass);
  *egress = (int)mask;
  return id;
}

DPI_EXPORT int tsn_dpi_tx(int port, const svOpenArrayHandle data, int len, int err, double t_ns) {
  return tsn_model_tx(port, bytes(data), len, err, t_ns, message, sizeof(message));
}

DPI_EXPORT const char *tsn_dpi_message(void) { return message; }

DPI_EXPORT void tsn_dpi_last_match(int *id, int *in_port, int *tclass, double *t_in) {
  tsn_model_last_match(id, in_port, tclass, t_in);
}

DPI_EXPORT int tsn_dpi_pending(int port) { return tsn_model_pending(port); }
DPI_EXPORT int tsn_dpi_pending_all(void) { return tsn_model_pending_all(); }

DPI_EXPORT const char *tsn_dpi_pending_report(int port) {
  tsn_model_pending_report(port, message, sizeof(message));
  return message;
}

DPI_EXPORT void tsn_dpi_release_port(int port) { tsn_model_release_port(port); }

DPI_EXPORT void tsn_dpi_release_ingress(int port, double t0, double t1) {
  tsn_model_release_ingress(port, t0, t1);
}

DPI_EXPORT void tsn_dpi_core_reset(void) { tsn_model_core_reset(); }
DPI_EXPORT long long tsn_dpi_counter(int port, int which) { return tsn_model_counter(port, which); }

DPI_EXPORT void tsn_dpi_set_admission_closed(int closed) { tsn_model_set_admission_closed(closed); }
DPI_EXPORT void tsn_dpi_stream_recovery(int handle, int instance) {
  tsn_model_stream_recovery(handle, instance);
}
DPI_EXPORT long long tsn_dpi_late_drops(int port, int kind) {
  return tsn_model_late_drops(port, kind);
}
DPI_EXPORT int tsn_dpi_ambiguous(void) { return tsn_model_ambiguous(); }
DPI_EXPORT int tsn_dpi_fdb_count(void) { return tsn_model_fdb_count(); }
DPI_EXPORT int tsn_dpi_learn_full(void) { return tsn_model_learn_full(); }

DPI_EXPORT int tsn_dpi_expected(int id, int port, const svOpenArrayHandle out) {
  return tsn_model_expected(id, port, bytes(out));
}

DPI_EXPORT int tsn_dpi_fcs_ok(const svOpenArrayHandle data, int len) {
  return tsn_fcs_ok(bytes(data), len);
}

DPI_EXPORT void tsn_dpi_fcs_append(const svOpenArrayHandle data, int len_without_fcs) {
  tsn_fcs_append(bytes(data), len_without_fcs);
}

/* fields compared against the tshark dissection of the captures */
DPI_EXPORT const char *tsn_dpi_describe(const svOpenArrayHandle data, int len) {
  tsn_parse_t p;
  tsn_parse(bytes(data), len, &p);
  int n = snprintf(message, sizeof(message), "len=%d vlan=", len);
  for (int i = 0; i < p.tags; i++)
    n += snprintf(message + n, sizeof(message) - n, "%s%d/%d", i ? "," : "", p.vid[i], p.pcp[i]);
  n += snprintf(message + n, sizeof(message) - n, " rtag=");
  if (p.rtag) n += snprintf(message + n, sizeof(message) - n, "%d", p.rtag_seq);
  n += snprintf(message + n, sizeof(message) - n, " ptp=");
  if (p.ptp)
    snprintf(message + n, sizeof(message) - n, "%d/%d/%d", p.ptp_type, p.ptp_seq, p.ptp_domain);
  return message;
}

DPI_EXPORT void tsn_dpi_gen_init(int seed, int pattern, int stations, int min_len, int max_len) {
  tsn_gen_init((uint32_t)seed, pattern, stations, min_len, max_len);
}

DPI_EXPORT int tsn_dpi_gen_rand(void) { return (int)tsn_gen_rand(); }
DPI_EXPORT double tsn_dpi_gen_rate(int src, int dst) { return tsn_gen_rate(src, dst); }
DPI_EXPORT long long tsn_dpi_gen_station(int port, int index) {
  return (long long)tsn_gen_station(port, index);
}

DPI_EXPORT int tsn_dpi_gen_frame(int port, const svOpenArrayHandle out) {
  return tsn_gen_frame(port, bytes(out));
}

DPI_EXPORT int tsn_dpi_gen_directed(int src, int kind, int dst, int len, int tag, int pcp, int vid,
                                    const svOpenArrayHandle out) {
  return tsn_gen_directed(src, kind, dst, len, tag, pcp, vid, bytes(out));
}

DPI_EXPORT int tsn_dpi_gen_learn(int port, int index, const svOpenArrayHandle out) {
  return tsn_gen_learn_frame(port, index, bytes(out));
}

DPI_EXPORT int tsn_dpi_pcap_open_read(const char *path) { return tsn_pcap_open_read(path); }

DPI_EXPORT int tsn_dpi_pcap_next(int h, const svOpenArrayHandle out) {
  return tsn_pcap_next(h, bytes(out), svSize(out, 1));
}

DPI_EXPORT int tsn_dpi_pcap_open_write(const char *path) { return tsn_pcap_open_write(path); }

DPI_EXPORT int tsn_dpi_pcap_write(int h, const svOpenArrayHandle data, int len, double t_ns) {
  return tsn_pcap_write(h, bytes(data), len, t_ns);
}

DPI_EXPORT void tsn_dpi_pcap_close(int h) { tsn_pcap_close(h); }

DPI_EXPORT void tsn_dpi_forbid_port(int port) { tsn_model_forbid_port(port); }
DPI_EXPORT void tsn_dpi_set_optional_mask(int mask) { tsn_model_set_optional_mask((uint32_t)mask); }
DPI_EXPORT double tsn_dpi_oldest_pending(int port) { return tsn_model_oldest_pending(port); }
DPI_EXPORT void tsn_dpi_gen_exclude(int mask) { tsn_gen_exclude((uint32_t)mask); }


DPI_EXPORT void tsn_dpi_frer_reset(void) { tsn_frer_reset(); }

DPI_EXPORT void tsn_dpi_frer_configure(int instance, int enable, int algorithm, int history_length,
                                       int reset_msec, int take_no_sequence, int latent_enable,
                                       int latent_paths, int latent_difference,
                                       int latent_period_msec, int latent_reset_msec) {
  tsn_frer_config_t c;
  c.enable = enable;
  c.algorithm = algorithm;
  c.history_length = history_length;
  c.reset_msec = reset_msec;
  c.take_no_sequence = take_no_sequence;
  c.latent_enable = latent_enable;
  c.latent_paths = latent_paths;
  c.latent_difference = latent_difference;
  c.latent_period_msec = latent_period_msec;
  c.latent_reset_msec = latent_reset_msec;
  tsn_frer_configure(instance, &c);
}

DPI_EXPORT int tsn_dpi_frer_recover(int instance, int seq) { return tsn_frer_recover(instance, seq); }
DPI_EXPORT int tsn_dpi_frer_tick(void) { return tsn_frer_tick(); }
DPI_EXPORT int tsn_dpi_frer_counter(int instance, int which) {
  return (int)tsn_frer_counter(instance, which);
}
DPI_EXPORT int tsn_dpi_frer_latent_faults(int instance) { return tsn_frer_latent_faults(instance); }
DPI_EXPORT int tsn_dpi_frer_generate(int generator) { return tsn_frer_generate(generator); }
DPI_EXPORT void tsn_dpi_frer_generator_set(int generator, int next) {
  tsn_frer_generator_set(generator, next);
}

DPI_EXPORT int tsn_dpi_frer_generator_next(int generator) {
  return tsn_frer_generator_next(generator);
}

DPI_EXPORT int tsn_dpi_rtag_insert(const svOpenArrayHandle frame, int len, int seq) {
  return tsn_rtag_insert(bytes(frame), len, seq);
}

DPI_EXPORT int tsn_dpi_rtag_remove(const svOpenArrayHandle frame, int len) {
  int seq = -1;
  int n = tsn_rtag_remove(bytes(frame), len, &seq);
  return n < 0 ? -1 : (seq << 16) | n;
}

DPI_EXPORT void tsn_dpi_stream_source(long long mac, int vid, int handle) {
  tsn_model_stream_source((uint64_t)mac, vid, handle);
}

DPI_EXPORT void tsn_dpi_frer_generate_on(int handle, int on) { tsn_model_frer_generate(handle, on); }
DPI_EXPORT void tsn_dpi_set_rtag_rule(int port, int rule) { tsn_model_set_rtag_rule(port, rule); }
DPI_EXPORT int tsn_dpi_frame_seq(int id, int port) { return tsn_model_frame_seq(id, port); }
