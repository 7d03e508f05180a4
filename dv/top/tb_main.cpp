// ============================================================================
// tb_main.cpp
// Top-level testbench clock loop, checks and figures
// ============================================================================
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vcvh_top.h"
#include "tb.h"
#include "tb_ports.h"
#include "tb_tests.h"
#include "verilated.h"
#ifdef TB_COVERAGE
#include "verilated_cov.h"
#endif

Environment* env = nullptr;

// Set by +cvh_env_only, which the env rule tests add for their own runs
static bool env_only = false;

// ----------------------------------------------------------------------------
// Names and addresses
// ----------------------------------------------------------------------------
const char* request_name(int opcode) {
  static const char* names[] = {"ReadShared", "ReadUnique", "MakeUnique", "WriteBack", "Evict", "Atomic"};
  return opcode >= 0 && opcode < 6 ? names[opcode] : "Request?";
}

const char* snoop_name(int opcode) {
  static const char* names[] = {"SnpSharedFwd", "SnpUniqueFwd", "SnpInvalidate", "SnpUnique", "SnpCopy", "SnpRecall", "SnpInvalidateSet"};
  return opcode >= 0 && opcode < 7 ? names[opcode] : "Snoop?";
}

const char* out_response_name(int opcode) {
  static const char* names[] = {"Grant", "CompUpgrade", "Comp", "WriteDataGo", "RetryAck", "PCrdGrant"};
  return opcode >= 0 && opcode < 6 ? names[opcode] : "Response?";
}

int request_class(int opcode) {
  if (opcode == kAtomic) return kClassAtomic;
  return opcode == kWriteBack || opcode == kEvict ? kClassWrEvict : kClassRead;
}

static int set_bits() {
  int bits = 0;
  while ((1 << bits) < TB_SF_SETS) bits++;
  return bits;
}

static uint64_t fold(uint64_t line) {
  uint64_t upper  = line >> 3;
  uint64_t result = 0;
  for (int group = 0; group < 13; group++) result ^= (upper >> (3 * group)) & 7;
  return result;
}

int line_slice(uint64_t line) { return static_cast<int>((line & 7) ^ fold(line)); }
int line_set(uint64_t line) { return static_cast<int>((line >> 3) & (TB_SF_SETS - 1)); }

uint64_t make_line(int slice, int set, uint64_t tag) {
  uint64_t line = ((tag << set_bits()) | static_cast<uint64_t>(set)) << 3;
  return line | ((static_cast<uint64_t>(slice) ^ fold(line)) & 7);
}

LineData initial_line(uint64_t line) {
  LineData data;
  for (int word = 0; word < kWords; word++) {
    uint64_t value = line * 8 + static_cast<uint64_t>(word) + 0x9e3779b97f4a7c15ull;
    value          = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
    value          = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
    data[word]     = value ^ (value >> 31);
  }
  return data;
}

int lowest_core(uint32_t mask) { return mask ? __builtin_ctz(mask) : -1; }
int popcount(uint32_t mask) { return __builtin_popcount(mask); }

