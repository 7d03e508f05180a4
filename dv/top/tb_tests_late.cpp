// ============================================================================
// tb_tests_late.cpp
// Late snoop answers and held AtomicData of home operations
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace {

// ----------------------------------------------------------------------------
// Programs and values
// ----------------------------------------------------------------------------
constexpr int kOwner     = 0;
constexpr int kSharer    = 1;
constexpr int kReader2   = 4;
constexpr int kRequester = 2;
constexpr int kSecond    = 3;
constexpr int kReader    = 5;
constexpr int kAtomicAdd = 1;
constexpr int kSwap      = 0;
constexpr int kCas       = 6;
constexpr int kWord      = 2;

uint64_t stamp = 1;
uint64_t value_of(int core) { return (static_cast<uint64_t>(core + 0xe0) << 48) | (stamp++ * 0x1000003ull); }

Operation atomic(uint64_t line, int atop, int word, uint64_t operand, int tag) {
  Operation operation = make_op(Operation::Atomic, line, 0, operand, 0, tag);
  operation.atop      = atop;
  operation.atsize    = 1;
  operation.offset    = word * 8;
  return operation;
}

Operation write_back(uint64_t line) { return make_op(Operation::Flush, line, 0, 1); }

uint64_t late_line(int slice, int index) {
  return make_line(slice, (index * 29 + 5) % TB_SF_SETS, static_cast<uint64_t>(4100 + index / TB_SF_SETS));
}

void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

uint64_t apply(int atop, uint64_t old_value, uint64_t operand) { return atop == kSwap ? operand : old_value + operand; }

// Eight bytes of a one-beat DMA write, by line word
uint64_t dma_word(const DmaBurst& burst, int word) {
  uint64_t bytes = 0;
  for (int lane = 0; lane < 8; lane++) bytes |= static_cast<uint64_t>(burst.data[0][(word * 8) % 32 + lane]) << (8 * lane);
  return bytes;
}

// ----------------------------------------------------------------------------
// Handshakes on the watched line
// ----------------------------------------------------------------------------
struct Watch {
  uint64_t line    = 0;
  int      slice   = 0;
  uint64_t snoop   = 0;
  int      htid    = -1;
  uint32_t targets = 0;
  int      snoops  = 0;
  int      late    = kOwner;
  uint64_t answer  = 0;
  uint64_t go      = 0;
  uint64_t comp    = 0;
  std::map<int, uint64_t> request;
  std::map<int, uint64_t> atomic_data;
};

Watch watch;

void watch_ports() {
  if (env->in_reset || !watch.line) return;
  Vcvh_top* top   = env->top;
  const int slice = watch.slice;
  if (PORT_GET(m_snp_valid, slice, 1) && PORT_GET(m_snp_ready, slice, 1) && PORT_GET(m_snp_opcode, slice, 3) == kSnpUnique &&
      PORT_GET(m_snp_addr, slice, 48) >> 6 == watch.line) {
    watch.snoops++;
    if (!watch.snoop) {
      watch.snoop   = env->cycle;
      watch.htid    = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
      watch.targets = static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
    }
  }
  if (PORT_GET(s_req_valid, slice, 1) && PORT_GET(s_req_ready, slice, 1) && PORT_GET(s_req_addr, slice, 48) >> 6 == watch.line) {
    int core = static_cast<int>(PORT_GET(s_req_src, slice, 5));
    if (!watch.request.count(core)) watch.request[core] = env->cycle;
  }
  if (PORT_GET(s_dat_valid, slice, 1) && PORT_GET(s_dat_ready, slice, 1) && PORT_GET(s_dat_opcode, slice, 1) == kSnpRespData &&
      !PORT_GET(s_dat_beat, slice, 1) && static_cast<int>(PORT_GET(s_dat_src, slice, 5)) == watch.late && PORT_GET(s_dat_addr, slice, 48) >> 6 == watch.line &&
      !watch.answer)
    watch.answer = env->cycle;
  if (PORT_GET(m_dat_valid, slice, 1) && PORT_GET(m_dat_ready, slice, 1) && PORT_GET(m_dat_opcode, slice, 1) == kAtomicData) {
    int core = static_cast<int>(PORT_GET(m_dat_tgt, slice, 5));
    if (!watch.atomic_data.count(core)) watch.atomic_data[core] = env->cycle;
  }
  if (PORT_GET(m_rsp_valid, slice, 1) && PORT_GET(m_rsp_ready, slice, 1) && static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5)) == watch.late &&
      watch.request.count(watch.late)) {
    int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
    if (opcode == kWriteDataGo && !watch.go) watch.go = env->cycle;
    if (opcode == kComp && !watch.comp) watch.comp = env->cycle;
  }
}

