// Assertions for arl_spare_write_queue
module arl_spare_write_queue_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    // Only the page bits of the addresses and the levels of the owner entries are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input spare_owner_t [SparePages-1:0] owner_q,
    input logic owner_apply,
    input logic [SparePageWidth-1:0] owner_write_page,
    input spare_owner_t owner_write_value,
    input logic node_take,
    input logic [TableWriteAddrWidth-1:0] node_head_addr,
    input logic [1:0] node_target_q,
    input logic action_take,
    input logic [TableWriteAddrWidth-1:0] action_head_addr,
    input logic [1:0] action_target_q,
    input logic [SpareLevels-1:0][2:0] node_fire,
    input logic [SpareLevels-1:0][2:0] action_fire,
    input logic [SpareLevels-1:0] node_write_valid,
    input spare_node_write_t [SpareLevels-1:0] node_write,
    input logic [SpareLevels-1:0][SparePages-1:0] node_write_pages,
    input spare_action_write_t [SpareLevels-1:0] action_write,
    input logic [SpareLevels-1:0][SparePages-1:0] action_write_pages,
    input logic [SpareLevels-1:0] node_queue_head_valid,
    input logic [SpareLevels-1:0] node_queue_fifo_empty,
    input logic [SpareLevels-1:0] action_queue_head_valid,
    input logic [SpareLevels-1:0] action_queue_fifo_empty
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Level of a table write's page, looked up at the take as the owner table then reads
  function automatic logic [1:0] owner_level(input logic [SparePageWidth-1:0] page,
                                             input spare_owner_t [SparePages-1:0] owner_table,
                                             input logic owner_write,
                                             input logic [SparePageWidth-1:0] owner_page,
                                             input spare_owner_t owner_value);
    spare_owner_t owner;
    owner = (owner_write && (owner_page == page)) ? owner_value : owner_table[page];
    return (owner.valid && (owner.level != '0)) ? owner.level - 2'd1 : 2'd0;
  endfunction

  // The target looked up a cycle ahead is the one of the take cycle
  node_target_a :
  assert property (@(posedge clk) disable iff (!rst_n) node_take |-> node_target_q == owner_level(
      node_head_addr[SpareNodeWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      owner_write_value
  ))
  else $error("node table write routed to level %0d against the owner table", node_target_q + 1);

  action_target_a :
  assert property (@(posedge clk) disable iff (!rst_n) action_take |-> action_target_q
      == owner_level(
      action_head_addr[SpareActionAddrWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      owner_write_value
  ))
  else $error("action table write routed to level %0d against the owner table",
              action_target_q + 1);

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level
    one_node_source_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(node_fire[level]))
    else $error("spare level %0d: two node writes in one cycle", level + 1);

    one_action_source_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(action_fire[level]))
    else $error("spare level %0d: two action writes in one cycle", level + 1);

    // A level's queued table writes never wait behind an empty head register
    node_head_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !node_queue_head_valid[level] |-> node_queue_fifo_empty[level])
    else $error("spare level %0d: queued node write behind an empty head", level + 1);

    action_head_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !action_queue_head_valid[level] |-> action_queue_fifo_empty[level])
    else $error("spare level %0d: queued action write behind an empty head", level + 1);

    // The decoded pages are those of the written address
    node_pages_a :
    assert property (@(posedge clk) disable iff (!rst_n) node_write_pages[level] == (
        node_write_valid[level] ?
        SparePages'(1) << node_write[level].node[SpareNodeWidth-1-:SparePageWidth] : '0))
    else $error("spare level %0d: node write decoded to the wrong page", level + 1);

    action_pages_a :
    assert property (@(posedge clk) disable iff (!rst_n) action_write_pages[level] == (
        (|action_fire[level]) ?
        SparePages'(1) << action_write[level].addr[SpareActionAddrWidth-1-:SparePageWidth] : '0))
    else $error("spare level %0d: action write decoded to the wrong page", level + 1);
  end

endmodule
