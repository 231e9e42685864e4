// Stream-level reference model: ingest, windows, commit and frames
#include <algorithm>
#include <cctype>
#include <cmath>
#include <fstream>
#include <limits>
#include <sstream>

#include "kuf_model.h"

namespace kuf {

int BuildSize::tree_depth() const {
  int depth = 1;
  for (int span = 4; span < tiles(); span *= 4) ++depth;
  return depth;
}

std::string BuildSize::check() const {
  if (max_distance < kDistanceMin || max_distance > kDistanceMax || max_distance % 2 == 0) {
    return "built distance must be odd, 3 to 17";
  }
  if (max_window < kWindowMin || max_window > kWindowMax || max_window % 2 != 0) {
    return "built window must be even, 2 to 34";
  }
  return "";
}

uint32_t weights_word(const WeightTable& weights) {
  uint32_t word = 0;
  for (int basis = 0; basis < 2; ++basis) {
    for (int c = 0; c < kClasses; ++c) {
      word |= (static_cast<uint32_t>(weights[basis][c]) & 0xfu) << (4 * (4 * basis + c));
    }
  }
  return word;
}

WeightTable weights_of_word(uint32_t word) {
  WeightTable weights;
  for (int basis = 0; basis < 2; ++basis) {
    for (int c = 0; c < kClasses; ++c) {
      weights[basis][c] = static_cast<int>((word >> (4 * (4 * basis + c))) & 0xfu);
    }
  }
  return weights;
}

std::string check_weights(const ClassWeights& weights) {
  for (int c = 0; c < kClasses; ++c) {
    if (weights[c] < kWeightMin || weights[c] > kWeightMax) {
      return "weight of class " + std::to_string(c) + " must be 1 to 7";
    }
  }
  return "";
}

ClassWeights weights_from_ppm(const std::array<long, kClasses>& ppm) {
  std::array<double, kClasses> log_ratio{};
  double largest = 0.0;
  for (int c = 0; c < kClasses; ++c) {
    if (ppm[c] < 1 || ppm[c] > 499999) {
      throw ModelError("error probability of class " + std::to_string(c) +
                       " must be 1 to 499,999 ppm");
    }
    const double p = static_cast<double>(ppm[c]);
    log_ratio[c] = std::log((1e6 - p) / p);
    largest = std::max(largest, log_ratio[c]);
  }
  ClassWeights weights;
  for (int c = 0; c < kClasses; ++c) {
    const int w = static_cast<int>(std::floor(7.0 * log_ratio[c] / largest + 0.5));
    weights[c] = std::min(kWeightMax, std::max(kWeightMin, w));
  }
  return weights;
}

uint32_t weights_word_from_ppm(const std::array<std::array<long, kClasses>, 2>& ppm) {
  return weights_word({weights_from_ppm(ppm[0]), weights_from_ppm(ppm[1])});
}

int boundary_partner(int distance, int qubit) {
  if (distance < kDistanceMin || distance > kDistanceMax || distance % 2 == 0) {
    throw ModelError("bad distance " + std::to_string(distance));
  }
  if (qubit < 0 || qubit >= distance * distance) throw ModelError("qubit outside the code");
  const int r = qubit / distance;
  const int c = qubit % distance;

  // Pair {(i - 1, c), (i, c)} of X plaquette (i, 1), i odd, or (i, d - 1), i even
  int i = -1;
  if (c == 0) {
    i = r % 2 == 1 ? r : r + 1;
    if (i > distance - 2) return -1;
  } else if (c == distance - 1) {
    i = r % 2 == 0 ? r : r + 1;
    if (i < 2 || i > distance - 1) return -1;
  } else {
    return -1;
  }
  const int partner_row = r == i ? i - 1 : i;
  return partner_row * distance + c;
}

std::vector<uint8_t> widen_marks(int distance, const std::vector<uint8_t>& marks) {
  if (static_cast<int>(marks.size()) != distance * distance) {
    throw ModelError("widen_marks: marks must hold d*d flags");
  }
  std::vector<uint8_t> widened = marks;
  for (int q = 0; q < distance * distance; ++q) {
    if (!marks[q]) continue;
    const int partner = boundary_partner(distance, q);
    if (partner >= 0) widened[partner] = 1;
  }
  return widened;
}

Config Config::reset_for(const BuildSize& build) {
  Config config;
  config.build = build;
  config.distance = build.max_distance;
  config.window = build.max_window;
  return config;
}

std::string Config::check() const {
  const std::string build_fault = build.check();
  if (!build_fault.empty()) return build_fault;
  if (distance < kDistanceMin || distance > kDistanceMax || distance % 2 == 0) {
    return "distance must be odd, 3 to 17";
  }
  if (distance > build.max_distance) return "distance above the built size";
  if (window < kWindowMin || window > kWindowMax || window % 2 != 0) {
    return "window must be even, 2 to 34";
  }
  if (window > build.max_window) return "window above the built size";
  if (streams < 1 || streams > kStreams) return "streams must be 1 to 4";
  if (streams > 1 && distance > kSmallDistanceMax) {
    return "more than one stream needs distance 9 or below";
  }
  if (basis != Basis::X && basis != Basis::Z && basis != Basis::Both) return "bad basis";
  if (correlation && basis != Basis::Both) return "correlation needs basis both";
  for (int b = 0; b < 2; ++b) {
    const std::string fault = check_weights(weights[b]);
    if (!fault.empty()) return (b == 0 ? "X " : "Z ") + fault;
  }
  if (round_period == 0) return "round period must be non-zero";
  return "";
}

bool Config::same_format(const Config& other) const {
  return distance == other.distance && erasure == other.erasure && leak == other.leak &&
         streams == other.streams;
}

bool Config::same_set(const Config& other) const {
  return same_format(other) && window == other.window && basis == other.basis &&
         code_capacity == other.code_capacity && correlation == other.correlation &&
         logical_output == other.logical_output && weights == other.weights;
}

const char* write_result_name(WriteResult result) {
  switch (result) {
    case WriteResult::Accepted:
      return "accepted";
    case WriteResult::BadConfig:
      return "BAD_CONFIG";
    case WriteResult::EpochFull:
      return "EPOCH_FULL";
  }
  return "?";
}

const char* phase_name(Phase phase) {
  switch (phase) {
    case Phase::Load:
      return "LOAD";
    case Phase::Merge:
      return "MERGE";
    case Phase::Odd:
      return "ODD";
    case Phase::Grow:
      return "GROW";
  }
  return "?";
}

std::string word_to_string(uint32_t word) {
  std::ostringstream out;
  out << "root=" << (word & kWordRootMask) << " g=" << ((word >> kWordGrowthLsb) & kWordGrowthMask)
      << " full=";
  for (int port = 0; port < kFullBits; ++port) out << ((word >> (kWordFullLsb + port)) & 1);
  out << " defect=" << ((word >> kWordDefect) & 1) << " parity=" << ((word >> kWordParity) & 1)
      << " busy=" << ((word >> kWordBusy) & 1);
  return out.str();
}

Model::Model(const Config& config) : build_(config.build) {
  if (!config.valid()) throw ModelError("model: invalid initial config: " + config.check());
  reset();
  newest_->config = config;
  written_ = config;
  weights_word_ = weights_word(config.weights);
  round_period_ = config.round_period;
}

void Model::reset() {
  newest_ = std::make_shared<Epoch>();
  newest_->config = Config::reset_for(build_);
  table_.assign(1, newest_);
  pending_.reset();
  written_ = newest_->config;
  weights_word_ = kWeightsReset;
  round_period_ = newest_->config.round_period;
  for (int s = 0; s < kStreams; ++s) {
    streams_[s] = Stream();
    streams_[s].reference[0].assign(kTiles, 0);
    streams_[s].reference[1].assign(kTiles, 0);
    streams_[s].frame[0].assign(kDataBits, 0);
    streams_[s].frame[1].assign(kDataBits, 0);
    records_[s].clear();
  }
  stats_.clear();
  dropped_[0] = dropped_[1] = 0;
  leak_rounds_ = 0;
  timer_cycle_ = 0;
  timer_count_ = 0;
  phase_g_ = 0;
}

void Model::advance_to(uint64_t cycle) {
  if (cycle <= timer_cycle_) return;
  const uint64_t period = round_period_;
  const uint64_t half = static_cast<uint64_t>(newest_->config.window / 2);
  const uint64_t total = timer_count_ + (cycle - timer_cycle_);
  uint64_t advances = total / period;
  timer_count_ = total % period;
  timer_cycle_ = cycle;
  if (advances == 0) return;
  uint64_t g = static_cast<uint64_t>(phase_g_);
  if (g >= half) {
    g = 0;
    --advances;
  }
  phase_g_ = static_cast<int>((g + advances) % half);
}

// Epoch table

int Model::epochs_in_use() const {
  int count = 0;
  for (const EpochRef& epoch : table_) count += epoch->carriers > 0 ? 1 : 0;
  return count;
}

Config Model::taken(const Config& written) const {
  Config config = written;
  config.build = build_;
  config.round_period = round_period_;
  config.weights = weights_of_word(weights_word_);
  return config;
}

bool Model::needs_epoch(const Config& written) const {
  const Config config = taken(written);
  return config.valid() && !config.same_set(newest_->config) &&
         config.same_format(newest_->config);
}

WriteResult Model::write_config(const Config& written) {
  const Config config = taken(written);
  if (!config.valid()) return WriteResult::BadConfig;
  if (config.same_set(newest_->config)) {
    pending_.reset();
    written_ = config;
    return WriteResult::Accepted;
  }

  // A set without a format change opens at the next packet, so it needs its
  // entry now. A format change waits for the switch, which may hold its packet.
  if (config.same_format(newest_->config) && epochs_in_use() >= kEpochs) {
    return WriteResult::EpochFull;
  }
  pending_ = std::make_unique<Config>(config);
  written_ = config;
  return WriteResult::Accepted;
}

bool Model::opens_now() const {
  if (!pending_) return false;
  if (pending_->same_format(newest_->config)) return true;
  for (const Stream& st : streams_) {
    if (!st.last_final) return false;
  }
  return true;
}

const Config& Model::next_packet_config() const {
  return opens_now() ? *pending_ : newest_->config;
}

void Model::open_epoch(const Config& config) {
  const uint64_t number = newest_->number + 1;
  if (newest_->carriers == 0) {
    table_.erase(std::remove(table_.begin(), table_.end(), newest_), table_.end());
  }
  if (static_cast<int>(table_.size()) >= kEpochs) {
    throw ModelError("epoch " + std::to_string(number) +
                     " opened while every epoch entry is in use (a format switch must hold "
                     "its packet until the oldest epoch is free)");
  }
  newest_ = std::make_shared<Epoch>();
  newest_->number = number;
  newest_->config = config;
  table_.push_back(newest_);
}

void Model::release(const EpochRef& epoch) {
  if (!epoch || epoch->carriers <= 0) throw ModelError("an epoch was released more often than taken");
  if (--epoch->carriers > 0 || epoch == newest_) return;
  table_.erase(std::remove(table_.begin(), table_.end(), epoch), table_.end());
}

EpochRef Model::begin_packet(uint64_t cycle) {
  advance_to(cycle);
  if (opens_now()) {
    open_epoch(*pending_);
    pending_.reset();
  }
  ++newest_->carriers;
  return newest_;
}

void Model::record_sent(const Record& record) {
  if (record.last_basis) release(record.epoch);
}

EpochRef Model::newest_round_epoch(int stream) const {
  const Stream& st = streams_[stream];
  return st.rounds.empty() ? EpochRef() : st.rounds.back().epoch;
}

void Model::set_stagger(int stream, int k) {
  Stream& st = streams_[stream];
  if (st.rounds.empty() || !st.first_window) {
    throw ModelError("set_stagger: stream " + std::to_string(stream) +
                     " has no run whose first window is still to come");
  }
  const int half = st.rounds.front().epoch->config.window / 2;
  if (k < 0 || k >= half) {
    throw ModelError("set_stagger: k " + std::to_string(k) + " is not below W/2 = " +
                     std::to_string(half));
  }
  st.stagger = k;
  try_windows(stream);
}

const std::vector<uint8_t>& Model::frame(int stream, Basis pauli) const {
  return streams_[stream].frame[pauli == Basis::Z ? 1 : 0];
}

bool Model::observable(int stream, Basis basis) const {
  return streams_[stream].observable[basis == Basis::Z ? 1 : 0];
}

bool Model::pop_record(int stream, Record& record) {
  if (records_[stream].empty()) return false;
  record = std::move(records_[stream].front());
  records_[stream].pop_front();
  return true;
}

void Model::push_round(int stream, const RoundInput& round) {
  push_round(stream, round, begin_packet(round.cycle));
}

void Model::drop_round(int stream, DropCause cause, bool final, uint64_t cycle) {
  drop_round(stream, cause, final, begin_packet(cycle), cycle);
}

void Model::push_round(int stream, const RoundInput& round, const EpochRef& epoch) {
  if (stream < 0 || stream >= kStreams) throw ModelError("push_round: bad stream");
  if (!epoch || epoch->carriers <= 0) throw ModelError("push_round: the packet holds no epoch");
  advance_to(round.cycle);
  const Config& config = epoch->config;
  if (stream >= config.streams) throw ModelError("push_round: stream above the stream count");
  const Geometry& geometry = *geometry_of(config.distance);
  const size_t stabilizers = static_cast<size_t>(geometry.code_tiles());
  if (round.x.size() != stabilizers || round.z.size() != stabilizers) {
    throw ModelError("push_round: stabilizer vectors must hold (d*d-1)/2 bits");
  }
  const size_t qubits = static_cast<size_t>(config.distance * config.distance);
  if (config.erasure ? round.erasure.size() != qubits : !round.erasure.empty()) {
    throw ModelError("push_round: erasure vector must hold d*d flags exactly when erasure is on");
  }
  const bool leak_sized = config.leak ? round.leak_data.size() == qubits &&
                                            round.leak_meas_x.size() == stabilizers &&
                                            round.leak_meas_z.size() == stabilizers
                                      : round.leak_data.empty() && round.leak_meas_x.empty() &&
                                            round.leak_meas_z.empty();
  if (!leak_sized) {
    throw ModelError("push_round: leakage vectors must hold d*d and (d*d-1)/2 flags exactly "
                     "when LEAK is on");
  }
  Stream& st = streams_[stream];
  if (!st.rounds.empty() && st.rounds.back().epoch->number > epoch->number) {
    throw ModelError("push_round: a round carries an older epoch than the round before it");
  }

  // Detection events against the previous accepted round
  Buffered entry;
  entry.seq = st.next_seq++;
  entry.epoch = epoch;
  entry.end_of_run = round.final;
  for (int basis = 0; basis < 2; ++basis) {
    const std::vector<uint8_t>& raw = basis == 0 ? round.x : round.z;
    for (size_t index = 0; index < stabilizers; ++index) {
      const int tile = geometry.tile_of_index(static_cast<int>(index));
      const uint8_t bit = raw[index] & 1;
      entry.events[basis][tile] = (bit ^ st.reference[basis][tile]) != 0;
      st.reference[basis][tile] = round.final ? 0 : bit;
    }
    if (round.final) st.reference[basis].assign(kTiles, 0);
  }
  for (size_t q = 0; q < round.erasure.size(); ++q) entry.erasure[q] = round.erasure[q] & 1;

  // Leakage flags: data-qubit flags of this round and the last accepted one
  // go into the stored flags, measure-qubit flags into tile order like the events
  bool leaked = false;
  DataBits leak_data;
  for (size_t q = 0; q < round.leak_data.size(); ++q) leak_data[q] = round.leak_data[q] & 1;
  entry.erasure |= leak_data | st.held_leak;
  st.held_leak = round.final ? DataBits() : leak_data;
  leaked |= leak_data.any();
  for (int basis = 0; basis < 2; ++basis) {
    const std::vector<uint8_t>& flags = basis == 0 ? round.leak_meas_x : round.leak_meas_z;
    for (size_t index = 0; index < flags.size(); ++index) {
      if (!(flags[index] & 1)) continue;
      entry.measure_leak[basis].set(geometry.tile_of_index(static_cast<int>(index)));
      leaked = true;
    }
  }
  if (leaked) ++leak_rounds_;

  // Stagger of a new run, with W of the round's epoch
  if (st.run_start_next) {
    const int half = config.window / 2;
    const int g = phase_g_ < half ? phase_g_ : 0;
    const int offset = (stream * config.window / 8) % half;
    int k = (g - offset) % half;
    if (k < 0) k += half;
    if (st.forced_stagger >= 0) k = st.forced_stagger;
    st.stagger = k;
    st.first_window = true;
    st.run_start_next = false;
  }
  st.open_run = !round.final;
  st.last_final = round.final;
  if (round.final) st.run_start_next = true;
  st.rounds.push_back(entry);
  try_windows(stream);
}

void Model::drop_round(int stream, DropCause cause, bool final, const EpochRef& epoch,
                       uint64_t cycle) {
  advance_to(cycle);
  release(epoch);
  ++dropped_[static_cast<int>(cause)];
  if (stream < 0 || stream >= kStreams) return;
  Stream& st = streams_[stream];

  // The last round of a stream for the format switch
  if (cause == DropCause::Overflow) st.last_final = final;
  if (cause == DropCause::Framing && final) st.last_final = true;
  if (!final) return;
  st.reference[0].assign(kTiles, 0);
  st.reference[1].assign(kTiles, 0);
  st.held_leak.reset();
  if (!st.open_run || st.rounds.empty()) return;
  if (!st.rounds.back().end_of_run) st.rounds.back().end_of_run = true;
  st.open_run = false;
  st.run_start_next = true;
  try_windows(stream);
}

const std::shared_ptr<const Geometry>& Model::geometry_of(int distance) {
  if (distance < kDistanceMin || distance > kDistanceMax) {
    throw ModelError("bad distance " + std::to_string(distance));
  }
  std::shared_ptr<const Geometry>& entry = geometries_[distance];
  if (!entry) entry = std::make_shared<const Geometry>(distance, build_);
  return entry;
}

void Model::try_windows(int stream) {
  Stream& st = streams_[stream];
  for (;;) {
    if (st.rounds.empty()) return;
    const Config& config = st.rounds.front().epoch->config;
    const int half = config.window / 2;
    const int stagger = st.first_window ? st.stagger : 0;
    if (stagger >= half) throw ModelError("stagger k is not below W/2 of the run's first window");
    const int nominal = std::max(1, config.window - stagger);
    const size_t limit = std::min(st.rounds.size(), static_cast<size_t>(nominal));
    size_t end = limit;
    for (size_t index = 0; index < limit; ++index) {
      if (st.rounds[index].end_of_run) {
        end = index;
        break;
      }
    }
    if (end < limit) {
      const int layers = static_cast<int>(end) + 1;
      decode_window(stream, static_cast<size_t>(layers), layers, true);
      continue;
    }
    if (st.rounds.size() < static_cast<size_t>(nominal)) return;
    const int commit = std::min(nominal, std::max(1, half - stagger));
    decode_window(stream, static_cast<size_t>(nominal), commit, false);
  }
}

void Model::decode_window(int stream, size_t layers, int commit_layers, bool final) {
  Stream& st = streams_[stream];
  const Config config = st.rounds.front().epoch->config;
  const int d = config.distance;
  const Geometry& geometry = *geometry_of(d);
  const bool first_of_run = st.first_window;
  if (first_of_run) {
    for (int pauli = 0; pauli < 2; ++pauli) st.frame[pauli].assign(d * d, 0);
    st.observable[0] = st.observable[1] = false;
  }

  // Widened marks of the X records, per commit layer in physical order
  const bool correlated = config.correlation && config.basis == Basis::Both;
  std::vector<std::vector<uint8_t>> marks;

  const int last_basis = config.basis == Basis::X ? 0 : 1;
  for (int basis = 0; basis < 2; ++basis) {
    if (config.basis != Basis::Both && static_cast<int>(config.basis) != basis) continue;
    const Basis b = basis == 0 ? Basis::X : Basis::Z;
    WindowSpec spec;
    spec.distance = d;
    spec.layers = static_cast<int>(layers);
    spec.commit_layers = commit_layers;
    spec.final = final;
    spec.code_capacity = config.code_capacity;
    spec.build = build_;
    spec.basis = b;
    spec.weights = config.weights[basis];
    const bool marked = correlated && b == Basis::Z;
    const bool stored_flags = config.erasure || config.leak;
    int mark_count = 0;
    for (size_t l = 0; l < layers; ++l) {
      spec.defects.push_back(st.rounds[l].events[basis]);

      // Measure-qubit flags erase the up edge, which the newest layer of a
      // final window and code capacity do not have
      if (config.leak) {
        const bool up_edge = !config.code_capacity && !(final && l + 1 == layers);
        spec.time_erasures.push_back(up_edge ? st.rounds[l].measure_leak[basis] : TileBits());
      }
      if (!stored_flags && !marked) continue;

      // Stored flags ORed with the marks of a commit layer, then rotated
      const bool commit_layer = static_cast<int>(l) < commit_layers;
      DataBits image;
      for (int r = 0; r < d; ++r) {
        for (int c = 0; c < d; ++c) {
          const int q = r * d + c;
          const bool mark = marked && commit_layer && marks[l][q];
          mark_count += mark ? 1 : 0;
          const bool flag = stored_flags && st.rounds[l].erasure[q];
          if (mark || flag) image.set(geometry.array_position(b, r, c));
        }
      }
      spec.erasures.push_back(image);
    }
    WindowDecoder decoder(spec, geometry_of(d), static_cast<bool>(on_window) && !measure_costs_);
    decoder.set_measure_costs(measure_costs_);
    decoder.run();
    const WindowResult& result = decoder.result();
    if (!final && commit_layers < static_cast<int>(layers)) {
      st.rounds[commit_layers].events[basis] ^= result.writeback;
    }

    // Frame of the other Pauli: the X graph finds Z errors
    std::vector<uint8_t>& frame = st.frame[basis == 0 ? 1 : 0];
    for (int l = 0; l < commit_layers; ++l) {
      Record rec;
      rec.stream = stream;
      rec.basis = b;
      rec.seq = st.rounds[l].seq;
      rec.distance = d;
      rec.logical = config.logical_output;
      rec.epoch = st.rounds[l].epoch;
      rec.last_basis = basis == last_basis;
      rec.mask.assign(d * d, 0);
      for (int a = 0; a < d; ++a) {
        for (int c = 0; c < d; ++c) {
          if (result.masks[l][a * geometry.data_cols() + c]) rec.mask[geometry.physical_index(b, a, c)] = 1;
        }
      }
      bool flip = false;
      bool observable = false;
      for (int q = 0; q < d * d; ++q) {
        frame[q] ^= rec.mask[q];
        const bool support = basis == 0 ? (q % d == 0) : (q < d);
        if (!support) continue;
        flip ^= rec.mask[q] != 0;
        observable ^= frame[q] != 0;
      }
      rec.flip = flip;
      rec.observable = observable;
      st.observable[basis] = observable;
      if (correlated && b == Basis::X) marks.push_back(widen_marks(d, rec.mask));
      records_[stream].push_back(std::move(rec));
    }

    WindowStats stat;
    stat.stream = stream;
    stat.basis = b;
    stat.first_seq = st.rounds.front().seq;
    stat.distance = d;
    stat.layers = static_cast<int>(layers);
    stat.commit_layers = commit_layers;
    stat.final = final;
    stat.first_of_run = first_of_run;
    stat.growth_steps = result.growth_steps;
    stat.clusters = result.clusters;
    stat.peel_entries = result.peel_entries;
    stat.epoch = st.rounds.front().epoch->number;
    stat.code_capacity = config.code_capacity;
    stat.weights = spec.weights;
    stat.correlation = correlated;
    stat.marks = mark_count;
    stats_.push_back(stat);
    if (on_window) on_window(stream, b, decoder);
  }

  for (int l = 0; l < commit_layers; ++l) st.rounds.pop_front();
  st.pointer += static_cast<uint32_t>(commit_layers);
  st.first_window = final;
}

// Shared definitions header

namespace {

int digit_value(char c, int base) {
  int digit = base;
  if (c >= '0' && c <= '9') digit = c - '0';
  if (c >= 'a' && c <= 'f') digit = c - 'a' + 10;
  if (c >= 'A' && c <= 'F') digit = c - 'A' + 10;
  return digit < base ? digit : -1;
}

// Underscores may follow the first digit. Digits x, z and ? are refused, as
// is a value past 64 bits.
bool parse_digits(const std::string& text, int base, uint64_t& value) {
  if (text.empty() || text[0] == '_') return false;
  value = 0;
  for (char c : text) {
    if (c == '_') continue;
    const int digit = digit_value(c, base);
    if (digit < 0) return false;
    const uint64_t limit = std::numeric_limits<uint64_t>::max();
    if (value > (limit - static_cast<uint64_t>(digit)) / static_cast<uint64_t>(base)) return false;
    value = value * static_cast<uint64_t>(base) + static_cast<uint64_t>(digit);
  }
  return true;
}

// Decimal, or [size]'[bodh]digits. Signed literals are refused because the
// header has none and their value would depend on the size.
bool parse_literal(const std::string& text, uint64_t& value) {
  const size_t tick = text.find('\'');
  if (tick == std::string::npos) return parse_digits(text, 10, value);

  uint64_t size = 64;
  if (tick > 0 && (!parse_digits(text.substr(0, tick), 10, size) || size == 0 || size > 64)) {
    return false;
  }
  if (tick + 1 >= text.size()) return false;
  int base = 0;
  switch (std::tolower(static_cast<unsigned char>(text[tick + 1]))) {
    case 'b':
      base = 2;
      break;
    case 'o':
      base = 8;
      break;
    case 'd':
      base = 10;
      break;
    case 'h':
      base = 16;
      break;
    default:
      return false;
  }
  if (!parse_digits(text.substr(tick + 2), base, value)) return false;
  return size == 64 || (value >> size) == 0;
}

}  // namespace

DefinitionsFile::DefinitionsFile(const std::string& path) : path_(path) {
  std::ifstream in(path);
  if (!in) throw ModelError("cannot read the shared definitions " + path);
  std::string line;
  while (std::getline(in, line)) {
    const size_t comment = line.find("//");
    if (comment != std::string::npos) line.resize(comment);
    std::istringstream words(line);
    std::string directive;
    if (!(words >> directive) || directive != "`define") continue;

    std::string name;
    if (!(words >> name)) throw ModelError(path + ": `define without a name");
    std::string body;
    std::getline(words >> std::ws, body);
    while (!body.empty() && std::isspace(static_cast<unsigned char>(body.back()))) body.pop_back();
    bodies_[name] = body;
  }
  if (in.bad()) throw ModelError("read error in the shared definitions " + path);
}

uint64_t DefinitionsFile::value(const std::string& name) const {
  const auto it = bodies_.find(name);
  if (it == bodies_.end()) throw ModelError(name + " is missing from " + path_);
  uint64_t number = 0;
  if (!parse_literal(it->second, number)) {
    throw ModelError(path_ + ": " + name + " is not a number (" + it->second + ")");
  }
  return number;
}

int DefinitionsFile::integer(const std::string& name) const {
  const uint64_t number = value(name);
  if (number > static_cast<uint64_t>(std::numeric_limits<int>::max())) {
    throw ModelError(path_ + ": " + name + " is too large for an int");
  }
  return static_cast<int>(number);
}

}  // namespace kuf
