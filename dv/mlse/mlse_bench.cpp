// Verilator harness for the MLSE: drives ajr_mlse_tb and checks every output
// beat against the reference detector in mlse_model.cpp
#include <verilated.h>

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vajr_mlse_tb.h"
#include "mlse_model.h"

namespace {

using mlse::Table;

constexpr int kEqBits = 8;
constexpr int kExpBits = 9;
constexpr int kBankBits = 312;
constexpr int kExpectedOffset = 0;
constexpr int kLevelsOffset = 144;
constexpr int kAlphaOffset = 176;
constexpr int kTapsOffset = 184;
constexpr int kLsbPerUnit = 16;
const int kDefaultLevels[4] = {-48, -16, 16, 48};

// Bit access for Verilator port types
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
        uint64_t bit = (value >> i) & 1;
        port = (port & ~(T(1) << (lsb + i))) | (T(bit) << (lsb + i));
    }
}
template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
        int pos = lsb + i;
        uint32_t mask = 1u << (pos % 32);
        if ((value >> i) & 1) {
            port[pos / 32] |= mask;
        } else {
            port[pos / 32] &= ~mask;
        }
    }
}
template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
    return (static_cast<uint64_t>(port) >> lsb) & ((1ull << width) - 1);
}
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
        int pos = lsb + i;
        value |= static_cast<uint64_t>((port[pos / 32] >> (pos % 32)) & 1) << i;
    }
    return value;
}

int saturate(long value, int bits) {
    long high = (1l << (bits - 1)) - 1;
    long low = -(1l << (bits - 1));
    return static_cast<int>(std::min(high, std::max(low, value)));
}

// Bank contents as the adaptation unit would hold them
struct Bank {
    int alpha = 154;
    int level[4] = {-48, -16, 16, 48};
    int tap[16] = {};
    Table expected{};

    void derive() {
        for (int a = 0; a < 4; a++) {
            for (int b = 0; b < 4; b++) {
                long product = static_cast<long>(alpha) * level[b];
                long rounded = (product >= 0) ? (product + 128) / 256 : -((-product + 128) / 256);
                expected[4 * a + b] = saturate(level[a] + rounded, kExpBits);
            }
        }
    }
};

struct Expectation {
    uint64_t due;
    std::vector<int> levels;
    long long first_symbol;  // stream symbol of output 0, relative to the run start
};

struct Options {
    uint64_t seed = 1;
    double scale = 1.0;
    std::string mode = "regress";
    uint64_t watchdog = 2000000;
};

class Bench {
  public:
    Bench(const Options& options, VerilatedContext* context)
        : options_(options), rng_(options.seed), dut_(new Vajr_mlse_tb{context}) {
        // rst_n starts high so that hold_reset gives a real falling edge
        dut_->clk = 0;
        dut_->rst_n = 1;
        dut_->soft_reset = 0;
        dut_->in_valid = 0;
        dut_->in_tag = 0;
        dut_->eval();
        geometry_.p = dut_->cfg_p;
        geometry_.block = dut_->cfg_block;
        geometry_.overlap = dut_->cfg_overlap;
        acs_per_stage_ = dut_->cfg_acs_per_stage;
        // Latency and swap spacing from the specification's formulas
        latency_ = (geometry_.steps() + acs_per_stage_ - 1) / acs_per_stage_ + 4;
        swap_guard_ = 2 + latency_ + 2;
        detector_ = std::make_unique<mlse::FixedDetector>(geometry_);
        for (auto& bank : bank_) bank.derive();
        write_banks();
        std::printf("build P=%d block=%d overlap=%d acs_per_stage=%d latency=%d\n", geometry_.p,
                    geometry_.block, geometry_.overlap, acs_per_stage_, latency_);
    }

    ~Bench() { dut_->final(); }

    int run();

  private:
    // Stimulus
    int channel_sample(double sigma, const Bank& bank, int& level, double* unquantized);
    void swap_to(const Bank& next);
    Bank random_bank(int alpha);
    Bank scrambled_bank();

