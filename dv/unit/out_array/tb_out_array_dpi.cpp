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
constexpr int kWaccBits = 61;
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

uint64_t g_acc[kRows][kAccs * kLanes];
uint64_t g_bank[kRows][kAccs * kLanes];
bool g_bank_used = false;
bool g_bank_written[kRows];
int g_part_seen[kRows];
int g_bank_seen[kRows];
int g_bank_shift[kRows];
int g_part_shift[kRows];
long g_merges[3];
int g_shift[kRows];
uint64_t g_p[kRows];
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

// Accumulator images expected on the drain, one beat per row and acc
struct DrainBeat {
  int row;
  int acc;
  bool undefined;  // the row saw no token in the pass, so its image is free
  uint64_t data[kLanes];
};
std::deque<DrainBeat> g_drains;

// Limit cases reached by the stimulus, counted on the model side
enum Limit {
  kBigRule,
  kCancelToZero,
  kProductAfterZero,
  kLargestExponents,
  kSmallestExponents,
  kRescale254,
  kRescale255,
  kExponentFloor,
  kNanFromValue,
  kNanFromProbability,
  kOutputTie,
  kOutputFlush,
  kOutputOverflow,
  kLimits
};
const char *const kLimitNames[kLimits] = {
    "big rule",          "cancellation to zero",   "product after zero", "largest exponents",
    "smallest exponents", "rescale by 254",        "rescale by 255",     "exponent floor",
    "NaN from a value",  "NaN from a probability", "output tie",         "output flush to zero",
    "output overflow"};
long g_limit[kLimits];

int64_t wacc_man(uint64_t w) { return int64_t(w << 16) >> 16; }
int wacc_exp(uint64_t w) { return int(int64_t(w << 4) >> 52); }
bool wacc_nan(uint64_t w) { return (w >> 60) & 1u; }

// Operand cases of the merge adds, counted over every element
enum MergeLimit {
  kBankZero,
  kPartZero,
  kBothZero,
  kWideShift,
  kClearAt4096,
  kNanBank,
  kNanPart,
  kUnequalExp,
  kMergeLimits
};
const char *const kMergeLimitNames[kMergeLimits] = {
    "zero bank entry",    "zero partition",  "both zero",       "shift of 2048 or more",
    "clear at 4096",      "NaN in the bank", "NaN in the partition", "unequal exponents"};
long g_merge_limit[kMergeLimits];

void count_merge(uint64_t bank, uint64_t part, int bank_shift, int part_shift) {
  uint64_t x = ew_k_wacc_scale(bank, bank_shift);
  uint64_t y = ew_k_wacc_scale(part, part_shift);
  bool x_zero = wacc_man(x) == 0;
  bool y_zero = wacc_man(y) == 0;
  if (x_zero && !y_zero) g_merge_limit[kBankZero]++;
  if (y_zero && !x_zero) g_merge_limit[kPartZero]++;
  if (x_zero && y_zero) g_merge_limit[kBothZero]++;
  if (bank_shift >= 2048 || part_shift >= 2048) g_merge_limit[kWideShift]++;
  if ((bank_shift == 4096 && !wacc_nan(bank) && wacc_man(bank) != 0)
      || (part_shift == 4096 && !wacc_nan(part) && wacc_man(part) != 0))
    g_merge_limit[kClearAt4096]++;
  if (wacc_nan(bank) && !wacc_nan(part)) g_merge_limit[kNanBank]++;
  if (wacc_nan(part) && !wacc_nan(bank)) g_merge_limit[kNanPart]++;
  if (!x_zero && !y_zero && wacc_exp(x) != wacc_exp(y)) g_merge_limit[kUnequalExp]++;
}

void count_fma(uint64_t before, uint64_t after, uint64_t p, uint16_t v) {
  if (wacc_nan(before)) return;
  int pe = int((p >> 31) & 0xFFu);
  int ve = int((v >> 7) & 0xFFu);
  if (pe == 255) g_limit[kNanFromProbability]++;
  if (ve == 255) g_limit[kNanFromValue]++;
  if (pe == 0 || ve == 0 || pe == 255 || ve == 255) return;
  int64_t man = wacc_man(before);
  if (man < -(int64_t(1) << 45) || man >= (int64_t(1) << 45)) g_limit[kBigRule]++;
  if (man != 0 && wacc_man(after) == 0) g_limit[kCancelToZero]++;
  if (man == 0 && wacc_exp(before) != -2048) g_limit[kProductAfterZero]++;
  if (pe >= 253 && ve >= 253) g_limit[kLargestExponents]++;
  if (pe <= 2 && ve <= 2) g_limit[kSmallestExponents]++;
}