const LoadResult* atomic_result(int core, int tag) {
  for (const LoadResult& result : env->cores[core].atomics)
    if (result.tag == tag) return &result;
  return nullptr;
}

// ----------------------------------------------------------------------------
// Line held by two cores, one of them keeping its answer
// ----------------------------------------------------------------------------
// The owner stores two words and the sharer reads, which leaves the line in O
// {owner, sharer} with the owner as F and neither word in memory. For state S
// the owner then writes the line back and a second reader takes a copy from
// the sharer, which leaves S {sharer, second reader}. The holder that is not
// the sharer then takes permission for a line of another slice and keeps that
// store unwritten, so under requester obligation 2 it may keep every snoop
// answer until the test lets the store go. Returns the line both holders have.
void line_idle(uint64_t line, const char* what) {
  steps.until([=] { return !env->reference.line_active(line); }, 2000, what);
}

void run_now(int core, const std::vector<Operation>& operations) {
  int done = program_signal();
  steps.call([=] {
    for (const Operation& operation : operations) push_op(core, operation);
    push_op(core, make_op(Operation::Signal, 0, 0, 0, done));
  });
  steps.then(signalled(done));
}

std::shared_ptr<LineData> held_line(uint64_t line, uint64_t other, bool shared) {
  auto     held  = std::make_shared<LineData>(initial_line(line));
  uint64_t first = value_of(kOwner);
  uint64_t word  = value_of(kOwner);
  int      late  = shared ? kReader2 : kOwner;
  (*held)[0]     = first;
  (*held)[kWord] = word;
  run_now(kOwner, {store(line, 0, first), store(line, kWord, word), fence()});
  run_now(kSharer, {load(line, 1)});
  line_idle(line, "the end of the read");
  if (shared) {
    run_now(kOwner, {write_back(line)});
    line_idle(line, "the end of the WriteBack");
    run_now(kReader2, {load(line, 3)});
    line_idle(line, "the end of the second read");
  }
  steps.call([=] {
    int want = shared ? kDirS : kDirO;
    if (env->reference.directory_state(line) != want)
      env->fail("line %011llx is in state %d before the late answer, expected %d", (unsigned long long)line, env->reference.directory_state(line),
                want);
    watch.late                         = late;
    watch.go                           = 0;
    watch.comp                         = 0;
    env->cores[late].stores_held_until = ~0ull;
    push_op(late, store(other, 0, value_of(late)));
  });
  steps.until(
      [=] {
        const Core::CacheLine* copy = env->cores[late].find_line(other);
        return copy && copy->data_valid && env->cores[late].holds_unique(other) && env->cores[late].has_store(other);
      },
      5000, "permission for the late holder's store");
  return held;
}

// The model must take the line every holder had and refuse any line the
// home has produced since
void check_model(const char* name, const LineData& held, const std::vector<std::pair<const char*, LineData>>& refused) {
  Reference& model = env->reference;
  if (!model.snoop_data_fits(watch.slice, watch.htid, watch.late, held, 0))
    env->fail("%s: the reference model refuses the held line for the late answer", name);
  for (const auto& [what, line] : refused)
    if (model.snoop_data_fits(watch.slice, watch.htid, watch.late, line, 0))
      env->fail("%s: the reference model would take %s as the late answer", name, what);
  LineData flipped = held;
  flipped[5] ^= 1ull << 9;
  if (model.snoop_data_fits(watch.slice, watch.htid, watch.late, flipped, 0))
    env->fail("%s: the reference model would take a late answer with one bit changed", name);
  if (model.snoop_data_fits(watch.slice, watch.htid, watch.late, held, 1))
    env->fail("%s: the reference model would take a late answer with a poisoned beat", name);
  if (model.snoop_data_fits(watch.slice, watch.htid, kSharer, held, 0))
    env->fail("%s: the reference model would take a second answer from the sharer", name);
  printf("LATE model takes the held line and refuses %zu changed lines, a flipped bit, a poison mark and a second sharer answer\n",
         refused.size());
}

