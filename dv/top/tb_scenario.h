// ============================================================================
// tb_scenario.h
// Programs and scenario frames shared by directed tests
// ============================================================================
#pragma once

#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
struct Limits {
  uint64_t max_cycles = 100000;
  uint64_t watchdog   = 20000;

  void apply(Config& config) const {
    config.max_cycles = max_cycles;
    config.watchdog   = watchdog;
  }
};

enum class HookOrder { kAfterSteps, kBeforeSteps };

// Steps run each cycle, and core 31 holds the end of the test until they are
// done. The extra configure runs after the limits, and the cycle hook runs on
// the side of the steps that the order names.
inline TestCase scenario_frame(const char* name, std::function<void()> setup, std::vector<const char*> covers = {},
                               Limits limits = {}, std::function<void(Config&)> configure = nullptr,
                               std::function<void()> each_cycle = nullptr, HookOrder order = HookOrder::kAfterSteps) {
  TestCase test{};
  test.name      = name;
  test.configure = [limits, configure](Config& config) {
    limits.apply(config);
    if (configure) configure(config);
  };
  test.setup = [setup] {
    steps.clear();
    setup();
    hold_until_steps_done(31);
  };
  if (!each_cycle) test.each_cycle = [] { steps.run(); };
  else if (order == HookOrder::kBeforeSteps)
    test.each_cycle = [each_cycle] {
      each_cycle();
      steps.run();
    };
  else
    test.each_cycle = [each_cycle] {
      steps.run();
      each_cycle();
    };
  test.covers = covers;
  return test;
}

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------
// Reads INJ_CTRL until the block has cleared ARM
inline void wait_injected(const char* what, uint64_t timeout = 20000) {
  auto state = std::make_shared<int>(0);
  auto asked = std::make_shared<uint64_t>(0);
  steps.until(
      [=] {
        if (*state == 2) return true;
        if (*state == 0 && env->cycle > *asked + 8) {
          *state = 1;
          *asked = env->cycle;
          apb.read(kRegInjCtrl, [=](uint32_t data, bool, int) { *state = (data & 1) ? 0 : 2; });
        }
        return false;
      },
      timeout, what);
}

// Load checks of the memory-hold and recovery-poll groups, where a missing or
// wrong load fails the test
namespace load_checks {

inline bool loaded(int core, int tag, uint64_t& value) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) {
      value = result.value;
      return true;
    }
  return false;
}

inline void expect_load(int core, int tag, uint64_t want, const char* what) {
  steps.call([=] {
    uint64_t value = 0;
    if (!loaded(core, tag, value)) env->fail("%s: core %d has no load tagged %d", what, core, tag);
    else if (value != want)
      env->fail("%s: core %d read %016llx, expected %016llx", what, core, (unsigned long long)value, (unsigned long long)want);
  });
}

}  // namespace load_checks

// Each group keeps the value stamps and limits its scenarios were written
// with, because a change to either changes the traffic a scenario drives. A
// scenario file reopens the group's namespace ahead of its own anonymous
// namespace, since a name there (kCompData of the data-buffer tests) would
// clash with the global one a moved scenario uses.

// Memory holds, write checks and a cycle hook
namespace memory_hold {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x90) << 48) | (stamp++ * 0x100000001ull); }

inline Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
inline Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }

inline int start_signal() {
  int go = program_signal();
  steps.call([go] { env->signals.insert(go); });
  return go;
}

inline void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

using load_checks::expect_load;
using load_checks::loaded;

inline void expect_slice_count(int slice, int error, int want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-14s slice %d %u, expected %d\n", name, slice, data, want);
    if (failed || static_cast<int>(data) != want) env->fail("%s count of slice %d is %u, expected %d", name, slice, data, want);
  });
}

inline void expect_flt_used(int slice, int want, const char* what) {
  steps.expect(slice_reg(slice, kRegSliceStatus), 0xf0, static_cast<uint32_t>(want) << 4, what);
}

inline uint32_t inject(int target, int slice) { return 1u | static_cast<uint32_t>(target) << 1 | (1u << slice) << 8; }

inline void hold_memory(int slice, bool aw, bool w) {
  env->memory[slice].aw_held = aw;
  env->memory[slice].w_held  = w;
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
constexpr Limits kLimits{300000, 30000};

inline std::function<void()> cycle_hook;

inline void common_configure(Config& config) { kLimits.apply(config); }

inline TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  auto reset_hook = [setup] {
    cycle_hook = nullptr;
    setup();
  };
  auto run_hook = [] {
    if (cycle_hook) cycle_hook();
  };
  return scenario_frame(name, reset_hook, covers, kLimits, nullptr, run_hook, HookOrder::kBeforeSteps);
}

}  // namespace memory_hold

