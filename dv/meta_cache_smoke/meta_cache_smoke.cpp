#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "../common/harness.h"
#include "../common/packets.h"
#include "../common/report.h"
#include "../model/results.h"

namespace {

constexpr int kWays = 16;
constexpr int kSets = 16;
constexpr int kContexts = 8;
constexpr int kResultDelay = 3;

// a metadata line is named by its 35-bit line address, slot and version
struct Key {
  uint64_t line = 0;
  uint32_t slot = 0;
  uint32_t version = 0;
  bool operator<(const Key& other) const {
    return std::tie(line, slot, version) < std::tie(other.line, other.slot, other.version);
  }
};

using Line = std::array<uint32_t, 8>;

struct Lookup {
  bool valid = false;
  Key key;
  int nibble = 0;
};

class Smoke {
 public:
  explicit Smoke(uint32_t seed) : bench_(seed) {}

  int run(const std::string& known) {
    if (!known.empty() && !tally_.load(known)) {
      std::printf("FAIL cannot read %s\n", known.c_str());
      return 1;
    }
    reset();
    forwarding_test();
    full_set_test();
    partition_test();
    stale_first_test();
    broadcast_test();
    refuse_window_test();
    sweep_test();
    displaced_test();
    sweep_after_install_test();
    random_test();
    model_test();
    return tally_.finish();
  }

 private:
  Bench bench_;
  ctc::Verdict tally_;
  std::map<Key, Line> lines_;
  std::deque<Lookup> looks_;
  uint32_t shadow_[1024] = {};
  uint32_t way_mask_[kContexts];
  uint32_t part_mode_ = 0;
  int hits_ = 0;
  int misses_ = 0;
  int wrong_ = 0;
  int dropped_ = 0;
  Failures failures_;
  bool assertions_clean_ = true;
  std::map<Key, bool> last_answer_;

  void fail(const std::string& message) { failures_.add(message); }

  static uint32_t set_of(const Key& key) { return (key.line ^ key.slot) & (kSets - 1); }

  // a line address in a chosen set for a slot
  static Key key_in_set(uint32_t set, uint32_t slot, uint32_t version, uint64_t tag) {
    Key key;
    key.slot = slot;
    key.version = version;
    key.line = (uint64_t(0x100000) + tag) << 4 | ((set ^ slot) & (kSets - 1));
    return key;
  }

  Line line_for(const Key& key) {
    auto found = lines_.find(key);
    if (found != lines_.end()) return found->second;
    Line line;
    for (auto& word : line) word = bench_.word();
    lines_[key] = line;
    return line;
  }

  static int code_of(const Line& line, int nibble) { return (line[nibble / 8] >> (4 * (nibble % 8))) & 15; }

  void idle_inputs() {
    Vdut* dut = bench_.dut();
    dut->s_look_valid = 0;
    dut->s_inst_valid = 0;
    dut->sweep_valid = 0;
    dut->bcast_valid = 0;
  }

  void drive_config() {
    Vdut* dut = bench_.dut();
    dut->cfg_part_mode = part_mode_;
    dut->cfg_stereo_a = 0;
    dut->cfg_stereo_b = 1;
    for (int ctx = 0; ctx < kContexts; ctx++) {
      uint32_t value = way_mask_[ctx];
      put_bits(dut->cfg_way_mask, 16 * ctx, 16, &value);
    }
  }

  void reset() {
    Vdut* dut = bench_.dut();
    for (int ctx = 0; ctx < kContexts; ctx++) way_mask_[ctx] = 0xffff;
    drive_config();
    idle_inputs();
    dut->rst_n = 0;
    dut->enable = 0;
    for (int i = 0; i < 4; i++) bench_.tick();
    dut->rst_n = 1;
    int wait = 0;
    while (!dut->init_done && wait < 400) {
      bench_.tick();
      wait++;
    }
    tally_.record("init_walk", dut->init_done && wait >= 128, "init_done after " + std::to_string(wait) + " clocks");
    dut->enable = 1;
    bench_.tick();
    looks_.assign(kResultDelay - 1, Lookup());
  }

