// ============================================================================
// tb_tests_refuse.cpp
// Answers and CompAcks that the home must refuse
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

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice        = 3;
constexpr int      kResponseUnit = 8;
constexpr int      kDataUnit     = 9;
constexpr int      kOpcodeThree  = 3;
constexpr int      kFreeEntry    = 4;
constexpr int      kNotExpected  = 5;
constexpr uint64_t kForgedMark   = 0xbad5eed000000000ull;
constexpr uint64_t kHoldWindow   = 600;
constexpr uint64_t kForever      = ~0ull;

// Cores, 31 waits for the end of the steps
constexpr int kOwner     = 1;
constexpr int kSharer    = 2;
constexpr int kThird     = 3;
constexpr int kRequester = 4;
constexpr int kStranger  = 5;
constexpr int kReader    = 6;
constexpr int kChecker   = 7;
constexpr int kLateCore  = 24;

// Words of the line
constexpr int      kOwnedWord  = 0;
constexpr int      kStoredWord = 1;
constexpr int      kAtomicWord = 2;
constexpr uint64_t kAddend     = 9;

uint64_t refuse_line(int index) { return make_line(kSlice, (index * 37 + 11) % TB_SF_SETS, static_cast<uint64_t>(9900 + index)); }

bool forged(uint64_t word) { return (word >> 32) == (kForgedMark >> 32); }

// ----------------------------------------------------------------------------
// Programs and registers
// ----------------------------------------------------------------------------
uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xc0) << 48) | (stamp++ * 0x01000101ull); }

const ProtoSlice kProto{kSlice, "REFUSE", true, true};

std::shared_ptr<SliceLog> ports;

// Forged words that leave the slice
struct Marks {
  bool     allowed = false;
  uint64_t at      = 0;
};

Marks marks;

void check_marks(const char* where, uint64_t word) {
  if (!forged(word) || marks.allowed || marks.at) return;
  marks.at = env->cycle;
  env->flag("refused data %016llx left the slice on %s at cycle %llu", (unsigned long long)word, where, (unsigned long long)env->cycle);
}

void start_log() {
  ports           = watch_slice(kSlice);
  ports->report   = "REFUSE";
  ports->outbound = check_marks;
  marks           = Marks{};
}

uint64_t written_at(uint64_t line, uint64_t after) {
  return first_of(ports->writes, [=](const Message& m) { return m.line == line && m.cycle > after; });
}

// ----------------------------------------------------------------------------
// Forged messages
// ----------------------------------------------------------------------------
InData forged_data(int htid, int source, uint64_t line) {
  InData data;
  data.opcode = kSnpRespData;
  data.htid   = htid;
  data.source = source;
  data.line   = line;
  data.dirty  = true;
  for (int word = 0; word < kWords; word++) data.data[word] = kForgedMark | static_cast<uint64_t>(word);
  data.stray = true;
  return data;
}

// Both queued messages are due before the lane opens
Steps::Step lanes_due() {
  auto end = std::make_shared<uint64_t>(0);
  return [end] {
    if (!*end) *end = env->cycle + static_cast<uint64_t>(env->config.hop_max) + 2;
    env->progress = env->cycle;
    return env->cycle >= *end;
  };
}

// ----------------------------------------------------------------------------
// Recall of a clean line
// ----------------------------------------------------------------------------
// Twelve lines of one set are loaded by the owner and then by the sharer, so
// each is O with clean copies in both. A miss to a thirteenth line recalls
// one of them while both holders keep their snoops, and a load of the
// recalled line waits behind the victim entry. Neither holder is dirty, so
// the recall writes nothing to memory.
//
// In the stranger case a core that was not snooped sends a dirty SnpRespData
// naming the victim entry. In the pair case the owner's own SnpResp and a
// copy of it go to the home in the two slots of one s_rsp transfer. Either
// must be refused as code 5, and the waiting load must be served only after
// the sharer's SnpResp, with the line's memory data.
constexpr int kRecallSet = 190 % TB_SF_SETS;

enum class RecallCase { StrangerData, Pair };

struct RecallState {
  RecallCase kind        = RecallCase::StrangerData;
  int        htid        = -1;
  uint64_t   victim      = 0;
  uint32_t   targets     = 0;
  uint64_t   recall_at   = 0;
  uint64_t   forged_at   = 0;
  uint64_t   owner_at    = 0;
  uint64_t   released_at = 0;
  uint64_t   sharer_at   = 0;
};

std::shared_ptr<RecallState> recall;

uint64_t recall_line(int index) { return make_line(kSlice, kRecallSet, static_cast<uint64_t>(9950 + index)); }

uint64_t reader_served() { return ports->served_at(kReader, recall->victim, recall->recall_at); }

