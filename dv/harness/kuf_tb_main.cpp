// Top-level test cases: reads dv/tests/cases files and runs their steps
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "kuf_noise.h"
#include "kuf_regs.h"
#include "kuf_tb.h"

namespace {

using tb::Failure;
using tb::Harness;

struct Step {
  int line = 0;
  std::string name;
  std::map<std::string, std::string> args;
  std::vector<std::string> words;
};

// Where the case places an error: the first window that loads its round
// must hold it in a commit layer or in the buffer region, or in one layer
struct Placement {
  int stream = 0;
  uint32_t seq = 0;
  std::string region;  // commit, buffer or empty
  int layer = -1;
  int line = 0;
};

struct StreamState {
  tb::StreamSource source;
  bool run_open = false;
  bool run_clean = true;
  bool no_logical = false;  // the run must end with no logical flip
  uint32_t run_first_seq = 0;
  std::vector<std::pair<bool, int>> pending_errors;
  std::vector<int> pending_erasures;
  std::vector<Placement> pending_placements;

  // LEAK format of the run, and flags and outcome flips for the next round
  bool leak = false;
  std::vector<int> pending_leak_data;
  std::vector<int> pending_leak_meas[2];
  std::vector<int> pending_flips[2];
  bool pending_pad = false;
};

class CaseRunner {
 public:
  CaseRunner(const std::string& path, int argc, char** argv);
  int run();

 private:
  void execute(const Step& step);
  std::string arg(const Step& step, const std::string& key, const std::string& fallback) const;
  long number(const Step& step, const std::string& key, long fallback) const;
  double real(const Step& step, const std::string& key, double fallback) const;
  std::vector<int> list(const Step& step, const std::string& key,
                        const std::vector<int>& fallback) const;

  kuf::Config parse_config(const Step& step, const kuf::Config& base) const;
  bool write_placed(const Step& step, uint32_t address, uint32_t word);
  void step_config(const Step& step);
  void step_weights(const Step& step);
  kuf::RoundInput make_round(int stream, bool final, bool allfire);
  void start_source(int stream);
  std::vector<uint64_t> pack(int stream, const kuf::RoundInput& round);
  void step_leak(const Step& step);
  void step_flip(const Step& step);
  void send_round(int stream, bool final, bool allfire, bool read_id_first,
                  const kuf::RoundInput* given = nullptr);
  bool send_round_confirmed(int stream, bool final);
  void start_run_bookkeeping(int stream, uint32_t seq);
  void close_run(int stream, uint32_t final_seq, bool perfect);
  void check_state();
  void check_placements();
  void step_error(const Step& step);
  void place_next_round(const Step& step, int stream);
  void step_reset_at(const Step& step);
  void step_run(const Step& step);
  void step_paced_run(const Step& step);
  void step_overflow(const Step& step);
  void step_latency(const Step& step);
  void check_worst_decode();
  void report_breakdown(uint64_t target) const;
  void step_accuracy(const Step& step);
  void step_accuracy_weights(const Step& step);
  void step_accuracy_corr(const Step& step);
  void step_accuracy_leak(const Step& step);
  void select_weights(uint32_t word);
  void select_correlation(bool on);
  void select_format(bool correlation, bool leak);

  // Shot counts and budget of an accuracy step run under several settings
  struct ShotPlan {
    long shots = 0;
    long block = 0;
    long chunk = 0;
    uint64_t seed = 0;
    double minutes = 0;
    long progress = 0;
    long ahead = 0;
  };
  ShotPlan shot_plan(const Step& step, int distance, long default_shots) const;
  void run_settings(const std::string& title, int distance, const kuf::NoiseRates& rates,
                    const ShotPlan& plan, const std::vector<std::string>& labels,
                    const std::function<void(size_t)>& select);
  void send_shot(kuf::NoisyStream& source, int distance, size_t backlog);
  int shot_failures(const kuf::NoisyStream& source);
  void step_bad_packet(const Step& step);
  void step_overflow_round(const Step& step);
  void step_fill(const Step& step);
  void check_span(const Step& step, const tb::Packet& packet) const;
  void step_expect_status(const Step& step);
  void step_bad_config(const Step& step);
  void step_irq();
  void step_reset(const Step& step);
  void step_clear_counters();
  void expect(bool condition, const std::string& what) const;

  std::string path_;
  std::vector<Step> steps_;
  uint64_t seed_ = 1;
  std::unique_ptr<Harness> tb_;
  uint32_t round_period_ = KUF_ROUND_PERIOD_RESET;
  bool stagger_rule_ = false;
  tb::NoiseParams noise_;
  StreamState streams_[kuf::kStreams];
  std::vector<std::string> required_cover_;
  uint64_t drain_limit_ = 3000000;
  uint32_t last_overflow_ = 0;
  long round_spacing_ = 0;  // +round_spacing=N: run steps without their own spacing
  std::string defs_path_ = kuf::kDefinitionsPath;  // +defs=FILE: the shared definitions
  int current_line_ = 0;
  std::vector<std::string> deferred_;
  std::vector<Placement> placements_;
  double minutes_override_ = -1.0;
  // LEAK_ROUNDS is read only in cases that turn LEAK on, so the others keep their timing
  bool leak_seen_ = false;

