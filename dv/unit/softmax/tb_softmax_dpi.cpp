// =============================================================================
// tb_softmax_dpi.cpp
// Expected probabilities and row state from the model kernels
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>

#include "ew_model.h"

namespace {

constexpr int kRows = 8;
constexpr int kTokens = 16;

struct ProbRecord {
  int tok;
  int err;
  uint32_t detail;
  uint64_t p[kRows];
  int shift[kRows];
  int vis[kRows];
  uint32_t cover[kRows];
  // Merge terms, on the last token of a partition
  bool merge;
  int part_seen[kRows];
  int bank_seen[kRows];
  int bank_shift[kRows];
  int part_shift[kRows];
};

struct RowRecord {
  int err;
  uint32_t detail;
  int32_t m[kRows];
  int m_valid[kRows];
  uint32_t l[kRows];
  int nan[kRows];
};

struct Row {
  bool seen = false;
  int32_t m = 0;
  uint32_t l = 0;
  bool nan = false;
  bool bank_seen = false;
  int32_t bank_m = 0;
  uint32_t bank_l = 0;
};

// Merge shift as carried to the output array, saturated where any shift clears
int merge_shift(int32_t k) { return k > 4096 ? 4096 : int(k); }

// Scores of the page being collected
struct Page {
  int64_t score[kTokens][kRows];
  int vis[kTokens][kRows];
  int nonfinite[kTokens][kRows];
};

// Limit cases reached, counted from the model's results
enum Cover {
  kCoverCarryP,
  kCoverCarryP24,
  kCoverTieP,
  kCoverTieP24,
  kCoverKeptAtFloor,
  kCoverFlushBelow,
  kCoverFracZero,
  kCoverFracOnes,
  kCoverRise0,
  kCoverRise1,
  kCoverRise254,
  kCoverRise255,
  kCoverRiseOver,
  kCovers
};

Row g_row[kRows];
Page g_page;
int64_t g_stage_score[kRows];
int g_stage_vis[kRows];
int g_stage_nonfinite[kRows];
int g_pass_err = 0;
bool g_part_last = false;
uint32_t g_pass_detail = 0;
std::deque<ProbRecord> g_probs;
std::deque<RowRecord> g_rows;
long g_cover[kCovers];

// y of the exponential for fraction f, from the model's tables, used only to
// steer stimulus and count ties
uint64_t exp2_y(uint32_t f) {
  uint64_t t1 = ew_k_table_exp2_coarse(int(f >> 22));
  uint64_t d2 = ew_k_table_exp2_fine(int((f >> 12) & 0x3FFu));
  uint64_t d2_next = ew_k_table_exp2_fine(int((f >> 12) & 0x3FFu) + 1);
  uint64_t v = d2 + (((d2_next - d2) * (f & 0xFFFu)) >> 12);
  unsigned __int128 product = (unsigned __int128)(t1 >> 9) * v;
  return t1 + uint64_t(product >> 31);
}

uint32_t bit(int cover, bool hit) { return hit ? (1u << cover) : 0u; }

// Limit cases of one visible token, counted once its record is checked
uint32_t token_cover(int64_t x, uint64_t p, uint32_t p24) {
  int64_t i = x >> 32;
  uint32_t f = uint32_t(x & 0xFFFFFFFF);
  uint32_t mask = bit(kCoverKeptAtFloor, i == -126 && p != 0) |
                  bit(kCoverFlushBelow, i == -127 && p == 0);
  if (i < -126) return mask;
  bool carry_p = int64_t((p >> 31) & 0xFF) == i + 128;
  bool carry_p24 = int64_t((p24 >> 23) & 0xFF) == i + 128;
  uint64_t y = exp2_y(f);
  mask |= bit(kCoverFracZero, f == 0) | bit(kCoverFracOnes, f == 0xFFFFFFFFu);
  mask |= bit(kCoverCarryP, carry_p) | bit(kCoverCarryP24, carry_p24);
  mask |= bit(kCoverTieP, (y & 0x1FFu) == 0x100u) | bit(kCoverTieP24, (y & 0x1FFFFu) == 0x10000u);
  return mask;
}

// One page per section 4.4, row by row
void finish_page(bool pass_last) {
  ProbRecord rec[kTokens];
  bool part_last = g_part_last || pass_last;
  for (int t = 0; t < kTokens; t++) {
    rec[t].merge = part_last && (t == kTokens - 1);
    rec[t].tok = t;
    rec[t].err = g_pass_err;
    rec[t].detail = g_pass_detail;
  }
  for (int r = 0; r < kRows; r++) {
    Row &row = g_row[r];
    bool any = false;
    int64_t mx = 0;
    for (int t = 0; t < kTokens; t++) {
      if (!g_page.vis[t][r]) continue;
      if (g_page.nonfinite[t][r]) row.nan = true;
      if (!any || g_page.score[t][r] > mx) mx = g_page.score[t][r];
      any = true;
    }
    int32_t m_new = row.m;
    int shift = 0;
    uint32_t rise = 0;
    if (any) {
      int32_t mc = ew_k_ceil(mx);
      if (!row.seen) {
        m_new = mc;
      } else {
        m_new = mc > row.m ? mc : row.m;
        shift = m_new - row.m;
        rise = bit(kCoverRise0, shift == 0) | bit(kCoverRise1, shift == 1) |
               bit(kCoverRise254, shift == 254) | bit(kCoverRise255, shift == 255) |
               bit(kCoverRiseOver, shift > 255);
      }
    }
    uint32_t p24[kTokens];
    for (int t = 0; t < kTokens; t++) {
      int64_t x = g_page.score[t][r] - (int64_t(m_new) << 32);
      uint64_t p = 0;
      p24[t] = 0;
      rec[t].cover[r] = (t == 0) ? rise : 0u;
      if (g_page.vis[t][r]) {
        p = ew_k_exp2(x);
        p24[t] = ew_k_exp2_sum(x);
        rec[t].cover[r] |= token_cover(x, p, p24[t]);
      }
      rec[t].p[r] = p;
      rec[t].shift[r] = shift > 255 ? 255 : shift;
      rec[t].vis[r] = g_page.vis[t][r];
    }
    uint32_t ps = ew_k_page_sum(p24);
    uint32_t l_old = row.seen ? row.l : 0u;
    row.l = ew_k_add32(ew_k_rescale(l_old, shift), ps);
    if (any) {
      row.m = m_new;
      row.seen = true;
    }

    // Partition end, as the model's merge
    ProbRecord &last = rec[kTokens - 1];
    last.part_seen[r] = part_last && row.seen;
    last.bank_seen[r] = row.bank_seen;
    last.bank_shift[r] = 0;
    last.part_shift[r] = 0;
    if (part_last && row.seen) {
      if (!row.bank_seen) {
        row.bank_seen = true;
        row.bank_m = row.m;
        row.bank_l = row.l;
      } else {
        int32_t m_top = row.m > row.bank_m ? row.m : row.bank_m;
        int32_t kb = m_top - row.bank_m;
        int32_t kp = m_top - row.m;
        last.bank_shift[r] = merge_shift(kb);
        last.part_shift[r] = merge_shift(kp);
        row.bank_l = ew_k_add32(ew_k_rescale(row.bank_l, kb), ew_k_rescale(row.l, kp));
        row.bank_m = m_top;
      }
    }
    if (part_last) {
      row.seen = false;
      row.m = 0;
      row.l = 0;
    }
  }
  for (int t = 0; t < kTokens; t++) g_probs.push_back(rec[t]);

  if (pass_last) {
    RowRecord rs;
    rs.err = g_pass_err;
    rs.detail = g_pass_detail;
    for (int r = 0; r < kRows; r++) {
      rs.m[r] = g_row[r].bank_seen ? g_row[r].bank_m : 0;
      rs.m_valid[r] = g_row[r].bank_seen;
      rs.l[r] = g_row[r].bank_l;
      rs.nan[r] = g_row[r].nan;
      g_row[r] = Row();
    }
    g_rows.push_back(rs);
    g_pass_err = 0;
    g_pass_detail = 0;
  }
}

}  // namespace

