// ============================================================================
// tb_core.cpp
// Core model with private cache and store buffer
// ============================================================================
#include "tb.h"
#include "tb_proto.h"

// ----------------------------------------------------------------------------
// Deliberate breaches of requester obligation 12
// ----------------------------------------------------------------------------
namespace {
struct HeldAck {
  int      slice = 0;
  int      htid  = 0;
  uint64_t since = 0;
};
struct Breach {
  bool                sent = false;
  std::map<int, int>  copies;
  std::deque<HeldAck> acks;
};
Breach breach_state[kCores];

bool breaking(int core, CoreBreach kind) { return core_breach == kind && breach_core == core; }
}  // namespace

const char* cache_state_name(CacheState state) {
  static const char* names[] = {"I", "S", "E", "O", "M"};
  return names[static_cast<int>(state)];
}

void Core::reset(int core) {
  index = core;
  breach_state[core] = Breach();
  if (core == 0) requester_monitor.reset();
  snoops_held_until = 0;
  stores_held_until = 0;
  acks_held_until    = 0;
  answers_held_until = 0;
  held_acks_.clear();
  held_answers_.clear();
  cache_.clear();
  writebacks_.clear();
  stores_.clear();
  outstanding_.clear();
  line_txn_.clear();
  snoops_.clear();
  snoop_timed_ = false;
  snoop_wait_lines_.clear();
  for (auto& slice : retried_)
    for (auto& queue : slice) queue.clear();
  program.clear();
  pc_         = 0;
  blocked_    = false;
  wait_until_ = 0;
  for (int& count : per_slice_) count = 0;
  for (uint64_t& cycle : released_) cycle = 0;
}

bool Core::quiet() const {
  return outstanding_.empty() && snoops_.empty() && stores_.empty() && writebacks_.empty() && held_acks_.empty() && held_answers_.empty() &&
         breach_state[index].acks.empty() && breach_state[index].copies.empty();
}

Core::CacheLine* Core::line_entry(uint64_t line) {
  auto found = cache_.find(line);
  return found == cache_.end() || found->second.state == CacheState::I ? nullptr : &found->second;
}

const Core::CacheLine* Core::find_line(uint64_t line) const {
  auto found = cache_.find(line);
  return found == cache_.end() || found->second.state == CacheState::I ? nullptr : &found->second;
}

const Core::WriteBackEntry* Core::find_writeback(uint64_t line) const {
  auto found = writebacks_.find(line);
  return found == writebacks_.end() ? nullptr : &found->second;
}

bool Core::holds(uint64_t line) const {
  const WriteBackEntry* writeback = find_writeback(line);
  // A writeback whose data has gone to the home no longer counts as a copy
  return find_line(line) != nullptr || (writeback && writeback->valid && !writeback->sent);
}

bool Core::holds_unique(uint64_t line) const {
  const CacheLine* entry = find_line(line);
  return entry && (entry->state == CacheState::E || entry->state == CacheState::M);
}

bool Core::line_busy(uint64_t line) const { return line_txn_.count(line) || writebacks_.count(line); }

std::string Core::describe_oldest(uint64_t& issued) const {
  std::string text;
  issued = ~0ull;
  for (const auto& [txn, entry] : outstanding_) {
    if (entry.issued >= issued) continue;
    issued = entry.issued;
    char buffer[200];
    snprintf(buffer, sizeof buffer, "core %d txn %d %s line %011llx slice %d issued at %llu%s%s", index, txn,
             request_name(entry.opcode), (unsigned long long)entry.line, entry.slice, (unsigned long long)entry.issued,
             entry.retried ? " (retried, waiting for PCrdGrant)" : "", entry.granted ? " (granted, waiting for data)" : "");
    text = buffer;
  }
  if (text.empty() && !snoops_.empty()) {
    char buffer[160];
    snprintf(buffer, sizeof buffer, "core %d holds a %s for line %011llx", index, snoop_name(snoops_.front().opcode),
             (unsigned long long)snoops_.front().line);
    text   = buffer;
    issued = 0;
  }
  return text;
}

