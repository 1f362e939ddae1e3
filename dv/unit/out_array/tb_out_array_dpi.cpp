// =============================================================================
// tb_out_array_dpi.cpp
// Expected write requests of the output array and finalize
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>

#include "ew_model.h"
#include "svdpi.h"

namespace {

constexpr int kRows = 8;
constexpr int kLanes = 64;
constexpr int kAccs = 4;
constexpr int kSlots = 4;
constexpr int kKindData = 0;
constexpr int kKindEnd = 1;

struct Beat {
  int kind;
  int cmd;
  uint64_t addr;
  int first;
  int last;
  int len;
  uint64_t strb;
  uint32_t data[16];
  int status;
  uint32_t detail;
  int flags;
};

struct Slot {
  int status = 0;
  uint32_t detail = 0;
  bool nonfinite = false;
};

uint32_t g_acc[kRows][kAccs * kLanes];
int g_shift[kRows];
uint32_t g_p[kRows];
int g_vis[kRows];
uint16_t g_v[256];
int g_dim = 64;
int g_rows = 8;
int g_cmd = 0;
int g_cmd_last = 0;
uint64_t g_o_addr = 0;
uint64_t g_lse_addr = 0;
uint32_t g_l[kRows];
int32_t g_m[kRows];
int g_m_valid[kRows];
int g_nan[kRows];
Slot g_slot[kSlots];
std::deque<Beat> g_beats;

int acc_index(int t, int e) {
  int a;
  if (g_dim == 256) {
    a = e / kLanes;
  } else if (g_dim == 128) {
    a = e / kLanes + 2 * (t % 2);
  } else {
    a = t % 4;
  }
  return a * kLanes + e % kLanes;
}

// Row outputs per section 4.7, with the accumulators as the bank
bool finalize_row(int r, uint16_t *out, uint32_t *lse) {
  if (g_nan[r]) {
    for (int e = 0; e < g_dim; e++) out[e] = 0x7FC0;
    *lse = 0x7FC00000u;
    return true;
  }
  if (!g_m_valid[r]) {
    for (int e = 0; e < g_dim; e++) out[e] = 0;
    *lse = 0xFF800000u;
    return false;
  }
  const uint32_t *b = g_acc[r];
  bool nan = false;
  for (int e = 0; e < g_dim; e++) {
    int c = e / kLanes;
    int n = e % kLanes;
    uint32_t o;
    if (g_dim == 256) {
      o = b[c * kLanes + n];
    } else if (g_dim == 128) {
      o = ew_k_add32(b[c * kLanes + n], b[(c + 2) * kLanes + n]);
    } else {
      o = ew_k_add32(ew_k_add32(b[e], b[kLanes + e]), ew_k_add32(b[2 * kLanes + e], b[3 * kLanes + e]));
    }
    out[e] = ew_k_normalize(o, g_l[r]);
    if ((out[e] & 0x7FFFu) > 0x7F80u) nan = true;
  }
  *lse = ew_k_lse(g_m[r], g_l[r]);
  if ((*lse & 0x7FFFFFFFu) > 0x7F800000u) nan = true;
  return nan;
}

}  // namespace

