// ============================================================================
// tb_proto.cpp
// Shared steps and port log of the PROTO tests
// ============================================================================
#include "tb_proto.h"

#include <cstdio>

#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"

// ----------------------------------------------------------------------------
// Programs, loads and tests
// ----------------------------------------------------------------------------
void wait_init() { steps.until([] { return env->crossbar.all_initialized(); }, 20000, "initialization"); }

int start_signal() {
  int id = program_signal();
  steps.call([id] { env->signals.insert(id); });
  return id;
}

const LoadResult* find_load(int core, int tag) {
  for (const LoadResult& result : env->cores[core].loads)
    if (result.tag == tag) return &result;
  return nullptr;
}

void expect_value(const char* what, uint64_t got, uint64_t want) {
  if (got != want) env->flag("%s: %016llx, expected %016llx", what, (unsigned long long)got, (unsigned long long)want);
}

void expect_load(int core, int tag, uint64_t want, const char* what) {
  const LoadResult* result = find_load(core, tag);
  if (!result)
    env->flag("%s: core %d has no load tagged %d", what, core, tag);
  else
    expect_value(what, result->value, want);
}

void forge_response(int slice, int opcode, int htid, int source) {
  InResponse response;
  response.opcode = opcode;
  response.htid   = htid;
  response.source = source;
  response.stray  = true;
  env->crossbar.send_response(source, slice, response);
}

// ----------------------------------------------------------------------------
// PROTO record and count
// ----------------------------------------------------------------------------
ProtoRecord decode_record(uint32_t data) {
  ProtoRecord record;
  record.raw      = data;
  record.valid    = data & 1;
  record.overflow = data >> 1 & 1;
  record.unit     = static_cast<int>(data >> 2 & 15);
  record.syndrome = static_cast<int>(data >> 6 & 255);
  record.htid     = static_cast<int>(data >> 14 & 255);
  record.named    = data >> 27 & 1;
  return record;
}

void ProtoSlice::print(const char* what, const ProtoRecord& record) const {
  printf("%s %-44s REC_INFO %08x unit %d syndrome %d htid %d%s%s%s\n", prefix, what, record.raw, record.unit, record.syndrome, record.htid,
         record.valid ? " valid" : "", record.overflow ? " overflow" : "", record.named ? " named" : "");
}

void ProtoSlice::expect_record(int unit, int code, bool overflow, std::function<int()> htid, const char* what) const {
  ProtoSlice at = *this;
  steps.wait(100);
  steps.read(rec_info(slice, kErrProto), [=](uint32_t data, bool error, int) {
    ProtoRecord record = decode_record(data);
    at.print(what, record);
    if (error || !record.valid || record.overflow != overflow || record.unit != unit || record.syndrome != code)
      env->flag("%s: PROTO record %08x, expected valid, overflow %d, unit %d, syndrome %d", what, data, overflow, unit, code);
    else if (!htid && record.named)
      env->flag("%s: PROTO record %08x names htid %d, expected HTID_VALID clear", what, data, record.htid);
    else if (htid && (!record.named || record.htid != htid()))
      env->flag("%s: PROTO record %08x names htid %d%s, expected htid %d", what, data, record.htid, record.named ? "" : " (HTID_VALID clear)",
                htid());
  });
  if (irq)
    steps.read(kRegIrqRaw, [what](uint32_t data, bool, int) {
      if (!(data >> kErrProto & 1)) env->flag("%s: IRQ_RAW %03x without the PROTO bit", what, data);
    });
  steps.write(rec_info(slice, kErrProto), 1);
}

void ProtoSlice::expect_count(uint32_t want, const char* when) const {
  ProtoSlice at = *this;
  steps.read(err_count(slice, kErrProto), [=](uint32_t data, bool error, int) {
    printf("%s PROTO COUNT %u %s, expected %u\n", at.prefix, data, when, want);
    if (error || data != want) env->flag("PROTO count of slice %d is %u %s, expected %u", at.slice, data, when, want);
  });
}

