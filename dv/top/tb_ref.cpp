// ============================================================================
// tb_ref.cpp
// Transaction-level reference model and shadow memory
// ============================================================================
#include "tb.h"

void Reference::reset() {
  shadow.clear();
  lines_.clear();
  by_txn_.clear();
  by_htid_.clear();
  recalls_.clear();
  inv_sets_.clear();
  filled_.clear();
  for (auto& core : retries_)
    for (auto& slice : core)
      for (int& count : slice) count = 0;
  for (int& count : active_) count = 0;
}

void Reference::resync_shadow() { reset(); }

Reference::Shadow& Reference::shadow_of(uint64_t line) {
  auto found = shadow.find(line);
  if (found != shadow.end()) return found->second;
  Shadow& entry = shadow[line];
  entry.data    = env->backing.read(line);
  entry.poison  = env->backing.poisoned.count(line) != 0;
  return entry;
}

bool Reference::idle() const {
  if (!recalls_.empty() || !inv_sets_.empty()) return false;
  for (const auto& [line, state] : lines_)
    if (!state.queue.empty() || !state.pending_writes.empty()) return false;
  return true;
}

std::string Reference::describe(const Transaction& transaction) const {
  char buffer[320];
  snprintf(buffer, sizeof buffer,
           "%s line %011llx core %d txn %d slice %d accepted at %llu htid %d (snoops sent %08x/%08x, waiting %08x/%08x, "
           "grant %d data %d comp %d go %d writedata %d ack %d forwarded %d)",
           request_name(transaction.request.opcode), (unsigned long long)transaction.request.line, transaction.request.source,
           transaction.request.txn, transaction.slice, (unsigned long long)transaction.accepted, transaction.htid,
           transaction.invalidate_sent, transaction.forward_sent, transaction.invalidate_wait, transaction.forward_wait,
           transaction.grant_sent, transaction.data_sent, transaction.comp_sent, transaction.go_sent, transaction.write_data,
           transaction.acked, transaction.forwarded);
  return buffer;
}

std::string Reference::describe_oldest(uint64_t& accepted) const {
  std::string text;
  accepted = ~0ull;
  for (const auto& [key, transaction] : by_txn_) {
    if (transaction->accepted < accepted) {
      accepted = transaction->accepted;
      text     = describe(*transaction) + (transaction->head ? "" : " (queued behind an earlier request or a recall)");
    }
  }
  for (const auto& [key, recall] : recalls_) {
    if (recall.started >= accepted) continue;
    char buffer[160];
    snprintf(buffer, sizeof buffer, "recall of line %011llx slice %d htid %d started at %llu (sent %08x of %08x, waiting %08x)",
             (unsigned long long)recall.line, recall.slice, recall.htid, (unsigned long long)recall.started, recall.sent, recall.present,
             recall.wait);
    accepted = recall.started;
    text     = buffer;
  }
  return text;
}

