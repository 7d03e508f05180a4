// ============================================================================
// tb_tests_surv.cpp
// Memory write path, retries, syndromes and recovery drains
// ============================================================================
#include <cstdio>
#include <memory>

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

Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }

int start_signal() {
  int go = program_signal();
  steps.call([go] { env->signals.insert(go); });
  return go;
}

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

bool loaded(int core, int tag, uint64_t& value) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) {
      value = result.value;
      return true;
    }
  return false;
}

void expect_load(int core, int tag, uint64_t want, const char* what) {
  steps.call([=] {
    uint64_t value = 0;
    if (!loaded(core, tag, value)) env->fail("%s: core %d has no load tagged %d", what, core, tag);
    else if (value != want)
      env->fail("%s: core %d read %016llx, expected %016llx", what, core, (unsigned long long)value, (unsigned long long)want);
  });
}

void expect_slice_count(int slice, int error, int want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-14s slice %d %u, expected %d\n", name, slice, data, want);
    if (failed || static_cast<int>(data) != want) env->fail("%s count of slice %d is %u, expected %d", name, slice, data, want);
  });
}

void expect_flt_used(int slice, int want, const char* what) {
  steps.expect(slice_reg(slice, kRegSliceStatus), 0xf0, static_cast<uint32_t>(want) << 4, what);
}

uint32_t inject(int target, int slice) { return 1u | static_cast<uint32_t>(target) << 1 | (1u << slice) << 8; }

void wait_injected(const char* what) {
  auto state = std::make_shared<int>(0);
  auto asked = std::make_shared<uint64_t>(0);
  steps.until(
      [=] {
        if (*state == 2) return true;
        if (*state == 0 && env->cycle > *asked + 8) {
          *state = 1;
          *asked = env->cycle;
          apb.read(kRegInjCtrl, [=](uint32_t data, bool, int) { *state = (data & 1) ? 0 : 2; });
        }
        return false;
      },
      20000, what);
}

void hold_memory(int slice, bool aw, bool w) {
  env->memory[slice].aw_held = aw;
  env->memory[slice].w_held  = w;
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
std::function<void()> cycle_hook;

void common_configure(Config& config) {
  config.max_cycles = 300000;
  config.watchdog   = 30000;
}

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  TestCase test{};
  test.name      = name;
  test.configure = common_configure;
  test.setup     = [setup] {
    steps.clear();
    cycle_hook = nullptr;
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] {
    if (cycle_hook) cycle_hook();
    steps.run();
  };
  test.covers = covers;
  return test;
}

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

// ----------------------------------------------------------------------------
// Data-buffer syndromes at programmed positions
// ----------------------------------------------------------------------------
// A data-buffer word carries an extended Hamming code over its 64 data bits
// and the poison bit. A flip of codeword bit k gives 0x80 | p, where p is
// the k-th position from 3 that is not a power of two for the 65 data bits,
// 2^c for Hamming check bit c, and 0 for the parity bit.
constexpr int kDataBits  = 65;
constexpr int kCheckBits = 8;

uint32_t expected_syndrome(int bit) {
  if (bit >= kDataBits) {
    int check = bit - kDataBits;
    return check == kCheckBits - 1 ? 0x80u : 0x80u | 1u << check;
  }
  int position = 2, count = -1;
  while (count < bit) {
    position++;
    if (position & (position - 1)) count++;
  }
  return 0x80u | static_cast<uint32_t>(position);
}

const int kSyndromeBits[] = {0, 1, 2, 3, 4, 10, 33, 63, 64, 65, 66, 68, 71, 72};

