// Keelung-UF transaction-level reference model
#ifndef KUF_MODEL_H
#define KUF_MODEL_H

#include <array>
#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

namespace kuf {

// Full-size array and word fields, mirrored from the shared RTL header. A
// smaller build numbers its tiles with its own slot count (BuildSize), and
// the full-size figures bound the storage.
constexpr int kRows = 18;
constexpr int kSlots = 8;
constexpr int kTiles = 144;
constexpr int kMaxLayers = 34;
constexpr int kPorts = 6;
constexpr int kLinks = 4;
constexpr int kDataRows = 17;
constexpr int kDataCols = 17;
constexpr int kDataBits = 289;
constexpr int kStreams = 4;
constexpr int kDistanceMin = 3;
constexpr int kDistanceMax = 17;
constexpr int kSmallDistanceMax = 9;
constexpr int kWindowMin = 2;
constexpr int kWindowMax = 34;
constexpr int kEpochs = 4;

constexpr int kPortNW = 0;
constexpr int kPortNE = 1;
constexpr int kPortSW = 2;
constexpr int kPortSE = 3;
constexpr int kPortUp = 4;
constexpr int kPortDown = 5;

enum Role : uint8_t { kRoleOff = 0, kRoleNeighbour = 1, kRoleBoundary = 2 };

constexpr int kWordRootLsb = 0;
constexpr uint32_t kWordRootMask = 0x1fff;
constexpr int kWordGrowthLsb = 13;
constexpr uint32_t kWordGrowthMask = 0x7;
constexpr int kWordFullLsb = 16;
constexpr uint32_t kWordFullMask = 0x1f;
constexpr int kWordDefect = 21;
constexpr int kWordParity = 22;
constexpr int kWordBusy = 23;
constexpr int kFullBits = 5;  // ports NW, NE, SW, SE, then UP at bit 4
constexpr int kGrowthMax = 7;

// Edge classes in the order of the WEIGHTS register
constexpr int kClassNWSE = 0;
constexpr int kClassNESW = 1;
constexpr int kClassTime = 2;
constexpr int kClassBoundary = 3;
constexpr int kClasses = 4;
constexpr int kWeightMin = 1;
constexpr int kWeightMax = 7;
constexpr int kWeightUnit = 2;
constexpr uint32_t kWeightsReset = 0x22222222;

enum class Basis : uint8_t { X = 0, Z = 1, Both = 2 };
enum class DropCause : uint8_t { Overflow = 0, Framing = 1 };
enum class Phase : uint8_t { Load, Merge, Odd, Grow };

using TileBits = std::bitset<kTiles>;
using DataBits = std::bitset<kDataBits>;

// Weights of one basis in class order, and of both bases (X, then Z)
using ClassWeights = std::array<int, kClasses>;
using WeightTable = std::array<ClassWeights, 2>;
constexpr ClassWeights kUnitWeights = {kWeightUnit, kWeightUnit, kWeightUnit, kWeightUnit};

// Invariant or usage failure inside the model
class ModelError : public std::runtime_error {
 public:
  explicit ModelError(const std::string& what) : std::runtime_error(what) {}
};

// Largest distance and window of a build, and the array sizes that follow
struct BuildSize {
  int max_distance = kDistanceMax;
  int max_window = kWindowMax;

  int rows() const { return max_distance + 1; }
  int slots() const { return (max_distance - 1) / 2; }
  int tiles() const { return rows() * slots(); }
  int data_cols() const { return max_distance; }
  int tree_depth() const;  // ceil(log4(tiles)), at least 1

  // Empty when the build is one the RTL supports
  std::string check() const;
  bool operator==(const BuildSize& o) const {
    return max_distance == o.max_distance && max_window == o.max_window;
  }
};

// WEIGHTS register: 4-bit field 4 * basis + class. Fields are taken as they
// stand, so a decoded word may hold the refused values 0 and 8 to 15.
uint32_t weights_word(const WeightTable& weights);
WeightTable weights_of_word(uint32_t word);
// Empty when every weight is 1 to 7
std::string check_weights(const ClassWeights& weights);

// Weights of one basis from its classes' error probabilities in parts per
// million (1 to 499,999): w = floor(7 L / L_max + 0.5) clamped to 1..7, with
// L = ln((1e6 - p) / p) and L_max the largest L of the four classes
ClassWeights weights_from_ppm(const std::array<long, kClasses>& ppm);
uint32_t weights_word_from_ppm(const std::array<std::array<long, kClasses>, 2>& ppm);

// Correlated decoding. The other qubit of a boundary pair (physical index
// r * d + c), or -1 for a qubit in no pair.
int boundary_partner(int distance, int qubit);
// A mark on either qubit of a pair marks both. Marks are d * d flags in
// physical order.
std::vector<uint8_t> widen_marks(int distance, const std::vector<uint8_t>& marks);

// Run-time configuration: the CONFIG register, the weights taken in with it
// and the round period
struct Config {
  int distance = 17;
  int window = 34;
  Basis basis = Basis::Both;
  bool code_capacity = false;
  bool erasure = false;
  bool correlation = false;
  bool leak = false;
  int streams = 1;
  bool logical_output = false;
  WeightTable weights = {kUnitWeights, kUnitWeights};  // [basis][class]
  uint32_t round_period = 575;
  BuildSize build;

