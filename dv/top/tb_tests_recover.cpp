// ============================================================================
// tb_tests_recover.cpp
// Set recovery and full-set retry scenarios
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "Vcvh_top.h"
#include "Vcvh_top__Dpi.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Core programs
// ----------------------------------------------------------------------------
uint64_t value_count = 0x100000;

struct Steps {
  Core& core;
  Steps& add(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0) {
    Operation operation;
    operation.kind  = kind;
    operation.line  = line;
    operation.word  = word;
    operation.value = value;
    core.program.push_back(operation);
    return *this;
  }
  Steps& load(uint64_t line, int word = 0) { return add(Operation::Load, line, word); }
  Steps& store(uint64_t line, int word) {
    return add(Operation::Store, line, word, (static_cast<uint64_t>(core.index + 1) << 48) | value_count++);
  }
  Steps& fence() { return add(Operation::Fence); }
  Steps& flush(uint64_t line) { return add(Operation::Flush, line, 0, 1); }
  Steps& wait(int cycles) {
    Operation operation;
    operation.kind  = Operation::Wait;
    operation.count = cycles;
    core.program.push_back(operation);
    return *this;
  }
  Steps& until(uint64_t cycle) { return add(Operation::WaitUntil, 0, 0, cycle); }
};

Steps on(int core) { return Steps{env->cores[core]}; }

// ----------------------------------------------------------------------------
// Snoop-filter upsets
// ----------------------------------------------------------------------------
struct RamBank {
  int slice;
  int bank;
};

struct Upset {
  bool armed = false;
  int  slice = 0;
  int  set   = 0;
  int  first = 0;
  int  count = 0;
};

std::vector<RamBank> banks;
std::vector<Upset>   upsets;

int index_after(const std::string& path, const char* key) {
  size_t at = path.find(key);
  if (at == std::string::npos) return -1;
  return std::atoi(path.c_str() + at + std::strlen(key));
}

int set_bits() {
  int bits = 0;
  while ((1 << bits) < TB_SF_SETS) bits++;
  return bits;
}

// Entry: forwarder, presence, state and tag, then SECDED check bits
int code_width() {
  int data  = 5 + kCores + 2 + (42 - 3 - set_bits());
  int check = 1;
  while ((1 << check) < data + check + 1) check++;
  return data + check + 1;
}

// ----------------------------------------------------------------------------
// Recovery timed at the ports
// ----------------------------------------------------------------------------
// Detection and release are internal, so each recovery is timed from port
// handshakes that bound them. The start is the first request to the set after
// the upset (the upset itself if one was in flight then) or the rise of
// irq_error, whichever is first. The end is the first handshake serving a
// parked request, or a SLICE_STATUS read with RECOVERING clear, issued after
// the last SnpResp to SnpInvalidateSet.
constexpr int kRecoverBound = 2000;

struct Accepted {
  uint64_t cycle;
  int      slice;
  uint64_t line;
  int      core;
  int      txn;
};

struct Output {
  uint64_t cycle;
  int      slice;
  uint64_t line;
  int      core;
  int      txn;
  const char* what;
};

struct Applied {
  uint64_t cycle;
  int      slice;
  int      set;
  bool     live;
};

struct Sweep {
  int         slice       = 0;
  int         set         = 0;
  int         htid        = 0;
  uint64_t    sent        = 0;
  uint32_t    answered    = 0;
  uint64_t    answered_at = 0;
  uint64_t    status_end  = 0;
};

std::vector<Accepted> accepted;
std::vector<Output>   outputs;
std::vector<Applied>  applied;
std::vector<Sweep>    sweeps;
std::vector<uint64_t> irq_rises;
bool                  irq_level    = false;
bool                  status_busy  = false;
int                   sweep_signal = 0;

void clear_watch() {
  accepted.clear();
  outputs.clear();
  applied.clear();
  sweeps.clear();
  irq_rises.clear();
  irq_level   = false;
  status_busy = false;
}

