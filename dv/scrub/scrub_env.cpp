#include "scrub_env.h"

#include <algorithm>
#include <cstdio>

namespace scrub {

namespace {

using wide_port::field;
using wide_port::set_field;

std::string describe(uint32_t slot, uint32_t version) {
  return "slot " + std::to_string(slot) + " version " + std::to_string(version);
}

}  // namespace

ScrubEnv::ScrubEnv(uint32_t seed, const Knobs& settings) : bench(seed), knobs(settings) {
  history_.resize(kSlots);
  shadow_.assign(kSlots, kNoVersion);
  l1_view_.assign(kL1s, std::vector<uint32_t>(kSlots, kNoVersion));
  committed_at_.assign(kSlots, 0);
  l1_lines_.assign(kL1s, std::vector<Line>(kL1Lines));
  l2_lines_.assign(kSlices, std::vector<Line>(kL2Lines));
  meta_lines_.assign(kSlices, std::vector<Line>(kMetaLines));
  misses_.resize(kL1s);
  sweep_read_.resize(kL1s);
  sweep_answer_.resize(kL1s);
  l1_swept_.assign(kL1s, std::vector<uint64_t>(kL1Lines, 0));
  slice_ready_.assign(kSlices, false);
  slice_valid_before_.assign(kSlices, false);
  slice_taken_.assign(kSlices, false);
  pass_count_.assign(kSlices, 0);
  pass_seen_.resize(kSlices);
  previous_index_.assign(kSlices, 0);
  reset_models(0);
}

void ScrubEnv::fail(const std::string& what) {
  if (error.empty()) error = "clock " + std::to_string(now()) + ": " + what;
}

// lifecycle

bool ScrubEnv::start(int reset_clocks) {
  begin_reset();
  for (int i = 0; i < reset_clocks; i++) step();
  release();
  return wait_init();
}

void ScrubEnv::begin_reset() {
  in_reset_ = true;
  reset_edges_ = 0;
  enable_ = false;
  init_seen_ = false;
}

void ScrubEnv::release() {
  in_reset_ = false;
  release_clock_ = now();
  reset_models(now());
}

bool ScrubEnv::wait_init() {
  return run_until([this] { return enable_; }, kInitLimit + 8, "record clearing walk");
}

void ScrubEnv::reset_models(uint64_t clock) {
  reset_clock_ = clock;
  for (auto& slot : history_) {
    slot.spans.clear();
    slot.released = 0;
  }
  std::fill(shadow_.begin(), shadow_.end(), kNoVersion);
  for (auto& view : l1_view_) std::fill(view.begin(), view.end(), kNoVersion);
  std::fill(committed_at_.begin(), committed_at_.end(), clock);
  for (auto& lines : l1_lines_) std::fill(lines.begin(), lines.end(), Line());
  for (auto& lines : l2_lines_) std::fill(lines.begin(), lines.end(), Line());
  for (auto& lines : meta_lines_) std::fill(lines.begin(), lines.end(), Line());
  for (auto& list : misses_) list.clear();
  for (auto& read : sweep_read_) read = SweepRead();
  for (auto& read : sweep_answer_) read = SweepRead();
  for (auto& lines : l1_swept_) std::fill(lines.begin(), lines.end(), clock);
  expected_.clear();
  steps_.clear();
  invalidate_now_.clear();
  pending_ = false;
  held_ = false;
  commit_stage_ = -1;
  done_now_ = false;
  std::fill(slice_valid_before_.begin(), slice_valid_before_.end(), false);
  std::fill(slice_taken_.begin(), slice_taken_.end(), false);
  std::fill(pass_count_.begin(), pass_count_.end(), 0);
  for (auto& seen : pass_seen_) seen.reset();
  index_open_ = false;
  passes_.clear();
  pass_open_ = false;
  coverage_due_ = false;
  last_pass_end_ = clock;
  offers_.clear();
  last_held_clock_ = 0;
}

void ScrubEnv::step() {
  uint64_t clock = now();
  drive();
  bench.settle();
  observe(clock);
  if (!bench.tick()) fail("assertion failed in a bound checker");
  if (in_reset_) {
    reset_edges_++;
    return;
  }
  update(clock);
}

void ScrubEnv::run(uint64_t clocks) {
  for (uint64_t i = 0; i < clocks && ok(); i++) step();
}

bool ScrubEnv::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t begin = now();
  while (ok()) {
    if (done()) return true;
    if (now() - begin > limit) {
      fail(what + " not finished within " + std::to_string(limit) + " clocks");
      return false;
    }
    step();
  }
  return false;
}

