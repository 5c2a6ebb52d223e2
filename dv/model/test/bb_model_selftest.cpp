// Hand-worked cases of the reference model, unit and top level
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <utility>
#include <vector>

#include "../bb_model.h"

namespace {

int g_checks = 0;
int g_failures = 0;

void check(bool ok, const char* what) {
  ++g_checks;
  if (!ok) {
    ++g_failures;
    std::printf("FAIL %s\n", what);
  }
}

void check_eq(long long got, long long want, const char* what) {
  ++g_checks;
  if (got != want) {
    ++g_failures;
    std::printf("FAIL %s: got %lld, want %lld\n", what, got, want);
  }
}

// The CORDIC vectoring of (x, 0), x > 0, written out from the algorithm
int64_t vector_real(int64_t x) {
  int64_t y = 0;
  for (int i = 0; i < 16; ++i) {
    int64_t nx = y >= 0 ? x + (y >> i) : x - (y >> i);
    int64_t ny = y >= 0 ? y - (x >> i) : y + (x >> i);
    x = nx;
    y = ny;
  }
  return (x * 39797) >> 16;
}

// One stream, QPSK, h00 = 0.5, g = 1.0.
// gc = (256 * 46341 + 2^15) >> 16 = 181, a00 = (16384 * 181 + 2^12) >> 13 = 362.
// With the four guard bits the column enters as 362 * 16 = 5792. It meets
// three vectorings of a real value (the phase, then the Givens steps (0,1)
// and (0,2)), which vector_real repeats, and r_diag is round(x, 4).
void qpsk_single_stream() {
  bb::QrReq req;
  req.n_streams = 1;
  req.g = 256;
  req.h_re[0][0] = 16384;
  bb::ChanRow row = bb::qr(req);
  int64_t x = vector_real(vector_real(vector_real(362 * 16)));
  check_eq(row.r_diag[0], (x + 8) >> 4, "qpsk r_diag[0]");
  check(std::abs(row.r_diag[0] - 362) <= 4, "qpsk r_diag[0] near 362");
  for (int k = 1; k < 4; ++k) check_eq(row.r_diag[k], 0, "qpsk r_diag unused");
  for (int k = 0; k < 4; ++k) check_eq(row.perm[k], k, "qpsk perm");
  check(!row.zero_diag[0], "qpsk zero_diag[0] clear");

  // Q^H row 0 must still have unit norm, 2^14 at 14 fraction bits
  double norm = 0;
  for (int i = 0; i < 4; ++i) norm += double(row.qh_re[0][i]) * row.qh_re[0][i] + double(row.qh_im[0][i]) * row.qh_im[0][i];
  check(std::fabs(std::sqrt(norm) / 16384.0 - 1.0) < 1e-3, "qpsk Q^H row norm");

  // rotation of y = (0.25, 0) with that row: about 0.25 * g, 256 at 10 fraction bits
  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 1;
  vec.g = 256;
  vec.y_re[0] = 8192;
  bb::LaneReq lane_req = bb::rotate(vec, row);
  check(std::abs(lane_req.ytil[0] - 256) <= 2, "qpsk ytil[0] near 256");
  check_eq(lane_req.ytil[2], 0, "qpsk ytil of absent stream");
}

// The CORDIC vectoring of (x, y), x > 0, and the rotation of (u, v) by its
// steps, written out from the algorithm
int64_t vector_pair(int64_t x, int64_t y, bool d[16] = nullptr) {
  for (int i = 0; i < 16; ++i) {
    if (d) d[i] = y >= 0;
    int64_t nx = y >= 0 ? x + (y >> i) : x - (y >> i);
    int64_t ny = y >= 0 ? y - (x >> i) : y + (x >> i);
    x = nx;
    y = ny;
  }
  return (x * 39797) >> 16;
}

void rotate_pair(int64_t& u, int64_t& v, const bool d[16]) {
  for (int i = 0; i < 16; ++i) {
    int64_t nu = d[i] ? u + (v >> i) : u - (v >> i);
    int64_t nv = d[i] ? v - (u >> i) : v + (u >> i);
    u = nu;
    v = nv;
  }
  u = (u * 39797) >> 16;
  v = (v * 39797) >> 16;
}

// The 4x1 case in MMSE mode has P = 5, the D row d = 11585 at row 4. Row 0
// meets its phase and the pairs (0,1) and (0,2) as above, row 4 its own
// phase, and the pair (0,4) at step 3 vectors the two. The rows 5 to 11 are
// absent, so (4,5), (4,6) and (0,8) leave them. R^H R = 362^2 + D2, and
// sqrt(131044 + 524289) = 809.53 at 10 fraction bits.
void mmse_single_stream() {
  bb::QrReq req;
  req.n_streams = 1;
  req.g = 256;
  req.h_re[0][0] = 16384;
  req.qr_mmse = true;
  bb::ChanRow row = bb::qr(req);
  int64_t x0 = vector_real(vector_real(vector_real(362 * 16)));
  int64_t x4 = vector_real(11585);
  int64_t r = vector_pair(x0, x4);
  check_eq(row.r_diag[0], (r + 8) >> 4, "mmse 4x1 r_diag[0]");
  check(std::fabs(row.r_diag[0] - std::sqrt(362.0 * 362 + 524289)) <= 2.0, "mmse 4x1 r_diag^2 = |a|^2 + d^2");
  check(!row.zero_diag[0], "mmse 4x1 zero_diag clear");

  // Q1^H row 0 is a^H / r, so only antenna 0 carries it. Each vectoring of a
  // real value adds a few LSB (5792 becomes 5801), so a and r are taken as
  // the array holds them, not as 362 and 809.53.
  check(std::fabs(row.qh_re[0][0] - 16384.0 * x0 / r) <= 2.0, "mmse 4x1 qh[0][0] = a / r");

  // The same entry bit for bit: W[0][4] = 2^20 turns with the phase of row
  // 0, then with the pairs (0,1), (0,2) and (0,4), whose second rows hold
  // zero there.
  int64_t u = int64_t{1} << 20, v = 0;
  bool d[16];
  int64_t x = vector_pair(362 * 16, 0, d);
  rotate_pair(u, v, d);
  for (int64_t second : {int64_t{0}, int64_t{0}, x4}) {
    x = vector_pair(x, second, d);
    int64_t below_re = 0, below_im = 0;
    rotate_pair(u, below_re, d);
    rotate_pair(v, below_im, d);
  }
  check_eq(row.qh_re[0][0], (u + 32) >> 6, "mmse 4x1 qh[0][0] exact");
  check_eq(row.qh_im[0][0], (v + 32) >> 6, "mmse 4x1 qh[0][0] imaginary exact");
  for (int i = 1; i < bb::kAntennas; ++i)
    check(std::abs(row.qh_re[0][i]) <= 2 && std::abs(row.qh_im[0][i]) <= 2, "mmse 4x1 qh[0][i] near zero");
  check(std::abs(row.qh_im[0][0]) <= 2, "mmse 4x1 qh[0][0] real");

  req.qr_mmse = false;
  check(std::abs(bb::qr(req).r_diag[0] - 362) <= 4, "zero-forcing 4x1 r_diag[0] near 362");
}

// A zero QPSK column has the key D2 = 524289 in MMSE mode and sorts above a
// weak 1024-QAM column (a = 4, key 16 + 1538), where zero-forcing sorts it
// first. Its r_diag is 0 by the zero-norm rule, and its LLRs are zero.
void mmse_zero_column() {
  bb::QrReq req;
  req.n_streams = 2;
  req.g = 256;
  req.mods[0] = 0;
  req.mods[1] = 4;
  // gc = (256 * 2510 + 2^15) >> 16 = 10, a = round(3000 * 10, 13) = 4
  req.h_re[1][0] = 3000;
  req.qr_mmse = true;
  bb::ChanRow row = bb::qr(req);
  check_eq(row.perm[0], 1, "mmse zero column perm[0]");
  check_eq(row.perm[1], 0, "mmse zero column perm[1]");
  check_eq(row.mods[1], 0, "mmse zero column sorted mods[1]");
  check_eq(row.r_diag[1], 0, "mmse zero column r_diag[1]");
  check(row.zero_diag[1], "mmse zero column zero_diag[1]");
  check(!row.zero_diag[0] && std::abs(row.r_diag[0] - std::sqrt(16.0 + 1538)) <= 2, "mmse weak column r_diag");

  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 2;
  vec.g = 256;
  vec.y_re[0] = 9000;
  vec.y_im[0] = -5000;
  bb::LaneRsp rsp = bb::lane(bb::rotate(vec, row));
  bool any = false;
  for (int b = 0; b < bb::kSlotsPerStream; ++b) {
    check_eq(rsp.llr[b], 0, "mmse zero column user 0 LLR");
    any |= rsp.llr[bb::kSlotsPerStream + b] != 0;
  }
  check(any, "mmse weak column detected");

  req.qr_mmse = false;
  row = bb::qr(req);
  check(row.perm[0] == 0 && row.r_diag[0] == 0 && row.zero_diag[0], "zero-forcing zero column first");
}

// A part of a scaled column, as Scaling gives it
int64_t scaled_part(int h, unsigned g, unsigned e, unsigned mod) {
  unsigned extra = bb::gc_extra(mod);
  int64_t gc = (int64_t{g} * bb::qam_norm(mod) + (1 << (15 - extra))) >> (16 - extra);
  unsigned shift = 13 + extra - e;
  return (h * gc + (int64_t{1} << (shift - 1))) >> shift;
}

// the channel part that scales to a
int part_for(int64_t a, unsigned g, unsigned e, unsigned mod) {
  for (int h = -32768; h < 32768; ++h)
    if (scaled_part(h, g, e, mod) == a) return h;
  check(false, "no channel part scales to the wanted value");
  return 0;
}

// QPSK and 16-QAM tie in MMSE mode when the 16-QAM norm is 524289 - 104855
// = 419434 above the QPSK norm. With g = 91 and e = 7, a QPSK part is h
// itself. The QPSK column is 1000 (norm 10^6), the 16-QAM column holds parts
// of 1191^2 + 30^2 + 7^2 + 2^2 = 1419434, one more with a part of 1, one
// less as 1191, 30, 6, 4. Swapping the user columns shows the tie rule.
void mmse_d2_tie() {
  const std::vector<int64_t> parts[3] = {{1191, 30, 7, 2}, {1191, 30, 7, 2, 1}, {1191, 30, 6, 4}};
  const int offset[3] = {0, 1, -1};
  for (int qpsk = 0; qpsk < 2; ++qpsk)
    for (int n = 0; n < 3; ++n) {
      int qam = 1 - qpsk;
      bb::QrReq req;
      req.n_streams = 2;
      req.g = 91;
      req.g_exp = 7;
      req.mods[qpsk] = 0;
      req.mods[qam] = 1;
      req.h_re[qpsk][0] = part_for(1000, 91, 7, 0);
      int64_t norm = 0;
      for (size_t p = 0; p < parts[n].size(); ++p) {
        int h = part_for(parts[n][p], 91, 7, 1);
        (p % 2 ? req.h_im : req.h_re)[qam][p / 2] = h;
        norm += scaled_part(h, 91, 7, 1) * scaled_part(h, 91, 7, 1);
      }
      check_eq(norm - 1000000, 419434 + offset[n], "tie norms as planned");

      // tie: lower user column first; otherwise the smaller key
      req.qr_mmse = true;
      unsigned want = offset[n] == 0 ? 0u : (offset[n] > 0 ? static_cast<unsigned>(qpsk) : static_cast<unsigned>(qam));
      bb::ChanRow row = bb::qr(req);
      check_eq(row.perm[0], want, "mmse D2 tie order");
      check_eq(row.mods[0], req.mods[want], "mmse D2 tie sorted mods");
      req.qr_mmse = false;
      check_eq(bb::qr(req).perm[0], qpsk, "zero-forcing order by norm alone");
    }
}

// Absent antennas: exactly zero Q^H and no effect of their channel entries,
// in both modes, at N_rx = 4 and 8 and every N_s.
void presence() {
  unsigned seed = 11;
  auto next = [&seed]() {
    seed = seed * 1103515245u + 12345u;
    return static_cast<int>((seed >> 8) % 40001) - 20000;
  };
  for (unsigned n_rx : {4u, 8u})
    for (bool mmse : {false, true})
      for (unsigned n = 1; n <= 4; ++n)
        for (int trial = 0; trial < 8; ++trial) {
          bb::QrReq req;
          req.n_streams = n;
          req.n_rx = n_rx;
          req.qr_mmse = mmse;
          req.g = 1200 + 300 * trial;
          for (unsigned j = 0; j < 4; ++j) {
            req.mods[j] = (j + trial) % 6;
            for (int i = 0; i < bb::kAntennas; ++i) {
              req.h_re[j][i] = next();
              req.h_im[j][i] = next();
            }
          }
          bb::QrReq quiet = req;
          for (unsigned j = 0; j < 4; ++j)
            for (int i = 0; i < bb::kAntennas; ++i)
              if (j >= n || i >= static_cast<int>(n_rx)) quiet.h_re[j][i] = quiet.h_im[j][i] = 0;
          bb::ChanRow row = bb::qr(req);
          bb::Bits got = bb::pack_row(row), want = bb::pack_row(bb::qr(quiet));
          bool same = true;
          for (unsigned b = 0; b < bb::kRowBits; b += 32)
            same = same && got.get(b, 32) == want.get(b, 32);
          check(same, "presence: entries of absent antennas and columns change nothing");
          bool antenna_used[bb::kAntennas] = {};
          for (unsigned k = 0; k < n; ++k)
            for (int i = 0; i < bb::kAntennas; ++i) {
              bool zero = row.qh_re[k][i] == 0 && row.qh_im[k][i] == 0;
              if (i >= static_cast<int>(n_rx)) check(zero, "presence: Q^H of an absent antenna is zero");
              antenna_used[i] = antenna_used[i] || !zero;
            }
          if (n == 4)
            for (unsigned i = 0; i < n_rx; ++i) check(antenna_used[i], "presence: every antenna reaches Q^H");
        }
}

// Scaling with saturation, and the column order with a norm tie.
void scaling_and_order() {
  bb::QrReq req;
  req.n_streams = 3;
  req.g = 0xFFFF;
  req.mods[0] = 0;
  req.mods[1] = 1;
  req.mods[2] = 1;
  // gc0 = (65535 * 46341 + 2^15) >> 16 = 46340, a = round(32767 * 46340, 13) = 185354
  req.h_re[0][0] = 32767;
  // gc1 = (65535 * 20724 + 2^15) >> 16 = 20724, a = round(-100 * 20724, 13) = floor(-252.48) = -253
  req.h_re[1][0] = -100;
  // column 2 has the same norm as column 1 (one part of 253)
  req.h_im[2][3] = 100;
  bb::ChanRow row = bb::qr(req);
  // ascending norm, lower column first on the tie
  check_eq(row.perm[0], 1, "order perm[0]");
  check_eq(row.perm[1], 2, "order perm[1]");
  check_eq(row.perm[2], 0, "order perm[2]");
  check_eq(row.perm[3], 3, "order perm[3]");
  check_eq(row.mods[2], 0, "order sorted mods[2]");
  check_eq(row.mods[0], 1, "order sorted mods[0]");
  check_eq(row.mods[3], 0, "order mods above N_s");
}

// A zero column is sorted first and detected last with one child.
void zero_column() {
  bb::QrReq req;
  req.n_streams = 2;
  req.g = 2048;
  req.mods[0] = 1;
  req.mods[1] = 1;
  req.h_re[0][0] = 3000;
  req.h_im[0][1] = -2000;
  req.h_re[0][2] = 1000;
  bb::ChanRow row = bb::qr(req);
  check_eq(row.perm[0], 1, "zero column perm[0]");
  check_eq(row.perm[1], 0, "zero column perm[1]");
  check_eq(row.r_diag[0], 0, "zero column r_diag[0]");
  check(row.zero_diag[0], "zero column zero_diag[0]");
  check(row.r_diag[1] > 0, "zero column r_diag[1] positive");
  for (int k = 0; k < 2; ++k) {
    double norm = 0;
    for (int i = 0; i < 4; ++i) norm += double(row.qh_re[k][i]) * row.qh_re[k][i] + double(row.qh_im[k][i]) * row.qh_im[k][i];
    check(std::fabs(std::sqrt(norm) / 16384.0 - 1.0) < 2e-3, "zero column Q^H unitary");
  }

  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 2;
  vec.g = 2048;
  vec.y_re[0] = 1200;
  vec.y_im[1] = -800;
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(bb::rotate(vec, row), &trace);
  for (int b = 0; b < bb::kSlotsPerStream; ++b)
    check_eq(rsp.llr[bb::kSlotsPerStream + b], 0, "zero column user stream 1 LLR");
  bool any = false;
  for (int b = 0; b < 4; ++b) any |= rsp.llr[b] != 0;
  check(any, "zero column user stream 0 detected");
  // stages 7 and 8 (rows 1 and 0) keep the parents with the one child +1 (index 2)
  check_eq(trace.stage[6].count, 16, "zero column stage 7 count");
  for (int n = 0; n < trace.stage[7].count; ++n) {
    check_eq(trace.stage[7].symbol[n], 2, "zero column child +1");
    check_eq(trace.stage[7].parent[n], n, "zero column parent kept");
  }
  check_eq(trace.stage[0].parent[0], 0, "pass-through stage parent");
  check_eq(trace.stage[0].count, 1, "pass-through stage count");
}

// 16-QAM, one stream, r = 1.0, b = 2.0 on both axes (1024 and 2048 at 10
// fraction bits, so q = 256 for e = 1.0 and dc = 16): the points +1 and +3
// tie and +1 comes first. Stage 7 (Q row) lists +1 +3 -1 -3 with dc 16 16
// 144 400. In l2 stage 8 starts 32 32 32 32 160 160 160 ... and in
// l-infinity 16 16 16 16 144 144 144 ... For b0 the first entry with I of -1
// or -3 is entry 4, so mag = 128 >> 2 = 32. For b1 entry 1 (I = +3) ties
// with entry 0, so mag = max(0, 1) = 1. Entry 0 is +1 +1, labels 11 11.
void tie_16qam(bool linf) {
  bb::LaneReq req;
  req.n_streams = 1;
  req.mods[0] = 1;
  req.r_diag[0] = 1024;
  req.ytil[0] = 2048;
  req.ytil[1] = 2048;
  req.settings.linf = linf;
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(req, &trace);
  const char* name = linf ? "tie l-inf" : "tie l2";
  const unsigned stage7[4] = {2, 3, 1, 0};
  const unsigned c7[4] = {16, 16, 144, 400};
  check_eq(trace.stage[6].count, 4, name);
  for (int n = 0; n < 4; ++n) {
    check_eq(trace.stage[6].symbol[n], stage7[n], name);
    check_eq(trace.stage[6].c[n], c7[n], name);
  }
  check_eq(trace.stage[7].count, 16, name);
  check_eq(trace.stage[7].c[0], linf ? 16 : 32, name);
  check_eq(trace.stage[7].c[4], linf ? 144 : 160, name);
  const int want[4] = {-32, -1, -32, -1};
  for (int b = 0; b < 4; ++b) check_eq(rsp.llr[b], want[b], name);
  for (int b = 4; b < bb::kSlots; ++b) check_eq(rsp.llr[b], 0, name);
}

// The same tree with K = 2 and a window of 2. Stage 7 keeps +1 and +3 at
// dc 16, and stage 8 gives each of them +1 and +3 at key 32, so the list is
// the first parent's two children: I = +1 and +3 with Q = +1. Only b1 has a
// counter-hypothesis (mag 0, so 1); the other bits take the clip.
void tie_reduced() {
  bb::LaneReq req;
  req.n_streams = 1;
  req.mods[0] = 1;
  req.r_diag[0] = 1024;
  req.ytil[0] = 2048;
  req.ytil[1] = 2048;
  bb::Tree tree;
  tree.k = 2;
  tree.window = 2;
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(req, &trace, tree);
  check_eq(trace.stage[6].count, 2, "reduced stage 7 count");
  check_eq(trace.stage[6].symbol[0], 2, "reduced stage 7 first");
  check_eq(trace.stage[6].symbol[1], 3, "reduced stage 7 second");
  check_eq(trace.stage[7].count, 2, "reduced stage 8 count");
  check_eq(trace.stage[7].parent[1], 0, "reduced stage 8 parent");
  check_eq(trace.stage[7].c[1], 32, "reduced stage 8 metric");
  const int want[4] = {-127, -1, -127, -127};
  for (int b = 0; b < 4; ++b) check_eq(rsp.llr[b], want[b], "reduced LLR");

  // one survivor, or one child each: no counter-hypothesis anywhere
  tree.k = 1;
  tree.window = 16;
  rsp = bb::lane(req, nullptr, tree);
  for (int b = 0; b < 4; ++b) check_eq(rsp.llr[b] == -127 || rsp.llr[b] == 127, 1, "K = 1 clips");
  tree.k = 16;
  tree.window = 1;
  rsp = bb::lane(req, &trace, tree);
  check_eq(trace.stage[7].count, 1, "window 1 keeps one path");
  for (int b = 0; b < 4; ++b) check_eq(rsp.llr[b], -127, "window 1 clips");
}

// 1024-QAM, one stream, r = 1.0, La(b0) = +127 against the points s > 0,
// so those cost a = 127 << 2 = 508.
void contrary_1024(bool extrinsic) {
  const char* name = extrinsic ? "contrary 1024 extrinsic" : "contrary 1024";

  // b(I) = 2.0: I children 1 3 -1 5 -3 ..., keys 524 524 144 652 400 ...
  // Entry 0 is I = -1, Q = +1 at 144. The first entry with b0 = 1 is
  // I = +1, Q = +1 at 524 (after 208 208 400 400 400 464 464), so
  // mag = 380 >> 2 = 95 for bit 0 of I = -1 (label 01000).
  bb::LaneReq req;
  req.n_streams = 1;
  req.mods[0] = 4;
  req.r_diag[0] = 1024;
  req.ytil[0] = 2048;
  req.ytil[1] = 1024;
  req.level_prior[0][0] = 127;
  req.prior[0] = 127;
  req.settings.extrinsic = extrinsic;
  bb::LaneTrace trace;
  bb::LaneRsp rsp = bb::lane(req, &trace);
  check_eq(rsp.llr[0], extrinsic ? 95 - 127 : 95, name);
  check_eq(trace.stage[7].a[0], 0, name);
  check_eq(trace.stage[7].c[0], 144, name);
  check_eq(trace.stage[7].symbol[0], 15, name);

  // b(I) = 31.0: the window of 16 children (31 down to 1) holds no point
  // with b0 = 0, so bit 0 takes the clip magnitude.
  req.ytil[0] = 31 * 1024;
  req.settings.clip = 50;
  rsp = bb::lane(req, &trace);
  check_eq(rsp.llr[0], extrinsic ? -127 : -50, name);
  check_eq(trace.stage[7].a[0], 508, name);
  check_eq(trace.stage[7].symbol[0], 31, name);
}

// rotation arithmetic and the a-priori levels
void rotation() {
  bb::ChanRow row;
  row.qh_re[0][0] = 16384;
  row.qh_im[0][1] = -16384;
  row.perm[0] = 2;
  row.mods[0] = 2;
  row.r_diag[0] = 700;
  bb::Vec vec;
  vec.read_en = true;
  vec.n_streams = 1;
  vec.g = 512;
  vec.y_re[0] = 8192;
  vec.y_im[0] = -4096;
  vec.y_re[1] = 3;
  for (int s = 0; s < bb::kSlots; ++s) vec.prior[s] = static_cast<int8_t>(s + 1);
  vec.meta.subcarrier = 77;
  bb::LaneReq req = bb::rotate(vec, row);
  // z = 16384 * 8192 + (-16384j)(3) -> re 2^27, im -2^26 - 49152
  // t = round(z, 15) = (4096, floor(-2049.5 + 0.5)) = (4096, -2049)
  // yt = round(t * 512, 12) = (512, floor(-256.125 + 0.5)) = (512, -256)
  check_eq(req.ytil[0], 512, "rotate ytil re");
  check_eq(req.ytil[1], -256, "rotate ytil im");
  // with e = 3, yt = round(t * 512, 9) = (4096, -2049)
  vec.g_exp = 3;
  check_eq(bb::rotate(vec, row).ytil[0], 4096, "rotate ytil re, e = 3");
  check_eq(bb::rotate(vec, row).ytil[1], -2049, "rotate ytil im, e = 3");
  vec.g_exp = 0;
  // 64-QAM at user column 2: I bits slots 24..26, Q bits 27..29
  check_eq(req.level_prior[0][0], 25, "rotate level prior I");
  check_eq(req.level_prior[0][2], 27, "rotate level prior I last");
  check_eq(req.level_prior[0][3], 0, "rotate level prior above m");
  check_eq(req.level_prior[1][0], 28, "rotate level prior Q");
  check_eq(req.meta.subcarrier, 77, "rotate meta");
  check_eq(req.r_diag[0], 700, "rotate r_diag");
  vec.read_en = false;
  req = bb::rotate(vec, row);
  check_eq(req.ytil[0], 0, "rotate without read");
  check_eq(req.r_diag[0], 0, "rotate without read r_diag");
}

// top level

void make_samples(int seed, int re[bb::kAntennas], int im[bb::kAntennas]) {
  for (int i = 0; i < bb::kAntennas; ++i) {
    re[i] = ((seed * 7919 + i * 104729) % 12000) - 6000;
    im[i] = ((seed * 15485863 + i * 32452843) % 12000) - 6000;
  }
}

uint64_t rx_user(unsigned sc, unsigned sym, unsigned pkt, bool flag) {
  return sc | (uint64_t{sym} << 12) | (uint64_t{pkt} << 24) | (uint64_t{flag} << 32);
}

unsigned chan_user(unsigned sc, unsigned column, unsigned pkt) { return sc | (column << 12) | (pkt << 14); }

void send_channel(bb::Top& top, const bb::Desc& desc, unsigned pkt, unsigned beats, uint64_t& cycle) {
  int re[bb::kAntennas], im[bb::kAntennas];
  for (unsigned n = 0; n < beats; ++n) {
    make_samples(static_cast<int>(n + 1), re, im);
    unsigned sc = n / desc.n_streams, column = n % desc.n_streams;
    top.chan_beat(re, im, chan_user(sc, column, pkt), n + 1 == beats, cycle);
    cycle += 2;
  }
}

void top_level() {
  bb::Top top;
  bb::Desc invalid;
  invalid.n_sc = 0;
  check(!top.push(invalid), "top invalid push refused");
  check_eq(top.events(bb::kEvDescInvalid), 1, "top DESC_INVALID");

  bb::Desc desc;
  desc.n_sc = 4;
  desc.n_sym = 2;
  desc.n_streams = 2;
  desc.mods[0] = 1;
  desc.mods[1] = 2;
  desc.g = 3000;
  for (unsigned id = 1; id <= 4; ++id) {
    desc.pkt_id = id;
    check(top.push(desc), "top push");
  }
  desc.pkt_id = 5;
  check(!top.push(desc), "top push to full queue refused");
  check_eq(top.events(bb::kEvQueueOverflow), 1, "top QUEUE_OVERFLOW");

  uint64_t cycle = 0;
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(99, re, im);

  // stray channel beat, then channel 2 skips descriptor 1
  top.chan_beat(re, im, chan_user(1, 0, 2), false, cycle++);
  check_eq(top.events(bb::kEvFramingDrop), 1, "top stray channel beat");
  desc.pkt_id = 2;
  send_channel(top, desc, 2, 8, cycle);
  check_eq(top.events(bb::kEvPacketSkipped), 1, "top channel skip");

  // data 1: its channel was skipped, so not ready
  top.rx_beat(re, im, rx_user(0, 0, 1, false), false, cycle++);
  top.rx_beat(re, im, rx_user(1, 0, 1, false), true, cycle++);
  top.rx_beat(re, im, rx_user(0, 1, 1, false), true, cycle++);
  check_eq(top.events(bb::kEvNotReady), 3, "top NOT_READY for skipped channel");
  check_eq(top.queue_size(), 3, "top descriptor 1 left");

  // data 2, accepted long after its channel
  cycle += 1000;
  top.prior_offer(std::vector<int8_t>(bb::kSlots, 20).data(), 0 | (0u << 12) | (2u << 24));
  top.prior_offer(std::vector<int8_t>(bb::kSlots, -20).data(), 3 | (0u << 12) | (2u << 24));
  top.rx_beat(re, im, rx_user(0, 0, 2, true), false, cycle++);
  top.rx_beat(re, im, rx_user(1, 0, 2, true), false, cycle++);
  top.rx_beat(re, im, rx_user(5, 0, 2, false), false, cycle++);
  top.rx_beat(re, im, rx_user(3, 0, 2, true), true, cycle++);
  top.rx_beat(re, im, rx_user(0, 1, 2, false), true, cycle++);
  check_eq(top.events(bb::kEvAprioriError), 1, "top APRIORI_ERROR for the newer beat");
  check_eq(top.events(bb::kEvIndexError), 1, "top INDEX_ERROR");
  check_eq(top.queue_size(), 2, "top descriptor 2 left");

  bb::OutBeat beat;
  for (int n = 0; n < 3; ++n) check(top.pop(beat), "top pop not-ready beat");
  check(beat.flags == bb::kFlagNotReady && beat.last && beat.symbol == 1, "top not-ready beat fields");
  check(top.pop(beat), "top pop joined");
  bb::OutBeat joined = beat;
  check(beat.flags == bb::kFlagAprioriUsed && beat.ready_known && beat.timestamp == cycle - 5, "top joined flags");
  bool any = false;
  for (int s = 0; s < bb::kSlots; ++s) any |= beat.llr[s] != 0;
  check(any, "top joined beat has LLRs");
  for (int s = 0; s < bb::kSlots; ++s) {
    int stream = s / bb::kSlotsPerStream, bit = s % bb::kSlotsPerStream;
    if (stream >= 2 || bit >= (stream == 0 ? 4 : 6)) check_eq(beat.llr[s], 0, "top unused slot");
  }
  check(top.pop(beat), "top pop a-priori error");
  check(beat.flags == bb::kFlagAprioriErr, "top a-priori error flag");
  check(top.pop(beat), "top pop index error");
  check(beat.flags == bb::kFlagIndexErr, "top index error flag");
  for (int s = 0; s < bb::kSlots; ++s) check_eq(beat.llr[s], 0, "top index error LLR");
  check(top.pop(beat), "top pop joined late");
  check(beat.flags == bb::kFlagAprioriUsed, "top held beat joins a later vector");
  check(top.pop(beat) && top.events(bb::kEvAprioriError) == 1, "top last beat");
  check(!top.pop(beat), "top nothing more");

  // the joined vector through the unit entry points
  bb::QrReq req;
  req.n_streams = 2;
  req.mods[0] = 1;
  req.mods[1] = 2;
  req.g = 3000;
  for (unsigned column = 0; column < 2; ++column) {
    make_samples(static_cast<int>(column + 1), re, im);
    for (int i = 0; i < 4; ++i) {
      req.h_re[column][i] = re[i];
      req.h_im[column][i] = im[i];
    }
  }
  bb::Vec vec;
  make_samples(99, vec.y_re, vec.y_im);
  for (int s = 0; s < bb::kSlots; ++s) vec.prior[s] = 20;
  vec.n_streams = 2;
  vec.g = 3000;
  vec.read_en = true;
  bb::LaneRsp unit = bb::lane(bb::rotate(vec, bb::qr(req)));
  for (int s = 0; s < bb::kSlots; ++s) check_eq(joined.llr[s], unit.llr[s], "top agrees with the units");

  // channel 4 drops: data 3 and 4 finish first, 3 is skipped by the data side
  make_samples(99, re, im);
  top.rx_beat(re, im, rx_user(0, 0, 4, false), true, cycle++);
  top.rx_beat(re, im, rx_user(0, 1, 4, false), true, cycle++);
  check_eq(top.events(bb::kEvPacketSkipped), 2, "top data skip");
  desc.pkt_id = 4;
  send_channel(top, desc, 4, 8, cycle);
  check_eq(top.events(bb::kEvPacketSkipped), 3, "top channel skips 3");
  check_eq(top.events(bb::kEvChannelDrop), 1, "top CHANNEL_DROP");
  check_eq(top.queue_size(), 0, "top queue empty");

  // early TLAST, then vectors in the QR window and after it
  desc.pkt_id = 9;
  desc.n_sym = 1;
  check(top.push(desc), "top push 9");
  uint64_t start = cycle;
  send_channel(top, desc, 9, 5, cycle);
  check_eq(top.events(bb::kEvChannelLength), 1, "top early TLAST");
  uint64_t last_beat = cycle - 2;
  top.rx_beat(re, im, rx_user(0, 0, 9, false), false, start);
  top.rx_beat(re, im, rx_user(1, 0, 9, false), false, last_beat);
  top.rx_beat(re, im, rx_user(2, 0, 9, false), false, last_beat + 2 * 4 + 200);
  top.rx_beat(re, im, rx_user(1, 0, 9, false), true, last_beat + 2 * 4 + 200);
  for (int n = 0; n < 2; ++n) {
    top.pop(beat);
    check(beat.flags == bb::kFlagNotReady && beat.pkt_id == 4, "top data 4 not ready");
  }
  top.pop(beat);
  check(beat.flags == bb::kFlagNotReady && beat.ready_known, "top same cycle as channel start");
  top.pop(beat);
  check(!beat.ready_known && beat.flags == 0, "top inside the QR window");
  top.pop(beat);
  check(beat.flags == bb::kFlagNotReady && beat.ready_known, "top row cut by early TLAST");
  top.pop(beat);
  check(beat.flags == 0 && beat.ready_known, "top ready row");
  check_eq(top.ready_unknown(), 1, "top ready unknown count");
  check_eq(top.anomalies(), 0, "top anomalies");
}


// Row writes: bank 0 first, bank 1 while bank 0's data runs, bank 0 again
// once it is free, no row for a partial subcarrier or a dropped channel, and
// a reset drops the rows not yet written.
void row_writes() {
  bb::Top top;
  bb::Desc desc;
  desc.n_sc = 3;
  desc.n_sym = 1;
  desc.n_streams = 2;
  desc.mods[0] = 1;
  desc.mods[1] = 0;
  desc.g = 3000;
  for (unsigned id = 40; id < 43; ++id) {
    desc.pkt_id = id;
    check(top.push(desc), "rows push");
  }

  uint64_t cycle = 0;
  bb::RowWrite write;
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(7, re, im);
  send_channel(top, desc, 40, 6, cycle);
  check_eq(top.rows_left(), 3, "rows of packet 40 queued");
  send_channel(top, desc, 41, 5, cycle);
  check_eq(top.rows_left(), 5, "rows of packet 41 without its partial subcarrier");
  check_eq(top.rows_deadline(), cycle - 2 + 2 * 3 + 200, "rows due after the last beat");

  // packet 40 claimed bank 0, and its data runs past 41's first row
  cycle += bb::kQrLatency;
  for (unsigned sc = 0; sc < 3; ++sc) {
    check(top.pop_row(cycle++, 0, write), "rows pop 40");
    check(write.bank == 0 && write.bank_exact && write.pkt_id == 40 && write.subcarrier == sc, "rows 40 in bank 0");
  }
  check(top.pop_row(cycle++, 1, write), "rows pop 41");
  check(write.bank == 1 && write.bank_exact && write.pkt_id == 41 && write.subcarrier == 0, "rows 41 in bank 1");

  // the row is the QR of the subcarrier's beats (beats 2 and 3 of packet 41)
  bb::QrReq req;
  req.n_streams = 2;
  req.mods[0] = 1;
  req.g = 3000;
  for (unsigned column = 0; column < 2; ++column) {
    make_samples(static_cast<int>(2 + column + 1), re, im);
    for (int i = 0; i < 4; ++i) {
      req.h_re[column][i] = re[i];
      req.h_im[column][i] = im[i];
    }
  }
  check(top.pop_row(cycle++, 1, write), "rows pop 41 sc 1");
  bb::Bits seen = bb::pack_row(write.row), expected = bb::pack_row(bb::qr(req));
  bool same = write.subcarrier == 1;
  for (unsigned offset = 0; offset < bb::kRowBits; offset += 32)
    same = same && seen.get(offset, std::min(32u, bb::kRowBits - offset)) ==
                       expected.get(offset, std::min(32u, bb::kRowBits - offset));
  check(same, "rows 41 sc 1 is the QR of its beats");
  check(!top.pop_row(cycle, 0, write), "rows none left");

  // data 40 and 41 finish, then 42 takes bank 0 again
  make_samples(9, re, im);
  for (unsigned id = 40; id < 42; ++id)
    for (unsigned sc = 0; sc < 3; ++sc) top.rx_beat(re, im, rx_user(sc, 0, id, false), sc == 2, cycle++);
  cycle += 20;
  desc.pkt_id = 42;
  send_channel(top, desc, 42, 6, cycle);
  check_eq(top.rows_left(), 3, "rows of packet 42 queued");
  cycle += bb::kQrLatency;
  check(top.pop_row(cycle++, 0, write), "rows pop 42");
  check(write.bank == 0 && write.bank_exact && write.pkt_id == 42, "rows 42 back in bank 0");

  // a dropped channel writes nothing, a reset drops what is left
  top.rx_beat(re, im, rx_user(0, 0, 42, false), true, cycle++);
  desc.pkt_id = 43;
  check(top.push(desc), "rows push 43");
  top.rx_beat(re, im, rx_user(0, 0, 43, false), true, cycle++);
  send_channel(top, desc, 43, 6, cycle);
  check_eq(top.events(bb::kEvChannelDrop), 1, "rows CHANNEL_DROP");
  check_eq(top.rows_left(), 2, "rows: a dropped channel queues none");
  top.reset();
  check_eq(top.rows_left(), 0, "rows emptied by reset");
  check_eq(static_cast<long long>(top.rows_queued()), 8, "rows queued in all");
  check_eq(static_cast<long long>(top.rows_dropped()), 2, "rows dropped by the reset");
}

// The top level detects with its configured tree: with K = 1 no bit has a
// counter-hypothesis, so every LLR of a present stream is the clip.
void top_tree() {
  bb::Config config;
  config.tree.k = 1;
  config.max_subcarriers = 16;
  config.queue_depth = 2;
  bb::Top top(config);
  bb::Desc desc;
  desc.pkt_id = 3;
  desc.n_sc = 17;
  check(!top.push(desc), "top tree N_sc above the build's limit");
  desc.n_sc = 1;
  desc.n_streams = 2;
  desc.mods[0] = 1;
  desc.g = 3000;
  check(top.push(desc) && top.push(desc) && !top.push(desc), "top tree queue of two");
  uint64_t cycle = 0;
  send_channel(top, desc, 3, 2, cycle);
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(7, re, im);
  top.rx_beat(re, im, rx_user(0, 0, 3, false), true, cycle + 300);
  bb::OutBeat beat;
  check(top.pop(beat) && beat.flags == 0 && beat.ready_known, "top tree ready beat");
  for (int s = 0; s < bb::kSlots; ++s) {
    bool present = s < 4 || (s >= bb::kSlotsPerStream && s < bb::kSlotsPerStream + 2);
    check_eq(present ? std::abs(beat.llr[s]) : beat.llr[s], present ? 127 : 0, "top tree clip");
  }
}

// Input slices and the join, stepped edge by edge as the testbench does.
struct Stepper {
  bb::Top top;
  bb::Front front{top};
  uint64_t cycle = 0;
  std::vector<bb::Joined> joins;

