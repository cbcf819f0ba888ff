#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "harness.h"
#include "page_table.h"
#include "reference.h"
#include "registers.h"
#include "report.h"

namespace top {

using namespace ctc;
using wide_port::field;
using wide_port::set_field;

constexpr int kPorts = 8;
constexpr int kSlices = 4;
constexpr uint64_t kInitLimit = 2048;
constexpr int kLaneBits = 512;
constexpr int kCoordBits = 16;
// XLATE_DRAIN_EXTRA of the translation unit manual
constexpr uint64_t kXlateDrainExtra = 5;

struct Request {
  Quad quad;
  int tag = 0;
};

struct Pending {
  Quad quad;
  int tag = 0;
  uint64_t accepted = 0;
  uint64_t serial = 0;
};

class TextureClient {
 public:
  double valid_rate = 0.8;
  double ready_rate = 0.8;
  std::deque<Request> queue;
  std::deque<Pending> inflight;
  bool offering = false;
  Request offer;
  bool ready = false;
  bool held = false;
  QuadResponse held_response;
  uint64_t accepted = 0;
  uint64_t answered = 0;
  uint64_t first_accept = UINT64_MAX;
  uint64_t last_accept = 0;
  // first clock in which the response at the head was valid
  uint64_t presented = 0;

  bool busy() const { return offering || !queue.empty() || !inflight.empty(); }
  void clear() {
    queue.clear();
    inflight.clear();
    offering = false;
    held = false;
  }
};

struct AxilOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool check = true;
  std::function<void(uint32_t resp, uint32_t data)> done;
};

class AxilDriver {
 public:
  int max_delay = 3;
  double b_ready_rate = 0.7;
  double r_ready_rate = 0.7;
  std::deque<AxilOp> writes;
  std::deque<AxilOp> reads;

  bool write_busy = false;
  AxilOp write_op;
  uint64_t write_start = 0;
  int aw_wait = 0;
  int w_wait = 0;
  bool aw_done = false;
  bool w_done = false;
  uint64_t aw_clock = 0;
  uint64_t w_clock = 0;
  bool b_seen = false;
  uint64_t b_first = 0;
  RegisterAccess write_expect;
  bool b_ready = false;

  bool read_busy = false;
  AxilOp read_op;
  int ar_wait = 0;
  bool ar_done = false;
  bool r_ready = false;
  RegisterAccess read_early;

  bool idle() const { return !write_busy && !read_busy && writes.empty() && reads.empty(); }
  void clear() {
    writes.clear();
    reads.clear();
    write_busy = false;
    read_busy = false;
  }
};

struct Surface {
  uint32_t slot = 0;
  Descriptor descriptor;
  uint32_t width = 0;
  uint32_t height = 0;

  uint64_t data_bytes() const { return uint64_t((height + 7) / 8) * descriptor.pitch * 512; }
};

// beats returned per context, for the statistics check
struct Counts {
  uint64_t fill_beats[kNumContexts] = {};
};

// tile reads of compressed surfaces by the rule that allowed them
struct CodedReads {
  uint64_t code_length = 0;
  uint64_t raw = 0;
  uint64_t own_line = 0;
  uint64_t line_in_flight = 0;
};

class TopEnv {
 public:
  explicit TopEnv(uint32_t seed);

  Bench bench;
  MemoryImage memory;
  PageTables tables{memory};
  Reference reference{memory};
  RegisterModel registers;
  std::vector<std::unique_ptr<AxiMemory>> memories;
  TextureClient port[kPorts];
  AxilDriver axil;
  Counts counts;
  CodedReads coded_reads;
  std::string error;
  uint64_t watchdog_limit = 20000;
  uint64_t init_clock = 0;
  uint64_t release_clock = 0;

  // called for every response after it was checked, and for the first clock of every B
  std::function<void(int port, const Pending&, const QuadResponse&, uint64_t clock)> on_answer;
  std::function<void(const AxilOp&, uint64_t clock)> on_b;
  // a response to compare against something stricter than the reference
  std::function<bool(int port, const Pending&, const QuadResponse&, std::string* why)> extra_check;
  // a test that drives AXI4-Lite itself: the first is called after the driver has set the
  // channel inputs and may overwrite them, the second replaces the driver's own checks
  std::function<void(Vdut*)> axil_drive;
  std::function<void(Vdut*, uint64_t clock)> axil_observe;

  // With drain_bound set, the B of every write that invalidates translations must come by
  // max(E + 2, T) + kXlateDrainExtra. E is the later of its AW and W transfers, and T the last
  // beat of any read of a named context accepted before B.
  bool drain_bound = false;
  uint64_t drain_writes = 0;
  uint64_t drain_waited = 0;
  int64_t drain_delay_max = INT64_MIN;

  Vdut* dut() { return bench.dut(); }
  uint64_t now() const { return bench.cycle(); }
  bool ok() const { return error.empty(); }
  void fail(const std::string& what);

