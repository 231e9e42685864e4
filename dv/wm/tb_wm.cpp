// Window manager testbench with behavioural ingest, buffer, array, peeling engine and commit

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vkuf_window_manager.h"

namespace {

// Header constants used by the stand-ins
constexpr int kTiles = 144;
constexpr int kSlots = 8;
constexpr int kDataCols = 17;
constexpr int kDataBits = 289;
constexpr int kStreams = 4;
constexpr int kSlotsPerStream = 64;
constexpr int kBufRows = 256;
constexpr int kBufWords = 8;  // 256 bits as 32-bit words
constexpr int kSpillBits = kDataBits - 256;  // erasure positions 256..288 in the basis rows
constexpr int kSmallDistMax = 9;
// Measure-qubit flags: small rows at 161 (X) and 201 (Z), index 4r + m; large
// codes in row 3 (X from bit 0, Z tiles below 112 from bit 144) and the Z
// tiles from 112 on at bit 177 of the Z row
constexpr int kSmallMxLsb = 161, kSmallMzLsb = 201;
constexpr int kLargeMzLsb = 144, kLargeMzSplit = 112, kLargeMzTailLsb = 177;
constexpr int kCmdLoad = 1, kCmdMerge = 2, kCmdGrow = 4, kCmdPeel = 5;
constexpr int kAccTogglePar = 3;
constexpr int kBasisX = 0, kBasisZ = 1, kBasisBoth = 2;

// Eight 3-bit weights of an epoch, field 4 * basis + class at bits 3f + 2 : 3f
uint32_t pack_weights(const std::vector<int>& x, const std::vector<int>& z) {
  uint32_t packed = 0;
  for (int c = 0; c < 4; ++c) packed |= (x[c] & 7u) << (3 * c) | (z[c] & 7u) << (3 * (4 + c));
  return packed;
}
const uint32_t kUnitWeights = pack_weights({2, 2, 2, 2}, {2, 2, 2, 2});

// Array depths the design is built with (the build passes the same values as parameters)
#ifndef WM_CMD_DEPTH
#define WM_CMD_DEPTH 4
#define WM_PIPE_DEPTH 3
#define WM_CPL_DEPTH 4
#endif
constexpr int kCmdDepth = WM_CMD_DEPTH;
constexpr int kPipeDepth = WM_PIPE_DEPTH;
constexpr int kCplDepth = WM_CPL_DEPTH;

struct Epoch {
  int distance = 17;
  int window = 34;
  int basis = kBasisBoth;
  bool codecap = false;
  bool erasure = false;
  bool logical = false;
  uint32_t weights = kUnitWeights;
  bool corr = false;
  bool leak = false;
};

struct Round {
  std::vector<uint8_t> x_events;   // tile order
  std::vector<uint8_t> z_events;   // tile order, rotated array
  std::vector<uint8_t> erasures;   // stored flags, physical, index 17a + b
  std::vector<uint8_t> x_measure;  // measure-qubit leakage flags, tile order
  std::vector<uint8_t> z_measure;  // tile order, rotated array
  bool every_flag = false;         // every flag of the round set
  bool eor = false;
  bool eor_by_mark = false;
  int epoch = 0;
  bool run_start = false;
  int stagger = 0;
};

struct Beat {
  int layer;
  std::vector<uint8_t> defect;
  std::vector<uint8_t> erasure;
  std::vector<uint8_t> time;
};

struct Window {
  int stream, basis;
  uint32_t first;
  int layers, commit;
  bool final_window, first_of_run;
  int distance;
  bool logical, last_basis;
  bool corr;
};

struct Activity {
  uint64_t start, end;  // inclusive, end < start means empty
};

struct TokenPlan {
  uint64_t time;
  int root;
  int chain;
};

int tile_of(int r, int m) { return r * kSlots + m; }

bool tile_in_code(int t, int d) {
  int r = t / kSlots, m = t % kSlots;
  return r <= d && m <= (d - 3) / 2;
}

// Boundary qubit pairs of the X plaquettes (i, 1), i odd, and (i, d - 1), i
// even, as physical indices r * d + c
std::vector<std::pair<int, int>> boundary_pairs(int d) {
  std::vector<std::pair<int, int>> pairs;
  for (int i = 1; i < d; ++i) {
    if (i % 2 == 1 && i <= d - 2) pairs.push_back({(i - 1) * d, i * d});
    if (i % 2 == 0) pairs.push_back({(i - 1) * d + d - 1, i * d + d - 1});
  }
  return pairs;
}

// Marks of one layer with every boundary pair marked in full once either qubit is
std::vector<uint8_t> widen(const std::vector<uint8_t>& marks, int d) {
  std::vector<uint8_t> wide = marks;
  for (const auto& pair : boundary_pairs(d)) {
    if (marks[pair.first] || marks[pair.second]) wide[pair.first] = wide[pair.second] = 1;
  }
  return wide;
}

class Bench {
 public:
  Bench(uint32_t seed, const std::string& name, Vkuf_window_manager* shared = nullptr)
      : rng_(seed), name_(name), seed_(seed) {
    owned_ = shared == nullptr;
    dut_ = owned_ ? new Vkuf_window_manager : shared;
    buffer_.assign(kBufRows, std::vector<uint32_t>(kBufWords, 0));
  }
  ~Bench() {
    if (owned_) {
      dut_->final();
#if VM_COVERAGE
      // The context keeps pointers into the model, so they go before it does
      static int coverage_files = 0;
      VerilatedCovContext* coverage = Verilated::defaultContextp()->coveragep();
      coverage->write("coverage_wm_" + std::to_string(coverage_files++) + ".dat");
      coverage->clear();
#endif
      delete dut_;
    }
  }
  Vkuf_window_manager* dut() { return dut_; }

  // Scenario knobs
  std::vector<Epoch> settings;       // sets software writes; the first is in force from reset
  double open_rate = 0;              // a notice opens a new epoch with one of the sets
  double switch_rate = 0;            // a run start with every run ended switches the format
  int streams = 1;
  int rounds_per_stream = 200;
  uint32_t round_period = 37;
  double notice_rate = 0.3;
  double mark_rate = 0.01;
  double mark_with_notice_rate = 0;  // end mark of the same stream with a notice
  uint64_t quiet_from = 0;           // no notice or mark for quiet_cycles from this cycle
  uint64_t quiet_cycles = 0;
  int max_run = 80;
  int max_grow = 3;
  int max_activity = 20;
  int token_burst = 0;               // tokens of a directed burst (first MERGE)
  int wb_delay_max = 200;
  double desc_ready_rate = 0.7;
  uint64_t cycle_limit = 2000000;
  uint64_t stop_after = 0;           // leave in mid-traffic after this many cycles
  bool notice_first_cycle = false;   // a round notice in the first cycle after reset
  bool start_together = false;       // every stream's first round in the first cycles
  double sent_rate = 0.5;            // a record reported sent in a cycle
  uint64_t sent_hold_from = 0;       // no record sent for sent_hold_cycles from this cycle
  uint64_t sent_hold_cycles = 0;
  bool hold_at_final = false;        // the hold waits for a final window holding every
                                     // unreleased round of an epoch that no new round carries
  bool require_multi_epoch = false;  // a window whose rounds carry several epochs must be seen
  bool require_weights = false;      // weighted, split-basis and weights-only windows must be seen

  int required_load_classes = 0;     // bit c: a window of load class c must be seen
  int fold_delay_max = 40;           // cycles from the X peel's end to the fold report
  bool require_corr = false;         // correlated windows and their corner cases must be seen
  double every_flag_rate = 0;        // a LEAK round has every flag set
  bool require_leak = false;         // the time-erasure cases of LEAK windows must be seen
  bool require_every_flag = false;   // distance-17 layers with every flag set, both bases

  int errors = 0;

  int run() {
    reset();
    if (notice_first_cycle) {
      force_notice_ = true;
    }
    while (!all_done()) {
      if (stop_after != 0 && cycle_ >= stop_after) {
        std::printf("[%s seed %u] left in mid-traffic at cycle %llu, %d windows, errors %d\n",
                    name_.c_str(), seed_, (unsigned long long)cycle_, windows_, errors);
        return errors;
      }
      step();
      if (cycle_ >= cycle_limit) {
        fail("watchdog: cycle limit reached with rounds outstanding");
        break;
      }
      if (errors > 20) break;
    }
    // The last sent rounds free their epochs two cycles after their pulse
    for (int i = 0; i < 3 && errors == 0; ++i) step();
    if (dut_->epoch_in_use != 0) fail("an epoch is still in use with every round sent");
    report();
    return errors;
  }

 private:
  Vkuf_window_manager* dut_;
  bool owned_ = true;
  bool force_notice_ = false;
  std::mt19937_64 rng_;
  std::string name_;
  uint32_t seed_;
  uint64_t cycle_ = 0;
  // Marks and the fold report draw from their own generator, so the other
  // stimulus of a scenario is the same with or without them
  std::mt19937_64 mark_rng_{seed_ ^ 0x5bd1e995u};

  // Buffer
  std::vector<std::vector<uint32_t>> buffer_;
  bool read_phase_ = false;
  bool rdata_valid_ = false;
  std::vector<uint32_t> rdata_ = std::vector<uint32_t>(kBufWords, 0);

  // Round timer mirror. The last count of a round is registered from the low
  // 16 bits of the period, and reset loads the one of the reset period.
  static constexpr uint32_t kResetLast = 575 - 1;
  uint32_t timer_ = 0;
  uint32_t last_ = kResetLast;
  bool tick_now() const { return timer_ >= last_; }
  static uint32_t last_count(uint32_t period) {
    const uint32_t low = period & 0xffff;
    return low > 1 ? low - 1 : 0;
  }
  uint64_t ticks_ = 0;
  int phase_g_ = 0;
  int newest_epoch_ = 0;
  int advance_phase(int g) const {
    int newest_half = epochs[newest_epoch_].window / 2;
    return (g + 1 >= newest_half) ? 0 : g + 1;
  }

  // Ingest
  std::vector<std::map<uint32_t, Round>> rounds_{kStreams};
  uint32_t noticed_[kStreams] = {};
  uint32_t released_[kStreams] = {};
  bool run_open_[kStreams] = {};
  int run_left_[kStreams] = {};
  int latest_stagger_[kStreams] = {};
  int produced_[kStreams] = {};

  // Epoch table: sets open at a notice into the entry after the newest, once it is free
  std::vector<Epoch> epochs{4};
  int epochs_opened_ = 0;
  int format_switches_ = 0;
  size_t switch_turn_ = 0;

  bool any_run_open() const {
    for (int s = 0; s < streams; ++s)
      if (run_open_[s]) return true;
    return false;
  }

