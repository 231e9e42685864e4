// Peeling engine testbench
//
// The engine runs against a C++ stand-in of the array's access bus, contact
// beats and min tree. Every window's edge stream is compared with a plain BFS
// written from the specification, and model-grown windows also with the
// reference model.

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vkuf_peel.h"
#include "kuf_model.h"
#include "kuf_window_spec.h"

#ifndef PEEL_ACC_LATENCY
#error "PEEL_ACC_LATENCY must match the engine's ACC_LATENCY"
#endif
#ifndef PEEL_MIN_DEPTH
#error "PEEL_MIN_DEPTH must match the engine's MIN_DEPTH"
#endif

namespace {

constexpr int kTiles = 144;
constexpr int kSlots = 8;
constexpr int kMaxLayers = 34;
constexpr int kPorts = 6;
constexpr int kUp = 4;
constexpr int kDown = 5;
constexpr int kOff = 0;
constexpr int kNeighbour = 1;
constexpr int kBoundary = 2;
constexpr int kFullBits = 5;
constexpr int kWeightUnit = 2;
constexpr int kGrowthMax = 7;
constexpr int kLatency = PEEL_ACC_LATENCY;
constexpr int kMinDepth = PEEL_MIN_DEPTH;

// Word fields of the shared RTL header
constexpr int kWordGrowthLsb = 13;
constexpr int kWordFullLsb = 16;
constexpr int kWordDefect = 21;
constexpr int kWordParity = 22;
constexpr int kWordBusy = 23;

// Edge order of the specification: down, spatial ports, up
constexpr int kEdgeOrder[kPorts] = {kDown, 0, 1, 2, 3, kUp};

int opposite(int port) {
  if (port == kUp) return kDown;
  if (port == kDown) return kUp;
  return 3 - port;
}

bool x_stabilizer(int d, int i, int j) {
  return i >= 0 && i <= d && j >= 1 && j <= d - 1 && ((i + j) % 2 == 0);
}

int column_of(int tile) {
  const int r = tile / kSlots;
  return 2 * (tile % kSlots) + 1 + (r % 2 == 0 ? 1 : 0);
}

bool in_code(int d, int tile) {
  return tile / kSlots <= d && column_of(tile) <= d - 1;
}

// Spatial role from the plaquette geometry; *far gets the neighbour tile
int spatial_role(int d, int tile, int port, int* far) {
  if (!in_code(d, tile)) return kOff;
  const int i = tile / kSlots;
  const int j = column_of(tile);
  const int a = i - 1 + port / 2;
  const int b = j - 1 + port % 2;
  if (a < 0 || a >= d || b < 0 || b >= d) return kOff;
  const int i2 = i - 1 + 2 * (port / 2);
  const int j2 = j - 1 + 2 * (port % 2);
  if (!x_stabilizer(d, i2, j2)) return kBoundary;
  *far = i2 * kSlots + (j2 - 1 - (i2 % 2 == 0 ? 1 : 0)) / 2;
  return kNeighbour;
}

// One grown window as the array holds it at peel start. Full bits are kept
// for ports NW to UP as in the word; the down edge is the up bit below.
struct Window {
  std::string name;
  int d = 5;
  int layers = 1;
  int commit = 1;
  bool final_window = true;
  bool time_edges = true;
  std::array<int, 4> weights = {kWeightUnit, kWeightUnit, kWeightUnit, kWeightUnit};  // tile slots
  std::vector<uint8_t> full;  // vertex * kFullBits + port
  std::vector<uint8_t> growth;
  std::vector<uint8_t> defect;
  std::vector<uint32_t> root;

  void setup(const std::string& n, int distance, int nlayers, int ncommit, bool fin, bool phenom) {
    name = n;
    d = distance;
    layers = nlayers;
    commit = ncommit;
    final_window = fin;
    time_edges = phenom;
    weights = {kWeightUnit, kWeightUnit, kWeightUnit, kWeightUnit};
    full.assign(vertices() * kFullBits, 0);
    growth.assign(vertices(), 0);
    defect.assign(vertices(), 0);
    root.assign(vertices(), 0);
  }
  int vertices() const { return layers * kTiles; }

  // Role of a port; *far gets the far vertex of a neighbour edge
  int role(int v, int port, int* far) const {
    const int l = v / kTiles;
    const int t = v % kTiles;
    if (!in_code(d, t)) return kOff;
    if (port < 4) {
      int nb = -1;
      const int r = spatial_role(d, t, port, &nb);
      if (r == kNeighbour) *far = l * kTiles + nb;
      return r;
    }
    if (!time_edges) return kOff;
    if (port == kUp) {
      if (l == layers - 1) return final_window ? kOff : kBoundary;
      *far = v + kTiles;
      return kNeighbour;
    }
    if (l == 0) return kOff;
    *far = v - kTiles;
    return kNeighbour;
  }

  // Stored bit of a port, whatever its role
  uint8_t& full_bit(int v, int port) {
    return port == kDown ? full[(v - kTiles) * kFullBits + kUp] : full[v * kFullBits + port];
  }
  uint8_t full_bit(int v, int port) const {
    if (port == kDown) return v >= kTiles ? full[(v - kTiles) * kFullBits + kUp] : 0;
    return full[v * kFullBits + port];
  }

  bool grown(int v, int port) const {
    int far = -1;
    return role(v, port, &far) != kOff && full_bit(v, port) != 0;
  }

  // What a contact beat writes into the parity bit
  bool boundary_contact(int v) const {
    for (int p = 0; p < kPorts; ++p) {
      int far = -1;
      if (role(v, p, &far) == kBoundary && full_bit(v, p)) return true;
    }
    return false;
  }

  // Weight slot of a port in the tile frame
  int weight(int v, int port) const {
    int far = -1;
    const int r = role(v, port, &far);
    if (port >= kUp) return weights[2];
    if (r == kBoundary) return weights[3];
    return (port == 0 || port == 3) ? weights[0] : weights[1];
  }

  // Grow one edge fully (directed clusters)
  void grow_edge(int layer, int tile, int port) {
    const int v = layer * kTiles + tile;
    int far = -1;
    const int r = role(v, port, &far);
    if (r == kOff) {
      std::fprintf(stderr, "%s: edge %d/%d/%d is off\n", name.c_str(), layer, tile, port);
      std::exit(2);
    }
    full_bit(v, port) = 1;
    if (r == kNeighbour && port < kUp) full_bit(far, opposite(port)) = 1;
  }

  // Root, growth, full bits and defect of a model word
  void set_word(int v, uint32_t word) {
    root[v] = word & 0x1fff;
    growth[v] = (word >> kWordGrowthLsb) & 7;
    for (int p = 0; p < kFullBits; ++p) full[v * kFullBits + p] = (word >> (kWordFullLsb + p)) & 1;
    defect[v] = (word >> kWordDefect) & 1;
  }

