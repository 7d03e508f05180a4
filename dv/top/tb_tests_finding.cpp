// ============================================================================
// tb_tests_finding.cpp
// CompAck table against recovery drain and atomics
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xb0) << 48) | (stamp++ * 0x100000001ull); }

Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

// ----------------------------------------------------------------------------
// Port log of the watched slice
// ----------------------------------------------------------------------------
enum Kind { kReqIn, kSnpOut, kRspIn, kRspOut, kDatOut };

struct Event {
  uint64_t cycle;
  Kind     kind;
  int      opcode;
  uint64_t line;
  int      core;
  int      txn;
  int      htid;
  int      other;
};

int                   watched = -1;
std::vector<Event>    events;
std::function<void()> on_event;

void record(const Event& event) {
  events.push_back(event);
  if (on_event) on_event();
}

void watch_ports() {
  if (env->in_reset || watched < 0) return;
  Vcvh_top* top   = env->top;
  const int slice = watched;
  uint64_t  now   = env->cycle;
  if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
    record({now, kReqIn, static_cast<int>(PORT_GET(s_req_opcode, slice, 4)), PORT_GET(s_req_addr, slice, 48) >> 6,
            static_cast<int>(PORT_GET(s_req_src, slice, 5)), static_cast<int>(PORT_GET(s_req_txn, slice, 8)), -1, 0});
  if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1))
    record({now, kSnpOut, static_cast<int>(PORT_GET(m_snp_opcode, slice, 3)), PORT_GET(m_snp_addr, slice, 48) >> 6,
            static_cast<int>(PORT_GET(m_snp_fwd_core, slice, 5)), static_cast<int>(PORT_GET(m_snp_fwd_txn, slice, 8)),
            static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits)), static_cast<int>(PORT_GET(m_snp_targets, slice, 32))});
  if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = slice * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1)) continue;
      record({now, kRspIn, static_cast<int>(get_field(top->s_rsp_opcode, lane * 2, 2)), 0,
              static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5)), -1,
              static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits)), 0});
    }
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1))
    record({now, kRspOut, static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3)), 0, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)),
            static_cast<int>(PORT_GET(m_rsp_txn, slice, 8)), static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits)), 0});
  if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
    record({now, kDatOut, static_cast<int>(PORT_GET(m_dat_opcode, slice, 1)), 0, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)),
            static_cast<int>(PORT_GET(m_dat_txn, slice, 8)), static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits)), 0});
}

void start_watch(int slice) {
  watched = slice;
  events.clear();
  on_event         = nullptr;
  env->sample_hook = watch_ports;
}

// First event from a cycle on that matches
const Event* find(uint64_t from, std::function<bool(const Event&)> match) {
  for (const Event& event : events)
    if (event.cycle >= from && match(event)) return &event;
  return nullptr;
}

uint64_t at(const Event* event) { return event ? event->cycle : 0; }

// ----------------------------------------------------------------------------
// Set recovery drain against the CompAck table
// ----------------------------------------------------------------------------
// Every hop takes 40 cycles. A core holds a line of the set dirty and another
// core's ReadUnique takes it by SnpUniqueFwd, so the tracker waits about 80
// cycles for SnpRespFwded and then about 40 more in the CompAck table for the
// forwarded data's CompAck. Once the ReadUnique's pass has written the row,
// an entry of the set is upset, and a load to another line of the set finds
// it. The load is swept in steps of 4 cycles from 20 cycles after the
// ReadUnique to after its CompAck, so the recovery starts while the tracker
// waits for its snoop response, while it sits in the CompAck table, and after
// the transaction has ended.
constexpr int      kDrainSlice  = 2;
constexpr int      kDrainRounds = 32;
constexpr int      kDrainStep   = 4;
constexpr int      kDrainLead   = 20;
constexpr int      kDrainWay    = 7;
constexpr uint64_t kUpsetDelay  = 12;
constexpr uint64_t kRecoverySpan = 2000;
constexpr uint64_t kRequestSpan  = 1000;

