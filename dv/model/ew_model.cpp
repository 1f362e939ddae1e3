// =============================================================================
// ew_model.cpp
// Command-level reference model of the attention engine
// =============================================================================

#include "ew_model.h"
#include "ew_numerics_int.h"

#include <stdint.h>

#include <algorithm>
#include <cmath>
#include <cstring>
#include <memory>
#include <unordered_map>
#include <vector>

namespace {

// =============================================================================
// Constants
// =============================================================================

const int      kPageTokens   = 16;
const int      kRowsPerPass  = 8;
const int      kLanes        = 64;
const int      kAccs         = 4;
const uint32_t kMaxLen       = 131072;
const uint32_t kPartReset    = 64;
const uint64_t kAddrMask     = (uint64_t(1) << 48) - 1;
const uint64_t kChunkShift   = 16;
const uint64_t kChunkBytes   = uint64_t(1) << kChunkShift;
const uint32_t kNan32        = 0x7FC00000u;
const uint16_t kNan16        = 0x7FC0u;
const uint32_t kNegInf32     = 0xFF800000u;

// Descriptor words
const int kDwHdr     = 0;
const int kDwShape   = 1;
const int kDwLen     = 2;
const int kDwPages   = 3;
const int kDwInline  = 4;
const int kDwBt      = 8;
const int kDwKbase   = 10;
const int kDwVbase   = 12;
const int kDwSbase   = 14;
const int kDwQaddr   = 16;
const int kDwOaddr   = 18;
const int kDwLseaddr = 20;
const int kDwAppaddr = 22;
const int kDwScale   = 24;
const int kDwWindow  = 25;
const int kDwTree    = 26;
const int kDwKinv0   = 28;
const int kDwVinv0   = 29;
const int kDwKinv1   = 30;
const int kDwVinv1   = 31;

// Header flag bits
const int kFlFp8    = 0;
const int kFlMask   = 1;
const int kFlWindow = 3;
const int kFlAppend = 4;

const int kMaskNone   = 0;
const int kMaskCausal = 1;
const int kMaskTree   = 2;

// Status codes
const int kStOk        = 0;
const int kStInvalid   = 1;
const int kStPageFault = 2;
const int kStReadErr   = 3;
const int kStWriteErr  = 4;

// =============================================================================
// Model state
// =============================================================================

struct ErrorRange {
  uint64_t lo;
  uint64_t hi;
  int      resp;
  uint32_t skip;  // reads of the range that still succeed
};

struct State {
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> mem;
  std::vector<ErrorRange> read_errors;
  std::vector<ErrorRange> write_errors;
  uint32_t part_default = kPartReset;
  bool     fp8_en = true;
  bool     append_en = true;
  bool     tree_en = true;
  bool     study = false;
  uint32_t study_exact = 0;
  std::vector<double> study_out;
  uint32_t record[8] = {0, 0, 0, 0, 0, 0, 0, 0};
};

// Built on first use, so loading the library runs no constructor
State &state() {
  static State *s = new State;
  return *s;
}

// =============================================================================
// Memory image
// =============================================================================

void mem_write(uint64_t addr, const uint8_t *data, uint64_t bytes) {
  State &s = state();
  while (bytes) {
    uint64_t chunk = addr >> kChunkShift;
    uint64_t offset = addr & (kChunkBytes - 1);
    uint64_t n = kChunkBytes - offset;
    if (n > bytes) n = bytes;
    std::unique_ptr<uint8_t[]> &page = s.mem[chunk];
    if (!page) {
      page.reset(new uint8_t[kChunkBytes]);
      memset(page.get(), 0, kChunkBytes);
    }
    memcpy(page.get() + offset, data, n);
    addr += n;
    data += n;
    bytes -= n;
  }
}

void mem_read(uint64_t addr, uint8_t *data, uint64_t bytes) {
  State &s = state();
  while (bytes) {
    uint64_t chunk = addr >> kChunkShift;
    uint64_t offset = addr & (kChunkBytes - 1);
    uint64_t n = kChunkBytes - offset;
    if (n > bytes) n = bytes;
    auto it = s.mem.find(chunk);
    if (it == s.mem.end()) {
      memset(data, 0, n);
    } else {
      memcpy(data, it->second.get() + offset, n);
    }
    addr += n;
    data += n;
    bytes -= n;
  }
}

uint32_t load32(uint64_t addr) {
  uint8_t b[4];
  mem_read(addr, b, 4);
  return uint32_t(b[0]) | (uint32_t(b[1]) << 8) | (uint32_t(b[2]) << 16) |
         (uint32_t(b[3]) << 24);
}

// Response of an access to [addr, addr + bytes), 0 when no range matches. A
// range with reads left to skip lets this access through and counts it.
int range_resp(std::vector<ErrorRange> &ranges, uint64_t addr, uint64_t bytes) {
  for (ErrorRange &r : ranges) {
    if (addr >= r.hi || addr + bytes <= r.lo) continue;
    if (r.skip == 0) return r.resp;
    r.skip--;
  }
  return 0;
}

// =============================================================================
// Descriptor
// =============================================================================

struct Desc {
  uint32_t word[32];
  uint32_t tag;
  uint32_t opcode;
  bool     fp8;
  int      mask_mode;
  bool     window_en;
  bool     append;
  uint32_t dcode;
  uint32_t groups;
  uint32_t tokens;
  uint32_t page_shift;
  uint32_t scale_shift;
  uint32_t len;
  uint32_t first_page;
  uint32_t part_pages;
  uint32_t inline_page[4];
  uint64_t bt_base;
  uint64_t k_base;
  uint64_t v_base;
  uint64_t scale_base;
  uint64_t q_addr;
  uint64_t o_addr;
  uint64_t lse_addr;
  uint64_t app_addr;
  uint32_t scale_c;
  uint32_t window;
  uint8_t  tree[8];
  uint32_t k_inv[2];
  uint32_t v_inv[2];
};

uint64_t word64(const uint32_t *w, int i) { return uint64_t(w[i]) | (uint64_t(w[i + 1]) << 32); }

void decode_desc(uint64_t desc_addr, Desc *d) {
  for (int i = 0; i < 32; i++) d->word[i] = load32(desc_addr + 4 * uint64_t(i));
  const uint32_t *w = d->word;
  uint32_t flags = (w[kDwHdr] >> 16) & 0xFFu;
  d->tag = w[kDwHdr] & 0xFFFFu;
  d->opcode = w[kDwHdr] >> 24;
  d->fp8 = (flags >> kFlFp8) & 1;
  d->mask_mode = int((flags >> kFlMask) & 3);
  d->window_en = (flags >> kFlWindow) & 1;
  d->append = (flags >> kFlAppend) & 1;
  d->groups = w[kDwShape] & 0xFu;
  d->tokens = (w[kDwShape] >> 4) & 0xFu;
  d->dcode = (w[kDwShape] >> 8) & 0x3u;
  d->page_shift = (w[kDwShape] >> 16) & 0x3Fu;
  d->scale_shift = (w[kDwShape] >> 24) & 0x3Fu;
  d->len = w[kDwLen];
  d->first_page = w[kDwPages] & 0xFFFFu;
  d->part_pages = w[kDwPages] >> 16;
  for (int i = 0; i < 4; i++) d->inline_page[i] = w[kDwInline + i];
  d->bt_base = word64(w, kDwBt);
  d->k_base = word64(w, kDwKbase);
  d->v_base = word64(w, kDwVbase);
  d->scale_base = word64(w, kDwSbase);
  d->q_addr = word64(w, kDwQaddr);
  d->o_addr = word64(w, kDwOaddr);
  d->lse_addr = word64(w, kDwLseaddr);
  d->app_addr = word64(w, kDwAppaddr);
  d->scale_c = w[kDwScale];
  d->window = w[kDwWindow];
  for (int i = 0; i < 8; i++) d->tree[i] = uint8_t(w[kDwTree + i / 4] >> (8 * (i % 4)));
  d->k_inv[0] = w[kDwKinv0];
  d->v_inv[0] = w[kDwVinv0];
  d->k_inv[1] = w[kDwKinv1];
  d->v_inv[1] = w[kDwVinv1];
}

int64_t first_page_of(const Desc &d) {
  if (!d.window_en) return 0;
  int64_t start = int64_t(d.len) - int64_t(d.tokens) - int64_t(d.window) + 1;
  if (start < 0) start = 0;
  return start / kPageTokens;
}

uint32_t validate(const Desc &d) {
  const State &s = state();
  uint32_t fail = 0;
  uint64_t dim = uint64_t(64) << d.dcode;
  uint64_t block = kPageTokens * dim * (d.fp8 ? 1 : 2);
  uint32_t block_log2 = uint32_t(63 - __builtin_clzll(block));

  if (d.opcode != 0x01) fail |= 1u << 0;
  if (d.dcode > 2) fail |= 1u << 1;
  if (d.groups < 1 || d.groups > 8) fail |= 1u << 2;
  if (d.tokens < 1 || d.tokens > 8) fail |= 1u << 3;
  if (d.len < 1 || d.len > kMaxLen || d.tokens > d.len) fail |= 1u << 4;
  if (d.mask_mode == 3 || (d.mask_mode == kMaskTree && !s.tree_en)) fail |= 1u << 5;
  if ((d.fp8 && !s.fp8_en) || (d.append && !s.append_en)) fail |= 1u << 6;
  if (d.window_en && d.window == 0) fail |= 1u << 7;
  if (int64_t(d.first_page) != first_page_of(d)) fail |= 1u << 8;

  bool misaligned = (d.q_addr & 0xFF) || (d.o_addr & 0xFF) || (d.lse_addr & 0x3F) ||
                    (d.bt_base & 0x3F) || (d.app_addr & 0x3F) || (d.k_base & 0x1FF) ||
                    (d.v_base & 0x1FF) || (d.page_shift < block_log2) ||
                    (d.scale_base & 0x7);
  if (misaligned) fail |= 1u << 9;

  const uint64_t addrs[8] = {d.bt_base, d.k_base, d.v_base, d.scale_base,
                             d.q_addr,  d.o_addr, d.lse_addr, d.app_addr};
  for (uint64_t a : addrs) {
    if (a & ~kAddrMask) fail |= 1u << 10;
  }
  return fail;
}

// =============================================================================
// Command run
// =============================================================================

struct AppendRow {
  uint64_t addr;
  std::vector<uint8_t> bytes;
};

struct RowState {
  bool     nonfinite = false;
  // Running partition
  bool     seen = false;
  int32_t  m = 0;
  uint32_t l = 0;
  uint64_t acc[kAccs * kLanes];   // wide accumulators
  // Merge bank
  bool     bank_seen = false;
  int32_t  bank_m = 0;
  uint32_t bank_l = 0;
  uint64_t bank[kAccs * kLanes];
};

// =============================================================================
// Error-budget study
// =============================================================================

// The study repeats the number pipeline in long double next to the bit-exact
// one. A stage named in study_exact is computed exactly, every other stage
// applies its own rounding to real-valued inputs, so one stage's error can be
// measured with the others removed.

typedef long double Real;

struct StudyAcc {
  Real man = 0;   // integral when every stage up to here is bit-exact
  int  exp = ew::kWaccExpMin;
};

struct StudyRow {
  bool     seen = false;
  int32_t  m = 0;
  Real     l_exact = 0;
  uint32_t l_bits = 0;
  StudyAcc acc[kAccs * kLanes];
  bool     bank_seen = false;
  int32_t  bank_m = 0;
  Real     bank_l_exact = 0;
  uint32_t bank_l_bits = 0;
  StudyAcc bank[kAccs * kLanes];
};

bool exact_stage(uint32_t stage) { return (state().study_exact & stage) != 0; }

// Nearest even to an n-bit significand, unbounded exponent
Real round_sig(Real x, int n) {
  if (x == 0) return 0;
  int e = std::ilogb(x);
  return std::ldexp(std::nearbyint(std::ldexp(x, n - 1 - e)), e - (n - 1));
}

Real bf16_real(uint16_t b) {
  ew::Num n = ew::decode16(b);
  if (n.cls != ew::Num::kFinite) return 0;
  Real v = std::ldexp(Real(n.sig), n.exp);
  return n.sign ? -v : v;
}

Real fp32_real(uint32_t b) {
  ew::Num n = ew::decode32(b);
  if (n.cls != ew::Num::kFinite) return 0;
  Real v = std::ldexp(Real(n.sig), n.exp);
  return n.sign ? -v : v;
}

uint32_t fp32_of(Real x) {
  float f = float(x);
  uint32_t b;
  memcpy(&b, &f, 4);
  return b;
}

bool big_man(Real man) { return man < -0x1p45L || man >= 0x1p45L; }

Real shift_real(Real man, int n, bool nearest, bool floor_only) {
  Real v = std::ldexp(man, -n);
  if (nearest) return std::nearbyint(v);
  if (floor_only) return std::floor(v);
  return v;
}

// Accumulator add of pv * v
void study_fma(StudyAcc &a, Real pv, Real v) {
  if (pv == 0 || v == 0) return;
  bool exact = exact_stage(EW_STUDY_ACC);
  int ep = std::ilogb(pv) + std::ilogb(v) - 43;
  Real b = std::ldexp(pv * v, -ep);
  bool zero = a.man == 0;
  int e1 = zero ? ep : a.exp + (big_man(a.man) ? 1 : 0);
  int enew = e1 > ep ? e1 : ep;
  Real first = zero ? 0 : shift_real(a.man, enew - a.exp, !exact, false);
  a.man = first + shift_real(b, enew - ep, !exact, false);
  a.exp = enew;
}

void study_rescale(StudyAcc &a, int k, bool clear_code) {
  bool exact = exact_stage(clear_code ? EW_STUDY_ACC : EW_STUDY_WADD);
  if (!exact && ((clear_code && k >= 255) || int64_t(a.exp) - k < ew::kWaccExpMin)) {
    a = StudyAcc();
    return;
  }
  a.exp -= k;
}

StudyAcc study_wadd(const StudyAcc &x, const StudyAcc &y) {
  bool exact = exact_stage(EW_STUDY_WADD);
  int ex = x.exp + (big_man(x.man) ? 1 : 0);
  int ey = y.exp + (big_man(y.man) ? 1 : 0);
  StudyAcc r;
  if (x.man == 0 && y.man != 0)
    r.exp = ey;
  else if (y.man == 0 && x.man != 0)
    r.exp = ex;
  else
    r.exp = ex > ey ? ex : ey;
  r.man = shift_real(x.man, r.exp - x.exp, false, !exact) +
          shift_real(y.man, r.exp - y.exp, false, !exact);
  return r;
}

// One page as the score and output arrays see it
struct Page {
  const uint16_t *keys;
  const uint16_t *values;
  int             ek[kPageTokens];   // largest key exponent field per token
  ew::Scale       cs;
  uint32_t        ks;
  uint32_t        vs;
};

class Run {
 public:
  explicit Run(const Desc &d) : d_(d) {
    dim_ = 64 << d.dcode;
    elem_bytes_ = d.fp8 ? 1 : 2;
    block_bytes_ = uint64_t(kPageTokens) * dim_ * elem_bytes_;
    rows_ = int(d.groups * d.tokens);
    first_ = d.first_page;
    last_ = (d.len - 1) / kPageTokens;
    // A PART_DEFAULT of 0 leaves each pass as one partition
    part_ = d.part_pages ? d.part_pages : state().part_default;
  }

