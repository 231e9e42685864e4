// Tile testbench: a small grid of tiles checked against the decode rules of the specification
#include "Vtile_grid_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#ifndef TB_ROWS
#define TB_ROWS 6
#endif
#ifndef TB_SLOTS
#define TB_SLOTS 2
#endif
#ifndef TB_LAYERS
#define TB_LAYERS 6
#endif
#ifndef TB_SLICES
#define TB_SLICES 0
#endif

namespace {

constexpr int kRows = TB_ROWS;
constexpr int kSlots = TB_SLOTS;
constexpr int kTiles = kRows * kSlots;
constexpr int kLayers = TB_LAYERS;
constexpr int kLinks = 4;
constexpr int kPortUp = 4;
constexpr int kPortDown = 5;
constexpr int kWatchdog = 20000;
constexpr int kMaxSteps = 60;

enum Role { kOff = 0, kNeighbour = 1, kBoundary = 2 };
enum Cmd { kNop = 0, kLoad = 1, kMerge = 2, kGrow = 4, kPeel = 5 };
enum AccOp { kRead = 0, kMark = 1, kReadMark = 2, kToggle = 3 };
enum WeightClass { kClassNwse = 0, kClassNesw = 1, kClassTime = 2, kClassBoundary = 3 };
constexpr int kBusyBit = 23;
constexpr int kParityBit = 22;

using Weights = std::array<int, 4>;
constexpr Weights kUnit = {2, 2, 2, 2};
constexpr Weights kSevens = {7, 7, 7, 7};

int failures = 0;
#define CHECK(cond, ...)                      \
  do {                                        \
    if (!(cond)) {                            \
      ++failures;                             \
      if (failures < 40) {                    \
        std::printf("FAIL %s:%d: ", __FILE__, __LINE__); \
        std::printf(__VA_ARGS__);             \
        std::printf("\n");                    \
      }                                       \
    }                                         \
  } while (0)

// Bit access on Verilator port types
template <class T>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (static_cast<uint64_t>(value) >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t out = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    out |= static_cast<uint64_t>((value[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return out;
}
template <class T>
void set_bit(T& value, int bit, bool on) {
  if (on) value |= (static_cast<T>(1) << bit);
  else value &= ~(static_cast<T>(1) << bit);
}
template <std::size_t N>
void set_bit(VlWide<N>& value, int bit, bool on) {
  if (on) value[bit / 32] |= (1u << (bit % 32));
  else value[bit / 32] &= ~(1u << (bit % 32));
}
template <class T>
void clear_all(T& value) { value = 0; }
template <std::size_t N>
void clear_all(VlWide<N>& value) { for (std::size_t i = 0; i < N; ++i) value[i] = 0; }

// Geometry of the conventions page, written out independently of the RTL
struct Geometry {
  int distance = 3;
  int role[kTiles][kLinks];
  int peer[kTiles][kLinks];
  bool in_code[kTiles];

  void build(int d) {
    distance = d;
    for (int t = 0; t < kTiles; ++t) {
      int r = t / kSlots, m = t % kSlots;
      int i = r, j = 2 * m + 1 + (r % 2 == 0 ? 1 : 0);
      in_code[t] = (i <= d) && (j >= 1) && (j <= d - 1);
      for (int p = 0; p < kLinks; ++p) {
        int a = i - 1 + p / 2, b = j - 1 + p % 2;
        int pi = i - 1 + 2 * (p / 2), pj = j - 1 + 2 * (p % 2);
        bool data_in = a >= 0 && b >= 0 && a < d && b < d;
        bool peer_x = pi >= 0 && pi <= d && pj >= 1 && pj <= d - 1;
        role[t][p] = !in_code[t] || !data_in ? kOff : (peer_x ? kNeighbour : kBoundary);
        int pr = pi, pm = (pj - 1 - (pr % 2 == 0 ? 1 : 0)) / 2;
        peer[t][p] = (role[t][p] == kNeighbour) ? pr * kSlots + pm : -1;
      }
    }
  }
};

struct Vertex {
  int root = 0;
  int growth = 0;
  int full = 0;
  bool defect = false, parity = false, busy = false;
};

// Synchronous decode rules of the specification: an edge is full once it is
// erased or the growth of its ends reaches its class weight, a boundary edge
// once the growth of its one end does
struct Model {
  Geometry geo;
  int layers = 1, commit = 0;
  bool final_window = true, time_edges = false;
  int weight[4] = {2, 2, 2, 2};
  std::vector<Vertex> v;

  static int id(int l, int t) { return 1 + kTiles * l + t; }
  int index(int l, int t) const { return l * kTiles + t; }
  int role(int l, int t, int p) const {
    if (p < kLinks) return geo.role[t][p];
    if (!time_edges || !geo.in_code[t]) return kOff;
    if (p == kPortUp) return (l == layers - 1) ? (final_window ? kOff : kBoundary) : kNeighbour;
    return l == 0 ? kOff : kNeighbour;
  }
  // Weight slot of a port in the tile frame
  int weight_of(int l, int t, int p) const {
    if (p >= kLinks) return weight[kClassTime];
    if (role(l, t, p) == kBoundary) return weight[kClassBoundary];
    return (p == 0 || p == 3) ? weight[kClassNwse] : weight[kClassNesw];
  }
  // Far end of a neighbour edge: vertex index and its port
  bool far_end(int l, int t, int p, int& far_index, int& far_port) const {
    if (role(l, t, p) != kNeighbour) return false;
    if (p < kLinks) { far_index = index(l, geo.peer[t][p]); far_port = 3 - p; }
    else if (p == kPortUp) { far_index = index(l + 1, t); far_port = kPortDown; }
    else { far_index = index(l - 1, t); far_port = kPortUp; }
    return true;
  }

  // A time erasure fills the up edge, or the open time boundary, where the
  // vertex has one
  void load(const std::vector<int>& defects, const std::vector<int>& erasures,
            const std::vector<int>& time_erasures) {
    v.assign(layers * kTiles, Vertex());
    for (int l = 0; l < layers; ++l)
      for (int t = 0; t < kTiles; ++t) {
        Vertex& x = v[index(l, t)];
        int er = 0;
        for (int p = 0; p < kLinks; ++p)
          if ((erasures[index(l, t)] >> p & 1) && geo.role[t][p] != kOff) er |= 1 << p;
        if (time_erasures[index(l, t)] && role(l, t, kPortUp) != kOff) er |= 1 << kPortUp;
        x.root = id(l, t);
        x.full = er;
        x.defect = x.parity = defects[index(l, t)];
        x.busy = er != 0;
      }
  }

  // Stored bit of an edge; the down edge is the up bit of the layer below
  bool full(int l, int t, int p) const {
    if (role(l, t, p) == kOff) return false;
    if (p == kPortDown) return v[index(l - 1, t)].full >> kPortUp & 1;
    return v[index(l, t)].full >> p & 1;
  }
  bool any_boundary_full(int l, int t) const {
    for (int p = 0; p < 5; ++p)
      if (role(l, t, p) == kBoundary && full(l, t, p)) return true;
    return false;
  }

  // Neighbour edges fill by the rule, then components over full edges take
  // root = min ID or 0, parity = XOR of defects on the root
  void merge() {
    for (int l = 0; l < layers; ++l)
      for (int t = 0; t < kTiles; ++t)
        for (int p = 0; p < 5; ++p) {
          int fi, fp;
          if (!far_end(l, t, p, fi, fp)) continue;
          int u = index(l, t);
          if (v[u].growth + v[fi].growth >= weight_of(l, t, p)) {
            v[u].full |= 1 << p;
            if (p < kLinks) v[fi].full |= 1 << fp;
          }
        }
    int n = layers * kTiles;
    std::vector<int> comp(n, -1);
    for (int s = 0; s < n; ++s) {
      if (comp[s] >= 0) continue;
      std::vector<int> list{s};
      comp[s] = s;
      bool boundary = false;
      int min_id = id(s / kTiles, s % kTiles);
      bool parity = false;
      for (std::size_t k = 0; k < list.size(); ++k) {
        int u = list[k], l = u / kTiles, t = u % kTiles;
        min_id = std::min(min_id, id(l, t));
        parity ^= v[u].defect;
        for (int p = 0; p < 6; ++p) {
          if (!full(l, t, p)) continue;
          if (role(l, t, p) == kBoundary) { boundary = true; continue; }
          int fi, fp;
          far_end(l, t, p, fi, fp);
          if (comp[fi] < 0) { comp[fi] = s; list.push_back(fi); }
        }
      }
      int root = boundary ? 0 : min_id;
      for (int u : list) {
        v[u].root = root;
        v[u].parity = (root != 0) && (id(u / kTiles, u % kTiles) == root) && parity;
        v[u].busy = false;
      }
    }
  }

  bool any_odd() const {
    for (const Vertex& x : v) if (x.parity && x.root != 0) return true;
    return false;
  }

  // GROW floods the odd flag over full edges from every vertex with parity
  // set and busy clear. A vertex takes the flag only with parity and busy
  // both clear. Every flagged vertex grows by one (held at 7), fills the
  // boundary edges its new growth reaches, keeps parity only as its own root
  // and turns busy.
  void grow() {
    std::vector<int> list;
    std::vector<bool> odd(v.size(), false);
    for (std::size_t u = 0; u < v.size(); ++u)
      if (v[u].parity && !v[u].busy) { odd[u] = true; list.push_back(static_cast<int>(u)); }
    for (std::size_t k = 0; k < list.size(); ++k) {
      int u = list[k], l = u / kTiles, t = u % kTiles;
      for (int p = 0; p < 6; ++p) {
        int fi, fp;
        if (!full(l, t, p) || !far_end(l, t, p, fi, fp)) continue;
        if (odd[fi] || v[fi].parity || v[fi].busy) continue;
        odd[fi] = true;
        list.push_back(fi);
      }
    }
    for (int u : list) {
      Vertex& x = v[u];
      int l = u / kTiles, t = u % kTiles;
      x.growth = std::min(x.growth + 1, 7);
      for (int p = 0; p < 5; ++p)
        if (role(l, t, p) == kBoundary && x.growth >= weight_of(l, t, p)) x.full |= 1 << p;
      x.parity = x.root == id(l, t);
      x.busy = true;
    }
  }

  // Contact beat after PEEL: parity takes the OR of the boundary-role full bits
  void contact(int l) {
    for (int t = 0; t < kTiles; ++t) v[index(l, t)].parity = any_boundary_full(l, t);
  }

  // Min leaf of a tile in either mode, -1 for none
  int min_leaf(int mode, int t) const {
    int limit = mode ? layers : commit;
    for (int l = 0; l < limit; ++l) {
      const Vertex& x = v[index(l, t)];
      bool candidate = mode ? x.parity : (x.defect || x.parity);
      if (candidate && !x.busy) return l;
    }
    return -1;
  }

  int word(int u) const {
    const Vertex& x = v[u];
    return x.root | x.growth << 13 | x.full << 16 | x.defect << 21 | x.parity << 22 |
           x.busy << 23;
  }
};

class Bench {
 public:
  Vtile_grid_tb* top;
  VerilatedContext* context;
  uint64_t cycle = 0;
  Model model;

  // Each bench owns a context, so the layer store starts from its own random state
  explicit Bench(int rand_seed) {
    context = new VerilatedContext;
    context->randReset(2);
    context->randSeed(rand_seed);
    top = new Vtile_grid_tb(context);
    top->clk = 0;
    top->rst_n = 0;
    idle_inputs();
    top->eval();
    for (int i = 0; i < 4; ++i) tick();
    top->rst_n = 1;
    tick();
  }
  ~Bench() {
    top->final();
#if VM_COVERAGE
    static int coverage_files = 0;
    context->coveragep()->write("coverage_tile_" + std::to_string(coverage_files++) + ".dat");
#endif
    delete top;
    delete context;
  }

  void idle_inputs() {
    top->cmd_valid = 0;
    top->cmd_code = 0;
    top->load_valid = 0;
    top->acc_valid = 0;
    clear_all(top->tok_ready);
  }

  void tick() {
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    ++cycle;
  }

  void configure(int d, int layers, int commit, bool final_window, bool time_edges,
                 const int* weights = nullptr) {
    if (!weights) weights = kUnit.data();
    int packed = 0;
    for (int c = 0; c < 4; ++c) {
      model.weight[c] = weights[c];
      packed |= weights[c] << (3 * c);
    }
    top->cfg_weights = packed;
    model.geo.build(d);
    model.layers = layers;
    model.commit = commit;
    model.final_window = final_window;
    model.time_edges = time_edges;
    top->cfg_distance = d;
    top->cfg_layers = layers;
    top->cfg_commit_layers = commit;
    top->cfg_final = final_window;
    top->cfg_time_edges = time_edges;
  }

  void command(int code) {
    top->cmd_valid = 1;
    top->cmd_code = code;
    tick();
    top->cmd_valid = 0;
  }

  void load(const std::vector<int>& defects, const std::vector<int>& erasures,
            std::vector<int> time_erasures = {}) {
    if (time_erasures.empty()) time_erasures.assign(defects.size(), 0);
    command(kLoad);
    for (int l = 0; l < model.layers; ++l) {
      top->load_valid = 1;
      top->load_layer = l;
      clear_all(top->load_defect);
      clear_all(top->load_erasure);
      clear_all(top->load_time_erasure);
      for (int t = 0; t < kTiles; ++t) {
        set_bit(top->load_defect, t, defects[l * kTiles + t]);
        for (int p = 0; p < kLinks; ++p)
          set_bit(top->load_erasure, t * kLinks + p, erasures[l * kTiles + t] >> p & 1);
        set_bit(top->load_time_erasure, t, time_erasures[l * kTiles + t]);
      }
      tick();
    }
    top->load_valid = 0;
    clear_all(top->load_time_erasure);
    model.load(defects, erasures, time_erasures);
  }

  bool tile_active() {
    for (int t = 0; t < kTiles; ++t)
      if (get_bits(top->cpl_active, t, 1) || get_bits(top->tok_valid, t, 1)) return true;
    return false;
  }

  // Runs one phase to quiet, delivering tokens like the window manager does
  int run_phase(int code, int first_toggle = -1, int toggle_delay = 0) {
    command(code);
    int quiet = 0;
    int since_toggle = 100;
    int pending_root = -1;
    bool went_quiet = false;
    static const bool trace = std::getenv("TB_TRACE") != nullptr;
    uint64_t start = cycle;
    while (quiet < 6 || cycle - start < 8) {
      if (cycle - start > kWatchdog) {
        CHECK(false, "phase %d watchdog after %d cycles", code, kWatchdog);
        return -1;
      }
      clear_all(top->tok_ready);
      top->acc_valid = 0;
      if (first_toggle >= 0 && static_cast<int>(cycle - start) == toggle_delay) {
        pending_root = first_toggle;
        first_toggle = -1;
      }
      if (pending_root >= 0) {
        top->acc_valid = 1;
        top->acc_op = kToggle;
        top->acc_layer = (pending_root - 1) / kTiles;
        top->acc_tile = (pending_root - 1) % kTiles;
        pending_root = -1;
        since_toggle = 0;
      } else {
        for (int t = 0; t < kTiles; ++t)
          if (get_bits(top->tok_valid, t, 1)) {
            int root = static_cast<int>(get_bits(top->tok_root, t * 13, 13));
            CHECK(code == kMerge, "token outside MERGE from tile %d", t);
            CHECK(root != 0, "token for the boundary from tile %d", t);
            CHECK(root <= model.layers * kTiles, "token root %d out of range", root);
            set_bit(top->tok_ready, t, true);
            pending_root = root;
            break;
          }
      }
      // The toggle counts as activity only until the tile's own flag shows it,
      // the shortest hold the unit interfaces allow
      bool busy = tile_active() || pending_root >= 0 || since_toggle < 2;
      if (trace)
        std::printf("  trace phase %d cycle %llu active %d toggle %d since %d\n", code,
                    static_cast<unsigned long long>(cycle - start), tile_active(),
                    static_cast<int>(top->acc_valid), since_toggle);
      // Once everything is quiet, two cycles after the command has landed,
      // nothing may wake up again (pipeline model counterexample without the
      // one-cycle hold after the last job)
      if (cycle - start >= 3 && busy && went_quiet)
        CHECK(false, "phase %d: activity %llu cycles in, after the tiles were quiet", code,
              static_cast<unsigned long long>(cycle - start));
      if (cycle - start >= 3 && !busy) went_quiet = true;
      tick();
      ++since_toggle;
      quiet = busy ? 0 : quiet + 1;
    }
    clear_all(top->tok_ready);
    top->acc_valid = 0;
    return static_cast<int>(cycle - start);
  }

  struct Response {
    bool valid;
    int word, down_full, far_visited, role_edge, role_boundary;
  };

  Response current_response() const {
    Response r;
    r.valid = top->resp_valid;
    r.word = top->resp_word;
    r.down_full = top->resp_down_full;
    r.far_visited = top->resp_far_visited;
    r.role_edge = top->resp_role_edge;
    r.role_boundary = top->resp_role_boundary;
    return r;
  }

  Response access(int op, int l, int t) {
    top->acc_valid = 1;
    top->acc_op = op;
    top->acc_layer = l;
    top->acc_tile = t;
    tick();
    top->acc_valid = 0;
    tick();
    return current_response();
  }

  // Response the model gives for a READ of (l, t) issued now
  Response expected(int l, int t) const {
    Response e{true, model.word(model.index(l, t)), 0, 0, 0, 0};
    for (int p = 0; p < 6; ++p) {
      int role = model.role(l, t, p);
      if (role != kOff) e.role_edge |= 1 << p;
      if (role == kBoundary) e.role_boundary |= 1 << p;
      int fi, fp;
      if (model.far_end(l, t, p, fi, fp) && model.v[fi].busy) e.far_visited |= 1 << p;
    }
    e.down_full = l > 0 && (model.v[model.index(l - 1, t)].full >> kPortUp & 1);
    return e;
  }

  void compare(const Response& r, const Response& e, int l, int t, bool check_busy,
               const char* where) {
    int mask = check_busy ? 0xffffff : 0xffffff & ~(1 << kBusyBit);
    CHECK(r.valid, "%s: no response for layer %d tile %d", where, l, t);
    CHECK((r.word & mask) == (e.word & mask), "%s: layer %d tile %d word %06x expected %06x",
          where, l, t, r.word, e.word);
    CHECK(r.role_edge == e.role_edge, "%s: layer %d tile %d role_edge %02x expected %02x", where,
          l, t, r.role_edge, e.role_edge);
    CHECK(r.role_boundary == e.role_boundary,
          "%s: layer %d tile %d role_boundary %02x expected %02x", where, l, t, r.role_boundary,
          e.role_boundary);
    CHECK(r.down_full == e.down_full, "%s: layer %d tile %d down_full %d expected %d", where, l,
          t, r.down_full, e.down_full);
    if (check_busy)
      CHECK(r.far_visited == e.far_visited,
            "%s: layer %d tile %d far_visited %02x expected %02x", where, l, t, r.far_visited,
            e.far_visited);
  }

  void expect_response(const Response& r, int l, int t, bool check_busy, const char* where) {
    compare(r, expected(l, t), l, t, check_busy, where);
  }

  // odd_check: 0 expects cpl_odd low (outside the growth phases), 1 expects
  // the model's odd flag (quiet after MERGE), 2 skips it (after GROW the odd
  // roots are busy, and the flag is sampled after MERGE only)
  void check_all(bool check_busy, const char* where, int odd_check = 1) {
    for (int l = 0; l < model.layers; ++l)
      for (int t = 0; t < kTiles; ++t) expect_response(access(kRead, l, t), l, t, check_busy, where);
    bool odd = false;
    for (int t = 0; t < kTiles; ++t) odd = odd || get_bits(top->cpl_odd, t, 1);
    bool expect_odd = false;
    for (const Vertex& x : model.v) expect_odd = expect_odd || (x.parity && !x.busy);
    if (odd_check == 0) expect_odd = false;
    if (odd_check != 2)
      CHECK(odd == expect_odd, "%s: cpl_odd %d expected %d", where, odd, expect_odd);
  }

  void check_min(int mode, const char* where) {
    top->min_mode = mode;
    tick();
    tick();
    for (int t = 0; t < kTiles; ++t) {
      int expect = model.min_leaf(mode, t);
      bool valid = get_bits(top->min_valid, t, 1);
      int layer = static_cast<int>(get_bits(top->min_layer, t * 6, 6));
      CHECK(valid == (expect >= 0), "%s: tile %d min_valid %d expected %d", where, t, valid,
            expect >= 0);
      if (valid && expect >= 0)
        CHECK(layer == expect, "%s: tile %d min_layer %d expected %d", where, t, layer, expect);
    }
  }

  void settle() {
    for (int k = 0; k < kWatchdog && tile_active(); ++k) tick();
    CHECK(!tile_active(), "tiles still active after %d cycles", kWatchdog);
    tick();
    tick();
  }

  // Contact pass as the peeling engine drives it, one beat per layer in
  // consecutive cycles. The defect and erasure bits of the bus carry noise,
  // which the tiles must ignore, and so do the time-erasure bits unless
  // time_noise is off (the runs that repeat the logs of the tile without
  // the time-erasure input draw nothing more from rng).
  static bool time_noise;

  void contact_pass(std::mt19937& rng, int layers) {
    for (int l = 0; l < layers; ++l) {
      top->load_valid = 1;
      top->load_layer = l;
      for (int t = 0; t < kTiles; ++t) {
        set_bit(top->load_defect, t, rng() & 1);
        for (int p = 0; p < kLinks; ++p) set_bit(top->load_erasure, t * kLinks + p, rng() & 1);
        if (time_noise) set_bit(top->load_time_erasure, t, rng() & 1);
      }
      tick();
      model.contact(l);
    }
    top->load_valid = 0;
    clear_all(top->load_time_erasure);
    settle();
  }

  // Back-to-back accesses, one a cycle, each response checked against the
  // model as it stood when the access was issued. A READ answers two cycles
  // after issue, so the next access is already in the tile by then.
  struct Op {
    int op, layer, tile;
  };

  void access_burst(const std::vector<Op>& ops, const char* where) {
    std::vector<Response> expect;
    for (std::size_t i = 0; i <= ops.size(); ++i) {
      top->acc_valid = i < ops.size();
      if (i < ops.size()) {
        const Op& x = ops[i];
        top->acc_op = x.op;
        top->acc_layer = x.layer;
        top->acc_tile = x.tile;
        expect.push_back(expected(x.layer, x.tile));
        Vertex& vertex = model.v[model.index(x.layer, x.tile)];
        if (x.op == kMark || x.op == kReadMark) vertex.busy = true;
        if (x.op == kToggle) vertex.parity = !vertex.parity;
      }
      tick();
      if (i == 0) continue;
      const Op& x = ops[i - 1];
      Response r = current_response();
      if (x.op == kRead || x.op == kReadMark)
        compare(r, expect[i - 1], x.layer, x.tile, true, where);
      else
        CHECK(!r.valid, "%s: op %d on layer %d tile %d answered", where, x.op, x.layer, x.tile);
    }
    top->acc_valid = 0;
  }

  // Full growth against the model, then the peeling accesses
  void first_merge() {
    check_all(true, "load", 0);
    run_phase(kMerge);
    model.merge();
    check_all(true, "merge");
  }

  // One growth step: GROW and MERGE, each checked against the model
  void step() {
    run_phase(kGrow);
    model.grow();
    check_all(true, "grow", 2);
    run_phase(kMerge);
    model.merge();
    check_all(true, "merge");
  }

  // Random peeling accesses in bursts of one to four, with the contact pass
  // after a random number of them
  void peel_accesses(std::mt19937& rng) {
    std::uniform_int_distribution<int> pick_layer(0, model.layers - 1);
    std::uniform_int_distribution<int> pick_tile(0, kTiles - 1);
    std::uniform_int_distribution<int> pick_length(1, 4);
    int total = 3 * kTiles;
    int contact_at = std::uniform_int_distribution<int>(0, total)(rng);
    bool contacted = false;
    for (int k = 0; k <= total;) {
      if (!contacted && k >= contact_at) {
        contact_pass(rng, model.layers);
        check_min(0, "peel defect after contact");
        check_min(1, "peel boundary after contact");
        contacted = true;
      }
      if (k == total) break;
      std::vector<Op> burst;
      for (int n = pick_length(rng); n > 0 && k < total; --n, ++k) {
        int op = static_cast<int>(rng() % 3);
        burst.push_back({op == 0 ? kMark : (op == 1 ? kReadMark : kRead), pick_layer(rng),
                         pick_tile(rng)});
      }
      access_burst(burst, "peel access");
      if (rng() & 1) tick();
    }
  }

  int decode(std::mt19937& rng, bool verbose, bool peel = true) {
    first_merge();
    int steps = 0;
    while (model.any_odd() && steps < kMaxSteps) {
      step();
      ++steps;
      if (failures) break;
    }
    CHECK(!model.any_odd(), "decode still odd after %d growth steps", steps);
    if (verbose) std::printf("  growth steps %d\n", steps);
    if (peel) this->peel(rng);
    return steps;
  }

  // PEEL with both min modes, the random accesses and the contact pass
  void peel(std::mt19937& rng) {
    command(kPeel);
    check_min(0, "peel defect");
    check_min(1, "peel boundary");
    peel_accesses(rng);
    check_min(0, "peel defect after marks");
    check_min(1, "peel boundary after marks");
    check_all(true, "peel", 0);
  }
};

bool Bench::time_noise = true;

struct Scenario {
  int distance, layers, commit;
  bool final_window, time_edges;
  int weights[4];
  std::vector<int> defects, erasures, time_erasures;
};

Scenario random_scenario(std::mt19937& rng, Geometry& geo) {
  Scenario s;
  int max_d = 3;
  for (int d = 3; d <= 17; d += 2)
    if (d + 1 <= kRows && (d - 3) / 2 + 1 <= kSlots) max_d = d;
  std::uniform_int_distribution<int> pick_d(0, (max_d - 3) / 2);
  s.distance = 3 + 2 * pick_d(rng);
  s.layers = std::uniform_int_distribution<int>(1, kLayers)(rng);
  s.commit = std::uniform_int_distribution<int>(0, s.layers)(rng);
  s.final_window = rng() & 1;
  s.time_edges = (rng() % 4) != 0;
  geo.build(s.distance);
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  double p_defect = 0.05 + 0.25 * coin(rng);
  double p_erasure = (rng() & 1) ? 0.15 * coin(rng) : 0.0;
  s.defects.assign(s.layers * kTiles, 0);
  s.erasures.assign(s.layers * kTiles, 0);
  s.time_erasures.assign(s.layers * kTiles, 0);
  int data_cols = 2 * kSlots + 1;
  for (int l = 0; l < s.layers; ++l) {
    std::vector<int> image((kRows - 1) * data_cols, 0);
    for (int a = 0; a < s.distance; ++a)
      for (int b = 0; b < s.distance; ++b) image[a * data_cols + b] = coin(rng) < p_erasure;
    for (int t = 0; t < kTiles; ++t) {
      int r = t / kSlots, m = t % kSlots, j = 2 * m + 1 + (r % 2 == 0 ? 1 : 0);
      s.defects[l * kTiles + t] = geo.in_code[t] && coin(rng) < p_defect;
      for (int p = 0; p < kLinks; ++p) {
        int a = r - 1 + p / 2, b = j - 1 + p % 2;
        if (a >= 0 && a < kRows - 1 && b >= 0 && b < data_cols && image[a * data_cols + b])
          s.erasures[l * kTiles + t] |= 1 << p;
      }
    }
  }
  // Half the seeds keep every weight 2, the unweighted decoder
  bool weighted = rng() & 1;
  for (int c = 0; c < 4; ++c)
    s.weights[c] = weighted ? std::uniform_int_distribution<int>(1, 7)(rng) : 2;
  return s;
}

// Time erasures on half the seeds, drawn from a generator of their own so the
// rest of the scenario is the one drawn without them. Every tile and layer
// may take one, outside the code, on a final top layer and with time edges
// off included, where the tile must ignore it.
void add_time_erasures(Scenario& s, int seed) {
  std::mt19937 rng(seed * 7919 + 17);
  if (!(rng() & 1)) return;
  double p_time = 0.3 * std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  for (int& bit : s.time_erasures) bit = std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p_time;
}

void expect_word(Bench& bench, int l, int t, int root, int growth, int full, int defect,
                 int parity, const char* name) {
  Bench::Response r = bench.access(kRead, l, t);
  int expect = root | growth << 13 | full << 16 | defect << 21 | parity << 22;
  CHECK(r.valid && (r.word & ~(1 << kBusyBit)) == expect,
        "%s: layer %d tile %d word %06x expected %06x", name, l, t, r.word, expect);
}

using Places = std::vector<std::pair<int, int>>;  // layer, tile
using Erased = std::vector<std::array<int, 3>>;  // layer, tile, port mask

// Configure the grid, then load the defects, erased ports and erased time
// edges of a hand-worked case
void load_case(Bench& bench, int d, int layers, int commit, bool final_window, bool time_edges,
               const Places& defects, const Erased& erased = {}, const Weights& weights = kUnit,
               const Places& time_erased = {}) {
  bench.configure(d, layers, commit, final_window, time_edges, weights.data());
  std::vector<int> defect_bits(layers * kTiles, 0), erasure_bits(layers * kTiles, 0);
  std::vector<int> time_bits(layers * kTiles, 0);
  for (const auto& place : defects) defect_bits[place.first * kTiles + place.second] = 1;
  for (const auto& entry : erased) erasure_bits[entry[0] * kTiles + entry[1]] = entry[2];
  for (const auto& place : time_erased) time_bits[place.first * kTiles + place.second] = 1;
  bench.load(defect_bits, erasure_bits, time_bits);
}

// Hand-worked cases on the distance-3 code (tiles 0, 2, 4, 6 of a two-slot
// grid), every weight 2. Tile 2 has boundary ports NW and SW, NE to tile 0
// and SE to tile 4; tile 4 has NW to tile 2, SW to tile 6 and boundary ports
// NE and SE; tile 0 has SW to tile 2 and boundary port SE.
void directed() {
  if (kSlots != 2 || kRows < 4) return;
  std::mt19937 rng(1);

  {
    // Two defects on tiles 2 and 4 meet after one step; root 3 takes the token from 5
    Bench bench(101);
    load_case(bench, 3, 1, 1, true, false, {{0, 2}, {0, 4}});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 1, "pair: %d growth steps, expected 1", steps);
    expect_word(bench, 0, 0, 1, 0, 0x00, 0, 0, "pair");
    expect_word(bench, 0, 2, 3, 1, 0x08, 1, 0, "pair");
    expect_word(bench, 0, 4, 3, 1, 0x01, 1, 0, "pair");
    expect_word(bench, 0, 6, 7, 0, 0x00, 0, 0, "pair");
    Bench::Response r = bench.access(kRead, 0, 2);
    CHECK(!r.down_full && r.role_edge == 0x0f && r.role_boundary == 0x05,
          "pair: tile 2 down_full %d role_edge %02x role_boundary %02x", r.down_full,
          r.role_edge, r.role_boundary);
    bench.peel(rng);
    std::printf("directed pair: %s\n", failures ? "FAIL" : "ok");
  }
  {
    // Lone defect on tile 0 reaches the boundary in two steps
    int before = failures;
    Bench bench(102);
    load_case(bench, 3, 1, 1, true, false, {{0, 0}});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 2, "lone: %d growth steps, expected 2", steps);
    expect_word(bench, 0, 0, 0, 2, 0x0c, 1, 0, "lone");
    expect_word(bench, 0, 2, 0, 0, 0x02, 0, 0, "lone");
    expect_word(bench, 0, 4, 5, 0, 0x00, 0, 0, "lone");
    bench.peel(rng);
    std::printf("directed lone: %s\n", failures != before ? "FAIL" : "ok");
  }
  // Time pair on tile 2, in a closed window and then an open one. Closed, the
  // edge's bit is the lower layer's up bit. Open, one step is short of the
  // open time boundary.
  for (bool closed : {true, false}) {
    if (kLayers < 2) break;
    const char* name = closed ? "time pair" : "open pair";
    int before = failures;
    Bench bench(closed ? 103 : 104);
    load_case(bench, 3, 2, 1, closed, true, {{0, 2}, {1, 2}});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 1, "%s: %d growth steps, expected 1", name, steps);
    expect_word(bench, 0, 2, 3, 1, 0x10, 1, 0, name);
    expect_word(bench, 1, 2, 3, 1, 0x00, 1, 0, name);
    if (closed) CHECK(bench.access(kRead, 1, 2).down_full, "time pair: layer 1 down_full low");
    bench.peel(rng);
    std::printf("directed %s: %s\n", name, failures != before ? "FAIL" : "ok");
  }
  if (kLayers >= 2) {
    // Odd cluster over a time edge next to a third defect
    int before = failures;
    Bench bench(105);
    load_case(bench, 3, 2, 2, true, true, {{0, 2}, {1, 2}, {1, 4}});
    int steps = bench.decode(rng, false, false);
    CHECK(steps >= 2, "odd time chain: %d growth steps, expected at least 2", steps);
    bench.peel(rng);
    std::printf("directed odd time chain: %s\n", failures != before ? "FAIL" : "ok");
  }
  {
    // A toggle that lands on a vertex without its root role (ID 5, root 3)
    // turns into a token for root 3. Without the one-cycle activity hold the
    // tile goes quiet for a cycle before that token appears (pipeline model),
    // when the toggle is written in a scan cycle, so both cycle parities run.
    for (int delay = 0; delay < 2; ++delay) {
      int before = failures;
      Bench bench(107 + delay);
      load_case(bench, 3, 1, 1, true, false, {{0, 2}, {0, 4}});
      bench.decode(rng, false, false);
      bench.run_phase(kMerge, 5, delay);
      expect_word(bench, 0, 2, 3, 1, 0x08, 1, 1, "stray toggle");
      expect_word(bench, 0, 4, 3, 1, 0x01, 1, 0, "stray toggle");
      bool odd = false;
      for (int t = 0; t < kTiles; ++t) odd = odd || get_bits(bench.top->cpl_odd, t, 1);
      CHECK(odd, "stray toggle: cpl_odd low with an odd root");
      std::printf("directed stray toggle, delay %d: %s\n", delay,
                  failures != before ? "FAIL" : "ok");
    }
  }
}

// Parity cleared on an odd root during GROW before the scan reads it
// (distance 3, one layer). Tile 2 holds the defect and an erased edge to tile
// 4, so MERGE gives one odd cluster with root 3 on tile 2. A toggle in the
// first cycle after the GROW command lands before the scan reads the word, so
// the root must neither grow nor send ODD, and tile 4 stays ungrown and even.
// At the later delays the toggle may come after the scan, and then both
// vertices have grown once. Either way no vertex is left odd.
void directed_flood_toggle() {
  if (kSlots != 2 || kRows < 4) return;
  for (int delay = 0; delay < 4; ++delay) {
    int before = failures;
    Bench bench(111 + delay);
    load_case(bench, 3, 1, 1, true, false, {{0, 2}}, {{0, 2, 1 << 3}, {0, 4, 1 << 0}});
    bench.run_phase(kMerge);
    expect_word(bench, 0, 2, 3, 0, 0x08, 1, 1, "flood toggle, merge");
    expect_word(bench, 0, 4, 3, 0, 0x01, 0, 0, "flood toggle, merge");

    bench.run_phase(kGrow, 3, delay);
    Bench::Response root = bench.access(kRead, 0, 2);
    Bench::Response far = bench.access(kRead, 0, 4);
    int grown = static_cast<int>(root.word >> 13 & 7);
    if (delay == 0) CHECK(grown == 0, "flood toggle, delay 0: root grew to %d", grown);
    expect_word(bench, 0, 2, 3, grown, 0x08, 1, 0, "flood toggle");
    expect_word(bench, 0, 4, 3, grown, 0x01, 0, 0, "flood toggle");
    CHECK((far.word >> kBusyBit & 1) == grown, "flood toggle, delay %d: tile 4 word %06x",
          delay, far.word);
    CHECK(!grown || (root.word >> kBusyBit & 1), "flood toggle, delay %d: grown root %06x idle",
          delay, root.word);
    for (int t = 0; t < kTiles; ++t) {
      if (t == 2 || t == 4) continue;
      Bench::Response r = bench.access(kRead, 0, t);
      CHECK(r.valid && !(r.word >> kBusyBit & 1) && !(r.word >> kParityBit & 1),
            "flood toggle: tile %d word %06x busy or odd", t, r.word);
    }
    std::printf("directed flood toggle, delay %d: %s\n", delay,
                failures != before ? "FAIL" : "ok");
  }
}

// Parity cleared on an odd root during GROW (distance 3, two layers). Tile 2
// holds an odd root in each layer, and the toggle of the layer 1 root runs at
// every delay around the scan that takes it. Whichever comes first, that root
// has either grown once or not at all, and is no longer odd, while the layer
// 0 root grows once.
void directed_grow_toggle() {
  if (kSlots != 2 || kRows < 4 || kLayers < 2) return;
  for (int delay = 0; delay < 6; ++delay) {
    int before = failures;
    Bench bench(121 + delay);
    load_case(bench, 3, 2, 1, true, true, {{0, 2}, {1, 2}});
    bench.run_phase(kMerge);
    expect_word(bench, 1, 2, kTiles + 3, 0, 0x00, 1, 1, "grow toggle, merge");

    bench.run_phase(kGrow, kTiles + 3, delay);
    Bench::Response r = bench.access(kRead, 1, 2);
    int growth = static_cast<int>(r.word >> 13 & 7);
    int full = static_cast<int>(r.word >> 16 & 0x1f);
    CHECK(r.valid && !(r.word >> kParityBit & 1), "grow toggle, delay %d: word %06x still odd",
          delay, r.word);
    CHECK(growth <= 1 && full == 0, "grow toggle, delay %d: growth %d full %02x", delay, growth,
          full);
    expect_word(bench, 0, 2, 3, 1, 0x00, 1, 1, "grow toggle, layer 0");
    std::printf("directed grow toggle, delay %d: %s\n", delay, failures != before ? "FAIL" : "ok");
  }
}

// Cycles from one beat or access at the inputs until tile t's min leaf
// shows want, or -1
int min_delay(Bench& bench, int t, bool want) {
  bench.tick();
  bench.top->load_valid = 0;
  bench.top->acc_valid = 0;
  for (int n = 1; n < 20; ++n) {
    if (static_cast<bool>(get_bits(bench.top->min_valid, t, 1)) == want) return n;
    bench.tick();
  }
  return -1;
}

// Contact pass after PEEL on the distance-3 corner. Each case decodes without
// peeling, sends PEEL, checks both min modes, runs the pass and checks every
// word and both min modes again.
void contact_case(Bench& bench, std::mt19937& rng, const char* name) {
  bench.command(kPeel);
  bench.check_min(0, name);
  bench.check_min(1, name);
  bench.contact_pass(rng, bench.model.layers);
  bench.check_all(true, name, 0);
  bench.check_min(0, name);
  bench.check_min(1, name);
}

void directed_contact() {
  if (kSlots != 2 || kRows < 4 || kLayers < 2) return;

  {
    // Lone defect on tile 0 reaches the boundary through its SE port. The
    // contact beat reaches the min leaf after exactly as many cycles as a
    // MARK does.
    int before = failures;
    std::mt19937 rng(301);
    Bench bench(301);
    load_case(bench, 3, 1, 1, true, false, {{0, 0}});
    bench.decode(rng, false, false);
    expect_word(bench, 0, 0, 0, 2, 0x0c, 1, 0, "spatial contact");
    bench.command(kPeel);
    bench.top->min_mode = 1;
    bench.settle();
    CHECK(!get_bits(bench.top->min_valid, 0, 1), "spatial contact: boundary leaf before the pass");

    bench.top->load_valid = 1;
    bench.top->load_layer = 0;
    int contact = min_delay(bench, 0, true);
    bench.model.contact(0);
    bench.settle();
    expect_word(bench, 0, 0, 0, 2, 0x0c, 1, 1, "spatial contact");
    expect_word(bench, 0, 2, 0, 0, 0x02, 0, 0, "spatial contact");
    bench.check_all(true, "spatial contact", 0);
    bench.check_min(0, "spatial contact");
    bench.check_min(1, "spatial contact");

    bench.top->min_mode = 1;
    bench.tick();
    bench.tick();
    bench.top->acc_valid = 1;
    bench.top->acc_op = kMark;
    bench.top->acc_layer = 0;
    bench.top->acc_tile = 0;
    int mark = min_delay(bench, 0, false);
    bench.model.v[0].busy = true;
    CHECK(contact > 0 && contact == mark, "spatial contact: leaf after %d cycles, MARK after %d",
          contact, mark);
    bench.check_min(0, "spatial contact, marked");
    bench.check_min(1, "spatial contact, marked");
    std::printf("directed contact on a spatial boundary (%d cycles): %s\n", contact,
                failures != before ? "FAIL" : "ok");
  }

  {
    // Open time boundary of weight 3 on the top layer of a non-final window.
    // The layer below holds the same full up bit, but there it is a
    // neighbour edge, so only the top layer takes the contact.
    int before = failures;
    std::mt19937 rng(302);
    Bench bench(302);
    load_case(bench, 3, 2, 2, false, true, {{1, 4}}, {}, {7, 7, 3, 7});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 3, "open contact: %d growth steps, expected 3", steps);
    contact_case(bench, rng, "open contact");
    expect_word(bench, 1, 4, 0, 3, 0x10, 1, 1, "open contact");
    expect_word(bench, 0, 4, 0, 0, 0x10, 0, 0, "open contact");
    std::printf("directed contact on the open time boundary: %s\n",
                failures != before ? "FAIL" : "ok");
  }