// ----------------------------------------------------------------------------
// Transaction table
// ----------------------------------------------------------------------------
void Reference::start(LineState& state, TransactionPtr transaction) {
  Transaction&     t        = *transaction;
  const Directory& dir      = state.directory;
  int              source   = t.request.source;
  uint32_t         self     = 1u << source;
  uint32_t         others   = dir.present & ~self;
  int              opcode   = t.request.opcode;
  t.head                    = true;
  t.next                    = dir;
  t.reply                   = kReplyComp;
  t.memory_states           = 0;
  t.upgrade_dirty           = false;
  t.invalidate_mask         = 0;
  t.forward_op              = -1;
  t.forward_mask            = 0;

  env->stats.lookups++;
  if (dir.state != kDirI) env->stats.sf_hits++;

  if (opcode == kMakeUnique && !(dir.present & self)) {
    opcode = kReadUnique;
    env->cover("MakeUnique served as ReadUnique");
  }
  switch (opcode) {
    case kReadShared:
      if (dir.state == kDirI || others == 0) {
        // The table gives E; the rule on memory states gives S unless the state was I
        env->cover("ReadShared on I or P-R empty");
        t.reply         = kReplyMemory;
        t.memory_states = dir.state == kDirI ? (1u << kGrantE) : ((1u << kGrantE) | (1u << kGrantS));
        t.next          = {kDirU, self, source};
      } else if (dir.state == kDirS) {
        env->cover("ReadShared on S");
        t.reply         = kReplyForward;
        t.memory_states = 1u << kGrantS;
        t.forward_op    = kSnpSharedFwd;
        t.forward_mask  = 1u << lowest_core(others);
        t.next          = {kDirS, dir.present | self, dir.owner};
      } else if (dir.state == kDirU) {
        int holder      = lowest_core(others);
        env->cover("ReadShared on U");
        t.reply         = kReplyForward;
        t.memory_states = 1u << kGrantS;
        t.forward_op    = kSnpSharedFwd;
        t.forward_mask  = 1u << holder;
        t.next          = {kDirO, (1u << holder) | self, holder};
      } else if (dir.owner != source) {
        env->cover("ReadShared on O, F not R");
        t.reply         = kReplyForward;
        t.memory_states = 1u << kGrantS;
        t.forward_op    = kSnpSharedFwd;
        t.forward_mask  = 1u << dir.owner;
        t.next          = {kDirO, dir.present | self, dir.owner};
      } else {
        env->cover("ReadShared on O, F = R");
        t.reply         = kReplyMemory;
        t.memory_states = 1u << kGrantS;
        t.next          = {kDirO, dir.present | self, dir.owner};
      }
      break;
    case kReadUnique:
      t.memory_states = 1u << kGrantE;
      t.next          = {kDirU, self, source};
      if (dir.state == kDirI || others == 0) {
        env->cover("ReadUnique on I or P-R empty");
        t.reply = kReplyGrant;
      } else {
        env->cover(popcount(others) == 1 ? "ReadUnique with one other holder" : "ReadUnique with two or more other holders");
        int forwarder = lowest_core(others);
        if (dir.state == kDirO && dir.owner != source) forwarder = dir.owner;
        t.reply           = kReplyForward;
        t.forward_op      = kSnpUniqueFwd;
        t.forward_mask    = 1u << forwarder;
        t.invalidate_mask = others & ~t.forward_mask;
      }
      break;
    case kMakeUnique:
      env->cover(dir.state == kDirO ? "MakeUnique R in P, state O" : "MakeUnique R in P");
      t.reply           = kReplyUpgrade;
      t.upgrade_dirty   = dir.state == kDirO;
      t.invalidate_mask = others;
      t.next            = {kDirU, self, source};
      break;
    case kWriteBack:
      if ((dir.state == kDirU || dir.state == kDirO) && (dir.present & self)) {
        env->cover(dir.state == kDirU ? "WriteBack on U" : "WriteBack on O");
        t.reply = kReplyWriteBack;
        if (dir.state == kDirU || others == 0)
          t.next = {kDirI, 0, 0};
        else
          t.next = {kDirS, others, dir.owner};
      } else {
        env->cover("WriteBack stale");
        t.reply = kReplyComp;
      }
      break;
    case kEvict:
      t.reply = kReplyComp;
      env->cover(!(dir.present & self) ? "Evict R not in P" : (dir.state == kDirO && dir.owner == source ? "Evict R = F in O" : "Evict R in P"));
      if (dir.present & self) {
        t.next.present = others;
        if (others == 0)
          t.next = {kDirI, 0, 0};
        else if (dir.state == kDirO && dir.owner == source)
          t.next.state = kDirS;
      }
      break;
    default:
      env->fail("reference: request opcode %d not supported in this build", opcode);
  }
}

bool Reference::expects_ack(const Transaction& t) const {
  return t.reply == kReplyMemory || t.reply == kReplyGrant || t.reply == kReplyForward || t.reply == kReplyUpgrade;
}

bool Reference::complete(const Transaction& t) const {
  if (t.invalidate_sent != t.invalidate_mask || t.invalidate_wait) return false;
  if (t.forward_sent != t.forward_mask || t.forward_wait) return false;
  switch (t.reply) {
    case kReplyMemory:    return t.data_sent && t.acked;
    case kReplyGrant:     return t.grant_sent && t.data_sent && t.acked;
    case kReplyForward:   return (t.forwarded || t.data_sent) && t.acked;
    case kReplyUpgrade:   return t.comp_sent && t.acked;
    case kReplyWriteBack: return t.go_sent && t.write_data && t.comp_sent;
    case kReplyComp:      return t.comp_sent;
  }
  return false;
}

void Reference::try_retire(uint64_t line) {
  LineState& state = lines_[line];
  while (!state.queue.empty() && state.queue.front()->head && complete(*state.queue.front())) {
    TransactionPtr t = state.queue.front();
    state.queue.pop_front();
    if (t->acked && t->reply == kReplyForward && !t->forwarded && !t->data_sent)
      env->fail("reference: %s acknowledged with no data sent", describe(*t).c_str());
    write_directory(t->request.line, state, t->next);
    state.under_grant = false;
    by_txn_.erase({t->request.source, t->request.txn});
    if (t->htid >= 0) {
      auto owner = by_htid_.find({t->slice, t->htid});
      if (owner != by_htid_.end() && owner->second == t) by_htid_.erase(owner);
    }
    active_[t->slice]--;
    if (state.queue.empty()) state.quiet_since = env->cycle;
    if (!state.queue.empty() && !state.recalling) start(state, state.queue.front());
  }
}

// A transaction that has produced no message can still be ordered after a
// recall of its line, because its tracker has not been looked up yet.
bool Reference::started(const Transaction& t) const {
  return t.htid >= 0 || t.grant_sent || t.data_sent || t.comp_sent || t.go_sent || t.memory_reads || t.invalidate_sent ||
         t.forward_sent;
}

void Reference::write_directory(uint64_t line, LineState& state, const Directory& next) {
  state.directory = next;
  auto key        = std::make_pair(line_slice(line), line_set(line));
  if (next.state == kDirI) {
    auto found = filled_.find(key);
    if (found != filled_.end()) found->second.erase(line);
    return;
  }
  std::set<uint64_t>& ways = filled_[key];
  ways.insert(line);
  if (static_cast<int>(ways.size()) > kWays)
    env->fail("reference: slice %d set %d holds %zu lines after line %011llx was added", key.first, key.second, ways.size(),
              (unsigned long long)line);
}

