// ============================================================================
// tb_tests_ordering.cpp
// Order on a line across classes, trackers and evictions
// ============================================================================
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace configure_first {
namespace {

// ----------------------------------------------------------------------------
// Request passed by a later request of its class
// ----------------------------------------------------------------------------
// Two cores hold the filler lines dirty and keep their snoop answers, so the
// read fillers take every tracker the read class may have. The first reader
// of the pair line is retried and waits in the age order. One filler is then
// released, its tracker is reserved for that reader, and at its PCrdGrant a
// second reader sends its read of the same line. m_rsp is held from that
// PCrdGrant, so the second reader's RetryAck stays at the port while the
// first reader's resent request takes the reserved tracker and is served
// with a SnpSharedFwd. The earlier request is then answered with RetryAck.
constexpr int      kPassSlice    = 1;
constexpr int      kFillers      = TB_TRACKERS - 7;
constexpr int      kMainHolder   = 0;
constexpr int      kOneHolder    = 1;
constexpr int      kFirstFiller  = 2;
constexpr int      kFillerCores  = 4;
constexpr int      kPairOwner    = 6;
constexpr int      kFirstReader  = 8;
constexpr int      kSecondReader = 9;
constexpr int      kPairWord     = 0;
constexpr uint64_t kHoldLimit    = 400;

uint64_t filler_line(int index) { return make_line(kPassSlice, (index * 7 + 5) % TB_SF_SETS, 9600); }
uint64_t pair_line() { return make_line(kPassSlice, 200 % TB_SF_SETS, 9601); }

struct PassState {
  uint64_t pair_value     = 0;
  int      filler_retries = 0;
  uint64_t first_retry    = 0;
  uint64_t grant_at       = 0;
  uint64_t second_sent    = 0;
  uint64_t second_in      = 0;
  uint64_t resent_in      = 0;
  uint64_t first_served   = 0;
  uint64_t first_ack      = 0;
  uint64_t retry_offered  = 0;
  uint64_t retry_taken    = 0;
  uint64_t second_served  = 0;
  bool     holding        = false;
  uint64_t hold_start     = 0;
  double   rsp_ready      = 1.0;
};

std::shared_ptr<PassState> pass;

void end_rsp_hold() {
  if (!pass->holding) return;
  pass->holding          = false;
  env->config.rsp_ready  = pass->rsp_ready;
}

void watch_pass() {
  if (env->in_reset || !pass) return;
  Vcvh_top* top = env->top;
  int       k   = kPassSlice;
  if (PORT_GET(s_req_valid, k, 1) && PORT_GET(s_req_ready, k, 1) && (PORT_GET(s_req_addr, k, 48) >> 6) == pair_line()) {
    int source = static_cast<int>(PORT_GET(s_req_src, k, 5));
    if (source == kSecondReader && !pass->second_in) pass->second_in = env->cycle;
    if (source == kFirstReader && PORT_GET(s_req_resv, k, 1) && !pass->resent_in) pass->resent_in = env->cycle;
  }

  // m_rsp: RetryAck offered and taken, PCrdGrant
  if (PORT_GET(m_rsp_valid, k, 1)) {
    int  opcode = static_cast<int>(PORT_GET(m_rsp_opcode, k, 3));
    int  target = static_cast<int>(PORT_GET(m_rsp_tgt, k, 5));
    bool taken  = PORT_GET(m_rsp_ready, k, 1) != 0;
    if (opcode == kRetryAck && target == kSecondReader && !pass->retry_offered) pass->retry_offered = env->cycle;
    if (taken && opcode == kRetryAck) {
      if (target >= kFirstFiller && target < kFirstFiller + kFillerCores) pass->filler_retries++;
      if (target == kFirstReader && !pass->first_retry) pass->first_retry = env->cycle;
      if (target == kSecondReader && !pass->retry_taken) pass->retry_taken = env->cycle;
    }
    if (taken && opcode == kPCrdGrant && target == kFirstReader && !pass->grant_at) {
      pass->grant_at    = env->cycle;
      pass->second_sent = env->cycle;
      push_op(kSecondReader, load(pair_line(), kPairWord, 2));
      pass->rsp_ready       = env->config.rsp_ready;
      pass->holding         = true;
      pass->hold_start      = env->cycle;
      env->config.rsp_ready = 0.0;
    }
  }

  // SnpSharedFwd of the pair line names the request it serves
  if (PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1) && PORT_GET(m_snp_opcode, k, 3) == kSnpSharedFwd &&
      (PORT_GET(m_snp_addr, k, 48) >> 6) == pair_line()) {
    int named = static_cast<int>(PORT_GET(m_snp_fwd_core, k, 5));
    if (named == kFirstReader && !pass->first_served) {
      pass->first_served = env->cycle;
      end_rsp_hold();
    }
    if (named == kSecondReader && !pass->second_served) pass->second_served = env->cycle;
  }
  if (pass->first_served && !pass->first_ack && PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = k * 2 + slot;
      if (get_field(top->s_rsp_slot_valid, lane, 1) && get_field(top->s_rsp_src, lane * 5, 5) == kFirstReader &&
          get_field(top->s_rsp_opcode, lane * 2, 2) == kCompAck)
        pass->first_ack = env->cycle;
    }
  if (pass->holding && env->cycle > pass->hold_start + kHoldLimit) end_rsp_hold();
}

void setup_class_pass() {
  pass             = std::make_shared<PassState>();
  pass->pair_value = value_of(kPairOwner);
  env->sample_hook = watch_pass;
  wait_init();
  int go = start_signal();

  // Fillers dirty in the two holders, the pair line dirty in its owner
  std::vector<Operation> main_fill, one_fill;
  for (int index = 1; index < kFillers; index++) main_fill.push_back(store(filler_line(index), 0, value_of(kMainHolder)));
  main_fill.push_back(fence());
  one_fill.push_back(store(filler_line(0), 0, value_of(kOneHolder)));
  one_fill.push_back(fence());
  steps.then(all_signalled({run_after(kMainHolder, go, main_fill), run_after(kOneHolder, go, one_fill),
                            run_after(kPairOwner, go, {store(pair_line(), kPairWord, pass->pair_value), fence()})}));

  // Read fillers held at the two holders
  steps.call([] {
    env->cores[kMainHolder].snoops_held_until = ~0ull;
    env->cores[kOneHolder].snoops_held_until  = ~0ull;
    for (int index = 0; index < kFillers; index++) push_op(kFirstFiller + index % kFillerCores, load_ahead(filler_line(index)));
  });
  steps.until([] { return env->crossbar.queued_requests(kPassSlice) == 0; }, 2000, "the read fillers to reach the slice");
  steps.wait(150);
  steps.call([] {
    printf("PASS %d requests live in slice %d with the read fillers in place\n", env->reference.active_in_slice(kPassSlice), kPassSlice);
    if (pass->filler_retries) env->fail("setup: %d read fillers were answered with RetryAck", pass->filler_retries);
    if (env->reference.active_in_slice(kPassSlice) != kFillers)
      env->fail("setup: %d requests live in slice %d, expected the %d read fillers", env->reference.active_in_slice(kPassSlice), kPassSlice, kFillers);
  });

  // First reader retried, then one filler released for its reservation
  steps.call([] { push_op(kFirstReader, load(pair_line(), kPairWord, 1)); });
  steps.until([] { return pass->first_retry != 0; }, 1000, "RetryAck to the first reader");
  steps.call([] { env->cores[kOneHolder].snoops_held_until = 0; });
  steps.until([] { return pass->grant_at != 0; }, 1000, "PCrdGrant to the first reader");
  steps.until([] { return pass->first_served != 0 || !pass->holding; }, kHoldLimit + 100, "the resent request to be served");

  // Release the fillers
  steps.call([] {
    end_rsp_hold();
    env->cores[kMainHolder].snoops_held_until = 0;
  });
  steps.until([] { return find_load(kFirstReader, 1) && find_load(kSecondReader, 2); }, 10000, "both reads of the pair line");

  steps.call([] {
    printf("PASS first reader retried %llu, PCrdGrant %llu; second reader sent %llu, taken %llu; resend taken %llu, served %llu, CompAck %llu; "
           "second reader's RetryAck offered %llu, taken %llu, served %llu\n",
           (unsigned long long)pass->first_retry, (unsigned long long)pass->grant_at, (unsigned long long)pass->second_sent,
           (unsigned long long)pass->second_in, (unsigned long long)pass->resent_in, (unsigned long long)pass->first_served,
           (unsigned long long)pass->first_ack, (unsigned long long)pass->retry_offered, (unsigned long long)pass->retry_taken,
           (unsigned long long)pass->second_served);
    if (!pass->second_in || !pass->resent_in || pass->second_in >= pass->resent_in)
      env->fail("setup: the second reader's request (%llu) did not reach the slice before the resent one (%llu)", (unsigned long long)pass->second_in,
                (unsigned long long)pass->resent_in);
    if (!pass->first_served || !pass->retry_taken || pass->retry_taken <= pass->first_served)
      env->fail("the resent request was served at %llu, the earlier request's RetryAck was taken at %llu", (unsigned long long)pass->first_served,
                (unsigned long long)pass->retry_taken);
    if (!pass->second_served || pass->second_served <= pass->first_ack)
      env->fail("the second reader was served at %llu, before the first reader's CompAck at %llu", (unsigned long long)pass->second_served,
                (unsigned long long)pass->first_ack);
    expect_load(kFirstReader, 1, pass->pair_value, "first reader of the pair line");
    expect_load(kSecondReader, 2, pass->pair_value, "second reader of the pair line");
  });
}

void configure_class_pass(Config& config) {
  config.cache_lines = 96;
  config.sb_entries  = 64;
  config.outstanding = 64;
  config.hop_min     = 4;
  config.hop_max     = 4;
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("order_class_same", configure_class_pass, setup_class_pass,
                           {"request passed by a later one of its class", "RetryAck", "PCrdGrant", "request resent with a reservation"}));
}

}  // namespace
}  // namespace configure_first

