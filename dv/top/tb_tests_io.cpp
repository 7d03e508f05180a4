// ============================================================================
// tb_tests_io.cpp
// Far atomic and I/O-coherent bridge scenarios
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace recovery_poll {
namespace {

// ----------------------------------------------------------------------------
// Atomic and partial I/O write to lines whose holders dropped them silently
// ----------------------------------------------------------------------------
// One line is left in U with its only holder gone, after a WriteBack put a
// known word in memory. The other is left in S with both holders gone. The
// snooped cores answer SnpResp, so the line must come from memory.
struct Dropped {
  uint64_t line;
  uint32_t holders;
  uint64_t word2;
};

std::vector<Dropped> dropped_lines(int base_slice, int tag, std::vector<int>& chain) {
  uint64_t in_u    = make_line(base_slice, 70 % TB_SF_SETS, static_cast<uint64_t>(tag));
  uint64_t in_s    = make_line(base_slice + 1, 71 % TB_SF_SETS, static_cast<uint64_t>(tag + 1));
  uint64_t written = value_of(0);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int last = run_after(0, go, {store(in_u, 2, written), fence(), write_back(in_u)});
  last     = run_after(1, last, {load(in_u, 2)});
  last     = run_after(1, last, {drop(in_u)});

  // U {4}, then O {4, 5} with F = 4, then S {5} once 4 evicts, then S {5, 6}
  last = run_after(4, last, {load(in_s, 0)});
  last = run_after(5, last, {load(in_s, 0)});
  last = run_after(4, last, {write_back(in_s)});
  last = run_after(6, last, {load(in_s, 0)});
  last = run_after(5, last, {drop(in_s)});
  last = run_after(6, last, {drop(in_s)});
  chain.push_back(last);
  return {{in_u, 1u << 1, written}, {in_s, 1u << 5 | 1u << 6, initial_line(in_s)[2]}};
}

// Each line must be snooped with SnpUnique to its dropped holders and then read once
void check_snooped(const Dropped& entry, int slice, const std::map<uint64_t, int>& reads_before, const char* what) {
  bool snooped = false;
  for (const Event& event : events)
    if (event.kind == kSnpOut && event.slice == slice && event.opcode == kSnpUnique && event.targets == entry.holders) snooped = true;
  if (!snooped) env->fail("%s: no SnpUnique to cores %08x, which dropped line %011llx", what, entry.holders, (unsigned long long)entry.line);
  for (int core = 0; core < kCores; core++)
    if (env->cores[core].holds(entry.line)) env->fail("%s: core %d still holds line %011llx", what, core, (unsigned long long)entry.line);
  int reads = env->backing.reads_of[entry.line] - reads_before.at(entry.line);
  if (reads != 1) env->fail("%s: line %011llx read %d times from memory, expected once", what, (unsigned long long)entry.line, reads);
}

void setup_silent_atomic() {
  wait_init();
  std::vector<int> chain;
  std::vector<Dropped> lines = dropped_lines(1, 3300, chain);
  steps.then(signalled(chain.back()));
  auto before = std::make_shared<std::map<uint64_t, int>>();
  steps.call([=] {
    for (const Dropped& entry : lines) {
      if (env->reference.directory_state(entry.line) == kDirI) env->fail("line %011llx is already in I before the atomic", (unsigned long long)entry.line);
      (*before)[entry.line] = env->backing.reads_of[entry.line];
    }
  });
  const uint64_t operand = 0x1234;
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int done = run_after(8, go, {atomic_add(lines[0].line, 2, operand, 10), atomic_add(lines[1].line, 2, operand, 11)});
  steps.then(signalled(done));
  steps.call([=] {
    const auto& results = env->cores[8].atomics;
    if (results.size() != 2) {
      env->fail("core 8 received %zu AtomicData, expected 2", results.size());
      return;
    }
    // The two atomics go to different slices, so their results may arrive in either order
    for (const LoadResult& result : results) {
      if (result.tag != 10 && result.tag != 11) {
        env->fail("AtomicData for an atomic tagged %d, which was not sent", result.tag);
        continue;
      }
      const Dropped& entry = lines[static_cast<size_t>(result.tag - 10)];
      if (result.value != entry.word2)
        env->fail("atomic on line %011llx returned %016llx, expected %016llx from memory", (unsigned long long)entry.line,
                  (unsigned long long)result.value, (unsigned long long)entry.word2);
    }
    for (const Dropped& entry : lines) check_snooped(entry, line_slice(entry.line), *before, "atomic");
  });
  int after = run_after(9, done, {load(lines[0].line, 2, 20), load(lines[1].line, 2, 21)});
  steps.then(signalled(after));
  expect_load(9, 20, lines[0].word2 + operand, "line in U after the atomic");
  expect_load(9, 21, lines[1].word2 + operand, "line in S after the atomic");
}

void setup_silent_dma() {
  wait_init();
  std::vector<int> chain;
  std::vector<Dropped> lines = dropped_lines(4, 3400, chain);
  steps.then(signalled(chain.back()));
  auto before = std::make_shared<std::map<uint64_t, int>>();
  auto merged = std::make_shared<std::vector<LineData>>();
  steps.call([=] {
    for (const Dropped& entry : lines) {
      if (env->reference.directory_state(entry.line) == kDirI) env->fail("line %011llx is already in I before the DMA write", (unsigned long long)entry.line);
      (*before)[entry.line] = env->backing.reads_of[entry.line];
    }

    // Bytes 32 to 47 of each line, so word 2 must come from memory
    for (const Dropped& entry : lines) {
      DmaBurst burst;
      burst.write = true;
      burst.id    = 7;
      burst.addr  = (entry.line << 6) + 32;
      burst.len   = 0;
      burst.size  = 4;
      std::array<uint8_t, 32> bytes{};
      for (auto& byte : bytes) byte = static_cast<uint8_t>(env->random.next());
      burst.data.push_back(bytes);
      burst.strb.push_back(0x0000ffffu);
      LineData expected = env->backing.read(entry.line);
      expected[2]       = entry.word2;
      for (const auto& [line, write] : dma.lines_of(burst)) expected = Reference::merge(expected, write);
      merged->push_back(expected);
      dma.add(burst);
    }
  });
  steps.until([] { return dma.idle(); }, 40000, "completion of the DMA writes");
  steps.call([=] {
    for (const Dropped& entry : lines) check_snooped(entry, line_slice(entry.line), *before, "partial DMA write");
  });
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int after = run_after(9, go, {load(lines[0].line, 2, 30), load(lines[0].line, 4, 31), load(lines[1].line, 2, 32), load(lines[1].line, 5, 33)});
  steps.then(signalled(after));
  steps.call([=] {
    const int words[4] = {2, 4, 2, 5};
    for (int i = 0; i < 4; i++) {
      uint64_t value = 0;
      uint64_t want  = (*merged)[i / 2][words[i]];
      if (!loaded(9, 30 + i, value) || value != want)
        env->fail("line %011llx word %d read %016llx after the partial DMA write, expected %016llx", (unsigned long long)lines[i / 2].line, words[i],
                  (unsigned long long)value, (unsigned long long)want);
    }
  });
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("atomic_dropped_holders", setup_silent_atomic, {"AtomicData", "Atomic on a held line"}));
  tests.push_back(scenario("dma_dropped_holders", setup_silent_dma, {"I/O write snoop"}));
}

}  // namespace
}  // namespace recovery_poll