  // Every edge set in both windows is set in the other, on ports with a role
  bool same_edges(const Window& other) const {
    for (int v = 0; v < vertices(); ++v) {
      for (int p = 0; p < kPorts; ++p) {
        if (grown(v, p) != other.grown(v, p)) return false;
      }
    }
    return true;
  }

  // Components over fully grown edges: minimum ID, 0 at the boundary
  void compute_roots() {
    const int n = vertices();
    std::vector<int> parent(n);
    for (int v = 0; v < n; ++v) parent[v] = v;
    std::function<int(int)> find = [&](int v) {
      while (parent[v] != v) {
        parent[v] = parent[parent[v]];
        v = parent[v];
      }
      return v;
    };
    std::vector<uint8_t> touches(n, 0);
    for (int v = 0; v < n; ++v) {
      for (int p = 0; p < kPorts; ++p) {
        if (!grown(v, p)) continue;
        int far = -1;
        if (role(v, p, &far) == kBoundary) {
          touches[v] = 1;
        } else {
          const int a = find(v);
          const int b = find(far);
          if (a != b) parent[std::max(a, b)] = std::min(a, b);
        }
      }
    }
    std::vector<uint8_t> boundary(n, 0);
    for (int v = 0; v < n; ++v) {
      if (touches[v]) boundary[find(v)] = 1;
    }
    for (int v = 0; v < n; ++v) {
      const int c = find(v);
      root[v] = boundary[c] ? 0 : static_cast<uint32_t>(c + 1);
    }
  }

  // Vertices of odd clusters with a vertex root; none when growth has ended
  std::vector<uint8_t> odd_vertices(bool* any) {
    const int n = vertices();
    compute_roots();
    std::vector<uint8_t> parity(n + 1, 0);
    for (int v = 0; v < n; ++v) {
      if (defect[v]) parity[root[v]] ^= 1;
    }
    std::vector<uint8_t> odd(n, 0);
    *any = false;
    for (int v = 0; v < n; ++v) {
      odd[v] = root[v] != 0 && parity[root[v]];
      *any = *any || odd[v];
    }
    return odd;
  }

  // Synchronous weighted growth of the specification, from the loaded
  // defects: odd vertices count up, then every edge takes the edge rule
  void grow_from_defects() {
    const int n = vertices();
    for (int step = 0; step < 8 * n + 8; ++step) {
      bool any = false;
      const std::vector<uint8_t> odd = odd_vertices(&any);
      if (!any) return;
      for (int v = 0; v < n; ++v) {
        if (odd[v] && growth[v] < kGrowthMax) ++growth[v];
      }
      for (int v = 0; v < n; ++v) {
        for (int p = 0; p < kPorts; ++p) {
          int far = -1;
          const int r = role(v, p, &far);
          if (r == kOff || p == kDown) continue;
          const int reach = r == kBoundary ? growth[v] : growth[v] + growth[far];
          if (reach >= weight(v, p)) full_bit(v, p) = 1;
        }
      }
    }
    std::fprintf(stderr, "%s: growth does not terminate\n", name.c_str());
    std::exit(2);
  }

  // Growth of release 1.0 by half edges, which every weight 2 must repeat
  void grow_by_halves() {
    const int n = vertices();
    std::vector<uint8_t> half(n * kPorts, 0);
    std::vector<uint8_t> bhalf(n, 0);
    for (int step = 0; step < 4 * n + 8; ++step) {
      bool any = false;
      const std::vector<uint8_t> odd = odd_vertices(&any);
      if (!any) return;
      std::vector<uint8_t> next_half = half;
      std::vector<uint8_t> next_bhalf = bhalf;
      for (int v = 0; v < n; ++v) {
        for (int p = 0; p < kPorts; ++p) {
          int far = -1;
          const int r = role(v, p, &far);
          if (r == kOff) continue;
          uint8_t h = half[v * kPorts + p];
          if (odd[v]) h = 1;
          if (r == kNeighbour && odd[far] && half[far * kPorts + opposite(p)]) h = 1;
          next_half[v * kPorts + p] = h;
          if (r == kBoundary && odd[v] && half[v * kPorts + p]) next_bhalf[v] = 1;
        }
      }
      half.swap(next_half);
      bhalf.swap(next_bhalf);
      for (int v = 0; v < n; ++v) {
        for (int p = 0; p < kPorts; ++p) {
          int far = -1;
          const int r = role(v, p, &far);
          if (r == kOff || p == kDown || !half[v * kPorts + p]) continue;
          if (r == kBoundary ? bhalf[v] : half[far * kPorts + opposite(p)]) full_bit(v, p) = 1;
        }
      }
    }
    std::fprintf(stderr, "%s: growth does not terminate\n", name.c_str());
    std::exit(2);
  }
};

struct Edge {
  int layer;
  int tile;
  int port;
  bool operator==(const Edge& o) const {
    return layer == o.layer && tile == o.tile && port == o.port;
  }
};

// Peeling written from the specification, independent of the RTL
struct PeelStats {
  int entries = 0;
  int boundary_children = 0;
  int boundary_passes = 0;
};

std::vector<Edge> reference_peel(const Window& w, int* clusters, PeelStats* stats = nullptr) {
  struct Entry {
    int vertex;
    int parent;
    int port;
    uint8_t defect;
  };
  const int n = w.vertices();
  std::vector<uint8_t> visited(n, 0);
  std::vector<Edge> edges;
  *clusters = 0;
  for (;;) {
    int start = -1;
    for (int v = 0; v < w.commit * kTiles; ++v) {
      if (w.defect[v] && !visited[v] && in_code(w.d, v % kTiles)) {
        start = v;
        break;
      }
    }
    if (start < 0) break;
    std::vector<Entry> list;
    const uint32_t root = w.root[start];
    if (root != 0) {
      list.push_back({static_cast<int>(root) - 1, -1, 0, w.defect[root - 1]});
      visited[root - 1] = 1;
    } else {
      list.push_back({-1, -1, 0, 0});
      for (int v = 0; v < n; ++v) {
        if (visited[v]) continue;
        for (int p = 0; p < kPorts; ++p) {
          int far = -1;
          if (w.role(v, p, &far) == kBoundary && w.grown(v, p)) {
            list.push_back({v, 0, p, w.defect[v]});
            visited[v] = 1;
            break;
          }
        }
      }
    }
    for (size_t i = 0; i < list.size(); ++i) {
      const int u = list[i].vertex;
      if (u < 0) continue;
      for (int k = 0; k < kPorts; ++k) {
        const int p = kEdgeOrder[k];
        int far = -1;
        if (w.role(u, p, &far) != kNeighbour || !w.grown(u, p) || visited[far]) continue;
        visited[far] = 1;
        list.push_back({far, static_cast<int>(i), opposite(p), w.defect[far]});
      }
    }
    if (stats) {
      stats->entries += static_cast<int>(list.size());
      if (root == 0) {
        ++stats->boundary_passes;
        for (const Entry& e : list) stats->boundary_children += e.parent == 0 ? 1 : 0;
      }
    }
    for (size_t i = list.size() - 1; i >= 1; --i) {
      if (!list[i].defect) continue;
      edges.push_back({list[i].vertex / kTiles, list[i].vertex % kTiles, list[i].port});
      list[list[i].parent].defect ^= 1;
    }
    ++*clusters;
  }
  return edges;
}

// Stand-in for the array's access bus, contact beats and min tree, and the
// edge sink. Parity is clear in every loaded layer at peel start, and only a
// contact beat sets it, so BOUNDARY-mode results exist only after the pass.
class Bench {
 public:
  enum MarkLag { kLagWorst, kLagFast, kLagRandom };