  void maybe_open_epoch() {
    bool switch_now = !any_run_open() && uniform() < switch_rate;
    if (!switch_now && (open_rate == 0 || uniform() >= open_rate)) return;
    int next = (newest_epoch_ + 1) % 4;
    if ((dut_->epoch_in_use >> next) & 1) return;  // refused, every epoch in use
    // Format switches take the sets in turn, so every format is decoded
    Epoch set = switch_now ? settings[++switch_turn_ % settings.size()]
                           : settings[pick(0, (int)settings.size() - 1)];
    const Epoch& newest = epochs[newest_epoch_];
    bool format = set.distance != newest.distance || set.erasure != newest.erasure ||
                  set.leak != newest.leak;
    if (format && any_run_open()) {
      // A format change waits for every run to end, so only the other fields apply now
      set.distance = newest.distance;
      set.erasure = newest.erasure;
      set.leak = newest.leak;
      format = false;
    }
    epochs[next] = set;
    newest_epoch_ = next;
    epochs_opened_++;
    format_switches_ += format;
  }

  // Expected windows
  uint32_t pointer_[kStreams] = {};
  bool fresh_[kStreams] = {true, true, true, true};
  bool second_pending_[kStreams] = {};
  Epoch window_setting_[kStreams];
  Window pending_second_[kStreams];
  int multi_epoch_windows_ = 0;
  uint32_t committed_[kStreams] = {};

  // Write-back and release
  struct WriteBack {
    uint64_t due;
    int stream, basis;
    bool last;
    int commit;
  };
  std::deque<WriteBack> writebacks_;
  bool wb_outstanding_[kStreams][2] = {};
  uint64_t wb_done_cycle_[kStreams][2] = {};
  struct Release {
    int stream, count;
  };
  std::deque<Release> releases_;

  // Output stand-in: last-basis records in the order the commit unit sends them
  struct Record {
    int stream;
    uint32_t seq;
  };
  std::deque<Record> unsent_;
  bool sent_now_ = false;
  Record sent_record_{};
  bool hold_started_ = false;

  // Epoch use: noticed rounds per epoch, less the sent ones. A round sent in
  // cycle t is taken off after cycle t + 1, so the count seen in cycle n holds
  // the notices up to n - 1 and the sent pulses up to n - 2, which is exactly
  // what epoch_in_use must show.
  int carried_[4] = {};
  int sent_epoch_previous_ = -1;
  int unreleased_[4] = {};
  uint64_t held_after_release_ = 0;  // cycles an epoch's rounds were all released but not sent
  uint64_t epochs_freed_ = 0;

  // Array
  enum class Phase { Idle, Load, Merge, Grow, Peel };
  Phase phase_ = Phase::Idle;
  int prev_cmd_ = 0;
  uint64_t load_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t last_cmd_cycle_ = 0;
  std::vector<Beat> beats_;
  int cfg_distance_ = 0, cfg_layers_ = 0, cfg_commit_ = 0;
  bool cfg_final_ = false, cfg_time_ = false;
  int cfg_basis_ = 0;
  uint32_t cfg_weights_ = 0;
  int weighted_windows_ = 0;      // decodes under weights other than all 2
  int split_basis_windows_ = 0;   // Z decodes whose weights differ from the X weights
  int weights_only_changes_ = 0;  // windows whose epoch differs from the last only in weights
  Epoch last_setting_[kStreams];
  bool last_setting_valid_[kStreams] = {};
  int grow_target_ = 0, grows_seen_ = 0, grow_pulses_ = 0;
  std::vector<Activity> activity_;
  std::deque<TokenPlan> token_plan_;
  std::deque<std::pair<int, int>> toggles_expected_;
  std::deque<std::pair<uint64_t, int>> toggles_issued_;  // issue cycle, chain depth
  std::deque<int> token_chain_;                          // chain depth of accepted tokens
  std::deque<bool> cpl_line_;
  bool merges_with_tokens_ = false;
  bool burst_done_ = false;
  int tokens_accepted_ = 0;
  bool token_present_ = false;
  TokenPlan token_now_{};

  // Peel and descriptors
  bool peel_running_ = false;
  uint64_t peel_end_ = 0;
  // Contact pass of the peeling engine: one beat a layer from contact_start_
  bool contact_planned_ = false;
  uint64_t contact_start_ = 0;
  bool contact_now_ = false;
  int contact_layer_ = 0;
  int contact_passes_ = 0;
  int contact_beats_ = 0;
  bool peel_done_now_ = false;
  bool expect_stat_ = false;
  uint64_t expect_cycles_ = 0;
  bool desc_seen_for_window_ = false;
  int windows_ = 0;
  int decodes_ = 0;

  // Commit stand-in for correlated windows: the marks of the X window, its
  // fold report and the mark read port
  bool corr_scenario_ = false;
  bool corr_x_peel_ = false;        // the engine runs the X basis of a correlated window
  bool corr_z_next_ = false;        // the next LOAD is the Z basis of that window
  bool corr_z_load_ = false;        // the window being loaded or decoded is such a Z basis
  bool fold_pending_ = false;
  uint64_t fold_at_ = 0;
  uint64_t fold_cycle_ = 0;
  uint64_t x_peel_end_ = 0;
  bool marks_ready_ = false;
  bool marks_ready_before_ = false;  // marks_ready of the cycle before
  bool marks_drop_ = false;
  std::vector<std::vector<uint8_t>> marks_;         // per layer, physical r * d + c
  std::vector<std::vector<uint8_t>> window_marks_;  // those of the Z basis being decoded
  int mark_next_ = 0;
  bool mark_answer_ = false;
  int mark_answer_layer_ = 0;
  int corr_z_windows_[2] = {};  // erasure off, on
  std::set<int> corr_distances_;
  int mark_reads_ = 0;
  int fold_limited_ = 0;  // Z LOADs that waited in the write-back wait for the fold report
  int later_loads_ = 0;   // Z LOADs later than the fold report
  int left_single_ = 0, right_single_ = 0, marked_flagged_ = 0;

  // Leakage flags seen in the expected beats
  bool row3_written_[kSlotsPerStream] = {};  // large slots whose round holds measure flags
  int leak_windows_ = 0;
  int time_windows_ = 0;          // windows with a time-erasure bit
  int final_ignored_ = 0;         // final windows: newest layer flagged but zero, earlier bits set
  int open_newest_ = 0;           // non-final windows with a bit on the newest layer
  int codecap_ignored_ = 0;       // code-capacity windows with flags in their rows
  int z_tail_beats_ = 0;          // Z beats with a bit on a tile from 112 on
  int every_flag_layers_[2] = {}; // distance-17 layers with every flag set, per basis
  int corr_leak_windows_ = 0;     // correlated Z decodes with LEAK on and erasure off
  int corr_leak_both_ = 0;        // qubits of those both flagged and marked

  // First windows of the first runs
  int first_layers_[kStreams] = {};
  bool first_final_[kStreams] = {};
  uint64_t first_tick_[kStreams] = {};

  // Budget figures: two-cycle class, erasure d 11..15, erasure d 17, then
  // LEAK on at d 3..9, d 11..15 and d 17
  static constexpr int kLoadClasses = 6;
  double worst_load_per_layer_[kLoadClasses] = {};
  long worst_excess_[kLoadClasses] = {-1000, -1000, -1000, -1000, -1000, -1000};
  int load_windows_[kLoadClasses] = {};
  int worst_beat_spacing_[kLoadClasses] = {};
  uint64_t previous_beat_cycle_ = 0;
  int beat_spacing_ = 0;  // longest spacing of the load beats of the open window
  int worst_quiet_phase_ = 0;
  int best_quiet_phase_ = 1 << 30;
  uint64_t max_decode_ = 0;

  void fail(const std::string& what) {
    errors++;
    if (errors <= 20) {
      std::printf("[%s seed %u] cycle %llu: %s\n", name_.c_str(), seed_,
                  (unsigned long long)cycle_, what.c_str());
    }
  }

  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  double mark_uniform() { return std::uniform_real_distribution<double>(0, 1)(mark_rng_); }
  int mark_pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(mark_rng_); }

  // Mask rows the X decode of a correlated window leaves: some rows never
  // written, and none at or above the commit layers
  void make_marks(const Window& w) {
    const int d = w.distance;
    const double densities[3] = {0.03, 0.1, 0.3};
    const double density = densities[mark_pick(0, 2)];
    marks_.assign(w.layers, std::vector<uint8_t>(d * d, 0));
    for (int l = 0; l < w.commit; ++l) {
      if (mark_uniform() < 0.15) continue;
      for (int n = 0; n < d * d; ++n) marks_[l][n] = mark_uniform() < density;
    }
    corr_x_peel_ = true;
  }

  // Commit stand-in: fold report and mark read answers, and noise on the
  // read data in every cycle without an answer. With no correlated epoch in
  // the scenario the fold report is noise too, which no window may follow.
  void drive_marks() {
    if (marks_drop_) {
      marks_ready_ = false;
      marks_drop_ = false;
    }
    if (fold_pending_ && cycle_ >= fold_at_) {
      marks_ready_ = true;
      fold_pending_ = false;
      fold_cycle_ = cycle_;
    }
    if (!corr_scenario_) marks_ready_ = mark_rng_() & 1;
    dut_->marks_ready = marks_ready_;
    // The word above the top bit stays clean, as the model expects of its inputs
    for (int w = 0; w < (kDataBits + 31) / 32; ++w) dut_->mark_rd_data[w] = (uint32_t)mark_rng_();
    dut_->mark_rd_data[kDataBits / 32] &= (1u << (kDataBits % 32)) - 1;
    if (mark_answer_) {
      const std::vector<uint8_t>& row = window_marks_.at(mark_answer_layer_);
      for (int w = 0; w < (kDataBits + 31) / 32; ++w) dut_->mark_rd_data[w] = 0;
      for (int n = 0; n < (int)row.size(); ++n)
        if (row[n]) dut_->mark_rd_data[n / 32] |= 1u << (n % 32);
    }
  }

  // A mark read comes with the acceptance of its layer's last buffer row
  void check_mark_read() {
    bool answer = false;
    if (!dut_->mark_rd_valid) {
      if (dut_->mark_rd_last) fail("mark_rd_last without a mark read");
      mark_answer_ = false;
      return;
    }
    const int layer = dut_->mark_rd_layer;
    mark_reads_++;
    if (!corr_z_load_ || phase_ != Phase::Load) {
      fail("mark read of layer " + std::to_string(layer) +
           " outside the Z LOAD of a correlated window");
    } else {
      if (!marks_ready_) fail("mark read without the fold report");
      if (layer != mark_next_)
        fail("mark read of layer " + std::to_string(layer) + ", want " + std::to_string(mark_next_));
      const bool last = layer == cfg_layers_ - 1;
      if ((bool)dut_->mark_rd_last != last)
        fail("mark_rd_last " + std::to_string(dut_->mark_rd_last) + " at layer " +
             std::to_string(layer) + " of " + std::to_string(cfg_layers_));
      const int s = dut_->desc_stream;
      const uint32_t first = dut_->desc_first_seq;
      const Epoch& setting = epochs[rounds_[s].at(first).epoch];
      const int slot = (first + layer) % kSlotsPerStream;
      const int last_row = setting.leak ? 3 : setting.erasure ? 2 : 1;
      const int want = cfg_distance_ > kSmallDistMax ? 4 * slot + last_row
                                                      : s * kSlotsPerStream + slot;
      if (!(dut_->br_valid && dut_->br_ready) || (int)dut_->br_addr != want)
        fail("mark read of layer " + std::to_string(layer) + " not with its last buffer row");
      if (layer < (int)window_marks_.size()) {
        answer = true;
        mark_answer_layer_ = layer;
      }
      mark_next_ = layer + 1;
      if (dut_->mark_rd_last) marks_drop_ = true;
    }
    mark_answer_ = answer;
  }