// ----------------------------------------------------------------------------
// One operation answered late, and one behind it
// ----------------------------------------------------------------------------
// The first operation (a far atomic, or an 8-byte DMA write) sends SnpUnique
// to both holders. The sharer answers at once, so the home may send
// AtomicData and write the new line to memory while the other holder's answer
// is still due. Then a second operation on the line is issued (a DMA write, a
// second atomic, or in state O a WriteBack of the owner's copy), which must
// wait for the late answer. Every expected value follows from the line the
// holders had.
enum class First { Atomic, Dma };
enum class Behind { None, Dma, Atomic, WriteBack };

constexpr int      kSecondWord  = 4;
constexpr uint64_t kLateWait    = 3000;
constexpr uint64_t kBehindDelay = 150;

void setup_late(const char* name, First first, Behind behind, int slice, bool shared) {
  uint64_t line  = late_line(slice, 10 + static_cast<int>(behind) + 4 * static_cast<int>(first) + (shared ? 8 : 0));
  uint64_t other = late_line((slice + 1) % kSlices, 40);
  watch          = Watch{};
  watch.line     = line;
  watch.slice    = slice;
  env->sample_hook = watch_ports;
  wait_init();
  std::shared_ptr<LineData> held = held_line(line, other, shared);

  uint64_t operand  = 0x51 + static_cast<uint64_t>(slice);
  uint64_t second   = 0x7000 + static_cast<uint64_t>(slice);
  auto     writes   = std::make_shared<int>(0);
  auto     first_io = std::make_shared<int>(-1);
  auto     later_io = std::make_shared<int>(-1);
  auto     read_io  = std::make_shared<int>(-1);
  auto     expected = std::make_shared<LineData>();
  auto     old      = std::make_shared<uint64_t>(0);
  auto     late_at  = std::make_shared<uint64_t>(0);

  // First operation
  steps.call([=] {
    *writes = env->backing.writes_of[line];
    if (first == First::Atomic)
      push_op(kRequester, atomic(line, kAtomicAdd, kWord, operand, 1));
    else
      *first_io = dma.write(5, (line << 6) + kWord * 8, 0, 3, kBurstIncr);
  });

  // Late moment: the sharer's copy has been used and the result written
  steps.until(
      [=] {
        bool written = env->backing.writes_of[line] > *writes;
        return written && (first == First::Dma || atomic_result(kRequester, 1));
      },
      kLateWait, first == First::Atomic ? "AtomicData and the memory write before the late answer" : "the merged line's memory write before the late answer");
  steps.call([=] {
    if (watch.targets != (1u << watch.late | 1u << kSharer))
      env->fail("%s: SnpUnique of line %011llx to %08x, expected cores %d and %d", name, (unsigned long long)line, watch.targets, watch.late,
                kSharer);
    if (!env->cores[watch.late].holds(line) || watch.answer)
      env->fail("%s: core %d answered before the home applied the sharer's copy, so no answer is late", name, watch.late);
    LineData changed = *held;
    if (first == First::Atomic) {
      *old           = (*held)[kWord];
      changed[kWord] = apply(kAtomicAdd, (*held)[kWord], operand);
      check_model(name, *held, {{"the atomic's new line", changed}});
    } else {
      changed[kWord] = dma_word(dma.bursts[static_cast<size_t>(*first_io)], kWord);
      check_model(name, *held, {{"the merged DMA line", changed}});
    }
    *expected = changed;

    // Second operation
    *late_at = env->cycle;
    watch.request.clear();
    if (behind == Behind::Dma) {
      *later_io = dma.write(6, (line << 6) + kSecondWord * 8, 0, 3, kBurstIncr);
      *read_io  = dma.read(6, line << 6, 1, 5, kBurstIncr);
      dma.bursts[static_cast<size_t>(*read_io)].after = *later_io;
    } else if (behind == Behind::Atomic) {
      push_op(kSecond, atomic(line, first == First::Atomic ? kSwap : kAtomicAdd, kWord, second, 2));
    } else if (behind == Behind::WriteBack) {
      push_op(watch.late, write_back(line));
    }
  });
  steps.wait(kBehindDelay);
  steps.call([=] {
    const char* waiting = nullptr;
    if (behind == Behind::Dma && (!dma.bursts[static_cast<size_t>(*later_io)].issued || dma.bursts[static_cast<size_t>(*later_io)].done))
      waiting = "the second DMA write";
    if (behind == Behind::Atomic && (!watch.request.count(kSecond) || watch.atomic_data.count(kSecond))) waiting = "the second atomic";
    if (behind == Behind::WriteBack && (!watch.request.count(watch.late) || watch.go || watch.comp)) waiting = "the WriteBack";
    if (waiting) env->fail("%s: %s did not reach the slice or was served before the late answer", name, waiting);
    if (first == First::Atomic && !atomic_result(kRequester, 1)) env->fail("%s: no AtomicData before the late answer", name);
    printf("LATE %s SnpUnique %llu, AtomicData %llu, memory write seen by %llu, late holder released at %llu\n", name,
           (unsigned long long)watch.snoop, (unsigned long long)(watch.atomic_data.count(kRequester) ? watch.atomic_data[kRequester] : 0),
           (unsigned long long)*late_at, (unsigned long long)env->cycle);
    env->cores[watch.late].stores_held_until = 0;
  });

  // Everything done, then the line read back by a core that never held it
  steps.until(
      [=] {
        bool done = watch.answer != 0;
        if (first == First::Dma) done = done && dma.bursts[static_cast<size_t>(*first_io)].done;
        if (behind == Behind::Dma) done = done && dma.bursts[static_cast<size_t>(*read_io)].done;
        if (behind == Behind::Atomic) done = done && atomic_result(kSecond, 2);
        if (behind == Behind::WriteBack) done = done && watch.comp && !env->cores[watch.late].find_writeback(line);
        return done && env->cores[watch.late].quiet();
      },
      5000, "the late answer and the second operation");
  int readback = program_signal();
  steps.call([=] {
    for (int word = 0; word < kWords; word++) push_op(kReader, load(line, word, 100 + word));
    push_op(kReader, make_op(Operation::Signal, 0, 0, 0, readback));
  });
  steps.then(signalled(readback));
  steps.call([=] {
    LineData image = *expected;
    uint64_t late  = watch.answer;
    uint64_t done  = 0;
    if (first == First::Dma) {
      const LoadResult* result = atomic_result(kSecond, 2);
      uint64_t          want   = image[kWord];
      if (result && result->value != want)
        env->fail("%s: AtomicData behind the DMA write returned %016llx, expected %016llx", name, (unsigned long long)result->value,
                  (unsigned long long)want);
      image[kWord] = apply(kAtomicAdd, want, second);
      done         = watch.atomic_data.count(kSecond) ? watch.atomic_data[kSecond] : 0;
      uint64_t bresp = dma.bursts[static_cast<size_t>(*first_io)].done_at;
      if (bresp < late)
        env->fail("%s: BRESP of the DMA write at %llu, before the late answer at %llu", name, (unsigned long long)bresp,
                  (unsigned long long)late);
    } else {
      const LoadResult* result = atomic_result(kRequester, 1);
      if (result && result->value != *old)
        env->fail("%s: AtomicData returned %016llx, expected %016llx from the holders' line", name, (unsigned long long)result->value,
                  (unsigned long long)*old);
      if (behind == Behind::Atomic) {
        const LoadResult* later = atomic_result(kSecond, 2);
        if (later && later->value != image[kWord])
          env->fail("%s: second AtomicData returned %016llx, expected %016llx from the first atomic's line", name,
                    (unsigned long long)later->value, (unsigned long long)image[kWord]);
        image[kWord] = apply(kSwap, image[kWord], second);
        done         = watch.atomic_data.count(kSecond) ? watch.atomic_data[kSecond] : 0;
      } else if (behind == Behind::Dma) {
        const DmaBurst& write = dma.bursts[static_cast<size_t>(*later_io)];
        image[kSecondWord]    = dma_word(write, kSecondWord);
        done                  = write.done_at;
      } else if (behind == Behind::WriteBack) {
        if (watch.go) env->fail("%s: WriteDataGo for the WriteBack that crossed the atomic's SnpUnique, expected Comp alone", name);
        done = watch.comp;
      }
    }
    if (behind != Behind::None && (!done || done < late))
      env->fail("%s: the second operation finished at %llu, before the late answer at %llu", name, (unsigned long long)done,
                (unsigned long long)late);
    for (int word = 0; word < kWords; word++) {
      uint64_t value = 0;
      bool     found = false;
      for (const LoadResult& result : env->cores[kReader].loads)
        if (result.tag == 100 + word) {
          value = result.value;
          found = true;
        }
      if (!found || value != image[word])
        env->fail("%s: line %011llx word %d read back as %016llx, expected %016llx", name, (unsigned long long)line, word,
                  (unsigned long long)value, (unsigned long long)image[word]);
    }
    if (behind == Behind::Dma) {
      const DmaBurst& read = dma.bursts[static_cast<size_t>(*read_io)];
      for (int byte = 0; byte < 64 && read.read_data.size() == 2; byte++) {
        uint8_t want = static_cast<uint8_t>(image[byte / 8] >> (8 * (byte % 8)));
        if (read.read_data[static_cast<size_t>(byte / 32)][byte % 32] != want) {
          env->fail("%s: DMA read byte %d of line %011llx is %02x, expected %02x", name, byte, (unsigned long long)line,
                    read.read_data[static_cast<size_t>(byte / 32)][byte % 32], want);
          break;
        }
      }
      if (read.read_data.size() != 2) env->fail("%s: DMA read returned %zu beats, expected 2", name, read.read_data.size());
    }
    printf("LATE %s late SnpRespData %llu cycles after the SnpUnique, second operation done %llu cycles after it\n", name,
           (unsigned long long)(late - watch.snoop), (unsigned long long)(done > late ? done - late : 0));
  });
}

