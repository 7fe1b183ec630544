// Write data slots and local answers of the memory-side store

interface zf_mem_store_slot_if;
  import zf_pkg::*;
  import zf_mem_store_pkg::*;

  // Slot for a new write-back
  logic                           free_found;
  zf_data_slot_t                  free_slot;
  logic                           take;
  logic          [DATA_SLOTS-1:0] filled;

  // Slot release after the answer
  logic                           release_valid;
  zf_data_slot_t                  release_slot;

  // Data of the block write being issued, read one cycle ahead
  logic                           block_read;
  zf_data_slot_t                  block_slot;
  logic                           block_held;
  logic                           block_taken;

  // Local answers
  logic                           answer_valid;
  zf_answer_t                     answer;
  logic                           answer_ready_r;
  logic                           answer_ready_b;

  modport slots(
      output free_found,
      output free_slot,
      input take,
      output filled,
      input release_valid,
      input release_slot,
      input block_read,
      input block_slot,
      output block_held,
      input block_taken,
      input answer_valid,
      input answer,
      output answer_ready_r,
      output answer_ready_b
  );

  modport user(
      input free_found,
      input free_slot,
      output take,
      input filled,
      output release_valid,
      output release_slot,
      output block_read,
      output block_slot,
      input block_held,
      output block_taken,
      output answer_valid,
      output answer,
      input answer_ready_r,
      input answer_ready_b
  );

endinterface
