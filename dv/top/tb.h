// ============================================================================
// tb.h
// Top-level testbench models and shared types
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <queue>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

class Vcvh_top;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kCores         = 32;
constexpr int kSlices        = 8;
constexpr int kWords         = 8;
constexpr int kWays          = 12;
constexpr int kClasses       = 3;
constexpr int kRspCredits    = 4;
constexpr int kDatCredits    = 4;
constexpr int kReqCredits[kClasses] = {8, 4, 2};

// Home transaction IDs. kHtidBits is the width of every htid port field and
// must follow CVH_HTID_W; the class sits above the six index bits.
constexpr int kHtidBits      = 8;
constexpr int kHtidIndexBits = 6;
constexpr int kHtidTracker   = 0;
constexpr int kHtidVictim    = 1;
constexpr int kHtidBuffer    = 2;
constexpr int kHtidUnused    = 3;
inline int htid_class(int htid) { return htid >> kHtidIndexBits; }
inline int htid_index(int htid) { return htid & ((1 << kHtidIndexBits) - 1); }

#ifndef TB_SF_SETS
#define TB_SF_SETS 8192
#endif
#ifndef TB_MEM_READS
#define TB_MEM_READS 48
#endif
#ifndef TB_TRACKERS
#define TB_TRACKERS 64
#endif
#ifndef TB_VICTIMS
#define TB_VICTIMS 64
#endif

// The slice keeps one line buffer per tracker
#ifndef TB_LINE_BUFS
#define TB_LINE_BUFS TB_TRACKERS
#endif

// Throughput and occupancy targets hold at the release sizes only
constexpr bool kReleaseSizes = TB_TRACKERS == 64 && TB_VICTIMS == 64 && TB_MEM_READS == 48;

// Request opcodes
constexpr int kReadShared    = 0;
constexpr int kReadUnique    = 1;
constexpr int kMakeUnique    = 2;
constexpr int kWriteBack     = 3;
constexpr int kEvict         = 4;

// Far atomics and protocol-error stimulus
constexpr int kAtomic        = 5;
constexpr int kClassAtomic   = 2;
constexpr int kAtomicData    = 1;

// Request classes
constexpr int kClassRead     = 0;
constexpr int kClassWrEvict  = 1;

// Inbound responses and data
constexpr int kCompAck       = 0;
constexpr int kSnpResp       = 1;
constexpr int kSnpRespFwded  = 2;
constexpr int kWriteData     = 0;
constexpr int kSnpRespData   = 1;

// Snoops
constexpr int kSnpSharedFwd  = 0;
constexpr int kSnpUniqueFwd  = 1;
constexpr int kSnpInvalidate = 2;
constexpr int kSnpUnique     = 3;
constexpr int kSnpCopy       = 4;
constexpr int kSnpRecall     = 5;
constexpr int kSnpInvSet     = 6;

// Outbound responses
constexpr int kGrant         = 0;
constexpr int kCompUpgrade   = 1;
constexpr int kComp          = 2;
constexpr int kWriteDataGo   = 3;
constexpr int kRetryAck      = 4;
constexpr int kPCrdGrant     = 5;

// Outbound data and granted states
constexpr int kCompData      = 0;
constexpr int kGrantS        = 1;
constexpr int kGrantE        = 2;
constexpr int kGrantM        = 3;

// Directory states
constexpr int kDirI          = 0;
constexpr int kDirS          = 1;
constexpr int kDirO          = 2;
constexpr int kDirU          = 3;

const char* request_name(int opcode);
const char* snoop_name(int opcode);
const char* out_response_name(int opcode);
int request_class(int opcode);

// ----------------------------------------------------------------------------
// Lines and addresses
// ----------------------------------------------------------------------------
using LineData = std::array<uint64_t, kWords>;

int line_slice(uint64_t line);
int line_set(uint64_t line);
uint64_t make_line(int slice, int set, uint64_t tag);
LineData initial_line(uint64_t line);
int lowest_core(uint32_t mask);
int popcount(uint32_t mask);

// ----------------------------------------------------------------------------
// Messages
// ----------------------------------------------------------------------------
// An int poison field is a mask of beats, bit b for beat b, as poison marks
// one 32-byte beat.
struct Request {
  int      opcode = 0;
  uint64_t line   = 0;
  int      source = 0;
  int      txn    = 0;
  bool     resv   = false;

  // Atomic fields, and a slice that overrides the address hash
  int      atop    = 0;
  int      atsize  = 0;
  int      offset  = 0;
  uint64_t operand = 0;
  uint64_t compare = 0;
  int      route   = -1;
};