// ----------------------------------------------------------------------------
// Lookups by transaction and by home ID
// ----------------------------------------------------------------------------
Reference::TransactionPtr Reference::by_txn(int core, int txn, const char* what) {
  auto found = by_txn_.find({core, txn});
  if (found == by_txn_.end()) {
    env->fail("reference: %s to core %d txn %d, which has no accepted request", what, core, txn);
    return nullptr;
  }
  if (!found->second->head) {
    env->fail("reference: %s for %s before the earlier request to the line finished", what, describe(*found->second).c_str());
    return nullptr;
  }
  return found->second;
}

Reference::TransactionPtr Reference::by_htid(int slice, int htid, const char* what) {
  auto found = by_htid_.find({slice, htid});
  if (found == by_htid_.end()) {
    env->fail("reference: %s quoting htid %d at slice %d, which names no live transaction", what, htid, slice);
    return nullptr;
  }
  return found->second;
}

void Reference::bind_htid(TransactionPtr t, int htid, const char* what) {
  // Only WriteDataGo may name a victim entry, which then takes the WriteData
  bool writeback = t->request.opcode == kWriteBack && std::string(what) == "WriteDataGo";
  if ((htid & 64) && !writeback) env->fail("reference: %s carries victim htid %d for %s", what, htid, describe(*t).c_str());
  if (t->htid < 0) {
    auto found = by_htid_.find({t->slice, htid});
    if (found != by_htid_.end() && found->second != t)
      env->fail("reference: htid %d given to %s while %s still holds it", htid, describe(*t).c_str(), describe(*found->second).c_str());
    t->htid                    = htid;
    by_htid_[{t->slice, htid}] = t;
  } else if (t->htid != htid) {
    env->fail("reference: %s carries htid %d, earlier messages of %s used %d", what, htid, describe(*t).c_str(), t->htid);
  }
}

// ----------------------------------------------------------------------------
// Home inputs
// ----------------------------------------------------------------------------
void Reference::on_accept(int slice, const Request& request) {
  if (line_slice(request.line) != slice) env->fail("reference: request for line %011llx reached slice %d", (unsigned long long)request.line, slice);
  if (by_txn_.count({request.source, request.txn})) {
    env->fail("reference: core %d txn %d accepted twice", request.source, request.txn);
    return;
  }
  auto t          = std::make_shared<Transaction>();
  t->request      = request;
  t->slice        = slice;
  t->accepted     = env->cycle;
  t->idle_slice   = active_[slice] == 0;
  by_txn_[{request.source, request.txn}] = t;
  active_[slice]++;
  LineState& state = lines_[request.line];
  if (state.under_grant) env->cover("request to a line under a permission-only grant");
  if (state.recalling) env->cover("request to a line in recall");
  state.queue.push_back(t);
  if (state.queue.size() == 1 && !state.recalling) start(state, t);
}

void Reference::on_in_response(int slice, const InResponse& response) {
  if ((response.htid & 64) && inv_set_response(slice, response.htid, response.source, response.opcode, nullptr)) return;
  if ((response.htid & 64) && response.opcode != kCompAck) {
    if (response.opcode != kSnpResp) env->fail("reference: s_rsp opcode %d from core %d to victim htid %d", response.opcode, response.source, response.htid);
    recall_response(slice, response.htid, response.source, "SnpResp");
    return;
  }
  TransactionPtr t = by_htid(slice, response.htid, response.opcode == kCompAck ? "CompAck" : "snoop response");
  if (!t) return;
  uint32_t source = 1u << response.source;
  if (response.opcode == kCompAck) {
    if (response.source != t->request.source) env->fail("reference: CompAck from core %d for %s", response.source, describe(*t).c_str());
    bool delivered = t->reply == kReplyUpgrade ? t->comp_sent : (t->data_sent || (t->reply == kReplyForward && t->forward_sent));
    if (!expects_ack(*t) || t->acked || !delivered) {
      env->fail("reference: unexpected CompAck for %s", describe(*t).c_str());
      return;
    }
    t->acked = true;
  } else if (response.opcode == kSnpResp || response.opcode == kSnpRespFwded) {
    if (t->invalidate_wait & source) {
      if (response.opcode != kSnpResp) env->fail("reference: SnpRespFwded to SnpInvalidate from core %d", response.source);
      t->invalidate_wait &= ~source;
    } else if (t->forward_wait & source) {
      t->forward_wait &= ~source;
      if (response.opcode == kSnpRespFwded) t->forwarded = true;
    } else {
      env->fail("reference: snoop response from core %d that was not snooped by %s", response.source, describe(*t).c_str());
      return;
    }
  } else {
    env->fail("reference: s_rsp opcode %d", response.opcode);
    return;
  }
  try_retire(t->request.line);
}