const Accepted* request_of(int slice, int core, int txn, uint64_t before) {
  const Accepted* found = nullptr;
  for (const Accepted& request : accepted)
    if (request.slice == slice && request.core == core && request.txn == txn && request.cycle <= before) found = &request;
  return found;
}

const Accepted* request_to(int slice, uint64_t line, uint64_t before) {
  const Accepted* found = nullptr;
  for (const Accepted& request : accepted)
    if (request.slice == slice && request.line == line && request.cycle <= before) found = &request;
  return found;
}

// Polls SLICE_STATUS while a recovery has had all its SnpResp and no end
void poll_status() {
  if (status_busy) return;
  for (const Sweep& sweep : sweeps) {
    if (!sweep.answered_at || sweep.status_end) continue;
    int      slice  = sweep.slice;
    uint64_t issued = env->cycle;
    status_busy     = true;
    apb.read(slice_reg(slice, kRegSliceStatus), [slice, issued](uint32_t data, bool error, int) {
      status_busy = false;
      if (error || (data >> 1 & 1)) return;
      for (Sweep& open : sweeps)
        if (open.slice == slice && open.answered_at && open.answered_at < issued && !open.status_end) open.status_end = env->cycle;
    });
    return;
  }
}

void watch_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
      accepted.push_back({env->cycle, slice, PORT_GET(s_req_addr, slice, 48) >> 6, static_cast<int>(PORT_GET(s_req_src, slice, 5)),
                          static_cast<int>(PORT_GET(s_req_txn, slice, 8))});
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1)) {
      uint64_t line = PORT_GET(m_snp_addr, slice, 48) >> 6;
      if (PORT_GET(m_snp_opcode, slice, 3) == kSnpInvSet) {
        Sweep sweep;
        sweep.slice = slice;
        sweep.set   = line_set(line);
        sweep.htid  = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
        sweep.sent  = env->cycle;
        sweeps.push_back(sweep);
      } else {
        outputs.push_back({env->cycle, slice, line, -1, -1, "snoop"});
      }
    }
    if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
      for (int slot = 0; slot < 2; slot++) {
        int lane = slice * 2 + slot;
        if (!get_field(top->s_rsp_slot_valid, lane, 1) || get_field(top->s_rsp_opcode, lane * 2, 2) != kSnpResp) continue;
        int htid   = static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits));
        int source = static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5));
        for (Sweep& sweep : sweeps) {
          if (sweep.slice != slice || sweep.htid != htid || sweep.answered_at || (sweep.answered >> source & 1)) continue;
          sweep.answered |= 1u << source;
          if (sweep.answered != 0xffffffffu) break;
          sweep.answered_at = env->cycle;

          // A later detection must raise irq_error again
          apb.write(kRegIrqStatus, 1u << kErrSfUncorr);
          break;
        }
      }
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
      int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
      if (opcode != kRetryAck && opcode != kPCrdGrant)
        outputs.push_back({env->cycle, slice, 0, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)), static_cast<int>(PORT_GET(m_rsp_txn, slice, 8)), out_response_name(opcode)});
    }
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
      outputs.push_back({env->cycle, slice, 0, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)), static_cast<int>(PORT_GET(m_dat_txn, slice, 8)), "data"});
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
      outputs.push_back({env->cycle, slice, PORT_GET(m_axi_araddr, slice, 48) >> 6, -1, -1, "AR"});
  }
  bool irq = top->irq_error;
  if (irq && !irq_level) {
    irq_rises.push_back(env->cycle);
    if (sweep_signal) env->signals.insert(sweep_signal);
  }
  irq_level = irq;
  poll_status();
}

struct Timing {
  uint64_t    start = 0;
  uint64_t    end   = 0;
  const char* start_by = "none";
  const char* end_by   = "none";
};

