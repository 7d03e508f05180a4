// ============================================================================
// tb_io.h
// Register port driver and I/O master models
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb.h"

// ----------------------------------------------------------------------------
// Register addresses
// ----------------------------------------------------------------------------
constexpr uint32_t kRegCtrl        = 0x0000;
constexpr uint32_t kRegScrubRate   = 0x0004;
constexpr uint32_t kRegMemRetry    = 0x0008;
constexpr uint32_t kRegTimeout     = 0x000C;
constexpr uint32_t kRegInjCtrl     = 0x0010;
constexpr uint32_t kRegInjInterval = 0x0014;
constexpr uint32_t kRegInjPos      = 0x0018;
constexpr uint32_t kRegIrqStatus   = 0x0020;
constexpr uint32_t kRegIrqEnable   = 0x0024;
constexpr uint32_t kRegIrqRaw      = 0x0028;
constexpr uint32_t kRegInitStatus  = 0x002C;
constexpr uint32_t kRegId          = 0x0040;
constexpr uint32_t kRegIdSizes     = 0x0044;
constexpr uint32_t kRegSliceStatus = 0x00A0;

constexpr int kErrSfCorr       = 0;
constexpr int kErrSfUncorr     = 1;
constexpr int kErrDbCorr       = 2;
constexpr int kErrDbUncorr     = 3;
constexpr int kErrMemRecovered = 4;
constexpr int kErrMemRdFail    = 5;
constexpr int kErrMemWrFail    = 6;
constexpr int kErrFltFull      = 7;
constexpr int kErrProto        = 8;
constexpr int kErrTimeout      = 9;

inline uint32_t slice_reg(int slice, uint32_t offset) { return 0x1000 + static_cast<uint32_t>(slice) * 0x100 + offset; }
inline uint32_t rec_info(int slice, int error) { return slice_reg(slice, static_cast<uint32_t>(error) * 0x10); }
inline uint32_t rec_addr_lo(int slice, int error) { return slice_reg(slice, static_cast<uint32_t>(error) * 0x10 + 4); }
inline uint32_t rec_addr_hi(int slice, int error) { return slice_reg(slice, static_cast<uint32_t>(error) * 0x10 + 8); }
inline uint32_t err_count(int slice, int error) { return slice_reg(slice, static_cast<uint32_t>(error) * 0x10 + 0xC); }

// ----------------------------------------------------------------------------
// APB4 driver
// ----------------------------------------------------------------------------
class Apb {
 public:
  using Done = std::function<void(uint32_t data, bool error, int waits)>;
  void attach();
  void read(uint32_t addr, Done done);
  void write(uint32_t addr, uint32_t data, int strb = 15, Done done = nullptr);
  bool idle() const { return queue_.empty() && phase_ == 0; }
  uint64_t transfers = 0;

 private:
  struct Access {
    bool     write;
    uint32_t addr;
    uint32_t data;
    int      strb;
    Done     done;
  };
  void drive(Vcvh_top* top);
  void sample(Vcvh_top* top);
  void cover_record(uint32_t addr, uint32_t data);
  std::deque<Access> queue_;
  int phase_ = 0;
  int waits_ = 0;
  bool attached_ = false;
};

// ----------------------------------------------------------------------------
// AXI4 I/O master on s_axi
// ----------------------------------------------------------------------------
constexpr int kBurstFixed = 0;
constexpr int kBurstIncr  = 1;
constexpr int kBurstWrap  = 2;

struct DmaBurst {
  bool     write  = false;
  int      id     = 0;
  uint64_t addr   = 0;
  int      len    = 0;
  int      size   = 5;
  int      burst  = kBurstIncr;
  bool     lock   = false;
  std::vector<std::array<uint8_t, 32>> data;
  std::vector<uint32_t>                strb;
  int      expect = 0;
  int      after  = -1;
  uint64_t not_before = 0;
  int      tag    = 0;
  bool     issued = false;
  bool     done   = false;
  uint64_t issued_at = 0;
  uint64_t done_at   = 0;
  int      beats  = 0;
  std::vector<std::array<uint8_t, 32>> read_data;
  std::vector<int>                     read_resp;
  std::map<uint64_t, std::vector<Reference::Shadow>> seen;
};

class Dma {
 public:
  void attach();
  int  add(const DmaBurst& burst);
  int  write(int id, uint64_t addr, int len, int size, int burst, bool narrow = false, bool lock = false);
  int  read(int id, uint64_t addr, int len, int size, int burst, bool lock = false);
  bool idle() const;
  static void beat_lanes(const DmaBurst& burst, int beat, uint64_t& addr, int& lower, int& upper);
  static bool served(const DmaBurst& burst);
  std::map<uint64_t, Reference::IoBytes> lines_of(const DmaBurst& burst) const;
  std::vector<std::pair<uint64_t, Reference::IoBytes>> line_ops(const DmaBurst& burst) const;
  std::set<uint64_t> lines_touched(const DmaBurst& burst) const;
  std::vector<DmaBurst> bursts;
  double   ready      = 1.0;
  uint64_t stall_limit = 6000;
  int      completed  = 0;

 private:
  void drive(Vcvh_top* top);
  void sample(Vcvh_top* top);
  bool ready_to_issue(const DmaBurst& burst) const;
  void record_versions();
  std::deque<int> aw_queue_, ar_queue_, w_queue_;
  std::set<int>   open_reads_;
  std::map<int, std::deque<int>> b_wait_, r_wait_;
  int  aw_current_ = -1, ar_current_ = -1, w_beat_ = 0, r_current_ = -1;
  bool b_ready_ = false, r_ready_ = false;
  uint64_t last_handshake_ = 0;
  bool attached_ = false;
};

extern Apb apb;
extern Dma dma;

// ----------------------------------------------------------------------------
// Scenario helpers shared by the error and I/O scenarios
// ----------------------------------------------------------------------------
struct TestCase;

class Steps {
 public:
  using Step = std::function<bool()>;
  Steps& then(Step step);
  Steps& call(std::function<void()> action);
  Steps& wait(uint64_t cycles);
  Steps& until(std::function<bool()> condition, uint64_t limit, std::string what);
  Steps& write(uint32_t addr, uint32_t data, int strb = 15);
  Steps& read(uint32_t addr, std::function<void(uint32_t data, bool error, int waits)> check);
  Steps& expect(uint32_t addr, uint32_t mask, uint32_t value, std::string what);
  void   run();
  bool   done() const { return at_ >= list_.size(); }
  void   clear() {
    list_.clear();
    at_ = 0;
  }

 private:
  std::vector<Step> list_;
  size_t            at_ = 0;
};

extern Steps steps;
Operation make_op(Operation::Kind kind, uint64_t line = 0, int word = 0, uint64_t value = 0, int count = 0, int tag = -1);
void      push_op(int core, const Operation& operation);
void      hold_until_steps_done(int core);
uint64_t  error_line(int slice, int index);
int       program_signal();
Operation load(uint64_t line, int word = 0, int tag = -1);
Operation store(uint64_t line, int word, uint64_t value);
Operation flush(uint64_t line, int mode = 1);
Operation fence();
Operation atomic_add(uint64_t line, int word, uint64_t operand, int tag = -1);
int       run_after(int core, int after, const std::vector<Operation>& operations);
Steps::Step signalled(int id);
Steps::Step all_signalled(std::vector<int> ids);
void      add_error_tests(std::vector<TestCase>& tests);
void      add_io_tests(std::vector<TestCase>& tests);