// Each-cycle samplers and slice totals
namespace cycle_sample {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x90) << 48) | (stamp++ * 0x100000001ull); }

inline Operation load_ahead(uint64_t line) { return make_op(Operation::LoadAhead, line); }
inline Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
inline Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }

inline void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

inline void expect_total(int error, std::function<int()> expected, const char* name) {
  auto sum = std::make_shared<uint32_t>(0);
  for (int slice = 0; slice < kSlices; slice++)
    steps.read(err_count(slice, error), [=](uint32_t data, bool, int) {
      *sum += data;
      if (slice != kSlices - 1) return;
      int want = expected();
      printf("COUNT %-14s %u, expected %d\n", name, *sum, want);
      if (static_cast<int>(*sum) != want) env->fail("%s count %u, expected %d", name, *sum, want);
    });
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
inline TestCase scenario(const char* name, std::function<void()> setup, std::function<void()> each_cycle, std::vector<const char*> covers) {
  return scenario_frame(name, setup, covers, {400000, 30000}, nullptr, each_cycle);
}

}  // namespace cycle_sample

// Port log of one watched slice
namespace port_log {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xb0) << 48) | (stamp++ * 0x100000001ull); }

inline Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
inline Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

inline void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

// ----------------------------------------------------------------------------
// Port log of the watched slice
// ----------------------------------------------------------------------------
enum Kind { kReqIn, kSnpOut, kRspIn, kRspOut, kDatOut };

struct Event {
  uint64_t cycle;
  Kind     kind;
  int      opcode;
  uint64_t line;
  int      core;
  int      txn;
  int      htid;
  int      other;
};

inline int                   watched = -1;
inline std::vector<Event>    events;
inline std::function<void()> on_event;

inline void record(const Event& event) {
  events.push_back(event);
  if (on_event) on_event();
}

inline void watch_ports() {
  if (env->in_reset || watched < 0) return;
  Vcvh_top* top   = env->top;
  const int slice = watched;
  uint64_t  now   = env->cycle;
  if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
    record({now, kReqIn, static_cast<int>(PORT_GET(s_req_opcode, slice, 4)), PORT_GET(s_req_addr, slice, 48) >> 6,
            static_cast<int>(PORT_GET(s_req_src, slice, 5)), static_cast<int>(PORT_GET(s_req_txn, slice, 8)), -1, 0});
  if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1))
    record({now, kSnpOut, static_cast<int>(PORT_GET(m_snp_opcode, slice, 3)), PORT_GET(m_snp_addr, slice, 48) >> 6,
            static_cast<int>(PORT_GET(m_snp_fwd_core, slice, 5)), static_cast<int>(PORT_GET(m_snp_fwd_txn, slice, 8)),
            static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits)), static_cast<int>(PORT_GET(m_snp_targets, slice, 32))});
  if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
    for (int slot = 0; slot < 2; slot++) {
      int lane = slice * 2 + slot;
      if (!get_field(top->s_rsp_slot_valid, lane, 1)) continue;
      record({now, kRspIn, static_cast<int>(get_field(top->s_rsp_opcode, lane * 2, 2)), 0,
              static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5)), -1,
              static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits)), 0});
    }
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1))
    record({now, kRspOut, static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3)), 0, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)),
            static_cast<int>(PORT_GET(m_rsp_txn, slice, 8)), static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits)), 0});
  if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
    record({now, kDatOut, static_cast<int>(PORT_GET(m_dat_opcode, slice, 1)), 0, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)),
            static_cast<int>(PORT_GET(m_dat_txn, slice, 8)), static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits)), 0});
}

inline void start_watch(int slice) {
  watched = slice;
  events.clear();
  on_event         = nullptr;
  env->sample_hook = watch_ports;
}

// First event from a cycle on that matches
inline const Event* find(uint64_t from, std::function<bool(const Event&)> match) {
  for (const Event& event : events)
    if (event.cycle >= from && match(event)) return &event;
  return nullptr;
}

inline uint64_t at(const Event* event) { return event ? event->cycle : 0; }


// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
inline TestCase scenario(const char* name, std::function<void()> setup, std::function<void()> each_cycle, Limits limits,
                         std::function<void(Config&)> configure, std::vector<const char*> covers) {
  return scenario_frame(name, setup, covers, limits, configure, each_cycle);
}

}  // namespace port_log