struct DrainRound {
  int      set       = 0;
  uint64_t line      = 0;
  uint64_t probe     = 0;
  int      holder    = 0;
  int      requester = 0;
  int      prober    = 0;
  uint64_t start     = 0;
  uint64_t accepted  = 0;
  bool     armed     = false;
};

struct DrainState {
  std::vector<DrainRound> rounds;
  int                     current = -1;
  int                     waiting = 0;
  int                     tabled  = 0;
  int                     after   = 0;
};

std::shared_ptr<DrainState> drain;

void drain_cycle() {
  if (!drain || drain->current < 0) return;
  DrainRound& round = drain->rounds[static_cast<size_t>(drain->current)];
  if (round.armed || !round.accepted || env->cycle < round.accepted + kUpsetDelay) return;
  upset_sf_entry(kDrainSlice, round.set, kDrainWay);
  round.armed = true;
}

void drain_check(const DrainRound& round) {
  const int holder = round.holder, requester = round.requester, prober = round.prober;
  const uint64_t line = round.line, probe = round.probe;
  const Event* request = find(round.start, [=](const Event& e) { return e.kind == kReqIn && e.core == requester && e.line == line; });
  const Event* forward = find(at(request), [=](const Event& e) { return e.kind == kSnpOut && e.opcode == kSnpUniqueFwd && e.line == line; });
  int htid = forward ? forward->htid : -1;
  const Event* fwded   = find(at(forward), [=](const Event& e) { return e.kind == kRspIn && e.opcode == kSnpRespFwded && e.htid == htid && e.core == holder; });
  const Event* ack     = find(at(forward), [=](const Event& e) { return e.kind == kRspIn && e.opcode == kCompAck && e.htid == htid && e.core == requester; });
  const Event* load    = find(round.start, [=](const Event& e) { return e.kind == kReqIn && e.core == prober && e.line == probe; });
  const Event* sweep   = find(round.start, [=](const Event& e) { return e.kind == kSnpOut && e.opcode == kSnpInvSet && line_set(e.line) == round.set; });
  const Event* data    = find(at(load), [=](const Event& e) { return e.kind == kDatOut && e.opcode == kCompData && e.core == prober; });
  printf("DRAIN set %3d ReadUnique %llu SnpUniqueFwd %llu SnpRespFwded %llu CompAck %llu probe %llu SnpInvalidateSet %llu probe data %llu\n",
         round.set, (unsigned long long)at(request), (unsigned long long)at(forward), (unsigned long long)at(fwded), (unsigned long long)at(ack),
         (unsigned long long)at(load), (unsigned long long)at(sweep), (unsigned long long)at(data));
  if (!request || !forward || !fwded || !ack) {
    env->fail("set %d: the ReadUnique of core %d was not forwarded by core %d and acknowledged", round.set, requester, holder);
    return;
  }
  if (!load || !sweep || !data) {
    env->fail("set %d: the probe of core %d %s", round.set, prober, !load ? "was not sent" : !sweep ? "started no recovery" : "was never served");
    return;
  }

  // Order: the set is invalidated only after the forwarded transaction has ended
  if (sweep->cycle <= ack->cycle)
    env->fail("set %d: SnpInvalidateSet at cycle %llu, before the CompAck of the forwarded ReadUnique at %llu (SnpRespFwded at %llu)",
              round.set, (unsigned long long)sweep->cycle, (unsigned long long)ack->cycle, (unsigned long long)fwded->cycle);

  // Progress of the forwarded request and of the parked probe
  if (ack->cycle - request->cycle > kRequestSpan)
    env->fail("set %d: ReadUnique acknowledged %llu cycles after it was sent", round.set, (unsigned long long)(ack->cycle - request->cycle));
  if (data->cycle - load->cycle > kRecoverySpan)
    env->fail("set %d: probe served %llu cycles after it was sent, bound %llu", round.set, (unsigned long long)(data->cycle - load->cycle),
              (unsigned long long)kRecoverySpan);

  if (load->cycle < fwded->cycle)
    drain->waiting++;
  else if (load->cycle < ack->cycle)
    drain->tabled++;
  else
    drain->after++;
}