// Start and end of one recovery, or zero where the ports show none
Timing time_sweep(const Sweep& sweep) {
  Timing timing;
  const Applied* upset = nullptr;
  for (const Applied& candidate : applied)
    if (candidate.slice == sweep.slice && candidate.set == sweep.set && candidate.cycle < sweep.sent) upset = &candidate;
  if (!upset) return timing;
  if (upset->live) {
    timing.start    = upset->cycle;
    timing.start_by = "upset with a request in flight";
  }
  for (const Accepted& request : accepted) {
    if (timing.start || request.slice != sweep.slice || line_set(request.line) != sweep.set || request.cycle < upset->cycle) continue;
    timing.start    = request.cycle;
    timing.start_by = "s_req";
  }
  for (uint64_t rise : irq_rises) {
    if (rise < upset->cycle) continue;
    if (!timing.start || rise < timing.start) {
      timing.start    = rise;
      timing.start_by = "irq_error";
    }
    break;
  }

  if (!sweep.answered_at) return timing;
  for (const Output& output : outputs) {
    if (output.slice != sweep.slice || output.cycle <= sweep.answered_at) continue;
    const Accepted* request = output.core >= 0 ? request_of(output.slice, output.core, output.txn, sweep.answered_at)
                                               : request_to(output.slice, output.line, sweep.answered_at);
    if (!request || line_set(request->line) != sweep.set) continue;
    if (output.core >= 0 && request_of(output.slice, output.core, output.txn, output.cycle) != request) continue;
    timing.end    = output.cycle;
    timing.end_by = output.what;
    break;
  }
  if (sweep.status_end && (!timing.end || sweep.status_end < timing.end)) {
    timing.end    = sweep.status_end;
    timing.end_by = "SLICE_STATUS.RECOVERING clear";
  }
  return timing;
}

// Every recovery of the slice is timed and held to the bound
void check_sweeps(int slice, size_t want, uint64_t& longest) {
  size_t seen = 0;
  longest     = 0;
  for (const Sweep& sweep : sweeps) {
    if (sweep.slice != slice) {
      env->fail("slice %d sent SnpInvalidateSet for set %d, and no set of it was upset", sweep.slice, sweep.set);
      continue;
    }
    seen++;
    Timing timing = time_sweep(sweep);
    printf("RECOVERY slice %d set %d start %llu (%s) SnpInvalidateSet %llu last SnpResp %llu end %llu (%s)\n", sweep.slice, sweep.set,
           (unsigned long long)timing.start, timing.start_by, (unsigned long long)sweep.sent, (unsigned long long)sweep.answered_at,
           (unsigned long long)timing.end, timing.end_by);
    if (!timing.start) env->fail("no port event marks the detection before SnpInvalidateSet of set %d", sweep.set);
    if (!sweep.answered_at) env->fail("SnpInvalidateSet of set %d did not get 32 SnpResp", sweep.set);
    if (!timing.end) env->fail("no port event marks the release of set %d", sweep.set);
    if (!timing.start || !timing.end) continue;
    uint64_t took = timing.end - timing.start;
    if (took > longest) longest = took;
    if (took > kRecoverBound) env->fail("set recovery of set %d took %llu cycles at the ports, above the %d-cycle target", sweep.set, (unsigned long long)took, kRecoverBound);
  }
  if (want && seen != want) env->fail("%zu SnpInvalidateSet from slice %d, expected %zu", seen, slice, want);
  if (!seen) env->fail("slice %d recovered no set", slice);
}

void start_watch() {
  clear_watch();
  sweep_signal     = 0;
  env->sample_hook = watch_ports;
}

// Two adjacent bits of one entry make it uncorrectable
void arm_double_upset(int slice, int set, int way) {
  Upset upset;
  upset.armed = true;
  upset.slice = slice;
  upset.set   = set;
  upset.first = way * code_width() + 3;
  upset.count = 2;
  upsets.push_back(upset);
}

// ----------------------------------------------------------------------------
// Recovery of a set with dirty and clean lines
// ----------------------------------------------------------------------------
constexpr int      kRecoverSlice = 3;
constexpr int      kRecoverSet   = 40 % TB_SF_SETS;
constexpr uint64_t kUpsetCycle   = 4000;
constexpr uint64_t kRequestCycle = 4100;

