// ============================================================================
// tb_ref.cpp
// Transaction-level reference model and shadow memory
// ============================================================================
#include <algorithm>

#include "tb.h"

// Last release of each recovering set, by slice and set
static std::map<std::pair<int, int>, uint64_t> recovery_released;

static bool released_since(int slice, uint64_t line, uint64_t accepted) {
  auto found = recovery_released.find({slice, line_set(line)});
  return found != recovery_released.end() && found->second >= accepted;
}

void Reference::reset() {
  shadow.clear();
  lines_.clear();
  by_txn_.clear();
  by_htid_.clear();
  freed_trackers_.clear();
  recalls_.clear();
  filled_.clear();
  for (auto& core : retries_)
    for (auto& slice : core)
      for (int& count : slice) count = 0;
  for (int& count : active_) count = 0;
  io_snoops_.clear();
  io_reads_.clear();
  meetings_.clear();
  recoveries_.clear();
  buffer_upsets_.clear();
  write_upsets_.clear();
  io_upsets_.clear();
  lifetimes.clear();
  recovery_cycles.clear();
  passes.clear();
  mem_retry = 1;
  for (int slice = 0; slice < kSlices; slice++) {
    failed_lines[slice].clear();
    poison_all[slice]    = false;
    poison_all_at[slice] = 0;
  }
  expected_read_failures    = 0;
  expected_read_recoveries  = 0;
  expected_write_failures   = 0;
  expected_write_recoveries = 0;
  expected_table_full       = 0;
  strays                    = 0;
  served_ahead              = 0;
  grants_freed_by_io        = 0;
  atomic_reads_in_io        = 0;
  invalidates_in_io         = 0;
  meetings_atomic_first     = 0;
  meetings_io_first         = 0;
}

void Reference::resync_shadow() { reset(); }

Reference::Shadow& Reference::shadow_of(uint64_t line) {
  auto found = shadow.find(line);
  if (found != shadow.end()) return found->second;
  Shadow& entry = shadow[line];
  entry.data    = env->backing.read(line);
  entry.poison  = env->backing.poisoned.count(line) != 0;
  entry.beats   = entry.poison ? env->backing.beats_poisoned(line) : 3;
  return entry;
}

bool Reference::idle() const {
  if (!recalls_.empty() || !io_snoops_.empty() || !recoveries_.empty() || !meetings_.empty()) return false;
  for (const auto& [line, state] : lines_)
    if (!state.queue.empty() || !state.pending_writes.empty() || !state.retrying.empty()) return false;
  return true;
}

