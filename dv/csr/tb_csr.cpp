// Register block testbench with its own model of the register map
#include "Vkuf_csr.h"
#include "Vkuf_csr___024root.h"
#include "verilated.h"
#include "kuf_check.h"

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

namespace {

// Register map, typed in from the interface document
constexpr uint32_t kId = 0x000, kVersion = 0x004, kCtrl = 0x008, kStatus = 0x00c,
                   kIrqMask = 0x010, kConfig = 0x014, kActive = 0x018, kRoundPeriod = 0x01c,
                   kWindows = 0x020, kClusters = 0x024, kGrowSteps = 0x028, kDropOvf = 0x02c,
                   kDropFrame = 0x030, kWorstCyc = 0x034, kWorstWin = 0x038,
                   kObservables = 0x03c, kStagger = 0x040, kFrameSel = 0x044, kFrameData = 0x048,
                   kWeights = 0x04c, kLeakRounds = 0x050;
constexpr uint32_t kConfigReset = 0x00022211;
constexpr uint32_t kWeightsReset = 0x22222222;
constexpr uint32_t kCorr = 1u << 22;
constexpr uint32_t kLeak = 1u << 23;
constexpr uint32_t kConfigFields = 0x1f | (0x3f << 8) | (3 << 16) | (1 << 20) | (1 << 21) |
                                   kCorr | kLeak | (3 << 24) | (1 << 28);
constexpr uint32_t kFormatFields = 0x1f | (1u << 21) | kLeak | (3u << 24);
constexpr int kWatchdog = 100000;

uint64_t cycle = 0;
int failures = 0;

int field(uint32_t set, int lsb, int width) { return (set >> lsb) & ((1u << width) - 1); }
int distance_of(uint32_t set) { return field(set, 0, 5); }
int window_of(uint32_t set) { return field(set, 8, 6); }
int basis_of(uint32_t set) { return field(set, 16, 2); }
int streams_of(uint32_t set) { return field(set, 24, 2); }
bool erasure_of(uint32_t set) { return (set >> 21) & 1; }
bool corr_of(uint32_t set) { return (set & kCorr) != 0; }
bool leak_of(uint32_t set) { return (set & kLeak) != 0; }
bool format_differs(uint32_t a, uint32_t b) { return (a & kFormatFields) != (b & kFormatFields); }

// WEIGHTS holds a 4-bit field per basis and class, and a set keeps the low
// three bits of each (weight of field f at bits 3f + 2 : 3f)
bool weights_valid(uint32_t staged) {
  for (int f = 0; f < 8; ++f) {
    uint32_t w = (staged >> (4 * f)) & 15;
    if (w == 0 || w > 7) return false;
  }
  return true;
}
uint32_t set_weights(uint32_t staged) {
  uint32_t packed = 0;
  for (int f = 0; f < 8; ++f) packed |= ((staged >> (4 * f)) & 7) << (3 * f);
  return packed;
}
uint32_t staged_of(uint32_t packed) {
  uint32_t staged = 0;
  for (int f = 0; f < 8; ++f) staged |= ((packed >> (3 * f)) & 7) << (4 * f);
  return staged;
}
const uint32_t kUnitWeights = set_weights(kWeightsReset);

bool config_valid(uint32_t set) {
  int d = distance_of(set), w = window_of(set);
  if (d % 2 == 0 || d < 3 || d > 17) return false;
  if (w % 2 != 0 || w < 2 || w > 34) return false;
  if (basis_of(set) == 3) return false;
  if (corr_of(set) && basis_of(set) != 2) return false;
  if (streams_of(set) > 0 && d > 9) return false;
  return true;
}

// Entry of the next epoch: the first free one in ring order after the newest,
// the newest itself last, or -1 when all four are in use
int free_entry(uint32_t in_use, int newest) {
  for (int step = 1; step <= 4; ++step) {
    int entry = (newest + step) % 4;
    if (!((in_use >> entry) & 1)) return entry;
  }
  return -1;
}

uint32_t frame_word(int stream, int pauli, int word) {
  uint32_t x = 0x9e3779b9u * (stream * 64 + pauli * 16 + word + 1);
  return x ^ (x >> 13);
}

struct Model {
  uint32_t config = kConfigReset;
  uint32_t pending = kConfigReset;
  uint32_t staged = kWeightsReset;
  uint32_t pending_weights = kUnitWeights;
  bool pend_valid = false;
  bool pend_format = false;
  int epoch = 0;
  std::array<uint32_t, 4> table{kConfigReset, kConfigReset, kConfigReset, kConfigReset};
  std::array<uint32_t, 4> weights{kUnitWeights, kUnitWeights, kUnitWeights, kUnitWeights};
  uint32_t sticky = 0, mask = 0, period = 575;
  int sel_word = 0, sel_pauli = 0, sel_stream = 0;
  uint32_t windows = 0, clusters = 0, grow = 0, ovf = 0, frame = 0, worst_cyc = 0, worst_win = 0;
  uint32_t leak_rounds = 0;
};

struct Events {
  bool overflow = false, framing = false, window = false, grow = false, cluster = false;
  bool leak = false;
  uint32_t cycles = 0;
  bool epoch_open = false;
  bool packet_start = false;  // a first beat taken, with or without an opening
};

class Bench {
 public:
  Bench(Vkuf_csr* top, uint32_t seed) : top_(top), rng_(seed) {}
  int run();

 private:
  Vkuf_csr* top_;
  std::mt19937 rng_;
  Model m_;
  Events ev_;

  // Master state
  struct Write {
    uint32_t addr, data, strobes;
  };
  std::deque<Write> write_queue_;
  std::deque<uint32_t> read_queue_;
  bool aw_valid_ = false, w_valid_ = false, ar_valid_ = false;
  Write aw_{}, w_{};
  uint32_t ar_addr_ = 0;
  int aw_delay_ = 0, w_delay_ = 0;
  std::deque<uint32_t> aw_taken_;
  std::deque<Write> w_taken_;
  std::deque<uint32_t> expected_reads_;
  std::deque<uint32_t> read_addrs_;
  bool bready_ = true, rready_ = true;
  int writes_done_ = 0, reads_done_ = 0, refused_ = 0, opens_ = 0;
  int weights_refused_ = 0, weights_opens_ = 0, weights_cancels_ = 0;
  int full_ = 0, cancels_ = 0, opens_with_write_ = 0, format_opens_ = 0;
  int corr_refused_ = 0, corr_opens_ = 0;
  int leak_opens_ = 0, leak_clears_ = 0;
  int pair_wait_ = 0;
  bool first_after_reset_ = false;

  // Ports driven this cycle
  uint32_t in_use_ = 0;
  uint32_t observables_ = 0, stagger_ = 0;
  bool busy_ = false;
  uint32_t frame_data_ = 0;
  int prev_sel_stream_ = 0, prev_sel_pauli_ = 0, prev_sel_word_ = 0;
  int model_prev_word_ = 0, model_prev_pauli_ = 0, model_prev_stream_ = 0;

