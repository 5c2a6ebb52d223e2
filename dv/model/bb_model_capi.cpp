// Plain C entry points of the reference model for scripts (ctypes)
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "bb_model.h"

namespace {

// h[column][antenna][re, im] with `antennas` entries a column
bb::QrReq qr_request(const int32_t* h, int antennas, int n_streams, int n_rx, const int32_t* mods, int g,
                     int g_exp, bool mmse) {
  bb::QrReq req;
  req.qr_mmse = mmse;
  req.n_streams = static_cast<unsigned>(n_streams);
  req.n_rx = static_cast<unsigned>(n_rx);
  req.g = static_cast<unsigned>(g);
  req.g_exp = static_cast<unsigned>(g_exp);
  for (int j = 0; j < bb::kStreams; ++j) {
    req.mods[j] = static_cast<unsigned>(mods[j]);
    for (int i = 0; i < antennas; ++i) {
      req.h_re[j][i] = h[(antennas * j + i) * 2];
      req.h_im[j][i] = h[(antennas * j + i) * 2 + 1];
    }
  }
  return req;
}

// r_diag[4], r_off[6][re, im], qh[k][antenna][re, im] over `antennas`,
// perm[4], mods[4], zero_diag[4]
void put_row(const bb::ChanRow& row, int antennas, int32_t* out) {
  int n = 0;
  for (int k = 0; k < bb::kStreams; ++k) out[n++] = row.r_diag[k];
  for (int o = 0; o < bb::kOffDiag; ++o) {
    out[n++] = row.off_re[o];
    out[n++] = row.off_im[o];
  }
  for (int k = 0; k < bb::kStreams; ++k)
    for (int i = 0; i < antennas; ++i) {
      out[n++] = row.qh_re[k][i];
      out[n++] = row.qh_im[k][i];
    }
  for (int k = 0; k < bb::kStreams; ++k) out[n++] = static_cast<int32_t>(row.perm[k]);
  for (int k = 0; k < bb::kStreams; ++k) out[n++] = static_cast<int32_t>(row.mods[k]);
  for (int k = 0; k < bb::kStreams; ++k) out[n++] = row.zero_diag[k];
}

void detect(int count, const int32_t* h, const int32_t* y, int antennas, int n_streams, int n_rx,
            const int32_t* mods, int g, int g_exp, bool mmse, uint32_t settings, const int8_t* prior,
            int8_t* llr) {
  const int h_words = bb::kStreams * antennas * 2;
  const int y_words = antennas * 2;
  for (int v = 0; v < count; ++v) {
    bb::QrReq req = qr_request(h + h_words * v, antennas, n_streams, n_rx, mods, g, g_exp, mmse);
    bb::Vec vec;
    for (int i = 0; i < std::min(antennas, n_rx); ++i) {
      vec.y_re[i] = y[y_words * v + 2 * i];
      vec.y_im[i] = y[y_words * v + 2 * i + 1];
    }
    if (prior)
      for (int s = 0; s < bb::kSlots; ++s) vec.prior[s] = prior[bb::kSlots * v + s];
    vec.settings = bb::settings_from_register(settings);
    vec.n_streams = static_cast<unsigned>(n_streams);
    vec.g = static_cast<unsigned>(g);
    vec.g_exp = static_cast<unsigned>(g_exp);
    vec.read_en = true;
    bb::LaneRsp rsp = bb::lane(bb::rotate(vec, bb::qr(req)));
    for (int s = 0; s < bb::kSlots; ++s) llr[bb::kSlots * v + s] = rsp.llr[s];
  }
}

}  // namespace

extern "C" {

// LLR slots of a beat, the stride of the prior and llr arrays below
int bb_c_slots() { return bb::kSlots; }

// receive antennas of the array, the antenna stride of the _nrx entry points
int bb_c_antennas() { return bb::kAntennas; }

// h[column][bb_c_antennas()][re, im], n_rx 4 or 8; out: r_diag[4],
// r_off[6][re, im], qh[k][bb_c_antennas()][re, im], perm[4], mods[4],
// zero_diag[4], 92 words
void bb_c_qr_nrx(const int32_t* h, int n_streams, int n_rx, const int32_t* mods, int g, int g_exp,
                 int32_t* out) {
  put_row(bb::qr(qr_request(h, bb::kAntennas, n_streams, n_rx, mods, g, g_exp, false)), bb::kAntennas, out);
}

// the same in either QR mode, mmse 0 zero-forcing or 1 MMSE
void bb_c_qr_mode(const int32_t* h, int n_streams, int n_rx, const int32_t* mods, int g, int g_exp, int mmse,
                  int32_t* out) {
  put_row(bb::qr(qr_request(h, bb::kAntennas, n_streams, n_rx, mods, g, g_exp, mmse != 0)), bb::kAntennas, out);
}

// four antennas: h[column][4][re, im]; out as above with qh[k][4][re, im],
// 60 words
void bb_c_qr_exp(const int32_t* h, int n_streams, const int32_t* mods, int g, int g_exp, int32_t* out) {
  put_row(bb::qr(qr_request(h, bb::kBeatEntries, n_streams, 4, mods, g, g_exp, false)), bb::kBeatEntries, out);
}

// the same with a g exponent of zero
void bb_c_qr(const int32_t* h, int n_streams, const int32_t* mods, int g, int32_t* out) {
  bb_c_qr_exp(h, n_streams, mods, g, 0, out);
}

// count vectors, each with its own channel: h[count][column][bb_c_antennas()][re, im],
// y[count][bb_c_antennas()][re, im], prior[count][bb_c_slots()] or null,
// settings as the SETTINGS register; llr[count][bb_c_slots()] out. Entries of
// antennas n_rx and up are ignored.
void bb_c_detect_nrx(int count, const int32_t* h, const int32_t* y, int n_streams, int n_rx,
                     const int32_t* mods, int g, int g_exp, uint32_t settings, const int8_t* prior,
                     int8_t* llr) {
  detect(count, h, y, bb::kAntennas, n_streams, n_rx, mods, g, g_exp, false, settings, prior, llr);
}

// the same in either QR mode
void bb_c_detect_mode(int count, const int32_t* h, const int32_t* y, int n_streams, int n_rx, const int32_t* mods,
                      int g, int g_exp, int mmse, uint32_t settings, const int8_t* prior, int8_t* llr) {
  detect(count, h, y, bb::kAntennas, n_streams, n_rx, mods, g, g_exp, mmse != 0, settings, prior, llr);
}

// four antennas: h[count][column][4][re, im], y[count][4][re, im]
void bb_c_detect_exp(int count, const int32_t* h, const int32_t* y, int n_streams, const int32_t* mods,
                     int g, int g_exp, uint32_t settings, const int8_t* prior, int8_t* llr) {
  detect(count, h, y, bb::kBeatEntries, n_streams, 4, mods, g, g_exp, false, settings, prior, llr);
}
// The arrays of this older entry point are too short for a beat of
// bb_c_slots() LLRs, so a caller that has not moved to bb_c_detect_exp
// stops here instead of having its arrays overrun. The library still loads
// for callers that only use bb_c_qr.
void bb_c_detect(int, const int32_t*, const int32_t*, int, const int32_t*, int, uint32_t, const int8_t*,
                 int8_t*) {
  std::fprintf(stderr, "bb_c_detect: the slot layout has %d slots now, call bb_c_detect_exp\n", bb::kSlots);
  std::abort();
}

uint64_t bb_c_cordic_overflows() { return bb::cordic_overflows(); }

}  // extern "C"
