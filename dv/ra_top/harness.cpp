// Top-level harness: drives rdm_ra_top from a case folder and compares every carrier's packets.
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include <fcntl.h>
#include <sys/wait.h>
#include <unistd.h>

#include "Vrdm_ra_top.h"
#include "verilated.h"
#ifdef RA_PROBE
#include "verilated_vpi.h"
#endif

namespace {

constexpr unsigned kCarrierMask = 0x3F;
constexpr unsigned kStartBit = 6;
constexpr unsigned kMaxCarriers = 4;
constexpr unsigned kApbTimeout = 1000;
constexpr uint32_t kDroppedFlag = 1u << 24;
constexpr unsigned kMaxAlternatives = 64;

struct Word {
  uint32_t data;
  uint32_t user;
  bool last;
};

using Packet = std::vector<Word>;

struct Sample {
  int32_t i;
  int32_t q;
  bool mark;
};

// Kinds: W write, R read and compare, L read and log, I irq level, S sum of reads,
// B read against the packets received, D read against the packets not received,
// P wait for a probed signal, C idle cycles, T timed group, X write with a sample presented in a
// given cycle.
struct Access {
  uint64_t before_sample;
  char kind;
  bool write;
  bool compare;
  uint32_t addr;
  uint32_t data;
  std::vector<uint32_t> values;  // one per alternative, or one for all
  std::vector<uint32_t> addrs;   // kind S
  int expect_error;              // -1 when either outcome is accepted
  unsigned strobe;
  unsigned carrier;
  std::string name;  // kinds P and T
  uint64_t timeout;
  int64_t offset;       // kind T
  unsigned occurrence;  // kind T
  unsigned sample_cycle;  // kind X, counted from the setup cycle
  unsigned ready_cycle;   // kind X, the cycle PREADY must be high in
};

struct Reset {
  uint64_t before_sample;
  uint64_t cycles;
};

// Packets of one frame that may be cut short: counts[a] packets under alternative a, or any
// of counts when the group is not tied to the alternatives.
struct Group {
  bool tied;
  std::vector<size_t> counts;
  std::vector<size_t> packets;  // indices into the expected packets
};

struct Stall {
  uint64_t from_sample;
  uint64_t cycles;
  uint64_t until_sample;  // 0, or the stall lasts until this sample and then the cycles
};

struct Options {
  std::string case_dir;
  std::string apb = "apb.txt";  // the case's APB program, one per build where they differ
  unsigned spacing = 16;
  unsigned ready_percent = 50;
  unsigned seed = 1;
  uint64_t drain_cycles = 400000;  // quiet cycles after the last sample and the last output word
  uint64_t max_cycles = 0;         // watchdog, 0 for the default from the case length
  std::string dump;
  std::string log;
  unsigned max_errors = 20;
  bool sink_drops = false;      // packets may be lost at the pool, with the flag on the next
  std::vector<unsigned> check;  // carriers compared, all with an expected file when empty
  std::string sic_bounds;       // probe build: carrier and bound in cycles, one a line
};

// FILE READERS

std::vector<Sample> read_samples(const std::string& path) {
  std::vector<Sample> samples;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Sample sample{0, 0, false};
    int mark = 0;
    fields >> sample.i >> sample.q >> mark;
    sample.mark = mark != 0;
    samples.push_back(sample);
  }
  return samples;
}

std::vector<uint32_t> number_list(const std::string& text) {
  std::vector<uint32_t> values;
  std::istringstream fields(text);
  std::string item;
  while (std::getline(fields, item, ',')) {
    if (!item.empty()) values.push_back(static_cast<uint32_t>(std::stoll(item, nullptr, 0)));
  }
  return values;
}

// One access a line, "before_sample KIND fields": the access is made before that sample is
// presented, or after the drain when before_sample is the number of samples or more.
//   W addr data [error [strobe]]     R addr expected[,alternative..] [error]
//   L addr [data [error]]            I level
//   S addr,addr.. total              B addr carrier
//   D addr total carrier             P signal value timeout (see TRIGGERS)
//   C cycles                         T signal value timeout offset [occurrence]
//   X addr data error sample_cycle ready_cycle
// An X write presents sample before_sample itself, in cycle sample_cycle of the access (0 is
// the setup cycle), which may lie after the PREADY cycle.
std::vector<Access> read_accesses(const std::string& path) {
  std::vector<Access> accesses;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Access access{};
    std::string kind;
    std::string first;
    std::string second;
    fields >> access.before_sample >> kind >> first >> second;
    access.kind = kind.empty() ? '?' : kind[0];
    access.write = access.kind == 'W' || access.kind == 'X';
    access.compare = access.kind == 'R';
    access.expect_error = -1;
    access.strobe = 0xF;
    int error = 0;
    switch (access.kind) {
      case 'W':
      case 'R':
      case 'L':
        access.addr = static_cast<uint32_t>(std::stoll(first, nullptr, 0));
        access.values = second.empty() ? std::vector<uint32_t>{0} : number_list(second);
        access.data = access.values.empty() ? 0 : access.values[0];
        if (fields >> error) access.expect_error = error;
        if (access.write) {
          std::string strobe;
          if (fields >> strobe) access.strobe = static_cast<unsigned>(std::stoul(strobe, nullptr, 0));
        }
        break;
      case 'X':
        access.addr = static_cast<uint32_t>(std::stoll(first, nullptr, 0));
        access.data = static_cast<uint32_t>(std::stoll(second, nullptr, 0));
        fields >> access.expect_error >> access.sample_cycle >> access.ready_cycle;
        break;
      case 'I':
        access.data = static_cast<uint32_t>(std::stoll(first, nullptr, 0));
        break;
      case 'S':
        access.addrs = number_list(first);
        access.data = static_cast<uint32_t>(std::stoll(second, nullptr, 0));
        break;
      case 'B':
        access.addr = static_cast<uint32_t>(std::stoll(first, nullptr, 0));
        access.carrier = static_cast<unsigned>(std::stoul(second, nullptr, 0));
        break;
      case 'D': {
        access.addr = static_cast<uint32_t>(std::stoll(first, nullptr, 0));
        access.data = static_cast<uint32_t>(std::stoll(second, nullptr, 0));
        fields >> access.carrier;
        break;
      }
      case 'P':
        access.name = first;
        access.data = static_cast<uint32_t>(std::stoll(second, nullptr, 0));
        fields >> access.timeout;
        break;
      case 'C':
        access.timeout = static_cast<uint64_t>(std::stoll(first, nullptr, 0));
        break;
      case 'T':
        access.name = first;
        access.data = static_cast<uint32_t>(std::stoll(second, nullptr, 0));
        access.occurrence = 1;
        fields >> access.timeout >> access.offset;
        if (!fields || access.timeout == 0) {
          std::printf("ERROR: a timed group needs a time limit and an offset in \"%s\"\n", line.c_str());
          std::exit(1);
        }
        if (!(fields >> access.occurrence) || access.occurrence == 0) access.occurrence = 1;
        break;
      default:
        std::printf("ERROR: unknown access kind in \"%s\"\n", line.c_str());
        std::exit(1);
    }
    accesses.push_back(access);
  }
  std::stable_sort(accesses.begin(), accesses.end(),
                   [](const Access& a, const Access& b) { return a.before_sample < b.before_sample; });
  return accesses;
}

