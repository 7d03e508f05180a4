// ============================================================================
// tb_tests_protocol.cpp
// Unexpected, forged and racing answers at the home
// ============================================================================
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_proto.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace unexpected_answers {
namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice        = 4;
constexpr int      kResponseUnit = 8;
constexpr int      kDataUnit     = 9;
constexpr int      kNotExpected  = 5;
constexpr uint64_t kForgedMark   = 0xbad0f00d00000000ull;
constexpr uint64_t kHoldWindow   = 600;
constexpr uint64_t kForever      = ~0ull;

// Cores
constexpr int kOwner     = 1;
constexpr int kSharer    = 2;
constexpr int kThird     = 3;
constexpr int kRequester = 4;
constexpr int kStranger  = 5;
constexpr int kReader    = 6;
constexpr int kChecker   = 7;

// Words of the line
constexpr int      kOwnedWord  = 0;
constexpr int      kStoredWord = 1;
constexpr int      kAtomicWord = 2;
constexpr uint64_t kAddend     = 5;

uint64_t answer_line(int index) { return make_line(kSlice, (index * 41 + 17) % TB_SF_SETS, static_cast<uint64_t>(9700 + index)); }

// ----------------------------------------------------------------------------
// Programs and registers
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xe0) << 48) | (stamp++ * 0x01000011ull); }

const ProtoSlice kProto{kSlice, "ANSWER", true, true};

std::shared_ptr<SliceLog> ports;

// ----------------------------------------------------------------------------
// Forged messages
// ----------------------------------------------------------------------------
void forge_data(int htid, int source, uint64_t line) {
  InData data;
  data.opcode = kSnpRespData;
  data.htid   = htid;
  data.source = source;
  data.line   = line;
  data.dirty  = true;
  for (int word = 0; word < kWords; word++) data.data[word] = kForgedMark | static_cast<uint64_t>(word);
  data.stray = true;
  env->crossbar.send_data(source, kSlice, data);
}

// ----------------------------------------------------------------------------
// Snoop waits of a request
// ----------------------------------------------------------------------------
// Two holders of the line keep their answers to the request's snoop. A forged
// answer naming the tracker comes either from a core that was not snooped,
// while both answers are held, or from the first holder again, after its own
// answer. It must be dropped and recorded as code 5. The request must then
// go on only after the second holder's real answer: the SnpUniqueFwd of a
// ReadUnique, the CompUpgrade of a MakeUnique, or for a far atomic the first
// message of a load queued behind it.
enum class Forger { Stranger, Repeat };

struct WaitCase {
  const char* name;
  int         request;
  Forger      forger;
  bool        data;
};

struct WaitState {
  WaitCase test{};
  uint64_t line        = 0;
  uint64_t owned       = 0;
  uint64_t stored      = 0;
  int      requester   = 0;
  int      first       = 0;
  int      second      = 0;
  int      forger      = 0;
  int      snoop       = 0;
  int      htid        = -1;
  uint32_t targets     = 0;
  uint64_t snoop_at    = 0;
  uint64_t forged_at   = 0;
  uint64_t first_at    = 0;
  uint64_t second_at   = 0;
  uint64_t released_at = 0;
};

std::shared_ptr<WaitState> wait_state;

// Holder's own answer, SnpRespData to SnpUnique and SnpResp to SnpInvalidate
uint64_t holder_answer(int core, uint64_t after) {
  const WaitState& s = *wait_state;
  return s.test.request == kAtomic ? ports->data_done_at(core, s.htid, after) : ports->answer_at(core, s.htid, kSnpResp, after);
}

uint64_t forged_seen(uint64_t after) {
  const WaitState& s = *wait_state;
  if (s.test.data) return ports->data_done_at(s.forger, s.htid, after);
  return ports->answer_at(s.forger, s.htid, kSnpResp, after);
}

// The step the request may take only once both holders have answered
uint64_t wait_end() {
  const WaitState& s = *wait_state;
  uint64_t after     = s.snoop_at;
  switch (s.test.request) {
    case kReadUnique:
      return first_of(ports->snoops, [&](const Message& m) { return m.opcode == kSnpUniqueFwd && m.line == s.line && m.cycle > after; });
    case kMakeUnique:
      return first_of(ports->replies, [&](const Message& m) { return m.opcode == kCompUpgrade && m.core == s.requester && m.cycle > after; });
    default:
      return ports->served_at(kReader, s.line, after);
  }
}

void forge_wait_answer() {
  const WaitState& s = *wait_state;
  if (s.test.data)
    forge_data(s.htid, s.forger, s.line);
  else
    forge_response(kSlice, kSnpResp, s.htid, s.forger);
  wait_state->forged_at = env->cycle;
}

void note_forged() {
  const WaitState& s = *wait_state;
  printf("ANSWER forged %s from core %d naming htid %d taken at %llu\n", s.test.data ? "SnpRespData" : "SnpResp", s.forger, s.htid,
         (unsigned long long)forged_seen(s.forged_at));
}

void setup_snoop_wait(const WaitCase& test) {
  wait_state   = std::make_shared<WaitState>();
  WaitState& s = *wait_state;
  s.test       = test;
  s.line       = answer_line(test.request);
  s.owned      = value_of(kOwner);
  s.stored     = value_of(kRequester);
  bool atomic  = test.request == kAtomic;
  std::vector<int> sharers = {kSharer};
  if (!atomic) sharers.push_back(kThird);
  switch (test.request) {
    case kReadUnique:
      s.requester = kRequester;
      s.first     = kSharer;
      s.second    = kThird;
      s.snoop     = kSnpInvalidate;
      break;
    case kMakeUnique:
      s.requester = kThird;
      s.first     = kOwner;
      s.second    = kSharer;
      s.snoop     = kSnpInvalidate;
      break;
    default:
      s.requester = kRequester;
      s.first     = kOwner;
      s.second    = kSharer;
      s.snoop     = kSnpUnique;
  }
  s.forger = test.forger == Forger::Stranger ? kStranger : s.first;
  ports    = watch_slice(kSlice);
  wait_init();
  int go = start_signal();

  // Owner dirty, then the sharers by forwarding
  int last = run_after(kOwner, go, {store(s.line, atomic ? kAtomicWord : kOwnedWord, s.owned), fence()});
  for (int core : sharers) last = run_after(core, last, {load(s.line, 1, -1)});
  steps.then(signalled(last));
  steps.until(
      [sharers] {
        const WaitState& s = *wait_state;
        for (int core : sharers)
          if (!env->cores[core].holds(s.line)) return false;
        return env->reference.directory_state(s.line) == kDirO && env->cores[kOwner].holds(s.line);
      },
      500, "the line in state O at its holders");

  // Both holders keep their answers
  steps.call([] {
    WaitState& s                           = *wait_state;
    env->cores[s.first].snoops_held_until  = kForever;
    env->cores[s.second].snoops_held_until = kForever;
    if (s.test.request == kAtomic)
      push_op(s.requester, atomic_add(s.line, kAtomicWord, kAddend, 1));
    else
      push_op(s.requester, store(s.line, kStoredWord, s.stored));
  });
  steps.until(
      [] {
        WaitState& s = *wait_state;
        for (const Message& m : ports->snoops)
          if (m.opcode == s.snoop && m.line == s.line) {
            s.htid     = m.htid;
            s.targets  = m.targets;
            s.snoop_at = m.cycle;
            return true;
          }
        return false;
      },
      2000, "the request's snoop to the holders");
  steps.call([] {
    WaitState& s = *wait_state;
    printf("ANSWER %s to %08x htid %d at %llu\n", snoop_name(s.snoop), s.targets, s.htid, (unsigned long long)s.snoop_at);
    if (s.targets != (1u << s.first | 1u << s.second))
      env->fail("setup: %s to %08x, expected cores %d and %d", snoop_name(s.snoop), s.targets, s.first, s.second);
    if (htid_class(s.htid) != kHtidTracker) env->fail("setup: %s names htid %d, not a tracker", snoop_name(s.snoop), s.htid);
    if (s.test.request == kAtomic) push_op(kReader, load(s.line, kAtomicWord, 2));
  });
  steps.wait(30);

  // Answer from a core that was not snooped, while both answers are held
  if (test.forger == Forger::Stranger) {
    steps.call(forge_wait_answer);
    steps.until([] { return forged_seen(wait_state->forged_at) != 0; }, 200, "the forged answer at the slice");
    steps.call(note_forged);
    kProto.expect_record(test.data ? kDataUnit : kResponseUnit, kNotExpected, false, [] { return wait_state->htid; }, test.name);
  }

  // First holder answers
  steps.call([] { env->cores[wait_state->first].snoops_held_until = 0; });
  steps.until(
      [] {
        WaitState& s = *wait_state;
        s.first_at   = holder_answer(s.first, s.snoop_at);
        return s.first_at != 0;
      },
      500, "the first holder's answer");

  // The same holder answers again
  if (test.forger == Forger::Repeat) {
    steps.call(forge_wait_answer);
    steps.until([] { return forged_seen(wait_state->first_at) != 0; }, 200, "the forged second answer at the slice");
    steps.call(note_forged);
    kProto.expect_record(test.data ? kDataUnit : kResponseUnit, kNotExpected, false, [] { return wait_state->htid; }, test.name);
  }
  kProto.expect_count(1, "after the forged answer");

  // Nothing moves while the second holder keeps its answer
  steps.wait(kHoldWindow);
  steps.call([] {
    WaitState& s     = *wait_state;
    uint64_t   early = wait_end();
    if (early)
      env->flag("the request went on at %llu with core %d's answer still held (snoop at %llu, forged answer at %llu)", (unsigned long long)early,
                s.second, (unsigned long long)s.snoop_at, (unsigned long long)s.forged_at);
    if (env->crossbar.response_credits(kSlice) != kRspCredits || env->crossbar.data_credits(kSlice) != kDatCredits)
      env->flag("slice %d holds s_rsp %d of %d and s_dat %d of %d credits while waiting", kSlice, env->crossbar.response_credits(kSlice), kRspCredits,
                env->crossbar.data_credits(kSlice), kDatCredits);
    s.released_at                          = env->cycle;
    env->cores[s.second].snoops_held_until = 0;
  });
  steps.until(
      [] {
        WaitState& s = *wait_state;
        s.second_at  = holder_answer(s.second, s.released_at);
        return s.second_at != 0 && wait_end() != 0;
      },
      3000, "the second holder's answer and the request's next step");
  steps.call([] {
    const WaitState& s   = *wait_state;
    uint64_t         end = wait_end();
    printf("ANSWER forged %llu, core %d answered %llu, core %d released %llu answered %llu, request went on %llu\n", (unsigned long long)s.forged_at,
           s.first, (unsigned long long)s.first_at, s.second, (unsigned long long)s.released_at, (unsigned long long)s.second_at,
           (unsigned long long)end);
    if (end <= s.second_at)
      env->flag("the request went on at %llu, before core %d's answer at %llu", (unsigned long long)end, s.second, (unsigned long long)s.second_at);
  });

  // Data seen by the cores and written to memory
  if (test.request == kAtomic) {
    steps.until([] { return !env->cores[kRequester].atomics.empty() && find_load(kReader, 2); }, 3000, "the atomic and the load behind it");
    steps.call([] {
      const WaitState& s = *wait_state;
      expect_value("AtomicData old value", env->cores[kRequester].atomics.front().value, s.owned);
      expect_load(kReader, 2, s.owned + kAddend, "word loaded behind the atomic");
    });
  } else {
    int check = start_signal();
    int done  = run_after(kChecker, check, {load(s.line, kOwnedWord, 3), load(s.line, kStoredWord, 4)});
    steps.then(signalled(done));
    steps.call([] {
      const WaitState& s = *wait_state;
      expect_load(kChecker, 3, s.owned, "owner's word read afterwards");
      expect_load(kChecker, 4, s.stored, "requester's word read afterwards");
    });
  }
  kProto.expect_quiet_end(1);
  if (test.request == kAtomic)
    steps.call([] {
      const WaitState& s = *wait_state;
      expect_value("memory word after the atomic", env->backing.read(s.line)[kAtomicWord], s.owned + kAddend);
    });
}