extern "C" {

void oa_reset() {
  for (int s = 0; s < kSlots; s++) g_slot[s] = Slot();
  g_beats.clear();
}

void oa_pass_begin(int cmd, int dcode, int rows, int64_t o_addr, int64_t lse_addr, int cmd_last) {
  g_cmd = cmd;
  g_dim = 64 << dcode;
  g_rows = rows;
  g_o_addr = uint64_t(o_addr);
  g_lse_addr = uint64_t(lse_addr);
  g_cmd_last = cmd_last;
  for (int r = 0; r < kRows; r++) {
    for (int i = 0; i < kAccs * kLanes; i++) g_acc[r][i] = 0;
  }
}

void oa_page_shift(int row, int shift) { g_shift[row] = shift; }

// Rescale happens once per page, before its first product
void oa_page_begin() {
  for (int r = 0; r < kRows; r++) {
    if (!g_shift[r]) continue;
    for (int i = 0; i < kAccs * kLanes; i++) g_acc[r][i] = ew_k_rescale(g_acc[r][i], g_shift[r]);
  }
}

void oa_stage_p(int row, uint32_t p, int vis) {
  g_p[row] = p;
  g_vis[row] = vis;
}

void oa_stage_v(int e, int v) { g_v[e] = uint16_t(v); }

void oa_token(int tok) {
  for (int r = 0; r < kRows; r++) {
    if (!g_vis[r]) continue;
    for (int e = 0; e < g_dim; e++) {
      uint32_t &a = g_acc[r][acc_index(tok, e)];
      a = ew_k_fma_pv(a, g_p[r], g_v[e]);
    }
  }
}

void oa_row_state(int row, uint32_t l, int m, int m_valid, int nan) {
  g_l[row] = l;
  g_m[row] = m;
  g_m_valid[row] = m_valid;
  g_nan[row] = nan;
}

// Expected requests of the pass: rows, LSE beat, end of command
void oa_pass_end(int err, int detail) {
  Slot &slot = g_slot[g_cmd];
  if (err == 0) {
    uint32_t lse[kRows];
    bool nan = false;
    for (int r = 0; r < g_rows; r++) {
      uint16_t out[256];
      if (finalize_row(r, out, &lse[r])) nan = true;
      int row_bytes = 2 * g_dim;
      int beats = row_bytes / 64;
      uint64_t row_addr = g_o_addr + uint64_t(r) * uint64_t(row_bytes);
      int len = 0;
      for (int b = 0; b < beats; b++) {
        Beat beat = {};
        beat.kind = kKindData;
        beat.cmd = g_cmd;
        beat.addr = row_addr + 64u * uint64_t(b);
        int pos = int((beat.addr >> 6) & 3u);
        beat.first = (b == 0) || pos == 0;
        beat.last = (b == beats - 1) || pos == 3;
        if (beat.first) {
          int to_boundary = 4 - pos;
          int to_end = beats - b;
          len = (to_boundary < to_end ? to_boundary : to_end) - 1;
        }
        beat.len = len;
        beat.strb = ~uint64_t(0);
        for (int w = 0; w < 16; w++) {
          beat.data[w] = uint32_t(out[32 * b + 2 * w]) | (uint32_t(out[32 * b + 2 * w + 1]) << 16);
        }
        g_beats.push_back(beat);
      }
    }
    Beat beat = {};
    beat.kind = kKindData;
    beat.cmd = g_cmd;
    beat.addr = g_lse_addr & ~uint64_t(63);
    beat.first = 1;
    beat.last = 1;
    for (int r = 0; r < g_rows; r++) {
      int word = int((g_lse_addr >> 2) & 15u) + r;
      beat.data[word] = lse[r];
      beat.strb |= uint64_t(0xF) << (4 * word);
    }
    g_beats.push_back(beat);
    if (nan) slot.nonfinite = true;
  } else if (slot.status == 0) {
    slot.status = err;
    slot.detail = uint32_t(detail);
  }
  if (g_cmd_last) {
    Beat beat = {};
    beat.kind = kKindEnd;
    beat.cmd = g_cmd;
    beat.status = slot.status;
    beat.detail = slot.detail;
    beat.flags = slot.nonfinite ? 1 : 0;
    g_beats.push_back(beat);
    slot = Slot();
  }
}

// Compares one request; returns 0 when it matches
int oa_check(int kind, int cmd, int64_t addr, int first, int last, int len,
             const svBitVecVal *strb, const svBitVecVal *data, int status, int detail,
             int flags) {
  if (g_beats.empty()) {
    printf("ERROR: unexpected write request kind %d addr %llx\n", kind,
           (unsigned long long)addr);
    return 1;
  }
  Beat e = g_beats.front();
  g_beats.pop_front();
  int bad = 0;
  if (kind != e.kind || cmd != e.cmd) bad = 1;
  if (e.kind == kKindData) {
    uint64_t s = uint64_t(strb[0]) | (uint64_t(strb[1]) << 32);
    if (uint64_t(addr) != e.addr || first != e.first || last != e.last || len != e.len ||
        s != e.strb) {
      bad = 1;
    }
    for (int w = 0; w < 16; w++) {
      bool lane_on = (e.strb >> (4 * w)) & 1u;
      if (lane_on && data[w] != e.data[w]) {
        if (!bad) {
          printf("ERROR: addr %llx word %d: %08x expected %08x\n", (unsigned long long)addr, w,
                 data[w], e.data[w]);
        }
        bad = 1;
      }
    }
  } else if (status != e.status || uint32_t(detail) != e.detail || flags != e.flags) {
    bad = 1;
  }
  if (bad) {
    printf("ERROR: request kind %d cmd %d addr %llx first %d last %d len %d status %d flags %d, "
           "expected kind %d cmd %d addr %llx first %d last %d len %d status %d flags %d\n",
           kind, cmd, (unsigned long long)addr, first, last, len, status, flags, e.kind, e.cmd,
           (unsigned long long)e.addr, e.first, e.last, e.len, e.status, e.flags);
  }
  return bad;
}

int oa_pending() { return int(g_beats.size()); }

}  // extern "C"