  // Time pair on tile 4 with time weight 1. In a final window the top layer
  // has no up edge, so its growth fills nothing and no vertex takes a
  // contact. In an open window the same growth reaches the open boundary.
  for (bool final_window : {true, false}) {
    int before = failures;
    const char* name = final_window ? "final top layer" : "open top layer";
    std::mt19937 rng(303 + final_window);
    Bench bench(303 + final_window);
    load_case(bench, 3, 2, 2, final_window, true, {{0, 4}, {1, 4}}, {}, {7, 7, 1, 7});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 1, "%s: %d growth steps, expected 1", name, steps);
    contact_case(bench, rng, name);
    int root = final_window ? 5 : 0;
    expect_word(bench, 0, 4, root, 1, 0x10, 1, 0, name);
    expect_word(bench, 1, 4, root, 1, final_window ? 0x00 : 0x10, 1, !final_window, name);
    std::printf("directed contact, %s: %s\n", name, failures != before ? "FAIL" : "ok");
  }

  {
    // Pair on tiles 2 and 4 joined by their neighbour edge: full bits but no
    // boundary, so no contact
    int before = failures;
    std::mt19937 rng(305);
    Bench bench(305);
    load_case(bench, 3, 1, 1, true, false, {{0, 2}, {0, 4}});
    bench.decode(rng, false, false);
    contact_case(bench, rng, "neighbour only");
    expect_word(bench, 0, 2, 3, 1, 0x08, 1, 0, "neighbour only");
    expect_word(bench, 0, 4, 3, 1, 0x01, 1, 0, "neighbour only");
    std::printf("directed contact, neighbour ports only: %s\n",
                failures != before ? "FAIL" : "ok");
  }

  {
    // The lone tile 0 vertex marked before the pass takes its contact in the
    // parity bit but stays busy, so neither min mode shows it
    int before = failures;
    std::mt19937 rng(306);
    Bench bench(306);
    load_case(bench, 3, 1, 1, true, false, {{0, 0}});
    bench.decode(rng, false, false);
    bench.command(kPeel);
    bench.access_burst({{kMark, 0, 0}}, "marked contact");
    bench.contact_pass(rng, 1);
    Bench::Response r = bench.access(kRead, 0, 0);
    CHECK(r.valid && (r.word >> kParityBit & 1) && (r.word >> kBusyBit & 1),
          "marked contact: word %06x", r.word);
    bench.check_all(true, "marked contact", 0);
    bench.check_min(0, "marked contact");
    bench.check_min(1, "marked contact");
    CHECK(!get_bits(bench.top->min_valid, 0, 1), "marked contact: tile 0 leaf shown");
    std::printf("directed contact on a marked vertex: %s\n", failures != before ? "FAIL" : "ok");
  }

  {
    // After a contact pass, LOAD clears the contact state, so the next load
    // beats write whole words again, and the new window decodes normally
    int before = failures;
    std::mt19937 rng(307);
    Bench bench(307);
    load_case(bench, 3, 1, 1, true, false, {{0, 0}});
    bench.decode(rng, false, false);
    contact_case(bench, rng, "reload, contact");
    load_case(bench, 3, 2, 2, true, true, {{0, 2}, {1, 4}}, {{1, 2, 1 << 3}, {1, 4, 1 << 0}});
    bench.check_all(true, "reload", 0);
    expect_word(bench, 0, 0, 1, 0, 0x00, 0, 0, "reload");
    bench.decode(rng, false);
    std::printf("directed load after a contact pass: %s\n", failures != before ? "FAIL" : "ok");
  }
}

