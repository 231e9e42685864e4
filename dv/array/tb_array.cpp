// Tile array testbench: phase-by-phase comparison with the reference model
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkuf_tile_array.h"
#include "kuf_model.h"
#include "kuf_window_spec.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// The array's parameters live in its own class when a checker is bound to
// it, and in the root class when the simulator inlines it.
#if __has_include("Vkuf_tile_array_kuf_tile_array.h")
#include "Vkuf_tile_array_kuf_tile_array.h"
#define ARRAY_PARAM(name) (Vkuf_tile_array_kuf_tile_array::name)
#else
#include "Vkuf_tile_array___024root.h"
#define ARRAY_PARAM(name) (Vkuf_tile_array___024root::kuf_tile_array__DOT__##name)
#endif

namespace {

const int CMD_DEPTH = ARRAY_PARAM(CMD_DEPTH);
const int PIPE_DEPTH = ARRAY_PARAM(PIPE_DEPTH);
const int CPL_DEPTH = ARRAY_PARAM(CPL_DEPTH);
// The odd flag reaches the root one cycle after the holdoff, so a phase
// needs two quiet cycles even where the trees are one level deep
const int QUIET_CYCLES = std::max(CPL_DEPTH, 2);
const int ACC_LATENCY = ARRAY_PARAM(ACC_LATENCY);
const int MIN_DEPTH = ARRAY_PARAM(MIN_DEPTH);
const int ARRAY_ROWS = ARRAY_PARAM(ROWS);
const int ARRAY_SLOTS = ARRAY_PARAM(SLOTS);
const int ARRAY_TILES = ARRAY_PARAM(TILES);
const int ARRAY_LAYERS = ARRAY_PARAM(LAYERS);
const int ARRAY_DATA_COLS = 2 * ARRAY_SLOTS + 1;

// The model numbers tiles and IDs of the full 18 x 8 array. A smaller build
// keeps row-major order, so every ID maps to one of the same rank.
int array_tile(int tile) { return (tile / kuf::kSlots) * ARRAY_SLOTS + tile % kuf::kSlots; }

int array_position(int position) {
  return (position / kuf::kDataCols) * ARRAY_DATA_COLS + position % kuf::kDataCols;
}

uint32_t array_id(uint32_t id) {
  if (id == 0) return 0;
  const uint32_t layer = (id - 1) / kuf::kTiles;
  return 1 + layer * ARRAY_TILES + array_tile(static_cast<int>((id - 1) % kuf::kTiles));
}

uint32_t array_word(uint32_t word) {
  return (word & ~kuf::kWordRootMask) | array_id(word & kuf::kWordRootMask);
}

int max_distance_of_array() {
  return std::min(2 * ARRAY_SLOTS + 1, ARRAY_ROWS - 1);
}

// Encodings of the shared RTL header
const int CMD_NOP = 0;
const int CMD_LOAD = 1;
const int CMD_MERGE = 2;
const int CMD_GROW = 4;
const int CMD_PEEL = 5;
const int ACC_READ = 0;
const int ACC_MARK = 1;
const int ACC_READ_MARK = 2;
const int ACC_TOGGLE_PAR = 3;
const int MIN_DEFECT = 0;
const int MIN_BOUNDARY = 1;

const int kPhaseWatchdog = 20000;
const int kMaxReports = 8;

int failures = 0;
int cases_run = 0;
int cases_failed = 0;

// Ports up to 64 bits are plain integers, wider ones word arrays
template <typename Port>
void clear_wide(Port& port) {
  if constexpr (std::is_integral<Port>::value) {
    port = 0;
  } else {
    for (size_t i = 0; i < sizeof(port) / sizeof(port[0]); ++i) port[i] = 0;
  }
}

template <typename Port>
void set_wide(Port& port, int bit) {
  if constexpr (std::is_integral<Port>::value) {
    port |= static_cast<Port>(1) << bit;
  } else {
    port[bit / 32] |= 1u << (bit % 32);
  }
}

struct Case {
  std::string name;
  kuf::WindowSpec spec;
  int cfg_lead = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vkuf_tile_array{context}), rng_(seed) {
    top_->scan_en = 0;
  }

  void reset() {
    idle();
    top_->rst_n = 0;
    top_->token_ready = 0;
    top_->min_mode = MIN_DEFECT;
    for (int i = 0; i < 8; ++i) step();
    top_->rst_n = 1;
    for (int i = 0; i < 4; ++i) step();
  }

  // Runs one window through every phase and stops at the first mismatch. With
  // tight set, MERGE follows the last load beat after PIPE_DEPTH + 1 cycles as
  // the window manager issues it, and the state after LOAD is not read.
  bool run_case(const Case& c, bool tight) {
    failed_ = false;
    reports_ = 0;
    name_ = c.name;
    kuf::WindowDecoder model(c.spec, false);

    // A skipped PEEL leaves every tile in MERGE, where the tiles take turns
    // between the scan and the parity probe each cycle from the last command
    // on. We move the LOAD onto a scan turn so the no-PEEL case does not
    // depend on the length of the decode before it.
    if (skip_peel_ && ((cycle_ + cfg_lead_ - last_command_) % 2) == 0) step();
    configure(c.spec);
    for (int i = 0; i < cfg_lead_; ++i) step();

    model.load();
    if (!load(c.spec, tight)) return false;
    if (!tight && !compare(model, "LOAD")) return false;

    int steps = 0;
    for (;;) {
      const bool odd = model.merge();
      if (!phase(CMD_MERGE)) return false;
      const bool odd_at_end = end_odd_;
      if (!compare(model, "MERGE")) return false;
      if (odd_at_end != odd || static_cast<bool>(top_->cpl_odd) != odd) {
        fail("step %d: cpl_odd %d at the end of MERGE and %d after the reads, model expects %d",
             steps, odd_at_end, top_->cpl_odd, odd);
        report_odd_roots();
        return false;
      }
      if (!odd) break;

      // One GROW floods the odd flag and grows, which ends in the state of
      // the model's ODD and GROW phases run in turn
      model.odd();
      model.grow();
      if (!phase(CMD_GROW)) return false;
      if (!compare(model, "GROW")) return false;
      ++steps;
    }
    if (!skip_peel_) {
      top_->cmd_valid = 1;
      top_->cmd_code = CMD_PEEL;
      step();
      if (!check_min(model)) return false;
    }
    model.peel();
    if (!skip_peel_ && !peel_through_bus(model)) return false;
    model.commit();
    model.check_invariants();
    growth_steps_ = steps;
    return true;
  }

