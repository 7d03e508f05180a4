// ============================================================================
// tb_tests_completion.cpp
// Completions after gapped, late or held messages
// ============================================================================
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_proto.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr uint64_t kForever    = ~0ull;
constexpr uint64_t kAddend     = 0x11;
constexpr int      kAtomicWord = 2;
constexpr int      kOwnedWord  = 0;
constexpr int      kIoWord     = 1;
constexpr int      kDmaId      = 3;

// A far atomic and a one-line partial I/O write on an unheld line finish
// within 48 cycles of the last R beat of their memory read. The last beat of
// a holder's SnpRespData, or the CompAck that AtomicData waits for, takes the
// place of that beat, and no other home operation runs in the slice meanwhile.
constexpr uint64_t kLineBound = 48;

// A wait that the specification does not bound is given this many cycles
constexpr uint64_t kPatience = 2000;

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xe0) << 48) | (stamp++ * 0x01010001ull); }

std::shared_ptr<SliceLog> ports;

uint64_t atomic_data_at(int core, uint64_t after) {
  return first_of(ports->beats, [=](const Message& m) { return m.opcode == kAtomicData && m.core == core && m.cycle > after; });
}

const LoadResult* atomic_result(int core, int tag) {
  for (const LoadResult& result : env->cores[core].atomics)
    if (result.tag == tag) return &result;
  return nullptr;
}

// ----------------------------------------------------------------------------
// SnpRespData with idle cycles between its beats
// ----------------------------------------------------------------------------
// The holder stores into a line and keeps it in M. A far atomic, a one-word
// I/O write or an I/O read of the whole line then snoops it, and the holder
// answers SnpRespData with the beats the given number of cycles apart on
// s_dat. The first round sends them back to back. Every round must end as
// that one does: AtomicData with the old word and the holder's line with the
// sum in memory, BRESP with the merged line in memory, or R data equal to the
// holder's line.
enum class GapCase { Atomic, IoWrite, IoRead };

constexpr int kGapSlice  = 2;
constexpr int kHolder    = 3;
constexpr int kRequester = 5;
constexpr int kChecker   = 6;
constexpr int kGaps[]    = {0, 1, 2, 3};

struct GapRound {
  int      gap      = 0;
  uint64_t line     = 0;
  uint64_t owned    = 0;
  uint64_t written  = 0;
  uint64_t start    = 0;
  int      htid     = -1;
  uint64_t snoop_at = 0;
  uint64_t first    = 0;
  uint64_t last     = 0;
  uint64_t done     = 0;
  int      burst    = -1;
};

const char* gap_name(GapCase kind) {
  switch (kind) {
    case GapCase::Atomic:  return "far atomic";
    case GapCase::IoWrite: return "partial I/O write";
    default:               return "I/O read";
  }
}

int gap_snoop(GapCase kind) { return kind == GapCase::IoRead ? kSnpCopy : kSnpUnique; }

const char* gap_cover(GapCase kind) {
  switch (kind) {
    case GapCase::Atomic:  return "atomic served by SnpRespData with beats apart";
    case GapCase::IoWrite: return "I/O write served by SnpRespData with beats apart";
    default:               return "I/O read served by SnpRespData with beats apart";
  }
}

uint64_t gap_line(GapCase kind, int round) {
  int set = (static_cast<int>(kind) * 8 + round * 2 + 5) % TB_SF_SETS;
  return make_line(kGapSlice, set, static_cast<uint64_t>(12000 + static_cast<int>(kind) * 16 + round));
}

// Word of a line, taken from bytes in the order of the line
uint64_t word_at(const std::array<uint8_t, 32>& bytes, int word) {
  uint64_t value = 0;
  for (int byte = 7; byte >= 0; byte--) value = value << 8 | bytes[static_cast<size_t>(word * 8 + byte)];
  return value;
}

