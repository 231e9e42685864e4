// Standalone runs of the reference model: accuracy studies and decode-cost estimate
#include <algorithm>
#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <mutex>
#include <sstream>
#include <random>
#include <string>
#include <thread>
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
  bool distance_given = false;
  int streams = 1;
  std::string defs = kDefinitionsPath;
  long data_ppm = 2000;
  long measurement_ppm = 20000;
  int threads = 1;
  long block = 500;
  long min_failures = 100;
  long stop_at = 0;
  uint32_t weights = kWeightsReset;
  std::string noise = "depolarizing";
  std::array<long, 3> pauli_ppm = {0, 0, 0};
  bool target = true;
  std::string export_path;
  double leak = 0.005;
};

[[noreturn]] void usage() {
  std::fprintf(stderr,
               "usage: kuf_model_run accuracy [--shots N] [--p P] [--rounds R] [--seed S]\n"
               "       kuf_model_run estimate [--distance D] [--streams S] [--rounds N] [--p P]\n"
               "                              [--seed S] [--defs FILE] [--weights WORD]\n"
               "       kuf_model_run weights [--distance D] [--shots N] [--data-ppm P]\n"
               "                             [--measurement-ppm P] [--seed S] [--threads T]\n"
               "                             [--min-failures F] [--stop-at F]\n"
               "       kuf_model_run corr [--distance D] [--shots N] [--noise depolarizing|independent]\n"
               "                          [--data-ppm P] [--noise pauli --pauli-ppm X,Y,Z]\n"
               "                          [--measurement-ppm P] [--weights WORD] [--seed S]\n"
               "                          [--threads T] [--min-failures F] [--stop-at F]\n"
               "                          [--target 0|1] [--export FILE]\n"
               "       kuf_model_run leak [--distance D] [--shots N] [--p P] [--leak PL] [--seed S]\n"
               "                          [--threads T] [--min-failures F] [--stop-at F]\n"
               "                          [--target 0|1] [--export FILE]\n");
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
      o.distance_given = true;
    } else if (arg == "--streams") {
      o.streams = std::stoi(value);
    } else if (arg == "--defs") {
      o.defs = value;
    } else if (arg == "--data-ppm") {
      o.data_ppm = std::stol(value);
    } else if (arg == "--measurement-ppm") {
      o.measurement_ppm = std::stol(value);
    } else if (arg == "--threads") {
      o.threads = std::max(1, std::stoi(value));
    } else if (arg == "--min-failures") {
      o.min_failures = std::stol(value);
    } else if (arg == "--stop-at") {
      o.stop_at = std::stol(value);
    } else if (arg == "--weights") {
      o.weights = static_cast<uint32_t>(std::stoul(value, nullptr, 0));
    } else if (arg == "--noise") {
      o.noise = value;
    } else if (arg == "--pauli-ppm") {
      std::istringstream items(value);
      std::string item;
      for (long& ppm : o.pauli_ppm) {
        if (!std::getline(items, item, ',')) usage();
        ppm = std::stol(item);
      }
    } else if (arg == "--target") {
      o.target = std::stoi(value) != 0;
    } else if (arg == "--export") {
      o.export_path = value;
    } else if (arg == "--leak") {
      o.leak = std::stod(value);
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

// Wilson score interval at 95%
void wilson(long failures, long shots, double& low, double& high) {
  const double z = 1.959964;
  const double n = static_cast<double>(shots);
  const double rate = static_cast<double>(failures) / n;
  const double centre = (rate + z * z / (2 * n)) / (1 + z * z / n);
  const double half = z * std::sqrt(rate * (1 - rate) / n + z * z / (4 * n * n)) / (1 + z * z / n);
  low = std::max(0.0, centre - half);
  high = std::min(1.0, centre + half);
}

// Failures of the two decoders of a paired run, over one block of shots or
// over the counted blocks
struct PairCounts {
  long fail_x[2] = {0, 0};
  long fail_z[2] = {0, 0};
  long fail[2] = {0, 0};
  long both = 0;
  long shots = 0;
  std::string log;
};

struct PairRun {
  std::vector<PairCounts> blocks;  // the counted blocks, in order
  PairCounts total;
  bool complete = false;
  double low[2] = {0, 0};
  double high[2] = {0, 0};
  double seconds = 0;
};

// Text of one shot from its rounds and outcomes (bit 0 X basis, bit 1 Z basis)
using ShotLog = std::function<std::string(long shot, const std::vector<RoundInput>& rounds,
                                          const int outcome[2])>;

// The same shots decoded under two configurations, the first being the one
// compared against. Shots come in blocks with a seed of their own, so the
// figures do not depend on the thread count.
PairRun run_pair(const Options& o, const NoiseRates& rates, const Config& first_config,
                 const Config& second_config, const ShotLog& shot_log, int counted = 0) {
  const int d = o.distance;
  const long blocks = (o.shots + o.block - 1) / o.block;

  // With a stop count the run ends at the shortest prefix of blocks, in
  // block order, whose failures under the counted configuration reach it
  std::vector<PairCounts> per_block(static_cast<size_t>(blocks));
  std::vector<uint8_t> done(static_cast<size_t>(blocks), 0);
  long prefix = 0;
  long prefix_failures = 0;
  std::mutex lock;
  std::atomic<long> next_block{0};
  std::atomic<bool> stop{false};
  const auto start = std::chrono::steady_clock::now();
  auto worker = [&]() {
    Model models[2] = {Model(first_config), Model(second_config)};
    std::vector<RoundInput> rounds;
    RoundInput unflagged;
    for (long block = next_block++; block < blocks && !stop; block = next_block++) {
      PairCounts counts;
      NoisyStream source(d, rates, block_seed(o.seed, d, block));
      const long first = block * o.block;
      const long last = std::min(o.shots, first + o.block);
      for (long shot = first; shot < last; ++shot) {
        source.reset();
        rounds.clear();
        uint64_t cycle = static_cast<uint64_t>(shot) * static_cast<uint64_t>(d + 1) *
                         first_config.round_period;
        for (int r = 0; r <= d; ++r) {
          const RoundInput round = source.round(r == d, cycle);
          for (Model& model : models) {
            if (model.config().leak || round.leak_data.empty()) {
              model.push_round(0, round);
              continue;
            }

            // A set with LEAK off takes the same round without its flags
            unflagged = round;
            unflagged.leak_data.clear();
            unflagged.leak_meas_x.clear();
            unflagged.leak_meas_z.clear();
            model.push_round(0, unflagged);
          }
          cycle += first_config.round_period;
          if (shot_log) rounds.push_back(round);
        }

        bool failed[2];
        int outcome[2];
        for (int m = 0; m < 2; ++m) {
          Record record;
          while (models[m].pop_record(0, record)) {
          }
          models[m].clear_window_stats();
          const bool bad_x = models[m].observable(0, Basis::X) != source.logical(Basis::X);
          const bool bad_z = models[m].observable(0, Basis::Z) != source.logical(Basis::Z);
          counts.fail_x[m] += bad_x;
          counts.fail_z[m] += bad_z;
          failed[m] = bad_x || bad_z;
          counts.fail[m] += failed[m];
          outcome[m] = (bad_x ? 1 : 0) | (bad_z ? 2 : 0);
        }
        if (shot_log) counts.log += shot_log(shot, rounds, outcome);
        counts.both += failed[0] && failed[1];
        ++counts.shots;
      }

      std::lock_guard<std::mutex> guard(lock);
      per_block[block] = std::move(counts);
      done[block] = 1;
      while (prefix < blocks && done[prefix] && !(o.stop_at > 0 && prefix_failures >= o.stop_at)) {
        prefix_failures += per_block[prefix].fail[counted];
        ++prefix;
      }
      if (o.stop_at > 0 && prefix_failures >= o.stop_at) stop = true;
    }
  };
  std::vector<std::thread> threads;
  for (int t = 1; t < o.threads; ++t) threads.emplace_back(worker);
  worker();
  for (std::thread& thread : threads) thread.join();

  // Totals of the counted blocks
  PairRun run;
  per_block.resize(static_cast<size_t>(prefix));
  for (const PairCounts& counts : per_block) {
    for (int m = 0; m < 2; ++m) {
      run.total.fail_x[m] += counts.fail_x[m];
      run.total.fail_z[m] += counts.fail_z[m];
      run.total.fail[m] += counts.fail[m];
    }
    run.total.both += counts.both;
    run.total.shots += counts.shots;
  }
  run.blocks = std::move(per_block);
  run.complete = o.stop_at > 0 ? (prefix_failures >= o.stop_at || prefix == blocks)
                               : prefix == blocks;
  for (int m = 0; m < 2; ++m) wilson(run.total.fail[m], run.total.shots, run.low[m], run.high[m]);
  run.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  return run;
}

// Labels of a paired run's report
struct PairText {
  const char* decoder[2];
  const char* only[2];      // "only X" in the paired counts
  const char* counted;      // the failures the stop rule counts
};

// Prints the table and counts of a paired run. Returns whether the counted
// decoder reached the failures asked for.
bool report_pair(const Options& o, const PairRun& run, const PairText& text, int counted) {
  const PairCounts& total = run.total;
  const int width = static_cast<int>(std::max(std::strlen(text.decoder[0]),
                                              std::strlen(text.decoder[1]))) + 1;
  std::printf("%-*s %-8s %-8s %-8s %-10s %-22s\n", width, "decoder", "fail X", "fail Z", "fails",
              "rate", "95% interval (Wilson)");
  for (int m = 0; m < 2; ++m) {
    std::printf("%-*s %-8ld %-8ld %-8ld %-10.3e %.3e to %.3e\n", width, text.decoder[m],
                total.fail_x[m], total.fail_z[m], total.fail[m],
                static_cast<double>(total.fail[m]) / static_cast<double>(total.shots), run.low[m],
                run.high[m]);
  }
  std::printf("paired shots: %ld fail in both, %ld only %s, %ld only %s; %ld shots, %.0f s\n",
              total.both, total.fail[0] - total.both, text.only[0], total.fail[1] - total.both,
              text.only[1], total.shots, run.seconds);
  if (o.stop_at > 0) {
    std::printf("shots: blocks of %ld in order until %ld %s, at most %ld\n", o.block, o.stop_at,
                text.counted, o.shots);
  }
  const bool enough = run.complete && total.fail[counted] >= o.min_failures;
  if (!enough) {
    std::printf("fewer than %ld %s: too few shots for the comparison\n", o.min_failures,
                text.counted);
  }
  return enough;
}

// Every weight 2 against the weights derived from the error rates
int run_weights(const Options& o) {
  const int d = o.distance;
  const std::array<long, kClasses> ppm = {o.data_ppm, o.data_ppm, o.measurement_ppm, o.data_ppm};
  const WeightTable derived = {weights_from_ppm(ppm), weights_from_ppm(ppm)};
  const NoiseRates rates = NoiseRates::from_ppm({ppm, ppm});
  Config unweighted;
  unweighted.distance = d;
  unweighted.window = 2 * d;
  unweighted.basis = Basis::Both;
  Config weighted = unweighted;
  weighted.weights = derived;
  std::printf("accuracy-weights: phenomenological, data errors %ld ppm, measurement errors %ld "
              "ppm, d = %d, W = %d, up to %ld shots of %d rounds, seed %llu, %d threads\n",
              o.data_ppm, o.measurement_ppm, d, 2 * d, o.shots, d + 1,
              static_cast<unsigned long long>(o.seed), o.threads);
  std::printf("weights: unweighted 0x%08x, derived 0x%08x\n", weights_word({kUnitWeights, kUnitWeights}),
              weights_word(derived));
  std::fflush(stdout);

  const PairRun run = run_pair(o, rates, unweighted, weighted, nullptr);
  const bool enough = report_pair(o, run,
                                  {{"unweighted", "weighted"},
                                   {"unweighted", "weighted"},
                                   "unweighted failures"},
                                  0);
  const bool apart = run.high[1] < run.low[0];
  std::printf("weighted below unweighted with the intervals apart: %s\n", apart ? "met" : "NOT met");
  return enough && apart ? 0 : 1;
}

// Correlation off against on. The export holds the shots of the counted
// blocks and their outcomes, for the harness to send some of them through
// the block.
int run_corr(const Options& o) {
  const int d = o.distance;
  NoiseRates rates;
  std::string noise;
  char text[160];
  const double measurement = static_cast<double>(o.measurement_ppm) * 1e-6;
  if (o.noise == "depolarizing") {
    rates = NoiseRates::depolarizing(static_cast<double>(o.data_ppm) * 1e-6, measurement);
    std::snprintf(text, sizeof text, "depolarizing %ld ppm (X, Y and Z %.0f ppm each)", o.data_ppm,
                  o.data_ppm / 3.0);
  } else if (o.noise == "independent") {
    rates = NoiseRates::phenomenological(static_cast<double>(o.data_ppm) * 1e-6, measurement);
    std::snprintf(text, sizeof text, "independent X and Z flips of %ld ppm each", o.data_ppm);
  } else if (o.noise == "pauli") {
    rates = NoiseRates::pauli(o.pauli_ppm[0] * 1e-6, o.pauli_ppm[1] * 1e-6, o.pauli_ppm[2] * 1e-6,
                              measurement);
    std::snprintf(text, sizeof text, "Pauli X %ld, Y %ld, Z %ld ppm", o.pauli_ppm[0],
                  o.pauli_ppm[1], o.pauli_ppm[2]);
  } else {
    usage();
  }
  noise = text;
  Config off;
  off.distance = d;
  off.window = 2 * d;
  off.basis = Basis::Both;
  off.weights = weights_of_word(o.weights);
  Config on = off;
  on.correlation = true;
  const std::string fault = on.check();
  if (!fault.empty()) throw ModelError("corr: " + fault);
  std::printf("accuracy-corr: %s, measurement errors %ld ppm, each basis sees data flips of "
              "%.0f ppm (Z part) and %.0f ppm (X part)\n",
              noise.c_str(), o.measurement_ppm, rates.p[0][kClassNWSE] * 1e6,
              rates.p[1][kClassNWSE] * 1e6);
  std::printf("d = %d, W = %d, basis both, weights 0x%08x, up to %ld shots of %d rounds, seed %llu, "
              "%d threads\n",
              d, 2 * d, o.weights, o.shots, d + 1, static_cast<unsigned long long>(o.seed),
              o.threads);
  std::fflush(stdout);

  auto bits = [](const std::vector<uint8_t>& flags) {
    std::string out;
    for (uint8_t flag : flags) out += flag ? '1' : '0';
    return out;
  };
  ShotLog shot_log;
  if (!o.export_path.empty()) {
    shot_log = [&](long shot, const std::vector<RoundInput>& rounds, const int outcome[2]) {
      std::string out = "shot " + std::to_string(shot) + "\n";
      for (const RoundInput& round : rounds) {
        out += "round " + bits(round.x) + " " + bits(round.z) + "\n";
      }
      out += "failed " + std::to_string(outcome[0]) + " " + std::to_string(outcome[1]) + "\n";
      return out;
    };
  }
  const PairRun run = run_pair(o, rates, off, on, shot_log);
  const PairCounts& total = run.total;

  if (shot_log) {
    std::ofstream out(o.export_path);
    out << "# kuf_model_run corr: d " << d << ", " << noise << ", measurement " << o.measurement_ppm
        << " ppm, seed " << o.seed << ", blocks of " << o.block << "\n"
        << "# per shot: rounds of raw X and Z stabilizers in packet order, the last one final,\n"
        << "# then the failures without and with correlation (bit 0 X basis, bit 1 Z basis)\n";
    for (const PairCounts& counts : run.blocks) out << counts.log;
    if (!out) throw ModelError("cannot write " + o.export_path);
    std::printf("exported %ld shots to %s\n", total.shots, o.export_path.c_str());
  }

  const bool enough = report_pair(o, run,
                                  {{"correlation off", "correlation on"},
                                   {"without correlation", "with it"},
                                   "failures without correlation"},
                                  0);
  const bool below = run.high[1] < run.low[0];
  const bool above = run.low[1] > run.high[0];
  const char* outcome = below ? "below, intervals apart"
                              : above ? "above, intervals apart" : "intervals overlap";
  if (o.target) {
    std::printf("correlation on below off with the intervals apart: %s (%s)\n",
                below ? "met" : "NOT met", outcome);
    return enough && below ? 0 : 1;
  }
  std::printf("correlation on against off: %s (reported, no target)\n", outcome);
  return enough ? 0 : 1;
}

std::string bit_text(const std::vector<uint8_t>& flags) {
  std::string out;
  for (uint8_t flag : flags) out += flag ? '1' : '0';
  return out;
}

// LEAK off against LEAK on over the same physical errors, at distances 5
// and 9 unless one is given
int run_leak(const Options& o) {
  const double p = o.p < 0 ? 0.005 : o.p;
  NoiseRates rates = NoiseRates::phenomenological(p, p);
  rates.leak = o.leak;
  const std::vector<int> distances = o.distance_given ? std::vector<int>{o.distance}
                                                      : std::vector<int>{5, 9};
  if (!o.export_path.empty() && distances.size() != 1) {
    throw ModelError("leak: --export needs one --distance");
  }
  std::printf("accuracy-leak: phenomenological p = %.4f (data and measurement), leakage p_L = "
              "%.4f (data and measure qubits), W = 2d, basis both, every weight 2, seed %llu, "
              "%d threads\n",
              p, o.leak, static_cast<unsigned long long>(o.seed), o.threads);
  std::fflush(stdout);

  bool met = true;
  std::vector<double> rate_on;
  std::vector<std::array<double, 2>> interval_on;
  for (int d : distances) {
    Options run_options = o;
    run_options.distance = d;
    Config off;
    off.distance = d;
    off.window = 2 * d;
    off.basis = Basis::Both;
    Config on = off;
    on.leak = true;

    // Export: per shot a "shot N" line, one "round" line per round with the
    // raw X and Z stabilizers, the data-qubit flags and the X and Z
    // measure-qubit flags (packet order, 0 or 1 per bit, the last round
    // final), then "failed OFF ON" with the failures of LEAK off and on
    // (bit 0 X basis, bit 1 Z basis)
    ShotLog shot_log;
    if (!o.export_path.empty()) {
      shot_log = [](long shot, const std::vector<RoundInput>& rounds, const int outcome[2]) {
        std::string out = "shot " + std::to_string(shot) + "\n";
        for (const RoundInput& round : rounds) {
          out += "round " + bit_text(round.x) + " " + bit_text(round.z) + " " +
                 bit_text(round.leak_data) + " " + bit_text(round.leak_meas_x) + " " +
                 bit_text(round.leak_meas_z) + "\n";
        }
        out += "failed " + std::to_string(outcome[0]) + " " + std::to_string(outcome[1]) + "\n";
        return out;
      };
    }
    const PairRun run = run_pair(run_options, rates, off, on, shot_log, 1);
    const PairCounts& total = run.total;
    if (shot_log) {
      std::ofstream out(o.export_path);
      out << "# kuf_model_run leak: d " << d << ", p " << p << ", p_L " << o.leak << ", seed "
          << o.seed << ", blocks of " << o.block << "\n"
          << "# per shot: round lines of raw X, raw Z, data-qubit flags, X and Z measure-qubit\n"
          << "# flags in packet order, the last one final; then the failures with LEAK off and\n"
          << "# on (bit 0 X basis, bit 1 Z basis)\n";
      for (const PairCounts& counts : run.blocks) out << counts.log;
      if (!out) throw ModelError("cannot write " + o.export_path);
      std::printf("exported %ld shots to %s\n", total.shots, o.export_path.c_str());
    }

    std::printf("d = %d, W = %d, up to %ld shots of %d rounds\n", d, 2 * d, o.shots, d + 1);
    const bool enough = report_pair(o, run,
                                    {{"LEAK off", "LEAK on"},
                                     {"with LEAK off", "with LEAK on"},
                                     "failures with LEAK on"},
                                    1);
    const bool below = run.high[1] < run.low[0];
    if (o.target) {
      std::printf("d = %d: LEAK on below LEAK off with the intervals apart: %s\n", d,
                  below ? "met" : "NOT met");
      met = met && below;
    } else {
      std::printf("d = %d: LEAK on against LEAK off: %s (reported, no target)\n", d,
                  below ? "below, intervals apart" : "intervals not apart");
    }
    met = met && enough;
    rate_on.push_back(static_cast<double>(total.fail[1]) / static_cast<double>(total.shots));
    interval_on.push_back({run.low[1], run.high[1]});
    std::fflush(stdout);
  }
  if (distances.size() == 2) {
    const bool lower = rate_on[1] < rate_on[0];
    const bool apart = interval_on[1][1] < interval_on[0][0];
    std::printf("LEAK on, d = 9 below d = 5: %s (%s)\n", lower ? "met" : "NOT met",
                apart ? "intervals apart" : "intervals overlap");
    met = met && (lower || !o.target);
  }
  return met ? 0 : 1;
}

// Decode cycles of one basis window under the weighted tile. Every phase
// lasts the completion rule of the sequencer plus a tail that the array
// testbench measured on its 10 x 4 x 12 build. The peeling engine's figures
// come from its own testbench at the full-size access round trip (10) and
// min-tree depth (4).
struct CostModel {
  int cmd, pipe, cpl;

  int completion() const { return cmd + pipe + cpl + std::max(cpl, 2); }

  // Tails past the completion rule
  static double merge_tail(const WindowDecoder::PhaseCost& c, int grown) {
    return 1.3 + 1.5 * c.hops + 10.2 * c.max_tile_work + c.tokens + 3.9 * grown;
  }
  static int odd_tail(const WindowDecoder::PhaseCost& c) {
    return 1 + 5 * c.hops + 2 * c.max_tile_work;
  }
  static int grow_tail(const WindowDecoder::PhaseCost& c) { return 1 + 2 * c.max_tile_work; }
  static double peel_engine(const WindowResult& r) {
    return 21 + 11 * r.clusters + 9.1 * r.peel_entries;
  }

  int decode(const WindowDecoder& w, bool erasure) const {
    double cycles = cmd + w.spec().layers * (erasure ? 4 : 2);

    // Odd vertex-layers of the busiest tile in the last GROW, all of which
    // send on every neighbour port in the MERGE that follows
    int grown = 0;
    for (const auto& c : w.costs()) {
      switch (c.phase) {
        case Phase::Load:
          break;
        case Phase::Merge:
          cycles += completion() + merge_tail(c, grown);
          break;
        case Phase::Odd:
          cycles += completion() + odd_tail(c);
          break;
        case Phase::Grow:
          cycles += completion() + grow_tail(c);
          grown = c.max_tile_work;
          break;
      }
    }

    // PEEL command, then the peeling engine
    cycles += completion() + peel_engine(w.result());
    return static_cast<int>(std::lround(cycles));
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
  const CostModel cost{depth, defines.integer("KUF_TILE_PIPE_DEPTH"), depth};
  const double p = o.p < 0 ? 0.001 : o.p;
  Config config;
  config.distance = o.distance;
  config.window = 2 * o.distance;
  config.streams = o.streams;
  config.basis = Basis::Both;
  config.weights = weights_of_word(o.weights);
  const std::string fault = config.check();
  if (!fault.empty()) throw ModelError("estimate: " + fault);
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
  std::printf("estimate: d=%d W=%d streams=%d p=%.4f rounds=%ld seed=%llu weights=0x%08x\n",
              o.distance, config.window, o.streams, p, o.total_rounds,
              static_cast<unsigned long long>(o.seed), o.weights);
  std::printf("cost model of the weighted RTL: completion rule %d cycles per phase\n",
              cost.completion());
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
    if (o.mode == "weights") return run_weights(o);
    if (o.mode == "corr") return run_corr(o);
    if (o.mode == "leak") return run_leak(o);
  } catch (const ModelError& e) {
    std::fprintf(stderr, "model error: %s\n", e.what());
    return 1;
  }
  usage();
}
