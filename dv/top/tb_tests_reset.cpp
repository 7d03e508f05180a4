// ============================================================================
// tb_tests_reset.cpp
// Resets of a single clock edge
// ============================================================================
#include <cstdio>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace {

constexpr int      kPoisonSlice = 3;
constexpr int      kFailedLines = 9;
constexpr uint32_t kStatusMask  = 0xf6;
constexpr uint32_t kStatusFull  = 0x84;

uint64_t failing_line(int index) { return error_line(kPoisonSlice, 140 + index); }
uint64_t clean_line() { return error_line(kPoisonSlice, 160); }
uint64_t other_line(int index) { return error_line(index % kSlices, 170 + index); }

bool after_done = false;

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

void expect_unpoisoned(int core, uint64_t line) {
  steps.call([=] {
    const Core::CacheLine* copy = env->cores[core].find_line(line);
    if (!copy || !copy->data_valid) env->fail("core %d holds no copy of line %011llx after the reset", core, (unsigned long long)line);
    else if (copy->poison)
      env->fail("line %011llx read after the reset with poison mask %d, expected none", (unsigned long long)line, copy->poison);
  });
}

// ----------------------------------------------------------------------------
// Slice poison flag cleared by a one-edge reset
// ----------------------------------------------------------------------------
void setup_poison_reset() {
  after_done = false;
  for (int index = 0; index < kFailedLines; index++) env->backing.write_errors.insert(failing_line(index));

  // Nine failed writes overflow the failed-line table and set POISON_ALL
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int last = go;
  for (int index = 0; index < kFailedLines; index++)
    last = run_after(index, last, {store(failing_line(index), 1, 0x5100 + static_cast<uint64_t>(index)), fence(), flush(failing_line(index))});
  steps.then(signalled(last));
  steps.wait(400);
  steps.expect(slice_reg(kPoisonSlice, kRegSliceStatus), kStatusMask, kStatusFull, "SLICE_STATUS with the table full");

  // Loads of every slice are in flight when the reset edge comes
  int busy = program_signal();
  for (int core = 16; core < 24; core++) run_after(core, busy, {load(other_line(core)), load(other_line(core + 8)), load(clean_line())});
  steps.call([=] { env->signals.insert(busy); });
  steps.wait(12);
  auto asked = std::make_shared<uint64_t>(0);
  steps.call([=] {
    *asked = env->cycle;
    request_reset();
  });
  steps.until([=] { return env->reset_end > *asked; }, 100, "one-edge reset");

  // The table and the flag start empty, and reads of the slice carry no poison
  wait_init();
  steps.expect(slice_reg(kPoisonSlice, kRegSliceStatus), kStatusMask, 0x00, "SLICE_STATUS after the reset");
  int  again = program_signal();
  auto done  = std::make_shared<int>(0);
  steps.call([=] {
    env->backing.write_errors.clear();
    run_after(4, again, {store(failing_line(1), 2, 0x5200), fence(), flush(failing_line(1))});
    *done = run_after(2, again, {load(clean_line()), load(failing_line(0)), load(other_line(3))});
    env->signals.insert(again);
  });
  steps.then([=] { return env->signals.count(*done) != 0; });
  expect_unpoisoned(2, clean_line());
  expect_unpoisoned(2, failing_line(0));
  steps.wait(300);
  steps.expect(slice_reg(kPoisonSlice, kRegSliceStatus), kStatusMask, 0x00, "SLICE_STATUS after traffic");
  steps.call([] { after_done = true; });
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_reset_tests(std::vector<TestCase>& tests) {
  TestCase test = scenario_frame("reset_one_edge_poison", setup_poison_reset,
                                 {"memory write failed with the failed-line table full", "reset of one clock edge", "reset with transactions in flight"},
                                 {200000, 30000});
  test.after_reset = [] { hold_until_steps_done(31); };
  test.check       = [] {
    if (!after_done) env->fail("traffic after the reset did not complete");
  };
  test.reset_edges = 1;
  tests.push_back(test);
}
