// ============================================================================
// tb_tests_perf.cpp
// Throughput, full sets, exhaustion and reset scenarios
// ============================================================================
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "Vcvh_top.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace single_completion {
namespace {

// ----------------------------------------------------------------------------
// Tracker exhaustion while a set is full
// ----------------------------------------------------------------------------
// Twenty-four cores each store to their own line of one set, twice the ways.
// The first twelve hold the ways while memory answers, so the other twelve
// are retried for the full set while trackers are still plentiful, and then
// wait for a way with their reservations. All 32 cores then flood the slice
// with misses to other sets, so every tracker is in use while the set is
// still full.
constexpr int      kFullSlice  = 0;
constexpr int      kFullSet    = 40 % TB_SF_SETS;
constexpr int      kSetCores   = 2 * kWays;
constexpr int      kFlood      = 40;
constexpr uint64_t kSetStart   = 150;
constexpr uint64_t kFloodStart = 300;
constexpr int      kFewOpen    = 32;

struct FullSetTally {
  std::map<std::pair<int, int>, std::pair<uint64_t, bool>> open;
  int set_retries     = 0;
  int set_retries_few = 0;
  int other_retries   = 0;
  int set_resv        = 0;
  int resv_on_full    = 0;
  int grants          = 0;
} tally;

uint64_t full_set_line(int index) { return make_line(kFullSlice, kFullSet, static_cast<uint64_t>(6000 + index)); }

uint64_t flood_line(int core, int index) {
  int n   = core * kFlood + index;
  int set = n % TB_SF_SETS;
  if (set == kFullSet) set = (set + 1) % TB_SF_SETS;
  return make_line(kFullSlice, set, static_cast<uint64_t>(5000 + n / TB_SF_SETS));
}

int open_lines_in_full_set(uint64_t except) {
  int count = 0;
  for (int index = 0; index < kSetCores; index++)
    if (full_set_line(index) != except && env->reference.line_active(full_set_line(index))) count++;
  return count;
}

void sample_full_set_exhaustion() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  int       k   = kFullSlice;
  if (PORT_GET(s_req_valid, k, 1) && PORT_GET(s_req_ready, k, 1)) {
    uint64_t line = PORT_GET(s_req_addr, k, 48) >> 6;
    int      core = static_cast<int>(PORT_GET(s_req_src, k, 5));
    int      txn  = static_cast<int>(PORT_GET(s_req_txn, k, 8));
    bool     resv = PORT_GET(s_req_resv, k, 1) != 0;
    tally.open[{core, txn}] = {line, resv};
    if (resv && line_set(line) == kFullSet) {
      tally.set_resv++;
      if (open_lines_in_full_set(line) >= kWays) tally.resv_on_full++;
    }
  }
  if (PORT_GET(m_rsp_valid, k, 1) && PORT_GET(m_rsp_ready, k, 1)) {
    int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, k, 3));
    int core   = static_cast<int>(PORT_GET(m_rsp_tgt, k, 5));
    int txn    = static_cast<int>(PORT_GET(m_rsp_txn, k, 8));
    if (opcode == kPCrdGrant) tally.grants++;
    if (opcode != kRetryAck) return;
    auto found = tally.open.find({core, txn});
    if (found == tally.open.end()) return;
    if (found->second.second) env->fail("RetryAck to core %d txn %d, which used a reservation", core, txn);
    if (line_set(found->second.first) != kFullSet) {
      tally.other_retries++;
    } else {
      tally.set_retries++;
      if (env->reference.active_in_slice(k) < kFewOpen) tally.set_retries_few++;
    }
    tally.open.erase(found);
  }
}

void setup_full_set_exhaustion() {
  tally            = FullSetTally{};
  env->sample_hook = sample_full_set_exhaustion;
  for (int core = 0; core < kCores; core++) {
    if (core < kSetCores) {
      push_op(core, until(kSetStart));
      push_op(core, store(full_set_line(core), 1, value_of(core)));
    }
    push_op(core, until(kFloodStart));
    for (int i = 0; i < kFlood; i++) {
      uint64_t line = flood_line(core, i);
      push_op(core, i % 5 == 4 ? store(line, 0, value_of(core)) : prefetch(line));
    }
  }
  for (int index = 0; index < kSetCores; index++) push_op(31, load(full_set_line(index), 1));
}

void check_full_set_exhaustion() {
  printf("FULLSET RetryAck to the full set %d (%d with fewer than %d requests open), to other sets %d; reservations used on the set %d, "
         "%d of them with %d other lines open; PCrdGrant %d\n",
         tally.set_retries, tally.set_retries_few, kFewOpen, tally.other_retries, tally.set_resv, tally.resv_on_full, kWays, tally.grants);
  if (!tally.other_retries) env->fail("no request to another set was retried, so the trackers were never exhausted");
  if (!tally.set_retries_few) env->fail("no miss to the full set was retried while trackers were free");
  if (!tally.resv_on_full) env->fail("no reservation was used while %d other lines of the set were open", kWays);
  check_one_completion_each();
}

// ----------------------------------------------------------------------------
// Atomic in the first cycle after reset
// ----------------------------------------------------------------------------
// An atomic from core k to slice k waits in the crossbar from the first cycle
// after reset, so it must be taken in the cycle after the first atomic-class
// credit of its slice. The reset in mid-traffic cuts atomics, loads and stores
// of all cores.
struct FirstAtomic {
  bool     checked        = true;
  int      phases         = 0;
  int      starts         = 0;
  uint64_t lines[kSlices] = {};
} first_atomic;

std::vector<uint64_t> mixed_lines;
int                   mixed_left[kCores] = {};

void mixed_refill(Core& core) {
  if (mixed_left[core.index] <= 0) return;
  mixed_left[core.index]--;
  uint64_t line   = mixed_lines[static_cast<size_t>(env->random.range(0, static_cast<int>(mixed_lines.size()) - 1))];
  int      choice = env->random.range(0, 99);
  if (choice < 35)
    push_op(core.index, load(line, env->random.range(0, kWords - 1)));
  else if (choice < 70)
    push_op(core.index, store(line, env->random.range(0, kWords - 1), value_of(core.index)));
  else if (choice < 85)
    push_op(core.index, atomic(line, env->random.range(0, 6), 1, 8 * env->random.range(0, 7), env->random.next(), -1));
  else
    push_op(core.index, flush(line, env->random.range(0, 2)));
}

void start_first_atomics() {
  first_atomic.checked = false;
  first_atomic.starts++;
  for (int slice = 0; slice < kSlices; slice++) {
    first_atomic.lines[slice] = make_line(slice, 90 + 3 * slice, static_cast<uint64_t>(7700 + first_atomic.starts));
    push_op(slice, atomic(first_atomic.lines[slice], 1, 1, 8, 0x100 + static_cast<uint64_t>(slice), 1));
  }

  // Other traffic starts after initialization, so that the atomic is the
  // only request waiting for its slice when the credits arrive
  for (int core = 0; core < kCores; core++) {
    push_op(core, until(env->reset_end + TB_SF_SETS / 4 + 60));
    env->cores[core].refill = mixed_refill;
  }
}