  // Bits of wide ports
  static bool get_bit(const uint32_t* words, int bit) { return (words[bit / 32] >> (bit % 32)) & 1; }
  static void set_bit(std::vector<uint32_t>& row, int bit, bool value) {
    if (value) row[bit / 32] |= 1u << (bit % 32);
    else row[bit / 32] &= ~(1u << (bit % 32));
  }

  bool all_done() const {
    for (int s = 0; s < streams; ++s) {
      if (produced_[s] < rounds_per_stream || run_open_[s]) return false;
      if (committed_[s] != noticed_[s] || released_[s] != noticed_[s]) return false;
    }
    return phase_ == Phase::Idle && !peel_running_ && unsent_.empty();
  }

  void reset() {
    for (const Epoch& set : settings) corr_scenario_ = corr_scenario_ || set.corr;
    for (int e = 0; e < 4; ++e) epochs[e] = settings[0];
    newest_epoch_ = 0;
    dut_->rst_n = 0;
    dut_->clk = 0;
    set_idle_inputs();
    for (int i = 0; i < 4; ++i) {
      dut_->eval();
      if (dut_->token_ready) fail("token_ready high during reset");
      dut_->clk = 1;
      dut_->eval();
      dut_->clk = 0;
      dut_->eval();
    }
    dut_->rst_n = 1;
    timer_ = 0;
    last_ = kResetLast;
    ticks_ = 0;
    phase_g_ = 0;
    read_phase_ = false;
    for (int i = 0; i < kCplDepth; ++i) cpl_line_.push_back(false);
  }

  void set_idle_inputs() {
    dut_->rnd_valid = 0;
    dut_->rnd_stream = 0;
    dut_->rnd_eor = 0;
    dut_->rnd_epoch = 0;
    dut_->eor_mark_valid = 0;
    dut_->eor_mark_stream = 0;
    dut_->br_ready = 0;
    dut_->br_rdata_valid = 0;
    dut_->wb_done = 0;
    dut_->wb_done_stream = 0;
    dut_->wb_done_basis = 0;
    dut_->round_period = round_period;
    dut_->newest_window = epochs[newest_epoch_].window;
    dut_->peel_done = 0;
    dut_->peel_acc_valid = 0;
    dut_->peel_acc_op = 0;
    dut_->peel_acc_layer = 0;
    dut_->peel_acc_tile = 0;
    dut_->peel_contact_valid = 0;
    dut_->peel_contact_layer = 0;
    dut_->desc_ready = 0;
    dut_->sent_valid = 0;
    dut_->sent_stream = 0;
    dut_->sent_seq = 0;
    dut_->token_valid = 0;
    dut_->token_root = 0;
    dut_->cpl_active = 0;
    dut_->cpl_odd = 0;
    dut_->marks_ready = 0;
    for (int w = 0; w < (kDataBits + 31) / 32; ++w) dut_->mark_rd_data[w] = 0;
    drive_epoch();
  }

  void drive_epoch() {
    const Epoch& e = epochs[dut_->epoch_sel & 3];
    dut_->epoch_distance = e.distance;
    dut_->epoch_window = e.window;
    dut_->epoch_basis = e.basis;
    dut_->epoch_codecap = e.codecap;
    dut_->epoch_erasure = e.erasure;
    dut_->epoch_leak = e.leak;
    dut_->epoch_logical = e.logical;
    dut_->epoch_corr = e.corr;
    dut_->epoch_weights = e.weights;
  }

  void settle() {
    dut_->eval();
    drive_epoch();
    dut_->eval();
  }

  // Ingest stand-in: write rows, then the notice
  void make_round(int s, bool eor) {
    uint32_t seq = noticed_[s];
    const Epoch& e = epochs[newest_epoch_];
    int d = e.distance;
    Round r;
    r.x_events.assign(kTiles, 0);
    r.z_events.assign(kTiles, 0);
    r.erasures.assign(kDataBits, 0);
    r.x_measure.assign(kTiles, 0);
    r.z_measure.assign(kTiles, 0);
    double density = uniform() < 0.1 ? 1.0 : 0.15;
    for (int t = 0; t < kTiles; ++t) {
      if (!tile_in_code(t, d)) continue;
      r.x_events[t] = uniform() < density;
      r.z_events[t] = uniform() < density;
    }
    // With LEAK on the erasure field holds the stored flags, which ingest
    // builds from the erasure and data-qubit leakage flags
    r.every_flag = e.leak && uniform() < every_flag_rate;
    if (e.erasure || e.leak) {
      for (int a = 0; a < d; ++a)
        for (int b = 0; b < d; ++b)
          r.erasures[a * kDataCols + b] = r.every_flag || uniform() < 0.1;
    }
    if (e.leak) {
      const double flag_density = uniform() < 0.3 ? 0.02 : 0.1;
      for (int t = 0; t < kTiles; ++t) {
        if (!tile_in_code(t, d)) continue;
        r.x_measure[t] = r.every_flag || uniform() < flag_density;
        r.z_measure[t] = r.every_flag || uniform() < flag_density;
      }
    }
    r.eor = eor;
    r.epoch = newest_epoch_;
    r.run_start = !run_open_[s];
    int slot = seq % kSlotsPerStream;
    if (d <= kSmallDistMax) {
      std::vector<uint32_t> row(kBufWords, 0);
      for (int rr = 0; rr <= 9; ++rr)
        for (int m = 0; m < 4; ++m) {
          set_bit(row, 0 + rr * 4 + m, r.x_events[tile_of(rr, m)]);
          set_bit(row, 40 + rr * 4 + m, r.z_events[tile_of(rr, m)]);
        }
      for (int a = 0; a < 9; ++a)
        for (int b = 0; b < 9; ++b) set_bit(row, 80 + a * 9 + b, r.erasures[a * kDataCols + b]);
      // Unused bits carry noise so a loader that reads them is caught. With
      // LEAK off that includes the measure-qubit fields.
      int used_top = 161;
      if (e.leak) {
        for (int rr = 0; rr <= 9; ++rr)
          for (int m = 0; m < 4; ++m) {
            set_bit(row, kSmallMxLsb + rr * 4 + m, r.x_measure[tile_of(rr, m)]);
            set_bit(row, kSmallMzLsb + rr * 4 + m, r.z_measure[tile_of(rr, m)]);
          }
        used_top = kSmallMzLsb + 40;
      }
      for (int bit = used_top; bit < 256; ++bit) set_bit(row, bit, uniform() < 0.5);
      buffer_[s * kSlotsPerStream + slot] = row;
    } else {
      std::vector<uint32_t> rx(kBufWords, 0), rz(kBufWords, 0), e0(kBufWords, 0), e3(kBufWords, 0);
      for (int t = 0; t < kTiles; ++t) {
        set_bit(rx, t, r.x_events[t]);
        set_bit(rz, t, r.z_events[t]);
      }
      // Unused bits carry noise so a loader that reads them is caught. With
      // erasure and LEAK off the spill field is unused too. With LEAK on the
      // Z flags of the last 32 tiles overwrite the noise above the spill.
      const bool flags = e.erasure || e.leak;
      int used_top = flags ? kTiles + kSpillBits : kTiles;
      for (int bit = used_top; bit < 256; ++bit) {
        set_bit(rx, bit, uniform() < 0.5);
        set_bit(rz, bit, uniform() < 0.5);
      }
      // Positions past 255 sit above the events of both basis rows
      for (int n = 0; n < kDataBits; ++n) {
        if (n < 256) {
          set_bit(e0, n, r.erasures[n]);
        } else if (flags) {
          set_bit(rx, kTiles + n - 256, r.erasures[n]);
          set_bit(rz, kTiles + n - 256, r.erasures[n]);
        }
      }
      if (e.leak) {
        for (int t = 0; t < kTiles; ++t) {
          set_bit(e3, t, r.x_measure[t]);
          if (t < kLargeMzSplit) set_bit(e3, kLargeMzLsb + t, r.z_measure[t]);
          else set_bit(rz, kLargeMzTailLsb + t - kLargeMzSplit, r.z_measure[t]);
        }
      } else {
        // Row 3 is unused: noise, and the buffer stand-in fails any read of it
        for (int bit = 0; bit < 256; ++bit) set_bit(e3, bit, uniform() < 0.5);
      }
      row3_written_[slot] = e.leak;
      buffer_[4 * slot + 0] = rx;
      buffer_[4 * slot + 1] = rz;
      buffer_[4 * slot + 2] = e0;
      buffer_[4 * slot + 3] = e3;
    }
    if (seq == 0) first_tick_[s] = ticks_ + (tick_now() ? 1 : 0);
    if (r.run_start) {
      // g is read in the cycle after the notice
      dut_->newest_window = epochs[newest_epoch_].window;
      int g = tick_now() ? advance_phase(phase_g_) : phase_g_;
      int half = e.window / 2;
      if (g >= half) g = 0;
      int lead = (s * e.window) / 8;
      r.stagger = ((g - lead) % half + half) % half;
      latest_stagger_[s] = r.stagger;
    }
    rounds_[s][seq] = r;
    run_open_[s] = !eor;
    noticed_[s]++;
    produced_[s]++;
    unreleased_[r.epoch]++;
    dut_->rnd_valid = 1;
    dut_->rnd_stream = s;
    dut_->rnd_eor = eor;
    dut_->rnd_epoch = r.epoch;
  }

  void drive_ingest() {
    dut_->rnd_valid = 0;
    dut_->eor_mark_valid = 0;
    if (cycle_ >= quiet_from && cycle_ < quiet_from + quiet_cycles) return;
    bool forced = force_notice_;
    force_notice_ = false;
    int together = start_together && cycle_ < (uint64_t)streams ? (int)cycle_ : -1;
    if (together >= 0 || forced || uniform() < notice_rate) {
      int s = together >= 0 ? together : pick(0, streams - 1);
      bool room = noticed_[s] - released_[s] < kSlotsPerStream;
      if (room && (produced_[s] < rounds_per_stream || run_open_[s])) {
        if (!run_open_[s]) run_left_[s] = pick(1, max_run);
        maybe_open_epoch();
        bool eor = (--run_left_[s] <= 0) || produced_[s] + 1 >= rounds_per_stream;
        make_round(s, eor);
        if (!eor && uniform() < mark_with_notice_rate) {
          // A dropped final packet of the same stream in the same cycle ends the run on the new round
          Round& newest = rounds_[s][noticed_[s] - 1];
          newest.eor = true;
          newest.eor_by_mark = true;
          run_open_[s] = false;
          dut_->eor_mark_valid = 1;
          dut_->eor_mark_stream = s;
        }
        return;
      }
    }
    if (uniform() < mark_rate) {
      int s = pick(0, streams - 1);
      // A dropped final packet
      if (run_open_[s] && noticed_[s] > 0) {
        Round& newest = rounds_[s][noticed_[s] - 1];
        if (!newest.eor) {
          newest.eor = true;
          newest.eor_by_mark = true;
        }
        run_open_[s] = false;
        dut_->eor_mark_valid = 1;
        dut_->eor_mark_stream = s;
      }
    }
  }

