// Reference sliding-block Viterbi for the MLSE testbench
#include "mlse_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <limits>

namespace mlse {

namespace {

const double kLevelValue[kLevels] = {-3.0, -1.0, 1.0, 3.0};

// Viterbi over `steps` samples from equal start metrics. metric(t, a, b) is
// the cost of level a at step t after level b. Ties go to the lowest index,
// both in the compare and in the choice of the final state.
template <typename Metric, typename Cost>
void viterbi(int steps, Metric metric, std::vector<int>& levels, Cost* spread) {
    std::vector<std::array<int, kLevels>> back(steps);
    std::array<Cost, kLevels> path{};
    for (int t = 0; t < steps; t++) {
        std::array<Cost, kLevels> next{};
        for (int a = 0; a < kLevels; a++) {
            int chosen = 0;
            Cost best = path[0] + metric(t, a, 0);
            for (int b = 1; b < kLevels; b++) {
                Cost candidate = path[b] + metric(t, a, b);
                if (candidate < best) {
                    best = candidate;
                    chosen = b;
                }
            }
            next[a] = best;
            back[t][a] = chosen;
        }
        path = next;
        if (spread) {
            Cost low = *std::min_element(path.begin(), path.end());
            Cost high = *std::max_element(path.begin(), path.end());
            *spread = std::max(*spread, high - low);
        }
    }
    int state = 0;
    for (int a = 1; a < kLevels; a++) {
        if (path[a] < path[state]) state = a;
    }
    levels.assign(steps, 0);
    for (int t = steps - 1; t >= 0; t--) {
        levels[t] = state;
        state = back[t][state];
    }
}

}  // namespace

int gray(int level) {
    static const int kGray[kLevels] = {0, 1, 3, 2};
    return kGray[level];
}

int64_t branch_metric(int sample, int expected) {
    int64_t error = std::min(std::abs(sample - expected), kErrorLimit);
    return error * error;
}

FixedDetector::FixedDetector(const Geometry& geometry) : geometry_(geometry) { restart(); }

void FixedDetector::restart() {
    sample_.clear();
    table_.clear();
    beats_ = 0;
}

std::vector<int> FixedDetector::push_beat(const std::vector<int>& samples, const Table& table,
                                          const Table& history_table) {
    if (beats_ == 0) {
        // The reset history is read with the bank of tag 0
        sample_.assign(2 * geometry_.overlap, 0);
        table_.assign(2 * geometry_.overlap, history_table);
    }
    for (int s : samples) {
        sample_.push_back(s);
        table_.push_back(table);
    }
    // Window of this output beat starts at stream symbol b P - 2 overlap,
    // which is vector index b P
    size_t window = static_cast<size_t>(beats_) * geometry_.p;
    std::vector<int> out(geometry_.p);
    for (int j = 0; j < geometry_.p / geometry_.block; j++) {
        decide(window + static_cast<size_t>(j) * geometry_.block, &out[j * geometry_.block]);
    }
    beats_++;
    return out;
}

void FixedDetector::decide(size_t first, int* decided) {
    auto metric = [&](int t, int a, int b) {
        return branch_metric(sample_[first + t], table_[first + t][4 * a + b]);
    };
    std::vector<int> levels;
    viterbi<decltype(metric), int64_t>(geometry_.steps(), metric, levels, &max_spread_);
    for (int i = 0; i < geometry_.block; i++) decided[i] = levels[geometry_.overlap + i];
}

std::vector<int> full_viterbi(const std::vector<int>& sample, const std::vector<Table>& table) {
    auto metric = [&](int t, int a, int b) { return branch_metric(sample[t], table[t][4 * a + b]); };
    std::vector<int> levels;
    viterbi<decltype(metric), int64_t>(static_cast<int>(sample.size()), metric, levels, nullptr);
    return levels;
}

std::vector<int> double_block_viterbi(const Geometry& geometry, const std::vector<double>& y,
                                      double alpha) {
    // Output symbol n is decided by the block that holds it, with overlap
    // samples on each side and zeros before the start
    std::vector<int> out(y.size(), 0);
    const int steps = geometry.steps();
    std::vector<double> window(steps);
    std::vector<int> levels;
    const long long total = static_cast<long long>(y.size());
    for (long long start = -geometry.overlap; start < total; start += geometry.block) {
        long long first = start - geometry.overlap;
        for (int t = 0; t < steps; t++) {
            long long n = first + t;
            window[t] = (n >= 0 && n < total) ? y[n] : 0.0;
        }
        auto metric = [&](int t, int a, int b) {
            double error = window[t] - (kLevelValue[a] + alpha * kLevelValue[b]);
            return error * error;
        };
        viterbi<decltype(metric), double>(steps, metric, levels, nullptr);
        for (int i = 0; i < geometry.block; i++) {
            long long n = start + i;
            if (n >= 0 && n < total) out[n] = levels[geometry.overlap + i];
        }
    }
    return out;
}

}  // namespace mlse
