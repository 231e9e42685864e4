// The model with every weight 2 against the release 1.0 model
//
// This file is compiled twice. With KUF_RELEASE_SIDE it wraps the release
// model, which the make target takes from git history and builds with its
// namespace renamed, so the two models link into one program. Only the plain
// structs below cross between the two sides.
#include <cstdint>
#include <string>
#include <vector>

namespace release_compare {

constexpr int kArrayTiles = 144;
constexpr int kArrayData = 289;

struct WindowCase {
  int distance = 3;
  int layers = 1;
  int commit_layers = 1;
  bool final = true;
  bool code_capacity = false;
  bool z_basis = false;
  std::vector<std::vector<uint8_t>> defects;   // per layer, tile order
  std::vector<std::vector<uint8_t>> erasures;  // per layer, array positions; may be empty
};

struct PhaseView {
  int phase = 0;  // LOAD 0, MERGE 1, ODD 2, GROW 3
  int step = 0;
  std::vector<uint32_t> words;
  std::vector<uint8_t> full;  // per vertex: bit p for ports NW, NE, SW, SE, UP, DOWN
};

struct EdgeView {
  int layer = 0;
  int tile = 0;
  int port = 0;
  bool operator==(const EdgeView& o) const {
    return layer == o.layer && tile == o.tile && port == o.port;
  }
};

struct WindowView {
  std::string error;
  std::vector<PhaseView> phases;
  std::vector<EdgeView> edges;
  std::vector<std::vector<uint8_t>> masks;
  std::vector<uint8_t> writeback;
  std::vector<int> counts;  // growth steps, clusters, peel entries, peel depth sum, MERGE, ODD
};

struct RoundCase {
  int stream = 0;
  std::vector<uint8_t> x, z, erasure;
  bool final = false;
  uint64_t cycle = 0;
  bool write = false;  // a CONFIG write before this packet
  int write_window = 0;
  int write_basis = 0;
  bool write_code_capacity = false;
  bool write_logical = false;
};

struct RunCase {
  int distance = 3;
  int window = 6;
  int basis = 2;
  int streams = 1;
  bool code_capacity = false;
  bool erasure = false;
  bool logical = false;
  std::vector<RoundCase> rounds;
};

struct RunView {
  std::string error;
  std::vector<std::string> lines;  // records, window statistics, write results, frames
};

WindowView decode_release(const WindowCase& input);
WindowView decode_current(const WindowCase& input);
RunView run_release(const RunCase& input);
RunView run_current(const RunCase& input);

}  // namespace release_compare

#ifdef KUF_RELEASE_SIDE

#include <kuf_model.h>

#else

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "kuf_model.h"
#include "kuf_noise.h"

