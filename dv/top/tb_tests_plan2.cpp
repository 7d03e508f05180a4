// ============================================================================
// tb_tests_plan2.cpp
// Directed tests for five test plan points
// ============================================================================
#include <cstdio>
#include <memory>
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
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xd0) << 48) | (stamp++ * 0x10000101ull); }

Operation load_ahead(uint64_t line) { return make_op(Operation::LoadAhead, line); }

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

int start_signal() {
  int id = program_signal();
  steps.call([id] { env->signals.insert(id); });
  return id;
}

const LoadResult* find_load(int core, int tag) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) return &result;
  return nullptr;
}

void expect_load(int core, int tag, uint64_t want, const char* what) {
  const LoadResult* result = find_load(core, tag);
  if (!result)
    env->fail("%s: core %d has no load tagged %d", what, core, tag);
  else if (result->value != want)
    env->fail("%s: core %d read %016llx, expected %016llx", what, core, (unsigned long long)result->value, (unsigned long long)want);
}

// A wrong count is reported and the scenario goes on
void expect_slice_count(int slice, int error, uint32_t want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-10s slice %d %u, expected %u\n", name, slice, data, want);
    if (failed || data != want) env->flag("%s count of slice %d is %u, expected %u", name, slice, data, want);
  });
}

TestCase scenario(const char* name, std::function<void(Config&)> configure, std::function<void()> setup,
                  std::vector<const char*> covers) {
  TestCase test{};
  test.name      = name;
  test.configure = [configure](Config& config) {
    config.max_cycles = 100000;
    config.watchdog   = 20000;
    configure(config);
  };
  test.setup = [setup] {
    steps.clear();
    setup();
    hold_until_steps_done(31);
  };
  test.each_cycle = [] { steps.run(); };
  test.covers     = covers;
  return test;
}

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

// ----------------------------------------------------------------------------
// SnpInvalidateSet held for a store with permission
// ----------------------------------------------------------------------------
// The injection is armed on a quiet slice, so it lands on the lookup of a
// store that gets an early Grant. The store's core writes nothing until a
// while after the SnpInvalidateSet has reached it. A load of another line of
// the set finds the entry while the granted data is still in memory.
constexpr int      kHoldSlice    = 3;
constexpr int      kHoldSet      = 120 % TB_SF_SETS;
constexpr int      kWriter       = 5;
constexpr int      kProber       = 6;
constexpr int      kChecker      = 7;
constexpr int      kStoreWord    = 3;
constexpr uint64_t kStoreHold    = 60;

uint64_t hold_line(int index) { return make_line(kHoldSlice, kHoldSet, static_cast<uint64_t>(9400 + index)); }

struct HoldState {
  uint64_t value       = 0;
  uint64_t grant_at    = 0;
  uint64_t data_at     = 0;
  uint64_t ack_at      = 0;
  int      htid        = -1;
  uint64_t sweep_at    = 0;
  uint64_t released_at = 0;
  uint64_t dirty_at    = 0;
  uint64_t dirty_line  = 0;
  uint64_t answer_at   = 0;
  uint64_t probe_at    = 0;
};

std::shared_ptr<HoldState> hold;

void watch_hold() {
  if (env->in_reset || !hold) return;
  Vcvh_top* top = env->top;
  int       k   = kHoldSlice;
  if (PORT_GET(m_rsp_valid, k, 1) && PORT_GET(m_rsp_ready, k, 1) && PORT_GET(m_rsp_opcode, k, 3) == kGrant &&
      PORT_GET(m_rsp_tgt, k, 5) == kWriter && !hold->grant_at)
    hold->grant_at = env->cycle;
  if (PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1)) {
    int target = static_cast<int>(PORT_GET(m_dat_tgt, k, 5));
    if (target == kWriter && !hold->data_at) hold->data_at = env->cycle;
    if (target == kProber && !hold->probe_at) hold->probe_at = env->cycle;
  }
  if (PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1) && PORT_GET(m_snp_opcode, k, 3) == kSnpInvSet && hold->htid < 0) {
    hold->htid     = static_cast<int>(PORT_GET(m_snp_htid, k, kHtidBits));
    hold->sweep_at = env->cycle;

    // The writer keeps its store, and with it its answer, for a while
    hold->released_at                     = env->cycle + kStoreHold;
    env->cores[kWriter].stores_held_until = hold->released_at;
  }
  if (PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = k * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1) || get_field(top->s_rsp_src, lane * 5, 5) != kWriter) continue;
      int opcode = static_cast<int>(get_field(top->s_rsp_opcode, lane * 2, 2));
      int htid   = static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits));
      if (opcode == kCompAck && !hold->ack_at) hold->ack_at = env->cycle;
      if (opcode == kSnpResp && htid == hold->htid && !hold->answer_at) hold->answer_at = env->cycle;
    }
  if (PORT_GET(s_dat_valid, k, 1) && PORT_GET(s_dat_ready, k, 1) && PORT_GET(s_dat_beat, k, 1) == 1 && PORT_GET(s_dat_src, k, 5) == kWriter &&
      static_cast<int>(PORT_GET(s_dat_htid, k, kHtidBits)) == hold->htid && !hold->dirty_at) {
    hold->dirty_at   = env->cycle;
    hold->dirty_line = PORT_GET(s_dat_addr, k, 48) >> 6;
  }
}

