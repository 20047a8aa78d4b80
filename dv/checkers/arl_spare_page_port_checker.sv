// Access priority of one spare page, bound to every arl_spare_page_port
// The page port has no clock, so the bind takes the clock and reset of the pages around it
/* verilator lint_off UNUSEDSIGNAL */
module arl_spare_page_port_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
#(
    localparam int unsigned LevelIndexWidth = $clog2(SpareLevels)
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic [     LevelIndexWidth-1:0]                           reader,
    input logic                                                      node_read,
    input logic                                                      node_write,
    input logic [     LevelIndexWidth-1:0]                           node_writer,
    input logic                                                      node_scrub,
    input logic [         SpareLevels-1:0][       SpareRowWidth-1:0] level_node_write_row,
    input logic [         SpareLevels-1:0][  SpareNodeCodeWidth-1:0] level_node_write_code,
    input logic [         SpareLevels-1:0]                           level_node_scrub_write,
    input logic [         SpareLevels-1:0][       SpareRowWidth-1:0] level_node_scrub_row,
    input logic [         SpareLevels-1:0][  SpareNodeCodeWidth-1:0] level_node_scrub_wdata,
    input logic                                                      node_ram_req,
    input logic                                                      node_ram_write,
    input logic [       SpareRowWidth-1:0]                           node_ram_row,
    input logic [  SpareNodeCodeWidth-1:0]                           node_ram_wdata,
    input logic                                                      action_read,
    input logic                                                      action_write,
    input logic [     LevelIndexWidth-1:0]                           action_writer,
    input logic                                                      action_scrub,
    input logic [         SpareLevels-1:0][ SpareActionRowWidth-1:0] level_action_write_row,
    input logic [         SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_write_code,
    input logic [         SpareLevels-1:0]                           level_action_scrub_write,
    input logic [         SpareLevels-1:0][ SpareActionRowWidth-1:0] level_action_scrub_row,
    input logic [         SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_scrub_wdata,
    input logic                                                      action_ram_req,
    input logic                                                      action_ram_write,
    input logic [ SpareActionRowWidth-1:0]                           action_ram_row,
    input logic [SpareActionCodeWidth-1:0]                           action_ram_wdata
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Write over scrub access
  //
  // A scrub port issues its access before the late block cancels it, so the access can still meet
  // a write of another level here. The write must be the one that reaches the RAM, with its own
  // row and word, and a write-back issued in the same cycle must not land.
  node_write_wins_a :
  assert property (node_write |-> node_ram_req && node_ram_write
      && node_ram_row == level_node_write_row[node_writer]
      && node_ram_wdata == level_node_write_code[node_writer])
  else $error("spare page node write of level %0d not applied", node_writer + 1);

  action_write_wins_a :
  assert property (action_write |-> action_ram_req && action_ram_write
      && action_ram_row == level_action_write_row[action_writer]
      && action_ram_wdata == level_action_write_code[action_writer])
  else $error("spare page action write of level %0d not applied", action_writer + 1);

  // Scrub access without a write
  node_scrub_access_a :
  assert property (node_scrub && !node_write |-> node_ram_req
      && node_ram_row == level_node_scrub_row[reader]
      && node_ram_write == level_node_scrub_write[reader]
      && (!node_ram_write || node_ram_wdata == level_node_scrub_wdata[reader]))
  else $error("spare page node scrub access of level %0d not applied", reader + 1);

  action_scrub_access_a :
  assert property (action_scrub && !action_write |-> action_ram_req
      && action_ram_row == level_action_scrub_row[reader]
      && action_ram_write == level_action_scrub_write[reader]
      && (!action_ram_write || action_ram_wdata == level_action_scrub_wdata[reader]))
  else $error("spare page action scrub access of level %0d not applied", reader + 1);

  // The reader's scrub port uses free slots only, so it never meets the reader's own read
  node_scrub_apart_from_read_a :
  assert property (!(node_scrub && node_read))
  else $error("spare page node scrub access met a read of level %0d", reader + 1);

  action_scrub_apart_from_read_a :
  assert property (!(action_scrub && action_read))
  else $error("spare page action scrub access met a read of level %0d", reader + 1);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind arl_spare_page_port arl_spare_page_port_checker u_page_port_checker (
    .clk                     (arl_spare_pages.clk),
    .rst_n                   (arl_spare_pages.rst_n),
    .reader                  (reader),
    .node_read               (node_read),
    .node_write              (node_write),
    .node_writer             (node_writer),
    .node_scrub              (node_scrub),
    .level_node_write_row    (level_node_write_row),
    .level_node_write_code   (level_node_write_code),
    .level_node_scrub_write  (level_node_scrub_write),
    .level_node_scrub_row    (level_node_scrub_row),
    .level_node_scrub_wdata  (level_node_scrub_wdata),
    .node_ram_req            (node_ram_req),
    .node_ram_write          (node_ram_write),
    .node_ram_row            (node_ram_row),
    .node_ram_wdata          (node_ram_wdata),
    .action_read             (action_read),
    .action_write            (action_write),
    .action_writer           (action_writer),
    .action_scrub            (action_scrub),
    .level_action_write_row  (level_action_write_row),
    .level_action_write_code (level_action_write_code),
    .level_action_scrub_write(level_action_scrub_write),
    .level_action_scrub_row  (level_action_scrub_row),
    .level_action_scrub_wdata(level_action_scrub_wdata),
    .action_ram_req          (action_ram_req),
    .action_ram_write        (action_ram_write),
    .action_ram_row          (action_ram_row),
    .action_ram_wdata        (action_ram_wdata)
);