void sample_first_atomic() {
  if (env->in_reset || first_atomic.checked) return;
  Crossbar& crossbar = env->crossbar;
  for (int slice = 0; slice < kSlices; slice++)
    if (!crossbar.first_use_class[slice][kClassAtomic]) return;
  first_atomic.checked = true;
  first_atomic.phases++;
  for (int slice = 0; slice < kSlices; slice++) {
    uint64_t credit = crossbar.first_credit_class[slice][kClassAtomic];
    uint64_t use    = crossbar.first_use_class[slice][kClassAtomic];
    if (!credit || use != credit + 1)
      env->fail("slice %d: first atomic taken at cycle %llu, the first atomic-class credit came at %llu", slice, (unsigned long long)use,
                (unsigned long long)credit);
  }
  printf("RESET first atomics taken after the reset ending at cycle %llu\n", (unsigned long long)env->reset_end);
}

void setup_first_atomic() {
  first_atomic = FirstAtomic{};
  mixed_lines.clear();
  for (int i = 0; i < 40; i++) mixed_lines.push_back(make_line(i % kSlices, 130 + i, 7600));
  for (int core = 0; core < kCores; core++) mixed_left[core] = env->config.ops;
  env->sample_hook = sample_first_atomic;
  start_first_atomics();
}

void restart_first_atomic() {
  for (int core = 0; core < kCores; core++) mixed_left[core] = env->config.ops / 2;
  start_first_atomics();
}

void check_first_atomic() {
  int expected = env->config.reset_at ? 2 : 1;
  if (first_atomic.phases != expected) env->fail("first atomics checked after %d of %d resets", first_atomic.phases, expected);
  for (int slice = 0; slice < kSlices; slice++) {
    bool answered = false;
    for (const LoadResult& result : env->cores[slice].atomics)
      if (result.tag == 1 && result.line == first_atomic.lines[slice]) answered = true;
    if (!answered) env->fail("core %d: no AtomicData for its first atomic after the last reset", slice);
  }
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase full{};
  full.name      = "exhaustion_full_set";
  full.configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.outstanding = 16;
    config.mem_latency = 400;
    config.cache_lines = 64;
    config.wb_entries  = 16;
  };
  full.setup  = setup_full_set_exhaustion;
  full.check  = check_full_set_exhaustion;
  full.covers = {"RetryAck", "PCrdGrant", "request resent with a reservation"};
  tests.push_back(full);

  TestCase first{};
  first.name        = "reset_first_atomic";
  first.configure   = [](Config& config) {
    config.max_cycles = 400000;
    config.ops        = 60;
  };
  first.setup       = setup_first_atomic;
  first.after_reset = restart_first_atomic;
  first.check       = check_first_atomic;
  first.covers      = {"AtomicData"};
  tests.push_back(first);
}

}  // namespace
}  // namespace single_completion