namespace single_completion {
namespace {

// ----------------------------------------------------------------------------
// Evict crossing SnpRecall
// ----------------------------------------------------------------------------
// A holder core keeps twelve clean lines of one set. The miss of a second
// core to a thirteenth line recalls one of them while the holder evicts them
// all, at a delay that changes each round. The rounds run in four chains of
// four, each chain on three cores of its own and the chains at the same time.
constexpr int kRaceChains = 4;

void setup_race_evict_recall() {
  std::vector<int> last(kRaceChains, 0);
  for (int round = 0; round < 16; round++) {
    int                   slice     = round % kSlices;
    int                   set       = (170 + round) % TB_SF_SETS;
    int                   chain     = round % kRaceChains;
    int                   holder    = 3 * chain;
    int                   requester = holder + 1;
    int                   reader    = holder + 2;
    std::vector<uint64_t> lines;
    for (int tag = 0; tag <= kWays; tag++) lines.push_back(make_line(slice, set, static_cast<uint64_t>(7900 + tag)));
    uint64_t              incoming = lines.back();
    lines.pop_back();

    std::vector<Operation> fill, evict, sweep;
    for (uint64_t line : lines) fill.push_back(load(line, 0));
    int filled = run_after(holder, last[chain], fill);
    int missed = run_after(requester, filled, {store(incoming, 1, value_of(requester)), fence()});
    evict.push_back(pause(round));
    for (uint64_t line : lines) evict.push_back(flush(line, 1));
    int evicted = run_after(holder, filled, evict);
    for (uint64_t line : lines) sweep.push_back(load(line, 0));
    sweep.push_back(load(incoming, 1));
    push_op(reader, make_op(Operation::Await, 0, 0, 0, missed));
    last[chain] = run_after(reader, evicted, sweep);
  }
}

void configure_recall_race(Config& config) {
  config.max_cycles  = 200000;
  config.cache_lines = 32;
  config.wb_entries  = 16;
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase race{};
  race.name      = "race_evict_recall";
  race.configure = configure_recall_race;
  race.setup     = setup_race_evict_recall;
  race.covers    = {"SnpRecall", "SnpRecall crosses an Evict"};
  tests.push_back(race);
}

}  // namespace
}  // namespace single_completion

