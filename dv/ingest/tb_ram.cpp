// RAM wrapper testbench: three shapes against a plain reference memory
#include "Vkuf_ram_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <vector>

namespace {

struct Shape {
  const char* name;
  int depth;
  int width;
};

const Shape kShapes[3] = {{"256x256", 256, 256}, {"4896x32", 4896, 32}, {"34x289", 34, 289}};
constexpr int kWords = 10;  // 289 bits in 32-bit words

using Word = std::vector<uint32_t>;

struct Reference {
  std::vector<Word> mem;
  std::vector<bool> written;
  bool known = false;  // rdata holds a defined word
  Word rdata;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char* label = "model";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoul(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+label=", 7) == 0) label = argv[i] + 7;
  }
  std::mt19937 rng(seed);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vkuf_ram_tb>(context.get());

  Reference ref[3];
  for (int r = 0; r < 3; ++r) {
    ref[r].mem.assign(kShapes[r].depth, Word(kWords, 0));
    ref[r].written.assign(kShapes[r].depth, false);
  }
  int failures = 0;
  long reads = 0;
  for (int cycle = 0; cycle < 40000; ++cycle) {
    // Short address ranges first so that reads find written words.
    int ce = rng() & 7;
    bool we = (rng() % 3) == 0 || cycle < 400;
    uint32_t addr = rng() % 8192;
    Word wdata(kWords);
    for (auto& w : wdata) w = rng();
    top->ce = ce;
    top->we = we;
    top->addr = addr;
    for (int i = 0; i < kWords; ++i) top->wdata[i] = wdata[i] & (i == 9 ? 1u : ~0u);

    top->clk = 0;
    top->eval();

    // Held read data
    for (int r = 0; r < 3; ++r) {
      if (!ref[r].known) continue;
      int width = kShapes[r].width;
      for (int bit = 0; bit < width; ++bit) {
        uint32_t seen;
        if (r == 0) seen = (top->rdata_buffer[bit / 32] >> (bit % 32)) & 1;
        else if (r == 1) seen = (top->rdata_list >> bit) & 1;
        else seen = (top->rdata_masks[bit / 32] >> (bit % 32)) & 1;
        uint32_t want = (ref[r].rdata[bit / 32] >> (bit % 32)) & 1;
        if (seen != want) {
          if (++failures <= 10) {
            std::printf("FAIL cycle %d %s: rdata bit %d is %u, expected %u\n", cycle,
                        kShapes[r].name, bit, seen, want);
          }
          break;
        }
      }
    }

    // Reference update at the edge
    for (int r = 0; r < 3; ++r) {
      if (!((ce >> r) & 1)) continue;
      int a = (r == 0) ? addr % 256 : (r == 1) ? addr % 8192 : addr % 64;
      int depth = kShapes[r].depth;
      int width = kShapes[r].width;
      if (a >= depth) {
        // Out of range: keep the port idle instead.
        continue;
      }
      if (we) {
        Word w(kWords, 0);
        for (int bit = 0; bit < width; ++bit) {
          if ((wdata[bit / 32] >> (bit % 32)) & 1) w[bit / 32] |= 1u << (bit % 32);
        }
        ref[r].mem[a] = w;
        ref[r].written[a] = true;
      } else {
        ref[r].known = ref[r].written[a];
        ref[r].rdata = ref[r].mem[a];
        reads++;
      }
    }
    // Addresses past the depth are not driven: drop ce for them.
    int drive_ce = ce;
    if ((addr % 8192) >= 4896) drive_ce &= ~2;
    if ((addr % 64) >= 34) drive_ce &= ~4;
    top->ce = drive_ce;
    top->addr = addr;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  if (failures) {
    std::printf("test-ram %s seed %u: FAILED (%d failures)\n", label, seed, failures);
    return 1;
  }
  std::printf("test-ram %s seed %u: PASSED (%ld reads)\n", label, seed, reads);
  return 0;
}
