// Reference sliding-block Viterbi for the MLSE testbench
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace mlse {

constexpr int kLevels = 4;
constexpr int kExpected = 16;
constexpr int kErrorLimit = 63;

using Table = std::array<int, kExpected>;

// Gray bits of a level index: 0, 1, 2, 3 give 00, 01, 11, 10
int gray(int level);

// Blocking of one build
struct Geometry {
    int p;
    int block;
    int overlap;
    int steps() const { return block + 2 * overlap; }
};

// Fixed-point detector on a stream of samples, each with its own table.
// The stream starts with 2 x overlap zero samples that stand for the reset
// history.
class FixedDetector {
  public:
    explicit FixedDetector(const Geometry& geometry);
    void restart();
    // Appends one beat and returns the P level indices of its output beat
    std::vector<int> push_beat(const std::vector<int>& samples, const Table& table,
                               const Table& history_table);
    int64_t max_spread() const { return max_spread_; }

  private:
    void decide(size_t first, int* decided);

    Geometry geometry_;
    std::vector<int> sample_;
    std::vector<Table> table_;
    int beats_ = 0;
    int64_t max_spread_ = 0;
};

// Saturated squared error in LSB, the detector's branch metric
int64_t branch_metric(int sample, int expected);

// Full-length Viterbi with the same branch metric and tie rules, from equal
// start metrics, with traceback from the best final state
std::vector<int> full_viterbi(const std::vector<int>& sample, const std::vector<Table>& table);

// Double-precision sliding-block Viterbi of the same blocking on unquantized
// samples in level units, target x[n] + alpha x[n-1]
std::vector<int> double_block_viterbi(const Geometry& geometry, const std::vector<double>& y,
                                      double alpha);

}  // namespace mlse
