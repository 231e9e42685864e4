// Ingest and syndrome buffer testbench with its own model of the input rules
#include "Vkuf_ingest_path.h"
#include "verilated.h"
#include "kuf_check.h"

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <algorithm>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace {

constexpr int kStreams = 4;
constexpr int kSlots = 64;
constexpr int kTiles = 144;
constexpr int kRowWords = 8;
constexpr int kWatchdog = 200000;
constexpr int kWriteBackBound = 9;  // cycles from the taken request to wb_done

using Row = std::array<uint32_t, kRowWords>;

uint64_t cycle = 0;
int failures = 0;

struct Format {
  int distance = 17;
  bool erasure = false;
  int streams = 0;  // count minus one
  bool leak = false;
  bool operator==(const Format& other) const {
    return distance == other.distance && erasure == other.erasure && streams == other.streams &&
           leak == other.leak;
  }
};

int section_bits(int d) { return (d * d - 1) / 2; }
int section_words(int d) { return (section_bits(d) + 63) / 64; }
int erasure_words(int d) { return (d * d + 63) / 64; }
int packet_words(const Format& f) {
  int d = f.distance;
  return 2 * section_words(d) + (f.erasure ? erasure_words(d) : 0) +
         (f.leak ? erasure_words(d) + 2 * section_words(d) : 0);
}
// First words of the leakage sections: data-qubit, X and Z measure-qubit flags
int leak_base(const Format& f) {
  return 2 * section_words(f.distance) + (f.erasure ? erasure_words(f.distance) : 0);
}
int measure_x_base(const Format& f) { return leak_base(f) + erasure_words(f.distance); }
int measure_z_base(const Format& f) { return measure_x_base(f) + section_words(f.distance); }
bool any(const std::vector<uint8_t>& bits) {
  return std::any_of(bits.begin(), bits.end(), [](uint8_t b) { return b != 0; });
}
bool is_large(int d) { return d > 9; }

void set_bit(Row& row, int bit, bool value) {
  if (value) row[bit / 32] |= 1u << (bit % 32);
  else row[bit / 32] &= ~(1u << (bit % 32));
}
bool get_bit(const Row& row, int bit) { return (row[bit / 32] >> (bit % 32)) & 1u; }

struct Packet {
  int stream = 0;
  bool final_round = false;
  Format format;  // format the packet was built for
  std::vector<uint8_t> x, z, e;  // raw bits in packet index order
  std::vector<uint8_t> leak, leak_x, leak_z;  // data and measure-qubit leakage flags
  std::vector<uint64_t> words;
};

// Expected result of one accepted round or dropped final packet, in order
struct Notice {
  bool mark = false;
  int stream = 0;
  bool eor = false;
  int epoch = 0;
  int slot = 0;
  bool large = false;
  bool leak_round = false;
  bool leak_format = false;
  std::vector<std::pair<int, Row>> rows;
};

struct Buffered {
  int slot = 0;
  bool large = false;
  std::vector<int> addresses;
  std::vector<Row> rows;  // the round's own rows, write-backs included
  int reads_outstanding = 0;
  bool wb_pending = false;
  bool reread = false;
  int switches_before = 0;  // format switches before the round
};

struct StreamModel {
  std::vector<uint8_t> ref_x, ref_z;
  std::vector<uint8_t> held;  // data-qubit flags of the last accepted round, valid with the reference
  bool ref_valid = false;
  bool dropped_flags[2] = {false, false};  // a dropped packet with data flags since: overflow, framing
  bool flags_before_reset = false;
  int used = 0;
  int wptr = 0;
  bool run_open = false;
  uint32_t seq = 0;
};

struct Scenario {
  std::string name;
  uint32_t seed = 1;
  Format format;
  int packets = 200;
  double p_final = 0.1;
  double p_final_pending = 0.1;  // while a set waits for the switch
  double p_short = 0.0;
  double p_long = 0.0;
  double p_bad_stream = 0.0;
  double p_tid_change = 0.0;
  double p_gap = 0.3;
  double p_release = 0.2;
  int hold_release_until = -1;  // no release until this many packets are sent
  bool full_load = false;
  double p_wb = 0.0;
  int reset_at_packet = -1;
  int switch_at_packet = -1;
  int switch_every = 0;
  Format switch_to;
  double p_epoch_busy = 0.0;
  // An old epoch held by a buffered round of stream 0 while stream 1 opens
  // epochs 1 to 3 and drains, then one more set without a format change
  bool reuse_example = false;
  // Register block writes taking effect in random cycles: a set without a
  // format change, a format change, or the newest set (a cancel)
  double p_set = 0.0;
  double p_format_set = 0.0;  // share of p_set
  double p_cancel = 0.0;      // share of p_set
  bool measure_rate = false;
  // Leakage flags: random formats may take LEAK, flag densities, share of
  // LEAK rounds without any flag, and of rounds with every measure qubit flagged
  bool random_leak = false;
  double p_leak_data = 0.03;
  double p_leak_measure = 0.03;
  double p_quiet = 0.3;
  double p_all_measure = 0.0;
  bool data_always = false;  // every flagged round has data-qubit flags
  double p_runt = 0.0;       // one-beat packets, dropped for framing
  int reset_between_at = -1;  // one-cycle reset between two rounds
  // Cases the scenario must meet
  bool want_held_drops = false;
  bool want_held_clears = false;
  bool want_or_terms = false;
  // Format sets offered in this order, one every switch_list_every packets.
  // While one is pending, releases wait until the runs have been closed for
  // switch_release_hold cycles, so rounds of the old format stay buffered.
  std::vector<Format> switch_list;
  int switch_list_every = 0;
  int switch_release_hold = 0;
  bool reread = false;  // every round's rows read once more just before its release
};

class Bench {
 public:
  Bench(Vkuf_ingest_path* top, const Scenario& sc) : top_(top), sc_(sc), rng_(sc.seed) {}

  int run();

 private:
  Vkuf_ingest_path* top_;
  Scenario sc_;
  std::mt19937 rng_;

  // Register block stand-in, with the window manager's share of epoch use
  Format active_;
  int epoch_ = 0;
  bool pend_valid_ = false;
  bool pend_format_ = false;
  Format pending_;
  bool epoch_free_ = true;
  int epoch_next_ = 1;
  uint32_t wm_use_ = 0;

  // Model
  std::array<StreamModel, kStreams> streams_;
  std::deque<Notice> expected_notices_;
  std::deque<int> expected_drops_;  // 0 overflow, 1 framing
  std::array<std::deque<Buffered>, kStreams> buffered_;
  std::map<int, Row> ram_;

  // Driver
  bool have_packet_ = false;
  Packet packet_;
  size_t beat_index_ = 0;
  bool packet_first_tid_ = true;
  int packets_started_ = 0;
  int packets_done_ = 0;
  bool tvalid_ = false;
  int tid_override_ = -1;
  int tid_change_beat_ = -1;
  Format beat_format_;
  int beat_epoch_ = 0;
  bool reset_done_ = false;
  int outcomes_[3] = {0, 0, 0};
  int marks_ = 0;
  int switches_ = 0;
  int format_opens_ = 0;
  int in_place_opens_ = 0;
  int in_place_opens_runs_open_ = 0;
  int sets_refused_ = 0;
  int cancels_ = 0;
  int sets_mid_packet_ = 0;
  int sets_at_first_beat_ = 0;
  bool first_beat_now_ = false;
  int pending_beats_ = 0;
  int reuse_epoch_ = -1;
  int reuse_writes_past_used_ = 0;
  int next_switch_ = 0;
  uint64_t busy_cycles_ = 0;
  bool pipeline_idle_ = true;  // no round or mark inside ingest, as seen before this cycle's notice

  // Layout switches: indexed by the layout switched to, 0 small and 1 large
  size_t switch_list_next_ = 0;
  int release_hold_left_ = -1;
  int buffer_wait_cycles_[2] = {0, 0};
  int layout_switches_[2] = {0, 0};
  int layout_switches_waited_[2] = {0, 0};
  int within_switches_buffered_[2] = {0, 0};
  int rereads_ = 0;
  int rereads_old_format_ = 0;  // rows of rounds buffered across a switch
  int format_switches_ = 0;
  int switch_waited_ = 0;

  // Leakage flag cases met
  int leak_pulses_ = 0;
  int leak_quiet_ = 0;
  int held_after_drop_[2] = {0, 0};
  int held_cleared_final_ = 0;
  int held_cleared_mark_ = 0;
  int held_cleared_reset_ = 0;
  int or_only_[3] = {0, 0, 0};  // stored bits set by the erasure, own or held term alone
  int all_measure_rounds_ = 0;
  int leak_rounds_accepted_ = 0;
  bool last_final_flagged_[kStreams] = {false, false, false, false};

  // Loader and write-back drivers
  struct Read {
    int address;
    bool check;
    int stream;
    int slot;
    bool own = false;  // compared with the round's own copy rather than the buffer image
    Row want{};
    bool old_format = false;
  };
  std::deque<Read> reads_;
  bool read_in_flight_ = false;
  Read read_current_{};
  bool br_valid_ = false;
  Read br_request_{};
  bool wb_valid_ = false;
  bool wb_waiting_ = false;
  int wb_stream_ = 0, wb_slot_ = 0, wb_basis_ = 0;
  bool wb_large_ = false, wb_none_ = false;
  std::array<uint32_t, 5> wb_toggle_{};
  int wb_issued_ = 0;
  int wb_done_count_ = 0;
  int wb_spill_count_ = 0;  // write-backs of basis rows holding erasure flags
  uint64_t wb_taken_cycle_ = 0;
  int wb_latency_max_ = 0;
  bool rel_valid_ = false;
  int rel_stream_ = 0, rel_count_ = 0;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng_); }

  void reset_model();
  void tick();
  void drive();
  void observe();
  Packet make_packet();
  void first_beat_format(Format& format, int& epoch, bool& opening, bool& blocked) const;
  bool runs_closed() const;
  int buffered_rounds() const;
  bool layout_change() const { return is_large(pending_.distance) != is_large(active_.distance); }
  void set_wm_use(bool busy);
  void update_epoch_free();
  void offer_set(const Format& f, uint32_t in_use);
  void register_write();
  void decide(bool final_round, int stream, bool length_ok);
  std::vector<std::pair<int, Row>> build_rows(int stream, int slot, const Packet& p,
                                              const Format& f);
  Format random_format();
  void apply_reset(int cycles, bool offer);
  void plan_release();
  void plan_write_back();
};