  // one clock; a lookup issued before an edge is answered after the second edge that follows
  void step() {
    Vdut* dut = bench_.dut();
    bench_.settle();
    Lookup issued;
    issued.valid = dut->s_look_valid;
    if (issued.valid) {
      issued.key.line = dut->s_look_line;
      issued.key.slot = dut->s_look_slot;
      issued.key.version = dut->s_look_version;
      issued.nibble = dut->s_look_nibble;
    }
    if (!bench_.tick()) assertions_clean_ = false;
    Lookup answered = looks_.front();
    looks_.pop_front();
    looks_.push_back(issued);
    if (answered.valid) {
      if (!dut->m_look_valid) {
        dropped_++;
        last_answer_[answered.key] = false;
      } else if (dut->m_look_hit) {
        hits_++;
        last_answer_[answered.key] = true;
        auto found = lines_.find(answered.key);
        if (found == lines_.end() || code_of(found->second, answered.nibble) != int(dut->m_look_code)) {
          wrong_++;
          fail("hit returned a code that was never installed for the line");
        }
      } else {
        misses_++;
        last_answer_[answered.key] = false;
      }
    } else if (dut->m_look_valid) {
      fail("lookup result without a lookup");
    }
    idle_inputs();
  }

  void look(const Key& key, int nibble = 0) {
    Vdut* dut = bench_.dut();
    dut->s_look_valid = 1;
    dut->s_look_line = key.line;
    dut->s_look_slot = key.slot;
    dut->s_look_version = key.version;
    dut->s_look_nibble = nibble;
  }

  void install(const Key& key, uint32_t ctx = 0) {
    Vdut* dut = bench_.dut();
    Line line = line_for(key);
    dut->s_inst_valid = 1;
    dut->s_inst_line = key.line;
    dut->s_inst_slot = key.slot;
    dut->s_inst_version = key.version;
    dut->s_inst_ctx = ctx;
    dut->s_inst_tag = 0;
    for (int w = 0; w < 8; w++) dut->s_inst_data[w] = line[w];
  }

  void commit(uint32_t slot, uint32_t version) {
    Vdut* dut = bench_.dut();
    shadow_[slot] = version;
    dut->bcast_valid = 1;
    dut->bcast_slot = slot;
    for (int w = 0; w < packet::kDescWords; w++) dut->bcast_desc[w] = 0;
    packet::pack(dut->bcast_desc, packet::kDescVersion, version);
  }

  void run(int clocks) {
    for (int i = 0; i < clocks; i++) step();
  }

  bool hits(const Key& key) {
    look(key);
    run(kResultDelay + 2);
    return last_answer_[key];
  }

  void finish_case(const std::string& name, bool ok, const std::string& detail) {
    bool clean = failures_.ok() && assertions_clean_;
    std::string message = failures_.ok() ? detail : failures_.first() + "; " + detail;
    if (!assertions_clean_) message += "; assertion failed";
    tally_.record(name, ok && clean, message);
    failures_.clear();
    assertions_clean_ = true;
  }

  // an install seen by lookups 1 to 4 clocks behind it
  void forwarding_test() {
    bool ok = true;
    std::string detail;
    for (int distance = 1; distance <= 4; distance++) {
      Key key = key_in_set(3, 7, 1, 100 + distance);
      shadow_[7] = 1;
      install(key);
      run(distance);
      look(key, distance);
      run(kResultDelay + 2);
      if (!last_answer_[key]) {
        ok = false;
        detail += "miss at distance " + std::to_string(distance) + " ";
      }
    }
    finish_case("install_forwarded", ok, detail);
  }

  // sixteen lines fill a set, a seventeenth evicts exactly one of them
  void full_set_test() {
    std::vector<Key> keys;
    for (int i = 0; i < kWays + 1; i++) keys.push_back(key_in_set(9, 20, 0, 200 + i));
    for (int i = 0; i < kWays; i++) {
      install(keys[i]);
      step();
    }
    run(4);
    int resident = 0;
    for (int i = 0; i < kWays; i++) resident += hits(keys[i]);
    install(keys[kWays]);
    run(4);
    int after = 0;
    for (const Key& key : keys) after += hits(key);
    finish_case("full_set", resident == kWays && after == kWays,
                std::to_string(resident) + " resident of 16, " + std::to_string(after) + " after a 17th install");
  }

