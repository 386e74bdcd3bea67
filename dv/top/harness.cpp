// Top-level harness: drives rdm_top from a case folder and compares every channel's bursts.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vrdm_top.h"
#include "verilated.h"

namespace {

struct Word {
  uint32_t data;
  uint32_t user;
  bool last;
};

using Burst = std::vector<Word>;

struct Access {
  uint64_t before_sample;
  bool write;
  uint32_t addr;
  uint32_t data;
  int expect_error;  // -1 don't care
  bool compare;      // a read kind L is only logged
};

struct Options {
  std::string case_dir;
  unsigned spacing = 100;
  unsigned ready_percent = 50;
  unsigned seed = 1;
  uint64_t drain_cycles = 200000;
  uint64_t stall_every = 0;    // a long TREADY stall every N cycles, 0 for none
  uint64_t stall_length = 0;
  std::string dump;            // file for every received burst, empty for none
  std::string log;             // file for every APB access and the irq pin, empty for none
  unsigned max_errors = 20;    // error lines printed
  int cuts = -1;               // packets a reset must cut, -1 for any number
  bool whole_segments = false; // every burst of a segment before a reset must have left
};

struct Reset {
  uint64_t before_sample;
  unsigned cycles;
  bool samples;   // s_axis_tvalid high in every cycle of the reset
  bool held;      // an APB access held through the reset, which must not complete
  bool cut;       // the held access starts its setup phase in the cycle before the reset
  Access access;
};

struct Stall {
  uint64_t from_sample;
  uint64_t cycles;
};

std::vector<std::pair<int32_t, int32_t>> read_samples(const std::string& path) {
  std::vector<std::pair<int32_t, int32_t>> samples;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int32_t i = 0;
    int32_t q = 0;
    fields >> i >> q;
    samples.emplace_back(i, q);
  }
  return samples;
}

std::vector<Access> read_accesses(const std::string& path) {
  std::vector<Access> accesses;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Access access{};
    std::string kind;
    int64_t addr = 0;
    int64_t data = 0;
    fields >> access.before_sample >> kind >> addr >> data;
    access.write = (kind == "W");
    access.compare = (kind == "R");
    access.addr = static_cast<uint32_t>(addr);
    access.data = static_cast<uint32_t>(data);
    access.expect_error = -1;
    int err = 0;
    if (fields >> err) access.expect_error = err;
    accesses.push_back(access);
  }
  return accesses;
}

// Lines of "before_sample cycles [samples] [cut] [W addr data | R addr]": rst_n is held low for
// that many cycles just before the sample is presented. With "samples" a sample is presented in
// every cycle of the reset. An access named there starts its setup phase in the first cycle
// of the reset and stays in its access phase until the reset ends. With "cut" its setup phase
// comes in the cycle before the reset instead, and its access phase meets the edge that first
// samples rst_n low. PREADY may still be high at that edge, which completes the access.
std::vector<Reset> read_resets(const std::string& path, bool& ok) {
  std::vector<Reset> resets;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Reset reset{};
    fields >> reset.before_sample >> reset.cycles;
    std::string token;
    while (fields >> token) {
      if (token == "samples") {
        reset.samples = true;
      } else if (token == "cut") {
        reset.cut = true;
      } else if (token == "W" || token == "R") {
        int64_t addr = 0;
        int64_t data = 0;
        reset.held = true;
        reset.access.write = token == "W";
        fields >> addr;
        if (reset.access.write) fields >> data;
        reset.access.addr = static_cast<uint32_t>(addr);
        reset.access.data = static_cast<uint32_t>(data);
      } else {
        std::printf("ERROR: reset line \"%s\" has an unknown field %s\n", line.c_str(), token.c_str());
        ok = false;
      }
    }
    if ((reset.held && reset.cycles < 2) || (reset.cut && !reset.held)) {
      std::printf("ERROR: reset line \"%s\" holds no access or one in fewer than two cycles\n", line.c_str());
      ok = false;
    }
    resets.push_back(reset);
  }
  std::sort(resets.begin(), resets.end(),
            [](const Reset& a, const Reset& b) { return a.before_sample < b.before_sample; });
  return resets;
}