// ----------------------------------------------------------------------------
// CompAck waits
// ----------------------------------------------------------------------------
// The requester of a ReadShared keeps its CompAck. Another core sends a
// CompAck naming the entry of the completion, which is the line buffer of
// CompData from memory or the tracker of a forwarded CompData. In the repeat
// case the forwarder keeps its SnpRespFwded instead, the requester's CompAck
// arrives, and the requester sends a second one. Each forged CompAck must be
// dropped and recorded as code 5, and a later store to the line must not be
// served until the held message has arrived.
enum class AckCase { StrangerBuffer, StrangerTracker, Repeat };

struct AckState {
  AckCase  kind        = AckCase::StrangerBuffer;
  uint64_t line        = 0;
  uint64_t owned       = 0;
  uint64_t stored      = 0;
  int      htid        = -1;
  uint64_t completed   = 0;
  uint64_t forged_at   = 0;
  uint64_t released_at = 0;
  uint64_t awaited_at  = 0;
};

constexpr int kAckRequester = kSharer;
constexpr int kAckWriter    = kThird;

std::shared_ptr<AckState> ack;

int ack_forger() { return ack->kind == AckCase::Repeat ? kAckRequester : kStranger; }

// Message the later store waits for, the requester's CompAck or, in the
// repeat case, the forwarder's SnpRespFwded
uint64_t awaited(uint64_t after) {
  if (ack->kind == AckCase::Repeat) return ports->answer_at(kOwner, ack->htid, kSnpRespFwded, after);
  return ports->answer_at(kAckRequester, ack->htid, kCompAck, after);
}

void setup_ack(AckCase kind, const char* name) {
  ack         = std::make_shared<AckState>();
  ack->kind   = kind;
  ack->line   = answer_line(10 + static_cast<int>(kind));
  ack->owned  = value_of(kOwner);
  ack->stored = value_of(kAckWriter);
  bool forwarded = kind != AckCase::StrangerBuffer;
  ports          = watch_slice(kSlice);
  wait_init();
  int go = start_signal();

  // Owner with a dirty copy for a forwarded CompData
  if (forwarded) {
    steps.then(signalled(run_after(kOwner, go, {store(ack->line, kOwnedWord, ack->owned), fence()})));
    steps.until([] { return env->cores[kOwner].holds_unique(ack->line); }, 500, "the owner's unique copy");
  }

  // Requester reads the line with its CompAck, or the forwarder's answer, held
  steps.call([] {
    if (ack->kind == AckCase::Repeat)
      env->cores[kOwner].answers_held_until = kForever;
    else
      env->cores[kAckRequester].acks_held_until = kForever;
    push_op(kAckRequester, load(ack->line, kOwnedWord, 1));
  });
  steps.until([] { return find_load(kAckRequester, 1) != nullptr; }, 2000, "the requester's load");
  steps.call([forwarded] {
    if (forwarded) {
      for (const Message& m : ports->snoops)
        if (m.opcode == kSnpSharedFwd && m.line == ack->line) ack->htid = m.htid;
      if (htid_class(ack->htid) != kHtidTracker) env->fail("setup: SnpSharedFwd of the load names htid %d, not a tracker", ack->htid);
    } else {
      for (const Message& m : ports->beats)
        if (m.opcode == kCompData && m.core == kAckRequester) ack->htid = m.htid;
      if (htid_class(ack->htid) != kHtidBuffer) env->fail("setup: CompData of the load names htid %d, not a line buffer", ack->htid);
    }
    ack->completed = env->cycle;
    printf("ANSWER load completed at %llu, htid %d\n", (unsigned long long)ack->completed, ack->htid);
  });
  if (kind == AckCase::Repeat)
    steps.until([] { return ports->answer_at(kAckRequester, ack->htid, kCompAck, 0) != 0; }, 200, "the requester's CompAck");

  // Later store to the line, then the forged CompAck
  steps.call([] { push_op(kAckWriter, store(ack->line, kStoredWord, ack->stored)); });
  steps.wait(60);
  steps.call([] {
    forge_response(kSlice, kCompAck, ack->htid, ack_forger());
    ack->forged_at = env->cycle;
  });
  steps.until([] { return ports->answer_at(ack_forger(), ack->htid, kCompAck, ack->forged_at) != 0; }, 200, "the forged CompAck at the slice");
  steps.call([] {
    printf("ANSWER forged CompAck from core %d naming htid %d taken at %llu\n", ack_forger(), ack->htid,
           (unsigned long long)ports->answer_at(ack_forger(), ack->htid, kCompAck, ack->forged_at));
  });
  kProto.expect_record(kResponseUnit, kNotExpected, false, [] { return ack->htid; }, name);
  kProto.expect_count(1, "after the forged CompAck");

  // The store waits for the held message
  steps.wait(kHoldWindow);
  steps.call([] {
    uint64_t early = ports->served_at(kAckWriter, ack->line, ack->completed);
    if (early)
      env->flag("the later store was served at %llu with the %s still held (forged CompAck at %llu)", (unsigned long long)early,
                ack->kind == AckCase::Repeat ? "forwarder's SnpRespFwded" : "requester's CompAck", (unsigned long long)ack->forged_at);
    ack->released_at                          = env->cycle;
    env->cores[kOwner].answers_held_until     = 0;
    env->cores[kAckRequester].acks_held_until = 0;
  });
  steps.until(
      [] {
        ack->awaited_at = awaited(ack->released_at);
        return ack->awaited_at != 0 && ports->served_at(kAckWriter, ack->line, ack->completed) != 0;
      },
      3000, "the held message and the later store's first message");
  steps.call([] {
    uint64_t served = ports->served_at(kAckWriter, ack->line, ack->completed);
    printf("ANSWER forged %llu, held message released %llu arrived %llu, later store served %llu\n", (unsigned long long)ack->forged_at,
           (unsigned long long)ack->released_at, (unsigned long long)ack->awaited_at, (unsigned long long)served);
    if (served <= ack->awaited_at)
      env->flag("the later store was served at %llu, before the held message at %llu", (unsigned long long)served, (unsigned long long)ack->awaited_at);
  });

  // Data seen afterwards
  int check = start_signal();
  int done  = run_after(kChecker, check, {load(ack->line, kOwnedWord, 3), load(ack->line, kStoredWord, 4)});
  steps.then(signalled(done));
  steps.call([forwarded] {
    uint64_t owned = forwarded ? ack->owned : initial_line(ack->line)[kOwnedWord];
    expect_load(kAckRequester, 1, owned, "requester's load");
    expect_load(kChecker, 3, owned, "first word read afterwards");
    expect_load(kChecker, 4, ack->stored, "stored word read afterwards");
  });
  kProto.expect_quiet_end(1);
}

// ----------------------------------------------------------------------------
// Late answers to SnpInvalidateSet
// ----------------------------------------------------------------------------
// An injection on a store's lookup leaves an entry uncorrectable, and a load
// of another line of the set starts the recovery. One core keeps its answer
// to SnpInvalidateSet. Once every other core has answered, one of them sends
// a second SnpResp naming the entry, or a dirty SnpRespData for a clean line
// of the set. It must be dropped and recorded as code 5, and the set must
// stay in recovery, with the load parked, until the held answer arrives. The
// clean line must keep its memory value.
constexpr int kSweepHolder  = 9;
constexpr int kSweepRepeat  = 10;
constexpr int kSweepWriter  = 11;
constexpr int kSweepProber  = 12;
constexpr int kSweepChecker = 13;

struct SweepState {
  uint64_t stored      = 0;
  int      htid        = -1;
  uint64_t sent        = 0;
  uint64_t forged_at   = 0;
  uint64_t released_at = 0;
  uint64_t held_at     = 0;
};

std::shared_ptr<SweepState> sweep;

uint64_t sweep_line(int index) { return make_line(kSlice, 77 % TB_SF_SETS, static_cast<uint64_t>(9800 + index)); }

