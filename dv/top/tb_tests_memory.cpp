// ============================================================================
// tb_tests_memory.cpp
// Memory read and write path scenarios
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace memory_hold {
namespace {

// ----------------------------------------------------------------------------
// WriteBacks under long W and AW stalls
// ----------------------------------------------------------------------------
// Each of 24 cores writes back four lines of one slice three times. The
// memory holds W low for 1,500 cycles of every 3,000 and AW low for 700 of
// them, overlapping the W stall by 500, so W beats queue behind accepted AWs.
constexpr int kStallSlice  = 2;
constexpr int kStallCores  = 24;
constexpr int kStallLines  = 4;
constexpr int kStallRounds = 3;

void setup_w_stall() {
  auto lines  = std::make_shared<std::vector<uint64_t>>();
  auto values = std::make_shared<std::map<std::pair<uint64_t, int>, uint64_t>>();
  wait_init();
  int go = start_signal();
  std::vector<int> done;
  for (int core = 0; core < kStallCores; core++) {
    std::vector<Operation> program;
    std::vector<uint64_t>  own;
    for (int k = 0; k < kStallLines; k++) {
      uint64_t line = make_line(kStallSlice, (core * kStallLines + k) * 2 % TB_SF_SETS, static_cast<uint64_t>(3800 + core));
      own.push_back(line);
      lines->push_back(line);
    }
    for (int round = 0; round < kStallRounds; round++)
      for (uint64_t line : own) {
        uint64_t value           = value_of(core);
        (*values)[{line, round}] = value;
        program.push_back(store(line, round, value));
        program.push_back(fence());
        program.push_back(write_back(line));
      }
    for (int k = 0; k < kStallLines; k++)
      for (int round = 0; round < kStallRounds; round++) program.push_back(load(own[k], round, k * kStallRounds + round));
    done.push_back(run_after(core, go, program));
  }
  steps.call([] {
    cycle_hook = [] {
      uint64_t phase = env->cycle % 3000;
      hold_memory(kStallSlice, phase >= 1000 && phase < 1700, phase < 1500);
    };
  });
  for (int id : done) steps.then(signalled(id));
  steps.call([] {
    cycle_hook = nullptr;
    hold_memory(kStallSlice, false, false);
  });
  steps.until([] { return env->memory[kStallSlice].idle(); }, 20000, "the last memory write");

  // Every WriteBack reaches memory once, and the last round is what stays
  steps.call([=] {
    for (uint64_t line : *lines) {
      int writes = env->backing.writes_of[line];
      if (writes != kStallRounds) env->fail("line %011llx written %d times, expected %d", (unsigned long long)line, writes, kStallRounds);
      LineData stored = env->backing.read(line);
      for (int round = 0; round < kStallRounds; round++)
        if (stored[round] != values->at({line, round}))
          env->fail("line %011llx word %d in memory is %016llx, expected %016llx", (unsigned long long)line, round,
                    (unsigned long long)stored[round], (unsigned long long)values->at({line, round}));
    }
  });
  for (int core = 0; core < kStallCores; core++)
    for (int k = 0; k < kStallLines; k++)
      for (int round = 0; round < kStallRounds; round++) {
        uint64_t line = make_line(kStallSlice, (core * kStallLines + k) * 2 % TB_SF_SETS, static_cast<uint64_t>(3800 + core));
        steps.call([=] {
          uint64_t value = 0;
          uint64_t want  = values->at({line, round});
          if (!loaded(core, k * kStallRounds + round, value)) env->fail("core %d has no load of line %011llx word %d", core, (unsigned long long)line, round);
          else if (value != want)
            env->fail("core %d read %016llx from line %011llx word %d, expected %016llx", core, (unsigned long long)value, (unsigned long long)line, round,
                      (unsigned long long)want);
        });
      }
}

// ----------------------------------------------------------------------------
// Write retries and the failed-line table
// ----------------------------------------------------------------------------
// With MEM_RETRY at 1, a write that fails once is recovered on its retry and
// must not touch the table, while a write that gets OKAY on its first attempt
// takes its line out of the table.
constexpr int kRetrySlice = 3;

void check_write_record(int error, uint32_t syndrome, uint64_t line, const char* name) {
  steps.read(rec_info(kRetrySlice, error), [=](uint32_t data, bool failed, int) {
    uint32_t unit = data >> 2 & 15, got = data >> 6 & 0xff;
    if (failed || !(data & 1) || unit != 5 || got != syndrome)
      env->fail("%s record of slice %d is %08x (valid %u unit %u syndrome %02x), expected valid, unit 5 and syndrome %02x", name, kRetrySlice, data, data & 1, unit,
                got, syndrome);
  });
  steps.expect(rec_addr_lo(kRetrySlice, error), 0xffffffff, static_cast<uint32_t>(line), std::string(name) + " record address low");
  steps.expect(rec_addr_hi(kRetrySlice, error), 0x3ff, static_cast<uint32_t>(line >> 32) & 0x3ff, std::string(name) + " record address high");
  steps.write(rec_info(kRetrySlice, error), 1);
}

void expect_poison(int core, uint64_t line, int want, const char* what) {
  steps.call([=] {
    const Core::CacheLine* entry = env->cores[core].find_line(line);
    if (!entry) env->fail("%s: core %d does not hold line %011llx", what, core, (unsigned long long)line);
    else if (entry->poison != want) env->fail("%s: line %011llx arrived with poison %d, expected %d", what, (unsigned long long)line, entry->poison, want);
  });
}

void setup_write_retry() {
  env->reference.check_retries = true;
  uint64_t recovered = error_line(kRetrySlice, 100);
  uint64_t failed    = error_line(kRetrySlice, 101);
  uint64_t later     = error_line(kRetrySlice, 102);
  uint64_t first_value = value_of(0), failed_value = value_of(1), later_value = value_of(2), clean_value = value_of(3);
  wait_init();
  int go = start_signal();

  // Transient error with the table empty
  int owned = run_after(0, go, {store(recovered, 1, first_value), fence()});
  steps.then(signalled(owned));
  int armed = start_signal();
  steps.call([=] { env->backing.transient_write_errors[recovered] = 1; });
  int flushed = run_after(0, armed, {write_back(recovered)});
  int read    = run_after(5, flushed, {pause(400), load(recovered, 1, 1)});
  steps.then(signalled(read));
  expect_load(5, 1, first_value, "line recovered by a write retry");
  expect_poison(5, recovered, 0, "line recovered by a write retry");
  steps.call([=] {
    if (env->backing.writes_of[recovered] != 2) env->fail("write with one transient error made %d attempts, expected 2", env->backing.writes_of[recovered]);
  });
  expect_flt_used(kRetrySlice, 0, "FLT_USED after a recovered write");
  check_write_record(kErrMemRecovered, 0x20, recovered, "MEM_RECOVERED");

  // Write that fails on both attempts enters the table
  steps.call([=] { env->backing.write_errors.insert(failed); });
  int lost = run_after(1, read, {store(failed, 2, failed_value), fence(), write_back(failed)});
  int poisoned = run_after(6, lost, {pause(400), load(failed, 2)});
  steps.then(signalled(poisoned));
  steps.call([=] {
    if (env->backing.writes_of[failed] != 2) env->fail("failing write made %d attempts, expected 2", env->backing.writes_of[failed]);
  });
  expect_poison(6, failed, 3, "line in the failed-line table");
  expect_flt_used(kRetrySlice, 1, "FLT_USED after a failed write");
  check_write_record(kErrMemWrFail, 0x22, failed, "MEM_WR_FAIL");

  // Transient error with the table in use
  int owned_later = run_after(2, poisoned, {store(later, 3, later_value), fence()});
  steps.then(signalled(owned_later));
  int armed_later = start_signal();
  steps.call([=] { env->backing.transient_write_errors[later] = 1; });
  int flushed_later = run_after(2, armed_later, {write_back(later)});
  int read_later    = run_after(7, flushed_later, {pause(400), load(later, 3, 3)});
  steps.then(signalled(read_later));
  expect_load(7, 3, later_value, "line recovered by a write retry with the table in use");
  expect_poison(7, later, 0, "line recovered by a write retry with the table in use");
  expect_flt_used(kRetrySlice, 1, "FLT_USED after a recovered write with the table in use");
  check_write_record(kErrMemRecovered, 0x20, later, "MEM_RECOVERED");

  // A first-attempt OKAY removes the failed line, so a later read is clean
  steps.call([=] { env->backing.write_errors.erase(failed); });
  int cleaned = run_after(6, read_later, {store(failed, 0, clean_value), fence()});
  steps.then(signalled(cleaned));
  int rewritten = run_after(6, cleaned, {write_back(failed)});
  steps.then(signalled(rewritten));
  steps.until([] { return env->memory[kRetrySlice].idle(); }, 4000, "the rewrite of the failed line");
  steps.call([=] {
    if (env->backing.writes_of[failed] != 3) env->fail("failed line written %d times in all, expected 3", env->backing.writes_of[failed]);
  });

  // The table may be updated some cycles after the BRESP, for which the
  // specification gives no bound, so the status is polled and the delay shown
  auto since = std::make_shared<uint64_t>(0);
  auto state = std::make_shared<int>(0);
  steps.call([=] { *since = env->cycle; });
  steps.until(
      [=] {
        if (*state == 2) return true;
        if (*state == 0) {
          *state = 1;
          apb.read(slice_reg(kRetrySlice, kRegSliceStatus), [=](uint32_t data, bool, int) { *state = (data >> 4 & 15) == 0 ? 2 : 0; });
        }
        return false;
      },
      2000, "FLT_USED clear after the failed line was written");
  steps.call([=] { printf("FLT_USED clear %llu cycles after the last BRESP of the slice\n", (unsigned long long)(env->cycle - *since)); });
  int reread = run_after(4, rewritten, {load(failed, 0, 4)});
  steps.then(signalled(reread));
  expect_load(4, 4, clean_value, "failed line after a successful write");
  steps.call([=] {
    const Core::CacheLine* entry = env->cores[4].find_line(failed);
    int                    want  = env->backing.beats_poisoned(failed);
    if (!entry) env->fail("core 4 does not hold line %011llx", (unsigned long long)failed);
    else if (entry->poison != want)
      env->fail("line %011llx taken out of the table arrived with poison %d, memory holds %d", (unsigned long long)failed, entry->poison, want);
  });
  expect_slice_count(kRetrySlice, kErrMemRecovered, 2, "MEM_RECOVERED");
  expect_slice_count(kRetrySlice, kErrMemWrFail, 1, "MEM_WR_FAIL");
  expect_slice_count(kRetrySlice, kErrFltFull, 0, "FLT_FULL");
}

// ----------------------------------------------------------------------------
// One line written back five times while its writes are held
// ----------------------------------------------------------------------------
// Each WriteBack but the last leaves from state O after the next core has read
// the line by forwarding, and the next core then upgrades its shared copy, so
// no memory read of the line is needed while its writes are queued.
constexpr int kChainSlice = 4;
constexpr int kChainCores = 5;

void configure_chain(Config& config) {
  common_configure(config);
  config.write_latency = 300;
}

void setup_victim_chain() {
  uint64_t line = make_line(kChainSlice, 120 % TB_SF_SETS, 3400);
  std::vector<uint64_t> values;
  for (int core = 0; core < kChainCores; core++) values.push_back(value_of(core));
  wait_init();
  steps.call([] { hold_memory(kChainSlice, true, true); });
  int last = start_signal();
  last     = run_after(0, last, {store(line, 0, values[0]), fence()});
  for (int core = 1; core < kChainCores; core++) {
    last = run_after(core, last, {load(line, 0, 10 + core)});
    last = run_after(core - 1, last, {write_back(line)});
    last = run_after(core, last, {store(line, 0, values[core]), fence()});
  }
  last = run_after(kChainCores - 1, last, {write_back(line)});
  steps.then(signalled(last));
  steps.call([=] {
    printf("CHAIN %d WriteBacks of line %011llx queued, %d written\n", kChainCores, (unsigned long long)line, env->backing.writes_of[line]);
    hold_memory(kChainSlice, false, false);
  });
  steps.until([=] { return env->memory[kChainSlice].idle() && env->backing.writes_of[line] >= kChainCores; }, 20000, "the queued writes");
  steps.call([=] {
    if (env->backing.writes_of[line] != kChainCores) env->fail("line written %d times, expected %d", env->backing.writes_of[line], kChainCores);
    if (env->backing.read(line)[0] != values.back())
      env->fail("memory ends with %016llx, expected the last value %016llx", (unsigned long long)env->backing.read(line)[0], (unsigned long long)values.back());
  });
  for (int core = 1; core < kChainCores; core++) expect_load(core, 10 + core, values[core - 1], "forwarded read in the chain");
  int reread = run_after(20, last, {load(line, 0, 20)});
  steps.then(signalled(reread));
  expect_load(20, 20, values.back(), "read after the queued writes");
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("mem_write_stall", setup_w_stall));
  tests.push_back(scenario("flt_used_after_write_retry", setup_write_retry, {"memory write retried", "failed line written again"}));
  TestCase test  = scenario("mem_writeback_chain", setup_victim_chain);
  test.configure = configure_chain;
  tests.push_back(test);
}

}  // namespace
}  // namespace memory_hold