std::vector<uint64_t> recover_lines;

// Six cores hold a line each dirty and three hold lines clean. After the
// upset, requests to lines of the set wait for the recovery and then read the
// dirty data back from memory, which the reference model checks.
void setup_recover_set() {
  upsets.clear();
  recover_lines.clear();
  start_watch();
  for (int i = 0; i < 9; i++) {
    recover_lines.push_back(make_line(kRecoverSlice, kRecoverSet, static_cast<uint64_t>(500 + i)));
  }
  for (int core = 0; core < 6; core++) on(core).store(recover_lines[core], 1).fence();
  on(6).load(recover_lines[6]);
  on(7).load(recover_lines[7]);
  on(8).load(recover_lines[8]);
  on(9).load(recover_lines[8]);

  on(10).until(kRequestCycle).load(recover_lines[0], 1).load(recover_lines[6]);
  on(11).until(kRequestCycle).store(recover_lines[1], 2).fence();
  on(12).until(kRequestCycle + 5).load(recover_lines[2], 1).load(recover_lines[8]);
  on(13).until(kRequestCycle + 5).load(recover_lines[5], 1);
  on(14).until(kRequestCycle + 30).load(make_line(kRecoverSlice, (kRecoverSet + 1) % TB_SF_SETS, 900));
}

void recover_set_cycle() {
  if (env->cycle == kUpsetCycle) arm_double_upset(kRecoverSlice, kRecoverSet, 0);
}

void check_recover_set() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 1, longest);
  printf("FIGURE %-22s %llu cycles at the ports, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
}

// Two sets of one slice fail together. The second is marked while the first
// recovers and is recovered after it.
constexpr int kSecondSet = 41 % TB_SF_SETS;

void setup_recover_two_sets() {
  setup_recover_set();
  for (int i = 0; i < 4; i++) {
    uint64_t line = make_line(kRecoverSlice, kSecondSet, static_cast<uint64_t>(600 + i));
    recover_lines.push_back(line);
    on(16 + i).store(line, 1).fence();
    on(20 + i).until(kRequestCycle + 2).load(line, 1);
  }
}

void recover_two_sets_cycle() {
  if (env->cycle == kUpsetCycle) {
    arm_double_upset(kRecoverSlice, kRecoverSet, 0);
    arm_double_upset(kRecoverSlice, kSecondSet, 5);
  }
}

void check_recover_two_sets() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 2, longest);
  printf("FIGURE %-22s %llu cycles at the ports for the later set, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
}

// Random loads, stores and flushes from 16 cores to three sets of one slice,
// with an entry of one of those sets upset every 1,000 cycles. An upset that
// lands on a row with a write still queued is overwritten and never seen, so
// the test asks for at least one recovery.
constexpr int kRandomSets = 3;

void setup_recover_random() {
  upsets.clear();
  start_watch();
  std::vector<uint64_t> lines;
  for (int set = 0; set < kRandomSets; set++)
    for (int tag = 0; tag < 10; tag++)
      lines.push_back(make_line(kRecoverSlice, (60 + set) % TB_SF_SETS, static_cast<uint64_t>(800 + tag)));
  for (int core = 0; core < 16; core++) {
    Steps steps = on(core);
    for (int op = 0; op < env->config.ops; op++) {
      uint64_t line = lines[static_cast<size_t>(env->random.range(0, static_cast<int>(lines.size()) - 1))];
      int      kind = env->random.range(0, 9);
      if (kind < 5)
        steps.load(line, env->random.range(0, 7));
      else if (kind < 9)
        steps.store(line, env->random.range(0, 7));
      else
        steps.flush(line);
      if (env->random.chance(0.3)) steps.wait(env->random.range(1, 40));
    }
  }
}

