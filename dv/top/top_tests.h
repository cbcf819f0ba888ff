#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "top_env.h"

namespace top {

struct Options {
  std::string test;
  std::string name;
  std::string known;
  uint32_t seed = 1;
  uint64_t quads = 65536;
  uint32_t weight = 1;
  uint32_t beat_cap = 0;
};

using TestFunction = bool (*)(TopEnv&, const Options&, std::string*);

// Changes a surface before its first commit, for instance by moving it into a translated
// address space, and gives the register writes that must come before that commit.
using SurfacePrepare = std::function<std::vector<std::pair<uint32_t, uint32_t>>(Surface*)>;

bool settle(TopEnv& env, std::string* why);
bool expect(bool condition, const std::string& what, std::string* why);
uint32_t read_errors(TopEnv& env);
Quad random_quad(TopEnv& env, const std::vector<Surface>& surfaces);
void queue_random_config(TopEnv& env);
int set_random_profile(TopEnv& env, uint64_t seed);
bool swap_under_traffic(TopEnv& env, const Surface& first, const Surface& twin);
bool configure(TopEnv& env, const std::vector<std::pair<uint32_t, uint32_t>>& writes);
Surface compressed_surface(TopEnv& env, uint32_t slot, uint32_t width, uint32_t height, uint32_t context);
void write_tile(TopEnv& env, const Surface& surface, uint32_t tile_x, uint32_t tile_y, int kind);
void read_all(TopEnv& env, const Surface& surface, int port);
void print_coded_reads(const TopEnv& env);

// A VERSION write is answered 9 clocks after its W transfer unless it is held. The scrubber
// may look up its records first, so a write answered within this many clocks counts as not held.
constexpr uint64_t kUnheldLimit = 32;
constexpr uint64_t kHoldBound = 10264;
// write path latency on top of the hold bound
constexpr uint64_t kHoldSlack = 64;
constexpr uint32_t kSweepSteps = 2048;

uint64_t percentile(std::vector<uint64_t> values, double fraction);

// Another context's work beside the compositor's isolation workload. It is called every clock
// of the measured phase, which ends when it returns true.
using IsolationLoad = std::function<bool()>;

// The compositor's isolation workload with the streamer, or with the load when one is given,
// then alone for as many quads, judged against the isolation target.
bool compare_isolation(TopEnv& env, const Options& options, const std::string& beside, const IsolationLoad& load,
                       std::string* why, const SurfacePrepare& prepare = nullptr);

// quality of service
bool test_fairness(TopEnv& env, const Options& options, std::string* why);
bool run_fairness(TopEnv& env, const Options& options, std::string* why, const SurfacePrepare& prepare);
bool test_isolation(TopEnv& env, const Options& options, std::string* why);
bool test_quota(TopEnv& env, const Options& options, std::string* why);
bool test_progress_xbar(TopEnv& env, const Options& options, std::string* why);
bool test_progress_memory(TopEnv& env, const Options& options, std::string* why);

// throughput trace on a started block
bool run_throughput(TopEnv& env, const Options& options, std::string* why, const SurfacePrepare& prepare = nullptr);

// versions, the scrubber and partition rewrites
bool test_partition_rewrite(TopEnv& env, const Options& options, std::string* why);
bool test_wrap_traffic(TopEnv& env, const Options& options, std::string* why);
bool test_version_race(TopEnv& env, const Options& options, std::string* why);
bool test_wrap_outstanding(TopEnv& env, const Options& options, std::string* why);
bool test_wrap_blocked_port(TopEnv& env, const Options& options, std::string* why);
bool test_scrub_reset(TopEnv& env, const Options& options, std::string* why);
bool test_held_channel(TopEnv& env, const Options& options, std::string* why);
bool test_scrub_rate(TopEnv& env, const Options& options, std::string* why);
bool test_throughput_scrub(TopEnv& env, const Options& options, std::string* why);
bool test_held_isolation(TopEnv& env, const Options& options, std::string* why);

// cases of the version protocol model and the commit point review
bool test_commit_refill(TopEnv& env, const Options& options, std::string* why);
bool test_commit_walk(TopEnv& env, const Options& options, std::string* why);

// compression
bool test_random_compressed(TopEnv& env, const Options& options, std::string* why);
bool test_upscaler_compressed(TopEnv& env, const Options& options, std::string* why);
bool test_fill_cost(TopEnv& env, const Options& options, std::string* why);
bool run_fill_cost(TopEnv& env, std::string* why, const SurfacePrepare& prepare);

// contention: blocked contexts, statistics and settings rewritten under load
bool test_head_of_line(TopEnv& env, const Options& options, std::string* why);
bool test_stats_exact(TopEnv& env, const Options& options, std::string* why);
bool test_qos_rewrite(TopEnv& env, const Options& options, std::string* why);
bool test_quota_rewrite(TopEnv& env, const Options& options, std::string* why);
bool test_partition_burst(TopEnv& env, const Options& options, std::string* why);
bool test_xbar_rewrite(TopEnv& env, const Options& options, std::string* why);

// the exact commit point
bool test_commit_desc_miss(TopEnv& env, const Options& options, std::string* why);
bool test_commit_back_to_back(TopEnv& env, const Options& options, std::string* why);
bool test_commit_every_base(TopEnv& env, const Options& options, std::string* why);
bool test_commit_held_input(TopEnv& env, const Options& options, std::string* why);
bool test_commit_at_b(TopEnv& env, const Options& options, std::string* why);
bool test_commit_wrap_held(TopEnv& env, const Options& options, std::string* why);

// address translation
bool test_xlate_mixed(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_pages(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_faults(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_walk_error(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_invalidate(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_settings(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_reset(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_meta_fault(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_meta_open(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_id_hold(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_fill_cost(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_isolation(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_fairness(TopEnv& env, const Options& options, std::string* why);
bool test_xlate_throughput(TopEnv& env, const Options& options, std::string* why);

}  // namespace top
