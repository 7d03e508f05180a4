// ============================================================================
// tb_xbar.cpp
// Crossbar model between the cores and the slices
// ============================================================================
#include "Vcvh_top.h"
#include "tb.h"
#include "tb_ports.h"

namespace {
constexpr int kEventSnoop    = 0;
constexpr int kEventResponse = 1;
constexpr int kEventData     = 2;
}  // namespace

void Crossbar::reset() {
  for (Lane& lane : lanes_) lane = Lane();
  while (!events_.empty()) events_.pop();
  last_txn_time_.clear();
  last_channel_time_.clear();
  releases_.clear();
  for (uint64_t& use : first_use) use = 0;
  for (uint64_t& credit : first_credit) credit = 0;
  for (bool& held : dat_held) held = false;
  for (int& gap : dat_gap) gap = 0;
  for (bool& held : rsp_held) held = false;
  for (bool& pair : rsp_pair) pair = false;
  for (int slice = 0; slice < kSlices; slice++) {
    first_rsp_use[slice] = first_rsp_credit[slice] = first_dat_use[slice] = first_dat_credit[slice] = 0;
    for (int cls = 0; cls < kClasses; cls++) first_credit_class[slice][cls] = first_use_class[slice][cls] = 0;
  }
}

bool Crossbar::all_initialized() const {
  for (const Lane& lane : lanes_)
    if (!lane.initialized) return false;
  return true;
}

bool Crossbar::idle() const {
  if (!events_.empty()) return false;
  for (const Lane& lane : lanes_)
    if (!lane.requests.empty() || !lane.responses.empty() || !lane.datas.empty() || lane.req_driven ||
        lane.rsp_driven || lane.dat_active || lane.dat_driven || !lane.assembly.empty())
      return false;
  return true;
}

int Crossbar::hop() { return env->random.range(env->config.hop_min, env->config.hop_max); }

// ----------------------------------------------------------------------------
// Core side
// ----------------------------------------------------------------------------
void Crossbar::send_request(int core, const Request& request) {
  auto key     = std::make_pair(core, request.line);
  auto release = releases_.find(key);
  if (release != releases_.end() && release->second != request.txn)
    env->fail("core %d sent %s for line %011llx while its WriteBack or Evict txn %d waits for Comp", core,
              request_name(request.opcode), (unsigned long long)request.line, release->second);
  if (request.opcode == kWriteBack || request.opcode == kEvict) releases_[key] = request.txn;
  Timed timed{};
  timed.time    = env->cycle + hop();
  timed.request = request;
  timed.core    = core;
  lanes_[request.route >= 0 ? request.route : line_slice(request.line)].requests.push_back(timed);
}

void Crossbar::note_release_done(int core, uint64_t line) { releases_.erase(std::make_pair(core, line)); }

void Crossbar::send_response(int core, int slice, const InResponse& response) {
  Timed timed{};
  timed.time     = env->cycle + hop();
  timed.response = response;
  timed.core     = core;
  lanes_[slice].responses.push_back(timed);
}

void Crossbar::send_data(int core, int slice, const InData& data) {
  Timed timed{};
  timed.time = env->cycle + hop();
  timed.data = data;
  timed.core = core;
  lanes_[slice].datas.push_back(timed);
}

void Crossbar::forward_data(int core, const OutData& data) {
  Event event{};
  event.kind           = kEventData;
  event.core           = data.target;
  event.data           = data;
  event.data.from_core = core;
  schedule(event, kEventData);
}

// Keep channel order per destination and message order per transaction
void Crossbar::schedule(Event event, int channel) {
  uint64_t time = env->cycle + hop();
  auto     lane = std::make_pair(channel, event.core);
  if (last_channel_time_[lane] > time) time = last_channel_time_[lane];
  if (event.kind != kEventSnoop) {
    int  txn = event.kind == kEventResponse ? event.response.txn : event.data.txn;
    auto key = std::make_pair(event.core, txn);
    if (last_txn_time_[key] > time) time = last_txn_time_[key];
    last_txn_time_[key] = time;
  }
  last_channel_time_[lane] = time;
  event.time               = time;
  event.sequence           = sequence_++;
  events_.push(event);
}

void Crossbar::deliver() {
  while (!events_.empty() && events_.top().time <= env->cycle) {
    Event event = events_.top();
    events_.pop();
    Core& core = env->cores[event.core];
    if (event.kind == kEventSnoop)
      core.receive_snoop(event.snoop);
    else if (event.kind == kEventResponse)
      core.receive_response(event.response);
    else
      core.receive_data(event.data);
  }
}

