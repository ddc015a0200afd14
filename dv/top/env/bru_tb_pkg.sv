// Top-level testbench classes and models.
package bru_tb_pkg;
  `include "bru_defs.vh"

  typedef byte unsigned bytes_t[$];

  `include "bru_tb_util.svh"
  `include "bru_frame.svh"
  `include "bru_tb_cfg.svh"
  `include "bru_link_source.svh"
  `include "bru_mac_model.svh"
  `include "bru_pcap.svh"
  `include "bru_dram_model.svh"
  `include "bru_server.svh"
  `include "bru_network.svh"
  `include "bru_ref_model.svh"
  `include "bru_scoreboard.svh"
  `include "bru_epoch_tap.svh"
  `include "bru_reg_driver.svh"
  `include "bru_ref_tx.svh"
  `include "bru_env.svh"
endpackage
