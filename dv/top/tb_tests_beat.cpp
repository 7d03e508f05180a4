// ============================================================================
// tb_tests_beat.cpp
// Poison marked on a single beat
// ============================================================================
#include <cstdio>
#include <map>
#include <tuple>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x50) << 48) | (stamp++ * 0x10001ull); }

uint64_t loaded(int core, int tag) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) return result.value;
  env->fail("core %d has no load tagged %d", core, tag);
  return 0;
}

void expect_load(int core, int tag, uint64_t want, const char* what) {
  steps.call([=] {
    uint64_t value = loaded(core, tag);
    if (value != want) env->fail("%s: core %d read %016llx, expected %016llx", what, core, (unsigned long long)value, (unsigned long long)want);
  });
}

// ----------------------------------------------------------------------------
// Handshakes seen on the ports
// ----------------------------------------------------------------------------
enum EventKind { kRspOut, kDatOut, kSnpOut };

struct Event {
  uint64_t  cycle;
  EventKind kind;
  int       slice;
  int       core;
  int       opcode;
  int       poison;
  uint32_t  targets;
};

std::vector<Event> events;

// CompData is recorded once, at its last beat, with the poison of both beats
std::map<std::tuple<int, int, int>, int> first_beat_poison;

void record_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1))
      events.push_back({env->cycle, kRspOut, slice, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)), static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3)), 0, 0});
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1))
      events.push_back({env->cycle, kSnpOut, slice, static_cast<int>(PORT_GET(m_snp_fwd_core, slice, 5)), static_cast<int>(PORT_GET(m_snp_opcode, slice, 3)), 0,
                        static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32))});
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_opcode, slice, 1)) {
      int  beat   = static_cast<int>(PORT_GET(m_dat_beat, slice, 1));
      int  poison = static_cast<int>(PORT_GET(m_dat_poison, slice, 1));
      int  target = static_cast<int>(PORT_GET(m_dat_tgt, slice, 5));
      auto key    = std::make_tuple(slice, target, static_cast<int>(PORT_GET(m_dat_txn, slice, 8)));
      if (beat == 0) {
        first_beat_poison[key] = poison;
      } else {
        events.push_back({env->cycle, kDatOut, slice, target, kCompData, first_beat_poison[key] | poison << 1, 0});
        first_beat_poison.erase(key);
      }
    }
  }
}

const Event* first(EventKind kind, int slice, int core, int opcode) {
  for (const Event& event : events)
    if (event.kind == kind && event.slice == slice && (core < 0 || event.core == core) && (opcode < 0 || event.opcode == opcode)) return &event;
  return nullptr;
}

int count(EventKind kind, int slice, int core) {
  int found = 0;
  for (const Event& event : events)
    if (event.kind == kind && event.slice == slice && event.core == core) found++;
  return found;
}

// CompData from the home to one core, with its beat mask of poison
void expect_home_data(int slice, int core, int nth, int poison, const char* what) {
  steps.call([=] {
    int seen = 0;
    for (const Event& event : events) {
      if (event.kind != kDatOut || event.slice != slice || event.core != core || seen++ != nth) continue;
      printf("BEAT %-36s CompData to core %d poison mask %d, expected %d\n", what, core, event.poison, poison);
      if (event.poison != poison) env->fail("%s: CompData to core %d poisoned on beat mask %d, expected %d", what, core, event.poison, poison);
      return;
    }
    env->fail("%s: no CompData %d from slice %d to core %d", what, nth, slice, core);
  });
}

// A core's copy: state, poison mask and the words of every clean beat
void expect_copy(int core, uint64_t line, CacheState state, int poison, std::function<LineData()> data, const char* what) {
  steps.call([=] {
    const Core::CacheLine* entry = env->cores[core].find_line(line);
    if (!entry) {
      env->fail("%s: core %d holds no copy of line %011llx", what, core, (unsigned long long)line);
      return;
    }
    printf("BEAT %-36s core %d holds %s, poison mask %d, expected %s and %d\n", what, core, cache_state_name(entry->state), entry->poison,
           cache_state_name(state), poison);
    if (entry->state != state) env->fail("%s: core %d holds line %011llx in %s, expected %s", what, core, (unsigned long long)line, cache_state_name(entry->state), cache_state_name(state));
    if (entry->poison != poison) env->fail("%s: core %d holds line %011llx with poison mask %d, expected %d", what, core, (unsigned long long)line, entry->poison, poison);
    LineData want = data();
    for (int word = 0; word < kWords; word++) {
      if (poison >> (word / 4) & 1) continue;
      if (entry->data[word] != want[word])
        env->fail("%s: core %d word %d of line %011llx is %016llx, expected %016llx", what, core, word, (unsigned long long)line,
                  (unsigned long long)entry->data[word], (unsigned long long)want[word]);
    }
  });
}

