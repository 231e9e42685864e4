// Geometry and single-window decoder of the reference model
#include <algorithm>
#include <numeric>
#include <sstream>

#include "kuf_model.h"

namespace kuf {

namespace {

bool x_stabilizer(int distance, int i, int j) {
  return i >= 0 && i <= distance && j >= 1 && j <= distance - 1 && ((i + j) % 2 == 0);
}

int tile_of_plaquette(int slots, int i, int j) {
  int slot = (j - 1 - ((i % 2 == 0) ? 1 : 0)) / 2;
  return i * slots + slot;
}

std::string where(int layer, int tile) {
  std::ostringstream out;
  out << "layer " << layer << " tile " << tile;
  return out.str();
}

}  // namespace

Geometry::Geometry(int distance, const BuildSize& build) : distance_(distance), build_(build) {
  if (!build.check().empty()) throw ModelError("geometry: " + build.check());
  if (distance < kDistanceMin || distance > build.max_distance || distance % 2 == 0) {
    throw ModelError("bad distance " + std::to_string(distance));
  }
  const int slots = build.slots();
  const int data_rows = build.max_distance;
  const int data_cols = build.data_cols();
  position_tiles_.assign(kDataBits, {});
  index_.fill(-1);
  in_code_.fill(false);
  const int slots_used = (distance - 3) / 2 + 1;
  for (int tile = 0; tile < build.tiles(); ++tile) {
    const int r = tile / slots;
    const int m = tile % slots;
    const int i = r;
    const int j = 2 * m + 1 + ((r % 2 == 0) ? 1 : 0);
    in_code_[tile] = r <= distance && m < slots_used;
    static const int qubit_di[kLinks] = {-1, -1, 0, 0};
    static const int qubit_dj[kLinks] = {-1, 0, -1, 0};
    static const int other_di[kLinks] = {-1, -1, 1, 1};
    static const int other_dj[kLinks] = {-1, 1, -1, 1};
    for (int port = 0; port < kLinks; ++port) {
      const int a = i + qubit_di[port];
      const int b = j + qubit_dj[port];
      const bool in_array = a >= 0 && a < data_rows && b >= 0 && b < data_cols;
      data_[tile][port] = in_array ? a * data_cols + b : -1;
      neighbour_[tile][port] = -1;
      role_[tile][port] = kRoleOff;
      if (!in_code_[tile]) continue;
      const bool qubit_in_code = a >= 0 && a < distance && b >= 0 && b < distance;
      if (!qubit_in_code) continue;
      const int oi = i + other_di[port];
      const int oj = j + other_dj[port];
      if (x_stabilizer(distance, oi, oj)) {
        role_[tile][port] = kRoleNeighbour;
        neighbour_[tile][port] = tile_of_plaquette(slots, oi, oj);
      } else {
        role_[tile][port] = kRoleBoundary;
      }
      position_tiles_[data_[tile][port]].push_back(tile);
    }
    if (in_code_[tile]) {
      index_[tile] = static_cast<int>(order_.size());
      order_.push_back(tile);
    }
  }
  if (code_tiles() != (distance * distance - 1) / 2) {
    throw ModelError("geometry: wrong stabilizer count");
  }
}

int Geometry::edge_class(Basis basis, int tile, int port) const {
  const Role r = role(tile, port);
  if (r == kRoleOff) return -1;
  if (r == kRoleBoundary) return kClassBoundary;

  // Array displacement to the diagonal neighbour, then the physical one
  static const int other_di[kLinks] = {-1, -1, 1, 1};
  static const int other_dj[kLinks] = {-1, 1, -1, 1};
  int di = other_di[port];
  int dj = other_dj[port];
  if (basis == Basis::Z) {
    // Array plaquette (i, j) is physical plaquette (j, d - i)
    const int physical_di = dj;
    const int physical_dj = -di;
    di = physical_di;
    dj = physical_dj;
  }
  return di == dj ? kClassNWSE : kClassNESW;
}

int Geometry::qubit_class(Basis basis, int r, int c) const {
  const int position = array_position(basis, r, c);
  const int tile = position_tiles_[position].at(0);
  for (int port = 0; port < kLinks; ++port) {
    if (role_[tile][port] != kRoleOff && data_[tile][port] == position) {
      return edge_class(basis, tile, port);
    }
  }
  throw ModelError("qubit_class: qubit outside the code");
}

ClassWeights tile_slot_weights(Basis basis, const ClassWeights& weights) {
  ClassWeights slots = weights;
  if (basis == Basis::Z) std::swap(slots[0], slots[1]);
  return slots;
}

int Geometry::array_position(Basis basis, int r, int c) const {
  if (basis == Basis::Z) return (distance_ - 1 - c) * data_cols() + r;
  return r * data_cols() + c;
}

int Geometry::physical_index(Basis basis, int a, int b) const {
  if (basis == Basis::Z) return b * distance_ + (distance_ - 1 - a);
  return a * distance_ + b;
}

WindowDecoder::WindowDecoder(const WindowSpec& spec, bool keep_phases)
    : WindowDecoder(spec, std::make_shared<const Geometry>(spec.distance, spec.build),
                    keep_phases) {}

WindowDecoder::WindowDecoder(const WindowSpec& spec, std::shared_ptr<const Geometry> geometry,
                             bool keep_phases)
    : spec_(spec), geometry_(std::move(geometry)), tiles_(spec.build.tiles()),
      keep_phases_(keep_phases) {
  if (!geometry_ || geometry_->distance() != spec_.distance ||
      !(geometry_->build() == spec_.build)) {
    throw ModelError("window: geometry of another distance or build");
  }
  if (spec_.layers < 1 || spec_.layers > spec_.build.max_window) {
    throw ModelError("window: bad layer count " + std::to_string(spec_.layers));
  }
  if (spec_.commit_layers < 0 || spec_.commit_layers > spec_.layers) {
    throw ModelError("window: bad commit layer count");
  }
  if (static_cast<int>(spec_.defects.size()) != spec_.layers) {
    throw ModelError("window: defects must have one entry per layer");
  }
  if (!spec_.erasures.empty() && static_cast<int>(spec_.erasures.size()) != spec_.layers) {
    throw ModelError("window: erasures must be empty or one entry per layer");
  }
  if (!spec_.time_erasures.empty() &&
      static_cast<int>(spec_.time_erasures.size()) != spec_.layers) {
    throw ModelError("window: time erasures must be empty or one entry per layer");
  }
  if (spec_.basis != Basis::X && spec_.basis != Basis::Z) {
    throw ModelError("window: basis must be X or Z");
  }
  const std::string fault = check_weights(spec_.weights);
  if (!fault.empty()) throw ModelError("window: " + fault);
  for (int t = 0; t < tiles_; ++t) {
    for (int port = 0; port < kLinks; ++port) {
      port_class_[t][port] = geometry_->edge_class(spec_.basis, t, port);
      weights_[t][port] = port_class_[t][port] < 0 ? 0 : spec_.weights[port_class_[t][port]];
    }
    if (geometry_->in_code(t)) code_tiles_.push_back(t);
  }
  vertices_ = spec_.layers * tiles_;
}

Role WindowDecoder::role(int layer, int tile, int port) const {
  if (!geometry_->in_code(tile)) return kRoleOff;
  if (port < kLinks) return geometry_->role(tile, port);
  if (spec_.code_capacity) return kRoleOff;
  if (port == kPortUp) {
    if (layer == spec_.layers - 1) return spec_.final ? kRoleOff : kRoleBoundary;
    return kRoleNeighbour;
  }
  return layer == 0 ? kRoleOff : kRoleNeighbour;
}

int WindowDecoder::neighbour_id(int layer, int tile, int port) const {
  const Role r = role(layer, tile, port);
  if (r == kRoleOff) return -1;
  if (r == kRoleBoundary) return 0;
  if (port < kLinks) return 1 + layer * tiles_ + geometry_->neighbour(tile, port);
  if (port == kPortUp) return 1 + (layer + 1) * tiles_ + tile;
  return 1 + (layer - 1) * tiles_ + tile;
}

int WindowDecoder::weight(int layer, int tile, int port) const {
  const Role r = role(layer, tile, port);
  if (r == kRoleOff) return 0;
  if (port >= kLinks) return spec_.weights[kClassTime];
  return weights_[tile][port];
}

bool WindowDecoder::fully_grown(int layer, int tile, int port) const {
  if (role(layer, tile, port) == kRoleOff) return false;
  if (port == kPortDown) return (full_[vertex(layer - 1, tile)] >> kPortUp) & 1;
  return (full_[vertex(layer, tile)] >> port) & 1;
}

bool WindowDecoder::edge_rule(int layer, int tile, int port) const {
  const Role r = role(layer, tile, port);
  if (r == kRoleOff) return false;
  const int v = vertex(layer, tile);
  if (port <= kPortUp && ((erased_[v] >> port) & 1)) return true;
  if (port == kPortDown && ((erased_[vertex(layer - 1, tile)] >> kPortUp) & 1)) return true;
  const int w = weight(layer, tile, port);
  if (r == kRoleBoundary) return growth_[v] >= w;
  const int u = neighbour_id(layer, tile, port) - 1;
  return growth_[v] + growth_[u] >= w;
}

uint32_t WindowDecoder::word(int layer, int tile) const {
  const int v = vertex(layer, tile);
  uint32_t w = root_[v] & kWordRootMask;
  w |= static_cast<uint32_t>(growth_[v]) << kWordGrowthLsb;
  w |= static_cast<uint32_t>(full_[v]) << kWordFullLsb;
  w |= static_cast<uint32_t>(defect_[v]) << kWordDefect;
  w |= static_cast<uint32_t>(parity_[v]) << kWordParity;
  w |= static_cast<uint32_t>(busy_[v]) << kWordBusy;
  return w;
}

void WindowDecoder::record(Phase phase) {
  if (!keep_phases_) return;
  PhaseState state;
  state.phase = phase;
  state.step = step_;
  state.odd_exists = odd_exists_;
  state.words.resize(vertices_);
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t = 0; t < tiles_; ++t) state.words[vertex(l, t)] = word(l, t);
  }
  phases_.push_back(std::move(state));
}