// One word written by a one-beat burst of eight bytes
int write_word(uint64_t line, int word, uint64_t value) {
  DmaBurst burst;
  burst.write = true;
  burst.id    = kDmaId;
  burst.addr  = (line << 6) + static_cast<uint64_t>(word) * 8;
  burst.len   = 0;
  burst.size  = 3;
  burst.burst = kBurstIncr;
  std::array<uint8_t, 32> bytes{};
  for (int byte = 0; byte < 8; byte++) bytes[static_cast<size_t>((word % 4) * 8 + byte)] = static_cast<uint8_t>(value >> (8 * byte));
  burst.data.push_back(bytes);
  burst.strb.push_back(0xffu << ((word % 4) * 8));
  return dma.add(burst);
}

void gap_round(GapCase kind, int index) {
  auto round   = std::make_shared<GapRound>();
  round->gap   = kGaps[index];
  round->line  = gap_line(kind, index);
  round->owned = value_of(kHolder);
  int go       = start_signal();

  // Line in M at the holder
  steps.then(signalled(run_after(kHolder, go, {store(round->line, kOwnedWord, round->owned), fence()})));
  steps.until([round] { return env->cores[kHolder].holds_unique(round->line); }, 500, "the holder's line in M");

  steps.call([kind, round, index] {
    env->crossbar.dat_gap[kGapSlice] = round->gap;
    round->start                     = env->cycle;
    if (kind == GapCase::Atomic) {
      push_op(kRequester, atomic_add(round->line, kAtomicWord, kAddend, index + 1));
    } else if (kind == GapCase::IoWrite) {
      round->written = value_of(kRequester);
      round->burst   = write_word(round->line, kIoWord, round->written);
    } else {
      round->burst = dma.read(kDmaId, round->line << 6, 1, 5, kBurstIncr);
    }
  });

  // The snoop to the holder alone and its gapped answer
  std::string snooped = std::string(snoop_name(gap_snoop(kind))) + " of the " + gap_name(kind);
  steps.until(
      [kind, round] {
        const Message* snoop = find_first(ports->snoops, [&](const Message& m) { return m.line == round->line && m.cycle > round->start; });
        if (!snoop) return false;
        round->htid     = snoop->htid;
        round->snoop_at = snoop->cycle;
        if (snoop->opcode != gap_snoop(kind) || snoop->targets != 1u << kHolder)
          env->fail("setup: %s to %08x for line %011llx, expected %s to core %d alone", snoop_name(snoop->opcode), snoop->targets,
                    (unsigned long long)round->line, snoop_name(gap_snoop(kind)), kHolder);
        return true;
      },
      kPatience, snooped);
  steps.until(
      [round] {
        const Message* data = find_first(ports->data, [&](const Message& m) { return m.core == kHolder && m.htid == round->htid && m.cycle > round->snoop_at && m.last; });
        if (!data) return false;
        round->first = data->cycle;
        round->last  = data->last;
        if (round->last != round->first + static_cast<uint64_t>(round->gap) + 1)
          env->fail("setup: SnpRespData beats at %llu and %llu, expected %d idle cycles between them", (unsigned long long)round->first,
                    (unsigned long long)round->last, round->gap);
        return true;
      },
      kPatience, "the holder's SnpRespData");

  // The completion, as after back-to-back beats
  const char* completion = kind == GapCase::Atomic ? "AtomicData" : kind == GapCase::IoWrite ? "BRESP" : "the last R beat";
  char what[200];
  snprintf(what, sizeof what, "%s of the %s after a SnpRespData with %d idle cycle%s between its beats", completion, gap_name(kind), kGaps[index],
           kGaps[index] == 1 ? "" : "s");
  steps.until(
      [kind, round] {
        if (kind == GapCase::Atomic)
          round->done = atomic_data_at(kRequester, round->last);
        else if (dma.bursts[static_cast<size_t>(round->burst)].done)
          round->done = dma.bursts[static_cast<size_t>(round->burst)].done_at;
        return round->done != 0;
      },
      kPatience, what);
  steps.call([kind, round, completion] {
    env->crossbar.dat_gap[kGapSlice] = 0;
    uint64_t took = round->done - round->last;
    printf("GAP %s line %011llx htid %d: %s at %llu, SnpRespData beats at %llu and %llu, %s %llu cycles after the last beat\n", gap_name(kind),
           (unsigned long long)round->line, round->htid, snoop_name(gap_snoop(kind)), (unsigned long long)round->snoop_at,
           (unsigned long long)round->first, (unsigned long long)round->last, completion, (unsigned long long)took);
    if (kind != GapCase::IoRead && took > kLineBound)
      env->flag("%s of the %s %llu cycles after the last SnpRespData beat, %d idle between the beats, bound %llu", completion, gap_name(kind),
                (unsigned long long)took, round->gap, (unsigned long long)kLineBound);
    if (kind == GapCase::IoRead) {
      const DmaBurst& burst = dma.bursts[static_cast<size_t>(round->burst)];
      if (burst.read_data.empty())
        env->fail("I/O read of line %011llx returned no data", (unsigned long long)round->line);
      else
        expect_value("I/O read word of the dirty line", word_at(burst.read_data[0], kOwnedWord), round->owned);
    }
    if (round->gap) env->cover(gap_cover(kind));
  });

  // Memory and the line afterwards
  steps.until([] { return env->crossbar.idle() && env->reference.idle() && env->memory[kGapSlice].idle(); }, kPatience, "the slice to go idle");
  steps.call([kind, round, index] {
    LineData memory = env->backing.read(round->line);
    if (kind == GapCase::Atomic) {
      const LoadResult* result = atomic_result(kRequester, index + 1);
      if (!result)
        env->fail("core %d has no AtomicData for its atomic on line %011llx", kRequester, (unsigned long long)round->line);
      else
        expect_value("AtomicData old value", result->value, initial_line(round->line)[kAtomicWord]);
      expect_value("memory word after the atomic", memory[kAtomicWord], initial_line(round->line)[kAtomicWord] + kAddend);
      expect_value("memory word stored by the holder", memory[kOwnedWord], round->owned);
    } else if (kind == GapCase::IoWrite) {
      expect_value("memory word written by the I/O write", memory[kIoWord], round->written);
      expect_value("memory word stored by the holder", memory[kOwnedWord], round->owned);
    }
    run_after(kChecker, 0, {load(round->line, kOwnedWord, 3 * index + 100), load(round->line, kIoWord, 3 * index + 101),
                            load(round->line, kAtomicWord, 3 * index + 102)});
  });
  steps.until([index] { return find_load(kChecker, 3 * index + 102) != nullptr; }, kPatience, "the loads afterwards");
  steps.call([kind, round, index] {
    uint64_t io_word     = kind == GapCase::IoWrite ? round->written : initial_line(round->line)[kIoWord];
    uint64_t atomic_word = initial_line(round->line)[kAtomicWord] + (kind == GapCase::Atomic ? kAddend : 0);
    expect_load(kChecker, 3 * index + 100, round->owned, "holder's word read afterwards");
    expect_load(kChecker, 3 * index + 101, io_word, "I/O word read afterwards");
    expect_load(kChecker, 3 * index + 102, atomic_word, "atomic word read afterwards");
  });
}

