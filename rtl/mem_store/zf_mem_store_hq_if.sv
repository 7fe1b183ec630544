// Allocation queue port of the memory-side store pipeline

interface zf_mem_store_hq_if;
  import zf_pkg::*;
  import zf_mem_store_pkg::*;

  // New entries from the decision
  logic           push;
  zf_heap_push_t  push_entry;

  // Newest queued write-back of a block
  zf_block_addr_t query_block;
  logic           match;
  zf_data_slot_t  match_slot;
  zf_size_t       match_size;

  // Head passing through the pipeline again
  logic           replay_valid;
  zf_heap_head_t  replay_head;
  logic           replay_done;
  logic           replay_error;
  logic           replay_need_run;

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
      input replay_need_run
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
      output replay_need_run
  );

endinterface