namespace {

using namespace release_compare;

constexpr int kGrow = 3;

struct Tally {
  long windows = 0;
  long phases = 0;
  long words = 0;
  long edges = 0;
  long runs = 0;
  long lines = 0;
  long failed_windows = 0;
  long failed_runs = 0;
  long reported = 0;
};

Tally tally;
constexpr long kReportLimit = 20;

void report(const std::string& what) {
  if (tally.reported++ < kReportLimit) std::printf("DIFF %s\n", what.c_str());
}

std::string describe(const WindowCase& c) {
  char text[160];
  std::snprintf(text, sizeof text, "d=%d basis %s layers %d commit %d %s %s%s", c.distance,
                c.z_basis ? "Z" : "X", c.layers, c.commit_layers, c.final ? "final" : "open",
                c.code_capacity ? "code-capacity" : "phenomenological",
                c.erasures.empty() ? "" : " erasure");
  return text;
}

// Release words and fully grown edges against the current word, phase by phase
bool compare_window(const WindowCase& c, const WindowView& old_view, const WindowView& new_view) {
  const std::string name = describe(c);
  bool same = true;
  auto differ = [&](const std::string& what) {
    if (same) report(name + ": " + what);
    same = false;
  };
  if (old_view.error != new_view.error) {
    differ("model errors '" + old_view.error + "' and '" + new_view.error + "'");
  }
  if (old_view.phases.size() != new_view.phases.size()) {
    differ("phase count " + std::to_string(old_view.phases.size()) + " against " +
           std::to_string(new_view.phases.size()));
    return false;
  }
  const kuf::Geometry geometry(c.distance);
  std::vector<int> odd_count(old_view.phases.empty() ? 0 : old_view.phases[0].words.size(), 0);
  for (size_t k = 0; k < old_view.phases.size() && same; ++k) {
    const PhaseView& o = old_view.phases[k];
    const PhaseView& n = new_view.phases[k];
    if (o.phase != n.phase || o.step != n.step) {
      differ("phase " + std::to_string(k) + " kind or step");
      break;
    }
    const bool grow = n.phase == kGrow;
    for (size_t v = 0; v < o.words.size() && same; ++v) {
      const int layer = static_cast<int>(v) / kArrayTiles;
      const int tile = static_cast<int>(v) % kArrayTiles;
      const uint32_t ow = o.words[v];
      const uint32_t nw = n.words[v];
      const std::string at = "phase " + std::to_string(k) + " layer " + std::to_string(layer) +
                             " tile " + std::to_string(tile) + ": ";
      if ((ow & 0x1fff) != (nw & kuf::kWordRootMask)) differ(at + "root");
      if (((ow >> 19) & 1) != ((nw >> kuf::kWordDefect) & 1)) differ(at + "defect");
      if (((ow >> 20) & 1) != ((nw >> kuf::kWordParity) & 1)) differ(at + "parity");

      // GROW marks the odd vertices busy, where the release marked both ends
      // of every changed half
      const uint32_t new_busy = (nw >> kuf::kWordBusy) & 1;
      if (grow) {
        const uint32_t odd = (old_view.phases[k - 1].words[v] >> 20) & 1;
        odd_count[v] += static_cast<int>(odd);
        if (new_busy != odd) differ(at + "busy after GROW is not the odd flag");
      } else if (((ow >> 22) & 1) != new_busy) {
        differ(at + "busy");
      }
      const uint32_t growth = (nw >> kuf::kWordGrowthLsb) & kuf::kWordGrowthMask;
      if (static_cast<int>(growth) != std::min(odd_count[v], kuf::kGrowthMax)) {
        differ(at + "g " + std::to_string(growth) + ", odd in " + std::to_string(odd_count[v]) +
               " GROW phases");
      }

      // Full bits against both halves. After GROW a neighbour edge still
      // shows the MERGE before, because the tiles set it in the next MERGE.
      if (!geometry.in_code(tile)) {
        if (n.full[v]) differ(at + "full bits outside the code");
        continue;
      }
      for (int port = 0; port < kuf::kPorts; ++port) {
        bool neighbour;
        if (port < kuf::kLinks) {
          neighbour = geometry.role(tile, port) == kuf::kRoleNeighbour;
        } else if (port == kuf::kPortUp) {
          neighbour = !c.code_capacity && layer < c.layers - 1;
        } else {
          neighbour = !c.code_capacity && layer > 0;
        }
        const PhaseView& reference = (grow && neighbour) ? old_view.phases[k - 1] : o;
        const int old_full = (reference.full[v] >> port) & 1;
        const int new_full = (n.full[v] >> port) & 1;
        if (old_full != new_full) {
          differ(at + "port " + std::to_string(port) + " full " + std::to_string(new_full) +
                 ", release halves " + std::to_string(old_full));
        }
      }
    }
    ++tally.phases;
    tally.words += static_cast<long>(o.words.size());
  }
  if (!(old_view.edges == new_view.edges)) differ("peeled edges");
  if (old_view.masks != new_view.masks) differ("correction masks");
  if (old_view.writeback != new_view.writeback) differ("write-back");
  if (old_view.counts != new_view.counts) differ("growth steps, clusters or phase counts");
  tally.edges += static_cast<long>(new_view.edges.size());
  return same;
}

WindowCase random_window(std::mt19937_64& rng, int distance, bool z_basis, bool code_capacity,
                         bool erasure) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const kuf::Geometry geometry(distance);
  const kuf::Basis basis = z_basis ? kuf::Basis::Z : kuf::Basis::X;
  WindowCase c;
  c.distance = distance;
  c.z_basis = z_basis;
  c.code_capacity = code_capacity;
  const int longest = std::min(kuf::kWindowMax, 2 * distance);
  c.layers = 1 + static_cast<int>(rng() % longest);
  c.final = c.layers < 2 || unit(rng) < 0.3;
  c.commit_layers = c.final ? c.layers : 1 + static_cast<int>(rng() % (c.layers - 1));
  const double p = unit(rng) < 0.2 ? 0.2 * unit(rng) : 0.03 * unit(rng);
  const double q = code_capacity ? 0.0 : p;
  const double e = erasure ? 0.15 * unit(rng) : 0.0;
  c.defects.assign(c.layers, std::vector<uint8_t>(kArrayTiles, 0));
  if (erasure) c.erasures.assign(c.layers, std::vector<uint8_t>(kArrayData, 0));
  std::vector<uint8_t> errors(distance * distance, 0);
  std::vector<uint8_t> previous(kArrayTiles, 0);
  for (int l = 0; l < c.layers; ++l) {
    if (code_capacity) errors.assign(distance * distance, 0);
    for (int r = 0; r < distance; ++r) {
      for (int col = 0; col < distance; ++col) {
        const int q_index = r * distance + col;
        if (unit(rng) < p) errors[q_index] ^= 1;
        if (erasure && unit(rng) < e) {
          c.erasures[l][geometry.array_position(basis, r, col)] = 1;
          if (unit(rng) < 0.5) errors[q_index] ^= 1;
        }
      }
    }
    std::vector<uint8_t> measured(kArrayTiles, 0);
    for (int r = 0; r < distance; ++r) {
      for (int col = 0; col < distance; ++col) {
        if (!errors[r * distance + col]) continue;
        for (int t : geometry.tiles_of_position(geometry.array_position(basis, r, col))) {
          measured[t] ^= 1;
        }
      }
    }
    for (int t = 0; t < kArrayTiles; ++t) {
      if (geometry.in_code(t) && unit(rng) < q) measured[t] ^= 1;
      c.defects[l][t] = code_capacity ? measured[t] : (measured[t] ^ previous[t]);
    }
    previous = measured;
  }
  return c;
}

