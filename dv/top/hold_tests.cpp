#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "top_tests.h"

namespace top {

namespace {

constexpr int kBumpedContext = 1;
constexpr uint32_t kBumpedSlot = 803;
constexpr int kHeldWrites = 12;
constexpr uint32_t kResetRate = 16;
constexpr uint64_t kPhaseLimit = 60000;

// Switches a slot of another context between two versions. Before every switch the ports
// read the whole surface under the current version, and the contents are rewritten once no
// quad of the slot is left. From the third commit on each write names the version that was
// current before the last one, whose lines are resident, so it aliases and must be held.
class VersionSwitcher {
 public:
  VersionSwitcher(TopEnv& env, const Surface& surface, const std::vector<int>& ports)
      : env_(env), surface_(surface), ports_(ports) {
    address_ = reg::slot(static_cast<int>(surface.slot), kWordVersion);
    first_ = surface.descriptor.version;
    previous_b_ = env.on_b;
    env.on_b = [this](const AxilOp& op, uint64_t clock) {
      if (previous_b_) previous_b_(op, clock);
      if (op.write && op.addr == address_ && phase_ == kWriting && !b_seen_) {
        b_seen_ = true;
        b_clock_ = clock;
      }
    };
  }

  ~VersionSwitcher() { env_.on_b = previous_b_; }

  // one clock, true once every write has been answered
  bool advance() {
    if (phase_ == kDone) return true;
    if (env_.now() - phase_start_ > kPhaseLimit && phase_ != kStart) {
      env_.fail("slot " + std::to_string(surface_.slot) + ": one step of the version switches took over " +
                std::to_string(kPhaseLimit) + " clocks");
      return false;
    }
    if (phase_ == kStart) {
      write(true);
    } else if (phase_ == kReading) {
      if (std::any_of(ports_.begin(), ports_.end(), [this](int k) { return env_.port[k].busy(); })) return false;
      env_.fill_random(surface_);
      surface_.descriptor.version = surface_.descriptor.version == first_ ? (first_ + 1) & 0xFF : first_;
      write(false);
    } else {
      follow_write();
    }
    return phase_ == kDone;
  }

  struct Write {
    uint32_t version = 0;
    uint64_t w_clock = 0;
    uint64_t b_clock = 0;
    uint64_t returned = 0;
    bool flagged = false;
    bool must_hold = false;

    uint64_t clocks() const { return b_clock - w_clock; }
    bool held() const { return clocks() > kUnheldLimit; }
    uint64_t allowance() const { return kHoldBound + returned + kHoldSlack; }
  };

  const std::vector<Write>& writes() const { return writes_; }

 private:
  enum Phase { kStart, kWriting, kReading, kDone };

  void write(bool all_words) {
    env_.queue_commit(surface_.slot, surface_.descriptor, all_words);
    current_ = Write();
    current_.version = surface_.descriptor.version;
    w_seen_ = false;
    b_seen_ = false;
    phase_ = kWriting;
    phase_start_ = env_.now();
  }

  void follow_write() {
    // the driver can offer and complete W in the clock it takes the write from its queue
    if (!w_seen_ && env_.axil.write_busy && env_.axil.write_op.addr == address_ && env_.axil.w_done) {
      w_seen_ = true;
      current_.w_clock = env_.now() - 1;

      // Lines of the version written two commits ago were read while it was current, and a
      // pass of the scrubber that could remove them starts no earlier than the last B response.
      uint64_t pass = (kSweepSteps / kResetRate - 1) * 256;
      current_.must_hold = writes_.size() >= 2 && current_.w_clock - writes_.back().b_clock < pass;
      for (int k = 0; k < kPorts; k++) {
        open_[k] = !env_.port[k].inflight.empty();
        marks_[k] = open_[k] ? env_.port[k].inflight.back().serial : 0;
      }
    }
    if (!w_seen_) return;

    // quads accepted before the W transfer, answered only once their misses have returned
    for (int k = 0; k < kPorts; k++) {
      const auto& inflight = env_.port[k].inflight;
      if (open_[k] && (inflight.empty() || inflight.front().serial > marks_[k])) {
        open_[k] = false;
        current_.returned = std::max(current_.returned, env_.now() - 1 - current_.w_clock);
      }
    }

    if (!b_seen_ && !polling_) {
      polling_ = true;
      env_.queue_read(reg::kStatus, true, [this](uint32_t, uint32_t value) {
        polling_ = false;
        if (phase_ == kWriting && !b_seen_ && ((value >> 1) & 1)) current_.flagged = true;
      });
    }
    if (!b_seen_ || env_.axil.write_busy || !env_.axil.writes.empty()) return;

    current_.b_clock = b_clock_;
    writes_.push_back(current_);
    if (writes_.size() >= 2 + kHeldWrites) {
      phase_ = kDone;
      return;
    }
    for (int k : ports_) read_all(env_, surface_, k);
    phase_ = kReading;
    phase_start_ = env_.now();
  }