    // Clocking
    void cycle(bool valid, const std::vector<int>& samples, bool soft_reset);
    void hold_reset(int cycles);
    void check_outputs();
    void restart_stream();
    void write_banks();
    void fail(const char* what);

    // Phases
    void phase_random(int beats);
    void phase_alpha_sweep(int beats_each);
    void phase_swap_storm(int beats);
    void phase_gaps(int beats);
    void phase_resets(int beats);
    void phase_high_snr(int beats);
    void run_channel(int beats, double sigma, double valid_rate, int swap_every);
    void phase_ser();

    Options options_;
    std::mt19937_64 rng_;
    std::unique_ptr<Vajr_mlse_tb> dut_;
    mlse::Geometry geometry_{};
    int acs_per_stage_ = 0;
    int latency_ = 0;
    int swap_guard_ = 0;
    std::unique_ptr<mlse::FixedDetector> detector_;

    Bank bank_[2];
    int active_ = 0;
    uint64_t last_swap_ = 0;
    uint64_t now_ = 0;
    int previous_level_ = 0;

    std::deque<Expectation> expected_;
    long long stream_symbols_ = 0;
    std::vector<int> stream_sample_;
    std::vector<Table> stream_table_;
    std::vector<int> stream_level_;
    std::vector<int> decided_;  // RTL decisions by stream symbol, -1 where unseen

    uint64_t beats_checked_ = 0;
    uint64_t swaps_ = 0;
    uint64_t straddles_ = 0;
    bool failed_ = false;
    bool keep_tables_ = true;
    Table last_table_{};
    Table history_table_{};
};

void Bench::fail(const char* what) {
    if (!failed_) std::printf("mismatch at cycle %llu: %s\n", (unsigned long long)now_, what);
    failed_ = true;
}

void Bench::write_banks() {
    for (int b = 0; b < 2; b++) {
        int base = b * kBankBits;
        for (int i = 0; i < 16; i++) {
            put_bits(dut_->banks, base + kExpectedOffset + kExpBits * i, kExpBits,
                     static_cast<uint64_t>(bank_[b].expected[i]) & 0x1ff);
            put_bits(dut_->banks, base + kTapsOffset + 8 * i, 8,
                     static_cast<uint64_t>(bank_[b].tap[i]) & 0xff);
        }
        for (int i = 0; i < 4; i++) {
            put_bits(dut_->banks, base + kLevelsOffset + 8 * i, 8,
                     static_cast<uint64_t>(bank_[b].level[i]) & 0xff);
        }
        put_bits(dut_->banks, base + kAlphaOffset, 8, static_cast<uint64_t>(bank_[b].alpha) & 0xff);
    }
}

Bank Bench::random_bank(int alpha) {
    Bank bank;
    bank.alpha = alpha;
    std::uniform_int_distribution<int> jitter(-3, 3);
    for (int i = 0; i < 4; i++) bank.level[i] = kDefaultLevels[i] + jitter(rng_);
    std::uniform_int_distribution<int> tap(-128, 127);
    for (int& t : bank.tap) t = tap(rng_);
    bank.derive();
    return bank;
}

Bank Bench::scrambled_bank() {
    Bank bank = random_bank(std::uniform_int_distribution<int>(0, 255)(rng_));
    std::uniform_int_distribution<int> any(-256, 255);
    for (int& e : bank.expected) e = any(rng_);
    return bank;
}

// Loads the inactive bank and makes it active, as a swap does
void Bench::swap_to(const Bank& next) {
    if (now_ - last_swap_ < static_cast<uint64_t>(swap_guard_)) {
        std::printf("testbench error: swap closer than the guard\n");
        std::exit(2);
    }
    active_ ^= 1;
    bank_[active_] = next;
    write_banks();
    last_swap_ = now_;
    swaps_++;
}

int Bench::channel_sample(double sigma, const Bank& bank, int& level, double* unquantized) {
    level = std::uniform_int_distribution<int>(0, 3)(rng_);
    double alpha = bank.alpha / 256.0;
    double clean = bank.level[level] + alpha * bank.level[previous_level_];
    previous_level_ = level;
    double noisy = clean + std::normal_distribution<double>(0.0, sigma)(rng_);
    if (unquantized) *unquantized = noisy;
    return saturate(std::lround(noisy), kEqBits);
}

