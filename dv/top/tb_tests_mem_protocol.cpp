// ============================================================================
// tb_tests_mem_protocol.cpp
// Read beats at the memory port that name no read
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "tb_io.h"
#include "tb_proto.h"
#include "tb_scenario.h"
#include "tb_tests.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice         = 6;
constexpr int      kReadUnit      = 4;
constexpr int      kStrayCode     = 8;
constexpr int      kOkay          = 0;
constexpr int      kSlverr        = 2;
constexpr int      kLastId        = 127;
constexpr int      kReaders       = 8;
constexpr int      kReadsEach     = 4;
constexpr int      kIdleStrays    = 6;
constexpr int      kTrafficStrays = 12;
constexpr int      kWord          = 3;
constexpr uint64_t kStrayGap      = 37;
constexpr uint64_t kQuiet         = 300;
constexpr uint64_t kPattern       = 0xdeadbeef00000000ull;

// The AXI read rule of the memory port checker (a_r_id_open) fires on every
// stray beat and stops the run, so the test list turns it off with this
// plusarg. A checker that does not read it still stops the run there.
constexpr const char* kRuleOff = "+allow_stray_r_beats";

const ProtoSlice kProto{kSlice, "STRAY", true, false};

uint64_t read_line(int index) { return make_line(kSlice, (index * 7 + 10) % TB_SF_SETS, static_cast<uint64_t>(9800 + index)); }

int buffer_htid(int id) { return (kHtidBuffer << kHtidIndexBits) | id; }

// ----------------------------------------------------------------------------
// Test state
// ----------------------------------------------------------------------------
struct Stray {
  int      id    = 0;
  int      resp  = 0;
  bool     last  = false;
  uint64_t taken = 0;
};

struct StrayState {
  std::vector<Stray>    strays;
  std::vector<uint64_t> lines;
  std::vector<int>      readers;
  uint64_t              next_at = 0;
};

std::shared_ptr<StrayState> state;
std::shared_ptr<SliceLog>   ports;
int                         planned = 0;

bool names_buffer(int id) { return id < TB_LINE_BUFS; }

void send(int id, int resp, bool last) {
  Stray stray;
  stray.id   = id;
  stray.resp = resp;
  stray.last = last;
  state->strays.push_back(stray);
  memory_send_stray(kSlice, id, resp, last, kPattern | static_cast<uint64_t>(state->strays.size()) << 8);
}

bool strays_taken() { return memory_strays_taken(kSlice) == static_cast<int>(state->strays.size()); }

int add_line(int core) {
  state->lines.push_back(read_line(static_cast<int>(state->lines.size())));
  state->readers.push_back(core);
  return static_cast<int>(state->lines.size()) - 1;
}

// ----------------------------------------------------------------------------
// Steps
// ----------------------------------------------------------------------------
// A stray beat is recorded with a zero address, and with the line buffer
// its RID names, if any
void expect_stray_record(std::function<int()> htid, bool overflow, const char* what) {
  steps.wait(40);
  steps.read(rec_addr_lo(kSlice, kErrProto), [what](uint32_t data, bool error, int) {
    if (error || data) env->flag("%s: REC_ADDR_LO %08x, expected zero", what, data);
  });
  steps.read(rec_addr_hi(kSlice, kErrProto), [what](uint32_t data, bool error, int) {
    if (error || data) env->flag("%s: REC_ADDR_HI %08x, expected zero", what, data);
  });
  kProto.expect_record(kReadUnit, kStrayCode, overflow, htid, what);
}

// One stray beat on an idle slice, which must start no read
void stray_alone(int id, int resp, bool last, const char* what) {
  int index = planned++;
  steps.call([=] { send(id, resp, last); });
  steps.until(strays_taken, 500, "the stray beat's handshake");
  steps.call([index] {
    Stray& stray = state->strays[static_cast<size_t>(index)];
    stray.taken  = memory_stray_at(kSlice);
    printf("STRAY beat %d: RID %d RRESP %d RLAST %d taken at %llu\n", index, stray.id, stray.resp, stray.last, (unsigned long long)stray.taken);
  });
  steps.wait(kQuiet);
  steps.call([index, what] {
    uint64_t       taken = state->strays[static_cast<size_t>(index)].taken;
    const Message* read  = find_first(ports->reads, [=](const Message& m) { return m.cycle >= taken; });
    if (read)
      env->flag("%s: AR to line %011llx with ARID %d at %llu after a stray beat on an idle slice", what, (unsigned long long)read->line, read->htid,
                (unsigned long long)read->cycle);
  });

  std::function<int()> htid = nullptr;
  if (names_buffer(id)) htid = [id] { return buffer_htid(id); };
  expect_stray_record(htid, false, what);
}

// A load of a fresh line, which needs exactly one read
void read_after(int core) {
  auto done = std::make_shared<int>(0);
  steps.call([=] {
    int tag = add_line(core);
    *done   = run_after(core, 0, {load(state->lines.back(), kWord, tag)});
  });
  steps.then([done] { return env->signals.count(*done) != 0; });
}

