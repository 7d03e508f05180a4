// ============================================================================
// tb_tests_retry.cpp
// Retry path filled behind a held m_rsp
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice       = 5;
constexpr int      kHotSet      = 91 % TB_SF_SETS;
constexpr uint64_t kStart       = 300;
constexpr int      kHoldMin     = 120;
constexpr int      kHoldMax     = 240;
constexpr int      kOpenMin     = 30;
constexpr int      kOpenMax     = 90;
constexpr int      kRetryWait   = 16;
constexpr int      kWantPending = 4;

// ----------------------------------------------------------------------------
// Lines and programs
// ----------------------------------------------------------------------------
uint64_t hot_line(int core, int index) { return make_line(kSlice, kHotSet, static_cast<uint64_t>(4000 + core * 64 + index)); }

int flood_count = 0;

uint64_t flood_line() {
  int n   = flood_count++;
  int set = n % TB_SF_SETS;
  if (set == kHotSet) set = (set + 1) % TB_SF_SETS;
  return make_line(kSlice, set, static_cast<uint64_t>(4100 + n / TB_SF_SETS));
}

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x50) << 48) | (stamp++ * 0x01000001ull); }

// ----------------------------------------------------------------------------
// Port record of the watched slice
// ----------------------------------------------------------------------------
struct Sent {
  int      core    = 0;
  int      txn     = 0;
  int      opcode  = 0;
  int      cls     = 0;
  uint64_t line    = 0;
  bool     resv    = false;
  uint64_t arrived = 0;
  uint64_t freed   = 0;
  uint64_t head    = 0;
  uint64_t retried = 0;
  bool     granted = false;
  bool     done    = false;
};

struct Watch {
  std::vector<Sent>                     sent;
  std::map<std::pair<int, int>, size_t> open;
  std::vector<size_t>                   buffer[kClasses];
  uint64_t                              credit_pulses[kClasses] = {};

  // Reservation counts by core and class, and the PCrdGrants each other
  // core has had since a waiting core last joined its class queue
  int retries[kCores][kClasses]              = {};
  int grants[kCores][kClasses]               = {};
  int reserved_sent[kCores][kClasses]        = {};
  int passed[kClasses][kCores][kCores]       = {};
  int forwards                               = 0;

  // Credits of every slice: pulses and credited transfers
  uint64_t req_pulses[kSlices][kClasses] = {};
  uint64_t req_used[kSlices][kClasses]   = {};
  uint64_t rsp_pulses[kSlices]           = {};
  uint64_t rsp_used[kSlices]             = {};
  uint64_t dat_pulses[kSlices]           = {};
  uint64_t dat_used[kSlices]             = {};

  // m_rsp hold schedule and what it showed
  bool     holding       = false;
  uint64_t phase_end     = 0;
  int      holds         = 0;
  bool     was_held      = false;
  int      held_run      = 0;
  int      longest_held  = 0;
  bool     in_burst      = false;
  int      burst_retries = 0;
  int      burst_run     = 0;
  int      best_burst    = 0;
  int      best_run      = 0;
};

std::shared_ptr<Watch> watch;

Sent* open_request(int core, int txn, const char* what) {
  auto found = watch->open.find({core, txn});
  if (found == watch->open.end()) {
    env->fail("%s to core %d txn %d names no open request of slice %d", what, core, txn, kSlice);
    return nullptr;
  }
  return &watch->sent[found->second];
}

void complete(int core, int txn, const char* what) {
  Sent* request = open_request(core, txn, what);
  if (!request) return;
  request->done = true;
  watch->open.erase({core, txn});
}

// ----------------------------------------------------------------------------
// Age order of PCrdGrant
// ----------------------------------------------------------------------------
// While a core waits in its class queue, each other core can be served at
// most once before it, because a served core with retries left goes back to
// the tail.
void join_queue(int core, int cls) {
  for (int other = 0; other < kCores; other++) watch->passed[cls][core][other] = 0;
}

