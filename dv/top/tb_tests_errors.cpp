// ============================================================================
// tb_tests_errors.cpp
// Error, poison, recovery and register scenarios
// ============================================================================
#include <array>
#include <cstdio>
#include <cstring>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace failed_lines {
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

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("err_flt_entries", setup_flt_entries,
                                 {"memory write failed into the failed-line table", "failed line written again", "poisoned CompData delivered"},
                                 {200000, 30000}));
}

}  // namespace
}  // namespace failed_lines

Steps steps;

// ----------------------------------------------------------------------------
// Step sequencer run from the per-cycle hook
// ----------------------------------------------------------------------------
constexpr int kStepsDone = 900000;

Steps& Steps::then(Step step) {
  list_.push_back(std::move(step));
  return *this;
}

Steps& Steps::call(std::function<void()> action) {
  return then([action] {
    action();
    return true;
  });
}

Steps& Steps::wait(uint64_t cycles) {
  auto end = std::make_shared<uint64_t>(0);
  return then([end, cycles] {
    if (!*end) *end = env->cycle + cycles;
    env->progress = env->cycle;
    return env->cycle >= *end;
  });
}

Steps& Steps::until(std::function<bool()> condition, uint64_t limit, std::string what) {
  auto start = std::make_shared<uint64_t>(0);
  return then([=] {
    if (!*start) *start = env->cycle;
    if (condition()) return true;
    env->progress = env->cycle;
    if (env->cycle > *start + limit) {
      env->fail("%s did not happen within %llu cycles", what.c_str(), (unsigned long long)limit);
      return true;
    }
    return false;
  });
}

Steps& Steps::write(uint32_t addr, uint32_t data, int strb) {
  auto state = std::make_shared<int>(0);
  return then([=] {
    if (*state == 0) {
      *state = 1;
      apb.write(addr, data, strb, [state](uint32_t, bool, int) { *state = 2; });
    }
    return *state == 2;
  });
}

Steps& Steps::read(uint32_t addr, std::function<void(uint32_t, bool, int)> check) {
  auto state = std::make_shared<int>(0);
  return then([=] {
    if (*state == 0) {
      *state = 1;
      apb.read(addr, [state, check](uint32_t data, bool error, int waits) {
        check(data, error, waits);
        *state = 2;
      });
    }
    return *state == 2;
  });
}

Steps& Steps::expect(uint32_t addr, uint32_t mask, uint32_t value, std::string what) {
  return read(addr, [=](uint32_t data, bool error, int) {
    if (error) env->fail("%s: PSLVERR on a read of %04x", what.c_str(), addr);
    else if ((data & mask) != value)
      env->fail("%s: register %04x reads %08x under mask %08x, expected %08x", what.c_str(), addr, data & mask, mask, value);
  });
}

void Steps::run() {
  while (at_ < list_.size() && env->errors == 0) {
    if (!list_[at_]()) return;
    at_++;
    env->progress = env->cycle;
  }
  if (at_ >= list_.size()) env->signals.insert(kStepsDone);
}

// ----------------------------------------------------------------------------
// Programs and lines
// ----------------------------------------------------------------------------
Operation make_op(Operation::Kind kind, uint64_t line, int word, uint64_t value, int count, int tag) {
  Operation operation;
  operation.kind  = kind;
  operation.line  = line;
  operation.word  = word;
  operation.value = value;
  operation.count = count;
  operation.tag   = tag;
  return operation;
}

void push_op(int core, const Operation& operation) { env->cores[core].program.push_back(operation); }

void hold_until_steps_done(int core) { push_op(core, make_op(Operation::Await, 0, 0, 0, kStepsDone)); }

uint64_t error_line(int slice, int index) {
  return make_line(slice, (index * 29 + 3) % TB_SF_SETS, static_cast<uint64_t>(2000 + index / TB_SF_SETS));
}

int program_signal() {
  static int next = 800000;
  return next++;
}

// ----------------------------------------------------------------------------
// Operations and steps shared by the directed tests
// ----------------------------------------------------------------------------
Operation load(uint64_t line, int word, int tag) { return make_op(Operation::Load, line, word, 0, 0, tag); }
Operation store(uint64_t line, int word, uint64_t value) { return make_op(Operation::Store, line, word, value); }
Operation flush(uint64_t line, int mode) { return make_op(Operation::Flush, line, 0, static_cast<uint64_t>(mode)); }
Operation fence() { return make_op(Operation::Fence); }

Operation atomic_add(uint64_t line, int word, uint64_t operand, int tag) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand, 0, tag);
  operation.atop      = 1;
  operation.atsize    = 1;
  operation.offset    = word * 8;
  return operation;
}

// Runs a list of operations on one core after a signal, then raises its own
int run_after(int core, int after, const std::vector<Operation>& operations) {
  if (after) push_op(core, make_op(Operation::Await, 0, 0, 0, after));
  for (const Operation& operation : operations) push_op(core, operation);
  int done = program_signal();
  push_op(core, make_op(Operation::Signal, 0, 0, 0, done));
  return done;
}

Steps::Step signalled(int id) {
  return [id] { return env->signals.count(id) != 0; };
}

Steps::Step all_signalled(std::vector<int> ids) {
  return [ids] {
    for (int id : ids)
      if (!env->signals.count(id)) return false;
    return true;
  };
}

namespace {

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x40) << 48) | stamp++; }

// Sum of one error counter over all slices, delivered to a callback
void count_all(int error, std::function<void(uint32_t)> done) {
  auto sum = std::make_shared<uint32_t>(0);
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(err_count(slice, error), [=](uint32_t data, bool, int) {
      *sum += data;
      if (slice == kSlices - 1) done(*sum);
    });
}

void expect_count(int error, std::function<int()> expected, const char* name) {
  count_all(error, [=](uint32_t total) {
    int want = expected();
    printf("COUNT %-14s %u, expected %d\n", name, total, want);
    if (static_cast<int>(total) != want) env->fail("%s count %u, expected %d", name, total, want);
  });
}

constexpr Limits kLimits{200000, 30000};

void common_configure(Config& config) { kLimits.apply(config); }

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  return scenario_frame(name, setup, covers, kLimits);
}

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
struct Field {
  uint32_t addr;
  uint32_t reset;
  uint32_t writable;
  const char* name;
};

