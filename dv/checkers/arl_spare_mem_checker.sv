// Assertions for arl_spare_mem
module arl_spare_mem_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    // The crossbar properties look at the page bits of each request
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                         clk,
    input logic                                                         rst_n,
    input spare_node_req_t  [      SpareLevels-1:0]                     level_mem_node_req,
    input spare_node_resp_t [      SpareLevels-1:0]                     mem_level_node_resp,
    input spare_owner_t     [       SparePages-1:0]                     owner_q,
    input logic             [      SpareLevels-1:0]                     node_write_valid,
    input logic             [      SpareLevels-1:0][SpareNodeWidth-1:0] node_write_node,
    input logic             [       SparePages-1:0]                     page_node_read,
    input logic             [       SparePages-1:0]                     page_node_write,
    input logic             [       SparePages-1:0]                     page_action_write,
    input logic             [SpareWriteSources-1:0]                     node_source_valid,
    input logic             [SpareWriteSources-1:0][SparePageWidth-1:0] node_source_page,
    input logic             [SpareWriteSources-1:0]                     action_source_valid,
    input logic             [SpareWriteSources-1:0][SparePageWidth-1:0] action_source_page
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NodeReadLatency = 3;

  logic [2:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else if (warm_q != 3'd7) warm_q <= warm_q + 3'd1;
  end

  for (genvar first = 0; first < SpareLevels; first++) begin : gen_first
    for (genvar second = first + 1; second < SpareLevels; second++) begin : gen_second
      // Two levels never both get one page in a cycle
      one_level_per_page_a :
      assert property (@(posedge clk) disable iff (!rst_n) warm_q == 3'd7 && $past(
          level_mem_node_req[first].valid, NodeReadLatency
      ) && $past(
          level_mem_node_req[second].valid, NodeReadLatency
      ) && $past(
          level_mem_node_req[first].node[SpareNodeWidth-1-:SparePageWidth], NodeReadLatency
      ) == $past(
          level_mem_node_req[second].node[SpareNodeWidth-1-:SparePageWidth], NodeReadLatency
      ) |-> !(mem_level_node_resp[first].owner_ok && mem_level_node_resp[second].owner_ok))
      else $error("spare levels %0d and %0d both read one page", first + 1, second + 1);

      // Buffered writes of one slot never meet on a page
      one_write_per_page_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          node_write_valid[first] && node_write_valid[second] |->
          node_write_node[first][SpareNodeWidth-1-:SparePageWidth]
          != node_write_node[second][SpareNodeWidth-1-:SparePageWidth])
      else $error("node writes of levels %0d and %0d on one page", first + 1, second + 1);
    end
  end

  // The scrub blocks and the owner checks take a page's write hit from the write sources. It must
  // be the hit that the pages decode, because only a page write wins over a scrub access there.
  for (genvar page = 0; page < SparePages; page++) begin : gen_page
    logic node_hit;
    logic action_hit;

    always_comb begin
      node_hit   = 1'b0;
      action_hit = 1'b0;
      for (int source = 0; source < SpareWriteSources; source++) begin
        node_hit |= node_source_valid[source] && node_source_page[source] == SparePageWidth'(page);
        action_hit |= action_source_valid[source]
            && action_source_page[source] == SparePageWidth'(page);
      end
    end

    node_write_hit_a :
    assert property (@(posedge clk) disable iff (!rst_n) page_node_write[page] == node_hit)
    else $error("page %0d: node write hit differs from the write sources", page);

    action_write_hit_a :
    assert property (@(posedge clk) disable iff (!rst_n) page_action_write[page] == action_hit)
    else $error("page %0d: action write hit differs from the write sources", page);
  end

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level
    // A granted read had this level as the page owner
    owner_ok_means_owner_a :
    assert property (@(posedge clk) disable iff (!rst_n) warm_q == 3'd7
        && mem_level_node_resp[level].owner_ok |->
        $past(
        level_mem_node_req[level].valid, NodeReadLatency
    ))
    else $error("spare level %0d: owner_ok without a read", level + 1);

    owner_table_a :
    assert property (@(posedge clk) disable iff (!rst_n) level_mem_node_req[level].valid
        && owner_q[level_mem_node_req[level].node[SpareNodeWidth-1-:SparePageWidth]]
        ==
    spare_owner_t
'{valid: 1'b1, level: 2'(level + 1)}
    && !page_node_write[level_mem_node_req[level].node[SpareNodeWidth-1-:SparePageWidth]] |->
        page_node_read[level_mem_node_req[level].node[SpareNodeWidth-1-:SparePageWidth]])
    else $error("spare level %0d: owned page not read", level + 1);
  end

endmodule