// inputs

void ScrubEnv::drive() {
  Vdut* d = dut();
  d->rst_n = in_reset_ ? 0 : 1;
  d->enable = enable_ ? 1 : 0;
  set_field(d->cfg_scrub_rate, 0, 9, knobs.rate);

  bool active = !in_reset_;
  d->pending_valid = active && pending_;
  set_field(d->pending_slot, 0, kSlotBits, pending_ ? pending_slot_ : bench.below(kSlots));
  set_field(d->pending_version, 0, kVersionBits, pending_ ? pending_version_ : bench.word() & kVersionMask);
  done_now_ = active && commit_stage_ >= 0 && clock_is_done();
  d->commit_done = done_now_;
  set_field(d->commit_slot, 0, kSlotBits, done_now_ ? commit_slot_ : bench.below(kSlots));
  set_field(d->commit_version, 0, kVersionBits, done_now_ ? commit_version_ : bench.word() & kVersionMask);

  for (int k = 0; k < kL1s; k++) {
    uint32_t pending_bits = 0;
    for (const Miss& miss : misses_[k]) pending_bits |= 1u << miss.epoch;
    set_field(d->epoch_pending, 2 * k, 2, active ? pending_bits : 0);

    const SweepRead& answer = sweep_answer_[k];
    bool valid = active && answer.valid;
    set_field(d->s_l1_sweep_rsp_valid, k, 1, valid);
    set_field(d->s_l1_sweep_rsp_tag_valid, k, 1, valid ? answer.state.valid : bench.below(2));
    set_field(d->s_l1_sweep_rsp_slot, kSlotBits * k, kSlotBits, valid ? answer.state.slot : bench.below(kSlots));
    set_field(d->s_l1_sweep_rsp_version, kVersionBits * k, kVersionBits,
        valid ? answer.state.version : bench.word() & kVersionMask);
  }

  for (int p = 0; p < kSlices; p++) {
    slice_ready_[p] = active && bench.chance(knobs.ready_rate);
    set_field(d->s_slice_sweep_ready, p, 1, slice_ready_[p]);
  }
}

bool ScrubEnv::clock_is_done() const { return now() == commit_read_ + 5; }

// outputs

void ScrubEnv::check_quiet() {
  Vdut* d = dut();
  if (field(d->m_l1_sweep_valid, 0, kL1s) || field(d->m_l1_inv_valid, 0, kL1s) ||
      field(d->m_slice_sweep_valid, 0, kSlices)) {
    fail(in_reset_ ? "a sweep or invalidate valid is high in reset" : "a sweep or invalidate valid is high before enable");
  }
}