  int growth_steps() const { return growth_steps_; }
  long peel_edges() const { return peel_edges_; }
  long contact_passes() const { return contact_passes_; }
  uint64_t cycle() const { return cycle_; }

 private:
  void idle() {
    top_->cmd_valid = 0;
    top_->cmd_code = CMD_NOP;
    top_->load_valid = 0;
    top_->acc_valid = 0;
    top_->acc_op = ACC_READ;
  }

  void step() {
    top_->clk = 0;
    top_->eval();
    top_->contextp()->timeInc(1);
    top_->clk = 1;
    top_->eval();
    top_->contextp()->timeInc(1);
    ++cycle_;
    idle();
  }

  template <typename... Args>
  void fail(const char* format, Args... args) {
    ++failures;
    failed_ = true;
    if (reports_++ >= kMaxReports) return;
    std::printf("FAIL [%s] ", name_.c_str());
    std::printf(format, args...);
    std::printf("\n");
  }

  void configure(const kuf::WindowSpec& spec) {
    layers_ = spec.layers;
    top_->cfg_distance = spec.distance;
    top_->cfg_layers = spec.layers;
    top_->cfg_commit_layers = spec.commit_layers;
    top_->cfg_final = spec.final;
    top_->cfg_time_edges = !spec.code_capacity;
    top_->cfg_basis = spec.basis == kuf::Basis::Z;
    uint32_t weights = 0;
    for (int c = 0; c < kuf::kClasses; ++c) weights |= static_cast<uint32_t>(spec.weights[c]) << (3 * c);
    top_->cfg_weights = weights;
  }

  bool load(const kuf::WindowSpec& spec, bool tight) {
    top_->cmd_valid = 1;
    top_->cmd_code = CMD_LOAD;
    step();
    for (int layer = 0; layer < spec.layers; ++layer) {
      clear_wide(top_->load_defect);
      clear_wide(top_->load_erasure);
      clear_wide(top_->load_time_erasure);
      for (int t = 0; t < kuf::kTiles; ++t) {
        if (spec.defects[layer][t]) set_wide(top_->load_defect, array_tile(t));
      }
      if (!spec.erasures.empty()) {
        for (int p = 0; p < kuf::kDataBits; ++p) {
          if (spec.erasures[layer][p]) set_wide(top_->load_erasure, array_position(p));
        }
      }
      if (!spec.time_erasures.empty()) {
        for (int t = 0; t < kuf::kTiles; ++t) {
          if (spec.time_erasures[layer][t]) set_wide(top_->load_time_erasure, array_tile(t));
        }
      }
      top_->load_valid = 1;
      top_->load_layer = layer;
      step();
      step();
    }
    clear_wide(top_->load_defect);
    clear_wide(top_->load_erasure);
    clear_wide(top_->load_time_erasure);
    const uint64_t last_beat = cycle_ - 2;
    if (tight) {
      while (cycle_ < last_beat + PIPE_DEPTH + 1) step();
      return true;
    }
    return wait_quiet("LOAD", last_beat);
  }

  // Ends a phase by the completion rule, delivering tokens as parity toggles
  bool wait_quiet(const char* what, uint64_t issued) {
    const uint64_t start = cycle_;
    uint64_t count_from = issued + CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH;
    int quiet = 0;
    std::deque<int> toggles;
    std::uniform_int_distribution<int> percent(0, 99);
    while (quiet < QUIET_CYCLES) {
      const bool ready = percent(rng_) < 70;
      top_->token_ready = ready;
      top_->eval();
      if (top_->token_valid && ready) {
        const int root = top_->token_root;
        if (std::strcmp(what, "MERGE") != 0) {
          fail("%s: token for root %d, tokens belong to MERGE only", what, root);
        }
        if (root != 0 && (root - 1) / ARRAY_TILES >= layers_) {
          fail("%s: token for root %d in layer %d, the window loads %d layers", what, root,
               (root - 1) / ARRAY_TILES, layers_);
        }
        if (root != 0) toggles.push_back(root);
      }
      bool toggled = false;
      if (!toggles.empty()) {
        const int id = toggles.front() - 1;
        toggles.pop_front();
        top_->acc_valid = 1;
        top_->acc_op = ACC_TOGGLE_PAR;
        top_->acc_layer = id / ARRAY_TILES;
        top_->acc_tile = id % ARRAY_TILES;
        toggled = true;
      }
      const uint64_t now = cycle_;
      step();
      top_->token_ready = 0;
      if (toggled) count_from = std::max(count_from, now + CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH);
      const bool active = top_->cpl_active || top_->token_valid || !toggles.empty();
      if (cycle_ >= count_from) {
        quiet = active ? 0 : quiet + 1;
      }
      if (cycle_ - start > static_cast<uint64_t>(kPhaseWatchdog)) {
        fail("%s: still active after %d cycles (cycle watchdog)", what, kPhaseWatchdog);
        return false;
      }
    }
    end_odd_ = top_->cpl_odd;
    return true;
  }

  bool phase(int code) {
    top_->cmd_valid = 1;
    top_->cmd_code = code;
    const uint64_t issued = cycle_;
    last_command_ = issued;
    step();
    static const char* names[] = {"NOP", "LOAD", "MERGE", "code 3", "GROW", "PEEL"};
    if (verbose_) {
      std::printf("  %s issued at cycle %llu\n", names[code], static_cast<unsigned long long>(issued));
      std::fflush(stdout);
    }
    return wait_quiet(names[code], issued);
  }

  struct Response {
    uint32_t word;
    uint32_t down_full;
    uint32_t far_visited;
    uint32_t role_edge;
    uint32_t role_boundary;
  };