void Bench::reset_model() {
  for (auto& s : streams_) s = StreamModel();
  expected_notices_.clear();
  expected_drops_.clear();
  for (auto& b : buffered_) b.clear();
  reads_.clear();
  read_in_flight_ = false;
  br_valid_ = false;
  wb_valid_ = false;
  wb_waiting_ = false;
  rel_valid_ = false;
  active_ = sc_.format;
  epoch_ = 0;
  pipeline_idle_ = true;
  release_hold_left_ = -1;
  switch_waited_ = 0;
  pend_valid_ = false;
  pend_format_ = false;
  wm_use_ = sc_.reuse_example ? 1u : 0u;
  have_packet_ = false;
  tvalid_ = false;
}

bool Bench::runs_closed() const {
  for (const auto& s : streams_)
    if (s.run_open) return false;
  return true;
}

int Bench::buffered_rounds() const {
  int count = 0;
  for (const auto& s : streams_) count += s.used;
  return count;
}

// Format and epoch of a packet whose first beat is taken now. A set without
// a format change opens at once, a format change at the switch. The switch
// waits for a free epoch and an idle pipeline, and a switch between the small
// and the large row layout also for an empty buffer.
void Bench::first_beat_format(Format& format, int& epoch, bool& opening, bool& blocked) const {
  bool all_closed = runs_closed();
  bool ready = epoch_free_ && pipeline_idle_ && (!layout_change() || buffered_rounds() == 0);
  bool switching = pend_valid_ && pend_format_ && all_closed && ready;
  blocked = pend_valid_ && pend_format_ && all_closed && !ready;
  opening = switching || (pend_valid_ && !pend_format_);
  format = switching ? pending_ : active_;
  epoch = opening ? epoch_next_ : epoch_;
}

// The window manager's share of epoch use: all four entries when busy, any
// mix otherwise. While a set without a format change is pending no packet
// can start without opening it, so no entry becomes used.
void Bench::set_wm_use(bool busy) {
  if (sc_.p_epoch_busy == 0.0) return;
  uint32_t use = busy ? 15u : rng_() & 15u;
  wm_use_ = (pend_valid_ && !pend_format_) ? wm_use_ & use : use;
}

// epoch_free and epoch_next as the register block forms them from both
// shares: some entry free, and the first free one in ring order after the
// newest, the newest itself last
void Bench::update_epoch_free() {
  uint32_t use = wm_use_ | top_->ingest_epoch_use;
  epoch_free_ = (use & 15u) != 15u;
  epoch_next_ = epoch_;
  for (int step = 3; step >= 1; --step) {
    int entry = (epoch_ + step) % 4;
    if (!((use >> entry) & 1u)) epoch_next_ = entry;
  }
}

// A valid set from the register block: one without a format change is
// refused when all four entries are in use
void Bench::offer_set(const Format& f, uint32_t in_use) {
  if (f == active_) {
    if ((in_use & 15u) == 15u) {
      sets_refused_++;
      return;
    }
    pend_format_ = false;
  } else {
    pend_format_ = true;
  }
  pend_valid_ = true;
  pending_ = f;
}

// A write that takes effect in this cycle: the beat of this cycle has seen the
// old pending set, and the write is checked against the epoch now newest. A
// first beat of this cycle holds its entry already.
void Bench::register_write() {
  if (sc_.p_set == 0.0 || packets_started_ >= sc_.packets || uniform() >= sc_.p_set) return;
  uint32_t in_use = wm_use_ | top_->ingest_epoch_use | (first_beat_now_ ? 1u << beat_epoch_ : 0u);
  if (first_beat_now_) sets_at_first_beat_++;
  else if (have_packet_ && beat_index_ > 0) sets_mid_packet_++;
  double kind = uniform();
  if (kind < sc_.p_cancel) {
    pend_valid_ = false;
    cancels_++;
  } else if (kind < sc_.p_cancel + sc_.p_format_set) {
    Format f = active_;
    while (f == active_) f = random_format();
    offer_set(f, in_use);
  } else {
    offer_set(active_, in_use);
  }
}

// LEAK is drawn only where the scenario asks, so that the draws of the other
// scenarios stay as they were before the leakage flags.
Format Bench::random_format() {
  Format f;
  f.distance = 3 + 2 * pick(8);
  f.erasure = pick(2);
  f.streams = f.distance > 9 ? 0 : pick(4);
  if (sc_.random_leak) f.leak = pick(2);
  return f;
}

Packet Bench::make_packet() {
  Packet p;
  Format f;
  int epoch;
  bool opening, blocked;
  first_beat_format(f, epoch, opening, blocked);
  if (blocked) {
    // The packet is built for the format it will meet once the epoch frees.
    f = pending_;
  }
  p.format = f;
  int count = f.streams + 1;
  std::vector<int> candidates;
  for (int s = 0; s < count; ++s) {
    // While a format change waits, closed streams stay quiet so that the
    // switch can come.
    if (pend_valid_ && pend_format_ && !streams_[s].run_open && !runs_closed()) continue;
    candidates.push_back(s);
  }
  p.stream = candidates[pick(candidates.size())];
  if (sc_.reuse_example) p.stream = packets_started_ == 0 ? 0 : 1;
  if (count < kStreams && uniform() < sc_.p_bad_stream) p.stream = count + pick(kStreams - count);
  p.final_round = uniform() < (pend_valid_ && pend_format_ ? sc_.p_final_pending : sc_.p_final);

  int d = f.distance;
  int sb = section_bits(d);
  p.x.resize(sb);
  p.z.resize(sb);
  for (int k = 0; k < sb; ++k) {
    p.x[k] = uniform() < 0.3;
    p.z[k] = uniform() < 0.3;
  }
  if (f.erasure) {
    p.e.resize(d * d);
    for (int k = 0; k < d * d; ++k) p.e[k] = uniform() < 0.1;
  }
  if (f.leak) {
    p.leak.assign(d * d, 0);
    p.leak_x.assign(sb, 0);
    p.leak_z.assign(sb, 0);
    double roll = uniform();
    if (roll < sc_.p_all_measure) {
      p.leak_x.assign(sb, 1);
      p.leak_z.assign(sb, 1);
      for (int k = 0; k < d * d; ++k) p.leak[k] = uniform() < sc_.p_leak_data;
    } else if (roll >= sc_.p_all_measure + sc_.p_quiet) {
      // Now and then a single kind of flag, so that each one alone is seen to count
      int kinds = pick(4) | (sc_.data_always ? 1 : 0);
      for (int k = 0; k < d * d; ++k) p.leak[k] = (kinds & 1) && uniform() < sc_.p_leak_data;
      for (int k = 0; k < sb; ++k) {
        p.leak_x[k] = (kinds >= 2) && uniform() < sc_.p_leak_measure;
        p.leak_z[k] = (kinds == 0 || kinds == 3) && uniform() < sc_.p_leak_measure;
      }
    }
  }
  int sw = section_words(d);
  int total = packet_words(f);
  p.words.assign(total, 0);
  // Padding bits past each section carry noise, which the design must ignore.
  for (auto& w : p.words) w = (uint64_t(rng_()) << 32) | rng_();
  auto put = [&](int base, int k, bool v) {
    uint64_t& w = p.words[base + k / 64];
    if (v) w |= 1ull << (k % 64);
    else w &= ~(1ull << (k % 64));
  };
  for (int k = 0; k < sb; ++k) {
    put(0, k, p.x[k]);
    put(sw, k, p.z[k]);
  }
  if (f.erasure) {
    for (int k = 0; k < d * d; ++k) put(2 * sw, k, p.e[k]);
  }
  if (f.leak) {
    for (int k = 0; k < d * d; ++k) put(leak_base(f), k, p.leak[k]);
    for (int k = 0; k < sb; ++k) {
      put(measure_x_base(f), k, p.leak_x[k]);
      put(measure_z_base(f), k, p.leak_z[k]);
    }
  }
  if (sc_.p_runt > 0.0 && uniform() < sc_.p_runt) p.words.resize(1);
  else if (uniform() < sc_.p_short && total > 1) p.words.pop_back();
  else if (uniform() < sc_.p_long) {
    // Up to eight extra words, past the range of the beat counter at distance 17
    int extra = 1 + pick(8);
    for (int i = 0; i < extra; ++i) p.words.push_back(rng_());
  }
  return p;
}