  explicit Bench(uint64_t seed) : rng_(seed) {
    top_ = new Vkuf_peel;
    top_->clk = 0;
    top_->rst_n = 0;
    top_->start = 0;
    top_->edge_ready = 0;
    clear_inputs();
    for (int i = 0; i < 8; ++i) tick_plain();
    top_->rst_n = 1;
    tick_plain();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  uint64_t cycles() const { return now_; }

  // Runs one window; returns false with a message on any mismatch
  bool run(const Window& w, double ready_probability, MarkLag lag, bool junk, uint64_t* window_cycles,
           std::string* error) {
    w_ = &w;
    lag_ = lag;
    junk_ = junk;
    ready_probability_ = ready_probability;
    visible_.assign(w.vertices(), 0);
    marked_.assign(w.vertices(), 0);
    marks_.clear();
    responses_.clear();
    edges_.clear();
    clear_contacts();
    clusters_ = 0;
    done_ = false;
    end_seen_ = false;
    error_.clear();
    min_dirty_ = true;
    build_candidates();

    for (int i = 0; i < 3; ++i) step();
    top_->start = 1;
    top_->start_layers = w.layers;
    top_->start_commit_layers = w.commit;
    step();
    top_->start = 0;
    const uint64_t begin = now_;
    const uint64_t watchdog = 200000 + 40ull * w.vertices();
    while (!done_ && error_.empty()) {
      step();
      if (now_ - begin > watchdog) error_ = "cycle watchdog: no done";
      if (Verilated::gotFinish()) error_ = "simulation finished (assertion)";
    }
    *window_cycles = now_ - begin;
    for (int i = 0; i < 4 && error_.empty(); ++i) step();
    if (!error_.empty()) {
      *error = error_;
      return false;
    }

    int expected_clusters = 0;
    PeelStats stats;
    const std::vector<Edge> expected = reference_peel(w, &expected_clusters, &stats);
    if (contact_passes_ != stats.boundary_passes) {
      *error = "contact passes " + std::to_string(contact_passes_) + ", expected " +
               std::to_string(stats.boundary_passes);
      return false;
    }
    if (!(expected == edges_)) {
      char buf[256];
      size_t i = 0;
      while (i < expected.size() && i < edges_.size() && expected[i] == edges_[i]) ++i;
      std::snprintf(buf, sizeof buf, "edge list differs at %zu: expected %zu edges, seen %zu", i,
                    expected.size(), edges_.size());
      *error = buf;
      if (i < expected.size()) {
        std::snprintf(buf, sizeof buf, "; expected (%d,%d,%d)", expected[i].layer,
                      expected[i].tile, expected[i].port);
        *error += buf;
      }
      if (i < edges_.size()) {
        std::snprintf(buf, sizeof buf, "; seen (%d,%d,%d)", edges_[i].layer, edges_[i].tile,
                      edges_[i].port);
        *error += buf;
      }
      return false;
    }
    if (expected_clusters != clusters_) {
      *error = "cluster pulses " + std::to_string(clusters_) + ", expected " +
               std::to_string(expected_clusters);
      return false;
    }
    return true;
  }

  const std::vector<Edge>& edges() const { return edges_; }
  int clusters() const { return clusters_; }
  int contact_passes() const { return contact_passes_; }

  // Starts a window, resets the engine after some cycles, and checks that it
  // comes back idle and quiet
  bool interrupt(const Window& w, int cycles, std::string* error) {
    w_ = &w;
    lag_ = kLagWorst;
    junk_ = false;
    ready_probability_ = 0.5;
    visible_.assign(w.vertices(), 0);
    marked_.assign(w.vertices(), 0);
    marks_.clear();
    responses_.clear();
    edges_.clear();
    clear_contacts();
    error_.clear();
    done_ = false;
    end_seen_ = false;
    min_dirty_ = true;
    build_candidates();
    top_->start = 1;
    top_->start_layers = w.layers;
    top_->start_commit_layers = w.commit;
    step();
    top_->start = 0;
    for (int i = 0; i < cycles && error_.empty(); ++i) step();
    top_->rst_n = 0;
    for (int i = 0; i < 3; ++i) step();
    top_->rst_n = 1;
    responses_.clear();
    marks_.clear();
    contact_layer_next_ = -1;
    for (int i = 0; i < 40 && error_.empty(); ++i) {
      step();
      if (top_->acc_valid || top_->contact_valid || top_->edge_valid || top_->done || top_->cluster) {
        fail("engine active after reset");
      }
    }
    if (!error_.empty()) {
      *error = error_;
      return false;
    }
    return true;
  }

 private:
  struct Response {
    uint64_t due;
    uint32_t word;
    uint8_t down_full;
    uint8_t far_visited;
    uint8_t role_edge;
    uint8_t role_boundary;
  };
  struct Mark {
    uint64_t due;
    int vertex;
  };
  struct Contact {
    uint64_t due;
    int layer;
  };
  struct MinOut {
    bool valid;
    int layer;
    int tile;
  };

  void clear_inputs() {
    top_->resp_valid = 0;
    top_->resp_word = 0;
    top_->resp_down_full = 0;
    top_->resp_far_visited = 0;
    top_->resp_role_edge = 0;
    top_->resp_role_boundary = 0;
    top_->min_valid = 0;
    top_->min_layer = 0;
    top_->min_tile = 0;
  }

  void tick_plain() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++now_;
  }

  void clear_contacts() {
    const Window& w = *w_;
    parity_.assign(w.vertices(), 0);
    contact_.assign(w.vertices(), 0);
    for (int v = 0; v < w.vertices(); ++v) contact_[v] = w.boundary_contact(v);
    contact_sent_.assign(w.layers, 0);
    contacts_.clear();
    contact_layer_next_ = -1;
    contact_passes_ = 0;
  }