  // Full bit of a port as the peeling engine reads it
  static bool response_full(const Response& r, int port) {
    if (port == kuf::kPortDown) return r.down_full != 0;
    return ((r.word >> (kuf::kWordFullLsb + port)) & 1) != 0;
  }

  // One access at a time, waiting for its response or for its mark to land
  bool single_access(int op, int layer, int tile, Response* out);

  // Walks the clusters as the peeling engine does, from the array's own
  // state, and compares the emitted edges with the model's.
  bool peel_through_bus(const kuf::WindowDecoder& model);

  // Pipelined READ of every listed vertex-layer
  bool read_all(const std::vector<std::pair<int, int>>& targets, std::vector<Response>& out) {
    out.clear();
    const size_t total = targets.size();
    size_t issued = 0;
    uint64_t steps = 0;
    std::vector<uint64_t> issue_step;
    while (out.size() < total) {
      if (issued < total) {
        top_->acc_valid = 1;
        top_->acc_op = ACC_READ;
        top_->acc_layer = targets[issued].first;
        top_->acc_tile = array_tile(targets[issued].second);
        issue_step.push_back(steps);
        ++issued;
      }
      step();
      ++steps;
      if (top_->acc_resp_valid) {
        if (out.size() >= issued) {
          fail("response without a request");
          return false;
        }
        const uint64_t latency = steps - issue_step[out.size()];
        if (latency != static_cast<uint64_t>(ACC_LATENCY)) {
          fail("READ response after %llu cycles, ACC_LATENCY is %d",
               static_cast<unsigned long long>(latency), ACC_LATENCY);
          return false;
        }
        out.push_back({top_->acc_resp_word, top_->acc_resp_down_full, top_->acc_resp_far_visited,
                       top_->acc_resp_role_edge, top_->acc_resp_role_boundary});
      }
      if (steps > total + 4 * static_cast<uint64_t>(ACC_LATENCY) + 16) {
        fail("%zu READ responses missing", total - out.size());
        return false;
      }
    }
    return true;
  }

  uint32_t model_word(const kuf::WindowDecoder& model, int layer, int tile) const {
    return model.word(layer, tile);
  }

  // Roots with parity 1 anywhere in the store, loaded layers or not
  void report_odd_roots() {
    std::vector<std::pair<int, int>> targets;
    for (int l = 0; l < ARRAY_LAYERS; ++l) {
      for (int t = 0; t < kuf::kTiles; ++t) {
        if (t / kuf::kSlots < ARRAY_ROWS && t % kuf::kSlots < ARRAY_SLOTS) targets.push_back({l, t});
      }
    }
    std::vector<Response> seen;
    if (!read_all(targets, seen)) return;
    int shown = 0;
    for (size_t i = 0; i < seen.size() && shown < 6; ++i) {
      const uint32_t w = seen[i].word;
      const uint32_t id = array_id(1 + targets[i].first * kuf::kTiles + targets[i].second);
      if (!((w >> kuf::kWordParity) & 1)) continue;
      ++shown;
      std::printf("    parity set at layer %d tile %d (root %s): %s\n", targets[i].first,
                  targets[i].second, (w & kuf::kWordRootMask) == id ? "itself" : "other",
                  kuf::word_to_string(w).c_str());
    }
  }

  // Expected access response of one vertex-layer
  Response expected(const kuf::WindowDecoder& model, int layer, int tile) const {
    Response r{array_word(model_word(model, layer, tile)), 0, 0, 0, 0};
    // The up bit of the layer below, whatever the role of the down port
    if (layer > 0) r.down_full = (model_word(model, layer - 1, tile) >> (kuf::kWordFullLsb + kuf::kPortUp)) & 1u;
    for (int port = 0; port < kuf::kPorts; ++port) {
      const kuf::Role role = model.role(layer, tile, port);
      if (role == kuf::kRoleOff) continue;
      r.role_edge |= 1u << port;
      if (role == kuf::kRoleBoundary) {
        r.role_boundary |= 1u << port;
        continue;
      }
      const int id = model.neighbour_id(layer, tile, port) - 1;
      const int far_layer = id / kuf::kTiles;
      const int far_tile = id % kuf::kTiles;
      const uint32_t far = model_word(model, far_layer, far_tile);
      r.far_visited |= ((far >> kuf::kWordBusy) & 1u) << port;
    }
    return r;
  }

  bool compare(const kuf::WindowDecoder& model, const char* phase_name) {
    std::vector<std::pair<int, int>> targets;
    for (int l = 0; l < model.spec().layers; ++l) {
      for (int t = 0; t < kuf::kTiles; ++t) {
        if (t / kuf::kSlots < ARRAY_ROWS && t % kuf::kSlots < ARRAY_SLOTS) {
          targets.push_back({l, t});
        }
      }
    }
    std::vector<Response> seen;
    if (!read_all(targets, seen)) return false;
    bool ok = true;
    for (size_t i = 0; i < targets.size(); ++i) {
      const int l = targets[i].first;
      const int t = targets[i].second;
      const Response want = expected(model, l, t);
      const Response& got = seen[i];
      if (got.word != want.word) {
        ok = false;
        fail("%s: word layer %d tile %d (array tile %d)\n    expected %s\n    seen     %s",
             phase_name, l, t, array_tile(t),
             kuf::word_to_string(want.word).c_str(), kuf::word_to_string(got.word).c_str());
      }
      if (got.down_full != want.down_full || got.far_visited != want.far_visited ||
          got.role_edge != want.role_edge || got.role_boundary != want.role_boundary) {
        ok = false;
        fail("%s: edges layer %d tile %d expected down full %d visited %02x edge %02x "
             "boundary %02x, seen %d %02x %02x %02x",
             phase_name, l, t, want.down_full, want.far_visited, want.role_edge,
             want.role_boundary, got.down_full, got.far_visited, got.role_edge,
             got.role_boundary);
      }
    }
    return ok;
  }

