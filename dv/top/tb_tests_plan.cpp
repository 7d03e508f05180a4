// ============================================================================
// tb_tests_plan.cpp
// Test plan cases not covered by other scenarios
// ============================================================================
#include <cstdio>
#include <map>
#include <set>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x70) << 48) | (stamp++ * 0x10003ull); }

Operation prefetch(uint64_t line) { return make_op(Operation::LoadAhead, line); }
Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }
Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

Operation atomic(uint64_t line, int atop, int atsize, int offset, uint64_t operand, int tag) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand, 0, tag);
  operation.atop      = atop;
  operation.atsize    = atsize;
  operation.offset    = offset;
  return operation;
}

uint64_t total(const uint64_t (&counts)[kSlices]) {
  uint64_t sum = 0;
  for (uint64_t count : counts) sum += count;
  return sum;
}

// Every request the home accepted without RetryAck has exactly one completion
void check_one_completion_each() {
  uint64_t accepted = total(env->stats.accepted);
  uint64_t retried  = total(env->stats.retried);
  printf("PLAN %llu requests taken, %llu answered with RetryAck, %llu completions\n", (unsigned long long)accepted,
         (unsigned long long)retried, (unsigned long long)env->stats.completions);
  if (env->stats.completions != accepted - retried)
    env->fail("%llu completions for %llu accepted requests", (unsigned long long)env->stats.completions,
              (unsigned long long)(accepted - retried));
}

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

// ----------------------------------------------------------------------------
// Atomic and partial I/O write to lines whose holders dropped them
// ----------------------------------------------------------------------------
// The holders of each line drop their clean copies without a message, so
// every snoop is answered without data and memory must be read once.
constexpr int kDropLines = 8;

uint64_t drop_line(int index) { return make_line(index % kSlices, (index * 23 + 7) % TB_SF_SETS, static_cast<uint64_t>(7800 + index)); }

void setup_dropped_holders() {
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });

  // Even lines are S in two cores, odd lines U in one core
  std::vector<int> ready;
  for (int index = 0; index < kDropLines; index++) {
    int      holder = 2 * index;
    uint64_t line   = drop_line(index);
    int      held   = run_after(holder, go, {load(line, 0)});
    if (index % 2 == 0) held = run_after(holder + 1, held, {load(line, 0)});
    int dropped = run_after(holder, held, {flush(line, 2)});
    if (index % 2 == 0) dropped = run_after(holder + 1, dropped, {flush(line, 2)});
    ready.push_back(dropped);
  }
  for (int id : ready) steps.then(signalled(id));

  auto reads = std::make_shared<std::map<uint64_t, int>>();
  steps.call([=] {
    for (int index = 0; index < kDropLines; index++) {
      uint64_t line                      = drop_line(index);
      (*reads)[line]                     = env->backing.reads_of[line];
      if (env->reference.directory_state(line) == kDirI)
        env->fail("line %d left the snoop filter although its holders sent no message", index);
      for (int core = 0; core < kCores; core++)
        if (env->cores[core].holds(line)) env->fail("core %d still holds line %d after dropping it", core, index);
    }
    for (int index = 0; index < kDropLines; index += 2) push_op(30, atomic(drop_line(index), 1, 1, 16, 0x55 + static_cast<uint64_t>(index), index));
    for (int index = 1; index < kDropLines; index += 2) dma.write(3 + index, (drop_line(index) << 6) + 8, 2, 3, kBurstIncr, true);
  });
  steps.then([] { return env->cores[30].atomics.size() == kDropLines / 2 && env->cores[30].quiet() && dma.idle(); });
  steps.call([=] {
    for (int index = 0; index < kDropLines; index++) {
      uint64_t line  = drop_line(index);
      int      count = env->backing.reads_of[line] - (*reads)[line];
      if (count != 1)
        env->fail("%s to line %d held by cores that dropped it made %d memory reads, expected 1", index % 2 ? "partial I/O write" : "atomic",
                  index, count);
    }
    for (int index = 0; index < kDropLines; index++) push_op(31, load(drop_line(index), 1 + index % 3));
  });
}

// ----------------------------------------------------------------------------
// Evict crossing SnpRecall
// ----------------------------------------------------------------------------
// A holder core keeps twelve clean lines of one set. The miss of a second
// core to a thirteenth line recalls one of them while the holder evicts them
// all, at a delay that changes each round. The rounds run in four chains of
// four, each chain on three cores of its own and the chains at the same time.
constexpr int kRaceChains = 4;

