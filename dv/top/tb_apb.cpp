// ============================================================================
// tb_apb.cpp
// APB4 driver on the register port
// ============================================================================
#include "Vcvh_top.h"
#include "tb_io.h"

Apb apb;

void Apb::attach() {
  if (attached_) return;
  attached_ = true;
  env->io_drive.push_back([this](Vcvh_top* top) { drive(top); });
  env->io_sample.push_back([this](Vcvh_top* top) { sample(top); });
}

void Apb::read(uint32_t addr, Done done) {
  attach();
  queue_.push_back({false, addr, 0, 0, std::move(done)});
}

void Apb::write(uint32_t addr, uint32_t data, int strb, Done done) {
  attach();
  queue_.push_back({true, addr, data, strb, std::move(done)});
}

// ----------------------------------------------------------------------------
// Setup and access phases
// ----------------------------------------------------------------------------
void Apb::drive(Vcvh_top* top) {
  if (env->in_reset) {
    phase_ = 0;
    queue_.clear();
  }
  if (phase_ == 0 && !queue_.empty()) {
    phase_ = 1;
    waits_ = 0;
    top->s_apb_pprot = static_cast<uint8_t>(env->random.range(0, 7));
  } else if (phase_ == 1) {
    phase_ = 2;
  }
  top->s_apb_psel    = phase_ != 0;
  top->s_apb_penable = phase_ == 2;
  if (phase_) {
    const Access& access = queue_.front();
    top->s_apb_pwrite    = access.write;
    top->s_apb_paddr     = access.addr;
    top->s_apb_pwdata    = access.write ? access.data : 0;
    top->s_apb_pstrb     = access.write ? access.strb : 0;
  }
}

void Apb::sample(Vcvh_top* top) {
  if (phase_ != 2) return;
  if (!top->s_apb_pready) {
    waits_++;
    return;
  }
  Access   access = queue_.front();
  uint32_t data   = top->s_apb_prdata;
  bool     error  = top->s_apb_pslverr;
  queue_.pop_front();
  phase_ = 0;
  transfers++;
  env->progress = env->cycle;

  // The reference model follows the retry count it must expect
  if (access.write && !error && access.addr == kRegMemRetry && (access.strb & 1)) env->reference.mem_retry = static_cast<int>(access.data & 15);
  if (env->config.verbose)
    env->note("apb %s %04x data %08x%s waits %d", access.write ? "write" : "read", access.addr, access.write ? access.data : data,
              error ? " PSLVERR" : "", waits_);
  if (!access.write && !error) cover_record(access.addr, data);
  if (access.done) access.done(data, error, waits_);
}

// ----------------------------------------------------------------------------
// Error counts and records read back
// ----------------------------------------------------------------------------
void Apb::cover_record(uint32_t addr, uint32_t data) {
  static const char* const kCounted[] = {"SF_CORR counted", "SF_UNCORR counted", "DB_CORR counted", "DB_UNCORR counted",
                                         "MEM_RECOVERED counted", "MEM_RD_FAIL counted", "MEM_WR_FAIL counted", "FLT_FULL counted",
                                         "PROTO counted", "TIMEOUT counted"};
  static const char* const kProtocol[] = {"PROTO code 0 recorded", "PROTO code 1 recorded", "PROTO code 2 recorded",
                                          "PROTO code 3 recorded", "PROTO code 4 recorded", "PROTO code 5 recorded",
                                          "PROTO code 6 recorded", "PROTO code 7 recorded"};
  if (addr < slice_reg(0, 0) || addr >= slice_reg(kSlices, 0)) return;
  uint32_t offset = (addr - slice_reg(0, 0)) % 0x100;
  uint32_t error  = offset / 0x10;
  if (error > kErrTimeout) return;
  if (offset % 0x10 == 0xC && data) env->cover(kCounted[error]);
  uint32_t syndrome = data >> 6 & 255;
  if (offset % 0x10 == 0 && error == kErrProto && (data & 1) && syndrome < 8) env->cover(kProtocol[syndrome]);
}
