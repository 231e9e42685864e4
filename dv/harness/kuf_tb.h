// Top-level harness around kuf_top
#ifndef KUF_TB_H
#define KUF_TB_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "kuf_model.h"

class Vkuf_top;
class VerilatedContext;

namespace tb {

// Largest distance and window of the block under test, set by its build
#ifndef KUF_TB_MAX_DISTANCE
#define KUF_TB_MAX_DISTANCE 17
#endif
#ifndef KUF_TB_MAX_WINDOW
#define KUF_TB_MAX_WINDOW 34
#endif
inline kuf::BuildSize build_size() { return kuf::BuildSize{KUF_TB_MAX_DISTANCE, KUF_TB_MAX_WINDOW}; }

// CONFIG word of a set
uint32_t config_word(const kuf::Config& config);

// Any mismatch, protocol fault or time-out
class Failure : public std::runtime_error {
 public:
  explicit Failure(const std::string& what) : std::runtime_error(what) {}
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  bool chance(double p) { return p > 0.0 && uniform() < p; }
  uint64_t next() { return engine_(); }
  int below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }

 private:
  std::mt19937_64 engine_;
};

// Code geometry of the packet, written from the interface document
struct Code {
  explicit Code(int distance);
  int d;
  int stabilizers;  // (d*d - 1) / 2 per basis
  // Physical qubits r * d + c of each stabilizer, packet order
  std::vector<std::vector<int>> x_qubits;
  std::vector<std::vector<int>> z_qubits;
  int section_words(int bits) const { return (bits + 63) / 64; }
  int packet_words(bool erasure, bool leak = false) const;
  int mask_words() const { return section_words(d * d); }
};

// Noise of one stream: true error state and raw rounds
struct NoiseParams {
  double data = 0.0;
  double meas = 0.0;
  double erase = 0.0;
  // X and Z data errors drawn apart, each with probability data, instead of one Pauli
  bool independent = false;
  // Separate X, Y and Z rates, one draw per qubit, in place of data
  double px = 0.0;
  double py = 0.0;
  double pz = 0.0;
  // Leakage of every data and measure qubit per round, drawn with LEAK on
  double leak = 0.0;
  bool pauli() const { return px > 0.0 || py > 0.0 || pz > 0.0; }
};

class StreamSource {
 public:
  StreamSource() = default;
  void start_run(int distance, bool erasure, bool leak = false);
  // Next raw round; a perfect round has no measurement error
  kuf::RoundInput next_round(Rng& rng, const NoiseParams& noise, bool final, bool perfect);
  kuf::RoundInput all_fire_round(bool final);
  void inject(bool x_error, int qubit) { (x_error ? x_errors_ : z_errors_).at(qubit) ^= 1; }
  const std::vector<uint8_t>& x_errors() const { return x_errors_; }
  const std::vector<uint8_t>& z_errors() const { return z_errors_; }
  int distance() const { return code_ ? code_->d : 0; }
  const Code& code() const { return *code_; }

 private:
  std::shared_ptr<Code> code_;
  bool erasure_ = false;
  bool leak_ = false;
  std::vector<uint8_t> returning_;  // data qubits that leaked in the last round
  std::vector<uint8_t> x_errors_;
  std::vector<uint8_t> z_errors_;
};

// With leak, the three flag sections follow, empty vectors packed as zero
std::vector<uint64_t> pack_round(const Code& code, const kuf::RoundInput& round, bool erasure,
                                 bool leak = false);
// Sets every bit past the code in the three flag sections, which the block must ignore
void pad_leak_sections(const Code& code, std::vector<uint64_t>& words, bool erasure);

// What the case expects of a packet: accepted, dropped for framing or for
// overflow, or classified later from DROP_OVF (and cut by a reset if never
// classified)
enum class Fate : uint8_t { Accept, Framing, Overflow, Unknown };