  // a streaming context in its own ways never evicts the other context's lines
  void partition_test() {
    part_mode_ = 1;
    way_mask_[0] = 0x000f;
    way_mask_[1] = 0xfff0;
    drive_config();
    std::vector<Key> kept;
    for (int i = 0; i < 4; i++) {
      kept.push_back(key_in_set(5, 30, 0, 300 + i));
      install(kept.back(), 0);
      step();
    }
    for (int i = 0; i < 48; i++) {
      install(key_in_set(5, 31, 0, 400 + i), 1);
      step();
    }
    run(4);
    int survived = 0;
    for (const Key& key : kept) survived += hits(key);
    way_mask_[2] = 0;
    drive_config();
    Key nowhere = key_in_set(6, 32, 0, 500);
    install(nowhere, 2);
    run(4);
    bool refused = !hits(nowhere);
    part_mode_ = 0;
    for (int ctx = 0; ctx < kContexts; ctx++) way_mask_[ctx] = 0xffff;
    drive_config();
    finish_case("partition_kept", survived == 4 && refused,
                std::to_string(survived) + " of 4 lines kept, empty mask " + (refused ? "refused" : "installed"));
  }

  // a lookup of the new version marks the old line stale, so the next install takes its way
  void stale_first_test() {
    std::vector<Key> keys;
    for (int i = 0; i < kWays; i++) keys.push_back(key_in_set(11, 40, 1, 600 + i));
    shadow_[40] = 1;
    for (const Key& key : keys) {
      install(key);
      step();
    }
    run(4);
    for (int i = 0; i < kWays; i++) hits(keys[i]);
    Key newer = keys[5];
    newer.version = 2;
    hits(newer);
    Key other = key_in_set(11, 40, 1, 700);
    install(other);
    run(4);
    int kept = 0;
    for (int i = 0; i < kWays; i++) kept += (i != 5) && hits(keys[i]);
    bool old_gone = !hits(keys[5]);
    finish_case("stale_evicted_first", kept == kWays - 1 && old_gone && hits(other),
                std::to_string(kept) + " of 15 current lines kept");
  }

  // installs of a slot during a broadcast of that slot are refused, later ones are written
  void broadcast_test() {
    bool ok = true;
    std::string detail;
    for (int delay = 0; delay <= 6; delay++) {
      Key key = key_in_set(2, 50 + delay, 0, 800 + delay);
      commit(key.slot, 0);
      for (int i = 0; i < delay; i++) step();
      install(key);
      run(5);
      bool present = hits(key);
      bool expected = delay >= 3;
      if (delay <= 2 && present) {
        ok = false;
        detail += "installed at delay " + std::to_string(delay) + " ";
      }
      if (delay >= 4 && present != expected) {
        ok = false;
        detail += "refused at delay " + std::to_string(delay) + " ";
      }
    }
    finish_case("broadcast_refuses_installs", ok, detail);
  }

  // a broadcast applied two clocks before an install is issued refuses it
  void refuse_window_test() {
    Key key = key_in_set(7, 58, 0, 850);
    commit(key.slot, 0);
    for (int i = 0; i < 3; i++) step();
    install(key);
    run(5);
    bool present = hits(key);
    finish_case("meta-cache-refuse-window", !present,
                "an install issued three clocks after the broadcast, two after it was applied, was written");
  }

  // a pass over every metadata line drops old versions and keeps current ones
  void sweep_test() {
    Key old_key = key_in_set(13, 60, 1, 900);
    Key current = key_in_set(13, 61, 1, 901);
    commit(60, 1);
    step();
    commit(61, 1);
    run(4);
    install(old_key);
    step();
    install(current);
    run(4);
    commit(60, 2);
    run(4);
    Vdut* dut = bench_.dut();
    int taken = 0;
    for (uint32_t index = 0; index < 2048 && taken < 2048;) {
      dut->sweep_valid = 1;
      dut->sweep_index = index;
      bench_.settle();
      if (dut->sweep_ready) {
        taken++;
        index++;
      }
      step();
    }
    run(4);
    bool dropped = !hits(old_key);
    bool kept = hits(current);
    finish_case("sweep_drops_old_versions", dropped && kept && taken == 2048,
                std::string(dropped ? "" : "old line kept ") + (kept ? "" : "current line dropped"));
  }

  // a lookup that meets an install in the same clock reports no result
  void displaced_test() {
    Key key = key_in_set(4, 70, 0, 1000);
    shadow_[70] = 0;
    install(key);
    run(4);
    int dropped_before = dropped_;
    install(key_in_set(4, 70, 0, 1001));
    look(key);
    run(kResultDelay + 2);
    finish_case("lookup_displaced_by_install", dropped_ == dropped_before + 1 && hits(key),
                "dropped " + std::to_string(dropped_ - dropped_before));
  }