// Lines of "before_sample cycles": rst_n is low for that many cycles before the sample, which
// is then presented in the first cycle after reset together with the setup phase of the
// first access listed for it.
std::vector<Reset> read_resets(const std::string& path) {
  std::vector<Reset> resets;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Reset reset{};
    fields >> reset.before_sample >> reset.cycles;
    resets.push_back(reset);
  }
  std::sort(resets.begin(), resets.end(),
            [](const Reset& a, const Reset& b) { return a.before_sample < b.before_sample; });
  return resets;
}

// Lines of "from_sample cycles [until_sample]": TREADY is low from the cycle in which that
// sample is presented, for the cycles given or, with until_sample, until that sample is
// presented and the cycles after it.
std::vector<Stall> read_stalls(const std::string& path) {
  std::vector<Stall> stalls;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Stall stall{};
    fields >> stall.from_sample >> stall.cycles;
    if (!(fields >> stall.until_sample)) stall.until_sample = 0;
    stalls.push_back(stall);
  }
  std::sort(stalls.begin(), stalls.end(),
            [](const Stall& a, const Stall& b) { return a.from_sample < b.from_sample; });
  return stalls;
}

// Packets separated by blank lines. A line "# group F tied|any n,n.." puts the packets that
// follow, up to the next group line, in a group whose delivered count must be one of the list.
std::vector<Packet> read_expected(const std::string& path, bool& found, std::vector<Group>* groups = nullptr) {
  std::vector<Packet> packets;
  std::ifstream file(path);
  found = file.good();
  std::string line;
  Packet current;
  auto close = [&]() {
    if (current.empty()) return;
    if (groups && !groups->empty()) groups->back().packets.push_back(packets.size());
    packets.push_back(current);
    current.clear();
  };
  while (std::getline(file, line)) {
    if (!line.empty() && line[0] == '#') {
      std::istringstream fields(line.substr(1));
      std::string word;
      fields >> word;
      if (word == "group" && groups) {
        close();
        std::string frame;
        std::string mode;
        std::string counts;
        fields >> frame >> mode >> counts;
        Group group{mode == "tied", {}, {}};
        for (uint32_t count : number_list(counts)) group.counts.push_back(count);
        groups->push_back(group);
      }
      continue;
    }
    if (line.empty()) {
      close();
      continue;
    }
    std::istringstream fields(line);
    int64_t data = 0;
    int64_t user = 0;
    int last = 0;
    fields >> data >> user >> last;
    current.push_back(Word{static_cast<uint32_t>(data), static_cast<uint32_t>(user), last != 0});
  }
  close();
  return packets;
}

bool same_word(const Word& a, const Word& b, uint32_t mask = 0xFFFFFFFF) {
  return (a.data & mask) == (b.data & mask) && a.user == b.user && a.last == b.last;
}

bool same_packet(const Packet& got, const Packet& expected, bool ignore_flag) {
  if (got.size() != expected.size()) return false;
  for (size_t w = 0; w < got.size(); w++) {
    if (!same_word(got[w], expected[w], (w == 0 && ignore_flag) ? ~kDroppedFlag : 0xFFFFFFFF)) return false;
  }
  return true;
}

// BENCH

#ifdef RA_PROBE
// A signal of the design read by its hierarchical name; needs a build with VPI and public signals.
class Probe {
 public:
  explicit Probe(const std::string& name) : name_(name) {
    handle_ = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
  }
  bool valid() const { return handle_ != nullptr; }
  uint64_t value() const {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(handle_, &value);
    uint64_t word = value.value.vector[0].aval;
    int size = vpi_get(vpiSize, handle_);
    if (size > 32) word |= static_cast<uint64_t>(value.value.vector[1].aval) << 32;
    return word;
  }
  const std::string& name() const { return name_; }