  // Expected images of one layer. The Z basis of a correlated window takes
  // the widened marks of the layer as well.
  void expected_images(const Window& w, int layer, std::vector<uint8_t>& defect,
                       std::vector<uint8_t>& erasure) {
    const Round& r = rounds_[w.stream].at(w.first + layer);
    int d = w.distance;
    defect = (w.basis == kBasisZ) ? r.z_events : r.x_events;
    erasure.assign(kDataBits, 0);
    const bool flags = epochs[r.epoch].erasure || epochs[r.epoch].leak;
    const bool leak_only = epochs[r.epoch].leak && !epochs[r.epoch].erasure;
    const bool marked = w.corr && w.basis == kBasisZ;
    if (!flags && !marked) return;
    std::vector<uint8_t> wide(d * d, 0);
    if (marked) wide = widen(window_marks_.at(layer), d);
    for (int rr = 0; rr < d; ++rr)
      for (int c = 0; c < d; ++c) {
        bool flag = flags && r.erasures[rr * kDataCols + c];
        bool mark = wide[rr * d + c];
        if (marked) {
          left_single_ += c == 0 && mark && !window_marks_[layer][rr * d + c];
          right_single_ += c == d - 1 && mark && !window_marks_[layer][rr * d + c];
          marked_flagged_ += flag && mark;
          corr_leak_both_ += leak_only && flag && mark;
        }
        bool value = flag || mark;
        int a = rr, b = c;
        if (w.basis == kBasisZ) {
          a = d - 1 - c;
          b = rr;
        }
        erasure[a * kDataCols + b] = value;
      }
  }

  // Time-erasure bits of one layer: the basis's measure-qubit flags of the
  // round, in tile order as stored, none without LEAK, in code-capacity mode
  // or on the newest layer of a final window
  std::vector<uint8_t> expected_time(const Window& w, const Epoch& setting, int layer) {
    const Round& r = rounds_[w.stream].at(w.first + layer);
    std::vector<uint8_t> time(kTiles, 0);
    const bool newest_final = w.final_window && layer == w.layers - 1;
    if (!setting.leak || setting.codecap || newest_final) return time;
    return w.basis == kBasisZ ? r.z_measure : r.x_measure;
  }

  // Coverage of the time-erasure cases in a loaded window
  void count_time_cases(const Window& w, const Epoch& setting,
                        const std::vector<std::vector<uint8_t>>& times) {
    if (!setting.leak) return;
    leak_windows_++;
    auto any = [](const std::vector<uint8_t>& bits) {
      for (uint8_t bit : bits)
        if (bit) return true;
      return false;
    };
    bool earlier = false;
    for (int l = 0; l + 1 < w.layers; ++l) earlier = earlier || any(times[l]);
    const bool newest = any(times[w.layers - 1]);
    time_windows_ += earlier || newest;
    open_newest_ += !w.final_window && newest;
    bool flagged = false;
    for (int l = 0; l < w.layers; ++l) {
      const Round& r = rounds_[w.stream].at(w.first + l);
      flagged = flagged || any(w.basis == kBasisZ ? r.z_measure : r.x_measure);
    }
    codecap_ignored_ += setting.codecap && flagged;
    const Round& last = rounds_[w.stream].at(w.first + w.layers - 1);
    final_ignored_ += w.final_window && !setting.codecap && earlier &&
                      any(w.basis == kBasisZ ? last.z_measure : last.x_measure);
    for (int l = 0; l < w.layers; ++l) {
      const Round& r = rounds_[w.stream].at(w.first + l);
      bool tail = false;
      for (int t = kLargeMzSplit; t < kTiles; ++t) tail = tail || times[l][t];
      z_tail_beats_ += w.basis == kBasisZ && tail;
      if (w.distance == 17 && r.every_flag && any(times[l])) every_flag_layers_[w.basis == kBasisZ]++;
    }
  }

  // Expected window of a stream from its commit pointer
  Window expected_window(int s, const Epoch& e, bool& race_allowed, Window& race_window) {
    Window w{};
    w.stream = s;
    w.first = pointer_[s];
    const Round& head = rounds_[s].at(pointer_[s]);
    int k = fresh_[s] ? head.stagger : 0;
    int length = e.window - k;
    int commit = e.window / 2 - k;
    int buffered = noticed_[s] - pointer_[s];
    int limit = std::min(length, buffered);
    int found = -1;
    for (int i = 0; i < limit; ++i) {
      if (rounds_[s].at(pointer_[s] + i).eor) {
        found = i;
        break;
      }
    }
    w.distance = e.distance;
    w.logical = e.logical;
    w.first_of_run = fresh_[s];
    w.basis = (e.basis == kBasisZ) ? kBasisZ : kBasisX;
    w.last_basis = e.basis != kBasisBoth;
    w.corr = e.corr;
    race_allowed = false;
    if (found >= 0) {
      w.layers = found + 1;
      w.commit = found + 1;
      w.final_window = true;
      if (found == length - 1 && rounds_[s].at(pointer_[s] + found).eor_by_mark) {
        race_allowed = true;
        race_window = w;
        race_window.layers = length;
        race_window.commit = commit;
        race_window.final_window = false;
      }
    } else {
      w.layers = length;
      w.commit = commit;
      w.final_window = false;
      if (buffered < length) w.layers = -1;  // not ready
    }
    return w;
  }

  bool same_window(const Window& a, const Window& b) {
    return a.stream == b.stream && a.basis == b.basis && a.first == b.first &&
           a.layers == b.layers && a.commit == b.commit && a.final_window == b.final_window &&
           a.first_of_run == b.first_of_run && a.distance == b.distance &&
           a.logical == b.logical && a.last_basis == b.last_basis && a.corr == b.corr;
  }

