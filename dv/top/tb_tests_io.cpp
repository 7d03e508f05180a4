// ============================================================================
// tb_tests_io.cpp
// Far atomic and I/O-coherent bridge scenarios
// ============================================================================
#include <algorithm>
#include <cstdio>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_tests.h"

namespace {

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x60) << 48) | (stamp++ * 0x10001ull); }

Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }

Operation atomic(uint64_t line, int atop, int atsize, int offset, uint64_t operand, uint64_t compare = 0, int tag = -1) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand, 0, tag);
  operation.atop      = atop;
  operation.atsize    = atsize;
  operation.offset    = offset;
  operation.compare   = compare;
  return operation;
}

uint64_t io_line(int slice, int index) {
  return make_line(slice, (index * 41 + 11) % TB_SF_SETS, static_cast<uint64_t>(3000 + index / TB_SF_SETS));
}

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

void common_configure(Config& config) {
  config.max_cycles = 300000;
  config.watchdog   = 30000;
}

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  TestCase test{};
  test.name       = name;
  test.configure  = common_configure;
  test.setup      = [setup] {
    steps.clear();
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] { steps.run(); };
  test.covers     = covers;
  return test;
}

// Every atomic issued must have been answered by AtomicData
void expect_atomics(int core, size_t count) {
  steps.call([=] {
    if (env->cores[core].atomics.size() != count)
      env->fail("core %d received %zu AtomicData, expected %zu", core, env->cores[core].atomics.size(), count);
  });
}

// ----------------------------------------------------------------------------
// Every operation and size on held and unheld lines
// ----------------------------------------------------------------------------
enum Holding { kUnheld, kShared, kClean, kDirty, kOwned, kRequester };

void setup_atomic_ops() {
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int    chain[4]  = {go, go, go, go};
  size_t issued[4] = {};
  int    index     = 0;
  for (int atop = 0; atop < 7; atop++)
    for (int atsize = 0; atsize < 2; atsize++)
      for (int holding = kUnheld; holding <= kRequester; holding++) {
        int      lane      = index % 4;
        uint64_t line      = io_line(index % kSlices, index);
        int      requester = 20 + lane;
        int      holder    = 4 * lane;
        int      size      = atsize ? 8 : 4;
        int      offset    = size * env->random.range(0, 64 / size - 1);
        int      word      = offset / 8;
        uint64_t known     = initial_line(line)[word];
        uint64_t written   = value_of(holder);
        if (holding == kShared) {
          chain[lane] = run_after(holder, chain[lane], {load(line, word)});
          chain[lane] = run_after(holder + 1, chain[lane], {load(line, word)});
          chain[lane] = run_after(holder, chain[lane], {flush(line, 1)});
        } else if (holding == kClean) {
          chain[lane] = run_after(holder, chain[lane], {load(line, word)});
        } else if (holding == kDirty) {
          chain[lane] = run_after(holder, chain[lane], {store(line, word, written), fence()});
          known       = written;
        } else if (holding == kOwned) {
          chain[lane] = run_after(holder, chain[lane], {store(line, word, written), fence()});
          chain[lane] = run_after(holder + 1, chain[lane], {load(line, word)});
          known       = written;
        } else if (holding == kRequester) {
          chain[lane] = run_after(requester, chain[lane], {store(line, word, written), fence()});
          known       = written;
        }
        uint64_t old_value = offset % 8 ? known >> 32 : known;
        if (!atsize) old_value &= 0xffffffffull;
        uint64_t operand = env->random.next();
        uint64_t compare = env->random.chance(0.5) ? old_value : env->random.next();
        chain[lane]      = run_after(requester, chain[lane], {atomic(line, atop, atsize, offset, operand, compare, index)});
        issued[lane]++;
        chain[lane] = run_after(holder + 2, chain[lane], {load(line, word)});
        index++;
      }
  for (int lane = 0; lane < 4; lane++) steps.then(signalled(chain[lane]));
  for (int lane = 0; lane < 4; lane++) expect_atomics(20 + lane, issued[lane]);
}

// ----------------------------------------------------------------------------
// Atomics mixed with loads, stores and evictions on the same lines
// ----------------------------------------------------------------------------
std::vector<uint64_t> hot_lines;
int hot_left[kCores] = {};
size_t hot_atomics[kCores] = {};

