// ============================================================================
// tb_mem.cpp
// AXI4 memory model behind one slice
// ============================================================================
#include "Vcvh_top.h"
#include "tb.h"
#include "tb_ports.h"
#include "tb_tests.h"

// ----------------------------------------------------------------------------
// Stimulus of directed tests
// ----------------------------------------------------------------------------
namespace {

struct StrayBeat {
  int      id      = 0;
  int      resp    = 0;
  bool     last    = false;
  uint64_t pattern = 0;
};

struct Stimulus {
  uint64_t              bresp_held      = 0;
  int                   reads_open[128] = {};
  int                   writes_open[64] = {};
  std::deque<StrayBeat> strays;
  bool                  stray_active    = false;
  int                   strays_taken    = 0;
  uint64_t              stray_at        = 0;
};

Stimulus stimulus[kSlices];

}  // namespace

void memory_hold_bresp(int slice, uint64_t entries) { stimulus[slice].bresp_held = entries; }

int memory_writes_open(int slice, uint64_t entries) {
  int open = 0;
  for (int entry = 0; entry < 64; entry++)
    if (entries >> entry & 1) open += stimulus[slice].writes_open[entry];
  return open;
}

bool memory_read_open(int slice, int id) { return stimulus[slice].reads_open[id & 127] != 0; }

void memory_send_stray(int slice, int id, int resp, bool last, uint64_t pattern) {
  stimulus[slice].strays.push_back({id & 127, resp & 3, last, pattern});
}

int memory_strays_taken(int slice) { return stimulus[slice].strays_taken; }

uint64_t memory_stray_at(int slice) { return stimulus[slice].stray_at; }

LineData Backing::read(uint64_t line) const {
  auto found = content.find(line);
  return found == content.end() ? initial_line(line) : found->second;
}

// Beats of a stored line that read back with SLVERR
int Backing::beats_poisoned(uint64_t line) const {
  if (!poisoned.count(line)) return 0;
  auto found = poison_beats.find(line);
  return found == poison_beats.end() ? 3 : found->second;
}

void Memory::reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  early_w_beats_.clear();
  responses_.clear();
  w_poison_beats_ = 0;
  w_beat_     = 0;
  w_poison_   = false;
  r_active_   = -1;
  b_active_   = -1;
  aw_waiting_ = false;
  ar_waiting_ = false;
  aw_held     = false;
  w_held      = false;
  r_held      = false;
  r_only      = -1;

  stimulus[slice] = Stimulus{};
}

bool Memory::idle() const {
  return reads_.empty() && writes_.empty() && early_w_.empty() && responses_.empty() && w_beat_ == 0 && stimulus[slice].strays.empty();
}

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------
void Memory::drive(Vcvh_top* top) {
  Config& config = env->config;
  aw_ready_      = env->random.chance(config.axi_ready) && !aw_held;
  w_ready_       = env->random.chance(config.axi_ready) && !w_held;
  ar_ready_      = env->random.chance(config.axi_ready);
  PORT_SET(m_axi_awready, slice, 1, aw_ready_);
  PORT_SET(m_axi_wready, slice, 1, w_ready_);
  PORT_SET(m_axi_arready, slice, 1, ar_ready_);

  // A stray beat starts only between beats and while no read of its ID is
  // open or offered on AR, and then stays valid until it is taken
  Stimulus& extra = stimulus[slice];
  if (r_active_ < 0 && !r_held && !extra.stray_active && !extra.strays.empty()) {
    const StrayBeat& beat = extra.strays.front();
    bool ar_same = PORT_GET(m_axi_arvalid, slice, 1) && static_cast<int>(PORT_GET(m_axi_arid, slice, 7)) == beat.id;
    extra.stray_active = !extra.reads_open[beat.id] && !ar_same;
  }
  if (extra.stray_active) {
    const StrayBeat& beat = extra.strays.front();
    PORT_SET(m_axi_rvalid, slice, 1, 1);
    PORT_SET(m_axi_rid, slice, 7, beat.id);
    PORT_SET(m_axi_rresp, slice, 2, beat.resp);
    PORT_SET(m_axi_rlast, slice, 1, beat.last);
    for (int word = 0; word < 4; word++) set_field(top->m_axi_rdata, slice * 256 + word * 64, 64, beat.pattern ^ static_cast<uint64_t>(word));
  }

  // Read beats, interleaved by ID
  if (r_active_ < 0 && !r_held && !extra.stray_active) {
    std::vector<int> candidates;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due > env->cycle || (r_only >= 0 && reads_[i].id != r_only)) continue;
      bool first_of_id = true;
      for (size_t j = 0; j < reads_.size(); j++)
        if (reads_[j].id == reads_[i].id && reads_[j].order < reads_[i].order) first_of_id = false;
      if (first_of_id) candidates.push_back(static_cast<int>(i));
    }
    if (!candidates.empty()) r_active_ = candidates[env->random.range(0, static_cast<int>(candidates.size()) - 1)];
  }
  if (r_active_ >= 0) {
    const Read& read = reads_[r_active_];
    PORT_SET(m_axi_rvalid, slice, 1, 1);
    PORT_SET(m_axi_rid, slice, 7, read.id);
    PORT_SET(m_axi_rresp, slice, 2, read.resp[read.beat]);
    PORT_SET(m_axi_rlast, slice, 1, read.beat == 1);
    for (int word = 0; word < 4; word++)
      set_field(top->m_axi_rdata, slice * 256 + word * 64, 64, read.data[read.beat * 4 + word]);
  } else if (!extra.stray_active) {
    PORT_SET(m_axi_rvalid, slice, 1, 0);
  }

  // Write responses
  if (b_active_ < 0) {
    std::vector<int> candidates;
    for (size_t i = 0; i < responses_.size(); i++)
      if (responses_[i].due <= env->cycle && !(extra.bresp_held >> (responses_[i].id & 63) & 1)) candidates.push_back(static_cast<int>(i));
    if (!candidates.empty()) b_active_ = candidates[env->random.range(0, static_cast<int>(candidates.size()) - 1)];
  }
  if (b_active_ >= 0) {
    const Write& write = responses_[b_active_];
    PORT_SET(m_axi_bvalid, slice, 1, 1);
    PORT_SET(m_axi_bid, slice, 7, write.id);
    PORT_SET(m_axi_bresp, slice, 2, write.resp);
  } else {
    PORT_SET(m_axi_bvalid, slice, 1, 0);
  }
}