// Lines of "from_sample length": TREADY is held low from the cycle in which the sample is
// presented, for length cycles. A length of "Ns" is N sample spacings and "Ns-M" is M cycles
// less, so that a stall can end just before a given sample whatever the spacing.
std::vector<Stall> read_stalls(const std::string& path, unsigned spacing) {
  std::vector<Stall> stalls;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Stall stall{};
    std::string length;
    fields >> stall.from_sample >> length;
    char* rest = nullptr;
    stall.cycles = std::strtoull(length.c_str(), &rest, 10);
    if (*rest == 's') {
      stall.cycles *= spacing;
      if (rest[1] == '-') stall.cycles -= std::min<uint64_t>(stall.cycles, std::strtoull(rest + 2, nullptr, 10));
    }
    stalls.push_back(stall);
  }
  std::sort(stalls.begin(), stalls.end(),
            [](const Stall& a, const Stall& b) { return a.from_sample < b.from_sample; });
  return stalls;
}

std::vector<Burst> read_expected(const std::string& path, bool& found) {
  std::vector<Burst> bursts;
  std::ifstream file(path);
  found = file.good();
  std::string line;
  Burst current;
  while (std::getline(file, line)) {
    if (!line.empty() && line[0] == '#') continue;
    if (line.empty()) {
      if (!current.empty()) bursts.push_back(current);
      current.clear();
      continue;
    }
    std::istringstream fields(line);
    int64_t data = 0;
    int64_t user = 0;
    int last = 0;
    fields >> data >> user >> last;
    current.push_back(Word{static_cast<uint32_t>(data), static_cast<uint32_t>(user), last != 0});
  }
  if (!current.empty()) bursts.push_back(current);
  return bursts;
}

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context)
      : options_(options), top_(new Vrdm_top{context}), random_(options.seed) {}

  ~Bench() { top_->final(); }

  void tick() {
    drive_ready();
    top_->clk = 0;
    top_->eval();
    observe_output();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  void reset(unsigned cycles, const Reset* with = nullptr) {
    top_->rst_n = 0;
    top_->s_axis_tvalid = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->pstrb = 0xF;
    top_->pprot = 0;
    bool cut = with != nullptr && with->cut;
    cut_completed_ = false;
    if (cut) {
      top_->rst_n = 1;
      apb_setup(with->access);
      tick();
      top_->rst_n = 0;
    }
    in_reset_ = true;
    reset_edges_ = 0;
    for (unsigned n = 0; n < cycles; n++) {
      if (with != nullptr && with->held && !cut_completed_) {
        if (n == 0 && !cut) apb_setup(with->access);
        top_->penable = cut || n > 0;
        top_->eval();
        if (cut && n == 0 && top_->pready) cut_completed_ = true;
      }
      if (with != nullptr && with->samples) {
        top_->s_axis_tvalid = 1;
        top_->s_axis_tdata = random_();
      }
      tick();
      if (cut_completed_) {
        top_->psel = 0;
        top_->penable = 0;
      }
    }
    in_reset_ = false;
    top_->rst_n = 1;
    top_->s_axis_tvalid = 0;
    top_->psel = 0;
    top_->penable = 0;
  }

  // A reset in mid-traffic. A packet cut by it is removed from the received bursts, and the
  // bursts that follow belong to the next segment. The edge that samples rst_n high is ticked
  // here, so the caller's next inputs fall in the first cycle after reset ends.
  void reset_in_traffic(const Reset& with) {
    if (open_) {
      std::printf("reset at cycle %llu cuts a burst of channel %u after %zu words\n",
                  static_cast<unsigned long long>(cycle_), open_channel_,
                  received_[open_channel_].back().size());
      received_[open_channel_].pop_back();
      received_at_[open_channel_].pop_back();
      received_segment_[open_channel_].pop_back();
      cut_bursts_++;
    }
    open_ = false;
    hold_pending_ = false;
    reset(with.cycles, &with);
    tick();
    segment_++;
    force_toggle_ = true;
  }

  void apb_setup(const Access& access) {
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = access.write;
    top_->paddr = access.addr;
    top_->pwdata = access.data;
    top_->pstrb = 0xF;
  }

  bool apb(const Access& access, uint32_t& read_data, bool& error, bool setup_done = false) {
    if (!setup_done) {
      apb_setup(access);
      tick();
    }
    top_->penable = 1;
    unsigned wait = 0;
    while (true) {
      top_->eval();
      if (top_->pready) break;
      tick();
      if (++wait > 1000) {
        std::printf("ERROR: APB access to 0x%04x held PREADY low for 1000 cycles\n", access.addr);
        return false;
      }
    }
    read_data = top_->prdata;
    error = top_->pslverr;
    access_irq_ = top_->irq;
    tick();
    top_->psel = 0;
    top_->penable = 0;
    return true;
  }

  void present_sample(int32_t i, int32_t q) {
    top_->s_axis_tvalid = 1;
    top_->s_axis_tdata = (static_cast<uint32_t>(q & 0xFFFF) << 16) | static_cast<uint32_t>(i & 0xFFFF);
    tick();
    top_->s_axis_tvalid = 0;
    samples_presented_++;
  }

  void stall(uint64_t cycles) { stall_until_ = std::max(stall_until_, cycle_ + cycles); }
  uint64_t stall_end() const { return stall_until_; }

  uint64_t cycle() const { return cycle_; }
  uint64_t last_output_cycle() const { return last_output_cycle_; }
  std::map<unsigned, std::vector<Burst>>& received() { return received_; }
  std::map<unsigned, std::vector<uint64_t>>& received_at() { return received_at_; }
  std::map<unsigned, std::vector<unsigned>>& received_segment() { return received_segment_; }
  unsigned segment() const { return segment_; }
  unsigned cut_bursts() const { return cut_bursts_; }
  unsigned protocol_errors() const { return protocol_errors_; }
  bool irq() const { return top_->irq; }
  bool access_irq() const { return access_irq_; }
  bool cut_completed() const { return cut_completed_; }

 private:
  void drive_ready() {
    bool stalled = cycle_ < stall_until_;
    if (options_.stall_every != 0) {
      stalled = stalled || (cycle_ % options_.stall_every) < options_.stall_length;
    }
    std::uniform_int_distribution<unsigned> percent(0, 99);
    bool ready = !stalled && percent(random_) < options_.ready_percent;
    if (force_toggle_) ready = !last_ready_;
    force_toggle_ = false;
    top_->m_axis_tready = ready;
    last_ready_ = ready;
  }

  // Looks at the outputs just before the edge, where the handshake happens.
  void observe_output() {
    // Outputs are known only once the first edge has sampled the synchronous reset.
    if (cycle_ == 0) return;
    if (in_reset_) {
      // The first look of a reset comes before its first edge.
      bool checked = reset_edges_++ > 0;
      if (checked && (top_->m_axis_tvalid || top_->pready || top_->irq) && protocol_errors_++ < 10)
        std::printf("ERROR: TVALID %d, PREADY %d, IRQ %d in reset at cycle %llu\n", top_->m_axis_tvalid, top_->pready,
                    top_->irq, static_cast<unsigned long long>(cycle_));
      return;
    }
    bool valid = top_->m_axis_tvalid;
    bool ready = top_->m_axis_tready;
    if (hold_pending_ && (!valid || top_->m_axis_tdata != held_data_ || top_->m_axis_tuser != held_user_)) {
      if (protocol_errors_++ < 10)
        std::printf("ERROR: m_axis word changed before TREADY at cycle %llu\n", static_cast<unsigned long long>(cycle_));
    }
    hold_pending_ = valid && !ready;
    held_data_ = top_->m_axis_tdata;
    held_user_ = top_->m_axis_tuser;
    if (!(valid && ready)) return;

    Word word{top_->m_axis_tdata, top_->m_axis_tuser, top_->m_axis_tlast != 0};
    unsigned channel = word.user & 0x3F;
    bool start = (word.user >> 6) & 1;
    if (start) {
      if (open_ && protocol_errors_++ < 10)
        std::printf("ERROR: burst of channel %u started inside another at cycle %llu\n", channel,
                    static_cast<unsigned long long>(cycle_));
      open_ = true;
      open_channel_ = channel;
      received_[channel].emplace_back();
      received_at_[channel].push_back(samples_presented_);
      received_segment_[channel].push_back(segment_);
    } else if (!open_ || channel != open_channel_) {
      if (protocol_errors_++ < 10)
        std::printf("ERROR: word %08x/%04x/%d of channel %u outside its burst at cycle %llu\n", word.data, word.user,
                    word.last, channel, static_cast<unsigned long long>(cycle_));
      return;
    }
    received_[channel].back().push_back(word);
    if (word.last) open_ = false;
    last_output_cycle_ = cycle_;
  }

  const Options& options_;
  std::unique_ptr<Vrdm_top> top_;
  std::mt19937 random_;
  uint64_t cycle_ = 0;
  uint64_t last_output_cycle_ = 0;
  std::map<unsigned, std::vector<Burst>> received_;
  std::map<unsigned, std::vector<uint64_t>> received_at_;   // samples presented when each status word left
  std::map<unsigned, std::vector<unsigned>> received_segment_;  // resets before each status word
  uint64_t samples_presented_ = 0;
  uint64_t stall_until_ = 0;
  unsigned segment_ = 0;
  unsigned reset_edges_ = 0;
  unsigned cut_bursts_ = 0;
  bool force_toggle_ = false;
  bool last_ready_ = false;
  bool in_reset_ = false;
  bool open_ = false;
  unsigned open_channel_ = 0;
  bool hold_pending_ = false;
  uint32_t held_data_ = 0;
  uint32_t held_user_ = 0;
  unsigned protocol_errors_ = 0;
  bool access_irq_ = false;   // irq in the cycle PREADY was high
  bool cut_completed_ = false; // the access that a reset cut completed at its first edge
};

