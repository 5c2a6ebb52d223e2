// Field values as the model unpacks them, for the layout test
#include "../bb_model.h"
#include "svdpi.h"

namespace {

bb::Bits in_bits(unsigned width, const svBitVecVal* value) {
  return bb::Bits(width, reinterpret_cast<const uint32_t*>(value));
}

int put_meta(int* values, int n, const bb::Meta& meta) {
  values[n++] = static_cast<int>(meta.subcarrier);
  values[n++] = static_cast<int>(meta.symbol);
  values[n++] = static_cast<int>(meta.pkt_id);
  values[n++] = meta.last;
  values[n++] = static_cast<int>(meta.flags);
  return n;
}

int put_settings(int* values, int n, const bb::Settings& settings) {
  values[n++] = settings.linf;
  values[n++] = settings.extrinsic;
  values[n++] = static_cast<int>(settings.llr_shift);
  values[n++] = static_cast<int>(settings.clip);
  values[n++] = static_cast<int>(settings.apriori_scale);
  return n;
}

}  // namespace

extern "C" {

// r_diag[4], off re/im[6], qh re/im[4][8], perm[4], mods[4], zero_diag[4]
int bb_layout_row(const svBitVecVal* bits, int* values) {
  bb::ChanRow row = bb::unpack_row(in_bits(bb::kRowBits, bits));
  int n = 0;
  for (int k = 0; k < 4; ++k) values[n++] = row.r_diag[k];
  for (int o = 0; o < 6; ++o) {
    values[n++] = row.off_re[o];
    values[n++] = row.off_im[o];
  }
  for (int k = 0; k < 4; ++k)
    for (int i = 0; i < bb::kAntennas; ++i) {
      values[n++] = row.qh_re[k][i];
      values[n++] = row.qh_im[k][i];
    }
  for (int k = 0; k < 4; ++k) values[n++] = static_cast<int>(row.perm[k]);
  for (int k = 0; k < 4; ++k) values[n++] = static_cast<int>(row.mods[k]);
  for (int k = 0; k < 4; ++k) values[n++] = row.zero_diag[k];
  bb::Bits again = bb::pack_row(row);
  bb::Bits original = in_bits(bb::kRowBits, bits);
  for (unsigned b = 0; b < bb::kRowBits; ++b)
    if (again.get(b, 1) != original.get(b, 1)) return -1;
  return n;
}

// addr, bank, g, g_exp, mods[4], n_streams, n_rx, h re/im [column][antenna], qr_mmse
int bb_layout_qr_req(const svBitVecVal* bits, int* values) {
  bb::QrReq req = bb::unpack_qr_req(in_bits(bb::kQrReqBits, bits));
  int n = 0;
  values[n++] = static_cast<int>(req.addr);
  values[n++] = static_cast<int>(req.bank);
  values[n++] = static_cast<int>(req.g);
  values[n++] = static_cast<int>(req.g_exp);
  for (int j = 0; j < 4; ++j) values[n++] = static_cast<int>(req.mods[j]);
  values[n++] = static_cast<int>(req.n_streams);
  values[n++] = static_cast<int>(req.n_rx);
  for (int j = 0; j < 4; ++j)
    for (int i = 0; i < bb::kAntennas; ++i) {
      values[n++] = req.h_re[j][i];
      values[n++] = req.h_im[j][i];
    }
  values[n++] = req.qr_mmse;
  return n;
}

// lane, read_en, bank, g, g_exp, n_streams, settings, meta, prior, y re/im[8]
int bb_layout_vec(const svBitVecVal* bits, int* values) {
  bb::Vec vec = bb::unpack_vec(in_bits(bb::kVecBits, bits));
  int n = 0;
  values[n++] = vec.lane;
  values[n++] = vec.read_en;
  values[n++] = static_cast<int>(vec.bank);
  values[n++] = static_cast<int>(vec.g);
  values[n++] = static_cast<int>(vec.g_exp);
  values[n++] = static_cast<int>(vec.n_streams);
  n = put_settings(values, n, vec.settings);
  n = put_meta(values, n, vec.meta);
  for (int s = 0; s < bb::kSlots; ++s) values[n++] = vec.prior[s];
  for (int i = 0; i < bb::kAntennas; ++i) {
    values[n++] = vec.y_re[i];
    values[n++] = vec.y_im[i];
  }
  return n;
}

// meta, settings, prior, level_prior[8][bits per axis], n_streams, perm[4],
// zero_diag[4], mods[4], off re/im[6], r_diag[4], ytil[8]
int bb_layout_lane_req(const svBitVecVal* bits, int* values) {
  bb::LaneReq req = bb::unpack_lane_req(in_bits(bb::kLaneReqBits, bits));
  int n = 0;
  n = put_meta(values, n, req.meta);
  n = put_settings(values, n, req.settings);
  for (int s = 0; s < bb::kSlots; ++s) values[n++] = req.prior[s];
  for (int rho = 0; rho < 8; ++rho)
    for (unsigned i = 0; i < bb::kBitsAxis; ++i) values[n++] = req.level_prior[rho][i];
  values[n++] = static_cast<int>(req.n_streams);
  for (int k = 0; k < 4; ++k) values[n++] = static_cast<int>(req.perm[k]);
  for (int k = 0; k < 4; ++k) values[n++] = req.zero_diag[k];
  for (int k = 0; k < 4; ++k) values[n++] = static_cast<int>(req.mods[k]);
  for (int o = 0; o < 6; ++o) {
    values[n++] = req.off_re[o];
    values[n++] = req.off_im[o];
  }
  for (int k = 0; k < 4; ++k) values[n++] = req.r_diag[k];
  for (int rho = 0; rho < 8; ++rho) values[n++] = req.ytil[rho];
  bb::Bits again = bb::pack_lane_req(req);
  bb::Bits original = in_bits(bb::kLaneReqBits, bits);
  for (unsigned b = 0; b < bb::kLaneReqBits; ++b)
    if (again.get(b, 1) != original.get(b, 1)) return -1;
  return n;
}

// pkt_id, n_sc, n_sym, n_streams, n_rx, mods[4], g, g_exp, deadline low and high words, qr_mmse
int bb_layout_desc(const svBitVecVal* bits, int* values) {
  bb::Desc desc = bb::unpack_desc(in_bits(bb::kDescBits, bits));
  int n = 0;
  values[n++] = static_cast<int>(desc.pkt_id);
  values[n++] = static_cast<int>(desc.n_sc);
  values[n++] = static_cast<int>(desc.n_sym);
  values[n++] = static_cast<int>(desc.n_streams);
  values[n++] = static_cast<int>(desc.n_rx);
  for (int j = 0; j < 4; ++j) values[n++] = static_cast<int>(desc.mods[j]);
  values[n++] = static_cast<int>(desc.g);
  values[n++] = static_cast<int>(desc.g_exp);
  values[n++] = static_cast<int>(desc.deadline & 0xFFFFFFFFu);
  values[n++] = static_cast<int>(desc.deadline >> 32);
  values[n++] = desc.qr_mmse;
  return n;
}

// meta, llr
int bb_layout_lane_rsp(const svBitVecVal* bits, int* values) {
  bb::LaneRsp rsp = bb::unpack_lane_rsp(in_bits(bb::kLaneRspBits, bits));
  int n = put_meta(values, 0, rsp.meta);
  for (int s = 0; s < bb::kSlots; ++s) values[n++] = rsp.llr[s];
  return n;
}

// struct widths as the model takes them, then the slots and the level prior width
int bb_layout_widths(int* values) {
  int n = 0;
  values[n++] = static_cast<int>(bb::kQrReqBits);
  values[n++] = static_cast<int>(bb::kRowBits);
  values[n++] = static_cast<int>(bb::kVecBits);
  values[n++] = static_cast<int>(bb::kLaneReqBits);
  values[n++] = static_cast<int>(bb::kLaneRspBits);
  values[n++] = static_cast<int>(bb::kDescBits);
  values[n++] = static_cast<int>(bb::kMetaBits);
  values[n++] = static_cast<int>(bb::kRecBits);
  values[n++] = bb::kSlots;
  values[n++] = static_cast<int>(bb::kLevelPriorBits);
  return n;
}

}  // extern "C"