void ProtoSlice::expect_quiet_end(int count) const {
  ProtoSlice at = *this;
  steps.until([at] { return env->crossbar.idle() && env->memory[at.slice].idle(); }, 5000, "the slice to go idle");
  steps.wait(40);
  if (count >= 0) expect_count(static_cast<uint32_t>(count), "at the end");
  steps.read(rec_info(slice, kErrProto), [](uint32_t data, bool, int) {
    if (data & 1) env->flag("PROTO record %08x made after the last expected refusal", data);
  });
  if (!credits) return;

  // Every credit back
  steps.call([at] {
    const Crossbar& crossbar = env->crossbar;
    int             k        = at.slice;
    printf("%s credits s_req %d s_rsp %d s_dat %d\n", at.prefix, crossbar.request_credits(k), crossbar.response_credits(k), crossbar.data_credits(k));
    if (crossbar.request_credits(k) != kReqCredits[kClassRead] || crossbar.response_credits(k) != kRspCredits || crossbar.data_credits(k) != kDatCredits)
      env->flag("slice %d holds back credits: s_req %d of %d, s_rsp %d of %d, s_dat %d of %d", k, crossbar.request_credits(k), kReqCredits[kClassRead],
                crossbar.response_credits(k), kRspCredits, crossbar.data_credits(k), kDatCredits);
  });
}

// ----------------------------------------------------------------------------
// Handshakes of one slice
// ----------------------------------------------------------------------------
void SliceLog::sample() {
  if (env->in_reset) return;
  Vcvh_top* top = env->top;
  int       k   = slice;
  uint64_t  now = env->cycle;

  // Requests and snoops
  if (PORT_GET(s_req_valid, k, 1) && PORT_GET(s_req_ready, k, 1))
    requests.push_back({now, static_cast<int>(PORT_GET(s_req_opcode, k, 4)), static_cast<int>(PORT_GET(s_req_txn, k, 8)),
                        static_cast<int>(PORT_GET(s_req_src, k, 5)), PORT_GET(s_req_addr, k, 48) >> 6});
  if (PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1))
    snoops.push_back({now, static_cast<int>(PORT_GET(m_snp_opcode, k, 3)), static_cast<int>(PORT_GET(m_snp_htid, k, kHtidBits)), -1,
                      PORT_GET(m_snp_addr, k, 48) >> 6, static_cast<uint32_t>(PORT_GET(m_snp_targets, k, 32))});

  // Answers, two slots a transfer
  if (PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1)) {
    int slots = static_cast<int>(get_field(top->s_rsp_slot_valid, k * 2, 2));
    int count = (slots & 1) + (slots >> 1 & 1);
    for (int slot = 0; slot < 2; slot++) {
      int lane = k * 2 + slot;
      if (!(slots >> slot & 1)) continue;
      Message message{now, static_cast<int>(get_field(top->s_rsp_opcode, lane * 2, 2)),
                      static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits)),
                      static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5))};
      message.slot  = slot;
      message.slots = count;
      answers.push_back(message);
      if (report) {
        printf("%s s_rsp at %llu slot %d of %d: opcode %d htid %d core %d\n", report, (unsigned long long)now, slot, count, message.opcode,
               message.htid, message.core);
        fflush(stdout);
      }
    }
    if (report && count == 2) {
      const Message& first  = answers[answers.size() - 2];
      const Message& second = answers.back();
      if (first.core == second.core && first.htid == second.htid) env->cover("two answers from one core to one entry in one transfer");
    }
  }

  // Data answers
  if (PORT_GET(s_dat_valid, k, 1) && PORT_GET(s_dat_ready, k, 1)) {
    if (PORT_GET(s_dat_beat, k, 1) == 0) {
      Message message{now, static_cast<int>(PORT_GET(s_dat_opcode, k, 1)), static_cast<int>(PORT_GET(s_dat_htid, k, kHtidBits)),
                      static_cast<int>(PORT_GET(s_dat_src, k, 5)), PORT_GET(s_dat_addr, k, 48) >> 6};
      data.push_back(message);
      if (report)
        printf("%s s_dat at %llu: opcode %d htid %d core %d line %011llx dirty %d poison %d\n", report, (unsigned long long)now, message.opcode,
               message.htid, message.core, (unsigned long long)message.line, static_cast<int>(PORT_GET(s_dat_dirty, k, 1)),
               static_cast<int>(PORT_GET(s_dat_poison, k, 1)));
    } else if (!data.empty()) {
      data.back().last = now;
    }
    if (report && !data.empty()) {
      const Message& message = data.back();
      for (const Message& answer : answers)
        if (answer.cycle == now && answer.core == message.core && answer.htid == message.htid)
          env->cover("s_rsp and s_dat answers from one core to one entry in one cycle");
    }
  }

  // Replies and data to the cores
  if (PORT_GET(m_rsp_valid, k, 1) && PORT_GET(m_rsp_ready, k, 1))
    replies.push_back({now, static_cast<int>(PORT_GET(m_rsp_opcode, k, 3)), static_cast<int>(PORT_GET(m_rsp_htid, k, kHtidBits)),
                       static_cast<int>(PORT_GET(m_rsp_tgt, k, 5))});
  if (PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1)) {
    if (PORT_GET(m_dat_beat, k, 1) == 0)
      beats.push_back({now, static_cast<int>(PORT_GET(m_dat_opcode, k, 1)), static_cast<int>(PORT_GET(m_dat_htid, k, kHtidBits)),
                       static_cast<int>(PORT_GET(m_dat_tgt, k, 5))});
    if (outbound)
      for (int word = 0; word < 4; word++) outbound("m_dat", get_field(top->m_dat_data, k * 256 + word * 64, 64));
  }

  // Memory
  if (PORT_GET(m_axi_arvalid, k, 1) && PORT_GET(m_axi_arready, k, 1))
    reads.push_back({now, 0, static_cast<int>(PORT_GET(m_axi_arid, k, 7)), -1, PORT_GET(m_axi_araddr, k, 48) >> 6});
  if (PORT_GET(m_axi_awvalid, k, 1) && PORT_GET(m_axi_awready, k, 1))
    writes.push_back({now, 0, static_cast<int>(PORT_GET(m_axi_awid, k, 7)), -1, PORT_GET(m_axi_awaddr, k, 48) >> 6});
  if (outbound && PORT_GET(m_axi_wvalid, k, 1) && PORT_GET(m_axi_wready, k, 1))
    for (int word = 0; word < 4; word++) outbound("m_axi W", get_field(top->m_axi_wdata, k * 256 + word * 64, 64));
}