Options parse(int argc, char** argv) {
  Options options;
  for (int n = 1; n < argc; n++) {
    std::string arg = argv[n];
    auto value = [&](const char* prefix) -> const char* {
      size_t length = std::string(prefix).size();
      return arg.compare(0, length, prefix) == 0 ? arg.c_str() + length : nullptr;
    };
    if (const char* v = value("+case=")) options.case_dir = v;
    if (const char* v = value("+spacing=")) options.spacing = std::atoi(v);
    if (const char* v = value("+ready=")) options.ready_percent = std::atoi(v);
    if (const char* v = value("+seed=")) options.seed = std::atoi(v);
    if (const char* v = value("+drain=")) options.drain_cycles = std::atoll(v);
    if (const char* v = value("+stall_every=")) options.stall_every = std::atoll(v);
    if (const char* v = value("+stall_length=")) options.stall_length = std::atoll(v);
    if (const char* v = value("+dump=")) options.dump = v;
    if (const char* v = value("+log=")) options.log = v;
    if (const char* v = value("+max_errors=")) options.max_errors = std::atoi(v);
    if (const char* v = value("+cuts=")) options.cuts = std::atoi(v);
    if (const char* v = value("+segments=")) options.whole_segments = std::string(v) == "whole";
  }
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  Options options = parse(argc, argv);
  if (options.case_dir.empty()) {
    std::printf("ERROR: no +case= folder given\n");
    return 1;
  }

  auto samples = read_samples(options.case_dir + "/samples.txt");
  auto accesses = read_accesses(options.case_dir + "/apb.txt");
  if (samples.empty()) {
    std::printf("ERROR: no samples in %s\n", options.case_dir.c_str());
    return 1;
  }

  // A reset splits the run into segments. The last segment is compared exactly, and the
  // bursts of segment s before it with expected_C_s.txt: each delivered burst must equal the
  // model's burst in the same place, and only a tail of the model's list may be missing,
  // because bursts still queued at the reset are lost. With +segments=whole the case leaves
  // time for every burst closed before a reset to drain, and no tail may be missing. The first
  // access listed before the sample of a reset shares the first cycle after reset with that
  // sample and a TREADY change, and the other accesses listed there follow the sample.
  bool resets_ok = true;
  auto resets = read_resets(options.case_dir + "/reset.txt", resets_ok);
  if (!resets_ok) return 1;
  auto stalls = read_stalls(options.case_dir + "/stall.txt", options.spacing);

  Bench bench(options, context.get());
  bench.reset(16);

  std::ofstream log;
  if (!options.log.empty()) log.open(options.log);

  unsigned errors = 0;
  auto check_access = [&](const Access& access, uint32_t data, bool error) {
    if (log.is_open())
      log << access.before_sample << " " << (access.write ? 'W' : access.compare ? 'R' : 'L') << " " << access.addr << " "
          << (access.write ? access.data : data) << " " << error << " " << bench.access_irq() << "\n";
    if (access.expect_error >= 0 && static_cast<int>(error) != access.expect_error) {
      if (errors++ < options.max_errors)
        std::printf("ERROR: APB %c 0x%04x before sample %llu: PSLVERR %d, expected %d\n", access.write ? 'W' : 'R',
                    access.addr, static_cast<unsigned long long>(access.before_sample), error, access.expect_error);
    }
    if (!access.write && access.compare && !error && data != access.data) {
      if (errors++ < options.max_errors)
        std::printf("ERROR: APB read 0x%04x before sample %llu gave 0x%08x, expected 0x%08x\n", access.addr,
                    static_cast<unsigned long long>(access.before_sample), data, access.data);
    }
  };

  size_t next_access = 0;
  size_t next_reset = 0;
  size_t next_stall = 0;
  uint64_t next_sample_cycle = 0;
  for (size_t k = 0; k <= samples.size(); k++) {
    bool after_reset = false;
    while (next_reset < resets.size() && resets[next_reset].before_sample <= k) {
      while (bench.cycle() < next_sample_cycle) bench.tick();
      const Reset& reset = resets[next_reset++];
      bench.reset_in_traffic(reset);
      after_reset = true;
      if (reset.cut) {
        std::printf("reset before sample %llu: the access to 0x%04x it cut %s\n",
                    static_cast<unsigned long long>(reset.before_sample), reset.access.addr,
                    bench.cut_completed() ? "completed as rst_n fell" : "did not complete");
        if (log.is_open())
          log << reset.before_sample << " C " << reset.access.addr << " " << reset.access.data << " "
              << bench.cut_completed() << " 0\n";
      }
    }
    if (after_reset && k < samples.size()) {
      // FIRST CYCLE AFTER RESET
      bool shared = next_access < accesses.size() && accesses[next_access].before_sample <= k;
      if (shared) bench.apb_setup(accesses[next_access]);
      while (next_stall < stalls.size() && stalls[next_stall].from_sample <= k) bench.stall(stalls[next_stall++].cycles);
      bench.present_sample(samples[k].first, samples[k].second);
      next_sample_cycle = bench.cycle() - 1 + options.spacing;
      if (shared) {
        const Access& access = accesses[next_access++];
        uint32_t data = 0;
        bool error = false;
        if (!bench.apb(access, data, error, true)) return 1;
        check_access(access, data, error);
      }
    }
    while (next_access < accesses.size() && accesses[next_access].before_sample <= k) {
      const Access& access = accesses[next_access++];
      uint32_t data = 0;
      bool error = false;
      if (!bench.apb(access, data, error)) return 1;
      check_access(access, data, error);
    }
    if (k == samples.size()) break;
    if (after_reset) continue;
    while (bench.cycle() < next_sample_cycle) bench.tick();
    while (next_stall < stalls.size() && stalls[next_stall].from_sample <= k) bench.stall(stalls[next_stall++].cycles);
    bench.present_sample(samples[k].first, samples[k].second);
    next_sample_cycle = bench.cycle() - 1 + options.spacing;
  }

  // DRAIN
  options.stall_every = 0;
  uint64_t quiet_limit = options.drain_cycles;
  uint64_t drain_start = std::max(bench.cycle(), bench.stall_end());
  while (bench.cycle() - std::max(bench.last_output_cycle(), drain_start) < quiet_limit) bench.tick();

  // RECEIVED BURSTS
  unsigned last_segment = bench.segment();
  if (!options.dump.empty()) {
    std::ofstream dump(options.dump);
    for (auto& [channel, bursts] : bench.received()) {
      for (size_t b = 0; b < bursts.size(); b++) {
        const Burst& burst = bursts[b];
        dump << "# channel " << channel << " after sample " << bench.received_at()[channel][b];
        if (last_segment != 0) dump << " segment " << bench.received_segment()[channel][b];
        dump << "\n";
        for (const Word& word : burst) dump << word.data << " " << word.user << " " << word.last << "\n";
        dump << "\n";
      }
    }
  }

  // COMPARE
  unsigned channels_checked = 0;
  for (unsigned channel = 0; channel < 64; channel++) {
    for (unsigned segment = 0; segment <= last_segment; segment++) {
      bool last = segment == last_segment;
      bool exact = last || options.whole_segments;
      std::string name = "/expected_" + std::to_string(channel) + (last ? "" : "_" + std::to_string(segment)) + ".txt";
      bool found = false;
      auto expected = read_expected(options.case_dir + name, found);
      std::vector<Burst> got;
      auto& all = bench.received()[channel];
      for (size_t b = 0; b < all.size(); b++)
        if (bench.received_segment()[channel][b] == segment) got.push_back(all[b]);
      std::string where = "channel " + std::to_string(channel) +
                          (last_segment ? " segment " + std::to_string(segment) : std::string());
      if (!found) {
        if (!got.empty()) {
          if (errors++ < options.max_errors)
            std::printf("ERROR: %s delivered %zu bursts, none expected\n", where.c_str(), got.size());
        }
        continue;
      }
      if (last) channels_checked++;
      bool count_bad = exact ? got.size() != expected.size() : got.size() > expected.size();
      if (count_bad) {
        if (errors++ < options.max_errors)
          std::printf("ERROR: %s delivered %zu bursts, expected %s%zu\n", where.c_str(), got.size(),
                      exact ? "" : "at most ", expected.size());
      }
      size_t common = std::min(got.size(), expected.size());
      unsigned bad_bursts = 0;
      unsigned bad_words = 0;
      unsigned total_words = 0;
      for (size_t b = 0; b < common; b++) {
        bool bad = got[b].size() != expected[b].size();
        if (got[b].size() != expected[b].size()) {
          if (errors++ < options.max_errors)
            std::printf("ERROR: %s burst %zu has %zu words, expected %zu\n", where.c_str(), b, got[b].size(),
                        expected[b].size());
        }
        size_t words = std::min(got[b].size(), expected[b].size());
        for (size_t w = 0; w < words; w++) {
          const Word& g = got[b][w];
          const Word& e = expected[b][w];
          total_words++;
          if (g.data != e.data || g.user != e.user || g.last != e.last) {
            bad = true;
            bad_words++;
            if (errors++ < options.max_errors)
              std::printf("ERROR: %s burst %zu word %zu: got %08x/%04x/%d expected %08x/%04x/%d\n", where.c_str(), b,
                          w, g.data, g.user, g.last, e.data, e.user, e.last);
          }
        }
        if (bad) bad_bursts++;
      }
      if (bad_bursts != 0 || count_bad || !last) {
        std::printf("%s: %zu bursts delivered of %zu, %u differ, %u of %u compared words differ\n", where.c_str(),
                    got.size(), expected.size(), bad_bursts, bad_words, total_words);
      }
    }
  }
  errors += bench.protocol_errors();

  std::printf("%u channels compared, %llu cycles", channels_checked, static_cast<unsigned long long>(bench.cycle()));
  if (last_segment != 0) std::printf(", %u resets, %u bursts cut", last_segment, bench.cut_bursts());
  std::printf("\n");
  if (channels_checked == 0) {
    std::printf("ERROR: the case has no expected channel\n");
    errors++;
  }
  if (options.cuts >= 0 && bench.cut_bursts() != static_cast<unsigned>(options.cuts)) {
    std::printf("ERROR: resets cut %u packets, the case needs %d\n", bench.cut_bursts(), options.cuts);
    errors++;
  }
  if (errors == 0) {
    std::printf("TEST PASSED\n");
    return 0;
  }
  std::printf("TEST FAILED with %u errors\n", errors);
  return 1;
}
