// Bit-exact reference model of the detector, free of simulator types
#ifndef BB_MODEL_H
#define BB_MODEL_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

namespace bb {

constexpr int kStreams = 4;
constexpr int kAntennas = 8;      // receive antennas of the array
constexpr int kBeatEntries = 4;   // complex entries of a channel beat
constexpr int kChanGroups = kAntennas / kBeatEntries;
constexpr int kWorkColumns = kStreams + kAntennas;  // QR working matrix, R then Q^H
constexpr int kWorkRows = kAntennas + kStreams;     // antennas, then the MMSE D rows
constexpr int kQrSteps = 14;
constexpr int kRows = 8;
constexpr int kOffDiag = 6;
constexpr int kK = 16;
constexpr int kWindow = 16;
constexpr unsigned kMaxSubcarriers = 4096;
constexpr unsigned kQueueDepth = 4;
constexpr int kBanks = 2;
constexpr unsigned kPriorWaitReset = 256;
constexpr uint32_t kIdValue = 0x424D0301;  // register ID, release 3.1
constexpr unsigned kNrxReset = 4;          // DESC_NRX after reset

// QR latency from acceptance to row write: 8 (scale) + 2 (sort) + 14 steps x 12 + 2 (row)
constexpr unsigned kQrLatency = 180;

// A bank is READY from the second cycle after its last row write, and the
// earlier of two bank holders is overdue once READY for 2 N_sc + kDataLate
// cycles in which the data input was idle, with its data not reached.
constexpr unsigned kReadyAfterRow = 2;
constexpr unsigned kDataLate = 256;

// modulation codes, 0 QPSK to 5 4096-QAM
constexpr unsigned kModMax = 5;
constexpr unsigned kBitsAxis = 6;  // bits per PAM axis at the largest modulation
constexpr int kSlotsPerStream = 2 * kBitsAxis;
constexpr int kSlots = kStreams * kSlotsPerStream;

// word formats, widths and fraction bits
constexpr unsigned kSampleWidth = 16;
constexpr unsigned kSampleFrac = 15;
constexpr unsigned kGWidth = 16;  // noise scale mantissa, UQ8.8
constexpr unsigned kGFrac = 8;
constexpr unsigned kGExpWidth = 3;
constexpr unsigned kAWidth = 20;  // scaled columns
constexpr unsigned kAFrac = 10;
constexpr unsigned kCordicWidth = 28;
constexpr unsigned kCordicGuard = 4;
constexpr unsigned kIdentityFrac = 20;  // Q^H half of the working matrix
constexpr unsigned kRWidth = 21;
constexpr unsigned kQhWidth = 16;
constexpr unsigned kQhFrac = 14;
constexpr unsigned kTWidth = 16;  // rotated vector before the noise scale
constexpr unsigned kTFrac = 14;
constexpr unsigned kResWidth = 22;  // y~ and residuals, kAFrac fraction bits
constexpr unsigned kQFrac = 8;       // distance q
constexpr unsigned kQMax = 65535;
constexpr unsigned kMetricWidth = 20;
constexpr unsigned kMetricFrac = 4;
constexpr unsigned kLlrWidth = 8;

// packed struct fields of bb_pkg
constexpr unsigned kModWidth = 3;
constexpr unsigned kPermWidth = 2;
constexpr unsigned kStreamsWidth = 3;
constexpr unsigned kNrxWidth = 4;
constexpr unsigned kScWidth = 12;
constexpr unsigned kSymWidth = 12;
constexpr unsigned kPktWidth = 8;
constexpr unsigned kNscWidth = 13;
constexpr unsigned kNsymWidth = 16;
constexpr unsigned kTimeWidth = 64;
constexpr unsigned kFlagsWidth = 8;
constexpr unsigned kParentWidth = 4;
constexpr unsigned kPamIndexWidth = kBitsAxis;
constexpr unsigned kCplxWidth = 2 * kSampleWidth;
constexpr unsigned kLlrBits = kSlots * kLlrWidth;
constexpr unsigned kLevelPriorBits = kBitsAxis * kLlrWidth;
constexpr unsigned kMetaBits = kScWidth + kSymWidth + kPktWidth + 1 + kFlagsWidth;
constexpr unsigned kSettingsBits = 16;
constexpr unsigned kRecBits = kPamIndexWidth + kParentWidth;
constexpr unsigned kStageMetricBits = 2 * kMetricWidth + 1;

constexpr unsigned kQrReqBits = kScWidth + 1 + kGExpWidth + kGWidth + kStreams * kModWidth +
                                kStreamsWidth + kNrxWidth + kStreams * kAntennas * kCplxWidth + 1;
constexpr unsigned kRowBits = kStreams * kRWidth + kOffDiag * 2 * kRWidth +
                              kStreams * kAntennas * 2 * kQhWidth + kStreams * kPermWidth +
                              kStreams * kModWidth + kStreams;
constexpr unsigned kVecBits = 3 + kGExpWidth + kGWidth + kStreamsWidth + kSettingsBits + kMetaBits +
                              kLlrBits + kAntennas * kCplxWidth;
constexpr unsigned kLaneReqBits = kMetaBits + kSettingsBits + kLlrBits + kRows * kLevelPriorBits +
                                  kStreamsWidth + kStreams * kPermWidth + kStreams +
                                  kStreams * kModWidth + kOffDiag * 2 * kRWidth + kStreams * kRWidth +
                                  kRows * kResWidth;
constexpr unsigned kLaneRspBits = kMetaBits + kLlrBits;
constexpr unsigned kDescBits = kPktWidth + kNscWidth + kNsymWidth + kStreamsWidth + kNrxWidth +
                               kStreams * kModWidth + kGWidth + kGExpWidth + kTimeWidth + 1;

// register offsets
enum Reg : unsigned {
  kRegId = 0x000,
  kRegDescId = 0x040,
  kRegDescNsc = 0x044,
  kRegDescNsym = 0x048,
  kRegDescStreams = 0x04C,
  kRegDescG = 0x050,
  kRegDescDeadlineLo = 0x054,
  kRegDescDeadlineHi = 0x058,
  kRegDescNrx = 0x05C,
  kRegDescPush = 0x060,
};

enum Flag : unsigned {
  kFlagMarker = 1u << 0,
  kFlagNotReady = 1u << 1,
  kFlagIndexErr = 1u << 2,
  kFlagAprioriErr = 1u << 3,
  kFlagAprioriUsed = 1u << 4,
};

enum Event : int {
  kEvNotReady = 0,
  kEvFramingDrop = 1,
  kEvChannelDrop = 2,
  kEvDeadlineMiss = 3,
  kEvIndexError = 4,
  kEvChannelLength = 5,
  kEvAprioriError = 6,
  kEvOverrun = 7,
  kEvQueueOverflow = 8,
  kEvDescInvalid = 9,
  kEvPacketSkipped = 10,
  kEvents = 11,
};

// little-endian word array as the simulator passes packed vectors
class Bits {
 public:
  explicit Bits(unsigned width);
  Bits(unsigned width, const uint32_t* words);
  uint64_t get(unsigned offset, unsigned width) const;
  int64_t get_signed(unsigned offset, unsigned width) const;
  void set(unsigned offset, unsigned width, uint64_t value);
  void copy_to(uint32_t* words) const;
  unsigned width() const { return width_; }