void setup_recall(RecallCase kind, const char* name) {
  recall       = std::make_shared<RecallState>();
  recall->kind = kind;
  start_log();
  wait_init();
  int go = start_signal();

  // Owner reads every way, the sharer takes each line by forwarding
  std::vector<Operation> own, share;
  for (int index = 0; index < kWays; index++) {
    own.push_back(load(recall_line(index), 0));
    share.push_back(make_op(Operation::LoadAhead, recall_line(index)));
  }
  int owned = run_after(kOwner, go, own);
  steps.then(signalled(run_after(kSharer, owned, share)));
  steps.until(
      [] {
        for (int index = 0; index < kWays; index++)
          if (env->reference.directory_state(recall_line(index)) != kDirO) return false;
        return true;
      },
      800, "every line of the set in state O");

  // Both holders keep their snoops, then the miss recalls a way
  steps.call([] {
    env->cores[kOwner].snoops_held_until  = kForever;
    env->cores[kSharer].snoops_held_until = kForever;
    push_op(kRequester, load(recall_line(kWays), 1, 1));
  });
  steps.until(
      [] {
        const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpRecall; });
        if (!snoop) return false;
        recall->htid      = snoop->htid;
        recall->victim    = snoop->line;
        recall->targets   = snoop->targets;
        recall->recall_at = snoop->cycle;
        return true;
      },
      3000, "the SnpRecall of a way");
  steps.wait(20);
  steps.call([] {
    printf("REFUSE SnpRecall of line %011llx htid %d to %08x at %llu\n", (unsigned long long)recall->victim, recall->htid, recall->targets,
           (unsigned long long)recall->recall_at);
    if (recall->targets != (1u << kOwner | 1u << kSharer)) env->fail("setup: SnpRecall to %08x, expected the owner and the sharer", recall->targets);
    if (htid_class(recall->htid) != kHtidVictim) env->fail("setup: SnpRecall names htid %d, not a victim entry", recall->htid);
    push_op(kReader, load(recall->victim, kOwnedWord, 2));
  });
  steps.wait(30);

  if (kind == RecallCase::StrangerData) {
    // Dirty data from a core that was not snooped
    steps.call([] {
      env->crossbar.send_data(kStranger, kSlice, forged_data(recall->htid, kStranger, recall->victim));
      recall->forged_at = env->cycle;
    });
    steps.until([] { return ports->data_at(kStranger, recall->htid, recall->forged_at) != 0; }, 200, "the stranger's SnpRespData at the slice");
    kProto.expect_record(kDataUnit, kNotExpected, false, [] { return recall->htid; }, name);
    kProto.expect_count(1, "after the stranger's data");
    steps.wait(kHoldWindow);
    steps.call([] {
      if (uint64_t early = reader_served())
        env->flag("the load of the recalled line was served at %llu with both recall answers held", (unsigned long long)early);
      env->cores[kOwner].snoops_held_until = 0;
    });
    steps.until(
        [] {
          recall->owner_at = ports->answer_at(kOwner, recall->htid, kSnpResp, recall->recall_at);
          return recall->owner_at != 0;
        },
        500, "the owner's SnpResp");
  } else {
    // The owner's SnpResp and a copy of it in one transfer
    steps.call([] {
      env->crossbar.rsp_held[kSlice]       = true;
      env->cores[kOwner].snoops_held_until = 0;
    });
    steps.until([] { return env->crossbar.queued_responses(kSlice) == 1; }, 200, "the owner's SnpResp in the crossbar");
    steps.call([] {
      forge_response(kSlice, kSnpResp, recall->htid, kOwner);
      recall->forged_at = env->cycle;
    });
    steps.then(lanes_due());
    steps.call([] {
      env->crossbar.rsp_pair[kSlice] = true;
      env->crossbar.rsp_held[kSlice] = false;
    });
    steps.until(
        [] {
          recall->owner_at = ports->answer_at(kOwner, recall->htid, kSnpResp, recall->recall_at);
          return recall->owner_at != 0;
        },
        200, "the owner's two answers at the slice");
    steps.call([] {
      int pair = 0;
      for (const Message& m : ports->answers)
        if (m.cycle == recall->owner_at && m.core == kOwner && m.htid == recall->htid && m.opcode == kSnpResp && m.slots == 2) pair++;
      printf("REFUSE owner's SnpResp pair at %llu, %d of 2 slots\n", (unsigned long long)recall->owner_at, pair);
      if (pair != 2) env->fail("setup: the owner's answers took %d slots of the transfer at %llu, expected both", pair, (unsigned long long)recall->owner_at);
    });
    kProto.expect_record(kResponseUnit, kNotExpected, false, [] { return recall->htid; }, name);
    kProto.expect_count(1, "after the pair");
  }

  // Nothing moves while the sharer keeps its answer
  steps.wait(kHoldWindow);
  steps.call([] {
    if (uint64_t early = reader_served())
      env->flag("the load of the recalled line was served at %llu with the sharer's answer held (owner answered at %llu)", (unsigned long long)early,
                (unsigned long long)recall->owner_at);
    recall->released_at                   = env->cycle;
    env->cores[kSharer].snoops_held_until = 0;
  });
  steps.until(
      [] {
        recall->sharer_at = ports->answer_at(kSharer, recall->htid, kSnpResp, recall->released_at);
        return recall->sharer_at && find_load(kReader, 2) && find_load(kRequester, 1);
      },
      3000, "the sharer's SnpResp and the loads behind the recall");
  steps.call([] {
    uint64_t served = reader_served();
    printf("REFUSE forged %llu, owner %llu, sharer released %llu answered %llu, recalled line served %llu\n", (unsigned long long)recall->forged_at,
           (unsigned long long)recall->owner_at, (unsigned long long)recall->released_at, (unsigned long long)recall->sharer_at,
           (unsigned long long)served);
    if (served <= recall->sharer_at)
      env->flag("the load of the recalled line was served at %llu, before the sharer's SnpResp at %llu", (unsigned long long)served,
                (unsigned long long)recall->sharer_at);
    expect_load(kReader, 2, initial_line(recall->victim)[kOwnedWord], "recalled line read during the recall");
  });

  // Memory kept the clean line
  steps.call([] { push_op(kChecker, load(recall->victim, kOwnedWord, 3)); });
  steps.until([] { return find_load(kChecker, 3) != nullptr; }, 3000, "the load afterwards");
  kProto.expect_quiet_end(1);
  steps.call([] {
    expect_load(kChecker, 3, initial_line(recall->victim)[kOwnedWord], "recalled line read afterwards");
    if (uint64_t write = written_at(recall->victim, recall->recall_at))
      env->flag("the recall of a clean line wrote it to memory at %llu", (unsigned long long)write);
    expect_value("memory word of the recalled line", env->backing.read(recall->victim)[kOwnedWord], initial_line(recall->victim)[kOwnedWord]);
  });
}

