// Tile array smoke test: a few hand-worked decodes on the 3x3x4 and full arrays

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkuf_tile_array.h"
#include "Vkuf_tile_array_kuf_tile_array.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using Array = Vkuf_tile_array_kuf_tile_array;

static const int ROWS = Array::ROWS;
static const int SLOTS = Array::SLOTS;
static const int LAYERS = Array::LAYERS;
static const int TILES = ROWS * SLOTS;
static const int DATA_COLS = 2 * SLOTS + 1;
static const int CMD_DEPTH = Array::CMD_DEPTH;
static const int PIPE_DEPTH = Array::PIPE_DEPTH;
static const int CPL_DEPTH = Array::CPL_DEPTH;
static const int ACC_LATENCY = Array::ACC_LATENCY;
static const int MIN_DEPTH = Array::MIN_DEPTH;

// Encodings from the shared header
enum { CMD_NOP = 0, CMD_LOAD = 1, CMD_MERGE = 2, CMD_GROW = 4, CMD_PEEL = 5 };
enum { ACC_READ = 0, ACC_MARK = 1, ACC_READ_MARK = 2, ACC_TOGGLE_PAR = 3 };
enum { PORT_NW = 0, PORT_NE = 1, PORT_SW = 2, PORT_SE = 3, PORT_UP = 4, PORT_DOWN = 5 };

static int failures = 0;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    if (!(cond)) {                                         \
      std::printf("FAIL %s:%d: ", __FILE__, __LINE__);     \
      std::printf(__VA_ARGS__);                            \
      std::printf("\n");                                   \
      failures++;                                          \
    }                                                      \
  } while (0)

template <typename T>
static void set_bit(T& value, int index, bool bit) {
  if constexpr (std::is_integral_v<T>) {
    if (bit) value |= (T(1) << index);
    else value &= ~(T(1) << index);
  } else {
    uint32_t& word = value[index / 32];
    if (bit) word |= (1u << (index % 32));
    else word &= ~(1u << (index % 32));
  }
}

template <typename T>
static void clear_all(T& value) {
  if constexpr (std::is_integral_v<T>) {
    value = 0;
  } else {
    for (size_t i = 0; i < value.size(); i++) value[i] = 0;
  }
}

struct Word {
  int root, growth, full, defect, parity, busy;
};

static Word split_word(uint32_t word) {
  Word w;
  w.root = word & 0x1fff;
  w.growth = (word >> 13) & 7;
  w.full = (word >> 16) & 0x1f;
  w.defect = (word >> 21) & 1;
  w.parity = (word >> 22) & 1;
  w.busy = (word >> 23) & 1;
  return w;
}

struct Response {
  uint32_t word;
  int down_full, far_visited, role_edge, role_boundary;
};

// Weights in class order NWSE, NESW, TIME, BOUNDARY of the window's basis
struct Config {
  int distance, layers, commit_layers, final_window, time_edges;
  int basis = 0;
  int weights[4] = {2, 2, 2, 2};
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top(new Vkuf_tile_array{context}) {
    top->scan_en = 0;
  }

  std::unique_ptr<Vkuf_tile_array> top;
  uint64_t cycle = 0;
  std::deque<int> toggle_queue;
  std::vector<uint64_t> toggle_deadline;
  std::vector<int> tokens_seen;

  void idle_inputs() {
    top->cmd_valid = 0;
    top->cmd_code = CMD_NOP;
    top->load_valid = 0;
    top->acc_valid = 0;
    top->acc_op = 0;
  }

