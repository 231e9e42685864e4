// Unit tests of the reference model
#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include <unistd.h>

#include "kuf_model.h"
#include "kuf_noise.h"
#include "kuf_regs.h"

using namespace kuf;

namespace {

int failures = 0;
int checks = 0;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    ++checks;                                             \
    if (!(cond)) {                                        \
      ++failures;                                         \
      std::printf("FAIL %s:%d: %s: ", __FILE__, __LINE__, #cond); \
      std::printf(__VA_ARGS__);                           \
      std::printf("\n");                                  \
    }                                                     \
  } while (0)

WindowSpec layered(int distance, int layers, int commit_layers, bool final) {
  WindowSpec spec;
  spec.distance = distance;
  spec.layers = layers;
  spec.commit_layers = commit_layers;
  spec.final = final;
  spec.defects.assign(layers, TileBits());
  return spec;
}

WindowSpec single_layer(int distance, std::vector<int> defect_tiles) {
  WindowSpec spec = layered(distance, 1, 1, true);
  spec.code_capacity = true;
  for (int t : defect_tiles) spec.defects[0].set(t);
  return spec;
}

std::vector<int> mask_positions(const DataBits& mask) {
  std::vector<int> out;
  for (int p = 0; p < kDataBits; ++p) {
    if (mask[p]) out.push_back(p);
  }
  return out;
}

std::string positions_text(const std::vector<int>& positions) {
  std::string text;
  for (int p : positions) {
    text += "(" + std::to_string(p / kDataCols) + "," + std::to_string(p % kDataCols) + ") ";
  }
  return text;
}

// Syndrome of data errors given as array positions, in tile order
TileBits syndrome_of(const Geometry& geometry, const DataBits& errors) {
  TileBits s;
  for (int p = 0; p < kDataBits; ++p) {
    if (!errors[p]) continue;
    for (int t : geometry.tiles_of_position(p)) s.flip(t);
  }
  return s;
}

void test_geometry() {
  for (int d = kDistanceMin; d <= kDistanceMax; d += 2) {
    Geometry g(d);
    CHECK(g.code_tiles() == (d * d - 1) / 2, "d=%d", d);
    int boundary_ports = 0;
    for (int t = 0; t < kTiles; ++t) {
      if (!g.in_code(t)) continue;
      for (int p = 0; p < kLinks; ++p) {
        if (g.role(t, p) == kRoleNeighbour) {
          const int u = g.neighbour(t, p);
          CHECK(g.in_code(u) && g.neighbour(u, 3 - p) == t, "d=%d t=%d p=%d", d, t, p);
          CHECK(g.data_position(u, 3 - p) == g.data_position(t, p), "d=%d t=%d p=%d", d, t, p);
        }
        if (g.role(t, p) == kRoleBoundary) {
          ++boundary_ports;
          const int b = g.data_position(t, p) % kDataCols;
          CHECK(b == 0 || b == d - 1, "X-graph boundary qubit off the side, d=%d t=%d", d, t);
        }
      }
    }
    CHECK(boundary_ports == 2 * d, "d=%d boundary ports %d", d, boundary_ports);
    for (int a = 0; a < kDataRows; ++a) {
      for (int b = 0; b < kDataCols; ++b) {
        const size_t n = g.tiles_of_position(a * kDataCols + b).size();
        if (a < d && b < d) {
          CHECK(n == 1 || n == 2, "d=%d qubit (%d,%d) in %zu stabilizers", d, a, b, n);
        } else {
          CHECK(n == 0, "d=%d qubit (%d,%d) outside the code", d, a, b);
        }
      }
    }
    for (int r = 0; r < d; ++r) {
      for (int c = 0; c < d; ++c) {
        for (Basis basis : {Basis::X, Basis::Z}) {
          const int p = g.array_position(basis, r, c);
          CHECK(g.physical_index(basis, p / kDataCols, p % kDataCols) == r * d + c, "d=%d", d);
        }
      }
    }
    int previous = -1;
    for (int i = 0; i < g.code_tiles(); ++i) {
      CHECK(g.tile_of_index(i) > previous && g.index_of_tile(g.tile_of_index(i)) == i, "order");
      previous = g.tile_of_index(i);
    }
  }

  // The d = 3 graph worked by hand
  Geometry g(3);
  CHECK(g.role(0, kPortSW) == kRoleNeighbour && g.neighbour(0, kPortSW) == 8, "tile 0 SW");
  CHECK(g.role(0, kPortSE) == kRoleBoundary, "tile 0 SE");
  CHECK(g.role(0, kPortNW) == kRoleOff && g.role(0, kPortNE) == kRoleOff, "tile 0 top");
  CHECK(g.role(8, kPortNW) == kRoleBoundary && g.role(8, kPortSW) == kRoleBoundary, "tile 8");
  CHECK(g.neighbour(8, kPortSE) == 16 && g.neighbour(16, kPortSW) == 24, "tiles 8, 16");
  CHECK(g.role(24, kPortSW) == kRoleOff && g.role(24, kPortNW) == kRoleBoundary, "tile 24");
}

void expect_mask(const char* name, const WindowSpec& spec, int steps,
                 std::vector<std::vector<int>> masks, std::vector<PeelEdge> edges) {
  WindowDecoder decoder(spec);
  try {
    decoder.run();
  } catch (const ModelError& e) {
    CHECK(false, "%s: %s", name, e.what());
    return;
  }
  CHECK(decoder.result().growth_steps == steps, "%s: steps %d, expected %d", name,
        decoder.result().growth_steps, steps);
  for (size_t l = 0; l < masks.size(); ++l) {
    std::vector<int> expected;
    for (size_t i = 0; i < masks[l].size(); i += 2) {
      expected.push_back(masks[l][i] * kDataCols + masks[l][i + 1]);
    }
    const std::vector<int> seen = mask_positions(decoder.result().masks[l]);
    CHECK(seen == expected, "%s: layer %zu mask %s, expected %s", name, l,
          positions_text(seen).c_str(), positions_text(expected).c_str());
  }
  CHECK(decoder.edges() == edges, "%s: %zu edges emitted", name, decoder.edges().size());
}

void test_hand_cases() {
  // A pair across qubit (1, 1)
  expect_mask("pair", single_layer(3, {8, 16}), 1, {{1, 1}}, {{0, 16, kPortNW}});

  // Two defects with one vertex between them meet in the second step
  expect_mask("two apart", single_layer(5, {0, 16}), 2, {{0, 1, 1, 1}},
              {{0, 16, kPortNW}, {0, 8, kPortNE}});

  // Lone defects next to each boundary of d = 3
  expect_mask("left boundary", single_layer(3, {8}), 2, {{0, 0}}, {{0, 8, kPortNW}});
  expect_mask("right boundary", single_layer(3, {0}), 2, {{0, 2}}, {{0, 0, kPortSE}});
  expect_mask("bottom left", single_layer(3, {24}), 2, {{2, 0}}, {{0, 24, kPortNW}});
  expect_mask("right of row 2", single_layer(3, {16}), 2, {{1, 2}}, {{0, 16, kPortNE}});

  // Every stabilizer fires
  expect_mask("all fire d3", single_layer(3, {0, 8, 16, 24}), 1, {{0, 1, 2, 1}},
              {{0, 24, kPortNE}, {0, 8, kPortNE}});

  // Erasure joins a pair without growth
  {
    WindowSpec spec = single_layer(3, {8, 16});
    spec.erasures.assign(1, DataBits());
    spec.erasures[0].set(1 * kDataCols + 1);
    expect_mask("erased pair", spec, 0, {{1, 1}}, {{0, 16, kPortNW}});
    WindowDecoder decoder(spec);
    decoder.load();
    const uint32_t w8 = decoder.word(0, 8);
    const uint32_t w16 = decoder.word(0, 16);
    CHECK(((w8 >> kWordFullLsb) & kWordFullMask) == (1u << kPortSE) &&
              ((w16 >> kWordFullLsb) & kWordFullMask) == (1u << kPortNW),
          "erased edge full at both ends %s / %s", word_to_string(w8).c_str(),
          word_to_string(w16).c_str());
    CHECK(((w8 >> kWordBusy) & 1) && ((w16 >> kWordBusy) & 1) &&
              !((decoder.word(0, 0) >> kWordBusy) & 1),
          "busy on erasure");
    CHECK(((w8 >> kWordParity) & 1) && ((w8 >> kWordDefect) & 1), "parity from defect");
    CHECK((w8 & kWordRootMask) == 9 && ((w8 >> kWordGrowthLsb) & kWordGrowthMask) == 0,
          "root of tile 8 is its ID, g is 0");
  }
  {
    WindowSpec spec = single_layer(3, {8});
    spec.erasures.assign(1, DataBits());
    spec.erasures[0].set(1 * kDataCols + 0);
    expect_mask("erased boundary", spec, 0, {{1, 0}}, {{0, 8, kPortSW}});
  }

  // Measurement error across the commit line: write-back, no data correction
  {
    WindowSpec spec = layered(5, 4, 2, false);
    spec.defects[1].set(17);
    spec.defects[2].set(17);
    expect_mask("commit line", spec, 1, {{}, {}}, {{2, 17, kPortDown}});
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().writeback.count() == 1 && decoder.result().writeback[17],
          "write-back of tile 17");
  }

  // The same pair one layer further up is discarded with the buffer region
  {
    WindowSpec spec = layered(5, 4, 2, false);
    spec.defects[2].set(17);
    spec.defects[3].set(17);
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().clusters == 0 && decoder.result().writeback.none(),
          "buffer-region cluster is not peeled");
  }

  // A lone defect in the newest layer reaches the open time boundary
  {
    WindowSpec spec = layered(5, 2, 1, false);
    spec.defects[1].set(17);
    WindowDecoder decoder(spec);
    decoder.run();
    const uint32_t w = decoder.word(1, 17);
    CHECK((w & kWordRootMask) == 0 && ((w >> (kWordFullLsb + kPortUp)) & 1),
          "open time boundary: %s", word_to_string(w).c_str());
    CHECK(decoder.result().growth_steps == 2, "steps %d", decoder.result().growth_steps);
  }

  // Phase states of the lone left-boundary defect
  {
    WindowDecoder decoder(single_layer(3, {8}));
    decoder.run();
    const auto& phases = decoder.phases();
    const char* expected = "LOAD MERGE ODD GROW MERGE ODD GROW MERGE ";
    std::string seen;
    for (const auto& state : phases) seen += std::string(phase_name(state.phase)) + " ";
    CHECK(seen == expected, "phase order %s", seen.c_str());
    if (phases.size() == 8) {
      auto full = [](uint32_t word) { return (word >> kWordFullLsb) & kWordFullMask; };
      auto growth = [](uint32_t word) { return (word >> kWordGrowthLsb) & kWordGrowthMask; };
      const uint32_t grow1 = phases[3].words[8];
      CHECK(growth(grow1) == 1 && full(grow1) == 0, "after first GROW: %s",
            word_to_string(grow1).c_str());
      CHECK(((grow1 >> kWordParity) & 1), "root keeps parity after GROW");
      CHECK(!full(phases[3].words[0]) && !growth(phases[3].words[0]),
            "tile 0 untouched after step 1");
      CHECK(((grow1 >> kWordBusy) & 1) && !((phases[3].words[0] >> kWordBusy) & 1) &&
                !((phases[3].words[16] >> kWordBusy) & 1) &&
                !((phases[3].words[24] >> kWordBusy) & 1),
            "busy on the odd vertex alone after GROW");
      CHECK(!((phases[1].words[8] >> kWordBusy) & 1), "busy clear after MERGE");
      const uint32_t grow2 = phases[6].words[8];
      CHECK(growth(grow2) == 2 && full(grow2) == ((1u << kPortNW) | (1u << kPortSW)),
            "boundary edges full in the second GROW, neighbour edges wait: %s",
            word_to_string(grow2).c_str());
      CHECK(!full(phases[6].words[0]), "tile 0 unchanged by GROW");
      const uint32_t merged8 = phases[7].words[8];
      CHECK(full(merged8) == 0xf, "every spatial edge of tile 8 full after MERGE: %s",
            word_to_string(merged8).c_str());
      CHECK(full(phases[7].words[0]) == (1u << kPortSW), "tile 0 sets its end in MERGE");
      const uint32_t merged = phases[7].words[16];
      CHECK((merged & kWordRootMask) == 0, "tile 16 joins the boundary cluster");
      const uint32_t odd = phases[2].words[8];
      CHECK(((odd >> kWordParity) & 1), "odd flag after ODD");
    }
  }
}

// Random window from sampled data, measurement and erasure errors
WindowSpec random_window(std::mt19937_64& rng, int distance, int window, bool code_capacity,
                         bool erasure) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  WindowSpec spec;
  spec.distance = distance;
  spec.code_capacity = code_capacity;
  const int layers = 1 + static_cast<int>(rng() % window);
  spec.layers = layers;
  spec.final = layers < 2 || unit(rng) < 0.3;
  spec.commit_layers = spec.final ? layers : 1 + static_cast<int>(rng() % (layers - 1));
  const Geometry geometry(distance);
  const double p = unit(rng) < 0.2 ? 0.3 * unit(rng) : 0.05 * unit(rng);
  const double q = code_capacity ? 0.0 : p;
  const double e = erasure ? 0.1 * unit(rng) : 0.0;
  spec.defects.assign(layers, TileBits());
  if (erasure) spec.erasures.assign(layers, DataBits());
  DataBits errors;
  TileBits previous_measured;
  for (int l = 0; l < layers; ++l) {
    if (code_capacity) errors.reset();
    for (int a = 0; a < distance; ++a) {
      for (int b = 0; b < distance; ++b) {
        const int position = a * kDataCols + b;
        if (unit(rng) < p) errors.flip(position);
        if (erasure && unit(rng) < e) {
          spec.erasures[l].set(position);
          if (unit(rng) < 0.5) errors.flip(position);
        }
      }
    }
    TileBits measured = syndrome_of(geometry, errors);
    for (int t = 0; t < kTiles; ++t) {
      if (geometry.in_code(t) && unit(rng) < q) measured.flip(t);
    }
    spec.defects[l] = code_capacity ? measured : (measured ^ previous_measured);
    previous_measured = measured;
  }
  return spec;
}

void test_random_windows() {
  std::mt19937_64 rng(0x4b554631);
  int windows = 0;
  for (int distance = kDistanceMin; distance <= kDistanceMax; distance += 2) {
    for (int window = kWindowMin; window <= kWindowMax; window += 2) {
      for (int mode = 0; mode < 4; ++mode) {
        const bool code_capacity = mode & 1;
        const bool erasure = mode & 2;
        const int repeats = distance <= 9 ? 8 : 4;
        for (int i = 0; i < repeats; ++i) {
          const WindowSpec spec = random_window(rng, distance, window, code_capacity, erasure);
          WindowDecoder decoder(spec, false);
          try {
            decoder.run();
          } catch (const ModelError& e) {
            CHECK(false, "random window d=%d W=%d mode=%d i=%d: %s", distance, window, mode, i,
                  e.what());
          }
          ++windows;
        }
      }
    }
  }
  std::printf("random windows: %d decoded with invariants checked\n", windows);
}

RoundInput zero_round(int distance, bool erasure, bool final) {
  RoundInput round;
  round.x.assign((distance * distance - 1) / 2, 0);
  round.z.assign((distance * distance - 1) / 2, 0);
  if (erasure) round.erasure.assign(distance * distance, 0);
  round.final = final;
  return round;
}