// ----------------------------------------------------------------------------
// SnpResp and SnpRespData from one core in one cycle
// ----------------------------------------------------------------------------
// A core reads a line and drops its clean copy silently, so the far atomic of
// another core sends SnpUnique to it alone and it answers SnpResp. A forged
// SnpRespData from the same core, naming the same tracker, starts on s_dat
// in the cycle of that SnpResp, or one cycle earlier so that its last beat
// meets it. Its line is either dirty with data unlike memory, or memory's
// data with both beats poisoned. Exactly one of the two must be taken and
// the other recorded as code 5. AtomicData and the memory write are held
// back until the record has been read, so that the reference model can
// follow the message the home took. A refused SnpRespData must leave no
// trace in AtomicData, in memory or in poison.
struct PairCase {
  const char* name;
  bool        poison;
  int         lead;
};

struct PairState {
  PairCase test{};
  uint64_t line      = 0;
  int      htid      = -1;
  uint64_t snoop_at  = 0;
  uint64_t answer_at = 0;
  uint64_t data_at   = 0;
  uint64_t data_last = 0;
  bool     taken     = false;
  bool     decided   = false;
  InData   forged;
};

std::shared_ptr<PairState> pair;

void setup_pair(const PairCase& test) {
  pair       = std::make_shared<PairState>();
  pair->test = test;
  pair->line = refuse_line(20 + test.lead + (test.poison ? 2 : 0));
  start_log();
  wait_init();
  int go = start_signal();

  // Holder left in P without a copy
  steps.then(signalled(run_after(kOwner, go, {load(pair->line, kOwnedWord, 1), flush(pair->line, 2)})));
  steps.until([] { return env->reference.directory_state(pair->line) == kDirU && !env->cores[kOwner].holds(pair->line); }, 500,
              "the line in state U with no copy at its holder");

  // Answers, AtomicData and the memory write held back
  steps.call([] {
    env->crossbar.rsp_held[kSlice] = true;
    env->crossbar.dat_held[kSlice] = true;
    env->config.dat_ready          = 0.0;
    env->memory[kSlice].aw_held    = true;
    push_op(kRequester, atomic_add(pair->line, kAtomicWord, kAddend, 1));
  });
  steps.until(
      [] {
        const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpUnique && m.line == pair->line; });
        if (!snoop) return false;
        pair->htid     = snoop->htid;
        pair->snoop_at = snoop->cycle;
        if (snoop->targets != 1u << kOwner) env->fail("setup: SnpUnique to %08x, expected core %d alone", snoop->targets, kOwner);
        if (htid_class(snoop->htid) != kHtidTracker) env->fail("setup: SnpUnique names htid %d, not a tracker", snoop->htid);
        return true;
      },
      2000, "the atomic's SnpUnique");
  steps.until([] { return env->crossbar.queued_responses(kSlice) == 1; }, 200, "the holder's SnpResp in the crossbar");
  steps.call([] {
    pair->forged = forged_data(pair->htid, kOwner, pair->line);
    if (pair->test.poison) {
      pair->forged.data   = initial_line(pair->line);
      pair->forged.poison = 3;
    }
    env->crossbar.send_data(kOwner, kSlice, pair->forged);
  });
  steps.then(lanes_due());

  // Both lanes open together, or s_dat one cycle ahead
  if (test.lead) {
    steps.call([] { env->crossbar.dat_held[kSlice] = false; });
    steps.wait(static_cast<uint64_t>(test.lead));
    steps.call([] { env->crossbar.rsp_held[kSlice] = false; });
  } else {
    steps.call([] {
      env->crossbar.dat_held[kSlice] = false;
      env->crossbar.rsp_held[kSlice] = false;
    });
  }
  steps.until(
      [] {
        pair->answer_at = ports->answer_at(kOwner, pair->htid, kSnpResp, pair->snoop_at);
        const Message* data = find_first(ports->data, [](const Message& m) { return m.core == kOwner && m.htid == pair->htid && m.last; });
        if (data) {
          pair->data_at   = data->cycle;
          pair->data_last = data->last;
        }
        return pair->answer_at && data;
      },
      200, "the SnpResp and the SnpRespData at the slice");
  steps.call([] {
    printf("REFUSE SnpUnique htid %d at %llu, SnpResp at %llu, SnpRespData beats at %llu and %llu\n", pair->htid, (unsigned long long)pair->snoop_at,
           (unsigned long long)pair->answer_at, (unsigned long long)pair->data_at, (unsigned long long)pair->data_last);
    uint64_t meets = pair->test.lead ? pair->data_last : pair->data_at;
    if (pair->answer_at != meets)
      env->fail("setup: SnpResp at %llu, expected it with the SnpRespData beat at %llu", (unsigned long long)pair->answer_at, (unsigned long long)meets);
  });

  // One of the two refused, and the reference told which was taken
  steps.wait(100);
  steps.read(rec_info(kSlice, kErrProto), [name = test.name](uint32_t data, bool error, int) {
    ProtoRecord record = decode_record(data);
    kProto.print(name, record);
    if (error || !record.valid || record.overflow || record.syndrome != kNotExpected || (record.unit != kResponseUnit && record.unit != kDataUnit)) {
      env->flag("%s: PROTO record %08x, expected one refused answer, valid without overflow, unit %d or %d, syndrome %d", name, data, kResponseUnit,
                kDataUnit, kNotExpected);
      return;
    }
    if (!record.named || record.htid != pair->htid)
      env->flag("%s: PROTO record %08x names htid %d%s, expected htid %d", name, data, record.htid, record.named ? "" : " (HTID_VALID clear)",
                pair->htid);
    pair->decided = true;
    pair->taken   = record.unit == kResponseUnit;
    printf("REFUSE the home took the %s\n", pair->taken ? "SnpRespData" : "SnpResp");
    if (pair->taken) {
      InData taken = pair->forged;
      taken.stray  = false;
      env->reference.adopt_snoop_data(kSlice, taken);
      marks.allowed = true;
    }
  });
  steps.read(kRegIrqRaw, [name = test.name](uint32_t data, bool, int) {
    if (!(data >> kErrProto & 1)) env->flag("%s: IRQ_RAW %03x without the PROTO bit", name, data);
  });
  steps.write(rec_info(kSlice, kErrProto), 1);
  kProto.expect_count(1, "after the SnpResp and SnpRespData");

  // Result and memory follow the message taken
  steps.call([] {
    env->config.dat_ready       = 1.0;
    env->memory[kSlice].aw_held = false;
  });
  steps.until([] { return !env->cores[kRequester].atomics.empty(); }, 3000, "AtomicData");
  int check = start_signal();
  steps.then(signalled(run_after(kChecker, check, {load(pair->line, kAtomicWord, 3)})));
  kProto.expect_quiet_end(1);
  steps.call([] {
    const PairState& s      = *pair;
    const LoadResult& atomic = env->cores[kRequester].atomics.front();
    uint64_t memory_word    = initial_line(s.line)[kAtomicWord];
    uint64_t forged_word    = s.forged.data[kAtomicWord];
    bool     poisoned       = env->backing.poisoned.count(s.line) != 0;
    printf("REFUSE AtomicData %016llx, memory word %016llx%s\n", (unsigned long long)atomic.value,
           (unsigned long long)env->backing.read(s.line)[kAtomicWord], poisoned ? " poisoned" : "");
    if (!s.decided) return;
    if (!s.taken) {
      expect_value("AtomicData old value with the SnpRespData refused", atomic.value, memory_word);
      expect_value("memory word after the atomic", env->backing.read(s.line)[kAtomicWord], memory_word + kAddend);
      expect_load(kChecker, 3, memory_word + kAddend, "word read after the atomic");
      if (poisoned) env->flag("line %011llx poisoned in memory by a refused SnpRespData", (unsigned long long)s.line);
    } else if (!s.test.poison) {
      expect_value("AtomicData old value with the SnpRespData taken", atomic.value, forged_word);
      expect_value("memory word after the atomic", env->backing.read(s.line)[kAtomicWord], forged_word + kAddend);
    } else if (!poisoned) {
      env->flag("line %011llx not poisoned in memory although its poisoned SnpRespData was taken", (unsigned long long)s.line);
    }
  });
}