  // Vertex-layers whose boundary-role ports hold a full bit, which the
  // contact pass copies into parity
  static std::vector<uint8_t> contacts_of(const kuf::WindowDecoder& model) {
    const int layers = model.spec().layers;
    std::vector<uint8_t> contact(static_cast<size_t>(layers) * kuf::kTiles, 0);
    for (int l = 0; l < layers; ++l) {
      for (int t = 0; t < kuf::kTiles; ++t) {
        for (int port = 0; port < kuf::kPorts; ++port) {
          if (model.role(l, t, port) == kuf::kRoleBoundary && model.fully_grown(l, t, port)) {
            contact[l * kuf::kTiles + t] = 1;
          }
        }
      }
    }
    return contact;
  }

  // First unvisited vertex-layer of a min tree list, in the tree's order of
  // layer then array tile. Parity is clear in every loaded layer after the
  // last MERGE, so it holds exactly the contacts once the pass has run.
  static bool expected_min(const kuf::WindowDecoder& model, int mode,
                           const std::vector<uint8_t>& visited,
                           const std::vector<uint8_t>* contact, int* layer, int* tile) {
    const int layers = mode == MIN_DEFECT ? model.spec().commit_layers : model.spec().layers;
    for (int l = 0; l < layers; ++l) {
      for (int t = 0; t < kuf::kTiles; ++t) {
        const int v = l * kuf::kTiles + t;
        if (!model.geometry().in_code(t) || visited[v]) continue;
        const bool parity = contact && (*contact)[v];
        const bool defect = (model.word(l, t) >> kuf::kWordDefect) & 1;
        if (parity || (mode == MIN_DEFECT && defect)) {
          *layer = l;
          *tile = t;
          return true;
        }
      }
    }
    return false;
  }

  // Samples the min tree once it has settled from the last access and
  // compares it with the expected entry
  bool check_sample(const kuf::WindowDecoder& model, int mode, const std::vector<uint8_t>& visited,
                    const std::vector<uint8_t>* contact, const char* what, int* layer,
                    int* tile, bool* valid) {
    int want_layer = -1;
    int want_tile = -1;
    const bool want = expected_min(model, mode, visited, contact, &want_layer, &want_tile);
    top_->min_mode = mode;
    for (int i = 0; i < ACC_LATENCY + PIPE_DEPTH + MIN_DEPTH + 4; ++i) step();
    *valid = top_->min_valid;
    const int array_index = top_->min_tile;
    *layer = top_->min_layer;
    *tile = (array_index / ARRAY_SLOTS) * kuf::kSlots + array_index % ARRAY_SLOTS;
    if (*valid != want || (want && (*layer != want_layer || array_index != array_tile(want_tile)))) {
      fail("%s: min tree %s expected valid %d layer %d tile %d, seen valid %d layer %d tile %d",
           what, mode == MIN_DEFECT ? "DEFECT" : "BOUNDARY", want, want_layer,
           want ? array_tile(want_tile) : -1, *valid, *layer, array_index);
      return false;
    }
    return true;
  }

  // Straight after PEEL: the DEFECT list holds the commit-region defects, and
  // the BOUNDARY list is empty until the contact pass
  bool check_min(const kuf::WindowDecoder& model) {
    const std::vector<uint8_t> none(static_cast<size_t>(model.spec().layers) * kuf::kTiles, 0);
    int layer = 0;
    int tile = 0;
    bool valid = false;
    const bool ok = check_sample(model, MIN_DEFECT, none, nullptr, "PEEL", &layer, &tile, &valid) &&
                    check_sample(model, MIN_BOUNDARY, none, nullptr, "PEEL before the contact pass",
                                 &layer, &tile, &valid);
    top_->min_mode = MIN_DEFECT;
    return ok;
  }

  // Load beats for layers 0 to layers - 1 on consecutive cycles, as the
  // peeling engine drives them. The defect, erasure and time-erasure lanes
  // carry random values, which a contact beat must ignore. The time-erasure
  // lane draws from a generator of its own, so the other draws stay those of
  // the runs without it.
  void contact_pass() {
    std::uniform_int_distribution<int> bit(0, 1);
    for (int layer = 0; layer < layers_; ++layer) {
      clear_wide(top_->load_defect);
      clear_wide(top_->load_erasure);
      clear_wide(top_->load_time_erasure);
      for (int t = 0; t < ARRAY_TILES; ++t) {
        if (bit(rng_)) set_wide(top_->load_defect, t);
        if (time_erasures_ && bit(time_rng_)) set_wide(top_->load_time_erasure, t);
      }
      for (int p = 0; p < (ARRAY_ROWS - 1) * ARRAY_DATA_COLS; ++p) {
        if (bit(rng_)) set_wide(top_->load_erasure, p);
      }
      top_->load_valid = 1;
      top_->load_layer = layer;
      step();
    }
    clear_wide(top_->load_defect);
    clear_wide(top_->load_erasure);
    clear_wide(top_->load_time_erasure);
    ++contact_passes_;
  }

  std::unique_ptr<Vkuf_tile_array> top_;
  std::mt19937_64 rng_;
  std::mt19937_64 time_rng_{0x7e5eed};
  uint64_t cycle_ = 0;
  bool failed_ = false;
  int reports_ = 0;
  int growth_steps_ = 0;
  long peel_edges_ = 0;
  bool end_odd_ = false;
  int layers_ = 0;
  uint64_t last_command_ = 0;
  long contact_passes_ = 0;

 public:
  bool skip_peel_ = false;
  bool time_erasures_ = true;
  int cfg_lead_ = 0;
  bool verbose_ = false;
  std::string name_;
};

bool Bench::single_access(int op, int layer, int tile, Response* out) {
  top_->acc_valid = 1;
  top_->acc_op = op;
  top_->acc_layer = layer;
  top_->acc_tile = array_tile(tile);
  step();
  for (int wait = 1; wait < ACC_LATENCY; ++wait) step();
  const bool expect = op == ACC_READ || op == ACC_READ_MARK;
  if (static_cast<bool>(top_->acc_resp_valid) != expect) {
    fail("access op %d: response valid %d after ACC_LATENCY", op, top_->acc_resp_valid);
    return false;
  }
  if (out) {
    *out = {top_->acc_resp_word, top_->acc_resp_down_full, top_->acc_resp_far_visited,
            top_->acc_resp_role_edge, top_->acc_resp_role_boundary};
  }
  step();
  return true;
}

