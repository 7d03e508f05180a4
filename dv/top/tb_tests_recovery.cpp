// ============================================================================
// tb_tests_recovery.cpp
// Snoop-filter set recovery scenarios
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vcvh_top.h"
#include "Vcvh_top__Dpi.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace recovery_poll {
namespace {

// ----------------------------------------------------------------------------
// Uncorrectable entry in a set with live transactions
// ----------------------------------------------------------------------------
// With a fixed 40-cycle hop and no memory jitter, a read from memory is
// looked up first. The injection is armed after that, so it lands on the pass
// of a store that gets an early Grant. The probe is sent when the read's
// CompData leaves the home, so it is looked up while the read waits only for
// its CompAck and the store still waits for memory data.
constexpr int kLiveSlice = 5;
constexpr int kLiveSet   = 91 % TB_SF_SETS;

void setup_recover_live() {
  const int reader = 1, writer = 2, prober = 3, parked = 4, checker = 6;
  uint64_t  a_line  = make_line(kLiveSlice, kLiveSet, 3500);
  uint64_t  b_line  = make_line(kLiveSlice, kLiveSet, 3501);
  uint64_t  c_line  = make_line(kLiveSlice, kLiveSet, 3502);
  uint64_t  d_line  = make_line(kLiveSlice, kLiveSet, 3503);
  uint64_t  written = value_of(writer);
  auto      start   = std::make_shared<uint64_t>(0);
  auto      probe   = std::make_shared<int>(0);
  auto      park    = std::make_shared<int>(0);
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);
  steps.call([=] {
    *start = env->cycle;
    push_op(reader, load(a_line, 0));
    push_op(writer, until(*start + 110));
    push_op(writer, store(b_line, 1, written));
    push_op(writer, fence());
  });
  steps.until([=] { return env->cycle >= *start + 90; }, 200, "the arming time");
  steps.write(kRegInjCtrl, inject(0, true, kLiveSlice));
  steps.expect(kRegInjCtrl, 1, 1, "INJ_CTRL.ARM before the store's lookup");
  start_poll(kLiveSlice);

  // Probe on the read's CompData
  steps.until([=] { return first(kDatOut, kLiveSlice, reader, -1) != 0; }, 2000, "CompData of the read");
  steps.call([=] { *probe = run_after(prober, 0, {load(c_line, 2)}); });
  steps.expect(kRegInjCtrl, 1, 0, "INJ_CTRL.ARM after the store's lookup");

  // Request to the set while it recovers
  steps.until([] { return poll && poll->rose; }, 3000, "SLICE_STATUS.RECOVERING");
  steps.call([=] { *park = run_after(parked, 0, {load(d_line, 3)}); });
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the set");
  steps.then([=] { return *probe && env->signals.count(*probe); });
  steps.then([=] { return *park && env->signals.count(*park); });

  steps.call([=] {
    uint64_t accepted = first(kReqIn, kLiveSlice, prober, -1);
    uint64_t a_data   = first(kDatOut, kLiveSlice, reader, -1);
    uint64_t a_ack    = first(kRspIn, kLiveSlice, reader, kCompAck);
    uint64_t b_grant  = first(kRspOut, kLiveSlice, writer, kGrant);
    uint64_t b_data   = first(kDatOut, kLiveSlice, writer, -1);
    uint64_t b_ack    = first(kRspIn, kLiveSlice, writer, kCompAck);
    uint64_t sweep    = first(kSnpOut, kLiveSlice, -1, kSnpInvSet);
    printf("TIMELINE probe accepted %llu, RECOVERING seen %llu to %llu, read CompData %llu CompAck %llu, store Grant %llu CompData %llu CompAck %llu, SnpInvalidateSet %llu\n",
           (unsigned long long)accepted, (unsigned long long)poll->rose, (unsigned long long)poll->fell, (unsigned long long)a_data,
           (unsigned long long)a_ack, (unsigned long long)b_grant, (unsigned long long)b_data, (unsigned long long)b_ack, (unsigned long long)sweep);

    // The probe's lookup found the entry between its acceptance and the first RECOVERING read
    if (!a_data || a_data >= accepted || a_ack <= poll->rose) env->fail("the read was not waiting only for its CompAck when the entry was found");
    if (!b_grant || b_grant >= accepted || b_data <= poll->rose) env->fail("the early-granted store was not waiting for memory data when the entry was found");
    if (!sweep || sweep <= a_ack || sweep <= b_ack) env->fail("SnpInvalidateSet at %llu did not wait for both CompAcks", (unsigned long long)sweep);

    // Release bound: the probe and the late load are parked until the set is released
    uint64_t answered = 0, end = 0;
    uint32_t sources  = 0;
    int      htid     = -1;
    for (const Event& event : events) {
      if (event.slice != kLiveSlice) continue;
      if (event.kind == kSnpOut && event.opcode == kSnpInvSet && htid < 0) htid = event.htid;
      if (event.kind == kRspIn && event.opcode == kSnpResp && event.htid == htid && htid >= 0 && !answered) {
        sources |= 1u << event.core;
        if (sources == 0xffffffffu) answered = event.cycle;
      }
      if (!answered || end || event.cycle <= answered) continue;
      bool parked_line = event.line == c_line || event.line == d_line;
      bool parked_core = event.core == prober || event.core == parked;
      if (((event.kind == kArOut || event.kind == kSnpOut) && parked_line) || ((event.kind == kRspOut || event.kind == kDatOut) && parked_core))
        end = event.cycle;
    }
    const char* end_by = "a parked request";
    if (poll->fell && poll->fell_issued > answered && answered && (!end || poll->fell < end)) {
      end    = poll->fell;
      end_by = "SLICE_STATUS.RECOVERING clear";
    }
    printf("RECOVERY last SnpResp %llu, release seen at %llu (%s)\n", (unsigned long long)answered, (unsigned long long)end, end_by);
    if (!answered) env->fail("SnpInvalidateSet did not get 32 SnpResp");
    if (!end) env->fail("no port event marks the release of the set");
    if (poll->fell && answered && poll->fell <= answered) env->fail("SLICE_STATUS.RECOVERING read clear before the last SnpResp to SnpInvalidateSet");
    if (!accepted || !end) return;
    uint64_t took = end - accepted;
    printf("FIGURE %-22s %llu cycles at the ports from the probe's request to the release, target <= %llu\n", "set recovery",
           (unsigned long long)took, (unsigned long long)kRecoveryBound);
    if (took > kRecoveryBound) env->fail("set recovery took %llu cycles at the ports, target %llu", (unsigned long long)took, (unsigned long long)kRecoveryBound);
  });
  check_set_record(kLiveSlice, kLiveSet);

  int released = program_signal();
  steps.call([=] { env->signals.insert(released); });
  int after = run_after(checker, released, {load(a_line, 0), load(b_line, 1, 40), load(c_line, 2), load(d_line, 3)});
  steps.then(signalled(after));
  expect_load(checker, 40, written, "early-granted store after recovery");
}

void configure_recover_live(Config& config) {
  common_configure(config);
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
}

// ----------------------------------------------------------------------------
// One uncorrectable entry found by more than one lookup
// ----------------------------------------------------------------------------
// In one slice two loads to other lines of the set reach the home in
// consecutive cycles, so the second lookup may read the row before the first
// has marked the set. In another a load finds the entry and a second load
// reaches the set once RECOVERING reads as set. Each slice holds one upset
// entry and must count it once.
constexpr int kPairSlice = 6;
constexpr int kPairSet   = 57 % TB_SF_SETS;
constexpr int kParkSlice = 7;
constexpr int kParkSet   = 58 % TB_SF_SETS;

