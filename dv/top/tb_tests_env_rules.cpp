// ============================================================================
// tb_tests_env_rules.cpp
// Traffic for the unit input rules of driving units
// ============================================================================
#include <cstdio>

#include "Vcvh_top.h"
#include "tb_ports.h"
#include "tb_tests.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Port traffic
// ----------------------------------------------------------------------------
struct Traffic {
  uint64_t snoops    = 0;
  uint64_t reads     = 0;
  uint64_t grants    = 0;
  uint64_t upgrades  = 0;
  uint64_t write_gos = 0;
  uint64_t comp_data = 0;
};

Traffic traffic;

// Handshakes are taken before the rising edge, while the readies driven for
// this cycle still hold
void count_traffic() {
  Vcvh_top* top = env->top;
  if (env->in_reset) return;
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1)) traffic.snoops++;
    if (PORT_GET(m_axi_arvalid, slice, 1) && PORT_GET(m_axi_arready, slice, 1)) traffic.reads++;
    if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1)) {
      int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
      if (opcode == kGrant) traffic.grants++;
      if (opcode == kCompUpgrade) traffic.upgrades++;
      if (opcode == kWriteDataGo) traffic.write_gos++;
    }
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && PORT_GET(m_dat_opcode, slice, 1) == kCompData)
      traffic.comp_data++;
  }
}

void check_traffic(const Traffic& least) {
  printf("ENV traffic snoops %llu reads %llu Grant %llu CompUpgrade %llu WriteDataGo %llu CompData beats %llu\n",
         (unsigned long long)traffic.snoops, (unsigned long long)traffic.reads, (unsigned long long)traffic.grants,
         (unsigned long long)traffic.upgrades, (unsigned long long)traffic.write_gos, (unsigned long long)traffic.comp_data);
  auto expect = [](const char* name, uint64_t seen, uint64_t want) {
    if (seen < want) env->fail("%s: %llu seen at the ports, at least %llu needed", name, (unsigned long long)seen, (unsigned long long)want);
  };
  expect("snoops", traffic.snoops, least.snoops);
  expect("memory reads", traffic.reads, least.reads);
  expect("Grant", traffic.grants, least.grants);
  expect("CompUpgrade", traffic.upgrades, least.upgrades);
  expect("WriteDataGo", traffic.write_gos, least.write_gos);
  expect("CompData beats", traffic.comp_data, least.comp_data);
}

// ----------------------------------------------------------------------------
// Tests built on existing scenarios
// ----------------------------------------------------------------------------
// The scenario runs as before. The plusarg is added from the configure step,
// which runs before tb_main.cpp reads it.
void add_env_only() {
  static const char* argument[] = {"+cvh_env_only"};
  Verilated::commandArgsAdd(1, argument);
}

void derive(std::vector<TestCase>& tests, const char* name, const char* base, const std::function<void(Config&)>& adjust,
            const Traffic& least) {
  const TestCase* found = nullptr;
  for (const TestCase& test : tests)
    if (std::string(test.name) == base) found = &test;
  if (!found) {
    fprintf(stderr, "%s: scenario %s is not registered\n", name, base);
    return;
  }

  TestCase test  = *found;
  auto configure = found->configure;
  auto setup     = found->setup;
  auto check     = found->check;
  test.name      = name;
  test.configure = [configure, adjust](Config& config) {
    if (configure) configure(config);
    adjust(config);
    add_env_only();
  };
  test.setup = [setup] {
    traffic = Traffic{};
    setup();
    auto sample      = env->sample_hook;
    env->sample_hook = [sample] {
      count_traffic();
      if (sample) sample();
    };
  };
  test.check = [check, least] {
    if (check) check();
    check_traffic(least);
  };
  tests.push_back(test);
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_env_rule_tests(std::vector<TestCase>& tests) {
  Traffic random_least;
  random_least.snoops    = 20;
  random_least.reads     = 20;
  random_least.grants    = 1;
  random_least.upgrades  = 1;
  random_least.write_gos = 1;
  random_least.comp_data = 20;
  derive(tests, "env_random", "random_shared", [](Config& config) {
    config.ops       = 150;
    config.lines     = 48;
    config.snp_ready = 0.5;
    config.rsp_ready = 0.5;
    config.dat_ready = 0.5;
    config.axi_ready = 0.6;
    config.req_gap   = 0.2;
  }, random_least);

  Traffic burst_least;
  burst_least.reads = 100;
  derive(tests, "env_burst", "exhaustion", [](Config&) {}, burst_least);

  Traffic recall_least;
  recall_least.snoops = 2;
  recall_least.reads  = 1;
  derive(tests, "env_recall", "recall_request", [](Config&) {}, recall_least);
  derive(tests, "env_recall_random", "random_recall", [](Config& config) { config.ops = 150; }, recall_least);

  Traffic recover_least;
  recover_least.snoops = 10;
  recover_least.reads  = 10;
  derive(tests, "env_recover", "recover_random", [](Config& config) {
    config.ops     = 150;
    config.hop_min = 4;
    config.hop_max = 4;
  }, recover_least);
  Traffic two_sets_least;
  two_sets_least.snoops = 2;
  two_sets_least.reads  = 10;
  derive(tests, "env_recover_two", "recover_two_sets", [](Config& config) {
    config.hop_min = 4;
    config.hop_max = 4;
  }, two_sets_least);
}