struct Packet {
  int stream = 0;  // TID
  bool final = false;
  Fate fate = Fate::Accept;
  kuf::RoundInput round;
  int distance = 0;  // format the packet was packed for
  bool erasure = false;
  bool leak = false;
  kuf::EpochRef epoch;  // taken when its first beat is accepted
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  bool started = false;
  bool done = false;      // TLAST accepted
  bool resolved = false;  // pushed to the model or dropped there
  int64_t seq = -1;       // sequence number the model gave the round
  uint64_t longest_stall = 0;
  uint64_t offered_cycle = 0;  // first beat put on s_axis
  size_t owed_at_offer = 0;    // records the model still expected then
};
using PacketRef = std::shared_ptr<Packet>;

struct Beat {
  uint64_t data = 0;
  bool last = false;
  int id = 0;
  int user = 0;
  bool first = false;
  PacketRef packet;
};

// Where a background CONFIG write lands against the next packet. Offset
// places it a given number of cycles from the acceptance of a chosen first
// beat, and Behind starts it right after the background write before it.
enum class WriteAlign : uint8_t { None, FirstBeat, InsidePacket, Offset, Behind };

// Write at an offset from the first beat of the anchor, the n-th packet
// offered after the write step. The offset is T of the write minus the cycle
// the anchor's first beat is accepted. A write that must land before that
// beat is aimed from the beats queued ahead of the anchor and the stall the
// case expects for the anchor's first beat. A different offset reached fails
// the case, or with exact off is only counted.
struct OffsetAim {
  int offset = 0;
  int anchor = 1;
  int stall = 0;      // expected cycles between offering and accepting the anchor's first beat
  bool learned_stall = false;  // the stall of an earlier anchor instead
  int learned_back = 1;        // with learned_stall: 1 the previous anchor, 2 the one before
  bool exact = true;           // a different offset fails, or is only counted
};

struct OutRecord {
  int stream = 0;
  int basis = 0;
  bool logical = false;
  std::vector<uint64_t> beats;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// Latency of one window, acceptance of its last round to its last record
struct LatencyStats {
  std::vector<uint64_t> samples;
  uint64_t quantile(double q) const;
  void report(const char* name) const;
};

// Port times of one decoded window of one basis, in service order
struct WindowTiming {
  size_t stat = 0;              // index into the model's window statistics
  uint64_t last_round = 0;      // acceptance of the window's last round
  uint64_t first_record = 0;    // last beat of its first record
  uint64_t first_beat = 0;      // first beat of its first record
  uint64_t last_record = 0;     // last beat of its last record
  int phases = 0;               // MERGE and GROW phases in the model
};

// Completion depths from the shared definitions header
struct DepthConstants {
  int command = 0;
  int tile_pipe = 0;
  int completion = 0;
  // Shortest phase the completion rule allows, with at least two quiet cycles
  int shortest_phase() const {
    return command + tile_pipe + completion + std::max(completion, 2);
  }
};
DepthConstants read_depths(const std::string& path, const kuf::BuildSize& build);

// Window basis and class weights on the array's configuration nets at a LOAD
struct LoadSettings {
  uint64_t cycle = 0;
  int basis = 0;         // 0 X, 1 Z
  uint32_t weights = 0;  // class c at bits 3c+2:3c
};

// Marks of one X window, kept for the Z window of the same rounds
struct MarkWindow {
  uint32_t first_seq = 0;
  int layers = 0;
  int commit = 0;
  std::vector<std::vector<uint8_t>> marks;  // per commit layer, physical r * d + c
};

// Qubit pairs that widen marks, physical indices
std::vector<std::pair<int, int>> boundary_pairs(int distance);

// Decodes as the probe in kuf_top sees them, counted since reset or a counter clear
struct DecodeTrack {
  static constexpr uint32_t kLengthCap = (1u << 20) - 1;
  uint64_t samples = 0;  // probe samples since the harness started, kept over resets
  bool open = false;     // a LOAD was seen and its decode has not ended
  uint64_t loads[2] = {0, 0};  // LOADs of each basis, kept over resets
  uint64_t x_ends = 0;         // ended X decodes, kept over resets
  bool peeling = false;  // the open decode has had its PEEL command
  uint64_t start = 0;
  LoadSettings settings;  // of the LOAD that opened the decode
  uint32_t ends = 0;
  uint64_t stray_done = 0;  // peel_done outside the peel phase of a decode
  uint64_t last_end = 0;
  uint32_t last_length = 0;
  uint32_t longest = 0;
  uint32_t longest_window = 0;
  void load(uint64_t cycle);
  void end(uint64_t cycle);
  void clear(uint64_t cycle);
};

class Harness {
 public:
  Harness(uint64_t seed, int argc, char** argv);
  ~Harness();