  void step() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    cycle++;
    idle_inputs();
  }

  void reset() {
    idle_inputs();
    top->rst_n = 0;
    top->token_ready = 0;
    top->min_mode = 0;
    for (int i = 0; i < 8; i++) step();
    top->rst_n = 1;
    for (int i = 0; i < 4; i++) step();
  }

  void configure(const Config& config) {
    top->cfg_distance = config.distance;
    top->cfg_layers = config.layers;
    top->cfg_commit_layers = config.commit_layers;
    top->cfg_final = config.final_window;
    top->cfg_time_edges = config.time_edges;
    top->cfg_basis = config.basis;
    top->cfg_weights = 0;
    for (int c = 0; c < 4; c++) top->cfg_weights |= (config.weights[c] & 7) << (3 * c);
  }

  // defects[layer] lists the tiles with an event. As in the window manager,
  // PEEL always runs between a decode and the next LOAD.
  bool decoding = false;

  void load(const Config& config, const std::vector<std::vector<int>>& defects) {
    if (decoding) run_phase(CMD_PEEL);
    configure(config);
    top->cmd_valid = 1;
    top->cmd_code = CMD_LOAD;
    step();
    for (int layer = 0; layer < config.layers; layer++) {
      clear_all(top->load_defect);
      clear_all(top->load_erasure);
      clear_all(top->load_time_erasure);
      if (layer < (int)defects.size())
        for (int tile : defects[layer]) set_bit(top->load_defect, tile, true);
      top->load_valid = 1;
      top->load_layer = layer;
      step();
      step();
    }
  }

  // One phase as the window manager runs it: tokens become parity toggles
  // and the phase ends after CPL_DEPTH quiet cycles, counted only once the
  // command can have reached every tile and come back.
  // Tokens are held back for the first token_stall cycles of a phase, so
  // they wait inside the token tree and must keep the completion root active.
  int token_stall = 0;

  bool run_phase(int code, int watchdog = 4000) {
    if (code == CMD_MERGE || code == CMD_GROW) decoding = true;
    if (code == CMD_PEEL) decoding = false;
    top->cmd_valid = 1;
    top->cmd_code = code;
    top->token_ready = token_stall == 0;
    step();
    int since = 1;
    int quiet = 0;
    const int settle = CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH;
    while (true) {
      top->token_ready = since >= token_stall;
      top->eval();
      if (top->token_valid && top->token_ready) {
        tokens_seen.push_back(top->token_root);
        toggle_queue.push_back(top->token_root);
      }
      if (!toggle_queue.empty()) {
        int id = toggle_queue.front();
        toggle_queue.pop_front();
        top->acc_valid = 1;
        top->acc_op = ACC_TOGGLE_PAR;
        top->acc_layer = (id - 1) / TILES;
        top->acc_tile = (id - 1) % TILES;
        toggle_deadline.push_back(cycle + settle + 1);
      }
      step();
      since++;
      bool toggles = !toggle_queue.empty();
      for (uint64_t deadline : toggle_deadline)
        if (deadline > cycle) toggles = true;
      bool active = top->cpl_active || top->token_valid || toggles;
      if (since >= settle) quiet = active ? 0 : quiet + 1;
      if (quiet >= CPL_DEPTH) break;
      if (since > watchdog) {
        CHECK(false, "phase %d still active after %d cycles (cycle watchdog)", code, watchdog);
        return false;
      }
    }
    top->token_ready = 0;
    toggle_deadline.clear();
    return true;
  }

  // Full growth loop; returns the number of GROW phases
  int decode() {
    int steps = 0;
    if (!run_phase(CMD_MERGE)) return -1;
    while (top->cpl_odd) {
      if (steps > 40) {
        CHECK(false, "growth did not end");
        return -1;
      }
      if (!run_phase(CMD_GROW)) return -1;
      steps++;
      if (!run_phase(CMD_MERGE)) return -1;
    }
    return steps;
  }

  Response access(int op, int layer, int tile) {
    top->acc_valid = 1;
    top->acc_op = op;
    top->acc_layer = layer;
    top->acc_tile = tile;
    step();
    bool expect = (op == ACC_READ || op == ACC_READ_MARK);
    for (int wait = 1; wait < ACC_LATENCY; wait++) {
      CHECK(!top->acc_resp_valid, "response %d cycles early", ACC_LATENCY - wait);
      step();
    }
    CHECK(bool(top->acc_resp_valid) == expect, "response valid %d at latency %d for op %d",
          top->acc_resp_valid, ACC_LATENCY, op);
    Response response;
    response.word = top->acc_resp_word;
    response.down_full = top->acc_resp_down_full;
    response.far_visited = top->acc_resp_far_visited;
    response.role_edge = top->acc_resp_role_edge;
    response.role_boundary = top->acc_resp_role_boundary;
    step();
    CHECK(!top->acc_resp_valid, "response longer than one cycle");
    return response;
  }

  // full holds ports NW to UP as in the word, and bit 5 the down bit
  void expect_word(int layer, int tile, int root, int full, int growth, int defect, int parity,
                   const char* what) {
    Response response = access(ACC_READ, layer, tile);
    Word w = split_word(response.word);
    const int seen_full = w.full | (response.down_full << PORT_DOWN);
    CHECK(w.root == root && seen_full == full && w.growth == growth && w.defect == defect &&
              w.parity == parity && w.busy == 0,
          "%s: layer %d tile %d expected root %d full %02x growth %d defect %d parity %d busy 0, "
          "seen root %d full %02x growth %d defect %d parity %d busy %d",
          what, layer, tile, root, full, growth, defect, parity, w.root, seen_full, w.growth,
          w.defect, w.parity, w.busy);
  }

  void expect_edges(int layer, int tile, int far_visited, int role_edge, int role_boundary,
                    const char* what) {
    Response response = access(ACC_READ, layer, tile);
    CHECK(response.far_visited == far_visited && response.role_edge == role_edge &&
              response.role_boundary == role_boundary,
          "%s: layer %d tile %d expected visited %02x edges %02x boundary %02x, seen %02x %02x %02x",
          what, layer, tile, far_visited, role_edge, role_boundary, response.far_visited,
          response.role_edge, response.role_boundary);
  }

  // Load beats for every layer of the window, one a cycle, as the peeling
  // engine sends them after PEEL. The lanes hold ones, which a contact beat
  // must ignore.
  void contact_pass(int layers) {
    for (int layer = 0; layer < layers; layer++) {
      for (int tile = 0; tile < TILES; tile++) set_bit(top->load_defect, tile, true);
      for (int tile = 0; tile < TILES; tile++) set_bit(top->load_time_erasure, tile, true);
      for (int bit = 0; bit < (ROWS - 1) * DATA_COLS; bit++) set_bit(top->load_erasure, bit, true);
      top->load_valid = 1;
      top->load_layer = layer;
      step();
    }
    clear_all(top->load_defect);
    clear_all(top->load_erasure);
    clear_all(top->load_time_erasure);
  }

  void expect_parity(int layer, int tile, int parity, int busy, const char* what) {
    Response response = access(ACC_READ, layer, tile);
    Word w = split_word(response.word);
    CHECK(w.parity == parity && w.busy == busy,
          "%s: layer %d tile %d expected parity %d busy %d, seen parity %d busy %d", what, layer,
          tile, parity, busy, w.parity, w.busy);
  }

  // The min tree settles a fixed time after a mark lands
  void settle_min(int mode) {
    top->min_mode = mode;
    for (int i = 0; i < CMD_DEPTH + PIPE_DEPTH + MIN_DEPTH + 4; i++) step();
  }

  void expect_min(int mode, bool valid, int layer, int tile, const char* what) {
    settle_min(mode);
    bool seen_valid = top->min_valid;
    CHECK(seen_valid == valid && (!valid || (top->min_layer == layer && top->min_tile == tile)),
          "%s: min mode %d expected valid %d layer %d tile %d, seen valid %d layer %d tile %d",
          what, mode, valid, layer, tile, seen_valid, top->min_layer, top->min_tile);
  }

  void expect_quiet(const char* what) {
    for (int i = 0; i < 2 * (CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH); i++) step();
    CHECK(!top->cpl_active && !top->token_valid, "%s: array not quiet (active %d token %d)", what,
          top->cpl_active, top->token_valid);
  }
};