void setup_gap(GapCase kind) {
  ports = watch_slice(kGapSlice);
  wait_init();
  for (int index = 0; index < static_cast<int>(sizeof kGaps / sizeof kGaps[0]); index++) gap_round(kind, index);
}

// ----------------------------------------------------------------------------
// Far atomic on a tracker whose CompAck is late
// ----------------------------------------------------------------------------
// The owner holds a line dirty and the requester's ReadUnique is served by
// SnpUniqueFwd, whose tracker then waits for a CompAck that the requester
// keeps. Far atomics to lines that no core holds follow one at a time, each
// after the AtomicData of the one before, until one has no AtomicData. That
// one has taken the waiting tracker and must send AtomicData, with the old
// word of memory, soon after the CompAck. No message may name the tracker
// before the CompAck, and every request gets exactly one completion.
constexpr int      kAckSlice     = 0;
constexpr int      kAckOwner     = 1;
constexpr int      kAckRequester = 2;
constexpr int      kPoolFirst    = 8;
constexpr int      kPoolCores    = 16;
constexpr uint64_t kAckLate      = 480;
constexpr uint64_t kStallWindow  = 150;
constexpr uint64_t kWriteWindow  = 400;

struct LateAck {
  uint64_t line        = 0;
  uint64_t owned       = 0;
  uint64_t stored      = 0;
  int      htid        = -1;
  uint64_t forward_at  = 0;
  int      candidate   = 0;
  int      core        = -1;
  uint64_t target      = 0;
  uint64_t issued      = 0;
  uint64_t accepted    = 0;
  uint64_t read_at     = 0;
  uint64_t write_at    = 0;
  uint64_t released_at = 0;
  uint64_t ack_at      = 0;
  uint64_t data_at     = 0;
};