// Section bits of a packet as read under format f, which can differ from the
// format the packet was built for when a set changes before its first beat
Packet reframe(const Packet& built, const Format& f) {
  Packet p = built;
  int d = f.distance;
  int sb = section_bits(d);
  int sw = section_words(d);
  auto bit = [&](int base, int k) -> uint8_t { return (p.words[base + k / 64] >> (k % 64)) & 1; };
  p.x.assign(sb, 0);
  p.z.assign(sb, 0);
  for (int k = 0; k < sb; ++k) {
    p.x[k] = bit(0, k);
    p.z[k] = bit(sw, k);
  }
  p.e.clear();
  if (f.erasure) {
    p.e.resize(d * d);
    for (int k = 0; k < d * d; ++k) p.e[k] = bit(2 * sw, k);
  }
  p.leak.clear();
  p.leak_x.clear();
  p.leak_z.clear();
  if (f.leak) {
    p.leak.resize(d * d);
    p.leak_x.resize(sb);
    p.leak_z.resize(sb);
    for (int k = 0; k < d * d; ++k) p.leak[k] = bit(leak_base(f), k);
    for (int k = 0; k < sb; ++k) {
      p.leak_x[k] = bit(measure_x_base(f), k);
      p.leak_z[k] = bit(measure_z_base(f), k);
    }
  }
  return p;
}

// Rows of one round as the buffer rows section describes them
std::vector<std::pair<int, Row>> Bench::build_rows(int stream, int slot, const Packet& p,
                                                   const Format& f) {
  int d = f.distance;
  int h = (d - 1) / 2;
  StreamModel& s = streams_[stream];
  std::vector<uint8_t> ex(section_bits(d)), ez(section_bits(d));
  for (int k = 0; k < section_bits(d); ++k) {
    ex[k] = p.x[k] ^ (s.ref_valid ? s.ref_x[k] : 0);
    ez[k] = p.z[k] ^ (s.ref_valid ? s.ref_z[k] : 0);
  }
  // Stored flags: the erasure flags, the round's own data-qubit flags and the
  // flags held from the stream's previous accepted round
  std::vector<uint8_t> stored(d * d, 0);
  for (int k = 0; k < d * d; ++k) {
    bool erased = f.erasure && p.e[k];
    bool own = f.leak && p.leak[k];
    bool held = s.ref_valid && !s.held.empty() && s.held[k];
    stored[k] = erased || own || held;
    if (erased && !own && !held) or_only_[0]++;
    if (!erased && own && !held) or_only_[1]++;
    if (!erased && !own && held) or_only_[2]++;
  }
  bool flags = f.erasure || f.leak;
  std::vector<uint8_t> mx(section_bits(d), 0), mz(section_bits(d), 0);
  if (f.leak) {
    mx = p.leak_x;
    mz = p.leak_z;
  }
  std::vector<std::pair<int, Row>> rows;
  if (!is_large(d)) {
    Row row{};
    for (int r = 0; r <= d; ++r) {
      for (int m = 0; m < h; ++m) {
        set_bit(row, 0 + 4 * r + m, ex[r * h + m]);
        set_bit(row, 40 + 4 * r + m, ez[r * h + m]);
        set_bit(row, 161 + 4 * r + m, mx[r * h + m]);
        set_bit(row, 201 + 4 * r + m, mz[r * h + m]);
      }
    }
    if (flags) {
      for (int a = 0; a < d; ++a)
        for (int b = 0; b < d; ++b) set_bit(row, 80 + 9 * a + b, stored[a * d + b]);
    }
    rows.push_back({64 * stream + slot, row});
  } else {
    Row rx{}, rz{}, re0{}, re1{};
    for (int r = 0; r <= d; ++r) {
      for (int m = 0; m < h; ++m) {
        int t = 8 * r + m;
        set_bit(rx, t, ex[r * h + m]);
        set_bit(rz, t, ez[r * h + m]);
        set_bit(re1, t, mx[r * h + m]);
        if (t < 112) set_bit(re1, 144 + t, mz[r * h + m]);
        else set_bit(rz, 177 + t - 112, mz[r * h + m]);
      }
    }
    // Positions past 255 sit above the events of both basis rows.
    if (flags) {
      for (int a = 0; a < d; ++a) {
        for (int b = 0; b < d; ++b) {
          int n = 17 * a + b;
          if (n < 256) {
            set_bit(re0, n, stored[a * d + b]);
          } else {
            set_bit(rx, kTiles + n - 256, stored[a * d + b]);
            set_bit(rz, kTiles + n - 256, stored[a * d + b]);
          }
        }
      }
    }
    rows.push_back({4 * slot + 0, rx});
    rows.push_back({4 * slot + 1, rz});
    rows.push_back({4 * slot + 2, re0});
    rows.push_back({4 * slot + 3, re1});
  }
  return rows;
}

// Round decision on the TLAST beat, with the state before this cycle's releases
void Bench::decide(bool final_round, int stream, bool length_ok) {
  const Format& f = beat_format_;
  bool stream_ok = stream <= f.streams;
  bool framing = !length_ok || !stream_ok;
  bool overflow = !framing && streams_[stream].used == kSlots;
  StreamModel& s = streams_[stream];
  if (framing) {
    expected_drops_.push_back(1);
    outcomes_[2]++;
  } else if (overflow) {
    expected_drops_.push_back(0);
    outcomes_[1]++;
  } else {
    outcomes_[0]++;
  }
  if (!framing && !overflow) {
    const Packet seen = reframe(packet_, f);
    Notice n;
    n.stream = stream;
    n.eor = final_round;
    n.epoch = beat_epoch_;
    n.slot = s.wptr;
    n.large = is_large(f.distance);
    n.rows = build_rows(stream, s.wptr, seen, f);
    n.leak_format = f.leak;
    n.leak_round = f.leak && (any(seen.leak) || any(seen.leak_x) || any(seen.leak_z));
    if (n.leak_round) leak_rounds_accepted_++;
    if (f.leak && n.large && any(seen.leak_x) &&
        std::all_of(seen.leak_x.begin(), seen.leak_x.end(), [](uint8_t b) { return b; }) &&
        std::all_of(seen.leak_z.begin(), seen.leak_z.end(), [](uint8_t b) { return b; })) {
      bool spill = false;
      for (int bit = kTiles; bit < kTiles + 33; ++bit) spill = spill || get_bit(n.rows[0].second, bit);
      if (spill) all_measure_rounds_++;
    }
    bool held_any = s.ref_valid && any(s.held);
    for (int kind = 0; kind < 2; ++kind) {
      if (held_any && s.dropped_flags[kind]) held_after_drop_[kind]++;
      s.dropped_flags[kind] = false;
    }
    if (last_final_flagged_[stream]) held_cleared_final_++;
    if (s.flags_before_reset) held_cleared_reset_++;
    last_final_flagged_[stream] = final_round && f.leak && any(seen.leak);
    s.flags_before_reset = false;
    expected_notices_.push_back(n);
    s.wptr = (s.wptr + 1) % kSlots;
    s.used++;
    s.seq++;
    s.ref_x = seen.x;
    s.ref_z = seen.z;
    s.held = f.leak ? seen.leak : std::vector<uint8_t>(f.distance * f.distance, 0);
    s.ref_valid = !final_round;
    s.run_open = !final_round;
  } else if (final_round && stream_ok) {
    Notice n;
    n.mark = true;
    n.stream = stream;
    expected_notices_.push_back(n);
    if (s.ref_valid && any(s.held)) held_cleared_mark_++;
    s.ref_valid = false;
    s.run_open = false;
  } else if (overflow) {
    s.run_open = true;
  }
  // A dropped packet with data-qubit flags, whose flags must not reach the next round
  if ((framing || overflow) && stream_ok && f.leak && any(packet_.leak))
    s.dropped_flags[framing ? 1 : 0] = true;
}