void hot_refill(Core& core) {
  if (hot_left[core.index] <= 0) return;
  hot_left[core.index]--;
  uint64_t line   = hot_lines[env->random.range(0, static_cast<int>(hot_lines.size()) - 1)];
  int      choice = env->random.range(0, 99);
  int      word   = env->random.range(0, kWords - 1);
  if (choice < 30) {
    int atsize = env->random.range(0, 1);
    int size   = atsize ? 8 : 4;
    int offset = size * env->random.range(0, 64 / size - 1);
    int atop   = env->random.range(0, 6);
    uint64_t current = env->reference.shadow_of(line).data[offset / 8];
    uint64_t compare = offset % 8 ? current >> 32 : current;
    if (env->random.chance(0.5)) compare = env->random.next();
    core.program.push_back(atomic(line, atop, atsize, offset, env->random.next(), compare));
    hot_atomics[core.index]++;
  } else if (choice < 55) {
    core.program.push_back(load(line, word));
  } else if (choice < 80) {
    core.program.push_back(store(line, word, value_of(core.index)));
  } else if (choice < 85) {
    core.program.push_back(fence());
  } else {
    core.program.push_back(flush(line, env->random.range(0, 2)));
  }
}

void setup_atomic_mix() {
  hot_lines.clear();
  for (int i = 0; i < 6; i++) hot_lines.push_back(io_line(i % kSlices, 200 + i));
  wait_init();
  steps.call([] {
    for (int core = 0; core < 24; core++) {
      hot_left[core]          = 60;
      hot_atomics[core]       = 0;
      env->cores[core].refill = hot_refill;
    }
  });
  steps.until(
      [] {
        for (int core = 0; core < 24; core++)
          if (hot_left[core] > 0 || !env->cores[core].program_done() || !env->cores[core].quiet()) return false;
        return true;
      },
      250000, "the end of the mixed traffic");
  steps.call([] {
    for (int core = 0; core < 24; core++)
      if (env->cores[core].atomics.size() != hot_atomics[core])
        env->fail("core %d received %zu AtomicData for %zu atomics", core, env->cores[core].atomics.size(), hot_atomics[core]);
  });
}

// ----------------------------------------------------------------------------
// An atomic behind a held snoop response on the same line
// ----------------------------------------------------------------------------
void setup_atomic_late() {
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int last = go;
  for (int round = 0; round < 6; round++) {
    uint64_t line    = io_line(round % kSlices, 300 + round);
    uint64_t written = value_of(0);

    // Core 0 keeps its store pending after the data arrives, so its answer to core 1's read is held
    int owner  = run_after(0, last, {store(line, 0, written), fence()});
    int reader = run_after(1, last, {pause(190), load(line, 0)});
    int atom   = run_after(2, last, {pause(215 + 10 * round), atomic(line, 1, 1, 0, 5, 0, round)});
    int check  = run_after(3, reader, {make_op(Operation::Await, 0, 0, 0, atom), make_op(Operation::Await, 0, 0, 0, owner), load(line, 0)});
    last       = check;
  }
  steps.then(signalled(last));
  expect_atomics(2, 6);
}

// ----------------------------------------------------------------------------
// Poisoned operand, poisoned other beat, poisoned dirty copy
// ----------------------------------------------------------------------------
void setup_atomic_poison() {
  uint64_t whole   = io_line(1, 400);
  uint64_t upper   = io_line(2, 401);
  uint64_t held    = io_line(3, 402);
  env->backing.poisoned.insert(whole);
  env->backing.poisoned.insert(upper);
  env->backing.poison_beats[upper] = 2;
  env->backing.poisoned.insert(held);
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int a = run_after(0, go, {atomic(whole, 1, 1, 8, 3)});
  int b = run_after(1, go, {atomic(upper, 1, 1, 0, 3), atomic(upper, 0, 0, 40, 7)});
  int c = run_after(2, go, {load(held, 0), store(held, 1, value_of(2)), fence()});
  int d = run_after(3, c, {atomic(held, 6, 1, 16, 9, 0)});
  steps.then(signalled(a)).then(signalled(b)).then(signalled(d));
  steps.wait(400);
  steps.call([=] {
    const auto& results = env->cores[1].atomics;
    if (results.size() != 2) env->fail("core 1 received %zu AtomicData, expected 2", results.size());
    if (env->backing.beats_poisoned(upper) != 2) env->fail("line with a poisoned upper half ends with poison mask %d in memory", env->backing.beats_poisoned(upper));
    if (!env->backing.poisoned.count(whole)) env->fail("atomic on a poisoned line wrote it back unmarked");
    if (env->backing.read(whole) != initial_line(whole)) env->fail("atomic on a poisoned operand changed the line");
  });
}