  std::string describe(const Window& w) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "stream %d basis %d first %u layers %d commit %d final %d fresh %d d %d log %d "
                  "last %d corr %d",
                  w.stream, w.basis, w.first, w.layers, w.commit, w.final_window,
                  w.first_of_run, w.distance, w.logical, w.last_basis, w.corr);
    return text;
  }

  void on_descriptor() {
    Window got{};
    got.stream = dut_->desc_stream;
    got.basis = dut_->desc_basis;
    got.first = dut_->desc_first_seq;
    got.layers = dut_->desc_layers;
    got.commit = dut_->desc_commit_layers;
    got.final_window = dut_->desc_final;
    got.first_of_run = dut_->desc_first_of_run;
    got.distance = dut_->desc_distance;
    got.logical = dut_->desc_logical;
    got.last_basis = dut_->desc_last_basis;
    got.corr = dut_->desc_corr;
    int s = got.stream;
    if (s >= streams) {
      fail("descriptor for an unused stream");
      return;
    }
    const bool second_basis = second_pending_[s];
    if (second_pending_[s]) {
      Window want = pending_second_[s];
      second_pending_[s] = false;
      if (!same_window(got, want)) fail("second basis: got " + describe(got) + " want " + describe(want));
    } else {
      // The window is decoded under the epoch of its first round, whatever its other rounds carry
      const Round& head = rounds_[s].at(pointer_[s]);
      const Epoch& setting = epochs[head.epoch];
      bool race = false;
      Window alt{};
      Window want = expected_window(s, setting, race, alt);
      if (want.layers < 0) {
        fail("window taken before it is ready: " + describe(got));
        return;
      }
      if (!same_window(got, want) && !(race && same_window(got, alt)))
        fail("window: got " + describe(got) + " want " + describe(want));
      for (int l = 1; l < got.layers; ++l) {
        if (rounds_[s].at(got.first + l).epoch != head.epoch) {
          multi_epoch_windows_++;
          break;
        }
      }
      if (got.first == 0 && got.first_of_run) {
        first_layers_[s] = got.layers;
        first_final_[s] = got.final_window;
      }
      pointer_[s] += got.commit;
      committed_[s] += got.commit;
      fresh_[s] = got.final_window;
      window_setting_[s] = setting;
      if (setting.basis == kBasisBoth) {
        second_pending_[s] = true;
        pending_second_[s] = got;
        pending_second_[s].basis = kBasisZ;
        pending_second_[s].last_basis = true;
      }
    }
    // Array configuration of this window
    if (cfg_distance_ != got.distance || cfg_layers_ != got.layers || cfg_commit_ != got.commit ||
        cfg_final_ != got.final_window) {
      fail("array configuration differs from the descriptor");
    }
    int epoch = rounds_[s].at(got.first).epoch;
    if (cfg_time_ != !window_setting_[s].codecap) fail("cfg_time_edges wrong");
    // Basis and the four class weights of that basis, from the window's epoch
    uint32_t want_weights = (window_setting_[s].weights >> (got.basis == kBasisZ ? 12 : 0)) & 0xfff;
    if (cfg_basis_ != (got.basis == kBasisZ ? 1 : 0)) fail("cfg_basis wrong");
    if (cfg_weights_ != want_weights) {
      char text[120];
      std::snprintf(text, sizeof text, "cfg_weights 0x%03x, want 0x%03x (basis %d)", cfg_weights_,
                    want_weights, got.basis);
      fail(text);
    }
    if (want_weights != (kUnitWeights & 0xfff)) weighted_windows_++;
    if (got.basis == kBasisZ && (window_setting_[s].weights >> 12) != (window_setting_[s].weights & 0xfff))
      split_basis_windows_++;
    if (!second_basis) {
      const Epoch& a = window_setting_[s];
      const Epoch& b = last_setting_[s];
      if (last_setting_valid_[s] && a.weights != b.weights && a.distance == b.distance &&
          a.window == b.window && a.basis == b.basis && a.codecap == b.codecap &&
          a.erasure == b.erasure && a.logical == b.logical)
        weights_only_changes_++;
      last_setting_[s] = a;
      last_setting_valid_[s] = true;
    }
    // Marks of a correlated X window; the Z basis has read one per layer
    if (got.corr && got.basis == kBasisX) make_marks(got);
    if (got.corr && got.basis == kBasisZ) {
      if (!corr_z_load_) fail("Z descriptor of a correlated window without its marked LOAD");
      if (mark_next_ != got.layers)
        fail(std::to_string(mark_next_) + " mark reads for " + std::to_string(got.layers) + " layers");
      corr_z_windows_[epochs[rounds_[s].at(got.first).epoch].erasure ? 1 : 0]++;
      corr_leak_windows_ += window_setting_[s].leak && !window_setting_[s].erasure;
      corr_distances_.insert(got.distance);
    } else if (corr_z_load_) {
      fail("marked LOAD for a window other than the Z basis of a correlated window");
    }
    // Loaded layers
    if ((int)beats_.size() != got.layers) {
      fail("load beats " + std::to_string(beats_.size()) + " for " + std::to_string(got.layers) +
           " layers");
    } else {
      std::vector<std::vector<uint8_t>> times;
      for (int l = 0; l < got.layers; ++l) {
        std::vector<uint8_t> defect, erasure;
        expected_images(got, l, defect, erasure);
        times.push_back(expected_time(got, window_setting_[s], l));
        if (beats_[l].layer != l) fail("load beat out of order");
        if (beats_[l].defect != defect) fail("load_defect wrong at layer " + std::to_string(l));
        if (beats_[l].erasure != erasure) fail("load_erasure wrong at layer " + std::to_string(l));
        if (beats_[l].time != times.back())
          fail("load_time_erasure wrong at layer " + std::to_string(l) + " of " +
               std::to_string(got.layers) + (got.final_window ? " (final)" : ""));
      }
      count_time_cases(got, window_setting_[s], times);
    }
    // LOAD waited for the write-back of the previous window of this stream and basis
    int b = got.basis == kBasisZ ? 1 : 0;
    if (wb_outstanding_[s][b] || (wb_done_cycle_[s][b] != 0 && wb_done_cycle_[s][b] >= load_cycle_))
      fail("LOAD before the write-back of the previous window");
    // Load length against the budget rate
    int load_class = 0;
    if (epochs[epoch].erasure && got.distance > kSmallDistMax) load_class = got.distance == 17 ? 2 : 1;
    if (epochs[epoch].erasure && got.distance <= kSmallDistMax) load_class = 0;
    if (epochs[epoch].leak)
      load_class = got.distance <= kSmallDistMax ? 3 : got.distance == 17 ? 5 : 4;
    const int rate[kLoadClasses] = {2, 4, 4, 2, 6, 6};
    long span = static_cast<long>(last_beat_cycle_ - load_cycle_);
    long excess = span - static_cast<long>(rate[load_class]) * got.layers;
    worst_excess_[load_class] = std::max(worst_excess_[load_class], excess);
    load_windows_[load_class]++;
    worst_beat_spacing_[load_class] = std::max(worst_beat_spacing_[load_class], beat_spacing_);
    if (beat_spacing_ > rate[load_class])
      fail("load beats " + std::to_string(beat_spacing_) + " cycles apart, above the rate of " +
           std::to_string(rate[load_class]));
    if (got.layers >= 10) {
      double per_layer = double(span) / got.layers;
      worst_load_per_layer_[load_class] = std::max(worst_load_per_layer_[load_class], per_layer);
    }
    wb_outstanding_[s][b] = true;
    writebacks_.push_back({0, s, got.basis, got.last_basis, got.commit});
    if (got.last_basis) {
      for (int l = 0; l < got.commit; ++l) unsent_.push_back({s, got.first + l});
    }
    if (hold_at_final && !hold_started_ && cycle_ >= sent_hold_from && got.final_window &&
        got.last_basis && epoch != newest_epoch_) {
      int inside = 0;
      for (int l = 0; l < got.commit; ++l) inside += rounds_[s].at(got.first + l).epoch == epoch;
      if (inside == unreleased_[epoch]) {
        sent_hold_from = cycle_ + 1;
        hold_started_ = true;
      }
    }
    windows_++;
  }

  void schedule_phase(int code, uint64_t now) {
    uint64_t start = now + kCmdDepth + kPipeDepth;
    int length = pick(0, max_activity);
    if (uniform() < 0.3) length = 0;
    activity_.push_back({start, start + length - 1});
    if (code == kCmdMerge) {
      int count = 0;
      if (!burst_done_ && token_burst > 0) {
        count = token_burst;
        burst_done_ = true;
        for (int i = 0; i < count; ++i) token_plan_.push_back({start, i + 1, 3});
        activity_.back().end = start + count;
        return;
      }
      if (uniform() < 0.6) count = pick(1, 8);
      for (int i = 0; i < count; ++i) {
        uint64_t at = start + (length > 0 ? pick(0, length - 1) : 0);
        int root = uniform() < 0.15 ? 0 : pick(1, cfg_layers_ * kTiles);
        insert_token({at, root, 0});
        activity_.back().end = std::max(activity_.back().end, at);
      }
    }
  }

  void insert_token(const TokenPlan& plan) {
    auto it = token_plan_.begin();
    while (it != token_plan_.end() && it->time <= plan.time) ++it;
    token_plan_.insert(it, plan);
  }

  // Nothing of the phase may still be running when the next command leaves
  void check_phase_over(uint64_t now) {
    for (const Activity& a : activity_) {
      if (a.end >= a.start && (a.start >= now || a.end + kCplDepth >= now)) {
        fail("phase ended while the array was active");
        break;
      }
    }
    if (!token_plan_.empty() || token_present_) fail("phase ended with tokens pending");
    if (!toggles_expected_.empty()) fail("phase ended with toggles pending");
    for (auto& issued : toggles_issued_) {
      if (issued.first + kCmdDepth + kPipeDepth >= now) {
        fail("phase ended with a toggle inside a tile pipeline");
        break;
      }
    }
    activity_.clear();
    toggles_issued_.clear();
  }

  void on_command(int code) {
    uint64_t now = cycle_;
    bool quiet_phase = activity_.size() == 1 && activity_[0].end < activity_[0].start &&
                       toggles_issued_.empty();
    int gap = static_cast<int>(now - last_cmd_cycle_);
    switch (code) {
      case kCmdLoad:
        if (phase_ != Phase::Idle) fail("LOAD while a window is open");
        corr_z_load_ = corr_z_next_;
        corr_z_next_ = false;
        mark_next_ = 0;
        if (corr_z_load_) {
          if (!marks_ready_before_) fail("Z LOAD of a correlated window before the fold report");
          if (!dut_->cfg_basis) fail("LOAD after a correlated X window is not its Z basis");
          window_marks_ = marks_;
          fold_limited_ += fold_cycle_ + 1 == now && fold_cycle_ > x_peel_end_ + 1;
          later_loads_ += fold_cycle_ + 1 < now;
        }
        phase_ = Phase::Load;
        load_cycle_ = now;
        beats_.clear();
        beat_spacing_ = 0;
        cfg_distance_ = dut_->cfg_distance;
        cfg_layers_ = dut_->cfg_layers;
        cfg_commit_ = dut_->cfg_commit_layers;
        cfg_final_ = dut_->cfg_final;
        cfg_time_ = dut_->cfg_time_edges;
        cfg_basis_ = dut_->cfg_basis;
        cfg_weights_ = dut_->cfg_weights;
        grow_target_ = pick(0, max_grow);
        grows_seen_ = 0;
        grow_pulses_ = 0;
        desc_seen_for_window_ = false;
        break;
      case kCmdMerge:
        if (phase_ == Phase::Load) {
          if ((int)beats_.size() != cfg_layers_) fail("MERGE before every layer was loaded");
          if (now < last_beat_cycle_ + kPipeDepth + 1) fail("MERGE too close to the last load beat");
        } else if (phase_ == Phase::Grow) {
          check_phase_over(now);
        } else {
          fail("MERGE out of order");
        }
        phase_ = Phase::Merge;
        break;
      case kCmdGrow:
        if (phase_ != Phase::Merge) fail("GROW out of order");
        if (grows_seen_ >= grow_target_) fail("GROW with no odd root");
        check_phase_over(now);
        grows_seen_++;
        phase_ = Phase::Grow;
        break;
      case kCmdPeel:
        if (phase_ != Phase::Merge) fail("PEEL out of order");
        if (grows_seen_ < grow_target_) fail("PEEL with an odd root");
        check_phase_over(now);
        phase_ = Phase::Peel;
        break;
      default:
        fail("unknown command");
    }
    if (code != kCmdLoad && prev_cmd_ != kCmdLoad && quiet_phase) {
      worst_quiet_phase_ = std::max(worst_quiet_phase_, gap);
      best_quiet_phase_ = std::min(best_quiet_phase_, gap);
    }
    prev_cmd_ = code;
    last_cmd_cycle_ = now;
    if (code != kCmdLoad) schedule_phase(code, now);
  }

  bool internal_active(uint64_t now) {
    for (const Activity& a : activity_)
      if (a.end >= a.start && now >= a.start && now <= a.end) return true;
    if (token_present_) return true;
    for (const TokenPlan& p : token_plan_)
      if (p.time <= now) return true;
    return false;
  }

  void step() {
    uint64_t now = cycle_;
    // Inputs of this cycle
    set_inputs_for_cycle(now);
    drive_marks();
    settle();

    // Peel pass-through is combinational
    if (peel_running_) {
      if (dut_->acc_valid != dut_->peel_acc_valid || dut_->acc_op != dut_->peel_acc_op ||
          dut_->acc_layer != dut_->peel_acc_layer || dut_->acc_tile != dut_->peel_acc_tile)
        fail("peel access not passed through");
      if (dut_->token_ready) fail("token_ready high during PEEL");
    }

    observe(now);

    // Clock edge
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    if (tick_now()) {
      timer_ = 0;
      ticks_++;
      phase_g_ = advance_phase(phase_g_);
    } else {
      timer_++;
    }
    last_ = last_count(round_period);
    cycle_++;
  }

  void set_inputs_for_cycle(uint64_t now) {
    drive_ingest();
    dut_->newest_window = epochs[newest_epoch_].window;

    // Buffer read port: odd cycles, data one cycle after acceptance
    dut_->br_ready = read_phase_;
    dut_->br_rdata_valid = rdata_valid_;
    for (int w = 0; w < kBufWords; ++w) dut_->br_rdata[w] = rdata_[w];

    // Write-back completions in order, one at a time
    dut_->wb_done = 0;
    if (!writebacks_.empty()) {
      WriteBack& front = writebacks_.front();
      if (front.due == 0) front.due = now + pick(1, wb_delay_max);
      if (now >= front.due) {
        dut_->wb_done = 1;
        dut_->wb_done_stream = front.stream;
        dut_->wb_done_basis = front.basis;
        int b = front.basis == kBasisZ ? 1 : 0;
        wb_outstanding_[front.stream][b] = false;
        wb_done_cycle_[front.stream][b] = now;
        if (front.last) releases_.push_back({front.stream, front.commit});
        writebacks_.pop_front();
      }
    }

    // Tokens from the array
    if (!token_present_ && !token_plan_.empty() && token_plan_.front().time <= now) {
      token_now_ = token_plan_.front();
      token_plan_.pop_front();
      token_present_ = true;
    }
    dut_->token_valid = token_present_;
    dut_->token_root = token_present_ ? token_now_.root : 0;

    // Completion root shows activity CPL_DEPTH cycles late
    cpl_line_.push_back(internal_active(now));
    dut_->cpl_active = cpl_line_.front();
    cpl_line_.pop_front();
    // The tile's odd flag follows a new phase only after the command tree, a
    // scan turn, the probe and its flag register, and then the completion
    // tree. Until then it shows the opposite value, so a phase that ends too
    // early reads it wrong. In GROW the flag is not defined and the next
    // command is MERGE whatever it shows, so there it is random.
    const bool odd = (phase_ == Phase::Merge) && grows_seen_ < grow_target_;
    const bool odd_arrived = now >= last_cmd_cycle_ + kCmdDepth + kCplDepth + 3;
    dut_->cpl_odd = odd_arrived ? odd : !odd;
    if (phase_ == Phase::Grow) dut_->cpl_odd = uniform() < 0.5;

    // Commit takes descriptors with random stalls, and only once the records
    // before them have nearly all left
    dut_->desc_ready = uniform() < desc_ready_rate && unsent_.size() <= 2;

    // Output: last-basis records reported sent in order, none while the port is held
    sent_now_ = false;
    bool held = now >= sent_hold_from && now < sent_hold_from + sent_hold_cycles &&
                (hold_started_ || !hold_at_final);
    if (!unsent_.empty() && !held && uniform() < sent_rate) {
      sent_now_ = true;
      sent_record_ = unsent_.front();
      unsent_.pop_front();
    }
    dut_->sent_valid = sent_now_;
    dut_->sent_stream = sent_record_.stream;
    dut_->sent_seq = sent_record_.seq;

    // Peeling engine
    dut_->peel_done = 0;
    dut_->peel_acc_valid = 0;
    dut_->peel_contact_valid = 0;
    contact_now_ = false;
    if (peel_running_) {
      dut_->peel_acc_valid = uniform() < 0.5;
      dut_->peel_acc_op = pick(0, 2);
      dut_->peel_acc_layer = pick(0, 33);
      dut_->peel_acc_tile = pick(0, kTiles - 1);
      // A contact pass sends layers 0 to cfg_layers - 1 on consecutive
      // cycles and no access with them
      if (contact_planned_ && now >= contact_start_ && now < contact_start_ + cfg_layers_) {
        contact_now_ = true;
        contact_layer_ = static_cast<int>(now - contact_start_);
        dut_->peel_acc_valid = 0;
        dut_->peel_contact_valid = 1;
        dut_->peel_contact_layer = contact_layer_;
      }
      if (now >= peel_end_) {
        dut_->peel_done = 1;
      }
    }
  }

  void observe(uint64_t now) {
    // Buffer handshake
    bool next_valid = false;
    if (dut_->br_valid && dut_->br_ready) {
      if (dut_->cfg_distance > kSmallDistMax && (dut_->br_addr & 3) == 3 &&
          !row3_written_[dut_->br_addr >> 2])
        fail("loader read the unused row 3 of slot " + std::to_string(dut_->br_addr >> 2));
      if (corr_z_next_ && !marks_ready_) fail("buffer read for a correlated Z basis before the fold report");
      rdata_ = buffer_[dut_->br_addr];
      next_valid = true;
    }
    rdata_valid_ = next_valid;
    read_phase_ = !read_phase_;

    // Token handshake
    if (dut_->token_valid && !dut_->token_ready && !peel_running_) fail("token not taken at once");
    if (dut_->token_valid && dut_->token_ready) {
      int root = token_now_.root;
      if (root != 0) {
        toggles_expected_.push_back({(root - 1) / kTiles, (root - 1) % kTiles});
        token_chain_.push_back(token_now_.chain);
      }
      tokens_accepted_++;
      token_present_ = false;
    }

    // Toggles on the access bus
    if (!peel_running_ && dut_->acc_valid) {
      if (dut_->acc_op != kAccTogglePar) fail("access other than TOGGLE_PAR outside PEEL");
      if (toggles_expected_.empty()) {
        fail("unexpected toggle");
      } else {
        auto want = toggles_expected_.front();
        toggles_expected_.pop_front();
        int chain = token_chain_.front();
        token_chain_.pop_front();
        if (dut_->acc_layer != want.first || dut_->acc_tile != want.second) {
          fail("toggle to layer " + std::to_string(dut_->acc_layer) + " tile " +
               std::to_string(dut_->acc_tile) + ", want " + std::to_string(want.first) + "/" +
               std::to_string(want.second));
        }
        toggles_issued_.push_back({now, chain});
        // Some toggles land on a vertex that lost its root role and come back as a token
        if (chain < 2 && phase_ == Phase::Merge && uniform() < 0.3) {
          uint64_t arrive = now + kCmdDepth + kPipeDepth;
          uint64_t at = arrive + pick(0, 3);
          activity_.push_back({arrive, at});
          insert_token({at, pick(1, cfg_layers_ * kTiles), chain + 1});
        }
      }
    }

    // Contact beats pass to the load bus unchanged, over the loader's held data
    if (contact_now_) {
      contact_beats_++;
      if (contact_layer_ == 0) contact_passes_++;
      if (!dut_->load_valid || (int)dut_->load_layer != contact_layer_) {
        fail("contact beat of layer " + std::to_string(contact_layer_) + " shows load_valid " +
             std::to_string(dut_->load_valid) + " layer " + std::to_string(dut_->load_layer));
      } else if (beats_.empty()) {
        fail("contact beat in a window with no load beat");
      } else {
        bool same = true;
        for (int t = 0; t < kTiles; ++t)
          same = same && get_bit(dut_->load_defect.data(), t) == (bool)beats_.back().defect[t];
        for (int n = 0; n < kDataBits; ++n)
          same = same && get_bit(dut_->load_erasure.data(), n) == (bool)beats_.back().erasure[n];
        for (int t = 0; t < kTiles; ++t)
          same = same && get_bit(dut_->load_time_erasure.data(), t) == (bool)beats_.back().time[t];
        if (!same) fail("load data changed during a contact beat");
      }
    } else if (dut_->load_valid && phase_ == Phase::Peel) {
      fail("load beat in PEEL with no contact beat");
    }

    // Commands and load beats
    if (dut_->load_valid && !contact_now_) {
      if (phase_ != Phase::Load) fail("load beat outside LOAD");
      Beat beat;
      beat.layer = dut_->load_layer;
      beat.defect.resize(kTiles);
      beat.erasure.resize(kDataBits);
      beat.time.resize(kTiles);
      for (int t = 0; t < kTiles; ++t) beat.defect[t] = get_bit(dut_->load_defect.data(), t);
      for (int n = 0; n < kDataBits; ++n) beat.erasure[n] = get_bit(dut_->load_erasure.data(), n);
      for (int t = 0; t < kTiles; ++t) beat.time[t] = get_bit(dut_->load_time_erasure.data(), t);
      if (!beats_.empty()) beat_spacing_ = std::max(beat_spacing_, (int)(now - last_beat_cycle_));
      beats_.push_back(beat);
      last_beat_cycle_ = now;
    }
    if (dut_->cmd_valid) on_command(dut_->cmd_code);
    // The first mark read can come in the cycle the LOAD command leaves
    check_mark_read();
    if (phase_ != Phase::Idle && phase_ != Phase::Load) {
      if (dut_->cfg_layers != cfg_layers_ || dut_->cfg_distance != cfg_distance_ ||
          dut_->cfg_basis != cfg_basis_ || dut_->cfg_weights != cfg_weights_)
        fail("configuration changed inside a window");
    }

    // Descriptor and peel
    if (dut_->desc_valid && dut_->desc_ready) {
      if (phase_ != Phase::Peel) fail("descriptor before the PEEL phase");
      if (!activity_.empty()) check_phase_over(now);
      on_descriptor();
      desc_seen_for_window_ = true;
    }
    if (dut_->peel_start) {
      if (!desc_seen_for_window_) fail("peel_start without a descriptor");
      peel_running_ = true;
      peel_end_ = now + pick(2, 60);
      // Half the windows run a contact pass, some from the first engine cycle
      contact_planned_ = uniform() < 0.5;
      if (contact_planned_) {
        contact_start_ = now + 1 + (uniform() < 0.2 ? 0 : pick(1, 20));
        peel_end_ = std::max(peel_end_, contact_start_ + cfg_layers_ + pick(0, 10));
      }
    }
    if (peel_running_ && dut_->peel_done) {
      if (corr_x_peel_) {
        corr_x_peel_ = false;
        corr_z_next_ = true;
        x_peel_end_ = now;
        fold_pending_ = true;
        fold_at_ = now + (mark_uniform() < 0.3 ? 1 : mark_pick(1, fold_delay_max));
      }
      peel_running_ = false;
      contact_planned_ = false;
      expect_stat_ = true;
      expect_cycles_ = now - load_cycle_;
      max_decode_ = std::max(max_decode_, expect_cycles_);
      phase_ = Phase::Idle;
      activity_.clear();
      decodes_++;
    } else if (dut_->stat_window) {
      if (!expect_stat_) fail("stat_window without a window");
      if (dut_->stat_decode_cycles != expect_cycles_)
        fail("stat_decode_cycles " + std::to_string(dut_->stat_decode_cycles) + " want " +
             std::to_string(expect_cycles_));
      if (grow_pulses_ != grow_target_) fail("growth-step pulses differ from GROW phases");
      expect_stat_ = false;
    }
    if (dut_->stat_grow_step) grow_pulses_++;

    // Release
    if (dut_->rel_valid) {
      if (releases_.empty()) {
        fail("unexpected release");
      } else {
        Release want = releases_.front();
        releases_.pop_front();
        if ((int)dut_->rel_stream != want.stream || (int)dut_->rel_count != want.count)
          fail("release stream " + std::to_string(dut_->rel_stream) + " count " +
               std::to_string(dut_->rel_count) + ", want " + std::to_string(want.stream) + " " +
               std::to_string(want.count));
        for (int l = 0; l < want.count; ++l)
          unreleased_[rounds_[want.stream].at(released_[want.stream] + l).epoch]--;
        released_[want.stream] += want.count;
      }
    }

    // Epochs in use, exactly against our count, then the count of the next cycle
    bool held_released = false;
    for (int e = 0; e < 4; ++e) {
      bool in_use = (dut_->epoch_in_use >> e) & 1;
      if (in_use != (carried_[e] > 0)) {
        fail("epoch " + std::to_string(e) + (in_use ? " flagged with " : " not flagged with ") +
             std::to_string(carried_[e]) + " rounds noticed and not sent");
      }
      if (was_in_use_[e] && !in_use) epochs_freed_++;
      was_in_use_[e] = in_use;
      held_released = held_released || (in_use && unreleased_[e] == 0);
    }
    held_after_release_ += held_released;
    if (sent_epoch_previous_ >= 0) carried_[sent_epoch_previous_]--;
    sent_epoch_previous_ = sent_now_ ? rounds_[sent_record_.stream].at(sent_record_.seq).epoch : -1;
    if (dut_->rnd_valid) carried_[dut_->rnd_epoch]++;

    marks_ready_before_ = dut_->marks_ready;

    // Stagger shown
    track_notices(now);
    for (int s = 0; s < streams; ++s) {
      int shown = (dut_->stagger_k >> (6 * s)) & 0x3f;
      if (stagger_settled_[s] && shown != latest_stagger_[s]) {
        fail("STAGGER of stream " + std::to_string(s) + " shows " + std::to_string(shown) +
             ", want " + std::to_string(latest_stagger_[s]));
        stagger_settled_[s] = false;
      }
    }
  }

  // Notices take three cycles to show in the stagger output
  bool stagger_settled_[kStreams] = {};
  uint64_t last_notice_[kStreams] = {};
  bool was_in_use_[4] = {};
  void track_notices(uint64_t now) {
    if (dut_->rnd_valid) {
      last_notice_[dut_->rnd_stream] = now + 1;
      stagger_settled_[dut_->rnd_stream] = false;
    }
    for (int s = 0; s < streams; ++s)
      if (last_notice_[s] != 0 && now >= last_notice_[s] + 2) stagger_settled_[s] = true;
  }

  void report() {
    uint32_t total = 0;
    for (int s = 0; s < streams; ++s) total += committed_[s];
    std::printf("[%s seed %u] %llu cycles, %d windows, %d decodes, %u rounds committed, %d tokens, "
                "errors %d\n",
                name_.c_str(), seed_, (unsigned long long)cycle_, windows_, decodes_, total,
                tokens_accepted_, errors);
    std::printf("[%s seed %u] %d epochs opened (%d format switches), %d windows over several "
                "epochs, %llu epoch releases, %llu cycles with an epoch held only by sent "
                "records\n",
                name_.c_str(), seed_, epochs_opened_, format_switches_, multi_epoch_windows_,
                (unsigned long long)epochs_freed_, (unsigned long long)held_after_release_);
    if (require_multi_epoch && multi_epoch_windows_ == 0)
      fail("no window had rounds of several epochs");
    std::printf("[%s seed %u] %d contact passes, %d contact beats\n", name_.c_str(), seed_,
                contact_passes_, contact_beats_);
    if (decodes_ >= 10 && contact_passes_ == 0)
      fail("no contact pass in " + std::to_string(decodes_) + " decodes");
    std::printf("[%s seed %u] %d weighted decodes, %d Z decodes with weights of their own, %d "
                "windows after a change of weights alone\n",
                name_.c_str(), seed_, weighted_windows_, split_basis_windows_,
                weights_only_changes_);
    if (require_weights &&
        (weighted_windows_ == 0 || split_basis_windows_ == 0 || weights_only_changes_ == 0))
      fail("weighted windows, Z weights or a change of weights alone not seen");
    if (corr_scenario_) {
      std::string distances;
      for (int d : corr_distances_) distances += " " + std::to_string(d);
      std::printf("[%s seed %u] correlated Z decodes: %d with erasure off, %d with erasure on, "
                  "distances%s; %d mark reads; %d LOADs held to the fold report, %d later than "
                  "it; widened-only marks %d left, %d right; %d marked qubits also flagged\n",
                  name_.c_str(), seed_, corr_z_windows_[0], corr_z_windows_[1],
                  distances.c_str(), mark_reads_, fold_limited_, later_loads_, left_single_,
                  right_single_, marked_flagged_);
    }
    if (require_corr && (corr_z_windows_[0] == 0 || corr_z_windows_[1] == 0 || fold_limited_ == 0 ||
                         left_single_ == 0 || right_single_ == 0 || marked_flagged_ == 0))
      fail("correlated decodes with and without erasure, a LOAD held to the fold report, "
           "widening on both sides or a flagged marked qubit not seen");
    if (!corr_scenario_ && mark_reads_ != 0) fail("mark reads in a scenario with no correlated epoch");
    if (hold_at_final && !hold_started_) fail("the output hold never found its final window");
    if (sent_hold_cycles > 0 && held_after_release_ == 0)
      fail("the held output never kept an epoch in use past the release of its rounds");
    std::printf("[%s seed %u] load cycles per layer (windows of 10 layers or more): two-cycle "
                "class %.2f, erasure d 11..15 %.2f, erasure d 17 %.2f; quiet phase %d..%d cycles; "
                "longest decode %llu cycles\n",
                name_.c_str(), seed_, worst_load_per_layer_[0], worst_load_per_layer_[1],
                worst_load_per_layer_[2], best_quiet_phase_ == (1 << 30) ? 0 : best_quiet_phase_,
                worst_quiet_phase_, (unsigned long long)max_decode_);
    if (leak_windows_ > 0) {
      std::printf("[%s seed %u] load cycles per layer with LEAK (windows of 10 layers or more): "
                  "d 3..9 %.2f, d 11..15 %.2f, d 17 %.2f; beats at most %d, %d and %d cycles "
                  "apart\n",
                  name_.c_str(), seed_, worst_load_per_layer_[3], worst_load_per_layer_[4],
                  worst_load_per_layer_[5], worst_beat_spacing_[3], worst_beat_spacing_[4],
                  worst_beat_spacing_[5]);
      std::printf("[%s seed %u] LEAK windows %d, with time erasure %d; open newest layer %d, "
                  "final newest layer ignored %d, code capacity ignored %d; Z beats on tiles "
                  "112 and up %d; distance-17 layers with every flag X %d Z %d; correlated Z "
                  "decodes with LEAK and no erasure %d, %d qubits flagged and marked\n",
                  name_.c_str(), seed_, leak_windows_, time_windows_, open_newest_,
                  final_ignored_, codecap_ignored_, z_tail_beats_, every_flag_layers_[0],
                  every_flag_layers_[1], corr_leak_windows_, corr_leak_both_);
    }
    if (require_leak && (time_windows_ == 0 || open_newest_ == 0 || final_ignored_ == 0 ||
                         codecap_ignored_ == 0 || corr_leak_windows_ == 0 || corr_leak_both_ == 0))
      fail("time erasure on an open newest layer, an ignored final layer, code capacity or a "
           "correlated LEAK window without erasure not seen");
    if (require_every_flag &&
        (every_flag_layers_[0] == 0 || every_flag_layers_[1] == 0 || z_tail_beats_ == 0))
      fail("distance-17 layers with every flag in both bases, or Z flags past tile 111, not seen");
    // Load budget: 2 cycles per layer, 4 with erasure, 6 with LEAK at distance
    // 11 and above, plus a fixed fill of 6 cycles
    const char* classes[kLoadClasses] = {"at 2 cycles per layer", "with erasure at 4 cycles per layer",
                                         "with erasure at distance 17 at 4 cycles per layer",
                                         "with LEAK at distance 9 and below at 2 cycles per layer",
                                         "with LEAK at distance 11 to 15 at 6 cycles per layer",
                                         "with LEAK at distance 17 at 6 cycles per layer"};
    for (int c = 0; c < kLoadClasses; ++c) {
      if (load_windows_[c] == 0) {
        if (required_load_classes & (1 << c))
          fail(std::string("no window loaded ") + classes[c] + ", so its budget was not measured");
        continue;
      }
      std::printf("[%s seed %u] load %s: %d windows, at most %ld cycles over the rate\n",
                  name_.c_str(), seed_, classes[c], load_windows_[c], worst_excess_[c]);
      if (worst_excess_[c] > 6)
        fail(std::string("load budget missed ") + classes[c] + " by " +
             std::to_string(worst_excess_[c]) + " cycles");
    }
    // Streams that start together fall due W/8 rounds apart (2, 2, 2 and 3 at W = 18)
    if (start_together) {
      bool comparable = true;
      for (int q = 1; q < streams; ++q)
        comparable = comparable && first_tick_[q] == first_tick_[0] && !first_final_[q];
      if (!comparable || first_final_[0]) {
        fail("due-slot check could not run: streams did not start in the same round");
      } else {
        int half = epochs[0].window / 2;
        for (int q = 0; q + 1 < streams; ++q) {
          int spacing = ((first_layers_[q + 1] - first_layers_[q]) % half + half) % half;
          int want = ((q + 1) * epochs[0].window) / 8 - (q * epochs[0].window) / 8;
          if (spacing != want)
            fail("streams " + std::to_string(q) + " and " + std::to_string(q + 1) + " fall due " +
                 std::to_string(spacing) + " rounds apart, want " + std::to_string(want));
        }
        std::printf("[%s seed %u] first windows of the streams: %d %d %d %d layers\n",
                    name_.c_str(), seed_, first_layers_[0], first_layers_[1], first_layers_[2],
                    first_layers_[3]);
      }
    }
    if (worst_quiet_phase_ > kCmdDepth + kPipeDepth + kCplDepth + std::max(kCplDepth, 2))
      fail("a quiet phase took " + std::to_string(worst_quiet_phase_) + " cycles");
  }
};