std::shared_ptr<LateAck> late;

uint64_t pool_line(int index) {
  return make_line(kAckSlice, (index * 41 + 17) % TB_SF_SETS, static_cast<uint64_t>(12600 + index / TB_SF_SETS));
}

// Issues one atomic after another until one has no AtomicData
bool next_atomic() {
  LateAck& s = *late;
  env->progress = env->cycle;
  if (s.core < 0) {
    if (s.candidate > TB_TRACKERS + 8) {
      env->fail("setup: %d atomics to unheld lines all got AtomicData while the CompAck of tracker htid %02x was held", s.candidate, s.htid);
      return true;
    }
    s.core     = kPoolFirst + s.candidate % kPoolCores;
    s.target   = pool_line(s.candidate);
    s.issued   = env->cycle;
    s.accepted = 0;
    push_op(s.core, atomic_add(s.target, kAtomicWord, kAddend + static_cast<uint64_t>(s.candidate), s.candidate + 1));
    return false;
  }
  if (!s.accepted) {
    s.accepted = first_of(ports->requests, [&](const Message& m) { return m.opcode == kAtomic && m.core == s.core && m.line == s.target && m.cycle >= s.issued; });
    if (!s.accepted && env->cycle > s.issued + 500) {
      env->fail("setup: atomic of core %d to line %011llx not accepted", s.core, (unsigned long long)s.target);
      return true;
    }
    return false;
  }
  if (atomic_data_at(s.core, s.accepted)) {
    s.candidate++;
    s.core = -1;
    return false;
  }
  if (env->cycle < s.accepted + kStallWindow) return false;
  printf("LATEACK atomic %d of core %d to line %011llx accepted at %llu has no AtomicData after %llu cycles\n", s.candidate, s.core,
         (unsigned long long)s.target, (unsigned long long)s.accepted, (unsigned long long)kStallWindow);
  return true;
}