namespace single_completion {
namespace {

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

void add_tests(std::vector<TestCase>& tests) {
  constexpr Limits limits{200000, 30000};
  tests.push_back(scenario_frame("dropped_holders", setup_dropped_holders, {"AtomicData", "Atomic on a held line", "I/O write snoop"}, limits));
  tests.push_back(scenario_frame("race_queued_write", setup_race_queued_write, {"AtomicData"}, limits, [](Config& config) {
    config.write_latency = 1500;
    config.mem_jitter    = 0;
  }));
}

}  // namespace
}  // namespace single_completion

namespace configure_first {
namespace {

// ----------------------------------------------------------------------------
// CompData right after an I/O write of the line
// ----------------------------------------------------------------------------
// One line of each slice, held by no core, is written through s_axi. BRESP is
// held back on s_axi and memory answers writes late. A core reads the line as
// soon as the slice sends the line's write to memory, so its read must wait
// for that write and its CompData must carry the I/O write's bytes.
//
// The reference model matches a clean memory write of the line to the I/O
// write at once, so only a line that keeps a poisoned beat reaches a core
// ahead of the model. The upper four slices hold lines poisoned in their
// upper beat, and their writes fill the lower beat alone.
constexpr int kIoCoreBase   = 8;
constexpr int kIoWordLow    = 1;
constexpr int kIoWordHigh   = 6;
constexpr int kIoCleanLines = 4;

uint64_t io_line(int slice) { return make_line(slice, (slice * 37 + 11) % TB_SF_SETS, static_cast<uint64_t>(9500 + slice)); }
bool io_poisoned(int slice) { return slice >= kIoCleanLines; }

struct IoState {
  int      bursts[kSlices] = {};
  uint64_t aw_at[kSlices]  = {};
  int      aw_id[kSlices]  = {};
  uint64_t b_at[kSlices]   = {};
  uint64_t ar_at[kSlices]  = {};
  int      poison[kSlices] = {};
  int      beats[kSlices]  = {};
  int      loads_sent      = 0;
};

std::shared_ptr<IoState> io;

void watch_io() {
  if (env->in_reset || !io) return;
  Vcvh_top* top = env->top;
  for (int k = 0; k < kSlices; k++) {
    if (PORT_GET(m_axi_awvalid, k, 1) && PORT_GET(m_axi_awready, k, 1) && (PORT_GET(m_axi_awaddr, k, 48) >> 6) == io_line(k) && !io->aw_at[k]) {
      io->aw_at[k] = env->cycle;
      io->aw_id[k] = static_cast<int>(PORT_GET(m_axi_awid, k, 7));
      push_op(kIoCoreBase + k, load(io_line(k), kIoWordLow, 2 * k));
      if (!io_poisoned(k)) push_op(kIoCoreBase + k, load(io_line(k), kIoWordHigh, 2 * k + 1));
      io->loads_sent++;
    }
    if (io->aw_at[k] && !io->b_at[k] && PORT_GET(m_axi_bvalid, k, 1) && PORT_GET(m_axi_bready, k, 1) &&
        static_cast<int>(PORT_GET(m_axi_bid, k, 7)) == io->aw_id[k])
      io->b_at[k] = env->cycle;
    if (io->aw_at[k] && !io->ar_at[k] && PORT_GET(m_axi_arvalid, k, 1) && PORT_GET(m_axi_arready, k, 1) &&
        (PORT_GET(m_axi_araddr, k, 48) >> 6) == io_line(k))
      io->ar_at[k] = env->cycle;
    if (io->aw_at[k] && PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1) &&
        static_cast<int>(PORT_GET(m_dat_tgt, k, 5)) == kIoCoreBase + k) {
      int beat = static_cast<int>(PORT_GET(m_dat_beat, k, 1));
      io->beats[k] |= 1 << beat;
      if (PORT_GET(m_dat_poison, k, 1)) io->poison[k] |= 1 << beat;
    }
  }
}

void setup_io_compdata() {
  io               = std::make_shared<IoState>();
  env->sample_hook = watch_io;
  wait_init();
  steps.call([] {
    dma.ready = 0.0;
    for (int k = 0; k < kSlices; k++) {
      if (io_poisoned(k)) {
        env->backing.poisoned.insert(io_line(k));
        env->backing.poison_beats[io_line(k)] = 2;
        io->bursts[k] = dma.write(1 + k, io_line(k) << 6, 0, 5, kBurstIncr);
      } else {
        io->bursts[k] = dma.write(1 + k, io_line(k) << 6, 1, 5, kBurstIncr, k % 2 == 1);
      }
    }
  });
  steps.until([] { return io->loads_sent == kSlices; }, 3000, "the memory writes of the I/O lines");
  steps.until(
      [] {
        for (int k = 0; k < kSlices; k++)
          if (!find_load(kIoCoreBase + k, 2 * k)) return false;
        return true;
      },
      5000, "the reads of the I/O lines");
  steps.call([] {
    int held = 0;
    for (const DmaBurst& burst : dma.bursts) held += burst.done ? 0 : 1;
    printf("IO %d of %d writes still wait for their BRESP after the reads\n", held, kSlices);
    if (held != kSlices) env->fail("setup: %d I/O writes completed on s_axi before the reads of their lines", kSlices - held);
    dma.ready = 1.0;
  });
  steps.until([] { return dma.idle(); }, 3000, "the BRESP of every I/O write");

  steps.call([] {
    for (int k = 0; k < kSlices; k++) {
      const DmaBurst& burst   = dma.bursts[static_cast<size_t>(io->bursts[k])];
      LineData        written = initial_line(io_line(k));
      for (const auto& [line, bytes] : dma.lines_of(burst))
        if (line == io_line(k)) written = Reference::merge(written, bytes);
      const char* kind = io_poisoned(k) ? "lower beat over a poisoned line" : (k % 2 ? "partial" : "full");
      printf("IO slice %d %s write: memory write %llu, BRESP %llu, read %llu, CompData poison %d\n", k, kind, (unsigned long long)io->aw_at[k],
             (unsigned long long)io->b_at[k], (unsigned long long)io->ar_at[k], io->poison[k]);
      if (!io->b_at[k] || !io->ar_at[k] || io->ar_at[k] <= io->b_at[k])
        env->fail("slice %d: read of the line at %llu, the I/O write's memory write had its BRESP at %llu", k, (unsigned long long)io->ar_at[k],
                  (unsigned long long)io->b_at[k]);
      int want = io_poisoned(k) ? 2 : 0;
      if (io->beats[k] != 3 || io->poison[k] != want)
        env->fail("slice %d: CompData beats %d poisoned %d, expected both beats with poison %d", k, io->beats[k], io->poison[k], want);
      expect_load(kIoCoreBase + k, 2 * k, written[kIoWordLow], "read after an I/O write");
      if (!io_poisoned(k)) expect_load(kIoCoreBase + k, 2 * k + 1, written[kIoWordHigh], "read after an I/O write");
    }
  });
}

void configure_io_compdata(Config& config) {
  config.write_latency = 300;
  config.mem_jitter    = 0;
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("dma_write_compdata", configure_io_compdata, setup_io_compdata,
                           {"CompData after an I/O write", "I/O write observed before its BRESP", "poisoned CompData delivered"}));
}

}  // namespace
}  // namespace configure_first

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