static int vertex_id(int layer, int tile) { return 1 + TILES * layer + tile; }
static int tile_at(int row, int slot) { return row * SLOTS + slot; }

// Distance 3, code capacity, one layer: defects on the tiles of plaquettes
// (0,2) and (1,1) share data qubit (0,1). One growth step fuses them, and the
// token of the second vertex clears the parity of root 1.
static void scenario_pair(Bench& bench) {
  Config config{3, 1, 1, 1, 0};
  const int t0 = tile_at(0, 0);
  const int t3 = tile_at(1, 0);
  const int t6 = tile_at(2, 0);
  bench.tokens_seen.clear();
  bench.load(config, {{t0, t3}});
  int steps = bench.decode();
  CHECK(steps == 1, "pair: growth steps expected 1, seen %d", steps);
  CHECK(bench.tokens_seen.size() == 1 && bench.tokens_seen[0] == 1,
        "pair: expected one token for root 1, seen %zu", bench.tokens_seen.size());
  int tile0 = (1 << PORT_SW) | (1 << PORT_SE);
  int tile3 = (1 << PORT_NW) | (1 << PORT_NE) | (1 << PORT_SW) | (1 << PORT_SE);
  bench.expect_word(0, t0, 1, 1 << PORT_SW, 1, 1, 0, "pair");
  bench.expect_word(0, t3, 1, 1 << PORT_NE, 1, 1, 0, "pair");
  bench.expect_word(0, t6, vertex_id(0, t6), 0, 0, 0, 0, "pair");
  CHECK(!bench.top->cpl_odd, "pair: odd flag left after growth");
  bench.expect_quiet("pair");

  // Peeling view
  bench.run_phase(CMD_PEEL);
  bench.expect_edges(0, t0, 0, tile0, 1 << PORT_SE, "pair");
  bench.expect_edges(0, t3, 0, tile3, (1 << PORT_NW) | (1 << PORT_SW), "pair");
  bench.expect_min(0, true, 0, t0, "pair first defect");
  bench.expect_min(1, false, 0, 0, "pair no boundary vertex");
  bench.contact_pass(config.layers);
  bench.expect_min(1, false, 0, 0, "pair no contact");
  bench.expect_min(0, true, 0, t0, "pair first defect after the contact pass");
  bench.expect_parity(0, t0, 0, 0, "pair after the contact pass");
  bench.access(ACC_MARK, 0, t0);
  bench.expect_min(0, true, 0, t3, "pair after mark of the first defect");
  bench.expect_edges(0, t3, 1 << PORT_NE, tile3, (1 << PORT_NW) | (1 << PORT_SW), "pair after mark");
  Response marked = bench.access(ACC_READ_MARK, 0, t3);
  CHECK(split_word(marked.word).busy == 0, "pair: READ_MARK must return the word as read, before the mark");
  bench.expect_min(0, false, 0, 0, "pair all visited");
  bench.expect_quiet("pair peel");
}