// ----------------------------------------------------------------------------
// CompAck ahead of the completion on a reused tracker
// ----------------------------------------------------------------------------
// The first requester reads a dirty line by forwarding and keeps its CompAck,
// so the tracker named by the SnpSharedFwd waits for it while a store to that
// line queues behind. Stores of other cores to lines no core holds then
// follow one at a time, each after the Grant of the one before, until one
// gets no Grant. That one has taken the tracker, whose Grant may not name it
// before the first CompAck. Its requester sends a CompAck naming the tracker,
// which must be refused as code 5. Once the first CompAck has been sent the
// Grant must name the tracker, and a store to the new line must wait for the
// new requester's own CompAck, which quotes the line buffer of its CompData.
constexpr uint64_t kStallWindow = 150;
constexpr int      kPoolFirst   = 8;
constexpr int      kPoolCores   = 16;

struct ReuseState {
  uint64_t line        = 0;
  uint64_t owned       = 0;
  uint64_t stored      = 0;
  int      htid        = -1;
  int      candidate   = 0;
  int      core        = -1;
  uint64_t target      = 0;
  uint64_t value       = 0;
  uint64_t issued      = 0;
  uint64_t accepted    = 0;
  uint64_t forged_at   = 0;
  uint64_t first_ack   = 0;
  uint64_t grant_at    = 0;
  int      grant_htid  = -1;
  int      buffer      = -1;
  uint64_t late_stored = 0;
  uint64_t third_at    = 0;
  uint64_t released_at = 0;
  uint64_t second_ack  = 0;
  std::vector<std::pair<uint64_t, uint64_t>> written;
};

std::shared_ptr<ReuseState> reuse;

uint64_t candidate_line(int index) { return make_line(kSlice, (index * 53 + 29) % TB_SF_SETS, static_cast<uint64_t>(9970 + index / TB_SF_SETS)); }

// Issues one store after another until one waits for its Grant
bool next_candidate() {
  ReuseState& s = *reuse;
  if (s.core < 0) {
    if (s.candidate > TB_TRACKERS + 8) {
      env->fail("setup: %d stores to unheld lines all got their Grant while the CompAck of tracker htid %d was due", s.candidate, s.htid);
      return true;
    }
    s.core     = kPoolFirst + s.candidate % kPoolCores;
    s.target   = candidate_line(s.candidate);
    s.value    = value_of(s.core);
    s.issued   = env->cycle;
    s.accepted = 0;
    push_op(s.core, store(s.target, kStoredWord, s.value));
    return false;
  }
  env->progress = env->cycle;
  if (!s.accepted) {
    s.accepted = first_of(ports->requests, [&](const Message& m) { return m.core == s.core && m.line == s.target && m.cycle >= s.issued; });
    if (!s.accepted && env->cycle > s.issued + 500) {
      env->fail("setup: store of core %d to line %011llx not accepted", s.core, (unsigned long long)s.target);
      return true;
    }
    return false;
  }
  const Message* grant = find_first(ports->replies, [&](const Message& m) { return m.opcode == kGrant && m.core == s.core && m.cycle >= s.accepted; });
  if (grant) {
    if (grant->htid == s.htid)
      env->flag("Grant to core %d names tracker htid %d at %llu while the CompAck it is due has not arrived", s.core, s.htid,
                (unsigned long long)grant->cycle);
    s.written.push_back({s.target, s.value});
    s.candidate++;
    s.core = -1;
    return false;
  }
  if (env->cycle < s.accepted + kStallWindow) return false;

  // Keep the new requester's CompAck from here on
  env->cores[s.core].acks_held_until = kForever;
  printf("REFUSE store %d of core %d to line %011llx accepted at %llu has no Grant after %llu cycles\n", s.candidate, s.core,
         (unsigned long long)s.target, (unsigned long long)s.accepted, (unsigned long long)kStallWindow);
  return true;
}

