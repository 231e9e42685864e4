// Standalone runs of the reference model: accuracy and decode-cost estimate
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "kuf_model.h"
#include "kuf_noise.h"

using namespace kuf;

namespace {

struct Options {
  std::string mode;
  long shots = 50000;
  double p = -1.0;
  int rounds = 0;  // 0: d noisy rounds per shot
  uint64_t seed = 1;
  long total_rounds = 2000;
  int distance = 17;
  int streams = 1;
  std::string defs = kDefinitionsPath;
};

[[noreturn]] void usage() {
  std::fprintf(stderr,
               "usage: kuf_model_run accuracy [--shots N] [--p P] [--rounds R] [--seed S]\n"
               "       kuf_model_run estimate [--distance D] [--streams S] [--rounds N] [--p P]\n"
               "                              [--seed S] [--defs FILE]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  if (argc < 2) usage();
  Options o;
  o.mode = argv[1];
  for (int i = 2; i < argc; ++i) {
    const std::string arg = argv[i];
    if (i + 1 >= argc) usage();
    const std::string value = argv[++i];
    if (arg == "--shots") {
      o.shots = std::stol(value);
    } else if (arg == "--p") {
      o.p = std::stod(value);
    } else if (arg == "--rounds") {
      o.rounds = std::stoi(value);
      o.total_rounds = std::stol(value);
    } else if (arg == "--seed") {
      o.seed = std::stoull(value);
    } else if (arg == "--distance") {
      o.distance = std::stoi(value);
    } else if (arg == "--streams") {
      o.streams = std::stoi(value);
    } else if (arg == "--defs") {
      o.defs = value;
    } else {
      usage();
    }
  }
  return o;
}

int run_accuracy(const Options& o) {
  const double p = o.p < 0 ? 0.005 : o.p;
  std::printf("accuracy: phenomenological p = %.4f, %ld shots per distance, seed %llu\n", p,
              o.shots, static_cast<unsigned long long>(o.seed));
  std::printf("%-9s %-7s %-7s %-10s %-10s %-10s %-12s %-8s\n", "distance", "window", "rounds",
              "shots", "fail X", "fail Z", "rate (any)", "seconds");
  double rate[2] = {0, 0};
  const int distances[2] = {5, 9};
  for (int index = 0; index < 2; ++index) {
    const auto start = std::chrono::steady_clock::now();
    const int d = distances[index];
    Config config;
    config.distance = d;
    config.window = 2 * d;
    config.basis = Basis::Both;
    Model model(config);
    const uint64_t seed = o.seed * 1000003ULL + static_cast<uint64_t>(d);
    NoisyStream source(d, p, seed);
    const int rounds = o.rounds > 0 ? o.rounds : d;
    long fail_x = 0;
    long fail_z = 0;
    long fail_any = 0;
    uint64_t cycle = 0;
    for (long shot = 0; shot < o.shots; ++shot) {
      source.reset();
      for (int r = 0; r <= rounds; ++r) {
        model.push_round(0, source.round(r == rounds, cycle));
        cycle += config.round_period;
      }
      Record rec;
      while (model.pop_record(0, rec)) {
      }
      const bool bad_x = model.observable(0, Basis::X) != source.logical(Basis::X);
      const bool bad_z = model.observable(0, Basis::Z) != source.logical(Basis::Z);
      fail_x += bad_x;
      fail_z += bad_z;
      fail_any += bad_x || bad_z;
    }
    rate[index] = static_cast<double>(fail_any) / static_cast<double>(o.shots);
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("%-9d %-7d %-7d %-10ld %-10ld %-10ld %-12.3e %-8.1f  (seed %llu)\n", d,
                config.window, rounds + 1, o.shots, fail_x, fail_z, rate[index], seconds,
                static_cast<unsigned long long>(seed));
  }
  const bool met = rate[1] < rate[0];
  std::printf("accuracy target (d=9 below d=5): %s\n", met ? "met" : "NOT met");
  return met ? 0 : 1;
}

struct CostModel {
  int cmd, pipe, cpl, acc, min, token;
  int overhead() const { return cmd + pipe + 2 * cpl; }
  int hop() const { return pipe + 2; }
  int round_trip() const { return 2 * acc + pipe; }

  int decode(const WindowDecoder& w, bool erasure) const {
    int cycles = cmd + w.spec().layers * (erasure ? 4 : 2);
    for (const auto& c : w.costs()) {
      switch (c.phase) {
        case Phase::Load:
          break;
        case Phase::Merge:
          cycles += overhead() + c.hops * hop() + c.max_tile_work;
          if (c.tokens > 0) cycles += token + round_trip() + c.tokens;
          break;
        case Phase::Odd:
          cycles += overhead() + c.hops * hop() + c.max_tile_work;
          break;
        case Phase::Grow:
          cycles += overhead() + hop() + c.max_tile_work;
          break;
      }
    }
    const WindowResult& r = w.result();
    cycles += min + r.clusters * (min + round_trip()) + round_trip() * r.peel_depth_sum +
              2 * r.peel_entries;
    return cycles;
  }
};

double percentile(std::vector<int> values, double q) {
  if (values.empty()) return 0.0;
  std::sort(values.begin(), values.end());
  const size_t index =
      std::min(values.size() - 1, static_cast<size_t>(q * static_cast<double>(values.size())));
  return values[index];
}

int run_estimate(const Options& o) {
  const DefinitionsFile defines(o.defs);
  // Every tree of the full-size array is ceil(log4(144)) registers deep
  const int depth = BuildSize().tree_depth();
  const CostModel cost{depth, defines.integer("KUF_TILE_PIPE_DEPTH"), depth, depth, depth, depth};
  const double p = o.p < 0 ? 0.001 : o.p;
  Config config;
  config.distance = o.distance;
  config.window = 2 * o.distance;
  config.streams = o.streams;
  config.basis = Basis::Both;
  Model model(config);
  model.set_measure_costs(true);

  struct Window {
    int stream;
    Basis basis;
    int steps;
    int clusters;
    int cycles;
  };
  std::vector<Window> windows;
  model.on_window = [&](int stream, Basis basis, const WindowDecoder& w) {
    windows.push_back({stream, basis, w.result().growth_steps, w.result().clusters,
                       cost.decode(w, false)});
  };
  std::vector<NoisyStream> sources;
  for (int s = 0; s < o.streams; ++s) sources.emplace_back(o.distance, p, o.seed * 7919 + s);
  for (long r = 0; r < o.total_rounds; ++r) {
    for (int s = 0; s < o.streams; ++s) {
      const bool final = r == o.total_rounds - 1;
      model.push_round(s, sources[s].round(final, static_cast<uint64_t>(r) * config.round_period));
    }
  }

  // Per-basis decode cost and the window latency with both bases
  std::vector<int> steps;
  std::vector<int> clusters;
  std::vector<int> decode;
  std::vector<int> latency;
  const int ingest = 16;
  const int output = 100;
  for (size_t i = 0; i < windows.size(); ++i) {
    steps.push_back(windows[i].steps);
    clusters.push_back(windows[i].clusters);
    decode.push_back(windows[i].cycles);
    if (windows[i].basis == Basis::X && i + 1 < windows.size() &&
        windows[i + 1].basis == Basis::Z && windows[i + 1].stream == windows[i].stream) {
      latency.push_back(ingest + windows[i].cycles + windows[i + 1].cycles + output);
    }
  }
  const int budget_cycles = (config.window / 2) * static_cast<int>(config.round_period);
  int worst_pair = 0;
  for (int v : latency) worst_pair = std::max(worst_pair, v - ingest - output);
  std::printf("estimate: d=%d W=%d streams=%d p=%.4f rounds=%ld seed=%llu\n", o.distance,
              config.window, o.streams, p, o.total_rounds,
              static_cast<unsigned long long>(o.seed));
  std::printf("cost model: overhead %d per phase, %d per hop, access round trip %d\n",
              cost.overhead(), cost.hop(), cost.round_trip());
  std::printf("%-28s %8s %8s %8s %8s\n", "per basis window", "mean", "p50", "p99", "max");
  auto row = [](const char* name, const std::vector<int>& v) {
    double sum = 0;
    for (int x : v) sum += x;
    std::printf("%-28s %8.1f %8.0f %8.0f %8.0f\n", name, v.empty() ? 0.0 : sum / v.size(),
                percentile(v, 0.5), percentile(v, 0.99), percentile(v, 1.0));
  };
  row("growth steps", steps);
  row("clusters peeled", clusters);
  row("decode cycles (estimate)", decode);
  row("window latency (estimate)", latency);
  std::printf("windows decoded: %zu, worst X+Z pair %d cycles against %d cycles per window\n",
              windows.size(), worst_pair, budget_cycles);
  const bool latency_met = percentile(latency, 0.99) < 2000;
  const bool throughput_met = worst_pair < budget_cycles;
  std::printf("latency p99 < 2000 cycles (estimate): %s\n", latency_met ? "met" : "NOT met");
  std::printf("decode keeps pace with the rounds (estimate): %s\n",
              throughput_met ? "met" : "NOT met");
  return latency_met && throughput_met ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  const Options o = parse(argc, argv);
  try {
    if (o.mode == "accuracy") return run_accuracy(o);
    if (o.mode == "estimate") return run_estimate(o);
  } catch (const ModelError& e) {
    std::fprintf(stderr, "model error: %s\n", e.what());
    return 1;
  }
  usage();
}