  void execute();
  // Detail of a write error: the append's first failing row in source order,
  // else the first failing output or LSE write in issue order
  bool write_error(uint32_t *resp) const {
    int first = app_write_resp_ ? app_write_resp_ : out_write_resp_;
    if (first) *resp = uint32_t(first);
    return first != 0;
  }

  int      status = kStOk;
  uint32_t detail = 0;
  uint32_t saturations = 0;
  bool     nan_seen = false;

 private:
  bool read_ok(uint64_t addr, uint64_t bytes);
  bool block_read_ok(uint64_t addr, uint32_t lpage);
  void write(uint64_t addr, const uint8_t *data, uint64_t bytes, bool append);
  bool translate(uint32_t lpage, uint32_t *ppage);
  bool do_append();
  bool do_pass(int pass);
  void load_block(uint64_t addr, uint16_t *out);
  bool visible(int row, int64_t pos) const;
  void page_update(RowState &rs, int row, uint32_t lpage, const uint16_t *q, int eq,
                   const Page &page);
  void merge(RowState &rs);
  void finalize(const RowState &rs, uint16_t *out, uint32_t *lse);
  void study_page(StudyRow &sr, int row, uint32_t lpage, const uint16_t *q, int eq,
                  const Page &page);
  Real study_score(const uint16_t *q, int eq, const Page &page, int t) const;
  void study_merge(StudyRow &sr);
  void study_finalize(const StudyRow &sr, int row);

