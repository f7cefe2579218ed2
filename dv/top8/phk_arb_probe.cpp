#include <cstdint>
#include <cstdio>
#include <cstring>

#include "svdpi.h"

#define PROBE_NODES 64
#define PROBE_PORTS 5
#define PROBE_COUNTERS 15

// counter order of phk_arb_probe.sv
enum {
  WON_ALONE, WON_OLDER, WON_TIE, LOST_OLDER, LOST_TIE, LOST_YOUNGER, LOST_CLASS,
  HEAD_WON, HEAD_LOST_OLDER, HEAD_LOST_TIE, ACCEPT_LOST, SENT, HEAD_WAIT, BODY_WAIT, HEAD_SENT
};

static uint64_t counts[PROBE_NODES][PROBE_PORTS][PROBE_COUNTERS];
static uint64_t cycles_start;
static const char *port_names[PROBE_PORTS] = {"L", "E", "W", "N", "S"};

static double ratio(uint64_t part, uint64_t whole) {
  return whole ? double(part) / double(whole) : 0.0;
}

static uint64_t contested(const uint64_t *c) {
  return c[WON_OLDER] + c[WON_TIE] + c[LOST_OLDER] + c[LOST_TIE] + c[LOST_YOUNGER] + c[LOST_CLASS];
}

static uint64_t won(const uint64_t *c) { return c[WON_OLDER] + c[WON_TIE]; }

static void map(const char *title, int mesh_x, int mesh_y, int port,
                double (*value)(const uint64_t *)) {
  printf("arb probe, %s\n", title);
  for (int y = mesh_y - 1; y >= 0; y--) {
    printf("  y=%d ", y);
    for (int x = 0; x < mesh_x; x++) printf(" %5.3f", value(counts[y * mesh_x + x][port]));
    printf("\n");
  }
}

static double win_share(const uint64_t *c) { return ratio(won(c), contested(c)); }
static double tie_share(const uint64_t *c) {
  return ratio(c[LOST_TIE], c[LOST_OLDER] + c[LOST_TIE]);
}
static double head_wait(const uint64_t *c) { return ratio(c[HEAD_WAIT], c[HEAD_SENT]); }
static double body_wait(const uint64_t *c) { return ratio(c[BODY_WAIT], c[SENT]); }
static double head_loss_share(const uint64_t *c) {
  return ratio(c[HEAD_LOST_OLDER] + c[HEAD_LOST_TIE], c[LOST_OLDER] + c[LOST_TIE]);
}

extern "C" {

void phk_arb_probe_add(unsigned int node, const svBitVecVal *value) {
  if (node >= PROBE_NODES) return;
  for (int port = 0; port < PROBE_PORTS; port++) {
    for (int counter = 0; counter < PROBE_COUNTERS; counter++) {
      int bit = (port * PROBE_COUNTERS + counter) * 8;
      counts[node][port][counter] += (value[bit / 32] >> (bit % 32)) & 0xff;
    }
  }
}

void phk_arb_probe_clear() { memset(counts, 0, sizeof(counts)); }

// Losses are counted against the oldest flit of the winner's class at the losing port, per
// output port and allocator iteration, so one waiting flit can lose several times a cycle.
void phk_arb_probe_report(const char *label, int mesh_x, int mesh_y) {
  uint64_t total[PROBE_PORTS][PROBE_COUNTERS] = {};
  for (int node = 0; node < mesh_x * mesh_y; node++)
    for (int port = 0; port < PROBE_PORTS; port++)
      for (int counter = 0; counter < PROBE_COUNTERS; counter++)
        total[port][counter] += counts[node][port][counter];

  printf("arb probe, %s, switch grants per input port summed over the routers\n", label);
  printf("  port        sent   uncontested  won older    won tie  lost older   lost tie  lost younger"
         "  lost class  head won  head lost older  head lost tie  accept lost   head wait   body wait"
         "   head sent\n");
  for (int port = 0; port < PROBE_PORTS; port++) {
    const uint64_t *c = total[port];
    printf("  %-4s  %10llu  %12llu  %9llu  %9llu  %10llu  %9llu  %12llu  %10llu  %8llu  %15llu  %13llu"
           "  %11llu  %10llu  %10llu  %10llu\n",
           port_names[port], (unsigned long long)c[SENT], (unsigned long long)c[WON_ALONE],
           (unsigned long long)c[WON_OLDER], (unsigned long long)c[WON_TIE],
           (unsigned long long)c[LOST_OLDER], (unsigned long long)c[LOST_TIE],
           (unsigned long long)c[LOST_YOUNGER], (unsigned long long)c[LOST_CLASS],
           (unsigned long long)c[HEAD_WON], (unsigned long long)c[HEAD_LOST_OLDER],
           (unsigned long long)c[HEAD_LOST_TIE], (unsigned long long)c[ACCEPT_LOST],
           (unsigned long long)c[HEAD_WAIT], (unsigned long long)c[BODY_WAIT],
           (unsigned long long)c[HEAD_SENT]);
  }

  char title[160];
  snprintf(title, sizeof(title), "%s, local input port, contests won over contests entered", label);
  map(title, mesh_x, mesh_y, 0, win_share);
  snprintf(title, sizeof(title), "%s, local input port, losses at equal age over all losses", label);
  map(title, mesh_x, mesh_y, 0, tie_share);
  snprintf(title, sizeof(title), "%s, local input port, losses of a head over all losses", label);
  map(title, mesh_x, mesh_y, 0, head_loss_share);
  snprintf(title, sizeof(title), "%s, local input port, cycles without a free output vc per head", label);
  map(title, mesh_x, mesh_y, 0, head_wait);
  snprintf(title, sizeof(title), "%s, local input port, cycles without credit per flit sent", label);
  map(title, mesh_x, mesh_y, 0, body_wait);

  printf("arb probe, %s, per router and input port: sent, contests won/entered, lost older,"
         " lost tie, head lost, head wait, body wait\n", label);
  for (int node = 0; node < mesh_x * mesh_y; node++) {
    printf("  node %2d (%d,%d)", node, node % mesh_x, node / mesh_x);
    for (int port = 0; port < PROBE_PORTS; port++) {
      const uint64_t *c = counts[node][port];
      printf("  %s %6llu %6llu/%-6llu %6llu %6llu %6llu %7llu %7llu", port_names[port],
             (unsigned long long)c[SENT], (unsigned long long)won(c),
             (unsigned long long)contested(c), (unsigned long long)c[LOST_OLDER],
             (unsigned long long)c[LOST_TIE],
             (unsigned long long)(c[HEAD_LOST_OLDER] + c[HEAD_LOST_TIE]),
             (unsigned long long)c[HEAD_WAIT], (unsigned long long)c[BODY_WAIT]);
    }
    printf("\n");
  }
  fflush(stdout);
}
}