void setup_reuse() {
  reuse         = std::make_shared<ReuseState>();
  reuse->line   = refuse_line(30);
  reuse->owned  = value_of(kOwner);
  reuse->stored = value_of(kThird);
  start_log();
  wait_init();
  int go = start_signal();

  // Owner dirty, the requester reads by forwarding and keeps its CompAck
  steps.then(signalled(run_after(kOwner, go, {store(reuse->line, kOwnedWord, reuse->owned), fence()})));
  steps.until([] { return env->cores[kOwner].holds_unique(reuse->line); }, 500, "the owner's unique copy");
  steps.call([] {
    env->cores[kSharer].acks_held_until = kForever;
    push_op(kSharer, load(reuse->line, kOwnedWord, 1));
  });
  steps.until([] { return find_load(kSharer, 1) != nullptr; }, 2000, "the requester's load");
  steps.call([] {
    const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpSharedFwd && m.line == reuse->line; });
    if (snoop) reuse->htid = snoop->htid;
    if (htid_class(reuse->htid) != kHtidTracker) env->fail("setup: SnpSharedFwd of the load names htid %d, not a tracker", reuse->htid);
    printf("REFUSE first CompAck due on tracker htid %d from %llu\n", reuse->htid, (unsigned long long)env->cycle);
    push_op(kThird, store(reuse->line, kStoredWord, reuse->stored));
    reuse->third_at = env->cycle;
  });
  steps.wait(40);
  steps.then(next_candidate);

  // The new requester's CompAck ahead of its Grant
  steps.call([] {
    forge_response(kSlice, kCompAck, reuse->htid, reuse->core);
    reuse->forged_at = env->cycle;
  });
  steps.until([] { return ports->answer_at(reuse->core, reuse->htid, kCompAck, reuse->forged_at) != 0; }, 200, "the early CompAck at the slice");
  kProto.expect_record(kResponseUnit, kNotExpected, false, [] { return reuse->htid; }, "refuse_ack_reused");
  kProto.expect_count(1, "after the early CompAck");
  steps.call([] {
    reuse->late_stored = value_of(kLateCore);
    push_op(kLateCore, store(reuse->target, kOwnedWord, reuse->late_stored));
  });
  steps.wait(kHoldWindow);
  steps.call([] {
    ReuseState& s = *reuse;
    if (uint64_t early = first_of(ports->replies, [&](const Message& m) { return m.core == s.core && m.cycle > s.accepted; }))
      env->flag("core %d got a reply at %llu with the first CompAck still held", s.core, (unsigned long long)early);
    if (uint64_t early = ports->served_at(kThird, s.line, s.third_at))
      env->flag("the store behind the first CompAck was served at %llu with that CompAck held", (unsigned long long)early);
    s.released_at                       = env->cycle;
    env->cores[kSharer].acks_held_until = 0;
  });

  // First CompAck, then the Grant on the same tracker
  steps.until(
      [] {
        ReuseState& s = *reuse;
        s.first_ack   = ports->answer_at(kSharer, s.htid, kCompAck, s.released_at);
        const Message* grant = find_first(ports->replies, [&](const Message& m) { return m.opcode == kGrant && m.core == s.core && m.cycle > s.accepted; });
        if (!grant) return false;
        s.grant_at   = grant->cycle;
        s.grant_htid = grant->htid;
        const Message* data = find_first(ports->beats, [&](const Message& m) { return m.opcode == kCompData && m.core == s.core && m.cycle > s.grant_at; });
        if (data) s.buffer = data->htid;
        return s.first_ack && data && ports->served_at(kThird, s.line, s.third_at);
      },
      3000, "the first CompAck, the new Grant and CompData and the store behind the first CompAck");
  steps.call([] {
    const ReuseState& s = *reuse;
    uint64_t served     = ports->served_at(kThird, s.line, s.third_at);
    printf("REFUSE first CompAck %llu, Grant htid %d at %llu, CompData htid %d, store behind the first CompAck served %llu\n",
           (unsigned long long)s.first_ack, s.grant_htid, (unsigned long long)s.grant_at, s.buffer, (unsigned long long)served);
    if (s.grant_htid != s.htid) env->fail("setup: the stalled store's Grant names htid %d, not the tracker htid %d", s.grant_htid, s.htid);
    if (s.grant_at <= s.first_ack)
      env->flag("Grant naming tracker htid %d at %llu, before the CompAck due to it at %llu", s.htid, (unsigned long long)s.grant_at,
                (unsigned long long)s.first_ack);
    if (served <= s.first_ack)
      env->flag("the store behind the first CompAck was served at %llu, before it at %llu", (unsigned long long)served, (unsigned long long)s.first_ack);
  });

  // The new transaction waits for its own CompAck
  steps.wait(kHoldWindow);
  steps.call([] {
    ReuseState& s = *reuse;
    if (uint64_t early = ports->served_at(kLateCore, s.target, s.grant_at))
      env->flag("the store behind the new transaction was served at %llu with its requester's CompAck held", (unsigned long long)early);
    s.released_at                      = env->cycle;
    env->cores[s.core].acks_held_until = 0;
  });
  steps.until(
      [] {
        ReuseState& s = *reuse;
        s.second_ack  = ports->answer_at(s.core, s.buffer, kCompAck, s.released_at);
        return s.second_ack && ports->served_at(kLateCore, s.target, s.grant_at);
      },
      3000, "the new CompAck and the store behind it");
  steps.call([] {
    const ReuseState& s = *reuse;
    uint64_t served     = ports->served_at(kLateCore, s.target, s.grant_at);
    printf("REFUSE new CompAck htid %d at %llu, store behind it served %llu\n", s.buffer, (unsigned long long)s.second_ack, (unsigned long long)served);
    if (served <= s.second_ack)
      env->flag("the store behind the new transaction was served at %llu, before its CompAck at %llu", (unsigned long long)served,
                (unsigned long long)s.second_ack);
  });

  // Data seen afterwards
  int check = start_signal();
  steps.then([check] {
    const ReuseState& s = *reuse;
    run_after(kChecker, check,
              {load(s.line, kOwnedWord, 3), load(s.line, kStoredWord, 4), load(s.target, kOwnedWord, 5), load(s.target, kStoredWord, 6)});
    return true;
  });
  steps.until([] { return find_load(kChecker, 6) != nullptr; }, 3000, "the loads afterwards");
  steps.call([] {
    const ReuseState& s = *reuse;
    expect_load(kSharer, 1, s.owned, "first requester's load");
    expect_load(kChecker, 3, s.owned, "owner's word of the first line");
    expect_load(kChecker, 4, s.stored, "stored word of the first line");
    expect_load(kChecker, 5, s.late_stored, "late store's word of the new line");
    expect_load(kChecker, 6, s.value, "new requester's word of the new line");
  });
  kProto.expect_quiet_end(1);
}

