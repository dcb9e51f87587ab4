#include <stdio.h>
#include <string.h>

#include "tsn_model.h"

#define MAX_FILES 64

static struct {
  FILE *f;
  int swapped;
} files[MAX_FILES];

static uint32_t swap32(uint32_t v, int s) {
  if (!s) return v;
  return (v >> 24) | ((v >> 8) & 0xFF00) | ((v << 8) & 0xFF0000) | (v << 24);
}

static int slot(FILE *f) {
  for (int i = 0; i < MAX_FILES; i++)
    if (!files[i].f) {
      files[i].f = f;
      files[i].swapped = 0;
      return i;
    }
  fclose(f);
  return -1;
}

int tsn_pcap_open_read(const char *path) {
  FILE *f = fopen(path, "rb");
  if (!f) return -1;
  uint32_t hdr[6];
  if (fread(hdr, 4, 6, f) != 6) {
    fclose(f);
    return -1;
  }
  int swapped;
  if (hdr[0] == 0xA1B2C3D4u || hdr[0] == 0xA1B23C4Du)
    swapped = 0;
  else if (hdr[0] == 0xD4C3B2A1u || hdr[0] == 0x4D3CB2A1u)
    swapped = 1;
  else {
    fclose(f);
    return -1;
  }
  if (swap32(hdr[5], swapped) != 1) { /* ethernet only */
    fclose(f);
    return -1;
  }
  int h = slot(f);
  if (h >= 0) files[h].swapped = swapped;
  return h;
}

/* returns the captured length, 0 at the end, -1 on a damaged file */
int tsn_pcap_next(int h, uint8_t *out, int max) {
  if (h < 0 || h >= MAX_FILES || !files[h].f) return -1;
  uint32_t rec[4];
  size_t n = fread(rec, 4, 4, files[h].f);
  if (n == 0) return 0;
  if (n != 4) return -1;
  uint32_t incl = swap32(rec[2], files[h].swapped);
  if ((int)incl > max) return -1;
  if (fread(out, 1, incl, files[h].f) != incl) return -1;
  return (int)incl;
}

int tsn_pcap_open_write(const char *path) {
  FILE *f = fopen(path, "wb");
  if (!f) return -1;
  uint32_t hdr[6] = {0xA1B23C4Du, 0x00040002u, 0, 0, 65535, 1};
  fwrite(hdr, 4, 6, f);
  return slot(f);
}

int tsn_pcap_write(int h, const uint8_t *frame, int len, double t_ns) {
  if (h < 0 || h >= MAX_FILES || !files[h].f) return -1;
  unsigned long long ns = (unsigned long long)(t_ns < 0 ? 0 : t_ns);
  uint32_t rec[4] = {(uint32_t)(ns / 1000000000ull), (uint32_t)(ns % 1000000000ull), (uint32_t)len,
                     (uint32_t)len};
  fwrite(rec, 4, 4, files[h].f);
  fwrite(frame, 1, len, files[h].f);
  fflush(files[h].f);
  return 0;
}

void tsn_pcap_close(int h) {
  if (h < 0 || h >= MAX_FILES || !files[h].f) return;
  fclose(files[h].f);
  files[h].f = NULL;
}
