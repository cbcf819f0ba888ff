#include "qos_board.h"

#include <algorithm>
#include <string>

namespace top {

QosBoard::QosBoard(TopEnv& env) : env_(env) {
  for (int p = 0; p < kSlices; p++) {
    AxiMemory& model = *env_.memories[p];
    saved_issue_.push_back(model.on_issue);
    saved_beat_.push_back(model.on_beat);
    auto previous_issue = model.on_issue;
    auto previous_beat = model.on_beat;
    model.on_issue = [this, p, previous_issue](const AxiReadRecord& read) {
      if (previous_issue) previous_issue(read);
      issue(p, read);
    };
    model.on_beat = [this, p, previous_beat](const AxiReadRecord& read, uint32_t index) {
      if (previous_beat) previous_beat(read, index);
      beat(p, read, index);
    };
  }
}

QosBoard::~QosBoard() {
  for (int p = 0; p < kSlices; p++) {
    env_.memories[p]->on_issue = saved_issue_[p];
    env_.memories[p]->on_beat = saved_beat_[p];
  }
}

void QosBoard::open_window() {
  open_ = true;
  window_start_ = env_.now();
  for (int c = 0; c < kNumContexts; c++) {
    window_beats_[c] = 0;
    window_reads_[c] = 0;
    for (int p = 0; p < kSlices; p++) port_beats_[p][c] = 0;
  }
  for (int p = 0; p < kSlices; p++) {
    seen_[p] = false;
    others_since_[p] = 0;
    longest_beats_[p] = 0;
    longest_clocks_[p] = 0;
  }
  gap_beats_.clear();
  gap_clocks_.clear();
}

void QosBoard::close_window() {
  open_ = false;
  window_end_ = env_.now();
}

void QosBoard::issue(int slice, const AxiReadRecord& read) {
  int context = env_.context_of(read.addr);
  if (context < 0) return;

  // entries in use
  std::string where = "memory port " + std::to_string(slice) + " read " + hex(read.addr) + " id " +
                      std::to_string(read.id);
  auto found = entries_[slice].find(read.id);
  if (found == entries_[slice].end()) {
    entries_[slice][read.id] = Entry{context, 1};
    uint32_t count = ++in_flight_[slice][context];
    peak_[slice][context] = std::max(peak_[slice][context], count);
    uint32_t quota = env_.registers.quota(context);
    if (count > quota) {
      env_.fail(where + ": context " + std::to_string(context) + " holds " + std::to_string(count) +
                " entries with reads outstanding, above its quota of " + std::to_string(quota));
    }
    uint32_t reserved = 0;
    for (int c = 0; c < kNumContexts; c++) {
      reserved += std::max(in_flight_[slice][c], std::max<uint32_t>(env_.registers.floor(c), 1));
    }
    if (reserved > kMshrEntries) {
      env_.fail(where + ": entries in use plus the unused floors of the other contexts come to " +
                std::to_string(reserved) + ", above the " + std::to_string(kMshrEntries) + " entries of a slice");
    }
  } else {
    if (found->second.context != context) {
      env_.fail(where + ": ID already holds a read of context " + std::to_string(found->second.context));
    }
    found->second.reads++;
  }

  // arbitration gaps
  if (!open_) return;
  window_reads_[context]++;
  if (context != watched_) {
    others_since_[slice] += read.beats;
    return;
  }
  if (seen_[slice]) {
    uint64_t clocks = read.offered - last_offer_[slice];
    gap_beats_.push_back(others_since_[slice]);
    gap_clocks_.push_back(clocks);
    longest_beats_[slice] = std::max(longest_beats_[slice], others_since_[slice]);
    longest_clocks_[slice] = std::max(longest_clocks_[slice], clocks);
  }
  seen_[slice] = true;
  others_since_[slice] = 0;
  last_offer_[slice] = read.offered;
}

void QosBoard::beat(int slice, const AxiReadRecord& read, uint32_t index) {
  auto found = entries_[slice].find(read.id);
  if (found == entries_[slice].end()) return;
  int context = found->second.context;
  if (open_) {
    window_beats_[context]++;
    port_beats_[slice][context]++;
  }
  if (index + 1 < read.beats) return;
  if (--found->second.reads == 0) {
    entries_[slice].erase(found);
    in_flight_[slice][context]--;
  }
}

}  // namespace top