  // the join of the next edge; transfers and writes of that edge follow
  bb::Joined step() {
    ++cycle;
    bb::Joined joined = front.edge(cycle);
    if (joined.code != bb::JoinCode::kNothing) joins.push_back(joined);
    return joined;
  }
  void run_to(uint64_t edge) {
    while (cycle < edge) step();
  }
  void vector(unsigned sc, unsigned sym, bool flag, bool last = false) {
    int re[bb::kAntennas], im[bb::kAntennas];
    make_samples(static_cast<int>(sc + 1), re, im);
    front.rx_accept(re, im, rx_user(sc, sym, 1, flag), last, cycle);
  }
  void prior(unsigned sc, unsigned sym, unsigned pkt = 1) {
    front.prior_accept(std::vector<int8_t>(bb::kSlots, 9).data(), sc | (sym << 12) | (pkt << 24),
                       cycle);
  }
};

void expect_join(Stepper& run, uint64_t edge, unsigned sc, const char* what) {
  run.run_to(edge - 1);
  bb::Joined early = run.step();
  check(early.code == bb::JoinCode::kKept && (early.user & 0xFFFu) == sc, what);
  check_eq(static_cast<long long>(early.input_cycle), static_cast<long long>(edge - 1), what);
}

void front_join() {
  Stepper run;
  bb::Desc desc;
  desc.pkt_id = 1;
  desc.n_sc = 4;
  desc.n_sym = 2;
  desc.n_streams = 1;
  desc.g = 1000;

  // opening vector accepted at edge 0 waits for the push of edge 2
  run.vector(0, 0, false);
  run.run_to(2);
  check_eq(run.front.held(1), 1, "join slice holds the opening vector");
  check(run.joins.empty(), "join no descriptor, no join");
  run.top.push(desc);
  expect_join(run, 3, 0, "join after the push");

  // no wait: input cycle is the transfer
  run.vector(1, 0, false);
  expect_join(run, 4, 1, "join without a wait");

  // W = 3, no beat: alone at t + W + 1
  run.front.write_prior_wait(3);
  run.step();
  run.vector(2, 0, true);
  expect_join(run, 9, 2, "join wait runs out");
  check_eq(run.top.events(bb::kEvAprioriError), 1, "join timeout counts");

  // the late beat is dropped as older by the next vector, which then waits
  // a full W of its own and gets its beat at the limit
  run.prior(2, 0);
  run.vector(3, 0, true, true);
  run.run_to(10);
  check_eq(run.top.events(bb::kEvAprioriError), 2, "join older beat dropped");
  run.run_to(12);
  run.prior(3, 0);
  expect_join(run, 13, 3, "join beat at the limit");

  // W = 0: a beat with the vector joins, one a cycle later is too late
  run.front.write_prior_wait(0);
  run.run_to(20);
  run.vector(0, 1, true);
  run.prior(0, 1);
  expect_join(run, 21, 0, "join W = 0 with its beat");
  run.vector(1, 1, true);
  run.step();
  run.prior(1, 1);
  check(run.joins.back().input_cycle == 21 && (run.joins.back().user & 0xFFFu) == 1,
        "join W = 0 alone");
  run.vector(2, 1, false);
  expect_join(run, 23, 2, "join unflagged vector beside a held beat");
  check_eq(run.front.held(2), 1, "join held beat waits for a flagged vector");

  // an edge that drops an older beat is not counted
  run.front.write_prior_wait(2);
  run.vector(3, 1, true, true);
  run.run_to(24);
  check_eq(run.top.events(bb::kEvAprioriError), 4, "join held beat older than sc 3");
  expect_join(run, 27, 3, "join after two counted edges");

  // CTRL enable low holds the opening vector until it is set again
  desc.pkt_id = 2;
  run.front.write_ctrl(0);
  run.top.push(desc);
  run.run_to(30);
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(5, re, im);
  run.front.rx_accept(re, im, rx_user(0, 0, 2, false), false, run.cycle);
  run.run_to(35);
  check_eq(run.front.held(1), 1, "join enable low holds the start");
  run.front.write_ctrl(1);
  expect_join(run, 36, 0, "join after the enable");
  check_eq(run.top.events(bb::kEvPacketSkipped), 0, "join no skip");

  // close packet 2
  for (unsigned n = 1; n < 8; ++n)
    run.front.rx_accept(re, im, rx_user(n % 4, n / 4, 2, false), n % 4 == 3, run.cycle);
  run.run_to(run.cycle + 8);
  check_eq(run.front.held(1), 0, "join packet 2 closed");

  // A flagged opening vector counts its wait while it is held for its
  // descriptor. With W = 3 and the push at t + 6 it goes alone at the edge
  // after the push, with W = 8 and the push at t + 2 at edge t + 9.
  long long errors = run.top.events(bb::kEvAprioriError);
  desc.n_sc = 1;
  desc.n_sym = 1;
  run.front.write_prior_wait(3);
  uint64_t t = run.cycle;
  run.front.rx_accept(re, im, rx_user(0, 0, 3, true), true, t);
  run.run_to(t + 6);
  desc.pkt_id = 3;
  run.top.push(desc);
  expect_join(run, t + 7, 0, "join flagged start, wait used up before the push");
  run.front.write_prior_wait(8);
  t = run.cycle;
  run.front.rx_accept(re, im, rx_user(0, 0, 4, true), true, t);
  run.run_to(t + 2);
  desc.pkt_id = 4;
  run.top.push(desc);
  expect_join(run, t + 9, 0, "join flagged start, wait counted before the push");
  check_eq(run.top.events(bb::kEvAprioriError), errors + 2, "join flagged starts alone");
  check_eq(static_cast<long long>(run.joins.size()), 18, "join count");
}

// PACKET_SKIPPED takes effect one per edge from the edge after it is raised,
// the other codes at their own edge. A counter clear keeps what takes effect
// at its edge or later.
void event_timing() {
  bb::Top top;
  bb::Desc desc;
  desc.n_sc = 4;
  desc.n_sym = 1;
  desc.n_streams = 1;
  for (unsigned id = 1; id <= 3; ++id) {
    desc.pkt_id = id;
    check(top.push(desc), "timing push");
  }
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(7, re, im);
  uint64_t cycle = 0;

  top.mark_edge();
  top.chan_beat(re, im, chan_user(0, 0, 3), false, cycle++);
  check_eq(top.events(bb::kEvPacketSkipped), 2, "timing two skips raised");
  check_eq(top.effective_events(bb::kEvPacketSkipped), 0, "timing no skip in effect at its edge");
  top.mark_edge();
  check_eq(top.effective_events(bb::kEvPacketSkipped), 1, "timing first skip an edge later");
  top.write_ctrl(3);
  check_eq(top.events(bb::kEvPacketSkipped), 2, "timing clear keeps both skips");
  top.mark_edge();
  check_eq(top.effective_events(bb::kEvPacketSkipped), 2, "timing second skip two edges later");

  top.mark_edge();
  top.data_drop();
  check_eq(top.effective_events(bb::kEvFramingDrop), 1, "timing drop in effect at its edge");
  top.mark_edge();
  top.write_ctrl(3);
  check_eq(top.events(bb::kEvFramingDrop), 0, "timing clear an edge after the drop");
  check_eq(top.events(bb::kEvPacketSkipped), 0, "timing clear after the skips");
}

// A push into a full queue is refused while no descriptor is stale. Once
// the channel of 2 skips 1, 1 is stale and the push evicts it, and 1's data
// then finds no descriptor. A descriptor whose deadline passed before its
// channel started is stale too.
void queue_full_push() {
  bb::Top top;
  bb::Desc desc;
  desc.n_sc = 4;
  desc.n_sym = 1;
  desc.n_streams = 1;
  desc.deadline = ~uint64_t{0};
  for (unsigned id = 1; id <= 4; ++id) {
    desc.pkt_id = id;
    check(top.push(desc), "full push");
  }
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(11, re, im);
  uint64_t cycle = 0;

  top.mark_edge();
  desc.pkt_id = 5;
  check(!top.push(desc), "full push refused with nothing stale");
  check_eq(top.events(bb::kEvQueueOverflow), 1, "full overflow");
  top.mark_edge();
  top.chan_beat(re, im, chan_user(0, 0, 2), false, cycle++);
  check_eq(top.events(bb::kEvPacketSkipped), 1, "full channel skip");
  top.mark_edge();
  check(top.push(desc), "full push evicts the skipped descriptor");
  check_eq(top.events(bb::kEvPacketSkipped), 2, "full eviction skip");
  check_eq(top.events(bb::kEvQueueOverflow), 1, "full no overflow at the eviction");
  check_eq(top.queue_size(), 4, "full queue after the eviction");
  top.mark_edge();
  top.rx_beat(re, im, rx_user(0, 0, 1, false), true, cycle++);
  check_eq(top.events(bb::kEvFramingDrop), 1, "full data of the evicted descriptor dropped");
  desc.pkt_id = 6;
  check(!top.push(desc), "full push refused again");

  bb::Top late;
  desc.deadline = 10;
  for (unsigned id = 1; id <= 4; ++id) {
    desc.pkt_id = id;
    check(late.push(desc), "late push");
  }
  desc.pkt_id = 5;
  desc.deadline = ~uint64_t{0};
  late.mark_edge();
  late.deadline_edge(9);
  check(!late.push(desc), "late push refused before the deadline");
  late.mark_edge();
  late.deadline_edge(10);
  check(late.push(desc), "late push evicts a missed descriptor");
  check_eq(late.events(bb::kEvPacketSkipped), 1, "late eviction skip");
}

// The a-priori join compares the packet id first. A beat of a finished or
// unknown packet is older, one of a packet still ahead of the data side is
// newer.
void prior_packets() {
  Stepper run;
  bb::Desc desc;
  desc.n_sc = 2;
  desc.n_sym = 1;
  desc.n_streams = 1;
  desc.g = 1000;
  desc.pkt_id = 1;
  run.top.push(desc);
  desc.pkt_id = 2;
  run.top.push(desc);
  run.front.write_prior_wait(20);

  // a beat of packet 2 meets the flagged vector of packet 1
  run.prior(0, 0, 2);
  run.vector(0, 0, true);
  expect_join(run, 1, 0, "packets later packet's beat is newer");
  check_eq(run.top.events(bb::kEvAprioriError), 1, "packets newer beat error");
  check_eq(run.front.held(2), 1, "packets newer beat held");

  // beats of packet 7, unknown, and of packet 1 after it finished are older
  run.vector(1, 0, false, true);
  run.step();
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(3, re, im);
  run.front.rx_accept(re, im, rx_user(0, 0, 2, false), false, run.cycle);
  run.step();
  run.prior(1, 0, 7);
  run.prior(1, 0, 1);
  run.step();
  run.front.rx_accept(re, im, rx_user(1, 0, 2, true), true, run.cycle);
  uint64_t t = run.cycle;
  run.run_to(t + 1);
  check_eq(run.top.events(bb::kEvAprioriError), 2, "packets older beat of packet 2's start dropped");
  run.run_to(t + 3);
  check_eq(run.top.events(bb::kEvAprioriError), 4, "packets unknown and finished beats dropped");
  run.prior(1, 0, 2);
  expect_join(run, t + 4, 1, "packets vector joined with its own beat");
  check_eq(run.front.held(2), 0, "packets every beat taken");
  check_eq(run.top.events(bb::kEvAprioriError), 4, "packets no more errors");
}

// Stepped packets: a channel back to back from the current edge, and one
// symbol of vectors the same way
void step_channel(Stepper& run, unsigned pkt, unsigned n_sc, unsigned streams, unsigned first = 0,
                  unsigned end = ~0u) {
  int re[bb::kAntennas], im[bb::kAntennas];
  unsigned beats = n_sc * streams;
  for (unsigned n = first; n < std::min(beats, end); ++n) {
    make_samples(static_cast<int>(n + pkt), re, im);
    run.front.chan_accept(re, im, chan_user(n / streams, n % streams, pkt), n + 1 == beats, run.cycle);
    run.step();
  }
}

void step_data(Stepper& run, unsigned pkt, unsigned n_sc, bool flag = false) {
  int re[bb::kAntennas], im[bb::kAntennas];
  for (unsigned sc = 0; sc < n_sc; ++sc) {
    make_samples(static_cast<int>(sc + 1), re, im);
    run.front.rx_accept(re, im, rx_user(sc, 0, pkt, flag), sc + 1 == n_sc, run.cycle);
    run.step();
  }
  run.run_to(run.cycle + 8);
}

// beats of the packet that left ready and not ready
void count_out(bb::Top& top, unsigned pkt, unsigned n, unsigned& ready, unsigned& not_ready,
               unsigned flags_required = 0) {
  ready = 0;
  not_ready = 0;
  bb::OutBeat beat;
  for (unsigned k = 0; k < n && top.pop(beat); ++k) {
    if (beat.pkt_id != pkt || (beat.flags & flags_required) != flags_required) continue;
    if (beat.flags & bb::kFlagNotReady)
      ++not_ready;
    else if (beat.ready_known)
      ++ready;
  }
}

// A and B, 4x1 with two subcarriers, take both banks. Their rows are seen
// written in banks 0 and 1, so A is READY from cycle ready and B from
// b_later cycles after.
void hold_banks(Stepper& run, uint64_t& ready, uint64_t b_later = 0);

bb::Desc queue_desc(unsigned pkt, unsigned n_sc, unsigned streams) {
  bb::Desc desc;
  desc.pkt_id = pkt;
  desc.n_sc = n_sc;
  desc.n_sym = 1;
  desc.n_streams = streams;
  desc.g = 1000;
  desc.deadline = ~uint64_t{0};
  return desc;
}

void hold_banks(Stepper& run, uint64_t& ready, uint64_t b_later) {
  check(run.top.push(queue_desc(0xE0, 2, 1)) && run.top.push(queue_desc(0xE1, 2, 1)), "hold pushes");
  step_channel(run, 0xE0, 2, 1);
  step_channel(run, 0xE1, 2, 1);
  ready = run.cycle + bb::kQrLatency;
  uint64_t b_ready = ready + b_later;
  bb::RowWrite write;
  for (unsigned n = 0; n < 4; ++n) {
    check(run.top.pop_row((n < 2 ? ready : b_ready) - bb::kReadyAfterRow, n / 2, write), "hold rows");
    check(write.bank == n / 2 && write.bank_exact, "hold A in bank 0, B in bank 1");
  }
}

// A and B hold both banks, READY for 300 cycles and more, with their data
// not come, so A is overdue. N's start beat, at the input from edge t,
// gives up A's channel at t and claims A's bank 0 at t + 3. B keeps bank 1
// and is detected when its data comes, while A's own vectors are not ready.
// An opening vector skips A again, and N's skips whatever is left ahead.
void give_up_run(bool a_data, bool b_data) {
  Stepper run;
  uint64_t first_ready = 0;
  hold_banks(run, first_ready);
  run.run_to(first_ready + 300);
  bb::RowWrite write;

  check(run.top.push(queue_desc(0xEF, 3, 2)), "give-up push of N");
  uint64_t t = run.cycle + 1;
  step_channel(run, 0xEF, 3, 2, 0, 1);
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "give-up skip raised at t");
  check_eq(run.top.effective_events(bb::kEvPacketSkipped), 0, "give-up skip not in effect at t");
  step_channel(run, 0xEF, 3, 2, 1, 2);
  run.run_to(t + 2);
  check_eq(run.top.effective_events(bb::kEvPacketSkipped), 1, "give-up skip in effect at t + 1");
  check_eq(run.front.held(0), 2, "give-up start beat still waits at t + 2");
  run.step();
  check_eq(run.front.held(0), 1, "give-up start beat claims at t + 3");
  step_channel(run, 0xEF, 3, 2, 2);
  check_eq(run.top.queue_size(), 3, "give-up A stays queued");
  run.run_to(run.cycle + 266);
  for (unsigned sc = 0; sc < 3; ++sc) {
    check(run.top.pop_row(t + 3 + 200 + sc, 0, write), "give-up rows of N");
    check(write.bank == 0 && write.bank_exact && write.pkt_id == 0xEF, "give-up N in A's bank");
  }