 private:
  std::string name_;
  vpiHandle handle_ = nullptr;
};
#endif

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context)
      : options_(options), top_(new Vrdm_ra_top{context}), random_(options.seed) {}

  ~Bench() { top_->final(); }

  void tick() {
    drive_ready();
    top_->clk = 0;
    top_->eval();
    observe_output();
#ifdef RA_PROBE
    monitor_sic();
#endif
    sample_in_cycle_ = top_->s_axis_tvalid && !in_reset_;
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (after_tick) after_tick();
  }

  std::function<void()> after_tick;

  // Ends the current epoch: packets received so far, a packet cut by the reset included, are
  // kept apart and scored against the epoch's own expected packets.
  void reset(unsigned cycles) {
    if (cycle_ != 0) {
      epochs_.push_back(received_);
      received_.clear();
      received_at_.clear();
      open_ = false;
      hold_pending_ = false;
#ifdef RA_PROBE
      for (auto& pending : handed_) pending.clear();
#endif
    }
    top_->rst_n = 0;
    top_->s_axis_tvalid = 0;
    top_->s_axis_tuser = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->pstrb = 0xF;
    top_->pprot = 0;
    in_reset_ = true;
    reset_edges_ = 0;
    for (unsigned n = 0; n < cycles; n++) tick();
    in_reset_ = false;
    top_->rst_n = 1;
  }

  // With a sample, the sample is presented in cycle sample_cycle of the access, counted from the
  // setup cycle; a cycle past PREADY presents it after the access, with idle cycles before it.
  bool apb(const Access& access, uint32_t& read_data, bool& error, const Sample* sample = nullptr,
           unsigned sample_cycle = 0) {
    unsigned phase = 0;
    auto step = [&]() {
      bool now = sample && phase == sample_cycle;
      if (now) drive_sample(*sample);
      tick();
      if (now) {
        top_->s_axis_tvalid = 0;
        top_->s_axis_tuser = 0;
        samples_presented_++;
        last_sample_cycle_ = cycle_ - 1;
      }
      phase++;
    };
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = access.write;
    top_->paddr = access.addr;
    top_->pwdata = access.data;
    top_->pstrb = access.write ? access.strobe : 0;
    top_->pprot = 0;
    step();
    top_->penable = 1;
    unsigned wait = 0;
    while (true) {
      top_->eval();
      if (top_->pready) break;
      step();
      if (++wait > kApbTimeout) {
        std::printf("ERROR: APB access to 0x%04x held PREADY low for %u cycles\n", access.addr, kApbTimeout);
        return false;
      }
    }
    ready_phase_ = phase;
    read_data = top_->prdata;
    error = top_->pslverr;
    step();
    top_->psel = 0;
    top_->penable = 0;
    top_->pstrb = 0xF;
    if (sample && sample_cycle >= phase) {
      while (phase < sample_cycle) step();
      step();
    }
    return true;
  }

  unsigned ready_phase() const { return ready_phase_; }

  void present_sample(const Sample& sample) {
    last_sample_cycle_ = cycle_;
    drive_sample(sample);
    tick();
    top_->s_axis_tvalid = 0;
    top_->s_axis_tuser = 0;
    samples_presented_++;
  }

  void stall(uint64_t cycles) { stall_until_ = std::max(stall_until_, cycle_ + cycles); }
  void stall_forever() { stall_until_ = UINT64_MAX; }
  void release(uint64_t cycles) { stall_until_ = cycle_ + cycles; }
  uint64_t stall_end() const { return stall_until_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t last_output_cycle() const { return last_output_cycle_; }
  bool packet_open() const { return open_; }
  unsigned protocol_errors() const { return protocol_errors_; }
  bool irq() const { return top_->irq; }
  bool sample_in_last_cycle() const { return sample_in_cycle_; }
  bool last_taken_in_last_cycle() const { return last_taken_; }
  uint64_t last_sample_cycle() const { return last_sample_cycle_; }
  std::map<unsigned, std::vector<Packet>>& received() { return received_; }
  std::map<unsigned, std::vector<uint64_t>>& received_at() { return received_at_; }
  std::vector<std::map<unsigned, std::vector<Packet>>>& epochs() { return epochs_; }

#ifdef RA_PROBE
  // Frame hand-over (frame.done) to the frame's report (seq_ctl.frame_valid), per carrier.
  bool attach_sic_monitor(const std::string& prefix, const std::map<unsigned, uint64_t>& bounds) {
    done_ = std::make_unique<Probe>(prefix + ".frame.done");
    frame_valid_ = std::make_unique<Probe>(prefix + ".seq_ctl.frame_valid");
    frame_car_ = std::make_unique<Probe>(prefix + ".seq_ctl.frame_car");
    for (const Probe* probe : {done_.get(), frame_valid_.get(), frame_car_.get()}) {
      if (!probe->valid()) {
        std::printf("ERROR: no signal %s\n", probe->name().c_str());
        return false;
      }
    }
    bounds_ = bounds;
    handed_.assign(kMaxCarriers, {});
    longest_.assign(kMaxCarriers, 0);
    frames_seen_.assign(kMaxCarriers, 0);
    return true;
  }

  unsigned sic_report() const {
    unsigned errors = 0;
    for (auto& [carrier, bound] : bounds_) {
      std::printf("carrier %u: %u frames left SIC, longest %llu cycles from hand-over, bound %llu\n", carrier,
                  frames_seen_[carrier], static_cast<unsigned long long>(longest_[carrier]),
                  static_cast<unsigned long long>(bound));
      if (frames_seen_[carrier] == 0) {
        std::printf("ERROR: no frame of carrier %u left SIC\n", carrier);
        errors++;
      }
    }
    return errors + sic_errors_;
  }
#endif

 private:
  void drive_sample(const Sample& sample) {
    top_->s_axis_tvalid = 1;
    top_->s_axis_tdata = (static_cast<uint32_t>(sample.q & 0xFFFF) << 16) | static_cast<uint32_t>(sample.i & 0xFFFF);
    top_->s_axis_tuser = sample.mark ? 1 : 0;
  }

  void drive_ready() {
    std::uniform_int_distribution<unsigned> percent(0, 99);
    bool ready = cycle_ >= stall_until_ && percent(random_) < options_.ready_percent;
    top_->m_axis_tready = ready;
  }

#ifdef RA_PROBE
  void monitor_sic() {
    if (!done_ || in_reset_) return;
    uint64_t done = done_->value();
    for (unsigned carrier = 0; carrier < kMaxCarriers; carrier++) {
      if ((done >> carrier) & 1) handed_[carrier].push_back(cycle_);
    }
    if (!frame_valid_->value()) return;
    unsigned carrier = static_cast<unsigned>(frame_car_->value());
    if (carrier >= kMaxCarriers || handed_[carrier].empty()) {
      if (sic_errors_++ < 10)
        std::printf("ERROR: carrier %u reported a frame that was never handed over at cycle %llu\n", carrier,
                    static_cast<unsigned long long>(cycle_));
      return;
    }
    uint64_t time = cycle_ - handed_[carrier].front();
    handed_[carrier].pop_front();
    frames_seen_[carrier]++;
    longest_[carrier] = std::max(longest_[carrier], time);
    auto bound = bounds_.find(carrier);
    if (bound != bounds_.end() && time > bound->second && sic_errors_++ < 10)
      std::printf("ERROR: a frame of carrier %u left SIC %llu cycles after its hand-over, bound %llu\n", carrier,
                  static_cast<unsigned long long>(time), static_cast<unsigned long long>(bound->second));
  }
#endif

  // Looks at the outputs just before the edge, where the handshake takes place.
  void observe_output() {
    last_taken_ = false;
    if (cycle_ == 0) return;
    if (in_reset_) {
      bool checked = reset_edges_++ > 0;
      if (checked && (top_->m_axis_tvalid || top_->pready || top_->irq) && protocol_errors_++ < 10)
        std::printf("ERROR: TVALID %d, PREADY %d, IRQ %d in reset at cycle %llu\n", top_->m_axis_tvalid, top_->pready,
                    top_->irq, static_cast<unsigned long long>(cycle_));
      return;
    }

    // AXI4-Stream hold rule
    bool valid = top_->m_axis_tvalid;
    bool ready = top_->m_axis_tready;
    if (hold_pending_ && (!valid || top_->m_axis_tdata != held_data_ || top_->m_axis_tuser != held_user_ ||
                          top_->m_axis_tlast != held_last_)) {
      if (protocol_errors_++ < 10)
        std::printf("ERROR: m_axis word changed before TREADY at cycle %llu\n", static_cast<unsigned long long>(cycle_));
    }
    hold_pending_ = valid && !ready;
    held_data_ = top_->m_axis_tdata;
    held_user_ = top_->m_axis_tuser;
    held_last_ = top_->m_axis_tlast;
    if (!(valid && ready)) return;

    Word word{top_->m_axis_tdata, top_->m_axis_tuser, top_->m_axis_tlast != 0};
    unsigned carrier = word.user & kCarrierMask;
    bool start = (word.user >> kStartBit) & 1;
    if (start) {
      if (open_ && protocol_errors_++ < 10)
        std::printf("ERROR: packet of carrier %u started inside another at cycle %llu\n", carrier,
                    static_cast<unsigned long long>(cycle_));
      open_ = true;
      open_carrier_ = carrier;
      received_[carrier].emplace_back();
      received_at_[carrier].push_back(samples_presented_);
    } else if (!open_ || carrier != open_carrier_) {
      if (protocol_errors_++ < 10)
        std::printf("ERROR: word %08x/%04x/%d of carrier %u outside its packet at cycle %llu\n", word.data, word.user,
                    word.last, carrier, static_cast<unsigned long long>(cycle_));
      return;
    }
    received_[carrier].back().push_back(word);
    last_taken_ = word.last;
    if (word.last) open_ = false;
    last_output_cycle_ = cycle_;
  }

  const Options& options_;
  std::unique_ptr<Vrdm_ra_top> top_;
  std::mt19937 random_;
  uint64_t cycle_ = 0;
  uint64_t last_output_cycle_ = 0;
  uint64_t samples_presented_ = 0;
  unsigned ready_phase_ = 0;
  uint64_t stall_until_ = 0;
  uint64_t last_sample_cycle_ = 0;
  bool sample_in_cycle_ = false;
  bool last_taken_ = false;
  std::map<unsigned, std::vector<Packet>> received_;
  std::map<unsigned, std::vector<uint64_t>> received_at_;  // samples presented when each packet began
  std::vector<std::map<unsigned, std::vector<Packet>>> epochs_;
  bool in_reset_ = false;
  unsigned reset_edges_ = 0;
  bool open_ = false;
  unsigned open_carrier_ = 0;
  bool hold_pending_ = false;
  uint32_t held_data_ = 0;
  uint32_t held_user_ = 0;
  bool held_last_ = false;
  unsigned protocol_errors_ = 0;
#ifdef RA_PROBE
  std::unique_ptr<Probe> done_;
  std::unique_ptr<Probe> frame_valid_;
  std::unique_ptr<Probe> frame_car_;
  std::map<unsigned, uint64_t> bounds_;
  std::vector<std::deque<uint64_t>> handed_;
  std::vector<uint64_t> longest_;
  std::vector<unsigned> frames_seen_;
  unsigned sic_errors_ = 0;
#endif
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
    if (const char* v = value("+apb=")) options.apb = v;
    if (const char* v = value("+spacing=")) options.spacing = std::atoi(v);
    if (const char* v = value("+ready=")) options.ready_percent = std::atoi(v);
    if (const char* v = value("+seed=")) options.seed = std::atoi(v);
    if (const char* v = value("+drain=")) options.drain_cycles = std::atoll(v);
    if (const char* v = value("+max_cycles=")) options.max_cycles = std::atoll(v);
    if (const char* v = value("+dump=")) options.dump = v;
    if (const char* v = value("+log=")) options.log = v;
    if (const char* v = value("+max_errors=")) options.max_errors = std::atoi(v);
    if (const char* v = value("+sink_drops=")) options.sink_drops = std::atoi(v) != 0;
    if (const char* v = value("+sic_bounds=")) options.sic_bounds = v;
    if (const char* v = value("+check=")) {
      for (uint32_t carrier : number_list(v)) options.check.push_back(carrier);
    }
  }
  return options;
}