// Port handshakes and the RECOVERING poll
namespace recovery_poll {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x70) << 48) | (stamp++ * 0x100000001ull); }

inline Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }
inline Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

// Flush mode 2 drops a clean copy without a message
inline Operation drop(uint64_t line) { return make_op(Operation::Flush, line, 0, 2); }

inline void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

using load_checks::expect_load;
using load_checks::loaded;

// A wrong count does not stop the scenario, so every count is reported
inline void expect_slice_count(int slice, int error, int want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-14s slice %d %u, expected %d\n", name, slice, data, want);
    if (failed || static_cast<int>(data) != want) env->flag("%s count of slice %d is %u, expected %d", name, slice, data, want);
  });
}

inline uint32_t inject(int target, bool double_bit, int slice) {
  return 1u | static_cast<uint32_t>(target) << 1 | (double_bit ? 1u << 3 : 0u) | (1u << slice) << 8;
}

// ----------------------------------------------------------------------------
// Handshakes seen on the ports
// ----------------------------------------------------------------------------
enum EventKind { kReqIn, kRspIn, kSnpOut, kRspOut, kDatOut, kArOut };

struct Event {
  uint64_t  cycle;
  EventKind kind;
  int       slice;
  int       core;
  int       opcode;
  uint32_t  targets;
  int       htid = -1;
  uint64_t  line = 0;
};

inline std::vector<Event> events;

inline void record_ports() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1))
      events.push_back({env->cycle, kReqIn, slice, static_cast<int>(PORT_GET(s_req_src, slice, 5)), static_cast<int>(PORT_GET(s_req_opcode, slice, 4)), 0});
    if (PORT_GET(s_rsp_valid, slice, 1) && PORT_GET(s_rsp_ready, slice, 1))
      for (int slot = 0; slot < 2; slot++) {
        if (!get_field(top->s_rsp_slot_valid, slice * 2 + slot, 1)) continue;
        int source = static_cast<int>(get_field(top->s_rsp_src, (slice * 2 + slot) * 5, 5));
        int opcode = static_cast<int>(get_field(top->s_rsp_opcode, (slice * 2 + slot) * 2, 2));
        int htid   = static_cast<int>(get_field(top->s_rsp_htid, (slice * 2 + slot) * kHtidBits, kHtidBits));
        events.push_back({env->cycle, kRspIn, slice, source, opcode, 0, htid});
      }
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1))
      events.push_back({env->cycle, kSnpOut, slice, -1, static_cast<int>(PORT_GET(m_snp_opcode, slice, 3)),
                        static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32)), static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits)),
                        PORT_GET(m_snp_addr, slice, 48) >> 6});
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1))
      events.push_back({env->cycle, kArOut, slice, -1, -1, 0, -1, PORT_GET(m_axi_araddr, slice, 48) >> 6});
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1))
      events.push_back({env->cycle, kRspOut, slice, static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)), static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3)), 0});
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && !PORT_GET(m_dat_beat, slice, 1))
      events.push_back({env->cycle, kDatOut, slice, static_cast<int>(PORT_GET(m_dat_tgt, slice, 5)), static_cast<int>(PORT_GET(m_dat_opcode, slice, 1)), 0});
  }
}

// First matching handshake, 0 when there is none; a core or opcode of -1 matches any
inline uint64_t first(EventKind kind, int slice, int core, int opcode) {
  for (const Event& event : events)
    if (event.kind == kind && event.slice == slice && (core < 0 || event.core == core) && (opcode < 0 || event.opcode == opcode)) return event.cycle;
  return 0;
}

// ----------------------------------------------------------------------------
// SLICE_STATUS.RECOVERING, polled while a test waits for a recovery
// ----------------------------------------------------------------------------
struct Poll {
  int      slice       = 0;
  bool     active      = false;
  bool     busy        = false;
  uint64_t rose        = 0;
  uint64_t fell        = 0;
  uint64_t fell_issued = 0;
};

inline std::shared_ptr<Poll> poll;

inline void poll_status() {
  if (!poll || !poll->active || poll->busy) return;
  poll->busy = true;
  std::shared_ptr<Poll> current = poll;
  uint64_t              issued  = env->cycle;
  apb.read(slice_reg(current->slice, kRegSliceStatus), [current, issued](uint32_t data, bool, int) {
    current->busy   = false;
    bool recovering = data >> 1 & 1;
    if (recovering && !current->rose) current->rose = env->cycle;
    if (!recovering && current->rose && !current->fell) {
      current->fell        = env->cycle;
      current->fell_issued = issued;
      current->active      = false;
    }
  });
}