  unsigned ready = 0, not_ready = 0;
  if (a_data) {
    step_data(run, 0xE0, 2);
    count_out(run.top, 0xE0, 2, ready, not_ready);
    check(not_ready == 2, "give-up A's vectors not ready");
  }
  if (b_data) {
    step_data(run, 0xE1, 2);
    count_out(run.top, 0xE1, 2, ready, not_ready);
    check(ready == 2, "give-up B keeps its bank and is detected");
    check_eq(run.top.queue_size(), 1, "give-up A and B left");
  }
  step_data(run, 0xEF, 3);
  count_out(run.top, 0xEF, 3, ready, not_ready);
  check(ready == 3, "give-up N detected");
  int skips = 1 + (a_data ? 0 : 1) + (b_data ? 0 : 1);
  check_eq(run.top.events(bb::kEvPacketSkipped), skips, "give-up skips");
  check_eq(run.top.events(bb::kEvNotReady), a_data ? 2 : 0, "give-up NOT_READY");
  check_eq(run.top.events(bb::kEvChannelDrop), 0, "give-up no CHANNEL_DROP");
  check_eq(run.top.queue_size(), 0, "give-up queue empty at the end");
}

// An opening vector of A at the join at the edge where N's start beat first
// waits reaches A, so N waits for A's bank and both are detected. One edge
// later it is too late, A's channel is given up and its vectors are not
// ready. B keeps its bank either way.
void give_up_reached(bool same_edge) {
  Stepper run;
  uint64_t first_ready = 0;
  hold_banks(run, first_ready);
  run.run_to(first_ready + 300);
  check(run.top.push(queue_desc(0xEF, 3, 2)), "reached push of N");
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(0xEF, re, im);
  run.front.chan_accept(re, im, chan_user(0, 0, 0xEF), false, run.cycle);
  if (!same_edge) run.step();
  step_data(run, 0xE0, 2);
  check_eq(run.top.events(bb::kEvPacketSkipped), same_edge ? 0 : 1, "reached give-up only one edge late");
  check_eq(run.front.held(0), 0, "reached N's start beat claimed");
  step_channel(run, 0xEF, 3, 2, 1);
  run.run_to(run.cycle + 266);
  step_data(run, 0xE1, 2);
  step_data(run, 0xEF, 3);
  unsigned ready = 0, not_ready = 0;
  count_out(run.top, 0xE0, 2, ready, not_ready);
  check(same_edge ? ready == 2 : not_ready == 2, "reached A detected only without the give-up");
  count_out(run.top, 0xE1, 2, ready, not_ready);
  check(ready == 2, "reached B detected");
  count_out(run.top, 0xEF, 3, ready, not_ready);
  check(ready == 3, "reached N detected");
}

