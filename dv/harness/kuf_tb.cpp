// Top-level harness: bus drivers, monitors and scoreboard
#include "kuf_tb.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vkuf_top.h"
#include "kuf_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// CONFIG fields of a written word; false when the basis field holds 3
bool config_of_word(uint32_t word, kuf::Config& config) {
  const unsigned basis = (word & KUF_CFG_BASIS_MASK) >> KUF_CFG_BASIS_SHIFT;
  if (basis > KUF_BASIS_BOTH) return false;
  config.distance = static_cast<int>((word & KUF_CFG_DIST_MASK) >> KUF_CFG_DIST_SHIFT);
  config.window = static_cast<int>((word & KUF_CFG_WIN_MASK) >> KUF_CFG_WIN_SHIFT);
  config.basis = static_cast<kuf::Basis>(basis);
  config.code_capacity = (word & KUF_CFG_CODECAP) != 0;
  config.erasure = (word & KUF_CFG_ERASURE) != 0;
  config.streams = static_cast<int>((word & KUF_CFG_STREAMS_MASK) >> KUF_CFG_STREAMS_SHIFT) + 1;
  config.logical_output = (word & KUF_CFG_LOGICAL) != 0;
  config.correlation = (word & KUF_CFG_CORR) != 0;
  config.leak = (word & KUF_CFG_LEAK) != 0;
  return true;
}

std::string weights_string(const kuf::ClassWeights& weights) {
  std::string text;
  for (int c = 0; c < kuf::kClasses; ++c) text += (c ? "," : "") + std::to_string(weights[c]);
  return text;
}

std::string bits_string(const std::vector<uint8_t>& bits) {
  std::string text;
  for (uint8_t bit : bits) text.push_back(bit ? '1' : '0');
  return text;
}

}  // namespace

uint32_t config_word(const kuf::Config& config) {
  return KUF_CFG_VALUE(config.distance, config.window, static_cast<unsigned>(config.basis),
                       config.code_capacity, config.erasure, config.streams,
                       config.logical_output) |
         (config.correlation ? KUF_CFG_CORR : 0u) | (config.leak ? KUF_CFG_LEAK : 0u);
}

std::vector<std::pair<int, int>> boundary_pairs(int distance) {
  const int d = distance;
  std::vector<std::pair<int, int>> pairs;
  for (int i = 1; i <= d - 2; i += 2) pairs.push_back({(i - 1) * d, i * d});
  for (int i = 2; i <= d - 1; i += 2) pairs.push_back({(i - 1) * d + d - 1, i * d + d - 1});
  return pairs;
}

// Code geometry

Code::Code(int distance) : d(distance), stabilizers((distance * distance - 1) / 2) {
  const int per_row = (d - 1) / 2;
  for (int index = 0; index < stabilizers; ++index) {
    const int r = index / per_row;
    const int m = index % per_row;
    const int j = 2 * m + 1 + (r % 2 == 0 ? 1 : 0);

    // X plaquette (r, j) and Z plaquette (j, d - r) of the rotation
    const int plaquettes[2][2] = {{r, j}, {j, d - r}};
    for (int basis = 0; basis < 2; ++basis) {
      const int pi = plaquettes[basis][0];
      const int pj = plaquettes[basis][1];
      std::vector<int> qubits;
      for (int a = pi - 1; a <= pi; ++a) {
        for (int b = pj - 1; b <= pj; ++b) {
          if (a >= 0 && a < d && b >= 0 && b < d) qubits.push_back(a * d + b);
        }
      }
      (basis == 0 ? x_qubits : z_qubits).push_back(qubits);
    }
  }
}

int Code::packet_words(bool erasure, bool leak) const {
  const int stab_words = section_words(stabilizers);
  const int data_words = section_words(d * d);
  return 2 * stab_words + (erasure ? data_words : 0) + (leak ? data_words + 2 * stab_words : 0);
}

namespace {

// One section of flags from its first word; bits past the end of a short vector are 0
void pack_section(std::vector<uint64_t>& words, int first, const std::vector<uint8_t>& bits,
                  int count) {
  for (int k = 0; k < count && k < static_cast<int>(bits.size()); ++k) {
    if (bits[static_cast<size_t>(k)]) words[static_cast<size_t>(first + k / 64)] |= 1ULL << (k % 64);
  }
}

}  // namespace

std::vector<uint64_t> pack_round(const Code& code, const kuf::RoundInput& round, bool erasure,
                                 bool leak) {
  const int stab_words = code.section_words(code.stabilizers);
  const int data_words = code.section_words(code.d * code.d);
  std::vector<uint64_t> words(static_cast<size_t>(code.packet_words(erasure, leak)), 0);
  pack_section(words, 0, round.x, code.stabilizers);
  pack_section(words, stab_words, round.z, code.stabilizers);
  int next = 2 * stab_words;
  if (erasure) {
    pack_section(words, next, round.erasure, code.d * code.d);
    next += data_words;
  }
  if (leak) {
    pack_section(words, next, round.leak_data, code.d * code.d);
    pack_section(words, next + data_words, round.leak_meas_x, code.stabilizers);
    pack_section(words, next + data_words + stab_words, round.leak_meas_z, code.stabilizers);
  }
  return words;
}

void pad_leak_sections(const Code& code, std::vector<uint64_t>& words, bool erasure) {
  const int stab_words = code.section_words(code.stabilizers);
  const int data_words = code.section_words(code.d * code.d);
  const int first = 2 * stab_words + (erasure ? data_words : 0);
  auto fill = [&](int word, int bits, int count) {
    for (int k = bits; k < count * 64; ++k) {
      words[static_cast<size_t>(word + k / 64)] |= 1ULL << (k % 64);
    }
  };
  fill(first, code.d * code.d, data_words);
  fill(first + data_words, code.stabilizers, stab_words);
  fill(first + data_words + stab_words, code.stabilizers, stab_words);
}

// Noise source

void StreamSource::start_run(int distance, bool erasure, bool leak) {
  if (!code_ || code_->d != distance) code_ = std::make_shared<Code>(distance);
  erasure_ = erasure;
  leak_ = leak;
  returning_.assign(distance * distance, 0);
  x_errors_.assign(distance * distance, 0);
  z_errors_.assign(distance * distance, 0);
}

kuf::RoundInput StreamSource::next_round(Rng& rng, const NoiseParams& noise, bool final,
                                         bool perfect) {
  const Code& code = *code_;
  const int qubits = code.d * code.d;
  kuf::RoundInput round;
  round.final = final;
  if (erasure_) round.erasure.assign(qubits, 0);
  if (leak_) {
    round.leak_data.assign(qubits, 0);
    round.leak_meas_x.assign(code.stabilizers, 0);
    round.leak_meas_z.assign(code.stabilizers, 0);
  }

  // Data errors, then erasures that replace the qubit by a random Pauli
  const bool pauli = noise.pauli();
  for (int q = 0; q < qubits; ++q) {
    if (noise.independent) {
      if (rng.chance(noise.data)) x_errors_[q] ^= 1;
      if (rng.chance(noise.data)) z_errors_[q] ^= 1;
    } else if (pauli) {
      const double u = rng.uniform();
      if (u < noise.px + noise.py) x_errors_[q] ^= 1;
      if (u >= noise.px && u < noise.px + noise.py + noise.pz) z_errors_[q] ^= 1;
    } else if (rng.chance(noise.data)) {
      const int pauli = rng.below(3);
      if (pauli != 1) x_errors_[q] ^= 1;
      if (pauli != 0) z_errors_[q] ^= 1;
    }
    if (erasure_ && rng.chance(noise.erase)) {
      round.erasure[q] = 1;
      x_errors_[q] ^= static_cast<uint8_t>(rng.below(2));
      z_errors_[q] ^= static_cast<uint8_t>(rng.below(2));
    }
  }

  // Leaked data qubits: a random Pauli in the round they leak, flagged, and
  // another as they return in the next round
  if (leak_) {
    for (int q = 0; q < qubits; ++q) {
      const bool leaks = rng.chance(noise.leak);
      if (!returning_[q] && !leaks) continue;
      if (leaks) round.leak_data[q] = 1;
      const int draws = (returning_[q] ? 1 : 0) + (leaks ? 1 : 0);
      for (int n = 0; n < draws; ++n) {
        const int pauli = rng.below(4);
        if (pauli == 1 || pauli == 2) x_errors_[q] ^= 1;
        if (pauli == 2 || pauli == 3) z_errors_[q] ^= 1;
      }
      returning_[q] = leaks ? 1 : 0;
    }
  }

  // Stabilizer measurements with measurement errors
  round.x.assign(code.stabilizers, 0);
  round.z.assign(code.stabilizers, 0);
  for (int k = 0; k < code.stabilizers; ++k) {
    uint8_t x = 0;
    uint8_t z = 0;
    for (int q : code.x_qubits[k]) x ^= z_errors_[q];
    for (int q : code.z_qubits[k]) z ^= x_errors_[q];
    if (!perfect && rng.chance(noise.meas)) x ^= 1;
    if (!perfect && rng.chance(noise.meas)) z ^= 1;
    // A leaked measure qubit gives a random outcome, never in a perfect round
    if (leak_ && !perfect && rng.chance(noise.leak)) {
      round.leak_meas_x[k] = 1;
      x ^= static_cast<uint8_t>(rng.below(2));
    }
    if (leak_ && !perfect && rng.chance(noise.leak)) {
      round.leak_meas_z[k] = 1;
      z ^= static_cast<uint8_t>(rng.below(2));
    }
    round.x[k] = x;
    round.z[k] = z;
  }
  return round;
}

kuf::RoundInput StreamSource::all_fire_round(bool final) {
  const Code& code = *code_;
  kuf::RoundInput round;
  round.final = final;
  round.x.assign(code.stabilizers, 1);
  round.z.assign(code.stabilizers, 1);
  if (erasure_) round.erasure.assign(code.d * code.d, 0);
  if (leak_) {
    round.leak_data.assign(code.d * code.d, 0);
    round.leak_meas_x.assign(code.stabilizers, 0);
    round.leak_meas_z.assign(code.stabilizers, 0);
  }
  return round;
}

// Latency report

uint64_t LatencyStats::quantile(double q) const {
  if (samples.empty()) return 0;
  std::vector<uint64_t> sorted = samples;
  std::sort(sorted.begin(), sorted.end());
  const size_t index = static_cast<size_t>(q * static_cast<double>(sorted.size() - 1) + 0.5);
  return sorted[std::min(index, sorted.size() - 1)];
}

void LatencyStats::report(const char* name) const {
  if (samples.empty()) {
    std::printf("%s: no windows measured\n", name);
    return;
  }
  std::printf("%s: %zu windows, cycles p50 %llu p99 %llu max %llu\n", name, samples.size(),
              static_cast<unsigned long long>(quantile(0.5)),
              static_cast<unsigned long long>(quantile(0.99)),
              static_cast<unsigned long long>(quantile(1.0)));
}

