#include <algorithm>
#include <cstdlib>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "../common/report.h"
#include "../common/packets.h"
#include "../common/tile_format.h"
#include "../model/lossless.h"

namespace {

constexpr int kContexts = 8;
constexpr int kEntries = 64;
constexpr int kL1s = 8;
constexpr int kMissIds = 32;
constexpr int kTagDelay = 8;
constexpr int kSlots = 1024;
constexpr uint64_t kWatchdog = 2000000;

using namespace packet;

constexpr uint32_t kClear = 0x5a5a5a5au;
constexpr uint64_t kMetaBase = 0x2000000000ull;
constexpr int kLookDelay = 3;
constexpr int kMetaDoneDelay = 3;
// clocks from a planned tile read to the translation fault that ends it
constexpr int kFaultDelay = 30;

uint8_t memory_byte(uint64_t address) {
  uint32_t value = static_cast<uint32_t>(address) * 0x9e3779b1u;
  value ^= static_cast<uint32_t>(address >> 32) * 0x85ebca6bu;
  value ^= value >> 15;
  value *= 0x2c1b3c6du;
  value ^= value >> 13;
  return static_cast<uint8_t>(value);
}

struct Request {
  int l1 = 0;
  int miss = 0;
  int slot = 0;
  int version = 0;
  int ctx = 0;
  bool comp = false;
  uint32_t tile = 0;
  int line = 0;
  int half = 0;
  bool outdated = false;
};

struct Op {
  bool valid = false;
  Request request;
  bool outdated = false;
};

struct Read {
  int id = 0;
  bool meta = false;
  int beats = 8;
  uint64_t addr = 0;
  uint32_t tile = 0;
  int ctx = 0;
  int next_beat = 0;
  uint64_t ready_cycle = 0;
  int error_beat = -1;
  int pause_beat = -1;
  uint64_t pause_until = 0;
};

struct InstallDone {
  int entry;
  uint64_t due;
};

// allocation rule of the interface specification, one request at a time
struct QuotaModel {
  int quota[kContexts];
  int floor[kContexts];
  int used[kContexts] = {};
  int free_entries = kEntries;

  bool may_allocate(int ctx) const {
    if (free_entries == 0 || used[ctx] >= quota[ctx]) return false;
    int reserve = std::max(floor[ctx], 1);
    if (used[ctx] < reserve) return true;
    int shortfall = 0;
    for (int other = 0; other < kContexts; other++) {
      if (other == ctx) continue;
      shortfall += std::max(0, std::max(floor[other], 1) - used[other]);
    }
    return free_entries > shortfall;
  }

  void allocate(int ctx) {
    used[ctx]++;
    free_entries--;
  }
};

class Smoke {
 public:
  explicit Smoke(uint32_t seed) : bench_(seed), pipe_(kTagDelay) {
    for (int c = 0; c < kContexts; c++) {
      quota_[c] = 64;
      floor_[c] = 0;
    }
    for (int s = 0; s < kSlots; s++) shadow_[s] = 0;
  }

  int run() {
    reset();
    merge_test();
    error_test();
    outdated_test();
    broadcast_test();
    compressed_test();
    queued_metadata_test();
    fill_cost_test();
    mixed_stream_test();
    quota_test();
    floor_test();
    random_test();
    random_compressed_test();
    reset_test();
    file_full_test();
    leak_test();
    fault_test();
    return tally_.finish();
  }

 private:
  Bench bench_;
  Tally tally_;
  std::deque<Op> pipe_;
  std::deque<Request> xbar_[kContexts];
  int xbar_pointer_ = 0;
  int quota_[kContexts];
  int floor_[kContexts];
  int shadow_[kSlots];
  bool miss_busy_[kL1s][kMissIds] = {};
  std::map<int, Request> outstanding_;
  std::map<int, Read> reads_;
  std::map<int, Read> behind_;
  std::map<uint32_t, int> codes_;
  std::set<uint32_t> meta_resident_;
  std::set<uint64_t> meta_error_lines_;
  std::deque<std::pair<bool, uint32_t>> look_pipe_;
  std::deque<std::pair<uint64_t, int>> meta_done_queue_;
  std::map<uint64_t, int> meta_read_count_;
  int meta_installs_ = 0;
  int err_meta_pulses_ = 0;
  std::deque<InstallDone> done_queue_;
  std::map<uint32_t, int> read_count_;
  std::map<std::pair<uint32_t, int>, int> install_count_;
  std::set<uint32_t> error_tiles_;
  std::map<uint32_t, int> error_beat_plan_;
  std::map<uint32_t, std::pair<int, int>> pause_plan_;
  std::set<uint32_t> no_install_tiles_;
  std::set<uint32_t> fault_plan_;
  std::deque<std::pair<uint64_t, int>> fault_queue_;
  uint64_t hold_mask_ = 0;
  std::map<int, std::pair<bool, std::vector<uint8_t>>> answers_;
  int answer_count_ = 0;
  std::vector<std::pair<uint64_t, int>> fill_log_;
  int error_count_ = 0;
  int read_ctx_count_[kContexts] = {};
  int err_read_pulses_ = 0;
  int err_decode_pulses_ = 0;
  int comp_issued_ = 0;
  int blocked_seen_ = 0;
  int pending_bcast_slot_ = -1;
  bool beats_held_ = false;
  uint32_t read_ready_mask_ = 0xff;
  double fill_ready_chance_ = 1.0;
  double inst_ready_chance_ = 1.0;
  double retry_ready_chance_ = 1.0;
  double error_chance_ = 0.0;
  int inst_done_delay_ = 4;
  int latency_min_ = 4;
  int latency_span_ = 20;
  double beat_chance_ = 0.85;
  bool beats_in_order_ = false;
  std::map<uint32_t, std::vector<uint8_t>> payloads_;
  Failures failures_;
  bool assertions_clean_ = true;

  static int key_of(int l1, int miss) { return l1 * kMissIds + miss; }

  // metadata of tile t is nibble t & 1 of byte kMetaBase + t / 2, raw unless the case sets a code
  static uint64_t meta_addr_of(uint32_t tile) { return kMetaBase + tile / 2; }

  // the clear value differs from tile to tile, so a value taken from another entry shows
  static uint32_t clear_of(uint32_t tile) { return kClear ^ (tile * 0x9e3779b1u); }

  int code_of(uint32_t tile) const {
    auto found = codes_.find(tile);
    return found == codes_.end() ? 8 : found->second;
  }

  uint8_t meta_byte(uint64_t address) const {
    uint32_t tile = static_cast<uint32_t>((address - kMetaBase) * 2);
    return static_cast<uint8_t>(code_of(tile) | code_of(tile + 1) << 4);
  }

  // coded tiles keep their payload here, every other byte is the hash
  uint8_t tile_byte(uint64_t address) const {
    auto found = payloads_.find(static_cast<uint32_t>(address >> 8));
    if (found != payloads_.end() && (address & 0xff) < found->second.size()) return found->second[address & 0xff];
    return memory_byte(address);
  }

