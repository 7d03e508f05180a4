// ============================================================================
// tb_tests.cpp
// Directed, litmus, random and performance scenarios
// ============================================================================
#include "tb_tests.h"
#include "tb_io.h"

#include <cstdio>

namespace {

// ----------------------------------------------------------------------------
// Lines, values and scripts
// ----------------------------------------------------------------------------
int fresh_count = 0;
int fresh_in_slice[kSlices] = {};

// Consecutive fresh lines walk slices first and sets second, so each
// snoop-filter set gets one new line per 8 * SF_SETS lines.
uint64_t fresh_line() {
  int n     = fresh_count++;
  int slice = n % kSlices;
  int set   = (n / kSlices * 37) % TB_SF_SETS;
  int tag   = 1 + n / (kSlices * TB_SF_SETS);
  return make_line(slice, set, static_cast<uint64_t>(tag));
}

uint64_t fresh_line_in(int slice) {
  int n = fresh_in_slice[slice]++;
  return make_line(slice, (n * 53) % TB_SF_SETS, static_cast<uint64_t>(200 + n / TB_SF_SETS));
}

uint64_t value_count = 1;
uint64_t next_value(int core) { return (static_cast<uint64_t>(core + 1) << 48) | value_count++; }

int signal_count = 1;

struct Script {
  Core& core;
  Script& add(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0, int count = 0, int tag = -1) {
    core.program.push_back(make_op(kind, line, word, value, count, tag));
    return *this;
  }
  Script& load(uint64_t line, int word = 0, int tag = -1) { return add(Operation::Load, line, word, 0, 0, tag); }
  Script& prefetch(uint64_t line) { return add(Operation::LoadAhead, line); }
  Script& store(uint64_t line, int word = 0) { return add(Operation::Store, line, word, next_value(core.index)); }
  Script& store_value(uint64_t line, int word, uint64_t value) { return add(Operation::Store, line, word, value); }
  Script& fence() { return add(Operation::Fence); }
  Script& wait(int cycles) { return add(Operation::Wait, 0, 0, 0, cycles); }
  Script& until(uint64_t cycle) { return add(Operation::WaitUntil, 0, 0, cycle); }
  Script& flush(uint64_t line, int mode = 1) { return add(Operation::Flush, line, 0, static_cast<uint64_t>(mode)); }
  Script& signal(int id) { return add(Operation::Signal, 0, 0, 0, id); }
  Script& await(int id) { return add(Operation::Await, 0, 0, 0, id); }
};

Script on(int core) { return Script{env->cores[core]}; }

// Each step runs on one core after the previous step has fully completed
struct Serial {
  int last = 0;
  Serial& then(int core, const std::function<void(Script&)>& body) {
    Script script = on(core);
    if (last) script.await(last);
    body(script);
    last = signal_count++;
    script.signal(last);
    return *this;
  }
  // Two cores start together; the second waits a few cycles first
  Serial& race(int first, const std::function<void(Script&)>& first_body, int second, int delay,
               const std::function<void(Script&)>& second_body) {
    Script one = on(first);
    Script two = on(second);
    if (last) {
      one.await(last);
      two.await(last);
    }
    first_body(one);
    two.wait(delay);
    second_body(two);
    int done_one = signal_count++;
    int done_two = signal_count++;
    one.signal(done_one);
    two.signal(done_two);
    last = signal_count++;
    one.await(done_two).signal(last);
    return *this;
  }
};

uint64_t load_value(int core, int tag, bool& found) {
  found = false;
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) {
      found = true;
      return result.value;
    }
  return 0;
}

// ----------------------------------------------------------------------------
// Random traffic
// ----------------------------------------------------------------------------
std::vector<uint64_t> shared_lines;
std::vector<std::vector<uint64_t>> private_lines(kCores);
std::vector<int> generated(kCores, 0);
bool shared_mode = true;

