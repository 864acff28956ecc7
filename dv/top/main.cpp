// Simulator entry point of the top-level testbench
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vyr_engine.h"
#include "testbench.h"
#include "verilated.h"

namespace {

class VerilatedEngine : public yr::Dut {
 public:
  // Start with the reset released for one evaluation, so that the reset asserted at time zero is
  // an edge and clears every flop before the first clock, as the asynchronous reset does in silicon.
  explicit VerilatedEngine(VerilatedContext* context) : context_(context), top_(new Vyr_engine(context)) {
    top_->rst_ni = 1;
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
  }
  ~VerilatedEngine() override { top_->final(); }

  void drive(bool reset_n, const yr::ManagerIn& manager, const yr::LiteOut& lite) override {
    top_->rst_ni = reset_n;
    top_->m_axi_awready_i = manager.awready;
    top_->m_axi_wready_i = manager.wready;
    top_->m_axi_bvalid_i = manager.bvalid;
    top_->m_axi_bid_i = manager.bid;
    top_->m_axi_bresp_i = manager.bresp;
    top_->m_axi_arready_i = manager.arready;
    top_->m_axi_rvalid_i = manager.rvalid;
    top_->m_axi_rid_i = manager.rid;
    for (unsigned word = 0; word < 8; ++word) {
      uint32_t value;
      std::memcpy(&value, manager.rdata.data() + 4 * word, 4);
      top_->m_axi_rdata_i[word] = value;
    }
    top_->m_axi_rresp_i = manager.rresp;
    top_->m_axi_rlast_i = manager.rlast;
    top_->s_axil_awvalid_i = lite.awvalid;
    top_->s_axil_awaddr_i = lite.awaddr;
    top_->s_axil_awprot_i = lite.awprot;
    top_->s_axil_wvalid_i = lite.wvalid;
    top_->s_axil_wdata_i = lite.wdata;
    top_->s_axil_wstrb_i = lite.wstrb;
    top_->s_axil_bready_i = lite.bready;
    top_->s_axil_arvalid_i = lite.arvalid;
    top_->s_axil_araddr_i = lite.araddr;
    top_->s_axil_arprot_i = lite.arprot;
    top_->s_axil_rready_i = lite.rready;
  }

  void clock(bool level) override {
    top_->clk_i = level;
    top_->eval();
    context_->timeInc(1);
  }

  yr::ManagerOut manager() const override {
    yr::ManagerOut out;
    out.awvalid = top_->m_axi_awvalid_o;
    out.awid = top_->m_axi_awid_o;
    out.awaddr = top_->m_axi_awaddr_o;
    out.awlen = top_->m_axi_awlen_o;
    out.awsize = top_->m_axi_awsize_o;
    out.awburst = top_->m_axi_awburst_o;
    out.awprot = top_->m_axi_awprot_o;
    out.awcache = top_->m_axi_awcache_o;
    out.awqos = top_->m_axi_awqos_o;
    out.wvalid = top_->m_axi_wvalid_o;
    for (unsigned word = 0; word < 8; ++word) {
      uint32_t value = top_->m_axi_wdata_o[word];
      std::memcpy(out.wdata.data() + 4 * word, &value, 4);
    }
    out.wstrb = top_->m_axi_wstrb_o;
    out.wlast = top_->m_axi_wlast_o;
    out.bready = top_->m_axi_bready_o;
    out.arvalid = top_->m_axi_arvalid_o;
    out.arid = top_->m_axi_arid_o;
    out.araddr = top_->m_axi_araddr_o;
    out.arlen = top_->m_axi_arlen_o;
    out.arsize = top_->m_axi_arsize_o;
    out.arburst = top_->m_axi_arburst_o;
    out.arprot = top_->m_axi_arprot_o;
    out.arcache = top_->m_axi_arcache_o;
    out.arqos = top_->m_axi_arqos_o;
    out.rready = top_->m_axi_rready_o;
    return out;
  }

  yr::LiteIn lite() const override {
    yr::LiteIn in;
    in.awready = top_->s_axil_awready_o;
    in.wready = top_->s_axil_wready_o;
    in.bvalid = top_->s_axil_bvalid_o;
    in.bresp = top_->s_axil_bresp_o;
    in.arready = top_->s_axil_arready_o;
    in.rvalid = top_->s_axil_rvalid_o;
    in.rdata = top_->s_axil_rdata_o;
    in.rresp = top_->s_axil_rresp_o;
    return in;
  }

  bool assertion_failed() const override { return context_->gotError() || context_->gotFinish(); }
  void assertions(bool on) override { context_->assertOn(on); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vyr_engine> top_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  yr::Options options;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    auto value = [&](const char* prefix) { return argument.substr(std::strlen(prefix)); };
    if (argument.rfind("+case=", 0) == 0) options.case_path = value("+case=");
    if (argument.rfind("+out=", 0) == 0) options.out_dir = value("+out=");
    if (argument.rfind("+seed=", 0) == 0) {
      options.seed = std::stoull(value("+seed="));
      options.seed_given = true;
    }
    if (argument.rfind("+max_cycles=", 0) == 0) options.max_cycles = std::stoull(value("+max_cycles="));
    if (argument.rfind("+keep_going=", 0) == 0) options.keep_going = static_cast<unsigned>(std::stoul(value("+keep_going=")));
  }
  if (options.case_path.empty()) {
    std::fprintf(stderr, "usage: %s +case=FILE.cmd [+out=DIR] [+seed=N] [+verilator+seed+N]\n", argv[0]);
    return 2;
  }

  // Keep the model alive until its coverage counts are written, since they live inside it
  int status = 1;
  VerilatedEngine engine(context.get());
  try {
    yr::Testbench testbench(engine, options);
    status = testbench.run();
  } catch (const std::exception& error) {
    std::printf("top: FAIL %s\n", error.what());
  }

  // Write the coverage counts of a failed run as well
#if VM_COVERAGE
  context->coveragep()->write(context->coverageFilename());
#endif
  return status;
}