  uint8_t expected_byte(uint32_t tile, bool comp, uint64_t address) const {
    int code = code_of(tile);
    if (comp && code == 0) return static_cast<uint8_t>(clear_of(tile) >> (8 * (address % 4)));
    if (comp && code >= 1 && code <= 7) {
      const std::vector<uint8_t>& payload = payloads_.at(tile);
      uint8_t decoded[ctc::kTileBytes];
      if (!ctc::decode_tile(static_cast<uint8_t>(code), payload.data(), payload.size(), clear_of(tile), decoded)) return 0;
      return decoded[address & 0xff];
    }
    return tile_byte(address);
  }

  bool error_required(const Request& request) const {
    if (!request.comp) return false;
    return code_of(request.tile) > 8 || meta_error_lines_.count(meta_addr_of(request.tile) & ~uint64_t(31));
  }

  bool error_expected(const Request& request) const {
    return error_tiles_.count(request.tile) || error_required(request);
  }

  void fail(const std::string& message) { failures_.add(message); }

  void apply_config() {
    uint64_t quota = 0;
    uint64_t floor = 0;
    for (int c = 0; c < kContexts; c++) {
      quota |= static_cast<uint64_t>(quota_[c] & 0x7f) << (7 * c);
      floor |= static_cast<uint64_t>(floor_[c] & 0x7f) << (7 * c);
    }
    bench_.dut()->cfg_quota = quota;
    bench_.dut()->cfg_floor = floor;
  }

  void reset() {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->enable = 0;
    dut->s_miss_valid = 0;
    dut->s_beat_valid = 0;
    dut->s_fault_valid = 0;
    dut->id_hold = 0;
    dut->s_inst_done_valid = 0;
    dut->s_look_valid = 0;
    dut->s_meta_inst_done_valid = 0;
    dut->m_meta_inst_ready = 1;
    dut->bcast_valid = 0;
    dut->m_rd_ready = 0;
    dut->m_fill_ready = 0;
    dut->m_inst_ready = 0;
    dut->m_retry_ready = 0;
    apply_config();
    for (int i = 0; i < 4; i++) bench_.tick();
    dut->rst_n = 1;
    int wait = 0;
    while (!dut->init_done && wait < 100) {
      bench_.tick();
      wait++;
    }
    tally_.record("init_done", dut->init_done, "init_done never rose");
    dut->enable = 1;
    bench_.tick();
  }

  static void pack(const Request& request, uint32_t* words) {
    for (int w = 0; w < kReqWords; w++) words[w] = 0;
    packet::pack(words, kReqL1, request.l1);
    packet::pack(words, kReqMissId, request.miss);
    packet::pack(words, kReqSlot, request.slot);
    packet::pack(words, kReqVersion, request.version);
    packet::pack(words, kReqCtx, request.ctx);
    packet::pack(words, kReqComp, request.comp);
    packet::pack(words, kReqClear, clear_of(request.tile));
    packet::pack(words, kReqTile, request.tile);
    packet::pack(words, kReqLine, request.line);
    packet::pack(words, kReqSector, request.half);
    packet::pack(words, kReqMetaAddr, meta_addr_of(request.tile));
    packet::pack(words, kReqMetaNibble, request.tile & 1);
    packet::pack(words, kReqOutdated, request.outdated);
  }

  static Request unpack(const uint32_t* words) {
    auto get = [&](Field field) { return packet::unpack(words, field); };
    Request request;
    request.l1 = static_cast<int>(get(kReqL1));
    request.miss = static_cast<int>(get(kReqMissId));
    request.slot = static_cast<int>(get(kReqSlot));
    request.version = static_cast<int>(get(kReqVersion));
    request.ctx = static_cast<int>(get(kReqCtx));
    request.comp = get(kReqComp);
    request.tile = static_cast<uint32_t>(get(kReqTile));
    request.line = static_cast<int>(get(kReqLine));
    request.half = static_cast<int>(get(kReqSector));
    request.outdated = get(kReqOutdated);
    return request;
  }

  // a new L1 miss, queued at the crossbar
  bool issue(int l1, int ctx, int slot, int version, uint32_t tile, int line, int half,
             bool comp = false, bool outdated = false) {
    int miss = -1;
    for (int m = 0; m < kMissIds; m++) {
      if (!miss_busy_[l1][m]) {
        miss = m;
        break;
      }
    }
    if (miss < 0) return false;
    miss_busy_[l1][miss] = true;
    Request request;
    request.l1 = l1;
    request.miss = miss;
    request.slot = slot;
    request.version = version;
    request.ctx = ctx;
    request.comp = comp;
    request.tile = tile;
    request.line = line;
    request.half = half;
    request.outdated = outdated;
    outstanding_[key_of(l1, miss)] = request;
    xbar_[ctx].push_back(request);
    if (comp) comp_issued_++;
    return true;
  }

  bool idle() const {
    if (!outstanding_.empty() || !reads_.empty() || !done_queue_.empty() || !behind_.empty() ||
        !meta_done_queue_.empty() || !fault_queue_.empty())
      return false;
    for (const Op& op : pipe_) {
      if (op.valid) return false;
    }
    for (int c = 0; c < kContexts; c++) {
      if (!xbar_[c].empty()) return false;
    }
    return true;
  }