// ----------------------------------------------------------------------------
// Drive the inbound channels
// ----------------------------------------------------------------------------
void Crossbar::drive(Vcvh_top* top) {
  Config& config = env->config;
  for (int slice = 0; slice < kSlices; slice++) {
    Lane& lane = lanes_[slice];

    // Requests, one credit per class
    if (!lane.req_driven && lane.initialized && !env->random.chance(config.req_gap)) {
      std::vector<size_t> candidates;
      for (size_t i = 0; i < lane.requests.size() && candidates.size() < 8; i++) {
        const Timed& timed = lane.requests[i];
        if (timed.time <= env->cycle && lane.req_credits[request_class(timed.request.opcode)] > 0) candidates.push_back(i);
      }
      // A sender with a reservation uses it ahead of its other requests
      if (config.resv_first)
        for (size_t i = 0; i < lane.requests.size(); i++) {
          const Timed& timed = lane.requests[i];
          if (!timed.request.resv || timed.time > env->cycle || !lane.req_credits[request_class(timed.request.opcode)]) continue;
          candidates.assign(1, i);
          break;
        }
      if (!candidates.empty()) {
        size_t pick      = candidates[env->random.range(0, static_cast<int>(candidates.size()) - 1)];
        lane.req_current = lane.requests[pick];
        lane.requests.erase(lane.requests.begin() + static_cast<long>(pick));
        lane.req_credits[request_class(lane.req_current.request.opcode)]--;
        lane.req_driven = true;
      }
    }
    if (env->stats.window_open) {
      bool credit = false;
      for (int cls = 0; cls < kClasses; cls++) {
        env->stats.window_credits[slice][cls].add(lane.req_credits[cls] + (lane.req_driven && request_class(lane.req_current.request.opcode) == cls));
        credit = credit || lane.req_credits[cls] > 0;
      }
      // A held credit with nothing queued breaks the offered load. With other
      // classes queued, the class is idle because of the mix.
      if (credit && !lane.req_driven) {
        if (lane.requests.empty())
          env->stats.window_starved[slice]++;
        else
          env->stats.window_class_idle[slice]++;
      }
    }
    PORT_SET(s_req_valid, slice, 1, lane.req_driven);
    if (lane.req_driven) {
      const Request& request = lane.req_current.request;
      PORT_SET(s_req_opcode, slice, 4, request.opcode);
      PORT_SET(s_req_addr, slice, 48, request.line << 6);
      PORT_SET(s_req_src, slice, 5, request.source);
      PORT_SET(s_req_txn, slice, 8, request.txn);
      PORT_SET(s_req_resv, slice, 1, request.resv);
      PORT_SET(s_req_atop, slice, 3, request.atop);
      PORT_SET(s_req_atsize, slice, 1, request.atsize);
      PORT_SET(s_req_operand, slice, 64, request.operand);
      PORT_SET(s_req_compare, slice, 64, request.compare);
      if (request.opcode == kAtomic) PORT_SET(s_req_addr, slice, 48, (request.line << 6) | static_cast<uint64_t>(request.offset));
    }

    // Responses, up to two per transfer
    if (lane.rsp_driven == 0 && lane.initialized && lane.rsp_credits > 0 && !rsp_held[slice]) {
      std::vector<size_t> ready;
      for (size_t i = 0; i < lane.responses.size() && ready.size() < 2; i++) {
        if (lane.responses[i].time > env->cycle) continue;

        // A SnpResp to SnpInvalidateSet follows the sender's SnpRespData to the home
        const Timed& timed = lane.responses[i];
        bool victim        = htid_class(timed.response.htid) == kHtidVictim && timed.response.opcode == kSnpResp;
        bool behind_data   = victim && lane.dat_active && lane.dat_current.core == timed.core && lane.dat_current.data.htid == timed.response.htid;
        for (const Timed& data : lane.datas)
          if (victim && data.core == timed.core && data.data.htid == timed.response.htid) behind_data = true;
        if (!behind_data) ready.push_back(i);
      }
      if (!ready.empty() && (ready.size() == 2 || !rsp_pair[slice])) {
        int take = (ready.size() == 2 && (rsp_pair[slice] || env->random.chance(config.pack_rsp))) ? 2 : 1;
        if (take == 2) rsp_pair[slice] = false;
        for (int i = take - 1; i >= 0; i--) {
          lane.rsp_current[i] = lane.responses[ready[i]];
          lane.responses.erase(lane.responses.begin() + static_cast<long>(ready[i]));
        }
        lane.rsp_driven = take;
        lane.rsp_credits--;
        if (take == 2 && lane.rsp_current[0].response.htid == lane.rsp_current[1].response.htid)
          env->cover("two responses to one tracker in one transfer");
      }
    }
    PORT_SET(s_rsp_valid, slice, 1, lane.rsp_driven != 0);
    if (lane.rsp_driven) {
      // A lone message goes in slot 1 now and then because the slots are independent
      int slots = lane.rsp_driven == 2 ? 3 : (env->random.chance(0.25) ? 2 : 1);
      if (lane.rsp_driven == 1 && slots == 2) std::swap(lane.rsp_current[0], lane.rsp_current[1]);
      PORT_SET(s_rsp_slot_valid, slice, 2, slots);
      for (int slot = 0; slot < 2; slot++) {
        const InResponse& response = lane.rsp_current[slot].response;
        set_field(top->s_rsp_opcode, (slice * 2 + slot) * 2, 2, response.opcode);
        set_field(top->s_rsp_htid, (slice * 2 + slot) * kHtidBits, kHtidBits, response.htid);
        set_field(top->s_rsp_src, (slice * 2 + slot) * 5, 5, response.source);
      }
      if (lane.rsp_driven == 1 && slots == 2) std::swap(lane.rsp_current[0], lane.rsp_current[1]);
    }

    // Data, two beats a message, one credit a message
    lane.dat_driven = false;
    if (lane.dat_active && lane.dat_idle > 0) {
      lane.dat_idle--;
    } else if (lane.dat_active) {
      lane.dat_driven = !env->random.chance(config.req_gap) && !dat_held[slice];
    } else if (lane.initialized && lane.dat_credits > 0 && !dat_held[slice]) {
      for (size_t i = 0; i < lane.datas.size(); i++) {
        if (lane.datas[i].time > env->cycle) continue;
        lane.dat_current = lane.datas[i];
        lane.datas.erase(lane.datas.begin() + static_cast<long>(i));
        lane.dat_credits--;
        lane.dat_active = true;
        lane.dat_beat   = 0;
        lane.dat_driven = true;
        break;
      }
    }
    PORT_SET(s_dat_valid, slice, 1, lane.dat_driven);
    if (lane.dat_driven) {
      const InData& data = lane.dat_current.data;
      PORT_SET(s_dat_opcode, slice, 1, data.opcode);
      PORT_SET(s_dat_htid, slice, kHtidBits, data.htid);
      PORT_SET(s_dat_src, slice, 5, data.source);
      PORT_SET(s_dat_addr, slice, 48, data.line << 6);
      PORT_SET(s_dat_dirty, slice, 1, data.dirty);
      PORT_SET(s_dat_beat, slice, 1, lane.dat_beat);
      PORT_SET(s_dat_poison, slice, 1, data.poison >> lane.dat_beat & 1);
      for (int word = 0; word < 4; word++) set_field(top->s_dat_data, slice * 256 + word * 64, 64, data.data[lane.dat_beat * 4 + word]);
    }

    // Back-pressure on the outbound channels
    lane.snp_ready = env->random.chance(config.snp_ready);
    lane.rsp_ready = env->random.chance(config.rsp_ready);
    lane.dat_ready = env->random.chance(config.dat_ready);
    PORT_SET(m_snp_ready, slice, 1, lane.snp_ready);
    PORT_SET(m_rsp_ready, slice, 1, lane.rsp_ready);
    PORT_SET(m_dat_ready, slice, 1, lane.dat_ready);
  }
}