uint64_t first_of(const std::vector<Message>& list, const Match& match) {
  for (const Message& message : list)
    if (match(message)) return message.cycle;
  return 0;
}

const Message* find_first(const std::vector<Message>& list, const Match& match) {
  for (const Message& message : list)
    if (match(message)) return &message;
  return nullptr;
}

uint64_t SliceLog::answer_at(int core, int htid, int opcode, uint64_t after) const {
  return first_of(answers, [=](const Message& m) { return m.core == core && m.htid == htid && m.opcode == opcode && m.cycle > after; });
}

uint64_t SliceLog::data_at(int core, int htid, uint64_t after) const {
  return first_of(data, [=](const Message& m) { return m.core == core && m.htid == htid && m.opcode == kSnpRespData && m.cycle > after; });
}

// As data_at, from the last beat
uint64_t SliceLog::data_done_at(int core, int htid, uint64_t after) const {
  const Message* done = find_first(data, [=](const Message& m) { return m.core == core && m.htid == htid && m.opcode == kSnpRespData && m.last > after; });
  return done ? done->last : 0;
}

// First message that serves a request from a core: a snoop of its line, a
// reply or data to the core, or a memory read of the line
uint64_t SliceLog::served_at(int core, uint64_t line, uint64_t after) const {
  uint64_t first = 0;
  auto     take  = [&](uint64_t cycle) {
    if (cycle && (!first || cycle < first)) first = cycle;
  };
  take(first_of(replies, [=](const Message& m) { return m.core == core && m.cycle > after; }));
  take(first_of(beats, [=](const Message& m) { return m.core == core && m.cycle > after; }));
  take(first_of(snoops, [=](const Message& m) { return m.line == line && m.cycle > after; }));
  take(first_of(reads, [=](const Message& m) { return m.line == line && m.cycle > after; }));
  return first;
}

std::shared_ptr<SliceLog> watch_slice(int slice) {
  auto log         = std::make_shared<SliceLog>();
  log->slice       = slice;
  env->sample_hook = [log] { log->sample(); };
  return log;
}

// ----------------------------------------------------------------------------
// Requester obligation 12 at the ports
// ----------------------------------------------------------------------------
RequesterMonitor requester_monitor;
CoreBreach       core_breach = CoreBreach::None;
int              breach_core = -1;

void RequesterMonitor::reset() {
  if (!attached_) {
    attached_ = true;
    env->io_sample.push_back([this](Vcvh_top* top) { sample(top); });
  }
  waiting_.clear();
  forwards_.clear();
  owed_.clear();
  reset_end_ = env->reset_end;
}

void RequesterMonitor::report(int core, bool ack, const std::string& text) {
  if (!expect_breach) {
    env->fail("requester: %s", text.c_str());
    return;
  }
  breaches.push_back({env->cycle, core, ack, errors_, text});
  printf("REQUESTER cycle %llu: %s\n", (unsigned long long)env->cycle, text.c_str());
}