  void step() {
    Vdut* dut = bench_.dut();
    uint64_t now = bench_.cycle();

    // tag pipeline output
    const Op& head = pipe_.back();
    dut->s_miss_valid = head.valid;
    dut->s_miss_outdated = head.outdated;
    uint32_t words[kReqWords];
    pack(head.request, words);
    for (int w = 0; w < kReqWords; w++) dut->s_miss_data[w] = words[w];

    // memory beats
    dut->s_beat_valid = 0;
    Read* beat_read = nullptr;
    if (!beats_held_ && bench_.chance(beat_chance_)) {
      std::vector<Read*> eligible;
      for (auto& item : reads_) {
        Read& read = item.second;
        if (read.ready_cycle > now) continue;
        if (read.next_beat == read.pause_beat && now < read.pause_until) continue;
        eligible.push_back(&read);
      }
      if (!eligible.empty()) {
        beat_read = eligible[bench_.below(static_cast<uint32_t>(eligible.size()))];
        if (beats_in_order_) {
          for (Read* read : eligible) {
            if (read->ready_cycle < beat_read->ready_cycle) beat_read = read;
          }
        }
        uint32_t beat_words[8];
        uint64_t base = beat_read->addr + 32u * beat_read->next_beat;
        for (int w = 0; w < 8; w++) {
          uint32_t value = 0;
          for (int b = 0; b < 4; b++) {
            uint64_t address = base + 4 * w + b;
            uint8_t byte = beat_read->meta ? meta_byte(address) : tile_byte(address);
            value |= uint32_t(byte) << (8 * b);
          }
          beat_words[w] = value;
        }
        dut->s_beat_valid = 1;
        dut->s_beat_id = beat_read->id;
        for (int w = 0; w < 8; w++) dut->s_beat_data[w] = beat_words[w];
        dut->s_beat_error = beat_read->next_beat == beat_read->error_beat;
        dut->s_beat_last = beat_read->next_beat == beat_read->beats - 1;
      }
    }

    // translation faults and ID holds
    dut->s_fault_valid = 0;
    if (!fault_queue_.empty() && fault_queue_.front().first <= now) {
      dut->s_fault_valid = 1;
      dut->s_fault_id = fault_queue_.front().second;
    }
    dut->id_hold = hold_mask_;

    // install answers
    dut->s_inst_done_valid = 0;
    if (!done_queue_.empty() && done_queue_.front().due <= now) {
      dut->s_inst_done_valid = 1;
      dut->s_inst_done_entry = done_queue_.front().entry;
    }

    // metadata lookups answer three clocks after they leave, metadata installs a few after
    dut->s_look_valid = 0;
    dut->s_look_hit = 0;
    dut->s_look_code = 0;
    if (look_pipe_.size() >= size_t(kLookDelay)) {
      auto look = look_pipe_.front();
      look_pipe_.pop_front();
      if (look.first) {
        dut->s_look_valid = 1;
        dut->s_look_hit = meta_resident_.count(look.second) ? 1 : 0;
        dut->s_look_code = code_of(look.second);
      }
    }
    dut->m_meta_inst_ready = 1;
    dut->s_meta_inst_done_valid = 0;
    if (!meta_done_queue_.empty() && meta_done_queue_.front().first <= now) {
      dut->s_meta_inst_done_valid = 1;
      dut->s_meta_inst_done_tag = meta_done_queue_.front().second;
      meta_done_queue_.pop_front();
    }

    // broadcast
    dut->bcast_valid = pending_bcast_slot_ >= 0;
    dut->bcast_slot = pending_bcast_slot_ >= 0 ? pending_bcast_slot_ : 0;

    dut->m_rd_ready = read_ready_mask_;
    dut->m_fill_ready = bench_.chance(fill_ready_chance_);
    dut->m_inst_ready = bench_.chance(inst_ready_chance_);
    bench_.settle();

    // one operation enters the tag pipeline per clock: install, retry, then new request
    bool inst_take = dut->m_inst_valid && dut->m_inst_ready;
    dut->m_retry_ready = !inst_take && bench_.chance(retry_ready_chance_);
    bench_.settle();
    bool retry_take = dut->m_retry_valid && dut->m_retry_ready;

    Op entering;
    if (retry_take) {
      uint32_t retry_words[kReqWords];
      for (int w = 0; w < kReqWords; w++) retry_words[w] = dut->m_retry_data[w];
      entering.valid = true;
      entering.request = unpack(retry_words);
    } else if (!inst_take) {
      for (int k = 0; k < kContexts; k++) {
        int ctx = (xbar_pointer_ + k) % kContexts;
        if (xbar_[ctx].empty() || ((dut->ctx_blocked >> ctx) & 1)) continue;
        entering.valid = true;
        entering.request = xbar_[ctx].front();
        xbar_[ctx].pop_front();
        xbar_pointer_ = (ctx + 1) % kContexts;
        break;
      }
    }
    if (entering.valid) {
      entering.outdated = entering.request.outdated ||
                          entering.request.version != shadow_[entering.request.slot];
    }
    if (dut->ctx_blocked) blocked_seen_ |= dut->ctx_blocked;

    // samples before the edge
    bool fill_take = dut->m_fill_valid && dut->m_fill_ready;
    uint32_t fill_words[17] = {};
    if (fill_take) {
      for (int w = 0; w < 17; w++) fill_words[w] = dut->m_fill_data[w];
    }
    int inst_entry = dut->m_inst_entry;
    int inst_line = dut->m_inst_line;
    uint32_t inst_tile = dut->m_inst_tile;
    uint32_t inst_words[32] = {};
    if (inst_take) {
      for (int w = 0; w < 32; w++) inst_words[w] = dut->m_inst_data[w];
    }
    bool read_take = dut->m_rd_valid;
    int read_id = dut->m_rd_id;
    int read_ctx = dut->m_rd_ctx;
    uint64_t read_addr = dut->m_rd_addr;
    int read_len = dut->m_rd_len;
    if (dut->err_read) err_read_pulses_++;
    if (dut->err_decode) err_decode_pulses_++;
    if (dut->err_meta_read) err_meta_pulses_++;
    look_pipe_.push_back({dut->m_look_valid != 0, head.request.tile});
    if (dut->m_meta_inst_valid) {
      meta_installs_++;
      meta_done_queue_.push_back({now + kMetaDoneDelay, static_cast<int>(dut->m_meta_inst_tag)});
    }

    if (getenv("MSHR_TRACE")) {
      if (dut->s_miss_valid) std::printf("%lu miss l1 %d tile %x out %d\n", (unsigned long)now, head.request.l1, head.request.tile, head.outdated);
      if (read_take) std::printf("%lu read id %d addr %lx\n", (unsigned long)now, read_id, (unsigned long)read_addr);
      if (inst_take) std::printf("%lu inst entry %d line %d tile %x\n", (unsigned long)now, inst_entry, inst_line, inst_tile);
      if (fill_take) std::printf("%lu fill %x\n", (unsigned long)now, fill_words[0] & 0x1ff);
    }
    if (!bench_.tick()) assertions_clean_ = false;
    if (bench_.cycle() > kWatchdog) fail("watchdog");

    // state after the edge
    pipe_.pop_back();
    pipe_.push_front(entering);
    if (pending_bcast_slot_ >= 0) pending_bcast_slot_ = -1;
    if (dut->s_inst_done_valid) done_queue_.pop_front();
    if (dut->s_fault_valid) fault_queue_.pop_front();

    if (beat_read) {
      beat_read->next_beat++;
      if (beat_read->next_beat == beat_read->beats) {
        int id = beat_read->id;
        reads_.erase(id);
        auto second = behind_.find(id);
        if (second != behind_.end()) {
          second->second.ready_cycle = std::max<uint64_t>(second->second.ready_cycle, bench_.cycle() + 1);
          reads_[id] = second->second;
          behind_.erase(second);
        }
      }
    }

    if (read_take) {
      bool meta = read_addr >= kMetaBase;
      uint32_t read_tile = static_cast<uint32_t>(read_addr >> 8);
      int code = code_of(read_tile);
      bool short_read = !meta && codes_.count(read_tile) && code >= 1 && code <= 7 && read_len == code - 1;
      if (meta ? read_len != 0 : (read_len != 7 && !short_read)) fail("read length");
      if ((read_addr & (meta ? 0x1f : 0xff)) != 0) fail("read address alignment");
      bool behind_meta = reads_.count(read_id) && reads_[read_id].meta && !meta && !behind_.count(read_id);
      if (reads_.count(read_id) && !behind_meta) fail("read ID reissued while outstanding");
      Read read;
      read.id = read_id;
      read.meta = meta;
      read.beats = read_len + 1;
      read.addr = read_addr;
      read.tile = meta ? 0xffffffffu : static_cast<uint32_t>(read_addr >> 8);
      if (meta) {
        meta_read_count_[read_addr]++;
        if (meta_error_lines_.count(read_addr)) read.error_beat = 0;
      }
      read.ctx = read_ctx;
      read.ready_cycle = bench_.cycle() + latency_min_ + bench_.below(latency_span_);
      auto planned = error_beat_plan_.find(read.tile);
      if (planned != error_beat_plan_.end()) {
        read.error_beat = planned->second;
        error_beat_plan_.erase(planned);
      } else if (!meta && bench_.chance(error_chance_)) {
        read.error_beat = static_cast<int>(bench_.below(static_cast<uint32_t>(read.beats)));
      }
      if (read.error_beat >= 0 && !meta) error_tiles_.insert(read.tile);
      auto pause = pause_plan_.find(read.tile);
      if (pause != pause_plan_.end()) {
        read.pause_beat = pause->second.first;
        read.pause_until = bench_.cycle() + pause->second.second;
        pause_plan_.erase(pause);
      }
      if (!meta && fault_plan_.count(read.tile)) {
        fault_plan_.erase(read.tile);
        error_tiles_.insert(read.tile);
        no_install_tiles_.insert(read.tile);
        fault_queue_.push_back({bench_.cycle() + kFaultDelay, read_id});
      } else if (behind_meta) {
        behind_[read_id] = read;
      } else {
        reads_[read_id] = read;
      }
      if (!meta) read_count_[read.tile]++;
      read_ctx_count_[read_ctx]++;
    }

    if (inst_take) {
      install_count_[{inst_tile, inst_line}]++;
      if (no_install_tiles_.count(inst_tile)) fail("install of a tile that must not install");
      uint64_t base = (static_cast<uint64_t>(inst_tile) << 8) + 128u * inst_line;
      for (int b = 0; b < 128; b++) {
        uint8_t seen = static_cast<uint8_t>(inst_words[b / 4] >> (8 * (b % 4)));
        if (seen != expected_byte(inst_tile, codes_.count(inst_tile) != 0, base + b)) {
          fail("install data");
          break;
        }
      }
      done_queue_.push_back({inst_entry, bench_.cycle() + inst_done_delay_});
    }

    if (fill_take) {
      int l1 = static_cast<int>(packet::unpack(fill_words, kFillL1));
      int miss = static_cast<int>(packet::unpack(fill_words, kFillMissId));
      bool error = packet::unpack(fill_words, kFillError);
      auto found = outstanding_.find(key_of(l1, miss));
      if (found == outstanding_.end()) {
        fail("fill for a miss that is not outstanding");
      } else {
        const Request& request = found->second;
        std::vector<uint8_t> data(64);
        for (int b = 0; b < 64; b++) {
          data[b] = static_cast<uint8_t>(wide_port::field(fill_words, kFillDataLsb + 8 * b, 8));
        }
        if (error) {
          if (!error_expected(request)) fail("error fill without a failed read or a bad code");
        } else {
          if (error_required(request)) fail("compressed request answered with data");
          uint64_t base = (static_cast<uint64_t>(request.tile) << 8) + 128u * request.line + 64u * request.half;
          for (int b = 0; b < 64; b++) {
            if (data[b] != expected_byte(request.tile, request.comp, base + b)) {
              fail("fill data");
              break;
            }
          }
        }
        answers_[key_of(l1, miss)] = {error, data};
        answer_count_++;
        fill_log_.push_back({bench_.cycle(), request.line});
        error_count_ += error;
        miss_busy_[l1][miss] = false;
        outstanding_.erase(found);
      }
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  // installs trail the fills, so the slice must stay quiet for a while
  bool run_until_idle(int limit) {
    int quiet = 0;
    for (int i = 0; i < limit; i++) {
      quiet = (idle() && !bench_.dut()->m_inst_valid) ? quiet + 1 : 0;
      if (quiet > 40) return true;
      step();
    }
    return false;
  }

  void finish_case(const std::string& name, bool ok, const std::string& detail) {
    // a decode error needs a compressed tile, so raw misses never raise err_decode
    if (err_decode_pulses_ > comp_issued_)
      fail("err_decode pulsed " + std::to_string(err_decode_pulses_) + " times for " +
           std::to_string(comp_issued_) + " compressed misses");
    bool clean = failures_.ok() && assertions_clean_;
    std::string message = detail;
    if (!failures_.ok()) message = failures_.first() + (detail.empty() ? "" : "; " + detail);
    if (!assertions_clean_) message += "; assertion failed";
    if (!detail.empty()) std::printf("%s: %s\n", name.c_str(), detail.c_str());
    tally_.record(name, ok && clean, message);
    failures_.clear();
    assertions_clean_ = true;
  }

  void clear_counts() {
    read_count_.clear();
    install_count_.clear();
    answers_.clear();
    answer_count_ = 0;
    fill_log_.clear();
    error_count_ = 0;
    for (int c = 0; c < kContexts; c++) read_ctx_count_[c] = 0;
    err_read_pulses_ = 0;
    err_decode_pulses_ = 0;
    comp_issued_ = 0;
    blocked_seen_ = 0;
    meta_read_count_.clear();
    meta_installs_ = 0;
    err_meta_pulses_ = 0;
  }

  // eight L1s ask for all four sectors of one tile in consecutive clocks
  void merge_test() {
    clear_counts();
    uint32_t tile = 0x00123400u;
    inst_done_delay_ = 60;
    pause_plan_[tile] = {0, 60};
    for (int l1 = 0; l1 < kL1s; l1++) {
      issue(l1, 0, 3, 1, tile, (l1 >> 1) & 1, l1 & 1);
      issue(l1, 0, 3, 1, tile, 1 - ((l1 >> 1) & 1), 1 - (l1 & 1));
    }
    shadow_[3] = 1;
    run(80);
    // a late target, merged while the installs are still out
    issue(5, 0, 3, 1, tile, 1, 0);
    bool idle_ok = run_until_idle(4000);
    inst_done_delay_ = 4;
    bool one_read = read_count_[tile] == 1;
    bool installs = install_count_[{tile, 0}] == 1 && install_count_[{tile, 1}] == 1;
    bool answered = answer_count_ == 17;
    bool no_error = error_count_ == 0;
    // the eight targets of each line leave on consecutive clocks
    uint64_t first[2] = {~uint64_t(0), ~uint64_t(0)};
    uint64_t last[2] = {0, 0};
    for (size_t i = 0; i + 1 < fill_log_.size(); i++) {
      int line = fill_log_[i].second;
      first[line] = std::min(first[line], fill_log_[i].first);
      last[line] = std::max(last[line], fill_log_[i].first);
    }
    bool streamed = fill_log_.size() == 17 && last[0] - first[0] == 7 && last[1] - first[1] == 7;
    char detail[160];
    std::snprintf(detail, sizeof(detail), "reads %d, installs %d/%d, answers %d, line spans %d/%d",
                  read_count_[tile], install_count_[{tile, 0}], install_count_[{tile, 1}], answer_count_,
                  static_cast<int>(last[0] - first[0] + 1), static_cast<int>(last[1] - first[1] + 1));
    finish_case("merge_across_l1s_and_lines",
                idle_ok && one_read && installs && answered && no_error && streamed, detail);
  }

  // beats 0 to 3 arrive and line 0 is served, then beat 5 fails
  void error_test() {
    clear_counts();
    uint32_t tile = 0x00222200u;
    shadow_[4] = 2;
    error_beat_plan_[tile] = 5;
    pause_plan_[tile] = {4, 80};
    no_install_tiles_.insert(tile);
    int line0_keys[2];
    int line1_keys[2];
    issue(0, 1, 4, 2, tile, 0, 0);
    line0_keys[0] = key_of(0, 0);
    issue(1, 1, 4, 2, tile, 0, 1);
    line0_keys[1] = key_of(1, 0);
    issue(2, 1, 4, 2, tile, 1, 0);
    line1_keys[0] = key_of(2, 0);
    issue(3, 1, 4, 2, tile, 1, 1);
    line1_keys[1] = key_of(3, 0);
    bool idle_ok = run_until_idle(4000);
    bool line0_data = true;
    bool line1_error = true;
    for (int k : line0_keys) line0_data = line0_data && answers_.count(k) && !answers_[k].first;
    for (int k : line1_keys) line1_error = line1_error && answers_.count(k) && answers_[k].first;
    bool no_install = install_count_[{tile, 0}] == 0 && install_count_[{tile, 1}] == 0;
    bool pulse = err_read_pulses_ == 1;
    finish_case("error_after_partial_service", idle_ok && line0_data && line1_error && no_install && pulse,
                "err_read pulses " + std::to_string(err_read_pulses_));

    // the failed entry is gone, so the tile is fetched again
    clear_counts();
    no_install_tiles_.erase(tile);
    error_tiles_.erase(tile);
    issue(4, 1, 4, 2, tile, 1, 1);
    idle_ok = run_until_idle(4000);
    bool refetch = read_count_[tile] == 1 && answer_count_ == 1 && error_count_ == 0;
    finish_case("refetch_after_error", idle_ok && refetch && install_count_[{tile, 1}] == 1, "");
  }

  // an outdated request allocates its own entry, which installs nothing
  void outdated_test() {
    clear_counts();
    uint32_t tile = 0x00333300u;
    shadow_[7] = 5;
    issue(0, 2, 7, 5, tile, 0, 0, false, true);
    run(3);
    issue(1, 2, 7, 5, tile, 0, 0);
    bool idle_ok = run_until_idle(4000);
    bool two_reads = read_count_[tile] == 2;
    bool installs = install_count_[{tile, 0}] == 1 && install_count_[{tile, 1}] == 1;
    finish_case("outdated_allocates_privately", idle_ok && two_reads && installs && answer_count_ == 2,
                "reads " + std::to_string(read_count_[tile]) + ", installs " +
                    std::to_string(install_count_[{tile, 0}]) + "/" +
                    std::to_string(install_count_[{tile, 1}]) + ", answers " +
                    std::to_string(answer_count_) + (idle_ok ? "" : ", not idle"));
  }

  // a broadcast of the slot outdates the entry in flight even when the version is kept
  void broadcast_test() {
    clear_counts();
    uint32_t tile = 0x00444400u;
    shadow_[9] = 8;
    pause_plan_[tile] = {0, 150};
    issue(0, 2, 9, 8, tile, 1, 0);
    run(30);
    pending_bcast_slot_ = 9;
    run(5);
    issue(1, 2, 9, 8, tile, 1, 0);
    bool idle_ok = run_until_idle(4000);
    bool two_reads = read_count_[tile] == 2;
    bool installs = install_count_[{tile, 0}] == 1 && install_count_[{tile, 1}] == 1;
    finish_case("broadcast_outdates_entry", idle_ok && two_reads && installs && answer_count_ == 2,
                "reads " + std::to_string(read_count_[tile]) + ", installs " +
                    std::to_string(install_count_[{tile, 0}]));
  }

  void compressed_test() {
    // resident metadata: a constant tile reads nothing, a reserved code fails
    clear_counts();
    uint32_t constant = 0x00555500u;
    uint32_t reserved = 0x00555502u;
    codes_[constant] = 0;
    codes_[reserved] = 9;
    meta_resident_.insert(constant);
    meta_resident_.insert(reserved);
    shadow_[11] = 0;
    issue(2, 3, 11, 0, constant, 0, 1, true);
    issue(3, 3, 11, 0, constant, 1, 0, true);
    issue(4, 3, 11, 0, reserved, 1, 1, true);
    bool idle_ok = run_until_idle(2000);
    bool answers = answer_count_ == 3 && error_count_ == 1;
    bool no_read = read_count_[constant] == 0 && read_count_[reserved] == 0 && meta_read_count_.empty();
    bool installs = install_count_[{constant, 0}] == 1 && install_count_[{constant, 1}] == 1 &&
                    !install_count_.count({reserved, 0});
    finish_case("compressed_resident_metadata", idle_ok && answers && no_read && installs && err_decode_pulses_ > 0,
                "answers " + std::to_string(answer_count_) + ", errors " + std::to_string(error_count_));

    // missing metadata: one metadata read and the tile read behind it under the same ID, and the
    // second tile of the line waits on that read
    clear_counts();
    uint32_t first = 0x00555600u;
    uint32_t second = 0x00555601u;
    codes_[first] = 8;
    codes_[second] = 0;
    issue(2, 3, 11, 0, first, 0, 0, true);
    issue(3, 3, 11, 0, second, 1, 1, true);
    idle_ok = run_until_idle(4000);
    uint64_t line = meta_addr_of(first) & ~uint64_t(31);
    bool one_meta = meta_read_count_.size() == 1 && meta_read_count_[line] == 1;
    bool tile_reads = read_count_[first] == 1 && read_count_[second] == 1;
    finish_case("compressed_missing_metadata",
                idle_ok && one_meta && tile_reads && answer_count_ == 2 && error_count_ == 0 && meta_installs_ == 1,
                "metadata reads " + std::to_string(meta_read_count_[line]) + ", metadata installs " +
                    std::to_string(meta_installs_));

    // SLVERR on the metadata read fails every entry waiting on the line and installs nothing
    clear_counts();
    uint32_t broken = 0x00555700u;
    uint32_t neighbour = 0x00555703u;
    meta_error_lines_.insert(meta_addr_of(broken) & ~uint64_t(31));
    issue(2, 3, 11, 0, broken, 0, 0, true);
    issue(5, 3, 11, 0, neighbour, 1, 0, true);
    idle_ok = run_until_idle(4000);
    bool failed = answer_count_ == 2 && error_count_ == 2 && err_meta_pulses_ > 0;
    bool nothing = install_count_.empty() && meta_installs_ == 0;
    finish_case("compressed_metadata_error", idle_ok && failed && nothing,
                "errors " + std::to_string(error_count_) + ", err_meta_read pulses " + std::to_string(err_meta_pulses_));
    meta_error_lines_.clear();
  }

  // Compressed misses on separate metadata lines queue up in one context while its read port is
  // held, then leave back to back, so every metadata read after the first is issued by an entry
  // that reached the head of its queue in the clock before.
  void queued_metadata_test() {
    clear_counts();
    const int kQueued = 12;
    const int ctx = 2;
    const int slot = 90;
    std::vector<uint64_t> lines;
    read_ready_mask_ = 0xff & ~(1u << ctx);
    for (int index = 0; index < kQueued; index++) {
      uint32_t tile = 0x05600000u + 64u * index;
      if (index % 3 == 2) {
        place_coded(tile, 4);
      } else {
        codes_[tile] = index % 3 == 0 ? 8 : 0;
      }
      lines.push_back(meta_addr_of(tile) & ~uint64_t(31));
      issue(index % kL1s, ctx, slot, shadow_[slot], tile, index & 1, (index >> 1) & 1, true);
    }
    run(60);
    bool held = meta_read_count_.empty() && read_ctx_count_[ctx] == 0;
    read_ready_mask_ = 0xff;
    bool idle_ok = run_until_idle(8000);
    bool each_once = meta_read_count_.size() == lines.size();
    for (uint64_t line : lines) {
      if (meta_read_count_[line] != 1) each_once = false;
    }
    finish_case("queued_metadata_reads",
                idle_ok && held && each_once && answer_count_ == kQueued && error_count_ == 0,
                "metadata reads " + std::to_string(meta_read_count_.size()) + " of " + std::to_string(kQueued) +
                    ", answers " + std::to_string(answer_count_));
  }

  // a coded tile of the given code, with channel widths chosen so the encoder picks that code
  void place_coded(uint32_t tile, int code) {
    static const uint32_t kWidths[8][4] = {{0, 0, 0, 0}, {1, 1, 1, 0}, {2, 2, 2, 1}, {3, 3, 3, 2},
                                      {4, 4, 4, 3}, {5, 5, 5, 4}, {6, 6, 6, 5}, {7, 7, 7, 6}};
    uint8_t raw[ctc::kTileBytes];
    tile_format::texels_with_widths(kWidths[code], [this](uint32_t limit) { return bench_.below(limit); }, raw);
    ctc::EncodedTile encoded = ctc::encode_tile(raw, clear_of(tile));
    if (encoded.code != code) fail("testbench encoder chose code " + std::to_string(encoded.code));
    codes_[tile] = encoded.code;
    payloads_[tile] = encoded.payload;
  }

  // clocks from a miss entering the crossbar queue to its fill, one miss alone in the unit
  uint64_t fill_clocks(uint32_t tile, int line, int half, bool comp) {
    clear_counts();
    uint64_t start = bench_.cycle();
    issue(0, 0, 12, 0, tile, line, half, comp);
    if (!run_until_idle(4000) || fill_log_.empty() || error_count_ != 0) {
      fail("fill cost miss not answered cleanly");
      return 0;
    }
    return fill_log_.front().first - start;
  }

  // memory with a fixed latency and a beat every clock, so only the unit's own clocks differ
  void fill_cost_test() {
    latency_min_ = 100;
    latency_span_ = 1;
    beat_chance_ = 1.0;
    shadow_[12] = 0;
    struct Variant {
      const char* name;
      int code;
      bool resident;
    };
    const Variant variants[] = {{"code 8, metadata resident", 8, true},  {"code 7, metadata resident", 7, true},
                                {"code 4, metadata resident", 4, true},  {"code 1, metadata resident", 1, true},
                                {"code 0, metadata resident", 0, true},  {"code 8, metadata missing", 8, false},
                                {"code 4, metadata missing", 4, false},  {"code 1, metadata missing", 1, false}};
    uint32_t next_tile = 0x00777000u;
    int64_t worst_resident = INT64_MIN;
    int64_t worst_missing = INT64_MIN;
    for (int sector = 0; sector < 4; sector++) {
      int line = sector >> 1;
      int half = sector & 1;
      uint64_t raw = fill_clocks(next_tile++, line, half, false);
      std::printf("fill_cost: sector %d, raw miss %llu clocks\n", sector, static_cast<unsigned long long>(raw));
      for (const Variant& variant : variants) {
        // the first tile of a metadata line reads it; tiles are spaced so that every line is new
        uint32_t tile = next_tile;
        next_tile += 64;
        if (variant.code >= 1 && variant.code <= 7) {
          place_coded(tile, variant.code);
        } else {
          codes_[tile] = variant.code;
        }
        if (variant.resident) meta_resident_.insert(tile);
        int64_t extra = static_cast<int64_t>(fill_clocks(tile, line, half, true)) - static_cast<int64_t>(raw);
        std::printf("fill_cost: sector %d, %s: %+lld clocks\n", sector, variant.name, static_cast<long long>(extra));
        int64_t& worst = variant.resident ? worst_resident : worst_missing;
        worst = std::max(worst, extra);
      }
    }
    latency_min_ = 4;
    latency_span_ = 20;
    beat_chance_ = 0.85;
    finish_case("fill_cost_within_four_clocks", worst_resident <= 4 && worst_missing <= 4,
                "worst extra clocks " + std::to_string(worst_resident) + " with metadata resident, " +
                    std::to_string(worst_missing) + " with it missing");
  }

  // raw, coded and constant tiles mixed, memory a beat every clock and reads returned oldest
  // first: the unit must keep up with memory, so the run takes little more than its beats. One sector is asked per tile, because
  // the tag pipeline carries the two installs of every tile too, and four requests and two
  // installs a tile would make the requests, not the unit, the limit.
  void mixed_stream_test() {
    const int kMixedTiles = 256;
    const int kMixedLatency = 60;
    clear_counts();
    latency_min_ = kMixedLatency;
    latency_span_ = 1;
    beat_chance_ = 1.0;
    beats_in_order_ = true;
    shadow_[13] = 0;
    const int kinds[] = {-1, 8, 4, 0, 7, -1, 2, 8};
    uint64_t beats = 0;
    std::vector<std::pair<uint32_t, bool>> tiles;
    for (int i = 0; i < kMixedTiles; i++) {
      uint32_t tile = 0x00888000u + 2 * i;
      int kind = kinds[i % 8];
      bool comp = kind >= 0;
      if (comp) {
        if (kind >= 1 && kind <= 7) {
          place_coded(tile, kind);
        } else {
          codes_[tile] = kind;
        }
        meta_resident_.insert(tile);
      }
      beats += !comp || kind == 8 ? 8 : static_cast<uint64_t>(kind);
      tiles.push_back({tile, comp});
    }
    uint64_t start = bench_.cycle();
    size_t next = 0;
    while (next < tiles.size()) {
      int sector = static_cast<int>(next % 4);
      if (issue(static_cast<int>(next % kL1s), 4, 13, 0, tiles[next].first, sector >> 1, sector & 1,
                tiles[next].second)) {
        next++;
      }
      step();
    }
    bool idle_ok = run_until_idle(20000);
    // the first beat cannot arrive before the memory latency
    uint64_t clocks = fill_log_.empty() ? 0 : fill_log_.back().first - start - kMixedLatency;
    double rate = clocks ? double(beats) / double(clocks) : 0.0;
    latency_min_ = 4;
    latency_span_ = 20;
    beat_chance_ = 0.85;
    beats_in_order_ = false;
    char detail[160];
    std::snprintf(detail, sizeof(detail), "%llu beats in %llu clocks, %.3f beats per clock",
                  static_cast<unsigned long long>(beats), static_cast<unsigned long long>(clocks), rate);
    finish_case("mixed_stream_keeps_up", idle_ok && answer_count_ == kMixedTiles && error_count_ == 0 && rate >= 0.95,
                detail);
  }

  // quota of 4: four reads go out while memory holds the data, the rest wait and retry
  void quota_test() {
    clear_counts();
    quota_[1] = 4;
    apply_config();
    run(4);
    beats_held_ = true;
    shadow_[20] = 0;
    for (int i = 0; i < 10; i++) issue(i % kL1s, 1, 20, 0, 0x01000000u + i, i & 1, 0);
    run(200);
    bool capped = read_ctx_count_[1] == 4;
    bool blocked = (blocked_seen_ >> 1) & 1;
    bool blocked_now = (bench_.dut()->ctx_blocked >> 1) & 1;
    int reads_while_held = read_ctx_count_[1];
    beats_held_ = false;
    bool idle_ok = run_until_idle(20000);
    bool all = read_ctx_count_[1] == 10 && answer_count_ == 10 && bench_.dut()->ctx_blocked == 0;
    quota_[1] = 64;
    apply_config();
    run(4);
    finish_case("quota_caps_and_retries", capped && blocked && blocked_now && idle_ok && all,
                "reads while held " + std::to_string(reads_while_held) + ", total " +
                    std::to_string(read_ctx_count_[1]));
  }

  // context 3 holds a floor of 8 while context 2 floods the slice
  void floor_test() {
    clear_counts();
    floor_[3] = 8;
    apply_config();
    run(4);
    beats_held_ = true;
    QuotaModel model;
    for (int c = 0; c < kContexts; c++) {
      model.quota[c] = quota_[c];
      model.floor[c] = floor_[c];
    }
    int expect_flood = 0;
    for (int i = 0; i < 64; i++) {
      if (model.may_allocate(2)) {
        model.allocate(2);
        expect_flood++;
      }
    }
    int expect_floor = 0;
    for (int i = 0; i < 8; i++) {
      if (model.may_allocate(3)) {
        model.allocate(3);
        expect_floor++;
      }
    }
    bool expect_other = model.may_allocate(5);

    for (int i = 0; i < 64; i++) issue(i % kL1s, 2, 21, 0, 0x02000000u + i, 0, i & 1);
    run(400);
    int flood_reads = read_ctx_count_[2];
    for (int i = 0; i < 8; i++) issue(i, 3, 22, 0, 0x03000000u + i, 1, 1);
    run(100);
    int floor_reads = read_ctx_count_[3];
    issue(0, 5, 23, 0, 0x04000000u, 0, 0);
    run(60);
    int other_reads = read_ctx_count_[5];
    bool ctx2_blocked = (bench_.dut()->ctx_blocked >> 2) & 1;
    beats_held_ = false;
    bool idle_ok = run_until_idle(40000);
    floor_[3] = 0;
    apply_config();
    run(4);
    char detail[200];
    std::snprintf(detail, sizeof(detail), "flood %d/%d, floor %d/%d, other %d/%d", flood_reads,
                  expect_flood, floor_reads, expect_floor, other_reads, expect_other ? 1 : 0);
    finish_case("floor_reserved_under_flood",
                flood_reads == expect_flood && floor_reads == expect_floor &&
                    other_reads == (expect_other ? 1 : 0) && ctx2_blocked && idle_ok &&
                    answer_count_ == 73,
                detail);
  }

  // compressed misses of every kind, half of them with resident metadata, mixed with raw
  // misses, read errors, backpressure and commits
  void random_compressed_test() {
    clear_counts();
    random_rates(0.02);
    for (int c = 0; c < kContexts; c++) {
      quota_[c] = 16;
      floor_[c] = 0;
    }
    apply_config();
    run(4);
    const int kinds[] = {0, 1, 3, 4, 7, 8, 8, 9};
    for (int ctx = 0; ctx < 4; ctx++) {
      for (uint32_t index = 0; index < 48; index++) {
        uint32_t tile = 0x05400000u + ctx * 0x1000 + index;
        int kind = kinds[bench_.below(8)];
        if (kind >= 1 && kind <= 7) {
          place_coded(tile, kind);
        } else {
          codes_[tile] = kind;
        }
        if (bench_.chance(0.5)) meta_resident_.insert(tile);
      }
    }
    int issued = 0;
    int compressed = 0;
    while (issued < 4000 && bench_.cycle() < kWatchdog) {
      if (bench_.chance(0.6)) {
        int l1 = static_cast<int>(bench_.below(kL1s));
        int ctx = static_cast<int>(bench_.below(4));
        int slot = 70 + ctx;
        bool comp = bench_.chance(0.8);
        uint32_t tile = comp ? 0x05400000u + ctx * 0x1000 + bench_.below(48) : 0x05300000u + ctx * 0x100 + bench_.below(16);
        if (issue(l1, ctx, slot, shadow_[slot], tile, static_cast<int>(bench_.below(2)),
                  static_cast<int>(bench_.below(2)), comp)) {
          issued++;
          compressed += comp;
        }
      }
      random_bump(70);
      step();
    }
    bool idle_ok = run_until_idle(100000);
    default_rates();
    for (int c = 0; c < kContexts; c++) quota_[c] = 64;
    apply_config();
    char detail[200];
    std::snprintf(detail, sizeof(detail), "%d misses (%d compressed), %d answers, %d errors, %zu metadata reads",
                  issued, compressed, answer_count_, error_count_, meta_read_count_.size());
    finish_case("random_compressed_traffic", idle_ok && answer_count_ == issued, detail);
  }

  // ready rates, memory errors and latency of the random tests, and their defaults
  void random_rates(double error_chance) {
    fill_ready_chance_ = 0.7;
    inst_ready_chance_ = 0.8;
    retry_ready_chance_ = 0.8;
    error_chance_ = error_chance;
    latency_min_ = 10;
    latency_span_ = 120;
  }

  void default_rates() {
    fill_ready_chance_ = 1.0;
    inst_ready_chance_ = 1.0;
    retry_ready_chance_ = 1.0;
    error_chance_ = 0.0;
    latency_min_ = 4;
    latency_span_ = 20;
  }

  // now and then a commit of one of four slots, half of them with a new version
  void random_bump(int first_slot) {
    if (bench_.chance(0.002)) {
      int slot = first_slot + static_cast<int>(bench_.below(4));
      pending_bcast_slot_ = slot;
      if (bench_.chance(0.5)) shadow_[slot] = (shadow_[slot] + 1) & 0xff;
    }
  }

  void random_test() {
    clear_counts();
    random_rates(0.03);
    quota_[0] = 12;
    quota_[1] = 20;
    quota_[2] = 6;
    quota_[3] = 40;
    floor_[0] = 8;
    floor_[1] = 2;
    floor_[2] = 0;
    floor_[3] = 4;
    apply_config();
    run(4);
    int issued = 0;
    int target = 6000;
    while (issued < target && bench_.cycle() < kWatchdog) {
      if (bench_.chance(0.6)) {
        int l1 = static_cast<int>(bench_.below(kL1s));
        int ctx = static_cast<int>(bench_.below(4));
        int slot = 40 + ctx;
        uint32_t tile = 0x05000000u + ctx * 0x100 + bench_.below(24);
        if (issue(l1, ctx, slot, shadow_[slot], tile, static_cast<int>(bench_.below(2)),
                  static_cast<int>(bench_.below(2)))) {
          issued++;
        }
      }
      random_bump(40);
      step();
    }
    bool idle_ok = run_until_idle(100000);
    default_rates();
    char detail[200];
    std::snprintf(detail, sizeof(detail), "%d misses, %d answers, %d errors, blocked mask 0x%x", issued,
                  answer_count_, error_count_, blocked_seen_);
    finish_case("random_traffic", idle_ok && answer_count_ == issued, detail);
  }

  // reset in the middle of traffic, then a miss in the first clock after it
  void reset_test() {
    clear_counts();
    fill_ready_chance_ = 0.7;
    error_chance_ = 0.03;
    for (int i = 0; i < 400; i++) {
      if (bench_.chance(0.6)) {
        int ctx = static_cast<int>(bench_.below(4));
        issue(static_cast<int>(bench_.below(kL1s)), ctx, 40 + ctx, shadow_[40 + ctx],
              0x07000000u + bench_.below(32), static_cast<int>(bench_.below(2)),
              static_cast<int>(bench_.below(2)));
      }
      step();
    }
    fill_ready_chance_ = 1.0;
    error_chance_ = 0.0;

    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->s_miss_valid = 0;
    dut->s_beat_valid = 0;
    dut->s_inst_done_valid = 0;
    dut->bcast_valid = 0;
    bool quiet = true;
    for (int i = 0; i < 3; i++) {
      bench_.tick();
      dut->m_rd_ready = 0xff;
      bench_.settle();
      quiet = quiet && !dut->m_fill_valid && !dut->m_inst_valid && !dut->m_retry_valid &&
              !dut->m_rd_valid && dut->ctx_blocked == 0;
    }
    outstanding_.clear();
    reads_.clear();
    behind_.clear();
    look_pipe_.clear();
    meta_done_queue_.clear();
    done_queue_.clear();
    error_beat_plan_.clear();
    pause_plan_.clear();
    for (auto& op : pipe_) op.valid = false;
    for (int c = 0; c < kContexts; c++) xbar_[c].clear();
    for (int l1 = 0; l1 < kL1s; l1++) {
      for (int m = 0; m < kMissIds; m++) miss_busy_[l1][m] = false;
    }
    dut->rst_n = 1;

    // placed at the tag pipeline output, so it reaches s_miss in the first clock
    Request request;
    request.l1 = 6;
    request.miss = 9;
    request.slot = 50;
    request.ctx = 2;
    request.tile = 0x08000000u;
    request.line = 1;
    request.half = 1;
    miss_busy_[6][9] = true;
    outstanding_[key_of(6, 9)] = request;
    pipe_.back().valid = true;
    pipe_.back().request = request;
    pipe_.back().outdated = false;
    clear_counts();
    bool idle_ok = run_until_idle(4000);
    bool served = answer_count_ == 1 && error_count_ == 0 && read_count_[request.tile] == 1;
    finish_case("reset_in_traffic", quiet && idle_ok && served, quiet ? "" : "output valid during reset");
  }

  int reads_total() const {
    int total = 0;
    for (int c = 0; c < kContexts; c++) total += read_ctx_count_[c];
    return total;
  }

  // eight contexts take all 64 entries while memory holds the data, and one more miss waits
  void file_full_test() {
    clear_counts();
    run(4);
    beats_held_ = true;
    for (int i = 0; i < kEntries; i++) {
      int ctx = i % kContexts;
      issue(ctx, ctx, 24 + ctx, shadow_[24 + ctx], 0x09000000u + i, 0, 0);
    }
    run(400);
    int reads_full = reads_total();
    issue(0, 0, 24, shadow_[24], 0x09000000u + kEntries, 1, 0);
    run(100);
    int reads_waiting = reads_total();
    beats_held_ = false;
    bool idle_ok = run_until_idle(40000);
    finish_case("file_full_miss_waits",
                reads_full == kEntries && reads_waiting == kEntries && idle_ok &&
                    answer_count_ == kEntries + 1 && reads_total() == kEntries + 1,
                "reads " + std::to_string(reads_full) + " when full, " + std::to_string(reads_waiting) +
                    " after one more miss");
  }

  // after all traffic every entry must be free again
  void leak_test() {
    clear_counts();
    for (int c = 0; c < kContexts; c++) {
      quota_[c] = 64;
      floor_[c] = 0;
    }
    apply_config();
    run(4);
    beats_held_ = true;
    QuotaModel model;
    for (int c = 0; c < kContexts; c++) {
      model.quota[c] = 64;
      model.floor[c] = 0;
    }
    int expect = 0;
    for (int i = 0; i < 64; i++) {
      if (model.may_allocate(6)) {
        model.allocate(6);
        expect++;
      }
    }
    for (int i = 0; i < 64; i++) issue(i % kL1s, 6, 60, 0, 0x06000000u + i, 0, 0);
    run(400);
    int reads = read_ctx_count_[6];
    beats_held_ = false;
    bool idle_ok = run_until_idle(40000);
    finish_case("no_entry_leaked", reads == expect && idle_ok && answer_count_ == 64,
                "reads " + std::to_string(reads) + " of " + std::to_string(expect));
  }

  // A translation fault ends the tile read of an entry with one free slot in its context's
  // quota, while every ID is held. The targets fail without an install or err_read, and the
  // next miss of the context allocates only after the hold drops.
  void fault_test() {
    clear_counts();
    quota_[5] = 1;
    apply_config();
    run(4);
    uint32_t tile = 0x00777700u;
    uint32_t next_tile = 0x00777800u;
    shadow_[30] = 3;
    fault_plan_.insert(tile);
    hold_mask_ = ~uint64_t(0);
    issue(0, 5, 30, 3, tile, 0, 0);
    issue(1, 5, 30, 3, tile, 1, 1);
    run(10);
    issue(2, 5, 30, 3, next_tile, 0, 1);
    run(kFaultDelay + 200);
    int errors_held = error_count_;
    int answers_held = answer_count_;
    int reads_held = read_ctx_count_[5];
    hold_mask_ = 0;
    bool idle_ok = run_until_idle(4000);
    bool failed = errors_held == 2 && answers_held == 2 && err_read_pulses_ == 0;
    bool held = reads_held == 1;
    bool next = read_ctx_count_[5] == 2 && answer_count_ == 3 && error_count_ == 2 &&
                install_count_[{tile, 0}] == 0 && install_count_[{tile, 1}] == 0 &&
                install_count_[{next_tile, 0}] == 1;
    no_install_tiles_.erase(tile);
    error_tiles_.erase(tile);
    quota_[5] = 64;
    apply_config();
    run(4);
    finish_case("translation_fault_and_hold", idle_ok && failed && held && next,
                "errors " + std::to_string(errors_held) + " of " + std::to_string(answers_held) +
                    " answers while held, reads while held " + std::to_string(reads_held) +
                    ", err_read pulses " + std::to_string(err_read_pulses_));
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_argument(argc, argv, 20261220u);
  Smoke smoke(seed);
  return smoke.run();
}