// Back-to-back reads of different layers and tiles after a decode, so each
// response's root and growth must follow its own target, and reads right
// after a MARK must show it
void directed_read_burst() {
  if (kSlots != 2 || kRows < 4 || kLayers < 2) return;
  int before = failures;
  std::mt19937 rng(311);
  Bench bench(311);
  load_case(bench, 3, 2, 2, false, true, {{0, 0}, {1, 2}, {1, 4}});
  bench.decode(rng, false, false);
  bench.command(kPeel);
  bench.access_burst({{kRead, 0, 0},
                      {kRead, 1, 2},
                      {kRead, 0, 2},
                      {kRead, 1, 4},
                      {kRead, 1, 0},
                      {kReadMark, 1, 2},
                      {kRead, 1, 2},
                      {kRead, 1, 4},
                      {kMark, 0, 0},
                      {kRead, 0, 0},
                      {kRead, 0, 2},
                      {kRead, 0, 4},
                      {kReadMark, 0, 4},
                      {kRead, 1, 4}},
                     "read burst");
  bench.check_all(true, "read burst", 0);
  std::printf("directed read burst: %s\n", failures != before ? "FAIL" : "ok");
}

// Weighted cases on the same distance-3 corner. Each decode is checked
// against the model after every phase, and the hand-worked figures below
// pin the step counts and the words the weights give.
struct WeightCase {
  const char* name;
  Weights weights;
  int layers;
  bool final_window, time_edges;
  Places defects;
  int steps;
};

