// =============================================================================
// kz_plan_clusters_pkg.sv : extra clusters for planner checks
// =============================================================================

package kz_plan_clusters_pkg;

  import kz_pkg::*;

  // ---------------------------------------------------------------------------
  // Wide cluster
  // ---------------------------------------------------------------------------
  // Memories with three port passes (1W3R) and a budget above the widest
  // single-weight sum, so doubled sums need the ninth bit
  // verilog_format: off  Verible does not keep the columns of the cluster table
  //                                        log2 width mux lat Rs Cs wt scramble
  localparam kz_cluster_cfg_t KZ_WIDE_CFG = '{
    15: kz_mem(9, 8, 1, 1, 0, 0, 15, KZ_SCRAMBLE_NONE),
    14: kz_ports(kz_mem(7, 8, 1, 1, 2, 0, 14, KZ_SCRAMBLE_NONE), 2, 0, 0),
    13: kz_mem(8, 8, 2, 1, 1, 1, 15, KZ_SCRAMBLE_NONE),
    12: kz_ports(kz_mem(10, 8, 2, 1, 0, 0, 13, KZ_SCRAMBLE_NONE), 0, 2, 2),
    11: kz_mem(11, 8, 3, 1, 4, 0, 12, KZ_SCRAMBLE_NONE),
    10: kz_mem(6, 8, 0, 1, 0, 0, 15, KZ_SCRAMBLE_NONE),
    9:  kz_ports(kz_mem(8, 8, 1, 1, 3, 0, 15, KZ_SCRAMBLE_NONE), 2, 0, 0),
    8:  kz_mem(12, 8, 2, 1, 2, 2, 11, KZ_SCRAMBLE_NONE),
    7:  kz_ports(kz_mem(9, 8, 1, 1, 0, 0, 15, KZ_SCRAMBLE_NONE), 0, 2, 1),
    6:  kz_mem(7, 8, 1, 1, 1, 0, 9, KZ_SCRAMBLE_NONE),
    5:  kz_ports(kz_mem(8, 8, 2, 1, 0, 0, 15, KZ_SCRAMBLE_NONE), 0, 1, 1),
    4:  kz_mem(13, 8, 4, 1, 2, 2, 14, KZ_SCRAMBLE_NONE),
    3:  kz_ports(kz_mem(11, 8, 2, 1, 4, 0, 15, KZ_SCRAMBLE_NONE), 0, 1, 3),
    2:  kz_mem(6, 8, 1, 1, 0, 0, 1, KZ_SCRAMBLE_NONE),
    1:  kz_ports(kz_mem(14, 8, 3, 1, 0, 0, 15, KZ_SCRAMBLE_NONE), 0, 1, 2),
    0:  kz_mem(10, 8, 2, 1, 1, 1, 15, KZ_SCRAMBLE_NONE)
  };
  // verilog_format: on

  localparam int unsigned KZ_WIDE_BUDGET = 300;

  // ---------------------------------------------------------------------------
  // ROM cluster
  // ---------------------------------------------------------------------------
  // Six ROMs of every mux between register files of three port passes, with
  // memory 13 a ROM heavier than the cap
  // verilog_format: off  Verible does not keep the columns of the cluster table
  //                                       log2 width mux lat wt scramble
  localparam kz_cluster_cfg_t KZ_ROM_CFG = '{
    15: kz_rom(6, 8, 0, 1, 1, KZ_SCRAMBLE_NONE),
    14: kz_ports(kz_mem(8, 16, 1, 1, 0, 0, 3, KZ_SCRAMBLE_NONE), 0, 1, 3),
    13: kz_rom(14, 72, 4, 2, 15, KZ_SCRAMBLE_NONE),
    12: kz_ports(kz_mem(7, 8, 1, 1, 0, 0, 2, KZ_SCRAMBLE_NONE), 0, 1, 3),
    11: kz_mem(10, 8, 2, 1, 2, 2, 4, KZ_SCRAMBLE_SWAP),
    10: kz_rom(12, 16, 2, 1, 2, KZ_SCRAMBLE_SWAP),
    9:  kz_ports(kz_mem(9, 8, 1, 1, 0, 0, 5, KZ_SCRAMBLE_NONE), 0, 1, 3),
    8:  kz_rom(9, 12, 1, 2, 4, KZ_SCRAMBLE_NONE),
    7:  kz_ports(kz_mem(6, 8, 0, 1, 0, 0, 1, KZ_SCRAMBLE_NONE), 0, 2, 2),
    6:  kz_ports(kz_mem(8, 32, 2, 1, 2, 2, 2, KZ_SCRAMBLE_FOLD), 2, 0, 0),
    5:  kz_rom(13, 32, 3, 1, 7, KZ_SCRAMBLE_FOLD),
    4:  kz_ports(kz_mem(11, 8, 3, 2, 0, 0, 6, KZ_SCRAMBLE_NONE), 0, 1, 3),
    3:  kz_mem(12, 64, 3, 2, 4, 4, 3, KZ_SCRAMBLE_NONE),
    2:  kz_ports(kz_mem(10, 8, 2, 1, 0, 0, 4, KZ_SCRAMBLE_NONE), 0, 1, 3),
    1:  kz_rom(7, 8, 1, 1, 0, KZ_SCRAMBLE_NONE),
    0:  kz_ports(kz_mem(8, 8, 1, 1, 0, 0, 2, KZ_SCRAMBLE_NONE), 0, 1, 3)
  };
  // verilog_format: on

  localparam int unsigned KZ_ROM_BUDGET = 12;

endpackage