void check_db_record(int slice, int unit, int bit, int word, uint64_t line, const char* what) {
  uint32_t want = expected_syndrome(bit);
  steps.read(rec_info(slice, kErrDbCorr), [=](uint32_t data, bool failed, int) {
    uint32_t got_unit = data >> 2 & 15, got = data >> 6 & 0xff, way = data >> 22 & 15, beat = data >> 26 & 1;
    printf("SYNDROME %s bit %2d word %d: %02x, expected %02x\n", what, bit, word, got, want);
    if (failed || !(data & 1) || got_unit != static_cast<uint32_t>(unit) || got != want || way != static_cast<uint32_t>(word) || beat != 0)
      env->fail("%s DB_CORR record of slice %d after a flip of bit %d of word %d is %08x (unit %u syndrome %02x word %u beat %u), expected unit %d syndrome %02x",
                what, slice, bit, word, data, got_unit, got, way, beat, unit, want);
  });
  steps.expect(rec_addr_lo(slice, kErrDbCorr), 0xffffffff, static_cast<uint32_t>(line), std::string(what) + " DB_CORR record address");
  steps.write(rec_info(slice, kErrDbCorr), 1);
}

void setup_db_syndrome() {
  const int buffer_slice = 1, victim_slice = 6;
  wait_init();
  steps.write(kRegScrubRate, 0);
  int last = start_signal();
  int index = 0;
  for (int bit : kSyndromeBits) {
    int      word   = index % 4;
    int      core   = index % 8;
    uint64_t fetched = make_line(buffer_slice, (130 + index) % TB_SF_SETS, 3500);
    uint64_t written = make_line(victim_slice, (150 + index) % TB_SF_SETS, 3501);
    uint64_t value   = value_of(core);

    // Line buffer row filled from memory
    steps.then(signalled(last));
    steps.write(kRegInjPos, static_cast<uint32_t>(word) << 8 | static_cast<uint32_t>(bit));
    steps.write(kRegInjCtrl, inject(1, buffer_slice));
    int armed = start_signal();
    int read  = run_after(core, armed, {load(fetched, word, 100 + index)});
    steps.then(signalled(read));
    wait_injected("the line-buffer injection");
    expect_load(core, 100 + index, initial_line(fetched)[word], "line read through an upset line-buffer row");
    check_db_record(buffer_slice, 2, bit, word, 0, "line buffer");

    // Victim row of a WriteBack
    int owned = run_after(core, read, {store(written, word, value), fence()});
    steps.then(signalled(owned));
    steps.write(kRegInjCtrl, inject(2, victim_slice));
    int go      = start_signal();
    int flushed = run_after(core, go, {write_back(written)});
    steps.then(signalled(flushed));
    wait_injected("the victim-data injection");
    steps.until([=] { return env->memory[victim_slice].idle() && env->backing.writes_of[written] == 1; }, 4000, "the WriteBack's memory write");
    steps.call([=] {
      if (env->backing.read(written)[word] != value) env->fail("line %011llx reached memory with word %d wrong", (unsigned long long)written, word);
    });
    check_db_record(victim_slice, 3, bit, word, written, "victim data");
    last = flushed;
    index++;
  }
  steps.then(signalled(last));
  expect_slice_count(buffer_slice, kErrDbUncorr, 0, "DB_UNCORR");
  expect_slice_count(victim_slice, kErrDbUncorr, 0, "DB_UNCORR");
}

// ----------------------------------------------------------------------------
// Set recovery with live victim entries of the set
// ----------------------------------------------------------------------------
// Twelve cores fill one set with dirty lines. With memory writes held, one
// line is written back and its way refilled. Then, with the holders keeping
// their snoop answers back, a store to a thirteenth line recalls a victim, the
// entry is upset and a load to the set finds it. The recall entry stays
// recalling until the holders answer, so SnpInvalidateSet must not leave
// before the SnpRecall has been answered. Every dirty line must reach memory once, by
// WriteBack, recall or SnpInvalidateSet, and read back after the release.
constexpr int kDrainSlice = 5;
constexpr int kDrainSet   = 77 % TB_SF_SETS;
constexpr int kDrainLines = 15;