uint32_t answered_mask(uint64_t after) {
  uint32_t mask = 0;
  for (const Message& m : ports->answers)
    if (m.htid == sweep->htid && m.opcode == kSnpResp && m.cycle > after) mask |= 1u << m.core;
  return mask;
}

void setup_sweep(bool data) {
  sweep         = std::make_shared<SweepState>();
  sweep->stored = value_of(kSweepWriter);
  recovery_log_clear();
  auto recovery_watch = env->sample_hook;
  ports               = watch_slice(kSlice);
  env->sample_hook    = [recovery_watch, log = ports] {
    if (recovery_watch) recovery_watch();
    log->sample();
  };
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);
  steps.write(kRegInjCtrl, 1u | 1u << 3 | (1u << kSlice) << 8);

  // Upset on the store's lookup, then the load that finds it
  steps.call([] { push_op(kSweepWriter, store(sweep_line(0), kStoredWord, sweep->stored)); });
  steps.until([] { return env->cores[kSweepWriter].holds_unique(sweep_line(0)) && !env->cores[kSweepWriter].has_store(sweep_line(0)); }, 2000,
              "the store written");
  steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the store's lookup");
  steps.call([] {
    env->cores[kSweepHolder].snoops_held_until = kForever;
    push_op(kSweepProber, load(sweep_line(1), 1, 1));
  });
  steps.until(
      [] {
        for (const Message& m : ports->snoops)
          if (m.opcode == kSnpInvSet) {
            sweep->htid = m.htid;
            sweep->sent = m.cycle;
            return true;
          }
        return false;
      },
      3000, "SnpInvalidateSet");
  steps.until([] { return answered_mask(sweep->sent) == ~(1u << kSweepHolder); }, 2000, "SnpResp from every core but the holder");

  // A core that has answered answers again
  auto forged_seen = [data] {
    return data ? ports->data_done_at(kSweepRepeat, sweep->htid, sweep->forged_at) : ports->answer_at(kSweepRepeat, sweep->htid, kSnpResp, sweep->forged_at);
  };
  steps.call([data] {
    printf("ANSWER SnpInvalidateSet htid %d at %llu, 31 SnpResp by %llu\n", sweep->htid, (unsigned long long)sweep->sent,
           (unsigned long long)env->cycle);
    if (htid_class(sweep->htid) != kHtidVictim) env->fail("setup: SnpInvalidateSet names htid %d, not a victim entry", sweep->htid);
    if (data)
      forge_data(sweep->htid, kSweepRepeat, sweep_line(2));
    else
      forge_response(kSlice, kSnpResp, sweep->htid, kSweepRepeat);
    sweep->forged_at = env->cycle;
  });
  steps.until([forged_seen] { return forged_seen() != 0; }, 200, "the forged answer at the slice");
  steps.call([data, forged_seen] {
    printf("ANSWER forged %s from core %d naming htid %d taken at %llu\n", data ? "SnpRespData" : "SnpResp", kSweepRepeat, sweep->htid,
           (unsigned long long)forged_seen());
  });
  kProto.expect_record(data ? kDataUnit : kResponseUnit, kNotExpected, false, [] { return sweep->htid; }, data ? "proto_sweep_late_data" : "proto_sweep_repeat");
  kProto.expect_count(1, "after the forged answer");

  // Set still in recovery and the load parked
  steps.wait(kHoldWindow);
  steps.read(slice_reg(kSlice, kRegSliceStatus), [](uint32_t data, bool, int) {
    if (!(data >> 1 & 1)) env->flag("SLICE_STATUS %08x shows no recovery with core %d's SnpResp still held", data, kSweepHolder);
  });
  steps.call([] {
    uint64_t early = ports->served_at(kSweepProber, sweep_line(1), sweep->sent);
    if (early) env->flag("the parked load was served at %llu with core %d's SnpResp still held", (unsigned long long)early, kSweepHolder);
    sweep->released_at                         = env->cycle;
    env->cores[kSweepHolder].snoops_held_until = 0;
  });
  steps.until(
      [] {
        sweep->held_at = ports->answer_at(kSweepHolder, sweep->htid, kSnpResp, sweep->released_at);
        return sweep->held_at && find_load(kSweepProber, 1);
      },
      3000, "the held SnpResp and the parked load");
  steps.call([] {
    uint64_t served = ports->served_at(kSweepProber, sweep_line(1), sweep->sent);
    printf("ANSWER forged %llu, holder released %llu answered %llu, parked load served %llu\n", (unsigned long long)sweep->forged_at,
           (unsigned long long)sweep->released_at, (unsigned long long)sweep->held_at, (unsigned long long)served);
    if (served <= sweep->held_at)
      env->flag("the parked load was served at %llu, before the held SnpResp at %llu", (unsigned long long)served, (unsigned long long)sweep->held_at);
    expect_load(kSweepProber, 1, initial_line(sweep_line(1))[1], "parked load");
  });

  // The dirty line came back through the recovery, and the clean one kept
  // its memory value
  int check = start_signal();
  steps.then(signalled(run_after(kSweepChecker, check, {load(sweep_line(0), kStoredWord, 2), load(sweep_line(2), 0, 3)})));
  steps.call([] {
    expect_load(kSweepChecker, 2, sweep->stored, "stored word read after the recovery");
    expect_load(kSweepChecker, 3, initial_line(sweep_line(2))[0], "clean line read after the recovery");
  });
  kProto.expect_quiet_end(1);
  steps.call([] {
    expect_value("memory word after the recovery", env->backing.read(sweep_line(0))[kStoredWord], sweep->stored);
    expect_value("clean line in memory after the recovery", env->backing.read(sweep_line(2))[0], initial_line(sweep_line(2))[0]);
  });
}

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {"PROTO code 5 recorded"}) {
  return scenario_frame(name, setup, covers);
}

const WaitCase kWaitCases[] = {
    {"proto_invalidate_stranger", kReadUnique, Forger::Stranger, false},
    {"proto_invalidate_repeat", kReadUnique, Forger::Repeat, false},
    {"proto_upgrade_stranger", kMakeUnique, Forger::Stranger, false},
    {"proto_upgrade_repeat", kMakeUnique, Forger::Repeat, false},
    {"proto_unique_stranger", kAtomic, Forger::Stranger, false},
    {"proto_unique_stranger_data", kAtomic, Forger::Stranger, true},
    {"proto_unique_repeat", kAtomic, Forger::Repeat, false},
    {"proto_unique_repeat_data", kAtomic, Forger::Repeat, true},
};

void add_tests(std::vector<TestCase>& tests) {
  for (const WaitCase& test : kWaitCases) tests.push_back(scenario(test.name, [test] { setup_snoop_wait(test); }));
  tests.push_back(scenario("proto_ack_stranger_buffer", [] { setup_ack(AckCase::StrangerBuffer, "proto_ack_stranger_buffer"); }));
  tests.push_back(scenario("proto_ack_stranger", [] { setup_ack(AckCase::StrangerTracker, "proto_ack_stranger"); }));
  tests.push_back(scenario("proto_ack_repeat", [] { setup_ack(AckCase::Repeat, "proto_ack_repeat"); }));
  tests.push_back(scenario("proto_sweep_repeat", [] { setup_sweep(false); }, {"PROTO code 5 recorded", "SnpInvalidateSet"}));
  tests.push_back(scenario("proto_sweep_late_data", [] { setup_sweep(true); }, {"PROTO code 5 recorded", "SnpInvalidateSet"}));
}

}  // namespace
}  // namespace unexpected_answers

namespace racing_answers {
namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice        = 4;
constexpr int      kResponseUnit = 8;
constexpr int      kDataUnit     = 9;
constexpr int      kNotExpected  = 5;
constexpr int      kFreeEntry    = 4;
constexpr int      kOpcodeThree  = 3;
constexpr int      kHop          = 3;
constexpr uint64_t kForgedMark   = 0xbad0f00d00000000ull;
constexpr uint64_t kForever      = ~0ull;
constexpr uint64_t kStallWindow  = 400;

// Cores
constexpr int kOwner     = 1;
constexpr int kSharer    = 2;
constexpr int kRequester = 4;
constexpr int kStranger  = 5;
constexpr int kReader    = 6;

// Words of the line
constexpr int      kAtomicWord = 2;
constexpr uint64_t kAddend     = 9;

uint64_t refuse_line(int index) { return make_line(kSlice, (index * 37 + 11) % TB_SF_SETS, static_cast<uint64_t>(9900 + index)); }

// ----------------------------------------------------------------------------
// Programs and registers
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xd0) << 48) | (stamp++ * 0x01000101ull); }

const ProtoSlice kProto{kSlice, "REFUSE", false, false};

std::shared_ptr<SliceLog> ports;

// ----------------------------------------------------------------------------
// Forged messages
// ----------------------------------------------------------------------------
void forge_data(int htid, int source, uint64_t line, const LineData& words) {
  InData data;
  data.opcode = kSnpRespData;
  data.htid   = htid;
  data.source = source;
  data.line   = line;
  data.dirty  = false;
  data.data   = words;
  data.stray  = true;
  env->crossbar.send_data(source, kSlice, data);
}

// ----------------------------------------------------------------------------
// SnpResp beside SnpRespData
// ----------------------------------------------------------------------------
// A far atomic snoops the owner and the sharer of a line in state O with
// SnpUnique, and both keep their answers. The sharer then sends a SnpResp
// and a SnpRespData with a marked line to the tracker, the SnpResp in the
// cycle of the first data beat. The SnpResp is taken and the SnpRespData
// refused (data intake), so the atomic must use the owner's line. The
// sharer's own answer is refused later.
struct BesideState {
  uint64_t line        = 0;
  uint64_t owned       = 0;
  int      htid        = -1;
  uint64_t snoop_at    = 0;
  uint64_t forged_at   = 0;
  uint64_t answer_at   = 0;
  uint64_t first_at    = 0;
};

std::shared_ptr<BesideState> beside;