void ScrubEnv::observe(uint64_t clock) {
  Vdut* d = dut();
  if (in_reset_) {
    if (reset_edges_ > 0) check_quiet();
    return;
  }
  if (!enable_) {
    check_quiet();
    if (d->init_done && !init_seen_) {
      init_seen_ = true;
      std::printf("record clearing walk %llu clocks\n", static_cast<unsigned long long>(clock - release_clock_));
    }
    if (!init_seen_ && clock - release_clock_ > kInitLimit) fail("init_done not raised within 2048 clocks");
    return;
  }

  // descriptor table: the commit read issues in the first clock the hold is low
  bool hold = d->commit_hold;
  if (pending_ && hold) {
    if (!held_) {
      held_ = true;
      held_since_ = clock;
      returned_before_hold_ = clock;
      for (const auto& list : misses_) {
        for (const Miss& miss : list) returned_before_hold_ = std::max(returned_before_hold_, miss.returns);
      }
    }
    last_held_clock_ = clock;
  }
  if (pending_ && !hold) on_commit_read(clock);
  if (pending_ && !pending_may_hold_ && clock - pending_since_ >= kCheckLimit) {
    fail("write of " + describe(pending_slot_, pending_version_) + " held although it cannot alias (current " +
         std::to_string(current(pending_slot_)) + ")");
  }
  if (pass_open_ && !(pending_ && hold)) current_pass_.held_throughout = false;
  epoch_ = d->epoch & 1;

  observe_l1(clock);
  observe_slices(clock);
}

void ScrubEnv::on_commit_read(uint64_t clock) {
  uint32_t slot = pending_slot_;
  uint32_t version = pending_version_;
  uint32_t now_current = current(slot);
  std::string what = "write of " + describe(slot, version);

  // no resident line may carry the version about to be committed
  if (version != now_current) {
    for (int k = 0; k < kL1s; k++) {
      for (int i = 0; i < kL1Lines; i++) {
        const Line& line = l1_lines_[k][i];
        if (line.valid && line.slot == slot && line.version == version) {
          fail(what + " committed while L1 " + std::to_string(k) + " line " + std::to_string(i) + " holds that version");
          return;
        }
      }
    }
    for (int p = 0; p < kSlices; p++) {
      for (const auto* lines : {&l2_lines_[p], &meta_lines_[p]}) {
        for (const Line& line : *lines) {
          if (line.valid && line.slot == slot && line.version == version) {
            fail(what + " committed while slice " + std::to_string(p) + " holds that version");
            return;
          }
        }
      }
    }
  }

  if (pending_must_hold_ && !held_) {
    fail(what + " committed without a hold although it aliases (current " + std::to_string(now_current) + ")");
    return;
  }
  bool real_hold = held_ && clock - held_since_ > kCheckLimit;
  if (pending_must_hold_ || real_hold) {
    // released only once the write no longer aliases under an oldest version that the passes
    // allow and that covers every resident line, and the old misses are back
    bool clear = false;
    for (uint32_t oldest : versions_between(slot, horizon(slot, 2), clock)) {
      if (in_interval(version, oldest, now_current)) continue;
      bool covers = true;
      for (int k = 0; k < kL1s && covers; k++) {
        for (const Line& line : l1_lines_[k]) {
          if (line.valid && line.slot == slot && !in_interval(line.version, oldest, now_current)) covers = false;
        }
      }
      for (int p = 0; p < kSlices && covers; p++) {
        for (const auto* lines : {&l2_lines_[p], &meta_lines_[p]}) {
          for (const Line& line : *lines) {
            if (line.valid && line.slot == slot && !in_interval(line.version, oldest, now_current)) covers = false;
          }
        }
      }
      if (covers) {
        clear = true;
        break;
      }
    }
    if (!clear) {
      fail(what + " released while it still aliases every oldest version that the passes allow");
      return;
    }
    for (int k = 0; k < kL1s; k++) {
      for (const Miss& miss : misses_[k]) {
        if (miss.allocated < held_since_) {
          fail(what + " released while L1 " + std::to_string(k) + " has a miss from clock " +
               std::to_string(miss.allocated) + " outstanding, held since " + std::to_string(held_since_));
          return;
        }
      }
    }

    uint64_t length = clock - held_since_;
    uint64_t allowance = kHoldBound + (returned_before_hold_ - held_since_) + 2 * kStepLimit;
    holds++;
    if (length > worst_hold) {
      worst_hold = length;
      worst_hold_allowance = allowance;
    }
    if (knobs.strict_bounds && knobs.ready_rate >= 1.0 && length > allowance) {
      fail(what + " held " + std::to_string(length) + " clocks, bound " + std::to_string(allowance));
      return;
    }
    history_[slot].released = clock;
  }

  pending_ = false;
  held_ = false;
  commit_stage_ = 0;
  commit_read_ = clock;
  commit_slot_ = slot;
  commit_version_ = version;
}