void WindowDecoder::load() {
  root_.assign(vertices_, 0);
  growth_.assign(vertices_, 0);
  full_.assign(vertices_, 0);
  erased_.assign(vertices_, 0);
  defect_.assign(vertices_, 0);
  parity_.assign(vertices_, 0);
  busy_.assign(vertices_, 0);
  cluster_parity_.assign(vertices_, 0);
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t = 0; t < tiles_; ++t) {
      const int v = vertex(l, t);
      root_[v] = static_cast<uint32_t>(v + 1);
      if (spec_.defects[l][t] && !geometry_->in_code(t)) {
        throw ModelError("window: defect outside the code at " + where(l, t));
      }
      defect_[v] = spec_.defects[l][t];
      parity_[v] = defect_[v];
    }

    // Erased spatial edges
    if (!spec_.erasures.empty()) {
      const DataBits& image = spec_.erasures[l];
      for (int position = 0; position < kDataBits; ++position) {
        if (image[position] && geometry_->tiles_of_position(position).empty()) {
          throw ModelError("window: erasure outside the code at position " +
                           std::to_string(position));
        }
      }
      for (int t : code_tiles_) {
        const int v = vertex(l, t);
        for (int port = 0; port < kLinks; ++port) {
          if (geometry_->role(t, port) == kRoleOff) continue;
          if (image[geometry_->data_position(t, port)]) erased_[v] |= 1u << port;
        }
      }
    }

    // Erased up edges. A flag where the up port is off (the newest layer of
    // a final window, code capacity) has no edge to erase and is dropped.
    if (!spec_.time_erasures.empty()) {
      const TileBits& flags = spec_.time_erasures[l];
      for (int t = 0; t < tiles_; ++t) {
        if (!flags[t]) continue;
        if (!geometry_->in_code(t)) {
          throw ModelError("window: time erasure outside the code at " + where(l, t));
        }
        if (role(l, t, kPortUp) != kRoleOff) erased_[vertex(l, t)] |= 1u << kPortUp;
      }
    }

    for (int t : code_tiles_) {
      const int v = vertex(l, t);
      full_[v] = erased_[v];
      busy_[v] = erased_[v] != 0;
    }
  }
  previous_root_ = root_;
  step_ = 0;
  grown_ = false;
  record(Phase::Load);
  if (measure_costs_) {
    costs_.push_back({Phase::Load, 0, 0, 0});
  }
}

