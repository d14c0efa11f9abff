#pragma once

#include <cstdint>
#include <functional>
#include <type_traits>

#include "design_size.h"

namespace bc {

// A port of up to 64 bits is an integer of the design's model, reached here by
// reference. A wider one is reached through a pointer to its 32-bit words.
template <unsigned Width>
using PortRef = std::conditional_t<
    (Width <= 8), uint8_t &,
    std::conditional_t<(Width <= 16), uint16_t &,
                       std::conditional_t<(Width <= 32), uint32_t &,
                                          std::conditional_t<(Width <= 64), uint64_t &, uint32_t *>>>>;

// The ports of bc_top as the testbench sees them. Only the harness's main
// file includes the simulator's model, so that the rest of the testbench is
// compiled apart from the design.
struct Top {
  uint8_t &i_clk;
  uint8_t &i_rst_n;

  // doorbell port
  uint8_t &i_db_awid;
  uint32_t &i_db_awaddr;
  uint8_t &i_db_awlen;
  uint8_t &i_db_awsize;
  uint8_t &i_db_awburst;
  uint16_t &i_db_awuser;
  uint8_t &i_db_awvalid;
  uint8_t &o_db_awready;
  uint64_t &i_db_wdata;
  uint8_t &i_db_wstrb;
  uint8_t &i_db_wlast;
  uint8_t &i_db_wvalid;
  uint8_t &o_db_wready;
  uint8_t &o_db_bid;
  uint8_t &o_db_bresp;
  uint8_t &o_db_bvalid;
  uint8_t &i_db_bready;
  uint8_t &i_db_arid;
  uint32_t &i_db_araddr;
  uint8_t &i_db_arlen;
  uint8_t &i_db_arsize;
  uint8_t &i_db_arburst;
  uint8_t &i_db_arvalid;
  uint8_t &o_db_arready;
  uint8_t &o_db_rid;
  uint64_t &o_db_rdata;
  uint8_t &o_db_rresp;
  uint8_t &o_db_rlast;
  uint8_t &o_db_rvalid;
  uint8_t &i_db_rready;

  // remote doorbell port
  uint8_t &i_rd_awid;
  uint32_t &i_rd_awaddr;
  uint8_t &i_rd_awlen;
  uint8_t &i_rd_awsize;
  uint8_t &i_rd_awburst;
  uint16_t &i_rd_awuser;
  uint8_t &i_rd_awvalid;
  uint8_t &o_rd_awready;
  uint64_t &i_rd_wdata;
  uint8_t &i_rd_wstrb;
  uint8_t &i_rd_wlast;
  uint8_t &i_rd_wvalid;
  uint8_t &o_rd_wready;
  uint8_t &o_rd_bid;
  uint8_t &o_rd_bresp;
  uint8_t &o_rd_bvalid;
  uint8_t &i_rd_bready;
  uint8_t &i_rd_arid;
  uint32_t &i_rd_araddr;
  uint8_t &i_rd_arlen;
  uint8_t &i_rd_arsize;
  uint8_t &i_rd_arburst;
  uint8_t &i_rd_arvalid;
  uint8_t &o_rd_arready;
  uint8_t &o_rd_rid;
  uint64_t &o_rd_rdata;
  uint8_t &o_rd_rresp;
  uint8_t &o_rd_rlast;
  uint8_t &o_rd_rvalid;
  uint8_t &i_rd_rready;

  // register port
  uint8_t &i_rg_awid;
  uint32_t &i_rg_awaddr;
  uint8_t &i_rg_awlen;
  uint8_t &i_rg_awsize;
  uint8_t &i_rg_awburst;
  uint8_t &i_rg_awvalid;
  uint8_t &o_rg_awready;
  uint64_t &i_rg_wdata;
  uint8_t &i_rg_wstrb;
  uint8_t &i_rg_wlast;
  uint8_t &i_rg_wvalid;
  uint8_t &o_rg_wready;
  uint8_t &o_rg_bid;
  uint8_t &o_rg_bresp;
  uint8_t &o_rg_bvalid;
  uint8_t &i_rg_bready;
  uint8_t &i_rg_arid;
  uint32_t &i_rg_araddr;
  uint8_t &i_rg_arlen;
  uint8_t &i_rg_arsize;
  uint8_t &i_rg_arburst;
  uint8_t &i_rg_arvalid;
  uint8_t &o_rg_arready;
  uint8_t &o_rg_rid;
  uint64_t &o_rg_rdata;
  uint8_t &o_rg_rresp;
  uint8_t &o_rg_rlast;
  uint8_t &o_rg_rvalid;
  uint8_t &i_rg_rready;

  // configuration
  uint8_t &i_apb_psel;
  uint8_t &i_apb_penable;
  uint8_t &i_apb_pwrite;
  uint16_t &i_apb_paddr;
  uint32_t &i_apb_pwdata;
  uint8_t &i_apb_pstrb;
  uint8_t &i_apb_pprot;
  uint32_t &o_apb_prdata;
  uint8_t &o_apb_pready;
  uint8_t &o_apb_pslverr;

  // wired sources and lines
  PortRef<NUM_WIRED> i_wired;
  PortRef<NUM_FILES> o_irq;

  // wake and quiescence
  PortRef<NUM_CORES> o_wake_req;
  PortRef<NUM_CORES> i_wake_ack;
  PortRef<NUM_CORES> i_core_awake;
  uint8_t &i_qreqn;
  uint8_t &o_qacceptn;
  uint8_t &o_qdeny;
  uint8_t &o_qactive;

  uint8_t &o_err_irq;

  // the model's evaluation, its end, and a step of simulation time
  std::function<void()> eval;
  std::function<void()> final;
  std::function<void(uint64_t)> time_inc;
};

}  // namespace bc