constexpr Limits kLimits{300000, 30000};

void common_configure(Config& config) { kLimits.apply(config); }

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  return scenario_frame(name, setup, covers, kLimits);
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
// Far atomic and partial I/O write meeting on a held line
// ----------------------------------------------------------------------------
// The holder keeps the line dirty and then stores to an unheld line, whose
// Grant leaves that store waiting for memory data, so the holder answers the
// SnpUnique only once that data has arrived. While it waits, a far atomic and
// an 8-byte DMA write reach the line a few cycles apart, in both orders. Either
// may be served first. The atomic's old value and the line read back afterwards
// must be those of one order, computed here from the stored value, the DMA
// bytes and the operation.
constexpr int kMeetRounds = 13;
constexpr int kMeetLead   = 30;
constexpr int kMeetHeld   = 60;

struct Outcome {
  uint64_t old_value = 0;
  LineData line{};
};

// First SnpUnique, atomic s_req and s_axi AW handshakes of each line, and
// the first SnpRespData after the SnpUnique
struct Arrivals {
  uint64_t snoop  = 0;
  uint64_t atomic = 0;
  uint64_t write  = 0;
  uint64_t answer = 0;
};

std::map<uint64_t, Arrivals> arrivals;

void watch_meet() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1) && PORT_GET(m_snp_opcode, slice, 3) == kSnpUnique) {
      Arrivals& line = arrivals[PORT_GET(m_snp_addr, slice, 48) >> 6];
      if (!line.snoop) line.snoop = env->cycle;
    }
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1) && PORT_GET(s_req_opcode, slice, 4) == kAtomic) {
      Arrivals& line = arrivals[PORT_GET(s_req_addr, slice, 48) >> 6];
      if (!line.atomic) line.atomic = env->cycle;
    }
    if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_opcode, slice, 1) == kSnpRespData) {
      Arrivals& line = arrivals[PORT_GET(s_dat_addr, slice, 48) >> 6];
      if (line.snoop && !line.answer) line.answer = env->cycle;
    }
  }
  if (top->s_axi_awvalid && top->s_axi_awready) {
    Arrivals& line = arrivals[static_cast<uint64_t>(top->s_axi_awaddr) >> 6];
    if (!line.write) line.write = env->cycle;
  }
}