// Malformed atomics are protocol errors answered by one Comp
void setup_atomic_protocol() {
  wait_init();
  uint64_t line = io_line(4, 450);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  Operation bad_op = make_op(Operation::Raw, line);
  bad_op.opcode    = kAtomic;
  bad_op.atop      = 7;
  Operation bad_offset = make_op(Operation::Raw, line);
  bad_offset.opcode    = kAtomic;
  bad_offset.atsize    = 1;
  bad_offset.offset    = 4;
  int done = run_after(0, go, {bad_op, bad_offset, load(line, 0)});
  steps.then(signalled(done));
  steps.wait(50);
  steps.call([] {
    if (env->cores[0].raw_comps != 2) env->fail("%d Comp messages for two malformed atomics", env->cores[0].raw_comps);
  });
  steps.read(err_count(line_slice(line), kErrProto), [](uint32_t data, bool, int) {
    if (data != 2) env->fail("PROTO count %u after two malformed atomics, expected 2", data);
  });
  steps.read(rec_info(line_slice(line), kErrProto), [](uint32_t data, bool, int) {
    if ((data >> 6 & 255) != 2 || (data >> 2 & 15) != 7) env->fail("PROTO record %08x, expected unit 7 and syndrome 2", data);
  });
}

// ----------------------------------------------------------------------------
// DMA helpers
// ----------------------------------------------------------------------------
// Each region has a tag of its own, so bursts of different regions never share a line
uint64_t region_of(int index) { return make_line(index % kSlices, 0, static_cast<uint64_t>(4000 + index)) << 6; }

// Write then read back the same bytes once the write has completed
void write_then_read(int id, uint64_t addr, int len, int size, int burst, bool narrow, bool lock = false) {
  int write = dma.write(id, addr, len, size, burst, narrow, lock);
  int read  = dma.read(id, addr, len, size, burst, lock);
  dma.bursts[read].after = write;
}

void wait_dma(uint64_t limit) {
  steps.until([] { return dma.idle(); }, limit, "completion of every DMA burst");
}

// Keeps 4 KB pages whole, as AXI requires
uint64_t fit_page(uint64_t addr, int len, int size, int burst) {
  uint64_t unit  = 1ull << size;
  uint64_t bytes = static_cast<uint64_t>(len + 1) << size;
  if (burst == kBurstWrap) return addr / unit * unit;
  if ((addr & 4095) + bytes <= 4096) return addr;
  return (addr & ~4095ull) + 4096 - bytes + (addr & (unit - 1));
}

void setup_dma_bursts() {
  wait_init();
  steps.call([] {
    int region = 0;
    const int incr_lengths[] = {0, 1, 2, 3, 6, 7, 15, 32, 63, 255};
    const int wrap_lengths[] = {1, 3, 7, 15};
    for (int size = 0; size <= 5; size++) {
      for (int length : incr_lengths) {
        int      len  = std::min(length, (4096 >> size) - 1);
        uint64_t base = region_of(region++) + static_cast<uint64_t>(env->random.range(0, 63));
        write_then_read(region % 16, fit_page(base, len, size, kBurstIncr), len, size, kBurstIncr, region % 3 == 0);
      }
      for (int len : wrap_lengths) {
        uint64_t base = region_of(region++) + static_cast<uint64_t>(env->random.range(0, 255));
        write_then_read(region % 16, fit_page(base, len, size, kBurstWrap), len, size, kBurstWrap, region % 2 == 0);
      }
    }

    // FIXED bursts access nothing; exclusive accesses are served as normal ones
    uint64_t fixed = region_of(region++);
    dma.write(3, fixed, 3, 5, kBurstFixed);
    dma.read(3, fixed, 3, 5, kBurstFixed);
    uint64_t locked = region_of(region++);
    write_then_read(4, locked, 1, 5, kBurstIncr, false, true);
  });
  wait_dma(200000);
}

// Data lines, then a flag on the same AWID; consumers poll the flag
constexpr int kDataLines = 6;
uint64_t producer_data[kDataLines];
uint64_t producer_flag = 0;
int      producer_write = -1;
int      flag_write     = -1;