void Bench::plan_release() {
  rel_valid_ = false;
  if (sc_.hold_release_until >= 0 && packets_started_ < sc_.hold_release_until) return;
  if (sc_.switch_release_hold > 0) {
    bool switch_pending = pend_valid_ && pend_format_;
    if (switch_pending && release_hold_left_ < 0 && runs_closed())
      release_hold_left_ = sc_.switch_release_hold;
    if (switch_pending && release_hold_left_ < 0) return;
    if (release_hold_left_ > 0) {
      release_hold_left_--;
      return;
    }
    if (!switch_pending) release_hold_left_ = -1;
  }
  if (uniform() >= sc_.p_release) return;
  int s = pick(kStreams);
  auto& q = buffered_[s];
  int ready = 0;
  for (const auto& b : q) {
    if (b.reads_outstanding || b.wb_pending) break;
    ++ready;
  }
  if (ready == 0) return;
  int count = 1 + pick(std::min(ready, 40));
  if (sc_.reread) {
    // The rows go out once more before the release, and the release waits for them.
    bool queued = false;
    for (int i = 0; i < count; ++i) {
      Buffered& b = q[i];
      if (b.reread) continue;
      for (size_t r = 0; r < b.rows.size(); ++r) {
        Read read{b.addresses[r], true, s, b.slot};
        read.own = true;
        read.want = b.rows[r];
        read.old_format = b.switches_before < format_switches_;
        reads_.push_back(read);
        b.reads_outstanding++;
      }
      b.reread = true;
      queued = true;
    }
    if (queued) return;
  }
  rel_valid_ = true;
  rel_stream_ = s;
  rel_count_ = count;
}

void Bench::plan_write_back() {
  if (wb_valid_ || wb_waiting_ || packets_done_ >= sc_.packets || uniform() >= sc_.p_wb) return;
  int s = pick(kStreams);
  auto& q = buffered_[s];
  if (q.empty()) return;
  Buffered& b = q[pick(q.size())];
  if (b.reads_outstanding || b.wb_pending) return;
  b.wb_pending = true;
  wb_valid_ = true;
  wb_stream_ = s;
  wb_slot_ = b.slot;
  wb_basis_ = pick(2);
  wb_large_ = b.large;
  wb_none_ = uniform() < 0.2;
  wb_toggle_.fill(0);
  for (int t = 0; t < kTiles; ++t) {
    int r = t / 8, m = t % 8;
    bool inside = b.large || (r < 10 && m < 4);
    if (inside && uniform() < 0.2) wb_toggle_[t / 32] |= 1u << (t % 32);
  }
}

void Bench::drive() {
  // Input stream
  if (!have_packet_ && packets_started_ < sc_.packets) {
    update_epoch_free();
    uint32_t in_use = wm_use_ | top_->ingest_epoch_use;
    if (sc_.switch_at_packet == packets_started_ && !pend_valid_) offer_set(sc_.switch_to, in_use);
    if (sc_.switch_every > 0 && packets_started_ >= next_switch_ && !pend_valid_) {
      // A new set replaces any earlier one; every format is picked at random.
      next_switch_ = packets_started_ + sc_.switch_every;
      offer_set(random_format(), in_use);
    }
    if (switch_list_next_ < sc_.switch_list.size() && !pend_valid_ &&
        packets_started_ >= int(switch_list_next_ + 1) * sc_.switch_list_every) {
      offer_set(sc_.switch_list[switch_list_next_++], in_use);
    }
    // Stream 1's rounds drain before each set, and only the round of epoch 0
    // on stream 0 stays in use.
    bool draining = false;
    if (sc_.reuse_example && packets_started_ >= 1 && packets_started_ <= 4 && !pend_valid_) {
      draining = top_->ingest_epoch_use != 0;
      if (!draining) {
        if (epoch_ == 3 && (in_use & 1u)) reuse_writes_past_used_++;
        offer_set(active_, in_use);
      }
    }
    // Before the reset between rounds, the flagged round drains first.
    bool reset_wait = sc_.reset_between_at >= 0 && !reset_done_ &&
                      packets_started_ >= sc_.reset_between_at && streams_[0].ref_valid &&
                      any(streams_[0].held);
    if (draining || reset_wait || (!sc_.measure_rate && uniform() < sc_.p_gap)) {
      tvalid_ = false;
    } else {
      set_wm_use(uniform() < sc_.p_epoch_busy);
      update_epoch_free();
      packet_ = make_packet();
      have_packet_ = true;
      beat_index_ = 0;
      packets_started_++;
      tid_change_beat_ = (packet_.words.size() > 1 && uniform() < sc_.p_tid_change)
                             ? 1 + pick(packet_.words.size() - 1)
                             : -1;
    }
  }
  if (have_packet_) {
    if (!tvalid_) tvalid_ = sc_.measure_rate || beat_index_ == 0 || uniform() > sc_.p_gap * 0.3;
  } else {
    tvalid_ = false;
  }
  // A blocked first beat keeps asking for a free epoch.
  if (have_packet_ && beat_index_ == 0 && pend_valid_ && sc_.p_epoch_busy > 0.0 && !epoch_free_) {
    set_wm_use(uniform() < 0.9);
  }
  update_epoch_free();
  top_->s_axis_tvalid = tvalid_;
  if (have_packet_) {
    top_->s_axis_tdata = packet_.words[beat_index_];
    top_->s_axis_tlast = beat_index_ + 1 == packet_.words.size();
    int tid = packet_.stream;
    if (tid_change_beat_ >= 0 && (int)beat_index_ >= tid_change_beat_) tid = (tid + 1) % kStreams;
    top_->s_axis_tid = tid;
    top_->s_axis_tuser = (beat_index_ + 1 == packet_.words.size() && packet_.final_round) ? 1 : 0;
  } else {
    top_->s_axis_tdata = (uint64_t(rng_()) << 32) | rng_();
    top_->s_axis_tlast = pick(2);
    top_->s_axis_tid = pick(4);
    top_->s_axis_tuser = pick(2);
  }

  // Register block stand-in
  top_->fmt_distance = active_.distance;
  top_->fmt_erasure = active_.erasure;
  top_->fmt_leak = active_.leak;
  top_->fmt_streams = active_.streams;
  top_->fmt_epoch = epoch_;
  top_->pend_valid = pend_valid_;
  top_->pend_format = pend_format_;
  top_->pend_distance = pending_.distance;
  top_->pend_erasure = pending_.erasure;
  top_->pend_leak = pending_.leak;
  top_->pend_streams = pending_.streams;
  top_->epoch_free = epoch_free_;
  top_->epoch_next = epoch_next_;

  // Loader reads, with filler reads under full load
  if (!br_valid_) {
    if (!reads_.empty()) {
      br_valid_ = true;
      br_request_ = reads_.front();
      reads_.pop_front();
    } else if (sc_.full_load && packets_done_ < sc_.packets) {
      br_valid_ = true;
      br_request_ = Read{pick(256), false, 0, 0};
    }
  }
  top_->br_valid = br_valid_;
  top_->br_addr = br_request_.address;

  // Releases and write-back
  plan_release();
  top_->rel_valid = rel_valid_;
  top_->rel_stream = rel_stream_;
  top_->rel_count = rel_count_;
  plan_write_back();
  top_->wb_valid = wb_valid_;
  top_->wb_stream = wb_stream_;
  top_->wb_slot = wb_slot_;
  top_->wb_basis = wb_basis_;
  top_->wb_large = wb_large_;
  top_->wb_none = wb_none_;
  for (int i = 0; i < 5; ++i) top_->wb_toggle[i] = wb_toggle_[i] & (i == 4 ? 0xffffu : ~0u);
}

