// Failure check and seed argument shared by the unit testbenches that count cycles
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>

// The testbench defines `cycle` and `failures`. Every failure is counted and
// the first 20 are printed.
#define CHECK(cond, ...)                                                       \
  do {                                                                         \
    if (!(cond)) {                                                             \
      ++failures;                                                              \
      if (failures <= 20) {                                                    \
        std::printf("FAIL cycle %llu line %d: ", (unsigned long long)cycle,    \
                    __LINE__);                                                 \
        std::printf(__VA_ARGS__);                                              \
        std::printf("\n");                                                     \
      }                                                                        \
    }                                                                          \
  } while (0)

// Seed of a +seed=N argument, 1 without one
inline uint32_t seed_argument(int argc, char** argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoul(argv[i] + 6, nullptr, 10);
  }
  return seed;
}
