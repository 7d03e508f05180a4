// ============================================================================
// tb_tests_databuf.cpp
// Data-buffer ECC, syndromes and poison bits
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <tuple>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace single_beat {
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

void add_tests(std::vector<TestCase>& tests) {
  auto setup = [] {
    events.clear();
    first_beat_poison.clear();
    env->sample_hook = record_ports;
    setup_beat_poison();
  };
  tests.push_back(scenario_frame("beat_poison", setup, {"CompData poisoned on one beat", "poisoned CompData after Grant"}, {200000, 30000}));
}

}  // namespace
}  // namespace single_beat

namespace recovery_poll {
namespace {

// ----------------------------------------------------------------------------
// Upset of the stored poison bit of a data-buffer row
// ----------------------------------------------------------------------------
// Codeword bit 64 of a data-buffer word is the poison bit of its row. Three
// rows are upset, each in a slice of its own: a clean line-buffer row, a
// line-buffer row poisoned by a DECERR read, and a victim row of a WriteBack.
constexpr int kPoisonBit = 64;

void setup_poison_bit() {
  int      clean_slice = 3, marked_slice = 4, victim_slice = 6;
  uint64_t clean       = make_line(clean_slice, 33 % TB_SF_SETS, 3200);
  uint64_t marked      = make_line(marked_slice, 34 % TB_SF_SETS, 3201);
  uint64_t victim      = make_line(victim_slice, 35 % TB_SF_SETS, 3202);
  uint64_t written     = value_of(2);
  env->backing.decode_errors.insert(marked);
  wait_init();
  steps.write(kRegInjPos, 1u << 8 | kPoisonBit);

  // Clean row, delivered clean
  steps.write(kRegInjCtrl, inject(1, false, clean_slice));
  int read_clean = program_signal();
  steps.call([=] { env->signals.insert(read_clean); });
  int clean_done = run_after(0, read_clean, {load(clean, 1, 1)});
  steps.then(signalled(clean_done));
  wait_injected("the injection into the clean line-buffer row");
  expect_load(0, 1, initial_line(clean)[1], "line with an upset poison bit");
  steps.call([=] {
    const Core::CacheLine* entry = env->cores[0].find_line(clean);
    if (!entry || entry->poison) env->fail("line %011llx arrived %s after an upset of its row's poison bit", (unsigned long long)clean, entry ? "poisoned" : "absent");
  });
  expect_slice_count(clean_slice, kErrDbCorr, 1, "DB_CORR");
  steps.read(rec_info(clean_slice, kErrDbCorr), [=](uint32_t data, bool, int) {
    int unit = data >> 2 & 15;
    if (!(data & 1) || unit != 2) env->fail("DB_CORR record of slice %d is %08x, expected valid and unit 2", clean_slice, data);
  });
  steps.expect(rec_addr_lo(clean_slice, kErrDbCorr), 0xffffffff, 0, "line-buffer DB_CORR record address");

  // Poisoned row, delivered poisoned
  steps.write(kRegInjCtrl, inject(1, false, marked_slice));
  int read_marked = program_signal();
  steps.call([=] { env->signals.insert(read_marked); });
  int marked_done = run_after(1, read_marked, {load(marked, 2, 2)});
  steps.then(signalled(marked_done));
  wait_injected("the injection into the poisoned line-buffer row");
  steps.call([=] {
    const Core::CacheLine* entry = env->cores[1].find_line(marked);
    if (!entry || !entry->poison) env->fail("line %011llx read with DECERR arrived %s after an upset of its row's poison bit", (unsigned long long)marked, entry ? "unpoisoned" : "absent");
  });
  expect_slice_count(marked_slice, kErrDbCorr, 1, "DB_CORR");
  expect_slice_count(marked_slice, kErrMemRdFail, 1, "MEM_RD_FAIL");

  // Victim row of a WriteBack, written to memory clean
  int owned = run_after(2, marked_done, {store(victim, 3, written), fence()});
  steps.then(signalled(owned));
  steps.write(kRegInjCtrl, inject(2, false, victim_slice));
  int armed = program_signal();
  steps.call([=] { env->signals.insert(armed); });
  int flushed = run_after(2, armed, {write_back(victim)});
  steps.then(signalled(flushed));
  wait_injected("the injection into the victim row");
  int reread = run_after(5, flushed, {make_op(Operation::Wait, 0, 0, 0, 300), load(victim, 3, 3)});
  steps.then(signalled(reread));
  expect_load(5, 3, written, "line written back through a victim row with an upset poison bit");
  steps.call([=] {
    if (env->backing.poisoned.count(victim)) env->fail("line %011llx reached memory poisoned after an upset of its victim row's poison bit", (unsigned long long)victim);
    if (env->backing.read(victim)[3] != written) env->fail("line %011llx reached memory with a wrong word 3", (unsigned long long)victim);
    const Core::CacheLine* entry = env->cores[5].find_line(victim);
    if (!entry || entry->poison) env->fail("line %011llx read back %s", (unsigned long long)victim, entry ? "poisoned" : "absent");
  });
  expect_slice_count(victim_slice, kErrDbCorr, 1, "DB_CORR");
  steps.read(rec_info(victim_slice, kErrDbCorr), [=](uint32_t data, bool, int) {
    int unit = data >> 2 & 15;
    if (!(data & 1) || unit != 3) env->fail("DB_CORR record of slice %d is %08x, expected valid and unit 3", victim_slice, data);
  });
  for (int error : {kErrDbUncorr, kErrSfCorr, kErrSfUncorr})
    for (int slice : {clean_slice, marked_slice, victim_slice}) expect_slice_count(slice, error, 0, error == kErrDbUncorr ? "DB_UNCORR" : (error == kErrSfCorr ? "SF_CORR" : "SF_UNCORR"));
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("dberr_poison_bit_rows", setup_poison_bit, {"poisoned CompData delivered"}));
}

}  // namespace
}  // namespace recovery_poll

namespace single_completion {
namespace {

// ----------------------------------------------------------------------------
// Upset of the stored poison bit of a line buffer word
// ----------------------------------------------------------------------------
// The injection flips bit 64 of word 0, the poison bit, in the first row the
// slice writes to its line buffer. A clean line and a poisoned line are read
// in turn, and each upset must be corrected and counted once. A retried read
// would write the row again and hide the upset, so MEM_RETRY is 0.
constexpr int      kInjectSlice = 5;
constexpr uint32_t kPoisonBit   = 64;

void setup_inject_poison_bit() {
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");

  steps.write(kRegMemRetry, 0);
  for (int pass = 0; pass < 2; pass++) {
    uint64_t line = make_line(kInjectSlice, 210 + pass, 7950);
    if (pass == 1) env->backing.poisoned.insert(line);
    int go   = program_signal();
    int done = run_after(20 + pass, go, {load(line, 1)});
    steps.write(kRegInjPos, kPoisonBit);
    steps.write(kRegInjCtrl, 1u | 1u << 1 | 1u << (8 + kInjectSlice));
    steps.call([=] { env->signals.insert(go); });
    steps.then(signalled(done));
    steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the line was read");
  }
  steps.expect(err_count(kInjectSlice, kErrDbCorr), 0xffffffffu, 2, "DB_CORR after two poison-bit upsets");
  steps.expect(err_count(kInjectSlice, kErrDbUncorr), 0xffffffffu, 0, "DB_UNCORR after two poison-bit upsets");
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("inject_poison_bit", setup_inject_poison_bit, {"poisoned CompData delivered"}, {100000, 30000}));
}

}  // namespace
}  // namespace single_completion

namespace memory_hold {
namespace {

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

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("dberr_syndrome_bits", setup_db_syndrome));
}

}  // namespace
}  // namespace memory_hold