void random_refill(Core& core) {
  Config& config = env->config;
  if (generated[core.index] >= config.ops) return;
  generated[core.index]++;
  const std::vector<uint64_t>& lines = shared_mode ? shared_lines : private_lines[core.index];
  uint64_t line   = lines[env->random.range(0, static_cast<int>(lines.size()) - 1)];
  int      word   = env->random.range(0, kWords - 1);
  int      choice = env->random.range(0, 99);
  Script   script = on(core.index);
  if (choice < 38) script.load(line, word);
  else if (choice < 72) script.store(line, word);
  else if (choice < 78) script.fence();
  else if (choice < 84) script.prefetch(line);
  else if (choice < 94) script.flush(line, env->random.range(0, 2));
  else script.wait(env->random.range(1, 30));
}

void start_random(bool shared) {
  shared_mode = shared;
  shared_lines.clear();
  for (int i = 0; i < env->config.lines; i++) shared_lines.push_back(fresh_line());
  for (int core = 0; core < kCores; core++) {
    private_lines[core].clear();
    for (int i = 0; i < 12; i++) private_lines[core].push_back(fresh_line());
    generated[core]            = 0;
    env->cores[core].refill    = random_refill;
  }
}

// A MakeUnique from a sharer of a line in S depends on timing under random
// traffic, so one is built on a line of its own ahead of the random operations
void start_random_make_unique() {
  start_random(true);
  uint64_t line = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(line); })
      .then(1, [&](Script& s) { s.load(line); })
      .then(0, [&](Script& s) { s.flush(line, 1); })
      .then(2, [&](Script& s) { s.load(line); })
      .then(2, [&](Script& s) { s.store(line, 1); })
      .then(3, [&](Script& s) { s.load(line, 1); });
}

// Few sets per slice with more lines than ways, so that misses recall
void start_random_sets(int sets) {
  start_random(true);
  shared_lines.clear();
  for (int slice = 0; slice < kSlices; slice++)
    for (int index = 0; index < sets; index++)
      for (int tag = 1; tag <= env->config.per_set; tag++)
        shared_lines.push_back(make_line(slice, (index * 61 + 9) % TB_SF_SETS, static_cast<uint64_t>(900 + tag)));
}

// ----------------------------------------------------------------------------
// Directed transaction-table rows
// ----------------------------------------------------------------------------
void setup_smoke() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a, 0).load(a, 0); })
      .then(1, [&](Script& s) { s.load(a, 0); })
      .then(2, [&](Script& s) { s.store(a, 1); })
      .then(0, [&](Script& s) { s.load(a, 1); });
}

void setup_row_rs_i() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(0, [&](Script& s) { s.flush(a, 2); })
      .then(0, [&](Script& s) { s.load(a, 3); });
}

void setup_row_rs_u() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(2, [&](Script& s) { s.store(b); })
      .then(3, [&](Script& s) { s.load(b); })
      .then(4, [&](Script& s) { s.load(b); });
}

void setup_row_rs_o() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(2, [&](Script& s) { s.load(a); })
      .then(3, [&](Script& s) { s.load(a); });
}

void setup_row_rs_s() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(0, [&](Script& s) { s.flush(a, 1); })
      .then(2, [&](Script& s) { s.load(a); })
      .then(3, [&](Script& s) { s.load(a); });
}

void setup_row_rs_o_fr() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(0, [&](Script& s) { s.flush(a, 2); })
      .then(0, [&](Script& s) { s.load(a); })
      .then(5, [&](Script& s) { s.store(a); });
}

void setup_row_ru_i() {
  uint64_t a = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a); })
      .then(0, [&](Script& s) { s.flush(a, 1); })
      .then(1, [&](Script& s) { s.store(a, 2).fence(); })
      .then(2, [&](Script& s) { s.load(a, 2); });
}

void setup_row_ru_one() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(1, [&](Script& s) { s.store(a); })
      .then(2, [&](Script& s) { s.store(b); })
      .then(3, [&](Script& s) { s.store(b, 4); })
      .then(4, [&](Script& s) { s.load(b, 4); });
}