bool Bench::peel_through_bus(const kuf::WindowDecoder& model) {
  struct Entry {
    int layer;
    int tile;  // -1 for the boundary
    int parent;
    int port;
    bool defect;
  };
  const kuf::Geometry& geometry = model.geometry();
  const int layers = model.spec().layers;
  std::vector<kuf::PeelEdge> edges;
  std::vector<uint8_t> visited(static_cast<size_t>(layers) * kuf::kTiles, 0);
  const std::vector<uint8_t> contact = contacts_of(model);
  const std::vector<uint8_t>* parity = nullptr;
  auto mark = [&](int layer, int tile) {
    if (layer >= 0 && layer < layers) visited[layer * kuf::kTiles + tile] = 1;
  };
  auto sample_min = [&](int mode, const char* what, int& layer, int& tile, bool& valid) {
    return check_sample(model, mode, visited, parity, what, &layer, &tile, &valid);
  };
  for (int clusters = 0;; ++clusters) {
    if (clusters > layers * kuf::kTiles) {
      fail("peel: min tree never runs dry");
      return false;
    }
    int layer = 0;
    int tile = 0;
    bool valid = false;
    if (!sample_min(MIN_DEFECT, "peel", layer, tile, valid)) return false;
    if (!valid) break;
    Response start;
    if (!single_access(ACC_READ, layer, tile, &start)) return false;
    const uint32_t root = start.word & kuf::kWordRootMask;
    std::vector<Entry> list;
    if (root != 0) {
      const int id = static_cast<int>(root) - 1;
      const int root_layer = id / ARRAY_TILES;
      const int index = id % ARRAY_TILES;
      const int root_tile = (index / ARRAY_SLOTS) * kuf::kSlots + index % ARRAY_SLOTS;
      Response r;
      if (!single_access(ACC_READ_MARK, root_layer, root_tile, &r)) return false;
      mark(root_layer, root_tile);
      list.push_back({root_layer, root_tile, -1, -1, ((r.word >> kuf::kWordDefect) & 1) != 0});
    } else {
      // Only one cluster has the boundary root, so the pass runs once
      if (parity) {
        fail("peel: second cluster with the boundary root at layer %d tile %d", layer, tile);
        return false;
      }
      list.push_back({-1, -1, -1, -1, false});
      contact_pass();
      parity = &contact;

      // Until the contacts are marked the DEFECT list holds them too
      int seen_layer = 0;
      int seen_tile = 0;
      bool seen = false;
      if (!sample_min(MIN_DEFECT, "peel after the contact pass", seen_layer, seen_tile, seen)) {
        return false;
      }
      int child_layer = 0;
      int child_tile = 0;
      size_t gathered = 0;
      for (;;) {
        if (!sample_min(MIN_BOUNDARY, "peel gather", child_layer, child_tile, seen)) return false;
        if (!seen) break;
        Response r;
        if (!single_access(ACC_READ_MARK, child_layer, child_tile, &r)) return false;
        mark(child_layer, child_tile);
        ++gathered;
        if (!((r.word >> kuf::kWordParity) & 1)) {
          fail("peel: contact vertex at layer %d tile %d read with parity clear", child_layer,
               child_tile);
          return false;
        }
        int port = -1;
        for (int p = 0; p < kuf::kPorts && port < 0; ++p) {
          const bool grown = ((r.role_boundary >> p) & 1) && response_full(r, p);
          if (grown) port = p;
        }
        if (port < 0) {
          fail("peel: min tree BOUNDARY offered layer %d tile %d without a grown boundary edge",
               child_layer, child_tile);
          return false;
        }
        list.push_back({child_layer, child_tile, 0, port, ((r.word >> kuf::kWordDefect) & 1) != 0});
        if (list.size() > static_cast<size_t>(model.spec().layers * kuf::kTiles)) {
          fail("peel: min tree BOUNDARY offers a marked vertex again");
          return false;
        }
      }
      const size_t contacts = static_cast<size_t>(std::count(contact.begin(), contact.end(), 1));
      if (gathered != contacts) {
        fail("peel: gathered %zu contact vertices, the model has %zu", gathered, contacts);
        return false;
      }
      top_->min_mode = MIN_DEFECT;
    }

    // Breadth first over grown edges in the fixed edge order
    for (size_t k = 0; k < list.size(); ++k) {
      if (list[k].tile < 0) continue;
      Response r;
      if (!single_access(ACC_READ, list[k].layer, list[k].tile, &r)) return false;
      std::vector<int> order;
      for (int p = 0; p < kuf::kPorts; ++p) {
        if ((r.role_boundary >> p) & 1) order.push_back(p);
      }
      for (int p : {kuf::kPortDown, kuf::kPortNW, kuf::kPortNE, kuf::kPortSW, kuf::kPortSE,
                    kuf::kPortUp}) {
        if (((r.role_edge >> p) & 1) && !((r.role_boundary >> p) & 1)) order.push_back(p);
      }
      for (int p : order) {
        const bool grown = ((r.role_edge >> p) & 1) && response_full(r, p);
        if (!grown || ((r.role_boundary >> p) & 1) || ((r.far_visited >> p) & 1)) continue;
        int child_layer = list[k].layer;
        int child_tile = list[k].tile;
        int child_port;
        if (p < kuf::kLinks) {
          child_tile = geometry.neighbour(list[k].tile, p);
          child_port = 3 - p;
        } else if (p == kuf::kPortUp) {
          ++child_layer;
          child_port = kuf::kPortDown;
        } else {
          --child_layer;
          child_port = kuf::kPortUp;
        }
        Response c;
        if (!single_access(ACC_READ_MARK, child_layer, child_tile, &c)) return false;
        mark(child_layer, child_tile);
        list.push_back({child_layer, child_tile, static_cast<int>(k), child_port,
                        ((c.word >> kuf::kWordDefect) & 1) != 0});
      }
      // Marks must have landed before the next read sees far visited bits
      for (int i = 0; i < ACC_LATENCY; ++i) step();
    }

    for (size_t k = list.size() - 1; k >= 1; --k) {
      if (!list[k].defect) continue;
      edges.push_back({list[k].layer, list[k].tile, list[k].port});
      list[list[k].parent].defect = !list[list[k].parent].defect;
    }
  }
  if (!(edges == model.edges())) {
    fail("peel through the access bus emitted %zu edges, the model %zu", edges.size(),
         model.edges().size());
    const size_t n = std::max(edges.size(), model.edges().size());
    for (size_t i = 0; i < n && i < 6; ++i) {
      const kuf::PeelEdge* a = i < model.edges().size() ? &model.edges()[i] : nullptr;
      const kuf::PeelEdge* b = i < edges.size() ? &edges[i] : nullptr;
      std::printf("    edge %zu: model %d/%d/%d, array %d/%d/%d\n", i, a ? a->layer : -1,
                  a ? a->tile : -1, a ? a->port : -1, b ? b->layer : -1, b ? b->tile : -1,
                  b ? b->port : -1);
    }
    return false;
  }
  peel_edges_ += static_cast<long>(edges.size());
  return true;
}

