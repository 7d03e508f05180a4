// ============================================================================
// tb_tests_review.cpp
// Read retries, WriteDataGo and snoop-filter error counts
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x90) << 48) | (stamp++ * 0x100000001ull); }

Operation load_ahead(uint64_t line) { return make_op(Operation::LoadAhead, line); }
Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

void expect_total(int error, std::function<int()> expected, const char* name) {
  auto sum = std::make_shared<uint32_t>(0);
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(err_count(slice, error), [=](uint32_t data, bool, int) {
      *sum += data;
      if (slice != kSlices - 1) return;
      int want = expected();
      printf("COUNT %-14s %u, expected %d\n", name, *sum, want);
      if (static_cast<int>(*sum) != want) env->fail("%s count %u, expected %d", name, *sum, want);
    });
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
TestCase scenario(const char* name, std::function<void()> setup, std::function<void()> each_cycle, std::vector<const char*> covers) {
  TestCase test{};
  test.name      = name;
  test.configure = [](Config& config) {
    config.max_cycles = 400000;
    config.watchdog   = 30000;
  };
  test.setup = [setup] {
    steps.clear();
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [each_cycle] {
    steps.run();
    each_cycle();
  };
  test.covers = covers;
  return test;
}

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
      printf("REVIEW cycle %llu: %d reads in flight, %zu failed reads awaiting their retry, %d requests queued at the crossbar\n",
             (unsigned long long)env->cycle, env->memory[kRetrySlice].reads_in_flight(), state.awaiting_retry.size(),
             env->crossbar.queued_requests(kRetrySlice));
    return;
  }

  // The window opens the first time the slice has its limit of reads in flight
  if (!state.window_start) {
    if (env->memory[kRetrySlice].reads_in_flight() < TB_MEM_READS) return;
    state.window_start = env->cycle;
    printf("REVIEW error window opens at cycle %llu with %d reads in flight\n", (unsigned long long)env->cycle, TB_MEM_READS);
  }

  if (env->cycle >= state.window_start + kRetryWindow) {
    for (uint64_t line : state.armed) env->backing.transient_errors[line] = 0;
    state.armed.clear();
    state.window_over = true;
    printf("REVIEW error window closes at cycle %llu: %d attempts failed, %d retried\n", (unsigned long long)env->cycle, state.failed, state.retries);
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
    printf("REVIEW attempts failed %d, retried %d, recovered %d, failed with the limit full and a miss waiting %d\n", state->failed,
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
    printf("REVIEW WriteDataGo %d, held by back-pressure %d, held while an atomic or I/O write took an entry %d, AtomicData %d\n", state->gos,
           state->gos_held, state->held_copy, state->atomic_data);
  });
}

// ----------------------------------------------------------------------------
// Snoop-filter error counts with both recovery slots held
// ----------------------------------------------------------------------------
constexpr int kCountSlice   = 5;
constexpr int kCountSets[3] = {40 % TB_SF_SETS, 41 % TB_SF_SETS, 42 % TB_SF_SETS};
constexpr int kCountLines   = 8;

// Core 27 holds its snoop answers for kCountHold cycles from the start, so
// the first recovery is still under way when SF_UNCORR is read at kCountRead.
// The lookup of a request with nothing ahead of it on its line is taken to be
// done kLookupTime cycles after its s_req handshake.
constexpr int      kCountSlow  = 27;
constexpr uint64_t kCountHold  = 600;
constexpr uint64_t kCountRead  = 200;
constexpr uint64_t kLookupTime = 100;