void setup_atomic_io_meet() {
  arrivals.clear();
  env->sample_hook = watch_meet;
  wait_init();
  auto orders = std::make_shared<std::array<int, 2>>();
  for (int round = 0; round < kMeetRounds; round++) {
    uint64_t line      = io_line(round % kSlices, 900 + round);
    uint64_t granted   = io_line((round + 3) % kSlices, 950 + round);
    int      holder    = 4 + round % 4;
    int      requester = 20 + round % 4;
    int      reader    = 8 + round % 4;
    int      word      = round % kWords;
    int      written   = round % 3 == 0 ? word : (word + 3) % kWords;
    int      offset    = 2 * round - kMeetRounds + 1;
    uint64_t value     = value_of(holder);
    uint64_t operand   = 0x1000u + static_cast<uint64_t>(round);
    auto     tag       = std::make_shared<int>(-1);

    // Operations go to the cores only when their round starts, since a core
    // serves four rounds
    int held = program_signal();
    steps.call([=] {
      push_op(holder, store(line, word, value));
      push_op(holder, fence());
      push_op(holder, make_op(Operation::Signal, 0, 0, 0, held));
    });
    steps.then(signalled(held));
    steps.call([=] {
      uint64_t start = env->cycle + kMeetLead;
      push_op(holder, store(granted, 0, value_of(holder)));
      push_op(holder, fence());
      push_op(requester, make_op(Operation::WaitUntil, 0, 0, start + static_cast<uint64_t>(std::max(0, -offset))));
      push_op(requester, atomic(line, 1, 1, word * 8, operand, 0, round));
      *tag = dma.write(round % 8, (line << 6) + static_cast<uint64_t>(written) * 8, 0, 3, kBurstIncr);
      dma.bursts[static_cast<size_t>(*tag)].not_before = start + static_cast<uint64_t>(std::max(0, offset));
    });
    steps.until(
        [=] {
          bool answered = false;
          for (const LoadResult& result : env->cores[requester].atomics) answered = answered || result.tag == round;
          return answered && dma.bursts[static_cast<size_t>(*tag)].done;
        },
        5000, "the atomic and the DMA write of one round");
    std::vector<Operation> reads;
    for (int index = 0; index < kWords; index++) reads.push_back(load(line, index, 1000 * (round + 1) + index));
    int read = program_signal();
    steps.call([=] {
      for (const Operation& operation : reads) push_op(reader, operation);
      push_op(reader, make_op(Operation::Signal, 0, 0, 0, read));
    });
    steps.then(signalled(read));

    // The two outcomes the specification allows
    steps.call([=] {
      LineData before = initial_line(line);
      before[word]    = value;
      LineData io     = before;
      const DmaBurst& burst = dma.bursts[static_cast<size_t>(*tag)];
      uint64_t bytes = 0;
      for (int lane = 0; lane < 8; lane++) bytes |= static_cast<uint64_t>(burst.data[0][(written * 8) % 32 + lane]) << (8 * lane);
      io[written] = bytes;
      Outcome atomic_first, io_first;
      atomic_first.old_value    = before[word];
      atomic_first.line         = before;
      atomic_first.line[word]  += operand;
      atomic_first.line[written] = bytes;
      io_first.old_value        = io[word];
      io_first.line             = io;
      io_first.line[word]      += operand;

      Outcome seen;
      for (const LoadResult& result : env->cores[requester].atomics)
        if (result.tag == round) seen.old_value = result.value;
      int loaded = 0;
      for (const LoadResult& result : env->cores[reader].loads)
        if (result.tag >= 1000 * (round + 1) && result.tag < 1000 * (round + 1) + kWords) {
          seen.line[static_cast<size_t>(result.tag % 1000)] = result.value;
          loaded++;
        }
      bool first  = seen.old_value == atomic_first.old_value && seen.line == atomic_first.line;
      bool second = seen.old_value == io_first.old_value && seen.line == io_first.line;

      // One that reaches the slice after the other's SnpUnique is served second
      const Arrivals& at = arrivals[line];
      const char* rule   = "either order";
      if (at.snoop && at.write > at.snoop && at.atomic < at.snoop) rule = "atomic first";
      if (at.snoop && at.atomic > at.snoop && at.write < at.snoop) rule = "DMA write first";
      printf("MEET round %2d line %011llx DMA %+d cycles, atomic word %d, DMA word %d, s_req %llu AW %llu SnpUnique %llu SnpRespData %llu, allowed %s: %s\n",
             round, (unsigned long long)line, offset, word, written, (unsigned long long)at.atomic, (unsigned long long)at.write,
             (unsigned long long)at.snoop, (unsigned long long)at.answer, rule,
             first && second ? "both orders alike" : first ? "atomic first" : second ? "DMA write first" : "neither order");
      if (!at.snoop || !at.atomic || !at.write || !at.answer)
        env->fail("round %d: no SnpUnique, atomic, AW or SnpRespData handshake seen for line %011llx", round, (unsigned long long)line);
      else if (at.answer < at.snoop + kMeetHeld)
        env->fail("round %d: SnpRespData %llu cycles after the SnpUnique, the holder was to keep it %d or more", round,
                  (unsigned long long)(at.answer - at.snoop), kMeetHeld);
      if ((!first && std::string(rule) == "atomic first") || (!second && std::string(rule) == "DMA write first"))
        env->fail("round %d: the result is not that of the order the arrivals fix (%s)", round, rule);
      if (loaded != kWords) env->fail("round %d: %d of %d words of line %011llx read back", round, loaded, kWords, (unsigned long long)line);
      else if (!first && !second) {
        for (int index = 0; index < kWords; index++)
          if (seen.line[index] != atomic_first.line[index] || seen.line[index] != io_first.line[index])
            printf("MEET round %2d word %d read %016llx, atomic first %016llx, DMA write first %016llx\n", round, index, (unsigned long long)seen.line[index],
                   (unsigned long long)atomic_first.line[index], (unsigned long long)io_first.line[index]);
        env->fail("round %d: old value %016llx and line %011llx fit neither order (old value %016llx atomic first, %016llx DMA write first)", round,
                  (unsigned long long)seen.old_value, (unsigned long long)line, (unsigned long long)atomic_first.old_value,
                  (unsigned long long)io_first.old_value);
      }
      if (first != second) (*orders)[first ? 0 : 1]++;
    });
  }
  steps.call([=] {
    const Reference& model = env->reference;
    printf("MEET %d rounds atomic first and %d DMA write first; the reference model kept %llu SnpUnique open and saw %llu atomic first, %llu I/O first\n",
           (*orders)[0], (*orders)[1], (unsigned long long)(model.meetings_atomic_first + model.meetings_io_first),
           (unsigned long long)model.meetings_atomic_first, (unsigned long long)model.meetings_io_first);
    if (model.meetings_atomic_first + model.meetings_io_first < kMeetRounds / 2)
      env->fail("only %llu SnpUnique were sent while both the atomic and the DMA write waited, expected %d or more",
                (unsigned long long)(model.meetings_atomic_first + model.meetings_io_first), kMeetRounds / 2);
  });
}

// ----------------------------------------------------------------------------
// Home operations on a slice whose data channels are kept busy
// ----------------------------------------------------------------------------
// Far atomics and DMA accesses to unheld lines of one slice run one at a
// time while other traffic keeps m_dat or s_dat busy. An atomic must send
// AtomicData and a partial DMA write of one line must get its BRESP within
// kHomeBound cycles of the last R beat of the line's memory read, as long as
// the specification's conditions hold: m_dat_ready and bready high, no other
// s_axi access in flight, no tracker htid of a completion waiting for its
// CompAck, and at least five free victim entries. The test checks those
// conditions at the ports and fails when one does not hold. It asks for the
// third one more than the specification does: no completion of the slice
// may name a tracker for its CompAck at all.
//
// m_dat counts as busy in a cycle with a beat offered, s_dat in a cycle with
// a beat or with a message waiting in the crossbar for a credit. The test
// asks for either busy in 0.9 of the cycles, its own figure for a loaded
// channel and not the specification's. TIMEOUT.LIMIT is set to
// 4 ticks, so any tracker or line buffer alive 1,091 cycles is recorded, and
// none may be. The specification gives no bound for a DMA read, so its time
// is printed and only the timeout applies to it.
constexpr int      kHomeBound   = 48;
constexpr uint32_t kHomeLimit   = 4;
constexpr int      kFreeVictims = 5;
constexpr int      kHomeGap     = 20;