void test_streams() {
  // Quiet run: every round and basis committed once, all masks zero
  {
    Config config;
    config.distance = 5;
    config.window = 6;
    Model model(config);
    const int rounds = 20;
    for (int r = 0; r < rounds; ++r) model.push_round(0, zero_round(5, false, r == rounds - 1));
    Record rec;
    int seen[2] = {0, 0};
    uint32_t next[2] = {0, 0};
    while (model.pop_record(0, rec)) {
      const int b = rec.basis == Basis::Z ? 1 : 0;
      CHECK(rec.seq == next[b], "round order: seq %u, expected %u", rec.seq, next[b]);
      next[b] = rec.seq + 1;
      ++seen[b];
      int ones = 0;
      for (uint8_t m : rec.mask) ones += m;
      CHECK(ones == 0 && !rec.flip && !rec.observable, "quiet record not zero");
    }
    CHECK(seen[0] == rounds && seen[1] == rounds, "records %d/%d of %d", seen[0], seen[1], rounds);
  }

  // Noisy runs: at the end of a run the frame's syndrome equals the last raw round
  std::mt19937_64 rng(7);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int trial = 0; trial < 200; ++trial) {
    Config config;
    config.distance = 3 + 2 * static_cast<int>(rng() % 7);
    config.window = 2 + 2 * static_cast<int>(rng() % 17);
    config.code_capacity = (trial % 5) == 4;
    config.erasure = (trial % 3) == 2;
    Model model(config);
    const int d = config.distance;
    const Geometry geometry(d);
    const int rounds = 1 + static_cast<int>(rng() % 50);
    std::vector<uint8_t> errors[2];
    errors[0].assign(d * d, 0);
    errors[1].assign(d * d, 0);
    const double p = 0.02;
    std::vector<uint8_t> last_raw[2];
    for (int r = 0; r < rounds; ++r) {
      const bool final = r == rounds - 1;
      RoundInput round = zero_round(d, config.erasure, final);
      for (int b = 0; b < 2; ++b) {
        for (int q = 0; q < d * d; ++q) {
          if (unit(rng) < p) errors[b][q] ^= 1;
        }
      }
      if (config.erasure) {
        for (int q = 0; q < d * d; ++q) {
          if (unit(rng) < 0.03) {
            round.erasure[q] = 1;
            if (unit(rng) < 0.5) errors[0][q] ^= 1;
            if (unit(rng) < 0.5) errors[1][q] ^= 1;
          }
        }
      }
      // errors[0]: Z errors (seen by the X graph), errors[1]: X errors
      round.x = raw_syndrome(geometry, Basis::X, errors[0]);
      round.z = raw_syndrome(geometry, Basis::Z, errors[1]);
      last_raw[0] = round.x;
      last_raw[1] = round.z;
      if (!final && !config.code_capacity) {
        for (auto& bit : round.x) bit ^= unit(rng) < p;
        for (auto& bit : round.z) bit ^= unit(rng) < p;
      }
      round.cycle = static_cast<uint64_t>(r) * config.round_period;
      try {
        model.push_round(0, round);
      } catch (const ModelError& e) {
        CHECK(false, "trial %d round %d: %s", trial, r, e.what());
        break;
      }
    }
    const std::vector<uint8_t>& z_frame = model.frame(0, Basis::Z);
    const std::vector<uint8_t>& x_frame = model.frame(0, Basis::X);
    CHECK(raw_syndrome(geometry, Basis::X, z_frame) == last_raw[0],
          "trial %d: Z frame syndrome differs from the last round", trial);
    CHECK(raw_syndrome(geometry, Basis::Z, x_frame) == last_raw[1],
          "trial %d: X frame syndrome differs from the last round", trial);
    int committed = 0;
    Record rec;
    while (model.pop_record(0, rec)) ++committed;
    CHECK(committed == 2 * rounds, "trial %d: %d records for %d rounds", trial, committed, rounds);
  }

  // Stagger and window shapes with four streams at distance 9
  {
    Config config;
    config.distance = 9;
    config.window = 18;
    config.streams = 4;
    config.basis = Basis::X;
    Model model(config);
    for (int r = 0; r < 60; ++r) {
      for (int s = 0; s < 4; ++s) {
        RoundInput round = zero_round(9, false, false);
        round.cycle = static_cast<uint64_t>(r) * 575 + 100;
        model.push_round(s, round);
      }
    }
    const int expected_k[4] = {0, 9 - 2, 9 - 4, 9 - 6};
    for (int s = 0; s < 4; ++s) {
      CHECK(model.stagger(s) == expected_k[s], "stream %d stagger %d, expected %d", s,
            model.stagger(s), expected_k[s]);
    }
    for (const WindowStats& w : model.window_stats()) {
      const int k = expected_k[w.stream];
      if (w.first_of_run) {
        CHECK(w.layers == 18 - k && w.commit_layers == 9 - k, "first window of stream %d",
              w.stream);
      } else {
        CHECK(w.layers == 18 && w.commit_layers == 9, "window of stream %d", w.stream);
        CHECK((w.first_seq + k) % 9 == 0, "stream %d window at %u", w.stream, w.first_seq);
      }
    }
  }

  // Window extents of a run of eleven rounds with W = 6
  {
    Config config;
    config.distance = 3;
    config.window = 6;
    config.basis = Basis::X;
    Model model(config);
    for (int r = 0; r <= 10; ++r) model.push_round(0, zero_round(3, false, r == 10));
    const auto& stats = model.window_stats();
    const int expected[3][4] = {{0, 6, 3, 0}, {3, 6, 3, 0}, {6, 5, 5, 1}};
    CHECK(stats.size() == 3, "%zu windows", stats.size());
    for (size_t i = 0; i < stats.size() && i < 3; ++i) {
      CHECK(static_cast<int>(stats[i].first_seq) == expected[i][0] &&
                stats[i].layers == expected[i][1] && stats[i].commit_layers == expected[i][2] &&
                stats[i].final == (expected[i][3] != 0),
            "window %zu: first %u layers %d commit %d final %d", i, stats[i].first_seq,
            stats[i].layers, stats[i].commit_layers, stats[i].final);
    }
  }

  // Round timer phase with a late start
  {
    Config config;
    config.distance = 9;
    config.window = 18;
    config.streams = 2;
    config.basis = Basis::X;
    Model model(config);
    RoundInput round = zero_round(9, false, false);
    round.cycle = 575 * 12 + 3;
    model.push_round(1, round);
    CHECK(model.round_phase() == 3, "g %d after 12 periods", model.round_phase());
    CHECK(model.stagger(1) == 1, "stagger %d, expected (3 - 2) mod 9", model.stagger(1));
  }

  // A dropped final packet ends the run on the newest buffered round
  {
    Config config;
    config.distance = 3;
    config.window = 4;
    Model model(config);
    for (int r = 0; r < 5; ++r) model.push_round(0, zero_round(3, false, false));
    model.drop_round(0, DropCause::Overflow, true);
    const auto& stats = model.window_stats();
    CHECK(!stats.empty() && stats.back().final, "final window after a dropped final");
    int committed = 0;
    Record rec;
    while (model.pop_record(0, rec)) {
      if (rec.basis == Basis::X) ++committed;
    }
    CHECK(committed == 5, "%d rounds committed of 5", committed);
    CHECK(model.dropped(DropCause::Overflow) == 1, "overflow count");
    model.push_round(0, zero_round(3, false, true));
    CHECK(model.window_stats().back().first_of_run, "new run after the dropped final");
  }

  // Configuration checks and the pending format change
  {
    Model model;
    Config bad;
    bad.distance = 4;
    CHECK(model.write_config(bad) == WriteResult::BadConfig, "even distance refused");
    bad.distance = 11;
    bad.streams = 2;
    CHECK(model.write_config(bad) == WriteResult::BadConfig, "two streams at 11 refused");
    bad.streams = 1;
    bad.window = 36;
    CHECK(model.write_config(bad) == WriteResult::BadConfig, "window 36 refused");
    bad.window = 0;
    CHECK(model.write_config(bad) == WriteResult::BadConfig, "window 0 refused");
    Config next;
    next.distance = 5;
    next.window = 10;
    CHECK(model.write_config(next) == WriteResult::Accepted && model.format_pending(),
          "format change pending");
    model.push_round(0, zero_round(5, false, false));
    CHECK(!model.format_pending() && model.config().distance == 5, "applied at the first packet");
    Config larger = next;
    larger.distance = 7;
    model.write_config(larger);
    CHECK(model.format_pending(), "pending while the run is open");
    model.push_round(0, zero_round(5, false, true));
    CHECK(model.config().distance == 5, "run finishes at the old distance");
    model.push_round(0, zero_round(7, false, true));
    CHECK(model.config().distance == 7, "new distance after the final round");
  }

  // First commit of a run restarts the frames
  {
    Config config;
    config.distance = 3;
    config.window = 2;
    config.basis = Basis::X;
    Model model(config);
    const Geometry geometry(3);
    std::vector<uint8_t> errors(9, 0);
    errors[0] = 1;
    RoundInput round = zero_round(3, false, true);
    round.x = raw_syndrome(geometry, Basis::X, errors);
    model.push_round(0, round);
    CHECK(model.frame(0, Basis::Z)[0] == 1 && model.observable(0, Basis::X), "frame after run 1");
    model.push_round(0, zero_round(3, false, true));
    CHECK(model.frame(0, Basis::Z)[0] == 0 && !model.observable(0, Basis::X),
          "frame restarted by run 2");
  }
}

// Results for one distance and window do not depend on the built size
void test_build_sizes() {
  const BuildSize builds[3] = {BuildSize(), BuildSize{9, 18}, BuildSize{5, 10}};
  std::mt19937_64 rng(0x6275696c64);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int compared = 0;
  int marked = 0;
  for (int trial = 0; trial < 120; ++trial) {
    Config config;
    config.distance = (trial % 2) == 0 ? 3 : 5;
    config.window = 2 + 2 * static_cast<int>(rng() % 5);
    config.code_capacity = (trial % 5) == 4;
    config.erasure = (trial % 3) == 2;
    config.streams = 1 + static_cast<int>(trial % 3);
    config.basis = static_cast<Basis>(trial % 3);
    std::vector<Model> models;
    for (const BuildSize& build : builds) {
      Config sized = config;
      sized.build = build;
      models.emplace_back(sized);
    }
    const int d = config.distance;
    const Geometry geometry(d);
    std::vector<uint8_t> errors[2];
    for (int stream = 0; stream < config.streams; ++stream) {
      const int rounds = 1 + static_cast<int>(rng() % 30);
      errors[0].assign(d * d, 0);
      errors[1].assign(d * d, 0);
      for (int r = 0; r < rounds; ++r) {
        RoundInput round = zero_round(d, config.erasure, r == rounds - 1);
        for (int b = 0; b < 2; ++b) {
          for (int q = 0; q < d * d; ++q) {
            if (unit(rng) < 0.04) errors[b][q] ^= 1;
          }
        }
        if (config.erasure) {
          for (int q = 0; q < d * d; ++q) round.erasure[q] = unit(rng) < 0.05;
        }
        round.x = raw_syndrome(geometry, Basis::X, errors[0]);
        round.z = raw_syndrome(geometry, Basis::Z, errors[1]);
        for (Model& model : models) model.push_round(stream, round);
      }
    }
    for (int stream = 0; stream < config.streams; ++stream) {
      Record first;
      while (models[0].pop_record(stream, first)) {
        for (size_t m = 1; m < models.size(); ++m) {
          Record other;
          const bool popped = models[m].pop_record(stream, other);
          CHECK(popped && other.seq == first.seq && other.basis == first.basis &&
                    other.mask == first.mask && other.flip == first.flip &&
                    other.observable == first.observable,
                "trial %d stream %d seq %u: build %d/%d differs from the full build", trial,
                stream, first.seq, builds[m].max_distance, builds[m].max_window);
        }
        ++compared;
        for (uint8_t bit : first.mask) marked += bit;
      }
      for (size_t m = 1; m < models.size(); ++m) {
        CHECK(models[m].pending_records(stream) == 0, "trial %d: extra records in build %d",
              trial, builds[m].max_distance);
      }
    }
    for (size_t m = 1; m < models.size(); ++m) {
      const auto& a = models[0].window_stats();
      const auto& b = models[m].window_stats();
      bool same = a.size() == b.size();
      for (size_t w = 0; same && w < a.size(); ++w) {
        same = a[w].stream == b[w].stream && a[w].first_seq == b[w].first_seq &&
               a[w].layers == b[w].layers && a[w].commit_layers == b[w].commit_layers &&
               a[w].growth_steps == b[w].growth_steps && a[w].clusters == b[w].clusters &&
               a[w].peel_entries == b[w].peel_entries;
      }
      CHECK(same, "trial %d: window statistics of build %d differ", trial,
            builds[m].max_distance);
    }
  }
  CHECK(compared > 1000 && marked > 100, "too little compared: %d records, %d marked qubits",
        compared, marked);
  std::printf("build sizes: %d records equal at three built sizes, %d corrections\n", compared,
              marked);

  // Sets beyond the built size are refused and leave the configuration alone
  Model model(Config::reset_for(BuildSize{5, 10}));
  Config set = model.config();
  set.window = 8;
  CHECK(model.write_config(set) == WriteResult::Accepted, "window 8 taken by the 5/10 build");
  Config beyond = set;
  beyond.distance = 7;
  CHECK(model.write_config(beyond) == WriteResult::BadConfig, "distance 7 refused by the 5/10 build");
  beyond = set;
  beyond.window = 12;
  CHECK(model.write_config(beyond) == WriteResult::BadConfig, "window 12 refused by the 5/10 build");
  CHECK(model.config().window == 10 && model.written().window == 8 && model.pending() &&
            !model.format_pending(),
        "refused sets leave the configuration");
}

template <typename Lookup>
bool refuses(Lookup lookup) {
  try {
    lookup();
  } catch (const ModelError&) {
    return true;
  }
  return false;
}

Config set_of(int distance, int window, Basis basis, int streams) {
  Config config;
  config.distance = distance;
  config.window = window;
  config.basis = basis;
  config.streams = streams;
  return config;
}

// Pops records of a stream and sends them, up to the last-basis record of a round
int send_through(Model& model, int stream, uint32_t seq) {
  int sent = 0;
  Record record;
  while (model.pop_record(stream, record)) {
    model.record_sent(record);
    ++sent;
    if (record.seq == seq && record.last_basis) break;
  }
  return sent;
}

int windows_from(const Model& model, int stream, uint32_t first_seq, Basis basis) {
  int found = 0;
  for (const WindowStats& stat : model.window_stats()) {
    if (stat.stream == stream && stat.first_seq == first_seq && stat.basis == basis) ++found;
  }
  return found;
}

const WindowStats* window_at(const Model& model, int stream, uint32_t first_seq, Basis basis) {
  for (const WindowStats& stat : model.window_stats()) {
    if (stat.stream == stream && stat.first_seq == first_seq && stat.basis == basis) return &stat;
  }
  return nullptr;
}

void test_epochs() {
  // An in-place set opens at the next packet of any stream
  {
    Model model(set_of(9, 18, Basis::Both, 2));
    model.push_round(0, zero_round(9, false, false));
    Config narrow = set_of(9, 10, Basis::Both, 2);
    CHECK(model.write_config(narrow) == WriteResult::Accepted, "in-place set accepted");
    CHECK(model.pending() && !model.format_pending() && model.config().window == 18 &&
              model.written().window == 10,
          "in-place set pending, ACTIVE kept");
    const EpochRef opened = model.begin_packet();
    CHECK(opened->number == 1 && opened->config.window == 10 && !model.pending() &&
              model.config().window == 10,
          "next first beat opens epoch 1");
    model.push_round(1, zero_round(9, false, false), opened);
    CHECK(model.newest_round_epoch(1) == opened, "the packet carries the new epoch");
    CHECK(model.newest_round_epoch(0)->number == 0, "the earlier round keeps epoch 0");

    // A later set replaces the pending one, a set equal to ACTIVE cancels it
    Config wider = narrow;
    wider.window = 12;
    model.write_config(wider);
    wider.window = 14;
    model.write_config(wider);
    CHECK(model.pending() && model.written().window == 14 && model.next_packet_config().window == 14,
          "the second set replaces the first");
    CHECK(model.write_config(narrow) == WriteResult::Accepted && !model.pending() &&
              model.written().window == 10,
          "a set equal to ACTIVE cancels the pending set");
    model.push_round(0, zero_round(9, false, false));
    CHECK(model.newest()->number == 1, "a cancelled set opens nothing");

    // A write in the cycle of a first beat: the packet opens the set pending
    // before, and the write is checked against that epoch
    model.write_config(wider);
    const EpochRef same_cycle = model.begin_packet();
    CHECK(model.write_config(wider) == WriteResult::Accepted && !model.pending(),
          "the write equal to the epoch its cycle opened cancels nothing new");
    CHECK(same_cycle->config.window == 14, "the packet opens the set pending before the write");
    model.push_round(0, zero_round(9, false, false), same_cycle);
  }

  // A format set waits until every stream's last round was final
  {
    Model model(set_of(5, 10, Basis::Both, 2));
    model.push_round(0, zero_round(5, false, false));
    Config larger = set_of(7, 10, Basis::Both, 2);
    CHECK(model.write_config(larger) == WriteResult::Accepted && model.format_pending(),
          "format set pending");
    model.push_round(1, zero_round(5, false, true));
    model.drop_round(1, DropCause::Overflow, false);
    model.push_round(0, zero_round(5, false, true));
    CHECK(model.config().distance == 5 && model.next_packet_config().distance == 5,
          "a round dropped for overflow keeps stream 1 open");
    model.drop_round(1, DropCause::Framing, true);
    CHECK(model.config().distance == 5 && model.next_packet_config().distance == 7,
          "a framing drop with the final mark ends stream 1");
    model.push_round(0, zero_round(7, false, false));
    CHECK(model.config().distance == 7 && !model.pending(), "format switch at the next packet");
  }

  // Worked example of the interface: two streams at d = 9, W = 18
  {
    Model model(set_of(9, 18, Basis::Both, 2));
    for (int r = 0; r <= 20; ++r) {
      model.push_round(1, zero_round(9, false, false));
      if (r == 0) model.set_stagger(1, 0);
    }
    for (int r = 0; r <= 40; ++r) {
      model.push_round(0, zero_round(9, false, false));
      if (r == 0) model.set_stagger(0, 0);
    }
    CHECK(model.write_config(set_of(9, 10, Basis::Both, 2)) == WriteResult::Accepted,
          "W = 10 after round 40");
    for (int r = 41; r <= 44; ++r) model.push_round(0, zero_round(9, false, false));
    CHECK(model.newest_round_epoch(0)->number == 1, "rounds 41 to 44 carry epoch 1");
    CHECK(model.write_config(set_of(9, 10, Basis::X, 2)) == WriteResult::Accepted,
          "basis X after round 44");
    for (int r = 45; r <= 60; ++r) model.push_round(0, zero_round(9, false, false));
    CHECK(model.newest_round_epoch(0)->number == 2, "round 45 opens epoch 2");
    for (int r = 21; r <= 27; ++r) model.push_round(1, zero_round(9, false, r == 27));

    for (uint32_t first : {0u, 9u, 18u, 27u, 36u}) {
      const WindowStats* x = window_at(model, 0, first, Basis::X);
      const WindowStats* z = window_at(model, 0, first, Basis::Z);
      CHECK(x && z && x->layers == 18 && x->commit_layers == 9 && z->layers == 18,
            "stream 0 window at %u decoded under epoch 0", first);
    }
    const WindowStats* next = window_at(model, 0, 45, Basis::X);
    CHECK(next && next->layers == 10 && next->commit_layers == 5 &&
              windows_from(model, 0, 45, Basis::Z) == 0,
          "window at 45 decoded as W = 10 in the X basis");
    CHECK(window_at(model, 0, 50, Basis::X) && windows_from(model, 0, 50, Basis::Z) == 0,
          "window at 50 under epoch 2");
    int epoch1_first = 0;
    for (const WindowStats& stat : model.window_stats()) {
      if (stat.stream == 0 && stat.first_seq >= 41 && stat.first_seq <= 44) ++epoch1_first;
    }
    CHECK(epoch1_first == 0, "no window starts with a round of epoch 1");

    // Stream 1's rounds 21 to 27 carry epoch 2, but its windows start with epoch-0 rounds
    const WindowStats* last = window_at(model, 1, 18, Basis::Z);
    CHECK(last && last->final && last->layers == 10 && last->commit_layers == 10,
          "stream 1 ends with a final window of both bases under epoch 0");
    CHECK(window_at(model, 1, 9, Basis::Z) && window_at(model, 1, 9, Basis::Z)->layers == 18,
          "stream 1 window at 9 under epoch 0");

    // Records of epoch-1 rounds come from a W = 18 window in both bases
    int epoch1_records = 0;
    Record record;
    while (model.pop_record(0, record)) {
      if (record.seq >= 41 && record.seq <= 44) {
        ++epoch1_records;
        CHECK(record.epoch->number == 1, "record of round %u names epoch 1", record.seq);
      }
    }
    CHECK(epoch1_records == 8, "%d records of rounds 41 to 44, expected 8", epoch1_records);
  }

  // Refusal example of the interface: d = 17, W = 34, a new W after each packet
  {
    Model model;
    model.push_round(0, zero_round(17, false, false));
    model.set_stagger(0, 0);
    const int windows[4] = {32, 30, 28, 26};
    for (int n = 0; n < 3; ++n) {
      Config next = model.written();
      next.window = windows[n];
      CHECK(model.write_config(next) == WriteResult::Accepted, "write %d accepted", n + 1);
      model.push_round(0, zero_round(17, false, false));
      CHECK(model.newest()->number == static_cast<uint64_t>(n + 1), "packet %d opens epoch %d",
            n + 1, n + 1);
    }
    CHECK(model.epochs_in_use() == 4, "%d epochs in use, expected 4", model.epochs_in_use());
    Config fourth = model.written();
    fourth.window = windows[3];
    CHECK(model.needs_epoch(fourth), "W = 26 needs an entry");
    CHECK(model.write_config(fourth) == WriteResult::EpochFull, "the fourth write is refused");
    CHECK(model.written().window == 28 && model.config().window == 28 && !model.pending(),
          "the refused write changes nothing");
    Config same = model.config();
    CHECK(model.write_config(same) == WriteResult::Accepted && !model.pending(),
          "a set equal to ACTIVE needs no entry");
    Config format = same;
    format.distance = 15;
    CHECK(model.write_config(format) == WriteResult::Accepted && model.format_pending(),
          "a format change is never refused for a full table");
    CHECK(model.write_config(same) == WriteResult::Accepted && !model.pending(),
          "and is cancelled again");

    // Round 33 completes window 0; its X record of round 0 alone frees nothing
    for (int r = 4; r <= 33; ++r) model.push_round(0, zero_round(17, false, false));
    const WindowStats* first = window_at(model, 0, 0, Basis::Z);
    CHECK(first && first->layers == 34 && first->commit_layers == 17, "window 0 under epoch 0");
    Record record;
    CHECK(model.pop_record(0, record) && record.seq == 0 && !record.last_basis,
          "the X record of round 0 comes first");
    model.record_sent(record);
    CHECK(model.epochs_in_use() == 4, "epoch 0 stays in use until its Z record is sent");
    send_through(model, 0, 0);
    CHECK(model.epochs_in_use() == 3, "%d epochs in use after round 0 was sent",
          model.epochs_in_use());
    CHECK(model.write_config(fourth) == WriteResult::Accepted, "W = 26 accepted once epoch 0 is free");
    for (int r = 34; r <= 44; ++r) model.push_round(0, zero_round(17, false, false));
    const WindowStats* third = window_at(model, 0, 17, Basis::X);
    CHECK(third && third->layers == 28 && third->commit_layers == 14,
          "window at 17 decoded under epoch 3 (W = 28)");
    CHECK(model.newest()->number == 4 && model.newest()->config.window == 26,
          "round 34 opens epoch 4");
  }

  // A dropped packet frees its epoch, and an unused newest epoch is not in use
  {
    Model model(set_of(3, 6, Basis::X, 1));
    model.push_round(0, zero_round(3, false, false));
    for (int w : {4, 2}) {
      CHECK(model.write_config(set_of(3, w, Basis::X, 1)) == WriteResult::Accepted, "W = %d", w);
      model.push_round(0, zero_round(3, false, false));
    }
    CHECK(model.write_config(set_of(3, 8, Basis::X, 1)) == WriteResult::Accepted, "W = 8");
    model.drop_round(0, DropCause::Overflow, false);
    CHECK(model.newest()->number == 3 && model.epochs_in_use() == 3,
          "the dropped packet opened epoch 3 and freed it, %d in use", model.epochs_in_use());
    CHECK(model.write_config(set_of(3, 10, Basis::X, 1)) == WriteResult::Accepted,
          "three in use leave an entry");
    model.push_round(0, zero_round(3, false, false));
    CHECK(model.epochs_in_use() == 4, "epochs 0, 1, 2 and 4 in use");
    CHECK(model.write_config(set_of(3, 12, Basis::X, 1)) == WriteResult::EpochFull,
          "a fifth entry is refused");
  }

  // Entries free out of order across streams: the specification counts the
  // epochs in use, whatever their age
  {
    Model model(set_of(9, 18, Basis::X, 2));
    model.push_round(1, zero_round(9, false, false));
    model.set_stagger(1, 0);
    model.write_config(set_of(9, 2, Basis::X, 2));
    model.push_round(0, zero_round(9, false, true));
    send_through(model, 0, 0);
    for (int w : {4, 6}) {
      model.write_config(set_of(9, w, Basis::X, 2));
      model.push_round(0, zero_round(9, false, false));
    }
    CHECK(model.newest()->number == 3 && model.epochs_in_use() == 3,
          "epochs 0, 2 and 3 in use, %d counted", model.epochs_in_use());
    CHECK(model.write_config(set_of(9, 8, Basis::X, 2)) == WriteResult::Accepted,
          "the free entry of epoch 1 takes the new set although epoch 0 is in use");
  }

  // A format switch cannot open a fifth entry
  {
    Model model(set_of(3, 6, Basis::X, 1));
    model.push_round(0, zero_round(3, false, false));
    for (int w : {4, 2, 8}) {
      model.write_config(set_of(3, w, Basis::X, 1));
      model.push_round(0, zero_round(3, false, w == 8));
    }
    CHECK(model.epochs_in_use() == 4, "four epochs in use before the switch");
    model.write_config(set_of(5, 6, Basis::X, 1));
    CHECK(refuses([&] { model.begin_packet(); }),
          "a switching packet taken while every epoch is in use");
  }
  std::printf("epochs: in-place and format sets, both interface examples, refusals\n");
}