  // a step one clock behind the install into its way drops the line when a broadcast of the
  // line's slot lands in the step's write clock, and keeps it when the broadcast is a clock later
  void sweep_after_install_test() {
    bool ok = true;
    std::string detail;
    for (int late = 0; late <= 1; late++) {
      uint32_t slot = 75 + late;
      Key key = key_in_set(15 - late, slot, 1, 1100 + late);
      commit(slot, 1);
      run(4);
      install(key);
      step();
      Vdut* dut = bench_.dut();
      dut->sweep_valid = 1;
      dut->sweep_index = 15 - late;
      bench_.settle();
      bool taken = dut->sweep_ready;
      step();
      if (late) step();
      commit(slot, 2);
      run(4);
      bool present = hits(key);
      if (!taken) {
        ok = false;
        detail += "step refused ";
      }
      if (present == !late) {
        ok = false;
        detail += late ? "line dropped before the broadcast " : "line outlived the broadcast at its step ";
      }
    }
    finish_case("sweep_bump_beats_install", ok, detail);
  }

  // way state of the reference model, run one operation at a time in issue order
  struct ModelWay {
    bool valid = false;
    bool stale = false;
    uint32_t rrpv = 0;
    uint64_t addr = 0;
    uint32_t slot = 0;
    uint32_t version = 0;
    Line data{};
  };

  struct ModelOp {
    int kind = 0;
    Key key;
    int nibble = 0;
    uint32_t ctx = 0;
    uint32_t set = 0;
    uint32_t way = 0;
    bool looked = false;
  };

  struct Broadcast {
    uint64_t clock;
    uint32_t slot;
    uint32_t version;
  };

  ModelWay model_[kSets][kWays];
  std::vector<Broadcast> broadcasts_;

  uint32_t mask_of(uint32_t ctx) const {
    if (part_mode_ == 0) return 0xffff;
    return way_mask_[ctx] & 0xffff;
  }

  // the shadow version of a slot counting broadcasts up to a clock
  uint32_t model_shadow(uint32_t slot, uint64_t limit) const {
    uint32_t version = 0;
    for (const Broadcast& b : broadcasts_) {
      if (b.slot == slot && b.clock <= limit) version = b.version;
    }
    return version;
  }

  // refusal window of the unit manual, broadcasts applied in the two clocks before the issue
  // (offered three and two clocks before it) up to one offered a clock after the issue
  bool model_killed(uint32_t slot, uint64_t issue) const {
    for (const Broadcast& b : broadcasts_) {
      if (b.slot == slot && b.clock + 3 >= issue && b.clock <= issue + 1) return true;
    }
    return false;
  }

  // result of a lookup: hit and code, or -1 for a miss
  int model_apply(const ModelOp& op, uint64_t issue, bool* filled, uint32_t* filled_way) {
    *filled = false;
    if (op.kind == 3) {
      ModelWay& way = model_[op.set][op.way];
      if (way.valid && way.version != model_shadow(way.slot, issue + 1)) way.valid = false;
      return -1;
    }
    uint32_t set = set_of(op.key);
    uint64_t addr = op.key.line >> 4;
    if (op.kind == 2 && model_killed(op.key.slot, issue)) return -1;
    int hit_way = -1;
    uint32_t marks = 0;
    for (int w = 0; w < kWays; w++) {
      ModelWay& way = model_[set][w];
      if (!way.valid || way.addr != addr || way.slot != op.key.slot) continue;
      if (way.version == op.key.version) {
        if (hit_way < 0) hit_way = w;
      } else {
        marks |= 1u << w;
      }
    }
    int result = -1;
    if (op.kind == 1 && hit_way >= 0) {
      model_[set][hit_way].rrpv = 0;
      result = code_of(model_[set][hit_way].data, op.nibble);
    }
    uint32_t mask = mask_of(op.ctx);
    if (op.kind == 2 && hit_way < 0 && mask != 0) {
      uint32_t invalid = 0;
      uint32_t stale = 0;
      uint32_t at_rrpv[4] = {0, 0, 0, 0};
      for (int w = 0; w < kWays; w++) {
        const ModelWay& way = model_[set][w];
        if (!((mask >> w) & 1)) continue;
        if (!way.valid) invalid |= 1u << w;
        if (way.valid && (way.stale || ((marks >> w) & 1))) stale |= 1u << w;
        at_rrpv[way.rrpv] |= 1u << w;
      }
      uint32_t pick = 0;
      uint32_t age = 0;
      if (invalid) {
        pick = invalid;
      } else if (stale) {
        pick = stale;
      } else {
        for (int level = 3; level >= 0 && !pick; level--) {
          if (at_rrpv[level]) {
            pick = at_rrpv[level];
            age = 3 - level;
          }
        }
      }
      uint32_t victim = 0;
      while (!((pick >> victim) & 1)) victim++;
      for (int w = 0; w < kWays; w++) {
        if ((mask >> w) & 1) model_[set][w].rrpv = (model_[set][w].rrpv + age) & 3;
      }
      for (int w = 0; w < kWays; w++) {
        if ((marks >> w) & 1) model_[set][w].stale = true;
      }
      ModelWay& way = model_[set][victim];
      way.valid = true;
      way.stale = false;
      way.rrpv = 2;
      way.addr = addr;
      way.slot = op.key.slot;
      way.version = op.key.version;
      way.data = line_for(op.key);
      *filled = true;
      *filled_way = victim;
      return -1;
    }
    for (int w = 0; w < kWays; w++) {
      if ((marks >> w) & 1) model_[set][w].stale = true;
    }
    return result;
  }