const Field kGlobals[] = {
    {kRegCtrl, 0x3, 0x3, "CTRL"},
    {kRegScrubRate, 0x400, 0xffff, "SCRUB_RATE"},
    {kRegMemRetry, 0x1, 0xf, "MEM_RETRY"},
    {kRegTimeout, 0x100, 0xffff, "TIMEOUT"},
    {kRegInjCtrl, 0x0, 0xff3e, "INJ_CTRL"},
    {kRegInjInterval, 0x3e8, 0xffff, "INJ_INTERVAL"},
    {kRegInjPos, 0x0, 0xf7f, "INJ_POS"},
    {kRegIrqEnable, 0x3ea, 0x3ff, "IRQ_ENABLE"},
};

void setup_registers() {
  // Before initialization ends the global registers answer and DONE is clear
  steps.read(kRegInitStatus, [](uint32_t data, bool error, int waits) {
    if (error || waits) env->fail("INIT_STATUS read right after reset: error %d, %d wait states", error, waits);
    if (env->cycle < env->reset_end + TB_SF_SETS / 8 && (data & 0x100)) env->fail("INIT_STATUS.DONE set %llu cycles after reset", (unsigned long long)(env->cycle - env->reset_end));
  });
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  steps.wait(8);
  steps.expect(kRegInitStatus, 0xffffffff, 0x1ff, "INIT_STATUS after initialization");

  // Reset values with no wait states
  for (const Field& field : kGlobals)
    steps.read(field.addr, [field](uint32_t data, bool error, int waits) {
      if (error || waits) env->fail("%s: error %d, %d wait states", field.name, error, waits);
      if (data != field.reset) env->fail("%s resets to %08x, expected %08x", field.name, data, field.reset);
    });
  steps.expect(kRegIrqStatus, 0xffffffff, 0, "IRQ_STATUS at reset");
  steps.expect(kRegIrqRaw, 0xffffffff, 0, "IRQ_RAW at reset");

  // Writable bits, reserved bits and byte strobes
  for (const Field& field : kGlobals) {
    steps.write(field.addr, 0xffffffff & ~1u);
    steps.expect(field.addr, 0xffffffff, field.writable & ~1u, std::string(field.name) + " after writing ones");
    steps.write(field.addr, 0x0);
    steps.expect(field.addr, 0xffffffff, 0, std::string(field.name) + " after writing zero");
    steps.write(field.addr, 0xa5a5a5a5 & ~1u, 0x1);
    steps.expect(field.addr, 0xffffffff, 0xa4 & field.writable, std::string(field.name) + " after a byte-0 write");
    steps.write(field.addr, field.reset);
    steps.expect(field.addr, 0xffffffff, field.reset, std::string(field.name) + " restored");
  }
  steps.write(kRegMemRetry, 0x5);
  steps.expect(kRegMemRetry, 0xffffffff, 0x5, "MEM_RETRY");
  steps.write(kRegMemRetry, 0x1);

  // Read-only registers ignore writes
  steps.write(kRegInitStatus, 0);
  steps.expect(kRegInitStatus, 0xffffffff, 0x1ff, "INIT_STATUS after a write");
  steps.write(kRegIrqRaw, 0x3ff);
  steps.expect(kRegIrqRaw, 0xffffffff, 0, "IRQ_RAW after a write");
  steps.write(kRegIrqStatus, 0x3ff);
  steps.expect(kRegIrqStatus, 0xffffffff, 0, "IRQ_STATUS after a write");

  // Unmapped and misaligned addresses
  const uint32_t bad[] = {0x001C, 0x0030, 0x0100, 0x0ffc, 0x10a4, 0x1800, 0x1ffc, 0x8000, 0xfffc, 0x0001, 0x0006, 0x1002, 0x10a1};
  for (uint32_t addr : bad) {
    steps.read(addr, [addr](uint32_t, bool error, int) {
      if (!error) env->fail("read of unmapped or misaligned %04x completed without PSLVERR", addr);
    });
    steps.then([addr] {
      static std::map<uint32_t, int> state;
      if (state[addr] == 0) {
        state[addr] = 1;
        apb.write(addr, 0, 15, [addr](uint32_t, bool error, int) {
          if (!error) env->fail("write to unmapped or misaligned %04x completed without PSLVERR", addr);
          state[addr] = 2;
        });
      }
      return state[addr] == 2;
    });
  }
  steps.expect(kRegCtrl, 0xffffffff, 0x3, "CTRL after a misaligned write");
  steps.expect(kRegMemRetry, 0xffffffff, 0x1, "MEM_RETRY after a misaligned write");

  // Slice windows: reset values, at most four wait states, clear-on-write
  for (int slice = 0; slice < kSlices; slice++) {
    for (int error = 0; error < 10; error++)
      for (uint32_t offset = 0; offset < 16; offset += 4)
        steps.read(slice_reg(slice, error * 0x10 + offset), [slice, error, offset](uint32_t data, bool failed, int waits) {
          if (failed || waits > 4 || data)
            env->fail("slice %d class %d offset %x: data %08x error %d, %d wait states", slice, error, offset, data, failed, waits);
        });
    steps.read(slice_reg(slice, kRegSliceStatus), [slice](uint32_t data, bool failed, int waits) {
      if (failed || waits > 4 || data != 1) env->fail("slice %d SLICE_STATUS %08x error %d, %d wait states", slice, data, failed, waits);
    });
    steps.write(err_count(slice, kErrProto), 0xffffffff);
    steps.write(rec_info(slice, kErrProto), 0xffffffff);
    steps.write(rec_addr_lo(slice, kErrProto), 0xffffffff);
    steps.write(slice_reg(slice, kRegSliceStatus), 0xffffffff);
    steps.expect(err_count(slice, kErrProto), 0xffffffff, 0, "COUNT after a write");
    steps.expect(rec_info(slice, kErrProto), 0xffffffff, 0, "REC_INFO after a write");
    steps.expect(rec_addr_lo(slice, kErrProto), 0xffffffff, 0, "REC_ADDR_LO after a write");
    steps.expect(slice_reg(slice, kRegSliceStatus), 0xffffffff, 1, "SLICE_STATUS after a write");
  }
  steps.call([] {
    if (env->top->irq_error || env->top->irq_timeout) env->fail("an interrupt is high with no error recorded");
  });

  // Traffic keeps working with the register port busy
  uint64_t line = error_line(4, 1);
  run_after(0, 0, {store(line, 2, value_of(0)), fence()});
  run_after(1, 0, {make_op(Operation::Wait, 0, 0, 0, 400), load(line, 2)});
}