namespace {

// ----------------------------------------------------------------------------
// Throughput traffic
// ----------------------------------------------------------------------------
constexpr int kSetLimit      = 8;
constexpr int kWarmUp      = 3000;
constexpr int kCategories  = 7;

enum Category { kSharedMiss, kSharedHit, kUniqueMiss, kUniqueHit, kUpgrade, kWriteBackHit, kEvictHit };

const char* category_name[kCategories] = {"ReadShared miss", "ReadShared hit", "ReadUnique miss", "ReadUnique hit",
                                          "MakeUnique", "WriteBack", "Evict"};
const int category_opcode[kCategories] = {kReadShared, kReadShared, kReadUnique, kReadUnique, kMakeUnique, kWriteBack, kEvict};

// Parts per 10,000: 30 % of all requests are reads of a line held by no core,
// split between ReadShared and ReadUnique in proportion to their shares.
const int category_weight[kCategories] = {2182, 1818, 818, 682, 1000, 2000, 1500};

struct Supply {
  std::vector<uint64_t>                live;
  std::unordered_map<uint64_t, size_t> index;
  std::vector<int>                     set_lines;
  std::vector<int>                     set_tags;
  int                                  next_set = 0;
};

Supply   supply[kSlices];
bool     generating    = false;
uint64_t traffic_start = 0;
uint64_t limit_stops   = 0;
uint64_t supply_stops[kCategories];
uint64_t drawn[kCategories];

void add_live(int slice, uint64_t line) {
  Supply& pool = supply[slice];
  pool.index[line] = pool.live.size();
  pool.live.push_back(line);
  pool.set_lines[line_set(line)]++;
}

void drop_live(int slice, uint64_t line) {
  Supply& pool  = supply[slice];
  auto    found = pool.index.find(line);
  if (found == pool.index.end()) return;
  size_t position         = found->second;
  pool.live[position]     = pool.live.back();
  pool.index[pool.live[position]] = position;
  pool.live.pop_back();
  pool.index.erase(line);
  pool.set_lines[line_set(line)]--;
}

// Holders of a line and whether any request to it is still open
uint32_t holders(uint64_t line, bool& busy) {
  busy          = env->reference.line_active(line) || env->reference.line_recalling(line);
  uint32_t mask = 0;
  for (const Core& core : env->cores) {
    if (core.find_line(line)) mask |= 1u << core.index;
    if (core.line_busy(line)) busy = true;
  }
  return mask;
}

// A line never used before, in a set kept well short of full
uint64_t fresh(int slice) {
  Supply& pool = supply[slice];
  for (int tries = 0; tries < TB_SF_SETS; tries++) {
    int set       = pool.next_set;
    pool.next_set = (pool.next_set + 1) % TB_SF_SETS;
    if (pool.set_lines[set] >= kSetLimit) continue;
    return make_line(slice, set, static_cast<uint64_t>(3000 + pool.set_tags[set]++));
  }
  return 0;
}

uint64_t held_elsewhere(const Core& core, int slice) {
  Supply& pool = supply[slice];
  for (int tries = 0; tries < 16 && !pool.live.empty(); tries++) {
    uint64_t line = pool.live[env->random.range(0, static_cast<int>(pool.live.size()) - 1)];
    bool     busy = false;
    uint32_t mask = holders(line, busy);
    if (busy) continue;
    if (!mask) {
      drop_live(slice, line);
      continue;
    }
    if (!(mask & (1u << core.index))) return line;
  }
  return 0;
}

uint64_t own_line(const Core& core, int slice, Category category) {
  static std::vector<std::pair<uint64_t, CacheState>> lines;
  core.collect_lines(slice, lines);
  size_t count = lines.size();
  size_t first = count ? static_cast<size_t>(env->random.range(0, static_cast<int>(count) - 1)) : 0;
  for (size_t i = 0; i < count; i++) {
    auto [line, state] = lines[(first + i) % count];
    bool fits = false;
    if (category == kUpgrade) fits = state == CacheState::S || state == CacheState::O;
    if (category == kWriteBackHit) fits = state == CacheState::M || state == CacheState::O;
    if (category == kEvictHit) fits = state == CacheState::S || state == CacheState::E;
    if (!fits) continue;
    bool busy = false;
    holders(line, busy);
    if (!busy) return line;
  }
  return 0;
}

uint64_t find_line(const Core& core, int slice, Category category) {
  switch (category) {
    case kSharedMiss:
    case kUniqueMiss: return fresh(slice);
    case kSharedHit:
    case kUniqueHit: return held_elsewhere(core, slice);
    default: return own_line(core, slice, category);
  }
}

Category draw() {
  int pick = env->random.range(0, 9999);
  for (int category = 0; category < kCategories; category++) {
    if (pick < category_weight[category]) return static_cast<Category>(category);
    pick -= category_weight[category];
  }
  return kEvictHit;
}

// The mix is drawn for the cluster, not per core, because only the core that
// holds a suitable line can send a MakeUnique, WriteBack or Evict. Draws wait
// in age order until some core can send them, so the mix sent is the drawn
// one, and a core that can serve no waiting draw is counted as stopped.
std::deque<int> draws;
constexpr size_t kDrawsWaiting = 64;

void throughput_refill(Core& core) {
  if (!generating || !env->crossbar.all_initialized()) return;
  if (!traffic_start) traffic_start = env->cycle;
  bool window = env->stats.window_open;

  int slices[kSlices];
  int open = 0;
  for (int slice = 0; slice < kSlices; slice++)
    if (core.outstanding_to(slice) < env->config.slice_limit) slices[open++] = slice;
  if (!open) {
    if (window) limit_stops++;
    return;
  }

  int      first = env->random.range(0, open - 1);
  int      slice = 0;
  uint64_t line  = 0;
  Category category = kSharedMiss;
  auto try_category = [&](Category wanted) {
    for (int i = 0; i < open && !line; i++) {
      slice = slices[(first + i) % open];
      line  = find_line(core, slice, wanted);
    }
    category = wanted;
    return line != 0;
  };

  // Warm-up runs the mix too and sends a miss for a draw no core can serve
  if (!window) {
    Category next = draw();
    if (!try_category(next)) {
      category = env->random.chance(0.7) ? kSharedMiss : kUniqueMiss;
      slice    = slices[first];
      line     = fresh(slice);
      if (!line) return;
    }
    if (!core.send(category_opcode[category], line))
      env->fail("throughput: core %d could not send %s for line %011llx", core.index, category_name[category], (unsigned long long)line);
    else if (category == kSharedMiss || category == kUniqueMiss)
      add_live(slice, line);
    return;
  }

  bool found = false;
  for (size_t i = 0; i < draws.size() && i < 8 && !found; i++) {
    if (!try_category(static_cast<Category>(draws[i]))) continue;
    draws.erase(draws.begin() + static_cast<long>(i));
    found = true;
  }
  while (!found && draws.size() < kDrawsWaiting) {
    Category next = draw();
    drawn[next]++;
    if (try_category(next)) {
      found = true;
      break;
    }
    draws.push_back(next);
  }
  if (!found) {
    supply_stops[draws.front()]++;
    return;
  }
  if (!core.send(category_opcode[category], line)) {
    env->fail("throughput: core %d could not send %s for line %011llx", core.index, category_name[category], (unsigned long long)line);
    return;
  }
  if (category == kSharedMiss || category == kUniqueMiss) add_live(slice, line);
}

void setup_throughput() {
  for (int slice = 0; slice < kSlices; slice++) {
    supply[slice]           = Supply();
    supply[slice].set_lines.assign(TB_SF_SETS, 0);
    supply[slice].set_tags.assign(TB_SF_SETS, 0);
    supply[slice].next_set = (slice * 37) % TB_SF_SETS;
  }
  draws.clear();
  for (uint64_t& count : supply_stops) count = 0;
  for (uint64_t& count : drawn) count = 0;
  generating      = true;
  env->traffic_on = true;
  traffic_start   = 0;
  limit_stops     = 0;
  for (Core& core : env->cores) core.refill = throughput_refill;
}

void throughput_cycle() {
  Stats& stats = env->stats;
  if (!stats.window_open && generating && traffic_start && env->cycle >= traffic_start + kWarmUp) {
    stats.window_open  = true;
    stats.window_start = env->cycle;
  }
  if (!stats.window_open) return;
  for (int slice = 0; slice < kSlices; slice++) {
    stats.window_reads[slice].add(env->memory[slice].reads_in_flight());
    stats.window_trackers[slice].add(env->reference.active_in_slice(slice));
    stats.window_responses[slice].add(env->crossbar.queued_responses(slice));
    stats.window_data[slice].add(env->crossbar.queued_data(slice));
  }
  if (env->cycle >= stats.window_start + static_cast<uint64_t>(env->config.window)) {
    stats.window_open = false;
    stats.window_end  = env->cycle;
    generating        = false;
    env->traffic_on   = false;
  }
}

double share(uint64_t part, uint64_t whole) { return whole ? 100.0 * static_cast<double>(part) / static_cast<double>(whole) : 0.0; }

// Conditions are checked before the figure, which main prints afterwards
void check_throughput() {
  Stats&   stats = env->stats;
  uint64_t total = 0, hits = 0, by_opcode[8] = {}, hits_by_opcode[8] = {};
  for (int slice = 0; slice < kSlices; slice++)
    for (int opcode = 0; opcode < 8; opcode++) {
      by_opcode[opcode] += stats.window_opcodes[slice][opcode];
      hits_by_opcode[opcode] += stats.window_hits[slice][opcode];
      total += stats.window_opcodes[slice][opcode];
      hits += stats.window_hits[slice][opcode];
    }
  const double target[5] = {40, 15, 10, 20, 15};
  bool         valid     = total > 0;
  uint64_t draws_made = 0;
  for (uint64_t count : drawn) draws_made += count;
  printf("THROUGHPUT mix over %llu accepted requests in the window (%llu drawn):\n", (unsigned long long)total, (unsigned long long)draws_made);
  for (int opcode = 0; opcode < 5; opcode++) {
    double achieved = share(by_opcode[opcode], total);
    printf("THROUGHPUT   %-11s %5.1f %%  (specified %4.1f %%)  snoop-filter hits %5.1f %%\n", request_name(opcode), achieved, target[opcode],
           share(hits_by_opcode[opcode], by_opcode[opcode]));
    if (achieved < target[opcode] - 2 || achieved > target[opcode] + 2) valid = false;
  }
  uint64_t misses = by_opcode[kReadShared] - hits_by_opcode[kReadShared] + by_opcode[kReadUnique] - hits_by_opcode[kReadUnique];
  double   miss   = share(misses, total);
  printf("THROUGHPUT snoop-filter hits %.1f %% (specified 70 %%), reads to a line held by no core %.1f %% (specified 30 %%)\n",
         share(hits, total), miss);
  if (miss < 28 || miss > 32) valid = false;
  for (int opcode : {kMakeUnique, kWriteBack, kEvict})
    if (hits_by_opcode[opcode] != by_opcode[opcode]) valid = false;

  for (int slice = 0; slice < kSlices; slice++)
    printf("THROUGHPUT slice %d  reads in flight mean %5.1f max %3.0f  credits held read %4.2f write-evict %4.2f  open requests mean %5.1f  "
           "no request queued %llu  class idle for the mix %llu  waiting on s_rsp %.1f (max %.0f) s_dat %.1f (max %.0f)\n",
           slice, stats.window_reads[slice].mean(), stats.window_reads[slice].peak, stats.window_credits[slice][0].mean(),
           stats.window_credits[slice][1].mean(), stats.window_trackers[slice].mean(), (unsigned long long)stats.window_starved[slice],
           (unsigned long long)stats.window_class_idle[slice],
           stats.window_responses[slice].mean(), stats.window_responses[slice].peak, stats.window_data[slice].mean(), stats.window_data[slice].peak);

  uint64_t starved = 0;
  for (uint64_t count : stats.window_starved) starved += count;
  uint64_t supply_total = 0;
  for (uint64_t count : supply_stops) supply_total += count;
  printf("THROUGHPUT core stops in the window: at the per-slice outstanding limit %llu, no line for the drawn request %llu\n",
         (unsigned long long)limit_stops, (unsigned long long)supply_total);
  for (int category = 0; category < kCategories; category++)
    if (supply_stops[category]) printf("THROUGHPUT   no line for %s: %llu\n", category_name[category], (unsigned long long)supply_stops[category]);
  size_t live = 0;
  for (const Supply& pool : supply) live += pool.live.size();
  printf("THROUGHPUT lines in use at the end %zu, recalls %llu, address conflicts %llu\n", live,
         (unsigned long long)env->coverage["SnpRecall"], (unsigned long long)stats.window_conflicts);

  if (starved) {
    printf("THROUGHPUT %llu slice cycles held a request credit with no request queued\n", (unsigned long long)starved);
    valid = false;
  }
  if (env->coverage["SnpRecall"] || stats.window_conflicts) valid = false;
  if (!valid) env->fail("throughput run not valid: the specified conditions were not met");
}

void configure_throughput(Config& config) {
  config.max_cycles    = 200000;
  config.hop_min       = 4;
  config.hop_max       = 4;
  config.hold_prob     = 0;
  config.snoop_delay   = 7;
  config.mem_latency   = 160;
  config.mem_jitter    = 0;
  config.write_latency = 160;
  config.cache_lines   = 1 << 20;
  config.wb_entries    = 1 << 20;
  config.outstanding   = 256;
  config.slice_limit   = 8;
  config.store_unique  = true;
  config.resv_first    = true;
  config.window        = 8000;
}

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
int next_signal = 100000;

struct Program {
  Core& core;
  Program& add(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0, int count = 0) {
    core.program.push_back(make_op(kind, line, word, value, count));
    return *this;
  }
  Program& load(uint64_t line, int word = 0) { return add(Operation::Load, line, word); }
  Program& prefetch(uint64_t line) { return add(Operation::LoadAhead, line); }
  Program& store(uint64_t line, int word = 0) {
    static uint64_t count = 0;
    return add(Operation::Store, line, word, (static_cast<uint64_t>(core.index + 1) << 48) | (0x7000000ull + ++count));
  }
  Program& fence() { return add(Operation::Fence); }
  Program& wait(int cycles) { return add(Operation::Wait, 0, 0, 0, cycles); }
  Program& until(uint64_t cycle) { return add(Operation::WaitUntil, 0, 0, cycle); }
  Program& flush(uint64_t line, int mode = 1) { return add(Operation::Flush, line, 0, static_cast<uint64_t>(mode)); }
  Program& signal(int id) { return add(Operation::Signal, 0, 0, 0, id); }
  Program& await(int id) { return add(Operation::Await, 0, 0, 0, id); }
};

Program program(int core) { return Program{env->cores[core]}; }

// Outbound messages and memory handshakes seen ahead of the clock edge
struct Seen {
  bool        snoop = false;
  Snoop       snp;
  bool        response = false;
  OutResponse rsp;
  bool        write_response = false;
  int         bid = 0;
  bool        write_address = false;
  int         awid = 0;
  bool        request = false;
  bool        request_resv = false;
};

Seen seen(int slice) {
  Vcvh_top* top = env->top;
  Seen      out;
  if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1)) {
    out.snoop          = true;
    out.snp.opcode     = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
    out.snp.line       = PORT_GET(m_snp_addr, slice, 48) >> 6;
    out.snp.targets    = static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
    out.snp.htid       = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
    out.snp.slice      = slice;
  }
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
    out.response      = true;
    out.rsp.opcode    = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
    out.rsp.target    = static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5));
    out.rsp.txn       = static_cast<int>(PORT_GET(m_rsp_txn, slice, 8));
    out.rsp.htid      = static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits));
    out.rsp.req_class = static_cast<int>(PORT_GET(m_rsp_class, slice, 2));
    out.rsp.slice     = slice;
  }
  if (PORT_GET(m_axi_bvalid, slice, 1) && PORT_GET(m_axi_bready, slice, 1)) {
    out.write_response = true;
    out.bid            = static_cast<int>(PORT_GET(m_axi_bid, slice, 7));
  }
  if (PORT_GET(m_axi_awvalid, slice, 1) && PORT_GET(m_axi_awready, slice, 1)) {
    out.write_address = true;
    out.awid          = static_cast<int>(PORT_GET(m_axi_awid, slice, 7));
  }
  if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1)) {
    out.request      = true;
    out.request_resv = PORT_GET(s_req_resv, slice, 1);
  }
  return out;
}