// Physical class of qubit (r, c) from the stabilizers that hold it
int physical_class(int d, Basis basis, int r, int c) {
  auto stabilizer = [&](int i, int j) {
    if (i < 0 || i > d || j < 0 || j > d) return false;
    if (basis == Basis::X) return (i + j) % 2 == 0 && j >= 1 && j <= d - 1;
    return (i + j) % 2 == 1 && i >= 1 && i <= d - 1;
  };
  if (stabilizer(r, c) && stabilizer(r + 1, c + 1)) return kClassNWSE;
  if (stabilizer(r, c + 1) && stabilizer(r + 1, c)) return kClassNESW;
  return kClassBoundary;
}

int slot_of(Role role, int port) {
  if (port >= kLinks) return kClassTime;
  if (role == kRoleBoundary) return kClassBoundary;
  return (port == kPortNW || port == kPortSE) ? 0 : 1;
}

std::vector<PeelEdge> decode_edges(const WindowSpec& spec, int* steps) {
  WindowDecoder decoder(spec);
  try {
    decoder.run();
  } catch (const ModelError& e) {
    CHECK(false, "decode: %s", e.what());
  }
  *steps = decoder.result().growth_steps;
  return decoder.edges();
}

uint32_t full_of(uint32_t word) { return (word >> kWordFullLsb) & kWordFullMask; }
uint32_t growth_of(uint32_t word) { return (word >> kWordGrowthLsb) & kWordGrowthMask; }

void test_weight_classes() {
  // Every port's weight follows the physical orientation of its qubit, in
  // the decoder and in the tile slots that the array hands out
  const ClassWeights distinct = {1, 3, 5, 7};
  int ports = 0;
  int swapped = 0;
  for (int d = kDistanceMin; d <= kDistanceMax; d += 2) {
    const Geometry geometry(d);
    for (Basis basis : {Basis::X, Basis::Z}) {
      WindowSpec spec = single_layer(d, {});
      spec.basis = basis;
      spec.weights = distinct;
      const WindowDecoder decoder(spec);
      const ClassWeights slots = tile_slot_weights(basis, distinct);
      for (int r = 0; r < d; ++r) {
        for (int c = 0; c < d; ++c) {
          const int expected = physical_class(d, basis, r, c);
          CHECK(geometry.qubit_class(basis, r, c) == expected, "d=%d basis %d qubit (%d,%d)", d,
                static_cast<int>(basis), r, c);
          const int position = geometry.array_position(basis, r, c);
          for (int t : geometry.tiles_of_position(position)) {
            for (int port = 0; port < kLinks; ++port) {
              if (geometry.data_position(t, port) != position) continue;
              const Role role = geometry.role(t, port);
              CHECK(role != kRoleOff, "qubit on an off port");
              CHECK(decoder.weight(0, t, port) == distinct[expected] &&
                        slots[slot_of(role, port)] == distinct[expected],
                    "d=%d basis %d tile %d port %d: weight %d, slot %d, physical class %d", d,
                    static_cast<int>(basis), t, port, decoder.weight(0, t, port),
                    slots[slot_of(role, port)], expected);
              ++ports;
              if (role == kRoleNeighbour && slot_of(role, port) != expected) ++swapped;
            }
          }
        }
      }
    }
  }
  CHECK(slot_of(kRoleNeighbour, kPortUp) == kClassTime, "time slot");
  CHECK(tile_slot_weights(Basis::Z, distinct) == (ClassWeights{3, 1, 5, 7}) &&
            tile_slot_weights(Basis::X, distinct) == distinct,
        "Z swaps slots 0 and 1");
  CHECK(swapped > 0 && swapped * 2 < ports, "%d of %d ports swapped", swapped, ports);

  // A pair across an edge needs ceil(w / 2) steps, in either basis and class
  int pairs = 0;
  for (Basis basis : {Basis::X, Basis::Z}) {
    const Geometry geometry(5);
    for (int cls : {kClassNWSE, kClassNESW}) {
      int tile = -1;
      int port = -1;
      for (int t = 0; t < kTiles && tile < 0; ++t) {
        for (int p = 0; p < kLinks; ++p) {
          if (geometry.role(t, p) == kRoleNeighbour && geometry.edge_class(basis, t, p) == cls) {
            tile = t;
            port = p;
            break;
          }
        }
      }
      const int other = geometry.neighbour(tile, port);
      for (int w = kWeightMin; w <= kWeightMax; ++w) {
        WindowSpec spec = single_layer(5, {tile, other});
        spec.basis = basis;
        spec.weights = {7, 7, 7, 7};
        spec.weights[cls] = w;
        WindowDecoder decoder(spec);
        decoder.run();
        const int steps = (w + 1) / 2;
        CHECK(decoder.result().growth_steps == steps, "basis %d class %d w=%d: %d steps",
              static_cast<int>(basis), cls, w, decoder.result().growth_steps);
        const int child = std::max(tile, other);
        const int child_port = child == tile ? port : 3 - port;
        CHECK(decoder.edges() == (std::vector<PeelEdge>{{0, child, child_port}}),
              "basis %d class %d w=%d: the pair's edge", static_cast<int>(basis), cls, w);
        for (const PhaseState& state : decoder.phases()) {
          const uint32_t word = state.words[tile];
          const bool full = (full_of(word) >> port) & 1;
          const bool rule_met = 2 * state.step >= w;
          if (state.phase == Phase::Grow) {
            CHECK(growth_of(word) == static_cast<uint32_t>(state.step), "g after GROW %d",
                  state.step);
            CHECK(full == (2 * (state.step - 1) >= w), "GROW %d leaves the neighbour bit", state.step);
          }
          if (state.phase == Phase::Merge) {
            CHECK(full == rule_met && ((full_of(state.words[other]) >> (3 - port)) & 1) == full,
                  "basis %d w=%d MERGE of step %d: full %d", static_cast<int>(basis), w,
                  state.step, full);
          }
        }
        ++pairs;
      }
    }
  }

  // The same array image in X and Z: the diagonal weights follow the physics
  {
    const Geometry geometry(5);
    int tile = -1;
    for (int t = 0; t < kTiles && tile < 0; ++t) {
      if (geometry.role(t, kPortSE) == kRoleNeighbour) tile = t;
    }
    const int other = geometry.neighbour(tile, kPortSE);
    int steps[2];
    for (Basis basis : {Basis::X, Basis::Z}) {
      WindowSpec spec = single_layer(5, {tile, other});
      spec.basis = basis;
      spec.weights = {1, 7, 7, 7};
      decode_edges(spec, &steps[static_cast<int>(basis)]);
    }
    CHECK(steps[0] == 1 && steps[1] == 4, "array SE edge: X %d steps (NWSE 1), Z %d (NESW 7)",
          steps[0], steps[1]);
  }
  std::printf("weight classes: %d ports against their physical class, %d pair decodes\n", ports,
              pairs);
}

void test_weight_boundaries() {
  // A lone defect by the left boundary reaches it in exactly w GROW phases,
  // and the GROW itself sets both boundary bits
  for (int w = kWeightMin; w <= kWeightMax; ++w) {
    WindowSpec spec = single_layer(3, {8});
    spec.weights = {7, 7, 7, w};
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().growth_steps == w, "boundary w=%d: %d steps", w,
          decoder.result().growth_steps);
    CHECK(decoder.edges() == (std::vector<PeelEdge>{{0, 8, kPortNW}}),
          "boundary w=%d: the NW boundary edge", w);
    for (const PhaseState& state : decoder.phases()) {
      if (state.phase != Phase::Grow) continue;
      const uint32_t boundary = (1u << kPortNW) | (1u << kPortSW);
      const uint32_t full = full_of(state.words[8]);
      CHECK((full & boundary) == (state.step >= w ? boundary : 0u),
            "boundary w=%d GROW %d: %s", w, state.step, word_to_string(state.words[8]).c_str());
      CHECK(((state.words[8] >> kWordBusy) & 1), "odd vertex busy after GROW");
    }
  }

  // Open time boundary and the time edge below it take the time weight
  for (int w = kWeightMin; w <= 6; ++w) {
    WindowSpec spec = layered(5, 2, 1, false);
    spec.defects[1].set(17);
    spec.weights = {7, 7, w, 7};
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().growth_steps == w, "open time boundary w=%d: %d steps", w,
          decoder.result().growth_steps);
    for (const PhaseState& state : decoder.phases()) {
      const uint32_t upper = state.words[1 * kTiles + 17];
      const uint32_t lower = state.words[17];
      const bool up = (full_of(upper) >> kPortUp) & 1;
      const bool down = (full_of(lower) >> kPortUp) & 1;
      if (state.phase == Phase::Grow) {
        CHECK(up == (state.step >= w), "open boundary w=%d GROW %d", w, state.step);
        CHECK(down == (state.step - 1 >= w), "time edge waits for MERGE, w=%d", w);
      }
      if (state.phase == Phase::Merge) {
        CHECK(down == (state.step >= w), "time edge w=%d MERGE %d", w, state.step);
      }
    }
    CHECK(decoder.fully_grown(1, 17, kPortDown) && (decoder.word(1, 17) & kWordRootMask) == 0,
          "w=%d: the cluster takes the layer below and the boundary root", w);
  }

  // A measurement error: the time edge with its own weight
  for (int w = kWeightMin; w <= kWeightMax; ++w) {
    WindowSpec spec = layered(5, 2, 2, true);
    spec.defects[0].set(17);
    spec.defects[1].set(17);
    spec.weights = {7, 7, w, 7};
    int steps = 0;
    const std::vector<PeelEdge> edges = decode_edges(spec, &steps);
    CHECK(steps == (w + 1) / 2 && edges == (std::vector<PeelEdge>{{1, 17, kPortDown}}),
          "time pair w=%d: %d steps, %zu edges", w, steps, edges.size());
  }

  // Saturation: a lone defect in the middle of d = 17 with every weight 7
  {
    WindowSpec spec = single_layer(17, {8 * 8 + 4});
    spec.weights = {7, 7, 7, 7};
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().growth_steps > 8, "%d steps", decoder.result().growth_steps);
    int saturated_grows = 0;
    for (const PhaseState& state : decoder.phases()) {
      if (state.phase != Phase::Grow) continue;
      const uint32_t word = state.words[8 * 8 + 4];
      CHECK(growth_of(word) == static_cast<uint32_t>(std::min(state.step, 7)),
            "GROW %d: g %u", state.step, growth_of(word));
      if (state.step > 7 && ((word >> kWordBusy) & 1)) ++saturated_grows;
    }
    CHECK(saturated_grows > 0 && decoder.growth(0, 8 * 8 + 4) == 7,
          "the saturated vertex keeps growing as busy at 7");
  }
  std::printf("weight boundaries: spatial and open time boundary, time edge, saturation\n");
}

void test_weights_from_ppm() {
  const std::array<long, kClasses> phenomenological = {2000, 2000, 20000, 2000};
  CHECK(weights_from_ppm(phenomenological) == (ClassWeights{7, 7, 4, 7}), "0.2%% and 2%%");
  CHECK(weights_word_from_ppm({phenomenological, phenomenological}) == 0x74777477u,
        "WEIGHTS %08x for 0.2%% and 2%%",
        weights_word_from_ppm({phenomenological, phenomenological}));
  CHECK(weights_from_ppm({5000, 5000, 5000, 5000}) == (ClassWeights{7, 7, 7, 7}), "equal rates");
  CHECK(weights_from_ppm({100000, 1000, 1000, 1000}) == (ClassWeights{2, 7, 7, 7}),
        "10%% against 0.1%%");
  CHECK(weights_from_ppm({1, 499999, 1, 1}) == (ClassWeights{7, 1, 7, 7}), "clamped to 1");
  for (long bad : {0L, -3L, 500000L, 1000000L}) {
    CHECK(refuses([&] { weights_from_ppm({bad, 1000, 1000, 1000}); }), "%ld ppm taken", bad);
  }
}