std::unique_ptr<Bench> run_weight_case(const WeightCase& c, int seed) {
  std::mt19937 rng(seed);
  auto bench = std::make_unique<Bench>(seed);
  load_case(*bench, 3, c.layers, c.layers, c.final_window, c.time_edges, c.defects, {}, c.weights);
  int steps = bench->decode(rng, false, false);
  CHECK(steps == c.steps, "%s: %d growth steps, expected %d", c.name, steps, c.steps);
  return bench;
}

// Word of a vertex that holds a defect and even parity, with the case's step
// count as its growth
struct GrownWord {
  int layer, tile, root, full;
};

void check_weight_case(const WeightCase& c, int seed, const char* label, int weight,
                       const std::vector<GrownWord>& words) {
  int before = failures;
  std::unique_ptr<Bench> bench = run_weight_case(c, seed);
  for (const GrownWord& x : words)
    expect_word(*bench, x.layer, x.tile, x.root, c.steps, x.full, 1, 0, c.name);
  std::mt19937 rng(seed);
  bench->peel(rng);
  bench.reset();
  std::printf("directed %s weight %d: %s\n", label, weight, failures != before ? "FAIL" : "ok");
}

void directed_weights() {
  if (kSlots != 2 || kRows < 6 || kLayers < 2) return;

  // Each class at weights 1 and 7, the other classes at 7. A pair one edge
  // apart grows from both ends, so it meets after ceil(w / 2) steps, and a
  // lone vertex reaches the boundary after w steps.
  for (int w : {1, 7}) {
    int pair_steps = (w + 1) / 2;
    check_weight_case({"NWSE pair", {w, 7, 7, 7}, 1, true, false, {{0, 2}, {0, 4}}, pair_steps},
                      201 + w, "NWSE", w, {{0, 2, 3, 0x08}, {0, 4, 3, 0x01}});
    check_weight_case({"NESW pair", {7, w, 7, 7}, 1, true, false, {{0, 0}, {0, 2}}, pair_steps},
                      211 + w, "NESW", w, {{0, 0, 1, 0x04}, {0, 2, 1, 0x02}});
    check_weight_case({"time pair", {7, 7, w, 7}, 2, true, true, {{0, 2}, {1, 2}}, pair_steps},
                      221 + w, "time", w, {{0, 2, 3, 0x10}, {1, 2, 3, 0x00}});

    // At weight 7 the neighbour edges of weight 7 fill in the same step
    check_weight_case({"boundary", {7, 7, 7, w}, 1, true, false, {{0, 2}}, w}, 231 + w, "boundary",
                      w, {{0, 2, 0, w == 7 ? 0x0f : 0x05}});
  }

  {
    // Boundary of weight 3 and open time boundary of weight 3 reach their
    // weight after three steps, not before
    int before = failures;
    WeightCase c{"boundary 3", {7, 7, 7, 3}, 1, true, false, {{0, 2}}, 3};
    std::unique_ptr<Bench> bench = run_weight_case(c, 241);
    expect_word(*bench, 0, 2, 0, 3, 0x05, 1, 0, c.name);
    std::mt19937 rng(241);
    bench->peel(rng);
    bench.reset();
    WeightCase o{"open boundary 3", {7, 7, 3, 7}, 2, false, true, {{1, 4}}, 3};
    bench = run_weight_case(o, 242);
    expect_word(*bench, 1, 4, 0, 3, 0x10, 1, 0, o.name);
    expect_word(*bench, 0, 4, 0, 0, 0x10, 0, 0, o.name);
    bench->peel(rng);
    bench.reset();
    std::printf("directed boundary and open time boundary at 3: %s\n",
                failures != before ? "FAIL" : "ok");
  }

  {
    // Growth saturates at 7: a lone defect on the distance-5 interior tile 4
    // with every weight 7 fills its four edges after seven steps and keeps
    // growing with its cluster until a neighbour reaches the boundary
    int before = failures;
    std::mt19937 rng(251);
    Bench bench(251);
    load_case(bench, 5, 1, 1, true, false, {{0, 4}}, {}, kSevens);
    int steps = bench.decode(rng, false, false);
    CHECK(steps > 8, "saturation: %d growth steps, expected more than 8", steps);
    expect_word(bench, 0, 4, 0, 7, 0x0f, 1, 0, "saturation");
    bench.peel(rng);
    std::printf("directed growth saturation: %s\n", failures != before ? "FAIL" : "ok");
  }

  // A newly full edge found by either end first. Only one end grows, with
  // NWSE weight 1, so after one step the grown end's message finds the edge
  // at the other end, which answers and lets the grown end set its bit.
  for (int grown : {2, 4}) {
    int before = failures;
    Bench bench(261 + grown);
    load_case(bench, 3, 1, 1, true, false, {{0, grown}}, {}, {1, 7, 7, 7});
    bench.first_merge();
    bench.step();
    expect_word(bench, 0, 2, 3, grown == 2 ? 1 : 0, 0x08, grown == 2, 1, "one end");
    expect_word(bench, 0, 4, 3, grown == 4 ? 1 : 0, 0x01, grown == 4, 0, "one end");
    std::printf("directed edge found first by tile %d: %s\n", grown == 2 ? 4 : 2,
                failures != before ? "FAIL" : "ok");
  }

  // A time edge of weight 1 found newly full from above (the lower layer
  // grew, so the upper layer finds it and its push sets the lower bit) and
  // from below (the upper layer grew)
  for (int grown_layer : {0, 1}) {
    int before = failures;
    Bench bench(271 + grown_layer);
    load_case(bench, 3, 2, 2, true, true, {{grown_layer, 2}}, {}, {7, 7, 1, 7});
    bench.first_merge();
    bench.step();
    expect_word(bench, 0, 2, 3, grown_layer == 0, 0x10, grown_layer == 0, 1, "time edge");
    expect_word(bench, 1, 2, 3, grown_layer == 1, 0x00, grown_layer == 1, 0, "time edge");
    CHECK(bench.access(kRead, 1, 2).down_full, "time edge: layer 1 down_full low");
    std::printf("directed time edge found from %s: %s\n", grown_layer == 0 ? "above" : "below",
                failures != before ? "FAIL" : "ok");
  }

  {
    // Erased edges fill at LOAD whatever the weights: an erased NWSE edge
    // joins the pair on tiles 2 and 4, and an erased boundary edge takes a
    // lone defect to the boundary, both without a growth step
    int before = failures;
    std::mt19937 rng(281);
    Bench bench(281);
    load_case(bench, 3, 1, 1, true, false, {{0, 2}, {0, 4}}, {{0, 2, 1 << 3}, {0, 4, 1 << 0}},
              kSevens);
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 0, "erased edge: %d growth steps, expected 0", steps);
    expect_word(bench, 0, 2, 3, 0, 0x08, 1, 0, "erased edge");
    expect_word(bench, 0, 4, 3, 0, 0x01, 1, 0, "erased edge");
    bench.peel(rng);

    Bench lone(282);
    load_case(lone, 3, 1, 1, true, false, {{0, 2}}, {{0, 2, 1 << 0}}, kSevens);
    steps = lone.decode(rng, false, false);
    CHECK(steps == 0, "erased boundary edge: %d growth steps, expected 0", steps);
    expect_word(lone, 0, 2, 0, 0, 0x01, 1, 0, "erased boundary edge");
    lone.peel(rng);
    std::printf("directed erased edges under weight 7: %s\n", failures != before ? "FAIL" : "ok");
  }
}