// In a queue of two full of READY bank holders that the data side has not
// reached, a push is refused until the earlier one is overdue and then
// evicts that earlier one, whose bank is FREE two edges after the push.
// A's data is then framed as never pushed, and B is detected.
void give_up_reduced() {
  Stepper run;
  bb::Config config;
  config.tree.k = 2;
  config.tree.window = 2;
  config.max_subcarriers = 16;
  config.queue_depth = 2;
  run.top.configure(config);
  run.front.reset();
  uint64_t first_ready = 0;
  hold_banks(run, first_ready);
  run.run_to(first_ready + 2 * 2 + bb::kDataLate - 1);
  check(!run.top.push(queue_desc(0xEF, 3, 2)), "reduced push refused before A is overdue");
  check_eq(run.top.events(bb::kEvQueueOverflow), 1, "reduced overflow before A is overdue");
  run.step();
  uint64_t push = run.cycle;
  check(run.top.push(queue_desc(0xEF, 3, 2)), "reduced push of N evicts A");
  check_eq(run.top.events(bb::kEvQueueOverflow), 1, "reduced no overflow at the eviction");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "reduced eviction skip");
  check_eq(run.top.queue_size(), 2, "reduced B and N queued");
  step_channel(run, 0xEF, 3, 2, 0, 1);
  run.run_to(push + 2);
  check_eq(run.front.held(0), 1, "reduced start beat waits through the release edge");
  run.step();
  check_eq(run.front.held(0), 0, "reduced start beat claims at push + 3");
  step_channel(run, 0xEF, 3, 2, 1);
  run.run_to(run.cycle + 266);
  bb::RowWrite write;
  for (unsigned sc = 0; sc < 3; ++sc) {
    check(run.top.pop_row(push + 3 + 200 + sc, 0, write), "reduced rows of N");
    check(write.bank == 0 && write.bank_exact && write.pkt_id == 0xEF, "reduced N in A's bank");
  }

  unsigned ready = 0, not_ready = 0;
  step_data(run, 0xE1, 2);
  count_out(run.top, 0xE1, 2, ready, not_ready);
  check(ready == 2, "reduced B keeps its bank and is detected");
  check_eq(run.top.events(bb::kEvFramingDrop), 0, "reduced no FRAMING_DROP for B");
  step_data(run, 0xE0, 2);
  check_eq(run.top.events(bb::kEvFramingDrop), 2, "reduced A's data framed as never pushed");
  step_data(run, 0xEF, 3);
  count_out(run.top, 0xEF, 3, ready, not_ready);
  check(ready == 3, "reduced N detected");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "reduced only the eviction skip");
  check_eq(run.top.events(bb::kEvNotReady), 0, "reduced no NOT_READY");
  check_eq(run.top.events(bb::kEvQueueOverflow), 1, "reduced no overflow after the eviction");
  check_eq(run.top.queue_size(), 0, "reduced queue empty at the end");
}