std::string packet_words(const Packet& packet) {
  std::ostringstream text;
  for (const Word& word : packet) {
    char line[48];
    std::snprintf(line, sizeof(line), "  %08x/%04x/%d\n", word.data, word.user, word.last);
    text << line;
  }
  return text.str();
}

unsigned frame_of(const Packet& packet) { return packet.size() > 1 ? packet[1].data & 0xFFFF : 0xFFFFFFFF; }

// SCORING

class Scorer {
 public:
  explicit Scorer(const Options& options) : options_(options) { alive_.assign(kMaxAlternatives, true); }

  bool error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_++ < options_.max_errors) {
      va_list args;
      va_start(args, format);
      std::vprintf(format, args);
      va_end(args);
    }
    return false;
  }

  // Keeps the alternatives under which the observed value is the expected one.
  bool narrow(const std::vector<uint32_t>& expected, uint32_t seen) {
    if (expected.size() <= 1) return expected.empty() || expected[0] == seen;
    alternatives_ = std::max(alternatives_, expected.size());
    bool any = false;
    for (size_t a = 0; a < expected.size() && a < kMaxAlternatives; a++) {
      if (expected[a] != seen) alive_[a] = false;
      any = any || alive_[a];
    }
    return any;
  }

  // Every packet received by a sink that may have lost some at the pool: in order, each one
  // expected, and flagged exactly when an expected packet was skipped since the last one.
  void score_with_drops(unsigned carrier, const std::vector<Packet>& got, const std::vector<Packet>& expected) {
    size_t next = 0;
    for (size_t p = 0; p < got.size(); p++) {
      size_t match = next;
      while (match < expected.size() && !same_packet(got[p], expected[match], true)) match++;
      if (match == expected.size()) {
        error("ERROR: carrier %u packet %zu matches no expected packet after %zu:\n%s", carrier, p, next,
              packet_words(got[p]).c_str());
        return;
      }
      bool flagged = !got[p].empty() && (got[p][0].data & kDroppedFlag);
      if (flagged != (match > next))
        error("ERROR: carrier %u packet %zu has the dropped flag %d after %zu lost packets\n", carrier, p, flagged,
              match - next);
      next = match + 1;
    }
    lost_[carrier] = expected.size() - got.size();
    std::printf("carrier %u: %zu packets delivered of %zu, %zu dropped at the pool\n", carrier, got.size(),
                expected.size(), expected.size() - got.size());
  }

  // Packets of an epoch ended by a reset: a prefix of the expected packets, the last one
  // possibly cut.
  void score_prefix(unsigned carrier, unsigned epoch, const std::vector<Packet>& got,
                    const std::vector<Packet>& expected) {
    if (got.size() > expected.size()) {
      error("ERROR: carrier %u delivered %zu packets before reset %u, at most %zu expected\n", carrier, got.size(),
            epoch, expected.size());
      return;
    }
    for (size_t p = 0; p < got.size(); p++) {
      bool last = p + 1 == got.size();
      bool cut = last && got[p].size() < expected[p].size();
      size_t words = std::min(got[p].size(), expected[p].size());
      for (size_t w = 0; w < words; w++) {
        if (!same_word(got[p][w], expected[p][w]))
          error("ERROR: carrier %u packet %zu word %zu before reset %u: got %08x, expected %08x\n", carrier, p, w,
                epoch, got[p][w].data, expected[p][w].data);
      }
      if (!cut && got[p].size() != expected[p].size())
        error("ERROR: carrier %u packet %zu before reset %u has %zu words, expected %zu\n", carrier, p, epoch,
              got[p].size(), expected[p].size());
    }
    std::printf("carrier %u: %zu packets before reset %u, of at most %zu\n", carrier, got.size(), epoch,
                expected.size());
  }

  // Exact packets, except that a group may deliver only the first packets of its frame.
  void score(unsigned carrier, const std::vector<Packet>& got, const std::vector<Packet>& expected,
             const std::vector<Group>& groups) {
    std::vector<int> group_of(expected.size(), -1);
    for (size_t g = 0; g < groups.size(); g++)
      for (size_t index : groups[g].packets) group_of[index] = static_cast<int>(g);

    size_t p = 0;
    size_t e = 0;
    unsigned bad = 0;
    while (e < expected.size()) {
      int g = group_of[e];
      size_t length = 1;
      size_t take = 1;
      if (g >= 0) {
        const Group& group = groups[g];
        length = group.packets.size();
        unsigned frame = frame_of(expected[e]);
        take = 0;
        while (p + take < got.size() && take < length && frame_of(got[p + take]) == frame) take++;
        std::vector<uint32_t> counts(group.counts.begin(), group.counts.end());
        bool allowed = false;
        if (group.tied) {
          allowed = narrow(counts, static_cast<uint32_t>(take));
        } else {
          allowed = std::find(counts.begin(), counts.end(), take) != counts.end();
        }
        if (!allowed) error("ERROR: carrier %u delivered %zu packets of frame %u, not an allowed count\n", carrier, take, frame);
      } else if (p >= got.size()) {
        take = 0;
      }
      if (g < 0 && take == 0) {
        error("ERROR: carrier %u delivered %zu packets, expected %zu\n", carrier, got.size(), expected.size());
        return;
      }
      for (size_t k = 0; k < take; k++) {
        if (!same_packet(got[p + k], expected[e + k], false)) {
          bad++;
          const Packet& a = got[p + k];
          const Packet& b = expected[e + k];
          if (a.size() != b.size())
            error("ERROR: carrier %u packet %zu has %zu words, expected %zu\n", carrier, p + k, a.size(), b.size());
          for (size_t w = 0; w < std::min(a.size(), b.size()); w++) {
            if (!same_word(a[w], b[w]))
              error("ERROR: carrier %u packet %zu word %zu: got %08x/%04x/%d expected %08x/%04x/%d\n", carrier, p + k,
                    w, a[w].data, a[w].user, a[w].last, b[w].data, b[w].user, b[w].last);
          }
        }
      }
      p += take;
      e += length;
    }
    for (size_t extra = p; extra < got.size(); extra++) {
      error("ERROR: extra packet %zu of carrier %u:\n%s", extra, carrier, packet_words(got[extra]).c_str());
    }
    std::printf("carrier %u: %zu packets delivered of %zu, %u differ\n", carrier, got.size(), expected.size(), bad);
  }

  size_t lost(unsigned carrier) const {
    auto found = lost_.find(carrier);
    return found == lost_.end() ? 0 : found->second;
  }
  unsigned errors() const { return errors_; }
  void add(unsigned count) { errors_ += count; }
  size_t alternatives() const { return alternatives_; }
  bool any_alive() const {
    if (alternatives_ <= 1) return true;
    for (size_t a = 0; a < alternatives_; a++)
      if (alive_[a]) return true;
    return false;
  }
  std::string alive_list() const {
    std::string text;
    for (size_t a = 0; a < alternatives_; a++)
      if (alive_[a]) text += (text.empty() ? "" : ",") + std::to_string(a);
    return text;
  }

 private:
  const Options& options_;
  unsigned errors_ = 0;
  std::vector<bool> alive_;
  size_t alternatives_ = 1;
  std::map<unsigned, size_t> lost_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->commandArgs(argc, argv);
  Options options = parse(argc, argv);
  if (options.case_dir.empty()) {
    std::printf("ERROR: no +case= folder given\n");
    return 1;
  }
  if (options.spacing < 2) {
    std::printf("ERROR: a sample spacing below 2 cycles is not supported\n");
    return 1;
  }

  auto samples = read_samples(options.case_dir + "/samples.txt");
  auto accesses = read_accesses(options.case_dir + "/" + options.apb);
  auto stalls = read_stalls(options.case_dir + "/stall.txt");
  auto resets = read_resets(options.case_dir + "/resets.txt");
  if (samples.empty()) {
    std::printf("ERROR: no samples in %s\n", options.case_dir.c_str());
    return 1;
  }
  uint64_t waits = 0;
  for (const Access& access : accesses) waits += access.kind == 'P' || access.kind == 'C' ? access.timeout : 0;
  uint64_t watchdog = options.max_cycles != 0 ? options.max_cycles
                                              : 2 * (samples.size() * options.spacing + accesses.size() * 4) +
                                                    8 * options.drain_cycles + waits;

  Bench bench(options, context.get());
  bench.reset(16);
  Scorer scorer(options);