// ----------------------------------------------------------------------------
// Identification registers
// ----------------------------------------------------------------------------
// ID and ID_SIZES hold their values from reset on, answer with no wait state
// and ignore writes. ID_SIZES is built here from the field layout and the
// build's sizes, and at the sizes of the specification's table it must also
// be the value given there.
constexpr uint32_t kIdValue = 0x43560100;

struct SizeRow {
  int      sets;
  int      trackers;
  int      victims;
  int      reads;
  uint32_t value;
};

constexpr SizeRow kSizeRows[] = {
    {8192, 64, 64, 48, 0x304040D8},
    {256,  64, 64, 48, 0x30404088},
    {256,  16, 16, 12, 0x0C101088},
    {256,  8,  16, 8,  0x08100888},
};

uint32_t id_sizes_of(int sets, int trackers, int victims, int reads) {
  uint32_t log2 = 0;
  while ((1 << log2) < sets) log2++;
  return static_cast<uint32_t>(kSlices) | log2 << 4 | static_cast<uint32_t>(trackers) << 8 | static_cast<uint32_t>(victims) << 16 |
         static_cast<uint32_t>(reads) << 24;
}

void expect_id(uint32_t sizes, const char* when) {
  steps.read(kRegId, [=](uint32_t data, bool error, int waits) {
    printf("ID       %08x %s, expected %08x\n", data, when, kIdValue);
    if (error || waits) env->fail("ID read %s: PSLVERR %d, %d wait states", when, error, waits);
    else if (data != kIdValue) env->fail("ID reads %08x %s, expected %08x (block CV, version 1.0)", data, when, kIdValue);
  });
  steps.read(kRegIdSizes, [=](uint32_t data, bool error, int waits) {
    printf("ID_SIZES %08x %s, expected %08x\n", data, when, sizes);
    if (error || waits) env->fail("ID_SIZES read %s: PSLVERR %d, %d wait states", when, error, waits);
    else if (data != sizes) env->fail("ID_SIZES reads %08x %s, expected %08x", data, when, sizes);
  });
}

// A write that must complete without PSLVERR
void write_no_error(uint32_t addr, uint32_t data, int strb) {
  auto state = std::make_shared<int>(0);
  steps.then([=] {
    if (*state == 0) {
      *state = 1;
      apb.write(addr, data, strb, [=](uint32_t, bool error, int) {
        if (error) env->fail("write of %08x to %04x completed with PSLVERR", data, addr);
        *state = 2;
      });
    }
    return *state == 2;
  });
}

void setup_regs_id() {
  uint32_t sizes = id_sizes_of(TB_SF_SETS, TB_TRACKERS, TB_VICTIMS, TB_MEM_READS);
  for (const SizeRow& row : kSizeRows)
    if (row.sets == TB_SF_SETS && row.trackers == TB_TRACKERS && row.victims == TB_VICTIMS && row.reads == TB_MEM_READS && row.value != sizes)
      env->fail("ID_SIZES built from the fields is %08x, the specification's table gives %08x", sizes, row.value);
  expect_id(sizes, "right after reset");
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  expect_id(sizes, "after initialization");
  write_no_error(kRegId, 0, 15);
  write_no_error(kRegIdSizes, 0xffffffff, 15);
  write_no_error(kRegIdSizes, 0x5a5a5a5a, 0x5);
  expect_id(sizes, "after writes");
}

// ----------------------------------------------------------------------------
// Memory read errors
// ----------------------------------------------------------------------------
void check_record(int slice, int error, int unit, const char* name) {
  steps.read(rec_info(slice, error), [=](uint32_t data, bool failed, int) {
    int got_unit = static_cast<int>(data >> 2 & 15);
    if (failed || !(data & 1) || got_unit != unit)
      env->fail("%s record of slice %d: REC_INFO %08x (valid %d unit %d), expected valid and unit %d", name, slice, data, data & 1, got_unit, unit);
  });
}

void check_syndrome(int slice, int error, uint32_t syndrome, uint64_t line, const char* name) {
  steps.read(rec_info(slice, error), [=](uint32_t data, bool, int) {
    uint32_t got = data >> 6 & 0xff;
    if (got != syndrome) env->fail("%s record of slice %d: syndrome %02x, expected %02x", name, slice, got, syndrome);
  });
  steps.read(rec_addr_lo(slice, error), [=](uint32_t data, bool, int) {
    if (data != static_cast<uint32_t>(line)) env->fail("%s record of slice %d: address low %08x, expected %08x", name, slice, data, static_cast<uint32_t>(line));
  });
  steps.read(rec_addr_hi(slice, error), [=](uint32_t data, bool, int) {
    if (data != static_cast<uint32_t>(line >> 32)) env->fail("%s record of slice %d: address high %08x, expected %08x", name, slice, data, static_cast<uint32_t>(line >> 32));
  });
}

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

void expect_irq(int error, bool high) {
  steps.read(kRegIrqRaw, [=](uint32_t data, bool, int) {
    if (((data >> error) & 1) != high) env->fail("IRQ_RAW bit %d is %d, expected %d", error, (data >> error) & 1, high);
  });
  steps.call([=] {
    bool line = error == kErrTimeout ? env->top->irq_timeout : env->top->irq_error;
    bool enabled = (0x3ea >> error) & 1;
    if (line != (high && enabled)) env->fail("%s is %d, expected %d", error == kErrTimeout ? "irq_timeout" : "irq_error", line, high && enabled);
  });
}

void setup_decerr(bool records) {
  uint64_t line  = error_line(2, 10);
  int      slice = line_slice(line);
  env->backing.decode_errors.insert(line);
  wait_init();
  int first = program_signal();
  steps.call([=] { env->signals.insert(first); });
  int done = run_after(0, first, {load(line, 3)});
  steps.then(signalled(done));
  steps.wait(40);
  steps.call([=] {
    int reads = env->backing.reads_of[line];
    if (reads != 1) env->fail("DECERR line read %d times, expected once", reads);
  });
  expect_count(kErrMemRdFail, [] { return env->reference.expected_read_failures; }, "MEM_RD_FAIL");
  expect_count(kErrMemRecovered, [] { return 0; }, "MEM_RECOVERED");
  check_record(slice, kErrMemRdFail, 4, "MEM_RD_FAIL");
  if (records) check_syndrome(slice, kErrMemRdFail, 0x13, line, "MEM_RD_FAIL");
  expect_irq(kErrMemRdFail, true);

  // Clearing the record, the count and the status bit drops the interrupt
  steps.write(rec_info(slice, kErrMemRdFail), 1);
  steps.write(err_count(slice, kErrMemRdFail), 0);
  steps.write(kRegIrqStatus, 1u << kErrMemRdFail);
  steps.expect(rec_info(slice, kErrMemRdFail), 1, 0, "MEM_RD_FAIL record after W1C");
  steps.expect(err_count(slice, kErrMemRdFail), 0xffffffff, 0, "MEM_RD_FAIL count after a write");
  steps.expect(kRegIrqStatus, 0x3ff, 0, "IRQ_STATUS after W1C");
  steps.call([] {
    if (env->top->irq_error) env->fail("irq_error still high after IRQ_STATUS was cleared");
  });
  steps.call([=] { env->backing.decode_errors.erase(line); });
  int again = run_after(1, done, {load(line, 3)});
  steps.then(signalled(again));
}