RunCase random_run(std::mt19937_64& rng, int distance, bool code_capacity, bool erasure) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  RunCase run;
  run.distance = distance;
  run.window = 2 + 2 * static_cast<int>(rng() % std::min(17, distance + 2));
  run.basis = static_cast<int>(rng() % 3);
  run.streams = distance <= kuf::kSmallDistanceMax ? 1 + static_cast<int>(rng() % 4) : 1;
  run.code_capacity = code_capacity;
  run.erasure = erasure;
  run.logical = unit(rng) < 0.3;
  const double p = unit(rng) < 0.2 ? 0.08 * unit(rng) : 0.015 * unit(rng);
  const double e = erasure ? 0.1 * unit(rng) : 0.0;
  kuf::NoiseRates rates = kuf::NoiseRates::uniform(p);
  rates.erasure = erasure;
  rates.erase = e;
  std::vector<kuf::NoisyStream> sources;
  std::vector<int> left;
  for (int s = 0; s < run.streams; ++s) {
    sources.emplace_back(distance, rates, rng());
    left.push_back(1 + static_cast<int>(rng() % (3 * run.window)));
  }
  uint64_t cycle = 0;
  bool code_capacity_now = code_capacity;
  for (;;) {
    std::vector<int> open;
    for (int s = 0; s < run.streams; ++s) {
      if (left[s] > 0) open.push_back(s);
    }
    if (open.empty()) break;
    const int s = open[rng() % open.size()];
    RoundCase round;
    round.stream = s;
    round.final = --left[s] == 0;
    const kuf::RoundInput in = sources[s].round(round.final, cycle);
    round.x = in.x;
    round.z = in.z;
    round.erasure = in.erasure;
    round.cycle = cycle;
    if (unit(rng) < 0.04) {
      round.write = true;
      round.write_window = 2 + 2 * static_cast<int>(rng() % std::min(17, distance + 2));
      round.write_basis = static_cast<int>(rng() % 3);
      round.write_code_capacity = unit(rng) < 0.2 ? !code_capacity_now : code_capacity_now;
      code_capacity_now = round.write_code_capacity;
      round.write_logical = unit(rng) < 0.3;
    }
    if (round.final) sources[s].reset();
    run.rounds.push_back(std::move(round));
    cycle += 100 + rng() % 400;
  }
  return run;
}