namespace cycle_sample {
namespace {

// ----------------------------------------------------------------------------
// Read retries with the read limit full
// ----------------------------------------------------------------------------
constexpr int kRetrySlice   = 3;
constexpr int kRetryWindow  = 600;
constexpr int kLinesPerCore = 12;
constexpr int kReaders      = 24;
constexpr int kWriters      = 7;

struct RetryState {
  std::vector<uint64_t>        lines;
  std::set<uint64_t>           armed;
  std::set<uint64_t>           awaiting_retry;
  std::set<uint64_t>           retried;
  std::map<int, uint64_t>      read_line;
  bool                         started      = false;
  uint64_t                     window_start = 0;
  bool                         window_over  = false;
  int                          in_flight    = 0;
  int                          failed       = 0;
  int                          retries      = 0;
  int                          failed_full  = 0;
  int                          recovered    = 0;
  uint64_t                     first_recovered = 0;
};

std::shared_ptr<RetryState> retry;

void retry_drive() {
  if (retry) retry->in_flight = env->memory[kRetrySlice].reads_in_flight();
}

void retry_sample() {
  if (env->in_reset || !retry) return;
  Vcvh_top* top   = env->top;
  const int slice = kRetrySlice;
  RetryState& state = *retry;

  // AR: first attempts that took an armed error, and their retries
  if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1)) {
    uint64_t line = PORT_GET(m_axi_araddr, slice, 48) >> 6;
    int      id   = static_cast<int>(PORT_GET(m_axi_arid, slice, 7));
    state.read_line[id] = line;
    if (state.awaiting_retry.erase(line)) {
      state.retries++;
      state.retried.insert(line);
    } else if (state.armed.count(line) && env->backing.transient_errors[line] == 0) {
      state.armed.erase(line);
      state.awaiting_retry.insert(line);
      state.failed++;
    }
  }