 private:
  unsigned width_;
  std::vector<uint32_t> words_;
};

struct Settings {
  unsigned apriori_scale = 2;
  unsigned clip = 127;
  unsigned llr_shift = 2;
  bool extrinsic = false;
  bool linf = false;
};

Settings settings_from_register(uint32_t value);
uint32_t settings_to_register(const Settings& settings);

struct Meta {
  unsigned flags = 0;
  bool last = false;
  unsigned pkt_id = 0;
  unsigned symbol = 0;
  unsigned subcarrier = 0;
};

struct QrReq {
  int h_re[kStreams][kAntennas] = {};  // [column][antenna]
  int h_im[kStreams][kAntennas] = {};
  unsigned n_streams = 1;
  unsigned n_rx = 4;
  unsigned mods[kStreams] = {};  // user order
  unsigned g = 0;
  unsigned g_exp = 0;
  unsigned bank = 0;
  unsigned addr = 0;
  bool qr_mmse = false;
};

struct ChanRow {
  bool zero_diag[kStreams] = {};
  unsigned mods[kStreams] = {};  // sorted order
  unsigned perm[kStreams] = {};
  int qh_re[kStreams][kAntennas] = {};  // [k][antenna]
  int qh_im[kStreams][kAntennas] = {};
  int off_re[kOffDiag] = {};
  int off_im[kOffDiag] = {};
  int r_diag[kStreams] = {};
};

struct Vec {
  int y_re[kAntennas] = {};
  int y_im[kAntennas] = {};
  int8_t prior[kSlots] = {};
  Meta meta;
  Settings settings;
  unsigned n_streams = 1;
  unsigned g = 0;
  unsigned g_exp = 0;
  unsigned bank = 0;
  bool read_en = false;
  bool lane = false;
};

struct LaneReq {
  int ytil[kRows] = {};
  int r_diag[kStreams] = {};
  int off_re[kOffDiag] = {};
  int off_im[kOffDiag] = {};
  unsigned mods[kStreams] = {};
  bool zero_diag[kStreams] = {};
  unsigned perm[kStreams] = {};
  unsigned n_streams = 1;
  int8_t level_prior[kRows][kBitsAxis] = {};
  int8_t prior[kSlots] = {};
  Settings settings;
  Meta meta;
};

struct LaneRsp {
  int8_t llr[kSlots] = {};
  Meta meta;
};

// survivor list after one stage, for the lane checkers
struct StageList {
  int count = 0;
  std::vector<unsigned> symbol;  // PAM index
  std::vector<unsigned> parent;
  std::vector<unsigned> a;
  std::vector<unsigned> c;
  std::vector<bool> valid;
};

struct LaneTrace {
  StageList stage[kRows];  // stage t at index t - 1
};

struct Desc {
  unsigned pkt_id = 0;
  unsigned n_sc = 1;
  unsigned n_sym = 1;
  unsigned n_streams = 1;
  unsigned n_rx = 4;
  unsigned mods[kStreams] = {};
  unsigned g = 0;
  unsigned g_exp = 0;
  uint64_t deadline = 0;
  bool qr_mmse = false;
};

// survivors per level and Schnorr-Euchner children per parent
struct Tree {
  int k = kK;
  int window = kWindow;
};

// sizes that differ between the product and the reduced build
struct Config {
  Tree tree;
  unsigned max_subcarriers = kMaxSubcarriers;
  unsigned queue_depth = kQueueDepth;
};

// Latency L and the timestamp delay of the product and the reduced build;
// -1 for any other configuration, which the specification does not give.
int latency(const Config& config);
int timestamp_delay(const Config& config);

// One operation of the QR schedule at a column: a phase vectoring of row p
// (q < 0) or a Givens pair (p, q)
struct QrOp {
  int column;
  int p;
  int q;
};

struct QrStep {
  std::vector<QrOp> phase;
  std::vector<QrOp> pairs;
};

// arithmetic units
std::vector<QrStep> derive_qr_schedule(int rows);
const std::vector<QrStep>& qr_schedule();  // kWorkRows rows
unsigned bits_per_axis(unsigned mod);
unsigned qam_norm(unsigned mod);
unsigned gc_extra(unsigned mod);  // fraction bits of gc beyond those of g
unsigned mmse_d(unsigned mod);    // D, working format
unsigned mmse_d2(unsigned mod);   // D2, norm scale
ChanRow qr(const QrReq& req);
LaneReq rotate(const Vec& vec, const ChanRow& row);
LaneRsp lane(const LaneReq& req, LaneTrace* trace = nullptr, const Tree& tree = Tree{});

// CORDIC words that left their range since the last clear
uint64_t cordic_overflows();
void clear_cordic_overflows();

// packing to and from the bb_pkg layouts
QrReq unpack_qr_req(const Bits& bits);
Bits pack_qr_req(const QrReq& req);
ChanRow unpack_row(const Bits& bits);
Bits pack_row(const ChanRow& row);
Vec unpack_vec(const Bits& bits);
Bits pack_vec(const Vec& vec);
LaneReq unpack_lane_req(const Bits& bits);
Bits pack_lane_req(const LaneReq& req);
LaneRsp unpack_lane_rsp(const Bits& bits);
Bits pack_lane_rsp(const LaneRsp& rsp);
Desc unpack_desc(const Bits& bits);
Bits pack_desc(const Desc& desc);
Meta unpack_meta(const Bits& bits, unsigned offset);
void pack_meta(Bits& bits, unsigned offset, const Meta& meta);

// one expected output data beat
struct OutBeat {
  int8_t llr[kSlots] = {};
  unsigned subcarrier = 0;
  unsigned symbol = 0;
  unsigned pkt_id = 0;
  unsigned flags = 0;
  uint64_t timestamp = 0;
  bool last = false;
  bool ready_known = true;
};

// one channel-memory row the QR must write, in write order
struct RowWrite {
  unsigned bank = 0;
  unsigned subcarrier = 0;
  unsigned pkt_id = 0;
  bool bank_exact = true;  // false where only the same-bank rule holds
  ChanRow row;
};

// how the data side takes the vector at the join
enum class Admit { kTake, kDrop, kWait };

// a-priori outcome of a joined vector
enum class PriorJoin { kNone, kUsed, kError };

// transaction-level model of the whole block
class Top {
 public:
  explicit Top(const Config& config = Config{});
  void configure(const Config& config);
  const Config& config() const { return config_; }
  void reset();
  void write_settings(uint32_t value);
  void write_ctrl(uint32_t value);
  bool push(const Desc& desc);