void setup_invset_hold() {
  hold        = std::make_shared<HoldState>();
  hold->value = value_of(kWriter);
  recovery_log_clear();
  auto recovery_watch = env->sample_hook;
  env->sample_hook    = [recovery_watch] {
    if (recovery_watch) recovery_watch();
    watch_hold();
  };
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);
  steps.write(kRegInjCtrl, 1u | 1u << 3 | (1u << kHoldSlice) << 8);
  steps.expect(kRegInjCtrl, 1, 1, "INJ_CTRL.ARM before the store's lookup");

  // Early grant, injection on its lookup, then the probe of the set
  steps.call([] {
    env->cores[kWriter].stores_held_until = ~0ull;
    push_op(kWriter, store(hold_line(0), kStoreWord, hold->value));
  });
  steps.until([] { return hold->grant_at != 0; }, 2000, "the Grant of the store");
  steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the store's lookup");
  steps.call([] { push_op(kProber, load(hold_line(1), 1, 1)); });

  steps.until([] { return recovery_releases(kHoldSlice) == 1; }, 6000, "the release of the set");
  steps.until([] { return find_load(kProber, 1) != nullptr; }, 3000, "the parked load");
  int checked = start_signal();
  steps.then(signalled(run_after(kChecker, checked, {load(hold_line(0), kStoreWord, 2), load(hold_line(1), 1, 3)})));
  steps.until([] { return env->memory[kHoldSlice].idle(); }, 2000, "memory of the slice idle");

  steps.call([] {
    printf("HOLD Grant %llu, CompData %llu, CompAck %llu, SnpInvalidateSet %llu, store kept to %llu, SnpRespData %llu, SnpResp %llu, "
           "parked load's CompData %llu\n",
           (unsigned long long)hold->grant_at, (unsigned long long)hold->data_at, (unsigned long long)hold->ack_at,
           (unsigned long long)hold->sweep_at, (unsigned long long)hold->released_at, (unsigned long long)hold->dirty_at,
           (unsigned long long)hold->answer_at, (unsigned long long)hold->probe_at);
    if (!hold->sweep_at || hold->sweep_at <= hold->ack_at || !hold->ack_at || hold->ack_at <= hold->data_at)
      env->fail("SnpInvalidateSet at %llu did not follow the granted data (%llu) and its CompAck (%llu)", (unsigned long long)hold->sweep_at,
                (unsigned long long)hold->data_at, (unsigned long long)hold->ack_at);
    if (!hold->answer_at || hold->answer_at < hold->released_at)
      env->fail("setup: the writer answered SnpInvalidateSet at %llu, before it wrote its store at %llu", (unsigned long long)hold->answer_at,
                (unsigned long long)hold->released_at);
    if (!hold->dirty_at || hold->dirty_at > hold->answer_at || hold->dirty_line != hold_line(0))
      env->fail("the writer's SnpRespData for line %011llx at %llu, its SnpResp at %llu", (unsigned long long)hold->dirty_line,
                (unsigned long long)hold->dirty_at, (unsigned long long)hold->answer_at);
    if (!hold->probe_at || hold->probe_at <= hold->answer_at)
      env->fail("the parked load was served at %llu, before the writer's SnpResp at %llu", (unsigned long long)hold->probe_at,
                (unsigned long long)hold->answer_at);
    expect_load(kChecker, 2, hold->value, "stored word read after the recovery");
    uint64_t stored = env->backing.read(hold_line(0))[kStoreWord];
    if (stored != hold->value)
      env->fail("memory holds %016llx in word %d of the stored line, expected %016llx", (unsigned long long)stored, kStoreWord,
                (unsigned long long)hold->value);
  });
  expect_slice_count(kHoldSlice, kErrSfUncorr, 1, "SF_UNCORR");
  steps.read(rec_addr_lo(kHoldSlice, kErrSfUncorr), [](uint32_t data, bool, int) {
    uint32_t named = (data >> 3) & (TB_SF_SETS - 1);
    if (named != static_cast<uint32_t>(kHoldSet)) env->fail("SF_UNCORR record of slice %d names set %u, expected %d", kHoldSlice, named, kHoldSet);
  });
}