void recover_random_cycle() {
  if (env->cycle % 1000 == 700)
    arm_double_upset(kRecoverSlice, (60 + static_cast<int>(env->cycle / 1000) % kRandomSets) % TB_SF_SETS,
                     static_cast<int>(env->cycle / 1000) % kWays);
}

void check_recover_random() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 0, longest);
  printf("FIGURE %-22s %zu recoveries, longest %llu cycles at the ports, target <= %d\n", "set recovery", sweeps.size(), (unsigned long long)longest,
         kRecoverBound);
}

// Recovery started by the scrubber. Lines of one set are stored and loaded,
// and nothing touches the set after its entry is upset, so only a scrub read
// (one every 1,024 cycles after reset) can find it. A load to the set is sent
// when irq_error rises, so that a parked request marks the release at the
// ports. The lines are read back after the release, which the reference model
// checks.
constexpr int      kScrubSet          = 6 % TB_SF_SETS;
constexpr uint64_t kScrubUpsetCycle   = 3000;
constexpr uint64_t kScrubRequestCycle = 12000;

void setup_recover_scrub() {
  upsets.clear();
  recover_lines.clear();
  start_watch();
  sweep_signal = program_signal();
  for (int i = 0; i < 9; i++)
    recover_lines.push_back(make_line(kRecoverSlice, kScrubSet, static_cast<uint64_t>(550 + i)));
  for (int core = 0; core < 6; core++) on(core).store(recover_lines[core], 1).fence();
  on(6).load(recover_lines[6]);
  on(7).load(recover_lines[7]);
  Operation detected;
  detected.kind  = Operation::Await;
  detected.count = sweep_signal;
  env->cores[8].program.push_back(detected);
  on(8).load(recover_lines[8]);
  for (int core = 0; core < 6; core++) on(10 + core).until(kScrubRequestCycle).load(recover_lines[core], 1);
}

void recover_scrub_cycle() {
  if (env->cycle == kScrubUpsetCycle) arm_double_upset(kRecoverSlice, kScrubSet, 0);
}

void check_recover_scrub() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 1, longest);
  printf("FIGURE %-22s %llu cycles at the ports, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
  if (sweeps.size() != 1) return;
  Timing timing = time_sweep(sweeps.front());
  if (std::strcmp(timing.start_by, "irq_error") != 0) env->fail("the recovery did not start at the scrubber's detection (started by %s)", timing.start_by);
  if (timing.start <= kScrubUpsetCycle || timing.end >= kScrubRequestCycle)
    env->fail("recovery from %llu to %llu, not between the upset and the next request to the set", (unsigned long long)timing.start,
              (unsigned long long)timing.end);
}

// A third failing set is found by the scrubber while two others, found by
// lookups, hold both marks. The sequencer cannot mark it, so that read counts
// nothing, and the scrubber must read the set again at its next read. Without
// that second read the set would wait a full scrub round of 256 x 1,024 cycles.
// Core 28 holds every snoop answer until kSlowUntil, so the first recovery
// still waits for its SnpResp when the scrubber reaches the third set.
constexpr int      kThirdSet         = 7 % TB_SF_SETS;
constexpr uint64_t kMarkUpsetCycle   = 8000;
constexpr uint64_t kMarkRequestCycle = 8140;
constexpr int      kSlowCore         = 28;
constexpr uint64_t kSlowUntil        = 8800;
constexpr uint64_t kScrubInterval    = 0x400;

// The release follows the last SnpResp by a few cycles, a lookup follows the
// s_req handshake of a request with nothing ahead of it on its line within
// kLookupTime, and a count read starts kReadMargin after the scrub read it
// looks for
constexpr uint64_t kReleaseMargin = 64;
constexpr uint64_t kLookupTime    = 100;
constexpr uint64_t kReadMargin    = 150;

struct CountRead {
  uint64_t due    = 0;
  uint64_t issued = 0;
  uint64_t done   = 0;
  uint32_t count  = 0;
  bool     error  = false;
};

CountRead marks_held;
CountRead read_again;
uint64_t  first_answer = 0;

