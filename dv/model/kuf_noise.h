// Phenomenological noise shots shared by the model's accuracy runs and the harness
#ifndef KUF_NOISE_H
#define KUF_NOISE_H

#include <array>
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

// Error probabilities per basis and edge class. A data qubit's error that a
// basis sees (Z errors for X, X errors for Z) has the probability of the
// qubit's edge class in that basis, and a measurement error that of TIME.
// In Pauli mode one draw per qubit gives X, Y or Z, where a Y flips the
// qubit in both bases, and p holds the flip probabilities that follow.
struct NoiseRates {
  std::array<std::array<double, kClasses>, 2> p{};  // [basis][class]
  bool erasure = false;
  double erase = 0.0;  // erasure probability per qubit and noisy round
  bool pauli_mode = false;
  double px = 0.0;
  double py = 0.0;
  double pz = 0.0;
  double leak = 0.0;  // p_L per data and measure qubit and noisy round

  static NoiseRates uniform(double probability) {
    return phenomenological(probability, probability);
  }
  static NoiseRates phenomenological(double data, double measurement) {
    NoiseRates rates;
    for (auto& basis : rates.p) basis = {data, data, measurement, data};
    return rates;
  }
  static NoiseRates depolarizing(double p, double measurement) {
    return pauli(p / 3, p / 3, p / 3, measurement);
  }
  static NoiseRates pauli(double px, double py, double pz, double measurement) {
    NoiseRates rates;
    rates.pauli_mode = true;
    rates.px = px;
    rates.py = py;
    rates.pz = pz;
    rates.p[0] = {py + pz, py + pz, measurement, py + pz};
    rates.p[1] = {px + py, px + py, measurement, px + py};
    return rates;
  }
  static NoiseRates from_ppm(const std::array<std::array<long, kClasses>, 2>& ppm) {
    NoiseRates rates;
    for (int b = 0; b < 2; ++b) {
      for (int c = 0; c < kClasses; ++c) rates.p[b][c] = static_cast<double>(ppm[b][c]) * 1e-6;
    }
    return rates;
  }
};