void WindowDecoder::components(std::vector<int>& root_of,
                               std::vector<uint8_t>& parity_of) const {
  // Union-find over vertices, with index vertices_ as the boundary
  std::vector<int> parent(vertices_ + 1);
  std::iota(parent.begin(), parent.end(), 0);
  auto find = [&parent](int x) {
    while (parent[x] != x) {
      parent[x] = parent[parent[x]];
      x = parent[x];
    }
    return x;
  };
  auto unite = [&](int a, int b) {
    a = find(a);
    b = find(b);
    if (a != b) parent[a] = b;
  };
  // Each neighbour edge once (spatial from port SW or SE, time from below)
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t : code_tiles_) {
      const int v = vertex(l, t);
      const uint8_t full = full_[v];
      if (!full) continue;
      for (int port = 0; port < kLinks; ++port) {
        if (!((full >> port) & 1)) continue;
        const Role r = geometry_->role(t, port);
        if (r == kRoleBoundary) {
          unite(v, vertices_);
        } else if (r == kRoleNeighbour && port >= kPortSW) {
          unite(v, vertex(l, geometry_->neighbour(t, port)));
        }
      }
      if (!((full >> kPortUp) & 1)) continue;
      const Role up = role(l, t, kPortUp);
      if (up == kRoleBoundary) unite(v, vertices_);
      if (up == kRoleNeighbour) unite(v, v + tiles_);
    }
  }
  std::vector<int> min_id(vertices_ + 1, -1);
  std::vector<uint8_t> parity(vertices_ + 1, 0);
  min_id[vertices_] = 0;
  for (int v = 0; v < vertices_; ++v) {
    const int set = find(v);
    if (min_id[set] < 0 || v + 1 < min_id[set]) min_id[set] = v + 1;
    parity[set] ^= defect_[v];
  }
  const int boundary_set = find(vertices_);
  min_id[boundary_set] = 0;
  root_of.assign(vertices_, 0);
  parity_of.assign(vertices_, 0);
  for (int v = 0; v < vertices_; ++v) {
    const int set = find(v);
    root_of[v] = min_id[set];
    parity_of[v] = parity[set];
  }
}