void setup_race_evict_recall() {
  std::vector<int> last(kRaceChains, 0);
  for (int round = 0; round < 16; round++) {
    int                   slice     = round % kSlices;
    int                   set       = (170 + round) % TB_SF_SETS;
    int                   chain     = round % kRaceChains;
    int                   holder    = 3 * chain;
    int                   requester = holder + 1;
    int                   reader    = holder + 2;
    std::vector<uint64_t> lines;
    for (int tag = 0; tag <= kWays; tag++) lines.push_back(make_line(slice, set, static_cast<uint64_t>(7900 + tag)));
    uint64_t              incoming = lines.back();
    lines.pop_back();

    std::vector<Operation> fill, evict, sweep;
    for (uint64_t line : lines) fill.push_back(load(line, 0));
    int filled = run_after(holder, last[chain], fill);
    int missed = run_after(requester, filled, {store(incoming, 1, value_of(requester)), fence()});
    evict.push_back(pause(round));
    for (uint64_t line : lines) evict.push_back(flush(line, 1));
    int evicted = run_after(holder, filled, evict);
    for (uint64_t line : lines) sweep.push_back(load(line, 0));
    sweep.push_back(load(incoming, 1));
    push_op(reader, make_op(Operation::Await, 0, 0, 0, missed));
    last[chain] = run_after(reader, evicted, sweep);
  }
}

void configure_recall_race(Config& config) {
  config.max_cycles  = 200000;
  config.cache_lines = 32;
  config.wb_entries  = 16;
}

// ----------------------------------------------------------------------------
// Atomic and I/O accesses behind a queued victim write
// ----------------------------------------------------------------------------
// Each line is written back dirty, and memory holds every B response for
// 1,500 cycles, so the atomic, I/O read or partial I/O write that follows
// needs memory while the write of its line still waits for its BRESP.
constexpr int kQueuedLines = 9;

uint64_t queued_line(int index) { return make_line(index % kSlices, (index * 31 + 5) % TB_SF_SETS, static_cast<uint64_t>(7990 + index)); }

void setup_race_queued_write() {
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  std::vector<int> written;
  for (int index = 0; index < kQueuedLines; index++) {
    uint64_t line = queued_line(index);
    written.push_back(run_after(index, go, {store(line, 1, value_of(index)), store(line, 5, value_of(index)), fence(), flush(line, 1)}));
  }
  for (int id : written) steps.then(signalled(id));

  auto issued = std::make_shared<uint64_t>(0);
  steps.call([=] {
    *issued = env->cycle;
    for (int index = 0; index < kQueuedLines; index++) {
      uint64_t line = queued_line(index);
      if (index % 3 == 0)
        push_op(20, atomic(line, 1, 1, 8, 0x21 + static_cast<uint64_t>(index), index));
      else if (index % 3 == 1)
        dma.read(4 + index, line << 6, 1, 5, kBurstIncr);
      else
        dma.write(4 + index, (line << 6) + 32, 2, 3, kBurstIncr, true);
    }
  });
  steps.then([] { return env->cores[20].atomics.size() == (kQueuedLines + 2) / 3 && env->cores[20].quiet() && dma.idle(); });
  steps.call([=] {
    uint64_t waited = env->cycle - *issued;
    printf("QUEUED accesses behind queued writes done %llu cycles after issue\n", (unsigned long long)waited);
    if (waited < 1000) env->fail("accesses finished %llu cycles after issue, before the queued writes could have their BRESP", (unsigned long long)waited);
    for (int index = 0; index < kQueuedLines; index++) push_op(21, load(queued_line(index), index % 2 ? 5 : 1));
  });
}

// ----------------------------------------------------------------------------
// Upset of the stored poison bit of a line buffer word
// ----------------------------------------------------------------------------
// The injection flips bit 64 of word 0, the poison bit, in the first row the
// slice writes to its line buffer. A clean line and a poisoned line are read
// in turn, and each upset must be corrected and counted once. A retried read
// would write the row again and hide the upset, so MEM_RETRY is 0.
constexpr int      kInjectSlice = 5;
constexpr uint32_t kPoisonBit   = 64;

void setup_inject_poison_bit() {
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");

  steps.write(kRegMemRetry, 0);
  for (int pass = 0; pass < 2; pass++) {
    uint64_t line = make_line(kInjectSlice, 210 + pass, 7950);
    if (pass == 1) env->backing.poisoned.insert(line);
    int go   = program_signal();
    int done = run_after(20 + pass, go, {load(line, 1)});
    steps.write(kRegInjPos, kPoisonBit);
    steps.write(kRegInjCtrl, 1u | 1u << 1 | 1u << (8 + kInjectSlice));
    steps.call([=] { env->signals.insert(go); });
    steps.then(signalled(done));
    steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the line was read");
  }
  steps.expect(err_count(kInjectSlice, kErrDbCorr), 0xffffffffu, 2, "DB_CORR after two poison-bit upsets");
  steps.expect(err_count(kInjectSlice, kErrDbUncorr), 0xffffffffu, 0, "DB_UNCORR after two poison-bit upsets");
}