// ----------------------------------------------------------------------------
// A far atomic and a DMA write sharing one SnpUnique, answered late
// ----------------------------------------------------------------------------
// The atomic and an 8-byte DMA write to the atomic's word reach the line a few
// cycles apart, in both orders, so that in some rounds both wait when the
// SnpUnique goes out. The sharer answers at once and the owner only after the
// first memory write of the line, which decides the order. The old value and
// the line read back must fit the order that the arrivals allow, or either
// order when both arrived before the SnpUnique.
constexpr int kMeetRounds = 5;
constexpr int kMeetLead   = 30;

void setup_meet_late(int slice) {
  watch.slice      = slice;
  env->sample_hook = watch_ports;
  wait_init();
  auto orders = std::make_shared<std::array<int, 3>>();
  for (int round = 0; round < kMeetRounds; round++) {
    uint64_t line    = late_line(slice, 60 + round);
    uint64_t other   = late_line((slice + 1) % kSlices, 70 + round);
    int      offset  = 3 * round - 6;
    uint64_t operand = 0x300 + static_cast<uint64_t>(round);
    auto     tag     = std::make_shared<int>(-1);
    auto     writes  = std::make_shared<int>(0);
    auto     written = std::make_shared<uint64_t>(0);
    steps.call([=] {
      watch       = Watch{};
      watch.line  = line;
      watch.slice = slice;
    });
    std::shared_ptr<LineData> held = held_line(line, other, false);
    steps.call([=] {
      *writes        = env->backing.writes_of[line];
      uint64_t start = env->cycle + kMeetLead;
      push_op(kRequester, make_op(Operation::WaitUntil, 0, 0, start + static_cast<uint64_t>(std::max(0, -offset))));
      push_op(kRequester, atomic(line, kAtomicAdd, kWord, operand, 10 + round));
      *tag = dma.write(round % 4, (line << 6) + kWord * 8, 0, 3, kBurstIncr);
      dma.bursts[static_cast<size_t>(*tag)].not_before = start + static_cast<uint64_t>(std::max(0, offset));
    });
    steps.until([=] { return env->backing.writes_of[line] > *writes; }, kLateWait, "the first memory write of the line before the owner's answer");
    steps.call([=] {
      *written = env->cycle;
      if (!env->cores[kOwner].holds(line) || watch.answer) env->fail("meet round %d: the owner answered before the first memory write", round);
      LineData atomic_line = *held;
      LineData io_line     = *held;
      atomic_line[kWord]   = apply(kAtomicAdd, (*held)[kWord], operand);
      io_line[kWord]       = dma_word(dma.bursts[static_cast<size_t>(*tag)], kWord);
      check_model("late_meet_owner", *held, {{"the atomic's new line", atomic_line}, {"the merged DMA line", io_line}});
      env->cores[kOwner].stores_held_until = 0;
    });
    steps.until(
        [=] { return atomic_result(kRequester, 10 + round) && dma.bursts[static_cast<size_t>(*tag)].done && env->cores[kOwner].quiet(); },
        5000, "the atomic and the DMA write of one round");
    int readback = program_signal();
    steps.call([=] {
      for (int word = 0; word < kWords; word++) push_op(kReader, load(line, word, 1000 * (round + 1) + word));
      push_op(kReader, make_op(Operation::Signal, 0, 0, 0, readback));
    });
    steps.then(signalled(readback));

    // The two outcomes of the specification's table
    steps.call([=] {
      const DmaBurst& burst = dma.bursts[static_cast<size_t>(*tag)];
      uint64_t        bytes = dma_word(burst, kWord);
      LineData        atomic_first = *held;
      LineData        io_first     = *held;
      atomic_first[kWord] = bytes;
      io_first[kWord]     = apply(kAtomicAdd, bytes, operand);
      uint64_t old_atomic_first = (*held)[kWord];
      uint64_t old_io_first     = bytes;

      LineData seen{};
      int      loaded = 0;
      for (const LoadResult& result : env->cores[kReader].loads)
        if (result.tag >= 1000 * (round + 1) && result.tag < 1000 * (round + 1) + kWords) {
          seen[static_cast<size_t>(result.tag % 1000)] = result.value;
          loaded++;
        }
      uint64_t old    = atomic_result(kRequester, 10 + round)->value;
      bool     first  = old == old_atomic_first && seen == atomic_first;
      bool     second = old == old_io_first && seen == io_first;
      uint64_t atomic_at = watch.request.count(kRequester) ? watch.request[kRequester] : 0;
      const char* rule   = "either order";
      if (watch.snoop && burst.issued_at > watch.snoop && atomic_at < watch.snoop) rule = "atomic first";
      if (watch.snoop && atomic_at > watch.snoop && burst.issued_at < watch.snoop) rule = "DMA write first";
      printf("MEET round %d DMA %+d cycles, s_req %llu AW %llu SnpUnique %llu memory write %llu owner's answer %llu, allowed %s: %s\n", round,
             offset, (unsigned long long)atomic_at, (unsigned long long)burst.issued_at, (unsigned long long)watch.snoop,
             (unsigned long long)*written, (unsigned long long)watch.answer, rule,
             first ? "atomic first" : second ? "DMA write first" : "neither order");
      if (loaded != kWords) env->fail("meet round %d: %d of %d words read back", round, loaded, kWords);
      if (watch.snoops != 1) env->fail("meet round %d: %d SnpUnique for the pair, expected exactly one", round, watch.snoops);
      if (!watch.answer || watch.answer < *written) env->fail("meet round %d: the owner's answer was not late", round);
      if ((!first && std::string(rule) == "atomic first") || (!second && std::string(rule) == "DMA write first"))
        env->fail("meet round %d: the result is not that of the order the arrivals fix (%s)", round, rule);
      if (!first && !second)
        env->fail("meet round %d: old value %016llx and word %016llx fit neither order (%016llx and %016llx atomic first, %016llx and %016llx DMA write first)",
                  round, (unsigned long long)old, (unsigned long long)seen[kWord], (unsigned long long)old_atomic_first,
                  (unsigned long long)atomic_first[kWord], (unsigned long long)old_io_first, (unsigned long long)io_first[kWord]);
      (*orders)[first ? 0 : 1]++;
      if (std::string(rule) == "either order") (*orders)[2]++;
    });
  }
  steps.call([=] {
    printf("MEET %d rounds atomic first, %d DMA write first, %d with both waiting at the SnpUnique\n", (*orders)[0], (*orders)[1],
           (*orders)[2]);
    if ((*orders)[2] == 0) env->fail("no round had both the atomic and the DMA write waiting when the SnpUnique went out");
  });
}