void consumer_refill(Core& core) {
  static std::map<int, int> state;
  int& phase = state[core.index];
  if (phase == 2) return;
  const auto& loads = core.loads;
  if (phase == 0) {
    if (!loads.empty() && loads.back().tag == 1000 && loads.back().value == 0x600df1a6ull) {
      phase = 1;
      for (int i = 0; i < kDataLines; i++) core.program.push_back(load(producer_data[i], i % kWords, 2000 + i));
      return;
    }
    core.program.push_back(pause(env->random.range(5, 40)));
    core.program.push_back(load(producer_flag, 0, 1000));
    core.program.push_back(flush(producer_flag, 2));
    return;
  }
  phase = 2;
}

void setup_dma_producer() {
  for (int i = 0; i < kDataLines; i++) producer_data[i] = io_line(i, 500 + i);
  producer_flag = io_line(7, 520);
  wait_init();
  for (int core = 0; core < 8; core++) push_op(core, load(producer_data[core % kDataLines], 0));
  steps.wait(600);
  steps.call([] {
    for (int core = 0; core < 8; core++) env->cores[core].refill = consumer_refill;

    // Full-line writes of the data lines, then the flag, all on AWID 6
    producer_write = -1;
    for (int i = 0; i < kDataLines; i++) {
      int tag = dma.write(6, producer_data[i] << 6, 1, 5, kBurstIncr);
      if (producer_write < 0) producer_write = tag;
    }
    DmaBurst flag;
    flag.write = true;
    flag.id    = 6;
    flag.addr  = producer_flag << 6;
    flag.len   = 0;
    flag.size  = 3;
    std::array<uint8_t, 32> bytes{};
    uint64_t value = 0x600df1a6ull;
    for (int byte = 0; byte < 8; byte++) bytes[byte] = static_cast<uint8_t>(value >> (8 * byte));
    flag.data.push_back(bytes);
    flag.strb.push_back(0xff);
    flag.not_before = env->cycle + 5;
    flag_write = dma.add(flag);
  });
  wait_dma(100000);
  steps.until(
      [] {
        for (int core = 0; core < 8; core++)
          if (!env->cores[core].program_done() || !env->cores[core].quiet()) return false;
        for (int core = 0; core < 8; core++) {
          bool finished = false;
          for (const LoadResult& result : env->cores[core].loads) finished = finished || result.tag == 2000 + kDataLines - 1;
          if (!finished) return false;
        }
        return true;
      },
      100000, "every consumer reading the data after the flag");

  // After the flag, every data load returns the DMA bytes
  steps.call([] {
    for (int core = 0; core < 8; core++)
      for (const LoadResult& result : env->cores[core].loads) {
        if (result.tag < 2000) continue;
        int      index = result.tag - 2000;
        auto     bytes = dma.lines_of(dma.bursts[producer_write + index]);
        uint64_t line  = producer_data[index];
        const Reference::IoBytes& write = bytes[line];
        uint64_t expected = 0;
        for (int byte = 0; byte < 8; byte++) expected |= static_cast<uint64_t>(write.bytes[result.word * 8 + byte]) << (8 * byte);
        if (result.value != expected)
          env->fail("core %d saw the flag, then read %016llx from data line %d word %d, expected %016llx", core,
                    (unsigned long long)result.value, index, result.word, (unsigned long long)expected);
      }
  });
}