  const Desc &d_;
  int      dim_;
  int      elem_bytes_;
  uint64_t block_bytes_;
  int      rows_;
  uint32_t first_;
  uint32_t last_;
  uint32_t part_;
  int      app_write_resp_ = 0;
  int      out_write_resp_ = 0;
  std::vector<AppendRow> patches_;
};

// The bus answers whole 64-byte beats, so a read fails when any beat holding
// part of it meets an error range. An FP8 scale entry fails with its line.
bool Run::read_ok(uint64_t addr, uint64_t bytes) {
  uint64_t lo = addr & ~uint64_t(63);
  uint64_t hi = (addr + bytes + 63) & ~uint64_t(63);
  int resp = range_resp(state().read_errors, lo, hi - lo);
  if (!resp) return true;
  status = kStReadErr;
  detail = uint32_t(resp);
  return false;
}

// The 256-byte bursts of a block that hold appended tokens only are not read,
// so their bytes cannot fail it.
bool Run::block_read_ok(uint64_t addr, uint32_t lpage) {
  uint64_t skip_lo = 0;
  uint64_t skip_hi = 0;
  if (d_.append) {
    int64_t page0 = int64_t(lpage) * kPageTokens;
    int64_t first = std::max(int64_t(d_.len) - int64_t(d_.tokens), page0) - page0;
    int64_t last = std::min(int64_t(d_.len) - 1, page0 + kPageTokens - 1) - page0;
    uint64_t token_bytes = block_bytes_ / kPageTokens;
    if (first <= last) {
      skip_lo = (uint64_t(first) * token_bytes + 255) / 256 * 256;
      skip_hi = uint64_t(last + 1) * token_bytes / 256 * 256;
    }
  }
  if (skip_lo >= skip_hi) return read_ok(addr, block_bytes_);
  if (skip_lo > 0 && !read_ok(addr, skip_lo)) return false;
  return skip_hi >= block_bytes_ || read_ok(addr + skip_hi, block_bytes_ - skip_hi);
}

// A write answered with an error leaves memory unchanged. The response covers
// every 64-byte beat of the burst, strobed or not.
void Run::write(uint64_t addr, const uint8_t *data, uint64_t bytes, bool append) {
  uint64_t lo = addr & ~uint64_t(63);
  uint64_t hi = (addr + bytes + 63) & ~uint64_t(63);
  int resp = range_resp(state().write_errors, lo, hi - lo);
  if (!resp) {
    mem_write(addr, data, bytes);
    return;
  }
  int &first = append ? app_write_resp_ : out_write_resp_;
  if (!first) first = resp;
}

bool Run::translate(uint32_t lpage, uint32_t *ppage) {
  uint32_t index = lpage - first_;
  if (index < 4) {
    *ppage = d_.inline_page[index];
    return true;
  }
  uint64_t entry = d_.bt_base + 4 * uint64_t(lpage);
  if (!read_ok(entry & ~uint64_t(63), 64)) return false;
  *ppage = load32(entry);
  if (*ppage == 0xFFFFFFFFu) {
    status = kStPageFault;
    detail = lpage;
    return false;
  }
  return true;
}

void Run::execute() {
  if (d_.append && !do_append()) return;
  int passes = (rows_ + kRowsPerPass - 1) / kRowsPerPass;
  for (int p = 0; p < passes; p++) {
    if (!do_pass(p)) return;
  }
}

// =============================================================================
// Append
// =============================================================================

bool Run::do_append() {
  int t_new = int(d_.tokens);
  uint64_t row_src = 2 * uint64_t(dim_);

  // Source rows, keys then values
  std::vector<uint16_t> src(2 * t_new * dim_);
  for (int j = 0; j < 2 * t_new; j++) {
    uint64_t addr = d_.app_addr + row_src * uint64_t(j);
    if (!read_ok(addr, row_src)) return false;
    std::vector<uint8_t> raw(row_src);
    mem_read(addr, raw.data(), row_src);
    for (int e = 0; e < dim_; e++) {
      src[j * dim_ + e] = uint16_t(raw[2 * e] | (raw[2 * e + 1] << 8));
    }
  }

  // Every page is translated before the first cache write
  uint32_t pos0 = d_.len - d_.tokens;
  uint32_t page0 = pos0 / kPageTokens;
  std::vector<uint32_t> ppage(t_new);
  for (int j = 0; j < t_new; j++) {
    uint32_t lpage = (pos0 + j) / kPageTokens;
    if (j > 0 && lpage == (pos0 + j - 1) / kPageTokens) {
      ppage[j] = ppage[j - 1];
    } else if (!translate(lpage, &ppage[j])) {
      return false;
    }
  }

  // Quantize and write, keys first
  uint64_t row_dst = uint64_t(dim_) * elem_bytes_;
  for (int side = 0; side < 2; side++) {
    uint64_t base = side ? d_.v_base : d_.k_base;
    for (int j = 0; j < t_new; j++) {
      uint32_t pos = pos0 + j;
      int pair = (pos / kPageTokens == page0) ? 0 : 1;
      uint32_t inv = side ? d_.v_inv[pair] : d_.k_inv[pair];
      const uint16_t *x = &src[(side * t_new + j) * dim_];
      AppendRow row;
      row.addr = base + (uint64_t(ppage[j]) << d_.page_shift) +
                 uint64_t(pos % kPageTokens) * row_dst;
      row.bytes.resize(row_dst);
      for (int e = 0; e < dim_; e++) {
        if (d_.fp8) {
          int sat = 0;
          row.bytes[e] = ew_k_bf16_to_fp8(x[e], inv, &sat);
          saturations += uint32_t(sat);
        } else {
          row.bytes[2 * e] = uint8_t(x[e]);
          row.bytes[2 * e + 1] = uint8_t(x[e] >> 8);
        }
      }
      // One single-beat write per source beat, so an error response leaves
      // just that beat's bytes unchanged
      uint64_t piece = d_.fp8 ? 32 : 64;
      for (uint64_t o = 0; o < row_dst; o += piece) {
        write(row.addr + o, &row.bytes[o], piece, true);
      }
      patches_.push_back(row);
    }
  }
  return true;
}

// =============================================================================
// Attention pass
// =============================================================================

// Appended rows are patched in, so a failed cache write does not change the
// data that attention sees.
void Run::load_block(uint64_t addr, uint16_t *out) {
  std::vector<uint8_t> raw(block_bytes_);
  mem_read(addr, raw.data(), block_bytes_);
  for (const AppendRow &row : patches_) {
    if (row.addr >= addr && row.addr + row.bytes.size() <= addr + block_bytes_) {
      memcpy(&raw[row.addr - addr], row.bytes.data(), row.bytes.size());
    }
  }
  int n = kPageTokens * dim_;
  for (int i = 0; i < n; i++) {
    out[i] = d_.fp8 ? ew_k_fp8_to_bf16(raw[i]) : uint16_t(raw[2 * i] | (raw[2 * i + 1] << 8));
  }
}

bool Run::visible(int row, int64_t pos) const {
  int64_t len = d_.len;
  int64_t t_new = d_.tokens;
  int64_t i = row / int64_t(d_.groups);
  int64_t query_pos = len - t_new + i;
  if (pos >= len) return false;
  if (d_.window_en && pos < query_pos - int64_t(d_.window) + 1) return false;
  if (pos < len - t_new || d_.mask_mode == kMaskNone) return true;
  int64_t j = pos - (len - t_new);
  if (d_.mask_mode == kMaskCausal) return j <= i;
  return (d_.tree[i] >> j) & 1;
}

// Accumulator of element e of token t
inline int acc_index(int dim, int t, int e) {
  int lane = e % kLanes;
  int a;
  if (dim == 256) {
    a = e / kLanes;
  } else if (dim == 128) {
    a = e / kLanes + 2 * (t % 2);
  } else {
    a = t % 4;
  }
  return a * kLanes + lane;
}

void Run::page_update(RowState &rs, int row, uint32_t lpage, const uint16_t *q, int eq,
                      const Page &page) {
  bool vis[kPageTokens];
  int64_t score[kPageTokens];
  bool any = false;

  // Scores of visible tokens
  int64_t mx = 0;
  for (int t = 0; t < kPageTokens; t++) {
    vis[t] = visible(row, int64_t(lpage) * kPageTokens + t);
    score[t] = 0;
    if (!vis[t]) continue;
    if (page.ek[t] == 0xFF || page.cs.nonfinite) rs.nonfinite = true;
    int ek = page.ek[t];
    int64_t s = ew::score_scaled(ew::score_sum(q, &page.keys[t * dim_], dim_, eq, ek), eq + ek,
                                 page.cs);
    score[t] = s;
    if (!any || s > mx) mx = s;
    any = true;
  }

  // Running maximum
  int32_t m_new = rs.m;
  int shift = 0;
  if (any) {
    int32_t mc = ew_k_ceil(mx);
    if (!rs.seen) {
      m_new = mc;
    } else {
      m_new = mc > rs.m ? mc : rs.m;
      shift = m_new - rs.m;
    }
  }

  // Probabilities: p (X40) for the products, p24 (FP32) for the running sum.
  // FP8 scales p by the page's value scale, pv = rnd40(p * vs); a nonfinite
  // vs gives a NaN or infinite pv, which makes the accumulators NaN.
  uint64_t pv[kPageTokens];
  uint32_t p24[kPageTokens];
  for (int t = 0; t < kPageTokens; t++) {
    int64_t x = score[t] - (int64_t(m_new) << 32);
    uint64_t p = vis[t] ? ew_k_exp2(x) : 0u;
    p24[t] = vis[t] ? ew_k_exp2_sum(x) : 0u;
    pv[t] = d_.fp8 ? ew_k_mul40(p, page.vs) : p;
  }
  uint32_t ps = ew_k_page_sum(p24);
  uint32_t l_old = rs.seen ? rs.l : 0u;
  rs.l = ew_k_add32(ew_k_rescale(l_old, shift), ps);
  if (any) {
    rs.m = m_new;
    rs.seen = true;
  }

  // Output accumulation: rescale code min(shift, 255), 255 clears
  if (shift) {
    int code = shift > 255 ? 255 : shift;
    for (int i = 0; i < kAccs * kLanes; i++) rs.acc[i] = ew_k_wacc_rescale(rs.acc[i], code);
  }
  for (int t = 0; t < kPageTokens; t++) {
    if (!vis[t]) continue;
    const uint16_t *v = &page.values[t * dim_];
    for (int e = 0; e < dim_; e++) {
      uint64_t &a = rs.acc[acc_index(dim_, t, e)];
      a = ew_k_wacc_fma(a, pv[t], v[e]);
    }
  }
}

void Run::merge(RowState &rs) {
  if (rs.seen) {
    if (!rs.bank_seen) {
      rs.bank_seen = true;
      rs.bank_m = rs.m;
      rs.bank_l = rs.l;
      memcpy(rs.bank, rs.acc, sizeof(rs.bank));
    } else {
      int32_t m_new = rs.m > rs.bank_m ? rs.m : rs.bank_m;
      int kb = m_new - rs.bank_m;
      int kp = m_new - rs.m;
      for (int i = 0; i < kAccs * kLanes; i++) {
        rs.bank[i] = ew_k_wacc_add(ew_k_wacc_scale(rs.bank[i], kb), ew_k_wacc_scale(rs.acc[i], kp));
      }
      rs.bank_l = ew_k_add32(ew_k_rescale(rs.bank_l, kb), ew_k_rescale(rs.l, kp));
      rs.bank_m = m_new;
    }
  }

  // Fresh partition state
  rs.seen = false;
  rs.m = 0;
  rs.l = 0;
  for (int i = 0; i < kAccs * kLanes; i++) rs.acc[i] = ew_k_wacc_fresh();
}

void Run::finalize(const RowState &rs, uint16_t *out, uint32_t *lse) {
  // A row that sees no token is +0 whatever its query and c
  if (!rs.bank_seen) {
    for (int e = 0; e < dim_; e++) out[e] = 0;
    *lse = kNegInf32;
    return;
  }
  if (rs.nonfinite) {
    for (int e = 0; e < dim_; e++) out[e] = kNan16;
    *lse = kNan32;
    return;
  }
  for (int e = 0; e < dim_; e++) {
    int c = e / kLanes;
    int n = e % kLanes;
    uint64_t o;
    if (dim_ == 256) {
      o = rs.bank[c * kLanes + n];
    } else if (dim_ == 128) {
      o = ew_k_wacc_add(rs.bank[c * kLanes + n], rs.bank[(c + 2) * kLanes + n]);
    } else {
      o = ew_k_wacc_add(ew_k_wacc_add(rs.bank[0 * kLanes + e], rs.bank[1 * kLanes + e]),
                        ew_k_wacc_add(rs.bank[2 * kLanes + e], rs.bank[3 * kLanes + e]));
    }
    out[e] = ew_k_normalize(o, rs.bank_l);
  }
  *lse = ew_k_lse(rs.bank_m, rs.bank_l);
}

// Score with the aligned sum, the combined scale and the 16.32 floor each
// either bit-exact or exact
Real Run::study_score(const uint16_t *q, int eq, const Page &page, int t) const {
  const uint16_t *k = &page.keys[t * dim_];
  int ek = page.ek[t];
  bool sum_exact = exact_stage(EW_STUDY_SUM);
  bool cs_exact = exact_stage(EW_STUDY_CSCALE);
  bool floor_exact = exact_stage(EW_STUDY_SCORE);
  if (!sum_exact && !cs_exact && !floor_exact) {
    int64_t s = ew::score_scaled(ew::score_sum(q, k, dim_, eq, ek), eq + ek, page.cs);
    return std::ldexp(Real(s), -32);
  }

  Real sum = 0;
  if (sum_exact) {
    for (int e = 0; e < dim_; e++) sum += bf16_real(q[e]) * bf16_real(k[e]);
  } else {
    sum = std::ldexp(Real(ew::score_sum(q, k, dim_, eq, ek)), eq + ek - 290);
  }
  Real cs = 0;
  if (cs_exact) {
    cs = fp32_real(d_.scale_c) * (d_.fp8 ? fp32_real(page.ks) : 1);
  } else if (!page.cs.zero && !page.cs.nonfinite) {
    cs = std::ldexp(Real(page.cs.man), page.cs.exp);
    if (page.cs.sign) cs = -cs;
  }
  Real s = cs * sum;
  if (floor_exact) return s;
  s = std::ldexp(std::floor(std::ldexp(s, 32)), -32);
  if (s > 0x1p15L - 0x1p-32L) s = 0x1p15L - 0x1p-32L;
  if (s < -0x1p15L) s = -0x1p15L;
  return s;
}

void Run::study_page(StudyRow &sr, int row, uint32_t lpage, const uint16_t *q, int eq,
                     const Page &page) {
  bool vis[kPageTokens];
  Real score[kPageTokens];
  bool any = false;
  Real mx = 0;

  // Scores
  for (int t = 0; t < kPageTokens; t++) {
    vis[t] = visible(row, int64_t(lpage) * kPageTokens + t);
    score[t] = 0;
    if (!vis[t]) continue;
    score[t] = study_score(q, eq, page, t);
    Real s = score[t];
    if (!any || s > mx) mx = s;
    any = true;
  }

  // Running maximum
  int32_t m_new = sr.m;
  int shift = 0;
  if (any) {
    int32_t mc = int32_t(std::ceil(mx));
    if (!sr.seen) {
      m_new = mc;
    } else {
      m_new = mc > sr.m ? mc : sr.m;
      shift = m_new - sr.m;
    }
  }

  // Exponential, p and pv, p24 and the running sum
  Real p[kPageTokens];
  Real pv[kPageTokens];
  uint32_t p24[kPageTokens];
  Real page_exact = 0;
  Real vscale = d_.fp8 ? fp32_real(page.vs) : 1;
  bool floor_on = !exact_stage(EW_STUDY_FLOOR);
  for (int t = 0; t < kPageTokens; t++) {
    p[t] = 0;
    pv[t] = 0;
    p24[t] = 0;
    if (!vis[t]) continue;
    Real x = score[t] - m_new;
    Real raw;
    if (floor_on && x < -126) {
      raw = 0;
    } else if (exact_stage(EW_STUDY_EXP)) {
      raw = std::exp2(x);
    } else {
      // Table value at x's grid point, applied as a ratio when x is off the grid
      Real scaled = std::ldexp(x, 32);
      int64_t xi = int64_t(std::floor(scaled));
      int64_t i = xi >> 32;
      uint32_t f = uint32_t(xi & 0xFFFFFFFF);
      Real y = Real(ew::exp2_y(f));
      if (scaled == Real(xi)) {
        raw = std::ldexp(y, int(i) - 40);
      } else {
        Real grid = std::ldexp(std::exp2(std::ldexp(Real(f), -32)), 40);
        raw = std::exp2(x) * (y / grid);
      }
    }
    bool round_p = !exact_stage(EW_STUDY_PROUND);
    p[t] = round_p ? round_sig(raw, 32) : raw;
    pv[t] = d_.fp8 ? (round_p ? round_sig(p[t] * vscale, 32) : p[t] * vscale) : p[t];
    if (floor_on && std::fabs(pv[t]) < 0x1p-126L) pv[t] = 0;
    p24[t] = fp32_of(round_sig(raw, 24));
    page_exact += p[t];
  }
  sr.l_bits = ew_k_add32(ew_k_rescale(sr.seen ? sr.l_bits : 0u, shift), ew_k_page_sum(p24));
  sr.l_exact = std::ldexp(sr.seen ? sr.l_exact : 0, -shift) + page_exact;
  if (any) {
    sr.m = m_new;
    sr.seen = true;
  }

  // Output accumulation
  if (shift) {
    int code = shift > 255 ? 255 : shift;
    if (exact_stage(EW_STUDY_ACC)) code = shift;
    for (int i = 0; i < kAccs * kLanes; i++) study_rescale(sr.acc[i], code, true);
  }
  for (int t = 0; t < kPageTokens; t++) {
    if (!vis[t]) continue;
    const uint16_t *v = &page.values[t * dim_];
    for (int e = 0; e < dim_; e++) study_fma(sr.acc[acc_index(dim_, t, e)], pv[t], bf16_real(v[e]));
  }
}

void Run::study_merge(StudyRow &sr) {
  if (sr.seen) {
    if (!sr.bank_seen) {
      sr.bank_seen = true;
      sr.bank_m = sr.m;
      sr.bank_l_exact = sr.l_exact;
      sr.bank_l_bits = sr.l_bits;
      for (int i = 0; i < kAccs * kLanes; i++) sr.bank[i] = sr.acc[i];
    } else {
      int32_t m_new = sr.m > sr.bank_m ? sr.m : sr.bank_m;
      int kb = m_new - sr.bank_m;
      int kp = m_new - sr.m;
      for (int i = 0; i < kAccs * kLanes; i++) {
        StudyAcc b = sr.bank[i];
        StudyAcc a = sr.acc[i];
        study_rescale(b, kb, false);
        study_rescale(a, kp, false);
        sr.bank[i] = study_wadd(b, a);
      }
      sr.bank_l_bits = ew_k_add32(ew_k_rescale(sr.bank_l_bits, kb), ew_k_rescale(sr.l_bits, kp));
      sr.bank_l_exact = std::ldexp(sr.bank_l_exact, -kb) + std::ldexp(sr.l_exact, -kp);
      sr.bank_m = m_new;
    }
  }
  sr.seen = false;
  sr.m = 0;
  sr.l_exact = 0;
  sr.l_bits = 0;
  for (int i = 0; i < kAccs * kLanes; i++) sr.acc[i] = StudyAcc();
}

void Run::study_finalize(const StudyRow &sr, int row) {
  std::vector<double> &out = state().study_out;
  for (int e = 0; e < dim_; e++) {
    double &o_out = out[size_t(row) * dim_ + e];
    if (!sr.bank_seen) {
      o_out = 0;
      continue;
    }
    int c = e / kLanes;
    int n = e % kLanes;
    StudyAcc o;
    if (dim_ == 256) {
      o = sr.bank[c * kLanes + n];
    } else if (dim_ == 128) {
      o = study_wadd(sr.bank[c * kLanes + n], sr.bank[(c + 2) * kLanes + n]);
    } else {
      o = study_wadd(study_wadd(sr.bank[e], sr.bank[kLanes + e]),
                     study_wadd(sr.bank[2 * kLanes + e], sr.bank[3 * kLanes + e]));
    }

    // Bit-exact tail through the kernel when the partial sums are integral
    uint32_t tail = EW_STUDY_ACC | EW_STUDY_WADD | EW_STUDY_LRECIP | EW_STUDY_BF16;
    if ((state().study_exact & tail) == 0 && o.man == std::floor(o.man)) {
      ew::Wacc w;
      w.man = int64_t(o.man);
      w.exp = o.exp;
      uint16_t b = ew_k_normalize(ew::wacc_pack(w), sr.bank_l_bits);
      o_out = double(bf16_real(b));
      continue;
    }
    Real value = std::ldexp(o.man, o.exp);
    Real q;
    if (exact_stage(EW_STUDY_LRECIP)) {
      q = value / sr.bank_l_exact;
    } else {
      int el = int((sr.bank_l_bits >> 23) & 0xFFu) - 127;
      q = std::ldexp(value * Real(ew_k_recip(sr.bank_l_bits)), -24 - el);
    }
    if (!exact_stage(EW_STUDY_BF16)) {
      q = round_sig(q, 8);
      if (std::fabs(q) < 0x1p-126L) q = 0;
    }
    o_out = double(q);
  }
}

bool Run::do_pass(int pass) {
  int row0 = pass * kRowsPerPass;
  int nrows = rows_ - row0 < kRowsPerPass ? rows_ - row0 : kRowsPerPass;
  uint64_t row_bytes = 2 * uint64_t(dim_);

  // Query rows
  uint64_t q0 = d_.q_addr + uint64_t(row0) * row_bytes;
  if (!read_ok(q0, uint64_t(nrows) * row_bytes)) return false;
  std::vector<uint16_t> q(nrows * dim_);
  std::vector<int> eq(nrows);
  std::vector<RowState> rs(nrows);
  bool study = state().study;
  std::vector<StudyRow> sr(study ? nrows : 0);
  std::vector<uint8_t> raw(row_bytes);
  bool c_bad = ((d_.scale_c >> 23) & 0xFFu) == 0xFFu;
  for (int r = 0; r < nrows; r++) {
    mem_read(q0 + uint64_t(r) * row_bytes, raw.data(), row_bytes);
    for (int e = 0; e < dim_; e++) q[r * dim_ + e] = uint16_t(raw[2 * e] | (raw[2 * e + 1] << 8));
    eq[r] = int(ew_k_max_exp16(&q[r * dim_], dim_));
    if (eq[r] == 0xFF || c_bad) rs[r].nonfinite = true;
    for (int i = 0; i < kAccs * kLanes; i++) {
      rs[r].acc[i] = ew_k_wacc_fresh();
      rs[r].bank[i] = ew_k_wacc_fresh();
    }
  }

  // Pages in order, partition by partition
  std::vector<uint16_t> keys(kPageTokens * dim_);
  std::vector<uint16_t> values(kPageTokens * dim_);
  uint32_t npages = last_ - first_ + 1;
  for (uint32_t n = 0; n < npages; n++) {
    uint32_t lpage = first_ + n;
    uint32_t ppage;
    if (!translate(lpage, &ppage)) return false;

    Page page;
    page.ks = 0;
    page.vs = 0;
    if (d_.fp8) {
      uint64_t entry = d_.scale_base + (uint64_t(ppage) << d_.scale_shift);
      if (!read_ok(entry, 8)) return false;
      page.ks = load32(entry);
      page.vs = load32(entry + 4);
    }
    page.cs = ew::combined_scale(d_.scale_c, page.ks, d_.fp8);
    uint64_t k_addr = d_.k_base + (uint64_t(ppage) << d_.page_shift);
    uint64_t v_addr = d_.v_base + (uint64_t(ppage) << d_.page_shift);
    if (!block_read_ok(k_addr, lpage)) return false;
    if (!block_read_ok(v_addr, lpage)) return false;
    load_block(k_addr, keys.data());
    load_block(v_addr, values.data());

    page.keys = keys.data();
    page.values = values.data();
    for (int t = 0; t < kPageTokens; t++) page.ek[t] = int(ew_k_max_exp16(&keys[t * dim_], dim_));

    for (int r = 0; r < nrows; r++) {
      page_update(rs[r], row0 + r, lpage, &q[r * dim_], eq[r], page);
      if (study) study_page(sr[r], row0 + r, lpage, &q[r * dim_], eq[r], page);
    }

    bool part_end = (part_ != 0 && (n + 1) % part_ == 0) || n + 1 == npages;
    if (part_end) {
      for (int r = 0; r < nrows; r++) {
        merge(rs[r]);
        if (study) study_merge(sr[r]);
      }
    }
  }

  // Finalize and write, each row then the LSE beat
  std::vector<uint16_t> out(dim_);
  std::vector<uint8_t> lse_bytes(4 * nrows);
  for (int r = 0; r < nrows; r++) {
    uint32_t lse;
    finalize(rs[r], out.data(), &lse);
    if (study) study_finalize(sr[r], row0 + r);
    std::vector<uint8_t> bytes(row_bytes);
    for (int e = 0; e < dim_; e++) {
      if ((out[e] & 0x7FFFu) > 0x7F80u) nan_seen = true;
      bytes[2 * e] = uint8_t(out[e]);
      bytes[2 * e + 1] = uint8_t(out[e] >> 8);
    }
    if ((lse & 0x7FFFFFFFu) > 0x7F800000u) nan_seen = true;
    for (int b = 0; b < 4; b++) lse_bytes[4 * r + b] = uint8_t(lse >> (8 * b));

    // Bursts of at most 256 bytes, aligned to 256 bytes
    uint64_t addr = d_.o_addr + uint64_t(row0 + r) * row_bytes;
    uint64_t done = 0;
    while (done < row_bytes) {
      uint64_t a = addr + done;
      uint64_t n = 256 - (a & 0xFF);
      if (n > row_bytes - done) n = row_bytes - done;
      write(a, &bytes[done], n, false);
      done += n;
    }
  }
  write(d_.lse_addr + 4 * uint64_t(row0), lse_bytes.data(), lse_bytes.size(), false);
  return true;
}

void set_record(uint32_t tag, int status, uint32_t flags, uint32_t detail, uint32_t sat) {
  State &s = state();
  s.record[0] = (tag & 0xFFFFu) | (uint32_t(status) << 16) | (flags << 24);
  s.record[1] = detail;
  s.record[2] = sat;
  for (int i = 3; i < 8; i++) s.record[i] = 0;
}

}  // namespace