void note_grant(int core, int cls) {
  Watch& w = *watch;
  for (int waiting = 0; waiting < kCores; waiting++) {
    if (waiting == core || w.retries[waiting][cls] <= w.grants[waiting][cls]) continue;
    if (++w.passed[cls][waiting][core] > 1)
      env->fail("core %d got a second class %d PCrdGrant while core %d waited in the age order", core, cls, waiting);
  }
  w.grants[core][cls]++;
  if (w.grants[core][cls] > w.retries[core][cls])
    env->fail("PCrdGrant class %d to core %d, which has %d RetryAcks and %d PCrdGrants", cls, core, w.retries[core][cls], w.grants[core][cls] - 1);
  join_queue(core, cls);
}

// ----------------------------------------------------------------------------
// Hold schedule
// ----------------------------------------------------------------------------
void schedule_hold() {
  Watch& w = *watch;
  if (env->cycle < kStart || env->cycle < w.phase_end) return;
  w.holding             = !w.holding;
  w.holds              += w.holding;
  w.phase_end           = env->cycle + static_cast<uint64_t>(w.holding ? env->random.range(kHoldMin, kHoldMax) : env->random.range(kOpenMin, kOpenMax));
  env->config.rsp_ready = w.holding ? 0.0 : 1.0;
}

// ----------------------------------------------------------------------------
// Sampling
// ----------------------------------------------------------------------------
void count_credits(Vcvh_top* top) {
  Watch& w = *watch;
  for (int slice = 0; slice < kSlices; slice++) {
    uint64_t req_crd = PORT_GET(s_req_crd, slice, 3);
    for (int cls = 0; cls < kClasses; cls++) w.req_pulses[slice][cls] += (req_crd >> cls) & 1;
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
      w.req_used[slice][request_class(static_cast<int>(PORT_GET(s_req_opcode, slice, 4)))]++;
    w.rsp_pulses[slice] += PORT_GET(s_rsp_crd, slice, 1);
    w.rsp_used[slice] += PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1);
    w.dat_pulses[slice] += PORT_GET(s_dat_crd, slice, 1);
    w.dat_used[slice] += PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_beat, slice, 1);
  }
}

void sample_request(Vcvh_top* top) {
  Watch& w = *watch;
  int    k = kSlice;
  if (PORT_GET(s_req_valid, k, 1) && PORT_GET(s_req_ready, k, 1)) {
    Sent request;
    request.core    = static_cast<int>(PORT_GET(s_req_src, k, 5));
    request.txn     = static_cast<int>(PORT_GET(s_req_txn, k, 8));
    request.opcode  = static_cast<int>(PORT_GET(s_req_opcode, k, 4));
    request.cls     = request_class(request.opcode);
    request.line    = PORT_GET(s_req_addr, k, 48) >> 6;
    request.resv    = PORT_GET(s_req_resv, k, 1) != 0;
    request.arrived = env->cycle;
    if (w.open.count({request.core, request.txn}))
      env->fail("core %d sent txn %d to slice %d while the txn was still open", request.core, request.txn, k);
    if (request.resv && ++w.reserved_sent[request.core][request.cls] > w.grants[request.core][request.cls])
      env->fail("core %d sent a class %d request with s_req_resv and no PCrdGrant left", request.core, request.cls);
    w.open[{request.core, request.txn}] = w.sent.size();
    w.buffer[request.cls].push_back(w.sent.size());
    w.sent.push_back(request);
  }

  // Each class buffer frees in arrival order, so a credit pulse past the
  // initial ones frees the oldest request still in it
  uint64_t req_crd = PORT_GET(s_req_crd, k, 3);
  for (int cls = 0; cls < kClasses; cls++) {
    if (!((req_crd >> cls) & 1) || ++w.credit_pulses[cls] <= static_cast<uint64_t>(kReqCredits[cls])) continue;
    if (w.buffer[cls].empty()) {
      env->fail("slice %d returned a class %d credit with no request in its buffer", k, cls);
      continue;
    }
    size_t index = w.buffer[cls].front();
    w.buffer[cls].erase(w.buffer[cls].begin());
    Sent& request = w.sent[index];
    request.freed = env->cycle;
    request.head  = request.arrived;
    for (size_t before = index; before-- > 0;)
      if (w.sent[before].cls == cls) {
        request.head = std::max(request.arrived, w.sent[before].freed);
        break;
      }
  }
}