void Bench::observe() {
  pipeline_idle_ = expected_notices_.empty();

  // Epochs inside ingest: the packet after its first beat, and every round up
  // to and including the cycle of its notice
  uint32_t use = 0;
  if (have_packet_ && beat_index_ > 0) use |= 1u << beat_epoch_;
  for (const Notice& n : expected_notices_) {
    if (!n.mark) use |= 1u << n.epoch;
  }
  CHECK(top_->ingest_epoch_use == use, "ingest_epoch_use 0x%x, expected 0x%x",
        top_->ingest_epoch_use, use);
  first_beat_now_ = false;

  // Pulses and notices from earlier cycles
  if (top_->drop_overflow || top_->drop_framing) {
    CHECK(!(top_->drop_overflow && top_->drop_framing), "two drop pulses at once");
    CHECK(!expected_drops_.empty(), "unexpected drop pulse");
    if (!expected_drops_.empty()) {
      int kind = top_->drop_overflow ? 0 : 1;
      CHECK(kind == expected_drops_.front(), "drop kind %d, expected %d", kind,
            expected_drops_.front());
      expected_drops_.pop_front();
    }
  }
  CHECK(!(top_->rnd_valid && top_->eor_mark_valid), "notice and end mark together");
  CHECK(!top_->leak_round || top_->rnd_valid, "leak_round without a round notice");
  if (top_->rnd_valid || top_->eor_mark_valid) {
    CHECK(!expected_notices_.empty(), "unexpected %s", top_->rnd_valid ? "round notice" : "end mark");
    if (!expected_notices_.empty()) {
      Notice n = expected_notices_.front();
      expected_notices_.pop_front();
      if (top_->rnd_valid) {
        CHECK(!n.mark, "round notice where an end mark was expected (stream %d)", n.stream);
        CHECK(top_->rnd_stream == n.stream, "notice stream %d, expected %d", top_->rnd_stream,
              n.stream);
        CHECK(top_->rnd_eor == n.eor, "notice eor %d, expected %d", top_->rnd_eor, n.eor);
        CHECK(top_->rnd_epoch == n.epoch, "notice epoch %d, expected %d", top_->rnd_epoch,
              n.epoch);
        CHECK(top_->leak_round == n.leak_round, "leak_round %d, expected %d (stream %d)",
              top_->leak_round, n.leak_round, n.stream);
        if (n.leak_round) leak_pulses_++;
        else if (n.leak_format) leak_quiet_++;
        if (!n.mark) {
          Buffered b;
          b.slot = n.slot;
          b.large = n.large;
          b.switches_before = format_switches_;
          for (auto& [address, row] : n.rows) {
            // The rows just written must hold no round that is still buffered.
            for (int other = 0; other < kStreams; ++other) {
              for (const Buffered& live : buffered_[other]) {
                if (std::find(live.addresses.begin(), live.addresses.end(), address) ==
                    live.addresses.end())
                  continue;
                CHECK(false,
                      "row %d of stream %d slot %d written over stream %d slot %d, still buffered",
                      address, n.stream, n.slot, other, live.slot);
              }
            }
            ram_[address] = row;
            b.addresses.push_back(address);
            b.rows.push_back(row);
            reads_.push_back(Read{address, true, n.stream, n.slot});
            b.reads_outstanding++;
          }
          buffered_[n.stream].push_back(b);
        }
      } else {
        CHECK(n.mark, "end mark where a round notice was expected");
        CHECK(top_->eor_mark_stream == n.stream, "mark stream %d, expected %d",
              top_->eor_mark_stream, n.stream);
        marks_++;
      }
    }
  }

  // Loader read data
  if (top_->br_rdata_valid) {
    CHECK(read_in_flight_, "read data without a read");
    if (read_in_flight_ && read_current_.check) {
      const Row& want = read_current_.own ? read_current_.want : ram_[read_current_.address];
      if (read_current_.own) {
        rereads_++;
        if (read_current_.old_format) rereads_old_format_++;
      }
      int differ = -1;
      for (int i = kRowWords - 1; i >= 0; --i)
        if (top_->br_rdata[i] != want[i]) differ = i;
      CHECK(differ < 0, "row %d bits %d..%d: read %08x, expected %08x", read_current_.address,
            32 * differ, 32 * differ + 31, differ < 0 ? 0 : top_->br_rdata[differ],
            differ < 0 ? 0 : want[differ]);
      for (auto& b : buffered_[read_current_.stream]) {
        if (b.slot == read_current_.slot && b.reads_outstanding > 0) {
          b.reads_outstanding--;
          break;
        }
      }
    }
    read_in_flight_ = false;
  }

  // Write-back completion
  if (top_->wb_done) {
    CHECK(wb_waiting_, "wb_done without a request");
    CHECK(top_->wb_done_stream == wb_stream_ && top_->wb_done_basis == wb_basis_,
          "wb_done stream %d basis %d, expected %d %d", top_->wb_done_stream,
          top_->wb_done_basis, wb_stream_, wb_basis_);
    if (wb_waiting_) {
      int latency = int(cycle - wb_taken_cycle_);
      CHECK(latency <= kWriteBackBound, "write-back took %d cycles, bound %d", latency,
            kWriteBackBound);
      wb_latency_max_ = std::max(wb_latency_max_, latency);
      wb_waiting_ = false;
      wb_done_count_++;
      int address = wb_large_ ? 4 * wb_slot_ + wb_basis_ : 64 * wb_stream_ + wb_slot_;
      Row& row = ram_[address];
      if (wb_large_ && !wb_none_) {
        bool spill = false;
        for (int bit = kTiles; bit < kTiles + 33; ++bit) spill = spill || get_bit(row, bit);
        if (spill) wb_spill_count_++;
      }
      auto fold = [&](Row& target) {
        if (wb_none_) return;
        for (int t = 0; t < kTiles; ++t) {
          if (!((wb_toggle_[t / 32] >> (t % 32)) & 1u)) continue;
          int bit = wb_large_ ? t : (wb_basis_ ? 40 : 0) + 4 * (t / 8) + t % 8;
          set_bit(target, bit, !get_bit(target, bit));
        }
      };
      fold(row);
      for (auto& b : buffered_[wb_stream_]) {
        if (b.slot == wb_slot_ && b.wb_pending) {
          for (size_t r = 0; r < b.rows.size(); ++r)
            if (b.addresses[r] == address) fold(b.rows[r]);
          b.wb_pending = false;
          b.reads_outstanding++;
          reads_.push_back(Read{address, true, wb_stream_, wb_slot_});
          break;
        }
      }
    }
  }

  // Handshakes at the coming edge
  bool beat = top_->s_axis_tvalid && top_->s_axis_tready;
  CHECK(!(top_->epoch_open && !beat), "epoch_open without a beat");
  CHECK(!(top_->packet_start && !beat), "packet_start without a beat");
  if (tvalid_ && have_packet_ && beat_index_ == 0) {
    Format f;
    int epoch;
    bool opening, blocked;
    first_beat_format(f, epoch, opening, blocked);
    int buffered = buffered_rounds();
    if (blocked) {
      CHECK(!top_->s_axis_tready,
            "first beat of a switch offered while it must wait (epoch free %d, pipeline idle %d, "
            "layout change %d, %d rounds buffered)",
            epoch_free_, pipeline_idle_, layout_change(), buffered);
      if (epoch_free_ && pipeline_idle_) {
        buffer_wait_cycles_[is_large(pending_.distance)]++;
        switch_waited_++;
      }
    } else if (opening && pend_format_) {
      CHECK(top_->s_axis_tready,
            "first beat of a switch from d%d to d%d held with %d rounds buffered and nothing to "
            "wait for",
            active_.distance, pending_.distance, buffered);
    }
  }
  if (beat) {
    CHECK(have_packet_, "beat taken with no packet");
    if (beat_index_ == 0) {
      bool opening, blocked;
      first_beat_format(beat_format_, beat_epoch_, opening, blocked);
      first_beat_now_ = true;
      CHECK(!blocked, "beat taken while blocked");
      CHECK(top_->epoch_open == opening, "epoch_open %d, expected %d (pending %d, format %d)",
            top_->epoch_open, opening, pend_valid_, pend_format_);
      CHECK(top_->packet_start, "first beat taken without packet_start");
      if (opening) {
        uint32_t use = wm_use_ | top_->ingest_epoch_use;
        CHECK(!((use >> beat_epoch_) & 1u), "epoch opened in entry %d, in use (0x%x)", beat_epoch_,
              use);
      }
      if (sc_.reuse_example && packets_started_ == 5) reuse_epoch_ = beat_epoch_;
      if (pend_valid_ && !opening) pending_beats_++;
      if (opening && !pend_format_) {
        in_place_opens_++;
        if (!runs_closed()) in_place_opens_runs_open_++;
      } else if (opening) {
        format_opens_++;
        int into = is_large(beat_format_.distance);
        bool buffered = buffered_rounds() > 0;
        if (layout_change()) {
          layout_switches_[into]++;
          if (switch_waited_ > 0) layout_switches_waited_[into]++;
        } else if (buffered) {
          within_switches_buffered_[into]++;
        }
        format_switches_++;
        switch_waited_ = 0;
      }
    } else {
      CHECK(!top_->epoch_open, "epoch_open on a later beat");
      CHECK(!top_->packet_start, "packet_start on a later beat");
    }
    bool last = top_->s_axis_tlast;
    if (last) {
      bool length_ok = packet_.words.size() == (size_t)packet_words(beat_format_);
      decide(packet_.final_round, packet_.stream, length_ok);
      have_packet_ = false;
      packets_done_++;
    } else {
      beat_index_++;
    }
    tvalid_ = false;
  }
  if (top_->epoch_open) {
    switches_++;
  }

  if (br_valid_ && top_->br_ready) {
    CHECK(!read_in_flight_ || top_->br_rdata_valid, "second read before data");
    read_in_flight_ = true;
    read_current_ = br_request_;
    br_valid_ = false;
  }
  if (wb_valid_ && top_->wb_ready) {
    wb_valid_ = false;
    wb_waiting_ = true;
    wb_taken_cycle_ = cycle;
    wb_issued_++;
  }
  if (rel_valid_) {
    auto& q = buffered_[rel_stream_];
    for (int i = 0; i < rel_count_; ++i) q.pop_front();
    streams_[rel_stream_].used -= rel_count_;
  }
}

