#include <cstdint>
#include <cstring>

#include "svdpi.h"

#define PHK_PROBE_NODES 64
#define PHK_PROBE_WORDS 8

static uint32_t tile_cfg[PHK_PROBE_NODES][PHK_PROBE_WORDS];
static int tile_seen[PHK_PROBE_NODES];

extern "C" {

void phk_tile_cfg_seen(unsigned int node, unsigned int words, const svBitVecVal *value) {
  if (node >= PHK_PROBE_NODES || words > PHK_PROBE_WORDS) return;
  memcpy(tile_cfg[node], value, words * sizeof(uint32_t));
  tile_seen[node] = 1;
}

// returns 0 for a node that has not reported yet
int phk_tile_cfg_read(unsigned int node, unsigned int words, svBitVecVal *value) {
  if (node >= PHK_PROBE_NODES || !tile_seen[node] || words > PHK_PROBE_WORDS) return 0;
  memcpy(value, tile_cfg[node], words * sizeof(uint32_t));
  return 1;
}
}