// ----------------------------------------------------------------------------
// Address, write and read requests from the home
// ----------------------------------------------------------------------------
void Memory::sample_outputs(Vcvh_top* top) {
  Config& config = env->config;

  // Write address
  bool     aw_valid = PORT_GET(m_axi_awvalid, slice, 1);
  uint64_t aw_addr  = PORT_GET(m_axi_awaddr, slice, 48);
  if (aw_waiting_ && (!aw_valid || aw_addr != aw_held_addr_))
    env->fail("slice %d: AW withdrawn or changed before awready", slice);
  if (aw_valid && aw_ready_) {
    int id = static_cast<int>(PORT_GET(m_axi_awid, slice, 7));
    if (PORT_GET(m_axi_awlen, slice, 8) != 1 || PORT_GET(m_axi_awsize, slice, 3) != 5 ||
        PORT_GET(m_axi_awburst, slice, 2) != 1 || (aw_addr & 63) != 0)
      env->fail("slice %d: AW not a one-line INCR burst (addr %012llx)", slice, (unsigned long long)aw_addr);
    if (!(id & 64)) env->fail("slice %d: AWID %d without bit 6", slice, id);
    uint64_t line = aw_addr >> 6;
    if (line_slice(line) != slice) env->fail("slice %d: AW to line %011llx of slice %d", slice, (unsigned long long)line, line_slice(line));
    writes_.push_back({id, line, 0, {}, false, 0, 0, 0});
    stimulus[slice].writes_open[id & 63]++;
  }
  aw_waiting_   = aw_valid && !aw_ready_;
  aw_held_addr_ = aw_addr;

  // Write data
  if (PORT_GET(m_axi_wvalid, slice, 1) && w_ready_) {
    if (get_field(top->m_axi_wstrb, slice * 32, 32) != 0xffffffffull) env->fail("slice %d: partial WSTRB", slice);
    bool last = PORT_GET(m_axi_wlast, slice, 1);
    if (last != (w_beat_ == 1)) env->fail("slice %d: WLAST on beat %d", slice, w_beat_);
    for (int word = 0; word < 4; word++) w_data_[w_beat_ * 4 + word] = get_field(top->m_axi_wdata, slice * 256 + word * 64, 64);
    if (PORT_GET(m_axi_wuser, slice, 1)) {
      w_poison_ = true;
      w_poison_beats_ |= 1 << w_beat_;
    }
    if (w_beat_ == 1 || last) {
      early_w_.push_back({w_data_, w_poison_});
      early_w_beats_.push_back(w_poison_beats_);
      w_beat_         = 0;
      w_poison_       = false;
      w_poison_beats_ = 0;
    } else {
      w_beat_ = 1;
    }
  }
  while (!writes_.empty() && !early_w_.empty()) {
    Write write  = writes_.front();
    write.data   = early_w_.front().first;
    write.poison = early_w_.front().second;
    write.due    = env->cycle + static_cast<uint64_t>(config.write_latency) + env->random.range(0, config.mem_jitter);
    write.poison_beats = early_w_beats_.front();
    writes_.pop_front();
    early_w_.pop_front();
    early_w_beats_.pop_front();

    // Persistent and transient write errors answer SLVERR and leave memory unchanged
    write.resp = env->backing.write_errors.count(write.line) ? 2 : 0;
    auto transient = env->backing.transient_write_errors.find(write.line);
    if (!write.resp && transient != env->backing.transient_write_errors.end() && transient->second > 0) {
      write.resp = 2;
      transient->second--;
    }
    env->backing.writes_of[write.line]++;
    env->reference.on_mem_write(slice, write.line, write.data, write.poison ? write.poison_beats : 0);
    responses_.push_back(write);
  }

  // Read address
  bool     ar_valid = PORT_GET(m_axi_arvalid, slice, 1);
  uint64_t ar_addr  = PORT_GET(m_axi_araddr, slice, 48);
  if (ar_waiting_ && (!ar_valid || ar_addr != ar_held_addr_))
    env->fail("slice %d: AR withdrawn or changed before arready", slice);
  if (ar_valid && ar_ready_) {
    int id = static_cast<int>(PORT_GET(m_axi_arid, slice, 7));
    if (PORT_GET(m_axi_arlen, slice, 8) != 1 || PORT_GET(m_axi_arsize, slice, 3) != 5 ||
        PORT_GET(m_axi_arburst, slice, 2) != 1 || (ar_addr & 63) != 0)
      env->fail("slice %d: AR not a one-line INCR burst (addr %012llx)", slice, (unsigned long long)ar_addr);
    if (id & 64) env->fail("slice %d: ARID %d with bit 6 set", slice, id);
    uint64_t line = ar_addr >> 6;
    if (line_slice(line) != slice) env->fail("slice %d: AR to line %011llx of slice %d", slice, (unsigned long long)line, line_slice(line));

    // Data is sampled at AR so that a read overtaking an unanswered write sees the old line
    Read read;
    read.id    = id;
    read.line  = line;
    read.due   = env->cycle + config.mem_latency + env->random.range(0, config.mem_jitter);
    read.beat  = 0;
    read.data  = env->backing.read(line);
    int slverr = env->backing.beats_poisoned(line);
    auto transient = env->backing.transient_errors.find(line);
    if (transient != env->backing.transient_errors.end() && transient->second > 0) {
      auto beats = env->backing.transient_beats.find(line);
      slverr |= beats == env->backing.transient_beats.end() ? 3 : beats->second;
      transient->second--;
    }
    bool decerr  = env->backing.decode_errors.count(line) != 0;
    read.resp[0] = decerr ? 3 : ((slverr & 1) ? 2 : 0);
    read.resp[1] = decerr ? 3 : ((slverr & 2) ? 2 : 0);
    read.error   = decerr || slverr;
    env->backing.reads_of[line]++;
    static int reads_seen = 0;
    if (config.tb_fault && ++reads_seen == config.tb_fault) read.data[3] ^= 1ull << 17;
    read.order = order_++;
    reads_.push_back(read);
    stimulus[slice].reads_open[id]++;
    if (static_cast<int>(reads_.size()) > TB_MEM_READS)
      env->fail("slice %d: %zu reads in flight, limit %d", slice, reads_.size(), TB_MEM_READS);
    env->reference.on_mem_read(slice, line, id);
  }
  ar_waiting_   = ar_valid && !ar_ready_;
  ar_held_addr_ = ar_addr;
}