int WindowDecoder::cluster_hops(const std::vector<int>& root_of, bool odd_only) const {
  // Multi-source BFS from every root (the boundary: its grown boundary edges)
  std::vector<int> depth(vertices_, -1);
  std::vector<int> queue;
  queue.reserve(vertices_);
  for (int v = 0; v < vertices_; ++v) {
    if (odd_only && !parity_[v]) continue;
    const int layer = v / tiles_;
    const int tile = v % tiles_;
    bool source = root_of[v] == v + 1;
    if (root_of[v] == 0) {
      for (int port = 0; port < kPorts && !source; ++port) {
        source = role(layer, tile, port) == kRoleBoundary && fully_grown(layer, tile, port);
      }
    }
    if (source) {
      depth[v] = 0;
      queue.push_back(v);
    }
  }
  int hops = 0;
  for (size_t head = 0; head < queue.size(); ++head) {
    const int v = queue[head];
    const int layer = v / tiles_;
    const int tile = v % tiles_;
    for (int port = 0; port < kPorts; ++port) {
      if (!fully_grown(layer, tile, port)) continue;
      const int id = neighbour_id(layer, tile, port);
      if (id <= 0 || depth[id - 1] >= 0) continue;
      depth[id - 1] = depth[v] + 1;
      hops = std::max(hops, depth[id - 1]);
      queue.push_back(id - 1);
    }
  }
  return hops;
}

