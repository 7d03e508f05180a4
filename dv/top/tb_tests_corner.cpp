// ============================================================================
// tb_tests_corner.cpp
// Directed corner cases of errors, atomics and recovery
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
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x70) << 48) | (stamp++ * 0x100000001ull); }

Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

// Flush mode 2 drops a clean copy without a message
Operation drop(uint64_t line) { return make_op(Operation::Flush, line, 0, 2); }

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

// A wrong count does not stop the scenario, so every count is reported
void expect_slice_count(int slice, int error, int want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-14s slice %d %u, expected %d\n", name, slice, data, want);
    if (failed || static_cast<int>(data) != want) env->flag("%s count of slice %d is %u, expected %d", name, slice, data, want);
  });
}

uint32_t inject(int target, bool double_bit, int slice) {
  return 1u | static_cast<uint32_t>(target) << 1 | (double_bit ? 1u << 3 : 0u) | (1u << slice) << 8;
}

// Reads INJ_CTRL until the block has cleared ARM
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

// ----------------------------------------------------------------------------
// Handshakes seen on the ports
// ----------------------------------------------------------------------------
enum EventKind { kReqIn, kRspIn, kSnpOut, kRspOut, kDatOut, kArOut };

struct Event {
  uint64_t  cycle;
  EventKind kind;
  int       slice;
  int       core;
  int       opcode;
  uint32_t  targets;
  int       htid = -1;
  uint64_t  line = 0;
};

std::vector<Event> events;

void record_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
      events.push_back({env->cycle, kReqIn, slice, static_cast<int>(PORT_GET(s_req_src, slice, 5)), static_cast<int>(PORT_GET(s_req_opcode, slice, 4)), 0});
    if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
      for (int slot = 0; slot < 2; slot++) {
        if (!get_field(top->s_rsp_slot_valid, slice * 2 + slot, 1)) continue;
        int source = static_cast<int>(get_field(top->s_rsp_src, (slice * 2 + slot) * 5, 5));
        int opcode = static_cast<int>(get_field(top->s_rsp_opcode, (slice * 2 + slot) * 2, 2));
        int htid   = static_cast<int>(get_field(top->s_rsp_htid, (slice * 2 + slot) * kHtidBits, kHtidBits));
        events.push_back({env->cycle, kRspIn, slice, source, opcode, 0, htid});
      }
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1))
      events.push_back({env->cycle, kSnpOut, slice, -1, static_cast<int>(PORT_GET(m_snp_opcode, slice, 3)),
                        static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32)), static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits)),
                        PORT_GET(m_snp_addr, slice, 48) >> 6});
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
      events.push_back({env->cycle, kArOut, slice, -1, -1, 0, -1, PORT_GET(m_axi_araddr, slice, 48) >> 6});
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1))
      events.push_back({env->cycle, kRspOut, slice, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)), static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3)), 0});
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
      events.push_back({env->cycle, kDatOut, slice, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)), static_cast<int>(PORT_GET(m_dat_opcode, slice, 1)), 0});
  }
}

// First matching handshake, 0 when there is none; a core or opcode of -1 matches any
uint64_t first(EventKind kind, int slice, int core, int opcode) {
  for (const Event& event : events)
    if (event.kind == kind && event.slice == slice && (core < 0 || event.core == core) && (opcode < 0 || event.opcode == opcode)) return event.cycle;
  return 0;
}

// ----------------------------------------------------------------------------
// SLICE_STATUS.RECOVERING, polled while a test waits for a recovery
// ----------------------------------------------------------------------------
struct Poll {
  int      slice       = 0;
  bool     active      = false;
  bool     busy        = false;
  uint64_t rose        = 0;
  uint64_t fell        = 0;
  uint64_t fell_issued = 0;
};

std::shared_ptr<Poll> poll;

void poll_status() {
  if (!poll || !poll->active || poll->busy) return;
  poll->busy = true;
  std::shared_ptr<Poll> current = poll;
  uint64_t              issued  = env->cycle;
  apb.read(slice_reg(current->slice, kRegSliceStatus), [current, issued](uint32_t data, bool, int) {
    current->busy   = false;
    bool recovering = data >> 1 & 1;
    if (recovering && !current->rose) current->rose = env->cycle;
    if (!recovering && current->rose && !current->fell) {
      current->fell        = env->cycle;
      current->fell_issued = issued;
      current->active      = false;
    }
  });
}

