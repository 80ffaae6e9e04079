// Self-tests of the notch filters and the pulse blanker in the model
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <cstdio>
#include <string>

#include "../../model/csl_model.h"

namespace {

int cond_checks = 0;
int cond_failures = 0;

void expect(bool condition, const std::string &what) {
  ++cond_checks;
  if (!condition) {
    ++cond_failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

csl::Model conditioning_model() {
  csl::Model model;
  model.units.conditioning = true;
  model.reset();
  csl::Position start{0, -1, 0};
  model.write(csl::reg::kIcCtrl, 0, start);
  return model;
}

int quantize(double value) {
  const long rounded = std::lround(value);
  return int(std::min(7L, std::max(-8L, rounded)));
}

// A CW tone 2 MHz above the centre: the estimate turns to 2 pi f per sample
void test_notch_tone() {
  csl::Model model = conditioning_model();
  model.write(csl::reg::kIcNotch1Ctrl, 0x841, csl::Position{0, -1, 0});
  const double f = 2.0e6 / 38.4e6;
  for (int n = 0; n < 60000; ++n) {
    const double angle = 2.0 * M_PI * f * n;
    model.sample(quantize(6.0 * std::cos(angle)), quantize(6.0 * std::sin(angle)));
  }
  const csl::Notch &notch = model.notch(0);
  const double estimate = std::atan2(double(notch.z_i), double(notch.z_r)) / (2.0 * M_PI);
  std::printf("notch on a 2 MHz tone: z = (%d, %d), %.4f cycle per sample against %.4f\n", notch.z_r, notch.z_i,
              estimate, f);
  expect(std::fabs(estimate - f) < 0.002, "notch estimate follows the tone");
  expect(std::hypot(double(notch.z_r), double(notch.z_i)) > 14000.0, "notch estimate near the unit circle");

  // A disabled notch clears its state
  model.write(csl::reg::kIcNotch1Ctrl, 0x840, csl::Position{60000, -1, 0});
  model.sample(1, 1);
  expect(model.notch(0).z_r == 0 && model.notch(0).z_i == 0, "disabled notch clears z");
}

// Pulses above the threshold blank themselves and the hold-off after them
void test_blanker() {
  csl::Model model = conditioning_model();
  model.write(csl::reg::kIcBlankCtrl, 1 | (3u << 8), csl::Position{0, -1, 0});
  model.write(csl::reg::kIcBlankThresh, 256 * 10, csl::Position{0, -1, 0});
  uint32_t expected = 0;
  int hold = 0;
  for (int n = 0; n < 4000; ++n) {
    const bool pulse = (n % 500) < 7;
    const int i = pulse ? 7 : ((n % 3) - 1);
    const int q = pulse ? -6 : 1;
    model.sample(i, q);
    // With DC removal off the blanker sees 256 x
    if (256 * (std::abs(i) + std::abs(q)) >= 256 * 10) {
      ++expected;
      hold = 3;
    } else if (hold > 0) {
      ++expected;
      --hold;
    }
  }
  expect(model.blank_count() == expected,
         "blank count " + std::to_string(model.blank_count()) + ", expected " + std::to_string(expected));
  expect(expected == 8 * 10, "each pulse of seven blanks ten samples");
}

}  // namespace

void test_conditioning_model(int &checks, int &failures) {
  test_notch_tone();
  test_blanker();
  checks += cond_checks;
  failures += cond_failures;
}