// Reset for some cycles, with or without a beat offered. The held flags of the
// round before must not reach the round after.
void Bench::apply_reset(int cycles, bool offer) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; ++i) {
    top_->s_axis_tvalid = offer;
    top_->clk = 0;
    top_->eval();
    CHECK(!top_->s_axis_tready, "tready high in reset");
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }
  bool flagged[kStreams];
  for (int i = 0; i < kStreams; ++i) flagged[i] = streams_[i].ref_valid && any(streams_[i].held);
  reset_model();
  for (int i = 0; i < kStreams; ++i) {
    streams_[i].flags_before_reset = flagged[i];
    last_final_flagged_[i] = false;
  }
  top_->rst_n = 1;
  reset_done_ = true;
}

void Bench::tick() {
  top_->clk = 0;
  top_->eval();
  if (top_->rst_n) {
    observe();
    if (top_->epoch_open) {
      active_ = pending_;
      epoch_ = epoch_next_;
      pend_valid_ = false;
    }
    register_write();
  }
  top_->clk = 1;
  top_->eval();
  ++cycle;
}

int Bench::run() {
  // Reset with live inputs, then the first packet in the first cycle after reset
  reset_model();
  top_->rst_n = 0;
  for (int i = 0; i < 4; ++i) {
    top_->s_axis_tvalid = 1;
    top_->s_axis_tdata = rng_();
    top_->s_axis_tlast = pick(2);
    top_->br_valid = 1;
    top_->wb_valid = 1;
    top_->clk = 0;
    top_->eval();
    CHECK(!top_->s_axis_tready && !top_->br_ready && !top_->wb_ready, "ready high in reset");
    // Registered valids are low from the first reset edge on.
    if (i > 0) {
      CHECK(!top_->rnd_valid && !top_->eor_mark_valid && !top_->wb_done && !top_->br_rdata_valid &&
                !top_->drop_overflow && !top_->drop_framing,
            "valid high in reset");
    }
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }
  reset_model();
  top_->rst_n = 1;

  bool reset_pending = sc_.reset_at_packet >= 0;
  uint64_t start = cycle;
  uint64_t rate_start = 0;
  int rate_packets = 0;
  while (packets_done_ < sc_.packets || !expected_notices_.empty() || !reads_.empty() ||
         read_in_flight_ || br_valid_ || wb_valid_ || wb_waiting_ || !expected_drops_.empty()) {
    if (cycle - start > kWatchdog) {
      CHECK(false, "watchdog: %d of %d packets done, %zu notices and %zu drops outstanding",
            packets_done_, sc_.packets, expected_notices_.size(), expected_drops_.size());
      break;
    }
    if (reset_pending && packets_started_ == sc_.reset_at_packet && have_packet_ &&
        beat_index_ > 0) {
      // Reset in mid-packet: the packet is abandoned and a new one starts at once.
      reset_pending = false;
      apply_reset(3, true);
      packets_done_++;
      // Force the first beat of the next packet into the first cycle after reset.
      double gap = sc_.p_gap;
      sc_.p_gap = 0.0;
      drive();
      sc_.p_gap = gap;
      CHECK(top_->s_axis_tvalid, "no beat offered after reset");
      tick();
      continue;
    }
    if (sc_.reset_between_at >= 0 && !reset_done_ && packets_started_ >= sc_.reset_between_at &&
        !have_packet_ && expected_notices_.empty() && expected_drops_.empty() &&
        streams_[0].ref_valid && any(streams_[0].held)) {
      apply_reset(1, false);
      double gap = sc_.p_gap;
      sc_.p_gap = 0.0;
      drive();
      sc_.p_gap = gap;
      tick();
      continue;
    }
    if (sc_.measure_rate && packets_done_ == 20 && rate_start == 0) {
      rate_start = cycle;
      rate_packets = packets_done_;
    }
    drive();
    tick();
  }
  if (sc_.measure_rate && rate_start) {
    double per_packet = double(cycle - rate_start) / (packets_done_ - rate_packets);
    int beats = packet_words(sc_.format);
    std::printf("  %s: %.2f cycles per round of %d beats\n", sc_.name.c_str(), per_packet, beats);
    double bound = std::max(beats, is_large(sc_.format.distance) ? 8 : 2) + 0.5;
    CHECK(per_packet <= bound, "input rate %.2f cycles per round, bound %.1f", per_packet, bound);
  }
  if (sc_.reset_at_packet >= 0 || sc_.reset_between_at >= 0)
    CHECK(reset_done_, "reset was never applied");
  bool leak_run = sc_.format.leak || sc_.switch_to.leak || sc_.random_leak;
  if (leak_run) {
    CHECK(leak_pulses_ > 0 && leak_rounds_accepted_ > 0, "no leak_round pulse");
    if (sc_.p_quiet > 0.0) CHECK(leak_quiet_ > 0, "no LEAK round without flags");
  }
  if (sc_.want_held_drops)
    CHECK(held_after_drop_[0] > 0 && held_after_drop_[1] > 0,
          "held flags across a dropped flagged round: %d after overflow, %d after framing",
          held_after_drop_[0], held_after_drop_[1]);
  if (sc_.want_held_clears)
    CHECK(held_cleared_final_ > 0 && held_cleared_mark_ > 0,
          "held flags cleared: %d after a final round, %d by a dropped final packet",
          held_cleared_final_, held_cleared_mark_);
  if (sc_.reset_between_at >= 0)
    CHECK(held_cleared_reset_ > 0, "no round after a reset that followed a flagged round");
  if (sc_.want_or_terms)
    CHECK(or_only_[0] > 0 && or_only_[1] > 0 && or_only_[2] > 0,
          "stored bits from one term alone: %d erasure, %d own, %d held", or_only_[0],
          or_only_[1], or_only_[2]);
  if (sc_.p_all_measure > 0.0 && sc_.format.distance == 17)
    CHECK(all_measure_rounds_ > 0, "no round with every measure qubit flagged and spilled flags");
  if (sc_.switch_every > 0) CHECK(switches_ >= 8, "only %d epoch openings", switches_);
  if (sc_.p_set > 0.0) {
    CHECK(in_place_opens_ >= 10 && in_place_opens_runs_open_ > 0,
          "%d openings without a format change, %d of them with a run open", in_place_opens_,
          in_place_opens_runs_open_);
    CHECK(sets_mid_packet_ > 0 && sets_at_first_beat_ > 0,
          "%d sets written mid-packet and %d in a first-beat cycle", sets_mid_packet_,
          sets_at_first_beat_);
    if (sc_.p_cancel > 0.0) CHECK(cancels_ > 0, "no cancel");
    if (sc_.p_format_set > 0.0) CHECK(format_opens_ > 0, "no format switch");
    if (sc_.p_epoch_busy > 0.0) CHECK(sets_refused_ > 0, "no set refused for a used entry");
  }
  if (sc_.reuse_example) {
    CHECK(sets_refused_ == 0 && in_place_opens_ == 4 && reuse_writes_past_used_ == 1,
          "%d sets refused, %d openings, %d sets written with entry 0 after the newest",
          sets_refused_, in_place_opens_, reuse_writes_past_used_);
    CHECK(reuse_epoch_ == 1, "the set after epoch 3 opened in entry %d, expected the free entry 1",
          reuse_epoch_);
  }
  if (sc_.switch_at_packet >= 0) {
    CHECK(switches_ >= 1, "format switch never happened");
    CHECK(pending_beats_ >= 5, "only %d packets started while a set was pending", pending_beats_);
  }
  if (!sc_.switch_list.empty()) {
    CHECK(format_opens_ == int(sc_.switch_list.size()), "%d of %zu format switches taken",
          format_opens_, sc_.switch_list.size());
    CHECK(layout_switches_waited_[0] > 0 && layout_switches_waited_[1] > 0,
          "layout switches that waited for the buffer: %d to small, %d to large",
          layout_switches_waited_[0], layout_switches_waited_[1]);
    CHECK(within_switches_buffered_[0] > 0 && within_switches_buffered_[1] > 0,
          "switches within one layout with rounds buffered: %d small, %d large",
          within_switches_buffered_[0], within_switches_buffered_[1]);
    if (sc_.reread)
      CHECK(rereads_old_format_ > 0, "no row of a round buffered across a switch read again");
    std::printf("  %s: %d/%d layout switches to small/large (%d/%d held for the buffer, %d/%d "
                "cycles), %d/%d switches within a layout with rounds buffered, %d rows read "
                "again (%d of rounds buffered across a switch)\n",
                sc_.name.c_str(), layout_switches_[0], layout_switches_[1],
                layout_switches_waited_[0], layout_switches_waited_[1], buffer_wait_cycles_[0],
                buffer_wait_cycles_[1], within_switches_buffered_[0],
                within_switches_buffered_[1], rereads_, rereads_old_format_);
  }
  if (sc_.p_wb > 0.0) CHECK(wb_done_count_ > 0, "no write-back completed");
  // The toggles must leave the erasure flags above the events alone.
  if (sc_.p_wb > 0.0 && sc_.format.distance == 17 && sc_.format.erasure)
    CHECK(wb_spill_count_ > 0, "no write-back of a row holding erasure flags");
  CHECK(expected_notices_.empty() && expected_drops_.empty(), "outstanding expectations");
  if (wb_done_count_ > 0)
    std::printf("  %s: write-back at most %d cycles from request to done\n", sc_.name.c_str(),
                wb_latency_max_);
  std::printf("  %s: %d packets, %d accepted, %d overflow, %d framing, %d marks, %d write-backs, "
              "%llu cycles\n",
              sc_.name.c_str(), packets_done_, outcomes_[0], outcomes_[1], outcomes_[2], marks_,
              wb_done_count_, (unsigned long long)(cycle - start));
  if (leak_run)
    std::printf("  %s: %d leak_round pulses, %d LEAK rounds without flags, held flags across "
                "%d overflow and %d framing drops, cleared by %d final rounds, %d marks and %d "
                "resets, stored bits from one term %d/%d/%d, %d rounds all measure qubits\n",
                sc_.name.c_str(), leak_pulses_, leak_quiet_, held_after_drop_[0],
                held_after_drop_[1], held_cleared_final_, held_cleared_mark_, held_cleared_reset_,
                or_only_[0], or_only_[1], or_only_[2], all_measure_rounds_);
  if (switches_ || sets_refused_ || cancels_)
    std::printf("  %s: %d openings (%d in place, %d of them with a run open, %d format), "
                "%d sets refused, %d cancels, %d sets mid-packet, %d in a first-beat cycle\n",
                sc_.name.c_str(), switches_, in_place_opens_, in_place_opens_runs_open_,
                format_opens_, sets_refused_, cancels_, sets_mid_packet_, sets_at_first_beat_);
  return failures;
}

