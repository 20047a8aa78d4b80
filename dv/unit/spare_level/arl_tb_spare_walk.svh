// Update walk tests of the spare level testbench, included in its module

  // Allocator model: answers every request two cycles later from a per-level list of blocks
  alloc_answer_e alloc_mode[SpareLevels];
  int unsigned alloc_blocks[SpareLevels][$];
  alloc_request_t alloc_seen[$];
  int unsigned alloc_seen_level[$];
  alloc_free_t free_seen[$];
  int unsigned free_seen_level[$];
  alloc_response_t [SpareLevels-1:0] alloc_answer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_answer_q <= '0;
      alloc_response <= '0;
    end else begin
      alloc_response <= alloc_answer_q;
      for (int level = 0; level < SpareLevels; level++) begin
        alloc_response_t answer;
        answer = '0;
        if (alloc_request[level].valid) begin
          alloc_seen.push_back(alloc_request[level]);
          alloc_seen_level.push_back(level + 1);
          answer.valid  = 1'b1;
          answer.answer = alloc_mode[level];
          if (alloc_mode[level] == AllocGranted) begin
            if (alloc_blocks[level].size() == 0) begin
              answer.answer = AllocEmpty;
            end else begin
              answer.block = SpareBlockWidth'(alloc_blocks[level].pop_front());
            end
          end
        end
        alloc_answer_q[level] <= answer;
        if (alloc_free[level].valid) begin
          free_seen.push_back(alloc_free[level]);
          free_seen_level.push_back(level + 1);
        end
      end
    end
  end
