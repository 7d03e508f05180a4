// ============================================================================
// tb_tests_probe.cpp
// Unexpected snoop answers and CompAcks at trackers
// ============================================================================
#include <cstdio>
#include <functional>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_proto.h"
#include "tb_tests.h"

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

uint64_t probe_line(int index) { return make_line(kSlice, (index * 41 + 17) % TB_SF_SETS, static_cast<uint64_t>(9700 + index)); }

// ----------------------------------------------------------------------------
// Programs and registers
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xe0) << 48) | (stamp++ * 0x01000011ull); }

const ProtoSlice kProto{kSlice, "PROBE", true, true};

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
  printf("PROBE forged %s from core %d naming htid %d taken at %llu\n", s.test.data ? "SnpRespData" : "SnpResp", s.forger, s.htid,
         (unsigned long long)forged_seen(s.forged_at));
}

void setup_snoop_wait(const WaitCase& test) {
  wait_state   = std::make_shared<WaitState>();
  WaitState& s = *wait_state;
  s.test       = test;
  s.line       = probe_line(test.request);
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
    printf("PROBE %s to %08x htid %d at %llu\n", snoop_name(s.snoop), s.targets, s.htid, (unsigned long long)s.snoop_at);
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
    printf("PROBE forged %llu, core %d answered %llu, core %d released %llu answered %llu, request went on %llu\n", (unsigned long long)s.forged_at,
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
  ack->line   = probe_line(10 + static_cast<int>(kind));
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
    printf("PROBE load completed at %llu, htid %d\n", (unsigned long long)ack->completed, ack->htid);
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
    printf("PROBE forged CompAck from core %d naming htid %d taken at %llu\n", ack_forger(), ack->htid,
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
    printf("PROBE forged %llu, held message released %llu arrived %llu, later store served %llu\n", (unsigned long long)ack->forged_at,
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
    printf("PROBE SnpInvalidateSet htid %d at %llu, 31 SnpResp by %llu\n", sweep->htid, (unsigned long long)sweep->sent,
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
    printf("PROBE forged %s from core %d naming htid %d taken at %llu\n", data ? "SnpRespData" : "SnpResp", kSweepRepeat, sweep->htid,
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
    printf("PROBE forged %llu, holder released %llu answered %llu, parked load served %llu\n", (unsigned long long)sweep->forged_at,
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
  return proto_scenario(name, setup, covers);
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

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_probe_tests(std::vector<TestCase>& tests) {
  for (const WaitCase& test : kWaitCases) tests.push_back(scenario(test.name, [test] { setup_snoop_wait(test); }));
  tests.push_back(scenario("proto_ack_stranger_buffer", [] { setup_ack(AckCase::StrangerBuffer, "proto_ack_stranger_buffer"); }));
  tests.push_back(scenario("proto_ack_stranger", [] { setup_ack(AckCase::StrangerTracker, "proto_ack_stranger"); }));
  tests.push_back(scenario("proto_ack_repeat", [] { setup_ack(AckCase::Repeat, "proto_ack_repeat"); }));
  tests.push_back(scenario("proto_sweep_repeat", [] { setup_sweep(false); }, {"PROTO code 5 recorded", "SnpInvalidateSet"}));
  tests.push_back(scenario("proto_sweep_late_data", [] { setup_sweep(true); }, {"PROTO code 5 recorded", "SnpInvalidateSet"}));
}