DepthConstants read_depths(const std::string& path, const kuf::BuildSize& build) {
  const kuf::DefinitionsFile defines(path);

  // The command and completion trees are as deep as the built array's trees
  DepthConstants depths;
  depths.command = build.tree_depth();
  depths.tile_pipe = defines.integer("KUF_TILE_PIPE_DEPTH");
  depths.completion = build.tree_depth();
  return depths;
}

// Decode tracking

void DecodeTrack::load(uint64_t cycle) {
  open = true;
  peeling = false;
  start = cycle;
}

void DecodeTrack::end(uint64_t cycle) {
  last_end = cycle;
  last_length = static_cast<uint32_t>(std::min<uint64_t>(cycle - start, kLengthCap));
  open = false;
  peeling = false;
  ++ends;
  if (last_length > longest) {
    longest = last_length;
    longest_window = ends;
  }
}

// The window pulse follows peel_done by one cycle, and a clear wins over the
// pulse of its own cycle. A decode that ended in the clear cycle is therefore
// counted again as the first window after it.
void DecodeTrack::clear(uint64_t cycle) {
  const bool keep = ends > 0 && last_end == cycle;
  ends = 0;
  longest = 0;
  longest_window = 0;
  if (keep) {
    ends = 1;
    longest = last_length;
    longest_window = last_length > 0 ? 1 : 0;
  }
}

namespace {
Harness* probe_harness = nullptr;
}  // namespace

// Harness

Harness::Harness(uint64_t seed, int argc, char** argv) : rng_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i) trace_ |= std::string(argv[i]) == "+trace";
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  top_ = std::make_unique<Vkuf_top>(context_.get(), "top");
  top_->clk = 0;
  top_->rst_n = 0;
  top_->scan_en = 0;
  top_->s_axis_tvalid = 0;
  top_->m_axis_tready = 0;
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_bready = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_rready = 0;
  top_->eval();
  new_model(kuf::Config::reset_for(build_size()));
  probe_harness = this;
}

Harness::~Harness() {
  if (probe_harness == this) probe_harness = nullptr;
  if (top_) top_->final();
#if VM_COVERAGE
  // One file per case, named by +verilator+coverage+file+
  if (top_) context_->coveragep()->write();
#endif
}

void Harness::new_model(const kuf::Config& config) {
  model_ = std::make_unique<kuf::Model>(config);
  model_->on_window = [this](int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder) {
    check_window(stream, basis, decoder);
  };
  for (auto& pair : frames_) {
    pair[0].clear();
    pair[1].clear();
  }
  sent_.clear();
  unresolved_.clear();
  open_packet_.reset();
  run_masks_.clear();
  window_by_first_.clear();
  open_window_.clear();
  stats_indexed_ = 0;
  latency_from_ = 0;
  window_phases_.clear();
  window_corr_.clear();
  round_epoch_.clear();
  round_flags_.clear();
  round_leak_.clear();
  round_held_.clear();
  for (auto& held : held_flags_) held.clear();
  leak_rounds = 0;
  x_marks_.clear();
  service_.clear();
  ended_settings_.clear();
  awaiting_settings_.clear();
  decodes_ended_ = 0;
  last_record_end_ = 0;
  pending_written_ = 0;
  epochs_full_ = 0;
}

void Harness::check_watchdog(const char* what) {
  if (cycle_ - last_progress_ > watchdog_) {
    std::ostringstream pending;
    for (int s = 0; s < kuf::kStreams; ++s) {
      if (model_->pending_records(s)) {
        pending << ", stream " << s << " still expects " << model_->pending_records(s)
                << " records";
      }
    }
    // Rounds dropped for overflow are the usual cause of missing records, so
    // the counter goes into the message, read once the write port is free
    if (!lite_.active) {
      const uint32_t drops = read_unchecked(KUF_REG_DROP_OVF, true);
      if (drops) pending << ", DROP_OVF reads " << drops << " (rounds dropped for overflow)";
    }
    throw Failure(std::string("watchdog: no progress for ") + std::to_string(watchdog_) +
                  " cycles while " + what + " at cycle " + std::to_string(cycle_) +
                  pending.str());
  }
}

void Harness::drive_inputs() {
  // Input stream: a beat stays until taken, a gap only between beats. A
  // background write may hold the next first beat until the cycle it takes
  // effect, or the later beats of a packet until after it.
  if (!in_valid_ && !in_queue_.empty()) {
    const Beat& next = in_queue_.front();
    const bool aligning = lite_.active && lite_.background && !lite_.effect_done;
    const uint64_t handshake = cycle_ + 1;
    bool hold = false;
    bool aligned = false;
    if (aligning && lite_.align == WriteAlign::FirstBeat && next.first) {
      hold = lite_.effect == 0 || handshake < lite_.effect;
      aligned = !hold;
    }
    if (aligning && lite_.align == WriteAlign::InsidePacket && !next.first && lite_.gate_open) {
      hold = lite_.effect == 0 || handshake <= lite_.effect;
    }

    // Offset write: no gaps until the anchor's first beat is accepted
    if (offset_.active && offset_.anchor_first == 0) {
      if (next.first && !offset_.planned) plan_offset(next);
      aligned = true;
      // T is known from the handshakes, a cycle before the write takes effect
      const uint64_t effect = offset_.effect != 0                      ? offset_.effect
                              : lite_.align == WriteAlign::Offset ? lite_.effect
                                                                  : 0;
      if (offset_.write_leads && next.first && next.packet == offset_.lead) {
        hold = effect == 0 || handshake < effect + static_cast<uint64_t>(-offset_.lead_offset);
      }
    }
    if (hold) {
      // waits for the write
    } else if (!aligned && in_packet_open_ && rng_.chance(gaps_)) {
      cover["input_gap"]++;
    } else if (!aligned && !in_packet_open_ && rng_.chance(gaps_)) {
      // idle between packets
    } else {
      in_beat_ = in_queue_.front();
      in_queue_.pop_front();
      in_valid_ = true;
      if (in_beat_.first && in_beat_.packet) {
        in_beat_.packet->offered_cycle = cycle_ + 1;
        for (int s = 0; s < kuf::kStreams; ++s) {
          in_beat_.packet->owed_at_offer += model_->pending_records(s);
        }
      }
      if (offset_.active && in_beat_.first) note_offset_beat(in_beat_.packet);
    }
  }
  if (offset_.active && offset_.gate != 0 && lite_.align == WriteAlign::Offset &&
      cycle_ + 1 >= offset_.gate) {
    lite_.gate_open = true;
  }
  top_->s_axis_tvalid = in_valid_;
  top_->s_axis_tdata = in_valid_ ? in_beat_.data : rng_.next();
  top_->s_axis_tlast = in_valid_ ? in_beat_.last : 0;
  top_->s_axis_tid = in_valid_ ? in_beat_.id : 0;
  top_->s_axis_tuser = in_valid_ ? in_beat_.user : 0;

  // Output ready
  if (release_at_ != 0 && cycle_ >= release_at_) {
    hold_ = false;
    release_at_ = 0;
  }
  top_->m_axis_tready = hold_ ? 0 : !rng_.chance(backpressure_);

  // In reset every channel offers a transfer that must not be taken
  if (in_reset_) {
    top_->s_axis_tvalid = 1;
    top_->m_axis_tready = 1;
    top_->s_axil_awvalid = 1;
    top_->s_axil_awaddr = KUF_REG_CTRL;
    top_->s_axil_wvalid = 1;
    top_->s_axil_wdata = KUF_CTRL_CLR_COUNTERS;
    top_->s_axil_wstrb = 0xf;
    top_->s_axil_bready = 1;
    top_->s_axil_arvalid = 1;
    top_->s_axil_araddr = KUF_REG_ID;
    top_->s_axil_rready = 1;
    return;
  }

  // Lite channels with random address and data delays
  if (lite_.active) {
    if (lite_.write) {
      top_->s_axil_awvalid = lite_.gate_open && !lite_.addr_done && lite_.addr_delay == 0;
      top_->s_axil_awaddr = lite_.address;
      top_->s_axil_wvalid = lite_.gate_open && !lite_.data_done && lite_.data_delay == 0;
      top_->s_axil_wdata = lite_.data;
      top_->s_axil_wstrb = 0xf;
      // Placed writes take their response at once, so a write behind follows at a fixed distance
      const bool placed = lite_.align == WriteAlign::Offset || lite_.align == WriteAlign::Behind;
      top_->s_axil_bready = lite_.addr_done && lite_.data_done ? (placed || !rng_.chance(0.3)) : 0;
      top_->s_axil_arvalid = 0;
      top_->s_axil_rready = 0;
    } else {
      top_->s_axil_arvalid = !lite_.addr_done && lite_.addr_delay == 0;
      top_->s_axil_araddr = lite_.address;
      top_->s_axil_rready = lite_.addr_done ? !rng_.chance(0.3) : 0;
      top_->s_axil_awvalid = 0;
      top_->s_axil_wvalid = 0;
      top_->s_axil_bready = 0;
    }
  } else {
    top_->s_axil_awvalid = 0;
    top_->s_axil_wvalid = 0;
    top_->s_axil_arvalid = 0;
    top_->s_axil_bready = 0;
    top_->s_axil_rready = 0;
  }
}

void Harness::check_reset_outputs() {
  if (top_->s_axis_tready || top_->m_axis_tvalid || top_->s_axil_awready ||
      top_->s_axil_wready || top_->s_axil_arready || top_->s_axil_bvalid ||
      top_->s_axil_rvalid || top_->irq) {
    throw Failure("a ready, valid or irq output is high while reset is asserted at cycle " +
                  std::to_string(cycle_));
  }
}

