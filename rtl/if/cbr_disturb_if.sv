// =============================================================================
// cbr_disturb_if.sv : read-disturb counters and refresh queue of one bank
// =============================================================================

interface cbr_disturb_if;
  import cbr_pkg::*;

  // settings
  disturb_count_t                                   threshold;

  // counter read, one outstanding
  logic                                             read_req;
  logic           [      PSECT_W-1:0]               read_psect;
  logic                                             read_valid;
  disturb_word_t                                    read_word;

  // refresh queue, entry 0 is the head
  logic           [REFRESH_QUEUE-1:0]               queue_valid;
  logic           [REFRESH_QUEUE-1:0][PSECT_W-1:0]  queue_psect;
  logic                                             head_ok;
  logic                                             take;

  // sector events of the repair engine
  logic                                             release_valid;
  logic           [      PSECT_W-1:0]               release_psect;
  logic                                             clear_valid;
  logic           [      PSECT_W-1:0]               clear_psect;
  logic                                             events_settled;

  // boot clear
  logic                                             cleared;

  modport disturb(
      input threshold,
      input read_req,
      input read_psect,
      output read_valid,
      output read_word,
      output queue_valid,
      output queue_psect,
      output head_ok,
      input take,
      input release_valid,
      input release_psect,
      input clear_valid,
      input clear_psect,
      output events_settled,
      output cleared
  );

  modport regs(
      output threshold,
      output read_req,
      output read_psect,
      input read_valid,
      input read_word,
      input queue_valid,
      input queue_psect
  );

  modport issuer(
      input queue_valid,
      input queue_psect,
      input head_ok,
      output take
  );

  modport engine(
      output release_valid,
      output release_psect,
      output clear_valid,
      output clear_psect,
      input events_settled
  );

  modport store(input cleared);
endinterface