namespace {

// ----------------------------------------------------------------------------
// Where an injection lands
// ----------------------------------------------------------------------------
// An armed injection without REPEAT flips its two bits in the next write of
// its target in each selected slice, counted from the write of INJ_CTRL. The
// traffic sends no far atomic or I/O access and fills no set, and the directed
// atomics and I/O reads go to lines that no core holds, so a line-buffer row
// is written only by an R beat on m_axi and a victim row only by an s_dat
// beat naming a victim entry. Before each arm the test holds the R channel or
// s_dat of every selected slice until its last beat is well past, and checks
// that ARM is still set just before it lets a single beat through. That beat
// is the upset row. Its ARID and beat index name the line-buffer row, and its
// htid, beat index and address name the victim row and its line.
constexpr int kTrafficCores    = 23;
constexpr int kAtomicCore      = 23;
constexpr int kFirstReloadCore = 23;
constexpr int kLinesPerSlice   = 24;
constexpr int kQuiet           = 24;
constexpr int kArmSettle       = 8;
constexpr int kDmaId           = 5;

constexpr int kTargetBuffer = 1;
constexpr int kTargetVictim = 2;

enum Consumer { kCompData, kAtomicData, kIoRead, kWriteBack };

const char* consumer_name(Consumer consumer) {
  static const char* names[] = {"CompData", "AtomicData", "I/O read", "WriteBack"};
  return names[consumer];
}

enum Phase { kPlanned, kHeld, kReady, kReleased, kLanded, kDelivered };

struct Upset {
  int      slice    = 0;
  Consumer consumer = kCompData;
  int      beat     = 0;
  int      word     = 0;
  int      bit      = 0;
  int      offset   = 0;
  uint64_t line     = 0;
  int      index    = -1;
  int      dma      = -1;
  Phase    phase    = kPlanned;
  int      poison   = 0;
  bool     answered = false;
  int      fewest   = 1;
  int      most     = 1;
  uint32_t count    = 0;
};

std::vector<Upset> upsets;
int                active[kSlices];

// ----------------------------------------------------------------------------
// Codeword positions
// ----------------------------------------------------------------------------
// Codeword bits 0 to 64 take the code positions from 3 upward that are not a
// power of two, check bit c sits at 2^c and the parity bit at 0. Two flips
// leave the parity even, so the syndrome is the XOR of their positions.
int code_position(int bit) {
  if (bit == 72) return 0;
  if (bit >= 65) return 1 << (bit - 65);
  int position = 2, count = -1;
  while (count < bit) {
    position++;
    if (position & (position - 1)) count++;
  }
  return position;
}

uint32_t double_syndrome(int bit) { return static_cast<uint32_t>(code_position(bit) ^ code_position(bit + 1)) & 0x7f; }

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------
std::vector<uint64_t> traffic_lines;
bool                  traffic_running = false;
bool                  writeback_mix   = false;
uint64_t              stamp           = 1;

uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xd0) << 48) | (stamp++ * 0x100000001ull); }

void traffic_refill(Core& core) {
  if (!traffic_running) return;
  uint64_t line   = traffic_lines[env->random.range(0, static_cast<int>(traffic_lines.size()) - 1)];
  int      word   = env->random.range(0, kWords - 1);
  int      choice = env->random.range(0, 99);
  // Stores to three lines and then their WriteBacks, so that WriteData
  // reaches every slice often and each core keeps several lines in flight
  if (writeback_mix) {
    if (choice < 20) {
      core.program.push_back(load(line, word));
      return;
    }
    uint64_t written[3];
    for (uint64_t& target : written) {
      target = traffic_lines[env->random.range(0, static_cast<int>(traffic_lines.size()) - 1)];
      core.program.push_back(store(target, env->random.range(0, kWords - 1), value_of(core.index)));
    }
    for (uint64_t target : written) core.program.push_back(flush(target, 1));
  } else {
    if (choice < 35) core.program.push_back(make_op(Operation::LoadAhead, line));
    else if (choice < 60) core.program.push_back(load(line, word));
    else if (choice < 80) core.program.push_back(store(line, word, value_of(core.index)));
    else if (choice < 85) core.program.push_back(fence());
    else core.program.push_back(flush(line, env->random.range(0, 2)));
  }
}

// One line in each of 24 sets of every slice, so no set fills and no recall is sent
void start_traffic(bool writebacks) {
  traffic_lines.clear();
  for (int slice = 0; slice < kSlices; slice++)
    for (int index = 0; index < kLinesPerSlice; index++)
      traffic_lines.push_back(make_line(slice, (index * 19 + 7) % TB_SF_SETS, static_cast<uint64_t>(5600 + index)));
  writeback_mix   = writebacks;
  traffic_running = true;
  for (int core = 0; core < kTrafficCores; core++) env->cores[core].refill = traffic_refill;
}

bool traffic_quiet() {
  for (int core = 0; core < kCores; core++)
    if (core != 31 && (!env->cores[core].program_done() || !env->cores[core].quiet())) return false;
  return true;
}

uint64_t directed_line(int slice, int index) { return make_line(slice, (200 + index * 5) % TB_SF_SETS, static_cast<uint64_t>(5700 + index)); }

Operation atomic_add_at(uint64_t line, int offset, uint64_t operand) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand);
  operation.atop      = 1;
  operation.atsize    = 1;
  operation.offset    = offset;
  return operation;
}

// ----------------------------------------------------------------------------
// Handshakes seen on the ports
// ----------------------------------------------------------------------------
struct Read {
  int      id    = 0;
  uint64_t line  = 0;
  int      beats = 0;
};

std::vector<Read> reads[kSlices];
uint64_t          last_r[kSlices];
uint64_t          last_dat[kSlices];
bool              mid_message[kSlices];
bool              mid_victim[kSlices];

Read* read_of(int slice, int id) {
  for (Read& read : reads[slice])
    if (read.id == id) return &read;
  return nullptr;
}

void land_buffer(Upset& upset, int id, int beat) {
  if (id != upset.index || beat != upset.beat) {
    env->fail("slice %d: first R beat after the release is ARID %d beat %d, the test let through ARID %d beat %d", upset.slice, id, beat, upset.index,
              upset.beat);
    return;
  }
  upset.phase = kLanded;
  env->memory[upset.slice].r_only = -1;
}

void land_victim(Upset& upset, int htid, int beat, int opcode, bool dirty, uint64_t line) {
  bool victim_row = htid_class(htid) == kHtidVictim && (opcode == kWriteData || dirty);
  if (!victim_row || beat != upset.beat) {
    env->fail("slice %d: first s_dat beat after the release is opcode %d htid %02x beat %d, expected beat %d of a victim write", upset.slice, opcode,
              htid, beat, upset.beat);
    return;
  }
  upset.index = htid_index(htid);
  upset.line  = line;
  upset.phase = kLanded;
  env->reference.upset_write(line, 1 << beat);
}