// The pair of scenario_pair under class weights NWSE 5, NESW 4, TIME 2,
// BOUNDARY 7. Its edge sits on the NE-SW ports, which serve class NESW in an X
// window and class NWSE in a Z window, so it takes two growth steps in X and
// three in Z. The edge from tile 3 to tile 6 on the other diagonal and the
// boundary edges stay empty.
static void scenario_weights(Bench& bench, int basis) {
  Config config{3, 1, 1, 1, 0, basis, {5, 4, 2, 7}};
  const int t0 = tile_at(0, 0);
  const int t3 = tile_at(1, 0);
  const int t6 = tile_at(2, 0);
  const char* what = basis ? "weights Z" : "weights X";
  const int want_steps = basis ? 3 : 2;
  bench.tokens_seen.clear();
  bench.load(config, {{t0, t3}});
  int steps = bench.decode();
  CHECK(steps == want_steps, "%s: growth steps expected %d, seen %d", what, want_steps, steps);
  CHECK(bench.tokens_seen.size() == 1 && bench.tokens_seen[0] == 1,
        "%s: expected one token for root 1, seen %zu", what, bench.tokens_seen.size());
  bench.expect_word(0, t0, 1, 1 << PORT_SW, want_steps, 1, 0, what);
  bench.expect_word(0, t3, 1, 1 << PORT_NE, want_steps, 1, 0, what);
  bench.expect_word(0, t6, vertex_id(0, t6), 0, 0, 0, 0, what);
  bench.expect_quiet(what);
}

