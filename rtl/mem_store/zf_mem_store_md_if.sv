// Metadata cache port of the memory-side store pipeline

interface zf_mem_store_md_if;
  import zf_pkg::*;
  import zf_mem_store_pkg::*;

  // Tag lookup, result three cycles later
  logic                                lookup_valid;
  zf_line_num_t                        lookup_line;
  logic                                result_valid;
  logic                                result_hit;
  zf_md_way_t                          result_way;
  zf_md_way_t                          result_victim;
  logic                                result_victim_dirty;
  zf_md_row_t                          result_row;
  logic         [         MD_WAYS-1:0] result_valid_ways;
  logic         [         MD_WAYS-1:0] result_dirty_ways;
  logic                                result_corrected;
  logic                                result_damaged;

  // Line read, result two cycles later
  logic                                data_read;
  zf_md_loc_t                          data_loc;
  logic                                data_valid;
  zf_smt_line_t                        data_line;
  logic                                data_corrected;
  logic         [ENTRIES_PER_LINE-1:0] data_damaged_entries;

  // Entry update of a resident line, which makes it dirty
  logic                                update_valid;
  zf_md_loc_t                          update_loc;
  zf_smt_line_t                        update_line;

  // Install of a fetched line, clean
  logic                                install_valid;
  zf_md_loc_t                          install_loc;
  zf_md_tag_t                          install_tag;
  zf_smt_line_t                        install_line;

  // Way state changes and pseudo-LRU update
  logic                                clean_valid;
  zf_md_loc_t                          clean_loc;
  logic                                drop_valid;
  zf_md_loc_t                          drop_loc;
  logic                                touch_valid;
  zf_md_loc_t                          touch_loc;

  // Dirty bits of every way, set major
  logic         [        MD_LINES-1:0] dirty_ways;

  modport cache(
      input lookup_valid,
      input lookup_line,
      output result_valid,
      output result_hit,
      output result_way,
      output result_victim,
      output result_victim_dirty,
      output result_row,
      output result_valid_ways,
      output result_dirty_ways,
      output result_corrected,
      output result_damaged,
      input data_read,
      input data_loc,
      output data_valid,
      output data_line,
      output data_corrected,
      output data_damaged_entries,
      input update_valid,
      input update_loc,
      input update_line,
      input install_valid,
      input install_loc,
      input install_tag,
      input install_line,
      input clean_valid,
      input clean_loc,
      input drop_valid,
      input drop_loc,
      input touch_valid,
      input touch_loc,
      output dirty_ways
  );

  modport user(
      output lookup_valid,
      output lookup_line,
      input result_valid,
      input result_hit,
      input result_way,
      input result_victim,
      input result_victim_dirty,
      input result_row,
      input result_valid_ways,
      input result_dirty_ways,
      input result_corrected,
      input result_damaged,
      output data_read,
      output data_loc,
      input data_valid,
      input data_line,
      input data_corrected,
      input data_damaged_entries,
      output update_valid,
      output update_loc,
      output update_line,
      output install_valid,
      output install_loc,
      output install_tag,
      output install_line,
      output clean_valid,
      output clean_loc,
      output drop_valid,
      output drop_loc,
      output touch_valid,
      output touch_loc,
      input dirty_ways
  );

endinterface