void start_poll(int slice) {
  steps.call([slice] {
    poll         = std::make_shared<Poll>();
    poll->slice  = slice;
    poll->active = true;
  });
}

// The bound of the specification's set-recovery target
constexpr uint64_t kRecoveryBound = 2000;

void check_set_record(int slice, int set) {
  steps.read(rec_addr_lo(slice, kErrSfUncorr), [=](uint32_t data, bool, int) {
    uint32_t named = (data >> 3) & (TB_SF_SETS - 1);
    if (named != static_cast<uint32_t>(set)) env->fail("SF_UNCORR record of slice %d names set %u, expected %d", slice, named, set);
  });
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
void common_configure(Config& config) {
  config.max_cycles = 200000;
  config.watchdog   = 30000;
}

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  TestCase test{};
  test.name      = name;
  test.configure = common_configure;
  test.setup     = [setup] {
    steps.clear();
    events.clear();
    poll.reset();
    env->sample_hook = record_ports;
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] {
    steps.run();
    poll_status();
  };
  test.covers = covers;
  return test;
}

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

// ----------------------------------------------------------------------------
// Uncorrectable entry in a set with live transactions
// ----------------------------------------------------------------------------
// With a fixed 40-cycle hop and no memory jitter, a read from memory is
// looked up first. The injection is armed after that, so it lands on the pass
// of a store that gets an early Grant. The probe is sent when the read's
// CompData leaves the home, so it is looked up while the read waits only for
// its CompAck and the store still waits for memory data.
constexpr int kLiveSlice = 5;
constexpr int kLiveSet   = 91 % TB_SF_SETS;