#ifdef RA_PROBE
  if (!options.sic_bounds.empty()) {
    std::map<unsigned, uint64_t> bounds;
    std::ifstream file(options.case_dir + "/" + options.sic_bounds);
    std::string line;
    while (std::getline(file, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      unsigned carrier = 0;
      uint64_t bound = 0;
      fields >> carrier >> bound;
      bounds[carrier] = bound;
    }
    if (bounds.empty() || !bench.attach_sic_monitor("TOP.rdm_ra_top", bounds)) return 1;
  }
#else
  if (!options.sic_bounds.empty()) {
    std::printf("ERROR: +sic_bounds needs the probe build\n");
    return 1;
  }
#endif

  std::ofstream log;
  if (!options.log.empty()) log.open(options.log);

  // One access of the program; sample is presented in its setup cycle when given.
  auto run_access = [&](const Access& access, const Sample* sample) -> bool {
    switch (access.kind) {
      case 'I':
        bench.tick();
        if (bench.irq() != (access.data != 0))
          scorer.error("ERROR: irq %d before sample %llu, expected %u\n", bench.irq(),
                       static_cast<unsigned long long>(access.before_sample), access.data);
        return true;
      case 'C':
        for (uint64_t n = 0; n < access.timeout; n++) bench.tick();
        return true;
      case 'P':
      case 'T':
        scorer.error("ERROR: a wait on %s outside the stimulus\n", access.name.c_str());
        return true;
      case 'S': {
        uint32_t sum = 0;
        for (uint32_t addr : access.addrs) {
          Access read = access;
          read.kind = 'R';
          read.write = false;
          read.addr = addr;
          uint32_t data = 0;
          bool error = false;
          if (!bench.apb(read, data, error)) return false;
          if (error) scorer.error("ERROR: APB read 0x%04x refused\n", addr);
          sum += data;
        }
        if (sum != access.data)
          scorer.error("ERROR: registers %zu read before sample %llu add up to %u, expected %u\n", access.addrs.size(),
                       static_cast<unsigned long long>(access.before_sample), sum, access.data);
        return true;
      }
      default:
        break;
    }
    uint32_t data = 0;
    bool error = false;
    if (!bench.apb(access, data, error, sample, access.kind == 'X' ? access.sample_cycle : 0)) return false;
    if (access.kind == 'X' && bench.ready_phase() != access.ready_cycle)
      scorer.error("ERROR: APB W 0x%04x before sample %llu: PREADY in cycle %u of the access, expected %u\n",
                   access.addr, static_cast<unsigned long long>(access.before_sample), bench.ready_phase(),
                   access.ready_cycle);
    if (log.is_open())
      log << access.before_sample << " " << access.kind << " " << access.addr << " "
          << (access.write ? access.data : data) << " " << error << " " << bench.irq() << "\n";
    if (access.expect_error >= 0 && static_cast<int>(error) != access.expect_error)
      scorer.error("ERROR: APB %c 0x%04x before sample %llu: PSLVERR %d, expected %d\n", access.write ? 'W' : 'R',
                   access.addr, static_cast<unsigned long long>(access.before_sample), error, access.expect_error);
    if (access.write || error) return true;
    if (access.kind == 'R' && !scorer.narrow(access.values, data)) {
      std::string text;
      for (uint32_t value : access.values) {
        char word[16];
        std::snprintf(word, sizeof(word), "%s0x%08x", text.empty() ? "" : " or ", value);
        text += word;
      }
      scorer.error("ERROR: APB read 0x%04x before sample %llu gave 0x%08x, expected %s%s\n", access.addr,
                   static_cast<unsigned long long>(access.before_sample), data, text.c_str(),
                   access.values.size() > 1 ? " (of the alternatives still open)" : "");
    }
    if (access.kind == 'B' || access.kind == 'D') {
      size_t received = bench.received()[access.carrier].size();
      uint64_t expected = access.kind == 'B' ? received : access.data - received;
      if (data != expected)
        scorer.error("ERROR: APB read 0x%04x gave %u, expected %llu from the %zu packets received on carrier %u\n",
                     access.addr, data, static_cast<unsigned long long>(expected), received, access.carrier);
    }
    return true;
  };

  // TRIGGERS
  // A P access arms a trigger on a signal of the design. The accesses listed after it for the
  // same sample wait for the signal while the samples keep coming, and run in the cycle after
  // it reaches its value.
#ifdef RA_PROBE
  std::unique_ptr<Probe> trigger;
#endif
  Access armed{};
  std::vector<Access> waiting;
  uint64_t trigger_deadline = 0;
  auto arm = [&](const Access& access) -> bool {
#ifdef RA_PROBE
    trigger = std::make_unique<Probe>(access.name);
    if (!trigger->valid()) {
      scorer.error("ERROR: no signal %s\n", access.name.c_str());
      trigger.reset();
      return false;
    }
    armed = access;
    trigger_deadline = bench.cycle() + access.timeout;
    return true;
#else
    scorer.error("ERROR: the case waits on %s, which needs the probe build\n", access.name.c_str());
    return false;
#endif
  };
  auto poll = [&]() -> bool {
#ifdef RA_PROBE
    if (!trigger) return true;
    bool fired = trigger->value() == armed.data;
    if (!fired && bench.cycle() < trigger_deadline) return true;
    if (!fired)
      scorer.error("ERROR: %s did not reach %u within %llu cycles of sample %llu\n", armed.name.c_str(), armed.data,
                   static_cast<unsigned long long>(armed.timeout),
                   static_cast<unsigned long long>(armed.before_sample));
    trigger.reset();
    std::vector<Access> ready;
    ready.swap(waiting);
    for (const Access& access : ready) {
      if (!run_access(access, nullptr)) return false;
    }
#endif
    return true;
  };

  // TIMED GROUPS
  // A T access opens a group of the accesses listed after it for the same sample, up to the
  // next T access. The group's first access phase starts `offset` cycles after the cycle in
  // which the reference reaches its value for the given occurrence after arming. The
  // references irq, sample (a sample presented) and last_taken (the sink takes the last word
  // of a packet) are port events, and any other name is a signal of the probe build. A group
  // may have to start before its reference, so a forked copy of the bench runs on alone as a
  // scout to find the reference's cycle, and the run then checks that the reference came in
  // that cycle. Groups run one at a time, each armed when the one before it ends.
  struct TimedGroup {
    Access mark;
    std::vector<Access> accesses;
  };
  std::deque<TimedGroup> timed;
  bool scouting = false;
  int scout_fd = -1;
  bool timed_armed = false;
  bool timed_previous = false;
  unsigned timed_count = 0;
  uint64_t timed_start = 0;
  uint64_t timed_event = 0;
  uint64_t timed_seen = UINT64_MAX;
  uint64_t timed_deadline = 0;
#ifdef RA_PROBE
  std::unique_ptr<Probe> timed_probe;
#endif
  auto port_reference = [](const std::string& name) {
    return name == "irq" || name == "sample" || name == "last_taken";
  };
  auto reference = [&](const Access& mark, uint64_t& at) -> bool {
    at = bench.cycle() - 1;
    if (mark.name == "sample") return bench.sample_in_last_cycle() == (mark.data != 0);
    if (mark.name == "last_taken") return bench.last_taken_in_last_cycle() == (mark.data != 0);
    at = bench.cycle();
    if (mark.name == "irq") return bench.irq() == (mark.data != 0);
#ifdef RA_PROBE
    return timed_probe && timed_probe->value() == mark.data;
#else
    return false;
#endif
  };
  auto report = [&](uint64_t at) {
    ssize_t written = write(scout_fd, &at, sizeof(at));
    _exit(written == sizeof(at) ? 0 : 1);
  };
  bench.after_tick = [&]() {
    if (!timed_armed || timed.empty()) return;
    uint64_t at = 0;
    bool level = reference(timed.front().mark, at);
    bool reached = level && !timed_previous;
    timed_previous = level;
    if (reached && ++timed_count == timed.front().mark.occurrence) {
      if (scouting) report(at);
      timed_seen = at;
    }
    if (scouting && bench.cycle() > timed_deadline) report(UINT64_MAX);
  };

  // Arms the first queued group; a group that cannot be armed is left out with an error.
  std::function<bool()> arm_timed = [&]() -> bool {
    while (!timed.empty()) {
      const Access& mark = timed.front().mark;
      bool ok = true;
#ifdef RA_PROBE
      timed_probe.reset();
      if (!port_reference(mark.name)) {
        timed_probe = std::make_unique<Probe>(mark.name);
        if (!timed_probe->valid()) ok = scorer.error("ERROR: no signal %s\n", mark.name.c_str());
      }
#else
      if (!port_reference(mark.name))
        ok = scorer.error("ERROR: the case waits on %s, which needs the probe build\n", mark.name.c_str());
#endif
      if (ok) {
        uint64_t at = 0;
        timed_previous = reference(mark, at);
        timed_count = 0;
        timed_seen = UINT64_MAX;
        timed_deadline = bench.cycle() + mark.timeout;
        timed_armed = true;
        std::fflush(stdout);
        int fds[2];
        if (pipe(fds) != 0) return scorer.error("ERROR: no pipe for the scout\n");
        pid_t pid = fork();
        if (pid < 0) return scorer.error("ERROR: the scout could not be started\n");
        if (pid == 0) {
          close(fds[0]);
          scout_fd = fds[1];
          scouting = true;
          int null = open("/dev/null", O_WRONLY);
          if (null >= 0) dup2(null, STDOUT_FILENO);
          return true;
        }
        close(fds[1]);
        uint64_t event = UINT64_MAX;
        ssize_t got = read(fds[0], &event, sizeof(event));
        close(fds[0]);
        waitpid(pid, nullptr, 0);
        int64_t start = static_cast<int64_t>(event) + mark.offset - 1;
        if (got != sizeof(event) || event == UINT64_MAX) {
          ok = scorer.error("ERROR: %s did not reach %u %u times within %llu cycles of sample %llu\n",
                            mark.name.c_str(), mark.data, mark.occurrence,
                            static_cast<unsigned long long>(mark.timeout),
                            static_cast<unsigned long long>(mark.before_sample));
        } else if (start < static_cast<int64_t>(bench.cycle())) {
          ok = scorer.error("ERROR: the group on %s of sample %llu would start in cycle %lld, before it was armed\n",
                            mark.name.c_str(), static_cast<unsigned long long>(mark.before_sample),
                            static_cast<long long>(start));
        } else {
          timed_event = event;
          timed_start = static_cast<uint64_t>(start);
          return true;
        }
      }
      timed_armed = false;
      timed.pop_front();
    }
    return true;
  };

  // Runs the armed group when its cycle has come; a sample due in that cycle is presented in
  // the setup phase of its first access.
  auto timed_poll = [&](const Sample* due, bool& consumed) -> bool {
    consumed = false;
    while (!scouting && timed_armed && !timed.empty() && bench.cycle() >= timed_start) {
      TimedGroup group = timed.front();
      const Access& mark = group.mark;
      if (bench.cycle() > timed_start) {
        scorer.error("ERROR: the group on %s of sample %llu was due in cycle %llu and came in cycle %llu\n",
                     mark.name.c_str(), static_cast<unsigned long long>(mark.before_sample),
                     static_cast<unsigned long long>(timed_start), static_cast<unsigned long long>(bench.cycle()));
      } else {
        for (size_t n = 0; n < group.accesses.size(); n++) {
          const Access& access = group.accesses[n];
          bool bus = access.kind == 'W' || access.kind == 'R' || access.kind == 'L';
          const Sample* with = n == 0 && bus && due ? due : nullptr;
          consumed = consumed || with != nullptr;
          if (!run_access(access, with)) return false;
        }
        if (bench.cycle() <= timed_event || timed_seen != timed_event)
          scorer.error("ERROR: %s reached %u in cycle %lld of the run, the scout saw cycle %llu\n", mark.name.c_str(),
                       mark.data, timed_seen == UINT64_MAX ? -1LL : static_cast<long long>(timed_seen),
                       static_cast<unsigned long long>(timed_event));
      }
      timed_armed = false;
      timed.pop_front();
      if (!arm_timed()) return false;
    }
    return true;
  };

  // STIMULUS
  size_t next_access = 0;
  size_t next_stall = 0;
  size_t next_reset = 0;
  std::vector<Stall> releases;
  uint64_t next_sample_cycle = 0;
  bool timed_out = false;
  for (size_t k = 0; k < samples.size(); k++) {
    bool presented = false;
    if (next_reset < resets.size() && resets[next_reset].before_sample <= k) {
      bench.reset(static_cast<unsigned>(resets[next_reset++].cycles));
      if (next_access < accesses.size() && accesses[next_access].before_sample <= k &&
          (accesses[next_access].kind == 'W' || accesses[next_access].kind == 'R' ||
           accesses[next_access].kind == 'L')) {
        if (!run_access(accesses[next_access++], &samples[k])) return 1;
      } else {
        bench.present_sample(samples[k]);
      }
      presented = true;
      next_sample_cycle = bench.cycle() + options.spacing;
    }
    while (next_access < accesses.size() && accesses[next_access].before_sample <= k) {
      const Access& access = accesses[next_access++];
      if (access.kind == 'T') {
        TimedGroup group{access, {}};
        while (next_access < accesses.size() && accesses[next_access].before_sample == access.before_sample &&
               accesses[next_access].kind != 'T')
          group.accesses.push_back(accesses[next_access++]);
        timed.push_back(group);
        if (timed.size() == 1 && !scouting && !arm_timed()) return 1;
        continue;
      }
      if (access.kind == 'P') {
        if (!arm(access)) return 1;
        while (next_access < accesses.size() && accesses[next_access].before_sample == access.before_sample)
          waiting.push_back(accesses[next_access++]);
        continue;
      }
      if (access.kind == 'X') {
        if (presented || access.before_sample != k) {
          scorer.error("ERROR: the write before sample %llu cannot present its sample\n",
                       static_cast<unsigned long long>(access.before_sample));
          continue;
        }
        if (!run_access(access, &samples[k])) return 1;
        presented = true;
        next_sample_cycle = bench.last_sample_cycle() + options.spacing;
        continue;
      }
      if (!run_access(access, nullptr)) return 1;
    }
    if (presented) continue;
    bool consumed = false;
    while (!consumed && bench.cycle() < next_sample_cycle) {
      bench.tick();
      if (!poll()) return 1;
      if (!timed_poll(bench.cycle() >= next_sample_cycle ? &samples[k] : nullptr, consumed)) return 1;
    }
    if (!consumed && !timed_poll(&samples[k], consumed)) return 1;
    while (next_stall < stalls.size() && stalls[next_stall].from_sample <= k) {
      const Stall& stall = stalls[next_stall++];
      if (stall.until_sample > k) {
        bench.stall_forever();
        releases.push_back(stall);
      } else {
        bench.stall(stall.cycles);
      }
    }
    for (auto release = releases.begin(); release != releases.end();) {
      if (release->until_sample <= k) {
        bench.release(release->cycles);
        release = releases.erase(release);
      } else {
        ++release;
      }
    }
    if (consumed) {
      next_sample_cycle = bench.last_sample_cycle() + options.spacing;
    } else {
      bench.present_sample(samples[k]);
      if (!poll()) return 1;
      next_sample_cycle = bench.cycle() - 1 + options.spacing;
      if (!timed_poll(nullptr, consumed)) return 1;
    }
    if (bench.cycle() > watchdog) {
      timed_out = true;
      break;
    }
  }

  // DRAIN
  // Frames still in SIC after the last sample keep delivering, so the bench waits until the
  // output has been quiet for the drain time, within the watchdog.
#ifdef RA_PROBE
  if (trigger)
    scorer.error("ERROR: %s never reached %u, so %zu accesses did not run\n", armed.name.c_str(), armed.data,
                 waiting.size());
#endif
  for (const Stall& release : releases) bench.release(release.cycles);
  uint64_t drain_start = std::max(bench.cycle(), bench.stall_end());
  while (!timed_out && bench.cycle() < drain_start) {
    bench.tick();
    if (bench.cycle() > watchdog) timed_out = true;
  }
  while (!timed_out &&
         (bench.packet_open() || bench.cycle() - std::max(bench.last_output_cycle(), drain_start) < options.drain_cycles)) {
    bench.tick();
    if (!poll()) return 1;
    bool consumed = false;
    if (!timed_poll(nullptr, consumed)) return 1;
    if (bench.cycle() > watchdog) timed_out = true;
  }
  if (scouting) report(UINT64_MAX);
  if (!timed.empty())
    scorer.error("ERROR: %zu timed groups did not run, the first on %s of sample %llu\n", timed.size(),
                 timed.front().mark.name.c_str(), static_cast<unsigned long long>(timed.front().mark.before_sample));
  if (timed_out) scorer.error("ERROR: watchdog after %llu cycles\n", static_cast<unsigned long long>(bench.cycle()));

  // COMPARE
  // Packets are scored before the closing accesses, which read the counts of packets lost at
  // the pool.
  if (!options.dump.empty()) {
    std::ofstream dump(options.dump);
    for (auto& [carrier, packets] : bench.received()) {
      for (size_t p = 0; p < packets.size(); p++) {
        dump << "# carrier " << carrier << " after sample " << bench.received_at()[carrier][p] << "\n";
        for (const Word& word : packets[p]) dump << word.data << " " << word.user << " " << word.last << "\n";
        dump << "\n";
      }
    }
  }

  auto checked = [&](unsigned carrier) {
    return options.check.empty() ||
           std::find(options.check.begin(), options.check.end(), carrier) != options.check.end();
  };
  for (size_t epoch = 0; epoch < bench.epochs().size(); epoch++) {
    for (unsigned carrier = 0; carrier < kMaxCarriers; carrier++) {
      if (!checked(carrier)) continue;
      bool found = false;
      auto expected = read_expected(
          options.case_dir + "/expected_" + std::to_string(carrier) + "_e" + std::to_string(epoch) + ".txt", found);
      auto& got = bench.epochs()[epoch][carrier];
      if (!found) {
        if (!got.empty()) scorer.error("ERROR: carrier %u delivered %zu packets before reset %zu, none expected\n",
                                       carrier, got.size(), epoch);
        continue;
      }
      scorer.score_prefix(carrier, static_cast<unsigned>(epoch), got, expected);
    }
  }

  unsigned carriers_checked = 0;
  for (unsigned carrier = 0; carrier < 64; carrier++) {
    bool found = false;
    std::vector<Group> groups;
    auto expected = read_expected(options.case_dir + "/expected_" + std::to_string(carrier) + ".txt", found, &groups);
    auto& got = bench.received()[carrier];
    if (!checked(carrier)) continue;
    if (!found) {
      if (!got.empty()) scorer.error("ERROR: carrier %u delivered %zu packets, none expected\n", carrier, got.size());
      continue;
    }
    if (carrier >= kMaxCarriers) {
      scorer.error("ERROR: expected packets on carrier %u, which no build has\n", carrier);
      continue;
    }
    carriers_checked++;
    if (options.sink_drops) {
      scorer.score_with_drops(carrier, got, expected);
    } else {
      scorer.score(carrier, got, expected, groups);
    }
  }

  // CLOSING ACCESSES
  // Accesses listed at or after the last sample run once the output has drained, so that the
  // counters they read hold every frame of the case.
  while (!timed_out && next_access < accesses.size()) {
    if (!run_access(accesses[next_access++], nullptr)) return 1;
  }

  scorer.add(bench.protocol_errors());
#ifdef RA_PROBE
  if (!options.sic_bounds.empty()) scorer.add(bench.sic_report());
#endif
  if (scorer.alternatives() > 1) {
    if (!scorer.any_alive()) scorer.error("ERROR: no alternative of the case agrees with every observation\n");
    std::printf("alternatives agreeing: %s of %zu\n", scorer.alive_list().c_str(), scorer.alternatives());
  }

  std::printf("%u carriers compared, %llu cycles\n", carriers_checked, static_cast<unsigned long long>(bench.cycle()));
  if (carriers_checked == 0) scorer.error("ERROR: the case has no expected carrier\n");
  if (scorer.errors() == 0) {
    std::printf("TEST PASSED\n");
    return 0;
  }
  std::printf("TEST FAILED with %u errors\n", scorer.errors());
  return 1;
}
