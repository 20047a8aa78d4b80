// Statistics formats shared by the per-VRF counters and the register block

package arl_stats_pkg;

  import arl_pkg::*;

  // Every unit imports the whole package and no single unit uses every constant
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned StatsCountWidth = 64;
  localparam int unsigned OccupancyWidth = SpareBlockWidth + 1;

  // Register map of the statistics and occupancy blocks
  localparam logic [15:0] RegStatsCtrl = 16'h200;
  localparam logic [15:0] RegStatsLookupsLo = 16'h204;
  localparam logic [15:0] RegStatsLookupsHi = 16'h208;
  localparam logic [15:0] RegStatsDefaultHitsLo = 16'h20C;
  localparam logic [15:0] RegStatsDefaultHitsHi = 16'h210;
  localparam logic [15:0] RegSpareLevel1 = 16'h240;
  localparam logic [15:0] RegSpareLevel2 = 16'h244;
  localparam logic [15:0] RegSpareLevel3 = 16'h248;
  localparam logic [15:0] RegSpareTotal = 16'h24C;
  localparam logic [15:0] RegSpareFreePages = 16'h250;
  localparam logic [15:0] RegSparePoolSize = 16'h254;

  localparam int unsigned StatsCtrlClear = 16;
  localparam int unsigned StatsCtrlError = 30;
  localparam int unsigned StatsCtrlBusy = 31;

  // Both counters of one VRF, one RAM word
  typedef struct packed {
    logic [StatsCountWidth-1:0] default_hits;
    logic [StatsCountWidth-1:0] lookups;
  } vrf_counters_t;

  // Snapshot request from the registers, one cycle
  typedef struct packed {
    logic valid;
    logic [VrfWidth-1:0] vrf;
    logic clear;
  } stats_request_t;

  // Snapshot of both counters of the requested VRF, one cycle
  typedef struct packed {
    logic valid;
    vrf_counters_t counters;
    logic uncorrectable;
  } stats_snapshot_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
