#include <cstddef>
#include <vector>

#include "svdpi.h"

#define PHK_PROBE_NODES 64

struct phk_landing_t {
  unsigned int src;
  unsigned int cls;
  unsigned int seq;
  unsigned int mode;
};

static std::vector<phk_landing_t> landed[PHK_PROBE_NODES];

extern "C" {

void phk_landing_seen(unsigned int node, unsigned int src, unsigned int cls, unsigned int seq,
                      unsigned int mode) {
  if (node < PHK_PROBE_NODES) landed[node].push_back({src, cls, seq, mode});
}

void phk_landing_clear(void) {
  for (auto &heads : landed) heads.clear();
}

int phk_landing_count(unsigned int node) {
  return node < PHK_PROBE_NODES ? (int)landed[node].size() : 0;
}

// place of the first head of the flow in this mode among those landed at node, or -1
int phk_landing_find(unsigned int node, unsigned int src, unsigned int cls, unsigned int mode,
                     int *seq) {
  if (node >= PHK_PROBE_NODES) return -1;
  for (std::size_t i = 0; i < landed[node].size(); i++) {
    const phk_landing_t &head = landed[node][i];
    if (head.src == src && head.cls == cls && head.mode == mode) {
      *seq = (int)head.seq;
      return (int)i;
    }
  }
  return -1;
}

// head at this place among those landed at node, 0 when there is none
int phk_landing_at(unsigned int node, int place, int *src, int *cls, int *seq, int *mode) {
  if (node >= PHK_PROBE_NODES || place < 0 || (std::size_t)place >= landed[node].size()) return 0;
  const phk_landing_t &head = landed[node][place];
  *src = (int)head.src;
  *cls = (int)head.cls;
  *seq = (int)head.seq;
  *mode = (int)head.mode;
  return 1;
}
}
