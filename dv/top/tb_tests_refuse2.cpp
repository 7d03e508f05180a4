// ============================================================================
// tb_tests_refuse2.cpp
// Answers and CompAcks that race their own transaction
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
  return proto_scenario(name, setup, {cover}, [packed](Config& config) {
    config.hop_min = kHop;
    config.hop_max = kHop;
    if (packed) config.pack_rsp = 1.0;
  });
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_refuse2_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("proto_beside_first_beat", setup_beside, false));
  tests.push_back(scenario("proto_ack_early_table", setup_early_ack, false));
  tests.push_back(scenario("proto_two_slots", [] { setup_two_slots(false); }, true));
  tests.push_back(scenario("proto_two_slots_tracker", [] { setup_two_slots(true); }, true));
  tests.push_back(scenario("proto_two_acks_tracker", setup_two_acks, true));
  tests.push_back(scenario("proto_ack_early_buffer", setup_early_buffer_ack, false));
  tests.push_back(scenario("proto_ack_victim", setup_victim_ack, false, "PROTO code 4 recorded"));
}