// Double-bit upset of way 0 on the pass of a store to the set, which then waits for memory
int upset_set(int slice, int core, uint64_t line, uint64_t written) {
  steps.write(kRegInjCtrl, inject(0, true, slice));
  int armed = program_signal();
  steps.call([=] { env->signals.insert(armed); });
  int owned = run_after(core, armed, {store(line, 0, written), fence()});
  wait_injected("the injection into the snoop filter");
  return owned;
}

void setup_uncorr_count() {
  uint64_t pair_upset   = make_line(kPairSlice, kPairSet, 3600);
  uint64_t pair_one     = make_line(kPairSlice, kPairSet, 3601);
  uint64_t pair_two     = make_line(kPairSlice, kPairSet, 3602);
  uint64_t park_upset   = make_line(kParkSlice, kParkSet, 3700);
  uint64_t park_one     = make_line(kParkSlice, kParkSet, 3701);
  uint64_t park_two     = make_line(kParkSlice, kParkSet, 3702);
  uint64_t pair_written = value_of(1);
  uint64_t park_written = value_of(5);
  wait_init();
  steps.write(kRegScrubRate, 0);
  steps.write(kRegInjPos, 0);

  // Two lookups in a row
  int pair_owned = upset_set(kPairSlice, 1, pair_upset, pair_written);
  start_poll(kPairSlice);
  int go = program_signal();
  steps.call([=] { env->signals.insert(go); });
  int a = run_after(2, go, {load(pair_one, 1)});
  int b = run_after(3, go, {load(pair_two, 2)});
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the first set");
  steps.then(signalled(a)).then(signalled(b)).then(signalled(pair_owned));
  steps.call([=] {
    uint64_t one = first(kReqIn, kPairSlice, 2, -1), two = first(kReqIn, kPairSlice, 3, -1);
    uint64_t gap = one > two ? one - two : two - one;
    printf("TIMELINE slice %d loads accepted %llu and %llu, RECOVERING seen %llu to %llu\n", kPairSlice, (unsigned long long)one,
           (unsigned long long)two, (unsigned long long)poll->rose, (unsigned long long)poll->fell);
    if (!one || !two || gap > 1) env->fail("the two loads were accepted %llu cycles apart, not back to back", (unsigned long long)gap);
  });

  // A lookup of the set after it is marked
  int park_owned = upset_set(kParkSlice, 5, park_upset, park_written);
  start_poll(kParkSlice);
  int probe = program_signal();
  steps.call([=] { env->signals.insert(probe); });
  int c = run_after(6, probe, {load(park_one, 1)});
  steps.until([] { return poll && poll->rose; }, 3000, "SLICE_STATUS.RECOVERING");
  int late = program_signal();
  steps.call([=] { env->signals.insert(late); });
  int d = run_after(7, late, {load(park_two, 2)});
  steps.until([] { return poll && poll->fell; }, 6000, "the release of the second set");
  steps.then(signalled(c)).then(signalled(d)).then(signalled(park_owned));
  steps.call([=] {
    uint64_t parked = first(kReqIn, kParkSlice, 7, -1);
    printf("TIMELINE slice %d late load accepted %llu, RECOVERING seen %llu to %llu\n", kParkSlice, (unsigned long long)parked,
           (unsigned long long)poll->rose, (unsigned long long)poll->fell);
    if (!parked || parked <= poll->rose || parked >= poll->fell) env->fail("the late load did not reach the set while it recovered");
  });

  expect_slice_count(kPairSlice, kErrSfUncorr, 1, "SF_UNCORR");
  expect_slice_count(kParkSlice, kErrSfUncorr, 1, "SF_UNCORR");
  check_set_record(kPairSlice, kPairSet);
  check_set_record(kParkSlice, kParkSet);
  int after = run_after(8, d, {load(pair_upset, 0, 50), load(park_upset, 0, 51)});
  steps.then(signalled(after));
  expect_load(8, 50, pair_written, "store to the line of the first upset entry");
  expect_load(8, 51, park_written, "store to the line of the second upset entry");
}

void configure_uncorr_count(Config& config) {
  common_configure(config);
  config.hop_min    = 4;
  config.hop_max    = 4;
  config.mem_jitter = 0;
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase test  = scenario("recover_live_transactions", setup_recover_live, {"SnpInvalidateSet", "dirty line returned by set recovery"});
  test.configure = configure_recover_live;
  tests.push_back(test);
  test           = scenario("recover_uncorr_two_lookups", setup_uncorr_count, {"SnpInvalidateSet"});
  test.configure = configure_uncorr_count;
  tests.push_back(test);
}

}  // namespace
}  // namespace recovery_poll

namespace cycle_sample {
namespace {

// ----------------------------------------------------------------------------
// Snoop-filter error counts with both recovery slots held
// ----------------------------------------------------------------------------
constexpr int kCountSlice   = 5;
constexpr int kCountSets[3] = {40 % TB_SF_SETS, 41 % TB_SF_SETS, 42 % TB_SF_SETS};
constexpr int kCountLines   = 8;

// Core 27 holds its snoop answers for kCountHold cycles from the start, so
// the first recovery is still under way when SF_UNCORR is read at kCountRead.
// The lookup of a request with nothing ahead of it on its line is taken to be
// done kLookupTime cycles after its s_req handshake.
constexpr int      kCountSlow  = 27;
constexpr uint64_t kCountHold  = 600;
constexpr uint64_t kCountRead  = 200;
constexpr uint64_t kLookupTime = 100;

// Three sets of one slice each hold an uncorrectable and a corrected entry.
// Lookups to the first two take both recovery slots. Lookups to the third
// arrive while both are held, so the sequencer refuses it until the first
// release, and later lookups to the first two are parked on their marks.
// Each of the six entries must be counted once. The refusal shows at the
// ports as an SF_UNCORR count of two, read after the third set's lookups and
// before the first release, and as the third set recovered last.
void setup_sf_count_once() {
  std::vector<std::vector<uint64_t>> lines(3);
  for (int set = 0; set < 3; set++)
    for (int tag = 0; tag < kCountLines; tag++)
      lines[static_cast<size_t>(set)].push_back(make_line(kCountSlice, kCountSets[set], static_cast<uint64_t>(3000 + 10 * set + tag)));
  recovery_log_clear();
  wait_init();
  steps.write(kRegScrubRate, 0);

  // Two dirty lines in each set
  std::vector<int> stored;
  for (int set = 0; set < 3; set++)
    for (int k = 0; k < 2; k++) {
      int core = 2 * set + k;
      stored.push_back(run_after(core, 0, {store(lines[static_cast<size_t>(set)][static_cast<size_t>(k)], 1, value_of(core)), fence()}));
    }
  steps.then(all_signalled(stored));
  steps.wait(200);

  // Upsets on idle rows
  steps.call([] {
    for (int set = 0; set < 3; set++) {
      upset_sf_entry(kCountSlice, kCountSets[set], 2 + set);
      upset_sf_bit(kCountSlice, kCountSets[set], 7 + set);
    }
  });
  steps.wait(20);

  // The first two sets at once, then the third and more of the first two
  // spread over the first recovery
  int  go      = program_signal();
  auto go_at   = std::make_shared<uint64_t>(0);
  auto held    = std::make_shared<uint32_t>(0);
  auto held_at = std::make_shared<uint64_t>(0);
  auto read_at = std::make_shared<uint64_t>(0);
  steps.call([=] {
    *go_at = env->cycle;
    env->cores[kCountSlow].snoops_held_until = env->cycle + kCountHold;
    env->signals.insert(go);
  });
  std::vector<int> loads;
  loads.push_back(run_after(8, go, {load(lines[0][2], 0)}));
  loads.push_back(run_after(9, go, {load(lines[1][2], 0)}));
  for (int k = 0; k < 6; k++) loads.push_back(run_after(10 + k, go, {pause(10 + 8 * k), load(lines[2][static_cast<size_t>(2 + k)], 0)}));
  for (int k = 0; k < 4; k++) loads.push_back(run_after(16 + k, go, {pause(20 + 10 * k), load(lines[static_cast<size_t>(k % 2)][static_cast<size_t>(3 + k)], 0)}));
  steps.until([=] { return env->cycle >= *go_at + kCountRead; }, kCountRead + 10, "the count read time");
  steps.call([=] { *read_at = env->cycle; });
  steps.read(err_count(kCountSlice, kErrSfUncorr), [=](uint32_t data, bool error, int) {
    *held    = error ? 0xffffffffu : data;
    *held_at = env->cycle;
  });
  steps.then(all_signalled(loads));
  steps.until([] { return recovery_releases(kCountSlice) >= 3; }, 20000, "release of the three sets");
  steps.wait(100);
  steps.call([=] {
    std::vector<std::pair<int, uint64_t>> sweeps = recovery_sweeps(kCountSlice);
    uint64_t third = recovery_first_request(kCountSlice, kCountSets[2], *go_at);
    printf("RECOVER SF_UNCORR %u read at %llu, third set first requested at %llu, first release at %llu, %d sets released\n", *held,
           (unsigned long long)*held_at, (unsigned long long)third, (unsigned long long)(sweeps.empty() ? 0 : sweeps[0].second),
           recovery_releases(kCountSlice));
    if (recovery_releases(kCountSlice) != 3) env->fail("%d releases for three failing sets", recovery_releases(kCountSlice));
    if (!third || third + kLookupTime > *read_at) env->fail("the third set was not requested %llu cycles before the count read", (unsigned long long)kLookupTime);
    if (sweeps.empty() || !sweeps[0].second || sweeps[0].second <= *held_at)
      env->fail("the first recovery was released before the count read ended at %llu", (unsigned long long)*held_at);
    if (*held != 2) env->fail("SF_UNCORR %u after lookups found the third set while both recovery slots were held, expected 2", *held);
    if (sweeps.size() == 3 && sweeps[2].first != kCountSets[2]) env->fail("set %d recovered last, expected the third set %d", sweeps[2].first, kCountSets[2]);
  });
  expect_total(kErrSfUncorr, [] { return 3; }, "SF_UNCORR");
  expect_total(kErrSfCorr, [] { return 3; }, "SF_CORR");

  // The dirty lines read back from memory
  int again = program_signal();
  steps.call([=] { env->signals.insert(again); });
  std::vector<int> readers;
  for (int set = 0; set < 3; set++)
    for (int k = 0; k < 2; k++)
      readers.push_back(run_after(20 + 2 * set + k, again, {load(lines[static_cast<size_t>(set)][static_cast<size_t>(k)], 1)}));
  steps.then(all_signalled(readers));
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("recover_sf_uncorr_counted_once", setup_sf_count_once, [] {}, {}));
}

}  // namespace
}  // namespace cycle_sample