namespace port_log {
namespace {

// ----------------------------------------------------------------------------
// Atomic on a tracker whose earlier transaction waits for CompAck
// ----------------------------------------------------------------------------
// Every hop takes 30 cycles and memory answers in 10. Twelve cores upgrade
// shared lines with MakeUnique at once, so twelve trackers sit in the CompAck
// table for about 60 cycles after their CompUpgrade. The slice hands out
// trackers in turn, so seven other cores send a stream of reads and atomics
// to lines no core holds, about one request every two cycles, which brings
// the turn back to those trackers. The stream starts at an offset swept in
// steps of 8 cycles. The port log keeps every tracker htid whose CompAck is
// due and fails any message that names one of them. Far atomics are served
// one at a time, about 12 cycles each, so the 35 atomics of a round wait
// behind each other and the bound on each is set at 1,000 cycles.
constexpr int      kAckSlice    = 4;
constexpr int      kAckRounds   = 6;
constexpr int      kAckPairs    = 12;
constexpr int      kStreamFirst = 24;
constexpr int      kStreamCores = 7;
constexpr int      kStreamEach  = 10;
constexpr int      kStreamGap   = 14;
constexpr int      kAckStep     = 8;
constexpr uint64_t kAtomicSpan  = 1000;

struct AckDue {
  int      core   = 0;
  int      target = -1;
  uint64_t since  = 0;
  const char* by  = "";
};

struct AckState {
  std::map<int, AckDue>                     due;
  std::map<std::pair<int, int>, uint64_t>   accepted;
  std::map<std::pair<int, int>, std::set<int>> due_then;
  std::map<int, uint64_t>                   acked;
  int atomics   = 0;
  int reused    = 0;
  int held_back = 0;
  uint64_t longest = 0;
};

std::shared_ptr<AckState> acks;

bool names_tracker(int htid) { return htid >= 0 && htid_class(htid) == kHtidTracker; }

void ack_event() {
  AckState&    state = *acks;
  const Event& event = events.back();

  // No other message names a tracker while an earlier CompAck to it is due.
  // Comp, RetryAck and PCrdGrant carry no htid.
  bool named = event.kind == kSnpOut || event.kind == kDatOut ||
               (event.kind == kRspOut && (event.opcode == kGrant || event.opcode == kCompUpgrade || event.opcode == kWriteDataGo));
  if (named && names_tracker(event.htid) && state.due.count(event.htid)) {
    const AckDue& due = state.due[event.htid];
    const char* what  = event.kind == kSnpOut ? snoop_name(event.opcode)
                        : event.kind == kRspOut ? out_response_name(event.opcode)
                        : event.opcode == kAtomicData ? "AtomicData" : "CompData";
    env->fail("%s to core %d names tracker htid %02x while the CompAck due from core %d since cycle %llu (%s) has not arrived", what,
              event.core, event.htid, due.core, (unsigned long long)due.since, due.by);
  }

  switch (event.kind) {
    case kSnpOut:
      if ((event.opcode == kSnpSharedFwd || event.opcode == kSnpUniqueFwd) && names_tracker(event.htid))
        state.due[event.htid] = {event.core, lowest_core(static_cast<uint32_t>(event.other)), event.cycle, "forwarded CompData"};
      break;
    case kRspOut:
      if (event.opcode == kCompUpgrade && names_tracker(event.htid)) state.due[event.htid] = {event.core, -1, event.cycle, "CompUpgrade"};
      break;
    case kDatOut:
      if (event.opcode == kCompData && names_tracker(event.htid)) state.due[event.htid] = {event.core, -1, event.cycle, "CompData"};
      if (event.opcode == kAtomicData) {
        auto key = std::make_pair(event.core, event.txn);
        state.atomics++;
        uint64_t took = event.cycle - state.accepted[key];
        if (took > state.longest) state.longest = took;
        if (took > kAtomicSpan)
          env->fail("AtomicData to core %d txn %d on htid %02x %llu cycles after its request at %llu, bound %llu", event.core, event.txn,
                    event.htid, (unsigned long long)took, (unsigned long long)state.accepted[key], (unsigned long long)kAtomicSpan);
        if (state.due_then[key].count(event.htid)) {
          state.reused++;
          env->cover("atomic on a tracker whose CompAck was due");
          printf("ACKS atomic of core %d txn %d accepted %llu on tracker htid %02x, its earlier CompAck %llu, AtomicData %llu\n", event.core,
                 event.txn, (unsigned long long)state.accepted[key], event.htid, (unsigned long long)state.acked[event.htid], (unsigned long long)event.cycle);
        }
      }
      break;
    case kRspIn: {
      auto found = state.due.find(event.htid);
      if (found == state.due.end()) break;
      bool acked   = event.opcode == kCompAck && event.core == found->second.core;
      bool no_data = event.opcode == kSnpResp && event.core == found->second.target;
      if (acked) state.acked[event.htid] = event.cycle;
      if (acked || no_data) state.due.erase(found);
      break;
    }
    case kReqIn:
      if (event.opcode == kAtomic) {
        auto key            = std::make_pair(event.core, event.txn);
        state.accepted[key] = event.cycle;
        state.due_then[key].clear();
        for (const auto& [htid, due] : state.due) state.due_then[key].insert(htid);
        if (!state.due.empty()) state.held_back++;
      }
      break;
  }
}

void setup_atomic_ack() {
  acks = std::make_shared<AckState>();
  auto state = acks;
  start_watch(kAckSlice);
  on_event = ack_event;
  wait_init();

  for (int round = 0; round < kAckRounds; round++) {
    auto shared = std::make_shared<std::vector<int>>();
    auto done   = std::make_shared<std::vector<int>>();
    auto lines  = std::make_shared<std::vector<uint64_t>>();
    for (int pair = 0; pair < kAckPairs; pair++)
      lines->push_back(make_line(kAckSlice, (round * kAckPairs + pair) % TB_SF_SETS, static_cast<uint64_t>(7000 + round)));

    // Each line shared by a holder and a requester
    steps.call([=] {
      for (int pair = 0; pair < kAckPairs; pair++) {
        int held = run_after(pair, 0, {load((*lines)[static_cast<size_t>(pair)], 0)});
        shared->push_back(run_after(kAckPairs + pair, held, {load((*lines)[static_cast<size_t>(pair)], 1)}));
      }
    });
    steps.then([shared] { return !shared->empty() && all_signalled(*shared)(); });

    // MakeUniques together, then the stream at a swept offset
    steps.call([=] {
      uint64_t start = env->cycle;
      for (int pair = 0; pair < kAckPairs; pair++) {
        uint64_t line = (*lines)[static_cast<size_t>(pair)];
        done->push_back(run_after(kAckPairs + pair, 0, {store(line, 2, value_of(kAckPairs + pair)), fence(), write_back(line)}));
      }
      for (int core = kStreamFirst; core < kStreamFirst + kStreamCores; core++) {
        std::vector<Operation> program;
        for (int index = 0; index < kStreamEach; index++) {
          int      number = (core - kStreamFirst) * kStreamEach + index;
          uint64_t line   = make_line(kAckSlice, (number * 7 + round) % TB_SF_SETS, static_cast<uint64_t>(7100 + round));
          program.push_back(until(start + static_cast<uint64_t>(kAckStep * round + 2 * (core - kStreamFirst) + kStreamGap * index)));
          if (index % 2)
            program.push_back(atomic_add(line, number % kWords, static_cast<uint64_t>(number + 1)));
          else
            program.push_back(make_op(Operation::LoadAhead, line));
        }
        done->push_back(run_after(core, 0, program));
      }
    });
    steps.then([done] { return !done->empty() && all_signalled(*done)(); });
    steps.until([] { return env->crossbar.idle() && env->reference.idle(); }, 4000, "the end of the round");
  }

  steps.call([state] {
    int sent = kAckRounds * kStreamCores * kStreamEach / 2;
    printf("ACKS atomics %d, accepted while a CompAck was due %d, served on a tracker whose CompAck was due %d, longest %llu cycles\n",
           state->atomics, state->held_back, state->reused, (unsigned long long)state->longest);
    if (state->atomics != sent) env->fail("%d AtomicData seen, %d atomics sent", state->atomics, sent);
    if (!state->due.empty()) env->fail("%zu CompAcks still due at the end", state->due.size());
  });
}

void configure_atomic_ack(Config& config) {
  config.hop_min     = 30;
  config.hop_max     = 30;
  config.mem_latency = 10;
  config.mem_jitter  = 0;
  config.hold_prob   = 0;
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("atomic_tracker_ack_due", setup_atomic_ack, nullptr, {200000, 20000}, configure_atomic_ack,
                           {"AtomicData", "atomic on a tracker whose CompAck was due"}));
}

}  // namespace
}  // namespace port_log

