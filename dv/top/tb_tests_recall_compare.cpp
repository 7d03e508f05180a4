// ============================================================================
// tb_tests_recall_compare.cpp
// Requests to lines recalled into the low victim entries
// ============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "tb_io.h"
#include "tb_proto.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSlice        = 2;
constexpr int      kPendingSlice = 5;
constexpr int      kKept         = 4;
constexpr int      kWriters      = 6;
constexpr int      kStoredWays   = 10;
constexpr int      kHolderWord   = 1;
constexpr int      kWaiterWord   = 5;
constexpr uint64_t kForever      = ~0ull;
constexpr uint64_t kLowEntries   = (1ull << kKept) - 1;

static_assert((TB_VICTIMS - kKept) % kWriters == 0, "every writer takes the same number of victim entries");
constexpr int kWritesEach = (TB_VICTIMS - kKept) / kWriters;

// Cores. Round k of the low recalls has holder k and waiter 6 + k.
constexpr int kHighHolder  = 4;
constexpr int kMisser      = 5;
constexpr int kFirstWaiter = 6;
constexpr int kFirstWriter = 10;
constexpr int kReader      = 16;

constexpr int kReleaseOrder[kKept] = {1, 3, 0, 2};

int low_holder(int round) { return round; }
int low_waiter(int round) { return kFirstWaiter + round; }
int high_set(int index) { return 40 + index; }
int low_set(int round) { return 50 + round; }

uint64_t set_line(int set, int way) { return make_line(kSlice, set, static_cast<uint64_t>(9600 + way)); }
uint64_t miss_line(int set) { return make_line(kSlice, set, 9650); }
uint64_t written_line(int index) { return make_line(kSlice, 100 + index, 9660); }
uint64_t pending_line(int core) { return make_line(kPendingSlice, 60 + core, 9670); }

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xe0) << 48) | (stamp++ * 0x00100101ull); }

// ----------------------------------------------------------------------------
// Test state
// ----------------------------------------------------------------------------
struct LowRecall {
  uint64_t victim     = 0;
  uint64_t clean      = 0;
  int      htid       = -1;
  uint64_t recall_at  = 0;
  uint64_t request_at = 0;
  uint64_t answer_at  = 0;
  uint64_t served_at  = 0;
  uint64_t value      = 0;
};

struct RecallState {
  std::map<uint64_t, uint64_t> stored;
  std::vector<int>             go_entries;
  std::vector<int>             high_entries;
  LowRecall                    low[kKept];
  uint64_t                     mark        = 0;
  int                          reader_done = 0;
};

std::shared_ptr<RecallState> state;
std::shared_ptr<SliceLog>    ports;

const Message* recall_in_set(int set, uint64_t after) {
  return find_first(ports->snoops, [=](const Message& m) { return m.opcode == kSnpRecall && line_set(m.line) == set && m.cycle > after; });
}

// First Grant or CompData that reaches the waiter's core
uint64_t completion_at(int core, uint64_t after) {
  uint64_t reply = first_of(ports->replies, [=](const Message& m) { return m.core == core && m.cycle > after; });
  uint64_t data  = first_of(ports->beats, [=](const Message& m) { return m.core == core && m.cycle > after; });
  if (!reply) return data;
  if (!data) return reply;
  return reply < data ? reply : data;
}

// ----------------------------------------------------------------------------
// Steps
// ----------------------------------------------------------------------------
// A core may keep its snoop answers only while it has a store with permission
// that is not yet written, so each holder first takes one on a line of
// another slice and keeps it unwritten.
void hold_answers(int core) {
  steps.call([core] {
    env->cores[core].stores_held_until = kForever;
    push_op(core, store(pending_line(core), 0, value_of(core)));
  });
  steps.until(
      [core] {
        const Core&            held = env->cores[core];
        const Core::CacheLine* line = held.find_line(pending_line(core));
        return held.has_store(pending_line(core)) && held.holds_unique(pending_line(core)) && line && line->data_valid;
      },
      3000, "permission for the held store");
  steps.call([core] { env->cores[core].snoops_held_until = kForever; });
}

void fill_sets(int go) {
  std::vector<int> done;
  for (int round = 0; round < kKept; round++) {
    std::vector<Operation> fill;
    for (int way = 0; way < kWays; way++) {
      uint64_t line = set_line(low_set(round), way);
      if (way < kStoredWays) {
        state->stored[line] = value_of(low_holder(round));
        fill.push_back(store(line, kHolderWord, state->stored[line]));
      } else {
        fill.push_back(load(line, kHolderWord));
      }
    }
    done.push_back(run_after(low_holder(round), go, fill));
  }
  std::vector<Operation> fill;
  for (int index = 0; index < kKept; index++)
    for (int way = 0; way < kWays; way++) {
      uint64_t line       = set_line(high_set(index), way);
      state->stored[line] = value_of(kHighHolder);
      fill.push_back(store(line, kHolderWord, state->stored[line]));
    }
  done.push_back(run_after(kHighHolder, go, fill));
  steps.then(all_signalled(done));
  for (int round = 0; round < kKept; round++) hold_answers(low_holder(round));
  hold_answers(kHighHolder);
}