// Reads, then full and partial writes, of lines in every snoop-filter state
void setup_dma_states() {
  wait_init();
  std::vector<uint64_t> lines;
  for (int i = 0; i < 10; i++) lines.push_back(io_line(i % kSlices, 600 + i));
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });

  // Lines 0 and 5 unheld, 1 and 6 clean in two cores, 2 and 7 clean unique, 3 and 8 dirty unique, 4 and 9 owned dirty
  std::vector<int> ready;
  for (int pass = 0; pass < 2; pass++) {
    int base = pass * 5;
    ready.push_back(run_after(0, go, {load(lines[base + 1], 0)}));
    ready.push_back(run_after(1, go, {load(lines[base + 1], 0), load(lines[base + 2], 0)}));
    ready.push_back(run_after(2, go, {store(lines[base + 3], 1, value_of(2)), fence()}));
    int owned = run_after(3, go, {store(lines[base + 4], 2, value_of(3)), fence()});
    ready.push_back(run_after(4, owned, {load(lines[base + 4], 2)}));
  }
  for (int id : ready) steps.then(signalled(id));
  auto reads_before = std::make_shared<std::map<uint64_t, int>>();

  // Reads go first because they leave every entry unchanged, and a line in U or O is read from its holder
  steps.call([=] {
    for (uint64_t line : lines) (*reads_before)[line] = env->backing.reads_of[line];
    for (uint64_t line : lines) dma.read(2, line << 6, 1, 5, kBurstIncr);
  });
  wait_dma(60000);
  steps.call([=] {
    for (int i = 0; i < 10; i++) {
      int  reads = env->backing.reads_of[lines[i]] - (*reads_before)[lines[i]];
      bool held  = i % 5 != 0;
      if (reads != (held ? 0 : 1)) env->fail("I/O read of line %d made %d memory reads, expected %d", i, reads, held ? 0 : 1);
    }
  });

  steps.call([=] {
    for (uint64_t line : lines) (*reads_before)[line] = env->backing.reads_of[line];
    for (int i = 0; i < 5; i++) dma.write(1 + i, lines[i] << 6, 1, 5, kBurstIncr);
    for (int i = 5; i < 10; i++) dma.write(8 + i, (lines[i] << 6) + 8, 2, 3, kBurstIncr, true);
  });
  wait_dma(60000);
  steps.call([=] {
    for (int i = 0; i < 5; i++) {
      int reads = env->backing.reads_of[lines[i]] - (*reads_before)[lines[i]];
      if (reads) env->fail("full-line I/O write to line %d made %d memory reads, expected none", i, reads);
    }
    if (env->backing.reads_of[lines[5]] - (*reads_before)[lines[5]] != 1) env->fail("partial I/O write to an unheld line did not read it once");
    for (uint64_t line : lines) dma.read(2, line << 6, 1, 5, kBurstIncr);
  });
  wait_dma(60000);
  steps.call([=] {
    std::vector<Operation> program;
    for (uint64_t line : lines) program.push_back(load(line, 1));
    for (const Operation& operation : program) push_op(10, operation);
  });
}

// Bursts that cross lines and slices, over lines held dirty by cores
void setup_dma_cross() {
  wait_init();
  std::vector<uint64_t> dirty;
  for (int i = 0; i < 8; i++) dirty.push_back((region_of(40) >> 6) + static_cast<uint64_t>(i));
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  std::vector<Operation> stores;
  for (uint64_t line : dirty) stores.push_back(store(line, 3, value_of(5)));
  stores.push_back(fence());
  int held = run_after(5, go, stores);
  steps.then(signalled(held));
  steps.call([=] {
    uint64_t base = dirty[0] << 6;
    dma.read(1, base + 32, 7, 5, kBurstIncr);
    dma.read(2, base + 3, 40, 2, kBurstIncr);
    dma.write(3, base + 96, 5, 5, kBurstIncr, true);
    int late = dma.read(3, base, 15, 5, kBurstIncr);
    dma.bursts[late].after = static_cast<int>(dma.bursts.size()) - 2;
    for (int i = 0; i < 8; i++) {
      uint64_t start = region_of(50 + i) + 40;
      write_then_read(4 + i, start, 9, 4, kBurstIncr, i % 2 == 0);
    }
  });
  wait_dma(100000);
  steps.call([=] {
    for (uint64_t line : dirty) push_op(6, load(line, 3));
  });
}

// Reads of poisoned lines answer SLVERR per half line
void setup_dma_poison() {
  uint64_t both  = io_line(1, 700);
  uint64_t lower = io_line(2, 701);
  uint64_t upper = io_line(3, 702);
  uint64_t core  = io_line(4, 703);
  uint64_t heal  = io_line(5, 704);
  env->backing.poisoned.insert(both);
  env->backing.poisoned.insert(lower);
  env->backing.poison_beats[lower] = 1;
  env->backing.poisoned.insert(upper);
  env->backing.poison_beats[upper] = 2;
  env->backing.poisoned.insert(core);
  env->backing.poisoned.insert(heal);
  env->backing.poison_beats[heal] = 1;
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int held = run_after(6, go, {load(core, 0), store(core, 0, value_of(6)), fence()});
  steps.then(signalled(held));
  steps.call([=] {
    for (uint64_t line : {both, lower, upper, core}) dma.read(1, line << 6, 1, 5, kBurstIncr);
    dma.read(2, (lower << 6) + 36, 3, 2, kBurstIncr);
    dma.read(2, (upper << 6) + 4, 5, 2, kBurstIncr);

    // A write of all 32 bytes of the poisoned half clears its mark
    int write = dma.write(3, heal << 6, 0, 5, kBurstIncr);
    int read  = dma.read(3, heal << 6, 1, 5, kBurstIncr);
    dma.bursts[read].after = write;
  });
  wait_dma(60000);
}