bool compare_run(const RunCase& run, const RunView& old_view, const RunView& new_view) {
  char name[160];
  std::snprintf(name, sizeof name, "run d=%d W=%d basis %d streams %d %s%s%s, %zu rounds",
                run.distance, run.window, run.basis, run.streams,
                run.code_capacity ? "code-capacity" : "phenomenological",
                run.erasure ? " erasure" : "", run.logical ? " logical" : "", run.rounds.size());
  if (old_view.error != new_view.error) {
    report(std::string(name) + ": model errors '" + old_view.error + "' and '" + new_view.error +
           "'");
    return false;
  }
  if (!old_view.error.empty()) {
    report(std::string(name) + ": both models refused the run: " + old_view.error);
    return false;
  }
  const size_t lines = std::max(old_view.lines.size(), new_view.lines.size());
  for (size_t i = 0; i < lines; ++i) {
    const std::string none = "(none)";
    const std::string& a = i < old_view.lines.size() ? old_view.lines[i] : none;
    const std::string& b = i < new_view.lines.size() ? new_view.lines[i] : none;
    if (a != b) {
      report(std::string(name) + ": line " + std::to_string(i) + "\n  release " + a.substr(0, 160) +
             "\n  current " + b.substr(0, 160));
      return false;
    }
  }
  tally.lines += static_cast<long>(lines);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  long windows = 100;
  long runs = 12;
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; i += 2) {
    const std::string option = argv[i];
    if (option == "--windows") {
      windows = std::stol(argv[i + 1]);
    } else if (option == "--runs") {
      runs = std::stol(argv[i + 1]);
    } else if (option == "--seed") {
      seed = std::stoull(argv[i + 1]);
    } else {
      std::fprintf(stderr, "usage: compare_release [--windows N] [--runs N] [--seed S]\n");
      return 2;
    }
  }
  if (argc % 2 == 0) {
    std::fprintf(stderr, "usage: compare_release [--windows N] [--runs N] [--seed S]\n");
    return 2;
  }
  const auto start = std::chrono::steady_clock::now();
  std::printf("compare-release: every weight 2 against release 1.0, seed %llu, %ld windows and "
              "%ld runs per distance and mode\n",
              static_cast<unsigned long long>(seed), windows, runs);
  std::printf("%-9s %-6s %-17s %-8s %8s %8s %8s %8s\n", "distance", "basis", "noise", "erasure",
              "windows", "differ", "runs", "differ");
  for (int d = kuf::kDistanceMin; d <= kuf::kDistanceMax; d += 2) {
    for (int mode = 0; mode < 4; ++mode) {
      const bool code_capacity = mode & 1;
      const bool erasure = mode & 2;
      for (int b = 0; b < 2; ++b) {
        std::mt19937_64 rng(seed * 1000003ULL + static_cast<uint64_t>(d * 8 + mode * 2 + b));
        long failed_windows = 0;
        for (long i = 0; i < windows; ++i) {
          const WindowCase c = random_window(rng, d, b == 1, code_capacity, erasure);
          if (!compare_window(c, decode_release(c), decode_current(c))) ++failed_windows;
          ++tally.windows;
        }
        long failed_runs = 0;
        long run_count = 0;
        if (b == 0) {
          for (long i = 0; i < runs; ++i) {
            const RunCase run = random_run(rng, d, code_capacity, erasure);
            if (!compare_run(run, run_release(run), run_current(run))) ++failed_runs;
            ++tally.runs;
            ++run_count;
          }
        }
        tally.failed_windows += failed_windows;
        tally.failed_runs += failed_runs;
        std::printf("%-9d %-6s %-17s %-8s %8ld %8ld %8s %8s\n", d, b ? "Z" : "X",
                    code_capacity ? "code-capacity" : "phenomenological", erasure ? "on" : "off",
                    windows, failed_windows, b == 0 ? std::to_string(run_count).c_str() : "-",
                    b == 0 ? std::to_string(failed_runs).c_str() : "-");
        std::fflush(stdout);
      }
    }
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("compared %ld windows (%ld phases, %ld vertex words, %ld peeled edges) and %ld runs "
              "(%ld record, window and frame lines), %.0f s\n",
              tally.windows, tally.phases, tally.words, tally.edges, tally.runs, tally.lines,
              seconds);
  const bool enough = tally.windows > 0 && tally.phases > 0 && tally.edges > 0 && tally.lines > 0;
  if (!enough) std::printf("compare-release: nothing was compared\n");
  const bool same = tally.failed_windows == 0 && tally.failed_runs == 0;
  std::printf("compare-release: %ld windows and %ld runs differ: %s\n", tally.failed_windows,
              tally.failed_runs, same && enough ? "PASS" : "FAIL");
  return same && enough ? 0 : 1;
}