void watch_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    Upset*  upset  = active[slice] >= 0 ? &upsets[active[slice]] : nullptr;
    Memory& memory = env->memory[slice];

    // Memory reads and their beats
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1)) {
      Read read;
      read.id   = static_cast<int>(PORT_GET(m_axi_arid, slice, 7));
      read.line = PORT_GET(m_axi_araddr, slice, 48) >> 6;
      if (Read* again = read_of(slice, read.id)) *again = read;
      else reads[slice].push_back(read);
    }
    if (PORT_GET(m_axi_rvalid, slice, 1) && PORT_GET(m_axi_rready, slice, 1)) {
      int   id   = static_cast<int>(PORT_GET(m_axi_rid, slice, 7));
      Read* read = read_of(slice, id);
      int   beat = read ? read->beats % 2 : 0;
      last_r[slice] = env->cycle;
      if (read) read->beats++;
      if (upset && upset->phase == kReleased && upset->consumer != kWriteBack) land_buffer(*upset, id, beat);
      if (upset && upset->phase == kHeld && upset->consumer != kWriteBack && id == upset->index && beat == 0 && upset->beat == 1)
        memory.r_held = true;
      if (read && read->beats >= 2)
        for (size_t i = 0; i < reads[slice].size(); i++)
          if (reads[slice][i].id == id) {
            reads[slice].erase(reads[slice].begin() + static_cast<long>(i));
            break;
          }
    }

    // Data beats into the slice
    if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1)) {
      int      htid   = static_cast<int>(PORT_GET(s_dat_htid, slice, kHtidBits));
      int      beat   = static_cast<int>(PORT_GET(s_dat_beat, slice, 1));
      int      opcode = static_cast<int>(PORT_GET(s_dat_opcode, slice, 1));
      bool     dirty  = PORT_GET(s_dat_dirty, slice, 1);
      uint64_t line   = PORT_GET(s_dat_addr, slice, 48) >> 6;
      last_dat[slice]    = env->cycle;
      mid_message[slice] = beat == 0;
      mid_victim[slice]  = beat == 0 && htid_class(htid) == kHtidVictim && (opcode == kWriteData || dirty);
      if (upset && upset->consumer == kWriteBack) {
        if (upset->phase == kReleased) land_victim(*upset, htid, beat, opcode, dirty, line);
        else if (upset->phase == kHeld && (upset->beat == 1 ? mid_victim[slice] : !mid_message[slice])) env->crossbar.dat_held[slice] = true;
      }
    }

    // Data beats out of the slice
    if (upset && upset->phase == kLanded && PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1)) {
      int  opcode = static_cast<int>(PORT_GET(m_dat_opcode, slice, 1));
      int  htid   = static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits));
      int  beat   = static_cast<int>(PORT_GET(m_dat_beat, slice, 1));
      bool poison = PORT_GET(m_dat_poison, slice, 1);
      int  target = static_cast<int>(PORT_GET(m_dat_tgt, slice, 5));
      if (upset->consumer == kCompData && opcode == kCompData && htid == (kHtidBuffer << kHtidIndexBits | upset->index)) {
        upset->poison |= poison << beat;
        if (beat == 1) upset->phase = kDelivered;
      }
      if (upset->consumer == kAtomicData && opcode == kAtomicData && target == kAtomicCore) {
        upset->poison   = poison;
        upset->answered = true;
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Preparation and delivery, once a cycle
// ----------------------------------------------------------------------------
// A CompData target is the oldest read of the slice that has no beat yet. A
// target on beat 1 first lets beat 0 of its read through alone.
void prepare_buffer(Upset& upset) {
  Memory& memory = env->memory[upset.slice];
  if (upset.index < 0) {
    for (const Read& read : reads[upset.slice]) {
      bool fits = upset.consumer == kCompData ? read.beats == 0 && !env->backing.poisoned.count(read.line) : read.line == upset.line;
      if (!fits) continue;
      upset.index = read.id;
      upset.line  = read.line;
      break;
    }
    if (upset.index < 0) return;
    if (upset.beat == 1) {
      memory.r_only = upset.index;
      memory.r_held = false;
    }
  }
  Read* read = read_of(upset.slice, upset.index);
  if (!read || read->beats != upset.beat || !memory.r_held || env->cycle < last_r[upset.slice] + kQuiet) return;
  upset.phase = kReady;
}

void prepare_victim(Upset& upset) {
  int   slice = upset.slice;
  bool& held  = env->crossbar.dat_held[slice];
  bool  fits  = upset.beat == 1 ? mid_victim[slice] : !mid_message[slice];
  if (!fits) {
    held = false;
    return;
  }
  if (held && env->cycle >= last_dat[slice] + kQuiet) upset.phase = kReady;
}

void deliver(Upset& upset) {
  switch (upset.consumer) {
    case kCompData:
      break;
    case kAtomicData:
      if (upset.answered && !env->reference.write_upset_pending(upset.line) && env->backing.beats_poisoned(upset.line) == (1 << upset.beat))
        upset.phase = kDelivered;
      break;
    case kIoRead: {
      const DmaBurst& burst = dma.bursts[upset.dma];
      if (!burst.done) break;
      upset.poison = 0;
      for (size_t beat = 0; beat < burst.read_resp.size() && beat < 2; beat++) upset.poison |= (burst.read_resp[beat] == 2) << beat;
      upset.phase = kDelivered;
      break;
    }
    case kWriteBack:
      if (env->reference.write_upset_pending(upset.line) || !(env->backing.beats_poisoned(upset.line) >> upset.beat & 1)) break;
      upset.poison = env->backing.beats_poisoned(upset.line);
      upset.phase  = kDelivered;
      break;
  }
}

void run_upsets() {
  for (int slice = 0; slice < kSlices; slice++) {
    if (active[slice] < 0) continue;
    Upset& upset = upsets[active[slice]];
    if (upset.phase == kHeld) {
      if (upset.consumer == kWriteBack) prepare_victim(upset);
      else prepare_buffer(upset);
    } else if (upset.phase == kLanded) {
      deliver(upset);
    }
  }
}

// ----------------------------------------------------------------------------
// Rounds
// ----------------------------------------------------------------------------
bool all_in(const std::vector<int>& round, Phase phase) {
  for (int index : round)
    if (upsets[index].phase < phase) return false;
  return true;
}

// Directed accesses start while the R channel is held, so their reads queue
void begin(int index) {
  Upset& upset        = upsets[index];
  active[upset.slice] = index;
  upset.phase         = kHeld;
  if (upset.consumer == kWriteBack) {
    env->crossbar.dat_held[upset.slice] = true;
    return;
  }
  env->memory[upset.slice].r_held = true;
  if (upset.consumer == kAtomicData) {
    push_op(kAtomicCore, atomic_add_at(upset.line, upset.offset, 0x1111));
    upset.fewest = 1;
    upset.most   = 2;
  }
  if (upset.consumer == kIoRead) upset.dma = dma.read(kDmaId, upset.line << 6, 1, 5, kBurstIncr);
}

void release(int index) {
  Upset& upset = upsets[index];
  upset.phase  = kReleased;
  if (upset.consumer == kWriteBack) {
    env->crossbar.dat_held[upset.slice] = false;
    return;
  }
  Memory& memory = env->memory[upset.slice];
  env->reference.upset_buffer(upset.slice, upset.index, 1 << upset.beat);
  memory.r_only = upset.index;
  memory.r_held = false;
}

void check_delivery(const Upset& upset) {
  int  mask    = 1 << upset.beat;
  int  operand = upset.offset / 32;
  bool good    = true;
  switch (upset.consumer) {
    case kCompData:
    case kWriteBack: good = (upset.poison & mask) != 0; break;
    case kAtomicData: good = upset.poison == (operand == upset.beat); break;
    case kIoRead: good = upset.poison == mask; break;
  }
  printf("UPSET cycle %llu slice %d %-10s %s %2d beat %d word %d bits %d,%d line %011llx: poison seen %d\n", (unsigned long long)env->cycle,
         upset.slice, consumer_name(upset.consumer), upset.consumer == kWriteBack ? "victim entry" : "line buffer ", upset.index, upset.beat,
         upset.word, upset.bit, upset.bit + 1, (unsigned long long)upset.line, upset.poison);
  if (!good) env->fail("slice %d: %s from an uncorrectable row of beat %d shows poison mask %d", upset.slice, consumer_name(upset.consumer), upset.beat, upset.poison);
}

// The record holds the first error since reset. A line-buffer record names
// the buffer and no line, a victim record the entry and its line.
void check_record(int index) {
  int slice = upsets[index].slice;
  steps.read(err_count(slice, kErrDbUncorr), [=](uint32_t data, bool failed, int) {
    Upset& upset = upsets[index];
    upset.count  = data;
    printf("COUNT DB_UNCORR slice %d %u, expected %d to %d\n", slice, data, upset.fewest, upset.most);
    if (failed || static_cast<int>(data) < upset.fewest || static_cast<int>(data) > upset.most)
      env->fail("DB_UNCORR count of slice %d is %u after one upset row read by %s, expected %d to %d", slice, data, consumer_name(upset.consumer),
                upset.fewest, upset.most);
  });
  steps.read(rec_info(slice, kErrDbUncorr), [=](uint32_t data, bool failed, int) {
    const Upset& upset    = upsets[index];
    bool         buffer   = upset.consumer != kWriteBack;
    uint32_t     htid     = static_cast<uint32_t>((buffer ? kHtidBuffer : kHtidVictim) << kHtidIndexBits | upset.index);
    uint32_t     want     = 1u | (upset.count > 1 ? 2u : 0u) | (buffer ? 2u : 3u) << 2 | double_syndrome(upset.bit) << 6 | htid << 14 |
                        static_cast<uint32_t>(upset.word) << 22 | static_cast<uint32_t>(upset.beat) << 26 | 1u << 27;
    printf("RECORD DB_UNCORR slice %d REC_INFO %08x, expected %08x\n", slice, data, want);
    if (failed || data != want)
      env->fail("DB_UNCORR record of slice %d is %08x (unit %u syndrome %02x htid %02x word %u beat %u), expected %08x", slice, data, data >> 2 & 15,
                data >> 6 & 255, data >> 14 & 255, data >> 22 & 15, data >> 26 & 1, want);
  });
  steps.read(rec_addr_lo(slice, kErrDbUncorr), [=](uint32_t data, bool, int) {
    const Upset& upset = upsets[index];
    uint32_t     want  = upset.consumer == kWriteBack ? static_cast<uint32_t>(upset.line) : 0;
    if (data != want) env->fail("DB_UNCORR record of slice %d: address low %08x, expected %08x", slice, data, want);
  });
  steps.read(rec_addr_hi(slice, kErrDbUncorr), [=](uint32_t data, bool, int) {
    const Upset& upset = upsets[index];
    uint32_t     want  = upset.consumer == kWriteBack ? static_cast<uint32_t>(upset.line >> 32) : 0;
    if (data != want) env->fail("DB_UNCORR record of slice %d: address high %08x, expected %08x", slice, data, want);
  });
}

void run_round(const std::vector<int>& round, int target, bool last) {
  const Upset& first  = upsets[round.front()];
  uint32_t     slices = 0;
  for (int index : round) slices |= 1u << upsets[index].slice;

  steps.write(kRegInjPos, static_cast<uint32_t>(first.word) << 8 | static_cast<uint32_t>(first.bit));
  steps.call([=] {
    for (int index : round) begin(index);
  });
  steps.until([=] { return all_in(round, kReady); }, 4000, "every selected slice quiet with its row chosen");

  // The traffic stops as soon as the last round no longer needs it, so that
  // it drains while the records are read. Victim rows wait for its WriteData.
  steps.call([=] {
    printf("ROUND slices %02x target %d ready at cycle %llu\n", slices, target, (unsigned long long)env->cycle);
    if (last && target == kTargetBuffer) traffic_running = false;
  });

  // Armed while every selected slice is held, then one beat each
  steps.write(kRegInjCtrl, 1u | static_cast<uint32_t>(target) << 1 | 1u << 3 | slices << 8);
  steps.wait(kArmSettle);
  steps.expect(kRegInjCtrl, 1, 1, "INJ_CTRL.ARM while every selected slice is held");
  steps.call([=] {
    for (int index : round) release(index);
  });
  steps.until([=] { return all_in(round, kLanded); }, 4000, "the released beat of every selected slice");
  steps.call([=] {
    printf("ROUND slices %02x landed at cycle %llu\n", slices, (unsigned long long)env->cycle);
    if (last) traffic_running = false;
  });
  wait_injected("INJ_CTRL.ARM cleared by the block", 4000);
  steps.until([=] { return all_in(round, kDelivered); }, 6000, "every upset row at its consumer");
  steps.call([=] { printf("ROUND slices %02x delivered at cycle %llu\n", slices, (unsigned long long)env->cycle); });
  steps.wait(16);
  for (int index : round) {
    steps.call([=] {
      check_delivery(upsets[index]);
      active[upsets[index].slice] = -1;
    });
    check_record(index);
  }
}

// ----------------------------------------------------------------------------
// End of test
// ----------------------------------------------------------------------------
void sum_counts(int error, std::function<void(uint32_t)> done) {
  auto sum = std::make_shared<uint32_t>(0);
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(err_count(slice, error), [=](uint32_t data, bool, int) {
      *sum += data;
      if (slice == kSlices - 1) done(*sum);
    });
}

// MEM_RD_FAIL is compared once the traffic has drained, because reads of the
// lines written back poisoned go on until then
void finish(bool memory_errors) {
  if (memory_errors) steps.until(traffic_quiet, 20000, "the end of the random traffic");
  sum_counts(kErrDbUncorr, [](uint32_t total) {
    uint32_t want = 0;
    for (const Upset& upset : upsets) want += upset.count;
    printf("COUNT DB_UNCORR all slices %u, read %u after the rounds\n", total, want);
    if (total != want) env->fail("DB_UNCORR counts sum to %u at the end and to %u after the rounds", total, want);
  });
  sum_counts(kErrDbCorr, [](uint32_t total) {
    if (total) env->fail("DB_CORR count %u, and only double-bit errors were injected", total);
  });
  if (memory_errors)
    sum_counts(kErrMemRdFail, [](uint32_t total) {
      printf("COUNT MEM_RD_FAIL all slices %u, expected %d\n", total, env->reference.expected_read_failures);
      if (static_cast<int>(total) != env->reference.expected_read_failures)
        env->fail("MEM_RD_FAIL count %u, expected %d", total, env->reference.expected_read_failures);
    });
  steps.expect(kRegIrqRaw, 1u << kErrDbUncorr, 1u << kErrDbUncorr, "IRQ_RAW.DB_UNCORR");
  steps.call([] {
    if (!env->top->irq_error) env->fail("irq_error low with DB_UNCORR recorded and enabled at reset");
  });
}

void start(std::vector<Upset> plan, bool writebacks) {
  upsets = std::move(plan);
  for (int slice = 0; slice < kSlices; slice++) {
    active[slice]      = -1;
    reads[slice].clear();
    last_r[slice]      = 0;
    last_dat[slice]    = 0;
    mid_message[slice] = false;
    mid_victim[slice]  = false;
  }
  env->sample_hook = watch_ports;
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  steps.call([=] { start_traffic(writebacks); });
  steps.wait(200);
}

Upset planned(int slice, Consumer consumer, int beat, int word, int bit) {
  Upset upset;
  upset.slice    = slice;
  upset.consumer = consumer;
  upset.beat     = beat;
  upset.word     = word;
  upset.bit      = bit;
  return upset;
}

Upset planned_atomic(int slice, int beat, int offset, int word, int bit, int tag) {
  Upset upset  = planned(slice, kAtomicData, beat, word, bit);
  upset.offset = offset;
  upset.line   = directed_line(slice, tag);
  return upset;
}

Upset planned_dma(int slice, int beat, int word, int bit, int tag) {
  Upset upset = planned(slice, kIoRead, beat, word, bit);
  upset.line  = directed_line(slice, tag);
  return upset;
}

// ----------------------------------------------------------------------------
// Line-buffer rows
// ----------------------------------------------------------------------------
// Two rounds of four slices. In each slice one row is upset, read out by a
// CompData of the traffic, by a far atomic on a line no core holds or by a
// one-line I/O read. The atomic's operand is in beat 1 in the first round
// and in beat 0 in the second, so one AtomicData is poisoned and one is not,
// and both lines must reach memory with beat 1 poisoned. The atomic's row
// may be read once for the operation and again for its copy into the victim
// entry, so its count may be one or two.
void setup_buffer() {
  start({planned(0, kCompData, 0, 1, 10), planned(3, kCompData, 1, 1, 10), planned_atomic(5, 1, 40, 1, 10, 0), planned_dma(6, 0, 1, 10, 1),
         planned(1, kCompData, 1, 3, 63), planned_atomic(2, 1, 8, 3, 63, 2), planned_dma(4, 1, 3, 63, 3), planned(7, kCompData, 0, 3, 63)},
        false);
  run_round({0, 1, 2, 3}, kTargetBuffer, false);
  run_round({4, 5, 6, 7}, kTargetBuffer, true);
  finish(false);
}

// ----------------------------------------------------------------------------
// Victim rows
// ----------------------------------------------------------------------------
// Two rounds of four slices under a WriteBack-heavy mix. Each upset row is a
// WriteData beat, which must reach memory poisoned. The line then reads back
// from memory with SLVERR on that beat, so a reload by a core outside the
// traffic is delivered poisoned and counted as MEM_RD_FAIL.
void setup_victim() {
  start({planned(0, kWriteBack, 0, 0, 0), planned(2, kWriteBack, 1, 0, 0), planned(5, kWriteBack, 0, 0, 0), planned(7, kWriteBack, 1, 0, 0),
         planned(1, kWriteBack, 1, 2, 70), planned(3, kWriteBack, 0, 2, 70), planned(4, kWriteBack, 1, 2, 70), planned(6, kWriteBack, 0, 2, 70)},
        true);
  run_round({0, 1, 2, 3}, kTargetVictim, false);
  run_round({4, 5, 6, 7}, kTargetVictim, true);
  steps.call([] {
    for (size_t index = 0; index < upsets.size(); index++)
      push_op(kFirstReloadCore + static_cast<int>(index), load(upsets[index].line, upsets[index].beat * 4 + upsets[index].word));
  });
  finish(true);
}

TestCase scenario(const char* name, std::function<void()> setup) {
  return scenario_frame(name, setup, {"DB_UNCORR counted"}, {40000, 10000}, nullptr, run_upsets, HookOrder::kBeforeSteps);
}

}  // namespace

