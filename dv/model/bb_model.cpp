// Bit-exact reference model of the detector
#include "bb_model.h"

#include <algorithm>
#include <cstdlib>

namespace bb {

// Bits

Bits::Bits(unsigned width) : width_(width), words_((width + 31) / 32, 0) {}

Bits::Bits(unsigned width, const uint32_t* words) : Bits(width) {
  for (size_t n = 0; n < words_.size(); ++n) words_[n] = words[n];
  if (width % 32) words_.back() &= (1u << (width % 32)) - 1;
}

uint64_t Bits::get(unsigned offset, unsigned width) const {
  uint64_t value = 0;
  for (unsigned n = 0; n < width; ++n) {
    unsigned pos = offset + n;
    if (pos < width_ && ((words_[pos / 32] >> (pos % 32)) & 1u)) value |= uint64_t{1} << n;
  }
  return value;
}

int64_t Bits::get_signed(unsigned offset, unsigned width) const {
  uint64_t value = get(offset, width);
  if (width < 64 && ((value >> (width - 1)) & 1u)) value -= uint64_t{1} << width;
  return static_cast<int64_t>(value);
}

void Bits::set(unsigned offset, unsigned width, uint64_t value) {
  for (unsigned n = 0; n < width; ++n) {
    unsigned pos = offset + n;
    if (pos >= width_) break;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> n) & 1u)
      words_[pos / 32] |= mask;
    else
      words_[pos / 32] &= ~mask;
  }
}

void Bits::copy_to(uint32_t* words) const {
  for (size_t n = 0; n < words_.size(); ++n) words[n] = words_[n];
}

// helpers