// ----------------------------------------------------------------------------
// Read and write responses taken by the home
// ----------------------------------------------------------------------------
void Memory::sample_inputs(Vcvh_top* top) {
  Stimulus& extra = stimulus[slice];
  if (extra.stray_active && PORT_GET(m_axi_rready, slice, 1)) {
    const StrayBeat& beat = extra.strays.front();
    if (extra.reads_open[beat.id]) env->fail("slice %d: stray R beat with ID %d taken while a read of that ID is open", slice, beat.id);
    extra.strays.pop_front();
    extra.stray_active = false;
    extra.strays_taken++;
    extra.stray_at = env->cycle;
  }
  if (r_active_ >= 0 && PORT_GET(m_axi_rready, slice, 1)) {
    Read& read = reads_[r_active_];
    if (read.beat == 1) {
      env->last_r_cycle[slice]        = env->cycle;
      env->last_r_line[read.line]     = env->cycle;
      int slverr = (read.resp[0] == 2 ? 1 : 0) | (read.resp[1] == 2 ? 2 : 0);
      int decerr = (read.resp[0] == 3 ? 1 : 0) | (read.resp[1] == 3 ? 2 : 0);
      if (read.error) env->reference.on_mem_read_error(slice, read.line, read.id);
      env->reference.on_mem_read_done(slice, read.line, read.id, slverr, decerr);
      extra.reads_open[read.id]--;
      reads_.erase(reads_.begin() + r_active_);
    } else {
      read.beat = 1;
    }
    r_active_ = -1;
  }
  if (b_active_ >= 0 && PORT_GET(m_axi_bready, slice, 1)) {
    const Write& write = responses_[b_active_];
    if (!write.resp) {
      env->backing.content[write.line] = write.data;
      env->backing.poison_beats.erase(write.line);
      if (write.poison) {
        env->backing.poisoned.insert(write.line);
        if (write.poison_beats != 3) env->backing.poison_beats[write.line] = write.poison_beats;
      } else {
        env->backing.poisoned.erase(write.line);
      }
    }
    env->reference.on_mem_write_response(slice, write.line, write.resp);
    extra.writes_open[write.id & 63]--;
    responses_.erase(responses_.begin() + b_active_);
    b_active_ = -1;
  }
}