// ----------------------------------------------------------------------------
// Reporting
// ----------------------------------------------------------------------------
void Environment::fail(const char* format, ...) {
  va_list args;

  // In an env rule test the run goes on, so that a broken driving unit
  // reaches its rule, and the error is counted at the end
  if (env_only) {
    if (++soft_errors > 10) return;
    va_start(args, format);
    printf("ERROR cycle %llu: ", (unsigned long long)cycle);
    vprintf(format, args);
    printf(" (run goes on)\n");
    va_end(args);
    return;
  }

  errors++;
  if (errors > 10) return;
  if (errors == 1) {
    char text[400];
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    first_error = text;
  }
  va_start(args, format);
  printf("ERROR cycle %llu: ", (unsigned long long)cycle);
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

// A rule broken without harm to later checks is reported once and the run goes on
void Environment::flag(const char* format, ...) {
  char    text[400];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (!flagged.insert(text).second) return;
  soft_errors++;
  printf("ERROR cycle %llu: %s (reported once)\n", (unsigned long long)cycle, text);
}

void Environment::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  printf("%8llu  ", (unsigned long long)cycle);
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

// ----------------------------------------------------------------------------
// Reset and initialization rules
// ----------------------------------------------------------------------------
static uint64_t reset_cycles = 0;
static uint64_t ready_rise[kSlices] = {};

// The end of initialization is seen only as the first credit pulse, so an
// inbound ready may rise a few cycles ahead of it. The memory port's readies
// may rise with the inbound readies, not before them.
static void check_quiet_ports(Vcvh_top* top) {
  constexpr uint64_t kReadyLead = 4;
  for (int slice = 0; slice < kSlices; slice++) {
    bool inbound = PORT_GET(s_req_ready, slice, 1) && PORT_GET(s_rsp_ready, slice, 1) && PORT_GET(s_dat_ready, slice, 1);
    if (env->in_reset) ready_rise[slice] = 0;
    if (!env->in_reset && env->crossbar.initialized(slice)) {
      if (!inbound) env->flag("slice %d: an inbound ready fell after initialization", slice);
      uint64_t init_cycle = env->reset_end + env->stats.init_cycles[slice];
      if (ready_rise[slice] && ready_rise[slice] + kReadyLead < init_cycle)
        env->flag("slice %d: inbound ready rose %llu cycles before the first credit", slice, (unsigned long long)(init_cycle - ready_rise[slice]));
      continue;
    }
    if (env->in_reset && reset_cycles < 2) continue;
    if (!env->in_reset && inbound && !ready_rise[slice]) ready_rise[slice] = env->cycle;
    uint64_t ready = (env->in_reset ? (PORT_GET(s_req_ready, slice, 1) | PORT_GET(s_rsp_ready, slice, 1) << 1 | PORT_GET(s_dat_ready, slice, 1) << 2) : 0) |
                     (env->config.strict_reset && !inbound ? (PORT_GET(m_axi_bready, slice, 1) << 3 | PORT_GET(m_axi_rready, slice, 1) << 4) : 0);
    uint64_t valid = PORT_GET(m_snp_valid, slice, 1) | PORT_GET(m_rsp_valid, slice, 1) << 1 | PORT_GET(m_dat_valid, slice, 1) << 2 |
                     PORT_GET(m_axi_awvalid, slice, 1) << 3 | PORT_GET(m_axi_wvalid, slice, 1) << 4 | PORT_GET(m_axi_arvalid, slice, 1) << 5;
    uint64_t credit = PORT_GET(s_req_crd, slice, 3) | PORT_GET(s_rsp_crd, slice, 1) | PORT_GET(s_dat_crd, slice, 1);
    static const char* ready_names[] = {"s_req_ready", "s_rsp_ready", "s_dat_ready", "m_axi_bready", "m_axi_rready"};
    static const char* valid_names[] = {"m_snp_valid", "m_rsp_valid", "m_dat_valid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid"};
    for (int bit = 0; bit < 5; bit++)
      if ((ready >> bit) & 1) env->flag("slice %d: %s high %s", slice, ready_names[bit], env->in_reset ? "in reset" : "before initialization ended");
    for (int bit = 0; bit < 6; bit++)
      if ((valid >> bit) & 1) env->flag("slice %d: %s high %s", slice, valid_names[bit], env->in_reset ? "in reset" : "before initialization ended");
    if (credit && env->in_reset) env->flag("slice %d: credit returned in reset", slice);
  }
}

// ----------------------------------------------------------------------------
// Entry numbers at the build's sizes
// ----------------------------------------------------------------------------
static bool htid_exists(int htid) {
  int index = htid_index(htid);
  switch (htid_class(htid)) {
    case kHtidTracker: return index < TB_TRACKERS;
    case kHtidVictim:  return index < TB_VICTIMS;
    case kHtidBuffer:  return index < TB_LINE_BUFS;
    default:           return false;
  }
}

// Every htid and AXI ID that leaves a slice must name an entry that exists
static void check_entry_numbers(Vcvh_top* top) {
  for (int slice = 0; slice < kSlices; slice++) {
    if (PORT_GET(m_snp_valid, slice, 1)) {
      int htid = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
      if (!htid_exists(htid)) env->fail("slice %d: m_snp htid %d names no entry of this size", slice, htid);
    }
    int rsp_opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
    if (PORT_GET(m_rsp_valid, slice, 1) && (rsp_opcode == kGrant || rsp_opcode == kCompUpgrade || rsp_opcode == kWriteDataGo)) {
      int htid = static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits));
      if (!htid_exists(htid)) env->fail("slice %d: %s htid %d names no entry of this size", slice, out_response_name(rsp_opcode), htid);
    }
    if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_opcode, slice, 1) == kCompData) {
      int htid = static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits));
      if (!htid_exists(htid)) env->fail("slice %d: CompData htid %d names no entry of this size", slice, htid);
    }
    int awid = static_cast<int>(PORT_GET(m_axi_awid, slice, 7));
    if (PORT_GET(m_axi_awvalid, slice, 1) && (awid & 63) >= TB_VICTIMS)
      env->fail("slice %d: AWID %d names victim entry %d of %d", slice, awid, awid & 63, TB_VICTIMS);
    int arid = static_cast<int>(PORT_GET(m_axi_arid, slice, 7));
    if (PORT_GET(m_axi_arvalid, slice, 1) && (arid & 63) >= TB_LINE_BUFS)
      env->fail("slice %d: ARID %d names line buffer %d of %d", slice, arid, arid & 63, TB_LINE_BUFS);
  }
}