  // The reset set of a build: its largest distance and window
  static Config reset_for(const BuildSize& build);

  // Empty when valid, else the reason BAD_CONFIG is raised
  std::string check() const;
  bool valid() const { return check().empty(); }
  bool same_format(const Config& other) const;
  // The eight CONFIG fields and the eight weights, without the round period
  // and the build
  bool same_set(const Config& other) const;
};

// Outcome of a CONFIG write
enum class WriteResult : uint8_t { Accepted, BadConfig, EpochFull };
const char* write_result_name(WriteResult result);

// One entry of the epoch table
struct Epoch {
  uint64_t number = 0;  // epochs opened since reset, the reset set is 0
  Config config;
  // Rounds carrying it whose first beat was accepted and that have neither
  // been dropped nor had their last record sent
  int carriers = 0;
};
using EpochRef = std::shared_ptr<Epoch>;

// Tile roles, neighbours and data positions of one distance
class Geometry {
 public:
  explicit Geometry(int distance, const BuildSize& build = BuildSize());

  int distance() const { return distance_; }
  const BuildSize& build() const { return build_; }
  int slots() const { return build_.slots(); }
  int tiles() const { return build_.tiles(); }
  int data_cols() const { return build_.data_cols(); }
  int code_tiles() const { return static_cast<int>(order_.size()); }
  bool in_code(int tile) const { return in_code_[tile]; }

  // Spatial ports 0..3 only; time-port roles depend on the window
  Role role(int tile, int port) const { return role_[tile][port]; }
  int neighbour(int tile, int port) const { return neighbour_[tile][port]; }
  int data_position(int tile, int port) const { return data_[tile][port]; }

  // Packet (array) order: rows 0..d, slots 0..(d-3)/2, row major
  int tile_of_index(int index) const { return order_[index]; }
  int index_of_tile(int tile) const { return index_[tile]; }

  // Array data position a * data_cols() + b of physical qubit (r, c) in a basis
  int array_position(Basis basis, int r, int c) const;
  // Physical index r * d + c of array data position (a, b)
  int physical_index(Basis basis, int a, int b) const;

  // Tiles whose stabilizer contains array data position a * data_cols() + b
  const std::vector<int>& tiles_of_position(int position) const {
    return position_tiles_[position];
  }

  // Physical class of a spatial port's edge in a basis (kClassBoundary for a
  // boundary port, -1 for an off port). A neighbour edge takes the physical
  // diagonal between its two stabilizers, so for a Z window the array's NW-SE
  // ports are the physical NE-SW class.
  int edge_class(Basis basis, int tile, int port) const;
  // Class of physical data qubit (r, c) in a basis: its edge's class
  int qubit_class(Basis basis, int r, int c) const;