  // R: last beat of a failed attempt while the limit is full and a miss waits
  if (PORT_GET(m_axi_rvalid, slice, 1) && PORT_GET(m_axi_rready, slice, 1) && PORT_GET(m_axi_rlast, slice, 1)) {
    int      id   = static_cast<int>(PORT_GET(m_axi_rid, slice, 7));
    int      resp = static_cast<int>(PORT_GET(m_axi_rresp, slice, 2));
    uint64_t line = state.read_line.count(id) ? state.read_line[id] : 0;
    if (resp == 2 && state.awaiting_retry.count(line)) {
      bool waiting = PORT_GET(m_axi_arvalid, slice, 1) || env->crossbar.queued_requests(slice) > 0;
      if (state.in_flight == TB_MEM_READS && waiting) {
        state.failed_full++;
        env->cover("read failed with the read limit full and a miss waiting");
      }
    }
    if (resp == 0 && state.retried.erase(line)) {
      state.recovered++;
      if (!state.first_recovered) state.first_recovered = line;
    }
  }
}

void retry_cycle() {
  if (!retry || !retry->started) return;
  RetryState& state = *retry;

  // Progress of the retries, for a run that stalls afterwards
  if (state.window_over) {
    if (env->cycle == state.window_start + 10000)
      printf("MEM cycle %llu: %d reads in flight, %zu failed reads awaiting their retry, %d requests queued at the crossbar\n",
             (unsigned long long)env->cycle, env->memory[kRetrySlice].reads_in_flight(), state.awaiting_retry.size(),
             env->crossbar.queued_requests(kRetrySlice));
    return;
  }

  // The window opens the first time the slice has its limit of reads in flight
  if (!state.window_start) {
    if (env->memory[kRetrySlice].reads_in_flight() < TB_MEM_READS) return;
    state.window_start = env->cycle;
    printf("MEM error window opens at cycle %llu with %d reads in flight\n", (unsigned long long)env->cycle, TB_MEM_READS);
  }

  if (env->cycle >= state.window_start + kRetryWindow) {
    for (uint64_t line : state.armed) env->backing.transient_errors[line] = 0;
    state.armed.clear();
    state.window_over = true;
    printf("MEM error window closes at cycle %llu: %d attempts failed, %d retried\n", (unsigned long long)env->cycle, state.failed, state.retries);
    return;
  }

  // Arm every line whose next read is a first attempt
  for (uint64_t line : state.lines) {
    if (state.awaiting_retry.count(line) || state.armed.count(line)) continue;
    env->backing.transient_errors[line] = 1;
    state.armed.insert(line);
  }
}