void Reference::on_in_data(int slice, const InData& data) {
  if ((data.htid & 64) && data.opcode == kSnpRespData && inv_set_response(slice, data.htid, data.source, data.opcode, &data)) return;
  if ((data.htid & 64) && data.opcode == kSnpRespData) {
    auto found = recalls_.find({slice, data.htid});
    if (found != recalls_.end() && data.dirty && (found->second.wait >> data.source & 1)) {
      uint64_t line     = found->second.line;
      Shadow&  expected = shadow_of(line);
      if (data.poison != expected.poison || (!expected.poison && data.data != expected.data))
        env->fail("reference: recalled data of line %011llx from core %d differs from the last write", (unsigned long long)line, data.source);
      lines_[line].pending_writes.push_back({data.data, data.poison});
      lines_[line].writes_open++;
      env->cover("SnpRespData dirty to SnpRecall");
    }
    recall_response(slice, data.htid, data.source, "SnpRespData");
    return;
  }
  TransactionPtr t = by_htid(slice, data.htid, data.opcode == kWriteData ? "WriteData" : "SnpRespData");
  if (!t) return;
  if (data.opcode != kWriteData || t->reply != kReplyWriteBack || !t->go_sent || t->write_data || data.source != t->request.source) {
    env->fail("reference: unexpected %s from core %d for %s", data.opcode == kWriteData ? "WriteData" : "SnpRespData", data.source,
              describe(*t).c_str());
    return;
  }
  t->write_data = true;
  lines_[t->request.line].pending_writes.push_back({data.data, data.poison});
  lines_[t->request.line].writes_open++;

  // The victim entry named by WriteDataGo is needed only for the WriteData;
  // the home may give it to another WriteBack once the entry has written its
  // line, which can be before this WriteBack's Comp arrives.
  if (data.htid & 64) by_htid_.erase({slice, data.htid});
  try_retire(t->request.line);
}

// ----------------------------------------------------------------------------
// Home outputs
// ----------------------------------------------------------------------------
void Reference::on_snoop(const Snoop& snoop) {
  if (snoop.opcode == kSnpInvSet) {
    on_inv_set(snoop);
    return;
  }
  if (snoop.opcode == kSnpRecall) {
    on_recall(snoop);
    return;
  }
  LineState& state = lines_[snoop.line];
  if (state.queue.empty() || !state.queue.front()->head) {
    env->fail("reference: %s for line %011llx with no request being served", snoop_name(snoop.opcode), (unsigned long long)snoop.line);
    return;
  }
  TransactionPtr t = state.queue.front();
  if (state.under_grant) env->fail("reference: %s to line %011llx under a permission-only grant", snoop_name(snoop.opcode), (unsigned long long)snoop.line);
  bind_htid(t, snoop.htid, snoop_name(snoop.opcode));

  if (snoop.opcode == kSnpInvalidate) {
    uint32_t open = t->invalidate_mask & ~t->invalidate_sent;
    if (!snoop.targets || (snoop.targets & ~open)) {
      env->fail("reference: SnpInvalidate to %08x, expected %08x for %s", snoop.targets, open, describe(*t).c_str());
      return;
    }
    t->invalidate_sent |= snoop.targets;
    t->invalidate_wait |= snoop.targets;
  } else if (snoop.opcode == kSnpSharedFwd || snoop.opcode == kSnpUniqueFwd) {
    if (t->forward_op != snoop.opcode || snoop.targets != t->forward_mask || t->forward_sent) {
      env->fail("reference: %s to %08x, expected %s to %08x for %s", snoop_name(snoop.opcode), snoop.targets,
                t->forward_op < 0 ? "no forwarding snoop" : snoop_name(t->forward_op), t->forward_mask, describe(*t).c_str());
      return;
    }
    if (t->invalidate_sent != t->invalidate_mask || t->invalidate_wait)
      env->fail("reference: %s sent before every SnpInvalidate response for %s", snoop_name(snoop.opcode), describe(*t).c_str());
    if (snoop.fwd_core != t->request.source || snoop.fwd_txn != t->request.txn)
      env->fail("reference: %s names core %d txn %d for %s", snoop_name(snoop.opcode), snoop.fwd_core, snoop.fwd_txn, describe(*t).c_str());
    t->forward_sent = snoop.targets;
    t->forward_wait = snoop.targets;
  } else {
    env->fail("reference: %s is not produced by any transaction of this build (%s)", snoop_name(snoop.opcode), describe(*t).c_str());
  }
}