  // Descriptor staging registers and DESC_PUSH. A write returns 1 or 0 for
  // a push the queue took or refused, else -1. A read covers ID, the staging
  // registers and DESC_PUSH and returns false for any other address.
  int desc_write(unsigned addr, uint32_t value);
  bool desc_read(unsigned addr, uint32_t& value) const;
  const Desc& staged() const { return staged_; }

  // A channel beat accepted at edge cycle and taken by the ingest at edge
  // taken, by default the next one.
  void chan_beat(const int re[kBeatEntries], const int im[kBeatEntries], unsigned user, bool last,
                 uint64_t cycle, int64_t taken = -1);
  bool chan_start_waits(unsigned user, bool enabled) const;

  // The start beat at the channel input at this edge, as chan_start_waits
  // decides, but a start beat that waits for a bank while both banks are
  // READY for packets the data side has reached neither of, the earlier one
  // overdue, takes the bank of that earlier holder (its channel is given up).
  // Returns true while the beat waits.
  bool chan_start_hold(unsigned user, bool enabled);

  // transaction level: the vector joins the first offered beat not older than it
  void prior_offer(const int8_t llr[kSlots], unsigned user);

  // Order of an a-priori beat against the flagged vector at the join: -1
  // older, 0 equal, +1 newer. The vector's packet is the open one, or for an
  // opening vector the packet in its own TUSER.
  int prior_join_order(unsigned beat_user, uint64_t vector_user) const;
  void prior_flush();
  void rx_beat(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
               uint64_t cycle);