void sample_response(Vcvh_top* top) {
  Watch& w      = *watch;
  int    k      = kSlice;
  bool   valid  = PORT_GET(m_rsp_valid, k, 1) != 0;
  bool   ready  = PORT_GET(m_rsp_ready, k, 1) != 0;
  int    opcode = static_cast<int>(PORT_GET(m_rsp_opcode, k, 3));

  // RetryAck held on the port, and the run of messages after a release
  if (valid && !ready && opcode == kRetryAck) {
    w.longest_held = std::max(w.longest_held, ++w.held_run);
  } else {
    w.held_run = 0;
  }
  if (valid && ready && w.was_held) {
    w.in_burst      = true;
    w.burst_retries = 0;
    w.burst_run     = 0;
  }
  if (w.in_burst && !(valid && ready)) w.in_burst = false;
  if (w.in_burst) {
    w.burst_run = opcode == kRetryAck ? w.burst_run + 1 : 0;
    w.burst_retries += opcode == kRetryAck;
    w.best_burst = std::max(w.best_burst, w.burst_retries);
    w.best_run   = std::max(w.best_run, w.burst_run);
  }
  w.was_held = valid && !ready;
  if (!valid || !ready) return;

  int core = static_cast<int>(PORT_GET(m_rsp_tgt, k, 5));
  int txn  = static_cast<int>(PORT_GET(m_rsp_txn, k, 8));
  int cls  = static_cast<int>(PORT_GET(m_rsp_class, k, 2));
  switch (opcode) {
    case kRetryAck: {
      Sent* request = open_request(core, txn, "RetryAck");
      if (!request) return;
      if (cls != request->cls) env->fail("RetryAck class %d to core %d txn %d, a %s of class %d", cls, core, txn, request_name(request->opcode), request->cls);
      if (request->granted) env->fail("RetryAck to core %d txn %d after its Grant", core, txn);
      if (request->resv) env->fail("RetryAck to core %d txn %d, which used a reservation", core, txn);
      request->retried = env->cycle;
      w.open.erase({core, txn});
      if (request->cls < kClasses) {
        if (w.retries[core][request->cls]++ == w.grants[core][request->cls]) join_queue(core, request->cls);
      }
      break;
    }
    case kPCrdGrant:
      if (cls >= kClasses)
        env->fail("PCrdGrant to core %d names class %d", core, cls);
      else
        note_grant(core, cls);
      break;
    case kGrant: {
      Sent* request = open_request(core, txn, "Grant");
      if (request && request->granted) env->fail("second Grant to core %d txn %d", core, txn);
      if (request) request->granted = true;
      break;
    }
    case kWriteDataGo:
      open_request(core, txn, "WriteDataGo");
      break;
    case kComp:
    case kCompUpgrade:
      complete(core, txn, out_response_name(opcode));
      break;
    default:
      env->fail("m_rsp opcode %d to core %d", opcode, core);
  }
}