std::string Reference::describe(const Transaction& transaction) const {
  char buffer[360];
  snprintf(buffer, sizeof buffer,
           "%s line %011llx core %d txn %d slice %d accepted at %llu htid %d ack htid %d (snoops sent %08x/%08x, waiting %08x/%08x, "
           "grant %d data %d comp %d go %d writedata %d ack %d forwarded %d)",
           request_name(transaction.request.opcode), (unsigned long long)transaction.request.line, transaction.request.source,
           transaction.request.txn, transaction.slice, (unsigned long long)transaction.accepted, transaction.htid,
           transaction.ack_htid, transaction.invalidate_sent, transaction.forward_sent, transaction.invalidate_wait, transaction.forward_wait,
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
  t.found                   = dir;
  t.named                   = env->cycle;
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
        if (released_since(t.slice, t.request.line, t.accepted)) env->cover("WriteBack stale after set recovery");
        t.reply = kReplyComp;
      }
      break;
    case kEvict:
      t.reply = kReplyComp;
      env->cover(!(dir.present & self) ? "Evict R not in P" : (dir.state == kDirO && dir.owner == source ? "Evict R = F in O" : "Evict R in P"));
      if (!(dir.present & self) && released_since(t.slice, t.request.line, t.accepted)) env->cover("Evict after set recovery");
      if (dir.present & self) {
        t.next.present = others;
        if (others == 0)
          t.next = {kDirI, 0, 0};
        else if (dir.state == kDirO && dir.owner == source)
          t.next.state = kDirS;
      }
      break;
    case kAtomic:
      env->cover(dir.state == kDirI ? "Atomic on an unheld line" : "Atomic on a held line");
      t.reply       = kReplyAtomic;
      t.unique_mask = dir.state == kDirI ? 0 : dir.present;
      t.next        = Directory{};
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
    case kReplyAtomic:    return t.atomic_sent && (t.unique_mask == 0 || t.unique_sent) && !t.unique_wait;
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
    lifetimes.push_back({t->accepted, env->cycle});
    bool changed = t->next.state != t->found.state || t->next.present != t->found.present ||
                   (t->next.state == kDirO && t->next.owner != t->found.owner);
    passes.push_back({t->slice, t->accepted, t->named, changed});
    if (t->reply == kReplyAtomic) {
      Shadow& expected = shadow_of(t->request.line);
      expected.data    = t->atomic_line;
      expected.mark(t->atomic_poison);
    }
    if (t->reply == kReplyAtomic)
      for (int core = 0; core < kCores; core++)
        if (env->cores[core].holds(t->request.line))
          env->fail("reference: core %d still holds line %011llx after the atomic of core %d", core, (unsigned long long)t->request.line,
                    t->request.source);
    by_txn_.erase({t->request.source, t->request.txn});
    for (int htid : {t->htid, t->ack_htid}) {
      auto owner = by_htid_.find({t->slice, htid});
      if (owner != by_htid_.end() && owner->second == t) by_htid_.erase(owner);
    }
    active_[t->slice]--;
    if (state.queue.empty()) state.quiet_since = env->cycle;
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
// Order of requests on a line
// ----------------------------------------------------------------------------
// The slice orders requests to a line when they take trackers, and requests
// of different classes may pass each other in their input buffers. The next
// transaction on an idle line is therefore the one that the first message for
// the line belongs to.
bool Reference::serving(const LineState& state) const { return !state.queue.empty() && state.queue.front()->head; }

// Lookup of a waiting request as if it were served now, without side effects
Reference::Transaction Reference::trial(LineState& state, const TransactionPtr& t) {
  auto     copy     = std::make_shared<Transaction>(*t);
  auto     coverage = env->coverage;
  uint64_t lookups  = env->stats.lookups;
  uint64_t hits     = env->stats.sf_hits;
  start(state, copy);
  env->coverage       = std::move(coverage);
  env->stats.lookups  = lookups;
  env->stats.sf_hits  = hits;
  return *copy;
}

// Oldest waiting request of a class that could have sent a message naming
// no request. Passed requests are skipped, because their RetryAck may be late.
Reference::TransactionPtr Reference::first_match(LineState& state, int request_class_index,
                                                 const std::function<bool(const Transaction&)>& match) {
  for (const TransactionPtr& t : state.queue)
    if (request_class(t->request.opcode) == request_class_index && !t->overtaken && match(trial(state, t))) return t;
  return nullptr;
}

// Whether a request would read memory before sending any other message
bool Reference::reads_first(const Transaction& t) const {
  return t.reply == kReplyMemory || t.reply == kReplyGrant || (t.reply == kReplyAtomic && t.unique_mask == 0);
}

Reference::TransactionPtr Reference::elect(TransactionPtr t, const char* what) {
  LineState& state = lines_[t->request.line];
  if (t->head) return t;
  if (serving(state)) {
    env->fail("reference: %s for %s before the earlier request to the line finished (%s)", what, describe(*t).c_str(),
              describe(*state.queue.front()).c_str());
    return nullptr;
  }
  if (state.recalling || state.parked) {
    env->fail("reference: %s for %s while the line waits for a recall, an I/O access or a set recovery", what, describe(*t).c_str());
    return nullptr;
  }
  // A class buffer is served in order, so an older request of the class that
  // is passed must have been retried. Its RetryAck can still be on its way.
  if (t->overtaken) {
    env->fail("reference: %s for %s after a later request of its class was served first", what, describe(*t).c_str());
    return nullptr;
  }
  for (const TransactionPtr& other : state.queue) {
    if (other == t) break;
    if (request_class(other->request.opcode) == request_class(t->request.opcode) && !other->overtaken) {
      other->overtaken = true;
      env->cover("request passed by a later one of its class");
    }
  }
  if (state.queue.front() != t) {
    state.queue.erase(std::find(state.queue.begin(), state.queue.end(), t));
    state.queue.push_front(t);
    served_ahead++;
    env->cover("request served ahead of an earlier request to its line");
  }
  start(state, t);

  // Memory reads seen before any message named the request
  PendingRead& pending = state.unclaimed;
  if (pending.reads) {
    if (!reads_first(*t)) env->fail("reference: line %011llx read from memory before the first message of %s, which does not read it first",
                          (unsigned long long)t->request.line, describe(*t).c_str());
    take_reads(*t, pending);
    if (t->memory_reads > 1 + t->memory_errors)
      env->fail("reference: line %011llx read %d times for %s", (unsigned long long)t->request.line, t->memory_reads, describe(*t).c_str());
    env->cover("memory read claimed by the completion that followed it");
    pending = PendingRead{};
  }
  return t;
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
  if (!found->second->head) return elect(found->second, what);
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

void Reference::claim_htid(TransactionPtr t, int htid, const char* what) {
  auto key   = std::make_pair(t->slice, htid);
  auto found = by_htid_.find(key);
  if (found != by_htid_.end() && found->second != t) {
    TransactionPtr holder = found->second;
    if (!io_read_open(*holder)) {
      env->fail("reference: %s names htid %d for %s while %s still holds it", what, htid, describe(*t).c_str(), describe(*holder).c_str());
      return;
    }
    holder->tracker_free = true;
    holder->tracker_lost = true;
    grants_freed_by_io++;
    env->cover("tracker of a Grant freed by a read during an I/O burst");
  }
  auto freed = freed_trackers_.find(key);
  if (freed != freed_trackers_.end()) {
    TransactionPtr earlier = freed->second.lock();
    if (earlier && earlier != t) earlier->tracker_lost = true;
    freed_trackers_.erase(freed);
  }
  by_htid_[key] = t;
}

// Snoops, Grant, CompUpgrade, WriteDataGo and AtomicData name the tracker.
// Only WriteDataGo may name a victim entry, which then takes the WriteData.
void Reference::bind_htid(TransactionPtr t, int htid, const char* what) {
  bool writeback = t->request.opcode == kWriteBack && std::string(what) == "WriteDataGo";
  int  kind      = htid_class(htid);
  if (kind == kHtidVictim && !writeback) env->fail("reference: %s carries victim htid %d for %s", what, htid, describe(*t).c_str());
  if (kind == kHtidBuffer || kind == kHtidUnused)
    env->fail("reference: %s carries htid %d of class %d for %s", what, htid, kind, describe(*t).c_str());
  if (t->htid < 0) {
    claim_htid(t, htid, what);
    t->htid = htid;
  } else if (t->htid != htid) {
    env->fail("reference: %s carries htid %d, earlier messages of %s used %d", what, htid, describe(*t).c_str(), t->htid);
  } else if (t->tracker_free) {
    env->fail("reference: %s names tracker htid %d after %s no longer needed its tracker", what, htid, describe(*t).c_str());
  }
}

// CompData from the home names the line buffer when the line was read from
// memory, else the tracker. A slice that keeps the data in the tracker names
// the tracker, which is legal as long as no other transaction took it.
void Reference::bind_data_htid(TransactionPtr t, int htid) {
  int kind = htid_class(htid);
  if (t->ack_htid >= 0) {
    if (htid != t->ack_htid) env->fail("reference: CompData beats carry htids %d and %d for %s", t->ack_htid, htid, describe(*t).c_str());
    return;
  }
  if (kind == kHtidBuffer) {
    if (t->memory_reads == 0) claim_io_read(t, htid & 63);
    if (t->memory_reads == 0) env->fail("reference: CompData names line buffer htid %d for %s, which read no memory", htid, describe(*t).c_str());
    claim_htid(t, htid, "CompData");
  } else if (kind == kHtidTracker) {
    if (t->htid >= 0 && t->htid != htid)
      env->fail("reference: CompData carries htid %d, earlier messages of %s used %d", htid, describe(*t).c_str(), t->htid);
    if (t->tracker_lost)
      env->fail("reference: CompData names tracker htid %d for %s after another transaction used that tracker", htid, describe(*t).c_str());
    claim_htid(t, htid, "CompData");
    if (t->htid < 0) t->htid = htid;
    t->tracker_free = false;
  } else {
    env->fail("reference: CompData carries htid %d of class %d for %s", htid, kind, describe(*t).c_str());
    return;
  }
  t->ack_htid = htid;
}

// A request that reads memory frees its tracker once the read has been
// issued, its Grant has been accepted and every snoop response has arrived.
// From then on only the htid that its CompAck will quote stays reserved.
void Reference::free_tracker(TransactionPtr t) {
  if (t->htid < 0 || t->tracker_free || htid_class(t->htid) != kHtidTracker || t->ack_htid == t->htid) return;
  if (t->reply != kReplyMemory && t->reply != kReplyGrant && t->reply != kReplyForward) return;
  bool snoops_done = t->invalidate_sent == t->invalidate_mask && !t->invalidate_wait && t->forward_sent == t->forward_mask && !t->forward_wait;
  if (t->memory_reads == 0 || t->forwarded || !snoops_done || (t->reply == kReplyGrant && !t->grant_sent)) return;
  auto key   = std::make_pair(t->slice, t->htid);
  auto owner = by_htid_.find(key);
  if (owner != by_htid_.end() && owner->second == t) by_htid_.erase(owner);
  freed_trackers_[key] = t;
  t->tracker_free      = true;
  env->cover("tracker free before the CompAck");
}

// A Grant whose read went out during an I/O burst frees its tracker with no
// read counted yet. Its CompData must then name the buffer of such a read.
bool Reference::io_read_open(const Transaction& t) const {
  if (t.reply != kReplyGrant || !t.grant_sent || t.memory_reads || t.ack_htid >= 0) return false;
  for (const auto& [key, open] : io_reads_)
    if (key.first == t.slice && open.line == t.request.line && open.cycle >= t.accepted) return true;
  return false;
}

void Reference::take_reads(Transaction& transaction, const PendingRead& read) {
  transaction.memory_reads  += read.reads;
  transaction.memory_errors += read.errors;
  transaction.read_attempts += read.attempts;
  if (read.attempts) {
    transaction.read_slverr = read.slverr;
    transaction.read_decerr = read.decerr;
    transaction.read_uncorr = read.uncorr;
  }
}

void Reference::claim_io_read(const TransactionPtr& t, int buffer) {
  auto open = io_reads_.find({t->slice, buffer});
  if (open == io_reads_.end() || open->second.line != t->request.line || open->second.cycle < t->accepted) return;
  if (!reads_first(*t)) return;
  take_reads(*t, open->second.read);
  io_reads_.erase(open);
  env->cover("memory read during an I/O burst claimed by its CompData");
  free_tracker(t);
}

// ----------------------------------------------------------------------------
// Home inputs
// ----------------------------------------------------------------------------
void Reference::on_accept(int slice, const Request& request) {
  bool misrouted  = request.route >= 0 && request.route != line_slice(request.line);
  int  size       = request.atsize ? 8 : 4;
  bool bad_atomic = request.opcode == kAtomic && (request.atop == 7 || request.offset % size != 0);
  if (misrouted || request.opcode > kAtomic || bad_atomic) {
    auto t        = std::make_shared<Transaction>();
    t->request    = request;
    t->slice      = slice;
    t->accepted   = env->cycle;
    t->head       = true;
    t->protocol   = true;
    t->reply      = kReplyComp;
    by_txn_[{request.source, request.txn}] = t;
    env->cover(misrouted ? "request to another slice" : (bad_atomic ? "malformed atomic" : "unknown request opcode"));
    return;
  }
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
  if (request.opcode == kAtomic && snoop_outstanding(request.line)) env->cover("atomic behind an outstanding snoop response");
  if (state.under_grant) env->cover("request to a line under a permission-only grant");
  if (state.recalling) env->cover("request to a line in recall");
  for (const auto& [key, recovery] : recoveries_)
    if (key.first == slice && recovery.set == line_set(request.line)) env->cover("request to a set in recovery");
  state.queue.push_back(t);
}

void Reference::on_in_response(int slice, const InResponse& response) {
  if (response.stray) {
    strays++;
    return;
  }
  if (response.opcode != kCompAck && meeting_response(slice, response.htid, response.source, response.opcode, nullptr)) return;
  if (io_response(slice, response.htid, response.source, nullptr)) return;
  bool victim = htid_class(response.htid) == kHtidVictim;
  if (victim && recoveries_.count({slice, response.htid})) {
    recovery_response(slice, response.htid, response.source, nullptr);
    return;
  }
  if (victim && response.opcode != kCompAck) {
    if (response.opcode != kSnpResp) env->fail("reference: s_rsp opcode %d from core %d to victim htid %d", response.opcode, response.source, response.htid);
    recall_response(slice, response.htid, response.source, "SnpResp");
    return;
  }
  if (response.opcode != kCompAck && htid_class(response.htid) == kHtidBuffer)
    env->fail("reference: snoop response from core %d quotes line buffer htid %d", response.source, response.htid);
  TransactionPtr t = by_htid(slice, response.htid, response.opcode == kCompAck ? "CompAck" : "snoop response");
  if (!t) return;
  uint32_t source = 1u << response.source;
  if (response.opcode == kCompAck) {
    if (response.source != t->request.source) env->fail("reference: CompAck from core %d for %s", response.source, describe(*t).c_str());
    int quoted = t->ack_htid >= 0 ? t->ack_htid : t->htid;
    if (response.htid != quoted)
      env->fail("reference: CompAck quotes htid %d, the completion named %d for %s", response.htid, quoted, describe(*t).c_str());
    bool delivered = t->reply == kReplyUpgrade ? t->comp_sent : (t->data_sent || (t->reply == kReplyForward && t->forward_sent));
    if (!expects_ack(*t) || t->acked || !delivered) {
      env->fail("reference: unexpected CompAck for %s", describe(*t).c_str());
      return;
    }
    t->acked = true;
  } else if (response.opcode == kSnpResp || response.opcode == kSnpRespFwded) {
    if (t->unique_wait & source) {
      if (response.opcode != kSnpResp) env->fail("reference: SnpRespFwded to SnpUnique from core %d", response.source);
      t->unique_wait &= ~source;
    } else if (t->invalidate_wait & source) {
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
  free_tracker(t);
  try_retire(t->request.line);
}

void Reference::on_in_data(int slice, const InData& data) {
  if (data.opcode == kSnpRespData && meeting_response(slice, data.htid, data.source, kSnpRespData, &data)) return;
  if (data.opcode == kSnpRespData && io_response(slice, data.htid, data.source, &data)) return;
  bool victim = htid_class(data.htid) == kHtidVictim;
  if (victim && data.opcode == kSnpRespData && recoveries_.count({slice, data.htid})) {
    recovery_response(slice, data.htid, data.source, &data);
    return;
  }
  if (victim && data.opcode == kSnpRespData) {
    auto found = recalls_.find({slice, data.htid});
    if (found != recalls_.end() && data.dirty && (found->second.wait >> data.source & 1)) {
      uint64_t line     = found->second.line;
      Shadow&  expected = shadow_of(line);
      if ((data.poison & ~expected.marks()) || !clean_beats_match(line, data.data, data.poison))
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
  if (data.opcode == kSnpRespData && t->reply == kReplyAtomic && (t->unique_wait >> data.source & 1)) {
    if (data.line != t->request.line) env->fail("reference: SnpRespData names line %011llx for %s", (unsigned long long)data.line, describe(*t).c_str());
    if (!snoop_data_fits(slice, data.htid, data.source, data.data, data.poison))
      env->fail("reference: SnpRespData from core %d to SnpUnique differs from the last write of line %011llx", data.source,
                (unsigned long long)t->request.line);
    if (t->atomic_sent) env->cover("SnpRespData to the SnpUnique of an atomic after its AtomicData");
    t->unique_wait &= ~(1u << data.source);
    if (!t->snoop_data) {
      t->snoop_data     = true;
      t->snooped        = data.data;
      t->snooped_poison = data.poison;
    }
    env->cover("SnpRespData to SnpUnique of an atomic");
    try_retire(t->request.line);
    return;
  }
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
  if (victim) by_htid_.erase({slice, data.htid});
  try_retire(t->request.line);
}

void Reference::adopt_snoop_data(int slice, const InData& data) {
  TransactionPtr t = by_htid(slice, data.htid, "adopted SnpRespData");
  if (!t) return;
  if (t->reply != kReplyAtomic || t->atomic_sent || !t->unique_sent) {
    env->fail("reference: adopted SnpRespData from core %d for %s, which waits for no SnpUnique answer", data.source, describe(*t).c_str());
    return;
  }
  Shadow& latest = shadow_of(t->request.line);
  latest.data    = data.data;
  latest.poison  = false;
  latest.beats   = 3;
  latest.mark(data.poison);
  if (!t->snoop_data) {
    t->snoop_data     = true;
    t->snooped        = data.data;
    t->snooped_poison = data.poison;
  }
}

// ----------------------------------------------------------------------------
// Home outputs
// ----------------------------------------------------------------------------
void Reference::on_snoop(const Snoop& snoop) {
  if (snoop.opcode == kSnpRecall) {
    on_recall(snoop);
    return;
  }
  if (snoop.opcode == kSnpInvSet) {
    on_invalidate_set(snoop);
    return;
  }
  LineState& state = lines_[snoop.line];
  if (snoop.opcode == kSnpUnique && open_meeting(snoop, state)) return;
  bool atomic_head = !state.queue.empty() && (serving(state) ? state.queue.front()->reply == kReplyAtomic : state.queue.front()->request.opcode == kAtomic);

  // Only I/O reads send SnpCopy. A full I/O write invalidates every core in
  // P, while a request's SnpInvalidate always leaves out its requester or its
  // forwarder. SnpUnique to P comes from an atomic or a partial I/O write
  // alike, and goes to a waiting atomic at the head of the line.
  bool io_kind = snoop.opcode == kSnpCopy || (snoop.opcode == kSnpInvalidate && snoop.targets == state.directory.present) ||
                 (snoop.opcode == kSnpUnique && !atomic_head);
  bool unstarted = state.queue.empty() || !state.queue.front()->head || !started(*state.queue.front());
  if (state.io_bursts && io_kind && unstarted) {
    io_snoop(snoop, state);
    return;
  }
  if (state.io_bursts && unstarted && snoop.opcode == kSnpInvalidate) {
    invalidates_in_io++;
    env->cover("SnpInvalidate of a request during an I/O burst");
  }

  // First message of the next request on the line
  if (!serving(state) && !state.queue.empty()) {
    TransactionPtr next;
    if (snoop.opcode == kSnpSharedFwd || snoop.opcode == kSnpUniqueFwd) {
      auto found = by_txn_.find({snoop.fwd_core, snoop.fwd_txn});
      if (found != by_txn_.end() && found->second->request.line == snoop.line && !found->second->protocol) next = found->second;
    } else if (snoop.opcode == kSnpInvalidate) {
      next = first_match(state, kClassRead, [&](const Transaction& t) { return snoop.targets && !(snoop.targets & ~t.invalidate_mask); });
    } else if (snoop.opcode == kSnpUnique) {
      next = first_match(state, kClassAtomic, [&](const Transaction& t) { return t.unique_mask && snoop.targets == t.unique_mask; });
    }

    // With no request that fits, the oldest one of the class reports the mismatch
    int snooping_class = snoop.opcode == kSnpUnique ? kClassAtomic : kClassRead;
    if (!next && snoop.opcode != kSnpSharedFwd && snoop.opcode != kSnpUniqueFwd)
      next = first_match(state, snooping_class, [](const Transaction&) { return true; });
    if (next && !elect(next, snoop_name(snoop.opcode))) return;
  }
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
  } else if (snoop.opcode == kSnpUnique && t->reply == kReplyAtomic) {
    if (t->unique_sent || snoop.targets != t->unique_mask) {
      env->fail("reference: SnpUnique to %08x, expected %08x for %s", snoop.targets, t->unique_mask, describe(*t).c_str());
      return;
    }
    t->unique_sent = true;
    t->unique_wait = snoop.targets;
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

  if (htid_class(snoop.htid) != kHtidVictim) env->fail("reference: SnpRecall of line %s carries htid %d, not a victim entry", line_text, snoop.htid);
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
  }
  if (state.unclaimed.reads) {
    env->fail("reference: SnpRecall of line %s after a memory read for a request to it", line_text);
    return;
  }
  if (!state.queue.empty()) env->cover("request accepted ahead of a recall of its line");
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
    for (auto meeting = meetings_.begin(); meeting != meetings_.end(); ++meeting)
      if (meeting->second.atomic == t) {
        io_first(meeting, "RetryAck of the atomic");
        break;
      }
    retries_[response.target][t->slice][request_class(t->request.opcode)]++;
    env->cover("RetryAck");
    env->stats.retried[t->slice]++;
    if (env->stats.window_open) env->stats.window_retried[t->slice]++;
    LineState& state = lines_[t->request.line];
    for (auto it = state.queue.begin(); it != state.queue.end(); ++it)
      if (*it == t) {
        state.queue.erase(it);
        break;
      }
    by_txn_.erase(found);
    active_[t->slice]--;
    if (state.queue.empty()) state.quiet_since = env->cycle;
    return;
  }

  TransactionPtr t = by_txn(response.target, response.txn, name);
  if (!t) return;
  if (t->slice != response.slice) env->fail("reference: %s from slice %d for %s", name, response.slice, describe(*t).c_str());
  if (t->protocol) {
    if (response.opcode != kComp) env->fail("reference: %s for %s, which is a protocol error answered by Comp", name, describe(*t).c_str());
    by_txn_.erase({t->request.source, t->request.txn});
    return;
  }
  if (t->reply == kReplyAtomic) {
    env->fail("reference: %s for %s, expected AtomicData", name, describe(*t).c_str());
    return;
  }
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
  if (response.opcode == kCompUpgrade) t->ack_htid = response.htid;
  free_tracker(t);
  try_retire(t->request.line);
}

void Reference::on_out_data_beat(int slice, const OutData& beat, int beat_index, bool last) {
  TransactionPtr t = by_txn(beat.target, beat.txn, "CompData");
  if (!t) return;
  if (t->slice != slice) env->fail("reference: CompData from slice %d for %s", slice, describe(*t).c_str());
  bind_data_htid(t, beat.htid);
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
  // Poison follows the last memory read attempt and the failed-line state
  Shadow& expected = shadow_of(t->request.line);
  if (t->read_slverr && !t->read_decerr && check_retries && t->read_attempts <= mem_retry)
    env->fail("reference: CompData after %d read attempt(s) with SLVERR, %d retries allowed, for %s", t->read_attempts, mem_retry,
              describe(*t).c_str());
  if (beat.data != expected.data && matches_io(t->request.line, beat.data)) env->cover("CompData after an I/O write");
  for (int half = 0; half < 2; half++) {
    bool want = expected_poison(*t, half);
    if (beat.poison[half] != want) {
      env->fail("reference: CompData beat %d poison %d, expected %d for %s", half, beat.poison[half], want, describe(*t).c_str());
      continue;
    }
    if (want) {
      expected.mark(1 << half);
      continue;
    }
    for (int word = half * 4; word < half * 4 + 4; word++)
      if (beat.data[word] != expected.data[word]) {
        env->fail("reference: CompData word %d is %016llx, expected %016llx for %s", word, (unsigned long long)beat.data[word],
                  (unsigned long long)expected.data[word], describe(*t).c_str());
        break;
      }
  }
  if (t->reply == kReplyGrant && (beat.poison[0] || beat.poison[1])) env->cover("poisoned CompData after Grant");
  t->data_sent = true;
  try_retire(t->request.line);
}

void Reference::on_mem_read(int slice, uint64_t line, int buffer) {
  LineState& state = lines_[line];
  auto       key   = std::make_pair(slice, buffer);
  auto       open  = io_reads_.find(key);

  // Whichever of an atomic and an I/O write sent the open SnpUnique reads
  // memory only once every answer is in and none carried the line
  auto meeting = meeting_on(line);
  if (meeting != meetings_.end()) {
    if (meeting->second.wait || meeting->second.data)
      env->fail("reference: memory read of line %011llx %s", (unsigned long long)line,
                meeting->second.wait ? "before every answer to its SnpUnique arrived" : "after an answer to its SnpUnique returned the line");
    meeting->second.reads++;
    return;
  }

  // A retry after a read error keeps the ARID, so it joins the read it repeats
  if (open != io_reads_.end()) {
    if (open->second.line == line && open->second.read.errors >= open->second.read.reads) {
      if (state.writes_open)
        env->fail("reference: memory read of line %011llx retried while a write of the line waits for BRESP", (unsigned long long)line);
      open->second.read.reads++;
      return;
    }
    io_reads_.erase(open);
  }

  // A read during an I/O burst before any message of a waiting request can
  // be the I/O line operation's or the request's. The line buffer named by
  // the request's CompData decides, so the read is kept by its buffer.
  if (state.io_bursts && (!serving(state) || !started(*state.queue.front()))) {
    if (state.writes_open)
      env->fail("reference: memory read of line %011llx for an I/O access while a write of the line waits for BRESP", (unsigned long long)line);
    auto first = [&](const Transaction& t) { return reads_first(t); };
    if (first_match(state, kClassRead, first) || first_match(state, kClassAtomic, first)) {
      OpenRead& read  = io_reads_[key];
      read.line       = line;
      read.cycle      = env->cycle;
      read.read.reads = 1;
    }
    return;
  }

  // A read before any message of the next request belongs to the oldest read
  // or atomic request that reads first. When both do, the completion decides.
  if (!serving(state) && !state.recalling && !state.parked && !state.queue.empty()) {
    auto           first   = [&](const Transaction& t) { return reads_first(t); };
    TransactionPtr read    = first_match(state, kClassRead, first);
    TransactionPtr atomic  = first_match(state, kClassAtomic, first);
    if (read && atomic) {
      if (state.retry_due || state.writes_open)
        env->fail("reference: memory read of line %011llx while a write of the line waits for BRESP or its retry", (unsigned long long)line);
      state.unclaimed.reads++;
      env->cover("memory read before the request it serves is known");
      return;
    }
    if (read || atomic) elect(read ? read : atomic, "memory read");
  }
  if (state.queue.empty() || !state.queue.front()->head) {
    env->fail("reference: memory read of line %011llx at slice %d with no request being served", (unsigned long long)line, slice);
    return;
  }
  TransactionPtr t = state.queue.front();
  if (t->reply == kReplyAtomic) {
    if (t->unique_mask && (!t->unique_sent || t->unique_wait || t->snoop_data))
      env->fail("reference: memory read for %s %s", describe(*t).c_str(), t->snoop_data ? "after a snoop returned the line" : "before every snoop response arrived");
    if (state.writes_open)
      env->fail("reference: memory read of line %011llx for %s while a write of the line waits for BRESP", (unsigned long long)line, describe(*t).c_str());
    if (++t->memory_reads > 1 + t->memory_errors) env->fail("reference: line %011llx read %d times for %s", (unsigned long long)line, t->memory_reads, describe(*t).c_str());
    return;
  }
  bool snoops_done = t->invalidate_sent == t->invalidate_mask && !t->invalidate_wait && t->forward_sent == t->forward_mask && !t->forward_wait;
  if (t->reply == kReplyForward && (!snoops_done || t->forwarded)) {
    env->fail("reference: memory read for %s %s", describe(*t).c_str(), t->forwarded ? "after the data was forwarded" : "before every snoop response arrived");
    return;
  }
  if (t->reply != kReplyMemory && t->reply != kReplyGrant && t->reply != kReplyForward) {
    env->fail("reference: memory read for %s, which needs no data", describe(*t).c_str());
    return;
  }
  if (state.retry_due)
    env->fail("reference: memory read of line %011llx for %s while a write of the line that got an error BRESP waits for its retry",
              (unsigned long long)line, describe(*t).c_str());
  else if (state.writes_open)
    env->fail("reference: memory read of line %011llx for %s while %d write(s) of the line wait for BRESP", (unsigned long long)line,
              describe(*t).c_str(), state.writes_open);
  if (++t->memory_reads > 1 + t->memory_errors) env->fail("reference: line %011llx read %d times for %s", (unsigned long long)line, t->memory_reads, describe(*t).c_str());
  free_tracker(t);
}

void Reference::on_mem_write_done(int slice, uint64_t line) {
  LineState& state = lines_[line];
  if (serving(state) && state.queue.front()->reply == kReplyAtomic && !state.queue.front()->memory_reads)
    env->cover("atomic waits for a queued victim write of its line");
  if (state.io_bursts) env->cover("I/O access waits for a queued victim write of its line");
  if (state.writes_open > 0)
    state.writes_open--;
  else
    env->fail("reference: BRESP for line %011llx at slice %d with no write of it taken", (unsigned long long)line, slice);
}

// One write of a line is in flight at a time, so each BRESP answers the front attempt
void Reference::on_mem_write_response(int slice, uint64_t line, int resp) {
  LineState& state = lines_[line];
  if (state.retrying.empty()) {
    env->fail("reference: BRESP for line %011llx at slice %d with no write of it in flight", (unsigned long long)line, slice);
    return;
  }
  int attempts = state.retry_attempts.front();
  if (resp == 0) {
    state.retrying.pop_front();
    state.retry_attempts.pop_front();
    if (attempts > 1) expected_write_recoveries++;
    if (attempts > 1) env->cover("memory write error cleared by a retry");
    if (failed_lines[slice].erase(line)) env->cover("failed line written again");
    on_mem_write_done(slice, line);
    return;
  }
  if (attempts <= mem_retry) {
    state.retry_due = true;
    return;
  }
  state.retrying.pop_front();
  state.retry_attempts.pop_front();
  shadow_of(line).mark(3);
  if (static_cast<int>(failed_lines[slice].size()) < 8 || failed_lines[slice].count(line)) {
    failed_lines[slice].insert(line);
    expected_write_failures++;
    env->cover("memory write failed into the failed-line table");
  } else {
    env->cover("memory write failed with the failed-line table full");
    if (!poison_all[slice]) poison_all_at[slice] = env->cycle;
    poison_all[slice] = true;
    expected_table_full++;
  }
  on_mem_write_done(slice, line);
}

void Reference::on_mem_read_done(int slice, uint64_t line, int buffer, int slverr_beats, int decerr_beats) {
  bool error = slverr_beats || decerr_beats;
  int  attempts = 1;
  LineState& state = lines_[line];

  // Each attempt writes both rows again, so an upset lasts until the next one
  int  upset  = 0;
  auto marked = buffer_upsets_.find({slice, buffer});
  if (marked != buffer_upsets_.end()) {
    upset = marked->second;
    buffer_upsets_.erase(marked);
  }
  auto open = io_reads_.find({slice, buffer});
  if (open != io_reads_.end() && open->second.line == line) {
    PendingRead& read = open->second.read;
    read.attempts++;
    read.slverr = slverr_beats;
    read.decerr = decerr_beats;
    read.uncorr = upset;
    attempts    = read.attempts;
  } else if (serving(state) && started(*state.queue.front())) {
    Transaction& t = *state.queue.front();
    t.read_attempts++;
    t.read_slverr = slverr_beats;
    t.read_decerr = decerr_beats;
    t.read_uncorr = upset;
    attempts      = t.read_attempts;
    if (upset && t.reply == kReplyAtomic) write_upsets_[line] |= upset;
  } else if (state.unclaimed.reads) {
    state.unclaimed.attempts++;
    state.unclaimed.slverr = slverr_beats;
    state.unclaimed.decerr = decerr_beats;
    state.unclaimed.uncorr = upset;
    attempts               = state.unclaimed.attempts;
  } else if (upset && state.io_bursts) {
    io_upsets_[line] |= upset;
  } else if (upset) {
    env->fail("reference: upset read of line %011llx into line buffer %d of slice %d serves no request and no I/O access", (unsigned long long)line,
              buffer, slice);
  }
  bool final = !error || decerr_beats || attempts > mem_retry;
  if (!final) return;
  if (decerr_beats) env->cover("memory read DECERR delivered poisoned");
  else if (error) env->cover("memory read SLVERR delivered poisoned after its retries");
  else if (attempts > 1) env->cover("memory read SLVERR cleared by a retry");
  if (error) expected_read_failures++;
  else if (attempts > 1) expected_read_recoveries++;
}

void Reference::on_mem_read_error(int slice, uint64_t line, int buffer) {
  LineState& state = lines_[line];
  auto open = io_reads_.find({slice, buffer});
  if (open != io_reads_.end() && open->second.line == line)
    open->second.read.errors++;
  else if (serving(state))
    state.queue.front()->memory_errors++;
  else if (state.unclaimed.reads)
    state.unclaimed.errors++;
}

void Reference::on_mem_write(int slice, uint64_t line, const LineData& data, int poison) {
  LineState& state = lines_[line];
  if (poison) env->cover("poisoned beat written to memory");

  // The first write after an open SnpUnique is the atomic's new line or the
  // I/O write's merged line, and must fit exactly one of them
  auto meeting = meeting_on(line);
  if (meeting != meetings_.end()) {
    Meeting&           open = meeting->second;
    const Transaction& t    = *open.atomic;
    LineData           old  = open.data ? open.snooped : shadow_of(line).data;
    bool               marked[2];
    for (int b = 0; b < 2; b++) marked[b] = open.data ? (open.poison >> b & 1) != 0 : expected_poison(t, b);
    LineData atomic_line = atomic_line_of(t, old, marked);
    int      marks       = (marked[0] ? 1 : 0) | (marked[1] ? 2 : 0);
    bool     atomic_fits = beats_equal(data, atomic_line, poison) && poison == marks;
    bool     io_fits     = false;
    for (const auto& pending : state.io_pending) io_fits = io_fits || (pending.second.mask != ~0ull && beats_equal(data, merge(old, pending.second), poison));
    if (atomic_fits == io_fits) {
      env->fail("reference: write of line %011llx after its SnpUnique fits %s", (unsigned long long)line,
                atomic_fits ? "both the atomic served first and the I/O write served first" : "neither the atomic served first nor the I/O write served first");
      return;
    }
    if (atomic_fits) {
      TransactionPtr atomic = open.atomic;
      atomic_first(meeting, "memory write");
      atomic->atomic_line    = atomic_line;
      atomic->atomic_poison  = marks;
      atomic->atomic_written = true;
      state.pending_writes.push_back({atomic_line, marks});
      state.writes_open++;
    } else {
      io_first(meeting, "memory write");
    }
  }
  if (!state.retrying.empty()) {
    if (state.retrying.front().first != data || state.retrying.front().second != poison)
      env->fail("reference: write of line %011llx at slice %d while an earlier write of it is unanswered, or a retry with other data",
                (unsigned long long)line, slice);
    state.retry_attempts.front()++;
    state.retry_due = false;
    env->cover("memory write retried");
    return;
  }
  // An older write of the line may still be queued, so a write that does not
  // fit the uncorrectable rows is matched as usual. One that carries them
  // poisoned leaves their data unchecked.
  auto upset = write_upsets_.find(line);
  if (upset != write_upsets_.end()) {
    int lost = upset->second;
    for (auto it = state.pending_writes.begin(); it != state.pending_writes.end(); ++it) {
      if (poison != (it->second | lost) || !beats_equal(data, it->first, lost)) continue;
      state.pending_writes.erase(it);
      state.retrying.push_back({data, poison});
      state.retry_attempts.push_back(1);
      shadow_of(line).mark(lost);
      write_upsets_.erase(upset);
      return;
    }
  }
  for (auto it = state.pending_writes.begin(); it != state.pending_writes.end(); ++it) {
    if (it->first == data && it->second == poison) {
      state.pending_writes.erase(it);
      state.retrying.push_back({data, poison});
      state.retry_attempts.push_back(1);
      return;
    }
  }

  // The new line of an atomic may reach memory ahead of its AtomicData, which
  // can still wait for m_dat or for a CompAck due to its tracker. A failed CAS
  // or a poisoned operand writes the line unchanged, so this match must come
  // ahead of the I/O writes of the line.
  if (serving(state)) {
    Transaction& t     = *state.queue.front();
    bool         known = t.snoop_data || (t.memory_reads && !t.unique_wait && (!t.unique_mask || t.unique_sent));
    if (t.reply == kReplyAtomic && !t.protocol && !t.atomic_sent && !t.atomic_written && known) {
      bool marked[2];
      for (int b = 0; b < 2; b++) marked[b] = t.snoop_data ? (t.snooped_poison >> b & 1) != 0 : expected_poison(t, b);
      LineData next  = atomic_line_of(t, shadow_of(line).data, marked);
      int      marks = (marked[0] ? 1 : 0) | (marked[1] ? 2 : 0);
      if (beats_equal(data, next, poison) && poison == marks) {
        t.atomic_line    = next;
        t.atomic_poison  = marks;
        t.atomic_written = true;
        state.writes_open++;
        state.retrying.push_back({data, poison});
        state.retry_attempts.push_back(1);
        env->cover("atomic line written before its AtomicData");
        return;
      }
    }
  }
  if (state.io && (poison || data == shadow_of(line).data || matches_io(line, data))) {
    state.writes_open++;
    state.retrying.push_back({data, poison});
    state.retry_attempts.push_back(1);
    return;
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
  int     poison   = (data.poison[0] ? 1 : 0) | (data.poison[1] ? 2 : 0);
  if (poison & ~expected.marks())
    env->fail("reference: core %d receives line %011llx with beat mask %d poisoned, and poison reached only mask %d", core,
              (unsigned long long)line, poison, expected.marks());
  else if (!clean_beats_match(line, data.data, poison) && !matches_io(line, data.data))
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
  if (expected.marked(word / 4)) return;
  if (value != expected.data[word]) {
    LineData probe = expected.data;
    probe[word]    = value;
    if (matches_io(line, probe)) return;
  }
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
  for (const auto& [key, beats] : buffer_upsets_)
    env->fail("reference: upset rows %d of line buffer %d of slice %d were never read from memory", beats, key.second, key.first);
  for (const auto& [line, beats] : write_upsets_)
    env->fail("reference: uncorrectable rows %d of line %011llx never reached memory", beats, (unsigned long long)line);
  for (const auto& [key, meeting] : meetings_)
    env->fail("reference: nothing told whether the atomic or the I/O write sent the SnpUnique of line %011llx htid %d", (unsigned long long)meeting.line, key.second);
  for (const auto& [key, snoop] : io_snoops_)
    env->fail("reference: I/O snoop of line %011llx htid %d still waits for %08x at the end", (unsigned long long)snoop.line, key.second, snoop.wait);
  for (const auto& [key, recovery] : recoveries_)
    env->fail("reference: recovery of slice %d set %d still waits for %08x at the end", key.first, recovery.set, recovery.wait);
  for (const auto& [key, recall] : recalls_)
    env->fail("reference: recall of line %011llx at slice %d htid %d still waits for %08x at the end", (unsigned long long)recall.line,
              key.first, recall.htid, recall.wait | (recall.present & ~recall.sent));
  for (const auto& [line, state] : lines_) {
    if (!state.queue.empty()) env->fail("reference: line %011llx still has %zu requests at the end", (unsigned long long)line, state.queue.size());
    if (state.unclaimed.reads) env->fail("reference: line %011llx has %d memory read(s) that no request claimed", (unsigned long long)line, state.unclaimed.reads);
    if (!state.pending_writes.empty())
      env->fail("reference: line %011llx has %zu WriteData never written to memory", (unsigned long long)line, state.pending_writes.size());
    if (!state.retrying.empty())
      env->fail("reference: write of line %011llx got an error BRESP and was not retried", (unsigned long long)line);
    if (!state.io_pending.empty())
      env->fail("reference: line %011llx has %zu I/O writes never completed", (unsigned long long)line, state.io_pending.size());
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
      if ((entry->poison & ~expected.marks()) || !beats_equal(entry->data, expected.data, entry->poison))
        env->fail("reference: core %d ends with a stale copy of line %011llx (%s)", core, (unsigned long long)line, cache_state_name(entry->state));
    }
    if (dirty_holder >= 0) continue;
    int  slice    = line_slice(line);
    if (failed_lines[slice].count(line) || poison_all[slice]) continue;
    int poisoned = env->backing.beats_poisoned(line);
    if ((poisoned & ~expected.marks()) || !beats_equal(env->backing.read(line), expected.data, poisoned))
      env->fail("reference: memory ends with a stale line %011llx and no dirty copy holds the last write", (unsigned long long)line);
  }
}

// ----------------------------------------------------------------------------
// Poison expected on a beat read from memory
// ----------------------------------------------------------------------------
bool Reference::beats_equal(const LineData& data, const LineData& expected, int poison) {
  for (int word = 0; word < kWords; word++)
    if (!(poison >> (word / 4) & 1) && data[word] != expected[word]) return false;
  return true;
}

// A poisoned beat carries no data to check
bool Reference::clean_beats_match(uint64_t line, const LineData& data, int poison) { return beats_equal(data, shadow_of(line).data, poison); }

bool Reference::expected_poison(const Transaction& t, int beat) const {
  if ((t.read_slverr | t.read_decerr | t.read_uncorr) >> beat & 1) return true;
  return failed_lines[t.slice].count(t.request.line) || poison_all[t.slice];
}

// ----------------------------------------------------------------------------
// Far atomics
// ----------------------------------------------------------------------------
uint64_t Reference::atomic_result(int atop, int atsize, uint64_t old_value, uint64_t operand, uint64_t compare) {
  uint64_t mask = atsize ? ~0ull : 0xffffffffull;
  int      bits = atsize ? 64 : 32;
  old_value &= mask;
  operand &= mask;
  compare &= mask;
  auto as_signed = [&](uint64_t value) {
    return bits == 64 ? static_cast<int64_t>(value) : static_cast<int64_t>(static_cast<int32_t>(static_cast<uint32_t>(value)));
  };
  switch (atop) {
    case 0: return operand;
    case 1: return (old_value + operand) & mask;
    case 2: return as_signed(old_value) < as_signed(operand) ? old_value : operand;
    case 3: return as_signed(old_value) > as_signed(operand) ? old_value : operand;
    case 4: return old_value < operand ? old_value : operand;
    case 5: return old_value > operand ? old_value : operand;
    case 6: return old_value == compare ? operand : old_value;
  }
  return old_value;
}

LineData Reference::atomic_line_of(const Transaction& t, const LineData& old, const bool poison[2]) const {
  const Request& request = t.request;
  int            word    = request.offset / 8;
  int            shift   = (request.offset % 8) * 8;
  uint64_t       mask    = request.atsize ? ~0ull : 0xffffffffull;
  LineData       next    = old;
  if (poison[request.offset / 32]) return next;
  uint64_t result = atomic_result(request.atop, request.atsize, (old[word] >> shift) & mask, request.operand, request.compare);
  next[word]      = (next[word] & ~(mask << shift)) | ((result & mask) << shift);
  return next;
}

void Reference::on_atomic_data(int slice, const OutData& beat) {
  // AtomicData before any write of the line shows that the atomic came first
  auto waiting = by_txn_.find({beat.target, beat.txn});
  if (waiting != by_txn_.end())
    for (auto meeting = meetings_.begin(); meeting != meetings_.end(); ++meeting)
      if (meeting->second.atomic == waiting->second) {
        atomic_first(meeting, "AtomicData");
        break;
      }
  TransactionPtr t = by_txn(beat.target, beat.txn, "AtomicData");
  if (!t) return;
  if (t->protocol || t->reply != kReplyAtomic || t->atomic_sent) {
    env->fail("reference: unexpected AtomicData for %s", describe(*t).c_str());
    return;
  }
  if (t->slice != slice) env->fail("reference: AtomicData from slice %d for %s", slice, describe(*t).c_str());
  bind_htid(t, beat.htid, "AtomicData");

  // AtomicData names no line buffer, so a read of an unheld line made during
  // an I/O burst, which was kept by its buffer, is taken here. The latest
  // read of the line since the atomic was accepted is taken.
  if (!t->snoop_data && t->unique_mask == 0 && t->memory_reads == 0) {
    int buffer = -1;
    uint64_t latest = 0;
    for (const auto& [key, open] : io_reads_)
      if (key.first == t->slice && open.line == t->request.line && open.cycle >= t->accepted && open.cycle >= latest) {
        buffer = key.second;
        latest = open.cycle;
      }
    if (buffer >= 0) {
      claim_io_read(t, buffer);
      atomic_reads_in_io++;
      env->cover("memory read during an I/O burst claimed by an atomic");
    }
  }
  if (!t->snoop_data && (t->unique_wait || (t->unique_mask && !t->unique_sent) || t->memory_reads == 0))
    env->fail("reference: AtomicData before the old line was known for %s", describe(*t).c_str());
  if (beat.state != 0) env->fail("reference: AtomicData with state %d for %s", beat.state, describe(*t).c_str());

  // Old line from the first snooped copy, else from memory
  const Request& request  = t->request;
  Shadow&        expected = shadow_of(request.line);
  int            half     = request.offset / 32;
  int            word     = request.offset / 8;
  int            shift    = (request.offset % 8) * 8;
  bool           poison[2];
  for (int b = 0; b < 2; b++) poison[b] = t->snoop_data ? (t->snooped_poison >> b & 1) != 0 : expected_poison(*t, b);
  uint64_t mask      = request.atsize ? ~0ull : 0xffffffffull;
  uint64_t old_value = (expected.data[word] >> shift) & mask;

  if (beat.poison[0] != poison[half])
    env->fail("reference: AtomicData poison %d, expected %d for %s", beat.poison[0], poison[half], describe(*t).c_str());
  if (!poison[half] && beat.data[0] != old_value)
    env->fail("reference: AtomicData old value %016llx, expected %016llx for %s", (unsigned long long)beat.data[0],
              (unsigned long long)old_value, describe(*t).c_str());
  for (int other = 1; other < 4; other++)
    if (beat.data[other]) env->fail("reference: AtomicData word %d not zero for %s", other, describe(*t).c_str());

  // New line written to memory with the poison marks of the old one
  LineData next = atomic_line_of(*t, expected.data, poison);
  if (poison[half]) env->cover("atomic on a poisoned operand");
  int marks = (poison[0] ? 1 : 0) | (poison[1] ? 2 : 0);
  // Holders may still read the old line until their SnpUnique lands, so the
  // shadow takes the new line only when the tracker retires
  LineState& state = lines_[request.line];
  if (t->atomic_written) {
    if (next != t->atomic_line || marks != t->atomic_poison)
      env->fail("reference: AtomicData for %s does not fit the line written to memory before it", describe(*t).c_str());
  } else {
    state.pending_writes.push_back({next, marks});
    state.writes_open++;
  }
  t->atomic_line   = next;
  t->atomic_poison = marks;
  t->atomic_sent   = true;
  env->cover("AtomicData");
  try_retire(request.line);
}

// ----------------------------------------------------------------------------
// I/O writes, visible somewhere between AW and BRESP
// ----------------------------------------------------------------------------
LineData Reference::merge(const LineData& data, const IoBytes& write) {
  LineData result = data;
  for (int byte = 0; byte < 64; byte++) {
    if (!(write.mask >> byte & 1)) continue;
    int shift          = (byte % 8) * 8;
    result[byte / 8]   = (result[byte / 8] & ~(0xffull << shift)) | (static_cast<uint64_t>(write.bytes[byte]) << shift);
  }
  return result;
}

bool Reference::snoop_outstanding(uint64_t line) const {
  auto found = lines_.find(line);
  if (found == lines_.end() || found->second.queue.empty() || !found->second.queue.front()->head) return false;
  const Transaction& head = *found->second.queue.front();
  return head.forward_wait || head.invalidate_wait || head.unique_wait;
}

// A line may be served for an I/O burst from its address handshake to its last response
void Reference::io_open(uint64_t line) { lines_[line].io_bursts++; }

void Reference::io_close(uint64_t line) {
  LineState& state = lines_[line];
  if (state.io_bursts > 0) state.io_bursts--;
  if (!state.io_bursts) io_upsets_.erase(line);
}

void Reference::io_write_begin(int tag, uint64_t line, const IoBytes& write) {
  LineState& state = lines_[line];
  if (snoop_outstanding(line)) env->cover("I/O write behind an outstanding snoop response");
  shadow_of(line);
  state.io = true;
  state.io_pending.push_back({tag, write});
}

void Reference::commit_io(uint64_t line, LineState& state, size_t index) {
  Shadow&        expected = shadow_of(line);
  const IoBytes& write    = state.io_pending[index].second;

  // A holder that has not yet answered the snoop of this write still sends
  // the line as it was before the write
  for (auto& [key, snoop] : io_snoops_)
    if (snoop.line == line) snoop.before.push_back(expected);
  expected.data = merge(expected.data, write);
  for (int half = 0; half < 2; half++)
    if (((write.mask >> (32 * half)) & 0xffffffffull) == 0xffffffffull) expected.beats &= ~(1 << half);
  if (expected.beats == 0) {
    expected.poison = false;
    expected.beats  = 3;
  }
  state.io_pending.erase(state.io_pending.begin() + static_cast<long>(index));
}

void Reference::io_write_end(int tag) {
  // The I/O write completes only after an atomic served ahead of it, so its
  // completion while the order is open shows that it came first
  for (auto meeting = meetings_.begin(); meeting != meetings_.end();) {
    auto following = std::next(meeting);
    bool mine      = false;
    for (const auto& pending : lines_[meeting->second.line].io_pending) mine = mine || pending.first == tag;
    if (mine) io_first(meeting, "I/O write completion");
    meeting = following;
  }
  for (auto& [line, state] : lines_) {
    bool mine = false;
    for (const auto& pending : state.io_pending) mine = mine || pending.first == tag;
    while (mine && !state.io_pending.empty()) {
      bool last = state.io_pending.front().first == tag;
      commit_io(line, state);
      if (last) {
        mine = false;
        for (const auto& pending : state.io_pending) mine = mine || pending.first == tag;
      }
    }
  }
}

// Pending writes of a line show in burst order, but the line operations of one
// burst on the same line (a WRAP burst that leaves a line and comes back) are
// not ordered with each other. Contents that match commit what they show.
bool Reference::settle_io(uint64_t line, const std::function<bool(const LineData&)>& match) {
  auto found = lines_.find(line);
  if (found == lines_.end()) return false;
  LineState& state   = found->second;
  auto&      pending = state.io_pending;
  LineData   base    = shadow_of(line).data;
  size_t     first   = 0;
  while (first < pending.size()) {
    size_t last = first;
    while (last < pending.size() && pending[last].first == pending[first].first) last++;
    size_t count = last - first;
    for (uint32_t subset = 1; count < 8 && subset < (1u << count); subset++) {
      LineData probe = base;
      for (size_t i = 0; i < count; i++)
        if (subset >> i & 1) probe = merge(probe, pending[first + i].second);
      if (!match(probe)) continue;
      for (size_t i = 0; i < first; i++) commit_io(line, state);
      for (size_t i = count; i-- > 0;)
        if (subset >> i & 1) commit_io(line, state, i);
      if (subset + 1 != (1u << count)) env->cover("part of a burst seen on a line it reaches twice");
      return true;
    }
    for (size_t i = first; i < last; i++) base = merge(base, pending[i].second);
    first = last;
  }
  return false;
}

bool Reference::matches_io(uint64_t line, const LineData& data) {
  auto found = lines_.find(line);
  if (found == lines_.end() || found->second.io_pending.empty()) return false;
  if (!settle_io(line, [&](const LineData& probe) { return probe == data; })) return false;
  env->cover("I/O write observed before its BRESP");
  return true;
}

bool Reference::beat_matches(const Shadow& version, int beat, const uint8_t* bytes, uint32_t mask, bool slverr) {
  bool poisoned = version.poison && (version.beats >> beat & 1);
  if (slverr != poisoned) return false;
  if (poisoned) return true;
  for (int byte = 0; byte < 32; byte++) {
    int index = beat * 32 + byte;
    if ((mask >> byte & 1) && static_cast<uint8_t>(version.data[index / 8] >> ((index % 8) * 8)) != bytes[byte]) return false;
  }
  return true;
}

bool Reference::io_read_check(uint64_t line, int beat, const uint8_t* bytes, uint32_t mask, bool slverr, std::string& why) {
  Shadow& expected = shadow_of(line);
  auto    upset    = io_upsets_.find(line);
  bool    lost     = upset != io_upsets_.end() && (upset->second >> beat & 1);
  bool    poisoned = (expected.poison && (expected.beats >> beat & 1)) || lost;
  char    text[200];
  if (slverr != poisoned) {
    snprintf(text, sizeof text, "RRESP %s on half %d of line %011llx, expected %s", slverr ? "SLVERR" : "OKAY", beat,
             (unsigned long long)line, poisoned ? "SLVERR" : "OKAY");
    why = text;
    return false;
  }
  if (poisoned || beat_matches(expected, beat, bytes, mask, false)) return true;

  // Try the pending writes of the line
  auto same = [&](const LineData& probe) {
    Shadow version = expected;
    version.data   = probe;
    return beat_matches(version, beat, bytes, mask, false);
  };
  if (settle_io(line, same)) return true;
  snprintf(text, sizeof text, "read data of half %d of line %011llx differs from the last write", beat, (unsigned long long)line);
  why = text;
  return false;
}

// ----------------------------------------------------------------------------
// Snoops of I/O line operations
// ----------------------------------------------------------------------------
void Reference::io_snoop(const Snoop& snoop, LineState& state) {
  const Directory& dir = state.directory;
  uint32_t         want = dir.present;
  if (snoop.opcode == kSnpCopy) want = dir.state == kDirU ? dir.present : (dir.state == kDirO ? 1u << dir.owner : 0);
  if (snoop.targets != want || htid_class(snoop.htid) != kHtidTracker)
    env->fail("reference: I/O %s of line %011llx to %08x htid %d, state %d presence %08x", snoop_name(snoop.opcode),
              (unsigned long long)snoop.line, snoop.targets, snoop.htid, dir.state, dir.present);
  if (serving(state)) state.queue.front()->head = false;
  if (!state.queue.empty()) env->cover("request queued behind an I/O access");
  auto holder = by_htid_.find({snoop.slice, snoop.htid});
  if (holder != by_htid_.end())
    env->fail("reference: I/O %s of line %011llx uses htid %d while %s still holds it", snoop_name(snoop.opcode), (unsigned long long)snoop.line,
              snoop.htid, describe(*holder->second).c_str());
  state.parked = true;
  if (snoop.opcode != kSnpCopy) write_directory(snoop.line, state, Directory{});
  io_snoops_[{snoop.slice, snoop.htid}] = {snoop.line, snoop.opcode, snoop.targets};
  env->cover(snoop.opcode == kSnpCopy ? "SnpCopy of an I/O read" : "I/O write snoop");
}

bool Reference::io_response(int slice, int htid, int source, const InData* data) {
  auto found = io_snoops_.find({slice, htid});
  if (found == io_snoops_.end()) return false;
  IoSnoop& snoop = found->second;
  if (!(snoop.wait >> source & 1)) {
    env->fail("reference: response from core %d to the I/O snoop of line %011llx, which does not wait for it", source, (unsigned long long)snoop.line);
    return true;
  }
  if (data) {
    if (snoop.opcode == kSnpInvalidate) env->fail("reference: SnpRespData to SnpInvalidate from core %d", source);
    bool late = !snoop.before.empty();
    if (snoop_data_fits(slice, htid, source, data->data, data->poison)) {
      if (late) env->cover("late SnpRespData to an I/O write snoop");
    } else if (late) {
      env->fail("reference: late SnpRespData from core %d for line %011llx differs from the line before the I/O write", source,
                (unsigned long long)snoop.line);
    } else if (!matches_io(snoop.line, data->data)) {
      env->fail("reference: SnpRespData from core %d for line %011llx differs from the last write", source, (unsigned long long)snoop.line);
    }
  }
  snoop.wait &= ~(1u << source);
  if (snoop.wait) return true;
  uint64_t   line  = snoop.line;
  LineState& state = lines_[line];
  io_snoops_.erase(found);
  state.parked = false;
  return true;
}

// Line a snooped core may return. Nothing is applied to a line while the
// SnpUnique of an atomic, or one shared with an I/O write, waits for answers.
// An I/O write is applied once its merged line is seen, which can be before
// its last answer, so that answer must carry the line as it was before.
const Reference::Shadow* Reference::snoop_data_version(int slice, int htid, int source) {
  auto meeting = meetings_.find({slice, htid});
  if (meeting != meetings_.end()) return (meeting->second.wait >> source & 1) ? &shadow_of(meeting->second.line) : nullptr;
  auto io = io_snoops_.find({slice, htid});
  if (io != io_snoops_.end()) {
    if (!(io->second.wait >> source & 1)) return nullptr;
    return io->second.before.empty() ? &shadow_of(io->second.line) : &io->second.before.front();
  }
  auto owner = by_htid_.find({slice, htid});
  if (owner == by_htid_.end()) return nullptr;
  const Transaction& t = *owner->second;
  if (t.reply != kReplyAtomic || !(t.unique_wait >> source & 1)) return nullptr;
  return &shadow_of(t.request.line);
}

bool Reference::snoop_data_fits(int slice, int htid, int source, const LineData& data, int poison) {
  const Shadow* version = snoop_data_version(slice, htid, source);
  return version && !(poison & ~version->marks()) && beats_equal(data, version->data, poison);
}

// ----------------------------------------------------------------------------
// Far atomic and partial I/O write on one held line
// ----------------------------------------------------------------------------
// Both send SnpUnique to P with a tracker htid, and the one served second
// finds the line in I and sends no snoop. Either may be served first, so the
// SnpUnique is kept open and its answers collected until a later message fits
// one order only: AtomicData before any write of the line (atomic first), the
// first write of the line (the atomic's new line or the merged I/O line), or
// the I/O write's completion on s_axi (I/O first, because an atomic served
// first ends before the I/O write is looked up).
bool Reference::open_meeting(const Snoop& snoop, LineState& state) {
  if (!state.io_bursts || (serving(state) && started(*state.queue.front()))) return false;
  bool partial = false;
  for (const auto& pending : state.io_pending) partial = partial || pending.second.mask != ~0ull;
  if (!partial || snoop.targets != state.directory.present) return false;
  TransactionPtr atomic = first_match(state, kClassAtomic, [&](const Transaction& t) { return t.unique_mask && snoop.targets == t.unique_mask; });
  if (!atomic) return false;
  if (htid_class(snoop.htid) != kHtidTracker)
    env->fail("reference: SnpUnique of line %011llx carries htid %d, not a tracker", (unsigned long long)snoop.line, snoop.htid);
  auto holder = by_htid_.find({snoop.slice, snoop.htid});
  if (holder != by_htid_.end())
    env->fail("reference: SnpUnique of line %011llx uses htid %d while %s still holds it", (unsigned long long)snoop.line, snoop.htid,
              describe(*holder->second).c_str());
  if (serving(state)) state.queue.front()->head = false;
  state.parked = true;
  write_directory(snoop.line, state, Directory{});
  Meeting meeting;
  meeting.line    = snoop.line;
  meeting.targets = snoop.targets;
  meeting.wait    = snoop.targets;
  meeting.atomic  = atomic;
  meetings_[{snoop.slice, snoop.htid}] = meeting;
  env->cover("SnpUnique of an atomic or a partial I/O write");
  return true;
}

bool Reference::meeting_response(int slice, int htid, int source, int opcode, const InData* data) {
  auto found = meetings_.find({slice, htid});
  if (found == meetings_.end()) return false;
  Meeting& meeting = found->second;
  if (!(meeting.wait >> source & 1)) {
    env->fail("reference: answer from core %d to the SnpUnique of line %011llx, which does not wait for it", source, (unsigned long long)meeting.line);
    return true;
  }
  if (opcode == kSnpRespFwded) env->fail("reference: SnpRespFwded to SnpUnique from core %d", source);
  if (data) {
    if (data->line != meeting.line) env->fail("reference: SnpRespData names line %011llx for the SnpUnique of line %011llx", (unsigned long long)data->line, (unsigned long long)meeting.line);
    if (!snoop_data_fits(slice, htid, source, data->data, data->poison))
      env->fail("reference: SnpRespData from core %d to SnpUnique differs from the last write of line %011llx", source, (unsigned long long)meeting.line);
    if (!meeting.data) {
      meeting.data    = true;
      meeting.snooped = data->data;
      meeting.poison  = data->poison;
    }
  }
  meeting.wait &= ~(1u << source);
  return true;
}

std::map<std::pair<int, int>, Reference::Meeting>::iterator Reference::meeting_on(uint64_t line) {
  for (auto found = meetings_.begin(); found != meetings_.end(); ++found)
    if (found->second.line == line) return found;
  return meetings_.end();
}

void Reference::atomic_first(std::map<std::pair<int, int>, Meeting>::iterator found, const char* why) {
  Meeting meeting = found->second;
  int     htid    = found->first.second;
  meetings_.erase(found);
  lines_[meeting.line].parked = false;
  TransactionPtr t = elect(meeting.atomic, "SnpUnique");
  if (!t) return;
  t->unique_mask    = meeting.targets;
  t->unique_sent    = true;
  t->unique_wait    = meeting.wait;
  t->snoop_data     = meeting.data;
  t->snooped        = meeting.snooped;
  t->snooped_poison = meeting.poison;
  t->memory_reads += meeting.reads;
  bind_htid(t, htid, "SnpUnique");
  meetings_atomic_first++;
  if (env->config.verbose) env->note("reference: atomic served first on line %011llx, shown by %s", (unsigned long long)meeting.line, why);
  env->cover("atomic served ahead of a partial I/O write on its line");
}

void Reference::io_first(std::map<std::pair<int, int>, Meeting>::iterator found, const char* why) {
  Meeting    meeting = found->second;
  auto       key     = found->first;
  LineState& state   = lines_[meeting.line];
  meetings_.erase(found);
  state.parked = meeting.wait != 0;
  if (meeting.wait) io_snoops_[key] = {meeting.line, kSnpUnique, meeting.wait};
  meetings_io_first++;
  if (env->config.verbose) env->note("reference: I/O write served first on line %011llx, shown by %s", (unsigned long long)meeting.line, why);
  env->cover("partial I/O write served ahead of an atomic on its line");
}

// ----------------------------------------------------------------------------
// Set recovery
// ----------------------------------------------------------------------------
void Reference::on_invalidate_set(const Snoop& snoop) {
  env->cover("SnpInvalidateSet");
  int set = line_set(snoop.line);
  if (snoop.targets != 0xffffffffu) env->fail("reference: SnpInvalidateSet to %08x, expected every core", snoop.targets);
  if (htid_class(snoop.htid) != kHtidVictim) env->fail("reference: SnpInvalidateSet carries htid %d, not a victim entry", snoop.htid);
  if (line_slice(snoop.line) != snoop.slice) env->fail("reference: SnpInvalidateSet address %011llx does not hash to slice %d", (unsigned long long)snoop.line, snoop.slice);
  if ((snoop.line >> 3) / TB_SF_SETS) env->fail("reference: SnpInvalidateSet address %011llx has tag bits set", (unsigned long long)snoop.line);
  for (auto& [line, state] : lines_) {
    if (line_slice(line) != snoop.slice || line_set(line) != set) continue;
    if (state.unclaimed.reads) env->fail("reference: SnpInvalidateSet after a memory read of line %011llx for a request to it", (unsigned long long)line);
    if (serving(state)) {
      Transaction& head = *state.queue.front();
      if (started(head)) env->fail("reference: SnpInvalidateSet while a looked-up tracker serves line %011llx: %s", (unsigned long long)line, describe(head).c_str());
      head.head = false;
    }
    if (state.recalling) env->fail("reference: SnpInvalidateSet while line %011llx of the set is recalling", (unsigned long long)line);
    state.parked = true;
    write_directory(line, state, Directory{});
  }
  recoveries_[{snoop.slice, snoop.htid}] = {set, snoop.targets, env->cycle};
}

// ----------------------------------------------------------------------------
// Uncorrectable data-buffer rows
// ----------------------------------------------------------------------------
void Reference::upset_buffer(int slice, int buffer, int beats) { buffer_upsets_[{slice, buffer}] |= beats; }

void Reference::upset_write(uint64_t line, int beats) { write_upsets_[line] |= beats; }

// An entry made uncorrectable by the testbench, at the write that upsets it
void Reference::on_sf_upset(int slice, int set) {
  for (const auto& [line, state] : lines_) {
    if (line_slice(line) != slice || line_set(line) != set) continue;
    if (!state.queue.empty()) env->cover("uncorrectable entry in a set with live trackers");
    if (state.under_grant) env->cover("uncorrectable entry in a set under a Grant");
  }
}

void Reference::recovery_response(int slice, int htid, int source, const InData* data) {
  Recovery& recovery = recoveries_[{slice, htid}];
  if (!(recovery.wait >> source & 1)) {
    env->fail("reference: response from core %d to SnpInvalidateSet after its SnpResp", source);
    return;
  }
  if (data) {
    if (line_slice(data->line) != slice || line_set(data->line) != recovery.set)
      env->fail("reference: SnpRespData to SnpInvalidateSet names line %011llx outside slice %d set %d", (unsigned long long)data->line, slice, recovery.set);
    if ((data->poison & ~shadow_of(data->line).marks()) || !clean_beats_match(data->line, data->data, data->poison))
      env->fail("reference: SnpRespData to SnpInvalidateSet for line %011llx differs from the last write", (unsigned long long)data->line);
    lines_[data->line].pending_writes.push_back({data->data, data->poison});
    lines_[data->line].writes_open++;
    env->cover("dirty line returned by set recovery");
    return;
  }
  recovery.wait &= ~(1u << source);
  if (recovery.wait) return;
  recovery_cycles.push_back(env->cycle - recovery.started);
  int set = recovery.set;
  recovery_released[{slice, set}] = env->cycle;
  recoveries_.erase({slice, htid});
  for (auto& [line, state] : lines_) {
    if (line_slice(line) != slice || line_set(line) != set) continue;
    state.parked = false;
  }
}