// ----------------------------------------------------------------------------
// Two faults in one s_rsp transfer
// ----------------------------------------------------------------------------
// A ReadUnique snoops two sharers of a line in state O, which both keep their
// answers. One s_rsp transfer then carries two bad messages: a SnpResp from a
// core that was not snooped naming the tracker (code 5), and either a SnpResp
// naming a free victim entry (code 4) or a message with opcode 3 (code 3).
// Both must be counted. The record must hold the unit, syndrome and htid of
// one of the two messages, and the ReadUnique must go on only after both
// real answers.
struct FaultCase {
  const char* name;
  int         other;
  bool        other_first;
};

struct FaultState {
  FaultCase test{};
  uint64_t  line        = 0;
  uint64_t  owned       = 0;
  uint64_t  stored      = 0;
  int       htid        = -1;
  int       other_htid  = 0;
  uint64_t  snoop_at    = 0;
  uint64_t  pair_at     = 0;
  uint64_t  first_at    = 0;
  uint64_t  released_at = 0;
  uint64_t  second_at   = 0;
};

std::shared_ptr<FaultState> fault;

uint64_t unique_forward() {
  return first_of(ports->snoops, [](const Message& m) { return m.opcode == kSnpUniqueFwd && m.line == fault->line && m.cycle > fault->snoop_at; });
}