void test_weight_staging() {
  const WeightTable unit = {kUnitWeights, kUnitWeights};
  const WeightTable derived = weights_of_word(0x74777477u);

  // WEIGHTS only stages, and the next CONFIG write takes the set whole
  {
    Model model(set_of(5, 10, Basis::Both, 1));
    CHECK(model.weights_register() == kWeightsReset && model.config().weights == unit,
          "reset weights");
    model.push_round(0, zero_round(5, false, false));
    model.write_weights(0x74777477u);
    CHECK(model.weights_register() == 0x74777477u && !model.pending() &&
              model.written().weights == unit,
          "a WEIGHTS write alone stages");
    model.push_round(0, zero_round(5, false, false));
    CHECK(model.newest()->number == 0, "a packet after WEIGHTS alone opens nothing");
    CHECK(model.needs_epoch(set_of(5, 10, Basis::Both, 1)), "the staged weights need an entry");
    CHECK(model.write_config(set_of(5, 10, Basis::Both, 1)) == WriteResult::Accepted &&
              model.pending() && !model.format_pending() && model.written().weights == derived &&
              model.config().weights == unit,
          "a weights change is pending in place");
    const EpochRef opened = model.begin_packet();
    CHECK(opened->number == 1 && opened->config.weights == derived && !model.pending(),
          "the next packet opens the weights");
    model.push_round(0, zero_round(5, false, false), opened);

    // A set equal to the newest, weights included, opens nothing
    CHECK(model.write_config(set_of(5, 10, Basis::Both, 1)) == WriteResult::Accepted &&
              !model.pending(),
          "an equal set opens nothing");
    model.push_round(0, zero_round(5, false, false));
    CHECK(model.newest()->number == 1, "still epoch 1");

    // A later set replaces the pending one
    model.write_weights(0x33333333u);
    model.write_config(set_of(5, 10, Basis::Both, 1));
    model.write_weights(0x55555555u);
    model.write_config(set_of(5, 10, Basis::Both, 1));
    model.push_round(0, zero_round(5, false, false));
    CHECK(model.newest()->number == 2 && model.config().weights == weights_of_word(0x55555555u),
          "the second weights replace the first");

    // A packet between a CONFIG write and a WEIGHTS write sees the whole set
    // of the CONFIG write
    model.write_config(set_of(5, 10, Basis::X, 1));
    model.write_weights(0x66666666u);
    model.push_round(0, zero_round(5, false, false));
    CHECK(model.newest()->number == 3 && model.config().basis == Basis::X &&
              model.config().weights == weights_of_word(0x55555555u),
          "the packet opens basis X with the weights staged before its CONFIG write");
    CHECK(model.epochs_in_use() == 4 &&
              model.write_config(set_of(5, 10, Basis::X, 1)) == WriteResult::EpochFull,
          "with four epochs in use the later weights find no entry");
    model.push_round(0, zero_round(5, false, true));
    Record record;
    while (model.pop_record(0, record)) model.record_sent(record);
    CHECK(model.write_config(set_of(5, 10, Basis::X, 1)) == WriteResult::Accepted &&
              model.written().weights == weights_of_word(0x66666666u) && model.pending(),
          "once the run has left, the next CONFIG write takes the later weights");
  }

  // Fields of 0 or 8 and above refuse the CONFIG write, which changes nothing
  {
    Model model(set_of(5, 10, Basis::Both, 1));
    model.push_round(0, zero_round(5, false, false));
    CHECK(model.write_config(set_of(5, 8, Basis::Both, 1)) == WriteResult::Accepted &&
              model.pending(),
          "W = 8 pending");
    for (uint32_t word : {0x22222202u, 0x82222222u, 0x2222f222u, 0x00000000u, 0x22292222u}) {
      model.write_weights(word);
      CHECK(model.weights_register() == word, "WEIGHTS reads back %08x", word);
      CHECK(model.write_config(set_of(5, 6, Basis::X, 1)) == WriteResult::BadConfig,
            "weights %08x refused", word);
      CHECK(model.pending() && model.written().window == 8 && model.written().weights == unit &&
                model.config().window == 10,
            "the refused write %08x changes nothing", word);
    }
    model.write_weights(0x71111117u);
    CHECK(model.write_config(set_of(5, 6, Basis::X, 1)) == WriteResult::Accepted &&
              model.written().weights == weights_of_word(0x71111117u),
          "weights 1 and 7 taken");
    Config bad = set_of(5, 10, Basis::Both, 1);
    bad.weights[1][kClassTime] = 8;
    CHECK(!bad.valid() && refuses([&] { Model refused(bad); }), "a set with weight 8 is invalid");
  }

  // A format set waits whole, its weights included
  {
    Model model(set_of(5, 10, Basis::Both, 1));
    model.push_round(0, zero_round(5, false, false));
    model.write_weights(0x44444444u);
    CHECK(model.write_config(set_of(7, 14, Basis::Both, 1)) == WriteResult::Accepted &&
              model.format_pending(),
          "format change pending");
    model.push_round(0, zero_round(5, false, true));
    CHECK(model.config().distance == 5 && model.config().weights == unit,
          "the run finishes with the old weights");
    model.push_round(0, zero_round(7, false, false));
    CHECK(model.config().distance == 7 && model.config().weights == weights_of_word(0x44444444u),
          "the switch brings the weights");
  }

  // Windows take the weights of their first round's epoch, per basis
  {
    Model model(set_of(3, 4, Basis::Both, 1));
    std::vector<std::pair<Basis, ClassWeights>> decoded;
    model.on_window = [&](int, Basis basis, const WindowDecoder& decoder) {
      CHECK(decoder.spec().basis == basis, "decoder basis");
      decoded.push_back({basis, decoder.spec().weights});
    };
    model.push_round(0, zero_round(3, false, false));
    model.push_round(0, zero_round(3, false, false));
    const WeightTable chosen = {ClassWeights{1, 2, 3, 4}, ClassWeights{5, 6, 7, 1}};
    model.write_weights(weights_word(chosen));
    model.write_config(set_of(3, 4, Basis::Both, 1));
    for (int r = 2; r <= 7; ++r) model.push_round(0, zero_round(3, false, r == 7));
    const WindowStats* first = window_at(model, 0, 0, Basis::Z);
    const WindowStats* second_x = window_at(model, 0, 2, Basis::X);
    const WindowStats* second_z = window_at(model, 0, 2, Basis::Z);
    CHECK(first && first->epoch == 0 && first->weights == kUnitWeights && first->layers == 4,
          "window 0 under epoch 0");
    CHECK(second_x && second_z && second_x->epoch == 1 && second_x->weights == chosen[0] &&
              second_z->weights == chosen[1],
          "window 2 under epoch 1 with the weights of each basis");
    CHECK(decoded.size() == model.window_stats().size() && decoded[2].second == chosen[0] &&
              decoded[3].first == Basis::Z && decoded[3].second == chosen[1],
          "the decoders get the epoch's weights");
  }

  // A weights-only change needs an epoch entry like any in-place set
  {
    Model model;
    model.push_round(0, zero_round(17, false, false));
    model.set_stagger(0, 0);
    for (int n = 0; n < 3; ++n) {
      model.write_weights(0x22222222u + 0x11111111u * static_cast<uint32_t>(n + 1));
      CHECK(model.write_config(model.written()) == WriteResult::Accepted, "weights %d", n + 1);
      model.push_round(0, zero_round(17, false, false));
    }
    CHECK(model.epochs_in_use() == 4 && model.newest()->number == 3, "four epochs in use");
    const Config before = model.written();
    model.write_weights(0x66666666u);
    CHECK(model.write_config(before) == WriteResult::EpochFull, "a fourth weights change refused");
    CHECK(model.written().same_set(before) && !model.pending(), "the refused write changes nothing");
    model.write_weights(weights_word(before.weights));
    CHECK(model.write_config(before) == WriteResult::Accepted && !model.pending(),
          "the newest weights again need no entry");
  }
  std::printf("weight staging: WEIGHTS stages, refusals, format switch, epochs per window\n");
}

void test_noise_classes() {
  // One class at probability 1 flips exactly the qubits of that class
  int qubits = 0;
  for (int d : {3, 5, 9, 17}) {
    const Geometry geometry(d);
    for (int b = 0; b < 2; ++b) {
      const Basis basis = b == 0 ? Basis::X : Basis::Z;
      for (int cls = 0; cls < kClasses; ++cls) {
        NoiseRates rates;
        rates.p[b][cls] = 1.0;
        NoisyStream source(d, rates, 5);
        const RoundInput round = source.round(false);
        const std::vector<uint8_t>& seen = b == 0 ? source.z_errors() : source.x_errors();
        const std::vector<uint8_t>& other = b == 0 ? source.x_errors() : source.z_errors();
        for (int r = 0; r < d; ++r) {
          for (int c = 0; c < d; ++c) {
            const bool expected = physical_class(d, basis, r, c) == cls;
            CHECK((seen[r * d + c] != 0) == expected && !other[r * d + c],
                  "d=%d basis %d class %d qubit (%d,%d)", d, b, cls, r, c);
            ++qubits;
          }
        }
        const std::vector<uint8_t> clean = raw_syndrome(geometry, basis, seen);
        const std::vector<uint8_t>& measured = b == 0 ? round.x : round.z;
        for (size_t k = 0; k < clean.size(); ++k) {
          CHECK((measured[k] != clean[k]) == (cls == kClassTime), "measurement %zu class %d", k,
                cls);
        }
      }
    }
  }

  // Uniform rates draw exactly the release stream
  for (int d : {5, 9}) {
    const Geometry geometry(d);
    const double p = 0.05;
    NoisyStream source(d, p, 77);
    std::mt19937_64 rng(77);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::vector<uint8_t> errors[2] = {std::vector<uint8_t>(d * d, 0),
                                      std::vector<uint8_t>(d * d, 0)};
    for (int r = 0; r < 30; ++r) {
      const bool final = r % 10 == 9;
      for (int b = 0; b < 2 && !final; ++b) {
        for (auto& e : errors[b]) e ^= unit(rng) < p;
      }
      std::vector<uint8_t> x = raw_syndrome(geometry, Basis::X, errors[0]);
      std::vector<uint8_t> z = raw_syndrome(geometry, Basis::Z, errors[1]);
      if (!final) {
        for (auto& bit : x) bit ^= unit(rng) < p;
        for (auto& bit : z) bit ^= unit(rng) < p;
      }
      const RoundInput round = source.round(final);
      CHECK(round.x == x && round.z == z && round.erasure.empty(), "d=%d round %d differs", d, r);
      if (final) {
        source.reset();
        errors[0].assign(d * d, 0);
        errors[1].assign(d * d, 0);
      }
    }
  }

  // Erasures in noisy rounds only, each with a random Pauli
  {
    NoiseRates rates;
    rates.erasure = true;
    rates.erase = 1.0;
    NoisyStream source(5, rates, 3);
    const RoundInput noisy = source.round(false);
    int x_flips = 0;
    for (uint8_t e : source.x_errors()) x_flips += e;
    CHECK(noisy.erasure == std::vector<uint8_t>(25, 1) && x_flips > 3 && x_flips < 22,
          "every qubit erased, %d X errors", x_flips);
    const RoundInput last = source.round(true);
    CHECK(last.erasure == std::vector<uint8_t>(25, 0), "the final round erases nothing");
  }
  std::printf("noise classes: %d qubit classes, release draws, erasures\n", qubits);
}

void test_random_weighted_windows() {
  std::mt19937_64 rng(0x77656967);
  int windows = 0;
  int steps = 0;
  for (int distance = kDistanceMin; distance <= kDistanceMax; distance += 2) {
    for (int mode = 0; mode < 4; ++mode) {
      for (int i = 0; i < 12; ++i) {
        WindowSpec spec = random_window(rng, distance, distance <= 9 ? 2 * distance : 12,
                                        mode & 1, mode & 2);
        spec.basis = (i % 2) ? Basis::Z : Basis::X;
        for (int& w : spec.weights) w = 1 + static_cast<int>(rng() % 7);
        WindowDecoder decoder(spec);
        try {
          decoder.run();
        } catch (const ModelError& e) {
          CHECK(false, "weighted window d=%d mode=%d i=%d: %s", distance, mode, i, e.what());
          continue;
        }
        const auto& phases = decoder.phases();
        for (size_t k = 1; k < phases.size(); ++k) {
          if (phases[k].phase != Phase::Grow) continue;
          bool same = true;
          for (size_t v = 0; v < phases[k].words.size(); ++v) {
            const uint32_t odd = (phases[k - 1].words[v] >> kWordParity) & 1;
            same &= ((phases[k].words[v] >> kWordBusy) & 1) == odd;
            const uint32_t before = growth_of(phases[k - 1].words[v]);
            same &= growth_of(phases[k].words[v]) == (odd ? std::min(before + 1, 7u) : before);
          }
          CHECK(same, "d=%d mode=%d i=%d GROW %d: busy or g off the odd flags", distance, mode,
                i, phases[k].step);
        }
        steps += decoder.result().growth_steps;
        ++windows;
      }
    }
  }
  std::printf("weighted random windows: %d decoded with invariants, %d growth steps\n", windows,
              steps);
}

void test_definitions_file() {
  // The model's mirrors of the shared header
  const DefinitionsFile header;
  const std::pair<const char*, int> mirrors[] = {
      {"KUF_ROWS", kRows},
      {"KUF_SLOTS", kSlots},
      {"KUF_TILES", kTiles},
      {"KUF_LAYERS", kMaxLayers},
      {"KUF_PORTS", kPorts},
      {"KUF_LINKS", kLinks},
      {"KUF_STREAMS", kStreams},
      {"KUF_EPOCHS", kEpochs},
      {"KUF_DIST_MIN", kDistanceMin},
      {"KUF_SMALL_DIST_MAX", kSmallDistanceMax},
      {"KUF_WIN_MIN", kWindowMin},
      {"KUF_PORT_NW", kPortNW},
      {"KUF_PORT_NE", kPortNE},
      {"KUF_PORT_SW", kPortSW},
      {"KUF_PORT_SE", kPortSE},
      {"KUF_PORT_UP", kPortUp},
      {"KUF_PORT_DOWN", kPortDown},
      {"KUF_ROLE_OFF", kRoleOff},
      {"KUF_ROLE_NEIGHBOUR", kRoleNeighbour},
      {"KUF_ROLE_BOUNDARY", kRoleBoundary},
      {"KUF_W_ROOT_LSB", kWordRootLsb},
      {"KUF_W_GROWTH_LSB", kWordGrowthLsb},
      {"KUF_W_FULL_LSB", kWordFullLsb},
      {"KUF_W_DEFECT", kWordDefect},
      {"KUF_W_PARITY", kWordParity},
      {"KUF_W_BUSY", kWordBusy},
      {"KUF_WORD_W", kWordBusy + 1},
      {"KUF_FULL_W", kFullBits},
      {"KUF_GROWTH_MAX", kGrowthMax},
      {"KUF_CLASS_NWSE", kClassNWSE},
      {"KUF_CLASS_NESW", kClassNESW},
      {"KUF_CLASS_TIME", kClassTime},
      {"KUF_CLASS_BOUNDARY", kClassBoundary},
      {"KUF_CLASSES", kClasses},
      {"KUF_WEIGHT_UNIT", kWeightUnit},
  };
  for (const auto& mirror : mirrors) {
    CHECK(header.integer(mirror.first) == mirror.second, "%s is %d in the header, %d in the model",
          mirror.first, header.integer(mirror.first), mirror.second);
  }
  const int root_bits = header.integer("KUF_W_ROOT_MSB") - header.integer("KUF_W_ROOT_LSB") + 1;
  CHECK(kWordRootMask == (1u << root_bits) - 1, "root field of %d bits", root_bits);
  const int growth_bits =
      header.integer("KUF_W_GROWTH_MSB") - header.integer("KUF_W_GROWTH_LSB") + 1;
  CHECK(growth_bits == header.integer("KUF_GROWTH_W") && kWordGrowthMask == (1u << growth_bits) - 1,
        "growth field of %d bits", growth_bits);
  const int full_bits = header.integer("KUF_W_FULL_MSB") - header.integer("KUF_W_FULL_LSB") + 1;
  CHECK(full_bits == kFullBits && kWordFullMask == (1u << full_bits) - 1, "full field of %d bits",
        full_bits);
  CHECK(header.value("KUF_WEIGHTS_RESET") == kWeightsReset, "WEIGHTS reset value");
  CHECK(header.integer("KUF_ALL_WEIGHTS_W") == 2 * kClasses * header.integer("KUF_WEIGHT_W") &&
            header.integer("KUF_WEIGHT_W") == 3 && header.integer("KUF_WEIGHTS_FIELD_W") == 4,
        "weight widths");
  CHECK(header.value("KUF_REG_WEIGHTS") == KUF_REG_WEIGHTS, "WEIGHTS address");

  // The software header's WEIGHTS fields against the model's word
  WeightTable table = {ClassWeights{1, 2, 3, 4}, ClassWeights{5, 6, 7, 1}};
  uint32_t expected = 0;
  for (unsigned basis = 0; basis < 2; ++basis) {
    for (unsigned c = 0; c < 4; ++c) expected |= KUF_WEIGHTS_SET(table[basis][c], basis, c);
  }
  CHECK(weights_word(table) == expected && weights_of_word(expected) == table,
        "weights word %08x, software header %08x", weights_word(table), expected);
  CHECK(KUF_WEIGHTS_RESET == kWeightsReset && weights_of_word(kWeightsReset)[1] == kUnitWeights &&
            KUF_WEIGHTS_FIELD(0x74777477u, 1u, KUF_CLASS_TIME) == 4u,
        "software header reset and fields");
  CHECK(header.value("KUF_ID_VALUE") == 0x4b554631, "KUF_ID_VALUE read as %llx",
        static_cast<unsigned long long>(header.value("KUF_ID_VALUE")));

  // Literal forms and refusals, on a file of our own
  char path[] = "/tmp/kuf_defs_XXXXXX";
  const int descriptor = mkstemp(path);
  CHECK(descriptor >= 0, "cannot create %s", path);
  if (descriptor < 0) return;
  close(descriptor);
  {
    std::ofstream out(path);
    out << "`ifndef T\n"
           "`define T\n"
           "`define DECIMAL     1_000\n"
           "  `define INDENTED  7   // trailing comment\n"
           "`define HEX         32'h4B55_4631\n"
           "`define BINARY      3'b101\n"
           "`define OCTAL       'o17\n"
           "`define UPPER       8'D255\n"
           "`define WIDE        64'hffffffffffffffff\n"
           "`define MACRO       `DECIMAL\n"
           "`define UNKNOWN     4'b1x01\n"
           "`define TOO_WIDE    3'd9\n"
           "`define SIGNED      4'sb1111\n"
           "`define PAST_64     18446744073709551616\n"
           "`define EXPRESSION  (2 + 3)\n"
           "`endif\n";
  }
  const DefinitionsFile file(path);
  CHECK(file.value("DECIMAL") == 1000, "DECIMAL");
  CHECK(file.value("INDENTED") == 7, "INDENTED");
  CHECK(file.value("HEX") == 0x4b554631, "HEX");
  CHECK(file.value("BINARY") == 5, "BINARY");
  CHECK(file.value("OCTAL") == 15, "OCTAL");
  CHECK(file.value("UPPER") == 255, "UPPER");
  CHECK(file.value("WIDE") == ~uint64_t{0}, "WIDE");
  CHECK(refuses([&] { file.integer("WIDE"); }), "WIDE taken as an int");
  const char* refused[] = {"T",      "MACRO",   "UNKNOWN",    "TOO_WIDE",
                           "SIGNED", "PAST_64", "EXPRESSION", "ABSENT"};
  for (const char* name : refused) {
    CHECK(refuses([&] { file.value(name); }), "%s taken as a number", name);
  }
  std::remove(path);
  CHECK(refuses([&] { DefinitionsFile gone(path); }), "missing file taken");
  std::printf("definitions file: %zu mirrors of the header, literal forms read\n",
              sizeof mirrors / sizeof mirrors[0]);
}