void Bench::restart_stream() {
    detector_->restart();
    stream_symbols_ = 0;
    stream_sample_.clear();
    stream_table_.clear();
    stream_level_.clear();
    decided_.clear();
}

void Bench::check_outputs() {
    bool due = !expected_.empty() && expected_.front().due == now_;
    if (dut_->out_valid != (due ? 1 : 0)) {
        fail(due ? "out_valid low where a beat is due" : "out_valid high where no beat is due");
        return;
    }
    if (!due) {
        for (int k = 0; k < geometry_.p; k++) {
            if (get_bits(dut_->out_data, 2 * k, 2) != 0) {
                fail("out_data not zero outside a valid beat");
                return;
            }
        }
        return;
    }
    const Expectation& e = expected_.front();
    for (int k = 0; k < geometry_.p; k++) {
        int got = static_cast<int>(get_bits(dut_->out_data, 2 * k, 2));
        int want = mlse::gray(e.levels[k]);
        if (got != want) {
            std::printf("symbol %d: got %d want %d\n", k, got, want);
            fail("decision differs from the reference");
            return;
        }
        long long n = e.first_symbol + k;
        if (n >= 0 && n < static_cast<long long>(decided_.size())) decided_[n] = e.levels[k];
    }
    beats_checked_++;
    expected_.pop_front();
}

// One clock cycle with the given inputs; checks the outputs of the next cycle
void Bench::cycle(bool valid, const std::vector<int>& samples, bool soft_reset) {
    dut_->in_valid = valid;
    dut_->soft_reset = soft_reset;
    dut_->in_tag = active_;
    if (valid) {
        for (int k = 0; k < geometry_.p; k++) {
            put_bits(dut_->in_data, kEqBits * k, kEqBits,
                     static_cast<uint64_t>(samples[k]) & 0xff);
        }
    }
    if (soft_reset) {
        while (!expected_.empty() && expected_.back().due > now_) expected_.pop_back();
        restart_stream();
    } else if (valid) {
        // Blocks of this beat that start in the previous beat and read another bank
        if (stream_symbols_ > 0 && last_table_ != bank_[active_].expected) straddles_++;
        last_table_ = bank_[active_].expected;
        Expectation e;
        e.due = now_ + latency_;
        if (stream_symbols_ == 0) history_table_ = bank_[0].expected;
        e.levels = detector_->push_beat(samples, bank_[active_].expected, bank_[0].expected);
        e.first_symbol = stream_symbols_ - geometry_.overlap;
        for (int s : samples) {
            if (keep_tables_) {
                stream_sample_.push_back(s);
                stream_table_.push_back(bank_[active_].expected);
            }
            decided_.push_back(-1);
        }
        stream_symbols_ += geometry_.p;
        expected_.push_back(e);
    }
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    now_++;
    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    if (now_ > options_.watchdog) {
        std::printf("watchdog: %llu cycles\n", (unsigned long long)now_);
        failed_ = true;
    }
}

void Bench::hold_reset(int cycles) {
    dut_->rst_n = 0;
    dut_->eval();
    while (!expected_.empty() && expected_.back().due >= now_) expected_.pop_back();
    restart_stream();
    if (dut_->out_valid) fail("out_valid high in reset");
    for (int i = 0; i < cycles; i++) {
        dut_->clk = 1;
        dut_->eval();
        now_++;
        dut_->clk = 0;
        dut_->eval();
        if (dut_->out_valid) fail("out_valid high in reset");
    }
    dut_->rst_n = 1;
    dut_->eval();
    last_swap_ = now_;
}