  // random operations on two sets against the reference model: every lookup result, hit or
  // miss, and every code must match
  void model_test() {
    Vdut* dut = bench_.dut();
    part_mode_ = 1;
    way_mask_[0] = 0x00ff;
    way_mask_[1] = 0xff00;
    way_mask_[2] = 0xffff;
    way_mask_[3] = 0x0000;
    drive_config();

    // start from empty sets and a cleared shadow
    idle_inputs();
    bench_.settle();
    dut->rst_n = 0;
    for (int i = 0; i < 4; i++) bench_.tick();
    dut->rst_n = 1;
    for (int i = 0; i < 400 && !dut->init_done; i++) bench_.tick();
    for (auto& version : shadow_) version = 0;
    looks_.assign(kResultDelay - 1, Lookup());
    broadcasts_.clear();
    for (auto& set : model_) {
      for (auto& way : set) way = ModelWay();
    }

    std::deque<ModelOp> issued;
    std::deque<int> expected;
    int mismatches = 0;
    int compared = 0;
    int model_hits = 0;
    std::string first;
    bool sweep_held = false;
    bool sweep_yield = false;
    uint32_t held_index = 0;
    uint64_t last_fill_clock = ~0ull;
    uint32_t last_fill_set = 0;
    uint32_t last_fill_way = 0;
    uint64_t clock = 0;
    for (int cycle = 0; cycle < 40000; cycle++) {
      idle_inputs();
      uint32_t slot = 90 + bench_.below(3);
      uint32_t current = model_shadow(slot, ~0ull);
      ModelOp op;
      bool installing = bench_.chance(0.25);
      if (installing) {
        Key key = key_in_set(bench_.below(2), slot, bench_.chance(0.15) ? (current + 255) & 255 : current,
                             bench_.below(20));
        uint32_t ctx = bench_.below(4);
        install(key, ctx);
        op.kind = 2;
        op.key = key;
        op.ctx = ctx;
      }
      if (!sweep_held && bench_.chance(0.08)) {
        sweep_held = true;
        held_index = bench_.chance(0.9) ? (bench_.below(kWays) << 4) | bench_.below(2) : 256 + bench_.below(1792);
      }
      if (sweep_held) {
        dut->sweep_valid = 1;
        dut->sweep_index = held_index;
      }
      bool looking = bench_.chance(0.7);
      Key look_key = key_in_set(bench_.below(2), slot, bench_.chance(0.2) ? (current + 255) & 255 : current,
                                bench_.below(20));
      int nibble = static_cast<int>(bench_.below(64));
      if (looking) look(look_key, nibble);
      if (bench_.chance(0.03)) {
        commit(slot, (current + 1) & 255);
        broadcasts_.push_back({clock, slot, (current + 1) & 255});
      }
      // a metadata step that took a lookup's slot leaves the next one to a lookup
      bool meta_step = held_index < 256;
      bool sweep_taken = sweep_held && !installing && !(meta_step && looking && sweep_yield);
      if (sweep_taken && meta_step && looking) {
        sweep_yield = true;
      } else if (looking && !installing) {
        sweep_yield = false;
      }
      if (sweep_taken) {
        sweep_held = false;
        if (held_index < 256) {
          op.kind = 3;
          op.set = held_index & 15;
          op.way = held_index >> 4;
        }
      }
      if (op.kind == 0 && looking) {
        op.kind = 1;
        op.key = look_key;
        op.nibble = nibble;
      }
      op.looked = op.kind == 1;
      issued.push_back(op);

      bench_.settle();
      if (!bench_.tick()) assertions_clean_ = false;
      clock++;

      // the operation issued a clock ago, now that the broadcasts of this clock are known
      if (issued.size() >= 2) {
        const ModelOp& due = issued.front();
        uint64_t issue = clock - 2;
        bool filled = false;
        uint32_t filled_way = 0;
        int result = -1;
        if (due.kind == 3 && last_fill_clock + 1 == issue && last_fill_set == due.set && last_fill_way == due.way) {
          ModelWay& way = model_[due.set][due.way];
          for (const Broadcast& b : broadcasts_) {
            if (b.slot == way.slot && b.clock == issue + 1 && b.version != way.version) way.valid = false;
          }
        } else if (due.kind != 0) {
          result = model_apply(due, issue, &filled, &filled_way);
        }
        if (filled) {
          last_fill_clock = issue;
          last_fill_set = set_of(due.key);
          last_fill_way = filled_way;
        }
        expected.push_back(due.looked ? result : -2);
        issued.pop_front();
      }

      // the answer of the operation issued three clocks ago
      if (expected.size() >= 2) {
        int want = expected.front();
        expected.pop_front();
        bool looked = want != -2;
        bool seen_hit = dut->m_look_valid && dut->m_look_hit;
        bool ok = bool(dut->m_look_valid) == looked;
        if (ok && looked) {
          ok = seen_hit == (want >= 0) && (!seen_hit || int(dut->m_look_code) == want);
          compared++;
          model_hits += want >= 0;
        }
        if (!ok) {
          if (mismatches == 0) {
            char text[200];
            std::snprintf(text, sizeof text, "clock %llu: model %s, cache valid %d hit %d code %d",
                          static_cast<unsigned long long>(clock - 3),
                          want == -2 ? "no lookup" : want < 0 ? "miss" : ("hit code " + std::to_string(want)).c_str(),
                          int(dut->m_look_valid), int(dut->m_look_hit), int(dut->m_look_code));
            first = text;
          }
          mismatches++;
        }
      }
    }
    idle_inputs();
    for (int i = 0; i < 8; i++) {
      bench_.settle();
      if (!bench_.tick()) assertions_clean_ = false;
    }
    part_mode_ = 0;
    for (int ctx = 0; ctx < kContexts; ctx++) way_mask_[ctx] = 0xffff;
    drive_config();
    std::printf("model: %d lookups compared, %d hits, %d mismatches\n", compared, model_hits, mismatches);
    finish_case("model_lookups", mismatches == 0 && model_hits > 0,
                std::to_string(mismatches) + " mismatches of " + std::to_string(compared) + (first.empty() ? "" : ", first at " + first));
  }

  // random lookups, installs, sweeps and broadcasts over a few sets; every hit must carry
  // the code installed for its line
  void random_test() {
    Vdut* dut = bench_.dut();
    int hits_before = hits_;
    for (int clock = 0; clock < 20000; clock++) {
      uint32_t set = bench_.below(3);
      uint32_t slot = 80 + bench_.below(4);
      Key key = key_in_set(set, slot, shadow_[slot], bench_.below(24));
      bool installing = bench_.chance(0.3);
      if (installing) install(key, bench_.below(kContexts));
      if (bench_.chance(0.7)) look(key, static_cast<int>(bench_.below(64)));
      if (!installing && bench_.chance(0.05)) {
        dut->sweep_valid = 1;
        dut->sweep_index = bench_.below(2048);
      }
      if (bench_.chance(0.002)) commit(slot, (shadow_[slot] + 1) & 255);
      step();
    }
    run(8);
    finish_case("random_codes", wrong_ == 0 && hits_ > hits_before,
                std::to_string(hits_ - hits_before) + " hits, " + std::to_string(wrong_) + " wrong");
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string known;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--known") known = argv[i + 1];
  }
  Smoke smoke(20261220u);
  return smoke.run(known);
}