void configure_corner(Config& config) {
  config.max_cycles  = 200000;
  config.cache_lines = 64;
  config.wb_entries  = 16;
}

// ----------------------------------------------------------------------------
// Recall victim with a Grant waiting for its data
// ----------------------------------------------------------------------------
// Eleven dirty lines and one early-granted line fill the set. Five misses
// arrive while the Grant's data is still in memory, so every way but the
// granted one is a candidate victim of the same preference group.
struct GrantRound {
  int      slice;
  int      set;
  uint64_t granted;
};
std::vector<GrantRound> grant_rounds;

void setup_recall_grant() {
  grant_rounds.clear();
  int previous = 0;
  for (int round = 0; round < 24; round++) {
    int slice = round % kSlices;
    int set   = (40 + 7 * round) % TB_SF_SETS;
    auto line = [&](int tag) { return make_line(slice, set, static_cast<uint64_t>(5000 + tag)); };
    grant_rounds.push_back({slice, set, line(12)});

    int filled = next_signal++;
    Program owner = program(0);
    if (previous) owner.await(previous);
    for (int tag = 1; tag <= 11; tag++) owner.store(line(tag), 1);
    owner.fence().signal(filled);

    std::vector<int> done;
    int granted = next_signal++;
    program(1).await(filled).store(line(12), 2).fence().signal(granted);
    done.push_back(granted);
    for (int k = 0; k < 5; k++) {
      int finished = next_signal++;
      program(2 + k).await(filled).wait(24 + 6 * k).load(line(13 + k), 1).signal(finished);
      done.push_back(finished);
    }
    Program closer = program(7);
    for (int id : done) closer.await(id);
    previous = next_signal++;
    closer.signal(previous);
  }
}