void Bench::run_channel(int beats, double sigma, double valid_rate, int swap_every) {
    std::bernoulli_distribution take(valid_rate);
    std::vector<int> samples(geometry_.p);
    int since_swap = 0;
    for (int b = 0; b < beats && !failed_; b++) {
        if (swap_every > 0 && ++since_swap >= swap_every &&
            now_ - last_swap_ >= static_cast<uint64_t>(swap_guard_)) {
            static const int kAlpha[6] = {0, 64, 128, 154, 230, 255};
            swap_to(random_bank(kAlpha[std::uniform_int_distribution<int>(0, 5)(rng_)]));
            since_swap = 0;
        }
        bool valid = take(rng_);
        int level = 0;
        if (valid) {
            for (int k = 0; k < geometry_.p; k++) {
                samples[k] = channel_sample(sigma, bank_[active_], level, nullptr);
                stream_level_.push_back(level);
            }
        }
        cycle(valid, samples, false);
    }
}

void Bench::phase_random(int beats) {
    std::uniform_int_distribution<int> any(-128, 127);
    std::vector<int> samples(geometry_.p);
    for (int b = 0; b < beats && !failed_; b++) {
        if (now_ - last_swap_ >= static_cast<uint64_t>(swap_guard_) + (b % 3)) {
            swap_to(scrambled_bank());
        }
        for (int& s : samples) s = any(rng_);
        cycle(true, samples, false);
    }
}

void Bench::phase_alpha_sweep(int beats_each) {
    static const int kAlpha[6] = {0, 64, 128, 154, 230, 255};
    for (int alpha : kAlpha) {
        while (now_ - last_swap_ < static_cast<uint64_t>(swap_guard_)) {
            cycle(false, {}, false);
        }
        swap_to(random_bank(alpha));
        run_channel(beats_each, 6.0, 1.0, 0);
    }
}

void Bench::phase_swap_storm(int beats) { run_channel(beats, 5.0, 1.0, swap_guard_); }

void Bench::phase_gaps(int beats) { run_channel(beats, 5.0, 0.7, swap_guard_ + 3); }

void Bench::phase_resets(int beats) {
    std::uniform_int_distribution<int> span(latency_ / 2, 3 * latency_);
    int done = 0;
    int round = 0;
    while (done < beats && !failed_) {
        int run = span(rng_);
        run_channel(run, 5.0, 0.9, swap_guard_ + 1);
        done += run;
        if (round % 2 == 0) {
            int hold = 1 + round % 3;
            for (int i = 0; i < hold; i++) cycle(true, std::vector<int>(geometry_.p, 7), true);
        } else {
            hold_reset(1 + round % 4);
        }
        round++;
    }
}

// At high SNR the block decisions equal the full-length Viterbi and the data
void Bench::phase_high_snr(int beats) {
    cycle(false, {}, true);
    while (now_ - last_swap_ < static_cast<uint64_t>(swap_guard_)) cycle(false, {}, false);
    swap_to(random_bank(154));
    run_channel(beats, 1.5, 1.0, 0);
    for (int i = 0; i <= latency_; i++) cycle(false, {}, false);
    if (failed_) return;

    // The full-length detector sees the same input, the zero history included
    const size_t history = 2 * static_cast<size_t>(geometry_.overlap);
    std::vector<int> sample(history, 0);
    std::vector<Table> table(history, history_table_);
    sample.insert(sample.end(), stream_sample_.begin(), stream_sample_.end());
    table.insert(table.end(), stream_table_.begin(), stream_table_.end());
    std::vector<int> full = mlse::full_viterbi(sample, table);
    long long compared = 0;
    long long data_errors = 0;
    long long path_differences = 0;
    for (size_t n = 0; n < decided_.size(); n++) {
        if (decided_[n] < 0) continue;
        compared++;
        if (decided_[n] != full[n + history]) {
            path_differences++;
            std::printf("symbol %zu: block %d, full-length %d, sent %d\n", n, decided_[n],
                        full[n + history], stream_level_[n]);
        }
        // Symbol 0 shares its sample with a symbol that the channel sent
        // before the reset but the detector holds as zero, and an error there
        // can run on for a few symbols. The first overlap's worth of symbols
        // is left out of the data check, and still compared with the
        // full-length Viterbi above.
        if (n >= static_cast<size_t>(geometry_.overlap) && decided_[n] != stream_level_[n]) {
            data_errors++;
            std::printf("symbol %zu: decided %d, sent %d\n", n, decided_[n], stream_level_[n]);
        }
    }
    std::printf("high SNR: %lld symbols, %lld differ from the full-length Viterbi, %lld from the data\n",
                compared, path_differences, data_errors);
    if (compared < static_cast<long long>(beats - 2) * geometry_.p) fail("too few symbols compared");
    if (path_differences != 0) fail("block decisions differ from the full-length Viterbi");
    if (data_errors != 0) fail("errors at high SNR");
}