namespace {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xb0) << 48) | (stamp++ * 0x1000001ull); }

Operation load_ahead(uint64_t line) { return make_op(Operation::LoadAhead, line); }
Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

int start_signal() {
  int id = program_signal();
  steps.call([id] { env->signals.insert(id); });
  return id;
}

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

uint64_t order_line(int slice, int group, int index) {
  return make_line(slice, (index * 7 + group * 61 + 5) % TB_SF_SETS, static_cast<uint64_t>(4100 + group));
}

// ----------------------------------------------------------------------------
// Later request of another class served first
// ----------------------------------------------------------------------------
// Core 0 holds the filler lines and keeps its snoop answers, so the read
// fillers keep every tracker the read class may take. A read of a pair line
// then waits at the head of its buffer behind three decoy reads while a
// WriteBack, an Evict or an atomic to the same line, sent a few cycles after
// it, takes a tracker of its own class and is served first.
//
// The fillers are the trackers the read class may take, every tracker less
// the minimums 4, 1 and 2 of the other classes, and three more that are
// retried. More retried fillers would keep the read buffer busy with their
// 16-cycle waits and hold the pair reads at the crossbar.
constexpr int kPassSlice   = 2;
constexpr int kFillers     = TB_TRACKERS - 7 + 3;
constexpr int kPairs       = 12;
constexpr int kPairSpacing = 200;
constexpr int kHolder      = 0;
constexpr int kOwner       = 5;
constexpr int kAtomicCore  = 12;