void Harness::tick() {
  drive_inputs();
  context_->time(cycle_ * 2);
  top_->clk = 0;
  top_->eval();

  // A write one cycle after the anchor's first beat needs its handshake in
  // the cycle that beat is accepted, so AW and W follow s_axis_tready here
  if (!in_reset_ && offset_.active && offset_.aim.offset == 1 && lite_.active &&
      lite_.align == WriteAlign::Offset && !lite_.gate_open && offset_.anchor && in_valid_ &&
      in_beat_.first && in_beat_.packet == offset_.anchor && top_->s_axis_tready) {
    lite_.gate_open = true;
    top_->s_axil_awvalid = !lite_.addr_done;
    top_->s_axil_wvalid = !lite_.data_done;
    top_->eval();
  }
  // Synchronous reset: outputs must be quiet from the second cycle of reset
  if (in_reset_ && reset_cycles_ > 0) check_reset_outputs();
  if (in_reset_) ++reset_cycles_;

  // Handshakes seen before the rising edge
  const bool in_fire = top_->s_axis_tvalid && top_->s_axis_tready;
  const bool out_fire = top_->m_axis_tvalid && top_->m_axis_tready;
  const bool out_pause = top_->m_axis_tready && !top_->m_axis_tvalid;
  if (top_->m_axis_tvalid && !top_->m_axis_tready) cover["backpressure"]++;
  const uint64_t out_data = top_->m_axis_tdata;
  const bool out_last = top_->m_axis_tlast;
  const int out_id = top_->m_axis_tid;
  const int out_user = top_->m_axis_tuser;
  const bool aw_fire = top_->s_axil_awvalid && top_->s_axil_awready;
  const bool w_fire = top_->s_axil_wvalid && top_->s_axil_wready;
  const bool b_fire = top_->s_axil_bvalid && top_->s_axil_bready;
  const bool ar_fire = top_->s_axil_arvalid && top_->s_axil_arready;
  const bool r_fire = top_->s_axil_rvalid && top_->s_axil_rready;
  const uint32_t r_data = top_->s_axil_rdata;
  const int b_resp = top_->s_axil_bresp;
  const int r_resp = top_->s_axil_rresp;
  if (!in_reset_ && (top_->s_axil_bvalid && !(lite_.active && lite_.write && lite_.addr_done &&
                                               lite_.data_done))) {
    throw Failure("write response without a write at cycle " + std::to_string(cycle_));
  }
  if (!in_reset_ && top_->s_axil_rvalid && !(lite_.active && !lite_.write && lite_.addr_done)) {
    throw Failure("read data without a read at cycle " + std::to_string(cycle_));
  }

  // A write takes effect in the cycle before its response rises
  if (!in_reset_ && lite_.clears_counters && !lite_.clear_seen && top_->s_axil_bvalid) {
    lite_.clear_seen = true;
    decodes_.clear(cycle_ - 1);
  }

  // Stalls of the input
  if (!in_reset_ && top_->s_axis_tvalid && !top_->s_axis_tready) {
    ++stall_;
    longest_stall_ = std::max(longest_stall_, stall_);
    if (in_beat_.packet) {
      in_beat_.packet->longest_stall = std::max(in_beat_.packet->longest_stall, stall_);
    }
  } else {
    stall_ = 0;
  }

  // Simulation time counts cycles, so checker messages name the cycle
  context_->time(cycle_ * 2 + 1);
  top_->clk = 1;
  top_->eval();
  ++cycle_;

  if (in_reset_) return;
  const uint64_t now = cycle_;

  // Events of this cycle in the order the interface gives: records sent
  // three cycles ago, the register values a read sees, a first beat, then a
  // write taking effect, then TLAST and the output.
  while (!sent_.empty() && sent_.front().first <= now) {
    model_->record_sent(sent_.front().second);
    sent_.pop_front();
  }
  if (lite_.active && !lite_.write && ar_fire) snapshot_registers();
  if (in_valid_ && in_beat_.first && model_->epochs_in_use() >= kuf::kEpochs) epochs_full_ = now;
  const Beat beat = in_beat_;
  if (in_fire) {
    note_progress();
    in_valid_ = false;
    in_packet_open_ = !beat.last;
    if (beat.first && beat.packet) on_first_beat(beat.packet);
    if (beat.first && offset_.active && beat.packet && beat.packet == offset_.anchor) {
      offset_.anchor_first = now;
      anchor_stalls_[1] = anchor_stalls_[0];
      anchor_stalls_[0] = static_cast<int>(now - offset_.anchor_offered);
      if (offset_.aim.offset >= 2) offset_.gate = now + static_cast<uint64_t>(offset_.aim.offset) - 1;
      check_offset();
    }
  }
  if (lite_.active) {
    if (lite_.addr_delay > 0) --lite_.addr_delay;
    if (lite_.data_delay > 0) --lite_.data_delay;
    if (lite_.write) {
      if (aw_fire) {
        lite_.addr_done = true;
        lite_.addr_cycle = now;
      }
      if (w_fire) {
        lite_.data_done = true;
        lite_.data_cycle = now;
      }
      if ((aw_fire || w_fire) && lite_.addr_done && lite_.data_done) {
        lite_.effect = std::max({lite_.addr_cycle, lite_.data_cycle, last_b_cycle_}) + 1;
      }
      if (lite_.effect == now && !lite_.effect_done) take_effect();
      if (b_fire) {
        if (b_resp != 0) throw Failure("write response not OKAY at " + hex(lite_.address));
        if (!lite_.effect_done) {
          throw Failure("write response of " + hex(lite_.address) + " at cycle " +
                        std::to_string(now) + " before the write could take effect");
        }
        lite_.resp_done = true;
        last_b_cycle_ = now;
      }
    } else {
      if (ar_fire) {
        lite_.addr_done = true;
        last_read_cycle_ = now;
      }
      if (r_fire) {
        if (r_resp != 0) throw Failure("read response not OKAY at " + hex(lite_.address));
        lite_.result = r_data;
        lite_.resp_done = true;
      }
    }
  }
  if (in_fire && beat.last && beat.packet) on_last_beat(beat.packet);
  if (span_.open && out_pause) ++span_.pauses;
  if (out_fire) {
    note_progress();
    on_output_beat(out_data, out_last, out_id, out_user);
    if (out_last) last_record_end_ = now;
  }
  if (lite_.active && lite_.background && lite_.resp_done) lite_.active = false;
  if (!lite_.active && !behind_.empty()) start_behind();
  match_settings();
}

void Harness::snapshot_registers() {
  lite_.want_config = config_word(model_->written());
  lite_.want_active = config_word(model_->config());
  lite_.want_weights = model_->weights_register();
  lite_.want_status = (model_->pending() ? KUF_ST_PENDING : 0u) |
                      (sticky_bad_ ? KUF_ST_BAD_CONFIG : 0u) |
                      (sticky_full_ ? KUF_ST_EPOCH_FULL : 0u);
}

void Harness::expect_register(uint32_t address, uint32_t seen) const {
  const uint32_t checked = KUF_ST_PENDING | KUF_ST_BAD_CONFIG | KUF_ST_EPOCH_FULL;
  std::string name;
  uint32_t want = 0;
  if (address == KUF_REG_CONFIG) {
    name = "CONFIG";
    want = lite_.want_config;
  } else if (address == KUF_REG_ACTIVE) {
    name = "ACTIVE";
    want = lite_.want_active;
  } else if (address == KUF_REG_WEIGHTS) {
    name = "WEIGHTS";
    want = lite_.want_weights;
  } else if (address == KUF_REG_STATUS) {
    name = "STATUS (PENDING, BAD_CONFIG, EPOCH_FULL)";
    want = lite_.want_status;
    seen &= checked;
  } else {
    return;
  }
  if (seen != want) {
    throw Failure(name + " reads " + hex(seen) + ", the model gives " + hex(want) +
                  " (read at cycle " + std::to_string(cycle_) + ", last CONFIG write " +
                  kuf::write_result_name(last_config_result_) + ")");
  }
}

// First beat: the packet takes the epoch that is current now
void Harness::on_first_beat(const PacketRef& packet) {
  const uint64_t opened = model_->newest()->number;
  const kuf::Config before = model_->config();
  packet->started = true;
  packet->first_cycle = cycle_;
  packet->epoch = model_->begin_packet();
  open_packet_ = packet;
  if (trace_) {
    std::printf("  %llu: first beat, TID %d, epoch %llu\n", static_cast<unsigned long long>(cycle_),
                packet->stream, static_cast<unsigned long long>(packet->epoch->number));
  }
  if (lite_.active && lite_.background && lite_.align == WriteAlign::InsidePacket) {
    lite_.gate_open = true;
  }
  if (model_->newest()->number != opened) {
    cover[model_->config().same_format(before) ? "epoch_open" : "format_switch"]++;
  }

  // Distances 9 and below and 11 and above lay out the buffer rows
  // differently, so a switch between them waits for the buffer to empty
  const int distance = model_->config().distance;
  if (model_->newest()->number != opened &&
      (distance <= kuf::kSmallDistanceMax) != (before.distance <= kuf::kSmallDistanceMax)) {
    check_layout_hold(*packet, before.distance, distance);
    if (packet->owed_at_offer > 0) cover["layout_switch_owed"]++;
  }
  const kuf::Config& set = packet->epoch->config;
  if (packet->fate != Fate::Framing &&
      (set.distance != packet->distance || set.erasure != packet->erasure ||
       set.leak != packet->leak)) {
    throw Failure("packet of stream " + std::to_string(packet->stream) +
                  " was packed for distance " + std::to_string(packet->distance) +
                  (packet->erasure ? " with" : " without") + " erasure and" +
                  (packet->leak ? " with" : " without") + " LEAK, but its first beat at cycle " +
                  std::to_string(cycle_) + " carries epoch " + std::to_string(packet->epoch->number) +
                  " at distance " + std::to_string(set.distance) + " (the case wrote a format "
                  "change while its packets were on their way)");
  }
}

// The rounds before a layout switch leave the buffer 5 to 12 cycles after
// the end of their last decode, and at the latest 8 cycles after their last
// record. The beat is taken by then, unless every epoch is still in use, and
// at once when nothing was buffered.
void Harness::check_layout_hold(const Packet& packet, int from, int to) {
  const uint64_t accepted = cycle_;

  // A beat offered before the write took effect waits as a switch only from T + 1
  const uint64_t offered = std::max(packet.offered_cycle, pending_written_ + 1);
  std::ostringstream where;
  where << "first beat of the format switch from distance " << from << " to " << to
        << " offered in cycle " << offered << " and accepted in cycle " << accepted;
  if (decodes_.samples == 0) {
    throw Failure(where.str() + ", but this build has no decode probe, so the buffer hold "
                  "cannot be checked");
  }
  if (!unresolved_.empty()) {
    throw Failure(where.str() + ", while a packet before it has no known fate, so the rounds "
                  "it waits for are not known");
  }

  // Every window of the earlier rounds decoded
  const size_t windows = model_->window_stats().size();
  if (decodes_ended_ != windows || decodes_.open) {
    throw Failure(where.str() + ", when " + std::to_string(decodes_ended_) +
                  " decodes had ended" + (decodes_.open ? " and one was under way" : "") +
                  " for the " + std::to_string(windows) + " windows of the rounds before it");
  }

  // Bounds from the decode end and the last record. The probe samples
  // before the edge, so its cycle is one below the port count.
  const bool buffered = windows > 0;
  const uint64_t end = decodes_.last_end + 1;
  bool sent = buffered && !out_open_;
  for (int s = 0; s < kuf::kStreams; ++s) sent = sent && model_->pending_records(s) == 0;
  uint64_t latest = buffered ? std::max(offered, end + 12) : offered;
  if (sent) latest = std::min(latest, std::max(offered, last_record_end_ + 8));
  const bool epoch_held = epochs_full_ >= latest;

  std::ostringstream text;
  text << "format switch from distance " << from << " to " << to << ": first beat offered in cycle "
       << offered << " with " << packet.owed_at_offer << " records owed, accepted in cycle "
       << accepted;
  if (buffered) {
    text << ", last decode end " << end << ", last record ";
    if (sent) {
      text << last_record_end_;
    } else {
      text << "not yet sent";
    }
  } else {
    text << ", no round buffered";
  }
  text << ", due by cycle " << latest;
  if (buffered && accepted < end + 5) {
    throw Failure(text.str() + ", before the earliest cycle " + std::to_string(end + 5));
  }
  if (accepted > latest && !epoch_held) {
    throw Failure(text.str() + ", too late for the buffer hold");
  }
  ++layout_switches_checked;
  if (epoch_held) {
    ++layout_switches_epoch_held;
    text << ", every epoch still in use in cycle " << epochs_full_
         << " so the upper bound is the epoch rule's and not checked";
  }
  std::printf("  %s (layout switch %llu checked)\n", text.str().c_str(),
              static_cast<unsigned long long>(layout_switches_checked));
}