// Poison that enters from memory and comes back from a core's WriteBack
void setup_poison_paths() {
  uint64_t stored    = error_line(1, 20);
  uint64_t transient = error_line(5, 21);
  env->backing.poisoned.insert(stored);
  env->backing.transient_errors[transient] = 1;
  wait_init();
  steps.write(kRegMemRetry, 0);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int first  = run_after(0, go, {load(stored, 1), store(stored, 1, value_of(0)), fence(), flush(stored)});
  int second = run_after(2, first, {load(stored, 1)});
  int third  = run_after(3, go, {load(transient, 2), store(transient, 4, value_of(3)), fence(), flush(transient)});
  int fourth = run_after(4, third, {load(transient, 4)});
  steps.then(signalled(second)).then(signalled(fourth));
  steps.wait(40);
  steps.call([=] {
    if (!env->backing.poisoned.count(transient)) env->fail("poisoned line written back by a core reached memory unmarked");
    if (!env->backing.poisoned.count(stored)) env->fail("poisoned line lost its mark in memory");
    if (env->backing.reads_of[transient] != 2) env->fail("line read %d times, expected twice", env->backing.reads_of[transient]);
  });
}

// SLVERR on every attempt while the Grant is already out
void setup_slverr_grant() {
  env->reference.check_retries = true;
  uint64_t line = error_line(6, 30);
  env->backing.poisoned.insert(line);
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int first  = run_after(0, go, {store(line, 5, value_of(0)), fence(), flush(line)});
  int second = run_after(1, first, {load(line, 5)});
  steps.then(signalled(second));
  steps.wait(40);
  steps.call([=] {
    int reads = env->backing.reads_of[line];
    if (reads != 4) env->fail("line read %d times by two requests, expected each read once and retried once", reads);
  });
  expect_count(kErrMemRdFail, [] { return env->reference.expected_read_failures; }, "MEM_RD_FAIL");
  check_record(line_slice(line), kErrMemRdFail, 4, "MEM_RD_FAIL");
  check_syndrome(line_slice(line), kErrMemRdFail, 0x22, line, "MEM_RD_FAIL");
}

// Errors cleared by a retry, on reads and on writes
void setup_transient() {
  env->reference.check_retries = true;
  uint64_t once  = error_line(0, 40);
  uint64_t twice = error_line(3, 41);
  uint64_t write = error_line(7, 42);
  env->backing.transient_errors[once]  = 1;
  env->backing.transient_errors[twice] = 2;
  wait_init();
  steps.write(kRegMemRetry, 2);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int a = run_after(0, go, {load(once, 1)});
  int b = run_after(1, go, {store(twice, 2, value_of(1)), fence()});
  int c = run_after(2, go, {store(write, 3, value_of(2)), fence()});
  steps.then(signalled(a)).then(signalled(b)).then(signalled(c));
  int armed = program_signal();
  steps.call([=] {
    env->backing.transient_write_errors[write] = 1;
    env->signals.insert(armed);
  });
  int d = run_after(2, armed, {flush(write)});
  int e = run_after(5, d, {make_op(Operation::Wait, 0, 0, 0, 300), load(write, 3)});
  steps.then(signalled(e));
  steps.wait(40);
  steps.call([=] {
    if (env->backing.reads_of[once] != 2 || env->backing.reads_of[twice] != 3)
      env->fail("reads with transient errors made %d and %d attempts, expected 2 and 3", env->backing.reads_of[once], env->backing.reads_of[twice]);
    if (env->backing.writes_of[write] != 2) env->fail("write with a transient error made %d attempts, expected 2", env->backing.writes_of[write]);
  });
  expect_count(kErrMemRecovered, [] { return env->reference.expected_read_recoveries + env->reference.expected_write_recoveries; }, "MEM_RECOVERED");
  expect_count(kErrMemRdFail, [] { return 0; }, "MEM_RD_FAIL");
  expect_count(kErrMemWrFail, [] { return 0; }, "MEM_WR_FAIL");
}

// ----------------------------------------------------------------------------
// Memory write errors and the failed-line table
// ----------------------------------------------------------------------------
void setup_write_fail() {
  env->reference.check_retries = true;
  uint64_t line  = error_line(3, 50);
  int      slice = line_slice(line);
  env->backing.write_errors.insert(line);
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int first  = run_after(0, go, {store(line, 0, value_of(0)), fence(), flush(line)});
  int second = run_after(1, first, {make_op(Operation::Wait, 0, 0, 0, 300), load(line, 0)});
  steps.then(signalled(second));
  steps.call([=] {
    if (env->backing.writes_of[line] != 2) env->fail("failing write made %d attempts, expected 2", env->backing.writes_of[line]);
  });
  steps.expect(slice_reg(slice, kRegSliceStatus), 0xf6, 0x10, "SLICE_STATUS with one failed line");
  expect_count(kErrMemWrFail, [] { return env->reference.expected_write_failures; }, "MEM_WR_FAIL");
  check_record(slice, kErrMemWrFail, 5, "MEM_WR_FAIL");
  check_syndrome(slice, kErrMemWrFail, 0x22, line, "MEM_WR_FAIL");

  // A write that succeeds takes the line out of the table
  steps.call([=] { env->backing.write_errors.erase(line); });
  int third  = run_after(1, second, {store(line, 1, value_of(1)), fence(), flush(line)});
  int fourth = run_after(2, third, {make_op(Operation::Wait, 0, 0, 0, 300), load(line, 1)});
  steps.then(signalled(fourth));
  steps.expect(slice_reg(slice, kRegSliceStatus), 0xf6, 0x00, "SLICE_STATUS after the line was written");
}

