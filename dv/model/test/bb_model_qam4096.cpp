// 4096-QAM and the noise-scale exponent, checked against the interface rules written out here
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "../bb_model.h"

namespace {

int g_checks = 0;
int g_failures = 0;

void check(bool ok, const std::string& what) {
  ++g_checks;
  if (!ok) {
    ++g_failures;
    if (g_failures <= 40) std::printf("FAIL %s\n", what.c_str());
  }
}

void check_eq(long long got, long long want, const std::string& what) {
  ++g_checks;
  if (got != want) {
    ++g_failures;
    if (g_failures <= 40) std::printf("FAIL %s: got %lld, want %lld\n", what.c_str(), got, want);
  }
}

int64_t clamp(int64_t value, int64_t low, int64_t high) { return std::min(high, std::max(low, value)); }
int64_t sat(int64_t value, unsigned width) {
  return clamp(value, -(int64_t{1} << (width - 1)), (int64_t{1} << (width - 1)) - 1);
}
int64_t usat(int64_t value, unsigned width) { return clamp(value, 0, (int64_t{1} << width) - 1); }
int64_t round_shift(int64_t value, unsigned shift) { return (value + (int64_t{1} << (shift - 1))) >> shift; }

// Reflected Gray labels of one axis, built by reflection rather than from
// p ^ (p >> 1): the labels of m bits are those of m - 1 bits with a leading
// 0, then the same in reverse order with a leading 1.
std::vector<unsigned> reflected_labels(unsigned m) {
  std::vector<unsigned> labels = {0, 1};
  for (unsigned bits = 2; bits <= m; ++bits) {
    std::vector<unsigned> next = labels;
    for (auto it = labels.rbegin(); it != labels.rend(); ++it) next.push_back((1u << (bits - 1)) | *it);
    labels.swap(next);
  }
  return labels;
}

unsigned label_bit(unsigned m, unsigned index, unsigned bit) {
  static std::vector<unsigned> tables[bb::kBitsAxis + 1];
  if (tables[m].empty()) tables[m] = reflected_labels(m);
  return (tables[m][index] >> (m - 1 - bit)) & 1u;
}

// CORDIC vectoring of (x, y) as the QR section writes it, returning x
int64_t vector_x(int64_t x, int64_t y) {
  if (x < 0 && y >= 0) {
    int64_t t = x;
    x = y;
    y = -t;
  } else if (x < 0 && y < 0) {
    int64_t t = x;
    x = -y;
    y = t;
  }
  for (int i = 0; i < 16; ++i) {
    int64_t nx = y >= 0 ? x + (y >> i) : x - (y >> i);
    int64_t ny = y >= 0 ? y - (x >> i) : y + (x >> i);
    x = nx;
    y = ny;
  }
  return (x * 39797) >> 16;
}

// Gray labels, read back through the LLR signs. With y~ exactly on a point
// and a strong diagonal, entry 0 is that point, and each LLR sign gives a
// label bit (positive for 0). The I value sits in the first m slots of the
// stream, the Q value in the next m.
void gray_labels() {
  for (unsigned mod = 0; mod <= bb::kModMax; ++mod) {
    unsigned m = mod + 1;
    unsigned points = 1u << m;
    std::vector<unsigned> seen_i(points), seen_q(points);
    for (unsigned p = 0; p < points; ++p) {
      unsigned q = (p * 7 + 3) % points;
      bb::LaneReq req;
      req.n_streams = 2;
      req.mods[1] = mod;
      req.mods[0] = 0;
      req.perm[0] = 0;
      req.perm[1] = 1;
      req.r_diag[0] = 4096;
      req.r_diag[1] = 4096;
      req.ytil[2] = 4096 * (2 * static_cast<int>(p) - static_cast<int>(points) + 1);
      req.ytil[3] = 4096 * (2 * static_cast<int>(q) - static_cast<int>(points) + 1);
      req.ytil[0] = 4096;
      req.ytil[1] = -4096;
      bb::LaneRsp rsp = bb::lane(req);
      unsigned label_i = 0, label_q = 0;
      const int base = bb::kSlotsPerStream;
      for (unsigned b = 0; b < m; ++b) {
        label_i = (label_i << 1) | (rsp.llr[base + b] < 0 ? 1u : 0u);
        label_q = (label_q << 1) | (rsp.llr[base + m + b] < 0 ? 1u : 0u);
        check(rsp.llr[base + b] != 0 && rsp.llr[base + m + b] != 0, "gray LLR nonzero");
      }
      for (int b = 2 * m; b < bb::kSlotsPerStream; ++b) check_eq(rsp.llr[base + b], 0, "gray slot above 2m");
      for (int s = 2 * bb::kSlotsPerStream; s < bb::kSlots; ++s) check_eq(rsp.llr[s], 0, "gray absent stream");
      check(rsp.llr[0] < 0 && rsp.llr[1] > 0, "gray QPSK stream 0 at (+1, -1)");
      seen_i[p] = label_i;
      seen_q[q] = label_q;
    }

    std::vector<unsigned> want = reflected_labels(m);
    std::string name = "gray m = " + std::to_string(m);
    for (unsigned p = 0; p < points; ++p) {
      check_eq(seen_i[p], want[p], name + " I label of index " + std::to_string(p));
      check_eq(seen_q[p], want[p], name + " Q label of index " + std::to_string(p));
      if (p + 1 < points) check_eq(__builtin_popcount(seen_i[p] ^ seen_i[p + 1]), 1, name + " neighbours");
      check_eq(seen_i[p] ^ seen_i[points - 1 - p], 1u << (m - 1), name + " mirror differs in b0");
      check_eq(seen_i[p] >> (m - 1), p >= points / 2 ? 1 : 0, name + " b0 is the sign");
    }
    std::vector<unsigned> sorted = seen_i;
    std::sort(sorted.begin(), sorted.end());
    check(std::unique(sorted.begin(), sorted.end()) == sorted.end(), name + " labels distinct");
  }

  // the examples of the Output section
  const unsigned qam16[4] = {0, 1, 3, 2};
  for (unsigned p = 0; p < 4; ++p) check_eq(reflected_labels(2)[p], qam16[p], "gray 16-QAM example");
  check_eq(reflected_labels(6)[0], 0, "gray 4096-QAM s = -63");
  check_eq(reflected_labels(6)[1], 1, "gray 4096-QAM s = -61");
  check_eq(reflected_labels(6)[63], 32, "gray 4096-QAM s = +63");
}

// Scaling with the exponent. One real entry per column, so the QR reduces
// to three vectorings of a real value (phase, then the Givens steps (0,1)
// and (0,2)) and r_diag follows from a by vector_x.
int64_t r_of_single_entry(int64_t a) {
  int64_t x = vector_x(a * 16, 0);
  x = vector_x(x, 0);
  x = vector_x(x, 0);
  return sat(round_shift(x, 4), bb::kRWidth);
}

void scaling_exponent() {
  struct Case {
    int h;
    unsigned g, e, mod;
    int64_t a;  // by hand
  };
  // 4096-QAM keeps five more fraction bits in gc, so gc = (g * 1254 + 2^10) >> 11
  // and a = round(h * gc, 18 - e). With g = 0x1234, gc = 5844664 >> 11 = 2853:
  //   h = 20000, e = 0: 57060000 / 2^18 = 217.67 -> 218
  //   h = 20000, e = 5: 57060000 / 2^13 = 6965.33 -> 6965
  //   h = 20000, e = 7: 57060000 / 2^11 = 27861.33 -> 27861
  //   h = -20000, e = 7: -27861.33 -> floor(-27860.83) = -27861
  //   h = -20001, e = 7: -57062853 / 2^11 = -27862.72 -> floor(-27862.22) = -27863
  // With g = 0xFFFF, gc = 40127 still fits 16 bits, and h = 32767 gives
  // 1314841409 / 2^18 = 5015.7 -> 5016 at e = 0, 642012.4, saturating, at e = 7.
  // QPSK at full scale, g = 0xFFFF: gc = (65535 * 46341 + 2^15) >> 16 = 46340
  //   h = 32767, e = 7: 1518422780 >> 6 = 23725355, saturates at 2^19 - 1
  //   h = -32768, e = 7: -1518469120 >> 6, saturates at -2^19
  //   h = 32767, e = 0: (1518422780 + 2^12) >> 13 = 185354
  // 1024-QAM, g = 100, e = 3: gc = (251000 + 2^15) >> 16 = 4, h = 1001: (4004 + 2^9) >> 10 = 4
  const Case cases[] = {
      {20000, 0x1234, 0, 5, 218},        {20000, 0x1234, 5, 5, 6965},     {20000, 0x1234, 7, 5, 27861},
      {-20000, 0x1234, 7, 5, -27861},    {-20001, 0x1234, 7, 5, -27863},  {32767, 0xFFFF, 0, 5, 5016},
      {32767, 0xFFFF, 7, 5, 524287},     {32767, 0xFFFF, 7, 0, 524287},   {-32768, 0xFFFF, 7, 0, -524288},
      {32767, 0xFFFF, 0, 0, 185354},     {1001, 100, 3, 4, 4},
  };
  for (const Case& c : cases) {
    std::string name = "scaling h " + std::to_string(c.h) + " e " + std::to_string(c.e);
    bb::QrReq req;
    req.n_streams = 1;
    req.g = c.g;
    req.g_exp = c.e;
    req.mods[0] = c.mod;
    req.h_re[0][0] = c.h;
    bb::ChanRow row = bb::qr(req);
    check_eq(row.r_diag[0], r_of_single_entry(c.a), name);
    check_eq(row.mods[0], c.mod, name + " mods");

    // the same entry on another antenna and in the imaginary part
    req.h_re[0][0] = 0;
    req.h_im[0][2] = c.h;
    bb::ChanRow moved = bb::qr(req);
    check(std::abs(moved.r_diag[0] - row.r_diag[0]) <= 8, name + " on antenna 2, imaginary");
  }

  // Every exponent doubles a: with a = 3 at e = 0, a = 3 * 2^e exactly.
  // gc = 2510 * 256 / 65536 = 9.8 -> 10 at g = 1.0, h = 2458: 24580 / 8192 = 3.0005
  for (unsigned e = 0; e <= 7; ++e) {
    bb::QrReq req;
    req.n_streams = 1;
    req.g = 256;
    req.g_exp = e;
    req.mods[0] = 4;
    req.h_re[0][0] = 2458;
    check_eq(bb::qr(req).r_diag[0], r_of_single_entry(3 << e), "scaling doubles per exponent step");
  }
}

// y~ = sat22(round(t * g, 12 - e)), t = sat16(round(z, 15)), hand values
void rotation_exponent() {
  bb::ChanRow row;
  row.perm[0] = 0;
  row.mods[0] = 5;
  row.r_diag[0] = 1000;
  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 1;

  // qh = 1.0 on antenna 0: t = round(16384 y, 15) = y / 2 for even y
  row.qh_re[0][0] = 16384;
  vec.y_re[0] = 10000;  // t = 5000
  vec.y_im[0] = -10002; // t = -5001
  vec.g = 300;
  // t * g = 1500000 and -1500300, rounded at 12 - e for e = 0..7
  const int64_t want_re[8] = {366, 732, 1465, 2930, 5859, 11719, 23438, 46875};
  const int64_t want_im[8] = {-366, -733, -1465, -2930, -5861, -11721, -23442, -46884};
  for (unsigned e = 0; e <= 7; ++e) {
    vec.g_exp = e;
    bb::LaneReq req = bb::rotate(vec, row);
    check_eq(req.ytil[0], want_re[e], "rotation re, e = " + std::to_string(e));
    check_eq(req.ytil[1], want_im[e], "rotation im, e = " + std::to_string(e));
  }

  // saturation of t and of y~
  for (int i = 0; i < 4; ++i) {
    row.qh_re[0][i] = 32767;
    vec.y_re[i] = 32767;
    vec.y_im[i] = -32768;
  }
  vec.g = 256;
  vec.g_exp = 0;
  bb::LaneReq req = bb::rotate(vec, row);
  // t = (32767, -32768) after sat16; 32767 * 256 / 4096 = 2047.94 -> 2048, -32768 * 256 / 4096 = -2048
  check_eq(req.ytil[0], 2048, "rotation t saturates high");
  check_eq(req.ytil[1], -2048, "rotation t saturates low");
  vec.g = 0xFFFF;
  vec.g_exp = 7;
  req = bb::rotate(vec, row);
  check_eq(req.ytil[0], (int64_t{1} << 21) - 1, "rotation y~ saturates high");
  check_eq(req.ytil[1], -(int64_t{1} << 21), "rotation y~ saturates low");
}

// A-priori slots of a 4096-QAM stream reach its two rows: sorted stream 1 is
// user column 3, so its I bits come from slots 36..41 and its Q bits from 42..47.
void level_priors() {
  bb::ChanRow row;
  row.perm[0] = 2;
  row.perm[1] = 3;
  row.mods[0] = 1;
  row.mods[1] = 5;
  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 4;
  for (int s = 0; s < bb::kSlots; ++s) vec.prior[s] = static_cast<int8_t>(100 - s);
  bb::LaneReq req = bb::rotate(vec, row);
  for (int i = 0; i < 6; ++i) {
    check_eq(req.level_prior[2][i], 100 - (36 + i), "level prior 4096 I");
    check_eq(req.level_prior[3][i], 100 - (42 + i), "level prior 4096 Q");
  }
  // 16-QAM at user column 2: slots 24, 25 and 26, 27
  check_eq(req.level_prior[0][0], 100 - 24, "level prior 16-QAM I");
  check_eq(req.level_prior[0][1], 100 - 25, "level prior 16-QAM I second");
  check_eq(req.level_prior[1][0], 100 - 26, "level prior 16-QAM Q");
  for (int i = 2; i < 6; ++i) check_eq(req.level_prior[0][i], 0, "level prior 16-QAM above m");
  for (int s = 0; s < bb::kSlots; ++s) check_eq(req.prior[s], 100 - s, "level prior slots pass through");
}

// The CORDIC stays inside its words for any 20-bit column, full scale included.
void cordic_full_scale() {
  std::mt19937 rng(4096);
  bb::clear_cordic_overflows();
  for (int trial = 0; trial < 400; ++trial) {
    bb::QrReq req;
    req.n_streams = 4;
    req.g = 0xFFFF;
    req.g_exp = 7;
    for (int j = 0; j < 4; ++j) {
      req.mods[j] = rng() % (bb::kModMax + 1);
      for (int i = 0; i < 4; ++i) {
        bool full = trial < 200;
        req.h_re[j][i] = full ? ((rng() & 1) ? 32767 : -32768) : static_cast<int>(rng() % 65536) - 32768;
        req.h_im[j][i] = full ? ((rng() & 1) ? 32767 : -32768) : static_cast<int>(rng() % 65536) - 32768;
      }
    }
    bb::ChanRow row = bb::qr(req);
    for (int k = 0; k < 4; ++k) check(row.r_diag[k] >= 0, "full scale r_diag not negative");
  }
  check_eq(static_cast<long long>(bb::cordic_overflows()), 0, "full scale CORDIC words in range");
}

// Independent K-best from the Tree and LLRs sections, for stage-by-stage comparison

struct Path {
  int64_t b[bb::kRows] = {};
  int64_t c = 0, a = 0;
  unsigned index[bb::kRows] = {};
};

struct Entry {
  unsigned index, parent;
  int64_t c, a;
};

struct Search {
  std::vector<std::vector<Entry>> stages;
  std::vector<Path> final_list;
  int8_t llr[bb::kSlots] = {};
};

Search search(const bb::LaneReq& req, int k_best, int window) {
  Search out;
  int n = static_cast<int>(std::min<unsigned>(req.n_streams, bb::kStreams));
  std::vector<Path> list(1);
  for (int rho = 0; rho < bb::kRows; ++rho) list[0].b[rho] = req.ytil[rho];

  for (int rho = bb::kRows - 1; rho >= 0; --rho) {
    int k = rho / 2, axis = rho % 2;
    std::vector<Entry> stage;
    if (k >= n) {
      for (size_t e = 0; e < list.size(); ++e) stage.push_back({0, static_cast<unsigned>(e), list[e].c, list[e].a});
      out.stages.push_back(stage);
      continue;
    }
    int64_t r = req.r_diag[k];
    unsigned m = bb::bits_per_axis(req.mods[k]);
    int points = 1 << m;

    struct Candidate {
      unsigned parent, index;
      int64_t s, c, a, key;
    };
    std::vector<Candidate> candidates;
    for (size_t parent = 0; parent < list.size(); ++parent) {
      const Path& path = list[parent];
      std::vector<int> children;
      if (r == 0) {
        children.push_back(points / 2);  // s = +1
      } else {
        // pick the nearest remaining point, lower on a tie, one at a time
        std::vector<bool> taken(points, false);
        for (int rank = 0; rank < std::min(points, window); ++rank) {
          int best = -1;
          for (int p = 0; p < points; ++p) {
            if (taken[p]) continue;
            int64_t s = 2 * p - points + 1;
            int64_t d = std::llabs(path.b[rho] - r * s);
            int64_t best_d = best < 0 ? 0 : std::llabs(path.b[rho] - r * (2 * best - points + 1));
            if (best < 0 || d < best_d) best = p;
          }
          taken[best] = true;
          children.push_back(best);
        }
      }
      for (int p : children) {
        int64_t s = 2 * p - points + 1;
        int64_t e = path.b[rho] - r * s;
        int64_t q = std::min<int64_t>(std::llabs(e) >> 2, 65535);
        int64_t dc = (q * q) >> 12;
        int64_t c = req.settings.linf ? std::max(path.c, dc) : usat(path.c + dc, 20);
        int64_t pi = 0;
        if (r != 0)
          for (unsigned i = 0; i < m; ++i) {
            int64_t la = req.level_prior[rho][i];
            unsigned bit = label_bit(m, static_cast<unsigned>(p), i);
            if ((bit == 1 && la > 0) || (bit == 0 && la < 0)) pi += std::llabs(la);
          }
        int64_t a = usat(path.a + (pi << req.settings.apriori_scale), 20);
        candidates.push_back({static_cast<unsigned>(parent), static_cast<unsigned>(p), s, c, a, usat(c + a, 20)});
      }
    }

    // selection by insertion, keeping list order among equal keys
    std::vector<Candidate> kept;
    for (const Candidate& candidate : candidates) {
      auto at = std::upper_bound(kept.begin(), kept.end(), candidate,
                                 [](const Candidate& x, const Candidate& y) { return x.key < y.key; });
      kept.insert(at, candidate);
      if (static_cast<int>(kept.size()) > k_best) kept.pop_back();
    }

    std::vector<Path> next;
    for (const Candidate& candidate : kept) {
      Path path = list[candidate.parent];
      path.c = candidate.c;
      path.a = candidate.a;
      path.index[rho] = candidate.index;
      for (int j = 0; j < k; ++j) {
        static const int off[4][4] = {{-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};
        int64_t re = req.off_re[off[j][k]], im = req.off_im[off[j][k]];
        if (axis == 0) {
          path.b[2 * j] = sat(path.b[2 * j] - re * candidate.s, 22);
          path.b[2 * j + 1] = sat(path.b[2 * j + 1] - im * candidate.s, 22);
        } else {
          path.b[2 * j] = sat(path.b[2 * j] + im * candidate.s, 22);
          path.b[2 * j + 1] = sat(path.b[2 * j + 1] - re * candidate.s, 22);
        }
      }
      next.push_back(path);
      stage.push_back({candidate.index, candidate.parent, candidate.c, candidate.a});
    }
    list.swap(next);
    out.stages.push_back(stage);
  }
  out.final_list = list;

  if (req.meta.flags & (bb::kFlagNotReady | bb::kFlagIndexErr)) return out;
  auto key = [](const Path& path) { return usat(path.c + path.a, 20); };
  for (int k = 0; k < n; ++k) {
    if (req.zero_diag[k] || req.r_diag[k] == 0) continue;
    unsigned m = bb::bits_per_axis(req.mods[k]);
    for (unsigned bit = 0; bit < 2 * m; ++bit) {
      int rho = 2 * k + static_cast<int>(bit / m);
      unsigned own = label_bit(m, list[0].index[rho], bit % m);
      int64_t mag = req.settings.clip;
      for (size_t e = 1; e < list.size(); ++e)
        if (label_bit(m, list[e].index[rho], bit % m) != own) {
          mag = std::max<int64_t>(1, std::min<int64_t>((key(list[e]) - key(list[0])) >> req.settings.llr_shift, 127));
          break;
        }
      int64_t llr = own ? -mag : mag;
      int slot = 12 * static_cast<int>(req.perm[k]) + static_cast<int>(bit);
      if (req.settings.extrinsic) llr = clamp(llr - req.prior[slot], -127, 127);
      out.llr[slot] = static_cast<int8_t>(llr);
    }
  }
  return out;
}

int64_t spread(std::mt19937& rng, int bits) {
  int width = 1 + static_cast<int>(rng() % bits);
  int64_t magnitude = static_cast<int64_t>(rng() % (uint64_t{1} << width));
  return (rng() & 1) ? -magnitude : magnitude;
}

// A lane request as the rotation would give it: points of the sorted
// modulations through R, noise of about one unit, and a-priori LLRs in the
// user slots with their level copies.
bb::LaneReq random_request(std::mt19937& rng, int trial) {
  bb::LaneReq req;
  unsigned n = 1 + rng() % 4;
  req.n_streams = n;
  unsigned perm[4] = {0, 1, 2, 3};
  std::shuffle(perm, perm + n, rng);
  for (unsigned k = 0; k < 4; ++k) {
    req.perm[k] = perm[k];
    req.mods[k] = k < n ? ((rng() % 3) ? 5 : rng() % 5) : 0;
    if (k >= n) continue;
    bool zero = rng() % 12 == 0;
    req.r_diag[k] = zero ? 0 : 200 + static_cast<int>(rng() % (trial % 5 == 0 ? 500000 : 6000));
    req.zero_diag[k] = zero;
  }
  for (int o = 0; o < bb::kOffDiag; ++o) {
    req.off_re[o] = static_cast<int>(spread(rng, trial % 7 == 0 ? 19 : 13));
    req.off_im[o] = static_cast<int>(spread(rng, trial % 7 == 0 ? 19 : 13));
  }

  int64_t x[bb::kRows] = {};
  for (unsigned k = 0; k < n; ++k) {
    int points = 1 << bb::bits_per_axis(req.mods[k]);
    x[2 * k] = 2 * static_cast<int>(rng() % points) - points + 1;
    x[2 * k + 1] = 2 * static_cast<int>(rng() % points) - points + 1;
  }
  const int off[4][4] = {{-1, 0, 1, 2}, {-1, -1, 3, 4}, {-1, -1, -1, 5}, {-1, -1, -1, -1}};
  std::normal_distribution<double> noise(0.0, 1024.0 * (1 + trial % 3));
  for (unsigned j = 0; j < n; ++j) {
    int64_t re = req.r_diag[j] * x[2 * j], im = req.r_diag[j] * x[2 * j + 1];
    for (unsigned k = j + 1; k < n; ++k) {
      int64_t rr = req.off_re[off[j][k]], ri = req.off_im[off[j][k]];
      re += rr * x[2 * k] - ri * x[2 * k + 1];
      im += ri * x[2 * k] + rr * x[2 * k + 1];
    }
    req.ytil[2 * j] = static_cast<int>(sat(re + static_cast<int64_t>(noise(rng)), 22));
    req.ytil[2 * j + 1] = static_cast<int>(sat(im + static_cast<int64_t>(noise(rng)), 22));
  }
  if (trial % 11 == 0)
    for (int rho = 0; rho < bb::kRows; ++rho) req.ytil[rho] = static_cast<int>(spread(rng, 22));

  bool prior = trial % 2 == 1;
  for (int s = 0; s < bb::kSlots; ++s) req.prior[s] = prior ? static_cast<int8_t>(static_cast<int>(rng() % 255) - 127) : 0;
  for (unsigned k = 0; k < n; ++k) {
    unsigned m = bb::bits_per_axis(req.mods[k]);
    for (int axis = 0; axis < 2; ++axis)
      for (unsigned i = 0; i < m; ++i) req.level_prior[2 * k + axis][i] = req.prior[12 * perm[k] + axis * m + i];
  }

  req.settings.linf = rng() % 4 == 0;
  req.settings.extrinsic = rng() % 3 == 0;
  req.settings.llr_shift = rng() % 6;
  req.settings.clip = 1 + rng() % 127;
  req.settings.apriori_scale = rng() % 8;
  if (trial % 40 == 3) req.meta.flags = bb::kFlagIndexErr;
  return req;
}

void compare_search(const bb::LaneReq& req, const bb::Tree& tree, const std::string& name) {
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(req, &trace, tree);
  Search want = search(req, tree.k, tree.window);
  int n = static_cast<int>(req.n_streams);
  bool ok = true;
  for (int stage = 1; stage <= bb::kRows && ok; ++stage) {
    const bb::StageList& got = trace.stage[stage - 1];
    const std::vector<Entry>& list = want.stages[stage - 1];
    bool pass = (bb::kRows - stage) / 2 >= n;
    std::string where = name + " stage " + std::to_string(stage);
    if (got.count != static_cast<int>(list.size())) {
      check_eq(got.count, static_cast<long long>(list.size()), where + " count");
      ok = false;
      break;
    }
    for (size_t e = 0; e < list.size(); ++e) {
      bool same = got.parent[e] == list[e].parent && got.c[e] == list[e].c && got.a[e] == list[e].a &&
                  (pass || got.symbol[e] == list[e].index);
      if (!same) {
        check(false, where + " entry " + std::to_string(e));
        ok = false;
        break;
      }
    }
  }
  if (ok) check(true, name + " stages");
  for (int s = 0; s < bb::kSlots; ++s) check_eq(rsp.llr[s], want.llr[s], name + " LLR slot " + std::to_string(s));
}

void search_against_rules() {
  std::mt19937 rng(12);
  const bb::Tree trees[] = {{16, 16}, {2, 2}, {4, 8}, {16, 4}, {1, 1}, {8, 16}};
  int count = 0;
  for (int trial = 0; trial < 1500; ++trial) {
    bb::LaneReq req = random_request(rng, trial);
    const bb::Tree& tree = trees[trial % 6 == 5 ? 1 + trial % 5 : 0];
    compare_search(req, tree, "search trial " + std::to_string(trial) + " K " + std::to_string(tree.k));
    ++count;
  }
  check(count > 0, "search trials ran");
}

// With a-priori data a point outside a parent's W_se nearest is never
// expanded, even when its key would be smaller. One 4096-QAM stream,
// r = 1.0, b(I) = 16.0, La(b0) = -127 and La(b1) = +127 at a-priori scale 7
// (16256 per disagreeing bit). The 16 nearest I points are 1..31, labels
// 11xxxx, all against La(b1). The point 33 (label 101000) agrees with both
// and has dc = (17 * 256)^2 >> 12 = 4624, under every window key, but it
// is not considered. Entry 0 is I = 15 (tie with 17, lower first), Q = -1
// (b(Q) = 0, tie with +1), c = 16 + 16, a = 16256, and no entry has b1 = 0,
// so b1 gets -clip.
void apriori_window() {
  bb::LaneReq req;
  req.n_streams = 1;
  req.mods[0] = 5;
  req.r_diag[0] = 1024;
  req.ytil[0] = 16 * 1024;
  req.ytil[1] = 0;
  req.level_prior[0][0] = -127;
  req.level_prior[0][1] = 127;
  req.prior[0] = -127;
  req.prior[1] = 127;
  req.settings.apriori_scale = 7;
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(req, &trace);
  const bb::StageList& last = trace.stage[7];
  check_eq(last.count, 16, "a-priori window list length");
  check_eq(last.symbol[0], 39, "a-priori window entry 0 I = 15");
  check_eq(last.c[0], 32, "a-priori window entry 0 c");
  check_eq(last.a[0], 16256, "a-priori window entry 0 a");
  for (int e = 0; e < last.count; ++e)
    check(last.symbol[e] >= 32 && last.symbol[e] <= 47, "a-priori window keeps I in 1..31");
  check_eq(rsp.llr[1], -127, "a-priori window b1 without counter-hypothesis");
  check_eq(trace.stage[6].symbol[0], 31, "a-priori window Q = -1 first");
}

// top level: code 5 is taken, 6 and 7 refused, codes of absent streams ignored
void descriptor_codes() {
  bb::Top top;
  bb::Desc desc;
  desc.n_sc = 1;
  desc.n_streams = 4;
  for (int j = 0; j < 4; ++j) desc.mods[j] = 5;
  desc.pkt_id = 1;
  check(top.push(desc), "descriptor 4096-QAM on every stream");
  desc.mods[2] = 6;
  check(!top.push(desc), "descriptor code 6 refused");
  desc.mods[2] = 7;
  check(!top.push(desc), "descriptor code 7 refused");
  check_eq(top.events(bb::kEvDescInvalid), 2, "descriptor DESC_INVALID count");
  desc.n_streams = 2;
  desc.mods[3] = 7;
  check(top.push(desc), "descriptor code 7 beyond N_s ignored");
  desc.g_exp = 7;
  desc.mods[3] = 0;
  check(top.push(desc), "descriptor exponent 7");
  check_eq(top.events(bb::kEvQueueOverflow), 0, "descriptor no overflow");
}

// A 4096-QAM packet through the top level with an exponent matches the
// units, and stream u fills slots 12u to 12u + 11.
void top_level_exponent() {
  bb::Top top;
  bb::Desc desc;
  desc.pkt_id = 7;
  desc.n_sc = 1;
  desc.n_sym = 1;
  desc.n_streams = 4;
  desc.mods[0] = 5;
  desc.mods[1] = 3;
  desc.mods[2] = 5;
  desc.mods[3] = 0;
  desc.g = 35566;
  desc.g_exp = 3;
  check(top.push(desc), "top 4096 push");

  std::mt19937 rng(77);
  bb::QrReq req;
  req.n_streams = 4;
  req.g = desc.g;
  req.g_exp = desc.g_exp;
  for (int j = 0; j < 4; ++j) {
    req.mods[j] = desc.mods[j];
    int re[4], im[4];
    for (int i = 0; i < 4; ++i) {
      re[i] = static_cast<int>(rng() % 5000) - 2500;
      im[i] = static_cast<int>(rng() % 5000) - 2500;
      req.h_re[j][i] = re[i];
      req.h_im[j][i] = im[i];
    }
    top.chan_beat(re, im, static_cast<unsigned>(j) << 12 | (7u << 14), j == 3, 2 * j);
  }
  bb::Vec vec;
  for (int i = 0; i < 4; ++i) {
    vec.y_re[i] = static_cast<int>(rng() % 8000) - 4000;
    vec.y_im[i] = static_cast<int>(rng() % 8000) - 4000;
  }
  top.rx_beat(vec.y_re, vec.y_im, uint64_t{7} << 24, true, 1000);
  bb::OutBeat beat;
  check(top.pop(beat) && beat.flags == 0 && beat.ready_known, "top 4096 beat");

  vec.n_streams = 4;
  vec.g = desc.g;
  vec.g_exp = desc.g_exp;
  vec.read_en = true;
  bb::LaneRsp unit = bb::lane(bb::rotate(vec, bb::qr(req)));
  for (int s = 0; s < bb::kSlots; ++s) check_eq(beat.llr[s], unit.llr[s], "top 4096 agrees with the units");
  const unsigned bits[4] = {12, 8, 12, 2};
  for (int u = 0; u < 4; ++u)
    for (int b = 0; b < bb::kSlotsPerStream; ++b) {
      int llr = beat.llr[12 * u + b];
      if (b < static_cast<int>(bits[u]))
        check(llr != 0, "top 4096 used slot nonzero");
      else
        check_eq(llr, 0, "top 4096 unused slot");
    }

  // the exponent matters: the same packet at e = 0 differs
  vec.g_exp = 0;
  req.g_exp = 0;
  bb::LaneRsp other = bb::lane(bb::rotate(vec, bb::qr(req)));
  bool differs = false;
  for (int s = 0; s < bb::kSlots; ++s) differs |= other.llr[s] != unit.llr[s];
  check(differs, "top 4096 exponent changes the LLRs");
}

}  // namespace

int main() {
  gray_labels();
  scaling_exponent();
  rotation_exponent();
  level_priors();
  cordic_full_scale();
  apriori_window();
  search_against_rules();
  descriptor_codes();
  top_level_exponent();
  std::printf("qam4096: %d checks, %d failures\n", g_checks, g_failures);
  return g_failures == 0 && g_checks > 0 ? 0 : 1;
}
