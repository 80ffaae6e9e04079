#include "siggen.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace csl {
namespace siggen {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

int chip_at(const std::vector<int8_t> &chips, double position) {
  if (chips.empty()) return 0;
  int64_t size = int64_t(chips.size());
  int64_t index = int64_t(std::floor(position));
  index %= size;
  if (index < 0) index += size;
  return chips[size_t(index)];
}

}  // namespace

int quantize(double value, double scale, bool mid_rise) {
  double scaled = mid_rise ? std::floor(value * scale) : std::round(value * scale);
  return int(std::clamp(scaled, -8.0, 7.0));
}

Generator::Generator(uint64_t seed, double sample_rate)
    : sample_rate_(sample_rate), random_(seed) {}

double Generator::amplitude(const Satellite &satellite) const {
  if (satellite.amplitude > 0.0) return satellite.amplitude;
  double cn0 = std::pow(10.0, satellite.cn0_dbhz / 10.0);
  return std::sqrt(2.0 * sigma * sigma * cn0 / sample_rate_);
}

double Generator::code_position(const Satellite &satellite, uint64_t n) const {
  double t = double(n) / sample_rate_;
  return satellite.code_phase + satellite.code_rate * t +
         0.5 * satellite.code_rate_change * t * t;
}

double Generator::carrier_cycles(const Satellite &satellite, uint64_t n) const {
  double t = double(n) / sample_rate_;
  return satellite.carrier_phase + satellite.doppler * t +
         0.5 * satellite.doppler_rate * t * t;
}

// One path of a satellite, with its code position and carrier angle, added
// into i_value and q_value
void Generator::add_path(const Satellite &sat, double position, double theta, double a,
                         double &i_value, double &q_value) const {
  double boc = 1.0;
  if (sat.boc_log2 > 0) {
    double fraction = position - std::floor(position);
    int64_t half = int64_t(std::floor(fraction * double(1 << sat.boc_log2)));
    boc = (half & 1) ? -1.0 : 1.0;
  }

  double data = chip_at(sat.data_chips, position);
  if (!sat.data_bits.empty()) {
    double bit_position = (position - sat.bit_offset) / sat.chips_per_bit;
    int64_t size = int64_t(sat.data_bits.size());
    int64_t bit = int64_t(std::floor(bit_position)) % size;
    if (bit < 0) bit += size;
    if (sat.data_bits[size_t(bit)]) data = -data;
  }
  double pilot = chip_at(sat.pilot_chips, position);

  // A stream of zero weight is left out, which changes no sum
  const double theta_pilot = theta + kTwoPi * sat.pilot_phase;
  double in_phase = 0.0;
  double quadrature = 0.0;
  if (sat.data_weight != 0.0) {
    in_phase = sat.data_weight * data * std::cos(theta);
    quadrature = sat.data_weight * data * std::sin(theta);
  }
  if (sat.pilot_weight != 0.0) {
    in_phase = in_phase + sat.pilot_weight * pilot * std::cos(theta_pilot);
    quadrature = quadrature + sat.pilot_weight * pilot * std::sin(theta_pilot);
  }
  i_value += a * boc * in_phase;
  q_value += a * boc * quadrature;
}

std::vector<double> Generator::path_gains() const {
  std::vector<double> gains;
  for (const Satellite &sat : satellites_) {
    const double norm = std::sqrt(sat.data_weight * sat.data_weight +
                                  sat.pilot_weight * sat.pilot_weight);
    gains.push_back(norm > 0.0 ? amplitude(sat) / norm : 0.0);
  }
  return gains;
}

void Generator::signal(uint64_t n, double &i_value, double &q_value) const {
  signal(n, path_gains(), i_value, q_value);
}

void Generator::signal(uint64_t n, const std::vector<double> &gains, double &i_value,
                       double &q_value) const {
  i_value = 0.0;
  q_value = 0.0;
  for (size_t s = 0; s < satellites_.size(); ++s) {
    const Satellite &sat = satellites_[s];
    const double position = code_position(sat, n);
    const double a = gains[s];
    const double theta = kTwoPi * carrier_cycles(sat, n);
    add_path(sat, position, theta, a, i_value, q_value);

    // Reflections keep the direct path's code rate, so their delay in chips
    // stays fixed, and their Doppler offset moves the carrier only
    if (sat.reflections.empty()) continue;
    const double t = double(n) / sample_rate_;
    for (const Reflection &path : sat.reflections) {
      const double angle = theta + kTwoPi * (path.phase + path.doppler * t);
      add_path(sat, position - path.delay, angle, a * path.amplitude, i_value, q_value);
    }
  }
}

void Generator::check_reflections() const {
  for (const Satellite &sat : satellites_) {
    if (sat.reflections.size() > kMaxReflections) {
      throw std::invalid_argument("more than two reflections on a satellite");
    }
    for (const Reflection &path : sat.reflections) {
      if (!(path.delay >= 0.0)) throw std::invalid_argument("reflection with a negative delay");
    }
  }
}

// Box-Muller on the engine's raw output, so every standard library draws the
// same noise for a seed
double Generator::normal() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  const double unit = 1.0 / 9007199254740992.0;  // 2^-53
  double u1 = (double(random_() >> 11) + 1.0) * unit;
  double u2 = double(random_() >> 11) * unit;
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(kTwoPi * u2);
  spare_valid_ = true;
  return radius * std::cos(kTwoPi * u2);
}

void Generator::generate(size_t count, std::vector<int> &i_samples,
                         std::vector<int> &q_samples) {
  check_reflections();
  const std::vector<double> gains = path_gains();
  i_samples.resize(count);
  q_samples.resize(count);
  for (size_t k = 0; k < count; ++k) {
    double i_value, q_value;
    signal(next_sample_, gains, i_value, q_value);
    if (sigma > 0.0) {
      i_value += sigma * normal();
      q_value += sigma * normal();
    }
    i_samples[k] = quantize(i_value, scale, mid_rise);
    q_samples[k] = quantize(q_value, scale, mid_rise);
    ++next_sample_;
  }
}

}  // namespace siggen
}  // namespace csl
