// ============================================================================
// tb_proto.h
// Shared steps and port log of the PROTO tests
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "tb_tests.h"

// ----------------------------------------------------------------------------
// Programs, loads and tests
// ----------------------------------------------------------------------------
void              wait_init();
int               start_signal();
const LoadResult* find_load(int core, int tag);
void              expect_value(const char* what, uint64_t got, uint64_t want);
void              expect_load(int core, int tag, uint64_t want, const char* what);

void forge_response(int slice, int opcode, int htid, int source);

// ----------------------------------------------------------------------------
// PROTO record and count
// ----------------------------------------------------------------------------
struct ProtoRecord {
  uint32_t raw      = 0;
  int      unit     = 0;
  int      syndrome = 0;
  int      htid     = 0;
  bool     valid    = false;
  bool     overflow = false;
  bool     named    = false;
};

ProtoRecord decode_record(uint32_t data);

struct ProtoSlice {
  int         slice;
  const char* prefix;   // of the printed lines
  bool        irq;      // records also read IRQ_RAW
  bool        credits;  // the quiet end also wants every credit back

  void print(const char* what, const ProtoRecord& record) const;

  // An empty htid expects HTID_VALID clear
  void expect_record(int unit, int code, bool overflow, std::function<int()> htid, const char* what) const;
  void expect_count(uint32_t want, const char* when) const;

  // A negative count leaves the counter unchecked
  void expect_quiet_end(int count) const;
};

// ----------------------------------------------------------------------------
// Handshakes of one slice
// ----------------------------------------------------------------------------
// Inbound messages carry the sender in core, outbound ones the target. A data
// message is kept from its first beat, with the cycle of its last in last.
struct Message {
  uint64_t cycle   = 0;
  int      opcode  = 0;
  int      htid    = 0;
  int      core    = -1;
  uint64_t line    = 0;
  uint32_t targets = 0;
  int      slot    = 0;
  int      slots   = 0;
  uint64_t last    = 0;
};

using Match = std::function<bool(const Message&)>;

struct SliceLog {
  int slice = 0;

  // Prints every answer and data message as it arrives and counts the covers
  // of answers that meet in one transfer or one cycle
  const char* report = nullptr;

  // Sees every word that leaves on m_dat and on m_axi W
  std::function<void(const char*, uint64_t)> outbound;

  std::vector<Message> requests;
  std::vector<Message> snoops;
  std::vector<Message> answers;
  std::vector<Message> data;
  std::vector<Message> replies;
  std::vector<Message> beats;
  std::vector<Message> reads;
  std::vector<Message> writes;

  void sample();

  uint64_t answer_at(int core, int htid, int opcode, uint64_t after) const;
  uint64_t data_at(int core, int htid, uint64_t after) const;
  uint64_t data_done_at(int core, int htid, uint64_t after) const;
  uint64_t served_at(int core, uint64_t line, uint64_t after) const;
};

uint64_t       first_of(const std::vector<Message>& list, const Match& match);
const Message* find_first(const std::vector<Message>& list, const Match& match);

// A new log, sampled from the next cycle on
std::shared_ptr<SliceLog> watch_slice(int slice);

// ----------------------------------------------------------------------------
// Requester obligation 12 at the ports
// ----------------------------------------------------------------------------
// The core models reset the monitor with themselves, so every test runs it
struct RequesterBreach {
  uint64_t    cycle  = 0;
  int         core   = -1;
  bool        ack    = false;
  int         before = 0;
  std::string text;
};

class RequesterMonitor {
 public:
  void reset();
  void sample(Vcvh_top* top);

  // A later request of the core for the line that has waited this long
  // behind an owed CompAck shows a CompAck that waits for it
  uint64_t ack_limit = 4000;

  // A test that breaks the rule on purpose keeps the reports here and
  // judges them itself
  bool                         expect_breach = false;
  std::vector<RequesterBreach> breaches;

 private:
  struct Waiting {
    int      slice      = 0;
    int      opcode     = 0;
    uint64_t line       = 0;
    uint64_t since      = 0;
    bool     retried    = false;
    bool     forwarding = false;
  };

  // A Fwd snoop names the request. Its CompData may reach the core before
  // any port shows it, so a txn used again meanwhile is judged by the
  // forwarder's answer.
  struct Forward {
    int      opcode    = 0;
    int      core      = 0;
    int      txn       = 0;
    uint32_t wait      = 0;
    bool     forwarded = false;
    bool     acked     = false;
    bool     reused    = false;
    uint64_t reused_at = 0;
    Waiting  request;
  };
  struct Owed {
    int      opcode   = 0;
    int      txn      = 0;
    uint64_t line     = 0;
    uint64_t since    = 0;
    bool     reported = false;
  };

  void request(int slice, int core, int txn, int opcode, uint64_t line);
  void answer(int slice, int core, int opcode, int htid);
  void snoop(int slice, int opcode, uint32_t targets, int htid, int core, int txn);
  void completed(int slice, int core, int txn, int htid, bool acked);
  void check_acks();
  void report(int core, bool ack, const std::string& text);

  // Errors counted up to the end of the previous cycle
  int      errors_    = 0;
  bool     attached_  = false;
  uint64_t reset_end_ = ~0ull;
  std::map<std::pair<int, int>, Waiting>        waiting_;
  std::map<std::pair<int, int>, Forward>        forwards_;
  std::map<std::tuple<int, int, int>, Owed>     owed_;
};

extern RequesterMonitor requester_monitor;

// Deliberate breaches by the core models, off unless a test turns one on for
// breach_core. ReuseTxn sends that core's next ReadShared twice with one txn.
// AckAfterCompletion holds each of its CompAcks until a later request of the
// core has completed.
enum class CoreBreach { None, ReuseTxn, AckAfterCompletion };
extern CoreBreach core_breach;
extern int        breach_core;