void setup_table_full() {
  int slice = 3;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 9; i++) lines.push_back(error_line(slice, 60 + i));
  for (uint64_t line : lines) env->backing.write_errors.insert(line);
  uint64_t clean = error_line(slice, 80);
  uint64_t other = error_line(6, 81);
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int last = go;
  for (size_t i = 0; i < lines.size(); i++) last = run_after(static_cast<int>(i), last, {store(lines[i], 2, value_of(static_cast<int>(i))), fence(), flush(lines[i])});
  steps.then(signalled(last));
  steps.wait(400);
  steps.expect(slice_reg(slice, kRegSliceStatus), 0xf6, 0x84, "SLICE_STATUS with the table full");
  expect_count(kErrMemWrFail, [] { return 8; }, "MEM_WR_FAIL");
  expect_count(kErrFltFull, [] { return 1; }, "FLT_FULL");
  check_record(slice, kErrFltFull, 5, "FLT_FULL");

  // Every later read of the slice is poisoned, other slices are not
  int reads = run_after(10, last, {load(clean, 0), load(other, 0)});
  steps.then(signalled(reads));
  steps.call([=] {
    if (!env->reference.poison_all[slice]) env->fail("reference: the slice poison flag was never expected");
  });
}

// ----------------------------------------------------------------------------
// Tracker timeout with a held snoop response
// ----------------------------------------------------------------------------
constexpr uint64_t kTick = 256;

void setup_timeout(uint64_t limit) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; i++) lines.push_back(error_line(i % kSlices, 90 + i));
  wait_init();
  if (limit != 0x100) steps.write(kRegTimeout, static_cast<uint32_t>(limit));
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  std::vector<Operation> writer, reader;
  for (uint64_t line : lines) writer.push_back(store(line, 0, value_of(0)));
  writer.push_back(fence());
  int owned = run_after(0, go, writer);
  (void)owned;
  reader.push_back(make_op(Operation::Wait, 0, 0, 0, 200));
  for (uint64_t line : lines) reader.push_back(load(line, 0));
  int done = run_after(1, go, reader);
  steps.then(signalled(done)).then(signalled(owned));
  steps.wait(50);

  // Lifetimes decide which trackers must and may have timed out
  auto must = std::make_shared<int>(0);
  auto may  = std::make_shared<int>(0);
  steps.call([=] {
    for (const auto& [accepted, retired] : env->reference.lifetimes) {
      uint64_t life = retired - accepted;
      if (life > (limit + 1) * kTick + 16) (*must)++;
      if (life + 16 >= (limit - 1) * kTick) (*may)++;
    }
    printf("TIMEOUT trackers that must time out %d, may time out %d\n", *must, *may);
    if (!*must) env->fail("no snoop response was held long enough to time a tracker out");
  });
  count_all(kErrTimeout, [=](uint32_t total) {
    printf("COUNT %-14s %u, expected %d to %d\n", "TIMEOUT", total, *must, *may);
    if (static_cast<int>(total) < *must || static_cast<int>(total) > *may) env->fail("TIMEOUT count %u, expected %d to %d", total, *must, *may);
  });
  steps.then([] { return true; });
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(rec_info(slice, kErrTimeout), [slice](uint32_t data, bool, int) {
      if (!(data & 1)) return;
      int unit = data >> 2 & 15;
      int htid = data >> 14 & 255;
      if (unit != 6 || !(data >> 27 & 1) || (htid >> 6) != 0) env->fail("TIMEOUT record of slice %d: %08x, expected unit 6 and a tracker htid", slice, data);
    });
  expect_irq(kErrTimeout, true);
  steps.write(kRegIrqStatus, 1u << kErrTimeout);
  steps.call([] {
    if (env->top->irq_timeout) env->fail("irq_timeout still high after IRQ_STATUS bit 9 was cleared");
  });
}

void configure_timeout(Config& config) {
  common_configure(config);
  config.write_delay = 2500;
  config.hold_prob   = 1.0;
}

// ----------------------------------------------------------------------------
// Protocol errors
// ----------------------------------------------------------------------------
struct ProtocolCase {
  const char* name;
  int         code;
  int         unit;
};

void setup_protocol(bool records) {
  wait_init();
  auto count = std::make_shared<int>(0);
  int  last  = program_signal();
  steps.call([=] { env->signals.insert(last); });

  auto check_and_clear = [=](int slice, int code, int unit, const char* name) {
    steps.wait(120);
    steps.read(rec_info(slice, kErrProto), [=](uint32_t data, bool, int) {
      int got_unit = data >> 2 & 15;
      int syndrome = data >> 6 & 255;
      if (!(data & 1) || got_unit != unit || (records && syndrome != code))
        env->fail("%s: PROTO record of slice %d is %08x, expected valid, unit %d%s%d", name, slice, data, unit, records ? ", syndrome " : " ", records ? code : 0);
    });
    steps.write(rec_info(slice, kErrProto), 1);
  };

  // Requests answered with one Comp
  struct Raw {
    int opcode;
    int route;
    int code;
    const char* name;
  };
  const Raw raws[] = {{kReadShared, 1, 0, "misrouted ReadShared"}, {kReadUnique, 2, 0, "misrouted ReadUnique"}, {7, -1, 1, "opcode 7"},
                      {8, -1, 1, "opcode 8"}, {9, -1, 1, "opcode 9"}, {15, -1, 1, "opcode 15"}};
  int index = 0;
  for (const Raw& raw : raws) {
    uint64_t  line = error_line(raw.route == 1 ? 6 : 0, 100 + index);
    int       home = raw.route >= 0 ? (line_slice(line) + raw.route) % kSlices : line_slice(line);
    Operation operation = make_op(Operation::Raw, line);
    operation.opcode    = raw.opcode;
    operation.route     = raw.route >= 0 ? home : -1;
    int core            = index % 4;
    auto before         = std::make_shared<int>(0);
    int start           = program_signal();
    steps.call([=] {
      *before = env->cores[core].raw_comps;
      env->signals.insert(start);
    });
    last = run_after(core, start, {operation});
    steps.then(signalled(last));
    steps.wait(60);
    steps.call([=] {
      (*count)++;
      if (env->cores[core].raw_comps != *before + 1) env->fail("%s: %d Comp messages, expected one", raw.name, env->cores[core].raw_comps - *before);
    });
    check_and_clear(home, raw.code, 7, raw.name);
    index++;
  }

  // Responses that are dropped
  struct Stray {
    int opcode;
    int htid;
    int code;
    const char* name;
  };
  const Stray strays[] = {{3, 5, 3, "s_rsp opcode 3"}, {kSnpResp, 60, 4, "SnpResp to a free tracker"}, {kCompAck, 61, 4, "CompAck to a free tracker"},
                          {kSnpResp, 64 + 40, 4, "SnpResp to a free victim entry"}};
  for (const Stray& stray : strays) {
    int slice = 5;
    steps.call([=] {
      InResponse response;
      response.opcode = stray.opcode;
      response.htid   = stray.htid;
      response.source = 9;
      response.stray  = true;
      env->crossbar.send_response(9, slice, response);
      (*count)++;
    });
    check_and_clear(slice, stray.code, 8, stray.name);
  }

  // Traffic still works after the dropped messages
  uint64_t line = error_line(5, 120);
  int after = run_after(9, last, {store(line, 1, value_of(9)), fence(), load(line, 1)});
  steps.then(signalled(after));
  expect_count(kErrProto, [=] { return *count; }, "PROTO");
}