void setup_row_ru_many() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(2, [&](Script& s) { s.load(a); })
      .then(3, [&](Script& s) { s.store(a, 5); })
      .then(4, [&](Script& s) { s.load(a, 5); });
  serial.then(0, [&](Script& s) { s.load(b); })
      .then(1, [&](Script& s) { s.load(b); })
      .then(0, [&](Script& s) { s.flush(b, 1); })
      .then(2, [&](Script& s) { s.load(b); })
      .then(3, [&](Script& s) { s.load(b); })
      .then(4, [&](Script& s) { s.store(b, 6); })
      .then(1, [&](Script& s) { s.load(b, 6); });
}

void setup_row_mu() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a); })
      .then(1, [&](Script& s) { s.load(a); })
      .then(1, [&](Script& s) { s.store(a, 7); })
      .then(0, [&](Script& s) { s.load(a, 7); });
  serial.then(0, [&](Script& s) { s.load(b); })
      .then(1, [&](Script& s) { s.load(b); })
      .then(0, [&](Script& s) { s.flush(b, 1); })
      .then(2, [&](Script& s) { s.load(b); })
      .then(2, [&](Script& s) { s.store(b, 1); })
      .then(3, [&](Script& s) { s.load(b, 1); });
}

void setup_row_wb() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.store(a); })
      .then(0, [&](Script& s) { s.flush(a); })
      .then(1, [&](Script& s) { s.load(a); });
  serial.then(0, [&](Script& s) { s.store(b, 3); })
      .then(1, [&](Script& s) { s.load(b, 3); })
      .then(0, [&](Script& s) { s.flush(b); })
      .then(2, [&](Script& s) { s.load(b, 3); })
      .then(1, [&](Script& s) { s.flush(b, 1); })
      .then(3, [&](Script& s) { s.load(b, 3); });
}

void setup_row_evict() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  Serial   serial;
  serial.then(0, [&](Script& s) { s.load(a); })
      .then(0, [&](Script& s) { s.flush(a, 1); })
      .then(1, [&](Script& s) { s.store(a); });
  serial.then(0, [&](Script& s) { s.load(b); })
      .then(1, [&](Script& s) { s.load(b); })
      .then(2, [&](Script& s) { s.load(b); })
      .then(2, [&](Script& s) { s.flush(b, 1); })
      .then(0, [&](Script& s) { s.flush(b, 1); })
      .then(3, [&](Script& s) { s.store(b); });
}

// ----------------------------------------------------------------------------
// Races
// ----------------------------------------------------------------------------
void setup_race_writeback() {
  Serial serial;
  for (int i = 0; i < 16; i++) {
    uint64_t line  = fresh_line();
    bool     share = i % 2 == 0;
    serial.then(0, [&](Script& s) { s.store(line, 1); });
    serial.race(
        1, [&](Script& s) { if (share) s.load(line, 1); else s.store(line, 2); }, 0, i / 2,
        [&](Script& s) { s.flush(line); });
    serial.then(2, [&](Script& s) { s.load(line, 1); });
  }
}

void setup_race_evict() {
  Serial serial;
  for (int i = 0; i < 16; i++) {
    uint64_t line = fresh_line();
    serial.then(0, [&](Script& s) { s.load(line); });
    serial.race(1, [&](Script& s) { s.store(line); }, 0, i / 2, [&](Script& s) { s.flush(line, 1); });
    serial.then(2, [&](Script& s) { s.load(line); });
  }
}

void setup_race_make_unique() {
  Serial serial;
  for (int i = 0; i < 8; i++) {
    uint64_t line = fresh_line();
    serial.then(0, [&](Script& s) { s.load(line); }).then(1, [&](Script& s) { s.load(line); });
    serial.race(0, [&](Script& s) { s.store(line, 1).fence(); }, 1, i % 3, [&](Script& s) { s.store(line, 2).fence(); });
    serial.then(2, [&](Script& s) { s.load(line, 1).load(line, 2); });
  }
}

void setup_race_grant() {
  Serial serial;
  for (int i = 0; i < 12; i++) {
    uint64_t line = fresh_line();
    int      core = 1 + i % 3;
    serial.race(0, [&](Script& s) { s.store(line, 3).fence(); }, core, 6 + 6 * i, [&](Script& s) {
      if (core == 3)
        s.store(line, 4);
      else
        s.load(line, 3);
    });
  }
}