void sample_recall_grant() {
  if (env->in_reset) return;
  for (int slice = 0; slice < kSlices; slice++) {
    Seen out = seen(slice);
    if (!out.snoop || out.snp.opcode != kSnpRecall) continue;
    for (const GrantRound& round : grant_rounds) {
      if (round.slice != slice || round.set != line_set(out.snp.line)) continue;
      const Core::CacheLine* entry = env->cores[1].find_line(round.granted);
      if (entry && !entry->data_valid) env->cover("recall in a set whose Grant waits for data");
      if (out.snp.line == round.granted && entry && !entry->data_valid)
        env->fail("slice %d: SnpRecall of line %011llx, whose Grant still waits for data", slice, (unsigned long long)round.granted);
    }
  }
}

// ----------------------------------------------------------------------------
// All twelve ways held by live trackers
// ----------------------------------------------------------------------------
// Twelve misses take every way of an empty set and wait on memory. A
// thirteenth miss without a reservation arrives meanwhile and must be retried.
constexpr int kLateCore = 12;
int full_set_retries = 0;

void setup_full_set() {
  full_set_retries = 0;
  int previous = 0;
  for (int round = 0; round < 4; round++) {
    int slice = (6 + round) % kSlices;
    int set   = (90 + 11 * round) % TB_SF_SETS;
    int start = next_signal++;
    // The first round starts once the slices have initialized. Requests sent
    // earlier wait for credits and reach the slice in any order, so the late
    // one need not be the thirteenth.
    Program starter = program(20);
    if (previous) starter.await(previous);
    starter.wait(previous ? 20 : TB_SF_SETS / 4 + 100).signal(start);
    std::vector<int> done;
    for (int core = 0; core <= kLateCore; core++) {
      int      finished = next_signal++;
      uint64_t line     = make_line(slice, set, static_cast<uint64_t>(6000 + 20 * round + core));
      Program  body     = program(core);
      body.await(start);
      if (core == kLateCore) body.wait(30);
      body.load(line).signal(finished);
      done.push_back(finished);
    }
    Program closer = program(21);
    for (int id : done) closer.await(id);
    previous = next_signal++;
    closer.signal(previous);
  }
}

void sample_full_set() {
  if (env->in_reset) return;
  for (int slice = 0; slice < kSlices; slice++) {
    Seen out = seen(slice);
    if (out.response && out.rsp.opcode == kRetryAck && out.rsp.target == kLateCore) full_set_retries++;
  }
}

void check_full_set() {
  printf("FULLSET RetryAck to the thirteenth requester in %d of 4 rounds\n", full_set_retries);
  if (full_set_retries < 4) env->fail("a miss without a reservation to a set whose 12 ways are all held was not retried");
}

// ----------------------------------------------------------------------------
// Victim buffer full
// ----------------------------------------------------------------------------
// Memory writes take long, so WriteBacks fill the entries open to posted
// writes. Misses to full sets of dirty lines then need the four kept for
// recall and, beyond those, wait for an entry to free.
constexpr int kVictims     = TB_VICTIMS;
constexpr int kVictimsKept = 4;
enum VictimUse { kVictimFree, kVictimPosted, kVictimRecall };
VictimUse victim_use[kSlices][1 << kHtidIndexBits];
uint64_t  victim_line[kSlices][1 << kHtidIndexBits];
int       posted_peak = 0;
int       recall_peak = 0;

void setup_victim_full() {
  for (auto& slice : victim_use)
    for (VictimUse& use : slice) use = kVictimFree;
  posted_peak = 0;
  recall_peak = 0;
  const int slice = 1;

  int filled = next_signal++;
  std::vector<int> ready;
  for (int core = 0; core < 8; core++) {
    int     done = next_signal++;
    Program body = program(core);
    for (int tag = 1; tag <= 12; tag++) body.store(make_line(slice, 20 + core, static_cast<uint64_t>(7000 + tag)), 1);
    body.fence().signal(done);
    ready.push_back(done);
  }
  Program gate = program(31);
  for (int id : ready) gate.await(id);
  gate.signal(filled);

  // A WriteBack waiting for an entry holds its tracker, so at reduced sizes
  // fewer cores write, to leave trackers for the misses that recall
  constexpr int kWriters = TB_TRACKERS / 2 < 23 ? TB_TRACKERS / 2 : 23;
  for (int core = 8; core < 8 + kWriters; core++) {
    Program body = program(core);
    body.await(filled);
    for (int i = 0; i < 4; i++) {
      uint64_t line = make_line(slice, 60 + (core - 8) * 4 + i, 7100);
      body.store(line, 2).fence().flush(line);
    }
    if (core < 16) body.wait(300).load(make_line(slice, 20 + core - 8, 7013), 1);
  }
}

void sample_victim_full() {
  if (env->in_reset) return;
  for (int slice = 0; slice < kSlices; slice++) {
    Seen out   = seen(slice);
    auto take  = [&](int htid, VictimUse use, uint64_t line, const char* what) {
      int entry = htid_index(htid);
      if (htid_class(htid) != kHtidVictim) return;
      VictimUse& current = victim_use[slice][entry];
      if (current != kVictimFree && !(use == kVictimRecall && current == kVictimRecall && victim_line[slice][entry] == line))
        env->fail("slice %d: %s names victim entry %d before its write has its BRESP", slice, what, entry);
      current                    = use;
      victim_line[slice][entry]  = line;
    };
    if (out.response && out.rsp.opcode == kWriteDataGo) take(out.rsp.htid, kVictimPosted, 0, "WriteDataGo");
    if (out.snoop && out.snp.opcode == kSnpRecall) take(out.snp.htid, kVictimRecall, out.snp.line, "SnpRecall");
    if (out.write_address && (out.awid & 64) && victim_use[slice][out.awid & 63] == kVictimFree)
      env->fail("slice %d: AW from victim entry %d, which holds no write", slice, out.awid & 63);
    if (out.write_response) victim_use[slice][out.bid & 63] = kVictimFree;

    int posted = 0, used = 0;
    for (VictimUse use : victim_use[slice]) {
      posted += use == kVictimPosted;
      used += use != kVictimFree;
    }
    if (posted > posted_peak) posted_peak = posted;
    if (posted > kVictims - kVictimsKept)
      env->fail("slice %d: posted writes hold %d victim entries, more than %d", slice, posted, kVictims - kVictimsKept);
    if (posted == kVictims - kVictimsKept) env->cover("posted writes hold all entries open to them");
    if (posted == kVictims - kVictimsKept && out.snoop && out.snp.opcode == kSnpRecall) env->cover("recall while posted writes hold all open entries");
    if (used == kVictims) env->cover("every victim entry in use");
    if (posted == kVictims - kVictimsKept && used - posted > recall_peak) recall_peak = used - posted;
  }
}

