// Unit tests of the reference model
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include <unistd.h>

#include "kuf_model.h"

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

WindowSpec single_layer(int distance, std::vector<int> defect_tiles) {
  WindowSpec spec;
  spec.distance = distance;
  spec.layers = 1;
  spec.commit_layers = 1;
  spec.final = true;
  spec.code_capacity = true;
  spec.defects.assign(1, TileBits());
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
    CHECK(((w8 >> (kWordHalfLsb + kPortSE)) & 1) && ((w16 >> (kWordHalfLsb + kPortNW)) & 1),
          "erased halves %s / %s", word_to_string(w8).c_str(), word_to_string(w16).c_str());
    CHECK(((w8 >> kWordErasure) & 1) && ((w8 >> kWordBusy) & 1), "erasure and busy bits");
    CHECK(((w8 >> kWordParity) & 1) && ((w8 >> kWordDefect) & 1), "parity from defect");
    CHECK((w8 & kWordRootMask) == 9, "root of tile 8 is its ID");
  }
  {
    WindowSpec spec = single_layer(3, {8});
    spec.erasures.assign(1, DataBits());
    spec.erasures[0].set(1 * kDataCols + 0);
    expect_mask("erased boundary", spec, 0, {{1, 0}}, {{0, 8, kPortSW}});
  }

  // Measurement error across the commit line: write-back, no data correction
  {
    WindowSpec spec;
    spec.distance = 5;
    spec.layers = 4;
    spec.commit_layers = 2;
    spec.final = false;
    spec.defects.assign(4, TileBits());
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
    WindowSpec spec;
    spec.distance = 5;
    spec.layers = 4;
    spec.commit_layers = 2;
    spec.final = false;
    spec.defects.assign(4, TileBits());
    spec.defects[2].set(17);
    spec.defects[3].set(17);
    WindowDecoder decoder(spec);
    decoder.run();
    CHECK(decoder.result().clusters == 0 && decoder.result().writeback.none(),
          "buffer-region cluster is not peeled");
  }

  // A lone defect in the newest layer reaches the open time boundary
  {
    WindowSpec spec;
    spec.distance = 5;
    spec.layers = 2;
    spec.commit_layers = 1;
    spec.final = false;
    spec.defects.assign(2, TileBits());
    spec.defects[1].set(17);
    WindowDecoder decoder(spec);
    decoder.run();
    const uint32_t w = decoder.word(1, 17);
    CHECK((w & kWordRootMask) == 0 && ((w >> kWordBhalf) & 1), "open time boundary: %s",
          word_to_string(w).c_str());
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
      const uint32_t grow1 = phases[3].words[8];
      CHECK(((grow1 >> kWordHalfLsb) & 0x3f) == 0x0f && !((grow1 >> kWordBhalf) & 1),
            "after first GROW: %s", word_to_string(grow1).c_str());
      CHECK(((grow1 >> kWordParity) & 1), "root keeps parity after GROW");
      CHECK(!((phases[3].words[0] >> kWordHalfLsb) & 0x3f), "tile 0 untouched after step 1");
      CHECK(((phases[3].words[0] >> kWordBusy) & 1) && ((phases[3].words[16] >> kWordBusy) & 1) &&
                ((grow1 >> kWordBusy) & 1) && !((phases[3].words[24] >> kWordBusy) & 1),
            "busy at both ends of changed edges after GROW");
      CHECK(!((phases[1].words[8] >> kWordBusy) & 1), "busy clear after MERGE");
      const uint32_t grow2 = phases[6].words[0];
      CHECK(((grow2 >> (kWordHalfLsb + kPortSW)) & 1), "far half on tile 0 after step 2");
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

// Raw stabilizer values of physical errors, packet order
std::vector<uint8_t> raw_syndrome(const Geometry& geometry, Basis basis,
                                  const std::vector<uint8_t>& errors) {
  const int d = geometry.distance();
  DataBits image;
  for (int r = 0; r < d; ++r) {
    for (int c = 0; c < d; ++c) {
      if (errors[r * d + c]) image.set(geometry.array_position(basis, r, c));
    }
  }
  const TileBits s = syndrome_of(geometry, image);
  std::vector<uint8_t> out(geometry.code_tiles());
  for (int i = 0; i < geometry.code_tiles(); ++i) out[i] = s[geometry.tile_of_index(i)];
  return out;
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
      {"KUF_W_HALF_LSB", kWordHalfLsb},
      {"KUF_W_DEFECT", kWordDefect},
      {"KUF_W_PARITY", kWordParity},
      {"KUF_W_ERASURE", kWordErasure},
      {"KUF_W_BUSY", kWordBusy},
      {"KUF_W_BHALF", kWordBhalf},
  };
  for (const auto& mirror : mirrors) {
    CHECK(header.integer(mirror.first) == mirror.second, "%s is %d in the header, %d in the model",
          mirror.first, header.integer(mirror.first), mirror.second);
  }
  const int root_bits = header.integer("KUF_W_ROOT_MSB") - header.integer("KUF_W_ROOT_LSB") + 1;
  CHECK(kWordRootMask == (1u << root_bits) - 1, "root field of %d bits", root_bits);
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

}  // namespace

int main() {
  const auto start = std::chrono::steady_clock::now();
  test_geometry();
  test_hand_cases();
  test_random_windows();
  test_streams();
  test_build_sizes();
  test_epochs();
  try {
    test_definitions_file();
  } catch (const ModelError& error) {
    ++failures;
    std::printf("FAIL definitions file: %s\n", error.what());
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("test-model: %d checks, %d failed, %.1f s\n", checks, failures, seconds);
  std::printf("%d passed, %d failed\n", checks - failures, failures);
  return failures == 0 ? 0 : 1;
}