void setup_recover_live() {
  const int reader = 1, writer = 2, prober = 3, parked = 4, checker = 6;
  uint64_t  a_line  = make_line(kLiveSlice, kLiveSet, 3500);
  uint64_t  b_line  = make_line(kLiveSlice, kLiveSet, 3501);
  uint64_t  c_line  = make_line(kLiveSlice, kLiveSet, 3502);
  uint64_t  d_line  = make_line(kLiveSlice, kLiveSet, 3503);
  uint64_t  written = value_of(writer);
  auto      start   = std::make_shared<uint64_t>(0);
  auto      probe   = std::make_shared<int>(0);
  auto      park    = std::make_shared<int>(0);
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);
  steps.call([=] {
    *start = env->cycle;
    push_op(reader, load(a_line, 0));
    push_op(writer, until(*start + 110));
    push_op(writer, store(b_line, 1, written));
    push_op(writer, fence());
  });
  steps.until([=] { return env->cycle >= *start + 90; }, 200, "the arming time");
  steps.write(kRegInjCtrl, inject(0, true, kLiveSlice));
  steps.expect(kRegInjCtrl, 1, 1, "INJ_CTRL.ARM before the store's lookup");
  start_poll(kLiveSlice);

  // Probe on the read's CompData
  steps.until([=] { return first(kDatOut, kLiveSlice, reader, -1) != 0; }, 2000, "CompData of the read");
  steps.call([=] { *probe = run_after(prober, 0, {load(c_line, 2)}); });
  steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the store's lookup");

  // Request to the set while it recovers
  steps.until([] { return poll && poll->rose; }, 3000, "SLICE_STATUS.RECOVERING");
  steps.call([=] { *park = run_after(parked, 0, {load(d_line, 3)}); });
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the set");
  steps.then([=] { return *probe && env->signals.count(*probe); });
  steps.then([=] { return *park && env->signals.count(*park); });

  steps.call([=] {
    uint64_t accepted = first(kReqIn, kLiveSlice, prober, -1);
    uint64_t a_data   = first(kDatOut, kLiveSlice, reader, -1);
    uint64_t a_ack    = first(kRspIn, kLiveSlice, reader, kCompAck);
    uint64_t b_grant  = first(kRspOut, kLiveSlice, writer, kGrant);
    uint64_t b_data   = first(kDatOut, kLiveSlice, writer, -1);
    uint64_t b_ack    = first(kRspIn, kLiveSlice, writer, kCompAck);
    uint64_t sweep    = first(kSnpOut, kLiveSlice, -1, kSnpInvSet);
    printf("TIMELINE probe accepted %llu, RECOVERING seen %llu to %llu, read CompData %llu CompAck %llu, store Grant %llu CompData %llu CompAck %llu, SnpInvalidateSet %llu\n",
           (unsigned long long)accepted, (unsigned long long)poll->rose, (unsigned long long)poll->fell, (unsigned long long)a_data,
           (unsigned long long)a_ack, (unsigned long long)b_grant, (unsigned long long)b_data, (unsigned long long)b_ack, (unsigned long long)sweep);

    // The probe's lookup found the entry between its acceptance and the first RECOVERING read
    if (!a_data || a_data >= accepted || a_ack <= poll->rose) env->fail("the read was not waiting only for its CompAck when the entry was found");
    if (!b_grant || b_grant >= accepted || b_data <= poll->rose) env->fail("the early-granted store was not waiting for memory data when the entry was found");
    if (!sweep || sweep <= a_ack || sweep <= b_ack) env->fail("SnpInvalidateSet at %llu did not wait for both CompAcks", (unsigned long long)sweep);

    // Release bound: the probe and the late load are parked until the set is released
    uint64_t answered = 0, end = 0;
    uint32_t sources  = 0;
    int      htid     = -1;
    for (const Event& event : events) {
      if (event.slice != kLiveSlice) continue;
      if (event.kind == kSnpOut && event.opcode == kSnpInvSet && htid < 0) htid = event.htid;
      if (event.kind == kRspIn && event.opcode == kSnpResp && event.htid == htid && htid >= 0 && !answered) {
        sources |= 1u << event.core;
        if (sources == 0xffffffffu) answered = event.cycle;
      }
      if (!answered || end || event.cycle <= answered) continue;
      bool parked_line = event.line == c_line || event.line == d_line;
      bool parked_core = event.core == prober || event.core == parked;
      if (((event.kind == kArOut || event.kind == kSnpOut) && parked_line) || ((event.kind == kRspOut || event.kind == kDatOut) && parked_core))
        end = event.cycle;
    }
    const char* end_by = "a parked request";
    if (poll->fell && poll->fell_issued > answered && answered && (!end || poll->fell < end)) {
      end    = poll->fell;
      end_by = "SLICE_STATUS.RECOVERING clear";
    }
    printf("RECOVERY last SnpResp %llu, release seen at %llu (%s)\n", (unsigned long long)answered, (unsigned long long)end, end_by);
    if (!answered) env->fail("SnpInvalidateSet did not get 32 SnpResp");
    if (!end) env->fail("no port event marks the release of the set");
    if (poll->fell && answered && poll->fell <= answered) env->fail("SLICE_STATUS.RECOVERING read clear before the last SnpResp to SnpInvalidateSet");
    if (!accepted || !end) return;
    uint64_t took = end - accepted;
    printf("FIGURE %-22s %llu cycles at the ports from the probe's request to the release, target <= %llu\n", "set recovery",
           (unsigned long long)took, (unsigned long long)kRecoveryBound);
    if (took > kRecoveryBound) env->fail("set recovery took %llu cycles at the ports, target %llu", (unsigned long long)took, (unsigned long long)kRecoveryBound);
  });
  check_set_record(kLiveSlice, kLiveSet);

  int released = program_signal();
  steps.call([=] { env->signals.insert(released); });
  int after = run_after(checker, released, {load(a_line, 0), load(b_line, 1, 40), load(c_line, 2), load(d_line, 3)});
  steps.then(signalled(after));
  expect_load(checker, 40, written, "early-granted store after recovery");
}

void configure_recover_live(Config& config) {
  common_configure(config);
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
}

// ----------------------------------------------------------------------------
// One uncorrectable entry found by more than one lookup
// ----------------------------------------------------------------------------
// In one slice two loads to other lines of the set reach the home in
// consecutive cycles, so the second lookup may read the row before the first
// has marked the set. In another a load finds the entry and a second load
// reaches the set once RECOVERING reads as set. Each slice holds one upset
// entry and must count it once.
constexpr int kPairSlice = 6;
constexpr int kPairSet   = 57 % TB_SF_SETS;
constexpr int kParkSlice = 7;
constexpr int kParkSet   = 58 % TB_SF_SETS;

// Double-bit upset of way 0 on the pass of a store to the set, which then waits for memory
int upset_set(int slice, int core, uint64_t line, uint64_t written) {
  steps.write(kRegInjCtrl, inject(0, true, slice));
  int armed = program_signal();
  steps.call([=] { env->signals.insert(armed); });
  int owned = run_after(core, armed, {store(line, 0, written), fence()});
  wait_injected("the injection into the snoop filter");
  return owned;
}