// ----------------------------------------------------------------------------
// Recall
// ----------------------------------------------------------------------------
void Reference::on_recall(const Snoop& snoop) {
  env->cover("SnpRecall");
  auto        key   = std::make_pair(snoop.slice, snoop.htid);
  LineState&  state = lines_[snoop.line];
  char        line_text[32];
  snprintf(line_text, sizeof line_text, "%011llx", (unsigned long long)snoop.line);

  if (!(snoop.htid & 64)) env->fail("reference: SnpRecall of line %s carries tracker htid %d", line_text, snoop.htid);
  auto holder = by_htid_.find(key);
  if (holder != by_htid_.end())
    env->fail("reference: SnpRecall of line %s uses htid %d while %s still holds it", line_text, snoop.htid, describe(*holder->second).c_str());

  // Further SnpRecall messages of one victim entry
  auto found = recalls_.find(key);
  if (found != recalls_.end()) {
    Recall&  recall = found->second;
    uint32_t open   = recall.present & ~recall.sent;
    if (recall.line != snoop.line || (snoop.targets & ~open))
      env->fail("reference: SnpRecall of line %s to %08x on htid %d, which recalls line %011llx with %08x still to snoop", line_text,
                snoop.targets, snoop.htid, (unsigned long long)recall.line, open);
    recall.sent |= snoop.targets;
    recall.wait |= snoop.targets;
    return;
  }

  if (state.recalling) {
    env->fail("reference: SnpRecall of line %s while an earlier recall of it waits for responses", line_text);
    return;
  }
  const Directory dir = state.directory;
  if (dir.state == kDirI) {
    env->fail("reference: SnpRecall of line %s, which is not in the snoop filter", line_text);
    return;
  }
  if (!state.queue.empty() && state.queue.front()->head) {
    Transaction& head = *state.queue.front();
    if (started(head)) {
      env->fail("reference: SnpRecall of line %s while a tracker serves it: %s", line_text, describe(head).c_str());
      return;
    }
    head.head = false;
    env->cover("request accepted ahead of a recall of its line");
  }
  if (snoop.targets & ~dir.present)
    env->fail("reference: SnpRecall of line %s to %08x, presence vector %08x", line_text, snoop.targets, dir.present);

  // S before O and U. Only lines idle for a long time are counted as free,
  // because the victim is chosen some cycles before the snoop is seen.
  if (dir.state != kDirS) {
    env->cover("SnpRecall of an O or U line");
    auto ways = filled_.find({line_slice(snoop.line), line_set(snoop.line)});
    if (ways != filled_.end())
      for (uint64_t other : ways->second) {
        const LineState& candidate = lines_[other];
        if (other == snoop.line || candidate.directory.state != kDirS || !candidate.queue.empty() || candidate.recalling) continue;
        if (candidate.quiet_since + 200 > env->cycle) continue;
        env->fail("reference: SnpRecall of line %s in state %d while line %011llx of the set has been S and idle since %llu", line_text,
                  dir.state, (unsigned long long)other, (unsigned long long)candidate.quiet_since);
        break;
      }
  } else {
    env->cover("SnpRecall of an S line");
  }

  Recall recall;
  recall.line    = snoop.line;
  recall.slice   = snoop.slice;
  recall.htid    = snoop.htid;
  recall.state   = dir.state;
  recall.present = dir.present;
  recall.sent    = snoop.targets;
  recall.wait    = snoop.targets;
  recall.started = env->cycle;
  recalls_[key]  = recall;
  state.recalling = true;
  write_directory(snoop.line, state, Directory{});
}

void Reference::recall_response(int slice, int htid, int source, const char* what) {
  auto found = recalls_.find({slice, htid});
  if (found == recalls_.end()) {
    env->fail("reference: %s from core %d quoting victim htid %d at slice %d, which recalls nothing", what, source, htid, slice);
    return;
  }
  Recall& recall = found->second;
  if (!((recall.wait >> source) & 1)) {
    env->fail("reference: %s from core %d to the recall of line %011llx, which does not wait for it", what, source,
              (unsigned long long)recall.line);
    return;
  }
  recall.wait &= ~(1u << source);
  if (!recall.wait && recall.sent == recall.present) finish_recall(found);
}

void Reference::finish_recall(std::map<std::pair<int, int>, Recall>::iterator found) {
  uint64_t   line  = found->second.line;
  LineState& state = lines_[line];
  recalls_.erase(found);
  state.recalling   = false;
  state.quiet_since = env->cycle;
  if (!state.queue.empty()) start(state, state.queue.front());
}