void ScrubEnv::observe_l1(uint64_t clock) {
  Vdut* d = dut();

  // answers driven this clock whose version is not current must be invalidated
  for (int k = 0; k < kL1s; k++) {
    const SweepRead& answer = sweep_answer_[k];
    if (!answer.valid || !answer.state.valid) continue;
    uint32_t slot = answer.state.slot;
    bool settled = committed_at_[slot] + kSettle <= clock && !(commit_stage_ >= 0 && commit_slot_ == slot) &&
                   !(pending_ && pending_slot_ == slot);
    if (settled && answer.state.version != current(slot)) {
      expected_.push_back({k, answer.line, slot, answer.state.version, clock + kInvalidateLimit});
    }
  }

  uint32_t sweep_valid = static_cast<uint32_t>(field(d->m_l1_sweep_valid, 0, kL1s));
  uint32_t sweep_line = static_cast<uint32_t>(field(d->m_l1_sweep_line, 0, 8));
  for (int k = 0; k < kL1s; k++) {
    if (!((sweep_valid >> k) & 1)) continue;
    sweep_read_[k].valid = true;
    sweep_read_[k].line = sweep_line;
    sweep_read_[k].state = l1_lines_[k][sweep_line];
    l1_swept_[k][sweep_line] = clock;
  }

  uint32_t inv_valid = static_cast<uint32_t>(field(d->m_l1_inv_valid, 0, kL1s));
  uint32_t inv_line = static_cast<uint32_t>(field(d->m_l1_inv_line, 0, 8));
  uint32_t inv_slot = static_cast<uint32_t>(field(d->m_l1_inv_slot, 0, kSlotBits));
  uint32_t inv_version = static_cast<uint32_t>(field(d->m_l1_inv_version, 0, kVersionBits));
  for (int k = 0; k < kL1s; k++) {
    if (!((inv_valid >> k) & 1)) continue;
    for (auto entry = expected_.begin(); entry != expected_.end();) {
      bool match = entry->l1 == k && entry->line == inv_line && entry->slot == inv_slot && entry->version == inv_version;
      entry = match ? expected_.erase(entry) : entry + 1;
    }
    const Line& line = l1_lines_[k][inv_line];
    if (!line.valid || line.slot != inv_slot || line.version != inv_version) continue;
    bool settled = inv_slot < uint32_t(kSlots) && committed_at_[inv_slot] + kSettle <= clock &&
                   !(commit_stage_ >= 0 && commit_slot_ == inv_slot);
    if (settled && inv_version == current(inv_slot)) {
      fail("L1 " + std::to_string(k) + " line " + std::to_string(inv_line) + " of " + describe(inv_slot, inv_version) +
           " invalidated although that version is current");
    }
    invalidate_now_.push_back({k, inv_line});
  }

  for (const auto& entry : expected_) {
    if (entry.deadline < clock) {
      fail("L1 " + std::to_string(entry.l1) + " line " + std::to_string(entry.line) + " answered a sweep with " +
           describe(entry.slot, entry.version) + ", current " + std::to_string(current(entry.slot)) +
           ", and was not invalidated");
      break;
    }
  }
}