void setup_late_ack() {
  late         = std::make_shared<LateAck>();
  late->line   = make_line(kAckSlice, 3, 12500);
  late->owned  = value_of(kAckOwner);
  late->stored = value_of(kAckRequester);
  ports        = watch_slice(kAckSlice);
  wait_init();
  int go = start_signal();

  // Owner dirty, the requester's ReadUnique forwarded and its CompAck kept
  steps.then(signalled(run_after(kAckOwner, go, {store(late->line, kOwnedWord, late->owned), fence()})));
  steps.until([] { return env->cores[kAckOwner].holds_unique(late->line); }, 500, "the owner's line in M");
  steps.call([] {
    env->cores[kAckRequester].acks_held_until = kForever;
    push_op(kAckRequester, store(late->line, kIoWord, late->stored));
  });
  steps.until(
      [] {
        const Message* snoop = find_first(ports->snoops, [](const Message& m) { return m.opcode == kSnpUniqueFwd && m.line == late->line; });
        if (!snoop) return false;
        late->htid       = snoop->htid;
        late->forward_at = snoop->cycle;
        if (htid_class(snoop->htid) != kHtidTracker) env->fail("setup: SnpUniqueFwd names htid %02x, not a tracker", snoop->htid);
        return true;
      },
      kPatience, "the SnpUniqueFwd of the ReadUnique");
  steps.until([] { return env->cores[kAckRequester].holds_unique(late->line); }, kPatience, "the forwarded CompData at the requester");
  steps.then(next_atomic);

  // The stalled atomic has read its line and written the sum
  steps.until(
      [] {
        LateAck& s = *late;
        if (!s.read_at) s.read_at = first_of(ports->reads, [&](const Message& m) { return m.line == s.target && m.cycle >= s.accepted; });
        s.write_at = first_of(ports->writes, [&](const Message& m) { return m.line == s.target && m.cycle >= s.accepted; });
        return s.write_at || (s.read_at && env->cycle > s.read_at + kWriteWindow);
      },
      kPatience, "the memory read of the stalled atomic");
  steps.until([] { return env->cycle >= late->forward_at + kAckLate; }, kAckLate, "the late CompAck");
  steps.call([] {
    late->released_at                         = env->cycle;
    env->cores[kAckRequester].acks_held_until = 0;
  });
  steps.until(
      [] {
        late->ack_at = ports->answer_at(kAckRequester, late->htid, kCompAck, late->released_at);
        return late->ack_at != 0;
      },
      200, "the CompAck at the slice");
  steps.call([] {
    const LateAck& s = *late;
    printf("LATEACK SnpUniqueFwd htid %02x at %llu, stalled atomic's memory read %llu and write %llu, CompAck released %llu, at the slice %llu\n",
           s.htid, (unsigned long long)s.forward_at, (unsigned long long)s.read_at, (unsigned long long)s.write_at,
           (unsigned long long)s.released_at, (unsigned long long)s.ack_at);
  });

  // AtomicData once the CompAck has arrived
  steps.until(
      [] {
        late->data_at = atomic_data_at(late->core, late->accepted);
        return late->data_at != 0;
      },
      kPatience, "AtomicData of the atomic on the tracker whose CompAck arrived late");
  steps.call([] {
    const LateAck& s = *late;
    printf("LATEACK AtomicData of core %d at %llu, %llu cycles after the CompAck\n", s.core, (unsigned long long)s.data_at,
           (unsigned long long)(s.data_at - s.ack_at));
    const Message* data = find_first(ports->beats, [&](const Message& m) { return m.opcode == kAtomicData && m.core == s.core && m.cycle > s.accepted; });
    if (data && data->htid != s.htid)
      env->fail("setup: the stalled atomic's AtomicData names htid %02x, not the waiting tracker %02x", data->htid, s.htid);
    if (s.data_at > s.ack_at + kLineBound)
      env->flag("AtomicData %llu cycles after the CompAck that freed its tracker, bound %llu", (unsigned long long)(s.data_at - s.ack_at),
                (unsigned long long)kLineBound);

    // Nothing names the tracker while its CompAck is due
    auto early = [&](const Message& m) { return m.htid == s.htid && m.cycle > s.forward_at && m.cycle < s.ack_at; };
    if (const Message* m = find_first(ports->beats, early))
      env->flag("%s to core %d names tracker htid %02x at %llu, before the CompAck due to it at %llu", m->opcode == kAtomicData ? "AtomicData" : "CompData",
                m->core, s.htid, (unsigned long long)m->cycle, (unsigned long long)s.ack_at);
    if (const Message* m = find_first(ports->snoops, early))
      env->flag("%s names tracker htid %02x at %llu, before the CompAck due to it at %llu", snoop_name(m->opcode), s.htid, (unsigned long long)m->cycle,
                (unsigned long long)s.ack_at);
    if (const Message* m = find_first(ports->replies, [&](const Message& r) { return early(r) && (r.opcode == kGrant || r.opcode == kCompUpgrade || r.opcode == kWriteDataGo); }))
      env->flag("%s to core %d names tracker htid %02x at %llu, before the CompAck due to it at %llu", out_response_name(m->opcode), m->core, s.htid,
                (unsigned long long)m->cycle, (unsigned long long)s.ack_at);
    env->cover("AtomicData after a late CompAck on its tracker");
  });

  // Results and memory afterwards
  steps.until([] { return env->crossbar.idle() && env->reference.idle() && env->memory[kAckSlice].idle(); }, kPatience, "the slice to go idle");
  steps.call([] {
    const LateAck& s = *late;
    for (int index = 0; index <= s.candidate; index++) {
      uint64_t line    = pool_line(index);
      uint64_t old     = initial_line(line)[kAtomicWord];
      uint64_t addend  = kAddend + static_cast<uint64_t>(index);
      int      core    = kPoolFirst + index % kPoolCores;
      const LoadResult* result = atomic_result(core, index + 1);
      if (!result)
        env->fail("core %d has no AtomicData for its atomic on line %011llx", core, (unsigned long long)line);
      else
        expect_value("AtomicData old value", result->value, old);
      expect_value("memory word after the atomic", env->backing.read(line)[kAtomicWord], old + addend);
    }
    run_after(kChecker, 0, {load(s.line, kOwnedWord, 1), load(s.line, kIoWord, 2)});
  });
  steps.until([] { return find_load(kChecker, 2) != nullptr; }, kPatience, "the loads afterwards");
  steps.call([] {
    expect_load(kChecker, 1, late->owned, "owner's word read afterwards");
    expect_load(kChecker, 2, late->stored, "requester's word read afterwards");
  });
}