// A's data finishes at the push's edge, so A leaves then but still fills its
// slot. The data side has reached A, so B is not evicted and the push
// overflows. The next edge finds room.
void give_up_reduced_leaving() {
  Stepper run;
  bb::Config config;
  config.tree.k = 2;
  config.tree.window = 2;
  config.max_subcarriers = 16;
  config.queue_depth = 2;
  run.top.configure(config);
  run.front.reset();
  uint64_t first_ready = 0;
  hold_banks(run, first_ready);
  run.run_to(first_ready + 300);
  int re[bb::kAntennas], im[bb::kAntennas];
  for (unsigned sc = 0; sc < 2; ++sc) {
    make_samples(static_cast<int>(sc + 1), re, im);
    run.front.rx_accept(re, im, rx_user(sc, 0, 0xE0, false), sc == 1, run.cycle);
    run.step();
  }
  check_eq(run.top.queue_size(), 1, "leaving A left at this edge");
  check(!run.top.push(queue_desc(0xEF, 3, 2)), "leaving push refused at A's last edge");
  check_eq(run.top.events(bb::kEvQueueOverflow), 1, "leaving overflow");
  check_eq(run.top.events(bb::kEvPacketSkipped), 0, "leaving B not evicted");
  run.step();
  check(run.top.push(queue_desc(0xEF, 3, 2)), "leaving push taken an edge later");
  check_eq(run.top.events(bb::kEvPacketSkipped), 0, "leaving nothing evicted");
  step_channel(run, 0xEF, 3, 2);
  run.run_to(run.cycle + 266);
  step_data(run, 0xE1, 2);
  step_data(run, 0xEF, 3);
  unsigned ready = 0, not_ready = 0;
  count_out(run.top, 0xE0, 2, ready, not_ready);
  check(ready == 2, "leaving A detected");
  count_out(run.top, 0xE1, 2, ready, not_ready);
  check(ready == 2, "leaving B detected");
  count_out(run.top, 0xEF, 3, ready, not_ready);
  check(ready == 3, "leaving N detected");
}

