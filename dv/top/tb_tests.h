// ============================================================================
// tb_tests.h
// Top-level test scenarios
// ============================================================================
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb.h"

struct TestCase {
  const char*                  name;
  std::function<void(Config&)> configure;
  std::function<void()>        setup;
  std::function<void()>        after_reset;
  std::function<void()>        each_cycle;
  std::function<void()>        check;
  std::vector<const char*>     covers;
  bool                         latency_verdict = false;
  bool                         throughput      = false;
  int                          reset_edges     = 0;
};

const TestCase* find_test(const std::string& name);
void request_reset();
void add_perf_tests(std::vector<TestCase>& tests);
void add_recover_tests(std::vector<TestCase>& tests);
void recovery_log_clear();
void upset_sf_entry(int slice, int set, int way);
void upset_sf_bit(int slice, int set, int way);
int recovery_releases(int slice);
void recovery_note_injection(int slice, int set);
uint64_t recovery_check(int slice, size_t want);
std::vector<std::pair<int, uint64_t>> recovery_sweeps(int slice);
uint64_t recovery_first_request(int slice, int set, uint64_t after);
void add_order_tests(std::vector<TestCase>& tests);
void add_memory_tests(std::vector<TestCase>& tests);
void add_protocol_tests(std::vector<TestCase>& tests);
void add_databuf_tests(std::vector<TestCase>& tests);
void add_refuse_tests(std::vector<TestCase>& tests);
void add_recall_compare_tests(std::vector<TestCase>& tests);
void add_mem_protocol_tests(std::vector<TestCase>& tests);
void add_retry_tests(std::vector<TestCase>& tests);
void add_env_rule_tests(std::vector<TestCase>& tests);
void add_completion_tests(std::vector<TestCase>& tests);
void add_reset_tests(std::vector<TestCase>& tests);
void add_requester_tests(std::vector<TestCase>& tests);
void add_late_tests(std::vector<TestCase>& tests);
const TestCase* find_dpath_test(const std::string& name);

// Memory model stimulus. BRESP is held for the victim entries set in the
// mask. A stray R beat waits until no read of its ID is open.
void     memory_hold_bresp(int slice, uint64_t entries);
int      memory_writes_open(int slice, uint64_t entries);
bool     memory_read_open(int slice, int id);
void     memory_send_stray(int slice, int id, int resp, bool last, uint64_t pattern);
int      memory_strays_taken(int slice);
uint64_t memory_stray_at(int slice);