// Stimulus
kuf::TileBits syndrome_of(const kuf::Geometry& geometry, const kuf::DataBits& errors) {
  kuf::TileBits s;
  for (int p = 0; p < kuf::kDataBits; ++p) {
    if (!errors[p]) continue;
    for (int t : geometry.tiles_of_position(p)) s.flip(t);
  }
  return s;
}

kuf::WindowSpec random_window(std::mt19937_64& rng, int distance, int max_layers,
                              bool code_capacity, bool erasure, double p) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int layers = 1 + static_cast<int>(rng() % max_layers);
  const bool final = layers < 2 || unit(rng) < 0.3;
  const int commit = final ? layers : 1 + static_cast<int>(rng() % (layers - 1));
  kuf::WindowSpec spec = empty_window(distance, layers, commit, final, code_capacity);
  const kuf::Geometry geometry(distance);
  if (erasure) spec.erasures.assign(layers, kuf::DataBits());
  kuf::DataBits errors;
  kuf::TileBits previous;
  for (int l = 0; l < layers; ++l) {
    for (int a = 0; a < distance; ++a) {
      for (int b = 0; b < distance; ++b) {
        const int position = a * kuf::kDataCols + b;
        if (unit(rng) < p) errors.flip(position);
        if (erasure && unit(rng) < 2 * p) {
          spec.erasures[l].set(position);
          if (unit(rng) < 0.5) errors.flip(position);
        }
      }
    }
    kuf::TileBits measured = syndrome_of(geometry, errors);
    for (int t = 0; t < kuf::kTiles; ++t) {
      if (!code_capacity && geometry.in_code(t) && unit(rng) < p) measured.flip(t);
    }
    spec.defects[l] = code_capacity ? measured : (measured ^ previous);
    previous = measured;
  }
  return spec;
}

// Time erasures of a window, as the loader forms them from the measure-qubit
// flags: tiles of the code only, none in code-capacity mode or on the newest
// layer of a final window. A flagged outcome is random, so half of them flip
// the measurement, which toggles the defects of its layer and the next.
void add_time_erasures(kuf::WindowSpec& spec, std::mt19937_64& rng, double p) {
  if (spec.code_capacity) return;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const kuf::Geometry geometry(spec.distance);
  spec.time_erasures.assign(spec.layers, kuf::TileBits());
  for (int l = 0; l < spec.layers; ++l) {
    if (spec.final && l == spec.layers - 1) break;
    for (int t = 0; t < kuf::kTiles; ++t) {
      if (!geometry.in_code(t) || unit(rng) >= p) continue;
      spec.time_erasures[l].set(t);
      if (unit(rng) < 0.5) {
        spec.defects[l].flip(t);
        if (l + 1 < spec.layers) spec.defects[l + 1].flip(t);
      }
    }
  }
}