int Bench::run() {
    hold_reset(3);
    if (options_.mode != "ser") {
        auto beats = [&](int n) { return std::max(1, static_cast<int>(n * options_.scale)); };
        phase_random(beats(600));
        if (!failed_) phase_alpha_sweep(beats(150));
        if (!failed_) phase_swap_storm(beats(600));
        if (!failed_) phase_gaps(beats(400));
        if (!failed_) phase_resets(beats(800));
        if (!failed_) phase_high_snr(beats(300));
        for (int i = 0; i <= latency_ && !failed_; i++) cycle(false, {}, false);
        if (!expected_.empty()) fail("beats still outstanding at the end");
        std::printf("checked %llu beats, %llu swaps, %llu beats straddling a swap, largest spread %lld\n",
                    (unsigned long long)beats_checked_, (unsigned long long)swaps_,
                    (unsigned long long)straddles_, (long long)detector_->max_spread());
        if (beats_checked_ < 1000 * options_.scale) fail("too few beats checked");
        if (swaps_ < 20) fail("too few bank swaps");
        if (straddles_ < 20) fail("too few blocks straddling a swap");
    }
    if (!failed_ && (options_.mode == "ser" || options_.mode == "all")) phase_ser();
    if (failed_) {
        std::printf("TEST FAILED\n");
        return 1;
    }
    std::printf("TEST PASSED\n");
    return 0;
}