void Reference::on_out_response(const OutResponse& response) {
  const char* name = out_response_name(response.opcode);
  if (response.target >= kCores) return;

  if (response.opcode == kPCrdGrant) {
    if (response.req_class >= kClasses || retries_[response.target][response.slice][response.req_class] <= 0) {
      env->fail("reference: PCrdGrant class %d to core %d from slice %d without a RetryAck", response.req_class, response.target, response.slice);
      return;
    }
    retries_[response.target][response.slice][response.req_class]--;
    env->cover("PCrdGrant");
    return;
  }

  if (response.opcode == kRetryAck) {
    auto found = by_txn_.find({response.target, response.txn});
    if (found == by_txn_.end()) {
      env->fail("reference: RetryAck to core %d txn %d with no accepted request", response.target, response.txn);
      return;
    }
    TransactionPtr t = found->second;
    if (t->htid >= 0 || t->grant_sent || t->slice != response.slice) {
      env->fail("reference: RetryAck for %s after it was served", describe(*t).c_str());
      return;
    }
    retries_[response.target][t->slice][request_class(t->request.opcode)]++;
    env->cover("RetryAck");
    env->stats.retried[t->slice]++;
    if (env->stats.window_open) env->stats.window_retried[t->slice]++;
    LineState& state = lines_[t->request.line];
    bool       head  = !state.queue.empty() && state.queue.front() == t;
    for (auto it = state.queue.begin(); it != state.queue.end(); ++it)
      if (*it == t) {
        state.queue.erase(it);
        break;
      }
    by_txn_.erase(found);
    active_[t->slice]--;
    if (state.queue.empty()) state.quiet_since = env->cycle;
    if (head && !state.queue.empty() && !state.recalling) start(state, state.queue.front());
    return;
  }

  TransactionPtr t = by_txn(response.target, response.txn, name);
  if (!t) return;
  if (t->slice != response.slice) env->fail("reference: %s from slice %d for %s", name, response.slice, describe(*t).c_str());
  if (response.opcode != kComp) bind_htid(t, response.htid, name);
  LineState& state = lines_[t->request.line];
  bool snoops_done = t->invalidate_sent == t->invalidate_mask && !t->invalidate_wait && t->forward_sent == t->forward_mask && !t->forward_wait;

  switch (response.opcode) {
    case kGrant:
      if (t->reply != kReplyGrant || t->grant_sent) {
        env->fail("reference: unexpected Grant for %s", describe(*t).c_str());
        return;
      }
      t->grant_sent     = true;
      t->grant_cycle    = env->cycle;
      state.under_grant = true;
      if (t->idle_slice && active_[t->slice] == 1) env->stats.permission_latency.add(static_cast<double>(env->cycle - t->accepted));
      break;
    case kCompUpgrade:
      if (t->reply != kReplyUpgrade || t->comp_sent || !snoops_done) {
        env->fail("reference: unexpected CompUpgrade for %s", describe(*t).c_str());
        return;
      }
      if (response.dirty != t->upgrade_dirty)
        env->fail("reference: CompUpgrade dirty=%d, expected %d for %s", response.dirty, t->upgrade_dirty, describe(*t).c_str());
      t->comp_sent = true;
      break;
    case kWriteDataGo:
      if (t->reply != kReplyWriteBack || t->go_sent) {
        env->fail("reference: unexpected WriteDataGo for %s", describe(*t).c_str());
        return;
      }
      t->go_sent = true;
      break;
    case kComp:
      if (t->comp_sent || !(t->reply == kReplyComp || (t->reply == kReplyWriteBack && t->write_data))) {
        env->fail("reference: unexpected Comp for %s", describe(*t).c_str());
        return;
      }
      t->comp_sent = true;
      break;
    default:
      env->fail("reference: unknown m_rsp opcode %d", response.opcode);
      return;
  }
  try_retire(t->request.line);
}

void Reference::on_out_data_beat(int slice, const OutData& beat, int beat_index, bool last) {
  TransactionPtr t = by_txn(beat.target, beat.txn, "CompData");
  if (!t) return;
  if (t->slice != slice) env->fail("reference: CompData from slice %d for %s", slice, describe(*t).c_str());
  bind_htid(t, beat.htid, "CompData");
  bool snoops_done = t->invalidate_sent == t->invalidate_mask && !t->invalidate_wait && t->forward_sent == t->forward_mask && !t->forward_wait;
  bool allowed     = (t->reply == kReplyMemory) || (t->reply == kReplyGrant && t->grant_sent) ||
                 (t->reply == kReplyForward && snoops_done && !t->forwarded);
  if (!allowed || t->data_sent) {
    env->fail("reference: unexpected CompData from the home for %s", describe(*t).c_str());
    return;
  }
  if (!((t->memory_states >> beat.state) & 1))
    env->fail("reference: CompData state %d, allowed mask %x for %s", beat.state, t->memory_states, describe(*t).c_str());

  if (beat_index == 0) {
    auto last_r = env->last_r_line.find(t->request.line);
    if (t->idle_slice && active_[t->slice] == 1 && t->memory_reads > 0 && last_r != env->last_r_line.end() && last_r->second > t->accepted)
      env->stats.data_latency.add(static_cast<double>(env->cycle - last_r->second));
  }
  if (!last) return;

  // Ambiguous ReadShared rows follow the state the home chose
  if (t->request.opcode == kReadShared && t->reply == kReplyMemory && beat.state == kGrantS) {
    const Directory& dir = lines_[t->request.line].directory;
    uint32_t self        = 1u << t->request.source;
    if (dir.state != kDirI) t->next = {dir.state == kDirO ? kDirO : kDirS, dir.present | self, dir.owner};
  }
  Shadow& expected = shadow_of(t->request.line);
  bool    poisoned = beat.poison[0] || beat.poison[1];
  if (poisoned != expected.poison)
    env->fail("reference: CompData poison %d, expected %d for %s", poisoned, expected.poison, describe(*t).c_str());
  else if (!expected.poison && beat.data != expected.data) {
    for (int word = 0; word < kWords; word++)
      if (beat.data[word] != expected.data[word]) {
        env->fail("reference: CompData word %d is %016llx, expected %016llx for %s", word, (unsigned long long)beat.data[word],
                  (unsigned long long)expected.data[word], describe(*t).c_str());
        break;
      }
  }
  t->data_sent = true;
  try_retire(t->request.line);
}