struct RecallWatch {
  std::map<int, uint32_t> waiting;
  std::map<int, uint64_t> lines;
  int      recalls  = 0;
  int      sweeps   = 0;
  uint64_t recalled = 0;
  uint64_t answered = 0;
  uint64_t swept    = 0;
};

std::shared_ptr<RecallWatch> recall_watch;

void clear_recall_target(int htid, int source) {
  auto found = recall_watch->waiting.find(htid);
  if (found == recall_watch->waiting.end() || !found->second) return;
  found->second &= ~(1u << source);
  if (!found->second) recall_watch->answered = env->cycle;
}

void watch_recalls() {
  if (env->in_reset || !recall_watch) return;
  Vcvh_top* top   = env->top;
  const int slice = kDrainSlice;
  if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
    for (int slot = 0; slot < 2; slot++)
      if (get_field(top->s_rsp_slot_valid, slice * 2 + slot, 1))
        clear_recall_target(static_cast<int>(get_field(top->s_rsp_htid, (slice * 2 + slot) * kHtidBits, kHtidBits)),
                            static_cast<int>(get_field(top->s_rsp_src, (slice * 2 + slot) * 5, 5)));
  if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_beat, slice, 1))
    clear_recall_target(static_cast<int>(PORT_GET(s_dat_htid, slice, kHtidBits)), static_cast<int>(PORT_GET(s_dat_src, slice, 5)));
  if (!PORT_GET(m_snp_valid, slice, 1) || !PORT_GET(m_snp_ready, slice, 1)) return;
  int      opcode  = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
  int      htid    = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
  uint64_t line    = PORT_GET(m_snp_addr, slice, 48) >> 6;
  uint32_t targets = static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
  if (opcode == kSnpRecall) {
    recall_watch->waiting[htid] = targets;
    recall_watch->lines[htid]   = line;
    recall_watch->recalls++;
    recall_watch->recalled = env->cycle;
  }
  if (opcode != kSnpInvSet) return;
  recall_watch->sweeps++;
  recall_watch->swept = env->cycle;
  if (!recall_watch->recalls) env->fail("SnpInvalidateSet sent before any SnpRecall, so the recall never overlapped the recovery");
  for (const auto& [entry, wait] : recall_watch->waiting)
    if (wait && line_set(recall_watch->lines[entry]) == line_set(line))
      env->fail("SnpInvalidateSet sent while the SnpRecall of line %011llx (htid %d) still waits for cores %08x",
                (unsigned long long)recall_watch->lines[entry], entry, wait);
}

void configure_drain(Config& config) {
  common_configure(config);
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
}