void RequesterMonitor::request(int slice, int core, int txn, int opcode, uint64_t line) {
  for (const auto& [key, owed] : owed_)
    if (std::get<0>(key) == core && std::get<1>(key) == slice && owed.line == line && opcode < kAtomic) {
      env->cover("request sent before the CompAck of the previous one to its line");
      break;
    }

  Waiting entry;
  entry.slice  = slice;
  entry.opcode = opcode;
  entry.line   = line;
  entry.since  = env->cycle;
  auto found   = waiting_.find({core, txn});
  if (found == waiting_.end()) {
    waiting_[{core, txn}] = entry;
    return;
  }
  Waiting& old = found->second;
  if (old.retried && old.opcode == opcode && old.line == line) {
    old.retried = false;
    old.slice   = slice;
    return;
  }

  // The request under a Fwd snoop is kept with the snoop until its answer
  if (old.forwarding) {
    for (auto& [key, forward] : forwards_)
      if (forward.core == core && forward.txn == txn && !forward.reused) {
        forward.reused    = true;
        forward.reused_at = env->cycle;
      }
    old = entry;
    return;
  }

  char text[320];
  snprintf(text, sizeof text,
           "core %d sent %s for line %011llx to slice %d with txn %d while its %s for line %011llx, sent at cycle %llu, still waits for "
           "%s (requester obligation 12)",
           core, request_name(opcode), (unsigned long long)line, slice, txn, request_name(old.opcode), (unsigned long long)old.line,
           (unsigned long long)old.since, old.retried ? "its resend after RetryAck" : "its completion");
  report(core, false, text);
  old = entry;
}

// The completion has left the home. A CompAck is owed after CompData and
// CompUpgrade unless it has already arrived.
void RequesterMonitor::completed(int slice, int core, int txn, int htid, bool acked) {
  auto found = waiting_.find({core, txn});
  if (found == waiting_.end()) return;
  if (!acked) owed_[std::make_tuple(core, slice, htid)] = {found->second.opcode, txn, found->second.line, env->cycle, false};
  waiting_.erase(found);
}

void RequesterMonitor::snoop(int slice, int opcode, uint32_t targets, int htid, int core, int txn) {
  if (opcode != kSnpSharedFwd && opcode != kSnpUniqueFwd) return;
  auto found = waiting_.find({core, txn});
  if (found == waiting_.end() || found->second.slice != slice || found->second.retried) return;
  found->second.forwarding = true;
  Forward forward;
  forward.opcode           = opcode;
  forward.core             = core;
  forward.txn              = txn;
  forward.wait             = targets;
  forward.request          = found->second;
  forwards_[{slice, htid}] = forward;
}

void RequesterMonitor::answer(int slice, int core, int opcode, int htid) {
  auto forward = forwards_.find({slice, htid});
  if (opcode == kCompAck) {
    owed_.erase(std::make_tuple(core, slice, htid));
    if (forward != forwards_.end() && forward->second.core == core) forward->second.acked = true;
    return;
  }
  if (forward == forwards_.end() || !(forward->second.wait >> core & 1)) return;
  Forward& f = forward->second;
  f.wait &= ~(1u << core);
  if (opcode == kSnpRespFwded) f.forwarded = true;
  if (f.wait) return;

  // Every target has answered
  auto request = waiting_.find({f.core, f.txn});
  if (f.forwarded && !f.reused) {
    completed(slice, f.core, f.txn, htid, f.acked);
  } else if (f.forwarded) {
    if (!f.acked) owed_[std::make_tuple(f.core, slice, htid)] = {f.request.opcode, f.txn, f.request.line, env->cycle, false};
  } else if (f.reused) {
    char text[320];
    snprintf(text, sizeof text,
             "core %d used txn %d again at cycle %llu while its %s for line %011llx, sent at cycle %llu, still waited for its completion, "
             "because the %s of htid %d forwarded nothing (requester obligation 12)",
             f.core, f.txn, (unsigned long long)f.reused_at, request_name(f.request.opcode), (unsigned long long)f.request.line,
             (unsigned long long)f.request.since, snoop_name(f.opcode), htid);
    report(f.core, false, text);
  } else if (request != waiting_.end()) {
    request->second.forwarding = false;
  }
  forwards_.erase(forward);
}