void ScrubEnv::observe_slices(uint64_t clock) {
  Vdut* d = dut();
  uint32_t valid = static_cast<uint32_t>(field(d->m_slice_sweep_valid, 0, kSlices));
  uint32_t index = static_cast<uint32_t>(field(d->m_slice_sweep_index, 0, 11));

  // a new index is offered only after every slice has taken the current one
  bool fresh = valid && (!index_open_ || index != offered_index_);
  for (int p = 0; p < kSlices && index_open_ && !fresh; p++) {
    if (((valid >> p) & 1) && slice_taken_[p]) fresh = true;
  }
  if (fresh) {
    if (index_open_) {
      for (int p = 0; p < kSlices; p++) {
        if (!slice_taken_[p]) {
          fail("sweep index " + std::to_string(index) + " offered before slice " + std::to_string(p) + " took index " +
               std::to_string(offered_index_));
          return;
        }
      }
    }
    if (index >= uint32_t(kSteps)) fail("sweep index " + std::to_string(index) + " out of range");
    offered_index_ = index;
    index_open_ = true;
    std::fill(slice_taken_.begin(), slice_taken_.end(), false);
    if (coverage_due_) check_coverage(clock);
    if (!pass_open_) {
      pass_open_ = true;
      current_pass_ = Pass();
      current_pass_.start = clock;
    }

    // steps per 256 clocks while no write is held
    offers_.push_back(clock);
    while (!offers_.empty() && offers_.front() + 256 <= clock) offers_.pop_front();
    if (last_held_clock_ + 256 <= clock && clock >= reset_clock_ + 256) {
      rate_windows++;
      if (offers_.size() > knobs.rate + 1) {
        fail(std::to_string(offers_.size()) + " sweep steps within 256 clocks at SCRUB_RATE " +
             std::to_string(knobs.rate));
      }
    }
  }

  for (int p = 0; p < kSlices; p++) {
    bool slice_valid = (valid >> p) & 1;
    if (slice_valid_before_[p] && (!slice_valid || index != previous_index_[p])) {
      fail("slice " + std::to_string(p) + " sweep step withdrawn or changed before it was taken");
    }
    previous_index_[p] = index;
    slice_valid_before_[p] = slice_valid && !slice_ready_[p];
    if (!slice_valid || !slice_ready_[p]) continue;
    if (slice_taken_[p]) {
      fail("slice " + std::to_string(p) + " took sweep index " + std::to_string(index) + " twice");
      return;
    }
    slice_taken_[p] = true;
    steps_.push_back({p, index, clock + 2 + bench.below(kStepLimit - 2)});
    if (pass_seen_[p].test(index)) {
      fail("slice " + std::to_string(p) + " took sweep index " + std::to_string(index) + " twice in one pass");
      return;
    }
    pass_seen_[p].set(index);
    pass_count_[p]++;
  }

  bool complete = pass_open_;
  for (int p = 0; p < kSlices; p++) complete &= pass_count_[p] == kSteps;
  if (complete) end_pass(clock);
}

void ScrubEnv::end_pass(uint64_t clock) {
  current_pass_.end = clock;
  passes_.push_back(current_pass_);
  uint64_t length = clock - current_pass_.start;
  bool full_rate = knobs.rate == 256 || current_pass_.held_throughout;
  if (full_rate && knobs.ready_rate >= 1.0) {
    worst_full_pass = std::max(worst_full_pass, length);
    if (knobs.strict_bounds && length > kFullPass) {
      fail("a pass at full rate took " + std::to_string(length) + " clocks");
    }
  }

  // a paced pass, allowing a walk of every slot twice over between passes
  uint64_t paced = uint64_t(kSteps) * 256 / knobs.rate + 2 * kSlots + 512;
  if (knobs.strict_bounds && knobs.ready_rate >= 1.0 && length > paced) {
    fail("a pass at SCRUB_RATE " + std::to_string(knobs.rate) + " took " + std::to_string(length) + " clocks");
  }
  coverage_due_ = true;
  coverage_since_ = last_pass_end_;
  last_pass_end_ = clock;
  pass_open_ = false;
  std::fill(pass_count_.begin(), pass_count_.end(), 0);
  for (auto& seen : pass_seen_) seen.reset();
}