void configure_invset_hold(Config& config) {
  config.mem_latency = 250;
  config.mem_jitter  = 0;
}

// ----------------------------------------------------------------------------
// CompData right after an I/O write of the line
// ----------------------------------------------------------------------------
// One line of each slice, held by no core, is written through s_axi. BRESP is
// held back on s_axi and memory answers writes late. A core reads the line as
// soon as the slice sends the line's write to memory, so its read must wait
// for that write and its CompData must carry the I/O write's bytes.
//
// The reference model matches a clean memory write of the line to the I/O
// write at once, so only a line that keeps a poisoned beat reaches a core
// ahead of the model. The upper four slices hold lines poisoned in their
// upper beat, and their writes fill the lower beat alone.
constexpr int kIoCoreBase   = 8;
constexpr int kIoWordLow    = 1;
constexpr int kIoWordHigh   = 6;
constexpr int kIoCleanLines = 4;

uint64_t io_line(int slice) { return make_line(slice, (slice * 37 + 11) % TB_SF_SETS, static_cast<uint64_t>(9500 + slice)); }
bool io_poisoned(int slice) { return slice >= kIoCleanLines; }

struct IoState {
  int      bursts[kSlices] = {};
  uint64_t aw_at[kSlices]  = {};
  int      aw_id[kSlices]  = {};
  uint64_t b_at[kSlices]   = {};
  uint64_t ar_at[kSlices]  = {};
  int      poison[kSlices] = {};
  int      beats[kSlices]  = {};
  int      loads_sent      = 0;
};

std::shared_ptr<IoState> io;

void watch_io() {
  if (env->in_reset || !io) return;
  Vcvh_top* top = env->top;
  for (int k = 0; k < kSlices; k++) {
    if (PORT_GET(m_axi_awvalid, k, 1) && PORT_GET(m_axi_awready, k, 1) && (PORT_GET(m_axi_awaddr, k, 48) >> 6) == io_line(k) && !io->aw_at[k]) {
      io->aw_at[k] = env->cycle;
      io->aw_id[k] = static_cast<int>(PORT_GET(m_axi_awid, k, 7));
      push_op(kIoCoreBase + k, load(io_line(k), kIoWordLow, 2 * k));
      if (!io_poisoned(k)) push_op(kIoCoreBase + k, load(io_line(k), kIoWordHigh, 2 * k + 1));
      io->loads_sent++;
    }
    if (io->aw_at[k] && !io->b_at[k] && PORT_GET(m_axi_bvalid, k, 1) && PORT_GET(m_axi_bready, k, 1) &&
        static_cast<int>(PORT_GET(m_axi_bid, k, 7)) == io->aw_id[k])
      io->b_at[k] = env->cycle;
    if (io->aw_at[k] && !io->ar_at[k] && PORT_GET(m_axi_arvalid, k, 1) && PORT_GET(m_axi_arready, k, 1) &&
        (PORT_GET(m_axi_araddr, k, 48) >> 6) == io_line(k))
      io->ar_at[k] = env->cycle;
    if (io->aw_at[k] && PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1) &&
        static_cast<int>(PORT_GET(m_dat_tgt, k, 5)) == kIoCoreBase + k) {
      int beat = static_cast<int>(PORT_GET(m_dat_beat, k, 1));
      io->beats[k] |= 1 << beat;
      if (PORT_GET(m_dat_poison, k, 1)) io->poison[k] |= 1 << beat;
    }
  }
}