void setup_beside() {
  beside        = std::make_shared<BesideState>();
  beside->line  = refuse_line(0);
  beside->owned = value_of(kOwner);
  ports         = watch_slice(kSlice);
  wait_init();
  int go = start_signal();

  // Owner dirty, then the sharer by forwarding
  int last = run_after(kOwner, go, {store(beside->line, kAtomicWord, beside->owned), fence()});
  last     = run_after(kSharer, last, {load(beside->line, 1, -1)});
  steps.then(signalled(last));
  steps.until(
      [] {
        return env->cores[kSharer].holds(beside->line) && env->cores[kOwner].holds(beside->line) &&
               env->reference.directory_state(beside->line) == kDirO;
      },
      500, "the line in state O at its holders");

  // Both holders keep their answers to the atomic's SnpUnique
  steps.call([] {
    env->cores[kOwner].snoops_held_until  = kForever;
    env->cores[kSharer].snoops_held_until = kForever;
    push_op(kRequester, atomic_add(beside->line, kAtomicWord, kAddend, 1));
  });
  steps.until(
      [] {
        for (const Message& m : ports->snoops)
          if (m.opcode == kSnpUnique && m.line == beside->line) {
            beside->htid     = m.htid;
            beside->snoop_at = m.cycle;
            return true;
          }
        return false;
      },
      2000, "the atomic's SnpUnique");
  steps.call([] {
    if (htid_class(beside->htid) != kHtidTracker) env->fail("setup: SnpUnique names htid %d, not a tracker", beside->htid);
    push_op(kReader, load(beside->line, kAtomicWord, 2));
  });
  steps.wait(30);

  // The sharer's two answers, the SnpResp with the first data beat
  steps.call([] {
    LineData words{};
    for (int word = 0; word < kWords; word++) words[word] = kForgedMark | static_cast<uint64_t>(word);
    forge_data(beside->htid, kSharer, beside->line, words);
    forge_response(kSlice, kSnpResp, beside->htid, kSharer);
    beside->forged_at = env->cycle;
  });
  steps.until(
      [] {
        beside->answer_at = ports->answer_at(kSharer, beside->htid, kSnpResp, beside->forged_at);
        beside->first_at  = ports->data_at(kSharer, beside->htid, beside->forged_at);
        return beside->answer_at && beside->first_at;
      },
      200, "the sharer's two answers at the slice");
  steps.call([] {
    printf("REFUSE SnpRespData first beat at %llu, SnpResp at %llu, htid %d\n", (unsigned long long)beside->first_at,
           (unsigned long long)beside->answer_at, beside->htid);
    if (beside->answer_at != beside->first_at)
      env->fail("setup: SnpResp at %llu, expected %llu", (unsigned long long)beside->answer_at, (unsigned long long)beside->first_at);
  });
  kProto.expect_record(kDataUnit, kNotExpected, false, [] { return beside->htid; }, "proto_beside_first_beat");
  kProto.expect_count(1, "after the sharer's two answers");

  // The sharer's own answer, which is refused, then the owner's
  steps.call([] { env->cores[kSharer].snoops_held_until = 0; });
  steps.until([] { return ports->data_at(kSharer, beside->htid, beside->first_at) != 0; }, 500, "the sharer's own SnpRespData");
  kProto.expect_record(kDataUnit, kNotExpected, false, [] { return beside->htid; }, "the sharer's own answer");
  steps.call([] { env->cores[kOwner].snoops_held_until = 0; });
  steps.until([] { return ports->data_at(kOwner, beside->htid, beside->forged_at) != 0; }, 500, "the owner's SnpRespData");

  // Old value of the answer taken, in AtomicData, in the load behind it and in memory
  steps.until([] { return !env->cores[kRequester].atomics.empty() && find_load(kReader, 2); }, 3000, "the atomic and the load behind it");
  steps.call([] {
    expect_value("AtomicData old value", env->cores[kRequester].atomics.front().value, beside->owned);
    const LoadResult* result = find_load(kReader, 2);
    if (result) expect_value("word loaded behind the atomic", result->value, beside->owned + kAddend);
  });
  kProto.expect_quiet_end(2);
  steps.call([] { expect_value("memory word after the atomic", env->backing.read(beside->line)[kAtomicWord], beside->owned + kAddend); });
}

// ----------------------------------------------------------------------------
// Early CompAck while the tracker's previous transaction waits in the table
// ----------------------------------------------------------------------------
// A load served by forwarding keeps its CompAck, so its tracker waits in the
// CompAck table. Stores to lines no core holds then take trackers in turn,
// each answered by Grant, until one takes that tracker and gets no Grant.
// Its requester sends a CompAck naming the tracker before any completion has
// gone out. It must be refused as code 5 naming the tracker and must not end
// the store's transaction, which then completes once the first CompAck is in.
struct EarlyState {
  uint64_t line      = 0;
  int      htid      = -1;
  int      found     = -1;
  uint64_t issued_at = 0;
  uint64_t forged_at = 0;
};

std::shared_ptr<EarlyState> early;

constexpr int kEarlyReader    = kSharer;
constexpr int kStoreLines     = TB_TRACKERS + 8;
constexpr int kStoresPerCore  = 6;
constexpr int kFirstWriter    = 8;

// Each writer stores fewer lines than its cache holds, so no store evicts
uint64_t store_line(int index) { return make_line(kSlice, (index * 7 + 101) % TB_SF_SETS, static_cast<uint64_t>(9950 + index)); }
int      writer_of(int index) { return kFirstWriter + index / kStoresPerCore; }

bool store_done(int index) {
  const Core& core = env->cores[writer_of(index)];
  return core.holds_unique(store_line(index)) && !core.has_store(store_line(index));
}

bool store_granted(int index, uint64_t after) {
  for (const Message& m : ports->replies)
    if (m.opcode == kGrant && m.core == writer_of(index) && m.cycle > after) return true;
  return false;
}

void setup_early_ack() {
  early       = std::make_shared<EarlyState>();
  early->line = refuse_line(2);
  ports       = watch_slice(kSlice);
  wait_init();
  int go = start_signal();
  steps.then(signalled(run_after(kOwner, go, {store(early->line, 0, value_of(kOwner)), fence()})));
  steps.until([] { return env->cores[kOwner].holds_unique(early->line); }, 500, "the owner's unique copy");

  // Forwarded load with its CompAck held
  steps.call([] {
    env->cores[kEarlyReader].acks_held_until = kForever;
    push_op(kEarlyReader, load(early->line, 0, 1));
  });
  steps.until([] { return find_load(kEarlyReader, 1) != nullptr; }, 2000, "the forwarded load");
  steps.call([] {
    for (const Message& m : ports->snoops)
      if (m.line == early->line) early->htid = m.htid;
    if (htid_class(early->htid) != kHtidTracker) env->fail("setup: snoop of the load names htid %d, not a tracker", early->htid);
    printf("REFUSE load forwarded under htid %d, CompAck held\n", early->htid);
  });
  steps.wait(50);

  // Stores one at a time until one waits without its Grant
  for (int i = 0; i < kStoreLines; i++) {
    steps.call([i] {
      if (early->found >= 0) return;
      early->issued_at = env->cycle;
      push_op(writer_of(i), store(store_line(i), 1, value_of(writer_of(i))));
    });
    steps.until([i] { return early->found >= 0 || store_done(i) || env->cycle > early->issued_at + kStallWindow; }, kStallWindow + 10,
                "the store or its stall");
    steps.call([i] {
      if (early->found >= 0 || store_done(i)) return;
      if (store_granted(i, early->issued_at))
        env->fail("setup: store %d granted but not done after %llu cycles", i, (unsigned long long)kStallWindow);
      early->found = i;
      printf("REFUSE store %d waits without its Grant from %llu\n", i, (unsigned long long)early->issued_at);
    });
  }
  steps.call([] {
    if (early->found < 0) env->fail("setup: no store took tracker htid %d", early->htid);
    forge_response(kSlice, kCompAck, early->htid, writer_of(early->found));
    early->forged_at = env->cycle;
  });
  steps.until([] { return ports->answer_at(writer_of(early->found), early->htid, kCompAck, early->forged_at) != 0; }, 200,
              "the early CompAck at the slice");
  kProto.expect_record(kResponseUnit, kNotExpected, false, [] { return early->htid; }, "proto_ack_early_table");
  kProto.expect_count(1, "after the early CompAck");

  // The held CompAck frees the table entry, and the store completes
  steps.call([] { env->cores[kEarlyReader].acks_held_until = 0; });
  steps.until([] { return early->found >= 0 && store_done(early->found); }, 3000, "the waiting store");
  steps.call([] {
    if (!store_granted(early->found, early->forged_at)) env->flag("the waiting store completed without its Grant");
  });
  kProto.expect_quiet_end(1);
}

// ----------------------------------------------------------------------------
// Two refused slots in one transfer
// ----------------------------------------------------------------------------
// A load keeps its CompAck, so the entry its CompAck names stays held: the
// line buffer of CompData from memory, or the tracker of a forwarded
// CompData, which waits in the CompAck table. One s_rsp transfer then
// carries a SnpResp naming that entry in slot 0 (code 5, the entry named)
// and a SnpResp naming a free entry of the same kind in slot 1 (code 4). The
// record must hold slot 0 whole.
struct PairState {
  bool     tracker   = false;
  uint64_t line      = 0;
  int      held      = -1;
  int      free      = -1;
  uint64_t forged_at = 0;
};

std::shared_ptr<PairState> pair;

