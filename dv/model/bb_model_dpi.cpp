// DPI-C entry points of the reference model
#include <algorithm>
#include <cstdint>

#include "bb_model.h"
#include "svdpi.h"

namespace {

bb::LaneTrace g_trace;
bool g_have_trace = false;
bb::Top g_top;
bb::Front g_front(g_top);

bb::Bits in_bits(unsigned width, const svBitVecVal* value) {
  return bb::Bits(width, reinterpret_cast<const uint32_t*>(value));
}

void out_bits(const bb::Bits& bits, svBitVecVal* value) {
  bits.copy_to(reinterpret_cast<uint32_t*>(value));
}

constexpr unsigned kChanBeatBits = bb::kBeatEntries * bb::kCplxWidth;
constexpr unsigned kRxBeatBits = bb::kAntennas * bb::kCplxWidth;
constexpr unsigned kChanUserBits = 23;
constexpr unsigned kRxUserBits = 33;
constexpr unsigned kPriorUserBits = 32;
constexpr unsigned kLlrUserBits = bb::kScWidth + bb::kSymWidth + bb::kPktWidth + bb::kFlagsWidth + bb::kTimeWidth;

void read_samples(const svBitVecVal* data, int entries, int* re, int* im) {
  bb::Bits bits = in_bits(bb::kCplxWidth * entries, data);
  for (int i = 0; i < entries; ++i) {
    re[i] = static_cast<int>(bits.get_signed(bb::kCplxWidth * i, bb::kSampleWidth));
    im[i] = static_cast<int>(bits.get_signed(bb::kCplxWidth * i + bb::kSampleWidth, bb::kSampleWidth));
  }
}

}  // namespace