inline void start_poll(int slice) {
  steps.call([slice] {
    poll         = std::make_shared<Poll>();
    poll->slice  = slice;
    poll->active = true;
  });
}

// The bound of the specification's set-recovery target
constexpr uint64_t kRecoveryBound = 2000;

inline void check_set_record(int slice, int set) {
  steps.read(rec_addr_lo(slice, kErrSfUncorr), [=](uint32_t data, bool, int) {
    uint32_t named = (data >> 3) & (TB_SF_SETS - 1);
    if (named != static_cast<uint32_t>(set)) env->fail("SF_UNCORR record of slice %d names set %u, expected %d", slice, named, set);
  });
}

// ----------------------------------------------------------------------------
// Scenario frame
// ----------------------------------------------------------------------------
constexpr Limits kLimits{200000, 30000};

inline void common_configure(Config& config) { kLimits.apply(config); }

inline TestCase scenario(const char* name, std::function<void()> setup, std::vector<const char*> covers = {}) {
  auto start_log = [setup] {
    events.clear();
    poll.reset();
    env->sample_hook = record_ports;
    setup();
  };
  return scenario_frame(name, start_log, covers, kLimits, nullptr, poll_status);
}

}  // namespace recovery_poll

// Operations and the one-completion check
namespace single_completion {

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0x70) << 48) | (stamp++ * 0x10003ull); }

inline Operation prefetch(uint64_t line) { return make_op(Operation::LoadAhead, line); }
inline Operation pause(int cycles) { return make_op(Operation::Wait, 0, 0, 0, cycles); }
inline Operation until(uint64_t cycle) { return make_op(Operation::WaitUntil, 0, 0, cycle); }

inline Operation atomic(uint64_t line, int atop, int atsize, int offset, uint64_t operand, int tag) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand, 0, tag);
  operation.atop      = atop;
  operation.atsize    = atsize;
  operation.offset    = offset;
  return operation;
}

inline uint64_t total(const uint64_t (&counts)[kSlices]) {
  uint64_t sum = 0;
  for (uint64_t count : counts) sum += count;
  return sum;
}

// Every request the home accepted without RetryAck has exactly one completion
inline void check_one_completion_each() {
  uint64_t accepted = total(env->stats.accepted);
  uint64_t retried  = total(env->stats.retried);
  printf("COMPLETION %llu requests taken, %llu answered with RetryAck, %llu completions\n", (unsigned long long)accepted,
         (unsigned long long)retried, (unsigned long long)env->stats.completions);
  if (env->stats.completions != accepted - retried)
    env->fail("%llu completions for %llu accepted requests", (unsigned long long)env->stats.completions,
              (unsigned long long)(accepted - retried));
}

}  // namespace single_completion

// Frame that takes its configuration first
namespace configure_first {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
inline uint64_t stamp = 1;
inline uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xd0) << 48) | (stamp++ * 0x10000101ull); }

inline Operation load_ahead(uint64_t line) { return make_op(Operation::LoadAhead, line); }

inline void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

inline int start_signal() {
  int id = program_signal();
  steps.call([id] { env->signals.insert(id); });
  return id;
}

inline const LoadResult* find_load(int core, int tag) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) return &result;
  return nullptr;
}

inline void expect_load(int core, int tag, uint64_t want, const char* what) {
  const LoadResult* result = find_load(core, tag);
  if (!result)
    env->fail("%s: core %d has no load tagged %d", what, core, tag);
  else if (result->value != want)
    env->fail("%s: core %d read %016llx, expected %016llx", what, core, (unsigned long long)result->value, (unsigned long long)want);
}

// A wrong count is reported and the scenario goes on
inline void expect_slice_count(int slice, int error, uint32_t want, const char* name) {
  steps.read(err_count(slice, error), [=](uint32_t data, bool failed, int) {
    printf("COUNT %-10s slice %d %u, expected %u\n", name, slice, data, want);
    if (failed || data != want) env->flag("%s count of slice %d is %u, expected %u", name, slice, data, want);
  });
}

inline TestCase scenario(const char* name, std::function<void(Config&)> configure, std::function<void()> setup,
                         std::vector<const char*> covers) {
  return scenario_frame(name, setup, covers, {}, configure);
}

}  // namespace configure_first