struct PassState {
  std::vector<uint64_t> fillers;
  std::vector<uint64_t> pairs;
  std::vector<uint64_t> before;
  uint64_t              released = 0;
};

std::shared_ptr<PassState> pass;

const char* pair_kind(int pair) {
  static const char* kinds[] = {"WriteBack", "Evict", "atomic"};
  return kinds[pair % 3];
}

void setup_class_pass() {
  pass = std::make_shared<PassState>();
  for (int index = 0; index < kFillers; index++) pass->fillers.push_back(order_line(kPassSlice, 0, index));
  for (int pair = 0; pair < kPairs; pair++) pass->pairs.push_back(order_line(kPassSlice, 1, pair));
  wait_init();
  int go = start_signal();

  // Filler lines dirty in core 0; pair lines dirty in the owner, clean for an Evict
  std::vector<Operation> fill;
  for (uint64_t line : pass->fillers) fill.push_back(store(line, 0, value_of(kHolder)));
  fill.push_back(fence());
  std::vector<Operation> own;
  for (int pair = 0; pair < kPairs; pair++) {
    if (pair % 3 == 1)
      own.push_back(load(pass->pairs[pair], 0));
    else
      own.push_back(store(pass->pairs[pair], 1, value_of(kOwner)));
  }
  own.push_back(fence());
  steps.then(all_signalled({run_after(kHolder, go, fill), run_after(kOwner, go, own)}));

  // Read fillers from four cores, their snoops held by core 0
  steps.call([] {
    pass->released = env->cycle + 500 + static_cast<uint64_t>(kPairs * kPairSpacing);
    env->cores[kHolder].snoops_held_until = pass->released;
    for (int index = 0; index < kFillers; index++) push_op(1 + index % 4, load_ahead(pass->fillers[index]));
  });
  steps.until([] { return env->crossbar.queued_requests(kPassSlice) == 0; }, 2000, "the read fillers to reach the slice");
  steps.wait(150);
  steps.call([] { printf("ORDER %d requests live in slice %d with the read fillers in place\n", env->reference.active_in_slice(kPassSlice), kPassSlice); });

  // One pair at a time: three decoys, the read, then the other class
  for (int pair = 0; pair < kPairs; pair++) {
    steps.call([pair] {
      uint64_t line = pass->pairs[pair];
      uint64_t at   = env->cycle + 10;
      pass->before.push_back(env->reference.served_ahead);
      for (int decoy = 0; decoy < 3; decoy++) {
        int core = 20 + (pair * 3 + decoy) % 9;
        push_op(core, until(at + static_cast<uint64_t>(decoy)));
        push_op(core, load_ahead(order_line(kPassSlice, 2 + decoy, pair)));
      }
      int reader = 8 + pair % 4;
      push_op(reader, until(at + 3));
      push_op(reader, load_ahead(line));
      if (pair % 3 == 2) {
        push_op(kAtomicCore, until(at + 6));
        push_op(kAtomicCore, atomic_add(line, 1, 0x10000u + static_cast<uint64_t>(pair)));
      } else {
        push_op(kOwner, until(at + 6));
        push_op(kOwner, flush(line));
      }
    });
    steps.wait(kPairSpacing);
  }
  steps.call([] { pass->before.push_back(env->reference.served_ahead); });

  // Release the fillers and read every pair line back
  steps.until([] { return env->cycle >= pass->released; }, 20000, "the end of the held snoops");
  int back = start_signal();
  std::vector<Operation> reads;
  for (int pair = 0; pair < kPairs; pair++) reads.push_back(load(order_line(kPassSlice, 1, pair), 1));
  steps.then(signalled(run_after(30, back, reads)));
  steps.until([] {
    for (int core = 0; core < 31; core++)
      if (!env->cores[core].quiet()) return false;
    return true;
  }, 30000, "every core to finish");
  steps.call([] {
    int served = 0;
    for (int pair = 0; pair < kPairs; pair++) {
      bool ahead = pass->before[pair + 1] > pass->before[pair];
      served += ahead ? 1 : 0;
      printf("ORDER pair %2d %-9s %s\n", pair, pair_kind(pair), ahead ? "served ahead of the earlier read" : "not served ahead");
    }
    printf("ORDER %llu requests served ahead of an earlier request to their line, %d of %d pairs\n",
           (unsigned long long)env->reference.served_ahead, served, kPairs);
    if (served < kPairs) env->fail("only %d of %d later requests were served ahead of the waiting read to their line", served, kPairs);
  });
}