namespace row_readers {
namespace {

// ----------------------------------------------------------------------------
// Upsets read out by memory writes and home operations
// ----------------------------------------------------------------------------
// Each pass upsets one row in a quiet slice of its own, so the next write of
// the target in that slice is the row the pass names. A line-buffer row is
// chosen by holding the R channel, and a victim row filled from s_dat by
// holding s_dat, until the beats before it are in. A victim row that a home
// operation copies from its line buffer cannot be held apart, so beat 1 of
// such a copy is upset with REPEAT and an interval of two, and the injection
// is disarmed once the line is written.
constexpr int kTargetBuffer = 1;
constexpr int kTargetVictim = 2;
constexpr int kOwner        = 0;
constexpr int kRequester    = 1;
constexpr int kQuiet        = 40;
constexpr int kArmSettle    = 8;
constexpr int kWays         = 12;
constexpr int kDmaId        = 9;

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x60) << 48) | (stamp++ * 0x100000001ull); }

enum Hold { kHoldNone, kHoldR, kHoldDat };
enum Gate { kOpen, kAfterFirst, kShut };

struct RowUpset {
  const char* reader     = "";
  int         slice      = 0;
  int         target     = kTargetVictim;
  bool        double_bit = false;
  int         beat       = 0;
  int         word       = 0;
  int         bit        = 0;
  Hold        hold       = kHoldNone;
  int         fewest     = 1;
  int         most       = 1;
  uint64_t    line       = 0;
  LineData    want{};
  int         marks      = 0;
  int         entry      = -1;
  uint32_t    count      = 0;
  bool        io_write   = false;
  int         writes     = 1;
};