void setup_read_retry_full() {
  retry            = std::make_shared<RetryState>();
  env->drive_hook  = retry_drive;
  env->sample_hook = retry_sample;
  env->reference.check_retries = true;
  auto state = retry;

  // Misses of one slice, at most two per set
  int cores = kReaders + kWriters;
  for (int i = 0; i < cores * kLinesPerCore; i++)
    state->lines.push_back(make_line(kRetrySlice, i % TB_SF_SETS, static_cast<uint64_t>(5200 + i / TB_SF_SETS)));

  wait_init();
  steps.write(kRegMemRetry, 1);
  steps.expect(kRegMemRetry, 0xf, 1, "MEM_RETRY");
  int go = program_signal();
  steps.call([=] {
    state->started = true;
    env->signals.insert(go);
  });

  // Readers issue all their misses at once, writers take lines for stores
  std::vector<int> done;
  for (int core = 0; core < cores; core++) {
    std::vector<Operation> program;
    const uint64_t* own = &state->lines[static_cast<size_t>(core * kLinesPerCore)];
    if (core < kReaders) {
      for (int i = 0; i < kLinesPerCore; i++) program.push_back(load_ahead(own[i]));
      for (int i = 0; i < kLinesPerCore; i++) program.push_back(load(own[i], (core + i) % kWords));
    } else {
      for (int i = 0; i < kLinesPerCore; i++) program.push_back(store(own[i], (core + i) % kWords, value_of(core)));
      program.push_back(fence());
      for (int i = 0; i < kLinesPerCore; i++) program.push_back(load(own[i], (core + i + 3) % kWords));
    }
    done.push_back(run_after(core, go, program));
  }
  steps.then(all_signalled(done));
  steps.until([state] { return state->window_over; }, 40000, "the end of the error window");
  steps.until([] { return env->memory[kRetrySlice].idle(); }, 20000, "memory of the slice idle");

  // A second pass reads every line again from other cores
  int again = program_signal();
  steps.call([=] { env->signals.insert(again); });
  std::vector<int> second;
  for (int core = 0; core < cores; core++) {
    std::vector<Operation> program;
    int other = (core + 5) % cores;
    for (int i = 0; i < kLinesPerCore; i++) program.push_back(load(state->lines[static_cast<size_t>(other * kLinesPerCore + i)], i % kWords));
    second.push_back(run_after(core, again, program));
  }
  steps.then(all_signalled(second));
  steps.wait(40);

  // Every failed attempt was retried
  steps.call([state] {
    printf("MEM attempts failed %d, retried %d, recovered %d, failed with the limit full and a miss waiting %d\n", state->failed,
           state->retries, state->recovered, state->failed_full);
    if (!state->awaiting_retry.empty())
      env->fail("%zu reads failed on their first attempt and were never retried, first line %011llx", state->awaiting_retry.size(),
                (unsigned long long)*state->awaiting_retry.begin());
    if (state->retries != state->failed) env->fail("%d reads failed and %d retries were seen", state->failed, state->retries);
    if (state->recovered != state->failed) env->fail("%d reads failed and %d retries returned OKAY", state->failed, state->recovered);
  });

  // Counts and the record of the slice
  expect_total(kErrMemRecovered, [] { return env->reference.expected_read_recoveries + env->reference.expected_write_recoveries; }, "MEM_RECOVERED");
  expect_total(kErrMemRdFail, [] { return env->reference.expected_read_failures; }, "MEM_RD_FAIL");
  steps.call([] {
    if (env->reference.expected_read_failures) env->fail("reference counted %d failed reads, none expected", env->reference.expected_read_failures);
  });
  steps.read(rec_info(kRetrySlice, kErrMemRecovered), [state](uint32_t data, bool, int) {
    uint32_t want = 1u | (state->failed > 1 ? 2u : 0u) | 4u << 2 | 0x20u << 6;
    if ((data & 0x3fff) != want) env->fail("MEM_RECOVERED record of slice %d: REC_INFO %08x, expected %04x in bits 13:0", kRetrySlice, data, want);
  });
  steps.read(rec_addr_lo(kRetrySlice, kErrMemRecovered), [state](uint32_t data, bool, int) {
    if (data != static_cast<uint32_t>(state->first_recovered))
      env->fail("MEM_RECOVERED record of slice %d: address %08x, expected %08x of the first recovered read", kRetrySlice, data,
                static_cast<uint32_t>(state->first_recovered));
  });
}