struct HomeOp {
  const char* kind        = "";
  uint64_t    line        = 0;
  uint64_t    started     = 0;
  uint64_t    last_r      = 0;
  uint64_t    done        = 0;
  int         fewest_free = TB_VICTIMS;
  bool        bounded     = false;
};

// Victim entries are taken by WriteDataGo, SnpRecall and AW, and freed by an
// OKAY BRESP, or for a recall that took no dirty data by its last answer
struct VictimUse {
  uint32_t waiting = 0;
  bool     writes  = false;
};

struct HomeWatch {
  int                                     slice = 0;
  std::map<int, VictimUse>                victims;
  std::map<int, uint64_t>                 reads;
  std::map<uint64_t, uint64_t>            last_r;
  std::map<int, uint64_t>                 writes;
  std::map<uint64_t, uint64_t>            last_b;
  std::map<std::pair<int, int>, uint64_t> atomic_data;
  std::vector<HomeOp>                     ops;
  int                                     current       = -1;
  uint64_t                                tracker_acks  = 0;
  uint64_t                                window_start  = 0;
  uint64_t                                window_end    = 0;
  uint64_t                                window_cycles = 0;
  uint64_t                                m_dat_beats   = 0;
  uint64_t                                s_dat_beats   = 0;
  uint64_t                                busy_cycles   = 0;
  bool                                    watch_s_dat   = false;
  bool                                    timeout_seen  = false;
};

HomeWatch home;

void free_victim(int entry) {
  auto found = home.victims.find(entry);
  if (found != home.victims.end() && !found->second.waiting) home.victims.erase(found);
}

void watch_home() {
  if (env->in_reset) return;
  Vcvh_top* top   = env->top;
  int       slice = home.slice;
  if (top->irq_timeout) home.timeout_seen = true;

  // Victim entries
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
    int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
    int htid   = static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits));
    if (opcode == kWriteDataGo && htid_class(htid) == kHtidVictim) home.victims[htid_index(htid)].writes = true;
    if (opcode == kCompUpgrade) home.tracker_acks++;
  }
  if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1)) {
    int opcode = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
    int htid   = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
    if ((opcode == kSnpRecall || opcode == kSnpInvSet) && htid_class(htid) == kHtidVictim)
      home.victims[htid_index(htid)].waiting |= static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
    if (opcode == kSnpSharedFwd || opcode == kSnpUniqueFwd) home.tracker_acks++;
  }
  if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = slice * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1) || get_field(top->s_rsp_opcode, lane * 2, 2) == kCompAck) continue;
      int htid = static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits));
      int from = static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5));
      if (htid_class(htid) != kHtidVictim || !home.victims.count(htid_index(htid))) continue;
      home.victims[htid_index(htid)].waiting &= ~(1u << from);
      if (!home.victims[htid_index(htid)].writes) free_victim(htid_index(htid));
    }
  bool window = home.window_start && !home.window_end;
  if (window) home.window_cycles++;
  bool s_dat_busy = PORT_GET(s_dat_valid, slice, 1) || env->crossbar.queued_data(slice);
  if (window && (home.watch_s_dat ? s_dat_busy : PORT_GET(m_dat_valid, slice, 1) != 0)) home.busy_cycles++;
  if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1)) {
    home.s_dat_beats += window;
    int htid = static_cast<int>(PORT_GET(s_dat_htid, slice, kHtidBits));
    if (PORT_GET(s_dat_beat, slice, 1) && PORT_GET(s_dat_opcode, slice, 1) == kSnpRespData && htid_class(htid) == kHtidVictim &&
        home.victims.count(htid_index(htid))) {
      VictimUse& use = home.victims[htid_index(htid)];
      use.waiting &= ~(1u << PORT_GET(s_dat_src, slice, 5));
      if (PORT_GET(s_dat_dirty, slice, 1)) use.writes = true;
      if (!use.writes) free_victim(htid_index(htid));
    }
  }
  if (PORT_GET(m_axi_awvalid, slice, 1) && PORT_GET(m_axi_awready, slice, 1)) {
    int entry                  = static_cast<int>(PORT_GET(m_axi_awid, slice, 7)) & 63;
    home.victims[entry].writes = true;
    home.writes[entry]         = PORT_GET(m_axi_awaddr, slice, 48) >> 6;
  }
  if (PORT_GET(m_axi_bvalid, slice, 1) && PORT_GET(m_axi_bready, slice, 1) && PORT_GET(m_axi_bresp, slice, 2) == 0) {
    int entry = static_cast<int>(PORT_GET(m_axi_bid, slice, 7)) & 63;
    if (home.victims.count(entry)) home.victims[entry].writes = false;
    free_victim(entry);
    home.last_b[home.writes[entry]] = env->cycle;
  }

  // Memory reads and writes by line
  if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
    home.reads[static_cast<int>(PORT_GET(m_axi_arid, slice, 7))] = PORT_GET(m_axi_araddr, slice, 48) >> 6;
  if (PORT_GET(m_axi_rvalid, slice, 1) && PORT_GET(m_axi_rready, slice, 1) && PORT_GET(m_axi_rlast, slice, 1)) {
    auto read = home.reads.find(static_cast<int>(PORT_GET(m_axi_rid, slice, 7)));
    if (read != home.reads.end()) home.last_r[read->second] = env->cycle;
  }

  // Data channels
  if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1)) {
    home.m_dat_beats += window;
    int htid = static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits));
    std::pair<int, int> key{static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)), static_cast<int>(PORT_GET(m_dat_txn, slice, 8))};
    if (PORT_GET(m_dat_opcode, slice, 1) == kAtomicData) {
      home.atomic_data[key] = env->cycle;
    } else if (!PORT_GET(m_dat_beat, slice, 1) && htid_class(htid) == kHtidTracker) {
      home.tracker_acks++;
    }
  }

  // The operation in progress
  if (home.current >= 0) {
    HomeOp& op = home.ops[static_cast<size_t>(home.current)];
    int     free_now = TB_VICTIMS - static_cast<int>(home.victims.size());
    if (free_now < op.fewest_free) op.fewest_free = free_now;
    auto read = home.last_r.find(op.line);
    if (read != home.last_r.end() && read->second >= op.started) op.last_r = read->second;
  }
}