// ----------------------------------------------------------------------------
// A failed CAS written ahead of its AtomicData
// ----------------------------------------------------------------------------
// A DMA write leaves a known word in a line that no core holds. m_dat_ready is
// then held low while a CAS that must fail runs on that word, so its line,
// unchanged, is written to memory before the AtomicData can leave. The old
// value is the DMA word, and the line read back is the line after the DMA
// write.
constexpr uint64_t kCasHeld = 3000;

void setup_cas_held() {
  uint64_t line = late_line(3, 90);
  wait_init();
  auto tag    = std::make_shared<int>(-1);
  auto writes = std::make_shared<int>(0);
  auto image  = std::make_shared<LineData>(initial_line(line));
  steps.call([=] {
    *writes = env->backing.writes_of[line];
    *tag    = dma.write(2, (line << 6) + kWord * 8, 0, 3, kBurstIncr);
  });
  steps.until([=] { return dma.bursts[static_cast<size_t>(*tag)].done && env->backing.writes_of[line] > *writes; }, 5000,
              "the DMA write in memory");
  steps.call([=] {
    (*image)[kWord] = dma_word(dma.bursts[static_cast<size_t>(*tag)], kWord);
    *writes         = env->backing.writes_of[line];
    env->config.dat_ready = 0.0;
    Operation cas = atomic(line, kCas, kWord, 0x1234, 7);
    cas.compare   = ~(*image)[kWord];
    push_op(kRequester, cas);
  });
  steps.until([=] { return env->backing.writes_of[line] > *writes; }, kCasHeld, "the memory write of the CAS line while m_dat is held");
  steps.call([=] {
    if (atomic_result(kRequester, 7)) env->fail("late_cas_held: AtomicData arrived while m_dat_ready was low");
    env->config.dat_ready = 1.0;
  });
  steps.until([=] { return atomic_result(kRequester, 7) != nullptr; }, kCasHeld, "AtomicData once m_dat_ready rose");
  int readback = program_signal();
  steps.call([=] {
    const LoadResult* result = atomic_result(kRequester, 7);
    if (result->value != (*image)[kWord])
      env->fail("late_cas_held: AtomicData returned %016llx, expected the DMA word %016llx", (unsigned long long)result->value,
                (unsigned long long)(*image)[kWord]);
    for (int word = 0; word < kWords; word++) push_op(kReader, load(line, word, 200 + word));
    push_op(kReader, make_op(Operation::Signal, 0, 0, 0, readback));
  });
  steps.then(signalled(readback));
  steps.call([=] {
    int loaded = 0;
    for (const LoadResult& result : env->cores[kReader].loads) {
      if (result.tag < 200 || result.tag >= 200 + kWords) continue;
      loaded++;
      if (result.value != (*image)[result.tag - 200])
        env->fail("late_cas_held: word %d read back as %016llx, expected %016llx after a failed CAS", result.tag - 200,
                  (unsigned long long)result.value, (unsigned long long)(*image)[result.tag - 200]);
    }
    if (loaded != kWords) env->fail("late_cas_held: %d of %d words read back", loaded, kWords);
  });
}

