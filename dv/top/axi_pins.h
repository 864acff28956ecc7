// AXI pin bundles
#pragma once

#include <array>
#include <cstdint>

namespace yr {

constexpr unsigned kBeatBytes = 32;
using Beat = std::array<uint8_t, kBeatBytes>;

enum AxiResp : uint8_t { kRespOkay = 0, kRespExOkay = 1, kRespSlvErr = 2, kRespDecErr = 3 };
enum AxiBurst : uint8_t { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };

// Driven by the engine on its manager port
struct ManagerOut {
  bool awvalid = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awprot = 0;
  uint8_t awcache = 0;
  uint8_t awqos = 0;
  bool wvalid = false;
  Beat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arprot = 0;
  uint8_t arcache = 0;
  uint8_t arqos = 0;
  bool rready = false;
};

// Driven by the memory towards the engine
struct ManagerIn {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  Beat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

// AXI4-Lite subordinate port of the engine, seen from the driver
struct LiteOut {
  bool awvalid = false;
  uint32_t awaddr = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

struct LiteIn {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
};

}  // namespace yr