bool WindowDecoder::merge() {
  std::fill(busy_.begin(), busy_.end(), 0);
  std::vector<int> work(tiles_, 0);

  // Neighbour edges that the last growth filled, set at both ends (a time
  // edge keeps its one bit in the lower layer). Every spatial edge is taken
  // once, from its end at port SW or SE.
  const int time_weight = spec_.weights[kClassTime];
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t : code_tiles_) {
      const int v = vertex(l, t);
      for (int port = kPortSW; port <= kPortSE; ++port) {
        if (geometry_->role(t, port) != kRoleNeighbour) continue;
        const int u = vertex(l, geometry_->neighbour(t, port));
        const uint8_t bit = static_cast<uint8_t>(1u << port);
        const uint8_t far_bit = static_cast<uint8_t>(1u << (3 - port));
        const bool rule = ((erased_[v] >> port) & 1) || growth_[v] + growth_[u] >= weights_[t][port];
        const bool stored = full_[v] & bit;
        if (stored != static_cast<bool>(full_[u] & far_bit) || (stored && !rule)) {
          throw ModelError("full bits off the edge rule at " + where(l, t));
        }
        if (stored || !rule) continue;
        full_[v] |= bit;
        full_[u] |= far_bit;
      }
      if (role(l, t, kPortUp) != kRoleNeighbour) continue;
      const int u = v + tiles_;
      const uint8_t bit = static_cast<uint8_t>(1u << kPortUp);
      const bool rule = ((erased_[v] >> kPortUp) & 1) || growth_[v] + growth_[u] >= time_weight;
      const bool stored = full_[v] & bit;
      if (stored && !rule) throw ModelError("full time edge off its rule at " + where(l, t));
      if (!stored && rule) full_[v] |= bit;
    }
  }

  std::vector<int> root_of;
  std::vector<uint8_t> parity_of;
  components(root_of, parity_of);
  int tokens = 0;
  for (int v = 0; v < vertices_; ++v) {
    const uint32_t next = static_cast<uint32_t>(root_of[v]);
    if (next > root_[v]) {
      std::ostringstream out;
      out << "root increased at " << where(v / tiles_, v % tiles_) << " from " << root_[v]
          << " to " << next;
      throw ModelError(out.str());
    }
    if (next != root_[v]) ++work[v % tiles_];
    if (root_[v] == static_cast<uint32_t>(v + 1) && parity_[v] && next != root_[v] && next != 0) {
      ++tokens;
    }
  }
  previous_root_ = root_;
  odd_exists_ = false;
  for (int v = 0; v < vertices_; ++v) {
    root_[v] = static_cast<uint32_t>(root_of[v]);
    cluster_parity_[v] = parity_of[v];
    parity_[v] = (root_[v] == static_cast<uint32_t>(v + 1)) ? parity_of[v] : 0;
    if (root_[v] != 0 && parity_of[v]) odd_exists_ = true;
  }
  if (measure_costs_) {
    costs_.push_back({Phase::Merge, cluster_hops(root_of, false),
                      *std::max_element(work.begin(), work.end()), tokens});
  }
  ++result_.merge_phases;
  record(Phase::Merge);
  return odd_exists_;
}

void WindowDecoder::odd() {
  std::fill(busy_.begin(), busy_.end(), 0);
  std::vector<int> work(tiles_, 0);
  for (int v = 0; v < vertices_; ++v) {
    parity_[v] = (root_[v] != 0 && cluster_parity_[v]) ? 1 : 0;
    work[v % tiles_] += parity_[v];
  }
  if (measure_costs_) {
    std::vector<int> root_of(root_.begin(), root_.end());
    costs_.push_back({Phase::Odd, cluster_hops(root_of, true),
                      *std::max_element(work.begin(), work.end()), 0});
  }
  ++result_.odd_phases;
  record(Phase::Odd);
}

void WindowDecoder::grow() {
  const std::vector<uint8_t> odd_flag = parity_;
  std::vector<int> work(tiles_, 0);
  std::fill(busy_.begin(), busy_.end(), 0);
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t = 0; t < tiles_; ++t) {
      const int v = vertex(l, t);
      if (!odd_flag[v]) continue;
      ++work[t];
      if (growth_[v] < kGrowthMax) ++growth_[v];
      busy_[v] = 1;

      // Boundary edges fill here, since the boundary sends no message
      for (int port = 0; port <= kPortUp; ++port) {
        if (role(l, t, port) != kRoleBoundary) continue;
        if (growth_[v] >= weight(l, t, port)) full_[v] |= 1u << port;
      }
    }
  }
  for (int v = 0; v < vertices_; ++v) {
    parity_[v] = (root_[v] == static_cast<uint32_t>(v + 1)) ? cluster_parity_[v] : 0;
  }
  ++step_;
  ++result_.growth_steps;
  if (measure_costs_) {
    costs_.push_back({Phase::Grow, 1, *std::max_element(work.begin(), work.end()), 0});
  }
  record(Phase::Grow);
}

