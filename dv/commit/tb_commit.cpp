// Commit unit and correction output testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkuf_commit_tb.h"
#include "verilated.h"

namespace {

constexpr int kTiles = 144;
constexpr int kDataBits = 289;
constexpr int kStreams = 4;
constexpr int kPortUp = 4;
constexpr int kPortDown = 5;
constexpr int kFrameWords = 16;

struct Edge {
  int layer;
  int tile;
  int port;
};

struct Window {
  int stream;
  int basis;  // 0 X, 1 Z
  bool last_basis;  // Z with basis both, else the only basis
  int distance;
  int layers;
  int commit;
  bool final;
  bool first_of_run;
  bool logical;
  bool corr;  // correlated: both bases, and the X window's rows are read back as marks
  uint32_t first_seq;
  bool model_restart;  // first committed window of the run
  std::vector<Edge> edges;
};

// Rows the loader reads back after a correlated X window: the committed
// masks, zero in every layer the window did not commit
struct MarkSet {
  int layers;
  std::vector<std::vector<uint8_t>> rows;
  bool end_taken = false;  // the window's end beat has been accepted
  uint64_t end_cycle = 0;
};

struct Beat {
  uint64_t data;
  bool last;
  int tid;
  int tuser;
  int window_beats;  // on a window's first beat: beats of the whole window
  int window_records;
  bool sent;  // last beat of a last-basis record: the round is reported sent
  uint32_t seq;
};

struct WriteBack {
  int stream;
  int slot;
  int basis;
  bool large;
  bool none;
  std::vector<uint8_t> toggle;
};

// Reference of the commit rules, written from the specification
struct Model {
  std::vector<uint8_t> frame[kStreams][2];  // [stream][0 X frame, 1 Z frame]
  int obs[kStreams][2];                      // [stream][0 X basis, 1 Z basis]

  void reset() {
    for (int s = 0; s < kStreams; s++) {
      for (int p = 0; p < 2; p++) {
        frame[s][p].assign(kDataBits, 0);
        obs[s][p] = 0;
      }
    }
  }

  static bool data_qubit(int distance, int basis, const Edge& e, int* index) {
    int r = e.tile / 8;
    int m = e.tile % 8;
    int i = r;
    int j = 2 * m + 1 + ((r % 2 == 0) ? 1 : 0);
    int a = (e.port < 2) ? i - 1 : i;
    int b = (e.port % 2 == 0) ? j - 1 : j;
    if (a < 0 || b < 0 || a >= distance || b >= distance) return false;
    int pr = basis ? b : a;
    int pc = basis ? distance - 1 - a : b;
    *index = pr * distance + pc;
    return true;
  }

  static bool in_support(int distance, int basis, int index) {
    int r = index / distance;
    int c = index % distance;
    return basis ? (r == 0) : (c == 0);
  }

  void apply(const Window& w, std::deque<Beat>* beats, std::deque<WriteBack>* wbs,
             std::deque<MarkSet>* marks) {
    std::vector<std::vector<uint8_t>> masks(w.commit, std::vector<uint8_t>(kDataBits, 0));
    WriteBack wb;
    wb.toggle.assign(kTiles, 0);
    for (const Edge& e : w.edges) {
      if (e.port < kPortUp) {
        if (e.layer < w.commit) {
          int index = 0;
          if (!data_qubit(w.distance, w.basis, e, &index)) {
            fprintf(stderr, "generator made an edge outside the code\n");
            exit(2);
          }
          masks[e.layer][index] ^= 1;
        }
      } else {
        int upper = (e.port == kPortDown) ? e.layer : e.layer + 1;
        if (upper == w.commit && w.commit < w.layers) wb.toggle[e.tile] ^= 1;
      }
    }
    bool any = false;
    for (int t = 0; t < kTiles; t++) any = any || wb.toggle[t];
    wb.stream = w.stream;
    wb.slot = (w.first_seq + w.commit) & 63;
    wb.basis = w.basis;
    wb.large = w.distance > 9;
    wb.none = w.final || !any;
    wbs->push_back(wb);

    if (w.corr && w.basis == 0) {
      MarkSet set;
      set.layers = w.layers;
      set.rows.assign(w.layers, std::vector<uint8_t>(kDataBits, 0));
      for (int l = 0; l < w.commit; l++) set.rows[l] = masks[l];
      marks->push_back(set);
    }

    int pauli = w.basis ? 0 : 1;
    size_t first_beat = beats->size();
    for (int l = 0; l < w.commit; l++) {
      if (l == 0 && w.model_restart) {
        frame[w.stream][0].assign(kDataBits, 0);
        frame[w.stream][1].assign(kDataBits, 0);
        obs[w.stream][0] = 0;
        obs[w.stream][1] = 0;
      }
      int flip = 0;
      int parity = 0;
      for (int k = 0; k < w.distance * w.distance; k++) {
        frame[w.stream][pauli][k] ^= masks[l][k];
        if (in_support(w.distance, w.basis, k)) {
          flip ^= masks[l][k];
          parity ^= frame[w.stream][pauli][k];
        }
      }
      obs[w.stream][w.basis] = parity;
      uint32_t seq = w.first_seq + l;
      int tuser = w.basis | ((w.logical ? 1 : 0) << 1);
      if (w.logical) {
        uint64_t data = seq | (uint64_t(flip) << 32) | (uint64_t(parity) << 33);
        beats->push_back({data, true, w.stream, tuser, 0, 0, w.last_basis, seq});
      } else {
        beats->push_back(
            {seq | (uint64_t(w.distance) << 32), false, w.stream, tuser, 0, 0, false, seq});
        int count = (w.distance * w.distance + 63) / 64;
        for (int b = 0; b < count; b++) {
          uint64_t data = 0;
          for (int k = 0; k < 64; k++) {
            int bit = b * 64 + k;
            if (bit < kDataBits && masks[l][bit]) data |= uint64_t(1) << k;
          }
          bool last = b == count - 1;
          beats->push_back({data, last, w.stream, tuser, 0, 0, last && w.last_basis, seq});
        }
      }
    }
    if (beats->size() > first_beat) {
      (*beats)[first_beat].window_beats = int(beats->size() - first_beat);
      (*beats)[first_beat].window_records = w.commit;
    }
  }