  // Knobs
  double p_event_ = 0.1;
  double p_switch_ = 0.05;
  double p_ready_ = 0.8;
  double p_in_use_change_ = 0.05;
  double p_start_ = 0.0;           // first beats that open nothing
  bool open_at_write_ = false;     // open exactly in the cycle a write takes effect
  bool start_at_write_ = false;    // a first beat without an opening in that cycle
  bool open_when_pending_ = false; // open at the first cycle a set is pending
  bool carry_use_ = false;         // a started packet marks its entry in use
  int carried_ = -1;               // entry taken by the first beat of the last cycle
  int opens_skipping_ = 0;         // openings past a used entry after the newest
  int epoch_sel_ = -1;             // table entry read each cycle, random when negative
  bool leak_at_write_ = false;     // a flagged round in the cycle a write takes effect
  double p_leak_ = -1.0;           // flagged rounds, at p_event_ when negative

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  uint32_t expected_read(uint32_t addr) const;
  void drive();
  void step();
  void apply(bool write, uint32_t addr, uint32_t data, uint32_t strobes);
  void reset(int cycles, bool check_first);
  void idle_until_quiet();
  void write(uint32_t addr, uint32_t data, uint32_t strobes = 0xf) {
    write_queue_.push_back({addr, data, strobes});
  }
  void read(uint32_t addr) { read_queue_.push_back(addr); }
  uint32_t random_config();
  uint32_t random_weights();
  void packets(int cycles);
  void check_outputs();
  void leak_tests(const uint32_t* all_registers, int count);
};

uint32_t Bench::expected_read(uint32_t addr) const {
  switch (addr) {
    case kId: return 0x4b554631u;
    case kVersion: return 0x00010003u;
    case kCtrl: return 0;
    case kStatus: return m_.sticky | (m_.pend_valid ? 1u << 8 : 0) | (busy_ ? 1u << 9 : 0);
    case kIrqMask: return m_.mask;
    case kConfig: return m_.config;
    case kActive: return m_.table[m_.epoch];
    case kRoundPeriod: return m_.period;
    case kWindows: return m_.windows;
    case kClusters: return m_.clusters;
    case kGrowSteps: return m_.grow;
    case kDropOvf: return m_.ovf;
    case kDropFrame: return m_.frame;
    case kWorstCyc: return m_.worst_cyc;
    case kWorstWin: return m_.worst_win;
    case kObservables: return observables_;
    case kStagger: return stagger_;
    case kFrameSel: return m_.sel_word | (m_.sel_pauli << 8) | (m_.sel_stream << 12);
    case kFrameData:
      // The frame port answers one cycle after the selection it was given.
      return frame_word(model_prev_stream_, model_prev_pauli_, model_prev_word_);
    case kWeights: return m_.staged;
    case kLeakRounds: return m_.leak_rounds;
    default: return 0;
  }
}

// The strobed bytes of data over the current value
uint32_t merge_bytes(uint32_t current, uint32_t data, uint32_t strobes) {
  uint32_t bits = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if (strobes >> byte & 1) bits |= 0xffu << (8 * byte);
  }
  return (current & ~bits) | (data & bits);
}

// Model update for one clock edge: an opening first, then the write against
// the epoch it made newest
void Bench::apply(bool write, uint32_t addr, uint32_t data, uint32_t strobes) {
  uint32_t clear = 0;
  bool bad = false;
  bool full = false;
  bool clear_counters = false;
  if (ev_.epoch_open) {
    int entry = free_entry(in_use_, m_.epoch);
    CHECK(entry >= 0, "epoch opened while all four entries are in use (0x%x)", in_use_);
    if (entry < 0) entry = m_.epoch;
    if (entry != (m_.epoch + 1) % 4) opens_skipping_++;
    if (m_.pending == m_.table[m_.epoch]) weights_opens_++;
    if (corr_of(m_.pending) != corr_of(m_.table[m_.epoch])) corr_opens_++;
    if (leak_of(m_.pending) != leak_of(m_.table[m_.epoch])) leak_opens_++;
    m_.epoch = entry;
    m_.table[m_.epoch] = m_.pending;
    m_.weights[m_.epoch] = m_.pending_weights;
    m_.pend_valid = false;
    opens_++;
    if (m_.pend_format) format_opens_++;
    if (write && addr == kConfig) opens_with_write_++;
  }
  if (write) {
    switch (addr) {
      case kConfig: {
        uint32_t set = merge_bytes(m_.config, data, strobes) & kConfigFields;
        uint32_t newest = m_.table[m_.epoch];
        uint32_t weights = set_weights(m_.staged);
        bool format = format_differs(set, newest);
        // A first beat of this cycle comes before the write and holds the
        // entry it takes, which after an opening is the new newest.
        uint32_t carried = ev_.packet_start ? 1u << m_.epoch : 0;
        bool every_used = ((in_use_ | carried) & 15) == 15;
        if (!config_valid(set) || !weights_valid(m_.staged)) {
          bad = true;
          refused_++;
          if (config_valid(set)) weights_refused_++;
          if (!config_valid(set) && config_valid(set & ~kCorr)) corr_refused_++;
        } else if (set == newest && weights == m_.weights[m_.epoch]) {
          // A cancel of a set that differed from the newest in its weights only
          if (m_.pend_valid && m_.pending == set) weights_cancels_++;
          m_.config = set;
          m_.pend_valid = false;
          cancels_++;
        } else if (!format && every_used) {
          full = true;
          full_++;
        } else {
          m_.config = set;
          m_.pending = set;
          m_.pending_weights = weights;
          m_.pend_valid = true;
          m_.pend_format = format;
        }
        break;
      }
      case kWeights: m_.staged = merge_bytes(m_.staged, data, strobes); break;
      case kStatus: clear = merge_bytes(0, data, strobes) & 15; break;
      case kIrqMask: m_.mask = merge_bytes(m_.mask, data, strobes) & 15; break;
      case kCtrl: clear_counters = merge_bytes(0, data, strobes) & 1; break;
      case kRoundPeriod: m_.period = merge_bytes(m_.period, data, strobes) & 0xffff; break;
      case kFrameSel: {
        uint32_t select = merge_bytes(expected_read(kFrameSel), data, strobes);
        m_.sel_word = select & 15;
        m_.sel_pauli = (select >> 8) & 1;
        m_.sel_stream = (select >> 12) & 3;
        break;
      }
      default: break;
    }
  }
  m_.sticky = (m_.sticky & ~clear) | (ev_.overflow ? 1 : 0) | (ev_.framing ? 2 : 0) | (bad ? 4 : 0) |
              (full ? 8 : 0);
  if (clear_counters) {
    m_.windows = m_.clusters = m_.grow = m_.ovf = m_.frame = m_.worst_cyc = m_.worst_win = 0;
    m_.leak_rounds = 0;
    if (ev_.leak) leak_clears_++;
  } else {
    if (ev_.window) {
      m_.windows++;
      if (ev_.cycles > m_.worst_cyc) {
        m_.worst_cyc = ev_.cycles;
        m_.worst_win = m_.windows;
      }
    }
    m_.clusters += ev_.cluster;
    m_.grow += ev_.grow;
    m_.ovf += ev_.overflow;
    m_.frame += ev_.framing;
    m_.leak_rounds += ev_.leak;
  }
}

uint32_t Bench::random_config() {
  static const int distances[] = {3, 5, 7, 9, 11, 13, 15, 17};
  uint32_t d = distances[pick(8)];
  uint32_t w = 2 * (1 + pick(17));
  uint32_t basis = pick(3);
  uint32_t streams = d > 9 ? 0 : pick(4);
  uint32_t corr = basis == 2 ? pick(2) : 0;
  uint32_t set = d | (w << 8) | (basis << 16) | (pick(2) << 20) | (pick(2) << 21) |
                 (corr << 22) | (pick(2) << 23) | (streams << 24) | (pick(2) << 28);
  // Sometimes keep the active format so that the set needs an entry at once,
  // and sometimes repeat the newest or the pending set exactly.
  uint32_t active = m_.table[m_.epoch];
  if (uniform() < 0.4) set = (set & ~kFormatFields) | (active & kFormatFields);
  double repeat = uniform();
  if (repeat < 0.1) set = active;
  else if (repeat < 0.15) set = m_.pending;
  // Noise in unused bits must be ignored.
  if (uniform() < 0.3) set |= rng_() & ~kConfigFields;
  // Sometimes break a rule.
  if (uniform() < 0.2) {
    switch (pick(8)) {
      case 0: set = (set & ~0x1fu) | (2 * pick(9)); break;             // even distance
      case 1: set = (set & ~0x1fu) | (19 + 2 * pick(6)); break;        // distance above 17
      case 2: set = (set & ~0x1fu) | 1; break;                         // distance 1
      case 3: set = (set & ~(0x3fu << 8)) | ((1 + 2 * pick(32)) << 8); break;  // odd window
      case 4: set = (set & ~(0x3fu << 8)) | ((pick(2) ? 0 : 36 + 2 * pick(14)) << 8); break;
      case 5:
      case 6: set = (set & ~(3u << 16)) | (pick(2) << 16) | kCorr; break;  // one basis, CORR
      default: set = (set & ~(3u << 16)) | (3u << 16); break;          // basis 3
    }
  }
  return set;
}