  // Min-tree leaves of one vertex: DEFECT takes defect or parity below the
  // commit line, BOUNDARY takes parity, both only while unvisited
  void refresh_candidate(int v) {
    const Window& w = *w_;
    if (!in_code(w.d, v % kTiles)) return;
    const bool open = !visible_[v];
    if (open && (w.defect[v] || parity_[v]) && v / kTiles < w.commit) {
      defect_candidates_.insert(v);
    } else {
      defect_candidates_.erase(v);
    }
    if (open && parity_[v]) {
      boundary_candidates_.insert(v);
    } else {
      boundary_candidates_.erase(v);
    }
  }

  // Unvisited candidates of each min-tree mode, in ID order
  void build_candidates() {
    const Window& w = *w_;
    defect_candidates_.clear();
    boundary_candidates_.clear();
    for (int v = 0; v < w.vertices(); ++v) refresh_candidate(v);
  }

  // Smallest vertex the BOUNDARY tree shows once every beat and mark issued
  // so far has landed
  int settled_boundary_min() const {
    const Window& w = *w_;
    for (int v = 0; v < w.vertices(); ++v) {
      if (contact_sent_[v / kTiles] && contact_[v] && !marked_[v] && in_code(w.d, v % kTiles)) return v;
    }
    return -1;
  }

  MinOut compute_min(int mode) const {
    const std::set<int>& set = mode == 0 ? defect_candidates_ : boundary_candidates_;
    if (set.empty()) return {false, 0, 0};
    return {true, *set.begin() / kTiles, *set.begin() % kTiles};
  }

  Response respond(int v) {
    const Window& w = *w_;
    Response r{};
    r.due = now_ + kLatency;
    uint32_t full_bits = 0;
    for (int p = 0; p < kFullBits; ++p) full_bits |= static_cast<uint32_t>(w.full_bit(v, p)) << p;
    r.word = w.root[v] | (static_cast<uint32_t>(w.growth[v]) << kWordGrowthLsb) |
             (full_bits << kWordFullLsb) | (static_cast<uint32_t>(w.defect[v]) << kWordDefect) |
             (static_cast<uint32_t>(parity_[v]) << kWordParity) |
             (static_cast<uint32_t>(visible_[v]) << kWordBusy);
    r.down_full = w.full_bit(v, kDown);
    // Growth and parity are no business of the engine
    if (junk_) {
      r.word ^= static_cast<uint32_t>(rng_() & 7) << kWordGrowthLsb;
      r.word ^= static_cast<uint32_t>(rng_() & 1) << kWordParity;
    }
    for (int p = 0; p < kPorts; ++p) {
      int far = -1;
      const int role = w.role(v, p, &far);
      uint8_t fv = 0;
      if (role == kNeighbour) {
        fv = visible_[far];
      } else if (role == kBoundary) {
        fv = junk_ ? (rng_() & 1) : 0;
      } else if (junk_) {
        // Full bits of a port with no role must be ignored
        if (p == kDown) {
          r.down_full = rng_() & 1;
        } else {
          r.word |= static_cast<uint32_t>(rng_() & 1) << (kWordFullLsb + p);
        }
        fv = rng_() & 1;
      }
      r.far_visited |= fv << p;
      r.role_edge |= (role != kOff) << p;
      r.role_boundary |= (role == kBoundary) << p;
    }
    return r;
  }

  void fail(const std::string& message) {
    if (error_.empty()) error_ = message + " at cycle " + std::to_string(now_);
  }

  // One clock cycle of the environment around the engine
  void step() {
    const Window& w = *w_;

    // Marks land
    for (size_t i = 0; i < marks_.size();) {
      if (marks_[i].due <= now_) {
        visible_[marks_[i].vertex] = 1;
        refresh_candidate(marks_[i].vertex);
        min_dirty_ = true;
        marks_[i] = marks_.back();
        marks_.pop_back();
      } else {
        ++i;
      }
    }

    // Contact beats land: parity of every vertex of the layer takes its contact
    while (!contacts_.empty() && contacts_.front().due <= now_) {
      const int layer = contacts_.front().layer;
      for (int t = 0; t < kTiles; ++t) {
        const int v = layer * kTiles + t;
        parity_[v] = contact_[v];
        refresh_candidate(v);
      }
      min_dirty_ = true;
      contacts_.pop_front();
    }

    // Min tree: mode seen kLatency cycles late, result kMinDepth cycles late
    const int mode_seen = mode_history_.size() > static_cast<size_t>(kLatency)
                              ? mode_history_[mode_history_.size() - 1 - kLatency]
                              : 0;
    if (mode_seen != last_mode_seen_) min_dirty_ = true;
    last_mode_seen_ = mode_seen;
    if (min_dirty_) {
      min_now_ = compute_min(mode_seen);
      min_dirty_ = false;
    }
    min_history_.push_back(min_now_);
    while (min_history_.size() > static_cast<size_t>(kMinDepth) + 1) min_history_.pop_front();
    const MinOut& out = min_history_.size() > static_cast<size_t>(kMinDepth)
                            ? min_history_.front()
                            : MinOut{false, 0, 0};

    // Inputs of this cycle
    clear_inputs();
    if (!responses_.empty() && responses_.front().due == now_) {
      const Response& r = responses_.front();
      top_->resp_valid = 1;
      top_->resp_word = r.word;
      top_->resp_down_full = r.down_full;
      top_->resp_far_visited = r.far_visited;
      top_->resp_role_edge = r.role_edge;
      top_->resp_role_boundary = r.role_boundary;
      responses_.pop_front();
    }
    top_->min_valid = out.valid;
    top_->min_layer = out.layer;
    top_->min_tile = out.tile;
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    top_->edge_ready = coin(rng_) < ready_probability_;
    top_->clk = 0;
    top_->eval();

    // Outputs sampled at the coming edge
    mode_history_.push_back(top_->min_mode);
    if (mode_history_.size() > 64) mode_history_.pop_front();
    // A beat always lands at the full access latency, the latest the array
    // allows, so that a sample taken too soon misses it
    if (top_->contact_valid && top_->rst_n) {
      const int layer = top_->contact_layer;
      const int expected = contact_layer_next_ < 0 ? 0 : contact_layer_next_;
      if (top_->acc_valid) fail("access in the cycle of a contact beat");
      if (layer != expected || layer >= w.layers) {
        fail("contact beat for layer " + std::to_string(layer) + ", expected " + std::to_string(expected));
      } else {
        contact_sent_[layer] = 1;
        contacts_.push_back({now_ + kLatency, layer});
        contact_layer_next_ = layer + 1;
        if (contact_layer_next_ == w.layers) {
          contact_layer_next_ = -1;
          ++contact_passes_;
        }
      }
    } else if (contact_layer_next_ >= 0 && top_->rst_n) {
      fail("contact pass stops after layer " + std::to_string(contact_layer_next_ - 1));
    }

    if (top_->acc_valid) {
      const int layer = top_->acc_layer;
      const int tile = top_->acc_tile;
      const int op = top_->acc_op;
      if (layer >= w.layers || tile >= kTiles || !in_code(w.d, tile)) {
        fail("access outside the window (" + std::to_string(layer) + "," + std::to_string(tile) + ")");
      } else {
        const int v = layer * kTiles + tile;
        // Only a boundary gather reads and marks in BOUNDARY mode
        if (op == 2 && top_->min_mode == 1) {
          const int settled = settled_boundary_min();
          if (contact_passes_ == 0 || settled != v) {
            fail("boundary sample " + std::to_string(v + 1) + " before the contact pass settled (settled " +
                 std::to_string(settled + 1) + ")");
          }
        }
        if (op == 1 || op == 2) {
          if (marked_[v]) fail("vertex " + std::to_string(v + 1) + " marked twice");
          marked_[v] = 1;
          int delay = kLatency;
          if (lag_ == kLagFast) delay = 1;
          if (lag_ == kLagRandom) delay = 1 + static_cast<int>(rng_() % kLatency);
          marks_.push_back({now_ + delay, v});
        }
        if (op == 0 || op == 2) responses_.push_back(respond(v));
        if (op == 3) fail("parity toggle from the peeling engine");
      }
    }
    if (top_->edge_valid && top_->edge_ready) {
      if (end_seen_) fail("edge after the end beat");
      if (top_->edge_end) {
        end_seen_ = true;
      } else {
        edges_.push_back({top_->edge_layer, top_->edge_tile, top_->edge_port});
      }
    }
    if (top_->cluster) ++clusters_;
    if (top_->done) {
      if (!end_seen_) fail("done before the end beat");
      done_ = true;
    }

    top_->clk = 1;
    top_->eval();
    ++now_;
  }

