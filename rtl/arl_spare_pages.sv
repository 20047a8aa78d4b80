// Spare pool pages
//
// Each of the 64 pages has its own node RAM and action RAM. A page is read by its owner level,
// written by the level whose write carries its address, and scrubbed through its owner's scrub
// port. The page hits are decoded here and the row and word are chosen in arl_spare_page_port.
module arl_spare_pages
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input spare_owner_t [SparePages-1:0] owner_q,
    input spare_node_req_t [SpareLevels-1:0] level_mem_node_req,
    input spare_action_req_t [SpareLevels-1:0] level_mem_action_req,
    input spare_node_write_t [SpareLevels-1:0] node_write,
    input logic [SpareLevels-1:0][SparePages-1:0] node_write_pages,
    input spare_action_write_t [SpareLevels-1:0] action_write,
    input logic [SpareLevels-1:0][SparePages-1:0] action_write_pages,
    input logic [SpareLevels-1:0][SparePages-1:0] scrub_node_pages,
    input logic [SpareLevels-1:0] scrub_node_write,
    input logic [SpareLevels-1:0][SpareRowWidth-1:0] scrub_node_row,
    input logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] scrub_node_wdata,
    input logic [SpareLevels-1:0][SparePages-1:0] scrub_action_pages,
    input logic [SpareLevels-1:0] scrub_action_write,
    input logic [SpareLevels-1:0][SpareActionRowWidth-1:0] scrub_action_row,
    input logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] scrub_action_wdata,
    output logic [SpareNodeCodeWidth-1:0] page_node_rdata[SparePages],
    output logic [SpareActionCodeWidth-1:0] page_action_rdata[SparePages],
    output logic [SparePages-1:0] page_node_read,
    output logic [SparePages-1:0] page_node_write,
    output logic [SparePages-1:0] page_action_write,
    output logic init_done
);

  localparam int unsigned LevelIndexWidth = 2;
  localparam int unsigned NodeRamTileDepth = 256;

  logic [SparePages-1:0] page_action_read;

  // Init clear of every page at once
  logic init_started_q;
  logic clear_start;
  logic [SparePages-1:0] page_node_clear_done;
  logic [SparePages-1:0] page_action_clear_done;

  assign clear_start = !init_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
      init_done <= 1'b0;
    end else begin
      init_started_q <= 1'b1;
      init_done <= init_started_q && (&page_node_clear_done) && (&page_action_clear_done);
    end
  end

  // Rows and words that each level offers to the pages
  logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_read_row;
  logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_write_row;
  logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] level_node_write_code;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_read_row;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_write_row;
  logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_write_code;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level_rows
    assign level_node_read_row[level] = level_mem_node_req[level].node[SpareRowWidth-1:0];
    assign level_node_write_row[level] = node_write[level].node[SpareRowWidth-1:0];
    assign level_node_write_code[level] = node_write[level].code;
    assign level_action_read_row[level] = level_mem_action_req[level].addr[SpareActionRowWidth-1:0];
    assign level_action_write_row[level] = action_write[level].addr[SpareActionRowWidth-1:0];
    assign level_action_write_code[level] = action_write[level].code;
  end

  for (genvar page = 0; page < SparePages; page++) begin : gen_page
    logic owned;
    logic [LevelIndexWidth-1:0] reader;
    logic [LevelIndexWidth-1:0] node_writer;
    logic [LevelIndexWidth-1:0] action_writer;
    logic node_scrub;
    logic action_scrub;
    logic node_ram_req;
    logic node_ram_write;
    logic [SpareRowWidth-1:0] node_ram_row;
    logic [SpareNodeCodeWidth-1:0] node_ram_wdata;
    logic action_ram_req;
    logic action_ram_write;
    logic [SpareActionRowWidth-1:0] action_ram_row;
    logic [SpareActionCodeWidth-1:0] action_ram_wdata;

    assign owned = owner_q[page].valid && (owner_q[page].level != '0);
    assign reader = owned ? owner_q[page].level - LevelIndexWidth'(1) : '0;

    assign page_node_read[page] = owned && level_mem_node_req[reader].valid
        && (level_mem_node_req[reader].node[SpareNodeWidth-1-:SparePageWidth] == page);
    assign page_action_read[page] = owned && level_mem_action_req[reader].valid
        && (level_mem_action_req[reader].addr[SpareActionAddrWidth-1-:SparePageWidth] == page);

    // Write select, level 1 first. The pages of every write come decoded from its queue.
    always_comb begin
      page_node_write[page] = 1'b0;
      node_writer = '0;
      page_action_write[page] = 1'b0;
      action_writer = '0;
      for (int level = SpareLevels - 1; level >= 0; level--) begin
        if (node_write_pages[level][page]) begin
          page_node_write[page] = 1'b1;
          node_writer = LevelIndexWidth'(level);
        end
        if (action_write_pages[level][page]) begin
          page_action_write[page] = 1'b1;
          action_writer = LevelIndexWidth'(level);
        end
      end
    end

    // Scrub access of the reader's port, which never meets a read or write of the page
    assign node_scrub   = scrub_node_pages[reader][page];
    assign action_scrub = scrub_action_pages[reader][page];

    // The wide selects sit in a module of their own, which synthesis maps once for all pages
    arl_spare_page_port u_port (
        .reader                  (reader),
        .node_read               (page_node_read[page]),
        .node_write              (page_node_write[page]),
        .node_writer             (node_writer),
        .node_scrub              (node_scrub),
        .level_node_read_row     (level_node_read_row),
        .level_node_write_row    (level_node_write_row),
        .level_node_write_code   (level_node_write_code),
        .level_node_scrub_write  (scrub_node_write),
        .level_node_scrub_row    (scrub_node_row),
        .level_node_scrub_wdata  (scrub_node_wdata),
        .node_ram_req            (node_ram_req),
        .node_ram_write          (node_ram_write),
        .node_ram_row            (node_ram_row),
        .node_ram_wdata          (node_ram_wdata),
        .action_read             (page_action_read[page]),
        .action_write            (page_action_write[page]),
        .action_writer           (action_writer),
        .action_scrub            (action_scrub),
        .level_action_read_row   (level_action_read_row),
        .level_action_write_row  (level_action_write_row),
        .level_action_write_code (level_action_write_code),
        .level_action_scrub_write(scrub_action_write),
        .level_action_scrub_row  (scrub_action_row),
        .level_action_scrub_wdata(scrub_action_wdata),
        .action_ram_req          (action_ram_req),
        .action_ram_write        (action_ram_write),
        .action_ram_row          (action_ram_row),
        .action_ram_wdata        (action_ram_wdata)
    );

    arl_sram_sp #(
        .Width    (SpareNodeCodeWidth),
        .Depth    (SparePageNodes),
        .TileDepth(NodeRamTileDepth)
    ) u_node_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (node_ram_req),
        .write      (node_ram_write),
        .addr       (node_ram_row),
        .wdata      (node_ram_wdata),
        .rdata      (page_node_rdata[page]),
        .clear_start(clear_start),
        .clear_done (page_node_clear_done[page])
    );

    arl_sram_sp #(
        .Width(SpareActionCodeWidth),
        .Depth(SparePageActions)
    ) u_action_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (action_ram_req),
        .write      (action_ram_write),
        .addr       (action_ram_row),
        .wdata      (action_ram_wdata),
        .rdata      (page_action_rdata[page]),
        .clear_start(clear_start),
        .clear_done (page_action_clear_done[page])
    );
  end
endmodule