void Reference::on_mem_read(int slice, uint64_t line) {
  LineState& state = lines_[line];
  if (state.queue.empty() || !state.queue.front()->head) {
    env->fail("reference: memory read of line %011llx at slice %d with no request being served", (unsigned long long)line, slice);
    return;
  }
  TransactionPtr t = state.queue.front();
  bool snoops_done = t->invalidate_sent == t->invalidate_mask && !t->invalidate_wait && t->forward_sent == t->forward_mask && !t->forward_wait;
  if (t->reply == kReplyForward && (!snoops_done || t->forwarded)) {
    env->fail("reference: memory read for %s %s", describe(*t).c_str(), t->forwarded ? "after the data was forwarded" : "before every snoop response arrived");
    return;
  }
  if (t->reply != kReplyMemory && t->reply != kReplyGrant && t->reply != kReplyForward) {
    env->fail("reference: memory read for %s, which needs no data", describe(*t).c_str());
    return;
  }
  if (state.writes_open)
    env->fail("reference: memory read of line %011llx for %s while %d write(s) of the line wait for BRESP", (unsigned long long)line,
              describe(*t).c_str(), state.writes_open);
  if (++t->memory_reads > 1 + t->memory_errors) env->fail("reference: line %011llx read %d times for %s", (unsigned long long)line, t->memory_reads, describe(*t).c_str());
}

void Reference::on_mem_write_done(int slice, uint64_t line) {
  LineState& state = lines_[line];
  if (state.writes_open > 0)
    state.writes_open--;
  else
    env->fail("reference: BRESP for line %011llx at slice %d with no write of it taken", (unsigned long long)line, slice);
}

void Reference::on_mem_read_error(int slice, uint64_t line) {
  (void)slice;
  LineState& state = lines_[line];
  if (!state.queue.empty()) state.queue.front()->memory_errors++;
}

void Reference::on_mem_write(int slice, uint64_t line, const LineData& data, bool poison) {
  LineState& state = lines_[line];
  for (auto it = state.pending_writes.begin(); it != state.pending_writes.end(); ++it) {
    if (it->first == data && it->second == poison) {
      state.pending_writes.erase(it);
      return;
    }
  }
  env->fail("reference: memory write of line %011llx at slice %d matches no WriteData taken (%zu pending)", (unsigned long long)line,
            slice, state.pending_writes.size());
}

// ----------------------------------------------------------------------------
// Core-side checks
// ----------------------------------------------------------------------------
void Reference::on_store_written(int core, uint64_t line, int word, uint64_t value) {
  for (int other = 0; other < kCores; other++)
    if (other != core && env->cores[other].holds(line))
      env->fail("reference: core %d writes line %011llx while core %d holds a copy", core, (unsigned long long)line, other);
  shadow_of(line).data[word] = value;
}

void Reference::on_grant_at_core(int core, uint64_t line) {
  for (int other = 0; other < kCores; other++)
    if (other != core && env->cores[other].holds(line))
      env->fail("reference: core %d gets exclusive permission for line %011llx while core %d holds a copy", core, (unsigned long long)line, other);
}

void Reference::on_data_at_core(int core, uint64_t line, const OutData& data) {
  Shadow& expected = shadow_of(line);
  bool    poisoned = data.poison[0] || data.poison[1];
  if (poisoned != expected.poison)
    env->fail("reference: core %d receives line %011llx with poison %d, expected %d", core, (unsigned long long)line, poisoned, expected.poison);
  else if (!expected.poison && data.data != expected.data)
    env->fail("reference: core %d receives stale data for line %011llx (from %s)", core, (unsigned long long)line,
              data.from_core >= 0 ? "a forwarding core" : "the home");
  for (int other = 0; other < kCores; other++) {
    if (other == core) continue;
    if (data.state != kGrantS && env->cores[other].holds(line))
      env->fail("reference: core %d receives line %011llx in state %d while core %d holds a copy", core, (unsigned long long)line, data.state, other);
    if (data.state == kGrantS && env->cores[other].holds_unique(line))
      env->fail("reference: core %d receives line %011llx shared while core %d holds it unique", core, (unsigned long long)line, other);
  }
}

void Reference::on_load(int core, uint64_t line, int word, uint64_t value, bool from_store) {
  if (from_store) return;
  Shadow& expected = shadow_of(line);
  if (expected.poison) return;
  if (value != expected.data[word])
    env->fail("reference: core %d loads %016llx from line %011llx word %d, last written value is %016llx", core,
              (unsigned long long)value, (unsigned long long)line, word, (unsigned long long)expected.data[word]);
}

// ----------------------------------------------------------------------------
// Occupancy and end of test
// ----------------------------------------------------------------------------
void Reference::sample_occupancy() {
  for (int slice = 0; slice < kSlices; slice++) {
    env->stats.trackers[slice].add(active_[slice]);
    env->stats.reads_in_flight[slice].add(env->memory[slice].reads_in_flight());
    env->stats.queued[slice].add(env->crossbar.queued_requests(slice));
    env->stats.read_credits[slice].add(env->crossbar.request_credits(slice));
  }
}