// Time erasures on the distance-3 corner. An erased time edge is full from
// LOAD at every time weight, so a pair across it joins in the first MERGE
// with no growth step, and an erased open time boundary takes its vertex to
// the boundary the same way. Where the vertex has no up port the bit is
// ignored.
void directed_time_erasure() {
  if (kSlots != 2 || kRows < 4 || kLayers < 3) return;

  for (int w = 1; w <= 7; ++w) {
    // Pair on tile 2 in layers 1 and 2 of three, the edge between them erased
    int before = failures;
    std::mt19937 rng(401 + w);
    Bench bench(401 + w);
    load_case(bench, 3, 3, 3, true, true, {{1, 2}, {2, 2}}, {}, {7, 7, w, 7}, {{1, 2}});
    Bench::Response r = bench.access(kRead, 1, 2);
    CHECK(r.valid && (r.word >> kBusyBit & 1) && (r.word >> 16 & 0x1f) == 0x10,
          "time erasure, weight %d: layer 1 word %06x after LOAD", w, r.word);
    r = bench.access(kRead, 2, 2);
    CHECK(r.valid && r.down_full && !(r.word >> kBusyBit & 1),
          "time erasure, weight %d: layer 2 word %06x down_full %d after LOAD", w, r.word,
          r.down_full);
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 0, "time erasure, weight %d: %d growth steps, expected 0", w, steps);
    expect_word(bench, 1, 2, kTiles + 3, 0, 0x10, 1, 0, "time erasure");
    expect_word(bench, 2, 2, kTiles + 3, 0, 0x00, 1, 0, "time erasure");
    expect_word(bench, 0, 2, 3, 0, 0x00, 0, 0, "time erasure");
    bench.peel(rng);
    std::printf("directed time erasure, time weight %d: %s\n", w, failures != before ? "FAIL" : "ok");
  }

  {
    // Odd cluster over an erased time edge: defects on tile 2 in layer 0 and
    // tile 4 in layer 1, tile 2's time edge between layers 0 and 1 erased, so
    // the cluster of layer 0 reaches layer 1 at once and grows from both
    // layers of tile 2
    int before = failures;
    std::mt19937 rng(411);
    Bench bench(411);
    load_case(bench, 3, 3, 3, true, true, {{0, 2}, {1, 4}}, {}, kSevens, {{0, 2}});
    bench.decode(rng, false);
    std::printf("directed time erasure in a growing cluster: %s\n",
                failures != before ? "FAIL" : "ok");
  }

  for (bool defect : {true, false}) {
    // Open time boundary erased on the top layer of a non-final window. A
    // defect there joins the boundary in the first MERGE, and the contact
    // pass writes its contact. Without a defect the vertex only takes root 0.
    int before = failures;
    std::mt19937 rng(412 + defect);
    Bench bench(412 + defect);
    Places defects;
    if (defect) defects.push_back({1, 4});
    load_case(bench, 3, 2, 1, false, true, defects, {}, kSevens, {{1, 4}});
    int steps = bench.decode(rng, false, false);
    CHECK(steps == 0, "open time erasure: %d growth steps, expected 0", steps);
    expect_word(bench, 1, 4, 0, 0, 0x10, defect, 0, "open time erasure");
    expect_word(bench, 0, 4, 5, 0, 0x00, 0, 0, "open time erasure");
    contact_case(bench, rng, "open time erasure");
    expect_word(bench, 1, 4, 0, 0, 0x10, defect, 1, "open time erasure");
    std::printf("directed open time boundary erased, %s: %s\n", defect ? "defect" : "no defect",
                failures != before ? "FAIL" : "ok");
  }

  {
    // No up port, so the bit is ignored: the top layer of a final window,
    // code-capacity mode and a tile outside the code. Each vertex loads
    // neither the up bit nor busy.
    int before = failures;
    std::mt19937 rng(414);
    Bench bench(414);
    load_case(bench, 3, 2, 2, true, true, {{1, 4}}, {}, kUnit, {{1, 4}, {0, 1}, {1, 1}});
    bench.check_all(true, "time erasure without a port", 0);
    expect_word(bench, 1, 4, kTiles + 5, 0, 0x00, 1, 1, "final top layer");
    CHECK(!(bench.access(kRead, 1, 4).word >> kBusyBit & 1), "final top layer: busy after LOAD");
    bench.decode(rng, false);

    Bench flat(415);
    load_case(flat, 3, 1, 1, true, false, {{0, 2}}, {}, kUnit, {{0, 2}});
    flat.check_all(true, "code capacity", 0);
    expect_word(flat, 0, 2, 3, 0, 0x00, 1, 1, "code capacity");
    CHECK(!(flat.access(kRead, 0, 2).word >> kBusyBit & 1), "code capacity: busy after LOAD");
    flat.decode(rng, false);
    std::printf("directed time erasure without an up port: %s\n",
                failures != before ? "FAIL" : "ok");
  }
}

}  // namespace