constexpr Limits kLateLimits{60000, 20000};

void configure_late(Config& config) { config.hold_prob = 1.0; }

TestCase late_case(const char* name, First first, Behind behind, int slice, std::vector<const char*> covers, bool shared = false) {
  auto setup = [=] { setup_late(name, first, behind, slice, shared); };
  return scenario_frame(name, setup, covers, kLateLimits, configure_late);
}

}  // namespace

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
void add_late_tests(std::vector<TestCase>& tests) {
  const char* atomic_late = "SnpRespData to the SnpUnique of an atomic after its AtomicData";
  tests.push_back(late_case("late_atomic_owner", First::Atomic, Behind::None, 2, {atomic_late}));
  tests.push_back(late_case("late_atomic_dma", First::Atomic, Behind::Dma, 3, {atomic_late}));
  tests.push_back(late_case("late_atomic_atomic", First::Atomic, Behind::Atomic, 4, {atomic_late}));
  tests.push_back(late_case("late_atomic_writeback", First::Atomic, Behind::WriteBack, 5, {atomic_late, "WriteBack stale", "snoop invalidates a writeback buffer entry"}));
  tests.push_back(late_case("late_dma_atomic", First::Dma, Behind::Atomic, 6, {"late SnpRespData to an I/O write snoop"}));
  tests.push_back(late_case("late_shared_atomic", First::Atomic, Behind::Dma, 7, {atomic_late}, true));
  tests.push_back(late_case("late_shared_dma", First::Dma, Behind::Atomic, 0, {"late SnpRespData to an I/O write snoop"}, true));

  auto configure_meet = [](Config& config) {
    configure_late(config);
    config.mem_jitter = 0;
  };
  tests.push_back(scenario_frame("late_meet_owner", [] { setup_meet_late(1); }, {"SnpUnique of an atomic or a partial I/O write"}, kLateLimits,
                                 configure_meet));
  tests.push_back(scenario_frame("late_cas_held", setup_cas_held, {"atomic line written before its AtomicData"}, kLateLimits, configure_late));
}