  // cycle level: the join decides, the vector's input cycle is given
  Admit data_admit(uint64_t user, bool enabled) const;
  void data_drop();
  void rx_join(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
               uint64_t cycle, PriorJoin prior, const int8_t* llr);
  void event(int code) { count(code); }

  // Time base loads, each from the cycle it takes effect in, and the
  // deadline check of the cycle that an edge ends. A reset drops the loads.
  void time_load(uint64_t cycle, uint64_t value);
  uint64_t time_of(uint64_t cycle) const;
  void deadline_edge(uint64_t cycle);

  // Called as each edge begins. A counter clear at the edge keeps the
  // events that take effect from this edge on, so an event of the same edge
  // counts. The edge's cycle times the release of a bank taken from its
  // holder, and the transaction level leaves it out. data_held tells whether
  // the data input slice holds a vector in the cycle that the edge ends,
  // which with the open data packet gives the idle cycles of the data input.
  // Cycles between two marked edges take the state of the later one.
  void mark_edge();
  void mark_edge(uint64_t cycle, bool data_held);

  // The vector at the data join and the beat at the channel input, if any.
  // Front gives the join's vector before the edge's channel beat, so an
  // opening vector there reaches its packet in the same edge, and then the
  // vector and start beat that stayed, which keep their descriptors from
  // eviction.
  void join_head(bool present, uint64_t user);
  void chan_head(bool waiting, unsigned user);

  bool pop(OutBeat& beat);