// Mostly valid weights, sometimes those of the newest epoch or the pending
// set, sometimes one field out of range
uint32_t Bench::random_weights() {
  uint32_t staged = 0;
  for (int f = 0; f < 8; ++f) staged |= (1u + pick(7)) << (4 * f);
  double choice = uniform();
  if (choice < 0.25) staged = staged_of(m_.weights[m_.epoch]);
  else if (choice < 0.35) staged = staged_of(m_.pending_weights);
  else if (choice < 0.45) staged = kWeightsReset;
  if (uniform() < 0.15) {
    static const uint32_t bad[] = {0, 8, 9, 12, 15};
    int f = pick(8);
    staged = (staged & ~(15u << (4 * f))) | (bad[pick(5)] << (4 * f));
  }
  return staged;
}

// A first beat in every cycle, opening a pending set as ingest would
void Bench::packets(int cycles) {
  double p_start = p_start_;
  bool open_when_pending = open_when_pending_;
  p_start_ = 1.0;
  open_when_pending_ = true;
  for (int i = 0; i < cycles; ++i) step();
  p_start_ = p_start;
  open_when_pending_ = open_when_pending;
}

void Bench::drive() {
  // Write channels, address and data in either order
  if (!aw_valid_ && !w_valid_ && aw_taken_.size() == w_taken_.size() && !write_queue_.empty() &&
      aw_delay_ == 0 && w_delay_ == 0) {
    Write next = write_queue_.front();
    write_queue_.pop_front();
    aw_ = next;
    w_ = next;
    aw_delay_ = 1 + pick(3);
    w_delay_ = 1 + pick(3);
  }
  if (first_after_reset_) {
    aw_delay_ = w_delay_ = 1;
    if (!read_queue_.empty()) {
      ar_valid_ = true;
      ar_addr_ = read_queue_.front();
      read_queue_.pop_front();
    }
  }
  if (aw_delay_ > 0 && --aw_delay_ == 0) aw_valid_ = true;
  if (w_delay_ > 0 && --w_delay_ == 0) w_valid_ = true;
  top_->s_axil_awvalid = aw_valid_;
  top_->s_axil_awaddr = aw_valid_ ? aw_.addr : rng_() & 0xfff;
  top_->s_axil_wvalid = w_valid_;
  top_->s_axil_wdata = w_valid_ ? w_.data : rng_();
  top_->s_axil_wstrb = w_valid_ ? w_.strobes : pick(16);
  bready_ = uniform() < p_ready_;
  top_->s_axil_bready = bready_;

  if (!ar_valid_ && !read_queue_.empty() && uniform() < 0.7) {
    ar_valid_ = true;
    ar_addr_ = read_queue_.front();
    read_queue_.pop_front();
  }
  top_->s_axil_arvalid = ar_valid_;
  top_->s_axil_araddr = ar_valid_ ? ar_addr_ : rng_() & 0xfff;
  rready_ = uniform() < p_ready_;
  top_->s_axil_rready = rready_;

  // Unit stand-ins
  ev_ = Events();
  ev_.overflow = uniform() < p_event_;
  ev_.framing = uniform() < p_event_;
  ev_.window = uniform() < p_event_;
  ev_.cycles = uniform() < 0.05 ? 0xfffffff0u + pick(16) : pick(3000);
  ev_.grow = uniform() < p_event_;
  ev_.cluster = uniform() < p_event_;
  // Epoch use as the top would show it. A started packet holds its entry from
  // the next cycle. While a set without a format change is pending no packet
  // starts without opening it, so no entry becomes used and the set keeps the
  // free entry it was accepted for.
  bool in_place = m_.pend_valid && !m_.pend_format;
  if (carry_use_ && carried_ >= 0) in_use_ |= 1u << carried_;
  if (uniform() < p_in_use_change_) {
    uint32_t use = rng_() & 15;
    if (uniform() < 0.3) use = 15 & ~(uniform() < 0.5 ? 0u : 1u << pick(4));
    in_use_ = in_place ? in_use_ & use : use;
  }
  bool some_free = (in_use_ & 15) != 15;
  // Aim some openings at the cycle in which a held write takes effect. An
  // in-place set opens regardless of epoch use, as at ingest, and a format
  // switch waits for a free entry.
  bool write_due = !aw_taken_.empty() && !w_taken_.empty() && !top_->s_axil_bvalid;
  bool may_open = m_.pend_valid && (!m_.pend_format || some_free);
  if (open_at_write_) ev_.epoch_open = may_open && write_due;
  else if (open_when_pending_) ev_.epoch_open = may_open;
  else ev_.epoch_open = may_open && uniform() < (write_due ? 10 * p_switch_ : p_switch_);
  if (ev_.epoch_open) {
    ev_.packet_start = true;
  } else if (!in_place) {
    if (start_at_write_) ev_.packet_start = write_due;
    else ev_.packet_start = uniform() < (write_due ? 10 * p_start_ : p_start_);
  }
  if (uniform() < 0.1) observables_ = rng_() & 0xff;
  if (uniform() < 0.1) stagger_ = rng_() & 0xffffff;
  if (uniform() < 0.1) busy_ = !busy_;
  ev_.leak = leak_at_write_ ? write_due : uniform() < (p_leak_ < 0 ? p_event_ : p_leak_);

  top_->drop_overflow = ev_.overflow;
  top_->drop_framing = ev_.framing;
  top_->stat_window = ev_.window;
  top_->stat_decode_cycles = ev_.cycles;
  top_->stat_grow_step = ev_.grow;
  top_->stat_cluster = ev_.cluster;
  top_->leak_round = ev_.leak;
  top_->epoch_open = ev_.epoch_open;
  top_->packet_start = ev_.packet_start;
  top_->epoch_in_use = in_use_;
  top_->observables = observables_;
  top_->stagger_k = stagger_;
  top_->busy = busy_;
  top_->epoch_sel = epoch_sel_ >= 0 ? epoch_sel_ : pick(4);
  top_->frame_rd_data = frame_data_;
}

void Bench::check_outputs() {
  uint32_t active = m_.table[m_.epoch];
  CHECK(top_->fmt_distance == (uint32_t)distance_of(active) &&
            top_->fmt_erasure == erasure_of(active) && top_->fmt_leak == leak_of(active) &&
            top_->fmt_streams == (uint32_t)streams_of(active) && top_->fmt_epoch == (uint32_t)m_.epoch,
        "format outputs %d %d %d epoch %d, expected %d %d %d epoch %d", top_->fmt_distance,
        top_->fmt_erasure, top_->fmt_streams, top_->fmt_epoch, distance_of(active),
        erasure_of(active), streams_of(active), m_.epoch);
  CHECK(top_->newest_window == (uint32_t)window_of(active), "newest_window %d, expected %d",
        top_->newest_window, window_of(active));
  CHECK(top_->pend_valid == m_.pend_valid, "pend_valid %d, expected %d", top_->pend_valid,
        m_.pend_valid);
  if (m_.pend_valid) {
    CHECK(top_->pend_format == m_.pend_format, "pend_format %d, expected %d", top_->pend_format,
          m_.pend_format);
    CHECK(top_->pend_distance == (uint32_t)distance_of(m_.pending) &&
              top_->pend_erasure == erasure_of(m_.pending) &&
              top_->pend_leak == leak_of(m_.pending) &&
              top_->pend_streams == (uint32_t)streams_of(m_.pending),
          "pending set outputs");
  }
  int entry = free_entry(in_use_, m_.epoch);
  CHECK(top_->epoch_free == (entry >= 0), "epoch_free %d with 0x%x in use", top_->epoch_free,
        in_use_);
  if (entry >= 0) {
    CHECK(top_->epoch_next == (uint32_t)entry, "epoch_next %d, expected %d (newest %d, 0x%x in use)",
          top_->epoch_next, entry, m_.epoch, in_use_);
  }
  uint32_t sel = m_.table[top_->epoch_sel];
  CHECK(top_->epoch_distance == (uint32_t)distance_of(sel) &&
            top_->epoch_window == (uint32_t)window_of(sel) &&
            top_->epoch_basis == (uint32_t)basis_of(sel) &&
            top_->epoch_codecap == ((sel >> 20) & 1) && top_->epoch_erasure == erasure_of(sel) &&
            top_->epoch_logical == ((sel >> 28) & 1) && top_->epoch_corr == corr_of(sel) &&
            top_->epoch_leak == leak_of(sel),
        "epoch %d table entry", top_->epoch_sel);
  CHECK(top_->epoch_weights == m_.weights[top_->epoch_sel],
        "epoch %d weights 0x%06x, expected 0x%06x", top_->epoch_sel, top_->epoch_weights,
        m_.weights[top_->epoch_sel]);
  CHECK(top_->round_period == (m_.period ? m_.period : 1), "round_period %u, expected %u",
        top_->round_period, m_.period ? m_.period : 1);
  CHECK(top_->frame_rd_stream == (uint32_t)m_.sel_stream &&
            top_->frame_rd_pauli == (uint32_t)m_.sel_pauli &&
            top_->frame_rd_word == (uint32_t)m_.sel_word,
        "frame selection outputs");
  CHECK(top_->irq == ((m_.sticky & m_.mask) != 0), "irq %d, sticky %x mask %x", top_->irq,
        m_.sticky, m_.mask);
  CHECK(top_->s_axil_bresp == 0 && top_->s_axil_rresp == 0, "response not OKAY");
}

