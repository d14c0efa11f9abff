#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include <type_traits>

#include "Vbc_top.h"
#include "bench.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// an integer port by reference, a wide one by its words
template <typename Signal>
decltype(auto) port(Signal &signal) {
  if constexpr (std::is_integral_v<Signal>)
    return (signal);
  else
    return signal.data();
}

bc::Top ports_of(Vbc_top &model, VerilatedContext &context) {
  return bc::Top{
      model.i_clk,          model.i_rst_n,

      model.i_db_awid,      model.i_db_awaddr,    model.i_db_awlen,     model.i_db_awsize,
      model.i_db_awburst,   model.i_db_awuser,    model.i_db_awvalid,   model.o_db_awready,
      model.i_db_wdata,     model.i_db_wstrb,     model.i_db_wlast,     model.i_db_wvalid,
      model.o_db_wready,    model.o_db_bid,       model.o_db_bresp,     model.o_db_bvalid,
      model.i_db_bready,    model.i_db_arid,      model.i_db_araddr,    model.i_db_arlen,
      model.i_db_arsize,    model.i_db_arburst,   model.i_db_arvalid,   model.o_db_arready,
      model.o_db_rid,       model.o_db_rdata,     model.o_db_rresp,     model.o_db_rlast,
      model.o_db_rvalid,    model.i_db_rready,

      model.i_rd_awid,      model.i_rd_awaddr,    model.i_rd_awlen,     model.i_rd_awsize,
      model.i_rd_awburst,   model.i_rd_awuser,    model.i_rd_awvalid,   model.o_rd_awready,
      model.i_rd_wdata,     model.i_rd_wstrb,     model.i_rd_wlast,     model.i_rd_wvalid,
      model.o_rd_wready,    model.o_rd_bid,       model.o_rd_bresp,     model.o_rd_bvalid,
      model.i_rd_bready,    model.i_rd_arid,      model.i_rd_araddr,    model.i_rd_arlen,
      model.i_rd_arsize,    model.i_rd_arburst,   model.i_rd_arvalid,   model.o_rd_arready,
      model.o_rd_rid,       model.o_rd_rdata,     model.o_rd_rresp,     model.o_rd_rlast,
      model.o_rd_rvalid,    model.i_rd_rready,

      model.i_rg_awid,      model.i_rg_awaddr,    model.i_rg_awlen,     model.i_rg_awsize,
      model.i_rg_awburst,   model.i_rg_awvalid,   model.o_rg_awready,   model.i_rg_wdata,
      model.i_rg_wstrb,     model.i_rg_wlast,     model.i_rg_wvalid,    model.o_rg_wready,
      model.o_rg_bid,       model.o_rg_bresp,     model.o_rg_bvalid,    model.i_rg_bready,
      model.i_rg_arid,      model.i_rg_araddr,    model.i_rg_arlen,     model.i_rg_arsize,
      model.i_rg_arburst,   model.i_rg_arvalid,   model.o_rg_arready,   model.o_rg_rid,
      model.o_rg_rdata,     model.o_rg_rresp,     model.o_rg_rlast,     model.o_rg_rvalid,
      model.i_rg_rready,

      model.i_apb_psel,     model.i_apb_penable, model.i_apb_pwrite,  model.i_apb_paddr,
      model.i_apb_pwdata,   model.i_apb_pstrb,   model.i_apb_pprot,   model.o_apb_prdata,
      model.o_apb_pready,   model.o_apb_pslverr,

      port(model.i_wired),  port(model.o_irq),

      port(model.o_wake_req), port(model.i_wake_ack), port(model.i_core_awake),
      model.i_qreqn,        model.o_qacceptn,    model.o_qdeny,       model.o_qactive,

      model.o_err_irq,

      [&model] { model.eval(); },
      [&model] { model.final(); },
      [&context](uint64_t time) { context.timeInc(time); }};
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  // the match is returned in a buffer that the next call overwrites
  std::string name = context->commandArgsPlusMatch("test=");
  name = name.empty() ? "" : name.substr(6);
  std::string seed_arg = context->commandArgsPlusMatch("seed=");
  uint64_t seed = seed_arg.empty() ? 1 : std::strtoull(seed_arg.c_str() + 6, nullptr, 0);

  if (name.empty() || name == "list") {
    for (auto &entry : bc::test_table()) std::printf("%s\n", entry.name);
    return name.empty() ? 2 : 0;
  }

  const bc::TestEntry *entry = nullptr;
  for (auto &candidate : bc::test_table())
    if (name == candidate.name) entry = &candidate;
  if (!entry) {
    std::fprintf(stderr, "unknown test %s\n", name.c_str());
    return 2;
  }

  std::printf("test %s seed %llu\n", name.c_str(), (unsigned long long)seed);
  Vbc_top model{context.get()};
  bc::Top top = ports_of(model, *context);
  bc::Bench bench(&top, seed, entry->cycle_limit);
  bench.trace = std::string(context->commandArgsPlusMatch("trace")) == "+trace";
  int status = 0;
  try {
    entry->body(bench);
  } catch (const bc::Hang &hang) {
    bench.check(false, "%s at cycle %llu", hang.what(), (unsigned long long)bench.cycle);
  }
  if (context->gotError()) bench.check(false, "simulation error (assertion or $error)");
  status = bench.finish();
#if VM_COVERAGE
  context->coveragep()->write(("coverage_" + name + "_" + std::to_string(seed) + ".dat").c_str());
#endif
  std::printf("%s %s\n", status ? "FAILED" : "PASSED", name.c_str());
  return status;
}