void Harness::on_last_beat(const PacketRef& packet) {
  packet->done = true;
  packet->last_cycle = cycle_;
  if (trace_) {
    std::printf("  %llu: TLAST, TID %d, seq %u\n", static_cast<unsigned long long>(cycle_),
                packet->stream, packet->fate == Fate::Accept ? model_->next_seq(packet->stream) : 0u);
  }
  if (open_packet_ == packet) open_packet_.reset();
  switch (packet->fate) {
    case Fate::Accept:
      --unpushed_[static_cast<size_t>(packet->stream)];
      push_packet(packet);
      break;
    case Fate::Framing:
      if (packet->stream < packet->epoch->config.streams) {
        check_end_mark(packet);
        note_drop(packet);
      }
      model_->drop_round(packet->stream, kuf::DropCause::Framing, packet->final, packet->epoch);
      packet->resolved = true;
      break;
    case Fate::Overflow:
      check_end_mark(packet);
      note_drop(packet);
      model_->drop_round(packet->stream, kuf::DropCause::Overflow, packet->final, packet->epoch);
      packet->resolved = true;
      break;
    case Fate::Unknown:
      unresolved_.push_back(packet);
      break;
  }
}

void Harness::push_packet(const PacketRef& packet) {
  packet->seq = model_->next_seq(packet->stream);
  const std::pair<int, uint32_t> key{packet->stream, static_cast<uint32_t>(packet->seq)};
  in_cycle_[key] = packet->last_cycle;
  round_epoch_[key] = packet->epoch;
  const kuf::RoundInput& round = packet->round;
  const bool leak = packet->epoch->config.leak;
  std::vector<uint8_t>& held = held_flags_[static_cast<size_t>(packet->stream)];

  // Stored flags: the round's erasure and data-qubit flags and the held
  // flags of the stream's last accepted round
  if (!round.erasure.empty() || leak) {
    const size_t qubits = static_cast<size_t>(packet->distance * packet->distance);
    std::vector<uint8_t> stored(qubits, 0);
    std::vector<uint8_t> carried(qubits, 0);
    for (size_t q = 0; q < qubits; ++q) {
      if (q < round.erasure.size()) stored[q] |= round.erasure[q];
      if (q < round.leak_data.size()) stored[q] |= round.leak_data[q];
      if (leak && q < held.size() && held[q]) {
        carried[q] = 1;
        stored[q] = 1;
      }
    }
    round_flags_[key] = stored;
    if (std::count(carried.begin(), carried.end(), 1)) round_held_[key] = carried;
  }
  if (leak) {
    round_leak_[key] = {round.leak_meas_x, round.leak_meas_z, round.leak_data};
    const bool flagged = std::count(round.leak_data.begin(), round.leak_data.end(), 1) ||
                         std::count(round.leak_meas_x.begin(), round.leak_meas_x.end(), 1) ||
                         std::count(round.leak_meas_z.begin(), round.leak_meas_z.end(), 1);
    if (flagged) {
      ++leak_rounds;
      cover["leak_round"]++;
      if (packet->final) cover["leak_final_round"]++;
    }
  }
  held = leak && !packet->final ? round.leak_data : std::vector<uint8_t>();
  model_->push_round(packet->stream, packet->round, packet->epoch);
  packet->resolved = true;
}

// A dropped round leaves the held flags, and a dropped final packet ends the run
void Harness::note_drop(const PacketRef& packet) {
  if (packet->stream < 0 || packet->stream >= kuf::kStreams) return;
  std::vector<uint8_t>& held = held_flags_[static_cast<size_t>(packet->stream)];
  if (std::count(held.begin(), held.end(), 1)) cover["leak_held_over_drop"]++;
  if (packet->final) held.clear();
}

// A dropped final packet ends the next window formed after it, and windows
// form only once the one before has committed. When the model's newest
// window of the stream ends on the marked round, the block may not have
// formed it yet, unless the window before it had sent its last record.
void Harness::check_end_mark(const PacketRef& packet) {
  if (!packet->final) return;
  const int stream = packet->stream;
  if (stream >= kuf::kStreams || model_->next_seq(stream) == 0) return;
  const uint32_t marked = model_->next_seq(stream) - 1;
  const std::vector<kuf::WindowStats>& stats = model_->window_stats();
  const kuf::WindowStats* last = nullptr;
  const kuf::WindowStats* before = nullptr;
  for (const kuf::WindowStats& stat : stats) {
    if (stat.stream != stream) continue;
    if (last && last->first_seq != stat.first_seq) before = last;
    last = &stat;
  }
  if (!last || last->final || last->first_of_run ||
      last->first_seq + static_cast<uint32_t>(last->layers) - 1 != marked) {
    return;
  }
  const uint32_t committed = before ? before->first_seq + before->commit_layers - 1 : 0;
  const auto sent = before ? out_cycle_.find({stream, before->basis == kuf::Basis::Z ? 1 : 0,
                                               committed})
                           : out_cycle_.end();
  if (sent != out_cycle_.end() && sent->second < packet->last_cycle) return;
  throw Failure("dropped final packet of stream " + std::to_string(stream) + " at cycle " +
                std::to_string(packet->last_cycle) + " marks round " + std::to_string(marked) +
                ", the last round of a window that the block may not have formed yet; which "
                "window it ends depends on decode time");
}

void Harness::resolve_packet(const PacketRef& packet, bool accepted) {
  if (!packet->done || packet->resolved) {
    throw Failure("a packet was classified before its TLAST or twice");
  }
  unresolved_.erase(std::remove(unresolved_.begin(), unresolved_.end(), packet), unresolved_.end());
  if (accepted) {
    push_packet(packet);
    return;
  }
  check_end_mark(packet);
  note_drop(packet);
  model_->drop_round(packet->stream, kuf::DropCause::Overflow, packet->final, packet->epoch);
  packet->resolved = true;
}

// A write whose T is this cycle
void Harness::take_effect() {
  lite_.effect_done = true;
  if (lite_.align == WriteAlign::Offset && offset_.active) {
    offset_.effect = cycle_;
    check_offset();
  }
  if (lite_.clears_counters) return;
  if (lite_.address == KUF_REG_CONFIG) {
    apply_config_write(lite_.data);
  } else if (lite_.address == KUF_REG_WEIGHTS) {
    // Staged only, so a packet around it keeps the set it carries
    model_->write_weights(lite_.data);
    if (open_packet_ && open_packet_->first_cycle == cycle_) cover["weights_at_first_beat"]++;
    if (open_packet_ && open_packet_->first_cycle < cycle_) cover["weights_inside_packet"]++;
    if (trace_) {
      std::printf("  %llu: WEIGHTS %s staged\n", static_cast<unsigned long long>(cycle_),
                  hex(lite_.data).c_str());
    }
  } else if (lite_.address == KUF_REG_STATUS) {
    if (lite_.data & KUF_ST_BAD_CONFIG) sticky_bad_ = false;
    if (lite_.data & KUF_ST_EPOCH_FULL) sticky_full_ = false;
  }
}

void Harness::apply_config_write(uint32_t word) {
  const uint64_t now = cycle_;
  ++config_writes_;
  if (open_packet_ && open_packet_->first_cycle == now) cover["write_at_first_beat"]++;
  if (open_packet_ && open_packet_->first_cycle < now) cover["write_inside_packet"]++;
  kuf::Config config = kuf::Config::reset_for(build_size());
  if (!config_of_word(word, config)) {
    last_config_result_ = kuf::WriteResult::BadConfig;
    sticky_bad_ = true;
    cover["config_bad"]++;
    return;
  }

  // A drop frees its epoch for a write whose T comes after its TLAST, which
  // the model sees in that order. A packet not yet classified may be a drop.
  if (model_->needs_epoch(config)) {
    std::map<kuf::Epoch*, int> unsure;
    for (const PacketRef& packet : unresolved_) unsure[packet->epoch.get()]++;
    int free_early = 0;
    for (const auto& item : unsure) free_early += item.first->carriers == item.second ? 1 : 0;
    const int in_use = model_->epochs_in_use();
    if ((in_use >= kuf::kEpochs) != (in_use - free_early >= kuf::kEpochs)) {
      throw Failure("CONFIG write at cycle " + std::to_string(now) +
                    " needs an epoch entry, and whether one is free depends on a packet whose "
                    "fate the case has not yet read from DROP_OVF");
    }
  }
  last_config_result_ = model_->write_config(config);
  if (last_config_result_ == kuf::WriteResult::Accepted) pending_written_ = now;
  if (trace_) {
    std::printf("  %llu: CONFIG %s takes effect, %s, %d epochs in use\n",
                static_cast<unsigned long long>(now), hex(word).c_str(),
                kuf::write_result_name(last_config_result_), model_->epochs_in_use());
  }
  if (last_config_result_ == kuf::WriteResult::BadConfig) sticky_bad_ = true;
  if (last_config_result_ == kuf::WriteResult::EpochFull) sticky_full_ = true;
  const char* names[] = {"config_accepted", "config_bad", "epoch_full"};
  cover[names[static_cast<int>(last_config_result_)]]++;
}

void Harness::probe_sample(bool rst_n, bool load, bool peel, bool peel_done, int basis,
                           uint32_t weights) {
  ++decodes_.samples;
  if (!rst_n) {
    const DecodeTrack kept = decodes_;
    decodes_ = DecodeTrack();
    decodes_.samples = kept.samples;
    decodes_.stray_done = kept.stray_done;
    decodes_.loads[0] = kept.loads[0];
    decodes_.loads[1] = kept.loads[1];
    decodes_.x_ends = kept.x_ends;
    ended_settings_.clear();
    awaiting_settings_.clear();
    return;
  }

  // An end and the next LOAD can share a cycle
  if (peel_done) {
    if (decodes_.open && decodes_.peeling) {
      decodes_.end(cycle_);
      ++decodes_ended_;
      if (decodes_.settings.basis == 0) ++decodes_.x_ends;
      ended_settings_.push_back(decodes_.settings);
    } else {
      ++decodes_.stray_done;
    }
  }
  if (load) {
    decodes_.load(cycle_);
    decodes_.settings.cycle = cycle_;
    decodes_.settings.basis = basis;
    decodes_.settings.weights = weights;
    ++decodes_.loads[basis ? 1 : 0];
  }
  if (peel && decodes_.open) decodes_.peeling = true;
}