void Bench::step() {
  drive();
  top_->clk = 0;
  top_->eval();
  check_outputs();
  if (first_after_reset_) {
    first_after_reset_ = false;
    CHECK(aw_valid_ && w_valid_ && ar_valid_, "no transfer offered after reset");
    CHECK(top_->s_axil_arready && top_->s_axil_awready && top_->s_axil_wready,
          "not ready in the first cycle after reset");
  }

  // Handshakes at the coming edge
  bool b_before = top_->s_axil_bvalid;
  if (aw_valid_ && top_->s_axil_awready) {
    aw_taken_.push_back(aw_.addr);
    aw_valid_ = false;
  }
  if (w_valid_ && top_->s_axil_wready) {
    w_taken_.push_back(w_);
    w_valid_ = false;
  }
  if (top_->s_axil_bvalid && bready_) writes_done_++;
  if (ar_valid_ && top_->s_axil_arready) {
    expected_reads_.push_back(expected_read(ar_addr_));
    read_addrs_.push_back(ar_addr_);
    ar_valid_ = false;
  }
  if (top_->s_axil_rvalid && rready_) {
    CHECK(!expected_reads_.empty(), "read data without a read");
    if (!expected_reads_.empty()) {
      CHECK(top_->s_axil_rdata == expected_reads_.front(), "read 0x%03x: 0x%08x, expected 0x%08x",
            read_addrs_.front(), top_->s_axil_rdata, expected_reads_.front());
      expected_reads_.pop_front();
      read_addrs_.pop_front();
      reads_done_++;
    }
  }
  int sel_stream = top_->frame_rd_stream, sel_pauli = top_->frame_rd_pauli,
      sel_word = top_->frame_rd_word;
  int model_stream = m_.sel_stream, model_pauli = m_.sel_pauli, model_word = m_.sel_word;

  top_->clk = 1;
  top_->eval();
  ++cycle;

  // The write took effect at this edge when the response appears now.
  bool executed = !b_before && top_->s_axil_bvalid;
  uint32_t addr = 0, data = 0, strobes = 0;
  if (executed) {
    CHECK(!aw_taken_.empty() && !w_taken_.empty(), "response without an accepted write");
    if (!aw_taken_.empty() && !w_taken_.empty()) {
      addr = aw_taken_.front();
      data = w_taken_.front().data;
      strobes = w_taken_.front().strobes;
      aw_taken_.pop_front();
      w_taken_.pop_front();
    }
    pair_wait_ = 0;
  } else if (!aw_taken_.empty() && !w_taken_.empty() && !b_before) {
    CHECK(++pair_wait_ < 3, "accepted write not applied");
  }
  apply(executed, addr, data, strobes);
  carried_ = ev_.packet_start ? m_.epoch : -1;

  // Frame port stand-in: data one cycle after the selection
  frame_data_ = frame_word(sel_stream, sel_pauli, sel_word);
  model_prev_stream_ = model_stream;
  model_prev_pauli_ = model_pauli;
  model_prev_word_ = model_word;
}

void Bench::reset(int cycles, bool check_first) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; ++i) {
    drive();
    top_->s_axil_awvalid = 1;
    top_->s_axil_wvalid = 1;
    top_->s_axil_arvalid = 1;
    top_->clk = 0;
    top_->eval();
    if (i > 0 || check_first) {
      CHECK(!top_->s_axil_awready && !top_->s_axil_wready && !top_->s_axil_arready &&
                !top_->s_axil_bvalid && !top_->s_axil_rvalid && !top_->irq,
            "port active in reset");
    }
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }
  top_->rst_n = 1;
  m_ = Model();
  write_queue_.clear();
  read_queue_.clear();
  aw_valid_ = w_valid_ = ar_valid_ = false;
  aw_delay_ = w_delay_ = 0;
  aw_taken_.clear();
  w_taken_.clear();
  expected_reads_.clear();
  read_addrs_.clear();
  pair_wait_ = 0;
  in_use_ = 0;
  carried_ = -1;
  model_prev_stream_ = model_prev_pauli_ = model_prev_word_ = 0;
}

void Bench::idle_until_quiet() {
  uint64_t start = cycle;
  while (!write_queue_.empty() || !read_queue_.empty() || aw_valid_ || w_valid_ || ar_valid_ ||
         aw_delay_ || w_delay_ || !aw_taken_.empty() || !expected_reads_.empty() ||
         top_->s_axil_bvalid) {
    if (cycle - start > kWatchdog) {
      CHECK(false, "watchdog");
      return;
    }
    step();
  }
}

