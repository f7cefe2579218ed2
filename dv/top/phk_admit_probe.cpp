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

struct phk_admit_ack_t {
  unsigned int node;
  unsigned int seen_time;
  unsigned int acker;
  unsigned int cls;
  unsigned int mode;
};

static std::deque<phk_admit_head_t> admit_heads;
static std::deque<phk_admit_ack_t> admit_acks;
static bool admit_acks_kept = false;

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

// sequenced acknowledgements are kept only while a test asks for them
void phk_admit_ack_keep(int keep) {
  admit_acks_kept = keep != 0;
  admit_acks.clear();
}

void phk_admit_ack_seen(unsigned int node, unsigned int seen_time, unsigned int acker,
                        unsigned int cls, unsigned int mode) {
  if (admit_acks_kept) admit_acks.push_back({node, seen_time, acker, cls, mode});
}

int phk_admit_ack_next(int *node, int *seen_time, int *acker, int *cls, int *mode) {
  if (admit_acks.empty()) return 0;
  const phk_admit_ack_t &ack = admit_acks.front();
  *node = ack.node;
  *seen_time = ack.seen_time;
  *acker = ack.acker;
  *cls = ack.cls;
  *mode = ack.mode;
  admit_acks.pop_front();
  return 1;
}
}
