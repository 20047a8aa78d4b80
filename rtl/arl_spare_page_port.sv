// Access select of one spare page
//
// A page is read by its owner level (the reader), written by the level whose write or table-write
// slot carries its address, and scrubbed through the reader's scrub port. The spare memory decodes
// which of these reach the page, so every page uses this module unchanged. A write wins over a
// scrub access, and a scrub access over a read.
module arl_spare_page_port
  import arl_pkg::*;
  import arl_spare_pkg::*;
#(
    localparam int unsigned LevelIndexWidth = $clog2(SpareLevels)
) (
    input logic [LevelIndexWidth-1:0] reader,

    // Node RAM
    input logic node_read,
    input logic node_write,
    input logic [LevelIndexWidth-1:0] node_writer,
    input logic node_scrub,
    input logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_read_row,
    input logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_write_row,
    input logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] level_node_write_code,
    input logic [SpareLevels-1:0] level_node_scrub_write,
    input logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_scrub_row,
    input logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] level_node_scrub_wdata,
    output logic node_ram_req,
    output logic node_ram_write,
    output logic [SpareRowWidth-1:0] node_ram_row,
    output logic [SpareNodeCodeWidth-1:0] node_ram_wdata,

    // Action RAM
    input logic action_read,
    input logic action_write,
    input logic [LevelIndexWidth-1:0] action_writer,
    input logic action_scrub,
    input logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_read_row,
    input logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_write_row,
    input logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_write_code,
    input logic [SpareLevels-1:0] level_action_scrub_write,
    input logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_scrub_row,
    input logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_scrub_wdata,
    output logic action_ram_req,
    output logic action_ram_write,
    output logic [SpareActionRowWidth-1:0] action_ram_row,
    output logic [SpareActionCodeWidth-1:0] action_ram_wdata
);

  // Node RAM
  assign node_ram_req = node_read || node_write || node_scrub;
  assign node_ram_write = node_write || (node_scrub && level_node_scrub_write[reader]);
  assign node_ram_row = node_write ? level_node_write_row[node_writer]
      : node_scrub ? level_node_scrub_row[reader]
      : level_node_read_row[reader];
  assign node_ram_wdata = node_write ? level_node_write_code[node_writer]
      : level_node_scrub_wdata[reader];

  // Action RAM
  assign action_ram_req = action_read || action_write || action_scrub;
  assign action_ram_write = action_write || (action_scrub && level_action_scrub_write[reader]);
  assign action_ram_row = action_write ? level_action_write_row[action_writer]
      : action_scrub ? level_action_scrub_row[reader]
      : level_action_read_row[reader];
  assign action_ram_wdata = action_write ? level_action_write_code[action_writer]
      : level_action_scrub_wdata[reader];

endmodule