  Vkuf_peel* top_ = nullptr;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;
  const Window* w_ = nullptr;
  MarkLag lag_ = kLagWorst;
  bool junk_ = false;
  double ready_probability_ = 1.0;
  std::vector<uint8_t> visible_;
  std::vector<uint8_t> marked_;
  std::vector<Mark> marks_;
  std::vector<uint8_t> parity_;
  std::vector<uint8_t> contact_;
  std::vector<uint8_t> contact_sent_;
  std::deque<Contact> contacts_;
  int contact_layer_next_ = -1;
  int contact_passes_ = 0;
  std::set<int> defect_candidates_;
  std::set<int> boundary_candidates_;
  std::deque<Response> responses_;
  std::deque<int> mode_history_;
  std::deque<MinOut> min_history_;
  MinOut min_now_{false, 0, 0};
  int last_mode_seen_ = 0;
  bool min_dirty_ = true;
  std::vector<Edge> edges_;
  int clusters_ = 0;
  bool done_ = false;
  bool end_seen_ = false;
  std::string error_;
};

// Directed clusters
std::vector<Window> directed_windows() {
  std::vector<Window> out;
  Window w;

  w.setup("pair", 5, 2, 1, false, true);
  w.grow_edge(0, 9, 2);
  w.defect[9] = w.defect[16] = 1;
  w.compute_roots();
  out.push_back(w);

  w.setup("chain", 9, 1, 1, true, false);
  w.grow_edge(0, 9, 3);
  w.grow_edge(0, 17, 3);
  w.grow_edge(0, 26, 3);
  w.grow_edge(0, 34, 3);
  w.defect[9] = w.defect[43] = 1;
  w.compute_roots();
  out.push_back(w);

  // The 4-cycle 17-10-18-26 of the design review, defects on 17 and 18
  w.setup("cycle-17-10-18-26", 5, 1, 1, true, false);
  w.grow_edge(0, 9, 2);
  w.grow_edge(0, 9, 3);
  w.grow_edge(0, 16, 3);
  w.grow_edge(0, 17, 2);
  w.defect[16] = w.defect[17] = 1;
  w.compute_roots();
  out.push_back(w);

  w.setup("cycle-opposite", 5, 1, 1, true, false);
  w.grow_edge(0, 9, 2);
  w.grow_edge(0, 9, 3);
  w.grow_edge(0, 16, 3);
  w.grow_edge(0, 17, 2);
  w.defect[9] = w.defect[25] = 1;
  w.compute_roots();
  out.push_back(w);

  // Time ladder: rungs 9-17 on six layers joined by time edges
  w.setup("time-ladder", 5, 6, 6, true, true);
  for (int l = 0; l < 6; ++l) {
    w.grow_edge(l, 9, 3);
    if (l < 5) {
      w.grow_edge(l, 9, kUp);
      w.grow_edge(l, 17, kUp);
    }
  }
  w.defect[0 * kTiles + 9] = w.defect[5 * kTiles + 17] = 1;
  w.defect[2 * kTiles + 17] = w.defect[3 * kTiles + 9] = 1;
  w.compute_roots();
  out.push_back(w);

  // Spatial ladder: every neighbour edge among rows 1-4, slots 0-3
  w.setup("spatial-ladder", 9, 1, 1, true, false);
  for (int r = 1; r <= 4; ++r) {
    for (int m = 0; m < 4; ++m) {
      for (int p = 0; p < 4; ++p) {
        int far = -1;
        const int t = r * kSlots + m;
        if (spatial_role(9, t, p, &far) != kNeighbour) continue;
        if (far / kSlots < 1 || far / kSlots > 4 || far % kSlots > 3) continue;
        w.grow_edge(0, t, p);
      }
    }
  }
  w.defect[9] = w.defect[27] = w.defect[18] = w.defect[34] = 1;
  w.compute_roots();
  out.push_back(w);

  // Lone defect beside the left boundary
  w.setup("boundary-root", 5, 1, 1, true, false);
  w.grow_edge(0, 8, 0);
  w.defect[8] = 1;
  w.compute_roots();
  out.push_back(w);

  // Two parallel boundary edges and the open time boundary at the corner
  w.setup("parallel-boundary", 3, 1, 1, false, true);
  w.grow_edge(0, 8, 0);
  w.grow_edge(0, 8, 2);
  w.grow_edge(0, 8, kUp);
  w.defect[8] = 1;
  w.compute_roots();
  out.push_back(w);

  w.setup("parallel-boundary-sw", 3, 1, 1, true, false);
  w.grow_edge(0, 8, 2);
  w.grow_edge(0, 8, 0);
  w.defect[8] = 1;
  w.compute_roots();
  out.push_back(w);

  // One cluster from the left to the right boundary
  w.setup("both-boundaries", 3, 1, 1, true, false);
  w.grow_edge(0, 8, 0);
  w.grow_edge(0, 8, 1);
  w.grow_edge(0, 0, 3);
  w.defect[0] = 1;
  w.compute_roots();
  out.push_back(w);

  w.setup("both-boundaries-wide", 7, 1, 1, true, false);
  w.grow_edge(0, 8, 0);
  w.grow_edge(0, 8, 1);
  w.grow_edge(0, 0, 3);
  w.grow_edge(0, 9, 1);
  w.grow_edge(0, 1, 3);
  w.grow_edge(0, 10, 1);
  w.grow_edge(0, 2, 3);
  w.defect[8] = w.defect[1] = w.defect[10] = 1;
  w.compute_roots();
  out.push_back(w);

  // Cluster across the commit line, and one wholly in the buffer region
  w.setup("commit-line", 5, 4, 2, false, true);
  w.grow_edge(0, 9, kUp);
  w.grow_edge(1, 9, kUp);
  w.grow_edge(2, 9, kUp);
  w.defect[1 * kTiles + 9] = w.defect[2 * kTiles + 9] = 1;
  w.grow_edge(2, 17, kUp);
  w.defect[2 * kTiles + 17] = w.defect[3 * kTiles + 17] = 1;
  w.compute_roots();
  out.push_back(w);

  w.setup("buffer-only", 5, 4, 2, false, true);
  w.grow_edge(2, 17, kUp);
  w.grow_edge(3, 17, 2);
  w.defect[2 * kTiles + 17] = w.defect[3 * kTiles + 25] = 1;
  w.compute_roots();
  out.push_back(w);

  // Boundary pass that also takes a buffer cluster at the open time boundary
  w.setup("boundary-with-buffer", 5, 4, 2, false, true);
  w.grow_edge(0, 8, 0);
  w.defect[8] = 1;
  w.grow_edge(3, 17, kUp);
  w.grow_edge(3, 17, 2);
  w.defect[3 * kTiles + 25] = 1;
  w.compute_roots();
  out.push_back(w);

  // The only contact vertex sits on the open time boundary of the top layer,
  // so its beat is the last of the pass: a skipped pass, or a gather that
  // samples before that beat has settled, finds no boundary vertex
  w.setup("contact-top-layer", 5, 6, 3, false, true);
  for (int l = 0; l < 6; ++l) w.grow_edge(l, 9, kUp);
  w.defect[9] = 1;
  w.compute_roots();
  out.push_back(w);

  // Several clusters in one window, and an odd lone root
  w.setup("several", 7, 3, 2, false, true);
  w.grow_edge(0, 9, 2);
  w.defect[9] = w.defect[16] = 1;
  w.grow_edge(1, 18, 3);
  w.grow_edge(1, 18, kUp);
  w.defect[kTiles + 18] = w.defect[2 * kTiles + 18] = 1;
  w.defect[kTiles + 2] = 1;
  w.grow_edge(0, 24, 0);
  w.defect[24] = 1;
  w.compute_roots();
  out.push_back(w);

  // Whole window in one cluster: a vertex root, then the boundary with every
  // boundary edge of the code and the open time boundary grown
  w.setup("full-window-vertex-root", 17, 34, 17, true, true);
  for (int v = 0; v < w.vertices(); ++v) {
    for (int p = 0; p < kPorts; ++p) {
      int far = -1;
      if (w.role(v, p, &far) == kNeighbour && p != kDown) w.full_bit(v, p) = 1;
    }
    w.defect[v] = (v * 7 + 3) % 5 == 0;
  }
  w.compute_roots();
  out.push_back(w);

  w.setup("full-window-boundary-root", 17, 34, 20, false, true);
  for (int v = 0; v < w.vertices(); ++v) {
    for (int p = 0; p < kPorts; ++p) {
      int far = -1;
      if (w.role(v, p, &far) != kOff && p != kDown) w.full_bit(v, p) = 1;
    }
    w.growth[v] = kGrowthMax;
    w.defect[v] = (v * 5 + 1) % 3 == 0;
  }
  w.compute_roots();
  out.push_back(w);

  w.setup("empty", 17, 34, 17, false, true);
  w.compute_roots();
  out.push_back(w);

  return out;
}

int pick(std::mt19937_64& rng, std::initializer_list<int> values) {
  std::vector<int> v(values);
  return v[rng() % v.size()];
}

// Random defects grown by the specification's growth rule, every other
// window with random weights. With every weight 2 the growth must set exactly
// the edges of release 1.0's half-edge growth; *release_ok tells.
Window grown_window(std::mt19937_64& rng, int index, bool* release_ok) {
  Window w;
  const int d = pick(rng, {3, 5, 7, 9, 11, 13, 15, 17});
  const int layers = 1 + static_cast<int>(rng() % kMaxLayers);
  const bool fin = rng() & 1;
  const int commit = fin ? layers : static_cast<int>(rng() % (layers + 1));
  const bool phenom = (rng() % 4) != 0;
  w.setup("grown-" + std::to_string(index), d, layers, commit, fin, phenom);
  const double p = std::vector<double>{0.001, 0.005, 0.02, 0.06}[rng() % 4];
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  for (int v = 0; v < w.vertices(); ++v) {
    if (in_code(d, v % kTiles) && coin(rng) < p) w.defect[v] = 1;
  }
  const bool unit = (index % 2) == 0;
  if (!unit) {
    for (int& weight : w.weights) weight = 1 + static_cast<int>(rng() % kGrowthMax);
    w.name += " weights " + std::to_string(w.weights[0]) + std::to_string(w.weights[1]) +
              std::to_string(w.weights[2]) + std::to_string(w.weights[3]);
  }
  Window release = w;
  w.grow_from_defects();
  w.compute_roots();
  *release_ok = true;
  if (unit) {
    release.grow_by_halves();
    *release_ok = w.same_edges(release);
  }
  return w;
}

// Dense random edges: large clusters for the backlog, credits and CAM
Window dense_window(std::mt19937_64& rng, int index) {
  Window w;
  const int d = pick(rng, {3, 5, 9, 13, 17});
  const int layers = 1 + static_cast<int>(rng() % kMaxLayers);
  const bool fin = rng() & 1;
  const int commit = static_cast<int>(rng() % (layers + 1));
  w.setup("dense-" + std::to_string(index), d, layers, commit, fin, (rng() % 5) != 0);
  const double q = std::vector<double>{0.3, 0.6, 0.85, 1.0}[rng() % 4];
  const double b = std::vector<double>{0.0, 0.1, 0.5}[rng() % 3];
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  for (int v = 0; v < w.vertices(); ++v) {
    if (!in_code(d, v % kTiles)) continue;
    for (int p = 0; p < kPorts; ++p) {
      int far = -1;
      const int r = w.role(v, p, &far);
      if (r == kOff || p == kDown) continue;
      if (r == kBoundary && coin(rng) < q * b) w.full_bit(v, p) = 1;
      if (r == kNeighbour && far > v && coin(rng) < q * q) {
        w.full_bit(v, p) = 1;
        if (p < kUp) w.full_bit(far, opposite(p)) = 1;
      }
    }
    w.growth[v] = static_cast<uint8_t>(rng() % (kGrowthMax + 1));
    if (coin(rng) < 0.15) w.defect[v] = 1;
  }
  w.compute_roots();
  return w;
}

// Grown by the reference model; its own peel result comes back too
bool model_window(std::mt19937_64& rng, int index, Window* w, std::vector<Edge>* model_edges,
                  int* model_clusters, std::string* error) {
  kuf::WindowSpec spec;
  spec.distance = pick(rng, {3, 5, 7, 9, 11, 13, 15, 17});
  spec.layers = 1 + static_cast<int>(rng() % kMaxLayers);
  spec.final = rng() & 1;
  spec.commit_layers = spec.final ? spec.layers : spec.layers / 2;
  spec.code_capacity = (rng() % 4) == 0;
  spec.basis = (rng() & 1) ? kuf::Basis::Z : kuf::Basis::X;
  if (index % 2 == 1) {
    for (int& weight : spec.weights) weight = 1 + static_cast<int>(rng() % kGrowthMax);
  }
  const double p = std::vector<double>{0.001, 0.01, 0.03}[rng() % 3];
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  spec.defects.assign(spec.layers, kuf::TileBits());
  for (int l = 0; l < spec.layers; ++l) {
    for (int t = 0; t < kTiles; ++t) {
      if (in_code(spec.distance, t) && coin(rng) < p) spec.defects[l][t] = 1;
    }
  }
  w->setup("model-" + std::to_string(index), spec.distance, spec.layers, spec.commit_layers,
           spec.final, !spec.code_capacity);
  const kuf::ClassWeights slots = kuf::tile_slot_weights(spec.basis, spec.weights);
  for (int slot = 0; slot < 4; ++slot) w->weights[slot] = slots[slot];
  w->name += std::string(spec.basis == kuf::Basis::Z ? " Z" : " X") + " weights " +
             std::to_string(spec.weights[0]) + std::to_string(spec.weights[1]) +
             std::to_string(spec.weights[2]) + std::to_string(spec.weights[3]);
  try {
    kuf::WindowDecoder dec(spec, false);
    dec.load();
    int guard = 0;
    while (dec.merge()) {
      dec.odd();
      dec.grow();
      if (++guard > 100000) throw kuf::ModelError("growth does not terminate");
    }
    for (int v = 0; v < w->vertices(); ++v) {
      const int l = v / kTiles;
      const int t = v % kTiles;
      w->set_word(v, dec.word(l, t));
      for (int port = 0; port < kPorts; ++port) {
        int far = -1;
        const int mine = w->role(v, port, &far);
        const int theirs = static_cast<int>(dec.role(l, t, port));
        if (mine != theirs) {
          *error = "port role differs from the model at " + std::to_string(l) + "/" +
                   std::to_string(t) + "/" + std::to_string(port);
          return false;
        }
      }
    }
    for (int v = 0; v < w->vertices(); ++v) {
      for (int port = 0; port < kPorts; ++port) {
        int far = -1;
        if (w->role(v, port, &far) == kOff) continue;
        if (w->grown(v, port) != dec.fully_grown(v / kTiles, v % kTiles, port)) {
          *error = "full bit of " + std::to_string(v / kTiles) + "/" + std::to_string(v % kTiles) + "/" +
                   std::to_string(port) + " differs from the model's edge";
          return false;
        }
      }
    }
    dec.peel();
    model_edges->clear();
    for (const kuf::PeelEdge& e : dec.edges()) model_edges->push_back({e.layer, e.tile, e.port});
    *model_clusters = dec.result().clusters;
  } catch (const kuf::ModelError& e) {
    *error = std::string("model error: ") + e.what();
    return false;
  }
  return true;
}

// Phenomenological noise at rate p: data errors flip the events of their
// stabilizers in one layer, measurement errors those of one stabilizer in two
kuf::WindowSpec noise_window(std::mt19937_64& rng, int d, int layers, int commit, double p) {
  kuf::WindowSpec spec = empty_window(d, layers, commit, false, false);
  std::vector<std::vector<int>> tiles_of(d * d);
  for (int t = 0; t < kTiles; ++t) {
    if (!in_code(d, t)) continue;
    for (int port = 0; port < 4; ++port) {
      int far = -1;
      if (spatial_role(d, t, port, &far) == kOff) continue;
      const int a = t / kSlots - 1 + port / 2;
      const int b = column_of(t) - 1 + port % 2;
      tiles_of[a * d + b].push_back(t);
    }
  }
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  for (int l = 0; l < layers; ++l) {
    for (int q = 0; q < d * d; ++q) {
      if (coin(rng) >= p) continue;
      for (int t : tiles_of[q]) spec.defects[l].flip(t);
    }
    for (int t = 0; t < kTiles; ++t) {
      if (!in_code(d, t) || coin(rng) >= p) continue;
      spec.defects[l].flip(t);
      if (l + 1 < layers) spec.defects[l + 1].flip(t);
    }
  }
  return spec;
}

// Peel cycles of full-size windows under nominal timing
int measure_budget(int count, int seed) {
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 0x2545f4914f6cdd1dull + 7);
  Bench bench(static_cast<uint64_t>(seed));
  std::vector<uint64_t> cycles;
  std::vector<int> clusters;
  PeelStats stats;
  PeelStats worst_stats;
  uint64_t worst = 0;
  int worst_clusters = 0;
  for (int i = 0; i < count; ++i) {
    const kuf::WindowSpec spec = noise_window(rng, 17, 34, 17, 0.001);
    Window w;
    w.setup("budget-" + std::to_string(i), 17, 34, 17, false, true);
    kuf::WindowDecoder dec(spec, false);
    dec.load();
    while (dec.merge()) {
      dec.odd();
      dec.grow();
    }
    for (int v = 0; v < w.vertices(); ++v) {
      w.set_word(v, dec.word(v / kTiles, v % kTiles));
    }
    uint64_t n = 0;
    std::string error;
    if (!bench.run(w, 1.0, Bench::kLagWorst, false, &n, &error)) {
      std::printf("FAIL budget window %d: %s\n", i, error.c_str());
      return 1;
    }
    cycles.push_back(n);
    clusters.push_back(bench.clusters());
    int unused = 0;
    PeelStats one;
    reference_peel(w, &unused, &one);
    stats.entries += one.entries;
    stats.boundary_passes += one.boundary_passes;
    stats.boundary_children += one.boundary_children;
    if (n > worst) {
      worst = n;
      worst_stats = one;
      worst_clusters = bench.clusters();
    }
  }
  std::vector<uint64_t> sorted = cycles;
  std::sort(sorted.begin(), sorted.end());
  double mean_clusters = 0;
  for (int c : clusters) mean_clusters += c;
  mean_clusters /= count;
  std::printf("peel budget d 17, 34 layers, commit 17, p 0.001, %d windows: cycles median %llu, "
              "99th percentile %llu, max %llu; clusters per window %.2f\n",
              count, static_cast<unsigned long long>(sorted[sorted.size() / 2]),
              static_cast<unsigned long long>(sorted[(sorted.size() * 99) / 100]),
              static_cast<unsigned long long>(sorted.back()), mean_clusters);
  std::printf("per window: %.2f list entries, %.2f boundary passes, %.2f boundary children\n",
              static_cast<double>(stats.entries) / count, static_cast<double>(stats.boundary_passes) / count,
              static_cast<double>(stats.boundary_children) / count);
  std::printf("slowest window: %llu cycles, %d clusters, %d list entries, %d boundary children\n",
              static_cast<unsigned long long>(worst), worst_clusters, worst_stats.entries,
              worst_stats.boundary_children);
  return 0;
}