// ----------------------------------------------------------------------------
// Per-cycle step
// ----------------------------------------------------------------------------
void Core::step() {
  clock_ = env->cycle;
  release_held();
  run_snoops();
  run_store_buffer();

  if (wait_until_ > clock_) return;
  top_up();
  if (pc_ >= program.size()) {
    blocked_ = false;
    return;
  }
  if (execute(program[pc_])) {
    pc_++;
    blocked_ = false;
    env->progress = clock_;
    if (pc_ >= program.size()) done_cycle = clock_;
  } else {
    blocked_ = true;
  }
}

bool Core::top_up() {
  size_t before = program.size();
  if (pc_ >= program.size() && refill) refill(*this);
  return program.size() != before;
}

bool Core::execute(const Operation& operation) {
  Config& config = env->config;
  switch (operation.kind) {
    case Operation::Load: {
      auto store = stores_.find(operation.line);
      if (store != stores_.end() && ((store->second.mask >> operation.word) & 1)) {
        uint64_t value = store->second.data[operation.word];
        env->reference.on_load(index, operation.line, operation.word, value, true);
        loads.push_back({operation.tag, operation.line, operation.word, value, clock_});
        return true;
      }
      CacheLine* entry = line_entry(operation.line);
      if (entry && entry->data_valid) {
        uint64_t value = entry->data[operation.word];
        entry->used    = clock_;
        env->reference.on_load(index, operation.line, operation.word, value, false);
        loads.push_back({operation.tag, operation.line, operation.word, value, clock_});
        return true;
      }
      if (entry || line_busy(operation.line) || outstanding_count() >= config.outstanding) return false;
      issue(kReadShared, operation.line);
      return false;
    }
    case Operation::LoadAhead: {
      if (line_entry(operation.line) || line_busy(operation.line)) return true;
      if (outstanding_count() >= config.outstanding) return false;
      issue(kReadShared, operation.line);
      return true;
    }
    case Operation::Store: {
      auto store = stores_.find(operation.line);
      if (store == stores_.end()) {
        if (static_cast<int>(stores_.size()) >= config.sb_entries) return false;
        store = stores_.emplace(operation.line, StoreEntry()).first;
      }
      store->second.data[operation.word] = operation.value;
      store->second.mask |= static_cast<uint8_t>(1u << operation.word);
      return true;
    }
    case Operation::Fence:
      for (const auto& [line, entry] : stores_)
        if (!entry.permission) return false;
      return true;
    case Operation::Wait:
      wait_until_ = clock_ + static_cast<uint64_t>(operation.count);
      return true;
    case Operation::Flush: {
      CacheLine* entry = line_entry(operation.line);
      if (!entry) return !line_busy(operation.line);
      if (line_busy(operation.line) || stores_.count(operation.line) || !entry->data_valid) return false;
      if (operation.value == 2 && (entry->state == CacheState::S || entry->state == CacheState::E)) {
        cache_.erase(operation.line);
        return true;
      }
      return evict(operation.line, operation.value == 1);
    }
    case Operation::WaitUntil:
      wait_until_ = operation.value;
      return true;
    case Operation::Signal:
      if (!outstanding_.empty() || !stores_.empty() || !writebacks_.empty()) return false;
      env->signals.insert(operation.count);
      return true;
    case Operation::Await:
      return env->signals.count(operation.count) != 0;
    case Operation::Stop:
      return false;

    // Atomic and raw requests wait for the line to be free of this core's traffic
    case Operation::Atomic:
    case Operation::Raw:
      if (line_busy(operation.line) || stores_.count(operation.line) || outstanding_count() >= config.outstanding) return false;
      issue_special(operation);
      return true;
  }
  return false;
}

void Core::issue_special(const Operation& operation) {
  int     txn = allocate_txn();
  Request request;
  request.opcode  = operation.kind == Operation::Atomic ? kAtomic : operation.opcode;
  request.line    = operation.line;
  request.source  = index;
  request.txn     = txn;
  request.atop    = operation.atop;
  request.atsize  = operation.atsize;
  request.offset  = operation.offset;
  request.operand = operation.value;
  request.compare = operation.compare;
  request.route   = operation.route;
  Outstanding entry;
  entry.opcode     = request.opcode;
  entry.line       = operation.line;
  entry.slice      = operation.route >= 0 ? operation.route : line_slice(operation.line);
  entry.issued     = clock_;
  entry.atomic     = operation.kind == Operation::Atomic;
  entry.raw        = operation.kind == Operation::Raw;
  entry.sent       = request;
  entry.atomic_tag = operation.tag;
  outstanding_[txn] = entry;
  line_txn_[operation.line] = txn;
  env->crossbar.send_request(index, request);
}