namespace memory_hold {
namespace {

// ----------------------------------------------------------------------------
// Set recovery with live victim entries of the set
// ----------------------------------------------------------------------------
// Twelve cores fill one set with dirty lines. With memory writes held, one
// line is written back and its way refilled. Then, with the holders keeping
// their snoop answers back, a store to a thirteenth line recalls a victim, the
// entry is upset and a load to the set finds it. The recall entry stays
// recalling until the holders answer, so SnpInvalidateSet must not leave
// before the SnpRecall has been answered. Every dirty line must reach memory once, by
// WriteBack, recall or SnpInvalidateSet, and read back after the release.
constexpr int kDrainSlice = 5;
constexpr int kDrainSet   = 77 % TB_SF_SETS;
constexpr int kDrainLines = 15;

struct RecallWatch {
  std::map<int, uint32_t> waiting;
  std::map<int, uint64_t> lines;
  int      recalls  = 0;
  int      sweeps   = 0;
  uint64_t recalled = 0;
  uint64_t answered = 0;
  uint64_t swept    = 0;
};

std::shared_ptr<RecallWatch> recall_watch;

void clear_recall_target(int htid, int source) {
  auto found = recall_watch->waiting.find(htid);
  if (found == recall_watch->waiting.end() || !found->second) return;
  found->second &= ~(1u << source);
  if (!found->second) recall_watch->answered = env->cycle;
}

void watch_recalls() {
  if (env->in_reset || !recall_watch) return;
  Vcvh_top* top   = env->top;
  const int slice = kDrainSlice;
  if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
    for (int slot = 0; slot < 2; slot++)
      if (get_field(top->s_rsp_slot_valid, slice * 2 + slot, 1))
        clear_recall_target(static_cast<int>(get_field(top->s_rsp_htid, (slice * 2 + slot) * kHtidBits, kHtidBits)),
                            static_cast<int>(get_field(top->s_rsp_src, (slice * 2 + slot) * 5, 5)));
  if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_beat, slice, 1))
    clear_recall_target(static_cast<int>(PORT_GET(s_dat_htid, slice, kHtidBits)), static_cast<int>(PORT_GET(s_dat_src, slice, 5)));
  if (!PORT_GET(m_snp_valid, slice, 1) || !PORT_GET(m_snp_ready, slice, 1)) return;
  int      opcode  = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
  int      htid    = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
  uint64_t line    = PORT_GET(m_snp_addr, slice, 48) >> 6;
  uint32_t targets = static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
  if (opcode == kSnpRecall) {
    recall_watch->waiting[htid] = targets;
    recall_watch->lines[htid]   = line;
    recall_watch->recalls++;
    recall_watch->recalled = env->cycle;
  }
  if (opcode != kSnpInvSet) return;
  recall_watch->sweeps++;
  recall_watch->swept = env->cycle;
  if (!recall_watch->recalls) env->fail("SnpInvalidateSet sent before any SnpRecall, so the recall never overlapped the recovery");
  for (const auto& [entry, wait] : recall_watch->waiting)
    if (wait && line_set(recall_watch->lines[entry]) == line_set(line))
      env->fail("SnpInvalidateSet sent while the SnpRecall of line %011llx (htid %d) still waits for cores %08x",
                (unsigned long long)recall_watch->lines[entry], entry, wait);
}

void configure_drain(Config& config) {
  common_configure(config);
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
}