// N's start beat waits from well before A is overdue, and A's channel is
// given up exactly at the edge A becomes overdue, r + 2 N_sc + 256 for A's
// first READY cycle r. With B's bank still FILL then, the give-up waits for
// B's first READY cycle. B is detected afterwards.
void give_up_overdue(bool b_late) {
  Stepper run;
  uint64_t ready = 0;
  uint64_t late = 2 * 2 + bb::kDataLate;
  hold_banks(run, ready, b_late ? late + 40 : 0);
  uint64_t due = b_late ? ready + late + 40 : ready + late;
  run.run_to(ready + 100);
  check(run.top.push(queue_desc(0xEF, 3, 2)), "overdue push of N");
  step_channel(run, 0xEF, 3, 2, 0, 2);
  run.run_to(due - 1);
  check_eq(run.top.events(bb::kEvPacketSkipped), 0, "overdue no give-up before the edge");
  check_eq(run.front.held(0), 2, "overdue start beat waits");
  run.step();
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "overdue give-up at the edge");
  run.run_to(due + 2);
  check_eq(run.front.held(0), 2, "overdue start beat waits through the release edge");
  run.step();
  check_eq(run.front.held(0), 1, "overdue claim three edges after the give-up");
  step_channel(run, 0xEF, 3, 2, 2);
  run.run_to(run.cycle + 266);
  step_data(run, 0xE1, 2);
  unsigned detected = 0, not_ready = 0;
  count_out(run.top, 0xE1, 2, detected, not_ready);
  check(detected == 2, "overdue B detected");
  check_eq(run.top.events(bb::kEvPacketSkipped), 2, "overdue B's data skips A");
}

// One vector at the data input, accepted at the current edge
void send_vector(Stepper& run, unsigned pkt, unsigned sc, unsigned sym, bool flag, bool last) {
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(static_cast<int>(sc + sym + 1), re, im);
  run.front.rx_accept(re, im, rx_user(sc, sym, pkt, flag), last, run.cycle);
}

// The data slice has room for the vector of the next edge.
void run_to_room(Stepper& run) {
  while (run.front.held(1) >= 2) run.step();
}

// A and B hold both banks and N's start beat waits. The data input is busy
// for some cycles after A's first READY cycle r, and A's channel is given up
// exactly when 2 N_sc + 256 idle cycles have passed. A vector dropped for
// framing at edge p keeps the slice busy in cycle p + 1 only. An open packet
// with no vector held keeps the input busy as well. Busy cycles before r, or
// the cycle that the give-up edge itself ends, are not counted.
void give_up_idle_edge(int busy_kind) {
  Stepper run;
  uint64_t ready = 0;
  bool ahead = busy_kind == 3;
  if (ahead) check(run.top.push(queue_desc(0xD9, 2, 1)), "idle edge push of X");
  hold_banks(run, ready);
  check(run.top.push(queue_desc(0xEF, 3, 2)), "idle edge push of N");
  step_channel(run, 0xEF, 3, 2, 0, 2);
  uint64_t busy = 0;
  uint64_t late = 2 * 2 + bb::kDataLate;

  switch (busy_kind) {
    case 1:
      // back to back, one before r
      run.run_to(ready - 2);
      send_vector(run, 0x77, 1, 0, false, false);
      run.run_to(ready + 20);
      for (unsigned n = 0; n < 12; ++n) {
        send_vector(run, 0x77, 1, 0, false, false);
        run.step();
      }
      busy = 12;
      break;
    case 2:
      // spaced, and one held only in the cycle that the give-up edge ends
      for (unsigned n = 0; n < 7; ++n) {
        run.run_to(ready + 30 + 5 * n);
        send_vector(run, 0x77, 1, 0, false, false);
      }
      busy = 7;
      run.run_to(ready + late + busy - 1);
      send_vector(run, 0x77, 1, 0, false, false);
      break;
    case 3:
      // X's data, open for 40 cycles between its two vectors
      run.run_to(ready + 10);
      send_vector(run, 0xD9, 0, 0, false, false);
      run.run_to(ready + 50);
      send_vector(run, 0xD9, 1, 0, false, true);
      busy = 41;
      break;
    default: break;
  }

  int skips = ahead ? 1 : 0;
  uint64_t due = ready + late + busy;
  run.run_to(due - 1);
  check_eq(run.top.events(bb::kEvPacketSkipped), skips, "idle edge no give-up one edge early");
  check_eq(run.front.held(0), 2, "idle edge start beat waits");
  run.step();
  check_eq(run.top.events(bb::kEvPacketSkipped), skips + 1, "idle edge give-up at the edge");
  run.run_to(due + 3);
  check_eq(run.front.held(0), 1, "idle edge claim three edges after the give-up");
  if (ahead) {
    unsigned detected = 0, not_ready = 0;
    count_out(run.top, 0xD9, 2, detected, not_ready);
    check(not_ready == 2, "idle edge X not ready");
  }
}

// The bug report's product input, with A's data late: A's vector 1 waits
// for its a-priori beat at the join and B's vectors, sent at B's QR bound,
// queue behind it. B became READY at 730 and would be overdue at 990 if
// its age ran while A's data held the input, but it is reached at 999.
// M's start beat waits for a bank until B's data is done and is detected.
void idle_late_ahead() {
  Stepper run;
  bb::RowWrite write;
  check(run.top.push(queue_desc(0xC0, 2, 1)), "late ahead push of A");
  run.run_to(22);
  step_channel(run, 0xC0, 2, 1);
  check(run.top.pop_row(205, 0, write) && run.top.pop_row(206, 0, write), "late ahead rows of A");
  check(write.bank == 0 && write.pkt_id == 0xC0, "late ahead A in bank 0");

  run.run_to(525);
  check(run.top.push(queue_desc(0xC1, 2, 1)), "late ahead push of B");
  run.run_to(543);
  check(run.top.push(queue_desc(0xC2, 2, 1)), "late ahead push of N");
  step_channel(run, 0xC1, 2, 1);
  check(run.top.push(queue_desc(0xC3, 2, 1)), "late ahead push of M");
  step_channel(run, 0xC2, 2, 1);
  check(run.top.pop_row(727, 1, write) && run.top.pop_row(728, 1, write), "late ahead rows of B");
  check(write.bank == 1 && write.pkt_id == 0xC1, "late ahead B in bank 1");

  // A given up at 730, N in bank 0 from 733
  run.run_to(729);
  check_eq(run.top.events(bb::kEvPacketSkipped), 0, "late ahead no give-up before B is READY");
  run.step();
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late ahead A given up at 730");
  run.run_to(733);
  check_eq(run.front.held(0), 1, "late ahead N claims at 733");
  step_channel(run, 0xC3, 2, 1, 0, 1);
  step_channel(run, 0xC3, 2, 1, 1);
  check(run.top.pop_row(914, 0, write) && run.top.pop_row(916, 0, write), "late ahead rows of N");
  check(write.bank == 0 && write.bank_exact && write.pkt_id == 0xC2, "late ahead N in bank 0");

  // A's late data, vector 1 flagged with no a-priori beat
  run.run_to(740);
  send_vector(run, 0xC0, 0, 0, false, false);
  run.step();
  send_vector(run, 0xC0, 1, 0, true, true);
  run.run_to(751);
  send_vector(run, 0xC1, 0, 0, false, false);
  run.run_to(997);
  check_eq(run.front.held(0), 2, "late ahead M waits for a bank");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late ahead B kept past its old overdue edge");
  run_to_room(run);
  check_eq(static_cast<long long>(run.cycle), 998, "late ahead A's vector 1 joined alone at 998");
  run.step();
  send_vector(run, 0xC1, 1, 0, false, true);
  run.run_to(run.cycle + 1);
  send_vector(run, 0xC2, 0, 0, false, false);
  run_to_room(run);
  run.step();
  send_vector(run, 0xC2, 1, 0, false, true);

  // M claims B's bank once B's data is done
  run.run_to(1010);
  check_eq(run.front.held(0), 0, "late ahead M claimed a bank");
  run.run_to(1300);
  check(run.top.pop_row(1190, 1, write) && run.top.pop_row(1192, 1, write), "late ahead rows of M");
  check(write.pkt_id == 0xC3, "late ahead M's rows");
  send_vector(run, 0xC3, 0, 0, false, false);
  run.step();
  send_vector(run, 0xC3, 1, 0, false, true);
  run.run_to(run.cycle + 8);

  unsigned ready = 0, not_ready = 0;
  count_out(run.top, 0xC0, 2, ready, not_ready);
  check(not_ready == 2, "late ahead A not ready");
  count_out(run.top, 0xC1, 2, ready, not_ready);
  check(ready == 2 && not_ready == 0, "late ahead B detected");
  count_out(run.top, 0xC2, 2, ready, not_ready);
  check(ready == 2, "late ahead N detected");
  count_out(run.top, 0xC3, 2, ready, not_ready);
  check(ready == 2, "late ahead M detected");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late ahead only A's give-up skip");
  check_eq(run.top.events(bb::kEvNotReady), 2, "late ahead NOT_READY for A only");
  check_eq(run.top.events(bb::kEvAprioriError), 1, "late ahead A's missing a-priori beat");
  check_eq(run.top.events(bb::kEvQueueOverflow), 0, "late ahead no overflow");
  check_eq(run.top.events(bb::kEvChannelDrop), 0, "late ahead no CHANNEL_DROP");
  check_eq(run.top.events(bb::kEvFramingDrop), 0, "late ahead no FRAMING_DROP");
  check_eq(run.top.queue_size(), 0, "late ahead queue empty at the end");
}

// Reduced build: N's push evicts the overdue A. A's late data then comes
// back to back, dropped for framing, ahead of B's. A push after B's old
// overdue edge (READY from 712, so 972) is refused, and B is detected.
void idle_late_ahead_reduced() {
  Stepper run;
  bb::Config config;
  config.tree.k = 2;
  config.tree.window = 2;
  config.max_subcarriers = 16;
  config.queue_depth = 2;
  run.top.configure(config);
  run.front.reset();
  bb::RowWrite write;
  check(run.top.push(queue_desc(0xC4, 2, 1)), "late reduced push of A");
  run.run_to(22);
  step_channel(run, 0xC4, 2, 1);
  check(run.top.pop_row(205, 0, write) && run.top.pop_row(206, 0, write), "late reduced rows of A");
  run.run_to(525);
  check(run.top.push(queue_desc(0xC5, 2, 1)), "late reduced push of B");
  run.step();
  step_channel(run, 0xC5, 2, 1);
  check(run.top.pop_row(709, 1, write) && run.top.pop_row(710, 1, write), "late reduced rows of B");
  check(write.bank == 1 && write.pkt_id == 0xC5, "late reduced B in bank 1");

  run.run_to(729);
  check(run.top.push(queue_desc(0xC6, 2, 1)), "late reduced push of N evicts A");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late reduced eviction skip");
  step_channel(run, 0xC6, 2, 1);
  run.run_to(735);
  check_eq(run.front.held(0), 0, "late reduced N claimed A's bank");
  check(run.top.pop_row(913, 0, write) && run.top.pop_row(915, 0, write), "late reduced rows of N");
  check(write.bank == 0 && write.pkt_id == 0xC6, "late reduced N in bank 0");

  // A's data, 150 symbols of two vectors
  unsigned a_vectors = 300;
  for (unsigned n = 0; n < a_vectors; ++n) {
    send_vector(run, 0xC4, n % 2, n / 2, false, n % 2 == 1);
    run.step();
    if (run.cycle == 1000) {
      check(!run.top.push(queue_desc(0xC7, 2, 1)), "late reduced push refused while B waits behind A");
      check_eq(run.top.events(bb::kEvQueueOverflow), 1, "late reduced overflow");
      check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late reduced B not evicted");
    }
  }
  step_data(run, 0xC5, 2);
  step_data(run, 0xC6, 2);

  unsigned ready = 0, not_ready = 0;
  count_out(run.top, 0xC5, 2, ready, not_ready);
  check(ready == 2, "late reduced B detected");
  count_out(run.top, 0xC6, 2, ready, not_ready);
  check(ready == 2, "late reduced N detected");
  check_eq(run.top.events(bb::kEvFramingDrop), a_vectors, "late reduced A's data framed as never pushed");
  check_eq(run.top.events(bb::kEvNotReady), 0, "late reduced no NOT_READY");
  check_eq(run.top.events(bb::kEvQueueOverflow), 1, "late reduced one overflow");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "late reduced only the eviction skip");
  check_eq(run.top.queue_size(), 0, "late reduced queue empty at the end");
}