// ----------------------------------------------------------------------------
// Single-bit injection during random traffic, then a full scrub pass
// ----------------------------------------------------------------------------
std::vector<uint64_t> traffic_lines;
int  traffic_left[kCores] = {};
bool traffic_held = false;

void traffic_refill(Core& core) {
  if (traffic_left[core.index] <= 0 && !traffic_held) return;
  traffic_left[core.index]--;
  uint64_t  line   = traffic_lines[env->random.range(0, static_cast<int>(traffic_lines.size()) - 1)];
  int       word   = env->random.range(0, kWords - 1);
  int       choice = env->random.range(0, 99);
  Operation operation;
  if (choice < 40) operation = load(line, word);
  else if (choice < 75) operation = store(line, word, value_of(core.index));
  else if (choice < 80) operation = fence();
  else if (choice < 95) operation = flush(line, env->random.range(0, 2));
  else operation = make_op(Operation::Wait, 0, 0, 0, env->random.range(1, 40));
  core.program.push_back(operation);
}

void start_traffic(int lines, int ops) {
  traffic_lines.clear();
  for (int i = 0; i < lines; i++) traffic_lines.push_back(error_line(i % kSlices, 300 + i));
  for (int core = 0; core < 30; core++) {
    traffic_left[core]     = ops;
    env->cores[core].refill = traffic_refill;
  }
}

bool traffic_done() {
  for (int core = 0; core < 30; core++)
    if (traffic_left[core] > 0 || traffic_held || !env->cores[core].program_done() || !env->cores[core].quiet()) return false;
  return true;
}

void setup_injection() {
  wait_init();
  auto sf_injections = std::make_shared<int>(0);
  auto db_injections = std::make_shared<int>(0);
  steps.call([] {
    traffic_held = true;
    start_traffic(96, 100);
  });
  steps.write(kRegInjInterval, 1000);

  // One armed injection at a time, so the number made is known exactly
  for (int round = 0; round < 16; round++) {
    int target = round % 2;
    steps.wait(1000);
    steps.write(kRegInjCtrl, 1u | static_cast<uint32_t>(target) << 1 | 1u << 5 | 0xffu << 8);
    steps.until(
        [] {
          static uint64_t asked = 0;
          static int      state = 0;
          if (state == 2) {
            state = 0;
            return true;
          }
          if (state == 0 && env->cycle > asked + 16) {
            state = 1;
            asked = env->cycle;
            apb.read(kRegInjCtrl, [](uint32_t data, bool, int) { state = (data & 1) ? 0 : 2; });
          }
          return false;
        },
        30000, "an armed injection");
    steps.call([=] { (target ? *db_injections : *sf_injections) += kSlices; });
  }
  steps.call([] { traffic_held = false; });
  steps.until(traffic_done, 400000, "the end of the random traffic");

  // A full scrub pass reads every snoop-filter row
  steps.write(kRegScrubRate, 1);
  steps.wait(4 * TB_SF_SETS + 200);
  steps.write(kRegScrubRate, 0x400);
  count_all(kErrSfCorr, [=](uint32_t total) {
    printf("COUNT %-14s %u, injected %d\n", "SF_CORR", total, *sf_injections);
    if (static_cast<int>(total) != *sf_injections) env->fail("SF_CORR count %u, %d single-bit errors injected", total, *sf_injections);
  });
  count_all(kErrDbCorr, [=](uint32_t total) {
    printf("COUNT %-14s %u, injected %d\n", "DB_CORR", total, *db_injections);
    if (static_cast<int>(total) < *db_injections) env->fail("DB_CORR count %u, %d single-bit errors injected", total, *db_injections);
  });
  expect_count(kErrSfUncorr, [] { return 0; }, "SF_UNCORR");
  expect_count(kErrDbUncorr, [] { return 0; }, "DB_UNCORR");
}

// One injection per 1,000 writes of each target in turn. A line-buffer row is
// written by each R beat a slice accepts, so the injections made there follow
// from the beats counted while injection was armed. Snoop-filter writes are
// not visible, so they are bounded from the lookups the reference model places
// at the ports. Every lookup pass writes its row at most once, and one whose
// request changes the entry writes it exactly once. A pass lies between the
// request's s_req handshake and the first message naming the request. The
// only other writes while armed are scrubber write-backs of corrected rows,
// at most one per injected error. The bound holds only without recall and set
// recovery, which the test checks at the ports.
constexpr int      kRepeatInterval = 1000;
constexpr int      kRepeatWrites   = 1500;
constexpr uint64_t kArmSlack       = 8;

using Totals = std::array<int, kSlices>;

std::vector<std::pair<uint64_t, int>> read_beats;
Totals beat_totals{};
Totals request_totals{};
int    recall_snoops = 0;

void record_handshakes() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_axi_rvalid, slice, 1) && PORT_GET(m_axi_rready, slice, 1)) {
      read_beats.push_back({env->cycle, slice});
      beat_totals[slice]++;
    }
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1)) request_totals[slice]++;
    int snoop = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1) && (snoop == kSnpRecall || snoop == kSnpInvSet)) recall_snoops++;
  }
}

int count_between(int slice, uint64_t from, uint64_t to) {
  int count = 0;
  for (const auto& [cycle, where] : read_beats) count += where == slice && cycle >= from && cycle <= to;
  return count;
}

bool every_slice_reached(const Totals& now, const Totals& start) {
  for (int slice = 0; slice < kSlices; slice++)
    if (now[slice] - start[slice] < kRepeatWrites) return false;
  return true;
}