  // Model totals at the last CLR_COUNTERS, which the block's counters no longer hold
  struct CounterBase {
    size_t windows = 0;
    uint64_t clusters = 0;
    uint64_t steps = 0;
    uint64_t overflow = 0;
    uint64_t framing = 0;
    uint64_t leak_rounds = 0;
  } counter_base_;
  CounterBase model_totals() const;
};

CaseRunner::CaseRunner(const std::string& path, int argc, char** argv) : path_(path) {
  // A wall-clock budget on the command line replaces the budgets of the case
  const std::string budget = "+minutes=";
  for (int i = 1; i < argc; ++i) {
    const std::string word = argv[i];
    if (word.compare(0, budget.size(), budget) == 0) {
      minutes_override_ = std::stod(word.substr(budget.size()));
    }
  }
  std::ifstream in(path);
  if (!in) throw Failure("cannot open case file " + path);
  std::string line;
  int number_of_line = 0;
  while (std::getline(in, line)) {
    ++number_of_line;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream tokens(line);
    Step step;
    step.line = number_of_line;
    if (!(tokens >> step.name)) continue;
    std::string token;
    while (tokens >> token) {
      const size_t eq = token.find('=');
      if (eq == std::string::npos) {
        step.words.push_back(token);
      } else {
        step.args[token.substr(0, eq)] = token.substr(eq + 1);
      }
    }
    if (step.name == "seed") {
      if (step.words.size() != 1) throw Failure(path + ": seed needs one value");
      seed_ = std::stoull(step.words[0]);
      continue;
    }
    steps_.push_back(step);
  }
  // A build with fewer round slots than a case's back-to-back rounds needs
  // the rounds spread out, or it drops them for overflow.
  const std::string spacing_arg = "+round_spacing=";
  const std::string defs_arg = "+defs=";
  for (int i = 1; i < argc; ++i) {
    const std::string word = argv[i];
    if (word.compare(0, spacing_arg.size(), spacing_arg) == 0) {
      round_spacing_ = std::stol(word.substr(spacing_arg.size()));
    } else if (word.compare(0, defs_arg.size(), defs_arg) == 0) {
      defs_path_ = word.substr(defs_arg.size());
    }
  }
  tb_ = std::make_unique<Harness>(seed_, argc, argv);
}

std::string CaseRunner::arg(const Step& step, const std::string& key,
                            const std::string& fallback) const {
  auto it = step.args.find(key);
  return it == step.args.end() ? fallback : it->second;
}

long CaseRunner::number(const Step& step, const std::string& key, long fallback) const {
  auto it = step.args.find(key);
  return it == step.args.end() ? fallback : std::stol(it->second, nullptr, 0);
}

double CaseRunner::real(const Step& step, const std::string& key, double fallback) const {
  auto it = step.args.find(key);
  return it == step.args.end() ? fallback : std::stod(it->second);
}

std::vector<int> CaseRunner::list(const Step& step, const std::string& key,
                                  const std::vector<int>& fallback) const {
  auto it = step.args.find(key);
  if (it == step.args.end()) return fallback;
  std::vector<int> values;
  std::istringstream in(it->second);
  std::string item;
  while (std::getline(in, item, ',')) values.push_back(std::stoi(item));
  return values;
}

void CaseRunner::expect(bool condition, const std::string& what) const {
  if (!condition) throw Failure(what);
}

kuf::Config CaseRunner::parse_config(const Step& step, const kuf::Config& base) const {
  kuf::Config config = base;
  config.distance = static_cast<int>(number(step, "dist", base.distance));
  config.window = static_cast<int>(number(step, "win", base.window));
  const std::string basis = arg(step, "basis", "");
  if (basis == "x") config.basis = kuf::Basis::X;
  if (basis == "z") config.basis = kuf::Basis::Z;
  if (basis == "both") config.basis = kuf::Basis::Both;
  config.code_capacity = number(step, "codecap", base.code_capacity) != 0;
  config.erasure = number(step, "erasure", base.erasure) != 0;
  config.streams = static_cast<int>(number(step, "streams", base.streams));
  config.logical_output = number(step, "logical", base.logical_output) != 0;
  config.correlation = number(step, "corr", base.correlation) != 0;
  config.leak = number(step, "leak", base.leak) != 0;
  return config;
}

// A write beside the packets that follow, for at=offset and at=behind.
// at=offset offset=K takes effect K cycles after the first beat of packet
// anchor= (1, the next one) is accepted, and K may be negative. stall= gives
// the cycles that beat is expected to wait with s_axis_tvalid high, or auto
// for the wait of the previous anchor (auto2 for the one before it, where
// the waits alternate), and exact=0 counts an offset other
// than K instead of failing. at=behind starts the write as soon as
// the background write before it has its response.
bool CaseRunner::write_placed(const Step& step, uint32_t address, uint32_t word) {
  const std::string at = arg(step, "at", "");
  if (at == "behind") {
    tb_->write_behind(address, word);
    return true;
  }
  if (at != "offset") return false;
  expect(step.args.count("offset") != 0, "at=offset needs offset=");
  tb::OffsetAim aim;
  aim.offset = static_cast<int>(number(step, "offset", 0));
  aim.anchor = static_cast<int>(number(step, "anchor", 1));
  const std::string stall = arg(step, "stall", "0");
  aim.learned_stall = stall == "auto" || stall == "auto2";
  aim.learned_back = stall == "auto2" ? 2 : 1;
  if (!aim.learned_stall) aim.stall = static_cast<int>(std::stol(stall));
  aim.exact = number(step, "exact", 1) != 0;
  tb_->write_at_offset(address, word, aim);
  return true;
}

// A CONFIG write, at once or beside the packets that follow (at=first_beat:
// it takes effect in the cycle the next first beat is accepted, at=inside:
// between that first beat and its TLAST, and at=offset or at=behind as
// above). value= gives the whole word instead of fields. expect= states the
// outcome the case is built for, which the model must give.
void CaseRunner::step_config(const Step& step) {
  const kuf::Config config = parse_config(step, tb_->model().written());
  const uint32_t word = step.args.count("value")
                            ? static_cast<uint32_t>(std::stoul(arg(step, "value", "0"), nullptr, 0))
                            : tb::config_word(config);
  const std::string at = arg(step, "at", "");
  const std::string want = arg(step, "expect", "");
  if (!want.empty() && want != "accepted" && want != "epoch_full" && want != "bad_config") {
    throw Failure("expect= takes accepted, epoch_full or bad_config");
  }
  const kuf::WriteResult wanted = want == "epoch_full"   ? kuf::WriteResult::EpochFull
                                  : want == "bad_config" ? kuf::WriteResult::BadConfig
                                                         : kuf::WriteResult::Accepted;
  tb_->wait_input_idle();
  if (!at.empty()) {
    expect(want.empty(), "expect= needs a config step without at=, use check_config");
    if (write_placed(step, KUF_REG_CONFIG, word)) return;
    if (at != "first_beat" && at != "inside") {
      throw Failure("at= takes first_beat, inside, offset or behind");
    }
    tb_->write_background(KUF_REG_CONFIG, word,
                          at == "first_beat" ? tb::WriteAlign::FirstBeat
                                             : tb::WriteAlign::InsidePacket);
    return;
  }
  const uint32_t config_before = tb_->read(KUF_REG_CONFIG);
  const uint32_t active_before = tb_->read(KUF_REG_ACTIVE);
  const uint32_t pending_before = tb_->read(KUF_REG_STATUS) & KUF_ST_PENDING;
  tb_->write(KUF_REG_CONFIG, word);
  tb_->verify_config();
  const kuf::WriteResult result = tb_->last_config_result();
  if (!want.empty()) {
    expect(result == wanted, std::string("CONFIG write: the model gives ") +
                                 kuf::write_result_name(result) + ", the case expects " + want);
  }
  if (result != kuf::WriteResult::Accepted) {
    expect(tb_->read(KUF_REG_CONFIG) == config_before &&
               tb_->read(KUF_REG_ACTIVE) == active_before &&
               (tb_->read(KUF_REG_STATUS) & KUF_ST_PENDING) == pending_before,
           "a refused CONFIG write changed CONFIG, ACTIVE or STATUS.PENDING");
  }
}

// A WEIGHTS write: value= gives the word, or x= and z= (ppm= for both bases)
// give the four class probabilities of a basis in parts per million, turned
// into weights by the model's formula. expect= states the word the case is
// built for. at= places the write as for CONFIG. A write at once is read back.
void CaseRunner::step_weights(const Step& step) {
  uint32_t word = 0;
  if (step.args.count("value")) {
    expect(!step.args.count("ppm") && !step.args.count("x") && !step.args.count("z"),
           "weights takes value= or class probabilities, not both");
    word = static_cast<uint32_t>(std::stoul(arg(step, "value", "0"), nullptr, 0));
  } else {
    const std::string both = arg(step, "ppm", "");
    std::array<std::array<long, kuf::kClasses>, 2> ppm{};
    const char* keys[2] = {"x", "z"};
    for (int basis = 0; basis < 2; ++basis) {
      std::istringstream in(arg(step, keys[basis], both));
      std::string item;
      int count = 0;
      while (std::getline(in, item, ',')) {
        expect(count < kuf::kClasses, "weights needs four class probabilities per basis");
        ppm[basis][count++] = std::stol(item);
      }
      expect(count == kuf::kClasses, "weights needs four class probabilities per basis");
      for (long p : ppm[basis]) {
        expect(p >= 1 && p <= 499999, "a class probability must be 1 to 499,999 ppm");
      }
    }
    word = kuf::weights_word_from_ppm(ppm);
    std::printf("  weights from ppm: 0x%08x\n", word);
  }
  if (step.args.count("expect")) {
    const uint32_t want = static_cast<uint32_t>(std::stoul(arg(step, "expect", "0"), nullptr, 0));
    char text[96];
    std::snprintf(text, sizeof text, "WEIGHTS word 0x%08x, the case expects 0x%08x", word, want);
    expect(word == want, text);
  }
  const std::string at = arg(step, "at", "");
  tb_->wait_input_idle();
  if (!at.empty()) {
    if (write_placed(step, KUF_REG_WEIGHTS, word)) return;
    if (at != "first_beat" && at != "inside") {
      throw Failure("at= takes first_beat, inside, offset or behind");
    }
    tb_->write_background(KUF_REG_WEIGHTS, word,
                          at == "first_beat" ? tb::WriteAlign::FirstBeat
                                             : tb::WriteAlign::InsidePacket);
    return;
  }
  tb_->write(KUF_REG_WEIGHTS, word);
  tb_->read(KUF_REG_WEIGHTS);
}

kuf::RoundInput CaseRunner::make_round(int stream, bool final, bool allfire) {
  StreamState& state = streams_[stream];
  for (const auto& error : state.pending_errors) state.source.inject(error.first, error.second);
  state.pending_errors.clear();
  for (Placement placement : state.pending_placements) {
    placement.seq = tb_->expected_seq(stream);
    placements_.push_back(placement);
  }
  state.pending_placements.clear();
  kuf::RoundInput round = allfire ? state.source.all_fire_round(final)
                                  : state.source.next_round(tb_->rng(), noise_, final, final);
  for (int qubit : state.pending_erasures) {
    expect(!round.erasure.empty(), "an erase step needs erasure on in the packet format");
    expect(qubit >= 0 && qubit < static_cast<int>(round.erasure.size()),
           "erase qubit " + std::to_string(qubit) + " is outside the code");
    round.erasure[static_cast<size_t>(qubit)] = 1;
    tb_->cover["erase_directed"]++;
  }
  state.pending_erasures.clear();

  // Flags and flips placed by the case
  const int stabilizers = state.source.code().stabilizers;
  for (int qubit : state.pending_leak_data) {
    expect(!round.leak_data.empty(), "a leak step needs LEAK on in the packet format");
    expect(qubit >= 0 && qubit < static_cast<int>(round.leak_data.size()),
           "leak data=" + std::to_string(qubit) + " is outside the code");
    round.leak_data[static_cast<size_t>(qubit)] = 1;
    tb_->cover["leak_data_directed"]++;
  }
  for (int pauli = 0; pauli < 2; ++pauli) {
    std::vector<uint8_t>& flags = pauli ? round.leak_meas_z : round.leak_meas_x;
    std::vector<uint8_t>& outcomes = pauli ? round.z : round.x;
    for (int index : state.pending_leak_meas[pauli]) {
      expect(!flags.empty(), "a leak step needs LEAK on in the packet format");
      expect(index >= 0 && index < stabilizers, "leak stabilizer " + std::to_string(index) +
                                                    " is outside the code");
      flags[static_cast<size_t>(index)] = 1;
      tb_->cover["leak_meas_directed"]++;
    }
    for (int index : state.pending_flips[pauli]) {
      expect(index >= 0 && index < stabilizers,
             "flip stabilizer " + std::to_string(index) + " is outside the code");
      outcomes[static_cast<size_t>(index)] ^= 1;
      tb_->cover["flip_directed"]++;
    }
    state.pending_leak_meas[pauli].clear();
    state.pending_flips[pauli].clear();
  }
  state.pending_leak_data.clear();
  return round;
}

// A new run in the format the next packet will carry
void CaseRunner::start_source(int stream) {
  StreamState& state = streams_[stream];
  const kuf::Config& format = tb_->model().next_packet_config();
  state.leak = format.leak;
  state.source.start_run(format.distance, format.erasure, format.leak);
}

// Packet of a round in its run's format, with the bits past the code set when the case asks
std::vector<uint64_t> CaseRunner::pack(int stream, const kuf::RoundInput& round) {
  StreamState& state = streams_[stream];
  const bool erasure = !round.erasure.empty();
  std::vector<uint64_t> words = tb::pack_round(state.source.code(), round, erasure, state.leak);
  if (state.pending_pad) {
    expect(state.leak, "pad=1 needs LEAK on in the packet format");
    tb::pad_leak_sections(state.source.code(), words, erasure);
    state.pending_pad = false;
    tb_->cover["leak_padding"]++;
  }
  return words;
}

// Leakage flags for the next round of a stream: data= lists data qubits
// (physical r * d + c), x= and z= list measure qubits in packet order, or
// all of them with all. flip=1 also flips the outcome of each listed measure
// qubit, pad=1 sets the bits past the code in the three flag sections, and
// where= and layer= place the round as for an error.
void CaseRunner::step_leak(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  StreamState& state = streams_[stream];
  const int d = tb_->model().next_packet_config().distance;
  const int stabilizers = (d * d - 1) / 2;
  if (step.args.count("data")) {
    for (int qubit : list(step, "data", {})) state.pending_leak_data.push_back(qubit);
  }
  const char* keys[2] = {"x", "z"};
  for (int pauli = 0; pauli < 2; ++pauli) {
    const std::string value = arg(step, keys[pauli], "");
    if (value.empty()) continue;
    std::vector<int> indices;
    if (value == "all") {
      for (int k = 0; k < stabilizers; ++k) indices.push_back(k);
    } else {
      indices = list(step, keys[pauli], {});
    }
    for (int index : indices) {
      state.pending_leak_meas[pauli].push_back(index);
      if (number(step, "flip", 0) != 0) state.pending_flips[pauli].push_back(index);
    }
  }
  if (number(step, "pad", 0) != 0) state.pending_pad = true;
  place_next_round(step, stream);
}

// Measurement errors in the next round of a stream: x= and z= list stabilizers in packet order
void CaseRunner::step_flip(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  StreamState& state = streams_[stream];
  const char* keys[2] = {"x", "z"};
  for (int pauli = 0; pauli < 2; ++pauli) {
    if (!step.args.count(keys[pauli])) continue;
    for (int index : list(step, keys[pauli], {})) state.pending_flips[pauli].push_back(index);
  }
}

void CaseRunner::start_run_bookkeeping(int stream, uint32_t seq) {
  StreamState& state = streams_[stream];
  state.run_open = true;
  state.run_clean = true;
  state.run_first_seq = seq;
  tb_->note_run_start(stream, seq);
}

void CaseRunner::close_run(int stream, uint32_t final_seq, bool perfect) {
  StreamState& state = streams_[stream];
  state.run_open = false;
  expect(!state.no_logical || (state.run_clean && perfect),
         "no_logical needs a run with no dropped round and a perfect final round");
  if (!state.run_clean || !perfect) return;
  Harness::RunCheck check;
  check.stream = stream;
  check.first_seq = state.run_first_seq;
  check.final_seq = final_seq;
  check.distance = state.source.distance();
  check.x_errors = state.source.x_errors();
  check.z_errors = state.source.z_errors();
  check.check_x = true;
  check.check_z = true;
  check.check_logical = state.no_logical;
  state.no_logical = false;
  tb_->expect_run(check);
}

// Reads STAGGER once the first round of a run is buffered and hands k to the model
static int stagger_of(Harness& tb, int stream) {
  tb.idle(64);
  return static_cast<int>(KUF_STAGGER_K(tb.read(KUF_REG_STAGGER), stream));
}

// A run starts once the input is idle, so the model knows the format its
// first packet will carry, and the round is handed to the model at its TLAST
void CaseRunner::send_round(int stream, bool final, bool allfire, bool read_id_first,
                            const kuf::RoundInput* given) {
  StreamState& state = streams_[stream];
  const bool start = !state.run_open;
  if (start) {
    tb_->wait_input_idle();
    start_source(stream);
    start_run_bookkeeping(stream, tb_->model().next_seq(stream));
  }
  kuf::RoundInput round = given ? *given : make_round(stream, final, allfire);
  if (!state.leak) {
    round.leak_data.clear();
    round.leak_meas_x.clear();
    round.leak_meas_z.clear();
  }
  const int distance = state.source.distance();
  const bool erasure = !round.erasure.empty();
  tb_->enqueue_packet(stream, pack(stream, round), final, tb::Fate::Accept, &round, distance,
                      erasure, state.leak);
  if (read_id_first) {
    expect(tb_->read(KUF_REG_ID, true) == KUF_ID_VALUE,
           "ID read in the first cycle after reset returns a wrong value");
  }
  if (start) {
    tb_->wait_input_idle();
    const uint64_t sent = tb_->cycles_since_reset();
    const int k = stagger_of(*tb_, stream);
    const kuf::EpochRef epoch = tb_->model().newest_round_epoch(stream);
    const int window = epoch ? epoch->config.window : tb_->model().config().window;
    const int half = window / 2;
    expect(k >= 0 && k < half, "STAGGER k " + std::to_string(k) + " of stream " +
                                   std::to_string(stream) + " is not below W/2");
    if (stagger_rule_) {
      // Rule of the specification against the shared round count
      bool match = false;
      for (uint64_t t = sent > 2 ? sent - 2 : 0; t <= sent + 64 && !match; ++t) {
        const int g = static_cast<int>((t / round_period_) % half);
        const int offset = stream * window / 8;
        const int want = ((g - offset) % half + half) % half;
        match = want == k;
      }
      // Recorded and reported at the end, so the rest of the case still runs
      if (!match) {
        deferred_.push_back("STAGGER k " + std::to_string(k) + " of stream " +
                            std::to_string(stream) + " (W " + std::to_string(window) +
                            ", period " + std::to_string(round_period_) +
                            ") does not follow the shared round count, first round sent " +
                            std::to_string(sent) + " cycles after reset");
      }
    }
    tb_->cover[k > 0 ? "staggered_first" : "unstaggered_first"]++;
    if (!final) tb_->model().set_stagger(stream, k);
  }
  if (final && !given) close_run(stream, tb_->expected_seq(stream) - 1, !allfire);
  if (final && given) state.run_open = false;
}

// The fate of the round is read from DROP_OVF once it has passed ingest
bool CaseRunner::send_round_confirmed(int stream, bool final) {
  StreamState& state = streams_[stream];
  const bool start = !state.run_open;
  tb_->wait_input_idle();
  if (start) start_source(stream);
  const kuf::RoundInput round = make_round(stream, final, false);
  const int distance = state.source.distance();
  const bool erasure = !round.erasure.empty();
  const uint32_t seq = tb_->model().next_seq(stream);
  const tb::PacketRef packet = tb_->enqueue_packet(stream, pack(stream, round), final,
                                                   tb::Fate::Unknown, &round, distance, erasure,
                                                   state.leak);
  tb_->wait_input_idle();
  tb_->idle(300);
  const uint32_t overflow = tb_->read(KUF_REG_DROP_OVF);
  if (overflow != last_overflow_) {
    expect(overflow == last_overflow_ + 1, "DROP_OVF moved by more than one for one round");
    last_overflow_ = overflow;
    tb_->cover["drop_overflow"]++;
    tb_->resolve_packet(packet, false);
    state.run_clean = false;
    if (final) {
      tb_->cover["dropped_final"]++;
      state.run_open = false;
    }
    return true;
  }
  if (start) start_run_bookkeeping(stream, seq);
  tb_->resolve_packet(packet, true);
  if (start) {
    const int k = stagger_of(*tb_, stream);
    if (!final) tb_->model().set_stagger(stream, k);
  }
  if (final) close_run(stream, seq, true);
  return false;
}

void CaseRunner::step_run(const Step& step) {
  if (number(step, "pace", 0) > 0) {
    step_paced_run(step);
    return;
  }
  const std::vector<int> streams = list(step, "streams", {0});
  const std::vector<int> starts = list(step, "starts", std::vector<int>(streams.size(), 0));
  expect(starts.size() == streams.size(), "starts must name one slot per stream");
  const int rounds = static_cast<int>(number(step, "rounds", 1));
  const bool final = number(step, "final", 1) != 0;
  const long spacing = number(step, "spacing", round_spacing_);
  const int allfire = static_cast<int>(number(step, "allfire", -1));
  const bool read_id = number(step, "first_cycle_read", 0) != 0;
  // no_logical=1: the runs that end in this step must be corrected with no logical flip
  if (number(step, "no_logical", 0) != 0) {
    expect(final, "no_logical needs a run that ends in the step");
    for (int stream : streams) streams_[stream].no_logical = true;
  }
  int last_slot = 0;
  for (size_t i = 0; i < streams.size(); ++i) last_slot = std::max(last_slot, starts[i] + rounds);
  const uint64_t begin = tb_->cycle();
  bool first_packet = true;
  for (int slot = 0; slot < last_slot; ++slot) {
    if (spacing > 0) {
      while (tb_->cycle() < begin + static_cast<uint64_t>(slot) * spacing) tb_->tick();
    }
    for (size_t i = 0; i < streams.size(); ++i) {
      const int index = slot - starts[i];
      if (index < 0 || index >= rounds) continue;
      const bool last = final && index == rounds - 1;
      send_round(streams[i], last, index == allfire, read_id && first_packet);
      first_packet = false;
    }
  }
}

// Every stream sends its rounds at its own due cycles: start slot and offset, then one per pace
void CaseRunner::step_paced_run(const Step& step) {
  const std::vector<int> streams = list(step, "streams", {0});
  const std::vector<int> starts = list(step, "starts", std::vector<int>(streams.size(), 0));
  const std::vector<int> offsets = list(step, "offsets", std::vector<int>(streams.size(), 0));
  expect(starts.size() == streams.size(), "starts must name one slot per stream");
  expect(offsets.size() == streams.size(), "offsets must name one cycle count per stream");
  const long rounds = number(step, "rounds", 1);
  const bool final = number(step, "final", 1) != 0;
  const uint64_t pace = static_cast<uint64_t>(number(step, "pace", 575));
  const long progress = number(step, "progress", 0);
  const uint64_t begin = tb_->cycle();
  const auto wall_start = std::chrono::steady_clock::now();
  std::vector<long> next(streams.size(), 0);
  long sent = 0;
  for (;;) {
    size_t pick = streams.size();
    uint64_t due = 0;
    for (size_t i = 0; i < streams.size(); ++i) {
      if (next[i] >= rounds) continue;
      const uint64_t at = begin + static_cast<uint64_t>(starts[i]) * pace +
                          static_cast<uint64_t>(offsets[i]) + static_cast<uint64_t>(next[i]) * pace;
      if (pick == streams.size() || at < due) {
        pick = i;
        due = at;
      }
    }
    if (pick == streams.size()) break;
    while (tb_->cycle() < due) tb_->tick();
    const bool last = final && next[pick] == rounds - 1;
    send_round(streams[pick], last, false, false);
    ++next[pick];
    ++sent;
    if (progress > 0 && sent % progress == 0) {
      const double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
      tb_->compute_latency();
      std::printf("  %ld rounds sent, cycle %llu, %llu records and %llu windows checked, %.0f s, "
                  "DROP_OVF %u, latency so far over %zu windows p50 %llu p99 %llu max %llu\n",
                  sent, static_cast<unsigned long long>(tb_->cycle()),
                  static_cast<unsigned long long>(tb_->records_checked),
                  static_cast<unsigned long long>(tb_->windows_checked), seconds,
                  tb_->read(KUF_REG_DROP_OVF), tb_->latency.samples.size(),
                  static_cast<unsigned long long>(tb_->latency.quantile(0.5)),
                  static_cast<unsigned long long>(tb_->latency.quantile(0.99)),
                  static_cast<unsigned long long>(tb_->latency.quantile(1.0)));
      std::fflush(stdout);
    }
  }
}

// Output held until every listed stream has dropped a round, each round classified by DROP_OVF
void CaseRunner::step_overflow(const Step& step) {
  const std::vector<int> streams =
      list(step, "streams", {static_cast<int>(number(step, "stream", 0))});
  const int extra = static_cast<int>(number(step, "extra", 4));
  const int final_every = static_cast<int>(number(step, "final_every", 0));
  const int limit = static_cast<int>(number(step, "limit", 200));
  tb_->wait_input_idle();

  // Overflow raises the interrupt through its mask bit
  tb_->write(KUF_REG_STATUS, KUF_ST_OVERFLOW);
  tb_->write(KUF_REG_IRQ_MASK, KUF_ST_OVERFLOW);
  tb_->idle(3);
  expect(!tb_->irq(), "irq is high before any overflow");

  tb_->hold_output(true);
  last_overflow_ = tb_->read(KUF_REG_DROP_OVF);
  const uint32_t start = last_overflow_;
  std::vector<int> sent(streams.size(), 0);
  std::vector<int> dropped(streams.size(), 0);
  for (;;) {
    bool all = true;
    for (int count : dropped) all = all && count > 0;
    if (all) break;
    for (size_t i = 0; i < streams.size(); ++i) {
      expect(sent[i] < limit, "no overflow on stream " + std::to_string(streams[i]) + " after " +
                                  std::to_string(limit) + " rounds with the output held");
      const bool was_clear = last_overflow_ == start;
      if (send_round_confirmed(streams[i], false)) {
        ++dropped[i];
        if (was_clear) {
          expect((tb_->read(KUF_REG_STATUS) & KUF_ST_OVERFLOW) != 0,
                 "STATUS.OVERFLOW is not set after the first drop");
          expect(tb_->irq(), "irq is low after the first drop with OVERFLOW unmasked");
        }
      }
      ++sent[i];
    }
  }
  for (int n = 0; n < extra; ++n) {
    const bool final = final_every > 0 && n % final_every == final_every - 1;
    for (size_t i = 0; i < streams.size(); ++i) {
      if (send_round_confirmed(streams[i], final)) ++dropped[i];
      ++sent[i];
    }
  }
  expect((tb_->read(KUF_REG_STATUS) & KUF_ST_OVERFLOW) != 0, "STATUS.OVERFLOW is not set");
  expect(tb_->irq(), "irq is low with OVERFLOW set and unmasked");
  const uint32_t total = tb_->read(KUF_REG_DROP_OVF) - start;
  uint32_t counted = 0;
  for (size_t i = 0; i < streams.size(); ++i) {
    std::printf("  stream %d: %d rounds sent with the output held, %d dropped\n", streams[i],
                sent[i], dropped[i]);
    counted += static_cast<uint32_t>(dropped[i]);
  }
  expect(total == counted, "DROP_OVF moved by " + std::to_string(total) + ", the harness saw " +
                               std::to_string(counted) + " drops");

  // Let the buffer drain, or the next rounds would be dropped as well
  tb_->hold_output(false);
  tb_->drain(drain_limit_);
  tb_->write(KUF_REG_STATUS, KUF_ST_OVERFLOW);
  tb_->idle(3);
  expect((tb_->read(KUF_REG_STATUS) & KUF_ST_OVERFLOW) == 0, "OVERFLOW does not clear");
  expect(!tb_->irq(), "irq stays high after OVERFLOW was cleared");
  tb_->write(KUF_REG_IRQ_MASK, 0);
}

// tlast=N: the packet's TLAST beat was accepted N cycles after its first
// beat, which a write placed from the first beat relies on
void CaseRunner::check_span(const Step& step, const tb::Packet& packet) const {
  if (!step.args.count("tlast")) return;
  const uint64_t want = static_cast<uint64_t>(number(step, "tlast", 0));
  expect(packet.done && packet.last_cycle - packet.first_cycle == want,
         "TLAST came " + std::to_string(packet.last_cycle - packet.first_cycle) +
             " cycles after the first beat, the case expects " + std::to_string(want));
}

// A packet dropped for framing. DROP_FRAME is compared with the model's
// count, so the packet may be the anchor of a placed write. busy= lists
// STATUS reads around the packet, each with its read address accepted in a
// named cycle: first (the first beat's, BUSY low), inside (a later cycle
// while the next beat is held back, BUSY high), last (the TLAST beat's, BUSY
// high) and after (the cycle after TLAST, BUSY low). The block must be idle
// otherwise, which a read before the packet checks.
void CaseRunner::step_bad_packet(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  const std::string kind = arg(step, "kind", "short");
  const bool final = number(step, "final", 0) != 0;
  std::set<std::string> reads;
  std::istringstream items(arg(step, "busy", ""));
  std::string item;
  while (std::getline(items, item, ',')) {
    expect(item == "first" || item == "inside" || item == "last" || item == "after",
           "busy= takes first, inside, last and after");
    reads.insert(item);
  }
  expect(!(reads.count("last") && reads.count("after")),
         "busy= cannot read both in the TLAST cycle and in the cycle after it");
  tb_->wait_input_idle();
  const kuf::Config format = tb_->model().next_packet_config();
  tb::Code code(format.distance);
  std::vector<uint64_t> words(static_cast<size_t>(code.packet_words(format.erasure, format.leak)));
  for (uint64_t& word : words) word = tb_->rng().next();
  int tid = stream;
  if (kind == "short") words.pop_back();
  else if (kind == "long") words.push_back(tb_->rng().next());
  else if (kind == "stream") tid = format.streams + static_cast<int>(number(step, "above", 0));
  else throw Failure("unknown bad packet kind " + kind);
  if (words.empty()) words.push_back(0);
  expect(words.size() > 1 || (!reads.count("inside") && !reads.count("last")),
         "busy=inside and busy=last need a packet of two beats or more");
  if (!reads.empty()) {
    expect((tb_->read(KUF_REG_STATUS) & KUF_ST_BUSY) == 0,
           "STATUS.BUSY is high before the packet, so reads around it would show nothing");
  }
  const tb::PacketRef packet = tb_->enqueue_packet(tid, words, final, tb::Fate::Framing, nullptr,
                                                   format.distance, format.erasure, format.leak);

  // One STATUS read at once, checked for its cycle and for BUSY
  auto busy_read = [&](const std::string& name, bool want) {
    const uint32_t status = tb_->read(KUF_REG_STATUS, true);
    const uint64_t seen = tb_->last_read_cycle();
    std::printf("  STATUS 0x%08x, %s read of a %s packet (first beat %llu, TLAST %llu, read "
                "address %llu)\n",
                status, name.c_str(), kind.c_str(),
                static_cast<unsigned long long>(packet->first_cycle),
                static_cast<unsigned long long>(packet->last_cycle),
                static_cast<unsigned long long>(seen));
    const bool met = name == "first"    ? seen == packet->first_cycle
                     : name == "inside" ? seen > packet->first_cycle && !packet->done
                     : name == "last"   ? packet->done && seen == packet->last_cycle
                                        : packet->done && seen == packet->last_cycle + 1;
    expect(met, "the " + name + " read did not meet its cycle of the packet");
    expect(((status & KUF_ST_BUSY) != 0) == want, "STATUS.BUSY is " +
                                                      std::string(want ? "low" : "high") +
                                                      " in the " + name + " read of a " + kind +
                                                      " packet");
    tb_->cover["busy_" + name]++;
  };

  // The later beats wait while the first reads are made, and the last beat
  // waits for a read in its own cycle
  std::deque<tb::Beat> rest = tb_->take_queued(1);
  if (reads.count("first")) busy_read("first", false);
  tb_->wait_input_idle();
  if (reads.count("inside")) busy_read("inside", true);
  if (reads.count("last")) {
    tb::Beat last = rest.back();
    rest.pop_back();
    tb_->requeue(rest);
    tb_->wait_input_idle();
    tb_->requeue({last});
    busy_read("last", true);
  } else {
    tb_->requeue(rest);
  }
  tb_->wait_input_idle();
  if (reads.count("after")) busy_read("after", false);
  check_span(step, *packet);
  tb_->idle(100);
  const uint64_t counted = tb_->model().dropped(kuf::DropCause::Framing) - counter_base_.framing;
  expect(tb_->read(KUF_REG_DROP_FRAME) == static_cast<uint32_t>(counted),
         "DROP_FRAME did not count a " + kind + " packet");
  expect((tb_->read(KUF_REG_STATUS) & KUF_ST_FRAMING) != 0, "STATUS.FRAMING is not set");
  tb_->cover["drop_framing"]++;
  if (tid < kuf::kStreams) {
    streams_[tid].run_clean = false;
    if (final) {
      tb_->cover["dropped_final"]++;
      streams_[tid].run_open = false;
    }
  }
}

// A well-formed round of a run under way that the case expects to be dropped
// for overflow, handed to the model as a drop at its TLAST, so it may be the
// anchor of a placed write. DROP_OVF must then show the drop.
void CaseRunner::step_overflow_round(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  const bool final = number(step, "final", 0) != 0;
  StreamState& state = streams_[stream];
  expect(state.run_open, "overflow_round needs a run under way on its stream");
  tb_->wait_input_idle();
  const kuf::RoundInput round = make_round(stream, final, false);
  const bool erasure = !round.erasure.empty();
  const tb::PacketRef packet =
      tb_->enqueue_packet(stream, pack(stream, round), final, tb::Fate::Overflow, &round,
                          state.source.distance(), erasure, state.leak);
  tb_->wait_input_idle();
  check_span(step, *packet);
  tb_->idle(100);
  const uint64_t counted = tb_->model().dropped(kuf::DropCause::Overflow) - counter_base_.overflow;
  last_overflow_ = tb_->read(KUF_REG_DROP_OVF);
  expect(last_overflow_ == static_cast<uint32_t>(counted),
         "DROP_OVF reads " + std::to_string(last_overflow_) + ", the case expects " +
             std::to_string(counted) + " (a round it sent as an overflow was taken)");
  expect((tb_->read(KUF_REG_STATUS) & KUF_ST_OVERFLOW) != 0, "STATUS.OVERFLOW is not set");
  tb_->cover["drop_overflow"]++;
  state.run_clean = false;
  if (final) {
    tb_->cover["dropped_final"]++;
    state.run_open = false;
  }
}

// With the output held, rounds of a run under way, each classified through
// DROP_OVF, until one is dropped for overflow
void CaseRunner::step_fill(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  const int limit = static_cast<int>(number(step, "limit", 100));
  expect(streams_[stream].run_open, "fill needs a run under way on its stream");
  tb_->wait_input_idle();
  last_overflow_ = tb_->read(KUF_REG_DROP_OVF);
  int sent = 0;
  while (!send_round_confirmed(stream, false)) {
    expect(++sent < limit, "no overflow on stream " + std::to_string(stream) + " after " +
                               std::to_string(limit) + " rounds");
  }
  std::printf("  stream %d: %d rounds taken before the first drop\n", stream, sent);
}

// STATUS bits named by the case, once the input is idle
void CaseRunner::step_expect_status(const Step& step) {
  static const std::pair<const char*, uint32_t> bits[] = {
      {"overflow", KUF_ST_OVERFLOW},     {"framing", KUF_ST_FRAMING},
      {"bad_config", KUF_ST_BAD_CONFIG}, {"epoch_full", KUF_ST_EPOCH_FULL},
      {"pending", KUF_ST_PENDING},       {"busy", KUF_ST_BUSY}};
  for (const auto& item : step.args) {
    bool known = false;
    for (const auto& bit : bits) known = known || item.first == bit.first;
    expect(known, "expect_status does not know " + item.first);
  }
  tb_->wait_input_idle();
  const uint32_t status = tb_->read(KUF_REG_STATUS);
  for (const auto& bit : bits) {
    if (!step.args.count(bit.first)) continue;
    const bool want = number(step, bit.first, 0) != 0;
    char text[96];
    std::snprintf(text, sizeof text, "STATUS reads 0x%08x, the case expects %s %d", status,
                  bit.first, want ? 1 : 0);
    expect(((status & bit.second) != 0) == want, text);
  }
}

void CaseRunner::step_bad_config(const Step& step) {
  const uint32_t value = static_cast<uint32_t>(number(step, "value", 0));
  tb_->wait_input_idle();
  tb_->write(KUF_REG_STATUS, KUF_ST_BAD_CONFIG);
  expect((tb_->read(KUF_REG_STATUS) & KUF_ST_BAD_CONFIG) == 0, "BAD_CONFIG does not clear");
  const uint32_t config_before = tb_->read(KUF_REG_CONFIG);
  const uint32_t active_before = tb_->read(KUF_REG_ACTIVE);
  const uint32_t pending_before = tb_->read(KUF_REG_STATUS) & KUF_ST_PENDING;
  tb_->write(KUF_REG_CONFIG, value);
  tb_->verify_config();
  const uint32_t status = tb_->read(KUF_REG_STATUS);
  char text[64];
  std::snprintf(text, sizeof text, "0x%08x", value);
  expect(tb_->last_config_result() == kuf::WriteResult::BadConfig,
         std::string("the model accepts CONFIG ") + text + " that the case calls invalid");
  expect((status & KUF_ST_BAD_CONFIG) != 0, std::string("CONFIG ") + text + " was not refused");
  expect(tb_->read(KUF_REG_CONFIG) == config_before,
         std::string("refused CONFIG ") + text + " changed CONFIG");
  expect(tb_->read(KUF_REG_ACTIVE) == active_before,
         std::string("refused CONFIG ") + text + " changed ACTIVE");
  expect((status & KUF_ST_PENDING) == pending_before,
         std::string("refused CONFIG ") + text + " changed STATUS.PENDING");
  tb_->cover["bad_config"]++;
}

void CaseRunner::step_irq() {
  // Masked flag drives irq, W1C clears it, an unmasked flag does not
  tb_->write(KUF_REG_STATUS, KUF_ST_STICKY_MASK);
  tb_->write(KUF_REG_IRQ_MASK, 0);
  tb_->write(KUF_REG_CONFIG, KUF_CFG_VALUE(4, 8, 0, 0, 0, 1, 0));
  tb_->verify_config();
  expect(tb_->last_config_result() == kuf::WriteResult::BadConfig, "distance 4 accepted");
  tb_->idle(3);
  expect(!tb_->irq(), "irq is high with IRQ_MASK 0");
  tb_->write(KUF_REG_IRQ_MASK, KUF_ST_BAD_CONFIG);
  tb_->idle(3);
  expect(tb_->irq(), "irq is low with BAD_CONFIG set and unmasked");
  expect(tb_->read(KUF_REG_IRQ_MASK) == KUF_ST_BAD_CONFIG, "IRQ_MASK does not read back");
  tb_->write(KUF_REG_STATUS, KUF_ST_BAD_CONFIG);
  tb_->idle(3);
  expect(!tb_->irq(), "irq stays high after the flag was cleared");
  tb_->write(KUF_REG_IRQ_MASK, 0);
  tb_->cover["irq"]++;
}

// A data error before the next round of a stream: pauli=x, y (both) or z at
// qubit= (physical r * d + c). A new run starts from no error. where=commit
// or where=buffer, and layer=N, state where the first window that loads the
// round must hold it, which check and the end of the case verify.
void CaseRunner::step_error(const Step& step) {
  const int stream = static_cast<int>(number(step, "stream", 0));
  const std::string pauli = arg(step, "pauli", "z");
  const int qubit = static_cast<int>(number(step, "qubit", 0));
  expect(pauli == "x" || pauli == "y" || pauli == "z", "pauli= takes x, y or z");
  StreamState& state = streams_[stream];
  if (pauli != "z") state.pending_errors.push_back({true, qubit});
  if (pauli != "x") state.pending_errors.push_back({false, qubit});
  if (pauli == "y") tb_->cover["y_directed"]++;
  place_next_round(step, stream);
}

// where= and layer= of an error or leak step, checked against the next round of the stream
void CaseRunner::place_next_round(const Step& step, int stream) {
  Placement placement;
  placement.stream = stream;
  placement.region = arg(step, "where", "");
  placement.layer = static_cast<int>(number(step, "layer", -1));
  placement.line = step.line;
  expect(placement.region.empty() || placement.region == "commit" || placement.region == "buffer",
         "where= takes commit or buffer");
  if (!placement.region.empty() || placement.layer >= 0) {
    streams_[stream].pending_placements.push_back(placement);
  }
}

// Every placed error against the first window of its stream that loaded its
// round, in the model's decode order
void CaseRunner::check_placements() {
  const std::vector<kuf::WindowStats>& stats = tb_->model().window_stats();
  for (const Placement& placement : placements_) {
    const kuf::WindowStats* first = nullptr;
    for (const kuf::WindowStats& stat : stats) {
      if (stat.stream == placement.stream && placement.seq - stat.first_seq <
                                                 static_cast<uint32_t>(stat.layers)) {
        first = &stat;
        break;
      }
    }
    const std::string where = "the error of line " + std::to_string(placement.line) +
                              " (stream " + std::to_string(placement.stream) + ", seq " +
                              std::to_string(placement.seq) + ")";
    expect(first != nullptr, where + " lies in no decoded window");
    const int layer = static_cast<int>(placement.seq - first->first_seq);
    const std::string found = " lies in layer " + std::to_string(layer) + " of the window at seq " +
                              std::to_string(first->first_seq) + " (" +
                              std::to_string(first->layers) + " layers, commit " +
                              std::to_string(first->commit_layers) + ")";
    if (placement.region == "commit") {
      expect(layer < first->commit_layers,
             where + found + ", the case places it in a commit layer");
    }
    if (placement.region == "buffer") {
      expect(layer >= first->commit_layers,
             where + found + ", the case places it in the buffer region");
    }
    if (placement.layer >= 0) {
      expect(layer == placement.layer,
             where + found + ", the case places it in layer " + std::to_string(placement.layer));
    }
    tb_->cover["placed_" + (placement.region.empty() ? std::string("layer") : placement.region)]++;
  }
  placements_.clear();
}

// A reset placed from the decode probe: after=z_load waits for the next LOAD
// of a Z window, after=x_end for the next end of an X decode, and then
// delay= cycles more
void CaseRunner::step_reset_at(const Step& step) {
  const std::string after = arg(step, "after", "");
  expect(after == "z_load" || after == "x_end", "after= takes z_load or x_end");
  const uint64_t delay = static_cast<uint64_t>(number(step, "delay", 0));
  tb_->wait_decode_event(after == "z_load" ? 1 : -1);
  const uint64_t seen = tb_->cycle();
  const uint64_t x_end = tb_->decodes().last_end;
  tb_->idle(static_cast<int>(delay));
  std::printf("  reset at cycle %llu, delay %llu after the %s sampled at cycle %llu",
              static_cast<unsigned long long>(tb_->cycle()), static_cast<unsigned long long>(delay),
              after == "z_load" ? "Z LOAD" : "X decode end", static_cast<unsigned long long>(seen));
  if (after == "z_load") {
    std::printf(" (%llu cycles after the X decode end)",
                static_cast<unsigned long long>(seen - x_end));
  }
  std::printf("\n");
  tb_->cover["reset_after_" + after]++;
}

void CaseRunner::step_reset(const Step& step) {
  const int cycles = static_cast<int>(number(step, "cycles", 4));
  // Placed errors must be decoded before the model forgets its windows
  check_placements();
  if (step.args.count("after")) step_reset_at(step);
  tb_->reset_block(cycles, true);
  tb_->new_model(kuf::Config::reset_for(tb::build_size()));
  round_period_ = KUF_ROUND_PERIOD_RESET;
  last_overflow_ = 0;
  counter_base_ = CounterBase();
  for (StreamState& stream : streams_) {
    stream.run_open = false;
    stream.run_clean = true;
    stream.no_logical = false;
    stream.pending_placements.clear();
  }
}

void CaseRunner::step_latency(const Step& step) {
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  tb_->compute_latency();
  tb_->latency.report("latency");
  std::printf("  DROP_OVF %u, %llu records and %llu windows checked\n",
              tb_->read(KUF_REG_DROP_OVF), static_cast<unsigned long long>(tb_->records_checked),
              static_cast<unsigned long long>(tb_->windows_checked));
  check_worst_decode();
  const long target = number(step, "p99_under", 0);
  if (target <= 0) return;
  const uint64_t p99 = tb_->latency.quantile(0.99);
  report_breakdown(static_cast<uint64_t>(target));
  expect(!tb_->latency.samples.empty(), "no window latency was measured");
  expect(tb_->latency_missing == 0, std::to_string(tb_->latency_missing) +
                                        " windows have no latency sample");
  expect(p99 < static_cast<uint64_t>(target),
         "latency p99 " + std::to_string(p99) + " cycles is not under " + std::to_string(target));
  std::printf("  latency target met: p99 %llu under %ld cycles\n",
              static_cast<unsigned long long>(p99), target);
}

// WORST_CYC and WORST_WIN must equal the longest decode the probe in kuf_top saw and the
// window count of its end. The port bracket of every window, from the acceptance of its last
// round to the last beat of its first record, and the shortest phases the completion rule
// allows stay as further checks.
void CaseRunner::check_worst_decode() {
  const std::vector<tb::WindowTiming>& order = tb_->service_order();
  const uint32_t windows = tb_->read(KUF_REG_WINDOWS);
  const uint32_t worst = tb_->read(KUF_REG_WORST_CYC);
  const uint32_t worst_win = tb_->read(KUF_REG_WORST_WIN);
  // WINDOWS and WORST_WIN count from the last clear
  const size_t base = counter_base_.windows;
  expect(order.size() >= base && order.size() - base == windows,
         "WINDOWS " + std::to_string(windows) + " but records of " +
             std::to_string(order.size() - std::min(base, order.size())) +
             " windows left since the last clear");

  // Exact figures from the probe
  const tb::DecodeTrack& decodes = tb_->decodes();
  expect(decodes.samples > 0,
         "the decode probe never reported, so this harness was built without "
         "kuf_tb_probe.sv and WORST_CYC cannot be checked");
  std::printf("  WORST_CYC %u at WORST_WIN %u; harness: longest decode %u cycles at window %u "
              "of %u ended decodes\n",
              worst, worst_win, decodes.longest, decodes.longest_window, decodes.ends);
  expect(decodes.stray_done == 0, std::to_string(decodes.stray_done) +
                                      " peel_done pulses came outside the peel phase of a decode");
  expect(decodes.ends == windows, "WINDOWS " + std::to_string(windows) + ", expected " +
                                      std::to_string(decodes.ends) + " ended decodes");
  expect(worst == decodes.longest, "WORST_CYC " + std::to_string(worst) + ", expected " +
                                       std::to_string(decodes.longest) +
                                       " (longest decode in the harness)");
  expect(worst_win == decodes.longest_window,
         "WORST_WIN " + std::to_string(worst_win) + ", expected " +
             std::to_string(decodes.longest_window) + " (window of the longest decode)");

  if (windows == 0) return;
  expect(worst_win >= 1 && worst_win <= windows, "WORST_WIN out of range");
  const tb::DepthConstants depths = tb::read_depths(defs_path_, tb::build_size());
  uint64_t longest_upper = 0;
  uint64_t longest_lower = 0;
  size_t longest_at = 0;
  for (size_t n = base; n < order.size(); ++n) {
    const uint64_t lower = static_cast<uint64_t>(order[n].phases) * depths.shortest_phase();
    longest_lower = std::max(longest_lower, lower);
    if (order[n].last_round == 0) continue;
    const uint64_t upper = order[n].first_record - order[n].last_round;
    if (upper > longest_upper) {
      longest_upper = upper;
      longest_at = n - base + 1;
    }
  }
  const tb::WindowTiming& at = order[base + worst_win - 1];
  const kuf::WindowStats& stat = tb_->model().window_stats()[at.stat];
  const uint64_t lower = static_cast<uint64_t>(at.phases) * depths.shortest_phase();
  std::printf("  WORST_CYC %u at WORST_WIN %u (stream %d, basis %s, first seq %u, %d growth "
              "steps); ports: longest decode bracket %llu cycles at window %zu, phases allow "
              "at least %llu\n",
              worst, worst_win, stat.stream, stat.basis == kuf::Basis::Z ? "Z" : "X",
              stat.first_seq, stat.growth_steps, static_cast<unsigned long long>(longest_upper),
              longest_at, static_cast<unsigned long long>(longest_lower));
  expect(worst >= longest_lower, "WORST_CYC " + std::to_string(worst) +
                                     " is below the shortest decode of some window, " +
                                     std::to_string(longest_lower));
  expect(worst >= lower, "WORST_CYC " + std::to_string(worst) +
                             " is below the shortest decode of window " +
                             std::to_string(worst_win) + ", " + std::to_string(lower));
  if (at.last_round != 0) {
    const uint64_t upper = at.first_record - at.last_round;
    expect(worst <= upper, "WORST_CYC " + std::to_string(worst) + " is longer than window " +
                               std::to_string(worst_win) + " took at the ports, " +
                               std::to_string(upper));
  }
}

// Where the cycles of each window go, from the port times alone
void CaseRunner::report_breakdown(uint64_t target) const {
  struct Times {
    uint64_t last_round = 0;
    const tb::WindowTiming* basis[2] = {nullptr, nullptr};
  };
  std::map<std::pair<int, uint32_t>, Times> windows;
  const std::vector<kuf::WindowStats>& stats = tb_->model().window_stats();
  for (const tb::WindowTiming& timing : tb_->service_order()) {
    if (timing.last_round == 0) continue;
    const kuf::WindowStats& stat = stats[timing.stat];
    Times& times = windows[{stat.stream, stat.first_seq}];
    times.last_round = timing.last_round;
    times.basis[stat.basis == kuf::Basis::Z ? 1 : 0] = &timing;
  }
  const char* names[5] = {"to first X record", "X records", "X to first Z record", "Z records",
                          "total"};
  tb::LatencyStats parts[5];
  std::vector<std::pair<uint64_t, std::string>> slow;
  for (const auto& item : windows) {
    const Times& times = item.second;
    const tb::WindowTiming* first = times.basis[0] ? times.basis[0] : times.basis[1];
    const tb::WindowTiming* second = times.basis[0] ? times.basis[1] : nullptr;
    uint64_t part[5] = {first->first_record - times.last_round,
                        first->last_record - first->first_record, 0, 0, 0};
    if (second) {
      part[2] = second->first_record - first->last_record;
      part[3] = second->last_record - second->first_record;
    }
    part[4] = (second ? second->last_record : first->last_record) - times.last_round;
    for (int k = 0; k < 5; ++k) parts[k].samples.push_back(part[k]);
    if (part[4] < target) continue;
    const kuf::WindowStats& stat = stats[first->stat];
    std::ostringstream line;
    line << "stream " << stat.stream << " seq " << stat.first_seq << " layers " << stat.layers
         << " commit " << stat.commit_layers << " steps X " << stat.growth_steps;
    if (second) line << " Z " << stats[second->stat].growth_steps;
    line << " clusters X " << stat.clusters;
    if (second) line << " Z " << stats[second->stat].clusters;
    line << ": " << part[0] << " + " << part[1] << " + " << part[2] << " + " << part[3] << " = "
         << part[4];
    slow.push_back({part[4], line.str()});
  }
  std::printf("  window latency by part (cycles):\n");
  for (int k = 0; k < 5; ++k) {
    std::printf("    %-22s p50 %6llu  p99 %6llu  max %6llu\n", names[k],
                static_cast<unsigned long long>(parts[k].quantile(0.5)),
                static_cast<unsigned long long>(parts[k].quantile(0.99)),
                static_cast<unsigned long long>(parts[k].quantile(1.0)));
  }
  std::sort(slow.rbegin(), slow.rend());
  std::printf("  %zu windows at or above %llu cycles\n", slow.size(),
              static_cast<unsigned long long>(target));
  for (size_t n = 0; n < slow.size() && n < 10; ++n) {
    std::printf("    %s\n", slow[n].second.c_str());
  }
}

// Shots of d noisy rounds and a perfect final round, as many as the budget allows
void CaseRunner::step_accuracy(const Step& step) {
  if (step.args.count("weights")) {
    step_accuracy_weights(step);
    return;
  }
  if (step.args.count("corr")) {
    step_accuracy_corr(step);
    return;
  }
  if (step.args.count("leak")) {
    step_accuracy_leak(step);
    return;
  }
  tb_->wait_input_idle();
  const kuf::Config config = tb_->model().next_packet_config();
  const int d = config.distance;
  const double p = real(step, "p", 0.005);
  const long shots = number(step, "shots", 50000);
  const uint64_t seed = static_cast<uint64_t>(number(step, "seed", 1)) * 1000003ULL +
                        static_cast<uint64_t>(d);
  const double minutes = minutes_override_ >= 0 ? minutes_override_ : real(step, "minutes", 60);
  const long progress = number(step, "progress", 0);
  expect(config.window == 2 * d && config.basis == kuf::Basis::Both && !config.code_capacity &&
             !config.erasure && config.streams == 1,
         "the accuracy shots need W = 2d, basis both, phenomenological, one stream");
  kuf::NoisyStream source(d, p, seed);  // the sampler, seed and order of the model's accuracy run
  const auto wall_start = std::chrono::steady_clock::now();
  auto elapsed = [&]() {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  };

  // At most three shots are buffered, far below the 64 slots of the stream
  const size_t records_per_shot = static_cast<size_t>(2 * (d + 1));
  long shot = 0;
  for (; shot < shots && elapsed() < 60.0 * minutes; ++shot) {
    send_shot(source, d, 2 * records_per_shot);
    if (progress > 0 && (shot + 1) % progress == 0) {
      std::printf("  d %d: %ld shots sent, %llu records checked, cycle %llu, %.0f s\n", d,
                  shot + 1, static_cast<unsigned long long>(tb_->records_checked),
                  static_cast<unsigned long long>(tb_->cycle()), elapsed());
      std::fflush(stdout);
    }
  }
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  std::printf("  accuracy shots at d %d, p %.4f, seed %llu: %ld of %ld ran on the RTL%s, %.0f s\n",
              d, p, static_cast<unsigned long long>(seed), shot, shots,
              shot < shots ? " (stopped by the time budget)" : "", elapsed());
}

// A whole set with new weights and the running format, once every record has left
void CaseRunner::select_weights(uint32_t word) {
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  tb_->write(KUF_REG_WEIGHTS, word);
  tb_->read(KUF_REG_WEIGHTS);
  tb_->write(KUF_REG_CONFIG, tb::config_word(tb_->model().written()));
  tb_->verify_config();
  expect(tb_->last_config_result() == kuf::WriteResult::Accepted,
         std::string("CONFIG write for new weights: ") +
             kuf::write_result_name(tb_->last_config_result()));
  const kuf::WeightTable want = kuf::weights_of_word(word);
  expect(tb_->model().next_packet_config().weights == want,
         "the next packet does not carry the weights just written");
}

// One shot of d noisy rounds and a perfect final round, sent once at most
// backlog records of earlier shots are left
void CaseRunner::send_shot(kuf::NoisyStream& source, int distance, size_t backlog) {
  const uint64_t wait_start = tb_->cycle();
  while (tb_->model().pending_records(0) > backlog) {
    tb_->tick();
    expect(tb_->cycle() - wait_start < drain_limit_, "records of earlier shots do not leave");
  }
  source.reset();
  uint32_t first_seq = 0;
  for (int r = 0; r <= distance; ++r) {
    const kuf::RoundInput round = source.round(r == distance);
    if (r == 0) first_seq = tb_->expected_seq(0);
    send_round(0, r == distance, false, false, &round);
  }
  Harness::RunCheck check;
  check.stream = 0;
  check.first_seq = first_seq;
  check.final_seq = first_seq + static_cast<uint32_t>(distance);
  check.distance = distance;
  check.x_errors = source.x_errors();
  check.z_errors = source.z_errors();
  check.check_x = true;
  check.check_z = true;
  tb_->expect_run(check);
}

// The model's logical failures of the shot just sent (bit 0 X, bit 1 Z), read
// once its final round is pushed, since the next shot's final window clears them
int CaseRunner::shot_failures(const kuf::NoisyStream& source) {
  tb_->wait_input_idle();
  const kuf::Model& model = tb_->model();
  const bool bad_x = model.observable(0, kuf::Basis::X) != source.logical(kuf::Basis::X);
  const bool bad_z = model.observable(0, kuf::Basis::Z) != source.logical(kuf::Basis::Z);
  return (bad_x ? 1 : 0) | (bad_z ? 2 : 0);
}

// The shots of the model's weighted accuracy run, data and measurement
// errors apart, under each weight setting
void CaseRunner::step_accuracy_weights(const Step& step) {
  tb_->wait_input_idle();
  const kuf::Config config = tb_->model().next_packet_config();
  const int d = config.distance;
  expect(config.window == 2 * d && config.basis == kuf::Basis::Both && !config.code_capacity &&
             !config.erasure && config.streams == 1 && !config.logical_output,
         "the accuracy shots need W = 2d, basis both, mask records, phenomenological, one stream");
  const long data_ppm = number(step, "data_ppm", 2000);
  const long measurement_ppm = number(step, "meas_ppm", 20000);
  expect(data_ppm >= 1 && data_ppm <= 499999 && measurement_ppm >= 1 && measurement_ppm <= 499999,
         "an error probability must be 1 to 499,999 ppm");
  const std::array<long, kuf::kClasses> ppm = {data_ppm, data_ppm, measurement_ppm, data_ppm};
  const kuf::ClassWeights derived = kuf::weights_from_ppm(ppm);
  const kuf::NoiseRates rates = kuf::NoiseRates::from_ppm({ppm, ppm});

  // Weight settings: a WEIGHTS word, or derived for the model's formula
  std::vector<uint32_t> settings;
  std::istringstream items(arg(step, "weights", ""));
  std::string item;
  while (std::getline(items, item, ',')) {
    const uint32_t word = item == "derived"
                              ? kuf::weights_word({derived, derived})
                              : static_cast<uint32_t>(std::stoul(item, nullptr, 0));
    const kuf::WeightTable table = kuf::weights_of_word(word);
    expect(kuf::check_weights(table[0]).empty() && kuf::check_weights(table[1]).empty(),
           "weights " + item + " holds a weight outside 1 to 7");
    settings.push_back(word);
  }
  expect(!settings.empty(), "weights= needs at least one setting");

  const ShotPlan plan = shot_plan(step, d, 4000000);
  std::printf("  weighted accuracy shots at d %d: data errors %ld ppm, measurement errors %ld ppm, "
              "seed %llu, blocks of %ld, chunks of %ld, %ld shots in flight\n",
              d, data_ppm, measurement_ppm, static_cast<unsigned long long>(plan.seed), plan.block,
              plan.chunk, plan.ahead + 1);
  std::fflush(stdout);

  std::vector<std::string> labels;
  for (uint32_t word : settings) {
    char label[32];
    std::snprintf(label, sizeof label, "weights 0x%08x", word);
    labels.push_back(label);
  }
  run_settings("weighted", d, rates, plan, labels,
               [&](size_t s) { select_weights(settings[s]); });
}

CaseRunner::ShotPlan CaseRunner::shot_plan(const Step& step, int distance,
                                           long default_shots) const {
  ShotPlan plan;
  plan.shots = number(step, "shots", default_shots);
  plan.block = number(step, "block", 500);
  plan.chunk = number(step, "chunk", 20);
  plan.seed = static_cast<uint64_t>(number(step, "seed", 1));
  plan.minutes = minutes_override_ >= 0 ? minutes_override_ : real(step, "minutes", 60);
  plan.progress = number(step, "progress", 0);
  expect(plan.shots > 0 && plan.block > 0 && plan.chunk > 0,
         "shots, block and chunk must be positive");

  // The stream's round slots (the smallest power of two holding W + 6 rounds
  // of the build) hold the shot being sent and the shots whose records have
  // not all left. A full-size build takes two such shots, as the release step.
  const kuf::BuildSize build = tb::build_size();
  int slots = 1;
  while (slots < build.max_window + 6) slots *= 2;
  plan.ahead = std::min<long>(2, slots / (distance + 1) - 1);
  expect(plan.ahead >= 1, "the build's round slots do not hold two shots at this distance");
  return plan;
}

// Blocks of shots seeded as the model seeds them, every chunk of a block sent
// once under each setting, so that all settings see the same shots when the
// budget runs out
void CaseRunner::run_settings(const std::string& title, int distance,
                              const kuf::NoiseRates& rates, const ShotPlan& plan,
                              const std::vector<std::string>& labels,
                              const std::function<void(size_t)>& select) {
  const int d = distance;
  const size_t backlog = static_cast<size_t>(plan.ahead) * static_cast<size_t>(2 * (d + 1));
  const auto wall_start = std::chrono::steady_clock::now();
  auto elapsed = [&]() {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  };

  struct Tally {
    long fail_x = 0;
    long fail_z = 0;
    long fail = 0;
  };
  std::vector<Tally> tallies(labels.size());
  long in_every = 0;
  const uint64_t records_before = tb_->records_checked;
  kuf::NoisyStream source(d, rates, 0);
  long shot = 0;
  long next_report = plan.progress;
  while (shot < plan.shots && elapsed() < 60.0 * plan.minutes) {
    const long block_index = shot / plan.block;
    if (shot % plan.block == 0) {
      source = kuf::NoisyStream(d, rates, kuf::block_seed(plan.seed, d, block_index));
    }
    const long count =
        std::min({plan.chunk, plan.shots - shot, (block_index + 1) * plan.block - shot});
    const kuf::NoisyStream chunk_start = source;
    std::vector<int> failed_every(static_cast<size_t>(count), 1);
    for (size_t s = 0; s < labels.size(); ++s) {
      source = chunk_start;
      select(s);
      for (long n = 0; n < count; ++n) {
        send_shot(source, d, backlog);
        const int failed = shot_failures(source);
        tallies[s].fail_x += failed & 1;
        tallies[s].fail_z += (failed >> 1) & 1;
        tallies[s].fail += failed ? 1 : 0;
        failed_every[static_cast<size_t>(n)] &= failed ? 1 : 0;
      }
    }
    for (int failed : failed_every) in_every += failed;
    shot += count;
    if (plan.progress > 0 && shot >= next_report) {
      next_report += plan.progress;
      std::printf("  d %d: %ld shots under each setting, %llu records checked, cycle %llu, %.0f s\n",
                  d, shot, static_cast<unsigned long long>(tb_->records_checked),
                  static_cast<unsigned long long>(tb_->cycle()), elapsed());
      std::fflush(stdout);
    }
  }
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  std::printf("  %s accuracy shots at d %d: %ld of %ld ran on the RTL under each of %zu "
              "settings%s, %llu records checked, %.0f s\n",
              title.c_str(), d, shot, plan.shots, labels.size(),
              shot < plan.shots ? " (stopped by the time budget)" : "",
              static_cast<unsigned long long>(tb_->records_checked - records_before), elapsed());
  for (size_t s = 0; s < labels.size(); ++s) {
    std::printf("    %s: model failures X %ld, Z %ld, either %ld\n", labels[s].c_str(),
                tallies[s].fail_x, tallies[s].fail_z, tallies[s].fail);
  }
  std::printf("    shots failing under every setting: %ld\n", in_every);
}

void CaseRunner::select_correlation(bool on) {
  select_format(on, tb_->model().written().leak);
}

// The running set with CORR and LEAK changed, once every record has left
void CaseRunner::select_format(bool correlation, bool leak) {
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  kuf::Config config = tb_->model().written();
  config.correlation = correlation;
  config.leak = leak;
  tb_->write(KUF_REG_CONFIG, tb::config_word(config));
  tb_->verify_config();
  const kuf::WriteResult result = tb_->last_config_result();
  const std::string fields = std::string("CORR ") + (correlation ? "1" : "0") + " and LEAK " +
                             (leak ? "1" : "0");
  expect(result == kuf::WriteResult::Accepted,
         "CONFIG write for " + fields + ": " + kuf::write_result_name(result));
  expect(tb_->model().next_packet_config().correlation == correlation &&
             tb_->model().next_packet_config().leak == leak,
         "the next packet does not carry the " + fields + " just written");
  if (leak) leak_seen_ = true;
}

// The shots of the model's leakage accuracy run (kuf_model_run leak),
// phenomenological errors at p with leakage at p_L, each chunk sent under
// every LEAK setting on the same physical errors. With LEAK 0 the packets
// carry no flags.
void CaseRunner::step_accuracy_leak(const Step& step) {
  tb_->wait_input_idle();
  const kuf::Config config = tb_->model().next_packet_config();
  const int d = config.distance;
  expect(config.window == 2 * d && config.basis == kuf::Basis::Both && !config.code_capacity &&
             !config.erasure && config.streams == 1 && !config.logical_output &&
             !config.correlation &&
             config.weights == kuf::WeightTable{kuf::kUnitWeights, kuf::kUnitWeights},
         "the leakage accuracy shots need W = 2d, basis both, mask records, phenomenological, "
         "erasure and correlation off, one stream and every weight 2");
  const long p_ppm = number(step, "p_ppm", 5000);
  const long leak_ppm = number(step, "leak_ppm", 5000);
  expect(p_ppm >= 1 && p_ppm <= 499999 && leak_ppm >= 1 && leak_ppm <= 499999,
         "an error probability must be 1 to 499,999 ppm");
  const double p = static_cast<double>(p_ppm) * 1e-6;
  kuf::NoiseRates rates = kuf::NoiseRates::phenomenological(p, p);
  rates.leak = static_cast<double>(leak_ppm) * 1e-6;

  std::vector<int> settings = list(step, "leak", {});
  expect(!settings.empty(), "leak= needs at least one setting");
  for (int setting : settings) expect(setting == 0 || setting == 1, "leak= takes 0 and 1");

  const ShotPlan plan = shot_plan(step, d, 2000);
  std::printf("  leakage accuracy shots at d %d: p %.6f, p_L %.6f, seed %llu, blocks of %ld, "
              "chunks of %ld, %ld shots in flight\n",
              d, p, rates.leak, static_cast<unsigned long long>(plan.seed), plan.block,
              plan.chunk, plan.ahead + 1);
  std::fflush(stdout);

  std::vector<std::string> labels;
  for (int setting : settings) labels.push_back(setting ? "LEAK on" : "LEAK off");
  run_settings("leakage", d, rates, plan, labels, [&](size_t s) {
    if (tb_->model().next_packet_config().leak != (settings[s] != 0)) {
      select_format(false, settings[s] != 0);
    }
  });
}

// The shots of the model's correlated accuracy run (kuf_model_run corr),
// depolarizing or independent data errors and measurement errors, under each
// CORR setting
void CaseRunner::step_accuracy_corr(const Step& step) {
  tb_->wait_input_idle();
  const kuf::Config config = tb_->model().next_packet_config();
  const int d = config.distance;
  expect(config.window == 2 * d && config.basis == kuf::Basis::Both && !config.code_capacity &&
             !config.erasure && config.streams == 1 && !config.logical_output &&
             config.weights == kuf::WeightTable{kuf::kUnitWeights, kuf::kUnitWeights},
         "the correlated accuracy shots need W = 2d, basis both, mask records, "
         "phenomenological, one stream and every weight 2");
  const std::string noise = arg(step, "noise", "depolarizing");
  expect(noise == "depolarizing" || noise == "independent",
         "noise= takes depolarizing or independent");
  const long data_ppm = number(step, "data_ppm", 15000);
  const long measurement_ppm = number(step, "meas_ppm", 10000);
  expect(data_ppm >= 1 && data_ppm <= 499999 && measurement_ppm >= 1 && measurement_ppm <= 499999,
         "an error probability must be 1 to 499,999 ppm");
  const double data = static_cast<double>(data_ppm) * 1e-6;
  const double measurement = static_cast<double>(measurement_ppm) * 1e-6;
  const kuf::NoiseRates rates = noise == "depolarizing"
                                    ? kuf::NoiseRates::depolarizing(data, measurement)
                                    : kuf::NoiseRates::phenomenological(data, measurement);

  // CORR settings in the order each chunk is sent under them
  std::vector<int> settings = list(step, "corr", {});
  expect(!settings.empty(), "corr= needs at least one setting");
  for (int setting : settings) expect(setting == 0 || setting == 1, "corr= takes 0 and 1");

  const ShotPlan plan = shot_plan(step, d, 2000);
  std::printf("  correlated accuracy shots at d %d: %s data errors %ld ppm, measurement errors %ld "
              "ppm, seed %llu, blocks of %ld, chunks of %ld, %ld shots in flight\n",
              d, noise.c_str(), data_ppm, measurement_ppm,
              static_cast<unsigned long long>(plan.seed), plan.block, plan.chunk, plan.ahead + 1);
  std::fflush(stdout);

  std::vector<std::string> labels;
  for (int setting : settings) labels.push_back(setting ? "correlation on" : "correlation off");
  run_settings("correlated", d, rates, plan, labels, [&](size_t s) {
    if (tb_->model().next_packet_config().correlation != (settings[s] != 0)) {
      select_correlation(settings[s] != 0);
    }
  });
}

CaseRunner::CounterBase CaseRunner::model_totals() const {
  const kuf::Model& model = tb_->model();
  CounterBase totals;
  totals.windows = model.window_stats().size();
  for (const kuf::WindowStats& stat : model.window_stats()) {
    totals.clusters += static_cast<uint64_t>(stat.clusters);
    totals.steps += static_cast<uint64_t>(stat.growth_steps);
  }
  totals.overflow = model.dropped(kuf::DropCause::Overflow);
  totals.framing = model.dropped(kuf::DropCause::Framing);
  totals.leak_rounds = tb_->leak_rounds;
  return totals;
}

// Cleared only once every record has left, so no counted event meets the clear
void CaseRunner::step_clear_counters() {
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  tb_->write(KUF_REG_CTRL, KUF_CTRL_CLR_COUNTERS);
  const std::pair<uint32_t, const char*> counters[] = {
      {KUF_REG_WINDOWS, "WINDOWS"},       {KUF_REG_CLUSTERS, "CLUSTERS"},
      {KUF_REG_GROW_STEPS, "GROW_STEPS"}, {KUF_REG_DROP_OVF, "DROP_OVF"},
      {KUF_REG_DROP_FRAME, "DROP_FRAME"}, {KUF_REG_WORST_CYC, "WORST_CYC"},
      {KUF_REG_WORST_WIN, "WORST_WIN"},   {KUF_REG_LEAK_ROUNDS, "LEAK_ROUNDS"}};
  for (const auto& counter : counters) {
    if (counter.first == KUF_REG_LEAK_ROUNDS && !leak_seen_) continue;
    const uint32_t seen = tb_->read(counter.first);
    expect(seen == 0, std::string(counter.second) + " reads " + std::to_string(seen) +
                          " after CLR_COUNTERS");
  }
  expect(tb_->read(KUF_REG_CTRL) == 0, "CTRL does not read 0");
  counter_base_ = model_totals();
  last_overflow_ = 0;
}

void CaseRunner::check_state() {
  tb_->wait_input_idle();
  tb_->drain(drain_limit_);
  kuf::Model& model = tb_->model();

  // Frames and observables
  for (int stream = 0; stream < kuf::kStreams; ++stream) {
    for (int pauli = 0; pauli < 2; ++pauli) {
      const std::vector<uint8_t>& want =
          model.frame(stream, pauli == 0 ? kuf::Basis::X : kuf::Basis::Z);
      for (uint32_t word = 0; word < KUF_FRAME_WORDS; ++word) {
        tb_->write(KUF_REG_FRAME_SEL, (word << KUF_FSEL_WORD_SHIFT) |
                                          (pauli ? KUF_FSEL_PAULI_Z : 0u) |
                                          (static_cast<uint32_t>(stream) << KUF_FSEL_STREAM_SHIFT));
        const uint32_t seen = tb_->read(KUF_REG_FRAME_DATA);
        uint32_t expected = 0;
        for (uint32_t bit = 0; bit < 32; ++bit) {
          const size_t q = word * 32 + bit;
          if (q < want.size() && want[q]) expected |= 1u << bit;
        }
        if (seen != expected) {
          char text[160];
          std::snprintf(text, sizeof text,
                        "%s frame of stream %d word %u: expected 0x%08x, seen 0x%08x",
                        pauli ? "Z" : "X", stream, word, expected, seen);
          throw Failure(text);
        }
      }
    }
  }
  uint32_t observables = 0;
  for (int stream = 0; stream < kuf::kStreams; ++stream) {
    if (model.observable(stream, kuf::Basis::X)) observables |= KUF_OBS_X(stream);
    if (model.observable(stream, kuf::Basis::Z)) observables |= KUF_OBS_Z(stream);
  }
  const uint32_t seen_obs = tb_->read(KUF_REG_OBSERVABLES);
  expect(seen_obs == observables, "OBSERVABLES " + std::to_string(seen_obs) + ", expected " +
                                      std::to_string(observables));

  // Counters since the last clear
  const CounterBase totals = model_totals();
  const size_t want_windows = totals.windows - counter_base_.windows;
  const uint64_t clusters = totals.clusters - counter_base_.clusters;
  const uint64_t steps = totals.steps - counter_base_.steps;
  const uint64_t want_ovf = totals.overflow - counter_base_.overflow;
  const uint64_t want_framing = totals.framing - counter_base_.framing;
  const uint32_t windows = tb_->read(KUF_REG_WINDOWS);
  expect(windows == want_windows,
         "WINDOWS " + std::to_string(windows) + ", expected " + std::to_string(want_windows));
  const uint32_t seen_clusters = tb_->read(KUF_REG_CLUSTERS);
  expect(seen_clusters == clusters, "CLUSTERS " + std::to_string(seen_clusters) +
                                        ", expected " + std::to_string(clusters));
  const uint32_t seen_steps = tb_->read(KUF_REG_GROW_STEPS);
  expect(seen_steps == steps, "GROW_STEPS " + std::to_string(seen_steps) + ", expected " +
                                  std::to_string(steps));
  const uint32_t ovf = tb_->read(KUF_REG_DROP_OVF);
  expect(ovf == want_ovf,
         "DROP_OVF " + std::to_string(ovf) + ", expected " + std::to_string(want_ovf));
  const uint32_t frame_drops = tb_->read(KUF_REG_DROP_FRAME);
  expect(frame_drops == want_framing, "DROP_FRAME " + std::to_string(frame_drops) +
                                          ", expected " + std::to_string(want_framing));
  if (leak_seen_) {
    expect(tb_->leak_rounds == model.leak_rounds(),
           "the harness counts " + std::to_string(tb_->leak_rounds) +
               " flagged rounds since reset, the model " + std::to_string(model.leak_rounds()));
    const uint64_t want_leak = totals.leak_rounds - counter_base_.leak_rounds;
    const uint32_t leak_rounds = tb_->read(KUF_REG_LEAK_ROUNDS);
    expect(leak_rounds == want_leak, "LEAK_ROUNDS " + std::to_string(leak_rounds) +
                                         ", expected " + std::to_string(want_leak));
    if (want_leak > 0) tb_->cover["leak_rounds_checked"]++;
  }
  if (windows > 0) {
    const uint32_t worst_win = tb_->read(KUF_REG_WORST_WIN);
    expect(tb_->read(KUF_REG_WORST_CYC) > 0, "WORST_CYC is 0 after decoded windows");
    expect(worst_win >= 1 && worst_win <= windows, "WORST_WIN out of range");
  }
  tb_->verify_config();
  tb_->check_settings_matched();
  check_placements();
}

void CaseRunner::execute(const Step& step) {
  const std::string& name = step.name;
  if (name == "watchdog") {
    tb_->set_watchdog(static_cast<uint64_t>(number(step, "cycles", 200000)));
  } else if (name == "drain_limit") {
    drain_limit_ = static_cast<uint64_t>(number(step, "cycles", 3000000));
  } else if (name == "cover") {
    for (const std::string& word : step.words) required_cover_.push_back(word);
  } else if (name == "stagger_rule") {
    stagger_rule_ = true;
  } else if (name == "config") {
    step_config(step);
    if (tb_->model().written().leak) leak_seen_ = true;
  } else if (name == "check_config") {
    tb_->verify_config();
  } else if (name == "wait_input") {
    // Every queued beat sent, so that the next step sees the epoch its packets opened
    tb_->wait_input_idle();
  } else if (name == "weights") {
    step_weights(step);
  } else if (name == "check_weights") {
    // WEIGHTS against the model, and against the case's own value if it gives one
    const uint32_t seen = tb_->read(KUF_REG_WEIGHTS);
    if (step.args.count("value")) {
      const uint32_t want = static_cast<uint32_t>(std::stoul(arg(step, "value", "0"), nullptr, 0));
      char text[64];
      std::snprintf(text, sizeof text, "WEIGHTS reads 0x%08x, the case expects 0x%08x", seen, want);
      expect(seen == want, text);
    }
  } else if (name == "clear_status") {
    // Write-one-to-clear of the sticky flags, BAD_CONFIG and EPOCH_FULL unless value= says
    tb_->wait_input_idle();
    tb_->write(KUF_REG_STATUS, static_cast<uint32_t>(
                                   number(step, "value", KUF_ST_BAD_CONFIG | KUF_ST_EPOCH_FULL)));
  } else if (name == "input_stall") {
    // Longest input stall since the last such step, against a bound of the case
    const uint64_t below = static_cast<uint64_t>(number(step, "below", 64));
    tb_->wait_input_idle();
    std::printf("  longest input stall %llu cycles\n",
                static_cast<unsigned long long>(tb_->longest_input_stall()));
    expect(tb_->longest_input_stall() < below,
           "s_axis_tready stayed low for " + std::to_string(tb_->longest_input_stall()) +
               " cycles against a packet, the case allows fewer than " + std::to_string(below));
    tb_->clear_input_stall();
  } else if (name == "period") {
    const uint32_t period = static_cast<uint32_t>(number(step, "cycles", 575));
    tb_->write(KUF_REG_ROUND_PERIOD, period);
    expect(tb_->read(KUF_REG_ROUND_PERIOD) == period, "ROUND_PERIOD does not read back");
    // The register keeps 0, but the round timer and the model count it as 1
    round_period_ = std::max<uint32_t>(period, 1);
    tb_->model().set_round_period(round_period_);
  } else if (name == "noise") {
    noise_.data = real(step, "data", 0.0);
    noise_.meas = real(step, "meas", 0.0);
    noise_.erase = real(step, "erase", 0.0);
    noise_.independent = number(step, "independent", 0) != 0;
    // px=, py= and pz= give X, Y and Z rates apart, in place of data=
    noise_.px = real(step, "px", 0.0);
    noise_.py = real(step, "py", 0.0);
    noise_.pz = real(step, "pz", 0.0);
    noise_.leak = real(step, "leak", 0.0);
    expect(noise_.leak >= 0.0 && noise_.leak <= 1.0, "leak= must be 0 to 1");
    expect(!noise_.pauli() || (noise_.data == 0.0 && !noise_.independent),
           "noise takes data= or px=, py= and pz=, not both");
    expect(noise_.px >= 0.0 && noise_.py >= 0.0 && noise_.pz >= 0.0 &&
               noise_.px + noise_.py + noise_.pz <= 1.0,
           "px, py and pz must be 0 or more and add up to 1 at most");
  } else if (name == "gaps") {
    tb_->set_gaps(real(step, "p", 0.0));
  } else if (name == "backpressure") {
    tb_->set_backpressure(real(step, "p", 0.0));
  } else if (name == "hold") {
    tb_->wait_input_idle();
    tb_->hold_output(true);
  } else if (name == "release") {
    // after=N releases N cycles from now, so the steps that follow run against a held output
    if (step.args.count("after")) {
      tb_->release_output_after(static_cast<uint64_t>(number(step, "after", 0)));
    } else {
      tb_->hold_output(false);
    }
  } else if (name == "idle") {
    tb_->idle(static_cast<int>(number(step, "cycles", 100)));
  } else if (name == "run") {
    step_run(step);
  } else if (name == "overflow") {
    step_overflow(step);
  } else if (name == "bad_packet") {
    step_bad_packet(step);
  } else if (name == "fill") {
    step_fill(step);
  } else if (name == "overflow_round") {
    step_overflow_round(step);
  } else if (name == "expect_status") {
    step_expect_status(step);
  } else if (name == "bad_config") {
    step_bad_config(step);
  } else if (name == "irq") {
    step_irq();
  } else if (name == "reset") {
    step_reset(step);
  } else if (name == "check") {
    check_state();
  } else if (name == "clear_counters") {
    step_clear_counters();
  } else if (name == "check_regs") {
    expect(tb_->read(KUF_REG_ID) == KUF_ID_VALUE, "ID differs");
    expect(tb_->read(KUF_REG_VERSION) == KUF_VERSION_VALUE, "VERSION differs");
    expect(tb_->read(KUF_REG_CONFIG) == KUF_CONFIG_RESET, "CONFIG is not at its reset value");
    expect(tb_->read(KUF_REG_ACTIVE) == KUF_CONFIG_RESET, "ACTIVE is not at its reset value");
    expect(tb_->read(KUF_REG_ROUND_PERIOD) == KUF_ROUND_PERIOD_RESET,
           "ROUND_PERIOD is not at its reset value");
    expect(tb_->read(KUF_REG_STATUS) == 0, "STATUS is not 0 after reset");
    expect(tb_->read(KUF_REG_IRQ_MASK) == 0, "IRQ_MASK is not 0 after reset");
    expect(tb_->read(KUF_REG_OBSERVABLES) == 0, "OBSERVABLES is not 0 after reset");
    expect(tb_->read(KUF_REG_STAGGER) == 0, "STAGGER is not 0 after reset");
    expect(tb_->read(KUF_REG_WINDOWS) == 0, "WINDOWS is not 0 after reset");
    expect(tb_->read(KUF_REG_DROP_OVF) == 0, "DROP_OVF is not 0 after reset");
    expect(tb_->read(KUF_REG_DROP_FRAME) == 0, "DROP_FRAME is not 0 after reset");
    expect(!leak_seen_ || tb_->read(KUF_REG_LEAK_ROUNDS) == 0, "LEAK_ROUNDS is not 0 after reset");
    expect(tb_->read(0x0fc) == 0, "an unmapped address does not read 0");
  } else if (name == "expect_pending") {
    const bool want = number(step, "value", 1) != 0;
    expect(((tb_->read(KUF_REG_STATUS) & KUF_ST_PENDING) != 0) == want,
           "STATUS.PENDING differs from the case");
    expect(tb_->model().pending() == want, "the case and the model disagree on a pending set");
  } else if (name == "error") {
    step_error(step);
  } else if (name == "erase") {
    // Erasure flag of one qubit in the next round only, with no error of its own
    const int stream = static_cast<int>(number(step, "stream", 0));
    streams_[stream].pending_erasures.push_back(static_cast<int>(number(step, "qubit", 0)));
  } else if (name == "leak") {
    step_leak(step);
  } else if (name == "flip") {
    step_flip(step);
  } else if (name == "partial") {
    // Opening beats of a packet that a reset will cut
    const int beats = static_cast<int>(number(step, "beats", 1));
    tb_->wait_input_idle();
    std::vector<uint64_t> words;
    for (int i = 0; i <= beats; ++i) words.push_back(tb_->rng().next());
    const kuf::Config format = tb_->model().next_packet_config();
    kuf::RoundInput cut;
    tb_->enqueue_packet(static_cast<int>(number(step, "stream", 0)), words, false,
                        tb::Fate::Unknown, &cut, format.distance, format.erasure, format.leak);
    tb_->send_partial(beats);
  } else if (name == "expect_frame") {
    // The frame built from the mask records of the last run, against the qubits the case names
    tb_->wait_input_idle();
    tb_->drain(drain_limit_);
    const int stream = static_cast<int>(number(step, "stream", 0));
    const std::string pauli = arg(step, "pauli", "");
    expect(pauli == "x" || pauli == "z", "expect_frame needs pauli=x or pauli=z");
    const std::vector<uint8_t>& frame = tb_->record_frame(stream, pauli == "z" ? 1 : 0);
    std::set<int> want;
    if (!arg(step, "qubits", "").empty()) {
      for (int qubit : list(step, "qubits", {})) want.insert(qubit);
    }
    std::string seen;
    bool same = true;
    for (size_t q = 0; q < frame.size(); ++q) {
      if (frame[q]) seen += (seen.empty() ? "" : ",") + std::to_string(q);
      same = same && (frame[q] != 0) == (want.count(static_cast<int>(q)) != 0);
    }
    for (int qubit : want) same = same && qubit >= 0 && static_cast<size_t>(qubit) < frame.size();
    expect(same, pauli + " frame of stream " + std::to_string(stream) +
                     " from the records flips {" + seen + "}, the case expects {" +
                     arg(step, "qubits", "") + "}");
    tb_->cover["frame_expected"]++;
  } else if (name == "expect_observables") {
    tb_->wait_input_idle();
    tb_->drain(drain_limit_);
    const uint32_t want = static_cast<uint32_t>(number(step, "value", 0));
    const uint32_t seen = tb_->read(KUF_REG_OBSERVABLES);
    expect(seen == want, "OBSERVABLES " + std::to_string(seen) + ", the case expects " +
                             std::to_string(want));
  } else if (name == "latency") {
    step_latency(step);
  } else if (name == "accuracy") {
    step_accuracy(step);
  } else {
    throw Failure("unknown step " + name);
  }
}

int CaseRunner::run() {
  std::printf("case %s seed %llu\n", path_.c_str(), static_cast<unsigned long long>(seed_));
  try {
    tb_->reset_block(8, false);
    for (const Step& step : steps_) {
      current_line_ = step.line;
      execute(step);
    }
    tb_->wait_input_idle();
    tb_->drain(drain_limit_);
    if (tb_->config_writes_verified() != tb_->config_writes()) tb_->verify_config();
    tb_->check_settings_matched();
    check_placements();
    for (const std::string& text : deferred_) std::printf("  %s\n", text.c_str());
    if (!deferred_.empty()) throw Failure(std::to_string(deferred_.size()) + " deferred failures");
    for (const std::string& name : required_cover_) {
      if (!tb_->cover.count(name)) throw Failure("cover point " + name + " was not hit");
    }
  } catch (const std::exception& error) {
    std::printf("FAIL %s (seed %llu, step at line %d, cycle %llu): %s\n", path_.c_str(),
                static_cast<unsigned long long>(seed_), current_line_,
                static_cast<unsigned long long>(tb_->cycle()), error.what());
    return 1;
  }
  std::printf("  cover:");
  for (const auto& item : tb_->cover) {
    std::printf(" %s=%llu", item.first.c_str(), static_cast<unsigned long long>(item.second));
  }
  std::printf("\n  %llu records and %llu windows checked, %d residual checks of a run and basis "
              "passed (%d run bases without a mask record for every round), %llu CONFIG writes, "
              "%llu cycles\n",
              static_cast<unsigned long long>(tb_->records_checked),
              static_cast<unsigned long long>(tb_->windows_checked), tb_->runs_checked,
              tb_->runs_skipped, static_cast<unsigned long long>(tb_->config_writes()),
              static_cast<unsigned long long>(tb_->cycle()));
  if (tb_->decodes().samples == 0) {
    std::printf("  window settings not checked: this build has no decode probe\n");
  } else {
    std::printf("  %llu windows checked against the basis and weights at their LOAD\n",
                static_cast<unsigned long long>(tb_->settings_checked));
  }
  if (tb_->layout_switches_checked > 0) {
    std::printf("  %llu format switches between the row layouts checked against the buffer hold, "
                "%llu of them with the upper bound left to the epoch rule\n",
                static_cast<unsigned long long>(tb_->layout_switches_checked),
                static_cast<unsigned long long>(tb_->layout_switches_epoch_held));
  }
  std::printf("PASS %s\n", path_.c_str());
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> cases;
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] != '+') cases.push_back(argv[i]);
  }
  if (cases.empty()) {
    std::fprintf(stderr, "usage: %s CASE_FILE...\n", argv[0]);
    return 2;
  }
  int failures = 0;
  for (const std::string& path : cases) {
    try {
      CaseRunner runner(path, argc, argv);
      failures += runner.run();
    } catch (const std::exception& error) {
      std::printf("FAIL %s: %s\n", path.c_str(), error.what());
      ++failures;
    }
  }
  std::printf("%s: %d of %zu cases failed\n", failures ? "FAIL" : "PASS", failures, cases.size());
  return failures ? 1 : 0;
}