// The home serves a later request of the core for the line only after the
// CompAck, so a CompAck that waited for that request would never come
void RequesterMonitor::check_acks() {
  for (auto& [key, owed] : owed_) {
    if (owed.reported || env->cycle - owed.since <= ack_limit) continue;
    auto [core, slice, htid] = key;
    const Waiting* later     = nullptr;
    int            later_txn = 0;
    for (const auto& [request, entry] : waiting_)
      if (request.first == core && entry.slice == slice && entry.line == owed.line && entry.since > owed.since &&
          (!later || entry.since < later->since)) {
        later     = &entry;
        later_txn = request.second;
      }
    if (!later || env->cycle - later->since <= ack_limit) continue;
    owed.reported = true;
    char text[400];
    snprintf(text, sizeof text,
             "core %d has owed the CompAck of htid %d at slice %d since cycle %llu, the completion of its %s txn %d for line %011llx, "
             "while its %s txn %d for the line has waited behind it for %llu cycles (requester obligation 12)",
             core, htid, slice, (unsigned long long)owed.since, request_name(owed.opcode), owed.txn, (unsigned long long)owed.line,
             request_name(later->opcode), later_txn, (unsigned long long)(env->cycle - later->since));
    report(core, true, text);
  }
}

// Requests first, so that a txn used again in the cycle of its completion
// counts as used while it waited
void RequesterMonitor::sample(Vcvh_top* top) {
  if (env->reset_end != reset_end_) reset();
  for (int k = 0; k < kSlices; k++)
    if (PORT_GET(s_req_valid, k, 1) && PORT_GET(s_req_ready, k, 1))
      request(k, static_cast<int>(PORT_GET(s_req_src, k, 5)), static_cast<int>(PORT_GET(s_req_txn, k, 8)),
              static_cast<int>(PORT_GET(s_req_opcode, k, 4)), PORT_GET(s_req_addr, k, 48) >> 6);

  for (int k = 0; k < kSlices; k++) {
    if (PORT_GET(s_rsp_valid, k, 1) && PORT_GET(s_rsp_ready, k, 1))
      for (int slot = 0; slot < 2; slot++) {
        int lane = k * 2 + slot;
        if (!get_field(top->s_rsp_slot_valid, lane, 1)) continue;
        answer(k, static_cast<int>(get_field(top->s_rsp_src, lane * 5, 5)), static_cast<int>(get_field(top->s_rsp_opcode, lane * 2, 2)),
               static_cast<int>(get_field(top->s_rsp_htid, lane * kHtidBits, kHtidBits)));
      }

    if (PORT_GET(m_snp_valid, k, 1) && PORT_GET(m_snp_ready, k, 1))
      snoop(k, static_cast<int>(PORT_GET(m_snp_opcode, k, 3)), static_cast<uint32_t>(PORT_GET(m_snp_targets, k, 32)),
            static_cast<int>(PORT_GET(m_snp_htid, k, kHtidBits)), static_cast<int>(PORT_GET(m_snp_fwd_core, k, 5)),
            static_cast<int>(PORT_GET(m_snp_fwd_txn, k, 8)));

    if (PORT_GET(m_rsp_valid, k, 1) && PORT_GET(m_rsp_ready, k, 1)) {
      int opcode = static_cast<int>(PORT_GET(m_rsp_opcode, k, 3));
      int core   = static_cast<int>(PORT_GET(m_rsp_tgt, k, 5));
      int txn    = static_cast<int>(PORT_GET(m_rsp_txn, k, 8));
      int htid   = static_cast<int>(PORT_GET(m_rsp_htid, k, kHtidBits));
      auto found = waiting_.find({core, txn});
      if (opcode == kRetryAck && found != waiting_.end()) found->second.retried = true;
      if (opcode == kComp || opcode == kCompUpgrade) completed(k, core, txn, htid, opcode == kComp);
    }

    // CompData completes with its second beat, AtomicData with its only one
    if (PORT_GET(m_dat_valid, k, 1) && PORT_GET(m_dat_ready, k, 1)) {
      bool atomic = PORT_GET(m_dat_opcode, k, 1) == kAtomicData;
      if (atomic || PORT_GET(m_dat_beat, k, 1) == 1)
        completed(k, static_cast<int>(PORT_GET(m_dat_tgt, k, 5)), static_cast<int>(PORT_GET(m_dat_txn, k, 8)),
                  static_cast<int>(PORT_GET(m_dat_htid, k, kHtidBits)), atomic);
    }
  }

  if (env->cycle % 16 == 0) check_acks();
  errors_ = env->errors + env->soft_errors;
}