// A missed descriptor is not stale while its start beat waits at the
// channel input from before the deadline, or while its opening vector
// waits at the join (for the enable or for its a-priori beat).
void waiting_keeps(int waiter) {
  Stepper run;
  bb::Desc missed = queue_desc(0xC0, 2, 1);
  missed.deadline = 40;
  check(run.top.push(missed), "keeps push");
  for (unsigned id = 0xC1; id <= 0xC3; ++id) check(run.top.push(queue_desc(id, 2, 1)), "keeps pushes");
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(1, re, im);
  if (waiter == 1) {
    run.front.write_ctrl(0);
    run.step();
    run.front.chan_accept(re, im, chan_user(0, 0, 0xC0), false, run.cycle);
  }
  run.run_to(60);
  if (waiter == 2) run.front.write_ctrl(0);
  if (waiter == 3) run.front.write_prior_wait(100);
  if (waiter >= 2) run.front.rx_accept(re, im, rx_user(0, 0, 0xC0, waiter == 3), false, run.cycle);
  run.run_to(70);
  bool taken = run.top.push(queue_desc(0xCF, 2, 1));
  check(waiter == 0 ? taken : !taken, "keeps push evicts only without a waiting beat");
  check_eq(run.top.events(bb::kEvQueueOverflow), waiter == 0 ? 0 : 1, "keeps overflow");
}

// Beats of a descriptor that B's opening vector skips are older there, so
// they are dropped and B's vectors take their own beats.
void prior_skipped() {
  Stepper run;
  check(run.top.push(queue_desc(0xE9, 3, 2)) && run.top.push(queue_desc(0xEA, 3, 2)), "skipped pushes");
  step_channel(run, 0xE9, 3, 2);
  step_channel(run, 0xEA, 3, 2);
  run.run_to(run.cycle + 300);
  run.front.write_prior_wait(20);
  for (unsigned sc = 0; sc < 3; ++sc) {
    run.prior(sc, 0, 0xE9);
    run.step();
  }
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(1, re, im);
  for (unsigned sc = 0; sc < 3; ++sc) {
    run.front.rx_accept(re, im, rx_user(sc, 0, 0xEA, true), sc == 2, run.cycle);
    run.prior(sc, 0, 0xEA);
    run.step();
  }
  run.run_to(run.cycle + 30);
  check_eq(run.top.events(bb::kEvAprioriError), 3, "skipped beats of X dropped as older");
  check_eq(run.top.events(bb::kEvPacketSkipped), 1, "skipped X by B's opening vector");
  unsigned used = 0, not_ready = 0;
  count_out(run.top, 0xEA, 3, used, not_ready, bb::kFlagAprioriUsed);
  check(used == 3, "skipped B's vectors joined with their own beats");
  check_eq(run.front.held(2), 0, "skipped no beat left");
}

// The Givens rounds follow from the row count, and give the table of the
// specification for eight rows and release 2.0's pairs for four.
// The schedule the rule builds for 12 rows against the table of the
// specification, written as "column: rows" and "column: (p, q)" per step.
void qr_schedule_table() {
  struct Step {
    const char* phase;
    const char* pairs;
  };
  const Step table[bb::kQrSteps] = {
      {"0: 0 1 2 3 4 5 6 7 8 9 10 11", ""},
      {"", "0: (0, 1) (2, 3) (4, 5) (6, 7) (8, 9) (10, 11)"},
      {"1: 1 3 5 7 9 11", "0: (0, 2) (4, 6) (8, 10)"},
      {"1: 2 6 10", "0: (0, 4); 1: (1, 3) (5, 7) (9, 11)"},
      {"1: 4; 2: 3 7 11", "0: (0, 8); 1: (1, 2) (5, 6) (9, 10)"},
      {"1: 8; 2: 2 6 10", "1: (1, 4) (5, 9); 2: (3, 7)"},
      {"2: 4 9; 3: 7", "1: (1, 5); 2: (2, 3) (6, 10)"},
      {"2: 5; 3: 3 10", "1: (1, 8); 2: (2, 4) (6, 9)"},
      {"2: 8; 3: 4 9", "2: (2, 5) (6, 11); 3: (3, 7)"},
      {"3: 5 11", "2: (2, 6); 3: (3, 4) (9, 10)"},
      {"3: 6", "2: (2, 8); 3: (3, 5) (9, 11)"},
      {"3: 8", "3: (3, 6)"},
      {"", "3: (3, 8)"},
      {"", "3: (3, 9)"},
  };

  // the numbers of a table cell in order; a column number ends with ':'
  auto numbers = [](const char* text) {
    std::vector<std::vector<int>> groups;
    int column = -1;
    for (const char* c = text; *c;) {
      if (*c < '0' || *c > '9') {
        ++c;
        continue;
      }
      char* end;
      int value = static_cast<int>(std::strtol(c, &end, 10));
      if (*end == ':') {
        column = value;
      } else {
        groups.push_back({column, value});
      }
      c = end;
    }
    return groups;
  };

  const std::vector<bb::QrStep>& schedule = bb::qr_schedule();
  check_eq(static_cast<long long>(schedule.size()), bb::kQrSteps, "schedule steps");
  int phases = 0, pairs = 0;
  for (size_t n = 0; n < schedule.size() && n < static_cast<size_t>(bb::kQrSteps); ++n) {
    std::vector<std::vector<int>> want_phase = numbers(table[n].phase);
    std::vector<std::vector<int>> got_phase;
    for (const bb::QrOp& op : schedule[n].phase) got_phase.push_back({op.column, op.p});
    check(got_phase == want_phase, "schedule phase vectorings equal the table");

    std::vector<std::vector<int>> cells = numbers(table[n].pairs), want_pairs, got_pairs;
    for (size_t c = 0; c + 1 < cells.size(); c += 2) want_pairs.push_back({cells[c][0], cells[c][1], cells[c + 1][1]});
    for (const bb::QrOp& op : schedule[n].pairs) got_pairs.push_back({op.column, op.p, op.q});
    check(got_pairs == want_pairs, "schedule pairs equal the table");

    // a row takes part in one operation a step, and a pair's first row is the lower
    std::vector<int> uses(bb::kWorkRows, 0);
    for (const bb::QrOp& op : schedule[n].phase) ++uses[op.p];
    for (const bb::QrOp& op : schedule[n].pairs) {
      ++uses[op.p];
      ++uses[op.q];
      check(op.p < op.q, "schedule pair rows ascending");
    }
    check(*std::max_element(uses.begin(), uses.end()) <= 1, "schedule one operation per row and step");
    phases += static_cast<int>(schedule[n].phase.size());
    pairs += static_cast<int>(schedule[n].pairs.size());
  }
  check_eq(phases, 42, "schedule phase vectorings");
  check_eq(pairs, 38, "schedule pairs");
}

void make_beat(int seed, int re[bb::kBeatEntries], int im[bb::kBeatEntries]) {
  int all_re[bb::kAntennas], all_im[bb::kAntennas];
  make_samples(seed, all_re, all_im);
  std::copy(all_re, all_re + bb::kBeatEntries, re);
  std::copy(all_im, all_im + bb::kBeatEntries, im);
}

unsigned group_user(unsigned sc, unsigned column, unsigned pkt, unsigned group) {
  return chan_user(sc, column, pkt) | (group << 22);
}

// Channel beats of an 8-antenna packet: beat n has group n % 2, column
// (n / 2) % N_s and subcarrier n / (2 N_s). bad_beat, if in range, carries
// the other group; last_beat carries TLAST.
void send_groups(bb::Top& top, const bb::Desc& desc, unsigned bad_beat, unsigned last_beat, uint64_t& cycle) {
  int re[bb::kBeatEntries], im[bb::kBeatEntries];
  for (unsigned n = 0; n <= last_beat; ++n) {
    make_beat(static_cast<int>(n + 1), re, im);
    unsigned group = n % 2, column = (n / 2) % desc.n_streams, sc = n / (2 * desc.n_streams);
    if (n == bad_beat) group ^= 1u;
    top.chan_beat(re, im, group_user(sc, column, desc.pkt_id, group), n == last_beat, cycle++);
  }
}

// the flags of vectors for subcarriers 0 .. n_sc - 1, long after the channel
std::vector<unsigned> vector_flags(bb::Top& top, const bb::Desc& desc, uint64_t cycle) {
  int re[bb::kAntennas], im[bb::kAntennas];
  make_samples(5, re, im);
  for (unsigned sc = 0; sc < desc.n_sc; ++sc)
    top.rx_beat(re, im, rx_user(sc, 0, desc.pkt_id, false), sc + 1 == desc.n_sc, cycle + 1000 + sc);
  std::vector<unsigned> flags;
  bb::OutBeat beat;
  while (top.pop(beat)) flags.push_back(beat.flags | (beat.ready_known ? 0u : 0x100u));
  return flags;
}

