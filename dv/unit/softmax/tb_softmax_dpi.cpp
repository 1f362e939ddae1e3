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
  uint32_t p[kRows];
  int shift[kRows];
  int vis[kRows];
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
};

// Scores of the page being collected
struct Page {
  int64_t score[kTokens][kRows];
  int vis[kTokens][kRows];
  int nonfinite[kTokens][kRows];
};

Row g_row[kRows];
Page g_page;
int64_t g_stage_score[kRows];
int g_stage_vis[kRows];
int g_stage_nonfinite[kRows];
int g_pass_err = 0;
uint32_t g_pass_detail = 0;
std::deque<ProbRecord> g_probs;
std::deque<RowRecord> g_rows;

// One page per section 4.4, row by row
void finish_page(bool pass_last) {
  ProbRecord rec[kTokens];
  for (int t = 0; t < kTokens; t++) {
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
    if (any) {
      int32_t mc = ew_k_ceil(mx);
      if (!row.seen) {
        m_new = mc;
      } else {
        m_new = mc > row.m ? mc : row.m;
        shift = m_new - row.m;
      }
    }
    uint32_t p[kTokens];
    for (int t = 0; t < kTokens; t++) {
      p[t] = g_page.vis[t][r] ? ew_k_exp2(g_page.score[t][r] - (int64_t(m_new) << 32)) : 0u;
      rec[t].p[r] = p[t];
      rec[t].shift[r] = shift > 255 ? 255 : shift;
      rec[t].vis[r] = g_page.vis[t][r];
    }
    uint32_t ps = ew_k_page_sum(p);
    uint32_t l_old = row.seen ? row.l : 0u;
    row.l = ew_k_add32(ew_k_rescale(l_old, shift), ps);
    if (any) {
      row.m = m_new;
      row.seen = true;
    }
  }
  for (int t = 0; t < kTokens; t++) g_probs.push_back(rec[t]);

  if (pass_last) {
    RowRecord rs;
    rs.err = g_pass_err;
    rs.detail = g_pass_detail;
    for (int r = 0; r < kRows; r++) {
      rs.m[r] = g_row[r].seen ? g_row[r].m : 0;
      rs.m_valid[r] = g_row[r].seen;
      rs.l[r] = g_row[r].l;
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
int sm_prob_front(int row, int *tok, int *err, int *detail, uint32_t *p, int *shift, int *vis) {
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

void sm_prob_pop() {
  if (!g_probs.empty()) g_probs.pop_front();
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

int sm_pending() { return int(g_probs.size() + g_rows.size()); }

}  // extern "C"