// ----------------------------------------------------------------------------
// Store buffer
// ----------------------------------------------------------------------------
void Core::run_store_buffer() {
  Config& config = env->config;
  for (auto it = stores_.begin(); it != stores_.end();) {
    uint64_t    line   = it->first;
    StoreEntry& entry  = it->second;
    CacheLine*  cached = line_entry(line);
    bool        unique = cached && (cached->state == CacheState::E || cached->state == CacheState::M);
    if (!entry.permission && unique) entry.permission = true;

    if (entry.permission) {
      if (!unique) {
        env->fail("core %d lost permission for line %011llx with stores not yet written", index, (unsigned long long)line);
        entry.permission = false;
        ++it;
        continue;
      }
      if (cached->data_valid) {
        if (!entry.write_timed) {
          entry.write_after = clock_ + static_cast<uint64_t>(env->random.range(0, config.write_delay));
          entry.write_timed = true;
        }
        if (clock_ >= entry.write_after && clock_ >= stores_held_until) {
          for (int word = 0; word < kWords; word++) {
            if (!((entry.mask >> word) & 1)) continue;
            cached->data[word] = entry.data[word];
            env->reference.on_store_written(index, line, word, entry.data[word]);
          }
          cached->state = CacheState::M;
          cached->used  = clock_;
          it            = stores_.erase(it);
          env->progress = clock_;
          continue;
        }
      }
    } else if (!line_busy(line) && outstanding_count() < config.outstanding) {
      bool copy = cached && cached->data_valid && (cached->state == CacheState::S || cached->state == CacheState::O);
      issue(copy ? kMakeUnique : kReadUnique, line);
    }
    ++it;
  }
}

bool Core::permission_pending() const {
  for (const auto& [line, entry] : stores_)
    if (entry.permission) return true;
  return false;
}

bool Core::snoop_must_hold(uint64_t line) const {
  auto found = stores_.find(line);
  return found != stores_.end() && found->second.permission;
}

