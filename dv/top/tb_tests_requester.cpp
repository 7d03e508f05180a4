// ============================================================================
// tb_tests_requester.cpp
// Late CompAck and breaches of requester obligation 12
// ============================================================================
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_proto.h"
#include "tb_scenario.h"
#include "tb_tests.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr uint64_t kForever   = ~0ull;
constexpr int      kSlice     = 4;
constexpr int      kRequester = 9;
constexpr int      kReader    = 12;
constexpr int      kWord      = 3;
constexpr uint64_t kAckDelay  = 400;
constexpr uint64_t kPatience  = 2000;

// The breach of the CompAck rule is reported this long after the completion
constexpr uint64_t kAckLimit = 1000;

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xc0) << 48) | (stamp++ * 0x00100001ull); }

std::shared_ptr<SliceLog> ports;

int count_of(const std::vector<Message>& list, const Match& match) {
  int count = 0;
  for (const Message& message : list) count += match(message);
  return count;
}

// ----------------------------------------------------------------------------
// Next requests for the line and for another line before a late CompAck
// ----------------------------------------------------------------------------
// The requester stores into a line held by no core, so its ReadUnique gets
// Grant and then CompData, and its CompAck is kept for 400 cycles after the
// CompData. Meanwhile it writes the line back and reads another line of the
// slice. The WriteBack may be looked up only after the CompAck, and a second
// core then reads the stored value from memory.
struct LateAck {
  uint64_t line      = 0;
  uint64_t other     = 0;
  uint64_t stored    = 0;
  uint64_t grant_at  = 0;
  uint64_t data_at   = 0;
  int      htid      = -1;
  uint64_t back_at   = 0;
  uint64_t read_at   = 0;
  uint64_t ack_at    = 0;
  uint64_t go_at     = 0;
};

std::shared_ptr<LateAck> late;

bool to_requester(const Message& m, int opcode) { return m.core == kRequester && m.opcode == opcode; }

void setup_late_ack() {
  late         = std::make_shared<LateAck>();
  late->line   = make_line(kSlice, 7, 13100);
  late->other  = make_line(kSlice, 9, 13101);
  late->stored = value_of(kRequester);
  ports        = watch_slice(kSlice);
  wait_init();

  steps.call([] {
    env->cores[kRequester].acks_held_until = kForever;
    push_op(kRequester, store(late->line, kWord, late->stored));
    push_op(kRequester, flush(late->line, 1));
    push_op(kRequester, load(late->other, kWord, 1));
  });
  steps.until(
      [] {
        const Message* grant = find_first(ports->replies, [](const Message& m) { return to_requester(m, kGrant); });
        const Message* data  = find_first(ports->beats, [](const Message& m) { return to_requester(m, kCompData); });
        if (!grant || !data) return false;
        late->grant_at = grant->cycle;
        late->data_at  = data->cycle;
        late->htid     = data->htid;
        return true;
      },
      kPatience, "Grant and CompData of the ReadUnique");

  // Both later requests reach the slice while the CompAck is kept
  steps.until(
      [] {
        late->back_at = first_of(ports->requests, [](const Message& m) { return m.core == kRequester && m.opcode == kWriteBack; });
        late->read_at = first_of(ports->requests, [](const Message& m) { return m.core == kRequester && m.opcode == kReadShared; });
        return late->back_at && late->read_at;
      },
      kAckDelay, "the WriteBack and the ReadShared of the requester");
  steps.until([] { return env->cycle >= late->data_at + kAckDelay; }, kAckDelay, "the end of the CompAck delay");
  steps.call([] { env->cores[kRequester].acks_held_until = 0; });
  steps.until(
      [] {
        late->ack_at = ports->answer_at(kRequester, late->htid, kCompAck, late->data_at);
        return late->ack_at != 0;
      },
      200, "the late CompAck at the slice");
  steps.until([] { return env->cores[kRequester].program_done() && env->cores[kRequester].quiet(); }, kPatience, "the requester's program");

  steps.call([] {
    LateAck& s = *late;
    s.go_at    = first_of(ports->replies, [](const Message& m) { return to_requester(m, kWriteDataGo); });
    printf("LATEACK Grant %llu, CompData htid %d %llu, WriteBack %llu, ReadShared %llu, CompAck %llu, WriteDataGo %llu\n",
           (unsigned long long)s.grant_at, s.htid, (unsigned long long)s.data_at, (unsigned long long)s.back_at,
           (unsigned long long)s.read_at, (unsigned long long)s.ack_at, (unsigned long long)s.go_at);
    if (s.back_at >= s.ack_at) env->flag("setup: the WriteBack reached the slice at %llu, not before the CompAck", (unsigned long long)s.back_at);
    if (s.ack_at < s.data_at + kAckDelay)
      env->flag("setup: the CompAck reached the slice %llu cycles after the CompData, not %llu", (unsigned long long)(s.ack_at - s.data_at),
                (unsigned long long)kAckDelay);
    if (!s.go_at || s.go_at <= s.ack_at)
      env->flag("WriteDataGo of the WriteBack at %llu, expected after the CompAck of the ReadUnique at %llu", (unsigned long long)s.go_at,
                (unsigned long long)s.ack_at);
    if (find_first(ports->snoops, [&](const Message& m) { return m.line == s.line && m.cycle < s.ack_at; }) ||
        find_first(ports->reads, [&](const Message& m) { return m.line == s.line && m.cycle > s.data_at && m.cycle < s.ack_at; }))
      env->flag("the line was snooped or read for the WriteBack before the CompAck at %llu", (unsigned long long)s.ack_at);

    // One completion each: Grant and CompData, CompData, Comp
    int grants  = count_of(ports->replies, [](const Message& m) { return to_requester(m, kGrant); });
    int data    = count_of(ports->beats, [](const Message& m) { return to_requester(m, kCompData); });
    int gos     = count_of(ports->replies, [](const Message& m) { return to_requester(m, kWriteDataGo); });
    int comps   = count_of(ports->replies, [](const Message& m) { return to_requester(m, kComp); });
    printf("LATEACK to the requester: Grant %d, CompData %d, WriteDataGo %d, Comp %d\n", grants, data, gos, comps);
    if (grants != 1 || data != 2 || gos != 1 || comps != 1)
      env->flag("the requester got Grant %d, CompData %d, WriteDataGo %d and Comp %d times, expected 1, 2, 1 and 1", grants, data, gos, comps);
  });
  steps.call([] { expect_load(kRequester, 1, initial_line(late->other)[kWord], "the other line read while the CompAck was kept"); });

  // The written-back value from memory
  steps.call([] { push_op(kReader, load(late->line, kWord, 2)); });
  steps.until([] { return find_load(kReader, 2) != nullptr; }, kPatience, "the second core's load");
  steps.call([] { expect_load(kReader, 2, late->stored, "the stored word read by the second core"); });
}

