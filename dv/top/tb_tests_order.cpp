// ============================================================================
// tb_tests_order.cpp
// Request order on a line across classes and I/O bursts
// ============================================================================
#include <cstdio>
#include <memory>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_tests.h"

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

TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers) {
  TestCase test{};
  test.name      = name;
  test.configure = [](Config& config) {
    config.max_cycles  = 300000;
    config.watchdog    = 30000;
    config.cache_lines = 96;
    config.wb_entries  = 8;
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
// Later request of another class served first
// ----------------------------------------------------------------------------
// Core 0 holds the filler lines and keeps its snoop answers, so the read
// fillers keep every tracker the read class may take. A read of a pair line
// then waits at the head of its buffer behind three decoy reads while a
// WriteBack, an Evict or an atomic to the same line, sent a few cycles after
// it, takes a tracker of its own class and is served first.
constexpr int kPassSlice   = 2;
constexpr int kFillers     = 60;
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

void configure_io_grant(Config& config) {
  config.max_cycles  = 300000;
  config.watchdog    = 30000;
  config.cache_lines = 96;
  config.rsp_ready   = 0.2;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_order_tests(std::vector<TestCase>& tests) {
  TestCase test  = scenario("order_class_pass", setup_class_pass, {"request served ahead of an earlier request to its line", "RetryAck", "PCrdGrant"});
  test.configure = [](Config& config) {
    config.max_cycles  = 300000;
    config.watchdog    = 30000;
    config.cache_lines = 96;
    config.wb_entries  = 8;
    config.hop_min     = 4;
    config.hop_max     = 4;
  };
  tests.push_back(test);
  test           = scenario("order_io_grant", setup_io_grant, {"tracker of a Grant freed by a read during an I/O burst"});
  test.configure = configure_io_grant;
  tests.push_back(test);
}