// Correlated decoding

// A data error of a noisy round: qubit (r, c) and 'X', 'Y' or 'Z'
struct DataError {
  int round;
  int r;
  int c;
  char pauli;
};

// A window as the model decoded it
struct Captured {
  Basis basis;
  uint32_t first_seq;
  WindowSpec spec;
  WindowResult result;
  std::vector<PeelEdge> edges;
  std::vector<uint32_t> load;  // words after LOAD
};

// Windows of a model as decoded, by basis and first round
struct WindowLog {
  std::vector<Captured> windows;

  void attach(Model& model) {
    model.on_window = [this, &model](int, Basis basis, const WindowDecoder& decoder) {
      Captured w;
      w.basis = basis;
      w.first_seq = model.window_stats().back().first_seq;
      w.spec = decoder.spec();
      w.result = decoder.result();
      w.edges = decoder.edges();
      w.load = decoder.phases().at(0).words;
      windows.push_back(std::move(w));
    };
  }
  const Captured* find(Basis basis, uint32_t first_seq) const {
    for (const Captured& w : windows) {
      if (w.basis == basis && w.first_seq == first_seq) return &w;
    }
    return nullptr;
  }
};

struct DirectedRun {
  std::vector<Record> records;
  std::vector<Captured> windows;
  std::vector<WindowStats> stats;
  bool failed[2] = {false, false};  // X basis, Z basis

  const Captured* window(Basis basis, uint32_t first_seq) const {
    for (const Captured& w : windows) {
      if (w.basis == basis && w.first_seq == first_seq) return &w;
    }
    return nullptr;
  }
  std::vector<int> mask(Basis basis, uint32_t seq) const {
    std::vector<int> out;
    for (const Record& rec : records) {
      if (rec.basis != basis || rec.seq != seq) continue;
      for (size_t q = 0; q < rec.mask.size(); ++q) {
        if (rec.mask[q]) out.push_back(static_cast<int>(q));
      }
    }
    return out;
  }
};

// One run on stream 0 with stagger 0: rounds - 1 noisy rounds and a final
// perfect one. Erasure flags are (round, qubit) pairs and change no error.
DirectedRun run_directed(const Config& config, int rounds, const std::vector<DataError>& errors,
                         const std::vector<std::pair<int, int>>& flags = {}) {
  const int d = config.distance;
  const Geometry geometry(d);
  Model model(config);
  model.force_stagger(0, 0);
  DirectedRun run;
  WindowLog log;
  log.attach(model);
  std::vector<uint8_t> x_errors(d * d, 0);
  std::vector<uint8_t> z_errors(d * d, 0);
  for (int round = 0; round < rounds; ++round) {
    const bool final = round == rounds - 1;
    for (const DataError& e : errors) {
      if (e.round != round) continue;
      if (final) throw ModelError("run_directed: an error in the perfect round");
      const int q = e.r * d + e.c;
      if (e.pauli == 'X' || e.pauli == 'Y') x_errors[q] ^= 1;
      if (e.pauli == 'Z' || e.pauli == 'Y') z_errors[q] ^= 1;
    }
    RoundInput in;
    in.x = raw_syndrome(geometry, Basis::X, z_errors);
    in.z = raw_syndrome(geometry, Basis::Z, x_errors);
    if (config.erasure) {
      in.erasure.assign(d * d, 0);
      for (const auto& flag : flags) {
        if (flag.first == round) in.erasure[flag.second] = 1;
      }
    }
    in.final = final;
    in.cycle = static_cast<uint64_t>(round) * config.round_period;
    model.push_round(0, in);
  }
  Record rec;
  while (model.pop_record(0, rec)) run.records.push_back(rec);
  run.windows = std::move(log.windows);
  run.stats = model.window_stats();
  bool truth[2] = {false, false};
  for (int i = 0; i < d; ++i) {
    truth[0] ^= z_errors[i * d] != 0;
    truth[1] ^= x_errors[i] != 0;
  }
  run.failed[0] = model.observable(0, Basis::X) != truth[0];
  run.failed[1] = model.observable(0, Basis::Z) != truth[1];
  return run;
}

Config correlated_set(int distance, int window, bool correlation) {
  Config config = set_of(distance, window, Basis::Both, 1);
  config.correlation = correlation;
  return config;
}

// Array image of physical qubits in a basis
DataBits image_of(int distance, Basis basis, const std::vector<int>& qubits) {
  const Geometry geometry(distance);
  DataBits image;
  for (int q : qubits) image.set(geometry.array_position(basis, q / distance, q % distance));
  return image;
}

std::string qubits_text(int distance, const std::vector<int>& qubits) {
  std::string text;
  for (int q : qubits) {
    text += "(" + std::to_string(q / distance) + "," + std::to_string(q % distance) + ") ";
  }
  return text.empty() ? "none" : text;
}

// Pairs as the geometry gives them: the two boundary qubits of an X vertex,
// as physical indices
std::vector<std::pair<int, int>> geometry_pairs(int d) {
  const Geometry geometry(d);
  std::vector<std::pair<int, int>> pairs;
  for (int i = 0; i < geometry.code_tiles(); ++i) {
    const int t = geometry.tile_of_index(i);
    std::vector<int> qubits;
    for (int port = 0; port < kLinks; ++port) {
      if (geometry.role(t, port) != kRoleBoundary) continue;
      const int p = geometry.data_position(t, port);
      qubits.push_back((p / kDataCols) * d + p % kDataCols);
    }
    if (qubits.size() == 2) pairs.push_back({std::min(qubits[0], qubits[1]),
                                             std::max(qubits[0], qubits[1])});
  }
  std::sort(pairs.begin(), pairs.end());
  return pairs;
}

void test_correlation_config() {
  Config config = correlated_set(5, 10, true);
  CHECK(config.valid(), "correlation with basis both: %s", config.check().c_str());
  for (Basis basis : {Basis::X, Basis::Z}) {
    Config single = config;
    single.basis = basis;
    CHECK(single.check() == "correlation needs basis both", "basis %d with correlation: '%s'",
          static_cast<int>(basis), single.check().c_str());
    single.correlation = false;
    CHECK(single.valid(), "basis %d without correlation", static_cast<int>(basis));
  }
  const Config plain = correlated_set(5, 10, false);
  CHECK(!config.same_set(plain) && config.same_format(plain), "correlation is a set field only");
  CHECK(Config().correlation == false && Config::reset_for(BuildSize{5, 10}).correlation == false,
        "reset value 0");
  CHECK(KUF_CFG_CORR == (1u << 22), "CORR is bit 22 in the software header");

  // Refused with one basis, in place at the next packet with both
  Model model(plain);
  model.push_round(0, zero_round(5, false, false));
  Config refused = config;
  refused.basis = Basis::X;
  CHECK(model.write_config(refused) == WriteResult::BadConfig && !model.pending() &&
            model.written().same_set(plain),
        "correlation with basis X refused, nothing changes");
  CHECK(model.needs_epoch(config), "a correlation change needs an epoch");
  CHECK(model.write_config(config) == WriteResult::Accepted && model.pending() &&
            !model.format_pending(),
        "correlation on is pending in place");
  const EpochRef opened = model.begin_packet();
  CHECK(opened->number == 1 && opened->config.correlation && model.config().correlation,
        "the next packet opens the correlated epoch");
  model.push_round(0, zero_round(5, false, false), opened);
  CHECK(model.write_config(plain) == WriteResult::Accepted && model.pending(),
        "correlation off again is a new set");
  std::printf("correlation set: refusals, same_set, epoch at the next packet\n");
}

void test_widening() {
  int pairs_checked = 0;
  for (int d : {3, 5, 9, 17}) {
    // Left pairs on X plaquettes (i, 1), i odd, right pairs on (i, d - 1), i even
    std::vector<std::pair<int, int>> rule;
    for (int i = 1; i <= d - 2; i += 2) rule.push_back({(i - 1) * d, i * d});
    for (int i = 2; i <= d - 1; i += 2) rule.push_back({(i - 1) * d + d - 1, i * d + d - 1});
    std::sort(rule.begin(), rule.end());
    CHECK(rule == geometry_pairs(d) && static_cast<int>(rule.size()) == d - 1,
          "d=%d: the rule's %zu pairs against the geometry's", d, rule.size());

    std::vector<int> partner(d * d, -1);
    for (const auto& pair : rule) {
      partner[pair.first] = pair.second;
      partner[pair.second] = pair.first;
    }
    for (int q = 0; q < d * d; ++q) {
      CHECK(boundary_partner(d, q) == partner[q], "d=%d qubit %d partner %d, expected %d", d, q,
            boundary_partner(d, q), partner[q]);
      std::vector<uint8_t> marks(d * d, 0);
      marks[q] = 1;
      std::vector<uint8_t> expected = marks;
      if (partner[q] >= 0) expected[partner[q]] = 1;
      CHECK(widen_marks(d, marks) == expected, "d=%d mark on %d", d, q);
      pairs_checked += partner[q] >= 0;
    }
    CHECK(partner[(d - 1) * d] < 0 && partner[d - 1] < 0, "d=%d corners unpaired", d);

    // Both of a pair, and every qubit, stay as they are
    std::vector<uint8_t> all(d * d, 1);
    CHECK(widen_marks(d, all) == all, "d=%d every qubit marked", d);
    std::vector<uint8_t> none(d * d, 0);
    CHECK(widen_marks(d, none) == none, "d=%d no mark", d);
  }
  const std::vector<std::pair<int, int>> d3 = {{0, 3}, {5, 8}};
  CHECK(geometry_pairs(3) == d3, "d=3 pairs {(0,0),(1,0)} and {(1,2),(2,2)}");
  const std::vector<std::pair<int, int>> d5 = {{0, 5}, {9, 14}, {10, 15}, {19, 24}};
  CHECK(geometry_pairs(5) == d5, "d=5 pairs");
  CHECK(refuses([] { widen_marks(3, std::vector<uint8_t>(8, 0)); }), "short marks taken");
  std::printf("widening: d = 3, 5, 9, 17, %d paired marks, corners unpaired\n", pairs_checked);
}

// d = 3, W = 6, rounds 0 to 9: windows 0-5 (commit 0-2), 3-8 (commit 3-5),
// 6-9 (final)
void test_correlation_review() {
  const int d = 3;
  const int q00 = 0;
  const int q10 = 3;

  // One Y on (1, 0) in a commit layer
  {
    const DirectedRun run = run_directed(correlated_set(3, 6, true), 10, {{1, 1, 0, 'Y'}});
    CHECK(run.mask(Basis::X, 1) == std::vector<int>{q00}, "X record of round 1: %s",
          qubits_text(d, run.mask(Basis::X, 1)).c_str());
    const Captured* z = run.window(Basis::Z, 0);
    CHECK(z && z->spec.erasures.size() == 6, "Z window 0 has an erasure image");
    if (z && z->spec.erasures.size() == 6) {
      for (int l = 0; l < 6; ++l) {
        const DataBits want = l == 1 ? image_of(d, Basis::Z, {q00, q10}) : DataBits();
        CHECK(z->spec.erasures[l] == want, "Z image of layer %d", l);
      }
    }
    CHECK(run.mask(Basis::Z, 1) == std::vector<int>{q10}, "Z record of round 1: %s",
          qubits_text(d, run.mask(Basis::Z, 1)).c_str());
    CHECK(!run.failed[0] && !run.failed[1], "Y(1,0): logical error X %d Z %d", run.failed[0],
          run.failed[1]);
    int marks = -1;
    for (const WindowStats& s : run.stats) {
      if (s.basis == Basis::Z && s.first_seq == 0) marks = s.correlation ? s.marks : -2;
    }
    CHECK(marks == 2, "Z window 0 counts %d marks", marks);

    // The same Z window with the unwidened mark joins the wrong vertex to
    // the boundary and leaves a logical X
    if (z) {
      WindowSpec narrow = z->spec;
      narrow.erasures.assign(6, DataBits());
      narrow.erasures[1] = image_of(d, Basis::Z, {q00});
      WindowDecoder decoder(narrow);
      decoder.run();
      const Geometry geometry(d);
      std::vector<int> corrected;
      for (int a = 0; a < d; ++a) {
        for (int b = 0; b < d; ++b) {
          if (decoder.result().masks[1][a * kDataCols + b]) {
            corrected.push_back(geometry.physical_index(Basis::Z, a, b));
          }
        }
      }
      std::sort(corrected.begin(), corrected.end());
      // (2,1) is port NE of the vertex, before (2,0) on port SE
      CHECK(corrected == (std::vector<int>{q00, 7}),
            "the mark on (0,0) alone corrects %s, expected (0,0) (2,1), a logical X",
            qubits_text(d, corrected).c_str());
    }
  }

  // A Y on each boundary qubit of each boundary vertex, both sides
  int boundary_cases = 0;
  for (int distance : {3, 5}) {
    const int rounds = 3 * distance + 1;
    for (int r = 0; r < distance; ++r) {
      for (int c : {0, distance - 1}) {
        const int q = r * distance + c;
        const DirectedRun run =
            run_directed(correlated_set(distance, 2 * distance, true), rounds, {{1, r, c, 'Y'}});
        const std::vector<int> x_mask = run.mask(Basis::X, 1);
        const int partner = boundary_partner(distance, q);
        CHECK(x_mask.size() == 1 && (x_mask[0] == q || x_mask[0] == partner),
              "d=%d Y(%d,%d): X record %s", distance, r, c, qubits_text(distance, x_mask).c_str());
        const Captured* z = run.window(Basis::Z, 0);
        CHECK(z && z->spec.erasures.size() > 1 &&
                  z->spec.erasures[1][Geometry(distance).array_position(Basis::Z, r, c)],
              "d=%d Y(%d,%d): the qubit itself is marked", distance, r, c);
        CHECK(!run.failed[0] && !run.failed[1], "d=%d Y(%d,%d): logical error X %d Z %d",
              distance, r, c, run.failed[0], run.failed[1]);
        ++boundary_cases;
      }
    }
  }

  // A buffer-region Y (round 4, layer 4 of window 0) with and without an
  // unrelated boundary cluster in the commit region (Z on (1,2) in round 1)
  {
    const DirectedRun with =
        run_directed(correlated_set(3, 6, true), 10, {{4, 1, 0, 'Y'}, {1, 1, 2, 'Z'}});
    const DirectedRun without = run_directed(correlated_set(3, 6, true), 10, {{4, 1, 0, 'Y'}});
    const Captured* x_with = with.window(Basis::X, 0);
    const Captured* x_without = without.window(Basis::X, 0);
    const Captured* z_with = with.window(Basis::Z, 0);
    const Captured* z_without = without.window(Basis::Z, 0);
    CHECK(x_with && x_without && z_with && z_without, "window 0 decoded in both bases");
    if (x_with && x_without && z_with && z_without) {
      bool buffer_edge = false;
      for (const PeelEdge& e : x_with->edges) buffer_edge |= e.layer >= 3;
      CHECK(buffer_edge, "the boundary cluster's peel reaches the buffer-region Y");
      CHECK(x_without->edges.empty(), "without the cluster nothing is peeled");
      CHECK(with.mask(Basis::X, 1) == std::vector<int>{5}, "X record of round 1: %s",
            qubits_text(d, with.mask(Basis::X, 1)).c_str());
      CHECK(z_with->spec.erasures.size() == 6 && z_without->spec.erasures.size() == 6,
            "Z images of six layers");
      for (size_t l = 0; l < z_with->spec.erasures.size() && l < 6; ++l) {
        const DataBits want = l == 1 ? image_of(d, Basis::Z, {5, 8}) : DataBits();
        CHECK(z_with->spec.erasures[l] == want, "with the cluster: Z image of layer %zu", l);
        CHECK(z_without->spec.erasures[l].none(), "without the cluster: Z image of layer %zu", l);
      }
      CHECK(z_with->spec.defects == z_without->spec.defects &&
                z_with->edges == z_without->edges &&
                z_with->result.masks == z_without->result.masks &&
                z_with->result.writeback == z_without->result.writeback &&
                z_with->result.growth_steps == z_without->result.growth_steps &&
                z_with->result.clusters == z_without->result.clusters,
            "the Z decode of window 0 is the same with and without the cluster");
      const size_t buffer_words = static_cast<size_t>(3 * kTiles);
      CHECK(std::equal(z_with->load.begin() + buffer_words, z_with->load.end(),
                       z_without->load.begin() + buffer_words),
            "buffer layers load the same words");
    }

    // Window 1 commits round 4 and marks it
    for (const DirectedRun* run : {&with, &without}) {
      const Captured* z = run->window(Basis::Z, 3);
      CHECK(z && z->spec.erasures.size() > 1 &&
                z->spec.erasures[1] == image_of(d, Basis::Z, {q00, q10}),
            "window 1 marks the committed Y");
      CHECK(!run->failed[0] && !run->failed[1], "buffer-region Y: logical error X %d Z %d",
            run->failed[0], run->failed[1]);
    }
  }

  // Z(0,0) with X(1,0) and no Y: the mark happens to cover the X error
  {
    const DirectedRun on =
        run_directed(correlated_set(3, 6, true), 10, {{1, 0, 0, 'Z'}, {1, 1, 0, 'X'}});
    const DirectedRun off =
        run_directed(correlated_set(3, 6, false), 10, {{1, 0, 0, 'Z'}, {1, 1, 0, 'X'}});
    const Captured* z = on.window(Basis::Z, 0);
    CHECK(on.mask(Basis::X, 1) == std::vector<int>{q00} &&
              z && z->spec.erasures.size() == 6 &&
              z->spec.erasures[1] == image_of(d, Basis::Z, {q00, q10}),
          "Z(0,0) X(1,0): X record (0,0), marks (0,0) and (1,0)");
    CHECK(on.mask(Basis::Z, 1) == std::vector<int>{q10} &&
              off.mask(Basis::Z, 1) == std::vector<int>{q10},
          "Z(0,0) X(1,0): Z record %s with correlation, %s without",
          qubits_text(d, on.mask(Basis::Z, 1)).c_str(),
          qubits_text(d, off.mask(Basis::Z, 1)).c_str());
    CHECK(!on.failed[0] && !on.failed[1] && !off.failed[0] && !off.failed[1],
          "Z(0,0) X(1,0): no logical error either way");
  }

  // Z(0,0) with X(2,0): the unbacked mark leads the Z decode along column 0
  {
    const DirectedRun on =
        run_directed(correlated_set(3, 6, true), 10, {{1, 0, 0, 'Z'}, {1, 2, 0, 'X'}});
    const DirectedRun off =
        run_directed(correlated_set(3, 6, false), 10, {{1, 0, 0, 'Z'}, {1, 2, 0, 'X'}});
    CHECK(on.mask(Basis::Z, 1) == (std::vector<int>{q00, q10}),
          "Z(0,0) X(2,0): Z record with correlation %s",
          qubits_text(d, on.mask(Basis::Z, 1)).c_str());
    CHECK(on.failed[1] && !on.failed[0], "Z(0,0) X(2,0): logical X with correlation");
    CHECK(!off.failed[0] && !off.failed[1], "Z(0,0) X(2,0): no logical error without, Z record %s",
          qubits_text(d, off.mask(Basis::Z, 1)).c_str());
  }
  std::printf("correlation review: Y(1,0) at d = 3, %d boundary Y cases, buffer-region Y, "
              "Z(0,0) with X(1,0) and X(2,0)\n",
              boundary_cases);
}