// every L1 line is read between two pass ends; checked at the next offer so that an L1
// sweep trailing the last slice step still counts
void ScrubEnv::check_coverage(uint64_t) {
  coverage_due_ = false;
  for (int k = 0; k < kL1s; k++) {
    for (int i = 0; i < kL1Lines; i++) {
      if (l1_swept_[k][i] <= coverage_since_) {
        fail("L1 " + std::to_string(k) + " line " + std::to_string(i) + " not swept in the pass that ended at clock " +
             std::to_string(last_pass_end_));
        return;
      }
    }
  }
}

void ScrubEnv::apply_step(const SliceStep& step) {
  auto sweep = [this](Line& line) {
    if (line.valid && line.version != shadow_[line.slot]) {
      line.valid = false;
      slice_invalidates++;
    }
  };
  sweep(l2_lines_[step.slice][step.index]);
  if ((step.index >> 8) == 0) sweep(meta_lines_[step.slice][step.index & 0xFF]);
}

// models after the edge

void ScrubEnv::update(uint64_t clock) {
  // enable follows init_done one clock later, as the top registers it
  enable_ = dut()->init_done;

  // the commit of a released write: broadcast, L1 lookups, then done
  if (commit_stage_ >= 0) {
    uint64_t age = clock - commit_read_;
    if (age == 3) {
      shadow_[commit_slot_] = commit_version_;
    } else if (age == 4) {
      for (auto& view : l1_view_) view[commit_slot_] = commit_version_;
    } else if (age == 5) {
      auto& spans = history_[commit_slot_].spans;
      if (!spans.empty()) spans.back().end = clock;
      spans.push_back(Span{commit_version_, clock, UINT64_MAX});
      committed_at_[commit_slot_] = clock;
      commit_stage_ = -1;
      commits++;
    }
  }

  for (const auto& entry : invalidate_now_) {
    l1_lines_[entry.first][entry.second].valid = false;
    invalidates++;
  }
  invalidate_now_.clear();
  for (int k = 0; k < kL1s; k++) {
    sweep_answer_[k] = sweep_read_[k];
    sweep_read_[k] = SweepRead();
  }

  while (!steps_.empty() && steps_.front().due <= clock) {
    apply_step(steps_.front());
    steps_.pop_front();
  }
  std::stable_sort(steps_.begin(), steps_.end(), [](const SliceStep& a, const SliceStep& b) { return a.due < b.due; });

  for (int k = 0; k < kL1s; k++) {
    auto& list = misses_[k];
    list.erase(std::remove_if(list.begin(), list.end(), [clock](const Miss& miss) { return miss.returns <= clock; }),
               list.end());
  }
  if (!traffic || !enable_) return;

  // lookups allocate lines under the L1's own view of the descriptor, some with a miss
  for (int k = 0; k < kL1s; k++) {
    if (!bench.chance(knobs.l1_alloc_rate)) continue;
    uint32_t slot = random_slot();
    if (l1_view_[k][slot] == kNoVersion) continue;
    Line& line = l1_lines_[k][bench.below(kL1Lines)];
    line.valid = true;
    line.slot = slot;
    line.version = l1_view_[k][slot];
    line.created = clock;
    if (misses_[k].size() < 32 && bench.chance(knobs.miss_rate)) {
      Miss miss;
      miss.epoch = epoch_;
      miss.allocated = clock;
      int span = knobs.miss_latency_max - knobs.miss_latency_min + 1;
      uint64_t latency = knobs.miss_latency_min + bench.below(span);
      if (bench.chance(knobs.long_miss_rate)) latency = knobs.long_miss_latency + bench.below(1000);
      miss.returns = clock + latency;
      misses_[k].push_back(miss);
    }
  }

  // installs carry the slice's shadow version
  for (int p = 0; p < kSlices; p++) {
    if (!bench.chance(knobs.slice_install_rate)) continue;
    uint32_t slot = random_slot();
    if (shadow_[slot] == kNoVersion) continue;
    Line& line = bench.chance(0.125) ? meta_lines_[p][bench.below(kMetaLines)] : l2_lines_[p][bench.below(kL2Lines)];
    line.valid = true;
    line.slot = slot;
    line.version = shadow_[slot];
    line.created = clock;
  }

  // software
  if (!write_pending() && bench.chance(knobs.write_rate)) {
    uint32_t slot = random_slot();
    uint32_t version = bench.chance(knobs.alias_rate) ? aliasing_version(slot)
                       : bench.chance(0.1)            ? bench.word() & kVersionMask
                                                      : (current(slot) + 1) & kVersionMask;
    write_version(slot, version);
  }
}