void check_victim_full() {
  printf("VICTIMS posted writes held at most %d entries of slice 1, recalls at most %d beside the full posted share\n", posted_peak, recall_peak);
  if (recall_peak < kVictimsKept) env->fail("with the posted share of victim entries full, recalls never held all %d kept entries", kVictimsKept);
}

// ----------------------------------------------------------------------------
// Hot set
// ----------------------------------------------------------------------------
// Every core works on 36 lines of one set. Each waiting core has at most 31
// cores ahead of it, and one transaction with a recall takes two memory
// accesses and a few crossbar round trips, so 32 x 400 cycles bounds a wait.
constexpr uint64_t kWaitBound = 32 * 400;
std::vector<uint64_t> hot_lines;
std::vector<int>      hot_ops(kCores, 0);

void hot_refill(Core& core) {
  if (hot_ops[core.index] >= env->config.ops) return;
  hot_ops[core.index]++;
  uint64_t line   = hot_lines[env->random.range(0, static_cast<int>(hot_lines.size()) - 1)];
  int      word   = env->random.range(0, kWords - 1);
  int      choice = env->random.range(0, 99);
  Program  body   = program(core.index);
  if (choice < 40) body.load(line, word);
  else if (choice < 75) body.store(line, word);
  else if (choice < 80) body.fence();
  else if (choice < 95) body.flush(line, env->random.range(0, 2));
  else body.wait(env->random.range(1, 20));
}

void setup_hot_set() {
  hot_lines.clear();
  for (int tag = 1; tag <= 3 * kWays; tag++) hot_lines.push_back(make_line(2, 77 % TB_SF_SETS, static_cast<uint64_t>(8000 + tag)));
  for (Core& core : env->cores) {
    hot_ops[core.index] = 0;
    core.refill         = hot_refill;
  }
}

void check_hot_set() {
  const Figure& wait = env->stats.request_wait;
  printf("HOTSET %llu requests, wait mean %.0f max %.0f cycles, bound %llu\n", (unsigned long long)wait.count, wait.mean(), wait.peak,
         (unsigned long long)kWaitBound);
  if (wait.peak > static_cast<double>(kWaitBound)) env->fail("a requester waited %.0f cycles, over the bound of %llu", wait.peak, (unsigned long long)kWaitBound);
}

// ----------------------------------------------------------------------------
// Retry reservation with the memory port saturated
// ----------------------------------------------------------------------------
void setup_retry_saturated() {
  for (int core = 0; core < kCores; core++) {
    Program body = program(core);
    for (int i = 0; i < 40; i++) {
      uint64_t line = make_line(0, (core * 40 + i) % TB_SF_SETS, static_cast<uint64_t>(9000 + (core * 40 + i) / TB_SF_SETS));
      if (i % 5 == 4)
        body.store(line);
      else
        body.prefetch(line);
    }
  }
}

void sample_retry_saturated() {
  if (env->in_reset) return;
  bool saturated = env->memory[0].reads_in_flight() >= TB_MEM_READS;
  Seen out       = seen(0);
  if (!saturated) return;
  if (out.response && out.rsp.opcode == kPCrdGrant) env->cover("PCrdGrant while the memory port has every read in flight");
  if (out.request && out.request_resv) env->cover("reservation used while the memory port has every read in flight");
}

// ----------------------------------------------------------------------------
// APB driver
// ----------------------------------------------------------------------------
struct ApbAccess {
  bool        write      = false;
  uint32_t    address    = 0;
  uint32_t    data       = 0;
  uint64_t    not_before = 0;
  std::string name;
  std::function<void(uint32_t, bool, uint64_t, uint64_t)> check;
};

enum ApbPhase { kApbIdle, kApbSetup, kApbAccess };
std::deque<ApbAccess> apb_queue;
ApbPhase              apb_phase = kApbIdle;
uint64_t              apb_setup = 0;

void apb_drive() {
  Vcvh_top* top = env->top;
  if (env->in_reset) {
    apb_phase = kApbIdle;
  } else if (apb_phase == kApbSetup) {
    apb_phase = kApbAccess;
  } else if (apb_phase == kApbIdle && !apb_queue.empty() && env->cycle >= apb_queue.front().not_before) {
    apb_phase = kApbSetup;
    apb_setup = env->cycle;
  }
  bool active        = apb_phase != kApbIdle;
  top->s_apb_psel    = active;
  top->s_apb_penable = apb_phase == kApbAccess;
  top->s_apb_pwrite  = active && apb_queue.front().write;
  top->s_apb_paddr   = active ? apb_queue.front().address : 0;
  top->s_apb_pwdata  = active ? apb_queue.front().data : 0;
  top->s_apb_pstrb   = active ? 0xf : 0;
  top->s_apb_pprot   = 0;
}

void apb_sample() {
  Vcvh_top* top = env->top;
  if (env->in_reset) {
    if (top->s_apb_pready) env->flag("s_apb_pready high in reset");
    return;
  }
  if (apb_phase != kApbAccess || !top->s_apb_pready) return;
  ApbAccess access = apb_queue.front();
  apb_queue.pop_front();
  apb_phase = kApbIdle;
  if (env->config.verbose)
    env->note("s_apb %s %04x data %08x slverr %d", access.write ? "write" : "read", access.address,
              static_cast<unsigned>(top->s_apb_prdata), static_cast<int>(top->s_apb_pslverr));
  if (access.check) access.check(top->s_apb_prdata, top->s_apb_pslverr, apb_setup, env->cycle);
}

void apb(bool write, uint32_t address, uint32_t data, uint64_t not_before, const char* name,
         std::function<void(uint32_t, bool, uint64_t, uint64_t)> check) {
  ApbAccess access;
  access.write      = write;
  access.address    = address;
  access.data       = data;
  access.not_before = not_before;
  access.name       = name;
  access.check      = check;
  apb_queue.push_back(access);
}

// A global register answers in its first access cycle
std::function<void(uint32_t, bool, uint64_t, uint64_t)> expect_global(const char* name, uint32_t mask, uint32_t value) {
  return [name, mask, value](uint32_t data, bool error, uint64_t setup, uint64_t done) {
    if (done != setup + 1) env->fail("APB %s took %llu wait states, a global register has none", name, (unsigned long long)(done - setup - 1));
    if (error) env->fail("APB %s answered PSLVERR", name);
    if ((data & mask) != value) env->fail("APB %s read %08x, expected %08x under mask %08x", name, data, value, mask);
  };
}

std::function<void(uint32_t, bool, uint64_t, uint64_t)> expect_error(const char* name) {
  return [name](uint32_t, bool error, uint64_t, uint64_t) {
    if (!error) env->fail("APB %s completed without PSLVERR", name);
  };
}