void setup_rsp_pair() {
  Serial serial;
  for (int i = 0; i < 6; i++) {
    uint64_t line = fresh_line();
    serial.then(1, [&](Script& s) { s.load(line); })
        .then(2, [&](Script& s) { s.load(line); })
        .then(1, [&](Script& s) { s.flush(line, 1); })
        .then(3, [&](Script& s) { s.load(line); })
        .then(4, [&](Script& s) { s.load(line); })
        .then(4, [&](Script& s) { s.store(line); })
        .then(5, [&](Script& s) { s.load(line); });
  }
}

void setup_set_misses() {
  int      slice = 5;
  int      set   = 17 % TB_SF_SETS;
  std::vector<uint64_t> lines;
  for (int tag = 1; tag <= 11; tag++) lines.push_back(make_line(slice, set, static_cast<uint64_t>(300 + tag)));
  int start = signal_count++;
  on(20).wait(10).signal(start);
  int done_first = 0;
  for (int core = 0; core < 11; core++) {
    Script script = on(core);
    script.await(start).load(lines[core]).store(lines[core], 1);
    if (core == 0) {
      done_first = signal_count++;
      script.signal(done_first);
    }
  }
  Script sweep = on(12);
  sweep.await(start).wait(400);
  for (uint64_t line : lines) sweep.prefetch(line);
  for (uint64_t line : lines) sweep.load(line, 1);
  Script writer = on(13);
  writer.await(done_first).wait(600);
  for (uint64_t line : lines) writer.store(line, 2);
}

// ----------------------------------------------------------------------------
// Recall
// ----------------------------------------------------------------------------
// Core 0 fills every way of the set with dirty lines, so the miss of core 1
// to the last line must recall one of them.
std::vector<uint64_t> full_set(int round) {
  std::vector<uint64_t> lines;
  int slice = round % kSlices;
  int set   = (150 + round) % TB_SF_SETS;
  for (int tag = 1; tag <= kWays + 1; tag++) lines.push_back(make_line(slice, set, static_cast<uint64_t>(700 + tag)));
  return lines;
}

// The same in four chains of four rounds, each chain on three cores of its
// own, so that rounds of different chains run at the same time. Each reader
// reads 52 lines, so that it evicts lines of its earlier rounds.
constexpr int kRecallChains = 4;

void setup_recall_writeback() {
  std::vector<Serial> chains(kRecallChains);
  for (int round = 0; round < 16; round++) {
    std::vector<uint64_t> lines = full_set(round);
    uint64_t incoming = lines.back();
    lines.pop_back();
    Serial& serial = chains[static_cast<size_t>(round % kRecallChains)];
    int     filler = 3 * (round % kRecallChains);
    serial.then(filler, [&](Script& s) {
      for (uint64_t line : lines) s.store(line, 1);
    });
    serial.race(filler + 1, [&](Script& s) { s.store(incoming, 1).fence(); }, filler, round, [&](Script& s) {
      for (uint64_t line : lines) s.flush(line);
    });
    serial.then(filler + 2, [&](Script& s) {
      for (uint64_t line : lines) s.load(line, 1);
      s.load(incoming, 1);
    });
  }
}

void setup_recall_request() {
  Serial serial;
  for (int round = 0; round < 16; round++) {
    std::vector<uint64_t> lines = full_set(round);
    uint64_t incoming = lines.back();
    lines.pop_back();
    serial.then(0, [&](Script& s) {
      for (uint64_t line : lines) s.store(line, 1);
    });
    serial.race(1, [&](Script& s) { s.store(incoming, 1).fence(); }, 4, round, [&](Script& s) {
      for (uint64_t line : lines) s.prefetch(line);
      for (uint64_t line : lines) s.load(line, 1);
    });
    serial.then(2, [&](Script& s) {
      for (uint64_t line : lines) s.load(line, 1);
      s.load(incoming, 1);
    });
  }
}