struct InResponse {
  int  opcode = 0;
  int  htid   = 0;
  int  source = 0;
  bool stray  = false;
};

struct InData {
  int      opcode = 0;
  int      htid   = 0;
  int      source = 0;
  uint64_t line   = 0;
  bool     dirty  = false;
  LineData data{};
  int      poison = 0;
  bool     stray  = false;
};

struct Snoop {
  int      opcode   = 0;
  uint64_t line     = 0;
  uint32_t targets  = 0;
  int      htid     = 0;
  int      fwd_core = 0;
  int      fwd_txn  = 0;
  int      slice    = 0;
  uint64_t due      = 0;
};

struct OutResponse {
  int  opcode    = 0;
  int  target    = 0;
  int  txn       = 0;
  int  htid      = 0;
  bool dirty     = false;
  int  req_class = 0;
  int  slice     = 0;
};

struct OutData {
  int      target    = 0;
  int      txn       = 0;
  int      htid      = 0;
  int      state     = 0;
  LineData data{};
  bool     poison[2] = {false, false};
  int      slice     = 0;
  int      from_core = -1;

  // AtomicData: one beat, old value in word 0
  bool     atomic    = false;
};

// ----------------------------------------------------------------------------
// Options
// ----------------------------------------------------------------------------
struct Config {
  std::string test         = "smoke";
  uint64_t    seed         = 1;
  uint64_t    max_cycles   = 200000;
  uint64_t    watchdog     = 20000;
  int         hop_min      = 2;
  int         hop_max      = 6;
  double      snp_ready    = 1.0;
  double      rsp_ready    = 1.0;
  double      dat_ready    = 1.0;
  double      axi_ready    = 1.0;
  double      req_gap      = 0.0;
  double      pack_rsp     = 0.5;
  int         mem_latency  = 160;
  int         mem_jitter   = 24;
  int         write_delay  = 6;
  double      hold_prob    = 0.5;
  int         cache_lines  = 8;
  int         wb_entries   = 4;
  int         sb_entries   = 8;
  int         outstanding  = 16;
  int         ops          = 400;
  int         lines        = 64;
  int         per_set      = 4;
  int         reset_at     = 0;
  int         window       = 8000;
  bool        verbose      = false;
  bool        long_run     = false;
  bool        strict_reset = false;
  int         tb_fault     = 0;

  // Throughput conditions
  int         snoop_delay   = -1;
  int         write_latency = 20;
  int         slice_limit   = 0;
  bool        store_unique  = false;
  bool        resv_first    = false;
};

// ----------------------------------------------------------------------------
// Statistics
// ----------------------------------------------------------------------------
struct Figure {
  uint64_t count = 0;
  double   sum   = 0;
  double   peak  = 0;
  void add(double value) {
    count++;
    sum += value;
    if (value > peak) peak = value;
  }
  double mean() const { return count ? sum / count : 0; }
};

struct Stats {
  Figure   permission_latency;
  Figure   data_latency;
  Figure   trackers[kSlices];
  Figure   reads_in_flight[kSlices];
  Figure   queued[kSlices];
  Figure   read_credits[kSlices];
  uint64_t accepted[kSlices]   = {};
  uint64_t retried[kSlices]    = {};
  uint64_t lookups             = 0;
  uint64_t sf_hits             = 0;
  bool     window_open         = false;
  uint64_t window_start        = 0;
  uint64_t window_end          = 0;
  uint64_t window_accepted[kSlices] = {};
  uint64_t window_retried[kSlices]  = {};
  uint64_t init_cycles[kSlices]     = {};
  uint64_t completions         = 0;