// =============================================================================
// C interface
// =============================================================================

extern "C" {

void ew_model_reset(void) {
  State &s = state();
  s.mem.clear();
  s.read_errors.clear();
  s.write_errors.clear();
  s.part_default = kPartReset;
  s.fp8_en = true;
  s.append_en = true;
  s.tree_en = true;
  s.study = false;
  s.study_exact = 0;
  s.study_out.clear();
  for (int i = 0; i < 8; i++) s.record[i] = 0;
}

void ew_model_set_build(int fp8_en, int append_en, int tree_en) {
  State &s = state();
  s.fp8_en = fp8_en != 0;
  s.append_en = append_en != 0;
  s.tree_en = tree_en != 0;
}

void ew_model_mem_write32(uint64_t addr, uint32_t data) {
  uint8_t b[4] = {uint8_t(data), uint8_t(data >> 8), uint8_t(data >> 16), uint8_t(data >> 24)};
  mem_write(addr, b, 4);
}

uint32_t ew_model_mem_read32(uint64_t addr) { return load32(addr); }

void ew_model_mem_write_block(uint64_t addr, const void *data, uint64_t bytes) {
  mem_write(addr, static_cast<const uint8_t *>(data), bytes);
}

void ew_model_mem_read_block(uint64_t addr, void *data, uint64_t bytes) {
  mem_read(addr, static_cast<uint8_t *>(data), bytes);
}

void ew_model_read_error(uint64_t lo, uint64_t hi, int resp) {
  state().read_errors.push_back(ErrorRange{lo, hi, resp, 0});
}

void ew_model_read_error_after(uint64_t lo, uint64_t hi, int resp, uint32_t skip) {
  state().read_errors.push_back(ErrorRange{lo, hi, resp, skip});
}

void ew_model_write_error(uint64_t lo, uint64_t hi, int resp) {
  state().write_errors.push_back(ErrorRange{lo, hi, resp, 0});
}

void ew_model_set_part_default(uint32_t pages) { state().part_default = pages; }

void ew_model_study(int enable, uint32_t exact) {
  state().study = enable != 0;
  state().study_exact = exact;
}

void ew_model_study_read(double *out, uint64_t count) {
  const std::vector<double> &o = state().study_out;
  for (uint64_t i = 0; i < count; i++) out[i] = i < o.size() ? o[i] : 0.0;
}

int ew_model_run(uint64_t desc_addr) {
  Desc d;
  decode_desc(desc_addr, &d);
  uint32_t fail = validate(d);
  if (fail) {
    set_record(d.tag, kStInvalid, 0, fail, 0);
    return kStInvalid;
  }

  if (state().study) state().study_out.assign(size_t(d.groups * d.tokens) * (64u << d.dcode), 0.0);
  Run run(d);
  run.execute();
  int status = run.status;
  uint32_t detail = run.detail;
  if (status == kStOk && run.write_error(&detail)) status = kStWriteErr;
  uint32_t flags = (run.nan_seen ? 1u : 0u) | (run.saturations ? 2u : 0u);
  set_record(d.tag, status, flags, detail, run.saturations);
  return status;
}

uint32_t ew_model_record(int word) {
  if (word < 0 || word > 7) return 0;
  return state().record[word];
}

}  // extern "C"
