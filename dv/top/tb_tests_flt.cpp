// ============================================================================
// tb_tests_flt.cpp
// Every entry of one slice's failed-line table
// ============================================================================
#include <cstdio>
#include <cstring>
#include <memory>
#include <vector>

#include "tb_io.h"
#include "tb_tests.h"

namespace {

constexpr int kFltSlice                = 5;
constexpr int kFltLines                = 8;
constexpr int kFltFirst                = 120;
constexpr int kReadOrder[kFltLines]    = {5, 2, 7, 0, 3, 6, 1, 4};
constexpr int kRewritten[]             = {6, 1, 3, 7};
constexpr int kKeptPoison[]            = {0, 2, 4, 5};

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

uint64_t flt_line(int index) { return error_line(kFltSlice, kFltFirst + index); }

// ----------------------------------------------------------------------------
// Register checks
// ----------------------------------------------------------------------------
void expect_status(uint32_t value, const char* what) { steps.expect(slice_reg(kFltSlice, kRegSliceStatus), 0xf6, value, what); }

void expect_slice_count(int error, uint32_t value, const char* name) {
  steps.read(err_count(kFltSlice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-14s slice %d %u, expected %u\n", name, kFltSlice, data, value);
    if (failed || data != value) env->fail("%s count of slice %d is %u, expected %u", name, kFltSlice, data, value);
  });
}

void expect_other_counts_zero(int error, const char* name) {
  for (int slice = 0; slice < kSlices; slice++) {
    if (slice == kFltSlice) continue;
    steps.read(err_count(slice, error), [=](uint32_t data, bool, int) {
      if (data) env->fail("%s count of slice %d is %u, expected 0", name, slice, data);
    });
  }
}

// ----------------------------------------------------------------------------
// Loads seen at the core
// ----------------------------------------------------------------------------
// The load result is checked on the core's own copy, which holds the poison
// mask of the CompData that filled it.
void expect_core_poison(int core, uint64_t line, int poison, const char* when) {
  steps.call([=] {
    const Core::CacheLine* copy = env->cores[core].find_line(line);
    if (!copy || !copy->data_valid) {
      env->fail("core %d holds no copy of line %011llx %s", core, (unsigned long long)line, when);
      return;
    }
    if (copy->poison != poison)
      env->fail("line %011llx %s: CompData poison mask %d, expected %d", (unsigned long long)line, when, copy->poison, poison);
  });
}

uint64_t burst_word(const DmaBurst& burst, int word) {
  uint64_t value = 0;
  std::memcpy(&value, burst.data[static_cast<size_t>(word / 4)].data() + (word % 4) * 8, sizeof(value));
  return value;
}

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
void setup_flt_entries() {
  env->reference.check_retries = true;
  for (int index = 0; index < kFltLines; index++) env->backing.write_errors.insert(flt_line(index));
  wait_init();

  // Fill the table in index order
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int filled = go;
  for (int index = 0; index < kFltLines; index++) {
    uint64_t line = flt_line(index);
    filled        = run_after(index % 4, filled, {store(line, index % 8, 0x5a00000000000000ull | static_cast<uint64_t>(index)), fence(), flush(line)});
  }
  steps.then(signalled(filled));
  steps.until([] { return env->backing.writes_of[flt_line(kFltLines - 1)] >= 2 && env->reference.failed_lines[kFltSlice].size() >= kFltLines; }, 4000, "the last failed write");
  steps.wait(20);
  steps.call([] {
    for (int index = 0; index < kFltLines; index++) {
      uint64_t line = flt_line(index);
      if (env->backing.writes_of[line] != 2) env->fail("failing write of line %d made %d attempts, expected 2", index, env->backing.writes_of[line]);
    }
    if (static_cast<int>(env->reference.failed_lines[kFltSlice].size()) != kFltLines)
      env->fail("reference holds %zu failed lines, expected %d", env->reference.failed_lines[kFltSlice].size(), kFltLines);
  });
  expect_status(0x80, "SLICE_STATUS with the table full");
  expect_slice_count(kErrMemWrFail, kFltLines, "MEM_WR_FAIL");
  expect_slice_count(kErrFltFull, 0, "FLT_FULL");
  expect_other_counts_zero(kErrMemWrFail, "MEM_WR_FAIL");

  // Read every entry out of order
  int read_done = filled;
  for (int index : kReadOrder) {
    uint64_t line = flt_line(index);
    read_done     = run_after(8, read_done, {load(line, index % 8)});
    steps.then(signalled(read_done));
    expect_core_poison(8, line, 3, "read from the table");
    int checked = program_signal();
    steps.call([=] { env->signals.insert(checked); });
    read_done = run_after(8, checked, {flush(line)});
  }
  steps.then(signalled(read_done));
  expect_status(0x80, "SLICE_STATUS after the reads");

  // Rewrite some lines whole from the I/O port
  steps.call([] {
    for (int index : kRewritten) env->backing.write_errors.erase(flt_line(index));
  });
  auto tags = std::make_shared<std::vector<int>>();
  steps.call([tags] {
    for (int index : kRewritten) tags->push_back(dma.write(index % 8, flt_line(index) << 6, 1, 5, kBurstIncr));
  });
  steps.until([] { return dma.idle(); }, 20000, "completion of the rewrites");
  steps.until([] { return env->reference.failed_lines[kFltSlice].size() <= kFltLines - 4; }, 4000, "the memory writes of the rewrites");
  steps.wait(20);
  expect_status(static_cast<uint32_t>(kFltLines - 4) << 4, "SLICE_STATUS after the rewrites");

  // Rewritten lines read new data, the others stay poisoned
  int final_done = program_signal();
  steps.call([=] { env->signals.insert(final_done); });
  int check_done = final_done;
  for (size_t position = 0; position < 4; position++) {
    int      index = kRewritten[position];
    uint64_t line  = flt_line(index);
    int      word  = (index * 3) % 8;
    check_done     = run_after(9, check_done, {load(line, word, index)});
    steps.then(signalled(check_done));
    expect_core_poison(9, line, 0, "after its rewrite");
    steps.call([=] {
      const DmaBurst& burst = dma.bursts[static_cast<size_t>((*tags)[position])];
      const Core&     core  = env->cores[9];
      bool            found = false;
      for (const LoadResult& result : core.loads) {
        if (result.tag != index || result.line != line) continue;
        found = true;
        if (result.value != burst_word(burst, word))
          env->fail("line %011llx word %d read %016llx after its rewrite, expected %016llx", (unsigned long long)line, word,
                    (unsigned long long)result.value, (unsigned long long)burst_word(burst, word));
      }
      if (!found) env->fail("no load result for rewritten line %011llx", (unsigned long long)line);
    });
  }
  for (int index : kKeptPoison) {
    uint64_t line = flt_line(index);
    check_done    = run_after(10, check_done, {load(line, 0)});
    steps.then(signalled(check_done));
    expect_core_poison(10, line, 3, "kept in the table");
  }
  steps.then(signalled(check_done));
  expect_status(static_cast<uint32_t>(kFltLines - 4) << 4, "SLICE_STATUS at the end");
  expect_slice_count(kErrMemWrFail, kFltLines, "MEM_WR_FAIL at the end");
  expect_slice_count(kErrFltFull, 0, "FLT_FULL at the end");
  steps.call([] {
    if (env->reference.poison_all[kFltSlice]) env->fail("reference: the slice poison flag was set with the table not overfull");
  });
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_flt_tests(std::vector<TestCase>& tests) {
  TestCase test{};
  test.name      = "err_flt_entries";
  test.configure = [](Config& config) {
    config.max_cycles = 200000;
    config.watchdog   = 30000;
  };
  test.setup = [] {
    steps.clear();
    setup_flt_entries();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] { steps.run(); };
  test.covers     = {"memory write failed into the failed-line table", "failed line written again", "poisoned CompData delivered"};
  tests.push_back(test);
}