void setup_recover_drain() {
  auto lines  = std::make_shared<std::vector<uint64_t>>();
  auto values = std::make_shared<std::vector<uint64_t>>();
  for (int index = 0; index < kDrainLines; index++) {
    lines->push_back(make_line(kDrainSlice, kDrainSet, static_cast<uint64_t>(3600 + index)));
    values->push_back(value_of(index));
  }
  const std::vector<uint64_t>& line = *lines;
  auto start = std::make_shared<uint64_t>(0);
  wait_init();
  steps.write(kRegScrubRate, 0);

  // Twelve ways held dirty
  int go = start_signal();
  std::vector<int> filled;
  for (int core = 0; core < 12; core++) filled.push_back(run_after(core, go, {store(line[core], 0, (*values)[core]), fence()}));
  for (int id : filled) steps.then(signalled(id));

  // A WriteBack queued behind held writes, and its way taken again
  steps.call([] { hold_memory(kDrainSlice, true, true); });
  int queued = run_after(1, filled.back(), {write_back(line[1])});
  steps.then(signalled(queued));
  int refill = run_after(14, queued, {store(line[14], 0, (*values)[14]), fence()});
  steps.then(signalled(refill));

  // Recall, upset and the load that finds it, with snoop answers held
  steps.call([=] {
    recall_watch     = std::make_shared<RecallWatch>();
    env->sample_hook = watch_recalls;
    *start = env->cycle;
    for (int core = 0; core < kDrainLines; core++) env->cores[core].snoops_held_until = *start + 800;
    push_op(12, store(line[12], 0, (*values)[12]));
    push_op(12, fence());
    push_op(13, pause(30));
    push_op(13, load(line[13], 0, 13));
  });
  steps.until([=] { return env->cycle >= *start + 60; }, 200, "the upset time");
  steps.call([] { upset_sf_entry(kDrainSlice, kDrainSet, 3); });
  steps.until([=] { return env->cycle >= *start + 1500; }, 2000, "the end of the write stall");
  steps.call([] { hold_memory(kDrainSlice, false, false); });
  steps.until([] { return env->cores[12].quiet() && env->cores[13].quiet() && env->cores[12].program_done() && env->cores[13].program_done(); }, 20000,
              "the requests to the recovered set");
  steps.until([] { return env->memory[kDrainSlice].idle(); }, 20000, "the memory writes of the set");
  steps.wait(200);
  steps.until([] { return env->memory[kDrainSlice].idle(); }, 20000, "the memory writes of the set");

  // Each dirty line written once, the loaded line never
  steps.call([=] {
    for (int index = 0; index < kDrainLines; index++) {
      int writes = env->backing.writes_of[line[index]];
      int want   = index == 13 ? 0 : 1;
      if (writes != want) env->fail("line %011llx of the recovered set written %d times, expected %d", (unsigned long long)line[index], writes, want);
      if (want && env->backing.read(line[index])[0] != (*values)[index])
        env->fail("line %011llx of the recovered set holds %016llx in memory, expected %016llx", (unsigned long long)line[index],
                  (unsigned long long)env->backing.read(line[index])[0], (unsigned long long)(*values)[index]);
    }
  });
  steps.call([] {
    printf("RECALLS %d SnpRecall sent at %llu and answered at %llu, %d SnpInvalidateSet sent at %llu\n", recall_watch->recalls,
           (unsigned long long)recall_watch->recalled, (unsigned long long)recall_watch->answered, recall_watch->sweeps, (unsigned long long)recall_watch->swept);
    if (recall_watch->recalls != 1 || recall_watch->sweeps != 1)
      env->fail("%d SnpRecall and %d SnpInvalidateSet seen, expected one of each", recall_watch->recalls, recall_watch->sweeps);
  });
  expect_slice_count(kDrainSlice, kErrSfUncorr, 1, "SF_UNCORR");
  steps.expect(slice_reg(kDrainSlice, kRegSliceStatus), 0x2, 0, "SLICE_STATUS.RECOVERING after the release");

  int reread = start_signal();
  std::vector<Operation> program;
  for (int index = 0; index < kDrainLines; index++) program.push_back(load(line[index], 0, 200 + index));
  int checked = run_after(20, reread, program);
  steps.then(signalled(checked));
  steps.call([=] {
    for (int index = 0; index < kDrainLines; index++) {
      uint64_t value = 0;
      uint64_t want  = index == 13 ? initial_line(line[index])[0] : (*values)[index];
      if (!loaded(20, 200 + index, value)) env->fail("no read back of line %011llx", (unsigned long long)line[index]);
      else if (value != want)
        env->fail("line %011llx read back %016llx after the release, expected %016llx", (unsigned long long)line[index], (unsigned long long)value,
                  (unsigned long long)want);
    }
  });
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase test  = scenario("recover_live_victims", setup_recover_drain, {"SnpInvalidateSet", "SnpRecall"});
  test.configure = configure_drain;
  tests.push_back(test);
}

}  // namespace
}  // namespace memory_hold

namespace port_log {
namespace {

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
  config.hop_min    = 40;
  config.hop_max    = 40;
  config.mem_jitter = 0;
  config.hold_prob  = 0;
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
  config.hop_min     = 4;
  config.hop_max     = 4;
  config.write_delay = 300;
  config.snoop_delay = 7;
}

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("recover_ack_table_drain", setup_ack_drain, drain_cycle, {200000, 20000}, configure_ack_drain,
                           {"SnpInvalidateSet", "dirty line returned by set recovery"}));
  tests.push_back(scenario("snoop_delay_invset", setup_invset_delay, delay_cycle, {100000, 20000}, configure_invset_delay,
                           {"SnpInvalidateSet", "SnpInvalidateSet held by a delayed core for a store with permission"}));
}

}  // namespace
}  // namespace port_log

namespace configure_first {
namespace {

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

void add_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario("recover_invset_hold", configure_invset_hold, setup_invset_hold,
                           {"SnpInvalidateSet held for a store with permission", "SnpInvalidateSet", "dirty line returned by set recovery"}));
}

}  // namespace
}  // namespace configure_first

namespace single_completion {
namespace {

// ----------------------------------------------------------------------------
// Races with set recovery
// ----------------------------------------------------------------------------
// An entry of one set is made uncorrectable while a ReadUnique of the set
// waits for its data after Grant. A WriteBack and an Evict of lines of the
// set, and a miss to it, then reach the recovering set, and a line held
// dirty is returned by SnpInvalidateSet. A core reads every line afterwards.
constexpr int      kRaceSlice = 4;
constexpr int      kRaceSet   = 60 % TB_SF_SETS;
constexpr uint64_t kRaceUpset = 3000;

uint64_t race_line(int index) { return make_line(kRaceSlice, kRaceSet, static_cast<uint64_t>(8100 + index)); }

void setup_recover_races() {
  recovery_log_clear();
  push_op(0, store(race_line(0), 1, value_of(0)));
  push_op(0, fence());
  push_op(1, store(race_line(1), 2, value_of(1)));
  push_op(1, fence());
  push_op(2, load(race_line(2), 0));
  push_op(3, store(race_line(3), 3, value_of(3)));
  push_op(3, fence());

  // Grant ahead of data, then the upset while the data is on its way
  push_op(6, until(kRaceUpset - 30));
  push_op(6, store(race_line(4), 4, value_of(6)));
  push_op(6, fence());

  push_op(0, until(kRaceUpset + 4));
  push_op(0, flush(race_line(0), 1));
  push_op(2, until(kRaceUpset + 4));
  push_op(2, flush(race_line(2), 1));
  push_op(5, until(kRaceUpset + 8));
  push_op(5, load(race_line(5), 0));
  push_op(1, until(kRaceUpset + 12));
  push_op(1, flush(race_line(1), 1));

  push_op(7, until(kRaceUpset + 4000));
  for (int index = 0; index < 6; index++) push_op(7, load(race_line(index), 1 + index % 4));
}

void recover_races_cycle() {
  if (env->cycle == kRaceUpset) upset_sf_entry(kRaceSlice, kRaceSet, 0);
}

void check_recover_races() {
  int released = recovery_releases(kRaceSlice);
  printf("RECOVERY slice %d released %d sets\n", kRaceSlice, released);
  if (released != 1) env->fail("%d releases of slice %d for one uncorrectable set", released, kRaceSlice);
}

void add_tests(std::vector<TestCase>& tests) {
  TestCase races{};
  races.name       = "recover_races";
  races.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.mem_jitter = 0;
  };
  races.setup      = setup_recover_races;
  races.each_cycle = recover_races_cycle;
  races.check      = check_recover_races;
  races.covers     = {"SnpInvalidateSet", "SnpInvalidateSet answered from the writeback buffer", "WriteBack stale",
                      "Evict R not in P", "dirty line returned by set recovery"};
  tests.push_back(races);
}

}  // namespace
}  // namespace single_completion