uint32_t slice_register(int slice, uint32_t offset) { return 0x1000u + static_cast<uint32_t>(slice) * 0x100u + offset; }

// ----------------------------------------------------------------------------
// First access after reset
// ----------------------------------------------------------------------------
// Every inbound port is used in the first cycle it may be. A stray response
// and a stray data message, each naming a free entry, go to every slice ahead
// of initialization, so they are protocol errors taken in the cycle after the
// first credit of their lane. Register reads start in the first cycle with
// rst_n high.
constexpr int      kProbeSlice   = 3;
constexpr uint32_t kClassProto   = 8;
constexpr uint64_t kReadyLead    = 4;
constexpr uint64_t kSliceWaits   = 4;
uint64_t window_done    = 0;
uint64_t phase_end      = 0;
bool     window_checked = true;
std::vector<uint64_t> first_access_lines;
int      phases_checked = 0;
int      phases_cut     = 0;

void check_first_uses() {
  Crossbar& crossbar = env->crossbar;
  for (int slice = 0; slice < kSlices; slice++) {
    auto expect_next = [&](const char* port, uint64_t credit, uint64_t use, const char* cover) {
      if (!credit) env->fail("slice %d: no %s credit after reset", slice, port);
      else if (use != credit + 1)
        env->fail("slice %d: first %s transfer taken at cycle %llu, the first credit came at %llu", slice, port, (unsigned long long)use,
                  (unsigned long long)credit);
      else
        env->cover(cover);
    };
    expect_next("s_req read-class", crossbar.first_credit_class[slice][kClassRead], crossbar.first_use_class[slice][kClassRead],
                "first s_req transfer after reset");
    expect_next("s_rsp", crossbar.first_rsp_credit[slice], crossbar.first_rsp_use[slice], "first s_rsp transfer after reset");
    expect_next("s_dat", crossbar.first_dat_credit[slice], crossbar.first_dat_use[slice], "first s_dat transfer after reset");
  }
}

void start_first_access() {
  uint64_t start = env->reset_end;
  uint64_t init  = TB_SF_SETS / 4;
  phase_end      = start + init + 1200;
  for (int slice = 0; slice < kSlices; slice++) {
    InResponse response;
    response.opcode = kSnpResp;
    response.htid   = 63;
    response.source = 31;
    response.stray  = true;
    env->crossbar.send_response(31, slice, response);
    InData data;
    data.opcode = kWriteData;
    data.htid   = 127;
    data.source = 31;
    data.line   = make_line(slice, 5, 8600);
    data.stray  = true;
    env->crossbar.send_data(31, slice, data);
    uint64_t line = make_line(slice, 6 + static_cast<int>(env->cycle % 50), 8700 + static_cast<uint64_t>(phases_checked));
    program(slice).load(line, 1);
  }

  apb(false, 0x0000, 0, start, "CTRL", expect_global("CTRL", 0x3, 0x3));
  apb(true, 0x0004, 0x1234, start, "SCRUB_RATE write", expect_global("SCRUB_RATE write", 0, 0));
  apb(false, 0x0004, 0, start, "SCRUB_RATE", expect_global("SCRUB_RATE", 0xffff, 0x1234));
  apb(false, 0x0008, 0, start, "MEM_RETRY", expect_global("MEM_RETRY", 0xf, 0x1));
  apb(false, 0x000c, 0, start, "TIMEOUT", expect_global("TIMEOUT", 0xffff, 0x0100));
  apb(false, 0x0014, 0, start, "INJ_INTERVAL", expect_global("INJ_INTERVAL", 0xffff, 0x03e8));
  apb(false, 0x0024, 0, start, "IRQ_ENABLE", expect_global("IRQ_ENABLE", 0x3ff, 0x3ea));
  apb(false, 0x0028, 0, start, "IRQ_RAW", expect_global("IRQ_RAW", 0x3ff, 0));
  // Initialization takes SF_SETS / 4 cycles, longer than the accesses above
  apb(false, 0x002c, 0, start, "INIT_STATUS", expect_global("INIT_STATUS", 0x1ff, 0));
  apb(false, 0x0030, 0, start, "unmapped address", expect_error("unmapped address"));

  // A slice window is held until its slice has initialized
  window_done    = 0;
  window_checked = false;
  apb(false, slice_register(kProbeSlice, 0xa0), 0, start, "SLICE_STATUS", [](uint32_t data, bool error, uint64_t, uint64_t done) {
    if (error) env->fail("APB SLICE_STATUS of slice %d answered PSLVERR", kProbeSlice);
    if (!(data & 1)) env->fail("APB SLICE_STATUS of slice %d completed with INIT_DONE clear", kProbeSlice);
    window_done = done;
  });

  // Each slice counts two protocol errors, one from each stray message
  for (int slice = 0; slice < kSlices; slice++) {
    apb(false, slice_register(slice, kClassProto * 0x10 + 0xc), 0, start + init + 800, "COUNT", [slice](uint32_t data, bool error, uint64_t, uint64_t) {
      if (error || data != 2) env->fail("slice %d: PROTO COUNT reads %u%s after two stray messages", slice, data, error ? " with PSLVERR" : "");
    });
    apb(false, slice_register(slice, kClassProto * 0x10), 0, start + init + 800, "REC_INFO", [slice](uint32_t data, bool error, uint64_t, uint64_t) {
      int unit = static_cast<int>((data >> 2) & 0xf);
      if (error || !(data & 1) || (unit != 8 && unit != 9))
        env->fail("slice %d: PROTO REC_INFO reads %08x, expected VALID and unit 8 or 9", slice, data);
    });
  }
  env->traffic_on = true;
}

// Checks that need the first credit pulses, which come after the accesses
void sample_first_access() {
  apb_sample();
  if (env->in_reset) return;
  if (!window_checked && window_done && env->crossbar.first_credit[kProbeSlice]) {
    window_checked = true;
    uint64_t credit = env->crossbar.first_credit[kProbeSlice];
    if (window_done + kReadyLead < credit || window_done > credit + kSliceWaits + 1)
      env->fail("APB window of slice %d completed at cycle %llu, initialization ended with the credit pulse at %llu", kProbeSlice,
                (unsigned long long)window_done, (unsigned long long)credit);
    else
      env->cover("first s_apb slice window access after reset");
  }
  if (env->traffic_on && apb_queue.empty() && window_checked && env->cycle >= phase_end) {
    check_first_uses();
    phases_checked++;
    printf("RESET first accesses checked after the reset ending at cycle %llu\n", (unsigned long long)env->reset_end);
    env->traffic_on = false;
  }
}

void setup_first_access() {
  hot_lines.clear();
  for (int i = 0; i < 48; i++) hot_lines.push_back(make_line(i % kSlices, 120 + i, 8800));
  for (Core& core : env->cores) {
    hot_ops[core.index] = 0;
    core.refill         = hot_refill;
  }
  apb_queue.clear();
  phases_checked   = 0;
  phases_cut       = 0;
  env->drive_hook  = apb_drive;
  env->sample_hook = sample_first_access;
  start_first_access();
}