void configure_late_ack(Config& config) {
  config.mem_latency = 20;
  config.mem_jitter  = 0;
}

// ----------------------------------------------------------------------------
// Request behind an AtomicData held at m_dat
// ----------------------------------------------------------------------------
// m_dat_ready is held low while a far atomic to a line that no core holds
// runs, and a ReadUnique to that line follows. The ReadUnique may be looked
// up only after the AtomicData handshake, so no Grant, snoop, memory read or
// data for it may come before that handshake.
constexpr int      kOrderSlice   = 5;
constexpr int      kOrderAtomic  = 2;
constexpr int      kOrderReader  = 3;
constexpr uint64_t kOrderDelay   = 150;
constexpr uint64_t kOrderHeld    = 600;

struct HeldOrder {
  uint64_t line        = 0;
  uint64_t stored      = 0;
  uint64_t accepted    = 0;
  uint64_t issued      = 0;
  uint64_t unique_at   = 0;
  uint64_t raised_at   = 0;
  uint64_t data_at     = 0;
  uint64_t served      = 0;
};

std::shared_ptr<HeldOrder> order;

// First message that serves the ReadUnique, with its name
uint64_t unique_served(std::string& what) {
  const HeldOrder& s = *order;
  uint64_t first     = 0;
  auto take = [&](const Message* message, const char* name) {
    if (message && (!first || message->cycle < first)) {
      first = message->cycle;
      what  = name;
    }
  };
  take(find_first(ports->replies, [&](const Message& m) { return m.core == kOrderReader && m.cycle > s.unique_at; }), "a reply on m_rsp");
  take(find_first(ports->beats, [&](const Message& m) { return m.core == kOrderReader && m.cycle > s.unique_at; }), "data on m_dat");
  take(find_first(ports->snoops, [&](const Message& m) { return m.line == s.line && m.cycle > s.unique_at; }), "a snoop");
  take(find_first(ports->reads, [&](const Message& m) { return m.line == s.line && m.cycle > s.unique_at; }), "a memory read");
  if (first && what == "a reply on m_rsp") {
    const Message* reply = find_first(ports->replies, [&](const Message& m) { return m.core == kOrderReader && m.cycle == first; });
    what = out_response_name(reply->opcode);
  }
  return first;
}

// True once the ReadUnique was served ahead of the AtomicData handshake
bool served_early() {
  HeldOrder& s = *order;
  std::string what;
  uint64_t served = unique_served(what);
  if (!served || (s.data_at && served > s.data_at)) return false;
  s.served = served;
  env->fail("ReadUnique of core %d for line %011llx answered by %s at %llu while the AtomicData of core %d's atomic still waits at m_dat",
            kOrderReader, (unsigned long long)s.line, what.c_str(), (unsigned long long)served, kOrderAtomic);
  return true;
}