  // Clock and reset
  void tick();
  void idle(int cycles);
  void reset_block(int cycles, bool mid_traffic);
  // Ticks until the probe has seen the next LOAD of a basis (0 X, 1 Z), or
  // with basis -1 the next end of an X decode
  void wait_decode_event(int basis);
  uint64_t cycle() const { return cycle_; }
  uint64_t cycles_since_reset() const { return cycle_ - reset_end_cycle_; }

  // AXI4-Lite master. Reads of STATUS, CONFIG and ACTIVE are compared with
  // the model as it stood when the read address was accepted.
  uint32_t read(uint32_t address, bool immediate = false);
  uint32_t read_unchecked(uint32_t address, bool immediate = false);
  // Cycle in which the last read address was accepted
  uint64_t last_read_cycle() const { return last_read_cycle_; }
  void write(uint32_t address, uint32_t data);
  // A write that runs beside the input while the case goes on
  void write_background(uint32_t address, uint32_t data, WriteAlign align);
  void write_at_offset(uint32_t address, uint32_t data, const OffsetAim& aim);
  // A write started as soon as the background write before it has its response
  void write_behind(uint32_t address, uint32_t data);
  void finish_background();
  bool background_busy() const { return lite_.active && lite_.background; }

  // CONFIG writes: outcome of the last one, and reads of STATUS, CONFIG and ACTIVE after it
  kuf::WriteResult last_config_result() const { return last_config_result_; }
  uint64_t config_writes() const { return config_writes_; }
  void verify_config();
  uint64_t config_writes_verified() const { return config_verified_; }

  // AXI4-Stream input
  PacketRef enqueue_packet(int stream, const std::vector<uint64_t>& words, bool final, Fate fate,
                           const kuf::RoundInput* round, int distance, bool erasure,
                           bool leak = false);
  // Sequence number the next accepted packet of a stream will take
  uint32_t expected_seq(int stream) const { return model_->next_seq(stream) + unpushed_[stream]; }
  // Hands a packet of unknown fate to the model once the case knows it
  void resolve_packet(const PacketRef& packet, bool accepted);
  void wait_input_idle();
  // Sends the first beats of the queued packet and drops the rest of it
  void send_partial(int beats);
  // Takes the queued beats after the first keep out of the queue, and puts
  // beats back at its end
  std::deque<Beat> take_queued(int keep);
  void requeue(const std::deque<Beat>& beats);
  bool input_idle() const { return in_queue_.empty() && !in_valid_; }
  // Longest run of cycles with s_axis_tvalid high and s_axis_tready low
  uint64_t longest_input_stall() const { return longest_stall_; }
  void clear_input_stall() { longest_stall_ = 0; }

  // Output side
  void set_backpressure(double p) { backpressure_ = p; }
  void set_gaps(double p) { gaps_ = p; }
  void hold_output(bool hold) {
    hold_ = hold;
    release_at_ = 0;
  }
  // Releases a held output that many cycles from now, while the case goes on
  void release_output_after(uint64_t cycles) { release_at_ = cycle_ + cycles; }
  void drain(uint64_t limit);

  // Watchdog on a wait with no progress
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  bool irq() const;

  // Called by the probe at every rising edge with the values before it
  void probe_sample(bool rst_n, bool load, bool peel, bool peel_done, int basis,
                    uint32_t weights);
  const DecodeTrack& decodes() const { return decodes_; }
  // Every window whose records left has been matched with the settings of
  // its decode; fails when one is still waiting
  void check_settings_matched();
  uint64_t settings_checked = 0;

  // Format switches between the row layouts checked against the buffer
  // hold, and those among them whose upper bound the epoch rule set instead
  uint64_t layout_switches_checked = 0;
  uint64_t layout_switches_epoch_held = 0;

  kuf::Model& model() { return *model_; }
  void new_model(const kuf::Config& config);

  Rng& rng() { return rng_; }
  std::map<std::string, uint64_t> cover;
  LatencyStats latency;
  uint64_t records_checked = 0;
  uint64_t windows_checked = 0;