namespace {

// ----------------------------------------------------------------------------
// Core programs
// ----------------------------------------------------------------------------
uint64_t value_count = 0x100000;

struct Steps {
  Core& core;
  Steps& add(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0) {
    Operation operation;
    operation.kind  = kind;
    operation.line  = line;
    operation.word  = word;
    operation.value = value;
    core.program.push_back(operation);
    return *this;
  }
  Steps& load(uint64_t line, int word = 0) { return add(Operation::Load, line, word); }
  Steps& store(uint64_t line, int word) {
    return add(Operation::Store, line, word, (static_cast<uint64_t>(core.index + 1) << 48) | value_count++);
  }
  Steps& fence() { return add(Operation::Fence); }
  Steps& flush(uint64_t line) { return add(Operation::Flush, line, 0, 1); }
  Steps& wait(int cycles) {
    Operation operation;
    operation.kind  = Operation::Wait;
    operation.count = cycles;
    core.program.push_back(operation);
    return *this;
  }
  Steps& until(uint64_t cycle) { return add(Operation::WaitUntil, 0, 0, cycle); }
};

Steps on(int core) { return Steps{env->cores[core]}; }

// ----------------------------------------------------------------------------
// Snoop-filter upsets
// ----------------------------------------------------------------------------
struct RamBank {
  int slice;
  int bank;
};

struct Upset {
  bool armed = false;
  int  slice = 0;
  int  set   = 0;
  int  first = 0;
  int  count = 0;
};

std::vector<RamBank> banks;
std::vector<Upset>   upsets;

int index_after(const std::string& path, const char* key) {
  size_t at = path.find(key);
  if (at == std::string::npos) return -1;
  return std::atoi(path.c_str() + at + std::strlen(key));
}

int set_bits() {
  int bits = 0;
  while ((1 << bits) < TB_SF_SETS) bits++;
  return bits;
}

// Entry: forwarder, presence, state and tag, then SECDED check bits
int code_width() {
  int data  = 5 + kCores + 2 + (42 - 3 - set_bits());
  int check = 1;
  while ((1 << check) < data + check + 1) check++;
  return data + check + 1;
}

// ----------------------------------------------------------------------------
// Recovery timed at the ports
// ----------------------------------------------------------------------------
// Detection and release are internal, so each recovery is timed from port
// handshakes that bound them. The start is the first request to the set after
// the upset (the upset itself if one was in flight then) or the rise of
// irq_error, whichever is first. The end is the first handshake serving a
// parked request, or a SLICE_STATUS read with RECOVERING clear, issued after
// the last SnpResp to SnpInvalidateSet.
constexpr int kRecoverBound = 2000;

struct Accepted {
  uint64_t cycle;
  int      slice;
  uint64_t line;
  int      core;
  int      txn;
};

struct Output {
  uint64_t cycle;
  int      slice;
  uint64_t line;
  int      core;
  int      txn;
  const char* what;
};

struct Applied {
  uint64_t cycle;
  int      slice;
  int      set;
  bool     live;
};

struct Sweep {
  int         slice       = 0;
  int         set         = 0;
  int         htid        = 0;
  uint64_t    sent        = 0;
  uint32_t    answered    = 0;
  uint64_t    answered_at = 0;
  uint64_t    status_end  = 0;
};

std::vector<Accepted> accepted;
std::vector<Output>   outputs;
std::vector<Applied>  applied;
std::vector<Sweep>    sweeps;
std::vector<uint64_t> irq_rises;
bool                  irq_level    = false;
bool                  status_busy  = false;
int                   sweep_signal = 0;

void clear_watch() {
  accepted.clear();
  outputs.clear();
  applied.clear();
  sweeps.clear();
  irq_rises.clear();
  irq_level   = false;
  status_busy = false;
}

const Accepted* request_of(int slice, int core, int txn, uint64_t before) {
  const Accepted* found = nullptr;
  for (const Accepted& request : accepted)
    if (request.slice == slice && request.core == core && request.txn == txn && request.cycle <= before) found = &request;
  return found;
}

const Accepted* request_to(int slice, uint64_t line, uint64_t before) {
  const Accepted* found = nullptr;
  for (const Accepted& request : accepted)
    if (request.slice == slice && request.line == line && request.cycle <= before) found = &request;
  return found;
}

// Polls SLICE_STATUS while a recovery has had all its SnpResp and no end
void poll_status() {
  if (status_busy) return;
  for (const Sweep& sweep : sweeps) {
    if (!sweep.answered_at || sweep.status_end) continue;
    int      slice  = sweep.slice;
    uint64_t issued = env->cycle;
    status_busy     = true;
    apb.read(slice_reg(slice, kRegSliceStatus), [slice, issued](uint32_t data, bool error, int) {
      status_busy = false;
      if (error || (data >> 1 & 1)) return;
      for (Sweep& open : sweeps)
        if (open.slice == slice && open.answered_at && open.answered_at < issued && !open.status_end) open.status_end = env->cycle;
    });
    return;
  }
}

void watch_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
      accepted.push_back({env->cycle, slice, PORT_GET(s_req_addr, slice, 48) >> 6, static_cast<int>(PORT_GET(s_req_src, slice, 5)),
                          static_cast<int>(PORT_GET(s_req_txn, slice, 8))});
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1)) {
      uint64_t line = PORT_GET(m_snp_addr, slice, 48) >> 6;
      if (PORT_GET(m_snp_opcode, slice, 3) == kSnpInvSet) {
        Sweep sweep;
        sweep.slice = slice;
        sweep.set   = line_set(line);
        sweep.htid  = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
        sweep.sent  = env->cycle;
        sweeps.push_back(sweep);
      } else {
        outputs.push_back({env->cycle, slice, line, -1, -1, "snoop"});
      }
    }
    if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
      for (int slot = 0; slot < 2; slot++) {
        int lane = slice * 2 + slot;
        if (!get_field(top->s_rsp_slot_valid, lane, 1) || get_field(top->s_rsp_opcode, lane * 2, 2) != kSnpResp) continue;
        int htid   = static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits));
        int source = static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5));
        for (Sweep& sweep : sweeps) {
          if (sweep.slice != slice || sweep.htid != htid || sweep.answered_at || (sweep.answered >> source & 1)) continue;
          sweep.answered |= 1u << source;
          if (sweep.answered != 0xffffffffu) break;
          sweep.answered_at = env->cycle;

          // A later detection must raise irq_error again
          apb.write(kRegIrqStatus, 1u << kErrSfUncorr);
          break;
        }
      }
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
      int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
      if (opcode != kRetryAck && opcode != kPCrdGrant)
        outputs.push_back({env->cycle, slice, 0, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)), static_cast<int>(PORT_GET(m_rsp_txn, slice, 8)), out_response_name(opcode)});
    }
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
      outputs.push_back({env->cycle, slice, 0, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)), static_cast<int>(PORT_GET(m_dat_txn, slice, 8)), "data"});
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
      outputs.push_back({env->cycle, slice, PORT_GET(m_axi_araddr, slice, 48) >> 6, -1, -1, "AR"});
  }
  bool irq = top->irq_error;
  if (irq && !irq_level) {
    irq_rises.push_back(env->cycle);
    if (sweep_signal) env->signals.insert(sweep_signal);
  }
  irq_level = irq;
  poll_status();
}

struct Timing {
  uint64_t    start = 0;
  uint64_t    end   = 0;
  const char* start_by = "none";
  const char* end_by   = "none";
};