// ----------------------------------------------------------------------------
// Handshakes seen on the ports
// ----------------------------------------------------------------------------
struct Recall {
  int      slice;
  uint64_t line;
  int      htid;
};

std::map<std::pair<int, uint64_t>, int> write_ids;
std::map<std::pair<int, uint64_t>, int> read_ids;
std::vector<Recall>                     recalls;
int                                     atomic_poison[kSlices];
bool                                    atomic_seen[kSlices];
Gate                                    gates[kSlices];
Hold                                    gate_hold[kSlices];

void shut(int slice, bool closed) {
  if (gate_hold[slice] == kHoldR) env->memory[slice].r_held = closed;
  if (gate_hold[slice] == kHoldDat) env->crossbar.dat_held[slice] = closed;
  gates[slice] = closed ? kShut : kOpen;
}

void watch_readers() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_axi_awvalid, slice, 1) && PORT_GET(m_axi_awready, slice, 1))
      write_ids[{slice, PORT_GET(m_axi_awaddr, slice, 48) >> 6}] = static_cast<int>(PORT_GET(m_axi_awid, slice, 7));
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
      read_ids[{slice, PORT_GET(m_axi_araddr, slice, 48) >> 6}] = static_cast<int>(PORT_GET(m_axi_arid, slice, 7));
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1) && PORT_GET(m_snp_opcode, slice, 3) == kSnpRecall)
      recalls.push_back({slice, PORT_GET(m_snp_addr, slice, 48) >> 6, static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits))});
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && PORT_GET(m_dat_opcode, slice, 1) == 1) {
      atomic_seen[slice]   = true;
      atomic_poison[slice] = static_cast<int>(PORT_GET(m_dat_poison, slice, 1));
    }

    // Beat 0 of the held message goes through, and the channel shuts behind it
    if (gates[slice] != kAfterFirst) continue;
    bool r_first   = gate_hold[slice] == kHoldR && PORT_GET(m_axi_rvalid, slice, 1) && PORT_GET(m_axi_rready, slice, 1) &&
                   !PORT_GET(m_axi_rlast, slice, 1);
    bool dat_first = gate_hold[slice] == kHoldDat && PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) &&
                     PORT_GET(s_dat_beat, slice, 1) == 0;
    if (r_first || dat_first) shut(slice, true);
  }
}

// ----------------------------------------------------------------------------
// Arming
// ----------------------------------------------------------------------------
uint32_t arm_value(const RowUpset& upset, bool repeat) {
  return 1u | static_cast<uint32_t>(upset.target) << 1 | (upset.double_bit ? 1u << 3 : 0u) | (repeat ? 1u << 4 : 0u) | (1u << upset.slice) << 8;
}

// Held passes shut their channel before the stimulus starts and arm later
void prepare(std::shared_ptr<RowUpset> upset) {
  steps.write(kRegInjPos, static_cast<uint32_t>(upset->word) << 8 | static_cast<uint32_t>(upset->bit));
  steps.call([=] {
    gate_hold[upset->slice] = upset->hold;
    if (upset->hold == kHoldNone) return;
    if (upset->beat == 0) shut(upset->slice, true);
    else gates[upset->slice] = kAfterFirst;
  });
  if (upset->hold != kHoldNone) return;
  bool repeat = upset->beat == 1;
  if (repeat) steps.write(kRegInjInterval, 2);
  steps.write(kRegInjCtrl, arm_value(*upset, repeat));
}

// Once the held row is next, ARM must survive a quiet spell before the release
void release(std::shared_ptr<RowUpset> upset, std::function<bool()> pending) {
  if (upset->hold == kHoldNone) return;
  steps.until([=] { return gates[upset->slice] == kShut && pending(); }, 6000, std::string(upset->reader) + ": the held beat next in its channel");
  steps.wait(kQuiet);
  steps.write(kRegInjCtrl, arm_value(*upset, false));
  steps.wait(kArmSettle);
  steps.expect(kRegInjCtrl, 1, 1, std::string(upset->reader) + ": INJ_CTRL.ARM while the slice is held");
  steps.call([=] { shut(upset->slice, false); });
}