#endif

// Both sides compile the window decode and the run of a round sequence, each
// against its own model
#ifdef KUF_RELEASE_SIDE
#define KUF_DECODE decode_release
#define KUF_RUN run_release
#else
#define KUF_DECODE decode_current
#define KUF_RUN run_current
#endif

namespace release_compare {

namespace {

#ifdef KUF_RELEASE_SIDE
// The release words hold only the half edges, so a port is fully grown when
// both halves are set, the boundary's far half being bhalf
std::vector<uint8_t> full_ports(const kuf::WindowDecoder& decoder, const kuf::PhaseState& state,
                                int layers) {
  const int tiles = kuf::kTiles;
  std::vector<uint8_t> full(state.words.size(), 0);
  auto half = [&](int layer, int tile, int port) {
    return (state.words[layer * tiles + tile] >> (kuf::kWordHalfLsb + port)) & 1;
  };
  for (int l = 0; l < layers; ++l) {
    for (int t = 0; t < tiles; ++t) {
      const uint32_t word = state.words[l * tiles + t];
      for (int port = 0; port < kuf::kPorts; ++port) {
        const kuf::Role role = decoder.role(l, t, port);
        if (role == kuf::kRoleOff || !half(l, t, port)) continue;
        uint32_t far = 0;
        if (role == kuf::kRoleBoundary) {
          far = (word >> kuf::kWordBhalf) & 1;
        } else if (port < kuf::kLinks) {
          far = half(l, decoder.geometry().neighbour(t, port), 3 - port);
        } else if (port == kuf::kPortUp) {
          far = half(l + 1, t, kuf::kPortDown);
        } else {
          far = half(l - 1, t, kuf::kPortUp);
        }
        if (far) full[l * tiles + t] |= 1u << port;
      }
    }
  }
  return full;
}
#else
// The current words hold a full bit per port except DOWN, which is the UP bit
// of the vertex below
std::vector<uint8_t> full_ports(const kuf::WindowDecoder& decoder, const kuf::PhaseState& state,
                                int layers) {
  const int tiles = kuf::kTiles;
  std::vector<uint8_t> full(state.words.size(), 0);
  for (int l = 0; l < layers; ++l) {
    for (int t = 0; t < tiles; ++t) {
      uint8_t ports = (state.words[l * tiles + t] >> kuf::kWordFullLsb) & kuf::kWordFullMask;
      if (decoder.role(l, t, kuf::kPortDown) != kuf::kRoleOff &&
          ((state.words[(l - 1) * tiles + t] >> (kuf::kWordFullLsb + kuf::kPortUp)) & 1)) {
        ports |= 1u << kuf::kPortDown;
      }
      full[l * tiles + t] = ports;
    }
  }
  return full;
}
#endif

}  // namespace

WindowView KUF_DECODE(const WindowCase& input) {
  WindowView view;
  kuf::WindowSpec spec;
  spec.distance = input.distance;
  spec.layers = input.layers;
  spec.commit_layers = input.commit_layers;
  spec.final = input.final;
  spec.code_capacity = input.code_capacity;
#ifndef KUF_RELEASE_SIDE
  spec.basis = input.z_basis ? kuf::Basis::Z : kuf::Basis::X;
  spec.weights = kuf::kUnitWeights;
#endif
  for (int l = 0; l < input.layers; ++l) {
    kuf::TileBits defects;
    for (int t = 0; t < kArrayTiles; ++t) defects[t] = input.defects[l][t] != 0;
    spec.defects.push_back(defects);
    if (input.erasures.empty()) continue;
    kuf::DataBits erasures;
    for (int p = 0; p < kArrayData; ++p) erasures[p] = input.erasures[l][p] != 0;
    spec.erasures.push_back(erasures);
  }
  kuf::WindowDecoder decoder(spec);
  try {
    decoder.run();
  } catch (const kuf::ModelError& e) {
    view.error = e.what();
  }

  for (const kuf::PhaseState& state : decoder.phases()) {
    PhaseView phase;
    phase.phase = static_cast<int>(state.phase);
    phase.step = state.step;
    phase.words = state.words;
    phase.full = full_ports(decoder, state, input.layers);
    view.phases.push_back(std::move(phase));
  }
  for (const kuf::PeelEdge& e : decoder.edges()) view.edges.push_back({e.layer, e.tile, e.port});
  const kuf::WindowResult& result = decoder.result();
  for (const kuf::DataBits& mask : result.masks) {
    std::vector<uint8_t> bits(kArrayData);
    for (int p = 0; p < kArrayData; ++p) bits[p] = mask[p];
    view.masks.push_back(bits);
  }
  for (int t = 0; t < kArrayTiles; ++t) view.writeback.push_back(result.writeback[t]);
  view.counts = {result.growth_steps, result.clusters,     result.peel_entries,
                 result.peel_depth_sum, result.merge_phases, result.odd_phases};
  return view;
}

RunView KUF_RUN(const RunCase& input) {
  RunView view;
  kuf::Config config;
  config.distance = input.distance;
  config.window = input.window;
  config.basis = static_cast<kuf::Basis>(input.basis);
  config.streams = input.streams;
  config.code_capacity = input.code_capacity;
  config.erasure = input.erasure;
  config.logical_output = input.logical;
  try {
    kuf::Model model(config);
    for (const RoundCase& round : input.rounds) {
      if (round.write) {
        kuf::Config next = model.written();
        next.window = round.write_window;
        next.basis = static_cast<kuf::Basis>(round.write_basis);
        next.code_capacity = round.write_code_capacity;
        next.logical_output = round.write_logical;
        view.lines.push_back("write " +
                             std::string(kuf::write_result_name(model.write_config(next))));
      }
      kuf::RoundInput in;
      in.x = round.x;
      in.z = round.z;
      in.erasure = round.erasure;
      in.final = round.final;
      in.cycle = round.cycle;
      model.push_round(round.stream, in);
      for (int s = 0; s < input.streams; ++s) {
        kuf::Record record;
        while (model.pop_record(s, record)) {
          std::string line = "record " + std::to_string(record.stream) + " " +
                             std::to_string(static_cast<int>(record.basis)) + " " +
                             std::to_string(record.seq) + " " + std::to_string(record.distance) +
                             " " + std::to_string(record.logical) + " " +
                             std::to_string(record.flip) + " " +
                             std::to_string(record.observable) + " " +
                             std::to_string(record.epoch->number) + " " +
                             std::to_string(record.last_basis) + " ";
          for (uint8_t bit : record.mask) line += bit ? '1' : '0';
          view.lines.push_back(line);
          model.record_sent(record);
        }
      }
    }
    for (const kuf::WindowStats& w : model.window_stats()) {
#ifndef KUF_RELEASE_SIDE
      if (w.weights != kuf::kUnitWeights) view.error = "a window decoded with weights other than 2";
#endif
      view.lines.push_back(
          "window " + std::to_string(w.stream) + " " + std::to_string(static_cast<int>(w.basis)) +
          " " + std::to_string(w.first_seq) + " " + std::to_string(w.distance) + " " +
          std::to_string(w.layers) + " " + std::to_string(w.commit_layers) + " " +
          std::to_string(w.final) + " " + std::to_string(w.first_of_run) + " " +
          std::to_string(w.growth_steps) + " " + std::to_string(w.clusters) + " " +
          std::to_string(w.peel_entries));
    }
    for (int s = 0; s < input.streams; ++s) {
      for (kuf::Basis pauli : {kuf::Basis::X, kuf::Basis::Z}) {
        std::string line = "frame " + std::to_string(s) + " " +
                           std::to_string(static_cast<int>(pauli)) + " " +
                           std::to_string(model.observable(s, pauli)) + " " +
                           std::to_string(model.stagger(s)) + " ";
        for (uint8_t bit : model.frame(s, pauli)) line += bit ? '1' : '0';
        view.lines.push_back(line);
      }
    }
  } catch (const kuf::ModelError& e) {
    view.error = e.what();
  }
  return view;
}

}  // namespace release_compare