// Start and end of one recovery, or zero where the ports show none
Timing time_sweep(const Sweep& sweep) {
  Timing timing;
  const Applied* upset = nullptr;
  for (const Applied& candidate : applied)
    if (candidate.slice == sweep.slice && candidate.set == sweep.set && candidate.cycle < sweep.sent) upset = &candidate;
  if (!upset) return timing;
  if (upset->live) {
    timing.start    = upset->cycle;
    timing.start_by = "upset with a request in flight";
  }
  for (const Accepted& request : accepted) {
    if (timing.start || request.slice != sweep.slice || line_set(request.line) != sweep.set || request.cycle < upset->cycle) continue;
    timing.start    = request.cycle;
    timing.start_by = "s_req";
  }
  for (uint64_t rise : irq_rises) {
    if (rise < upset->cycle) continue;
    if (!timing.start || rise < timing.start) {
      timing.start    = rise;
      timing.start_by = "irq_error";
    }
    break;
  }

  if (!sweep.answered_at) return timing;
  for (const Output& output : outputs) {
    if (output.slice != sweep.slice || output.cycle <= sweep.answered_at) continue;
    const Accepted* request = output.core >= 0 ? request_of(output.slice, output.core, output.txn, sweep.answered_at)
                                               : request_to(output.slice, output.line, sweep.answered_at);
    if (!request || line_set(request->line) != sweep.set) continue;
    if (output.core >= 0 && request_of(output.slice, output.core, output.txn, output.cycle) != request) continue;
    timing.end    = output.cycle;
    timing.end_by = output.what;
    break;
  }
  if (sweep.status_end && (!timing.end || sweep.status_end < timing.end)) {
    timing.end    = sweep.status_end;
    timing.end_by = "SLICE_STATUS.RECOVERING clear";
  }
  return timing;
}

// Every recovery of the slice is timed and held to the bound
void check_sweeps(int slice, size_t want, uint64_t& longest) {
  size_t seen = 0;
  longest     = 0;
  for (const Sweep& sweep : sweeps) {
    if (sweep.slice != slice) {
      env->fail("slice %d sent SnpInvalidateSet for set %d, and no set of it was upset", sweep.slice, sweep.set);
      continue;
    }
    seen++;
    Timing timing = time_sweep(sweep);
    printf("RECOVERY slice %d set %d start %llu (%s) SnpInvalidateSet %llu last SnpResp %llu end %llu (%s)\n", sweep.slice, sweep.set,
           (unsigned long long)timing.start, timing.start_by, (unsigned long long)sweep.sent, (unsigned long long)sweep.answered_at,
           (unsigned long long)timing.end, timing.end_by);
    if (!timing.start) env->fail("no port event marks the detection before SnpInvalidateSet of set %d", sweep.set);
    if (!sweep.answered_at) env->fail("SnpInvalidateSet of set %d did not get 32 SnpResp", sweep.set);
    if (!timing.end) env->fail("no port event marks the release of set %d", sweep.set);
    if (!timing.start || !timing.end) continue;
    uint64_t took = timing.end - timing.start;
    if (took > longest) longest = took;
    if (took > kRecoverBound) env->fail("set recovery of set %d took %llu cycles at the ports, above the %d-cycle target", sweep.set, (unsigned long long)took, kRecoverBound);
  }
  if (want && seen != want) env->fail("%zu SnpInvalidateSet from slice %d, expected %zu", seen, slice, want);
  if (!seen) env->fail("slice %d recovered no set", slice);
}

void start_watch() {
  clear_watch();
  sweep_signal     = 0;
  env->sample_hook = watch_ports;
}

// Two adjacent bits of one entry make it uncorrectable
void arm_double_upset(int slice, int set, int way) {
  Upset upset;
  upset.armed = true;
  upset.slice = slice;
  upset.set   = set;
  upset.first = way * code_width() + 3;
  upset.count = 2;
  upsets.push_back(upset);
}

// ----------------------------------------------------------------------------
// Recovery of a set with dirty and clean lines
// ----------------------------------------------------------------------------
constexpr int      kRecoverSlice = 3;
constexpr int      kRecoverSet   = 40 % TB_SF_SETS;
constexpr uint64_t kUpsetCycle   = 4000;
constexpr uint64_t kRequestCycle = 4100;

std::vector<uint64_t> recover_lines;

// Six cores hold a line each dirty and three hold lines clean. After the
// upset, requests to lines of the set wait for the recovery and then read the
// dirty data back from memory, which the reference model checks.
void setup_recover_set() {
  upsets.clear();
  recover_lines.clear();
  start_watch();
  for (int i = 0; i < 9; i++) {
    recover_lines.push_back(make_line(kRecoverSlice, kRecoverSet, static_cast<uint64_t>(500 + i)));
  }
  for (int core = 0; core < 6; core++) on(core).store(recover_lines[core], 1).fence();
  on(6).load(recover_lines[6]);
  on(7).load(recover_lines[7]);
  on(8).load(recover_lines[8]);
  on(9).load(recover_lines[8]);

  on(10).until(kRequestCycle).load(recover_lines[0], 1).load(recover_lines[6]);
  on(11).until(kRequestCycle).store(recover_lines[1], 2).fence();
  on(12).until(kRequestCycle + 5).load(recover_lines[2], 1).load(recover_lines[8]);
  on(13).until(kRequestCycle + 5).load(recover_lines[5], 1);
  on(14).until(kRequestCycle + 30).load(make_line(kRecoverSlice, (kRecoverSet + 1) % TB_SF_SETS, 900));
}

void recover_set_cycle() {
  if (env->cycle == kUpsetCycle) arm_double_upset(kRecoverSlice, kRecoverSet, 0);
}

void check_recover_set() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 1, longest);
  printf("FIGURE %-22s %llu cycles at the ports, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
}

// Two sets of one slice fail together. The second is marked while the first
// recovers and is recovered after it.
constexpr int kSecondSet = 41 % TB_SF_SETS;

void setup_recover_two_sets() {
  setup_recover_set();
  for (int i = 0; i < 4; i++) {
    uint64_t line = make_line(kRecoverSlice, kSecondSet, static_cast<uint64_t>(600 + i));
    recover_lines.push_back(line);
    on(16 + i).store(line, 1).fence();
    on(20 + i).until(kRequestCycle + 2).load(line, 1);
  }
}

void recover_two_sets_cycle() {
  if (env->cycle == kUpsetCycle) {
    arm_double_upset(kRecoverSlice, kRecoverSet, 0);
    arm_double_upset(kRecoverSlice, kSecondSet, 5);
  }
}

void check_recover_two_sets() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 2, longest);
  printf("FIGURE %-22s %llu cycles at the ports for the later set, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
}

// Random loads, stores and flushes from 16 cores to three sets of one slice,
// with an entry of one of those sets upset every 1,000 cycles. An upset that
// lands on a row with a write still queued is overwritten and never seen, so
// the test asks for at least one recovery.
constexpr int kRandomSets = 3;

void setup_recover_random() {
  upsets.clear();
  start_watch();
  std::vector<uint64_t> lines;
  for (int set = 0; set < kRandomSets; set++)
    for (int tag = 0; tag < 10; tag++)
      lines.push_back(make_line(kRecoverSlice, (60 + set) % TB_SF_SETS, static_cast<uint64_t>(800 + tag)));
  for (int core = 0; core < 16; core++) {
    Steps steps = on(core);
    for (int op = 0; op < env->config.ops; op++) {
      uint64_t line = lines[static_cast<size_t>(env->random.range(0, static_cast<int>(lines.size()) - 1))];
      int      kind = env->random.range(0, 9);
      if (kind < 5)
        steps.load(line, env->random.range(0, 7));
      else if (kind < 9)
        steps.store(line, env->random.range(0, 7));
      else
        steps.flush(line);
      if (env->random.chance(0.3)) steps.wait(env->random.range(1, 40));
    }
  }
}

void recover_random_cycle() {
  if (env->cycle % 1000 == 700)
    arm_double_upset(kRecoverSlice, (60 + static_cast<int>(env->cycle / 1000) % kRandomSets) % TB_SF_SETS,
                     static_cast<int>(env->cycle / 1000) % kWays);
}

void check_recover_random() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 0, longest);
  printf("FIGURE %-22s %zu recoveries, longest %llu cycles at the ports, target <= %d\n", "set recovery", sweeps.size(), (unsigned long long)longest,
         kRecoverBound);
}