// Distance 3, code capacity: a lone defect on tile 0 reaches the boundary
// after two steps, and its cluster {1, 4} is rooted at the boundary.
static void scenario_boundary(Bench& bench) {
  Config config{3, 1, 1, 1, 0};
  bench.tokens_seen.clear();
  bench.load(config, {{0}});
  int steps = bench.decode();
  CHECK(steps == 2, "boundary: growth steps expected 2, seen %d", steps);
  CHECK(bench.tokens_seen.empty(), "boundary: %zu tokens delivered, expected none",
        bench.tokens_seen.size());
  int tile0 = (1 << PORT_SW) | (1 << PORT_SE);
  bench.expect_word(0, 0, 0, tile0, 2, 1, 0, "boundary");
  bench.expect_word(0, tile_at(1, 0), 0, 1 << PORT_NE, 0, 0, 0, "boundary");
  bench.expect_word(0, tile_at(2, 0), vertex_id(0, tile_at(2, 0)), 0, 0, 0, 0, "boundary");
  bench.expect_quiet("boundary");
  bench.run_phase(CMD_PEEL);
  bench.expect_min(0, true, 0, 0, "boundary defect");
  bench.expect_min(1, false, 0, 0, "boundary before the contact pass");
  bench.expect_parity(0, 0, 0, 0, "boundary before the contact pass");

  // Tile 0 alone holds a full boundary port (SE)
  bench.contact_pass(config.layers);
  bench.expect_min(1, true, 0, 0, "boundary vertex");
  bench.expect_min(0, true, 0, 0, "boundary defect after the contact pass");
  bench.expect_parity(0, 0, 1, 0, "boundary contact");
  bench.expect_parity(0, tile_at(1, 0), 0, 0, "boundary no contact");
  bench.expect_word(0, tile_at(1, 0), 0, 1 << PORT_NE, 0, 0, 0, "boundary after the contact pass");
  bench.access(ACC_MARK, 0, 0);
  bench.expect_min(1, false, 0, 0, "boundary vertex visited");
  bench.expect_min(0, false, 0, 0, "boundary all visited");
  bench.expect_quiet("boundary peel");
}