static void reset_models() {
  env->crossbar.reset();
  for (int slice = 0; slice < kSlices; slice++) {
    env->memory[slice].slice = slice;
    env->memory[slice].reset();
  }
  for (int core = 0; core < kCores; core++) env->cores[core].reset(core);
  env->reference.reset();
}

// ----------------------------------------------------------------------------
// One clock
// ----------------------------------------------------------------------------
static void clock_once() {
  Vcvh_top* top = env->top;
  top->clk      = 0;
  top->rst_n    = env->in_reset ? 0 : 1;
  if (!env->in_reset) {
    env->crossbar.deliver();
    int first = static_cast<int>(env->cycle % kCores);
    for (int i = 0; i < kCores; i++) env->cores[(first + i) % kCores].step();
  }
  env->crossbar.drive(top);
  for (Memory& memory : env->memory) memory.drive(top);
  for (auto& hook : env->io_drive) hook(top);
  if (env->drive_hook) env->drive_hook();
  top->eval();

  check_quiet_ports(top);
  if (!env->in_reset) {
    check_entry_numbers(top);
    env->crossbar.sample_outputs(top);
    for (Memory& memory : env->memory) memory.sample_outputs(top);
    env->crossbar.sample_inputs(top);
    for (Memory& memory : env->memory) memory.sample_inputs(top);
    for (auto& hook : env->io_sample) hook(top);
    env->reference.sample_occupancy();
  }
  if (env->sample_hook) env->sample_hook();
  top->clk = 1;
  top->eval();
  env->cycle++;
  if (env->in_reset) reset_cycles++;
}

static void hold_reset(int cycles) {
  // Reset cases of the test plan
  if (env->cycle) {
    bool memory_busy = false;
    for (const Memory& memory : env->memory) memory_busy = memory_busy || !memory.idle();
    if (!env->crossbar.all_initialized()) env->cover("reset during initialization");
    if (!env->reference.idle()) env->cover("reset with transactions in flight");
    if (memory_busy) env->cover("reset with memory transfers in flight");
  }
  if (cycles == 1) env->cover("reset of one clock edge");
  env->in_reset = true;
  reset_cycles  = 0;
  reset_models();
  for (int i = 0; i < cycles; i++) clock_once();
  env->in_reset  = false;
  env->reset_end = env->cycle;
  env->progress  = env->cycle;
}

// A scenario may ask for the second reset at a point of its own instead of --reset-at
static bool reset_requested = false;

void request_reset() { reset_requested = true; }