void configure_recall(Config& config) {
  config.max_cycles  = 100000;
  config.cache_lines = 32;
  config.wb_entries  = 16;
}

// ----------------------------------------------------------------------------
// Litmus tests
// ----------------------------------------------------------------------------
struct LitmusRound {
  uint64_t first;
  uint64_t second;
  uint64_t first_old;
  uint64_t second_old;
};
std::vector<LitmusRound> rounds;
constexpr uint64_t kFlag = 0x5a5a0001;

uint64_t litmus_base() { return env->cycle + 200; }

// First line misses to memory so that its store gets Grant ahead of data
void setup_message_passing(bool warm_flag) {
  rounds.clear();
  uint64_t base = litmus_base();
  for (int i = 0; i < 16; i++) {
    LitmusRound round{fresh_line(), fresh_line(), 0, 0};
    round.first_old  = initial_line(round.first)[0];
    round.second_old = initial_line(round.second)[0];
    rounds.push_back(round);
    uint64_t start = base + 900 * static_cast<uint64_t>(i) + (warm_flag ? 300 : 0);
    if (warm_flag) on(0).until(start - 250).store_value(round.second, 1, 7).fence();
    on(0).until(start).store_value(round.first, 0, kFlag).fence().store_value(round.second, 0, kFlag);
    on(1).until(start + 8 + 12 * static_cast<uint64_t>(i)).load(round.second, 0, 2 * i).load(round.first, 0, 2 * i + 1);
  }
}

void check_message_passing() {
  int seen = 0;
  for (size_t i = 0; i < rounds.size(); i++) {
    bool     found_flag = false, found_data = false;
    uint64_t flag = load_value(1, static_cast<int>(2 * i), found_flag);
    uint64_t data = load_value(1, static_cast<int>(2 * i + 1), found_data);
    if (!found_flag || !found_data) {
      env->fail("litmus round %zu: loads missing", i);
      continue;
    }
    if (flag == kFlag) {
      seen++;
      env->cover("MP flag seen set after the fence");
      if (data != kFlag) env->fail("litmus round %zu: flag seen set but data is old (%016llx)", i, (unsigned long long)data);
    }
  }
  printf("LITMUS rounds %zu, flag observed set in %d\n", rounds.size(), seen);
  if (!seen) env->fail("litmus: the flag was never observed set, so the forbidden outcome was never possible");
}

void setup_store_buffering() {
  rounds.clear();
  uint64_t base = litmus_base();
  for (int i = 0; i < 16; i++) {
    LitmusRound round{fresh_line(), fresh_line(), 0, 0};
    round.first_old  = initial_line(round.first)[0];
    round.second_old = initial_line(round.second)[0];
    rounds.push_back(round);
    uint64_t start = base + 700 * static_cast<uint64_t>(i);
    on(0).until(start).store_value(round.first, 0, kFlag).fence().load(round.second, 0, 2 * i);
    on(1).until(start + static_cast<uint64_t>(i % 4) * 3).store_value(round.second, 0, kFlag).fence().load(round.first, 0, 2 * i + 1);
  }
}

void check_store_buffering() {
  for (size_t i = 0; i < rounds.size(); i++) {
    bool     found_a = false, found_b = false;
    uint64_t second = load_value(0, static_cast<int>(2 * i), found_a);
    uint64_t first  = load_value(1, static_cast<int>(2 * i + 1), found_b);
    if (!found_a || !found_b) {
      env->fail("litmus round %zu: loads missing", i);
      continue;
    }
    if (second == rounds[i].second_old && first == rounds[i].first_old)
      env->fail("litmus round %zu: both threads read the old values after their fences", i);
    else if (second != rounds[i].second_old && first != rounds[i].first_old)
      env->cover("SB both loads saw the other store");
    else
      env->cover("SB one load saw the other store");
  }
  printf("LITMUS store buffering rounds %zu checked\n", rounds.size());
}