// Decodes end in service order, so the n-th ended decode is the n-th window
// whose first record leaves
void Harness::match_settings() {
  while (!ended_settings_.empty() && !awaiting_settings_.empty()) {
    const LoadSettings seen = ended_settings_.front();
    const WindowTiming& timing = service_[awaiting_settings_.front()];
    ended_settings_.pop_front();
    awaiting_settings_.pop_front();
    const kuf::WindowStats& stat = model_->window_stats()[timing.stat];
    const int basis = stat.basis == kuf::Basis::Z ? 1 : 0;
    uint32_t weights = 0;
    for (int c = 0; c < kuf::kClasses; ++c) {
      weights |= static_cast<uint32_t>(stat.weights[c] & 7) << (3 * c);
    }
    if (seen.basis != basis || seen.weights != weights) {
      kuf::ClassWeights fields{};
      for (int c = 0; c < kuf::kClasses; ++c) fields[c] = (seen.weights >> (3 * c)) & 7;
      std::ostringstream text;
      text << "window settings differ: at the LOAD of cycle " << seen.cycle << " cfg_basis "
           << seen.basis << " and cfg_weights " << hex(seen.weights) << " (classes "
           << weights_string(fields) << "), but the model decodes the window of stream "
           << stat.stream << " first seq " << stat.first_seq << " under epoch " << stat.epoch
           << " in basis " << (basis ? "Z" : "X") << " with class weights "
           << weights_string(stat.weights) << " (cfg_weights " << hex(weights) << ")";
      throw Failure(text.str());
    }
    ++settings_checked;
    cover["settings_checked"]++;
    if (basis == 1 && timing.stat < window_corr_.size() && window_corr_[timing.stat]) {
      cover["corr_z_load"]++;
    }
  }
}

void Harness::check_settings_matched() {
  match_settings();
  if (decodes_.samples == 0) return;
  if (!awaiting_settings_.empty() || !ended_settings_.empty()) {
    throw Failure(std::to_string(awaiting_settings_.size()) +
                  " windows with records have no ended decode, and " +
                  std::to_string(ended_settings_.size()) +
                  " ended decodes have no window with records, so their settings cannot be "
                  "paired");
  }
}

bool Harness::irq() const { return top_->irq != 0; }

void Harness::idle(int cycles) {
  for (int i = 0; i < cycles; ++i) tick();
}

uint32_t Harness::read(uint32_t address, bool immediate) {
  const uint32_t value = read_unchecked(address, immediate);
  expect_register(address, value);
  return value;
}

uint32_t Harness::read_unchecked(uint32_t address, bool immediate) {
  finish_background();
  lite_ = LiteOp();
  lite_.active = true;
  lite_.write = false;
  lite_.address = address;
  lite_.addr_delay = !immediate && rng_.chance(0.3) ? rng_.below(3) : 0;
  const uint64_t start = cycle_;
  while (!lite_.resp_done) {
    tick();
    if (cycle_ - start > 2000) throw Failure("AXI4-Lite read of " + hex(address) + " hangs");
  }
  lite_.active = false;
  note_progress();
  return lite_.result;
}

void Harness::write(uint32_t address, uint32_t data) {
  start_write(address, data, WriteAlign::None);
  const uint64_t start = cycle_;
  while (!lite_.resp_done) {
    tick();
    if (cycle_ - start > 2000) throw Failure("AXI4-Lite write of " + hex(address) + " hangs");
  }
  lite_.active = false;
  note_progress();
}

void Harness::write_background(uint32_t address, uint32_t data, WriteAlign align) {
  start_write(address, data, align);
  lite_.background = true;
}

// Aligned writes offer AW and W together with no delay, so that T is the
// cycle after their handshake
void Harness::start_write(uint32_t address, uint32_t data, WriteAlign align) {
  finish_background();
  lite_ = LiteOp();
  lite_.active = true;
  lite_.write = true;
  lite_.align = align;
  lite_.address = address;
  lite_.data = data;
  lite_.clears_counters = address == KUF_REG_CTRL && (data & KUF_CTRL_CLR_COUNTERS) != 0;
  lite_.gate_open = align != WriteAlign::InsidePacket && align != WriteAlign::Offset;
  if (align == WriteAlign::None) {
    lite_.addr_delay = rng_.chance(0.3) ? rng_.below(3) : 0;
    lite_.data_delay = rng_.chance(0.3) ? rng_.below(3) : 0;
  }
}

void Harness::write_at_offset(uint32_t address, uint32_t data, const OffsetAim& aim) {
  if (aim.anchor < 1) throw Failure("the anchor of an offset write counts from 1");
  finish_background();
  if (offset_.active) throw Failure("an offset write starts while the one before waits for its anchor");
  start_write(address, data, WriteAlign::Offset);
  lite_.background = true;
  offset_ = OffsetState();
  offset_.active = true;
  offset_.aim = aim;
  offset_.address = address;
}

void Harness::write_behind(uint32_t address, uint32_t data) {
  behind_.push_back({address, data});
  if (!(lite_.active && lite_.background)) start_behind();
}

// Called only when no background write is active, so the wait inside
// write_background returns at once
void Harness::start_behind() {
  const std::pair<uint32_t, uint32_t> next = behind_.front();
  behind_.pop_front();
  write_background(next.first, next.second, WriteAlign::Behind);
}

// The lead packet is at the head of the queue. A write at or before the
// anchor's first beat is placed from the lead's offer: the beats queued
// ahead of the anchor and its expected stall give the anchor's acceptance.
// A later write waits for that acceptance itself.
void Harness::plan_offset(const Beat& next) {
  offset_.planned = true;
  offset_.lead = next.packet;
  const OffsetAim& aim = offset_.aim;
  if (aim.offset >= 1) return;
  int packets = 0;
  int ahead = 0;
  for (const Beat& beat : in_queue_) {
    if (beat.first && ++packets == aim.anchor) break;
    ++ahead;
  }
  if (packets < aim.anchor - 1) {
    throw Failure("offset write: the packets ahead of anchor " + std::to_string(aim.anchor) +
                  " must be queued when the first of them is offered");
  }
  const int stall = aim.learned_stall ? std::max(anchor_stalls_[aim.learned_back - 1], 0) : aim.stall;
  offset_.lead_offset = ahead + stall + aim.offset;
  if (offset_.lead_offset <= 0) {
    offset_.write_leads = true;
    lite_.gate_open = true;
  } else {
    offset_.gate = cycle_ + static_cast<uint64_t>(offset_.lead_offset);
  }
}

void Harness::note_offset_beat(const PacketRef& packet) {
  if (++offset_.offered == offset_.aim.anchor) {
    offset_.anchor = packet;
    offset_.anchor_offered = cycle_ + 1;
  }
}

// Once T and the anchor's acceptance are both known
void Harness::check_offset() {
  if (offset_.effect == 0 || offset_.anchor_first == 0) return;
  offset_.active = false;
  const int64_t reached =
      static_cast<int64_t>(offset_.effect) - static_cast<int64_t>(offset_.anchor_first);
  const int want = offset_.aim.offset;
  const uint64_t stalled = offset_.anchor_first - offset_.anchor_offered;
  if (trace_) {
    std::printf("  %llu: offset write took effect at offset %lld of the first beat of cycle %llu "
                "(offered at %llu)\n",
                static_cast<unsigned long long>(offset_.effect), static_cast<long long>(reached),
                static_cast<unsigned long long>(offset_.anchor_first),
                static_cast<unsigned long long>(offset_.anchor_offered));
  }
  if (reached != want && !offset_.aim.exact) {
    std::printf("  offset write aimed at offset %d reached %lld (first beat offered in cycle %llu, "
                "waited %llu cycles)\n",
                want, static_cast<long long>(reached),
                static_cast<unsigned long long>(offset_.anchor_offered),
                static_cast<unsigned long long>(stalled));
    cover["offset_missed"]++;
  } else if (reached != want) {
    throw Failure("offset write took effect in cycle " + std::to_string(offset_.effect) +
                  ", offset " + std::to_string(reached) + " from the first beat of packet " +
                  std::to_string(offset_.aim.anchor) + " accepted in cycle " +
                  std::to_string(offset_.anchor_first) + ", the case asks for offset " +
                  std::to_string(want) + " (that beat was offered in cycle " +
                  std::to_string(offset_.anchor_offered) + " and waited " +
                  std::to_string(stalled) + " cycles)");
  }
  const int offset = static_cast<int>(reached);
  const std::string name = std::string(offset_.address == KUF_REG_CONFIG ? "config" : "weights") +
                           "_offset_" +
                           (offset < 0 ? "m" + std::to_string(-offset)
                                       : offset > 0 ? "p" + std::to_string(offset) : std::string("0"));
  cover[name]++;
  if (stalled > 0) {
    cover[name + "_stalled"]++;
    cover["offset_anchor_stalled"]++;
  }
  // The write landed while the anchor's first beat was offered and not yet taken
  if (offset_.effect >= offset_.anchor_offered && offset_.effect < offset_.anchor_first) {
    cover["offset_during_stall"]++;
  }
}

void Harness::finish_background() {
  while (lite_.active && lite_.background) {
    tick();
    check_watchdog("a background write waits for its packet");
  }
}

void Harness::verify_config() {
  finish_background();
  read(KUF_REG_STATUS);
  read(KUF_REG_CONFIG);
  read(KUF_REG_ACTIVE);
  config_verified_ = config_writes_;
}

