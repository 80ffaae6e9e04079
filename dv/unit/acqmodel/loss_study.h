// Implementation loss of the acquisition search against an ideal search on the same grid
#pragma once

namespace csl {
namespace acqstudy {

// Runs the study over `trials` C/A signals at 35 dB-Hz, prints its tables
// and returns the number of failed consistency checks
int run(int trials, int model_checks);

}  // namespace acqstudy
}  // namespace csl