// Injections into one slice's snoop filter while armed from one cycle to another
void sf_injections(int slice, uint64_t armed, uint64_t disarmed, int& fewest, int& most) {
  int certain = 0, possible = 0;
  for (const Reference::Pass& pass : env->reference.passes) {
    if (pass.slice != slice) continue;
    certain += pass.changed && pass.accepted >= armed + kArmSlack && pass.named + kArmSlack <= disarmed;
    possible += pass.named + kArmSlack >= armed && pass.accepted <= disarmed + kArmSlack;
  }
  fewest = certain / kRepeatInterval;
  most   = possible / kRepeatInterval;
  while ((possible + most) / kRepeatInterval > most) most = (possible + most) / kRepeatInterval;
  printf("INJECT slice %d snoop-filter passes while armed %d certain to %d possible, injections %d to %d\n", slice, certain, possible, fewest, most);
}

// Prefetches keep many reads in flight, so the line buffers take writes quickly
void repeat_refill(Core& core) {
  if (traffic_left[core.index] <= 0 && !traffic_held) return;
  traffic_left[core.index]--;
  uint64_t line   = traffic_lines[env->random.range(0, static_cast<int>(traffic_lines.size()) - 1)];
  int      word   = env->random.range(0, kWords - 1);
  int      choice = env->random.range(0, 99);
  if (choice < 35) core.program.push_back(make_op(Operation::LoadAhead, line));
  else if (choice < 60) core.program.push_back(load(line, word));
  else if (choice < 85) core.program.push_back(store(line, word, value_of(core.index)));
  else if (choice < 90) core.program.push_back(fence());
  else core.program.push_back(flush(line, env->random.range(0, 2)));
}

void setup_injection_repeat() {
  read_beats.clear();
  beat_totals.fill(0);
  request_totals.fill(0);
  recall_snoops    = 0;
  env->sample_hook = record_handshakes;
  auto requests_at = std::make_shared<Totals>();
  auto beats_at    = std::make_shared<Totals>();
  auto sf_armed    = std::make_shared<uint64_t>(0);
  auto sf_disarmed = std::make_shared<uint64_t>(0);
  auto armed       = std::make_shared<uint64_t>(0);
  auto disarmed    = std::make_shared<uint64_t>(0);
  wait_init();

  // Many more lines than the cores can cache, so most accesses read memory
  steps.call([] {
    traffic_held = true;
    start_traffic(1536, 100);
    for (int core = 0; core < 30; core++) env->cores[core].refill = repeat_refill;
  });
  steps.write(kRegInjInterval, kRepeatInterval);
  steps.write(kRegInjCtrl, 1u | 1u << 4 | 1u << 5 | 0xffu << 8);
  steps.call([=] {
    *sf_armed    = env->cycle;
    *requests_at = request_totals;
  });
  steps.until([=] { return every_slice_reached(request_totals, *requests_at); }, 100000, "snoop-filter injection over enough requests");
  steps.write(kRegInjCtrl, 0);
  steps.call([=] { *sf_disarmed = env->cycle; });
  steps.write(kRegInjCtrl, 1u | 1u << 1 | 1u << 4 | 1u << 5 | 0xffu << 8);
  steps.call([=] {
    *armed    = env->cycle;
    *beats_at = beat_totals;
  });
  steps.until([=] { return every_slice_reached(beat_totals, *beats_at); }, 100000, "line-buffer injection over enough writes");
  steps.write(kRegInjCtrl, 0);
  steps.call([=] { *disarmed = env->cycle; });
  steps.call([] { traffic_held = false; });
  steps.until(traffic_done, 400000, "the end of the random traffic");
  steps.write(kRegScrubRate, 1);
  steps.wait(4 * TB_SF_SETS + 200);
  steps.write(kRegScrubRate, 0x400);

  // Every error injected into the snoop filter is counted once
  auto sf_fewest = std::make_shared<int>(0);
  auto sf_most   = std::make_shared<int>(0);
  steps.call([=] {
    if (recall_snoops) env->fail("%d SnpRecall or SnpInvalidateSet seen, and the snoop-filter bound assumes neither", recall_snoops);
    for (int slice = 0; slice < kSlices; slice++) {
      int fewest = 0, most = 0;
      sf_injections(slice, *sf_armed, *sf_disarmed, fewest, most);
      *sf_fewest += fewest;
      *sf_most += most;
    }
  });
  count_all(kErrSfCorr, [=](uint32_t total) {
    printf("COUNT %-14s %u, injected %d to %d\n", "SF_CORR", total, *sf_fewest, *sf_most);
    if (*sf_most == 0) env->fail("no snoop-filter injection can have been made while armed");
    if (static_cast<int>(total) < *sf_fewest || static_cast<int>(total) > *sf_most)
      env->fail("SF_CORR count %u, %d to %d single-bit errors injected", total, *sf_fewest, *sf_most);
  });

  // Beats within a few cycles of either register write may fall on either side
  auto fewest = std::make_shared<int>(0);
  auto most   = std::make_shared<int>(0);
  steps.call([=] {
    for (int slice = 0; slice < kSlices; slice++) {
      int inner = count_between(slice, *armed + kArmSlack, *disarmed - kArmSlack);
      int outer = count_between(slice, *armed - kArmSlack, *disarmed + kArmSlack);
      printf("INJECT slice %d line-buffer rows written while armed %d to %d\n", slice, inner, outer);
      *fewest += inner / kRepeatInterval;
      *most += outer / kRepeatInterval;
    }
  });
  count_all(kErrDbCorr, [=](uint32_t total) {
    printf("COUNT %-14s %u, injected %d to %d\n", "DB_CORR", total, *fewest, *most);
    if (static_cast<int>(total) < *fewest || static_cast<int>(total) > *most) env->fail("DB_CORR count %u, %d to %d single-bit errors injected", total, *fewest, *most);
  });
  expect_count(kErrSfUncorr, [] { return 0; }, "SF_UNCORR");
  expect_count(kErrDbUncorr, [] { return 0; }, "DB_UNCORR");
}