  // Accepted rounds with a leakage flag inside the code, since reset
  uint64_t leak_rounds = 0;

  // Run bookkeeping for the residual-syndrome check
  struct RunCheck {
    int stream;
    uint32_t first_seq;
    uint32_t final_seq;
    int distance;
    std::vector<uint8_t> x_errors;
    std::vector<uint8_t> z_errors;
    bool check_x;  // Z frame against Z errors (X-basis decode)
    bool check_z;
    bool check_logical = false;  // the corrected state must have no logical flip
  };
  void expect_run(const RunCheck& run) { runs_.push_back(run); }
  void note_run_start(int stream, uint32_t seq);
  void compute_latency();
  int runs_checked = 0;
  int runs_skipped = 0;

  // Frame of a stream built from the mask records since its run started (0 X, 1 Z)
  const std::vector<uint8_t>& record_frame(int stream, int pauli) const {
    return frames_[stream][pauli];
  }

  // Windows in the order their first records left, which is the service order
  const std::vector<WindowTiming>& service_order() const { return service_; }
  // Windows of the model without a latency sample
  uint64_t latency_missing = 0;
  void reset_latency();

 private:
  void drive_inputs();
  void sample_outputs();
  void on_output_beat(uint64_t data, bool last, int id, int user);
  void compare_record(const OutRecord& rec);
  void check_reset_outputs();
  void on_first_beat(const PacketRef& packet);
  void check_layout_hold(const Packet& packet, int from, int to);
  void on_last_beat(const PacketRef& packet);
  void push_packet(const PacketRef& packet);
  void start_write(uint32_t address, uint32_t data, WriteAlign align);
  void start_behind();
  void plan_offset(const Beat& next);
  void note_offset_beat(const PacketRef& packet);
  void check_offset();
  void check_end_mark(const PacketRef& packet);
  void take_effect();
  void apply_config_write(uint32_t word);
  void expect_register(uint32_t address, uint32_t seen) const;
  void check_window(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder);
  void check_marks(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder,
                   const std::string& where);
  void match_settings();
  void note_progress() { last_progress_ = cycle_; }
  void check_watchdog(const char* what);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkuf_top> top_;
  std::unique_ptr<kuf::Model> model_;
  Rng rng_;
  uint64_t cycle_ = 0;
  uint64_t reset_end_cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t watchdog_ = 200000;
  bool in_reset_ = false;
  int reset_cycles_ = 0;
  bool trace_ = false;  // +trace: one line per packet, write and record

  // Input driver
  std::deque<Beat> in_queue_;
  bool in_valid_ = false;
  Beat in_beat_;
  bool in_packet_open_ = false;
  double gaps_ = 0.0;
  PacketRef open_packet_;  // first beat accepted, TLAST not yet
  std::vector<PacketRef> unresolved_;
  std::array<uint32_t, kuf::kStreams> unpushed_{};  // queued packets expected to be accepted
  uint64_t stall_ = 0;
  uint64_t longest_stall_ = 0;

  // Output monitor
  double backpressure_ = 0.0;
  bool hold_ = false;
  uint64_t release_at_ = 0;
  bool out_open_ = false;
  OutRecord out_rec_;

  // Records of the window on the output: cycles with m_axis_tready high and
  // no beat offered between its first and last beat
  struct OutputSpan {
    bool open = false;
    size_t stat = 0;
    int records_left = 0;
    uint64_t pauses = 0;
    bool marked = false;  // X records of a correlated window
  } span_;
  void open_span(uint64_t first_beat, int id, int user);
  void close_span();

  // AXI4-Lite state
  struct LiteOp {
    bool active = false;
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    bool addr_done = false;
    bool data_done = false;
    bool resp_done = false;
    int addr_delay = 0;
    int data_delay = 0;
    uint32_t result = 0;
    bool clears_counters = false;
    bool clear_seen = false;
    bool background = false;
    WriteAlign align = WriteAlign::None;
    bool gate_open = true;        // AW and W may be offered
    uint64_t effect = 0;          // cycle T of the write, 0 until both handshakes are done
    bool effect_done = false;
    uint64_t addr_cycle = 0;
    uint64_t data_cycle = 0;
    // Registers as they stood when the read address was accepted
    uint32_t want_config = 0;
    uint32_t want_active = 0;
    uint32_t want_status = 0;
    uint32_t want_weights = 0;
  } lite_;
  uint64_t last_b_cycle_ = 0;
  uint64_t last_read_cycle_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> behind_;  // address and data of writes queued behind