void Bench::leak_tests(const uint32_t* all_registers, int count) {
  reset(3, true);
  p_event_ = 0.0;
  p_switch_ = 0.0;
  p_in_use_change_ = 0.0;
  p_start_ = 0.0;
  p_leak_ = 0.0;
  open_when_pending_ = false;
  open_at_write_ = false;
  start_at_write_ = false;
  carry_use_ = false;
  in_use_ = 0;

  // LEAK alone is a format change: CONFIG shows it at once, ACTIVE and
  // fmt_leak only from the format switch, and first beats that do not
  // switch leave the whole set pending
  const uint32_t leak_reset = kConfigReset | kLeak;
  write(kConfig, leak_reset);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pend_format && m_.pending == leak_reset && m_.config == leak_reset &&
            m_.epoch == 0,
        "LEAK alone not a pending format switch");
  p_start_ = 1.0;
  for (int i = 0; i < 20; ++i) step();
  p_start_ = 0.0;
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.epoch == 0 && !top_->fmt_leak && top_->pend_leak,
        "LEAK set left its pending state without a format switch");

  // LEAK with window, CORR and LOGICAL replaces it and switches as one set
  const uint32_t leak_mixed = 0x10021411 | kLeak | kCorr;
  write(kConfig, leak_mixed);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pend_format && m_.pending == leak_mixed && m_.epoch == 0,
        "LEAK with other fields not pending whole");
  packets(1);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.epoch == 1 && m_.table[1] == leak_mixed && !m_.pend_valid && top_->fmt_leak,
        "LEAK set not opened at the format switch");

  // With LEAK on, a window change keeps LEAK and opens in place
  const uint32_t leak_window22 = (leak_mixed & ~(0x3fu << 8)) | (22u << 8);
  write(kConfig, leak_window22);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.pend_valid && !m_.pend_format, "window change under LEAK taken as a format change");
  packets(1);
  CHECK(m_.epoch == 2 && m_.table[2] == leak_window22 && top_->fmt_leak,
        "window change under LEAK not opened in place");

  // LEAK off beside erasure and distance 9, then LEAK and erasure together
  // with four streams
  const uint32_t erasure9 = 0x00221209, leak_erasure9 = 0x03221209 | kLeak;
  for (uint32_t set : {erasure9, leak_erasure9}) {
    write(kConfig, set);
    for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
    idle_until_quiet();
    CHECK(m_.pend_valid && m_.pend_format && m_.pending == set, "set 0x%08x not a pending switch",
          set);
    packets(1);
  }
  read(kActive);
  idle_until_quiet();
  CHECK(m_.epoch == 0 && m_.table[3] == erasure9 && m_.table[0] == leak_erasure9,
        "LEAK and erasure switches not opened in entries 3 and 0");
  for (int entry = 0; entry < 4; ++entry) {
    epoch_sel_ = entry;
    step();
    CHECK(top_->epoch_leak == (entry != 3), "epoch_leak %d for entry %d", top_->epoch_leak, entry);
  }
  epoch_sel_ = -1;

  // A LEAK change is never refused for a full table: it waits while every
  // entry is in use and opens once one is free
  int full = full_;
  in_use_ = 0xf;
  write(kIrqMask, 8);
  write(kConfig, leak_erasure9 & ~kLeak);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  packets(6);
  CHECK(full_ == full && !(m_.sticky & 8) && m_.pend_valid && m_.pend_format && m_.epoch == 0,
        "LEAK change with every entry in use: %d refused, pending %d", full_ - full,
        m_.pend_valid);
  in_use_ = 0x1;
  packets(1);
  CHECK(m_.epoch == 1 && m_.table[1] == (leak_erasure9 & ~kLeak) && !top_->fmt_leak,
        "LEAK change not opened once an entry was free");
  in_use_ = 0;

  // A write that takes effect as a pending set opens is checked against that
  // set, so differing from it in LEAK alone is still a format change
  const uint32_t erasure9_4 = leak_erasure9 & ~kLeak;
  write(kConfig, leak_erasure9);
  idle_until_quiet();
  open_at_write_ = true;
  write(kConfig, erasure9_4);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  open_at_write_ = false;
  CHECK(m_.epoch == 2 && m_.table[2] == leak_erasure9 && m_.pend_valid && m_.pend_format &&
            m_.pending == erasure9_4,
        "LEAK off written as LEAK opened: pending %d, format %d", m_.pend_valid, m_.pend_format);
  packets(1);
  CHECK(m_.epoch == 3 && !top_->fmt_leak, "LEAK off after the opening not switched");

  // LEAK adds no refusal: every combination the rules allow is taken with
  // LEAK on, and each refused set stays refused with it
  int refused = refused_, combinations = 0;
  for (uint32_t d = 3; d <= 17; d += 2) {
    for (uint32_t w : {2u, 18u, 34u}) {
      for (uint32_t basis_corr = 0; basis_corr < 4; ++basis_corr) {
        for (uint32_t flags = 0; flags < 8; ++flags) {
          for (uint32_t streams = 0; streams < (d > 9 ? 1u : 4u); ++streams) {
            uint32_t set = d | (w << 8) | ((basis_corr == 3 ? 2 : basis_corr) << 16) |
                           ((flags & 1) << 20) | ((flags >> 1 & 1) << 21) |
                           (basis_corr == 3 ? kCorr : 0) | kLeak | (streams << 24) |
                           ((flags >> 2 & 1) << 28);
            write(kConfig, set);
            read(kConfig);
            if (++combinations % 8 == 0) {
              idle_until_quiet();
              CHECK(m_.config == set, "set 0x%08x with LEAK not taken", set);
              packets(1);
            }
          }
        }
      }
    }
  }
  idle_until_quiet();
  CHECK(combinations == 1920 && refused_ == refused, "%d of %d sets with LEAK refused",
        refused_ - refused, combinations);
  write(kIrqMask, 4);
  for (uint32_t set : {0x00022210u, 0x00032211u, 0x00402211u, 0x00432211u, 0x0302120bu}) {
    write(kConfig, set | kLeak);
    for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
    write(kStatus, 4);
  }
  idle_until_quiet();
  CHECK(refused_ == refused + 5, "%d of 5 invalid sets with LEAK refused", refused_ - refused);

  // LEAK_ROUNDS counts every pulse
  reset(3, true);
  for (int i = 0; i < count; ++i) read(all_registers[i]);
  idle_until_quiet();
  p_leak_ = 1.0;
  for (int i = 0; i < 37; ++i) step();
  p_leak_ = 0.0;
  read(kLeakRounds);
  idle_until_quiet();
  CHECK(m_.leak_rounds == 37, "model LEAK_ROUNDS %u after 37 pulses", m_.leak_rounds);
  p_leak_ = 0.3;
  for (int i = 0; i < 40; ++i) read(kLeakRounds);
  idle_until_quiet();
  p_leak_ = 0.0;

  // A clear in the cycle of a pulse wins, a CTRL write without byte 0 or a
  // write to LEAK_ROUNDS clears nothing
  int clears = leak_clears_;
  leak_at_write_ = true;
  write(kCtrl, 1);
  read(kLeakRounds);
  idle_until_quiet();
  CHECK(leak_clears_ == clears + 1 && m_.leak_rounds == 0, "pulse counted beside a clear");
  write(kCtrl, 0xffffffff, 0xe);
  write(kLeakRounds, 0);
  read(kLeakRounds);
  idle_until_quiet();
  leak_at_write_ = false;
  CHECK(m_.leak_rounds == 2, "model LEAK_ROUNDS %u after two writes that clear nothing",
        m_.leak_rounds);
  step();
  leak_at_write_ = true;
  write(kCtrl, 1);
  idle_until_quiet();
  leak_at_write_ = false;
  p_leak_ = 1.0;
  step();
  p_leak_ = 0.0;
  read(kLeakRounds);
  idle_until_quiet();
  CHECK(m_.leak_rounds == 1, "pulse after a clear not counted");

  // Reset clears it
  p_leak_ = 1.0;
  for (int i = 0; i < 5; ++i) step();
  reset(2, true);
  p_leak_ = 0.0;
  read(kLeakRounds);
  idle_until_quiet();

  // Wrap: the count is deposited three below 2^32, which no pulse could reach
  // in test time. The checker's step rule is off for the one edge the deposit
  // jumps over and on again for the pulses that wrap it.
  top_->rootp->kuf_csr__DOT__leak_rounds_reg = 0xfffffffdu;
  m_.leak_rounds = 0xfffffffdu;
  top_->contextp()->assertOn(false);
  step();
  top_->contextp()->assertOn(true);
  read(kLeakRounds);
  idle_until_quiet();
  p_leak_ = 1.0;
  for (int i = 0; i < 6; ++i) {
    read(kLeakRounds);
    idle_until_quiet();
  }
  p_leak_ = 0.0;
  read(kLeakRounds);
  idle_until_quiet();
  CHECK(m_.leak_rounds < 0x100, "model LEAK_ROUNDS 0x%08x did not wrap", m_.leak_rounds);
  p_leak_ = -1.0;
}