void Reference::final_check() {
  for (const auto& [key, inv] : inv_sets_)
    env->fail("reference: SnpInvalidateSet of slice %d set %d still waits for %08x at the end", key.first, inv.set, inv.wait);
  for (const auto& [key, recall] : recalls_)
    env->fail("reference: recall of line %011llx at slice %d htid %d still waits for %08x at the end", (unsigned long long)recall.line,
              key.first, recall.htid, recall.wait | (recall.present & ~recall.sent));
  for (const auto& [line, state] : lines_) {
    if (!state.queue.empty()) env->fail("reference: line %011llx still has %zu requests at the end", (unsigned long long)line, state.queue.size());
    if (!state.pending_writes.empty())
      env->fail("reference: line %011llx has %zu WriteData never written to memory", (unsigned long long)line, state.pending_writes.size());
  }
  for (const auto& [line, expected] : shadow) {
    int dirty_holder = -1;
    for (int core = 0; core < kCores; core++) {
      const Core::CacheLine* entry = env->cores[core].find_line(line);
      if (!entry) continue;
      bool dirty = entry->state == CacheState::M || entry->state == CacheState::O;
      if (dirty) {
        if (dirty_holder >= 0) env->fail("reference: line %011llx dirty in cores %d and %d", (unsigned long long)line, dirty_holder, core);
        dirty_holder = core;
      }
      if (entry->poison != expected.poison || (!expected.poison && entry->data != expected.data))
        env->fail("reference: core %d ends with a stale copy of line %011llx (%s)", core, (unsigned long long)line, cache_state_name(entry->state));
    }
    if (dirty_holder >= 0) continue;
    bool poisoned = env->backing.poisoned.count(line) != 0;
    if (poisoned != expected.poison || (!expected.poison && env->backing.read(line) != expected.data))
      env->fail("reference: memory ends with a stale line %011llx and no dirty copy holds the last write", (unsigned long long)line);
  }
}

// ----------------------------------------------------------------------------
// Set recovery
// ----------------------------------------------------------------------------
// SnpInvalidateSet empties the set. No transaction of the set may have been
// served yet, and requests of the set accepted meanwhile are looked up only
// after every core has answered, against an empty set.
void Reference::on_inv_set(const Snoop& snoop) {
  env->cover("SnpInvalidateSet");
  int  set = line_set(snoop.line);
  auto key = std::make_pair(snoop.slice, snoop.htid);
  if (!(snoop.htid & 64)) env->fail("reference: SnpInvalidateSet carries tracker htid %d", snoop.htid);
  int set_width = 0;
  while ((1 << set_width) < TB_SF_SETS) set_width++;
  if (line_slice(snoop.line) != snoop.slice || (snoop.line >> (3 + set_width)) != 0)
    env->fail("reference: SnpInvalidateSet address %011llx from slice %d", (unsigned long long)snoop.line, snoop.slice);
  if (snoop.targets != 0xffffffffu) env->fail("reference: SnpInvalidateSet to %08x, expected all cores", snoop.targets);
  if (inv_sets_.count(key) || by_htid_.count(key) || recalls_.count(key)) {
    env->fail("reference: SnpInvalidateSet on htid %d, which is in use", snoop.htid);
    return;
  }
  InvSet inv;
  inv.set     = set;
  inv.wait    = snoop.targets;
  inv.started = env->cycle;
  for (auto& [line, state] : lines_) {
    if (line_slice(line) != snoop.slice || line_set(line) != set) continue;
    if (state.recalling) env->fail("reference: SnpInvalidateSet while line %011llx of the set is recalled", (unsigned long long)line);
    if (!state.queue.empty() && state.queue.front()->head) {
      if (started(*state.queue.front())) {
        env->fail("reference: SnpInvalidateSet while a tracker serves %s", describe(*state.queue.front()).c_str());
        continue;
      }
      state.queue.front()->head = false;
    }
    state.recalling = true;
    write_directory(line, state, Directory{});
    inv.lines.push_back(line);
  }
  inv_sets_[key] = inv;
}

bool Reference::inv_set_response(int slice, int htid, int source, int opcode, const InData* data) {
  auto found = inv_sets_.find({slice, htid});
  if (found == inv_sets_.end()) return false;
  InvSet& inv = found->second;
  if (!((inv.wait >> source) & 1)) {
    env->fail("reference: %s from core %d to SnpInvalidateSet after its SnpResp", data ? "SnpRespData" : "SnpResp", source);
    return true;
  }
  if (data) {
    if (line_slice(data->line) != slice || line_set(data->line) != inv.set || !data->dirty) {
      env->fail("reference: SnpRespData of line %011llx (dirty %d) from core %d to SnpInvalidateSet of set %d", (unsigned long long)data->line,
                data->dirty, source, inv.set);
      return true;
    }
    Shadow& expected = shadow_of(data->line);
    if (data->poison != expected.poison || (!expected.poison && data->data != expected.data))
      env->fail("reference: line %011llx from core %d to SnpInvalidateSet differs from the last write", (unsigned long long)data->line, source);
    lines_[data->line].pending_writes.push_back({data->data, data->poison});
    lines_[data->line].writes_open++;
    env->cover("SnpRespData to SnpInvalidateSet");
    return true;
  }
  if (opcode != kSnpResp) env->fail("reference: s_rsp opcode %d from core %d to SnpInvalidateSet", opcode, source);
  inv.wait &= ~(1u << source);
  if (inv.wait) return true;
  std::vector<uint64_t> lines = inv.lines;
  inv_sets_.erase(found);
  for (uint64_t line : lines) {
    LineState& state  = lines_[line];
    state.recalling   = false;
    state.quiet_since = env->cycle;
    if (!state.queue.empty()) start(state, state.queue.front());
  }
  return true;
}