// SnpInvalidateSet removes every line of its set, so it waits for each store
// with permission to one of them
static bool set_store_pending(const std::map<uint64_t, Core::StoreEntry>& stores, const Snoop& snoop) {
  if (snoop.opcode != kSnpInvSet) return false;
  for (const auto& [line, entry] : stores)
    if (entry.permission && line_slice(line) == snoop.slice && line_set(line) == line_set(snoop.line)) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Snoops
// ----------------------------------------------------------------------------
void Core::receive_snoop(const Snoop& snoop) {
  snoops_.push_back(snoop);
  if (env->config.snoop_delay >= 0) snoops_.back().due = env->cycle + static_cast<uint64_t>(env->random.range(0, env->config.snoop_delay));
}

// Each snoop is answered at its own time, never behind a snoop of another line
void Core::run_delayed_snoops() {
  std::set<uint64_t> waiting;
  for (auto it = snoops_.begin(); it != snoops_.end();) {
    bool set_hold = set_store_pending(stores_, *it);
    if (set_hold && it->due <= clock_) env->cover("SnpInvalidateSet held by a delayed core for a store with permission");
    if (it->due > clock_ || waiting.count(it->line) || snoop_must_hold(it->line) || set_hold) {
      waiting.insert(it->line);
      ++it;
      continue;
    }
    Snoop current = *it;
    it            = snoops_.erase(it);
    process_snoop(current);
  }
}

void Core::run_snoops() {
  if (env->cycle < snoops_held_until) return;
  if (env->config.snoop_delay >= 0) {
    run_delayed_snoops();
    return;
  }
  while (!snoops_.empty()) {
    const Snoop& snoop = snoops_.front();

    // A snoop to a line with permission-holding stores waits for them so that
    // the fence that relied on the permission stays valid.
    if (snoop_must_hold(snoop.line)) return;
    if (set_store_pending(stores_, snoop)) {
      env->cover("SnpInvalidateSet held for a store with permission");
      return;
    }

    if (!snoop_timed_ && permission_pending() && env->random.chance(env->config.hold_prob)) {
      snoop_timed_ = true;
      snoop_wait_lines_.clear();
      for (const auto& [line, entry] : stores_)
        if (entry.permission) snoop_wait_lines_.insert(line);
    }
    if (snoop_timed_) {
      for (uint64_t line : snoop_wait_lines_)
        if (snoop_must_hold(line)) return;
      snoop_timed_ = false;
    }
    Snoop current = snoop;
    snoops_.pop_front();
    process_snoop(current);
  }
}

void Core::process_snoop(const Snoop& snoop) {
  CacheLine*      cached    = line_entry(snoop.line);
  WriteBackEntry* writeback = nullptr;
  auto            found     = writebacks_.find(snoop.line);
  if (found != writebacks_.end() && found->second.valid) writeback = &found->second;

  bool     held   = cached || writeback;
  if (!cached && writeback) env->cover(snoop.opcode == kSnpSharedFwd ? "SnpSharedFwd answered from the writeback buffer" : "snoop invalidates a writeback buffer entry");
  if (!held && found != writebacks_.end() && found->second.evict) env->cover("snoop crosses an Evict");
  bool     dirty  = cached ? (cached->state == CacheState::M || cached->state == CacheState::O) : writeback != nullptr;
  LineData data   = cached ? cached->data : (writeback ? writeback->data : LineData{});
  int      poison = cached ? cached->poison : (writeback ? writeback->poison : 0);
  int      slice  = line_slice(snoop.line);
  if (slice != snoop.slice) env->fail("core %d: snoop for line %011llx came from slice %d", index, (unsigned long long)snoop.line, snoop.slice);
  if (cached && !cached->data_valid)
    env->fail("core %d: %s to line %011llx while its granted data has not arrived", index, snoop_name(snoop.opcode),
              (unsigned long long)snoop.line);

  auto respond = [&](int opcode) { send_answer(slice, {opcode, snoop.htid, index}); };
  uint64_t data_line = snoop.line;
  auto respond_data = [&](bool was_dirty) {
    InData message;
    message.opcode = kSnpRespData;
    message.htid   = snoop.htid;
    message.source = index;
    message.line   = data_line;
    message.dirty  = was_dirty;
    message.data   = data;
    message.poison = poison;
    send_answer_data(slice, message);
  };
  auto forward = [&](int state) {
    OutData message;
    message.target    = snoop.fwd_core;
    message.txn       = snoop.fwd_txn;
    message.htid      = snoop.htid;
    message.state     = state;
    message.data      = data;
    message.poison[0] = poison & 1;
    message.poison[1] = poison >> 1 & 1;
    message.slice     = slice;
    env->crossbar.forward_data(index, message);
  };
  auto invalidate = [&]() {
    if (cached) cache_.erase(snoop.line);
    if (writeback) writeback->valid = false;
  };

  switch (snoop.opcode) {
    case kSnpSharedFwd:
      if (held) {
        forward(kGrantS);
        if (cached && cached->state == CacheState::M) cached->state = CacheState::O;
        if (cached && cached->state == CacheState::E) cached->state = CacheState::S;
        respond(kSnpRespFwded);
      } else {
        respond(kSnpResp);
      }
      break;
    case kSnpUniqueFwd:
      if (held) {
        forward(dirty ? kGrantM : kGrantE);
        invalidate();
        respond(kSnpRespFwded);
      } else {
        respond(kSnpResp);
      }
      break;
    case kSnpInvalidate:
      invalidate();
      respond(kSnpResp);
      break;
    case kSnpUnique:
      invalidate();
      if (held)
        respond_data(dirty);
      else
        respond(kSnpResp);
      break;
    case kSnpCopy:
      if (held)
        respond_data(dirty);
      else
        respond(kSnpResp);
      break;
    case kSnpRecall:
      if (!cached && writeback) env->cover("SnpRecall answered from the writeback buffer");
      if (!held && found != writebacks_.end() && found->second.evict) env->cover("SnpRecall crosses an Evict");
      invalidate();
      if (held && dirty)
        respond_data(true);
      else
        respond(kSnpResp);
      break;
    case kSnpInvSet: {
      int set = line_set(snoop.line);

      // A WriteBack still waiting for WriteDataGo answers from its buffer
      for (auto& [line, entry] : writebacks_) {
        if (line_slice(line) != snoop.slice || line_set(line) != set || !entry.valid || entry.go || entry.evict) continue;
        data      = entry.data;
        poison    = entry.poison;
        data_line = line;
        respond_data(true);
        entry.valid = false;
        env->cover("SnpInvalidateSet answered from the writeback buffer");
      }
      for (auto it = cache_.begin(); it != cache_.end();) {
        if (line_slice(it->first) == snoop.slice && line_set(it->first) == set) {
          if (it->second.state == CacheState::M || it->second.state == CacheState::O) {
            data   = it->second.data;
            poison    = it->second.poison;
            data_line = it->first;
            respond_data(true);
          }
          it = cache_.erase(it);
        } else {
          ++it;
        }
      }
      // A WriteBack that has not had WriteDataGo answers from its buffer
      for (auto& [line, entry] : writebacks_) {
        if (line_slice(line) != snoop.slice || line_set(line) != set || !entry.valid || entry.evict || entry.go) continue;
        env->cover("SnpInvalidateSet answered from the writeback buffer");
        data      = entry.data;
        poison    = entry.poison;
        data_line = line;
        respond_data(true);
        entry.valid = false;
      }
      respond(kSnpResp);
      break;
    }
    default:
      env->fail("core %d: unknown snoop opcode %d", index, snoop.opcode);
  }
}

// ----------------------------------------------------------------------------
// Requests
// ----------------------------------------------------------------------------
// A transaction ID rests for a while after its completion, because the home
// holds its tracker until the CompAck arrives and the reference model names
// transactions by core and ID.
int Core::allocate_txn() {
  constexpr uint64_t kRest = 256;
  for (int attempt = 0; attempt < 256; attempt++) {
    int txn   = next_txn_;
    next_txn_ = (next_txn_ + 1) & 255;
    if (!outstanding_.count(txn) && !breach_state[index].copies.count(txn) && (!released_[txn] || released_[txn] + kRest <= clock_)) return txn;
  }
  env->fail("core %d: no free transaction ID", index);
  return 0;
}

bool Core::issue(int opcode, uint64_t line, int load_tag, int load_word) {
  CacheLine* cached = line_entry(line);
  if (opcode == kMakeUnique && !(cached && (cached->state == CacheState::S || cached->state == CacheState::O)))
    env->fail("core %d: MakeUnique for line %011llx without a valid copy", index, (unsigned long long)line);
  int         txn = allocate_txn();
  Outstanding entry;
  entry.opcode    = opcode;
  entry.line      = line;
  entry.slice     = line_slice(line);
  entry.issued    = clock_;
  entry.had_copy  = cached != nullptr;
  entry.load_tag  = load_tag;
  entry.load_word = load_word;
  outstanding_[txn] = entry;
  line_txn_[line]   = txn;
  per_slice_[entry.slice]++;
  env->crossbar.send_request(index, {opcode, line, index, txn, false});

  // The copy's completion is taken and acknowledged without a trace
  Breach& breach = breach_state[index];
  if (breaking(index, CoreBreach::ReuseTxn) && !breach.sent && opcode == kReadShared) {
    breach.sent = true;
    breach.copies[txn]++;
    env->crossbar.send_request(index, {opcode, line, index, txn, false});
  }
  return true;
}

void Core::complete(int txn) {
  auto found = outstanding_.find(txn);
  if (found == outstanding_.end()) return;
  uint64_t issued = found->second.issued;
  per_slice_[found->second.slice]--;
  released_[txn] = clock_;
  env->stats.request_wait.add(static_cast<double>(clock_ - found->second.issued));
  line_txn_.erase(found->second.line);
  outstanding_.erase(found);
  env->progress = clock_;
  env->stats.completions++;

  std::deque<HeldAck>& acks = breach_state[index].acks;
  while (!acks.empty() && acks.front().since < issued) {
    env->crossbar.send_response(index, acks.front().slice, {kCompAck, acks.front().htid, index});
    acks.pop_front();
  }
}

void Core::send_comp_ack(uint64_t line, int htid) {
  HeldMessage held;
  held.slice    = line_slice(line);
  held.response = {kCompAck, htid, index};
  if (breaking(index, CoreBreach::AckAfterCompletion)) {
    breach_state[index].acks.push_back({held.slice, htid, clock_});
    return;
  }
  if (env->cycle < acks_held_until) {
    held_acks_.push_back(held);
    return;
  }
  env->crossbar.send_response(index, held.slice, held.response);
}

void Core::send_answer(int slice, const InResponse& response) {
  if (env->cycle < answers_held_until || !held_answers_.empty()) {
    HeldMessage held;
    held.slice    = slice;
    held.response = response;
    held_answers_.push_back(held);
    return;
  }
  env->crossbar.send_response(index, slice, response);
}

void Core::send_answer_data(int slice, const InData& message) {
  if (env->cycle < answers_held_until || !held_answers_.empty()) {
    HeldMessage held;
    held.slice   = slice;
    held.data    = true;
    held.message = message;
    held_answers_.push_back(held);
    return;
  }
  env->crossbar.send_data(index, slice, message);
}

// Held messages leave in the order they were made
void Core::release_held() {
  std::deque<HeldAck>& acks = breach_state[index].acks;
  if (!breaking(index, CoreBreach::AckAfterCompletion))
    for (; !acks.empty(); acks.pop_front()) env->crossbar.send_response(index, acks.front().slice, {kCompAck, acks.front().htid, index});

  if (env->cycle >= acks_held_until) {
    for (const HeldMessage& held : held_acks_) env->crossbar.send_response(index, held.slice, held.response);
    held_acks_.clear();
  }
  if (env->cycle >= answers_held_until) {
    for (const HeldMessage& held : held_answers_) {
      if (held.data)
        env->crossbar.send_data(index, held.slice, held.message);
      else
        env->crossbar.send_response(index, held.slice, held.response);
    }
    held_answers_.clear();
  }
}

void Core::install(uint64_t line, CacheState state, const LineData& data, int poison) {
  make_room(line);
  CacheLine& entry = cache_[line];
  entry.state      = state;
  entry.data       = data;
  entry.poison     = poison;
  entry.data_valid = true;
  entry.used       = clock_;
}

void Core::make_room(uint64_t keep) {
  for (;;) {
    int      valid  = 0;
    uint64_t victim = 0;
    uint64_t oldest = ~0ull;
    for (const auto& [line, entry] : cache_) {
      if (entry.state == CacheState::I) continue;
      valid++;
      if (line == keep || line_busy(line) || stores_.count(line) || !entry.data_valid) continue;
      if (entry.used < oldest) {
        oldest = entry.used;
        victim = line;
      }
    }
    if (valid < env->config.cache_lines || oldest == ~0ull) return;
    if (!evict(victim, false)) return;
  }
}

bool Core::evict(uint64_t line, bool force_message) {
  CacheLine* cached = line_entry(line);
  if (!cached) return true;
  bool dirty = cached->state == CacheState::M || cached->state == CacheState::O;
  bool room  = static_cast<int>(writebacks_.size()) < env->config.wb_entries && outstanding_count() < env->config.outstanding;
  if (dirty) {
    if (!room) return false;
    WriteBackEntry& entry = writebacks_[line];
    entry.valid           = true;
    entry.data            = cached->data;
    entry.poison          = cached->poison;
    cache_.erase(line);
    issue(kWriteBack, line);
    entry.txn = line_txn_[line];
    return true;
  }
  if (force_message || env->random.chance(0.5)) {
    if (!room) return false;
    WriteBackEntry& entry = writebacks_[line];
    entry.evict           = true;
    entry.valid           = false;
    cache_.erase(line);
    issue(kEvict, line);
    entry.txn = line_txn_[line];
    return true;
  }
  cache_.erase(line);
  return true;
}

// ----------------------------------------------------------------------------
// Completions from the home and from forwarding cores
// ----------------------------------------------------------------------------
void Core::receive_response(const OutResponse& response) {
  if (response.opcode == kPCrdGrant) {
    if (response.req_class >= kClasses || retried_[response.slice][response.req_class].empty()) {
      env->fail("core %d: PCrdGrant class %d from slice %d with no retried request", index, response.req_class, response.slice);
      return;
    }
    int txn = retried_[response.slice][response.req_class].front();
    retried_[response.slice][response.req_class].pop_front();
    Outstanding& entry = outstanding_[txn];
    entry.retried      = false;
    if (entry.atomic || entry.raw) {
      Request again = entry.sent;
      again.resv    = true;
      env->crossbar.send_request(index, again);
      return;
    }
    env->crossbar.send_request(index, {entry.opcode, entry.line, index, txn, true});
    return;
  }

  auto found = outstanding_.find(response.txn);
  if (found == outstanding_.end()) {
    env->fail("core %d: %s for txn %d, which is not outstanding", index, out_response_name(response.opcode), response.txn);
    return;
  }
  Outstanding& entry = found->second;
  const char*  name  = out_response_name(response.opcode);
  if (entry.retried && response.opcode != kRetryAck) env->fail("core %d: %s for retried txn %d", index, name, response.txn);

  // Protocol-error requests complete with one Comp
  if (entry.raw && response.opcode == kComp) {
    raw_comps++;
    complete(response.txn);
    return;
  }

  switch (response.opcode) {
    case kGrant: {
      if ((entry.opcode != kReadUnique && entry.opcode != kMakeUnique) || entry.granted) {
        env->fail("core %d: Grant for %s txn %d%s", index, request_name(entry.opcode), response.txn, entry.granted ? " (second)" : "");
        return;
      }
      if (line_entry(entry.line)) env->fail("core %d: Grant for line %011llx while it still holds a copy", index, (unsigned long long)entry.line);
      make_room(entry.line);
      CacheLine& cached = cache_[entry.line];
      cached.state      = CacheState::E;
      cached.data_valid = false;
      cached.poison     = 0;
      cached.used       = clock_;
      entry.granted     = true;
      env->reference.on_grant_at_core(index, entry.line);
      break;
    }
    case kCompUpgrade: {
      CacheLine* cached = line_entry(entry.line);
      if (entry.opcode != kMakeUnique) {
        env->fail("core %d: CompUpgrade for %s txn %d", index, request_name(entry.opcode), response.txn);
        return;
      }
      if (!cached || !(cached->state == CacheState::S || cached->state == CacheState::O)) {
        env->fail("core %d: CompUpgrade for line %011llx after its copy was invalidated", index, (unsigned long long)entry.line);
        return;
      }
      cached->state = response.dirty ? CacheState::M : CacheState::E;
      env->reference.on_grant_at_core(index, entry.line);
      send_comp_ack(entry.line, response.htid);
      complete(response.txn);
      if (env->config.store_unique) store_unique(entry.line);
      break;
    }
    case kWriteDataGo: {
      auto writeback = writebacks_.find(entry.line);
      if (entry.opcode != kWriteBack || writeback == writebacks_.end() || writeback->second.go) {
        env->fail("core %d: WriteDataGo for %s txn %d", index, request_name(entry.opcode), response.txn);
        return;
      }
      if (!writeback->second.valid)
        env->fail("core %d: WriteDataGo for line %011llx whose copy a snoop removed", index, (unsigned long long)entry.line);
      writeback->second.go   = true;
      writeback->second.sent = true;
      InData message;
      message.opcode = kWriteData;
      message.htid   = response.htid;
      message.source = index;
      message.line   = entry.line;
      message.data   = writeback->second.data;
      message.poison = writeback->second.poison;
      env->crossbar.send_data(index, entry.slice, message);
      break;
    }
    case kComp: {
      if (entry.opcode != kWriteBack && entry.opcode != kEvict) {
        env->fail("core %d: Comp for %s txn %d", index, request_name(entry.opcode), response.txn);
        return;
      }
      writebacks_.erase(entry.line);
      env->crossbar.note_release_done(index, entry.line);
      complete(response.txn);
      break;
    }
    case kRetryAck: {
      int cls = request_class(entry.opcode);
      if (entry.retried || entry.granted || response.req_class != cls) {
        env->fail("core %d: RetryAck class %d for %s txn %d", index, response.req_class, request_name(entry.opcode), response.txn);
        return;
      }
      if (response.slice != entry.slice) env->fail("core %d: RetryAck from slice %d for a request to slice %d", index, response.slice, entry.slice);
      entry.retried = true;
      retried_[entry.slice][cls].push_back(response.txn);
      break;
    }
    default:
      env->fail("core %d: unknown response opcode %d", index, response.opcode);
  }
}

void Core::receive_data(const OutData& data) {
  auto found = outstanding_.find(data.txn);
  auto copy  = breach_state[index].copies.find(data.txn);
  if (found == outstanding_.end() && copy != breach_state[index].copies.end() && !data.atomic) {
    if (--copy->second == 0) breach_state[index].copies.erase(copy);
    env->crossbar.send_response(index, data.slice, {kCompAck, data.htid, index});
    return;
  }
  if (found == outstanding_.end()) {
    env->fail("core %d: CompData for txn %d, which is not outstanding", index, data.txn);
    return;
  }
  Outstanding& entry = found->second;

  // AtomicData needs no CompAck
  if (data.atomic || entry.atomic) {
    if (!data.atomic || !entry.atomic) {
      env->fail("core %d: %s for %s txn %d", index, data.atomic ? "AtomicData" : "CompData", request_name(entry.opcode), data.txn);
      return;
    }
    atomics.push_back({entry.atomic_tag, entry.line, entry.sent.offset, data.data[0], clock_});
    complete(data.txn);
    return;
  }
  bool         share = entry.opcode == kReadShared;
  if (entry.opcode == kWriteBack || entry.opcode == kEvict || entry.retried) {
    env->fail("core %d: CompData for %s txn %d", index, request_name(entry.opcode), data.txn);
    return;
  }
  bool legal = share ? (data.state == kGrantS || data.state == kGrantE) : (data.state == kGrantE || data.state == kGrantM);
  if (entry.granted && (data.state != kGrantE || data.from_core >= 0)) legal = false;
  if (!legal)
    env->fail("core %d: CompData state %d%s for %s txn %d%s", index, data.state, data.from_core >= 0 ? " (forwarded)" : "",
              request_name(entry.opcode), data.txn, entry.granted ? " after Grant" : "");

  env->reference.on_data_at_core(index, entry.line, data);
  int        poison = (data.poison[0] ? 1 : 0) | (data.poison[1] ? 2 : 0);
  if (poison) env->cover("poisoned CompData delivered");
  if (poison == 1 || poison == 2) env->cover("CompData poisoned on one beat");
  CacheState state  = data.state == kGrantS ? CacheState::S : (data.state == kGrantM ? CacheState::M : CacheState::E);
  if (entry.granted) {
    CacheLine& cached = cache_[entry.line];
    cached.data       = data.data;
    cached.poison     = poison;
    cached.data_valid = true;
    if (cached.state == CacheState::I) cached.state = CacheState::E;
  } else {
    install(entry.line, state, data.data, poison);
  }
  send_comp_ack(entry.line, data.htid);
  uint64_t line = entry.line;
  complete(data.txn);
  if (env->config.store_unique && !share) store_unique(line);
}

// ----------------------------------------------------------------------------
// Requests sent without a program
// ----------------------------------------------------------------------------
// The requester obligations are kept here as in the program path: MakeUnique
// with a valid shared copy, WriteBack for a dirty copy, Evict for a clean one.
bool Core::send(int opcode, uint64_t line) {
  if (line_busy(line) || stores_.count(line)) return false;
  CacheLine* cached = line_entry(line);
  switch (opcode) {
    case kReadShared:
    case kReadUnique:
      if (cached) return false;
      issue(opcode, line);
      return true;
    case kMakeUnique:
      if (!cached || !cached->data_valid || !(cached->state == CacheState::S || cached->state == CacheState::O)) return false;
      issue(opcode, line);
      return true;
    case kWriteBack:
      if (!cached || !cached->data_valid || !(cached->state == CacheState::M || cached->state == CacheState::O)) return false;
      return evict(line, true);
    case kEvict:
      if (!cached || !cached->data_valid || !(cached->state == CacheState::S || cached->state == CacheState::E)) return false;
      return evict(line, true);
  }
  return false;
}

void Core::collect_lines(int slice, std::vector<std::pair<uint64_t, CacheState>>& lines) const {
  lines.clear();
  for (const auto& [line, entry] : cache_)
    if (entry.state != CacheState::I && entry.data_valid && line_slice(line) == slice) lines.push_back({line, entry.state});
}

// A unique completion is followed at once by a store to word 0
void Core::store_unique(uint64_t line) {
  CacheLine* cached = line_entry(line);
  if (!cached || !cached->data_valid) return;
  static uint64_t count = 0;
  uint64_t value = (static_cast<uint64_t>(index + 1) << 48) | ++count;
  cached->data[0] = value;
  cached->state   = CacheState::M;
  cached->used    = clock_;
  env->reference.on_store_written(index, line, 0, value);
}