void setup_ack_drain() {
  drain = std::make_shared<DrainState>();
  auto state = drain;
  start_watch(kDrainSlice);
  on_event = [state] {
    if (state->current < 0) return;
    DrainRound& round = state->rounds[static_cast<size_t>(state->current)];
    const Event& event = events.back();
    if (!round.accepted && event.kind == kReqIn && event.core == round.requester && event.line == round.line) round.accepted = event.cycle;
  };
  wait_init();
  steps.write(kRegScrubRate, 0);

  for (int index = 0; index < kDrainRounds; index++) {
    DrainRound round;
    round.set       = (130 + index) % TB_SF_SETS;
    round.line      = make_line(kDrainSlice, round.set, 9000);
    round.probe     = make_line(kDrainSlice, round.set, 9001);
    round.holder    = index % 8;
    round.requester = 8 + index % 8;
    round.prober    = 16 + index % 8;
    state->rounds.push_back(round);
  }

  for (int index = 0; index < kDrainRounds; index++) {
    auto owned = std::make_shared<int>(0);
    auto done  = std::make_shared<std::vector<int>>();
    steps.call([=] {
      const DrainRound& round = state->rounds[static_cast<size_t>(index)];
      *owned = run_after(round.holder, 0, {store(round.line, index % kWords, value_of(round.holder)), fence()});
    });
    steps.then([owned] { return env->signals.count(*owned) != 0; });
    steps.call([=] {
      DrainRound& round = state->rounds[static_cast<size_t>(index)];
      round.start       = env->cycle;
      state->current    = index;
      uint64_t probe_at = round.start + kDrainLead + static_cast<uint64_t>(kDrainStep * index);
      done->push_back(run_after(round.requester, 0, {store(round.line, (index + 3) % kWords, value_of(round.requester)), fence()}));
      done->push_back(run_after(round.prober, 0, {until(probe_at), load(round.probe, index % kWords)}));
    });
    steps.then([done] { return !done->empty() && all_signalled(*done)(); });
    steps.until([] { return env->crossbar.idle() && env->reference.idle(); }, 4000, "the end of the round");
    steps.call([=] {
      drain_check(state->rounds[static_cast<size_t>(index)]);
      state->current = -1;
    });
  }

  // Every line read back by a core that took no part
  std::vector<Operation> reads;
  for (int index = 0; index < kDrainRounds; index++) {
    reads.push_back(load(make_line(kDrainSlice, (130 + index) % TB_SF_SETS, 9000), index % kWords));
    reads.push_back(load(make_line(kDrainSlice, (130 + index) % TB_SF_SETS, 9000), (index + 3) % kWords));
  }
  int last = program_signal();
  steps.call([=] { env->signals.insert(last); });
  int checked = run_after(30, last, reads);
  steps.then(all_signalled({checked}));
  steps.call([state] {
    printf("DRAIN recoveries found while the ReadUnique waited for its snoop response %d, in the CompAck table %d, after its CompAck %d\n",
           state->waiting, state->tabled, state->after);
    if (state->tabled < 3) env->fail("only %d recoveries started while the tracker sat in the CompAck table", state->tabled);
    if (state->waiting < 1) env->fail("no recovery started while the tracker waited for SnpRespFwded");
  });
}

void configure_ack_drain(Config& config) {
  config.max_cycles = 200000;
  config.watchdog   = 20000;
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
  config.hold_prob  = 0;
}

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
  config.max_cycles  = 200000;
  config.watchdog    = 20000;
  config.hop_min     = 30;
  config.hop_max     = 30;
  config.mem_latency = 10;
  config.mem_jitter  = 0;
  config.hold_prob   = 0;
}

// ----------------------------------------------------------------------------
// SnpInvalidateSet at a core with delayed snoop answers
// ----------------------------------------------------------------------------
// A writer takes a line of the set for a store that stays unwritten for up to
// 300 cycles. When its data arrives an entry of the set is upset and a load
// to another line of the set starts a recovery, so SnpInvalidateSet reaches
// the writer while its store holds permission. The answer must wait for the
// store, which then comes back dirty in SnpRespData.
constexpr int kDelaySlice  = 6;
constexpr int kDelayRounds = 8;