// Scrub reads of one set are due at the end of initialization plus RATE
// cycles, then every RATE cycles while the scrubber stays on that set
uint64_t third_set_due() {
  uint64_t init_end = env->reset_end + env->stats.init_cycles[kRecoverSlice];
  return init_end + static_cast<uint64_t>(kThirdSet + 1) * kScrubInterval;
}

void issue_count_read(CountRead& read) {
  read.issued = env->cycle;
  apb.read(err_count(kRecoverSlice, kErrSfUncorr), [&read](uint32_t data, bool error, int) {
    read.done  = env->cycle;
    read.count = data;
    read.error = error;
  });
}

void setup_recover_scrub_third() {
  upsets.clear();
  start_watch();
  marks_held   = CountRead{};
  read_again   = CountRead{};
  first_answer = 0;
  const int sets[3] = {kRecoverSet, kSecondSet, kThirdSet};
  for (int set = 0; set < 3; set++) {
    uint64_t again = set < 2 ? kMarkRequestCycle + static_cast<uint64_t>(set) : kScrubRequestCycle;
    for (int i = 0; i < 4; i++) {
      uint64_t line = make_line(kRecoverSlice, sets[set], static_cast<uint64_t>(650 + 10 * set + i));
      on(8 * set + i).store(line, 1).fence();
      on(8 * set + 4 + i).until(again).load(line, 1);
    }
  }
}

void recover_scrub_third_cycle() {
  if (env->cycle == kScrubUpsetCycle) arm_double_upset(kRecoverSlice, kThirdSet, 0);
  if (env->cycle == kMarkUpsetCycle) {
    arm_double_upset(kRecoverSlice, kRecoverSet, 0);
    arm_double_upset(kRecoverSlice, kSecondSet, 5);
    env->cores[kSlowCore].snoops_held_until = kSlowUntil;
  }
  if (env->in_reset || !env->crossbar.initialized(kRecoverSlice)) return;

  // One count read while both marks are held, after the third set's read was due
  uint64_t due = third_set_due();
  if (!marks_held.issued && env->cycle == due + kReadMargin) {
    marks_held.due = due;
    issue_count_read(marks_held);
  }

  // The next read of the set that is due once the first release has been made
  if (!first_answer)
    for (const Sweep& sweep : sweeps)
      if (sweep.slice == kRecoverSlice && sweep.answered_at) {
        first_answer = sweep.answered_at;
        break;
      }
  if (first_answer && !read_again.due) {
    read_again.due = due;
    while (read_again.due < first_answer + kReleaseMargin) read_again.due += kScrubInterval;
  }
  if (read_again.due && !read_again.issued && env->cycle == read_again.due + kReadMargin) issue_count_read(read_again);
}