// ----------------------------------------------------------------------------
// Races with set recovery
// ----------------------------------------------------------------------------
// An entry of one set is made uncorrectable while a ReadUnique of the set
// waits for its data after Grant. A WriteBack and an Evict of lines of the
// set, and a miss to it, then reach the recovering set, and a line held
// dirty is returned by SnpInvalidateSet. A core reads every line afterwards.
constexpr int      kRaceSlice = 4;
constexpr int      kRaceSet   = 60 % TB_SF_SETS;
constexpr uint64_t kRaceUpset = 3000;

uint64_t race_line(int index) { return make_line(kRaceSlice, kRaceSet, static_cast<uint64_t>(8100 + index)); }

void setup_recover_races() {
  recovery_log_clear();
  push_op(0, store(race_line(0), 1, value_of(0)));
  push_op(0, fence());
  push_op(1, store(race_line(1), 2, value_of(1)));
  push_op(1, fence());
  push_op(2, load(race_line(2), 0));
  push_op(3, store(race_line(3), 3, value_of(3)));
  push_op(3, fence());

  // Grant ahead of data, then the upset while the data is on its way
  push_op(6, until(kRaceUpset - 30));
  push_op(6, store(race_line(4), 4, value_of(6)));
  push_op(6, fence());

  push_op(0, until(kRaceUpset + 4));
  push_op(0, flush(race_line(0), 1));
  push_op(2, until(kRaceUpset + 4));
  push_op(2, flush(race_line(2), 1));
  push_op(5, until(kRaceUpset + 8));
  push_op(5, load(race_line(5), 0));
  push_op(1, until(kRaceUpset + 12));
  push_op(1, flush(race_line(1), 1));

  push_op(7, until(kRaceUpset + 4000));
  for (int index = 0; index < 6; index++) push_op(7, load(race_line(index), 1 + index % 4));
}

void recover_races_cycle() {
  if (env->cycle == kRaceUpset) upset_sf_entry(kRaceSlice, kRaceSet, 0);
}

void check_recover_races() {
  int released = recovery_releases(kRaceSlice);
  printf("RECOVERY slice %d released %d sets\n", kRaceSlice, released);
  if (released != 1) env->fail("%d releases of slice %d for one uncorrectable set", released, kRaceSlice);
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_plan_tests(std::vector<TestCase>& tests) {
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

  TestCase dropped{};
  dropped.name       = "dropped_holders";
  dropped.configure  = [](Config& config) {
    config.max_cycles = 200000;
    config.watchdog   = 30000;
  };
  dropped.setup      = [] {
    steps.clear();
    setup_dropped_holders();
    hold_until_steps_done(31);
  };
  dropped.each_cycle = [] { steps.run(); };
  dropped.covers     = {"AtomicData", "Atomic on a held line", "I/O write snoop"};
  tests.push_back(dropped);

  TestCase races{};
  races.name       = "recover_races";
  races.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.mem_jitter = 0;
  };
  races.setup      = setup_recover_races;
  races.each_cycle = recover_races_cycle;
  races.check      = check_recover_races;
  races.covers     = {"SnpInvalidateSet", "SnpInvalidateSet answered from the writeback buffer", "WriteBack stale",
                      "Evict R not in P", "dirty line returned by set recovery"};
  tests.push_back(races);

  TestCase queued{};
  queued.name       = "race_queued_write";
  queued.configure  = [](Config& config) {
    config.max_cycles    = 200000;
    config.watchdog      = 30000;
    config.write_latency = 1500;
    config.mem_jitter    = 0;
  };
  queued.setup      = [] {
    steps.clear();
    setup_race_queued_write();
    hold_until_steps_done(31);
  };
  queued.each_cycle = [] { steps.run(); };
  queued.covers     = {"AtomicData"};
  tests.push_back(queued);

  TestCase inject{};
  inject.name       = "inject_poison_bit";
  inject.configure  = [](Config& config) {
    config.max_cycles = 100000;
    config.watchdog   = 30000;
  };
  inject.setup      = [] {
    steps.clear();
    setup_inject_poison_bit();
    hold_until_steps_done(31);
  };
  inject.each_cycle = [] { steps.run(); };
  inject.covers     = {"poisoned CompData delivered"};
  tests.push_back(inject);

  TestCase race{};
  race.name      = "race_evict_recall";
  race.configure = configure_recall_race;
  race.setup     = setup_race_evict_recall;
  race.covers    = {"SnpRecall", "SnpRecall crosses an Evict"};
  tests.push_back(race);
}