void setup_held_order() {
  order         = std::make_shared<HeldOrder>();
  order->line   = make_line(kOrderSlice, 9, 12700);
  order->stored = value_of(kOrderReader);
  ports         = watch_slice(kOrderSlice);
  wait_init();

  steps.call([] {
    env->config.dat_ready = 0.0;
    push_op(kOrderAtomic, atomic_add(order->line, kAtomicWord, kAddend, 1));
  });
  steps.until(
      [] {
        order->accepted = first_of(ports->requests, [](const Message& m) { return m.opcode == kAtomic && m.core == kOrderAtomic; });
        return order->accepted != 0;
      },
      500, "the atomic at the slice");
  steps.until([] { return env->cycle >= order->accepted + kOrderDelay; }, kOrderDelay + 1, "the ReadUnique's turn");
  steps.call([] {
    order->issued = env->cycle;
    push_op(kOrderReader, store(order->line, kIoWord, order->stored));
  });
  steps.until(
      [] {
        order->unique_at = first_of(ports->requests, [](const Message& m) { return m.opcode == kReadUnique && m.core == kOrderReader && m.cycle >= order->issued; });
        return order->unique_at != 0;
      },
      500, "the ReadUnique at the slice");

  // m_dat held, then raised
  steps.until([] { return served_early() || env->cycle >= order->accepted + kOrderHeld; }, kOrderHeld + 1, "the hold of m_dat");
  steps.call([] {
    order->raised_at      = env->cycle;
    env->config.dat_ready = 1.0;
  });
  steps.until(
      [] {
        if (served_early()) return true;
        order->data_at = atomic_data_at(kOrderAtomic, order->accepted);
        return order->data_at != 0;
      },
      kPatience, "AtomicData after m_dat_ready rose");
  steps.until(
      [] {
        std::string what;
        order->served = unique_served(what);
        return order->served != 0;
      },
      kPatience, "the ReadUnique after the AtomicData handshake");
  steps.call([] {
    const HeldOrder& s = *order;
    printf("HELD atomic accepted %llu, ReadUnique accepted %llu, m_dat_ready raised %llu, AtomicData %llu, ReadUnique first served %llu\n",
           (unsigned long long)s.accepted, (unsigned long long)s.unique_at, (unsigned long long)s.raised_at, (unsigned long long)s.data_at,
           (unsigned long long)s.served);
    env->cover("request held behind AtomicData at m_dat");
  });

  // Results afterwards
  steps.until([] { return env->cores[kOrderReader].holds_unique(order->line); }, kPatience, "the ReadUnique's CompData");
  steps.call([] { run_after(kChecker, 0, {load(order->line, kAtomicWord, 1), load(order->line, kIoWord, 2)}); });
  steps.until([] { return find_load(kChecker, 2) != nullptr; }, kPatience, "the loads afterwards");
  steps.call([] {
    const HeldOrder& s = *order;
    uint64_t old       = initial_line(s.line)[kAtomicWord];
    const LoadResult* result = atomic_result(kOrderAtomic, 1);
    if (!result)
      env->fail("core %d has no AtomicData for its atomic on line %011llx", kOrderAtomic, (unsigned long long)s.line);
    else
      expect_value("AtomicData old value", result->value, old);
    expect_load(kChecker, 1, old + kAddend, "atomic word read afterwards");
    expect_load(kChecker, 2, s.stored, "stored word read afterwards");
  });
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_completion_tests(std::vector<TestCase>& tests) {
  tests.push_back(scenario_frame("snpdata_gap_atomic", [] { setup_gap(GapCase::Atomic); }, {gap_cover(GapCase::Atomic)}));
  tests.push_back(scenario_frame("snpdata_gap_io_write", [] { setup_gap(GapCase::IoWrite); }, {gap_cover(GapCase::IoWrite)}));
  tests.push_back(scenario_frame("snpdata_gap_io_read", [] { setup_gap(GapCase::IoRead); }, {gap_cover(GapCase::IoRead)}));
  TestCase late_ack = scenario_frame("atomic_after_late_compack", setup_late_ack, {"AtomicData after a late CompAck on its tracker"}, {}, configure_late_ack);
  late_ack.check    = single_completion::check_one_completion_each;
  tests.push_back(late_ack);
  tests.push_back(scenario_frame("atomic_mdat_held_order", setup_held_order, {"request held behind AtomicData at m_dat"}));
}