extern "C" {

void sm_reset() {
  for (int r = 0; r < kRows; r++) g_row[r] = Row();
  g_pass_err = 0;
  g_pass_detail = 0;
  g_probs.clear();
  g_rows.clear();
}

void sm_page_part(int part_last) { g_part_last = part_last != 0; }

// Merge terms of the oldest expected probability; 0 when it carries none
int sm_merge_front(int row, int *part_seen, int *bank_seen, int *bank_shift, int *part_shift) {
  if (g_probs.empty() || !g_probs.front().merge) return 0;
  const ProbRecord &rec = g_probs.front();
  *part_seen = rec.part_seen[row];
  *bank_seen = rec.bank_seen[row];
  *bank_shift = rec.bank_shift[row];
  *part_shift = rec.part_shift[row];
  return 1;
}

void sm_score(int row, int64_t score, int vis, int nonfinite) {
  g_stage_score[row] = score;
  g_stage_vis[row] = vis;
  g_stage_nonfinite[row] = nonfinite;
}

// Commits the staged token; the first error of a pass is sticky
void sm_token(int tok, int pass_last, int err, int detail) {
  for (int r = 0; r < kRows; r++) {
    g_page.score[tok][r] = g_stage_score[r];
    g_page.vis[tok][r] = g_stage_vis[r];
    g_page.nonfinite[tok][r] = g_stage_nonfinite[r];
  }
  if (g_pass_err == 0 && err != 0) {
    g_pass_err = err;
    g_pass_detail = uint32_t(detail);
  }
  if (tok == kTokens - 1) finish_page(pass_last != 0);
}

// Fields of the oldest expected probability for one row; 0 when none is due
int sm_prob_front(int row, int *tok, int *err, int *detail, uint64_t *p, int *shift, int *vis) {
  if (g_probs.empty()) return 0;
  const ProbRecord &rec = g_probs.front();
  *tok = rec.tok;
  *err = rec.err;
  *detail = int(rec.detail);
  *p = rec.p[row];
  *shift = rec.shift[row];
  *vis = rec.vis[row];
  return 1;
}

// Counts stay over a reset, so they cover every record the testbench checked
void sm_prob_pop() {
  if (g_probs.empty()) return;
  for (int r = 0; r < kRows; r++) {
    for (int n = 0; n < kCovers; n++) g_cover[n] += (g_probs.front().cover[r] >> n) & 1u;
  }
  g_probs.pop_front();
}

int sm_rows_front(int row, int *err, int *detail, int *m, int *m_valid, uint32_t *l, int *nan) {
  if (g_rows.empty()) return 0;
  const RowRecord &rec = g_rows.front();
  *err = rec.err;
  *detail = int(rec.detail);
  *m = rec.m[row];
  *m_valid = rec.m_valid[row];
  *l = rec.l[row];
  *nan = rec.nan[row];
  return 1;
}

void sm_rows_pop() {
  if (!g_rows.empty()) g_rows.pop_front();
}

long long sm_mul40(long long p, int vs) {
  return (long long)ew_k_mul40(uint64_t(p), uint32_t(vs));
}

int sm_pending() { return int(g_probs.size() + g_rows.size()); }

int sm_covers() { return kCovers; }

long long sm_cover(int index) { return (index >= 0 && index < kCovers) ? g_cover[index] : 0; }

// A fraction whose y is a rounding tie of p (kind 0) or of p24 (kind 1), or
// whose p24 carries while p does not (kind 2). The search is deterministic in
// start, so a seed gives the same fraction every run.
long long sm_find_frac(int kind, int start) {
  uint32_t state = uint32_t(start);
  for (uint32_t n = 0; n < (1u << 26); n++) {
    uint32_t f = (kind == 2) ? 0xFFFFFFFFu - ((uint32_t(start) + n) & 0x3FFu) : state;
    uint64_t y = exp2_y(f);
    uint64_t top = uint64_t(1) << 41;
    if (kind == 0 && (y & 0x1FFu) == 0x100u) return f;
    if (kind == 1 && (y & 0x1FFFFu) == 0x10000u) return f;
    if (kind == 2 && y >= top - 0x10000u && y < top - 0x100u) return f;
    state = state * 1664525u + 1013904223u;
  }
  return -1;
}

}  // extern "C"
