#include <cstring>
#include <string>
#include <vector>

#include "svdpi.h"

struct phk_state_ram_t {
  std::string path;
  int width;
  long long writes;
  long long reads;
  long long corrected;
  long long doubles;
  long long lost;
};

static std::vector<phk_state_ram_t> state_rams;

extern "C" {

int phk_state_ram_add(const char *path, int width) {
  state_rams.push_back({path, width, 0, 0, 0, 0, 0});
  return (int)state_rams.size() - 1;
}

void phk_state_ram_seen(int handle, svBit wr_en, svBit rd_en, svBit corrected, svBit double_bit,
                        svBit lost) {
  if (handle < 0 || handle >= (int)state_rams.size()) return;
  phk_state_ram_t &ram = state_rams[handle];
  ram.writes += wr_en;
  ram.reads += rd_en;
  ram.corrected += corrected;
  ram.doubles += double_bit;
  ram.lost += lost;
}

void phk_state_ram_clear(void) {
  for (auto &ram : state_rams) ram.writes = ram.reads = ram.corrected = ram.doubles = ram.lost = 0;
}

// coded word width of the first RAM whose path contains where, 0 when none does
int phk_state_ram_width(const char *where) {
  for (const auto &ram : state_rams)
    if (strstr(ram.path.c_str(), where) != nullptr) return ram.width;
  return 0;
}

// sums over every RAM whose path contains where, and returns how many matched
int phk_state_ram_counts(const char *where, long long *writes, long long *reads,
                         long long *corrected, long long *doubles, long long *lost) {
  int matched = 0;
  *writes = *reads = *corrected = *doubles = *lost = 0;
  for (const auto &ram : state_rams) {
    if (strstr(ram.path.c_str(), where) == nullptr) continue;
    matched++;
    *writes += ram.writes;
    *reads += ram.reads;
    *corrected += ram.corrected;
    *doubles += ram.doubles;
    *lost += ram.lost;
  }
  return matched;
}
}