void check_recover_scrub_third() {
  const int order[3] = {kRecoverSet, kSecondSet, kThirdSet};
  for (const Sweep& sweep : sweeps) {
    printf("RECOVERY slice %d set %d SnpInvalidateSet %llu last SnpResp %llu\n", sweep.slice, sweep.set, (unsigned long long)sweep.sent,
           (unsigned long long)sweep.answered_at);
    if (sweep.slice != kRecoverSlice) env->fail("slice %d sent SnpInvalidateSet for set %d, and no set of it was upset", sweep.slice, sweep.set);
    if (!sweep.answered_at) env->fail("SnpInvalidateSet of set %d did not get 32 SnpResp", sweep.set);
  }
  if (sweeps.size() != 3) env->fail("%zu SnpInvalidateSet for three uncorrectable sets", sweeps.size());
  printf("RECOVERY third set's scrub read due at %llu, SF_UNCORR %u read at %llu; next read due at %llu, SF_UNCORR %u read at %llu\n",
         (unsigned long long)marks_held.due, marks_held.count, (unsigned long long)marks_held.done, (unsigned long long)read_again.due,
         read_again.count, (unsigned long long)read_again.done);

  // The two sets found by lookups first, in either order, then the third
  if (sweeps.size() == 3) {
    bool first_two = (sweeps[0].set == order[0] && sweeps[1].set == order[1]) || (sweeps[0].set == order[1] && sweeps[1].set == order[0]);
    if (!first_two || sweeps[2].set != kThirdSet)
      env->fail("sets recovered in the order %d, %d, %d, expected %d and %d, then %d", sweeps[0].set, sweeps[1].set, sweeps[2].set, order[0],
                order[1], kThirdSet);
  }
  for (const Sweep& sweep : sweeps)
    if (sweep.answered_at >= kScrubRequestCycle)
      env->fail("set %d was released after cycle %llu, when its lines were requested again", sweep.set, (unsigned long long)kScrubRequestCycle);

  // Both marks held at the third set's read: the first two sets were
  // requested before it and no recovery had had all its SnpResp
  uint64_t requested[2] = {};
  for (const Accepted& request : accepted)
    for (int set = 0; set < 2; set++)
      if (request.slice == kRecoverSlice && line_set(request.line) == order[set] && request.cycle >= kMarkUpsetCycle && !requested[set])
        requested[set] = request.cycle;
  if (!requested[0] || !requested[1] || std::max(requested[0], requested[1]) + kLookupTime > marks_held.due)
    env->fail("the first two sets were not both requested by cycle %llu, before the third set's scrub read", (unsigned long long)(marks_held.due - kLookupTime));
  if (!first_answer || first_answer <= marks_held.done)
    env->fail("the first recovery had all its SnpResp at cycle %llu, before the count read that ended at %llu", (unsigned long long)first_answer,
              (unsigned long long)marks_held.done);

  // That read counted nothing, and the next one due after the release did
  if (!marks_held.done || marks_held.error) env->fail("the SF_UNCORR count read after the third set's scrub read did not complete");
  else if (marks_held.count != 2) env->fail("SF_UNCORR %u after the scrubber found a third set while both marks were held, expected 2", marks_held.count);
  if (!read_again.done || read_again.error) env->fail("the SF_UNCORR count read after the next scrub read of the third set did not complete");
  else if (read_again.count != 3) env->fail("SF_UNCORR %u after the next scrub read of the third set, expected 3", read_again.count);
}

// ----------------------------------------------------------------------------
// Full-set retry
// ----------------------------------------------------------------------------
// Twelve cores take the twelve ways of one set with ReadUnique, and more cores
// then miss in the set while those trackers still wait for memory, so some of
// them must be answered with RetryAck and sent again.
void setup_full_set() {
  int slice = 6;
  int set   = 23 % TB_SF_SETS;
  for (int core = 0; core < 20; core++) {
    uint64_t line = make_line(slice, set, static_cast<uint64_t>(700 + core));
    on(core).until(200).store(line, 1).fence().load(line, 1);
  }
}

void configure_full_set(Config& config) {
  config.max_cycles = 60000;
  config.mem_jitter = 0;
}

}  // namespace

// ----------------------------------------------------------------------------
// Upsets for other scenarios
// ----------------------------------------------------------------------------
void recovery_log_clear() {
  upsets.clear();
  start_watch();
}

// An upset made through INJ_CTRL lands on the next write of the snoop filter,
// so the write that arms it stands for the upset
void recovery_note_injection(int slice, int set) {
  bool live = false;
  for (const Accepted& request : accepted)
    if (request.slice == slice && line_set(request.line) == set && env->reference.line_active(request.line)) live = true;
  applied.push_back({env->cycle, slice, set, live});
}

uint64_t recovery_check(int slice, size_t want) {
  uint64_t longest = 0;
  check_sweeps(slice, want, longest);
  return longest;
}

void upset_sf_entry(int slice, int set, int way) { arm_double_upset(slice, set, way); }

// One flipped bit leaves the entry correctable
void upset_sf_bit(int slice, int set, int way) {
  Upset upset;
  upset.armed = true;
  upset.slice = slice;
  upset.set   = set;
  upset.first = way * code_width() + 5;
  upset.count = 1;
  upsets.push_back(upset);
}