  uint32_t frame_word(int stream, int pauli, int word) const {
    uint32_t value = 0;
    for (int k = 0; k < 32; k++) {
      int bit = word * 32 + k;
      if (bit < kDataBits && frame[stream][pauli][bit]) value |= 1u << k;
    }
    return value;
  }
};

// Run generator: runs per stream, windows in descriptor order
struct Generator {
  std::mt19937_64 rng;
  bool large;
  int logical_pct;
  int commit_line_pct;
  int corr_pct;

  struct StreamState {
    bool in_run = false;
    int distance = 3;
    int basis_mode = 0;
    bool logical = false;
    bool corr = false;
    uint32_t seq = 0;
    int windows_left = 0;
    bool first = false;
  } st[kStreams];

  explicit Generator(uint64_t seed)
      : rng(seed), large(false), logical_pct(30), commit_line_pct(40), corr_pct(0) {}

  int pick(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
  bool chance(int pct) { return int(rng() % 100) < pct; }

  void reset_streams() {
    for (auto& s : st) s = StreamState();
  }

  Edge random_edge(int distance, int layers, int commit, bool final) {
    while (true) {
      Edge e;
      bool near_line = chance(commit_line_pct);
      e.layer = near_line ? commit - 1 + pick(0, 1) : pick(0, layers - 1);
      if (e.layer < 0) e.layer = 0;
      if (e.layer >= layers) e.layer = layers - 1;
      int r = pick(0, distance);
      int m = pick(0, (distance - 3) / 2);
      e.tile = 8 * r + m;
      if (chance(65)) {
        e.port = pick(0, 3);
        int index = 0;
        if (!Model::data_qubit(distance, 0, e, &index)) continue;
        return e;
      }
      e.port = chance(50) ? kPortUp : kPortDown;
      if (e.port == kPortDown && e.layer == 0) continue;
      if (e.port == kPortUp && e.layer == layers - 1 && final) continue;
      return e;
    }
  }

  void make_windows(int stream, std::vector<Window>* out) {
    StreamState& s = st[stream];
    if (!s.in_run) {
      s.in_run = true;
      s.distance = 2 * pick(1, (large && stream == 0) ? 8 : 4) + 1;
      s.basis_mode = pick(0, 2);
      s.logical = chance(logical_pct);
      s.windows_left = pick(1, 4);
      s.first = true;
      // Drawn only in phases with correlation, so the other phases keep their stimulus
      s.corr = corr_pct > 0 && chance(corr_pct);
      if (s.corr) s.basis_mode = 2;
    }
    Window w;
    w.stream = stream;
    w.distance = s.distance;
    w.final = (s.windows_left == 1);
    if (w.final) {
      w.layers = chance(20) ? 34 : pick(1, 34);
      w.commit = w.layers;
    } else {
      w.layers = chance(20) ? 34 : pick(2, 34);
      w.commit = chance(50) ? w.layers / 2 : pick(1, w.layers - 1);
    }
    w.first_of_run = s.first;
    w.logical = s.logical;
    w.corr = s.corr;
    w.first_seq = s.seq;
    int count = chance(10) ? 0 : pick(1, 40);
    std::vector<Edge> edges;
    for (int k = 0; k < count; k++) {
      edges.push_back(random_edge(w.distance, w.layers, w.commit, w.final));
      if (chance(10)) edges.push_back(edges.back());
    }
    bool first_basis = true;
    for (int basis = 0; basis < 2; basis++) {
      if (s.basis_mode != 2 && s.basis_mode != basis) continue;
      Window b = w;
      b.basis = basis;
      b.model_restart = s.first && first_basis;
      b.last_basis = s.basis_mode != 2 || basis == 1;
      first_basis = false;
      b.edges = edges;
      if (chance(50)) {
        std::vector<Edge> other;
        for (int k = 0; k < count; k++) {
          other.push_back(random_edge(w.distance, w.layers, w.commit, w.final));
        }
        b.edges = other;
      }
      out->push_back(b);
    }
    s.first = false;
    s.seq += w.commit;
    s.windows_left--;
    if (s.windows_left == 0) s.in_run = false;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkuf_commit_tb> dut;
  uint64_t cycle = 0;
  int errors = 0;

  // The plusargs go to the context before the model is built, so that
  // +verilator+rand+reset reaches the initial values
  static VerilatedContext* make_context(int argc, char** argv) {
    VerilatedContext* made = new VerilatedContext;
    made->commandArgs(argc, argv);
    return made;
  }

  Bench(int argc, char** argv)
      : context(make_context(argc, argv)), dut(new Vkuf_commit_tb(context.get())) {}

  void error(const char* what) {
    if (errors < 20) fprintf(stderr, "cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  void tick() {
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    cycle++;
  }
};

struct Phase {
  const char* name;
  bool large;
  int windows;
  int out_ready_pct;
  int wb_ready_pct;
  int edge_pct;
  int reset_at;  // window index after which reset hits, -1 for none
  bool full_rate;  // m_axis_tready held high: every window's beats leave back to back
  bool hold_sent;  // hold m_axis_tready low for long at the last beat of last-basis records
  int corr_pct;  // runs with correlation, in percent
  bool reset_in_marks;  // a reset of one cycle while the loader reads marks
};

// Behavioural loader: after the fold report, one mark read per layer of the
// window, either every two cycles or at random gaps of two cycles or more
struct Loader {
  bool active = false;
  bool reading = false;
  int wait = 0;
  int next_layer = 0;
  int gap = 0;
  bool every_two = false;
  MarkSet set;
  bool compare_owed = false;  // mark_rd_data of the previous cycle's read is due
  int compare_layer = 0;
  uint64_t last_cycle = 0;
  bool any_last = false;

  void clear() {
    active = false;
    reading = false;
    compare_owed = false;
  }
};

struct MarkCount {
  uint64_t sets = 0;
  uint64_t reads = 0;
  uint64_t nonzero_rows = 0;
  uint64_t reads_record_held = 0;  // a record offered and not taken
  uint64_t reads_record_taken = 0;  // a record taken, so the next read was due
  uint64_t withdrawn = 0;  // records that left rec_valid without being taken
  uint64_t edges_held = 0;  // cycles an edge of the next window was offered while marks were kept
  uint64_t span_reads = 0;
  uint64_t span_extra = 0;
};

// Output rate of one phase: windows whose beats left back to back
struct RateCount {
  uint64_t windows = 0;
  uint64_t records = 0;
  uint64_t beats = 0;
  uint64_t cycles = 0;
  uint64_t mask_records = 0;
  uint64_t mask_cycles = 0;
  uint64_t d17_records = 0;
  uint64_t d17_cycles = 0;
  uint64_t slow_windows = 0;
};

void offer_descriptor(Vkuf_commit_tb* dut, const Window& w) {
  dut->desc_valid = 1;
  dut->desc_stream = w.stream;
  dut->desc_basis = w.basis;
  dut->desc_first_seq = w.first_seq;
  dut->desc_layers = w.layers;
  dut->desc_commit_layers = w.commit;
  dut->desc_final = w.final;
  dut->desc_first_of_run = w.first_of_run;
  dut->desc_distance = w.distance;
  dut->desc_logical = w.logical;
  dut->desc_last_basis = w.last_basis;
  dut->desc_corr = w.corr;
}

bool row_equal(const Vkuf_commit_tb* dut, const std::vector<uint8_t>& row, int* first_bad) {
  for (int k = 0; k < kDataBits; k++) {
    int bit = (dut->mark_rd_data[k / 32] >> (k % 32)) & 1;
    if (bit != row[k]) {
      *first_bad = k;
      return false;
    }
  }
  return true;
}

bool run_phase(Bench& bench, Generator& gen, Model& model, const Phase& phase) {
  Vkuf_commit_tb* dut = bench.dut.get();
  gen.large = phase.large;
  gen.corr_pct = phase.corr_pct;

  std::vector<Window> windows;
  int streams = phase.large ? 1 : kStreams;
  while (int(windows.size()) < phase.windows) {
    gen.make_windows(int(gen.rng() % streams), &windows);
  }

  std::deque<Beat> beats;
  std::deque<WriteBack> wbs;
  std::deque<MarkSet> marks;
  for (const Window& w : windows) model.apply(w, &beats, &wbs, &marks);

  size_t desc_sent = 0;
  size_t edge_window = 0;
  size_t edge_index = 0;
  uint64_t idle = 0;
  int hold = 0;
  bool did_reset = false;
  uint64_t beats_seen = 0;
  RateCount rate;
  uint64_t window_begin = 0;
  int window_left = 0;
  int window_beats = 0;
  int window_records = 0;
  bool window_logical = false;
  int window_distance = 0;
  // Sent pulse owed for the cycle after a last-basis record's last beat
  bool sent_owed = false;
  int sent_owed_stream = 0;
  uint32_t sent_owed_seq = 0;
  uint64_t sent_expected = 0;
  uint64_t sent_seen = 0;
  int long_holds = 0;
  bool held_this_beat = false;
  for (const Beat& b : beats) sent_expected += b.sent;
  Loader loader;
  MarkCount mark_count;
  bool marks_before = false;  // marks_ready in the previous cycle
  bool record_before = false;  // rec_valid without rec_ready in the previous cycle
  std::vector<uint64_t> mark_cycles;  // cycles of this phase's mark reads, in order
  dut->mark_rd_valid = 0;
  dut->mark_rd_last = 0;

  while (true) {
    bool reset_now = phase.reset_at >= 0 && !did_reset && int(edge_window) == phase.reset_at &&
                     edge_index > 0;
    bool marks_reset = phase.reset_in_marks && !did_reset && loader.reading &&
                       loader.next_layer >= 1 && loader.next_layer < loader.set.layers &&
                       gen.chance(40);
    if (reset_now || marks_reset) {
      // Reset in mid-traffic: nothing may be offered or accepted meanwhile. The
      // reset among the mark reads lasts one cycle, and the loader's read of
      // that cycle may still be on its port.
      did_reset = true;
      dut->rst_n = 0;
      dut->frame_rd_stream = 0;
      dut->frame_rd_pauli = 1;
      dut->frame_rd_word = 0;
      int reset_cycles = marks_reset ? 1 : 3;
      for (int c = 0; c < reset_cycles; c++) {
        dut->desc_valid = gen.chance(50);
        dut->edge_valid = gen.chance(50);
        dut->m_axis_tready = 1;
        dut->wb_ready = 1;
        if (marks_reset) {
          dut->mark_rd_valid = gen.chance(50);
          dut->mark_rd_layer = loader.next_layer;
          dut->mark_rd_last = 0;
        }
        dut->eval();
        if (dut->m_axis_tvalid || dut->desc_ready || dut->edge_ready)
          bench.error("ready or valid high in reset");
        bench.tick();
      }
      dut->rst_n = 1;
      dut->desc_valid = 0;
      dut->edge_valid = 0;
      dut->mark_rd_valid = 0;
      dut->mark_rd_last = 0;
      dut->eval();
      if (dut->observables != 0) bench.error("observables not zero after reset");
      if (!marks_reset && dut->frame_rd_data != 0) bench.error("frame not zero after reset");
      if (dut->marks_ready) bench.error("marks_ready high after reset");
      model.reset();
      gen.reset_streams();
      windows.clear();
      beats.clear();
      wbs.clear();
      marks.clear();
      loader.clear();
      marks_before = false;
      record_before = false;
      while (int(windows.size()) < phase.windows / 2) {
        gen.make_windows(int(gen.rng() % streams), &windows);
      }
      for (const Window& w : windows) model.apply(w, &beats, &wbs, &marks);
      sent_owed = false;
      held_this_beat = false;
      sent_expected = 0;
      sent_seen = 0;
      for (const Beat& b : beats) sent_expected += b.sent;
      desc_sent = 0;
      edge_window = 0;
      edge_index = 0;
      // Descriptor offered in the first cycle after reset
      offer_descriptor(dut, windows[0]);
      dut->eval();
      if (!dut->desc_ready) bench.error("descriptor not taken in the first cycle after reset");
      desc_sent = 1;
      bench.tick();
      dut->desc_valid = 0;
      // The frame read register took the frames as they were before a one-cycle
      // reset acted, so it is checked a cycle later
      if (marks_reset && dut->frame_rd_data != 0) bench.error("frame not zero after reset");
      continue;
    }

    bool done = desc_sent == windows.size() && edge_window == windows.size() && beats.empty() &&
                wbs.empty() && marks.empty() && !loader.active;
    if (done) break;

    // Fold report: high two or three cycles after the end beat of a correlated
    // X window is taken (the end beat can wait for the last fold write), until
    // the cycle after the last mark read
    bool marks_now = dut->marks_ready;
    if (marks_now && !marks_before) {
      if (marks.empty() || !marks.front().end_taken) {
        bench.error("marks_ready rose with no correlated X window folded");
      } else {
        uint64_t after = bench.cycle - marks.front().end_cycle;
        if (after < 2 || after > 3) {
          char text[120];
          snprintf(text, sizeof text, "marks_ready rose %llu cycles after the end beat",
                   (unsigned long long)after);
          bench.error(text);
        }
        loader.set = marks.front();
        marks.pop_front();
        loader.active = true;
        loader.reading = false;
        loader.next_layer = 0;
        loader.every_two = gen.chance(50);
        loader.wait = gen.chance(30) ? 0 : gen.pick(1, gen.chance(20) ? 60 : 6);
        mark_count.sets++;
      }
    } else if (marks_now && !loader.active) {
      bench.error("marks_ready still high after the last mark read");
    } else if (!marks_now && loader.active) {
      bench.error("marks_ready low before the last mark read");
      loader.clear();
    }
    if (!marks_now && !marks.empty() && marks.front().end_taken &&
        bench.cycle > marks.front().end_cycle + 3) {
      bench.error("marks_ready did not rise after a correlated X window");
      marks.pop_front();
    }
    marks_before = marks_now;

    // Mark reads
    dut->mark_rd_valid = 0;
    dut->mark_rd_last = 0;
    bool mark_read = false;
    if (loader.active) {
      if (!loader.reading) {
        if (loader.wait == 0) {
          loader.reading = true;
          loader.gap = 0;
        } else {
          loader.wait--;
        }
      }
      if (loader.reading) {
        if (loader.gap == 0) {
          mark_read = true;
        } else {
          loader.gap--;
        }
      }
    }
    if (mark_read) {
      bool last = loader.next_layer == loader.set.layers - 1;
      dut->mark_rd_valid = 1;
      dut->mark_rd_layer = loader.next_layer;
      dut->mark_rd_last = last;
      mark_cycles.push_back(bench.cycle);
      mark_count.reads++;
    }

    // Descriptor source
    if (desc_sent < windows.size() && gen.chance(60)) {
      offer_descriptor(dut, windows[desc_sent]);
    } else if (!dut->desc_valid || !(desc_sent < windows.size())) {
      dut->desc_valid = 0;
    }

    // Edge source: a window's edges follow its descriptor
    bool edge_offer = edge_window < desc_sent && edge_window < windows.size();
    if (edge_offer && (dut->edge_valid || gen.chance(phase.edge_pct))) {
      const Window& w = windows[edge_window];
      dut->edge_valid = 1;
      if (edge_index < w.edges.size()) {
        dut->edge_end = 0;
        dut->edge_layer = w.edges[edge_index].layer;
        dut->edge_tile = w.edges[edge_index].tile;
        dut->edge_port = w.edges[edge_index].port;
      } else {
        dut->edge_end = 1;
        dut->edge_layer = (edge_window * 7) % 64;
        dut->edge_tile = (edge_window * 37) % 256;
        dut->edge_port = edge_window % 8;
      }
    } else {
      dut->edge_valid = 0;
    }

    // Sinks
    if (phase.hold_sent && hold == 0 && !held_this_beat && dut->m_axis_tvalid &&
        dut->m_axis_tlast && !beats.empty() && beats.front().sent) {
      // The output holds the last beat that completes a round
      hold = gen.pick(50, 1500);
      held_this_beat = true;
      long_holds++;
    }
    if (phase.full_rate) {
      dut->m_axis_tready = 1;
    } else if (hold > 0) {
      hold--;
      dut->m_axis_tready = 0;
    } else {
      if (gen.chance(1)) hold = gen.pick(20, 300);
      dut->m_axis_tready = gen.chance(phase.out_ready_pct);
    }
    dut->wb_ready = gen.chance(phase.wb_ready_pct);
    dut->frame_rd_stream = gen.pick(0, 3);
    dut->frame_rd_pauli = gen.pick(0, 1);
    dut->frame_rd_word = gen.pick(0, 15);
    dut->eval();

    // Mark data of the previous cycle's read
    if (loader.compare_owed) {
      int bad = 0;
      if (!row_equal(dut, loader.set.rows[loader.compare_layer], &bad)) {
        char text[160];
        snprintf(text, sizeof text, "mark row of layer %d differs first at bit %d (seen %d)",
                 loader.compare_layer, bad, int((dut->mark_rd_data[bad / 32] >> (bad % 32)) & 1));
        bench.error(text);
      }
      for (uint8_t bit : loader.set.rows[loader.compare_layer]) {
        if (bit) {
          mark_count.nonzero_rows++;
          break;
        }
      }
      loader.compare_owed = false;
    }
    if (mark_read) {
      if (!dut->marks_ready) bench.error("mark read while marks_ready is low");
      if (dut->rec_valid && !dut->rec_ready) mark_count.reads_record_held++;
      if (dut->rec_valid && dut->rec_ready) mark_count.reads_record_taken++;
      loader.compare_owed = true;
      loader.compare_layer = loader.next_layer;
      if (loader.next_layer == loader.set.layers - 1) {
        // The row is still compared in the next cycle
        loader.active = false;
        loader.reading = false;
        loader.last_cycle = bench.cycle;
        loader.any_last = true;
      }
      loader.next_layer++;
      loader.gap = loader.every_two ? 1 : (gen.chance(10) ? gen.pick(2, 40) : gen.pick(1, 3));
    }
    if (record_before && !dut->rec_valid) mark_count.withdrawn++;
    record_before = dut->rec_valid && !dut->rec_ready;

    // The sent pulse follows the TLAST transfer of a last-basis record by one cycle
    bool owed_round = int(dut->sent_stream) == sent_owed_stream && dut->sent_seq == sent_owed_seq;
    if (bool(dut->sent_valid) != sent_owed || (sent_owed && !owed_round)) {
      char text[160];
      snprintf(text, sizeof text, "sent pulse %d stream %d seq %u, expected %d stream %d seq %u",
               int(dut->sent_valid), int(dut->sent_stream), dut->sent_seq, int(sent_owed),
               sent_owed_stream, sent_owed_seq);
      bench.error(text);
    }
    sent_seen += dut->sent_valid;
    sent_owed = false;

    bool progress = mark_read;
    bool desc_taken = dut->desc_valid && dut->desc_ready;
    bool edge_taken = dut->edge_valid && dut->edge_ready;
    if (desc_sent > edge_window && !dut->busy && !desc_taken) {
      bench.error("not busy with a window outstanding");
    }
    if (desc_taken) {
      desc_sent++;
      progress = true;
    }
    // The window after a correlated X window starts only after its last mark
    // read, and takes its first edge two cycles later at the earliest
    if (dut->edge_valid && dut->marks_ready) mark_count.edges_held++;
    if (edge_taken && (dut->marks_ready || loader.active ||
                       (loader.any_last && bench.cycle <= loader.last_cycle + 1))) {
      bench.error("edge taken while the marks of the previous window are kept");
    }
    if (edge_taken) {
      const Window& w = windows[edge_window];
      if (edge_index < w.edges.size()) {
        edge_index++;
      } else {
        if (w.corr && w.basis == 0) {
          // Mark sets are in window order, so this window's is the oldest not yet taken
          for (MarkSet& set : marks) {
            if (!set.end_taken) {
              set.end_taken = true;
              set.end_cycle = bench.cycle;
              break;
            }
          }
        }
        edge_window++;
        edge_index = 0;
      }
      progress = true;
    }
    if (dut->m_axis_tvalid && dut->m_axis_tready) {
      progress = true;
      beats_seen++;
      if (beats.empty()) {
        bench.error("unexpected output beat");
      } else {
        const Beat& b = beats.front();
        if (dut->m_axis_tdata != b.data || bool(dut->m_axis_tlast) != b.last ||
            int(dut->m_axis_tid) != b.tid || int(dut->m_axis_tuser) != b.tuser) {
          char text[256];
          snprintf(text, sizeof text,
                   "beat %llu: seen data %016llx last %d tid %d tuser %d, expected %016llx %d %d %d",
                   (unsigned long long)beats_seen, (unsigned long long)dut->m_axis_tdata,
                   int(dut->m_axis_tlast), int(dut->m_axis_tid), int(dut->m_axis_tuser),
                   (unsigned long long)b.data, int(b.last), b.tid, b.tuser);
          bench.error(text);
        }
        if (b.sent) {
          sent_owed = true;
          sent_owed_stream = b.tid;
          sent_owed_seq = b.seq;
        }
        if (b.last) held_this_beat = false;
        if (b.window_beats > 0) {
          window_begin = bench.cycle;
          window_left = b.window_beats;
          window_beats = b.window_beats;
          window_records = b.window_records;
          window_logical = (b.tuser >> 1) & 1;
          window_distance = int((b.data >> 32) & 31);
        }
        if (window_left > 0 && --window_left == 0) {
          uint64_t span = bench.cycle - window_begin + 1;
          rate.windows++;
          rate.records += window_records;
          rate.beats += window_beats;
          rate.cycles += span;
          if (!window_logical) {
            rate.mask_records += window_records;
            rate.mask_cycles += span;
            if (window_distance == 17) {
              rate.d17_records += window_records;
              rate.d17_cycles += span;
            }
          }
          // With tready high a mark read costs the window's beats at most one
          // cycle, whether it withdraws a record or delays the next one
          uint64_t reads = 0;
          for (uint64_t c : mark_cycles) reads += c + 2 >= window_begin && c <= bench.cycle;
          if (span != uint64_t(window_beats)) {
            rate.slow_windows++;
            if (phase.full_rate && span > uint64_t(window_beats) + reads) {
              char text[200];
              snprintf(text, sizeof text,
                       "window of %d records and %d beats took %llu cycles with tready high "
                       "and %llu mark reads",
                       window_records, window_beats, (unsigned long long)span,
                       (unsigned long long)reads);
              bench.error(text);
            }
          }
          mark_count.span_reads += reads;
          mark_count.span_extra += span - uint64_t(window_beats);
        }
        beats.pop_front();
      }
    }
    if (dut->wb_valid && dut->wb_ready) {
      progress = true;
      if (wbs.empty()) {
        bench.error("unexpected write-back");
      } else {
        const WriteBack& e = wbs.front();
        bool match = int(dut->wb_stream) == e.stream && int(dut->wb_slot) == e.slot &&
                     int(dut->wb_basis) == e.basis && bool(dut->wb_large) == e.large &&
                     bool(dut->wb_none) == e.none;
        for (int t = 0; t < kTiles; t++) {
          int bit = (dut->wb_toggle[t / 32] >> (t % 32)) & 1;
          if (bit != e.toggle[t]) match = false;
        }
        if (!match) {
          char text[200];
          snprintf(text, sizeof text,
                   "write-back: seen stream %d slot %d basis %d large %d none %d, expected "
                   "%d %d %d %d %d",
                   int(dut->wb_stream), int(dut->wb_slot), int(dut->wb_basis),
                   int(dut->wb_large), int(dut->wb_none), e.stream, e.slot, e.basis,
                   int(e.large), int(e.none));
          bench.error(text);
        }
        wbs.pop_front();
      }
    }
    bench.tick();
    if (desc_taken) dut->desc_valid = 0;
    if (edge_taken) dut->edge_valid = 0;

    // A loader waiting for its first read counts as progress, so the
    // watchdog only sees a unit that takes nothing
    idle = (progress || loader.active) ? 0 : idle + 1;
    if (idle > 2000 + 300) {
      char text[200];
      snprintf(text, sizeof text,
               "watchdog: no progress (descriptors %zu/%zu, edge window %zu index %zu, beats "
               "left %zu, write-backs left %zu, mark sets left %zu)",
               desc_sent, windows.size(), edge_window, edge_index, beats.size(), wbs.size(),
               marks.size());
      bench.error(text);
      return false;
    }
    if (bench.errors > 20) return false;
  }

  // Quiet: observables and frames against the model
  dut->desc_valid = 0;
  dut->edge_valid = 0;
  for (int c = 0; c < 4; c++) {
    dut->eval();
    if (bool(dut->sent_valid) != (c == 0 && sent_owed))
      bench.error("sent pulse wrong after the last beat");
    if (dut->marks_ready) bench.error("marks_ready high with no correlated window left");
    sent_seen += dut->sent_valid;
    bench.tick();
  }
  if (sent_seen != sent_expected) {
    char text[120];
    snprintf(text, sizeof text, "%llu sent pulses for %llu last-basis records",
             (unsigned long long)sent_seen, (unsigned long long)sent_expected);
    bench.error(text);
  }
  if (phase.hold_sent && long_holds == 0) bench.error("no last-basis record was held at the port");
  if (dut->busy) bench.error("busy with nothing left to commit");
  for (int s = 0; s < kStreams; s++) {
    int expected = model.obs[s][0] | (model.obs[s][1] << 1);
    int seen = (dut->observables >> (2 * s)) & 3;
    if (seen != expected) {
      char text[100];
      snprintf(text, sizeof text, "stream %d observables seen %d expected %d", s, seen, expected);
      bench.error(text);
    }
    for (int p = 0; p < 2; p++) {
      for (int word = 0; word < kFrameWords; word++) {
        dut->frame_rd_stream = s;
        dut->frame_rd_pauli = p;
        dut->frame_rd_word = word;
        bench.tick();
        uint32_t expected_word = model.frame_word(s, p, word);
        if (dut->frame_rd_data != expected_word) {
          char text[120];
          snprintf(text, sizeof text, "frame stream %d pauli %d word %d seen %08x expected %08x",
                   s, p, word, dut->frame_rd_data, expected_word);
          bench.error(text);
        }
      }
    }
  }
  printf("phase %-22s windows %4zu beats %6llu sent %5llu cycle %8llu errors %d\n", phase.name,
         windows.size(), (unsigned long long)beats_seen, (unsigned long long)sent_seen,
         (unsigned long long)bench.cycle, bench.errors);
  if (phase.hold_sent) printf("  %d last-basis records held at the port\n", long_holds);
  if (phase.full_rate) {
    printf("  full rate: %llu windows, %llu records, %llu beats in %llu cycles, "
           "%llu windows slower than one beat per cycle\n",
           (unsigned long long)rate.windows, (unsigned long long)rate.records,
           (unsigned long long)rate.beats, (unsigned long long)rate.cycles,
           (unsigned long long)rate.slow_windows);
    if (rate.mask_records > 0) {
      printf("  full rate: mask records %.2f cycles each\n",
             double(rate.mask_cycles) / double(rate.mask_records));
    }
    if (rate.d17_records > 0) {
      printf("  full rate: distance-17 mask records %.2f cycles each\n",
             double(rate.d17_cycles) / double(rate.d17_records));
    }
    if (rate.windows == 0) bench.error("full-rate phase measured no window");
  }
  if (phase.corr_pct > 0) {
    printf("  marks: %llu sets, %llu reads (%llu rows not zero), %llu with a record held, "
           "%llu with a record taken, %llu records withdrawn, %llu cycles of edges held\n",
           (unsigned long long)mark_count.sets, (unsigned long long)mark_count.reads,
           (unsigned long long)mark_count.nonzero_rows,
           (unsigned long long)mark_count.reads_record_held,
           (unsigned long long)mark_count.reads_record_taken,
           (unsigned long long)mark_count.withdrawn, (unsigned long long)mark_count.edges_held);
    if (phase.full_rate) {
      printf("  full rate: %llu cycles beyond one per beat against %llu mark reads in the "
             "windows' spans\n",
             (unsigned long long)mark_count.span_extra, (unsigned long long)mark_count.span_reads);
    }
    if (mark_count.sets == 0) bench.error("correlated phase read no marks");
    if (phase.reset_in_marks && !did_reset) bench.error("no reset among the mark reads");
  }
  return bench.errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  Bench bench(argc, argv);
  Generator gen(seed);
  Model model;
  model.reset();

  Vkuf_commit_tb* dut = bench.dut.get();
  dut->clk = 0;
  dut->rst_n = 0;
  dut->desc_valid = 0;
  dut->edge_valid = 0;
  dut->wb_ready = 0;
  dut->m_axis_tready = 0;
  dut->mark_rd_valid = 0;
  dut->mark_rd_last = 0;
  dut->eval();
  for (int c = 0; c < 4; c++) bench.tick();
  dut->rst_n = 1;

  const Phase phases[] = {
      {"small streams, free", false, 120, 100, 100, 100, -1, false, false},
      {"small streams, held", false, 120, 30, 40, 70, -1, false, false},
      {"large, random", true, 80, 70, 60, 80, -1, false, false},
      {"reset in traffic", false, 120, 60, 60, 80, 20, false, false},
      {"after reset, large", true, 60, 90, 90, 90, -1, false, false},
      {"full rate, small", false, 120, 100, 100, 100, -1, true, false},
      {"full rate, large", true, 80, 100, 100, 100, -1, true, false},
      {"held at sent records", false, 40, 80, 80, 80, -1, false, true},
      {"correlated, free", false, 120, 100, 100, 100, -1, false, false, 60},
      {"correlated, held", false, 120, 40, 50, 80, -1, false, false, 60},
      {"correlated, large", true, 80, 60, 60, 80, -1, false, false, 60},
      {"correlated, full rate", false, 120, 100, 100, 100, -1, true, false, 60},
      {"correlated, sent held", false, 40, 80, 80, 80, -1, false, true, 60},
      {"correlated, reset", false, 120, 60, 60, 80, -1, false, false, 60, true},
      {"after reset, correlated", true, 60, 70, 70, 90, -1, false, false, 60},
  };
  bool ok = true;
  for (const Phase& phase : phases) {
    if (!run_phase(bench, gen, model, phase)) {
      ok = false;
      break;
    }
  }
  dut->final();
#if VM_COVERAGE
  bench.context->coveragep()->write(
      (std::string("coverage_commit_") + std::to_string(seed) + ".dat").c_str());
#endif
  printf("test-commit seed %llu: %s (%d errors)\n", (unsigned long long)seed,
         ok ? "PASS" : "FAIL", bench.errors);
  return ok ? 0 : 1;
}