// Three sets of one slice each hold an uncorrectable and a corrected entry.
// Lookups to the first two take both recovery slots. Lookups to the third
// arrive while both are held, so the sequencer refuses it until the first
// release, and later lookups to the first two are parked on their marks.
// Each of the six entries must be counted once. The refusal shows at the
// ports as an SF_UNCORR count of two, read after the third set's lookups and
// before the first release, and as the third set recovered last.
void setup_sf_count_once() {
  std::vector<std::vector<uint64_t>> lines(3);
  for (int set = 0; set < 3; set++)
    for (int tag = 0; tag < kCountLines; tag++)
      lines[static_cast<size_t>(set)].push_back(make_line(kCountSlice, kCountSets[set], static_cast<uint64_t>(3000 + 10 * set + tag)));
  recovery_log_clear();
  wait_init();
  steps.write(kRegScrubRate, 0);

  // Two dirty lines in each set
  std::vector<int> stored;
  for (int set = 0; set < 3; set++)
    for (int k = 0; k < 2; k++) {
      int core = 2 * set + k;
      stored.push_back(run_after(core, 0, {store(lines[static_cast<size_t>(set)][static_cast<size_t>(k)], 1, value_of(core)), fence()}));
    }
  steps.then(all_signalled(stored));
  steps.wait(200);

  // Upsets on idle rows
  steps.call([] {
    for (int set = 0; set < 3; set++) {
      upset_sf_entry(kCountSlice, kCountSets[set], 2 + set);
      upset_sf_bit(kCountSlice, kCountSets[set], 7 + set);
    }
  });
  steps.wait(20);

  // The first two sets at once, then the third and more of the first two
  // spread over the first recovery
  int  go      = program_signal();
  auto go_at   = std::make_shared<uint64_t>(0);
  auto held    = std::make_shared<uint32_t>(0);
  auto held_at = std::make_shared<uint64_t>(0);
  auto read_at = std::make_shared<uint64_t>(0);
  steps.call([=] {
    *go_at = env->cycle;
    env->cores[kCountSlow].snoops_held_until = env->cycle + kCountHold;
    env->signals.insert(go);
  });
  std::vector<int> loads;
  loads.push_back(run_after(8, go, {load(lines[0][2], 0)}));
  loads.push_back(run_after(9, go, {load(lines[1][2], 0)}));
  for (int k = 0; k < 6; k++) loads.push_back(run_after(10 + k, go, {pause(10 + 8 * k), load(lines[2][static_cast<size_t>(2 + k)], 0)}));
  for (int k = 0; k < 4; k++) loads.push_back(run_after(16 + k, go, {pause(20 + 10 * k), load(lines[static_cast<size_t>(k % 2)][static_cast<size_t>(3 + k)], 0)}));
  steps.until([=] { return env->cycle >= *go_at + kCountRead; }, kCountRead + 10, "the count read time");
  steps.call([=] { *read_at = env->cycle; });
  steps.read(err_count(kCountSlice, kErrSfUncorr), [=](uint32_t data, bool error, int) {
    *held    = error ? 0xffffffffu : data;
    *held_at = env->cycle;
  });
  steps.then(all_signalled(loads));
  steps.until([] { return recovery_releases(kCountSlice) >= 3; }, 20000, "release of the three sets");
  steps.wait(100);
  steps.call([=] {
    std::vector<std::pair<int, uint64_t>> sweeps = recovery_sweeps(kCountSlice);
    uint64_t third = recovery_first_request(kCountSlice, kCountSets[2], *go_at);
    printf("REVIEW SF_UNCORR %u read at %llu, third set first requested at %llu, first release at %llu, %d sets released\n", *held,
           (unsigned long long)*held_at, (unsigned long long)third, (unsigned long long)(sweeps.empty() ? 0 : sweeps[0].second),
           recovery_releases(kCountSlice));
    if (recovery_releases(kCountSlice) != 3) env->fail("%d releases for three failing sets", recovery_releases(kCountSlice));
    if (!third || third + kLookupTime > *read_at) env->fail("the third set was not requested %llu cycles before the count read", (unsigned long long)kLookupTime);
    if (sweeps.empty() || !sweeps[0].second || sweeps[0].second <= *held_at)
      env->fail("the first recovery was released before the count read ended at %llu", (unsigned long long)*held_at);
    if (*held != 2) env->fail("SF_UNCORR %u after lookups found the third set while both recovery slots were held, expected 2", *held);
    if (sweeps.size() == 3 && sweeps[2].first != kCountSets[2]) env->fail("set %d recovered last, expected the third set %d", sweeps[2].first, kCountSets[2]);
  });
  expect_total(kErrSfUncorr, [] { return 3; }, "SF_UNCORR");
  expect_total(kErrSfCorr, [] { return 3; }, "SF_CORR");

  // The dirty lines read back from memory
  int again = program_signal();
  steps.call([=] { env->signals.insert(again); });
  std::vector<int> readers;
  for (int set = 0; set < 3; set++)
    for (int k = 0; k < 2; k++)
      readers.push_back(run_after(20 + 2 * set + k, again, {load(lines[static_cast<size_t>(set)][static_cast<size_t>(k)], 1)}));
  steps.then(all_signalled(readers));
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_review_tests(std::vector<TestCase>& tests) {
  TestCase test  = scenario("review_read_retry_full", setup_read_retry_full, retry_cycle,
                            {"read failed with the read limit full and a miss waiting"});
  test.configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.watchdog    = 30000;
    config.cache_lines = 32;
    config.mem_latency = 100;
    config.mem_jitter  = 40;
  };
  tests.push_back(test);
  tests.push_back(scenario("review_wdgo_copy", setup_wdgo_copy, go_cycle, {"WriteDataGo held while an atomic or I/O write took a victim entry"}));
  tests.push_back(scenario("review_sf_count_once", setup_sf_count_once, [] {}, {}));
}