// ----------------------------------------------------------------------------
// WriteDataGo held by m_rsp back-pressure
// ----------------------------------------------------------------------------
constexpr int kGoSlice     = 5;
constexpr int kWriteCores  = 10;
constexpr int kAtomicCores = 10;
constexpr int kRounds      = 16;
constexpr int kDmaWrites   = 48;

struct GoState {
  std::set<uint64_t> copied_lines;
  bool     pending[64]   = {};
  bool     held[64]      = {};
  bool     copy_seen[64] = {};
  bool     presented     = false;
  int      presented_htid = -1;
  int      stretch_left  = 0;
  int      gos           = 0;
  int      gos_held      = 0;
  int      held_copy     = 0;
  int      atomic_data   = 0;
  bool     active        = false;
};

std::shared_ptr<GoState> go_state;

void go_sample() {
  if (env->in_reset || !go_state) return;
  Vcvh_top* top   = env->top;
  const int slice = kGoSlice;
  GoState& state  = *go_state;

  // Entry copies: AtomicData out, or AW of an atomic or I/O line
  bool copy = false;
  if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && PORT_GET(m_dat_opcode, slice, 1) == 1 &&
      !PORT_GET(m_dat_beat, slice, 1)) {
    copy = true;
    state.atomic_data++;
  }
  if (PORT_GET(m_axi_awvalid, slice, 1) && PORT_GET(m_axi_awready, slice, 1)) {
    int      id   = static_cast<int>(PORT_GET(m_axi_awid, slice, 7));
    uint64_t line = PORT_GET(m_axi_awaddr, slice, 48) >> 6;
    int      entry = id & 63;
    if (state.copied_lines.count(line)) copy = true;
    if (state.pending[entry])
      env->fail("slice %d: victim entry %d named by a WriteDataGo sent AW for line %011llx before its WriteData arrived", slice, entry,
                (unsigned long long)line);
  }
  for (int entry = 0; entry < 64; entry++)
    if (state.held[entry] && copy) state.copy_seen[entry] = true;

  // WriteDataGo: from the first cycle presented until the WriteData has arrived
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_opcode, slice, 3) == kWriteDataGo) {
    int htid  = static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits));
    int entry = htid_index(htid);
    if (htid_class(htid) != kHtidVictim) env->fail("slice %d: WriteDataGo names htid %02x, not a victim entry", slice, htid);
    if (!state.presented || state.presented_htid != htid) {
      state.pending[entry]   = true;
      state.held[entry]      = false;
      state.copy_seen[entry] = false;
      state.gos++;
    }
    state.presented      = true;
    state.presented_htid = htid;
    if (!PORT_GET(m_rsp_ready, slice, 1)) {
      state.held[entry] = true;
    } else {
      if (state.held[entry]) state.gos_held++;
      if (state.held[entry] && state.copy_seen[entry]) {
        state.held_copy++;
        env->cover("WriteDataGo held while an atomic or I/O write took a victim entry");
      }
      state.held[entry]    = false;
      state.presented      = false;
    }
  } else {
    state.presented = false;
  }

  // WriteData closes the entry's wait
  if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_opcode, slice, 1) == kWriteData &&
      PORT_GET(s_dat_beat, slice, 1)) {
    int htid = static_cast<int>(PORT_GET(s_dat_htid, slice, kHtidBits));
    if (htid_class(htid) == kHtidVictim) state.pending[htid_index(htid)] = false;
  }
}

