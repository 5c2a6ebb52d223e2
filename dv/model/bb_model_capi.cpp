// Plain C entry points of the reference model for scripts (ctypes)
#include <cstdint>

#include "bb_model.h"

extern "C" {

// h[column][antenna][re, im]; out: r_diag[4], r_off[6][re, im],
// qh[k][antenna][re, im], perm[4], mods[4], zero_diag[4]
void bb_c_qr(const int32_t* h, int n_streams, const int32_t* mods, int g, int32_t* out) {
  bb::QrReq req;
  req.n_streams = static_cast<unsigned>(n_streams);
  req.g = static_cast<unsigned>(g);
  for (int j = 0; j < bb::kStreams; ++j) {
    req.mods[j] = static_cast<unsigned>(mods[j]);
    for (int i = 0; i < bb::kStreams; ++i) {
      req.h_re[j][i] = h[(4 * j + i) * 2];
      req.h_im[j][i] = h[(4 * j + i) * 2 + 1];
    }
  }
  bb::ChanRow row = bb::qr(req);
  int n = 0;
  for (int k = 0; k < 4; ++k) out[n++] = row.r_diag[k];
  for (int o = 0; o < 6; ++o) {
    out[n++] = row.off_re[o];
    out[n++] = row.off_im[o];
  }
  for (int k = 0; k < 4; ++k)
    for (int i = 0; i < 4; ++i) {
      out[n++] = row.qh_re[k][i];
      out[n++] = row.qh_im[k][i];
    }
  for (int k = 0; k < 4; ++k) out[n++] = static_cast<int32_t>(row.perm[k]);
  for (int k = 0; k < 4; ++k) out[n++] = static_cast<int32_t>(row.mods[k]);
  for (int k = 0; k < 4; ++k) out[n++] = row.zero_diag[k];
}

// count vectors, each with its own channel: h as in bb_c_qr, y[antenna][re, im],
// prior[40] or null, settings as the SETTINGS register; llr[40] out
void bb_c_detect(int count, const int32_t* h, const int32_t* y, int n_streams, const int32_t* mods,
                 int g, uint32_t settings, const int8_t* prior, int8_t* llr) {
  for (int v = 0; v < count; ++v) {
    bb::QrReq req;
    req.n_streams = static_cast<unsigned>(n_streams);
    req.g = static_cast<unsigned>(g);
    const int32_t* hv = h + 32 * v;
    for (int j = 0; j < bb::kStreams; ++j) {
      req.mods[j] = static_cast<unsigned>(mods[j]);
      for (int i = 0; i < bb::kStreams; ++i) {
        req.h_re[j][i] = hv[(4 * j + i) * 2];
        req.h_im[j][i] = hv[(4 * j + i) * 2 + 1];
      }
    }
    bb::Vec vec;
    for (int i = 0; i < bb::kStreams; ++i) {
      vec.y_re[i] = y[8 * v + 2 * i];
      vec.y_im[i] = y[8 * v + 2 * i + 1];
    }
    if (prior)
      for (int s = 0; s < bb::kSlots; ++s) vec.prior[s] = prior[40 * v + s];
    vec.settings = bb::settings_from_register(settings);
    vec.n_streams = static_cast<unsigned>(n_streams);
    vec.g = static_cast<unsigned>(g);
    vec.read_en = true;
    bb::LaneRsp rsp = bb::lane(bb::rotate(vec, bb::qr(req)));
    for (int s = 0; s < bb::kSlots; ++s) llr[40 * v + s] = rsp.llr[s];
  }
}

uint64_t bb_c_cordic_overflows() { return bb::cordic_overflows(); }

}  // extern "C"