struct DelayRound {
  int      set    = 0;
  uint64_t line   = 0;
  uint64_t probe  = 0;
  int      writer = 0;
  int      prober = 0;
  bool     armed  = false;
  int      probed = 0;
};

struct DelayState {
  std::vector<DelayRound> rounds;
  int                     current = -1;
};

std::shared_ptr<DelayState> delay_state;

void delay_cycle() {
  if (!delay_state || delay_state->current < 0) return;
  DelayRound& round = delay_state->rounds[static_cast<size_t>(delay_state->current)];
  if (round.armed) return;
  const Core&            writer = env->cores[round.writer];
  const Core::CacheLine* cached = writer.find_line(round.line);
  if (!cached || !cached->data_valid || !writer.has_store(round.line)) return;
  upset_sf_entry(kDelaySlice, round.set, 3);
  round.probed = run_after(round.prober, 0, {load(round.probe, 0)});
  round.armed  = true;
}

void setup_invset_delay() {
  delay_state = std::make_shared<DelayState>();
  auto state  = delay_state;
  wait_init();
  steps.write(kRegScrubRate, 0);
  for (int index = 0; index < kDelayRounds; index++) {
    DelayRound round;
    round.set    = (170 + index) % TB_SF_SETS;
    round.line   = make_line(kDelaySlice, round.set, 9500);
    round.probe  = make_line(kDelaySlice, round.set, 9501);
    round.writer = index % 4;
    round.prober = 4 + index % 4;
    state->rounds.push_back(round);
  }
  for (int index = 0; index < kDelayRounds; index++) {
    auto written = std::make_shared<int>(0);
    steps.call([=] {
      DelayRound& round = state->rounds[static_cast<size_t>(index)];
      state->current    = index;
      *written          = run_after(round.writer, 0, {store(round.line, index % kWords, value_of(round.writer)), fence()});
    });
    steps.then([=] {
      const DelayRound& round = state->rounds[static_cast<size_t>(index)];
      return env->signals.count(*written) && round.probed && env->signals.count(round.probed);
    });
    steps.until([] { return env->crossbar.idle() && env->reference.idle(); }, 4000, "the end of the round");
    steps.call([state] { state->current = -1; });
  }
  std::vector<Operation> reads;
  for (int index = 0; index < kDelayRounds; index++) reads.push_back(load(make_line(kDelaySlice, (170 + index) % TB_SF_SETS, 9500), index % kWords));
  int last = program_signal();
  steps.call([=] { env->signals.insert(last); });
  steps.then(all_signalled({run_after(12, last, reads)}));
}

void configure_invset_delay(Config& config) {
  config.max_cycles  = 100000;
  config.watchdog    = 20000;
  config.hop_min     = 4;
  config.hop_max     = 4;
  config.write_delay = 300;
  config.snoop_delay = 7;
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
TestCase scenario(const char* name, std::function<void()> setup, std::function<void()> each_cycle,
                  std::function<void(Config&)> configure, std::vector<const char*> covers) {
  TestCase test{};
  test.name      = name;
  test.configure = configure;
  test.setup     = [setup] {
    steps.clear();
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [each_cycle] {
    steps.run();
    if (each_cycle) each_cycle();
  };
  test.covers = covers;
  return test;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_finding_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("review_ack_drain", setup_ack_drain, drain_cycle, configure_ack_drain,
                           {"SnpInvalidateSet", "dirty line returned by set recovery"}));
  tests.push_back(scenario("review_atomic_ack", setup_atomic_ack, nullptr, configure_atomic_ack,
                           {"AtomicData", "atomic on a tracker whose CompAck was due"}));
  tests.push_back(scenario("snoop_delay_invset", setup_invset_delay, delay_cycle, configure_invset_delay,
                           {"SnpInvalidateSet", "SnpInvalidateSet held by a delayed core for a store with permission"}));
}