// Scenarios
int run_small(uint32_t seed, int streams) {
  Bench bench(seed, "small" + std::to_string(streams));
  bench.settings = {{9, 18, kBasisBoth, false, false, false},
                    {5, 10, kBasisX, false, true, true, pack_weights({1, 7, 3, 5}, {2, 2, 2, 2})},
                    {7, 6, kBasisZ, true, true, false, pack_weights({2, 2, 2, 2}, {6, 1, 7, 4})},
                    {3, 2, kBasisBoth, false, true, false, pack_weights({7, 7, 4, 7}, {3, 5, 1, 6})},
                    {9, 18, kBasisBoth, false, false, false,
                     pack_weights({7, 7, 4, 7}, {7, 7, 4, 7})}};
  bench.open_rate = 0.02;
  bench.switch_rate = 0.7;
  bench.streams = streams;
  bench.rounds_per_stream = 160;
  bench.max_run = 50;
  // One stream with slow write-backs makes LOADs wait for them
  if (streams == 1) bench.wb_delay_max = 800;
  return bench.run();
}

int run_epoch_mix(uint32_t seed, int streams) {
  // A new epoch every few rounds, so windows hold rounds of several epochs and
  // epoch entries are reused; 600 rounds a stream wrap the round count of the
  // epoch tracking more than twice
  Bench bench(seed, "epoch_mix" + std::to_string(streams));
  // Two sets differ from the first in their weights alone
  bench.settings = {{9, 18, kBasisBoth, false, true, false},
                    {9, 10, kBasisX, false, true, true},
                    {9, 34, kBasisZ, true, true, false, pack_weights({2, 2, 2, 2}, {5, 3, 7, 1})},
                    {9, 4, kBasisBoth, false, true, true},
                    {9, 12, kBasisX, true, true, false},
                    {9, 18, kBasisBoth, false, true, false,
                     pack_weights({1, 2, 3, 4}, {5, 6, 7, 1})},
                    {9, 18, kBasisBoth, false, true, false,
                     pack_weights({7, 7, 4, 7}, {7, 7, 4, 7})}};
  bench.open_rate = 0.15;
  bench.streams = streams;
  bench.rounds_per_stream = 600;
  bench.max_run = 80;
  bench.require_multi_epoch = true;
  bench.require_weights = true;
  return bench.run();
}

