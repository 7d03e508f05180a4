// ============================================================================
// tb_tests_dpath.cpp
// Memory error scenarios of the data path
// ============================================================================
#include <cstdio>

#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Lines and scripts
// ----------------------------------------------------------------------------
int line_count = 0;

// Tags from 600 up stay clear of the lines of the shared scenarios
uint64_t error_line() {
  int n     = line_count++;
  int slice = n % kSlices;
  int set   = (n / kSlices * 41 + 5) % TB_SF_SETS;
  int tag   = 600 + n / (kSlices * TB_SF_SETS);
  return make_line(slice, set, static_cast<uint64_t>(tag));
}

uint64_t value_count = 1;

void add(int core, Operation::Kind kind, uint64_t line, int word, uint64_t value) {
  Operation operation;
  operation.kind  = kind;
  operation.line  = line;
  operation.word  = word;
  operation.value = value;
  env->cores[core].program.push_back(operation);
}

void load(int core, uint64_t line) { add(core, Operation::Load, line, 0, 0); }

void store(int core, uint64_t line, int word) {
  add(core, Operation::Store, line, word, (static_cast<uint64_t>(core + 1) << 48) | value_count++);
}

// ----------------------------------------------------------------------------
// Read retries
// ----------------------------------------------------------------------------
std::vector<uint64_t> retry_lines;

// Each line fails its first read once. With MEM_RETRY at its reset value of
// one, the retry returns the line and the core must see clean data: a read
// that was not retried would arrive poisoned and fail the reference check.
void setup_read_retry() {
  for (int i = 0; i < 32; i++) {
    uint64_t line = error_line();
    retry_lines.push_back(line);
    env->backing.transient_errors[line] = 1;
  }
  for (int i = 0; i < 32; i++) {
    int core = i % kCores;
    if (i % 2)
      store(core, retry_lines[i], i % kWords);
    else
      load(core, retry_lines[i]);
  }
  for (int i = 0; i < 32; i++) load((i + 7) % kCores, retry_lines[i]);
}

// Random loads and stores over a small line set while single read errors
// keep being armed, so retries interleave with first reads and with each other
int armed = 0;

void setup_read_retry_random() {
  for (int i = 0; i < 24; i++) retry_lines.push_back(error_line());
  for (int core = 0; core < kCores; core++) {
    for (int op = 0; op < 40; op++) {
      uint64_t line = retry_lines[env->random.range(0, static_cast<int>(retry_lines.size()) - 1)];
      if (env->random.range(0, 99) < 50)
        load(core, line);
      else
        store(core, line, env->random.range(0, kWords - 1));
      if (env->random.range(0, 9) == 0) add(core, Operation::Flush, line, 0, 1);
    }
  }
}

void read_retry_cycle() {
  if (env->cycle % 41 != 0) return;
  uint64_t line = retry_lines[env->random.range(0, static_cast<int>(retry_lines.size()) - 1)];
  auto     found = env->backing.transient_errors.find(line);
  if (found == env->backing.transient_errors.end() || found->second == 0) {
    env->backing.transient_errors[line] = 1;
    armed++;
  }
}

void check_read_retry_random() {
  printf("INFO read errors armed %d\n", armed);
  if (armed < 20) env->fail("only %d read errors armed", armed);
}

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
std::vector<TestCase> build_dpath_tests() {
  std::vector<TestCase> tests;
  TestCase test{};
  test.name      = "mem_read_retry";
  test.configure = [](Config& config) { config.max_cycles = 100000; };
  test.setup     = setup_read_retry;
  tests.push_back(test);

  test            = TestCase{};
  test.name       = "mem_read_retry_random";
  test.configure  = [](Config& config) { config.max_cycles = 400000; };
  test.setup      = setup_read_retry_random;
  test.each_cycle = read_retry_cycle;
  test.check      = check_read_retry_random;
  tests.push_back(test);
  return tests;
}

}  // namespace

const TestCase* find_dpath_test(const std::string& name) {
  static std::vector<TestCase> tests = build_dpath_tests();
  for (const TestCase& test : tests)
    if (name == test.name) return &test;
  return nullptr;
}