// Distance 3, time edges, three layers of an open window, time weight 1 and
// every other weight 7: a lone defect on tile 0 of the top layer fills its
// open time boundary and its time edge down in one step. The contact pass
// sets parity on the top layer only, which lies above the commit region, and
// a mark in the middle layer leaves the BOUNDARY list alone.
static void scenario_time_boundary(Bench& bench) {
  Config config{3, 3, 2, 0, 1, 0, {7, 7, 1, 7}};
  const int t0 = tile_at(0, 0);
  bench.tokens_seen.clear();
  bench.load(config, {{}, {}, {t0}});
  int steps = bench.decode();
  CHECK(steps == 1, "time boundary: growth steps expected 1, seen %d", steps);
  bench.expect_word(2, t0, 0, (1 << PORT_UP) | (1 << PORT_DOWN), 1, 1, 0, "time boundary");
  bench.expect_word(1, t0, 0, 1 << PORT_UP, 0, 0, 0, "time boundary");
  bench.expect_quiet("time boundary");
  bench.run_phase(CMD_PEEL);
  bench.expect_min(0, false, 0, 0, "time boundary no commit defect");
  bench.expect_min(1, false, 0, 0, "time boundary before the contact pass");
  bench.contact_pass(config.layers);
  bench.expect_min(1, true, 2, t0, "time boundary vertex");
  bench.expect_min(0, false, 0, 0, "time boundary contact above the commit region");
  bench.expect_parity(2, t0, 1, 0, "time boundary contact");
  bench.expect_parity(1, t0, 0, 0, "time boundary layer below");
  bench.access(ACC_MARK, 1, t0);
  bench.expect_min(1, true, 2, t0, "time boundary after a mark below");
  Response marked = bench.access(ACC_READ_MARK, 2, t0);
  CHECK(split_word(marked.word).parity == 1, "time boundary: READ_MARK lost the contact parity");
  bench.expect_min(1, false, 0, 0, "time boundary vertex visited");
  bench.expect_quiet("time boundary peel");
}

// Distance 3, time edges, two layers of a closed window: events on both
// layers of the tiles of plaquettes (0,2) and (1,1) form one cluster with root
// 1 after one step. At least three tokens reach root 1, and with the token
// stall two of them wait side by side in one token-tree node.
static void scenario_column(Bench& bench) {
  Config config{3, 2, 2, 1, 1};
  const int t0 = tile_at(0, 0);
  const int t3 = tile_at(1, 0);
  const int t6 = tile_at(2, 0);
  bench.tokens_seen.clear();
  bench.load(config, {{t0, t3}, {t0, t3}});
  int steps = bench.decode();
  CHECK(steps == 1, "column: growth steps expected 1, seen %d", steps);
  CHECK(bench.tokens_seen.size() >= 3, "column: expected at least three tokens, seen %zu",
        bench.tokens_seen.size());
  bench.expect_word(0, t0, 1, (1 << PORT_SW) | (1 << PORT_UP), 1, 1, 0, "column");
  bench.expect_word(1, t0, 1, (1 << PORT_SW) | (1 << PORT_DOWN), 1, 1, 0, "column");
  bench.expect_word(0, t3, 1, (1 << PORT_NE) | (1 << PORT_UP), 1, 1, 0, "column");
  bench.expect_word(1, t3, 1, (1 << PORT_NE) | (1 << PORT_DOWN), 1, 1, 0, "column");
  bench.expect_word(0, t6, vertex_id(0, t6), 0, 0, 0, 0, "column");
  bench.expect_word(1, t6, vertex_id(1, t6), 0, 0, 0, 0, "column");
  CHECK(!bench.top->cpl_odd, "column: odd flag left after growth");
  bench.expect_quiet("column");
}

// Distance 3, code capacity, two layers: the pair of scenario_pair on both
// layers, so two tokens with different roots (1 and 1 + TILES) are in the
// token tree at once.
static void scenario_layers(Bench& bench) {
  Config config{3, 2, 2, 1, 0};
  const int t0 = tile_at(0, 0);
  const int t3 = tile_at(1, 0);
  bench.tokens_seen.clear();
  bench.load(config, {{t0, t3}, {t0, t3}});
  int steps = bench.decode();
  CHECK(steps == 1, "layers: growth steps expected 1, seen %d", steps);
  const int upper = vertex_id(1, t0);
  bool roots_ok = bench.tokens_seen.size() == 2 &&
                  ((bench.tokens_seen[0] == 1 && bench.tokens_seen[1] == upper) ||
                   (bench.tokens_seen[0] == upper && bench.tokens_seen[1] == 1));
  CHECK(roots_ok, "layers: expected tokens for roots 1 and %d, seen %zu tokens", upper,
        bench.tokens_seen.size());
  bench.expect_word(0, t0, 1, 1 << PORT_SW, 1, 1, 0, "layers");
  bench.expect_word(1, t0, upper, 1 << PORT_SW, 1, 1, 0, "layers");
  bench.expect_word(0, t3, 1, 1 << PORT_NE, 1, 1, 0, "layers");
  bench.expect_word(1, t3, upper, 1 << PORT_NE, 1, 1, 0, "layers");
  bench.expect_quiet("layers");
}