void setup_uncorr_count() {
  uint64_t pair_upset   = make_line(kPairSlice, kPairSet, 3600);
  uint64_t pair_one     = make_line(kPairSlice, kPairSet, 3601);
  uint64_t pair_two     = make_line(kPairSlice, kPairSet, 3602);
  uint64_t park_upset   = make_line(kParkSlice, kParkSet, 3700);
  uint64_t park_one     = make_line(kParkSlice, kParkSet, 3701);
  uint64_t park_two     = make_line(kParkSlice, kParkSet, 3702);
  uint64_t pair_written = value_of(1);
  uint64_t park_written = value_of(5);
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);

  // Two lookups in a row
  int pair_owned = upset_set(kPairSlice, 1, pair_upset, pair_written);
  start_poll(kPairSlice);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int a = run_after(2, go, {load(pair_one, 1)});
  int b = run_after(3, go, {load(pair_two, 2)});
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the first set");
  steps.then(signalled(a)).then(signalled(b)).then(signalled(pair_owned));
  steps.call([=] {
    uint64_t one = first(kReqIn, kPairSlice, 2, -1), two = first(kReqIn, kPairSlice, 3, -1);
    uint64_t gap = one > two ? one - two : two - one;
    printf("TIMELINE slice %d loads accepted %llu and %llu, RECOVERING seen %llu to %llu\n", kPairSlice, (unsigned long long)one,
           (unsigned long long)two, (unsigned long long)poll->rose, (unsigned long long)poll->fell);
    if (!one || !two || gap > 1) env->fail("the two loads were accepted %llu cycles apart, not back to back", (unsigned long long)gap);
  });

  // A lookup of the set after it is marked
  int park_owned = upset_set(kParkSlice, 5, park_upset, park_written);
  start_poll(kParkSlice);
  int probe = program_signal();
  steps.call([=] { env->signals.insert(probe); });
  int c = run_after(6, probe, {load(park_one, 1)});
  steps.until([] { return poll && poll->rose; }, 3000, "SLICE_STATUS.RECOVERING");
  int late = program_signal();
  steps.call([=] { env->signals.insert(late); });
  int d = run_after(7, late, {load(park_two, 2)});
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the second set");
  steps.then(signalled(c)).then(signalled(d)).then(signalled(park_owned));
  steps.call([=] {
    uint64_t parked = first(kReqIn, kParkSlice, 7, -1);
    printf("TIMELINE slice %d late load accepted %llu, RECOVERING seen %llu to %llu\n", kParkSlice, (unsigned long long)parked,
           (unsigned long long)poll->rose, (unsigned long long)poll->fell);
    if (!parked || parked <= poll->rose || parked >= poll->fell) env->fail("the late load did not reach the set while it recovered");
  });

  expect_slice_count(kPairSlice, kErrSfUncorr, 1, "SF_UNCORR");
  expect_slice_count(kParkSlice, kErrSfUncorr, 1, "SF_UNCORR");
  check_set_record(kPairSlice, kPairSet);
  check_set_record(kParkSlice, kParkSet);
  int after = run_after(8, d, {load(pair_upset, 0, 50), load(park_upset, 0, 51)});
  steps.then(signalled(after));
  expect_load(8, 50, pair_written, "store to the line of the first upset entry");
  expect_load(8, 51, park_written, "store to the line of the second upset entry");
}

void configure_uncorr_count(Config& config) {
  common_configure(config);
  config.hop_min    = 4;
  config.hop_max    = 4;
  config.mem_jitter = 0;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_corner_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("corner_poison_bit", setup_poison_bit, {"poisoned CompData delivered"}));
  tests.push_back(scenario("corner_silent_atomic", setup_silent_atomic, {"AtomicData", "Atomic on a held line"}));
  tests.push_back(scenario("corner_silent_dma", setup_silent_dma, {"I/O write snoop"}));
  TestCase test  = scenario("corner_recover_live", setup_recover_live, {"SnpInvalidateSet", "dirty line returned by set recovery"});
  test.configure = configure_recover_live;
  tests.push_back(test);
  test           = scenario("corner_uncorr_count", setup_uncorr_count, {"SnpInvalidateSet"});
  test.configure = configure_uncorr_count;
  tests.push_back(test);
}