// Strays on read IDs that are not open, one at a time, while the loads run.
// Every third names the lowest such buffer, which the next read is likely
// to take, and every third an ID past the buffers.
void pace_strays() {
  int number = static_cast<int>(state->strays.size()) - kIdleStrays;
  if (number >= kTrafficStrays || !strays_taken() || env->cycle < state->next_at) return;
  if (number > 0 && !state->strays.back().taken) state->strays.back().taken = memory_stray_at(kSlice);
  int id = -1;
  if (number % 3 == 2) {
    id = env->random.range(TB_LINE_BUFS, kLastId);
  } else {
    for (int tries = 0; tries < 4 * TB_LINE_BUFS && id < 0; tries++) {
      int pick = number % 3 == 0 ? tries : env->random.range(0, TB_LINE_BUFS - 1);
      if (pick < TB_LINE_BUFS && !memory_read_open(kSlice, pick)) id = pick;
    }
    if (id < 0) return;
  }
  send(id, number % 2 ? kSlverr : kOkay, (number / 2) % 2 != 0);
  state->next_at = env->cycle + kStrayGap;
}

void traffic() {
  steps.call([] {
    state->next_at = env->cycle;
    for (int core = 0; core < kReaders; core++) {
      std::vector<Operation> loads;
      for (int index = 0; index < kReadsEach; index++) {
        int tag = add_line(core);
        loads.push_back(load(state->lines.back(), kWord, tag));
      }
      run_after(core, 0, loads);
    }
    env->drive_hook = pace_strays;
  });
  steps.until(
      [] {
        for (int core = 0; core < kReaders; core++)
          if (!env->cores[core].program_done()) return false;
        return static_cast<int>(state->strays.size()) >= kIdleStrays + kTrafficStrays && strays_taken();
      },
      20000, "the loads and stray beats of the traffic");
  steps.call([] {
    env->drive_hook            = nullptr;
    state->strays.back().taken = memory_stray_at(kSlice);
    for (size_t index = kIdleStrays; index < state->strays.size(); index++) {
      const Stray& stray = state->strays[index];
      printf("STRAY beat %zu in traffic: RID %d RRESP %d RLAST %d taken at %llu\n", index, stray.id, stray.resp, stray.last,
             (unsigned long long)stray.taken);
    }
  });
  steps.wait(kQuiet);
}

// Every read seen at m_axi is one that a load needed, once, and every load
// returns the line as memory holds it
void check_reads() {
  steps.call([] {
    std::map<uint64_t, int> wanted;
    for (uint64_t line : state->lines) wanted[line] = 0;
    for (const Message& read : ports->reads) {
      auto found = wanted.find(read.line);
      if (found == wanted.end())
        env->flag("AR to line %011llx with ARID %d at %llu, which no load needs", (unsigned long long)read.line, read.htid, (unsigned long long)read.cycle);
      else if (++found->second > 1)
        env->flag("second AR to line %011llx with ARID %d at %llu", (unsigned long long)read.line, read.htid, (unsigned long long)read.cycle);
    }
    printf("STRAY %zu AR for %zu loaded lines, %zu stray beats\n", ports->reads.size(), state->lines.size(), state->strays.size());
    for (const auto& [line, count] : wanted)
      if (!count) env->flag("no AR for line %011llx", (unsigned long long)line);
    for (size_t tag = 0; tag < state->lines.size(); tag++)
      expect_load(state->readers[tag], static_cast<int>(tag), initial_line(state->lines[tag])[kWord], "load after stray beats");

    // A stray ID taken again by a later read
    for (const Stray& stray : state->strays)
      if (names_buffer(stray.id) && find_first(ports->reads, [&](const Message& m) { return m.htid == stray.id && m.cycle > stray.taken; }))
        env->cover("stray R beat on a buffer that a later read takes");
  });
}

void expect_quiet_class(int error, const char* name) {
  steps.read(err_count(kSlice, error), [name](uint32_t data, bool failed, int) {
    if (failed || data) env->flag("%s count of slice %d is %u after stray beats, expected 0", name, kSlice, data);
  });
  steps.read(rec_info(kSlice, error), [name](uint32_t data, bool failed, int) {
    if (failed || (data & 1)) env->flag("%s record of slice %d is %08x after stray beats, expected none", name, kSlice, data);
  });
}

void setup_stray() {
  state   = std::make_shared<StrayState>();
  ports   = watch_slice(kSlice);
  planned = 0;
  if (!*Verilated::commandArgsPlusMatch(kRuleOff + 1))
    printf("NOTE %s not given: the AXI read rule of the memory port checker stays on and ends the run at the first stray beat\n", kRuleOff);
  wait_init();
  steps.wait(100);

  // Idle slice, a read after each of the first two
  stray_alone(0, kSlverr, true, "SLVERR last beat on buffer 0");
  read_after(1);
  stray_alone(0, kOkay, false, "OKAY first beat on buffer 0");
  read_after(2);
  stray_alone(TB_LINE_BUFS - 1, kSlverr, false, "SLVERR first beat on the last buffer");
  stray_alone(TB_LINE_BUFS - 1, kOkay, true, "OKAY last beat on the last buffer");
  stray_alone(TB_LINE_BUFS, kOkay, true, "OKAY last beat past the buffers");
  stray_alone(kLastId, kSlverr, true, "SLVERR last beat on the last ID");
  kProto.expect_count(kIdleStrays, "after the strays on the idle slice");

  // Strays among reads, the first one recorded and the others counted
  traffic();
  check_reads();
  expect_stray_record([] { return buffer_htid(state->strays[kIdleStrays].id); }, true, "first stray beat among reads");
  expect_quiet_class(kErrMemRecovered, "MEM_RECOVERED");
  expect_quiet_class(kErrMemRdFail, "MEM_RD_FAIL");
  kProto.expect_quiet_end(kIdleStrays + kTrafficStrays);
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_mem_protocol_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("mem_stray_rbeat", setup_stray, {"stray R beat on a buffer that a later read takes"}));
}