void WindowDecoder::peel() {
  struct Entry {
    int vertex;  // -1 for the boundary
    int parent;
    int port;    // parent edge as seen from this vertex
    uint8_t defect;
    int depth;
  };
  visited_.assign(vertices_, 0);
  std::vector<uint8_t>& visited = visited_;
  const int commit = spec_.commit_layers;
  edges_.clear();
  for (;;) {
    int start = -1;
    for (int v = 0; v < commit * tiles_; ++v) {
      if (defect_[v] && !visited[v]) {
        start = v;
        break;
      }
    }
    if (start < 0) break;
    std::vector<Entry> list;
    const uint32_t root = root_[start];
    if (root != 0) {
      const int r = static_cast<int>(root) - 1;
      list.push_back({r, -1, -1, defect_[r], 0});
      visited[r] = 1;
    } else {
      list.push_back({-1, -1, -1, 0, 0});
      for (int v = 0; v < vertices_; ++v) {
        if (visited[v]) continue;
        const int l = v / tiles_;
        const int t = v % tiles_;
        for (int port = 0; port < kPorts; ++port) {
          if (role(l, t, port) == kRoleBoundary && fully_grown(l, t, port)) {
            list.push_back({v, 0, port, defect_[v], 1});
            visited[v] = 1;
            break;
          }
        }
      }
    }
    for (size_t k = 0; k < list.size(); ++k) {
      if (list[k].vertex < 0) continue;
      const int v = list[k].vertex;
      const int l = v / tiles_;
      const int t = v % tiles_;
      std::vector<std::pair<int, int>> order;
      for (int port = 0; port < kPorts; ++port) {
        if (fully_grown(l, t, port)) order.push_back({neighbour_id(l, t, port), port});
      }
      std::sort(order.begin(), order.end());
      for (const auto& edge : order) {
        if (edge.first == 0) continue;
        const int u = edge.first - 1;
        if (visited[u]) continue;
        visited[u] = 1;
        int child_port;
        if (edge.second < kLinks) {
          child_port = 3 - edge.second;
        } else {
          child_port = edge.second == kPortUp ? kPortDown : kPortUp;
        }
        list.push_back({u, static_cast<int>(k), child_port, defect_[u], list[k].depth + 1});
      }
    }
    for (size_t k = list.size() - 1; k >= 1; --k) {
      if (!list[k].defect) continue;
      const int v = list[k].vertex;
      edges_.push_back({v / tiles_, v % tiles_, list[k].port});
      list[list[k].parent].defect ^= 1;
    }
    if (list[0].vertex >= 0 && list[0].defect) {
      throw ModelError("peel: odd cluster with root " + std::to_string(root));
    }
    int depth = 0;
    for (const Entry& e : list) depth = std::max(depth, e.depth);
    peel_max_depth_ = std::max(peel_max_depth_, depth);
    result_.peel_depth_sum += depth;
    ++result_.clusters;
    result_.peel_entries += static_cast<int>(list.size());
  }
}

void WindowDecoder::commit() {
  const int commit = spec_.commit_layers;
  result_.masks.assign(commit, DataBits());
  result_.writeback.reset();
  for (const PeelEdge& e : edges_) {
    if (e.port < kLinks) {
      if (e.layer < commit) result_.masks[e.layer].flip(geometry_->data_position(e.tile, e.port));
      continue;
    }
    const Role r = role(e.layer, e.tile, e.port);
    if (r != kRoleNeighbour) continue;
    const int lower = e.port == kPortUp ? e.layer : e.layer - 1;
    if (lower == commit - 1 && commit < spec_.layers) result_.writeback.flip(e.tile);
  }
  grown_ = true;
}

