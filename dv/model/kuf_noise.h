// Phenomenological noise shots shared by the model's accuracy run and the harness
#ifndef KUF_NOISE_H
#define KUF_NOISE_H

#include <cstdint>
#include <random>
#include <vector>

#include "kuf_model.h"

namespace kuf {

// Raw stabilizer bits (packet order) of physical errors in one basis
inline std::vector<uint8_t> raw_syndrome(const Geometry& geometry, Basis basis,
                                  const std::vector<uint8_t>& errors) {
  const int d = geometry.distance();
  TileBits s;
  for (int r = 0; r < d; ++r) {
    for (int c = 0; c < d; ++c) {
      if (!errors[r * d + c]) continue;
      for (int t : geometry.tiles_of_position(geometry.array_position(basis, r, c))) s.flip(t);
    }
  }
  std::vector<uint8_t> out(geometry.code_tiles());
  for (int i = 0; i < geometry.code_tiles(); ++i) out[i] = s[geometry.tile_of_index(i)];
  return out;
}

// Phenomenological noise source for one stream
class NoisyStream {
 public:
  NoisyStream(int distance, double p, uint64_t seed)
      : geometry_(distance), d_(distance), p_(p), rng_(seed) {
    reset();
  }
  void reset() {
    errors_[0].assign(d_ * d_, 0);
    errors_[1].assign(d_ * d_, 0);
  }
  // errors_[0] are Z errors (X graph), errors_[1] X errors (Z graph)
  RoundInput round(bool final, uint64_t cycle = 0) {
    RoundInput in;
    if (!final) {
      for (int b = 0; b < 2; ++b) {
        for (auto& e : errors_[b]) e ^= unit_(rng_) < p_;
      }
    }
    in.x = raw_syndrome(geometry_, Basis::X, errors_[0]);
    in.z = raw_syndrome(geometry_, Basis::Z, errors_[1]);
    if (!final) {
      for (auto& bit : in.x) bit ^= unit_(rng_) < p_;
      for (auto& bit : in.z) bit ^= unit_(rng_) < p_;
    }
    in.final = final;
    in.cycle = cycle;
    return in;
  }
  // Parity of the true error over the observable's support
  bool logical(Basis basis) const {
    bool parity = false;
    for (int i = 0; i < d_; ++i) {
      if (basis == Basis::X) {
        parity ^= errors_[0][i * d_] != 0;
      } else {
        parity ^= errors_[1][i] != 0;
      }
    }
    return parity;
  }
  const std::vector<uint8_t>& z_errors() const { return errors_[0]; }
  const std::vector<uint8_t>& x_errors() const { return errors_[1]; }

 private:
  Geometry geometry_;
  int d_;
  double p_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  std::vector<uint8_t> errors_[2];
};

}  // namespace kuf

#endif