void setup_two_slots(bool tracker) {
  pair          = std::make_shared<PairState>();
  pair->tracker = tracker;
  pair->line    = refuse_line(tracker ? 4 : 3);
  ports         = watch_slice(kSlice);
  wait_init();
  if (tracker) {
    int go = start_signal();
    steps.then(signalled(run_after(kOwner, go, {store(pair->line, 0, value_of(kOwner)), fence()})));
    steps.until([] { return env->cores[kOwner].holds_unique(pair->line); }, 500, "the owner's unique copy");
  }
  steps.call([] {
    env->cores[kEarlyReader].acks_held_until = kForever;
    push_op(kEarlyReader, load(pair->line, 0, 1));
  });
  steps.until([] { return find_load(kEarlyReader, 1) != nullptr; }, 2000, "the load");
  steps.wait(50);
  steps.call([] {
    if (pair->tracker) {
      for (const Message& m : ports->snoops)
        if (m.line == pair->line) pair->held = m.htid;
      if (htid_class(pair->held) != kHtidTracker) env->fail("setup: snoop of the load names htid %d, not a tracker", pair->held);
      pair->free = (pair->held & ~(TB_TRACKERS - 1)) | ((pair->held + TB_TRACKERS / 2) & (TB_TRACKERS - 1));
    } else {
      for (const Message& m : ports->beats)
        if (m.opcode == kCompData && m.core == kEarlyReader) pair->held = m.htid;
      if (htid_class(pair->held) != kHtidBuffer) env->fail("setup: CompData names htid %d, not a line buffer", pair->held);
      pair->free = (kHtidVictim << kHtidIndexBits) | (TB_VICTIMS - 1);
    }
    forge_response(kSlice, kSnpResp, pair->held, kStranger);
    forge_response(kSlice, kSnpResp, pair->free, kStranger);
    pair->forged_at = env->cycle;
  });
  steps.until([] { return ports->answer_at(kStranger, pair->free, kSnpResp, pair->forged_at) != 0; }, 200, "the two SnpResp at the slice");
  steps.call([] {
    const Message* first  = nullptr;
    const Message* second = nullptr;
    for (const Message& m : ports->answers) {
      if (m.cycle <= pair->forged_at || m.core != kStranger) continue;
      if (m.htid == pair->held) first = &m;
      if (m.htid == pair->free) second = &m;
    }
    printf("REFUSE SnpResp to htid %d and to free htid %d\n", pair->held, pair->free);
    if (!first || !second || first->cycle != second->cycle || first->slot != 0 || second->slot != 1)
      env->fail("setup: the two SnpResp are not slots 0 and 1 of one transfer");
  });
  kProto.expect_record(kResponseUnit, kNotExpected, true, [] { return pair->held; }, tracker ? "proto_two_slots_tracker" : "proto_two_slots");
  kProto.expect_count(2, "after the transfer");
  steps.call([] { env->cores[kEarlyReader].acks_held_until = 0; });
  kProto.expect_quiet_end(2);
}

// ----------------------------------------------------------------------------
// Two refused CompAcks to one tracker in one transfer
// ----------------------------------------------------------------------------
// A forwarded load keeps its CompAck, so its tracker waits in the CompAck
// table. A core that is not the requester then sends two CompAcks naming the
// tracker in one s_rsp transfer. Both are refused as code 5 naming the
// tracker, the count must grow by two, and the load's own CompAck still ends
// the transaction.
void setup_two_acks() {
  pair          = std::make_shared<PairState>();
  pair->tracker = true;
  pair->line    = refuse_line(6);
  ports         = watch_slice(kSlice);
  wait_init();
  int go = start_signal();
  steps.then(signalled(run_after(kOwner, go, {store(pair->line, 0, value_of(kOwner)), fence()})));
  steps.until([] { return env->cores[kOwner].holds_unique(pair->line); }, 500, "the owner's unique copy");
  steps.call([] {
    env->cores[kEarlyReader].acks_held_until = kForever;
    push_op(kEarlyReader, load(pair->line, 0, 1));
  });
  steps.until([] { return find_load(kEarlyReader, 1) != nullptr; }, 2000, "the forwarded load");
  steps.wait(50);
  steps.call([] {
    for (const Message& m : ports->snoops)
      if (m.line == pair->line) pair->held = m.htid;
    if (htid_class(pair->held) != kHtidTracker) env->fail("setup: snoop of the load names htid %d, not a tracker", pair->held);
    forge_response(kSlice, kCompAck, pair->held, kStranger);
    forge_response(kSlice, kCompAck, pair->held, kStranger);
    pair->forged_at = env->cycle;
  });
  steps.until(
      [] {
        int seen = 0;
        for (const Message& m : ports->answers)
          if (m.cycle > pair->forged_at && m.core == kStranger && m.htid == pair->held && m.opcode == kCompAck) seen++;
        return seen == 2;
      },
      200, "the two CompAcks at the slice");
  steps.call([] {
    const Message* first  = nullptr;
    const Message* second = nullptr;
    for (const Message& m : ports->answers) {
      if (m.cycle <= pair->forged_at || m.core != kStranger || m.htid != pair->held) continue;
      if (m.slot == 0) first = &m;
      if (m.slot == 1) second = &m;
    }
    printf("REFUSE two CompAcks from core %d to tracker htid %d\n", kStranger, pair->held);
    if (!first || !second || first->cycle != second->cycle) env->fail("setup: the two CompAcks are not slots 0 and 1 of one transfer");
  });
  kProto.expect_record(kResponseUnit, kNotExpected, true, [] { return pair->held; }, "proto_two_acks_tracker");
  kProto.expect_count(2, "after the transfer");

  // The load's own CompAck frees the table entry, and a store to the line follows
  steps.call([] {
    env->cores[kEarlyReader].acks_held_until = 0;
    push_op(kOwner, store(pair->line, 1, value_of(kOwner)));
  });
  steps.until([] { return env->cores[kOwner].holds_unique(pair->line) && !env->cores[kOwner].has_store(pair->line); }, 2000,
              "the owner's store after the CompAck");
  kProto.expect_quiet_end(2);
}

// ----------------------------------------------------------------------------
// Early CompAck to a line buffer
// ----------------------------------------------------------------------------
// A store to a line that no core holds gets its Grant at once, and with the
// memory read data held its tracker hands the transaction to the line buffer
// of its read (ARID). The requester then sends a CompAck naming the buffer
// before any CompData has gone out. It must be refused as code 5 naming the
// buffer. The buffer must keep the line after its CompData, so a load from
// another core is snooped only after the requester's own CompAck.
struct BufferState {
  uint64_t line      = 0;
  uint64_t stored    = 0;
  int      htid      = -1;
  uint64_t forged_at = 0;
  uint64_t data_at   = 0;
  uint64_t acked_at  = 0;
};

std::shared_ptr<BufferState> buffer;

uint64_t snoop_of_line(uint64_t line, uint64_t after) {
  for (const Message& m : ports->snoops)
    if (m.line == line && m.cycle > after) return m.cycle;
  return 0;
}

void setup_early_buffer_ack() {
  buffer         = std::make_shared<BufferState>();
  buffer->line   = refuse_line(5);
  buffer->stored = value_of(kRequester);
  ports          = watch_slice(kSlice);
  wait_init();
  steps.call([] {
    env->memory[kSlice].r_held             = true;
    env->cores[kRequester].acks_held_until = kForever;
    push_op(kRequester, store(buffer->line, 0, buffer->stored));
  });
  steps.until(
      [] {
        bool granted = false;
        for (const Message& m : ports->replies)
          if (m.opcode == kGrant && m.core == kRequester) granted = true;
        for (const Message& m : ports->reads)
          if (m.line == buffer->line) buffer->htid = (kHtidBuffer << kHtidIndexBits) | (m.htid & 63);
        return granted && buffer->htid >= 0;
      },
      500, "the store's Grant and memory read");
  steps.wait(30);
  steps.call([] {
    if (!ports->beats.empty()) env->fail("setup: CompData sent with the read data held");
    printf("REFUSE store granted, read in line buffer htid %d, CompData held\n", buffer->htid);
    forge_response(kSlice, kCompAck, buffer->htid, kRequester);
    buffer->forged_at = env->cycle;
  });
  steps.until([] { return ports->answer_at(kRequester, buffer->htid, kCompAck, buffer->forged_at) != 0; }, 200, "the early CompAck at the slice");
  kProto.expect_record(kResponseUnit, kNotExpected, false, [] { return buffer->htid; }, "proto_ack_early_buffer");
  kProto.expect_count(1, "after the early CompAck");

  // CompData, then a load from another core while the CompAck is held
  steps.call([] { env->memory[kSlice].r_held = false; });
  steps.until(
      [] {
        for (const Message& m : ports->beats)
          if (m.opcode == kCompData && m.htid == buffer->htid && m.core == kRequester) buffer->data_at = m.cycle;
        return buffer->data_at != 0 && env->cores[kRequester].holds_unique(buffer->line);
      },
      1000, "the store's CompData");
  steps.call([] { push_op(kReader, load(buffer->line, 0, 1)); });
  steps.wait(200);
  steps.call([] {
    uint64_t snooped = snoop_of_line(buffer->line, buffer->forged_at);
    if (snooped)
      env->flag("load snooped at %llu while the line buffer waits for its CompAck (CompData at %llu)", (unsigned long long)snooped,
                (unsigned long long)buffer->data_at);
    env->cores[kRequester].acks_held_until = 0;
  });
  steps.until(
      [] {
        buffer->acked_at = ports->answer_at(kRequester, buffer->htid, kCompAck, buffer->data_at);
        return buffer->acked_at != 0 && find_load(kReader, 1) != nullptr;
      },
      2000, "the requester's CompAck and the load");
  steps.call([] {
    uint64_t snooped = snoop_of_line(buffer->line, buffer->forged_at);
    printf("REFUSE CompData at %llu, CompAck at %llu, load snooped at %llu\n", (unsigned long long)buffer->data_at,
           (unsigned long long)buffer->acked_at, (unsigned long long)snooped);
    if (!snooped || snooped < buffer->acked_at) env->flag("load snooped at %llu, before the CompAck at %llu", (unsigned long long)snooped,
                                                          (unsigned long long)buffer->acked_at);
    const LoadResult* result = find_load(kReader, 1);
    if (result) expect_value("word loaded after the store", result->value, buffer->stored);
  });
  kProto.expect_quiet_end(1);
}