void setup_faults(const FaultCase& test) {
  fault             = std::make_shared<FaultState>();
  fault->test       = test;
  fault->line       = refuse_line(40 + test.other + (test.other_first ? 1 : 0));
  fault->owned      = value_of(kOwner);
  fault->stored     = value_of(kRequester);
  fault->other_htid = test.other == kFreeEntry ? (kHtidVictim << kHtidIndexBits) + TB_VICTIMS - 3 : 0x15;
  start_log();
  wait_init();
  int go = start_signal();

  // Owner dirty, then both sharers by forwarding
  int last = run_after(kOwner, go, {store(fault->line, kOwnedWord, fault->owned), fence()});
  last     = run_after(kSharer, last, {load(fault->line, 1, -1)});
  steps.then(signalled(run_after(kThird, last, {load(fault->line, 1, -1)})));
  steps.until(
      [] {
        return env->reference.directory_state(fault->line) == kDirO && env->cores[kSharer].holds(fault->line) && env->cores[kThird].holds(fault->line);
      },
      800, "the line in state O at three holders");
  steps.call([] {
    env->cores[kSharer].snoops_held_until = kForever;
    env->cores[kThird].snoops_held_until  = kForever;
    push_op(kRequester, store(fault->line, kStoredWord, fault->stored));
  });
  steps.until(
      [] {
        const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpInvalidate && m.line == fault->line; });
        if (!snoop) return false;
        fault->htid     = snoop->htid;
        fault->snoop_at = snoop->cycle;
        if (snoop->targets != (1u << kSharer | 1u << kThird))
          env->fail("setup: SnpInvalidate to %08x, expected cores %d and %d", snoop->targets, kSharer, kThird);
        if (htid_class(snoop->htid) != kHtidTracker) env->fail("setup: SnpInvalidate names htid %d, not a tracker", snoop->htid);
        return true;
      },
      2000, "the ReadUnique's SnpInvalidate");
  steps.wait(30);

  // Both faults in one transfer
  steps.call([] {
    env->crossbar.rsp_held[kSlice] = true;
    auto stranger = [] { forge_response(kSlice, kSnpResp, fault->htid, kStranger); };
    auto other    = [] { forge_response(kSlice, fault->test.other == kFreeEntry ? kSnpResp : kOpcodeThree, fault->other_htid, kReader); };
    if (fault->test.other_first) {
      other();
      stranger();
    } else {
      stranger();
      other();
    }
  });
  steps.then(lanes_due());
  steps.call([] {
    env->crossbar.rsp_pair[kSlice] = true;
    env->crossbar.rsp_held[kSlice] = false;
  });
  steps.until(
      [] {
        fault->pair_at = ports->answer_at(kStranger, fault->htid, kSnpResp, fault->snoop_at);
        return fault->pair_at != 0;
      },
      200, "the two faults at the slice");
  steps.call([] {
    int slots = 0;
    for (const Message& m : ports->answers)
      if (m.cycle == fault->pair_at && m.slots == 2 && (m.core == kStranger || m.core == kReader)) slots++;
    printf("REFUSE two faults at %llu in %d slots, tracker htid %d, other htid %d\n", (unsigned long long)fault->pair_at, slots, fault->htid,
           fault->other_htid);
    if (slots != 2) env->fail("setup: the two faults took %d slots of the transfer at %llu, expected both", slots, (unsigned long long)fault->pair_at);
  });
  steps.wait(100);
  steps.read(rec_info(kSlice, kErrProto), [name = test.name](uint32_t data, bool error, int) {
    ProtoRecord record = decode_record(data);
    kProto.print(name, record);
    const FaultState& s = *fault;
    bool unit_right     = record.unit == kResponseUnit;
    bool from_stranger  = record.syndrome == kNotExpected && record.named && record.htid == s.htid;
    bool from_other     = record.syndrome == s.test.other && (!record.named || record.htid == s.other_htid);
    if (error || !record.valid || !unit_right || !(from_stranger || from_other))
      env->flag("%s: PROTO record %08x is not the record of either message (unit %d, syndrome %d with htid %d, or syndrome %d%s%d)", name, data,
                kResponseUnit, kNotExpected, s.htid, s.test.other, " with htid none or ", s.other_htid);
    if (record.valid) env->cover("record of one of two faults in one transfer");
  });
  steps.read(kRegIrqRaw, [name = test.name](uint32_t data, bool, int) {
    if (!(data >> kErrProto & 1)) env->flag("%s: IRQ_RAW %03x without the PROTO bit", name, data);
  });
  steps.write(rec_info(kSlice, kErrProto), 1);
  kProto.expect_count(2, "after two faults in one transfer");

  // The ReadUnique waits for both real answers
  steps.wait(kHoldWindow);
  steps.call([] {
    if (uint64_t early = unique_forward())
      env->flag("SnpUniqueFwd at %llu with both SnpInvalidate answers held", (unsigned long long)early);
    env->cores[kSharer].snoops_held_until = 0;
  });
  steps.until(
      [] {
        fault->first_at = ports->answer_at(kSharer, fault->htid, kSnpResp, fault->snoop_at);
        return fault->first_at != 0;
      },
      500, "the first sharer's answer");
  steps.wait(kHoldWindow);
  steps.call([] {
    if (uint64_t early = unique_forward())
      env->flag("SnpUniqueFwd at %llu with core %d's answer still held", (unsigned long long)early, kThird);
    fault->released_at                   = env->cycle;
    env->cores[kThird].snoops_held_until = 0;
  });
  steps.until(
      [] {
        fault->second_at = ports->answer_at(kThird, fault->htid, kSnpResp, fault->released_at);
        return fault->second_at && unique_forward();
      },
      3000, "the second sharer's answer and the SnpUniqueFwd");
  steps.call([] {
    printf("REFUSE second sharer answered %llu, SnpUniqueFwd %llu\n", (unsigned long long)fault->second_at, (unsigned long long)unique_forward());
    if (unique_forward() <= fault->second_at)
      env->flag("SnpUniqueFwd at %llu, before core %d's answer at %llu", (unsigned long long)unique_forward(), kThird,
                (unsigned long long)fault->second_at);
  });
  int check = start_signal();
  steps.then(signalled(run_after(kChecker, check, {load(fault->line, kOwnedWord, 3), load(fault->line, kStoredWord, 4)})));
  steps.call([] {
    expect_load(kChecker, 3, fault->owned, "owner's word read afterwards");
    expect_load(kChecker, 4, fault->stored, "requester's word read afterwards");
  });
  kProto.expect_quiet_end(2);
}

// ----------------------------------------------------------------------------
// Dirty SnpRespData to SnpInvalidateSet after the sender's SnpResp
// ----------------------------------------------------------------------------
// An injection on a store's lookup leaves an entry uncorrectable, and a load
// of another line of the set starts the recovery. One core keeps its answer
// to SnpInvalidateSet. Once every other core has answered, including the
// writer with its dirty line, a core that has sent its SnpResp sends a dirty
// SnpRespData for the stored line with other data: a core that held nothing,
// or the writer itself. It must be refused as code 5, the set must stay in
// recovery until the held answer, and memory must keep the writer's data.
constexpr int kSweepHolder  = 9;
constexpr int kSweepPlain   = 10;
constexpr int kSweepWriter  = 11;
constexpr int kSweepProber  = 12;
constexpr int kSweepChecker = 13;
constexpr int kSweepSet     = 99 % TB_SF_SETS;

struct SweepState {
  int      forger      = 0;
  uint64_t stored      = 0;
  int      htid        = -1;
  uint64_t sent        = 0;
  uint64_t forged_at   = 0;
  uint64_t released_at = 0;
  uint64_t held_at     = 0;
};

std::shared_ptr<SweepState> sweep;

uint64_t sweep_line(int index) { return make_line(kSlice, kSweepSet, static_cast<uint64_t>(9990 + index)); }

uint32_t answered_mask(uint64_t after) {
  uint32_t mask = 0;
  for (const Message& m : ports->answers)
    if (m.htid == sweep->htid && m.opcode == kSnpResp && m.cycle > after) mask |= 1u << m.core;
  return mask;
}