int arg_int(int argc, char** argv, const char* name, int fallback) {
  const size_t n = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], name, n) == 0 && argv[i][n] == '=') return std::atoi(argv[i] + n + 1);
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const int seed = arg_int(argc, argv, "+seed", 1);
  const int grown = arg_int(argc, argv, "+grown", 120);
  const int dense = arg_int(argc, argv, "+dense", 40);
  const int model = arg_int(argc, argv, "+model", 60);
  const int budget = arg_int(argc, argv, "+budget", 0);
  if (budget > 0) return measure_budget(budget, seed);
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 1);
  Bench bench(static_cast<uint64_t>(seed));
  int failures = 0;
  int windows = 0;
  uint64_t worst_cycles = 0;

  int random_contact = 0;
  int random_plain = 0;
  auto run_one = [&](const Window& w, double ready, Bench::MarkLag lag, bool junk) {
    uint64_t cycles = 0;
    std::string error;
    ++windows;
    if (!bench.run(w, ready, lag, junk, &cycles, &error)) {
      ++failures;
      std::printf("FAIL seed %d window %s (d %d, layers %d, commit %d, %s, %s), ready %.2f, lag %d: %s\n",
                  seed, w.name.c_str(), w.d, w.layers, w.commit, w.final_window ? "final" : "open",
                  w.time_edges ? "phenomenological" : "code capacity", ready, static_cast<int>(lag),
                  error.c_str());
      return false;
    }
    worst_cycles = std::max(worst_cycles, cycles);
    return true;
  };
  auto count_pass = [&]() { ++(bench.contact_passes() > 0 ? random_contact : random_plain); };

  // Directed clusters under every timing corner
  // The whole-window clusters take two corners only, to keep the run short
  for (const Window& w : directed_windows()) {
    const bool big = w.name.compare(0, 11, "full-window") == 0;
    for (double ready : {1.0, 0.3}) {
      for (Bench::MarkLag lag : {Bench::kLagWorst, Bench::kLagFast, Bench::kLagRandom}) {
        if (big && (ready == 1.0) != (lag == Bench::kLagWorst)) continue;
        if (big && ready != 1.0 && lag != Bench::kLagRandom) continue;
        if (!run_one(w, ready, lag, lag == Bench::kLagRandom)) break;
      }
    }
    uint64_t cycles = 0;
    std::string error;
    if (!big && bench.run(w, 1.0, Bench::kLagWorst, false, &cycles, &error)) {
      std::printf("directed %-22s edges %3zu clusters %2d cycles %6llu\n", w.name.c_str(),
                  bench.edges().size(), bench.clusters(), static_cast<unsigned long long>(cycles));
    }
  }

  // Reset in the middle of windows, then a clean window
  {
    const std::vector<Window> directed = directed_windows();
    for (int cycles : {5, 30, 60, 400}) {
      const Window& w = directed[cycles % directed.size()];
      std::string error;
      ++windows;
      if (!bench.interrupt(w, cycles, &error)) {
        ++failures;
        std::printf("FAIL seed %d reset after %d cycles in window %s: %s\n", seed, cycles, w.name.c_str(),
                    error.c_str());
      }
      run_one(directed[2], 0.5, Bench::kLagWorst, false);
    }
  }

  std::uniform_real_distribution<double> coin(0.0, 1.0);
  auto random_ready = [&]() { return std::vector<double>{1.0, 0.7, 0.2}[rng() % 3]; };
  auto random_lag = [&]() { return static_cast<Bench::MarkLag>(rng() % 3); };

  for (int i = 0; i < grown; ++i) {
    bool release_ok = false;
    const Window w = grown_window(rng, i, &release_ok);
    if (!release_ok) {
      ++failures;
      std::printf("FAIL seed %d window %s: growth with every weight 2 differs from release 1.0's\n", seed,
                  w.name.c_str());
    }
    if (run_one(w, random_ready(), random_lag(), rng() & 1)) count_pass();
  }
  for (int i = 0; i < dense; ++i) {
    const Window w = dense_window(rng, i);
    if (run_one(w, random_ready(), random_lag(), rng() & 1)) count_pass();
  }

  int model_mismatches = 0;
  for (int i = 0; i < model; ++i) {
    Window w;
    std::vector<Edge> model_edges;
    int model_clusters = 0;
    std::string error;
    if (!model_window(rng, i, &w, &model_edges, &model_clusters, &error)) {
      ++failures;
      std::printf("FAIL seed %d model window %d: %s\n", seed, i, error.c_str());
      continue;
    }
    if (!run_one(w, random_ready(), random_lag(), rng() & 1)) continue;
    count_pass();
    if (!(model_edges == bench.edges()) || model_clusters != bench.clusters()) {
      ++model_mismatches;
      ++failures;
      std::printf("FAIL seed %d window %s: engine and reference BFS agree, model differs (%zu edges, %d clusters vs %zu, %d)\n",
                  seed, w.name.c_str(), model_edges.size(), model_clusters, bench.edges().size(),
                  bench.clusters());
    }
  }

  // Random windows must take both paths, with and without a boundary cluster
  std::printf("seed %d: random windows with a contact pass %d, without %d\n", seed, random_contact,
              random_plain);
  if (grown + dense + model >= 20 && (random_contact == 0 || random_plain == 0)) {
    ++failures;
    std::printf("FAIL seed %d: random windows do not cover both paths\n", seed);
  }

#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  std::printf("seed %d: %d windows, %d failures, worst window %llu cycles, %llu cycles in all\n", seed,
              windows, failures, static_cast<unsigned long long>(worst_cycles),
              static_cast<unsigned long long>(bench.cycles()));
  return failures == 0 ? 0 : 1;
}