// Symbol error rate of the 1+0.6D channel against the double-precision
// detector of the same blocking and the minimum-distance bound
void Bench::phase_ser() {
    const double kAlpha = 0.6;
    const double kLevel[4] = {-3.0, -1.0, 1.0, 3.0};
    const double kSigma[3] = {0.3294, 0.3053, 0.2838};
    const int kBeats[3] = {6000, 12000, 24000};
    keep_tables_ = false;

    Bank bank;
    bank.alpha = 154;
    bank.derive();
    while (now_ - last_swap_ < static_cast<uint64_t>(swap_guard_)) cycle(false, {}, false);
    swap_to(bank);

    // Union bound over the error events that move n symbols by one level
    // with alternating signs: d^2/4 = 1 + alpha^2 + (n - 1)(1 - alpha)^2, a
    // share 2 (3/4)^n of positions where the event is possible, n errors each
    auto q_function = [](double z) { return 0.5 * std::erfc(z / std::sqrt(2.0)); };
    auto theory = [&](double sigma) {
        double sum = 0.0;
        for (int n = 1; n <= 60; n++) {
            double half_distance = std::sqrt(1.0 + kAlpha * kAlpha + (n - 1) * (1.0 - kAlpha) * (1.0 - kAlpha));
            sum += n * 2.0 * std::pow(0.75, n) * q_function(half_distance / sigma);
        }
        return sum;
    };
    auto snr_db = [](double sigma) { return 10.0 * std::log10(5.0 / (sigma * sigma)); };

    std::vector<double> snr;
    std::vector<double> ser_rtl;
    std::vector<double> ser_double;
    std::printf("%8s %8s %10s %8s %10s %8s %10s %10s\n", "sigma", "SNR dB", "symbols", "RTL err",
                "RTL SER", "dbl err", "double SER", "bound");
    for (int point = 0; point < 3 && !failed_; point++) {
        const double sigma = kSigma[point];
        const int beats = std::max(1, static_cast<int>(kBeats[point] * options_.scale));
        cycle(false, {}, true);
        std::vector<double> y;
        std::vector<int> samples(geometry_.p);
        int previous = 0;
        std::normal_distribution<double> noise(0.0, sigma);
        std::uniform_int_distribution<int> symbol(0, 3);
        for (int b = 0; b < beats && !failed_; b++) {
            for (int k = 0; k < geometry_.p; k++) {
                int level = symbol(rng_);
                double value = kLevel[level] + kAlpha * kLevel[previous] + noise(rng_);
                previous = level;
                y.push_back(value);
                stream_level_.push_back(level);
                samples[k] = saturate(std::lround(kLsbPerUnit * value), kEqBits);
            }
            cycle(true, samples, false);
        }
        for (int i = 0; i <= latency_ && !failed_; i++) cycle(false, {}, false);
        if (failed_) break;

        std::vector<int> reference = mlse::double_block_viterbi(geometry_, y, kAlpha);
        long long compared = 0;
        long long rtl_errors = 0;
        long long double_errors = 0;
        // The first symbols after the reset are left out as in the high-SNR check
        for (size_t n = geometry_.overlap; n < decided_.size(); n++) {
            if (decided_[n] < 0) continue;
            compared++;
            if (decided_[n] != stream_level_[n]) rtl_errors++;
            if (reference[n] != stream_level_[n]) double_errors++;
        }
        double rtl = static_cast<double>(rtl_errors) / compared;
        double dbl = static_cast<double>(double_errors) / compared;
        std::printf("%8.4f %8.3f %10lld %8lld %10.3e %8lld %10.3e %10.3e\n", sigma, snr_db(sigma),
                    compared, rtl_errors, rtl, double_errors, dbl, theory(sigma));
        if (rtl_errors < 20 || double_errors < 20) fail("too few errors for an estimate");
        snr.push_back(snr_db(sigma));
        ser_rtl.push_back(std::log10(std::max(rtl, 1e-12)));
        ser_double.push_back(std::log10(std::max(dbl, 1e-12)));
    }
    if (failed_) return;

    // SNR at SER 1e-4 from a least-squares line through log10(SER)
    auto crossing = [&](const std::vector<double>& log_ser) {
        double n = static_cast<double>(snr.size());
        double sx = 0, sy = 0, sxx = 0, sxy = 0;
        for (size_t i = 0; i < snr.size(); i++) {
            sx += snr[i];
            sy += log_ser[i];
            sxx += snr[i] * snr[i];
            sxy += snr[i] * log_ser[i];
        }
        double slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
        double offset = (sy - slope * sx) / n;
        return (-4.0 - offset) / slope;
    };
    double low = 10.0;
    double high = 30.0;
    for (int i = 0; i < 100; i++) {
        double mid = 0.5 * (low + high);
        double sigma = std::sqrt(5.0 / std::pow(10.0, mid / 10.0));
        if (theory(sigma) > 1e-4) {
            low = mid;
        } else {
            high = mid;
        }
    }
    double at_rtl = crossing(ser_rtl);
    double at_double = crossing(ser_double);
    double at_theory = 0.5 * (low + high);
    std::printf("SNR at SER 1e-4: RTL %.3f dB, double %.3f dB, bound %.3f dB\n", at_rtl, at_double,
                at_theory);
    std::printf("RTL minus double %.3f dB, double minus bound %.3f dB\n", at_rtl - at_double,
                at_double - at_theory);
    if (at_rtl - at_double > 0.3) fail("RTL more than 0.3 dB from the double-precision detector");
    if (std::fabs(at_double - at_theory) > 0.3) fail("double-precision detector more than 0.3 dB from the bound");
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    Options options;
    for (int i = 1; i < argc; i++) {
        std::string arg = argv[i];
        auto value = [&](const char* key) -> const char* {
            std::string prefix = std::string("+") + key + "=";
            return arg.rfind(prefix, 0) == 0 ? arg.c_str() + prefix.size() : nullptr;
        };
        if (const char* v = value("seed")) options.seed = std::strtoull(v, nullptr, 0);
        if (const char* v = value("scale")) options.scale = std::atof(v);
        if (const char* v = value("mode")) options.mode = v;
        if (const char* v = value("watchdog")) options.watchdog = std::strtoull(v, nullptr, 0);
    }
    Bench bench(options, context.get());
    int status = bench.run();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    return status;
}