  // reset for some clocks, then the init walk; with hold_access, a quad on every port and
  // an AXI4-Lite write and read are offered from the clock reset ends
  bool start(int reset_clocks = 6, bool hold_access = false);
  void begin_reset();
  void release(bool hold_access);
  bool wait_init();
  bool initialized() const { return initialized_; }
  void step();
  bool run(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  bool idle() const;
  bool drain(uint64_t limit = 200000);
  void idle_clocks(int clocks);
  void note_progress() { progress_clock_ = now(); }

  // configuration
  void queue_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF, bool check = true,
                   std::function<void(uint32_t, uint32_t)> done = nullptr);
  void queue_read(uint32_t address, bool check = true, std::function<void(uint32_t, uint32_t)> done = nullptr);
  bool write_reg(uint32_t address, uint32_t data, uint32_t strobe = 0xF, uint32_t* resp = nullptr);
  bool read_reg(uint32_t address, uint32_t* data, uint32_t* resp = nullptr);
  bool read_stat(int context, int counter, uint64_t* value);
  void queue_commit(uint32_t slot, const Descriptor& descriptor, bool all_words = false);
  bool commit(uint32_t slot, const Descriptor& descriptor, bool all_words = false);

  // surfaces and traffic
  Surface make_surface(uint32_t slot, uint32_t texel, uint32_t width, uint32_t height, uint32_t context);
  void fill_random(const Surface& surface);
  Surface copy_layout(const Surface& surface);
  uint64_t allocate(uint64_t bytes);
  // addresses of a virtual space, never read as they are
  uint64_t allocate_virtual(uint64_t bytes);
  enum RegionKind { kRawData, kCodedData, kMetadata, kPageTable };
  // a region of physical memory; the data of a translated surface names the virtual address
  // of its first byte, by which its reads are judged
  void add_region(uint64_t first, uint64_t bytes, int context, RegionKind kind, uint64_t virtual_first = UINT64_MAX,
                  const Descriptor* layout = nullptr);
  void remove_region(uint64_t first) { regions_.erase(first); }
  // the data and metadata areas of a compressed surface, whose reads are judged by tile code
  void add_coded_surface(const Surface& surface);
  // reads of surfaces made before this call fail, for work abandoned by a reset
  void retire_regions();
  // context of the surface or metadata area holding an address, -1 outside every one
  int context_of(uint64_t address) const;
  // kind, context and virtual address of a physical address, false outside every region
  bool describe(uint64_t address, RegionKind* kind, int* context, uint64_t* virtual_address) const;
  Quad bilinear(const Surface& surface, uint32_t u, uint32_t v) const;
  Quad scattered(const Surface& surface);
  void issue(int port_index, const Quad& quad, int tag = 0);
  void set_backpressure(double valid_rate, double ready_rate);
  void set_memory(int latency_min, int latency_max, double ar_ready_rate, double beat_rate);
  uint64_t total_answered() const;

  uint32_t random_word() { return bench.word(); }
  uint32_t below(uint32_t limit) { return bench.below(limit); }
  bool chance(double probability) { return bench.chance(probability); }

 private:
  void drive();
  void observe(uint64_t clock);
  void observe_texture(uint64_t clock);
  void observe_axil(uint64_t clock);
  void observe_memory(uint64_t clock);
  void check_quiet(uint64_t clock);
  void probe_combinational();
  void note_cap(uint32_t cap, uint64_t clock);
  void note_translation(const RegisterAccess& access, uint64_t clock);
  void open_drain(uint32_t mask, uint64_t clock);
  void note_last_beat(int slice, uint64_t serial, int context);
  struct Region {
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t virtual_first = 0;
    int context = 0;
    RegionKind kind = kRawData;
    bool retired = false;
    Descriptor layout;
  };
  // reads of one memory port that decide whether a tile read could be made without its code
  struct PortReads {
    std::map<uint32_t, AxiReadRecord> last_by_id;
    std::map<uint64_t, uint64_t> metadata_issued;
    std::map<uint64_t, uint64_t> code_length_issued;
    // reads outstanding under each ID, by serial
    struct Outstanding {
      int context = 0;
      bool walk = false;
      uint64_t issued = 0;
    };
    std::map<uint32_t, std::map<uint64_t, Outstanding>> by_id;
  };
  const Region* region_of(uint64_t address) const;
  void check_read(int slice, const AxiReadRecord& read);
  void check_id_owner(int slice, const AxiReadRecord& read, int context, bool walk, const std::string& what);
  void check_coded_read(int slice, const AxiReadRecord& read, const Region& region, const std::string& what);

  bool in_reset_ = true;
  int reset_edges_ = 0;
  bool initialized_ = false;
  uint64_t progress_clock_ = 0;
  uint64_t serial_ = 0;
  int held_delay_ = -1;
  uint64_t next_base_ = 0;
  uint64_t next_virtual_ = 0;
  uint32_t cap_now_ = 256;
  uint32_t cap_next_ = 256;
  uint64_t cap_switch_ = 0;
  std::map<uint64_t, Region> regions_;
  PortReads port_reads_[kSlices];

  // writes waiting for the drain bound, and the last beat seen of each context
  struct DrainWait {
    uint32_t address = 0;
    uint32_t mask = 0;
    uint64_t executed = 0;
    uint64_t response = 0;
    uint64_t last_beat = 0;
    std::set<std::pair<int, uint64_t>> reads;
  };
  void close_drain(const DrainWait& wait);
  uint64_t context_last_beat_[kNumContexts] = {};
  std::vector<DrainWait> drain_waits_;
};

}  // namespace top