 private:
  int distance_;
  BuildSize build_;
  std::array<bool, kTiles> in_code_{};
  std::array<std::array<Role, kLinks>, kTiles> role_{};
  std::array<std::array<int, kLinks>, kTiles> neighbour_{};
  std::array<std::array<int, kLinks>, kTiles> data_{};
  std::vector<int> order_;
  std::array<int, kTiles> index_{};
  std::vector<std::vector<int>> position_tiles_;
};

// One window as the array sees it
struct WindowSpec {
  int distance = 17;
  int layers = 1;
  int commit_layers = 1;
  bool final = true;
  bool code_capacity = false;
  std::vector<TileBits> defects;   // per layer, tile order
  std::vector<DataBits> erasures;  // per layer, array data positions (a * data_cols + b); may be empty
  std::vector<TileBits> time_erasures;  // per layer, tile order, up edge erased by a leakage flag; may be empty
  BuildSize build;
  // Weights of the window's basis in physical class order. The basis only
  // places the classes on the array; defects and erasures are array images.
  Basis basis = Basis::X;
  ClassWeights weights = kUnitWeights;
};

// Tile weight slots of a window (slot 0 ports NW and SE, slot 1 NE and SW,
// slot 2 time, slot 3 boundary), from its basis and class weights
ClassWeights tile_slot_weights(Basis basis, const ClassWeights& weights);

struct PhaseState {
  Phase phase;
  int step;  // growth step the phase belongs to (LOAD and the first MERGE are step 0)
  std::vector<uint32_t> words;  // layer * tiles + tile, 24-bit word layout
  bool odd_exists;  // after MERGE: some cluster with a non-zero root is odd
};

struct PeelEdge {
  int layer;
  int tile;
  int port;  // as seen from the child vertex
  bool operator==(const PeelEdge& o) const {
    return layer == o.layer && tile == o.tile && port == o.port;
  }
};

struct WindowResult {
  std::vector<DataBits> masks;  // per commit layer, array data positions
  TileBits writeback;           // toggles of the first buffer layer, tile order
  int growth_steps = 0;
  int clusters = 0;             // clusters peeled
  int peel_entries = 0;         // BFS list entries over all peeled clusters
  int peel_depth_sum = 0;      // BFS depth summed over peeled clusters
  int merge_phases = 0;
  int odd_phases = 0;
};

// Decodes one window phase by phase. The array's GROW phase spreads the odd
// flag and grows in one pass, which is odd() followed by grow() here, so the
// words after the array's GROW are the state after grow().
class WindowDecoder {
 public:
  explicit WindowDecoder(const WindowSpec& spec, bool keep_phases = true);
  // With a geometry of the spec's distance and build, shared between windows
  WindowDecoder(const WindowSpec& spec, std::shared_ptr<const Geometry> geometry,
                bool keep_phases = true);

  // Full sequence: LOAD, then MERGE (odd and grow, MERGE)* , PEEL, commit
  void run();

  // Single steps, in the order run() calls them
  void load();
  bool merge();  // returns odd_exists
  void odd();
  void grow();
  void peel();
  void commit();
  void check_invariants() const;  // throws ModelError

  const WindowSpec& spec() const { return spec_; }
  const Geometry& geometry() const { return *geometry_; }
  Role role(int layer, int tile, int port) const;
  int neighbour_id(int layer, int tile, int port) const;  // 0 for boundary, -1 for off
  // Weight of the edge on a port (0 for an off port)
  int weight(int layer, int tile, int port) const;
  uint32_t word(int layer, int tile) const;
  int growth(int layer, int tile) const { return growth_[vertex(layer, tile)]; }
  // Full bit of any port, the down port read from the layer below
  bool fully_grown(int layer, int tile, int port) const;
  // The edge rule itself: erased, or the growth counts reach the weight
  bool edge_rule(int layer, int tile, int port) const;
  const std::vector<PhaseState>& phases() const { return phases_; }
  const std::vector<PeelEdge>& edges() const { return edges_; }
  const WindowResult& result() const { return result_; }

  // Cost inputs for the throughput estimate
  struct PhaseCost {
    Phase phase;
    int hops;        // longest propagation in links and time steps
    int max_tile_work;  // most vertex-layers one tile handles in the phase
    int tokens;      // parity tokens sent to a non-boundary root (MERGE)
  };
  void set_measure_costs(bool on) { measure_costs_ = on; }
  const std::vector<PhaseCost>& costs() const { return costs_; }
  int peel_max_depth() const { return peel_max_depth_; }

 private:
  int vertex(int layer, int tile) const { return layer * tiles_ + tile; }
  void record(Phase phase);
  void components(std::vector<int>& root_of, std::vector<uint8_t>& parity_of) const;