void setup_io_compdata() {
  io               = std::make_shared<IoState>();
  env->sample_hook = watch_io;
  wait_init();
  steps.call([] {
    dma.ready = 0.0;
    for (int k = 0; k < kSlices; k++) {
      if (io_poisoned(k)) {
        env->backing.poisoned.insert(io_line(k));
        env->backing.poison_beats[io_line(k)] = 2;
        io->bursts[k] = dma.write(1 + k, io_line(k) << 6, 0, 5, kBurstIncr);
      } else {
        io->bursts[k] = dma.write(1 + k, io_line(k) << 6, 1, 5, kBurstIncr, k % 2 == 1);
      }
    }
  });
  steps.until([] { return io->loads_sent == kSlices; }, 3000, "the memory writes of the I/O lines");
  steps.until(
      [] {
        for (int k = 0; k < kSlices; k++)
          if (!find_load(kIoCoreBase + k, 2 * k)) return false;
        return true;
      },
      5000, "the reads of the I/O lines");
  steps.call([] {
    int held = 0;
    for (const DmaBurst& burst : dma.bursts) held += burst.done ? 0 : 1;
    printf("IO %d of %d writes still wait for their BRESP after the reads\n", held, kSlices);
    if (held != kSlices) env->fail("setup: %d I/O writes completed on s_axi before the reads of their lines", kSlices - held);
    dma.ready = 1.0;
  });
  steps.until([] { return dma.idle(); }, 3000, "the BRESP of every I/O write");

  steps.call([] {
    for (int k = 0; k < kSlices; k++) {
      const DmaBurst& burst   = dma.bursts[static_cast<size_t>(io->bursts[k])];
      LineData        written = initial_line(io_line(k));
      for (const auto& [line, bytes] : dma.lines_of(burst))
        if (line == io_line(k)) written = Reference::merge(written, bytes);
      const char* kind = io_poisoned(k) ? "lower beat over a poisoned line" : (k % 2 ? "partial" : "full");
      printf("IO slice %d %s write: memory write %llu, BRESP %llu, read %llu, CompData poison %d\n", k, kind, (unsigned long long)io->aw_at[k],
             (unsigned long long)io->b_at[k], (unsigned long long)io->ar_at[k], io->poison[k]);
      if (!io->b_at[k] || !io->ar_at[k] || io->ar_at[k] <= io->b_at[k])
        env->fail("slice %d: read of the line at %llu, the I/O write's memory write had its BRESP at %llu", k, (unsigned long long)io->ar_at[k],
                  (unsigned long long)io->b_at[k]);
      int want = io_poisoned(k) ? 2 : 0;
      if (io->beats[k] != 3 || io->poison[k] != want)
        env->fail("slice %d: CompData beats %d poisoned %d, expected both beats with poison %d", k, io->beats[k], io->poison[k], want);
      expect_load(kIoCoreBase + k, 2 * k, written[kIoWordLow], "read after an I/O write");
      if (!io_poisoned(k)) expect_load(kIoCoreBase + k, 2 * k + 1, written[kIoWordHigh], "read after an I/O write");
    }
  });
}

void configure_io_compdata(Config& config) {
  config.write_latency = 300;
  config.mem_jitter    = 0;
}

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

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_plan2_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("proto_second_dirty", configure_second_dirty, setup_second_dirty,
                           {"PROTO code 7 recorded", "SnpRecall of an O or U line", "SnpRespData dirty to SnpRecall", "request to a line in recall"}));
  tests.push_back(scenario("proto_recall_stranger", configure_recall_stranger, setup_recall_stranger,
                           {"recall answer refused", "PROTO code 5 recorded", "SnpRecall of an O or U line", "request to a line in recall"}));
  tests.push_back(scenario("recover_invset_hold", configure_invset_hold, setup_invset_hold,
                           {"SnpInvalidateSet held for a store with permission", "SnpInvalidateSet", "dirty line returned by set recovery"}));
  tests.push_back(scenario("dma_write_compdata", configure_io_compdata, setup_io_compdata,
                           {"CompData after an I/O write", "I/O write observed before its BRESP", "poisoned CompData delivered"}));
  tests.push_back(scenario("order_class_same", configure_class_pass, setup_class_pass,
                           {"request passed by a later one of its class", "RetryAck", "PCrdGrant", "request resent with a reservation"}));
}