// Sets of the slice's SnpInvalidateSet messages in order, with the cycle of
// the last SnpResp, or zero while one is missing
std::vector<std::pair<int, uint64_t>> recovery_sweeps(int slice) {
  std::vector<std::pair<int, uint64_t>> list;
  for (const Sweep& sweep : sweeps)
    if (sweep.slice == slice) list.push_back({sweep.set, sweep.answered_at});
  return list;
}

// First s_req handshake of a request to the set at or after a cycle, or zero
uint64_t recovery_first_request(int slice, int set, uint64_t after) {
  for (const Accepted& request : accepted)
    if (request.slice == slice && line_set(request.line) == set && request.cycle >= after) return request.cycle;
  return 0;
}

// Recoveries seen at the ports: SnpInvalidateSet answered by all 32 cores
int recovery_releases(int slice) {
  int count = 0;
  for (const Sweep& sweep : sweeps) count += sweep.slice == slice && sweep.answered_at != 0;
  return count;
}

// ----------------------------------------------------------------------------
// DPI
// ----------------------------------------------------------------------------
extern "C" int tb_upset_register(const char* path) {
  std::string text(path);
  banks.push_back({index_after(text, "g_slice["), index_after(text, "g_bank[")});
  return static_cast<int>(banks.size()) - 1;
}

extern "C" int tb_upset_poll(int id, int* row, int* first, int* count) {
  const RamBank& bank = banks[static_cast<size_t>(id)];
  for (Upset& upset : upsets) {
    if (!upset.armed || upset.slice != bank.slice || (upset.set & 3) != bank.bank) continue;
    upset.armed = false;
    bool live   = false;
    for (const Accepted& request : accepted)
      if (request.slice == upset.slice && line_set(request.line) == upset.set && env->reference.line_active(request.line)) live = true;
    applied.push_back({env->cycle, upset.slice, upset.set, live});
    env->reference.on_sf_upset(upset.slice, upset.set);
    *row        = upset.set >> 2;
    *first      = upset.first;
    *count      = upset.count;
    return 1;
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_recover_tests(std::vector<TestCase>& tests) {
  TestCase test{};
  test.name       = "recover_set";
  test.configure  = [](Config& config) { config.max_cycles = 60000; };
  test.setup      = setup_recover_set;
  test.each_cycle = recover_set_cycle;
  test.check      = check_recover_set;
  test.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(test);

  TestCase two{};
  two.name       = "recover_two_sets";
  two.configure  = [](Config& config) { config.max_cycles = 60000; };
  two.setup      = setup_recover_two_sets;
  two.each_cycle = recover_two_sets_cycle;
  two.check      = check_recover_two_sets;
  two.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(two);

  TestCase random{};
  random.name       = "recover_random";
  random.configure  = [](Config& config) {
    config.max_cycles = 200000;
    config.ops        = 500;
  };
  random.setup      = setup_recover_random;
  random.each_cycle = recover_random_cycle;
  random.check      = check_recover_random;
  random.covers     = {"SnpInvalidateSet"};
  tests.push_back(random);

  TestCase scrub{};
  scrub.name       = "recover_scrub";
  scrub.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.watchdog   = 40000;
  };
  scrub.setup      = setup_recover_scrub;
  scrub.each_cycle = recover_scrub_cycle;
  scrub.check      = check_recover_scrub;
  scrub.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(scrub);

  TestCase third{};
  third.name       = "recover_scrub_third";
  third.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.watchdog   = 40000;
  };
  third.setup      = setup_recover_scrub_third;
  third.each_cycle = recover_scrub_third_cycle;
  third.check      = check_recover_scrub_third;
  third.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(third);

  TestCase full{};
  full.name      = "full_set_retry";
  full.configure = configure_full_set;
  full.setup     = setup_full_set;
  full.covers    = {"RetryAck", "request resent with a reservation"};
  tests.push_back(full);
}