  WindowSpec spec_;
  std::shared_ptr<const Geometry> geometry_;
  int tiles_;
  bool keep_phases_;
  int vertices_;
  int step_ = 0;
  int port_class_[kTiles][kLinks];  // physical class per spatial port, -1 off
  int weights_[kTiles][kLinks];     // weight per spatial port, 0 off
  std::vector<int> code_tiles_;
  std::vector<uint32_t> root_;
  std::vector<uint8_t> growth_;
  std::vector<uint8_t> full_;    // NW, NE, SW, SE, UP
  std::vector<uint8_t> erased_;  // erased ports (spatial and up), kept for the edge rule
  std::vector<uint8_t> defect_;
  std::vector<uint8_t> parity_;
  std::vector<uint8_t> busy_;
  std::vector<uint8_t> cluster_parity_;  // per vertex: parity of its cluster after MERGE
  std::vector<uint32_t> previous_root_;
  bool odd_exists_ = false;
  bool grown_ = false;
  std::vector<uint8_t> visited_;
  std::vector<PhaseState> phases_;
  std::vector<PeelEdge> edges_;
  WindowResult result_;
  std::vector<PhaseCost> costs_;
  int peel_max_depth_ = 0;
  bool measure_costs_ = false;
  int cluster_hops(const std::vector<int>& root_of, bool odd_only) const;
};

// Stream-level input and output
struct RoundInput {
  std::vector<uint8_t> x;        // raw X stabilizers, packet order, (d*d-1)/2
  std::vector<uint8_t> z;        // raw Z stabilizers, packet order, (d*d-1)/2
  std::vector<uint8_t> erasure;  // d*d flags, physical order r*d + c; empty when off
  std::vector<uint8_t> leak_data;    // d*d data-qubit leakage flags, physical order; empty when LEAK off
  std::vector<uint8_t> leak_meas_x;  // X measure-qubit flags, packet order of x; empty when LEAK off
  std::vector<uint8_t> leak_meas_z;  // Z measure-qubit flags, packet order of z; empty when LEAK off
  bool final = false;
  uint64_t cycle = 0;  // cycle the round is written to the buffer, from the end of reset
};

struct Record {
  int stream = 0;
  Basis basis = Basis::X;
  uint32_t seq = 0;
  int distance = 0;
  bool logical = false;
  std::vector<uint8_t> mask;  // d*d, physical order r*d + c
  bool flip = false;
  bool observable = false;
  EpochRef epoch;           // epoch of the round
  bool last_basis = false;  // record of the window's last basis, which frees the round
};

struct WindowStats {
  int stream = 0;
  Basis basis = Basis::X;
  uint32_t first_seq = 0;
  int distance = 0;
  int layers = 0;
  int commit_layers = 0;
  bool final = false;
  bool first_of_run = false;
  int growth_steps = 0;
  int clusters = 0;
  int peel_entries = 0;
  uint64_t epoch = 0;              // number of the epoch it was decoded under
  bool code_capacity = false;
  ClassWeights weights = kUnitWeights;  // class weights of its basis
  bool correlation = false;        // decoded under a set with correlation on
  int marks = 0;                   // Z window: marked qubit-layers after widening
};

class Model {
 public:
  explicit Model(const Config& config = Config());

  // CONFIG write in the cycle it takes effect, after the first beats of that
  // cycle. The set takes its weights from the WEIGHTS register, never from
  // config.weights.
  WriteResult write_config(const Config& config);
  // WEIGHTS write: stages the word, which reads back whole
  void write_weights(uint32_t word) { weights_word_ = word; }
  uint32_t weights_register() const { return weights_word_; }
  const BuildSize& build() const { return build_; }
  // ACTIVE, CONFIG and STATUS.PENDING
  const Config& config() const { return newest_->config; }
  const Config& written() const { return written_; }
  bool pending() const { return pending_ != nullptr; }
  bool format_pending() const { return pending_ && !pending_->same_format(newest_->config); }
  // The set the next accepted first beat will carry, if no write comes first
  const Config& next_packet_config() const;
  const EpochRef& newest() const { return newest_; }
  int epochs_in_use() const;
  // A valid set that differs from the newest epoch in place, which needs an
  // entry (with the staged weights, as write_config would take it)
  bool needs_epoch(const Config& config) const;
  void set_round_period(uint32_t cycles) { round_period_ = cycles ? cycles : 1; }

  // Ingest events in port order. begin_packet takes the epoch of a packet
  // whose first beat was accepted, and every such packet is then either
  // pushed or dropped with that epoch.
  EpochRef begin_packet(uint64_t cycle = 0);
  void push_round(int stream, const RoundInput& round, const EpochRef& epoch);
  void drop_round(int stream, DropCause cause, bool final, const EpochRef& epoch,
                  uint64_t cycle = 0);
  // Whole packets, first beat and TLAST at once
  void push_round(int stream, const RoundInput& round);
  void drop_round(int stream, DropCause cause, bool final, uint64_t cycle = 0);
  // The last beat of a record has left (as the write that takes effect now sees it)
  void record_sent(const Record& record);
  // Moves the round timer forward to a cycle counted from the end of reset
  void advance_to(uint64_t cycle);
  int round_phase() const { return phase_g_; }
  void reset();