// ----------------------------------------------------------------------------
// CompAck and opcode 3 naming a victim entry
// ----------------------------------------------------------------------------
// No victim entry takes a CompAck. In an idle slice a CompAck naming a victim
// entry names a free entry and is recorded as code 4, and a message with
// opcode 3 naming the same entry as code 3. Neither record gives an htid.
std::shared_ptr<int> victim_htid;

void setup_victim_ack() {
  victim_htid  = std::make_shared<int>((kHtidVictim << kHtidIndexBits) | (TB_VICTIMS - 1));
  ports        = watch_slice(kSlice);
  wait_init();
  steps.wait(50);
  steps.call([] { forge_response(kSlice, kCompAck, *victim_htid, kStranger); });
  steps.until([] { return ports->answer_at(kStranger, *victim_htid, kCompAck, 0) != 0; }, 200, "the CompAck at the slice");
  kProto.expect_record(kResponseUnit, kFreeEntry, false, nullptr, "proto_ack_victim");
  kProto.expect_count(1, "after the CompAck");
  steps.call([] { forge_response(kSlice, kOpcodeThree, *victim_htid, kStranger); });
  steps.until([] { return ports->answer_at(kStranger, *victim_htid, kOpcodeThree, 0) != 0; }, 200, "the opcode 3 message at the slice");
  kProto.expect_record(kResponseUnit, kOpcodeThree, false, nullptr, "opcode 3 to a victim entry");
  kProto.expect_quiet_end(2);
}

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
TestCase scenario(const char* name, std::function<void()> setup, bool packed, const char* cover = "PROTO code 5 recorded") {
  return scenario_frame(name, setup, {cover}, {}, [packed](Config& config) {
    config.hop_min = kHop;
    config.hop_max = kHop;
    if (packed) config.pack_rsp = 1.0;
  });
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("proto_beside_first_beat", setup_beside, false));
  tests.push_back(scenario("proto_ack_early_table", setup_early_ack, false));
  tests.push_back(scenario("proto_two_slots", [] { setup_two_slots(false); }, true));
  tests.push_back(scenario("proto_two_slots_tracker", [] { setup_two_slots(true); }, true));
  tests.push_back(scenario("proto_two_acks_tracker", setup_two_acks, true));
  tests.push_back(scenario("proto_ack_early_buffer", setup_early_buffer_ack, false));
  tests.push_back(scenario("proto_ack_victim", setup_victim_ack, false, "PROTO code 4 recorded"));
}

}  // namespace
}  // namespace racing_answers

namespace stray_messages {
namespace {

// ----------------------------------------------------------------------------
// Stray messages to a busy line buffer
// ----------------------------------------------------------------------------
// A load misses to memory, whose reads take 800 cycles here. Its line buffer
// is named by the ARID of its read, so while the read is out the buffer is
// known and busy. A SnpResp naming it is a response its target does not
// expect (code 5), and a WriteData naming it is data for an entry that
// expects none (code 6). Both must be dropped and recorded, and the load must
// still complete with the memory data.
constexpr int      kStraySlice   = 3;
constexpr int      kStrayCore    = 9;
constexpr int      kStrayUnit    = 8;
constexpr int      kStrayDatUnit = 9;
constexpr uint64_t kStrayTag     = 9100;

uint64_t stray_line() { return make_line(kStraySlice, 77 % TB_SF_SETS, kStrayTag); }

int buffer_htid = -1;

void watch_read() {
  Vcvh_top* top = env->top;
  if (buffer_htid >= 0 || env->in_reset) return;
  if (PORT_GET(m_axi_arvalid, kStraySlice, 1) && (PORT_GET(m_axi_araddr, kStraySlice, 48) >> 6) == stray_line())
    buffer_htid = kHtidBuffer << kHtidIndexBits | static_cast<int>(PORT_GET(m_axi_arid, kStraySlice, 7));
}

void expect_record(int code, int unit, const char* name) {
  steps.wait(120);
  steps.read(rec_info(kStraySlice, kErrProto), [=](uint32_t data, bool, int) {
    int got_unit = static_cast<int>(data >> 2 & 15);
    int syndrome = static_cast<int>(data >> 6 & 255);
    printf("STRAY %-28s REC_INFO %08x unit %d syndrome %d\n", name, data, got_unit, syndrome);
    if (!(data & 1) || got_unit != unit || syndrome != code)
      env->fail("%s: PROTO record %08x, expected valid, unit %d, syndrome %d", name, data, unit, code);
  });
  steps.write(rec_info(kStraySlice, kErrProto), 1);
}

void setup_stray_buffer() {
  buffer_htid = -1;
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  int go   = program_signal();
  int done = run_after(0, go, {load(stray_line(), 3)});
  steps.call([=] { env->signals.insert(go); });
  steps.until([] { return buffer_htid >= 0; }, 2000, "the memory read of the load");

  steps.call([] {
    InResponse response;
    response.opcode = kSnpResp;
    response.htid   = buffer_htid;
    response.source = kStrayCore;
    response.stray  = true;
    env->crossbar.send_response(kStrayCore, kStraySlice, response);
  });
  expect_record(5, kStrayUnit, "SnpResp to a busy line buffer");

  steps.call([] {
    InData data;
    data.opcode = kWriteData;
    data.htid   = buffer_htid;
    data.source = kStrayCore;
    data.line   = stray_line();
    data.stray  = true;
    env->crossbar.send_data(kStrayCore, kStraySlice, data);
  });
  expect_record(6, kStrayDatUnit, "WriteData to a busy line buffer");

  steps.then(signalled(done));
  steps.expect(err_count(kStraySlice, kErrProto), 0xffffffffu, 2, "PROTO count after two stray messages");

  // Credits returned: traffic of the slice keeps going
  int after = run_after(kStrayCore, done, {store(stray_line(), 1, 0x5717a9), fence(), load(stray_line(), 1)});
  steps.then(signalled(after));
}

void add_tests(std::vector<TestCase>& tests) {
  auto configure = [](Config& config) { config.mem_latency = 800; };
  tests.push_back(scenario_frame("proto_stray_buffer", setup_stray_buffer, {"PROTO code 5 recorded", "PROTO code 6 recorded"}, {100000, 30000},
                                 configure, watch_read, HookOrder::kBeforeSteps));
}

}  // namespace
}  // namespace stray_messages

namespace configure_first {
namespace {

// ----------------------------------------------------------------------------
// Second dirty SnpRespData for one recall
// ----------------------------------------------------------------------------
// Twelve lines of one set are O in the owner and S in the sharer, so the
// miss to a thirteenth line recalls one of them from both cores. The sharer
// has a store with permission that it does not write yet, so it keeps its
// SnpResp. Once the owner's dirty SnpRespData has been taken, the sharer
// sends a forged SnpRespData marked dirty with other data for the same
// recall. It must be dropped and recorded as code 7, the recall must still
// wait for the sharer's own answer, and memory must keep the owner's data.
constexpr int      kDirtySlice   = 6;
constexpr int      kDirtySet     = 150 % TB_SF_SETS;
constexpr int      kOwner        = 10;
constexpr int      kSharer       = 11;
constexpr int      kMisser       = 12;
constexpr int      kLateReader   = 13;
constexpr int      kLastReader   = 14;
constexpr int      kDataUnit     = 9;
constexpr int      kSecondDirty  = 7;
constexpr int      kDirtyWord    = 2;
constexpr uint64_t kForgedMark   = 0x5a5a5a5a00000000ull;
constexpr uint64_t kSharerHold   = 200;

uint64_t dirty_line(int index) { return make_line(kDirtySlice, kDirtySet, static_cast<uint64_t>(9300 + index)); }
uint64_t sharer_store_line() { return make_line(2, 33 % TB_SF_SETS, 9320); }

struct DirtyState {
  std::vector<uint64_t> owned;
  int      htid          = -1;
  uint64_t victim        = 0;
  uint32_t targets       = 0;
  uint64_t recall_at     = 0;
  uint64_t owner_data_at = 0;
  uint64_t forged_at     = 0;
  uint64_t sharer_at     = 0;
  uint64_t late_data_at  = 0;
  uint64_t store_at      = 0;
  uint64_t permission_at = 0;
};

std::shared_ptr<DirtyState> dirty;

void watch_dirty() {
  if (env->in_reset || !dirty) return;
  Vcvh_top* top = env->top;
  int       k   = kDirtySlice;
  if (dirty->htid < 0 && PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1) && PORT_GET(m_snp_opcode, k, 3) == kSnpRecall) {
    dirty->htid      = static_cast<int>(PORT_GET(m_snp_htid, k, kHtidBits));
    dirty->victim    = PORT_GET(m_snp_addr, k, 48) >> 6;
    dirty->targets   = static_cast<uint32_t>(PORT_GET(m_snp_targets, k, 32));
    dirty->recall_at = env->cycle;
  }
  if (dirty->htid < 0) return;

  // Last beat of each SnpRespData quoting the recall
  if (PORT_GET(s_dat_valid, k, 1) && PORT_GET(s_dat_ready, k, 1) && PORT_GET(s_dat_beat, k, 1) == 1 &&
      PORT_GET(s_dat_opcode, k, 1) == kSnpRespData && static_cast<int>(PORT_GET(s_dat_htid, k, kHtidBits)) == dirty->htid) {
    int source = static_cast<int>(PORT_GET(s_dat_src, k, 5));
    if (source == kOwner && !dirty->owner_data_at) dirty->owner_data_at = env->cycle;
    if (source == kSharer && !dirty->forged_at) dirty->forged_at = env->cycle;
  }
  if (PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = k * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1)) continue;
      int htid   = static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits));
      int source = static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5));
      if (htid == dirty->htid && source == kSharer && !dirty->sharer_at) dirty->sharer_at = env->cycle;
    }
  if (!dirty->late_data_at && PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1) &&
      static_cast<int>(PORT_GET(m_dat_tgt, k, 5)) == kLateReader)
    dirty->late_data_at = env->cycle;
}