namespace {

int64_t sat(int64_t value, unsigned width) {
  int64_t high = (int64_t{1} << (width - 1)) - 1;
  int64_t low = -(int64_t{1} << (width - 1));
  return std::min(high, std::max(low, value));
}

int64_t usat(int64_t value, unsigned width) {
  int64_t high = (int64_t{1} << width) - 1;
  return std::min(high, std::max<int64_t>(0, value));
}

// arithmetic shift, flooring
int64_t asr(int64_t value, unsigned shift) { return value >> shift; }

int64_t round_shift(int64_t value, unsigned shift) {
  return asr(value + (int64_t{1} << (shift - 1)), shift);
}

int64_t abs64(int64_t value) { return value < 0 ? -value : value; }

constexpr unsigned kCordicIter = 16;
constexpr int64_t kCordicKinv = 39797;

// rounding shifts that follow from the formats
constexpr unsigned kScaleShift = kSampleFrac + kGFrac - kAFrac;     // less the g exponent
constexpr unsigned kRotateShift = kTFrac + kGFrac - kAFrac;         // less the g exponent
constexpr unsigned kQhShift = kIdentityFrac - kQhFrac;
constexpr unsigned kTShift = kSampleFrac + kQhFrac - kTFrac;
constexpr unsigned kQShift = kAFrac - kQFrac;
constexpr unsigned kDcShift = 2 * kQFrac - kMetricFrac;
static_assert(kScaleShift > (1u << kGExpWidth) - 1, "scaling shift must stay positive");
static_assert(kRotateShift > (1u << kGExpWidth) - 1, "rotation shift must stay positive");

uint64_t g_cordic_overflows = 0;

int64_t wrap_word(int64_t value) {
  int64_t wrapped = value & ((int64_t{1} << kCordicWidth) - 1);
  if (wrapped >> (kCordicWidth - 1)) wrapped -= int64_t{1} << kCordicWidth;
  if (wrapped != value) ++g_cordic_overflows;
  return wrapped;
}

int64_t corr(int64_t value) { return wrap_word(asr(value * kCordicKinv, 16)); }

struct Steps {
  int pre = 0;
  bool d[kCordicIter] = {};
};

int64_t cordic_vector(int64_t x, int64_t y, Steps& steps) {
  steps.pre = 0;
  if (x < 0 && y >= 0) {
    int64_t nx = y, ny = -x;
    x = nx;
    y = ny;
    steps.pre = 1;
  } else if (x < 0 && y < 0) {
    int64_t nx = -y, ny = x;
    x = nx;
    y = ny;
    steps.pre = -1;
  }
  for (unsigned i = 0; i < kCordicIter; ++i) {
    steps.d[i] = y >= 0;
    int64_t nx, ny;
    if (steps.d[i]) {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
    } else {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
    }
    x = wrap_word(nx);
    y = wrap_word(ny);
  }
  return corr(x);
}

void cordic_rotate(int64_t& u, int64_t& v, const Steps& steps) {
  if (steps.pre == 1) {
    int64_t nu = v, nv = -u;
    u = nu;
    v = nv;
  } else if (steps.pre == -1) {
    int64_t nu = -v, nv = u;
    u = nu;
    v = nv;
  }
  for (unsigned i = 0; i < kCordicIter; ++i) {
    int64_t nu, nv;
    if (steps.d[i]) {
      nu = u + asr(v, i);
      nv = v - asr(u, i);
    } else {
      nu = u - asr(v, i);
      nv = v + asr(u, i);
    }
    u = wrap_word(nu);
    v = wrap_word(nv);
  }
  u = corr(u);
  v = corr(v);
}

// r_off index of (j, k), j < k
int off_index(int j, int k) {
  static const int index[kStreams][kStreams] = {
      {-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};
  return index[j][k];
}

unsigned clamp_streams(unsigned n) { return std::min<unsigned>(n, kStreams); }

unsigned gray_bit(unsigned index, unsigned m, unsigned bit) {
  unsigned gray = index ^ (index >> 1);
  return (gray >> (m - 1 - bit)) & 1u;
}

}  // namespace

uint64_t cordic_overflows() { return g_cordic_overflows; }
void clear_cordic_overflows() { g_cordic_overflows = 0; }

// Codes 6 and 7 never pass the descriptor push. A unit bench can still
// drive them, and they act as 4096-QAM, as in the design's decoder.
unsigned bits_per_axis(unsigned mod) { return std::min(mod, kModMax) + 1; }

unsigned qam_norm(unsigned mod) {
  static const unsigned norm[kModMax + 1] = {46341, 20724, 10112, 5026, 2510, 1254};
  return norm[std::min(mod, kModMax)];
}

// At 4096-QAM gc would be only 627 to 1254, and its rounding a gain error
// of up to 8e-4, so it keeps five more fraction bits there.
unsigned gc_extra(unsigned mod) {
  static const unsigned extra[kModMax + 1] = {0, 0, 0, 0, 0, 5};
  return extra[std::min(mod, kModMax)];
}

Settings settings_from_register(uint32_t value) {
  Settings settings;
  settings.linf = value & 1u;
  settings.extrinsic = (value >> 1) & 1u;
  settings.llr_shift = (value >> 4) & 0xFu;
  settings.clip = (value >> 8) & 0x7Fu;
  settings.apriori_scale = (value >> 16) & 0x7u;
  return settings;
}

uint32_t settings_to_register(const Settings& settings) {
  return (settings.linf ? 1u : 0u) | (settings.extrinsic ? 2u : 0u) | (settings.llr_shift << 4) |
         (settings.clip << 8) | (settings.apriori_scale << 16);
}

// MMSE regularization per modulation. D2 is its own rounding of NORM^2, not
// D squared, and it decides ties in the sort.
unsigned mmse_d(unsigned mod) {
  static const unsigned d[kModMax + 1] = {11585, 5181, 2528, 1257, 628, 314};
  return d[std::min(mod, kModMax)];
}

unsigned mmse_d2(unsigned mod) {
  static const unsigned d2[kModMax + 1] = {524289, 104855, 24964, 6167, 1538, 384};
  return d2[std::min(mod, kModMax)];
}

// sorted CORDIC QR

// The static schedule, built step by step from the state the earlier steps
// left. Row i works on columns 0 to min(i, 3): a phase vectoring first, then
// it waits at the column until it is the second row of a pair.
std::vector<QrStep> derive_qr_schedule(int rows) {
  std::vector<int> column(rows, 0);
  std::vector<bool> phased(rows, false);
  std::vector<bool> done(rows, false);
  std::vector<QrStep> steps;

  for (;;) {
    QrStep step;
    std::vector<bool> busy(rows, false);

    // pairs of the rows that took their phase vectoring at the column
    for (int k = 0; k < kStreams; ++k) {
      std::vector<int> waiting;
      for (int i = 0; i < rows; ++i)
        if (!done[i] && column[i] == k && phased[i]) waiting.push_back(i);
      for (size_t n = 0; n + 1 < waiting.size(); n += 2) {
        step.pairs.push_back({k, waiting[n], waiting[n + 1]});
        busy[waiting[n]] = busy[waiting[n + 1]] = true;
      }
    }

    // phase vectorings of every other row new at its column
    for (int k = 0; k < kStreams; ++k)
      for (int i = 0; i < rows; ++i)
        if (!busy[i] && !done[i] && !phased[i] && column[i] == k) step.phase.push_back({k, i, -1});

    if (step.phase.empty() && step.pairs.empty()) break;

    for (const QrOp& op : step.phase) phased[op.p] = true;
    for (const QrOp& op : step.pairs) {
      phased[op.q] = false;
      if (++column[op.q] > std::min(op.q, kStreams - 1)) done[op.q] = true;
    }
    steps.push_back(step);
  }
  return steps;
}

const std::vector<QrStep>& qr_schedule() {
  static const std::vector<QrStep> schedule = derive_qr_schedule(kWorkRows);
  return schedule;
}

namespace {

using WorkMatrix = int64_t[kWorkRows][kWorkColumns];

void phase_vectoring(WorkMatrix& w_re, WorkMatrix& w_im, int row, int k) {
  Steps steps;
  w_re[row][k] = cordic_vector(w_re[row][k], w_im[row][k], steps);
  w_im[row][k] = 0;
  for (int j = k + 1; j < kWorkColumns; ++j) cordic_rotate(w_re[row][j], w_im[row][j], steps);
}

void givens_pair(WorkMatrix& w_re, WorkMatrix& w_im, int p, int q, int k) {
  Steps steps;
  w_re[p][k] = cordic_vector(w_re[p][k], w_re[q][k], steps);
  w_im[p][k] = 0;
  w_re[q][k] = 0;
  w_im[q][k] = 0;
  for (int j = k + 1; j < kWorkColumns; ++j) {
    cordic_rotate(w_re[p][j], w_re[q][j], steps);
    cordic_rotate(w_im[p][j], w_im[q][j], steps);
  }
}

}  // namespace

ChanRow qr(const QrReq& req) {
  unsigned n = clamp_streams(req.n_streams);
  int antennas = static_cast<int>(std::min<unsigned>(req.n_rx, kAntennas));

  // scaling, absent antennas zero
  int64_t a_re[kStreams][kAntennas] = {};  // [column][antenna]
  int64_t a_im[kStreams][kAntennas] = {};
  for (unsigned j = 0; j < n; ++j) {
    unsigned extra = gc_extra(req.mods[j]);
    int64_t gc = (int64_t{req.g} * qam_norm(req.mods[j]) + (1 << (15 - extra))) >> (16 - extra);
    unsigned shift = kScaleShift + extra - req.g_exp;
    for (int i = 0; i < antennas; ++i) {
      a_re[j][i] = sat(round_shift(req.h_re[j][i] * gc, shift), kAWidth);
      a_im[j][i] = sat(round_shift(req.h_im[j][i] * gc, shift), kAWidth);
    }
  }

  // column order
  int64_t norm[kStreams] = {};
  int64_t key[kStreams] = {};
  unsigned perm[kStreams] = {0, 1, 2, 3};
  for (unsigned j = 0; j < n; ++j) {
    for (int i = 0; i < kAntennas; ++i) norm[j] += a_re[j][i] * a_re[j][i] + a_im[j][i] * a_im[j][i];
    key[j] = norm[j] + (req.qr_mmse ? mmse_d2(req.mods[j]) : 0);
  }
  std::stable_sort(perm, perm + n, [&](unsigned x, unsigned y) { return key[x] < key[y]; });

  // working matrix: antennas, then one D row per stream in MMSE mode
  WorkMatrix w_re = {};
  WorkMatrix w_im = {};
  for (int i = 0; i < antennas; ++i) {
    for (unsigned k = 0; k < n; ++k) {
      w_re[i][k] = a_re[perm[k]][i] * (1 << kCordicGuard);
      w_im[i][k] = a_im[perm[k]][i] * (1 << kCordicGuard);
    }
    w_re[i][kStreams + i] = int64_t{1} << kIdentityFrac;
  }
  int present = antennas;
  if (req.qr_mmse) {
    for (unsigned k = 0; k < n; ++k) w_re[antennas + k][k] = mmse_d(req.mods[perm[k]]);
    present += static_cast<int>(n);
  }

  // Operations on absent rows are skipped, not vectored as (x, 0): the CORDIC
  // gain correction would change them. An absent first row never meets a
  // present second row.
  for (const QrStep& step : qr_schedule()) {
    for (const QrOp& op : step.phase)
      if (op.p < present) phase_vectoring(w_re, w_im, op.p, op.column);
    for (const QrOp& op : step.pairs)
      if (op.q < present) givens_pair(w_re, w_im, op.p, op.q, op.column);
  }

  ChanRow row;
  for (int k = 0; k < kStreams; ++k) row.perm[k] = perm[k];
  for (unsigned k = 0; k < n; ++k) {
    row.r_diag[k] = static_cast<int>(sat(round_shift(w_re[k][k], kCordicGuard), kRWidth));
    // a zero stream keeps r_diag = 0 in MMSE mode too, not about d
    if (req.qr_mmse && norm[perm[k]] == 0) row.r_diag[k] = 0;
    row.zero_diag[k] = row.r_diag[k] == 0;
    row.mods[k] = req.mods[perm[k]];
    for (int i = 0; i < kAntennas; ++i) {
      row.qh_re[k][i] = static_cast<int>(sat(round_shift(w_re[k][kStreams + i], kQhShift), kQhWidth));
      row.qh_im[k][i] = static_cast<int>(sat(round_shift(w_im[k][kStreams + i], kQhShift), kQhWidth));
    }
    for (unsigned j = 0; j < k; ++j) {
      int index = off_index(j, k);
      row.off_re[index] = static_cast<int>(sat(round_shift(w_re[j][k], kCordicGuard), kRWidth));
      row.off_im[index] = static_cast<int>(sat(round_shift(w_im[j][k], kCordicGuard), kRWidth));
    }
  }
  return row;
}

// rotation

LaneReq rotate(const Vec& vec, const ChanRow& row_in) {
  ChanRow row = vec.read_en ? row_in : ChanRow{};
  unsigned n = clamp_streams(vec.n_streams);
  LaneReq req;

  for (unsigned k = 0; k < n; ++k) {
    int64_t z_re = 0, z_im = 0;
    for (int i = 0; i < kAntennas; ++i) {
      z_re += int64_t{row.qh_re[k][i]} * vec.y_re[i] - int64_t{row.qh_im[k][i]} * vec.y_im[i];
      z_im += int64_t{row.qh_re[k][i]} * vec.y_im[i] + int64_t{row.qh_im[k][i]} * vec.y_re[i];
    }
    int64_t t_re = sat(round_shift(z_re, kTShift), kTWidth);
    int64_t t_im = sat(round_shift(z_im, kTShift), kTWidth);
    unsigned shift = kRotateShift - vec.g_exp;
    req.ytil[2 * k] = static_cast<int>(sat(round_shift(t_re * vec.g, shift), kResWidth));
    req.ytil[2 * k + 1] = static_cast<int>(sat(round_shift(t_im * vec.g, shift), kResWidth));
  }

  for (int k = 0; k < kStreams; ++k) {
    req.r_diag[k] = row.r_diag[k];
    req.mods[k] = row.mods[k];
    req.zero_diag[k] = row.zero_diag[k];
    req.perm[k] = row.perm[k];
    unsigned m = bits_per_axis(row.mods[k]);
    for (int axis = 0; axis < 2; ++axis)
      for (unsigned i = 0; i < m; ++i)
        req.level_prior[2 * k + axis][i] = vec.prior[kSlotsPerStream * row.perm[k] + axis * m + i];
  }
  for (int n_off = 0; n_off < kOffDiag; ++n_off) {
    req.off_re[n_off] = row.off_re[n_off];
    req.off_im[n_off] = row.off_im[n_off];
  }
  req.n_streams = vec.n_streams;
  std::copy(vec.prior, vec.prior + kSlots, req.prior);
  req.settings = vec.settings;
  req.meta = vec.meta;
  return req;
}

// K-best lane

namespace {

struct Survivor {
  int64_t b[kRows] = {};
  int64_t a = 0;
  int64_t c = 0;
  unsigned symbol[kRows] = {};  // PAM index per row
};

struct Candidate {
  int parent;
  int64_t s;
  int64_t a;
  int64_t c;
  int64_t key;
};

int64_t key_of(const Survivor& survivor) { return usat(survivor.c + survivor.a, kMetricWidth); }

void record_stage(StageList& record, size_t count) {
  record.count = static_cast<int>(count);
  record.symbol.assign(count, 0);
  record.parent.assign(count, 0);
  record.a.assign(count, 0);
  record.c.assign(count, 0);
  record.valid.assign(count, false);
}

}  // namespace

LaneRsp lane(const LaneReq& req, LaneTrace* trace, const Tree& tree) {
  unsigned n = clamp_streams(req.n_streams);
  const Settings& settings = req.settings;

  std::vector<Survivor> list(1);
  for (int rho = 0; rho < kRows; ++rho) list[0].b[rho] = req.ytil[rho];

  for (int stage = 1; stage <= kRows; ++stage) {
    int rho = kRows - stage;
    unsigned k = rho / 2;
    int axis = rho % 2;
    StageList record;

    if (k >= n) {
      record_stage(record, list.size());
      for (size_t e = 0; e < list.size(); ++e) {
        record.parent[e] = static_cast<unsigned>(e);
        record.a[e] = static_cast<unsigned>(list[e].a);
        record.c[e] = static_cast<unsigned>(list[e].c);
        record.valid[e] = true;
      }
      if (trace) trace->stage[stage - 1] = record;
      continue;
    }

    int64_t r = req.r_diag[k];
    bool zero = req.zero_diag[k] || r == 0;
    unsigned m = bits_per_axis(req.mods[k]);
    int64_t points = int64_t{1} << m;
    int children = static_cast<int>(std::min<int64_t>(points, tree.window));

    // children, nearest first, lower point on a tie
    std::vector<Candidate> candidates;
    for (size_t p = 0; p < list.size(); ++p) {
      const Survivor& parent = list[p];
      int64_t b = parent.b[rho];
      std::vector<int64_t> symbols;
      if (zero) {
        symbols.push_back(1);
      } else {
        for (int64_t s = -(points - 1); s <= points - 1; s += 2) symbols.push_back(s);
        std::stable_sort(symbols.begin(), symbols.end(), [&](int64_t x, int64_t y) {
          int64_t dx = abs64(b - r * x), dy = abs64(b - r * y);
          return dx < dy || (dx == dy && x < y);
        });
        symbols.resize(children);
      }
      for (int64_t s : symbols) {
        int64_t e = b - r * s;
        int64_t q = std::min<int64_t>(abs64(e) >> kQShift, kQMax);
        int64_t dc = (q * q) >> kDcShift;
        int64_t c = settings.linf ? std::max(parent.c, dc) : usat(parent.c + dc, kMetricWidth);
        int64_t pi = 0;
        if (!zero) {
          unsigned index = static_cast<unsigned>((s + points - 1) / 2);
          for (unsigned i = 0; i < m; ++i) {
            int64_t la = req.level_prior[rho][i];
            unsigned bit = gray_bit(index, m, i);
            if ((bit == 1 && la > 0) || (bit == 0 && la < 0)) pi += abs64(la);
          }
        }
        int64_t a = usat(parent.a + (pi << settings.apriori_scale), kMetricWidth);
        candidates.push_back({static_cast<int>(p), s, a, c, usat(c + a, kMetricWidth)});
      }
    }

    // selection
    std::stable_sort(candidates.begin(), candidates.end(),
                     [](const Candidate& x, const Candidate& y) { return x.key < y.key; });
    if (candidates.size() > static_cast<size_t>(tree.k)) candidates.resize(tree.k);

    // update
    std::vector<Survivor> next;
    for (const Candidate& candidate : candidates) {
      Survivor survivor = list[candidate.parent];
      survivor.a = candidate.a;
      survivor.c = candidate.c;
      survivor.symbol[rho] = static_cast<unsigned>((candidate.s + points - 1) / 2);
      int64_t s = candidate.s;
      for (unsigned j = 0; j < k; ++j) {
        int index = off_index(j, k);
        int64_t re = req.off_re[index], im = req.off_im[index];
        if (axis == 0) {
          survivor.b[2 * j] = sat(survivor.b[2 * j] - re * s, kResWidth);
          survivor.b[2 * j + 1] = sat(survivor.b[2 * j + 1] - im * s, kResWidth);
        } else {
          survivor.b[2 * j] = sat(survivor.b[2 * j] + im * s, kResWidth);
          survivor.b[2 * j + 1] = sat(survivor.b[2 * j + 1] - re * s, kResWidth);
        }
      }
      next.push_back(survivor);
    }
    list.swap(next);

    record_stage(record, list.size());
    for (size_t e = 0; e < list.size(); ++e) {
      record.symbol[e] = list[e].symbol[rho];
      record.parent[e] = static_cast<unsigned>(candidates[e].parent);
      record.a[e] = static_cast<unsigned>(list[e].a);
      record.c[e] = static_cast<unsigned>(list[e].c);
      record.valid[e] = true;
    }
    if (trace) trace->stage[stage - 1] = record;
  }

  LaneRsp rsp;
  rsp.meta = req.meta;
  if (req.meta.flags & (kFlagNotReady | kFlagIndexErr)) return rsp;

  // LLRs
  int64_t best = key_of(list[0]);
  for (unsigned k = 0; k < n; ++k) {
    if (req.zero_diag[k] || req.r_diag[k] == 0) continue;
    unsigned m = bits_per_axis(req.mods[k]);
    for (unsigned bit = 0; bit < 2 * m; ++bit) {
      int rho = static_cast<int>(2 * k + bit / m);
      unsigned label = bit % m;
      unsigned own = gray_bit(list[0].symbol[rho], m, label);
      int64_t mag = settings.clip;
      for (size_t e = 1; e < list.size(); ++e) {
        if (gray_bit(list[e].symbol[rho], m, label) != own) {
          mag = std::min<int64_t>((key_of(list[e]) - best) >> settings.llr_shift, 127);
          mag = std::max<int64_t>(mag, 1);
          break;
        }
      }
      int64_t llr = own ? -mag : mag;
      unsigned slot = kSlotsPerStream * req.perm[k] + bit;
      if (settings.extrinsic) llr = std::min<int64_t>(127, std::max<int64_t>(-127, llr - req.prior[slot]));
      if (slot < static_cast<unsigned>(kSlots)) rsp.llr[slot] = static_cast<int8_t>(llr);
    }
  }
  return rsp;
}

// packing

namespace {

void put_signed(Bits& bits, unsigned offset, unsigned width, int64_t value) {
  bits.set(offset, width, static_cast<uint64_t>(value));
}

Settings unpack_settings(const Bits& bits, unsigned offset) {
  Settings settings;
  settings.linf = bits.get(offset, 1);
  settings.extrinsic = bits.get(offset + 1, 1);
  settings.llr_shift = static_cast<unsigned>(bits.get(offset + 2, 4));
  settings.clip = static_cast<unsigned>(bits.get(offset + 6, 7));
  settings.apriori_scale = static_cast<unsigned>(bits.get(offset + 13, 3));
  return settings;
}

void pack_settings(Bits& bits, unsigned offset, const Settings& settings) {
  bits.set(offset, 1, settings.linf);
  bits.set(offset + 1, 1, settings.extrinsic);
  bits.set(offset + 2, 4, settings.llr_shift);
  bits.set(offset + 6, 7, settings.clip);
  bits.set(offset + 13, 3, settings.apriori_scale);
}

void unpack_llrs(const Bits& bits, unsigned offset, int8_t* llr) {
  for (int s = 0; s < kSlots; ++s)
    llr[s] = static_cast<int8_t>(bits.get_signed(offset + kLlrWidth * s, kLlrWidth));
}

void pack_llrs(Bits& bits, unsigned offset, const int8_t* llr) {
  for (int s = 0; s < kSlots; ++s) put_signed(bits, offset + kLlrWidth * s, kLlrWidth, llr[s]);
}

// complex entry, re in the low half
void unpack_cplx(const Bits& bits, unsigned offset, unsigned width, int& re, int& im) {
  re = static_cast<int>(bits.get_signed(offset, width));
  im = static_cast<int>(bits.get_signed(offset + width, width));
}

void pack_cplx(Bits& bits, unsigned offset, unsigned width, int re, int im) {
  put_signed(bits, offset, width, re);
  put_signed(bits, offset + width, width, im);
}

// Field offsets, lowest field first. Each follows from the one below, in the
// reverse order of the declarations in bb_pkg.

// bb_qr_req_t
constexpr unsigned kQrAddr = 0;
constexpr unsigned kQrBank = kQrAddr + kScWidth;
constexpr unsigned kQrGExp = kQrBank + 1;
constexpr unsigned kQrG = kQrGExp + kGExpWidth;
constexpr unsigned kQrMods = kQrG + kGWidth;
constexpr unsigned kQrStreams = kQrMods + kStreams * kModWidth;
constexpr unsigned kQrNrx = kQrStreams + kStreamsWidth;
constexpr unsigned kQrH = kQrNrx + kNrxWidth;
constexpr unsigned kQrMmse = kQrH + kStreams * kAntennas * kCplxWidth;
static_assert(kQrMmse + 1 == kQrReqBits, "bb_qr_req_t");

// bb_chan_row_t
constexpr unsigned kRowDiag = 0;
constexpr unsigned kRowOff = kRowDiag + kStreams * kRWidth;
constexpr unsigned kRowQh = kRowOff + kOffDiag * 2 * kRWidth;
constexpr unsigned kRowPerm = kRowQh + kStreams * kAntennas * 2 * kQhWidth;
constexpr unsigned kRowMods = kRowPerm + kStreams * kPermWidth;
constexpr unsigned kRowZero = kRowMods + kStreams * kModWidth;
static_assert(kRowZero + kStreams == kRowBits, "bb_chan_row_t");

// bb_vec_t
constexpr unsigned kVecLane = 0;
constexpr unsigned kVecReadEn = kVecLane + 1;
constexpr unsigned kVecBank = kVecReadEn + 1;
constexpr unsigned kVecGExp = kVecBank + 1;
constexpr unsigned kVecG = kVecGExp + kGExpWidth;
constexpr unsigned kVecStreams = kVecG + kGWidth;
constexpr unsigned kVecSettings = kVecStreams + kStreamsWidth;
constexpr unsigned kVecMeta = kVecSettings + kSettingsBits;
constexpr unsigned kVecPrior = kVecMeta + kMetaBits;
constexpr unsigned kVecY = kVecPrior + kLlrBits;
static_assert(kVecY + kAntennas * kCplxWidth == kVecBits, "bb_vec_t");

// bb_lane_req_t
constexpr unsigned kReqMeta = 0;
constexpr unsigned kReqSettings = kReqMeta + kMetaBits;
constexpr unsigned kReqPrior = kReqSettings + kSettingsBits;
constexpr unsigned kReqLevelPrior = kReqPrior + kLlrBits;
constexpr unsigned kReqStreams = kReqLevelPrior + kRows * kLevelPriorBits;
constexpr unsigned kReqPerm = kReqStreams + kStreamsWidth;
constexpr unsigned kReqZero = kReqPerm + kStreams * kPermWidth;
constexpr unsigned kReqMods = kReqZero + kStreams;
constexpr unsigned kReqOff = kReqMods + kStreams * kModWidth;
constexpr unsigned kReqDiag = kReqOff + kOffDiag * 2 * kRWidth;
constexpr unsigned kReqYtil = kReqDiag + kStreams * kRWidth;
static_assert(kReqYtil + kRows * kResWidth == kLaneReqBits, "bb_lane_req_t");

// bb_desc_t
constexpr unsigned kDescPkt = 0;
constexpr unsigned kDescNsc = kDescPkt + kPktWidth;
constexpr unsigned kDescNsym = kDescNsc + kNscWidth;
constexpr unsigned kDescStreams = kDescNsym + kNsymWidth;
constexpr unsigned kDescNrx = kDescStreams + kStreamsWidth;
constexpr unsigned kDescMods = kDescNrx + kNrxWidth;
constexpr unsigned kDescG = kDescMods + kStreams * kModWidth;
constexpr unsigned kDescGExp = kDescG + kGWidth;
constexpr unsigned kDescDeadline = kDescGExp + kGExpWidth;
constexpr unsigned kDescMmse = kDescDeadline + kTimeWidth;
static_assert(kDescMmse + 1 == kDescBits, "bb_desc_t");

}  // namespace

Meta unpack_meta(const Bits& bits, unsigned offset) {
  Meta meta;
  meta.subcarrier = static_cast<unsigned>(bits.get(offset, kScWidth));
  meta.symbol = static_cast<unsigned>(bits.get(offset + kScWidth, kSymWidth));
  meta.pkt_id = static_cast<unsigned>(bits.get(offset + kScWidth + kSymWidth, kPktWidth));
  meta.last = bits.get(offset + kScWidth + kSymWidth + kPktWidth, 1);
  meta.flags = static_cast<unsigned>(bits.get(offset + kScWidth + kSymWidth + kPktWidth + 1, kFlagsWidth));
  return meta;
}

void pack_meta(Bits& bits, unsigned offset, const Meta& meta) {
  bits.set(offset, kScWidth, meta.subcarrier);
  bits.set(offset + kScWidth, kSymWidth, meta.symbol);
  bits.set(offset + kScWidth + kSymWidth, kPktWidth, meta.pkt_id);
  bits.set(offset + kScWidth + kSymWidth + kPktWidth, 1, meta.last);
  bits.set(offset + kScWidth + kSymWidth + kPktWidth + 1, kFlagsWidth, meta.flags);
}

QrReq unpack_qr_req(const Bits& bits) {
  QrReq req;
  req.addr = static_cast<unsigned>(bits.get(kQrAddr, kScWidth));
  req.bank = static_cast<unsigned>(bits.get(kQrBank, 1));
  req.g_exp = static_cast<unsigned>(bits.get(kQrGExp, kGExpWidth));
  req.g = static_cast<unsigned>(bits.get(kQrG, kGWidth));
  for (int j = 0; j < kStreams; ++j)
    req.mods[j] = static_cast<unsigned>(bits.get(kQrMods + kModWidth * j, kModWidth));
  req.n_streams = static_cast<unsigned>(bits.get(kQrStreams, kStreamsWidth));
  req.n_rx = static_cast<unsigned>(bits.get(kQrNrx, kNrxWidth));
  for (int j = 0; j < kStreams; ++j)
    for (int i = 0; i < kAntennas; ++i)
      unpack_cplx(bits, kQrH + (kAntennas * j + i) * kCplxWidth, kSampleWidth, req.h_re[j][i], req.h_im[j][i]);
  req.qr_mmse = bits.get(kQrMmse, 1);
  return req;
}

Bits pack_qr_req(const QrReq& req) {
  Bits bits(kQrReqBits);
  bits.set(kQrAddr, kScWidth, req.addr);
  bits.set(kQrBank, 1, req.bank);
  bits.set(kQrGExp, kGExpWidth, req.g_exp);
  bits.set(kQrG, kGWidth, req.g);
  for (int j = 0; j < kStreams; ++j) bits.set(kQrMods + kModWidth * j, kModWidth, req.mods[j]);
  bits.set(kQrStreams, kStreamsWidth, req.n_streams);
  bits.set(kQrNrx, kNrxWidth, req.n_rx);
  for (int j = 0; j < kStreams; ++j)
    for (int i = 0; i < kAntennas; ++i)
      pack_cplx(bits, kQrH + (kAntennas * j + i) * kCplxWidth, kSampleWidth, req.h_re[j][i], req.h_im[j][i]);
  bits.set(kQrMmse, 1, req.qr_mmse);
  return bits;
}

ChanRow unpack_row(const Bits& bits) {
  ChanRow row;
  for (int k = 0; k < kStreams; ++k) {
    row.r_diag[k] = static_cast<int>(bits.get_signed(kRowDiag + kRWidth * k, kRWidth));
    row.perm[k] = static_cast<unsigned>(bits.get(kRowPerm + kPermWidth * k, kPermWidth));
    row.mods[k] = static_cast<unsigned>(bits.get(kRowMods + kModWidth * k, kModWidth));
    row.zero_diag[k] = bits.get(kRowZero + k, 1);
    for (int i = 0; i < kAntennas; ++i)
      unpack_cplx(bits, kRowQh + (kAntennas * k + i) * 2 * kQhWidth, kQhWidth, row.qh_re[k][i], row.qh_im[k][i]);
  }
  for (int n = 0; n < kOffDiag; ++n)
    unpack_cplx(bits, kRowOff + 2 * kRWidth * n, kRWidth, row.off_re[n], row.off_im[n]);
  return row;
}

Bits pack_row(const ChanRow& row) {
  Bits bits(kRowBits);
  for (int k = 0; k < kStreams; ++k) {
    put_signed(bits, kRowDiag + kRWidth * k, kRWidth, row.r_diag[k]);
    bits.set(kRowPerm + kPermWidth * k, kPermWidth, row.perm[k]);
    bits.set(kRowMods + kModWidth * k, kModWidth, row.mods[k]);
    bits.set(kRowZero + k, 1, row.zero_diag[k]);
    for (int i = 0; i < kAntennas; ++i)
      pack_cplx(bits, kRowQh + (kAntennas * k + i) * 2 * kQhWidth, kQhWidth, row.qh_re[k][i], row.qh_im[k][i]);
  }
  for (int n = 0; n < kOffDiag; ++n)
    pack_cplx(bits, kRowOff + 2 * kRWidth * n, kRWidth, row.off_re[n], row.off_im[n]);
  return bits;
}

Vec unpack_vec(const Bits& bits) {
  Vec vec;
  vec.lane = bits.get(kVecLane, 1);
  vec.read_en = bits.get(kVecReadEn, 1);
  vec.bank = static_cast<unsigned>(bits.get(kVecBank, 1));
  vec.g_exp = static_cast<unsigned>(bits.get(kVecGExp, kGExpWidth));
  vec.g = static_cast<unsigned>(bits.get(kVecG, kGWidth));
  vec.n_streams = static_cast<unsigned>(bits.get(kVecStreams, kStreamsWidth));
  vec.settings = unpack_settings(bits, kVecSettings);
  vec.meta = unpack_meta(bits, kVecMeta);
  unpack_llrs(bits, kVecPrior, vec.prior);
  for (int i = 0; i < kAntennas; ++i) unpack_cplx(bits, kVecY + kCplxWidth * i, kSampleWidth, vec.y_re[i], vec.y_im[i]);
  return vec;
}

Bits pack_vec(const Vec& vec) {
  Bits bits(kVecBits);
  bits.set(kVecLane, 1, vec.lane);
  bits.set(kVecReadEn, 1, vec.read_en);
  bits.set(kVecBank, 1, vec.bank);
  bits.set(kVecGExp, kGExpWidth, vec.g_exp);
  bits.set(kVecG, kGWidth, vec.g);
  bits.set(kVecStreams, kStreamsWidth, vec.n_streams);
  pack_settings(bits, kVecSettings, vec.settings);
  pack_meta(bits, kVecMeta, vec.meta);
  pack_llrs(bits, kVecPrior, vec.prior);
  for (int i = 0; i < kAntennas; ++i) pack_cplx(bits, kVecY + kCplxWidth * i, kSampleWidth, vec.y_re[i], vec.y_im[i]);
  return bits;
}

LaneReq unpack_lane_req(const Bits& bits) {
  LaneReq req;
  req.meta = unpack_meta(bits, kReqMeta);
  req.settings = unpack_settings(bits, kReqSettings);
  unpack_llrs(bits, kReqPrior, req.prior);
  for (int rho = 0; rho < kRows; ++rho) {
    for (unsigned i = 0; i < kBitsAxis; ++i)
      req.level_prior[rho][i] = static_cast<int8_t>(
          bits.get_signed(kReqLevelPrior + kLevelPriorBits * rho + kLlrWidth * i, kLlrWidth));
    req.ytil[rho] = static_cast<int>(bits.get_signed(kReqYtil + kResWidth * rho, kResWidth));
  }
  req.n_streams = static_cast<unsigned>(bits.get(kReqStreams, kStreamsWidth));
  for (int k = 0; k < kStreams; ++k) {
    req.perm[k] = static_cast<unsigned>(bits.get(kReqPerm + kPermWidth * k, kPermWidth));
    req.zero_diag[k] = bits.get(kReqZero + k, 1);
    req.mods[k] = static_cast<unsigned>(bits.get(kReqMods + kModWidth * k, kModWidth));
    req.r_diag[k] = static_cast<int>(bits.get_signed(kReqDiag + kRWidth * k, kRWidth));
  }
  for (int n = 0; n < kOffDiag; ++n)
    unpack_cplx(bits, kReqOff + 2 * kRWidth * n, kRWidth, req.off_re[n], req.off_im[n]);
  return req;
}

Bits pack_lane_req(const LaneReq& req) {
  Bits bits(kLaneReqBits);
  pack_meta(bits, kReqMeta, req.meta);
  pack_settings(bits, kReqSettings, req.settings);
  pack_llrs(bits, kReqPrior, req.prior);
  for (int rho = 0; rho < kRows; ++rho) {
    for (unsigned i = 0; i < kBitsAxis; ++i)
      put_signed(bits, kReqLevelPrior + kLevelPriorBits * rho + kLlrWidth * i, kLlrWidth, req.level_prior[rho][i]);
    put_signed(bits, kReqYtil + kResWidth * rho, kResWidth, req.ytil[rho]);
  }
  bits.set(kReqStreams, kStreamsWidth, req.n_streams);
  for (int k = 0; k < kStreams; ++k) {
    bits.set(kReqPerm + kPermWidth * k, kPermWidth, req.perm[k]);
    bits.set(kReqZero + k, 1, req.zero_diag[k]);
    bits.set(kReqMods + kModWidth * k, kModWidth, req.mods[k]);
    put_signed(bits, kReqDiag + kRWidth * k, kRWidth, req.r_diag[k]);
  }
  for (int n = 0; n < kOffDiag; ++n)
    pack_cplx(bits, kReqOff + 2 * kRWidth * n, kRWidth, req.off_re[n], req.off_im[n]);
  return bits;
}

LaneRsp unpack_lane_rsp(const Bits& bits) {
  LaneRsp rsp;
  rsp.meta = unpack_meta(bits, 0);
  unpack_llrs(bits, kMetaBits, rsp.llr);
  return rsp;
}

Bits pack_lane_rsp(const LaneRsp& rsp) {
  Bits bits(kLaneRspBits);
  pack_meta(bits, 0, rsp.meta);
  pack_llrs(bits, kMetaBits, rsp.llr);
  return bits;
}

Desc unpack_desc(const Bits& bits) {
  Desc desc;
  desc.pkt_id = static_cast<unsigned>(bits.get(kDescPkt, kPktWidth));
  desc.n_sc = static_cast<unsigned>(bits.get(kDescNsc, kNscWidth));
  desc.n_sym = static_cast<unsigned>(bits.get(kDescNsym, kNsymWidth));
  desc.n_streams = static_cast<unsigned>(bits.get(kDescStreams, kStreamsWidth));
  desc.n_rx = static_cast<unsigned>(bits.get(kDescNrx, kNrxWidth));
  for (int j = 0; j < kStreams; ++j)
    desc.mods[j] = static_cast<unsigned>(bits.get(kDescMods + kModWidth * j, kModWidth));
  desc.g = static_cast<unsigned>(bits.get(kDescG, kGWidth));
  desc.g_exp = static_cast<unsigned>(bits.get(kDescGExp, kGExpWidth));
  desc.deadline = bits.get(kDescDeadline, kTimeWidth);
  desc.qr_mmse = bits.get(kDescMmse, 1);
  return desc;
}

Bits pack_desc(const Desc& desc) {
  Bits bits(kDescBits);
  bits.set(kDescPkt, kPktWidth, desc.pkt_id);
  bits.set(kDescNsc, kNscWidth, desc.n_sc);
  bits.set(kDescNsym, kNsymWidth, desc.n_sym);
  bits.set(kDescStreams, kStreamsWidth, desc.n_streams);
  bits.set(kDescNrx, kNrxWidth, desc.n_rx);
  for (int j = 0; j < kStreams; ++j) bits.set(kDescMods + kModWidth * j, kModWidth, desc.mods[j]);
  bits.set(kDescG, kGWidth, desc.g);
  bits.set(kDescGExp, kGExpWidth, desc.g_exp);
  bits.set(kDescDeadline, kTimeWidth, desc.deadline);
  bits.set(kDescMmse, 1, desc.qr_mmse);
  return bits;
}

// transaction-level model of the block

int prior_order(unsigned beat_symbol, unsigned beat_sc, unsigned symbol, unsigned sc) {
  int diff = static_cast<int>((beat_symbol - symbol) & 0xFFFu);
  if (diff >= 2048) diff -= 4096;
  if (diff != 0) return diff < 0 ? -1 : 1;
  if (beat_sc != sc) return beat_sc < sc ? -1 : 1;
  return 0;
}

namespace {

constexpr uint64_t kQrSlack = 200;

unsigned user_subcarrier(uint64_t user) { return static_cast<unsigned>(user & 0xFFFu); }
unsigned user_symbol(uint64_t user) { return static_cast<unsigned>((user >> 12) & 0xFFFu); }
unsigned user_packet(uint64_t user) { return static_cast<unsigned>((user >> 24) & 0xFFu); }
bool user_flagged(uint64_t user) { return (user >> 32) & 1u; }

unsigned chan_subcarrier(unsigned user) { return user & 0xFFFu; }
unsigned chan_column(unsigned user) { return (user >> 12) & 3u; }
unsigned chan_packet(unsigned user) { return (user >> 14) & 0xFFu; }
unsigned chan_group(unsigned user) { return (user >> 22) & 1u; }

}  // namespace

namespace {

enum class Build { kProduct, kReduced, kOther };

Build build_of(const Config& config) {
  if (config.tree.k == 16 && config.tree.window == 16 && config.max_subcarriers == 4096 && config.queue_depth == 4)
    return Build::kProduct;
  if (config.tree.k == 2 && config.tree.window == 2 && config.max_subcarriers == 16 && config.queue_depth == 2)
    return Build::kReduced;
  return Build::kOther;
}

}  // namespace

int latency(const Config& config) {
  switch (build_of(config)) {
    case Build::kProduct: return 136;
    case Build::kReduced: return 104;
    default: return -1;
  }
}

// the timestamp is formed two cycles before the output
int timestamp_delay(const Config& config) {
  int cycles = latency(config);
  return cycles < 0 ? -1 : cycles - 2;
}

Top::Top(const Config& config) : config_(config) { reset(); }

void Top::configure(const Config& config) {
  config_ = config;
  reset();
  rows_queued_ = 0;
  rows_dropped_ = 0;
}

namespace {

// staging registers after reset: zero, but DESC_NRX 4
Desc staging_reset() {
  Desc desc;
  desc.n_sc = 0;
  desc.n_sym = 0;
  desc.n_streams = 0;
  desc.n_rx = kNrxReset;
  return desc;
}

}  // namespace

void Top::reset() {
  settings_ = Settings{};
  staged_ = staging_reset();
  queue_.clear();
  next_seq_ = 0;
  chan_pos_ = 0;
  chan_mode_ = ChanMode::kIdle;
  chan_packet_.reset();
  chan_count_ = 0;
  data_pos_ = 0;
  data_packet_.reset();
  data_tlasts_ = 0;
  outputs_.clear();
  pending_.clear();
  claims_.clear();
  rows_dropped_ += row_writes_.size();
  row_writes_.clear();
  for (long long& value : counts_) value = 0;
  for (long long& value : effective_) value = 0;
  for (long long& value : edge_base_) value = 0;
  skips_pending_ = 0;
  ready_unknown_ = 0;
  queue_at_edge_ = 0;
  departed_.clear();
  loads_.clear();
  edges_marked_ = false;
  releasing_.clear();
  now_ = 0;
  idle_runs_.clear();
  idle_end_ = 0;
  join_present_ = false;
  join_user_ = 0;
  chan_waiting_ = false;
  chan_user_ = 0;
}

// A packet whose channel was given up leaves at the later of its bank's
// release and its data's finish, so the release edge retires it too.
void Top::mark_edge(uint64_t cycle, bool data_held) {
  now_ = cycle;
  idle_mark(cycle, !data_held && !data_packet_);
  releasing_.erase(std::remove_if(releasing_.begin(), releasing_.end(),
                                  [cycle](const std::shared_ptr<Packet>& packet) {
                                    return packet->free_edge < cycle;
                                  }),
                   releasing_.end());
  mark_edge();
  retire();
}

void Top::join_head(bool present, uint64_t user) {
  join_present_ = present;
  join_user_ = present ? user : 0;
}

void Top::chan_head(bool waiting, unsigned user) {
  chan_waiting_ = waiting;
  chan_user_ = waiting ? user : 0;
}

void Top::mark_edge() {
  std::copy(effective_, effective_ + kEvents, edge_base_);
  queue_at_edge_ = queue_.size();
  departed_.clear();
  edges_marked_ = true;
  if (skips_pending_ > 0) {
    ++effective_[kEvPacketSkipped];
    --skips_pending_;
  }
}

void Top::write_settings(uint32_t value) { settings_ = settings_from_register(value); }

void Top::write_ctrl(uint32_t value) {
  if (value & 2u) {
    for (int code = 0; code < kEvents; ++code) {
      counts_[code] -= edge_base_[code];
      effective_[code] -= edge_base_[code];
      edge_base_[code] = 0;
    }
    ready_unknown_ = 0;
  }
}

void Top::count(int code, int amount) {
  counts_[code] += amount;
  if (code == kEvPacketSkipped) {
    skips_pending_ += amount;
  } else {
    effective_[code] += amount;
  }
}

int Top::events(int code) const {
  if (code < 0 || code >= kEvents) return -1;
  if (code == kEvDeadlineMiss || code == kEvOverrun) return -1;
  return static_cast<int>(std::min<long long>(counts_[code], 0x7FFFFFFF));
}

int Top::effective_events(int code) const {
  if (events(code) < 0) return -1;
  return static_cast<int>(std::min<long long>(effective_[code], 0x7FFFFFFF));
}

bool Top::desc_valid(const Desc& desc) const {
  if (desc.n_sc == 0 || desc.n_sc > config_.max_subcarriers || desc.n_sym == 0) return false;
  if (desc.n_streams == 0 || desc.n_streams > 4) return false;
  if (desc.n_rx != 4 && desc.n_rx != 8) return false;
  for (unsigned j = 0; j < desc.n_streams; ++j)
    if (desc.mods[j] > kModMax) return false;
  return true;
}

// A descriptor leaves once both sides are done with it. The model takes QR
// rows as written at the last channel beat, so a slot frees up to
// 2 N_sc + 200 cycles earlier than in the block.
void Top::retire() {
  for (auto it = queue_.begin(); it != queue_.end();) {
    const Packet& packet = **it;
    bool chan_done = packet.chan == ChanState::kSkipped || packet.chan == ChanState::kDropped ||
                     packet.chan == ChanState::kComplete;
    if (packet.given_up && now_ < packet.free_edge) chan_done = false;
    if (chan_done && packet.data_finished) {
      departed_.push_back(*it);
      it = queue_.erase(it);
    } else {
      ++it;
    }
  }
}

// A descriptor that can no longer be detected and holds no bank. The events
// of the current edge are already applied, a bank that returns to FREE at
// this edge included.
bool Top::stale(const Packet& packet) const {
  if (holds_bank(packet) || data_packet_.get() == &packet || join_match() == &packet) return false;
  return packet.data_finished || packet.chan == ChanState::kSkipped ||
         packet.chan == ChanState::kDropped || packet.missed;
}

bool Top::holds_bank(const Packet& packet) const {
  if (packet.given_up) return now_ < packet.free_edge;
  return packet.chan == ChanState::kOpen || packet.chan == ChanState::kComplete;
}

// READY in the cycle that the current edge ends
bool Top::ready_now(const Packet& packet) const {
  return packet.ready_cycle != kNever && now_ >= packet.ready_cycle;
}

// The edge ends the cycle now_, whose idle state is known but not counted,
// so the age runs over cycles ready_cycle to now_ - 1.
bool Top::overdue(const Packet& packet) const {
  if (!ready_now(packet) || reached(packet)) return false;
  uint64_t idle = idle_before(now_) - idle_before(packet.ready_cycle);
  return idle >= 2 * uint64_t{packet.desc.n_sc} + kDataLate;
}

// cycles up to and including cycle take the given state
void Top::idle_mark(uint64_t cycle, bool idle) {
  if (cycle < idle_end_) return;
  if (idle_runs_.empty() || idle_runs_.back().idle != idle) {
    IdleRun run;
    run.start = idle_end_;
    run.idle = idle;
    run.before = idle_before(idle_end_);
    idle_runs_.push_back(run);
  }
  idle_end_ = cycle + 1;

  // A packet counts from its first READY cycle, which is never before its claim.
  uint64_t keep = now_;
  for (const auto& packet : queue_) {
    if (packet->ready_cycle != kNever)
      keep = std::min(keep, packet->ready_cycle);
    else if (packet->chan == ChanState::kOpen || packet->chan == ChanState::kComplete)
      keep = std::min(keep, packet->claim_cycle);
  }
  while (idle_runs_.size() > 1 && idle_runs_[1].start <= keep) idle_runs_.pop_front();
}

// idle cycles before the given one, from the oldest run kept
uint64_t Top::idle_before(uint64_t cycle) const {
  if (idle_runs_.empty()) return 0;
  cycle = std::min(cycle, idle_end_);
  for (auto run = idle_runs_.rbegin(); run != idle_runs_.rend(); ++run)
    if (run->start <= cycle) return run->before + (run->idle ? cycle - run->start : 0);
  return idle_runs_.front().before;
}

// The data side has reached the descriptors it opened or skipped, and those
// up to the one that an opening vector at the join matches.
bool Top::reached(const Packet& packet) const {
  if (packet.seq < data_pos_) return true;
  const Packet* match = join_match();
  return match && packet.seq <= match->seq;
}

const Top::Packet* Top::join_match() const {
  if (!join_present_ || data_packet_) return nullptr;
  if (user_symbol(join_user_) != 0 || user_subcarrier(join_user_) != 0) return nullptr;
  for (const auto& packet : queue_)
    if (packet->seq >= data_pos_ && packet->desc.pkt_id == user_packet(join_user_)) return packet.get();
  return nullptr;
}

const Top::Packet* Top::chan_match() const {
  if (!chan_waiting_) return nullptr;
  for (const auto& packet : queue_)
    if (packet->seq >= chan_pos_ && packet->desc.pkt_id == chan_packet(chan_user_)) return packet.get();
  return nullptr;
}

// Both banks are READY when a bank is taken, so it returns to FREE at the
// given edge.
void Top::give_up(const std::shared_ptr<Packet>& packet, uint64_t free_edge) {
  if (packet->given_up) {
    packet->free_edge = std::max(packet->free_edge, free_edge);
  } else {
    packet->given_up = true;
    packet->free_edge = free_edge;
    releasing_.push_back(packet);
  }
  packet->chan = ChanState::kDropped;
  count(kEvPacketSkipped);
}

void Top::time_load(uint64_t cycle, uint64_t value) { loads_.emplace_back(cycle, value); }

uint64_t Top::time_of(uint64_t cycle) const {
  for (auto it = loads_.rbegin(); it != loads_.rend(); ++it)
    if (cycle >= it->first) return it->second + (cycle - it->first);
  return cycle;
}

// The miss itself is left to the tests, the model keeps only whether it
// came before the channel started. A start beat that waits at the channel
// input has started it.
void Top::deadline_edge(uint64_t cycle) {
  uint64_t now = time_of(cycle);
  const Packet* started = chan_match();
  for (const auto& packet : queue_) {
    if (packet->deadline_seen || now < packet->desc.deadline) continue;
    packet->deadline_seen = true;
    if (packet->chan == ChanState::kWaiting && packet.get() != started) packet->missed = true;
  }
}

// Fullness is taken before the cycle, so a descriptor that leaves at the
// push's own edge still fills its slot. At cycle level that is the queue as
// the edge began, ahead of this edge's joins and channel beats. A valid push
// into a full queue evicts the oldest stale descriptor instead. One that
// both sides are done with at this edge leaves anyway and is not evicted.
bool Top::push(const Desc& desc) {
  bool valid = desc_valid(desc);
  size_t before = edges_marked_ ? std::max(queue_at_edge_, queue_.size()) : queue_.size();
  bool full = before >= config_.queue_depth;
  if (valid && full) {
    std::shared_ptr<Packet> oldest;
    for (const auto& packet : queue_)
      if (stale(*packet) && (!oldest || packet->seq < oldest->seq)) oldest = packet;
    if (oldest) {
      queue_.erase(std::find(queue_.begin(), queue_.end(), oldest));
      departed_.push_back(oldest);
      count(kEvPacketSkipped);
      full = false;
    } else if (config_.queue_depth <= kBanks && queue_.size() == kBanks) {
      // A queue of two full of READY bank holders that the data side has
      // not reached, the earlier one overdue, evicts the overdue one. A
      // descriptor that leaves at this edge still fills its slot but was
      // reached, so nothing is evicted then.
      bool holders = overdue(*queue_.front());
      for (const auto& packet : queue_)
        if (!holds_bank(*packet) || !ready_now(*packet) || reached(*packet)) holders = false;
      if (holders) {
        std::shared_ptr<Packet> earlier = queue_.front();
        queue_.pop_front();
        departed_.push_back(earlier);
        give_up(earlier, now_ + 2);
        full = false;
      }
    }
  }
  if (!valid) count(kEvDescInvalid);
  if (full) count(kEvQueueOverflow);
  if (!valid || full) return false;
  auto packet = std::make_shared<Packet>();
  packet->seq = next_seq_++;
  packet->desc = desc;
  queue_.push_back(packet);
  return true;
}

int Top::desc_write(unsigned addr, uint32_t value) {
  switch (addr & ~3u) {
    case kRegDescId: staged_.pkt_id = value & 0xFFu; break;
    case kRegDescNsc: staged_.n_sc = value & 0x1FFFu; break;
    case kRegDescNsym: staged_.n_sym = value & 0xFFFFu; break;
    case kRegDescStreams:
      staged_.n_streams = value & 7u;
      for (int j = 0; j < kStreams; ++j) staged_.mods[j] = (value >> (4 * j + 4)) & 7u;
      break;
    case kRegDescG:
      staged_.g = value & 0xFFFFu;
      staged_.g_exp = (value >> 16) & 7u;
      break;
    case kRegDescDeadlineLo: staged_.deadline = (staged_.deadline & ~uint64_t{0xFFFFFFFFu}) | value; break;
    case kRegDescDeadlineHi: staged_.deadline = (staged_.deadline & 0xFFFFFFFFu) | (uint64_t{value} << 32); break;
    case kRegDescNrx:
      staged_.n_rx = value & 0xFu;
      staged_.qr_mmse = (value >> 8) & 1u;
      break;
    case kRegDescPush:
      if (value & 1u) return push(staged_) ? 1 : 0;
      break;
    default: break;
  }
  return -1;
}

bool Top::desc_read(unsigned addr, uint32_t& value) const {
  switch (addr & ~3u) {
    case kRegId: value = kIdValue; return true;
    case kRegDescId: value = staged_.pkt_id; return true;
    case kRegDescNsc: value = staged_.n_sc; return true;
    case kRegDescNsym: value = staged_.n_sym; return true;
    case kRegDescStreams:
      value = staged_.n_streams;
      for (int j = 0; j < kStreams; ++j) value |= staged_.mods[j] << (4 * j + 4);
      return true;
    case kRegDescG: value = staged_.g | (staged_.g_exp << 16); return true;
    case kRegDescDeadlineLo: value = static_cast<uint32_t>(staged_.deadline); return true;
    case kRegDescDeadlineHi: value = static_cast<uint32_t>(staged_.deadline >> 32); return true;
    case kRegDescNrx: value = staged_.n_rx | (staged_.qr_mmse ? 1u << 8 : 0u); return true;
    case kRegDescPush: value = 0; return true;
    default: return false;
  }
}

// Banks claimed by packets whose data is not finished. The block keeps a
// bank until its QR rows are written as well, so the model frees it no later.
// A bank taken from its packet counts up to its free edge, since the start
// beat claims it at the edge after.
int Top::banks_held() const {
  int held = 0;
  for (const auto& packet : queue_)
    if ((packet->chan == ChanState::kOpen || packet->chan == ChanState::kComplete) &&
        !packet->data_finished && !packet->given_up)
      ++held;
  for (const auto& packet : releasing_)
    if (now_ <= packet->free_edge) ++held;
  return held;
}

// A start beat waits for a descriptor ahead, for the enable, and for a FREE
// bank if it is going to claim one.
bool Top::chan_start_waits(unsigned user, bool enabled) const {
  unsigned pkt_id = chan_packet(user);
  if (chan_mode_ != ChanMode::kIdle || chan_subcarrier(user) != 0 || chan_column(user) != 0 ||
      chan_group(user) != 0)
    return false;
  if (!enabled) return true;
  bool any_ahead = false;
  for (const auto& packet : queue_) {
    if (packet->seq < chan_pos_) continue;
    any_ahead = true;
    if (packet->desc.pkt_id == pkt_id) return !packet->data_finished && banks_held() >= kBanks;
  }
  return !any_ahead;
}

bool Top::chan_start_hold(unsigned user, bool enabled) {
  if (!chan_start_waits(user, enabled)) return false;
  if (!enabled || banks_held() < kBanks) return true;
  for (const auto& packet : releasing_)
    if (now_ <= packet->free_edge) return true;

  const Packet* taken = nullptr;
  std::vector<std::shared_ptr<Packet>> holders;
  for (const auto& packet : queue_) {
    if (!taken && packet->seq >= chan_pos_ && packet->desc.pkt_id == chan_packet(user)) taken = packet.get();
    if ((packet->chan == ChanState::kOpen || packet->chan == ChanState::kComplete) &&
        !packet->data_finished && !packet->given_up)
      holders.push_back(packet);
  }
  if (!taken || taken->data_finished || holders.size() != kBanks) return true;
  for (const auto& holder : holders)
    if (!ready_now(*holder) || reached(*holder)) return true;
  if (!overdue(*holders.front())) return true;
  give_up(holders.front(), now_ + 2);
  return true;
}

void Top::chan_beat(const int re[kBeatEntries], const int im[kBeatEntries], unsigned user, bool last,
                    uint64_t cycle, int64_t taken) {
  unsigned subcarrier = chan_subcarrier(user);
  unsigned column = chan_column(user);
  unsigned pkt_id = chan_packet(user);
  unsigned group = chan_group(user);
  uint64_t taken_cycle = taken < 0 ? cycle + 1 : static_cast<uint64_t>(taken);
  // A beat held in the slice behind a start beat that waited for a bank
  // reaches the QR only when it leaves the slice, so the QR time counts from there.
  uint64_t placed_cycle = std::max<uint64_t>(cycle, taken_cycle - 1);

  switch (chan_mode_) {
    case ChanMode::kOpen:
      chan_place(re, im, group, last, placed_cycle);
      return;
    case ChanMode::kDropFraming:
      count(kEvFramingDrop);
      if (last) chan_mode_ = ChanMode::kIdle;
      return;
    case ChanMode::kDropChannel:
    case ChanMode::kDropLate:
      if (last) chan_mode_ = ChanMode::kIdle;
      return;
    case ChanMode::kIdle:
      break;
  }

  if (subcarrier != 0 || column != 0 || group != 0) {
    count(kEvFramingDrop);
    return;
  }

  std::shared_ptr<Packet> taken_packet;
  bool any_ahead = false;
  for (const auto& packet : queue_) {
    if (packet->seq < chan_pos_) continue;
    any_ahead = true;
    if (packet->desc.pkt_id == pkt_id) {
      taken_packet = packet;
      break;
    }
  }
  if (!any_ahead) {
    // the start beat should have waited for a descriptor
    ++anomalies_;
    count(kEvFramingDrop);
    if (!last) chan_mode_ = ChanMode::kDropFraming;
    return;
  }
  if (!taken_packet) {
    count(kEvFramingDrop);
    if (!last) chan_mode_ = ChanMode::kDropFraming;
    return;
  }

  for (const auto& packet : queue_) {
    if (packet->seq >= chan_pos_ && packet->seq < taken_packet->seq) {
      packet->chan = ChanState::kSkipped;
      count(kEvPacketSkipped);
      resolve_pending(packet);
    }
  }
  chan_pos_ = taken_packet->seq + 1;

  if (taken_packet->data_finished) {
    taken_packet->chan = ChanState::kDropped;
    count(kEvChannelDrop);
    chan_mode_ = last ? ChanMode::kIdle : ChanMode::kDropChannel;
    retire();
    return;
  }

  taken_packet->chan = ChanState::kOpen;
  taken_packet->settings = settings_;
  taken_packet->first_cycle = taken_cycle;
  taken_packet->claim_cycle = taken_cycle;
  claims_.push_back(taken_packet);
  taken_packet->rows.assign(taken_packet->desc.n_sc, ChanRow{});
  taken_packet->written.assign(taken_packet->desc.n_sc, false);
  chan_packet_ = taken_packet;
  chan_count_ = 0;
  chan_mode_ = ChanMode::kOpen;
  retire();
  chan_place(re, im, group, last, placed_cycle);
}

// Beats are placed by count: group, then column, then subcarrier.
void Top::chan_place(const int re[kBeatEntries], const int im[kBeatEntries], unsigned group, bool last,
                     uint64_t cycle) {
  Packet& packet = *chan_packet_;
  unsigned streams = packet.desc.n_streams;
  unsigned groups = packet.desc.n_rx / kBeatEntries;
  unsigned total = streams * packet.desc.n_sc * groups;
  unsigned column_count = chan_count_ / groups;
  unsigned expected_group = chan_count_ % groups;
  unsigned subcarrier = column_count / streams;
  unsigned column = column_count % streams;

  // A wrong group ends the packet there as an early TLAST would, and the
  // rest is dropped through TLAST without FRAMING_DROP.
  if (group != expected_group) {
    count(kEvChannelLength);
    chan_mode_ = last ? ChanMode::kIdle : ChanMode::kDropLate;
    chan_complete(cycle);
    return;
  }

  for (int i = 0; i < kBeatEntries; ++i) {
    column_re_[column][kBeatEntries * group + i] = re[i];
    column_im_[column][kBeatEntries * group + i] = im[i];
  }
  ++chan_count_;

  if (column == streams - 1 && expected_group == groups - 1) {
    QrReq req;
    for (unsigned j = 0; j < streams; ++j)
      for (unsigned i = 0; i < packet.desc.n_rx; ++i) {
        req.h_re[j][i] = column_re_[j][i];
        req.h_im[j][i] = column_im_[j][i];
      }
    req.n_streams = streams;
    req.n_rx = packet.desc.n_rx;
    for (int j = 0; j < kStreams; ++j) req.mods[j] = packet.desc.mods[j];
    req.g = packet.desc.g;
    req.g_exp = packet.desc.g_exp;
    req.qr_mmse = packet.desc.qr_mmse;
    req.addr = subcarrier;
    packet.rows[subcarrier] = qr(req);
    packet.written[subcarrier] = true;

    PendingRow write;
    write.packet = chan_packet_;
    write.subcarrier = subcarrier;
    write.row = packet.rows[subcarrier];
    write.due = cycle + 2 * uint64_t{packet.desc.n_sc} + kQrSlack;
    row_writes_.push_back(write);
    ++rows_queued_;
    ++packet.rows_pending;
  }

  if (last && chan_count_ < total) {
    count(kEvChannelLength);
    chan_mode_ = ChanMode::kIdle;
    chan_complete(cycle);
  } else if (chan_count_ == total) {
    if (!last) {
      count(kEvChannelLength);
      chan_mode_ = ChanMode::kDropLate;
    } else {
      chan_mode_ = ChanMode::kIdle;
    }
    chan_complete(cycle);
  }
}

void Top::chan_complete(uint64_t cycle) {
  std::shared_ptr<Packet> packet = chan_packet_;
  packet->chan = ChanState::kComplete;
  packet->last_cycle = cycle;
  chan_packet_.reset();
  // the bound on the last row counts from the packet's last beat
  for (PendingRow& pending : row_writes_)
    if (pending.packet == packet) pending.due = cycle + 2 * uint64_t{packet->desc.n_sc} + kQrSlack;
  if (packet->rows_pending == 0) {
    packet->rows_cycle = cycle;
    packet->ready_cycle = cycle + kReadyAfterRow;
    if (packet->bank < 0) settle_bank(*packet, cycle, -1);
  }
  resolve_pending(packet);
  retire();
}

// Vectors accepted while their channel was open learn at its end whether
// their row exists. A missing row makes them not ready in any timing.
void Top::resolve_pending(const std::shared_ptr<Packet>& packet) {
  for (auto it = pending_.begin(); it != pending_.end();) {
    Output& output = **it;
    if (output.packet != packet) {
      ++it;
      continue;
    }
    unsigned sc = output.meta.subcarrier;
    bool index_error = output.meta.flags & kFlagIndexErr;
    bool row = packet->chan == ChanState::kComplete &&
               (index_error || (sc < packet->written.size() && packet->written[sc]));
    if (row) {
      output.readiness = Readiness::kUnknown;
      ++ready_unknown_;
    } else {
      output.readiness = Readiness::kNotReady;
      count(kEvNotReady);
    }
    it = pending_.erase(it);
  }
}

void Top::prior_offer(const int8_t llr[kSlots], unsigned user) {
  PriorBeat beat;
  std::copy(llr, llr + kSlots, beat.llr);
  beat.user = user;
  priors_.push_back(beat);
}

// A beat of another packet is newer only when that packet's descriptor is
// still ahead of the data side. A finished or unknown packet's beat is older,
// and so is one of a descriptor that the opening vector skips.
int Top::prior_join_order(unsigned beat_user, uint64_t vector_user) const {
  unsigned beat_packet = user_packet(beat_user);
  unsigned vector_packet = data_packet_ ? data_packet_->desc.pkt_id : user_packet(vector_user);
  if (beat_packet == vector_packet)
    return prior_order(user_symbol(beat_user), user_subcarrier(beat_user), user_symbol(vector_user),
                       user_subcarrier(vector_user));
  uint64_t later = data_pos_;
  if (!data_packet_) {
    for (const auto& packet : queue_)
      if (packet->seq >= data_pos_ && packet->desc.pkt_id == vector_packet) {
        later = packet->seq + 1;
        break;
      }
  }
  for (const auto& packet : queue_)
    if (packet->seq >= later && packet->desc.pkt_id == beat_packet) return 1;
  return -1;
}

void Top::prior_flush() { priors_.clear(); }

Admit Top::data_admit(uint64_t user, bool enabled) const {
  if (data_packet_) return Admit::kTake;
  if (user_symbol(user) != 0 || user_subcarrier(user) != 0) return Admit::kDrop;
  if (!enabled) return Admit::kWait;
  bool any_ahead = false;
  for (const auto& packet : queue_) {
    if (packet->seq < data_pos_) continue;
    any_ahead = true;
    if (packet->desc.pkt_id == user_packet(user)) return Admit::kTake;
  }
  return any_ahead ? Admit::kDrop : Admit::kWait;
}

void Top::data_drop() { count(kEvFramingDrop); }

void Top::rx_beat(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
                  uint64_t cycle) {
  Admit admit = data_admit(user, true);
  if (admit != Admit::kTake) {
    // an opening vector with no descriptor ahead should have waited
    if (admit == Admit::kWait) ++anomalies_;
    data_drop();
    return;
  }

  PriorJoin prior = PriorJoin::kNone;
  int8_t llr[kSlots] = {};
  if (user_flagged(user)) {
    prior = PriorJoin::kError;
    bool joined = false;
    while (!priors_.empty()) {
      const PriorBeat& beat = priors_.front();
      int order = prior_join_order(beat.user, user);
      if (order < 0) {
        count(kEvAprioriError);
        priors_.pop_front();
        continue;
      }
      if (order == 0) {
        std::copy(beat.llr, beat.llr + kSlots, llr);
        prior = PriorJoin::kUsed;
        priors_.pop_front();
      }
      joined = true;
      break;
    }
    // a flagged vector should have waited for an a-priori beat
    if (!joined) ++anomalies_;
  }
  rx_join(re, im, user, last, cycle, prior, llr);
}

void Top::rx_join(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
                  uint64_t cycle, PriorJoin prior, const int8_t* llr) {
  unsigned subcarrier = user_subcarrier(user);

  // opening
  if (!data_packet_) {
    std::shared_ptr<Packet> taken;
    for (const auto& packet : queue_) {
      if (packet->seq >= data_pos_ && packet->desc.pkt_id == user_packet(user)) {
        taken = packet;
        break;
      }
    }
    if (!taken) {
      ++anomalies_;
      data_drop();
      return;
    }
    for (const auto& packet : queue_) {
      if (packet->seq >= data_pos_ && packet->seq < taken->seq) {
        finish_data(*packet, cycle + 1);
        count(kEvPacketSkipped);
      }
    }
    data_pos_ = taken->seq + 1;
    data_packet_ = taken;
    data_tlasts_ = 0;
    retire();
  }

  auto output = std::make_shared<Output>();
  output->packet = data_packet_;
  for (unsigned i = 0; i < std::min<unsigned>(data_packet_->desc.n_rx, kAntennas); ++i) {
    output->y_re[i] = re[i];
    output->y_im[i] = im[i];
  }
  output->meta.subcarrier = subcarrier;
  output->meta.symbol = user_symbol(user);
  output->meta.pkt_id = user_packet(user);
  output->meta.last = last;
  output->timestamp = cycle;

  // a-priori outcome
  if (prior == PriorJoin::kUsed) {
    std::copy(llr, llr + kSlots, output->prior);
    output->meta.flags |= kFlagAprioriUsed;
  } else if (prior == PriorJoin::kError) {
    output->meta.flags |= kFlagAprioriErr;
    count(kEvAprioriError);
  }

  // Checks; a channel start taken at edge e is seen by vectors joined after e.
  // The two checks are independent. An index error has no row, but only the
  // bank's state makes it not ready.
  const Packet& packet = *data_packet_;
  bool index_error = subcarrier >= packet.desc.n_sc;
  if (index_error) {
    output->meta.flags |= kFlagIndexErr;
    count(kEvIndexError);
  }
  if (packet.chan == ChanState::kOpen && packet.first_cycle <= cycle) {
    output->readiness = Readiness::kPending;
    pending_.push_back(output);
  } else if (packet.chan == ChanState::kComplete && packet.first_cycle <= cycle) {
    bool row = index_error || packet.written[subcarrier];
    if (!row) {
      output->readiness = Readiness::kNotReady;
      count(kEvNotReady);
    } else if (cycle >= packet.last_cycle + 2 * uint64_t{packet.desc.n_sc} + kQrSlack) {
      output->readiness = Readiness::kReady;
    } else {
      output->readiness = Readiness::kUnknown;
      ++ready_unknown_;
    }
  } else {
    output->readiness = Readiness::kNotReady;
    count(kEvNotReady);
  }
  outputs_.push_back(output);

  // symbol and packet end
  if (last && ++data_tlasts_ >= packet.desc.n_sym) {
    finish_data(*data_packet_, cycle + 1);
    data_packet_.reset();
    retire();
  }
}

bool Top::pop(OutBeat& beat) {
  if (outputs_.empty()) return false;
  std::shared_ptr<Output> output = outputs_.front();
  outputs_.pop_front();

  // a vector whose channel is still open when it leaves cannot have been ready
  if (output->readiness == Readiness::kPending) {
    for (auto it = pending_.begin(); it != pending_.end(); ++it)
      if (*it == output) {
        pending_.erase(it);
        break;
      }
    output->readiness = Readiness::kNotReady;
    count(kEvNotReady);
  }

  beat = OutBeat{};
  beat.subcarrier = output->meta.subcarrier;
  beat.symbol = output->meta.symbol;
  beat.pkt_id = output->meta.pkt_id;
  beat.timestamp = output->timestamp;
  beat.last = output->meta.last;
  beat.flags = output->meta.flags;
  beat.ready_known = output->readiness != Readiness::kUnknown;

  if (output->readiness == Readiness::kNotReady) beat.flags |= kFlagNotReady;
  if (output->readiness == Readiness::kNotReady || (beat.flags & kFlagIndexErr)) return true;

  const Packet& packet = *output->packet;
  Vec vec;
  std::copy(output->y_re, output->y_re + kAntennas, vec.y_re);
  std::copy(output->y_im, output->y_im + kAntennas, vec.y_im);
  std::copy(output->prior, output->prior + kSlots, vec.prior);
  vec.meta = output->meta;
  vec.settings = packet.settings;
  vec.n_streams = packet.desc.n_streams;
  vec.g = packet.desc.g;
  vec.g_exp = packet.desc.g_exp;
  vec.read_en = true;
  LaneRsp rsp = lane(rotate(vec, packet.rows[output->meta.subcarrier]), nullptr, config_.tree);
  std::copy(rsp.llr, rsp.llr + kSlots, beat.llr);
  return true;
}

void Top::finish_data(Packet& packet, uint64_t edge) {
  packet.data_finished = true;
  packet.data_cycle = edge;
}

// A start beat claims bank 0 when bank 0 is FREE, else bank 1. The block can
// take a start beat later than the model, which does not wait for the QR or
// for rows still being written, so the rule settles the bank only where the
// banks cannot have changed state between the model's claim and the first
// row write at cycle. Elsewhere the packet keeps the bank of its first write,
// provided no earlier packet with rows or data unfinished still held that
// bank when the block claimed it. observed_bank is -1 for a packet that
// writes no row, which the rule alone settles or no one does.
void Top::settle_bank(Packet& packet, uint64_t cycle, int observed_bank) {
  // Cycles from a release to a claim that sees it, and a time from a claim
  // to the packet's first row write that the QR always exceeds (it takes
  // the matrix at the claim or later and writes the row kQrLatency after).
  constexpr uint64_t kReleaseSlack = 8;
  constexpr uint64_t kClaimToRow = 100;
  static_assert(kClaimToRow < kQrLatency, "claim to first row");
  uint64_t latest_claim = cycle > kClaimToRow ? cycle - kClaimToRow : 0;

  bool free_before[kBanks] = {true, true};
  bool held_through[kBanks] = {false, false};
  bool unknown = false;
  for (const auto& other : claims_) {
    if (other.get() == &packet) break;
    uint64_t release = other->release_cycle();
    bool recent = release == kNever || release + kReleaseSlack > packet.claim_cycle;
    if (other->bank < 0) {
      unknown = unknown || recent;
      continue;
    }
    if (recent) free_before[other->bank] = false;
    if (release == kNever || release > latest_claim) held_through[other->bank] = true;
  }

  int bank = -1;
  bool exact = false;
  if (!unknown) {
    exact = true;
    if (free_before[0])
      bank = 0;
    else if (observed_bank >= 0 && held_through[0])
      bank = 1;
    else if (observed_bank >= 0 && held_through[1])
      bank = 0;
    else
      exact = false;
  }

  if (bank < 0) {
    if (observed_bank < 0) return;
    bank = observed_bank;
    for (const auto& other : claims_) {
      if (other.get() == &packet) break;
      uint64_t release = other->release_cycle();
      if (other->bank == bank && (release == kNever || release > latest_claim)) bank = 1 - observed_bank;
    }
  }
  packet.bank = bank;
  packet.bank_exact = exact;
}

bool Top::pop_row(uint64_t cycle, unsigned observed_bank, RowWrite& write) {
  if (row_writes_.empty()) return false;
  PendingRow pending = row_writes_.front();
  row_writes_.pop_front();
  Packet& packet = *pending.packet;
  if (packet.bank < 0) settle_bank(packet, cycle, static_cast<int>(observed_bank & 1u));

  write.bank = static_cast<unsigned>(packet.bank);
  write.bank_exact = packet.bank_exact;
  write.subcarrier = pending.subcarrier;
  write.pkt_id = packet.desc.pkt_id;
  write.row = pending.row;

  if (--packet.rows_pending == 0 && packet.chan == ChanState::kComplete) {
    packet.rows_cycle = cycle;
    packet.ready_cycle = cycle + kReadyAfterRow;
  }
  return true;
}

uint64_t Top::rows_deadline() const {
  uint64_t due = 0;
  for (const PendingRow& pending : row_writes_) due = std::max(due, pending.due);
  return due;
}

// input slices and join

void Front::reset() {
  chan_.clear();
  data_.clear();
  prior_.clear();
  enabled_ = true;
  prior_wait_ = kPriorWaitReset;
  waited_ = 0;
}

void Front::write_ctrl(uint32_t value) {
  enabled_ = value & 1u;
  top_.write_ctrl(value);
}

void Front::chan_accept(const int re[kBeatEntries], const int im[kBeatEntries], unsigned user, bool last,
                        uint64_t cycle) {
  Beat beat;
  std::copy(re, re + kBeatEntries, beat.re);
  std::copy(im, im + kBeatEntries, beat.im);
  beat.user = user;
  beat.last = last;
  beat.cycle = cycle;
  chan_.push_back(beat);
}

void Front::rx_accept(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
                      uint64_t cycle) {
  Beat beat;
  std::copy(re, re + kAntennas, beat.re);
  std::copy(im, im + kAntennas, beat.im);
  beat.user = user;
  beat.last = last;
  beat.cycle = cycle;
  data_.push_back(beat);
}

void Front::prior_accept(const int8_t llr[kSlots], unsigned user, uint64_t cycle) {
  Beat beat;
  std::copy(llr, llr + kSlots, beat.llr);
  beat.user = user;
  beat.cycle = cycle;
  prior_.push_back(beat);
}

int Front::held(int port) const {
  switch (port) {
    case 0: return static_cast<int>(chan_.size());
    case 1: return static_cast<int>(data_.size());
    default: return static_cast<int>(prior_.size());
  }
}

Joined Front::edge(uint64_t cycle) {
  top_.mark_edge(cycle, !data_.empty());
  top_.deadline_edge(cycle);
  bool at_join = !data_.empty() && data_.front().cycle < cycle;
  top_.join_head(at_join, at_join ? data_.front().user : 0);
  chan_edge(cycle);
  Joined joined = data_edge(cycle);
  bool stayed = at_join && joined.code == JoinCode::kNothing;
  top_.join_head(stayed, stayed ? data_.front().user : 0);
  return joined;
}

// The ingest takes at most one channel beat an edge, and a start beat waits
// while both banks are held. The block can take them later (QR rate, a bank
// whose rows are still being written), which changes no result of the model
// as long as SETTINGS is not written in between.
void Front::chan_edge(uint64_t cycle) {
  if (chan_.empty() || chan_.front().cycle >= cycle) {
    top_.chan_head(false, 0);
    return;
  }
  const Beat& beat = chan_.front();
  unsigned user = static_cast<unsigned>(beat.user);
  bool waits = top_.chan_start_hold(user, enabled_);
  top_.chan_head(waits, user);
  if (waits) return;
  top_.chan_beat(beat.re, beat.im, user, beat.last, beat.cycle, static_cast<int64_t>(cycle));
  chan_.pop_front();
}

Joined Front::data_edge(uint64_t cycle) {
  Joined joined;
  if (data_.empty() || data_.front().cycle >= cycle) return joined;
  const Beat& vector = data_.front();
  bool flagged = user_flagged(vector.user);
  bool beat_here = !prior_.empty() && prior_.front().cycle < cycle;

  // The a-priori wait also runs while an opening vector waits for its
  // descriptor or the enable. It stops at W, so a vector that has used up its
  // wait goes alone at the first edge at which it can open.
  Admit admit = top_.data_admit(vector.user, enabled_);
  if (admit == Admit::kWait) {
    if (flagged && !beat_here && waited_ < prior_wait_) ++waited_;
    return joined;
  }

  joined.user = vector.user;
  joined.last = vector.last;
  joined.accepted = vector.cycle;
  joined.input_cycle = cycle - 1;
  if (admit == Admit::kDrop) {
    top_.data_drop();
    joined.code = JoinCode::kDropped;
    data_.pop_front();
    waited_ = 0;
    return joined;
  }

  PriorJoin prior = PriorJoin::kNone;
  int8_t llr[kSlots] = {};
  if (flagged) {
    if (beat_here) {
      const Beat& beat = prior_.front();
      int order = top_.prior_join_order(static_cast<unsigned>(beat.user), vector.user);
      if (order < 0) {
        // older beat dropped alone, this edge is not counted
        top_.event(kEvAprioriError);
        prior_.pop_front();
        return Joined{};
      }
      if (order == 0) {
        std::copy(beat.llr, beat.llr + kSlots, llr);
        prior = PriorJoin::kUsed;
        prior_.pop_front();
      } else {
        prior = PriorJoin::kError;
      }
    } else {
      if (++waited_ <= prior_wait_) return Joined{};
      prior = PriorJoin::kError;
    }
  }

  top_.rx_join(vector.re, vector.im, vector.user, vector.last, cycle - 1, prior, llr);
  joined.code = JoinCode::kKept;
  data_.pop_front();
  waited_ = 0;
  return joined;
}

}  // namespace bb
