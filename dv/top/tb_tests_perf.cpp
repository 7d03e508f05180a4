// ============================================================================
// tb_tests_perf.cpp
// Throughput, recall corner and reset scenarios
// ============================================================================
#include <cstdio>
#include <deque>

#include "Vcvh_top.h"
#include "tb_ports.h"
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

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
int next_signal = 100000;

struct Program {
  Core& core;
  Program& add(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0, int count = 0) {
    Operation operation;
    operation.kind  = kind;
    operation.line  = line;
    operation.word  = word;
    operation.value = value;
    operation.count = count;
    core.program.push_back(operation);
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
    out.snp.htid       = static_cast<int>(PORT_GET(m_snp_htid, slice, 7));
    out.snp.slice      = slice;
  }
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
    out.response      = true;
    out.rsp.opcode    = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
    out.rsp.target    = static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5));
    out.rsp.txn       = static_cast<int>(PORT_GET(m_rsp_txn, slice, 8));
    out.rsp.htid      = static_cast<int>(PORT_GET(m_rsp_htid, slice, 7));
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
    Program starter = program(20);
    if (previous) starter.await(previous);
    starter.wait(20).signal(start);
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
constexpr int kVictims     = 64;
constexpr int kVictimsKept = 4;
enum VictimUse { kVictimFree, kVictimPosted, kVictimRecall };
VictimUse victim_use[kSlices][kVictims];
uint64_t  victim_line[kSlices][kVictims];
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

  for (int core = 8; core < 31; core++) {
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
      int entry = htid & 63;
      if (!(htid & 64)) return;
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
}

