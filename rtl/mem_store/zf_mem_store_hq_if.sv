// Allocation queue port of the memory-side store pipeline

interface zf_mem_store_hq_if;
  import zf_pkg::*;
  import zf_mem_store_pkg::*;

  // New entries from the decision
  logic                            push;
  zf_heap_push_t                   push_entry;

  // Newest queued write-back of a block
  zf_block_addr_t                  query_block;
  logic                            match;
  zf_data_slot_t                   match_slot;
  zf_size_t                        match_size;

  // Head passing through the pipeline again
  logic                            replay_valid;
  zf_heap_head_t                   replay_head;
  logic                            replay_done;
  logic                            replay_error;
  logic                            replay_need_run;

  // Queue head asking the allocator for a run
  logic                            head_wants_run;

  // Runs the allocator keeps ready, taken at the decision, and the old runs
  // of growths decided there, freed after the new run was taken
  logic           [CAP_GROWTH-1:0] ready_valid;
  zf_run_t        [CAP_GROWTH-1:0] ready_base;
  logic                            ready_take;
  zf_cap_t                         ready_cap;
  logic                            arm;
  zf_cap_t                         arm_cap;
  logic                            free_valid;
  logic                            free_ready;
  zf_cap_t                         free_cap;
  zf_run_t                         free_base;

  modport queue(
      input push,
      input push_entry,
      input query_block,
      output match,
      output match_slot,
      output match_size,
      output replay_valid,
      output replay_head,
      input replay_done,
      input replay_error,
      input replay_need_run,
      output head_wants_run
  );

  modport user(
      output push,
      output push_entry,
      output query_block,
      input match,
      input match_slot,
      input match_size,
      input replay_valid,
      input replay_head,
      output replay_done,
      output replay_error,
      output replay_need_run,
      input head_wants_run,
      input ready_valid,
      input ready_base,
      output ready_take,
      output ready_cap,
      output arm,
      output arm_cap,
      output free_valid,
      input free_ready,
      output free_cap,
      output free_base
  );

  modport runs(
      output ready_valid,
      output ready_base,
      input ready_take,
      input ready_cap,
      input arm,
      input arm_cap,
      input free_valid,
      output free_ready,
      input free_cap,
      input free_base
  );

endinterface