// ----------------------------------------------------------------------------
// Grant whose read went out during an I/O burst on its line
// ----------------------------------------------------------------------------
// Core 1 keeps the snoop answer to the first I/O read, so the bursts behind
// it stay open until their data can be returned in order. Stores to the
// burst lines are granted while m_rsp is slow, so their reads often leave
// before the Grant. A steady stream of reads of lines that core 30 holds
// dirty takes the freed trackers and names them at once in SnpSharedFwd,
// while the granted data is still in memory. Atomics on unheld burst lines
// and stores to lines shared by two cores run in the same bursts.
constexpr int kGrantSlice   = 5;
constexpr int kBlockSlice   = 6;
constexpr int kBlocker      = 1;
constexpr int kBurstLines   = 24;
constexpr int kAtomicLines  = 4;
constexpr int kSharedLines  = 4;
constexpr int kStreamCores  = 5;
constexpr int kStreamLines  = 48;
constexpr int kStreamGap    = 6;
constexpr int kStreamOwner  = 30;
constexpr int kMinimumFreed = 6;

void setup_io_grant() {
  auto blocked = order_line(kBlockSlice, 3, 0);
  auto burst   = std::make_shared<std::vector<uint64_t>>();
  auto atomics = std::make_shared<std::vector<uint64_t>>();
  auto shared  = std::make_shared<std::vector<uint64_t>>();
  for (int index = 0; index < kBurstLines; index++) burst->push_back(order_line(kGrantSlice, 4, index));
  for (int index = 0; index < kAtomicLines; index++) atomics->push_back(order_line(kGrantSlice, 5, index));
  for (int index = 0; index < kSharedLines; index++) shared->push_back(order_line(kGrantSlice, 6, index));
  wait_init();
  int go = start_signal();

  std::vector<Operation> sharing;
  for (uint64_t line : *shared) sharing.push_back(load(line, 0));
  std::vector<Operation> owned;
  for (int index = 0; index < kStreamLines; index++) owned.push_back(store(order_line(kGrantSlice, 7, index), 5, value_of(kStreamOwner)));
  owned.push_back(fence());
  steps.then(all_signalled({run_after(kBlocker, go, {store(blocked, 0, value_of(kBlocker)), fence()}), run_after(2, go, sharing),
                            run_after(3, go, sharing), run_after(kStreamOwner, go, owned)}));

  // The blocked read first, so every later burst returns after it
  auto released = std::make_shared<uint64_t>(0);
  steps.call([=] {
    *released = env->cycle + 1500;
    env->cores[kBlocker].snoops_held_until = *released;
    dma.read(1, blocked << 6, 1, 5, kBurstIncr);
    for (uint64_t line : *burst) dma.read(2, line << 6, 1, 5, kBurstIncr);
    for (uint64_t line : *atomics) dma.read(3, line << 6, 1, 5, kBurstIncr);
    for (uint64_t line : *shared) dma.read(4, line << 6, 1, 5, kBurstIncr);
  });
  steps.wait(40);
  steps.call([=] {
    for (int index = 0; index < kBurstLines; index++) push_op(4 + index % 12, store((*burst)[index], 2, value_of(4 + index % 12)));
    for (int core = 4; core < 16; core++) push_op(core, fence());
    for (int index = 0; index < kAtomicLines; index++) push_op(20 + index, atomic_add((*atomics)[index], 3, 0x300u + static_cast<uint64_t>(index)));
    for (int index = 0; index < kSharedLines; index++) push_op(24, store((*shared)[index], 4, value_of(24)));
    for (int core = 0; core < kStreamCores; core++)
      for (int index = 0; index < kStreamLines; index++) {
        push_op(25 + core, until(env->cycle + static_cast<uint64_t>(kStreamGap * index + core)));
        push_op(25 + core, load_ahead(order_line(kGrantSlice, 7, (index + 9 * core) % kStreamLines)));
      }
  });
  steps.until([=] { return env->cycle >= *released && dma.idle(); }, 40000, "the I/O bursts");
  steps.until([] {
    for (int core = 0; core < 31; core++)
      if (!env->cores[core].quiet()) return false;
    return true;
  }, 30000, "every core to finish");

  // Every burst line read back once the stores have landed
  int back = start_signal();
  std::vector<Operation> reads;
  for (uint64_t line : *burst) reads.push_back(load(line, 2));
  for (uint64_t line : *atomics) reads.push_back(load(line, 3));
  steps.then(signalled(run_after(30, back, reads)));
  steps.call([] {
    const Reference& model = env->reference;
    printf("ORDER %llu Grant trackers freed by an I/O-burst read, %llu atomic reads and %llu request SnpInvalidate told apart from I/O\n",
           (unsigned long long)model.grants_freed_by_io, (unsigned long long)model.atomic_reads_in_io,
           (unsigned long long)model.invalidates_in_io);
    if (model.grants_freed_by_io < kMinimumFreed)
      env->fail("only %llu Grant trackers were taken again while their read was kept by an I/O burst, expected %d or more",
                (unsigned long long)model.grants_freed_by_io, kMinimumFreed);
    if (!model.atomic_reads_in_io) env->fail("no atomic read during an I/O burst was claimed by its AtomicData");
    if (!model.invalidates_in_io) env->fail("no SnpInvalidate of a request was seen during an I/O burst");
  });
}

constexpr Limits kOrderLimits{300000, 30000};

void configure_pass_ahead(Config& config) {
  config.cache_lines = 96;
  config.wb_entries  = 8;
  config.hop_min     = 4;
  config.hop_max     = 4;
}

void configure_io_grant(Config& config) {
  config.cache_lines = 96;
  config.rsp_ready   = 0.2;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_order_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("order_class_pass", setup_class_pass, {"request served ahead of an earlier request to its line", "RetryAck", "PCrdGrant"},
                                 kOrderLimits, configure_pass_ahead));
  tests.push_back(
      scenario_frame("order_io_grant", setup_io_grant, {"tracker of a Grant freed by a read during an I/O burst"}, kOrderLimits, configure_io_grant));
  configure_first::add_tests(tests);
  single_completion::add_tests(tests);
  port_log::add_tests(tests);
}
