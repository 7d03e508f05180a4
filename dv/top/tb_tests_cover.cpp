// ============================================================================
// tb_tests_cover.cpp
// Directed tests for test plan points
// ============================================================================
#include <cstdio>
#include <memory>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Stray messages to a busy line buffer
// ----------------------------------------------------------------------------
// A load misses to memory, whose reads take 800 cycles here. Its line buffer
// is named by the ARID of its read, so while the read is out the buffer is
// known and busy. A SnpResp naming it is a response its target does not
// expect (code 5), and a WriteData naming it is data for an entry that
// expects none (code 6). Both must be dropped and recorded, and the load must
// still complete with the memory data.
constexpr int      kStraySlice   = 3;
constexpr int      kStrayCore    = 9;
constexpr int      kStrayUnit    = 8;
constexpr int      kStrayDatUnit = 9;
constexpr uint64_t kStrayTag     = 9100;

uint64_t stray_line() { return make_line(kStraySlice, 77 % TB_SF_SETS, kStrayTag); }

int buffer_htid = -1;

void watch_read() {
  Vcvh_top* top = env->top;
  if (buffer_htid >= 0 || env->in_reset) return;
  if (PORT_GET(m_axi_arvalid, kStraySlice, 1) && (PORT_GET(m_axi_araddr, kStraySlice, 48) >> 6) == stray_line())
    buffer_htid = kHtidBuffer << kHtidIndexBits | static_cast<int>(PORT_GET(m_axi_arid, kStraySlice, 7));
}

void expect_record(int code, int unit, const char* name) {
  steps.wait(120);
  steps.read(rec_info(kStraySlice, kErrProto), [=](uint32_t data, bool, int) {
    int got_unit = static_cast<int>(data >> 2 & 15);
    int syndrome = static_cast<int>(data >> 6 & 255);
    printf("STRAY %-28s REC_INFO %08x unit %d syndrome %d\n", name, data, got_unit, syndrome);
    if (!(data & 1) || got_unit != unit || syndrome != code)
      env->fail("%s: PROTO record %08x, expected valid, unit %d, syndrome %d", name, data, unit, code);
  });
  steps.write(rec_info(kStraySlice, kErrProto), 1);
}

void setup_stray_buffer() {
  buffer_htid = -1;
  steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization");
  int go   = program_signal();
  int done = run_after(0, go, {load(stray_line(), 3)});
  steps.call([=] { env->signals.insert(go); });
  steps.until([] { return buffer_htid >= 0; }, 2000, "the memory read of the load");

  steps.call([] {
    InResponse response;
    response.opcode = kSnpResp;
    response.htid   = buffer_htid;
    response.source = kStrayCore;
    response.stray  = true;
    env->crossbar.send_response(kStrayCore, kStraySlice, response);
  });
  expect_record(5, kStrayUnit, "SnpResp to a busy line buffer");

  steps.call([] {
    InData data;
    data.opcode = kWriteData;
    data.htid   = buffer_htid;
    data.source = kStrayCore;
    data.line   = stray_line();
    data.stray  = true;
    env->crossbar.send_data(kStrayCore, kStraySlice, data);
  });
  expect_record(6, kStrayDatUnit, "WriteData to a busy line buffer");

  steps.then(signalled(done));
  steps.expect(err_count(kStraySlice, kErrProto), 0xffffffffu, 2, "PROTO count after two stray messages");

  // Credits returned: traffic of the slice keeps going
  int after = run_after(kStrayCore, done, {store(stray_line(), 1, 0x5717a9), fence(), load(stray_line(), 1)});
  steps.then(signalled(after));
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_cover_tests(std::vector<TestCase>& tests) {
  TestCase stray{};
  stray.name      = "proto_stray_buffer";
  stray.configure = [](Config& config) {
    config.max_cycles  = 100000;
    config.watchdog    = 30000;
    config.mem_latency = 800;
  };
  stray.setup = [] {
    steps.clear();
    setup_stray_buffer();
    hold_until_steps_done(31);
  };
  stray.each_cycle = [] {
    watch_read();
    steps.run();
  };
  stray.covers = {"PROTO code 5 recorded", "PROTO code 6 recorded"};
  tests.push_back(stray);
}