// An operation still open kHomeGiveUp cycles after it started is reported
// with the channel's load over that time, and the test ends there
constexpr uint64_t kHomeGiveUp = 3000;

long home_wait(const HomeOp& op) { return op.last_r && op.done ? static_cast<long>(op.done) - static_cast<long>(op.last_r) : -1; }

void print_home(const HomeOp& op) {
  printf("HOME %-18s line %011llx started %llu last R beat %llu done %llu wait %ld cycles, fewest free victim entries %d\n", op.kind,
         (unsigned long long)op.line, (unsigned long long)op.started, (unsigned long long)op.last_r, (unsigned long long)op.done, home_wait(op),
         op.fewest_free);
}

// The TIMEOUT record of the slice is read and printed before the failure
bool home_waited(const HomeOp& op) {
  static int asked = 0;
  env->progress    = env->cycle;
  if (env->cycle < op.started + kHomeGiveUp) {
    asked = 0;
    return false;
  }
  if (asked == 0) {
    asked = 1;
    uint64_t    accepted = 0;
    std::string oldest   = env->reference.describe_oldest(accepted);
    printf("HOME oldest open transaction: %s\n", oldest.c_str());
    apb.read(rec_info(home.slice, kErrTimeout), [](uint32_t data, bool, int) {
      printf("HOME TIMEOUT record of slice %d: VALID %u HTID %02x SYNDROME %02x\n", home.slice, data & 1, data >> 14 & 255, data >> 6 & 255);
    });
    apb.read(err_count(home.slice, kErrTimeout), [](uint32_t data, bool, int) {
      printf("HOME TIMEOUT count of slice %d: %u\n", home.slice, data);
      asked = 2;
    });
  }
  if (asked != 2) return false;
  double m_dat = static_cast<double>(home.m_dat_beats) / std::max<uint64_t>(home.window_cycles, 1);
  double s_dat = static_cast<double>(home.s_dat_beats) / std::max<uint64_t>(home.window_cycles, 1);
  double busy  = static_cast<double>(home.busy_cycles) / std::max<uint64_t>(home.window_cycles, 1);
  env->fail("%s of line %011llx started at %llu, last R beat of its read at %llu, not done %llu cycles later, %d victim entries free at the fewest; "
            "m_dat %.3f and s_dat %.3f beats per cycle, %s busy %.3f so far",
            op.kind, (unsigned long long)op.line, (unsigned long long)op.started, (unsigned long long)op.last_r, (unsigned long long)kHomeGiveUp,
            op.fewest_free, m_dat, s_dat, home.watch_s_dat ? "s_dat" : "m_dat", busy);
  return true;
}

// One far atomic to an unheld line, from its s_req to its memory write
void home_atomic(int core, uint64_t line, int index) {
  auto op_index = std::make_shared<size_t>(0);
  steps.call([=] {
    HomeOp op;
    op.kind    = "atomic";
    op.line    = line;
    op.started = env->cycle;
    op.bounded = true;
    home.ops.push_back(op);
    *op_index    = home.ops.size() - 1;
    home.current = static_cast<int>(*op_index);
    push_op(core, atomic(line, 1, 1, 8 * (index % kWords), 0x100u + static_cast<uint64_t>(index), 0, 5000 + index));
  });
  steps.then([=] {
    for (const LoadResult& result : env->cores[core].atomics)
      if (result.tag == 5000 + index) return true;
    return home_waited(home.ops[*op_index]);
  });
  steps.call([=] {
    HomeOp& op = home.ops[*op_index];
    for (const auto& [key, cycle] : home.atomic_data)
      if (key.first == core && cycle >= op.started) op.done = cycle;
    print_home(op);
  });
}

// One DMA access to an unheld line, from its address handshake to its response
void home_dma(bool write, uint64_t line, int index) {
  auto op_index = std::make_shared<size_t>(0);
  auto tag      = std::make_shared<int>(-1);
  steps.call([=] {
    HomeOp op;
    op.kind    = write ? "partial DMA write" : "DMA read";
    op.line    = line;
    op.started = env->cycle;
    op.bounded = write;
    home.ops.push_back(op);
    *op_index    = home.ops.size() - 1;
    home.current = static_cast<int>(*op_index);
    *tag = write ? dma.write(index % 8, (line << 6) + 8 * static_cast<uint64_t>(index % kWords), 0, 3, kBurstIncr) : dma.read(index % 8, line << 6, 1, 5, kBurstIncr);
  });
  steps.then([=] { return dma.bursts[static_cast<size_t>(*tag)].done || home_waited(home.ops[*op_index]); });
  steps.call([=] {
    home.ops[*op_index].done = dma.bursts[static_cast<size_t>(*tag)].done_at;
    print_home(home.ops[*op_index]);
  });
}

// The next operation starts once the last one's line has been written
void home_settle(bool writes) {
  steps.until(
      [=] {
        const HomeOp& op    = home.ops.back();
        auto          found = home.last_b.find(op.line);
        return !writes || (found != home.last_b.end() && found->second >= op.started);
      },
      20000, "the memory write of a home operation's line");
  steps.wait(kHomeGap);
  steps.call([] { home.current = -1; });
}

void start_home(int slice, bool s_dat) {
  home = HomeWatch{};
  home.slice       = slice;
  home.watch_s_dat = s_dat;
  env->sample_hook = watch_home;
  steps.write(kRegTimeout, kHomeLimit);
}

