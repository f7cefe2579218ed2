#include <deque>

#include "svdpi.h"

struct phk_admit_head_t {
  unsigned int node;
  unsigned int send_time;
  unsigned int vc;
  unsigned int birth;
  unsigned int src;
  unsigned int dest;
  unsigned int cls;
  unsigned int seq;
  unsigned int len;
  unsigned int mode;
};

static std::deque<phk_admit_head_t> admit_heads;

extern "C" {

void phk_admit_head_seen(unsigned int node, unsigned int send_time, unsigned int vc,
                         unsigned int birth, unsigned int src, unsigned int dest, unsigned int cls,
                         unsigned int seq, unsigned int len, unsigned int mode) {
  admit_heads.push_back({node, send_time, vc, birth, src, dest, cls, seq, len, mode});
}

void phk_admit_head_clear(void) { admit_heads.clear(); }

// oldest report first, 0 when none is left
int phk_admit_head_next(int *node, int *send_time, int *vc, int *birth, int *src, int *dest,
                        int *cls, int *seq, int *len, int *mode) {
  if (admit_heads.empty()) return 0;
  const phk_admit_head_t &head = admit_heads.front();
  *node = head.node;
  *send_time = head.send_time;
  *vc = head.vc;
  *birth = head.birth;
  *src = head.src;
  *dest = head.dest;
  *cls = head.cls;
  *seq = head.seq;
  *len = head.len;
  *mode = head.mode;
  admit_heads.pop_front();
  return 1;
}
}