  // Row writes in the order the QR accepted the subcarriers. observed_bank
  // is the bank of the write seen at cycle, which settles a packet's bank
  // where the claim rule alone cannot (see settle_bank). The cycle of a
  // packet's last write gives its first READY cycle, which the QR bound
  // leaves open, so a packet whose rows are not seen never counts as READY
  // for taking a bank. A reset drops them.
  bool pop_row(uint64_t cycle, unsigned observed_bank, RowWrite& write);
  int rows_left() const { return static_cast<int>(row_writes_.size()); }
  uint64_t rows_deadline() const;
  uint64_t rows_queued() const { return rows_queued_; }    // since configure
  uint64_t rows_dropped() const { return rows_dropped_; }  // by a reset, since configure

  int events(int code) const;
  int effective_events(int code) const;
  int ready_unknown() const { return ready_unknown_; }
  int anomalies() const { return anomalies_; }
  int queue_size() const { return static_cast<int>(queue_.size()); }

 private:
  static constexpr uint64_t kNever = ~uint64_t{0};

  enum class ChanState { kWaiting, kSkipped, kDropped, kOpen, kComplete };
  enum class ChanMode { kIdle, kOpen, kDropFraming, kDropChannel, kDropLate };
  enum class Readiness { kReady, kNotReady, kPending, kUnknown };

  struct Packet {
    uint64_t seq = 0;
    Desc desc;
    ChanState chan = ChanState::kWaiting;
    bool data_finished = false;
    bool missed = false;  // deadline passed while the channel had not started
    bool deadline_seen = false;
    Settings settings;
    std::vector<ChanRow> rows;
    std::vector<bool> written;
    uint64_t first_cycle = 0;
    uint64_t last_cycle = 0;

    // channel-memory bank, -1 until settled
    int bank = -1;
    bool bank_exact = false;
    uint64_t claim_cycle = 0;
    unsigned rows_pending = 0;
    uint64_t data_cycle = kNever;  // edge at which the data finished
    uint64_t rows_cycle = kNever;  // the last row written, or the channel end without rows
    uint64_t ready_cycle = kNever;  // first READY cycle, from the last row seen written

    // A bank taken from its packet (channel given up, or the holder evicted
    // in a queue of two) returns to FREE at free_edge.
    bool given_up = false;
    uint64_t free_edge = kNever;
    uint64_t release_cycle() const {
      return given_up ? free_edge : std::max(data_cycle, rows_cycle);
    }
  };

  struct PendingRow {
    std::shared_ptr<Packet> packet;
    unsigned subcarrier = 0;
    ChanRow row;
    uint64_t due = 0;  // 2 N_sc + 200 after the beat that completed it, then after the last beat
  };

  struct Output {
    std::shared_ptr<Packet> packet;
    int y_re[kAntennas] = {};
    int y_im[kAntennas] = {};
    int8_t prior[kSlots] = {};
    Meta meta;
    uint64_t timestamp = 0;
    Readiness readiness = Readiness::kNotReady;
  };

  struct PriorBeat {
    int8_t llr[kSlots] = {};
    unsigned user = 0;
  };

  void count(int code, int amount = 1);
  void retire();
  bool stale(const Packet& packet) const;
  bool holds_bank(const Packet& packet) const;
  bool reached(const Packet& packet) const;
  bool ready_now(const Packet& packet) const;
  bool overdue(const Packet& packet) const;
  void idle_mark(uint64_t cycle, bool idle);
  uint64_t idle_before(uint64_t cycle) const;
  const Packet* join_match() const;
  const Packet* chan_match() const;
  void give_up(const std::shared_ptr<Packet>& packet, uint64_t free_edge);
  void resolve_pending(const std::shared_ptr<Packet>& packet);
  void chan_place(const int re[kBeatEntries], const int im[kBeatEntries], unsigned group, bool last,
                  uint64_t cycle);
  void chan_complete(uint64_t cycle);
  bool desc_valid(const Desc& desc) const;
  int banks_held() const;
  void finish_data(Packet& packet, uint64_t edge);
  void settle_bank(Packet& packet, uint64_t cycle, int observed_bank);

  Config config_;
  Settings settings_;
  Desc staged_;
  std::deque<std::shared_ptr<Packet>> queue_;
  uint64_t next_seq_ = 0;