int run_held_output(uint32_t seed) {
  // The output sends nothing for 30,000 cycles from the descriptor of a final
  // window whose epoch no other buffered or new round carries: its rounds are
  // released while their records wait, and the epoch must stay in use
  Bench bench(seed, "held_output");
  bench.settings = {{5, 10, kBasisBoth, false, false, false},
                    {5, 6, kBasisX, false, false, true},
                    {5, 8, kBasisZ, true, false, false}};
  bench.open_rate = 0.1;
  bench.streams = 2;
  bench.rounds_per_stream = 150;
  bench.max_run = 40;
  bench.sent_hold_from = 1500;
  bench.sent_hold_cycles = 30000;
  bench.hold_at_final = true;
  bench.cycle_limit = 400000;
  return bench.run();
}

int run_large(uint32_t seed) {
  Bench bench(seed, "large");
  bench.settings = {{17, 34, kBasisBoth, false, false, false},
                    {17, 34, kBasisBoth, false, true, false,
                     pack_weights({4, 6, 2, 7}, {6, 4, 2, 7})},
                    {13, 26, kBasisZ, false, true, false},
                    {11, 12, kBasisBoth, true, false, true}};
  bench.open_rate = 0.02;
  bench.switch_rate = 0.8;
  bench.streams = 1;
  bench.rounds_per_stream = 220;
  bench.max_run = 120;
  bench.mark_rate = 0.005;
  bench.required_load_classes = 7;
  return bench.run();
}