// versions

uint32_t ScrubEnv::random_slot() {
  int pick = static_cast<int>(bench.below(knobs.active_slots));
  return pick < 2 ? uint32_t(kSlots - 1 - pick) : uint32_t(pick - 2);
}

void ScrubEnv::write_version(uint32_t slot, uint32_t version) {
  pending_ = true;
  pending_slot_ = slot;
  pending_version_ = version & kVersionMask;
  pending_since_ = now();
  held_ = false;
  pending_must_hold_ = must_hold(slot, pending_version_);
  pending_may_hold_ = may_hold(slot, pending_version_);
}

// The interval runs from the oldest version o up to the current one c, wrapping. The
// scrubber takes the snapshot of a pass no later than the pass's first step and moves o to
// it no earlier than the pass's end, so o is a version current at some clock between the
// end of the pass two before the last completed one and the start of the last completed
// one. A release leaves o at the version current at that moment.
uint64_t ScrubEnv::horizon(uint32_t slot, int passes_back) const {
  uint64_t clock = reset_clock_;
  size_t count = passes_.size();
  if (passes_back == 0 && count >= 1) clock = passes_[count - 1].start;
  if (passes_back > 0 && count >= 3) clock = passes_[count - 3].end;
  return std::max(clock, history_[slot].released);
}

std::vector<uint32_t> ScrubEnv::versions_between(uint32_t slot, uint64_t first, uint64_t last) const {
  std::vector<uint32_t> versions;
  const auto& spans = history_[slot].spans;
  uint32_t at_first = spans.front().version;
  for (const Span& span : spans) {
    if (span.start <= first) at_first = span.version;
  }
  versions.push_back(at_first);
  for (const Span& span : spans) {
    if (span.start > first && span.start <= last) versions.push_back(span.version);
  }
  return versions;
}

bool ScrubEnv::in_interval(uint32_t version, uint32_t oldest, uint32_t now_current) const {
  return ((version - oldest) & kVersionMask) <= ((now_current - oldest) & kVersionMask);
}

bool ScrubEnv::must_hold(uint32_t slot, uint32_t version) const {
  if (!used(slot)) return false;
  uint32_t now_current = current(slot);
  if (version == now_current) return false;
  for (uint32_t oldest : versions_between(slot, horizon(slot, 2), horizon(slot, 0))) {
    if (!in_interval(version, oldest, now_current)) return false;
  }
  return true;
}

bool ScrubEnv::may_hold(uint32_t slot, uint32_t version) const {
  if (!used(slot)) return false;
  uint32_t now_current = current(slot);
  if (version == now_current) return false;
  for (uint32_t oldest : versions_between(slot, horizon(slot, 2), now())) {
    if (in_interval(version, oldest, now_current)) return true;
  }
  return false;
}

uint32_t ScrubEnv::aliasing_version(uint32_t slot) {
  std::vector<uint32_t> choices;
  for (uint32_t version = 0; version <= kVersionMask; version++) {
    if (must_hold(slot, version)) choices.push_back(version);
  }
  if (choices.empty()) return (current(slot) + 1) & kVersionMask;
  return choices[bench.below(choices.size())];
}

}  // namespace scrub
