// AXI4-Lite register driver
#include "lite_driver.h"

#include "yr_regs.h"

namespace yr {

void LiteDriver::write(uint32_t address, uint32_t data, std::function<void(uint32_t, uint8_t)> done) {
  LiteRequest request;
  request.write = true;
  request.address = address;
  request.data = data;
  request.done = std::move(done);
  queue_.push_back(std::move(request));
}

void LiteDriver::read(uint32_t address, std::function<void(uint32_t, uint8_t)> done) {
  LiteRequest request;
  request.address = address;
  request.done = std::move(done);
  queue_.push_back(std::move(request));
}

void LiteDriver::push_pair(LiteRequest write, LiteRequest read) {
  write.write = true;
  write.paired = true;
  read.write = false;
  queue_.push_back(std::move(write));
  queue_.push_back(std::move(read));
}

void LiteDriver::abandon() {
  queue_.clear();
  active_ = false;
  partner_active_ = false;
  out_ = LiteOut{};
  last_valid_ = false;
}

// Register blocks take privileged accesses only, doorbell pages any
uint8_t LiteDriver::protection(const LiteRequest& request) const {
  if (request.prot >= 0) return static_cast<uint8_t>(request.prot & 7);
  if (request.address < YR_DOORBELL_BASE) return kProtPrivileged;
  return doorbell_prot_ >= 0 ? static_cast<uint8_t>(doorbell_prot_ & 7) : 0;
}

void LiteDriver::start() {
  current_ = std::move(queue_.front());
  queue_.pop_front();
  active_ = true;
  address_done_ = false;
  data_done_ = false;
  if (current_.write) {
    start_cycle_ = cycle_;
    address_delay_ = address_delay_max_ ? static_cast<unsigned>(random_() % (address_delay_max_ + 1)) : 0;
    data_delay_ = data_delay_max_ ? static_cast<unsigned>(random_() % (data_delay_max_ + 1)) : 0;
    out_.awvalid = address_delay_ == 0;
    out_.awaddr = current_.address;
    out_.awprot = protection(current_);
    out_.wvalid = data_delay_ == 0;
    out_.wdata = current_.data;
    out_.wstrb = current_.strobe;
  } else {
    out_.arvalid = true;
    out_.araddr = current_.address;
    out_.arprot = protection(current_);
  }

  // Start the paired read beside the write
  write_answered_ = false;
  partner_active_ = current_.write && current_.paired && !queue_.empty();
  if (partner_active_) {
    partner_ = std::move(queue_.front());
    queue_.pop_front();
    partner_address_done_ = false;
    out_.arvalid = true;
    out_.araddr = partner_.address;
    out_.arprot = protection(partner_);
  }
}

void LiteDriver::step(const LiteIn& in, ResetPhase phase) {
  ++cycle_;
  auto violation = [&](const std::string& text) {
    violations_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  };

  // Check the subordinate's outputs quiet in reset
  if (phase != ResetPhase::kRunning) {
    if (in.awready || in.wready || in.arready || in.bvalid || in.rvalid) {
      violation(std::string("register port valid or ready high ") +
                (phase == ResetPhase::kAsserted ? "in reset" : "in the reset synchronizer cycles"));
    }
  }
  // Keep queued requests, so the first one starts in the first cycle after reset
  if (phase == ResetPhase::kAsserted) {
    active_ = false;
    partner_active_ = false;
    out_ = LiteOut{};
    last_valid_ = false;
    return;
  }

  // Check responses held until taken
  if (last_valid_) {
    if (last_in_.bvalid && !last_out_.bready && (!in.bvalid || in.bresp != last_in_.bresp)) {
      violation("B response changed before BREADY");
    }
    if (last_in_.rvalid && !last_out_.rready &&
        (!in.rvalid || in.rdata != last_in_.rdata || in.rresp != last_in_.rresp)) {
      violation("R response changed before RREADY");
    }
  }
  last_in_ = in;
  last_out_ = out_;
  last_valid_ = true;

  // Take the transfers of this edge
  bool responded = false;
  uint32_t data = 0;
  uint8_t response = 0;
  if (active_) {
    if (out_.awvalid && in.awready) {
      out_.awvalid = false;
      address_done_ = true;
    }
    if (out_.wvalid && in.wready) {
      out_.wvalid = false;
      data_done_ = true;
    }
    if (out_.arvalid && in.arready) {
      out_.arvalid = false;
      (partner_active_ ? partner_address_done_ : address_done_) = true;
    }
    if (current_.write && in.bvalid && out_.bready) {
      if (!address_done_ || !data_done_) violation("B response before the address and data were taken");
      responded = !partner_active_;
      response = in.bresp;
      if (partner_active_) {
        write_answered_ = true;
        auto done = std::move(current_.done);
        if (done) done(0, in.bresp);
      }
    }
    if (!current_.write && in.rvalid && out_.rready) {
      if (!address_done_) violation("R response before the address was taken");
      responded = true;
      data = in.rdata;
      response = in.rresp;
    }
    if (partner_active_ && in.rvalid && out_.rready) {
      if (!partner_address_done_) violation("R response before the address was taken");
      partner_active_ = false;
      auto done = std::move(partner_.done);
      if (done) done(in.rdata, in.rresp);
    }
    if (current_.write && current_.paired && write_answered_ && !partner_active_) {
      // The pair ends with its later response, and the write's callback has run
      responded = true;
      current_.done = nullptr;
    }
  } else if ((in.bvalid && out_.bready) || (in.rvalid && out_.rready)) {
    violation("register response with no request outstanding");
  }

  if (responded) {
    active_ = false;
    ++transfers_;
    auto done = std::move(current_.done);
    if (done) done(data, response);
  }

  // Drive the next cycle, raising a delayed address or data valid whatever the readys are
  if (!active_ && !queue_.empty()) start();
  if (active_ && current_.write) {
    if (!address_done_ && !out_.awvalid && cycle_ - start_cycle_ >= address_delay_) out_.awvalid = true;
    if (!data_done_ && !out_.wvalid && cycle_ - start_cycle_ >= data_delay_) out_.wvalid = true;
  }
  bool stall = stall_percent_ != 0 && random_() % 100 < stall_percent_;
  out_.bready = active_ && current_.write && !write_answered_ && !stall;
  out_.rready = active_ && (!current_.write || partner_active_) && !stall;
}

}  // namespace yr
