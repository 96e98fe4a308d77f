interface ptg_walk_order_if;
  import ptg_pkg::*;

  // one order-store read, issued when read and ready are both high and answered in order with
  // the entry as left by every commit applied before the answer cycle, entry_error when the entry
  // came from the RAM with bad parity
  logic         read;
  slot_t        slot;
  logic         ready;
  logic         answer;
  order_entry_t entry;
  logic         entry_error;

  modport book(
      input read,
      input slot,
      output ready,
      output answer,
      output entry,
      output entry_error
  );
  modport walker(
      input ready,
      input answer,
      input entry,
      input entry_error,
      output read,
      output slot
  );
endinterface