// ----------------------------------------------------------------------------
// Uncorrectable snoop-filter entry in a set with live trackers
// ----------------------------------------------------------------------------
void setup_recovery() {
  int slice = 2;
  int set   = 77 % TB_SF_SETS;
  std::vector<uint64_t> lines;
  for (int tag = 0; tag < 6; tag++) lines.push_back(make_line(slice, set, static_cast<uint64_t>(2500 + tag)));
  uint64_t held = lines[0], dirty = lines[1], shared = lines[2], granted = lines[4], probe = lines[5];
  recovery_log_clear();
  wait_init();
  steps.write(kRegScrubRate, 0);
  int go       = program_signal();
  int released = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int a = run_after(0, go, {load(held, 0)});
  int b = run_after(1, a, {store(dirty, 1, value_of(1)), fence()});
  int c = run_after(2, b, {load(shared, 2)});
  int d = run_after(3, c, {load(shared, 2)});
  steps.then(signalled(d));

  // The WriteBack's pass takes the double-bit upset; the next lookup finds it
  auto rose     = std::make_shared<uint64_t>(0);
  auto fell     = std::make_shared<uint64_t>(0);
  auto grant_at = std::make_shared<uint64_t>(0);
  auto early    = std::make_shared<bool>(false);
  steps.write(kRegInjPos, 0);
  steps.call([=] {
    uint64_t start = env->cycle;
    *grant_at      = start;
    push_op(5, make_op(Operation::WaitUntil, 0, 0, start + 5));
    push_op(5, store(granted, 3, value_of(5)));
    push_op(5, fence());
    push_op(1, make_op(Operation::WaitUntil, 0, 0, start + 60));
    push_op(1, flush(dirty));
    push_op(6, make_op(Operation::WaitUntil, 0, 0, start + 90));
    push_op(6, load(probe, 0));
  });
  steps.until([=] { return env->cycle >= *grant_at + 45; }, 100, "the arming time");
  steps.write(kRegInjCtrl, 1u | 0u << 1 | 1u << 3 | (1u << slice) << 8);
  steps.call([=] { recovery_note_injection(slice, set); });
  steps.then([=] {
    static uint64_t asked = 0;
    static bool     busy  = false;
    if (!busy && env->cycle > asked + 2) {
      busy  = true;
      asked = env->cycle;
      apb.read(slice_reg(slice, kRegSliceStatus), [=](uint32_t data, bool, int) {
        busy = false;
        bool recovering = data >> 1 & 1;
        if (recovering && !*rose) {
          *rose                        = env->cycle;
          const Core::CacheLine* entry = env->cores[5].find_line(granted);
          *early                       = entry && !entry->data_valid;
        }
        if (!recovering && *rose && !*fell) *fell = env->cycle;
      });
    }
    if (env->cycle > *grant_at + 30000) {
      env->fail("set recovery never started (SLICE_STATUS.RECOVERING never seen)");
      return true;
    }
    env->progress = env->cycle;
    return *fell != 0;
  });
  steps.call([=] {
    printf("RECOVERY RECOVERING seen set at %llu and clear at %llu\n", (unsigned long long)*rose, (unsigned long long)*fell);
    for (uint64_t cycles : env->reference.recovery_cycles) printf("RECOVERY SnpInvalidateSet to release %llu cycles (reference model, printed only)\n", (unsigned long long)cycles);
    if (!*early) env->fail("the store to the granted line was not waiting for its data after a Grant when recovery started");
  });
  expect_count(kErrSfUncorr, [] { return 1; }, "SF_UNCORR");
  steps.read(rec_addr_lo(slice, kErrSfUncorr), [=](uint32_t data, bool, int) {
    if (((data >> 3) & (TB_SF_SETS - 1)) != static_cast<uint32_t>(set)) env->fail("SF_UNCORR record names set %u, expected %d", (data >> 3) & (TB_SF_SETS - 1), set);
  });

  // Four cores read every line of the set once it is released. They must not
  // start earlier, or their reads of the granted line would turn its store into
  // a snooped ReadUnique with no Grant.
  steps.call([=] { env->signals.insert(released); });
  for (int core = 7; core < 11; core++) {
    std::vector<Operation> reads;
    for (uint64_t line : lines) reads.push_back(load(line, (core + 1) % kWords));
    int done = run_after(core, released, reads);
    steps.then(signalled(done));
  }

  // Timed at the ports from the arming write, with a request to the set in flight
  steps.call([=] {
    uint64_t longest = recovery_check(slice, 1);
    printf("FIGURE %-22s %llu cycles at the ports, target <= 2000 (make test)\n", "set recovery", (unsigned long long)longest);
  });
}

void configure_recovery(Config& config) {
  common_configure(config);
  config.hop_min = 30;
  config.hop_max = 30;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_error_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("err_regs", setup_registers));
  tests.push_back(scenario("regs_id", setup_regs_id));
  tests.push_back(scenario("err_decerr", [] { setup_decerr(false); }, {"poisoned CompData delivered"}));
  tests.push_back(scenario("err_decerr_records", [] { setup_decerr(true); }, {"poisoned CompData delivered"}));
  tests.push_back(scenario("err_poison_paths", setup_poison_paths, {"poisoned CompData delivered"}));
  tests.push_back(scenario("err_slverr_grant", setup_slverr_grant, {"poisoned CompData after Grant"}));
  tests.push_back(scenario("err_transient", setup_transient, {"memory write retried"}));
  tests.push_back(scenario("err_write_fail", setup_write_fail, {"memory write retried", "failed line written again"}));
  tests.push_back(scenario("err_table_full", setup_table_full, {"poisoned CompData delivered"}));
  TestCase timeout = scenario("err_timeout", [] { setup_timeout(2); });
  timeout.configure = configure_timeout;
  tests.push_back(timeout);
  timeout           = scenario("err_timeout_default", [] { setup_timeout(0x100); });
  timeout.configure = [](Config& config) {
    common_configure(config);
    config.write_delay = 160000;
    config.hold_prob   = 1.0;
    config.max_cycles  = 400000;
    config.watchdog    = 400000;
  };
  tests.push_back(timeout);
  tests.push_back(scenario("err_protocol", [] { setup_protocol(false); }, {"request to another slice", "unknown request opcode"}));
  tests.push_back(scenario("err_protocol_records", [] { setup_protocol(true); }, {"request to another slice", "unknown request opcode"}));
  TestCase injection = scenario("err_inject", setup_injection);
  injection.configure = [](Config& config) {
    common_configure(config);
    config.max_cycles = 600000;
  };
  tests.push_back(injection);
  injection      = scenario("err_inject_repeat", setup_injection_repeat);
  injection.configure = [](Config& config) {
    common_configure(config);
    config.max_cycles = 600000;
  };
  tests.push_back(injection);
  TestCase recovery = scenario("err_recovery", setup_recovery, {"SnpInvalidateSet"});
  recovery.configure = configure_recovery;
  tests.push_back(recovery);
  failed_lines::add_tests(tests);
}
