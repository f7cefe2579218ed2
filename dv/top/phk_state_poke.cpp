#include <cstring>
#include <string>
#include <vector>

#include "svdpi.h"

// One word of one state table RAM is damaged in place twice: the first copy after the last
// write of the word that the test names, the other copy once a write-back waits, which can
// only be this word's because no other word of the RAM is damaged. Reads of the word while it
// still waits are counted after the second damage.
enum { POKE_IDLE, POKE_CAPTURE, POKE_SECOND_WRITE, POKE_FIRST_DUE, POKE_WAIT_PENDING, POKE_DONE };

static std::vector<std::string> poke_paths;
static std::string poke_where;
static int poke_stage = POKE_IDLE;
static int poke_handle = -1;
static int poke_addr = -1;
static int poke_first_copy = 0;
static int poke_flip_a = 0;
static int poke_flip_b = 1;
static long long poke_pending_reads = 0;
static long long poke_word_reads = 0;

extern "C" {

int phk_state_poke_add(const char *path) {
  poke_paths.push_back(path);
  return (int)poke_paths.size() - 1;
}

void phk_state_poke_arm(const char *where, int first_copy, int flip_a, int flip_b) {
  poke_where = where;
  poke_stage = POKE_CAPTURE;
  poke_handle = -1;
  poke_addr = -1;
  poke_first_copy = first_copy;
  poke_flip_a = flip_a;
  poke_flip_b = flip_b;
  poke_pending_reads = 0;
  poke_word_reads = 0;
}

int phk_state_poke_result(long long *pending_reads, long long *word_reads) {
  *pending_reads = poke_pending_reads;
  *word_reads = poke_word_reads;
  return poke_stage;
}

int phk_state_poke_step(int handle, svBit wr_en, int wr_addr, svBit rd_en, int rd_addr, svBit pending, int *copy,
                        int *addr, int *flip_a, int *flip_b) {
  if (poke_stage == POKE_IDLE || poke_stage == POKE_DONE) {
    if (poke_stage == POKE_DONE && handle == poke_handle && rd_en && rd_addr == poke_addr) {
      poke_word_reads++;
      if (pending) poke_pending_reads++;
    }
    return 0;
  }
  if (poke_stage == POKE_CAPTURE) {
    if (handle < 0 || handle >= (int)poke_paths.size()) return 0;
    if (strstr(poke_paths[handle].c_str(), poke_where.c_str()) == nullptr || !wr_en) return 0;
    poke_handle = handle;
    poke_addr = wr_addr;
    poke_stage = POKE_SECOND_WRITE;
    return 0;
  }
  if (handle != poke_handle) return 0;
  *addr = poke_addr;
  *flip_a = poke_flip_a;
  *flip_b = poke_flip_b;
  switch (poke_stage) {
    case POKE_SECOND_WRITE:
      if (wr_en && wr_addr == poke_addr) poke_stage = POKE_FIRST_DUE;
      return 0;
    case POKE_FIRST_DUE:
      if (wr_en && wr_addr == poke_addr) return 0;
      *copy = poke_first_copy;
      poke_stage = POKE_WAIT_PENDING;
      return 1;
    case POKE_WAIT_PENDING:
      if (!pending) return 0;
      *copy = 1 - poke_first_copy;
      poke_stage = POKE_DONE;
      return 1;
    default:
      return 0;
  }
}

}