  // Outputs
  bool pop_record(int stream, Record& record);
  size_t pending_records(int stream) const { return records_[stream].size(); }
  const std::vector<WindowStats>& window_stats() const { return stats_; }
  void clear_window_stats() { stats_.clear(); }
  const std::vector<uint8_t>& frame(int stream, Basis pauli) const;  // Basis::X = X frame
  bool observable(int stream, Basis basis) const;
  int stagger(int stream) const { return streams_[stream].stagger; }
  uint32_t next_seq(int stream) const { return streams_[stream].next_seq; }
  uint64_t dropped(DropCause cause) const { return dropped_[static_cast<int>(cause)]; }
  // LEAK_ROUNDS since reset: buffered rounds with a leakage flag inside the code
  uint64_t leak_rounds() const { return leak_rounds_; }
  // Data-qubit leakage flags of the stream's last accepted round, physical order
  const DataBits& held_leak(int stream) const { return streams_[stream].held_leak; }
  // Epoch of the newest buffered round of a stream, null when none is buffered
  EpochRef newest_round_epoch(int stream) const;

  // Called with every decoded window, after commit
  std::function<void(int stream, Basis basis, const WindowDecoder&)> on_window;
  // Collects the phase costs of every decoded window
  void set_measure_costs(bool on) { measure_costs_ = on; }
  // Forces k of the next run of a stream (-1: from the round timer)
  void force_stagger(int stream, int k) { streams_[stream].forced_stagger = k; }
  // Replaces k of the run under way, before its first window is formed
  void set_stagger(int stream, int k);

 private:
  struct Buffered {
    uint32_t seq;
    EpochRef epoch;
    TileBits events[2];  // X, Z, tile order
    DataBits erasure;    // stored flags, physical r*d + c
    TileBits measure_leak[2];  // measure-qubit flags, X, Z, tile order
    bool end_of_run;
  };
  struct Stream {
    std::vector<uint8_t> reference[2];
    DataBits held_leak;  // follows the reference's rules
    uint32_t next_seq = 0;
    uint32_t pointer = 0;
    std::deque<Buffered> rounds;  // seq >= pointer
    bool open_run = false;        // a round of an unfinished run is buffered
    bool run_start_next = true;   // next accepted round starts a run
    bool first_window = true;     // next window is the first of its run
    bool last_final = true;       // the last round (accepted or counted drop) was final
    int stagger = 0;
    int forced_stagger = -1;
    std::vector<uint8_t> frame[2];  // X, Z; physical order
    bool observable[2] = {false, false};  // X-basis, Z-basis
  };

  // A written CONFIG set as the model takes it: build, round period and
  // staged weights
  Config taken(const Config& written) const;
  bool opens_now() const;
  const std::shared_ptr<const Geometry>& geometry_of(int distance);
  void open_epoch(const Config& config);
  void release(const EpochRef& epoch);
  void try_windows(int stream);
  void decode_window(int stream, size_t layers, int commit_layers, bool final);

  BuildSize build_;
  EpochRef newest_;
  std::vector<EpochRef> table_;  // epochs in use, and the newest
  std::unique_ptr<Config> pending_;
  Config written_;
  uint32_t weights_word_ = kWeightsReset;
  std::array<std::shared_ptr<const Geometry>, kDistanceMax + 1> geometries_{};
  std::array<Stream, kStreams> streams_;
  std::array<std::deque<Record>, kStreams> records_;
  std::vector<WindowStats> stats_;
  uint64_t dropped_[2] = {0, 0};
  uint64_t leak_rounds_ = 0;
  uint32_t round_period_ = 575;
  uint64_t timer_cycle_ = 0;
  uint64_t timer_count_ = 0;
  int phase_g_ = 0;
  bool measure_costs_ = false;
};

// Helpers for testbenches
std::string word_to_string(uint32_t word);
const char* phase_name(Phase phase);

// Numeric `define values of the shared RTL header, read at run time
constexpr const char* kDefinitionsPath = "rtl/include/kuf_defs.vh";

class DefinitionsFile {
 public:
  // Every lookup throws ModelError when the name is missing or its text is
  // not a decimal or based literal (32'h00000009), as does a missing file.
  explicit DefinitionsFile(const std::string& path = kDefinitionsPath);
  uint64_t value(const std::string& name) const;
  int integer(const std::string& name) const;

 private:
  std::string path_;
  std::map<std::string, std::string> bodies_;
};

}  // namespace kuf

#endif