// A DMA write behind a held snoop response on the same line
void setup_dma_late() {
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int last = go;
  for (int round = 0; round < 6; round++) {
    uint64_t line  = io_line(round % kSlices, 800 + round);
    int owner  = run_after(0, last, {store(line, 0, value_of(0)), fence()});
    int reader = run_after(1, last, {pause(190), load(line, 0)});
    steps.then(signalled(last));
    steps.call([=] {
      DmaBurst burst;
      burst.write      = true;
      burst.id         = 5;
      burst.addr       = (line << 6) + 16;
      burst.len        = 0;
      burst.size       = 4;
      burst.not_before = env->cycle + 205 + 10 * round;
      std::array<uint8_t, 32> bytes{};
      for (auto& byte : bytes) byte = static_cast<uint8_t>(env->random.next());
      burst.data.push_back(bytes);
      burst.strb.push_back(0xffff0000u >> 16 << 16);
      int write = dma.add(burst);
      int read  = dma.read(5, line << 6, 1, 5, kBurstIncr);
      dma.bursts[read].after = write;
    });
    wait_dma(40000);
    int check = run_after(2, reader, {make_op(Operation::Await, 0, 0, 0, owner), load(line, 2), load(line, 0)});
    last      = check;
  }
  steps.then(signalled(last));
}

// DMA against a saturating core load that is being retried
void setup_dma_load() {
  wait_init();
  for (int core = 0; core < 30; core++) {
    for (int i = 0; i < 30; i++) {
      uint64_t line = io_line(0, 1200 + core * 30 + i);
      push_op(core, i % 5 == 4 ? store(line, 0, value_of(core)) : make_op(Operation::LoadAhead, line));
    }
  }
  steps.call([] {
    for (int i = 0; i < 48; i++) {
      uint64_t addr = region_of(100 + i) + static_cast<uint64_t>(env->random.range(0, 31) * 8);
      if (i % 2)
        write_then_read(i % 8, fit_page(addr, 7, 5, kBurstIncr), 7, 5, kBurstIncr, i % 3 == 0);
      else
        dma.read(i % 8, addr / 64 * 64, 3, 5, kBurstIncr);
    }
  });
  wait_dma(300000);
}

void configure_dma(Config& config) {
  common_configure(config);
  config.cache_lines = 64;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_io_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("atomic_ops", setup_atomic_ops, {"AtomicData", "Atomic on an unheld line", "Atomic on a held line", "SnpRespData to SnpUnique of an atomic"}));
  tests.push_back(scenario("atomic_mix", setup_atomic_mix, {"AtomicData", "Atomic on a held line"}));
  TestCase late = scenario("atomic_late_snoop", setup_atomic_late, {"AtomicData", "atomic behind an outstanding snoop response"});
  late.configure = [](Config& config) {
    common_configure(config);
    config.write_delay = 400;
    config.hold_prob   = 1.0;
  };
  tests.push_back(late);
  tests.push_back(scenario("atomic_poison", setup_atomic_poison, {"atomic on a poisoned operand"}));
  tests.push_back(scenario("atomic_protocol", setup_atomic_protocol, {"malformed atomic"}));

  TestCase test = scenario("dma_bursts", setup_dma_bursts);
  test.configure = configure_dma;
  tests.push_back(test);
  test = scenario("dma_producer", setup_dma_producer, {"I/O write snoop"});
  tests.push_back(test);
  test = scenario("dma_states", setup_dma_states, {"I/O write snoop", "SnpCopy of an I/O read"});
  tests.push_back(test);
  test = scenario("dma_cross", setup_dma_cross, {"SnpCopy of an I/O read"});
  tests.push_back(test);
  test = scenario("dma_poison", setup_dma_poison);
  tests.push_back(test);
  test = scenario("dma_late_snoop", setup_dma_late,
                  {"I/O write snoop", "I/O write behind an outstanding snoop response", "memory read during an I/O burst claimed by its CompData"});
  test.configure = [](Config& config) {
    common_configure(config);
    config.write_delay = 400;
    config.hold_prob   = 1.0;
  };
  tests.push_back(test);
  test = scenario("dma_load", setup_dma_load, {"RetryAck"});
  test.configure = [](Config& config) {
    common_configure(config);
    config.max_cycles = 600000;
  };
  tests.push_back(test);
}