void count_rescale(uint64_t before, int k) {
  if (wacc_nan(before) || wacc_man(before) == 0) return;
  if (k == 254) g_limit[kRescale254]++;
  if (k == 255) g_limit[kRescale255]++;
  if (k < 255 && wacc_exp(before) - k < -2048) g_limit[kExponentFloor]++;
}

void count_output(uint64_t o, uint32_t l, uint16_t out) {
  if (wacc_nan(o) || wacc_man(o) == 0) return;
  if ((out & 0x7FFFu) == 0) g_limit[kOutputFlush]++;
  if ((out & 0x7FFFu) == 0x7F80u) g_limit[kOutputOverflow]++;
  int64_t man = wacc_man(o);
  unsigned __int128 exact = (unsigned __int128)(man < 0 ? -man : man) * ew_k_recip(l);
  int top = 127;
  while (!((exact >> top) & 1u)) top--;
  if (top >= 9) {
    unsigned __int128 below = exact & (((unsigned __int128)1 << (top - 7)) - 1);
    if (below == ((unsigned __int128)1 << (top - 8))) g_limit[kOutputTie]++;
  }
}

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
  const uint64_t *b = g_bank_used ? g_bank[r] : g_acc[r];
  bool nan = false;
  for (int e = 0; e < g_dim; e++) {
    int c = e / kLanes;
    int n = e % kLanes;
    uint64_t o;
    if (g_dim == 256) {
      o = b[c * kLanes + n];
    } else if (g_dim == 128) {
      o = ew_k_wacc_add(b[c * kLanes + n], b[(c + 2) * kLanes + n]);
    } else {
      o = ew_k_wacc_add(ew_k_wacc_add(b[e], b[kLanes + e]),
                        ew_k_wacc_add(b[2 * kLanes + e], b[3 * kLanes + e]));
    }
    out[e] = ew_k_normalize(o, g_l[r]);
    count_output(o, g_l[r], out[e]);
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
  g_drains.clear();
}

void oa_pass_begin(int cmd, int dcode, int rows, int64_t o_addr, int64_t lse_addr, int cmd_last) {
  g_cmd = cmd;
  g_dim = 64 << dcode;
  g_rows = rows;
  g_o_addr = uint64_t(o_addr);
  g_lse_addr = uint64_t(lse_addr);
  g_cmd_last = cmd_last;
  for (int r = 0; r < kRows; r++) {
    for (int i = 0; i < kAccs * kLanes; i++) g_acc[r][i] = ew_k_wacc_fresh();
    g_bank_written[r] = false;
  }
  g_bank_used = false;
}

void oa_part_code(int row, int part_seen, int bank_seen, int bank_shift, int part_shift) {
  g_part_seen[row] = part_seen;
  g_bank_seen[row] = bank_seen;
  g_bank_shift[row] = bank_shift;
  g_part_shift[row] = part_shift;
}

// Partition end: keep, copy or scaled add into the bank, then fresh
// accumulators. The last partition of a pass that never used the bank is
// drained from the accumulators.
void oa_part_end(int pass_last) {
  if (pass_last && !g_bank_used) return;
  for (int r = 0; r < kRows; r++) {
    if (!g_part_seen[r]) {
      g_merges[0]++;
    } else if (!g_bank_seen[r]) {
      memcpy(g_bank[r], g_acc[r], sizeof(g_bank[r]));
      g_bank_written[r] = true;
      g_merges[1]++;
    } else {
      for (int i = 0; i < kAccs * kLanes; i++) {
        count_merge(g_bank[r][i], g_acc[r][i], g_bank_shift[r], g_part_shift[r]);
        g_bank[r][i] = ew_k_wacc_add(ew_k_wacc_scale(g_bank[r][i], g_bank_shift[r]),
                                     ew_k_wacc_scale(g_acc[r][i], g_part_shift[r]));
      }
      g_merges[2]++;
    }
    for (int i = 0; i < kAccs * kLanes; i++) g_acc[r][i] = ew_k_wacc_fresh();
  }
  g_bank_used = true;
}