void forge_second_dirty() {
  InData forged;
  forged.opcode = kSnpRespData;
  forged.htid   = dirty->htid;
  forged.source = kSharer;
  forged.line   = dirty->victim;
  forged.dirty  = true;
  for (int word = 0; word < kWords; word++) forged.data[word] = kForgedMark | static_cast<uint64_t>(word);
  forged.stray = true;
  env->crossbar.send_data(kSharer, kDirtySlice, forged);
}

uint64_t owned_value(uint64_t line) {
  for (int index = 0; index < kWays; index++)
    if (dirty_line(index) == line) return dirty->owned[static_cast<size_t>(index)];
  return 0;
}

void setup_second_dirty() {
  dirty            = std::make_shared<DirtyState>();
  env->sample_hook = watch_dirty;
  for (int index = 0; index < kWays; index++) dirty->owned.push_back(value_of(kOwner));
  wait_init();
  int go = start_signal();

  // Owner dirty, then sharer clean, in every way of the set
  std::vector<Operation> own, share;
  for (int index = 0; index < kWays; index++) own.push_back(store(dirty_line(index), kDirtyWord, dirty->owned[static_cast<size_t>(index)]));
  own.push_back(fence());
  for (int index = 0; index < kWays; index++) share.push_back(load_ahead(dirty_line(index)));
  int owned  = run_after(kOwner, go, own);
  int shared = run_after(kSharer, owned, share);
  steps.then(signalled(shared));
  steps.until(
      [] {
        for (int index = 0; index < kWays; index++)
          if (env->reference.directory_state(dirty_line(index)) != kDirO) return false;
        return true;
      },
      500, "every line of the set in state O");

  // Sharer takes permission for a store that it keeps unwritten
  steps.call([] {
    env->cores[kSharer].stores_held_until = ~0ull;
    push_op(kSharer, store(sharer_store_line(), 1, value_of(kSharer)));
  });
  steps.until([] { return env->cores[kSharer].has_store(sharer_store_line()); }, 200, "the sharer's store in its buffer");
  steps.call([] { dirty->store_at = env->cycle; });

  // The store enters the buffer a cycle before its ReadUnique is sent, and a
  // snoop is held only behind a store with permission, so the miss waits for
  // the line to be unique in the sharer with the store still unwritten.
  steps.until(
      [] {
        const Core& sharer = env->cores[kSharer];
        return sharer.has_store(sharer_store_line()) && sharer.holds_unique(sharer_store_line()) && sharer.outstanding_count() == 0;
      },
      3000, "the sharer's store permission");
  steps.call([] {
    dirty->permission_at = env->cycle;
    printf("DIRTY sharer's store queued at %llu, its line unique at %llu\n", (unsigned long long)dirty->store_at,
           (unsigned long long)dirty->permission_at);
  });

  // Miss that recalls a way, then the forged answer behind the owner's data
  steps.call([] { push_op(kMisser, load(dirty_line(kWays), 1, 1)); });
  steps.until([] { return dirty->owner_data_at != 0; }, 3000, "the owner's SnpRespData to SnpRecall");
  steps.call([] {
    printf("DIRTY SnpRecall of line %011llx htid %d to %08x at %llu, owner's data taken at %llu\n", (unsigned long long)dirty->victim,
           dirty->htid, dirty->targets, (unsigned long long)dirty->recall_at, (unsigned long long)dirty->owner_data_at);
    if (dirty->targets != (1u << kOwner | 1u << kSharer)) env->fail("SnpRecall to %08x, expected the owner and the sharer", dirty->targets);
    forge_second_dirty();
  });
  steps.until([] { return dirty->forged_at != 0; }, 200, "the forged SnpRespData at the slice");

  // Request to the recalled line while the sharer still holds its answer
  steps.call([] { push_op(kLateReader, load(dirty->victim, kDirtyWord, 2)); });
  steps.wait(120);
  steps.read(rec_info(kDirtySlice, kErrProto), [](uint32_t data, bool, int) {
    int unit     = static_cast<int>(data >> 2 & 15);
    int syndrome = static_cast<int>(data >> 6 & 255);
    int htid     = static_cast<int>(data >> 14 & 255);
    printf("DIRTY PROTO REC_INFO %08x unit %d syndrome %d htid %d%s\n", data, unit, syndrome, htid, data >> 27 & 1 ? " valid" : "");
    if (!(data & 1) || (data & 2) || unit != kDataUnit || syndrome != kSecondDirty)
      env->fail("PROTO record %08x, expected valid without overflow, unit %d, syndrome %d", data, kDataUnit, kSecondDirty);
    if (!(data >> 27 & 1) || htid != dirty->htid) env->fail("PROTO record %08x names htid %d, expected victim entry htid %d", data, htid, dirty->htid);
  });
  expect_slice_count(kDirtySlice, kErrProto, 1, "PROTO");
  steps.read(kRegIrqRaw, [](uint32_t data, bool, int) {
    if (!(data >> kErrProto & 1)) env->fail("IRQ_RAW %03x without the PROTO bit after the record", data);
  });
  steps.call([] {
    if (dirty->sharer_at) env->fail("setup: the sharer answered the recall at %llu, before its stores were written", (unsigned long long)dirty->sharer_at);
    if (dirty->late_data_at) env->fail("CompData of the recalled line at %llu while the recall still waits for the sharer", (unsigned long long)dirty->late_data_at);
  });

  // Sharer writes its store and answers
  steps.call([] { env->cores[kSharer].stores_held_until = env->cycle + kSharerHold; });
  steps.until([] { return find_load(kLateReader, 2) && find_load(kMisser, 1); }, 5000, "the loads behind the recall");
  auto last = std::make_shared<int>(0);
  steps.call([last] { *last = run_after(kLastReader, 0, {load(dirty->victim, kDirtyWord, 3)}); });
  steps.then([last] { return env->signals.count(*last) != 0; });
  steps.until([] { return env->memory[kDirtySlice].idle() && env->crossbar.idle(); }, 2000, "the slice to go idle");
  steps.wait(40);

  steps.call([] {
    printf("DIRTY forged data taken at %llu, sharer's SnpResp at %llu, CompData of the recalled line at %llu\n", (unsigned long long)dirty->forged_at,
           (unsigned long long)dirty->sharer_at, (unsigned long long)dirty->late_data_at);
    uint64_t want = owned_value(dirty->victim);
    if (!dirty->sharer_at || dirty->late_data_at <= dirty->sharer_at)
      env->fail("CompData of the recalled line at %llu, the sharer's SnpResp at %llu", (unsigned long long)dirty->late_data_at,
                (unsigned long long)dirty->sharer_at);
    expect_load(kLateReader, 2, want, "recalled line read during the recall");
    expect_load(kLastReader, 3, want, "recalled line read afterwards");
    uint64_t stored = env->backing.read(dirty->victim)[kDirtyWord];
    if (stored != want) env->fail("memory holds %016llx in word %d of the recalled line, expected the owner's %016llx", (unsigned long long)stored,
                                  kDirtyWord, (unsigned long long)want);
    if (env->crossbar.data_credits(kDirtySlice) != kDatCredits)
      env->fail("slice %d returned %d of its %d s_dat credits", kDirtySlice, env->crossbar.data_credits(kDirtySlice), kDatCredits);
  });
  expect_slice_count(kDirtySlice, kErrProto, 1, "PROTO");
  steps.write(rec_info(kDirtySlice, kErrProto), 1);
}

void configure_second_dirty(Config& config) {
  config.cache_lines = 32;
  config.hold_prob   = 1.0;
}

// ----------------------------------------------------------------------------
// Recall answers that the victim entry does not expect
// ----------------------------------------------------------------------------
// Twelve lines of one set are O in the owner and S in the sharer, and both
// keep their snoops, so the miss to a thirteenth line leaves one recall
// waiting on both cores. A core that holds no copy sends a SnpResp naming the
// victim entry. Once the owner's dirty data has been taken, the owner sends a
// second answer while the sharer still owes its own. Each forged answer must
// be dropped as code 5, and the recall must end only at the sharer's SnpResp
// with the owner's data in memory.
constexpr int      kStrangerSlice = 5;
constexpr int      kStrangerSet   = 170 % TB_SF_SETS;
constexpr int      kRecallOwner   = 16;
constexpr int      kRecallSharer  = 17;
constexpr int      kRecallMisser  = 18;
constexpr int      kStranger      = 19;
constexpr int      kWaitingReader = 20;
constexpr int      kAfterReader   = 21;
constexpr int      kResponseUnit  = 8;
constexpr int      kUnexpected    = 5;
constexpr int      kStrangerWord  = 5;
constexpr uint64_t kRecordWait    = 120;

uint64_t stranger_line(int index) { return make_line(kStrangerSlice, kStrangerSet, static_cast<uint64_t>(9340 + index)); }

struct StrangerState {
  std::vector<uint64_t> owned;
  int      htid            = -1;
  uint64_t victim          = 0;
  uint32_t targets         = 0;
  uint64_t recall_at       = 0;
  uint64_t stranger_at     = 0;
  uint64_t owner_data_at   = 0;
  uint64_t duplicate_at    = 0;
  uint64_t sharer_at       = 0;
  uint64_t waiting_data_at = 0;
};

std::shared_ptr<StrangerState> stranger;