void eight_antenna_framing() {
  bb::Desc desc;
  desc.n_sc = 3;
  desc.n_sym = 1;
  desc.n_streams = 2;
  desc.n_rx = 8;
  desc.g = 3000;

  // antenna counts other than 4 and 8 are refused
  {
    bb::Top top;
    for (unsigned n_rx : {0u, 2u, 5u, 7u, 12u, 15u}) {
      bb::Desc bad = desc;
      bad.n_rx = n_rx;
      check(!top.push(bad), "nrx invalid refused");
    }
    check_eq(top.events(bb::kEvDescInvalid), 6, "nrx DESC_INVALID");
    bb::Desc four = desc;
    four.n_rx = 4;
    check(top.push(four) && top.push(desc), "nrx 4 and 8 taken");
  }

  // a whole packet, then a group-1 beat that would look like a start
  {
    bb::Top top;
    desc.pkt_id = 21;
    check(top.push(desc), "groups push");
    uint64_t cycle = 0;
    int re[bb::kBeatEntries], im[bb::kBeatEntries];
    make_beat(3, re, im);
    top.chan_beat(re, im, group_user(0, 0, 21, 1), false, cycle++);
    check_eq(top.events(bb::kEvFramingDrop), 1, "groups group-1 beat starts nothing");
    send_groups(top, desc, ~0u, 11, cycle);
    check_eq(top.events(bb::kEvChannelLength), 0, "groups whole packet");
    std::vector<unsigned> flags = vector_flags(top, desc, cycle);
    check(flags == std::vector<unsigned>(3, 0u), "groups whole packet ready");
  }

  // the example of the specification: only group-0 beats, nothing kept
  {
    bb::Top top;
    desc.pkt_id = 22;
    check(top.push(desc), "group-0 source push");
    uint64_t cycle = 0;
    int re[bb::kBeatEntries], im[bb::kBeatEntries];
    for (unsigned n = 0; n < 6; ++n) {
      make_beat(static_cast<int>(n + 1), re, im);
      top.chan_beat(re, im, group_user(n / 2, n % 2, 22, 0), n == 5, cycle++);
    }
    check_eq(top.events(bb::kEvChannelLength), 1, "group-0 source CHANNEL_LENGTH once");
    check_eq(top.events(bb::kEvFramingDrop), 0, "group-0 source drops without FRAMING_DROP");
    std::vector<unsigned> flags = vector_flags(top, desc, cycle);
    check(flags == std::vector<unsigned>(3, bb::kFlagNotReady), "group-0 source every vector not ready");
    check_eq(top.queue_size(), 0, "group-0 source descriptor left");
  }

  // a wrong group at beat 6 (subcarrier 1, column 1, group 0): subcarrier 0
  // is kept, the rest is dropped through TLAST, and the next start is taken
  {
    bb::Top top;
    desc.pkt_id = 23;
    check(top.push(desc), "mismatch push");
    bb::Desc next = desc;
    next.pkt_id = 24;
    next.n_sc = 1;
    check(top.push(next), "mismatch push next");
    uint64_t cycle = 0;
    send_groups(top, desc, 6, 11, cycle);
    check_eq(top.events(bb::kEvChannelLength), 1, "mismatch CHANNEL_LENGTH once");
    check_eq(top.events(bb::kEvFramingDrop), 0, "mismatch no FRAMING_DROP");
    send_groups(top, next, ~0u, 3, cycle);
    check_eq(top.events(bb::kEvPacketSkipped), 0, "mismatch next packet starts");
    std::vector<unsigned> flags = vector_flags(top, desc, cycle);
    check(flags == std::vector<unsigned>({0u, bb::kFlagNotReady, bb::kFlagNotReady}), "mismatch rows kept");
    check(vector_flags(top, next, cycle + 100) == std::vector<unsigned>(1, 0u), "mismatch next packet ready");
  }

  // a wrong group on the TLAST beat ends the packet there, so the beat after
  // it is a framing drop
  {
    bb::Top top;
    desc.pkt_id = 25;
    check(top.push(desc), "mismatch last push");
    uint64_t cycle = 0;
    send_groups(top, desc, 5, 5, cycle);
    check_eq(top.events(bb::kEvChannelLength), 1, "mismatch last CHANNEL_LENGTH");
    int re[bb::kBeatEntries], im[bb::kBeatEntries];
    make_beat(9, re, im);
    top.chan_beat(re, im, group_user(1, 1, 25, 0), false, cycle++);
    check_eq(top.events(bb::kEvFramingDrop), 1, "mismatch last next beat dropped for framing");
    std::vector<unsigned> flags = vector_flags(top, desc, cycle);
    check(flags == std::vector<unsigned>({0u, bb::kFlagNotReady, bb::kFlagNotReady}), "mismatch last rows kept");
  }

  // an early TLAST on group 0 of a column discards the partial subcarrier
  {
    bb::Top top;
    desc.pkt_id = 26;
    check(top.push(desc), "early last push");
    uint64_t cycle = 0;
    send_groups(top, desc, ~0u, 8, cycle);
    check_eq(top.events(bb::kEvChannelLength), 1, "early last CHANNEL_LENGTH");
    std::vector<unsigned> flags = vector_flags(top, desc, cycle);
    check(flags == std::vector<unsigned>({0u, 0u, bb::kFlagNotReady}), "early last rows kept");
  }
}

// Detection at the top level equals the unit path: every antenna counts with
// N_rx = 8, and antennas 4 to 7 of a vector count for nothing with N_rx = 4.
void eight_antenna_detection() {
  for (unsigned n_rx : {8u, 4u}) {
    bb::Top top;
    bb::Desc desc;
    desc.pkt_id = 30;
    desc.n_sc = 1;
    desc.n_sym = 1;
    desc.n_streams = 3;
    desc.n_rx = n_rx;
    desc.mods[0] = 1;
    desc.mods[1] = 2;
    desc.mods[2] = 0;
    desc.g = 2500;
    check(top.push(desc), "detection push");
    bb::QrReq req;
    req.n_streams = 3;
    req.n_rx = n_rx;
    req.g = 2500;
    std::copy(desc.mods, desc.mods + 4, req.mods);
    uint64_t cycle = 0;
    unsigned groups = n_rx / 4;
    for (unsigned n = 0; n < 3 * groups; ++n) {
      int re[bb::kBeatEntries], im[bb::kBeatEntries];
      make_beat(static_cast<int>(40 + n), re, im);
      unsigned group = n % groups, column = n / groups;
      for (int i = 0; i < bb::kBeatEntries; ++i) {
        req.h_re[column][4 * group + i] = re[i];
        req.h_im[column][4 * group + i] = im[i];
      }
      top.chan_beat(re, im, group_user(0, column, 30, group), n + 1 == 3 * groups, cycle++);
    }
    bb::Vec vec;
    make_samples(77, vec.y_re, vec.y_im);
    top.rx_beat(vec.y_re, vec.y_im, rx_user(0, 0, 30, false), true, cycle + 500);
    bb::OutBeat beat;
    check(top.pop(beat) && beat.flags == 0 && beat.ready_known, "detection ready beat");
    bb::ChanRow row = bb::qr(req);
    for (int k = 0; k < 3; ++k)
      for (unsigned i = n_rx; i < bb::kAntennas; ++i)
        check(row.qh_re[k][i] == 0 && row.qh_im[k][i] == 0, "detection Q^H of absent antennas zero");
    vec.n_streams = 3;
    vec.g = 2500;
    vec.read_en = true;
    bb::LaneRsp unit = bb::lane(bb::rotate(vec, row));
    bool any = false;
    for (int s = 0; s < bb::kSlots; ++s) {
      check_eq(beat.llr[s], unit.llr[s], "detection top agrees with the units");
      any |= unit.llr[s] != 0;
    }
    check(any, "detection has LLRs");
    if (n_rx == 8) {
      // antenna 6 must reach the result
      bb::Vec other = vec;
      other.y_re[6] += 4000;
      bb::LaneReq changed = bb::rotate(other, row), base = bb::rotate(vec, row);
      check(changed.ytil[0] != base.ytil[0] || changed.ytil[2] != base.ytil[2] || changed.ytil[4] != base.ytil[4],
            "detection antenna 6 counts");
    }
  }
}

// Staging registers: reset values, read-back with reserved bits written, and
// a push of the staged descriptor whose QR mode reaches the packet's rows.
void staging_and_mode() {
  bb::Top top;
  uint32_t value = 0;
  const unsigned staging[] = {bb::kRegDescId, bb::kRegDescNsc, bb::kRegDescNsym, bb::kRegDescStreams,
                              bb::kRegDescG, bb::kRegDescDeadlineLo, bb::kRegDescDeadlineHi, bb::kRegDescPush};
  for (unsigned addr : staging) check(top.desc_read(addr, value) && value == 0, "staging reads zero after reset");
  check(top.desc_read(bb::kRegDescNrx, value) && value == bb::kNrxReset, "DESC_NRX reads 4 after reset");
  check(top.desc_read(bb::kRegId, value) && value == 0x424D0301, "ID reads 0x424D_0301");
  check(!top.desc_read(0x004, value), "CTRL is not a staging register");

  check_eq(top.desc_write(bb::kRegDescId + 3, 0xFFFFFF21u), -1, "DESC_ID write");
  check_eq(top.desc_write(bb::kRegDescNsc, 0xFFFFE002u), -1, "DESC_NSC write");
  check_eq(top.desc_write(bb::kRegDescNsym, 0xFFFF0001u), -1, "DESC_NSYM write");
  check_eq(top.desc_write(bb::kRegDescStreams, 0xFFF88888u | 0x0002u | 0x10u), -1, "DESC_STREAMS write");
  check_eq(top.desc_write(bb::kRegDescG, 0xFFF80000u | 2800u), -1, "DESC_G write");
  check_eq(top.desc_write(bb::kRegDescNrx, 0xFFFFFFF4u), -1, "DESC_NRX write");
  check(top.desc_read(bb::kRegDescNrx, value) && value == 0x104, "DESC_NRX reads N_rx and the QR mode");
  check(top.desc_read(bb::kRegDescId, value) && value == 0x21, "DESC_ID read");
  check(top.desc_read(bb::kRegDescStreams, value) && value == 0x12, "DESC_STREAMS read");
  check(top.desc_read(bb::kRegDescG, value) && value == 2800, "DESC_G read");
  check(top.staged().qr_mmse && top.staged().n_rx == 4, "staged descriptor in MMSE mode");
  bb::Bits packed = bb::pack_desc(top.staged());
  check(bb::unpack_desc(packed).qr_mmse && packed.get(bb::kDescBits - 1, 1) == 1, "qr_mmse is the descriptor's MSB");

  check_eq(top.desc_write(bb::kRegDescPush, 0xFFFFFFFEu), -1, "DESC_PUSH without bit 0");
  check_eq(top.queue_size(), 0, "no push without bit 0");
  check_eq(top.desc_write(bb::kRegDescPush, 1), 1, "staged push taken");
  check(top.desc_read(bb::kRegDescNrx, value) && value == 0x104, "DESC_NRX holds across a push");

  // one subcarrier of two columns; its row is the MMSE QR
  uint64_t cycle = 10;
  bb::QrReq req;
  req.n_streams = 2;
  req.mods[0] = 1;
  req.g = 2800;
  req.qr_mmse = true;
  for (unsigned column = 0; column < 2; ++column) {
    int re[bb::kAntennas], im[bb::kAntennas];
    make_samples(static_cast<int>(60 + column), re, im);
    for (int i = 0; i < 4; ++i) {
      req.h_re[column][i] = re[i];
      req.h_im[column][i] = im[i];
    }
    top.chan_beat(re, im, chan_user(0, column, 0x21), column == 1, cycle);
    cycle += 2;
  }
  bb::RowWrite write;
  check(top.pop_row(cycle + bb::kQrLatency, 0, write), "mmse packet row");
  bb::Bits seen = bb::pack_row(write.row), mmse = bb::pack_row(bb::qr(req));
  req.qr_mmse = false;
  bb::Bits zf = bb::pack_row(bb::qr(req));
  bool same = true, differs = false;
  for (unsigned b = 0; b < bb::kRowBits; b += 32) {
    same = same && seen.get(b, 32) == mmse.get(b, 32);
    differs = differs || seen.get(b, 32) != zf.get(b, 32);
  }
  check(same && differs, "the packet's row is its MMSE QR");

  top.reset();
  check(top.desc_read(bb::kRegDescNrx, value) && value == bb::kNrxReset, "DESC_NRX back to 4 after reset");
  check(!top.staged().qr_mmse, "QR mode zero after reset");
}

void build_figures() {
  bb::Config config;
  check_eq(bb::latency(config), 136, "product L");
  check_eq(bb::timestamp_delay(config), 134, "product timestamp delay");
  config.tree.k = 2;
  config.tree.window = 2;
  config.max_subcarriers = 16;
  config.queue_depth = 2;
  check_eq(bb::latency(config), 104, "reduced L");
  check_eq(bb::timestamp_delay(config), 102, "reduced timestamp delay");
  config.queue_depth = 4;
  check_eq(bb::latency(config), -1, "no L for another build");
  check_eq(bb::kIdValue, 0x424D0301, "ID of release 3.1");
  check_eq(bb::kQrLatency, 8 + 2 + 14 * 12 + 2, "QR latency");
  check(bb::kQrLatency <= 190, "QR latency within the limit");
  check_eq(bb::kNrxReset, 4, "DESC_NRX reset");
}

}  // namespace

int main() {
  qpsk_single_stream();
  mmse_single_stream();
  mmse_zero_column();
  mmse_d2_tie();
  presence();
  scaling_and_order();
  zero_column();
  tie_16qam(false);
  tie_16qam(true);
  tie_reduced();
  contrary_1024(false);
  contrary_1024(true);
  rotation();
  top_level();
  row_writes();
  event_timing();
  front_join();
  top_tree();
  queue_full_push();
  prior_packets();
  give_up_run(false, false);
  give_up_run(true, true);
  give_up_run(false, true);
  give_up_reached(true);
  give_up_reached(false);
  give_up_reduced();
  give_up_reduced_leaving();
  give_up_overdue(false);
  give_up_overdue(true);
  for (int busy_kind = 0; busy_kind < 4; ++busy_kind) give_up_idle_edge(busy_kind);
  idle_late_ahead();
  idle_late_ahead_reduced();
  for (int waiter = 0; waiter < 4; ++waiter) waiting_keeps(waiter);
  prior_skipped();
  qr_schedule_table();
  staging_and_mode();
  build_figures();
  eight_antenna_framing();
  eight_antenna_detection();
  std::printf("selftest: %d checks, %d failures, CORDIC overflows %llu\n", g_checks, g_failures,
              static_cast<unsigned long long>(bb::cordic_overflows()));
  return g_failures == 0 && g_checks > 0 ? 0 : 1;
}