std::vector<Scenario> scenarios(uint32_t seed) {
  std::vector<Scenario> list;
  auto add = [&](Scenario s) {
    s.seed = seed * 1000 + list.size();
    list.push_back(s);
  };
  for (int d = 3; d <= 17; d += 2) {
    for (int erasure = 0; erasure < 2; ++erasure) {
      Scenario s;
      s.name = "d" + std::to_string(d) + (erasure ? " erasure" : "");
      s.format = Format{d, erasure != 0, d > 9 ? 0 : 3};
      s.packets = 120;
      s.p_wb = 0.05;
      add(s);
    }
  }
  {
    Scenario s;
    s.name = "framing d9 four streams";
    s.format = Format{9, true, 2};
    s.packets = 400;
    s.p_short = 0.08;
    s.p_long = 0.08;
    s.p_bad_stream = 0.08;
    s.p_tid_change = 0.05;
    s.p_final = 0.2;
    add(s);
  }
  {
    Scenario s;
    s.name = "framing d17";
    s.format = Format{17, true, 0};
    s.packets = 200;
    s.p_short = 0.1;
    s.p_long = 0.1;
    s.p_bad_stream = 0.1;
    s.p_final = 0.3;
    add(s);
  }
  {
    Scenario s;
    s.name = "overflow d9";
    s.format = Format{9, false, 3};
    s.packets = 600;
    s.hold_release_until = 400;
    s.p_final = 0.05;
    s.p_release = 0.3;
    add(s);
  }
  {
    Scenario s;
    s.name = "overflow d15";
    s.format = Format{15, true, 0};
    s.packets = 200;
    s.hold_release_until = 150;
    s.p_final = 0.1;
    add(s);
  }
  {
    Scenario s;
    s.name = "short runs";
    s.format = Format{5, true, 3};
    s.packets = 400;
    s.p_final = 0.6;
    s.p_gap = 0.0;
    add(s);
  }
  {
    Scenario s;
    s.name = "reset mid-packet";
    s.format = Format{13, true, 0};
    s.packets = 60;
    s.reset_at_packet = 25;
    add(s);
  }
  {
    Scenario s;
    s.name = "reset mid-packet d7";
    s.format = Format{7, false, 3};
    s.packets = 80;
    s.reset_at_packet = 40;
    s.p_gap = 0.0;
    add(s);
  }
  {
    Scenario s;
    s.name = "switch while draining";
    s.format = Format{9, false, 1};
    s.packets = 300;
    s.p_final = 0.05;
    s.switch_at_packet = 60;
    s.switch_to = Format{5, true, 0};
    s.p_epoch_busy = 0.3;
    add(s);
  }
  {
    Scenario s;
    s.name = "switch to d17";
    s.format = Format{7, true, 3};
    s.packets = 200;
    s.switch_at_packet = 50;
    s.switch_to = Format{17, false, 0};
    add(s);
  }
  {
    Scenario s;
    s.name = "epoch cycling";
    s.format = Format{9, true, 3};
    s.packets = 800;
    s.switch_every = 40;
    s.p_final = 0.1;
    s.p_epoch_busy = 0.2;
    s.p_short = 0.02;
    s.p_bad_stream = 0.02;
    add(s);
  }
  {
    Scenario s;
    s.name = "full load with write-back";
    s.format = Format{9, true, 3};
    s.packets = 400;
    s.full_load = true;
    s.p_wb = 0.5;
    s.p_gap = 0.0;
    add(s);
  }
  {
    Scenario s;
    s.name = "full load with write-back d17";
    s.format = Format{17, true, 0};
    s.packets = 150;
    s.full_load = true;
    s.p_wb = 0.5;
    s.p_gap = 0.0;
    add(s);
  }
  {
    // Large rows without erasure: ingest wants every even slot and the
    // loader takes every odd one, so the write-back lives on its reserved slot.
    Scenario s;
    s.name = "full load with write-back d17 no erasure";
    s.format = Format{17, false, 0};
    s.packets = 150;
    s.full_load = true;
    s.p_wb = 0.5;
    s.p_gap = 0.0;
    s.p_final = 0.0;
    s.p_release = 1.0;
    add(s);
  }
  {
    Scenario s;
    s.name = "sets without a format change";
    s.format = Format{9, false, 3};
    s.packets = 600;
    s.p_final = 0.05;
    s.p_set = 0.05;
    s.p_cancel = 0.2;
    s.p_epoch_busy = 0.3;
    add(s);
  }
  {
    Scenario s;
    s.name = "sets without a format change d17 back to back";
    s.format = Format{17, false, 0};
    s.packets = 300;
    s.p_final = 0.02;
    s.p_gap = 0.0;
    s.p_release = 1.0;
    s.p_set = 0.1;
    s.p_cancel = 0.1;
    add(s);
  }
  {
    Scenario s;
    s.name = "mixed sets";
    s.format = Format{7, true, 3};
    s.packets = 800;
    s.p_final = 0.15;
    s.p_final_pending = 0.3;
    s.p_set = 0.02;
    s.p_format_set = 0.3;
    s.p_cancel = 0.1;
    s.p_epoch_busy = 0.2;
    s.p_short = 0.02;
    s.p_bad_stream = 0.02;
    add(s);
  }
  {
    Scenario s;
    s.name = "old epoch held by one stream";
    s.format = Format{9, false, 1};
    s.packets = 8;
    s.p_final = 0.0;
    s.p_release = 1.0;
    s.reuse_example = true;
    add(s);
  }
  for (int d : {3, 9, 17}) {
    Scenario s;
    s.name = "rate d" + std::to_string(d);
    s.format = Format{d, true, d > 9 ? 0 : 3};
    s.packets = 200;
    s.p_final = 0.0;
    s.p_release = 1.0;
    s.measure_rate = true;
    add(s);
  }

  // Leakage flags. Scenarios are added after the others, so that those keep
  // their seeds.
  auto leak = [&](const std::string& name, Format format, int packets) {
    Scenario s;
    s.name = "leak " + name;
    s.format = format;
    s.format.leak = true;
    s.packets = packets;
    return s;
  };
  for (int d = 3; d <= 17; d += 2) {
    for (int erasure = 0; erasure < 2; ++erasure) {
      Scenario s = leak("d" + std::to_string(d) + (erasure ? " erasure" : ""),
                        Format{d, erasure != 0, d > 9 ? 0 : 3}, 150);
      s.p_wb = 0.05;
      s.p_final = 0.15;
      s.p_short = 0.05;
      s.p_long = 0.05;
      s.want_or_terms = erasure != 0;
      add(s);
    }
  }
  // Flagged rounds dropped for overflow and framing between accepted ones,
  // with no final rounds and releases held until every stream has overflowed;
  // then final rounds and dropped final packets
  const Format d5{5, true, 0}, d9{9, false, 3}, d17{17, true, 0};
  for (const Format& f : {d5, d17, d9}) {
    Scenario s = leak("held flags across drops d" + std::to_string(f.distance), f,
                      f.streams ? 900 : 300);
    s.hold_release_until = f.streams ? 300 : 100;
    s.p_release = f.streams ? 0.3 : 0.1;
    s.p_final = 0.0;
    s.p_short = f.streams ? 0.05 : 0.1;
    s.p_long = s.p_short;
    s.p_bad_stream = f.streams ? 0.03 : 0.0;
    s.p_leak_data = f.streams ? 0.1 : 0.2;
    s.p_quiet = 0.0;
    s.data_always = true;
    s.want_held_drops = true;
    add(s);
  }
  for (const Format& f : {d5, d17}) {
    Scenario s = leak("held flags cleared d" + std::to_string(f.distance), f, 400);
    s.p_final = 0.15;
    s.p_short = 0.1;
    s.p_long = 0.1;
    s.p_leak_data = 0.2;
    s.p_quiet = 0.1;
    s.want_held_clears = true;
    add(s);
  }
  {
    // One-beat final packets right behind flagged rounds, so that an end mark
    // is handed over while the measure-qubit flags of the round before are mapped
    Scenario s = leak("one-beat final packets d5", Format{5, false, 0}, 400);
    s.p_gap = 0.0;
    s.p_final = 0.5;
    s.p_runt = 0.3;
    s.p_release = 1.0;
    add(s);
  }
  for (int d : {9, 17}) {
    Scenario s = leak("reset between rounds d" + std::to_string(d), Format{d, true, 0}, 60);
    s.p_final = 0.0;
    s.p_leak_data = 0.3;
    s.p_quiet = 0.0;
    s.reset_between_at = 20;
    add(s);
  }
  // Every measure qubit of both bases flagged, the last 32 Z stabilizers
  // included, with erasure flags past position 255 and write-backs
  for (int d : {17, 9}) {
    Scenario s = leak("every measure qubit d" + std::to_string(d),
                      Format{d, true, d > 9 ? 0 : 3}, d > 9 ? 150 : 200);
    s.full_load = d > 9;
    s.p_wb = d > 9 ? 0.5 : 0.3;
    s.p_gap = d > 9 ? 0.0 : s.p_gap;
    s.p_all_measure = 0.5;
    s.p_quiet = 0.2;
    add(s);
  }
  // LEAK on and off at the format switch
  for (int on = 1; on >= 0; --on) {
    Scenario s;
    s.name = on ? "switch to leak" : "switch from leak to d17";
    s.format = on ? Format{9, true, 1, false} : Format{7, false, 3, true};
    s.packets = on ? 300 : 200;
    s.p_final = 0.05;
    s.p_final_pending = on ? 0.03 : 0.2;
    s.switch_at_packet = 60;
    s.switch_to = on ? Format{9, true, 1, true} : Format{17, true, 0, false};
    add(s);
  }
  // Random sets, LEAK included
  for (int mixed = 0; mixed < 2; ++mixed) {
    Scenario s = leak(mixed ? "mixed sets" : "epoch cycling", Format{mixed ? 7 : 9, true, 3}, 800);
    s.random_leak = true;
    s.p_final = mixed ? 0.15 : 0.1;
    s.p_epoch_busy = 0.2;
    s.p_short = 0.02;
    s.p_bad_stream = 0.02;
    if (mixed) {
      s.p_final_pending = 0.3;
      s.p_set = 0.02;
      s.p_format_set = 0.3;
      s.p_cancel = 0.1;
    } else {
      s.switch_every = 40;
    }
    add(s);
  }
  for (int d : {3, 9, 17}) {
    Scenario s = leak("rate d" + std::to_string(d), Format{d, true, d > 9 ? 0 : 3}, 200);
    s.p_final = 0.0;
    s.p_release = 1.0;
    s.measure_rate = true;
    add(s);
  }
  {
    // Switches between the row layouts in both directions and within each,
    // every one with rounds of the old format still buffered
    Scenario s;
    s.name = "layout switches";
    s.format = Format{9, true, 3};
    s.packets = 320;
    s.p_final = 0.05;
    s.p_final_pending = 0.3;
    s.p_release = 0.1;
    s.p_wb = 0.05;
    s.switch_list = {Format{13, true, 0},        Format{17, false, 0, true}, Format{7, true, 3},
                     Format{5, false, 2},        Format{11, true, 0},        Format{9, false, 1}};
    s.switch_list_every = 40;
    s.switch_release_hold = 60;
    s.reread = true;
    add(s);
  }
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint32_t seed = seed_argument(argc, argv);
  int total_failures = 0;
  const std::vector<Scenario> list = scenarios(seed);
  // +scenario=TEXT runs only the scenarios whose name holds TEXT
  std::string only;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], "+scenario=", 10) == 0) only = argv[i] + 10;
  for (const Scenario& sc : list) {
    if (!only.empty() && sc.name.find(only) == std::string::npos) continue;
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto top = std::make_unique<Vkuf_ingest_path>(context.get());
    failures = 0;
    cycle = 0;
    Bench bench(top.get(), sc);
    int result = bench.run();
    top->final();
#if VM_COVERAGE
    context->coveragep()->write(
        ("coverage_ingest_" + std::to_string(seed) + "_" + std::to_string(&sc - &list[0]) + ".dat")
            .c_str());
#endif
    if (result) std::printf("FAILED %s (seed %u): %d failures\n", sc.name.c_str(), seed, result);
    total_failures += result;
  }
  if (total_failures) {
    std::printf("test-ingest seed %u: FAILED\n", seed);
    return 1;
  }
  std::printf("test-ingest seed %u: PASSED\n", seed);
  return 0;
}