// A reset that falls inside the first phase cuts it short, which is allowed
void restart_first_access() {
  if (env->traffic_on) phases_cut++;
  apb_queue.clear();
  for (Core& core : env->cores) hot_ops[core.index] = env->config.ops / 2;
  start_first_access();
}

void check_first_access() {
  int expected = env->config.reset_at ? 2 : 1;
  if (!phases_checked || phases_checked + phases_cut != expected)
    env->fail("first accesses checked after %d of %d resets, %d cut short by a reset", phases_checked, expected, phases_cut);
  for (int slice = 0; slice < kSlices; slice++)
    if (env->crossbar.response_credits(slice) != kRspCredits || env->crossbar.data_credits(slice) != kDatCredits)
      env->fail("slice %d: %d s_rsp and %d s_dat credits held at rest, a dropped message must return its credit", slice,
                env->crossbar.response_credits(slice), env->crossbar.data_credits(slice));
}

// ----------------------------------------------------------------------------
// First I/O access after reset
// ----------------------------------------------------------------------------
// An AXI read is held valid from the first cycle with rst_n high. It must be
// taken in the first cycle arready is high, after every slice has
// initialized, and return the line from memory.
constexpr int kIoId = 0x5a;
uint64_t io_line     = 0;
uint64_t io_accepted = 0;
int      io_beats    = 0;
bool     io_done     = false;

void io_drive() {
  Vcvh_top* top     = env->top;
  bool      pending = !env->in_reset && !io_accepted;
  top->s_axi_arvalid = pending;
  top->s_axi_arid    = kIoId;
  top->s_axi_araddr  = io_line << 6;
  top->s_axi_arlen   = 1;
  top->s_axi_arsize  = 5;
  top->s_axi_arburst = 1;
  top->s_axi_arlock  = 0;
  top->s_axi_arcache = 0;
  top->s_axi_arprot  = 0;
  top->s_axi_rready  = 1;
}

void io_sample() {
  Vcvh_top* top = env->top;
  if (env->in_reset) return;
  if (top->s_axi_arready || top->s_axi_awready) {
    uint64_t last_init = 0;
    for (int slice = 0; slice < kSlices; slice++) {
      uint64_t credit = env->crossbar.first_credit[slice];
      if (!credit) {
        env->flag("s_axi ready high before slice %d initialized", slice);
        last_init = ~0ull;
        break;
      }
      if (credit > last_init) last_init = credit;
    }
    if (last_init != ~0ull && env->cycle + kReadyLead < last_init) env->flag("s_axi ready high before every slice initialized");
  }
  if (top->s_axi_arvalid && top->s_axi_arready && !io_accepted) {
    io_accepted = env->cycle;
    env->reference.io_open(io_line);
  }
  if (top->s_axi_rvalid && top->s_axi_rready) {
    LineData expected = env->backing.read(io_line);
    if (top->s_axi_rid != kIoId || top->s_axi_rresp != 0 || static_cast<bool>(top->s_axi_rlast) != (io_beats == 1))
      env->fail("s_axi R beat %d: id %02x resp %d last %d", io_beats, static_cast<int>(top->s_axi_rid), static_cast<int>(top->s_axi_rresp),
                static_cast<int>(top->s_axi_rlast));
    for (int word = 0; word < 4 && io_beats < 2; word++)
      if (get_field(top->s_axi_rdata, word * 64, 64) != expected[io_beats * 4 + word])
        env->fail("s_axi R beat %d word %d differs from memory", io_beats, word);
    if (++io_beats == 2) {
      io_done = true;
      env->cover("first s_axi read after reset");
      env->reference.io_close(io_line);
    }
  }
  uint64_t limit = env->reset_end + TB_SF_SETS / 4 + 600;
  if (!io_done && env->cycle > limit) {
    env->fail("s_axi %s within %llu cycles of reset", io_accepted ? "returned no read data" : "accepted no read",
              (unsigned long long)(limit - env->reset_end));
    env->traffic_on = false;
  }
  if (io_done) env->traffic_on = false;
}

void setup_first_io() {
  io_line          = make_line(4, 33, 8900);
  io_accepted      = 0;
  io_beats         = 0;
  io_done          = false;
  env->drive_hook  = io_drive;
  env->sample_hook = io_sample;
  env->traffic_on  = true;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_perf_tests(std::vector<TestCase>& tests) {
  TestCase test{};
  test.name       = "throughput";
  test.configure  = configure_throughput;
  test.setup      = setup_throughput;
  test.each_cycle = throughput_cycle;
  test.check      = check_throughput;
  test.throughput = true;
  tests.push_back(test);

  auto corner = [&](const char* name, std::function<void()> setup, std::function<void()> sample, std::vector<const char*> covers) {
    TestCase corner_test{};
    corner_test.name      = name;
    corner_test.configure = configure_corner;
    corner_test.setup     = [setup, sample] {
      env->sample_hook = sample;
      setup();
    };
    corner_test.covers = covers;
    tests.push_back(corner_test);
    return &tests.back();
  };
  corner("recall_grant", setup_recall_grant, sample_recall_grant,
         {"SnpRecall", "SnpRecall of an O or U line", "recall in a set whose Grant waits for data"});
  TestCase* added = corner("full_set", setup_full_set, sample_full_set, {});
  added->check    = check_full_set;
  added           = corner("victim_full", setup_victim_full, sample_victim_full,
                           {"SnpRecall", "posted writes hold all entries open to them", "recall while posted writes hold all open entries",
                            "every victim entry in use"});
  added->check     = check_victim_full;
  added->configure = [](Config& config) {
    configure_corner(config);
    config.write_latency = 1500;
    config.mem_jitter    = 0;
    config.watchdog      = 40000;
  };
  added            = corner("hot_set", setup_hot_set, [] {}, {"SnpRecall", "SnpRecall of an O or U line", "SnpRespData dirty to SnpRecall"});
  added->check     = check_hot_set;
  added->configure = [](Config& config) {
    config.max_cycles = 400000;
    config.ops        = 100;
  };
  added            = corner("retry_saturated", setup_retry_saturated, sample_retry_saturated,
                            {"RetryAck", "PCrdGrant", "PCrdGrant while the memory port has every read in flight",
                             "reservation used while the memory port has every read in flight"});
  added->configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.outstanding = 16;
    config.mem_latency = 400;
  };

  added            = corner("reset_first_access", setup_first_access, sample_first_access, {});
  added->setup       = setup_first_access;
  added->after_reset = restart_first_access;
  added->check       = check_first_access;
  added->configure   = [](Config& config) {
    config.max_cycles = 400000;
    config.ops        = 120;
  };
  added            = corner("reset_first_io", setup_first_io, io_sample, {});
  added->setup     = setup_first_io;
  added->configure = [](Config& config) { config.max_cycles = 40000; };
  single_completion::add_tests(tests);
}
