// ============================================================================
// tb_tests_perf.cpp
// Throughput, recall corner and reset scenarios
// ============================================================================
#include <cstdio>
#include <deque>

#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Throughput traffic
// ----------------------------------------------------------------------------
constexpr int kSetCap      = 8;
constexpr int kWarmUp      = 3000;
constexpr int kCategories  = 7;

enum Category { kRsMiss, kRsHit, kRuMiss, kRuHit, kMu, kWb, kEv };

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
    if (pool.set_lines[set] >= kSetCap) continue;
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
    if (category == kMu) fits = state == CacheState::S || state == CacheState::O;
    if (category == kWb) fits = state == CacheState::M || state == CacheState::O;
    if (category == kEv) fits = state == CacheState::S || state == CacheState::E;
    if (!fits) continue;
    bool busy = false;
    holders(line, busy);
    if (!busy) return line;
  }
  return 0;
}

uint64_t find_line(const Core& core, int slice, Category category) {
  switch (category) {
    case kRsMiss:
    case kRuMiss: return fresh(slice);
    case kRsHit:
    case kRuHit: return held_elsewhere(core, slice);
    default: return own_line(core, slice, category);
  }
}

Category draw() {
  int pick = env->random.range(0, 9999);
  for (int category = 0; category < kCategories; category++) {
    if (pick < category_weight[category]) return static_cast<Category>(category);
    pick -= category_weight[category];
  }
  return kEv;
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
  Category category = kRsMiss;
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
      category = env->random.chance(0.7) ? kRsMiss : kRuMiss;
      slice    = slices[first];
      line     = fresh(slice);
      if (!line) return;
    }
    if (!core.send(category_opcode[category], line))
      env->fail("throughput: core %d could not send %s for line %011llx", core.index, category_name[category], (unsigned long long)line);
    else if (category == kRsMiss || category == kRuMiss)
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
    if (window) drawn[next]++;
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
  if (category == kRsMiss || category == kRuMiss) add_live(slice, line);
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
  limit_stops   = 0;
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
  printf("THROUGHPUT mix over %llu accepted requests in the window:\n", (unsigned long long)total);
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
    printf("THROUGHPUT slice %d  reads in flight mean %5.1f max %3.0f  credits held read %4.2f write-evict %4.2f  trackers mean %5.1f  "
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
}