  // Throughput window
  uint64_t window_opcodes[kSlices][8] = {};
  uint64_t window_hits[kSlices][8]    = {};
  uint64_t window_starved[kSlices]    = {};
  uint64_t window_class_idle[kSlices] = {};
  uint64_t window_conflicts           = 0;
  Figure   window_credits[kSlices][kClasses];
  Figure   window_reads[kSlices];
  Figure   window_trackers[kSlices];
  Figure   window_responses[kSlices];
  Figure   window_data[kSlices];
  Figure   request_wait;
};

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
class Random {
 public:
  void seed(uint64_t value) { engine_.seed(value); }
  uint64_t next() { return engine_(); }
  int range(int low, int high) {
    if (high <= low) return low;
    return low + static_cast<int>(engine_() % static_cast<uint64_t>(high - low + 1));
  }
  bool chance(double probability) {
    if (probability >= 1.0) return true;
    if (probability <= 0.0) return false;
    return (engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

// ----------------------------------------------------------------------------
// Memory model, one AXI4 slave per slice
// ----------------------------------------------------------------------------
struct Backing {
  std::unordered_map<uint64_t, LineData> content;
  std::unordered_set<uint64_t>           poisoned;
  std::unordered_set<uint64_t>           write_errors;
  std::unordered_map<uint64_t, int>      transient_errors;
  std::unordered_map<uint64_t, int>      transient_beats;
  LineData read(uint64_t line) const;

  // Error stimulus and address counts
  std::unordered_set<uint64_t>           decode_errors;
  std::unordered_map<uint64_t, int>      transient_write_errors;
  std::unordered_map<uint64_t, int>      poison_beats;
  std::unordered_map<uint64_t, int>      reads_of;
  std::unordered_map<uint64_t, int>      writes_of;
  int  beats_poisoned(uint64_t line) const;
};

class Memory {
 public:
  void reset();
  void drive(Vcvh_top* top);
  void sample_outputs(Vcvh_top* top);
  void sample_inputs(Vcvh_top* top);
  bool idle() const;
  int  reads_in_flight() const { return static_cast<int>(reads_.size()); }

  int slice = 0;

  // Channels held low by a test, on top of the random back-pressure. While
  // r_only is not negative, only the read of that ARID may start a beat.
  bool aw_held = false;
  bool w_held  = false;
  bool r_held  = false;
  int  r_only  = -1;

 private:
  struct Read {
    int      id;
    uint64_t line;
    uint64_t due;
    int      beat;
    LineData data;
    bool     error;
    uint64_t order;
    int      resp[2];
  };
  struct Write {
    int      id;
    uint64_t line;
    int      beats;
    LineData data;
    bool     poison;
    uint64_t due;
    int      poison_beats;
    int      resp;
  };

  std::vector<Read>  reads_;
  std::deque<Write>  writes_;
  std::deque<std::pair<LineData, bool>> early_w_;
  int                w_beat_      = 0;
  LineData           w_data_{};
  bool               w_poison_    = false;
  int                w_poison_beats_ = 0;
  std::deque<int>    early_w_beats_;
  std::vector<Write> responses_;
  int                r_active_    = -1;
  int                b_active_    = -1;
  bool               aw_ready_    = false;
  bool               w_ready_     = false;
  bool               ar_ready_    = false;
  uint64_t           order_       = 0;
  bool               aw_waiting_  = false;
  uint64_t           aw_held_addr_ = 0;
  bool               ar_waiting_  = false;
  uint64_t           ar_held_addr_ = 0;
};

// ----------------------------------------------------------------------------
// Core model
// ----------------------------------------------------------------------------
enum class CacheState { I, S, E, O, M };
const char* cache_state_name(CacheState state);

struct Operation {
  enum Kind { Load, LoadAhead, Store, Fence, Wait, WaitUntil, Flush, Signal, Await, Stop, Atomic, Raw };
  Kind     kind   = Stop;
  uint64_t line   = 0;
  int      word   = 0;
  uint64_t value  = 0;
  int      count  = 0;
  int      tag    = -1;
  int      opcode = 0;

  // Atomic operation (value is the operand) and raw requests
  int      atop    = 0;
  int      atsize  = 0;
  int      offset  = 0;
  uint64_t compare = 0;
  int      route   = -1;
};

struct LoadResult {
  int      tag;
  uint64_t line;
  int      word;
  uint64_t value;
  uint64_t cycle;
};

class Core {
 public:
  struct CacheLine {
    CacheState state      = CacheState::I;
    LineData   data{};
    int        poison     = 0;
    bool       data_valid = false;
    uint64_t   used       = 0;
  };
  struct WriteBackEntry {
    int      txn      = 0;
    bool     evict    = false;
    bool     valid    = false;
    LineData data{};
    int      poison   = 0;
    bool     go       = false;
    bool     sent     = false;
  };
  struct StoreEntry {
    LineData data{};
    uint8_t  mask        = 0;
    bool     permission  = false;
    uint64_t write_after = 0;
    bool     write_timed = false;
  };
  struct Outstanding {
    int      opcode      = 0;
    uint64_t line        = 0;
    int      slice       = 0;
    uint64_t issued      = 0;
    bool     retried     = false;
    bool     granted     = false;
    bool     completed   = false;
    bool     had_copy    = false;
    int      load_tag    = -1;
    int      load_word   = -1;

    // Atomic or raw request, answered by AtomicData or Comp without CompAck
    bool     atomic      = false;
    bool     raw         = false;
    Request  sent;
    int      atomic_tag  = -1;
  };

  void reset(int index);
  void step();
  void receive_snoop(const Snoop& snoop);
  void receive_response(const OutResponse& response);
  void receive_data(const OutData& data);
  bool quiet() const;
  // A core still inside a wait may refill its program when the wait ends
  bool program_done() const { return pc_ >= program.size() && !blocked_ && wait_until_ <= clock_; }
  // Refill an exhausted program, true if operations were added
  bool top_up();
  std::string describe_oldest(uint64_t& issued) const;
  int  outstanding_count() const { return static_cast<int>(outstanding_.size()); }
  bool holds(uint64_t line) const;
  bool holds_unique(uint64_t line) const;
  bool line_busy(uint64_t line) const;
  const CacheLine* find_line(uint64_t line) const;
  const WriteBackEntry* find_writeback(uint64_t line) const;
  bool has_store(uint64_t line) const { return stores_.count(line) != 0; }

  // Requests sent without a program, for the throughput generator
  bool send(int opcode, uint64_t line);
  int  outstanding_to(int slice) const { return per_slice_[slice]; }
  void collect_lines(int slice, std::vector<std::pair<uint64_t, CacheState>>& lines) const;

  int                     index = 0;
  std::vector<Operation>  program;
  std::vector<LoadResult> loads;
  std::function<void(Core&)> refill;
  uint64_t                done_cycle = 0;

  // Snoops received are answered no earlier than this cycle
  uint64_t                snoops_held_until = 0;

  // Stores are written into the cache no earlier than this cycle
  uint64_t                stores_held_until = 0;

  // CompAck and snoop answers leave the core no earlier than these cycles.
  // A forwarded CompData is not held.
  uint64_t                acks_held_until    = 0;
  uint64_t                answers_held_until = 0;

  // Results of atomics (value, tag) and of raw requests
  std::vector<LoadResult> atomics;
  int                     raw_comps = 0;

 private:
  bool execute(const Operation& operation);
  void run_store_buffer();
  void run_snoops();
  bool snoop_must_hold(uint64_t line) const;
  bool permission_pending() const;
  void process_snoop(const Snoop& snoop);
  bool issue(int opcode, uint64_t line, int load_tag = -1, int load_word = -1);
  void issue_special(const Operation& operation);
  int  allocate_txn();
  void install(uint64_t line, CacheState state, const LineData& data, int poison);
  void make_room(uint64_t keep);
  bool evict(uint64_t line, bool force_message);
  void complete(int txn);
  void send_comp_ack(uint64_t line, int htid);
  void send_answer(int slice, const InResponse& response);
  void send_answer_data(int slice, const InData& message);
  void release_held();
  void store_unique(uint64_t line);
  void run_delayed_snoops();
  CacheLine* line_entry(uint64_t line);

  std::unordered_map<uint64_t, CacheLine>      cache_;
  std::unordered_map<uint64_t, WriteBackEntry> writebacks_;
  std::map<uint64_t, StoreEntry>               stores_;
  std::map<int, Outstanding>                   outstanding_;
  std::unordered_map<uint64_t, int>            line_txn_;
  std::deque<Snoop>                            snoops_;
  struct HeldMessage {
    int        slice = 0;
    bool       data  = false;
    InResponse response;
    InData     message;
  };
  std::deque<HeldMessage>                      held_acks_;
  std::deque<HeldMessage>                      held_answers_;
  bool                                         snoop_timed_ = false;
  uint64_t                                     snoop_release_ = 0;
  std::set<uint64_t>                           snoop_wait_lines_;
  std::deque<int>                              retried_[kSlices][kClasses];
  int                                          next_txn_ = 0;
  size_t                                       pc_ = 0;
  bool                                         blocked_ = false;
  uint64_t                                     wait_until_ = 0;
  uint64_t                                     clock_ = 0;
  int                                          per_slice_[kSlices] = {};
  uint64_t                                     released_[256] = {};
};

// ----------------------------------------------------------------------------
// Crossbar model
// ----------------------------------------------------------------------------
class Crossbar {
 public:
  void reset();
  void send_request(int core, const Request& request);
  void send_response(int core, int slice, const InResponse& response);
  void send_data(int core, int slice, const InData& data);
  void forward_data(int core, const OutData& data);
  void note_release_done(int core, uint64_t line);
  void deliver();
  void drive(Vcvh_top* top);
  void sample_outputs(Vcvh_top* top);
  void sample_inputs(Vcvh_top* top);
  bool idle() const;
  bool initialized(int slice) const { return lanes_[slice].initialized; }
  bool all_initialized() const;
  int  queued_requests(int slice) const { return static_cast<int>(lanes_[slice].requests.size()); }
  int  request_credits(int slice) const { return lanes_[slice].req_credits[0]; }
  int  response_credits(int slice) const { return lanes_[slice].rsp_credits; }
  int  data_credits(int slice) const { return lanes_[slice].dat_credits; }
  uint64_t first_rsp_use[kSlices]    = {};
  uint64_t first_rsp_credit[kSlices] = {};
  uint64_t first_dat_use[kSlices]    = {};
  uint64_t first_dat_credit[kSlices] = {};
  uint64_t first_credit_class[kSlices][kClasses] = {};
  uint64_t first_use_class[kSlices][kClasses]    = {};
  int  queued_responses(int slice) const { return static_cast<int>(lanes_[slice].responses.size()); }
  int  queued_data(int slice) const { return static_cast<int>(lanes_[slice].datas.size()); }
  uint64_t first_use[kSlices]    = {};
  uint64_t first_credit[kSlices] = {};

  // s_dat of a slice held idle by a test, between the beats of a message too
  bool dat_held[kSlices] = {};

  // Idle cycles of s_dat between the two beats of every message of a slice
  int dat_gap[kSlices] = {};

  // s_rsp of a slice held idle by a test, and a next transfer that must
  // carry two ready messages, the older one in slot 0
  bool rsp_held[kSlices] = {};
  bool rsp_pair[kSlices] = {};

 private:
  struct Timed {
    uint64_t   time;
    Request    request;
    InResponse response;
    InData     data;
    int        core;
  };
  struct Event {
    uint64_t    time;
    uint64_t    sequence;
    int         kind;
    int         core;
    Snoop       snoop;
    OutResponse response;
    OutData     data;
    bool operator>(const Event& other) const {
      return time != other.time ? time > other.time : sequence > other.sequence;
    }
  };
  struct Lane {
    std::deque<Timed> requests;
    std::deque<Timed> responses;
    std::deque<Timed> datas;
    int      req_credits[kClasses] = {};
    int      rsp_credits = 0;
    int      dat_credits = 0;
    bool     initialized = false;
    bool     req_driven  = false;
    Timed    req_current{};
    int      rsp_driven  = 0;
    Timed    rsp_current[2]{};
    bool     dat_active  = false;
    int      dat_beat    = 0;
    int      dat_idle    = 0;
    bool     dat_driven  = false;
    Timed    dat_current{};
    bool     snp_ready = false, rsp_ready = false, dat_ready = false;
    std::map<std::pair<int, int>, OutData> assembly;
    std::map<std::pair<int, int>, int>     next_beat;
  };
  void schedule(Event event, int channel);
  int  hop();

  Lane lanes_[kSlices];
  std::priority_queue<Event, std::vector<Event>, std::greater<Event>> events_;
  uint64_t sequence_ = 0;
  std::map<std::pair<int, int>, uint64_t> last_txn_time_;
  std::map<std::pair<int, int>, uint64_t> last_channel_time_;
  std::map<std::pair<int, uint64_t>, int> releases_;
};

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
class Reference {
 public:
  void reset();
  void resync_shadow();

  // Home ports
  void on_accept(int slice, const Request& request);
  void on_snoop(const Snoop& snoop);
  void on_out_response(const OutResponse& response);
  void on_out_data_beat(int slice, const OutData& beat, int beat_index, bool last);
  void on_in_response(int slice, const InResponse& response);
  void on_in_data(int slice, const InData& data);
  void on_mem_read(int slice, uint64_t line, int buffer);
  void on_mem_read_error(int slice, uint64_t line, int buffer);
  void on_mem_write(int slice, uint64_t line, const LineData& data, int poison);
  void on_mem_write_done(int slice, uint64_t line);
  void on_sf_upset(int slice, int set);

  // A forged SnpRespData that the home took as its sender's answer to the
  // SnpUnique of a far atomic. Its line becomes the latest value of the line.
  void adopt_snoop_data(int slice, const InData& data);

  // Data-buffer rows that a test has made uncorrectable. The next read into a
  // line buffer delivers the given beats poisoned. A later memory write of the
  // line must carry them poisoned, and their data is left unchecked.
  void upset_buffer(int slice, int buffer, int beats);
  void upset_write(uint64_t line, int beats);
  bool write_upset_pending(uint64_t line) const { return write_upsets_.count(line) != 0; }

  // Cores
  void on_store_written(int core, uint64_t line, int word, uint64_t value);
  void on_data_at_core(int core, uint64_t line, const OutData& data);
  void on_grant_at_core(int core, uint64_t line);
  void on_load(int core, uint64_t line, int word, uint64_t value, bool from_store);

  void sample_occupancy();
  bool idle() const;
  std::string describe_oldest(uint64_t& accepted) const;
  void final_check();
  int active_in_slice(int slice) const { return active_[slice]; }
  bool line_active(uint64_t line) const {
    auto found = lines_.find(line);
    return found != lines_.end() && !found->second.queue.empty();
  }
  int directory_state(uint64_t line) const {
    auto found = lines_.find(line);
    return found == lines_.end() ? kDirI : found->second.directory.state;
  }
  bool line_recalling(uint64_t line) const {
    auto found = lines_.find(line);
    return found != lines_.end() && found->second.recalling;
  }

  struct Shadow {
    LineData data{};
    bool     poison = false;
    int      beats  = 3;
    int  marks() const { return poison ? beats : 0; }
    bool marked(int beat) const { return (marks() >> beat & 1) != 0; }
    void mark(int mask) {
      if (!mask) return;
      beats  = poison ? (beats | mask) : mask;
      poison = true;
    }
  };
  std::unordered_map<uint64_t, Shadow> shadow;
  Shadow& shadow_of(uint64_t line);

  // Memory errors, far atomics, I/O accesses and set recovery
  struct IoBytes {
    std::array<uint8_t, 64> bytes{};
    uint64_t                mask = 0;
  };
  int      mem_retry = 1;
  bool     check_retries = false;
  std::set<uint64_t> failed_lines[kSlices];
  bool     poison_all[kSlices] = {};
  uint64_t poison_all_at[kSlices] = {};
  int      expected_read_failures = 0;
  int      expected_read_recoveries = 0;
  int      expected_write_failures = 0;
  int      expected_write_recoveries = 0;
  int      expected_table_full = 0;
  int      strays = 0;
  std::vector<std::pair<uint64_t, uint64_t>> lifetimes;
  std::vector<uint64_t> recovery_cycles;

  // Lookups of retired requests: the pass lies between the s_req handshake
  // and the first message that names the request
  struct Pass {
    int      slice    = 0;
    uint64_t accepted = 0;
    uint64_t named    = 0;
    bool     changed  = false;
  };
  std::vector<Pass> passes;

  // Runs of the order paths that need the ports to decide
  uint64_t served_ahead       = 0;
  uint64_t grants_freed_by_io = 0;
  uint64_t atomic_reads_in_io = 0;
  uint64_t invalidates_in_io  = 0;

  // SnpUnique sent while a far atomic and a partial I/O write both wait on
  // its line, by the order the later messages showed
  uint64_t meetings_atomic_first = 0;
  uint64_t meetings_io_first     = 0;
  void on_mem_read_done(int slice, uint64_t line, int buffer, int slverr_beats, int decerr_beats);
  void on_mem_write_response(int slice, uint64_t line, int resp);
  void on_atomic_data(int slice, const OutData& beat);
  void io_open(uint64_t line);
  void io_close(uint64_t line);
  void io_write_begin(int tag, uint64_t line, const IoBytes& write);
  void io_write_end(int tag);
  bool snoop_outstanding(uint64_t line) const;
  bool io_read_check(uint64_t line, int beat, const uint8_t* bytes, uint32_t mask, bool slverr, std::string& why);
  bool clean_beats_match(uint64_t line, const LineData& data, int poison);

  // Whether core source may answer the open snoop of slice and htid with this
  // line, false when no such snoop waits for it
  bool snoop_data_fits(int slice, int htid, int source, const LineData& data, int poison);
  static bool beats_equal(const LineData& data, const LineData& expected, int poison);
  static bool beat_matches(const Shadow& version, int beat, const uint8_t* bytes, uint32_t mask, bool slverr);
  static LineData merge(const LineData& data, const IoBytes& write);
  static uint64_t atomic_result(int atop, int atsize, uint64_t old_value, uint64_t operand, uint64_t compare);

 private:
  enum Reply { kReplyMemory, kReplyGrant, kReplyForward, kReplyUpgrade, kReplyWriteBack, kReplyComp, kReplyAtomic };
  struct Directory {
    int      state   = kDirI;
    uint32_t present = 0;
    int      owner   = 0;
  };
  struct Transaction {
    Request  request;
    int      slice        = 0;
    uint64_t accepted     = 0;
    int      htid         = -1;
    int      ack_htid     = -1;
    bool     tracker_free = false;
    bool     tracker_lost = false;
    bool     overtaken    = false;
    bool     head         = false;
    Reply    reply        = kReplyComp;
    unsigned memory_states = 0;
    bool     upgrade_dirty = false;
    uint32_t invalidate_mask = 0;
    uint32_t invalidate_sent = 0;
    uint32_t invalidate_wait = 0;
    int      forward_op   = -1;
    uint32_t forward_mask = 0;
    uint32_t forward_sent = 0;
    uint32_t forward_wait = 0;
    bool     forwarded    = false;
    bool     grant_sent   = false;
    bool     data_sent    = false;
    int      data_beats   = 0;
    bool     comp_sent    = false;
    bool     go_sent      = false;
    bool     write_data   = false;
    bool     acked        = false;
    int      memory_reads = 0;
    int      memory_errors = 0;
    bool     retried      = false;
    uint64_t grant_cycle  = 0;
    Directory next;
    bool     idle_slice   = false;
    Directory found;
    uint64_t named        = 0;

    // Memory read outcome, atomic progress and protocol-error requests
    int      read_slverr  = 0;
    int      read_decerr  = 0;
    int      read_attempts = 0;
    int      read_uncorr  = 0;
    bool     protocol     = false;
    uint32_t unique_mask  = 0;
    uint32_t unique_wait  = 0;
    bool     unique_sent  = false;
    bool     snoop_data   = false;
    LineData snooped{};
    int      snooped_poison = 0;
    bool     atomic_sent  = false;
    LineData atomic_line{};
    int      atomic_poison = 0;
    bool     atomic_written = false;
  };
  using TransactionPtr = std::shared_ptr<Transaction>;
  struct PendingRead {
    int reads    = 0;
    int errors   = 0;
    int attempts = 0;
    int slverr   = 0;
    int decerr   = 0;
    int uncorr   = 0;
  };
  struct LineState {
    Directory directory;
    std::deque<TransactionPtr> queue;
    std::deque<std::pair<LineData, int>> pending_writes;
    bool     under_grant = false;
    bool     recalling   = false;
    uint64_t quiet_since = 0;
    int      writes_open = 0;

    // Writes being retried, I/O writes not yet seen, I/O traffic on the line
    std::deque<std::pair<LineData, int>> retrying;
    std::deque<int>                       retry_attempts;
    std::deque<std::pair<int, IoBytes>>   io_pending;
    bool     io = false;
    int      io_bursts = 0;
    bool     parked = false;
    bool     retry_due = false;

    // Memory reads that no message has yet tied to a request
    PendingRead unclaimed;
  };
  struct IoSnoop {
    uint64_t              line    = 0;
    int                   opcode  = 0;
    uint32_t              wait    = 0;
    std::vector<Shadow>   before;
  };
  struct Recovery {
    int      set     = 0;
    uint32_t wait    = 0;
    uint64_t started = 0;
  };
  std::map<std::pair<int, int>, IoSnoop>  io_snoops_;

  // A SnpUnique that the atomic or the I/O write may have sent, kept open by
  // slice and htid until a later message fits one order only
  struct Meeting {
    uint64_t       line    = 0;
    uint32_t       targets = 0;
    uint32_t       wait    = 0;
    bool           data    = false;
    LineData       snooped{};
    int            poison  = 0;
    int            reads   = 0;
    TransactionPtr atomic;
  };
  std::map<std::pair<int, int>, Meeting> meetings_;
  bool open_meeting(const Snoop& snoop, LineState& state);
  bool meeting_response(int slice, int htid, int source, int opcode, const InData* data);
  std::map<std::pair<int, int>, Meeting>::iterator meeting_on(uint64_t line);
  void atomic_first(std::map<std::pair<int, int>, Meeting>::iterator found, const char* why);
  void io_first(std::map<std::pair<int, int>, Meeting>::iterator found, const char* why);
  LineData atomic_line_of(const Transaction& t, const LineData& old, const bool poison[2]) const;

  // Memory reads during an I/O burst that may belong to a waiting request,
  // by slice and line buffer
  struct OpenRead {
    uint64_t    line  = 0;
    uint64_t    cycle = 0;
    PendingRead read;
  };
  std::map<std::pair<int, int>, OpenRead> io_reads_;
  void claim_io_read(const TransactionPtr& transaction, int buffer);
  bool io_read_open(const Transaction& transaction) const;

  std::map<std::pair<int, int>, Recovery> recoveries_;

  // Uncorrectable rows placed by a test: line buffer reads not yet done by
  // slice and buffer, memory writes by line, I/O reads by line
  std::map<std::pair<int, int>, int> buffer_upsets_;
  std::map<uint64_t, int>            write_upsets_;
  std::map<uint64_t, int>            io_upsets_;

  void commit_io(uint64_t line, LineState& state, size_t index = 0);
  bool settle_io(uint64_t line, const std::function<bool(const LineData&)>& match);
  bool matches_io(uint64_t line, const LineData& data);
  void on_invalidate_set(const Snoop& snoop);
  void recovery_response(int slice, int htid, int source, const InData* data);
  void io_snoop(const Snoop& snoop, LineState& state);
  bool io_response(int slice, int htid, int source, const InData* data);
  const Shadow* snoop_data_version(int slice, int htid, int source);
  bool expected_poison(const Transaction& t, int beat) const;
  struct Recall {
    uint64_t line    = 0;
    int      slice   = 0;
    int      htid    = 0;
    int      state   = kDirI;
    uint32_t present = 0;
    uint32_t sent    = 0;
    uint32_t wait    = 0;
    uint64_t started = 0;
  };

  void start(LineState& state, TransactionPtr transaction);
  bool serving(const LineState& state) const;
  Transaction trial(LineState& state, const TransactionPtr& transaction);
  TransactionPtr first_match(LineState& state, int request_class_index, const std::function<bool(const Transaction&)>& match);
  bool reads_first(const Transaction& transaction) const;
  static void take_reads(Transaction& transaction, const PendingRead& read);
  TransactionPtr elect(TransactionPtr transaction, const char* what);
  bool started(const Transaction& transaction) const;
  void write_directory(uint64_t line, LineState& state, const Directory& next);
  void on_recall(const Snoop& snoop);
  void recall_response(int slice, int htid, int source, const char* what);
  void finish_recall(std::map<std::pair<int, int>, Recall>::iterator found);

  void try_retire(uint64_t line);
  bool expects_ack(const Transaction& transaction) const;
  bool complete(const Transaction& transaction) const;
  TransactionPtr by_txn(int core, int txn, const char* what);
  TransactionPtr by_htid(int slice, int htid, const char* what);
  void bind_htid(TransactionPtr transaction, int htid, const char* what);
  void bind_data_htid(TransactionPtr transaction, int htid);
  void claim_htid(TransactionPtr transaction, int htid, const char* what);
  void free_tracker(TransactionPtr transaction);
  std::string describe(const Transaction& transaction) const;

  std::unordered_map<uint64_t, LineState> lines_;
  std::map<std::pair<int, int>, TransactionPtr> by_txn_;
  std::map<std::pair<int, int>, TransactionPtr> by_htid_;
  std::map<std::pair<int, int>, std::weak_ptr<Transaction>> freed_trackers_;
  std::map<std::pair<int, int>, Recall> recalls_;
  std::map<std::pair<int, int>, std::set<uint64_t>> filled_;
  int retries_[kCores][kSlices][kClasses] = {};
  int active_[kSlices] = {};
  uint64_t last_r_[kSlices] = {};
  friend class Crossbar;
};

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------
struct Environment {
  Config      config;
  Random      random;
  uint64_t    cycle      = 0;
  bool        in_reset   = true;
  uint64_t    reset_end  = 0;
  Vcvh_top*   top        = nullptr;
  Crossbar    crossbar;
  Memory      memory[kSlices];
  Backing     backing;
  Core        cores[kCores];
  Reference   reference;
  Stats       stats;
  int         errors     = 0;
  uint64_t    progress   = 0;
  uint64_t    last_r_cycle[kSlices] = {};
  std::unordered_map<uint64_t, uint64_t> last_r_line;
  std::map<std::string, uint64_t> coverage;
  std::set<int> signals;
  void cover(const char* name) { coverage[name]++; }
  bool        traffic_on  = false;
  std::function<void()> drive_hook;
  std::function<void()> sample_hook;
  int         soft_errors = 0;
  std::string first_error;
  std::set<std::string> flagged;
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void flag(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));

  // I/O and register port models, driven before and sampled after each evaluation
  std::vector<std::function<void(Vcvh_top*)>> io_drive;
  std::vector<std::function<void(Vcvh_top*)>> io_sample;
};

extern Environment* env;