void check_home(const char* busy, double least) {
  steps.call([=] {
    double cycles = static_cast<double>(std::max<uint64_t>(home.window_cycles, 1));
    double busy_part = home.busy_cycles / cycles;
    printf("HOME %s busy %.3f of %llu cycles (at least %.2f wanted), m_dat %.3f and s_dat %.3f beats per cycle\n", busy, busy_part,
           (unsigned long long)home.window_cycles, least, home.m_dat_beats / cycles, home.s_dat_beats / cycles);
    if (busy_part < least) env->fail("%s was busy in %.3f of the cycles, below the %.2f this test needs", busy, busy_part, least);
    if (home.tracker_acks)
      env->fail("%llu completions named a tracker for their CompAck, so the AtomicData bound's condition was not shown", (unsigned long long)home.tracker_acks);
    int longest = 0;
    for (const HomeOp& op : home.ops) {
      long wait = home_wait(op);
      if (!op.done) env->fail("%s of line %011llx did not complete", op.kind, (unsigned long long)op.line);
      if (!op.last_r) env->fail("%s of line %011llx: no memory read of the line was seen", op.kind, (unsigned long long)op.line);
      if (!op.bounded || wait < 0) continue;
      if (op.fewest_free < kFreeVictims)
        env->fail("%s of line %011llx ran with %d free victim entries, below the %d of the bound's condition", op.kind, (unsigned long long)op.line,
                  op.fewest_free, kFreeVictims);
      if (wait > longest) longest = static_cast<int>(wait);
      if (wait > kHomeBound)
        env->fail("%s of line %011llx finished %ld cycles after the last R beat of its memory read, bound %d", op.kind, (unsigned long long)op.line, wait,
                  kHomeBound);
    }
    printf("FIGURE %-22s %d cycles at most from the last R beat, bound %d (make test, test %s)\n", "home operation wait", longest, kHomeBound,
           std::string(busy) == "m_dat" ? "atomic_mdat_busy" : "io_sdat_busy");
    if (home.timeout_seen) env->fail("irq_timeout rose while the data channel was busy");
  });
  auto timeouts = std::make_shared<uint32_t>(0);
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(err_count(slice, kErrTimeout), [=](uint32_t data, bool error, int) {
      *timeouts += error ? 1 : data;
      if (slice == kSlices - 1) {
        printf("COUNT %-14s %u, expected 0\n", "TIMEOUT", *timeouts);
        if (*timeouts) env->fail("%u tracker or line buffer timeouts recorded while the data channel was busy", *timeouts);
      }
    });
}

// m_dat kept busy by reads: each core keeps eight lines of its own in flight,
// reading each from memory again as soon as it has dropped it silently, so
// the slice sends CompData from memory without pause and no request waits
// for a way or sends Evict. In atomic_mdat_busy seven readers hold at most
// 56 requests, fewer than the trackers and line buffers of the slice. In
// atomic_read_storm 28 readers hold 224, so requests also wait for trackers
// and line buffers, and every one of them must still be served before a
// tracker times out.
constexpr int kReadSlice   = 2;
constexpr int kReaderLines = 8;
constexpr int kHomeOps     = 8;
bool          storm        = false;
int           reader_next[kCores] = {};

uint64_t reader_line(int core, int index) {
  int spread = core * kReaderLines + index;
  return make_line(kReadSlice, spread % TB_SF_SETS, static_cast<uint64_t>(40000 + spread / TB_SF_SETS));
}

void reader_refill(Core& core) {
  if (!storm) return;
  int& next = reader_next[core.index];
  for (int index = 0; index < kReaderLines; index++, next++) {
    uint64_t line = reader_line(core.index, index);
    if (next >= kReaderLines) core.program.push_back(flush(line, 2));
    core.program.push_back(make_op(Operation::LoadAhead, line));
  }
}

bool cores_quiet() {
  for (int core = 0; core < 31; core++)
    if (!env->cores[core].program_done() || !env->cores[core].quiet()) return false;
  return true;
}

void end_storm() {
  steps.call([] {
    home.window_end = env->cycle;
    storm           = false;
  });
  steps.until(cores_quiet, 40000, "the end of the traffic");
}

void setup_atomic_mdat_busy(int readers) {
  wait_init();
  start_home(kReadSlice, false);
  steps.call([=] {
    storm = true;
    for (int core = 0; core < readers; core++) {
      reader_next[core]       = 0;
      env->cores[core].refill = reader_refill;
    }
  });
  steps.wait(600);
  steps.call([] { home.window_start = env->cycle; });
  for (int index = 0; index < kHomeOps; index++) {
    home_atomic(30, make_line(kReadSlice, (index * 13 + 5) % TB_SF_SETS, static_cast<uint64_t>(41000 + index)), index);
    home_settle(true);
    home_dma(false, make_line(kReadSlice, (index * 17 + 9) % TB_SF_SETS, static_cast<uint64_t>(42000 + index)), index);
    home_settle(false);
  }
  end_storm();
  check_home("m_dat", 0.9);
}

// s_dat kept busy by SnpRespData and WriteData. Storing cores write new
// lines of a few sets of the slice, so each miss in a full set recalls a
// dirty line, which returns SnpRespData, and the cores write back the lines
// they evict. A recall costs no m_rsp message, so s_dat rather than m_rsp
// limits the traffic. Every message waiting for s_dat holds a victim entry,
// and each request of a storing core can take one more, so a core sends a new
// store only while the entries seen taken at the ports, the requests in
// flight and one store a core leave the five free entries of the bound's
// condition. Memory answers writes after 4 cycles, so an entry is held mostly
// while its message waits for s_dat.
constexpr int kWriteSlice = 5;
constexpr int kStorers    = 12;
constexpr int kHotSets    = 16;
int           storer_next[kCores] = {};

void storer_refill(Core& core) {
  if (!storm) return;
  int taken = static_cast<int>(home.victims.size()) + kStorers;
  for (int storer = 0; storer < kStorers; storer++) taken += env->cores[storer].outstanding_count();
  if (taken > TB_VICTIMS - kFreeVictims) {
    core.program.push_back(make_op(Operation::Wait, 0, 0, 0, 2));
    return;
  }
  int&     next = storer_next[core.index];
  uint64_t line = make_line(kWriteSlice, (next + core.index) % kHotSets, static_cast<uint64_t>(50000 + core.index * 4096 + next));
  core.program.push_back(store(line, 2, value_of(core.index)));
  next++;
}