// ----------------------------------------------------------------------------
// Breaches caused on purpose
// ----------------------------------------------------------------------------
// The requester breaks the rule, the monitor keeps its reports, and the test
// passes only when the first report is of the expected kind and comes from
// the requester before any other error.
void break_rule(CoreBreach kind) {
  core_breach                     = kind;
  breach_core                     = kRequester;
  requester_monitor.expect_breach = true;
  requester_monitor.ack_limit     = kAckLimit;
  requester_monitor.breaches.clear();
}

bool judge(bool ack) {
  const std::vector<RequesterBreach>& seen = requester_monitor.breaches;
  if (seen.empty()) {
    env->fail("the monitor reported no breach of requester obligation 12");
    return false;
  }
  const RequesterBreach& first = seen.front();
  printf("BREACH %zu reported, the first at %llu by core %d: %s\n", seen.size(), (unsigned long long)first.cycle, first.core, first.text.c_str());
  if (first.core != kRequester || first.ack != ack || first.before) {
    env->fail("the first report is %s from core %d after %d errors, expected %s from core %d after none", first.ack ? "a CompAck" : "a txn",
              first.core, first.before, ack ? "a CompAck" : "a txn", kRequester);
    return false;
  }
  return true;
}

// A ReadShared to a line held by no core goes out twice with one txn
void setup_breach_txn() {
  break_rule(CoreBreach::ReuseTxn);
  wait_init();
  steps.call([] { push_op(kRequester, load(make_line(kSlice, 11, 13102), kWord, 1)); });
  steps.until([] { return !requester_monitor.breaches.empty(); }, kPatience, "the report of the txn used twice");
  steps.until([] { return env->cores[kRequester].program_done() && env->cores[kRequester].quiet(); }, kPatience, "the requester's program");
}

// The home sends a second request with a txn in use wherever it goes, so the
// run goes on past the reference model's errors. Those from the breach on
// are its consequences and are printed, not counted.
void check_breach_txn() {
  if (!judge(false)) return;
  printf("BREACH %d later errors follow from the breach and are not counted\n", env->soft_errors);
  env->soft_errors = 0;
}

// The requester keeps the CompAck of a ReadShared until a later request has
// completed and then evicts the line, which the home holds behind that CompAck.
// The hold ends once the monitor has reported it.
void setup_breach_ack() {
  break_rule(CoreBreach::AckAfterCompletion);
  uint64_t line = make_line(kSlice, 13, 13103);
  wait_init();
  steps.call([line] {
    push_op(kRequester, load(line, kWord, 1));
    push_op(kRequester, flush(line, 1));
  });
  steps.until([] { return !requester_monitor.breaches.empty(); }, kAckLimit + kPatience, "the report of the CompAck held back");
  steps.call([] { core_breach = CoreBreach::None; });
  steps.until([] { return env->cores[kRequester].program_done() && env->cores[kRequester].quiet(); }, kPatience, "the requester's program");
}

void check_breach_ack() { judge(true); }

void add_env_only(Config&) {
  static const char* argument[] = {"+cvh_env_only"};
  Verilated::commandArgsAdd(1, argument);
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_requester_tests(std::vector<TestCase>& tests) {
  TestCase test = scenario_frame("requester_ack_late", setup_late_ack, {"request sent before the CompAck of the previous one to its line"});
  test.check    = single_completion::check_one_completion_each;
  tests.push_back(test);

  test       = scenario_frame("requester_breach_txn", setup_breach_txn, {}, {}, add_env_only);
  test.check = check_breach_txn;
  tests.push_back(test);

  test       = scenario_frame("requester_breach_ack", setup_breach_ack, {});
  test.check = check_breach_ack;
  tests.push_back(test);
}