  uint64_t chan_pos_ = 0;
  ChanMode chan_mode_ = ChanMode::kIdle;
  std::shared_ptr<Packet> chan_packet_;
  unsigned chan_count_ = 0;
  int column_re_[kStreams][kAntennas] = {};
  int column_im_[kStreams][kAntennas] = {};

  uint64_t data_pos_ = 0;
  std::shared_ptr<Packet> data_packet_;
  unsigned data_tlasts_ = 0;

  // banks that return to FREE at their free_edge
  std::vector<std::shared_ptr<Packet>> releasing_;
  uint64_t now_ = 0;

  // Idle state of the data input as runs of cycles, each with the idle
  // cycles before it, known up to idle_end_ (exclusive). Runs that no
  // queued packet can still count from are dropped.
  struct IdleRun {
    uint64_t start = 0;
    bool idle = true;
    uint64_t before = 0;
  };
  std::deque<IdleRun> idle_runs_;
  uint64_t idle_end_ = 0;
  bool join_present_ = false;
  uint64_t join_user_ = 0;
  bool chan_waiting_ = false;
  unsigned chan_user_ = 0;

  std::deque<PriorBeat> priors_;
  std::deque<std::shared_ptr<Output>> outputs_;
  std::vector<std::shared_ptr<Output>> pending_;

  // packets that claimed a bank since reset, and their rows still to be written
  std::vector<std::shared_ptr<Packet>> claims_;
  std::deque<PendingRow> row_writes_;
  uint64_t rows_queued_ = 0;
  uint64_t rows_dropped_ = 0;

  // Counts as raised, and as taken effect in the registers. PACKET_SKIPPED
  // takes effect one per edge from the edge after it is raised.
  long long counts_[kEvents] = {};
  long long effective_[kEvents] = {};
  long long edge_base_[kEvents] = {};
  long long skips_pending_ = 0;
  int ready_unknown_ = 0;

  // queue size as the latest edge began, for the fullness of a push, and
  // the descriptors that left at that edge
  size_t queue_at_edge_ = 0;
  std::vector<std::shared_ptr<Packet>> departed_;
  std::vector<std::pair<uint64_t, uint64_t>> loads_;
  bool edges_marked_ = false;
  int anomalies_ = 0;
};

// order of an a-priori beat against a vector: -1 older, 0 equal, +1 newer
int prior_order(unsigned beat_symbol, unsigned beat_sc, unsigned symbol, unsigned sc);

// what the join did at one edge
enum class JoinCode { kNothing = 0, kKept = 1, kDropped = 2 };

struct Joined {
  JoinCode code = JoinCode::kNothing;
  uint64_t user = 0;
  bool last = false;
  uint64_t input_cycle = 0;
  uint64_t accepted = 0;  // port transfer
};

// Cycle model of the input slices and the join in front of Top. Each edge
// is stepped once: edge() first, then the transfers and register writes of
// that edge, so a beat or write of edge t is seen by the join from t + 1.
class Front {
 public:
  explicit Front(Top& top) : top_(top) { reset(); }
  void reset();
  void write_ctrl(uint32_t value);
  void write_prior_wait(uint32_t value) { prior_wait_ = value & 0xFFFFu; }
  Joined edge(uint64_t cycle);
  void chan_accept(const int re[kBeatEntries], const int im[kBeatEntries], unsigned user, bool last,
                   uint64_t cycle);
  void rx_accept(const int re[kAntennas], const int im[kAntennas], uint64_t user, bool last,
                 uint64_t cycle);
  void prior_accept(const int8_t llr[kSlots], unsigned user, uint64_t cycle);
  int held(int port) const;  // 0 channel, 1 data, 2 a-priori

 private:
  struct Beat {
    int re[kAntennas] = {};  // a channel beat fills the first kBeatEntries
    int im[kAntennas] = {};
    int8_t llr[kSlots] = {};
    uint64_t user = 0;
    bool last = false;
    uint64_t cycle = 0;
  };

  void chan_edge(uint64_t cycle);
  Joined data_edge(uint64_t cycle);

  Top& top_;
  std::deque<Beat> chan_;
  std::deque<Beat> data_;
  std::deque<Beat> prior_;
  bool enabled_ = true;
  unsigned prior_wait_ = kPriorWaitReset;
  unsigned waited_ = 0;
};

}  // namespace bb

#endif