void expect_register(uint32_t addr, uint32_t mask, uint32_t want, const char* what) {
  steps.read(addr, [=](uint32_t data, bool error, int) {
    printf("BEAT %-36s register %04x reads %08x under mask %08x, expected %08x\n", what, addr, data & mask, mask, want);
    if (error || (data & mask) != want) env->fail("%s: register %04x reads %08x under mask %08x, expected %08x", what, addr, data & mask, mask, want);
  });
}

// ----------------------------------------------------------------------------
// SLVERR on one beat of a ReadShared, of a ReadUnique after Grant, and a forward
// ----------------------------------------------------------------------------
constexpr int kSharedSlice = 2;
constexpr int kUniqueSlice = 4;
constexpr int kRetries     = 2;
constexpr int kAttempts    = kRetries + 1;

void setup_beat_poison() {
  const int reader = 0, writer = 1, sharer = 2, later = 3;
  uint64_t  shared = make_line(kSharedSlice, 49 % TB_SF_SETS, 4100);
  uint64_t  unique = make_line(kUniqueSlice, 50 % TB_SF_SETS, 4101);
  uint64_t  upper  = value_of(writer);
  uint64_t  lower  = value_of(writer);
  LineData  shared_initial = initial_line(shared);
  LineData  unique_initial = initial_line(unique);
  LineData  unique_written = unique_initial;
  unique_written[6]        = upper;
  unique_written[2]        = lower;

  // Every attempt fails on one beat, so the last one delivers the error
  env->reference.check_retries = true;
  env->backing.transient_errors[shared] = kAttempts;
  env->backing.transient_beats[shared]  = 2;
  env->backing.transient_errors[unique] = kAttempts;
  env->backing.transient_beats[unique]  = 1;
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  steps.write(kRegMemRetry, kRetries);
  steps.expect(kRegMemRetry, 0xf, kRetries, "MEM_RETRY");

  // ReadShared and ReadUnique from memory
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int read  = run_after(reader, go, {load(shared, 1, 10), load(shared, 5, 11)});
  int owned = run_after(writer, go, {store(unique, 6, upper), store(unique, 2, lower), fence()});
  steps.then(signalled(read)).then(signalled(owned));
  steps.call([=] {
    printf("BEAT reads of the two lines %d and %d, expected %d each\n", env->backing.reads_of[shared], env->backing.reads_of[unique], kAttempts);
    if (env->backing.reads_of[shared] != kAttempts || env->backing.reads_of[unique] != kAttempts)
      env->fail("lines read %d and %d times, expected %d each", env->backing.reads_of[shared], env->backing.reads_of[unique], kAttempts);
    const Event* grant = first(kRspOut, kUniqueSlice, writer, kGrant);
    const Event* data  = first(kDatOut, kUniqueSlice, writer, -1);
    if (!grant || !data || grant->cycle >= data->cycle) env->fail("ReadUnique of a line held by no core was not answered Grant, then CompData");
  });
  expect_home_data(kSharedSlice, reader, 0, 2, "ReadShared, SLVERR on beat 1");
  expect_home_data(kUniqueSlice, writer, 0, 1, "ReadUnique after Grant, SLVERR on beat 0");
  expect_load(reader, 10, shared_initial[1], "clean beat of the ReadShared");
  expect_copy(reader, shared, CacheState::E, 2, [=] { return shared_initial; }, "ReadShared copy");
  expect_copy(writer, unique, CacheState::M, 1, [=] { return unique_written; }, "ReadUnique copy after both stores");

  // Forwards of both lines to a third core
  int forwarded = run_after(sharer, owned, {load(unique, 6, 20), load(unique, 4, 21), load(shared, 2, 22)});
  steps.then(signalled(forwarded));
  steps.call([=] {
    const Event* snoop = first(kSnpOut, kUniqueSlice, sharer, kSnpSharedFwd);
    if (!snoop || snoop->targets != 1u << writer) env->fail("ReadShared of the owned line was not sent to its owner as SnpSharedFwd");
    snoop = first(kSnpOut, kSharedSlice, sharer, kSnpSharedFwd);
    if (!snoop || snoop->targets != 1u << reader) env->fail("ReadShared of the exclusive line was not sent to its holder as SnpSharedFwd");
    if (count(kDatOut, kUniqueSlice, sharer) || count(kDatOut, kSharedSlice, sharer)) env->fail("the home sent CompData that a holder had forwarded");
  });
  expect_load(sharer, 20, upper, "store into the clean beat, forwarded");
  expect_load(sharer, 21, unique_initial[4], "clean beat, forwarded");
  expect_load(sharer, 22, shared_initial[2], "clean beat of the shared line, forwarded");
  expect_copy(sharer, unique, CacheState::S, 1, [=] { return unique_written; }, "forwarded copy of the owned line");
  expect_copy(sharer, shared, CacheState::S, 2, [=] { return shared_initial; }, "forwarded copy of the shared line");
  expect_copy(writer, unique, CacheState::O, 1, [=] { return unique_written; }, "owner after SnpSharedFwd");
  expect_copy(reader, shared, CacheState::S, 2, [=] { return shared_initial; }, "holder after SnpSharedFwd");

  // WriteBack of the owned copy carries the mark of beat 0 only
  int written = run_after(writer, forwarded, {flush(unique)});
  steps.then(signalled(written));
  steps.until([=] { return env->backing.writes_of[unique] > 0 && env->memory[kUniqueSlice].idle(); }, 5000, "the memory write of the owned line");
  steps.call([=] {
    int      marks  = env->backing.beats_poisoned(unique);
    LineData stored = env->backing.read(unique);
    printf("BEAT memory write of the owned line, poison mask %d, expected 1\n", marks);
    if (marks != 1) env->fail("WriteBack reached memory with poison mask %d, expected 1", marks);
    for (int word = 4; word < kWords; word++)
      if (stored[word] != unique_written[word]) env->fail("word %d of the written-back line is %016llx, expected %016llx", word, (unsigned long long)stored[word], (unsigned long long)unique_written[word]);
  });

  // A later read from memory finds beat 0 poisoned again
  int dropped = run_after(sharer, written, {flush(unique)});
  int reread  = run_after(later, dropped, {load(unique, 6, 30), load(unique, 7, 31)});
  steps.then(signalled(reread));
  expect_home_data(kUniqueSlice, later, 0, 1, "memory read after the WriteBack");
  expect_load(later, 30, upper, "clean beat read back from memory");
  expect_load(later, 31, unique_initial[7], "clean beat read back from memory");
  expect_copy(later, unique, CacheState::E, 1, [=] { return unique_written; }, "copy read back from memory");

  // Records: SLVERR last, three attempts, from the memory read unit
  uint32_t record = 1u | 4u << 2 | static_cast<uint32_t>(kAttempts << 4 | 2) << 6;
  expect_register(err_count(kSharedSlice, kErrMemRdFail), ~0u, 1, "MEM_RD_FAIL count, shared line");
  expect_register(err_count(kUniqueSlice, kErrMemRdFail), ~0u, 2, "MEM_RD_FAIL count, owned line");
  expect_register(rec_info(kSharedSlice, kErrMemRdFail), 0x3fff, record, "MEM_RD_FAIL record, shared line");
  expect_register(rec_info(kUniqueSlice, kErrMemRdFail), 0x3fff, record | 2u, "MEM_RD_FAIL record and overflow, owned line");
  expect_register(rec_addr_lo(kSharedSlice, kErrMemRdFail), ~0u, static_cast<uint32_t>(shared), "MEM_RD_FAIL address, shared line");
  expect_register(rec_addr_lo(kUniqueSlice, kErrMemRdFail), ~0u, static_cast<uint32_t>(unique), "MEM_RD_FAIL address, owned line");
}

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers) {
  TestCase test{};
  test.name      = name;
  test.configure = [](Config& config) {
    config.max_cycles = 200000;
    config.watchdog   = 30000;
  };
  test.setup = [setup] {
    steps.clear();
    events.clear();
    first_beat_poison.clear();
    env->sample_hook = record_ports;
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] { steps.run(); };
  test.covers     = covers;
  return test;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_beat_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("beat_poison", setup_beat_poison, {"CompData poisoned on one beat", "poisoned CompData after Grant"}));
}