std::vector<Case> directed_cases() {
  std::vector<Case> cases;

  // Chain of three odd clusters fused by one GROW (review case 1)
  for (int distance : {5, 9}) {
    const kuf::Geometry g(distance);
    kuf::WindowSpec spec = empty_window(distance, 1, 1, true, true);
    int t = g.tile_of_index(0);
    std::vector<int> chain = {t};
    while (static_cast<int>(chain.size()) < 3) {
      const int next = g.role(chain.back(), kuf::kPortSW) == kuf::kRoleNeighbour
                           ? g.neighbour(chain.back(), kuf::kPortSW)
                           : g.neighbour(chain.back(), kuf::kPortSE);
      chain.push_back(next);
    }
    for (int tile : chain) spec.defects[0].set(tile);
    cases.push_back({"chain merge d" + std::to_string(distance), spec});
  }
  {
    // Roots 5, 30 and 50 of the review case, then three pairs fused at once
    kuf::WindowSpec spec = empty_window(13, 1, 1, true, true);
    for (int id : {5, 30, 50}) spec.defects[0].set(id - 1);
    cases.push_back({"roots 5-30-50 d13", spec});
    const kuf::Geometry g(9);
    kuf::WindowSpec pairs = empty_window(9, 3, 2, false, false);
    for (int l = 0; l < 3; ++l) {
      const int a = g.tile_of_index(10 + l);
      pairs.defects[l].set(a);
    }
    cases.push_back({"three layers d9", pairs});
  }

  // Every stabilizer fires
  for (int distance : {3, 9, 17}) {
    const kuf::Geometry g(distance);
    kuf::WindowSpec spec = empty_window(distance, 2, 1, false, false);
    for (int i = 0; i < g.code_tiles(); ++i) spec.defects[0].set(g.tile_of_index(i));
    cases.push_back({"all fire d" + std::to_string(distance), spec});
  }

  // Lone defects next to each boundary, one code-capacity layer each
  for (int distance : {5, 17}) {
    const kuf::Geometry g(distance);
    std::vector<int> boundary_tiles;
    for (int i = 0; i < g.code_tiles(); ++i) {
      const int t = g.tile_of_index(i);
      for (int port = 0; port < kuf::kLinks; ++port) {
        if (g.role(t, port) == kuf::kRoleBoundary) {
          boundary_tiles.push_back(t);
          break;
        }
      }
    }
    const int layers = std::min<int>(kuf::kMaxLayers, static_cast<int>(boundary_tiles.size()));
    kuf::WindowSpec spec = empty_window(distance, layers, layers, true, true);
    for (int l = 0; l < layers; ++l) spec.defects[l].set(boundary_tiles[l]);
    cases.push_back({"lone boundary d" + std::to_string(distance), spec});
  }

  // Lone defect on the newest layer of an open window (time boundary), then
  // with every weight 1 and every weight 7
  {
    kuf::WindowSpec spec = empty_window(5, 3, 1, false, false);
    spec.defects[2].set(kuf::Geometry(5).tile_of_index(5));
    cases.push_back({"open time boundary d5", spec});
    for (int weight : {1, 7}) {
      spec.weights = {weight, weight, weight, weight};
      cases.push_back({"open time boundary d5 every weight " + std::to_string(weight), spec});
    }
  }

  // Time erasures with every weight 7: a pair across an erased time edge
  // joins with no growth step, and an erased open time boundary takes a lone
  // defect on the newest layer to the boundary, in each basis
  {
    const kuf::Geometry g(5);
    const int pair = g.tile_of_index(5);
    const int lone = g.tile_of_index(2);
    kuf::WindowSpec spec = empty_window(5, 3, 1, false, false);
    spec.weights = {7, 7, 7, 7};
    spec.time_erasures.assign(3, kuf::TileBits());
    spec.defects[0].set(pair);
    spec.defects[1].set(pair);
    spec.time_erasures[0].set(pair);
    spec.defects[2].set(lone);
    spec.time_erasures[2].set(lone);
    for (kuf::Basis basis : {kuf::Basis::X, kuf::Basis::Z}) {
      spec.basis = basis;
      cases.push_back({std::string("time erasures d5 ") + (basis == kuf::Basis::Z ? "Z" : "X"), spec});
    }
  }

  // Every time edge and the open time boundary erased
  {
    const kuf::Geometry g(9);
    kuf::WindowSpec spec = empty_window(9, 4, 2, false, false);
    spec.time_erasures.assign(4, kuf::TileBits());
    for (int l = 0; l < 4; ++l) {
      for (int i = 0; i < g.code_tiles(); ++i) spec.time_erasures[l].set(g.tile_of_index(i));
    }
    spec.defects[1].set(g.tile_of_index(10));
    spec.defects[2].set(g.tile_of_index(30));
    cases.push_back({"every time edge erased d9", spec});
  }

  // Unequal diagonals in each basis: a pair across an NW-SE port on layer 0
  // and one across an NE-SW port on layer 1 grow at different rates, so a
  // weight slot swapped the wrong way changes the growth steps
  {
    const kuf::Geometry g(5);
    kuf::WindowSpec spec = empty_window(5, 2, 2, true, true);
    const int first = g.tile_of_index(4);
    for (int layer = 0; layer < 2; ++layer) {
      const int port = layer == 0 ? kuf::kPortSE : kuf::kPortSW;
      for (int i = 0; i < g.code_tiles(); ++i) {
        const int t = g.tile_of_index((i + (layer == 0 ? 0 : 3)) % g.code_tiles());
        if (t != first && g.role(t, port) == kuf::kRoleNeighbour) {
          spec.defects[layer].set(t);
          spec.defects[layer].set(g.neighbour(t, port));
          break;
        }
      }
    }
    spec.weights = {1, 6, 2, 7};
    for (kuf::Basis basis : {kuf::Basis::X, kuf::Basis::Z}) {
      spec.basis = basis;
      cases.push_back({std::string("diagonal weights 1-6 d5 ") + (basis == kuf::Basis::Z ? "Z" : "X"),
                       spec});
    }
  }
  return cases;
}