void setup_io_sdat_busy() {
  wait_init();
  start_home(kWriteSlice, true);
  steps.call([] {
    storm = true;
    for (int core = 0; core < kStorers; core++) {
      storer_next[core]       = 0;
      env->cores[core].refill = storer_refill;
    }
  });
  steps.wait(600);
  steps.call([] { home.window_start = env->cycle; });
  for (int index = 0; index < kHomeOps; index++) {
    home_atomic(30, make_line(kWriteSlice, kHotSets + (index * 13 + 5) % (TB_SF_SETS - kHotSets), static_cast<uint64_t>(47000 + index)), index);
    home_settle(true);
    home_dma(true, make_line(kWriteSlice, kHotSets + (index * 17 + 9) % (TB_SF_SETS - kHotSets), static_cast<uint64_t>(48000 + index)), index);
    home_settle(true);
  }
  end_storm();
  check_home("s_dat", 0.9);
}

void configure_home(Config& config) {
  common_configure(config);
  config.mem_latency   = 40;
  config.mem_jitter    = 0;
  config.write_latency = 20;
  config.cache_lines   = 48;
  config.wb_entries    = 8;
  config.max_cycles    = 100000;
}

void configure_sdat(Config& config) {
  configure_home(config);
  config.write_latency = 4;
  config.cache_lines   = 8;
  config.sb_entries    = 4;
  config.outstanding   = 4;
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
    uint64_t line   = io_line(round % kSlices, 800 + round);
    int      start  = program_signal();
    int      owner  = run_after(0, start, {store(line, 0, value_of(0)), fence()});
    int      reader = run_after(1, start, {pause(190), load(line, 0)});
    auto     write  = std::make_shared<int>(-1);
    steps.then(signalled(last));

    // The owner keeps its store unwritten, and with it the forwarding snoop,
    // until the DMA write has its address handshake. Request gaps would
    // otherwise let the write arrive before the reader's snoop.
    steps.call([=] {
      env->cores[0].stores_held_until = ~0ull;
      env->signals.insert(start);
    });
    steps.until([=] { return env->reference.snoop_outstanding(line); }, 4000, "the forwarding snoop of the owner");
    steps.call([=] {
      DmaBurst burst;
      burst.write      = true;
      burst.id         = 5;
      burst.addr       = (line << 6) + 16;
      burst.len        = 0;
      burst.size       = 4;
      burst.not_before = env->cycle + 10 * round;
      std::array<uint8_t, 32> bytes{};
      for (auto& byte : bytes) byte = static_cast<uint8_t>(env->random.next());
      burst.data.push_back(bytes);
      burst.strb.push_back(0xffff0000u >> 16 << 16);
      *write   = dma.add(burst);
      int read = dma.read(5, line << 6, 1, 5, kBurstIncr);
      dma.bursts[read].after = *write;
    });
    steps.until([=] { return dma.bursts[*write].issued; }, 4000, "the DMA write address");
    steps.call([] { env->cores[0].stores_held_until = 0; });
    wait_dma(40000);
    int check = run_after(2, reader, {make_op(Operation::Await, 0, 0, 0, owner), load(line, 2), load(line, 0)});
    last      = check;
  }
  steps.then(signalled(last));
}

// The owner of a line in O keeps its SnpRespData to a partial DMA write until
// the other holder's copy has been merged and written to memory, so its late
// answer carries the line as it was before the write
void setup_dma_late_owner() {
  uint64_t line  = io_line(2, 830);
  uint64_t other = io_line(3, 831);
  wait_init();
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int owner  = run_after(0, go, {store(line, 0, value_of(0)), fence()});
  int reader = run_after(1, owner, {load(line, 1)});
  steps.then(signalled(reader));

  // Core 0 takes permission for another line and keeps its store unwritten
  steps.call([=] {
    env->cores[0].stores_held_until = ~0ull;
    push_op(0, store(other, 0, value_of(0)));
  });
  steps.until(
      [=] {
        const Core::CacheLine* held = env->cores[0].find_line(other);
        return held && held->data_valid && env->cores[0].holds_unique(other) && env->cores[0].has_store(other);
      },
      5000, "permission for the held store");

  auto writes = std::make_shared<int>(0);
  steps.call([=] {
    *writes = env->backing.writes_of[line];
    int write = dma.write(5, (line << 6) + 16, 0, 4, kBurstIncr);
    int read  = dma.read(5, line << 6, 1, 5, kBurstIncr);
    dma.bursts[read].after = write;
  });
  steps.until([=] { return env->backing.writes_of[line] > *writes; }, 5000, "the memory write of the merged line");
  steps.call([=] {
    if (!env->cores[0].holds(line)) env->fail("core 0 answered the SnpUnique before the merged line was written");
    env->cores[0].stores_held_until = 0;
  });
  wait_dma(20000);
  steps.call([=] { push_op(2, load(line, 2)); });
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
  TestCase meet = scenario("atomic_io_meet", setup_atomic_io_meet, {"AtomicData", "I/O write snoop", "SnpUnique of an atomic or a partial I/O write"});
  meet.configure = [](Config& config) {
    common_configure(config);
    config.hold_prob  = 1.0;
    config.mem_jitter = 0;
  };
  tests.push_back(meet);
  TestCase busy  = scenario("atomic_mdat_busy", [] { setup_atomic_mdat_busy(7); }, {"AtomicData"});
  busy.configure = configure_home;
  tests.push_back(busy);
  busy           = scenario("atomic_read_storm", [] { setup_atomic_mdat_busy(28); }, {"AtomicData"});
  busy.configure = configure_home;
  tests.push_back(busy);
  busy           = scenario("io_sdat_busy", setup_io_sdat_busy, {"AtomicData", "SnpRespData dirty to SnpRecall", "WriteBack on U"});
  busy.configure = configure_sdat;
  tests.push_back(busy);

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
  test = scenario("dma_late_owner", setup_dma_late_owner,
                  {"I/O write snoop", "late SnpRespData to an I/O write snoop", "I/O write observed before its BRESP"});
  test.configure = [](Config& config) {
    common_configure(config);
    config.hold_prob = 1.0;
  };
  tests.push_back(test);
  test = scenario("dma_load", setup_dma_load, {"RetryAck"});
  test.configure = [](Config& config) {
    common_configure(config);
    config.max_cycles = 600000;
  };
  tests.push_back(test);
  recovery_poll::add_tests(tests);
  single_completion::add_tests(tests);
  configure_first::add_tests(tests);
}