int run_corr(uint32_t seed, int streams) {
  // Correlated windows at distances 3 to 9, erasure on and off, between
  // windows without correlation; one stream with slow write-backs makes some
  // Z LOADs wait for the write-back rather than for the fold report
  Bench bench(seed, "corr" + std::to_string(streams));
  bench.settings = {{5, 10, kBasisBoth, false, true, false, pack_weights({7, 7, 4, 7}, {7, 7, 4, 7}), true},
                    {3, 6, kBasisBoth, false, false, false, kUnitWeights, true},
                    {9, 18, kBasisBoth, false, true, true, pack_weights({2, 2, 2, 2}, {6, 1, 7, 4}), true},
                    {7, 14, kBasisBoth, true, false, false, kUnitWeights, true},
                    {3, 4, kBasisBoth, false, true, false, kUnitWeights, true},
                    {9, 18, kBasisBoth, false, false, false, kUnitWeights, false},
                    {5, 8, kBasisX, false, true, false}};
  bench.open_rate = 0.03;
  bench.switch_rate = 0.7;
  bench.streams = streams;
  bench.rounds_per_stream = 200;
  bench.max_run = 50;
  bench.require_corr = true;
  if (streams == 1) bench.wb_delay_max = 800;
  return bench.run();
}

int run_corr_large(uint32_t seed) {
  // Correlated windows of the large codes, distance 17 with its spill field among them
  Bench bench(seed, "corr_large");
  bench.settings = {{17, 34, kBasisBoth, false, true, false, pack_weights({4, 6, 2, 7}, {6, 4, 2, 7}), true},
                    {17, 12, kBasisBoth, false, false, false, kUnitWeights, true},
                    {13, 26, kBasisBoth, false, true, false, kUnitWeights, true},
                    {11, 10, kBasisBoth, true, false, true, kUnitWeights, true},
                    {15, 6, kBasisBoth, false, true, false, kUnitWeights, true},
                    {17, 34, kBasisBoth, false, true, false, kUnitWeights, false}};
  bench.open_rate = 0.02;
  bench.switch_rate = 0.8;
  bench.streams = 1;
  bench.rounds_per_stream = 260;
  bench.max_run = 120;
  bench.mark_rate = 0.005;
  bench.required_load_classes = 7;
  bench.require_corr = true;
  return bench.run();
}

int run_leak(uint32_t seed, int streams) {
  // LEAK windows at distances 3 to 9 with erasure on and off, in code-capacity
  // mode, with correlation, and between windows with LEAK off
  Bench bench(seed, "leak" + std::to_string(streams));
  const uint32_t weights = pack_weights({7, 7, 4, 7}, {3, 5, 1, 6});
  bench.settings = {{9, 18, kBasisBoth, false, false, false, kUnitWeights, false, true},
                    {5, 10, kBasisZ, false, true, false, kUnitWeights, false, true},
                    {3, 6, kBasisX, false, false, true, kUnitWeights, false, true},
                    {7, 14, kBasisBoth, true, false, false, kUnitWeights, false, true},
                    {9, 18, kBasisBoth, false, false, false, kUnitWeights, true, true},
                    {5, 10, kBasisBoth, false, true, false, weights, true, true},
                    {3, 4, kBasisBoth, false, false, false, kUnitWeights, true, true},
                    {9, 18, kBasisBoth, false, true, false, kUnitWeights, false, false}};
  bench.open_rate = 0.03;
  bench.switch_rate = 0.7;
  bench.streams = streams;
  bench.rounds_per_stream = 200;
  bench.max_run = 50;
  bench.required_load_classes = 1 << 3;
  bench.require_leak = true;
  if (streams == 1) bench.wb_delay_max = 800;
  return bench.run();
}

int run_leak_large(uint32_t seed) {
  // LEAK windows of the large codes. Distance 17 with LEAK on and erasure off
  // is the latency target's mode; some rounds carry every flag of both bases.
  Bench bench(seed, "leak_large");
  bench.settings = {{17, 34, kBasisBoth, false, false, false, kUnitWeights, false, true},
                    {17, 34, kBasisBoth, false, true, false, pack_weights({4, 6, 2, 7}, {6, 4, 2, 7}),
                     false, true},
                    {17, 12, kBasisBoth, false, false, false, kUnitWeights, true, true},
                    {13, 26, kBasisZ, false, false, false, kUnitWeights, false, true},
                    {11, 10, kBasisBoth, true, true, false, kUnitWeights, false, true},
                    {15, 6, kBasisX, false, false, true, kUnitWeights, false, true},
                    {17, 34, kBasisBoth, false, true, false, kUnitWeights, false, false}};
  bench.open_rate = 0.02;
  bench.switch_rate = 0.8;
  bench.streams = 1;
  bench.rounds_per_stream = 260;
  bench.max_run = 120;
  bench.mark_rate = 0.005;
  bench.every_flag_rate = 0.15;
  bench.required_load_classes = (1 << 2) | (1 << 4) | (1 << 5);
  bench.require_leak = true;
  bench.require_every_flag = true;
  return bench.run();
}

int run_tokens(uint32_t seed) {
  // Every vertex ID once, back to back, in the first MERGE
  Bench bench(seed, "tokens");
  bench.settings = {{17, 34, kBasisX, false, false, false}};
  bench.streams = 1;
  bench.rounds_per_stream = 40;
  bench.max_run = 40;
  bench.mark_rate = 0;
  bench.token_burst = 34 * kTiles;
  return bench.run();
}

int run_default_period(uint32_t seed) {
  // Round period 575 and four streams at distance 9 with the default window
  Bench bench(seed, "period575");
  bench.settings = {{9, 18, kBasisBoth, false, false, false}};
  bench.streams = 4;
  bench.round_period = 575;
  bench.notice_rate = 0.02;
  bench.start_together = true;
  bench.rounds_per_stream = 60;
  bench.max_run = 200;
  bench.mark_rate = 0;
  return bench.run();
}

int run_mark_with_notice(uint32_t seed) {
  // End marks in the same cycle as a notice of the same stream, and on their own
  Bench bench(seed, "mark_with_notice");
  bench.settings = {{5, 6, kBasisBoth, false, false, false}, {7, 8, kBasisX, false, true, false}};
  bench.open_rate = 0.02;
  bench.switch_rate = 0.5;
  bench.streams = 3;
  bench.rounds_per_stream = 120;
  bench.max_run = 30;
  bench.mark_rate = 0.01;
  bench.mark_with_notice_rate = 0.1;
  return bench.run();
}

int run_long_quiet(uint32_t seed) {
  // No input for 1.1 million cycles between windows, past the range of the
  // decode-length count; the windows after it must report their own length
  Bench bench(seed, "long_quiet");
  bench.settings = {{3, 2, kBasisX, false, false, false}};
  bench.streams = 1;
  bench.rounds_per_stream = 30;
  bench.max_run = 10;
  bench.notice_rate = 0.02;
  bench.mark_rate = 0;
  bench.quiet_from = 400;
  bench.quiet_cycles = 1100000;
  bench.cycle_limit = 3000000;
  return bench.run();
}

int run_short_period(uint32_t seed, uint32_t period) {
  // ROUND_PERIOD 1, and 0, which behaves as 1: the round timer ends a round every cycle
  Bench bench(seed, "period" + std::to_string(period));
  bench.settings = {{5, 6, kBasisBoth, false, false, false}};
  bench.streams = 2;
  bench.round_period = period;
  bench.rounds_per_stream = 40;
  bench.max_run = 20;
  bench.mark_rate = 0;
  return bench.run();
}

int run_reset(uint32_t seed) {
  // Reset in mid-traffic, then a new run with a notice in the first cycle after reset
  Bench first(seed, "before_reset");
  first.settings = {{9, 18, kBasisBoth, false, true, false}, {9, 10, kBasisX, false, true, true}};
  first.open_rate = 0.05;
  first.streams = 4;
  first.rounds_per_stream = 400;
  first.stop_after = 3000 + (seed % 7) * 701;
  int errors = first.run();
  Bench second(seed + 1, "after_reset", first.dut());
  second.settings = {{7, 14, kBasisBoth, false, false, false}, {9, 4, kBasisX, true, true, false}};
  second.switch_rate = 0.5;
  second.streams = 3;
  second.rounds_per_stream = 100;
  second.notice_first_cycle = true;
  errors += second.run();
  return errors;
}

int run_corr_reset(uint32_t seed) {
  // Reset in the middle of correlated traffic, then correlated windows again
  Bench first(seed, "corr_before_reset");
  first.settings = {{9, 18, kBasisBoth, false, true, false, kUnitWeights, true},
                    {5, 6, kBasisBoth, false, false, false, kUnitWeights, true}};
  first.switch_rate = 0.5;
  first.streams = 4;
  first.rounds_per_stream = 400;
  first.stop_after = 3000 + (seed % 7) * 701;
  int errors = first.run();
  Bench second(seed + 1, "corr_after_reset", first.dut());
  second.settings = {{7, 14, kBasisBoth, false, true, false, kUnitWeights, true},
                     {3, 2, kBasisBoth, false, false, false, kUnitWeights, true}};
  second.switch_rate = 0.5;
  second.streams = 3;
  second.rounds_per_stream = 100;
  second.notice_first_cycle = true;
  errors += second.run();
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seeds = 3;
  if (argc > 1) seeds = static_cast<uint32_t>(std::atoi(argv[1]));
  int errors = 0;
  // The specification's pairs at distance 3: {(0, 0), (1, 0)} and {(1, 2), (2, 2)}
  const std::vector<std::pair<int, int>> pairs_d3 = {{0, 3}, {5, 8}};
  if (boundary_pairs(3) != pairs_d3) {
    std::printf("boundary pairs at distance 3 differ from the specification\n");
    errors++;
  }
  for (uint32_t seed = 1; seed <= seeds; ++seed) {
    errors += run_small(seed, 4);
    errors += run_small(100 + seed, 1);
    errors += run_large(200 + seed);
    errors += run_epoch_mix(700 + seed, 4);
    errors += run_corr(800 + seed, 4);
    errors += run_corr_large(900 + seed);
    errors += run_leak(1000 + seed, 4);
    errors += run_leak_large(1100 + seed);
  }
  errors += run_leak(1050, 1);
  errors += run_corr(850, 1);
  errors += run_corr_reset(860);
  errors += run_reset(500);
  errors += run_reset(600);
  errors += run_tokens(300);
  errors += run_default_period(400);
  errors += run_short_period(410, 1);
  errors += run_short_period(420, 0);
  errors += run_mark_with_notice(430);
  errors += run_long_quiet(440);
  errors += run_epoch_mix(450, 1);
  errors += run_held_output(460);
  if (errors != 0) {
    std::printf("test-wm: FAILED with %d errors\n", errors);
    return 1;
  }
  std::printf("test-wm: passed\n");
  return 0;
}