// Distance 17, time edges, two layers of a closed window: events on both
// layers of tile 0 and of tile 137 fuse over their time edges in one step,
// and two tokens (roots 1 and 138) come out of the token tree.
static void scenario_time(Bench& bench) {
  Config config{17, 2, 2, 1, 1};
  bench.tokens_seen.clear();
  bench.load(config, {{0, 137}, {0, 137}});
  int steps = bench.decode();
  CHECK(steps == 1, "time: growth steps expected 1, seen %d", steps);
  bool roots_ok = bench.tokens_seen.size() == 2 &&
                  ((bench.tokens_seen[0] == 1 && bench.tokens_seen[1] == 138) ||
                   (bench.tokens_seen[0] == 138 && bench.tokens_seen[1] == 1));
  CHECK(roots_ok, "time: expected tokens for roots 1 and 138, seen %zu tokens",
        bench.tokens_seen.size());
  int spatial0 = (1 << PORT_SW) | (1 << PORT_SE);
  bench.expect_word(0, 0, 1, 1 << PORT_UP, 1, 1, 0, "time");
  bench.expect_word(1, 0, 1, 1 << PORT_DOWN, 1, 1, 0, "time");
  bench.expect_word(0, 137, 138, 1 << PORT_UP, 1, 1, 0, "time");
  bench.expect_word(1, 137, 138, 1 << PORT_DOWN, 1, 1, 0, "time");
  bench.expect_word(0, 8, vertex_id(0, 8), 0, 0, 0, 0, "time");
  bench.expect_word(1, 9, vertex_id(1, 9), 0, 0, 0, 0, "time");
  bench.expect_quiet("time");
  bench.run_phase(CMD_PEEL);
  bench.expect_edges(0, 0, 0, spatial0 | (1 << PORT_UP), 0, "time");
  bench.expect_edges(1, 0, 0, spatial0 | (1 << PORT_DOWN), 0, "time");
  const int order[4][2] = {{0, 0}, {0, 137}, {1, 0}, {1, 137}};
  for (const auto& next : order) {
    bench.expect_min(0, true, next[0], next[1], "time defect order");
    bench.access(ACC_MARK, next[0], next[1]);
  }
  bench.expect_min(0, false, 0, 0, "time all visited");
  bench.expect_quiet("time peel");
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  bench.reset();
  std::printf("array %dx%dx%d: CMD_DEPTH %d PIPE_DEPTH %d CPL_DEPTH %d ACC_LATENCY %d MIN_DEPTH %d\n",
              ROWS, SLOTS, LAYERS, CMD_DEPTH, PIPE_DEPTH, CPL_DEPTH, ACC_LATENCY, MIN_DEPTH);
  bench.expect_quiet("after reset");
  if (TILES >= 144) {
    scenario_time(bench);
    scenario_pair(bench);
  } else {
    scenario_pair(bench);
    scenario_boundary(bench);
    scenario_time_boundary(bench);
  }
  bench.token_stall = 40;
  scenario_pair(bench);
  scenario_column(bench);
  scenario_layers(bench);
  scenario_weights(bench, 0);
  scenario_weights(bench, 1);
  bench.top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  if (failures) {
    std::printf("array smoke %dx%dx%d: %d failures\n", ROWS, SLOTS, LAYERS, failures);
    return 1;
  }
  std::printf("array smoke %dx%dx%d: pass (%llu cycles)\n", ROWS, SLOTS, LAYERS,
              (unsigned long long)bench.cycle);
  return 0;
}