void watch_stranger() {
  if (env->in_reset || !stranger) return;
  Vcvh_top* top = env->top;
  int       k   = kStrangerSlice;
  if (stranger->htid < 0 && PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1) && PORT_GET(m_snp_opcode, k, 3) == kSnpRecall) {
    stranger->htid      = static_cast<int>(PORT_GET(m_snp_htid, k, kHtidBits));
    stranger->victim    = PORT_GET(m_snp_addr, k, 48) >> 6;
    stranger->targets   = static_cast<uint32_t>(PORT_GET(m_snp_targets, k, 32));
    stranger->recall_at = env->cycle;
  }
  if (stranger->htid < 0) return;

  // Owner's SnpRespData, last beat
  if (!stranger->owner_data_at && PORT_GET(s_dat_valid, k, 1) && PORT_GET(s_dat_ready, k, 1) && PORT_GET(s_dat_beat, k, 1) == 1 &&
      PORT_GET(s_dat_opcode, k, 1) == kSnpRespData && static_cast<int>(PORT_GET(s_dat_htid, k, kHtidBits)) == stranger->htid &&
      static_cast<int>(PORT_GET(s_dat_src, k, 5)) == kRecallOwner)
    stranger->owner_data_at = env->cycle;

  // SnpResp quoting the recall, by sender
  if (PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = k * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1)) continue;
      if (static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits)) != stranger->htid) continue;
      int source = static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5));
      if (source == kStranger && !stranger->stranger_at) stranger->stranger_at = env->cycle;
      if (source == kRecallOwner && !stranger->duplicate_at) stranger->duplicate_at = env->cycle;
      if (source == kRecallSharer && !stranger->sharer_at) stranger->sharer_at = env->cycle;
    }
  if (!stranger->waiting_data_at && PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1) &&
      static_cast<int>(PORT_GET(m_dat_tgt, k, 5)) == kWaitingReader)
    stranger->waiting_data_at = env->cycle;
}

void forge_recall_answer(int source) {
  InResponse forged;
  forged.opcode = kSnpResp;
  forged.htid   = stranger->htid;
  forged.source = source;
  forged.stray  = true;
  env->crossbar.send_response(source, kStrangerSlice, forged);
}

// Record, count and interrupt of one refused answer, then both cleared.
// A wrong outcome is reported and the scenario goes on, so that one run shows
// how the recall ends.
void expect_refused(const char* name, uint32_t count) {
  steps.wait(kRecordWait);
  steps.read(rec_info(kStrangerSlice, kErrProto), [name](uint32_t data, bool failed, int) {
    int  unit     = static_cast<int>(data >> 2 & 15);
    int  syndrome = static_cast<int>(data >> 6 & 255);
    int  htid     = static_cast<int>(data >> 14 & 255);
    bool named    = data >> 27 & 1;
    printf("STRANGER %-24s REC_INFO %08x unit %d syndrome %d htid %d%s\n", name, data, unit, syndrome, htid, named ? " valid" : "");
    bool good = !failed && (data & 1) && !(data & 2) && unit == kResponseUnit && syndrome == kUnexpected && named && htid == stranger->htid;
    if (good) env->cover("recall answer refused");
    if (failed || !(data & 1) || (data & 2) || unit != kResponseUnit || syndrome != kUnexpected)
      env->flag("%s: PROTO record %08x, expected valid without overflow, unit %d, syndrome %d", name, data, kResponseUnit, kUnexpected);
    if (!named || htid != stranger->htid) env->flag("%s: PROTO record %08x names htid %d, expected victim entry htid %d", name, data, htid, stranger->htid);
  });
  expect_slice_count(kStrangerSlice, kErrProto, count, "PROTO");
  steps.read(kRegIrqRaw, [name](uint32_t data, bool, int) {
    if (!(data >> kErrProto & 1)) env->flag("%s: IRQ_RAW %03x without the PROTO bit after the record", name, data);
  });
  steps.call([name] {
    if (!env->top->irq_error) env->flag("%s: irq_error low with PROTO recorded and enabled at reset", name);
    if (stranger->sharer_at) env->fail("setup: the sharer answered the recall at %llu while its snoops were held", (unsigned long long)stranger->sharer_at);
    if (stranger->waiting_data_at)
      env->flag("%s: CompData of the recalled line at %llu while the recall still waits for the sharer", name,
                (unsigned long long)stranger->waiting_data_at);
  });
  steps.write(rec_info(kStrangerSlice, kErrProto), 1);
  steps.write(kRegIrqStatus, 1u << kErrProto);
  steps.call([name] {
    if (env->top->irq_error) env->flag("%s: irq_error still high after REC_INFO and IRQ_STATUS were cleared", name);
  });
}

uint64_t stranger_owned(uint64_t line) {
  for (int index = 0; index < kWays; index++)
    if (stranger_line(index) == line) return stranger->owned[static_cast<size_t>(index)];
  return 0;
}

void setup_recall_stranger() {
  stranger         = std::make_shared<StrangerState>();
  env->sample_hook = watch_stranger;
  for (int index = 0; index < kWays; index++) stranger->owned.push_back(value_of(kRecallOwner));
  wait_init();
  int go = start_signal();

  // Owner dirty, then sharer clean, in every way of the set
  std::vector<Operation> own, share;
  for (int index = 0; index < kWays; index++)
    own.push_back(store(stranger_line(index), kStrangerWord, stranger->owned[static_cast<size_t>(index)]));
  own.push_back(fence());
  for (int index = 0; index < kWays; index++) share.push_back(load_ahead(stranger_line(index)));
  int owned  = run_after(kRecallOwner, go, own);
  int shared = run_after(kRecallSharer, owned, share);
  steps.then(signalled(shared));
  steps.until(
      [] {
        for (int index = 0; index < kWays; index++)
          if (env->reference.directory_state(stranger_line(index)) != kDirO) return false;
        return true;
      },
      500, "every line of the set in state O");

  // Both holders keep their snoops, then the miss recalls a way
  steps.call([] {
    env->cores[kRecallOwner].snoops_held_until  = ~0ull;
    env->cores[kRecallSharer].snoops_held_until = ~0ull;
    push_op(kRecallMisser, load(stranger_line(kWays), 1, 1));
  });
  steps.until([] { return stranger->htid >= 0; }, 3000, "the SnpRecall of a way");
  steps.wait(20);
  steps.call([] {
    printf("STRANGER SnpRecall of line %011llx htid %d to %08x at %llu\n", (unsigned long long)stranger->victim, stranger->htid,
           stranger->targets, (unsigned long long)stranger->recall_at);
    if (stranger->targets != (1u << kRecallOwner | 1u << kRecallSharer))
      env->fail("SnpRecall to %08x, expected the owner and the sharer", stranger->targets);
    if (stranger->owner_data_at) env->fail("setup: the owner answered the recall at %llu while its snoops were held", (unsigned long long)stranger->owner_data_at);
    push_op(kWaitingReader, load(stranger->victim, kStrangerWord, 2));
    forge_recall_answer(kStranger);
  });
  steps.until([] { return stranger->stranger_at != 0; }, 200, "the stranger's SnpResp at the slice");
  expect_refused("SnpResp from a stranger", 1);

  // Owner answers, then answers again
  steps.call([] { env->cores[kRecallOwner].snoops_held_until = 0; });
  steps.until([] { return stranger->owner_data_at != 0; }, 1000, "the owner's SnpRespData to SnpRecall");
  steps.call([] { forge_recall_answer(kRecallOwner); });
  steps.until([] { return stranger->duplicate_at != 0; }, 200, "the owner's second answer at the slice");
  expect_refused("second answer of the owner", 2);

  // Sharer answers, the line is served afterwards
  steps.call([] { env->cores[kRecallSharer].snoops_held_until = 0; });
  steps.until([] { return find_load(kWaitingReader, 2) && find_load(kRecallMisser, 1); }, 5000, "the loads behind the recall");
  auto last = std::make_shared<int>(0);
  steps.call([last] { *last = run_after(kAfterReader, 0, {load(stranger->victim, kStrangerWord, 3)}); });
  steps.then([last] { return env->signals.count(*last) != 0; });
  steps.until([] { return env->memory[kStrangerSlice].idle() && env->crossbar.idle(); }, 2000, "the slice to go idle");
  steps.wait(40);

  steps.call([] {
    printf("STRANGER stranger's SnpResp at %llu, owner's data at %llu, owner's second answer at %llu, sharer's SnpResp at %llu, "
           "CompData of the recalled line at %llu\n",
           (unsigned long long)stranger->stranger_at, (unsigned long long)stranger->owner_data_at, (unsigned long long)stranger->duplicate_at,
           (unsigned long long)stranger->sharer_at, (unsigned long long)stranger->waiting_data_at);
    uint64_t want = stranger_owned(stranger->victim);
    if (!stranger->sharer_at || stranger->waiting_data_at <= stranger->sharer_at)
      env->fail("CompData of the recalled line at %llu, the sharer's SnpResp at %llu", (unsigned long long)stranger->waiting_data_at,
                (unsigned long long)stranger->sharer_at);
    expect_load(kWaitingReader, 2, want, "recalled line read during the recall");
    expect_load(kAfterReader, 3, want, "recalled line read afterwards");
    uint64_t stored = env->backing.read(stranger->victim)[kStrangerWord];
    if (stored != want)
      env->fail("memory holds %016llx in word %d of the recalled line, expected the owner's %016llx", (unsigned long long)stored, kStrangerWord,
                (unsigned long long)want);
    if (env->crossbar.data_credits(kStrangerSlice) != kDatCredits)
      env->fail("slice %d returned %d of its %d s_dat credits", kStrangerSlice, env->crossbar.data_credits(kStrangerSlice), kDatCredits);
  });

  // The real answers raised no record
  steps.read(rec_info(kStrangerSlice, kErrProto), [](uint32_t data, bool failed, int) {
    if (failed || (data & 1)) env->fail("PROTO record %08x after the real answers, expected none", data);
  });
  expect_slice_count(kStrangerSlice, kErrProto, 2, "PROTO");
}

void configure_recall_stranger(Config& config) { config.cache_lines = 32; }

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("proto_second_dirty", configure_second_dirty, setup_second_dirty,
                           {"PROTO code 7 recorded", "SnpRecall of an O or U line", "SnpRespData dirty to SnpRecall", "request to a line in recall"}));
  tests.push_back(scenario("proto_recall_stranger", configure_recall_stranger, setup_recall_stranger,
                           {"recall answer refused", "PROTO code 5 recorded", "SnpRecall of an O or U line", "request to a line in recall"}));
}

}  // namespace
}  // namespace configure_first

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_protocol_tests(std::vector<TestCase>& tests) {
  unexpected_answers::add_tests(tests);
  racing_answers::add_tests(tests);
  stray_messages::add_tests(tests);
  configure_first::add_tests(tests);
}