// Marks ORed with erasure flags, marks on erased qubits, unequal weights
void test_correlation_erasure_weights() {
  const int d = 3;

  // Flags in the commit and buffer regions, one of them on a marked qubit
  {
    Config config = correlated_set(3, 6, true);
    config.erasure = true;
    const DirectedRun run =
        run_directed(config, 10, {{1, 1, 0, 'Y'}}, {{1, 0}, {1, 4}, {4, 8}, {2, 2}});
    const Captured* x = run.window(Basis::X, 0);
    const Captured* z = run.window(Basis::Z, 0);
    CHECK(run.mask(Basis::X, 1) == std::vector<int>{0}, "X record %s",
          qubits_text(d, run.mask(Basis::X, 1)).c_str());
    CHECK(x && x->spec.erasures.size() == 6 && x->spec.erasures[1] == image_of(d, Basis::X, {0, 4}),
          "the X decode sees the flags alone");
    CHECK(z && z->spec.erasures.size() == 6, "Z image");
    if (z && z->spec.erasures.size() == 6) {
      CHECK(z->spec.erasures[1] == image_of(d, Basis::Z, {0, 3, 4}), "layer 1: marks OR flags");
      CHECK(z->spec.erasures[2] == image_of(d, Basis::Z, {2}), "layer 2: a flag alone");
      CHECK(z->spec.erasures[4] == image_of(d, Basis::Z, {8}), "layer 4: buffer flag, no mark");
    }
    CHECK(!run.failed[0] && !run.failed[1], "erased and marked: logical error X %d Z %d",
          run.failed[0], run.failed[1]);
  }

  // Marked edges are full after LOAD whatever their class weight
  {
    Config config = correlated_set(3, 6, true);
    config.weights[1] = {7, 1, 7, 7};  // Z: NWSE 7, NESW 1, TIME 7, BOUNDARY 7
    const DirectedRun run = run_directed(config, 10, {{1, 1, 0, 'Y'}});
    const Captured* z = run.window(Basis::Z, 0);
    CHECK(z != nullptr, "Z window 0");
    if (z) {
      const Geometry geometry(d);
      const DataBits marked = image_of(d, Basis::Z, {0, 3});
      int full_ports = 0;
      for (int i = 0; i < geometry.code_tiles(); ++i) {
        const int t = geometry.tile_of_index(i);
        const uint32_t word = z->load[1 * kTiles + t];
        for (int port = 0; port < kLinks; ++port) {
          if (geometry.role(t, port) == kRoleOff) continue;
          const bool want = marked[geometry.data_position(t, port)];
          CHECK(((full_of(word) >> port) & 1) == (want ? 1u : 0u), "layer 1 tile %d port %d: %s",
                t, port, word_to_string(word).c_str());
          full_ports += want;
        }
      }
      CHECK(full_ports == 3, "three ends of marked edges full after LOAD, %d", full_ports);
      CHECK(z->spec.weights == config.weights[1], "Z weights of the set");
    }
    CHECK(run.mask(Basis::Z, 1) == std::vector<int>{3} && !run.failed[0] && !run.failed[1],
          "unequal weights: Z record %s, logical error X %d Z %d",
          qubits_text(d, run.mask(Basis::Z, 1)).c_str(), run.failed[0], run.failed[1]);
  }
  std::printf("correlation with erasure and weights: OR with flags, full at LOAD\n");
}

// Random runs decoded with correlation off and on: the X side is the same,
// and every Z image is the rule applied to the X window's own masks
void test_correlation_random() {
  std::mt19937_64 rng(0x636f7272);
  int runs = 0;
  int windows = 0;
  long marks = 0;
  for (int distance : {3, 5, 7, 9}) {
    const Geometry geometry(distance);
    const std::vector<std::pair<int, int>> pairs = geometry_pairs(distance);
    std::vector<int> partner(distance * distance, -1);
    for (const auto& pair : pairs) {
      partner[pair.first] = pair.second;
      partner[pair.second] = pair.first;
    }
    for (int i = 0; i < 16; ++i) {
      Config config = correlated_set(distance, 2 + 2 * static_cast<int>(rng() % (distance + 2)),
                                     false);
      config.erasure = i % 2;
      config.code_capacity = (i / 2) % 4 == 3;
      config.logical_output = (i / 4) % 2;
      for (auto& basis : config.weights) {
        for (int& w : basis) w = 1 + static_cast<int>(rng() % 7);
      }
      Config correlated = config;
      correlated.correlation = true;
      Model models[2] = {Model(config), Model(correlated)};
      std::vector<Captured> seen[2];
      for (int m = 0; m < 2; ++m) {
        models[m].on_window = [&seen, m](int, Basis basis, const WindowDecoder& decoder) {
          Captured w;
          w.basis = basis;
          w.first_seq = 0;
          w.spec = decoder.spec();
          w.result = decoder.result();
          w.edges = decoder.edges();
          seen[m].push_back(std::move(w));
        };
      }
      NoiseRates rates = NoiseRates::depolarizing(0.03 + 0.05 * (i % 3), 0.02);
      rates.erasure = config.erasure;
      rates.erase = 0.05;
      NoisyStream source(distance, rates, rng());
      uint64_t cycle = 0;
      for (int shot = 0; shot < 3; ++shot) {
        source.reset();
        const int rounds = 1 + static_cast<int>(rng() % (3 * distance));
        for (int r = 0; r <= rounds; ++r) {
          const RoundInput in = source.round(r == rounds, cycle);
          for (Model& model : models) model.push_round(0, in);
          cycle += config.round_period;
        }
      }
      ++runs;

      // X records, frames and windows the same
      std::vector<Record> records[2];
      for (int m = 0; m < 2; ++m) {
        Record rec;
        while (models[m].pop_record(0, rec)) records[m].push_back(rec);
      }
      CHECK(records[0].size() == records[1].size(), "d=%d run %d: record counts", distance, i);
      for (size_t k = 0; k < records[0].size() && k < records[1].size(); ++k) {
        const Record& a = records[0][k];
        const Record& b = records[1][k];
        CHECK(a.basis == b.basis && a.seq == b.seq, "d=%d run %d: record order", distance, i);
        if (a.basis != Basis::X) continue;
        CHECK(a.mask == b.mask && a.flip == b.flip && a.observable == b.observable,
              "d=%d run %d: X record of round %u differs", distance, i, a.seq);
      }
      CHECK(models[0].frame(0, Basis::Z) == models[1].frame(0, Basis::Z) &&
                models[0].observable(0, Basis::X) == models[1].observable(0, Basis::X),
            "d=%d run %d: Z frame and X observable", distance, i);
      CHECK(seen[0].size() == seen[1].size() && seen[1].size() % 2 == 0,
            "d=%d run %d: window counts", distance, i);
      for (size_t k = 0; k + 1 < seen[1].size() && k + 1 < seen[0].size(); k += 2) {
        const Captured& x_off = seen[0][k];
        const Captured& x = seen[1][k];
        const Captured& z_off = seen[0][k + 1];
        const Captured& z = seen[1][k + 1];
        CHECK(x.basis == Basis::X && z.basis == Basis::Z, "X window first");
        CHECK(x.spec.defects == x_off.spec.defects && x.spec.erasures == x_off.spec.erasures &&
                  x.edges == x_off.edges && x.result.masks == x_off.result.masks &&
                  x.result.writeback == x_off.result.writeback &&
                  x.result.growth_steps == x_off.result.growth_steps,
              "d=%d run %d window %zu: the X decode differs", distance, i, k / 2);

        // The rule from the X window: masks of its commit layers, widened,
        // ORed with the flags (which the X image holds), rotated
        const int layers = z.spec.layers;
        std::vector<DataBits> want(layers);
        std::vector<DataBits> want_off(layers);
        for (int l = 0; l < layers; ++l) {
          for (int r = 0; r < distance; ++r) {
            for (int c = 0; c < distance; ++c) {
              const int position = r * kDataCols + c;
              const bool flag = !x.spec.erasures.empty() && x.spec.erasures[l][position];
              bool mark = false;
              if (l < z.spec.commit_layers) {
                mark = x.result.masks[l][position];
                const int other = partner[r * distance + c];
                if (other >= 0) {
                  mark |= x.result.masks[l][(other / distance) * kDataCols + other % distance];
                }
              }
              marks += mark;
              const int rotated = geometry.array_position(Basis::Z, r, c);
              if (flag || mark) want[l].set(rotated);
              if (flag) want_off[l].set(rotated);
            }
          }
        }
        CHECK(z.spec.erasures == want, "d=%d run %d window %zu: Z image off the rule", distance,
              i, k / 2);
        const std::vector<DataBits> off_image = config.erasure ? want_off : std::vector<DataBits>();
        CHECK(z_off.spec.erasures == off_image, "d=%d run %d window %zu: Z image without "
              "correlation", distance, i, k / 2);
        ++windows;
      }
      for (const WindowStats& stat : models[1].window_stats()) {
        CHECK(stat.correlation && (stat.basis == Basis::Z || stat.marks == 0),
              "window statistics of the correlated set");
      }
      for (const WindowStats& stat : models[0].window_stats()) {
        CHECK(!stat.correlation && stat.marks == 0, "window statistics without correlation");
      }
    }
  }
  CHECK(marks > 100, "the random runs marked only %ld qubit-layers", marks);
  std::printf("correlation random: %d runs, %d windows against the rule, %ld marks, X side "
              "unchanged\n",
              runs, windows, marks);
}

void test_pauli_noise() {
  // Pure X, Y and Z
  const struct {
    char pauli;
    NoiseRates rates;
  } pure[] = {{'X', NoiseRates::pauli(1, 0, 0, 0)},
              {'Y', NoiseRates::pauli(0, 1, 0, 0)},
              {'Z', NoiseRates::pauli(0, 0, 1, 0)}};
  for (const auto& item : pure) {
    NoisyStream source(5, item.rates, 9);
    for (int round = 1; round <= 2; ++round) {
      const RoundInput in = source.round(false);
      const bool x = item.pauli != 'Z';
      const bool z = item.pauli != 'X';
      const uint8_t x_want = x && round % 2 ? 1 : 0;
      const uint8_t z_want = z && round % 2 ? 1 : 0;
      CHECK(source.x_errors() == std::vector<uint8_t>(25, x_want) &&
                source.z_errors() == std::vector<uint8_t>(25, z_want),
            "pure %c, round %d", item.pauli, round);
      CHECK(in.x == raw_syndrome(Geometry(5), Basis::X, source.z_errors()) &&
                in.z == raw_syndrome(Geometry(5), Basis::Z, source.x_errors()),
            "pure %c: no measurement error", item.pauli);
    }
  }

  // Rates each basis sees
  const NoiseRates depolarizing = NoiseRates::depolarizing(0.015, 0.01);
  CHECK(depolarizing.pauli_mode && std::abs(depolarizing.px - 0.005) < 1e-12 &&
            std::abs(depolarizing.py - 0.005) < 1e-12 && std::abs(depolarizing.pz - 0.005) < 1e-12,
        "depolarizing 1.5%% is 0.5%% of each Pauli");
  for (int b = 0; b < 2; ++b) {
    for (int c = 0; c < kClasses; ++c) {
      CHECK(std::abs(depolarizing.p[b][c] - 0.01) < 1e-12, "basis %d class %d rate", b, c);
    }
  }
  const NoiseRates skewed = NoiseRates::pauli(0.1, 0.2, 0.3, 0.04);
  CHECK(std::abs(skewed.p[0][kClassNWSE] - 0.5) < 1e-12 &&
            std::abs(skewed.p[1][kClassBoundary] - 0.3) < 1e-12 &&
            std::abs(skewed.p[0][kClassTime] - 0.04) < 1e-12,
        "Z-part rate py + pz, X-part rate px + py");
  CHECK(refuses([] { NoisyStream(3, NoiseRates::pauli(0.5, 0.4, 0.2, 0), 1); }) &&
            refuses([] { NoisyStream(3, NoiseRates::pauli(-0.1, 0, 0, 0), 1); }),
        "Pauli rates past 1 or below 0 taken");

  // Frequencies of one draw from a clean state
  {
    long counts[4] = {0, 0, 0, 0};  // none, X, Y, Z
    const int d = 9;
    const int streams = 400;
    for (int s = 0; s < streams; ++s) {
      NoisyStream source(d, NoiseRates::depolarizing(0.6, 0), 1000 + s);
      source.round(false);
      for (int q = 0; q < d * d; ++q) {
        const int x = source.x_errors()[q];
        const int z = source.z_errors()[q];
        ++counts[x && z ? 2 : x ? 1 : z ? 3 : 0];
      }
    }
    const double n = static_cast<double>(streams * d * d);
    const double sigma = std::sqrt(n * 0.2 * 0.8);
    for (int k = 0; k < 4; ++k) {
      const double want = k == 0 ? 0.4 * n : 0.2 * n;
      const double spread = k == 0 ? std::sqrt(n * 0.4 * 0.6) : sigma;
      CHECK(std::abs(static_cast<double>(counts[k]) - want) < 5 * spread,
            "depolarizing 0.6: outcome %d drawn %ld times, expected %.0f", k, counts[k], want);
    }
  }

  // The exact draw sequence: one number per qubit, erasures, X then Z measurements
  for (bool erasure : {false, true}) {
    const int d = 5;
    const Geometry geometry(d);
    NoiseRates rates = NoiseRates::pauli(0.05, 0.07, 0.11, 0.13);
    rates.erasure = erasure;
    rates.erase = 0.09;
    NoisyStream source(d, rates, 4242);
    std::mt19937_64 rng(4242);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::vector<uint8_t> x_errors(d * d, 0);
    std::vector<uint8_t> z_errors(d * d, 0);
    for (int r = 0; r < 24; ++r) {
      const bool final = r % 8 == 7;
      std::vector<uint8_t> flags;
      if (!final) {
        for (int q = 0; q < d * d; ++q) {
          const double u = unit(rng);
          if (u < 0.05 + 0.07) x_errors[q] ^= 1;
          if (u >= 0.05 && u < 0.05 + 0.07 + 0.11) z_errors[q] ^= 1;
        }
      }
      if (erasure) {
        flags.assign(d * d, 0);
        for (int q = 0; q < d * d && !final; ++q) {
          if (unit(rng) >= 0.09) continue;
          flags[q] = 1;
          z_errors[q] ^= unit(rng) < 0.5;
          x_errors[q] ^= unit(rng) < 0.5;
        }
      }
      std::vector<uint8_t> x = raw_syndrome(geometry, Basis::X, z_errors);
      std::vector<uint8_t> z = raw_syndrome(geometry, Basis::Z, x_errors);
      if (!final) {
        for (auto& bit : x) bit ^= unit(rng) < 0.13;
        for (auto& bit : z) bit ^= unit(rng) < 0.13;
      }
      const RoundInput in = source.round(final);
      CHECK(in.x == x && in.z == z && in.erasure == flags && source.x_errors() == x_errors &&
                source.z_errors() == z_errors,
            "erasure %d: Pauli round %d differs from the draw sequence", erasure, r);
      if (final) {
        source.reset();
        x_errors.assign(d * d, 0);
        z_errors.assign(d * d, 0);
      }
    }
  }
  CHECK(block_seed(1, 5, 0) == 1039598ULL && block_seed(2, 9, 3) == 2000006ULL + 71271ULL + 314187ULL,
        "block seeds");
  std::printf("Pauli noise: pure X, Y and Z, basis rates, frequencies, draw sequence\n");
}

// Window of d = 3 with every weight 2 but the time class, defects and time
// erasures given as (layer, tile) pairs
WindowSpec time_window(int layers, int commit_layers, bool final, int time_weight,
                       const std::vector<std::pair<int, int>>& defects,
                       const std::vector<std::pair<int, int>>& flags) {
  WindowSpec spec = layered(3, layers, commit_layers, final);
  spec.weights[kClassTime] = time_weight;
  for (const auto& defect : defects) spec.defects[defect.first].set(defect.second);
  spec.time_erasures.assign(layers, TileBits());
  for (const auto& flag : flags) spec.time_erasures[flag.first].set(flag.second);
  return spec;
}