void disarm(std::shared_ptr<RowUpset> upset) {
  if (upset->hold == kHoldNone && upset->beat == 1) {
    steps.write(kRegInjCtrl, 0);
    steps.write(kRegInjInterval, 0x3e8);
  } else {
    steps.read(kRegInjCtrl, [=](uint32_t data, bool failed, int) {
      if (failed || (data & 1)) env->flag("%s: INJ_CTRL.ARM still set after the upset row was written", upset->reader);
    });
    steps.write(kRegInjCtrl, 0);
  }
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void wait_written(std::shared_ptr<RowUpset> upset) {
  steps.until(
      [=] {
        return upset->line && env->backing.writes_of[upset->line] >= upset->writes && env->memory[upset->slice].idle() &&
               write_ids.count({upset->slice, upset->line});
      },
      8000, std::string(upset->reader) + ": the memory write of the upset line");
}

// The memory image: every clean beat as expected, the marks exactly as expected
void check_memory(std::shared_ptr<RowUpset> upset) {
  steps.call([=] {
    int      writes = env->backing.writes_of[upset->line];
    int      marks  = env->backing.beats_poisoned(upset->line);
    LineData stored = env->backing.read(upset->line);
    printf("UPSET %-24s slice %d %s beat %d word %d bit %d line %011llx: %d writes, poison mask %d, expected %d and %d\n", upset->reader,
           upset->slice, upset->double_bit ? "double" : "single", upset->beat, upset->word, upset->bit, (unsigned long long)upset->line, writes,
           marks, upset->writes, upset->marks);
    if (writes != upset->writes)
      env->flag("%s: line %011llx written %d times, expected %d", upset->reader, (unsigned long long)upset->line, writes, upset->writes);
    if (marks != upset->marks)
      env->flag("%s: line %011llx reached memory with poison mask %d, expected %d", upset->reader, (unsigned long long)upset->line, marks, upset->marks);
    for (int word = 0; word < kWords; word++) {
      if (upset->marks >> (word / 4) & 1) continue;
      if (stored[word] != upset->want[word])
        env->flag("%s: word %d of line %011llx is %016llx in memory, expected %016llx", upset->reader, word, (unsigned long long)upset->line,
                  (unsigned long long)stored[word], (unsigned long long)upset->want[word]);
    }
  });
}

// A line that no memory read brought in names no line buffer at the ports,
// so the index is left out of the compare
constexpr uint32_t kHtidIndexField = 63u << 14;

uint32_t expected_record(const RowUpset& upset) {
  uint32_t syndrome = upset.double_bit ? double_syndrome(upset.bit) : 0x80u | static_cast<uint32_t>(code_position(upset.bit));
  uint32_t kind     = upset.target == kTargetBuffer ? kHtidBuffer : kHtidVictim;
  uint32_t htid     = kind << kHtidIndexBits | static_cast<uint32_t>(upset.entry < 0 ? 0 : upset.entry);
  uint32_t unit     = upset.target == kTargetBuffer ? 2u : 3u;
  return 1u | (upset.count > 1 ? 2u : 0u) | unit << 2 | syndrome << 6 | htid << 14 | static_cast<uint32_t>(upset.word) << 22 |
         static_cast<uint32_t>(upset.beat) << 26 | 1u << 27;
}

// Count and record of the class the upset belongs to, and no count of the other
void check_record(std::shared_ptr<RowUpset> upset) {
  int         error = upset->double_bit ? kErrDbUncorr : kErrDbCorr;
  int         other = upset->double_bit ? kErrDbCorr : kErrDbUncorr;
  const char* name  = upset->double_bit ? "DB_UNCORR" : "DB_CORR";
  steps.read(err_count(upset->slice, error), [=](uint32_t data, bool failed, int) {
    upset->count = data;
    printf("COUNT %-9s slice %d %u, expected %d to %d\n", name, upset->slice, data, upset->fewest, upset->most);
    if (failed || static_cast<int>(data) < upset->fewest || static_cast<int>(data) > upset->most)
      env->flag("%s: %s count of slice %d is %u, expected %d to %d", upset->reader, name, upset->slice, data, upset->fewest, upset->most);
  });
  steps.read(err_count(upset->slice, other), [=](uint32_t data, bool failed, int) {
    if (failed || data) env->flag("%s: %s count of slice %d is %u, expected 0", upset->reader, upset->double_bit ? "DB_CORR" : "DB_UNCORR", upset->slice, data);
  });
  steps.read(rec_info(upset->slice, error), [=](uint32_t data, bool failed, int) {
    if (!upset->count) return;
    uint32_t want = expected_record(*upset);
    uint32_t mask = upset->entry < 0 ? ~kHtidIndexField : ~0u;
    printf("RECORD %-9s slice %d REC_INFO %08x, expected %08x under mask %08x\n", name, upset->slice, data, want, mask);
    if (failed || (data & mask) != want)
      env->flag("%s: %s record of slice %d is %08x (unit %u syndrome %02x htid %02x word %u beat %u), expected %08x", upset->reader, name, upset->slice,
                data, data >> 2 & 15, data >> 6 & 255, data >> 14 & 255, data >> 22 & 15, data >> 26 & 1, want);
  });
  steps.read(rec_addr_lo(upset->slice, error), [=](uint32_t data, bool, int) {
    uint32_t want = upset->target == kTargetVictim ? static_cast<uint32_t>(upset->line) : 0;
    if (upset->count && data != want) env->flag("%s: %s record address low %08x, expected %08x", upset->reader, name, data, want);
  });
  steps.read(rec_addr_hi(upset->slice, error), [=](uint32_t data, bool, int) {
    uint32_t want = upset->target == kTargetVictim ? static_cast<uint32_t>(upset->line >> 32) : 0;
    if (upset->count && data != want) env->flag("%s: %s record address high %08x, expected %08x", upset->reader, name, data, want);
  });
}

// Victim entries are named by their AWID, line buffers by their ARID
void name_entry(std::shared_ptr<RowUpset> upset) {
  steps.call([=] {
    if (upset->target == kTargetVictim) {
      int id = write_ids[{upset->slice, upset->line}];
      if (!(id >> 6 & 1)) env->flag("%s: AWID %02x of the write has bit 6 clear", upset->reader, id);
      upset->entry = id & 63;
    } else {
      auto read    = read_ids.find({upset->slice, upset->line});
      upset->entry = read == read_ids.end() ? -1 : read->second;
    }
  });
}

// The reference model takes an I/O write's merged line as it comes, so the
// beats an upset poisons are marked in its shadow once they are written
void check_pass(std::shared_ptr<RowUpset> upset, const char* cover) {
  wait_written(upset);
  steps.call([=] {
    if (upset->io_write) env->reference.shadow_of(upset->line).mark(upset->marks);
  });
  disarm(upset);
  name_entry(upset);
  check_memory(upset);
  check_record(upset);
  steps.call([=] { env->cover(cover); });
}

// Only DB_UNCORR is enabled at reset, so corrected rows leave irq_error low
void check_interrupt(bool uncorrectable, bool other_errors) {
  uint32_t want = uncorrectable ? 0xcu : 0x4u;
  steps.expect(kRegIrqRaw, 0xc, want, uncorrectable ? "IRQ_RAW.DB_CORR and DB_UNCORR after both passes" : "IRQ_RAW.DB_CORR alone after the corrected pass");
  steps.call([=] {
    bool high = env->top->irq_error;
    printf("IRQ irq_error %d after the %s pass\n", high, uncorrectable ? "uncorrectable" : "corrected");
    if (uncorrectable && !high) env->flag("irq_error low with DB_UNCORR counted and enabled at reset");
    if (!uncorrectable && !other_errors && high) env->flag("irq_error high with only DB_CORR counted, which is disabled at reset");
  });
}

void start() {
  write_ids.clear();
  read_ids.clear();
  recalls.clear();
  for (int slice = 0; slice < kSlices; slice++) {
    atomic_poison[slice] = 0;
    atomic_seen[slice]   = false;
    gates[slice]         = kOpen;
    gate_hold[slice]     = kHoldNone;
  }
  env->sample_hook = watch_readers;
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
}

std::shared_ptr<RowUpset> planned(const char* reader, int slice, int target, bool double_bit, int beat, int word, int bit, Hold hold) {
  auto upset        = std::make_shared<RowUpset>();
  upset->reader     = reader;
  upset->slice      = slice;
  upset->target     = target;
  upset->double_bit = double_bit;
  upset->beat       = beat;
  upset->word       = word;
  upset->bit        = bit;
  upset->hold       = hold;
  upset->marks      = double_bit ? 1 << beat : 0;
  return upset;
}

// ----------------------------------------------------------------------------
// Recall data
// ----------------------------------------------------------------------------
// Twelve owners take the twelve ways of one set dirty, one line each, so the
// next miss in the set recalls one of them, chosen at random, and the
// recalled line's SnpRespData fills the upset victim row.
constexpr int kMisser = kWays;

void run_recall(std::shared_ptr<RowUpset> upset, int set) {
  auto wants = std::make_shared<std::map<uint64_t, LineData>>();
  int  go    = program_signal();
  steps.call([=] { env->signals.insert(go); });
  std::vector<int> owned;
  for (int way = 0; way < kWays; way++) {
    uint64_t line = make_line(upset->slice, set, static_cast<uint64_t>(6100 + way));
    LineData data = initial_line(line);
    std::vector<Operation> program;
    for (int word : {0, 5}) {
      data[word] = value_of(way);
      program.push_back(store(line, word, data[word]));
    }
    program.push_back(fence());
    (*wants)[line] = data;
    owned.push_back(run_after(way, go, program));
  }
  steps.then(all_signalled(owned));

  prepare(upset);
  uint64_t missed = make_line(upset->slice, set, 6100 + kWays);
  int      armed  = program_signal();
  int      loaded = run_after(kMisser, armed, {load(missed, 2)});
  steps.call([=] { env->signals.insert(armed); });
  steps.until([=] {
    for (const Recall& recall : recalls)
      if (recall.slice == upset->slice) {
        upset->line = recall.line;
        if (!wants->count(recall.line)) env->fail("%s: SnpRecall of line %011llx, which no owner took", upset->reader, (unsigned long long)recall.line);
        else upset->want = wants->at(recall.line);
        if (htid_class(recall.htid) != kHtidVictim) env->fail("%s: SnpRecall with htid %02x, expected a victim entry", upset->reader, recall.htid);
        if (upset->double_bit) env->reference.upset_write(recall.line, upset->marks);
        return true;
      }
    return false;
  }, 6000, std::string(upset->reader) + ": the SnpRecall of the full set");
  release(upset, [] { return true; });
  steps.then(signalled(loaded));
  check_pass(upset, "upset row of recall data written to memory");
  steps.call([=] {
    int recalled = 0, entry = -1;
    for (const Recall& recall : recalls)
      if (recall.slice == upset->slice) recalled++, entry = htid_index(recall.htid);
    if (recalled != 1) env->flag("%s: %d SnpRecall in slice %d, expected one", upset->reader, recalled, upset->slice);
    if (entry != upset->entry) env->flag("%s: recall sent by victim entry %d and written by entry %d", upset->reader, entry, upset->entry);
  });
}

void setup_recall() {
  start();
  auto corrected     = planned("recall data", 1, kTargetVictim, false, 0, 1, 10, kHoldNone);
  auto uncorrectable = planned("recall data", 5, kTargetVictim, true, 1, 2, 40, kHoldDat);
  run_recall(corrected, 61 % TB_SF_SETS);
  check_interrupt(false, false);
  run_recall(uncorrectable, 62 % TB_SF_SETS);
  check_interrupt(true, false);
}

// ----------------------------------------------------------------------------
// Recovery data
// ----------------------------------------------------------------------------
// The owner holds one line of the set dirty. An uncorrectable snoop-filter
// entry in the set, found by the requester's lookup, starts set recovery, and
// the owner's SnpRespData to SnpInvalidateSet fills the upset victim row.
void run_recovery(std::shared_ptr<RowUpset> upset, int set) {
  uint64_t line  = make_line(upset->slice, set, 6200);
  uint64_t other = make_line(upset->slice, set, 6201);
  LineData data  = initial_line(line);
  data[1]        = value_of(kOwner);
  data[6]        = value_of(kOwner);
  upset->line    = line;
  upset->want    = data;
  int go         = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int owned = run_after(kOwner, go, {store(line, 1, data[1]), store(line, 6, data[6]), fence()});
  steps.then(signalled(owned));

  prepare(upset);
  steps.call([=] {
    if (upset->double_bit) env->reference.upset_write(line, upset->marks);
    upset_sf_entry(upset->slice, set, 7);
  });
  steps.wait(20);
  int upset_in = program_signal();
  int loaded   = run_after(kRequester, upset_in, {load(other, 3)});
  steps.call([=] { env->signals.insert(upset_in); });
  release(upset, [] { return true; });
  steps.then(signalled(loaded));
  check_pass(upset, "upset row of recovery data written to memory");
  memory_hold::expect_slice_count(upset->slice, kErrSfUncorr, 1, "SF_UNCORR");
  steps.expect(slice_reg(upset->slice, kRegSliceStatus), 0x2, 0, std::string(upset->reader) + ": SLICE_STATUS.RECOVERING after the release");
}

void setup_recovery() {
  start();
  steps.write(kRegScrubRate, 0);
  auto corrected     = planned("recovery data", 2, kTargetVictim, false, 1, 3, 65, kHoldDat);
  auto uncorrectable = planned("recovery data", 6, kTargetVictim, true, 0, 0, 63, kHoldNone);
  run_recovery(corrected, 70 % TB_SF_SETS);
  check_interrupt(false, true);
  run_recovery(uncorrectable, 71 % TB_SF_SETS);
  check_interrupt(true, true);
}

// ----------------------------------------------------------------------------
// Partial I/O write merge
// ----------------------------------------------------------------------------
// A write to a line no core holds merges its bytes into the line read from
// memory, and the upset row is a beat of that read. Beat 1 of the write sets
// the strobes given, which leave the beat partial. A corrected word that the
// write covers in part must keep its other bytes, and an uncorrectable word
// poisons its beat even where the write covers the whole word. A beat whose
// 32 strobes are all set takes the write data and loses its poison, so that
// beat is checked unpoisoned whatever the count.
void run_merge(std::shared_ptr<RowUpset> upset, int set, bool whole_first_beat, uint32_t last_lanes) {
  uint64_t line = make_line(upset->slice, set, 6300);
  DmaBurst burst;
  burst.write = true;
  burst.id    = kDmaId;
  burst.addr  = line << 6 | (whole_first_beat ? 0 : 32);
  burst.len   = whole_first_beat ? 1 : 0;
  burst.size  = 5;
  burst.burst = kBurstIncr;
  LineData want = initial_line(line);
  for (int beat = 0; beat <= burst.len; beat++) {
    std::array<uint8_t, 32> bytes{};
    for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(env->random.next());
    bool     last  = beat == burst.len;
    uint32_t lanes = last ? last_lanes : 0xffffffffu;
    burst.data.push_back(bytes);
    burst.strb.push_back(lanes);
    int half = whole_first_beat ? beat : 1;
    for (int lane = 0; lane < 32; lane++) {
      if (!(lanes >> lane & 1)) continue;
      int index = half * 32 + lane;
      want[index / 8] &= ~(0xffull << (index % 8 * 8));
      want[index / 8] |= static_cast<uint64_t>(bytes[lane]) << (index % 8 * 8);
    }
  }
  upset->line = line;
  upset->want = want;
  if (whole_first_beat) {
    upset->marks  = 0;
    upset->fewest = 0;
  }

  upset->io_write = true;
  prepare(upset);
  steps.call([=] { dma.add(burst); });
  release(upset, [=] { return read_ids.count({upset->slice, line}) != 0; });
  steps.until([] { return dma.idle(); }, 6000, std::string(upset->reader) + ": BRESP of the partial write");
  check_pass(upset, "upset row merged by a partial I/O write");
}

// The row may be read for the merge and again for the copy into the victim
// entry, as for a far atomic, so one or two counts are accepted
constexpr uint32_t kSplitWords = 0x00000ff0;
constexpr uint32_t kWholeWord  = 0x0000ff00;

void setup_io_merge() {
  start();
  auto corrected     = planned("partial I/O write", 3, kTargetBuffer, false, 1, 0, 20, kHoldR);
  auto uncorrectable = planned("partial I/O write", 7, kTargetBuffer, true, 1, 2, 50, kHoldR);
  auto covered       = planned("partial I/O write", 5, kTargetBuffer, true, 1, 1, 8, kHoldR);
  auto overwritten   = planned("partial I/O write", 4, kTargetBuffer, true, 0, 3, 30, kHoldR);
  for (auto upset : {corrected, uncorrectable, covered, overwritten}) upset->most = 2;
  run_merge(corrected, 80 % TB_SF_SETS, false, kSplitWords);
  check_interrupt(false, false);
  run_merge(uncorrectable, 81 % TB_SF_SETS, false, kSplitWords);
  run_merge(covered, 83 % TB_SF_SETS, false, kWholeWord);
  run_merge(overwritten, 82 % TB_SF_SETS, true, kWholeWord);
  check_interrupt(true, false);
}

// ----------------------------------------------------------------------------
// Victim copies of far atomics and full I/O writes
// ----------------------------------------------------------------------------
// The copy of a home operation's new line into its victim entry is upset. An
// atomic's AtomicData comes from its line buffer, so it stays clean, and the
// memory write is held until AtomicData is out so that the written line is
// already known to the reference model.
constexpr int kAtomicOffset = 8;

void run_atomic_copy(std::shared_ptr<RowUpset> upset, int set) {
  uint64_t line    = make_line(upset->slice, set, 6400);
  uint64_t operand = 0x0102030405060708ull;
  LineData want    = initial_line(line);
  want[kAtomicOffset / 8] += operand;
  upset->line = line;
  upset->want = want;
  prepare(upset);
  steps.call([=] {
    memory_hold::hold_memory(upset->slice, true, true);
    if (upset->double_bit) env->reference.upset_write(line, upset->marks);
    push_op(kRequester, atomic_add_at(line, kAtomicOffset, operand));
  });
  steps.until([=] { return atomic_seen[upset->slice]; }, 6000, std::string(upset->reader) + ": AtomicData");
  steps.call([=] {
    memory_hold::hold_memory(upset->slice, false, false);
    if (atomic_poison[upset->slice]) env->flag("%s: AtomicData poisoned by an upset of the victim copy", upset->reader);
  });
  check_pass(upset, "upset row of an atomic's victim copy");
}

void run_write_copy(std::shared_ptr<RowUpset> upset, int set, const char* cover = "upset row of an I/O write's victim copy") {
  uint64_t line = make_line(upset->slice, set, 6500);
  DmaBurst burst;
  burst.write = true;
  burst.id    = kDmaId;
  burst.addr  = line << 6;
  burst.len   = 1;
  burst.size  = 5;
  burst.burst = kBurstIncr;
  LineData want{};
  for (int beat = 0; beat < 2; beat++) {
    std::array<uint8_t, 32> bytes{};
    for (int lane = 0; lane < 32; lane++) {
      bytes[lane] = static_cast<uint8_t>(env->random.next());
      want[(beat * 32 + lane) / 8] |= static_cast<uint64_t>(bytes[lane]) << (lane % 8 * 8);
    }
    burst.data.push_back(bytes);
    burst.strb.push_back(0xffffffffu);
  }
  upset->line = line;
  upset->want = want;
  upset->io_write = true;
  prepare(upset);
  steps.call([=] { dma.add(burst); });
  steps.until([] { return dma.idle(); }, 6000, std::string(upset->reader) + ": BRESP of the full write");
  check_pass(upset, cover);
  steps.call([=] {
    if (read_ids.count({upset->slice, line})) env->flag("%s: full-line write of a line in I read memory", upset->reader);
  });
}

void setup_home_copy() {
  start();
  auto atomic_corrected     = planned("atomic victim copy", 4, kTargetVictim, false, 0, 2, 5, kHoldNone);
  auto write_corrected      = planned("I/O write victim copy", 2, kTargetVictim, false, 0, 0, 72, kHoldNone);
  auto atomic_uncorrectable = planned("atomic victim copy", 0, kTargetVictim, true, 1, 1, 12, kHoldNone);
  auto write_uncorrectable  = planned("I/O write victim copy", 6, kTargetVictim, true, 1, 3, 64, kHoldNone);
  run_atomic_copy(atomic_corrected, 90 % TB_SF_SETS);
  run_write_copy(write_corrected, 91 % TB_SF_SETS);
  check_interrupt(false, false);
  run_atomic_copy(atomic_uncorrectable, 92 % TB_SF_SETS);
  run_write_copy(write_uncorrectable, 93 % TB_SF_SETS);
  check_interrupt(true, false);
}


// ----------------------------------------------------------------------------
// Home-operation lines read from no memory
// ----------------------------------------------------------------------------
// A far atomic, a partial I/O write and an I/O read of a line that a core
// holds dirty take the line from its SnpRespData, and a full I/O write takes
// it from s_axi. None of them reads memory. Atomics and I/O writes are
// executed on the line buffer of their tracker and copied from it, so the
// line-buffer injection armed before the operation lands on beat 0 of that
// line. The I/O read is held to the same rule. A corrected upset leaves the
// data that leaves unchanged, and an uncorrectable one poisons its beat.
enum HomeOperation { kSnoopedAtomic, kSnoopedWrite, kSnoopedRead };

void run_snooped(std::shared_ptr<RowUpset> upset, int set, HomeOperation operation) {
  uint64_t line = make_line(upset->slice, set, 6800);
  LineData held = initial_line(line);
  held[1]       = value_of(kOwner);
  held[4]       = value_of(kOwner);
  upset->line   = line;
  upset->want   = held;
  int go        = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int owned = run_after(kOwner, go, {store(line, 1, held[1]), store(line, 4, held[4]), fence()});
  steps.then(signalled(owned));
  prepare(upset);

  auto burst = std::make_shared<int>(-1);
  steps.call([=] {
    if (operation == kSnoopedAtomic) {
      upset->want[kAtomicOffset / 8] += 0x55;
      push_op(kRequester, atomic_add_at(line, kAtomicOffset, 0x55));
    } else if (operation == kSnoopedWrite) {
      DmaBurst write;
      write.write = true;
      write.id    = kDmaId;
      write.addr  = line << 6 | 32;
      write.len   = 0;
      write.size  = 5;
      write.burst = kBurstIncr;
      std::array<uint8_t, 32> bytes{};
      for (int lane = 0; lane < 32; lane++) bytes[lane] = static_cast<uint8_t>(0x30 + lane);
      write.data.push_back(bytes);
      write.strb.push_back(kWholeWord);
      for (int lane = 8; lane < 16; lane++) {
        int index = 32 + lane;
        upset->want[index / 8] &= ~(0xffull << (index % 8 * 8));
        upset->want[index / 8] |= static_cast<uint64_t>(bytes[lane]) << (index % 8 * 8);
      }
      upset->io_write = true;
      *burst          = dma.add(write);
    } else {
      *burst = dma.read(kDmaId, line << 6, 1, 5, kBurstIncr);
    }
  });
  if (operation == kSnoopedAtomic) {
    steps.until([=] { return atomic_seen[upset->slice]; }, 6000, std::string(upset->reader) + ": AtomicData");
    steps.call([=] {
      if (atomic_poison[upset->slice]) env->flag("%s: AtomicData poisoned after a corrected upset", upset->reader);
    });
  }
  steps.until([] { return dma.idle(); }, 6000, std::string(upset->reader) + ": the I/O access");
  if (operation == kSnoopedRead) {
    steps.wait(200);
    steps.call([=] {
      const DmaBurst& read = dma.bursts[static_cast<size_t>(*burst)];
      for (size_t beat = 0; beat < read.read_resp.size(); beat++)
        if (read.read_resp[beat]) env->flag("%s: RRESP %d on beat %zu after a corrected upset", upset->reader, read.read_resp[beat], beat);
      for (int beat = 0; beat < 2 && beat < static_cast<int>(read.read_data.size()); beat++)
        for (int word = 0; word < 4; word++) {
          uint64_t value = 0;
          for (int byte = 0; byte < 8; byte++) value |= static_cast<uint64_t>(read.read_data[beat][word * 8 + byte]) << (byte * 8);
          if (value != held[beat * 4 + word])
            env->flag("%s: I/O read word %d is %016llx, expected the holder's %016llx", upset->reader, beat * 4 + word, (unsigned long long)value,
                      (unsigned long long)held[beat * 4 + word]);
        }
    });
  } else {
    wait_written(upset);
    check_memory(upset);
  }
  disarm(upset);
  check_record(upset);
  steps.call([=] { env->cover("upset row of a home operation's line from s_dat or s_axi"); });
}

void setup_home_rows() {
  start();
  auto atomic = planned("snooped atomic", 2, kTargetBuffer, false, 0, 1, 20, kHoldNone);
  auto write  = planned("snooped I/O write", 3, kTargetBuffer, false, 0, 2, 9, kHoldNone);
  auto read   = planned("snooped I/O read", 4, kTargetBuffer, false, 0, 0, 44, kHoldNone);
  auto full   = planned("full I/O write", 5, kTargetBuffer, false, 0, 2, 17, kHoldNone);
  auto lost   = planned("full I/O write", 6, kTargetBuffer, true, 0, 1, 40, kHoldNone);
  atomic->most = 2;
  write->most  = 2;
  run_snooped(atomic, 110 % TB_SF_SETS, kSnoopedAtomic);
  run_snooped(write, 111 % TB_SF_SETS, kSnoopedWrite);
  run_snooped(read, 112 % TB_SF_SETS, kSnoopedRead);
  run_write_copy(full, 113 % TB_SF_SETS, "upset row of a home operation's line from s_dat or s_axi");
  run_write_copy(lost, 114 % TB_SF_SETS, "upset row of a home operation's line from s_dat or s_axi");
}

// ----------------------------------------------------------------------------
// Write retried from its victim entry
// ----------------------------------------------------------------------------
// The first BRESP of a WriteBack's memory write is SLVERR, so the entry sends
// its rows again. Each attempt reads the upset row, so a corrected row counts
// twice and its record shows OVERFLOW. Both attempts must carry the same data
// and marks, which the reference model checks.
void run_write_retry(std::shared_ptr<RowUpset> upset, int set) {
  uint64_t line = make_line(upset->slice, set, 6600);
  LineData data = initial_line(line);
  data[2]       = value_of(kOwner);
  data[7]       = value_of(kOwner);
  upset->line   = line;
  upset->want   = data;
  upset->writes = 2;
  int go        = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int owned = run_after(kOwner, go, {store(line, 2, data[2]), store(line, 7, data[7]), fence()});
  steps.then(signalled(owned));

  prepare(upset);
  steps.call([=] {
    env->backing.transient_write_errors[line] = 1;
    if (upset->double_bit) env->reference.upset_write(line, upset->marks);
  });
  int armed   = program_signal();
  int flushed = run_after(kOwner, armed, {flush(line, 1)});
  steps.call([=] { env->signals.insert(armed); });
  release(upset, [] { return true; });
  steps.then(signalled(flushed));
  check_pass(upset, "upset row of a retried memory write");
  memory_hold::expect_slice_count(upset->slice, kErrMemRecovered, 1, "MEM_RECOVERED");
}

void setup_write_retry() {
  start();
  steps.write(kRegMemRetry, 1);
  auto corrected     = planned("write retry", 3, kTargetVictim, false, 1, 0, 33, kHoldDat);
  auto uncorrectable = planned("write retry", 7, kTargetVictim, true, 0, 3, 0, kHoldNone);
  corrected->fewest = corrected->most = 2;
  uncorrectable->most = 2;
  run_write_retry(corrected, 100 % TB_SF_SETS);
  check_interrupt(false, false);
  run_write_retry(uncorrectable, 101 % TB_SF_SETS);
  check_interrupt(true, false);
}

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers) {
  return scenario_frame(name, setup, covers, {60000, 12000});
}

}  // namespace

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("dberr_recall", setup_recall, {"upset row of recall data written to memory", "DB_UNCORR counted"}));
  tests.push_back(scenario("dberr_recovery", setup_recovery, {"upset row of recovery data written to memory", "DB_UNCORR counted"}));
  tests.push_back(scenario("dberr_io_merge", setup_io_merge, {"upset row merged by a partial I/O write", "DB_UNCORR counted"}));
  tests.push_back(scenario("dberr_home_copy", setup_home_copy,
                           {"upset row of an atomic's victim copy", "upset row of an I/O write's victim copy", "DB_UNCORR counted"}));
  tests.push_back(scenario("dberr_home_rows", setup_home_rows, {"upset row of a home operation's line from s_dat or s_axi"}));
  tests.push_back(scenario("dberr_write_retry", setup_write_retry, {"upset row of a retried memory write", "DB_UNCORR counted"}));
}

}  // namespace row_readers

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_databuf_tests(std::vector<TestCase>& tests) {
  TestCase buffer = scenario("dberr_buffer", setup_buffer);
  buffer.covers.insert(buffer.covers.end(), {"poisoned CompData delivered", "atomic on a poisoned operand", "I/O read of a poisoned beat answered SLVERR"});
  tests.push_back(buffer);
  TestCase victim = scenario("dberr_victim", setup_victim);
  victim.covers.push_back("poisoned beat written to memory");
  tests.push_back(victim);
  single_beat::add_tests(tests);
  recovery_poll::add_tests(tests);
  single_completion::add_tests(tests);
  memory_hold::add_tests(tests);
  row_readers::add_tests(tests);
}