// Whether the row's bank holds a partition of this pass
int oa_bank_written(int row) { return g_bank_used ? int(g_bank_written[row]) : 1; }

void oa_merge_counts() {
  printf("partition merges: %ld keep, %ld copy, %ld add\n", g_merges[0], g_merges[1], g_merges[2]);
}

void oa_page_shift(int row, int shift) { g_shift[row] = shift; }

// Every accumulator is touched by every page, so the rescale at first touch
// can be applied to all of them before the page's first product
void oa_page_begin() {
  for (int r = 0; r < kRows; r++) {
    for (int i = 0; i < kAccs * kLanes; i++) {
      count_rescale(g_acc[r][i], g_shift[r]);
      g_acc[r][i] = ew_k_wacc_rescale(g_acc[r][i], g_shift[r]);
    }
  }
}

void oa_stage_p(int row, int64_t p, int vis) {
  g_p[row] = uint64_t(p);
  g_vis[row] = vis;
}

void oa_stage_v(int e, int v) { g_v[e] = uint16_t(v); }

void oa_token(int tok) {
  for (int r = 0; r < kRows; r++) {
    if (!g_vis[r]) continue;
    for (int e = 0; e < g_dim; e++) {
      uint64_t &a = g_acc[r][acc_index(tok, e)];
      uint64_t before = a;
      a = ew_k_wacc_fma(a, g_p[r], g_v[e]);
      count_fma(before, a, g_p[r], g_v[e]);
    }
  }
}

void oa_row_state(int row, uint32_t l, int m, int m_valid, int nan) {
  g_l[row] = l;
  g_m[row] = m;
  g_m_valid[row] = m_valid;
  g_nan[row] = nan;
}

// Expected drain beats and requests of the pass: rows, LSE beat, end of command
void oa_pass_end(int err, int detail) {
  Slot &slot = g_slot[g_cmd];
  for (int r = 0; r < g_rows; r++) {
    for (int a = 0; a < kAccs; a++) {
      DrainBeat beat;
      beat.row = r;
      beat.acc = a;
      beat.undefined = g_bank_used && !g_bank_written[r];
      for (int n = 0; n < kLanes; n++) {
        beat.data[n] = g_bank_used ? g_bank[r][a * kLanes + n] : g_acc[r][a * kLanes + n];
      }
      g_drains.push_back(beat);
    }
  }
  // A pass after a failed pass of its command writes nothing either
  if (err == 0 && slot.status == 0) {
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

// Compares one drain beat of 64 images of 61 bits; returns 0 when it matches
int oa_check_drain(int row, int acc, const svBitVecVal *data) {
  if (g_drains.empty()) {
    printf("ERROR: unexpected drain beat row %d acc %d\n", row, acc);
    return 1;
  }
  DrainBeat e = g_drains.front();
  g_drains.pop_front();
  if (row != e.row || acc != e.acc) {
    printf("ERROR: drain beat row %d acc %d, expected row %d acc %d\n", row, acc, e.row, e.acc);
    return 1;
  }
  if (e.undefined) return 0;
  int bad = 0;
  for (int n = 0; n < kLanes; n++) {
    uint64_t seen = 0;
    for (int b = 0; b < kWaccBits; b++) {
      int bit = n * kWaccBits + b;
      seen |= uint64_t((data[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    if (seen != e.data[n]) {
      if (bad < 4) {
        printf("ERROR: drain row %d acc %d lane %d: %016llx expected %016llx\n", row, acc, n,
               (unsigned long long)seen, (unsigned long long)e.data[n]);
      }
      bad++;
    }
  }
  return bad ? 1 : 0;
}

int oa_pending() { return int(g_beats.size()); }

int oa_drains_pending() { return int(g_drains.size()); }

// Prints how often each merge case was reached; returns the number never reached
int oa_merge_limits() {
  int missed = 0;
  for (int i = 0; i < kMergeLimits; i++) {
    printf("merge case %-24s %ld\n", kMergeLimitNames[i], g_merge_limit[i]);
    if (g_merge_limit[i] == 0) missed++;
  }
  return missed;
}

// Prints how often each limit case was reached; returns the number never reached
int oa_limits() {
  int missed = 0;
  for (int i = 0; i < kLimits; i++) {
    printf("limit case %-24s %ld\n", kLimitNames[i], g_limit[i]);
    if (g_limit[i] == 0) missed++;
  }
  return missed;
}

}  // extern "C"
