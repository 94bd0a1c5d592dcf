// =============================================================================
// cbr_trim_if.sv : trim table between record store and trim unit
// =============================================================================

interface cbr_trim_if;
  import cbr_pkg::*;

  // trim areas read at boot, one cycle
  logic        load_valid;
  logic        load_found;
  trim_table_t load_table;

  // log load may start: no table, a sample set the band, or TRIM_STALE passed
  logic        boot_go;

  // table in use, written by compactions
  logic        use_valid;
  trim_table_t use_table;

  modport store(
      output load_valid,
      output load_found,
      output load_table,
      input boot_go,
      input use_valid,
      input use_table
  );

  modport trim(
      input load_valid,
      input load_found,
      input load_table,
      output boot_go,
      output use_valid,
      output use_table
  );
endinterface