void test_time_erasures() {
  // A measurement error of tile 8 in round 0: the flag joins both layers at
  // LOAD whatever the time weight
  for (int time_weight : {1, 7}) {
    const std::string name = "flagged time edge, weight " + std::to_string(time_weight);
    const WindowSpec spec = time_window(2, 2, true, time_weight, {{0, 8}, {1, 8}}, {{0, 8}});
    expect_mask(name.c_str(), spec, 0, {{}, {}}, {{1, 8, kPortDown}});
    WindowDecoder decoder(spec);
    decoder.load();
    const uint32_t below = decoder.word(0, 8);
    const uint32_t above = decoder.word(1, 8);
    CHECK(full_of(below) == (1u << kPortUp) && ((below >> kWordBusy) & 1),
          "%s: up bit and busy at LOAD, %s", name.c_str(), word_to_string(below).c_str());
    CHECK(full_of(above) == 0 && !((above >> kWordBusy) & 1),
          "%s: the layer above keeps no bit of the edge, %s", name.c_str(),
          word_to_string(above).c_str());
    CHECK(decoder.fully_grown(1, 8, kPortDown) && decoder.edge_rule(1, 8, kPortDown),
          "%s: down edge of the layer above full", name.c_str());
    CHECK(decoder.merge() == false && (decoder.word(1, 8) & kWordRootMask) == 9,
          "%s: one even cluster after the first MERGE", name.c_str());
  }

  // The same events without the flag: one step at weight 1, and at weight 7
  // each layer reaches the left boundary on its own
  expect_mask("unflagged time edge, weight 1", time_window(2, 2, true, 1, {{0, 8}, {1, 8}}, {}),
              1, {{}, {}}, {{1, 8, kPortDown}});
  expect_mask("unflagged time edge, weight 7", time_window(2, 2, true, 7, {{0, 8}, {1, 8}}, {}),
              2, {{0, 0}, {0, 0}}, {{1, 8, kPortNW}, {0, 8, kPortNW}});

  // A flag on the newest layer of a non-final window erases the open time
  // boundary. With the flag below it as well, the lone defect of layer 0 is
  // corrected in time and toggles the event of the first buffer layer.
  {
    const WindowSpec spec = time_window(2, 1, false, 7, {{1, 8}}, {{1, 8}});
    WindowDecoder decoder(spec);
    decoder.load();
    CHECK(full_of(decoder.word(1, 8)) == (1u << kPortUp), "open boundary erased at LOAD");
    CHECK(!decoder.merge() && (decoder.word(1, 8) & kWordRootMask) == 0,
          "newest-layer flag: cluster rooted at the boundary");
    decoder.peel();
    decoder.commit();
    decoder.check_invariants();
    CHECK(decoder.edges().empty() && decoder.result().writeback.none(),
          "a buffer-region cluster is not peeled");
  }
  {
    const WindowSpec spec = time_window(2, 1, false, 7, {{0, 8}}, {{0, 8}, {1, 8}});
    expect_mask("flags to the open boundary", spec, 0, {{}}, {{0, 8, kPortUp}, {1, 8, kPortUp}});
    WindowDecoder decoder(spec);
    decoder.run();
    TileBits toggled;
    toggled.set(8);
    CHECK(decoder.result().writeback == toggled, "write-back of the erased crossing edge");
  }
  expect_mask("no flag, open boundary", time_window(2, 1, false, 7, {{0, 8}}, {}), 2, {{0, 0}},
              {{0, 8, kPortNW}});

  // No up edge to erase: the newest layer of a final window, code capacity
  {
    const WindowSpec spec = time_window(2, 2, true, 2, {{1, 8}}, {{1, 8}});
    WindowDecoder decoder(spec);
    decoder.load();
    CHECK(full_of(decoder.word(1, 8)) == 0 && !((decoder.word(1, 8) >> kWordBusy) & 1),
          "flag on the newest layer of a final window ignored");
    expect_mask("final newest flag", spec, 2, {{}, {0, 0}}, {{1, 8, kPortNW}});
  }
  {
    WindowSpec spec = time_window(2, 2, true, 2, {{0, 8}}, {{0, 8}});
    spec.code_capacity = true;
    WindowDecoder decoder(spec);
    decoder.load();
    CHECK(full_of(decoder.word(0, 8)) == 0, "flag ignored in code capacity");
    expect_mask("code-capacity flag", spec, 2, {{0, 0}, {}}, {{0, 8, kPortNW}});
  }

  // Time erasures beside spatial ones, and the checks of the spec
  {
    WindowSpec spec = time_window(3, 2, false, 5, {{0, 8}, {2, 16}}, {{0, 8}, {1, 16}});
    spec.erasures.assign(3, DataBits());
    spec.erasures[1].set(1 * kDataCols + 1);
    expect_mask("time and spatial erasures", spec, 0, {{}, {1, 1}},
                {{2, 16, kPortDown}, {1, 16, kPortNW}, {1, 8, kPortDown}});
  }
  {
    WindowSpec spec = time_window(2, 2, true, 2, {}, {});
    spec.time_erasures.resize(1);
    bool refused = false;
    try {
      WindowDecoder decoder(spec);
    } catch (const ModelError&) {
      refused = true;
    }
    CHECK(refused, "time erasures of the wrong layer count refused");
    spec.time_erasures.assign(2, TileBits());
    spec.time_erasures[0].set(3);
    refused = false;
    try {
      WindowDecoder decoder(spec);
      decoder.load();
    } catch (const ModelError&) {
      refused = true;
    }
    CHECK(refused, "time erasure outside the code refused");
  }

  // Random windows with time erasures and random weights, invariants checked
  std::mt19937_64 rng(0x4c45414b);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  int windows = 0;
  int erased_edges = 0;
  for (int distance = kDistanceMin; distance <= kDistanceMax; distance += 2) {
    const Geometry geometry(distance);
    for (int i = 0; i < 48; ++i) {
      const bool code_capacity = i % 8 == 7;
      WindowSpec spec = random_window(rng, distance, 2 * distance, code_capacity, i % 2 == 1);
      for (int c = 0; c < kClasses; ++c) spec.weights[c] = 1 + static_cast<int>(rng() % 7);
      spec.basis = i % 3 == 0 ? Basis::Z : Basis::X;
      const double f = 0.2 * unit(rng);
      spec.time_erasures.assign(spec.layers, TileBits());
      for (int l = 0; l < spec.layers; ++l) {
        for (int t = 0; t < kTiles; ++t) {
          if (geometry.in_code(t) && unit(rng) < f) spec.time_erasures[l].set(t);
        }
      }
      WindowDecoder decoder(spec);
      try {
        decoder.run();
      } catch (const ModelError& e) {
        CHECK(false, "random time erasures d=%d i=%d: %s", distance, i, e.what());
        continue;
      }
      const std::vector<uint32_t>& load = decoder.phases().at(0).words;
      for (int l = 0; l < spec.layers; ++l) {
        for (int t = 0; t < kTiles; ++t) {
          if (!geometry.in_code(t)) continue;
          const bool edge = decoder.role(l, t, kPortUp) != kRoleOff;
          const bool up = (full_of(load[l * kTiles + t]) >> kPortUp) & 1;
          CHECK(up == (edge && spec.time_erasures[l][t]),
                "random time erasures d=%d i=%d: up bit at LOAD, layer %d tile %d", distance, i,
                l, t);
          erased_edges += up ? 1 : 0;
        }
      }
      ++windows;
    }
  }
  std::printf("time erasures: flagged up edges, open boundary, ignored flags, %d random windows "
              "with %d erased time edges\n",
              windows, erased_edges);
}

// Zero round of a set with LEAK on
RoundInput leak_round(int distance, bool erasure, bool final) {
  RoundInput round = zero_round(distance, erasure, final);
  round.leak_data.assign(distance * distance, 0);
  round.leak_meas_x.assign(round.x.size(), 0);
  round.leak_meas_z.assign(round.z.size(), 0);
  return round;
}

Config leak_set(int distance, int window, bool erasure) {
  Config config = set_of(distance, window, Basis::Both, 1);
  config.erasure = erasure;
  config.leak = true;
  return config;
}

TileBits tiles_of(const Geometry& geometry, const std::vector<int>& indices) {
  TileBits bits;
  for (int index : indices) bits.set(geometry.tile_of_index(index));
  return bits;
}

void test_leak_config() {
  Config off = set_of(5, 10, Basis::Both, 1);
  Config on = off;
  on.leak = true;
  CHECK(!off.same_format(on) && !off.same_set(on) && on.same_set(on), "LEAK is a format field");
  Config large = leak_set(17, 34, true);
  large.basis = Basis::X;
  large.code_capacity = true;
  Config streams = leak_set(9, 18, false);
  streams.streams = 4;
  CHECK(large.valid() && streams.valid(), "LEAK refused: %s %s", large.check().c_str(),
        streams.check().c_str());

  // A LEAK change waits for the end of every run, then frames with flags
  Model model(off);
  model.push_round(0, zero_round(5, false, false));
  CHECK(model.write_config(on) == WriteResult::Accepted && model.format_pending() &&
            !model.next_packet_config().leak,
        "LEAK change pending as a format change");
  CHECK(refuses([&] { model.push_round(0, leak_round(5, false, false)); }),
        "flags refused while the old format frames");
  model.push_round(0, zero_round(5, false, true));
  CHECK(model.next_packet_config().leak, "the switch follows the final round");
  model.push_round(0, leak_round(5, false, false));
  CHECK(model.config().leak && model.newest()->number == 1, "LEAK epoch opened");
  CHECK(refuses([&] { model.push_round(0, zero_round(5, false, false)); }),
        "a round without flags refused under LEAK");
  RoundInput short_flags = leak_round(5, false, false);
  short_flags.leak_meas_z.pop_back();
  CHECK(refuses([&] { model.push_round(0, short_flags); }), "short measure-qubit flags refused");
  std::printf("leakage set: format field, no refusal, switch between runs, vector sizes\n");
}

void test_leak_held_flags() {
  const int d = 3;
  const Geometry geometry(d);
  const int q11 = 4;
  const int q00 = 0;
  const int q22 = 8;

  // A flag in round 1 erases rounds 1 and 2 in both bases, ORed with erasure
  for (bool erasure : {false, true}) {
    Model model(leak_set(d, 4, erasure));
    model.force_stagger(0, 0);
    WindowLog log;
    log.attach(model);
    for (int r = 0; r < 6; ++r) {
      RoundInput round = leak_round(d, erasure, r == 5);
      if (r == 1) round.leak_data[q11] = 1;
      if (r == 2 && erasure) round.erasure[q00] = 1;
      model.push_round(0, round);
      if (r == 1) CHECK(model.held_leak(0).count() == 1 && model.held_leak(0)[q11], "held after 1");
      if (r == 2) CHECK(model.held_leak(0).none(), "held after 2");
    }
    for (Basis basis : {Basis::X, Basis::Z}) {
      const Captured* w = log.find(basis, 0);
      CHECK(w && w->spec.erasures.size() == 4, "erasure %d: window of rounds 0-3 with an image",
            erasure);
      if (!w || w->spec.erasures.size() != 4) continue;
      const DataBits flag = image_of(d, basis, {q11});
      const DataBits both = image_of(d, basis, erasure ? std::vector<int>{q00, q11}
                                                       : std::vector<int>{q11});
      CHECK(w->spec.erasures[0].none() && w->spec.erasures[1] == flag &&
                w->spec.erasures[2] == both && w->spec.erasures[3].none(),
            "erasure %d basis %d: stored flags of rounds 0-3", erasure, static_cast<int>(basis));
    }
  }

  // Held flags are zero after a final round, a dropped final packet and
  // reset, and pass over a dropped round
  struct Case {
    const char* name;
    int between;  // 0 final round, 1 overflow drop, 2 framing drop, 3 framing drop with final
    bool carried;
  };
  const Case cases[] = {{"final round", 0, false},
                        {"overflow drop", 1, true},
                        {"framing drop", 2, true},
                        {"dropped final packet", 3, false}};
  for (const Case& c : cases) {
    Model model(leak_set(d, 4, false));
    model.force_stagger(0, 0);
    WindowLog log;
    log.attach(model);
    RoundInput flagged = leak_round(d, false, c.between == 0);
    flagged.leak_data[q22] = 1;
    model.push_round(0, leak_round(d, false, false));
    model.push_round(0, flagged);
    if (c.between == 1) model.drop_round(0, DropCause::Overflow, false);
    if (c.between >= 2) model.drop_round(0, DropCause::Framing, c.between == 3);
    CHECK(model.held_leak(0).any() == c.carried, "%s: held flags", c.name);
    for (int r = 0; r < 4; ++r) model.push_round(0, leak_round(d, false, r == 3));
    const uint32_t next_run = c.carried ? 0 : 2;
    const Captured* w = log.find(Basis::X, next_run);
    const size_t layer = c.carried ? 2 : 0;
    CHECK(w && w->spec.erasures.size() > layer &&
              w->spec.erasures[layer] == (c.carried ? image_of(d, Basis::X, {q22}) : DataBits()),
          "%s: the next accepted round %s the flag", c.name, c.carried ? "takes" : "does not take");
  }
  {
    Model model(leak_set(d, 4, false));
    RoundInput flagged = leak_round(d, false, false);
    flagged.leak_data[q22] = 1;
    model.push_round(0, flagged);
    model.reset();
    CHECK(model.held_leak(0).none() && model.leak_rounds() == 0, "reset clears held flags");
  }
  std::printf("held flags: two rounds, OR with erasure, final, drops, reset\n");
}

void test_leak_time_erasures() {
  const int d = 5;
  const Geometry geometry(d);

  // X flag 5 and Z flag 7 in round 1, each in its own basis at the events'
  // tile; flags on the newest layers of an open and a final window
  for (bool code_capacity : {false, true}) {
    Config config = leak_set(d, 4, false);
    config.code_capacity = code_capacity;
    Model model(config);
    model.force_stagger(0, 0);
    WindowLog log;
    log.attach(model);
    for (int r = 0; r < 6; ++r) {
      RoundInput round = leak_round(d, false, r == 5);
      if (r == 1) {
        round.leak_meas_x[5] = 1;
        round.leak_meas_z[7] = 1;
      }
      if (r == 3 || r == 4 || r == 5) round.leak_meas_x[0] = 1;
      model.push_round(0, round);
    }
    const Captured* x = log.find(Basis::X, 0);
    const Captured* z = log.find(Basis::Z, 0);
    const Captured* last = log.find(Basis::X, 2);
    CHECK(x && z && last && x->spec.time_erasures.size() == 4 &&
              last->spec.time_erasures.size() == 4 && last->spec.final,
          "code capacity %d: windows 0-3 and final 2-5 with time erasures", code_capacity);
    if (!x || !z || !last || x->spec.time_erasures.size() != 4 ||
        last->spec.time_erasures.size() != 4) {
      continue;
    }
    if (code_capacity) {
      bool none = true;
      for (const Captured& w : log.windows) {
        for (const TileBits& bits : w.spec.time_erasures) none = none && bits.none();
      }
      CHECK(none, "code capacity: no time erasure");
      continue;
    }
    CHECK(x->spec.time_erasures[1] == tiles_of(geometry, {5}) &&
              z->spec.time_erasures[1] == tiles_of(geometry, {7}),
          "round 1: X flag 5 and Z flag 7 at the events' tiles, not rotated");
    CHECK(x->spec.time_erasures[3] == tiles_of(geometry, {0}) && z->spec.time_erasures[3].none(),
          "flag on the newest layer of an open window");
    CHECK(last->spec.time_erasures[1] == tiles_of(geometry, {0}) &&
              last->spec.time_erasures[2] == tiles_of(geometry, {0}) &&
              last->spec.time_erasures[3].none(),
          "final window: flag on its newest layer dropped");
  }
  std::printf("time erasures from measure-qubit flags: own basis, tile order, newest layers, "
              "code capacity\n");
}

void test_leak_rounds_counter() {
  const int d = 3;
  Model model(leak_set(d, 4, true));
  RoundInput data_flag = leak_round(d, true, false);
  data_flag.leak_data[8] = 1;
  RoundInput erased = leak_round(d, true, false);
  erased.erasure[3] = 1;
  RoundInput final_flag = leak_round(d, true, true);
  final_flag.leak_meas_z[3] = 1;
  model.push_round(0, leak_round(d, true, false));
  model.push_round(0, data_flag);
  model.push_round(0, erased);
  model.drop_round(0, DropCause::Overflow, false);
  model.push_round(0, final_flag);
  CHECK(model.leak_rounds() == 2, "LEAK_ROUNDS %llu, expected 2",
        static_cast<unsigned long long>(model.leak_rounds()));
  Model off(set_of(d, 4, Basis::Both, 1));
  off.push_round(0, zero_round(d, false, true));
  CHECK(off.leak_rounds() == 0, "LEAK off counts nothing");
  std::printf("LEAK_ROUNDS: data flag, measure flag on a final round, erasure alone, drops\n");
}