  // Offset write in progress, from its step until its anchor's first beat
  struct OffsetState {
    bool active = false;
    OffsetAim aim;
    uint32_t address = 0;
    bool planned = false;
    bool write_leads = false;  // T is known before the lead packet is offered
    int lead_offset = 0;       // cycles from the lead's offer to T
    PacketRef lead;            // first packet offered after the step
    int offered = 0;           // first beats offered since the step
    PacketRef anchor;
    uint64_t anchor_offered = 0;
    uint64_t anchor_first = 0;
    uint64_t gate = 0;         // cycle of the AW and W handshake when the beat leads
    uint64_t effect = 0;
  } offset_;
  int anchor_stalls_[2] = {-1, -1};  // the last anchor's stall, then the one before

  // Register state the model and the writes give
  bool sticky_bad_ = false;
  bool sticky_full_ = false;
  kuf::WriteResult last_config_result_ = kuf::WriteResult::Accepted;
  uint64_t config_writes_ = 0;
  uint64_t config_verified_ = 0;
  void snapshot_registers();

  // Records sent, handed to the model three cycles later as the write rule says
  std::deque<std::pair<uint64_t, kuf::Record>> sent_;
  DecodeTrack decodes_;

  // Layout switch hold
  uint64_t decodes_ended_ = 0;      // since the model started
  uint64_t last_record_end_ = 0;    // last beat of the newest record sent
  uint64_t pending_written_ = 0;    // T of the last accepted CONFIG write
  uint64_t epochs_full_ = 0;        // last cycle a first beat waited with every epoch in use

  // Settings of ended decodes, and windows (service order indices) whose
  // first record has left, paired in order as both arrive
  std::deque<LoadSettings> ended_settings_;
  std::deque<size_t> awaiting_settings_;

  // Timing of rounds and records for latency
  std::map<std::pair<int, uint32_t>, uint64_t> in_cycle_;
  // Epoch and erasure flags of every pushed round, and the marks of each
  // stream's last X window, for the mark check
  std::map<std::pair<int, uint32_t>, kuf::EpochRef> round_epoch_;
  std::map<std::pair<int, uint32_t>, std::vector<uint8_t>> round_flags_;
  // Leakage flags of every pushed round, and each stream's held
  // data-qubit flags of its last accepted round
  std::map<std::pair<int, uint32_t>, std::array<std::vector<uint8_t>, 3>> round_leak_;  // X, Z, data
  std::array<std::vector<uint8_t>, kuf::kStreams> held_flags_;
  std::map<std::pair<int, uint32_t>, std::vector<uint8_t>> round_held_;
  void check_time_erasures(int stream, kuf::Basis basis, const kuf::WindowDecoder& decoder,
                           const std::string& where);
  void note_drop(const PacketRef& packet);
  std::map<int, MarkWindow> x_marks_;
  std::map<std::tuple<int, int, uint32_t>, uint64_t> out_cycle_;
  std::map<std::tuple<int, int, uint32_t>, size_t> window_by_first_;
  std::map<std::pair<int, int>, size_t> open_window_;
  size_t stats_indexed_ = 0;
  size_t latency_from_ = 0;
  std::vector<int> window_phases_;
  std::vector<uint8_t> window_corr_;  // the window's epoch has correlation on
  std::vector<WindowTiming> service_;
  void index_windows();
  void note_record_timing(const OutRecord& rec, uint32_t seq);

  // Harness frames from the output masks, per stream and Pauli (0 X, 1 Z)
  std::vector<uint8_t> frames_[kuf::kStreams][2];
  std::set<std::pair<int, uint32_t>> run_starts_;
  std::map<std::pair<int, uint32_t>, std::array<uint32_t, 2>> run_masks_;
  std::vector<RunCheck> runs_;
};

}  // namespace tb

#endif