// Each WriteBack keeps its victim entry until its BRESP, which the memory
// holds, so the WriteBacks take every entry but the four kept ones
void fill_entries() {
  int              go = start_signal();
  std::vector<int> done;
  for (int writer = 0; writer < kWriters; writer++) {
    std::vector<Operation> writes;
    for (int index = 0; index < kWritesEach; index++)
      writes.push_back(store(written_line(writer * kWritesEach + index), 0, value_of(kFirstWriter + writer)));
    for (int index = 0; index < kWritesEach; index++) writes.push_back(flush(written_line(writer * kWritesEach + index), 1));
    done.push_back(run_after(kFirstWriter + writer, go, writes));
  }
  steps.then(all_signalled(done));
  steps.wait(50);
  steps.call([] {
    for (const Message& reply : ports->replies)
      if (reply.opcode == kWriteDataGo) state->go_entries.push_back(htid_index(reply.htid));
    printf("RECALL %zu WriteDataGo, open writes %d\n", state->go_entries.size(), memory_writes_open(kSlice, ~0ull));
    if (static_cast<int>(state->go_entries.size()) != TB_VICTIMS - kKept)
      env->fail("%zu WriteDataGo in slice %d, expected %d", state->go_entries.size(), kSlice, TB_VICTIMS - kKept);
    for (int entry = 0; entry < kKept; entry++)
      if (!memory_writes_open(kSlice, 1ull << entry)) env->fail("setup: low victim entry %d holds no WriteBack", entry);
  });
}

// Four recalls that keep their answers take the four kept entries
void fill_kept() {
  steps.call([] {
    state->mark = env->cycle;
    std::vector<Operation> misses;
    for (int index = 0; index < kKept; index++) misses.push_back(load(miss_line(high_set(index)), kHolderWord));
    run_after(kMisser, 0, misses);
  });
  steps.until(
      [] {
        for (int index = 0; index < kKept; index++)
          if (!recall_in_set(high_set(index), state->mark)) return false;
        return true;
      },
      5000, "the SnpRecall of each high set");
  steps.call([] {
    for (int index = 0; index < kKept; index++) state->high_entries.push_back(htid_index(recall_in_set(high_set(index), state->mark)->htid));
    printf("RECALL high recalls in entries %d %d %d %d\n", state->high_entries[0], state->high_entries[1], state->high_entries[2],
           state->high_entries[3]);
    memory_hold_bresp(kSlice, ~kLowEntries);
  });
  steps.until([] { return memory_writes_open(kSlice, kLowEntries) == 0; }, 3000, "the BRESP of the low entries");
  steps.wait(20);
}

// A miss recalls a way into one of the free low entries. A clean line of the set
// is then evicted, so the waiter's lookup would find a free way at once and
// could be granted if nothing stopped it.
void recall_low(int round) {
  int waiter = low_waiter(round);
  steps.call([round] {
    state->mark = env->cycle;
    push_op(kMisser, load(miss_line(low_set(round)), kHolderWord));
  });
  steps.until([round] { return recall_in_set(low_set(round), state->mark) != nullptr; }, 3000, "the SnpRecall of a low set");
  steps.call([round] {
    const Message* snoop  = recall_in_set(low_set(round), state->mark);
    LowRecall&     recall = state->low[round];
    recall.victim         = snoop->line;
    recall.htid           = snoop->htid;
    recall.recall_at      = snoop->cycle;
    uint64_t first_clean  = set_line(low_set(round), kStoredWays);
    recall.clean          = recall.victim == first_clean ? set_line(low_set(round), kStoredWays + 1) : first_clean;
    printf("RECALL set %d line %011llx in htid %02x to %08x at %llu\n", low_set(round), (unsigned long long)recall.victim, recall.htid,
           snoop->targets, (unsigned long long)recall.recall_at);
    if (htid_class(recall.htid) != kHtidVictim || htid_index(recall.htid) >= kKept)
      env->fail("setup: the recall of set %d uses htid %02x, not one of the victim entries 0 to %d", low_set(round), recall.htid, kKept - 1);
    if (snoop->targets != 1u << low_holder(round)) env->fail("SnpRecall of line %011llx to %08x, expected core %d", (unsigned long long)recall.victim, snoop->targets, low_holder(round));
    push_op(low_holder(round), flush(recall.clean, 1));
  });
  steps.until(
      [round] {
        const Core& holder = env->cores[low_holder(round)];
        return !holder.holds(state->low[round].clean) && !holder.line_busy(state->low[round].clean);
      },
      2000, "the Evict of a clean line of the set");

  // The waiter's ReadUnique must wait for the recall
  steps.call([round, waiter] {
    state->mark             = env->cycle;
    state->low[round].value = value_of(waiter);
    push_op(waiter, store(state->low[round].victim, kWaiterWord, state->low[round].value));
  });
  steps.until(
      [round, waiter] {
        const Message* request = find_first(ports->requests, [=](const Message& m) {
          return m.opcode == kReadUnique && m.core == waiter && m.line == state->low[round].victim && m.cycle > state->mark;
        });
        if (request) state->low[round].request_at = request->cycle;
        return request != nullptr;
      },
      2000, "the waiter's ReadUnique");
  steps.wait(100);
  steps.call([round, waiter] {
    uint64_t served = ports->served_at(waiter, state->low[round].victim, state->low[round].request_at);
    if (served)
      env->fail("request of core %d to line %011llx served at %llu while victim entry %d still recalls it", waiter,
                (unsigned long long)state->low[round].victim, (unsigned long long)served, htid_index(state->low[round].htid));
  });
}