void Harness::reset_block(int cycles, bool mid_traffic) {
  if (mid_traffic && (!input_idle() || out_open_ || model_->pending_records(0) ||
                      model_->pending_records(1) || model_->pending_records(2) ||
                      model_->pending_records(3))) {
    cover["reset_traffic"]++;
  }

  // Abandon every transfer in flight
  in_queue_.clear();
  in_valid_ = false;
  in_packet_open_ = false;
  out_open_ = false;
  out_rec_ = OutRecord();
  span_ = OutputSpan();
  lite_ = LiteOp();
  behind_.clear();
  offset_ = OffsetState();
  last_b_cycle_ = 0;
  sticky_bad_ = false;
  sticky_full_ = false;
  stall_ = 0;
  sent_.clear();
  unresolved_.clear();
  unpushed_.fill(0);
  open_packet_.reset();
  run_masks_.clear();
  in_cycle_.clear();
  out_cycle_.clear();
  runs_.clear();
  run_starts_.clear();

  top_->rst_n = 0;
  in_reset_ = true;
  reset_cycles_ = 0;
  for (int i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
  top_->rst_n = 1;
  reset_end_cycle_ = cycle_;
  note_progress();
}

PacketRef Harness::enqueue_packet(int stream, const std::vector<uint64_t>& words, bool final,
                                  Fate fate, const kuf::RoundInput* round, int distance,
                                  bool erasure, bool leak) {
  PacketRef packet = std::make_shared<Packet>();
  packet->stream = stream;
  packet->final = final;
  packet->fate = fate;
  if (round) packet->round = *round;
  packet->distance = distance;
  packet->erasure = erasure;
  if (fate != Fate::Framing && !round) throw Failure("a well-formed packet needs its round");
  packet->leak = leak;
  if (fate == Fate::Accept) ++unpushed_.at(static_cast<size_t>(stream));
  for (size_t i = 0; i < words.size(); ++i) {
    Beat beat;
    beat.data = words[i];
    beat.last = i + 1 == words.size();
    beat.id = stream;
    beat.user = beat.last && final ? 1 : (rng_.below(2) && !beat.last ? 1 : 0);
    beat.first = i == 0;
    beat.packet = packet;
    in_queue_.push_back(beat);
  }
  return packet;
}

void Harness::wait_input_idle() {
  while (!input_idle()) {
    tick();
    check_watchdog("sending input");
  }
}

std::deque<Beat> Harness::take_queued(int keep) {
  std::deque<Beat> rest;
  while (in_queue_.size() > static_cast<size_t>(keep)) {
    rest.push_front(in_queue_.back());
    in_queue_.pop_back();
  }
  return rest;
}

void Harness::requeue(const std::deque<Beat>& beats) {
  in_queue_.insert(in_queue_.end(), beats.begin(), beats.end());
}

void Harness::send_partial(int beats) {
  const size_t keep = static_cast<size_t>(beats);
  while (in_queue_.size() > keep) in_queue_.pop_back();
  wait_input_idle();
}

void Harness::note_run_start(int stream, uint32_t seq) {
  run_starts_.insert({stream, seq});
  run_masks_[{stream, seq}] = {0, 0};
}

// The records of one window leave with no idle cycle, except that each mark
// read of the Z load of a correlated window can hold its X records for one
// cycle, one read per layer
void Harness::open_span(uint64_t first_beat, int id, int user) {
  index_windows();
  const auto found =
      window_by_first_.find({id, user & 1, static_cast<uint32_t>(first_beat & 0xffffffffULL)});
  if (found == window_by_first_.end()) return;
  if (span_.open) {
    throw Failure("the first record of a window leaves at cycle " + std::to_string(cycle_) +
                  " before the records of the window before it are all out");
  }
  span_.open = true;
  span_.stat = found->second;
  const kuf::WindowStats& stat = model_->window_stats()[found->second];
  span_.records_left = stat.commit_layers;
  span_.pauses = 0;
  span_.marked = stat.basis == kuf::Basis::X && stat.correlation;
}

void Harness::close_span() {
  if (!span_.open || --span_.records_left > 0) return;
  span_.open = false;
  const kuf::WindowStats& stat = model_->window_stats()[span_.stat];
  const bool marked = span_.marked;
  const uint64_t allowed = marked ? static_cast<uint64_t>(stat.layers) : 0;
  if (span_.pauses > allowed) {
    throw Failure("the " + std::string(stat.basis == kuf::Basis::Z ? "Z" : "X") +
                  " records of the window of stream " + std::to_string(stat.stream) +
                  " at seq " + std::to_string(stat.first_seq) + " paused for " +
                  std::to_string(span_.pauses) + " cycles with m_axis_tready high, at most " +
                  std::to_string(allowed) + " allowed (last beat at cycle " +
                  std::to_string(cycle_) + ")");
  }
  if (marked) cover[span_.pauses > 0 ? "corr_x_records_paused" : "corr_x_records_unpaused"]++;
}

void Harness::on_output_beat(uint64_t data, bool last, int id, int user) {
  if (!out_open_) {
    open_span(data, id, user);
    out_rec_ = OutRecord();
    out_rec_.stream = id;
    out_rec_.basis = user & 1;
    out_rec_.logical = (user >> 1) & 1;
    out_rec_.first_cycle = cycle_;
    out_open_ = true;
  } else if (id != out_rec_.stream || (user & 1) != out_rec_.basis ||
             ((user >> 1) & 1) != static_cast<int>(out_rec_.logical)) {
    throw Failure("TID or TUSER changes inside an output record at cycle " +
                  std::to_string(cycle_));
  }
  out_rec_.beats.push_back(data);
  if (!last) {
    if (out_rec_.beats.size() > 1 + KUF_FRAME_WORDS) {
      throw Failure("output record longer than any format at cycle " + std::to_string(cycle_));
    }
    return;
  }
  out_open_ = false;
  out_rec_.last_cycle = cycle_;
  compare_record(out_rec_);
  close_span();
}

void Harness::compare_record(const OutRecord& rec) {
  kuf::Record want;
  std::ostringstream where;
  where << "record of stream " << rec.stream << " basis " << (rec.basis ? "Z" : "X")
        << " at cycle " << cycle_;
  if (rec.stream < 0 || rec.stream >= kuf::kStreams || !model_->pop_record(rec.stream, want)) {
    throw Failure("unexpected " + where.str() + " (the model has no record), first beat " +
                  hex(rec.beats[0]));
  }
  where << ", expected seq " << want.seq;

  // The model's windows around the expected round, for the failure text
  auto model_windows = [&]() {
    std::ostringstream windows;
    for (const kuf::WindowStats& stat : model_->window_stats()) {
      if (stat.stream != rec.stream || stat.first_seq + 40 < want.seq || stat.first_seq > want.seq) {
        continue;
      }
      windows << "\n  model window: basis " << (stat.basis == kuf::Basis::Z ? "Z" : "X")
              << " first seq " << stat.first_seq << " layers " << stat.layers << " commit "
              << stat.commit_layers << (stat.final ? " final" : "")
              << (stat.first_of_run ? " first-of-run" : "") << " steps " << stat.growth_steps
              << " weights " << weights_string(stat.weights);
    }
    return windows.str();
  };

  const int want_basis = want.basis == kuf::Basis::Z ? 1 : 0;
  if (rec.basis != want_basis) {
    throw Failure("basis differs: " + where.str() + ", seen seq " +
                  std::to_string(rec.beats[0] & 0xffffffffULL) + model_windows());
  }
  if (rec.logical != want.logical) {
    throw Failure("record kind differs: " + where.str() + ", expected " +
                  (want.logical ? "logical" : "mask") + ", seen " +
                  (rec.logical ? "logical" : "mask") + ", first beat " + hex(rec.beats[0]) +
                  model_windows());
  }
  const uint32_t seq = static_cast<uint32_t>(rec.beats[0] & 0xffffffffULL);
  if (seq != want.seq) {
    throw Failure("sequence number differs: " + where.str() + ", seen " + std::to_string(seq) +
                  model_windows());
  }
  const int d = want.distance;
  const int qubits = d * d;

  // The harness frame restarts at the first record of each run
  std::vector<uint8_t>* frame = &frames_[rec.stream][rec.basis == 0 ? 1 : 0];
  if (run_starts_.count({rec.stream, seq})) {
    frames_[rec.stream][0].assign(qubits, 0);
    frames_[rec.stream][1].assign(qubits, 0);
    run_starts_.erase({rec.stream, seq});
  }

  if (want.logical) {
    if (rec.beats.size() != 1) throw Failure("logical record is not one beat: " + where.str());
    const uint64_t flip = (rec.beats[0] >> 32) & 1;
    const uint64_t observable = (rec.beats[0] >> 33) & 1;
    if (rec.beats[0] >> 34) throw Failure("unused logical bits set: " + where.str());
    if (flip != want.flip || observable != want.observable) {
      throw Failure("logical record differs: " + where.str() + ", expected flip " +
                    std::to_string(want.flip) + " observable " +
                    std::to_string(want.observable) + ", seen flip " + std::to_string(flip) +
                    " observable " + std::to_string(observable) + model_windows());
    }
  } else {
    const size_t beats = 1 + static_cast<size_t>((qubits + 63) / 64);
    if (rec.beats.size() != beats) {
      throw Failure("mask record has " + std::to_string(rec.beats.size()) + " beats, expected " +
                    std::to_string(beats) + ": " + where.str());
    }
    const int distance = static_cast<int>((rec.beats[0] >> 32) & 0x1f);
    if (distance != d) {
      throw Failure("header distance " + std::to_string(distance) + ", expected " +
                    std::to_string(d) + ": " + where.str());
    }
    if (rec.beats[0] >> 37) throw Failure("unused header bits set: " + where.str());
    std::vector<uint8_t> seen(qubits, 0);
    for (int q = 0; q < qubits; ++q) seen[q] = (rec.beats[1 + q / 64] >> (q % 64)) & 1;
    for (size_t beat = 1; beat < rec.beats.size(); ++beat) {
      for (int bit = 0; bit < 64; ++bit) {
        const int q = static_cast<int>(beat - 1) * 64 + bit;
        if (q >= qubits && ((rec.beats[beat] >> bit) & 1)) {
          throw Failure("mask bit beyond d*d set: " + where.str());
        }
      }
    }
    if (seen != want.mask) {
      throw Failure("mask differs: " + where.str() + "\n  expected " + bits_string(want.mask) +
                    "\n  seen     " + bits_string(seen) + model_windows());
    }
    if (frame->size() != static_cast<size_t>(qubits)) frame->assign(qubits, 0);
    for (int q = 0; q < qubits; ++q) (*frame)[q] ^= seen[q];
  }
  out_cycle_[{rec.stream, rec.basis, seq}] = rec.last_cycle;
  note_record_timing(rec, seq);
  ++records_checked;

  // The model frees the round's epoch three cycles after its last beat
  sent_.push_back({rec.last_cycle + 3, want});
  if (trace_) {
    std::printf("  %llu: record sent, stream %d, basis %d, seq %u%s\n",
                static_cast<unsigned long long>(rec.last_cycle), rec.stream, rec.basis, seq,
                want.last_basis ? ", last basis" : "");
  }

  // Mask records of the run the round belongs to
  auto run = run_masks_.upper_bound({rec.stream, seq});
  if (run != run_masks_.begin()) {
    --run;
    if (run->first.first == rec.stream && !want.logical) run->second[rec.basis]++;
  }

  // Residual syndrome at the end of a checked run, when every round of it
  // has a mask record in this basis (a basis or output change inside the run
  // leaves gaps, and that basis is then not checked)
  for (auto it = runs_.begin(); it != runs_.end(); ++it) {
    if (it->stream != rec.stream || it->final_seq != seq) continue;
    const bool x_basis = rec.basis == 0;
    if (x_basis ? !it->check_x : !it->check_z) continue;
    if (x_basis) it->check_x = false;
    else it->check_z = false;
    auto masks = run_masks_.find({it->stream, it->first_seq});
    const uint32_t rounds = it->final_seq - it->first_seq + 1;
    if (masks == run_masks_.end() || masks->second[rec.basis] != rounds) {
      if (it->check_logical) {
        throw Failure("the logical check of the run ending at seq " + std::to_string(seq) +
                      " cannot run, because a round of it has no mask record: " + where.str());
      }
      ++runs_skipped;
      continue;
    }
    const Code code(it->distance);
    const std::vector<uint8_t>& truth = x_basis ? it->z_errors : it->x_errors;
    for (int k = 0; k < code.stabilizers; ++k) {
      uint8_t syndrome = 0;
      for (int q : (x_basis ? code.x_qubits[k] : code.z_qubits[k])) {
        syndrome ^= truth[q] ^ (*frame)[q];
      }
      if (syndrome) {
        throw Failure("residual error after the run ending at seq " + std::to_string(seq) +
                      " has a syndrome at " + (x_basis ? "X" : "Z") + " stabilizer " +
                      std::to_string(k) + ": " + where.str());
      }
    }
    ++runs_checked;
    cover["residual"]++;

    // Parity of the corrected error over the observable's support
    if (it->check_logical) {
      uint8_t flip = 0;
      for (int i = 0; i < it->distance; ++i) {
        const int q = x_basis ? i * it->distance : i;
        flip ^= truth[q] ^ (*frame)[q];
      }
      if (flip) {
        throw Failure(std::string("logical error after the run ending at seq ") +
                      std::to_string(seq) + ": the " + (x_basis ? "Z" : "X") +
                      " frame and the true errors differ by a logical operator, " + where.str());
      }
      cover["no_logical"]++;
    }
  }
  runs_.erase(std::remove_if(runs_.begin(), runs_.end(),
                             [](const RunCheck& run) { return !run.check_x && !run.check_z; }),
              runs_.end());
}

// Independent check of one decoded window: committed corrections against events
void Harness::check_window(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder) {
  const kuf::WindowSpec& spec = decoder.spec();
  const kuf::WindowResult& result = decoder.result();
  const int layers = spec.layers;
  const int commit = spec.commit_layers;
  std::ostringstream where;
  where << "window of stream " << stream << " basis " << (basis == kuf::Basis::Z ? "Z" : "X")
        << " layers " << layers << " commit " << commit;

  const int tiles = decoder.geometry().tiles();
  const int data_cols = decoder.geometry().data_cols();
  std::vector<uint8_t> parity(static_cast<size_t>(layers) * tiles, 0);
  std::vector<kuf::DataBits> masks(static_cast<size_t>(commit));
  kuf::TileBits writeback;
  bool touched_left = false;
  bool touched_right = false;
  bool boundary_edge = false;
  for (const kuf::PeelEdge& edge : decoder.edges()) {
    const int far = decoder.neighbour_id(edge.layer, edge.tile, edge.port);
    if (far < 0) throw Failure("peeled edge on an off port in " + where.str());
    const int far_layer = far == 0 ? edge.layer : (far - 1) / tiles;
    const int far_tile = far == 0 ? -1 : (far - 1) % tiles;
    if (far == 0) boundary_edge = true;
    if (far == 0 && edge.port < kuf::kLinks) {
      const int position = decoder.geometry().data_position(edge.tile, edge.port);
      if (position % data_cols == 0) touched_left = true;
      if (position % data_cols == spec.distance - 1) touched_right = true;
    }
    const int lower = std::min(edge.layer, far_layer);
    if (lower >= commit) continue;
    parity[static_cast<size_t>(edge.layer) * tiles + edge.tile] ^= 1;
    if (far != 0) parity[static_cast<size_t>(far_layer) * tiles + far_tile] ^= 1;
    if (edge.port < kuf::kLinks) {
      masks[edge.layer].flip(decoder.geometry().data_position(edge.tile, edge.port));
    } else if (std::max(edge.layer, far_layer) == commit && far != 0) {
      writeback.flip(edge.tile);
    }
  }
  for (int l = 0; l < commit; ++l) {
    for (int t = 0; t < tiles; ++t) {
      const bool event = spec.defects[l][t];
      if (parity[static_cast<size_t>(l) * tiles + t] != static_cast<uint8_t>(event)) {
        throw Failure("committed corrections do not match the events at layer " +
                      std::to_string(l) + " tile " + std::to_string(t) + " in " + where.str());
      }
    }
    if (masks[l] != result.masks[l]) {
      throw Failure("model mask differs from its kept edges at layer " + std::to_string(l) +
                    " in " + where.str());
    }
  }
  if (!spec.final && commit < layers && writeback != result.writeback) {
    throw Failure("model write-back differs from its crossing edges in " + where.str());
  }
  ++windows_checked;
  const size_t stat = model_->window_stats().size() - 1;
  if (window_phases_.size() <= stat) window_phases_.resize(stat + 1, 0);
  window_phases_[stat] = result.merge_phases + result.growth_steps;
  check_marks(stream, basis, decoder, where.str());

  // Cover points
  cover["dist_" + std::to_string(spec.distance)]++;
  cover[basis == kuf::Basis::Z ? "basis_z" : "basis_x"]++;
  if (spec.code_capacity) cover["codecap"]++;
  for (const kuf::DataBits& image : spec.erasures) {
    if (image.any()) {
      cover["erasure_edge"]++;
      break;
    }
  }
  if (spec.final) cover["final_window"]++;
  if (writeback.any()) cover["writeback"]++;
  if (boundary_edge) cover["boundary_cluster"]++;
  if (touched_left && touched_right) cover["both_boundaries"]++;
  if (result.growth_steps > 1) cover["multi_step"]++;
  if (spec.weights != kuf::kUnitWeights) cover["weighted"]++;
  if (spec.weights[kuf::kClassNWSE] != spec.weights[kuf::kClassNESW]) cover["unequal_diagonals"]++;

  // Straddling cluster: one non-zero root on both sides of the commit line
  const Code code(spec.distance);
  const int per_row = (spec.distance - 1) / 2;
  std::set<uint32_t> below;
  bool straddles = false;
  bool saturated = false;
  for (int l = 0; l < layers; ++l) {
    for (int index = 0; index < code.stabilizers; ++index) {
      const int tile = (index / per_row) * decoder.geometry().slots() + index % per_row;
      if (decoder.growth(l, tile) == kuf::kGrowthMax) saturated = true;
      const uint32_t root = decoder.word(l, tile) & kuf::kWordRootMask;
      if (root == 0) continue;
      if (l < commit) below.insert(root);
      else if (below.count(root)) straddles = true;
    }
  }
  if (straddles && commit < layers) cover["straddle"]++;
  if (saturated) cover["growth_saturated"]++;

  // Edges made full by growth in a class of weight 1 or 7, and erased edges
  // of a class whose weight is not 2
  static const char* const class_names[kuf::kClasses] = {"nwse", "nesw", "time", "boundary"};
  std::set<std::string> weight_points;
  for (int l = 0; l < layers; ++l) {
    const bool erasure_image = l < static_cast<int>(spec.erasures.size());
    for (int index = 0; index < code.stabilizers; ++index) {
      const int tile = (index / per_row) * decoder.geometry().slots() + index % per_row;
      for (int port = 0; port <= kuf::kPortUp; ++port) {
        const int edge_class = port == kuf::kPortUp ? kuf::kClassTime
                                                    : decoder.geometry().edge_class(basis, tile, port);
        if (edge_class < 0 || !decoder.fully_grown(l, tile, port)) continue;
        const int position = port == kuf::kPortUp ? -1 : decoder.geometry().data_position(tile, port);
        const bool erased = erasure_image && position >= 0 && spec.erasures[l][position];
        const int weight = spec.weights[edge_class];
        if (erased && weight != 2) weight_points.insert("erasure_weighted");
        if (!erased && decoder.growth(l, tile) > 0 && (weight == 1 || weight == kuf::kGrowthMax)) {
          weight_points.insert(std::string(class_names[edge_class]) + (weight == 1 ? "_w1" : "_w7"));
        }
      }
    }
  }
  for (const std::string& point : weight_points) cover[point]++;

  // Every stabilizer of one layer fired
  for (int l = 0; l < layers; ++l) {
    bool every = true;
    for (int index = 0; index < code.stabilizers && every; ++index) {
      const int tile = (index / per_row) * decoder.geometry().slots() + index % per_row;
      every = spec.defects[l][tile];
    }
    if (every) {
      cover["all_fire"]++;
      break;
    }
  }
}

// The erasure image of each layer, worked out from the rounds and the X
// window: the round's flags, and in the Z window of a correlated set the
// marks of the X window of the same rounds, widened over the boundary pairs
void Harness::check_marks(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder,
                          const std::string& where) {
  const kuf::WindowSpec& spec = decoder.spec();
  const kuf::Geometry& geometry = decoder.geometry();
  const kuf::WindowStats& stat = model_->window_stats().back();
  const int d = spec.distance;
  const int qubits = d * d;
  const auto epoch = round_epoch_.find({stream, stat.first_seq});
  if (epoch == round_epoch_.end()) {
    throw Failure("no pushed round for the first seq " + std::to_string(stat.first_seq) + " of " +
                  where);
  }
  const bool correlated = epoch->second->config.correlation;
  if (stat.correlation != correlated) {
    throw Failure("the model's statistics of " + where + " give correlation " +
                  std::to_string(stat.correlation) + ", its first round carries " +
                  std::to_string(correlated));
  }
  const size_t index = model_->window_stats().size() - 1;
  if (window_corr_.size() <= index) window_corr_.resize(index + 1, 0);
  window_corr_[index] = correlated ? 1 : 0;

  // Rounds before this window are never loaded again
  round_epoch_.erase(round_epoch_.lower_bound({stream, 0}),
                     round_epoch_.lower_bound({stream, stat.first_seq}));
  round_flags_.erase(round_flags_.lower_bound({stream, 0}),
                     round_flags_.lower_bound({stream, stat.first_seq}));
  round_leak_.erase(round_leak_.lower_bound({stream, 0}),
                    round_leak_.lower_bound({stream, stat.first_seq}));
  round_held_.erase(round_held_.lower_bound({stream, 0}),
                    round_held_.lower_bound({stream, stat.first_seq}));
  if (epoch->second->config.leak) check_time_erasures(stream, basis, decoder, where);

  const kuf::Basis array_basis = basis == kuf::Basis::Z ? kuf::Basis::Z : kuf::Basis::X;
  const std::vector<std::pair<int, int>> pairs = boundary_pairs(d);
  const MarkWindow* x_window = nullptr;
  if (basis == kuf::Basis::Z && correlated) {
    const auto found = x_marks_.find(stream);
    if (found == x_marks_.end() || found->second.first_seq != stat.first_seq ||
        found->second.layers != spec.layers || found->second.commit != spec.commit_layers) {
      throw Failure("Z " + where + " of a correlated set has no X window of the same rounds "
                    "before it");
    }
    x_window = &found->second;
    cover["corr_window"]++;
  }

  bool any_mark = false;
  for (int l = 0; l < spec.layers; ++l) {
    std::vector<uint8_t> image(static_cast<size_t>(qubits), 0);
    const auto flags = round_flags_.find({stream, stat.first_seq + static_cast<uint32_t>(l)});
    if (flags != round_flags_.end()) {
      for (int q = 0; q < qubits; ++q) image[q] = flags->second[q];
    }
    if (x_window && l < x_window->commit) {
      std::vector<uint8_t> marks = x_window->marks[l];
      for (const auto& pair : pairs) {
        if (marks[pair.first] != marks[pair.second]) {
          cover[pair.first % d == 0 ? "mark_widened_left" : "mark_widened_right"]++;
        }
        const uint8_t either = marks[pair.first] | marks[pair.second];
        marks[pair.first] = either;
        marks[pair.second] = either;
      }
      for (int q = 0; q < qubits; ++q) {
        if (!marks[q]) continue;
        any_mark = true;
        if (image[q]) cover["mark_on_erased"]++;
        if (q % d == 0 || q % d == d - 1) cover["mark_boundary_column"]++;
        if (l == x_window->commit - 1 && x_window->commit < spec.layers) {
          cover["mark_last_commit_layer"]++;
        }
        image[q] = 1;
      }
    }
    kuf::DataBits want;
    for (int q = 0; q < qubits; ++q) {
      if (!image[q]) continue;
      want.set(static_cast<size_t>(geometry.array_position(array_basis, q / d, q % d)));
    }
    const kuf::DataBits seen =
        l < static_cast<int>(spec.erasures.size()) ? spec.erasures[l] : kuf::DataBits();
    if (seen != want) {
      std::string expected;
      std::string model;
      for (int q = 0; q < qubits; ++q) {
        const size_t position =
            static_cast<size_t>(geometry.array_position(array_basis, q / d, q % d));
        expected.push_back(want[position] ? '1' : '0');
        model.push_back(seen[position] ? '1' : '0');
      }
      throw Failure("erasure image of layer " + std::to_string(l) + " differs from the flags" +
                    (x_window ? " and widened marks" : "") + " in " + where + " (first seq " +
                    std::to_string(stat.first_seq) + "), physical order\n  expected " + expected +
                    "\n  model    " + model);
    }
  }
  if (x_window && any_mark) {
    cover["corr_marks"]++;
    const kuf::ClassWeights& weights = spec.weights;
    if (std::count(weights.begin(), weights.end(), weights[0]) != kuf::kClasses) {
      cover["corr_marks_unequal_weights"]++;
    }
    if (spec.code_capacity) cover["corr_marks_codecap"]++;
  }
  if (x_window && !any_mark) cover["corr_no_marks"]++;

  // Marks of an X window: the committed mask of each layer in physical order
  if (basis != kuf::Basis::X || !correlated) return;
  MarkWindow& marks = x_marks_[stream];
  marks.first_seq = stat.first_seq;
  marks.layers = spec.layers;
  marks.commit = spec.commit_layers;
  marks.marks.assign(static_cast<size_t>(spec.commit_layers),
                     std::vector<uint8_t>(static_cast<size_t>(qubits), 0));
  for (int l = 0; l < spec.commit_layers; ++l) {
    for (int a = 0; a < d; ++a) {
      for (int b = 0; b < d; ++b) {
        if (decoder.result().masks[l][static_cast<size_t>(a * geometry.data_cols() + b)]) {
          marks.marks[l][static_cast<size_t>(geometry.physical_index(kuf::Basis::X, a, b))] = 1;
        }
      }
    }
  }

  // Spatial edges the X decode peeled in the buffer region, which give no mark
  for (const kuf::PeelEdge& edge : decoder.edges()) {
    if (edge.port < kuf::kLinks && edge.layer >= spec.commit_layers) {
      cover["corr_buffer_edge"]++;
      break;
    }
  }
  if (!spec.final && spec.commit_layers < spec.layers && decoder.result().writeback.any()) {
    cover["corr_crossing_time_edge"]++;
  }
}

void Harness::wait_decode_event(int basis) {
  const uint64_t start = basis < 0 ? decodes_.x_ends : decodes_.loads[basis];
  const uint64_t begin = cycle_;
  for (;;) {
    const uint64_t now = basis < 0 ? decodes_.x_ends : decodes_.loads[basis];
    if (now != start) return;
    if (decodes_.samples == 0 && cycle_ > begin + 4) {
      throw Failure("this build has no decode probe, so a step cannot wait for a decode");
    }
    tick();
    check_watchdog(basis < 0 ? "waiting for an X decode to end" : "waiting for a LOAD");
  }
}

void Harness::drain(uint64_t limit) {
  finish_background();
  if (offset_.active) {
    throw Failure("an offset write is still waiting for the first beat of its anchor, packet " +
                  std::to_string(offset_.aim.anchor) + " after the write");
  }
  if (!unresolved_.empty()) {
    throw Failure("a packet whose fate the case did not classify is still open");
  }
  const uint64_t start = cycle_;
  for (;;) {
    bool pending = out_open_;
    for (int s = 0; s < kuf::kStreams; ++s) pending |= model_->pending_records(s) > 0;
    if (!pending) break;
    tick();
    check_watchdog("waiting for records");
    if (cycle_ - start > limit) throw Failure("drain limit reached");
  }

  // Nothing more may arrive
  idle(400);
}

void Harness::index_windows() {
  const std::vector<kuf::WindowStats>& stats = model_->window_stats();
  for (; stats_indexed_ < stats.size(); ++stats_indexed_) {
    const kuf::WindowStats& stat = stats[stats_indexed_];
    window_by_first_[{stat.stream, stat.basis == kuf::Basis::Z ? 1 : 0, stat.first_seq}] =
        stats_indexed_;
  }
}

// The first record of a window opens its entry, later records extend it
void Harness::note_record_timing(const OutRecord& rec, uint32_t seq) {
  index_windows();
  auto found = window_by_first_.find({rec.stream, rec.basis, seq});
  if (found == window_by_first_.end()) {
    auto open = open_window_.find({rec.stream, rec.basis});
    if (open == open_window_.end()) {
      throw Failure("record of stream " + std::to_string(rec.stream) + " seq " +
                    std::to_string(seq) + " belongs to no window the harness has seen open");
    }
    service_[open->second].last_record = rec.last_cycle;
    return;
  }
  const kuf::WindowStats& stat = model_->window_stats()[found->second];
  WindowTiming timing;
  timing.stat = found->second;
  const uint32_t last_round = stat.first_seq + static_cast<uint32_t>(stat.layers) - 1;
  auto in = in_cycle_.find({stat.stream, last_round});
  timing.last_round = in == in_cycle_.end() ? 0 : in->second;
  timing.first_beat = rec.first_cycle;
  timing.first_record = rec.last_cycle;
  timing.last_record = rec.last_cycle;
  timing.phases = found->second < window_phases_.size() ? window_phases_[found->second] : 0;
  service_.push_back(timing);
  open_window_[{rec.stream, rec.basis}] = service_.size() - 1;
  awaiting_settings_.push_back(service_.size() - 1);
  window_by_first_.erase(found);
}

void Harness::reset_latency() { latency_from_ = model_->window_stats().size(); }

// A window of basis "both" counts once, up to the later of its two last records
void Harness::compute_latency() {
  std::map<std::pair<int, uint32_t>, uint64_t> worst;
  std::set<std::pair<int, uint32_t>> missing;
  const std::vector<kuf::WindowStats>& stats = model_->window_stats();
  for (size_t i = latency_from_; i < stats.size(); ++i) {
    const kuf::WindowStats& stat = stats[i];
    const std::pair<int, uint32_t> key{stat.stream, stat.first_seq};
    const uint32_t last_round = stat.first_seq + static_cast<uint32_t>(stat.layers) - 1;
    const uint32_t last_record = stat.first_seq + static_cast<uint32_t>(stat.commit_layers) - 1;
    auto in = in_cycle_.find({stat.stream, last_round});
    auto out = out_cycle_.find({stat.stream, stat.basis == kuf::Basis::Z ? 1 : 0, last_record});
    if (in == in_cycle_.end() || out == out_cycle_.end() || out->second < in->second) {
      missing.insert(key);
      continue;
    }
    uint64_t& slot = worst[key];
    slot = std::max(slot, out->second - in->second);
  }
  latency.samples.clear();
  for (const auto& item : worst) {
    if (!missing.count(item.first)) latency.samples.push_back(item.second);
  }
  latency_missing = missing.size();
}

// Time erasures of a LEAK window: the measure-qubit flags of its basis at
// each layer's tiles, none on the newest layer of a final window or in
// code-capacity mode. Cover points of the data-qubit flags by layer.
void Harness::check_time_erasures(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder,
                                  const std::string& where) {
  const kuf::WindowSpec& spec = decoder.spec();
  const int per_row = (spec.distance - 1) / 2;
  const int slots = decoder.geometry().slots();
  const int pauli = basis == kuf::Basis::Z ? 1 : 0;
  const uint32_t first = model_->window_stats().back().first_seq;
  auto tiles = [](const kuf::TileBits& bits) {
    std::string text;
    for (size_t t = 0; t < bits.size(); ++t) {
      if (bits[t]) text += (text.empty() ? "" : ",") + std::to_string(t);
    }
    return "{" + text + "}";
  };
  cover[spec.code_capacity ? "leak_codecap" : "leak_window"]++;
  for (int l = 0; l < spec.layers; ++l) {
    const std::pair<int, uint32_t> key{stream, first + static_cast<uint32_t>(l)};
    const auto flags = round_leak_.find(key);
    const bool newest = l == spec.layers - 1;
    kuf::TileBits want;
    if (flags != round_leak_.end()) {
      const std::vector<uint8_t>& meas = flags->second[static_cast<size_t>(pauli)];
      bool any = false;
      for (size_t k = 0; k < meas.size(); ++k) {
        if (!meas[k]) continue;
        any = true;
        const int index = static_cast<int>(k);
        if (!spec.code_capacity && !(newest && spec.final)) {
          want.set(static_cast<size_t>((index / per_row) * slots + index % per_row));
        }
        if (index / per_row != index % per_row) cover["leak_meas_off_diagonal"]++;
      }
      if (any) {
        if (spec.code_capacity) cover["leak_meas_codecap"]++;
        else if (newest && spec.final) cover["leak_meas_final_ignored"]++;
        else if (newest) cover["leak_meas_open_boundary"]++;
        else if (l == 0) cover["leak_meas_first_layer"]++;
        else if (l == spec.commit_layers - 1) cover["leak_meas_last_commit"]++;
        else cover["leak_meas_layer"]++;
        if (std::count(meas.begin(), meas.end(), 1) == static_cast<long>(meas.size())) {
          cover["leak_meas_every"]++;
        }
      }
      const std::vector<uint8_t>& data = flags->second[2];
      if (std::count(data.begin(), data.end(), 1)) {
        if (newest && !spec.final) cover["leak_data_newest"]++;
        else if (l == spec.commit_layers - 1 && spec.commit_layers < spec.layers) {
          cover["leak_data_last_commit"]++;
        } else {
          cover[l < spec.commit_layers ? "leak_data_commit" : "leak_data_buffer"]++;
        }
      }
    }
    const auto carried = round_held_.find(key);
    if (carried != round_held_.end()) {
      if (l == 0) cover["leak_held_first_layer"]++;
      if (l == spec.commit_layers && spec.commit_layers < spec.layers) {
        cover["leak_held_into_buffer"]++;
      }
    }
    const kuf::TileBits seen =
        l < static_cast<int>(spec.time_erasures.size()) ? spec.time_erasures[l] : kuf::TileBits();
    if (seen != want) {
      throw Failure("time erasures of layer " + std::to_string(l) + " differ from the " +
                    (pauli ? "Z" : "X") + " measure-qubit flags in " + where + " (first seq " +
                    std::to_string(first) + "), tiles\n  expected " + tiles(want) +
                    "\n  model    " + tiles(seen));
    }
    if (seen.any()) cover["leak_time_edge"]++;
  }
}

}  // namespace tb

// Import of the decode probe, dv/harness/kuf_tb_probe.sv
extern "C" void kuf_tb_probe_sample(unsigned char rst_n, unsigned char load, unsigned char peel,
                                    unsigned char peel_done, unsigned char basis, int weights) {
  if (tb::probe_harness) {
    tb::probe_harness->probe_sample(rst_n, load, peel, peel_done, basis,
                                    static_cast<uint32_t>(weights));
  }
}