static bool finished() {
  if (env->traffic_on) return false;
  for (const Core& core : env->cores)
    if (!core.program_done() || !core.quiet()) return false;
  if (!env->crossbar.idle() || !env->reference.idle()) return false;
  for (const Memory& memory : env->memory)
    if (!memory.idle()) return false;
  return true;
}

// A core that has just finished an operation refills its program only in its
// next step. Every core is asked here before the run ends, because the run
// could otherwise end in between and leave the refill's request in flight.
static bool refilled() {
  bool added = false;
  for (Core& core : env->cores) added = core.top_up() || added;
  if (added) env->cover("run kept going for a refill");
  return added;
}

static void report_stall() {
  std::string oldest;
  uint64_t    oldest_cycle = ~0ull;
  for (const Core& core : env->cores) {
    uint64_t    issued = 0;
    std::string text   = core.describe_oldest(issued);
    if (!text.empty() && issued < oldest_cycle) {
      oldest_cycle = issued;
      oldest       = text;
    }
  }
  uint64_t    accepted = 0;
  std::string home     = env->reference.describe_oldest(accepted);
  env->fail("no progress for %llu cycles; oldest core transaction: %s; oldest home transaction: %s",
            (unsigned long long)env->config.watchdog, oldest.empty() ? "none" : oldest.c_str(), home.empty() ? "none" : home.c_str());
}

// ----------------------------------------------------------------------------
// Figures
// ----------------------------------------------------------------------------
static void print_figures(bool verdict_latency) {
  Stats& stats = env->stats;
  auto latency = [&](const char* name, const Figure& figure, double target) {
    if (!figure.count) {
      printf("FIGURE %-22s no idle-slice samples in this run%s (make test)\n", name, verdict_latency ? "  MISS" : "");
      return !verdict_latency;
    }
    bool met = figure.peak <= target;
    printf("FIGURE %-22s samples %-6llu mean %6.2f  max %4.0f  target <= %.0f  %s (make test)\n", name,
           (unsigned long long)figure.count, figure.mean(), figure.peak, target, met ? "met" : "MISS");
    return met || !verdict_latency;
  };
  bool ok = latency("permission latency", stats.permission_latency, 8);
  ok      = latency("data latency", stats.data_latency, 6) && ok;
  if (verdict_latency && !ok) env->fail("latency target missed or not measured");

  for (int slice = 0; slice < kSlices; slice++)
    printf("FIGURE slice %d  open requests mean %5.1f max %3.0f  reads in flight mean %5.1f max %3.0f  accepted %llu retried %llu  init %llu cycles\n",
           slice, stats.trackers[slice].mean(), stats.trackers[slice].peak, stats.reads_in_flight[slice].mean(),
           stats.reads_in_flight[slice].peak, (unsigned long long)stats.accepted[slice], (unsigned long long)stats.retried[slice],
           (unsigned long long)stats.init_cycles[slice]);
  for (int slice = 0; slice < kSlices; slice++)
    printf("FIGURE slice %d  crossbar requests waiting mean %6.1f  read credits held mean %4.1f\n", slice, stats.queued[slice].mean(),
           stats.read_credits[slice].mean());
  if (stats.lookups)
    printf("FIGURE snoop-filter hits %.1f %% of %llu lookups\n", 100.0 * stats.sf_hits / stats.lookups, (unsigned long long)stats.lookups);
}

static void print_throughput() {
  Stats& stats  = env->stats;
  double cycles = static_cast<double>(stats.window_end - stats.window_start);
  if (cycles <= 0) {
    env->fail("throughput window never closed");
    return;
  }
  double lowest = 1e9;
  double total  = 0;
  for (int slice = 0; slice < kSlices; slice++) {
    double rate   = stats.window_accepted[slice] / cycles;
    double served = (stats.window_accepted[slice] - stats.window_retried[slice]) / cycles;
    printf("FIGURE slice %d  accepted per cycle %.3f  (without retried %.3f) over %.0f cycles\n", slice, rate, served, cycles);
    if (served < lowest) lowest = served;
    total += served;
  }
  bool met = lowest >= 0.9;
  printf("FIGURE %-22s slowest slice %.3f  mean of eight %.3f  target >= 0.90  %s (make test, test throughput)\n", "requests per cycle",
         lowest, total / kSlices, !kReleaseSizes ? "not judged below the release sizes" : met ? "met" : "MISS");
  if (!met && kReleaseSizes) env->fail("throughput target missed");
}