void WindowDecoder::check_invariants() const {
  // Full bits against the edge rule
  for (int l = 0; l < spec_.layers; ++l) {
    for (int t = 0; t < tiles_; ++t) {
      const int v = vertex(l, t);
      if (growth_[v] > kGrowthMax) throw ModelError("growth count past 7 at " + where(l, t));
      if (!geometry_->in_code(t)) {
        if (full_[v] || growth_[v]) throw ModelError("growth outside the code at " + where(l, t));
        continue;
      }
      for (int port = 0; port < kPorts; ++port) {
        if (fully_grown(l, t, port) != edge_rule(l, t, port)) {
          throw ModelError("full bit differs from the edge rule at " + where(l, t) + " port " +
                           std::to_string(port));
        }
        if (port < kLinks && role(l, t, port) == kRoleNeighbour) {
          const int u = vertex(l, geometry_->neighbour(t, port));
          if (((full_[u] >> (3 - port)) & 1) != ((full_[v] >> port) & 1)) {
            throw ModelError("ends of an edge disagree at " + where(l, t));
          }
        }
      }
      const uint8_t unused = static_cast<uint8_t>(~0u << kFullBits);
      for (int port = 0; port < kFullBits; ++port) {
        if (role(l, t, port) == kRoleOff && ((full_[v] >> port) & 1)) {
          throw ModelError("full bit on an off port at " + where(l, t));
        }
      }
      if (full_[v] & unused) throw ModelError("stray full bits at " + where(l, t));
    }
  }

  // Clusters at completion
  std::vector<int> root_of;
  std::vector<uint8_t> parity_of;
  components(root_of, parity_of);
  for (int v = 0; v < vertices_; ++v) {
    if (root_of[v] != 0 && parity_of[v]) {
      throw ModelError("odd cluster at completion, " + where(v / tiles_, v % tiles_));
    }
    if (static_cast<uint32_t>(root_of[v]) != root_[v]) {
      throw ModelError("stale root at completion, " + where(v / tiles_, v % tiles_));
    }
  }

  // Peeled correction against peeled defects
  if (!grown_) return;
  std::vector<uint8_t> syndrome(vertices_, 0);
  for (const PeelEdge& e : edges_) {
    const int v = vertex(e.layer, e.tile);
    syndrome[v] ^= 1;
    const int id = neighbour_id(e.layer, e.tile, e.port);
    if (id < 0) throw ModelError("peel emitted an off edge at " + where(e.layer, e.tile));
    if (!fully_grown(e.layer, e.tile, e.port)) {
      throw ModelError("peel emitted an edge that is not grown at " + where(e.layer, e.tile));
    }
    if (id > 0) syndrome[id - 1] ^= 1;
  }
  for (int v = 0; v < vertices_; ++v) {
    const uint8_t expected = visited_[v] ? defect_[v] : 0;
    if (syndrome[v] != expected) {
      throw ModelError("peeled correction does not match the defects at " +
                       where(v / tiles_, v % tiles_));
    }
  }
  const int commit = spec_.commit_layers;

  // Committed correction against committed detection events
  std::vector<std::vector<uint8_t>> time_flip(commit, std::vector<uint8_t>(tiles_, 0));
  for (const PeelEdge& e : edges_) {
    if (e.port < kLinks) continue;
    if (role(e.layer, e.tile, e.port) != kRoleNeighbour) continue;
    const int lower = e.port == kPortUp ? e.layer : e.layer - 1;
    if (lower < commit) time_flip[lower][e.tile] ^= 1;
  }
  for (int l = 0; l < commit; ++l) {
    for (int t = 0; t < tiles_; ++t) {
      if (!geometry_->in_code(t)) continue;
      uint8_t s = time_flip[l][t];
      if (l > 0) s ^= time_flip[l - 1][t];
      for (int port = 0; port < kLinks; ++port) {
        if (geometry_->role(t, port) == kRoleOff) continue;
        s ^= result_.masks[l][geometry_->data_position(t, port)];
      }
      if (s != defect_[vertex(l, t)]) {
        throw ModelError("committed syndrome differs from the events at " + where(l, t));
      }
    }
  }
  if (commit > 0 && commit < spec_.layers) {
    for (int t = 0; t < tiles_; ++t) {
      if (result_.writeback[t] != static_cast<bool>(time_flip[commit - 1][t])) {
        throw ModelError("write-back differs from the crossing time edges");
      }
    }
  }
}

void WindowDecoder::run() {
  load();
  int guard = 0;
  while (merge()) {
    odd();
    grow();
    if (++guard > 4 * kMaxLayers * tiles_) throw ModelError("growth does not terminate");
  }
  peel();
  commit();
  check_invariants();
}

}  // namespace kuf