  TopEnv& env_;
  Surface surface_;
  std::vector<int> ports_;
  uint32_t address_ = 0;
  uint32_t first_ = 0;
  std::function<void(const AxilOp&, uint64_t)> previous_b_;

  Phase phase_ = kStart;
  uint64_t phase_start_ = 0;
  Write current_;
  bool w_seen_ = false;
  bool b_seen_ = false;
  uint64_t b_clock_ = 0;
  bool polling_ = false;
  bool open_[kPorts] = {};
  uint64_t marks_[kPorts] = {};
  std::vector<Write> writes_;
};

}  // namespace

// compositor isolation while another context's version writes are held

bool test_held_isolation(TopEnv& env, const Options& options, std::string* why) {
  Surface bumped = env.make_surface(kBumpedSlot, 2, 64, 32, kBumpedContext);
  VersionSwitcher switcher(env, bumped, {1, 2, 3, 4});
  std::string isolation_why;
  compare_isolation(env, options, "held writes", [&switcher] { return switcher.advance(); }, &isolation_why);

  std::string hold_why;
  const auto& writes = switcher.writes();
  std::vector<uint64_t> held;
  uint64_t longest = 0;
  uint64_t longest_allowance = 0;
  for (size_t i = 0; i < writes.size(); i++) {
    const auto& write = writes[i];
    std::string label = "write " + std::to_string(i + 1) + " of version " + std::to_string(write.version);
    if (write.held()) {
      held.push_back(write.clocks());
      if (write.clocks() > longest) {
        longest = write.clocks();
        longest_allowance = write.allowance();
      }
      expect(write.flagged, label + ": held without STATUS.COMMIT_HELD read as 1", &hold_why);
      expect(write.clocks() <= write.allowance(),
             label + ": held " + std::to_string(write.clocks()) + " clocks, bound " +
                 std::to_string(write.allowance()),
             &hold_why);
    } else if (write.must_hold) {
      expect(false,
             label + ": aliasing write answered " + std::to_string(write.clocks()) + " clocks after its W transfer",
             &hold_why);
    }
  }
  uint64_t held_clocks = 0;
  for (uint64_t clocks : held) held_clocks += clocks;
  std::printf("%zu version writes of slot %u, %zu held for %llu clocks in all, hold p50 %llu, longest %llu clocks "
              "(bound with miss return %llu)\n",
              writes.size(), kBumpedSlot, held.size(), static_cast<unsigned long long>(held_clocks),
              static_cast<unsigned long long>(percentile(held, 0.5)), static_cast<unsigned long long>(longest),
              static_cast<unsigned long long>(longest_allowance));
  if (!env.ok()) return settle(env, why);
  expect(writes.size() == 2 + kHeldWrites, "the version switches did not finish", &hold_why);
  expect(!held.empty(), "no version write was held", &hold_why);

  // faults of the holds first, as they make the isolation figures meaningless
  *why = hold_why;
  if (!isolation_why.empty()) *why += (why->empty() ? "" : ", and ") + isolation_why;
  return why->empty();
}

}  // namespace top