int main(int argc, char** argv) {
  int seeds = 20;
  int first_seed = 1;
  bool speed = false;
  bool time_erasures = true;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--no-time-erasure")) time_erasures = false;
    if (!std::strncmp(argv[i], "--seeds=", 8)) seeds = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "--first-seed=", 13)) first_seed = std::atoi(argv[i] + 13);
    if (!std::strcmp(argv[i], "--speed")) speed = true;
  }
  std::printf("tile grid %dx%d, %d layers, %d link slices\n", kRows, kSlots, kLayers, TB_SLICES);

  if (!speed) directed();
  if (!speed) directed_flood_toggle();
  if (!speed) directed_grow_toggle();
  if (!speed) directed_contact();
  if (!speed) directed_read_burst();
  if (!speed) directed_weights();
  if (!speed && time_erasures) directed_time_erasure();
  Bench::time_noise = time_erasures;

  uint64_t cycles = 0;
  for (int seed = first_seed; seed < first_seed + seeds && failures == 0; ++seed) {
    std::mt19937 rng(seed);
    Bench bench(seed);
    Scenario s = random_scenario(rng, bench.model.geo);
    if (time_erasures) add_time_erasures(s, seed);
    bench.configure(s.distance, s.layers, s.commit, s.final_window, s.time_edges, s.weights);
    bench.load(s.defects, s.erasures, s.time_erasures);
    int steps = bench.decode(rng, false);
    cycles += bench.cycle;
    int time_count = 0;
    for (int bit : s.time_erasures) time_count += bit;
    std::string time_field = time_count ? " time_erasures=" + std::to_string(time_count) : "";
    std::printf("seed %d: d=%d layers=%d commit=%d final=%d time=%d weights=%d%d%d%d%s steps=%d "
                "cycles=%llu %s\n",
                seed, s.distance, s.layers, s.commit, s.final_window, s.time_edges, s.weights[0],
                s.weights[1], s.weights[2], s.weights[3], time_field.c_str(), steps,
                static_cast<unsigned long long>(bench.cycle), failures ? "FAIL" : "ok");
  }
  std::printf("total cycles %llu\n", static_cast<unsigned long long>(cycles));
  std::printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