// ----------------------------------------------------------------------------
// Credits and outbound messages
// ----------------------------------------------------------------------------
void Crossbar::sample_outputs(Vcvh_top* top) {
  for (int slice = 0; slice < kSlices; slice++) {
    Lane& lane = lanes_[slice];

    // Credit returns
    uint64_t req_crd = PORT_GET(s_req_crd, slice, 3);
    bool     rsp_crd = PORT_GET(s_rsp_crd, slice, 1);
    bool     dat_crd = PORT_GET(s_dat_crd, slice, 1);
    if ((req_crd || rsp_crd || dat_crd) && !lane.initialized) {
      lane.initialized                = true;
      env->stats.init_cycles[slice]   = env->cycle - env->reset_end;
    }
    if ((req_crd & 1) && !first_credit[slice]) first_credit[slice] = env->cycle;
    for (int cls = 0; cls < kClasses; cls++)
      if (((req_crd >> cls) & 1) && !first_credit_class[slice][cls]) first_credit_class[slice][cls] = env->cycle;
    if (rsp_crd && !first_rsp_credit[slice]) first_rsp_credit[slice] = env->cycle;
    if (dat_crd && !first_dat_credit[slice]) first_dat_credit[slice] = env->cycle;
    for (int cls = 0; cls < kClasses; cls++) {
      if (!((req_crd >> cls) & 1)) continue;
      if (++lane.req_credits[cls] > kReqCredits[cls])
        env->fail("slice %d: class %d credits exceed %d", slice, cls, kReqCredits[cls]);
    }
    if (rsp_crd && ++lane.rsp_credits > kRspCredits) env->fail("slice %d: s_rsp credits exceed %d", slice, kRspCredits);
    if (dat_crd && ++lane.dat_credits > kDatCredits) env->fail("slice %d: s_dat credits exceed %d", slice, kDatCredits);

    // Snoops
    if (PORT_GET(m_snp_valid, slice, 1) && lane.snp_ready) {
      Snoop snoop;
      uint64_t addr  = PORT_GET(m_snp_addr, slice, 48);
      snoop.opcode   = static_cast<int>(PORT_GET(m_snp_opcode, slice, 3));
      snoop.line     = addr >> 6;
      snoop.targets  = static_cast<uint32_t>(PORT_GET(m_snp_targets, slice, 32));
      snoop.htid     = static_cast<int>(PORT_GET(m_snp_htid, slice, kHtidBits));
      snoop.fwd_core = static_cast<int>(PORT_GET(m_snp_fwd_core, slice, 5));
      snoop.fwd_txn  = static_cast<int>(PORT_GET(m_snp_fwd_txn, slice, 8));
      snoop.slice    = slice;
      if (addr & 63) env->fail("slice %d: snoop address %012llx not line aligned", slice, (unsigned long long)addr);
      if (!snoop.targets) env->fail("slice %d: snoop with no targets", slice);
      if (env->config.verbose)
        env->note("m_snp slice %d %s line %011llx targets %08x htid %d fwd %d/%d", slice, snoop_name(snoop.opcode),
                  (unsigned long long)snoop.line, snoop.targets, snoop.htid, snoop.fwd_core, snoop.fwd_txn);
      env->reference.on_snoop(snoop);
      for (int core = 0; core < kCores; core++) {
        if (!((snoop.targets >> core) & 1)) continue;
        Event event{};
        event.kind  = kEventSnoop;
        event.core  = core;
        event.snoop = snoop;
        schedule(event, kEventSnoop);
      }
    }

    // Responses
    if (PORT_GET(m_rsp_valid, slice, 1) && lane.rsp_ready) {
      OutResponse response;
      response.opcode    = static_cast<int>(PORT_GET(m_rsp_opcode, slice, 3));
      response.target    = static_cast<int>(PORT_GET(m_rsp_tgt, slice, 5));
      response.txn       = static_cast<int>(PORT_GET(m_rsp_txn, slice, 8));
      response.htid      = static_cast<int>(PORT_GET(m_rsp_htid, slice, kHtidBits));
      response.dirty     = PORT_GET(m_rsp_dirty, slice, 1);
      response.req_class = static_cast<int>(PORT_GET(m_rsp_class, slice, 2));
      response.slice     = slice;
      if (env->config.verbose)
        env->note("m_rsp slice %d %s core %d txn %d htid %d", slice, out_response_name(response.opcode), response.target,
                  response.txn, response.htid);
      env->reference.on_out_response(response);
      Event event{};
      event.kind     = kEventResponse;
      event.core     = response.target;
      event.response = response;
      schedule(event, kEventResponse);
    }

    // Data beats, assembled per destination transaction
    if (PORT_GET(m_dat_valid, slice, 1) && lane.dat_ready) {
      OutData beat;
      int     opcode = static_cast<int>(PORT_GET(m_dat_opcode, slice, 1));
      beat.target    = static_cast<int>(PORT_GET(m_dat_tgt, slice, 5));
      beat.txn       = static_cast<int>(PORT_GET(m_dat_txn, slice, 8));
      beat.htid      = static_cast<int>(PORT_GET(m_dat_htid, slice, kHtidBits));
      beat.state     = static_cast<int>(PORT_GET(m_dat_state, slice, 2));
      beat.slice     = slice;
      int  index     = static_cast<int>(PORT_GET(m_dat_beat, slice, 1));
      bool poison    = PORT_GET(m_dat_poison, slice, 1);
      // AtomicData is one beat and goes straight to its core
      if (opcode == kAtomicData) {
        beat.atomic    = true;
        beat.poison[0] = poison;
        beat.poison[1] = poison;
        for (int word = 0; word < 4; word++) beat.data[word] = get_field(top->m_dat_data, slice * 256 + word * 64, 64);
        if (index != 0) env->fail("slice %d: AtomicData on beat %d to core %d txn %d", slice, index, beat.target, beat.txn);
        env->reference.on_atomic_data(slice, beat);
        Event event{};
        event.kind = kEventData;
        event.core = beat.target;
        event.data = beat;
        schedule(event, kEventData);
        continue;
      }
      auto  key      = std::make_pair(beat.target, beat.txn);
      int&  expected = lane.next_beat[key];
      if (index != expected) env->fail("slice %d: CompData beat %d to core %d txn %d, expected beat %d", slice, index, beat.target, beat.txn, expected);
      OutData& message = lane.assembly[key];
      if (index == 0) {
        message           = beat;
        message.poison[0] = poison;
      } else if (message.htid != beat.htid || message.state != beat.state) {
        env->fail("slice %d: CompData header changed between beats (core %d txn %d)", slice, beat.target, beat.txn);
      }
      message.poison[index] = poison;
      for (int word = 0; word < 4; word++) message.data[index * 4 + word] = get_field(top->m_dat_data, slice * 256 + word * 64, 64);
      bool last = index == 1;
      env->reference.on_out_data_beat(slice, message, index, last);
      if (last) {
        if (env->config.verbose)
          env->note("m_dat slice %d CompData core %d txn %d htid %d state %d", slice, message.target, message.txn, message.htid, message.state);
        Event event{};
        event.kind = kEventData;
        event.core = message.target;
        event.data = message;
        schedule(event, kEventData);
        lane.assembly.erase(key);
        lane.next_beat.erase(key);
      } else {
        expected = 1;
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Inbound transfers taken by the home
// ----------------------------------------------------------------------------
void Crossbar::sample_inputs(Vcvh_top* top) {
  for (int slice = 0; slice < kSlices; slice++) {
    Lane& lane = lanes_[slice];

    if (lane.req_driven) {
      if (PORT_GET(s_req_ready, slice, 1)) {
        const Request& request = lane.req_current.request;
        if (!first_use[slice]) first_use[slice] = env->cycle;
        int cls = request_class(request.opcode);
        if (!first_use_class[slice][cls]) first_use_class[slice][cls] = env->cycle;
        if (env->stats.window_open && env->reference.line_active(request.line)) env->stats.window_conflicts++;
        if (env->stats.window_open && request.opcode < 8) {
          env->stats.window_opcodes[slice][request.opcode]++;
          if (env->reference.directory_state(request.line) != kDirI) env->stats.window_hits[slice][request.opcode]++;
        }
        if (env->config.verbose)
          env->note("s_req slice %d %s line %011llx core %d txn %d%s", slice, request_name(request.opcode),
                    (unsigned long long)request.line, request.source, request.txn, request.resv ? " resv" : "");
        env->reference.on_accept(slice, request);
        env->stats.accepted[slice]++;
        if (env->stats.window_open) env->stats.window_accepted[slice]++;
        if (request.resv) env->cover("request resent with a reservation");
        lane.req_driven = false;
      } else {
        env->fail("slice %d: credited request stalled by s_req_ready", slice);
      }
    }

    if (lane.rsp_driven) {
      if (PORT_GET(s_rsp_ready, slice, 1)) {
        if (!first_rsp_use[slice]) first_rsp_use[slice] = env->cycle;
        for (int i = 0; i < lane.rsp_driven; i++) {
          const InResponse& response = lane.rsp_current[i].response;
          if (response.stray) continue;
          if (env->config.verbose)
            env->note("s_rsp slice %d op %d htid %d core %d", slice, response.opcode, response.htid, response.source);
          env->reference.on_in_response(slice, response);
        }
        lane.rsp_driven = 0;
      } else {
        env->fail("slice %d: credited response stalled by s_rsp_ready", slice);
      }
    }

    if (lane.dat_driven) {
      if (PORT_GET(s_dat_ready, slice, 1)) {
        if (!first_dat_use[slice]) first_dat_use[slice] = env->cycle;
        if (lane.dat_beat == 1 && lane.dat_current.data.stray) {
          lane.dat_active = false;
        } else if (lane.dat_beat == 1) {
          const InData& data = lane.dat_current.data;
          if (env->config.verbose)
            env->note("s_dat slice %d op %d htid %d core %d", slice, data.opcode, data.htid, data.source);
          if (data.poison) env->cover("poisoned beat sent by a core");
          env->reference.on_in_data(slice, data);
          lane.dat_active = false;
        }
        if (lane.dat_beat == 0) lane.dat_idle = dat_gap[slice];
        lane.dat_beat = 1;
      } else {
        env->fail("slice %d: credited data stalled by s_dat_ready", slice);
      }
    }
  }
}