int Bench::run() {
  static const uint32_t all_registers[] = {kId,       kVersion,   kCtrl,      kStatus,
                                           kIrqMask,  kConfig,    kActive,    kRoundPeriod,
                                           kWindows,  kClusters,  kGrowSteps, kDropOvf,
                                           kDropFrame, kWorstCyc, kWorstWin,  kObservables,
                                           kStagger,  kFrameSel,  kFrameData, 0x04c,
                                           kLeakRounds, 0xffc,    0x001,      0x016};
  reset(4, true);

  // Reset values, with no events and no epoch in use
  p_event_ = 0.0;
  p_switch_ = 0.0;
  p_in_use_change_ = 0.0;
  for (uint32_t addr : all_registers) read(addr);
  idle_until_quiet();

  // Every refused configuration leaves CONFIG and ACTIVE alone
  static const uint32_t refused[] = {
      0x00022210,  // distance 16
      0x00022201,  // distance 1
      0x00022213,  // distance 19
      0x00022200,  // distance 0
      0x00022111,  // window 33
      0x00020011,  // window 0
      0x00020111,  // window 1
      0x00022411,  // window 36
      0x00032211,  // basis 3
      0x01022211,  // two streams at distance 17
      0x0302120b,  // four streams at distance 11
  };
  write(kIrqMask, 4);
  for (uint32_t set : refused) {
    write(kConfig, set);
    read(kConfig);
    read(kActive);
    read(kStatus);
    write(kStatus, 4);
    read(kStatus);
  }
  idle_until_quiet();
  CHECK(refused_ == 11, "%d refusals counted by the model", refused_);

  // Accepted edge cases: window 2 and 34, four streams at distance 9
  write(kConfig, 0x03020209);
  write(kConfig, 0x00002211);
  write(kConfig, 0x10102203);
  for (uint32_t addr : {kConfig, kActive, kStatus}) read(addr);
  idle_until_quiet();

  // Byte and half-word writes change only their strobed bytes
  write(kRoundPeriod, 0x00001234);
  write(kRoundPeriod, 0xffffab99, 0x2);
  write(kFrameSel, 0x00002105);
  write(kFrameSel, 0x0000000a, 0x1);
  write(kIrqMask, 0x00000007);
  write(kIrqMask, 0x00000000, 0xe);
  write(kConfig, 0x00020211);
  write(kConfig, 0x00000c00, 0x2);
  for (uint32_t addr : {kRoundPeriod, kFrameSel, kIrqMask, kConfig}) read(addr);
  idle_until_quiet();
  CHECK(m_.period == 0xab34, "model period 0x%x after a byte write", m_.period);
  CHECK(m_.sel_word == 10 && m_.sel_pauli == 1 && m_.sel_stream == 2,
        "model frame selection after a byte write");
  CHECK(m_.mask == 7, "model interrupt mask 0x%x after a write without byte 0", m_.mask);
  CHECK(m_.config == 0x00020c11, "model CONFIG 0x%08x after a byte write", m_.config);

  // Write-one-to-clear and the counter clear act on strobed bytes only
  p_event_ = 0.0;
  write(kConfig, 0x00022210);
  write(kStatus, 0x00000007, 0xe);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.sticky == 4, "model sticky flags 0x%x after a clear without byte 0", m_.sticky);
  write(kStatus, 0x00000007, 0x1);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.sticky == 0, "model sticky flags 0x%x after the clears", m_.sticky);
  p_event_ = 0.1;
  for (int i = 0; i < 40; ++i) step();
  p_event_ = 0.0;
  uint32_t windows = m_.windows;
  write(kCtrl, 0xffffffff, 0xe);
  read(kWindows);
  idle_until_quiet();
  CHECK(windows > 0 && m_.windows == windows, "counters cleared by a CTRL write without byte 0");
  write(kCtrl, 0x00000001, 0x1);
  read(kWindows);
  idle_until_quiet();
  CHECK(m_.windows == 0, "counters kept by a CTRL byte-0 write");

  // Epoch rule, directed, from reset
  reset(3, true);
  p_event_ = 0.0;
  const uint32_t window24 = 0x00021811, window22 = 0x00021611, window20 = 0x00021411;
  const uint32_t distance9 = 0x00021209;
  int cancels = cancels_, full = full_, with_write = opens_with_write_;

  // A set without a format change pends, and the newest set cancels it
  write(kConfig, window24);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && !m_.pend_format && m_.pending == window24 && m_.epoch == 0,
        "set without a format change not pending");
  write(kConfig, kConfigReset);
  for (uint32_t addr : {kStatus, kConfig}) read(addr);
  idle_until_quiet();
  CHECK(!m_.pend_valid && m_.config == kConfigReset && cancels_ == cancels + 1,
        "the newest set did not cancel");

  // Every entry in use: a set that needs one is refused and changes nothing,
  // a format change still pends and survives a later refusal
  in_use_ = 0xf;
  write(kIrqMask, 8);
  write(kConfig, window20);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(full_ == full + 1 && !m_.pend_valid && m_.config == kConfigReset && (m_.sticky & 8),
        "set not refused for a full table");
  write(kConfig, distance9);
  read(kStatus);
  idle_until_quiet();
  CHECK(full_ == full + 1 && m_.pend_valid && m_.pend_format && m_.pending == distance9,
        "format change refused for a full table");
  write(kConfig, window20);
  for (uint32_t addr : {kStatus, kConfig}) read(addr);
  idle_until_quiet();
  CHECK(full_ == full + 2 && m_.pend_valid && m_.pending == distance9 && m_.config == distance9,
        "a refusal changed the pending format set");
  write(kStatus, 8);
  read(kStatus);
  write(kConfig, kConfigReset);
  read(kStatus);
  idle_until_quiet();
  CHECK(!(m_.sticky & 8) && !m_.pend_valid, "EPOCH_FULL not cleared or format set not cancelled");

  // Openings in the cycle a write takes effect: the packet opens the set as it
  // was, and the write is checked against the epoch just opened
  in_use_ = 0;
  write(kConfig, window24);
  idle_until_quiet();
  open_at_write_ = true;
  write(kConfig, window22);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(opens_with_write_ == with_write + 1 && m_.epoch == 1 && m_.table[1] == window24 &&
            m_.pend_valid && m_.pending == window22,
        "write in the opening cycle: epoch %d, pending %d 0x%08x", m_.epoch, m_.pend_valid,
        m_.pending);
  write(kConfig, window22);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(opens_with_write_ == with_write + 2 && m_.epoch == 2 && m_.table[2] == window22 &&
            !m_.pend_valid && m_.config == window22,
        "the set being opened, written in that cycle, did not cancel");
  // The opening packet holds the entry it opens (3), so with entries 0 to 2
  // in use the write finds none free
  open_at_write_ = false;
  write(kConfig, window20);
  idle_until_quiet();
  in_use_ = 0x7;
  open_at_write_ = true;
  write(kConfig, window24);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(opens_with_write_ == with_write + 3 && m_.epoch == 3 && m_.table[3] == window20 &&
            !m_.pend_valid && m_.config == window20 && full_ == full + 3,
        "write in the opening cycle not refused with the opened entry taken");
  open_at_write_ = false;
  in_use_ = 0;

  // The example of an old epoch held by one stream: a buffered round keeps
  // entry 0 while epochs 1 to 3 open in entries 1 to 3 and drain. The entry
  // after the newest is then entry 0, in use, yet the next set without a
  // format change is accepted and opens in entry 1.
  const uint32_t window18 = 0x00021211, window16 = 0x00021011, window14 = 0x00020e11;
  reset(3, true);
  full = full_;
  in_use_ = 0x1;
  open_when_pending_ = true;
  for (uint32_t set : {window24, window22, window20}) {
    write(kConfig, set);
    idle_until_quiet();
    for (int i = 0; i < 3; ++i) step();
  }
  CHECK(m_.epoch == 3 && m_.table[1] == window24 && m_.table[3] == window20 && full_ == full,
        "epochs 1 to 3 not opened in entries 1 to 3: newest %d", m_.epoch);
  write(kIrqMask, 8);
  write(kConfig, window18);
  idle_until_quiet();
  for (int i = 0; i < 3; ++i) step();
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(full_ == full && !(m_.sticky & 8) && m_.epoch == 1 && m_.table[1] == window18 &&
            m_.table[0] == kConfigReset,
        "set with entry 0 held and entries 1 to 3 free: refused %d, newest %d", full_ - full,
        m_.epoch);

  // Entries 0 and 2 held and the newest (1) carried: entry 3 is the only
  // free one. The newest is taken last, once nothing carries it.
  in_use_ = 0x7;
  write(kConfig, window16);
  idle_until_quiet();
  for (int i = 0; i < 3; ++i) step();
  CHECK(full_ == full && m_.epoch == 3 && m_.table[3] == window16, "entry 3 not taken");
  write(kConfig, window14);
  idle_until_quiet();
  for (int i = 0; i < 3; ++i) step();
  CHECK(full_ == full && m_.epoch == 3 && m_.table[3] == window14,
        "the newest entry, carried by nothing, not reused");

  // Same state, but a first beat in the cycle of the write carries the newest,
  // so all four are in use and the set is refused
  open_when_pending_ = false;
  start_at_write_ = true;
  write(kConfig, window18);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(full_ == full + 1 && (m_.sticky & 8) && !m_.pend_valid && m_.config == window14,
        "set accepted although the first beat of its cycle took the last free entry");
  start_at_write_ = false;
  write(kConfig, window18);
  read(kStatus);
  idle_until_quiet();
  CHECK(full_ == full + 1 && m_.pend_valid && m_.pending == window18,
        "set refused without a first beat in its cycle");
  in_use_ = 0;

  // Correlation needs basis both. A refused CORR write changes nothing, also
  // when it comes as byte 2 alone over a set with basis both.
  reset(3, true);
  p_event_ = 0.0;
  in_use_ = 0;
  const uint32_t corr_both = kConfigReset | kCorr;
  const uint32_t corr_x = 0x00402211, corr_z = 0x00412211, corr_3 = 0x00432211;
  int refused_before = refused_, corr_refused = corr_refused_;
  write(kIrqMask, 4);
  for (uint32_t set : {corr_x, corr_z, corr_3}) {
    write(kConfig, set);
    for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
    write(kStatus, 4);
  }
  write(kConfig, 0x00400000, 0x4);
  for (uint32_t addr : {kStatus, kConfig}) read(addr);
  idle_until_quiet();
  CHECK(refused_ == refused_before + 4 && corr_refused_ == corr_refused + 3 && !m_.pend_valid &&
            m_.config == kConfigReset && m_.epoch == 0 && (m_.sticky & 4),
        "CORR with basis X, Z or 3: %d refused, pending %d, CONFIG 0x%08x", refused_ - refused_before,
        m_.pend_valid, m_.config);
  write(kStatus, 4);

  // CORR alone is no format field: the set pends in place, shows in CONFIG
  // at once and in ACTIVE and on the table port from the next packet
  write(kConfig, 0x00420000, 0x4);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && !m_.pend_format && m_.pending == corr_both && m_.config == corr_both &&
            m_.epoch == 0,
        "CORR set not pending: pending %d format %d 0x%08x", m_.pend_valid, m_.pend_format,
        m_.pending);
  packets(1);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.epoch == 1 && m_.table[1] == corr_both && !m_.pend_valid,
        "CORR set not opened at the next packet");
  for (int entry = 0; entry < 4; ++entry) {
    epoch_sel_ = entry;
    step();
    CHECK(top_->epoch_corr == (entry == 1), "epoch_corr %d for entry %d", top_->epoch_corr,
          entry);
  }
  epoch_sel_ = -1;

  // The newest set again opens nothing
  write(kConfig, corr_both);
  idle_until_quiet();
  packets(4);
  CHECK(m_.epoch == 1 && !m_.pend_valid, "the newest CORR set opened an epoch");

  // Clearing CORR needs an entry at once like a basis change: refused with
  // EPOCH_FULL while all four are in use, pending once one is free, kept
  // over a refused CORR write, then opened
  int full_before_corr = full_;
  in_use_ = 0xf;
  write(kIrqMask, 8);
  write(kConfig, kConfigReset);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(full_ == full_before_corr + 1 && (m_.sticky & 8) && !m_.pend_valid &&
            m_.config == corr_both,
        "CORR cleared with every entry in use not refused");
  in_use_ = 0;
  write(kStatus, 8);
  write(kConfig, kConfigReset);
  write(kConfig, corr_z);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && !m_.pend_format && m_.pending == kConfigReset &&
            m_.config == kConfigReset,
        "set without CORR not kept pending over a refused CORR write");
  packets(1);
  CHECK(m_.epoch == 2 && m_.table[2] == kConfigReset && m_.table[1] == corr_both,
        "set without CORR not opened in entry 2");
  for (int entry = 1; entry < 3; ++entry) {
    epoch_sel_ = entry;
    step();
    CHECK(top_->epoch_corr == (entry == 1), "epoch_corr %d for entry %d", top_->epoch_corr,
          entry);
  }
  epoch_sel_ = -1;

  // A pending CORR set is cancelled by the newest set written again, and CORR
  // beside a format change pends as a format switch
  write(kConfig, corr_both);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pending == corr_both, "CORR set not pending");
  write(kConfig, kConfigReset);
  read(kStatus);
  idle_until_quiet();
  packets(4);
  CHECK(!m_.pend_valid && m_.epoch == 2, "a pending CORR set not cancelled");
  const uint32_t corr_erasure9 = 0x00622209;
  write(kConfig, corr_erasure9);
  for (uint32_t addr : {kStatus, kConfig}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pend_format && m_.pending == corr_erasure9,
        "CORR with distance 9 and erasure not a pending format switch");
  packets(1);
  read(kActive);
  idle_until_quiet();
  CHECK(m_.epoch == 3 && m_.table[3] == corr_erasure9, "CORR format switch not opened");

  // Weights: reset value, and every bit stored and read back, strobes honoured
  reset(3, true);
  p_event_ = 0.0;
  in_use_ = 0;
  open_when_pending_ = false;
  start_at_write_ = false;
  read(kWeights);
  write(kWeights, 0xffffffff);
  read(kWeights);
  write(kWeights, 0x80000001);
  read(kWeights);
  write(kWeights, 0x12345678, 0x6);
  read(kWeights);
  for (uint32_t addr : {kConfig, kActive, kStatus}) read(addr);
  idle_until_quiet();
  CHECK(m_.staged == 0x80345601 && !m_.pend_valid && m_.epoch == 0,
        "model WEIGHTS 0x%08x after the writes", m_.staged);
  for (int i = 0; i < 6; ++i) {
    uint32_t value = rng_();
    write(kWeights, value);
    read(kWeights);
  }
  idle_until_quiet();

  // A field of 0, 8 or 15 in any position refuses the next CONFIG write,
  // which changes nothing, also while a set is pending
  const uint32_t weights_3 = 0x33333333;
  int weights_refused = weights_refused_;
  write(kIrqMask, 4);
  write(kWeights, weights_3);
  write(kConfig, window24);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pending == window24 && m_.pending_weights == set_weights(weights_3),
        "valid weights not taken into the pending set");
  for (int f = 0; f < 8; ++f) {
    for (uint32_t value : {0u, 8u, 15u}) {
      write(kWeights, (weights_3 & ~(15u << (4 * f))) | (value << (4 * f)));
      write(kConfig, f % 2 ? window20 : window22);
      for (uint32_t addr : {kStatus, kConfig, kActive, kWeights}) read(addr);
      write(kStatus, 4);
      read(kStatus);
    }
  }
  idle_until_quiet();
  CHECK(weights_refused_ == weights_refused + 24 && m_.pend_valid && m_.pending == window24 &&
            m_.pending_weights == set_weights(weights_3) && m_.config == window24,
        "%d of 24 sets with a bad field refused", weights_refused_ - weights_refused);
  packets(2);
  CHECK(m_.epoch == 1 && m_.table[1] == window24 && m_.weights[1] == set_weights(weights_3) &&
            !m_.pend_valid,
        "pending set with weights 3 not opened after the refusals");

  // A WEIGHTS write alone changes nothing used, however many packets follow
  write(kWeights, 0x77777777);
  for (uint32_t addr : {kStatus, kConfig, kActive, kWeights}) read(addr);
  idle_until_quiet();
  packets(8);
  CHECK(!m_.pend_valid && m_.epoch == 1 && m_.weights[1] == set_weights(weights_3),
        "a WEIGHTS write without CONFIG changed the epochs");

  // The same CONFIG with other weights opens an epoch at the next packet, and
  // the set equal to the newest, weights included, opens nothing
  int opens = weights_opens_;
  write(kConfig, window24);
  for (uint32_t addr : {kStatus, kConfig, kActive}) read(addr);
  idle_until_quiet();
  CHECK(m_.pend_valid && !m_.pend_format && m_.pending_weights == set_weights(0x77777777) &&
            m_.epoch == 1,
        "a weights change alone not pending");
  packets(1);
  CHECK(m_.epoch == 2 && m_.table[2] == window24 && m_.weights[2] == set_weights(0x77777777) &&
            weights_opens_ == opens + 1 && !m_.pend_valid,
        "a weights change alone did not open at the next packet");
  write(kConfig, window24);
  for (uint32_t addr : {kStatus, kConfig}) read(addr);
  idle_until_quiet();
  packets(4);
  CHECK(m_.epoch == 2 && !m_.pend_valid, "the newest set with its weights opened an epoch");
  // A pending weights change is cancelled by the newest set written again
  write(kWeights, 0x12345671);
  write(kConfig, window24);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.pend_valid, "weights 0x12345671 not pending");
  int weight_cancels = weights_cancels_;
  write(kWeights, 0x77777777);
  write(kConfig, window24);
  read(kStatus);
  idle_until_quiet();
  packets(4);
  CHECK(!m_.pend_valid && m_.epoch == 2 && weights_cancels_ == weight_cancels + 1,
        "the newest set did not cancel a pending weights change");
  // The same weights under another CONFIG differ from the newest set
  write(kConfig, window22);
  read(kStatus);
  idle_until_quiet();
  packets(1);
  CHECK(m_.epoch == 3 && m_.table[3] == window22 && m_.weights[3] == set_weights(0x77777777),
        "a CONFIG change with the staged weights unchanged did not open");

  // Write order CONFIG, packet, WEIGHTS, CONFIG: the first packet opens the
  // first CONFIG with the weights staged before it, the WEIGHTS write waits
  // for the second CONFIG, and the packet after that opens both
  reset(3, true);
  p_event_ = 0.0;
  write(kConfig, window20);
  idle_until_quiet();
  packets(1);
  CHECK(m_.epoch == 1 && m_.table[1] == window20 && m_.weights[1] == kUnitWeights,
        "CONFIG before the packet not opened with the staged weights");
  write(kWeights, 0x74777477);
  idle_until_quiet();
  packets(3);
  CHECK(m_.epoch == 1 && !m_.pend_valid, "WEIGHTS alone opened an epoch");
  write(kConfig, window20);
  idle_until_quiet();
  packets(1);
  CHECK(m_.epoch == 2 && m_.table[2] == window20 && m_.weights[2] == set_weights(0x74777477),
        "CONFIG after WEIGHTS did not open the weights");
  // CONFIG, WEIGHTS, packet: the packet sees the CONFIG with the weights
  // that were staged when it was written, never half of the later set
  write(kConfig, window18);
  write(kWeights, 0x11111111);
  idle_until_quiet();
  packets(1);
  CHECK(m_.epoch == 3 && m_.table[3] == window18 && m_.weights[3] == set_weights(0x74777477),
        "a WEIGHTS write after CONFIG reached the pending set");
  write(kConfig, window18);
  idle_until_quiet();
  packets(1);
  CHECK(m_.epoch == 0 && m_.table[0] == window18 && m_.weights[0] == set_weights(0x11111111),
        "weights 1 not opened in entry 0");
  for (uint32_t addr : {kStatus, kConfig, kActive, kWeights}) read(addr);
  idle_until_quiet();

  // Weights refused while every entry is in use take EPOCH_FULL, and bad
  // weights take BAD_CONFIG first
  int full_before = full_;
  in_use_ = 0xf;
  write(kWeights, 0x77777777);
  write(kConfig, window18);
  read(kStatus);
  write(kWeights, 0x77707777);
  write(kConfig, window18);
  read(kStatus);
  idle_until_quiet();
  CHECK(full_ == full_before + 1 && weights_refused_ == weights_refused + 25 && !m_.pend_valid &&
            (m_.sticky & 12) == 12,
        "weights change with every entry in use: %d full, %d refused", full_ - full_before,
        weights_refused_ - weights_refused);
  in_use_ = 0;
  write(kWeights, 0x77777777);
  write(kConfig, window18);
  write(kWeights, 0x11111111);
  read(kStatus);
  idle_until_quiet();
  CHECK(m_.pend_valid && m_.pending_weights == set_weights(0x77777777),
        "weights 7 not pending once an entry is free");
  write(kConfig, window18);
  read(kStatus);
  idle_until_quiet();
  packets(2);
  CHECK(!m_.pend_valid && m_.epoch == 0 && m_.weights[0] == set_weights(0x11111111),
        "the newest weights restaged did not cancel the pending set");

  leak_tests(all_registers, 24);

  // Random traffic with events, first beats and epoch openings
  p_event_ = 0.1;
  p_switch_ = 0.05;
  p_in_use_change_ = 0.05;
  p_start_ = 0.05;
  carry_use_ = true;
  static const uint32_t writable[] = {kCtrl,     kStatus, kIrqMask, kConfig, kRoundPeriod,
                                      kFrameSel, kId,     kWindows, kWeights, kWeights,
                                      kLeakRounds, 0x002};
  for (int phase = 0; phase < 3; ++phase) {
    for (int i = 0; i < 1500; ++i) {
      if (uniform() < 0.5) {
        uint32_t addr = writable[pick(12)];
        uint32_t data = rng_();
        if (addr == kConfig) data = uniform() < 0.25 ? m_.table[m_.epoch] : random_config();
        if (addr == kWeights) data = random_weights();
        if (addr == kCtrl) data = uniform() < 0.1 ? 1 : 0;
        if (addr == kStatus) data = rng_() & (uniform() < 0.5 ? 15 : 0xffffffff);
        if (addr == kRoundPeriod && uniform() < 0.2) data = 0;
        write(addr, data, uniform() < 0.3 ? pick(16) : 0xf);
      } else {
        read(all_registers[pick(24)]);
      }
    }
    idle_until_quiet();
    if (phase == 1) {
      // Reset in mid-traffic, then an access in the first cycle after reset
      for (int i = 0; i < 30; ++i) {
        write(kConfig, random_config());
        read(all_registers[pick(24)]);
      }
      for (int i = 0; i < 12; ++i) step();
      reset(3, true);
      read(kConfig);
      write(kIrqMask, 7);
      read(kIrqMask);
      first_after_reset_ = true;
      step();
      p_ready_ = 0.8;
      idle_until_quiet();
    }
  }
  std::printf("  %d writes, %d reads, %d invalid sets (%d for weights), %d refused for a full "
              "table, %d cancels, %d openings (%d format, %d weights only, %d with a write, %d "
              "past a used entry), %llu cycles\n",
              writes_done_, reads_done_, refused_, weights_refused_, full_, cancels_, opens_,
              format_opens_, weights_opens_, opens_with_write_, opens_skipping_,
              (unsigned long long)cycle);
  CHECK(opens_ > 5 && format_opens_ > 0 && opens_with_write_ > 3, "too few epoch openings");
  CHECK(full_ > 3 && cancels_ > 2, "too few refusals for a full table or cancels");
  CHECK(opens_skipping_ > 3, "only %d openings past a used entry", opens_skipping_);
  std::printf("  %d sets refused for CORR with one basis, %d openings that switch CORR\n",
              corr_refused_, corr_opens_);
  CHECK(corr_refused_ > 4 && corr_opens_ > 5, "too few CORR refusals (%d) or openings (%d)",
        corr_refused_, corr_opens_);
  std::printf("  %d openings that switch LEAK, %d counter clears beside a flagged round\n",
              leak_opens_, leak_clears_);
  CHECK(leak_opens_ > 5 && leak_clears_ > 0, "too few LEAK openings (%d) or clears (%d)",
        leak_opens_, leak_clears_);
  CHECK(weights_refused_ > 30 && weights_opens_ > 5 && weights_cancels_ > 1,
        "too few refusals (%d), openings (%d) or cancels (%d) for weights", weights_refused_,
        weights_opens_, weights_cancels_);
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint32_t seed = seed_argument(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vkuf_csr>(context.get());
  Bench bench(top.get(), seed);
  int result = bench.run();
  top->final();
#if VM_COVERAGE
  context->coveragep()->write(("coverage_csr_" + std::to_string(seed) + ".dat").c_str());
#endif
  if (result) {
    std::printf("test-csr seed %u: FAILED (%d failures)\n", seed, result);
    return 1;
  }
  std::printf("test-csr seed %u: PASSED\n", seed);
  return 0;
}