// The holder writes its store and answers, and only then may the waiter be
// served. The core model may keep its answers until that store is written.
void release_low(int round) {
  int holder = low_holder(round);
  int waiter = low_waiter(round);
  steps.call([holder] {
    env->cores[holder].snoops_held_until = 0;
    env->cores[holder].stores_held_until = 0;
  });
  steps.until(
      [round, holder, waiter] {
        LowRecall& recall = state->low[round];
        uint64_t   served = ports->served_at(waiter, recall.victim, recall.request_at);
        if (!served) return false;
        recall.served_at = served;
        if (env->cores[holder].holds(recall.victim))
          env->fail("core %d is served for line %011llx at %llu while core %d still holds it", waiter, (unsigned long long)recall.victim,
                    (unsigned long long)served, holder);
        return true;
      },
      3000, "the waiter's request after the recall");
  steps.call([round, holder, waiter] {
    LowRecall& recall  = state->low[round];
    uint64_t   plain   = ports->answer_at(holder, recall.htid, kSnpResp, recall.recall_at);
    uint64_t   data    = ports->data_done_at(holder, recall.htid, recall.recall_at);
    recall.answer_at   = plain ? plain : data;
    uint64_t completed = completion_at(waiter, recall.request_at);
    printf("RECALL entry %d line %011llx: recall %llu, waiter's request %llu, holder's answer %llu, served %llu, completion %llu\n", htid_index(recall.htid),
           (unsigned long long)recall.victim, (unsigned long long)recall.recall_at, (unsigned long long)recall.request_at,
           (unsigned long long)recall.answer_at, (unsigned long long)recall.served_at, (unsigned long long)completed);
    if (!recall.answer_at)
      env->fail("no answer of core %d to the recall of line %011llx", holder, (unsigned long long)recall.victim);
    else if (recall.request_at >= recall.answer_at)
      env->fail("setup: the request to line %011llx came after the recall's answer", (unsigned long long)recall.victim);
    else if (recall.served_at <= recall.answer_at)
      env->fail("request to line %011llx served at %llu, before the recall's answer at %llu", (unsigned long long)recall.victim,
                (unsigned long long)recall.served_at, (unsigned long long)recall.answer_at);
    else
      env->cover("request to a line in recall in victim entry 0 to 3");
  });
}

void check_lines() {
  steps.call([] {
    std::vector<Operation> loads;
    for (int round = 0; round < kKept; round++) {
      loads.push_back(load(state->low[round].victim, kHolderWord, 2 * round));
      loads.push_back(load(state->low[round].victim, kWaiterWord, 2 * round + 1));
    }
    state->reader_done = run_after(kReader, 0, loads);
  });
  steps.then([] { return env->signals.count(state->reader_done) != 0; });
  steps.call([] {
    for (int round = 0; round < kKept; round++) {
      uint64_t victim = state->low[round].victim;
      auto     stored = state->stored.find(victim);
      uint64_t held   = stored != state->stored.end() ? stored->second : initial_line(victim)[kHolderWord];
      expect_load(kReader, 2 * round, held, "holder's word of a recalled line");
      expect_load(kReader, 2 * round + 1, state->low[round].value, "waiter's word of a recalled line");
    }
  });
}

void setup_low_entries() {
  state = std::make_shared<RecallState>();
  ports = watch_slice(kSlice);
  memory_hold_bresp(kSlice, ~0ull);
  wait_init();
  fill_sets(start_signal());
  fill_entries();
  fill_kept();
  for (int round = 0; round < kKept; round++) recall_low(round);
  for (int round : kReleaseOrder) release_low(round);

  // Everything else goes
  steps.call([] {
    env->cores[kHighHolder].snoops_held_until = 0;
    memory_hold_bresp(kSlice, 0);
    env->cores[kHighHolder].stores_held_until = 0;
  });
  check_lines();
}

void configure_low_entries(Config& config) {
  config.cache_lines = 64;
  config.wb_entries  = 16;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_recall_compare_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("recall_low_entries", setup_low_entries, {"SnpRecall", "request to a line in recall", "request to a line in recall in victim entry 0 to 3"},
                                 {300000, 30000}, configure_low_entries));
}