// Back-pressure: random, with stretches of m_rsp_ready low
void go_cycle() {
  if (!go_state || !go_state->active) return;
  GoState& state = *go_state;
  if (state.stretch_left > 0) {
    state.stretch_left--;
    env->config.rsp_ready = state.stretch_left ? 0.0 : 0.6;
    return;
  }
  if (env->random.chance(1.0 / 50)) {
    state.stretch_left    = env->random.range(8, 60);
    env->config.rsp_ready = 0.0;
  } else {
    env->config.rsp_ready = 0.6;
  }
}

void setup_wdgo_copy() {
  go_state         = std::make_shared<GoState>();
  env->sample_hook = go_sample;
  auto state       = go_state;

  // Lines of the slice: four per writer, a shared atomic set and I/O lines
  std::vector<uint64_t> written, atomics, io;
  int index = 0;
  auto next_line = [&index] {
    uint64_t line = make_line(kGoSlice, (index * 7 + 2) % TB_SF_SETS, static_cast<uint64_t>(5600 + index / TB_SF_SETS));
    index++;
    return line;
  };
  for (int i = 0; i < kWriteCores * 4; i++) written.push_back(next_line());
  for (int i = 0; i < 16; i++) atomics.push_back(next_line());
  for (int i = 0; i < 12; i++) io.push_back(next_line());
  for (uint64_t line : atomics) state->copied_lines.insert(line);
  for (uint64_t line : io) state->copied_lines.insert(line);

  wait_init();
  int go = program_signal();
  steps.call([=] {
    state->active = true;
    env->signals.insert(go);
  });

  // Writers: store, WriteBack, around their four lines
  std::vector<int> done;
  for (int core = 0; core < kWriteCores; core++) {
    std::vector<Operation> program;
    for (int round = 0; round < kRounds; round++) {
      uint64_t line = written[static_cast<size_t>(core * 4 + round % 4)];
      program.push_back(store(line, (core + round) % kWords, value_of(core)));
      program.push_back(store(line, (core + round + 5) % kWords, value_of(core)));
      program.push_back(fence());
      program.push_back(write_back(line));
    }
    done.push_back(run_after(core, go, program));
  }

  // Atomics on lines no core holds
  for (int core = kWriteCores; core < kWriteCores + kAtomicCores; core++) {
    std::vector<Operation> program;
    for (int round = 0; round < kRounds * 2; round++) {
      uint64_t line = atomics[static_cast<size_t>(env->random.range(0, static_cast<int>(atomics.size()) - 1))];
      program.push_back(atomic_add(line, env->random.range(0, kWords - 1), value_of(core) & 0xffff));
      if (round % 4 == 3) program.push_back(pause(env->random.range(0, 20)));
    }
    done.push_back(run_after(core, go, program));
  }

  // Partial I/O writes, one half line of 16 bytes each, spread over the run
  steps.call([=] {
    for (int i = 0; i < kDmaWrites; i++) {
      DmaBurst burst;
      burst.write      = true;
      burst.id         = i % 4;
      int offset       = (i * 5 % 4) * 16;
      burst.addr       = (io[static_cast<size_t>(i) % io.size()] << 6) + static_cast<uint64_t>(offset);
      burst.len        = 0;
      burst.size       = 4;
      burst.not_before = env->cycle + static_cast<uint64_t>(i) * 60;
      std::array<uint8_t, 32> bytes{};
      for (auto& byte : bytes) byte = static_cast<uint8_t>(env->random.next());
      burst.data.push_back(bytes);
      burst.strb.push_back(offset % 32 ? 0xffff0000u : 0x0000ffffu);
      dma.add(burst);
    }
  });
  steps.then(all_signalled(done));
  steps.until([] { return dma.idle(); }, 60000, "completion of the I/O writes");
  steps.call([state] {
    state->active         = false;
    env->config.rsp_ready = 1.0;
  });
  steps.until([] { return env->memory[kGoSlice].idle(); }, 20000, "memory of the slice idle");

  // Every line read back by other cores
  int again = program_signal();
  steps.call([=] { env->signals.insert(again); });
  std::vector<int> readers;
  for (int core = 20; core < 28; core++) {
    std::vector<Operation> program;
    for (size_t i = static_cast<size_t>(core - 20); i < written.size(); i += 8)
      for (int word = 0; word < kWords; word++) program.push_back(load(written[i], word));
    for (size_t i = static_cast<size_t>(core - 20); i < atomics.size(); i += 8)
      for (int word = 0; word < kWords; word++) program.push_back(load(atomics[i], word));
    for (size_t i = static_cast<size_t>(core - 20); i < io.size(); i += 8)
      for (int word = 0; word < kWords; word++) program.push_back(load(io[i], word));
    readers.push_back(run_after(core, again, program));
  }
  steps.then(all_signalled(readers));
  steps.wait(40);
  steps.call([state] {
    printf("MEM WriteDataGo %d, held by back-pressure %d, held while an atomic or I/O write took an entry %d, AtomicData %d\n", state->gos,
           state->gos_held, state->held_copy, state->atomic_data);
  });
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase test  = scenario("mem_read_retry_limit_full", setup_read_retry_full, retry_cycle,
                            {"read failed with the read limit full and a miss waiting"});
  test.configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.watchdog    = 30000;
    config.cache_lines = 32;
    config.mem_latency = 100;
    config.mem_jitter  = 40;
  };
  tests.push_back(test);
  tests.push_back(scenario("victim_write_data_go_held", setup_wdgo_copy, go_cycle, {"WriteDataGo held while an atomic or I/O write took a victim entry"}));
}

}  // namespace
}  // namespace cycle_sample

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_memory_tests(std::vector<TestCase>& tests) {
  memory_hold::add_tests(tests);
  cycle_sample::add_tests(tests);
}
