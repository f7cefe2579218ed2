#include <cstdint>
#include <cstring>

#define PHK_FAULT_SLOTS 16
#define PHK_FAULT_WHERE 256

typedef struct {
  int armed;
  int applied;
  char where[PHK_FAULT_WHERE];
  int match_lsb;
  int match_width;
  uint64_t match_value;
  int flip_a;
  int flip_b;
} phk_fault_t;

static phk_fault_t faults[PHK_FAULT_SLOTS];
static int armed_count;

extern "C" {

// arm a fault for the next write into a ram whose instance path contains where
int phk_fault_add(const char *where, int match_lsb, int match_width, long long match_value,
                  int flip_a, int flip_b) {
  for (int slot = 0; slot < PHK_FAULT_SLOTS; slot++) {
    if (faults[slot].armed) continue;
    phk_fault_t *fault = &faults[slot];
    memset(fault, 0, sizeof(*fault));
    strncpy(fault->where, where, PHK_FAULT_WHERE - 1);
    fault->armed = 1;
    fault->match_lsb = match_lsb;
    fault->match_width = match_width;
    fault->match_value = (uint64_t)match_value;
    fault->flip_a = flip_a;
    fault->flip_b = flip_b;
    armed_count++;
    return slot;
  }
  return -1;
}

int phk_fault_pending(void) { return armed_count; }

int phk_fault_lookup(const char *path, int slot, int *match_lsb, int *match_width,
                     long long *match_value, int *flip_a, int *flip_b) {
  if (slot < 0 || slot >= PHK_FAULT_SLOTS) return 0;
  phk_fault_t *fault = &faults[slot];
  if (!fault->armed || strstr(path, fault->where) == NULL) return 0;
  *match_lsb = fault->match_lsb;
  *match_width = fault->match_width;
  *match_value = (long long)fault->match_value;
  *flip_a = fault->flip_a;
  *flip_b = fault->flip_b;
  return 1;
}

void phk_fault_applied(int slot) {
  if (slot < 0 || slot >= PHK_FAULT_SLOTS || !faults[slot].armed) return;
  faults[slot].armed = 0;
  faults[slot].applied = 1;
  armed_count--;
}

int phk_fault_was_applied(int slot) {
  return slot >= 0 && slot < PHK_FAULT_SLOTS && faults[slot].applied;
}

void phk_fault_clear(void) {
  memset(faults, 0, sizeof(faults));
  armed_count = 0;
}

}