void setup_sweep(int forger, const char* name) {
  sweep         = std::make_shared<SweepState>();
  sweep->forger = forger;
  sweep->stored = value_of(kSweepWriter);
  recovery_log_clear();
  auto recovery_watch = env->sample_hook;
  start_log();
  env->sample_hook = [recovery_watch, log = ports] {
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
        const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpInvSet; });
        if (!snoop) return false;
        sweep->htid = snoop->htid;
        sweep->sent = snoop->cycle;
        return true;
      },
      3000, "SnpInvalidateSet");
  steps.until([] { return answered_mask(sweep->sent) == ~(1u << kSweepHolder); }, 2000, "SnpResp from every core but the holder");

  // Dirty data after the sender's SnpResp
  steps.call([] {
    printf("REFUSE SnpInvalidateSet htid %d at %llu, 31 SnpResp by %llu\n", sweep->htid, (unsigned long long)sweep->sent,
           (unsigned long long)env->cycle);
    if (htid_class(sweep->htid) != kHtidVictim) env->fail("setup: SnpInvalidateSet names htid %d, not a victim entry", sweep->htid);
    if (!ports->data_at(kSweepWriter, sweep->htid, sweep->sent)) env->fail("setup: the writer sent no SnpRespData to SnpInvalidateSet");
    env->crossbar.send_data(sweep->forger, kSlice, forged_data(sweep->htid, sweep->forger, sweep_line(0)));
    sweep->forged_at = env->cycle;
  });
  steps.until([] { return ports->data_at(sweep->forger, sweep->htid, sweep->forged_at) != 0; }, 200, "the late SnpRespData at the slice");
  kProto.expect_record(kDataUnit, kNotExpected, false, [] { return sweep->htid; }, name);
  kProto.expect_count(1, "after the late SnpRespData");

  // Set still in recovery and the load parked
  steps.wait(kHoldWindow);
  steps.read(slice_reg(kSlice, kRegSliceStatus), [](uint32_t data, bool, int) {
    if (!(data >> 1 & 1)) env->flag("SLICE_STATUS %08x shows no recovery with core %d's SnpResp still held", data, kSweepHolder);
  });
  steps.call([] {
    if (uint64_t early = ports->served_at(kSweepProber, sweep_line(1), sweep->sent))
      env->flag("the parked load was served at %llu with core %d's SnpResp still held", (unsigned long long)early, kSweepHolder);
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
    printf("REFUSE late data %llu, holder released %llu answered %llu, parked load served %llu\n", (unsigned long long)sweep->forged_at,
           (unsigned long long)sweep->released_at, (unsigned long long)sweep->held_at, (unsigned long long)served);
    if (served <= sweep->held_at)
      env->flag("the parked load was served at %llu, before the held SnpResp at %llu", (unsigned long long)served, (unsigned long long)sweep->held_at);
    expect_load(kSweepProber, 1, initial_line(sweep_line(1))[1], "parked load");
  });

  // The writer's line came back through the recovery
  int check = start_signal();
  steps.then(signalled(run_after(kSweepChecker, check, {load(sweep_line(0), kStoredWord, 2), load(sweep_line(0), kOwnedWord, 3)})));
  steps.call([] {
    expect_load(kSweepChecker, 2, sweep->stored, "stored word read after the recovery");
    expect_load(kSweepChecker, 3, initial_line(sweep_line(0))[kOwnedWord], "other word read after the recovery");
  });
  kProto.expect_quiet_end(1);
  steps.call([] {
    LineData memory = env->backing.read(sweep_line(0));
    expect_value("memory word after the recovery", memory[kStoredWord], sweep->stored);
    expect_value("other memory word after the recovery", memory[kOwnedWord], initial_line(sweep_line(0))[kOwnedWord]);
  });
}

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers, int cache_lines = 8) {
  return scenario_frame(name, setup, covers, {}, [cache_lines](Config& config) { config.cache_lines = cache_lines; });
}

const PairCase kPairCases[] = {
    {"refuse_unique_pair_dirty", false, 0},
    {"refuse_unique_pair_poison", true, 0},
    {"refuse_unique_pair_dirty_last", false, 1},
    {"refuse_unique_pair_poison_last", true, 1},
};

const FaultCase kFaultCases[] = {
    {"refuse_two_faults", kFreeEntry, false},
    {"refuse_two_faults_swap", kFreeEntry, true},
    {"refuse_two_faults_opcode", kOpcodeThree, false},
};

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_refuse_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("refuse_recall_stranger_data", [] { setup_recall(RecallCase::StrangerData, "refuse_recall_stranger_data"); },
                           {"PROTO code 5 recorded", "SnpRecall"}, 32));
  tests.push_back(scenario("refuse_recall_pair", [] { setup_recall(RecallCase::Pair, "refuse_recall_pair"); },
                           {"PROTO code 5 recorded", "two answers from one core to one entry in one transfer"}, 32));
  for (const PairCase& test : kPairCases)
    tests.push_back(scenario(test.name, [test] { setup_pair(test); },
                             {"PROTO code 5 recorded", "s_rsp and s_dat answers from one core to one entry in one cycle"}));
  tests.push_back(scenario("refuse_ack_reused", setup_reuse, {"PROTO code 5 recorded"}));
  for (const FaultCase& test : kFaultCases)
    tests.push_back(scenario(test.name, [test] { setup_faults(test); }, {"record of one of two faults in one transfer"}));
  tests.push_back(scenario("refuse_invset_late_data", [] { setup_sweep(kSweepPlain, "refuse_invset_late_data"); },
                           {"PROTO code 5 recorded", "SnpInvalidateSet"}));
  tests.push_back(scenario("refuse_invset_writer_data", [] { setup_sweep(kSweepWriter, "refuse_invset_writer_data"); },
                           {"PROTO code 5 recorded", "SnpInvalidateSet"}));
}