// ----------------------------------------------------------------------------
// Performance and reset
// ----------------------------------------------------------------------------
void setup_latency() {
  uint64_t base = litmus_base();
  for (int i = 0; i < 16; i++) {
    uint64_t line = fresh_line();
    uint64_t at   = base + 450 * static_cast<uint64_t>(i);
    if (i % 2)
      on(i % kCores).until(at).store(line).fence();
    else
      on(i % kCores).until(at).load(line);
  }
}

void setup_exhaustion() {
  for (int core = 0; core < kCores; core++) {
    Script script = on(core);
    for (int i = 0; i < 40; i++) {
      uint64_t line = fresh_line_in(0);
      if (i % 5 == 4)
        script.store(line);
      else
        script.prefetch(line);
    }
  }
}

uint64_t reset_probe_line = 0;

void reset_restart() {
  reset_probe_line = fresh_line_in(3);
  on(0).load(reset_probe_line);
  for (int core = 0; core < kCores; core++) generated[core] = env->config.ops / 2;
}

void check_reset() {
  const char* name = "first request after reset";
  int         slice = line_slice(reset_probe_line);
  uint64_t    used  = env->crossbar.first_use[slice];
  uint64_t    credit = env->crossbar.first_credit[slice];
  printf("RESET slice %d first read credit at %llu, first request taken at %llu, initialization %llu cycles\n", slice,
         (unsigned long long)credit, (unsigned long long)used, (unsigned long long)env->stats.init_cycles[slice]);
  if (!used || used != credit + 1) env->fail("%s was not taken in the cycle after the first credit", name);
}

void setup_poison() {
  uint64_t a = fresh_line();
  uint64_t b = fresh_line();
  env->backing.poisoned.insert(a);
  Serial serial;
  serial.then(0, [&](Script& s) { s.load(a).load(b); })
      .then(0, [&](Script& s) { s.store(a, 1).flush(a); })
      .then(1, [&](Script& s) { s.load(a, 1); })
      .then(2, [&](Script& s) { s.store(a, 2); })
      .then(2, [&](Script& s) { s.flush(a); })
      .then(3, [&](Script& s) { s.load(a); });
}