extern "C" {

void bb_model_qr(const svBitVecVal* req, svBitVecVal* row) {
  bb::QrReq request = bb::unpack_qr_req(in_bits(bb::kQrReqBits, req));
  out_bits(bb::pack_row(bb::qr(request)), row);
}

void bb_model_rotate(const svBitVecVal* vec, const svBitVecVal* row, svBitVecVal* lane_req) {
  bb::Vec vector = bb::unpack_vec(in_bits(bb::kVecBits, vec));
  bb::ChanRow chan_row = bb::unpack_row(in_bits(bb::kRowBits, row));
  out_bits(bb::pack_lane_req(bb::rotate(vector, chan_row)), lane_req);
}

void bb_model_lane(const svBitVecVal* req, svBitVecVal* rsp) {
  bb::LaneReq request = bb::unpack_lane_req(in_bits(bb::kLaneReqBits, req));
  g_trace = bb::LaneTrace{};
  out_bits(bb::pack_lane_rsp(bb::lane(request, &g_trace, g_top.config().tree)), rsp);
  g_have_trace = true;
}

int bb_model_lane_stage(int stage, svBitVecVal* recs, svBitVecVal* metrics) {
  bb::Bits rec_bits(bb::kK * bb::kRecBits);
  bb::Bits metric_bits(bb::kK * bb::kStageMetricBits);
  int count = -1;
  if (g_have_trace && stage >= 1 && stage <= bb::kRows) {
    const bb::StageList& list = g_trace.stage[stage - 1];
    count = list.count;
    for (int n = 0; n < std::min(list.count, bb::kK); ++n) {
      unsigned rec = bb::kRecBits * n;
      unsigned metric = bb::kStageMetricBits * n;
      rec_bits.set(rec, bb::kParentWidth, list.parent[n]);
      rec_bits.set(rec + bb::kParentWidth, bb::kPamIndexWidth, list.symbol[n]);
      metric_bits.set(metric, bb::kMetricWidth, list.c[n]);
      metric_bits.set(metric + bb::kMetricWidth, bb::kMetricWidth, list.a[n]);
      metric_bits.set(metric + 2 * bb::kMetricWidth, 1, list.valid[n]);
    }
  }
  out_bits(rec_bits, recs);
  out_bits(metric_bits, metrics);
  return count;
}

void bb_model_config(int k, int window, int subcarriers, int queue_depth) {
  bb::Config config;
  config.tree.k = k;
  config.tree.window = window;
  config.max_subcarriers = static_cast<unsigned>(subcarriers);
  config.queue_depth = static_cast<unsigned>(queue_depth);
  g_top.configure(config);
  g_front.reset();
}

void bb_model_reset() {
  g_top.reset();
  g_front.reset();
}

void bb_model_settings(unsigned int value) { g_top.write_settings(value); }

void bb_model_enable(unsigned int value) { g_front.write_ctrl(value); }

void bb_model_prior_wait(unsigned int value) { g_front.write_prior_wait(value); }

void bb_model_time_load(unsigned long long cycle, unsigned long long value) { g_top.time_load(cycle, value); }

int bb_model_push(const svBitVecVal* desc) {
  return g_top.push(bb::unpack_desc(in_bits(bb::kDescBits, desc))) ? 1 : 0;
}

int bb_model_desc_write(unsigned int addr, unsigned int data) { return g_top.desc_write(addr, data); }

int bb_model_desc_read(unsigned int addr, unsigned int* data) {
  uint32_t value = 0;
  bool known = g_top.desc_read(addr, value);
  *data = value;
  return known ? 1 : 0;
}

void bb_model_desc_staged(svBitVecVal* desc) { out_bits(bb::pack_desc(g_top.staged()), desc); }

int bb_model_edge(unsigned long long cycle, svBitVecVal* user, svBit* last,
                  unsigned long long* input_cycle, unsigned long long* accepted) {
  bb::Joined joined = g_front.edge(cycle);
  bb::Bits user_bits(kRxUserBits);
  user_bits.set(0, kRxUserBits, joined.user);
  out_bits(user_bits, user);
  *last = joined.last;
  *input_cycle = joined.input_cycle;
  *accepted = joined.accepted;
  return static_cast<int>(joined.code);
}

int bb_model_held(int port) { return g_front.held(port); }

void bb_model_chan_beat(const svBitVecVal* data, const svBitVecVal* user, svBit last,
                        unsigned long long cycle) {
  int re[bb::kBeatEntries], im[bb::kBeatEntries];
  read_samples(data, bb::kBeatEntries, re, im);
  unsigned tuser = static_cast<unsigned>(in_bits(kChanUserBits, user).get(0, kChanUserBits));
  g_front.chan_accept(re, im, tuser, last != 0, cycle);
}

void bb_model_prior_beat(const svBitVecVal* data, const svBitVecVal* user,
                         unsigned long long cycle) {
  bb::Bits bits = in_bits(bb::kLlrBits, data);
  int8_t llr[bb::kSlots];
  for (int s = 0; s < bb::kSlots; ++s)
    llr[s] = static_cast<int8_t>(bits.get_signed(bb::kLlrWidth * s, bb::kLlrWidth));
  g_front.prior_accept(llr, static_cast<unsigned>(in_bits(kPriorUserBits, user).get(0, kPriorUserBits)), cycle);
}

void bb_model_rx_beat(const svBitVecVal* data, const svBitVecVal* user, svBit last,
                      unsigned long long cycle) {
  int re[bb::kAntennas], im[bb::kAntennas];
  read_samples(data, bb::kAntennas, re, im);
  g_front.rx_accept(re, im, in_bits(kRxUserBits, user).get(0, kRxUserBits), last != 0, cycle);
}

int bb_model_pop(svBitVecVal* data, svBitVecVal* user, svBit* last, unsigned int* ready_known) {
  bb::OutBeat beat;
  bb::Bits data_bits(bb::kLlrBits);
  bb::Bits user_bits(kLlrUserBits);
  bool have = g_top.pop(beat);
  if (have) {
    for (int s = 0; s < bb::kSlots; ++s)
      data_bits.set(bb::kLlrWidth * s, bb::kLlrWidth, static_cast<uint8_t>(beat.llr[s]));
    unsigned offset = 0;
    user_bits.set(offset, bb::kScWidth, beat.subcarrier);
    offset += bb::kScWidth;
    user_bits.set(offset, bb::kSymWidth, beat.symbol);
    offset += bb::kSymWidth;
    user_bits.set(offset, bb::kPktWidth, beat.pkt_id);
    offset += bb::kPktWidth;
    user_bits.set(offset, bb::kFlagsWidth, beat.flags);
    offset += bb::kFlagsWidth;
    user_bits.set(offset, bb::kTimeWidth, beat.timestamp);
  }
  out_bits(data_bits, data);
  out_bits(user_bits, user);
  *last = have && beat.last;
  *ready_known = have && beat.ready_known ? 1u : 0u;
  return have ? 1 : 0;
}

int bb_model_row_pop(unsigned long long cycle, int observed_bank, int* bank, int* subcarrier, int* pkt_id,
                     svBitVecVal* row) {
  bb::RowWrite write;
  bool have = g_top.pop_row(cycle, static_cast<unsigned>(observed_bank), write);
  out_bits(bb::pack_row(write.row), row);
  *bank = static_cast<int>(write.bank);
  *subcarrier = static_cast<int>(write.subcarrier);
  *pkt_id = static_cast<int>(write.pkt_id);
  if (!have) return 0;
  return write.bank_exact ? 1 : 2;
}

int bb_model_rows_left() { return g_top.rows_left(); }

unsigned long long bb_model_rows_deadline() { return g_top.rows_deadline(); }

void bb_model_row_counts(int* queued, int* dropped) {
  *queued = static_cast<int>(g_top.rows_queued());
  *dropped = static_cast<int>(g_top.rows_dropped());
}

int bb_model_events(int code) { return g_top.events(code); }

int bb_model_effective_events(int code) { return g_top.effective_events(code); }

int bb_model_ready_unknown() { return g_top.ready_unknown(); }

int bb_model_anomalies() { return g_top.anomalies(); }

unsigned int bb_model_id() { return bb::kIdValue; }

int bb_model_latency() { return bb::latency(g_top.config()); }

int bb_model_timestamp_delay() { return bb::timestamp_delay(g_top.config()); }

int bb_model_qr_latency() { return static_cast<int>(bb::kQrLatency); }

unsigned int bb_model_nrx_reset() { return bb::kNrxReset; }

}  // extern "C"