// Recovery started by the scrubber. Lines of one set are stored and loaded,
// and nothing touches the set after its entry is upset, so only a scrub read
// (one every 1,024 cycles after reset) can find it. A load to the set is sent
// when irq_error rises, so that a parked request marks the release at the
// ports. The lines are read back after the release, which the reference model
// checks.
constexpr int      kScrubSet          = 6 % TB_SF_SETS;
constexpr uint64_t kScrubUpsetCycle   = 3000;
constexpr uint64_t kScrubRequestCycle = 12000;

void setup_recover_scrub() {
  upsets.clear();
  recover_lines.clear();
  start_watch();
  sweep_signal = program_signal();
  for (int i = 0; i < 9; i++)
    recover_lines.push_back(make_line(kRecoverSlice, kScrubSet, static_cast<uint64_t>(550 + i)));
  for (int core = 0; core < 6; core++) on(core).store(recover_lines[core], 1).fence();
  on(6).load(recover_lines[6]);
  on(7).load(recover_lines[7]);
  Operation detected;
  detected.kind  = Operation::Await;
  detected.count = sweep_signal;
  env->cores[8].program.push_back(detected);
  on(8).load(recover_lines[8]);
  for (int core = 0; core < 6; core++) on(10 + core).until(kScrubRequestCycle).load(recover_lines[core], 1);
}

void recover_scrub_cycle() {
  if (env->cycle == kScrubUpsetCycle) arm_double_upset(kRecoverSlice, kScrubSet, 0);
}

void check_recover_scrub() {
  uint64_t longest = 0;
  check_sweeps(kRecoverSlice, 1, longest);
  printf("FIGURE %-22s %llu cycles at the ports, target <= %d\n", "set recovery", (unsigned long long)longest, kRecoverBound);
  if (sweeps.size() != 1) return;
  Timing timing = time_sweep(sweeps.front());
  if (std::strcmp(timing.start_by, "irq_error") != 0) env->fail("the recovery did not start at the scrubber's detection (started by %s)", timing.start_by);
  if (timing.start <= kScrubUpsetCycle || timing.end >= kScrubRequestCycle)
    env->fail("recovery from %llu to %llu, not between the upset and the next request to the set", (unsigned long long)timing.start,
              (unsigned long long)timing.end);
}

// A third failing set is found by the scrubber while two others, found by
// lookups, hold both marks. The sequencer cannot mark it, so that read counts
// nothing, and the scrubber must read the set again at its next read. Without
// that second read the set would wait a full scrub round of 256 x 1,024 cycles.
// Core 28 holds every snoop answer until kSlowUntil, so the first recovery
// still waits for its SnpResp when the scrubber reaches the third set.
constexpr int      kThirdSet         = 7 % TB_SF_SETS;
constexpr uint64_t kMarkUpsetCycle   = 8000;
constexpr uint64_t kMarkRequestCycle = 8140;
constexpr int      kSlowCore         = 28;
constexpr uint64_t kSlowUntil        = 8800;
constexpr uint64_t kScrubInterval    = 0x400;

// The release follows the last SnpResp by a few cycles, a lookup follows the
// s_req handshake of a request with nothing ahead of it on its line within
// kLookupTime, and a count read starts kReadMargin after the scrub read it
// looks for
constexpr uint64_t kReleaseMargin = 64;
constexpr uint64_t kLookupTime    = 100;
constexpr uint64_t kReadMargin    = 150;

struct CountRead {
  uint64_t due    = 0;
  uint64_t issued = 0;
  uint64_t done   = 0;
  uint32_t count  = 0;
  bool     error  = false;
};

CountRead marks_held;
CountRead read_again;
uint64_t  first_answer = 0;

// Scrub reads of one set are due at the end of initialization plus RATE
// cycles, then every RATE cycles while the scrubber stays on that set
uint64_t third_set_due() {
  uint64_t init_end = env->reset_end + env->stats.init_cycles[kRecoverSlice];
  return init_end + static_cast<uint64_t>(kThirdSet + 1) * kScrubInterval;
}

void issue_count_read(CountRead& read) {
  read.issued = env->cycle;
  apb.read(err_count(kRecoverSlice, kErrSfUncorr), [&read](uint32_t data, bool error, int) {
    read.done  = env->cycle;
    read.count = data;
    read.error = error;
  });
}

void setup_recover_scrub_third() {
  upsets.clear();
  start_watch();
  marks_held   = CountRead{};
  read_again   = CountRead{};
  first_answer = 0;
  const int sets[3] = {kRecoverSet, kSecondSet, kThirdSet};
  for (int set = 0; set < 3; set++) {
    uint64_t again = set < 2 ? kMarkRequestCycle + static_cast<uint64_t>(set) : kScrubRequestCycle;
    for (int i = 0; i < 4; i++) {
      uint64_t line = make_line(kRecoverSlice, sets[set], static_cast<uint64_t>(650 + 10 * set + i));
      on(8 * set + i).store(line, 1).fence();
      on(8 * set + 4 + i).until(again).load(line, 1);
    }
  }
}

void recover_scrub_third_cycle() {
  if (env->cycle == kScrubUpsetCycle) arm_double_upset(kRecoverSlice, kThirdSet, 0);
  if (env->cycle == kMarkUpsetCycle) {
    arm_double_upset(kRecoverSlice, kRecoverSet, 0);
    arm_double_upset(kRecoverSlice, kSecondSet, 5);
    env->cores[kSlowCore].snoops_held_until = kSlowUntil;
  }
  if (env->in_reset || !env->crossbar.initialized(kRecoverSlice)) return;

  // One count read while both marks are held, after the third set's read was due
  uint64_t due = third_set_due();
  if (!marks_held.issued && env->cycle == due + kReadMargin) {
    marks_held.due = due;
    issue_count_read(marks_held);
  }

  // The next read of the set that is due once the first release has been made
  if (!first_answer)
    for (const Sweep& sweep : sweeps)
      if (sweep.slice == kRecoverSlice && sweep.answered_at) {
        first_answer = sweep.answered_at;
        break;
      }
  if (first_answer && !read_again.due) {
    read_again.due = due;
    while (read_again.due < first_answer + kReleaseMargin) read_again.due += kScrubInterval;
  }
  if (read_again.due && !read_again.issued && env->cycle == read_again.due + kReadMargin) issue_count_read(read_again);
}