void sample_ports() {
  if (env->in_reset || !watch) return;
  Vcvh_top* top = env->top;
  int       k   = kSlice;
  count_credits(top);
  sample_request(top);
  sample_response(top);

  // CompData and AtomicData complete at their first beat, forwards at the snoop
  if (PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1) && !PORT_GET(m_dat_beat, k, 1))
    complete(static_cast<int>(PORT_GET(m_dat_tgt, k, 5)), static_cast<int>(PORT_GET(m_dat_txn, k, 8)),
             PORT_GET(m_dat_opcode, k, 1) == kAtomicData ? "AtomicData" : "CompData");
  if (PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1)) {
    int opcode = static_cast<int>(PORT_GET(m_snp_opcode, k, 3));
    if (opcode == kSnpSharedFwd || opcode == kSnpUniqueFwd) {
      watch->forwards++;
      complete(static_cast<int>(PORT_GET(m_snp_fwd_core, k, 5)), static_cast<int>(PORT_GET(m_snp_fwd_txn, k, 8)), snoop_name(opcode));
    }
  }
  schedule_hold();
}

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
// Every fourth operation of a core is a store to a line of its own in one
// set, so the set fills with Grants that cannot leave while m_rsp is held
// and later misses to it are retried. The prefetches to other sets use up
// the trackers meanwhile.
void setup_retry_queue_full() {
  watch            = std::make_shared<Watch>();
  flood_count      = 0;
  env->sample_hook = sample_ports;
  for (int core = 0; core < kCores; core++) {
    push_op(core, make_op(Operation::WaitUntil, 0, 0, kStart + static_cast<uint64_t>(core % 8)));
    for (int i = 0; i < env->config.ops; i++) {
      if (i % 4 == 0)
        push_op(core, store(hot_line(core, i / 4), core % kWords, value_of(core)));
      else
        push_op(core, make_op(Operation::LoadAhead, flood_line()));
    }
  }
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void check_credits() {
  const Watch& w = *watch;
  for (int slice = 0; slice < kSlices; slice++) {
    for (int cls = 0; cls < kClasses; cls++)
      if (w.req_pulses[slice][cls] != w.req_used[slice][cls] + static_cast<uint64_t>(kReqCredits[cls]))
        env->fail("slice %d class %d: %llu credit pulses for %llu requests, %d credits lost", slice, cls, (unsigned long long)w.req_pulses[slice][cls],
                  (unsigned long long)w.req_used[slice][cls],
                  static_cast<int>(w.req_used[slice][cls] + static_cast<uint64_t>(kReqCredits[cls]) - w.req_pulses[slice][cls]));
    if (w.rsp_pulses[slice] != w.rsp_used[slice] + kRspCredits)
      env->fail("slice %d: %llu s_rsp credit pulses for %llu transfers", slice, (unsigned long long)w.rsp_pulses[slice], (unsigned long long)w.rsp_used[slice]);
    if (w.dat_pulses[slice] != w.dat_used[slice] + kDatCredits)
      env->fail("slice %d: %llu s_dat credit pulses for %llu messages", slice, (unsigned long long)w.dat_pulses[slice], (unsigned long long)w.dat_used[slice]);
  }
}

void check_requests() {
  const Watch& w = *watch;
  if (!w.open.empty()) {
    const Sent& first = w.sent[w.open.begin()->second];
    env->fail("%zu requests of slice %d never answered, first core %d txn %d %s", w.open.size(), kSlice, first.core, first.txn, request_name(first.opcode));
  }

  // Every retried request is sent again with its txn and line
  std::map<std::pair<int, int>, size_t> last;
  for (size_t index = w.sent.size(); index-- > 0;) {
    const Sent& request = w.sent[index];
    auto        later   = last.find({request.core, request.txn});
    if (request.retried && (later == last.end() || w.sent[later->second].line != request.line || w.sent[later->second].opcode != request.opcode))
      env->fail("retried %s of core %d txn %d was not sent again", request_name(request.opcode), request.core, request.txn);
    last[{request.core, request.txn}] = index;
  }

  for (int core = 0; core < kCores; core++)
    for (int cls = 0; cls < kClasses; cls++)
      if (w.retries[core][cls] != w.grants[core][cls] || w.grants[core][cls] != w.reserved_sent[core][cls])
        env->fail("core %d class %d: %d RetryAcks, %d PCrdGrants, %d requests with s_req_resv", core, cls, w.retries[core][cls], w.grants[core][cls],
                  w.reserved_sent[core][cls]);
}

// A retried request waits for its RetryAck from the credit pulse freeing its entry to the m_rsp handshake
void check_pending() {
  const Watch& w   = *watch;
  size_t       end = static_cast<size_t>(env->cycle) + 2;
  std::vector<int> delta(end + 1, 0), tracker_delta(end + 1, 0);
  int retried = 0, from_tracker = 0, timed_out = 0;
  for (const Sent& request : w.sent) {
    if (!request.retried) continue;
    retried++;
    if (!request.freed || request.freed >= request.retried) continue;

    // Left its buffer inside the retry wait, so it held a tracker first
    bool tracker = request.freed - request.head < static_cast<uint64_t>(kRetryWait);
    from_tracker += tracker;
    timed_out += !tracker;
    delta[request.freed]++;
    delta[request.retried]--;
    if (tracker) {
      tracker_delta[request.freed]++;
      tracker_delta[request.retried]--;
    }
  }
  std::vector<int> pending(end + 1, 0);
  int      peak = 0, tracker_peak = 0, level = 0, tracker_level = 0, stretches = 0;
  uint64_t peak_at = 0;
  for (size_t cycle = 0; cycle <= end; cycle++) {
    level += delta[cycle];
    tracker_level += tracker_delta[cycle];
    pending[cycle] = level;
    if (level >= kWantPending && (cycle == 0 || pending[cycle - 1] < kWantPending)) stretches++;
    if (level > peak) {
      peak    = level;
      peak_at = cycle;
    }
    tracker_peak = std::max(tracker_peak, tracker_level);
  }
  for (int i = 0; i < stretches; i++) env->cover("four retried requests waiting for RetryAck");

  // Heads of the read buffer held past the retry wait while RetryAcks waited
  uint64_t stall = 0;
  int      stall_pending = 0, stalls = 0;
  for (const Sent& request : w.sent) {
    if (request.cls != kClassRead || !request.freed || request.freed < request.head + kRetryWait + 2) continue;
    int lowest = peak;
    for (uint64_t cycle = request.head + kRetryWait; cycle < request.freed; cycle++) lowest = std::min(lowest, pending[cycle]);
    if (lowest < kWantPending) continue;
    stalls++;
    if (request.freed - request.head - kRetryWait > stall) {
      stall         = request.freed - request.head - kRetryWait;
      stall_pending = lowest;
    }
  }

  printf("RETRYQ slice %d: %zu requests, %d retried (%d after a tracker, %d after the %d-cycle wait), %d forwarded, %d m_rsp holds\n", kSlice,
         w.sent.size(), retried, from_tracker, timed_out, kRetryWait, w.forwards, w.holds);
  printf("RETRYQ most RetryAcks waiting %d at cycle %llu (%d of them after a tracker), %d stretches with %d or more\n", peak,
         (unsigned long long)peak_at, tracker_peak, stretches, kWantPending);
  printf("RETRYQ RetryAck held on m_rsp for up to %d cycles, after a release %d RetryAcks in one unbroken run of messages, %d of them back to back\n",
         w.longest_held, w.best_burst, w.best_run);
  if (stalls)
    printf("RETRYQ read buffer head held %llu cycles past the retry wait with %d or more RetryAcks waiting throughout (%d such heads)\n",
           (unsigned long long)stall, stall_pending, stalls);
  else
    printf("RETRYQ no read buffer head was held past the retry wait while %d RetryAcks waited\n", kWantPending);
  if (peak < kWantPending) env->fail("at most %d retried requests waited for RetryAck at once, fewer than %d", peak, kWantPending);
}

void check_retry_queue_full() {
  if (!watch) return;
  check_credits();
  check_requests();
  check_pending();
  single_completion::check_one_completion_each();
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_retry_tests(std::vector<TestCase>& tests) {
  TestCase test{};
  test.name      = "retry_queue_full";
  test.configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.outstanding = 16;
    config.mem_latency = 400;
    config.ops         = 40;
  };
  test.setup  = setup_retry_queue_full;
  test.check  = check_retry_queue_full;
  test.covers = {"RetryAck", "PCrdGrant", "request resent with a reservation", "four retried requests waiting for RetryAck"};
  tests.push_back(test);
}