void configure_directed(Config& config) { config.max_cycles = 60000; }

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
std::vector<TestCase> build_tests() {
  std::vector<TestCase> tests;
  auto directed = [&](const char* name, std::function<void()> setup, std::vector<const char*> covers) {
    TestCase test{};
    test.name      = name;
    test.configure = configure_directed;
    test.setup     = setup;
    test.covers    = covers;
    tests.push_back(test);
    return &tests.back();
  };

  directed("smoke", setup_smoke, {"ReadUnique on I or P-R empty", "ReadShared on U"});
  directed("row_rs_i", setup_row_rs_i, {"ReadShared on I or P-R empty"});
  directed("row_rs_u", setup_row_rs_u, {"ReadShared on U"});
  directed("row_rs_o", setup_row_rs_o, {"ReadShared on O, F not R"});
  directed("row_rs_s", setup_row_rs_s, {"ReadShared on S", "Evict R = F in O"});
  directed("row_rs_o_fr", setup_row_rs_o_fr, {"ReadShared on O, F = R"});
  directed("row_ru_i", setup_row_ru_i, {"ReadUnique on I or P-R empty"});
  directed("row_ru_one", setup_row_ru_one, {"ReadUnique with one other holder"});
  directed("row_ru_many", setup_row_ru_many, {"ReadUnique with two or more other holders"});
  directed("row_mu", setup_row_mu, {"MakeUnique R in P, state O", "MakeUnique R in P"});
  directed("row_wb", setup_row_wb, {"WriteBack on U", "WriteBack on O"});
  directed("row_evict", setup_row_evict, {"Evict R in P"});
  directed("race_writeback", setup_race_writeback,
           {"WriteBack stale", "SnpSharedFwd answered from the writeback buffer", "snoop invalidates a writeback buffer entry", "WriteBack on O"});
  directed("race_evict", setup_race_evict, {"Evict R not in P", "snoop crosses an Evict"});
  directed("race_make_unique", setup_race_make_unique, {"MakeUnique served as ReadUnique"});
  directed("race_grant", setup_race_grant, {"request to a line under a permission-only grant"});
  directed("rsp_pair", setup_rsp_pair, {"two responses to one tracker in one transfer"});
  directed("set_misses", setup_set_misses, {"ReadShared on I or P-R empty"});
  directed("poison_read", setup_poison, {"poisoned CompData delivered"});

  TestCase* test = directed("litmus_mp", [] { setup_message_passing(false); }, {});
  test->check    = check_message_passing;
  test           = directed("litmus_zfence", [] { setup_message_passing(true); }, {"request to a line under a permission-only grant"});
  test->check    = check_message_passing;
  test           = directed("litmus_zfence_hold", [] { setup_message_passing(true); }, {});
  test->check    = check_message_passing;
  test           = directed("litmus_sb", setup_store_buffering, {});
  test->check    = check_store_buffering;

  test                  = directed("latency", setup_latency, {"ReadUnique on I or P-R empty"});
  test->latency_verdict = true;
  test->configure       = [](Config& config) {
    config.max_cycles = 60000;
    config.mem_jitter = 0;
  };

  test            = directed("random_private", [] { start_random(false); }, {});
  test->configure = [](Config& config) { config.max_cycles = 400000; };
  test            = directed("random_shared", start_random_make_unique, {"ReadUnique with one other holder", "MakeUnique R in P"});
  test->configure = [](Config& config) { config.max_cycles = 400000; };

  test            = directed("random_recall", [] { start_random_sets(4); },
                             {"SnpRecall", "SnpRecall of an S line", "SnpRecall of an O or U line", "SnpRespData dirty to SnpRecall"});
  test->configure = [](Config& config) {
    config.max_cycles = 400000;
    config.per_set    = 24;
  };
  test            = directed("recall_writeback", setup_recall_writeback,
                             {"SnpRecall", "SnpRecall answered from the writeback buffer", "WriteBack stale", "SnpRespData dirty to SnpRecall"});
  test->configure = configure_recall;
  test            = directed("recall_request", setup_recall_request, {"SnpRecall", "request to a line in recall", "SnpRespData dirty to SnpRecall"});
  test->configure = configure_recall;

  test            = directed("exhaustion", setup_exhaustion, {"RetryAck", "PCrdGrant"});
  test->configure = [](Config& config) {
    config.max_cycles  = 400000;
    config.outstanding = 16;
  };

  test              = directed("reset_mid", [] { start_random(true); }, {});
  test->after_reset = reset_restart;
  test->check       = check_reset;
  test->configure   = [](Config& config) {
    config.max_cycles = 400000;
    if (!config.reset_at) config.reset_at = 2500;
  };

  test              = directed("reset_one_edge", [] { start_random(true); }, {"reset of one clock edge"});
  test->after_reset = reset_restart;
  test->check       = check_reset;
  test->reset_edges = 1;
  test->configure   = [](Config& config) {
    config.max_cycles = 400000;
    if (!config.reset_at) config.reset_at = 2500;
  };

  test              = directed("reset_recall", [] { start_random_sets(4); }, {"SnpRecall"});
  test->after_reset = reset_restart;
  test->check       = check_reset;
  test->configure   = [](Config& config) {
    config.max_cycles = 400000;
    config.per_set    = 24;
    if (!config.reset_at) config.reset_at = 3000;
  };

  add_perf_tests(tests);
  add_error_tests(tests);
  add_io_tests(tests);
  add_recover_tests(tests);
  add_memory_tests(tests);
  add_databuf_tests(tests);
  add_order_tests(tests);
  add_protocol_tests(tests);
  add_refuse_tests(tests);
  add_recall_compare_tests(tests);
  add_mem_protocol_tests(tests);
  add_retry_tests(tests);
  add_env_rule_tests(tests);
  add_completion_tests(tests);
  add_reset_tests(tests);
  add_requester_tests(tests);
  add_late_tests(tests);
  return tests;
}

}  // namespace

const TestCase* find_test(const std::string& name) {
  static std::vector<TestCase> tests = build_tests();
  for (const TestCase& test : tests)
    if (name == test.name) return &test;
  return find_dpath_test(name);
}