// Noise source for one stream. Each noisy round flips every data qubit's Z
// and X error (in Pauli mode, one draw per qubit for both), then draws
// erasures (an erased qubit takes a random Pauli), then flips the X and then
// the Z measurements. The final round is perfect. With uniform rates and
// erasure off the draws are those of release 1.0.
//
// Leakage comes on top from a generator of its own, so every other draw is
// the same with and without it. A data qubit that leaks takes a random Pauli
// (I, X, Y or Z) in that round and another in the next, and is flagged in
// the round it leaks. A leaked measure qubit gives a random outcome and is
// flagged. The final round draws no new leakage, but still applies the
// second Pauli of a data qubit that leaked in the round before.
class NoisyStream {
 public:
  NoisyStream(int distance, double p, uint64_t seed)
      : NoisyStream(distance, NoiseRates::uniform(p), seed) {}
  NoisyStream(int distance, const NoiseRates& rates, uint64_t seed)
      : geometry_(distance), d_(distance), rates_(rates), rng_(seed),
        leak_rng_(seed ^ kLeakSeed) {
    if (rates_.pauli_mode && (rates_.px < 0 || rates_.py < 0 || rates_.pz < 0 ||
                              rates_.px + rates_.py + rates_.pz > 1)) {
      throw ModelError("noise: Pauli probabilities must be 0 or more and add up to 1 at most");
    }
    if (rates_.leak < 0 || rates_.leak > 1) throw ModelError("noise: p_L must be 0 to 1");
    for (int b = 0; b < 2; ++b) {
      const Basis basis = b == 0 ? Basis::X : Basis::Z;
      qubit_rate_[b].resize(d_ * d_);
      for (int r = 0; r < d_; ++r) {
        for (int c = 0; c < d_; ++c) {
          qubit_rate_[b][r * d_ + c] = rates_.p[b][geometry_.qubit_class(basis, r, c)];
        }
      }
    }
    reset();
  }
  void reset() {
    errors_[0].assign(d_ * d_, 0);
    errors_[1].assign(d_ * d_, 0);
    returning_.assign(d_ * d_, 0);
  }
  // errors_[0] are Z errors (X graph), errors_[1] X errors (Z graph)
  RoundInput round(bool final, uint64_t cycle = 0) {
    RoundInput in;
    if (!final && rates_.pauli_mode) {
      const double x_or_y = rates_.px + rates_.py;
      const double any = x_or_y + rates_.pz;
      for (int q = 0; q < d_ * d_; ++q) {
        const double u = unit_(rng_);
        errors_[1][q] ^= u < x_or_y;
        errors_[0][q] ^= u >= rates_.px && u < any;
      }
    } else if (!final) {
      for (int b = 0; b < 2; ++b) {
        for (int q = 0; q < d_ * d_; ++q) errors_[b][q] ^= unit_(rng_) < qubit_rate_[b][q];
      }
    }
    if (rates_.erasure) {
      in.erasure.assign(d_ * d_, 0);
      for (int q = 0; q < d_ * d_ && !final; ++q) {
        if (unit_(rng_) >= rates_.erase) continue;
        in.erasure[q] = 1;
        errors_[0][q] ^= unit_(rng_) < 0.5;
        errors_[1][q] ^= unit_(rng_) < 0.5;
      }
    }
    const bool leaks = rates_.leak > 0;
    if (leaks) draw_data_leakage(in, final);
    in.x = raw_syndrome(geometry_, Basis::X, errors_[0]);
    in.z = raw_syndrome(geometry_, Basis::Z, errors_[1]);
    if (!final) {
      for (auto& bit : in.x) bit ^= unit_(rng_) < rates_.p[0][kClassTime];
      for (auto& bit : in.z) bit ^= unit_(rng_) < rates_.p[1][kClassTime];
    }
    if (leaks) {
      in.leak_meas_x.assign(in.x.size(), 0);
      in.leak_meas_z.assign(in.z.size(), 0);
      if (!final) {
        draw_measure_leakage(in.x, in.leak_meas_x);
        draw_measure_leakage(in.z, in.leak_meas_z);
      }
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
  const NoiseRates& rates() const { return rates_; }

 private:
  static constexpr uint64_t kLeakSeed = 0x6c65616b61676521ULL;

  void random_pauli(int q) {
    const uint64_t pauli = leak_rng_() & 3;  // 0 I, 1 X, 2 Y, 3 Z
    errors_[1][q] ^= pauli == 1 || pauli == 2;
    errors_[0][q] ^= pauli == 2 || pauli == 3;
  }

  void draw_data_leakage(RoundInput& in, bool final) {
    in.leak_data.assign(d_ * d_, 0);
    for (int q = 0; q < d_ * d_; ++q) {
      if (returning_[q]) random_pauli(q);
      returning_[q] = 0;
      if (final || leak_unit_(leak_rng_) >= rates_.leak) continue;
      in.leak_data[q] = 1;
      random_pauli(q);
      returning_[q] = 1;
    }
  }

  void draw_measure_leakage(std::vector<uint8_t>& outcomes, std::vector<uint8_t>& flags) {
    for (size_t i = 0; i < outcomes.size(); ++i) {
      if (leak_unit_(leak_rng_) >= rates_.leak) continue;
      flags[i] = 1;
      outcomes[i] = leak_rng_() & 1;
    }
  }

  Geometry geometry_;
  int d_;
  NoiseRates rates_;
  std::vector<double> qubit_rate_[2];
  std::mt19937_64 rng_;
  std::mt19937_64 leak_rng_;
  std::uniform_real_distribution<double> leak_unit_{0.0, 1.0};
  std::uniform_real_distribution<double> unit_{0.0, 1.0};
  std::vector<uint8_t> errors_[2];
  std::vector<uint8_t> returning_;  // leaked in the round before, second Pauli due
};

// Seed of a block of accuracy shots, the same in the model's runs and the harness
inline uint64_t block_seed(uint64_t seed, int distance, long block) {
  return seed * 1000003ULL + static_cast<uint64_t>(distance) * 7919ULL +
         static_cast<uint64_t>(block) * 104729ULL;
}

}  // namespace kuf

#endif