void setup_recover_drain() {
  auto lines  = std::make_shared<std::vector<uint64_t>>();
  auto values = std::make_shared<std::vector<uint64_t>>();
  for (int index = 0; index < kDrainLines; index++) {
    lines->push_back(make_line(kDrainSlice, kDrainSet, static_cast<uint64_t>(3600 + index)));
    values->push_back(value_of(index));
  }
  const std::vector<uint64_t>& line = *lines;
  auto start = std::make_shared<uint64_t>(0);
  wait_init();
  steps.write(kRegScrubRate, 0);

  // Twelve ways held dirty
  int go = start_signal();
  std::vector<int> filled;
  for (int core = 0; core < 12; core++) filled.push_back(run_after(core, go, {store(line[core], 0, (*values)[core]), fence()}));
  for (int id : filled) steps.then(signalled(id));

  // A WriteBack queued behind held writes, and its way taken again
  steps.call([] { hold_memory(kDrainSlice, true, true); });
  int queued = run_after(1, filled.back(), {write_back(line[1])});
  steps.then(signalled(queued));
  int refill = run_after(14, queued, {store(line[14], 0, (*values)[14]), fence()});
  steps.then(signalled(refill));

  // Recall, upset and the load that finds it, with snoop answers held
  steps.call([=] {
    recall_watch     = std::make_shared<RecallWatch>();
    env->sample_hook = watch_recalls;
    *start = env->cycle;
    for (int core = 0; core < kDrainLines; core++) env->cores[core].snoops_held_until = *start + 800;
    push_op(12, store(line[12], 0, (*values)[12]));
    push_op(12, fence());
    push_op(13, pause(30));
    push_op(13, load(line[13], 0, 13));
  });
  steps.until([=] { return env->cycle >= *start + 60; }, 200, "the upset time");
  steps.call([] { upset_sf_entry(kDrainSlice, kDrainSet, 3); });
  steps.until([=] { return env->cycle >= *start + 1500; }, 2000, "the end of the write stall");
  steps.call([] { hold_memory(kDrainSlice, false, false); });
  steps.until([] { return env->cores[12].quiet() && env->cores[13].quiet() && env->cores[12].program_done() && env->cores[13].program_done(); }, 20000,
              "the requests to the recovered set");
  steps.until([] { return env->memory[kDrainSlice].idle(); }, 20000, "the memory writes of the set");
  steps.wait(200);
  steps.until([] { return env->memory[kDrainSlice].idle(); }, 20000, "the memory writes of the set");

  // Each dirty line written once, the loaded line never
  steps.call([=] {
    for (int index = 0; index < kDrainLines; index++) {
      int writes = env->backing.writes_of[line[index]];
      int want   = index == 13 ? 0 : 1;
      if (writes != want) env->fail("line %011llx of the recovered set written %d times, expected %d", (unsigned long long)line[index], writes, want);
      if (want && env->backing.read(line[index])[0] != (*values)[index])
        env->fail("line %011llx of the recovered set holds %016llx in memory, expected %016llx", (unsigned long long)line[index],
                  (unsigned long long)env->backing.read(line[index])[0], (unsigned long long)(*values)[index]);
    }
  });
  steps.call([] {
    printf("RECALLS %d SnpRecall sent at %llu and answered at %llu, %d SnpInvalidateSet sent at %llu\n", recall_watch->recalls,
           (unsigned long long)recall_watch->recalled, (unsigned long long)recall_watch->answered, recall_watch->sweeps, (unsigned long long)recall_watch->swept);
    if (recall_watch->recalls != 1 || recall_watch->sweeps != 1)
      env->fail("%d SnpRecall and %d SnpInvalidateSet seen, expected one of each", recall_watch->recalls, recall_watch->sweeps);
  });
  expect_slice_count(kDrainSlice, kErrSfUncorr, 1, "SF_UNCORR");
  steps.expect(slice_reg(kDrainSlice, kRegSliceStatus), 0x2, 0, "SLICE_STATUS.RECOVERING after the release");

  int reread = start_signal();
  std::vector<Operation> program;
  for (int index = 0; index < kDrainLines; index++) program.push_back(load(line[index], 0, 200 + index));
  int checked = run_after(20, reread, program);
  steps.then(signalled(checked));
  steps.call([=] {
    for (int index = 0; index < kDrainLines; index++) {
      uint64_t value = 0;
      uint64_t want  = index == 13 ? initial_line(line[index])[0] : (*values)[index];
      if (!loaded(20, 200 + index, value)) env->fail("no read back of line %011llx", (unsigned long long)line[index]);
      else if (value != want)
        env->fail("line %011llx read back %016llx after the release, expected %016llx", (unsigned long long)line[index], (unsigned long long)value,
                  (unsigned long long)want);
    }
  });
}

}  // namespace

void add_surv_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("surv_w_stall", setup_w_stall));
  tests.push_back(scenario("surv_write_retry", setup_write_retry, {"memory write retried", "failed line written again"}));
  TestCase test  = scenario("surv_victim_chain", setup_victim_chain);
  test.configure = configure_chain;
  tests.push_back(test);
  tests.push_back(scenario("surv_db_syndrome", setup_db_syndrome));
  test           = scenario("surv_recover_drain", setup_recover_drain, {"SnpInvalidateSet", "SnpRecall"});
  test.configure = configure_drain;
  tests.push_back(test);
}