// ----------------------------------------------------------------------------
// Options
// ----------------------------------------------------------------------------
static void parse(int argc, char** argv, Config& config) {
  for (int i = 1; i < argc; i++) {
    std::string key = argv[i];
    if (key.rfind("+", 0) == 0) continue;
    if (key == "--verbose") {
      config.verbose = true;
      continue;
    }
    if (key == "--strict-reset") {
      config.strict_reset = true;
      continue;
    }
    if (key == "--long") {
      config.long_run = true;
      continue;
    }
    if (i + 1 >= argc) {
      fprintf(stderr, "option %s needs a value\n", key.c_str());
      exit(2);
    }
    const char* value = argv[++i];
    if (key == "--test") config.test = value;
    else if (key == "--seed") config.seed = strtoull(value, nullptr, 0);
    else if (key == "--cycles") config.max_cycles = strtoull(value, nullptr, 0);
    else if (key == "--watchdog") config.watchdog = strtoull(value, nullptr, 0);
    else if (key == "--hop") sscanf(value, "%d:%d", &config.hop_min, &config.hop_max);
    else if (key == "--snp-ready") config.snp_ready = atof(value);
    else if (key == "--rsp-ready") config.rsp_ready = atof(value);
    else if (key == "--dat-ready") config.dat_ready = atof(value);
    else if (key == "--axi-ready") config.axi_ready = atof(value);
    else if (key == "--req-gap") config.req_gap = atof(value);
    else if (key == "--pack") config.pack_rsp = atof(value);
    else if (key == "--mem-latency") config.mem_latency = atoi(value);
    else if (key == "--mem-jitter") config.mem_jitter = atoi(value);
    else if (key == "--write-delay") config.write_delay = atoi(value);
    else if (key == "--hold") config.hold_prob = atof(value);
    else if (key == "--cache") config.cache_lines = atoi(value);
    else if (key == "--outstanding") config.outstanding = atoi(value);
    else if (key == "--sb") config.sb_entries = atoi(value);
    else if (key == "--ops") config.ops = atoi(value);
    else if (key == "--lines") config.lines = atoi(value);
    else if (key == "--per-set") config.per_set = atoi(value);
    else if (key == "--reset-at") config.reset_at = atoi(value);
    else if (key == "--window") config.window = atoi(value);
    else if (key == "--tb-fault") config.tb_fault = atoi(value);
    else if (key == "--snoop-delay") config.snoop_delay = atoi(value);
    else if (key == "--write-latency") config.write_latency = atoi(value);
    else if (key == "--slice-limit") config.slice_limit = atoi(value);
    else if (key == "--resv-first") config.resv_first = atoi(value) != 0;
    else {
      fprintf(stderr, "unknown option %s\n", key.c_str());
      exit(2);
    }
  }
}

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  static Environment environment;
  env = &environment;
  parse(argc, argv, env->config);
  const TestCase* test = find_test(env->config.test);
  if (!test) {
    fprintf(stderr, "unknown test %s\n", env->config.test.c_str());
    return 2;
  }

  // Scenario defaults first, then the options of the test list on top
  if (test->configure) test->configure(env->config);
  parse(argc, argv, env->config);

  // Env rule runs. Verilator 5.052 applies $assertoff to every assertion
  // whatever scope it names, so the other checkers are not switched off.
  // Their failures are printed and counted instead of stopping the run.
  env_only = Verilated::commandArgsPlusMatch("cvh_env_only")[0] != '\0';
  if (env_only) Verilated::threadContextp()->errorLimit(1000000);
  env->random.seed(env->config.seed * 0x2545f4914f6cdd1dull + 7);
  printf("TEST %s seed %llu sf_sets %d trackers %d victims %d reads %d hop %d:%d ready snp %.2f rsp %.2f dat %.2f axi %.2f hold %.2f\n",
         test->name, (unsigned long long)env->config.seed, TB_SF_SETS, TB_TRACKERS, TB_VICTIMS, TB_MEM_READS, env->config.hop_min, env->config.hop_max, env->config.snp_ready,
         env->config.rsp_ready, env->config.dat_ready, env->config.axi_ready, env->config.hold_prob);

  Vcvh_top* top = new Vcvh_top;
  env->top      = top;

  // I/O and register ports idle
  top->s_axi_awvalid = 0;
  top->s_axi_wvalid  = 0;
  top->s_axi_bready  = 1;
  top->s_axi_arvalid = 0;
  top->s_axi_rready  = 1;
  top->s_apb_psel    = 0;
  top->s_apb_penable = 0;
  top->s_apb_pwrite  = 0;
  top->s_apb_paddr   = 0;
  top->s_apb_pwdata  = 0;
  top->s_apb_pstrb   = 0;
  top->s_apb_pprot   = 0;
  hold_reset(test->reset_edges ? test->reset_edges : 8);
  test->setup();

  bool reset_done = false;
  while (env->errors == 0) {
    bool reset_due = env->config.reset_at && env->cycle >= static_cast<uint64_t>(env->config.reset_at);
    if (!reset_done && (reset_due || reset_requested)) {
      reset_done      = true;
      reset_requested = false;
      hold_reset(test->reset_edges ? test->reset_edges : 16);
      if (test->after_reset) test->after_reset();
    }
    clock_once();
    if (test->each_cycle) test->each_cycle();
    if (finished() && (!env->config.reset_at || reset_done) && !refilled()) break;
    if (env->cycle - env->progress > env->config.watchdog) {
      report_stall();
      break;
    }
    if (env->cycle > env->config.max_cycles) {
      env->fail("test did not finish within %llu cycles", (unsigned long long)env->config.max_cycles);
      break;
    }
  }

  if (env->errors == 0) {
    for (int i = 0; i < 20; i++) clock_once();
    env->reference.final_check();
    if (test->check) test->check();
    for (const char* name : test->covers)
      if (!env->coverage[name]) env->fail("scenario not reached: %s", name);
  }
  for (const auto& [name, count] : env->coverage) printf("COVER %-52s %llu\n", name.c_str(), (unsigned long long)count);
  print_figures(test->latency_verdict);
  if (test->throughput && env->stats.window_end) print_throughput();
  printf("CYCLES %llu  completions %llu\n", (unsigned long long)env->cycle, (unsigned long long)env->stats.completions);
  // A seeded testbench fault must be caught by the reference model
  if (env->config.tb_fault) {
    bool caught = env->first_error.rfind("reference:", 0) == 0;
    printf("SELFCHECK seeded memory fault %s\n", caught ? "caught by the reference model" : "NOT caught");
    env->errors      = caught ? 0 : 1;
    env->soft_errors = 0;
  }
  int errors = env->errors + env->soft_errors;
  if (env_only) {
    int assertions = Verilated::threadContextp()->errorCount();
    printf("ENV-ONLY %d assertion failures, %d testbench errors\n", assertions, env->soft_errors);
    errors += assertions;
  }
  printf("RESULT %s %s seed %llu (%d errors)\n", errors ? "FAIL" : "PASS", test->name, (unsigned long long)env->config.seed, errors);
  top->final();
#ifdef TB_COVERAGE
  // One data file a run, TB_COVERAGE_FILE as the runner names it, or by
  // scenario and seed in the folder TB_COVERAGE_DIR
  const char* file   = getenv("TB_COVERAGE_FILE");
  const char* folder = getenv("TB_COVERAGE_DIR");
  std::string path   = file ? std::string(file)
                            : std::string(folder ? folder : ".") + "/" + test->name + "_" + std::to_string(env->config.seed) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
#endif
  delete top;
  return errors ? 1 : 0;
}
