// Failure check shared by the unit testbenches that count cycles
#pragma once

#include <cstdio>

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