// LOAD straight after a decode with no PEEL, into a window deeper than any
// since power-up. The layer store starts from random values, and every layer
// above the lone defect's window keeps them. The first deep window is
// configured with its LOAD, the second four cycles ahead of it, the way the
// window manager sets the configuration before it loads.
std::vector<Case> no_peel_cases() {
  const int distance = std::min(9, max_distance_of_array());
  const kuf::Geometry g(3);
  kuf::WindowSpec lone = empty_window(3, 1, 1, true, true);
  lone.defects[0].set(g.tile_of_index(g.code_tiles() / 2));
  const int shallow = std::min(6, ARRAY_LAYERS);
  const kuf::WindowSpec deep_first = empty_window(distance, shallow, 1, false, false);
  const kuf::WindowSpec deep_second = empty_window(distance, ARRAY_LAYERS, 1, false, false);
  std::vector<Case> cases;
  cases.push_back({"lone defect d3 L1", lone});
  cases.push_back({"no PEEL, empty L" + std::to_string(shallow) + ", configured with LOAD",
                   deep_first, 0});
  cases.push_back({"lone defect d3 L1", lone});
  cases.push_back({"no PEEL, empty L" + std::to_string(ARRAY_LAYERS) +
                       ", configured 4 cycles ahead",
                   deep_second, 4});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int random_cases = 12;
  int max_distance = 9;
  int max_layers = 8;
  bool directed = true;
  bool reset_each = false;
  bool skip_peel = false;
  bool no_peel_case = false;
  bool tight_all = false;
  bool verbose = false;
  bool every_distance = false;
  bool time_erasures = true;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (!std::strncmp(argv[i], "+cases=", 7)) random_cases = std::atoi(argv[i] + 7);
    if (!std::strncmp(argv[i], "+max_distance=", 14)) max_distance = std::atoi(argv[i] + 14);
    if (!std::strncmp(argv[i], "+max_layers=", 12)) max_layers = std::atoi(argv[i] + 12);
    if (!std::strcmp(argv[i], "+no_directed")) directed = false;
    if (!std::strcmp(argv[i], "+reset_each")) reset_each = true;
    if (!std::strcmp(argv[i], "+skip_peel")) skip_peel = true;
    if (!std::strcmp(argv[i], "+no_peel_case")) no_peel_case = true;
    if (!std::strcmp(argv[i], "+tight")) tight_all = true;
    if (!std::strcmp(argv[i], "+verbose")) verbose = true;
    if (!std::strcmp(argv[i], "+every_distance")) every_distance = true;
    if (!std::strcmp(argv[i], "+no_time_erasure")) time_erasures = false;
  }
  if (ARRAY_ROWS > kuf::kRows || ARRAY_SLOTS > kuf::kSlots || ARRAY_LAYERS > kuf::kMaxLayers ||
      max_distance_of_array() < kuf::kDistanceMin) {
    std::printf("FAIL: array %d x %d x %d does not fit the model\n", ARRAY_ROWS, ARRAY_SLOTS,
                ARRAY_LAYERS);
    return 1;
  }
  max_distance = std::min(max_distance, max_distance_of_array());
  max_layers = std::min(max_layers, ARRAY_LAYERS);
  std::printf("array %d x %d x %d: CMD_DEPTH %d PIPE_DEPTH %d CPL_DEPTH %d ACC_LATENCY %d "
              "MIN_DEPTH %d, seed %llu\n",
              ARRAY_ROWS, ARRAY_SLOTS, ARRAY_LAYERS, CMD_DEPTH, PIPE_DEPTH, CPL_DEPTH,
              ACC_LATENCY, MIN_DEPTH, static_cast<unsigned long long>(seed));

  std::vector<Case> cases;
  if (no_peel_case) {
    cases = no_peel_cases();
    skip_peel = true;
    directed = false;
    random_cases = 0;
    tight_all = true;
  }
  if (directed) {
    for (const Case& c : directed_cases()) {
      if (c.spec.distance > max_distance_of_array()) continue;
      if (!time_erasures && !c.spec.time_erasures.empty()) continue;
      Case trimmed = c;
      if (trimmed.spec.layers > ARRAY_LAYERS) {
        trimmed.spec.layers = ARRAY_LAYERS;
        trimmed.spec.commit_layers = std::min(trimmed.spec.commit_layers, ARRAY_LAYERS);
        trimmed.spec.defects.resize(ARRAY_LAYERS);
        if (!trimmed.spec.erasures.empty()) trimmed.spec.erasures.resize(ARRAY_LAYERS);
        if (!trimmed.spec.time_erasures.empty()) trimmed.spec.time_erasures.resize(ARRAY_LAYERS);
      }
      cases.push_back(trimmed);
    }
  }
  std::mt19937_64 rng(seed);
  std::mt19937_64 time_rng(seed * 7919 + 17);
  static const int distances[] = {3, 5, 7, 9, 11, 13, 15, 17};
  for (int i = 0; i < random_cases; ++i) {
    // +every_distance takes the odd distances in turn, so eight cases cover them all
    int distance;
    int turn = i;
    do {
      distance = every_distance ? distances[turn++ % 8] : distances[rng() % 8];
    } while (distance > max_distance);
    const bool code_capacity = (i % 4) == 1;
    const bool erasure = (i % 3) == 2;
    const double p = (i % 5 == 4) ? 0.08 : 0.01 + 0.03 * static_cast<double>(rng() % 100) / 100.0;
    Case c;
    c.spec = random_window(rng, distance, max_layers, code_capacity, erasure, p);
    // Every third case keeps every weight 2, the others draw 1 to 7 per class
    c.spec.basis = (rng() & 1) ? kuf::Basis::Z : kuf::Basis::X;
    if (i % 3 != 0) {
      for (int& weight : c.spec.weights) weight = 1 + static_cast<int>(rng() % 7);
    }
    // Half the phenomenological cases take time erasures
    const bool time_erased = time_erasures && !code_capacity && (time_rng() & 1);
    if (time_erased) add_time_erasures(c.spec, time_rng, 0.02 + 0.1 * (time_rng() % 100) / 100.0);
    std::string weights;
    for (int weight : c.spec.weights) weights += std::to_string(weight);
    c.name = "random " + std::to_string(i) + " d" + std::to_string(distance) + " L" +
             std::to_string(c.spec.layers) + " C" + std::to_string(c.spec.commit_layers) +
             (c.spec.final ? " final" : "") + (code_capacity ? " codecap" : " phenom") +
             (erasure ? " erasure" : "") + (time_erased ? " time-erasure" : "") +
             (c.spec.basis == kuf::Basis::Z ? " Z" : " X") + " w" + weights;
    cases.push_back(c);
  }

  Bench bench(context.get(), seed);
  bench.skip_peel_ = skip_peel;
  bench.time_erasures_ = time_erasures;
  bench.verbose_ = verbose;
  bench.reset();
  for (const Case& c : cases) {
    ++cases_run;
    if (reset_each) bench.reset();
    if (verbose) {
      std::printf("case [%s] from cycle %llu\n", c.name.c_str(),
                  static_cast<unsigned long long>(bench.cycle()));
      std::fflush(stdout);
    }
    const uint64_t start = bench.cycle();
    bench.cfg_lead_ = c.cfg_lead;
    bool ok = false;
    try {
      ok = bench.run_case(c, tight_all || (cases_run % 2) == 0);
    } catch (const kuf::ModelError& e) {
      std::printf("FAIL [%s] model: %s\n", c.name.c_str(), e.what());
      ++failures;
    }
    std::fflush(stdout);
    if (ok) {
      std::printf("ok   [%s] %d growth steps, %llu cycles\n", c.name.c_str(), bench.growth_steps(),
                  static_cast<unsigned long long>(bench.cycle() - start));
    } else {
      ++cases_failed;
      bench.reset();
    }
  }
  std::printf("test-array: %d cases, %d failed, %d mismatches, %ld edges peeled through the "
              "access bus, %ld contact passes\n",
              cases_run, cases_failed, failures, bench.peel_edges(), bench.contact_passes());
  std::printf("%d passed, %d failed\n", cases_run - cases_failed, cases_failed);
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return cases_failed == 0 ? 0 : 1;
}