void check_recover_scrub_third() {
  const int order[3] = {kRecoverSet, kSecondSet, kThirdSet};
  for (const Sweep& sweep : sweeps) {
    printf("RECOVERY slice %d set %d SnpInvalidateSet %llu last SnpResp %llu\n", sweep.slice, sweep.set, (unsigned long long)sweep.sent,
           (unsigned long long)sweep.answered_at);
    if (sweep.slice != kRecoverSlice) env->fail("slice %d sent SnpInvalidateSet for set %d, and no set of it was upset", sweep.slice, sweep.set);
    if (!sweep.answered_at) env->fail("SnpInvalidateSet of set %d did not get 32 SnpResp", sweep.set);
  }
  if (sweeps.size() != 3) env->fail("%zu SnpInvalidateSet for three uncorrectable sets", sweeps.size());
  printf("RECOVERY third set's scrub read due at %llu, SF_UNCORR %u read at %llu; next read due at %llu, SF_UNCORR %u read at %llu\n",
         (unsigned long long)marks_held.due, marks_held.count, (unsigned long long)marks_held.done, (unsigned long long)read_again.due,
         read_again.count, (unsigned long long)read_again.done);

  // The two sets found by lookups first, in either order, then the third
  if (sweeps.size() == 3) {
    bool first_two = (sweeps[0].set == order[0] && sweeps[1].set == order[1]) || (sweeps[0].set == order[1] && sweeps[1].set == order[0]);
    if (!first_two || sweeps[2].set != kThirdSet)
      env->fail("sets recovered in the order %d, %d, %d, expected %d and %d, then %d", sweeps[0].set, sweeps[1].set, sweeps[2].set, order[0],
                order[1], kThirdSet);
  }
  for (const Sweep& sweep : sweeps)
    if (sweep.answered_at >= kScrubRequestCycle)
      env->fail("set %d was released after cycle %llu, when its lines were requested again", sweep.set, (unsigned long long)kScrubRequestCycle);

  // Both marks held at the third set's read: the first two sets were
  // requested before it and no recovery had had all its SnpResp
  uint64_t requested[2] = {};
  for (const Accepted& request : accepted)
    for (int set = 0; set < 2; set++)
      if (request.slice == kRecoverSlice && line_set(request.line) == order[set] && request.cycle >= kMarkUpsetCycle && !requested[set])
        requested[set] = request.cycle;
  if (!requested[0] || !requested[1] || std::max(requested[0], requested[1]) + kLookupTime > marks_held.due)
    env->fail("the first two sets were not both requested by cycle %llu, before the third set's scrub read", (unsigned long long)(marks_held.due - kLookupTime));
  if (!first_answer || first_answer <= marks_held.done)
    env->fail("the first recovery had all its SnpResp at cycle %llu, before the count read that ended at %llu", (unsigned long long)first_answer,
              (unsigned long long)marks_held.done);

  // That read counted nothing, and the next one due after the release did
  if (!marks_held.done || marks_held.error) env->fail("the SF_UNCORR count read after the third set's scrub read did not complete");
  else if (marks_held.count != 2) env->fail("SF_UNCORR %u after the scrubber found a third set while both marks were held, expected 2", marks_held.count);
  if (!read_again.done || read_again.error) env->fail("the SF_UNCORR count read after the next scrub read of the third set did not complete");
  else if (read_again.count != 3) env->fail("SF_UNCORR %u after the next scrub read of the third set, expected 3", read_again.count);
}

// ----------------------------------------------------------------------------
// Full-set retry
// ----------------------------------------------------------------------------
// Twelve cores take the twelve ways of one set with ReadUnique, and more cores
// then miss in the set while those trackers still wait for memory, so some of
// them must be answered with RetryAck and sent again.
void setup_full_set() {
  int slice = 6;
  int set   = 23 % TB_SF_SETS;
  for (int core = 0; core < 20; core++) {
    uint64_t line = make_line(slice, set, static_cast<uint64_t>(700 + core));
    on(core).until(200).store(line, 1).fence().load(line, 1);
  }
}

void configure_full_set(Config& config) {
  config.max_cycles = 60000;
  config.mem_jitter = 0;
}

}  // namespace

// ----------------------------------------------------------------------------
// Upsets for other scenarios
// ----------------------------------------------------------------------------
void recovery_log_clear() {
  upsets.clear();
  start_watch();
}

// An upset made through INJ_CTRL lands on the next write of the snoop filter,
// so the write that arms it stands for the upset
void recovery_note_injection(int slice, int set) {
  bool live = false;
  for (const Accepted& request : accepted)
    if (request.slice == slice && line_set(request.line) == set && env->reference.line_active(request.line)) live = true;
  applied.push_back({env->cycle, slice, set, live});
}

uint64_t recovery_check(int slice, size_t want) {
  uint64_t longest = 0;
  check_sweeps(slice, want, longest);
  return longest;
}

void upset_sf_entry(int slice, int set, int way) { arm_double_upset(slice, set, way); }

// One flipped bit leaves the entry correctable
void upset_sf_bit(int slice, int set, int way) {
  Upset upset;
  upset.armed = true;
  upset.slice = slice;
  upset.set   = set;
  upset.first = way * code_width() + 5;
  upset.count = 1;
  upsets.push_back(upset);
}

// Sets of the slice's SnpInvalidateSet messages in order, with the cycle of
// the last SnpResp, or zero while one is missing
std::vector<std::pair<int, uint64_t>> recovery_sweeps(int slice) {
  std::vector<std::pair<int, uint64_t>> list;
  for (const Sweep& sweep : sweeps)
    if (sweep.slice == slice) list.push_back({sweep.set, sweep.answered_at});
  return list;
}

// First s_req handshake of a request to the set at or after a cycle, or zero
uint64_t recovery_first_request(int slice, int set, uint64_t after) {
  for (const Accepted& request : accepted)
    if (request.slice == slice && line_set(request.line) == set && request.cycle >= after) return request.cycle;
  return 0;
}

// Recoveries seen at the ports: SnpInvalidateSet answered by all 32 cores
int recovery_releases(int slice) {
  int count = 0;
  for (const Sweep& sweep : sweeps) count += sweep.slice == slice && sweep.answered_at != 0;
  return count;
}

// ----------------------------------------------------------------------------
// DPI
// ----------------------------------------------------------------------------
extern "C" int tb_upset_register(const char* path) {
  std::string text(path);
  banks.push_back({index_after(text, "g_slice["), index_after(text, "g_bank[")});
  return static_cast<int>(banks.size()) - 1;
}

extern "C" int tb_upset_poll(int id, int* row, int* first, int* count) {
  const RamBank& bank = banks[static_cast<size_t>(id)];
  for (Upset& upset : upsets) {
    if (!upset.armed || upset.slice != bank.slice || (upset.set & 3) != bank.bank) continue;
    upset.armed = false;
    bool live   = false;
    for (const Accepted& request : accepted)
      if (request.slice == upset.slice && line_set(request.line) == upset.set && env->reference.line_active(request.line)) live = true;
    applied.push_back({env->cycle, upset.slice, upset.set, live});
    env->reference.on_sf_upset(upset.slice, upset.set);
    *row        = upset.set >> 2;
    *first      = upset.first;
    *count      = upset.count;
    return 1;
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_recover_tests(std::vector<TestCase>& tests) {
  TestCase test{};
  test.name       = "recover_set";
  test.configure  = [](Config& config) { config.max_cycles = 60000; };
  test.setup      = setup_recover_set;
  test.each_cycle = recover_set_cycle;
  test.check      = check_recover_set;
  test.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(test);

  TestCase two{};
  two.name       = "recover_two_sets";
  two.configure  = [](Config& config) { config.max_cycles = 60000; };
  two.setup      = setup_recover_two_sets;
  two.each_cycle = recover_two_sets_cycle;
  two.check      = check_recover_two_sets;
  two.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(two);

  TestCase random{};
  random.name       = "recover_random";
  random.configure  = [](Config& config) {
    config.max_cycles = 200000;
    config.ops        = 500;
  };
  random.setup      = setup_recover_random;
  random.each_cycle = recover_random_cycle;
  random.check      = check_recover_random;
  random.covers     = {"SnpInvalidateSet"};
  tests.push_back(random);

  TestCase scrub{};
  scrub.name       = "recover_scrub";
  scrub.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.watchdog   = 40000;
  };
  scrub.setup      = setup_recover_scrub;
  scrub.each_cycle = recover_scrub_cycle;
  scrub.check      = check_recover_scrub;
  scrub.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(scrub);

  TestCase third{};
  third.name       = "recover_scrub_third";
  third.configure  = [](Config& config) {
    config.max_cycles = 60000;
    config.watchdog   = 40000;
  };
  third.setup      = setup_recover_scrub_third;
  third.each_cycle = recover_scrub_third_cycle;
  third.check      = check_recover_scrub_third;
  third.covers     = {"SnpInvalidateSet", "dirty line returned by set recovery"};
  tests.push_back(third);

  TestCase full{};
  full.name      = "full_set_retry";
  full.configure = configure_full_set;
  full.setup     = setup_full_set;
  full.covers    = {"RetryAck", "request resent with a reservation"};
  tests.push_back(full);
  recovery_poll::add_tests(tests);
  cycle_sample::add_tests(tests);
  memory_hold::add_tests(tests);
  port_log::add_tests(tests);
  configure_first::add_tests(tests);
  single_completion::add_tests(tests);
}