// Rounds of a run in a model with LEAK on, checked against the rule worked
// out from the packets alone
void test_leak_random() {
  std::mt19937_64 rng(0x6c65616b);
  int windows = 0;
  int flagged_layers = 0;
  for (int trial = 0; trial < 48; ++trial) {
    const int d = 3 + 2 * static_cast<int>(rng() % 4);
    Config config = leak_set(d, 2 + 2 * static_cast<int>(rng() % d), trial % 2 == 1);
    config.code_capacity = trial % 6 == 5;
    config.correlation = trial % 3 == 0;
    config.weights[0] = {1 + static_cast<int>(rng() % 7), 2, 1 + static_cast<int>(rng() % 7), 3};
    const Geometry geometry(d);
    NoiseRates rates = NoiseRates::phenomenological(0.01, 0.01);
    rates.erasure = config.erasure;
    rates.erase = 0.02;
    rates.leak = 0.03;
    NoisyStream source(d, rates, 100 + trial);
    Model model(config);
    Config silent_config = config;
    silent_config.leak = false;
    Model silent(silent_config);
    Model zero_flags(config);
    WindowLog log;
    log.attach(model);

    // Expected stored flags and measure-qubit flags per round
    std::vector<RoundInput> inputs;
    std::vector<DataBits> stored;
    std::vector<std::array<TileBits, 2>> measure;
    uint64_t expected_count = 0;
    DataBits held;
    for (int run = 0; run < 3; ++run) {
      const int rounds = 1 + static_cast<int>(rng() % (3 * d));
      source.reset();
      for (int r = 0; r < rounds; ++r) {
        RoundInput round = source.round(r == rounds - 1);
        DataBits flags = held;
        DataBits data;
        bool any = false;
        for (int q = 0; q < d * d; ++q) {
          data[q] = round.leak_data[q];
          if (config.erasure && round.erasure[q]) flags.set(q);
          any = any || round.leak_data[q];
        }
        flags |= data;
        held = round.final ? DataBits() : data;
        std::array<TileBits, 2> tiles;
        for (size_t i = 0; i < round.x.size(); ++i) {
          if (round.leak_meas_x[i]) tiles[0].set(geometry.tile_of_index(static_cast<int>(i)));
          if (round.leak_meas_z[i]) tiles[1].set(geometry.tile_of_index(static_cast<int>(i)));
          any = any || round.leak_meas_x[i] || round.leak_meas_z[i];
        }
        expected_count += any ? 1 : 0;
        stored.push_back(flags);
        measure.push_back(tiles);
        inputs.push_back(round);
        model.push_round(0, round);
        RoundInput bare = round;
        bare.leak_data.clear();
        bare.leak_meas_x.clear();
        bare.leak_meas_z.clear();
        silent.push_round(0, bare);
        RoundInput zeros = round;
        std::fill(zeros.leak_data.begin(), zeros.leak_data.end(), 0);
        std::fill(zeros.leak_meas_x.begin(), zeros.leak_meas_x.end(), 0);
        std::fill(zeros.leak_meas_z.begin(), zeros.leak_meas_z.end(), 0);
        zero_flags.push_round(0, zeros);
      }
    }
    CHECK(model.leak_rounds() == expected_count, "trial %d: LEAK_ROUNDS %llu, expected %llu",
          trial, static_cast<unsigned long long>(model.leak_rounds()),
          static_cast<unsigned long long>(expected_count));

    // Records: X masks per round for the marks; all-zero flags decode as LEAK off
    std::map<uint32_t, std::vector<uint8_t>> x_masks;
    Record rec;
    Record other;
    bool same = true;
    while (model.pop_record(0, rec)) {
      if (rec.basis == Basis::X) x_masks[rec.seq] = rec.mask;
    }
    while (silent.pop_record(0, rec)) {
      same = same && zero_flags.pop_record(0, other) && other.mask == rec.mask &&
             other.seq == rec.seq && other.basis == rec.basis;
    }
    CHECK(same && !zero_flags.pop_record(0, other),
          "trial %d: all-zero flags under LEAK decode as LEAK off", trial);

    for (const Captured& w : log.windows) {
      const int b = w.basis == Basis::Z ? 1 : 0;
      const bool marked = config.correlation && w.basis == Basis::Z;
      CHECK(static_cast<int>(w.spec.erasures.size()) == w.spec.layers &&
                static_cast<int>(w.spec.time_erasures.size()) == w.spec.layers,
            "trial %d: images of every layer", trial);
      if (static_cast<int>(w.spec.erasures.size()) != w.spec.layers ||
          static_cast<int>(w.spec.time_erasures.size()) != w.spec.layers) {
        continue;
      }
      for (int l = 0; l < w.spec.layers; ++l) {
        const uint32_t seq = w.first_seq + static_cast<uint32_t>(l);
        std::vector<uint8_t> qubits(d * d, 0);
        for (int q = 0; q < d * d; ++q) qubits[q] = stored[seq][q];
        if (marked && l < w.spec.commit_layers) {
          const std::vector<uint8_t> marks = widen_marks(d, x_masks.at(seq));
          for (int q = 0; q < d * d; ++q) qubits[q] |= marks[q];
        }
        DataBits image;
        for (int q = 0; q < d * d; ++q) {
          if (qubits[q]) image.set(geometry.array_position(w.basis, q / d, q % d));
        }
        const bool up_edge = !config.code_capacity && !(w.spec.final && l == w.spec.layers - 1);
        const TileBits time = up_edge ? measure[seq][b] : TileBits();
        CHECK(w.spec.erasures[l] == image && w.spec.time_erasures[l] == time,
              "trial %d: basis %d round %u: images off the rule", trial, b, seq);
        flagged_layers += time.any() ? 1 : 0;
      }
      ++windows;
    }
  }
  std::printf("leakage random: 48 runs, %d windows against the rule, %d layers with time "
              "erasures\n",
              windows, flagged_layers);
}

// The example of the specification: data qubit (1, 1) and the X measure
// qubit (2, 2) leak in round 1 of a four-round run at d = 3, W = 4
void test_leak_example() {
  const int d = 3;
  const Geometry geometry(d);
  const int q11 = 4;
  const int x22 = 2;  // X bit of plaquette (2, 2), tile 16
  auto run = [&](bool leak) {
    Config config = set_of(d, 4, Basis::Both, 1);
    config.leak = leak;
    Model model(config);
    model.force_stagger(0, 0);
    WindowLog log;
    log.attach(model);
    std::vector<uint8_t> z_errors(d * d, 0);
    std::vector<uint8_t> none(d * d, 0);
    for (int r = 0; r < 4; ++r) {
      if (r == 1) z_errors[q11] = 1;
      RoundInput round = leak ? leak_round(d, false, r == 3) : zero_round(d, false, r == 3);
      round.x = raw_syndrome(geometry, Basis::X, z_errors);
      round.z = raw_syndrome(geometry, Basis::Z, none);
      if (r == 1) {
        round.x[x22] ^= 1;
        if (leak) {
          round.leak_data[q11] = 1;
          round.leak_meas_x[x22] = 1;
        }
      }
      model.push_round(0, round);
    }
    std::vector<std::vector<int>> x_masks(4);
    Record rec;
    while (model.pop_record(0, rec)) {
      if (rec.basis != Basis::X) continue;
      for (int q = 0; q < d * d; ++q) {
        if (rec.mask[q]) x_masks[rec.seq].push_back(q);
      }
    }
    const bool failed = model.observable(0, Basis::X) != (z_errors[0] ^ z_errors[3] ^ z_errors[6]);
    return std::make_tuple(log, x_masks, failed);
  };

  const auto flagged = run(true);
  const WindowLog& log = std::get<0>(flagged);
  const Captured* x = log.find(Basis::X, 0);
  const Captured* z = log.find(Basis::Z, 0);
  CHECK(x && z && log.windows.size() == 2 && x->spec.final && x->spec.layers == 4,
        "example: one final window of four layers per basis");
  if (!x || !z) return;
  TileBits events[4];
  events[1].set(8);
  events[2].set(16);
  for (int l = 0; l < 4; ++l) {
    CHECK(x->spec.defects[l] == events[l] && z->spec.defects[l].none(),
          "example: events of layer %d", l);
  }
  CHECK(x->spec.erasures[1] == image_of(d, Basis::X, {q11}) &&
            x->spec.erasures[2] == image_of(d, Basis::X, {q11}) &&
            z->spec.erasures[1] == image_of(d, Basis::Z, {q11}) &&
            z->spec.erasures[2] == image_of(d, Basis::Z, {q11}) && x->spec.erasures[3].none(),
        "example: (1, 1) erased in rounds 1 and 2 of both bases");
  CHECK(x->spec.time_erasures[1] == tiles_of(geometry, {x22}) && z->spec.time_erasures[1].none(),
        "example: up edge of tile 16 in layer 1 of the X window");
  const std::vector<PeelEdge> x_edges = {{2, 16, kPortDown}, {1, 16, kPortNW}};
  CHECK(x->result.growth_steps == 0 && x->edges == x_edges && z->result.growth_steps == 0 &&
            z->edges.empty(),
        "example: X decode %d steps %zu edges, Z decode %d steps", x->result.growth_steps,
        x->edges.size(), z->result.growth_steps);
  const std::vector<std::vector<int>> masks = {{}, {q11}, {}, {}};
  CHECK(std::get<1>(flagged) == masks && !std::get<2>(flagged),
        "example: X record of round 1 flips (1, 1), no logical error");

  // Without the flags the two events reach opposite boundaries
  const auto unflagged = run(false);
  const Captured* x_off = std::get<0>(unflagged).find(Basis::X, 0);
  const std::vector<std::vector<int>> masks_off = {{}, {0}, {5}, {}};
  CHECK(x_off && x_off->result.growth_steps == 2 && std::get<1>(unflagged) == masks_off &&
            std::get<2>(unflagged),
        "example without flags: %d steps, a logical Z", x_off ? x_off->result.growth_steps : -1);
  std::printf("leakage example: d = 3, (1, 1) and X(2, 2) leak in round 1\n");
}

// Pauli of a qubit from its X and Z error bits: 0 I, 1 X, 2 Y, 3 Z
int pauli_of(const NoisyStream& source, int q) {
  const bool x = source.x_errors()[q];
  const bool z = source.z_errors()[q];
  return x ? (z ? 2 : 1) : (z ? 3 : 0);
}

// Pauli that takes a qubit from one error state to the next
int pauli_step(int before, int after) {
  static const int bits[4][2] = {{0, 0}, {1, 0}, {1, 1}, {0, 1}};  // X, Z bits
  const int x = bits[before][0] ^ bits[after][0];
  const int z = bits[before][1] ^ bits[after][1];
  return x ? (z ? 2 : 1) : (z ? 3 : 0);
}

void test_leak_noise() {
  // The other draws stay as they are: outside the leaked qubits and flagged
  // measurements, a stream with leakage sees exactly the flips of one without
  int compared = 0;
  for (int mode = 0; mode < 2; ++mode) {
    const int d = 5;
    const Geometry geometry(d);
    NoiseRates rates = mode == 0 ? NoiseRates::phenomenological(0.05, 0.04)
                                 : NoiseRates::depolarizing(0.06, 0.04);
    rates.erasure = true;
    rates.erase = 0.03;
    NoiseRates leaky = rates;
    leaky.leak = 0.1;
    NoisyStream plain(d, rates, 11);
    NoisyStream leaking(d, leaky, 11);
    std::vector<int> before_plain(d * d, 0);
    std::vector<int> before_leaking(d * d, 0);
    std::vector<uint8_t> flagged_before(d * d, 0);
    for (int r = 0; r < 40; ++r) {
      const bool final = r % 8 == 7;
      const RoundInput a = plain.round(final);
      const RoundInput b = leaking.round(final);
      CHECK(a.leak_data.empty() && a.leak_meas_x.empty() && a.leak_meas_z.empty(),
            "no flag vectors without leakage");
      CHECK(b.leak_data.size() == 25u && b.leak_meas_x.size() == 12u && b.leak_meas_z.size() == 12u,
            "flag vectors sized in round %d", r);
      CHECK(a.erasure == b.erasure, "mode %d round %d: erasures differ", mode, r);
      for (int q = 0; q < d * d; ++q) {
        const int after_plain = pauli_of(plain, q);
        const int after_leaking = pauli_of(leaking, q);
        if (!b.leak_data[q] && !flagged_before[q]) {
          CHECK(pauli_step(before_plain[q], after_plain) ==
                    pauli_step(before_leaking[q], after_leaking),
                "mode %d round %d qubit %d: data flip differs", mode, r, q);
          ++compared;
        }
        before_plain[q] = after_plain;
        before_leaking[q] = after_leaking;
        flagged_before[q] = final ? 0 : b.leak_data[q];
      }
      for (int b_index = 0; b_index < 2; ++b_index) {
        const Basis basis = b_index == 0 ? Basis::X : Basis::Z;
        const std::vector<uint8_t>& errors_a = b_index == 0 ? plain.z_errors() : plain.x_errors();
        const std::vector<uint8_t>& errors_b =
            b_index == 0 ? leaking.z_errors() : leaking.x_errors();
        const std::vector<uint8_t> clean_a = raw_syndrome(geometry, basis, errors_a);
        const std::vector<uint8_t> clean_b = raw_syndrome(geometry, basis, errors_b);
        const std::vector<uint8_t>& out_a = b_index == 0 ? a.x : a.z;
        const std::vector<uint8_t>& out_b = b_index == 0 ? b.x : b.z;
        const std::vector<uint8_t>& flags = b_index == 0 ? b.leak_meas_x : b.leak_meas_z;
        for (size_t i = 0; i < out_a.size(); ++i) {
          if (flags[i]) continue;
          CHECK((out_a[i] ^ clean_a[i]) == (out_b[i] ^ clean_b[i]),
                "mode %d round %d: measurement flip %zu differs", mode, r, i);
          ++compared;
        }
      }
      if (final) {
        plain.reset();
        leaking.reset();
        std::fill(before_plain.begin(), before_plain.end(), 0);
        std::fill(before_leaking.begin(), before_leaking.end(), 0);
      }
    }
  }

  // Leakage alone: flag rates, the two random Paulis, random flagged outcomes
  {
    const int d = 9;
    const Geometry geometry(d);
    NoiseRates rates;
    rates.leak = 0.05;
    NoisyStream source(d, rates, 21);
    long data_flags = 0;
    long measure_flags = 0;
    long wrong_flagged = 0;
    long stray = 0;
    std::array<long, 4> first{};
    std::array<long, 4> second{};
    std::vector<int> before(d * d, 0);
    std::vector<uint8_t> flagged_before(d * d, 0);
    const int rounds = 4000;
    for (int r = 0; r < rounds; ++r) {
      const RoundInput round = source.round(false);
      for (int q = 0; q < d * d; ++q) {
        const int after = pauli_of(source, q);
        const int step = pauli_step(before[q], after);
        if (round.leak_data[q] && !flagged_before[q]) ++first[step];
        if (!round.leak_data[q] && flagged_before[q]) ++second[step];
        if (!round.leak_data[q] && !flagged_before[q]) stray += step != 0;
        data_flags += round.leak_data[q];
        before[q] = after;
        flagged_before[q] = round.leak_data[q];
      }
      for (int b = 0; b < 2; ++b) {
        const Basis basis = b == 0 ? Basis::X : Basis::Z;
        const std::vector<uint8_t> clean =
            raw_syndrome(geometry, basis, b == 0 ? source.z_errors() : source.x_errors());
        const std::vector<uint8_t>& out = b == 0 ? round.x : round.z;
        const std::vector<uint8_t>& flags = b == 0 ? round.leak_meas_x : round.leak_meas_z;
        for (size_t i = 0; i < out.size(); ++i) {
          measure_flags += flags[i];
          if (flags[i]) wrong_flagged += out[i] != clean[i];
          if (!flags[i]) stray += out[i] != clean[i];
        }
      }
    }
    const double data_rate = static_cast<double>(data_flags) / (rounds * d * d);
    const double measure_rate = static_cast<double>(measure_flags) / (rounds * (d * d - 1));
    CHECK(std::fabs(data_rate - 0.05) < 0.003 && std::fabs(measure_rate - 0.05) < 0.003,
          "flag rates %.4f and %.4f, expected 0.05", data_rate, measure_rate);
    CHECK(stray == 0, "%ld flips outside leaked qubits and flagged outcomes", stray);
    const double wrong = static_cast<double>(wrong_flagged) / measure_flags;
    CHECK(std::fabs(wrong - 0.5) < 0.02, "flagged outcomes wrong %.3f of the time", wrong);
    for (int pauli = 0; pauli < 4; ++pauli) {
      const double a = static_cast<double>(first[pauli]) / (first[0] + first[1] + first[2] + first[3]);
      const double b =
          static_cast<double>(second[pauli]) / (second[0] + second[1] + second[2] + second[3]);
      CHECK(std::fabs(a - 0.25) < 0.02 && std::fabs(b - 0.25) < 0.02,
            "Pauli %d: %.3f when leaking, %.3f in the next round", pauli, a, b);
    }
  }

  // The final round: no new flag, the second Pauli still applies
  {
    const int d = 5;
    const Geometry geometry(d);
    NoiseRates rates;
    rates.leak = 1.0;
    NoisyStream source(d, rates, 31);
    const RoundInput noisy = source.round(false);
    CHECK(noisy.leak_data == std::vector<uint8_t>(25, 1) &&
              noisy.leak_meas_x == std::vector<uint8_t>(12, 1),
          "p_L = 1 flags every qubit");
    std::vector<int> before(25);
    for (int q = 0; q < 25; ++q) before[q] = pauli_of(source, q);
    const RoundInput last = source.round(true);
    int changed = 0;
    for (int q = 0; q < 25; ++q) changed += pauli_of(source, q) != before[q];
    CHECK(last.leak_data == std::vector<uint8_t>(25, 0) &&
              last.leak_meas_x == std::vector<uint8_t>(12, 0) &&
              last.leak_meas_z == std::vector<uint8_t>(12, 0),
          "the final round flags nothing");
    CHECK(changed > 10 && changed < 25, "%d of 25 qubits take their second Pauli", changed);
    CHECK(last.x == raw_syndrome(geometry, Basis::X, source.z_errors()) &&
              last.z == raw_syndrome(geometry, Basis::Z, source.x_errors()),
          "the final round is measured without error");
    source.round(false);
    source.reset();
    source.round(true);
    bool clean = true;
    for (int q = 0; q < 25; ++q) clean = clean && pauli_of(source, q) == 0;
    CHECK(clean, "reset forgets the qubits still to return");
  }
  std::printf("leakage noise: %d draws the same as without leakage, flag rates, Paulis, final "
              "round\n",
              compared);
}

}  // namespace

int main() {
  const auto start = std::chrono::steady_clock::now();
  const std::pair<const char*, void (*)()> tests[] = {
      {"geometry", test_geometry},
      {"hand cases", test_hand_cases},
      {"random windows", test_random_windows},
      {"streams", test_streams},
      {"build sizes", test_build_sizes},
      {"epochs", test_epochs},
      {"weight classes", test_weight_classes},
      {"weight boundaries", test_weight_boundaries},
      {"weights from ppm", test_weights_from_ppm},
      {"weight staging", test_weight_staging},
      {"noise classes", test_noise_classes},
      {"weighted random windows", test_random_weighted_windows},
      {"definitions file", test_definitions_file},
      {"correlation set", test_correlation_config},
      {"widening", test_widening},
      {"correlation review", test_correlation_review},
      {"correlation with erasure and weights", test_correlation_erasure_weights},
      {"correlation random", test_correlation_random},
      {"Pauli noise", test_pauli_noise},
      {"time erasures", test_time_erasures},
      {"leakage set", test_leak_config},
      {"held flags", test_leak_held_flags},
      {"leakage time erasures", test_leak_time_erasures},
      {"LEAK_ROUNDS", test_leak_rounds_counter},
      {"leakage random", test_leak_random},
      {"leakage example", test_leak_example},
      {"leakage noise", test_leak_noise},
  };
  for (const auto& test : tests) {
    try {
      test.second();
    } catch (const ModelError& error) {
      ++failures;
      std::printf("FAIL %s: %s\n", test.first, error.what());
    }
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("test-model: %d checks, %d failed, %.1f s\n", checks, failures, seconds);
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures == 0 ? 0 : 1;
}
