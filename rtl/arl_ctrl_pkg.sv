// Control path types: AXI manager client requests, register configuration and status

package arl_ctrl_pkg;

  // The package defines whole formats and register maps, so no one build uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // Host memory access
  localparam int unsigned HostAddrWidth = 64;
  localparam int unsigned HostDataWidth = 128;
  localparam int unsigned HostBeatBytes = HostDataWidth / 8;
  localparam int unsigned HostBeatShift = 4;
  localparam int unsigned HostPageShift = 12;
  localparam int unsigned RequestBeatsWidth = 9;
  localparam int unsigned MaxRequestBeats = 256;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize16 = 3'd4;

  // Ring and list formats
  localparam int unsigned RingIndexWidth = 32;
  localparam logic [RingIndexWidth-1:0] RingSizeMin = 2;
  localparam logic [RingIndexWidth-1:0] RingSizeMax = 65536;
  localparam int unsigned CommandBeats = 4;
  localparam int unsigned ListEntryBeats = 5;
  localparam int unsigned CommandWidth = CommandBeats * HostDataWidth;
  localparam int unsigned ListEntryWidth = ListEntryBeats * HostDataWidth;
  localparam int unsigned MaxBulkEntries = 1 << 20;
  localparam int unsigned MaxCommitTargets = 3;
  localparam int unsigned MaxReleaseEntries = 1024;

  // Slot counters
  localparam int unsigned SlotCountWidth = 16;

  // Command opcodes
  localparam logic [7:0] OpAdd = 8'h01;
  localparam logic [7:0] OpDelete = 8'h02;
  localparam logic [7:0] OpBulkLoad = 8'h03;
  localparam logic [7:0] OpCommit = 8'h04;
  localparam logic [7:0] OpFence = 8'h05;

  localparam int unsigned FlagReleaseOnly = 2;

  // Completion status
  localparam logic [7:0] CplDone = 8'h00;
  localparam logic [7:0] CplRebuildNeeded = 8'h01;
  localparam logic [7:0] CplEccAbort = 8'h02;
  localparam logic [7:0] CplBadCommand = 8'h03;
  localparam logic [7:0] CplNotSupported = 8'h04;
  localparam logic [7:0] CplSkipped = 8'h05;

  // Register map
  localparam int unsigned RegAddrWidth = 16;
  localparam logic [RegAddrWidth-1:0] RegId = 16'h000;
  localparam logic [RegAddrWidth-1:0] RegParams = 16'h004;
  localparam logic [RegAddrWidth-1:0] RegCtrl = 16'h008;
  localparam logic [RegAddrWidth-1:0] RegStatus = 16'h00C;
  localparam logic [RegAddrWidth-1:0] RegIrqStatus = 16'h010;
  localparam logic [RegAddrWidth-1:0] RegIrqEnable = 16'h014;
  localparam logic [RegAddrWidth-1:0] RegTwBudget = 16'h018;
  localparam logic [RegAddrWidth-1:0] RegScrubInterval = 16'h01C;
  localparam logic [RegAddrWidth-1:0] RegCmdBaseLo = 16'h020;
  localparam logic [RegAddrWidth-1:0] RegCmdBaseHi = 16'h024;
  localparam logic [RegAddrWidth-1:0] RegCmdSize = 16'h028;
  localparam logic [RegAddrWidth-1:0] RegCmdProd = 16'h02C;
  localparam logic [RegAddrWidth-1:0] RegCmdCons = 16'h030;
  localparam logic [RegAddrWidth-1:0] RegCplBaseLo = 16'h040;
  localparam logic [RegAddrWidth-1:0] RegCplBaseHi = 16'h044;
  localparam logic [RegAddrWidth-1:0] RegCplSize = 16'h048;
  localparam logic [RegAddrWidth-1:0] RegCplProd = 16'h04C;
  localparam logic [RegAddrWidth-1:0] RegCplCons = 16'h050;
  localparam logic [RegAddrWidth-1:0] RegErrStatus = 16'h060;
  localparam logic [RegAddrWidth-1:0] RegErrAddrLo = 16'h064;
  localparam logic [RegAddrWidth-1:0] RegErrAddrHi = 16'h068;
  localparam logic [RegAddrWidth-1:0] RegEccCorrected = 16'h070;
  localparam logic [RegAddrWidth-1:0] RegEccUncorrectable = 16'h074;

  localparam logic [31:0] IdValue = 32'h41524C01;

  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqEcc = 2;
  localparam int unsigned IrqCauses = 3;

  localparam int unsigned ErrRingFetch = 0;
  localparam int unsigned ErrListFetch = 1;
  localparam int unsigned ErrCompletionWrite = 2;
  localparam int unsigned ErrSources = 3;
  localparam int unsigned ErrUnknownReadId = 3;
  localparam int unsigned ErrRingSize = 4;

  localparam int unsigned BudgetWidth = 3;
  localparam logic [BudgetWidth-1:0] BudgetMax = 3'd4;

  // Read request from a client, in 16-byte beats (1..256)
  typedef struct packed {
    logic [HostAddrWidth-1:0] addr;
    logic [RequestBeatsWidth-1:0] beats;
  } host_request_t;

  // Read beat returned to a client, in request order
  typedef struct packed {
    logic [HostDataWidth-1:0] data;
    logic error;
    logic [1:0] resp;
    logic [HostAddrWidth-1:0] addr;
  } host_read_beat_t;

  // Write request outcome: first failing burst, if any
  typedef struct packed {
    logic error;
    logic [1:0] resp;
    logic [HostAddrWidth-1:0] addr;
  } host_write_done_t;

  // Ring sizes that the index masks can address: powers of two from RingSizeMin to RingSizeMax
  function automatic logic ring_size_supported(input logic [RingIndexWidth-1:0] size);
    return (size >= RingSizeMin) && (size <= RingSizeMax) && ((size & (size - 1'b1)) == '0);
  endfunction

  // Configuration from the registers
  typedef struct packed {
    logic enable;
    logic cmd_size_ok;
    logic cpl_size_ok;
    logic [BudgetWidth-1:0] tw_budget;
    logic [HostAddrWidth-1:0] cmd_base;
    logic [RingIndexWidth-1:0] cmd_size;
    logic [RingIndexWidth-1:0] cmd_prod;
    logic [HostAddrWidth-1:0] cpl_base;
    logic [RingIndexWidth-1:0] cpl_size;
    logic [RingIndexWidth-1:0] cpl_cons;
  } ctrl_config_t;

  // Error report from the command processor, one cycle
  typedef struct packed {
    logic valid;
    logic [ErrSources-1:0] source;
    logic [1:0] resp;
    logic [HostAddrWidth-1:0] addr;
  } ctrl_error_t;

  // Status and events from the command processor
  typedef struct packed {
    logic [RingIndexWidth-1:0] cmd_cons;
    logic [RingIndexWidth-1:0] cpl_prod;
    logic halted;
    logic skipping;
    logic idle;
    logic quiet;
    logic completion_written;
    ctrl_error_t error;
    logic unknown_rid;
  } ctrl_status_t;

  // Completion waiting for its slots
  typedef struct packed {
    logic [RingIndexWidth-1:0] seq;
    logic [7:0] status;
    logic [7:0] opcode;
  } completion_t;

  // Scrubber and ECC error log registers
  localparam logic [RegAddrWidth-1:0] RegScrubPasses = 16'h100;
  localparam logic [RegAddrWidth-1:0] RegScrubPosition = 16'h104;
  localparam logic [RegAddrWidth-1:0] RegErrorLogStatus = 16'h110;
  localparam logic [RegAddrWidth-1:0] RegErrorLogFirst = 16'h140;
  localparam int unsigned ErrorLogEntries = 8;
  localparam int unsigned ScrubIdleBit = 8;

  /* verilator lint_on UNUSEDPARAM */

endpackage
